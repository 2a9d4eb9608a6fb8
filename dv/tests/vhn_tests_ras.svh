// a response flit placed straight on a port's link, outside the socket model
task automatic inject_rsp(int p, logic [3:0] opc, int htag, bit with_data, line_t data, longint due);
  rsp_msg_t m;
  flit_t f;
  m = '{default: '0};
  m.opc = opc;
  m.htag = htag[HTAG_W-1:0];
  m.has_data = with_data;
  f = '{default: '0};
  f.hdr = pack_rsp(m);
  f.data = data;
  f.mask = with_data ? '1 : '0;
  f.due = due;
  rsp_txq[p].push_back(f);
endtask

function automatic int class_of(logic [31:0] words[ERR_CLASS_REGS], logic [3:0] code);
  return int'(words[(code - 1) / 2][((code - 1) % 2)*16+:16]);
endfunction

task automatic read_classes(output logic [31:0] words[ERR_CLASS_REGS]);
  for (int r = 0; r < ERR_CLASS_REGS; r++) apb.read_ok(REG_ERR_CLASS_BASE + 12'(4 * r), words[r]);
endtask

task automatic expect_log(logic [1:0] status, logic [3:0] code, int addr, int port, string what);
  logic [31:0] v;
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[1:0] != status) tb_error($sformatf("%s: ERR_STATUS %h, expected %b", what, v, status));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != code) tb_error($sformatf("%s: error code %0d, expected %0d", what, v[3:0], code));
  if (port >= 0 && v[ERR_INFO_PORT_LSB+:PORT_W] != port[PORT_W-1:0])
    tb_error($sformatf("%s: ERR_INFO port %0d, expected %0d", what, v[ERR_INFO_PORT_LSB+:PORT_W], port));
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (addr >= 0 && v != 32'(addr)) tb_error($sformatf("%s: error address %h, expected %h", what, v, addr));
endtask

// partial writes and atomics on a poisoned line write it back poisoned; a full write cleans it
task automatic t_ras_poison_merge();
  longint ln[4];
  configure_map();
  for (int i = 0; i < 4; i++) ln[i] = sys_to_local(L(40 + i));
  for (int i = 0; i < 4; i++) mem_poison[ln[i]] = 1;
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  do_nc_write(1, L(40), pattern(41), 64'h0000_0000_ffff_0000, 0, 0);
  do_atomic(2, addr_of(L(41)) + 8, AOP_ADD, 1, 64'd5);
  do_nc_write(3, L(42), pattern(43), 64'h1, 1, 0);
  do_nc_write(4, L(43), pattern(44), '1, 0, 1);
  wait_idle();
  drain_memory();
  for (int i = 0; i < 3; i++)
    if (!mem_poison.exists(ln[i])) tb_error($sformatf("line %0d lost its poison in a merge", 40 + i));
  if (mem_poison.exists(ln[3])) tb_error("a full-line write left its line poisoned");

  // reads see the poison that the merges kept, in both modes
  step(5, OP_NC_READ, L(40));
  step(6, OP_LOAD, L(41));
  enter_directed();
  do_atomic(0, addr_of(L(42)), AOP_SWAP, 0, 64'd9);
  wait_idle();
  drain_memory();
  if (!mem_poison.exists(ln[2])) tb_error("an atomic in directed mode cleaned a poisoned line");
  step(7, OP_NC_READ, L(43));
  mem_poison.delete();
endtask

// stray data responses on three ports in the same cycles, for every index, while reads wait on a
// slow memory; none may reach a live transaction's data slot, and every one is counted
task automatic t_ras_unexpected();
  logic [31:0] v;
  logic [31:0] classes[ERR_CLASS_REGS];
  longint due;
  int sent;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  mem_cfg.rd_lat_min = 400;
  mem_cfg.rd_lat_max = 400;
  for (int i = 0; i < 8; i++) do_op(i % 4, OP_LOAD, L(600 + i));
  wait_cycles(150);
  due = cycle + 5;
  sent = 0;
  for (int t = 0; t < TRK_N; t++)
    for (int p = 5; p < 8; p++) begin
      inject_rsp(p, RSP_PRB_ACK_DATA, t, 1, pattern(7000 + t), due);
      sent++;
    end
  wait_idle();
  mem_cfg.rd_lat_min = 20;
  mem_cfg.rd_lat_max = 20;
  for (int i = 0; i < 8; i++) step(4 + i % 4, OP_NC_READ, L(600 + i));

  // dataless answers reach the probe engine and the tracker on all eight lanes in one cycle
  due = cycle + 5;
  for (int t = 0; t < 4; t++)
    for (int p = 0; p < NUM_PORTS; p++) begin
      inject_rsp(p, (p < 4) ? RSP_PRB_ACK : RSP_COMP_ACK, 3 * t + p, 0, '0, due);
      sent++;
    end
  wait_idle();

  read_classes(classes);
  if (class_of(classes, ERR_UNEXPECTED) != sent)
    tb_error($sformatf("%0d unexpected responses counted, %0d sent", class_of(classes, ERR_UNEXPECTED), sent));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 16'(sent)) tb_error($sformatf("ERR_COUNT %0d, expected %0d", v[15:0], sent));
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[2:0] != 3'b101) tb_error($sformatf("ERR_STATUS %h, expected valid and overflow", v));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_UNEXPECTED) tb_error($sformatf("error code %0d, expected ERR_UNEXPECTED", v[3:0]));
  if (v[ERR_INFO_PORT_LSB+:PORT_W] < 5) tb_error($sformatf("ERR_INFO port %0d", v[ERR_INFO_PORT_LSB+:PORT_W]));
endtask

// the log keeps the first error, sets the overflow, counts by class and clears under traffic
task automatic t_ras_error_log();
  logic [31:0] v;
  logic [31:0] classes[ERR_CLASS_REGS];
  bit err;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.read_ok(REG_TIMEOUT, v);
  if (v != 32'h000f_ff04) tb_error($sformatf("TIMEOUT %h after reset", v));

  // one error, no overflow, no interrupt until enabled
  step(1, OP_LOAD, unmapped(1));
  expect_log(2'b01, ERR_DECODE, -1, -1, "first decode error");
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[ERR_STATUS_OVERFLOW_BIT]) tb_error("overflow set after one error");
  if (irq_error) tb_error("irq_error high while CTRL.IRQ_EN is clear");
  apb.write_ok(REG_CTRL, 32'h1);
  wait_cycles(2);
  if (!irq_error) tb_error("irq_error low with an error logged and CTRL.IRQ_EN set");
  apb.write_ok(REG_CTRL, 32'h0);
  wait_cycles(2);
  if (irq_error) tb_error("irq_error high after CTRL.IRQ_EN was cleared");

  // a second error of another class keeps the first and sets the overflow
  apb.write_ok(REG_CMD, {16'd0, 12'd0, 4'd9});
  wait_cycles(4);
  expect_log(2'b01, ERR_DECODE, -1, -1, "after a refused command");
  apb.read_ok(REG_ERR_STATUS, v);
  if (!v[ERR_STATUS_OVERFLOW_BIT]) tb_error("overflow clear after a second error");
  read_classes(classes);
  if (class_of(classes, ERR_DECODE) != 1 || class_of(classes, ERR_REFUSED) != 1)
    tb_error($sformatf("class counts %h %h %h %h %h", classes[0], classes[1], classes[2], classes[3], classes[4]));
  apb.write(REG_ERR_CLASS_BASE, 32'h0, err);
  if (!err) tb_error("write to a class count accepted");

  // clears while decode errors keep arriving: the log is never left stale and counts restart
  for (int i = 0; i < 24; i++) do_op(2 + i % 3, OP_LOAD, unmapped(10 + i));
  for (int i = 0; i < 6; i++) begin
    wait_cycles(7 * i + 3);
    apb.write_ok(REG_ERR_CLEAR, 32'h1);
  end
  wait_idle();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  wait_cycles(4);
  apb.read_ok(REG_ERR_STATUS, v);
  if (v != 0) tb_error($sformatf("ERR_STATUS %h after a final clear", v));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v != 0) tb_error($sformatf("ERR_COUNT %h after a final clear", v));
  read_classes(classes);
  foreach (classes[r]) if (classes[r] != 0) tb_error($sformatf("class count word %0d %h after a clear", r, classes[r]));
  step(3, OP_LOAD, unmapped(50));
  expect_log(2'b01, ERR_DECODE, -1, -1, "after the clears");
  read_classes(classes);
  if (class_of(classes, ERR_DECODE) != 1) tb_error($sformatf("decode count %0d after one more error", class_of(classes, ERR_DECODE)));
endtask

// short timeouts: tick every 16 cycles, a wait expires on its fourth tick
localparam logic [31:0] SHORT_TIMEOUT = 32'h0004_4440;

// a socket that holds its probe answers times out, and the transaction completes without it
task automatic t_ras_timeout_probe();
  logic [31:0] v;
  logic [31:0] classes[ERR_CLASS_REGS];
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  step(1, OP_LOAD, L(700));
  apb.write_ok(REG_TIMEOUT, SHORT_TIMEOUT);
  link_cfg[5].rsp_hold = 1;

  // the read was looked up in broadcast mode and socket 5 owed it an answer, so its line is poisoned
  do_op(2, OP_LOAD, L(701));
  wait_req_flit(2);
  expect_poison_for(2, L(701));
  wait_ports(1 << 2);
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 5, 5, "probe timeout");
  if (sync_flood_req) tb_error("sync flood raised while it is not enabled");

  // the lost socket's late answers are dropped, and traffic goes on without it
  link_cfg[5].rsp_hold = 0;
  idle_mask = 8'hdf;
  for (int i = 0; i < 8; i++) if (i != 5) step(i, OP_LOAD, L(702 + i));
  step_store(3, L(700), 7);
  step(4, OP_LOAD, L(700));
  idle_mask = '1;

  // the late answers count as unexpected once the socket has been removed
  read_classes(classes);
  if (class_of(classes, ERR_PROBE_TIMEOUT) != 1)
    tb_error($sformatf("%0d timeouts counted, expected one", class_of(classes, ERR_PROBE_TIMEOUT)));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 16'(class_of(classes, ERR_PROBE_TIMEOUT) + class_of(classes, ERR_UNEXPECTED)))
    tb_error($sformatf("ERR_COUNT %0d, expected the timeout and unexpected answers only", v[15:0]));
endtask

// requesters that never send the data they were pulled for time out; a full-line write and an
// atomic from them are not performed
task automatic t_ras_timeout_pull();
  logic [31:0] classes[ERR_CLASS_REGS];
  configure_map();
  step_store(0, L(720), 1);
  step(0, OP_EVICT, L(720));
  step_store(0, L(722), 2);
  step(0, OP_EVICT, L(722));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_TIMEOUT, SHORT_TIMEOUT);
  link_cfg[4].rsp_hold = 1;
  link_cfg[3].rsp_hold = 1;
  do_nc_write(4, L(720), pattern(721), '1, 0, 1);
  do_atomic(3, addr_of(L(722)) + 16, AOP_AND, 1, 64'd0);
  wait_cycles(400);
  expect_log(2'b11, ERR_PROBE_TIMEOUT, -1, -1, "pull timeout");
  read_classes(classes);
  if (class_of(classes, ERR_PROBE_TIMEOUT) != 2)
    tb_error($sformatf("%0d timeouts counted, expected 2", class_of(classes, ERR_PROBE_TIMEOUT)));

  // the sockets are treated as gone; each owed the other's transaction a probe answer, so both lines
  // are poisoned
  for (int p = 3; p < 5; p++) begin
    give_up_socket(p, 0);
    link_cfg[p].rsp_hold = 0;
  end
  step(1, OP_NC_READ, L(720));
  step(2, OP_LOAD, L(722));
  step(5, OP_LOAD, L(721));
endtask

// a port that gets no probe credits back times out
task automatic t_ras_timeout_credit();
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_TIMEOUT, SHORT_TIMEOUT);
  apb.write_ok(REG_CTRL, 32'h1);
  link_cfg[6].credit_pct = 0;

  // reads whose probe to socket 6 never got a credit may be poisoned or not; irq_error shows the loss
  for (int i = 0; i < 12; i++) do_op(1 + i % 3, OP_LOAD, L(740 + i));
  idle_mask = 8'hbf;
  wait_idle();
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 6, 6, "credit timeout");
  link_cfg[6].credit_pct = 100;
  for (int i = 0; i < 4; i++) step(2, OP_NC_READ, L(740 + i));
  idle_mask = '1;
endtask

// with sync flood enabled a fatal error stops memory writes and probes and holds the log
task automatic t_ras_sync_flood();
  logic [31:0] v;
  longint aw_before;
  longint prb_before;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'h2);
  step_store(1, L(760), 3);
  apb.write_ok(REG_TIMEOUT, SHORT_TIMEOUT);
  link_cfg[5].rsp_hold = 1;
  do_op(2, OP_LOAD, L(761));
  wait_req_flit(2);
  expect_poison_for(2, L(761));
  wait_ports(1 << 2);
  if (!sync_flood_req) tb_error("sync_flood_req low after a timeout with CTRL.SYNC_FLOOD_EN set");
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_SYNC_FLOOD_BIT]) tb_error("STATUS.SYNC_FLOOD clear");
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 5, 5, "sync flood");

  // nothing more leaves for memory or the sockets
  wait_cycles(20);
  aw_before = stat_aw;
  prb_before = stat_prb_out;
  do_nc_write(3, L(762), pattern(763), '1, 1, 1);
  do_op(4, OP_LOAD, L(760));
  wait_cycles(2000);
  if (stat_aw != aw_before) tb_error($sformatf("%0d AXI writes after sync flood", stat_aw - aw_before));
  if (stat_prb_out != prb_before) tb_error($sformatf("%0d probes after sync flood", stat_prb_out - prb_before));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_SYNC_FLOOD_BIT]) tb_error("sync flood dropped by a log clear");

  // every command is refused after a sync flood
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_BROADCAST});
  wait_cycles(4);
  apb.read_ok(REG_CMD_STATUS, v);
  if (!v[CMDST_REFUSED_BIT]) tb_error("a command was accepted after a sync flood");
  expect_log(2'b01, ERR_REFUSED, -1, -1, "command after a sync flood");

  // the home stays held until reset; the testbench restarts it to end the test
  link_cfg[5].rsp_hold = 0;
  reset_home(10);
  configure_map();
  step(2, OP_LOAD, L(764));
endtask

// a socket that never answers its flush-cache probe times out: warm-up ends in broadcast mode, and
// a removal goes on without the answer
task automatic t_ras_flush_timeout();
  logic [1:0] mode;
  bit ok;
  longint start;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_TIMEOUT, SHORT_TIMEOUT);

  // warm-up: the flush wait counts PROBE in units of 256 ticks of 16 cycles
  sock_cfg[7].flush_hold = 1;
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  start = cycle;
  apb.poll(REG_ERR_STATUS, 32'h1, 32'h1, 40000, ok);
  if (!ok) tb_error("no timeout of a flush done held in warm-up");
  if (cycle - start < 3 * 256 * 16) tb_error($sformatf("flush timeout after %0d cycles", cycle - start));
  give_up_socket(7, 0);
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  if (!ok) tb_error("warm-up still busy after the flush timeout");
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after a flush timeout in warm-up, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 7, 7, "flush timeout in warm-up");
  expect_socket_en(8'h7f, "flush timeout in warm-up");
  sock_cfg[7].flush_hold = 0;
  for (int i = 0; i < 7; i++) step(i, OP_LOAD, L(900 + i));

  // removal in directed mode: the socket writes its lines back but holds its answer
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  enter_directed();
  step_store(5, L(950), 5);
  sock_cfg[5].random_en = 0;
  sock_cfg[5].flush_hold = 1;
  socket_remove_begin(5);
  apb.write_ok(REG_CMD, {16'd5, 12'd0, CMD_REMOVE_SOCKET});
  apb.poll(REG_ERR_STATUS, 32'h1, 32'h1, 40000, ok);
  if (!ok) tb_error("no timeout of a flush done held in a removal");
  give_up_socket(5, 1);
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 40000, ok);
  if (!ok) tb_error("removal still busy after the flush timeout");
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 5, 5, "flush timeout in a removal");
  expect_socket_en(8'h5f, "flush timeout in a removal");
  sock_cfg[5].flush_hold = 0;
  step(1, OP_LOAD, L(950));
  step(2, OP_LOAD, L(951));
endtask

// an upgrade looked up in broadcast mode whose requester is lost before its data step writes its
// line poisoned, because the requester may have held the line in O
task automatic t_ras_upgrade_lost();
  lineaddr_t owned[$];
  lineaddr_t x;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  x = L(780);
  step(3, OP_LOAD, x);
  step(4, OP_LOAD, x);
  if (cache_state(3, x) != CST_S) tb_error("the line is not shared before the upgrade");

  // socket 4 holds its probe answer, so the upgrade is still collecting answers when socket 3 goes
  link_cfg[4].rsp_hold = 1;
  do_op(3, OP_STORE, x);
  wait_req_flit(3);
  wait_cycles(100);
  lose_link(3, 0, owned);
  link_cfg[4].rsp_hold = 0;
  wait_ports(8'hf7, 2000);
  expect_error_log(ERR_LINK_DOWN, 1, "link down under an upgrade");
  drain_memory();
  if (!mem_poison.exists(sys_to_local(x))) tb_error("line of an upgrade whose requester was lost was not written poisoned");
  do_op(5, OP_NC_READ, x);
  wait_req_flit(5);
  expect_poison_for(5, x);
  wait_ports(8'h20);
  link_down[3] = 0;
  idle_mask = '1;
endtask

// The requester of a read, upgrade or write is lost while its transaction holds dirty data that socket
// 6 gave up: either the answer arrives after the loss (+AT=probe), or the data response or pull waits
// in egress for a credit when the loss comes (+AT=response). The data must reach memory unpoisoned, and
// a read from another port must return it. In directed mode and after warm-up the entry of a read for
// ownership lists the lost requester as owner, so its removal poisons the line. An eviction (+OP=evict,
// directed mode with one way) is taken by the requester's miss, and the victim's owner answers it. With
// +OWNER_LOST=1 socket 6 is lost too before it answers, in broadcast mode, and the poisoned line must
// reach memory instead.
task automatic t_ras_lost_dirty();
  localparam int OWNER = 6;
  localparam int REQUESTER = 7;
  localparam int READER = 1;
  localparam int HELD = 5;
  string op;
  string mode;
  string kind;
  string at;
  lineaddr_t x;
  lineaddr_t target;
  lineaddr_t owned[$];
  line_t owner_value;
  logic [1:0] now;
  logic [2:0] prior;
  longint start;
  int count;
  int k;
  bit directed;
  bit listed;
  bit got;
  bit takes_line;
  int owner_lost;
  if (!$value$plusargs("OWNER_LOST=%d", owner_lost)) owner_lost = 0;
  if (!$value$plusargs("OP=%s", op)) op = "excl";
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  if (!$value$plusargs("KIND=%s", kind)) kind = "link";
  if (!$value$plusargs("AT=%s", at)) at = "response";
  configure_map();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  directed = mode == "directed";
  listed = mode != "broadcast";
  takes_line = op == "excl" || op == "upgrade";
  if (op == "evict") expect_command(CMD_SET_WAYS, 16'h0001);
  if (directed) enter_directed();

  // warm-up is kept running by a socket that holds its flush answer
  if (mode == "warmup") begin
    sock_cfg[HELD].flush_hold = 1;
    mode_uncertain = 1;
    mode_epoch++;
    apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
    apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, got);
    if (!got) tb_error("mode never read warm-up");
    wait_cycles(3000);
  end

  // socket 6 holds the line dirty, shared with the requester for an upgrade
  x = op == "evict" ? set_line(3, 0) : L(1500);
  target = op == "evict" ? set_line(3, 1) : x;
  step_store(OWNER, x, 9100);
  if (op == "upgrade") begin
    step(REQUESTER, OP_LOAD, x);
    if (cache_state(REQUESTER, x) != CST_S) tb_error("the requester does not share the line before its upgrade");
  end
  if (!(cache_state(OWNER, x) inside {CST_M, CST_O})) tb_error("socket 6 does not hold the line dirty");
  owner_value = golden_get(x);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // no response credits are left at the requester's port, so its data response stays in egress
  if (at == "response") begin
    link_cfg[REQUESTER].rsp_depth = 0;
    k = 0;
    while (g_port[REQUESTER].link.rsp_home_credits > 0 && k < 8) begin
      step(REQUESTER, OP_NC_READ, L(1510 + k));
      k++;
    end
    if (g_port[REQUESTER].link.rsp_home_credits > 0) tb_error("the requester's port still has response credits");
    if (kind == "timeout") apb.write_ok(TB_REG_TIMEOUT, 32'h4 << TB_TIMEOUT_CREDIT_LSB);
  end

  // for a timeout at the probe, an acknowledgment that the requester withholds times out
  if (at == "probe" && kind == "timeout") begin
    apb.write_ok(TB_REG_TIMEOUT, 32'h4 << TB_TIMEOUT_PULL_LSB);
    sock_cfg[REQUESTER].mute_acks = 1;
    do_op(REQUESTER, OP_NC_READ, L(1520));
    got = 0;
    start = cycle;
    while (!got && cycle - start < 2000) begin
      @(posedge clk);
      if (rsp_out_valid[REQUESTER] && unpack_rsp(rsp_out_hdr[REQUESTER*RSP_HDR_W+:RSP_HDR_W]).opc == RSP_DATA) got = 1;
    end
    if (!got) tb_error("the read whose acknowledgment is withheld got no data");
  end

  // the request, and the owner's answer
  link_cfg[OWNER].rsp_hold = at == "probe" || owner_lost != 0;
  prior = cache_state(OWNER, x);
  sock_cfg[REQUESTER].mute_pulls = op == "partial" || op == "full" || op == "atomic";
  case (op)
    "shared": do_op(REQUESTER, OP_LOAD, x);
    "partial": do_nc_write(REQUESTER, x, pattern(9200), 64'h00ff_00ff_00ff_00ff, 0, 0);
    "full": do_nc_write(REQUESTER, x, pattern(9200), '1, 0, 1);
    "atomic": do_atomic(REQUESTER, addr_of(x) + 8, AOP_ADD, 1, 64'd7);
    default: do_op(REQUESTER, OP_STORE, target);
  endcase
  start = cycle;
  while (cache_state(OWNER, x) == prior && cycle - start < 3000) @(posedge clk);
  if (cache_state(OWNER, x) == prior) tb_error("socket 6 never took the probe");
  if (owner_lost != 0) begin
    wait_cycles(10);
    lose_link(OWNER, listed, owned);
  end
  wait_cycles(at == "response" ? 60 : 10);

  // the loss
  if (kind == "timeout") begin
    count = 0;
    start = cycle;
    while (count == 0 && cycle - start < 3000) read_class(ERR_PROBE_TIMEOUT, count);
    if (count == 0) tb_error("no timeout of the requester");
    give_up_socket(REQUESTER, listed);
    expect_error_log(ERR_PROBE_TIMEOUT, 1, "requester timed out with dirty data collected");
  end else begin
    lose_link(REQUESTER, listed, owned);
    wait_cycles(20);
    expect_error_log(ERR_LINK_DOWN, !directed, "requester lost with dirty data collected");
  end
  link_cfg[OWNER].rsp_hold = 0;
  sock_cfg[REQUESTER].mute_acks = 0;
  sock_cfg[REQUESTER].mute_pulls = 0;
  link_cfg[REQUESTER].rsp_depth = 4;
  apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);

  // Warm-up ends in directed mode, because the lost socket had answered its flush. Its entry was filled
  // in warm-up, so its removal then poisons the line as in directed mode.
  if (mode == "warmup") begin
    sock_cfg[HELD].flush_hold = 0;
    wait_busy_clear("warm-up with a lost requester");
    read_mode(now);
    if (now != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up with a lost requester, expected directed", now));
    ref_mode = MODE_DIRECTED;
    mode_uncertain = 0;
  end
  expect_socket_en(owner_lost != 0 ? 8'h3f : 8'h7f, "requester lost with dirty data collected");
  wait_busy_clear("removal of the lost requester");
  wait_ports(owner_lost != 0 ? 8'h3f : 8'h7f);
  drain_memory();

  // socket 6 gave its copy up to the lost transaction, so memory holds the only one
  if (op != "shared" || !holds(OWNER, x)) begin
    if ((listed && takes_line) || owner_lost != 0) begin
      expect_memory_poison(x, 1, "line listed as owned by the lost requester");
    end else begin
      expect_memory_poison(x, 0, "dirty data of a lost requester's transaction");
      if (mem_read(sys_to_local(x)) !== owner_value)
        tb_error("memory does not hold the dirty data that the lost requester's transaction collected");
    end
  end
  do_op(READER, OP_NC_READ, x);
  wait_req_flit(READER);
  if ((listed && takes_line) || owner_lost != 0) expect_poison_for(READER, x);
  wait_ports(1 << READER);
  link_down[REQUESTER] = 0;
  link_discard[REQUESTER] = 0;
  link_down[OWNER] = 0;
  idle_mask = '1;
endtask

// A write-back gives its data to a read's probe, an atomic then writes the line, and the writer's
// link falls while the write-back waits for its pull. Only outside directed mode is the line poisoned.
task automatic t_ras_lost_given_writeback();
  localparam int WRITER = 2;
  localparam int READER = 4;
  localparam int ATOMIC_PORT = 0;
  localparam int CHECKER = 5;
  string mode;
  lineaddr_t x;
  lineaddr_t owned[$];
  line_t value;
  bit directed;
  if (!$value$plusargs("MODE=%s", mode)) mode = "directed";
  configure_map();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  directed = mode == "directed";
  if (directed) enter_directed();

  // the write-back is held on the link while a read probes the writer
  x = L(1600);
  step_store(WRITER, x, 9300);
  link_cfg[WRITER].req_hold = 1;
  sock_cfg[WRITER].mute_pulls = 1;
  do_op(WRITER, OP_EVICT, x);
  wait_cycles(20);
  step(READER, OP_LOAD, x);
  do_atomic(ATOMIC_PORT, addr_of(x) + 8, AOP_ADD, 1, 64'd7);
  wait_ports(1 << ATOMIC_PORT);
  value = golden_get(x);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // the write-back reaches the home and waits for its pull
  link_cfg[WRITER].req_hold = 0;
  wait_cycles(200);
  lose_link(WRITER, directed, owned);
  wait_cycles(20);
  expect_error_log(ERR_LINK_DOWN, !directed, "writer lost with its write-back given to a probe");
  sock_cfg[WRITER].mute_pulls = 0;
  expect_socket_en(8'hfb, "writer lost with its write-back given to a probe");
  wait_busy_clear("removal of the lost writer");
  wait_ports(8'hfb);
  drain_memory();

  // the atomic's result stays in memory in directed mode
  expect_memory_poison(x, !directed, "line of a lost write-back whose data a probe took");
  if (directed && mem_read(sys_to_local(x)) !== value)
    tb_error("memory does not hold the atomic's result after the lost write-back");
  step(CHECKER, OP_NC_READ, x);
  link_down[WRITER] = 0;
  idle_mask = '1;
endtask

// partial writes and atomics from the other sockets on the lines that a lost owner left
// poisoned in directed mode; each merge reads the line that the removal wrote
task automatic t_ras_lost_owner_merge();
  lineaddr_t owned[$];
  int count;
  configure_map();
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  for (int i = 0; i < 8; i++) step_store(7, L(880 + i), 880 + i);
  wait_idle();
  lose_link(7, 1, owned);
  wait_cycles(300);
  expect_error_log(ERR_LINK_DOWN, 0, "owner lost before the merges");
  wait_cycles(2000);
  quiesce();
  expect_poisoned(owned, "owner lost before the merges");
  if (owned.size() < 4) tb_error($sformatf("port 7 owned %0d lines when its link fell", owned.size()));

  // one merge of each kind per line, from different ports, then the same again at once
  count = (owned.size() < 4) ? owned.size() : 4;
  for (int i = 0; i < count; i++) begin
    case (i)
      0: do_nc_write(1, owned[i], pattern(890), 64'h0000_0000_ffff_0000, 0, 0);
      1: do_atomic(2, addr_of(owned[i]) + 8, AOP_ADD, 1, 64'd5);
      2: do_atomic(3, addr_of(owned[i]) + 4, AOP_CAS, 0, 64'd0, 64'd12);
      default: do_atomic(4, addr_of(owned[i]) + 16, AOP_SWAP, 1, 64'h1234_5678_9abc_def0);
    endcase
  end
  wait_idle();
  for (int i = 0; i < count; i++) do_atomic(5 + i % 2, addr_of(owned[i]) + 32, AOP_XOR, 1, 64'hff);
  wait_idle();
  drain_memory();
  for (int i = 0; i < count; i++)
    if (!mem_poison.exists(sys_to_local(owned[i])))
      tb_error($sformatf("line %h of the lost owner lost its poison in a merge", owned[i]));
  for (int i = 0; i < count; i++) step(i % 7, OP_NC_READ, owned[i]);
  link_down[7] = 0;
  idle_mask = '1;
endtask

// Socket 6 holds a line in E when socket 4's non-coherent read of it is looked up outside directed
// mode. The read probes socket 4 itself, which holds its probes (+AT=seen) or has its probe credits
// used up by earlier probes (+AT=credit), and socket 4 is lost by its link (+KIND=link) or a timeout
// (+KIND=timeout) after socket 6 has answered keeping E. The read is poisoned for the lost target,
// but socket 6 still holds the line, so nothing is written, and the line stays good in memory after
// socket 6 evicts it. +MODE=uerr looks the read up in directed mode on a filter entry with a
// double-bit error, so it is probed by broadcast. In +MODE=directed the lookup names socket 6 as
// owner and only socket 6 is probed, with its answer held until socket 4 is lost.
task automatic t_ras_lost_reader_kept();
  localparam int REQUESTER = 4;
  localparam int KEEPER = 6;
  localparam int FILLER = 2;
  localparam int HELD = 5;
  string mode;
  string at;
  string kind;
  lineaddr_t x;
  lineaddr_t owned[$];
  line_t value;
  logic [31:0] v;
  logic [1:0] now;
  longint start;
  int count;
  bit own_probe;
  bit keeper_probe;
  bit got;
  bit listed;
  bit outside;
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  if (!$value$plusargs("AT=%s", at)) at = "credit";
  if (!$value$plusargs("KIND=%s", kind)) kind = "link";
  configure_map();
  outside = mode == "broadcast" || mode == "warmup";
  listed = mode == "directed" || mode == "warmup";
  if (mode == "uerr") expect_command(CMD_SET_WAYS, 16'h0001);
  if (mode == "directed" || mode == "uerr") enter_directed();

  // warm-up is kept running by a socket that holds its flush answer
  if (mode == "warmup") begin
    sock_cfg[HELD].flush_hold = 1;
    mode_uncertain = 1;
    mode_epoch++;
    apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
    apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, got);
    if (!got) tb_error("mode never read warm-up");
    wait_cycles(3000);
  end

  // the line is written back once, then socket 6 is its only holder, in E
  x = L(1700);
  step_store(FILLER, x, 9400);
  step(FILLER, OP_EVICT, x);
  step(KEEPER, OP_LOAD, x);
  if (cache_state(KEEPER, x) != CST_E) tb_error("socket 6 does not hold the line in E");
  value = golden_get(x);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  if (kind == "timeout") apb.write_ok(REG_TIMEOUT, SHORT_TIMEOUT);

  // socket 4 answers no probe; four probes of other reads take every probe credit of its port
  sock_cfg[REQUESTER].mute_probes = outside || mode == "uerr";
  if (outside && at == "credit") begin
    for (int k = 0; k < 4; k++) begin
      do_op(FILLER, OP_NC_READ, L(1710 + k));
      wait_req_flit(FILLER);
      expect_poison_for(FILLER, L(1710 + k));
    end
    count = 0;
    start = cycle;
    while (count < 4 && cycle - start < 2000) begin
      @(posedge clk);
      if (prb_out_valid[REQUESTER]) count++;
    end
    if (count < 4) tb_error($sformatf("%0d probes reached socket 4, expected 4", count));
  end
  if (mode == "directed") link_cfg[KEEPER].rsp_hold = 1;
  if (mode == "uerr") begin
    pf_flip_tag(x);
    mode_uncertain = 1;
    mode_epoch++;
  end

  // the read, and the probes that it sends to sockets 4 and 6
  do_op(REQUESTER, OP_NC_READ, x);
  own_probe = 0;
  keeper_probe = 0;
  start = cycle;
  while (cycle - start < 200) begin
    @(posedge clk);
    if (prb_out_valid[REQUESTER] && unpack_prb(prb_out_flit[REQUESTER*PRB_W+:PRB_W]).line == x) own_probe = 1;
    if (prb_out_valid[KEEPER] && unpack_prb(prb_out_flit[KEEPER*PRB_W+:PRB_W]).line == x) keeper_probe = 1;
  end
  if (!keeper_probe) tb_error("the read did not probe socket 6");
  if (own_probe != (mode == "uerr" || (outside && at == "seen")))
    tb_error($sformatf("the read's probe of socket 4 was%s seen at its port", own_probe ? "" : " not"));
  if (outst[REQUESTER].size() == 0) tb_error("the read finished before socket 4 was lost");
  if (cache_state(KEEPER, x) != CST_E) tb_error("socket 6 no longer holds the line in E");
  if (mode == "uerr") begin
    apb.read_ok(REG_ERR_INFO, v);
    if (v[3:0] != ERR_PF_UNCORRECTED) tb_error($sformatf("error code %0d, expected ERR_PF_UNCORRECTED", v[3:0]));
    uerr_lookup(x);
  end

  // the loss
  if (kind == "timeout") begin
    count = 0;
    start = cycle;
    while (count == 0 && cycle - start < 3000) read_class(ERR_PROBE_TIMEOUT, count);
    if (count == 0) tb_error("socket 4 did not time out");
    give_up_socket(REQUESTER, listed);
  end else begin
    lose_link(REQUESTER, listed, owned);
  end
  sock_cfg[REQUESTER].mute_probes = 0;
  link_cfg[KEEPER].rsp_hold = 0;
  wait_cycles(50);
  if (mode == "uerr") begin
    read_mode(now);
    if (now != MODE_BROADCAST) tb_error($sformatf("mode %0d after an uncorrectable filter error, expected broadcast", now));
    ref_mode = MODE_BROADCAST;
    mode_uncertain = 0;
  end else if (kind == "timeout") begin
    expect_error_log(ERR_PROBE_TIMEOUT, 1, "requester timed out with its own probe owed");
  end else begin
    expect_error_log(ERR_LINK_DOWN, mode != "directed", "requester lost with its own probe owed");
  end
  if (kind == "timeout") apb.write_ok(REG_TIMEOUT, TB_TIMEOUT_RESET);

  // Warm-up ends in directed mode, because socket 4 had answered its flush.
  if (mode == "warmup") begin
    sock_cfg[HELD].flush_hold = 0;
    wait_busy_clear("warm-up with a lost requester");
    read_mode(now);
    if (now != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up with a lost requester, expected directed", now));
    ref_mode = MODE_DIRECTED;
    mode_uncertain = 0;
  end
  expect_socket_en(8'hef, "requester lost with its own probe owed");
  wait_busy_clear("removal of the lost requester");
  wait_ports(8'hef);

  // socket 6 evicts the line clean, and memory keeps it unpoisoned
  if (cache_state(KEEPER, x) != CST_E) tb_error("socket 6 lost the line in E");
  step(KEEPER, OP_EVICT, x);
  drain_memory();
  expect_memory_poison(x, 0, "read of a lost requester whose probe another socket answered keeping E");
  if (mem_read(sys_to_local(x)) !== value) tb_error("memory does not hold the line's value");

  // later reads and an atomic are answered with the line, unpoisoned
  step(5, OP_NC_READ, x);
  do_atomic(7, addr_of(x) + 8, AOP_ADD, 1, 64'd3);
  wait_ports(8'h80);
  step(1, OP_LOAD, x);
  step(3, OP_RD_EXCL, x);
  link_down[REQUESTER] = 0;
  link_discard[REQUESTER] = 0;
  idle_mask = 8'hef;
endtask

// a warm-up that waits for a flush answer when a sync flood rises keeps waiting: the flush wait is
// not timed in a flood, so the socket that holds its answer is not lost
task automatic t_ras_flood_flush_wait();
  logic [31:0] classes[ERR_CLASS_REGS];
  logic [31:0] v;
  logic [1:0] mode;
  bit ok;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'h3);
  apb.write_ok(REG_TIMEOUT, 32'h000F_F300);

  // the flush probes leave before the flood, and socket 7 holds its answer
  sock_cfg[7].flush_hold = 1;
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  wait_cycles(300);

  // socket 5 stops answering probes, and its timeout raises the flood
  link_cfg[5].rsp_hold = 1;
  do_op(2, OP_NC_READ, L(810));
  apb.poll(REG_STATUS, 32'h1 << STATUS_SYNC_FLOOD_BIT, 32'h1 << STATUS_SYNC_FLOOD_BIT, 5000, ok);
  if (!ok) tb_error("no sync flood after the probe timeout");

  // past the flush limit of 3 x 256 x 16 cycles the warm-up still waits for socket 7
  wait_cycles(16000);
  read_classes(classes);
  if (class_of(classes, ERR_PROBE_TIMEOUT) != 1)
    tb_error($sformatf("%0d timeouts counted in the flood, expected the probe timeout only",
                       class_of(classes, ERR_PROBE_TIMEOUT)));
  read_mode(mode);
  if (mode != MODE_WARMUP) tb_error($sformatf("mode %0d in the flood, expected warm-up", mode));
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_BUSY_BIT]) tb_error("warm-up no longer busy in the flood");

  link_cfg[5].rsp_hold = 0;
  sock_cfg[7].flush_hold = 0;
  reset_home(10);
  configure_map();
  step(2, OP_LOAD, L(812));
endtask

task automatic run_ras_test(string name, output bit found);
  found = 1;
  case (name)
    "ras_poison_merge": t_ras_poison_merge();
    "ras_lost_owner_merge": t_ras_lost_owner_merge();
    "ras_unexpected": t_ras_unexpected();
    "ras_error_log": t_ras_error_log();
    "ras_timeout_probe": t_ras_timeout_probe();
    "ras_timeout_pull": t_ras_timeout_pull();
    "ras_timeout_credit": t_ras_timeout_credit();
    "ras_sync_flood": t_ras_sync_flood();
    "ras_flush_timeout": t_ras_flush_timeout();
    "ras_flood_flush_wait": t_ras_flood_flush_wait();
    "ras_upgrade_lost": t_ras_upgrade_lost();
    "ras_lost_dirty": t_ras_lost_dirty();
    "ras_lost_given_writeback": t_ras_lost_given_writeback();
    "ras_lost_reader_kept": t_ras_lost_reader_kept();
    default: found = 0;
  endcase
endtask
