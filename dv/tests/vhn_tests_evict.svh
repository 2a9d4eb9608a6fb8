// tick of 2,048 cycles, probe limit 15, pull and credit limits 2
localparam logic [31:0] EVICT_TIMEOUT = 32'h0002_2F07;
localparam int EVICT_TICK = 2048;
localparam int EVICT_PERIOD = (15 + 2 * 2 + 2 * 2) * EVICT_TICK;
localparam int EVICT_SHORTEST_WAIT = 14 * EVICT_TICK + 1;
localparam int EVICT_LONGEST_WAIT = 15 * EVICT_TICK;

typedef struct {
  longint at;
  int port;
  logic [2:0] opc;
  logic [HTAG_W-1:0] htag;
  lineaddr_t line;
} evict_probe_t;

typedef struct {
  longint at;
  logic [3:0] opc;
  logic [3:0] req_opc;
  lineaddr_t line;
  logic [HTAG_W-1:0] htag;
  logic [1:0] status;
  logic [2:0] state;
} evict_rsp_t;

// flits seen at the ports while a test watches
evict_probe_t evict_probes[$];
evict_rsp_t evict_rsps[NUM_PORTS][$];
bit evict_watching;
longint evict_timed_out[NUM_PORTS];
int evict_timeouts;

function automatic void evict_reset_watch();
  evict_probes.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    evict_rsps[p].delete();
    evict_timed_out[p] = -1;
  end
  evict_timeouts = 0;
endfunction

// a muted socket becomes a timeout suspect once a probe has been sent to it
task automatic evict_watch();
  prb_msg_t probe;
  rsp_msg_t response;
  evict_rsp_t r;
  while (evict_watching) begin
    @(posedge clk);
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (prb_out_valid[q]) begin
        probe = unpack_prb(prb_out_flit[q*PRB_W+:PRB_W]);
        evict_probes.push_back('{cycle, q, probe.opc, probe.htag, probe.line});
        if (sock_cfg[q].mute_probes && !link_discard[q] && !link_down[q] && socket_enabled[q])
          timeout_suspect[q] = 1;
      end
      if (rsp_out_valid[q]) begin
        response = unpack_rsp(rsp_out_hdr[q*RSP_HDR_W+:RSP_HDR_W]);
        r = '{default: '0};
        r.at = cycle;
        r.opc = response.opc;
        r.htag = response.htag;
        r.status = response.status;
        r.state = response.state;
        if (outst[q].exists(int'(response.rtag))) begin
          r.req_opc = outst[q][int'(response.rtag)].req.opc;
          r.line = outst[q][int'(response.rtag)].line;
        end else r.req_opc = 4'hf;
        evict_rsps[q].push_back(r);
      end
    end
  end
endtask

// first response of a kind to port p for a request of a line, or -1
function automatic int evict_find(int p, logic [3:0] opc, logic [3:0] req_opc, lineaddr_t line);
  foreach (evict_rsps[p][i])
    if (evict_rsps[p][i].opc == opc && evict_rsps[p][i].req_opc == req_opc && evict_rsps[p][i].line == line)
      return i;
  return -1;
endfunction

function automatic longint evict_data_at(int p, lineaddr_t line);
  foreach (evict_rsps[p][i])
    if (evict_rsps[p][i].opc == RSP_DATA && evict_rsps[p][i].line == line) return evict_rsps[p][i].at;
  return -1;
endfunction

// port p's next n request flits, and the cycle of the REQ credit that shows the last one picked
task automatic evict_picked(int p, int n, output longint picked);
  int flits;
  int credits;
  longint start;
  flits = 0;
  credits = 0;
  picked = -1;
  start = cycle;
  while ((flits < n || credits < n) && cycle - start < 2000) begin
    @(posedge clk);
    if (req_in_valid[p]) flits++;
    if (flits > 0 && req_in_credit[p]) begin
      credits++;
      picked = cycle;
    end
  end
  if (credits < n) tb_error($sformatf("port %0d: %0d of %0d requests picked within 2000 cycles", p, credits, n));
endtask

task automatic evict_setup();
  logic [31:0] v;
  configure_map();
  enter_directed();
  expect_command(CMD_SET_WAYS, 16'h0001);
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'h0001) tb_error($sformatf("WAY_EN %h, expected 0001", v));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.write_ok(REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT);
  apb.write_ok(TB_REG_TIMEOUT, EVICT_TIMEOUT);
  all_unlimited();
  evict_reset_watch();
endtask

// Take each probe timeout as it is logged into an empty log, give the socket up and clear the log,
// until the ports of waiters are idle. A timeout must come within a period of the last one, because
// only one muted socket is waited on at a time.
task automatic evict_serve(logic [NUM_PORTS-1:0] waiters, int most);
  logic [31:0] v;
  longint start;
  int socket;
  int port;
  int count;
  forever begin
    start = cycle;
    while (!irq_error && !all_idle(waiters) && cycle - start < EVICT_PERIOD + 4096) @(posedge clk);
    if (!irq_error && all_idle(waiters)) break;
    if (!irq_error) begin
      tb_error($sformatf("no timeout within %0d cycles and ports %b still busy", cycle - start, waiters));
      break;
    end
    apb.read_ok(REG_ERR_ADDR_LO, v);
    socket = int'(v[2:0]);
    port = -1;
    for (int p = 0; p < NUM_PORTS; p++) if (port_socket[p] == socket) port = p;
    $display("%0d probe timeout of socket %0d logged", cycle, socket);
    if (port < 0 || !sock_cfg[port].mute_probes || evict_timed_out[port] >= 0) begin
      tb_error($sformatf("timeout of socket %0d, which answers its probes or was lost already", socket));
      break;
    end
    evict_timed_out[port] = cycle;
    evict_timeouts++;
    expect_log(2'b11, ERR_PROBE_TIMEOUT, socket, port, $sformatf("timeout of socket %0d", socket));
    read_class(ERR_PROBE_TIMEOUT, count);
    apb.read_ok(REG_ERR_COUNT, v);
    if (count < 1 || v[15:0] != 16'(count))
      tb_error($sformatf("timeout of socket %0d: %0d timeouts among %0d errors counted", socket, count, v[15:0]));
    give_up_socket(port, 1);
    apb.write_ok(REG_ERR_CLEAR, 32'h1);
    for (int i = 0; i < 8 && irq_error; i++) @(posedge clk);
    if (irq_error) tb_error($sformatf("irq_error still high after the clear of socket %0d's timeout", socket));
    if (evict_timeouts > most) begin
      tb_error($sformatf("%0d probe timeouts, expected at most %0d", evict_timeouts, most));
      break;
    end
  end
endtask

// the lost sockets leave SOCKET_EN once every transaction has completed
task automatic evict_finish(logic [7:0] remaining, lineaddr_t poisoned[$]);
  bit ok;
  apb.poll(REG_SOCKET_EN, 32'hff, {24'd0, remaining}, 40000, ok);
  if (!ok) tb_error($sformatf("lost sockets not removed, SOCKET_EN still differs from %h", remaining));
  wait_busy_clear("removal of the lost sockets");
  apb.write_ok(TB_REG_TIMEOUT, TB_TIMEOUT_RESET);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].mute_probes = 0;
    link_discard[p] = 0;
  end
  drain_memory();
  foreach (poisoned[i]) expect_memory_poison(poisoned[i], 1, "eviction after the loss of the owner");
endtask

task automatic evict_expect_status(int p, lineaddr_t line, logic [1:0] status, string what);
  if (!read_status[p].exists(longint'(line))) tb_error($sformatf("%s: port %0d got no data", what, p));
  else if (read_status[p][longint'(line)] != status)
    tb_error($sformatf("%s: port %0d got status %0d, expected %0d", what, p, read_status[p][longint'(line)], status));
endtask

task automatic evict_expect_counts(longint checked, longint poisoned, longint checked_before, longint poisoned_before,
                                   longint free_before);
  longint poison_seen;
  poison_seen = stat_status_poison - poisoned_before + stat_status_free - free_before;
  $display("reference model: %0d reads compared, %0d expected poisoned, %0d with either status",
           stat_reads_checked - checked_before, stat_status_poison - poisoned_before, stat_status_free - free_before);
  if (stat_reads_checked - checked_before != checked)
    tb_error($sformatf("%0d reads compared by the reference model, expected %0d", stat_reads_checked - checked_before,
                       checked));
  if (poison_seen != poisoned)
    tb_error($sformatf("%0d reads predicted poisoned by the reference model, expected %0d", poison_seen, poisoned));
endtask

// Every eviction entry is taken by a miss whose victim waits behind four RD_EXCLs, each behind a muted
// owner, and then on a fifth muted owner. A fifth miss waits for eviction room until the five
// timeouts have passed, longer than a period, and a read of its line is chained behind it.
task automatic t_evict_room();
  localparam int LINES = 4;
  lineaddr_t victims[LINES];
  lineaddr_t misses[LINES];
  lineaddr_t spare_victim;
  lineaddr_t spare_line;
  lineaddr_t poisoned[$];
  longint picked[NUM_PORTS];
  longint checked_before;
  longint poisoned_before;
  longint free_before;
  longint wait_cycles_seen;
  longint spare_probe_at;
  int at;
  evict_setup();

  // the last RD_EXCLs and the misses wait behind five probe timeouts, which the specification allows
  chk.age_limit = 200000;

  for (int i = 0; i < LINES; i++) begin
    victims[i] = set_line(400 + i, 0);
    misses[i] = set_line(400 + i, 1);
    step(1, OP_RD_EXCL, victims[i]);
    poisoned.push_back(victims[i]);
  end
  spare_victim = set_line(404, 0);
  spare_line = set_line(404, 1);
  step(6, OP_RD_EXCL, spare_victim);
  for (int p = 1; p <= 5; p++) sock_cfg[p].mute_probes = 1;
  for (int p = 0; p < NUM_PORTS; p++) foreach (misses[i]) read_status[p].delete(longint'(misses[i]));
  checked_before = stat_reads_checked;
  poisoned_before = stat_status_poison;
  free_before = stat_status_free;

  evict_watching = 1;
  fork
    evict_watch();
    begin
      for (int p = 2; p <= 5; p++) begin
        foreach (victims[i]) do_op(p, OP_RD_EXCL, victims[i]);
        evict_picked(p, LINES, picked[p]);
      end
      foreach (misses[i]) do_op(0, OP_RD_SHARED, misses[i]);
      evict_picked(0, LINES, picked[0]);
      do_op(7, OP_RD_SHARED, spare_line);
      evict_picked(7, 1, picked[7]);
      do_op(6, OP_RD_SHARED, spare_line);
      evict_picked(6, 1, picked[6]);
      evict_serve(8'hfd, 5);
      evict_watching = 0;
    end
  join

  // one timeout per muted socket, in chain order
  if (evict_timeouts != 5) tb_error($sformatf("%0d probe timeouts, expected 5", evict_timeouts));
  for (int p = 2; p <= 5; p++)
    if (evict_timed_out[p] >= 0 && evict_timed_out[p-1] >= 0 && evict_timed_out[p] - evict_timed_out[p-1] < EVICT_SHORTEST_WAIT - 64)
      tb_error($sformatf("socket %0d timed out %0d cycles after socket %0d", p, evict_timed_out[p] - evict_timed_out[p-1], p - 1));

  // the misses are answered at once, and every RD_EXCL is poisoned by the loss of the owner before it
  foreach (misses[i]) begin
    at = evict_find(0, RSP_DATA, REQ_RD_SHARED, misses[i]);
    if (at < 0 || evict_rsps[0][at].at - picked[0] > EVICT_TICK)
      tb_error($sformatf("miss %0d not answered within a tick of its pick", i));
    evict_expect_status(0, misses[i], STS_OK, $sformatf("miss %0d", i));
  end
  for (int p = 2; p <= 5; p++)
    foreach (victims[i]) evict_expect_status(p, victims[i], STS_POISON, $sformatf("RD_EXCL of victim %0d", i));

  // the fifth miss waits for room, and its victim is probed only once an eviction entry is free
  spare_probe_at = -1;
  foreach (evict_probes[i])
    if (evict_probes[i].line == spare_victim && spare_probe_at < 0) spare_probe_at = evict_probes[i].at;
  wait_cycles_seen = evict_data_at(7, spare_line) - picked[7];
  $display("fifth miss answered %0d cycles after its pick, its victim probed at %0d, socket 5 timed out at %0d",
           wait_cycles_seen, spare_probe_at, evict_timed_out[5]);
  if (evict_data_at(7, spare_line) < 0) tb_error("the fifth miss was never answered");
  else if (wait_cycles_seen <= EVICT_PERIOD)
    tb_error($sformatf("the fifth miss was answered %0d cycles after its pick, so it did not wait for room", wait_cycles_seen));
  if (spare_probe_at < 0) tb_error("the victim of the fifth miss was never probed");
  evict_expect_status(7, spare_line, STS_OK, "fifth miss");
  evict_expect_status(6, spare_line, STS_OK, "read chained behind the fifth miss");
  if (evict_data_at(6, spare_line) <= evict_data_at(7, spare_line))
    tb_error("the chained read was answered before the fifth miss");

  evict_expect_counts(LINES + 2, 4 * LINES, checked_before, poisoned_before, free_before);
  evict_finish(8'hc1, poisoned);
  step(7, OP_NC_READ, victims[0]);
  evict_expect_status(7, victims[0], STS_POISON, "NC_READ of an evicted victim");
  step(0, OP_NC_READ, spare_victim);
  evict_expect_status(0, spare_victim, STS_OK, "NC_READ of the fifth victim");
endtask

// Port 7 takes every eviction entry with misses whose victims wait on muted socket 1. Port 0's miss
// on N then waits for eviction room while ports 4 and 5 send RD_EXCL of V, so that its eviction of V
// is allocated after them. Ports 2 and 3 wait on V before the miss, sockets 1 to 5 answer no probe,
// and port 6 reads N behind the miss.
task automatic t_evict_younger();
  localparam int LINES = 4;
  lineaddr_t victim;
  lineaddr_t line;
  lineaddr_t room_victims[LINES];
  lineaddr_t room_misses[LINES];
  lineaddr_t poisoned[$];
  longint picked[NUM_PORTS];
  longint checked_before;
  longint poisoned_before;
  longint free_before;
  longint eviction_probe_at;
  int eviction_socket;
  int ahead;
  int younger_ahead;
  bit request_htag;
  logic [7:0] remaining;
  evict_setup();

  // the RD_EXCLs and both reads of N can wait behind five probe timeouts, which the specification allows
  chk.age_limit = 200000;

  victim = set_line(420, 0);
  line = set_line(420, 1);
  step(1, OP_RD_EXCL, victim);
  for (int i = 0; i < LINES; i++) begin
    room_victims[i] = set_line(430 + i, 0);
    room_misses[i] = set_line(430 + i, 1);
    step(1, OP_RD_EXCL, room_victims[i]);
    poisoned.push_back(room_victims[i]);
  end
  for (int p = 1; p <= 5; p++) sock_cfg[p].mute_probes = 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_status[p].delete(longint'(victim));
    read_status[p].delete(longint'(line));
    foreach (room_misses[i]) read_status[p].delete(longint'(room_misses[i]));
    picked[p] = -1;
  end
  checked_before = stat_reads_checked;
  poisoned_before = stat_status_poison;
  free_before = stat_status_free;

  evict_watching = 1;
  fork
    evict_watch();
    begin
      for (int p = 2; p <= 3; p++) begin
        do_op(p, OP_RD_EXCL, victim);
        evict_picked(p, 1, picked[p]);
      end

      // eviction pool full
      foreach (room_misses[i]) do_op(7, OP_RD_SHARED, room_misses[i]);
      evict_picked(7, LINES, picked[7]);

      // miss waits for room, RD_EXCLs of V go ahead of its eviction
      do_op(0, OP_RD_SHARED, line);
      evict_picked(0, 1, picked[0]);
      for (int p = 4; p <= 5; p++) begin
        do_op(p, OP_RD_EXCL, victim);
        evict_picked(p, 1, picked[p]);
      end
      $display("picks: miss at %0d, RD_EXCL of port 4 at %0d, of port 5 at %0d", picked[0], picked[4], picked[5]);
      do_op(6, OP_RD_SHARED, line);
      evict_picked(6, 1, picked[6]);
      evict_serve(8'hfd, 5);
      evict_watching = 0;
    end
  join

  // the eviction's probe is the probe of V whose htag no RD_EXCL was answered with
  eviction_probe_at = -1;
  eviction_socket = -1;
  ahead = 0;
  younger_ahead = 0;
  foreach (evict_probes[i]) begin
    if (evict_probes[i].line != victim) continue;
    request_htag = 0;
    for (int p = 2; p <= 5; p++) begin
      int at;
      at = evict_find(p, RSP_DATA, REQ_RD_EXCL, victim);
      if (at >= 0 && evict_rsps[p][at].htag == evict_probes[i].htag) begin
        request_htag = 1;
        if (eviction_probe_at < 0) begin
          ahead++;
          if (picked[p] > picked[0]) younger_ahead++;
        end
      end
    end
    if (!request_htag && eviction_probe_at < 0) begin
      eviction_probe_at = evict_probes[i].at;
      eviction_socket = evict_probes[i].port;
    end
  end
  $display("eviction of V probed socket %0d at %0d behind %0d RD_EXCLs, %0d of them allocated after the miss",
           eviction_socket, eviction_probe_at, ahead, younger_ahead);
  if (eviction_probe_at < 0) tb_error("no probe of the eviction of V");
  if (younger_ahead == 0)
    tb_error("no RD_EXCL allocated after the miss was served ahead of its eviction, so the case was not reached");

  // the miss is answered once socket 1 is given up and frees the pool, its chained read only after
  // the eviction's wait
  $display("miss on N answered at %0d, socket 1 timed out at %0d", evict_data_at(0, line), evict_timed_out[1]);
  if (evict_data_at(0, line) < 0 || evict_timed_out[1] < 0 || evict_data_at(0, line) < evict_timed_out[1] ||
      evict_data_at(0, line) - evict_timed_out[1] > EVICT_TICK)
    tb_error("the miss on N was not answered within a tick of the timeout that freed eviction room");
  foreach (room_misses[i]) evict_expect_status(7, room_misses[i], STS_OK, $sformatf("miss %0d filling the pool", i));
  evict_expect_status(0, line, STS_OK, "miss on N");
  evict_expect_status(6, line, STS_OK, "read of N behind the miss");
  if (eviction_socket >= 0 && evict_timed_out[eviction_socket] >= 0 &&
      evict_data_at(6, line) < evict_timed_out[eviction_socket] - EVICT_TICK)
    tb_error($sformatf("port 6's read of N answered at %0d, before the eviction's wait on socket %0d ended at %0d",
                       evict_data_at(6, line), eviction_socket, evict_timed_out[eviction_socket]));
  $display("port 6's read of N answered %0d cycles after its pick", evict_data_at(6, line) - picked[6]);
  for (int p = 2; p <= 5; p++) evict_expect_status(p, victim, STS_POISON, "RD_EXCL of V");

  evict_expect_counts(2 + LINES, 4, checked_before, poisoned_before, free_before);
  poisoned.push_back(victim);
  remaining = 8'hff;
  for (int p = 0; p < NUM_PORTS; p++) if (evict_timed_out[p] >= 0) remaining[p] = 1'b0;
  evict_finish(remaining, poisoned);
  step(7, OP_NC_READ, victim);
  step(7, OP_NC_READ, line);
endtask

// N's miss waits for its eviction behind three RD_EXCLs of V, each behind a muted owner, and the
// eviction waits on a fourth. Ports 5 to 7 read N behind the miss, and port 0 then sends a posted
// NC_WRITE of N, a FENCE and a posted NC_WRITE of W, so that chain and order waits pile up.
task automatic t_evict_pile();
  lineaddr_t victim;
  lineaddr_t line;
  lineaddr_t other;
  lineaddr_t poisoned[$];
  longint picked[NUM_PORTS];
  longint checked_before;
  longint poisoned_before;
  longint free_before;
  longint pulls_before;
  longint fences_before;
  longint pull_line_at;
  longint pull_other_at;
  longint fence_at;
  longint last_read_at;
  longint writes_picked;
  int at;
  evict_setup();

  // the reads, writes and fence behind the miss wait behind four probe timeouts, which the
  // specification allows
  chk.age_limit = 200000;

  victim = set_line(440, 0);
  line = set_line(440, 1);
  other = set_line(450, 0);
  step(1, OP_RD_EXCL, victim);
  for (int p = 1; p <= 4; p++) sock_cfg[p].mute_probes = 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_status[p].delete(longint'(victim));
    read_status[p].delete(longint'(line));
  end
  checked_before = stat_reads_checked;
  poisoned_before = stat_status_poison;
  free_before = stat_status_free;
  pulls_before = stat_order_pulls;
  fences_before = stat_order_done;

  evict_watching = 1;
  fork
    evict_watch();
    begin
      for (int p = 2; p <= 4; p++) begin
        do_op(p, OP_RD_EXCL, victim);
        evict_picked(p, 1, picked[p]);
      end
      do_op(0, OP_RD_SHARED, line);
      evict_picked(0, 1, picked[0]);
      do_op(5, OP_RD_SHARED, line);
      evict_picked(5, 1, picked[5]);
      do_op(6, OP_RD_SHARED, line);
      evict_picked(6, 1, picked[6]);
      do_op(7, OP_RD_EXCL, line);
      evict_picked(7, 1, picked[7]);
      // port 0's miss has been answered, so it alone holds no request of N
      do_nc_write(0, line, pattern(4601), '1, 1, 1);
      do_op(0, OP_FENCE, line);
      do_nc_write(0, other, pattern(4602), '1, 1, 1);
      evict_picked(0, 3, writes_picked);
      evict_serve(8'hfd, 4);
      evict_watching = 0;
    end
  join

  if (evict_timeouts != 4) tb_error($sformatf("%0d probe timeouts, expected 4", evict_timeouts));
  if (evict_data_at(0, line) < 0 || evict_data_at(0, line) - picked[0] > EVICT_TICK)
    tb_error("the miss on N was not answered within a tick of its pick");
  evict_expect_status(0, line, STS_OK, "miss on N");
  for (int p = 2; p <= 4; p++) evict_expect_status(p, victim, STS_POISON, "RD_EXCL of V");

  // the reads of N follow the eviction's wait on socket 4, in allocation order
  for (int p = 5; p <= 7; p++) begin
    evict_expect_status(p, line, STS_OK, $sformatf("read of N from port %0d", p));
    if (evict_timed_out[4] >= 0 && evict_data_at(p, line) < evict_timed_out[4] - EVICT_TICK)
      tb_error($sformatf("port %0d's read of N answered at %0d, before the eviction's wait ended at %0d", p,
                         evict_data_at(p, line), evict_timed_out[4]));
    if (p > 5 && evict_data_at(p, line) <= evict_data_at(p - 1, line))
      tb_error($sformatf("port %0d's read of N answered before port %0d's, against allocation order", p, p - 1));
    $display("port %0d's read of N answered %0d cycles after the miss was picked", p, evict_data_at(p, line) - picked[0]);
  end
  last_read_at = evict_data_at(7, line);

  // the posted write of N is pulled after the reads ahead of it, the fence answered after that
  // write, and the write of W pulled after the fence's release
  at = evict_find(0, RSP_PULL, REQ_NC_WRITE, line);
  pull_line_at = at < 0 ? -1 : evict_rsps[0][at].at;
  at = evict_find(0, RSP_PULL, REQ_NC_WRITE, other);
  pull_other_at = at < 0 ? -1 : evict_rsps[0][at].at;
  at = evict_find(0, RSP_DONE, REQ_FENCE, line);
  fence_at = at < 0 ? -1 : evict_rsps[0][at].at;
  $display("posted write of N pulled at %0d, fence answered at %0d, posted write of W pulled at %0d, last read at %0d",
           pull_line_at, fence_at, pull_other_at, last_read_at);
  if (pull_line_at < 0 || fence_at < 0 || pull_other_at < 0) tb_error("a pull or the fence's answer is missing");
  else begin
    if (pull_line_at <= last_read_at) tb_error("the posted write of N was pulled before the reads ahead of it were answered");
    if (fence_at <= pull_line_at) tb_error("the fence was answered before the write ahead of it was pulled");
    if (pull_other_at <= pull_line_at) tb_error("the write of W was pulled before the write of N ahead of the fence");
  end
  if (stat_order_pulls - pulls_before != 2 || stat_order_done - fences_before != 1)
    tb_error($sformatf("%0d pulls and %0d fence answers checked for order, expected 2 and 1",
                       stat_order_pulls - pulls_before, stat_order_done - fences_before));

  evict_expect_counts(4, 3, checked_before, poisoned_before, free_before);
  poisoned.push_back(victim);
  evict_finish(8'he1, poisoned);
  step(0, OP_NC_READ, line);
  step(0, OP_NC_READ, other);
endtask

// The eviction that N's miss took waits behind an RD_EXCL of V on muted socket 1 and then on muted
// socket 2. Each link goes down part-way through its wait, which must then end at once.
task automatic t_evict_link_down();
  localparam int LOSS_AFTER = 8000;
  localparam int END_WITHIN = 500;
  lineaddr_t victim;
  lineaddr_t line;
  lineaddr_t owned[$];
  lineaddr_t poisoned[$];
  longint picked[NUM_PORTS];
  longint checked_before;
  longint poisoned_before;
  longint free_before;
  longint lost_at[NUM_PORTS];
  longint probed_at;
  logic [31:0] v;
  int count;
  evict_setup();
  victim = set_line(460, 0);
  line = set_line(460, 1);
  step(1, OP_RD_EXCL, victim);
  for (int p = 1; p <= 2; p++) sock_cfg[p].mute_probes = 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    read_status[p].delete(longint'(victim));
    read_status[p].delete(longint'(line));
    lost_at[p] = -1;
  end
  checked_before = stat_reads_checked;
  poisoned_before = stat_status_poison;
  free_before = stat_status_free;

  evict_watching = 1;
  fork
    evict_watch();
    begin
      do_op(2, OP_RD_EXCL, victim);
      evict_picked(2, 1, picked[2]);
      do_op(0, OP_RD_SHARED, line);
      evict_picked(0, 1, picked[0]);
      do_op(6, OP_RD_SHARED, line);
      evict_picked(6, 1, picked[6]);

      // socket 1 goes while the RD_EXCL ahead of the eviction waits on it
      for (int loss = 1; loss <= 2; loss++) begin
        probed_at = -1;
        while (probed_at < 0 && cycle - picked[6] < 4 * LOSS_AFTER) begin
          @(posedge clk);
          foreach (evict_probes[i]) if (evict_probes[i].port == loss && evict_probes[i].line == victim) probed_at = evict_probes[i].at;
        end
        if (probed_at < 0) begin
          tb_error($sformatf("socket %0d was never probed for V", loss));
          break;
        end
        wait_cycles(LOSS_AFTER);
        lost_at[loss] = cycle;
        lose_link(loss, 1, owned);
        $display("%0d link of socket %0d down, %0d cycles after its probe", cycle, loss, cycle - probed_at);
        if (loss == 1) while (evict_data_at(2, victim) < 0 && cycle - lost_at[1] < END_WITHIN) @(posedge clk);
        else while (evict_data_at(6, line) < 0 && cycle - lost_at[2] < END_WITHIN) @(posedge clk);
      end
      wait_ports(8'h45, 2000);
      evict_watching = 0;
    end
  join

  // each wait ended soon after its loss
  if (evict_data_at(2, victim) < 0 || evict_data_at(2, victim) < lost_at[1] ||
      evict_data_at(2, victim) - lost_at[1] > END_WITHIN)
    tb_error($sformatf("port 2's RD_EXCL answered at %0d, link of socket 1 down at %0d", evict_data_at(2, victim), lost_at[1]));
  if (evict_data_at(6, line) < 0 || evict_data_at(6, line) < lost_at[2] || evict_data_at(6, line) - lost_at[2] > END_WITHIN)
    tb_error($sformatf("port 6's read of N answered at %0d, link of socket 2 down at %0d", evict_data_at(6, line), lost_at[2]));
  $display("RD_EXCL answered %0d cycles after the first loss, read of N %0d cycles after the second",
           evict_data_at(2, victim) - lost_at[1], evict_data_at(6, line) - lost_at[2]);
  evict_expect_status(0, line, STS_OK, "miss on N");
  evict_expect_status(6, line, STS_OK, "read of N behind the miss");
  evict_expect_status(2, victim, STS_POISON, "RD_EXCL of V");

  // two link losses logged, not fatal in directed mode, and no timeout
  expect_error_log(ERR_LINK_DOWN, 0, "link losses in directed mode");
  read_class(ERR_LINK_DOWN, count);
  if (count != 2) tb_error($sformatf("%0d link losses counted, expected 2", count));
  read_class(ERR_PROBE_TIMEOUT, count);
  if (count != 0) tb_error($sformatf("%0d probe timeouts counted, expected none", count));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 16'd2) tb_error($sformatf("ERR_COUNT %0d, expected the two link losses", v[15:0]));

  evict_expect_counts(2, 1, checked_before, poisoned_before, free_before);
  poisoned.push_back(victim);
  evict_finish(8'hf9, poisoned);
  for (int p = 1; p <= 2; p++) link_down[p] = 0;
  wait_cycles(50);
  step(7, OP_NC_READ, victim);
  evict_expect_status(7, victim, STS_POISON, "NC_READ of V after its eviction");
  step(7, OP_RD_SHARED, line);
endtask

task automatic run_evict_test(string name, output bit found);
  found = 1;
  case (name)
    "evict_room": t_evict_room();
    "evict_younger": t_evict_younger();
    "evict_pile": t_evict_pile();
    "evict_link_down": t_evict_link_down();
    default: found = 0;
  endcase
endtask
