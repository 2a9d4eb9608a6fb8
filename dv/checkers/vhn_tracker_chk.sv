module vhn_tracker_chk #(
    parameter int TRK_N = 128,
    parameter int TRK_WB_N = 4,
    parameter int TRK_EV_N = 20,
    parameter int TRK_SWEEP_N = 32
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
    egr_rsp_ready_both,
    trk_pull_valid,
    trk_pull_port,
    trk_pull_hdr,
    rcfg_snap,
    trk_snap_empty,
    trk_err_valid,
    trk_err_code,
    trk_err_addr,
    ent_valid,
    ent_linked,
    ent_chained,
    ent_done,
    ent_lline,
    ent_mrd_ready,
    req_vec,
    ev_vec,
    retire_vec,
    handoff_take,
    snap_q,
    ent_prev,
    req_head,
    req_prev,
    ev_head,
    ev_prev,
    rel_valid_q,
    rel_tid_q,
    handoff_valid_q,
    handoff_tid_q,
    splice_take,
    splice_valid_q,
    splice_tid_q,
    bie_sw_valid,
    trk_sw_ready,
    trk_sw_busy,
    sw_vec
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  `include "vhn_trk_state.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int EV_LO = TRK_N - TRK_EV_N;

  // only a part of the port list is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk;
  input logic rst_n;
  input logic bie_sw_valid;
  input logic trk_sw_ready;
  input logic trk_sw_busy;
  input logic [TRK_N-1:0] sw_vec;
  input logic [1:0] rcfg_mode;
  input logic [NUM_SOCKETS-1:0] rcfg_socket_en;
  input logic [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input logic ing_req_valid_s1;
  input logic [REQ_W-1:0] ing_req_flit_s1;
  input logic trk_gen_ok;
  input logic trk_wb_ok;
  input logic trk_alloc_valid;
  input logic [HTAG_W-1:0] trk_alloc_tid;
  input logic amap_req_valid_s3;
  input logic [PORT_W-1:0] amap_req_port_s3;
  input logic [REQ_W-1:0] amap_req_flit_s3;
  input logic [LOCAL_LINE_W-1:0] amap_req_lline_s3;
  input logic [1:0] amap_req_dec_s3;
  input logic amap_req_epoch_s3;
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
  input logic bie_release_valid;
  input logic [HTAG_W-1:0] bie_release_tid;
  input logic trk_prb_valid;
  input logic [HTAG_W-1:0] trk_prb_tid;
  input logic [2:0] trk_prb_opc;
  input logic [LINE_ADDR_W-1:0] trk_prb_sline;
  input logic [NUM_SOCKETS-1:0] trk_prb_targets;
  input logic prb_trk_ready;
  input logic prb_done_valid;
  input logic [HTAG_W-1:0] prb_done_tid;
  input logic prb_done_dirty;
  input logic [NUM_SOCKETS-1:0] prb_done_holders;
  input logic prb_done_owner_valid;
  input logic [SOCKET_W-1:0] prb_done_owner;
  input logic [NUM_PORTS-1:0] ing_rsp_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  input logic [TRK_N-1:0] trk_merge_vec;
  input logic trk_mrd_valid;
  input logic [HTAG_W-1:0] trk_mrd_tid;
  input logic [LOCAL_LINE_W-1:0] trk_mrd_lline;
  input logic mem_mrd_ready;
  input logic mem_mrd_done_valid;
  input logic [HTAG_W-1:0] mem_mrd_done_tid;
  input logic mem_mrd_done_poison;
  input logic trk_mwr_valid;
  input logic [HTAG_W-1:0] trk_mwr_tid;
  input logic [LOCAL_LINE_W-1:0] trk_mwr_lline;
  input logic trk_mwr_poison;
  input logic mem_mwr_ready;
  input logic trk_rsv_valid;
  input logic [HTAG_W-1:0] trk_rsv_tid;
  input logic mem_rsv_ready;
  input logic mem_wr_done_valid;
  input logic [HTAG_W-1:0] mem_wr_done_tid;
  input logic [HTAG_W-1:0] aio_query_tid;
  input logic [LOCAL_LINE_W-1:0] trk_aio_lline;
  input logic [SYS_ADDR_W-1:0] trk_aio_addr;
  input logic [3:0] trk_aio_opc;
  input logic [REQ_AOP_W-1:0] trk_aio_aop;
  input logic trk_aio_asize;
  input logic aio_done_valid;
  input logic [HTAG_W-1:0] aio_done_tid;
  input logic trk_rsp_valid;
  input logic [PORT_W-1:0] trk_rsp_port;
  input logic [RSP_HDR_W-1:0] trk_rsp_hdr;
  input logic [NUM_PORTS-1:0] egr_rsp_ready;
  input logic [NUM_PORTS-1:0] egr_rsp_ready_both;
  input logic trk_pull_valid;
  input logic [PORT_W-1:0] trk_pull_port;
  input logic [RSP_HDR_W-1:0] trk_pull_hdr;
  input logic rcfg_snap;
  input logic trk_snap_empty;
  input logic trk_err_valid;
  input logic [3:0] trk_err_code;
  input logic [LINE_ADDR_W-1:0] trk_err_addr;

  // entry table inside the tracker
  input logic [TRK_N-1:0] ent_valid;
  input logic [TRK_N-1:0] ent_linked;
  input logic [TRK_N-1:0] ent_chained;
  input logic [TRK_N-1:0] ent_done;
  input logic [TRK_N*LOCAL_LINE_W-1:0] ent_lline;
  input logic [TRK_N-1:0] ent_mrd_ready;
  input logic [TRK_N-1:0] req_vec;
  input logic [TRK_N-1:0] ev_vec;
  input logic [TRK_N-1:0] retire_vec;
  input logic [TRK_N-1:0] handoff_take;
  input logic [TRK_N-1:0] snap_q;
  input logic [TRK_N*HTAG_W-1:0] ent_prev;
  input logic req_head;
  input logic [HTAG_W-1:0] req_prev;
  input logic ev_head;
  input logic [HTAG_W-1:0] ev_prev;
  input logic [2:0] rel_valid_q;
  input logic [3*HTAG_W-1:0] rel_tid_q;
  input logic handoff_valid_q;
  input logic [HTAG_W-1:0] handoff_tid_q;
  input logic [TRK_N-1:0] splice_take;
  input logic splice_valid_q;
  input logic [HTAG_W-1:0] splice_tid_q;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int TID_W = $clog2(TRK_N);

  wire [3:0] s1_opc = ing_req_flit_s1[REQ_OPC_LSB+:REQ_OPC_W];
  wire pf_lookup_take = trk_pf_valid && pf_trk_ready;
  wire pf_update_take = trk_pf_upd_valid && pf_trk_upd_ready;
  wire prb_take = trk_prb_valid && prb_trk_ready;
  wire mrd_take = trk_mrd_valid && mem_mrd_ready;
  wire ev_take = bie_ev_valid && trk_ev_ready;

  // entries that hold their line
  logic [TRK_N-1:0] active_q;
  wire [TRK_N-1:0] active = ent_valid & ent_linked & ~ent_chained;
  wire [TRK_N-1:0] started = active & ~active_q;

  // work outstanding per entry, rebuilt from the ports
  logic [TRK_N-1:0] read_open;
  logic [TRK_N-1:0] lookup_open;
  logic [TRK_N-1:0] update_open;
  logic [TRK_N-1:0] evict_open;
  logic [TRK_N-1:0] noprobe_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open <= '0;
      lookup_open <= '0;
      update_open <= '0;
      evict_open <= '0;
      noprobe_open <= '0;
      active_q <= '0;
    end else begin
      if (mrd_take) read_open[trk_mrd_tid[TID_W-1:0]] <= 1'b1;
      if (mem_mrd_done_valid) read_open[mem_mrd_done_tid[TID_W-1:0]] <= 1'b0;
      if (pf_lookup_take) lookup_open[trk_pf_tid[TID_W-1:0]] <= 1'b1;
      if (pf_rsp_valid_p3) lookup_open[pf_rsp_tid_p3[TID_W-1:0]] <= 1'b0;
      if (pf_update_take) update_open[trk_pf_upd_tid[TID_W-1:0]] <= 1'b1;
      if (pf_upd_done_valid) update_open[pf_upd_done_tid[TID_W-1:0]] <= 1'b0;
      if (ev_take) evict_open[trk_ev_tid[TID_W-1:0]] <= 1'b1;
      if (trk_ev_retire_valid) evict_open[trk_ev_retire_tid[TID_W-1:0]] <= 1'b0;
      if (ev_take) noprobe_open[trk_ev_tid[TID_W-1:0]] <= bie_ev_noprobe;
      active_q <= active;
    end
  end

  logic line_shared;

  always_comb begin
    line_shared = 1'b0;
    for (int i = 0; i < TRK_N; i++) begin
      if (started[i]) begin
        for (int j = 0; j < TRK_N; j++) begin
          if ((j != i) && active[j] &&
              (ent_lline[j*LOCAL_LINE_W+:LOCAL_LINE_W] == ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W])) begin
            line_shared = 1'b1;
          end
        end
      end
    end
  end

  a_line_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !line_shared)
  else $error("two transactions active on one line");

  // entries that will write their way, from the lookup that found it until the write is taken
  logic [TRK_N-1:0] update_owed;

  for (genvar g = 0; g < TRK_N; g++) begin : g_update_owed
    wire [4:0] state = vhn_tracker.g_ent[g].u_ent.st_q;
    wire way_held = vhn_tracker.g_ent[g].u_ent.pfon_q && vhn_tracker.g_ent[g].u_ent.has_way_q;
    assign update_owed[g] = way_held && (state != S_IDLE) && (state != S_FIN) && (state != S_DONE);
  end

  // a lookup sees every update of its line by an earlier transaction
  logic update_behind;

  always_comb begin
    update_behind = 1'b0;
    for (int j = 0; j < TRK_N; j++) begin
      if ((j != int'(trk_pf_tid)) && ent_valid[j] && (update_owed[j] || update_open[j]) &&
          (ent_lline[j*LOCAL_LINE_W+:LOCAL_LINE_W] == trk_pf_lline)) begin
        update_behind = 1'b1;
      end
    end
  end

  a_lookup_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) pf_lookup_take |-> !update_behind)
  else $error("lookup of a line whose earlier update has not passed P1");

  a_handoff_after_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    (handoff_take & (update_owed | update_open | ~ent_linked)) == '0)
  else $error("line handed on before its update passed P1");

  // the memory read leaves before the answer, the hand-off and the retirement
  a_read_before_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rsp_valid && (trk_rsp_hdr[RSP_OPC_LSB+:RSP_OPC_W] != RSP_PULL) |->
        !ent_mrd_ready[trk_rsp_hdr[RSP_HTAG_LSB+:TID_W]])
  else $error("answer sent while the memory read waits to be issued");

  a_read_before_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((retire_vec | handoff_take) & ent_mrd_ready) == '0)
  else $error("line released while the memory read waits to be issued");

  // an eviction of a line without a system address sends no probe
  a_noprobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    prb_take |-> !noprobe_open[trk_prb_tid[TID_W-1:0]])
  else $error("probe from an eviction that has no system address");

  // reservations and allocation
  a_pick_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ing_req_valid_s1 |-> ((s1_opc == REQ_WRITEBACK) ? $past(
      trk_wb_ok
  ) : $past(
      trk_gen_ok
  )))
  else $error("request picked without pool room");

  a_decode_stages :
  assert property (@(posedge clk) disable iff (!rst_n) amap_req_valid_s3 == $past(
      ing_req_valid_s1, 2
  ))
  else $error("decode stages are not two cycles");

  a_alloc_every :
  assert property (@(posedge clk) disable iff (!rst_n) trk_alloc_valid == $past(amap_req_valid_s3))
  else $error("decoded request not allocated in the next cycle");

  a_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_alloc_valid |-> !ent_valid[trk_alloc_tid[TID_W-1:0]] && (int'(trk_alloc_tid) < EV_LO) &&
        (req_vec == (TRK_N'(1) << trk_alloc_tid)))
  else $error("allocation into a busy entry or outside the request pools");

  a_alloc_vec :
  assert property (@(posedge clk) disable iff (!rst_n) (req_vec & ev_vec) == '0 && $onehot0(ev_vec))
  else $error("two allocations into one entry");

  a_pool :
  assert property (@(posedge clk) disable iff (!rst_n) trk_alloc_valid && ($past(
      amap_req_flit_s3[REQ_OPC_LSB+:REQ_OPC_W]
  ) != REQ_WRITEBACK) |-> (int'(trk_alloc_tid) < EV_LO - TRK_WB_N))
  else $error("request other than a write-back in the write-back pool");

  a_ev_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_take |-> (int'(trk_ev_tid) >= EV_LO) && (int'(trk_ev_tid) < TRK_N) &&
        !ent_valid[trk_ev_tid[TID_W-1:0]] && !evict_open[trk_ev_tid[TID_W-1:0]])
  else $error("eviction accepted into a busy entry");

  a_ev_ok :
  assert property (@(posedge clk) disable iff (!rst_n) trk_ev_ok |-> trk_ev_ready)
  else $error("eviction room announced without a free entry");

  a_ev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bie_ev_valid && !trk_ev_ready |=> bie_ev_valid && $stable(
      {bie_ev_lline, bie_ev_sline, bie_ev_way}
  ))
  else $error("eviction request dropped or changed while waiting");

  a_ev_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ev_retire_valid |-> evict_open[trk_ev_retire_tid[TID_W-1:0]])
  else $error("eviction released twice or never accepted");

  // valid held until ready, payload stable
  a_pf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_pf_valid && !pf_trk_ready |=> trk_pf_valid && $stable(
      {trk_pf_op, trk_pf_tid, trk_pf_lline}
  ))
  else $error("probe-filter lookup dropped or changed while waiting");

  a_pf_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_pf_valid |-> (trk_pf_op == PFOP_LOOKUP) || (trk_pf_op == PFOP_LOOKUP_ALLOC))
  else $error("lookup port carries another operation");

  a_upd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_pf_upd_valid && !pf_trk_upd_ready |=> trk_pf_upd_valid && $stable(
      {
        trk_pf_upd_tid,
        trk_pf_upd_lline,
        trk_pf_upd_way,
        trk_pf_upd_state,
        trk_pf_upd_owner,
        trk_pf_upd_sharers
      }
  ))
  else $error("probe-filter update dropped or changed while waiting");

  a_prb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_prb_valid && !prb_trk_ready |=> trk_prb_valid && $stable(
      {trk_prb_tid, trk_prb_opc, trk_prb_sline, trk_prb_targets}
  ))
  else $error("probe job dropped or changed while waiting");

  a_mrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mrd_valid && !mem_mrd_ready |=> trk_mrd_valid && $stable(
      {trk_mrd_tid, trk_mrd_lline}
  ))
  else $error("memory read dropped or changed while waiting");

  a_mwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_mwr_valid && !mem_mwr_ready |=> trk_mwr_valid && $stable(
      {trk_mwr_tid, trk_mwr_lline, trk_mwr_poison}
  ))
  else $error("memory write dropped or changed while waiting");

  a_rsv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rsv_valid && !mem_rsv_ready |=> trk_rsv_valid && $stable(
      trk_rsv_tid
  ))
  else $error("write-buffer reservation dropped or changed while waiting");

  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rsp_valid |-> egr_rsp_ready[trk_rsp_port] &&
        ent_valid[trk_rsp_hdr[RSP_HTAG_LSB+:TID_W]])
  else $error("response to a full port or from an idle entry");

  // the pull lane carries pulls alone, and two responses go to one port only when it has room
  a_pull_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_pull_valid |-> egr_rsp_ready[trk_pull_port] && ent_valid[trk_pull_hdr[RSP_HTAG_LSB+:TID_W]] &&
        (trk_pull_hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_PULL))
  else $error("pull to a full port, from an idle entry or with another opcode");

  a_rsp_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rsp_valid && trk_pull_valid && (trk_rsp_port == trk_pull_port) |-> egr_rsp_ready_both[trk_pull_port])
  else $error("two responses to a port with room for one");

  // a lane is not held back while one of its responses waits for a port with room for it and
  // the other lane has nothing waiting for that port, nor while the port has room for two
  wire [TRK_N-1:0] rsp_waiting = vhn_tracker.ent_rsp_ready;
  wire [TRK_N*RSP_OPC_W-1:0] rsp_waiting_opc = vhn_tracker.ent_rsp_opc;
  wire [TRK_N*PORT_W-1:0] rsp_waiting_port = vhn_tracker.ent_port;
  logic [NUM_PORTS-1:0] cmp_waiting;
  logic [NUM_PORTS-1:0] pull_waiting;

  always_comb begin
    cmp_waiting  = '0;
    pull_waiting = '0;
    for (int i = 0; i < TRK_N; i++) begin
      if (rsp_waiting[i]) begin
        if (rsp_waiting_opc[i*RSP_OPC_W+:RSP_OPC_W] == RSP_PULL) begin
          pull_waiting[rsp_waiting_port[i*PORT_W+:PORT_W]] = 1'b1;
        end else begin
          cmp_waiting[rsp_waiting_port[i*PORT_W+:PORT_W]] = 1'b1;
        end
      end
    end
  end

  a_rsp_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmp_waiting & (egr_rsp_ready_both | (egr_rsp_ready & ~pull_waiting))) != '0 |-> trk_rsp_valid)
  else $error("completion lane idle while a port has room for its response");

  a_pull_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pull_waiting & (egr_rsp_ready_both | (egr_rsp_ready & ~cmp_waiting))) != '0 |-> trk_pull_valid)
  else $error("pull lane idle while a port has room for its pull");

  a_rsp_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rsp_valid |-> trk_rsp_hdr[RSP_OPC_LSB+:RSP_OPC_W] != RSP_PULL)
  else $error("pull on the completion lane");

  a_rsp_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_rsp_valid |-> trk_rsp_hdr[RSP_DATA_BIT] == (trk_rsp_hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_DATA))
  else $error("data bit disagrees with the response opcode");

  // one read per tracker index on AXI, one lookup and one update per entry at a time
  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    mrd_take |-> !read_open[trk_mrd_tid[TID_W-1:0]] && ent_valid[trk_mrd_tid[TID_W-1:0]])
  else $error("second memory read with an index already on AXI");

  a_read_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem_mrd_done_valid |-> read_open[mem_mrd_done_tid[TID_W-1:0]])
  else $error("read completion with no read outstanding");

  a_lookup_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_lookup_take |-> !lookup_open[trk_pf_tid[TID_W-1:0]] && !update_open[trk_pf_tid[TID_W-1:0]])
  else $error("probe-filter lookup while the entry has an operation outstanding");

  a_update_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    pf_update_take |-> !lookup_open[trk_pf_upd_tid[TID_W-1:0]] &&
        !update_open[trk_pf_upd_tid[TID_W-1:0]] &&
        !(pf_lookup_take && (trk_pf_tid == trk_pf_upd_tid)))
  else $error("probe-filter update while the entry has an operation outstanding");

  // an entry retires only after its read has returned and its update has passed P1
  a_retire_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    (retire_vec & (read_open | lookup_open | update_open | ~ent_done)) == '0)
  else $error("entry retired with work outstanding");

  // the waiter is released only once its eviction entry is free
  logic [TRK_N-1:0] retired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else begin
      retired_q <= retire_vec;
    end
  end

  a_retire_evict :
  assert property (@(posedge clk) disable iff (!rst_n)
    (retired_q[TRK_N-1:EV_LO] != '0) |-> trk_ev_retire_valid)
  else $error("eviction retirement not reported");

  a_retire_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_ev_retire_valid |-> retired_q[trk_ev_retire_tid[TID_W-1:0]] &&
        !ent_valid[trk_ev_retire_tid[TID_W-1:0]])
  else $error("eviction reported retired while it holds its entry");

  // eviction pool held by accepted and unreported evictions only
  logic [TID_W:0] ev_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_count_q <= '0;
    end else begin
      ev_count_q <= ev_count_q + (TID_W + 1)'(ev_take) - (TID_W + 1)'(trk_ev_retire_valid);
    end
  end

  a_ev_pool_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ev_count_q) == $countones(
      ent_valid[TRK_N-1:EV_LO]
  ) + int'(ev_vec[TRK_N-1:EV_LO] != '0) + int'(trk_ev_retire_valid))
  else $error("eviction pool count differs from the evictions not yet retired");

  // sweep evictions: borrowed only from the top of the general pool, within the limit, and never
  // given to a request while held
  localparam int SW_LO = EV_LO - TRK_WB_N - TRK_SWEEP_N;
  wire [TRK_N-1:0] sw_range = ((TRK_N'(1) << TRK_SWEEP_N) - 1) << SW_LO;

  a_sweep_range :
  assert property (@(posedge clk) disable iff (!rst_n) (sw_vec & ~sw_range) == '0 &&
      (ev_vec[EV_LO-1:0] & ~sw_range[EV_LO-1:0]) == '0)
  else $error("sweep eviction outside the borrowed range");

  a_sweep_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(sw_vec) <= TRK_SWEEP_N &&
      (!trk_sw_busy || sw_vec != '0))
  else $error("sweep holds more general entries than its limit");

  // the held entries are counted by the borrow count, and every entry that runs a sweep eviction
  // is held
  logic [TRK_N-1:0] sweep_ev;

  for (genvar g = 0; g < TRK_N; g++) begin : g_sweep_ev
    if (g >= SW_LO && g < SW_LO + TRK_SWEEP_N) begin : g_range
      assign sweep_ev[g] = ent_valid[g] && vhn_tracker.g_ent[g].u_ent.ev_mode_q;
    end else begin : g_other
      assign sweep_ev[g] = 1'b0;
    end
  end

  a_sweep_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      sw_vec
  ) == int'(vhn_tracker.u_alloc.borrowed_count_q))
  else $error("borrow count differs from the entries the sweep holds");

  a_sweep_ev_held :
  assert property (@(posedge clk) disable iff (!rst_n) (sweep_ev & ~sw_vec) == '0)
  else $error("sweep eviction in an entry the sweep does not hold");

  a_sweep_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_vec[EV_LO-1:0] != '0 |-> (ev_vec & ~sw_vec) == '0 && (ev_vec & ent_valid) == '0)
  else $error("sweep eviction allocated into an entry it has not borrowed");

  a_sweep_held :
  assert property (@(posedge clk) disable iff (!rst_n) (req_vec & sw_vec) == '0)
  else $error("request allocated into an entry the sweep holds");

  a_sweep_not_both :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_take && trk_sw_ready))
  else $error("sweep eviction offered the allocation fields in a cycle the pool takes them");

  // a new borrow, seen a cycle later in the held set, made while the ingress was refused room owes
  // the ingress the next room, so the sweep borrows again before trk_gen_ok only from spare room
  logic gen_ok_q;
  logic [TRK_N-1:0] held_q;
  logic ingress_owed_q;
  wire new_borrow = (sw_vec & ~held_q) != '0;
  wire ingress_owed = (ingress_owed_q || new_borrow) && !gen_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_ok_q <= 1'b0;
      held_q <= '0;
      ingress_owed_q <= 1'b0;
    end else begin
      gen_ok_q <= trk_gen_ok;
      held_q <= sw_vec;
      ingress_owed_q <= ingress_owed;
    end
  end

  a_sweep_share :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_owed_q && new_borrow |-> gen_ok_q)
  else $error("sweep borrowed twice while the ingress was refused room");

  c_sweep_share :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_owed_q && gen_ok_q && !ingress_owed);

  // a sweep eviction that has waited SWEEP_WAIT cycles below the borrow limit goes ahead of the
  // ingress unless the ingress is owed, so once an entry of its range that it does not hold is
  // released after that, it gets an entry in every cycle that the eviction pool leaves free
  localparam int SWEEP_WAIT = 8;

  function automatic logic range_free(input logic valid, input logic [HTAG_W-1:0] tid);
    range_free = valid && int'(tid) >= SW_LO && int'(tid) < SW_LO + TRK_SWEEP_N &&
        !sw_vec[tid[TID_W-1:0]];
  endfunction

  wire sweep_waits = bie_sw_valid && !trk_sw_ready && $countones(sw_vec) < TRK_SWEEP_N;
  wire range_released = range_free(
      rel_valid_q[0], rel_tid_q[0+:HTAG_W]
  ) || range_free(
      rel_valid_q[1], rel_tid_q[HTAG_W+:HTAG_W]
  );
  int sweep_wait_q;
  logic sweep_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_wait_q <= 0;
      sweep_owed_q <= 1'b0;
    end else if (!sweep_waits) begin
      sweep_wait_q <= 0;
      sweep_owed_q <= 1'b0;
    end else begin
      sweep_wait_q <= sweep_wait_q + 1;
      sweep_owed_q <= sweep_owed_q || (range_released && sweep_wait_q >= SWEEP_WAIT - 1 &&
          !ingress_owed);
    end
  end

  a_sweep_borrow_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_owed_q && bie_sw_valid && !ev_take |-> trk_sw_ready)
  else
    $error("sweep eviction waited %0d cycles and passed a freed entry of its range", sweep_wait_q);

  c_sweep_borrow_owed :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_owed_q && bie_sw_valid && trk_sw_ready);

  // a chained entry waits for an entry that still holds the line, or whose release is announced now
  function automatic logic announced(input logic [HTAG_W-1:0] tid);
    announced = (rel_valid_q[0] && (rel_tid_q[0+:HTAG_W] == tid)) ||
        (rel_valid_q[1] && (rel_tid_q[HTAG_W+:HTAG_W] == tid)) ||
        (rel_valid_q[2] && (rel_tid_q[2*HTAG_W+:HTAG_W] == tid)) ||
        (handoff_valid_q && (handoff_tid_q == tid)) || (splice_valid_q && (splice_tid_q == tid));
  endfunction

  logic [TRK_N-1:0] pred_lost;

  always_comb begin
    for (int i = 0; i < TRK_N; i++) begin
      automatic logic [TID_W-1:0] p = ent_prev[i*HTAG_W+:TID_W];
      pred_lost[i] = ent_chained[i] && !announced(ent_prev[i*HTAG_W+:HTAG_W]) &&
          !(ent_valid[p] && ent_linked[p] && (ent_lline[int'(p)*LOCAL_LINE_W+:LOCAL_LINE_W] ==
                                              ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W]));
    end
  end

  a_pred_holds_line :
  assert property (@(posedge clk) disable iff (!rst_n) pred_lost == '0)
  else $error("chained entry waits for an entry that no longer holds its line");

  // entries that have handed their line on or left their chain, until they retire
  logic [TRK_N-1:0] handed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_q <= '0;
    end else begin
      handed_q <= (handed_q | handoff_take | splice_take) & ~retire_vec;
    end
  end

  a_pred_not_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_vec != '0) && !req_head |-> !handed_q[req_prev[TID_W-1:0]])
  else $error("request chained behind an entry that has already handed its line on");

  a_ev_pred_not_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ev_vec != '0) && !ev_head |-> !handed_q[ev_prev[TID_W-1:0]])
  else $error("eviction chained behind an entry that has already handed its line on");

  a_splice_chained :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      splice_take
  ) && ((splice_take & ~ent_chained) == '0))
  else $error("eviction left a chain it was not waiting in");

  // allocation order; an eviction allocated beside a request had its handshake first
  logic [TRK_N-1:0] older_q[TRK_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TRK_N; i++) older_q[i] <= '0;
    end else begin
      for (int i = 0; i < TRK_N; i++) begin
        if (req_vec[i] || ev_vec[i]) older_q[i] <= ent_valid | (req_vec[i] ? ev_vec : '0);
        else older_q[i] <= older_q[i] & ~(req_vec | ev_vec);
      end
    end
  end

  // The chain of a line runs from its head to its tail in allocation order. Each chained entry
  // waits for the youngest older entry of its line, no two wait for the same one, and the tail is
  // the youngest entry of its line.
  wire [TRK_N-1:0] on_line = ent_valid & ent_linked;
  wire [TRK_N-1:0] tail = vhn_tracker.u_alloc.tail_q;
  logic [TRK_N-1:0] link_bad;
  logic [TRK_N-1:0] link_shared;
  logic [TRK_N-1:0] link_skips;
  logic [TRK_N-1:0] tail_missing;
  logic [TRK_N-1:0] tail_older;

  always_comb begin
    for (int i = 0; i < TRK_N; i++) begin
      automatic logic [HTAG_W-1:0] p = ent_prev[i*HTAG_W+:HTAG_W];
      automatic logic [LOCAL_LINE_W-1:0] own = ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W];
      automatic logic pred_on = int'(p) < TRK_N && on_line[p[TID_W-1:0]];
      automatic logic has_tail = 1'b0;
      link_bad[i] = ent_chained[i] && (!ent_linked[i] || int'(p) == i || (!announced(p) &&
          !(pred_on && ent_lline[int'(p)*LOCAL_LINE_W+:LOCAL_LINE_W] == own &&
            older_q[i][p[TID_W-1:0]])));
      link_shared[i] = 1'b0;
      link_skips[i] = 1'b0;
      tail_older[i] = 1'b0;
      for (int j = 0; j < TRK_N; j++) begin
        automatic logic same = ent_lline[j*LOCAL_LINE_W+:LOCAL_LINE_W] == own;
        if (j != i) begin
          if (ent_chained[i] && ent_chained[j] && ent_prev[j*HTAG_W+:HTAG_W] == p) begin
            link_shared[i] = 1'b1;
          end
          if (ent_chained[i] && pred_on && on_line[j] && same && older_q[i][j] && j != int'(p) &&
              !older_q[p[TID_W-1:0]][j]) begin
            link_skips[i] = 1'b1;
          end
          if (on_line[i] && tail[i] && on_line[j] && same && older_q[j][i]) tail_older[i] = 1'b1;
        end
        if (on_line[j] && tail[j] && same) has_tail = 1'b1;
      end
      tail_missing[i] = on_line[i] && !has_tail;
    end
  end

  a_chain_link :
  assert property (@(posedge clk) disable iff (!rst_n) link_bad == '0)
  else $error("chained entry waits for no older entry of its line");
  a_chain_unique :
  assert property (@(posedge clk) disable iff (!rst_n) link_shared == '0)
  else $error("two chained entries wait for the same entry");
  a_chain_order :
  assert property (@(posedge clk) disable iff (!rst_n) link_skips == '0)
  else $error("chained entry waits past an older entry of its line");
  a_line_tail :
  assert property (@(posedge clk) disable iff (!rst_n) tail_missing == '0 && tail_older == '0)
  else $error("line in use without its youngest entry as tail");

  a_merge_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_merge_vec & ~ent_valid) == '0)
  else $error("merge routing for an idle entry");

  a_snap_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (snap_q & ~ent_valid) == '0)
  else $error("snapshot holds an idle entry");

  a_snap_empty :
  assert property (@(posedge clk) disable iff (!rst_n) trk_snap_empty == (snap_q == '0))
  else $error("snapshot empty flag disagrees with the snapshot");

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_err_valid |-> (trk_err_code == ERR_DECODE) || (trk_err_code == ERR_UNEXPECTED))
  else $error("tracker error with an unknown code");

  // probe jobs in every probe mode
  wire probe_taken = trk_prb_valid && prb_trk_ready;

  c_probe_broadcast :
  cover property (@(posedge clk) disable iff (!rst_n) probe_taken && rcfg_mode == MODE_BROADCAST);
  c_probe_warmup :
  cover property (@(posedge clk) disable iff (!rst_n) probe_taken && rcfg_mode == MODE_WARMUP);
  c_probe_directed :
  cover property (@(posedge clk) disable iff (!rst_n) probe_taken && rcfg_mode == MODE_DIRECTED);

  // entries holding an eviction, and transactions that have received dirty probe data
  logic [TRK_N-1:0] evicting;
  logic [TRK_N-1:0] dirty_seen;
  logic [NUM_PORTS-1:0] wb_crossed;
  logic [NUM_PORTS-1:0] dirty_answer;
  logic [TRK_N-1:0] dirty_now;
  always_comb begin
    dirty_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic logic [RSP_HDR_W-1:0] hdr = ing_rsp_hdr[p*RSP_HDR_W+:RSP_HDR_W];
      automatic logic [HTAG_W-1:0] htag = hdr[RSP_HTAG_LSB+:HTAG_W];
      dirty_answer[p] = ing_rsp_valid[p] && hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_PRB_ACK_DATA;
      wb_crossed[p] = dirty_answer[p] && hdr[RSP_STATE_LSB+:RSP_STATE_W] == CST_I &&
          evicting[htag[TID_W-1:0]];
      if (dirty_answer[p]) dirty_now[htag[TID_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evicting   <= '0;
      dirty_seen <= '0;
    end else begin
      evicting   <= (evicting | ev_vec) & ~req_vec;
      dirty_seen <= (dirty_seen | dirty_now) & ~req_vec & ~ev_vec;
    end
  end

  // a back-invalidation probe crosses the owner's write-back of the same line: the owner answers
  // it from the pending write-back (state I with data)
  c_bie_crosses_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) wb_crossed != '0);

  // a speculative memory read returns after the owner's dirty data
  c_spec_read_after_dirty :
  cover property (@(posedge clk) disable iff (!rst_n)
    mem_mrd_done_valid && dirty_seen[mem_mrd_done_tid[TID_W-1:0]]);

  // A shared or non-coherent read whose probes left a socket holding the line in E, M or O without
  // dirty data writes nothing, poisoned or not, also when its requester or a target is lost.
  logic [TRK_N-1:0] read_class;
  logic [TRK_N-1:0] read_kept;

  for (genvar g = 0; g < TRK_N; g++) begin : g_read_class
    assign read_class[g] = !vhn_tracker.g_ent[g].u_ent.ev &&
        (vhn_tracker.g_ent[g].u_ent.opc == REQ_RD_SHARED || vhn_tracker.g_ent[g].u_ent.opc == REQ_NC_READ);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kept <= '0;
    end else begin
      read_kept <= read_kept & ent_valid;
      if (prb_done_valid && prb_done_owner_valid && !prb_done_dirty && read_class[prb_done_tid[TID_W-1:0]])
        read_kept[prb_done_tid[TID_W-1:0]] <= 1'b1;
    end
  end

  a_kept_read_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mwr_valid |-> !read_kept[trk_mwr_tid[TID_W-1:0]])
  else $error("read whose probe left a socket holding the line writes it to memory");

endmodule

bind vhn_tracker vhn_tracker_chk #(
    .TRK_N(TRK_N),
    .TRK_WB_N(TRK_WB_N),
    .TRK_EV_N(TRK_EV_N),
    .TRK_SWEEP_N(TRK_SWEEP_N)
) u_chk (.*);
