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

// error accounting: poisoned read beats since the last clear, which the log may count as ERR_POISON
longint ruser_beats;
longint ruser_first = -1;

always @(posedge clk)
  if (m_axi_rvalid && m_axi_rready && (m_axi_ruser || m_axi_rresp[1])) begin
    if (ruser_beats == 0) ruser_first = cycle;
    ruser_beats++;
  end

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
  bit poisoned_reads;
  longint beats;
  int count;
  word = {arg, 12'd0, op};
  beats = ruser_beats;
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.read_ok(REG_CMD_STATUS, prior);
  if (op == CMD_EPOCH_SWITCH) order_epoch_begin();
  apb.write_ok(REG_CMD, word);
  apb.read_ok(REG_CMD_STATUS, st);
  poisoned_reads = ruser_beats != beats;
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

    // a poisoned memory read between the clear and the command is logged first and keeps its place
    apb.read_ok(REG_ERR_INFO, v);
    if (v[3:0] == ERR_POISON && poisoned_reads) begin
      read_class(ERR_POISON, count);
      apb.read_ok(REG_ERR_STATUS, v);
      if (count == 0 || !v[TB_ERR_OVERFLOW_BIT])
        tb_error($sformatf("ERR_POISON logged ahead of a refused %s, counted %0d times, ERR_STATUS %h", cmd_name(op),
                           count, v));
    end else begin
      if (v[3:0] != ERR_REFUSED) tb_error($sformatf("error code %0d after a refused %s", v[3:0], cmd_name(op)));
      apb.read_ok(REG_ERR_ADDR_LO, v);
      if (v != word) tb_error($sformatf("refused command logged as %h, expected %h", v, word));
    end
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
    if (flush_late_grants[p] != late)
      tb_error($sformatf("port %0d was granted %0d lines after its flush-cache probe", p,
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

bit sync_flood_en;

longint errors_cleared_at;

task automatic errors_begin();
  ruser_beats = 0;
  ruser_first = -1;
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  errors_cleared_at = cycle;
endtask

// the log after one loss or timeout of a socket: that error alone, apart from reads of lines that
// earlier losses left poisoned in memory
task automatic expect_loss_log(logic [3:0] code, int p, bit fatal, longint at, string where);
  logic [31:0] v;
  logic [31:0] status;
  int count[16];
  int total;
  int seen;
  int late_poison;
  total = 0;
  for (int c = ERR_DECODE; c <= ERR_REFUSED; c++) begin
    read_class(4'(c), count[c]);
    total += count[c];
  end
  if (count[code] != 1) tb_error($sformatf("%s: error code %0d counted %0d times, expected once", where, code, count[code]));
  if (count[ERR_POISON] > ruser_beats)
    tb_error($sformatf("%s: %0d poisoned reads counted, %0d poisoned beats seen", where, count[ERR_POISON], ruser_beats));
  for (int c = ERR_DECODE; c <= ERR_REFUSED; c++)
    if (c != code && c != ERR_POISON && count[c] != 0)
      tb_error($sformatf("%s: error code %0d counted %0d times", where, c, count[c]));

  // a poisoned read not yet counted when its class was read may be logged before ERR_COUNT and
  // ERR_STATUS are read
  apb.read_ok(REG_ERR_COUNT, v);
  late_poison = ruser_beats - count[ERR_POISON];
  if (int'(v[15:0]) < total || int'(v[15:0]) > total + late_poison)
    tb_error($sformatf("%s: ERR_COUNT %0d, the classes add up to %0d", where, v[15:0], total));
  apb.read_ok(REG_ERR_STATUS, status);
  late_poison = ruser_beats - count[ERR_POISON];
  if (!status[0]) tb_error($sformatf("%s: error log empty", where));
  if (status[1] != fatal) tb_error($sformatf("%s: ERR_STATUS.FATAL %0d, expected %0d", where, status[1], fatal));
  if (status[TB_ERR_OVERFLOW_BIT] != (total > 1) && !(total == 1 && late_poison > 0)) begin
    string counts;
    counts = "";
    for (int c = ERR_DECODE; c <= ERR_REFUSED; c++) if (count[c] != 0) counts = {counts, $sformatf(" %0d:%0d", c, count[c])};
    apb.read_ok(REG_ERR_INFO, v);
    tb_error($sformatf("%s: ERR_STATUS.OVERFLOW %0d with %0d errors since the clear (code:count%s, code %0d logged)",
                       where, status[TB_ERR_OVERFLOW_BIT], total, counts, v[3:0]));
    $display("  clear written by cycle %0d, loss at %0d, %0d poisoned read beats from cycle %0d", errors_cleared_at, at,
             ruser_beats, ruser_first);
  end

  // a fatal error replaces a poisoned read; a non-fatal one is kept only if it came first
  apb.read_ok(REG_ERR_INFO, v);
  seen = int'(v[3:0]);
  if (seen != code && !(seen == ERR_POISON && !fatal && ruser_first >= 0 && ruser_first <= at + 4))
    tb_error($sformatf("%s: error code %0d logged, expected %0d", where, seen, code));
  if (seen == code) begin
    if (code == ERR_PROBE_TIMEOUT && v[TB_ERR_PORT_LSB+:3] != 3'(p))
      tb_error($sformatf("%s: timeout logged on port %0d, expected %0d", where, v[TB_ERR_PORT_LSB+:3], p));
    apb.read_ok(REG_ERR_ADDR_LO, v);
    if (v[2:0] != 3'(port_socket[p]))
      tb_error($sformatf("%s: socket %0d logged, expected %0d", where, v[2:0], port_socket[p]));
  end
  if (!sync_flood_en && sync_flood_req) tb_error($sformatf("%s: sync flood raised while it is not enabled", where));
  if (sync_flood_en && sync_flood_req != fatal)
    tb_error($sformatf("%s: sync_flood_req %0d after an error with fatal %0d", where, sync_flood_req, fatal));
endtask

// Lines that a lost socket owned in directed mode, or whose write-back pull it owed, are poisoned.
// The first data response of each after the loss must say so. A full-line write of another socket
// or an upgrade of a sharer ends the watch, and a line that nobody asked for again must be poisoned in
// memory at the end.
bit owned_watch[longint];
int owned_poison_seen;
int owned_overwritten;
int owned_upgraded;
int owned_answered_before;
int owned_replayed;

// Data responses, full-line write pulls and upgrade grants of every line are kept for a while. A
// timeout is reported some cycles after it took effect, so its watch starts from the loss with what
// the line saw since.
typedef struct {
  longint at;
  int port;
  logic [3:0] opc;
  logic [1:0] status;
  longint sent_at;
  bit tracked;
  htx_t record;
} line_event_t;

localparam longint LINE_EVENT_KEEP = 30000;
line_event_t line_events[longint][$];

// A read whose probe the lost owner answered before the loss was no longer waiting on it, and returns
// the owner's dirty data, or the line from memory, unpoisoned. The line stays watched for the next read.
function automatic bit answered_before_loss(line_event_t e, lineaddr_t line);
  if (!e.tracked || e.record.line != line) return 0;
  for (int q = 0; q < NUM_PORTS; q++) begin
    if (lost_at[q] < 0 || !e.record.answered[q] || e.record.answered_at[q] > lost_at[q]) continue;
    if (e.record.dirty_from[q]) return 1;
    if (e.record.owner_probed[q] && e.record.looked_up_at >= e.sent_at) return 1;
  end
  return 0;
endfunction

function automatic void owned_watch_step(longint line, line_event_t e);
  if (!owned_watch.exists(line)) return;
  case (e.opc)
    RSP_DATA: begin
      if (e.status != STS_POISON && answered_before_loss(e, lineaddr_t'(line))) owned_answered_before++;
      else begin
        if (e.status != STS_POISON)
          tb_error($sformatf("line %h of a lost owner returned to port %0d with status %0d at cycle %0d", line,
                             e.port, e.status, e.at));
        else owned_poison_seen++;
        owned_watch.delete(line);
      end
    end
    RSP_PULL: begin
      owned_overwritten++;
      owned_watch.delete(line);
    end

    // a sharer granted its upgrade still holds the line's value, which was the lost owner's too
    default: begin
      owned_upgraded++;
      owned_watch.delete(line);
    end
  endcase
endfunction

// The socket model retires a posted write as soon as its data leaves, so the line, mask and send
// cycle of each are kept here for loss_window.
typedef struct {
  int rtag;
  lineaddr_t line;
  mask_t mask;
  int epoch;
  longint pulled_at;
  longint sent;
} posted_write_t;

posted_write_t posted_pulled[NUM_PORTS][int];
posted_write_t posted_sent[NUM_PORTS][$];

// A pulled write's data has left once the link has noted its send after the pull. A pull to a port
// that has restarted since is forgotten.
function automatic void posted_sweep(int p);
  int htags[$];
  foreach (posted_pulled[p][h]) htags.push_back(h);
  foreach (htags[i]) begin
    posted_write_t w;
    w = posted_pulled[p][htags[i]];
    if (w.epoch != port_epoch[p]) posted_pulled[p].delete(htags[i]);
    else if (wr_data_sent[p].exists(w.rtag) && wr_data_sent[p][w.rtag] >= w.pulled_at) begin
      w.sent = wr_data_sent[p][w.rtag];
      while (posted_sent[p].size() > 0 && posted_sent[p][0].sent < cycle - 1000) void'(posted_sent[p].pop_front());
      posted_sent[p].push_back(w);
      posted_pulled[p].delete(htags[i]);
    end
  end
endfunction

function automatic void posted_note(int p);
  rsp_msg_t m;
  posted_write_t w;
  if (rsp_out_valid[p]) begin
    m = unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]);
    if (m.opc == RSP_PULL) begin
      if (outst[p].exists(int'(m.rtag)) && outst[p][int'(m.rtag)].req.opc == REQ_NC_WRITE &&
          outst[p][int'(m.rtag)].req.posted) begin
        w.rtag = int'(m.rtag);
        w.line = outst[p][w.rtag].line;
        w.mask = outst[p][w.rtag].mask;
        w.epoch = port_epoch[p];
        w.pulled_at = cycle;
        w.sent = -1;
        posted_pulled[p][int'(m.htag)] = w;
      end else posted_pulled[p].delete(int'(m.htag));
    end
  end
  posted_sweep(p);
endfunction

// The watch and the record of posted writes share one process, so that the processes and their
// random streams stay as the committed seeds found them.
always @(posedge clk)
  for (int p = 0; p < NUM_PORTS; p++) begin
    posted_note(p);
    if (rsp_out_valid[p]) begin
      rsp_msg_t m;
      outst_t o;
      line_event_t e;
      longint line;
      m = unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]);
      if (outst[p].exists(int'(m.rtag)) && m.status != STS_ERROR) begin
        o = outst[p][int'(m.rtag)];
        line = longint'(o.line);
        if (m.opc inside {RSP_DATA, RSP_UPG_GRANT} ||
            (m.opc == RSP_PULL && o.req.opc == REQ_NC_WRITE && o.req.full)) begin
          e.at = cycle;
          e.port = p;
          e.opc = m.opc;
          e.status = m.status;
          e.sent_at = o.sent_at;
          e.tracked = htx.exists(int'(m.htag));
          if (e.tracked) e.record = htx[int'(m.htag)];
          if (line_events.exists(line))
            while (line_events[line].size() > 0 && line_events[line][0].at < cycle - LINE_EVENT_KEEP)
              void'(line_events[line].pop_front());
          line_events[line].push_back(e);
          owned_watch_step(line, e);
        end
      end
    end
  end

task automatic owned_untouched_check();
  int checked;
  checked = 0;
  foreach (owned_watch[l]) begin
    checked++;
    if (!mem_poison.exists(sys_to_local(lineaddr_t'(l))))
      tb_error($sformatf("line %h of a lost owner, not asked for since, is not poisoned in memory", l));
  end
  $display("%0d lines of lost owners not asked for again, checked poisoned in memory", checked);
  owned_watch.delete();
endtask

// longest wait for a probe answer on a port that answers, from the probe flit to the answer
longint probe_out_at[NUM_PORTS][int];
longint probe_answer_max;
bit answer_watch[NUM_PORTS];

always @(posedge clk)
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (prb_out_valid[p]) begin
      prb_msg_t m;
      m = unpack_prb(prb_out_flit[p*PRB_W+:PRB_W]);
      if (m.opc != PRB_FLUSH_CACHE) probe_out_at[p][int'(m.htag)] = cycle;
    end
    if (rsp_in_valid[p]) begin
      rsp_msg_t m;
      m = unpack_rsp(rsp_in_hdr[p*RSP_HDR_W+:RSP_HDR_W]);
      if (m.opc inside {RSP_PRB_ACK, RSP_PRB_ACK_DATA} && probe_out_at[p].exists(int'(m.htag))) begin
        if (answer_watch[p] && cycle - probe_out_at[p][int'(m.htag)] > probe_answer_max)
          probe_answer_max = cycle - probe_out_at[p][int'(m.htag)];
        probe_out_at[p].delete(int'(m.htag));
      end
    end
  end

// first flit of a kind to a port after a given cycle, which starts the wait that a muted socket lets
// time out
int first_port = -1;
longint first_after;
longint first_probe;
longint first_pull;
longint first_grant;
longint first_any;

always @(posedge clk)
  if (first_port >= 0 && cycle > first_after) begin
    if (prb_out_valid[first_port] && first_probe < 0 &&
        unpack_prb(prb_out_flit[first_port*PRB_W+:PRB_W]).opc != PRB_FLUSH_CACHE)
      first_probe = cycle;
    if (rsp_out_valid[first_port]) begin
      rsp_msg_t m;
      m = unpack_rsp(rsp_out_hdr[first_port*RSP_HDR_W+:RSP_HDR_W]);
      if (m.opc == RSP_PULL && first_pull < 0) first_pull = cycle;
      if (m.opc inside {RSP_DATA, RSP_UPG_GRANT} && first_grant < 0) first_grant = cycle;
    end
    if ((prb_out_valid[first_port] || rsp_out_valid[first_port]) && first_any < 0) first_any = cycle;
  end

task automatic first_watch(int p);
  first_probe = -1;
  first_pull = -1;
  first_grant = -1;
  first_any = -1;
  first_after = cycle;
  first_port = p;
endtask

int loss_count[string];

function automatic void loss_tally(string what);
  if (loss_count.exists(what)) loss_count[what]++;
  else loss_count[what] = 1;
endfunction

// after a fatal error with sync flood enabled the home holds its state until reset; the testbench
// resets it and starts again from broadcast mode with every socket enabled
task automatic stress_flood_reset(string where);
  logic [31:0] v;
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_SYNC_FLOOD_BIT]) tb_error($sformatf("%s: STATUS.SYNC_FLOOD clear", where));
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_BROADCAST});
  apb.read_ok(REG_CMD_STATUS, v);
  if (!v[CMDST_REFUSED_BIT]) tb_error($sformatf("%s: command accepted after the sync flood", where));
  wait_cycles(urange(200, 600));
  if (!sync_flood_req) tb_error($sformatf("%s: sync_flood_req fell before reset", where));
  stop_random();
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].mute_probes = 0;
    sock_cfg[p].mute_pulls = 0;
    sock_cfg[p].mute_acks = 0;
    sock_cfg[p].depart = 0;
    sock_cfg[p].flush_hold = 0;
    sock_cfg[p].flush_ignore = 0;
    link_down[p] = 0;
    link_discard[p] = 0;
    socket_leaving[p] = 0;
  end
  stress_restore_links();
  owned_watch.delete();
  line_events.delete();
  for (int p = 0; p < NUM_PORTS; p++) probe_out_at[p].delete();
  reset_home(10);
  idle_mask = '1;
  stress_reset_state();
  configure_map();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT | 32'(sync_flood_en) << CTRL_SYNC_FLOOD_EN_BIT);
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].random_en = 1;
  stress_expect_state("after the sync flood reset");
  loss_tally("sync flood resets");
endtask

// link credits toward the home as the knobs first set them
int saved_prb_depth[NUM_PORTS];
int saved_rsp_depth[NUM_PORTS];

task automatic stress_restore_links();
  for (int p = 0; p < NUM_PORTS; p++) begin
    link_cfg[p].prb_depth = saved_prb_depth[p];
    link_cfg[p].rsp_depth = saved_rsp_depth[p];
  end
endtask

// A timeout is seen only when it is logged, a few cycles after the home gave the socket up, so pulled
// data that left the socket just before may have been taken or dropped. Such lines may hold either
// value, and the home's copy may be poisoned or not. A posted write leaves only its own bytes unknown.
function automatic void loss_window(int p, longint since);
  int keys[$];
  outst_keys(p, keys);
  foreach (keys[k])
    if (outst[p][keys[k]].wrote && wr_data_sent[p].exists(keys[k]) && wr_data_sent[p][keys[k]] >= since &&
        outst[p][keys[k]].req.opc inside {REQ_WRITEBACK, REQ_NC_WRITE, REQ_ATOMIC}) begin
      unknown_bytes[outst[p][keys[k]].line] = '1;
      home_poison_free[longint'(outst[p][keys[k]].line)] = 1;
      $display("%0d port %0d %s of line %h sent its data %0d cycles before the timeout was seen", cycle, p,
               req_name(outst[p][keys[k]].req.opc), outst[p][keys[k]].line, cycle - wr_data_sent[p][keys[k]]);
    end
  posted_sweep(p);
  foreach (posted_sent[p][k])
    if (posted_sent[p][k].sent >= since) begin
      longint line;
      line = longint'(posted_sent[p][k].line);
      unknown_bytes[line] = (unknown_bytes.exists(line) ? unknown_bytes[line] : '0) | posted_sent[p][k].mask;
      home_poison_free[line] = 1;
      $display("%0d port %0d posted NC_WRITE of line %h sent its data %0d cycles before the timeout was seen", cycle,
               p, posted_sent[p][k].line, cycle - posted_sent[p][k].sent);
    end
endfunction

// write-backs whose data a probe has already taken, so that the probing transaction writes it
function automatic void given_writebacks(int p, ref bit given[longint]);
  longint lines[$];
  given.delete();
  wbbuf_keys(p, lines);
  foreach (lines[k]) if (wbbuf[p][lines[k]].given) given[lines[k]] = 1;
endfunction

// as give_up_socket, with the lines that the loss poisons
task automatic give_up_socket_owned(int p, bit owned_poisoned, ref lineaddr_t owned[$]);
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

// the rest of a loss: the flow that ran ends, the socket leaves SOCKET_EN, and in directed mode the
// lines it owned are poisoned
task automatic stress_after_loss(int p, bit directed, lineaddr_t owned[$], string where);
  bit ok;
  longint start;
  start = cycle;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 100000 / 8, ok);
  if (!ok) tb_error($sformatf("%s: still busy %0d cycles after the loss", where, cycle - start));
  expect_socket_en(stress_sockets & ~(8'h1 << port_socket[p]), where);
  socket_removed(p);
  stress_sockets[port_socket[p]] = 0;
  if (mode_uncertain) begin
    mode_epoch++;
    mode_uncertain = 0;
  end
  $display("%0d %s: socket %0d gone %0d cycles after the loss, %0d owned lines watched", cycle, where,
           port_socket[p], cycle - start, owned.size());
endtask

// Lines that the lost socket owned in directed mode, and lines whose write-back pull it owed, are
// poisoned from the loss on. The model predicts each read of them, and the watch checks the first
// answer or memory write of each. What the other ports saw of a line from the loss (lost_from) to
// this call is replayed first. The socket's own last grant of the line came before the loss, so the
// replay starts after it, which matters when lost_from is only a lower bound.
function automatic void loss_owned(int p, lineaddr_t owned[$], bit given[longint], longint lost_from);
  if (lost_from < cycle - LINE_EVENT_KEEP)
    tb_error($sformatf("port %0d lost at cycle %0d, before the kept history of its lines", p, lost_from));
  foreach (owned[i]) begin
    longint line;
    int first;
    line = longint'(owned[i]);
    if (given.exists(line) || owned_watch.exists(line)) continue;
    owned_watch[line] = 1;
    if (!line_events.exists(line)) continue;
    first = 0;
    foreach (line_events[line][k])
      if (line_events[line][k].at < lost_from || (line_events[line][k].port == p &&
          line_events[line][k].opc inside {RSP_DATA, RSP_UPG_GRANT}))
        first = k + 1;
    for (int k = first; k < line_events[line].size(); k++)
      if (line_events[line][k].port != p && owned_watch.exists(line)) begin
        owned_replayed++;
        owned_watch_step(line, line_events[line][k]);
        if (!owned_watch.exists(line))
          $display("%0d line %h: %s of port %0d at cycle %0d, between the loss and its report, ends the watch", cycle,
                   line, rsp_name(line_events[line][k].opc), line_events[line][k].port, line_events[line][k].at);
      end
  end
endfunction

// With +LOSS_FLOW=1 a loss waits until the lost socket is in the middle of a transaction of a chosen
// kind, with that kind made more frequent on its port while it waits. The wait gives up after 3,000
// cycles and the loss goes ahead.
bit loss_flow_en;

function automatic string loss_flow_name(int kind);
  case (kind)
    0: return "a cache read";
    1: return "a pulled write-back";
    2: return "an atomic";
    3: return "a flush";
    4: return "a non-coherent write";
    default: return "an owed probe answer";
  endcase
endfunction

function automatic bit loss_flow_open(int p, int kind);
  int keys[$];
  if (kind == 5) return probe_out_at[p].size() > 0;
  outst_keys(p, keys);
  foreach (keys[k]) begin
    if (!outst[p][keys[k]].sent) continue;
    case (kind)
      0: if (cache_read(outst[p][keys[k]].req.opc)) return 1;
      1: if (outst[p][keys[k]].req.opc == REQ_WRITEBACK && outst[p][keys[k]].pulled) return 1;
      2: if (outst[p][keys[k]].req.opc == REQ_ATOMIC) return 1;
      3: if (outst[p][keys[k]].req.opc == REQ_FLUSH) return 1;
      4: if (outst[p][keys[k]].req.opc == REQ_NC_WRITE) return 1;
      default: ;
    endcase
  end
  return 0;
endfunction

task automatic loss_flow_wait(int p, int kind, ref string where);
  sock_cfg_t saved;
  longint start;
  bit found;
  saved = sock_cfg[p];
  case (kind)
    1: sock_cfg[p].w_evict = 40;
    2: sock_cfg[p].w_atomic = 40;
    3: sock_cfg[p].w_flush = 30;
    4: sock_cfg[p].w_nc_write = 40;
    default: ;
  endcase
  start = cycle;
  found = loss_flow_open(p, kind);
  while (!found && cycle - start < 3000) begin
    @(posedge clk);
    found = loss_flow_open(p, kind);
  end
  sock_cfg[p].w_evict = saved.w_evict;
  sock_cfg[p].w_atomic = saved.w_atomic;
  sock_cfg[p].w_flush = saved.w_flush;
  sock_cfg[p].w_nc_write = saved.w_nc_write;
  loss_tally($sformatf("losses aimed at %s: %s", loss_flow_name(kind), found ? "met" : "not met"));
  where = $sformatf("%s, %s %s", where, found ? "in the middle of" : "waited in vain for", loss_flow_name(kind));
  $display("%0d %s", cycle, where);
endtask

// link_up of a random socket falls under traffic, alone or in the middle of a flow
task automatic stress_link_loss(int p);
  lineaddr_t owned[$];
  bit given[longint];
  logic [1:0] now;
  string flow;
  string where;
  bit accepted;
  bit directed;
  bit fatal;
  int other;
  int pick;
  longint at;
  logic [15:0] ways;
  if (!stress_sockets[port_socket[p]] || enabled_count() <= 3) return;

  // a flow for the loss to meet, where the state allows one
  other = -1;
  for (int i = 0; i < NUM_PORTS; i++) begin
    int q;
    q = (p + 1 + i) % NUM_PORTS;
    if (q != p && stress_sockets[port_socket[q]] && other < 0 && $urandom % 3 == 0) other = q;
  end
  pick = urange(0, 5);
  if (pick == 1 && !(stress_mode == MODE_DIRECTED && $countones(stress_ways) > 1)) pick = 0;
  if (pick == 2 && !(stress_mode == MODE_BROADCAST && stress_ways != 0)) pick = 0;
  if (pick == 3 && (other < 0 || enabled_count() <= 4)) pick = 0;
  flow = pick == 1 ? "way sweep" : pick == 2 ? "warm-up" : pick == 3 ? "removal of another socket" :
      pick == 4 ? "its own removal" : pick == 5 ? "epoch switch" : "traffic";
  where = $sformatf("link down of port %0d in mode %0d during %s", p, stress_mode, flow);
  $display("%0d %s", cycle, where);
  directed = stress_mode == MODE_DIRECTED;

  case (pick)
    1: begin
      ways = stress_ways & ~16'($urandom);
      if (ways == 0) ways = stress_ways & -stress_ways;
      stress_issue(CMD_SET_WAYS, ways, accepted);
      if (accepted) stress_ways = ways;
    end
    2: begin
      sock_cfg[p].flush_hold = 1;
      mode_uncertain = 1;
      mode_epoch++;
      stress_issue(CMD_DIRECTED, 16'd0, accepted);
      if (accepted) wait (sock_flushing[p] || !reconfig_busy);
      directed = 0;
    end
    3: begin
      sock_cfg[other].random_en = 0;
      sock_cfg[other].flush_hold = $urandom % 2;
      socket_remove_begin(other);
      stress_issue(CMD_REMOVE_SOCKET, 16'(port_socket[other]), accepted);
      if (!accepted) socket_leaving[other] = 0;
    end
    4: begin
      sock_cfg[p].random_en = 0;
      sock_cfg[p].flush_hold = 1;
      socket_remove_begin(p);
      stress_issue(CMD_REMOVE_SOCKET, 16'(port_socket[p]), accepted);
      if (accepted) wait (sock_flushing[p] || !reconfig_busy);
      else socket_leaving[p] = 0;
    end
    5: begin
      stress_epoch_switch();
      accepted = 1;
    end
    default: accepted = 1;
  endcase
  if (!accepted) tb_error($sformatf("%s: the flow was refused", where));
  if (loss_flow_en && pick != 5) loss_flow_wait(p, urange(0, 5), where);
  else wait_cycles(pick == 5 ? urange(0, 4) : urange(1, 300));

  // the loss
  errors_begin();
  fatal = !directed;
  at = cycle;
  given_writebacks(p, given);
  lose_link(p, directed, owned);
  loss_owned(p, owned, given, at);
  sock_cfg[p].flush_hold = 0;
  wait_cycles(20);
  expect_loss_log(ERR_LINK_DOWN, p, fatal, at, where);
  loss_tally($sformatf("link down during %s", flow));
  if (fatal && sync_flood_en) begin
    if (pick == 3) sock_cfg[other].flush_hold = 0;
    stress_flood_reset(where);
    return;
  end
  if (pick == 3) begin
    wait_cycles(urange(0, 500));
    sock_cfg[other].flush_hold = 0;
    stress_sockets[port_socket[other]] = 0;
  end
  stress_after_loss(p, directed, owned, where);

  // the flow's own outcome
  case (pick)
    2: begin
      read_mode(now);
      if (now != MODE_BROADCAST) tb_error($sformatf("%s: mode %0d, expected broadcast", where, now));
      stress_mode = MODE_BROADCAST;
      ref_mode = MODE_BROADCAST;
      mode_uncertain = 0;
    end
    3: socket_removed(other);
    default: ;
  endcase
  flow_expected = -1;
  stress_expect_state(where);
endtask

// a socket holds back one kind of answer, or its link stops returning credits, until the home's wait
// on it times out; only the limit under test is on, and the other sockets answer quickly
task automatic stress_timeout(int p);
  lineaddr_t owned[$];
  bit given[longint];
  string kind;
  string where;
  logic [1:0] now;
  bit accepted;
  bit directed;
  bit warmup;
  int prescale;
  int limit;
  int tick;
  int field;
  int span;
  int count;
  longint muted;
  longint start;
  longint fired;
  longint deadline;
  longint lost_from;
  logic [31:0] v;
  int saved_delay[NUM_PORTS];
  int saved_credit[NUM_PORTS];
  if (!stress_sockets[port_socket[p]] || enabled_count() <= 3) return;
  case (urange(0, 4))
    0: kind = "probe";
    1: kind = "pull";
    2: kind = "ack";
    3: kind = "credit";
    default: kind = "flush";
  endcase
  warmup = (kind == "flush" || loss_flow_en) && stress_mode == MODE_BROADCAST && stress_ways != 0 && $urandom % 2;
  directed = stress_mode == MODE_DIRECTED;
  where = $sformatf("%s timeout of port %0d in mode %0d%s", kind, p, stress_mode, warmup ? " during warm-up" :
                    kind == "flush" ? " during its removal" : "");
  $display("%0d %s", cycle, where);
  // the silent socket answers the rest at once, since the probe limit applies to it as well
  for (int q = 0; q < NUM_PORTS; q++) begin
    saved_delay[q] = sock_cfg[q].probe_delay_max;
    saved_credit[q] = link_cfg[q].credit_pct;
    sock_cfg[q].probe_delay_max = urange(0, 2);
    link_cfg[q].credit_pct = urange(80, 100);
    link_cfg[q].prb_depth = 8;
    link_cfg[q].rsp_depth = 8;
  end

  // the flush limit shares the probe field, counted in units of 256 ticks
  prescale = kind == "flush" ? 0 : urange(1, 2);
  limit = kind == "flush" ? urange(6, 8) : urange(3, 6);
  tick = 1 << (prescale + TB_TICK_BASE_LOG2);
  field = kind inside {"probe", "flush"} ? TB_TIMEOUT_PROBE_LSB : kind == "credit" ? TB_TIMEOUT_CREDIT_LSB :
      TB_TIMEOUT_PULL_LSB;
  span = (kind == "flush" ? 256 : 1) * limit * tick;
  apb.write_ok(TB_REG_TIMEOUT, 32'(prescale) << TB_TIMEOUT_PRESCALE_LSB | 32'(limit) << field);
  probe_answer_max = 0;
  for (int q = 0; q < NUM_PORTS; q++) answer_watch[q] = q != p;

  // a warm-up that waits on the socket's flush done, so that the timeout ends it
  if (warmup && kind != "flush") begin
    sock_cfg[p].flush_hold = 1;
    mode_uncertain = 1;
    mode_epoch++;
    stress_issue(CMD_DIRECTED, 16'd0, accepted);
    if (!accepted) tb_error($sformatf("%s: the warm-up was refused", where));
    directed = 0;
  end
  if (loss_flow_en && kind != "flush") loss_flow_wait(p, urange(0, 5), where);
  else wait_cycles(urange(50, 400));

  // the socket goes silent under traffic
  errors_begin();
  first_watch(p);
  muted = cycle;
  timeout_suspect[p] = 1;
  case (kind)
    "probe": sock_cfg[p].mute_probes = 1;
    "pull": sock_cfg[p].mute_pulls = 1;
    "ack": sock_cfg[p].mute_acks = 1;
    "credit": begin
      link_cfg[p].prb_depth = 0;
      link_cfg[p].rsp_depth = 0;
    end
    default: begin
      sock_cfg[p].flush_ignore = 1;
      if (warmup) begin
        mode_uncertain = 1;
        mode_epoch++;
        stress_issue(CMD_DIRECTED, 16'd0, accepted);
        directed = 0;
      end else begin
        sock_cfg[p].random_en = 0;
        socket_remove_begin(p);
        stress_issue(CMD_REMOVE_SOCKET, 16'(port_socket[p]), accepted);
      end
      if (!accepted) tb_error($sformatf("%s: the flow was refused", where));
      // the flow's command cleared the log
      ruser_beats = 0;
      ruser_first = -1;
      apb.write_ok(REG_ERR_CLEAR, 32'h1);
    end
  endcase

  // the timeout is counted within the limit of the wait's start
  deadline = muted + span + 20000;
  count = 0;
  while (count == 0 && cycle < deadline) begin
    read_class(ERR_PROBE_TIMEOUT, count);
    if (count == 0) wait_cycles(1);
  end
  fired = cycle;
  first_port = -1;
  apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] == ERR_PROBE_TIMEOUT && v[TB_ERR_PORT_LSB+:3] != 3'(p))
    tb_error($sformatf("%s: port %0d timed out, which answers", where, v[TB_ERR_PORT_LSB+:3]));

  // a probe wait starts no later than the oldest probe flit that the socket has not answered
  if (kind == "probe") foreach (probe_out_at[p][h]) if (first_probe < 0 || probe_out_at[p][h] < first_probe) first_probe = probe_out_at[p][h];
  start = kind == "probe" ? first_probe : kind == "pull" ? first_pull : kind == "ack" ? first_grant :
      kind == "credit" ? first_any : flush_probe_at[p];
  if (count == 0) begin
    tb_error($sformatf("%s: no timeout %0d cycles after the socket went silent", where, cycle - muted));
    return;
  end
  $display("%0d %s: fired %0d cycles after the socket went silent, %0d after the wait could start, limit %0d",
           cycle, where, fired - muted, start < 0 ? -1 : fired - start, span);
  if (start >= 0 && kind != "credit" && fired - start > span + (kind == "flush" ? 80 : 16))
    tb_error($sformatf("%s: fired %0d cycles after the wait began, limit %0d", where, fired - start, span));
  $display("%0d longest probe answer of the other sockets %0d cycles, probe limit %0d", cycle, probe_answer_max,
           kind inside {"probe", "flush"} ? limit * tick : 0);

  // The wait cannot have timed out before its last tick period began. It may have begun a little
  // before the socket went silent, with a grant or pull still on the link, so 64 cycles are allowed.
  timeout_from[p] = muted + span - (kind == "flush" ? 256 : 1) * tick - 64;
  irq_rise_other = ruser_first >= 0 && irq_rose_at >= 0 && ruser_first <= irq_rose_at;
  given_writebacks(p, given);
  loss_window(p, fired - 24);

  // The model dates the loss two cycles before irq_error rose. When the rise may have come from
  // another error, the loss is bounded below by the rise and by the wait's last tick period.
  lost_from = timeout_from[p];
  if (irq_rose_at - 2 > lost_from) lost_from = irq_rose_at - 2;
  give_up_socket_owned(p, directed, owned);
  if (!loss_blurred[p] && lost_at[p] < cycle) lost_from = lost_at[p];
  loss_owned(p, owned, given, lost_from);
  sock_cfg[p].mute_probes = 0;
  sock_cfg[p].mute_pulls = 0;
  sock_cfg[p].mute_acks = 0;
  sock_cfg[p].flush_ignore = 0;
  sock_cfg[p].flush_hold = 0;
  stress_restore_links();
  for (int q = 0; q < NUM_PORTS; q++) begin
    sock_cfg[q].probe_delay_max = saved_delay[q];
    link_cfg[q].credit_pct = saved_credit[q];
    answer_watch[q] = 0;
  end
  wait_cycles(20);
  expect_loss_log(ERR_PROBE_TIMEOUT, p, 1, fired, where);
  loss_tally($sformatf("%s timeout%s", kind, warmup ? " in warm-up" : ""));
  if (sync_flood_en) begin
    stress_flood_reset(where);
    return;
  end
  stress_after_loss(p, directed, owned, where);
  if (warmup) begin
    read_mode(now);
    if (now != MODE_BROADCAST) tb_error($sformatf("%s: mode %0d, expected broadcast", where, now));
    stress_mode = MODE_BROADCAST;
    ref_mode = MODE_BROADCAST;
    mode_uncertain = 0;
  end
  flow_expected = -1;
  stress_expect_state(where);
endtask

// a departing socket keeps sending reads, write-backs, atomics and posted writes up to its flush
// done, and non-coherent requests after it; its lines come from a pool of its own, so that lines it
// is still granted after the flush-cache probe meet no other socket
int depart_error_rsp;
int depart_normal_rsp;
bit depart_port[NUM_PORTS];

always @(posedge clk)
  for (int p = 0; p < NUM_PORTS; p++)
    if (depart_port[p] && rsp_out_valid[p]) begin
      rsp_msg_t m;
      m = unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]);
      if (m.opc inside {RSP_DATA, RSP_DONE, RSP_UPG_GRANT}) begin
        if (m.status == STS_ERROR) depart_error_rsp++;
        else depart_normal_rsp++;
      end
    end

task automatic stress_depart(int p);
  logic [7:0] socket;
  longint base;
  int lines;
  int late;
  int keys[$];
  bit accepted;
  bit broadcast;
  if (!stress_sockets[port_socket[p]] || enabled_count() <= 3) return;
  socket = 8'(port_socket[p]);
  base = sock_cfg[p].pool_base;
  lines = sock_cfg[p].pool_lines;
  private_knobs(p, 4096 + 64 * p, 24);
  sock_cfg[p].depart = 1;
  sock_cfg[p].random_en = 1;
  sock_cfg[p].issue_pct = urange(40, 80);
  depart_port[p] = 1;
  broadcast = stress_mode == MODE_BROADCAST;
  late = flush_late_grants[p];
  wait_cycles(urange(20, 200));
  socket_remove_begin(p);
  stress_issue(CMD_REMOVE_SOCKET, 16'(socket), accepted);
  if (accepted) begin
    stress_flow_end(CMD_REMOVE_SOCKET, 100000);
    if (broadcast && flush_late_grants[p] != late)
      tb_error($sformatf("port %0d was granted %0d lines after its flush-cache probe in broadcast mode", p,
                         flush_late_grants[p] - late));
    socket_removed(p);
    stress_sockets[socket] = 0;
    loss_tally(broadcast ? "removals with traffic in broadcast mode" : "removals with traffic in directed mode");

    // after the removal every request gets an error response
    sock_cfg[p].depart = 0;
    wait_cycles(urange(100, 400));
  end else socket_leaving[p] = 0;
  sock_cfg[p].random_en = 0;
  wait_quiet(1 << p);
  sock_cfg[p].depart = 0;
  depart_port[p] = 0;
  sock_cfg[p].pool_base = base;
  sock_cfg[p].pool_lines = lines;
  if (accepted) begin
    outst_keys(p, keys);
    if (keys.size() != 0) tb_error($sformatf("port %0d has %0d requests left after its removal", p, keys.size()));
  end else sock_cfg[p].random_en = 1;
  flow_expected = accepted ? 1 : -1;
  stress_expect_state("removal with traffic");
endtask

// a lost socket's link comes back, and it returns through CMD_ADD_SOCKET
task automatic stress_return(int p);
  if (link_down[p] || link_discard[p]) begin
    link_down[p] = 0;
    link_discard[p] = 0;
    wait_cycles(50);
  end
  idle_mask[p] = 1;
  probe_out_at[p].delete();
  stress_removed_traffic(p);
  stress_add(p);
endtask

task automatic t_stress_ras();
  int commands;
  int lines;
  int gap;
  int flood;
  int loss_flow;
  configure_map();
  if (!$value$plusargs("COMMANDS=%d", commands)) commands = 30;
  if (!$value$plusargs("LINES=%d", lines)) lines = 64;
  if (!$value$plusargs("GAP=%d", gap)) gap = 1500;
  if (!$value$plusargs("FLOOD=%d", flood)) flood = 0;
  sync_flood_en = flood != 0;
  if (!$value$plusargs("LOSS_FLOW=%d", loss_flow)) loss_flow = 0;
  loss_flow_en = loss_flow != 0;
  stress_knobs(lines);
  for (int p = 0; p < NUM_PORTS; p++) begin
    saved_prb_depth[p] = link_cfg[p].prb_depth;
    saved_rsp_depth[p] = link_cfg[p].rsp_depth;
  end
  chk.sweep_period = 8;
  stress_reset_state();
  stress_expect_state("start");
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT | 32'(sync_flood_en) << CTRL_SYNC_FLOOD_EN_BIT);
  wait_cycles(1000);

  for (int k = 0; k < commands; k++) begin
    int pick;
    int p;
    wait_cycles(urange(gap / 4, gap));
    pick = urange(0, 99);
    p = urange(0, NUM_PORTS - 1);
    if (pick < 10) stress_broadcast();
    else if (pick < 22) stress_directed();
    else if (pick < 30) stress_set_ways();
    else if (pick < 35) stress_epoch_switch();
    else if (pick < 50) begin
      if (!stress_sockets[port_socket[p]]) stress_return(p);
      else stress_link_loss(p);
    end else if (pick < 65) begin
      if (!stress_sockets[port_socket[p]]) stress_return(p);
      else stress_timeout(p);
    end else if (pick < 78) begin
      if (!stress_sockets[port_socket[p]]) stress_return(p);
      else stress_depart(p);
    end else if (pick < 90) begin
      for (int q = 0; q < NUM_PORTS; q++) if (!stress_sockets[port_socket[q]]) stress_return(q);
    end else if (pick < 95) stress_bad_command();
    else stress_shake();
  end

  for (int p = 0; p < NUM_PORTS; p++) if (!stress_sockets[port_socket[p]]) stress_return(p);
  wait_cycles(gap);
  stop_random();
  wait_idle(100000);
  stress_expect_state("end");
  drain_memory();
  owned_untouched_check();
  $display("losses, timeouts and removals:");
  foreach (loss_count[what]) $display("  %s: %0d", what, loss_count[what]);
  $display("%0d lines of lost owners seen poisoned, %0d replaced by a full-line write, %0d upgraded by a sharer",
           owned_poison_seen, owned_overwritten, owned_upgraded);
  $display("%0d reads of such lines answered by the owner before the loss", owned_answered_before);
  $display("%0d answers of such lines between a timeout and its report replayed", owned_replayed);
  $display("%0d answers to departing sockets served, %0d error responses", depart_normal_rsp, depart_error_rsp);
  $display("%0d flows completed, %0d commands refused while a flow ran", stress_flows, stress_busy_refused);
endtask

// A socket is lost while its non-coherent write and atomic wait for its own probe answers, for their
// pulled data, or for the owners' dirty answers, which arrive after the loss. The write and the
// atomic are not performed, and the dirty data they collect is written to memory.
task automatic t_lost_writer_dirty();
  localparam int P = 7;
  string kind;
  string mode;
  string wait_on;
  lineaddr_t x;
  lineaddr_t y;
  lineaddr_t owned[$];
  longint issued;
  int pulls;
  int count;
  int posted;
  int full;
  bit directed;
  if (!$value$plusargs("KIND=%s", kind)) kind = "link";
  if (!$value$plusargs("POSTED=%d", posted)) posted = 0;
  if (!$value$plusargs("FULL=%d", full)) full = 0;
  if (!$value$plusargs("WAIT=%s", wait_on)) wait_on = "pull";
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  configure_map();
  directed = mode == "directed";
  if (directed) enter_directed();
  x = L(1200);
  y = L(1201);
  step_store(6, x, 8100);
  step_store(5, y, 8101);

  // in directed mode the socket must be listed to be probed on its own requests
  if (wait_on == "probe") begin
    step(P, OP_LOAD, x);
    step(P, OP_LOAD, y);
  end
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  if (kind == "timeout")
    apb.write_ok(TB_REG_TIMEOUT, 32'h4 << (wait_on == "probe" ? TB_TIMEOUT_PROBE_LSB : TB_TIMEOUT_PULL_LSB));

  // the socket holds back its pulled data, and its probe answers as well when they are waited for;
  // or the owners hold back their answers until the socket is lost
  sock_cfg[P].mute_probes = wait_on == "probe";
  sock_cfg[P].mute_pulls = 1;
  link_cfg[6].rsp_hold = wait_on == "owner";
  link_cfg[5].rsp_hold = wait_on == "owner";
  issued = cycle;
  do_nc_write(P, x, pattern(8200), 64'h00ff_00ff_00ff_00ff, posted != 0, full != 0);
  do_atomic(P, addr_of(y) + 8, AOP_ADD, 1, 64'd7);
  pulls = 0;
  while ((wait_on == "pull" ? pulls < 2 : holds(6, x) || holds(5, y)) && cycle - issued < 3000) begin
    @(posedge clk);
    if (rsp_out_valid[P] && unpack_rsp(rsp_out_hdr[P*RSP_HDR_W+:RSP_HDR_W]).opc == RSP_PULL) pulls++;
  end
  wait_cycles(20);
  if (wait_on == "owner" && kind == "timeout") tb_error("the owners' answers are held only for a link loss");
  if (holds(6, x) || holds(5, y)) tb_error("the dirty lines were not taken by the probes");
  $display("%0d %0d pulls reached port %0d before the loss", cycle, pulls, P);
  if (wait_on == "pull" && pulls < 2) tb_error($sformatf("%0d pulls reached port %0d", pulls, P));

  if (kind == "timeout") begin
    count = 0;
    while (count == 0 && cycle - issued < 5000) read_class(ERR_PROBE_TIMEOUT, count);
    if (count == 0) tb_error("no timeout");
    give_up_socket(P, directed);
    expect_error_log(ERR_PROBE_TIMEOUT, 1, "timeout");
  end else begin
    lose_link(P, directed, owned);
    wait_cycles(20);
    expect_error_log(ERR_LINK_DOWN, !directed, "link down with answers owed");
    link_cfg[6].rsp_hold = 0;
    link_cfg[5].rsp_hold = 0;
  end
  sock_cfg[P].mute_pulls = 0;
  sock_cfg[P].mute_probes = 0;
  expect_socket_en(8'h7f, "socket lost with answers owed");
  wait_ports(8'h7f);
  drain_memory();

  // the dirty values of sockets 6 and 5 are the lines' values
  step(1, OP_NC_READ, x);
  step(2, OP_NC_READ, y);
  if (mem_poison.exists(sys_to_local(x)) || mem_poison.exists(sys_to_local(y)))
    tb_error("a line whose dirty data was collected was written poisoned");
  apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
  link_down[P] = 0;
  link_discard[P] = 0;
  idle_mask = '1;
endtask

// The same meeting with the loss at every offset: socket 7 holds back a completion acknowledgment, so
// that its wait times out, and issues its non-coherent write to a line that socket 6 holds dirty at a
// later cycle each round.
// cycle in which irq_error last rose, and in which a port last sent pulled data
longint irq_rose = -1;
longint wr_data_at[NUM_PORTS];
bit irq_last;

always @(posedge clk) begin
  if (irq_error && !irq_last) irq_rose = cycle;
  irq_last = irq_error;
  for (int p = 0; p < NUM_PORTS; p++)
    if (rsp_in_valid[p] && unpack_rsp(rsp_in_hdr[p*RSP_HDR_W+:RSP_HDR_W]).opc == RSP_WR_DATA) wr_data_at[p] = cycle;
end

task automatic t_lost_writer_offsets();
  localparam int P = 7;
  int rounds;
  int count;
  int posted;
  longint granted;
  lineaddr_t x;
  logic [31:0] v;
  bit ok;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
  if (!$value$plusargs("POSTED=%d", posted)) posted = 0;
  configure_map();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  for (int i = 0; i < rounds; i++) begin
    x = L(1300 + i);
    step_store(6, x, 8300 + i);
    apb.write_ok(REG_ERR_CLEAR, 32'h1);
    apb.write_ok(TB_REG_TIMEOUT, 32'h4 << TB_TIMEOUT_PULL_LSB);

    // the acknowledgment wait starts with the grant and lasts 49 to 64 cycles
    sock_cfg[P].mute_acks = 1;
    wr_data_at[P] = -1;
    first_watch(P);
    do_op(P, OP_NC_READ, L(1400 + i));
    while (first_grant < 0) @(posedge clk);
    first_port = -1;
    wait_cycles(2 * i % 70);
    do_nc_write(P, x, pattern(8400 + i), 64'h0f0f_0f0f_0f0f_0f0f, posted != 0, 0);
    count = 0;
    while (count == 0 && cycle - first_grant < 2000) read_class(ERR_PROBE_TIMEOUT, count);
    if (count == 0) tb_error($sformatf("round %0d: no acknowledgment timeout", i));
    $display("%0d round %0d: timeout logged at %0d, pulled data sent at %0d", cycle, i, irq_rose, wr_data_at[P]);
    loss_window(P, irq_rose - 1);
    give_up_socket(P, 0);
    sock_cfg[P].mute_acks = 0;
    apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
    expect_socket_en(8'h7f, $sformatf("round %0d", i));
    apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
    wait_ports(8'h7f);

    // the line holds socket 6's value, or socket 7's write over it if its data was taken
    step(1, OP_NC_READ, x);
    link_discard[P] = 0;
    idle_mask = '1;
    wait_cycles(20);
    add_socket_back(P);
  end
endtask

// In directed mode socket 7 owns two lines and holds back its probe answers. Another socket's
// full-line write, or with +KIND=upgrade a sharer's upgrade, of one of them goes out between the
// timeout and the test's report of it. The watch must take it for the end of that line's poison, and
// still expect the first read of the other line poisoned.
task automatic t_lost_owner_rewritten();
  localparam int P = 7;
  string kind;
  lineaddr_t x;
  lineaddr_t y;
  lineaddr_t owned[$];
  bit given[longint];
  link_cfg_t saved_link;
  longint issued;
  longint granted;
  int count;
  int writer;
  if (!$value$plusargs("KIND=%s", kind)) kind = "write";
  configure_map();
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  enter_directed();
  x = L(1500);
  y = L(1501);
  step_store(P, x, 8500);
  step_store(P, y, 8501);

  // a sharer of the line leaves socket 7 its owner in O
  writer = kind == "upgrade" ? 3 : 4;
  if (kind == "upgrade") step(writer, OP_LOAD, x);
  if (cache_state(P, x) != (kind == "upgrade" ? CST_O : CST_M))
    tb_error($sformatf("socket %0d holds line %h in state %0d", P, x, cache_state(P, x)));

  // The socket goes silent, and the write or upgrade waits on its probe until the timeout. The
  // writer's link is slowed, so that its data or store comes after the report, which is when the
  // model learns of the loss.
  errors_begin();
  apb.write_ok(TB_REG_TIMEOUT, 32'h4 << TB_TIMEOUT_PROBE_LSB);
  saved_link = link_cfg[writer];
  link_cfg[writer].lat_min = 40;
  link_cfg[writer].lat_max = 40;
  sock_cfg[P].mute_probes = 1;
  timeout_suspect[P] = 1;
  first_watch(writer);
  issued = cycle;
  if (kind == "upgrade") do_store(writer, x, pattern(8502));
  else do_nc_write(writer, x, pattern(8502), '1, 0, 1);

  // the report waits for the grant, so that the grant falls between the loss and the report
  count = 0;
  while (count == 0 && cycle - issued < 5000) read_class(ERR_PROBE_TIMEOUT, count);
  granted = -1;
  while (granted < 0 && cycle - issued < 5000) begin
    @(posedge clk);
    granted = kind == "upgrade" ? first_grant : first_pull;
  end
  first_port = -1;
  if (granted < 0 || count == 0) tb_error($sformatf("%s: grant at %0d, %0d timeouts", kind, granted, count));
  $display("%0d %s of line %h granted at %0d, irq_error rose at %0d", cycle, kind, x, granted, irq_rose_at);
  give_up_socket_owned(P, 1, owned);
  if (loss_blurred[P] || lost_at[P] > granted)
    tb_error($sformatf("%s: loss dated %0d, after the grant at %0d", kind, lost_at[P], granted));
  loss_owned(P, owned, given, lost_at[P]);
  if (owned_watch.exists(longint'(x))) tb_error($sformatf("%s: the grant did not end the watch of line %h", kind, x));
  if (!owned_watch.exists(longint'(y))) tb_error($sformatf("%s: line %h of the lost owner is not watched", kind, y));
  sock_cfg[P].mute_probes = 0;
  link_cfg[writer] = saved_link;
  apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
  expect_error_log(ERR_PROBE_TIMEOUT, 1, "probe timeout");
  expect_socket_en(8'h7f, "probe timeout");
  wait_ports(8'h7f);

  // the rewritten line reads back good, the other poisoned
  step(1, OP_RD_EXCL, x);
  step(1, OP_NC_READ, y);
  if (owned_watch.exists(longint'(y)) || owned_poison_seen != 1)
    tb_error($sformatf("%s: %0d poisoned reads of the lost owner's lines seen, expected 1", kind, owned_poison_seen));
  link_discard[P] = 0;
  idle_mask = '1;
endtask

task automatic run_stress_test(string name, output bit found);
  found = 1;
  if (!$value$plusargs("ORDER_CHECKS=%d", order_checks)) order_checks = 1;
  case (name)
    "stress": t_stress();
    "removal_grant_during_flush": t_removal_grant_during_flush();
    "flush_done_timeout": t_flush_done_timeout();
    "stress_ras": t_stress_ras();
    "lost_writer_dirty": t_lost_writer_dirty();
    "lost_writer_offsets": t_lost_writer_offsets();
    "lost_owner_rewritten": t_lost_owner_rewritten();
    default: found = 0;
  endcase
endtask
