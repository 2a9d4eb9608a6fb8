module vhn_trk_entry #(
    parameter integer IS_EV = 0
) (
    clk,
    rst_n,
    rcfg_mode,
    rcfg_bcast_en,
    alloc,
    alloc_head,
    alloc_prev,
    alloc_port,
    alloc_socket,
    alloc_flit,
    alloc_lline,
    alloc_epoch,
    alloc_err,
    alloc_noprobe,
    ev_lline,
    ev_sline,
    ev_way,
    ev_gone,
    splice_take,
    splice_valid,
    splice_tid,
    splice_prev,
    rel_valid,
    rel_tid,
    handoff_valid,
    handoff_tid,
    handoff_take,
    mrd_take,
    mrd_done,
    mrd_poison,
    pf_take,
    pf_held,
    upd_take,
    r_hit,
    r_replay,
    r_has_way,
    r_way,
    r_evict,
    r_ev_miss,
    r_upg_data,
    r_listed,
    r_lst_state,
    r_lst_owner,
    r_targets,
    r_grant,
    r_mwr_due,
    r_upd_state,
    r_upd_owner,
    r_upd_sharers,
    prb_take,
    q_hit,
    q_dirty,
    q_mwr_due,
    q_grant,
    q_upd_state,
    q_upd_owner,
    q_upd_sharers,
    upd_done,
    rsp_take,
    rsv_take,
    mwr_take,
    wr_done,
    ack_in,
    wr_in,
    wr_cancel,
    wr_poison,
    prb_poison,
    aio_done,
    ev_release,
    retire,
    ord_hold,
    resp_wait,
    valid,
    linked,
    lline,
    addr,
    opc,
    port,
    socket,
    rtag,
    aop,
    asize,
    posted,
    relaxed,
    stream,
    epoch,
    bcast,
    listed,
    lst_state,
    lst_owner,
    targets,
    upg_data,
    way,
    upd_state,
    upd_owner,
    upd_sharers,
    mrd_ready,
    pf_ready,
    pf_update,
    prb_ready,
    rsp_ready,
    rsp_opc,
    rsp_state,
    rsp_status,
    rsp_data,
    rsv_ready,
    mwr_ready,
    mwr_poison,
    merge,
    ack_open,
    pull_open,
    cancel_ok,
    chained,
    splice,
    prev,
    handoff,
    done,
    lost,
    q_poison,
    cancel_take,
    data_poison,
    cancel_req,
    alloc_ev,
    look_uerr
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  `include "vhn_trk_state.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [1:0] rcfg_mode;
  input wire [NUM_SOCKETS-1:0] rcfg_bcast_en;

  // allocation
  input wire alloc;
  input wire alloc_head;
  input wire [HTAG_W-1:0] alloc_prev;
  input wire [PORT_W-1:0] alloc_port;
  input wire [SOCKET_W-1:0] alloc_socket;
  input wire [REQ_W-1:0] alloc_flit;
  input wire [LOCAL_LINE_W-1:0] alloc_lline;
  input wire alloc_epoch;
  input wire alloc_err;
  input wire alloc_noprobe;
  input wire [LOCAL_LINE_W-1:0] ev_lline;
  input wire [LINE_ADDR_W-1:0] ev_sline;
  input wire [PF_WAY_W-1:0] ev_way;

  // the victim's way was written invalid by a transaction ahead in the chain
  input wire ev_gone;

  // an eviction whose victim has gone leaves its chain, and its successor takes its predecessor
  input wire splice_take;
  input wire splice_valid;
  input wire [HTAG_W-1:0] splice_tid;
  input wire [HTAG_W-1:0] splice_prev;

  // retirements and line hand-offs of the previous cycle, which release chained lines
  input wire [2:0] rel_valid;
  input wire [3*HTAG_W-1:0] rel_tid;
  input wire handoff_valid;
  input wire [HTAG_W-1:0] handoff_tid;
  input wire handoff_take;

  // work taken by the schedulers, and completions
  input wire mrd_take;
  input wire mrd_done;
  input wire mrd_poison;
  input wire pf_take;
  input wire pf_held;
  input wire upd_take;
  input wire r_hit;
  input wire r_replay;
  input wire r_has_way;
  input wire [PF_WAY_W-1:0] r_way;
  input wire r_evict;
  input wire r_ev_miss;
  input wire r_upg_data;
  input wire [NUM_SOCKETS-1:0] r_listed;
  input wire [PFE_STATE_W-1:0] r_lst_state;
  input wire [PFE_OWNER_W-1:0] r_lst_owner;
  input wire [NUM_SOCKETS-1:0] r_targets;
  input wire [2:0] r_grant;
  input wire r_mwr_due;
  input wire [PFE_STATE_W-1:0] r_upd_state;
  input wire [PFE_OWNER_W-1:0] r_upd_owner;
  input wire [PFE_SHARERS_W-1:0] r_upd_sharers;
  input wire prb_take;
  input wire q_hit;
  input wire q_dirty;
  input wire q_mwr_due;
  input wire [2:0] q_grant;
  input wire [PFE_STATE_W-1:0] q_upd_state;
  input wire [PFE_OWNER_W-1:0] q_upd_owner;
  input wire [PFE_SHARERS_W-1:0] q_upd_sharers;
  input wire upd_done;
  input wire rsp_take;
  input wire rsv_take;
  input wire mwr_take;
  input wire wr_done;
  input wire ack_in;
  input wire wr_in;
  input wire wr_cancel;
  input wire wr_poison;
  input wire prb_poison;
  input wire aio_done;
  input wire ev_release;
  input wire retire;

  // posted-write order and write responses
  input wire ord_hold;
  input wire resp_wait;

  // entry fields
  output wire valid;
  output reg linked;
  output wire [LOCAL_LINE_W-1:0] lline;
  output wire [SYS_ADDR_W-1:0] addr;
  output wire [REQ_OPC_W-1:0] opc;
  output wire [PORT_W-1:0] port;
  output wire [SOCKET_W-1:0] socket;
  output wire [RTAG_W-1:0] rtag;
  output wire [REQ_AOP_W-1:0] aop;
  output wire asize;
  output wire posted;
  output wire relaxed;
  output wire [STREAM_W-1:0] stream;
  output wire epoch;
  output reg bcast;
  output wire [NUM_SOCKETS-1:0] listed;
  output wire [PFE_STATE_W-1:0] lst_state;
  output wire [PFE_OWNER_W-1:0] lst_owner;
  output wire [NUM_SOCKETS-1:0] targets;
  output reg upg_data;
  output wire [PF_WAY_W-1:0] way;
  output wire [PFE_STATE_W-1:0] upd_state;
  output wire [PFE_OWNER_W-1:0] upd_owner;
  output wire [PFE_SHARERS_W-1:0] upd_sharers;

  // scheduler requests
  output wire mrd_ready;
  output wire pf_ready;
  output wire pf_update;
  output wire prb_ready;
  output wire rsp_ready;
  output reg [RSP_OPC_W-1:0] rsp_opc;
  output reg [RSP_STATE_W-1:0] rsp_state;
  output reg [RSP_STATUS_W-1:0] rsp_status;
  output reg rsp_data;
  output wire rsv_ready;
  output wire mwr_ready;
  output wire mwr_poison;
  output wire merge;
  output wire ack_open;
  output wire pull_open;
  output wire cancel_ok;
  output wire chained;
  output wire splice;
  output wire [HTAG_W-1:0] prev;
  output wire handoff;
  output wire done;

  // loss of the requester's socket, poison of a lost owner's line, merges cancelled for a loss
  input wire lost;
  input wire q_poison;
  input wire cancel_take;
  output wire data_poison;
  output wire cancel_req;
  // a general entry that a sweep borrows is allocated as an eviction
  input wire alloc_ev;
  // the lookup read an uncorrectable error and probed by broadcast
  input wire look_uerr;

  // an entry of IS_EV 2 is an eviction only while a sweep has borrowed it
  reg ev_mode_q;
  wire alloc_as_ev = (IS_EV == 1) || ((IS_EV == 2) && alloc_ev);
  wire ev = (IS_EV == 1) || ((IS_EV == 2) && ev_mode_q);

  reg [4:0] st_q;
  reg [4:0] st_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_mode_q <= 1'b0;
    end else if (alloc && (st_q == S_IDLE)) begin
      ev_mode_q <= alloc_as_ev;
    end
  end

  reg err_q;
  reg pfon_q;
  reg has_way_q;
  reg evict_q;
  reg released_q;
  reg mrd_req_q;
  reg mrd_busy_q;
  reg mrd_got_q;
  reg mem_poison_q;
  reg sock_poison_q;
  reg dirty_q;
  reg mwr_due_q;
  reg merge_q;
  reg wr_seen_q;
  reg cancel_due_q;
  reg [2:0] grant_q;
  reg gone_q;
  reg handoff_q;
  reg noprobe_q;
  reg merge_poison_q;
  reg late_mwr_q;
  reg late_mwr_d;

  // next values of the flags
  reg linked_d;
  reg err_d;
  reg pfon_d;
  reg bcast_d;
  reg has_way_d;
  reg evict_d;
  reg released_d;
  reg mrd_req_d;
  reg mrd_busy_d;
  reg mrd_got_d;
  reg mem_poison_d;
  reg sock_poison_d;
  reg dirty_d;
  reg mwr_due_d;
  reg merge_d;
  reg wr_seen_d;
  reg cancel_due_d;
  reg upg_data_d;
  reg [2:0] grant_d;
  reg gone_d;
  reg take_r;

  // request classes of the stored fields
  wire full;
  wire op_rd_shared;
  wire op_rd_excl;
  wire op_upgrade;
  wire op_writeback;
  wire op_evict_clean;
  wire op_nc_read;
  wire op_full_write;
  wire op_merge;
  wire op_atomic;
  wire op_coherent;
  wire op_posted;

  wire [REQ_OPC_W-1:0] alloc_opc = alloc_flit[REQ_OPC_LSB+:REQ_OPC_W];
  wire alloc_no_line = (alloc_opc == REQ_FLUSH) || (alloc_opc == REQ_FENCE);

  // an upgrade reads memory only when its copy cannot be confirmed
  function automatic read_at_start;
    input [REQ_OPC_W-1:0] code;
    input full_line;
    input [1:0] mode;
    begin
      read_at_start = ((code == REQ_RD_SHARED) || (code == REQ_RD_EXCL) ||
          (code == REQ_NC_READ) || (code == REQ_ATOMIC) || ((code == REQ_NC_WRITE) && !full_line) ||
          ((code == REQ_UPGRADE) && (mode != MODE_DIRECTED)));
    end
  endfunction

  wire rsp_due = !ev && !op_posted;
  wire ack_due = !ev && (op_coherent || op_nc_read || op_atomic);
  wire data_rsp = err_q ? (op_coherent || op_nc_read || op_atomic) :
      (op_rd_shared || op_rd_excl || op_nc_read || op_atomic || (op_upgrade && upg_data));

  // the first step at or after a given one whose work is due
  function automatic [4:0] step_state;
    input [2:0] from;
    input mwr_f;
    input rsp_f;
    input ack_f;
    input evw_f;
    input upd_f;
    input fin_busy;
    begin
      if ((from <= STEP_MWR) && mwr_f) begin
        step_state = S_MWR;
      end else if ((from <= STEP_RSP) && rsp_f) begin
        step_state = S_RSP;
      end else if ((from <= STEP_ACK) && ack_f) begin
        step_state = S_ACK;
      end else if ((from <= STEP_EVW) && evw_f) begin
        step_state = S_EVW;
      end else if ((from <= STEP_UPD) && upd_f) begin
        step_state = S_UPD;
      end else if (fin_busy) begin
        step_state = S_FIN;
      end else begin
        step_state = S_DONE;
      end
    end
  endfunction

  // predecessor in the line's chain
  wire alloc_take = alloc && (st_q == S_IDLE);
  wire prev_spliced;
  wire pred_gone;

  vhn_trk_chain u_chain (
      .clk(clk),
      .alloc_take(alloc_take),
      .alloc_prev(alloc_prev),
      .chain_wait(st_q == S_CHAIN),
      .rel_valid(rel_valid),
      .rel_tid(rel_tid),
      .handoff_valid(handoff_valid),
      .handoff_tid(handoff_tid),
      .splice_valid(splice_valid),
      .splice_tid(splice_tid),
      .splice_prev(splice_prev),
      .prev(prev),
      .prev_spliced(prev_spliced),
      .pred_gone(pred_gone)
  );

  wire [NUM_SOCKETS-1:0] req_oh = {{(NUM_SOCKETS - 1) {1'b0}}, 1'b1} << socket;
  wire [NUM_SOCKETS-1:0] bcast_targets = (op_writeback || op_evict_clean) ? {NUM_SOCKETS{1'b0}} :
      (rcfg_bcast_en & ~(op_coherent ? req_oh : {NUM_SOCKETS{1'b0}}));
  wire lookup_ok = ev || (rcfg_mode != MODE_BROADCAST) || pf_held;

  // probed by broadcast, by the mode or after an uncorrectable lookup
  wire look_bcast = bcast || (pfon_q && look_uerr);

  // a write-back whose data may still be held by its socket
  wire wb_owned = op_writeback &&
      (look_bcast || (((lst_state == PFS_EM) || (lst_state == PFS_O)) && (lst_owner == socket)));

  // reads whose probes may leave another socket holding the line, as owner in E, M or O
  wire op_read_kept = op_rd_shared || op_nc_read;

  // an upgrade that read memory, whose requester is lost while its acknowledgment is owed
  wire upg_late_loss = lost && !ack_in && look_bcast && op_upgrade && upg_data && !mwr_due_q &&
      !late_mwr_q;

  // A line granted M from dirty or poisoned probe data is in no other place than the response. When
  // the requester is lost before its acknowledgment, egress may have dropped that response, so the
  // line is written back. A copy that did arrive went with the socket and is not read again.
  wire held_late_loss = lost && !ack_in && (grant_q == CST_M) && (dirty_q || sock_poison_q) &&
      !mwr_due_q && !late_mwr_q;

  // an eviction whose system address is unknown writes its way invalid without probes
  wire [NUM_SOCKETS-1:0] look_targets = (ev && noprobe_q) ? {NUM_SOCKETS{1'b0}} : r_targets;

  always @(*) begin
    st_d = st_q;
    linked_d = linked;
    err_d = err_q;
    pfon_d = pfon_q;
    bcast_d = bcast;
    has_way_d = has_way_q;
    evict_d = evict_q;
    released_d = released_q || (ev_release && (st_q != S_IDLE));
    mrd_req_d = mrd_req_q && !mrd_take;
    mrd_busy_d = (mrd_busy_q && !mrd_done) || mrd_take;
    mrd_got_d = mrd_got_q || (mrd_done && (st_q != S_IDLE));
    mem_poison_d = mem_poison_q || (mrd_done && mrd_poison && (st_q != S_IDLE));
    sock_poison_d = sock_poison_q || (prb_poison && (st_q != S_IDLE));
    dirty_d = dirty_q;
    mwr_due_d = mwr_due_q;
    merge_d = merge_q;
    wr_seen_d = wr_seen_q;
    cancel_due_d = cancel_due_q && !cancel_take;
    upg_data_d = upg_data;
    grant_d = grant_q;
    gone_d = gone_q || (ev && ev_gone && (st_q == S_CHAIN));
    late_mwr_d = late_mwr_q;
    take_r = 1'b0;

    case (st_q)
      S_IDLE: begin
        if (alloc) begin
          pfon_d = 1'b0;
          bcast_d = 1'b0;
          has_way_d = 1'b0;
          evict_d = 1'b0;
          released_d = 1'b0;
          mrd_busy_d = 1'b0;
          mrd_got_d = 1'b0;
          mem_poison_d = 1'b0;
          sock_poison_d = 1'b0;
          dirty_d = 1'b0;
          mwr_due_d = 1'b0;
          merge_d = 1'b0;
          wr_seen_d = 1'b0;
          cancel_due_d = 1'b0;
          grant_d = CST_I;
          upg_data_d = 1'b0;
          late_mwr_d = 1'b0;
          mrd_req_d = 1'b0;
          gone_d = alloc_as_ev && ev_gone;
          if (alloc_as_ev) begin
            err_d = 1'b0;
            linked_d = 1'b1;
            st_d = alloc_head ? S_ISSUE : S_CHAIN;
          end else begin
            err_d = alloc_err;
            linked_d = !alloc_err && !alloc_no_line;
            if (alloc_err && (alloc_opc == REQ_NC_WRITE) && alloc_flit[REQ_POSTED_BIT]) begin
              st_d = S_DONE;
            end else if (alloc_err) begin
              st_d = S_RSP;
            end else if (alloc_no_line) begin
              st_d = S_ORD;
            end else if (alloc_head) begin
              st_d = S_ISSUE;
              mrd_req_d = read_at_start(alloc_opc, alloc_flit[REQ_FULL_BIT], rcfg_mode);
              upg_data_d = !alloc_as_ev && (alloc_opc == REQ_UPGRADE) && (rcfg_mode != MODE_DIRECTED);
            end else begin
              st_d = S_CHAIN;
            end
          end
        end
      end

      // an eviction whose victim has gone retires without probing
      S_CHAIN: begin
        if ((pred_gone && gone_d) || splice_take) begin
          st_d = S_DONE;
        end else if (pred_gone) begin
          st_d = S_ISSUE;
          mrd_req_d = !ev && read_at_start(opc, full, rcfg_mode);
          upg_data_d = op_upgrade && (rcfg_mode != MODE_DIRECTED);
        end
      end

      // lookup, or straight to broadcast probes when the mode reads broadcast
      S_ISSUE: begin
        if (lookup_ok) begin
          if (pf_take) begin
            st_d = S_LOOK;
            pfon_d = 1'b1;
            bcast_d = (rcfg_mode != MODE_DIRECTED);
          end
        end else begin
          pfon_d  = 1'b0;
          bcast_d = 1'b1;
          if (op_upgrade && !upg_data) begin
            mrd_req_d  = 1'b1;
            upg_data_d = 1'b1;
          end
          grant_d = op_rd_shared ? CST_E : ((op_rd_excl || op_upgrade) ? CST_M : CST_I);
          take_r  = 1'b1;
        end
      end

      S_LOOK: begin
        if (r_hit) begin
          if (r_replay) begin
            st_d = S_ISSUE;
          end else begin
            has_way_d = r_has_way;
            evict_d   = r_evict;
            if (r_upg_data) begin
              mrd_req_d  = 1'b1;
              upg_data_d = 1'b1;
            end
            grant_d   = r_grant;
            mwr_due_d = r_mwr_due;
            if (ev && r_ev_miss) begin
              st_d = (mrd_req_d || mrd_busy_d) ? S_FIN : S_DONE;
            end else begin
              take_r = 1'b1;
            end
          end
        end
      end

      S_PRB: begin
        if (prb_take) begin
          st_d = S_PRBW;
        end
      end

      S_PRBW: begin
        if (q_hit) begin
          dirty_d = q_dirty;
          if (q_poison) begin
            mem_poison_d  = 1'b1;
            sock_poison_d = 1'b1;
          end
          // A lost requester's dirty or poisoned line is written back, since nobody takes it. A
          // poisoned read that left another socket as owner writes nothing, as for a live one.
          mwr_due_d = q_mwr_due || (lost && (q_dirty || (q_poison && !op_read_kept)));
          grant_d   = q_grant;
          if (op_posted) begin
            st_d = (pfon_q && has_way_q) ? S_UPD : S_ORD;
          end else if (op_rd_shared || op_rd_excl || op_nc_read || op_merge ||
                       (op_upgrade && upg_data)) begin
            st_d = S_DATA;
          end else if (op_writeback || op_full_write) begin
            st_d = S_PULL;
          end else begin
            st_d = step_state(
              STEP_MWR,
              mwr_due_d,
              rsp_due,
              ack_due,
              evict_d && !released_d,
              pfon_q && has_way_q,
              mrd_req_d || mrd_busy_d || resp_wait
            );
          end
        end
      end

      // probe data may arrive before the read leaves, and the read must not follow the answer
      S_DATA: begin
        if ((dirty_q && !mrd_req_q) || mrd_got_q || mrd_done) begin
          if (op_merge) begin
            st_d = S_RSV;
          end else begin
            mwr_due_d = mwr_due_q || (lost && (dirty_q || (sock_poison_q && !op_read_kept)));

            // a lost upgrader may have held the line dirty, which no broadcast lookup can tell
            if (lost && look_bcast && op_upgrade && !dirty_q) begin
              mwr_due_d = 1'b1;
              sock_poison_d = 1'b1;
            end
            st_d = step_state(
              STEP_MWR,
              mwr_due_d,
              rsp_due,
              ack_due,
              evict_d && !released_d,
              pfon_q && has_way_q,
              mrd_req_d || mrd_busy_d || resp_wait
            );
          end
        end
      end

      S_RSV: begin
        if (rsv_take) begin
          st_d = S_PULL;
          merge_d = 1'b1;
        end
      end

      S_PULL: begin
        if (rsp_take) begin
          st_d = S_PULLW;
        end
      end

      // merged data goes to atomics and I/O, a whole line to the slot
      S_PULLW: begin
        if (op_merge) begin
          // A lost requester closes the pull wait at once and leaves a cancel owed to the
          // atomics unit, which takes one per cycle and only while it has room.
          if (wr_in && !wr_cancel) begin
            wr_seen_d = 1'b1;
          end else if (lost && !wr_seen_q) begin
            wr_seen_d = 1'b1;
            cancel_due_d = 1'b1;
          end
          if (aio_done) begin
            merge_d = 1'b0;
            st_d = step_state(
              STEP_RSP,
              1'b0,
              rsp_due,
              ack_due,
              evict_d && !released_d,
              pfon_q && has_way_q,
              mrd_req_d || mrd_busy_d || resp_wait
            );
          end
        end else if (wr_in && (!wr_cancel || op_writeback)) begin
          mwr_due_d = !wr_cancel;
          sock_poison_d = !wr_cancel && wr_poison;
          st_d = step_state(
            STEP_MWR,
            mwr_due_d,
            rsp_due,
            ack_due,
            evict_d && !released_d,
            pfon_q && has_way_q,
            mrd_req_d || mrd_busy_d || resp_wait
          );
        end else if (lost) begin
          // A lost write-back's line is written poisoned, because its data went with the socket.
          // In directed mode a write-back that the lookup did not find as owner had already given
          // its data to a probe, so it writes nothing. A lost writer's probe may have taken the
          // only copy of the line, which is written back, and a line poisoned for a lost target or
          // owner is written poisoned.
          mwr_due_d = wb_owned || dirty_q || sock_poison_q;
          sock_poison_d = wb_owned || sock_poison_q;
          st_d = step_state(
            STEP_MWR,
            mwr_due_d,
            rsp_due,
            ack_due,
            evict_d && !released_d,
            pfon_q && has_way_q,
            mrd_req_d || mrd_busy_d
          );
        end
      end

      S_MWR: begin
        if (mwr_take) begin
          st_d = S_MWRW;
        end
      end

      S_MWRW: begin
        if (wr_done) begin
          st_d = step_state(
            late_mwr_q ? STEP_EVW : STEP_RSP,
            1'b0,
            rsp_due,
            ack_due,
            evict_d && !released_d,
            pfon_q && has_way_q,
            mrd_req_d || mrd_busy_d || resp_wait
          );
        end
      end

      S_RSP: begin
        if (rsp_take) begin
          st_d = step_state(
            STEP_ACK,
            1'b0,
            1'b0,
            ack_due,
            evict_d && !released_d,
            pfon_q && has_way_q,
            mrd_req_d || mrd_busy_d || resp_wait
          );
        end
      end

      // A requester lost after its data step goes back to the memory write, and the steps already
      // passed are not repeated. An upgrader may still have held the line in O, so its line is
      // poisoned unless another socket gave dirty data.
      S_ACK: begin
        if (upg_late_loss || held_late_loss) begin
          mwr_due_d = 1'b1;
          sock_poison_d = sock_poison_q || (upg_late_loss && !dirty_q);
          late_mwr_d = 1'b1;
          st_d = S_MWR;
        end else if (ack_in || lost) begin
          st_d = step_state(
            STEP_EVW,
            1'b0,
            1'b0,
            1'b0,
            evict_d && !released_d,
            pfon_q && has_way_q,
            mrd_req_d || mrd_busy_d || resp_wait
          );
        end
      end

      // the reserved way is written only once the victim's eviction has released it
      S_EVW: begin
        if (released_d) begin
          st_d = step_state(
            STEP_UPD,
            1'b0,
            1'b0,
            1'b0,
            1'b0,
            pfon_q && has_way_q,
            mrd_req_d || mrd_busy_d || resp_wait
          );
        end
      end

      S_UPD: begin
        if (upd_take) begin
          st_d = S_UPDW;
        end
      end

      // a posted write writes its filter entry before its order wait
      S_UPDW: begin
        if (upd_done && op_posted) begin
          st_d = S_ORD;
          has_way_d = 1'b0;
        end else if (upd_done) begin
          st_d = (mrd_req_d || mrd_busy_d || resp_wait) ? S_FIN : S_DONE;
        end
      end

      S_ORD: begin
        if (!ord_hold) begin
          st_d = !op_posted ? S_RSP : (op_merge ? S_DATA : S_PULL);
        end
      end

      // the read ID is not reused until its data has returned, nor a posted write until its B
      S_FIN: begin
        if (!mrd_req_d && !mrd_busy_d && !resp_wait) begin
          st_d = S_DONE;
        end
      end

      S_DONE: begin
        if (retire) begin
          st_d = S_IDLE;
        end
      end

      default: begin
        st_d = S_IDLE;
      end
    endcase

    // lookup result or broadcast decision: probe, or continue without one
    if (take_r) begin
      if ((st_q == S_ISSUE) ? (bcast_targets != {NUM_SOCKETS{1'b0}}) :
          (look_targets != {NUM_SOCKETS{1'b0}})) begin
        st_d = S_PRB;
      end else if (op_posted) begin
        st_d = (pfon_d && has_way_d) ? S_UPD : S_ORD;
      end else if (op_rd_shared || op_rd_excl || op_nc_read || op_merge ||
                   (op_upgrade && upg_data_d)) begin
        st_d = S_DATA;
      end else if (op_writeback || op_full_write) begin
        st_d = S_PULL;
      end else begin
        st_d = step_state(
          STEP_MWR,
          mwr_due_d,
          rsp_due,
          ack_due,
          evict_d && !released_d,
          pfon_d && has_way_d,
          mrd_req_d || mrd_busy_d || resp_wait
        );
      end
    end
  end

  // control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_q <= S_IDLE;
      linked <= 1'b0;
      err_q <= 1'b0;
      pfon_q <= 1'b0;
      bcast <= 1'b0;
      has_way_q <= 1'b0;
      evict_q <= 1'b0;
      released_q <= 1'b0;
      mrd_req_q <= 1'b0;
      mrd_busy_q <= 1'b0;
      mrd_got_q <= 1'b0;
      mem_poison_q <= 1'b0;
      sock_poison_q <= 1'b0;
      dirty_q <= 1'b0;
      mwr_due_q <= 1'b0;
      merge_q <= 1'b0;
      wr_seen_q <= 1'b0;
      cancel_due_q <= 1'b0;
      upg_data <= 1'b0;
      grant_q <= CST_I;
      gone_q <= 1'b0;
      late_mwr_q <= 1'b0;
      handoff_q <= 1'b0;
      noprobe_q <= 1'b0;
      merge_poison_q <= 1'b0;
    end else begin
      st_q <= st_d;
      linked <= linked_d && (st_d != S_IDLE) && !handoff_take && !splice_take;
      err_q <= err_d;
      pfon_q <= pfon_d;
      bcast <= bcast_d;
      has_way_q <= has_way_d;
      evict_q <= evict_d;
      released_q <= released_d && (st_d != S_IDLE);
      mrd_req_q <= mrd_req_d;
      mrd_busy_q <= mrd_busy_d;
      mrd_got_q <= mrd_got_d;
      mem_poison_q <= mem_poison_d;
      sock_poison_q <= sock_poison_d;
      dirty_q <= dirty_d;
      mwr_due_q <= mwr_due_d;
      merge_q <= merge_d;
      wr_seen_q <= wr_seen_d;
      cancel_due_q <= cancel_due_d;
      upg_data <= upg_data_d;
      grant_q <= grant_d;
      gone_q <= gone_d && (st_d != S_IDLE);
      late_mwr_q <= late_mwr_d;
      // an entry that only waits for its speculative read hands its line on before retiring
      handoff_q <= (handoff_q && !handoff_take) ||
          (linked && (st_d == S_FIN) && (st_q != S_FIN) && (st_q != S_IDLE));
      if (alloc && (st_q == S_IDLE)) begin
        noprobe_q <= alloc_as_ev && alloc_noprobe;
      end
      if (alloc && (st_q == S_IDLE)) begin
        merge_poison_q <= 1'b0;
      end else if ((st_q == S_PULLW) && op_merge && wr_in && !wr_cancel && wr_poison) begin
        merge_poison_q <= 1'b1;
      end
    end
  end

  // fields written at allocation and at each result
  vhn_trk_fields u_fields (
      .clk(clk),
      .alloc_take(alloc_take),
      .alloc_as_ev(alloc_as_ev),
      .alloc_flit(alloc_flit),
      .alloc_lline(alloc_lline),
      .alloc_port(alloc_port),
      .alloc_socket(alloc_socket),
      .alloc_epoch(alloc_epoch),
      .ev_lline(ev_lline),
      .ev_sline(ev_sline),
      .ev_way(ev_way),
      .ev(ev),
      .issue_take(take_r && (st_q == S_ISSUE)),
      .bcast_targets(bcast_targets),
      .look_take(r_hit && (st_q == S_LOOK)),
      .r_way(r_way),
      .r_listed(r_listed),
      .r_lst_state(r_lst_state),
      .r_lst_owner(r_lst_owner),
      .look_targets(look_targets),
      .r_upd_state(r_upd_state),
      .r_upd_owner(r_upd_owner),
      .r_upd_sharers(r_upd_sharers),
      .probe_take(q_hit && (st_q == S_PRBW)),
      .q_upd_state(q_upd_state),
      .q_upd_owner(q_upd_owner),
      .q_upd_sharers(q_upd_sharers),
      .lline(lline),
      .addr(addr),
      .opc(opc),
      .port(port),
      .socket(socket),
      .rtag(rtag),
      .aop(aop),
      .asize(asize),
      .posted(posted),
      .relaxed(relaxed),
      .stream(stream),
      .epoch(epoch),
      .full(full),
      .op_rd_shared(op_rd_shared),
      .op_rd_excl(op_rd_excl),
      .op_upgrade(op_upgrade),
      .op_writeback(op_writeback),
      .op_evict_clean(op_evict_clean),
      .op_nc_read(op_nc_read),
      .op_full_write(op_full_write),
      .op_merge(op_merge),
      .op_atomic(op_atomic),
      .op_coherent(op_coherent),
      .op_posted(op_posted),
      .listed(listed),
      .lst_state(lst_state),
      .lst_owner(lst_owner),
      .targets(targets),
      .way(way),
      .upd_state(upd_state),
      .upd_owner(upd_owner),
      .upd_sharers(upd_sharers)
  );

  // scheduler requests
  assign valid = (st_q != S_IDLE);
  assign mrd_ready = mrd_req_q;
  assign pf_ready = (st_q == S_ISSUE) && lookup_ok;
  assign pf_update = (st_q == S_UPD);
  assign prb_ready = (st_q == S_PRB);
  assign rsp_ready = (st_q == S_RSP) || (st_q == S_PULL);
  assign rsv_ready = (st_q == S_RSV);
  assign mwr_ready = (st_q == S_MWR);
  assign mwr_poison = sock_poison_q;
  assign merge = merge_q;
  assign ack_open = (st_q == S_ACK);
  assign pull_open = (st_q == S_PULLW) && !wr_seen_q;
  assign cancel_ok = op_writeback;
  assign chained = (st_q == S_CHAIN);
  assign splice = ev && (st_q == S_CHAIN) && gone_q && !pred_gone && !prev_spliced;
  assign handoff = handoff_q;
  assign done = (st_q == S_DONE) && !handoff_q;
  assign data_poison = (dirty_q ? sock_poison_q : mem_poison_q) || merge_poison_q;
  assign cancel_req = (st_q == S_PULLW) && cancel_due_q;

  // response header fields
  always @(*) begin
    rsp_state  = CST_I;
    rsp_status = STS_OK;
    rsp_data   = 1'b0;
    if (st_q == S_PULL) begin
      rsp_opc = RSP_PULL;
    end else if (data_rsp) begin
      rsp_opc  = RSP_DATA;
      rsp_data = 1'b1;
      if (err_q) begin
        rsp_status = STS_ERROR;
      end else begin
        rsp_state  = grant_q;
        rsp_status = (dirty_q ? sock_poison_q : mem_poison_q) ? STS_POISON : STS_OK;
      end
    end else if (op_upgrade && !err_q) begin
      rsp_opc   = RSP_UPG_GRANT;
      rsp_state = CST_M;
    end else begin
      rsp_opc = RSP_DONE;
      rsp_status = err_q ? STS_ERROR : STS_OK;
    end
  end

endmodule
