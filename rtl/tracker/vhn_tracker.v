module vhn_tracker #(
    parameter integer TRK_N = 128,
    parameter integer TRK_WB_N = 4,
    parameter integer TRK_EV_N = 20,
    parameter integer TRK_SWEEP_N = 32
) (
    clk,
    rst_n,
    rcfg_mode,
    rcfg_socket_en,
    reg_port_socket,
    ing_req_valid_s1,
    ing_req_flit_s1,
    trk_gen_ok,
    trk_wb_ok,
    trk_alloc_valid,
    trk_alloc_tid,
    amap_req_valid_s3,
    amap_req_port_s3,
    amap_req_flit_s3,
    amap_req_lline_s3,
    amap_req_dec_s3,
    amap_req_epoch_s3,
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
    trk_prb_valid,
    trk_prb_tid,
    trk_prb_opc,
    trk_prb_sline,
    trk_prb_targets,
    prb_trk_ready,
    prb_done_valid,
    prb_done_tid,
    prb_done_dirty,
    prb_done_holders,
    prb_done_owner_valid,
    prb_done_owner,
    ing_rsp_valid,
    ing_rsp_hdr,
    trk_merge_vec,
    trk_mrd_valid,
    trk_mrd_tid,
    trk_mrd_lline,
    mem_mrd_ready,
    mem_mrd_done_valid,
    mem_mrd_done_tid,
    mem_mrd_done_poison,
    trk_mwr_valid,
    trk_mwr_tid,
    trk_mwr_lline,
    trk_mwr_poison,
    mem_mwr_ready,
    trk_rsv_valid,
    trk_rsv_tid,
    mem_rsv_ready,
    mem_wr_done_valid,
    mem_wr_done_tid,
    aio_query_tid,
    trk_aio_lline,
    trk_aio_addr,
    trk_aio_opc,
    trk_aio_aop,
    trk_aio_asize,
    aio_done_valid,
    aio_done_tid,
    trk_rsp_valid,
    trk_rsp_port,
    trk_rsp_hdr,
    egr_rsp_ready,
    rcfg_snap,
    trk_snap_empty,
    trk_err_valid,
    trk_err_code,
    trk_err_addr
);

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [1:0] rcfg_mode;
  input wire [NUM_SOCKETS-1:0] rcfg_socket_en;
  input wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;

  // reservations for requests in the decode stages
  input wire ing_req_valid_s1;
  input wire [REQ_W-1:0] ing_req_flit_s1;
  output wire trk_gen_ok;
  output wire trk_wb_ok;

  // allocation, cycle 4; the allocated entry's data slot is opened at the same time
  output wire trk_alloc_valid;
  output wire [HTAG_W-1:0] trk_alloc_tid;
  input wire amap_req_valid_s3;
  input wire [PORT_W-1:0] amap_req_port_s3;
  input wire [REQ_W-1:0] amap_req_flit_s3;
  input wire [LOCAL_LINE_W-1:0] amap_req_lline_s3;
  input wire [1:0] amap_req_dec_s3;
  input wire amap_req_epoch_s3;

  // probe-filter lookups and updates
  output wire trk_pf_valid;
  output wire [1:0] trk_pf_op;
  output wire [HTAG_W-1:0] trk_pf_tid;
  output wire [LOCAL_LINE_W-1:0] trk_pf_lline;
  output wire [PF_WAY_W-1:0] trk_pf_way;
  output wire [1:0] trk_pf_state;
  output wire [PFE_OWNER_W-1:0] trk_pf_owner;
  output wire [PFE_SHARERS_W-1:0] trk_pf_sharers;
  input wire pf_trk_ready;

  // probe-filter results, P3
  input wire pf_rsp_valid_p3;
  input wire [HTAG_W-1:0] pf_rsp_tid_p3;
  input wire [1:0] pf_rsp_result_p3;
  input wire [PF_WAY_W-1:0] pf_rsp_way_p3;
  input wire [1:0] pf_rsp_state_p3;
  input wire [PFE_OWNER_W-1:0] pf_rsp_owner_p3;
  input wire [PFE_SHARERS_W-1:0] pf_rsp_sharers_p3;
  input wire pf_rsp_uerr_p3;
  input wire pf_upd_done_valid;
  input wire [HTAG_W-1:0] pf_upd_done_tid;

  // eviction entries from the back-invalidation engine
  input wire bie_ev_valid;
  input wire [LOCAL_LINE_W-1:0] bie_ev_lline;
  input wire [LINE_ADDR_W-1:0] bie_ev_sline;
  input wire [PF_WAY_W-1:0] bie_ev_way;
  output wire trk_ev_ready;
  output wire trk_ev_ok;
  output wire [HTAG_W-1:0] trk_ev_tid;
  output wire trk_ev_retire_valid;
  output wire [HTAG_W-1:0] trk_ev_retire_tid;
  input wire bie_release_valid;
  input wire [HTAG_W-1:0] bie_release_tid;

  // probes
  output wire trk_prb_valid;
  output wire [HTAG_W-1:0] trk_prb_tid;
  output wire [2:0] trk_prb_opc;
  output wire [LINE_ADDR_W-1:0] trk_prb_sline;
  output wire [NUM_SOCKETS-1:0] trk_prb_targets;
  input wire prb_trk_ready;
  input wire prb_done_valid;
  input wire [HTAG_W-1:0] prb_done_tid;
  input wire prb_done_dirty;
  input wire [NUM_SOCKETS-1:0] prb_done_holders;
  input wire prb_done_owner_valid;
  input wire [SOCKET_W-1:0] prb_done_owner;

  // socket responses, one lane per port
  input wire [NUM_PORTS-1:0] ing_rsp_valid;
  input wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  output wire [TRK_N-1:0] trk_merge_vec;

  // memory reads
  output wire trk_mrd_valid;
  output wire [HTAG_W-1:0] trk_mrd_tid;
  output wire [LOCAL_LINE_W-1:0] trk_mrd_lline;
  input wire mem_mrd_ready;
  input wire mem_mrd_done_valid;
  input wire [HTAG_W-1:0] mem_mrd_done_tid;
  input wire mem_mrd_done_poison;

  // memory writes of a whole slot, and write-buffer reservations for merges
  output wire trk_mwr_valid;
  output wire [HTAG_W-1:0] trk_mwr_tid;
  output wire [LOCAL_LINE_W-1:0] trk_mwr_lline;
  output wire trk_mwr_poison;
  input wire mem_mwr_ready;
  output wire trk_rsv_valid;
  output wire [HTAG_W-1:0] trk_rsv_tid;
  input wire mem_rsv_ready;
  input wire mem_wr_done_valid;
  input wire [HTAG_W-1:0] mem_wr_done_tid;

  // atomics and I/O: entry lookup and merge completion
  input wire [HTAG_W-1:0] aio_query_tid;
  output wire [LOCAL_LINE_W-1:0] trk_aio_lline;
  output wire [SYS_ADDR_W-1:0] trk_aio_addr;
  output wire [3:0] trk_aio_opc;
  output wire [REQ_AOP_W-1:0] trk_aio_aop;
  output wire trk_aio_asize;
  input wire aio_done_valid;
  input wire [HTAG_W-1:0] aio_done_tid;

  // responses to requesters
  output wire trk_rsp_valid;
  output wire [PORT_W-1:0] trk_rsp_port;
  output wire [RSP_HDR_W-1:0] trk_rsp_hdr;
  input wire [NUM_PORTS-1:0] egr_rsp_ready;

  // reconfiguration
  input wire rcfg_snap;
  output wire trk_snap_empty;

  // errors
  output wire trk_err_valid;
  output wire [3:0] trk_err_code;
  output wire [LINE_ADDR_W-1:0] trk_err_addr;

endmodule
