// an uncached read whose memory answers 6,000 cycles after its AR
longint slow_ar_cycle = -1;
longint slow_r_cycle = -1;

always @(posedge clk)
  if (rst_n) begin
    if (m_axi_arvalid && m_axi_arready) slow_ar_cycle = cycle;
    if (m_axi_rvalid && m_axi_rready) slow_r_cycle = cycle;
  end

task automatic t_dwell_slow_memory();
  lineaddr_t a;
  configure_map();
  a = L(40);
  do_nc_write(0, a, pattern(4001), '1, 0, 1);
  wait_ports(8'h01);
  drain_memory();

  mem_cfg.rd_lat_min = 6000;
  mem_cfg.rd_lat_max = 6000;
  step(1, OP_NC_READ, a);
  $display("slow read: R beat %0d cycles after its AR", slow_r_cycle - slow_ar_cycle);
  if (slow_r_cycle - slow_ar_cycle < 6000)
    tb_error($sformatf("R beat %0d cycles after AR, expected at least 6000", slow_r_cycle - slow_ar_cycle));

  mem_cfg.rd_lat_min = 20;
  mem_cfg.rd_lat_max = 20;
  step(2, OP_NC_READ, a);
endtask

// one uncached read in broadcast mode whose memory answers 90,000 cycles after its AR
task automatic t_progress_slow_memory();
  lineaddr_t a;
  logic [1:0] mode;
  longint ar_before;
  longint checked_before;
  configure_map();
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after reset, expected broadcast", mode));
  a = line_of(sysaddr_t'(46'h7770000));
  if (!addr_mapped(addr_of(a))) tb_error($sformatf("line %h outside the DRAM range", a));

  // the request life bound is raised past the memory wait, which the specification leaves unbounded
  chk.age_limit = 150000;
  mem_cfg.rd_lat_min = 90000;
  mem_cfg.rd_lat_max = 90000;
  ar_before = stat_ar;
  checked_before = stat_reads_checked;
  slow_ar_cycle = -1;
  slow_r_cycle = -1;
  if (read_value[3].exists(longint'(a))) read_value[3].delete(longint'(a));
  do_op(3, OP_NC_READ, a);
  wait_ports(8'h08, 150000);

  // one AR, and its R beat no earlier than the latency asked for
  if (stat_ar != ar_before + 1) tb_error($sformatf("%0d AXI reads for one NC_READ", stat_ar - ar_before));
  $display("slow read: AR at cycle %0d, R beat at %0d, %0d cycles after", slow_ar_cycle, slow_r_cycle,
           slow_r_cycle - slow_ar_cycle);
  if (slow_ar_cycle < 0 || slow_r_cycle < 0) tb_error("no AR or no R beat for the NC_READ");
  else if (slow_r_cycle - slow_ar_cycle < 90000)
    tb_error($sformatf("R beat %0d cycles after AR, expected at least 90000", slow_r_cycle - slow_ar_cycle));

  // the memory's value of the unwritten line, as the reference model expects it
  if (!read_value[3].exists(longint'(a))) tb_error($sformatf("no data for port 3's NC_READ of line %h", a));
  else begin
    if (read_status[3][longint'(a)] != STS_OK)
      tb_error($sformatf("NC_READ of line %h: status %0d, expected OK", a, read_status[3][longint'(a)]));
    if (read_value[3][longint'(a)] !== golden_get(a)) begin
      tb_error($sformatf("NC_READ of line %h: data differs from memory", a));
      $display("  expected %h", golden_get(a));
      $display("  seen     %h", read_value[3][longint'(a)]);
    end
  end
  if (stat_reads_checked != checked_before + 1)
    tb_error($sformatf("%0d reads checked by the reference model, expected 1", stat_reads_checked - checked_before));
endtask

// posted writes that a sync flood keeps from memory until reset
task automatic t_dwell_flood_posted();
  lineaddr_t held;
  longint aw_at_flood;
  configure_map();
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_SYNC_FLOOD_EN_BIT);

  // socket 5 holds a line and keeps its probe answers, so a store times out and raises the flood
  held = L(900);
  step(5, OP_LOAD, held);
  apb.write_ok(REG_TIMEOUT, SHORT_TIMEOUT);
  link_cfg[5].rsp_hold = 1;
  do_store(2, held, pattern(4100));
  wait_req_flit(2);
  expect_poison_for(2, held);

  for (int i = 0; i < 12; i++) do_nc_write(3, L(920 + i), pattern(4200 + i), '1, 1, 1, 1);
  wait (sync_flood_req);
  aw_at_flood = stat_aw;
  wait_cycles(500);

  // the second twelve go to other lines, so that they wait in the order wait behind the first
  for (int i = 0; i < 12; i++) do_nc_write(3, L(960 + i), pattern(4300 + i), '1, 1, 1, 1);

  // the entries wait well past any wait that the timeouts bound
  wait_cycles(8000);
  if (!sync_flood_req) tb_error("sync_flood_req fell before reset");
  if (stat_aw > aw_at_flood + 1)
    tb_error($sformatf("%0d AXI writes after the sync flood", stat_aw - aw_at_flood));
  $display("%0d cycles after the sync flood, %0d AXI writes since", cycle - flood_cycle, stat_aw - aw_at_flood);

  link_cfg[5].rsp_hold = 0;
  reset_home(10);
  if (sync_flood_req) tb_error("sync_flood_req high after reset");
  configure_map();
  step_store(4, L(950), 4300);
  step(6, OP_NC_READ, L(950));
  step(1, OP_LOAD, L(951));
endtask

// misses into three sets from every port while the sweep disables all ways but two
task automatic t_dwell_sweep_two_ways();
  longint start;
  logic [31:0] v;
  bit ok;
  configure_map(1, 8);
  enter_directed();
  all_unlimited();
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].max_outst = 16;

  // four ways of the three sets filled first, so the sweep has entries to evict there
  expect_command(CMD_SET_WAYS, 16'h000f);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < 4; i++) do_op(p, OP_LOAD, L((i % 3) + longint'(PF_SETS) * (800 + p * 4 + i)));
  wait_idle();

  apb.write_ok(REG_CMD, {16'h0003, 12'd0, CMD_SET_WAYS});
  start = cycle;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < 96; i++) do_op(p, OP_LOAD, L((i % 3) + longint'(PF_SETS) * (1 + p * 96 + i)));
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_BUSY_BIT]) tb_error("way-disable sweep not running under the misses");
  wait_idle(200000);
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  if (!ok) tb_error("way-disable sweep still busy");
  $display("misses and sweep done in %0d cycles", cycle - start);
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'h0003) tb_error($sformatf("WAY_EN %h, expected 0003", v));
  step(0, OP_LOAD, L(1));
  step_store(1, L(1), 4400);
  step(2, OP_NC_READ, L(1));
endtask

// a request flit presented for the edge at which rst_n is already low is ignored
logic [NUM_PORTS*REQ_W-1:0] reset_flit_lanes;

task automatic t_reset_flit();
  req_msg_t m;
  configure_map();
  step_store(1, L(60), 4500);
  m = '{default: '0};
  m.opc = REQ_RD_SHARED;
  m.rtag = 7;
  m.addr = addr_of(L(61));
  reset_flit_lanes = '0;
  reset_flit_lanes[REQ_W+:REQ_W] = pack_req(m);
  fork
    reset_home(10);
    begin
      @(negedge rst_n);
      force req_in_flit = reset_flit_lanes;
      force req_in_valid = NUM_PORTS'(2);
      @(posedge clk);
      #0.1;
      release req_in_valid;
      release req_in_flit;
    end
  join
  configure_map();
  step(1, OP_LOAD, L(61));
  step_store(2, L(61), 4501);
  step(2, OP_NC_READ, L(60));
  step(3, OP_LOAD, L(61));
endtask

task automatic run_bound_test(string name, output bit found);
  found = 1;
  case (name)
    "dwell_slow_memory": t_dwell_slow_memory();
    "progress_slow_memory": t_progress_slow_memory();
    "dwell_flood_posted": t_dwell_flood_posted();
    "dwell_sweep_two_ways": t_dwell_sweep_two_ways();
    "reset_flit": t_reset_flit();
    default: found = 0;
  endcase
endtask
