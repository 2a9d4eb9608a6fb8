module vhn_pf #(
    parameter integer PF_SETS = 8192,
    parameter integer TRK_N = 128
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
    pf_ecc_lline
);

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"

  input wire clk;
  input wire rst_n;

  // configuration and the clear sweep
  input wire [PF_WAYS-1:0] rcfg_way_en;
  input wire rcfg_pf_clear;
  output wire pf_clear_busy;

  // lookups and updates, P0
  input wire trk_pf_valid;
  input wire [1:0] trk_pf_op;
  input wire [HTAG_W-1:0] trk_pf_tid;
  input wire [LOCAL_LINE_W-1:0] trk_pf_lline;
  input wire [PF_WAY_W-1:0] trk_pf_way;
  input wire [1:0] trk_pf_state;
  input wire [PFE_OWNER_W-1:0] trk_pf_owner;
  input wire [PFE_SHARERS_W-1:0] trk_pf_sharers;
  output wire pf_trk_ready;

  // lookup results, P3
  output wire pf_rsp_valid_p3;
  output wire [HTAG_W-1:0] pf_rsp_tid_p3;
  output wire [1:0] pf_rsp_result_p3;
  output wire [PF_WAY_W-1:0] pf_rsp_way_p3;
  output wire [1:0] pf_rsp_state_p3;
  output wire [PFE_OWNER_W-1:0] pf_rsp_owner_p3;
  output wire [PFE_SHARERS_W-1:0] pf_rsp_sharers_p3;
  output wire pf_rsp_uerr_p3;

  // update has passed P1
  output wire pf_upd_done_valid;
  output wire [HTAG_W-1:0] pf_upd_done_tid;

  // victim of an eviction result, to the back-invalidation engine
  input wire bie_ev_ok;
  output wire pf_ev_valid_p3;
  output wire [LOCAL_LINE_W-1:0] pf_ev_lline_p3;
  output wire [PF_WAY_W-1:0] pf_ev_way_p3;
  output wire [HTAG_W-1:0] pf_ev_waiter_p3;

  // ECC events
  output wire pf_ecc_cerr;
  output wire pf_ecc_uerr;
  output wire [LOCAL_LINE_W-1:0] pf_ecc_lline;

endmodule
