module vhn_tracker #(
    parameter integer TRK_N = 128,
    parameter integer TRK_WB_N = 4,
    parameter integer TRK_EV_N = 20,
    parameter integer WB_LINES = 64,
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
    trk_err_addr,
    trk_prb_bcast,
    rcfg_epoch,
    mem_wr_done_line,
    mem_wr_done_moved,
    mem_wr_done_from,
    mem_wr_resp_valid,
    mem_wr_resp_line,
    trk_flip_ok,
    ras_port_lost,
    prb_done_lost,
    trk_unexp_count,
    trk_sock_wait,
    trk_ent_port,
    trk_wr_open,
    trk_aio_poison,
    trk_mw_cancel_valid,
    trk_mw_cancel_tid,
    aio_cancel_ready,
    bie_sw_valid,
    bie_sw_lline,
    bie_sw_sline,
    bie_sw_way,
    bie_sw_noprobe,
    trk_sw_ready,
    trk_sw_busy,
    rcfg_sw_hold,
    prb_done_dropped,
    pf_room_wait,
    pf_bank_room,
    rcfg_bcast_en,
    rcfg_grant_refuse,
    egr_rsp_ready_both,
    trk_pull_valid,
    trk_pull_port,
    trk_pull_hdr
);
  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  // probe-filter lookups; the entry fields are zero, because updates have their own port
  output wire trk_pf_valid;
  output wire [1:0] trk_pf_op;
  output wire [HTAG_W-1:0] trk_pf_tid;
  output wire [LOCAL_LINE_W-1:0] trk_pf_lline;
  output wire [PF_WAY_W-1:0] trk_pf_way;
  output wire [1:0] trk_pf_state;
  output wire [PFE_OWNER_W-1:0] trk_pf_owner;
  output wire [PFE_SHARERS_W-1:0] trk_pf_sharers;
  input wire pf_trk_ready;

  // probe-filter updates
  output wire trk_pf_upd_valid;
  output wire [HTAG_W-1:0] trk_pf_upd_tid;
  output wire [LOCAL_LINE_W-1:0] trk_pf_upd_lline;
  output wire [PF_WAY_W-1:0] trk_pf_upd_way;
  output wire [1:0] trk_pf_upd_state;
  output wire [PFE_OWNER_W-1:0] trk_pf_upd_owner;
  output wire [PFE_SHARERS_W-1:0] trk_pf_upd_sharers;
  input wire pf_trk_upd_ready;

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
  input wire bie_ev_noprobe;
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

  // loss of a socket, timeouts and the data-slot guard
  input wire [NUM_PORTS-1:0] ras_port_lost;
  input wire [NUM_SOCKETS-1:0] prb_done_lost;
  input wire prb_done_dropped;
  output wire [PORT_W:0] trk_unexp_count;
  output wire [TRK_N-1:0] trk_sock_wait;
  output wire [TRK_N*PORT_W-1:0] trk_ent_port;
  output wire [NUM_PORTS-1:0] trk_wr_open;
  output wire trk_aio_poison;
  output wire trk_mw_cancel_valid;
  output wire [HTAG_W-1:0] trk_mw_cancel_tid;
  input wire aio_cancel_ready;

  // the picked probe job goes to every enabled socket, for the performance counters
  output wire trk_prb_bcast;

  // posted-write order: write-buffer lines of performed writes, write responses, epoch flips
  localparam integer WB_LINE_W = $clog2(WB_LINES);
  input wire rcfg_epoch;
  input wire [WB_LINE_W-1:0] mem_wr_done_line;
  input wire mem_wr_done_moved;
  input wire [WB_LINE_W-1:0] mem_wr_done_from;
  input wire mem_wr_resp_valid;
  input wire [WB_LINE_W-1:0] mem_wr_resp_line;
  output wire trk_flip_ok;
  // sweep evictions, each in a borrowed general entry
  input wire bie_sw_valid;
  input wire [LOCAL_LINE_W-1:0] bie_sw_lline;
  input wire [LINE_ADDR_W-1:0] bie_sw_sline;
  input wire [PF_WAY_W-1:0] bie_sw_way;
  input wire bie_sw_noprobe;
  output wire trk_sw_ready;
  output wire trk_sw_busy;
  input wire rcfg_sw_hold;

  // requests that wait for eviction room, which look up again only once the filter grants it
  input wire [TRK_N-1:0] pf_room_wait;
  input wire [PF_BANKS-1:0] pf_bank_room;

  // socket removal: broadcast targets, and a departing socket's cache requests refused
  input wire [NUM_SOCKETS-1:0] rcfg_bcast_en;
  input wire [NUM_SOCKETS-1:0] rcfg_grant_refuse;
  // pull lane of the response issue, beside the completion lane above
  input wire [NUM_PORTS-1:0] egr_rsp_ready_both;
  output wire trk_pull_valid;
  output wire [PORT_W-1:0] trk_pull_port;
  output wire [RSP_HDR_W-1:0] trk_pull_hdr;


  localparam integer GEN_N = TRK_N - TRK_WB_N - TRK_EV_N;
  localparam integer EV_LO = GEN_N + TRK_WB_N;

  function automatic [TRK_N-1:0] decode;
    input valid;
    input [HTAG_W-1:0] tid;
    integer k;
    begin
      for (k = 0; k < TRK_N; k = k + 1) begin
        decode[k] = valid && (tid == k[HTAG_W-1:0]);
      end
    end
  endfunction

  function automatic [HTAG_W-1:0] encode;
    input [TRK_N-1:0] vec;
    integer k;
    begin
      encode = {HTAG_W{1'b0}};
      for (k = 0; k < TRK_N; k = k + 1) begin
        if (vec[k]) begin
          encode = encode | k[HTAG_W-1:0];
        end
      end
    end
  endfunction

  // entry table
  wire [TRK_N-1:0] ent_valid;
  wire [TRK_N-1:0] ent_linked;
  wire [TRK_N*LOCAL_LINE_W-1:0] ent_lline;
  wire [TRK_N*SYS_ADDR_W-1:0] ent_addr;
  wire [TRK_N*REQ_OPC_W-1:0] ent_opc;
  wire [TRK_N*PORT_W-1:0] ent_port;
  wire [TRK_N*SOCKET_W-1:0] ent_socket;
  wire [TRK_N*RTAG_W-1:0] ent_rtag;
  wire [TRK_N*REQ_AOP_W-1:0] ent_aop;
  wire [TRK_N-1:0] ent_asize;
  wire [TRK_N-1:0] ent_bcast;
  wire [TRK_N-1:0] ent_look_uerr;
  wire [TRK_N*NUM_SOCKETS-1:0] ent_listed;
  wire [TRK_N*PFE_STATE_W-1:0] ent_lst_state;
  wire [TRK_N*PFE_OWNER_W-1:0] ent_lst_owner;
  wire [TRK_N*NUM_SOCKETS-1:0] ent_targets;
  wire [TRK_N-1:0] ent_upg_data;
  wire [TRK_N*PF_WAY_W-1:0] ent_way;
  wire [TRK_N*PFE_STATE_W-1:0] ent_upd_state;
  wire [TRK_N*PFE_OWNER_W-1:0] ent_upd_owner;
  wire [TRK_N*PFE_SHARERS_W-1:0] ent_upd_sharers;
  wire [TRK_N-1:0] ent_mrd_ready;
  wire [TRK_N-1:0] ent_pf_ready;
  wire [TRK_N-1:0] ent_pf_update;
  wire [TRK_N-1:0] ent_prb_ready;
  wire [TRK_N-1:0] ent_rsp_ready;
  wire [TRK_N*RSP_OPC_W-1:0] ent_rsp_opc;
  wire [TRK_N*RSP_STATE_W-1:0] ent_rsp_state;
  wire [TRK_N*RSP_STATUS_W-1:0] ent_rsp_status;
  wire [TRK_N-1:0] ent_rsp_data;
  wire [TRK_N-1:0] ent_rsv_ready;
  wire [TRK_N-1:0] ent_mwr_ready;
  wire [TRK_N-1:0] ent_mwr_poison;
  wire [TRK_N-1:0] ent_ack_open;
  wire [TRK_N-1:0] ent_pull_open;
  wire [TRK_N-1:0] ent_cancel_ok;
  wire [TRK_N-1:0] ent_data_poison;
  wire [TRK_N-1:0] ent_cancel_req;
  wire [TRK_N-1:0] cancel_take;
  wire [TRK_N-1:0] ent_done;
  wire [TRK_N-1:0] ent_chained;
  wire [TRK_N*HTAG_W-1:0] ent_prev;
  // only eviction entries splice, and only request entries hand a line on
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_N-1:0] ent_splice;
  wire [TRK_N-1:0] ent_handoff;
  /* verilator lint_on UNUSEDSIGNAL */

  // the order unit keeps its own posted and relaxed bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_N-1:0] ent_posted;
  wire [TRK_N-1:0] ent_relaxed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TRK_N*STREAM_W-1:0] ent_stream;
  wire [TRK_N-1:0] ent_epoch;

  // allocation and line match
  wire req_valid;
  wire [HTAG_W-1:0] req_tid;
  wire [TRK_N-1:0] req_vec;
  wire req_head;
  wire [HTAG_W-1:0] req_prev;
  wire [PORT_W-1:0] req_port;
  wire [SOCKET_W-1:0] req_socket;
  wire [REQ_W-1:0] req_flit;
  wire [LOCAL_LINE_W-1:0] req_lline;
  wire req_epoch;
  wire req_err;
  wire req_dec_err;
  wire [TRK_N-1:0] ev_vec;
  wire ev_head;
  wire [HTAG_W-1:0] ev_prev;
  wire [LOCAL_LINE_W-1:0] ev_lline;
  wire [LINE_ADDR_W-1:0] ev_sline;
  wire [PF_WAY_W-1:0] ev_way;
  wire ev_noprobe;
  reg [2:0] rel_valid_q;
  reg [3*HTAG_W-1:0] rel_tid_q;
  wire [TRK_N-1:0] splice_take;
  wire [TRK_N-1:0] splice_back;
  wire [TRK_N-1:0] ev_match;
  wire [TRK_N-1:0] sw_vec;

  // a refused cache request is answered as if its socket were disabled
  wire [REQ_OPC_W-1:0] s3_opcode = amap_req_flit_s3[REQ_OPC_LSB+:REQ_OPC_W];
  wire s3_grant = (s3_opcode == REQ_RD_SHARED) || (s3_opcode == REQ_RD_EXCL) ||
      (s3_opcode == REQ_UPGRADE);
  wire [NUM_SOCKETS-1:0] alloc_socket_en = rcfg_socket_en &
      ~(s3_grant ? rcfg_grant_refuse : {NUM_SOCKETS{1'b0}});

  vhn_trk_alloc #(
      .TRK_N(TRK_N),
      .TRK_WB_N(TRK_WB_N),
      .TRK_EV_N(TRK_EV_N),
      .TRK_SWEEP_N(TRK_SWEEP_N)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .rcfg_socket_en(alloc_socket_en),
      .reg_port_socket(reg_port_socket),
      .ing_req_valid_s1(ing_req_valid_s1),
      .ing_req_flit_s1(ing_req_flit_s1),
      .trk_gen_ok(trk_gen_ok),
      .trk_wb_ok(trk_wb_ok),
      .amap_req_valid_s3(amap_req_valid_s3),
      .amap_req_port_s3(amap_req_port_s3),
      .amap_req_flit_s3(amap_req_flit_s3),
      .amap_req_lline_s3(amap_req_lline_s3),
      .amap_req_dec_s3(amap_req_dec_s3),
      .amap_req_epoch_s3(amap_req_epoch_s3),
      .bie_ev_valid(bie_ev_valid),
      .bie_ev_lline(bie_ev_lline),
      .bie_ev_sline(bie_ev_sline),
      .bie_ev_way(bie_ev_way),
      .bie_ev_noprobe(bie_ev_noprobe),
      .trk_ev_ready(trk_ev_ready),
      .trk_ev_ok(trk_ev_ok),
      .trk_ev_tid(trk_ev_tid),
      .ent_valid(ent_valid),
      .ent_linked(ent_linked),
      .ent_lline(ent_lline),
      .rel_valid(rel_valid_q[1:0]),
      .rel_tid(rel_tid_q[0+:2*HTAG_W]),
      .splice_take(splice_take),
      .splice_back(splice_back),
      .req_valid(req_valid),
      .req_tid(req_tid),
      .req_vec(req_vec),
      .req_head(req_head),
      .req_prev(req_prev),
      .req_port(req_port),
      .req_socket(req_socket),
      .req_flit(req_flit),
      .req_lline(req_lline),
      .req_epoch(req_epoch),
      .req_err(req_err),
      .req_dec_err(req_dec_err),
      .ev_vec(ev_vec),
      .ev_head(ev_head),
      .ev_prev(ev_prev),
      .ev_lline(ev_lline),
      .ev_sline(ev_sline),
      .ev_way(ev_way),
      .ev_noprobe(ev_noprobe),
      .ev_match(ev_match),
      .bie_sw_valid(bie_sw_valid),
      .bie_sw_lline(bie_sw_lline),
      .bie_sw_sline(bie_sw_sline),
      .bie_sw_way(bie_sw_way),
      .bie_sw_noprobe(bie_sw_noprobe),
      .trk_sw_ready(trk_sw_ready),
      .sw_vec(sw_vec),
      .trk_sw_busy(trk_sw_busy),
      .rcfg_sw_hold(rcfg_sw_hold)
  );

  // entries acting as evictions: the eviction pool and the general entries a sweep has borrowed
  wire [TRK_N-1:0] ev_pool = {{TRK_EV_N{1'b1}}, {EV_LO{1'b0}}};
  wire [TRK_N-1:0] ent_ev = ev_pool | sw_vec;

  // Sweep evictions take every other filter port turn while one of them waits, so that a full
  // filter under load cannot hold the sweep back. Eviction-pool lookups alternate with request
  // lookups in the other turns, because a request on a full filter completes only after its
  // eviction. An op is offered only while its bank has room, since an offer must be held until it
  // is taken and one held for a bank that a sweep keeps full would stop the port for every bank.
  reg [TRK_N-1:0] bank_ok;
  integer b;
  always @(*) begin
    for (b = 0; b < TRK_N; b = b + 1) begin
      bank_ok[b] = pf_bank_room[ent_lline[b*LOCAL_LINE_W+:PF_BANK_W]];
    end
  end

  // eviction entries open no data slot: they take no memory data
  assign trk_alloc_valid = req_valid;
  assign trk_alloc_tid   = req_tid;

  // schedulers
  wire mrd_valid;
  wire [TRK_N-1:0] mrd_grant;
  wire [HTAG_W-1:0] mrd_id;
  wire pf_valid;
  wire [TRK_N-1:0] pf_grant;
  wire [HTAG_W-1:0] pf_id;
  wire upd_valid;
  wire [TRK_N-1:0] upd_grant;
  wire [HTAG_W-1:0] upd_id;
  wire prb_valid;
  wire [TRK_N-1:0] prb_grant;
  wire [HTAG_W-1:0] prb_id;
  wire [TRK_N-1:0] rsp_grant;
  wire mwr_valid;
  wire [TRK_N-1:0] mwr_grant;
  wire [HTAG_W-1:0] mwr_id;
  wire rsv_valid;
  wire [TRK_N-1:0] rsv_grant;
  wire [HTAG_W-1:0] rsv_id;

  integer i;

  vhn_trk_pick #(
      .N(TRK_N),
      .ID_W(HTAG_W)
  ) u_mrd_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ent_mrd_ready),
      .take(mem_mrd_ready),
      .valid(mrd_valid),
      .grant(mrd_grant),
      .id(mrd_id)
  );

  vhn_trk_pick_sweep #(
      .N(TRK_N),
      .ID_W(HTAG_W)
  ) u_pf_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ent_pf_ready & ~(pf_room_wait & ~ent_ev)),
      .room(bank_ok),
      .sweep(sw_vec),
      .take(pf_trk_ready),
      .valid(pf_valid),
      .grant(pf_grant),
      .id(pf_id),
      .first(ev_pool)
  );

  vhn_trk_pick_sweep #(
      .N(TRK_N),
      .ID_W(HTAG_W)
  ) u_upd_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ent_pf_update),
      .room(bank_ok),
      .sweep(sw_vec),
      .take(pf_trk_upd_ready),
      .valid(upd_valid),
      .grant(upd_grant),
      .id(upd_id),
      .first({TRK_N{1'b0}})
  );

  vhn_trk_pick #(
      .N(TRK_N),
      .ID_W(HTAG_W)
  ) u_prb_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ent_prb_ready),
      .take(prb_trk_ready),
      .valid(prb_valid),
      .grant(prb_grant),
      .id(prb_id)
  );

  vhn_trk_rsp #(
      .TRK_N(TRK_N)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .ent_rsp_ready(ent_rsp_ready),
      .ent_port(ent_port),
      .ent_rtag(ent_rtag),
      .ent_rsp_opc(ent_rsp_opc),
      .ent_rsp_state(ent_rsp_state),
      .ent_rsp_status(ent_rsp_status),
      .ent_rsp_data(ent_rsp_data),
      .egr_rsp_ready(egr_rsp_ready),
      .egr_rsp_ready_both(egr_rsp_ready_both),
      .rsp_take(rsp_grant),
      .trk_rsp_valid(trk_rsp_valid),
      .trk_rsp_port(trk_rsp_port),
      .trk_rsp_hdr(trk_rsp_hdr),
      .trk_pull_valid(trk_pull_valid),
      .trk_pull_port(trk_pull_port),
      .trk_pull_hdr(trk_pull_hdr)
  );

  vhn_trk_pick #(
      .N(TRK_N),
      .ID_W(HTAG_W)
  ) u_mwr_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ent_mwr_ready),
      .take(mem_mwr_ready),
      .valid(mwr_valid),
      .grant(mwr_grant),
      .id(mwr_id)
  );

  vhn_trk_pick #(
      .N(TRK_N),
      .ID_W(HTAG_W)
  ) u_rsv_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(ent_rsv_ready),
      .take(mem_rsv_ready),
      .valid(rsv_valid),
      .grant(rsv_grant),
      .id(rsv_id)
  );

  // a lookup offered and not yet taken stays a lookup whatever the mode does meanwhile
  reg [TRK_N-1:0] pf_held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_held <= {TRK_N{1'b0}};
    end else begin
      pf_held <= pf_trk_ready ? {TRK_N{1'b0}} : pf_grant;
    end
  end

  wire [TRK_N-1:0] mrd_take = mem_mrd_ready ? mrd_grant : {TRK_N{1'b0}};
  wire [TRK_N-1:0] pf_take = pf_trk_ready ? pf_grant : {TRK_N{1'b0}};
  wire [TRK_N-1:0] upd_take = pf_trk_upd_ready ? upd_grant : {TRK_N{1'b0}};
  wire [TRK_N-1:0] prb_take = prb_trk_ready ? prb_grant : {TRK_N{1'b0}};
  wire [TRK_N-1:0] mwr_take = mem_mwr_ready ? mwr_grant : {TRK_N{1'b0}};
  wire [TRK_N-1:0] rsv_take = mem_rsv_ready ? rsv_grant : {TRK_N{1'b0}};

  // lookup results and probe completions
  wire [TRK_N-1:0] r_vec;
  wire r_replay;
  wire r_has_way;
  wire [PF_WAY_W-1:0] r_way;
  wire r_evict;
  wire r_ev_miss;
  wire r_absent;
  wire r_upg_data;
  wire [NUM_SOCKETS-1:0] r_listed;
  wire [1:0] r_lst_state;
  wire [PFE_OWNER_W-1:0] r_lst_owner;
  wire [NUM_SOCKETS-1:0] r_targets;
  wire [2:0] r_grant;
  wire r_mwr_due;
  wire [1:0] r_upd_state;
  wire [PFE_OWNER_W-1:0] r_upd_owner;
  wire [PFE_SHARERS_W-1:0] r_upd_sharers;
  wire [TRK_N-1:0] q_vec;
  wire q_dirty;
  wire q_poison;
  wire q_mwr_due;
  wire [2:0] q_grant;
  wire [1:0] q_upd_state;
  wire [PFE_OWNER_W-1:0] q_upd_owner;
  wire [PFE_SHARERS_W-1:0] q_upd_sharers;

  vhn_trk_result #(
      .TRK_N(TRK_N)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .rcfg_bcast_en(rcfg_bcast_en),
      .pf_rsp_valid_p3(pf_rsp_valid_p3),
      .pf_rsp_tid_p3(pf_rsp_tid_p3),
      .pf_rsp_result_p3(pf_rsp_result_p3),
      .pf_rsp_way_p3(pf_rsp_way_p3),
      .pf_rsp_state_p3(pf_rsp_state_p3),
      .pf_rsp_owner_p3(pf_rsp_owner_p3),
      .pf_rsp_sharers_p3(pf_rsp_sharers_p3),
      .pf_rsp_uerr_p3(pf_rsp_uerr_p3),
      .prb_done_valid(prb_done_valid),
      .prb_done_tid(prb_done_tid),
      .prb_done_dirty(prb_done_dirty),
      .prb_done_holders(prb_done_holders),
      .prb_done_owner_valid(prb_done_owner_valid),
      .prb_done_owner(prb_done_owner),
      .prb_done_lost(prb_done_lost),
      .prb_done_dropped(prb_done_dropped),
      .look_uerr(ent_look_uerr),
      .ent_opc(ent_opc),
      .ent_socket(ent_socket),
      .ent_bcast(ent_bcast),
      .ent_upg_data(ent_upg_data),
      .ent_listed(ent_listed),
      .ent_lst_state(ent_lst_state),
      .ent_lst_owner(ent_lst_owner),
      .ent_targets(ent_targets),
      .r_vec(r_vec),
      .r_replay(r_replay),
      .r_has_way(r_has_way),
      .r_way(r_way),
      .r_evict(r_evict),
      .r_ev_miss(r_ev_miss),
      .r_absent(r_absent),
      .r_upg_data(r_upg_data),
      .r_listed(r_listed),
      .r_lst_state(r_lst_state),
      .r_lst_owner(r_lst_owner),
      .r_targets(r_targets),
      .r_grant(r_grant),
      .r_mwr_due(r_mwr_due),
      .r_upd_state(r_upd_state),
      .r_upd_owner(r_upd_owner),
      .r_upd_sharers(r_upd_sharers),
      .q_vec(q_vec),
      .q_dirty(q_dirty),
      .q_poison(q_poison),
      .q_mwr_due(q_mwr_due),
      .q_grant(q_grant),
      .q_upd_state(q_upd_state),
      .q_upd_owner(q_upd_owner),
      .q_upd_sharers(q_upd_sharers),
      .ent_ev(ent_ev)
  );

  // socket responses
  wire [TRK_N-1:0] ack_in;
  wire [TRK_N-1:0] wr_in;
  wire [TRK_N-1:0] wr_cancel;
  wire [TRK_N-1:0] wr_poison;
  wire [TRK_N-1:0] prb_poison;
  wire unexp_valid;
  wire [LINE_ADDR_W-1:0] unexp_addr;
  wire [PORT_W:0] unexp_count;

  vhn_trk_lanes #(
      .TRK_N(TRK_N)
  ) u_lanes (
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_hdr(ing_rsp_hdr),
      .ent_valid(ent_valid),
      .ent_port(ent_port),
      .ent_ack_open(ent_ack_open),
      .ent_pull_open(ent_pull_open),
      .ent_cancel_ok(ent_cancel_ok),
      .ack_in(ack_in),
      .wr_in(wr_in),
      .wr_cancel(wr_cancel),
      .wr_poison(wr_poison),
      .prb_poison(prb_poison),
      .unexp_valid(unexp_valid),
      .unexp_addr(unexp_addr),
      .unexp_count(unexp_count),
      .wr_open(trk_wr_open)
  );

  // completions addressed by tracker index
  wire [TRK_N-1:0] mrd_done_vec = decode(mem_mrd_done_valid, mem_mrd_done_tid);
  wire [TRK_N-1:0] upd_done_vec = decode(pf_upd_done_valid, pf_upd_done_tid);
  wire [TRK_N-1:0] wr_done_vec = decode(mem_wr_done_valid, mem_wr_done_tid);
  wire [TRK_N-1:0] aio_done_vec = decode(aio_done_valid, aio_done_tid);
  wire [TRK_N-1:0] release_vec = decode(bie_release_valid, bie_release_tid);

  // retirement: two request-pool entries and one eviction entry per cycle
  wire [EV_LO-1:0] done_req = ent_done[0+:EV_LO];
  wire [TRK_EV_N-1:0] done_ev = ent_done[EV_LO+:TRK_EV_N];
  reg [EV_LO-1:0] done_rev;
  reg [EV_LO-1:0] ret_high;
  wire [EV_LO-1:0] ret_low = done_req & (~done_req + 1'b1);
  wire [EV_LO-1:0] rev_first = done_rev & (~done_rev + 1'b1);
  wire [TRK_EV_N-1:0] ret_ev = done_ev & (~done_ev + 1'b1);
  integer r;
  always @(*) begin
    for (r = 0; r < EV_LO; r = r + 1) begin
      done_rev[r] = done_req[EV_LO-1-r];
    end
  end

  integer m;
  always @(*) begin
    for (m = 0; m < EV_LO; m = m + 1) begin
      ret_high[m] = rev_first[EV_LO-1-m];
    end
  end

  wire [TRK_N-1:0] retire_vec = {ret_ev, ret_low | ret_high};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 3'b000;
      rel_tid_q   <= {3 * HTAG_W{1'b0}};
    end else begin
      rel_valid_q[0] <= (ret_low != {EV_LO{1'b0}});
      rel_valid_q[1] <= (ret_high != {EV_LO{1'b0}}) && (ret_high != ret_low);
      rel_valid_q[2] <= (ret_ev != {TRK_EV_N{1'b0}});
      rel_tid_q[0+:HTAG_W] <= encode({{TRK_EV_N{1'b0}}, ret_low});
      rel_tid_q[HTAG_W+:HTAG_W] <= encode({{TRK_EV_N{1'b0}}, ret_high});
      rel_tid_q[2*HTAG_W+:HTAG_W] <= encode({ret_ev, {EV_LO{1'b0}}});
    end
  end

  // the waiter of an eviction is released once the eviction entry is free
  assign trk_ev_retire_valid = rel_valid_q[2];
  assign trk_ev_retire_tid   = rel_tid_q[2*HTAG_W+:HTAG_W];

  // An eviction whose victim way was written invalid ahead of it leaves its chain at once, one per
  // cycle. Waiting for its turn would hold the eviction pool behind transactions that may need it.
  wire [TRK_EV_N-1:0] splice_ev = ent_splice[EV_LO+:TRK_EV_N];
  wire [TRK_EV_N-1:0] splice_first = splice_ev & (~splice_ev + 1'b1);
  assign splice_take = {splice_first, {EV_LO{1'b0}}};
  reg [HTAG_W-1:0] splice_prev;
  reg splice_valid_q;
  reg [HTAG_W-1:0] splice_tid_q;
  reg [HTAG_W-1:0] splice_prev_q;

  integer n;
  always @(*) begin
    splice_prev = {HTAG_W{1'b0}};
    for (n = EV_LO; n < TRK_N; n = n + 1) begin
      if (splice_take[n]) begin
        splice_prev = splice_prev | ent_prev[n*HTAG_W+:HTAG_W];
      end
    end
  end

  assign splice_back = decode(splice_ev != {TRK_EV_N{1'b0}}, splice_prev);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_valid_q <= 1'b0;
      splice_tid_q   <= {HTAG_W{1'b0}};
      splice_prev_q  <= {HTAG_W{1'b0}};
    end else begin
      splice_valid_q <= (splice_ev != {TRK_EV_N{1'b0}});
      splice_tid_q   <= encode(splice_take);
      splice_prev_q  <= splice_prev;
    end
  end

  // one line hand-off per cycle, announced with the retirements
  wire [EV_LO-1:0] handoff_req = ent_handoff[0+:EV_LO];
  wire [EV_LO-1:0] handoff_first = handoff_req & (~handoff_req + 1'b1);
  wire [TRK_N-1:0] handoff_take = {{TRK_EV_N{1'b0}}, handoff_first};
  reg handoff_valid_q;
  reg [HTAG_W-1:0] handoff_tid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_valid_q <= 1'b0;
      handoff_tid_q   <= {HTAG_W{1'b0}};
    end else begin
      handoff_valid_q <= (handoff_req != {EV_LO{1'b0}});
      handoff_tid_q   <= encode(handoff_take);
    end
  end

  // an update that invalidates a chained eviction's victim way, compared a cycle later
  reg inval_valid_q;
  reg [LOCAL_LINE_W-1:0] inval_lline_q;
  reg [PF_WAY_W-1:0] inval_way_q;

  // the update before it as well, which lands in the cycle the engine hands the eviction over
  reg inval_prev_valid_q;
  reg [LOCAL_LINE_W-1:0] inval_prev_lline_q;
  reg [PF_WAY_W-1:0] inval_prev_way_q;
  reg [TRK_N-1:0] ev_gone;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_valid_q <= 1'b0;
      inval_prev_valid_q <= 1'b0;
    end else begin
      inval_valid_q <= trk_pf_upd_valid && pf_trk_upd_ready && (trk_pf_upd_state == PFS_I);
      inval_prev_valid_q <= inval_valid_q;
    end
  end

  always @(posedge clk) begin
    inval_lline_q <= trk_pf_upd_lline;
    inval_way_q <= trk_pf_upd_way;
    inval_prev_lline_q <= inval_lline_q;
    inval_prev_way_q <= inval_way_q;
  end

  // a lookup that finds its line absent, compared a cycle later
  // The victim can be written invalid after the waiter read it but before its eviction is chained,
  // so the update alone does not release it. A head that then misses would replay for ever.
  reg absent_valid_q;
  reg [LOCAL_LINE_W-1:0] absent_lline_q;
  reg [LOCAL_LINE_W-1:0] absent_lline;
  integer a;

  always @(*) begin
    absent_lline = {LOCAL_LINE_W{1'b0}};
    for (a = 0; a < TRK_N; a = a + 1) begin
      if (r_vec[a]) begin
        absent_lline = absent_lline | ent_lline[a*LOCAL_LINE_W+:LOCAL_LINE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      absent_valid_q <= 1'b0;
    end else begin
      absent_valid_q <= (r_vec != {TRK_N{1'b0}}) && r_absent;
    end
  end

  always @(posedge clk) begin
    absent_lline_q <= absent_lline;
  end

  // entries that have left their line absent from the filter: a lookup that missed, or an update
  // that wrote it invalid, until their own update writes it back
  reg  [TRK_N-1:0] clear_q;
  wire [TRK_N-1:0] upd_take_vec = pf_trk_upd_ready ? upd_grant : {TRK_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= {TRK_N{1'b0}};
    end else begin
      clear_q <= ((clear_q & ~upd_take_vec) | (r_absent ? r_vec : {TRK_N{1'b0}}) |
          ((trk_pf_upd_state == PFS_I) ? upd_take_vec : {TRK_N{1'b0}})) &
          ~req_vec & ~ev_vec;
    end
  end

  // An eviction whose victim line was already absent when it was chained would otherwise wait for
  // a lookup that cannot come while the head of the line waits, for example a posted write held
  // for its order. In broadcast mode the filter is not used, so a chained eviction is not needed.
  wire ev_clear_at_alloc = |(ev_match & clear_q);
  wire mode_bcast = (rcfg_mode == MODE_BROADCAST);

  integer v;
  always @(*) begin
    ev_gone = {TRK_N{1'b0}};
    for (v = EV_LO; v < TRK_N; v = v + 1) begin
      ev_gone[v] = (ent_chained[v] && (mode_bcast || (inval_valid_q &&
          (ent_lline[v*LOCAL_LINE_W+:LOCAL_LINE_W] == inval_lline_q) &&
          (ent_way[v*PF_WAY_W+:PF_WAY_W] == inval_way_q)) || (inval_prev_valid_q &&
          (ent_lline[v*LOCAL_LINE_W+:LOCAL_LINE_W] == inval_prev_lline_q) &&
          (ent_way[v*PF_WAY_W+:PF_WAY_W] == inval_prev_way_q)) || (absent_valid_q &&
          (ent_lline[v*LOCAL_LINE_W+:LOCAL_LINE_W] == absent_lline_q)))) ||
          (ev_vec[v] && ev_clear_at_alloc);
    end
  end

  // posted-write, fence and flush order
  wire [TRK_N-1:0] ord_hold;
  wire [TRK_N-1:0] ord_resp_wait;

  vhn_trk_order #(
      .TRK_N(TRK_N),
      .WB_LINES(WB_LINES)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .rcfg_epoch(rcfg_epoch),
      .alloc_valid(req_valid),
      .alloc_tid(req_tid),
      .alloc_port(req_port),
      .alloc_flit(req_flit),
      .alloc_epoch(req_epoch),
      .alloc_err(req_err),
      .ent_port(ent_port),
      .ent_stream(ent_stream),
      .ent_epoch(ent_epoch),
      .wr_done_valid(mem_wr_done_valid),
      .wr_done_tid(mem_wr_done_tid),
      .wr_done_line(mem_wr_done_line),
      .wr_done_moved(mem_wr_done_moved),
      .wr_done_from(mem_wr_done_from),
      .wr_resp_valid(mem_wr_resp_valid),
      .wr_resp_line(mem_wr_resp_line),
      .rel_valid(rel_valid_q[1:0]),
      .rel_tid(rel_tid_q[0+:2*HTAG_W]),
      .ord_hold(ord_hold),
      .ord_resp_wait(ord_resp_wait),
      .flip_ok(trk_flip_ok)
  );

  // entries
  genvar g;
  generate
    for (g = 0; g < TRK_N; g = g + 1) begin : g_ent
      // 1: eviction pool, 2: a general entry that a sweep may borrow
      localparam integer IS_EV = (g >= EV_LO) ? 1 : (g >= GEN_N - TRK_SWEEP_N && g < GEN_N) ? 2 : 0;

      vhn_trk_entry #(
          .IS_EV(IS_EV)
      ) u_ent (
          .clk(clk),
          .rst_n(rst_n),
          .rcfg_mode(rcfg_mode),
          .rcfg_bcast_en(rcfg_bcast_en),
          .alloc(req_vec[g] || ev_vec[g]),
          .alloc_head(ev_vec[g] ? ev_head : req_head),
          .alloc_prev(ev_vec[g] ? ev_prev : req_prev),
          .alloc_port(req_port),
          .alloc_socket(req_socket),
          .alloc_flit(req_flit),
          .alloc_lline(req_lline),
          .alloc_epoch(req_epoch),
          .alloc_err(req_err),
          .alloc_noprobe(ev_noprobe),
          .ev_lline(ev_lline),
          .ev_sline(ev_sline),
          .ev_way(ev_way),
          .ev_gone(ev_gone[g]),
          .splice_take(splice_take[g]),
          .splice_valid(splice_valid_q),
          .splice_tid(splice_tid_q),
          .splice_prev(splice_prev_q),
          .rel_valid(rel_valid_q),
          .rel_tid(rel_tid_q),
          .handoff_valid(handoff_valid_q),
          .handoff_tid(handoff_tid_q),
          .handoff_take(handoff_take[g]),
          .mrd_take(mrd_take[g]),
          .mrd_done(mrd_done_vec[g]),
          .mrd_poison(mem_mrd_done_poison),
          .pf_take(pf_take[g]),
          .pf_held(pf_held[g]),
          .upd_take(upd_take[g]),
          .r_hit(r_vec[g]),
          .r_replay(r_replay),
          .r_has_way(r_has_way),
          .r_way(r_way),
          .r_evict(r_evict),
          .r_ev_miss(r_ev_miss),
          .r_upg_data(r_upg_data),
          .r_listed(r_listed),
          .r_lst_state(r_lst_state),
          .r_lst_owner(r_lst_owner),
          .r_targets(r_targets),
          .r_grant(r_grant),
          .r_mwr_due(r_mwr_due),
          .r_upd_state(r_upd_state),
          .r_upd_owner(r_upd_owner),
          .r_upd_sharers(r_upd_sharers),
          .prb_take(prb_take[g]),
          .q_hit(q_vec[g]),
          .q_dirty(q_dirty),
          .q_mwr_due(q_mwr_due),
          .q_grant(q_grant),
          .q_upd_state(q_upd_state),
          .q_upd_owner(q_upd_owner),
          .q_upd_sharers(q_upd_sharers),
          .upd_done(upd_done_vec[g]),
          .rsp_take(rsp_grant[g]),
          .rsv_take(rsv_take[g]),
          .mwr_take(mwr_take[g]),
          .wr_done(wr_done_vec[g]),
          .ack_in(ack_in[g]),
          .wr_in(wr_in[g]),
          .wr_cancel(wr_cancel[g]),
          .wr_poison(wr_poison[g]),
          .prb_poison(prb_poison[g]),
          .aio_done(aio_done_vec[g]),
          .ev_release(release_vec[g]),
          .retire(retire_vec[g]),
          .ord_hold(ord_hold[g]),
          .resp_wait(ord_resp_wait[g]),
          .valid(ent_valid[g]),
          .linked(ent_linked[g]),
          .lline(ent_lline[g*LOCAL_LINE_W+:LOCAL_LINE_W]),
          .addr(ent_addr[g*SYS_ADDR_W+:SYS_ADDR_W]),
          .opc(ent_opc[g*REQ_OPC_W+:REQ_OPC_W]),
          .port(ent_port[g*PORT_W+:PORT_W]),
          .socket(ent_socket[g*SOCKET_W+:SOCKET_W]),
          .rtag(ent_rtag[g*RTAG_W+:RTAG_W]),
          .aop(ent_aop[g*REQ_AOP_W+:REQ_AOP_W]),
          .asize(ent_asize[g]),
          .posted(ent_posted[g]),
          .relaxed(ent_relaxed[g]),
          .stream(ent_stream[g*STREAM_W+:STREAM_W]),
          .epoch(ent_epoch[g]),
          .bcast(ent_bcast[g]),
          .listed(ent_listed[g*NUM_SOCKETS+:NUM_SOCKETS]),
          .lst_state(ent_lst_state[g*PFE_STATE_W+:PFE_STATE_W]),
          .lst_owner(ent_lst_owner[g*PFE_OWNER_W+:PFE_OWNER_W]),
          .targets(ent_targets[g*NUM_SOCKETS+:NUM_SOCKETS]),
          .upg_data(ent_upg_data[g]),
          .way(ent_way[g*PF_WAY_W+:PF_WAY_W]),
          .upd_state(ent_upd_state[g*PFE_STATE_W+:PFE_STATE_W]),
          .upd_owner(ent_upd_owner[g*PFE_OWNER_W+:PFE_OWNER_W]),
          .upd_sharers(ent_upd_sharers[g*PFE_SHARERS_W+:PFE_SHARERS_W]),
          .mrd_ready(ent_mrd_ready[g]),
          .pf_ready(ent_pf_ready[g]),
          .pf_update(ent_pf_update[g]),
          .prb_ready(ent_prb_ready[g]),
          .rsp_ready(ent_rsp_ready[g]),
          .rsp_opc(ent_rsp_opc[g*RSP_OPC_W+:RSP_OPC_W]),
          .rsp_state(ent_rsp_state[g*RSP_STATE_W+:RSP_STATE_W]),
          .rsp_status(ent_rsp_status[g*RSP_STATUS_W+:RSP_STATUS_W]),
          .rsp_data(ent_rsp_data[g]),
          .rsv_ready(ent_rsv_ready[g]),
          .mwr_ready(ent_mwr_ready[g]),
          .mwr_poison(ent_mwr_poison[g]),
          .merge(trk_merge_vec[g]),
          .ack_open(ent_ack_open[g]),
          .pull_open(ent_pull_open[g]),
          .cancel_ok(ent_cancel_ok[g]),
          .chained(ent_chained[g]),
          .splice(ent_splice[g]),
          .prev(ent_prev[g*HTAG_W+:HTAG_W]),
          .handoff(ent_handoff[g]),
          .done(ent_done[g]),
          .lost(ras_port_lost[ent_port[g*PORT_W+:PORT_W]]),
          .q_poison(q_poison),
          .cancel_take(cancel_take[g]),
          .data_poison(ent_data_poison[g]),
          .cancel_req(ent_cancel_req[g]),
          .alloc_ev(ev_vec[g]),
          .look_uerr(ent_look_uerr[g])
      );
    end
  endgenerate

  // scheduler outputs, each a one-hot select of entry fields
  reg [LOCAL_LINE_W-1:0] mrd_lline;
  reg [3:0] pf_opc;
  reg [LOCAL_LINE_W-1:0] pf_lline;
  reg [LOCAL_LINE_W-1:0] upd_lline;
  reg [PF_WAY_W-1:0] upd_way;
  reg [1:0] upd_state;
  reg [PFE_OWNER_W-1:0] upd_owner;
  reg [PFE_SHARERS_W-1:0] upd_sharers;
  reg [3:0] prb_opc;
  reg [SYS_ADDR_W-1:0] prb_addr;
  reg [NUM_SOCKETS-1:0] prb_targets;
  reg [LOCAL_LINE_W-1:0] mwr_lline;
  reg mwr_poison;
  always @(*) begin
    mrd_lline = {LOCAL_LINE_W{1'b0}};
    pf_opc = 4'd0;
    pf_lline = {LOCAL_LINE_W{1'b0}};
    upd_lline = {LOCAL_LINE_W{1'b0}};
    upd_way = {PF_WAY_W{1'b0}};
    upd_state = PFS_I;
    upd_owner = {PFE_OWNER_W{1'b0}};
    upd_sharers = {PFE_SHARERS_W{1'b0}};
    prb_opc = 4'd0;
    prb_addr = {SYS_ADDR_W{1'b0}};
    prb_targets = {NUM_SOCKETS{1'b0}};
    mwr_lline = {LOCAL_LINE_W{1'b0}};
    mwr_poison = 1'b0;
    for (i = 0; i < TRK_N; i = i + 1) begin
      if (mrd_grant[i]) begin
        mrd_lline = mrd_lline | ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W];
      end
      if (pf_grant[i]) begin
        pf_opc   = pf_opc | ent_opc[i*REQ_OPC_W+:REQ_OPC_W];
        pf_lline = pf_lline | ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W];
      end
      if (upd_grant[i]) begin
        upd_lline = upd_lline | ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W];
        upd_way = upd_way | ent_way[i*PF_WAY_W+:PF_WAY_W];
        upd_state = upd_state | ent_upd_state[i*PFE_STATE_W+:PFE_STATE_W];
        upd_owner = upd_owner | ent_upd_owner[i*PFE_OWNER_W+:PFE_OWNER_W];
        upd_sharers = upd_sharers | ent_upd_sharers[i*PFE_SHARERS_W+:PFE_SHARERS_W];
      end
      if (prb_grant[i]) begin
        prb_opc = prb_opc | ent_opc[i*REQ_OPC_W+:REQ_OPC_W];
        prb_addr = prb_addr | ent_addr[i*SYS_ADDR_W+:SYS_ADDR_W];
        prb_targets = prb_targets | ent_targets[i*NUM_SOCKETS+:NUM_SOCKETS];
      end
      if (mwr_grant[i]) begin
        mwr_lline  = mwr_lline | ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W];
        mwr_poison = mwr_poison | ent_mwr_poison[i];
      end
    end
  end

  // memory reads
  assign trk_mrd_valid = mrd_valid;
  assign trk_mrd_tid   = mrd_id;
  assign trk_mrd_lline = mrd_lline;

  // only a cache read that misses reserves a way
  wire pf_ev = (pf_grant & ent_ev) != {TRK_N{1'b0}};
  wire pf_alloc_op = !pf_ev && ((pf_opc == REQ_RD_SHARED) || (pf_opc == REQ_RD_EXCL) ||
      (pf_opc == REQ_UPGRADE));
  assign trk_pf_valid = pf_valid;
  assign trk_pf_op = pf_alloc_op ? PFOP_LOOKUP_ALLOC : PFOP_LOOKUP;
  assign trk_pf_tid = pf_id;
  assign trk_pf_lline = pf_lline;
  assign trk_pf_way = {PF_WAY_W{1'b0}};
  assign trk_pf_state = PFS_I;
  assign trk_pf_owner = {PFE_OWNER_W{1'b0}};
  assign trk_pf_sharers = {PFE_SHARERS_W{1'b0}};

  assign trk_pf_upd_valid = upd_valid;
  assign trk_pf_upd_tid = upd_id;
  assign trk_pf_upd_lline = upd_lline;
  assign trk_pf_upd_way = upd_way;
  assign trk_pf_upd_state = upd_state;
  assign trk_pf_upd_owner = upd_owner;
  assign trk_pf_upd_sharers = upd_sharers;

  // probes
  wire prb_ev = (prb_grant & ent_ev) != {TRK_N{1'b0}};
  assign trk_prb_valid = prb_valid;
  assign trk_prb_tid = prb_id;
  assign trk_prb_opc = prb_ev ? PRB_INV : ((prb_opc == REQ_RD_SHARED) ? PRB_DOWNGRADE :
      ((prb_opc == REQ_NC_READ) ? PRB_READ : PRB_INV));
  assign trk_prb_sline = prb_addr[SYS_ADDR_W-1:LINE_OFF_W];
  assign trk_prb_targets = prb_targets;

  // memory writes and write-buffer reservations
  assign trk_mwr_valid = mwr_valid;
  assign trk_mwr_tid = mwr_id;
  assign trk_mwr_lline = mwr_lline;
  assign trk_mwr_poison = mwr_poison;
  assign trk_rsv_valid = rsv_valid;
  assign trk_rsv_tid = rsv_id;

  // entry fields for atomics and I/O
  reg [LOCAL_LINE_W-1:0] aio_lline;
  reg [SYS_ADDR_W-1:0] aio_addr;
  reg [3:0] aio_opc;
  reg [REQ_AOP_W-1:0] aio_aop;
  reg aio_asize;
  wire [TRK_N-1:0] aio_sel = decode(1'b1, aio_query_tid);
  always @(*) begin
    aio_lline = {LOCAL_LINE_W{1'b0}};
    aio_addr  = {SYS_ADDR_W{1'b0}};
    aio_opc   = 4'd0;
    aio_aop   = {REQ_AOP_W{1'b0}};
    aio_asize = 1'b0;
    for (i = 0; i < TRK_N; i = i + 1) begin
      if (aio_sel[i]) begin
        aio_lline = aio_lline | ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W];
        aio_addr  = aio_addr | ent_addr[i*SYS_ADDR_W+:SYS_ADDR_W];
        aio_opc   = aio_opc | ent_opc[i*REQ_OPC_W+:REQ_OPC_W];
        aio_aop   = aio_aop | ent_aop[i*REQ_AOP_W+:REQ_AOP_W];
        aio_asize = aio_asize | ent_asize[i];
      end
    end
  end

  assign trk_aio_lline = aio_lline;
  assign trk_aio_addr  = aio_addr;
  assign trk_aio_opc   = aio_opc;
  assign trk_aio_aop   = aio_aop;
  assign trk_aio_asize = aio_asize;

  // poison of the line that a merge reads
  reg aio_poison;
  integer j;

  always @(*) begin
    aio_poison = 1'b0;
    for (j = 0; j < TRK_N; j = j + 1) begin
      aio_poison = aio_poison || (aio_sel[j] && ent_data_poison[j]);
    end
  end

  assign trk_aio_poison = aio_poison;

  // merges whose pull died with the requester's socket are sent to atomics and I/O as empty
  // merges, one per cycle, lowest index first
  wire [TRK_N-1:0] cancel_pick = ent_cancel_req & (~ent_cancel_req + 1'b1);
  assign cancel_take = aio_cancel_ready ? cancel_pick : {TRK_N{1'b0}};

  assign trk_mw_cancel_valid = |ent_cancel_req;
  assign trk_mw_cancel_tid = encode(cancel_pick);

  assign trk_sock_wait = ent_pull_open | ent_ack_open;
  assign trk_ent_port = ent_port;

  // snapshot of the entries older than a mode change
  reg [TRK_N-1:0] snap_q;
  reg snap_empty_q;
  wire [TRK_N-1:0] snap_d = (rcfg_snap ? (ent_valid | req_vec | ev_vec) : snap_q) & ~retire_vec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= {TRK_N{1'b0}};
      snap_empty_q <= 1'b1;
    end else begin
      snap_q <= snap_d;
      snap_empty_q <= (snap_d == {TRK_N{1'b0}});
    end
  end

  assign trk_snap_empty = snap_empty_q;

  // a decode error at allocation wins over an unexpected response
  reg err_valid_q;
  reg [3:0] err_code_q;
  reg [LINE_ADDR_W-1:0] err_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_code_q  <= ERR_NONE;
      err_addr_q  <= {LINE_ADDR_W{1'b0}};
    end else begin
      err_valid_q <= req_dec_err || unexp_valid;
      if (req_dec_err) begin
        err_code_q <= ERR_DECODE;
        err_addr_q <= req_flit[REQ_ADDR_LSB+LINE_OFF_W+:LINE_ADDR_W];
      end else if (unexp_valid) begin
        err_code_q <= ERR_UNEXPECTED;
        err_addr_q <= unexp_addr;
      end
    end
  end

  assign trk_err_valid = err_valid_q;
  assign trk_err_code  = err_code_q;
  assign trk_err_addr  = err_addr_q;

  // every unexpected response of a cycle is counted, not only the one logged
  reg [PORT_W:0] unexp_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexp_count_q <= {(PORT_W + 1) {1'b0}};
    end else begin
      unexp_count_q <= unexp_count;
    end
  end

  assign trk_unexp_count = unexp_count_q;

  // probe class
  assign trk_prb_bcast   = |(prb_grant & ent_bcast);

endmodule
