`timescale 1ns / 1ps

module tb_pf #(
    parameter integer PF_SETS = 16,
    parameter integer TRK_N   = 16
);

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"

  localparam integer SET_W = $clog2(PF_SETS);
  localparam integer TAG_W = LOCAL_LINE_W - SET_W;
  localparam integer BANK_SETS = PF_SETS / PF_BANKS;
  localparam integer EV_TIDS = 4;

  typedef logic [LOCAL_LINE_W-1:0] lline_t;

  typedef struct {
    logic [1:0] state;
    logic [PFE_OWNER_W-1:0] owner;
    logic [PFE_SHARERS_W-1:0] sharers;
    logic [TAG_W-1:0] tag;
  } entry_t;

  typedef struct {
    logic [1:0] op;
    int tid;
    lline_t lline;
    int way;
    logic [1:0] state;
    logic [PFE_OWNER_W-1:0] owner;
    logic [PFE_SHARERS_W-1:0] sharers;
    longint cycle;
  } op_t;

  typedef struct {
    logic [1:0] result;
    int way;
    logic [1:0] state;
    logic [PFE_OWNER_W-1:0] owner;
    logic [PFE_SHARERS_W-1:0] sharers;
    logic uerr;
    lline_t ev_lline;
    bit wants_room;
    bit no_room;
    bit denied;
  } rsp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1.25 clk = ~clk;
  always @(negedge clk) begin
    cycle++;
    pf_inject_pkg::cycle = cycle;
  end

  // unit ports
  logic [PF_WAYS-1:0] rcfg_way_en = '1;
  logic rcfg_pf_clear = 1'b0;
  wire pf_clear_busy;
  logic trk_pf_valid = 1'b0;
  logic [1:0] trk_pf_op = '0;
  logic [HTAG_W-1:0] trk_pf_tid = '0;
  lline_t trk_pf_lline = '0;
  logic [PF_WAY_W-1:0] trk_pf_way = '0;
  logic [1:0] trk_pf_state = '0;
  logic [PFE_OWNER_W-1:0] trk_pf_owner = '0;
  logic [PFE_SHARERS_W-1:0] trk_pf_sharers = '0;
  wire pf_trk_ready;
  wire pf_trk_upd_ready;
  wire pf_rsp_valid_p3;
  wire [HTAG_W-1:0] pf_rsp_tid_p3;
  wire [1:0] pf_rsp_result_p3;
  wire [PF_WAY_W-1:0] pf_rsp_way_p3;
  wire [1:0] pf_rsp_state_p3;
  wire [PFE_OWNER_W-1:0] pf_rsp_owner_p3;
  wire [PFE_SHARERS_W-1:0] pf_rsp_sharers_p3;
  wire pf_rsp_uerr_p3;
  wire pf_upd_done_valid;
  wire [HTAG_W-1:0] pf_upd_done_tid;
  logic bie_ev_ok = 1'b1;
  logic [$clog2(TRK_N+1)-1:0] bie_ev_free = EV_TIDS;
  wire [TRK_N-1:0] pf_room_wait;
  wire pf_ev_valid_p3;
  wire [LOCAL_LINE_W-1:0] pf_ev_lline_p3;
  wire [PF_WAY_W-1:0] pf_ev_way_p3;
  wire [HTAG_W-1:0] pf_ev_waiter_p3;
  wire pf_ecc_cerr;
  wire pf_ecc_uerr;
  wire [LOCAL_LINE_W-1:0] pf_ecc_lline;
  logic rcfg_sw_valid = 1'b0;
  logic [SET_W-1:0] rcfg_sw_set = '0;
  wire pf_sw_ready;
  wire pf_sw_valid_p3;
  wire [PF_WAYS-1:0] pf_sw_ways_p3;
  wire [PF_WAYS*TAG_W-1:0] pf_sw_tags_p3;
  logic rcfg_sw_remove = 1'b0;
  logic [SOCKET_W-1:0] rcfg_sw_socket = '0;
  logic rcfg_sw_owned = 1'b0;

  // the presented op goes to the lookup port or, for an update, to the update port
  wire op_is_update = (trk_pf_op == PFOP_UPDATE);
  wire lookup_valid = trk_pf_valid && !op_is_update;
  wire op_taken = (lookup_valid && pf_trk_ready) || (trk_pf_valid && op_is_update && pf_trk_upd_ready);

  // second presenter, which drives the update port alongside the lookups
  logic upd_valid = 1'b0;
  logic [HTAG_W-1:0] upd_tid = '0;
  lline_t upd_lline = '0;
  logic [PF_WAY_W-1:0] upd_way = '0;
  logic [1:0] upd_state = '0;
  logic [PFE_OWNER_W-1:0] upd_owner = '0;
  logic [PFE_SHARERS_W-1:0] upd_sharers = '0;
  wire upd_taken = upd_valid && pf_trk_upd_ready;

  wire update_valid = (trk_pf_valid && op_is_update) || upd_valid;
  wire [HTAG_W-1:0] update_tid = upd_valid ? upd_tid : trk_pf_tid;
  wire [LOCAL_LINE_W-1:0] update_lline = upd_valid ? upd_lline : trk_pf_lline;
  wire [PF_WAY_W-1:0] update_way = upd_valid ? upd_way : trk_pf_way;
  wire [1:0] update_state = upd_valid ? upd_state : trk_pf_state;
  wire [PFE_OWNER_W-1:0] update_owner = upd_valid ? upd_owner : trk_pf_owner;
  wire [PFE_SHARERS_W-1:0] update_sharers = upd_valid ? upd_sharers : trk_pf_sharers;

  vhn_pf #(
      .PF_SETS(PF_SETS),
      .TRK_N  (TRK_N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rcfg_way_en(rcfg_way_en),
      .rcfg_pf_clear(rcfg_pf_clear),
      .pf_clear_busy(pf_clear_busy),
      .trk_pf_valid(lookup_valid),
      .trk_pf_op(trk_pf_op),
      .trk_pf_tid(trk_pf_tid),
      .trk_pf_lline(trk_pf_lline),
      .trk_pf_way(trk_pf_way),
      .trk_pf_state(trk_pf_state),
      .trk_pf_owner(trk_pf_owner),
      .trk_pf_sharers(trk_pf_sharers),
      .pf_trk_ready(pf_trk_ready),
      .trk_pf_upd_valid(update_valid),
      .trk_pf_upd_tid(update_tid),
      .trk_pf_upd_lline(update_lline),
      .trk_pf_upd_way(update_way),
      .trk_pf_upd_state(update_state),
      .trk_pf_upd_owner(update_owner),
      .trk_pf_upd_sharers(update_sharers),
      .pf_trk_upd_ready(pf_trk_upd_ready),
      .pf_rsp_valid_p3(pf_rsp_valid_p3),
      .pf_rsp_tid_p3(pf_rsp_tid_p3),
      .pf_rsp_result_p3(pf_rsp_result_p3),
      .pf_rsp_way_p3(pf_rsp_way_p3),
      .pf_rsp_state_p3(pf_rsp_state_p3),
      .pf_rsp_owner_p3(pf_rsp_owner_p3),
      .pf_rsp_sharers_p3(pf_rsp_sharers_p3),
      .pf_rsp_uerr_p3(pf_rsp_uerr_p3),
      .pf_upd_done_valid(pf_upd_done_valid),
      .pf_upd_done_tid(pf_upd_done_tid),
      .bie_ev_ok(bie_ev_ok),
      .pf_ev_valid_p3(pf_ev_valid_p3),
      .pf_ev_lline_p3(pf_ev_lline_p3),
      .pf_ev_way_p3(pf_ev_way_p3),
      .pf_ev_waiter_p3(pf_ev_waiter_p3),
      .pf_ecc_cerr(pf_ecc_cerr),
      .pf_ecc_uerr(pf_ecc_uerr),
      .pf_ecc_lline(pf_ecc_lline),
      .rcfg_sw_valid(rcfg_sw_valid),
      .rcfg_sw_set(rcfg_sw_set),
      .pf_sw_ready(pf_sw_ready),
      .pf_sw_valid_p3(pf_sw_valid_p3),
      .pf_sw_ways_p3(pf_sw_ways_p3),
      .pf_sw_tags_p3(pf_sw_tags_p3),
      .rcfg_sw_remove(rcfg_sw_remove),
      .rcfg_sw_socket(rcfg_sw_socket),
      .rcfg_sw_owned(rcfg_sw_owned),
      .bie_ev_free(bie_ev_free),
      .pf_room_wait(pf_room_wait)
  );

  // test control
  string test_name;
  int seed;
  longint watchdog_limit;
  int errors = 0;
  int max_errors = 10;

  function automatic void tb_error(string msg);
    errors++;
    $display("%0d ERROR %s", cycle, msg);
    if (errors >= max_errors) begin
      $display("FAIL %s: stopped after %0d errors", test_name, errors);
      $error("test failed");
      $finish;
    end
  endfunction

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $display("FAIL %s: watchdog at cycle %0d, %0d errors", test_name, cycle, errors + 1);
      $error("watchdog");
      $finish;
    end
  end

  // reference model of the filter
  entry_t model[PF_SETS][PF_WAYS];
  bit soft_err[PF_SETS][PF_WAYS];
  bit hard_err[PF_SETS][PF_WAYS];
  bit pend_valid[TRK_N];
  bit fresh[TRK_N];
  // eviction room: transactions waiting in refusal order, those granted a unit, units promised
  int room_q[$];
  bit room_queued[TRK_N];
  bit room_granted[TRK_N];
  int room_promised;
  bit room_grant_now;

  function automatic void room_reset();
    room_q.delete();
    for (int t = 0; t < TRK_N; t++) begin
      room_queued[t]  = 1'b0;
      room_granted[t] = 1'b0;
    end
    room_promised = 0;
  endfunction

  function automatic logic [TRK_N-1:0] room_waiting();
    for (int t = 0; t < TRK_N; t++) room_waiting[t] = room_queued[t];
  endfunction
  int pend_set[TRK_N];
  int pend_way[TRK_N];

  function automatic int set_of(lline_t l);
    return int'(l[SET_W-1:0]);
  endfunction

  function automatic int bank_of(lline_t l);
    return int'(l[PF_BANK_W-1:0]);
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(lline_t l);
    return l[LOCAL_LINE_W-1:SET_W];
  endfunction

  function automatic lline_t make_line(int set, longint tag);
    lline_t l;
    l = '0;
    l[SET_W-1:0] = set[SET_W-1:0];
    l[LOCAL_LINE_W-1:SET_W] = tag[TAG_W-1:0];
    return l;
  endfunction

  function automatic int holders(entry_t e);
    int n;
    n = $countones(e.sharers);
    if ((e.state == PFS_EM) || (e.state == PFS_O)) n++;
    return n;
  endfunction

  function automatic bit reserved(int set, int way);
    for (int t = 0; t < TRK_N; t++) begin
      if (pend_valid[t] && (pend_set[t] == set) && (pend_way[t] == way)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void clear_model();
    for (int s = 0; s < PF_SETS; s++) begin
      for (int w = 0; w < PF_WAYS; w++) begin
        model[s][w] = '{PFS_I, '0, '0, '0};
        soft_err[s][w] = 1'b0;
        hard_err[s][w] = 1'b0;
      end
    end
  endfunction

  // expected P3 result of a lookup, from the model as the lookup's P1 read saw it
  function automatic rsp_t predict(op_t o, logic ev_ok);
    rsp_t r;
    int set;
    int best;
    bit usable[PF_WAYS];
    set = set_of(o.lline);
    r = '{PFR_MISS, -1, PFS_I, '0, '0, 1'b0, '0, 0, 0, 0};
    for (int w = 0; w < PF_WAYS; w++) begin
      if (hard_err[set][w]) r.uerr = 1'b1;
    end
    for (int w = 0; w < PF_WAYS; w++) begin
      if (!hard_err[set][w] && (model[set][w].state != PFS_I) && (model[set][w].tag == tag_of(o.lline))) begin
        r.result = PFR_HIT;
        r.way = w;
        r.state = model[set][w].state;
        r.owner = model[set][w].owner;
        r.sharers = model[set][w].sharers;
        return r;
      end
    end
    if (o.op != PFOP_LOOKUP_ALLOC) return r;
    for (int w = 0; w < PF_WAYS; w++) begin
      usable[w] = rcfg_way_en[w] && !reserved(set, w) && !hard_err[set][w];
    end
    for (int w = 0; w < PF_WAYS; w++) begin
      if (usable[w] && (model[set][w].state == PFS_I)) begin
        r.way = w;
        return r;
      end
    end
    best = -1;
    for (int w = 0; w < PF_WAYS; w++) begin
      if (usable[w] && ((best < 0) || (holders(model[set][w]) < holders(model[set][best])))) best = w;
    end
    if (best < 0) begin
      r.result = PFR_REPLAY;
      return r;
    end

    // room goes to a granted transaction, or to any while nobody waits and a unit is spare
    r.wants_room = 1'b1;
    if (!ev_ok) begin
      r.no_room = 1'b1;
      r.result  = PFR_REPLAY;
      return r;
    end
    if (!room_granted[o.tid] && ((room_q.size() > 0) || (room_promised >= int'(bie_ev_free)))) begin
      r.denied = 1'b1;
      r.result = PFR_REPLAY;
      return r;
    end
    r.result = PFR_EVICT;
    r.way = best;
    r.ev_lline = make_line(set, longint'(model[set][best].tag));
    return r;
  endfunction

  // ops in flight per bank, in acceptance order
  op_t bank_q[PF_BANKS][$];
  op_t send_q[$];
  op_t upd_send_q[$];
  int gap_pct = 0;
  int upd_gap_pct = 0;
  int ev_ok_pct = 100;
  int ev_free = EV_TIDS;
  int ev_tid_q[$];

  // what the stimulus sees back
  bit rsp_seen[TRK_N];
  rsp_t rsp_got[TRK_N];
  int rsp_ev_tid[TRK_N];
  bit done_seen[TRK_N];
  longint last_set_rsp[PF_SETS];
  longint accepted = 0;
  longint pairs_same_bank = 0;
  longint pairs_other_bank = 0;
  longint results = 0;
  longint updates_done = 0;
  longint stale_updates = 0;
  longint evicts = 0;
  longint replays = 0;
  longint hits = 0;
  longint cerr_seen = 0;
  longint uerr_seen = 0;

  // clear sweep monitor
  int clear_state = 0;
  int clear_len = 0;

  // sweep reads: sets to send, sets in flight, and the longest wait for the lookup port
  int sw_send_q[$];
  int sw_flight_q[$];
  int sw_wait = 0;
  int sw_wait_max = 0;
  longint sw_results = 0;
  longint sw_victims = 0;

  task automatic check_sweep();
    int set;
    logic [PF_WAYS-1:0] exp_ways;
    if (sw_flight_q.size() == 0) begin
      tb_error("sweep result with no sweep read in flight");
      return;
    end
    set = sw_flight_q.pop_front();
    exp_ways = '0;
    for (int w = 0; w < PF_WAYS; w++) begin
      entry_t e;
      bit listed;
      e = model[set][w];
      listed = (e.sharers[rcfg_sw_socket] && !rcfg_sw_owned) ||
          (((e.state == PFS_EM) || (e.state == PFS_O)) && (e.owner == rcfg_sw_socket));
      exp_ways[w] = (rcfg_sw_remove ? listed : !rcfg_way_en[w]) && !hard_err[set][w] &&
          (e.state != PFS_I);
    end
    if (pf_sw_ways_p3 != exp_ways) begin
      tb_error($sformatf("sweep of set %0d: ways %h, expected %h", set, pf_sw_ways_p3, exp_ways));
    end
    for (int w = 0; w < PF_WAYS; w++) begin
      if (exp_ways[w] && (pf_sw_tags_p3[w*TAG_W+:TAG_W] != model[set][w].tag)) begin
        tb_error($sformatf("sweep of set %0d way %0d: tag %h, expected %h", set, w,
                           pf_sw_tags_p3[w*TAG_W+:TAG_W], model[set][w].tag));
      end
    end
    sw_results++;
    sw_victims += $countones(exp_ways);
  endtask

  function automatic string fmt_rsp(rsp_t r);
    return $sformatf("result %0d way %0d state %0d owner %0d sharers %02h uerr %0d", r.result, r.way,
                     r.state, r.owner, r.sharers, r.uerr);
  endfunction

  task automatic check_result(longint c);
    op_t o;
    rsp_t exp;
    rsp_t got;
    int b;
    int tid;
    int set;
    bit found;
    tid = int'(pf_rsp_tid_p3);
    found = 1'b0;
    for (b = 0; b < PF_BANKS; b++) begin
      for (int i = 0; i < bank_q[b].size(); i++) begin
        if ((bank_q[b][i].tid == tid) && (bank_q[b][i].op != PFOP_UPDATE)) begin
          found = 1'b1;
          if (i != 0) tb_error($sformatf("result for tid %0d out of bank %0d order", tid, b));
          o = bank_q[b][i];
          bank_q[b].delete(i);
          break;
        end
      end
      if (found) break;
    end
    if (!found) begin
      tb_error($sformatf("result for tid %0d with no lookup in flight", tid));
      return;
    end
    set = set_of(o.lline);
    if ((last_set_rsp[set] >= 0) && (c - last_set_rsp[set] < 3)) begin
      tb_error($sformatf("lookups of set %0d returned %0d cycles apart", set, c - last_set_rsp[set]));
    end
    last_set_rsp[set] = c;
    if (c - o.cycle < 3) tb_error($sformatf("tid %0d answered %0d cycles after acceptance", tid, c - o.cycle));

    exp = predict(o, bie_ev_ok);
    if (room_granted[tid] && ((exp.result == PFR_EVICT) || !exp.wants_room)) begin
      room_granted[tid] = 1'b0;
      room_promised--;
    end else if (exp.wants_room && (exp.result != PFR_EVICT) && !room_granted[tid] && !room_queued[tid] &&
                 !pf_clear_busy) begin
      room_q.push_back(tid);
      room_queued[tid] = 1'b1;
    end
    got = '{pf_rsp_result_p3, int'(pf_rsp_way_p3), pf_rsp_state_p3, pf_rsp_owner_p3, pf_rsp_sharers_p3,
            pf_rsp_uerr_p3, pf_ev_lline_p3, 0, 0, 0};
    results++;
    if (got.result != exp.result) begin
      tb_error($sformatf("tid %0d line %h: %s, expected %s", tid, o.lline, fmt_rsp(got), fmt_rsp(exp)));
    end else if (got.uerr != exp.uerr) begin
      tb_error($sformatf("tid %0d line %h: uerr %0d, expected %0d", tid, o.lline, got.uerr, exp.uerr));
    end else if ((exp.result == PFR_HIT) && ((got.way != exp.way) || (got.state != exp.state) ||
                 (got.owner != exp.owner) || (got.sharers != exp.sharers))) begin
      tb_error($sformatf("tid %0d line %h: %s, expected %s", tid, o.lline, fmt_rsp(got), fmt_rsp(exp)));
    end else if (((exp.result == PFR_EVICT) || ((exp.result == PFR_MISS) && (o.op == PFOP_LOOKUP_ALLOC)))
                 && (got.way != exp.way)) begin
      tb_error($sformatf("tid %0d line %h: %s, expected %s", tid, o.lline, fmt_rsp(got), fmt_rsp(exp)));
    end
    if (exp.result == PFR_EVICT) begin
      if (!pf_ev_valid_p3 || (pf_ev_lline_p3 != exp.ev_lline) || (int'(pf_ev_way_p3) != exp.way) ||
          (int'(pf_ev_waiter_p3) != tid)) begin
        tb_error($sformatf("tid %0d eviction port: valid %0d line %h way %0d waiter %0d, expected line %h way %0d",
                           tid, pf_ev_valid_p3, pf_ev_lline_p3, pf_ev_way_p3, pf_ev_waiter_p3,
                           exp.ev_lline, exp.way));
      end
    end else if (pf_ev_valid_p3) begin
      tb_error($sformatf("tid %0d: victim sent without an eviction", tid));
    end

    // corrected and uncorrectable error reports of the set
    begin
      bit exp_cerr;
      exp_cerr = 1'b0;
      for (int w = 0; w < PF_WAYS; w++) if (soft_err[set][w]) exp_cerr = 1'b1;
      if (!exp.uerr && (pf_ecc_cerr != exp_cerr)) begin
        tb_error($sformatf("tid %0d line %h: pf_ecc_cerr %0d, expected %0d", tid, o.lline, pf_ecc_cerr,
                           exp_cerr));
      end
      if (pf_ecc_uerr != exp.uerr) tb_error($sformatf("tid %0d: pf_ecc_uerr %0d, expected %0d", tid,
                                                      pf_ecc_uerr, exp.uerr));
      if ((pf_ecc_cerr || pf_ecc_uerr) && (pf_ecc_lline != o.lline)) begin
        tb_error($sformatf("tid %0d: pf_ecc_lline %h, expected %h", tid, pf_ecc_lline, o.lline));
      end
      if (pf_ecc_cerr) cerr_seen++;
      if (pf_ecc_uerr) uerr_seen++;
    end

    // the model follows its own prediction so that one fault is reported once
    if ((exp.result == PFR_MISS) && (o.op == PFOP_LOOKUP_ALLOC) || (exp.result == PFR_EVICT)) begin
      pend_valid[tid] = 1'b1;
      pend_set[tid]   = set;
      pend_way[tid]   = exp.way;
    end
    if (exp.result == PFR_EVICT) begin
      evicts++;
      rsp_ev_tid[tid] = -1;
      if (ev_tid_q.size() > 0) begin
        rsp_ev_tid[tid] = ev_tid_q.pop_front();
        ev_free--;
      end
    end
    if (exp.result == PFR_REPLAY) replays++;
    if (exp.result == PFR_HIT) hits++;
    rsp_got[tid]  = exp;
    rsp_seen[tid] = 1'b1;
    fresh[tid] = 1'b1;
  endtask

  task automatic check_done();
    int tid;
    bit found;
    op_t o;
    tid = int'(pf_upd_done_tid);
    found = 1'b0;
    for (int b = 0; b < PF_BANKS; b++) begin
      for (int i = 0; i < bank_q[b].size(); i++) begin
        if ((bank_q[b][i].tid == tid) && (bank_q[b][i].op == PFOP_UPDATE)) begin
          found = 1'b1;
          if (i != 0) tb_error($sformatf("update done for tid %0d out of bank %0d order", tid, b));
          o = bank_q[b][i];
          bank_q[b].delete(i);
          break;
        end
      end
      if (found) break;
    end
    if (!found) begin
      tb_error($sformatf("update done for tid %0d with no update in flight", tid));
      return;
    end
    if (cycle - o.cycle < 2) tb_error($sformatf("update of tid %0d done %0d cycles after acceptance", tid,
                                                cycle - o.cycle));
    // no way of a set is written between a lookup's read and its result
    if ((last_set_rsp[set_of(o.lline)] >= 0) && (cycle - last_set_rsp[set_of(o.lline)] <= 1)) begin
      tb_error($sformatf("update of tid %0d wrote set %0d while a lookup of it was in P2 or P3", tid,
                         set_of(o.lline)));
    end
    // an update of a transaction that has not looked up since the last clear writes nothing
    if (fresh[tid]) begin
      model[set_of(o.lline)][o.way] = '{o.state, o.owner, o.sharers, tag_of(o.lline)};
      soft_err[set_of(o.lline)][o.way] = 1'b0;
      hard_err[set_of(o.lline)][o.way] = 1'b0;
    end else begin
      stale_updates++;
    end
    pend_valid[tid] = 1'b0;
    updates_done++;
    done_seen[tid] = 1'b1;
  endtask

  // monitor and driver, one clock process so the order within a cycle is fixed:
  // results before update completions, because a write in the cycle before a result cannot reach it
  always @(posedge clk) begin
    room_grant_now = 1'b0;
    if (!rst_n) begin
      if (pf_trk_ready || pf_trk_upd_ready || pf_rsp_valid_p3 || pf_upd_done_valid || pf_ev_valid_p3 ||
          pf_ecc_cerr || pf_ecc_uerr)
        tb_error("unit active in reset");
      room_reset();
    end else begin
      if (pf_room_wait !== room_waiting()) begin
        tb_error($sformatf("pf_room_wait %h, expected %h", pf_room_wait, room_waiting()));
      end
      room_grant_now = !pf_clear_busy && (room_q.size() > 0) && (room_promised < int'(bie_ev_free));
      if (pf_sw_valid_p3) check_sweep();
      if (pf_sw_valid_p3 && pf_rsp_valid_p3) tb_error("sweep result and lookup result in one cycle");
      if (pf_sw_ready && lookup_valid && pf_trk_ready) tb_error("sweep read and lookup taken in one cycle");
      if (pf_sw_ready && !rcfg_sw_valid) tb_error("sweep ready without a sweep read");
      if (rcfg_sw_valid && pf_sw_ready) begin
        sw_flight_q.push_back(int'(rcfg_sw_set));
        sw_wait = 0;
      end else if (rcfg_sw_valid) begin
        sw_wait++;
        if (sw_wait > sw_wait_max) sw_wait_max = sw_wait;
      end
      if (pf_rsp_valid_p3) check_result(cycle);
      else if (pf_ev_valid_p3 || pf_ecc_cerr || pf_ecc_uerr) tb_error("victim or ECC report without a result");
      if (pf_upd_done_valid) check_done();

      // clear sweep length and no acceptance meanwhile
      if (pf_clear_busy && (op_taken || upd_taken)) tb_error("op accepted during the clear");
      case (clear_state)
        0: if (rcfg_pf_clear) clear_state = 1;
        1: begin
          if (!pf_clear_busy) tb_error("pf_clear_busy did not rise after rcfg_pf_clear");
          clear_len = 1;
          clear_state = 2;
        end
        default: begin
          if (pf_clear_busy) clear_len++;
          else begin
            if (clear_len != BANK_SETS) tb_error($sformatf("clear took %0d cycles, expected %0d", clear_len,
                                                           BANK_SETS));
            clear_model();
            for (int t = 0; t < TRK_N; t++) fresh[t] = 1'b0;
            clear_state = 0;
          end
        end
      endcase

      // an update taken with a lookup of the same bank is queued ahead of it
      if (upd_taken && trk_pf_valid && op_is_update) tb_error("both presenters drove the update port");
      if (upd_taken) begin
        op_t o;
        o = upd_send_q.pop_front();
        o.cycle = cycle;
        bank_q[bank_of(o.lline)].push_back(o);
        accepted++;
        if (op_taken && !op_is_update) begin
          if (bank_of(o.lline) == bank_of(trk_pf_lline)) pairs_same_bank++;
          else pairs_other_bank++;
        end
      end
      if (op_taken) begin
        op_t o;
        o = send_q.pop_front();
        o.cycle = cycle;
        bank_q[bank_of(o.lline)].push_back(o);
        accepted++;
      end
    end

    // the head of the room order is granted a unit while one is spare, and a clear empties it
    if (rst_n) begin
      if (pf_clear_busy) begin
        room_reset();
      end else if (room_grant_now) begin
        room_queued[room_q[0]] = 1'b0;
        room_granted[room_q[0]] = 1'b1;
        void'(room_q.pop_front());
        room_promised++;
      end
    end

    // present the next op; a presented op stays until taken or reset
    if (!rst_n) begin
      trk_pf_valid <= 1'b0;
    end else if (!(trk_pf_valid && !op_taken)) begin
      if ((send_q.size() > 0) && rst_n && ($urandom_range(99) >= gap_pct)) begin
        trk_pf_valid   <= 1'b1;
        trk_pf_op      <= send_q[0].op;
        trk_pf_tid     <= send_q[0].tid[HTAG_W-1:0];
        trk_pf_lline   <= send_q[0].lline;
        trk_pf_way     <= send_q[0].way[PF_WAY_W-1:0];
        trk_pf_state   <= send_q[0].state;
        trk_pf_owner   <= send_q[0].owner;
        trk_pf_sharers <= send_q[0].sharers;
      end else begin
        trk_pf_valid <= 1'b0;
      end
    end
    if (!rst_n) begin
      upd_valid <= 1'b0;
    end else if (!(upd_valid && !upd_taken)) begin
      if ((upd_send_q.size() > 0) && ($urandom_range(99) >= upd_gap_pct)) begin
        upd_valid   <= 1'b1;
        upd_tid     <= upd_send_q[0].tid[HTAG_W-1:0];
        upd_lline   <= upd_send_q[0].lline;
        upd_way     <= upd_send_q[0].way[PF_WAY_W-1:0];
        upd_state   <= upd_send_q[0].state;
        upd_owner   <= upd_send_q[0].owner;
        upd_sharers <= upd_send_q[0].sharers;
      end else begin
        upd_valid <= 1'b0;
      end
    end
    if (ev_ok_pct >= 0) begin
      bie_ev_ok   <= (ev_free > 0) && ($urandom_range(99) < ev_ok_pct);
      bie_ev_free <= ev_free[$clog2(TRK_N+1)-1:0];
    end

    if (!rst_n) begin
      rcfg_sw_valid <= 1'b0;
    end else if (!(rcfg_sw_valid && !pf_sw_ready)) begin
      if (rcfg_sw_valid) void'(sw_send_q.pop_front());
      if (sw_send_q.size() > 0) begin
        rcfg_sw_valid <= 1'b1;
        rcfg_sw_set <= sw_send_q[0][SET_W-1:0];
      end else begin
        rcfg_sw_valid <= 1'b0;
      end
    end
  end

  // stimulus
  task automatic send(logic [1:0] op, int tid, lline_t lline, int way = 0, logic [1:0] state = PFS_I,
                      logic [PFE_OWNER_W-1:0] owner = '0, logic [PFE_SHARERS_W-1:0] sharers = '0);
    op_t o;
    o = '{op, tid, lline, way, state, owner, sharers, 0};
    if (op == PFOP_UPDATE) done_seen[tid] = 1'b0;
    else rsp_seen[tid] = 1'b0;
    send_q.push_back(o);
  endtask

  // an update on its own port, which may be taken in the same cycle as a lookup
  task automatic send_update(int tid, lline_t lline, int way, logic [1:0] state, logic [PFE_OWNER_W-1:0] owner,
                             logic [PFE_SHARERS_W-1:0] sharers);
    op_t o;
    o = '{PFOP_UPDATE, tid, lline, way, state, owner, sharers, 0};
    done_seen[tid] = 1'b0;
    upd_send_q.push_back(o);
  endtask

  bit stop_agents = 1'b0;
  int agents_running = 0;

  task automatic wait_rsp(int tid, int limit = 2000);
    int n;
    n = 0;
    while (!rsp_seen[tid] && (n < limit) && !stop_agents) begin
      @(posedge clk);
      n++;
    end
    if (!rsp_seen[tid] && !stop_agents) tb_error($sformatf("no result for tid %0d", tid));
    #0.1;
  endtask

  task automatic wait_done(int tid, int limit = 2000);
    int n;
    n = 0;
    while (!done_seen[tid] && (n < limit) && !stop_agents) begin
      @(posedge clk);
      n++;
    end
    if (!done_seen[tid] && !stop_agents) tb_error($sformatf("no update done for tid %0d", tid));
    #0.1;
  endtask

  function automatic int in_flight();
    int n;
    n = send_q.size() + upd_send_q.size() + sw_send_q.size() + sw_flight_q.size();
    for (int b = 0; b < PF_BANKS; b++) n += bank_q[b].size();
    return n;
  endfunction

  task automatic drain(int limit = 5000);
    int n;
    n = 0;
    while ((in_flight() > 0) && (n < limit)) begin
      @(posedge clk);
      n++;
    end
    if (in_flight() > 0) tb_error($sformatf("%0d ops still in flight", in_flight()));
    repeat (4) @(posedge clk);
  endtask

  task automatic lookup(int tid, lline_t l, bit alloc = 1'b0);
    send(alloc ? PFOP_LOOKUP_ALLOC : PFOP_LOOKUP, tid, l);
    wait_rsp(tid);
  endtask

  task automatic update(int tid, lline_t l, int way, logic [1:0] state, logic [PFE_OWNER_W-1:0] owner,
                        logic [PFE_SHARERS_W-1:0] sharers);
    send(PFOP_UPDATE, tid, l, way, state, owner, sharers);
    wait_done(tid);
  endtask

  function automatic void expect_rsp(int tid, logic [1:0] result, int way, string what);
    if ((rsp_got[tid].result != result) || ((way >= 0) && (rsp_got[tid].way != way))) begin
      tb_error($sformatf("%s: model gave %s, test expected result %0d way %0d", what, fmt_rsp(rsp_got[tid]),
                         result, way));
    end
  endfunction

  task automatic clear_filter();
    drain();
    @(posedge clk);
    rcfg_pf_clear <= 1'b1;
    @(posedge clk);
    rcfg_pf_clear <= 1'b0;
    while (clear_state != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    send_q.delete();
    upd_send_q.delete();
    sw_send_q.delete();
    sw_flight_q.delete();
    for (int b = 0; b < PF_BANKS; b++) bank_q[b].delete();
    for (int t = 0; t < TRK_N; t++) pend_valid[t] = 1'b0;
    for (int t = 0; t < TRK_N; t++) fresh[t] = 1'b0;
    room_reset();
    for (int s = 0; s < PF_SETS; s++) last_set_rsp[s] = -1;
    clear_state = 0;
    ev_free = EV_TIDS;
    ev_tid_q.delete();
    for (int t = 0; t < EV_TIDS; t++) ev_tid_q.push_back(TRK_N - EV_TIDS + t);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic void random_entry(output logic [1:0] state, output logic [PFE_OWNER_W-1:0] owner,
                                       output logic [PFE_SHARERS_W-1:0] sharers);
    owner = '0;
    sharers = '0;
    case ($urandom_range(2))
      0: begin
        state = PFS_EM;
        owner = $urandom_range(NUM_SOCKETS - 1);
      end
      1: begin
        state = PFS_O;
        owner = $urandom_range(NUM_SOCKETS - 1);
        sharers = $urandom_range(255);
        sharers[owner] = 1'b0;
      end
      default: begin
        state = PFS_S;
        sharers = $urandom_range(255);
        if (sharers == 0) sharers = 8'h01;
      end
    endcase
  endfunction

  // write a line into a way directly, through a reserving lookup and its update
  task automatic install(int tid, lline_t l, logic [1:0] state, logic [PFE_OWNER_W-1:0] owner,
                         logic [PFE_SHARERS_W-1:0] sharers, output int way);
    lookup(tid, l, 1'b1);
    way = rsp_got[tid].way;
    if (rsp_got[tid].result != PFR_MISS) tb_error($sformatf("install of %h did not miss", l));
    update(tid, l, way, state, owner, sharers);
  endtask

  `include "pf_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 200000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    pf_inject_pkg::armed = 1'b0;
    pf_inject_pkg::flips = 0;
    clear_model();
    do_reset();
    clear_filter();
    run_test();
    drain();
    $display("results %0d (hit %0d, evict %0d, replay %0d), updates %0d, corrected %0d, uncorrectable %0d",
             results, hits, evicts, replays, updates_done, cerr_seen, uerr_seen);
    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
