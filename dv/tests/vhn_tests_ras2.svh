// wait until a flush-cache probe has left on port p and the socket has had time to take it
task automatic wait_flush_probe(int p, int limit = 20000);
  longint start;
  prb_msg_t m;
  start = cycle;
  forever begin
    @(posedge clk);
    m = unpack_prb(prb_out_flit[p*PRB_W+:PRB_W]);
    if (prb_out_valid[p] && m.opc == PRB_FLUSH_CACHE) break;
    if (cycle - start > limit) begin
      tb_error($sformatf("no flush-cache probe on port %0d within %0d cycles", p, limit));
      return;
    end
  end
  wait_cycles(link_cfg[p].lat_max + 20);
endtask

task automatic expect_memory_poison(lineaddr_t line, bit poisoned, string where);
  if (mem_poison.exists(sys_to_local(line)) != poisoned)
    tb_error($sformatf("%s: line %h is%s poisoned in memory", where, line, poisoned ? " not" : ""));
endtask

task automatic wait_busy_clear(string where);
  bit ok;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 40000, ok);
  if (!ok) tb_error($sformatf("%s: BUSY still set", where));
endtask

// The lost socket stays a broadcast target until its own removal holds its ports, and that removal
// waits for the removal of socket 6, whose flush answer is held. Reads made in between are probed
// after socket 7 was lost and must come back poisoned, whoever held the line.
task automatic t_ras2_probe_after_loss();
  lineaddr_t owned[$];
  lineaddr_t dirty_line;
  lineaddr_t clean_line;
  lineaddr_t untouched;
  lineaddr_t later;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  dirty_line = L(1200);
  clean_line = L(1201);
  untouched = L(1202);
  later = L(1203);
  step_store(7, dirty_line, 1);
  step(5, OP_LOAD, dirty_line);
  step(7, OP_LOAD, clean_line);
  if (cache_state(7, dirty_line) != CST_O) tb_error("socket 7 does not own its dirty line in O");
  if (cache_state(7, clean_line) != CST_E) tb_error("socket 7 does not hold its clean line in E");

  // removal of socket 6 with its flush answer held
  sock_cfg[6].flush_hold = 1;
  socket_remove_begin(6);
  apb.write_ok(REG_CMD, {16'd6, 12'd0, CMD_REMOVE_SOCKET});
  wait_flush_probe(6);

  lose_link(7, 0, owned);
  wait_cycles(50);
  expect_error_log(ERR_LINK_DOWN, 1, "link down behind a removal");
  if (sync_flood_req) tb_error("sync flood raised while it is not enabled");

  // probes chosen after the loss
  do_op(2, OP_RD_SHARED, dirty_line);
  wait_req_flit(2);
  expect_poison_for(2, dirty_line);
  do_op(3, OP_NC_READ, clean_line);
  wait_req_flit(3);
  expect_poison_for(3, clean_line);
  do_op(4, OP_RD_EXCL, untouched);
  wait_req_flit(4);
  expect_poison_for(4, untouched);
  wait_ports(8'h1c);

  // a read that leaves no owner writes the line back poisoned, and one granted M passes it on
  drain_memory();
  expect_memory_poison(dirty_line, 1, "read shared after the loss");
  expect_memory_poison(clean_line, 1, "non-coherent read after the loss");
  expect_memory_poison(untouched, 0, "read exclusive after the loss");

  // both removals finish, and socket 7 is no longer a target
  sock_cfg[6].flush_hold = 0;
  wait_busy_clear("removals of sockets 6 and 7");
  expect_socket_en(8'h3f, "removals of sockets 6 and 7");
  socket_removed(6);
  step(1, OP_LOAD, later);
  do_op(5, OP_NC_READ, dirty_line);
  wait_req_flit(5);
  expect_poison_for(5, dirty_line);
  wait_ports(8'h20);
  link_down[7] = 0;
  idle_mask = 8'h3f;
endtask

// A broadcast upgrade whose requester is lost after its data step but before the home has its
// RSP_COMP_ACK writes the line back: with another socket's dirty answer unpoisoned, otherwise poisoned.
task automatic t_ras2_upgrade_lost_after_data();
  lineaddr_t owned[$];
  lineaddr_t with_owner;
  lineaddr_t shared_only;
  line_t owner_value;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  with_owner = L(1220);
  shared_only = L(1221);

  // socket 1 owns the line in O and answers the upgrade with dirty data
  step_store(1, with_owner, 5);
  step(2, OP_LOAD, with_owner);
  if (cache_state(1, with_owner) != CST_O || cache_state(2, with_owner) != CST_S)
    tb_error("line is not owned by socket 1 and shared by socket 2");
  owner_value = golden_get(with_owner);
  link_cfg[2].rsp_hold = 1;
  do_op(2, OP_STORE, with_owner);
  while (cache_state(2, with_owner) != CST_M) @(posedge clk);
  wait_cycles(30);
  lose_link(2, 0, owned);
  link_cfg[2].rsp_hold = 0;
  wait_cycles(50);
  expect_error_log(ERR_LINK_DOWN, 1, "requester lost after its upgrade data");
  wait_busy_clear("removal of socket 2");
  drain_memory();
  expect_memory_poison(with_owner, 0, "upgrade with a dirty answer");
  if (mem_read(sys_to_local(with_owner)) !== owner_value)
    tb_error("memory does not hold the dirty answer of the upgrade whose requester was lost");
  step(5, OP_NC_READ, with_owner);

  // no dirty answer: the line is written poisoned
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  step(3, OP_LOAD, shared_only);
  step(4, OP_LOAD, shared_only);
  link_cfg[3].rsp_hold = 1;
  do_op(3, OP_STORE, shared_only);
  while (cache_state(3, shared_only) != CST_M) @(posedge clk);
  wait_cycles(30);
  lose_link(3, 0, owned);
  link_cfg[3].rsp_hold = 0;
  wait_cycles(50);
  expect_error_log(ERR_LINK_DOWN, 1, "second requester lost after its upgrade data");
  wait_busy_clear("removal of socket 3");
  drain_memory();
  expect_memory_poison(shared_only, 1, "upgrade without a dirty answer");
  do_op(5, OP_NC_READ, shared_only);
  wait_req_flit(5);
  expect_poison_for(5, shared_only);
  do_op(6, OP_RD_SHARED, shared_only);
  wait_req_flit(6);
  expect_poison_for(6, shared_only);
  wait_ports(8'h60);
  expect_socket_en(8'hf3, "two requesters lost");
  link_down[2] = 0;
  link_down[3] = 0;
  idle_mask = 8'hf3;
endtask

// A directed-mode read whose lookup finds a double-bit error is probed by broadcast, and a socket that
// only shares the line is lost before it answers. The read follows the broadcast rule and is poisoned,
// where the directed rule would poison only for a lost owner.
task automatic t_ras2_uerr_broadcast_lost();
  lineaddr_t owned[$];
  lineaddr_t line;
  logic [31:0] v;
  logic [1:0] mode;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
  line = L(1240);
  step(5, OP_LOAD, line);
  step(7, OP_LOAD, line);
  if (cache_state(7, line) != CST_S) tb_error("socket 7 does not share the line");
  pf_flip_tag(line);

  mode_uncertain = 1;
  mode_epoch++;
  link_cfg[7].rsp_hold = 1;
  do_op(2, OP_NC_READ, line);
  wait_req_flit(2);
  expect_poison_for(2, line);
  wait_cycles(100);
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_PF_UNCORRECTED) tb_error($sformatf("error code %0d, expected ERR_PF_UNCORRECTED", v[3:0]));
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v != 32'(sys_to_local(line))) tb_error($sformatf("error address %h, expected local line %h", v, sys_to_local(line)));
  uerr_lookup(line);
  if (outst[2].size() == 0) tb_error("the read finished before socket 7 answered or was lost");

  lose_link(7, 0, owned);
  link_cfg[7].rsp_hold = 0;
  wait_ports(8'h04);
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after an uncorrectable filter error, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  wait_busy_clear("removal of socket 7");
  expect_socket_en(8'h7f, "socket 7 lost after the filter error");
  drain_memory();
  expect_memory_poison(line, 1, "read of a line whose lookup found a filter error");
  do_op(4, OP_LOAD, line);
  wait_req_flit(4);
  expect_poison_for(4, line);
  wait_ports(8'h10);
  link_down[7] = 0;
  idle_mask = 8'h7f;
endtask

// A socket removed with a flush in directed mode asks for a line after its flush-cache probe has arrived,
// and a double-bit filter error sends the home to broadcast mode before any sweep. The read is refused
// with the disabled-socket error, so the socket leaves holding no line of this home.
task automatic t_ras2_removal_grant_uerr();
  lineaddr_t line;
  lineaddr_t victim;
  logic [31:0] v;
  logic [1:0] mode;
  longint accepted;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
  line = L(1260);
  victim = L(1261);
  step_store(3, line, 7);
  step(1, OP_LOAD, victim);
  step(6, OP_LOAD, L(1262));

  sock_cfg[6].flush_hold = 1;
  sock_cfg[6].flush_keep_late = 1;
  sock_cfg[6].flush_issue = 1;
  socket_remove_begin(6);
  apb.write_ok(REG_CMD, {16'd6, 12'd0, CMD_REMOVE_SOCKET});
  accepted = cycle;
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error("removal of socket 6 refused");
  grants_refused_begin(6, accepted);
  wait_flush_probe(6);

  // the read after the flush-cache probe
  do_op(6, OP_RD_SHARED, line);
  wait_answered(6);
  if (holds(6, line)) tb_error("socket 6 was granted a line during its removal");

  // the filter error ends directed mode before the sweep
  pf_flip_tag(victim);
  mode_uncertain = 1;
  mode_epoch++;
  step(2, OP_LOAD, victim);
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after an uncorrectable filter error, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  expect_error_log(ERR_PF_UNCORRECTED, 1, "filter error during a removal");

  sock_cfg[6].flush_hold = 0;
  wait_busy_clear("removal of socket 6");
  expect_socket_en(8'hbf, "removal of socket 6");
  socket_removed(6);
  step(4, OP_LOAD, line);
  step(5, OP_RD_EXCL, line);
  idle_mask = 8'hbf;
endtask

// Socket 7 owns dirty lines in three neighbouring sets and is lost in directed mode, with sync flood off.
// Its removal sweep finds a double-bit error in the middle set, the mode falls to broadcast, and the
// sweep goes on: the owned lines before and after the error are written poisoned, a line it only shared
// is left alone, and the line in the unreadable set is left to the fatal error. No request is accepted
// from the error until the removal ends.
task automatic t_ras2_loss_sweep_uerr();
  lineaddr_t owned[$];
  lineaddr_t early_line;
  lineaddr_t broken_line;
  lineaddr_t late_line;
  lineaddr_t shared_line;
  lineaddr_t probe_line;
  logic [31:0] v;
  logic [1:0] mode;
  bit answered_in_removal;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
  early_line = L(1280);
  broken_line = L(1281);
  late_line = L(1282);
  shared_line = L(1283);
  probe_line = L(1290);
  step_store(7, early_line, 21);
  step_store(7, broken_line, 22);
  step_store(7, late_line, 23);
  step(5, OP_LOAD, shared_line);
  step(7, OP_LOAD, shared_line);
  if (cache_state(7, early_line) != CST_M || cache_state(7, broken_line) != CST_M ||
      cache_state(7, late_line) != CST_M)
    tb_error("socket 7 does not hold its three lines in M");
  if (cache_state(7, shared_line) != CST_S) tb_error("socket 7 does not share its fourth line");
  pf_flip_tag(broken_line);

  // the loss; the removal sweep meets the error and the mode falls while BUSY stays set
  mode_uncertain = 1;
  mode_epoch++;
  lose_link(7, 1, owned);
  while (!reconfig_busy) @(posedge clk);
  mode = MODE_DIRECTED;
  while (mode == MODE_DIRECTED && reconfig_busy) read_mode(mode);
  if (mode != MODE_BROADCAST || !reconfig_busy)
    tb_error($sformatf("mode %0d, BUSY %0d: the removal ended before the sweep met the error", mode, reconfig_busy));

  // a request sent now waits until the removal has ended
  answered_in_removal = 0;
  do_op(1, OP_NC_READ, probe_line);
  while (reconfig_busy) begin
    @(posedge clk);
    if (outst[1].size() == 0) answered_in_removal = 1;
  end
  if (answered_in_removal) tb_error("a request was served while the removal sweep ran after the filter error");
  wait_ports(8'h02);
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  expect_socket_en(8'h7f, "socket 7 lost, its removal sweep met a filter error");

  // the fatal error replaced the link loss in the log with the set that the sweep read, and sync
  // flood stays off
  expect_error_log(ERR_PF_UNCORRECTED, 1, "filter error in a removal sweep");
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v != 32'(sys_to_local(broken_line) % PF_SETS))
    tb_error($sformatf("error address %h, expected set %h", v, sys_to_local(broken_line) % PF_SETS));
  if (sync_flood_req) tb_error("sync flood raised while it is not enabled");

  // poisoned on both sides of the error, the unreadable line left as it was, the shared line clean
  drain_memory();
  expect_memory_poison(early_line, 1, "owned line in a set before the error");
  expect_memory_poison(late_line, 1, "owned line in a set after the error");
  expect_memory_poison(broken_line, 0, "owned line in the set with the error");
  expect_memory_poison(shared_line, 0, "line the lost socket only shared");
  do_op(2, OP_RD_SHARED, early_line);
  wait_req_flit(2);
  expect_poison_for(2, early_line);
  do_op(3, OP_NC_READ, late_line);
  wait_req_flit(3);
  expect_poison_for(3, late_line);
  wait_ports(8'h0c);
  step(6, OP_LOAD, shared_line);
  link_down[7] = 0;
  idle_mask = 8'h7f;
endtask

// The same loss with the filter error before the removal sweep starts: socket 7 is lost in directed mode
// while the removal of socket 6 waits for its flush answer, and a read then finds a double-bit error.
// Socket 7 stays a broadcast target until its own removal, whose sweep runs in broadcast mode and
// poisons the lines it owned.
task automatic t_ras2_loss_uerr_before_sweep();
  lineaddr_t owned[$];
  lineaddr_t first_owned;
  lineaddr_t second_owned;
  lineaddr_t broken_line;
  logic [1:0] mode;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
  first_owned = L(1300);
  second_owned = L(1310);
  broken_line = L(1305);
  step_store(7, first_owned, 31);
  step_store(7, second_owned, 32);
  step(3, OP_LOAD, broken_line);

  // removal of socket 6 with its flush answer held, then the loss of socket 7 behind it
  sock_cfg[6].flush_hold = 1;
  socket_remove_begin(6);
  apb.write_ok(REG_CMD, {16'd6, 12'd0, CMD_REMOVE_SOCKET});
  wait_flush_probe(6);
  lose_link(7, 1, owned);
  wait_cycles(50);

  // the filter error while socket 7 is still a broadcast target
  pf_flip_tag(broken_line);
  mode_uncertain = 1;
  mode_epoch++;
  do_op(2, OP_NC_READ, broken_line);
  wait_req_flit(2);
  expect_poison_for(2, broken_line);
  wait_cycles(100);
  uerr_lookup(broken_line);
  wait_ports(8'h04);
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after an uncorrectable filter error", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  if (!reconfig_busy) tb_error("the removals ended before socket 6 answered its flush");

  // both removals finish, and socket 7's sweep has poisoned its lines
  sock_cfg[6].flush_hold = 0;
  wait_busy_clear("removals of sockets 6 and 7");
  expect_socket_en(8'h3f, "removals of sockets 6 and 7");
  socket_removed(6);
  expect_error_log(ERR_PF_UNCORRECTED, 1, "filter error between a loss and its removal");
  if (sync_flood_req) tb_error("sync flood raised while it is not enabled");
  drain_memory();
  expect_memory_poison(first_owned, 1, "first owned line");
  expect_memory_poison(second_owned, 1, "second owned line");
  do_op(4, OP_RD_EXCL, first_owned);
  wait_req_flit(4);
  expect_poison_for(4, first_owned);
  do_op(5, OP_NC_READ, second_owned);
  wait_req_flit(5);
  expect_poison_for(5, second_owned);
  wait_ports(8'h30);
  link_down[7] = 0;
  idle_mask = 8'h3f;
endtask

// A socket's non-coherent write probes the socket itself, which holds the line dirty and is lost
// before it answers. The write is not performed, and the line is written poisoned, because its only
// current copy went with the socket.
// With +HELD=0 the socket has written the line back before its write, so memory holds the line's
// value when the loss poisons it. The line is not read afterwards, and the memory check at the end
// of the test must then take the poisoned line without comparing its data.
task automatic t_ras2_lost_writer_owed();
  localparam int P = 7;
  lineaddr_t owned[$];
  lineaddr_t line;
  string mode;
  int full;
  int held;
  bit directed;
  bit probed;
  longint start;
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  if (!$value$plusargs("FULL=%d", full)) full = 1;
  if (!$value$plusargs("HELD=%d", held)) held = 1;
  configure_map();
  directed = mode == "directed";
  if (directed) enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  line = L(1240);
  step_store(P, line, 40);
  if (cache_state(P, line) != CST_M) tb_error("socket 7 does not hold its line in M");
  if (!held) begin
    step(P, OP_EVICT, line);
    drain_memory();
    if (cache_state(P, line) != CST_I) tb_error("socket 7 still holds its line after the write-back");
    if (mem_read(sys_to_local(line)) !== golden_get(line)) tb_error("memory does not hold the written-back line");
  end

  // the write's own probe reaches socket 7, which does not answer it
  sock_cfg[P].mute_probes = 1;
  do_nc_write(P, line, pattern(41), full != 0 ? '1 : 64'h0000_ffff_0000_ffff, 0, full != 0);
  start = cycle;
  probed = 0;
  while (!probed && cycle - start < 3000) begin
    @(posedge clk);
    if (prb_out_valid[P] && unpack_prb(prb_out_flit[P*PRB_W+:PRB_W]).line == line) probed = 1;
  end
  if (!probed) tb_error("the write's probe did not reach socket 7");
  wait_cycles(100);

  lose_link(P, directed, owned);
  sock_cfg[P].mute_probes = 0;
  wait_cycles(50);
  expect_error_log(ERR_LINK_DOWN, !directed, "writer lost with its own probe unanswered");
  wait_busy_clear("removal of socket 7");
  expect_socket_en(8'h7f, "writer lost");
  drain_memory();
  expect_memory_poison(line, 1, "write of a lost socket that owed its own probe answer");

  if (held) begin
    do_op(5, OP_NC_READ, line);
    wait_req_flit(5);
    expect_poison_for(5, line);
    do_op(6, OP_RD_SHARED, line);
    wait_req_flit(6);
    expect_poison_for(6, line);
    wait_ports(8'h60);
  end else if (is_unknown(line)) tb_error("the line's value is unknown, so the memory check would not take it");
  link_down[P] = 0;
  idle_mask = 8'h7f;
endtask

// The link of port 7 falls while the completion acknowledgments of six reads wait in its RSP
// buffer behind a stray line, which waits for the data lane behind stray lines of the other ports.
// The acknowledgments were taken in before the loss, so they must reach their transactions as
// usual before the port's waits end, and only the stray lines are unexpected.
task automatic t_ras2_lost_acks_buffered();
  localparam int PORT = 7;
  localparam int READS = 6;
  localparam int STRAYS = 3;
  localparam int LOSS_DELAY = 8;
  lineaddr_t owned[$];
  logic [31:0] classes[ERR_CLASS_REGS];
  rsp_msg_t m;
  flit_t f;
  longint start;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // the acknowledgments are held at the link until all six wait there and the credits are back
  link_cfg[PORT].rsp_hold = 1;
  for (int i = 0; i < READS; i++) do_op(PORT, OP_LOAD, L(1700 + i));
  start = cycle;
  while ((rsp_txq[PORT].size() < READS || g_port[PORT].link.rsp_credits < RSP_BUF_DEPTH) && cycle - start < 5000)
    @(posedge clk);
  if (rsp_txq[PORT].size() != READS) tb_error($sformatf("%0d acknowledgments held, expected %0d", rsp_txq[PORT].size(), READS));
  foreach (rsp_txq[PORT][i])
    if (unpack_rsp(rsp_txq[PORT][i].hdr).opc != RSP_COMP_ACK) tb_error("a held response is not an acknowledgment");

  // Stray lines for an idle index arrive on every port at once, and the acknowledgments follow the
  // one on port 7 a cycle apart. The link falls a cycle after the last of them has left it, while
  // the stray lines still hold the data lane.
  m = '{default: '0};
  m.opc = RSP_PRB_ACK_DATA;
  m.htag = HTAG_W'(TRK_N - 1);
  m.has_data = 1;
  f = '{default: '0};
  f.hdr = pack_rsp(m);
  f.mask = '1;
  f.due = cycle;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int k = 0; k < ((p == PORT) ? 1 : STRAYS); k++) begin
      f.data = pattern(1790 + 8 * k + p);
      rsp_inject_q[p].push_back(f);
    end
  link_cfg[PORT].rsp_hold = 0;
  wait_cycles(LOSS_DELAY);
  if (rsp_txq[PORT].size() != 0) tb_error($sformatf("%0d acknowledgments not sent before the loss", rsp_txq[PORT].size()));
  lose_link(PORT, 0, owned);

  wait_cycles(300);
  expect_error_log(ERR_LINK_DOWN, 1, "acknowledgments buffered at the loss");
  expect_socket_en(8'h7f, "acknowledgments buffered at the loss");
  read_classes(classes);
  if (class_of(classes, ERR_UNEXPECTED) != (NUM_PORTS - 1) * STRAYS + 1)
    tb_error($sformatf("%0d unexpected responses counted, expected the %0d stray lines alone",
                       class_of(classes, ERR_UNEXPECTED), (NUM_PORTS - 1) * STRAYS + 1));
  idle_mask = 8'h7f;
  wait_idle();
  for (int i = 0; i < READS; i++) step(i, OP_LOAD, L(1700 + i));
  link_down[PORT] = 0;
  idle_mask = '1;
endtask

// A broadcast RD_EXCL probes a socket that has no probe credit left and is lost before the probe
// leaves, while the line's M owner answers with dirty data. The dirty answer replaces the poison of
// the loss, so the read is answered STS_OK with the owner's data. The lost socket's own RD_SHARED of
// the line, picked before the loss, waits behind the read and must not be taken for the read's
// owner. With +KIND=timeout the probe wait times out instead, and the read's data response waits for
// a response credit until the test has seen the timeout.
task automatic t_ras2_lost_target_dirty();
  localparam int REQUESTER = 0;
  localparam int LOST = 1;
  localparam int OWNER = 2;
  localparam int BLOCKER = 3;
  localparam int READER = 4;
  lineaddr_t owned[$];
  lineaddr_t line;
  line_t owner_value;
  string kind;
  prb_msg_t probe;
  longint start;
  int k;
  int count;
  bit first_seen;
  bit lost_probed;
  if (!$value$plusargs("KIND=%s", kind)) kind = "link";
  configure_map();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  line = L(1320);
  read_status[REQUESTER].delete(longint'(line));
  step_store(OWNER, line, 50);
  if (cache_state(OWNER, line) != CST_M) tb_error("socket 2 does not hold the line in M");
  owner_value = golden_get(line);

  // for a timeout, no response credit is left at the requester's port
  if (kind == "timeout") begin
    link_cfg[REQUESTER].rsp_depth = 0;
    k = 0;
    while (g_port[REQUESTER].link.rsp_home_credits > 0 && k < 8) begin
      step(REQUESTER, OP_NC_READ, L(1330 + k));
      k++;
    end
    if (g_port[REQUESTER].link.rsp_home_credits > 0) tb_error("the requester's port still has response credits");
  end

  // one probe credit is left at the lost socket's port, for the blocker's read
  link_cfg[LOST].prb_depth = 0;
  k = 0;
  while (g_port[LOST].link.prb_home_credits > 1 && k < 8) begin
    step(BLOCKER, OP_LOAD, L(1340 + k));
    k++;
  end
  if (g_port[LOST].link.prb_home_credits != 1)
    tb_error($sformatf("%0d probe credits at port 1, expected 1", g_port[LOST].link.prb_home_credits));

  // the blocker's non-coherent read holds the line while its own probe answer is held at its link
  if (kind == "timeout") apb.write_ok(TB_REG_TIMEOUT, 32'hf << TB_TIMEOUT_PROBE_LSB);
  link_cfg[BLOCKER].rsp_hold = 1;
  do_op(BLOCKER, OP_NC_READ, line);
  wait_req_flit(BLOCKER);
  wait_cycles(20);
  do_op(REQUESTER, OP_RD_EXCL, line);
  wait_req_flit(REQUESTER);
  wait_cycles(5);
  do_op(LOST, OP_RD_SHARED, line);
  wait_req_flit(LOST);
  wait_cycles(20);
  if (g_port[LOST].link.prb_home_credits != 0) tb_error("the blocker's read did not take the last probe credit");

  // The read takes the line next. Its probe to socket 1 waits for a credit, and socket 2 answers
  // with its dirty line.
  link_cfg[BLOCKER].rsp_hold = 0;
  first_seen = 0;
  lost_probed = 0;
  start = cycle;
  while (holds(OWNER, line) && cycle - start < 2000) begin
    @(posedge clk);
    for (int q = 0; q < NUM_PORTS; q++) begin
      probe = unpack_prb(prb_out_flit[q*PRB_W+:PRB_W]);
      if (!prb_out_valid[q] || probe.line != line) continue;
      if (!first_seen && probe.opc != PRB_INV) tb_error("the lost socket's read took the line before the RD_EXCL");
      first_seen = 1;
      if (q == LOST) lost_probed = 1;
    end
  end
  if (holds(OWNER, line)) tb_error("socket 2 never gave up its line");
  wait_cycles(30);
  if (lost_probed) tb_error("the probe to socket 1 left without a credit");
  if (outst[REQUESTER].size() != 1 || holds(REQUESTER, line))
    tb_error("the RD_EXCL was answered before socket 1 was lost");

  // the loss
  if (kind == "timeout") begin
    count = 0;
    start = cycle;
    while (count == 0 && cycle - start < 3000) read_class(ERR_PROBE_TIMEOUT, count);
    if (count == 0) tb_error("no timeout of socket 1");
    give_up_socket(LOST, 0);
    apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
    expect_error_log(ERR_PROBE_TIMEOUT, 1, "probe target timed out");
    link_cfg[REQUESTER].rsp_depth = 4;
  end else begin
    lose_link(LOST, 0, owned);
    wait_cycles(20);
    expect_error_log(ERR_LINK_DOWN, 1, "probe target lost");
  end
  link_cfg[LOST].prb_depth = 4;

  // The read is answered with the owner's dirty line, unpoisoned. The lost socket's read, which the
  // home serves next, leaves the requester in O.
  wait_ports(1 << REQUESTER);
  if (!read_status[REQUESTER].exists(longint'(line))) tb_error("the RD_EXCL got no data after the loss");
  else if (read_status[REQUESTER][longint'(line)] != STS_OK)
    tb_error($sformatf("the RD_EXCL got status %0d, expected OK from the dirty answer",
                       read_status[REQUESTER][longint'(line)]));
  if (!holds(REQUESTER, line) || caches[REQUESTER][line].data !== owner_value)
    tb_error("the requester does not hold the owner's line");

  wait_busy_clear("removal of socket 1");
  expect_socket_en(8'hfd, "probe target lost");
  if (sync_flood_req) tb_error("sync flood raised while it is not enabled");
  step(READER, OP_NC_READ, line);
  link_down[LOST] = 0;
  link_discard[LOST] = 0;
  idle_mask = 8'hfd;
endtask

// A socket holds a line in M and stops answering probes. A broadcast NC_READ of the line is answered
// STS_POISON once the socket's probe wait times out, and the home writes the line poisoned, because
// no socket answered keeping the line. The read is answered before the test has seen the timeout, so
// the model still shows the lost socket's copy at that time and must go by the answers alone. The line
// is first written whole, so that only the read's write can have poisoned it.
task automatic t_ras2_lost_owner_unreported();
  localparam int WRITER = 3;
  localparam int LOST = 5;
  localparam int READER = 2;
  localparam int CHECKER = 4;
  lineaddr_t line;
  longint start;
  int count;
  configure_map();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  line = L(1350);
  do_nc_write(WRITER, line, pattern(60), '1, 0, 1);
  wait_ports(1 << WRITER);
  step_store(LOST, line, 61);
  if (cache_state(LOST, line) != CST_M) tb_error("socket 5 does not hold the line in M");

  // the read, answered once socket 5 has timed out
  apb.write_ok(TB_REG_TIMEOUT, 32'h4 << TB_TIMEOUT_PROBE_LSB);
  sock_cfg[LOST].mute_probes = 1;
  read_status[READER].delete(longint'(line));
  do_op(READER, OP_NC_READ, line);
  wait_ports(1 << READER);
  if (!read_status[READER].exists(longint'(line))) tb_error("the read got no data");
  else if (read_status[READER][longint'(line)] != STS_POISON)
    tb_error($sformatf("the read got status %0d, expected POISON", read_status[READER][longint'(line)]));
  if (!holds(LOST, line)) tb_error("the model no longer shows the lost socket's copy");

  // the timeout is seen and reported
  count = 0;
  start = cycle;
  while (count == 0 && cycle - start < 3000) read_class(ERR_PROBE_TIMEOUT, count);
  if (count == 0) tb_error("no timeout of socket 5");
  give_up_socket(LOST, 0);
  apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
  sock_cfg[LOST].mute_probes = 0;
  expect_error_log(ERR_PROBE_TIMEOUT, 1, "owner timed out");
  wait_busy_clear("removal of socket 5");
  expect_socket_en(8'hdf, "owner timed out");
  if (sync_flood_req) tb_error("sync flood raised while it is not enabled");

  // the line was written poisoned, and a later read returns the poison
  drain_memory();
  expect_memory_poison(line, 1, "read that a lost owner owed an answer");
  step(CHECKER, OP_NC_READ, line);
  link_discard[LOST] = 0;
  idle_mask = 8'hdf;
endtask

// A socket's write-back reaches the home and the socket's link falls at once, so the home picks the
// write-back from its REQ buffer within a cycle or two of the loss. The write-back left the buffer
// before the loss when its REQ credit is returned by the edge on which the loss takes effect (one
// edge after link_up is first sampled low), and the line is then written poisoned. A credit returned
// on the next edge may belong to either case, and a later one to a dropped request, which writes
// nothing. +DELAY gives the cycles between the flit and the fall.
task automatic t_ras2_lost_writeback_pick();
  localparam int LOST = 6;
  localparam int READER = 2;
  lineaddr_t owned[$];
  lineaddr_t line;
  longint fall;
  longint credit;
  int delay;
  if (!$value$plusargs("DELAY=%d", delay)) delay = 0;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  line = L(1360);
  step_store(LOST, line, 70);
  if (cache_state(LOST, line) != CST_M) tb_error("socket 6 does not hold the line in M");
  drain_memory();

  // the write-back, and the fall of the link
  do_op(LOST, OP_EVICT, line);
  wait_req_flit(LOST);
  fall = -1;
  credit = -1;
  for (int i = 0; i < delay; i++) begin
    @(posedge clk);
    if (credit < 0 && req_in_credit[LOST]) credit = cycle;
  end
  lose_link(LOST, 0, owned);
  for (int i = 0; i < 20; i++) begin
    @(posedge clk);
    if (fall < 0 && !link_up[LOST]) fall = cycle;
    if (credit < 0 && req_in_credit[LOST]) credit = cycle;
  end
  if (fall < 0) tb_error("link_up of port 6 did not fall");
  $display("%0d write-back credit at %0d, link_up first sampled low at %0d", cycle, credit, fall);

  wait_cycles(50);
  expect_error_log(ERR_LINK_DOWN, 1, "writer lost with a write-back in flight");
  wait_busy_clear("removal of socket 6");
  expect_socket_en(8'hbf, "writer lost with a write-back in flight");
  drain_memory();
  if (credit >= 0 && credit <= fall + 1) expect_memory_poison(line, 1, "write-back picked before the loss");
  else if (credit < 0 || credit > fall + 2) expect_memory_poison(line, 0, "write-back dropped at the loss");
  step(READER, OP_NC_READ, line);
  link_down[LOST] = 0;
  idle_mask = 8'hbf;
endtask

// Port 0's RD_EXCL of a line that waits in the write buffer is served without a memory read, and
// port 3's RD_EXCL of the line then takes the same tracker index over. Its probes leave in one cycle,
// and port 0, which was not a target of the first transaction, answers with its dirty line. Socket 7
// holds its answer and its link falls, so only the dirty answer keeps the read from the poison of the
// loss. The answer must count although the probes to the lower ports were sent in the same cycle as
// the first probe that shows a new transaction on the index.
task automatic t_ras2_probe_index_reuse();
  localparam int LOST = 7;
  lineaddr_t owned[$];
  lineaddr_t line;
  line_t owner_value;
  prb_msg_t probe;
  longint start;
  int first_index;
  int second_index;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  line = L(1370);
  read_status[3].delete(longint'(line));

  // the line stays in the write buffer while write addresses are held
  mem_cfg.aw_ready_pct = 0;
  do_nc_write(4, line, pattern(80), '1, 0, 1);
  wait_ports(1 << 4);
  first_index = -1;
  do_store(0, line, pattern(81));
  start = cycle;
  while (first_index < 0 && cycle - start < 2000) begin
    @(posedge clk);
    probe = unpack_prb(prb_out_flit[1*PRB_W+:PRB_W]);
    if (prb_out_valid[1] && probe.line == line) first_index = int'(probe.htag);
  end
  wait_ports(1 << 0);
  if (cache_state(0, line) != CST_M) tb_error("port 0 does not hold the line in M");
  owner_value = golden_get(line);

  // the second read, whose probe to socket 7 is not answered
  sock_cfg[LOST].mute_probes = 1;
  second_index = -1;
  do_op(3, OP_RD_EXCL, line);
  start = cycle;
  while (holds(0, line) && cycle - start < 2000) begin
    @(posedge clk);
    probe = unpack_prb(prb_out_flit[1*PRB_W+:PRB_W]);
    if (prb_out_valid[1] && probe.line == line) second_index = int'(probe.htag);
  end
  if (holds(0, line)) tb_error("port 0 never gave up its line");
  if (first_index < 0 || second_index != first_index)
    tb_error($sformatf("the second read took index %0d, the first %0d, so the case is not reached", second_index,
                       first_index));
  wait_cycles(30);
  if (outst[3].size() != 1) tb_error("the second read was answered before socket 7 was lost");

  lose_link(LOST, 0, owned);
  sock_cfg[LOST].mute_probes = 0;
  mem_cfg.aw_ready_pct = 100;
  wait_ports(1 << 3);
  if (!read_status[3].exists(longint'(line))) tb_error("the second read got no data");
  else if (read_status[3][longint'(line)] != STS_OK)
    tb_error($sformatf("the second read got status %0d, expected OK from the dirty answer",
                       read_status[3][longint'(line)]));
  if (!holds(3, line) || caches[3][line].data !== owner_value) tb_error("port 3 does not hold port 0's line");
  wait_cycles(50);
  expect_error_log(ERR_LINK_DOWN, 1, "target lost after a dirty answer");
  wait_busy_clear("removal of socket 7");
  expect_socket_en(8'h7f, "target lost after a dirty answer");
  link_down[LOST] = 0;
  idle_mask = 8'h7f;
endtask

task automatic run_ras2_test(string name, output bit found);
  found = 1;
  case (name)
    "ras2_probe_after_loss": t_ras2_probe_after_loss();
    "ras2_upgrade_lost_after_data": t_ras2_upgrade_lost_after_data();
    "ras2_uerr_broadcast_lost": t_ras2_uerr_broadcast_lost();
    "ras2_removal_grant_uerr": t_ras2_removal_grant_uerr();
    "ras2_loss_sweep_uerr": t_ras2_loss_sweep_uerr();
    "ras2_loss_uerr_before_sweep": t_ras2_loss_uerr_before_sweep();
    "ras2_lost_writer_owed": t_ras2_lost_writer_owed();
    "ras2_lost_acks_buffered": t_ras2_lost_acks_buffered();
    "ras2_lost_target_dirty": t_ras2_lost_target_dirty();
    "ras2_lost_owner_unreported": t_ras2_lost_owner_unreported();
    "ras2_lost_writeback_pick": t_ras2_lost_writeback_pick();
    "ras2_probe_index_reuse": t_ras2_probe_index_reuse();
    default: found = 0;
  endcase
endtask
