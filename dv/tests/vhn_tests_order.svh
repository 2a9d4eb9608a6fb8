// posted write with stream and relaxed bit
task automatic post(int p, lineaddr_t line, line_t data, int stream, bit relaxed = 0);
  sock_cmd_t c;
  c = mk(OP_NC_WRITE, line);
  c.data = data;
  c.posted = 1;
  c.full = 1;
  c.stream = STREAM_W'(stream);
  c.relaxed = relaxed;
  cmd_q[p].push_back(c);
endtask

task automatic quiet(int p);
  sock_cmd_t c;
  c = '{default: '0};
  c.op = OP_QUIET;
  cmd_q[p].push_back(c);
endtask

// one operation on a port while other sockets keep up traffic
task automatic op_wait(int p, sock_op_e op, lineaddr_t line);
  do_op(p, op, line);
  wait_quiet(1 << p);
endtask

task automatic store_wait(int p, lineaddr_t line, int tag);
  do_store(p, line, pattern(tag));
  wait_quiet(1 << p);
endtask

function automatic int tag_of(line_t v);
  logic [31:0] w;
  w = v[31:0] ^ 32'h0f0f_0000;
  return int'(w[31:16]);
endfunction

task automatic backpressure(bit harsh);
  for (int p = 0; p < NUM_PORTS; p++) begin
    link_cfg[p].lat_min = 1;
    link_cfg[p].lat_max = harsh ? 8 : 2;
    link_cfg[p].credit_pct = harsh ? 60 : 100;
    sock_cfg[p].probe_delay_max = harsh ? 6 : 0;
  end
  mem_cfg.rd_lat_min = 8;
  mem_cfg.rd_lat_max = harsh ? 150 : 40;
  mem_cfg.wr_lat_min = 4;
  mem_cfg.wr_lat_max = harsh ? 150 : 40;
  mem_cfg.ar_ready_pct = harsh ? 60 : 100;
  mem_cfg.aw_ready_pct = harsh ? 60 : 100;
  mem_cfg.w_ready_pct = harsh ? 60 : 100;
endtask

// longest run of cycles in which a request waits for a credit and no REQ credit is returned
int accept_gap_now;
int accept_gap_max;
bit accept_gap_on;

always @(posedge clk)
  if (accept_gap_on) begin
    bit waiting;
    waiting = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (req_txq[p].size() > 0) waiting = 1;
    if (waiting && req_in_credit == 0) accept_gap_now++;
    else accept_gap_now = 0;
    if (accept_gap_now > accept_gap_max) accept_gap_max = accept_gap_now;
  end

task automatic accept_gap_start();
  accept_gap_now = 0;
  accept_gap_max = 0;
  accept_gap_on = 1;
endtask

task automatic accept_gap_check();
  accept_gap_on = 0;
  $display("longest acceptance gap with requests waiting: %0d cycles (target 64)", accept_gap_max);
  if (accept_gap_max > 64) tb_error($sformatf("no request accepted for %0d cycles", accept_gap_max));
endtask

// a port's commands have all been taken and its requests have retired; probe answers to other
// sockets' traffic may still be on their way
function automatic bit port_quiet(int p);
  return cmd_q[p].size() == 0 && !sock_busy[p] && req_txq[p].size() == 0;
endfunction

task automatic wait_quiet(logic [NUM_PORTS-1:0] mask, int limit = 50000);
  longint start;
  bit done;
  start = cycle;
  repeat (2) @(posedge clk);
  do begin
    @(posedge clk);
    done = 1;
    for (int p = 0; p < NUM_PORTS; p++) if (mask[p] && !port_quiet(p)) done = 0;
  end while (!done && cycle - start < limit);
  if (!done) tb_error($sformatf("ports %b still have requests outstanding after %0d cycles", mask, limit));
endtask

// message passing: writers post data then a flag, readers that see a flag must see its data
localparam int ORDER_WRITERS = 3;
localparam int ORDER_ROUNDS = 64;

function automatic lineaddr_t order_data_line(longint base, int w, int r);
  return L(base + w * 16 + r % 8);
endfunction

function automatic lineaddr_t order_flag_line(longint base, int w, int s);
  return L(base + 64 + w * 2 + s);
endfunction

task automatic order_posted_suite(longint base);
  int observed;
  int reader_state[NUM_PORTS];
  longint reader_at[NUM_PORTS];
  int reader_writer[NUM_PORTS];
  int reader_round[NUM_PORTS];
  lineaddr_t reader_line[NUM_PORTS];
  longint start;

  // known starting values, so that a flag is never mistaken
  for (int w = 0; w < ORDER_WRITERS; w++) begin
    for (int s = 0; s < 2; s++) do_nc_write(7, order_flag_line(base, w, s), pattern(1), '1, 0, 1);
    for (int r = 0; r < 8; r++) do_nc_write(7, order_data_line(base, w, r), pattern(2), '1, 0, 1);
  end
  wait_idle();

  // probes of cached copies stretch the writes
  for (int p = 3; p < 5; p++) begin
    sock_cfg[p].random_en = 1;
    sock_cfg[p].issue_pct = 30;
    sock_cfg[p].pool_base = L(base);
    sock_cfg[p].pool_lines = 48;
    sock_cfg[p].w_load = 60;
    sock_cfg[p].w_store = 0;
    sock_cfg[p].w_evict = 20;
    sock_cfg[p].w_nc_read = 20;
    sock_cfg[p].w_nc_write = 0;
    sock_cfg[p].w_atomic = 0;
    sock_cfg[p].w_fence = 0;
    sock_cfg[p].w_flush = 0;
  end

  // same stream, relaxed writes between, a fence across streams, a flush awaited before the flag
  for (int w = 0; w < ORDER_WRITERS; w++)
    for (int r = 0; r < ORDER_ROUNDS; r++) begin
      line_t data;
      line_t flag;
      data = pattern(3000 + w * 1000 + r);
      flag = pattern(20000 + w * 1000 + r);
      case (r % 4)
        0: begin
          post(w, order_data_line(base, w, r), data, 0);
          post(w, order_flag_line(base, w, 0), flag, 0);
        end
        1: begin
          post(w, order_data_line(base, w, r), data, 1);
          post(w, L(base + 128 + w * 4 + r % 4), pattern(40000 + r), 1, 1);
          post(w, order_flag_line(base, w, 1), flag, 1);
        end
        2: begin
          post(w, order_data_line(base, w, r), data, 2);
          do_op(w, OP_FENCE, L(base));
          post(w, order_flag_line(base, w, 0), flag, 0);
        end
        default: begin
          post(w, order_data_line(base, w, r), data, 3);
          do_op(w, OP_FLUSH, L(base));
          quiet(w);
          post(w, order_flag_line(base, w, 1), flag, 3, 1);
        end
      endcase
    end

  // readers poll the flags and then read the data the flag announces
  observed = 0;
  for (int q = 5; q < 8; q++) begin
    reader_state[q] = 0;
    reader_at[q] = 0;
  end
  start = cycle;
  wait_cycles(4);
  while (!(port_quiet(0) && port_quiet(1) && port_quiet(2)) && cycle - start < 100000) begin
    @(posedge clk);
    for (int q = 5; q < 8; q++) begin
      // the socket model reports busy from the cycle after it takes a command
      if (cycle - reader_at[q] < 4 || !port_quiet(q)) continue;
      reader_at[q] = cycle;
      case (reader_state[q])
        0: begin
          reader_writer[q] = $urandom % ORDER_WRITERS;
          reader_line[q] = order_flag_line(base, reader_writer[q], $urandom % 2);
          do_op(q, OP_NC_READ, reader_line[q]);
          reader_state[q] = 1;
        end
        1: begin
          int t;
          t = tag_of(read_value[q][longint'(reader_line[q])]);
          reader_state[q] = 0;
          if (t >= 20000) begin
            reader_round[q] = t - 20000 - reader_writer[q] * 1000;
            reader_line[q] = order_data_line(base, reader_writer[q], reader_round[q]);
            do_op(q, OP_NC_READ, reader_line[q]);
            reader_state[q] = 2;
          end
        end
        default: begin
          int t;
          int first;
          t = tag_of(read_value[q][longint'(reader_line[q])]);
          first = 3000 + reader_writer[q] * 1000 + reader_round[q];
          observed++;
          if (t < first || t >= first + 1000 - reader_round[q])
            tb_error($sformatf("port %0d saw the flag of round %0d from port %0d, then data tag %0d in line %h (at least %0d)",
                               q, reader_round[q], reader_writer[q], t, reader_line[q], first));
          reader_state[q] = 0;
        end
      endcase
    end
  end
  if (!(port_quiet(0) && port_quiet(1) && port_quiet(2))) tb_error("writers did not finish");
  for (int p = 3; p < 5; p++) sock_cfg[p].random_en = 0;
  wait_idle();
  $display("%0d flag observations checked against their data", observed);
  if (observed < 10) tb_error($sformatf("only %0d flag observations", observed));

  // final values
  for (int w = 0; w < ORDER_WRITERS; w++)
    for (int r = ORDER_ROUNDS - 8; r < ORDER_ROUNDS; r++) begin
      step(6, OP_NC_READ, order_data_line(base, w, r));
      if (read_value[6][longint'(order_data_line(base, w, r))] !== pattern(3000 + w * 1000 + r))
        tb_error($sformatf("line %h does not hold the last write of port %0d", order_data_line(base, w, r), w));
    end
endtask

task automatic t_order_posted();
  configure_map();
  backpressure(1);
  order_posted_suite(0);
  enter_directed();
  order_posted_suite(1024);
endtask

// random posted writes, fences and flushes beside coherent traffic, with epoch switches and, in
// mixed mode, probe-mode changes
task automatic t_order_random();
  string mode;
  int cycles;
  int lines;
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 16000;
  if (!$value$plusargs("LINES=%d", lines)) lines = 40;
  configure_map();
  if (mode == "directed") enter_directed();
  random_knobs(lines, 1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].w_nc_write = 40;
    sock_cfg[p].w_fence = 4;
    sock_cfg[p].w_flush = 3;
    sock_cfg[p].max_outst = 8;
  end
  accept_gap_start();
  for (int k = 0; k < 3; k++) begin
    wait_cycles(cycles / 4);
    configure_map();
    // probe mode changes under the same traffic, through warm-up
    if (mode == "mixed") begin
      wait_cycles(cycles / 8);
      if (k % 2 == 0) enter_directed();
      else enter_broadcast();
    end
  end
  wait_cycles(cycles / 4);
  accept_gap_check();
endtask

// victim lines the filter handed to the back-invalidation engine, with the cycle
longint victim_at[longint];

`ifndef VHN_NETLIST
always @(posedge clk)
  if (dut.u_pf.pf_ev_valid_p3 === 1'b1) victim_at[longint'(dut.u_pf.pf_ev_lline_p3)] = cycle;
`endif

// an eviction chained behind a posted write that waits for an older posted write of its stream,
// which waits behind the read whose lookup chose the eviction's victim
task automatic t_order_evict_deadlock();
  int hits;
  int sets;
  logic [31:0] v;
  sets = filter_sets();
  configure_map();
  expect_command(CMD_SET_WAYS, 16'h0001);
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'h1) tb_error($sformatf("WAY_EN %h after setting one way", v));
  enter_directed();
  hits = 0;
  for (int d = 0; d < 2 * sets; d++) begin
    lineaddr_t n;
    lineaddr_t victim;
    int set;
    set = d % sets;
    n = L(set + PF_SETS * (2 * d + 10));
    victim = L(set + PF_SETS * (2 * d + 11));

    // the victim is the only entry of its set, owned dirty by port 1
    step_store(1, victim, 100 + d);

    do_op(2, OP_RD_SHARED, n);
    do_wait(3, d % 4);
    post(3, n, pattern(200 + d), 0);
    post(3, victim, pattern(300 + d), 0);

    // the case needs the write to the victim taken from its buffer before the victim is chosen
    begin
      int sent;
      longint start;
      longint taken;
      sent = arrivals[3];
      start = cycle;
      taken = -1;
      while (cycle - start < 2000 && !(taken >= 0 && victim_at.exists(sys_to_local(victim)))) begin
        @(posedge clk);
        if (taken < 0 && arrivals[3] >= sent + 2 && req_removed(3) >= arrivals[3]) taken = cycle;
      end
      if (taken >= 0 && victim_at.exists(sys_to_local(victim)) && taken < victim_at[sys_to_local(victim)]) hits++;
    end
    wait_idle(20000);

    step(4, OP_NC_READ, n);
    if (read_value[4][longint'(n)] !== pattern(200 + d))
      tb_error($sformatf("line %h does not hold the posted write after the read", n));
    step(4, OP_NC_READ, victim);
    if (read_value[4][longint'(victim)] !== pattern(300 + d))
      tb_error($sformatf("victim line %h does not hold the posted write", victim));
  end
  $display("%0d of %0d rounds took the write to the victim before its line was chosen as victim", hits,
           2 * sets);
  if (hits == 0) tb_error("no round built the case");
endtask

// a flush behind a lone posted write: the buffered line is forced out, so the flush is answered
// within a bound even though no other write comes to push it
task automatic t_flush_alone();
  configure_map();
  for (int round = 0; round < 2; round++) begin
    if (round == 1) enter_directed();
    for (int i = 0; i < 16; i++) begin
      longint start;
      int p;
      p = i % 4;
      if (i % 2 == 1) op_wait(4 + p, OP_LOAD, L(400 + round * 32 + i));
      post(p, L(400 + round * 32 + i), pattern(6000 + round * 100 + i), i % 3, i % 4 == 3);
      do_op(p, OP_FLUSH, L(0));
      start = cycle;
      wait_quiet(1 << p, 2000);
      if (cycle - start > 1000)
        tb_error($sformatf("flush behind one posted write answered after %0d cycles", cycle - start));
      if (tag_of(mem_read(sys_to_local(L(400 + round * 32 + i)))) != 6000 + round * 100 + i)
        tb_error($sformatf("line %h not in memory when its flush was answered", L(400 + round * 32 + i)));
    end
  end
endtask

// cycles from the command write until STATUS.BUSY reads zero
task automatic timed_epoch_switch(output longint took);
  longint start;
  start = cycle;
  configure_map();
  took = cycle - start;
endtask

// an epoch switch while posted writes wait on a fence; other sockets keep up traffic
task automatic t_epoch_fence();
  longint took;
  configure_map();
  random_knobs(40, 0);
  for (int p = 0; p < 3; p++) sock_cfg[p].random_en = 0;
  sock_cfg[7].random_en = 0;
  for (int p = 3; p < 7; p++) begin
    sock_cfg[p].pool_base = L(256);
    sock_cfg[p].w_fence = 4;
    sock_cfg[p].w_flush = 2;
    sock_cfg[p].w_nc_write = 20;
  end
  accept_gap_start();
  wait_cycles(1000);

  for (int round = 0; round < 4; round++) begin
    longint base;
    base = 100 + round * 32;
    if (round == 2) enter_directed();

    // port 0's write data is held, so its writes behind the fence cannot be performed
    link_cfg[0].rsp_hold = 1;
    for (int p = 0; p < 3; p++) begin
      for (int i = 0; i < 3; i++) begin
        post(p, L(base + p * 8 + i), pattern(5000 + round * 100 + p * 10 + i), i);
      end
      do_op(p, OP_FENCE, L(base));
      post(p, L(base + p * 8 + 3), pattern(5100 + round * 100 + p * 10), 1);
      post(p, L(base + p * 8 + 4), pattern(5100 + round * 100 + p * 10 + 1), 2, 1);
    end
    wait_cycles(200);

    // the switch must not wait for the held writes
    timed_epoch_switch(took);
    $display("epoch switch with writes held behind a fence took %0d cycles", took);
    if (took > 100) tb_error($sformatf("epoch switch took %0d cycles while writes waited on a fence", took));

    // writes decoded under the new copy, on the lines of the held ones
    for (int p = 0; p < 3; p++) begin
      post(p, L(base + p * 8 + 0), pattern(5200 + round * 100 + p * 10), 3);
      post(p, L(base + p * 8 + 5), pattern(5200 + round * 100 + p * 10 + 1), 0, 1);
    end
    wait_cycles(300);
    link_cfg[0].rsp_hold = 0;
    wait_quiet(8'h07);

    // reads from another port see the last write of each line
    for (int p = 0; p < 3; p++) begin
      op_wait(7, OP_NC_READ, L(base + p * 8 + 0));
      if (read_value[7][longint'(L(base + p * 8 + 0))] !== pattern(5200 + round * 100 + p * 10))
        tb_error($sformatf("line %h lost the write decoded after the switch", L(base + p * 8)));
      for (int i = 1; i < 6; i++) op_wait(7, OP_NC_READ, L(base + p * 8 + i));
    end
  end
  accept_gap_check();
endtask

// program the copy not in use with the current range and write the switch without waiting for it
task automatic epoch_switch_begin(output bit epoch_before);
  logic [31:0] st;
  logic [11:0] copy;
  apb.read_ok(REG_STATUS, st);
  epoch_before = st[STATUS_EPOCH_BIT];
  copy = epoch_before ? REG_AMAP0_BASE : REG_AMAP1_BASE;
  apb.write_ok(copy + AMAP_RANGE_BASE_OFS, 32'(map_base_block));
  apb.write_ok(copy + AMAP_RANGE_LIMIT_OFS, 32'(map_limit_block));
  apb.write_ok(copy + AMAP_RANGE_LOCAL_OFS, 32'(map_local_block));
  apb.write_ok(copy + AMAP_RANGE_CTRL_OFS, 32'h1);
  order_epoch_begin();
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_EPOCH_SWITCH});
  apb.read_ok(REG_CMD_STATUS, st);
  if (st[CMDST_REFUSED_BIT]) tb_error("epoch switch refused");
endtask

// a second switch while posted writes decoded two epochs back are held waits for them, and the
// requests of every port are accepted meanwhile
task automatic t_epoch_double();
  longint took;
  configure_map();
  random_knobs(40, 0);
  for (int p = 0; p < 3; p++) sock_cfg[p].random_en = 0;
  sock_cfg[7].random_en = 0;
  for (int p = 3; p < 7; p++) begin
    sock_cfg[p].pool_base = L(256);
    sock_cfg[p].w_fence = 4;
    sock_cfg[p].w_flush = 2;
    sock_cfg[p].w_nc_write = 20;
  end
  accept_gap_start();
  wait_cycles(1000);

  for (int round = 0; round < 2; round++) begin
    longint base;
    longint start;
    logic [31:0] st;
    bit epoch_before;
    bit ok;
    base = 1600 + round * 32;
    if (round == 1) enter_directed();

    // In broadcast mode every request waits for port 0's held probe answers, so the other traffic
    // stops first to leave the tracker room for the requests that must be taken.
    for (int p = 3; p < 7; p++) sock_cfg[p].random_en = 0;
    wait_quiet(8'h78);

    // port 0's writes cannot be performed while its write data is held
    link_cfg[0].rsp_hold = 1;
    for (int i = 0; i < 4; i++) post(0, L(base + i), pattern(6000 + round * 100 + i), i % 2);
    wait_cycles(150);

    // nothing two epochs back is unperformed, so the first switch goes ahead
    timed_epoch_switch(took);
    if (took > 100) tb_error($sformatf("first epoch switch took %0d cycles", took));
    for (int i = 0; i < 4; i++) post(0, L(base + 4 + i), pattern(6010 + round * 100 + i), i % 2);
    wait_cycles(100);

    // The second waits for port 0's first writes and holds nothing else. Port 0's probe answers are
    // held too, so the hold stays short and requests are only required to be taken meanwhile.
    epoch_switch_begin(epoch_before);
    start = cycle;
    wait_cycles(100);
    apb.read_ok(REG_STATUS, st);
    if (!st[STATUS_BUSY_BIT]) tb_error("second epoch switch finished while writes two epochs back were held");
    if (st[STATUS_EPOCH_BIT] != epoch_before) tb_error("STATUS.EPOCH flipped while writes two epochs back were held");
    expect_refused(CMD_BROADCAST, 16'd0, "an epoch switch is waiting");
    begin
      int taken1;
      int taken7;
      longint asked;
      taken1 = req_removed(1);
      taken7 = req_removed(7);
      post(1, L(base + 8), pattern(6020 + round * 100), 0);
      do_op(7, OP_NC_READ, L(base + 9));
      do_op(7, OP_LOAD, L(base + 10));
      asked = cycle;
      while ((req_removed(1) < taken1 + 1 || req_removed(7) < taken7 + 2) && cycle - asked < 200) @(posedge clk);
      if (req_removed(1) < taken1 + 1 || req_removed(7) < taken7 + 2)
        tb_error("requests of ports 1 and 7 not taken while the epoch switch waited");
      else $display("requests of ports 1 and 7 taken within %0d cycles while the switch waited", cycle - asked);
    end
    apb.read_ok(REG_STATUS, st);
    if (!st[STATUS_BUSY_BIT]) tb_error("second epoch switch finished while writes two epochs back were held");

    // the held writes are performed, then the switch completes
    link_cfg[0].rsp_hold = 0;
    apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 5000, ok);
    if (!ok) tb_error("second epoch switch still busy after the writes were released");
    order_epoch_end();
    apb.read_ok(REG_STATUS, st);
    if (st[STATUS_EPOCH_BIT] == epoch_before) tb_error("STATUS.EPOCH did not flip on the second switch");
    $display("second epoch switch completed %0d cycles after its command", cycle - start);
    wait_quiet(8'h83);

    // reads from another port see every write
    for (int i = 0; i < 8; i++) begin
      op_wait(7, OP_NC_READ, L(base + i));
      if (read_value[7][longint'(L(base + i))] !== pattern(6000 + round * 100 + (i < 4 ? i : 6 + i)))
        tb_error($sformatf("line %h does not hold port 0's write", L(base + i)));
    end
    op_wait(7, OP_NC_READ, L(base + 8));
    if (read_value[7][longint'(L(base + 8))] !== pattern(6020 + round * 100))
      tb_error($sformatf("line %h does not hold port 1's write", L(base + 8)));
    for (int p = 3; p < 7; p++) sock_cfg[p].random_en = 1;
    wait_cycles(1000);
  end
  accept_gap_check();
endtask

// epoch switches under saturated acceptance
// Block 2 is placed at local block 2 by copy 0 and at local block 3 by copy 1 and is only read, so
// the data of each read of it tells which copy decoded the read.
localparam longint HOLD_BLOCK = 2;
localparam int HOLD_LIMIT = 4;
// cycles after the fall of BUSY that belong to a switch
localparam int HOLD_AFTER = 8;
localparam int HOLD_PAUSE = 60;

function automatic longint hold_local(bit copy, longint line);
  return line - HOLD_BLOCK * BLOCK_LINES + (copy ? 3 : 2) * BLOCK_LINES;
endfunction

bit hold_watch;
bit hold_busy_seen;
longint hold_cmd_at[$];
longint hold_done_at[$];
bit hold_accept[longint];
bit hold_waiting[longint];

// reads of block 2 by port and rtag until their data returns, then in the order of their data
longint hold_open_line[NUM_PORTS][int];
longint hold_open_at[NUM_PORTS][int];
int hold_open_index[NUM_PORTS][int];
int hold_read_port[$];
longint hold_read_line[$];
longint hold_read_at[$];
int hold_read_index[$];
line_t hold_read_data[$];
logic [1:0] hold_read_status[$];

always @(posedge clk)
  if (hold_watch) begin
    bit waiting;
    waiting = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (req_txq[p].size() > 0) waiting = 1;
    if (waiting) hold_waiting[cycle] = 1;
    if (req_in_credit != '0) hold_accept[cycle] = 1;

    // switch command and the fall of BUSY after it
    if (psel && penable && pready && pwrite && paddr == REG_CMD && pwdata[CMD_OP_W-1:0] == CMD_EPOCH_SWITCH) begin
      hold_cmd_at.push_back(cycle);
      hold_busy_seen = 0;
    end else if (hold_done_at.size() < hold_cmd_at.size()) begin
      if (reconfig_busy) hold_busy_seen = 1;
      else if (hold_busy_seen) hold_done_at.push_back(cycle);
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (req_in_valid[p]) begin
        req_msg_t m;
        m = unpack_req(req_in_flit[p*REQ_W+:REQ_W]);
        if (m.opc == REQ_NC_READ && longint'(m.addr >> AMAP_BLOCK_LSB) == HOLD_BLOCK) begin
          int t;
          t = int'(m.rtag);
          if (hold_open_line[p].exists(t))
            tb_error($sformatf("port %0d sent rtag %0d again before its read of block 2 was answered", p, t));
          hold_open_line[p][t] = longint'(line_of(m.addr));
          hold_open_at[p][t] = cycle;
          hold_open_index[p][t] = arrival_of[p][t];
          unchecked[longint'(line_of(m.addr))] = 1;
        end
      end
      if (rsp_out_valid[p]) begin
        rsp_msg_t m;
        int t;
        m = unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]);
        t = int'(m.rtag);
        if (hold_open_line[p].exists(t)) begin
          if (m.opc != RSP_DATA)
            tb_error($sformatf("port %0d rtag %0d: %s to a read of block 2", p, t, rsp_name(m.opc)));
          hold_read_port.push_back(p);
          hold_read_line.push_back(hold_open_line[p][t]);
          hold_read_at.push_back(hold_open_at[p][t]);
          hold_read_index.push_back(hold_open_index[p][t]);
          hold_read_data.push_back(rsp_out_data[p*LINE_BITS+:LINE_BITS]);
          hold_read_status.push_back(m.status);
          hold_open_line[p].delete(t);
          hold_open_at[p].delete(t);
          hold_open_index[p].delete(t);
        end
      end
    end
  end

bit hold_feed;
longint hold_next[4];

always @(posedge clk)
  if (hold_feed)
    for (int p = 0; p < 4; p++)
      while (cmd_q[p].size() < 16) begin
        do_op(p, OP_NC_READ, lineaddr_t'(HOLD_BLOCK * BLOCK_LINES + 4 * hold_next[p] + p));
        hold_next[p]++;
      end

// both ranges of a copy that is not in use
task automatic hold_program(bit copy);
  logic [11:0] base;
  logic [11:0] move;
  base = copy ? REG_AMAP1_BASE : REG_AMAP0_BASE;
  move = base + AMAP_RANGE_STRIDE;
  apb.write_ok(base + AMAP_RANGE_BASE_OFS, 32'd1);
  apb.write_ok(base + AMAP_RANGE_LIMIT_OFS, 32'd1);
  apb.write_ok(base + AMAP_RANGE_LOCAL_OFS, 32'd0);
  apb.write_ok(base + AMAP_RANGE_CTRL_OFS, 32'h1);
  apb.write_ok(move + AMAP_RANGE_BASE_OFS, 32'(HOLD_BLOCK));
  apb.write_ok(move + AMAP_RANGE_LIMIT_OFS, 32'(HOLD_BLOCK));
  apb.write_ok(move + AMAP_RANGE_LOCAL_OFS, copy ? 32'd3 : 32'd2);
  apb.write_ok(move + AMAP_RANGE_CTRL_OFS, 32'h1);
endtask

task automatic hold_switch();
  logic [31:0] st;
  bit epoch;
  apb.read_ok(REG_STATUS, st);
  epoch = st[STATUS_EPOCH_BIT];
  order_epoch_begin();
  expect_command(CMD_EPOCH_SWITCH, 16'd0);
  order_epoch_end();
  apb.read_ok(REG_STATUS, st);
  if (st[STATUS_EPOCH_BIT] == epoch) tb_error("STATUS.EPOCH did not flip on the epoch switch");
endtask

// Where a switch shows a single run of cycles without a REQ credit between its command and a few
// cycles after BUSY falls, that run is its hold. A read accepted before the run was then decoded under
// the old copy and one accepted after it under the new. Where a switch shows several runs, only the
// rule of the interface specification is applied, by which a read accepted before the command uses
// the old copy, one that arrived after BUSY fell uses the new, and one waiting in between may use
// either.
task automatic hold_check(bit first_copy);
  longint gap_first[$];
  longint gap_last[$];
  int gap_count[int];
  int busy_count[int];
  int longest;
  int clear;
  int full;
  int accepted;
  int watched;
  int old_reads;
  int new_reads;
  int free_reads;
  int near_old;
  int near_new;
  string text;

  if (hold_done_at.size() != hold_cmd_at.size())
    tb_error($sformatf("%0d switch commands seen but BUSY fell after %0d", hold_cmd_at.size(), hold_done_at.size()));
  longest = 0;
  clear = 0;
  full = 0;
  foreach (hold_done_at[s]) begin
    longint first;
    longint last;
    longint run_start;
    int runs;
    int waited;
    int most;
    first = -1;
    last = -1;
    runs = 0;
    run_start = -1;
    waited = 0;
    most = 0;
    for (longint e = hold_cmd_at[s] + 1; e <= hold_done_at[s] + HOLD_AFTER + 1; e++) begin
      bit idle;
      idle = !hold_accept.exists(e) && e <= hold_done_at[s] + HOLD_AFTER;
      if (idle && run_start < 0) run_start = e;
      if (!idle && run_start >= 0) begin
        runs++;
        first = run_start;
        last = e - 1;
        run_start = -1;
      end
      if (idle && hold_waiting.exists(e)) waited++;
      else waited = 0;
      if (waited > most) most = waited;
    end
    if (most > longest) longest = most;
    if (most > HOLD_LIMIT)
      tb_error($sformatf("epoch switch at cycle %0d: no request accepted for %0d cycles while requests waited",
                         hold_cmd_at[s], most));
    busy_count[int'(hold_done_at[s] - hold_cmd_at[s])]++;
    if (runs == 1) begin
      bit waited_through;
      clear++;
      gap_count[int'(last - first + 1)]++;
      waited_through = 1;
      for (longint e = first; e <= last; e++) if (!hold_waiting.exists(e)) waited_through = 0;
      if (last - first + 1 == HOLD_LIMIT && waited_through && hold_accept.exists(first - 1)) full++;
      gap_first.push_back(first);
      gap_last.push_back(last);
    end else begin
      gap_first.push_back(-1);
      gap_last.push_back(-1);
    end
  end

  // reads of block 2 against the copies allowed for them
  old_reads = 0;
  new_reads = 0;
  free_reads = 0;
  near_old = 0;
  near_new = 0;
  foreach (hold_read_port[r]) begin
    int p;
    longint picked;
    longint arrived;
    int sure;
    int maybe;
    bit ok;
    p = hold_read_port[r];
    arrived = hold_read_at[r];
    if (!pick_cycle[p].exists(hold_read_index[r])) begin
      tb_error($sformatf("port %0d: read of line %h answered with no REQ credit returned for it", p, hold_read_line[r]));
      continue;
    end
    picked = pick_cycle[p][hold_read_index[r]];
    if (hold_read_status[r] != STS_OK)
      tb_error($sformatf("port %0d: read of line %h got status %0d", p, hold_read_line[r], hold_read_status[r]));

    // switches surely before the read, and those that may be
    sure = 0;
    maybe = 0;
    foreach (hold_done_at[s]) begin
      bit later;
      bit earlier;
      later = arrived > hold_done_at[s] || (gap_last[s] >= 0 && picked > gap_last[s]);
      earlier = picked < hold_cmd_at[s] || (gap_first[s] >= 0 && picked < gap_first[s]);
      if (later) sure++;
      if (!earlier) maybe++;
      if (gap_first[s] >= 0 && picked >= hold_cmd_at[s] && picked <= hold_done_at[s] + HOLD_AFTER) begin
        if (picked < gap_first[s]) near_old++;
        else near_new++;
      end
    end
    ok = 0;
    for (int j = sure; j <= maybe; j++)
      if (hold_read_data[r] === line_init(hold_local(first_copy ^ j[0], hold_read_line[r]))) ok = 1;
    if (!ok) begin
      tb_error($sformatf("port %0d: read of line %h accepted at %0d returned data of neither allowed copy", p,
                         hold_read_line[r], picked));
      $display("  switches before it: %0d to %0d", sure, maybe);
      $display("  seen %h", hold_read_data[r]);
    end
    if (sure != maybe) free_reads++;
    else if (sure % 2 == 0) old_reads++;
    else new_reads++;
  end
  foreach (hold_open_line[p]) if (hold_open_line[p].size() > 0) tb_error($sformatf("port %0d: reads of block 2 left unanswered", p));

  if (hold_done_at.size() == 0) begin
    tb_error("no epoch switch completed");
    return;
  end
  accepted = 0;
  watched = int'(hold_done_at[$] - hold_cmd_at[0]);
  for (longint e = hold_cmd_at[0]; e < hold_done_at[$]; e++) if (hold_accept.exists(e)) accepted++;

  $display("%0d epoch switches, %0d with one acceptance gap; %0d requests accepted in %0d cycles", hold_cmd_at.size(),
           clear, accepted, watched);
  text = "";
  foreach (gap_count[n]) text = {text, $sformatf(" %0d:%0d", n, gap_count[n])};
  $display("acceptance gaps by length (cycles:switches):%s", text);
  text = "";
  foreach (busy_count[n]) text = {text, $sformatf(" %0d:%0d", n, busy_count[n])};
  $display("cycles from the command to the fall of BUSY (cycles:switches):%s", text);
  $display("%0d switches stopped acceptance for exactly %0d cycles right after accepting a request", full, HOLD_LIMIT);
  $display("longest run without acceptance while requests waited: %0d cycles (limit %0d)", longest, HOLD_LIMIT);
  $display("%0d reads of the moved block checked: %0d under copy %0d, %0d under copy %0d, %0d free; %0d accepted after a command and before its gap, %0d after the gap",
           hold_read_port.size(), old_reads, first_copy, new_reads, !first_copy, free_reads, near_old, near_new);
  if (full == 0) tb_error("no switch stopped acceptance for the whole limit right after accepting a request");
  if (near_old == 0 || near_new == 0) tb_error("no read was accepted on one side of a hold");
endtask

task automatic t_epoch_hold_limit();
  logic [31:0] st;
  bit first_copy;
  int switches;
  if (!$value$plusargs("SWITCHES=%d", switches)) switches = 48;

  // both copies programmed, the one in use at reset last
  apb.read_ok(REG_STATUS, st);
  first_copy = st[STATUS_EPOCH_BIT];
  hold_program(!first_copy);
  hold_switch();
  hold_program(first_copy);
  hold_switch();
  map_base_block = 1;
  map_limit_block = HOLD_BLOCK;
  map_local_block = 0;
  map_valid = 1;
  enter_directed();

  // ports 4 to 7 run coherent traffic with posted writes and fences on block 1
  random_knobs(40, 0);
  for (int p = 0; p < NUM_PORTS; p++) link_cfg[p].lat_max = 1;
  for (int p = 4; p < NUM_PORTS; p++) begin
    sock_cfg[p].w_fence = 4;
    sock_cfg[p].w_nc_write = 20;
  end
  // a fixed short read latency, because varied latencies stall acceptance at this size for up to
  // three cycles at a time, which would merge with a hold
  mem_cfg.rd_lat_min = 2;
  mem_cfg.rd_lat_max = 2;
  mem_cfg.wr_lat_min = 2;
  mem_cfg.wr_lat_max = 8;

  // ports 0 to 3 keep their REQ buffers full with reads of fresh lines of block 2
  hold_watch = 1;
  for (int p = 0; p < 4; p++) begin
    sock_cfg[p].random_en = 0;
    sock_cfg[p].max_outst = 32;
    link_cfg[p].rsp_depth = 8;
  end
  hold_feed = 1;
  wait_cycles(300);

  // The wait before each command varies, so that switches meet the reads at every phase. The other
  // ports pause around each switch, because their longer transactions can stop acceptance for a
  // cycle or two beside the hold.
  for (int s = 0; s < switches; s++) begin
    wait_cycles(urange(120, 240) + s % 8);
    for (int p = 4; p < NUM_PORTS; p++) sock_cfg[p].random_en = 0;
    wait_cycles(HOLD_PAUSE);
    hold_switch();
    for (int p = 4; p < NUM_PORTS; p++) sock_cfg[p].random_en = 1;
  end
  wait_cycles(100);
  hold_feed = 0;
  wait_quiet(8'h0f);
  hold_watch = 0;
  hold_check(first_copy);
endtask

// AXI writes seen while a range moves, as local line and data tag
bit move_watch;
longint move_aw_q[$];
longint move_w_line[$];
int move_w_tag[$];

always @(posedge clk)
  if (move_watch) begin
    if (m_axi_awvalid && m_axi_awready) move_aw_q.push_back(longint'(m_axi_awaddr >> LINE_OFF_W));
    if (m_axi_wvalid && m_axi_wready) begin
      if (move_aw_q.size() == 0) tb_error("W beat before its write address");
      else begin
        move_w_line.push_back(move_aw_q.pop_front());
        move_w_tag.push_back(tag_of(m_axi_wdata));
      end
    end
  end

// the map's only range moves to another local block while posted writes to it are in flight;
// each write lands under exactly one copy, and reads from another port see the last write
localparam int MOVE_LINES = 12;
localparam int MOVE_OLD = 0;
localparam int MOVE_NEW = 1;
localparam int MOVE_EITHER = 2;

task automatic move_round(int round, longint new_local);
  longint old_local;
  lineaddr_t x[MOVE_LINES];
  int last_tag[MOVE_LINES];
  int next_tag;
  int tag_copy[int];
  int tag_line[int];
  bit drained[NUM_PORTS];
  int old_writes;
  int new_writes;

  old_local = map_local_block;
  for (int i = 0; i < MOVE_LINES; i++) begin
    x[i] = L(3000 + round * 64 + i);
    unchecked[longint'(x[i])] = 1;
  end

  // software copies the range to its new place before the switch
  foreach (golden[l])
    mem_store[l - map_base_block * BLOCK_LINES + new_local * BLOCK_LINES] = mem_read(sys_to_local(lineaddr_t'(l)));
  for (int i = 0; i < MOVE_LINES; i++) begin
    longint rel;
    rel = longint'(x[i]) - map_base_block * BLOCK_LINES;
    mem_store[rel + old_local * BLOCK_LINES] = pattern(100 + i);
    mem_store[rel + new_local * BLOCK_LINES] = pattern(100 + i);
    last_tag[i] = 100 + i;
  end
  move_aw_q.delete();
  move_w_line.delete();
  move_w_tag.delete();
  move_watch = 1;
  map_alt_local_block = new_local;

  // port 0's write data is held across the switch
  next_tag = 1000 + round * 100;
  link_cfg[0].rsp_hold = 1;
  for (int k = 0; k < 6; k++)
    for (int p = 0; p < 3; p++) begin
      int i;
      i = p * 4 + k % 4;
      post(p, x[i], pattern(next_tag), k % 2);
      tag_copy[next_tag] = MOVE_OLD + 10 * p;
      tag_line[next_tag] = i;
      last_tag[i] = next_tag;
      next_tag++;
      if (k == 2) do_op(p, OP_FENCE, L(0));
    end
  wait_cycles(150);

  // program the copy not in use with the moved range and switch
  begin
    logic [31:0] st;
    logic [11:0] copy;
    apb.read_ok(REG_STATUS, st);
    copy = st[STATUS_EPOCH_BIT] ? REG_AMAP0_BASE : REG_AMAP1_BASE;
    apb.write_ok(copy + AMAP_RANGE_BASE_OFS, 32'(map_base_block));
    apb.write_ok(copy + AMAP_RANGE_LIMIT_OFS, 32'(map_limit_block));
    apb.write_ok(copy + AMAP_RANGE_LOCAL_OFS, 32'(new_local));
    apb.write_ok(copy + AMAP_RANGE_CTRL_OFS, 32'h1);

    // a write still in a socket, on the link or in the home's REQ buffer may be decoded under either copy
    for (int p = 0; p < 3; p++)
      drained[p] = cmd_q[p].size() == 0 && req_txq[p].size() == 0 && req_removed(p) == arrivals[p];
    order_epoch_begin();
    expect_command(CMD_EPOCH_SWITCH, 16'd0);
    order_epoch_end();
  end
  foreach (tag_copy[t])
    if (!drained[tag_copy[t] / 10]) tag_copy[t] = MOVE_EITHER + 10 * (tag_copy[t] / 10);

  // writes decoded under the new copy; reads from port 6 meanwhile
  for (int k = 0; k < 4; k++)
    for (int p = 0; p < 3; p++) begin
      int i;
      i = p * 4 + k;
      post(p, x[i], pattern(next_tag), k % 2);
      tag_copy[next_tag] = MOVE_NEW + 10 * p;
      tag_line[next_tag] = i;
      last_tag[i] = next_tag;
      next_tag++;
    end
  for (int i = 0; i < MOVE_LINES; i++) do_op(6, OP_NC_READ, x[i]);
  wait_cycles(200);
  link_cfg[0].rsp_hold = 0;
  for (int p = 0; p < 3; p++) do_op(p, OP_FLUSH, L(0));
  wait_quiet(8'h47);
  drain_memory();
  move_watch = 0;

  // every AXI write of a moved line went to its old or its new place, by the copy that decoded it
  old_writes = 0;
  new_writes = 0;
  foreach (move_w_tag[k]) begin
    int t;
    int i;
    longint rel;
    t = move_w_tag[k];
    if (!tag_line.exists(t)) continue;
    i = tag_line[t];
    rel = longint'(x[i]) - map_base_block * BLOCK_LINES;
    if (move_w_line[k] == rel + old_local * BLOCK_LINES) begin
      old_writes++;
      if (tag_copy[t] % 10 == MOVE_NEW)
        tb_error($sformatf("write %0d sent after the switch went to the old place of line %h", t, x[i]));
    end else if (move_w_line[k] == rel + new_local * BLOCK_LINES) begin
      new_writes++;
      if (tag_copy[t] % 10 == MOVE_OLD)
        tb_error($sformatf("write %0d decoded before the switch went to the new place of line %h", t, x[i]));
    end else tb_error($sformatf("write %0d of line %h went to local line %h", t, x[i], move_w_line[k]));
  end
  $display("%0d AXI writes of moved lines checked, %0d at the old place and %0d at the new", move_w_tag.size(),
           old_writes, new_writes);
  if (old_writes == 0 || new_writes == 0) tb_error("the move did not see writes under both copies");

  // the new place holds the last write of each line, and a read from another port returns it
  map_local_block = new_local;
  map_alt_local_block = -1;
  for (int i = 0; i < MOVE_LINES; i++) begin
    unchecked.delete(longint'(x[i]));
    golden_set(x[i], mem_read(sys_to_local(x[i])));
    if (tag_of(mem_read(sys_to_local(x[i]))) != last_tag[i])
      tb_error($sformatf("line %h holds write %0d at its new place, expected %0d", x[i],
                         tag_of(mem_read(sys_to_local(x[i]))), last_tag[i]));
    op_wait(5, OP_NC_READ, x[i]);
    if (tag_of(read_value[5][longint'(x[i])]) != last_tag[i])
      tb_error($sformatf("read of line %h returned write %0d, expected %0d", x[i],
                         tag_of(read_value[5][longint'(x[i])]), last_tag[i]));
  end
endtask

task automatic t_epoch_move();
  configure_map();
  accept_gap_start();
  for (int round = 0; round < 4; round++) begin
    if (round == 2) enter_directed();
    move_round(round, 3 + round);
  end
  // the moved map serves coherent traffic
  random_knobs(40, 0);
  wait_cycles(3000);
  accept_gap_check();
endtask

// socket removal: the caller stops the socket's own stimulus first
task automatic remove_socket(int p);
  logic [31:0] v;
  bit refused;
  longint start;

  // the socket must have sent its commands, since it sends nothing once its flush has begun
  start = cycle;
  while (cmd_q[p].size() > 0 && cycle - start < 1000) @(posedge clk);
  if (cmd_q[p].size() > 0) tb_error($sformatf("port %0d still has commands to send before its removal", p));
  socket_remove_begin(p);
  run_command(CMD_REMOVE_SOCKET, 16'(port_socket[p]), refused);
  if (refused) tb_error($sformatf("removal of socket %0d refused", port_socket[p]));
  apb.read_ok(REG_SOCKET_EN, v);
  if (v[port_socket[p]]) tb_error($sformatf("SOCKET_EN %h still has socket %0d after its removal", v, port_socket[p]));
  if (outst[p].size() != 0)
    tb_error($sformatf("port %0d has %0d requests outstanding after its removal", p, outst[p].size()));
  socket_removed(p);
endtask

task automatic add_socket_back(int p);
  logic [31:0] v;
  socket_added(p);
  add_socket(port_socket[p]);
  apb.read_ok(REG_SOCKET_EN, v);
  if (!v[port_socket[p]]) tb_error($sformatf("SOCKET_EN %h without socket %0d after adding it", v, port_socket[p]));
endtask

// a removed socket's requests are answered with errors and a posted write is dropped
task automatic removed_requests(int p, longint base);
  op_wait(p, OP_LOAD, L(base));
  op_wait(p, OP_RD_EXCL, L(base + 1));
  op_wait(p, OP_NC_READ, L(base + 2));
  do_nc_write(p, L(base + 3), pattern(77), '1, 0, 1);
  do_nc_write(p, L(base + 4), pattern(78), '1, 1, 1);
  do_atomic(p, addr_of(L(base + 5)), AOP_ADD, 1, 64'd1);
  do_op(p, OP_FENCE, L(base));
  do_op(p, OP_FLUSH, L(base));
  wait_quiet(1 << p);
  if (holds(p, L(base)) || holds(p, L(base + 1))) tb_error($sformatf("removed port %0d was granted a line", p));
endtask

// removal under traffic from the other sockets, then the socket is added back in the same mode
task automatic removal_round(int p, longint base, bit late_lines);
  longint probes;
  int late;
  sock_cfg[p].random_en = 0;

  // reads in flight at the command; a line granted after the flush-cache probe would be kept
  late = flush_late_grants[p];
  if (late_lines) begin
    sock_cfg[p].flush_keep_late = 1;
    sock_cfg[(p + 1) % NUM_PORTS].probe_delay_max = 60;
    for (int i = 0; i < 4; i++) begin
      sock_cfg[(p + 1) % NUM_PORTS].random_en = 0;
      store_wait((p + 1) % NUM_PORTS, L(base + 40 + i), 3300 + i);
    end
    for (int i = 0; i < 4; i++) do_op(p, OP_RD_EXCL, L(base + 40 + i));
    wait_cycles(3);
  end
  remove_socket(p);
  if (late_lines) begin
    sock_cfg[p].flush_keep_late = 0;
    sock_cfg[(p + 1) % NUM_PORTS].probe_delay_max = 0;
    sock_cfg[(p + 1) % NUM_PORTS].random_en = 1;
  end

  // Reads allocated before the command complete before the flush-cache probe, so none is granted
  // after it in any mode. The flush writes the lines back, and none may reach memory poisoned.
  if (late_lines) begin
    drain_memory();
    late = flush_late_grants[p] - late;
    $display("port %0d was granted %0d lines after its flush-cache probe", p, late);
    if (late != 0) tb_error($sformatf("port %0d was granted %0d lines after its flush-cache probe", p, late));
    for (int i = 0; i < 4; i++) begin
      if (mem_poison.exists(sys_to_local(L(base + 40 + i))))
        tb_error($sformatf("line %h read by the removed socket before the command was written poisoned",
                           L(base + 40 + i)));
      op_wait(7, OP_NC_READ, L(base + 40 + i));
    end
  end

  // nothing probes it while it is out
  probes = stat_prb_port[p];
  removed_requests(p, base);
  wait_cycles(500);
  if (stat_prb_port[p] != probes) tb_error($sformatf("port %0d was probed after its removal", p));

  add_socket_back(p);
  sock_cfg[p].random_en = 1;
  wait_cycles(1500);
endtask

// port 7 carries no random traffic, so that its reads can be waited for
task automatic removal_knobs();
  random_knobs(40, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].w_fence = 2;
    sock_cfg[p].w_flush = 2;
    link_cfg[p].credit_pct = 70;
  end
  sock_cfg[7].random_en = 0;
endtask

task automatic t_remove_broadcast();
  configure_map();
  removal_knobs();
  wait_cycles(1500);
  removal_round(5, 2000, 0);
  removal_round(0, 2100, 0);
endtask

task automatic t_remove_directed();
  configure_map();
  enter_directed();
  removal_knobs();
  wait_cycles(1500);
  removal_round(5, 2000, 1);
  removal_round(2, 2100, 0);
  removal_round(0, 2200, 1);
endtask

// a removal command is refused while warm-up runs; a socket lost in warm-up ends it in broadcast mode
task automatic t_remove_warmup();
  logic [31:0] v;
  logic [1:0] mode;
  bit ok;
  configure_map();
  removal_knobs();
  wait_cycles(1000);
  sock_cfg[7].random_en = 0;
  wait_quiet(8'h80);
  sock_cfg[7].flush_hold = 1;
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  wait_cycles(300);

  apb.write_ok(REG_CMD, {16'd6, 12'd0, CMD_REMOVE_SOCKET});
  apb.read_ok(REG_CMD_STATUS, v);
  if (!v[CMDST_REFUSED_BIT]) tb_error("socket removal accepted while warm-up runs");
  apb.write_ok(REG_CMD, {16'd6, 12'd0, CMD_ADD_SOCKET});
  apb.read_ok(REG_CMD_STATUS, v);
  if (!v[CMDST_REFUSED_BIT]) tb_error("socket addition accepted while warm-up runs");

  // socket 7 has answered every flush write-back but holds its flush done; its link drops
  socket_remove_begin(7);
  link_down[7] = 1;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  if (!ok) tb_error("warm-up still busy after a socket was lost");
  read_mode(mode);
  if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d after a socket was lost in warm-up, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  apb.poll(REG_SOCKET_EN, 32'hff, 32'h7f, 20000, ok);
  if (!ok) begin
    apb.read_ok(REG_SOCKET_EN, v);
    tb_error($sformatf("SOCKET_EN %h after socket 7 was lost, expected 7f", v));
  end
  socket_removed(7);
  sock_cfg[7].flush_hold = 0;
  wait_cycles(1000);

  // back up, added in broadcast mode, then warm-up runs to directed with all eight
  link_down[7] = 0;
  wait_cycles(50);
  removed_requests(7, 2300);
  add_socket_back(7);
  sock_cfg[7].random_en = 1;
  wait_cycles(1000);
  enter_directed();
  wait_cycles(2000);
endtask

// a socket that owns dirty lines loses its link in directed mode: it is removed without flush and
// the lines it owned are written poisoned; back up, it is added again
task automatic t_removal_lost_directed();
  localparam int P = 4;
  logic [31:0] v;
  bit ok;
  longint held[$];
  configure_map();
  enter_directed();
  removal_knobs();
  wait_cycles(1000);

  // only the lines below are left in its cache, so no other request can meet the loss
  sock_cfg[P].random_en = 0;
  wait_quiet(1 << P);
  cache_keys(P, held);
  foreach (held[i]) do_op(P, OP_EVICT, lineaddr_t'(held[i]));
  wait_quiet(1 << P);

  // four lines it owns dirty and four it shares with socket 7, which fill its cache without evictions;
  // a line the filter lists it as owner of is poisoned even when clean, so shared lines are the clean case
  for (int i = 0; i < 4; i++) store_wait(P, L(2600 + i), 7600 + i);
  for (int i = 4; i < 8; i++) begin
    op_wait(7, OP_LOAD, L(2600 + i));
    op_wait(P, OP_LOAD, L(2600 + i));
  end

  // its last acknowledgments must have reached the home, or the loss would have a transaction to end
  wait_ports(1 << P);
  socket_remove_begin(P);
  link_down[P] = 1;
  apb.poll(REG_SOCKET_EN, 32'h1 << port_socket[P], 32'h0, 20000, ok);
  if (!ok) tb_error($sformatf("socket %0d still enabled after its link fell", port_socket[P]));
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  if (!ok) tb_error("removal without flush still busy");
  socket_removed(P);
  drain_memory();

  // dirty lines poisoned, shared ones read from memory unpoisoned
  for (int i = 0; i < 8; i++) begin
    lineaddr_t x;
    x = L(2600 + i);
    if (i < 4 && !mem_poison.exists(sys_to_local(x)))
      tb_error($sformatf("line %h owned by the lost socket was not written poisoned", x));
    if (i >= 4 && mem_poison.exists(sys_to_local(x)))
      tb_error($sformatf("shared line %h of the lost socket was written poisoned", x));
    op_wait(7, OP_NC_READ, x);
  end
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_LINK_DOWN) tb_error($sformatf("error code %0d after a link fell, expected ERR_LINK_DOWN", v[3:0]));

  // a store keeps the poison of the line it was merged into, so the write-back stays poisoned
  for (int i = 0; i < 4; i++) store_wait(7, L(2600 + i), 7700 + i);
  for (int i = 0; i < 4; i++) do_op(7, OP_EVICT, L(2600 + i));
  wait_quiet(1 << 7);
  drain_memory();
  for (int i = 0; i < 4; i++)
    if (!mem_poison.exists(sys_to_local(L(2600 + i))))
      tb_error($sformatf("line %h written back unpoisoned after a store to its poisoned copy", L(2600 + i)));
  link_down[P] = 0;
  wait_cycles(50);
  removed_requests(P, 2700);
  add_socket_back(P);
  for (int i = 0; i < 8; i++) op_wait(P, OP_LOAD, L(2600 + i));
  sock_cfg[P].random_en = 1;
  wait_cycles(1500);
endtask

// a socket is removed while it owns dirty lines and has atomics pending
task automatic dirty_atomics_round(int p, longint base);
  int holder;
  holder = (p + 3) % NUM_PORTS;
  sock_cfg[p].random_en = 0;
  sock_cfg[holder].random_en = 0;
  wait_quiet((1 << p) | (1 << holder));

  for (int i = 0; i < 8; i++) store_wait(p, L(base + i), 7000 + i);
  for (int i = 0; i < 4; i++) store_wait(holder, L(base + 16 + i), 7100 + i);

  // slow answers and slow memory keep the atomics pending through the removal
  sock_cfg[p].max_outst = 16;
  sock_cfg[holder].probe_delay_max = 40;
  mem_cfg.rd_lat_min = 100;
  mem_cfg.rd_lat_max = 200;
  for (int i = 0; i < 4; i++) do_atomic(p, addr_of(L(base + 16 + i)) + 8 * i, 3'(i), 1, 64'h1111_0000 + i, 64'h77);
  do_atomic(p, addr_of(L(base + 0)) + 4, AOP_ADD, 0, 64'd5);
  do_atomic(p, addr_of(L(base + 1)), AOP_CAS, 1, pattern(7001)[63:0], 64'h2222);
  do_atomic(p, addr_of(L(base + 24)), AOP_SWAP, 1, 64'h3333);
  do_atomic(p, addr_of(L(base + 25)), AOP_XOR, 0, 64'hff);
  wait_cycles(12);
  if (outst[p].size() == 0) tb_error("no atomic was pending when the removal began");
  $display("port %0d has %0d requests outstanding as its removal begins", p, outst[p].size());
  remove_socket(p);
  sock_cfg[p].max_outst = 6;
  sock_cfg[holder].probe_delay_max = 0;
  mem_cfg.rd_lat_min = 8;
  mem_cfg.rd_lat_max = 40;
  sock_cfg[holder].random_en = 1;

  // the flush wrote every dirty line back unpoisoned, and the atomics' results are in memory
  drain_memory();
  for (int i = 0; i < 26; i++) begin
    lineaddr_t x;
    x = L(base + i);
    if (i >= 8 && i < 16 || i >= 20 && i < 24) continue;
    if (mem_poison.exists(sys_to_local(x))) tb_error($sformatf("line %h was written poisoned", x));
    op_wait(7, OP_NC_READ, x);
  end
  removed_requests(p, base + 32);
  add_socket_back(p);
  sock_cfg[p].random_en = 1;
  wait_cycles(1000);
endtask

task automatic t_remove_dirty_atomics();
  string mode;
  if (!$value$plusargs("MODE=%s", mode)) mode = "directed";
  configure_map();
  if (mode == "directed") enter_directed();
  removal_knobs();
  wait_cycles(1000);
  dirty_atomics_round(5, 3000);
  dirty_atomics_round(1, 3100);
endtask

// a socket added in broadcast and in directed mode is probed, served and listed from then on
task automatic t_add_socket();
  longint probes;
  configure_map();
  removal_knobs();
  wait_cycles(1000);
  for (int round = 0; round < 2; round++) begin
    int p;
    p = 6 - round;
    sock_cfg[p].random_en = 0;
    remove_socket(p);
    wait_cycles(300);
    add_socket_back(p);
    probes = stat_prb_port[p];
    for (int i = 0; i < 8; i++) store_wait(p, L(2500 + round * 64 + i), 7500 + i);
    for (int i = 0; i < 8; i++) op_wait(7, OP_LOAD, L(2500 + round * 64 + i));
    if (stat_prb_port[p] == probes) tb_error($sformatf("port %0d was not probed after it was added", p));
    sock_cfg[p].random_en = 1;
    wait_cycles(1500);
    if (round == 0) enter_directed();
  end
endtask

task automatic run_order_test(string name, output bit found);
  found = 1;
  if (!$value$plusargs("ORDER_CHECKS=%d", order_checks)) order_checks = 1;
  case (name)
    "order_posted": t_order_posted();
    "order_random": t_order_random();
    "order_evict_deadlock": t_order_evict_deadlock();
    "flush_alone": t_flush_alone();
    "epoch_fence": t_epoch_fence();
    "epoch_move": t_epoch_move();
    "epoch_double": t_epoch_double();
    "epoch_hold_limit": t_epoch_hold_limit();
    "removal_broadcast": t_remove_broadcast();
    "removal_directed": t_remove_directed();
    "removal_warmup": t_remove_warmup();
    "removal_lost_directed": t_removal_lost_directed();
    "removal_dirty_atomics": t_remove_dirty_atomics();
    "add_socket": t_add_socket();
    default: begin
      found = 0;
      order_checks = 0;
    end
  endcase
endtask
