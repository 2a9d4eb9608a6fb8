module vhn_bie #(
    parameter integer TRK_N = 128,
    parameter integer TRK_EV_N = 20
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
    trk_ev_ready,
    trk_ev_ok,
    trk_ev_tid,
    trk_ev_retire_valid,
    trk_ev_retire_tid,
    bie_release_valid,
    bie_release_tid,
    bie_err_valid,
    bie_err_code,
    bie_err_addr
);

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"

  input wire clk;
  input wire rst_n;

  // victim from the probe filter
  input wire pf_ev_valid_p3;
  input wire [LOCAL_LINE_W-1:0] pf_ev_lline_p3;
  input wire [PF_WAY_W-1:0] pf_ev_way_p3;
  input wire [HTAG_W-1:0] pf_ev_waiter_p3;
  output wire bie_ev_ok;

  // reverse decode of the victim line
  output wire bie_rev_valid;
  output wire [LOCAL_LINE_W-1:0] bie_rev_lline;
  input wire amap_rev_valid;
  input wire amap_rev_ok;
  input wire [LINE_ADDR_W-1:0] amap_rev_sline;

  // eviction entry allocation in the tracker
  output wire bie_ev_valid;
  output wire [LOCAL_LINE_W-1:0] bie_ev_lline;
  output wire [LINE_ADDR_W-1:0] bie_ev_sline;
  output wire [PF_WAY_W-1:0] bie_ev_way;
  input wire trk_ev_ready;
  input wire trk_ev_ok;
  input wire [HTAG_W-1:0] trk_ev_tid;

  // release of the waiting allocation when its eviction retires
  input wire trk_ev_retire_valid;
  input wire [HTAG_W-1:0] trk_ev_retire_tid;
  output wire bie_release_valid;
  output wire [HTAG_W-1:0] bie_release_tid;

  output wire bie_err_valid;
  output wire [3:0] bie_err_code;
  output wire [LINE_ADDR_W-1:0] bie_err_addr;

endmodule
