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
      tb_error($sformatf("%s: set %0d caches %0d lines with %0d ways enabled", where, s, count[s], limit));
      show_set(s);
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
  longint marks[3];
  longint quiet_since;
  stop_random();
  wait_idle();
  quiet_since = cycle;
  marks = '{stat_prb_out, stat_ar, stat_aw};
  while (cycle - quiet_since < 300 && cycle - quiet_since >= 0) begin
    @(posedge clk);
    if (marks != '{stat_prb_out, stat_ar, stat_aw}) begin
      marks = '{stat_prb_out, stat_ar, stat_aw};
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

// full filter, reads of uncached lines at the full rate, 8 ways disabled
task automatic t_perf_reconfig();
  longint fill_lines;
  longint start;
  longint sweep_cycles;
  longint limit;
  int count[int];
  int cached;
  logic [31:0] v;
  int load_pct;
  if (!$value$plusargs("SWEEP_LIMIT=%d", limit)) limit = 400000;
  if (!$value$plusargs("LOAD=%d", load_pct)) load_pct = 100;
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
    sock_cfg[p].issue_pct = load_pct;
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
    if (!owned_poisoned) continue;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p) continue;
      outst_keys(q, keys);
      foreach (keys[k]) if (longint'(outst[q][keys[k]].line) == line) outst[q][keys[k]].expect_poison = 1;
    end
  end
endfunction

// a write-back whose data had not reached the home is written poisoned, so reads after the loss
// expect poison at once
function automatic void poison_lost_writebacks(int p);
  int keys[$];
  outst_keys(p, keys);
  foreach (keys[k])
    if (outst[p][keys[k]].req.opc == REQ_WRITEBACK && !outst[p][keys[k]].wrote &&
        wbbuf[p].exists(outst[p][keys[k]].line) && !wbbuf[p][outst[p][keys[k]].line].given)
      mem_poison[sys_to_local(outst[p][keys[k]].line)] = 1;
endfunction

// the link of port p falls; the testbench drops the socket with everything it held
task automatic lose_link(int p, bit owned_poisoned, ref lineaddr_t owned[$]);
  sock_cfg[p].random_en = 0;
  link_down[p] = 1;
  drop_undelivered(p, owned_poisoned);
  poison_lost_writebacks(p);
  socket_lost(p, owned_poisoned, owned);
  port_restart(p);
  idle_mask[p] = 0;
endtask

// the home gave up on a socket whose link is still up
task automatic give_up_socket(int p, bit owned_poisoned);
  lineaddr_t owned[$];
  sock_cfg[p].random_en = 0;
  link_discard[p] = 1;
  drop_undelivered(p, owned_poisoned);
  poison_lost_writebacks(p);
  socket_lost(p, owned_poisoned, owned);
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
  drain_memory();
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
endfunction

task automatic t_unexpected_responses();
  lineaddr_t x;
  logic [31:0] v;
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
  expect_error_log(ERR_UNEXPECTED, 0, "unexpected responses");
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != sent) tb_error($sformatf("ERR_COUNT.ERRORS %0d after %0d unexpected responses", v[15:0], sent));
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (!(v[2:0] inside {3'd2, 3'd3, 3'd4, 3'd6})) tb_error($sformatf("first unexpected response logged on port %0d", v[2:0]));
endtask

// each wait has a bound: a probe answer, a data pull and a link credit
task automatic wait_for_timeout(int socket, int max_reads);
  logic [31:0] v;
  bit ok;
  apb.poll(REG_ERR_INFO, 32'hf, 32'(ERR_PROBE_TIMEOUT), max_reads, ok);
  if (!ok) begin
    apb.read_ok(REG_ERR_INFO, v);
    tb_error($sformatf("no timeout logged for socket %0d, error code %0d", socket, v[3:0]));
    return;
  end
  expect_error_log(ERR_PROBE_TIMEOUT, 1, "timeout");
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v[2:0] != 3'(socket)) tb_error($sformatf("timeout logged for socket %0d, expected %0d", v[2:0], socket));
endtask

task automatic t_timeout();
  string kind;
  int limit;
  lineaddr_t x;
  if (!$value$plusargs("KIND=%s", kind)) kind = "probe";
  if (!$value$plusargs("TIMEOUT_READS=%d", limit)) limit = 20000;
  configure_map();
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  x = L(1100);
  case (kind)
    "probe": begin
      step(7, OP_LOAD, x);
      step(0, OP_LOAD, x);
      link_cfg[7].rsp_hold = 1;
      do_op(1, OP_RD_EXCL, x);
    end
    "pull": begin
      link_cfg[7].rsp_hold = 1;
      do_nc_write(7, x, pattern(2400), 64'h00ff, 0, 0);
      do_op(1, OP_LOAD, x);
    end
    default: begin
      // socket 7 holds the line and stops granting probe credits
      enter_broadcast();
      step(7, OP_LOAD, x);
      link_cfg[7].prb_depth = 0;
      for (int i = 0; i < 8; i++) do_op(1 + i % 3, OP_LOAD, L(1101 + i));
    end
  endcase
  wait_for_timeout(7, limit);
  give_up_socket(7, ref_mode == MODE_DIRECTED);
  link_cfg[7].rsp_hold = 0;
  expect_socket_en(8'h7f, "after the timeout");
  wait_ports(8'h7f);
  step(2, OP_NC_READ, x);
  step_store(3, x, 2410);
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
  if (irq_error) tb_error("irq_error high with IRQ_EN clear");
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  wait_cycles(2);
  if (!irq_error) tb_error("irq_error low with an error logged and IRQ_EN set");

  // a fatal error replaces the decode error
  lose_link(7, 0, owned);
  wait_cycles(300);
  expect_error_log(ERR_LINK_DOWN, 1, "fatal after non-fatal");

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
  if (v[0]) tb_error("log valid after a clear with no error arriving");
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

// performance counters against the testbench's own counts
logic [31:0] perf_start[8];

task automatic read_perf(output logic [31:0] value[8]);
  for (int i = 0; i < 8; i++) apb.read_ok(REG_PERF_BASE + 12'(4 * i), value[i]);
endtask

task automatic t_perf_counters();
  logic [31:0] after[8];
  longint req0;
  longint prb0;
  longint ar0;
  longint aw0;
  longint hits;
  longint misses;
  longint lines;
  configure_map();
  enter_directed();
  all_unlimited();

  // sockets 1 and 2 read more distinct lines than the filter holds, one at a time; only evictions invalidate
  read_perf(perf_start);
  req0 = stat_req_in;
  prb0 = stat_prb_out;
  ar0 = stat_ar;
  aw0 = stat_aw;
  inv_lines.delete();
  hits = 0;
  misses = 0;
  lines = (longint'(PF_SETS) * PF_WAYS + 40) * 3 / 2;
  for (longint i = 0; i < lines; i++) begin
    lineaddr_t x;
    int r;
    x = L(i);
    r = 1;
    if (i % 3 == 2) begin
      x = L(i - 2);
      r = 2;
    end
    if (holds(r, x)) continue;
    if (holds(1, x) || holds(2, x)) hits++;
    else misses++;
    step(r, OP_LOAD, x);
  end
  wait_idle();
  drain_memory();
  read_perf(after);
  $display("%0d counters: %0d requests, %0d probes, %0d hits, %0d misses, %0d evictions, %0d AR, %0d AW", cycle,
           after[0] - perf_start[0], after[1] - perf_start[1], after[2] - perf_start[2], after[3] - perf_start[3],
           after[4] - perf_start[4], after[5] - perf_start[5], after[6] - perf_start[6]);
  if (after[0] - perf_start[0] != 32'(stat_req_in - req0))
    tb_error($sformatf("PERF0 counted %0d requests, %0d sent", after[0] - perf_start[0], stat_req_in - req0));
  if (after[1] - perf_start[1] != 32'(stat_prb_out - prb0))
    tb_error($sformatf("PERF1 counted %0d probes, %0d seen", after[1] - perf_start[1], stat_prb_out - prb0));
  if (after[2] - perf_start[2] != 32'(hits)) tb_error($sformatf("PERF2 counted %0d hits, expected %0d", after[2] - perf_start[2], hits));
  if (after[3] - perf_start[3] != 32'(misses)) tb_error($sformatf("PERF3 counted %0d misses, expected %0d", after[3] - perf_start[3], misses));
  if (after[4] - perf_start[4] != 32'(inv_lines.size()))
    tb_error($sformatf("PERF4 counted %0d evictions, %0d lines invalidated", after[4] - perf_start[4], inv_lines.size()));
  if (after[5] - perf_start[5] != 32'(stat_ar - ar0)) tb_error($sformatf("PERF5 counted %0d AR, %0d seen", after[5] - perf_start[5], stat_ar - ar0));
  if (after[6] - perf_start[6] != 32'(stat_aw - aw0)) tb_error($sformatf("PERF6 counted %0d AW, %0d seen", after[6] - perf_start[6], stat_aw - aw0));
  if (after[7] != perf_start[7]) tb_error($sformatf("PERF7 counted %0d pool-full cycles with one request at a time", after[7] - perf_start[7]));
  if (inv_lines.size() < 40) tb_error($sformatf("only %0d evictions for 40 lines beyond the filter's size", inv_lines.size()));

  // the general pool fills while memory holds back its read data
  read_perf(perf_start);
  mem_cfg.rd_lat_min = 3000;
  mem_cfg.rd_lat_max = 3000;
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].max_outst = 32;
    for (int i = 0; i < 32; i++) do_op(p, OP_NC_READ, L(20000 + p * 64 + i));
  end
  wait_cycles(2500);
  read_perf(after);
  if (after[7] - perf_start[7] < 1000)
    tb_error($sformatf("PERF7 counted %0d cycles with 256 reads waiting on memory", after[7] - perf_start[7]));
  mem_cfg.rd_lat_min = 20;
  mem_cfg.rd_lat_max = 20;
  wait_idle();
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
    "perf_reconfig": t_perf_reconfig();
    "link_down_broadcast": t_link_down_broadcast();
    "link_down_directed": t_link_down_directed();
    "link_down_warmup": t_link_down_warmup();
    "link_down_pending": t_link_down_pending();
    "sync_flood": t_sync_flood();
    "unexpected_responses": t_unexpected_responses();
    "timeout": t_timeout();
    "error_log": t_error_log();
    "poison_paths": t_poison_paths();
    "perf_counters": t_perf_counters();
    default: found = 0;
  endcase
endtask
