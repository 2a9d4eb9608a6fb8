module vhn_tracker_formal #(
    parameter integer TRK_N = 8,
    parameter integer TRK_WB_N = 2,
    parameter integer TRK_EV_N = 2,
    parameter integer LINE_SEL_W = 2,
    parameter integer ENV_BOUND = 0,
    parameter integer LOSS = 0,
    // 1: the sweep port is free and only the borrow properties are asserted
    parameter integer BORROW = 0,
    // 1: per-line serialization is proved by induction, with the invariants it needs
    parameter integer LINE = 0,
    // 1: with LINE and ENV_BOUND, the work bound of each entry is proved as well
    parameter integer WORK = 0,
    // 1: with WORK, the retirement bound; the other properties are then taken as assumptions
    parameter integer RETIRE = 0
) (
    clk,
    rst_n,
    pick,
    pick_flit,
    rcfg_mode,
    rcfg_socket_en,
    reg_port_socket,
    amap_req_port_s3,
    amap_req_lline_s3,
    amap_req_dec_s3,
    amap_req_epoch_s3,
    pf_trk_ready,
    pf_rsp_valid_p3,
    pf_rsp_tid_p3,
    pf_rsp_result_p3,
    pf_rsp_way_p3,
    pf_rsp_state_p3,
    pf_rsp_owner_p3,
    pf_rsp_sharers_p3,
    pf_rsp_uerr_p3,
    pf_trk_upd_ready,
    pf_upd_done_valid,
    pf_upd_done_tid,
    bie_ev_valid,
    bie_ev_noprobe,
    bie_ev_lline,
    bie_ev_sline,
    bie_ev_way,
    bie_release_valid,
    bie_release_tid,
    prb_trk_ready,
    prb_done_valid,
    prb_done_tid,
    prb_done_dirty,
    prb_done_holders,
    prb_done_owner_valid,
    prb_done_owner,
    ing_rsp_valid,
    ing_rsp_hdr,
    mem_mrd_ready,
    mem_mrd_done_valid,
    mem_mrd_done_tid,
    mem_mrd_done_poison,
    mem_mwr_ready,
    mem_rsv_ready,
    mem_wr_done_valid,
    mem_wr_done_tid,
    aio_query_tid,
    aio_done_valid,
    aio_done_tid,
    aio_cancel_ready,
    egr_rsp_ready,
    rcfg_snap,
    rcfg_epoch,
    mem_wr_resp_valid,
    mem_wr_resp_line,
    port_lost,
    prb_done_lost,
    bie_sw_valid,
    bie_sw_lline,
    bie_sw_sline,
    bie_sw_way,
    bie_sw_noprobe,
    rcfg_sw_hold
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  `include "vhn_trk_state.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EV_LO = TRK_N - TRK_EV_N;
  localparam integer SWEEP_N = 2;
  localparam integer SW_LO = EV_LO - TRK_WB_N - SWEEP_N;

  input logic clk;
  input logic rst_n;
  input logic pick;
  input logic [REQ_W-1:0] pick_flit;
  input logic [1:0] rcfg_mode;
  input logic [NUM_SOCKETS-1:0] rcfg_socket_en;
  input logic [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input logic [PORT_W-1:0] amap_req_port_s3;
  input logic [LOCAL_LINE_W-1:0] amap_req_lline_s3;
  input logic [1:0] amap_req_dec_s3;
  input logic amap_req_epoch_s3;
  input logic pf_trk_ready;
  input logic pf_rsp_valid_p3;
  input logic [HTAG_W-1:0] pf_rsp_tid_p3;
  input logic [1:0] pf_rsp_result_p3;
  input logic [PF_WAY_W-1:0] pf_rsp_way_p3;
  input logic [1:0] pf_rsp_state_p3;
  input logic [PFE_OWNER_W-1:0] pf_rsp_owner_p3;
  input logic [PFE_SHARERS_W-1:0] pf_rsp_sharers_p3;
  input logic pf_rsp_uerr_p3;
  input logic pf_trk_upd_ready;
  input logic pf_upd_done_valid;
  input logic [HTAG_W-1:0] pf_upd_done_tid;
  input logic bie_ev_valid;
  input logic [LOCAL_LINE_W-1:0] bie_ev_lline;
  input logic [LINE_ADDR_W-1:0] bie_ev_sline;
  input logic [PF_WAY_W-1:0] bie_ev_way;
  input logic bie_ev_noprobe;
  input logic bie_release_valid;
  input logic [HTAG_W-1:0] bie_release_tid;
  input logic prb_trk_ready;
  input logic prb_done_valid;
  input logic [HTAG_W-1:0] prb_done_tid;
  input logic prb_done_dirty;
  input logic [NUM_SOCKETS-1:0] prb_done_holders;
  input logic prb_done_owner_valid;
  input logic [SOCKET_W-1:0] prb_done_owner;
  input logic [NUM_PORTS-1:0] ing_rsp_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  input logic mem_mrd_ready;
  input logic mem_mrd_done_valid;
  input logic [HTAG_W-1:0] mem_mrd_done_tid;
  input logic mem_mrd_done_poison;
  input logic mem_mwr_ready;
  input logic mem_rsv_ready;
  input logic mem_wr_done_valid;
  input logic [HTAG_W-1:0] mem_wr_done_tid;
  input logic [HTAG_W-1:0] aio_query_tid;
  input logic aio_done_valid;
  input logic [HTAG_W-1:0] aio_done_tid;
  input logic aio_cancel_ready;
  input logic [NUM_PORTS-1:0] egr_rsp_ready;
  input logic rcfg_snap;

  // the write-buffer line of a performed write is given as the low bits of its tracker index
  localparam integer WB_LINES = 16;
  localparam integer WB_LINE_W = 4;
  input logic rcfg_epoch;
  input logic mem_wr_resp_valid;
  input logic [WB_LINE_W-1:0] mem_wr_resp_line;
  input logic [NUM_PORTS-1:0] port_lost;
  input logic [NUM_SOCKETS-1:0] prb_done_lost;
  input logic bie_sw_valid;
  input logic [LOCAL_LINE_W-1:0] bie_sw_lline;
  input logic [LINE_ADDR_W-1:0] bie_sw_sline;
  input logic [PF_WAY_W-1:0] bie_sw_way;
  input logic bie_sw_noprobe;
  input logic rcfg_sw_hold;
  logic trk_sw_ready;
  logic trk_sw_busy;
  logic trk_mw_cancel_valid;
  logic [HTAG_W-1:0] trk_mw_cancel_tid;
  logic trk_flip_ok;
  logic [TRK_N-1:0] trk_sock_wait;
  wire [NUM_PORTS-1:0] ras_port_lost = (LOSS > 0) ? port_lost : '0;

  logic trk_gen_ok;
  logic trk_wb_ok;
  logic trk_alloc_valid;
  logic [HTAG_W-1:0] trk_alloc_tid;
  logic trk_pf_valid;
  logic [1:0] trk_pf_op;
  logic [HTAG_W-1:0] trk_pf_tid;
  logic [LOCAL_LINE_W-1:0] trk_pf_lline;
  logic [PF_WAY_W-1:0] trk_pf_way;
  logic [1:0] trk_pf_state;
  logic [PFE_OWNER_W-1:0] trk_pf_owner;
  logic [PFE_SHARERS_W-1:0] trk_pf_sharers;
  logic trk_pf_upd_valid;
  logic [HTAG_W-1:0] trk_pf_upd_tid;
  logic [LOCAL_LINE_W-1:0] trk_pf_upd_lline;
  logic [PF_WAY_W-1:0] trk_pf_upd_way;
  logic [1:0] trk_pf_upd_state;
  logic [PFE_OWNER_W-1:0] trk_pf_upd_owner;
  logic [PFE_SHARERS_W-1:0] trk_pf_upd_sharers;
  logic trk_ev_ready;
  logic trk_ev_ok;
  logic [HTAG_W-1:0] trk_ev_tid;
  logic trk_ev_retire_valid;
  logic [HTAG_W-1:0] trk_ev_retire_tid;
  logic trk_prb_valid;
  logic [HTAG_W-1:0] trk_prb_tid;
  logic [2:0] trk_prb_opc;
  logic [LINE_ADDR_W-1:0] trk_prb_sline;
  logic [NUM_SOCKETS-1:0] trk_prb_targets;
  logic [TRK_N-1:0] trk_merge_vec;
  logic trk_mrd_valid;
  logic [HTAG_W-1:0] trk_mrd_tid;
  logic [LOCAL_LINE_W-1:0] trk_mrd_lline;
  logic trk_mwr_valid;
  logic [HTAG_W-1:0] trk_mwr_tid;
  logic [LOCAL_LINE_W-1:0] trk_mwr_lline;
  logic trk_mwr_poison;
  logic trk_rsv_valid;
  logic [HTAG_W-1:0] trk_rsv_tid;
  logic [LOCAL_LINE_W-1:0] trk_aio_lline;
  logic [SYS_ADDR_W-1:0] trk_aio_addr;
  logic [3:0] trk_aio_opc;
  logic [REQ_AOP_W-1:0] trk_aio_aop;
  logic trk_aio_asize;
  logic trk_rsp_valid;
  logic [PORT_W-1:0] trk_rsp_port;
  logic [RSP_HDR_W-1:0] trk_rsp_hdr;
  logic trk_snap_empty;
  logic trk_err_valid;
  logic [3:0] trk_err_code;
  logic [LINE_ADDR_W-1:0] trk_err_addr;

  // picks from ingress, and the two decode stages
  logic ing_req_valid_s1;
  logic [REQ_W-1:0] ing_req_flit_s1;
  logic [1:0] stage_valid_q;
  logic [REQ_W-1:0] stage_flit_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_req_valid_s1 <= 1'b0;
      stage_valid_q <= 2'b00;
    end else begin
      ing_req_valid_s1 <= pick;
      stage_valid_q <= {stage_valid_q[0], ing_req_valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    ing_req_flit_s1 <= pick_flit;
    stage_flit_q[0] <= ing_req_flit_s1;
    stage_flit_q[1] <= stage_flit_q[0];
  end

  wire amap_req_valid_s3 = stage_valid_q[1];
  wire [REQ_W-1:0] amap_req_flit_s3 = stage_flit_q[1];

  vhn_tracker #(
      .TRK_N      (TRK_N),
      .TRK_WB_N   (TRK_WB_N),
      .TRK_EV_N   (TRK_EV_N),
      .WB_LINES   (WB_LINES),
      .TRK_SWEEP_N(SWEEP_N)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rcfg_mode           (rcfg_mode),
      .rcfg_socket_en      (rcfg_socket_en),
      .reg_port_socket     (reg_port_socket),
      .ing_req_valid_s1    (ing_req_valid_s1),
      .ing_req_flit_s1     (ing_req_flit_s1),
      .trk_gen_ok          (trk_gen_ok),
      .trk_wb_ok           (trk_wb_ok),
      .trk_alloc_valid     (trk_alloc_valid),
      .trk_alloc_tid       (trk_alloc_tid),
      .amap_req_valid_s3   (amap_req_valid_s3),
      .amap_req_port_s3    (amap_req_port_s3),
      .amap_req_flit_s3    (amap_req_flit_s3),
      .amap_req_lline_s3   (amap_req_lline_s3),
      .amap_req_dec_s3     (amap_req_dec_s3),
      .amap_req_epoch_s3   (amap_req_epoch_s3),
      .trk_pf_valid        (trk_pf_valid),
      .trk_pf_op           (trk_pf_op),
      .trk_pf_tid          (trk_pf_tid),
      .trk_pf_lline        (trk_pf_lline),
      .trk_pf_way          (trk_pf_way),
      .trk_pf_state        (trk_pf_state),
      .trk_pf_owner        (trk_pf_owner),
      .trk_pf_sharers      (trk_pf_sharers),
      .pf_trk_ready        (pf_trk_ready),
      .pf_rsp_valid_p3     (pf_rsp_valid_p3),
      .pf_rsp_tid_p3       (pf_rsp_tid_p3),
      .pf_rsp_result_p3    (pf_rsp_result_p3),
      .pf_rsp_way_p3       (pf_rsp_way_p3),
      .pf_rsp_state_p3     (pf_rsp_state_p3),
      .pf_rsp_owner_p3     (pf_rsp_owner_p3),
      .pf_rsp_sharers_p3   (pf_rsp_sharers_p3),
      .pf_rsp_uerr_p3      (pf_rsp_uerr_p3),
      .trk_pf_upd_valid    (trk_pf_upd_valid),
      .trk_pf_upd_tid      (trk_pf_upd_tid),
      .trk_pf_upd_lline    (trk_pf_upd_lline),
      .trk_pf_upd_way      (trk_pf_upd_way),
      .trk_pf_upd_state    (trk_pf_upd_state),
      .trk_pf_upd_owner    (trk_pf_upd_owner),
      .trk_pf_upd_sharers  (trk_pf_upd_sharers),
      .pf_trk_upd_ready    (pf_trk_upd_ready),
      .pf_upd_done_valid   (pf_upd_done_valid),
      .pf_upd_done_tid     (pf_upd_done_tid),
      .bie_ev_valid        (bie_ev_valid),
      .bie_ev_lline        (bie_ev_lline),
      .bie_ev_sline        (bie_ev_sline),
      .bie_ev_way          (bie_ev_way),
      .bie_ev_noprobe      (bie_ev_noprobe),
      .trk_ev_ready        (trk_ev_ready),
      .trk_ev_ok           (trk_ev_ok),
      .trk_ev_tid          (trk_ev_tid),
      .trk_ev_retire_valid (trk_ev_retire_valid),
      .trk_ev_retire_tid   (trk_ev_retire_tid),
      .bie_release_valid   (bie_release_valid),
      .bie_release_tid     (bie_release_tid),
      .trk_prb_valid       (trk_prb_valid),
      .trk_prb_tid         (trk_prb_tid),
      .trk_prb_opc         (trk_prb_opc),
      .trk_prb_sline       (trk_prb_sline),
      .trk_prb_targets     (trk_prb_targets),
      .prb_trk_ready       (prb_trk_ready),
      .prb_done_valid      (prb_done_valid),
      .prb_done_tid        (prb_done_tid),
      .prb_done_dirty      (prb_done_dirty),
      .prb_done_holders    (prb_done_holders),
      .prb_done_owner_valid(prb_done_owner_valid),
      .prb_done_owner      (prb_done_owner),
      .ing_rsp_valid       (ing_rsp_valid),
      .ing_rsp_hdr         (ing_rsp_hdr),
      .trk_merge_vec       (trk_merge_vec),
      .trk_mrd_valid       (trk_mrd_valid),
      .trk_mrd_tid         (trk_mrd_tid),
      .trk_mrd_lline       (trk_mrd_lline),
      .mem_mrd_ready       (mem_mrd_ready),
      .mem_mrd_done_valid  (mem_mrd_done_valid),
      .mem_mrd_done_tid    (mem_mrd_done_tid),
      .mem_mrd_done_poison (mem_mrd_done_poison),
      .trk_mwr_valid       (trk_mwr_valid),
      .trk_mwr_tid         (trk_mwr_tid),
      .trk_mwr_lline       (trk_mwr_lline),
      .trk_mwr_poison      (trk_mwr_poison),
      .mem_mwr_ready       (mem_mwr_ready),
      .trk_rsv_valid       (trk_rsv_valid),
      .trk_rsv_tid         (trk_rsv_tid),
      .mem_rsv_ready       (mem_rsv_ready),
      .mem_wr_done_valid   (mem_wr_done_valid),
      .mem_wr_done_tid     (mem_wr_done_tid),
      .aio_query_tid       (aio_query_tid),
      .trk_aio_lline       (trk_aio_lline),
      .trk_aio_addr        (trk_aio_addr),
      .trk_aio_opc         (trk_aio_opc),
      .trk_aio_aop         (trk_aio_aop),
      .trk_aio_asize       (trk_aio_asize),
      .aio_done_valid      (aio_done_valid),
      .aio_done_tid        (aio_done_tid),
      .trk_rsp_valid       (trk_rsp_valid),
      .trk_rsp_port        (trk_rsp_port),
      .trk_rsp_hdr         (trk_rsp_hdr),
      .egr_rsp_ready       (egr_rsp_ready),
      .rcfg_snap           (rcfg_snap),
      .trk_snap_empty      (trk_snap_empty),
      .trk_err_valid       (trk_err_valid),
      .trk_err_code        (trk_err_code),
      .trk_err_addr        (trk_err_addr),
      .rcfg_epoch          (rcfg_epoch),
      .mem_wr_done_line    (mem_wr_done_tid[WB_LINE_W-1:0]),
      .mem_wr_done_moved   (1'b0),
      .mem_wr_done_from    ({WB_LINE_W{1'b0}}),
      .mem_wr_resp_valid   (mem_wr_resp_valid),
      .mem_wr_resp_line    (mem_wr_resp_line),
      .trk_flip_ok         (trk_flip_ok),
      .ras_port_lost       (ras_port_lost),
      .prb_done_lost       ((LOSS > 0) ? prb_done_lost : '0),
      .prb_done_dropped    (1'b0),
      .trk_unexp_count     (),
      .trk_sock_wait       (trk_sock_wait),
      .trk_ent_port        (),
      .trk_wr_open         (),
      .trk_aio_poison      (),
      .trk_mw_cancel_valid (trk_mw_cancel_valid),
      .trk_mw_cancel_tid   (trk_mw_cancel_tid),
      .aio_cancel_ready    (aio_cancel_ready),
      .bie_sw_valid        ((BORROW > 0) && bie_sw_valid),
      .bie_sw_lline        (bie_sw_lline),
      .bie_sw_sline        (bie_sw_sline),
      .bie_sw_way          (bie_sw_way),
      .bie_sw_noprobe      (bie_sw_noprobe),
      .trk_sw_ready        (trk_sw_ready),
      .trk_sw_busy         (trk_sw_busy),
      .rcfg_sw_hold        ((BORROW > 0) && rcfg_sw_hold),
      .pf_room_wait        ('0),
      .pf_bank_room        ('1),
      .rcfg_bcast_en       (rcfg_socket_en),
      .rcfg_grant_refuse   ('0),
      .egr_rsp_ready_both  (egr_rsp_ready),
      .trk_pull_valid      (),
      .trk_pull_port       (),
      .trk_pull_hdr        ()
  );

  localparam [4:0] S_LAST = S_ORD;

  `include "vhn_formal_reset.svh"

  // ingress picks only when the pool has room, and lines come from a small set
  wire pick_writeback = pick_flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_WRITEBACK;

  always_comb begin
    if (pick) assume (trk_gen_ok || (trk_wb_ok && pick_writeback));
    assume (amap_req_lline_s3 < (1 << LINE_SEL_W));
    assume (bie_ev_lline < (1 << LINE_SEL_W));
    assume (bie_sw_lline < (1 << LINE_SEL_W));
  end

  // entry state seen from outside
  logic [TRK_N-1:0] on_line;
  logic [TRK_N-1:0] head;
  logic [TRK_N-1:0] busy;
  logic [TRK_N*LOCAL_LINE_W-1:0] line;
  logic [TRK_N-1:0] alloc;
  logic [TRK_N-1:0] had_line_q;

  genvar g;
  for (g = 0; g < TRK_N; g = g + 1) begin : g_view
    assign on_line[g] = dut.ent_valid[g] && dut.ent_linked[g];
    assign head[g] = on_line[g] && !dut.ent_chained[g];
    assign busy[g] = dut.ent_mrd_ready[g] || dut.ent_pf_ready[g] || dut.ent_pf_update[g]
        || dut.ent_prb_ready[g] || dut.ent_rsp_ready[g] || dut.ent_rsv_ready[g]
        || dut.ent_mwr_ready[g];
    assign line[g*LOCAL_LINE_W+:LOCAL_LINE_W] = dut.ent_lline[g*LOCAL_LINE_W+:LOCAL_LINE_W];
    assign alloc[g] = dut.req_vec[g] || dut.ev_vec[g];
  end

  // entries that held a line and have handed it on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      had_line_q <= '0;
    end else begin
      had_line_q <= (had_line_q | on_line) & dut.ent_valid & ~alloc;
    end
  end

  // allocation order: older_q[i][j] is set while entry j was allocated before entry i; an eviction
  // allocated in the same cycle as a request had its handshake first, so it counts as older
  logic [TRK_N-1:0] older_q[TRK_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TRK_N; i++) older_q[i] <= '0;
    end else begin
      for (int i = 0; i < TRK_N; i++) begin
        if (alloc[i]) begin
          older_q[i] <= dut.ent_valid | ((i < EV_LO) ? dut.ev_vec : '0);
        end else begin
          older_q[i] <= older_q[i] & ~alloc;
        end
      end
    end
  end

  // one head per line, the oldest entry of its line, and chained entries ask for no work
  for (g = 0; g < TRK_N; g = g + 1) begin : g_line
    genvar h;
    for (h = 0; h < TRK_N; h = h + 1) begin : g_other
      if (h != g) begin : g_pair
        wire same = line[g*LOCAL_LINE_W+:LOCAL_LINE_W] == line[h*LOCAL_LINE_W+:LOCAL_LINE_W];

        always_comb begin
          if (check && BORROW == 0) begin
            if (h > g) assert (!(head[g] && head[h] && same));
            assert (!(head[g] && on_line[h] && same && older_q[g][h]));
          end
        end
      end
    end

    always_comb begin
      if (check && BORROW == 0) begin
        if (dut.ent_chained[g]) assert (!busy[g]);
        if (had_line_q[g] && !on_line[g]) assert (!busy[g]);
      end
    end
  end

  // Invariants that make per-line serialization inductive: the chain links of waiting entries,
  // the tail of each line and the allocation order.
  function automatic logic announced(input logic [HTAG_W-1:0] tid);
    announced = (dut.rel_valid_q[0] && dut.rel_tid_q[0+:HTAG_W] == tid)
        || (dut.rel_valid_q[1] && dut.rel_tid_q[HTAG_W+:HTAG_W] == tid)
        || (dut.rel_valid_q[2] && dut.rel_tid_q[2*HTAG_W+:HTAG_W] == tid)
        || (dut.handoff_valid_q && dut.handoff_tid_q == tid)
        || (dut.splice_valid_q && dut.splice_tid_q == tid);
  endfunction

  if (LINE > 0) begin : g_line_inv
    // pool room: free entries less the picks on their way and the releases not yet counted
    localparam integer GEN_N = TRK_N - TRK_WB_N - TRK_EV_N;
    int gen_room;
    int wb_room;

    always_comb begin
      gen_room = 0;
      wb_room = 0;
      for (int i = 0; i < GEN_N; i++) gen_room += !dut.ent_valid[i];
      for (int i = GEN_N; i < EV_LO; i++) wb_room += !dut.ent_valid[i];
      if (stage_valid_q[0]) begin
        if (dut.u_alloc.s2_wb_pool_q) wb_room -= 1;
        else gen_room -= 1;
      end
      if (stage_valid_q[1]) begin
        if (dut.u_alloc.s3_wb_pool_q) wb_room -= 1;
        else gen_room -= 1;
      end
      if (dut.u_alloc.s4_valid_q) begin
        if (dut.u_alloc.s4_wb_pool_q) wb_room -= 1;
        else gen_room -= 1;
      end
      gen_room -= int'(dut.u_alloc.rel_gen0) + int'(dut.u_alloc.rel_gen1);
      wb_room -= int'(dut.u_alloc.rel_wb0) + int'(dut.u_alloc.rel_wb1);
      if (check) begin
        assert (int'(dut.u_alloc.gen_room_q) == gen_room);
        assert (int'(dut.u_alloc.wb_room_q) == wb_room);
        assert (dut.u_alloc.borrowed_q == '0);

        // so an allocation never finds its pool empty
        if (dut.u_alloc.s4_valid_q) assert (dut.req_vec != '0 && (dut.req_vec & dut.ent_valid) == '0);
        if (dut.u_alloc.ev_valid) assert (dut.ev_vec != '0 && (dut.ev_vec & dut.ent_valid) == '0);
      end
    end

    // an offer that a picker holds belongs to one entry that still asks
    function automatic logic held_ok(input logic hold, input logic [TRK_N-1:0] grant,
                                     input logic [TRK_N-1:0] req);
      held_ok = !hold || (grant != '0 && (grant & (grant - 1'b1)) == '0 && (grant & ~req) == '0);
    endfunction

    always_comb begin
      if (check) begin
        assert (held_ok(dut.u_mrd_pick.hold_q, dut.u_mrd_pick.hold_grant_q, dut.ent_mrd_ready));
        assert (held_ok(dut.u_prb_pick.hold_q, dut.u_prb_pick.hold_grant_q, dut.ent_prb_ready));
        assert (held_ok(dut.u_mwr_pick.hold_q, dut.u_mwr_pick.hold_grant_q, dut.ent_mwr_ready));
        assert (held_ok(dut.u_rsv_pick.hold_q, dut.u_rsv_pick.hold_grant_q, dut.ent_rsv_ready));
        assert (held_ok(dut.u_pf_pick.hold_q, dut.u_pf_pick.hold_grant_q, dut.ent_pf_ready));
        assert (held_ok(dut.u_upd_pick.hold_q, dut.u_upd_pick.hold_grant_q, dut.ent_pf_update));

        // every bank has room, so no head is owed
        assert (!dut.u_pf_pick.owed_q && !dut.u_pf_pick.spare_stop_q);
        assert (!dut.u_upd_pick.owed_q && !dut.u_upd_pick.spare_stop_q);
      end
    end

    for (g = 0; g < TRK_N; g = g + 1) begin : g_ent
      wire [4:0] st = dut.g_ent[g].u_ent.st_q;
      wire valid = dut.ent_valid[g];
      wire linked = dut.ent_linked[g];
      wire chained = dut.ent_chained[g];
      wire ev = dut.g_ent[g].u_ent.ev;
      wire err = dut.g_ent[g].u_ent.err_q;
      wire no_line = dut.g_ent[g].u_ent.opc == REQ_FLUSH || dut.g_ent[g].u_ent.opc == REQ_FENCE;
      wire posted_merge = dut.g_ent[g].u_ent.op_posted && dut.g_ent[g].u_ent.op_merge;
      wire reads = dut.g_ent[g].u_ent.op_rd_shared || dut.g_ent[g].u_ent.op_rd_excl
          || dut.g_ent[g].u_ent.op_nc_read || dut.g_ent[g].u_ent.op_atomic
          || dut.g_ent[g].u_ent.op_merge || dut.g_ent[g].u_ent.op_upgrade;
      wire read_req = dut.g_ent[g].u_ent.mrd_req_q;
      wire read_busy = dut.g_ent[g].u_ent.mrd_busy_q;
      wire read_got = dut.g_ent[g].u_ent.mrd_got_q;
      wire ending = st == S_FIN || st == S_DONE;
      wire [HTAG_W-1:0] prev = dut.ent_prev[g*HTAG_W+:HTAG_W];
      wire [LOCAL_LINE_W-1:0] own_line = line[g*LOCAL_LINE_W+:LOCAL_LINE_W];
      wire prev_ok = int'(prev) < TRK_N && int'(prev) != g && (announced(prev)
          || (on_line[prev] && line[prev*LOCAL_LINE_W+:LOCAL_LINE_W] == own_line
              && older_q[g][prev]));

      // flags as the allocation left them while chained
      wire chain_clean = !read_busy && !read_got && !dut.g_ent[g].u_ent.dirty_q
          && !dut.g_ent[g].u_ent.pfon_q && !dut.g_ent[g].u_ent.has_way_q
          && !dut.g_ent[g].u_ent.evict_q && !dut.g_ent[g].u_ent.upg_data
          && !dut.g_ent[g].u_ent.wr_seen_q && !dut.g_ent[g].u_ent.merge_q
          && !dut.g_ent[g].u_ent.cancel_due_q && !dut.g_ent[g].u_ent.mwr_due_q;

      always_comb begin
        if (check) begin
          // links and hand-offs
          assert (!linked || valid);
          assert (!chained || (linked && prev_ok && chain_clean));
          assert (!dut.g_ent[g].u_ent.handoff_q || (g < EV_LO && linked && ending));
          assert (!(valid && had_line_q[g] && !on_line[g]) || ending);
          if (valid && !ending) assert (linked == (ev || (!err && !no_line)));
          if (valid) assert (!older_q[g][g]);

          // states each kind of entry can be in
          if (g < EV_LO) assert (!ev);
          assert (!dut.g_ent[g].u_ent.gone_q || ev);
          if (g >= EV_LO) begin
            assert (!read_req && !read_busy);
            assert (!valid || linked || ending);
            assert (st != S_DATA && st != S_RSV && st != S_PULL && st != S_PULLW && st != S_RSP
                    && st != S_ACK && st != S_ORD && st <= S_LAST);
          end
          if (valid && err) assert (!ev && (st == S_RSP || st == S_ACK || ending));
          if (valid && !err && !ev && no_line) assert (st == S_RSP || st == S_ORD || ending);
          if (valid && !linked && !ending) begin
            assert (!dut.g_ent[g].u_ent.pfon_q && !dut.g_ent[g].u_ent.evict_q && !read_req
                    && !read_busy);
          end
          assert (!dut.g_ent[g].u_ent.dirty_q || st == S_IDLE || st > S_PRBW);
          assert (!dut.u_order.posted_q[g] || announced(g)
                  || (g < EV_LO && valid && dut.g_ent[g].u_ent.op_posted));

          // what the bounded environment's answers rely on: the write-buffer line of a write,
          // the pulled data of a merge, the cancel a lost requester leaves, and a read for each
          // entry whose data step needs one
          if (ENV_BOUND > 0) begin
            assert (!dut.u_order.line_known_q[g] || int'(dut.u_order.buf_line_q[g]) == g);
            assert (!(dut.g_ent[g].u_ent.wr_seen_q || dut.g_ent[g].u_ent.merge_q)
                    || dut.g_ent[g].u_ent.op_merge);
            assert (!dut.g_ent[g].u_ent.cancel_due_q || (st == S_PULLW
                    && dut.g_ent[g].u_ent.wr_seen_q && LOSS > 0));
            if (valid && !err && !ev && st != S_CHAIN && (dut.g_ent[g].u_ent.op_upgrade
                ? dut.g_ent[g].u_ent.upg_data : reads)) begin
              assert (read_req || read_busy || read_got);
            end
          end

          // the memory read of an entry, before its data step
          assert (!read_req || !(read_busy || read_got));
          assert (!read_busy || !read_got);
          assert (!(read_req || read_busy) || reads);
          assert (!(dut.g_ent[g].u_ent.op_upgrade && (read_req || read_busy || read_got))
                  || dut.g_ent[g].u_ent.upg_data);
          assert (!read_req || (linked && ((st >= S_ISSUE && st <= S_DATA)
                  || (posted_merge && (st == S_UPD || st == S_UPDW || st == S_ORD)))));
        end
      end

      for (genvar h = 0; h < TRK_N; h = h + 1) begin : g_pair
        wire same = own_line == line[h*LOCAL_LINE_W+:LOCAL_LINE_W];

        if (h != g) begin : g_other
          always_comb begin
            if (check) begin
              if (dut.ent_valid[g] && dut.ent_valid[h]) assert (older_q[g][h] != older_q[h][g]);
              if (dut.ent_chained[g] && dut.ent_chained[h]) begin
                assert (dut.ent_prev[g*HTAG_W+:HTAG_W] != dut.ent_prev[h*HTAG_W+:HTAG_W]);
              end

              // the tail is the youngest entry of its line
              if (on_line[g] && on_line[h] && same && dut.u_alloc.tail_q[g]) begin
                assert (!older_q[h][g]);
              end

              // a chained entry waits for the youngest entry older than itself
              if (dut.ent_chained[g] && on_line[h] && same && older_q[g][h]
                  && int'(prev) != h && on_line[prev]) begin
                assert (older_q[prev][h]);
              end
            end
          end
        end
      end

      // every line in use has a tail
      logic has_tail;

      always_comb begin
        has_tail = 1'b0;
        for (int h = 0; h < TRK_N; h++) begin
          if (on_line[h] && dut.u_alloc.tail_q[h]
              && line[h*LOCAL_LINE_W+:LOCAL_LINE_W] == own_line) begin
            has_tail = 1'b1;
          end
        end
        if (check && on_line[g]) assert (has_tail);
      end
    end
  end

  // a request waits behind another on its line
  always_comb begin
    if (check) begin
      cover (on_line[0] && on_line[1] && !head[1]
             && line[0+:LOCAL_LINE_W] == line[LOCAL_LINE_W+:LOCAL_LINE_W]);
      cover (on_line[EV_LO] && !head[EV_LO]);
    end
  end

  // The sweep holds only entries of its own range, as many as its borrow count, which never passes
  // SWEEP_N. Every entry of the range that runs an eviction is held, a sweep eviction goes only
  // to a held entry that is free, and a request never goes to a held entry.
  if (BORROW > 0) begin : g_borrow
    wire  [TRK_N-1:0] sw_range = ((TRK_N'(1) << SWEEP_N) - 1) << SW_LO;
    logic [TRK_N-1:0] sweep_ev;

    for (g = 0; g < TRK_N; g = g + 1) begin : g_mode
      if (g >= SW_LO && g < SW_LO + SWEEP_N) begin : g_range
        assign sweep_ev[g] = dut.ent_valid[g] && dut.g_ent[g].u_ent.ev_mode_q;
      end else begin : g_other
        assign sweep_ev[g] = 1'b0;
      end
    end

    always_comb begin
      if (check) begin
        assert ((dut.sw_vec & ~sw_range) == '0);
        assert ($countones(dut.sw_vec) == int'(dut.u_alloc.borrowed_count_q));
        assert (int'(dut.u_alloc.borrowed_count_q) <= SWEEP_N);
        assert ((sweep_ev & ~dut.sw_vec) == '0);
        assert ((dut.ev_vec[EV_LO-1:0] & ~(dut.sw_vec[EV_LO-1:0] & ~dut.ent_valid[EV_LO-1:0])) == '0);
        assert ((dut.req_vec & dut.sw_vec) == '0);
        cover (dut.sw_vec == sw_range && sweep_ev == sw_range);
        cover (dut.u_alloc.give_back);
      end
    end
  end

  localparam integer AGE_W = 6;

  logic [4:0] state[TRK_N];
  logic [4:0] state_q[TRK_N];
  logic [AGE_W-1:0] dwell_q[TRK_N];
  logic [AGE_W-1:0] read_age_q[TRK_N];
  logic [AGE_W-1:0] merge_age_q[TRK_N];
  logic [AGE_W-1:0] evict_age_q[TRK_N];
  logic [TRK_N-1:0] answered_q;
  logic [TRK_N-1:0] read_busy;
  logic [TRK_N-1:0] merge_wait;
  logic [TRK_N-1:0] evict_wait;
  logic [TRK_N-1:0] pull_open;
  logic [NUM_PORTS-1:0] lane_ok;

  for (g = 0; g < TRK_N; g = g + 1) begin : g_wait
    wire [AGE_W-1:0] dwell = (state[g] == state_q[g]) ? dwell_q[g] + 1'b1 : '0;

    assign state[g] = dut.g_ent[g].u_ent.st_q;
    assign read_busy[g] = dut.g_ent[g].u_ent.mrd_busy_q;
    assign merge_wait[g] = (state[g] == S_PULLW) && dut.g_ent[g].u_ent.wr_seen_q
        && !dut.g_ent[g].u_ent.cancel_due_q;
    assign evict_wait[g] = dut.g_ent[g].u_ent.evict_q && !dut.g_ent[g].u_ent.released_q
        && (state[g] != S_IDLE);
    assign pull_open[g] = (state[g] == S_PULLW) && !dut.g_ent[g].u_ent.wr_seen_q;

    logic hold_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q <= 1'b0;
        state_q[g] <= S_IDLE;
        dwell_q[g] <= '0;
        read_age_q[g] <= '0;
        merge_age_q[g] <= '0;
        evict_age_q[g] <= '0;
      end else begin
        hold_q <= dut.ord_hold[g];
        state_q[g] <= state[g];
        dwell_q[g] <= dwell;
        read_age_q[g] <= read_busy[g] ? read_age_q[g] + 1'b1 : '0;
        merge_age_q[g] <= merge_wait[g] ? merge_age_q[g] + 1'b1 : '0;
        evict_age_q[g] <= evict_wait[g] ? evict_age_q[g] + 1'b1 : '0;
      end
    end
  end

  // A write is performed only after its order wait, so the hold that the wait reads has not risen
  // again after the performance.
  logic [TRK_N-1:0] performed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      performed_q <= '0;
    end else begin
      performed_q <= (performed_q | (mem_wr_done_valid ? TRK_N'(1) << mem_wr_done_tid : '0))
          & ~alloc;
    end
  end

  for (g = 0; g < TRK_N; g = g + 1) begin : g_performed
    always_comb begin
      if (check && BORROW == 0 && LINE == 0 && state[g] == S_ORD) assert (!performed_q[g]);
    end
  end

  // a lookup or probe result reaches its entry a cycle after it is given
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      for (int i = 0; i < TRK_N; i++) begin
        if (state[i] != S_LOOK && state[i] != S_PRBW) begin
          answered_q[i] <= 1'b0;
        end else if ((pf_rsp_valid_p3 && int'(pf_rsp_tid_p3) == i)
            || (prb_done_valid && int'(prb_done_tid) == i)) begin
          answered_q[i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [RSP_HDR_W-1:0] hdr;
      logic [HTAG_W-1:0] tid;
      hdr = ing_rsp_hdr[p*RSP_HDR_W+:RSP_HDR_W];
      tid = hdr[RSP_HTAG_LSB+:HTAG_W];
      lane_ok[p] = 1'b0;
      if (int'(tid) < TRK_N && int'(dut.ent_port[tid*PORT_W+:PORT_W]) == p) begin
        if (hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_COMP_ACK) begin
          lane_ok[p] = state[tid] == S_ACK;
        end else if (hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_WR_DATA) begin
          lane_ok[p] = pull_open[tid] && (!hdr[RSP_CANCEL_BIT] || dut.ent_cancel_ok[tid]);
        end
      end
    end
  end

  // answers go only to entries that wait for them
  always_comb begin
    if (pf_rsp_valid_p3) begin
      assume (int'(pf_rsp_tid_p3) < TRK_N && state[pf_rsp_tid_p3] == S_LOOK
              && !answered_q[pf_rsp_tid_p3]);
    end
    if (prb_done_valid) begin
      assume (int'(prb_done_tid) < TRK_N && state[prb_done_tid] == S_PRBW
              && !answered_q[prb_done_tid]);
    end
    if (pf_upd_done_valid) begin
      assume (int'(pf_upd_done_tid) < TRK_N && state[pf_upd_done_tid] == S_UPDW);
    end
    if (mem_mrd_done_valid) assume (int'(mem_mrd_done_tid) < TRK_N && read_busy[mem_mrd_done_tid]);
    if (mem_wr_done_valid) begin
      assume (int'(mem_wr_done_tid) < TRK_N && state[mem_wr_done_tid] == S_MWRW);
    end
    if (aio_done_valid) assume (int'(aio_done_tid) < TRK_N && merge_wait[aio_done_tid]);
    if (mem_wr_resp_valid) begin
      assume (int'(mem_wr_resp_line) < TRK_N && dut.ord_resp_wait[mem_wr_resp_line]
              && dut.u_order.line_known_q[mem_wr_resp_line]);
    end
    if (bie_release_valid) begin
      assume (int'(bie_release_tid) < TRK_N && evict_wait[bie_release_tid]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ing_rsp_valid[p]) assume (lane_ok[p] && !ras_port_lost[p]);
    end
  end

  // a lost port stays lost, and sends nothing more
  logic [NUM_PORTS-1:0] lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost_q <= '0;
    else lost_q <= ras_port_lost;
  end

  always_comb begin
    if (!first_q && rst_n) assume ((lost_q & ~ras_port_lost) == '0);
  end

  // an entry retires only while valid, so never twice for one allocation, checked in the lost job
  always_comb begin
    if (LOSS > 0 && check) assert ((dut.retire_vec & ~dut.ent_valid) == '0);
  end

  // without timing a line hand-off to a waiting entry is reached
  if (ENV_BOUND == 0) begin : g_free
    always_comb begin
      if (check && BORROW == 0) cover (dut.handoff_valid_q && dut.ent_chained != '0);
    end
  end

  // environment that answers within ENV_BOUND cycles, and the dwell bound it gives each state
  if (ENV_BOUND > 0) begin : g_bounded
    localparam integer DWELL_MAX = TRK_N * ENV_BOUND + ENV_BOUND + 3;
    localparam integer CANCEL_WAIT = 3;

    logic [TRK_N-1:0] look_due;
    logic [TRK_N-1:0] prb_due;
    logic [TRK_N-1:0] upd_due;
    logic [TRK_N-1:0] read_due;
    logic [TRK_N-1:0] write_due;
    logic [TRK_N-1:0] aio_due;
    logic [TRK_N-1:0] release_due;
    logic [TRK_N-1:0] pull_due;
    logic [TRK_N-1:0] ack_due;
    logic [TRK_N-1:0] resp_due;

    for (g = 0; g < TRK_N; g = g + 1) begin : g_due
      wire aged = int'(g_wait[g].dwell) >= ENV_BOUND;

      assign look_due[g] = (state[g] == S_LOOK) && !answered_q[g] && aged;
      assign prb_due[g] = (state[g] == S_PRBW) && !answered_q[g] && aged;
      assign upd_due[g] = (state[g] == S_UPDW) && aged;
      assign write_due[g] = (state[g] == S_MWRW) && aged;
      assign pull_due[g] = pull_open[g] && aged;
      assign ack_due[g] = (state[g] == S_ACK) && aged;
      assign read_due[g] = read_busy[g] && int'(read_age_q[g]) >= ENV_BOUND;
      assign aio_due[g] = merge_wait[g] && int'(merge_age_q[g]) >= ENV_BOUND;
      assign release_due[g] = evict_wait[g] && int'(evict_age_q[g]) >= ENV_BOUND;
      assign resp_due[g] = (state[g] == S_FIN) && dut.ord_resp_wait[g] && aged;
    end

    // ready signals stay low for less than the bound
    logic [AGE_W-1:0] pf_stall_q;
    logic [AGE_W-1:0] prb_stall_q;
    logic [AGE_W-1:0] mrd_stall_q;
    logic [AGE_W-1:0] mwr_stall_q;
    logic [AGE_W-1:0] rsv_stall_q;
    logic [AGE_W-1:0] upd_stall_q;
    logic [AGE_W-1:0] cancel_stall_q;
    logic [AGE_W-1:0] egr_stall_q [NUM_PORTS];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pf_stall_q  <= '0;
        prb_stall_q <= '0;
        mrd_stall_q <= '0;
        mwr_stall_q <= '0;
        rsv_stall_q <= '0;
        upd_stall_q <= '0;
        cancel_stall_q <= '0;
        for (int p = 0; p < NUM_PORTS; p++) egr_stall_q[p] <= '0;
      end else begin
        pf_stall_q  <= (trk_pf_valid && !pf_trk_ready) ? pf_stall_q + 1'b1 : '0;
        prb_stall_q <= (trk_prb_valid && !prb_trk_ready) ? prb_stall_q + 1'b1 : '0;
        mrd_stall_q <= (trk_mrd_valid && !mem_mrd_ready) ? mrd_stall_q + 1'b1 : '0;
        mwr_stall_q <= (trk_mwr_valid && !mem_mwr_ready) ? mwr_stall_q + 1'b1 : '0;
        rsv_stall_q <= (trk_rsv_valid && !mem_rsv_ready) ? rsv_stall_q + 1'b1 : '0;
        upd_stall_q <= (trk_pf_upd_valid && !pf_trk_upd_ready) ? upd_stall_q + 1'b1 : '0;
        cancel_stall_q <= (trk_mw_cancel_valid && !aio_cancel_ready) ? cancel_stall_q + 1'b1 : '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          egr_stall_q[p] <= !egr_rsp_ready[p] ? egr_stall_q[p] + 1'b1 : '0;
        end
      end
    end

    function automatic logic due_tid(input logic [TRK_N-1:0] due, input logic valid,
                                     input logic [HTAG_W-1:0] tid);
      due_tid = (due == '0) || (valid && int'(tid) < TRK_N && due[tid]);
    endfunction

    // answers come when due
    always_comb begin
      if (int'(pf_stall_q) + 1 >= ENV_BOUND && trk_pf_valid) assume (pf_trk_ready);
      if (int'(prb_stall_q) + 1 >= ENV_BOUND && trk_prb_valid) assume (prb_trk_ready);
      if (int'(mrd_stall_q) + 1 >= ENV_BOUND && trk_mrd_valid) assume (mem_mrd_ready);
      if (int'(mwr_stall_q) + 1 >= ENV_BOUND && trk_mwr_valid) assume (mem_mwr_ready);
      if (int'(rsv_stall_q) + 1 >= ENV_BOUND && trk_rsv_valid) assume (mem_rsv_ready);
      if (int'(upd_stall_q) + 1 >= ENV_BOUND && trk_pf_upd_valid) assume (pf_trk_upd_ready);

      // the atomics unit drains at its own rate, so it may hold a cancel back a few cycles
      if (int'(cancel_stall_q) + 1 >= CANCEL_WAIT && trk_mw_cancel_valid) begin
        assume (aio_cancel_ready);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (int'(egr_stall_q[p]) + 1 >= ENV_BOUND) assume (egr_rsp_ready[p]);
      end

      if (pf_rsp_valid_p3) assume (pf_rsp_result_p3 != PFR_REPLAY);
      assume (due_tid(look_due, pf_rsp_valid_p3, pf_rsp_tid_p3));
      assume (due_tid(prb_due, prb_done_valid, prb_done_tid));
      assume (due_tid(upd_due, pf_upd_done_valid, pf_upd_done_tid));
      assume (due_tid(read_due, mem_mrd_done_valid, mem_mrd_done_tid));
      assume (due_tid(write_due, mem_wr_done_valid, mem_wr_done_tid));
      assume (due_tid(aio_due, aio_done_valid, aio_done_tid));
      assume (due_tid(release_due, bie_release_valid, bie_release_tid));
      assume (due_tid(
          resp_due, mem_wr_resp_valid, {{(HTAG_W - WB_LINE_W) {1'b0}}, mem_wr_resp_line}
      ));
    end

    // a socket lane answers the entry that is due on it
    for (g = 0; g < TRK_N; g = g + 1) begin : g_lane
      wire [PORT_W-1:0] port = dut.ent_port[g*PORT_W+:PORT_W];
      wire [RSP_HDR_W-1:0] hdr = ing_rsp_hdr[port*RSP_HDR_W+:RSP_HDR_W];
      wire hit = ing_rsp_valid[port] && int'(hdr[RSP_HTAG_LSB+:HTAG_W]) == g;

      always_comb begin
        if (ack_due[g] && !ras_port_lost[port]) begin
          assume (hit && hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_COMP_ACK);
        end
        if (pull_due[g] && !ras_port_lost[port]) begin
          assume (hit && hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_WR_DATA
                  && (!hdr[RSP_CANCEL_BIT] || dut.ent_cancel_ok[g]));
        end
      end
    end

    // retirement and a probe answer are reached
    always_comb begin
      if (check) begin
        cover (dut.retire_vec != '0);
        cover (state_q[0] == S_PRBW && state[0] != S_PRBW);
        cover (state_q[0] == S_ORD && state[0] != S_ORD);
      end
    end

    // no entry stays longer than the bound in a state of its own work
    for (g = 0; g < TRK_N; g = g + 1) begin : g_dwell
      always_comb begin
        // like a chained entry, one in its order wait waits for other entries
        if (check && state[g] != S_IDLE && state[g] != S_CHAIN && state[g] != S_ORD) begin
          assert (int'(g_wait[g].dwell) < DWELL_MAX);
        end

        // the order wait ends in the cycle after its hold falls, checked in the lost and dwell jobs
        if ((LOSS > 0 || LINE > 0) && check && state_q[g] == S_ORD && state[g] == S_ORD) begin
          assert (g_wait[g].hold_q);
        end
      end
    end

    // An entry works on its own in every state but the chain and order waits, in which it waits
    // for older entries. Each state of its own work lasts less than DWELL_MAX cycles, and the
    // states follow an order that is never walked back, so an entry works less than
    // (STEP_MAX + 1) x DWELL_MAX cycles in all.
    if (LINE > 0 && WORK > 0) begin : g_work
      localparam integer STEP_MAX = 18;
      localparam integer WORK_MAX = (STEP_MAX + 1) * DWELL_MAX;
      localparam integer WORK_W = 9;

      // rank of each state, listed from S_ORD down to S_IDLE; a posted write writes its filter
      // entry before its order wait, the other requests after their data steps
      localparam [20*5-1:0] RANK_POSTED = {
        5'd8, 5'd19, 5'd18, 5'd7, 5'd6, 5'd17, 5'd16, 5'd15, 5'd14, 5'd13,
        5'd12, 5'd11, 5'd10, 5'd9, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1, 5'd0
      };
      localparam [20*5-1:0] RANK_OTHER = {
        5'd12, 5'd19, 5'd18, 5'd17, 5'd16, 5'd15, 5'd14, 5'd13, 5'd11, 5'd10,
        5'd9, 5'd8, 5'd7, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1, 5'd0
      };

      function automatic int rank(input logic [4:0] st, input logic posted);
        if (st > S_LAST) rank = 0;
        else if (posted) rank = int'(RANK_POSTED[st*5+:5]);
        else rank = int'(RANK_OTHER[st*5+:5]);
      endfunction

      for (g = 0; g < TRK_N; g = g + 1) begin : g_entry
        wire posted = dut.g_ent[g].u_ent.op_posted;
        wire waiting = state[g] == S_CHAIN || state[g] == S_ORD;
        wire moved = state[g] != state_q[g];
        logic [WORK_W-1:0] work_q;
        logic [WORK_W-1:0] entry_q;
        logic [4:0] steps_q;

        // work done before the current state, and the states passed
        wire [WORK_W-1:0] entry = moved ? work_q : entry_q;
        wire [4:0] steps = steps_q + 5'(moved && state_q[g] != S_IDLE);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            work_q <= '0;
            entry_q <= '0;
            steps_q <= '0;
          end else if (state[g] == S_IDLE) begin
            work_q <= '0;
            entry_q <= '0;
            steps_q <= '0;
          end else begin
            work_q <= work_q + WORK_W'(!waiting);
            entry_q <= entry;
            steps_q <= steps;
          end
        end

        always_comb begin
          if (check && state[g] != S_IDLE) begin
            assert (int'(work_q) < WORK_MAX);
            assert (int'(work_q) == int'(entry) + (waiting ? 0 : int'(g_wait[g].dwell)));
            assert (int'(entry) <= int'(steps) * DWELL_MAX);
            assert (int'(steps) < rank(state[g], posted));

            // a posted write writes its filter entry once, before its order wait
            if (posted && rank(state[g], 1'b1) > rank(S_UPDW, 1'b1)) begin
              assert (!(dut.g_ent[g].u_ent.pfon_q && dut.g_ent[g].u_ent.has_way_q));
            end
          end
        end
      end

      // The oldest live entry waits for nothing but the release of its chain and the fall of its
      // order hold, so it retires within PERIOD cycles of becoming the oldest. Every other entry
      // sees an older entry retire at least once in PERIOD cycles.
      if (RETIRE > 0) begin : g_retire
        localparam integer ORDER_LAG = 4;
        localparam integer LAG_MAX = ORDER_LAG + 1;
        localparam integer PERIOD = WORK_MAX + LAG_MAX;
        localparam integer RETIRE_MAX = TRK_N * PERIOD;
        localparam integer RETIRE_W = 11;
        localparam integer LEAD_W = 9;

        logic [TRK_N-1:0] oldest;
        logic [LEAD_W-1:0] lead_q[TRK_N];

        // O2 is proved with requests allocated in the current epoch, which flips only after flip_ok
        // and with no allocation around the flip
        logic flip_ok_q;
        logic epoch_q;
        logic alloc_q;

        always_ff @(posedge clk) begin
          flip_ok_q <= trk_flip_ok;
          epoch_q   <= rcfg_epoch;
          alloc_q   <= dut.req_valid;
        end

        always_comb begin
          if (check) begin
            if (dut.req_valid) assume (dut.req_epoch == rcfg_epoch);
            if (rcfg_epoch != epoch_q) assume (flip_ok_q && !alloc_q && !dut.req_valid);
          end
        end

        for (g = 0; g < TRK_N; g = g + 1) begin : g_age
          wire valid = dut.ent_valid[g];
          wire [TRK_N-1:0] ahead = older_q[g] & dut.ent_valid;
          wire posted = dut.g_ent[g].u_ent.op_posted;
          wire waiting = state[g] == S_CHAIN || state[g] == S_ORD;
          wire written = state[g] == S_MWR || state[g] == S_MWRW || state[g] == S_RSP
              || state[g] == S_ACK || state[g] == S_EVW || state[g] == S_FIN || state[g] == S_DONE
              || (!posted && (state[g] == S_UPD || state[g] == S_UPDW));
          logic [RETIRE_W-1:0] age_q;
          logic [LEAD_W-1:0] own_q;
          logic [2:0] chain_lag_q;
          logic [2:0] order_lag_q;

          assign oldest[g] = valid && ahead == '0;

          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              age_q <= '0;
              lead_q[g] <= '0;
              own_q <= '0;
              chain_lag_q <= '0;
              order_lag_q <= '0;
            end else begin
              age_q <= valid ? age_q + 1'b1 : '0;
              lead_q[g] <= oldest[g] ? lead_q[g] + 1'b1 : '0;
              own_q <= oldest[g] ? own_q + LEAD_W'(!waiting) : '0;
              chain_lag_q <= oldest[g] ? chain_lag_q + 3'(state[g] == S_CHAIN) : '0;
              order_lag_q <= oldest[g] ? order_lag_q + 3'(state[g] == S_ORD) : '0;
            end
          end

          // cycles as oldest of the entry that leads this one
          int lead;

          always_comb begin
            lead = 0;
            for (int h = 0; h < TRK_N; h++) begin
              if (oldest[h] && (h == g || older_q[g][h])) lead = int'(lead_q[h]);
            end
          end

          // O2 on the order unit, one cycle later here because retirements reach it a cycle late
          always_comb begin
            if (check && state[g] == S_ORD && oldest[g] && int'(lead_q[g]) >= ORDER_LAG
                && !performed_q[g]) begin
              assume (!dut.ord_hold[g]);
            end
          end

          always_comb begin
            if (check && valid) begin
              retire_bound : assert (int'(age_q) < RETIRE_MAX);
              retire_ahead :
              assert (int'(age_q) + $countones(ahead) * PERIOD <= (TRK_N - 1) * PERIOD + lead);
            end

            if (check && valid && !oldest[g]) begin
              retire_young :
              assert (lead_q[g] == '0 && own_q == '0 && chain_lag_q == '0 && order_lag_q == '0);
            end

            if (check && oldest[g]) begin
              retire_lead :
              assert (int'(lead_q[g]) == int'(own_q) + int'(chain_lag_q) + int'(order_lag_q));
              retire_own : assert (own_q <= g_entry[g].work_q);
              retire_lag : assert (int'(chain_lag_q) + int'(order_lag_q) <= LAG_MAX);
              retire_chain_lag : assert (chain_lag_q <= 3'd1);
              if (state[g] == S_CHAIN) begin
                retire_chain_first :
                assert (lead_q[g] == LEAD_W'(chain_lag_q) && order_lag_q == '0);
              end
              if (state[g] == S_ORD && order_lag_q != '0) begin
                retire_order_held : assert (int'(lead_q[g]) <= ORDER_LAG && state_q[g] == S_ORD);
              end
              if (state[g] != S_ORD && order_lag_q != '0) begin
                retire_order_passed : assert (rank(state[g], posted) > rank(S_ORD, posted));
              end
            end

            // a write is performed in its memory write, after its order wait
            if (check && valid && performed_q[g]) begin
              retire_performed : assert (written);
            end
          end

          // a release seen as oldest, an order wait left as oldest, and a retirement after a wait
          // behind older entries are reached
          always_comb begin
            if (check && g == 0) begin
              retire_released : cover (oldest[g] && chain_lag_q != '0 && state[g] != S_CHAIN);
              retire_ordered : cover (oldest[g] && order_lag_q != '0 && state[g] != S_ORD);
              retire_behind : cover (dut.retire_vec[g] && age_q > RETIRE_W'(lead_q[g]));
            end
          end

          // allocation order is transitive among live entries
          for (genvar h = 0; h < TRK_N; h = h + 1) begin : g_pair
            always_comb begin
              if (check && valid && dut.ent_valid[h] && older_q[g][h]) begin
                retire_order : assert ((older_q[h] & dut.ent_valid & ~older_q[g]) == '0);
              end
            end
          end
        end
      end
    end

    // an entry waiting on a lost socket stops waiting within LOSS_MAX cycles
    if (LOSS > 0) begin : g_loss
      localparam integer LOSS_MAX = 3;

      for (g = 0; g < TRK_N; g = g + 1) begin : g_entry
        wire  [PORT_W-1:0] port = dut.ent_port[g*PORT_W+:PORT_W];
        logic [ AGE_W-1:0] lost_wait_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) lost_wait_q <= '0;
          else lost_wait_q <= (trk_sock_wait[g] && ras_port_lost[port]) ? lost_wait_q + 1'b1 : '0;
        end

        always_comb begin
          if (check) assert (int'(lost_wait_q) < LOSS_MAX);
        end
      end

      // a transaction of a lost port is terminated
      always_comb begin
        if (check) begin
          cover (g_entry[0].lost_wait_q != '0 && !trk_sock_wait[0] && state[0] != S_IDLE);
          cover (g_entry[1].lost_wait_q != '0 && !trk_sock_wait[1] && dut.retire_vec[1]);
          cover (trk_mw_cancel_valid && !aio_cancel_ready);
        end
      end
    end
  end

endmodule
