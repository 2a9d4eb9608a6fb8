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
    if (count[s] > limit)
      tb_error($sformatf("%s: set %0d caches %0d lines with %0d ways enabled", where, s, count[s], limit));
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

task automatic quiesce();
  stop_random();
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
  wait_idle();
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
  if (!reconfig_busy) tb_error("the sweep ended before the second command");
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

// full filter, reads of uncached lines at the full rate, 8 ways disabled
task automatic t_perf_reconfig();
  longint fill_lines;
  longint start;
  longint sweep_cycles;
  longint limit;
  int count[int];
  int cached;
  logic [31:0] v;
  if (!$value$plusargs("SWEEP_LIMIT=%d", limit)) limit = 400000;
  configure_map();
  enter_directed();
  chk.sweep_period = 0;
  chk.age_limit = 400000;

  // every way of every set gets a line, 16 per set, spread over all sockets
  fill_lines = longint'(PF_SETS) * PF_WAYS;
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].unlimited = 1;
    sock_cfg[p].max_outst = 32;
  end
  for (longint i = 0; i < fill_lines; i++) do_op(int'(i % NUM_PORTS), OP_LOAD, L(i));
  wait_idle(int'(fill_lines * 4));
  cached_per_set(count);
  cached = 0;
  foreach (count[s]) cached += count[s];
  $display("%0d filter filled: %0d lines cached in %0d sets", cycle, cached, count.size());
  if (cached != fill_lines) tb_error($sformatf("%0d of %0d fill lines still cached", cached, fill_lines));

  // offered load as in the throughput measurement, from lines outside the fill
  mem_cfg.rd_lat_min = 60;
  mem_cfg.rd_lat_max = 60;
  for (int p = 0; p < 4; p++) begin
    sock_cfg[p].random_en = 1;
    sock_cfg[p].issue_pct = 100;
    sock_cfg[p].max_outst = 128;
    sock_cfg[p].pool_base = L(fill_lines);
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

  // the sweep, timed from the CMD write to the fall of reconfig_busy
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
  $display("reconfiguration: 8 ways disabled in %0d cycles (target 300000), longest acceptance gap %0d cycles (target 64)",
           sweep_cycles, sweep_gap_max);
  if (sweep_cycles > 300000) tb_error($sformatf("sweep took %0d cycles, above 300000", sweep_cycles));
  if (sweep_gap_max > 64) tb_error($sformatf("no request accepted for %0d cycles during the sweep", sweep_gap_max));

  quiesce();
  check_set_occupancy(16'h00ff, "after the measured sweep");
endtask

task automatic run_sweep_test(string name, output bit found);
  found = 1;
  case (name)
    "way_disable_directed": t_way_disable_directed();
    "way_disable_warmup": t_way_disable_warmup();
    "way_disable_inflight": t_way_disable_inflight();
    "way_disable_bie": t_way_disable_bie();
    "way_disable_reset": t_way_disable_reset();
    "way_disable_refuse": t_way_disable_refuse();
    "perf_reconfig": t_perf_reconfig();
    default: found = 0;
  endcase
endtask
