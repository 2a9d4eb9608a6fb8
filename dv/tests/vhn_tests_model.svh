// lines that share probe-filter set s
function automatic lineaddr_t set_line(longint s, int n);
  return L(s + longint'(n) * PF_SETS);
endfunction

// one enabled way, then directed mode
task automatic model_one_way_directed();
  configure_map();
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
endtask

// wait until port p presents a request flit to the home
task automatic wait_req_flit(int p);
  do @(posedge clk); while (!req_in_valid[p]);
endtask

// the request of port p for a line must be answered with poison
task automatic expect_poison_for(int p, lineaddr_t line);
  int keys[$];
  outst_keys(p, keys);
  foreach (keys[k]) if (outst[p][keys[k]].line == line) outst[p][keys[k]].expect_poison = 1;
endtask

// a socket whose link went down: its cache and its messages are lost; a value is lost with them
// when memory does not hold it and no other socket holds it dirty, which also covers dirty data
// that was still on the link in a probe ack
task automatic lose_socket(int p);
  longint lines[$];
  cache_keys(p, lines);
  foreach (lines[k]) cache_set_state(p, lineaddr_t'(lines[k]), CST_I);
  wbbuf[p].delete();
  outst[p].delete();
  port_restart(p);
  foreach (golden[l])
    if (!dirty_in_socket(l) && mem_read(sys_to_local(lineaddr_t'(l))) !== golden[l]) unknown_bytes[l] = '1;
endtask

// probe flits to each port, for tests that forbid a probe after a link went down
int probes_seen[NUM_PORTS];
always @(posedge clk) for (int p = 0; p < NUM_PORTS; p++) if (prb_out_valid[p]) probes_seen[p]++;

// the read of N evicts V, whose eviction chains behind posted writes to N then V of one stream
task automatic t_model_evict_posted_order();
  lineaddr_t n;
  lineaddr_t v;
  int probes;
  model_one_way_directed();
  n = set_line(5, 1);
  v = set_line(5, 0);
  step_store(1, v, 1);
  probes = probes_seen[1];
  do_op(2, OP_RD_SHARED, n);
  do_nc_write(3, n, pattern(2), '1, 1, 1, 0);
  do_nc_write(3, v, pattern(3), '1, 1, 1, 0);
  wait_idle();
  if (probes_seen[1] != probes + 1) tb_error($sformatf("%0d probes to the holder of V, expected one", probes_seen[1] - probes));
  step(4, OP_LOAD, n);
  step(4, OP_LOAD, v);
endtask

// a read of V chains between V's held write-back and the eviction of V that a miss on N starts
task automatic t_model_evict_replay();
  lineaddr_t n;
  lineaddr_t v;
  model_one_way_directed();
  n = set_line(6, 1);
  v = set_line(6, 0);
  step_store(1, v, 1);
  link_cfg[1].rsp_hold = 1;
  do_op(1, OP_EVICT, v);
  wait_req_flit(1);
  do_op(2, OP_RD_SHARED, v);
  wait_req_flit(2);
  do_op(3, OP_RD_SHARED, n);
  wait_req_flit(3);
  wait_cycles(20);
  link_cfg[1].rsp_hold = 0;
  wait_idle();
  step(5, OP_LOAD, v);
endtask

// a write-back of A finishes early the eviction that a miss on C started, then a read of A misses
task automatic t_model_finished_eviction();
  lineaddr_t a;
  lineaddr_t b;
  lineaddr_t c;
  configure_map();
  expect_command(CMD_SET_WAYS, 16'h0003);
  enter_directed();
  a = set_line(7, 0);
  b = set_line(7, 1);
  c = set_line(7, 2);
  step_store(1, a, 1);
  step(2, OP_LOAD, b);
  link_cfg[1].rsp_hold = 1;
  do_op(3, OP_RD_SHARED, c);
  do_op(1, OP_EVICT, a);
  do_op(3, OP_RD_SHARED, a);
  wait_req_flit(1);
  wait_cycles(20);
  link_cfg[1].rsp_hold = 0;
  wait_idle();
  step(4, OP_LOAD, a);
  step(5, OP_LOAD, c);
endtask

// the write-back of X is held on the link through warm-up, so flush done must wait for its done
task automatic t_model_flush_done_writeback();
  lineaddr_t x;
  logic [1:0] mode;
  bit ok;
  configure_map();
  x = L(8);
  step_store(1, x, 1);
  link_cfg[1].req_hold = 1;
  do_op(1, OP_EVICT, x);
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  wait_cycles(PF_SETS / PF_BANKS + 400);
  read_mode(mode);
  if (mode == MODE_DIRECTED) tb_error("directed mode entered while the write-back was held");
  link_cfg[1].req_hold = 0;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up, expected directed", mode));
  ref_mode = MODE_DIRECTED;
  mode_uncertain = 0;
  step(2, OP_LOAD, x);
  if (cache_state(2, x) != CST_E) tb_error($sformatf("port 2 holds X in %s, expected E", cst_name(cache_state(2, x))));
endtask

// the owner's link goes down in the cycle after a read exclusive of its line is accepted
task automatic t_model_link_down_before_lookup();
  lineaddr_t x;
  int probes;
  configure_map();
  enter_directed();
  x = L(9);
  step_store(1, x, 1);
  do_op(2, OP_RD_EXCL, x);
  wait_req_flit(2);
  expect_poison_for(2, x);
  @(posedge clk);
  link_down[1] = 1;
  probes = probes_seen[1];
  lose_socket(1);
  wait_ports(8'h04);
  if (probes_seen[1] != probes) tb_error("probe sent to a socket whose link is down");
endtask

// the E holder answers a non-coherent read probe, writes, and then its link goes down
task automatic t_model_link_down_read_probe();
  lineaddr_t x;
  configure_map();
  enter_directed();
  x = L(10);
  step(1, OP_LOAD, x);
  step(0, OP_NC_READ, x);
  do_store(1, x, pattern(1));
  wait_cycles(10);
  link_down[1] = 1;
  lose_socket(1);
  wait_cycles(10);
  do_op(2, OP_RD_SHARED, x);
  wait_req_flit(2);
  expect_poison_for(2, x);
  wait_idle();
  drain_memory();
  if (!mem_poison.exists(sys_to_local(x))) tb_error("X not written to memory poisoned after the link went down");
endtask

// s0's link goes down in warm-up while its dirty ack to a broadcast-probed read is held on it
task automatic t_model_link_down_warmup();
  lineaddr_t x;
  lineaddr_t y;
  logic [1:0] mode;
  bit ok;
  configure_map();
  x = L(11);
  y = L(40);
  step(0, OP_LOAD, x);
  do_store(0, x, pattern(1));
  wait_ports(8'h01);
  // an old read whose ack is held keeps the flush-cache probes back
  link_cfg[3].rsp_hold = 1;
  do_op(3, OP_LOAD, y);
  while (cache_state(3, y) == CST_I) @(posedge clk);
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  link_cfg[0].rsp_hold = 1;
  do_op(1, OP_RD_EXCL, x);
  wait_req_flit(1);
  expect_poison_for(1, x);
  wait_cycles(30);
  link_cfg[3].rsp_hold = 0;
  wait_cycles(30);
  link_down[0] = 1;
  lose_socket(0);
  link_cfg[0].rsp_hold = 0;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after a link went down in warm-up, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
endtask

// a host-bridge read, write and atomic of a line that the requesting socket itself holds modified
task automatic t_model_nc_probe_requester();
  lineaddr_t x;
  int probes;
  configure_map();
  enter_directed();
  x = L(12);
  step_store(2, x, 1);
  probes = probes_seen[2];
  step(2, OP_NC_READ, x);
  step_store(2, x, 2);
  do_nc_write(2, x, pattern(3), 64'h0000_0000_ffff_0000, 0, 0);
  wait_idle();
  step_store(2, x, 4);
  do_atomic(2, addr_of(x) + 8, AOP_ADD, 1, 64'd5);
  wait_idle();
  if (probes_seen[2] - probes != 3) tb_error($sformatf("%0d probes to the requester, expected one each for its read, write and atomic", probes_seen[2] - probes));
  step(3, OP_LOAD, x);
endtask

// the E holder stores after answering the read probe and before the bridge's data arrives
task automatic t_model_nc_read_exclusive();
  lineaddr_t x;
  int probes;
  configure_map();
  enter_directed();
  x = L(13);
  step(1, OP_LOAD, x);
  link_cfg[0].lat_min = 30;
  link_cfg[0].lat_max = 30;
  probes = probes_seen[1];
  do_op(0, OP_NC_READ, x);
  while (probes_seen[1] == probes) @(posedge clk);
  wait_cycles(4);
  do_store(1, x, pattern(1));
  wait_idle();
  if (cache_state(1, x) != CST_M) tb_error($sformatf("port 1 holds X in %s, expected M", cst_name(cache_state(1, x))));
  step(2, OP_LOAD, x);
endtask

// a posted write to A clears A's way while a miss on C reads the set, spaced 0 to 7 cycles apart
task automatic t_model_stale_victim();
  model_one_way_directed();
  for (int gap = 0; gap < 8; gap++) begin
    lineaddr_t a;
    lineaddr_t c;
    a = set_line(20 + gap, 0);
    c = set_line(20 + gap, 1);
    step(1, OP_LOAD, a);
    do_op(2, OP_RD_SHARED, c);
    do_wait(3, gap);
    do_nc_write(3, c, pattern(10 + gap), '1, 1, 1, 0);
    do_nc_write(3, a, pattern(20 + gap), '1, 1, 1, 0);
    wait_idle();
  end
endtask

// the posted write to A clears A's way after a miss on C chose A, across a range of answer delays
task automatic t_model_queued_eviction();
  model_one_way_directed();
  for (int round = 0; round < 24; round++) begin
    lineaddr_t a;
    lineaddr_t c;
    a = set_line(40 + round, 0);
    c = set_line(40 + round, 1);
    step(1, OP_LOAD, a);
    link_cfg[1].lat_min = 1 + round / 3;
    link_cfg[1].lat_max = 1 + round / 3;
    do_op(2, OP_RD_SHARED, c);
    do_wait(3, 1 + round % 3);
    do_nc_write(3, c, pattern(30 + round), '1, 1, 1, 0);
    do_nc_write(3, a, pattern(60 + round), '1, 1, 1, 0);
    wait_idle();
    link_cfg[1].lat_min = 1;
    link_cfg[1].lat_max = 1;
  end
endtask

// A miss on C waits behind a held partial write of C while posted writes to C and A of one
// stream follow it. The held write is released at a range of offsets from the invalidating probe
// of A, so that the write to A clears A's way while the miss is in P1 to P3 or has just chosen A.
task automatic t_model_update_in_lookup_window();
  model_one_way_directed();
  link_cfg[1].lat_min = 40;
  link_cfg[1].lat_max = 40;
  for (int offset = 0; offset < 100; offset++) begin
    lineaddr_t a;
    lineaddr_t c;
    int probes;
    a = set_line(100 + offset, 0);
    c = set_line(100 + offset, 1);
    step(1, OP_LOAD, a);
    link_cfg[5].rsp_hold = 1;
    do_nc_write(5, c, pattern(200 + offset), 64'h0000_0000_0000_00ff, 0, 0);
    wait_req_flit(5);
    do_op(2, OP_RD_SHARED, c);
    wait_req_flit(2);
    probes = probes_seen[1];
    do_nc_write(3, c, pattern(300 + offset), '1, 1, 1, 0);
    do_nc_write(3, a, pattern(400 + offset), '1, 1, 1, 0);
    while (probes_seen[1] == probes) @(posedge clk);
    wait_cycles(offset);
    link_cfg[5].rsp_hold = 0;
    wait_idle();
    step(4, OP_LOAD, a);
    step(4, OP_LOAD, c);
  end
  link_cfg[1].lat_min = 1;
  link_cfg[1].lat_max = 1;
endtask

// an O owner upgrades in broadcast mode and must keep its own data against the memory data
task automatic t_model_upgrade_dirty_owner();
  lineaddr_t x;
  line_t mine;
  configure_map();
  x = L(14);
  step_store(1, x, 1);
  step(0, OP_LOAD, x);
  if (cache_state(1, x) != CST_O) tb_error($sformatf("port 1 holds X in %s, expected O", cst_name(cache_state(1, x))));
  mine = pattern(1);
  step(1, OP_UPGRADE, x);
  if (cache_state(1, x) != CST_M || caches[1][x].data !== mine) tb_error("port 1 lost its own data on the upgrade");
  if (mem_read(sys_to_local(x)) !== line_init(sys_to_local(x))) tb_error("memory written by the upgrade");
endtask

// a read allocated before the warm-up clear completes after a warm-up miss reserved the only way
task automatic t_model_warmup_old_update();
  lineaddr_t a;
  lineaddr_t b;
  logic [1:0] mode;
  bit ok;
  model_one_way_directed();
  a = set_line(15, 1);
  b = set_line(15, 0);
  step(1, OP_LOAD, b);
  link_cfg[2].rsp_hold = 1;
  do_op(2, OP_RD_EXCL, b);
  while (cache_state(2, b) != CST_M) @(posedge clk);
  enter_broadcast();
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  do_op(0, OP_RD_EXCL, a);
  wait_req_flit(0);
  wait_cycles(20);
  link_cfg[2].rsp_hold = 0;
  do_op(2, OP_EVICT, b);
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up, expected directed", mode));
  ref_mode = MODE_DIRECTED;
  mode_uncertain = 0;
  step_store(0, a, 1);
  step(3, OP_LOAD, a);
  step(4, OP_LOAD, b);
endtask

// As model_warmup_old_update, with the flush's write-back of B pulled only after the new line's
// update. If the old read wrote B's entry after the clear, the write-back would hit it and write
// the new line's way invalid, and directed mode would start with A held and unlisted.
task automatic t_model_warmup_old_update_writeback();
  lineaddr_t a;
  lineaddr_t b;
  logic [1:0] mode;
  bit ok;
  model_one_way_directed();
  a = set_line(16, 1);
  b = set_line(16, 0);
  step_store(1, b, 1);
  link_cfg[2].rsp_hold = 1;
  do_op(2, OP_RD_EXCL, b);
  while (cache_state(2, b) != CST_M) @(posedge clk);
  enter_broadcast();
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");

  // A is granted after port 0's flush-cache probe, which lets port 0 keep it
  mem_cfg.rd_lat_min = 1500;
  mem_cfg.rd_lat_max = 1500;
  sock_cfg[0].flush_keep_late = 1;
  do_op(0, OP_RD_EXCL, a);
  wait_req_flit(0);
  wait_cycles(20);

  // the old read completes, and the write-back of B that the flush asks for is held in its pull
  link_cfg[2].rsp_hold = 0;
  wait_req_flit(2);
  link_cfg[2].rsp_hold = 1;
  while (cache_state(0, a) != CST_M) @(posedge clk);
  wait_cycles(30);
  link_cfg[2].rsp_hold = 0;

  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up, expected directed", mode));
  ref_mode = MODE_DIRECTED;
  mode_uncertain = 0;
  mem_cfg.rd_lat_min = 20;
  mem_cfg.rd_lat_max = 20;
  if (cache_state(0, a) != CST_M) tb_error($sformatf("port 0 holds A in %s, expected M", cst_name(cache_state(0, a))));
  step_store(0, a, 1);
  step(3, OP_LOAD, a);
  step(4, OP_LOAD, b);
endtask

// an upgrade looked up in broadcast mode whose requester is lost while its acknowledgment is owed
task automatic t_model_upgrade_lost_at_ack();
  lineaddr_t owned[$];
  lineaddr_t x;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  x = L(781);
  step(3, OP_LOAD, x);
  step(4, OP_LOAD, x);
  if (cache_state(3, x) != CST_S) tb_error("the line is not shared before the upgrade");
  link_cfg[3].rsp_hold = 1;
  do_op(3, OP_STORE, x);
  while (cache_state(3, x) != CST_M) @(posedge clk);
  wait_cycles(20);
  lose_link(3, 0, owned);
  link_cfg[3].rsp_hold = 0;
  wait_ports(8'hf7, 2000);
  expect_error_log(ERR_LINK_DOWN, 1, "link down while an upgrade waits for its acknowledgment");
  drain_memory();
  if (!mem_poison.exists(sys_to_local(x))) tb_error("line of an upgrader lost at its acknowledgment was not written poisoned");
  do_op(5, OP_NC_READ, x);
  wait_req_flit(5);
  expect_poison_for(5, x);
  wait_ports(8'h20);
  link_down[3] = 0;
  idle_mask = '1;
endtask

// a write-back held on the link gives its data to the first probe and none to the second
task automatic t_model_writeback_second_probe();
  lineaddr_t x;
  configure_map();
  x = L(16);
  step_store(2, x, 1);
  link_cfg[2].req_hold = 1;
  do_op(2, OP_EVICT, x);
  step_store(1, x, 2);
  step(0, OP_LOAD, x);
  link_cfg[2].req_hold = 0;
  wait_idle();
  if (cache_state(1, x) != CST_O) tb_error($sformatf("port 1 holds X in %s, expected O", cst_name(cache_state(1, x))));
  if (mem_read(sys_to_local(x)) !== line_init(sys_to_local(x))) tb_error("memory written while port 1 owns X");
endtask

// design-review cases

// flip two tag bits of the line's entry in way 0 of its set, in the RAM model behind the filter
task automatic pf_flip_tag(lineaddr_t line);
  longint set;
  int row;
  logic [PFE_STATE_W-1:0] state;
  set = sys_to_local(line) % PF_SETS;
  row = int'(set / PF_BANKS);
`ifdef VHN_NETLIST
  state = PFS_I;
`else
  case (set % PF_BANKS)
    0: begin
      state = dut.u_pf.g_bank[0].g_way[0].u_ram.g_model.mem_q[row][PFE_STATE_LSB+:PFE_STATE_W];
      dut.u_pf.g_bank[0].g_way[0].u_ram.g_model.mem_q[row][PFE_TAG_LSB+:2] ^= 2'b11;
    end
    1: begin
      state = dut.u_pf.g_bank[1].g_way[0].u_ram.g_model.mem_q[row][PFE_STATE_LSB+:PFE_STATE_W];
      dut.u_pf.g_bank[1].g_way[0].u_ram.g_model.mem_q[row][PFE_TAG_LSB+:2] ^= 2'b11;
    end
    2: begin
      state = dut.u_pf.g_bank[2].g_way[0].u_ram.g_model.mem_q[row][PFE_STATE_LSB+:PFE_STATE_W];
      dut.u_pf.g_bank[2].g_way[0].u_ram.g_model.mem_q[row][PFE_TAG_LSB+:2] ^= 2'b11;
    end
    default: begin
      state = dut.u_pf.g_bank[3].g_way[0].u_ram.g_model.mem_q[row][PFE_STATE_LSB+:PFE_STATE_W];
      dut.u_pf.g_bank[3].g_way[0].u_ram.g_model.mem_q[row][PFE_TAG_LSB+:2] ^= 2'b11;
    end
  endcase
`endif
  if (state == PFS_I) tb_error($sformatf("no live entry for line %h in way 0 before the error was injected", line));
endtask

// a read meets the double-bit error: the error is logged as fatal and the home reads broadcast
task automatic read_through_pf_error(lineaddr_t x);
  logic [31:0] v;
  logic [1:0] mode;
  mode_uncertain = 1;
  mode_epoch++;
  step(2, OP_LOAD, x);
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after an uncorrectable filter error, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[1:0] != 2'b11) tb_error($sformatf("ERR_STATUS %h after a double-bit error, expected a fatal error", v));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_PF_UNCORRECTED) tb_error($sformatf("error code %0d, expected ERR_PF_UNCORRECTED", v[3:0]));
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v != 32'(sys_to_local(x))) tb_error($sformatf("error address %h, expected local line %h", v, sys_to_local(x)));

  // the lost line keeps one writer and its last value
  step(3, OP_LOAD, x);
  step_store(4, x, 2);
  step(5, OP_LOAD, x);
  step(1, OP_RD_EXCL, x);
endtask

// R7 in directed mode: a double-bit error in the tag of a live entry, then reads of its line
task automatic t_pf_double_error_directed();
  lineaddr_t x;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
  x = L(30);
  step_store(1, x, 1);
  wait_cycles(20);
  pf_flip_tag(x);
  read_through_pf_error(x);
  enter_directed();
  step(6, OP_LOAD, x);
  step_store(7, x, 3);
  step(0, OP_LOAD, x);
endtask

// R7 in warm-up, which is held open by a socket that delays its flush done and must end in broadcast
task automatic t_pf_double_error_warmup();
  lineaddr_t x;
  logic [1:0] mode;
  bit ok;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  expect_command(CMD_SET_WAYS, 16'h0001);
  sock_cfg[7].flush_hold = 1;
  idle_mask = 8'h7f;
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  ref_mode = MODE_WARMUP;
  mode_uncertain = 0;

  // the store follows the flush of its socket, or the flush would write the line back
  wait_cycles(50);
  wait_ports(8'h7f);
  x = L(31);
  step_store(1, x, 1);
  wait_cycles(20);
  pf_flip_tag(x);
  read_through_pf_error(x);
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 1000, ok);
  if (!ok) tb_error("command still busy after the warm-up ended in broadcast");
  sock_cfg[7].flush_hold = 0;
  idle_mask = '1;
  wait_idle();
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after the held flush done arrived, expected broadcast", mode));
  enter_directed();
  step(6, OP_LOAD, x);
  step_store(7, x, 3);
endtask

// R11: a stream of write-backs, one line per cycle offered on every port, against 60-cycle write
// responses; the write buffer must keep one line per cycle on W
longint w_beats;
always @(posedge clk) if (m_axi_wvalid && m_axi_wready) w_beats++;

task automatic t_writeback_stream();
  int lines_per_port;
  int window;
  longint start_beats;
  real rate;
  if (!$value$plusargs("WINDOW=%d", window)) window = 4000;
  lines_per_port = (window + 1000) / 4;
  configure_map();
  chk.sweep_period = 0;
  mem_cfg.wr_lat_min = 60;
  mem_cfg.wr_lat_max = 60;

  // every socket starts with its lines modified, which broadcast mode allows without a request
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].unlimited = 1;
    sock_cfg[p].max_outst = 64;
    for (int i = 0; i < lines_per_port; i++) begin
      lineaddr_t x;
      x = L(longint'(p) * lines_per_port + i);
      golden_set(x, pattern(p * lines_per_port + i));
      cache_install(p, x, CST_M, pattern(p * lines_per_port + i));
    end
  end
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < lines_per_port; i++) do_op(p, OP_EVICT, L(longint'(p) * lines_per_port + i));

  wait_cycles(500);
  start_beats = w_beats;
  wait_cycles(window);
  rate = real'(w_beats - start_beats) / real'(window);
  $display("throughput of write-backs: %0d lines written in %0d cycles, %.3f per cycle (target 1.0)",
           w_beats - start_beats, window, rate);
  if (rate < 1.0) tb_error($sformatf("write throughput %.3f lines per cycle is below one", rate));
  wait_idle(200000);
endtask

task automatic run_model_test(string name, output bit found);
  found = 1;
  case (name)
    "model_evict_posted_order": t_model_evict_posted_order();
    "model_evict_replay": t_model_evict_replay();
    "model_finished_eviction": t_model_finished_eviction();
    "model_flush_done_writeback": t_model_flush_done_writeback();
    "model_link_down_before_lookup": t_model_link_down_before_lookup();
    "model_link_down_read_probe": t_model_link_down_read_probe();
    "model_link_down_warmup": t_model_link_down_warmup();
    "model_nc_probe_requester": t_model_nc_probe_requester();
    "model_nc_read_exclusive": t_model_nc_read_exclusive();
    "model_stale_victim": t_model_stale_victim();
    "model_queued_eviction": t_model_queued_eviction();
    "model_update_in_lookup_window": t_model_update_in_lookup_window();
    "model_upgrade_dirty_owner": t_model_upgrade_dirty_owner();
    "model_upgrade_lost_at_ack": t_model_upgrade_lost_at_ack();
    "model_warmup_old_update": t_model_warmup_old_update();
    "model_warmup_old_update_writeback": t_model_warmup_old_update_writeback();
    "model_writeback_second_probe": t_model_writeback_second_probe();
    "pf_double_error_directed": t_pf_double_error_directed();
    "pf_double_error_warmup": t_pf_double_error_warmup();
    "writeback_stream": t_writeback_stream();
    default: found = 0;
  endcase
endtask
