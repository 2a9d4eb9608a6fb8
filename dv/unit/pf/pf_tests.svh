// probe-filter unit tests, included in tb_pf

longint done_cycle[TRK_N];

always @(posedge clk) begin
  if (rst_n && pf_upd_done_valid) done_cycle[pf_upd_done_tid] = cycle;
end

function automatic void check_way(int got, int want, string what);
  if (got != want) tb_error($sformatf("%s: way %0d, expected %0d", what, got, want));
endfunction

// an entry with the given number of holders
function automatic void entry_with(int holders_wanted, int seed_value, output logic [1:0] state,
                                   output logic [PFE_OWNER_W-1:0] owner,
                                   output logic [PFE_SHARERS_W-1:0] sharers);
  owner = seed_value % NUM_SOCKETS;
  sharers = '0;
  if (holders_wanted == 1) begin
    state = (seed_value % 2) ? PFS_EM : PFS_S;
    if (state == PFS_S) begin
      sharers[owner] = 1'b1;
      owner = '0;
    end
    return;
  end
  if (seed_value % 2) begin
    state = PFS_O;
    for (int k = 1; k < holders_wanted; k++) sharers[(int'(owner) + k) % NUM_SOCKETS] = 1'b1;
  end else begin
    state = PFS_S;
    for (int k = 0; k < holders_wanted; k++) sharers[(int'(owner) + k) % NUM_SOCKETS] = 1'b1;
    owner = '0;
  end
endfunction

task automatic fill_set(int set, longint tag_base, int holder_count[PF_WAYS], int tid);
  int w;
  logic [1:0] st;
  logic [PFE_OWNER_W-1:0] ow;
  logic [PFE_SHARERS_W-1:0] sh;
  for (int i = 0; i < PF_WAYS; i++) begin
    entry_with(holder_count[i], i + set, st, ow, sh);
    install(tid, make_line(set, tag_base + i), st, ow, sh, w);
    check_way(w, i, $sformatf("fill of set %0d", set));
  end
endtask

// flip stored bits of the word that the update completed in cycle done_at wrote
task automatic inject(longint done_at, int bit_a, int bit_b);
  int flips_before;
  flips_before = pf_inject_pkg::flips;
  pf_inject_pkg::stamp = done_at - 1;
  pf_inject_pkg::bit_a = bit_a;
  pf_inject_pkg::bit_b = bit_b;
  pf_inject_pkg::armed = 1'b1;
  repeat (2) @(posedge clk);
  pf_inject_pkg::armed = 1'b0;
  if (pf_inject_pkg::flips != flips_before + 1) begin
    tb_error($sformatf("error injection reached %0d RAMs", pf_inject_pkg::flips - flips_before));
  end
endtask

// lookups, updates and the lowest free way
task automatic test_basic();
  int w;
  lline_t a;
  logic [1:0] st;
  logic [PFE_OWNER_W-1:0] ow;
  logic [PFE_SHARERS_W-1:0] sh;
  ev_ok_pct = -1;
  a = make_line(3, 100);
  lookup(0, a);
  if (rsp_got[0].result != PFR_MISS) tb_error("lookup of an empty filter did not miss");
  install(1, a, PFS_EM, 3'd2, 8'h00, w);
  check_way(w, 0, "first line of a set");
  lookup(2, a);
  if (rsp_got[2].result != PFR_HIT) tb_error("installed line did not hit");
  install(3, make_line(3, 101), PFS_S, '0, 8'h0c, w);
  check_way(w, 1, "second line of a set");

  // hit through an allocating lookup reserves nothing
  lookup(4, a, 1'b1);
  update(4, a, 0, PFS_O, 3'd5, 8'h81);
  lookup(4, a);
  lookup(5, a, 1'b1);
  update(5, a, 0, PFS_I, '0, '0);
  lookup(5, a);
  if (rsp_got[5].result != PFR_MISS) tb_error("invalidated line still hits");
  install(6, make_line(3, 102), PFS_O, 3'd1, 8'h30, w);
  check_way(w, 0, "reuse of an invalidated way");

  // every set of every bank, every state
  for (int s = 0; s < PF_SETS; s++) begin
    random_entry(st, ow, sh);
    install(s % (TRK_N - EV_TIDS), make_line(s, 700 + s), st, ow, sh, w);
  end
  for (int s = 0; s < PF_SETS; s++) begin
    lookup(s % (TRK_N - EV_TIDS), make_line(s, 700 + s));
    lookup(s % (TRK_N - EV_TIDS), make_line(s, 900 + s));
  end

  // tags that differ in the top bit only
  install(7, make_line(11, 1), PFS_EM, 3'd3, '0, w);
  lookup(7, make_line(11, 1 | (longint'(1) << (TAG_W - 1))));
  if (rsp_got[7].result != PFR_MISS) tb_error("top tag bit ignored in the match");
endtask

// victim choice, R1, reservations, disabled ways and replay
task automatic test_evict();
  int holder_count[PF_WAYS];
  int set;
  int ev0;
  int ev1;
  int w;
  lline_t victim0;
  lline_t victim1;
  lline_t victim2;
  lline_t newcomer[4];
  ev_ok_pct = -1;
  bie_ev_ok <= 1'b1;
  set = 5 % PF_SETS;
  for (int i = 0; i < PF_WAYS; i++) holder_count[i] = 2 + (i % 3);
  holder_count[9]  = 1;
  holder_count[12] = 1;
  fill_set(set, 300, holder_count, 0);
  for (int i = 0; i < 4; i++) newcomer[i] = make_line(set, 400 + i);

  // fewest holders, lowest way on a tie
  lookup(1, newcomer[0], 1'b1);
  expect_rsp(1, PFR_EVICT, 9, "first victim");
  victim0 = rsp_got[1].ev_lline;
  ev0 = TRK_N - 1;

  // the reserved victim still matches its own line
  lookup(ev0, victim0);
  expect_rsp(ev0, PFR_HIT, 9, "lookup of a reserved victim");

  // the reserved way is skipped by the next miss
  lookup(2, newcomer[1], 1'b1);
  expect_rsp(2, PFR_EVICT, 12, "second victim");
  victim1 = rsp_got[2].ev_lline;
  ev1 = TRK_N - 2;

  // no eviction room
  @(posedge clk);
  bie_ev_ok <= 1'b0;
  lookup(3, newcomer[2], 1'b1);
  expect_rsp(3, PFR_REPLAY, -1, "miss without eviction room");
  bie_ev_ok <= 1'b1;

  // disabled ways are never victims
  lookup(3, newcomer[2], 1'b1);
  expect_rsp(3, PFR_EVICT, 0, "third victim");
  lookup(TRK_N - 3, rsp_got[3].ev_lline);
  update(TRK_N - 3, rsp_got[3].ev_lline, 0, PFS_I, '0, '0);
  update(3, newcomer[2], 0, PFS_S, '0, 8'h03);
  @(posedge clk);
  rcfg_way_en <= ~(16'h0001 | (16'h0001 << 3));
  @(posedge clk);
  lookup(4, newcomer[3], 1'b1);
  expect_rsp(4, PFR_EVICT, 6, "victim with ways 0 and 3 disabled");
  victim2 = rsp_got[4].ev_lline;
  @(posedge clk);
  rcfg_way_en <= '1;
  @(posedge clk);

  // every usable way reserved
  rcfg_way_en <= (16'h0001 << 9) | (16'h0001 << 12) | (16'h0001 << 6);
  @(posedge clk);
  lookup(5, make_line(set, 450), 1'b1);
  expect_rsp(5, PFR_REPLAY, -1, "all usable ways reserved");

  // a disabled way still matches
  lookup(5, make_line(set, 301));
  expect_rsp(5, PFR_HIT, 1, "hit in a disabled way");
  @(posedge clk);
  rcfg_way_en <= '1;
  @(posedge clk);

  // eviction completes: the way goes invalid, yet stays reserved for its waiter
  update(ev0, victim0, 9, PFS_I, '0, '0);
  lookup(ev0, victim0);
  expect_rsp(ev0, PFR_MISS, -1, "evicted victim");
  lookup(5, make_line(set, 451), 1'b1);
  if ((rsp_got[5].result == PFR_MISS) && (rsp_got[5].way == 9)) tb_error("reserved invalid way reused");
  expect_rsp(5, PFR_EVICT, 0, "miss while an invalid way is reserved");
  lookup(TRK_N - 3, rsp_got[5].ev_lline);
  update(TRK_N - 3, rsp_got[5].ev_lline, 0, PFS_I, '0, '0);

  // a waiter that gives its way up leaves it free
  update(5, make_line(set, 451), 0, PFS_I, '0, '0);
  lookup(6, make_line(set, 460), 1'b1);
  expect_rsp(6, PFR_MISS, 0, "free way after an eviction");
  update(6, make_line(set, 460), 0, PFS_S, '0, 8'h44);

  // waiters write their reserved ways
  update(1, newcomer[0], 9, PFS_EM, 3'd4, '0);
  lookup(1, newcomer[0]);
  expect_rsp(1, PFR_HIT, 9, "line after its eviction");
  lookup(ev1, victim1);
  update(ev1, victim1, 12, PFS_I, '0, '0);
  update(2, newcomer[1], 12, PFS_O, 3'd0, 8'hf0);
  lookup(2, newcomer[1]);
  expect_rsp(2, PFR_HIT, 12, "second waiter");
  lookup(TRK_N - 4, victim2);
  update(TRK_N - 4, victim2, 6, PFS_I, '0, '0);
  update(4, newcomer[3], 6, PFS_S, '0, 8'h03);
  lookup(4, newcomer[3]);
  expect_rsp(4, PFR_HIT, 6, "third waiter");

  // a way reserved and then disabled is still written and matched
  lookup(7, make_line(6 % PF_SETS, 10), 1'b1);
  w = rsp_got[7].way;
  @(posedge clk);
  rcfg_way_en <= ~(16'h0001 << w);
  @(posedge clk);
  update(7, make_line(6 % PF_SETS, 10), w, PFS_EM, 3'd6, '0);
  lookup(7, make_line(6 % PF_SETS, 10));
  expect_rsp(7, PFR_HIT, w, "line in a way disabled after its reservation");
  lookup(8, make_line(6 % PF_SETS, 11), 1'b1);
  if (rsp_got[8].way == w) tb_error("disabled way allocated");
  update(8, make_line(6 % PF_SETS, 11), rsp_got[8].way, PFS_I, '0, '0);
  @(posedge clk);
  rcfg_way_en <= '1;
endtask

// clear sweep: its length, no acceptance meanwhile, every set empty afterwards
task automatic test_clear();
  int w;
  logic [1:0] st;
  logic [PFE_OWNER_W-1:0] ow;
  logic [PFE_SHARERS_W-1:0] sh;
  ev_ok_pct = -1;
  for (int s = 0; s < PF_SETS; s++) begin
    for (int i = 0; i < 3; i++) begin
      random_entry(st, ow, sh);
      install(i, make_line(s, 50 + i), st, ow, sh, w);
    end
  end
  drain();
  @(posedge clk);
  rcfg_pf_clear <= 1'b1;
  @(posedge clk);
  rcfg_pf_clear <= 1'b0;

  // offered during the sweep, taken after it
  send(PFOP_LOOKUP, 0, make_line(0, 50));
  send(PFOP_LOOKUP_ALLOC, 1, make_line(1, 51));
  wait_rsp(0, BANK_SETS + 100);
  wait_rsp(1, BANK_SETS + 100);
  expect_rsp(0, PFR_MISS, -1, "lookup after the clear");
  expect_rsp(1, PFR_MISS, 0, "allocation after the clear");
  update(1, make_line(1, 51), 0, PFS_I, '0, '0);
  for (int s = 0; s < PF_SETS; s++) begin
    lookup(2, make_line(s, 52), 1'b1);
    expect_rsp(2, PFR_MISS, 0, "allocation in a cleared set");
    update(2, make_line(s, 52), 0, PFS_I, '0, '0);
  end
  clear_filter();
  clear_filter();
  lookup(3, make_line(2, 52));
  expect_rsp(3, PFR_MISS, -1, "lookup after two clears");

  // a transaction that looked up before a clear writes nothing after it, and frees its way
  lookup(4, make_line(3, 60), 1'b1);
  expect_rsp(4, PFR_MISS, 0, "allocation before a clear");
  clear_filter();
  update(4, make_line(3, 60), 0, PFS_EM, 3'd2, '0);
  if (stale_updates != 1) tb_error($sformatf("%0d updates dropped after the clear, expected 1", stale_updates));
  lookup(5, make_line(3, 60), 1'b1);
  expect_rsp(5, PFR_MISS, 0, "line written by an update older than the clear");
  update(5, make_line(3, 60), 0, PFS_EM, 3'd2, '0);
  lookup(6, make_line(3, 60));
  expect_rsp(6, PFR_HIT, 0, "line written after its own lookup");
endtask

// same-set stall, bank order, reservations seen by the next lookup, stale reads
task automatic test_order();
  int w;
  int s;
  int t;
  ev_ok_pct = -1;
  for (int i = 0; i < 6; i++) install(i, make_line(2, 20 + i), PFS_EM, i[2:0], '0, w);
  for (int i = 0; i < 3; i++) install(i, make_line(6 % PF_SETS, 20 + i), PFS_S, '0, 8'h0f, w);
  for (int i = 0; i < 3; i++) install(i, make_line(3, 20 + i), PFS_S, '0, 8'h01, w);

  // one burst: four of set 2, two of set 6 (same bank), two of set 3
  for (int i = 0; i < 4; i++) send(PFOP_LOOKUP, i, make_line(2, 20 + i));
  send(PFOP_LOOKUP, 4, make_line(6 % PF_SETS, 20));
  send(PFOP_LOOKUP, 5, make_line(3, 21));
  send(PFOP_LOOKUP, 6, make_line(6 % PF_SETS, 22));
  send(PFOP_LOOKUP, 7, make_line(3, 99));
  for (int i = 0; i < 8; i++) wait_rsp(i);

  // back-to-back allocations in one set take different ways
  for (int i = 0; i < 6; i++) send(PFOP_LOOKUP_ALLOC, i, make_line(9, 40 + i));
  for (int i = 0; i < 6; i++) begin
    wait_rsp(i);
    expect_rsp(i, PFR_MISS, i, "burst of allocations in one set");
  end
  for (int i = 0; i < 6; i++) send(PFOP_UPDATE, i, make_line(9, 40 + i), i, PFS_EM, i[2:0], '0);
  for (int i = 0; i < 6; i++) wait_done(i);

  // updates racing lookups of the same set, in both orders
  for (int r = 0; r < 40; r++) begin
    s = (r % 2) ? 9 : 2;
    t = r % 6;
    send(PFOP_UPDATE, t, make_line(s, ((s == 9) ? 40 : 20) + t), t, PFS_S, '0, 8'h11 << (r % 4));
    send(PFOP_LOOKUP_ALLOC, 6 + (r % 4), make_line(s, 200 + r));
    send(PFOP_LOOKUP, 10, make_line(s, ((s == 9) ? 40 : 20) + ((t + 1) % 6)));
    wait_done(t);
    wait_rsp(6 + (r % 4));
    wait_rsp(10);
    if (rsp_got[6 + (r % 4)].result inside {PFR_MISS, PFR_EVICT}) begin
      send(PFOP_UPDATE, 6 + (r % 4), make_line(s, 200 + r), rsp_got[6+(r%4)].way, PFS_I, '0, '0);
      wait_done(6 + (r % 4));
    end
  end
endtask

// one op per cycle when the banks take turns
task automatic test_throughput();
  longint first;
  longint last;
  longint n0;
  int ops;
  ev_ok_pct = -1;
  gap_pct = 0;
  ops = TRK_N - EV_TIDS;
  for (int round = 0; round < 8; round++) begin
    n0 = accepted;
    for (int i = 0; i < ops; i++) begin
      if ((round % 2) && (i % 2)) send(PFOP_UPDATE, i, make_line(i % PF_SETS, 60 + round), 0, PFS_I, '0, '0);
      else send(PFOP_LOOKUP, i, make_line(i % PF_SETS, 60 + round));
    end
    while (accepted == n0) @(posedge clk);
    first = cycle;
    while (accepted < n0 + ops) @(posedge clk);
    last = cycle;
    if (last - first > ops) begin
      tb_error($sformatf("round %0d: %0d ops took %0d cycles to accept", round, ops, last - first));
    end
    drain();
  end
endtask

// single-bit correction and double-bit detection
task automatic test_ecc();
  int w;
  int set;
  int holder_count[PF_WAYS];
  lline_t a;
  lline_t b;
  ev_ok_pct = -1;
  set = 9 % PF_SETS;
  a = make_line(set, 500);
  install(1, a, PFS_O, 3'd2, 8'h11, w);
  for (int k = 0; k < 7; k++) begin
    int bit_index;
    int bit_list[7];
    bit_list = '{3, 9, 11, 12, PFE_TAG_LSB + 2, PFE_TAG_LSB + TAG_W - 1, PFE_TAG_LSB + TAG_W + 3};
    bit_index = bit_list[k];
    update(1, a, w, PFS_O, 3'd2, 8'h11 << (k % 3));
    inject(done_cycle[1], bit_index, -1);
    soft_err[set][w] = 1'b1;
    lookup(2, a);
    expect_rsp(2, PFR_HIT, w, $sformatf("hit with bit %0d flipped", bit_index));
    lookup(2, a);
  end
  update(1, a, w, PFS_EM, 3'd7, '0);
  lookup(2, a);

  // corrected error in another way of the set
  install(3, make_line(set, 501), PFS_S, '0, 8'h06, w);
  inject(done_cycle[3], 5, -1);
  soft_err[set][w] = 1'b1;
  lookup(4, make_line(set, 777));
  lookup(4, a);
  update(3, make_line(set, 501), w, PFS_S, '0, 8'h06);

  // uncorrectable error: reported, and the way is never allocated
  set = 10 % PF_SETS;
  b = make_line(set, 600);
  install(5, b, PFS_EM, 3'd1, '0, w);
  check_way(w, 0, "first line of the ECC set");
  inject(done_cycle[5], 2, PFE_TAG_LSB + 1);
  hard_err[set][0] = 1'b1;
  lookup(6, make_line(set, 601), 1'b1);
  expect_rsp(6, PFR_MISS, 1, "allocation beside an uncorrectable way");
  if (!rsp_got[6].uerr) tb_error("uncorrectable error not reported");
  update(6, make_line(set, 601), 1, PFS_S, '0, 8'hff);
  for (int i = 2; i < PF_WAYS; i++) begin
    install(6, make_line(set, 600 + i), PFS_S, '0, 8'h03, w);
    check_way(w, i, "fill beside an uncorrectable way");
  end
  lookup(7, make_line(set, 650), 1'b1);
  if (rsp_got[7].way == 0) tb_error("uncorrectable way chosen as victim");
  expect_rsp(7, PFR_EVICT, 2, "victim beside an uncorrectable way");
  lookup(TRK_N - 1, rsp_got[7].ev_lline);
  update(TRK_N - 1, rsp_got[7].ev_lline, 2, PFS_I, '0, '0);
  update(7, make_line(set, 650), 2, PFS_I, '0, '0);

  // rewriting the way removes the error
  update(5, b, 0, PFS_I, '0, '0);
  lookup(8, make_line(set, 651), 1'b1);
  expect_rsp(8, PFR_MISS, 0, "allocation after the bad way was rewritten");
  if (rsp_got[8].uerr) tb_error("uncorrectable error reported after the rewrite");
  update(8, make_line(set, 651), 0, PFS_I, '0, '0);
endtask

// random streams with per-line exclusion, evictions, replays and eviction backpressure
bit line_busy[lline_t];
lline_t pool[$];
int agent_ops = 60;

task automatic run_eviction(int evt, lline_t v);
  while (line_busy[v] && !stop_agents) @(posedge clk);
  line_busy[v] = 1'b1;
  repeat ($urandom_range(6)) @(posedge clk);
  lookup(evt, v);
  if (rsp_got[evt].result == PFR_HIT) update(evt, v, rsp_got[evt].way, PFS_I, '0, '0);
  line_busy[v] = 1'b0;
  ev_tid_q.push_back(evt);
  ev_free++;
endtask

task automatic agent(int tid);
  lline_t l;
  rsp_t r;
  bit alloc;
  logic [1:0] st;
  logic [PFE_OWNER_W-1:0] ow;
  logic [PFE_SHARERS_W-1:0] sh;
  agents_running++;
  for (int n = 0; (n < agent_ops) && !stop_agents; n++) begin
    forever begin
      l = pool[$urandom_range(pool.size() - 1)];
      if (!line_busy[l] || stop_agents) break;
      @(posedge clk);
    end
    line_busy[l] = 1'b1;
    repeat ($urandom_range(3)) @(posedge clk);
    alloc = ($urandom_range(99) < 80);
    lookup(tid, l, alloc);
    r = rsp_got[tid];

    // a replayed lookup is repeated, and one refused eviction room only once it is granted a unit
    while ((r.result == PFR_REPLAY) && !stop_agents) begin
      int waited;
      waited = 0;
      @(posedge clk);
      while (pf_room_wait[tid] && !stop_agents && (waited < 20000)) begin
        @(posedge clk);
        waited++;
      end
      if (pf_room_wait[tid] && !stop_agents) tb_error($sformatf("tid %0d waited 20000 cycles for room", tid));
      if (stop_agents) break;
      repeat ($urandom_range(3)) @(posedge clk);
      lookup(tid, l, alloc);
      r = rsp_got[tid];
    end
    random_entry(st, ow, sh);
    if ($urandom_range(99) < 15) st = PFS_I;
    repeat ($urandom_range(8)) @(posedge clk);
    case (r.result)
      PFR_HIT: if ($urandom_range(99) < 85) update(tid, l, r.way, st, ow, sh);
      PFR_MISS: if (alloc) update(tid, l, r.way, st, ow, sh);
      PFR_EVICT: begin
        if (rsp_ev_tid[tid] < 0) tb_error("eviction without a free eviction tid");
        else run_eviction(rsp_ev_tid[tid], r.ev_lline);
        update(tid, l, r.way, st, ow, sh);
      end
      default: repeat ($urandom_range(5, 20)) @(posedge clk);
    endcase
    line_busy[l] = 1'b0;
  end
  agents_running--;
endtask

task automatic test_random();
  int sets[4];
  int lines_per_set;
  string ways;
  ev_ok_pct = 70;
  gap_pct = 20;
  if (!$value$plusargs("OPS=%d", agent_ops)) agent_ops = 60;
  if (!$value$plusargs("LINES=%d", lines_per_set)) lines_per_set = 24;
  if ($value$plusargs("WAYS=%s", ways)) rcfg_way_en <= ways.atohex();
  sets = '{1, 5 % PF_SETS, 2, 7 % PF_SETS};
  foreach (sets[i]) begin
    for (int k = 0; k < lines_per_set; k++) pool.push_back(make_line(sets[i], 1000 + k));
  end
  foreach (pool[i]) line_busy[pool[i]] = 1'b0;
  for (int t = 0; t < TRK_N - EV_TIDS; t++) begin
    fork
      automatic int tid = t;
      agent(tid);
    join_none
  end
  wait fork;
endtask

// reset in mid-traffic, then a clear in the first cycle after it
task automatic test_reset();
  lline_t l;
  int w;
  ev_ok_pct = 70;
  gap_pct = 10;
  agent_ops = 1000;
  for (int k = 0; k < 24; k++) pool.push_back(make_line(4 % PF_SETS, 2000 + k));
  foreach (pool[i]) line_busy[pool[i]] = 1'b0;
  for (int t = 0; t < TRK_N - EV_TIDS; t++) begin
    fork
      automatic int tid = t;
      agent(tid);
    join_none
  end
  repeat (400) @(posedge clk);
  if (accepted < 100) tb_error($sformatf("only %0d ops before the reset", accepted));
  rst_n <= 1'b0;
  stop_agents = 1'b1;
  repeat (3) @(posedge clk);
  while (agents_running > 0) @(posedge clk);
  stop_agents = 1'b0;
  send_q.delete();
  for (int b = 0; b < PF_BANKS; b++) bank_q[b].delete();
  for (int t = 0; t < TRK_N; t++) begin
    pend_valid[t] = 1'b0;
    rsp_seen[t] = 1'b0;
  end
  for (int s = 0; s < PF_SETS; s++) last_set_rsp[s] = -1;
  ev_free = EV_TIDS;
  ev_tid_q.delete();
  for (int t = 0; t < EV_TIDS; t++) ev_tid_q.push_back(TRK_N - EV_TIDS + t);
  ev_ok_pct = -1;
  bie_ev_ok <= 1'b1;
  rst_n <= 1'b1;
  rcfg_pf_clear <= 1'b1;
  send(PFOP_LOOKUP_ALLOC, 0, make_line(4 % PF_SETS, 2000));
  @(posedge clk);
  rcfg_pf_clear <= 1'b0;
  wait_rsp(0, BANK_SETS + 100);
  expect_rsp(0, PFR_MISS, 0, "allocation after reset");
  update(0, make_line(4 % PF_SETS, 2000), 0, PFS_EM, 3'd3, '0);
  for (int i = 1; i < PF_WAYS; i++) begin
    install(1, make_line(4 % PF_SETS, 2100 + i), PFS_S, '0, 8'h01, w);
    check_way(w, i, "fill after reset");
  end
  lookup(0, make_line(4 % PF_SETS, 2000));
  expect_rsp(0, PFR_HIT, 0, "line written after reset");
endtask

// lookup and update offered in one cycle
task automatic pair(int lookup_tid, lline_t lookup_line, bit alloc, int update_tid, lline_t update_line, int way,
                    logic [1:0] state, logic [PFE_OWNER_W-1:0] owner, logic [PFE_SHARERS_W-1:0] sharers);
  longint pairs_before;
  while (trk_pf_valid || upd_valid || (send_q.size() > 0) || (upd_send_q.size() > 0)) @(posedge clk);
  pairs_before = pairs_same_bank + pairs_other_bank;
  send(alloc ? PFOP_LOOKUP_ALLOC : PFOP_LOOKUP, lookup_tid, lookup_line);
  send_update(update_tid, update_line, way, state, owner, sharers);
  wait_rsp(lookup_tid);
  wait_done(update_tid);
  if (pairs_same_bank + pairs_other_bank != pairs_before + 1) begin
    tb_error($sformatf("lookup of %h and update of %h were not taken in one cycle", lookup_line, update_line));
  end
endtask

// both ports at once
task automatic test_dual();
  int w;
  int set;
  int ways[PF_WAYS];
  int rounds;
  int batch;
  longint first;
  longint n0;
  lline_t l;
  logic [1:0] st;
  logic [PFE_OWNER_W-1:0] ow;
  logic [PFE_SHARERS_W-1:0] sh;
  ev_ok_pct = -1;
  bie_ev_ok <= 1'b1;
  gap_pct = 0;
  upd_gap_pct = 0;

  // same line: the lookup sees the update taken with it
  set = 1;
  for (int i = 0; i < 4; i++) begin
    install(i, make_line(set, 100 + i), PFS_EM, i[2:0], '0, ways[i]);
    check_way(ways[i], i, "fill of the same-line set");
  end
  for (int r = 0; r < 12; r++) begin
    random_entry(st, ow, sh);
    if (r % 3 == 2) st = PFS_I;
    l = make_line(set, 100 + (r % 4));
    pair(8, l, 1'b0, r % 4, l, ways[r%4], st, ow, sh);
    if (st == PFS_I) begin
      expect_rsp(8, PFR_MISS, -1, "lookup taken with an update that invalidates its line");
      update(r % 4, l, ways[r%4], PFS_EM, 3'd1, '0);
    end else begin
      expect_rsp(8, PFR_HIT, ways[r%4], "lookup taken with an update of its line");
      if ((rsp_got[8].state != st) || (rsp_got[8].owner != ow) && (st != PFS_S))
        tb_error("model did not apply the same-cycle update first");
    end
  end

  // a line installed by the update is found by the lookup taken with it
  for (int r = 0; r < 4; r++) begin
    l = make_line(set, 200 + r);
    lookup(9, l, 1'b1);
    expect_rsp(9, PFR_MISS, 4 + r, "reservation for a same-cycle install");
    pair(10, l, 1'b0, 9, l, 4 + r, PFS_S, '0, 8'h21);
    expect_rsp(10, PFR_HIT, 4 + r, "lookup taken with the update that installs its line");
  end

  // full set: a way freed by the update is the one the allocation takes
  set = 2;
  for (int i = 0; i < PF_WAYS; i++) begin
    random_entry(st, ow, sh);
    install(i % 8, make_line(set, 300 + i), st, ow, sh, ways[i]);
    check_way(ways[i], i, "fill of a full set");
  end
  for (int r = 0; r < 6; r++) begin
    w = (r * 5 + 3) % PF_WAYS;
    l = make_line(set, 400 + r);
    pair(9, l, 1'b1, 10, make_line(set, 300 + w), w, PFS_I, '0, '0);
    expect_rsp(9, PFR_MISS, w, "allocation taken with an update that frees a way of a full set");
    update(9, l, rsp_got[9].way, PFS_S, '0, 8'h03);
  end

  // same bank other set, and other banks
  for (int r = 0; r < 16; r++) begin
    int other;
    other = (r % 2) ? (set + PF_BANKS) % PF_SETS : (set + 1 + (r % 3)) % PF_SETS;
    random_entry(st, ow, sh);
    pair(11, make_line(other, 500 + (r % 3)), 1'b0, 10, make_line(set, 300 + 1), 1, st, ow, sh);
  end
  if (pairs_same_bank == 0 || pairs_other_bank == 0)
    tb_error($sformatf("pairs taken in one cycle: %0d on one bank, %0d on two", pairs_same_bank, pairs_other_bank));

  // full rate: a lookup and an update each cycle, always on different banks
  drain();
  for (int round = 0; round < 4; round++) begin
    batch = TRK_N / 2 - 2;
    n0 = accepted;
    while (trk_pf_valid || upd_valid) @(posedge clk);
    for (int i = 0; i < batch; i++) begin
      send(PFOP_LOOKUP, batch + i, make_line((i + round) % PF_SETS, 600 + i));
      send_update(i, make_line((i + round + 2) % PF_SETS, 700 + round), PF_WAYS - 1, PFS_EM, i[2:0], '0);
    end
    while (accepted == n0) @(posedge clk);
    first = cycle;
    while (accepted < n0 + 2 * batch) @(posedge clk);
    if (cycle - first > batch + 2) begin
      tb_error($sformatf("round %0d: %0d lookups and %0d updates took %0d cycles to accept", round, batch, batch,
                         cycle - first));
    end
    drain();
  end

  // random streams on both ports, with one way per line so that no tag is held twice
  gap_pct = 30;
  upd_gap_pct = 30;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
  for (int round = 0; round < rounds; round++) begin
    batch = 1 + $urandom_range(TRK_N / 2 - 3);
    for (int i = 0; i < batch; i++) begin
      int line_index;
      line_index = $urandom_range(PF_WAYS - 1);
      send(PFOP_LOOKUP, batch + i, make_line($urandom_range(7), 800 + $urandom_range(PF_WAYS - 1)));
      random_entry(st, ow, sh);
      if ($urandom_range(3) == 0) st = PFS_I;
      send_update(i, make_line($urandom_range(7), 800 + line_index), line_index, st, ow, sh);
    end
    drain();
  end
  $display("lookup and update taken in one cycle: %0d on one bank, %0d on different banks", pairs_same_bank,
           pairs_other_bank);
endtask

// sweep reads of every set beside a stream of lookups: each reports the valid entries of the
// disabled ways, or those that list a departing socket, and takes the lookup port within two cycles
task automatic test_sweep();
  int w;
  int tid;
  logic [1:0] st;
  logic [PFE_OWNER_W-1:0] ow;
  logic [PFE_SHARERS_W-1:0] sh;
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
  for (int r = 0; r < rounds; r++) begin
    // a random filling of every set, some ways left invalid
    for (int s = 0; s < PF_SETS; s++) begin
      for (int i = 0; i < PF_WAYS; i++) begin
        tid = (s * PF_WAYS + i) % (TRK_N - EV_TIDS);
        random_entry(st, ow, sh);
        if ($urandom_range(99) < 70) install(tid, make_line(s, 1000 * r + i), st, ow, sh, w);
      end
    end
    drain();
    rcfg_way_en <= 16'(~$urandom_range(16'hffff)) | 16'h0001;
    @(posedge clk);

    // lookups of every set in turn keep the port busy while the sweep runs
    for (int s = 0; s < PF_SETS; s++) sw_send_q.push_back(s);
    sw_wait_max = 0;
    for (int i = 0; i < 4 * PF_SETS; i++) send(PFOP_LOOKUP, i % (TRK_N - EV_TIDS), make_line(i % PF_SETS, 7));
    drain();
    if (sw_wait_max > 2) tb_error($sformatf("sweep read waited %0d cycles for the lookup port", sw_wait_max));

    // the swept entries leave through updates, as their evictions would write them
    for (int s = 0; s < PF_SETS; s++) begin
      for (int i = 0; i < PF_WAYS; i++) begin
        if (!rcfg_way_en[i] && (model[s][i].state != PFS_I)) begin
          update(0, make_line(s, longint'(model[s][i].tag)), i, PFS_I, '0, '0);
        end
      end
    end
    for (int s = 0; s < PF_SETS; s++) sw_send_q.push_back(s);
    drain();
    rcfg_way_en <= '1;

    // a removal sweep reports the entries that list one socket, in enabled ways as well
    rcfg_sw_remove <= 1'b1;
    rcfg_sw_socket <= 3'($urandom_range(NUM_SOCKETS - 1));
    @(posedge clk);
    for (int s = 0; s < PF_SETS; s++) sw_send_q.push_back(s);
    drain();

    // after a filter error a removal sweep reports only the entries that the socket owns
    rcfg_sw_owned <= 1'b1;
    @(posedge clk);
    for (int s = 0; s < PF_SETS; s++) sw_send_q.push_back(s);
    drain();
    rcfg_sw_owned <= 1'b0;
    rcfg_sw_remove <= 1'b0;
    @(posedge clk);
    clear_filter();
  end
  if (sw_results != 4 * rounds * PF_SETS) tb_error($sformatf("%0d sweep results, expected %0d", sw_results,
                                                            4 * rounds * PF_SETS));
  if (sw_victims == 0) tb_error("no sweep found an entry");
  $display("sweep: %0d set reads, %0d entries found, longest wait for the port %0d cycles", sw_results,
           sw_victims, sw_wait_max);
endtask

// eviction room goes to waiting transactions in the order in which they were refused
task automatic test_room();
  int holder_count[PF_WAYS];
  int set;
  lline_t line[3];
  ev_ok_pct = -1;
  bie_ev_ok <= 1'b1;
  bie_ev_free <= EV_TIDS;
  set = 3 % PF_SETS;
  for (int i = 0; i < PF_WAYS; i++) holder_count[i] = 1 + (i % 3);
  fill_set(set, 500, holder_count, 0);
  for (int i = 0; i < 3; i++) line[i] = make_line(set, 600 + i);

  // no room: both wait, in the order of their refusal
  @(posedge clk);
  bie_ev_ok <= 1'b0;
  bie_ev_free <= 0;
  lookup(1, line[0], 1'b1);
  expect_rsp(1, PFR_REPLAY, -1, "miss without eviction room");
  lookup(2, line[1], 1'b1);
  expect_rsp(2, PFR_REPLAY, -1, "miss without eviction room");
  @(posedge clk);
  if (!pf_room_wait[1] || !pf_room_wait[2]) tb_error("refused transactions not waiting");

  // one unit of room goes to the first waiter, and a newcomer waits behind the second
  bie_ev_free <= 1;
  bie_ev_ok <= 1'b1;
  repeat (3) @(posedge clk);
  if (pf_room_wait[1] || !pf_room_wait[2]) tb_error($sformatf("pf_room_wait %h after one unit of room",
                                                              pf_room_wait));
  lookup(3, line[2], 1'b1);
  expect_rsp(3, PFR_REPLAY, -1, "newcomer while others wait");
  lookup(1, line[0], 1'b1);
  expect_rsp(1, PFR_EVICT, -1, "first waiter");

  // a granted transaction keeps its unit through a refusal of the engine
  repeat (3) @(posedge clk);
  if (pf_room_wait[2] || !pf_room_wait[3]) tb_error($sformatf("pf_room_wait %h after the first eviction",
                                                              pf_room_wait));
  bie_ev_ok <= 1'b0;
  lookup(2, line[1], 1'b1);
  expect_rsp(2, PFR_REPLAY, -1, "granted waiter without eviction room");
  bie_ev_ok <= 1'b1;
  lookup(2, line[1], 1'b1);
  expect_rsp(2, PFR_EVICT, -1, "second waiter");
  repeat (3) @(posedge clk);
  lookup(3, line[2], 1'b1);
  expect_rsp(3, PFR_EVICT, -1, "newcomer after the earlier waiters");
  for (int i = 0; i < 3; i++) update(i + 1, line[i], rsp_got[i + 1].way, PFS_I, '0, '0);
  if (pf_room_wait != '0) tb_error($sformatf("pf_room_wait %h at the end", pf_room_wait));
endtask

task automatic run_test();
  case (test_name)
    "basic": test_basic();
    "evict": test_evict();
    "clear": test_clear();
    "order": test_order();
    "throughput": test_throughput();
    "ecc": test_ecc();
    "random": test_random();
    "reset": test_reset();
    "dual": test_dual();
    "sweep": test_sweep();
    "room": test_room();
    default: tb_error($sformatf("unknown test %s", test_name));
  endcase
endtask
