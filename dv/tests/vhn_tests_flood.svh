// tick of 16 cycles, probe limit 3, pull and credit limits 15
localparam logic [31:0] FLOOD_TIMEOUT = 32'h000f_f300;

// Transactions that need no new probe and no write complete during the flood. The bound is the
// retirement bound of an entry at this TIMEOUT (1,008 cycles) with room for the memory.
localparam int FLOOD_READ_BOUND = 2000;

// cycles that the held requests are watched before the reset
localparam int FLOOD_HOLD = 4000;

// lines of the sync-flood tests, in a DRAM range of blocks 0 to 63 mapped to local block 0
function automatic lineaddr_t flood_x();
  return line_of(46'h5e5_e000);
endfunction

function automatic lineaddr_t flood_y();
  return line_of(46'h5f5_f000);
endfunction

// uncached lines read once the flood holds, one per port
function automatic lineaddr_t flood_fresh(int p, int round);
  return L(longint'(8192) + 16 * round + p);
endfunction

// grants to one request of one port, as they leave the home
int flood_watch_port = -1;
int flood_watch_rtag = -1;
int flood_grants = 0;
longint flood_rise = -1;

always @(posedge clk)
  if (flood_watch_port >= 0 && home_ready === 1'b1 && rsp_out_valid[flood_watch_port] === 1'b1) begin
    rsp_msg_t m;
    m = unpack_rsp(rsp_out_hdr[flood_watch_port*RSP_HDR_W+:RSP_HDR_W]);
    if (int'(m.rtag) == flood_watch_rtag && m.opc inside {RSP_DATA, RSP_UPG_GRANT}) begin
      flood_grants++;
      tb_error($sformatf("port %0d: %s state %s status %0d for the held RD_EXCL, %0d cycles after sync_flood_req rose",
                         flood_watch_port, rsp_name(m.opc), cst_name(m.state), m.status, cycle - flood_rise));
    end
  end

// rtag of the request of port p on a line, once its flit has reached the home, or -1
task automatic flood_sent_rtag(int p, lineaddr_t line, logic [3:0] opc, output int rtag);
  longint start;
  int keys[$];
  rtag = -1;
  start = cycle;
  while (rtag < 0 && cycle - start < 500) begin
    @(posedge clk);
    outst_keys(p, keys);
    foreach (keys[k])
      if (outst[p][keys[k]].line == line && outst[p][keys[k]].req.opc == opc && outst[p][keys[k]].sent)
        rtag = keys[k];
  end
  if (rtag < 0) tb_error($sformatf("port %0d: %s of line %h never reached the home", p, req_name(opc), line));
endtask

// directed mode, sync flood enabled, socket 5 owning X and sockets 1 and 3 sharing Y
task automatic flood_setup();
  configure_map(0, 63, 0);
  enter_directed();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT | 32'h1 << CTRL_SYNC_FLOOD_EN_BIT);
  apb.write_ok(REG_TIMEOUT, FLOOD_TIMEOUT);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  step(5, OP_RD_SHARED, flood_x());
  step(1, OP_RD_SHARED, flood_y());
  step(3, OP_RD_SHARED, flood_y());
  if (cache_state(5, flood_x()) != CST_E) tb_error($sformatf("socket 5 holds X in %s, expected E", cst_name(cache_state(5, flood_x()))));
  if (cache_state(1, flood_y()) != CST_S || cache_state(3, flood_y()) != CST_S)
    tb_error($sformatf("sockets 1 and 3 hold Y in %s and %s, expected S", cst_name(cache_state(1, flood_y())),
                       cst_name(cache_state(3, flood_y()))));
endtask

// socket 5 goes silent and port 2 asks for X; the probe timeout raises the flood
task automatic flood_raise();
  longint start;
  sock_cfg[5].mute_probes = 1;
  timeout_suspect[5] = 1;
  do_op(2, OP_RD_EXCL, flood_x());
  start = cycle;
  while (!sync_flood_req && cycle - start < 1000) @(posedge clk);
  if (!sync_flood_req) begin
    tb_error("sync_flood_req did not rise after socket 5 went silent");
    return;
  end
  flood_rise = cycle;
  $display("%0d sync_flood_req rose", cycle);

  // the model learns of the loss once irq_error has dated it
  while (irq_rose_at < 0 && cycle - flood_rise < 100) @(posedge clk);
  if (irq_rose_at < 0) tb_error("irq_error did not rise with the probe timeout");
  give_up_socket(5, 1);
endtask

// port 4 asks for Y, which needs the probes that the flood holds
task automatic flood_held_read();
  int rtag;
  wait_cycles(4);
  do_op(4, OP_RD_EXCL, flood_y());
  flood_sent_rtag(4, flood_y(), REQ_RD_EXCL, rtag);
  flood_watch_rtag = rtag;
  flood_watch_port = 4;
endtask

// the held read is still waiting, and the log, the status and the enabled sockets show only socket 5 lost
task automatic flood_expect_held(string where);
  logic [31:0] v;
  logic [31:0] classes[ERR_CLASS_REGS];
  bit waiting;
  int keys[$];
  int held;
  held = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    outst_keys(p, keys);
    held += keys.size();
  end
  $display("%0d %s: %0d requests of the live sockets wait for the reset", cycle, where, held);
  waiting = 0;
  outst_keys(4, keys);
  foreach (keys[k]) if (keys[k] == flood_watch_rtag && outst[4][keys[k]].line == flood_y()) waiting = 1;
  if (!waiting || flood_grants != 0) tb_error($sformatf("%s: the RD_EXCL of Y was answered", where));
  if (!sync_flood_req) tb_error($sformatf("%s: sync_flood_req fell before reset", where));
  if (!irq_error) tb_error($sformatf("%s: irq_error low with a fatal error logged", where));
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_SYNC_FLOOD_BIT]) tb_error($sformatf("%s: STATUS.SYNC_FLOOD clear", where));
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 5, 5, where);
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[ERR_STATUS_OVERFLOW_BIT]) tb_error($sformatf("%s: ERR_STATUS.OVERFLOW set, another error arrived", where));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 16'd1) tb_error($sformatf("%s: ERR_COUNT.ERRORS %0d, expected the one timeout", where, v[15:0]));
  read_classes(classes);
  if (class_of(classes, ERR_PROBE_TIMEOUT) != 1)
    tb_error($sformatf("%s: %0d probe timeouts counted, expected 1", where, class_of(classes, ERR_PROBE_TIMEOUT)));

  // socket 5's own removal is free to wait for the reset
  apb.read_ok(REG_SOCKET_EN, v);
  if ((v & 32'hdf) != 32'hdf) tb_error($sformatf("%s: SOCKET_EN %h, sockets other than 5 must stay enabled", where, v));
  if (cache_state(1, flood_y()) != CST_S || cache_state(3, flood_y()) != CST_S)
    tb_error($sformatf("%s: sockets 1 and 3 no longer share Y", where));
endtask

// reset ends the flood, and the home serves Y and an uncached line again
task automatic flood_reset_and_read();
  logic [31:0] v;
  flood_watch_port = -1;
  stop_random();
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].mute_probes = 0;
    sock_cfg[p].max_outst = 8;
    link_discard[p] = 0;
  end
  idle_mask = '1;
  reset_home(10);
  if (sync_flood_req || irq_error) tb_error("sync_flood_req or irq_error high after reset");
  apb.read_ok(REG_ERR_STATUS, v);
  if (v != 0) tb_error($sformatf("ERR_STATUS %h after reset", v));
  configure_map(0, 63, 0);
  step(4, OP_RD_EXCL, flood_y());
  if (cache_state(4, flood_y()) != CST_M) tb_error("RD_EXCL of Y after reset not granted M");
  step(0, OP_NC_READ, flood_fresh(0, 7));
endtask

// one sync flood held over a read that needs probes; the read waits until reset
task automatic t_flood_held_probe();
  longint start;
  flood_setup();
  flood_raise();

  // the lost owner's answer counts as I, and the read of X passes the line poisoned without a write
  wait_ports(1 << 2, FLOOD_READ_BOUND);
  flood_held_read();

  // nothing is granted while the flood holds the probes of Y, and sockets 1, 3 and 4 are still served
  start = cycle;
  while (cycle - flood_rise < 200) @(posedge clk);
  flood_fresh_reads(8'b0001_1010, 0);
  while (cycle - start < FLOOD_HOLD) @(posedge clk);
  flood_expect_held("after the flood held");
  flood_reset_and_read();
endtask

task automatic flood_fresh_reads(logic [NUM_PORTS-1:0] ports, int round);
  int rtag[NUM_PORTS];
  longint issued;
  bit pending;
  for (int p = 0; p < NUM_PORTS; p++) if (ports[p]) do_op(p, OP_NC_READ, flood_fresh(p, round));
  issued = cycle;
  for (int p = 0; p < NUM_PORTS; p++) if (ports[p]) flood_sent_rtag(p, flood_fresh(p, round), REQ_NC_READ, rtag[p]);
  do begin
    @(posedge clk);
    pending = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      if (ports[p] && rtag[p] >= 0 && outst[p].exists(rtag[p]) && outst[p][rtag[p]].line == flood_fresh(p, round))
        pending = 1;
  end while (pending && cycle - issued < FLOOD_READ_BOUND);
  for (int p = 0; p < NUM_PORTS; p++)
    if (ports[p] && rtag[p] >= 0 && outst[p].exists(rtag[p]) && outst[p][rtag[p]].line == flood_fresh(p, round))
      tb_error($sformatf("port %0d: NC_READ of uncached line %h not answered %0d cycles into the flood", p,
                         flood_fresh(p, round), cycle - flood_rise));
endtask

// random traffic from every port but 5 runs into the flood; reads of uncached lines still complete
task automatic t_flood_held_probe_traffic();
  longint start;
  flood_setup();
  random_knobs(48, $test$plusargs("HARSH"));
  for (int p = 0; p < NUM_PORTS; p++) begin
    // two requests a port keep the held ones and the reads below within the general pool
    sock_cfg[p].max_outst = 2;
    sock_cfg[p].unlimited = 1;
  end
  sock_cfg[5].random_en = 0;
  sock_cfg[1].w_evict = 0;
  sock_cfg[3].w_evict = 0;
  wait_cycles(100);
  flood_raise();
  stop_random();
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].max_outst = 8;
  flood_held_read();

  // later than any held wait would have expired
  start = cycle;
  while (cycle - flood_rise < 200) @(posedge clk);
  flood_fresh_reads(8'b0001_0000, 0);
  flood_fresh_reads(8'b1101_1111, 1);
  while (cycle - start < FLOOD_HOLD) @(posedge clk);
  flood_expect_held("after the flood held under traffic");
  flood_reset_and_read();
endtask

// reserved bits 7:4 of TIMEOUT read as zero and leave the probe timeout unchanged
task automatic timeout_probe_delay(logic [31:0] value, string what);
  longint sent;
  longint probed;
  longint start;
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_TIMEOUT, value);
  sock_cfg[5].mute_probes = 1;
  timeout_suspect[5] = 1;
  do_op(1, OP_LOAD, L(64 + value[7:4]));
  wait_req_flit(1);
  sent = cycle;
  probed = -1;
  start = cycle;
  while (!irq_error && cycle - start < 2000) begin
    @(posedge clk);
    if (prb_out_valid[5] && probed < 0) probed = cycle;
  end
  if (!irq_error) tb_error($sformatf("%s: no probe timeout", what));
  else begin
    // the wait starts when the probe engine takes the probe, after the request and before the flit
    $display("%0d %s: request at %0d, probe at %0d, irq_error at %0d", cycle, what, sent, probed, cycle);
    if (cycle - sent < 2 * 16 + 1) tb_error($sformatf("%s: timeout %0d cycles after the request", what, cycle - sent));
    if (probed < 0 || cycle - probed > 3 * 16 + 4)
      tb_error($sformatf("%s: timeout %0d cycles after the probe", what, cycle - probed));
    expect_log(2'b11, ERR_PROBE_TIMEOUT, 5, 5, what);
  end
  while (irq_rose_at < 0 && cycle - start < 2100) @(posedge clk);
  give_up_socket(5, 0);
  wait_ports(1 << 1);
  sock_cfg[5].mute_probes = 0;
  link_discard[5] = 0;
  idle_mask = '1;
  reset_home(10);
  configure_map();
endtask

task automatic t_timeout_reserved_bits();
  logic [31:0] v;
  apb.write_ok(REG_TIMEOUT, 32'hffff_ffff);
  apb.read_ok(REG_TIMEOUT, v);
  if (v != 32'h000f_ff0f) tb_error($sformatf("TIMEOUT reads %h after writing ffffffff, expected 000fff0f", v));
  apb.write_ok(REG_TIMEOUT, 32'h000f_f3f0);
  apb.read_ok(REG_TIMEOUT, v);
  if (v != 32'h000f_f300) tb_error($sformatf("TIMEOUT reads %h after writing 000ff3f0, expected 000ff300", v));
  configure_map();
  timeout_probe_delay(32'h000f_f300, "TIMEOUT 000ff300");
  timeout_probe_delay(32'h000f_f3f0, "TIMEOUT 000ff3f0");
endtask

// cycles that the long flood is held before the reset
localparam int LONG_HOLD = 90000;

// AXI write handshakes counted from a quiet memory, and the writes presented by the cycle in which
// sync_flood_req rose, which are the only ones the flood lets finish
longint hold_aw_done;
longint hold_w_done;
longint hold_allowed;
longint hold_rise;
int hold_excess;

// one clock edge of the long flood
task automatic hold_edge();
  longint aw_shown;
  longint w_shown;
  @(posedge clk);
  aw_shown = hold_aw_done + longint'(m_axi_awvalid);
  w_shown = hold_w_done + longint'(m_axi_wvalid);
  if (hold_rise >= 0) begin
    if (!sync_flood_req) tb_error($sformatf("sync_flood_req low %0d cycles into the flood", cycle - hold_rise));
    if ((aw_shown > hold_allowed || w_shown > hold_allowed) && hold_excess < 5) begin
      hold_excess++;
      tb_error($sformatf("%0d cycles into the flood: write address %0d and data %0d presented, %0d were presented before it",
                         cycle - hold_rise, aw_shown, w_shown, hold_allowed));
    end
  end else if (sync_flood_req) begin
    hold_rise = cycle;
    hold_allowed = aw_shown > w_shown ? aw_shown : w_shown;
  end
  if (m_axi_awvalid && m_axi_awready) hold_aw_done++;
  if (m_axi_wvalid && m_axi_wready) hold_w_done++;
endtask

// four posted full-line writes of port 3, 64 bytes apart
task automatic hold_posted_writes(sysaddr_t base, int tag);
  for (int i = 0; i < 4; i++) do_nc_write(3, line_of(base + 64 * i), pattern(tag + i), '1, 1, 1);
endtask

// a probe timeout raises the flood under posted writes, the flood is held for 90,000 cycles, and
// the home serves coherent and uncached requests after the reset
task automatic t_flood_long_hold();
  lineaddr_t x;
  longint start;
  longint aw_before;
  logic [31:0] v;
  x = line_of(46'h5b5_b000);
  configure_map(0, 63, 0);
  enter_directed();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT | 32'h1 << CTRL_SYNC_FLOOD_EN_BIT);
  apb.write_ok(REG_TIMEOUT, FLOOD_TIMEOUT);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  step(5, OP_RD_SHARED, x);
  if (cache_state(5, x) != CST_E) tb_error($sformatf("socket 5 holds X in %s, expected E", cst_name(cache_state(5, x))));
  drain_memory();
  if (m_axi_awvalid || m_axi_wvalid) tb_error("AXI write presented on a quiet memory");
  hold_aw_done = 0;
  hold_w_done = 0;
  hold_rise = -1;
  hold_excess = 0;

  // socket 5 stops answering probes
  sock_cfg[5].mute_probes = 1;
  timeout_suspect[5] = 1;
  do_op(2, OP_RD_EXCL, x);
  hold_posted_writes(46'h5c0_0000, 4600);
  start = cycle;
  while (hold_rise < 0 && cycle - start < 1000) hold_edge();
  if (hold_rise < 0) begin
    tb_error("sync_flood_req did not rise after socket 5 went silent");
    return;
  end
  $display("%0d sync_flood_req rose, %0d AXI writes presented by then", hold_rise, hold_allowed);
  while (irq_rose_at < 0 && cycle - hold_rise < 100) hold_edge();
  if (irq_rose_at < 0) tb_error("irq_error did not rise with the probe timeout");
  give_up_socket(5, 1);
  hold_posted_writes(46'h5d0_0000, 4700);

  // held flood
  while (cycle - hold_rise < LONG_HOLD) hold_edge();
  $display("%0d flood held %0d cycles, %0d AXI writes in all, %0d of them presented by the rise", cycle,
           cycle - hold_rise, hold_w_done, hold_allowed);
  if (!all_idle(8'h04)) tb_error("port 2: RD_EXCL of X not answered during the flood");
  aw_before = stat_aw;
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_SYNC_FLOOD_BIT]) tb_error("STATUS.SYNC_FLOOD clear before reset");
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 5, 5, "after the long flood");
  if (stat_aw != aw_before) tb_error("AXI write address taken while the error log was read");
  if (!sync_flood_req) tb_error("sync_flood_req fell while the error log was read");

  // reset ends the flood
  stop_random();
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].mute_probes = 0;
    link_discard[p] = 0;
  end
  idle_mask = '1;
  reset_home(10);
  if (sync_flood_req || irq_error) tb_error("sync_flood_req or irq_error high after reset");
  apb.read_ok(REG_ERR_STATUS, v);
  if (v != 0) tb_error($sformatf("ERR_STATUS %h after reset", v));

  // coherent and uncached requests after the reset
  configure_map(0, 63, 0);
  step(4, OP_RD_EXCL, x);
  if (cache_state(4, x) != CST_M) tb_error("RD_EXCL of X after reset not granted M");
  step_store(4, x, 4800);
  step(1, OP_LOAD, x);
  step(0, OP_NC_READ, line_of(46'h5c0_0000));
  step_store(6, line_of(46'h5d0_0000), 4801);
  step(2, OP_NC_READ, line_of(46'h5d0_0000));
  do_nc_write(3, line_of(46'h5d0_0040), pattern(4802), '1, 0, 1);
  wait_ports(8'h08);
  step(5, OP_LOAD, line_of(46'h5d0_0040));
endtask

task automatic run_flood_test(string name, output bit found);
  found = 1;
  case (name)
    "flood_held_probe": t_flood_held_probe();
    "flood_held_probe_traffic": t_flood_held_probe_traffic();
    "timeout_reserved_bits": t_timeout_reserved_bits();
    "flood_long_hold": t_flood_long_hold();
    default: found = 0;
  endcase
endtask
