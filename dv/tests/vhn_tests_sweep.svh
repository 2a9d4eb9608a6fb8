// error-log, timeout and counter registers
localparam logic [11:0] TB_REG_TIMEOUT = 12'h044;
localparam logic [11:0] TB_REG_ERR_CLASS_BASE = 12'h050;
localparam logic [11:0] TB_REG_PERF_BASE = 12'h300;
localparam int TB_ERR_CLASSES = 9;
localparam int TB_ERR_OVERFLOW_BIT = 2;
localparam int TB_ERR_PORT_LSB = 8;
localparam int TB_ERR_TID_LSB = 16;
localparam int TB_TIMEOUT_PRESCALE_LSB = 0;
localparam int TB_TIMEOUT_PROBE_LSB = 8;
localparam int TB_TIMEOUT_PULL_LSB = 12;
localparam int TB_TIMEOUT_CREDIT_LSB = 16;
localparam logic [31:0] TB_TIMEOUT_RESET = 32'h000f_ff04;
localparam int TB_TICK_BASE_LOG2 = 4;
localparam int TB_PERF_W = 48;

typedef enum int {
  PC_RD_SHARED,
  PC_RD_EXCL,
  PC_UPGRADE,
  PC_WRITEBACK,
  PC_EVICT_CLEAN,
  PC_NC_READ,
  PC_NC_WRITE,
  PC_ATOMIC,
  PC_FLUSH_FENCE,
  PC_PRB_DIRECTED,
  PC_PRB_BCAST,
  PC_PF_HIT,
  PC_PF_MISS,
  PC_PF_EVICT,
  PC_SPEC_DROP,
  PC_AXI_READ,
  PC_AXI_WRITE,
  PC_WB_MERGE,
  PC_WB_FWD,
  PC_TRK_FULL,
  PC_REQ_STALL,
  PC_NUM
} perf_counter_e;

// probe-filter set of a line, from its local line address
function automatic int pf_set_of(lineaddr_t line);
  return int'(sys_to_local(line) % PF_SETS);
endfunction

// distinct lines cached anywhere, counted per probe-filter set
function automatic void cached_per_set(ref int count[int]);
  bit seen[longint];
  longint lines[$];
  count.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    cache_keys(p, lines);
    foreach (lines[k])
      if (!seen.exists(lines[k])) begin
        int s;
        seen[lines[k]] = 1;
        s = pf_set_of(lineaddr_t'(lines[k]));
        if (count.exists(s)) count[s]++;
        else count[s] = 1;
      end
  end
endfunction

task automatic show_set(int set);
  longint lines[$];
  for (int p = 0; p < NUM_PORTS; p++) begin
    cache_keys(p, lines);
    foreach (lines[k])
      if (pf_set_of(lineaddr_t'(lines[k])) == set)
        $display("  set %0d: line %h held %s by port %0d", set, lines[k], cst_name(cache_state(p, lineaddr_t'(lines[k]))), p);
  end
endtask

// in directed mode every cached line has an entry, so no set caches more lines than it has enabled ways
task automatic check_set_occupancy(logic [15:0] ways, string where);
  int count[int];
  int limit;
  int worst;
  limit = $countones(ways);
  worst = 0;
  cached_per_set(count);
  foreach (count[s]) begin
    if (count[s] > worst) worst = count[s];
    if (count[s] > limit) begin
      if (errors < 4) show_set(s);
      tb_error($sformatf("%s: set %0d caches %0d lines with %0d ways enabled", where, s, count[s], limit));
    end
  end
  $display("%0d %s: at most %0d lines cached per set, %0d ways enabled", cycle, where, worst, limit);
endtask

task automatic expect_way_en(logic [15:0] ways);
  logic [31:0] v;
  apb.read_ok(REG_WAY_EN, v);
  if (v != {16'd0, ways}) tb_error($sformatf("WAY_EN %h, expected %h", v, ways));
endtask

task automatic set_ways(logic [15:0] ways);
  expect_command(CMD_SET_WAYS, ways);
  expect_way_en(ways);
endtask

// a refused command sets REFUSED and logs ERR_REFUSED with the command word
task automatic expect_refused(logic [3:0] op, logic [15:0] arg, string why);
  logic [31:0] v;
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CMD, {arg, 12'd0, op});
  apb.read_ok(REG_CMD_STATUS, v);
  if (!v[CMDST_REFUSED_BIT]) tb_error($sformatf("command %0d argument %h accepted: %s", op, arg, why));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_REFUSED) tb_error($sformatf("error code %0d after a refused command, expected ERR_REFUSED", v[3:0]));
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v != {arg, 12'd0, op}) tb_error($sformatf("refused command logged as %h, expected %h", v, {arg, 12'd0, op}));
endtask

// the sockets are idle, and the home has sent no probe and issued no memory access for a while, so a grant
// whose victim is still being evicted has settled
task automatic quiesce();
  longint activity;
  longint quiet_since;
  stop_random();
  wait_idle();
  quiet_since = cycle;
  activity = stat_prb_out + stat_ar + stat_aw;
  while (cycle - quiet_since < 300) begin
    @(posedge clk);
    if (stat_prb_out + stat_ar + stat_aw != activity) begin
      activity = stat_prb_out + stat_ar + stat_aw;
      quiet_since = cycle;
    end
  end
  wait_idle();
endtask

// disable and re-enable ways in directed mode under traffic
task automatic t_way_disable_directed();
  logic [15:0] steps[$] = '{16'h00ff, 16'hffff, 16'h0f0f, 16'h0001, 16'h8000, 16'hffff};
  configure_map();
  enter_directed();
  random_knobs(300, 0);
  wait_cycles(3000);
  foreach (steps[i]) begin
    set_ways(steps[i]);
    wait_cycles(1500);
    quiesce();
    check_set_occupancy(steps[i], $sformatf("after WAY_EN %h", steps[i]));
    random_knobs(300, i % 2);
    wait_cycles(1500);
  end
endtask

// ways set in broadcast mode hold through warm-up, and a command during warm-up is refused
task automatic t_way_disable_warmup();
  bit ok;
  logic [1:0] mode;
  configure_map();
  random_knobs(200, 0);
  wait_cycles(1000);
  set_ways(16'h00f0);
  wait_cycles(1000);

  // warm-up held open by one socket
  sock_cfg[7].random_en = 0;
  sock_cfg[7].flush_hold = 1;
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  ref_mode = MODE_WARMUP;
  mode_uncertain = 0;
  wait_cycles(1500);
  expect_refused(CMD_SET_WAYS, 16'hffff, "a flow is running");
  expect_refused(CMD_SET_WAYS, 16'h0000, "no way would stay enabled");
  expect_way_en(16'h00f0);
  mode_uncertain = 1;
  mode_epoch++;
  sock_cfg[7].flush_hold = 0;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up", mode));
  ref_mode = MODE_DIRECTED;
  mode_uncertain = 0;
  wait_cycles(2000);
  quiesce();
  check_set_occupancy(16'h00f0, "directed after warm-up with ways 4 to 7");

  // re-enable, then disable under directed traffic
  random_knobs(200, 0);
  set_ways(16'hffff);
  wait_cycles(2000);
  set_ways(16'h0003);
  wait_cycles(1500);
  quiesce();
  check_set_occupancy(16'h0003, "after WAY_EN 0003");
endtask

// a way is disabled while an allocation into it is in flight: the line keeps one entry listing every holder
task automatic inflight_case(longint slot, logic [15:0] ways_after);
  lineaddr_t x;
  lineaddr_t others[$];
  logic [31:0] v;
  bit ok;
  int count[int];
  int set;
  x = L(slot);
  set = pf_set_of(x);
  mem_cfg.rd_lat_min = 400;
  mem_cfg.rd_lat_max = 400;

  // two readers, the second chained behind the first's allocation
  do_op(1, OP_LOAD, x);
  wait_cycles(30);
  do_op(2, OP_LOAD, x);
  wait_cycles(20);
  if (!sock_busy[1]) tb_error("the first read finished before the way was disabled");
  apb.write_ok(REG_CMD, {ways_after, 12'd0, CMD_SET_WAYS});
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error($sformatf("SET_WAYS %h refused with an allocation in flight", ways_after));
  mem_cfg.rd_lat_min = 20;
  mem_cfg.rd_lat_max = 20;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  if (!ok) tb_error("sweep never finished");
  expect_way_en(ways_after);
  wait_idle();

  // every holder is found by a write
  step(3, OP_LOAD, x);
  step(4, OP_LOAD, x);
  step_store(5, x, 1900 + int'(slot));
  step(6, OP_NC_READ, x);
  step(1, OP_LOAD, x);
  step(2, OP_LOAD, x);

  // fill the set's enabled ways; with one entry for x no line is evicted
  for (int k = 1; k < $countones(ways_after); k++) others.push_back(L(slot + longint'(k) * PF_SETS));
  foreach (others[i]) do_op(3 + i % 4, OP_LOAD, others[i]);
  quiesce();
  cached_per_set(count);
  if (!count.exists(set) || count[set] != $countones(ways_after))
    tb_error($sformatf("set %0d caches %0d lines after %0d distinct reads into %0d enabled ways", set,
                       count.exists(set) ? count[set] : 0, others.size() + 1, $countones(ways_after)));
  foreach (others[i]) if (!holds(3 + i % 4, others[i])) tb_error($sformatf("line %h was evicted from a set with a free way", others[i]));
  if (!holds(1, x) || !holds(2, x)) tb_error("the in-flight line lost a holder while its set had free ways");
  step_store(7, x, 1950 + int'(slot));
  check_set_occupancy(ways_after, "after the in-flight case");
endtask

task automatic t_way_disable_inflight();
  configure_map();
  all_unlimited();
  enter_directed();
  // an empty filter allocates the lowest way, which is then disabled
  inflight_case(5, 16'hfffe);
  set_ways(16'hffff);

  // way 0 of the next set holds a settled entry and way 1 takes the miss; both are disabled
  step(0, OP_LOAD, L(6));
  inflight_case(6 + PF_SETS * 40, 16'hfffc);
endtask

// one command disables some ways and enables others: the disabled ones are still swept
task automatic t_way_disable_swap();
  logic [15:0] steps[$] = '{16'h0001, 16'h8000, 16'h00f0, 16'h0f0e};
  configure_map();
  all_unlimited();
  enter_directed();
  foreach (steps[i]) begin
    lineaddr_t x;
    x = L(7 + PF_SETS * i);
    set_ways(steps[i]);
    step(i % NUM_PORTS, OP_LOAD, x);
    if (i + 1 < steps.size()) begin
      set_ways(steps[i+1]);
      if ((steps[i] & ~steps[i+1]) != 0 && holds(i % NUM_PORTS, x))
        tb_error($sformatf("WAY_EN %h to %h: line %h in a disabled way kept its holder", steps[i], steps[i+1], x));
    end
  end
  check_set_occupancy(steps[steps.size()-1], "after the swaps");
endtask

// the sweep runs while normal misses evict on a small filter
task automatic t_way_disable_bie();
  configure_map();
  enter_directed();
  random_knobs(600, 1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].cache_sets = 16;
    sock_cfg[p].cache_ways = 4;
    sock_cfg[p].w_evict = 2;
  end
  wait_cycles(4000);
  set_ways(16'h0ff0);
  wait_cycles(2000);
  set_ways(16'hffff);
  wait_cycles(1000);
  set_ways(16'h0003);
  wait_cycles(3000);
  quiesce();
  check_set_occupancy(16'h0003, "after sweeps under evictions");
endtask

// reset of the home in the middle of a sweep
task automatic t_way_disable_reset();
  logic [31:0] v;
  bit err;
  configure_map();
  enter_directed();
  random_knobs(300, 0);
  wait_cycles(3000);
  apb.write_ok(REG_CMD, {16'h00ff, 12'd0, CMD_SET_WAYS});
  wait_cycles(100);
  if (!reconfig_busy) tb_error("the sweep ended before the reset, so the reset did not hit it");
  stop_random();
  reset_home(6, 0);

  wait_cycles(2);
  apb.read(REG_STATUS, v, err);
  if (err) tb_error("STATUS read refused after reset ended");
  wait_home_ready();
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_BUSY_BIT]) tb_error("STATUS.BUSY set after reset");
  if (v[STATUS_MODE_LSB+:2] != MODE_BROADCAST) tb_error("home left reset in a mode other than broadcast");
  expect_way_en(16'hffff);

  // lines cached across the reset stay coherent, then the sweep runs again from the start
  configure_map();
  random_knobs(300, 0);
  wait_cycles(2000);
  enter_directed();
  wait_cycles(2000);
  set_ways(16'h00ff);
  wait_cycles(1000);
  quiesce();
  check_set_occupancy(16'h00ff, "sweep after the reset");
endtask

// commands refused around ways
task automatic t_way_disable_refuse();
  logic [31:0] v;
  logic [1:0] mode;
  bit refused;
  bit ok;
  configure_map();

  // no enabled way: broadcast takes it, warm-up is refused
  run_command(CMD_SET_WAYS, 16'h0000, refused);
  if (refused) tb_error("SET_WAYS 0 refused in broadcast mode");
  expect_way_en(16'h0000);
  expect_refused(CMD_DIRECTED, 16'd0, "warm-up with no enabled way");
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after a refused warm-up", mode));
  set_ways(16'hffff);

  // directed mode keeps one way
  enter_directed();
  expect_refused(CMD_SET_WAYS, 16'h0000, "directed mode with no enabled way");
  expect_way_en(16'hffff);

  // a second command while a sweep runs
  random_knobs(300, 0);
  wait_cycles(3000);
  apb.write_ok(REG_CMD, {16'h00ff, 12'd0, CMD_SET_WAYS});
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_BUSY_BIT]) tb_error("the sweep ended before the second command");
  expect_refused(CMD_SET_WAYS, 16'hffff, "a sweep is running");
  expect_refused(CMD_BROADCAST, 16'd0, "a sweep is running");
  expect_refused(CMD_DIRECTED, 16'd0, "a sweep is running");
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 40000, ok);
  if (!ok) tb_error("sweep never finished");
  expect_way_en(16'h00ff);
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after a refused broadcast command", mode));
  quiesce();
  check_set_occupancy(16'h00ff, "after the refused commands");
endtask

// longest run of cycles with a request waiting and no REQ credit returned, while a sweep is timed
int sweep_gap_now;
int sweep_gap_max;
bit sweep_gap_on;
always @(posedge clk)
  if (sweep_gap_on) begin
    bit waiting;
    waiting = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (req_txq[p].size() > 0) waiting = 1;
    if (waiting && req_in_credit == 0) sweep_gap_now++;
    else sweep_gap_now = 0;
    if (sweep_gap_now > sweep_gap_max) sweep_gap_max = sweep_gap_now;
  end

// every way of sets 0 to sets - 1 gets a clean line, the lines spread over all sockets
task automatic fill_sets(int sets);
  int count[int];
  longint cached;
  longint fill_lines;
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].unlimited = 1;
    sock_cfg[p].max_outst = 32;
  end
  fill_lines = longint'(sets) * PF_WAYS;
  for (longint w = 0; w < PF_WAYS; w++)
    for (longint s = 0; s < sets; s++) begin
      longint i;
      i = w * PF_SETS + s;
      do_op(int'(i % NUM_PORTS), OP_LOAD, L(i));
    end
  wait_idle(int'(fill_lines * 4));
  cached_per_set(count);
  cached = 0;
  foreach (count[s]) cached += count[s];
  $display("%0d filter filled: %0d lines cached in %0d sets", cycle, cached, count.size());
  if (cached != fill_lines) tb_error($sformatf("%0d of %0d fill lines still cached", cached, fill_lines));
endtask

// 8 ways disabled under the load that runs, timed from the CMD write to the fall of reconfig_busy
task automatic timed_way_disable(string label, longint limit);
  longint start;
  longint sweep_cycles;
  logic [31:0] v;
  sweep_gap_now = 0;
  sweep_gap_max = 0;
  sweep_gap_on = 1;
  apb.write_ok(REG_CMD, {16'h00ff, 12'd0, CMD_SET_WAYS});
  start = cycle;
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error("SET_WAYS 00ff refused in directed mode");
  while (reconfig_busy && cycle - start < limit) @(posedge clk);
  sweep_cycles = cycle - start;
  sweep_gap_on = 0;
  if (reconfig_busy) tb_error($sformatf("sweep still running after %0d cycles", limit));
  expect_way_en(16'h00ff);
  $display("%s: 8 ways disabled in %0d cycles (target 300000), longest acceptance gap %0d cycles (target 64)",
           label, sweep_cycles, sweep_gap_max);
  if (sweep_cycles > 300000) tb_error($sformatf("sweep took %0d cycles, above 300000", sweep_cycles));
  if (sweep_gap_max > 64) tb_error($sformatf("no request accepted for %0d cycles during the sweep", sweep_gap_max));
endtask

// full filter, reads of uncached lines at the full rate, 8 ways disabled
task automatic t_perf_reconfig();
  longint limit;
  int load_pct;
  if (!$value$plusargs("SWEEP_LIMIT=%d", limit)) limit = 400000;
  if (!$value$plusargs("LOAD=%d", load_pct)) load_pct = 100;
  configure_map();
  enter_directed();
  chk.sweep_period = 0;
  chk.age_limit = 400000;
  fill_sets(PF_SETS);

  // offered load as in the throughput measurement, from lines outside the fill
  mem_cfg.rd_lat_min = 60;
  mem_cfg.rd_lat_max = 60;
  for (int p = 0; p < 4; p++) begin
    sock_cfg[p].random_en = 1;
    sock_cfg[p].issue_pct = load_pct;
    sock_cfg[p].max_outst = 128;
    sock_cfg[p].pool_base = L(longint'(PF_SETS) * PF_WAYS);
    sock_cfg[p].pool_lines = int'(BLOCK_LINES / 2);
    sock_cfg[p].fresh_lines = 1;
    sock_cfg[p].w_load = 100;
    sock_cfg[p].w_store = 0;
    sock_cfg[p].w_evict = 0;
    sock_cfg[p].w_nc_read = 0;
    sock_cfg[p].w_nc_write = 0;
    sock_cfg[p].w_atomic = 0;
    link_cfg[p].prb_depth = 16;
    link_cfg[p].rsp_depth = 16;
  end
  wait_cycles(2000);
  timed_way_disable("reconfiguration", limit);

  quiesce();
  check_set_occupancy(16'h00ff, "after the measured sweep");
endtask

// a quarter of the shipped filter full, all eight ports reading fresh lines as fast as their credits
// allow, and a memory that takes one read in 8 cycles, so that entries free one at a time
task automatic t_perf_reconfig_trickle();
  longint limit;
  int sets;
  if (!$value$plusargs("SWEEP_LIMIT=%d", limit)) limit = 400000;
  configure_map();
  enter_directed();
  chk.sweep_period = 0;
  chk.age_limit = 400000;
  sets = PF_SETS < 1024 ? PF_SETS : 1024;
  fill_sets(sets);

  mem_cfg.rd_lat_min = 60;
  mem_cfg.rd_lat_max = 60;
  mem_cfg.ar_period = 8;
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].max_outst = 128;
    link_cfg[p].prb_depth = 31;
    link_cfg[p].rsp_depth = 31;
    link_cfg[p].credit_pct = 100;
  end
  fresh_base = longint'(PF_SETS) * PF_WAYS;
  fresh_span = BLOCK_LINES / 2;
  fresh_ports = '1;
  wait_cycles(3000);
  timed_way_disable("reconfiguration, one read in 8 cycles", limit);

  stop_fresh_reads();
  mem_cfg.ar_period = 0;
  quiesce();
  check_set_occupancy(16'h00ff, "after the measured sweep");
endtask

// sweep evictions taken, the longest wait of one for its entry, and the cycles in which the general
// pool had at most one unit of room, while a sweep is timed
longint full_sweep_taken;
int full_sweep_wait_now;
int full_sweep_wait_max;
longint full_sweep_cycles;
longint full_sweep_tight;
bit full_sweep_on;
`ifndef VHN_NETLIST
always @(posedge clk)
  if (full_sweep_on) begin
    full_sweep_cycles++;
    if (dut.u_tracker.u_alloc.gen_room_q <= 1) full_sweep_tight++;
    if (dut.bie_sw_valid && dut.trk_sw_ready) full_sweep_taken++;
    if (dut.bie_sw_valid && !dut.trk_sw_ready) full_sweep_wait_now++;
    else full_sweep_wait_now = 0;
    if (full_sweep_wait_now > full_sweep_wait_max) full_sweep_wait_max = full_sweep_wait_now;
  end
`endif

task automatic full_sweep_begin();
  full_sweep_taken = 0;
  full_sweep_wait_now = 0;
  full_sweep_wait_max = 0;
  full_sweep_cycles = 0;
  full_sweep_tight = 0;
  sweep_gap_now = 0;
  sweep_gap_max = 0;
  sweep_gap_on = 1;
  full_sweep_on = 1;
endtask

// time a flow that has started, then report what its sweep did
task automatic full_sweep_end(string what, longint start, longint limit);
  while (reconfig_busy && cycle - start < limit) @(posedge clk);
  full_sweep_on = 0;
  sweep_gap_on = 0;
  $display("%0d %s: %0d cycles, %0d sweep evictions, longest wait for an entry %0d cycles, room of at most one in %0d of %0d cycles, longest acceptance gap %0d cycles",
           cycle, what, cycle - start, full_sweep_taken, full_sweep_wait_max, full_sweep_tight, full_sweep_cycles,
           sweep_gap_max);
  if (reconfig_busy) tb_error($sformatf("%s still running after %0d cycles", what, limit));
  if (full_sweep_taken == 0) tb_error($sformatf("%s evicted nothing", what));
  if (full_sweep_tight * 2 < full_sweep_cycles) tb_error($sformatf("%s: the general pool was not kept full", what));
endtask

// reads of uncached lines from ports 0 to 3, as many as the tracker takes
task automatic full_tracker_load(bit on);
  for (int p = 0; p < 4; p++) begin
    sock_cfg[p].random_en = on;
    sock_cfg[p].unlimited = 1;
    sock_cfg[p].issue_pct = 100;
    sock_cfg[p].max_outst = 128;
    sock_cfg[p].pool_base = L(BLOCK_LINES / 2);
    sock_cfg[p].pool_lines = int'(BLOCK_LINES / 2);
    sock_cfg[p].fresh_lines = 1;
    sock_cfg[p].w_load = 100;
    sock_cfg[p].w_store = 0;
    sock_cfg[p].w_evict = 0;
    sock_cfg[p].w_nc_read = 0;
    sock_cfg[p].w_nc_write = 0;
    sock_cfg[p].w_atomic = 0;
    link_cfg[p].prb_depth = 16;
    link_cfg[p].rsp_depth = 16;
  end
endtask

// a way-disable sweep and the removal sweep of a socket lost in directed mode, while ports 0 to 3
// keep the general pool full, and with +AR_PERIOD the memory takes one read in that many cycles so
// that entries free one at a time
task automatic t_sweep_tracker_full();
`ifdef VHN_NETLIST
  tb_error("sweep_tracker_full reads signals inside the RTL");
`else
  lineaddr_t owned[$];
  logic [31:0] v;
  longint start;
  longint limit;
  int ar_period;
  if (!$value$plusargs("SWEEP_LIMIT=%d", limit)) limit = 300000;
  if (!$value$plusargs("AR_PERIOD=%d", ar_period)) ar_period = 0;
  configure_map();
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  mem_cfg.rd_lat_min = 60;
  mem_cfg.rd_lat_max = 60;

  // lines of ports 4 to 6 in the low ways, which the first sweep evicts
  for (int p = 4; p < 7; p++) begin
    sock_cfg[p].unlimited = 1;
    sock_cfg[p].max_outst = 32;
  end
  for (int i = 0; i < 3 * 64; i++) do_op(4 + i % 3, OP_LOAD, L(i));
  wait_idle();

  // way disable under load
  mem_cfg.ar_period = ar_period;
  full_tracker_load(1);
  wait_cycles(3000);
  full_sweep_begin();
  apb.write_ok(REG_CMD, {16'hff00, 12'd0, CMD_SET_WAYS});
  start = cycle;
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error("SET_WAYS ff00 refused in directed mode");
  full_sweep_end("way-disable sweep", start, limit);
  expect_way_en(16'hff00);

  // port 7 caches lines of its own in the enabled ways, and its link falls under load
  full_tracker_load(0);
  mem_cfg.ar_period = 0;
  wait_idle();
  sock_cfg[7].unlimited = 1;
  sock_cfg[7].max_outst = 32;
  for (int i = 0; i < 64; i++) do_op(7, i % 4 == 0 ? OP_RD_EXCL : OP_LOAD, L(1000 + i));
  wait_idle();
  mem_cfg.ar_period = ar_period;
  full_tracker_load(1);
  wait_cycles(3000);
  full_sweep_begin();
  lose_link(7, 1, owned);
  start = cycle;
  wait_cycles(4);
  full_sweep_end("removal of lost socket 7", start, limit);
  expect_socket_en(8'h7f, "removal under load");

  full_tracker_load(0);
  mem_cfg.ar_period = 0;
  quiesce();
  expect_poisoned(owned, "removal under load");
  check_set_occupancy(16'hff00, "after both sweeps");
  link_down[7] = 0;
  idle_mask = '1;
`endif
endtask

// requests taken and reads answered while a sweep runs
bit overlap_on;
longint overlap_req;
longint overlap_data;
always @(posedge clk)
  if (overlap_on && reconfig_busy)
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_in_valid[p]) overlap_req++;
      if (rsp_out_valid[p] && unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]).opc == RSP_DATA) overlap_data++;
    end

// a full filter loses half its ways while misses into the same sets must each evict a victim from
// the enabled half, so both kinds of back-invalidation run at once and every eviction is known
task automatic t_way_disable_miss_evict();
  localparam int MISSES_PER_SET = 4;
  longint expected[PC_NUM];
  longint delta[PC_NUM];
  int count[int];
  int sets;
  logic [31:0] v;
  bit ok;
  sets = filter_sets();
  configure_map();
  all_unlimited();
  enter_directed();

  // every way of every set holds one line
  for (int k = 0; k < PF_WAYS; k++)
    for (int s = 0; s < sets; s++) do_op((s + k) % NUM_PORTS, OP_LOAD, L(s + longint'(PF_SETS) * k));
  wait_idle();
  cached_per_set(count);
  foreach (count[s])
    if (count[s] != PF_WAYS) tb_error($sformatf("set %0d caches %0d lines after the fill", s, count[s]));
  if (count.size() != sets) tb_error($sformatf("%0d sets cached after the fill of %0d", count.size(), sets));

  // slow answers keep the sweep's evictions going while the misses arrive
  perf_phase_begin();
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].probe_delay_max = 30;
  overlap_req = 0;
  overlap_data = 0;
  overlap_on = 1;
  apb.write_ok(REG_CMD, {16'h00ff, 12'd0, CMD_SET_WAYS});
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error("SET_WAYS 00ff refused in directed mode");
  for (int m = 0; m < MISSES_PER_SET; m++)
    for (int s = 0; s < sets; s++)
      do_op((s + m + 3) % NUM_PORTS, OP_LOAD, L(s + longint'(PF_SETS) * (PF_WAYS + m)));
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 100000, ok);
  if (!ok) tb_error("sweep never finished");
  overlap_on = 0;
  expect_way_en(16'h00ff);
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].probe_delay_max = 0;
  $display("%0d sweep over: %0d requests taken and %0d reads answered while it ran", cycle, overlap_req, overlap_data);
  if (overlap_data == 0) tb_error("no miss completed while the sweep ran, so no back-invalidation met it");

  // the sweep evicts the upper eight ways of every set and each miss exactly one victim
  expected = '{default: -2};
  for (int n = PC_PRB_DIRECTED; n < PC_NUM; n++) expected[n] = -1;
  expected[PC_PF_EVICT] = longint'(sets) * (PF_WAYS / 2 + MISSES_PER_SET);
  perf_phase_end("sweep beside misses", 1, expected, delta);
  cached_per_set(count);
  foreach (count[s])
    if (count[s] != PF_WAYS / 2)
      tb_error($sformatf("set %0d caches %0d lines after the sweep, expected %0d", s, count[s], PF_WAYS / 2));

  // A later miss may choose an earlier one as its victim, so which lines stay cached is free. Stores
  // to one line of each set check that the filter still finds whoever holds it.
  for (int s = 0; s < sets; s++) step_store(s % NUM_PORTS, L(s + longint'(PF_SETS) * PF_WAYS), 4000 + s);
  check_set_occupancy(16'h00ff, "after the sweep beside misses");
endtask

// htag of the last probe sent for each line, and the line of each port's last probe of each htag
int probe_htag[longint];
longint probe_line[NUM_PORTS][int];
bit inv_lines[longint];
always @(posedge clk)
  for (int p = 0; p < NUM_PORTS; p++)
    if (prb_out_valid[p]) begin
      prb_msg_t m;
      m = unpack_prb(prb_out_flit[p*PRB_W+:PRB_W]);
      probe_htag[longint'(m.line)] = int'(m.htag);
      probe_line[p][int'(m.htag)] = longint'(m.line);
      if (m.opc == PRB_INV) inv_lines[longint'(m.line)] = 1;
    end

// nothing new on AW or PRB from the cycle after sync_flood_req rises
longint flood_cycle = -1;
bit aw_held;
always @(posedge clk) begin
  if (sync_flood_req && flood_cycle < 0) flood_cycle = cycle;
  if (flood_cycle >= 0 && cycle > flood_cycle + 1 && rst_n) begin
    if (prb_out_valid != 0) tb_error($sformatf("probe sent %0d cycles after sync flood", cycle - flood_cycle));
    if (m_axi_awvalid && !aw_held) tb_error($sformatf("new AXI write address %0d cycles after sync flood", cycle - flood_cycle));
  end
  aw_held = m_axi_awvalid && !m_axi_awready;
  if (!rst_n) flood_cycle = -1;
end

// AXI write beats, and the requests taken and memory reads issued once a sync flood has held
longint flood_aw_beats;
longint flood_w_beats;
longint flood_credits;
longint flood_reads;
always @(posedge clk)
  if (rst_n) begin
    if (m_axi_awvalid && m_axi_awready) flood_aw_beats++;
    if (m_axi_wvalid && m_axi_wready) flood_w_beats++;
    if (flood_cycle >= 0 && cycle > flood_cycle + 1) begin
      flood_credits += $countones(req_in_credit);
      if (m_axi_arvalid && m_axi_arready) flood_reads++;
    end
  end

task automatic expect_error_log(logic [3:0] code, bit fatal, string where);
  logic [31:0] v;
  apb.read_ok(REG_ERR_STATUS, v);
  if (!v[0]) tb_error($sformatf("%s: error log empty", where));
  if (v[1] != fatal) tb_error($sformatf("%s: ERR_STATUS.FATAL %0d, expected %0d", where, v[1], fatal));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != code) tb_error($sformatf("%s: error code %0d, expected %0d", where, v[3:0], code));
endtask

task automatic expect_socket_en(logic [7:0] sockets, string where);
  bit ok;
  logic [31:0] v;
  apb.poll(REG_SOCKET_EN, 32'hff, {24'd0, sockets}, 5000, ok);
  if (!ok) begin
    apb.read_ok(REG_SOCKET_EN, v);
    tb_error($sformatf("%s: SOCKET_EN %h, expected %h", where, v, sockets));
  end
endtask

// dirty data that a lost socket had answered with but not yet sent never reaches the home
function automatic void drop_undelivered(int p, bit owned_poisoned);
  foreach (rsp_txq[p][i]) begin
    rsp_msg_t m;
    longint line;
    int keys[$];
    m = unpack_rsp(rsp_txq[p][i].hdr);
    if (!m.has_data) continue;
    if (m.opc == RSP_PRB_ACK_DATA && probe_line[p].exists(int'(m.htag))) line = probe_line[p][int'(m.htag)];
    else if (m.opc == RSP_WR_DATA && pull_map[p].exists(int'(m.htag)) && outst[p].exists(pull_map[p][int'(m.htag)]) &&
             outst[p][pull_map[p][int'(m.htag)]].req.opc == REQ_WRITEBACK)
      line = longint'(outst[p][pull_map[p][int'(m.htag)]].line);
    else continue;
    unknown_bytes[line] = '1;

    // the pulled data of a write-back never arrived, so the home writes the line poisoned in any mode
    if (m.opc == RSP_WR_DATA) set_home_poison(line, 1);
    if (!owned_poisoned) continue;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p) continue;
      outst_keys(q, keys);
      foreach (keys[k]) if (longint'(outst[q][keys[k]].line) == line) outst[q][keys[k]].expect_poison = 1;
    end
  end
endfunction

// a write-back that the home had pulled and whose data went with the socket is written poisoned
function automatic void owed_writebacks(int p, ref lineaddr_t owed[$]);
  int keys[$];
  owed.delete();
  outst_keys(p, keys);
  foreach (keys[k])
    if (outst[p][keys[k]].req.opc == REQ_WRITEBACK && outst[p][keys[k]].pulled && !outst[p][keys[k]].wrote)
      owed.push_back(outst[p][keys[k]].line);
endfunction

// the link of port p falls; the testbench drops the socket with everything it held
task automatic lose_link(int p, bit owned_poisoned, ref lineaddr_t owned[$]);
  lineaddr_t owed[$];
  sock_cfg[p].random_en = 0;
  link_down[p] = 1;
  drop_undelivered(p, owned_poisoned);
  owed_writebacks(p, owed);
  socket_lost(p, owned_poisoned, owned);
  foreach (owed[i]) owned.push_back(owed[i]);
  port_restart(p);
  idle_mask[p] = 0;
endtask

// the home gave up on a socket whose link is still up
task automatic give_up_socket(int p, bit owned_poisoned);
  lineaddr_t owned[$];
  lineaddr_t owed[$];
  sock_cfg[p].random_en = 0;
  link_discard[p] = 1;
  drop_undelivered(p, owned_poisoned);
  owed_writebacks(p, owed);
  socket_lost(p, owned_poisoned, owned);
  foreach (owed[i]) owned.push_back(owed[i]);
  port_restart(p);
  idle_mask[p] = 0;
endtask

// lines of a socket's private pool that the home must have written poisoned
task automatic expect_poisoned(lineaddr_t owned[$], string where);
  drain_memory();
  foreach (owned[i])
    if (!mem_poison.exists(sys_to_local(owned[i])))
      tb_error($sformatf("%s: line %h owned by the lost socket is not poisoned in memory", where, owned[i]));
  $display("%0d %s: %0d owned lines checked for poison", cycle, where, owned.size());
endtask

task automatic private_knobs(int p, longint base, int lines);
  sock_cfg[p].pool_base = L(base);
  sock_cfg[p].pool_lines = lines;
endtask

// socket 7 loses its link under traffic in broadcast mode; the lines it owned cannot be found
task automatic t_link_down_broadcast();
  lineaddr_t owned[$];
  logic [31:0] v;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  random_knobs(40, 0);
  private_knobs(7, 1000, 24);
  wait_cycles(2000);
  lose_link(7, 0, owned);
  wait_cycles(200);
  expect_error_log(ERR_LINK_DOWN, 1, "link down in broadcast mode");
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v[2:0] != 3'd7) tb_error($sformatf("error address %h, expected socket 7", v));
  expect_socket_en(8'h7f, "link down in broadcast mode");
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_SYNC_FLOOD_BIT] || sync_flood_req) tb_error("sync flood raised while it is not enabled");
  wait_cycles(3000);
  quiesce();
  expect_poisoned(owned, "link down in broadcast mode");
  for (int i = 0; i < 24; i++) step(i % 7, OP_NC_READ, L(1000 + i));

  // the removed socket gets error responses once its link is back
  link_down[7] = 0;
  wait_cycles(50);
  step(7, OP_LOAD, L(3));
  do_nc_write(7, L(3), pattern(5), '1, 0, 1);
  wait_ports(8'h80);
  idle_mask = '1;
endtask

// socket 7 owns lines of its own and shares others when its link falls in directed mode
task automatic t_link_down_directed();
  lineaddr_t owned[$];
  lineaddr_t shared[$];
  logic [31:0] v;
  configure_map();
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  for (int i = 0; i < 4; i++) begin
    shared.push_back(L(60 + i));
    step(7, OP_LOAD, L(60 + i));
    step(i, OP_LOAD, L(60 + i));
  end
  random_knobs(40, 0);
  private_knobs(7, 1000, 24);
  sock_cfg[7].cache_sets = 8;
  sock_cfg[7].cache_ways = 4;
  sock_cfg[7].w_evict = 2;
  sock_cfg[7].w_atomic = 0;
  sock_cfg[7].w_nc_write = 0;
  sock_cfg[7].w_nc_read = 0;
  wait_cycles(3000);
  lose_link(7, 1, owned);
  wait_cycles(300);
  expect_error_log(ERR_LINK_DOWN, 0, "link down in directed mode");
  expect_socket_en(8'h7f, "link down in directed mode");
  if (sync_flood_req) tb_error("sync flood raised while it is not enabled");
  wait_cycles(2000);
  quiesce();
  expect_poisoned(owned, "link down in directed mode");

  // owned lines read back poisoned, shared ones clean
  foreach (owned[i]) step(i % 7, OP_NC_READ, owned[i]);
  foreach (owned[i]) step((i + 1) % 7, OP_LOAD, owned[i]);
  foreach (shared[i]) step_store((i + 2) % 7, shared[i], 2000 + i);
  link_down[7] = 0;
  idle_mask = '1;
endtask

// a link falls while warm-up waits for that socket's flush: warm-up ends in broadcast mode
task automatic t_link_down_warmup();
  lineaddr_t owned[$];
  logic [1:0] mode;
  bit ok;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  random_knobs(40, 0);
  sock_cfg[6].random_en = 0;
  step_store(6, L(700), 2100);
  sock_cfg[6].flush_hold = 1;
  wait_cycles(1000);
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  wait_cycles(1000);
  lose_link(6, 0, owned);
  sock_cfg[6].flush_hold = 0;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  if (!ok) tb_error("warm-up did not end after the link fell");
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after a link fell in warm-up, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  expect_error_log(ERR_LINK_DOWN, 1, "link down in warm-up");
  expect_socket_en(8'hbf, "link down in warm-up");
  wait_cycles(2000);
  quiesce();
  link_down[6] = 0;
  idle_mask = '1;
endtask

// statuses of the data responses sent to each port while a test watches them
bit data_watch;
logic [1:0] data_status[NUM_PORTS][$];
always @(posedge clk)
  if (data_watch)
    for (int p = 0; p < NUM_PORTS; p++)
      if (rsp_out_valid[p] && unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]).opc == RSP_DATA)
        data_status[p].push_back(unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]).status);

task automatic watch_data();
  for (int p = 0; p < NUM_PORTS; p++) data_status[p].delete();
  data_watch = 1;
endtask

// one data response on port p while watched, with the given status
task automatic expect_one_data(int p, logic [1:0] status, string where);
  if (data_status[p].size() != 1) tb_error($sformatf("%s: %0d data responses to port %0d, expected 1", where, data_status[p].size(), p));
  else if (data_status[p][0] != status)
    tb_error($sformatf("%s: port %0d answered with status %0d, expected %0d", where, p, data_status[p][0], status));
endtask

// Socket 6 loses its link in warm-up while atomics of its own and of other sockets wait on its
// answers. Each other socket's atomic probed it and got no answer, so it is answered poisoned.
// Socket 6's own atomics never sent their operands, so they are not performed and get no answer.
task automatic t_link_down_warmup_atomics();
  lineaddr_t owned[$];
  lineaddr_t dirty;
  lineaddr_t shared;
  lineaddr_t fresh;
  lineaddr_t own_alone;
  lineaddr_t own_chained;
  lineaddr_t later;
  logic [1:0] mode;
  bit ok;
  dirty = L(900);
  shared = L(901);
  fresh = L(902);
  own_alone = L(903);
  own_chained = L(904);
  later = L(905);
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  do_nc_write(0, fresh, pattern(3102), '1, 0, 1);
  do_nc_write(0, own_alone, pattern(3103), '1, 0, 1);
  do_nc_write(0, own_chained, pattern(3104), '1, 0, 1);
  do_nc_write(0, later, pattern(3105), '1, 0, 1);
  wait_ports(8'h01);

  // warm-up waits for the flush of socket 6, which then takes a line dirty and shares another
  sock_cfg[6].flush_hold = 1;
  sock_cfg[6].flush_issue = 1;
  sock_cfg[6].flush_keep_late = 1;
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  wait_cycles(300);
  if (!sock_flushing[6]) tb_error("socket 6 got no flush-cache probe in warm-up");
  do_store(6, dirty, pattern(3100));
  do_op(6, OP_LOAD, shared);
  for (int i = 0; i < 2000 && (cache_state(6, dirty) != CST_M || cache_state(6, shared) == CST_I); i++) @(posedge clk);
  if (cache_state(6, dirty) != CST_M || cache_state(6, shared) == CST_I) tb_error("socket 6 got no lines in warm-up");
  step(2, OP_LOAD, shared);
  read_mode(mode);
  if (mode != MODE_WARMUP) tb_error($sformatf("mode %0d before the atomics, expected warm-up", mode));

  // socket 6 answers nothing from here on
  link_cfg[6].rsp_hold = 1;
  watch_data();
  do_atomic(6, addr_of(own_alone) + 8, AOP_ADD, 1, 64'd7);
  do_atomic(6, addr_of(own_chained), AOP_SWAP, 0, 64'h1234);
  wait_cycles(100);
  do_atomic(1, addr_of(dirty) + 16, AOP_ADD, 1, 64'd3);
  do_atomic(2, addr_of(shared) + 4, AOP_XOR, 0, 64'hff);
  do_atomic(3, addr_of(fresh) + 32, AOP_ADD, 0, 64'd9);
  do_atomic(4, addr_of(own_chained) + 8, AOP_ADD, 1, 64'd11);
  wait_cycles(300);
  for (int p = 1; p <= 4; p++) if (!sock_busy[p]) tb_error($sformatf("the atomic of port %0d finished before the link fell", p));
  if (!sock_busy[6]) tb_error("the atomics of port 6 finished before its link fell");

  lose_link(6, 0, owned);
  sock_cfg[6].flush_hold = 0;
  link_cfg[6].rsp_hold = 0;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  if (!ok) tb_error("warm-up and removal still busy after the link fell");
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after a link fell in warm-up, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  expect_error_log(ERR_LINK_DOWN, 1, "link down in warm-up with atomics pending");
  expect_socket_en(8'hbf, "link down in warm-up with atomics pending");
  wait_ports(8'hbf);
  data_watch = 0;

  // the chained atomic of port 4 may have chosen its targets before or after the removal
  if (data_status[6].size() != 0) tb_error($sformatf("%0d data responses sent to the lost port 6", data_status[6].size()));
  expect_one_data(1, STS_POISON, "atomic on a line that socket 6 held dirty");
  expect_one_data(2, STS_POISON, "atomic on a line that socket 6 shared");
  expect_one_data(3, STS_POISON, "atomic on an uncached line");
  if (data_status[4].size() != 1) tb_error($sformatf("%0d data responses to port 4's chained atomic, expected 1", data_status[4].size()));

  // socket 6's atomic alone on its line was not performed
  quiesce();
  watch_data();
  step(0, OP_NC_READ, own_alone);
  data_watch = 0;
  if (data_status[0].size() != 1) tb_error("no answer to the read of the line of port 6's atomic");
  else if (data_status[0][0] == STS_OK && read_value[0][longint'(own_alone)] !== pattern(3103))
    tb_error("the atomic of the lost port 6 was performed");

  // once the removal is over, an atomic on a line that the loss poisoned stays poisoned, and one on
  // a clean line is not
  watch_data();
  do_atomic(5, addr_of(dirty) + 24, AOP_ADD, 1, 64'd1);
  do_atomic(7, addr_of(later) + 8, AOP_ADD, 1, 64'd2);
  wait_ports(8'ha0);
  data_watch = 0;
  expect_one_data(5, STS_POISON, "atomic after the removal on a line poisoned by the loss");
  expect_one_data(7, STS_OK, "atomic after the removal on a clean line");
  for (int p = 0; p < NUM_PORTS; p++) if (p != 6) step(p, OP_NC_READ, L(900 + p % 6));
  link_down[6] = 0;
  idle_mask = '1;
endtask

// a socket that owns lines in the ways being swept loses its link in the middle of the sweep: the
// sweep finishes, the removal without flush follows, and every line it still owned is poisoned
task automatic t_way_disable_link_down();
  lineaddr_t owned[$];
  lineaddr_t shared[$];
  int count[int];
  int sets;
  logic [31:0] v;
  bit ok;
  sets = filter_sets();
  configure_map();
  all_unlimited();
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // every way of every set holds a line; port 7 writes its own, and shares four of port 6's
  for (int k = 0; k < PF_WAYS; k++)
    for (int s = 0; s < sets; s++) begin
      int p;
      lineaddr_t x;
      p = (s + k) % NUM_PORTS;
      x = L(s + longint'(PF_SETS) * k);
      if (p == 7) do_store(7, x, pattern(4100 + s * PF_WAYS + k));
      else do_op(p, OP_LOAD, x);
    end
  wait_idle();
  for (int k = 0; k < PF_WAYS && shared.size() < 4; k++)
    for (int s = 0; s < sets && shared.size() < 4; s++)
      if ((s + k) % NUM_PORTS == 6) begin
        shared.push_back(L(s + longint'(PF_SETS) * k));
        step(7, OP_LOAD, L(s + longint'(PF_SETS) * k));
      end
  cached_per_set(count);
  foreach (count[s]) if (count[s] != PF_WAYS) tb_error($sformatf("set %0d caches %0d lines after the fill", s, count[s]));

  // slow answers keep the sweep going when the link falls
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].probe_delay_max = 20;
  apb.write_ok(REG_CMD, {16'h00ff, 12'd0, CMD_SET_WAYS});
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error("SET_WAYS 00ff refused in directed mode");
  wait_cycles(60);
  if (!reconfig_busy) tb_error("the sweep ended before the link fell");
  lose_link(7, 1, owned);
  $display("%0d link of port 7 down during the sweep, %0d lines still owned", cycle, owned.size());
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 100000, ok);
  if (!ok) tb_error("sweep and removal still busy");
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].probe_delay_max = 0;
  expect_way_en(16'h00ff);
  expect_socket_en(8'h7f, "link down during a sweep");
  expect_error_log(ERR_LINK_DOWN, 0, "link down during a sweep");
  read_mode(v[1:0]);
  if (v[1:0] != MODE_DIRECTED) tb_error($sformatf("mode %0d after a link fell during a sweep", v[1:0]));
  if (owned.size() == 0) tb_error("port 7 owned no line when its link fell, so nothing was left to poison");

  // owned lines poisoned in memory, the shared ones not written
  quiesce();
  expect_poisoned(owned, "link down during a sweep");
  foreach (shared[i])
    if (mem_poison.exists(sys_to_local(shared[i]))) tb_error($sformatf("shared line %h written poisoned", shared[i]));
  begin
    longint expected[PC_NUM];
    longint delta[PC_NUM];
    perf_phase_begin();
    foreach (owned[i]) step(i % 7, OP_NC_READ, owned[i]);
    expected = '{default: -1};
    perf_phase_end("reads of the poisoned lines", 1, expected, delta);
  end
  foreach (shared[i]) step(i % 7, OP_NC_READ, shared[i]);
  check_set_occupancy(16'h00ff, "after a sweep that lost a socket");
  link_down[7] = 0;
  idle_mask = '1;
endtask

// transactions waiting on lost sockets complete at once: a probe answer, a pull and a completion
task automatic link_down_pending(bit directed);
  lineaddr_t owned[$];
  lineaddr_t a;
  lineaddr_t b;
  lineaddr_t c;
  lineaddr_t d;
  a = L(800);
  b = L(801);
  c = L(802);
  d = L(803);
  configure_map();
  if (directed) enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // socket 7 shares a, socket 6 owes a pull for b and c, socket 5 owes the completion of d
  step(7, OP_LOAD, a);
  step(0, OP_LOAD, a);
  link_cfg[7].rsp_hold = 1;
  do_op(1, OP_RD_EXCL, a);
  link_cfg[6].rsp_hold = 1;
  do_nc_write(6, b, pattern(2200), '1, 0, 1);
  do_atomic(6, addr_of(c) + 8, AOP_ADD, 1, 64'd99);
  link_cfg[5].rsp_hold = 1;
  do_op(5, OP_LOAD, d);
  wait_cycles(100);
  do_op(2, OP_LOAD, d);
  wait_cycles(300);
  if (!sock_busy[1] || !sock_busy[2]) tb_error("the waiting requests finished before the links fell");

  lose_link(7, directed, owned);
  lose_link(6, directed, owned);
  lose_link(5, directed, owned);
  wait_ports(8'h1f, 2000);
  for (int p = 5; p < 8; p++) link_cfg[p].rsp_hold = 0;
  expect_error_log(ERR_LINK_DOWN, !directed, "links down with transactions waiting");
  expect_socket_en(8'h1f, "three links down");

  // the write and the atomic were not performed
  drain_memory();
  step(3, OP_NC_READ, b);
  step(3, OP_NC_READ, c);
  step(4, OP_LOAD, d);
  step_store(0, a, 2210);
  for (int p = 5; p < 8; p++) link_down[p] = 0;
  idle_mask = '1;
endtask

task automatic t_link_down_pending();
  string mode;
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  link_down_pending(mode == "directed");
endtask

// a fatal error with sync flood enabled or not
task automatic t_sync_flood();
  lineaddr_t owned[$];
  logic [31:0] v;
  int flood;
  if (!$value$plusargs("FLOOD=%d", flood)) flood = 1;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'(flood) << CTRL_SYNC_FLOOD_EN_BIT | 32'h1 << CTRL_IRQ_EN_BIT);
  random_knobs(40, 0);
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].w_nc_write = 30;
  private_knobs(7, 1000, 24);
  wait_cycles(2000);
  if (irq_error) tb_error("irq_error high with an empty log");
  lose_link(7, 0, owned);
  wait_cycles(300);
  expect_error_log(ERR_LINK_DOWN, 1, "fatal error");
  if (!irq_error) tb_error("irq_error low with an error logged and IRQ_EN set");
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_SYNC_FLOOD_BIT] != flood[0] || sync_flood_req != flood[0])
    tb_error($sformatf("STATUS.SYNC_FLOOD %0d, sync_flood_req %0d with the enable %0d", v[STATUS_SYNC_FLOOD_BIT],
                       sync_flood_req, flood));
  if (!flood) begin
    // traffic goes on and completes
    wait_cycles(3000);
    quiesce();
    expect_poisoned(owned, "no sync flood");
    link_down[7] = 0;
    idle_mask = '1;
    return;
  end

  // the state is held: commands refused, the log kept, until reset
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_BROADCAST});
  apb.read_ok(REG_CMD_STATUS, v);
  if (!v[CMDST_REFUSED_BIT]) tb_error("command accepted after a sync flood");
  wait_cycles(3000);
  expect_error_log(ERR_LINK_DOWN, 1, "held through the sync flood");
  if (!sync_flood_req) tb_error("sync_flood_req fell before reset");

  // writes presented before the flood end whole, and requests and memory reads go on
  $display("%0d after the sync flood: %0d AXI write addresses and %0d data beats in all, %0d REQ credits returned, %0d memory reads",
           cycle, flood_aw_beats, flood_w_beats, flood_credits, flood_reads);
  if (flood_w_beats != flood_aw_beats) tb_error($sformatf("%0d AXI write data beats for %0d write addresses after the sync flood", flood_w_beats, flood_aw_beats));
  if (flood_credits == 0) tb_error("no request taken after the sync flood");
  if (flood_reads == 0) tb_error("no memory read issued after the sync flood");
  stop_random();
  link_down[7] = 0;
  reset_home(6);
  if (sync_flood_req) tb_error("sync_flood_req high after reset");
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_SYNC_FLOOD_BIT]) tb_error("STATUS.SYNC_FLOOD set after reset");
  idle_mask = '1;
  configure_map();
  random_knobs(40, 0);
  wait_cycles(2000);
endtask

// responses that no transaction expects, several in one cycle, some with data for a live transaction
logic [RSP_HDR_W-1:0] first_unexpected[NUM_PORTS];

function automatic void inject_unexpected(int p, logic [3:0] opc, int htag, bit with_data, longint due);
  rsp_msg_t m;
  flit_t f;
  m = '{default: '0};
  m.opc = opc;
  m.htag = HTAG_W'(htag);
  m.has_data = with_data;
  m.state = with_data ? CST_M : CST_I;
  f = '{default: '0};
  f.hdr = pack_rsp(m);
  f.data = with_data ? random_line() : '0;
  f.mask = with_data ? '1 : '0;
  f.due = due;
  rsp_inject_q[p].push_back(f);
  if (stat_rsp_injected == 0 && rsp_inject_q[p].size() == 1) first_unexpected[p] = f.hdr;
endfunction

// most injected responses that left the links in one cycle
longint injected_seen;
int injected_burst_max;
always @(negedge clk) begin
  if (stat_rsp_injected - injected_seen > injected_burst_max) injected_burst_max = int'(stat_rsp_injected - injected_seen);
  injected_seen = stat_rsp_injected;
end

task automatic t_unexpected_responses();
  lineaddr_t x;
  logic [31:0] v;
  int port;
  int h;
  int sent;
  longint due;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  sent = 0;
  for (int round = 0; round < 4; round++) begin
    x = L(900 + round);
    if (round == 2) enter_directed();
    if (round >= 2) begin
      // directed: socket 5 owns the line, so only it is probed
      step_store(5, x, 2300 + round);
    end
    link_cfg[5].rsp_hold = 1;
    probe_htag.delete();
    do_op(1, OP_LOAD, x);
    wait_cycles(60);
    if (!probe_htag.exists(longint'(x))) begin
      tb_error($sformatf("round %0d: no probe seen for line %h", round, x));
      link_cfg[5].rsp_hold = 0;
      continue;
    end
    h = probe_htag[longint'(x)];

    // one cycle, four ports, all aimed at the live transaction
    due = cycle + 4;
    inject_unexpected(2, RSP_PRB_ACK_DATA, h, 1, due);
    inject_unexpected(3, RSP_WR_DATA, h, 1, due);
    inject_unexpected(4, RSP_COMP_ACK, h, 0, due);
    inject_unexpected(6, RSP_FLUSH_DONE, 0, 0, due);
    sent += 4;
    wait_cycles(20);
    link_cfg[5].rsp_hold = 0;
    wait_idle();

    // an index that no transaction holds, on every port at once
    due = cycle + 4;
    for (int p = 0; p < NUM_PORTS; p++) inject_unexpected(p, p % 2 ? RSP_PRB_ACK : RSP_WR_DATA, TRK_N - 1 - round, p % 2 == 0, due);
    sent += NUM_PORTS;
    wait_cycles(30);
    step(0, OP_LOAD, x);
  end
  if (stat_rsp_injected != sent) tb_error($sformatf("%0d of %0d injected responses left the links", stat_rsp_injected, sent));
  $display("at most %0d unexpected responses in one cycle", injected_burst_max);
  if (injected_burst_max < NUM_PORTS) tb_error($sformatf("at most %0d unexpected responses arrived in one cycle", injected_burst_max));
  expect_error_log(ERR_UNEXPECTED, 0, "unexpected responses");
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != sent) tb_error($sformatf("ERR_COUNT.ERRORS %0d after %0d unexpected responses", v[15:0], sent));
  expect_class(ERR_UNEXPECTED, sent, "unexpected responses");
  apb.read_ok(REG_ERR_STATUS, v);
  if (!v[TB_ERR_OVERFLOW_BIT]) tb_error("ERR_STATUS.OVERFLOW clear after several unexpected responses");

  // the first burst went out in one cycle, so any of its four may be the logged one
  apb.read_ok(REG_ERR_INFO, v);
  port = int'(v[TB_ERR_PORT_LSB+:3]);
  if (!(port inside {2, 3, 4, 6})) tb_error($sformatf("first unexpected response logged on port %0d", port));
  else begin
    if (v[TB_ERR_TID_LSB+:HTAG_W] != first_unexpected[port][RSP_HTAG_LSB+:HTAG_W])
      tb_error($sformatf("ERR_INFO.TID %0d, the response on port %0d had htag %0d", v[TB_ERR_TID_LSB+:HTAG_W], port,
                         first_unexpected[port][RSP_HTAG_LSB+:HTAG_W]));
    apb.read_ok(REG_ERR_ADDR_LO, v);
    if (v[2:0] != 3'(port) || v[31:6] != 26'(first_unexpected[port]))
      tb_error($sformatf("ERR_ADDR_LO %h, expected port %0d and header %h", v, port, first_unexpected[port]));
  end
endtask

// cycle of the last unexpected response on port 2 and of the last ERR_CLEAR access phase
longint race_rsp_at;
longint race_clear_at;
always @(posedge clk) begin
  if (rsp_in_valid[2]) race_rsp_at = cycle;
  if (psel && penable && pwrite && pready && paddr == REG_ERR_CLEAR) race_clear_at = cycle;
end

// one unexpected response lands at every offset around a clear: it is either cleared with the log
// or kept whole, and once one offset keeps it every later offset does
task automatic t_error_clear_race();
  localparam int TRIALS = 28;
  longint hidden_last;
  longint kept_first;
  int kept_count;
  logic [31:0] v;
  configure_map();
  hidden_last = -1000;
  kept_first = 1000;
  kept_count = 0;
  for (int k = 0; k < TRIALS; k++) begin
    longint offset;
    int count;
    int unexpected;
    bit kept;
    apb.write_ok(REG_ERR_CLEAR, 32'h1);
    wait_cycles(20);
    apb.read_ok(REG_ERR_COUNT, v);
    if (v != 0) tb_error($sformatf("trial %0d: ERR_COUNT %h before the response", k, v));

    inject_unexpected(2, RSP_PRB_ACK, TRK_N - 1, 0, cycle + k);
    wait_cycles(14);
    apb.write_ok(REG_ERR_CLEAR, 32'h1);
    wait_cycles(40);
    offset = race_rsp_at - race_clear_at;

    // count, class count and log agree
    apb.read_ok(REG_ERR_COUNT, v);
    count = int'(v[15:0]);
    read_class(ERR_UNEXPECTED, unexpected);
    apb.read_ok(REG_ERR_STATUS, v);
    kept = count != 0;
    if (count > 1 || unexpected != count || v[0] != kept || v[TB_ERR_OVERFLOW_BIT])
      tb_error($sformatf("response %0d cycles from the clear: ERR_COUNT %0d, class count %0d, ERR_STATUS %h", offset,
                         count, unexpected, v));
    if (kept) begin
      apb.read_ok(REG_ERR_INFO, v);
      if (v[3:0] != ERR_UNEXPECTED || v[TB_ERR_PORT_LSB+:3] != 3'd2)
        tb_error($sformatf("response %0d cycles from the clear logged as ERR_INFO %h", offset, v));
      kept_count++;
      if (offset < kept_first) kept_first = offset;
    end else if (offset > hidden_last) hidden_last = offset;
  end
  $display("unexpected response at offset %0d or later from the clear kept, at %0d or earlier cleared", kept_first,
           hidden_last);
  if (kept_count == 0 || kept_count == TRIALS) tb_error("the trials did not straddle the clear");
  if (hidden_last >= kept_first)
    tb_error($sformatf("a response %0d cycles from the clear was cleared, one %0d cycles from it kept", hidden_last,
                       kept_first));
endtask

// count of one error code in ERR_CLASS
task automatic read_class(logic [3:0] code, output int count);
  logic [31:0] v;
  apb.read_ok(TB_REG_ERR_CLASS_BASE + 12'(4 * ((code - 1) / 2)), v);
  count = (code % 2) ? int'(v[15:0]) : int'(v[31:16]);
endtask

task automatic expect_class(logic [3:0] code, int count, string where);
  int seen;
  read_class(code, seen);
  if (seen != count) tb_error($sformatf("%s: ERR_CLASS count of code %0d is %0d, expected %0d", where, code, seen, count));
endtask

// cycle of the last flit of each kind to each port, for timing the waits on a socket
longint last_probe_to[NUM_PORTS];
longint last_rsp_to[NUM_PORTS][16];
always @(posedge clk)
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (prb_out_valid[p]) last_probe_to[p] = cycle;
    if (rsp_out_valid[p]) begin
      rsp_msg_t m;
      m = unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]);
      last_rsp_to[p][m.opc] = cycle;
    end
  end

// each wait on a socket has a bound: a probe answer, a data pull, a completion acknowledgment and a link credit
task automatic t_timeout();
  string kind;
  int prescale;
  int limit;
  int tick;
  int field;
  longint issued;
  longint start;
  longint fired;
  logic [31:0] v;
  lineaddr_t x;
  if (!$value$plusargs("KIND=%s", kind)) kind = "probe";
  if (!$value$plusargs("PRESCALE=%d", prescale)) prescale = 0;
  if (!$value$plusargs("LIMIT=%d", limit)) limit = 4;
  tick = 1 << (prescale + TB_TICK_BASE_LOG2);
  field = kind == "probe" ? TB_TIMEOUT_PROBE_LSB : (kind == "credit" || kind == "credit_directed") ? TB_TIMEOUT_CREDIT_LSB :
      TB_TIMEOUT_PULL_LSB;
  configure_map();
  enter_directed();

  // only the limit under test is on
  apb.read_ok(TB_REG_TIMEOUT, v);
  if (v != 32'(TB_TIMEOUT_RESET)) tb_error($sformatf("TIMEOUT %h after reset", v));
  apb.write_ok(TB_REG_TIMEOUT, 32'(prescale) << TB_TIMEOUT_PRESCALE_LSB | 32'(limit) << field);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  x = L(1100);
  issued = cycle;
  case (kind)
    "probe": begin
      step(7, OP_LOAD, x);
      step(0, OP_LOAD, x);
      link_cfg[7].rsp_hold = 1;
      issued = cycle;
      do_op(1, OP_RD_EXCL, x);
      while (last_probe_to[7] <= issued && cycle - issued < 2000) @(posedge clk);
      start = last_probe_to[7];
    end
    "pull": begin
      link_cfg[7].rsp_hold = 1;
      do_nc_write(7, x, pattern(2400), 64'h00ff, 0, 0);
      do_op(1, OP_LOAD, x);
      while (last_rsp_to[7][RSP_PULL] <= issued && cycle - issued < 2000) @(posedge clk);
      start = last_rsp_to[7][RSP_PULL];
    end
    "ack": begin
      link_cfg[7].rsp_hold = 1;
      do_op(7, OP_LOAD, x);
      do_op(1, OP_LOAD, x);
      while (last_rsp_to[7][RSP_DATA] <= issued && cycle - issued < 2000) @(posedge clk);
      start = last_rsp_to[7][RSP_DATA];
    end
    "credit_directed": begin
      // socket 7 shares lines that others then write, so only directed invalidations go to it
      for (int i = 0; i < 12; i++) begin
        step(7, OP_LOAD, L(1101 + i));
        step(4 + i % 3, OP_LOAD, L(1101 + i));
      end
      link_cfg[7].prb_depth = 0;
      issued = cycle;
      for (int i = 0; i < 12; i++) do_op(1 + i % 3, OP_RD_EXCL, L(1101 + i));
      wait_cycles(40);
      start = last_probe_to[7];
    end
    default: begin
      // socket 7 stops granting probe credits while broadcast probes keep coming
      enter_broadcast();
      step(7, OP_LOAD, x);
      link_cfg[7].prb_depth = 0;
      issued = cycle;
      for (int i = 0; i < 12; i++) do_op(1 + i % 3, OP_LOAD, L(1101 + i));
      wait_cycles(40);
      start = last_probe_to[7];
    end
  endcase

  // the interrupt marks the cycle in which the timeout is logged
  while (!irq_error && cycle - start < 4 * limit * tick + 2000) @(posedge clk);
  fired = cycle;

  // Socket 7 never got its invalidations, so it still holds the copies that the home grants to
  // others right after the loss. The testbench drops it at once.
  if (kind == "credit_directed" && irq_error) give_up_socket(7, 1);
  if (!irq_error) tb_error($sformatf("%s wait of socket 7 not timed out %0d cycles after it began", kind, cycle - start));
  else begin
    $display("%0d %s timeout after %0d cycles, limit %0d ticks of %0d cycles", cycle, kind, fired - start, limit, tick);
    if (fired - start > limit * tick + 32 || fired - start < (limit - 1) * tick - 16)
      tb_error($sformatf("%s timeout fired %0d cycles after the wait began, limit %0d x %0d", kind, fired - start, limit, tick));
  end
  expect_error_log(ERR_PROBE_TIMEOUT, 1, "timeout");
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v[2:0] != 3'd7) tb_error($sformatf("timeout logged for socket %0d, expected 7", v[2:0]));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[TB_ERR_PORT_LSB+:3] != 3'd7) tb_error($sformatf("timeout logged on port %0d, expected 7", v[TB_ERR_PORT_LSB+:3]));
  expect_class(ERR_PROBE_TIMEOUT, 1, "timeout");

  if (kind != "credit_directed") give_up_socket(7, ref_mode == MODE_DIRECTED);
  link_cfg[7].rsp_hold = 0;
  expect_socket_en(8'h7f, "after the timeout");
  wait_ports(8'h7f);
  drain_memory();
  step(2, OP_NC_READ, x);
  step_store(3, x, 2410);
  apb.write_ok(REG_CTRL, 32'h0);
  idle_mask = '1;
endtask

// the first error stays, a fatal one replaces it, the interrupt follows its enable, and clear works
// while errors keep arriving
task automatic t_error_log();
  lineaddr_t owned[$];
  logic [31:0] v;
  longint first;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'h0);
  step(2, OP_LOAD, unmapped(1));
  step(3, OP_LOAD, unmapped(2));
  expect_error_log(ERR_DECODE, 0, "two decode errors");
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v != unmapped(1)[31:0]) tb_error($sformatf("error address %h, expected the first error's %h", v, unmapped(1)[31:0]));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 2) tb_error($sformatf("ERR_COUNT %0d after two errors", v[15:0]));
  apb.read_ok(REG_ERR_STATUS, v);
  if (!v[TB_ERR_OVERFLOW_BIT]) tb_error("ERR_STATUS.OVERFLOW clear after a second error");
  expect_class(ERR_DECODE, 2, "two decode errors");
  if (irq_error) tb_error("irq_error high with IRQ_EN clear");
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  wait_cycles(2);
  if (!irq_error) tb_error("irq_error low with an error logged and IRQ_EN set");

  // a fatal error replaces the decode error
  lose_link(7, 0, owned);
  wait_cycles(300);
  expect_error_log(ERR_LINK_DOWN, 1, "fatal after non-fatal");
  expect_class(ERR_LINK_DOWN, 1, "fatal after non-fatal");
  expect_class(ERR_DECODE, 2, "fatal after non-fatal");

  // clear while one socket keeps sending requests that fail decode
  sock_cfg[4].random_en = 1;
  sock_cfg[4].pool_base = unmapped(0);
  sock_cfg[4].pool_lines = 64;
  sock_cfg[4].w_atomic = 0;
  sock_cfg[4].issue_pct = 100;
  wait_cycles(500);
  apb.read_ok(REG_ERR_COUNT, v);
  first = v[15:0];
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] >= first || v[15:0] > 20) tb_error($sformatf("ERR_COUNT %0d just after a clear, %0d before it", v[15:0], first));
  wait_cycles(50);
  expect_error_log(ERR_DECODE, 0, "errors after a clear");
  stop_random();
  wait_ports(8'h7f);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.read_ok(REG_ERR_STATUS, v);
  if (v != 0) tb_error($sformatf("ERR_STATUS %h after a clear with no error arriving", v));
  for (int code = 1; code < TB_ERR_CLASSES + 1; code++) expect_class(4'(code), 0, "after a clear");
  wait_cycles(2);
  if (irq_error) tb_error("irq_error high after a clear");
  apb.write_ok(REG_CTRL, 32'h0);
  link_down[7] = 0;
  idle_mask = '1;
endtask

// every poisoned line stays poisoned through reads, partial writes and atomics
task automatic t_poison_paths();
  logic [31:0] v;
  configure_map();
  for (int round = 0; round < 2; round++) begin
    longint base;
    base = 1200 + round * 32;
    if (round == 1) enter_directed();
    for (int i = 0; i < 6; i++) mem_poison[sys_to_local(L(base + i))] = 1;
    mem_rresp[sys_to_local(L(base + 6))] = AXI_RESP_SLVERR;
    apb.write_ok(REG_ERR_CLEAR, 32'h1);

    // reads
    step(1, OP_NC_READ, L(base));
    expect_error_log(ERR_POISON, 0, "poisoned read");
    step(2, OP_LOAD, L(base + 1));
    step(3, OP_NC_READ, L(base + 6));
    mem_rresp.delete(sys_to_local(L(base + 6)));

    // partial writes and atomics write the merged line poisoned
    do_nc_write(4, L(base + 2), pattern(2500), 64'h0000_00ff_0000_ff00, 0, 0);
    do_nc_write(4, L(base + 3), pattern(2501), 64'h1, 1, 0);
    do_atomic(5, addr_of(L(base + 4)) + 16, AOP_ADD, 1, 64'd7);
    do_atomic(6, addr_of(L(base + 5)) + 4, AOP_CAS, 0, 64'd0, 64'd1);
    wait_idle();
    drain_memory();
    for (int i = 2; i < 6; i++)
      if (!mem_poison.exists(sys_to_local(L(base + i))))
        tb_error($sformatf("line %h written clean after a merge into poisoned data", L(base + i)));

    // and read back poisoned
    for (int i = 2; i < 6; i++) step(7, OP_NC_READ, L(base + i));
    do_atomic(0, addr_of(L(base + 4)) + 16, AOP_ADD, 1, 64'd1);
    wait_idle();
  end
  mem_poison.delete();
endtask

// requests and probes as the links saw them
longint req_flits[16];
longint prb_flits;
always @(posedge clk)
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (req_in_valid[p]) req_flits[unpack_req(req_in_flit[p*REQ_W+:REQ_W]).opc]++;
    if (prb_out_valid[p] && unpack_prb(prb_out_flit[p*PRB_W+:PRB_W]).opc != PRB_FLUSH_CACHE) prb_flits++;
  end

// every counter, low half first so that the high half is its copy
task automatic perf_snapshot(output longint value[PC_NUM]);
  logic [31:0] lo;
  logic [31:0] hi;
  for (int n = 0; n < PC_NUM; n++) begin
    apb.read_ok(TB_REG_PERF_BASE + 12'(8 * n), lo);
    apb.read_ok(TB_REG_PERF_BASE + 12'(8 * n + 4), hi);
    value[n] = {hi[15:0], lo};
  end
endtask

// testbench counts at the start of a phase
longint tb_req0[16];
longint tb_prb0;
longint tb_ar0;
longint tb_aw0;
longint perf0[PC_NUM];

task automatic perf_phase_begin();
  quiesce();
  tb_req0 = req_flits;
  tb_prb0 = prb_flits;
  tb_ar0 = stat_ar;
  tb_aw0 = stat_aw;
  perf_snapshot(perf0);
endtask

// expected[n] of -2 takes the links' request count, -1 leaves counter n to the caller
task automatic perf_phase_end(string phase, bit directed, longint expected[PC_NUM], output longint delta[PC_NUM]);
  longint now[PC_NUM];
  quiesce();
  perf_snapshot(now);
  for (int n = 0; n < PC_NUM; n++) delta[n] = (now[n] - perf0[n]) & ((64'd1 << TB_PERF_W) - 1);
  for (int op = 0; op < 8; op++) if (expected[op] == -2) expected[op] = req_flits[op] - tb_req0[op];
  if (expected[PC_FLUSH_FENCE] == -2)
    expected[PC_FLUSH_FENCE] = req_flits[REQ_FLUSH] - tb_req0[REQ_FLUSH] + req_flits[REQ_FENCE] - tb_req0[REQ_FENCE];
  expected[directed ? PC_PRB_DIRECTED : PC_PRB_BCAST] = prb_flits - tb_prb0;
  expected[directed ? PC_PRB_BCAST : PC_PRB_DIRECTED] = 0;
  expected[PC_AXI_READ] = stat_ar - tb_ar0;
  expected[PC_AXI_WRITE] = stat_aw - tb_aw0;
  for (int n = 0; n < PC_NUM; n++) begin
    if (expected[n] < 0) continue;
    if (delta[n] != expected[n]) tb_error($sformatf("%s: counter %0d counted %0d, expected %0d", phase, n, delta[n], expected[n]));
  end
  $display("%0d %s: counters %p", cycle, phase, delta);
endtask

// every counter against the testbench's own count of its events
task automatic t_perf_counters();
  longint expected[PC_NUM];
  longint delta[PC_NUM];
  longint hits;
  longint misses;
  longint lines;
  longint requests;
  longint start;
  int sets;
  sets = filter_sets();
  configure_map();
  all_unlimited();

  // broadcast: an owner's dirty data beats a slow memory read, so the read is dropped
  mem_cfg.rd_lat_min = 200;
  mem_cfg.rd_lat_max = 200;
  perf_phase_begin();
  for (int i = 0; i < 8; i++) begin
    longint ar_before;
    step_store(1, L(3000 + i), 2600 + i);
    ar_before = stat_ar;
    step(2, OP_LOAD, L(3000 + i));
    if (stat_ar == ar_before) tb_error($sformatf("no memory read for a load of line %h in broadcast mode", L(3000 + i)));
  end
  expected = '{default: -2};
  for (int n = PC_PRB_DIRECTED; n < PC_NUM; n++) expected[n] = 0;
  expected[PC_SPEC_DROP] = 8;
  expected[PC_REQ_STALL] = -1;
  perf_phase_end("dropped memory reads", 0, expected, delta);
  if (delta[PC_REQ_STALL] > 4 * requests_in(delta))
    tb_error($sformatf("REQ_STALL counted %0d cycles for %0d requests sent one at a time", delta[PC_REQ_STALL], requests_in(delta)));
  mem_cfg.rd_lat_min = 20;
  mem_cfg.rd_lat_max = 20;

  // broadcast: writes wait in the write buffer while AW is held, merge, and serve reads
  mem_cfg.aw_ready_pct = 0;
  perf_phase_begin();
  for (int i = 0; i < 4; i++) begin
    do_nc_write(3, L(3100 + i), pattern(2700 + i), '1, 0, 1);
    wait_ports(8'h08);
    do_nc_write(4, L(3100 + i), pattern(2710 + i), '1, 0, 1);
    wait_ports(8'h10);
    step(5, OP_NC_READ, L(3100 + i));
  end
  if (stat_ar != tb_ar0) tb_error($sformatf("%0d memory reads of lines held in the write buffer", stat_ar - tb_ar0));

  // two writes of a line that leave as one AXI write were merged
  mem_cfg.aw_ready_pct = 100;
  drain_memory();
  expected = '{default: -2};
  for (int n = PC_PRB_DIRECTED; n < PC_NUM; n++) expected[n] = 0;
  expected[PC_WB_MERGE] = 8 - (stat_aw - tb_aw0);
  expected[PC_WB_FWD] = 4;
  expected[PC_REQ_STALL] = -1;
  perf_phase_end("write buffer", 0, expected, delta);
  if (delta[PC_WB_MERGE] == 0) tb_error("no write merged in the write buffer while AW was held");

  // directed: two sockets read more distinct lines than the filter holds, one at a time, so only
  // evictions invalidate and every lookup's result is known
  enter_directed();
  perf_phase_begin();
  inv_lines.delete();
  hits = 0;
  misses = 0;
  lines = (longint'(sets) * PF_WAYS + 40) * 3 / 2;
  for (longint i = 0; i < lines; i++) begin
    lineaddr_t x;
    int r;
    x = L(i % sets + PF_SETS * (i / sets));
    r = 1;
    if (i % 3 == 2) begin
      x = L((i - 2) % sets + PF_SETS * ((i - 2) / sets));
      r = 2;
    end
    if (holds(r, x)) continue;
    if (holds(1, x) || holds(2, x)) hits++;
    else misses++;
    step(r, OP_LOAD, x);
  end
  expected = '{default: -2};
  for (int n = PC_PRB_DIRECTED; n < PC_NUM; n++) expected[n] = 0;
  expected[PC_PF_HIT] = hits + inv_lines.size();
  expected[PC_PF_MISS] = misses;
  expected[PC_PF_EVICT] = inv_lines.size();
  expected[PC_REQ_STALL] = -1;
  perf_phase_end("lookups", 1, expected, delta);
  if (inv_lines.size() < 40) tb_error($sformatf("only %0d evictions for 40 lines beyond the filter's size", inv_lines.size()));
  enter_broadcast();

  // broadcast: more reads than the general pool holds wait on a slow memory
  mem_cfg.rd_lat_min = 3000;
  mem_cfg.rd_lat_max = 3000;
  perf_phase_begin();
  start = cycle;
  // twice as many reads as the tracker has entries, 32 a port at the shipped size
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].max_outst = TRK_N / 4;
    for (int i = 0; i < TRK_N / 4; i++) do_op(p, OP_NC_READ, L(20000 + p * 64 + i));
  end
  wait_idle();
  expected = '{default: -2};
  for (int n = PC_PRB_DIRECTED; n < PC_NUM; n++) expected[n] = 0;
  expected[PC_TRK_FULL] = -1;
  expected[PC_REQ_STALL] = -1;
  perf_phase_end("full pool", 0, expected, delta);
  requests = NUM_PORTS * (TRK_N / 4);
  // more reads than the general pool holds wait for a whole memory latency
  if (delta[PC_TRK_FULL] < 2500 || delta[PC_TRK_FULL] > cycle - start)
    tb_error($sformatf("TRK_FULL counted %0d cycles while %0d reads waited %0d cycles on memory", delta[PC_TRK_FULL],
                       requests, cycle - start));
  if (delta[PC_REQ_STALL] < 2500 || delta[PC_REQ_STALL] > cycle - start)
    tb_error($sformatf("REQ_STALL counted %0d cycles while the pool was full", delta[PC_REQ_STALL]));
  mem_cfg.rd_lat_min = 20;
  mem_cfg.rd_lat_max = 20;
endtask

function automatic longint requests_in(longint delta[PC_NUM]);
  longint sum;
  sum = 0;
  for (int n = 0; n <= PC_FLUSH_FENCE; n++) sum += delta[n];
  return sum;
endfunction

// sum of the request counters, and of the request flits the links saw
function automatic longint request_flits();
  longint sum;
  sum = 0;
  for (int op = 0; op < 8; op++) sum += req_flits[op];
  return sum + req_flits[REQ_FLUSH] + req_flits[REQ_FENCE];
endfunction

function automatic longint request_counts(longint value[PC_NUM]);
  longint sum;
  sum = 0;
  for (int n = 0; n <= PC_FLUSH_FENCE; n++) sum += value[n];
  return sum;
endfunction

// every request class under random traffic in both modes, then freeze and clear while events arrive
task automatic t_perf_counters_mix();
  longint expected[PC_NUM];
  longint delta[PC_NUM];
  longint frozen[PC_NUM];
  longint later[PC_NUM];
  longint flits_before;
  longint flits_after;
  longint counted;
  configure_map();

  // random traffic of every class, counted against the links and the memory port
  for (int round = 0; round < 2; round++) begin
    bit directed;
    string phase;
    directed = round == 1;
    phase = directed ? "random directed" : "random broadcast";
    if (directed) enter_directed();
    perf_phase_begin();
    random_knobs(48, 1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      sock_cfg[p].w_atomic = 8;
      sock_cfg[p].w_fence = 3;
      sock_cfg[p].w_flush = 3;
    end
    wait_cycles(6000);
    expected = '{default: -2};
    for (int n = PC_PRB_DIRECTED; n < PC_NUM; n++) expected[n] = -1;
    if (!directed) begin
      expected[PC_PF_HIT] = 0;
      expected[PC_PF_MISS] = 0;
      expected[PC_PF_EVICT] = 0;
    end
    perf_phase_end(phase, directed, expected, delta);

    // a counter that saw no event would pass any comparison
    for (int n = 0; n <= PC_FLUSH_FENCE; n++)
      if (delta[n] == 0) tb_error($sformatf("%s: request counter %0d saw no event", phase, n));
    if (delta[directed ? PC_PRB_DIRECTED : PC_PRB_BCAST] == 0) tb_error($sformatf("%s: no probe counted", phase));
    if (delta[PC_AXI_READ] == 0 || delta[PC_AXI_WRITE] == 0) tb_error($sformatf("%s: no AXI read or write counted", phase));
    if (directed && delta[PC_PF_HIT] + delta[PC_PF_MISS] == 0) tb_error("random directed: no lookup counted");
  end

  // frozen under traffic: no counter moves
  random_knobs(48, 0);
  wait_cycles(1000);
  apb.write_ok(REG_PERF_CTRL, 32'h1 << PERF_CTRL_FREEZE_BIT);
  perf_snapshot(frozen);
  flits_before = request_flits();
  wait_cycles(1000);
  perf_snapshot(later);
  if (request_flits() == flits_before) tb_error("no request arrived while the counters were frozen");
  for (int n = 0; n < PC_NUM; n++)
    if (later[n] != frozen[n]) tb_error($sformatf("frozen counter %0d moved from %0d to %0d", n, frozen[n], later[n]));

  // a clear while frozen zeroes them, and they stay zero
  apb.write_ok(REG_PERF_CTRL, 32'h1 << PERF_CTRL_FREEZE_BIT | 32'h1 << PERF_CTRL_CLEAR_BIT);
  perf_snapshot(later);
  for (int n = 0; n < PC_NUM; n++) if (later[n] != 0) tb_error($sformatf("counter %0d reads %0d after a clear while frozen", n, later[n]));
  wait_cycles(500);
  perf_snapshot(later);
  for (int n = 0; n < PC_NUM; n++) if (later[n] != 0) tb_error($sformatf("counter %0d reads %0d while frozen after a clear", n, later[n]));

  // a clear under traffic keeps every request picked after it; at most the REQ buffers' contents
  // at the write (8 credits per port) may have arrived before it and be counted too
  apb.write_ok(REG_PERF_CTRL, 32'h0);
  wait_cycles(500);
  flits_before = request_flits();
  apb.write_ok(REG_PERF_CTRL, 32'h1 << PERF_CTRL_CLEAR_BIT);
  flits_after = request_flits();
  wait_cycles(1000);
  quiesce();
  perf_snapshot(later);
  counted = request_counts(later);
  $display("%0d clear under traffic: %0d requests counted, %0d arrived after the write, %0d after its start", cycle,
           counted, request_flits() - flits_after, request_flits() - flits_before);
  if (counted < request_flits() - flits_after || counted > request_flits() - flits_before + 8 * NUM_PORTS)
    tb_error($sformatf("%0d requests counted after a clear under traffic, expected %0d to %0d", counted,
                       request_flits() - flits_after, request_flits() - flits_before + 8 * NUM_PORTS));

  // counting resumes exactly once the freeze is lifted
  enter_broadcast();
  perf_phase_begin();
  random_knobs(48, 0);
  wait_cycles(2000);
  expected = '{default: -2};
  for (int n = PC_PRB_DIRECTED; n < PC_NUM; n++) expected[n] = -1;
  perf_phase_end("after the freeze", 0, expected, delta);
  if (request_counts(delta) == 0) tb_error("after the freeze: no request counted");
endtask

// The departing port seen through a removal with flush: the refusal of its cache requests, the
// snapshot that waits for the ones it missed, the flush-cache probe, the port hold and the snapshot
// after it. Cycles are those of the home, -1 until seen.
int edge_port = -1;
lineaddr_t edge_line;
longint edge_refuse_at;
longint edge_refuse_snap_at;
longint edge_flush_at;
longint edge_hold_at;
longint edge_hold_snap_at;
longint edge_pick_at;
longint edge_alloc_at;
longint edge_ack_at;
longint edge_last_pick;
longint edge_last_alloc;
int edge_rtag;
int edge_tid;
int edge_status;
bit edge_alloc_err;

function automatic void edge_watch(int p, lineaddr_t line);
  edge_line = line;
  edge_refuse_at = -1;
  edge_refuse_snap_at = -1;
  edge_flush_at = -1;
  edge_hold_at = -1;
  edge_hold_snap_at = -1;
  edge_pick_at = -1;
  edge_alloc_at = -1;
  edge_ack_at = -1;
  edge_last_pick = -1;
  edge_last_alloc = -1;
  edge_rtag = -1;
  edge_tid = -1;
  edge_status = -1;
  edge_alloc_err = 0;
  edge_port = p;
endfunction

`ifndef VHN_NETLIST
always @(posedge clk)
  if (edge_port >= 0 && rst_n) begin
    int s;
    bit refusing;
    bit holding;
    s = port_socket[edge_port];
    refusing = dut.rcfg_grant_refuse[s];
    holding = !dut.rcfg_port_req_en[edge_port];
    if (refusing && edge_refuse_at < 0) edge_refuse_at = cycle;
    if (holding && edge_hold_at < 0) edge_hold_at = cycle;
    if (dut.rcfg_snap && refusing && !holding && edge_refuse_snap_at < 0) edge_refuse_snap_at = cycle;
    if (dut.rcfg_snap && holding && edge_hold_snap_at < 0) edge_hold_snap_at = cycle;

    // the s1 register shows the pick of the cycle before
    if (dut.ing_req_valid_s1 && int'(dut.ing_req_port_s1) == edge_port) begin
      req_msg_t m;
      m = unpack_req(dut.ing_req_flit_s1);
      if (edge_hold_at < 0 || cycle - 1 < edge_hold_at) edge_last_pick = cycle - 1;
      if (m.opc == REQ_RD_EXCL && line_of(m.addr) == edge_line && edge_pick_at < 0) begin
        edge_pick_at = cycle - 1;
        edge_rtag = int'(m.rtag);
      end
    end

    if (dut.u_tracker.req_valid && int'(dut.u_tracker.req_port) == edge_port) begin
      req_msg_t m;
      m = unpack_req(dut.u_tracker.req_flit);
      if (dut.rcfg_socket_en[s]) edge_last_alloc = cycle;
      if (edge_rtag >= 0 && int'(m.rtag) == edge_rtag && edge_alloc_at < 0) begin
        edge_alloc_at = cycle;
        edge_alloc_err = dut.u_tracker.req_err;
        edge_tid = int'(dut.u_tracker.req_tid);
      end
    end

    if (rsp_out_valid[edge_port]) begin
      rsp_msg_t m;
      m = unpack_rsp(rsp_out_hdr[edge_port*RSP_HDR_W+:RSP_HDR_W]);
      if (edge_rtag >= 0 && int'(m.rtag) == edge_rtag && m.opc inside {RSP_DATA, RSP_UPG_GRANT} && edge_status < 0)
        edge_status = int'(m.status);
    end
    if (rsp_in_valid[edge_port]) begin
      rsp_msg_t m;
      m = unpack_rsp(rsp_in_hdr[edge_port*RSP_HDR_W+:RSP_HDR_W]);
      if (m.opc == RSP_COMP_ACK && edge_tid >= 0 && int'(m.htag) == edge_tid && edge_ack_at < 0) edge_ack_at = cycle;
    end
    if (prb_out_valid[edge_port]) begin
      prb_msg_t m;
      m = unpack_prb(prb_out_flit[edge_port*PRB_W+:PRB_W]);
      if (m.opc == PRB_FLUSH_CACHE && edge_flush_at < 0) edge_flush_at = cycle;
    end
  end
`endif

// A read exclusive of the departing socket is picked at each offset around the rise of the refusal,
// on a line that another socket holds dirty. It is either refused, or granted with its acknowledgment
// in before the flush-cache probe, so that the flush writes the line back; a reader then sees the
// value that the outcome implies. Through its flush and up to its hold the socket streams
// non-coherent reads, so that its last request is picked just before the hold.
task automatic t_remove_edge();
`ifdef VHN_NETLIST
  tb_error("remove_edge reads signals inside the RTL");
`else
  localparam int P = 5;
  localparam int Q = 2;
  localparam int R = 3;
  string mode;
  int from;
  int to;
  int served_last;
  int refused_first;
  bit seen[int];
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  if (!$value$plusargs("EDGE_FROM=%d", from)) from = -8;
  if (!$value$plusargs("EDGE_TO=%d", to)) to = 4;
  served_last = -1000;
  refused_first = 1000;
  configure_map();
  if (mode == "directed") enter_directed();

  for (int delta = from; delta <= to; delta++) begin
    lineaddr_t x;
    int k;
    int old_tag;
    int new_tag;
    int late;
    int offset;
    int want;
    bit refused;
    bit served;
    k = delta - from;
    x = L(100 + k);
    old_tag = 5000 + k;
    new_tag = 6000 + k;
    store_wait(Q, x, old_tag);
    wait_quiet('1);
    late = flush_late_grants[P];
    private_knobs(P, 200 + 16 * k, 8);
    edge_watch(P, x);
    socket_remove_begin(P);

    // a negative delta writes the command later, a positive one sends the read later
    fork
      begin
        if (delta < 0) wait_cycles(-delta);
        run_command(CMD_REMOVE_SOCKET, 16'(port_socket[P]), refused);
      end
      begin
        if (delta > 0) wait_cycles(delta);
        do_store(P, x, pattern(new_tag));
        wait (edge_pick_at >= 0 && edge_refuse_at >= 0);
        sock_cfg[P].w_load = 0;
        sock_cfg[P].w_store = 0;
        sock_cfg[P].w_evict = 0;
        sock_cfg[P].w_nc_read = 1;
        sock_cfg[P].w_nc_write = 0;
        sock_cfg[P].w_atomic = 0;
        sock_cfg[P].issue_pct = 100;
        sock_cfg[P].depart = 1;
        sock_cfg[P].random_en = 1;
      end
    join
    if (refused) tb_error($sformatf("removal of socket %0d refused", port_socket[P]));
    socket_removed(P);
    sock_cfg[P].random_en = 0;
    wait_quiet(1 << P);
    sock_cfg[P].depart = 0;
    edge_port = -1;

    // the read at the edge: refused, or waited for by the snapshot and acknowledged before the flush
    offset = int'(edge_pick_at - edge_refuse_at);
    served = edge_status == int'(STS_OK);
    seen[offset] = 1;
    if (edge_alloc_at < 0 || edge_status < 0)
      tb_error($sformatf("offset %0d: read allocated at %0d, response status %0d", offset, edge_alloc_at, edge_status));
    else if (served) begin
      if (edge_alloc_err) tb_error($sformatf("offset %0d: granted read allocated as refused", offset));
      if (edge_refuse_snap_at < 0 || edge_alloc_at > edge_refuse_snap_at)
        tb_error($sformatf("offset %0d: granted read allocated at %0d, after the refusal snapshot at %0d", offset,
                           edge_alloc_at, edge_refuse_snap_at));
      if (edge_ack_at < 0 || edge_flush_at < 0 || edge_ack_at >= edge_flush_at)
        tb_error($sformatf("offset %0d: completion acknowledgment at %0d, flush-cache probe at %0d", offset,
                           edge_ack_at, edge_flush_at));
      if (offset > served_last) served_last = offset;
    end else begin
      if (edge_status != int'(STS_ERROR) || !edge_alloc_err)
        tb_error($sformatf("offset %0d: response status %0d, allocated as refused %0d", offset, edge_status,
                           edge_alloc_err));
      if (offset < refused_first) refused_first = offset;
    end

    // the hold: every request picked before it is allocated by the snapshot after it
    if (edge_hold_snap_at < 0 || edge_last_alloc > edge_hold_snap_at)
      tb_error($sformatf("offset %0d: request of the departing port allocated at %0d, hold snapshot at %0d", offset,
                         edge_last_alloc, edge_hold_snap_at));
    if (flush_late_grants[P] != late)
      tb_error($sformatf("offset %0d: %0d lines granted after the flush-cache probe", offset,
                         flush_late_grants[P] - late));
    $display("%0d read picked %0d cycles from the refusal: %s, allocated at %0d, refusal snapshot at %0d", cycle,
             offset, served ? "granted" : "refused", edge_alloc_at - edge_refuse_at,
             edge_refuse_snap_at - edge_refuse_at);
    $display("%0d last request picked %0d cycles before the hold, allocated %0d cycles before the hold snapshot",
             cycle, edge_hold_at - edge_last_pick, edge_hold_snap_at - edge_last_alloc);

    // nothing lost or duplicated: the reader sees the departing socket's write exactly when it was granted
    add_socket_back(P);
    op_wait(R, OP_LOAD, x);
    want = served ? new_tag : old_tag;
    if (tag_of(read_value[R][longint'(x)]) != want)
      tb_error($sformatf("offset %0d: line %h reads write %0d, expected %0d", offset, x,
                         tag_of(read_value[R][longint'(x)]), want));
  end

  $display("reads picked %0d or more cycles after the refusal refused, %0d or fewer granted", refused_first,
           served_last);
  if (served_last == -1000 || refused_first == 1000) tb_error("the trials did not straddle the refusal");
  else if (served_last >= refused_first)
    tb_error($sformatf("a read picked at %0d was granted, one picked at %0d refused", served_last, refused_first));
  for (int d = -5; d <= 1; d++) if (!seen.exists(d)) tb_error($sformatf("no read picked %0d cycles from the refusal", d));
`endif
endtask

// picks, the longest run of a busy address map, and the first port hold and the snapshot after it
longint load_picks;
longint load_busy_run;
longint load_busy_max;
longint load_hold_at;
longint load_hold_snap_at;
int load_port;
bit load_on;
`ifndef VHN_NETLIST
always @(posedge clk)
  if (load_on) begin
    if (dut.ing_req_valid_s1) load_picks++;
    if (dut.amap_busy) load_busy_run++;
    else load_busy_run = 0;
    if (load_busy_run > load_busy_max) load_busy_max = load_busy_run;
    if (load_port >= 0 && !dut.rcfg_port_req_en[load_port] && load_hold_at < 0) load_hold_at = cycle;
    if (load_hold_at >= 0 && dut.rcfg_snap && load_hold_snap_at < 0) load_hold_snap_at = cycle;
  end
`endif

// A socket is removed, by command or by losing its link, while every other socket reads fresh
// lines at the full rate. The wait has no limit of its own, so a removal that never ends is
// stopped by the cycle watchdog.
task automatic t_remove_load();
`ifdef VHN_NETLIST
  tb_error("remove_load reads signals inside the RTL");
`else
  localparam int P = 5;
  string mode;
  string kind;
  longint bound;
  longint start;
  longint took;
  lineaddr_t owned[$];
  logic [31:0] v;
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  if (!$value$plusargs("KIND=%s", kind)) kind = "command";
  if (!$value$plusargs("REMOVE_LIMIT=%d", bound)) bound = 10000;
  configure_map();
  if (mode == "directed") enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  chk.sweep_period = 0;

  // the departing socket owns some lines and shares others
  for (int i = 0; i < 8; i++) begin
    step_store(P, L(3000 + i), 4000 + i);
    step(P, OP_LOAD, L(3100 + i));
    step(i % 4, OP_LOAD, L(3100 + i));
  end

  // Every other socket reads fresh lines at the full rate. Coherent reads are broadcast in
  // broadcast mode and the probes slow the picks, so that mode uses non-coherent reads.
  mem_cfg.rd_lat_min = 60;
  mem_cfg.rd_lat_max = 60;
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p == P) continue;
    sock_cfg[p].random_en = 1;
    sock_cfg[p].issue_pct = 100;
    sock_cfg[p].max_outst = 128;
    sock_cfg[p].pool_base = L(10000);
    sock_cfg[p].pool_lines = int'(BLOCK_LINES / 2);
    sock_cfg[p].fresh_lines = 1;
    sock_cfg[p].unlimited = 1;
    sock_cfg[p].w_load = mode == "directed" ? 100 : 0;
    sock_cfg[p].w_store = 0;
    sock_cfg[p].w_evict = 0;
    sock_cfg[p].w_nc_read = mode == "directed" ? 0 : 100;
    sock_cfg[p].w_nc_write = 0;
    sock_cfg[p].w_atomic = 0;
    link_cfg[p].prb_depth = 16;
    link_cfg[p].rsp_depth = 16;
  end
  wait_cycles(500);
  load_picks = 0;
  load_port = -1;
  load_on = 1;
  wait_cycles(1000);
  $display("%0d %0d picks in the 1000 cycles before the removal", cycle, load_picks);
  if (load_picks < 750) tb_error($sformatf("only %0d picks in the 1000 cycles before the removal", load_picks));

  // timed from the command write or the link drop until SOCKET_EN and STATUS.BUSY have fallen
  load_picks = 0;
  load_busy_run = 0;
  load_busy_max = 0;
  load_hold_at = -1;
  load_hold_snap_at = -1;
  load_port = P;
  if (kind == "lost") begin
    start = cycle;
    lose_link(P, mode == "directed", owned);
  end else begin
    socket_remove_begin(P);
    apb.write_ok(REG_CMD, {16'(port_socket[P]), 12'd0, CMD_REMOVE_SOCKET});
    start = cycle;
  end
  while (dut.rcfg_socket_en[port_socket[P]] || reconfig_busy) @(posedge clk);
  took = cycle - start;
  load_on = 0;
  $display("%0d socket %0d removed (%s, %s mode) in %0d cycles with %0d picks, longest busy run of the address map %0d cycles",
           cycle, port_socket[P], kind, mode, took, load_picks, load_busy_max);
  if (took > bound) tb_error($sformatf("removal took %0d cycles, above %0d", took, bound));

  // The departing ports' last pick, in the cycle before the hold, passes s1, s2 and s3 and is
  // allocated 3 cycles into the hold. A wait longer than the pipeline depth of 4 cycles waits for
  // the other ports' requests.
  $display("%0d snapshot %0d cycles after the port hold", cycle, load_hold_snap_at - load_hold_at);
  if (load_hold_at < 0 || load_hold_snap_at < 0)
    tb_error($sformatf("port hold at %0d, snapshot after it at %0d", load_hold_at, load_hold_snap_at));
  else if (load_hold_snap_at - load_hold_at > 4)
    tb_error($sformatf("snapshot %0d cycles after the port hold, above 4", load_hold_snap_at - load_hold_at));
  apb.read_ok(REG_SOCKET_EN, v);
  if (v[7:0] != (8'hff & ~(8'h1 << port_socket[P]))) tb_error($sformatf("SOCKET_EN %h after the removal", v));
  if (kind == "lost") begin
    expect_error_log(ERR_LINK_DOWN, mode != "directed", "link lost under load");
  end else begin
    apb.read_ok(REG_CMD_STATUS, v);
    if (v[CMDST_REFUSED_BIT]) tb_error($sformatf("removal of socket %0d refused", port_socket[P]));
    if (outst[P].size() != 0)
      tb_error($sformatf("port %0d has %0d requests outstanding after its removal", P, outst[P].size()));
    socket_removed(P);
  end

  // the other sockets keep reading, then everything drains and is checked
  wait_cycles(1000);
  quiesce();
  if (kind == "lost") begin
    expect_poisoned(owned, "link lost under load");
    link_down[P] = 0;
    wait_cycles(50);
  end
  step(P, OP_LOAD, L(3000));
  wait_ports(8'h1 << P);
  if (holds(P, L(3000))) tb_error($sformatf("removed port %0d was granted a line", P));
  for (int i = 0; i < 8; i++) step(i % 2, OP_NC_READ, L(3000 + i));
  idle_mask = '1;
`endif
endtask

task automatic run_sweep_test(string name, output bit found);
  found = 1;
  case (name)
    "way_disable_directed": t_way_disable_directed();
    "way_disable_warmup": t_way_disable_warmup();
    "way_disable_inflight": t_way_disable_inflight();
    "way_disable_bie": t_way_disable_bie();
    "way_disable_swap": t_way_disable_swap();
    "way_disable_reset": t_way_disable_reset();
    "way_disable_refuse": t_way_disable_refuse();
    "way_disable_miss_evict": t_way_disable_miss_evict();
    "perf_reconfig": t_perf_reconfig();
    "perf_reconfig_trickle": t_perf_reconfig_trickle();
    "sweep_tracker_full": t_sweep_tracker_full();
    "link_down_broadcast": t_link_down_broadcast();
    "link_down_directed": t_link_down_directed();
    "link_down_warmup": t_link_down_warmup();
    "link_down_warmup_atomics": t_link_down_warmup_atomics();
    "way_disable_link_down": t_way_disable_link_down();
    "link_down_pending": t_link_down_pending();
    "sync_flood": t_sync_flood();
    "unexpected_responses": t_unexpected_responses();
    "timeout": t_timeout();
    "error_log": t_error_log();
    "error_clear_race": t_error_clear_race();
    "poison_paths": t_poison_paths();
    "perf_counters": t_perf_counters();
    "perf_counters_mix": t_perf_counters_mix();
    "remove_edge": t_remove_edge();
    "remove_load": t_remove_load();
    default: found = 0;
  endcase
endtask
