module vhn_bie_chk #(
    parameter int TRK_N = 128,
    parameter int TRK_EV_N = 20
) (
    clk,
    rst_n,
    pf_ev_valid_p3,
    pf_ev_lline_p3,
    pf_ev_way_p3,
    pf_ev_waiter_p3,
    bie_ev_ok,
    bie_rev_valid,
    bie_rev_lline,
    amap_rev_valid,
    amap_rev_ok,
    amap_rev_sline,
    bie_ev_valid,
    bie_ev_lline,
    bie_ev_sline,
    bie_ev_way,
    bie_ev_noprobe,
    trk_ev_ready,
    trk_ev_ok,
    trk_ev_tid,
    trk_ev_retire_valid,
    trk_ev_retire_tid,
    bie_release_valid,
    bie_release_tid,
    bie_err_valid,
    bie_err_code,
    bie_err_addr,
    count_q,
    undecoded_q,
    claimed_q,
    waiter_valid_q,
    head_gone,
    drop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;
  localparam int EV_DEPTH = 4;
  localparam int CLAIMED_W = $clog2(TRK_N + 1) + 1;

  input logic clk;
  input logic rst_n;
  input logic pf_ev_valid_p3;
  input logic [LOCAL_LINE_W-1:0] pf_ev_lline_p3;
  input logic [PF_WAY_W-1:0] pf_ev_way_p3;
  input logic [HTAG_W-1:0] pf_ev_waiter_p3;
  input logic bie_ev_ok;
  input logic bie_rev_valid;
  input logic [LOCAL_LINE_W-1:0] bie_rev_lline;
  input logic amap_rev_valid;
  input logic amap_rev_ok;
  input logic [LINE_ADDR_W-1:0] amap_rev_sline;
  input logic bie_ev_valid;
  input logic [LOCAL_LINE_W-1:0] bie_ev_lline;
  input logic [LINE_ADDR_W-1:0] bie_ev_sline;
  input logic [PF_WAY_W-1:0] bie_ev_way;
  input logic bie_ev_noprobe;
  input logic trk_ev_ready;
  input logic trk_ev_ok;
  input logic [HTAG_W-1:0] trk_ev_tid;
  input logic trk_ev_retire_valid;
  input logic [HTAG_W-1:0] trk_ev_retire_tid;
  input logic head_gone;
  input logic drop;
  input logic bie_release_valid;
  input logic [HTAG_W-1:0] bie_release_tid;
  input logic bie_err_valid;
  input logic [3:0] bie_err_code;
  input logic [LINE_ADDR_W-1:0] bie_err_addr;
  input logic [2:0] count_q;
  input logic [2:0] undecoded_q;
  input logic [CLAIMED_W-1:0] claimed_q;
  input logic [TRK_N-1:0] waiter_valid_q;

  // victims are taken only when room was promised
  a_victim_room :
  assert property (@(posedge clk) disable iff (!rst_n) pf_ev_valid_p3 |-> bie_ev_ok)
  else $error("victim from the probe filter without bie_ev_ok");

  // eviction queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_q <= EV_DEPTH) && (undecoded_q <= count_q))
  else $error("eviction queue count out of range");

  a_queue_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) pf_ev_valid_p3 |-> count_q < EV_DEPTH)
  else $error("victim pushed into a full queue");

  a_queue_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) bie_ev_valid |-> count_q != 0)
  else $error("eviction presented from an empty queue");

  // eviction entries never outrun the pool
  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (claimed_q >= (CLAIMED_W)'(count_q)) && (claimed_q <= (CLAIMED_W)'(TRK_EV_N)))
  else $error("more evictions than eviction entries");

  // reverse decode answered one cycle later
  a_rev_answer :
  assert property (@(posedge clk) disable iff (!rst_n) bie_rev_valid |=> amap_rev_valid)
  else $error("reverse decode not answered in one cycle");

  a_rev_only :
  assert property (@(posedge clk) disable iff (!rst_n) amap_rev_valid |-> $past(bie_rev_valid))
  else $error("reverse decode answer without a request");

  // eviction entry request to the tracker
  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bie_ev_valid && !trk_ev_ready |=> bie_ev_valid || head_gone)
  else $error("bie_ev_valid dropped before trk_ev_ready");

  a_ev_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bie_ev_valid && !trk_ev_ready |=> $stable(
      {bie_ev_lline, bie_ev_sline, bie_ev_way, bie_ev_noprobe}
  ))
  else $error("eviction payload changed while waiting");

  // a victim with no system address carries its local line in place of one
  a_ev_noprobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    bie_ev_valid && bie_ev_noprobe |-> bie_ev_sline == (LINE_ADDR_W)'(bie_ev_lline))
  else $error("eviction without probes carries a system address");

  a_ev_tid_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    bie_ev_valid && trk_ev_ready |-> !waiter_valid_q[trk_ev_tid[TID_W-1:0]])
  else $error("eviction entry given out twice");

  // retirement and release
  a_retire_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ev_retire_valid |-> waiter_valid_q[trk_ev_retire_tid[TID_W-1:0]])
  else $error("retirement of an eviction entry with no waiter");

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n) bie_release_valid |-> $past(
      trk_ev_retire_valid || drop
  ))
  else $error("release without a retirement or a dropped victim");

  // a victim whose way was written invalid while queued leaves without an entry, and its waiter
  // is released in the next cycle
  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> head_gone && !bie_ev_valid && !trk_ev_retire_valid ##1 bie_release_valid)
  else $error("dropped victim without the release of its waiter");

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    bie_err_valid |-> (bie_err_code == 4'd1) && $past(
      amap_rev_valid && !amap_rev_ok
  ))
  else $error("error without a failed reverse decode");

endmodule

bind vhn_bie vhn_bie_chk #(
    .TRK_N(TRK_N),
    .TRK_EV_N(TRK_EV_N)
) u_chk (.*);
