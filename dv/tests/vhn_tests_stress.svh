// state of the home as the commands left it
logic [1:0] stress_mode;
logic [15:0] stress_ways;
logic [7:0] stress_sockets;
bit stress_epoch;

// command outcomes
int stress_accepted[16];
int stress_refused[16];
int stress_busy_refused;
int stress_flows;
// evidence for the inclusion check across mode changes and socket additions
int stress_kept_lines;
longint stress_added_checks;
longint added_checks_from[NUM_PORTS];
bit added_in_directed[NUM_PORTS];

// reconfig_busy in the access phase of the last write to CMD and in the cycle before it
bit cmd_busy_now;
bit cmd_busy_before;
bit busy_last;

// reconfig_busy seen high since the last write to CMD
bit busy_seen;

always @(posedge clk) begin
  if (psel && penable && pwrite && paddr == REG_CMD) begin
    cmd_busy_now <= reconfig_busy;
    cmd_busy_before <= busy_last;
    busy_seen <= 0;
  end else if (reconfig_busy) busy_seen <= 1;
  busy_last <= reconfig_busy;
end

// busy is never unknown out of reset
always @(posedge clk)
  if (rst_n && home_ready && reconfig_busy === 1'bx) tb_error("reconfig_busy is unknown");

function automatic string cmd_name(logic [3:0] op);
  case (op)
    CMD_NOP: return "NOP";
    CMD_BROADCAST: return "BROADCAST";
    CMD_DIRECTED: return "DIRECTED";
    CMD_SET_WAYS: return "SET_WAYS";
    CMD_ADD_SOCKET: return "ADD_SOCKET";
    CMD_REMOVE_SOCKET: return "REMOVE_SOCKET";
    CMD_EPOCH_SWITCH: return "EPOCH_SWITCH";
    default: return $sformatf("CMD%0d", op);
  endcase
endfunction

// refusal of a command issued while no flow runs
function automatic bit stress_refusal(logic [3:0] op, logic [15:0] arg);
  case (op)
    CMD_BROADCAST, CMD_ADD_SOCKET, CMD_EPOCH_SWITCH: return 0;
    CMD_DIRECTED: return stress_mode != MODE_BROADCAST || stress_ways == 0;
    CMD_SET_WAYS: return arg == 0 && stress_mode == MODE_DIRECTED;
    CMD_REMOVE_SOCKET: return !stress_sockets[arg[2:0]];
    default: return 1;
  endcase
endfunction

// whether the last accepted command runs a flow: 1 yes, 0 no, -1 either
int flow_expected = -1;

task automatic stress_check_flow(string where);
  if (flow_expected == 1 && !busy_seen) tb_error($sformatf("%s: the flow never raised reconfig_busy", where));
  if (flow_expected == 0 && busy_seen) tb_error($sformatf("%s: reconfig_busy rose for a command that runs no flow", where));
  flow_expected = -1;
endtask

// the state after reset and one epoch switch
task automatic stress_reset_state();
  stress_mode = MODE_BROADCAST;
  stress_ways = '1;
  stress_sockets = '1;
  stress_epoch = 1;
endtask

// the registers show the state that the commands left
task automatic stress_expect_state(string where);
  logic [31:0] v;
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_MODE_LSB+:2] != stress_mode)
    tb_error($sformatf("%s: mode %0d, expected %0d", where, v[STATUS_MODE_LSB+:2], stress_mode));
  if (v[STATUS_EPOCH_BIT] != stress_epoch)
    tb_error($sformatf("%s: epoch %0d, expected %0d", where, v[STATUS_EPOCH_BIT], stress_epoch));
  if (v[STATUS_BUSY_BIT]) tb_error($sformatf("%s: STATUS.BUSY set with no flow running", where));
  apb.read_ok(REG_WAY_EN, v);
  if (v != {16'd0, stress_ways}) tb_error($sformatf("%s: WAY_EN %h, expected %h", where, v, stress_ways));
  apb.read_ok(REG_SOCKET_EN, v);
  if (v != {24'd0, stress_sockets})
    tb_error($sformatf("%s: SOCKET_EN %h, expected %h", where, v, stress_sockets));
  stress_check_flow(where);
endtask

// write a command and check its outcome against the state that the earlier commands left
task automatic stress_issue(logic [3:0] op, logic [15:0] arg, output bit accepted);
  logic [31:0] st;
  logic [31:0] prior;
  logic [31:0] v;
  logic [31:0] word;
  bit expect_refused;
  bit either;
  int count;
  word = {arg, 12'd0, op};
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.read_ok(REG_CMD_STATUS, prior);
  if (op == CMD_EPOCH_SWITCH) order_epoch_begin();
  apb.write_ok(REG_CMD, word);
  apb.read_ok(REG_CMD_STATUS, st);
  accepted = !st[CMDST_REFUSED_BIT];
  $display("%0d CMD %s %h %s in mode %0d", cycle, cmd_name(op), arg,
           op == CMD_NOP ? "written" : accepted ? "accepted" : "refused", stress_mode);

  // a command written while a flow runs is refused; one written as it ends may go either way
  either = cmd_busy_now != cmd_busy_before;
  if (op == CMD_NOP) expect_refused = 0;
  else if (cmd_busy_now && cmd_busy_before) expect_refused = 1;
  else expect_refused = stress_refusal(op, arg);
  if (op != CMD_NOP && !either && accepted == expect_refused)
    tb_error($sformatf("CMD %s argument %h %s, expected it %s (mode %0d, ways %h, sockets %h, busy %0d)",
                       cmd_name(op), arg, accepted ? "accepted" : "refused",
                       expect_refused ? "refused" : "accepted", stress_mode, stress_ways, stress_sockets,
                       cmd_busy_now));

  // NOP changes nothing, an accepted command names itself, a refused one is logged
  if (op == CMD_NOP) begin
    if ((st & ~32'h1) != (prior & ~32'h1))
      tb_error($sformatf("CMD_STATUS %h after a NOP, was %h", st, prior));
    accepted = 0;
    return;
  end
  read_class(ERR_REFUSED, count);
  if (accepted) begin
    stress_accepted[op]++;
    if (op == CMD_BROADCAST || op == CMD_ADD_SOCKET ||
        (op == CMD_SET_WAYS && (stress_mode != MODE_DIRECTED || (stress_ways & ~arg) == 0)))
      flow_expected = 0;
    else if (op == CMD_EPOCH_SWITCH) flow_expected = -1;
    else flow_expected = 1;
    if (st[CMDST_OP_LSB+:4] != op) tb_error($sformatf("CMD_STATUS.OP %0d after %s was accepted", st[7:4], cmd_name(op)));
    if (count != 0) tb_error($sformatf("ERR_REFUSED counted %0d times for an accepted %s", count, cmd_name(op)));
  end else begin
    stress_refused[op]++;
    if (op == CMD_REMOVE_SOCKET) grants_refused_cancel(int'(arg[2:0]));
    if (cmd_busy_now) stress_busy_refused++;
    if (st[CMDST_OP_LSB+:4] != prior[CMDST_OP_LSB+:4])
      tb_error($sformatf("CMD_STATUS.OP changed from %0d to %0d by a refused %s", prior[7:4], st[7:4], cmd_name(op)));
    if (count != 1) tb_error($sformatf("ERR_REFUSED counted %0d times for one refused %s", count, cmd_name(op)));
    apb.read_ok(REG_ERR_INFO, v);
    if (v[3:0] != ERR_REFUSED) tb_error($sformatf("error code %0d after a refused %s", v[3:0], cmd_name(op)));
    apb.read_ok(REG_ERR_ADDR_LO, v);
    if (v != word) tb_error($sformatf("refused command logged as %h, expected %h", v, word));
  end
endtask

// wait for the end of the flow that an accepted command started
task automatic stress_flow_end(logic [3:0] op, int limit);
  bit ok;
  longint start;
  start = cycle;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, limit / 8, ok);
  if (!ok) tb_error($sformatf("%s still busy after %0d cycles", cmd_name(op), limit));
  if (reconfig_busy) tb_error($sformatf("reconfig_busy high after STATUS.BUSY cleared for %s", cmd_name(op)));
  stress_flows++;
  $display("%0d %s done in %0d cycles", cycle, cmd_name(op), cycle - start);
endtask

// a command while a flow runs; when the flow may end first, only a command that changes nothing if
// accepted is tried
task automatic stress_busy_command(bit certain);
  logic [3:0] op;
  logic [15:0] arg;
  bit accepted;
  if (certain) begin
    op = 4'(urange(1, 15));
    arg = 16'(op == CMD_SET_WAYS ? $urandom : $urandom % NUM_PORTS);
  end else if ($urandom % 2) begin
    op = CMD_SET_WAYS;
    arg = stress_ways;
  end else begin
    op = CMD_ADD_SOCKET;
    arg = 0;
    for (int s = 0; s < NUM_PORTS; s++) if (stress_sockets[s]) arg = 16'(s);
  end
  stress_issue(op, arg, accepted);
  if (certain && !cmd_busy_now) tb_error($sformatf("no flow was running when %s was written", cmd_name(op)));
endtask

// probe mode
task automatic stress_broadcast();
  bit accepted;
  mode_uncertain = 1;
  mode_epoch++;
  stress_issue(CMD_BROADCAST, 16'(urange(0, 3)), accepted);
  if (accepted) begin
    stress_mode = MODE_BROADCAST;
    ref_mode = MODE_BROADCAST;
  end
  mode_uncertain = 0;
  stress_expect_state("broadcast");
endtask

// warm-up, with the lines granted during the flush kept by every socket in half of the runs, so that
// directed mode starts with lines that only warm-up recorded
task automatic stress_directed();
  bit accepted;
  bit keep;
  int held;
  int granted;
  bit ok;
  keep = $urandom % 2;
  held = -1;
  if (stress_mode == MODE_BROADCAST && $urandom % 3 == 0) begin
    held = urange(0, NUM_PORTS - 1);
    if (!stress_sockets[port_socket[held]]) held = -1;
  end
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].flush_keep_late = keep;
  if (held >= 0) sock_cfg[held].flush_hold = 1;
  granted = 0;
  for (int p = 0; p < NUM_PORTS; p++) granted += flush_late_grants[p];
  mode_uncertain = 1;
  mode_epoch++;
  stress_issue(CMD_DIRECTED, 16'd0, accepted);
  if (accepted) begin
    if (held >= 0) begin
      apb.poll(REG_STATUS, 32'h3 << STATUS_MODE_LSB, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 5000, ok);
      if (!ok) tb_error("mode never read warm-up");
      wait (sock_flushing[held]);
      wait_cycles(urange(10, 200));
      stress_busy_command(1);
      sock_cfg[held].flush_hold = 0;
    end
    stress_flow_end(CMD_DIRECTED, 100000);
    stress_mode = MODE_DIRECTED;
    ref_mode = MODE_DIRECTED;
    if (keep) begin
      for (int p = 0; p < NUM_PORTS; p++) granted -= flush_late_grants[p];
      stress_kept_lines -= granted;
    end
  end
  if (held >= 0) sock_cfg[held].flush_hold = 0;
  mode_uncertain = 0;
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].flush_keep_late = 0;
  stress_expect_state("warm-up");
endtask

// ways: disable some, enable all, or a random mask, zero now and then
task automatic stress_set_ways();
  logic [15:0] ways;
  bit accepted;
  case (urange(0, 5))
    0: ways = 16'hffff;
    1: ways = 16'd0;
    2: ways = stress_ways | 16'(1 << urange(0, 15));
    default: begin
      ways = stress_ways & ~16'($urandom);
      if (ways == 0) ways = 16'(1 << urange(0, 15));
    end
  endcase
  stress_issue(CMD_SET_WAYS, ways, accepted);
  if (accepted) begin
    if (stress_mode == MODE_DIRECTED && (stress_ways & ~ways) != 0) begin
      stress_ways = ways;
      if ($urandom % 2 && reconfig_busy) stress_busy_command(0);
      stress_flow_end(CMD_SET_WAYS, 100000);
    end
    stress_ways = ways;
  end
  stress_expect_state("way change");
endtask

// the unused copy gets the same range, then the switch
task automatic stress_epoch_switch();
  logic [11:0] copy;
  logic [11:0] live;
  bit accepted;
  bit err;
  copy = stress_epoch ? REG_AMAP0_BASE : REG_AMAP1_BASE;
  live = stress_epoch ? REG_AMAP1_BASE : REG_AMAP0_BASE;
  apb.write_ok(copy + AMAP_RANGE_BASE_OFS, 32'(map_base_block));
  apb.write_ok(copy + AMAP_RANGE_LIMIT_OFS, 32'(map_limit_block));
  apb.write_ok(copy + AMAP_RANGE_LOCAL_OFS, 32'(map_local_block));
  apb.write_ok(copy + AMAP_RANGE_CTRL_OFS, 32'h1);

  // the copy in use takes no write; the same value is written in case it does
  apb.write(live + AMAP_RANGE_CTRL_OFS, 32'h1, err);
  if (!err) tb_error("write to the address-map copy in use was not refused");

  stress_issue(CMD_EPOCH_SWITCH, 16'd0, accepted);
  if (accepted) begin
    stress_flow_end(CMD_EPOCH_SWITCH, 50000);
    order_epoch_end();
    stress_epoch = !stress_epoch;
  end
  stress_expect_state("epoch switch");
endtask

// a socket leaves while the others keep up their traffic; now and then its flush done is held so that
// a command can be tried while the removal runs
task automatic stress_remove(int p);
  logic [7:0] socket;
  bit accepted;
  bit held;
  bit broadcast;
  int late;
  socket = 8'(port_socket[p]);
  sock_cfg[p].random_en = 0;
  late = flush_late_grants[p];
  broadcast = stress_mode == MODE_BROADCAST;
  held = $urandom % 3 == 0;
  if (held) sock_cfg[p].flush_hold = 1;
  socket_remove_begin(p);
  stress_issue(CMD_REMOVE_SOCKET, 16'(socket), accepted);
  if (accepted) begin
    if (held) begin
      wait (sock_flushing[p]);
      wait_cycles(urange(10, 200));
      stress_busy_command(1);
      sock_cfg[p].flush_hold = 0;
    end
    stress_flow_end(CMD_REMOVE_SOCKET, 100000);
    if (outst[p].size() != 0) tb_error($sformatf("port %0d has %0d requests outstanding after its removal", p, outst[p].size()));
    if (sock_flushing[p]) tb_error($sformatf("removal of port %0d ended before its flush done", p));
    if (broadcast && flush_late_grants[p] != late)
      tb_error($sformatf("port %0d was granted %0d lines after its flush-cache probe in broadcast mode", p,
                         flush_late_grants[p] - late));
    socket_removed(p);
    stress_sockets[socket] = 0;
  end else begin
    socket_leaving[p] = 0;
    sock_cfg[p].random_en = 1;
  end
  sock_cfg[p].flush_hold = 0;
  stress_expect_state("socket removal");
endtask

// a removed socket's requests are answered with errors, and it is never probed
task automatic stress_removed_traffic(int p);
  longint probes;
  probes = stat_prb_port[p];
  sock_cfg[p].random_en = 1;
  wait_cycles(urange(100, 400));
  sock_cfg[p].random_en = 0;
  wait_quiet(1 << p);
  if (stat_prb_port[p] != probes) tb_error($sformatf("port %0d was probed while its socket was removed", p));
endtask

task automatic stress_add(int p);
  logic [7:0] socket;
  bit accepted;
  bit was_enabled;
  socket = 8'(port_socket[p]);
  was_enabled = stress_sockets[socket];
  // a posted write gets no answer from a removed socket, so the REQ credits tell when its last
  // flit has left the buffer; one still there when the socket returns would be served normally
  if (!was_enabled) begin
    wait_quiet(1 << p);
    while (req_removed(p) < arrivals[p]) @(posedge clk);
    wait_cycles(8);
    socket_added(p);
  end
  stress_issue(CMD_ADD_SOCKET, 16'(socket), accepted);
  if (accepted) stress_sockets[socket] = 1;
  else socket_enabled[p] = was_enabled;
  if (accepted && !was_enabled) begin
    if (added_in_directed[p]) stress_added_checks += chk.inclusion_checked_port[p] - added_checks_from[p];
    added_in_directed[p] = stress_mode == MODE_DIRECTED;
    added_checks_from[p] = chk.inclusion_checked_port[p];
  end
  stress_expect_state("socket addition");
  sock_cfg[p].random_en = socket_enabled[p];
endtask

// commands that the specification refuses outside any flow
task automatic stress_bad_command();
  bit accepted;
  int gone[$];
  for (int p = 0; p < NUM_PORTS; p++) if (!stress_sockets[port_socket[p]]) gone.push_back(p);
  case (urange(0, 4))
    0: stress_issue(4'(urange(7, 15)), 16'($urandom), accepted);
    1:
    if (stress_mode != MODE_BROADCAST || stress_ways == 0) stress_issue(CMD_DIRECTED, 16'd0, accepted);
    else stress_directed();
    2: begin
      stress_issue(CMD_SET_WAYS, 16'd0, accepted);
      if (accepted) stress_ways = 0;
    end
    3:
    if (gone.size() > 0) stress_issue(CMD_REMOVE_SOCKET, 16'(port_socket[gone[urange(0, gone.size() - 1)]]), accepted);
    else stress_issue(4'(urange(7, 15)), 16'd0, accepted);
    default: stress_issue(CMD_NOP, 16'($urandom), accepted);
  endcase
  stress_expect_state("refused command");
endtask

// traffic knobs: all ports random, throttled credits, slow and spread memory
task automatic stress_knobs(int lines);
  random_knobs(lines, 1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].issue_pct = urange(20, 60);
    sock_cfg[p].cache_sets = 8;
    sock_cfg[p].cache_ways = 4;
    sock_cfg[p].w_fence = 3;
    sock_cfg[p].w_flush = 3;
    sock_cfg[p].w_nc_write = 14;
    sock_cfg[p].probe_delay_max = urange(0, 8);
    link_cfg[p].credit_pct = urange(40, 90);
    link_cfg[p].lat_max = urange(1, 10);
  end
  mem_cfg.rd_lat_min = 4;
  mem_cfg.rd_lat_max = urange(60, 300);
  mem_cfg.wr_lat_min = 4;
  mem_cfg.wr_lat_max = urange(60, 300);
  mem_cfg.ar_ready_pct = urange(40, 100);
  mem_cfg.aw_ready_pct = urange(40, 100);
  mem_cfg.w_ready_pct = urange(40, 100);
endtask

task automatic stress_shake();
  for (int p = 0; p < NUM_PORTS; p++) begin
    link_cfg[p].credit_pct = urange(25, 100);
    sock_cfg[p].probe_delay_max = urange(0, 12);
  end
  mem_cfg.rd_lat_max = urange(20, 400);
  mem_cfg.wr_lat_max = urange(20, 400);
  mem_cfg.ar_ready_pct = urange(30, 100);
endtask

function automatic int enabled_count();
  return $countones(stress_sockets);
endfunction

task automatic t_stress();
  int commands;
  int lines;
  int gap;
  configure_map();
  if (!$value$plusargs("COMMANDS=%d", commands)) commands = 60;
  if (!$value$plusargs("LINES=%d", lines)) lines = 64;
  if (!$value$plusargs("GAP=%d", gap)) gap = 1500;
  stress_knobs(lines);
  // single writer and data are still checked on every change; the full sweep runs less often for speed
  chk.sweep_period = 8;
  stress_reset_state();
  stress_expect_state("start");
  wait_cycles(1000);

  for (int k = 0; k < commands; k++) begin
    int pick;
    int p;
    wait_cycles(urange(gap / 4, gap));
    pick = urange(0, 99);
    if (pick < 15) stress_broadcast();
    else if (pick < 32) stress_directed();
    else if (pick < 50) stress_set_ways();
    else if (pick < 62) stress_epoch_switch();
    else if (pick < 77) begin
      // a socket leaves, with at least three left behind
      p = urange(0, NUM_PORTS - 1);
      if (stress_sockets[port_socket[p]] && enabled_count() > 3) stress_remove(p);
      else if (!stress_sockets[port_socket[p]]) begin
        stress_removed_traffic(p);
        stress_add(p);
      end
    end else if (pick < 87) begin
      // removed sockets return, or an enabled one is added again
      p = urange(0, NUM_PORTS - 1);
      if (!stress_sockets[port_socket[p]]) stress_removed_traffic(p);
      stress_add(p);
    end else if (pick < 95) stress_bad_command();
    else stress_shake();
  end

  // every socket back before the end
  for (int p = 0; p < NUM_PORTS; p++) if (!stress_sockets[port_socket[p]]) stress_add(p);
  wait_cycles(gap);
  stop_random();
  wait_idle(100000);
  stress_expect_state("end");
  $display("commands accepted:");
  for (int op = 1; op < 16; op++)
    if (stress_accepted[op] + stress_refused[op] > 0)
      $display("  %s: %0d accepted, %0d refused", cmd_name(4'(op)), stress_accepted[op], stress_refused[op]);
  $display("%0d refused while a flow ran, %0d flows completed", stress_busy_refused, stress_flows);
  for (int p = 0; p < NUM_PORTS; p++)
    if (added_in_directed[p]) stress_added_checks += chk.inclusion_checked_port[p] - added_checks_from[p];
  $display("%0d lines granted during warm-up flushes and kept into directed mode", stress_kept_lines);
  $display("%0d inclusion checks of lines held by sockets added in directed mode", stress_added_checks);
endtask

// cycle in which the last flush-cache probe left on each port
longint flush_probe_at[NUM_PORTS];

always @(posedge clk)
  for (int p = 0; p < NUM_PORTS; p++)
    if (prb_out_valid[p] && unpack_prb(prb_out_flit[p*PRB_W+:PRB_W]).opc == PRB_FLUSH_CACHE) flush_probe_at[p] = cycle;

// the port's own requests have all been answered, while its flush may still run
task automatic wait_answered(int p, int limit = 20000);
  longint start;
  start = cycle;
  while ((cmd_q[p].size() > 0 || outst[p].size() > 0 || req_txq[p].size() > 0) && cycle - start < limit)
    @(posedge clk);
  if (outst[p].size() > 0) tb_error($sformatf("port %0d still has %0d requests outstanding", p, outst[p].size()));
endtask

// cache reads, non-coherent accesses and a posted write from a socket whose flush runs
task automatic requests_in_flush(int p, longint base, int tag);
  do_op(p, OP_LOAD, L(base));
  do_store(p, L(base + 1), pattern(tag));
  do_op(p, OP_RD_EXCL, L(base + 2));
  do_op(p, OP_LOAD, L(base + 3));
  do_op(p, OP_NC_READ, L(base + 4));
  do_nc_write(p, L(base + 5), pattern(tag + 1), '1, 1, 1);
  do_op(p, OP_LOAD, L(700));
  do_store(p, L(701), pattern(tag + 2));
  do_op(p, OP_RD_EXCL, L(702));
  wait_answered(p);
endtask

// after the removal, other sockets write and read every line that the departing one asked for
task automatic lines_after_removal(longint base, int tag);
  sock_cfg[2].random_en = 0;
  sock_cfg[4].random_en = 0;
  sock_cfg[5].random_en = 0;
  for (int i = 0; i < 6; i++) begin
    lineaddr_t x;
    x = L(base + i);
    op_wait(4, OP_NC_READ, x);
    store_wait(5, x, tag + i);
    op_wait(7, OP_LOAD, x);
    op_wait(2, OP_NC_READ, x);
  end
  sock_cfg[2].random_en = 1;
  sock_cfg[4].random_en = 1;
  sock_cfg[5].random_en = 1;
endtask

// Design review R43: a socket removed with a flush asks for lines after its flush-cache probe has
// arrived and before its flush done. In broadcast mode those cache reads get error responses. After an
// aborted warm-up the socket still owes that warm-up's flush done when the removal is issued.
task automatic t_removal_grant_during_flush();
  localparam int P = 3;
  localparam int LOST = 6;
  string mode;
  logic [31:0] v;
  logic [1:0] now;
  int late;
  longint probes;
  lineaddr_t gone[$];
  bit ok;
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  configure_map();
  removal_knobs();
  sock_cfg[P].pool_base = L(512);
  sock_cfg[P].pool_lines = 32;
  wait_cycles(1500);

  // the departing socket holds lines, some shared with port 0, and goes quiet
  sock_cfg[P].random_en = 0;
  sock_cfg[0].random_en = 0;
  wait_quiet((1 << P) | 1);
  for (int i = 0; i < 4; i++) store_wait(P, L(600 + i), 4300 + i);
  for (int i = 4; i < 8; i++) begin
    op_wait(0, OP_LOAD, L(600 + i));
    op_wait(P, OP_LOAD, L(600 + i));
  end
  store_wait(0, L(700), 4400);
  store_wait(0, L(702), 4401);
  op_wait(0, OP_LOAD, L(701));
  sock_cfg[0].random_en = 1;
  sock_cfg[P].flush_issue = 1;
  sock_cfg[P].flush_keep_late = 1;
  sock_cfg[P].flush_hold = 1;
  late = flush_late_grants[P];

  if (mode == "warmup") begin
    // warm-up sends the first flush-cache probe; the socket asks for lines during it and keeps them
    sock_cfg[LOST].random_en = 0;
    wait_quiet(1 << LOST);
    sock_cfg[LOST].flush_hold = 1;
    mode_uncertain = 1;
    mode_epoch++;
    apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
    wait (sock_flushing[P] && sock_flushing[LOST]);
    requests_in_flush(P, 800, 4500);
    $display("%0d port %0d was granted %0d lines during the warm-up flush", cycle, P, flush_late_grants[P] - late);

    // the other held socket's link falls, which ends the warm-up in broadcast mode
    lose_link(LOST, 0, gone);
    apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
    if (!ok) tb_error("warm-up still busy after a socket was lost");
    read_mode(now);
    if (now != MODE_BROADCAST) tb_error($sformatf("mode %0d after a socket was lost in warm-up", now));
    ref_mode = MODE_BROADCAST;
    mode_uncertain = 0;
    expect_socket_en(8'hff & ~(8'h1 << LOST), "socket lost in warm-up");
    sock_cfg[LOST].flush_hold = 0;
    if (!sock_flushing[P]) tb_error("the departing socket's warm-up flush ended early");
    late = flush_late_grants[P];
  end

  // the removal; in warm-up mode the socket still owes its earlier flush done
  probes = stat_prb_port[P];
  socket_remove_begin(P);
  apb.write_ok(REG_CMD, {16'(port_socket[P]), 12'd0, CMD_REMOVE_SOCKET});
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error("removal refused");
  if (mode != "warmup") wait (sock_flushing[P]);
  requests_in_flush(P, 900, 4600);
  sock_cfg[P].flush_hold = 0;
  if (mode == "warmup") begin
    // the owed flush done goes first, then the removal's own probe
    wait (!sock_flushing[P]);
    wait (sock_flushing[P] || !reconfig_busy);
    if (!sock_flushing[P]) tb_error("the removal ended without a flush-cache probe of its own");
  end
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  if (!ok) tb_error("removal still busy after the flush done");
  expect_socket_en(8'hff & ~(8'h1 << P) & (mode == "warmup" ? ~(8'h1 << LOST) : 8'hff), "removal");

  // no line granted after the removal's probe, none held after it
  late = flush_late_grants[P] - late;
  $display("%0d port %0d was granted %0d lines after the removal's flush-cache probe", cycle, P, late);
  if (late != 0) tb_error($sformatf("port %0d was granted %0d lines after its flush-cache probe", P, late));
  socket_removed(P);
  sock_cfg[P].flush_issue = 0;
  sock_cfg[P].flush_keep_late = 0;

  // the lines are served coherently without it, and it is never probed
  probes = stat_prb_port[P];
  lines_after_removal(900, 4700);
  if (mode == "warmup") lines_after_removal(800, 4800);
  for (int i = 0; i < 8; i++) op_wait(7, OP_NC_READ, L(600 + i));
  if (stat_prb_port[P] != probes) tb_error($sformatf("port %0d was probed after its removal", P));

  // back in service
  add_socket_back(P);
  for (int i = 0; i < 4; i++) op_wait(P, OP_LOAD, L(900 + i));
  if (mode == "warmup") begin
    link_down[LOST] = 0;
    wait_cycles(50);
    add_socket_back(LOST);
    sock_cfg[LOST].random_en = 1;
    idle_mask = '1;
  end
  sock_cfg[P].random_en = 1;
  wait_cycles(1500);
endtask

// a socket never answers its flush-cache probe; the wait is bounded by the probe timeout
task automatic t_flush_done_timeout();
  localparam int P = 2;
  localparam int PRESCALE = 0;
  localparam int LIMIT = 2;
  // the flush wait counts the probe limit in units of 256 ticks
  localparam int FLUSH_TICKS = 256;
  string kind;
  string mode;
  int tick;
  int span;
  longint written;
  longint fired;
  logic [31:0] v;
  logic [1:0] now;
  lineaddr_t owned[$];
  longint held[$];
  int count;
  bit ok;
  if (!$value$plusargs("KIND=%s", kind)) kind = "warmup";
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  tick = 1 << (PRESCALE + TB_TICK_BASE_LOG2);
  span = FLUSH_TICKS * tick;
  configure_map();
  if (mode == "directed") enter_directed();
  removal_knobs();
  private_knobs(P, 1024, 24);
  wait_cycles(1500);

  // the silent socket keeps dirty and clean lines of its own
  sock_cfg[P].random_en = 0;
  wait_quiet(1 << P);
  sock_cfg[P].cache_sets = 16;
  sock_cfg[P].cache_ways = 4;
  for (int i = 0; i < 6; i++) store_wait(P, L(1100 + i), 5100 + i);
  for (int i = 6; i < 10; i++) op_wait(P, OP_LOAD, L(1100 + i));
  sock_cfg[P].flush_ignore = 1;

  // a probe limit of two ticks holds only while the other sockets are idle
  stop_random();
  wait_idle();
  apb.write_ok(TB_REG_TIMEOUT, 32'(PRESCALE) << TB_TIMEOUT_PRESCALE_LSB | 32'(LIMIT) << TB_TIMEOUT_PROBE_LSB |
               32'hf << TB_TIMEOUT_PULL_LSB | 32'hf << TB_TIMEOUT_CREDIT_LSB);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);

  flush_probe_at[P] = -1;
  if (kind == "warmup") begin
    mode_uncertain = 1;
    mode_epoch++;
  end else socket_remove_begin(P);
  written = cycle;
  apb.write_ok(REG_CMD, {kind == "warmup" ? 16'd0 : 16'(port_socket[P]), 12'd0,
                         kind == "warmup" ? CMD_DIRECTED : CMD_REMOVE_SOCKET});
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error($sformatf("%s refused", kind));

  // logged within the limit of the probe's acceptance, which is no earlier than the command
  while (!irq_error && cycle - written < 2 * LIMIT * span + 2000) @(posedge clk);
  fired = cycle;
  if (!irq_error) begin
    tb_error($sformatf("no timeout %0d cycles after the %s began", cycle - written, kind));
    return;
  end
  // the filter lists it as owner of every line it holds E, M or O
  held.delete();
  cache_keys(P, held);
  foreach (held[i])
    if (cache_state(P, lineaddr_t'(held[i])) inside {CST_E, CST_M, CST_O}) owned.push_back(lineaddr_t'(held[i]));
  give_up_socket(P, kind == "removal" && mode == "directed");
  if (flush_probe_at[P] < 0) tb_error("no flush-cache probe reached the socket");
  $display("%0d flush done timed out %0d cycles after the probe left, %0d after the command, limit %0d x %0d", cycle,
           fired - flush_probe_at[P], fired - written, LIMIT, span);
  if (fired - flush_probe_at[P] > LIMIT * span + 8)
    tb_error($sformatf("flush done timed out %0d cycles after the probe, limit %0d", fired - flush_probe_at[P], LIMIT * span));
  if (fired - written < (LIMIT - 1) * span + 1)
    tb_error($sformatf("flush done timed out %0d cycles after the command, at least %0d", fired - written, (LIMIT - 1) * span + 1));
  expect_error_log(ERR_PROBE_TIMEOUT, 1, "flush done timeout");
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v[2:0] != 3'(port_socket[P])) tb_error($sformatf("timeout logged for socket %0d, expected %0d", v[2:0], port_socket[P]));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[TB_ERR_PORT_LSB+:3] != 3'(P)) tb_error($sformatf("timeout logged on port %0d, expected %0d", v[TB_ERR_PORT_LSB+:3], P));
  read_class(ERR_PROBE_TIMEOUT, count);
  if (count != 1) tb_error($sformatf("ERR_PROBE_TIMEOUT counted %0d times", count));
  if (sync_flood_req) tb_error("sync flood raised while it is not enabled");

  // the flow ends with the socket gone, in broadcast mode after a warm-up
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  if (!ok) tb_error($sformatf("%s still busy after the timeout", kind));
  read_mode(now);
  if (kind == "warmup") begin
    if (now != MODE_BROADCAST) tb_error($sformatf("mode %0d after a warm-up whose flush timed out", now));
    ref_mode = MODE_BROADCAST;
    mode_uncertain = 0;
  end else if (now != (mode == "directed" ? MODE_DIRECTED : MODE_BROADCAST))
    tb_error($sformatf("mode %0d after the removal", now));
  expect_socket_en(8'hff & ~(8'h1 << port_socket[P]), "after the timeout");
  socket_removed(P);

  // in directed mode the lines it still owned were written poisoned
  if (kind == "removal" && mode == "directed") expect_poisoned(owned, "flush done timeout");

  // a flush done that comes after the socket has left is unexpected
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  link_discard[P] = 0;
  sock_cfg[P].flush_ignore = 0;
  inject_unexpected(P, RSP_FLUSH_DONE, 0, 0, cycle + 4);
  wait_cycles(100);
  expect_error_log(ERR_UNEXPECTED, 0, "late flush done");

  // the others run on; the socket returns and a warm-up completes with it
  for (int i = 0; i < 10; i++) op_wait(7, OP_NC_READ, L(1100 + i));
  apb.write_ok(REG_CTRL, 32'h0);
  apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
  for (int p = 0; p < 7; p++) sock_cfg[p].random_en = p != P;
  wait_quiet(1 << P);
  add_socket_back(P);
  sock_cfg[P].random_en = 1;
  idle_mask = '1;
  wait_cycles(1000);
  if (ref_mode == MODE_BROADCAST) enter_directed();
  wait_cycles(1500);
endtask

task automatic run_stress_test(string name, output bit found);
  found = 1;
  if (!$value$plusargs("ORDER_CHECKS=%d", order_checks)) order_checks = 1;
  case (name)
    "stress": t_stress();
    "removal_grant_during_flush": t_removal_grant_during_flush();
    "flush_done_timeout": t_flush_done_timeout();
    default: found = 0;
  endcase
endtask
