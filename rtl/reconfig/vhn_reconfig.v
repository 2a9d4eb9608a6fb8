module vhn_reconfig #(
    parameter integer PF_SETS = 8192
) (
    clk,
    rst_n,
    reg_cmd_valid,
    reg_cmd_op,
    reg_cmd_arg,
    rcfg_busy,
    rcfg_refused,
    rcfg_last_op,
    rcfg_home_ready,
    rcfg_mode,
    rcfg_way_en,
    rcfg_socket_en,
    rcfg_epoch,
    rcfg_arb_hold,
    rcfg_port_req_en,
    rcfg_pf_clear,
    pf_clear_busy,
    pf_ecc_uerr,
    rcfg_snap,
    trk_snap_empty,
    amap_busy,
    rcfg_flush_valid,
    rcfg_flush_targets,
    prb_flush_ready,
    ing_rsp_valid,
    ing_rsp_hdr,
    reg_port_socket,
    link_up,
    rcfg_err_valid,
    rcfg_err_code,
    rcfg_err_addr,
    rcfg_unexp_count,
    trk_flip_ok,
    sync_flood_req,
    rcfg_sw_valid,
    rcfg_sw_set,
    pf_sw_ready,
    pf_sw_valid_p3,
    pf_sw_ways_p3,
    pf_sw_tags_p3,
    rcfg_sv_valid,
    rcfg_sv_lline,
    rcfg_sv_way,
    bie_sv_ready,
    bie_sw_busy,
    trk_sw_busy,
    rcfg_sw_remove,
    rcfg_sw_socket,
    rcfg_sw_owned,
    ing_req_empty,
    ras_lost_valid,
    ras_lost_socket,
    rcfg_sw_hold,
    ras_port_lost,
    rcfg_flush_wait,
    rcfg_bcast_en,
    rcfg_grant_refuse
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "vhn_rcfg_state.vh"

  input wire clk;
  input wire rst_n;

  // commands from the register file
  input wire reg_cmd_valid;
  input wire [CMD_OP_W-1:0] reg_cmd_op;
  input wire [CMD_ARG_W-1:0] reg_cmd_arg;
  output wire rcfg_busy;
  output wire rcfg_refused;
  output wire [CMD_OP_W-1:0] rcfg_last_op;

  // operating state
  output wire rcfg_home_ready;
  output wire [1:0] rcfg_mode;
  output wire [PF_WAYS-1:0] rcfg_way_en;
  output wire [NUM_SOCKETS-1:0] rcfg_socket_en;
  output wire rcfg_epoch;
  output wire rcfg_arb_hold;
  output wire [NUM_PORTS-1:0] rcfg_port_req_en;

  // probe-filter clear sweep
  output wire rcfg_pf_clear;
  input wire pf_clear_busy;
  input wire pf_ecc_uerr;

  // waits on older transactions and on the decode stages
  output wire rcfg_snap;
  input wire trk_snap_empty;
  input wire amap_busy;

  // no posted write of the previous epoch is left unperformed
  input wire trk_flip_ok;

  // flush-cache probes and their answers
  output wire rcfg_flush_valid;
  output wire [NUM_SOCKETS-1:0] rcfg_flush_targets;
  input wire prb_flush_ready;
  input wire [NUM_PORTS-1:0] ing_rsp_valid;
  input wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  input wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input wire [NUM_PORTS-1:0] link_up;

  output wire rcfg_err_valid;
  output wire [3:0] rcfg_err_code;
  output wire [LINE_ADDR_W-1:0] rcfg_err_addr;
  output wire [PORT_W:0] rcfg_unexp_count;

  // every command is refused after a sync flood
  input wire sync_flood_req;
  // sweep through the probe filter, and its evictions in flight
  output wire rcfg_sw_valid;
  output wire [$clog2(PF_SETS)-1:0] rcfg_sw_set;
  input wire pf_sw_ready;
  input wire pf_sw_valid_p3;
  input wire [PF_WAYS-1:0] pf_sw_ways_p3;
  input wire [PF_WAYS*(LOCAL_LINE_W-$clog2(PF_SETS))-1:0] pf_sw_tags_p3;
  output wire rcfg_sv_valid;
  output wire [LOCAL_LINE_W-1:0] rcfg_sv_lline;
  output wire [PF_WAY_W-1:0] rcfg_sv_way;
  input wire bie_sv_ready;
  input wire bie_sw_busy;
  input wire trk_sw_busy;

  // socket removal: the sweep's kind, the port buffers, and sockets lost by a timeout
  output wire rcfg_sw_remove;
  output wire [SOCKET_W-1:0] rcfg_sw_socket;
  output wire rcfg_sw_owned;
  input wire [NUM_PORTS-1:0] ing_req_empty;
  input wire ras_lost_valid;
  input wire [SOCKET_W-1:0] ras_lost_socket;
  output wire rcfg_sw_hold;

  // flush answers owed, for their timeout, and ports lost for any reason
  input wire [NUM_PORTS-1:0] ras_port_lost;
  output wire [NUM_SOCKETS-1:0] rcfg_flush_wait;

  // broadcast probe targets, and sockets whose cache requests get the error response
  output wire [NUM_SOCKETS-1:0] rcfg_bcast_en;
  output wire [NUM_SOCKETS-1:0] rcfg_grant_refuse;

  // responders see a pulse within two cycles; busy and empty are trusted after that
  localparam [1:0] SETTLE_CYCLES = 2'd2;

  reg [4:0] state_q;
  reg [1:0] settle_q;
  reg aborting_q;
  reg home_ready_q;
  reg [1:0] mode_q;
  reg [PF_WAYS-1:0] way_en_q;
  reg [NUM_SOCKETS-1:0] socket_en_q;
  reg epoch_q;
  reg arb_hold_q;
  reg pf_clear_q;
  reg snap_q;
  reg flush_valid_q;
  reg [NUM_SOCKETS-1:0] flush_targets_q;
  reg [NUM_SOCKETS-1:0] flush_waiting_q;
  reg [SOCKET_W-1:0] rm_socket_q;
  reg [NUM_PORTS-1:0] port_hold_q;
  reg [NUM_SOCKETS-1:0] lost_pending_q;
  reg [NUM_SOCKETS-1:0] lost_directed_q;
  reg rescue_q;
  reg [NUM_SOCKETS-1:0] bcast_en_q;
  reg [NUM_SOCKETS-1:0] grant_refuse_q;

  wire settled = settle_q == 2'd0;
  wire sweep_busy;
  wire in_warmup = state_q == ST_WARM_CLEAR || state_q == ST_WARM_SNAP ||
      state_q == ST_WARM_PREP || state_q == ST_WARM_FLUSH || state_q == ST_WARM_WAIT;
  wire idle = state_q == ST_IDLE;

  wire [NUM_SOCKETS-1:0] socket_down;
  wire [NUM_SOCKETS-1:0] socket_fell;
  wire [NUM_SOCKETS-1:0] socket_flush_done;
  wire [NUM_SOCKETS-1:0] socket_gone;
  wire [NUM_SOCKETS-1:0] socket_lost;
  wire [NUM_PORTS-1:0] rm_ports;
  wire [NUM_PORTS-1:0] arg_ports;
  wire [NUM_SOCKETS-1:0] flush_outstanding;
  wire [NUM_PORTS-1:0] unexpected;
  wire cmd_accept;
  wire cmd_refuse;
  wire lost_start;
  wire [NUM_SOCKETS-1:0] lost_live;
  wire [SOCKET_W-1:0] rm_pick;
  wire [PF_WAYS-1:0] arg_ways;
  wire [SOCKET_W-1:0] arg_socket;
  wire ways_sweep;
  wire flush_taken = flush_valid_q && prb_flush_ready;

  // sockets, links and flush answers
  vhn_rcfg_socket u_socket (
      .clk(clk),
      .rst_n(rst_n),
      .reg_port_socket(reg_port_socket),
      .link_up(link_up),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_hdr(ing_rsp_hdr),
      .ras_port_lost(ras_port_lost),
      .ras_lost_valid(ras_lost_valid),
      .ras_lost_socket(ras_lost_socket),
      .rcfg_socket_en(rcfg_socket_en),
      .rm_socket(rm_socket_q),
      .rm_pick(rm_pick),
      .flush_taken(flush_taken),
      .flush_targets(flush_targets_q),
      .socket_down(socket_down),
      .socket_fell(socket_fell),
      .socket_flush_done(socket_flush_done),
      .socket_gone(socket_gone),
      .socket_lost(socket_lost),
      .rm_ports(rm_ports),
      .arg_ports(arg_ports),
      .flush_outstanding(flush_outstanding),
      .unexpected(unexpected)
  );

  // command decode and refusal
  vhn_rcfg_cmd u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_cmd_op(reg_cmd_op),
      .reg_cmd_arg(reg_cmd_arg),
      .sync_flood_req(sync_flood_req),
      .idle(idle),
      .rcfg_mode(rcfg_mode),
      .rcfg_way_en(rcfg_way_en),
      .rcfg_socket_en(rcfg_socket_en),
      .lost_pending(lost_pending_q),
      .cmd_accept(cmd_accept),
      .cmd_refuse(cmd_refuse),
      .lost_start(lost_start),
      .lost_live(lost_live),
      .rm_pick(rm_pick),
      .arg_ways(arg_ways),
      .arg_socket(arg_socket),
      .ways_sweep(ways_sweep),
      .rcfg_refused(rcfg_refused),
      .rcfg_last_op(rcfg_last_op)
  );

  // warm-up ends in broadcast mode on an uncorrectable error or on the loss of a socket that has
  // not answered its flush yet
  wire [NUM_SOCKETS-1:0] unanswered = (state_q == ST_WARM_WAIT) ? flush_waiting_q : socket_en_q;
  wire warm_abort = in_warmup && !aborting_q && (pf_ecc_uerr || |(socket_lost & unanswered));

  // a removal flushes the socket unless its link is down or it was lost
  wire rm_start = lost_start || (cmd_accept && reg_cmd_op == CMD_REMOVE_SOCKET);
  wire rm_flush = !lost_start && !socket_down[rm_pick];
  wire [NUM_SOCKETS-1:0] rm_pick_oh = {{(NUM_SOCKETS - 1) {1'b0}}, 1'b1} << rm_pick;
  wire [NUM_SOCKETS-1:0] rm_oh = {{(NUM_SOCKETS - 1) {1'b0}}, 1'b1} << rm_socket_q;
  wire rm_flushed = !flush_waiting_q[rm_socket_q] || socket_down[rm_socket_q] ||
      socket_gone[rm_socket_q];
  wire rm_owes = flush_outstanding[rm_socket_q] && !socket_down[rm_socket_q] &&
      !lost_pending_q[rm_socket_q];
  wire rm_drained = &(ing_req_empty | ~rm_ports);
  wire [NUM_SOCKETS-1:0] flush_goal = socket_en_q & ~socket_down;

  // A socket lost in directed mode may own lines that only the filter records. If an uncorrectable
  // error ends directed mode before its removal sweep has read every set, the sweep goes on in
  // broadcast mode, acceptance is held and the socket is a broadcast target again until the removal
  // ends, so no transaction reads such a line unpoisoned before the sweep has evicted it. The hold
  // and the target are registers that change at the same edge as the mode.
  wire rm_owned_sweep = lost_directed_q[rm_socket_q];
  wire rm_sweeps = mode_q == MODE_DIRECTED || rm_owned_sweep;
  wire directed_ends = pf_ecc_uerr || mode_q != MODE_DIRECTED;
  wire rescue_due = !rescue_q && rm_owned_sweep && directed_ends;
  wire rescue_at_start = lost_directed_q[rm_pick] && directed_ends;
  wire rm_swept = settled && !sweep_busy && !bie_sw_busy && !trk_sw_busy;

  // flow control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_INIT;
      settle_q <= 2'd0;
      aborting_q <= 1'b0;
      home_ready_q <= 1'b0;
      mode_q <= MODE_BROADCAST;
      way_en_q <= {PF_WAYS{1'b1}};
      socket_en_q <= {NUM_SOCKETS{1'b1}};
      epoch_q <= 1'b0;
      arb_hold_q <= 1'b0;
      pf_clear_q <= 1'b0;
      snap_q <= 1'b0;
      flush_valid_q <= 1'b0;
      flush_targets_q <= {NUM_SOCKETS{1'b0}};
      flush_waiting_q <= {NUM_SOCKETS{1'b0}};
      rm_socket_q <= {SOCKET_W{1'b0}};
      port_hold_q <= {NUM_PORTS{1'b0}};
      lost_pending_q <= {NUM_SOCKETS{1'b0}};
      lost_directed_q <= {NUM_SOCKETS{1'b0}};
      rescue_q <= 1'b0;
      bcast_en_q <= {NUM_SOCKETS{1'b1}};
      grant_refuse_q <= {NUM_SOCKETS{1'b0}};
    end else begin
      lost_pending_q <= (lost_pending_q | socket_lost) & socket_en_q &
          ~(lost_start ? rm_pick_oh : {NUM_SOCKETS{1'b0}});
      lost_directed_q <= (lost_directed_q |
          (socket_lost & {NUM_SOCKETS{mode_q == MODE_DIRECTED}})) & socket_en_q;
      pf_clear_q <= 1'b0;
      snap_q <= 1'b0;
      if (!settled) begin
        settle_q <= settle_q - 2'd1;
      end

      // a double-bit error drops directed mode at once, in or out of a flow
      if (pf_ecc_uerr && mode_q != MODE_BROADCAST) begin
        mode_q <= MODE_BROADCAST;
      end
      if (warm_abort) begin
        aborting_q <= 1'b1;
        mode_q <= MODE_BROADCAST;
      end

      flush_waiting_q <= flush_waiting_q & ~socket_flush_done;

      case (state_q)
        ST_INIT: begin
          pf_clear_q <= 1'b1;
          settle_q <= SETTLE_CYCLES;
          state_q <= ST_INIT_WAIT;
        end

        ST_INIT_WAIT: begin
          if (settled && !pf_clear_busy) begin
            home_ready_q <= 1'b1;
            state_q <= ST_IDLE;
          end
        end

        ST_IDLE: begin
          if (rm_start) begin
            rm_socket_q <= rm_pick;
            if (rm_flush) begin
              grant_refuse_q <= rm_pick_oh;
              settle_q <= SETTLE_CYCLES;
              state_q <= ST_RM_GATE;
            end else begin
              port_hold_q <= arg_ports;
              bcast_en_q <= socket_en_q & ~rm_pick_oh;
              settle_q <= SETTLE_CYCLES;
              state_q <= ST_RM_HOLD;
              if (rescue_at_start) begin
                bcast_en_q <= socket_en_q;
                arb_hold_q <= 1'b1;
                rescue_q <= 1'b1;
              end
            end
          end else if (cmd_accept) begin
            case (reg_cmd_op)
              CMD_BROADCAST: mode_q <= MODE_BROADCAST;
              CMD_DIRECTED: begin
                pf_clear_q <= 1'b1;
                settle_q <= SETTLE_CYCLES;
                state_q <= ST_WARM_CLEAR;
              end
              CMD_SET_WAYS: begin
                way_en_q <= arg_ways;
                if (ways_sweep) begin
                  snap_q   <= 1'b1;
                  settle_q <= SETTLE_CYCLES;
                  state_q  <= ST_WAYS_SNAP;
                end
              end
              CMD_ADD_SOCKET: begin
                socket_en_q[arg_socket] <= 1'b1;
                bcast_en_q[arg_socket]  <= 1'b1;
              end
              default: state_q <= ST_EPOCH_WAIT;
            endcase
          end
        end

        // an aborted clear still runs to its end, because the filter ignores a new clear until then
        ST_WARM_CLEAR: begin
          if (settled && !pf_clear_busy) begin
            if (aborting_q || warm_abort) begin
              aborting_q <= 1'b0;
              state_q <= ST_IDLE;
            end else begin
              mode_q   <= MODE_WARMUP;
              snap_q   <= 1'b1;
              settle_q <= SETTLE_CYCLES;
              state_q  <= ST_WARM_SNAP;
            end
          end
        end

        ST_WARM_SNAP: begin
          if (warm_abort) begin
            state_q <= ST_IDLE;
          end else if (settled && trk_snap_empty) begin
            state_q <= ST_WARM_PREP;
          end
        end

        // a socket still owing an answer to an aborted flush is not probed again until it answers
        ST_WARM_PREP: begin
          if (warm_abort) begin
            state_q <= ST_IDLE;
          end else if (flush_goal == {NUM_SOCKETS{1'b0}}) begin
            mode_q  <= MODE_DIRECTED;
            state_q <= ST_IDLE;
          end else if ((flush_goal & flush_outstanding) == {NUM_SOCKETS{1'b0}}) begin
            flush_valid_q <= 1'b1;
            flush_targets_q <= flush_goal;
            state_q <= ST_WARM_FLUSH;
          end
        end

        // the request is held until taken, even after an abort
        ST_WARM_FLUSH: begin
          if (flush_taken && (aborting_q || warm_abort)) begin
            flush_valid_q <= 1'b0;
            state_q <= ST_IDLE;
          end else if (flush_taken) begin
            flush_valid_q <= 1'b0;
            flush_waiting_q <= flush_targets_q;
            state_q <= ST_WARM_WAIT;
          end
        end

        ST_WARM_WAIT: begin
          if (warm_abort) begin
            flush_waiting_q <= {NUM_SOCKETS{1'b0}};
            state_q <= ST_IDLE;
          end else if ((flush_waiting_q & ~socket_flush_done) == {NUM_SOCKETS{1'b0}}) begin
            mode_q  <= MODE_DIRECTED;
            state_q <= ST_IDLE;
          end
        end

        // The tracker tells the two epochs' posted writes apart by one bit, so a flip waits
        // until the writes of the epoch before the current one have been performed.
        ST_EPOCH_WAIT: begin
          if (trk_flip_ok) begin
            arb_hold_q <= 1'b1;
            settle_q <= 2'd1;
            state_q <= ST_EPOCH_HOLD;
          end
        end

        // the first hold cycle is skipped, because a request picked just before the hold can still
        // sit in the ingress s1 register, which amap_busy does not cover
        ST_EPOCH_HOLD: begin
          if (settled && !amap_busy) begin
            epoch_q <= ~epoch_q;
            arb_hold_q <= 1'b0;
            state_q <= ST_IDLE;
          end
        end

        // an uncorrectable error drops directed mode and with it the sweep
        ST_WAYS_SNAP: begin
          if (mode_q != MODE_DIRECTED) begin
            state_q <= ST_IDLE;
          end else if (settled && trk_snap_empty) begin
            settle_q <= SETTLE_CYCLES;
            state_q  <= ST_WAYS_SWEEP;
          end
        end

        ST_WAYS_SWEEP: begin
          if (settled && !sweep_busy && !bie_sw_busy && !trk_sw_busy) begin
            state_q <= ST_IDLE;
          end
        end

        // A line granted to the socket after its flush-cache probe arrived would not be flushed.
        // Only a directed-mode entry records it, and an uncorrectable error can end the sweep
        // before it is found. Its cache requests are refused from here on in every mode, and the
        // probe waits until every grant made before the refusal has been acknowledged.
        ST_RM_GATE: begin
          if (settled) begin
            snap_q   <= 1'b1;
            settle_q <= SETTLE_CYCLES;
            state_q  <= ST_RM_DRAIN;
          end
        end

        // an earlier flush's owed answer covers only the lines held when its probe arrived
        ST_RM_DRAIN: begin
          if (settled && trk_snap_empty && !rm_owes) begin
            flush_valid_q <= 1'b1;
            flush_targets_q <= rm_oh;
            state_q <= ST_RM_FLUSH;
          end
        end

        ST_RM_FLUSH: begin
          if (flush_taken) begin
            flush_valid_q <= 1'b0;
            flush_waiting_q <= flush_targets_q;
            state_q <= ST_RM_DONE;
          end
        end

        // requests of the socket are served until its flush is done and its buffers are empty
        ST_RM_DONE: begin
          if (rm_flushed && rm_drained) begin
            port_hold_q <= rm_ports;
            bcast_en_q <= socket_en_q & ~rm_oh;
            settle_q <= SETTLE_CYCLES;
            state_q <= ST_RM_HOLD;
            if (rescue_due) begin
              bcast_en_q <= socket_en_q;
              arb_hold_q <= 1'b1;
              rescue_q <= 1'b1;
            end
          end
        end

        // The held ports' last pick, in the cycle before the hold, is allocated in the cycle in
        // which the snapshot marks. The other ports keep the decode stages busy, so amap_busy is
        // not waited for.
        ST_RM_HOLD: begin
          if (rescue_due) begin
            bcast_en_q <= socket_en_q;
            arb_hold_q <= 1'b1;
            rescue_q <= 1'b1;
          end
          if (settled) begin
            snap_q   <= 1'b1;
            settle_q <= SETTLE_CYCLES;
            state_q  <= ST_RM_SNAP;
          end
        end

        ST_RM_SNAP: begin
          if (rescue_due) begin
            bcast_en_q <= socket_en_q;
            arb_hold_q <= 1'b1;
            rescue_q <= 1'b1;
          end
          if (settled && trk_snap_empty) begin
            settle_q <= SETTLE_CYCLES;
            if (rm_sweeps) begin
              state_q <= ST_RM_SWEEP;
            end else begin
              socket_en_q[rm_socket_q] <= 1'b0;
              port_hold_q <= {NUM_PORTS{1'b0}};
              grant_refuse_q <= {NUM_SOCKETS{1'b0}};
              state_q <= ST_IDLE;
            end
          end
        end

        ST_RM_SWEEP: begin
          if (rm_swept) begin
            socket_en_q[rm_socket_q] <= 1'b0;
            bcast_en_q[rm_socket_q] <= 1'b0;
            port_hold_q <= {NUM_PORTS{1'b0}};
            grant_refuse_q <= {NUM_SOCKETS{1'b0}};
            arb_hold_q <= 1'b0;
            rescue_q <= 1'b0;
            state_q <= ST_IDLE;
          end else if (rescue_due) begin
            bcast_en_q <= socket_en_q;
            arb_hold_q <= 1'b1;
            rescue_q <= 1'b1;
          end
        end

        default: state_q <= ST_IDLE;
      endcase

      if (state_q != ST_WARM_CLEAR && state_q != ST_WARM_FLUSH) begin
        aborting_q <= 1'b0;
      end
    end
  end

  // sweep engine
  wire sweep_start = settled && trk_snap_empty &&
      ((state_q == ST_WAYS_SNAP && mode_q == MODE_DIRECTED) || (state_q == ST_RM_SNAP && rm_sweeps));
  wire sweep_stop = mode_q != MODE_DIRECTED && !(state_q == ST_RM_SWEEP && rm_owned_sweep);

  vhn_rcfg_sweep #(
      .PF_SETS(PF_SETS)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_start(sweep_start),
      .sweep_stop(sweep_stop),
      .sweep_busy(sweep_busy),
      .rcfg_sw_valid(rcfg_sw_valid),
      .rcfg_sw_set(rcfg_sw_set),
      .pf_sw_ready(pf_sw_ready),
      .pf_sw_valid_p3(pf_sw_valid_p3),
      .pf_sw_ways_p3(pf_sw_ways_p3),
      .pf_sw_tags_p3(pf_sw_tags_p3),
      .rcfg_sv_valid(rcfg_sv_valid),
      .rcfg_sv_lline(rcfg_sv_lline),
      .rcfg_sv_way(rcfg_sv_way),
      .bie_sv_ready(bie_sv_ready)
  );

  assign rcfg_flush_wait = flush_outstanding;

  // error reports
  wire [NUM_SOCKETS-1:0] link_lost = socket_fell & socket_en_q;

  vhn_rcfg_err u_err (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_refuse(cmd_refuse),
      .reg_cmd_op(reg_cmd_op),
      .reg_cmd_arg(reg_cmd_arg),
      .link_lost(link_lost),
      .unexpected(unexpected),
      .ing_rsp_hdr(ing_rsp_hdr),
      .rcfg_err_valid(rcfg_err_valid),
      .rcfg_err_code(rcfg_err_code),
      .rcfg_err_addr(rcfg_err_addr),
      .rcfg_unexp_count(rcfg_unexp_count)
  );

  assign rcfg_busy = home_ready_q && (!idle || |lost_live);
  assign rcfg_home_ready = home_ready_q;
  assign rcfg_mode = mode_q;
  assign rcfg_way_en = way_en_q;
  assign rcfg_socket_en = socket_en_q;
  assign rcfg_epoch = epoch_q;
  assign rcfg_arb_hold = arb_hold_q;
  assign rcfg_port_req_en = ~port_hold_q;
  assign rcfg_sw_remove = state_q == ST_RM_SWEEP;
  assign rcfg_sw_hold = state_q == ST_WAYS_SWEEP || state_q == ST_RM_SWEEP;
  assign rcfg_sw_socket = rm_socket_q;
  assign rcfg_sw_owned = rescue_q;
  assign rcfg_bcast_en = bcast_en_q;
  assign rcfg_grant_refuse = grant_refuse_q;
  assign rcfg_pf_clear = pf_clear_q;
  assign rcfg_snap = snap_q;
  assign rcfg_flush_valid = flush_valid_q;
  assign rcfg_flush_targets = flush_targets_q;

endmodule
