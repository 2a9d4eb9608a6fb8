module vhn_pf_chk #(
    parameter int PF_SETS = 8192,
    parameter int TRK_N   = 128
) (
    clk,
    rst_n,
    rcfg_way_en,
    rcfg_pf_clear,
    pf_clear_busy,
    trk_pf_valid,
    trk_pf_op,
    trk_pf_tid,
    trk_pf_lline,
    trk_pf_way,
    trk_pf_state,
    trk_pf_owner,
    trk_pf_sharers,
    pf_trk_ready,
    trk_pf_upd_valid,
    trk_pf_upd_tid,
    trk_pf_upd_lline,
    trk_pf_upd_way,
    trk_pf_upd_state,
    trk_pf_upd_owner,
    trk_pf_upd_sharers,
    pf_trk_upd_ready,
    pf_rsp_valid_p3,
    pf_rsp_tid_p3,
    pf_rsp_result_p3,
    pf_rsp_way_p3,
    pf_rsp_state_p3,
    pf_rsp_owner_p3,
    pf_rsp_sharers_p3,
    pf_rsp_uerr_p3,
    pf_upd_done_valid,
    pf_upd_done_tid,
    bie_ev_ok,
    pf_ev_valid_p3,
    pf_ev_lline_p3,
    pf_ev_way_p3,
    pf_ev_waiter_p3,
    pf_ecc_cerr,
    pf_ecc_uerr,
    pf_ecc_lline,
    queue_push_lookup,
    queue_push_update,
    queue_pop,
    queue_empty,
    queue_room,
    lookup_grant,
    update_grant,
    update_issue,
    update_tid,
    pend_enter,
    pend_way,
    p2_valid_q,
    p2_lline_q,
    p3_valid_q,
    p3_lline_q,
    p3_op_q,
    p3_reserved_q,
    pf_room_wait
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SET_W = $clog2(PF_SETS);
  localparam int BANK_SETS = PF_SETS / PF_BANKS;

  input logic clk;
  input logic rst_n;
  input logic [PF_WAYS-1:0] rcfg_way_en;
  input logic rcfg_pf_clear;
  input logic pf_clear_busy;
  input logic trk_pf_valid;
  input logic [1:0] trk_pf_op;
  input logic [HTAG_W-1:0] trk_pf_tid;
  input logic [LOCAL_LINE_W-1:0] trk_pf_lline;
  input logic [PF_WAY_W-1:0] trk_pf_way;
  input logic [1:0] trk_pf_state;
  input logic [PFE_OWNER_W-1:0] trk_pf_owner;
  input logic [PFE_SHARERS_W-1:0] trk_pf_sharers;
  input logic pf_trk_ready;
  input logic trk_pf_upd_valid;
  input logic [HTAG_W-1:0] trk_pf_upd_tid;
  input logic [LOCAL_LINE_W-1:0] trk_pf_upd_lline;
  input logic [PF_WAY_W-1:0] trk_pf_upd_way;
  input logic [1:0] trk_pf_upd_state;
  input logic [PFE_OWNER_W-1:0] trk_pf_upd_owner;
  input logic [PFE_SHARERS_W-1:0] trk_pf_upd_sharers;
  input logic pf_trk_upd_ready;
  input logic pf_rsp_valid_p3;
  input logic [HTAG_W-1:0] pf_rsp_tid_p3;
  input logic [1:0] pf_rsp_result_p3;
  input logic [PF_WAY_W-1:0] pf_rsp_way_p3;
  input logic [1:0] pf_rsp_state_p3;
  input logic [PFE_OWNER_W-1:0] pf_rsp_owner_p3;
  input logic [PFE_SHARERS_W-1:0] pf_rsp_sharers_p3;
  input logic pf_rsp_uerr_p3;
  input logic pf_upd_done_valid;
  input logic [HTAG_W-1:0] pf_upd_done_tid;
  input logic bie_ev_ok;
  input logic pf_ev_valid_p3;
  input logic [LOCAL_LINE_W-1:0] pf_ev_lline_p3;
  input logic [PF_WAY_W-1:0] pf_ev_way_p3;
  input logic [HTAG_W-1:0] pf_ev_waiter_p3;
  input logic pf_ecc_cerr;
  input logic pf_ecc_uerr;
  input logic [LOCAL_LINE_W-1:0] pf_ecc_lline;
  input logic [PF_BANKS-1:0] queue_push_lookup;
  input logic [PF_BANKS-1:0] queue_push_update;
  input logic [PF_BANKS-1:0] queue_pop;
  input logic [PF_BANKS-1:0] queue_empty;
  input logic [PF_BANKS-1:0] queue_room;
  input logic [PF_BANKS-1:0] lookup_grant;
  input logic [PF_BANKS-1:0] update_grant;
  input logic update_issue;
  input logic [HTAG_W-1:0] update_tid;
  input logic pend_enter;
  input logic [PF_WAY_W-1:0] pend_way;
  input logic p2_valid_q;
  input logic [LOCAL_LINE_W-1:0] p2_lline_q;
  input logic p3_valid_q;
  input logic [LOCAL_LINE_W-1:0] p3_lline_q;
  input logic [1:0] p3_op_q;
  input logic [PF_WAYS-1:0] p3_reserved_q;
  input logic [TRK_N-1:0] pf_room_wait;

  // lookup port, P0
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_pf_valid && !pf_trk_ready |=> trk_pf_valid)
  else $error("trk_pf_valid dropped before pf_trk_ready");

  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n) trk_pf_valid && !pf_trk_ready |=> $stable(
      {trk_pf_op, trk_pf_tid, trk_pf_lline, trk_pf_way, trk_pf_state, trk_pf_owner, trk_pf_sharers}
  ))
  else $error("trk_pf payload changed while waiting");

  a_op_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) trk_pf_valid |-> trk_pf_op != PFOP_UPDATE)
  else $error("update on the lookup port");

  // update port, P0
  a_upd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_pf_upd_valid && !pf_trk_upd_ready |=> trk_pf_upd_valid)
  else $error("trk_pf_upd_valid dropped before pf_trk_upd_ready");

  a_upd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_pf_upd_valid && !pf_trk_upd_ready |=> $stable(
      {
        trk_pf_upd_tid,
        trk_pf_upd_lline,
        trk_pf_upd_way,
        trk_pf_upd_state,
        trk_pf_upd_owner,
        trk_pf_upd_sharers
      }
  ))
  else $error("trk_pf_upd payload changed while waiting");

  a_no_op_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_trk_ready || pf_trk_upd_ready |-> !pf_clear_busy)
  else $error("op accepted during the clear sweep");

  // bank queues
  a_queue_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((queue_push_lookup | queue_push_update) & ~queue_room) == '0)
  else $error("push into a bank queue without room for two ops");

  a_queue_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & queue_empty) == '0)
  else $error("pop from an empty bank queue");

  a_one_push_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_push_lookup))
  else $error("lookup pushed into two bank queues");

  a_one_push_update :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_push_update))
  else $error("update pushed into two bank queues");

  // P1: one lookup and one update per cycle, never both on one bank
  a_issue_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_grant))
  else $error("two lookups issued in one cycle");

  a_issue_update :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(update_grant))
  else $error("two updates issued in one cycle");

  a_issue_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (lookup_grant & update_grant) == '0)
  else $error("lookup and update on one bank in one cycle");

  a_issue_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_clear_busy |-> (lookup_grant == '0) && (update_grant == '0))
  else $error("op issued during the clear sweep");

  // same-set stall: two lookups of one set are never in P2 and P3 together
  a_same_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    p2_valid_q && p3_valid_q |-> p2_lline_q[SET_W-1:0] != p3_lline_q[SET_W-1:0])
  else $error("two lookups of one set in flight");

  // update done, the cycle after the write
  a_upd_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_issue |=> pf_upd_done_valid && (pf_upd_done_tid == $past(
      update_tid
  )))
  else $error("update done missing or with the wrong tid");

  a_upd_done_only :
  assert property (@(posedge clk) disable iff (!rst_n) pf_upd_done_valid |-> $past(update_issue))
  else $error("update done without an update");

  // results
  a_hit_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_rsp_valid_p3 && (pf_rsp_result_p3 == PFR_HIT) |-> pf_rsp_state_p3 != PFS_I)
  else $error("hit on an invalid way");

  a_alloc_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_rsp_valid_p3 && ((pf_rsp_result_p3 == PFR_EVICT) || (pf_rsp_result_p3 == PFR_REPLAY))
        |-> p3_op_q == PFOP_LOOKUP_ALLOC)
  else $error("evict or replay for a lookup that does not allocate");

  // a transaction waiting for eviction room does not look up
  a_room_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_rsp_valid_p3 |-> !pf_room_wait[pf_rsp_tid_p3[$clog2(TRK_N)-1:0]])
  else $error("lookup of a transaction that waits for eviction room");

  a_evict_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_rsp_valid_p3 && (pf_rsp_result_p3 == PFR_EVICT) |-> pf_ev_valid_p3 && bie_ev_ok &&
        (pf_ev_way_p3 == pf_rsp_way_p3) && (pf_ev_waiter_p3 == pf_rsp_tid_p3) &&
        (pf_ev_lline_p3[SET_W-1:0] == p3_lline_q[SET_W-1:0]))
  else $error("eviction result without its victim");

  a_evict_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_ev_valid_p3 |-> pf_rsp_valid_p3 && (pf_rsp_result_p3 == PFR_EVICT))
  else $error("victim sent without an eviction result");

  a_reserve_usable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pend_enter |-> rcfg_way_en[pend_way] && !p3_reserved_q[pend_way] &&
        (pf_rsp_way_p3 == pend_way) &&
        ((pf_rsp_result_p3 == PFR_MISS) || (pf_rsp_result_p3 == PFR_EVICT)))
  else $error("reserved a disabled or reserved way");

  // a sweep read reports its errors too, and gives no result
  logic sweep_p3;
  assign sweep_p3 = p3_valid_q && (p3_op_q == PFOP_SWEEP);

  a_ecc_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((pf_rsp_valid_p3 && pf_rsp_uerr_p3) -> pf_ecc_uerr) &&
        (!pf_ecc_uerr || pf_rsp_valid_p3 || sweep_p3) &&
        (!pf_ecc_cerr || pf_rsp_valid_p3 || sweep_p3))
  else $error("ECC events out of step with the result");

  // shadow of the pending-allocation table: a way is never reserved twice
  localparam int TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;
  logic [TRK_N-1:0] shadow_valid;
  logic [SET_W-1:0] shadow_set[TRK_N];
  logic [PF_WAY_W-1:0] shadow_way[TRK_N];
  logic reserved_twice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else begin
      if (update_issue) begin
        shadow_valid[update_tid[TID_W-1:0]] <= 1'b0;
      end
      if (pend_enter) begin
        shadow_valid[pf_rsp_tid_p3[TID_W-1:0]] <= 1'b1;
        shadow_set[pf_rsp_tid_p3[TID_W-1:0]]   <= p3_lline_q[SET_W-1:0];
        shadow_way[pf_rsp_tid_p3[TID_W-1:0]]   <= pend_way;
      end
    end
  end

  always_comb begin
    reserved_twice = 1'b0;
    for (int r = 0; r < TRK_N; r++) begin
      if (shadow_valid[r] && (shadow_set[r] == p3_lline_q[SET_W-1:0]) &&
          (shadow_way[r] == pend_way)) begin
        reserved_twice = 1'b1;
      end
    end
  end

  a_reserved_twice :
  assert property (@(posedge clk) disable iff (!rst_n) pend_enter |-> !reserved_twice)
  else $error("way reserved twice");

  // a way is disabled while an allocation into it is in flight
  logic [PF_WAYS-1:0] way_en_d;
  logic [PF_WAYS-1:0] reserved_ways;
  always_ff @(posedge clk) way_en_d <= rcfg_way_en;
  always_comb begin
    reserved_ways = '0;
    for (int r = 0; r < TRK_N; r++) begin
      if (shadow_valid[r]) reserved_ways[shadow_way[r]] = 1'b1;
    end
  end

  c_disable_reserved_way :
  cover property (@(posedge clk) disable iff (!rst_n)
    (reserved_ways & way_en_d & ~rcfg_way_en) != '0);

  // a bank is without room for at most ROOM_GAP cycles in a row outside a clear (bankroom-gap)
  localparam int ROOM_GAP = 12;
  int full_run_q[PF_BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < PF_BANKS; b++) full_run_q[b] <= 0;
    end else begin
      for (int b = 0; b < PF_BANKS; b++) begin
        full_run_q[b] <= (queue_room[b] || pf_clear_busy || rcfg_pf_clear) ? 0 : full_run_q[b] + 1;
      end
    end
  end

  for (genvar g = 0; g < PF_BANKS; g++) begin : g_room_gap
    a_bank_room_gap :
    assert property (@(posedge clk) disable iff (!rst_n) full_run_q[g] <= ROOM_GAP)
    else $error("bank %0d without room for %0d cycles", g, full_run_q[g]);
  end

  // clear sweep: one cycle per set of a bank
  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_pf_clear && !pf_clear_busy |=> pf_clear_busy [* BANK_SETS] ##1 !pf_clear_busy)
  else $error("clear sweep length");

endmodule

bind vhn_pf vhn_pf_chk #(
    .PF_SETS(PF_SETS),
    .TRK_N  (TRK_N)
) u_chk (.*);
