module vhn_top #(
    parameter integer TRK_N = 128,
    parameter integer TRK_WB_N = 4,
    parameter integer TRK_EV_N = 20,
    parameter integer TRK_SWEEP_N = 32,
    parameter integer PF_SETS = 8192,
    parameter integer WB_LINES = 64
) (
    clk,
    rst_n,
    req_in_valid,
    req_in_flit,
    req_in_credit,
    rsp_in_valid,
    rsp_in_hdr,
    rsp_in_data,
    rsp_in_mask,
    rsp_in_credit,
    prb_out_valid,
    prb_out_flit,
    prb_out_credit,
    rsp_out_valid,
    rsp_out_hdr,
    rsp_out_data,
    rsp_out_credit,
    link_up,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_ruser,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wuser,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    home_ready,
    irq_error,
    sync_flood_req,
    reconfig_busy
);

  // the shared include files define more names than the top uses
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [NUM_PORTS-1:0] req_in_valid;
  input wire [NUM_PORTS*REQ_W-1:0] req_in_flit;
  output wire [NUM_PORTS-1:0] req_in_credit;
  input wire [NUM_PORTS-1:0] rsp_in_valid;
  input wire [NUM_PORTS*RSP_HDR_W-1:0] rsp_in_hdr;
  input wire [NUM_PORTS*LINE_BITS-1:0] rsp_in_data;
  input wire [NUM_PORTS*LINE_BYTES-1:0] rsp_in_mask;
  output wire [NUM_PORTS-1:0] rsp_in_credit;
  output wire [NUM_PORTS-1:0] prb_out_valid;
  output wire [NUM_PORTS*PRB_W-1:0] prb_out_flit;
  input wire [NUM_PORTS-1:0] prb_out_credit;
  output wire [NUM_PORTS-1:0] rsp_out_valid;
  output wire [NUM_PORTS*RSP_HDR_W-1:0] rsp_out_hdr;
  output wire [NUM_PORTS*LINE_BITS-1:0] rsp_out_data;
  input wire [NUM_PORTS-1:0] rsp_out_credit;
  input wire [NUM_PORTS-1:0] link_up;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [LOCAL_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [LINE_BITS-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_ruser;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [LOCAL_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [LINE_BITS-1:0] m_axi_wdata;
  output wire [LINE_BYTES-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wuser;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire home_ready;
  output wire irq_error;
  output wire sync_flood_req;
  output wire reconfig_busy;

  wire rst_sync_n;

  // ingress
  wire ing_req_valid_s1;
  wire [PORT_W-1:0] ing_req_port_s1;
  wire [REQ_W-1:0] ing_req_flit_s1;
  wire [NUM_PORTS-1:0] ing_rsp_valid;
  wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  wire ing_dw_valid;
  wire [HTAG_W-1:0] ing_dw_slot;
  wire [LINE_BITS-1:0] ing_dw_data;
  wire ing_mw_valid;
  wire [HTAG_W-1:0] ing_mw_tid;
  wire [LINE_BITS-1:0] ing_mw_data;
  wire [LINE_BYTES-1:0] ing_mw_mask;

  // addr map
  wire amap_req_valid_s3;
  wire [PORT_W-1:0] amap_req_port_s3;
  wire [REQ_W-1:0] amap_req_flit_s3;
  wire [LOCAL_LINE_W-1:0] amap_req_lline_s3;
  wire [1:0] amap_req_dec_s3;
  wire amap_req_epoch_s3;
  wire amap_busy;
  wire amap_rev_valid;
  wire amap_rev_ok;
  wire [LINE_ADDR_W-1:0] amap_rev_sline;

  // tracker
  wire trk_gen_ok;
  wire trk_wb_ok;
  wire trk_alloc_valid;
  wire [HTAG_W-1:0] trk_alloc_tid;
  wire trk_pf_valid;
  wire [1:0] trk_pf_op;
  wire [HTAG_W-1:0] trk_pf_tid;
  wire [LOCAL_LINE_W-1:0] trk_pf_lline;
  wire [PF_WAY_W-1:0] trk_pf_way;
  wire [1:0] trk_pf_state;
  wire [PFE_OWNER_W-1:0] trk_pf_owner;
  wire [PFE_SHARERS_W-1:0] trk_pf_sharers;
  wire trk_pf_upd_valid;
  wire [HTAG_W-1:0] trk_pf_upd_tid;
  wire [LOCAL_LINE_W-1:0] trk_pf_upd_lline;
  wire [PF_WAY_W-1:0] trk_pf_upd_way;
  wire [1:0] trk_pf_upd_state;
  wire [PFE_OWNER_W-1:0] trk_pf_upd_owner;
  wire [PFE_SHARERS_W-1:0] trk_pf_upd_sharers;
  wire trk_ev_ready;
  wire trk_ev_ok;
  wire [HTAG_W-1:0] trk_ev_tid;
  wire trk_ev_retire_valid;
  wire [HTAG_W-1:0] trk_ev_retire_tid;
  wire trk_prb_valid;
  wire [HTAG_W-1:0] trk_prb_tid;
  wire [2:0] trk_prb_opc;
  wire [LINE_ADDR_W-1:0] trk_prb_sline;
  wire [NUM_SOCKETS-1:0] trk_prb_targets;
  wire [TRK_N-1:0] trk_merge_vec;
  wire trk_mrd_valid;
  wire [HTAG_W-1:0] trk_mrd_tid;
  wire [LOCAL_LINE_W-1:0] trk_mrd_lline;
  wire trk_mwr_valid;
  wire [HTAG_W-1:0] trk_mwr_tid;
  wire [LOCAL_LINE_W-1:0] trk_mwr_lline;
  wire trk_mwr_poison;
  wire trk_rsv_valid;
  wire [HTAG_W-1:0] trk_rsv_tid;
  wire [LOCAL_LINE_W-1:0] trk_aio_lline;
  wire [SYS_ADDR_W-1:0] trk_aio_addr;
  wire [3:0] trk_aio_opc;
  wire [REQ_AOP_W-1:0] trk_aio_aop;
  wire trk_aio_asize;
  wire trk_rsp_valid;
  wire [PORT_W-1:0] trk_rsp_port;
  wire [RSP_HDR_W-1:0] trk_rsp_hdr;
  wire trk_pull_valid;
  wire [PORT_W-1:0] trk_pull_port;
  wire [RSP_HDR_W-1:0] trk_pull_hdr;
  wire trk_snap_empty;
  wire trk_err_valid;
  wire [3:0] trk_err_code;
  wire [LINE_ADDR_W-1:0] trk_err_addr;

  // pf
  wire pf_clear_busy;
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
  wire pf_ev_valid_p3;
  wire [LOCAL_LINE_W-1:0] pf_ev_lline_p3;
  wire [PF_WAY_W-1:0] pf_ev_way_p3;
  wire [HTAG_W-1:0] pf_ev_waiter_p3;
  wire pf_ecc_cerr;
  wire pf_ecc_uerr;
  wire [LOCAL_LINE_W-1:0] pf_ecc_lline;

  // bie
  wire bie_ev_ok;
  wire bie_rev_valid;
  wire [LOCAL_LINE_W-1:0] bie_rev_lline;
  wire bie_ev_valid;
  wire [LOCAL_LINE_W-1:0] bie_ev_lline;
  wire [LINE_ADDR_W-1:0] bie_ev_sline;
  wire [PF_WAY_W-1:0] bie_ev_way;
  wire bie_ev_noprobe;
  wire bie_release_valid;
  wire [HTAG_W-1:0] bie_release_tid;
  wire bie_err_valid;
  wire [3:0] bie_err_code;
  wire [LINE_ADDR_W-1:0] bie_err_addr;

  // probe
  wire prb_trk_ready;
  wire prb_flush_ready;
  wire [NUM_PORTS-1:0] prb_egr_valid;
  wire [PRB_W-1:0] prb_egr_flit;
  wire prb_done_valid;
  wire [HTAG_W-1:0] prb_done_tid;
  wire prb_done_dirty;
  wire [NUM_SOCKETS-1:0] prb_done_holders;
  wire prb_done_owner_valid;
  wire [SOCKET_W-1:0] prb_done_owner;
  wire prb_err_valid;
  wire [3:0] prb_err_code;
  wire [LINE_ADDR_W-1:0] prb_err_addr;

  // mem
  wire mem_mrd_ready;
  wire mem_mrd_done_valid;
  wire [HTAG_W-1:0] mem_mrd_done_tid;
  wire mem_mrd_done_poison;
  wire mem_dw_valid;
  wire [HTAG_W-1:0] mem_dw_slot;
  wire [LINE_BITS-1:0] mem_dw_data;
  wire mem_mwr_ready;
  wire mem_dr_valid;
  wire [HTAG_W-1:0] mem_dr_slot;
  wire mem_rsv_ready;
  wire mem_aio_ready;
  wire mem_wr_done_valid;
  wire [HTAG_W-1:0] mem_wr_done_tid;
  localparam integer WB_LINE_W = $clog2(WB_LINES);
  wire [WB_LINE_W-1:0] mem_wr_done_line;
  wire mem_wr_done_moved;
  wire [WB_LINE_W-1:0] mem_wr_done_from;
  wire mem_wr_resp_valid;
  wire [WB_LINE_W-1:0] mem_wr_resp_line;
  wire trk_flip_ok;
  wire mem_err_valid;
  wire [3:0] mem_err_code;
  wire [LINE_ADDR_W-1:0] mem_err_addr;

  // databuf
  wire dbuf_ing_ready;
  wire dbuf_mem_wready;
  wire dbuf_mem_wdropped;
  wire dbuf_egr_rready;
  wire dbuf_egr_rvalid;
  wire [LINE_BITS-1:0] dbuf_egr_rdata;
  wire dbuf_mem_rready;
  wire dbuf_mem_rvalid;
  wire [LINE_BITS-1:0] dbuf_mem_rdata;
  wire dbuf_aio_rready;
  wire dbuf_aio_rvalid;
  wire [LINE_BITS-1:0] dbuf_aio_rdata;

  // atomic io
  wire aio_ing_ready;
  wire [HTAG_W-1:0] aio_query_tid;
  wire aio_dr_valid;
  wire [HTAG_W-1:0] aio_dr_slot;
  wire aio_mwr_valid;
  wire [HTAG_W-1:0] aio_mwr_tid;
  wire [LOCAL_LINE_W-1:0] aio_mwr_lline;
  wire [LINE_BITS-1:0] aio_mwr_data;
  wire aio_mwr_poison;
  wire aio_done_valid;
  wire [HTAG_W-1:0] aio_done_tid;

  // egress
  wire [NUM_PORTS-1:0] egr_prb_ready;
  wire [NUM_PORTS-1:0] egr_rsp_ready;
  wire [NUM_PORTS-1:0] egr_rsp_ready_both;
  wire egr_dr_valid;
  wire [HTAG_W-1:0] egr_dr_slot;

  // reconfig
  wire rcfg_busy;
  wire rcfg_refused;
  wire [CMD_OP_W-1:0] rcfg_last_op;
  wire rcfg_home_ready;
  wire [1:0] rcfg_mode;
  wire [PF_WAYS-1:0] rcfg_way_en;
  wire [NUM_SOCKETS-1:0] rcfg_socket_en;
  wire rcfg_epoch;
  wire rcfg_arb_hold;
  wire [NUM_PORTS-1:0] rcfg_port_req_en;
  wire rcfg_pf_clear;
  wire rcfg_snap;
  wire rcfg_flush_valid;
  wire [NUM_SOCKETS-1:0] rcfg_flush_targets;
  wire rcfg_err_valid;
  wire [3:0] rcfg_err_code;
  wire [LINE_ADDR_W-1:0] rcfg_err_addr;
  wire [PORT_W:0] rcfg_unexp_count;

  // ras
  wire ras_log_valid;
  wire ras_log_fatal;
  wire [3:0] ras_log_code;
  wire [LINE_ADDR_W-1:0] ras_log_addr;
  wire [15:0] ras_log_count;
  wire [15:0] ras_cerr_count;

  // loss of a socket, timeouts and the error-log extensions
  wire ras_tick;
  wire [NUM_PORTS-1:0] ras_port_lost;
  wire [NUM_PORTS-1:0] ras_port_gone;
  wire [NUM_PORTS-1:0] ras_port_absent;
  wire [NUM_PORTS-1:0] ing_rsp_idle;
  wire ras_lost_valid;
  wire [SOCKET_W-1:0] ras_lost_socket;
  wire ras_log_overflow;
  wire [PORT_W-1:0] ras_log_port;
  wire [HTAG_W-1:0] ras_log_tid;
  wire [ERR_CLASSES*ERR_CLASS_W-1:0] ras_class_count;
  wire [TIMEOUT_W-1:0] reg_timeout;
  wire [PORT_W:0] trk_unexp_count;
  wire [TRK_N-1:0] trk_sock_wait;
  wire [TRK_N*PORT_W-1:0] trk_ent_port;
  wire [NUM_PORTS-1:0] trk_wr_open;
  wire trk_aio_poison;
  wire trk_mw_cancel_valid;
  wire [HTAG_W-1:0] trk_mw_cancel_tid;
  wire aio_cancel_ready;
  wire [NUM_SOCKETS-1:0] prb_done_lost;
  wire [NUM_PORTS-1:0] prb_ack_open;
  wire [PORT_W:0] prb_unexp_count;
  wire [NUM_SOCKETS-1:0] prb_timeout_sockets;
  wire [NUM_PORTS-1:0] egr_credit_wait;
  wire [NUM_PORTS-1:0] egr_prb_held;
  wire [NUM_SOCKETS-1:0] rcfg_flush_wait;
  wire prb_done_dropped;

  // regs
  wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  wire [2*AMAP_CFG_W-1:0] reg_amap_cfg;
  wire reg_irq_en;
  wire reg_sync_flood_en;
  wire reg_cmd_valid;
  wire [CMD_OP_W-1:0] reg_cmd_op;
  wire [CMD_ARG_W-1:0] reg_cmd_arg;
  wire reg_err_clear;

  // performance counters
  wire ing_req_stall;
  wire trk_prb_bcast;
  wire [MEM_EVENT_W-1:0] mem_perf_event;
  wire reg_perf_freeze;
  wire reg_perf_clear;
  wire reg_perf_read;
  wire [PERF_INDEX_W-1:0] reg_perf_index;
  wire reg_perf_hi;
  wire [31:0] perf_rdata;

  vhn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // request buffers that are empty, for a socket removal
  wire [NUM_PORTS-1:0] ing_req_empty;

  vhn_ingress #(
      .TRK_N(TRK_N)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_sync_n),
      .req_in_valid(req_in_valid),
      .req_in_flit(req_in_flit),
      .req_in_credit(req_in_credit),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_hdr(rsp_in_hdr),
      .rsp_in_data(rsp_in_data),
      .rsp_in_mask(rsp_in_mask),
      .rsp_in_credit(rsp_in_credit),
      .rcfg_home_ready(rcfg_home_ready),
      .rcfg_arb_hold(rcfg_arb_hold),
      .rcfg_port_req_en(rcfg_port_req_en),
      .trk_gen_ok(trk_gen_ok),
      .trk_wb_ok(trk_wb_ok),
      .ing_req_valid_s1(ing_req_valid_s1),
      .ing_req_port_s1(ing_req_port_s1),
      .ing_req_flit_s1(ing_req_flit_s1),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_hdr(ing_rsp_hdr),
      .ing_dw_valid(ing_dw_valid),
      .ing_dw_slot(ing_dw_slot),
      .ing_dw_data(ing_dw_data),
      .dbuf_ing_ready(dbuf_ing_ready),
      .trk_merge_vec(trk_merge_vec),
      .ing_mw_valid(ing_mw_valid),
      .ing_mw_tid(ing_mw_tid),
      .ing_mw_data(ing_mw_data),
      .ing_mw_mask(ing_mw_mask),
      .aio_ing_ready(aio_ing_ready),
      .ras_port_lost(ras_port_lost),
      .trk_wr_open(trk_wr_open),
      .prb_ack_open(prb_ack_open),
      .ing_rsp_idle(ing_rsp_idle),
      .ing_req_stall(ing_req_stall),
      .ing_req_empty(ing_req_empty)
  );

  vhn_addr_map u_addr_map (
      .clk(clk),
      .rst_n(rst_sync_n),
      .reg_amap_cfg(reg_amap_cfg),
      .rcfg_epoch(rcfg_epoch),
      .ing_req_valid_s1(ing_req_valid_s1),
      .ing_req_port_s1(ing_req_port_s1),
      .ing_req_flit_s1(ing_req_flit_s1),
      .amap_req_valid_s3(amap_req_valid_s3),
      .amap_req_port_s3(amap_req_port_s3),
      .amap_req_flit_s3(amap_req_flit_s3),
      .amap_req_lline_s3(amap_req_lline_s3),
      .amap_req_dec_s3(amap_req_dec_s3),
      .amap_req_epoch_s3(amap_req_epoch_s3),
      .amap_busy(amap_busy),
      .bie_rev_valid(bie_rev_valid),
      .bie_rev_lline(bie_rev_lline),
      .amap_rev_valid(amap_rev_valid),
      .amap_rev_ok(amap_rev_ok),
      .amap_rev_sline(amap_rev_sline)
  );

  // way-disable sweep
  wire rcfg_sw_valid;
  wire [$clog2(PF_SETS)-1:0] rcfg_sw_set;
  wire pf_sw_ready;
  wire pf_sw_valid_p3;
  wire [PF_WAYS-1:0] pf_sw_ways_p3;
  wire [PF_WAYS*(LOCAL_LINE_W-$clog2(PF_SETS))-1:0] pf_sw_tags_p3;
  wire rcfg_sv_valid;
  wire [LOCAL_LINE_W-1:0] rcfg_sv_lline;
  wire [PF_WAY_W-1:0] rcfg_sv_way;
  wire bie_sv_ready;
  wire bie_sw_valid;
  wire [LOCAL_LINE_W-1:0] bie_sw_lline;
  wire [LINE_ADDR_W-1:0] bie_sw_sline;
  wire [PF_WAY_W-1:0] bie_sw_way;
  wire bie_sw_noprobe;
  wire trk_sw_ready;
  wire trk_sw_busy;
  wire bie_sw_busy;

  // socket removal
  wire rcfg_sw_remove;
  wire rcfg_sw_hold;
  wire [NUM_SOCKETS-1:0] rcfg_bcast_en;
  wire [NUM_SOCKETS-1:0] rcfg_grant_refuse;
  wire [SOCKET_W-1:0] rcfg_sw_socket;
  wire rcfg_sw_owned;

  // eviction room order
  wire [$clog2(TRK_N+1)-1:0] bie_ev_free;
  wire [TRK_N-1:0] pf_room_wait;
  wire [PF_BANKS-1:0] pf_bank_room;

  vhn_tracker #(
      .TRK_N(TRK_N),
      .TRK_WB_N(TRK_WB_N),
      .TRK_EV_N(TRK_EV_N),
      .WB_LINES(WB_LINES),
      .TRK_SWEEP_N(TRK_SWEEP_N)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rcfg_mode(rcfg_mode),
      .rcfg_socket_en(rcfg_socket_en),
      .reg_port_socket(reg_port_socket),
      .ing_req_valid_s1(ing_req_valid_s1),
      .ing_req_flit_s1(ing_req_flit_s1),
      .trk_gen_ok(trk_gen_ok),
      .trk_wb_ok(trk_wb_ok),
      .trk_alloc_valid(trk_alloc_valid),
      .trk_alloc_tid(trk_alloc_tid),
      .amap_req_valid_s3(amap_req_valid_s3),
      .amap_req_port_s3(amap_req_port_s3),
      .amap_req_flit_s3(amap_req_flit_s3),
      .amap_req_lline_s3(amap_req_lline_s3),
      .amap_req_dec_s3(amap_req_dec_s3),
      .amap_req_epoch_s3(amap_req_epoch_s3),
      .trk_pf_valid(trk_pf_valid),
      .trk_pf_op(trk_pf_op),
      .trk_pf_tid(trk_pf_tid),
      .trk_pf_lline(trk_pf_lline),
      .trk_pf_way(trk_pf_way),
      .trk_pf_state(trk_pf_state),
      .trk_pf_owner(trk_pf_owner),
      .trk_pf_sharers(trk_pf_sharers),
      .pf_trk_ready(pf_trk_ready),
      .trk_pf_upd_valid(trk_pf_upd_valid),
      .trk_pf_upd_tid(trk_pf_upd_tid),
      .trk_pf_upd_lline(trk_pf_upd_lline),
      .trk_pf_upd_way(trk_pf_upd_way),
      .trk_pf_upd_state(trk_pf_upd_state),
      .trk_pf_upd_owner(trk_pf_upd_owner),
      .trk_pf_upd_sharers(trk_pf_upd_sharers),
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
      .bie_ev_valid(bie_ev_valid),
      .bie_ev_lline(bie_ev_lline),
      .bie_ev_sline(bie_ev_sline),
      .bie_ev_way(bie_ev_way),
      .bie_ev_noprobe(bie_ev_noprobe),
      .trk_ev_ready(trk_ev_ready),
      .trk_ev_ok(trk_ev_ok),
      .trk_ev_tid(trk_ev_tid),
      .trk_ev_retire_valid(trk_ev_retire_valid),
      .trk_ev_retire_tid(trk_ev_retire_tid),
      .bie_release_valid(bie_release_valid),
      .bie_release_tid(bie_release_tid),
      .trk_prb_valid(trk_prb_valid),
      .trk_prb_tid(trk_prb_tid),
      .trk_prb_opc(trk_prb_opc),
      .trk_prb_sline(trk_prb_sline),
      .trk_prb_targets(trk_prb_targets),
      .prb_trk_ready(prb_trk_ready),
      .prb_done_valid(prb_done_valid),
      .prb_done_tid(prb_done_tid),
      .prb_done_dirty(prb_done_dirty),
      .prb_done_holders(prb_done_holders),
      .prb_done_owner_valid(prb_done_owner_valid),
      .prb_done_owner(prb_done_owner),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_hdr(ing_rsp_hdr),
      .trk_merge_vec(trk_merge_vec),
      .trk_mrd_valid(trk_mrd_valid),
      .trk_mrd_tid(trk_mrd_tid),
      .trk_mrd_lline(trk_mrd_lline),
      .mem_mrd_ready(mem_mrd_ready),
      .mem_mrd_done_valid(mem_mrd_done_valid),
      .mem_mrd_done_tid(mem_mrd_done_tid),
      .mem_mrd_done_poison(mem_mrd_done_poison),
      .trk_mwr_valid(trk_mwr_valid),
      .trk_mwr_tid(trk_mwr_tid),
      .trk_mwr_lline(trk_mwr_lline),
      .trk_mwr_poison(trk_mwr_poison),
      .mem_mwr_ready(mem_mwr_ready),
      .trk_rsv_valid(trk_rsv_valid),
      .trk_rsv_tid(trk_rsv_tid),
      .mem_rsv_ready(mem_rsv_ready),
      .mem_wr_done_valid(mem_wr_done_valid),
      .mem_wr_done_tid(mem_wr_done_tid),
      .aio_query_tid(aio_query_tid),
      .trk_aio_lline(trk_aio_lline),
      .trk_aio_addr(trk_aio_addr),
      .trk_aio_opc(trk_aio_opc),
      .trk_aio_aop(trk_aio_aop),
      .trk_aio_asize(trk_aio_asize),
      .aio_done_valid(aio_done_valid),
      .aio_done_tid(aio_done_tid),
      .trk_rsp_valid(trk_rsp_valid),
      .trk_rsp_port(trk_rsp_port),
      .trk_rsp_hdr(trk_rsp_hdr),
      .egr_rsp_ready(egr_rsp_ready),
      .rcfg_snap(rcfg_snap),
      .trk_snap_empty(trk_snap_empty),
      .trk_err_valid(trk_err_valid),
      .trk_err_code(trk_err_code),
      .trk_err_addr(trk_err_addr),
      .trk_prb_bcast(trk_prb_bcast),
      .rcfg_epoch(rcfg_epoch),
      .mem_wr_done_line(mem_wr_done_line),
      .mem_wr_done_moved(mem_wr_done_moved),
      .mem_wr_done_from(mem_wr_done_from),
      .mem_wr_resp_valid(mem_wr_resp_valid),
      .mem_wr_resp_line(mem_wr_resp_line),
      .trk_flip_ok(trk_flip_ok),
      .ras_port_lost(ras_port_gone),
      .prb_done_lost(prb_done_lost),
      .trk_unexp_count(trk_unexp_count),
      .trk_sock_wait(trk_sock_wait),
      .trk_ent_port(trk_ent_port),
      .trk_wr_open(trk_wr_open),
      .trk_aio_poison(trk_aio_poison),
      .trk_mw_cancel_valid(trk_mw_cancel_valid),
      .trk_mw_cancel_tid(trk_mw_cancel_tid),
      .aio_cancel_ready(aio_cancel_ready),
      .bie_sw_valid(bie_sw_valid),
      .bie_sw_lline(bie_sw_lline),
      .bie_sw_sline(bie_sw_sline),
      .bie_sw_way(bie_sw_way),
      .bie_sw_noprobe(bie_sw_noprobe),
      .trk_sw_ready(trk_sw_ready),
      .trk_sw_busy(trk_sw_busy),
      .rcfg_sw_hold(rcfg_sw_hold),
      .prb_done_dropped(prb_done_dropped),
      .pf_room_wait(pf_room_wait),
      .pf_bank_room(pf_bank_room),
      .rcfg_bcast_en(rcfg_bcast_en),
      .rcfg_grant_refuse(rcfg_grant_refuse),
      .egr_rsp_ready_both(egr_rsp_ready_both),
      .trk_pull_valid(trk_pull_valid),
      .trk_pull_port(trk_pull_port),
      .trk_pull_hdr(trk_pull_hdr)
  );

  vhn_pf #(
      .PF_SETS(PF_SETS),
      .TRK_N  (TRK_N)
  ) u_pf (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rcfg_way_en(rcfg_way_en),
      .rcfg_pf_clear(rcfg_pf_clear),
      .pf_clear_busy(pf_clear_busy),
      .trk_pf_valid(trk_pf_valid),
      .trk_pf_op(trk_pf_op),
      .trk_pf_tid(trk_pf_tid),
      .trk_pf_lline(trk_pf_lline),
      .trk_pf_way(trk_pf_way),
      .trk_pf_state(trk_pf_state),
      .trk_pf_owner(trk_pf_owner),
      .trk_pf_sharers(trk_pf_sharers),
      .pf_trk_ready(pf_trk_ready),
      .trk_pf_upd_valid(trk_pf_upd_valid),
      .trk_pf_upd_tid(trk_pf_upd_tid),
      .trk_pf_upd_lline(trk_pf_upd_lline),
      .trk_pf_upd_way(trk_pf_upd_way),
      .trk_pf_upd_state(trk_pf_upd_state),
      .trk_pf_upd_owner(trk_pf_upd_owner),
      .trk_pf_upd_sharers(trk_pf_upd_sharers),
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
      .pf_room_wait(pf_room_wait),
      .pf_bank_room(pf_bank_room)
  );

  vhn_bie #(
      .TRK_N(TRK_N),
      .TRK_EV_N(TRK_EV_N)
  ) u_bie (
      .clk(clk),
      .rst_n(rst_sync_n),
      .pf_ev_valid_p3(pf_ev_valid_p3),
      .pf_ev_lline_p3(pf_ev_lline_p3),
      .pf_ev_way_p3(pf_ev_way_p3),
      .pf_ev_waiter_p3(pf_ev_waiter_p3),
      .bie_ev_ok(bie_ev_ok),
      .bie_rev_valid(bie_rev_valid),
      .bie_rev_lline(bie_rev_lline),
      .amap_rev_valid(amap_rev_valid),
      .amap_rev_ok(amap_rev_ok),
      .amap_rev_sline(amap_rev_sline),
      .bie_ev_valid(bie_ev_valid),
      .bie_ev_lline(bie_ev_lline),
      .bie_ev_sline(bie_ev_sline),
      .bie_ev_way(bie_ev_way),
      .bie_ev_noprobe(bie_ev_noprobe),
      .trk_ev_ready(trk_ev_ready),
      .trk_ev_ok(trk_ev_ok),
      .trk_ev_tid(trk_ev_tid),
      .trk_ev_retire_valid(trk_ev_retire_valid),
      .trk_ev_retire_tid(trk_ev_retire_tid),
      .bie_release_valid(bie_release_valid),
      .bie_release_tid(bie_release_tid),
      .bie_err_valid(bie_err_valid),
      .bie_err_code(bie_err_code),
      .bie_err_addr(bie_err_addr),
      .rcfg_sv_valid(rcfg_sv_valid),
      .rcfg_sv_lline(rcfg_sv_lline),
      .rcfg_sv_way(rcfg_sv_way),
      .bie_sv_ready(bie_sv_ready),
      .bie_sw_valid(bie_sw_valid),
      .bie_sw_lline(bie_sw_lline),
      .bie_sw_sline(bie_sw_sline),
      .bie_sw_way(bie_sw_way),
      .bie_sw_noprobe(bie_sw_noprobe),
      .trk_sw_ready(trk_sw_ready),
      .bie_sw_busy(bie_sw_busy),
      .trk_pf_upd_valid(trk_pf_upd_valid),
      .pf_trk_upd_ready(pf_trk_upd_ready),
      .trk_pf_upd_lline(trk_pf_upd_lline),
      .trk_pf_upd_way(trk_pf_upd_way),
      .trk_pf_upd_state(trk_pf_upd_state),
      .bie_ev_free(bie_ev_free)
  );

  vhn_probe #(
      .TRK_N(TRK_N)
  ) u_probe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .reg_port_socket(reg_port_socket),
      .ras_port_gone(ras_port_gone),
      .ras_port_absent(ras_port_absent),
      .ras_tick(ras_tick),
      .reg_probe_limit(reg_timeout[TIMEOUT_PROBE_LSB+:TIMEOUT_LIMIT_W]),
      .sync_flood_req(sync_flood_req),
      .egr_prb_held(egr_prb_held),
      .trk_prb_valid(trk_prb_valid),
      .trk_prb_tid(trk_prb_tid),
      .trk_prb_opc(trk_prb_opc),
      .trk_prb_sline(trk_prb_sline),
      .trk_prb_targets(trk_prb_targets),
      .prb_trk_ready(prb_trk_ready),
      .rcfg_flush_valid(rcfg_flush_valid),
      .rcfg_flush_targets(rcfg_flush_targets),
      .prb_flush_ready(prb_flush_ready),
      .prb_egr_valid(prb_egr_valid),
      .prb_egr_flit(prb_egr_flit),
      .egr_prb_ready(egr_prb_ready),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_hdr(ing_rsp_hdr),
      .prb_done_valid(prb_done_valid),
      .prb_done_tid(prb_done_tid),
      .prb_done_dirty(prb_done_dirty),
      .prb_done_holders(prb_done_holders),
      .prb_done_owner_valid(prb_done_owner_valid),
      .prb_done_owner(prb_done_owner),
      .prb_done_lost(prb_done_lost),
      .prb_ack_open(prb_ack_open),
      .prb_unexp_count(prb_unexp_count),
      .prb_timeout_sockets(prb_timeout_sockets),
      .prb_err_valid(prb_err_valid),
      .prb_err_code(prb_err_code),
      .prb_err_addr(prb_err_addr),
      .prb_done_dropped(prb_done_dropped)
  );

  vhn_mem #(
      .TRK_N(TRK_N),
      .WB_LINES(WB_LINES)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_sync_n),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .trk_mrd_valid(trk_mrd_valid),
      .trk_mrd_tid(trk_mrd_tid),
      .trk_mrd_lline(trk_mrd_lline),
      .mem_mrd_ready(mem_mrd_ready),
      .mem_mrd_done_valid(mem_mrd_done_valid),
      .mem_mrd_done_tid(mem_mrd_done_tid),
      .mem_mrd_done_poison(mem_mrd_done_poison),
      .mem_dw_valid(mem_dw_valid),
      .mem_dw_slot(mem_dw_slot),
      .mem_dw_data(mem_dw_data),
      .dbuf_mem_wready(dbuf_mem_wready),
      .dbuf_mem_wdropped(dbuf_mem_wdropped),
      .trk_mwr_valid(trk_mwr_valid),
      .trk_mwr_tid(trk_mwr_tid),
      .trk_mwr_lline(trk_mwr_lline),
      .trk_mwr_poison(trk_mwr_poison),
      .mem_mwr_ready(mem_mwr_ready),
      .mem_dr_valid(mem_dr_valid),
      .mem_dr_slot(mem_dr_slot),
      .dbuf_mem_rready(dbuf_mem_rready),
      .dbuf_mem_rvalid(dbuf_mem_rvalid),
      .dbuf_mem_rdata(dbuf_mem_rdata),
      .trk_rsv_valid(trk_rsv_valid),
      .trk_rsv_tid(trk_rsv_tid),
      .mem_rsv_ready(mem_rsv_ready),
      .aio_mwr_valid(aio_mwr_valid),
      .aio_mwr_tid(aio_mwr_tid),
      .aio_mwr_lline(aio_mwr_lline),
      .aio_mwr_data(aio_mwr_data),
      .aio_mwr_poison(aio_mwr_poison),
      .mem_aio_ready(mem_aio_ready),
      .mem_wr_done_valid(mem_wr_done_valid),
      .mem_wr_done_tid(mem_wr_done_tid),
      .mem_wr_done_line(mem_wr_done_line),
      .mem_wr_done_moved(mem_wr_done_moved),
      .mem_wr_done_from(mem_wr_done_from),
      .mem_wr_resp_valid(mem_wr_resp_valid),
      .mem_wr_resp_line(mem_wr_resp_line),
      .mem_err_valid(mem_err_valid),
      .mem_err_code(mem_err_code),
      .mem_err_addr(mem_err_addr),
      .sync_flood_req(sync_flood_req),
      .mem_perf_event(mem_perf_event)
  );

  vhn_databuf #(
      .TRK_N(TRK_N)
  ) u_databuf (
      .clk(clk),
      .rst_n(rst_sync_n),
      .trk_alloc_valid(trk_alloc_valid),
      .trk_alloc_tid(trk_alloc_tid),
      .ing_dw_valid(ing_dw_valid),
      .ing_dw_slot(ing_dw_slot),
      .ing_dw_data(ing_dw_data),
      .dbuf_ing_ready(dbuf_ing_ready),
      .mem_dw_valid(mem_dw_valid),
      .mem_dw_slot(mem_dw_slot),
      .mem_dw_data(mem_dw_data),
      .dbuf_mem_wready(dbuf_mem_wready),
      .dbuf_mem_wdropped(dbuf_mem_wdropped),
      .egr_dr_valid(egr_dr_valid),
      .egr_dr_slot(egr_dr_slot),
      .dbuf_egr_rready(dbuf_egr_rready),
      .dbuf_egr_rvalid(dbuf_egr_rvalid),
      .dbuf_egr_rdata(dbuf_egr_rdata),
      .mem_dr_valid(mem_dr_valid),
      .mem_dr_slot(mem_dr_slot),
      .dbuf_mem_rready(dbuf_mem_rready),
      .dbuf_mem_rvalid(dbuf_mem_rvalid),
      .dbuf_mem_rdata(dbuf_mem_rdata),
      .aio_dr_valid(aio_dr_valid),
      .aio_dr_slot(aio_dr_slot),
      .dbuf_aio_rready(dbuf_aio_rready),
      .dbuf_aio_rvalid(dbuf_aio_rvalid),
      .dbuf_aio_rdata(dbuf_aio_rdata)
  );

  vhn_atomic_io #(
      .TRK_N(TRK_N)
  ) u_atomic_io (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ing_mw_valid(ing_mw_valid),
      .ing_mw_tid(ing_mw_tid),
      .ing_mw_data(ing_mw_data),
      .ing_mw_mask(ing_mw_mask),
      .aio_ing_ready(aio_ing_ready),
      .aio_query_tid(aio_query_tid),
      .trk_aio_lline(trk_aio_lline),
      .trk_aio_addr(trk_aio_addr),
      .trk_aio_opc(trk_aio_opc),
      .trk_aio_aop(trk_aio_aop),
      .trk_aio_asize(trk_aio_asize),
      .aio_dr_valid(aio_dr_valid),
      .aio_dr_slot(aio_dr_slot),
      .dbuf_aio_rready(dbuf_aio_rready),
      .dbuf_aio_rvalid(dbuf_aio_rvalid),
      .dbuf_aio_rdata(dbuf_aio_rdata),
      .aio_mwr_valid(aio_mwr_valid),
      .aio_mwr_tid(aio_mwr_tid),
      .aio_mwr_lline(aio_mwr_lline),
      .aio_mwr_data(aio_mwr_data),
      .aio_mwr_poison(aio_mwr_poison),
      .mem_aio_ready(mem_aio_ready),
      .aio_done_valid(aio_done_valid),
      .aio_done_tid(aio_done_tid),
      .trk_aio_poison(trk_aio_poison),
      .trk_mw_cancel_valid(trk_mw_cancel_valid),
      .trk_mw_cancel_tid(trk_mw_cancel_tid),
      .aio_cancel_ready(aio_cancel_ready)
  );

  vhn_egress u_egress (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rcfg_home_ready(rcfg_home_ready),
      .prb_out_valid(prb_out_valid),
      .prb_out_flit(prb_out_flit),
      .prb_out_credit(prb_out_credit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_hdr(rsp_out_hdr),
      .rsp_out_data(rsp_out_data),
      .rsp_out_credit(rsp_out_credit),
      .prb_egr_valid(prb_egr_valid),
      .prb_egr_flit(prb_egr_flit),
      .egr_prb_ready(egr_prb_ready),
      .trk_rsp_valid(trk_rsp_valid),
      .trk_rsp_port(trk_rsp_port),
      .trk_rsp_hdr(trk_rsp_hdr),
      .egr_rsp_ready(egr_rsp_ready),
      .egr_dr_valid(egr_dr_valid),
      .egr_dr_slot(egr_dr_slot),
      .dbuf_egr_rready(dbuf_egr_rready),
      .dbuf_egr_rvalid(dbuf_egr_rvalid),
      .dbuf_egr_rdata(dbuf_egr_rdata),
      .ras_port_lost(ras_port_lost),
      .sync_flood_req(sync_flood_req),
      .egr_credit_wait(egr_credit_wait),
      .egr_prb_held(egr_prb_held),
      .trk_pull_valid(trk_pull_valid),
      .trk_pull_port(trk_pull_port),
      .trk_pull_hdr(trk_pull_hdr),
      .egr_rsp_ready_both(egr_rsp_ready_both)
  );

  vhn_reconfig #(
      .PF_SETS(PF_SETS)
  ) u_reconfig (
      .clk(clk),
      .rst_n(rst_sync_n),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_cmd_op(reg_cmd_op),
      .reg_cmd_arg(reg_cmd_arg),
      .rcfg_busy(rcfg_busy),
      .rcfg_refused(rcfg_refused),
      .rcfg_last_op(rcfg_last_op),
      .rcfg_home_ready(rcfg_home_ready),
      .rcfg_mode(rcfg_mode),
      .rcfg_way_en(rcfg_way_en),
      .rcfg_socket_en(rcfg_socket_en),
      .rcfg_epoch(rcfg_epoch),
      .rcfg_arb_hold(rcfg_arb_hold),
      .rcfg_port_req_en(rcfg_port_req_en),
      .rcfg_pf_clear(rcfg_pf_clear),
      .pf_clear_busy(pf_clear_busy),
      .pf_ecc_uerr(pf_ecc_uerr),
      .rcfg_snap(rcfg_snap),
      .trk_snap_empty(trk_snap_empty),
      .amap_busy(amap_busy),
      .rcfg_flush_valid(rcfg_flush_valid),
      .rcfg_flush_targets(rcfg_flush_targets),
      .prb_flush_ready(prb_flush_ready),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_hdr(ing_rsp_hdr),
      .reg_port_socket(reg_port_socket),
      .link_up(link_up),
      .rcfg_err_valid(rcfg_err_valid),
      .rcfg_err_code(rcfg_err_code),
      .rcfg_err_addr(rcfg_err_addr),
      .rcfg_unexp_count(rcfg_unexp_count),
      .trk_flip_ok(trk_flip_ok),
      .sync_flood_req(sync_flood_req),
      .rcfg_sw_valid(rcfg_sw_valid),
      .rcfg_sw_set(rcfg_sw_set),
      .pf_sw_ready(pf_sw_ready),
      .pf_sw_valid_p3(pf_sw_valid_p3),
      .pf_sw_ways_p3(pf_sw_ways_p3),
      .pf_sw_tags_p3(pf_sw_tags_p3),
      .rcfg_sv_valid(rcfg_sv_valid),
      .rcfg_sv_lline(rcfg_sv_lline),
      .rcfg_sv_way(rcfg_sv_way),
      .bie_sv_ready(bie_sv_ready),
      .bie_sw_busy(bie_sw_busy),
      .trk_sw_busy(trk_sw_busy),
      .rcfg_sw_remove(rcfg_sw_remove),
      .rcfg_sw_socket(rcfg_sw_socket),
      .rcfg_sw_owned(rcfg_sw_owned),
      .ing_req_empty(ing_req_empty),
      .ras_lost_valid(ras_lost_valid),
      .ras_lost_socket(ras_lost_socket),
      .rcfg_sw_hold(rcfg_sw_hold),
      .ras_port_lost(ras_port_lost),
      .rcfg_flush_wait(rcfg_flush_wait),
      .rcfg_bcast_en(rcfg_bcast_en),
      .rcfg_grant_refuse(rcfg_grant_refuse)
  );

  vhn_ras #(
      .TRK_N(TRK_N)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_sync_n),
      .reg_irq_en(reg_irq_en),
      .reg_sync_flood_en(reg_sync_flood_en),
      .reg_err_clear(reg_err_clear),
      .reg_timeout(reg_timeout),
      .reg_port_socket(reg_port_socket),
      .rcfg_mode(rcfg_mode),
      .rcfg_socket_en(rcfg_socket_en),
      .link_up(link_up),
      .trk_unexp_count(trk_unexp_count),
      .trk_sock_wait(trk_sock_wait),
      .trk_ent_port(trk_ent_port),
      .prb_unexp_count(prb_unexp_count),
      .prb_timeout_sockets(prb_timeout_sockets),
      .egr_credit_wait(egr_credit_wait),
      .ing_rsp_idle(ing_rsp_idle),
      .ras_tick(ras_tick),
      .ras_port_lost(ras_port_lost),
      .ras_port_gone(ras_port_gone),
      .ras_port_absent(ras_port_absent),
      .ras_lost_valid(ras_lost_valid),
      .ras_lost_socket(ras_lost_socket),
      .ras_log_overflow(ras_log_overflow),
      .ras_log_port(ras_log_port),
      .ras_log_tid(ras_log_tid),
      .ras_class_count(ras_class_count),
      .trk_err_valid(trk_err_valid),
      .trk_err_code(trk_err_code),
      .trk_err_addr(trk_err_addr),
      .pf_ecc_cerr(pf_ecc_cerr),
      .pf_ecc_uerr(pf_ecc_uerr),
      .pf_ecc_lline(pf_ecc_lline),
      .mem_err_valid(mem_err_valid),
      .mem_err_code(mem_err_code),
      .mem_err_addr(mem_err_addr),
      .prb_err_valid(prb_err_valid),
      .prb_err_code(prb_err_code),
      .prb_err_addr(prb_err_addr),
      .bie_err_valid(bie_err_valid),
      .bie_err_code(bie_err_code),
      .bie_err_addr(bie_err_addr),
      .rcfg_err_valid(rcfg_err_valid),
      .rcfg_err_code(rcfg_err_code),
      .rcfg_err_addr(rcfg_err_addr),
      .rcfg_unexp_count(rcfg_unexp_count),
      .ras_log_valid(ras_log_valid),
      .ras_log_fatal(ras_log_fatal),
      .ras_log_code(ras_log_code),
      .ras_log_addr(ras_log_addr),
      .ras_log_count(ras_log_count),
      .ras_cerr_count(ras_cerr_count),
      .irq_error(irq_error),
      .sync_flood_req(sync_flood_req),
      .rcfg_flush_wait(rcfg_flush_wait)
  );

  vhn_regs u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .reg_port_socket(reg_port_socket),
      .reg_amap_cfg(reg_amap_cfg),
      .reg_irq_en(reg_irq_en),
      .reg_sync_flood_en(reg_sync_flood_en),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_cmd_op(reg_cmd_op),
      .reg_cmd_arg(reg_cmd_arg),
      .reg_err_clear(reg_err_clear),
      .rcfg_home_ready(rcfg_home_ready),
      .rcfg_mode(rcfg_mode),
      .rcfg_epoch(rcfg_epoch),
      .rcfg_way_en(rcfg_way_en),
      .rcfg_socket_en(rcfg_socket_en),
      .rcfg_busy(rcfg_busy),
      .rcfg_refused(rcfg_refused),
      .rcfg_last_op(rcfg_last_op),
      .ras_log_valid(ras_log_valid),
      .ras_log_fatal(ras_log_fatal),
      .ras_log_code(ras_log_code),
      .ras_log_addr(ras_log_addr),
      .ras_log_count(ras_log_count),
      .ras_cerr_count(ras_cerr_count),
      .sync_flood_req(sync_flood_req),
      .ras_log_overflow(ras_log_overflow),
      .ras_log_port(ras_log_port),
      .ras_log_tid(ras_log_tid),
      .ras_class_count(ras_class_count),
      .reg_timeout(reg_timeout),
      .reg_perf_freeze(reg_perf_freeze),
      .reg_perf_clear(reg_perf_clear),
      .reg_perf_read(reg_perf_read),
      .reg_perf_index(reg_perf_index),
      .reg_perf_hi(reg_perf_hi),
      .perf_rdata(perf_rdata)
  );

  vhn_perf u_perf (
      .clk(clk),
      .rst_n(rst_sync_n),
      .reg_perf_freeze(reg_perf_freeze),
      .reg_perf_clear(reg_perf_clear),
      .reg_perf_read(reg_perf_read),
      .reg_perf_index(reg_perf_index),
      .reg_perf_hi(reg_perf_hi),
      .perf_rdata(perf_rdata),
      .rcfg_home_ready(rcfg_home_ready),
      .ing_req_valid_s1(ing_req_valid_s1),
      .ing_req_opc_s1(ing_req_flit_s1[REQ_OPC_LSB+:REQ_OPC_W]),
      .ing_req_stall(ing_req_stall),
      .trk_gen_ok(trk_gen_ok),
      .trk_prb_valid(trk_prb_valid),
      .prb_trk_ready(prb_trk_ready),
      .trk_prb_bcast(trk_prb_bcast),
      .trk_prb_targets(trk_prb_targets),
      .pf_rsp_valid_p3(pf_rsp_valid_p3),
      .pf_rsp_result_p3(pf_rsp_result_p3),
      .bie_ev_valid(bie_ev_valid),
      .trk_ev_ready(trk_ev_ready),
      .bie_sw_valid(bie_sw_valid),
      .trk_sw_ready(trk_sw_ready),
      .dbuf_mem_wdropped(dbuf_mem_wdropped),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .mem_perf_event(mem_perf_event)
  );

  // the removal that follows a timeout is started by the reconfiguration controller

  assign home_ready = rcfg_home_ready;
  assign reconfig_busy = rcfg_busy;

endmodule
