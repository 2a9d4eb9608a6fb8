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

// cycle of port p's next request flit and of the REQ credit that shows it accepted
task automatic wait_accepted(int p, output longint sent, output longint accepted);
  wait_req_flit(p);
  sent = cycle;
  accepted = -1;
  while (accepted < 0 && cycle - sent < 1000) begin
    @(posedge clk);
    if (req_in_credit[p]) accepted = cycle;
  end
  if (accepted < 0) tb_error($sformatf("port %0d: no REQ credit within 1000 cycles of its request", p));
endtask

// Sockets 1 to 5 answer no probe. Ports 2 to 5 take line V in turn, each from the silent owner
// before it, and the eviction of V that port 0's miss on N starts ends the chain on socket 5. Port
// 6's read of N waits for port 0's entry, which waits for that eviction.
task automatic t_evict_wait_silent();
  localparam int PRESCALE = 7;
  localparam int PROBE_LIMIT = 15;
  localparam int PULL_LIMIT = 2;
  localparam int CREDIT_LIMIT = 2;
  localparam int TICK = 1 << (PRESCALE + 4);
  localparam int PERIOD = (PROBE_LIMIT + 2 * PULL_LIMIT + 2 * CREDIT_LIMIT) * TICK;
  localparam int SHORTEST_WAIT = (PROBE_LIMIT - 1) * TICK + 1;
  localparam int LAST_SILENT = 5;
  lineaddr_t victim;
  lineaddr_t line;
  int readers[2] = '{0, 6};
  logic [31:0] v;
  longint sent[NUM_PORTS];
  longint accepted[NUM_PORTS];
  longint data_at[NUM_PORTS];
  int data_htag[NUM_PORTS];
  longint probe_at[NUM_PORTS];
  int probe_count[NUM_PORTS];
  longint timed_out[NUM_PORTS];
  longint checked_before;
  longint poisoned_before;
  longint start;
  prb_msg_t probe;
  rsp_msg_t response;
  bit chain_done;
  bit ok;
  int count;
  configure_map();
  enter_directed();
  expect_command(CMD_SET_WAYS, 16'h0001);
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'h0001) tb_error($sformatf("WAY_EN %h, expected 0001", v));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  apb.write_ok(TB_REG_TIMEOUT, 32'(PRESCALE) << TB_TIMEOUT_PRESCALE_LSB | 32'(PROBE_LIMIT) << TB_TIMEOUT_PROBE_LSB |
               32'(PULL_LIMIT) << TB_TIMEOUT_PULL_LSB | 32'(CREDIT_LIMIT) << TB_TIMEOUT_CREDIT_LSB);

  // the request life bound is raised past port 6's wait, which five probe timeouts make legal
  chk.age_limit = 200000;

  victim = set_line(300, 0);
  line = set_line(300, 1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_status[p].delete(longint'(victim));
    read_status[p].delete(longint'(line));
    data_at[p] = -1;
    data_htag[p] = -1;
    probe_at[p] = -1;
    probe_count[p] = 0;
    timed_out[p] = -1;
    sent[p] = -1;
    accepted[p] = -1;
  end
  checked_before = stat_reads_checked;
  poisoned_before = stat_status_poison;

  step(1, OP_RD_EXCL, victim);
  if (cache_state(1, victim) != CST_M) tb_error("socket 1 does not hold V in M");
  for (int p = 1; p <= LAST_SILENT; p++) sock_cfg[p].mute_probes = 1;

  chain_done = 0;
  fork
    // probes of V and data responses at the ports
    while (!chain_done) begin
      @(posedge clk);
      for (int q = 0; q < NUM_PORTS; q++) begin
        probe = unpack_prb(prb_out_flit[q*PRB_W+:PRB_W]);
        if (prb_out_valid[q] && probe.line == victim) begin
          if (probe_count[q] == 0) probe_at[q] = cycle;
          probe_count[q]++;
          if (probe.opc != PRB_INV) tb_error($sformatf("probe %0d of V to socket %0d, expected PRB_INV", probe.opc, q));
        end
        response = unpack_rsp(rsp_out_hdr[q*RSP_HDR_W+:RSP_HDR_W]);
        if (rsp_out_valid[q] && response.opc == RSP_DATA && data_at[q] < 0) begin
          data_at[q] = cycle;
          data_htag[q] = int'(response.htag);
        end
      end
    end

    begin
      // each request sent once the one before has been accepted
      for (int p = 2; p <= LAST_SILENT; p++) begin
        do_op(p, OP_RD_EXCL, victim);
        wait_accepted(p, sent[p], accepted[p]);
      end
      do_op(0, OP_RD_SHARED, line);
      wait_accepted(0, sent[0], accepted[0]);
      do_op(6, OP_RD_SHARED, line);
      wait_accepted(6, sent[6], accepted[6]);

      // one timeout per silent socket, each logged into an empty log
      for (int k = 1; k <= LAST_SILENT; k++) begin
        timeout_suspect[k] = 1;
        start = cycle;
        while (!irq_error && cycle - start < PERIOD + 4096) @(posedge clk);
        if (!irq_error) begin
          tb_error($sformatf("no probe timeout of socket %0d within %0d cycles", k, cycle - start));
          break;
        end
        timed_out[k] = cycle;
        $display("%0d probe timeout of socket %0d logged", cycle, k);
        expect_log(2'b11, ERR_PROBE_TIMEOUT, k, k, $sformatf("timeout of socket %0d", k));
        read_class(ERR_PROBE_TIMEOUT, count);
        apb.read_ok(REG_ERR_COUNT, v);
        if (count != 1 || v[15:0] != 1)
          tb_error($sformatf("timeout of socket %0d: %0d timeouts and %0d errors counted, expected one", k, count,
                             v[15:0]));
        give_up_socket(k, 1);
        apb.write_ok(REG_ERR_CLEAR, 32'h1);
        for (int i = 0; i < 8 && irq_error; i++) @(posedge clk);
        if (irq_error) tb_error($sformatf("irq_error still high after the clear of socket %0d's timeout", k));
      end

      start = cycle;
      while (data_at[6] < 0 && cycle - start < 4096) @(posedge clk);
      chain_done = 1;
    end
  join

  // each owner probed once, and only after the loss of the one before it
  for (int q = 0; q < NUM_PORTS; q++) begin
    if (probe_count[q] != ((q >= 1 && q <= LAST_SILENT) ? 1 : 0))
      tb_error($sformatf("%0d probes of V to socket %0d", probe_count[q], q));
    if (q < 1 || q > LAST_SILENT || timed_out[q] < 0 || probe_at[q] < 0) continue;
    $display("socket %0d probed at %0d, timed out %0d cycles after", q, probe_at[q], timed_out[q] - probe_at[q]);
    if (q > 1 && probe_at[q] < timed_out[q-1])
      tb_error($sformatf("socket %0d probed at %0d, before socket %0d timed out at %0d", q, probe_at[q], q - 1,
                         timed_out[q-1]));
    if (timed_out[q] - probe_at[q] < SHORTEST_WAIT - 16 || timed_out[q] - probe_at[q] > PROBE_LIMIT * TICK + 16)
      tb_error($sformatf("socket %0d timed out %0d cycles after its probe, limit %0d ticks of %0d", q,
                         timed_out[q] - probe_at[q], PROBE_LIMIT, TICK));
  end

  // each RD_EXCL poisoned by the loss of the owner before it
  for (int p = 2; p <= LAST_SILENT; p++) begin
    if (data_at[p] < 0 || timed_out[p-1] < 0 || data_at[p] < timed_out[p-1] - 1)
      tb_error($sformatf("port %0d's RD_EXCL answered at %0d, socket %0d timed out at %0d", p, data_at[p], p - 1,
                         timed_out[p-1]));
    if (!read_status[p].exists(longint'(victim)) || read_status[p][longint'(victim)] != STS_POISON)
      tb_error($sformatf("port %0d's RD_EXCL of V not answered with STS_POISON", p));
  end

  // the miss does not wait for its eviction, and the read behind it waits for the whole chain
  foreach (readers[i])
    $display("port %0d's RD_SHARED of N (htag %0d) accepted at %0d, answered %0d cycles after", readers[i],
             data_htag[readers[i]], accepted[readers[i]], data_at[readers[i]] - accepted[readers[i]]);
  if (data_at[0] < 0 || data_at[0] - accepted[0] >= TICK)
    tb_error($sformatf("port 0's RD_SHARED answered at %0d, accepted at %0d", data_at[0], accepted[0]));
  if (data_at[6] < 0) tb_error("port 6's RD_SHARED of N never answered");
  else begin
    if (data_at[6] - accepted[6] <= 4 * SHORTEST_WAIT)
      tb_error($sformatf("port 6's RD_SHARED answered %0d cycles after it was accepted, expected more than %0d",
                         data_at[6] - accepted[6], 4 * SHORTEST_WAIT));
    if (data_at[LAST_SILENT] >= 0 && timed_out[LAST_SILENT] >= 0 && data_at[6] < timed_out[LAST_SILENT])
      tb_error($sformatf("port 6's RD_SHARED answered at %0d, before socket 5 timed out at %0d", data_at[6],
                         timed_out[LAST_SILENT]));
  end
  wait_ports(8'h41);
  foreach (readers[i])
    if (!read_status[readers[i]].exists(longint'(line)) || read_status[readers[i]][longint'(line)] != STS_OK)
      tb_error($sformatf("port %0d's RD_SHARED of N not answered with STS_OK", readers[i]));

  // the reference model compared the three clean reads and predicted the four poisoned ones
  if (stat_reads_checked != checked_before + 3)
    tb_error($sformatf("%0d reads checked by the reference model, expected 3", stat_reads_checked - checked_before));
  if (stat_status_poison != poisoned_before + 4)
    tb_error($sformatf("%0d reads expected poisoned by the reference model, expected 4",
                       stat_status_poison - poisoned_before));

  // the five removals, and V left poisoned in memory by its eviction
  apb.poll(REG_SOCKET_EN, 32'hff, 32'hc1, 40000, ok);
  if (!ok) tb_error("sockets 1 to 5 not all removed");
  wait_busy_clear("removal of sockets 1 to 5");
  apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
  for (int p = 1; p <= LAST_SILENT; p++) begin
    sock_cfg[p].mute_probes = 0;
    link_discard[p] = 0;
  end
  drain_memory();
  expect_memory_poison(victim, 1, "eviction of V after the loss of its owner");
  step(7, OP_NC_READ, victim);
  if (!read_status[7].exists(longint'(victim)) || read_status[7][longint'(victim)] != STS_POISON)
    tb_error("NC_READ of V after its eviction not answered with STS_POISON");
  idle_mask = 8'hc1;
endtask

task automatic run_bound_test(string name, output bit found);
  found = 1;
  case (name)
    "dwell_slow_memory": t_dwell_slow_memory();
    "progress_slow_memory": t_progress_slow_memory();
    "dwell_flood_posted": t_dwell_flood_posted();
    "dwell_sweep_two_ways": t_dwell_sweep_two_ways();
    "reset_flit": t_reset_flit();
    "evict_wait_silent": t_evict_wait_silent();
    default: found = 0;
  endcase
endtask
