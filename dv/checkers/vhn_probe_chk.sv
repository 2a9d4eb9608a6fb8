module vhn_probe_chk #(
    parameter int TRK_N = 128
) (
    clk,
    rst_n,
    reg_port_socket,
    ras_port_gone,
    ras_port_absent,
    sync_flood_req,
    egr_prb_held,
    trk_prb_valid,
    trk_prb_tid,
    trk_prb_opc,
    trk_prb_sline,
    trk_prb_targets,
    prb_trk_ready,
    rcfg_flush_valid,
    rcfg_flush_targets,
    prb_flush_ready,
    prb_egr_valid,
    prb_egr_flit,
    egr_prb_ready,
    ing_rsp_valid,
    ing_rsp_hdr,
    prb_done_valid,
    prb_done_tid,
    prb_done_dirty,
    prb_done_holders,
    prb_done_owner_valid,
    prb_done_owner,
    prb_err_valid,
    prb_err_code,
    prb_err_addr,
    prb_timeout_sockets,
    slot_valid_q,
    slot_ports_q,
    due_sockets,
    active_q,
    done_q,
    ack_valid,
    ack_expected,
    lost_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;
  localparam int SLOTS = 4;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input logic [NUM_PORTS-1:0] ras_port_gone;
  input logic [NUM_PORTS-1:0] ras_port_absent;
  input logic sync_flood_req;
  input logic [NUM_PORTS-1:0] egr_prb_held;
  input logic trk_prb_valid;
  input logic [HTAG_W-1:0] trk_prb_tid;
  input logic [2:0] trk_prb_opc;
  input logic [LINE_ADDR_W-1:0] trk_prb_sline;
  input logic [NUM_SOCKETS-1:0] trk_prb_targets;
  input logic prb_trk_ready;
  input logic rcfg_flush_valid;
  input logic [NUM_SOCKETS-1:0] rcfg_flush_targets;
  input logic prb_flush_ready;
  input logic [NUM_PORTS-1:0] prb_egr_valid;
  input logic [PRB_W-1:0] prb_egr_flit;
  input logic [NUM_PORTS-1:0] egr_prb_ready;
  input logic [NUM_PORTS-1:0] ing_rsp_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  input logic prb_done_valid;
  input logic [HTAG_W-1:0] prb_done_tid;
  input logic prb_done_dirty;
  input logic [NUM_SOCKETS-1:0] prb_done_holders;
  input logic prb_done_owner_valid;
  input logic [SOCKET_W-1:0] prb_done_owner;
  input logic prb_err_valid;
  input logic [3:0] prb_err_code;
  input logic [LINE_ADDR_W-1:0] prb_err_addr;
  input logic [NUM_SOCKETS-1:0] prb_timeout_sockets;
  input logic [SLOTS-1:0] slot_valid_q;
  input logic [NUM_PORTS-1:0] slot_ports_q[SLOTS];
  input logic [NUM_SOCKETS-1:0] due_sockets;
  input logic [TRK_N-1:0] active_q;
  input logic [TRK_N-1:0] done_q;
  input logic [NUM_PORTS-1:0] ack_valid;
  input logic [NUM_PORTS-1:0] ack_expected;
  input logic [NUM_SOCKETS-1:0] lost_q[TRK_N];

  // probe jobs from the tracker and from reconfiguration
  a_trk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_prb_valid && !prb_trk_ready |=> trk_prb_valid)
  else $error("trk_prb_valid dropped before prb_trk_ready");

  a_trk_stable :
  assert property (@(posedge clk) disable iff (!rst_n) trk_prb_valid && !prb_trk_ready |=> $stable(
      {trk_prb_tid, trk_prb_opc, trk_prb_sline, trk_prb_targets}
  ))
  else $error("probe job changed while waiting");

  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_flush_valid && !prb_flush_ready |=> rcfg_flush_valid && $stable(
      rcfg_flush_targets
  ))
  else $error("flush job dropped or changed while waiting");

  a_trk_opc :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_prb_valid |-> (trk_prb_opc == PRB_INV) || (trk_prb_opc == PRB_DOWNGRADE) ||
        (trk_prb_opc == PRB_READ))
  else $error("tracker probe with a flush or unknown opcode");

  a_trk_tid_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_prb_valid && prb_trk_ready |-> !active_q[trk_prb_tid[TID_W-1:0]] &&
        !done_q[trk_prb_tid[TID_W-1:0]])
  else $error("probe job for a transaction whose probes are still open");

  // lanes: a flit is offered only where it is taken at once
  a_lane_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (prb_egr_valid & ~egr_prb_ready) == '0)
  else $error("probe offered to a port that is not ready");

  a_lane_link :
  assert property (@(posedge clk) disable iff (!rst_n) (prb_egr_valid & ras_port_gone) == '0)
  else $error("probe offered to a port whose link is down");

  a_window_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prb_trk_ready || prb_flush_ready) |-> !(&slot_valid_q))
  else $error("job accepted with the issue window full");

  // per-transaction state
  a_active_done :
  assert property (@(posedge clk) disable iff (!rst_n) (active_q & done_q) == '0)
  else $error("transaction both waiting and done");

  a_ack_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ack_valid & ~ack_expected) != '0 |=> ##1 prb_err_valid && (prb_err_code == 4'd6))
  else $error("unexpected ack not reported");

  // a socket whose every port is absent is answered for without being recorded as lost
  logic [NUM_SOCKETS-1:0] quiet;

  always_comb begin
    logic [NUM_SOCKETS-1:0] heard;
    quiet = '0;
    heard = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ras_port_absent[p]) quiet[reg_port_socket[p*SOCKET_W+:SOCKET_W]] = 1'b1;
      else heard[reg_port_socket[p*SOCKET_W+:SOCKET_W]] = 1'b1;
    end
    quiet = quiet & ~heard;
  end

  a_absent_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_prb_valid && prb_trk_ready |=>
      (lost_q[$past(trk_prb_tid[TID_W-1:0])] & $past(quiet & trk_prb_targets)) == '0)
  else $error("probe target recorded as lost while its link had not come up");

  c_absent_target :
  cover property (@(posedge clk) disable iff (!rst_n)
    trk_prb_valid && prb_trk_ready && (quiet & trk_prb_targets) != '0);

  // a probe held by the flood, in the window or in the egress, is never timed out
  logic [NUM_SOCKETS-1:0] flood_held;

  always_comb begin
    flood_held = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic held;
      held = egr_prb_held[p];
      for (int w = 0; w < SLOTS; w++) begin
        if (sync_flood_req && slot_valid_q[w] && slot_ports_q[w][p]) held = 1'b1;
      end
      if (held) flood_held[reg_port_socket[p*SOCKET_W+:SOCKET_W]] = 1'b1;
    end
  end

  a_flood_held_untimed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prb_timeout_sockets & $past(flood_held)) == '0)
  else $error("timeout reported for a socket whose probe the flood holds");

  a_held_by_flood :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_flood_req |-> egr_prb_held == '0)
  else $error("probe reported held with no flood");

  c_flood_held_due :
  cover property (@(posedge clk) disable iff (!rst_n) (due_sockets & flood_held) != '0);

  // completions
  a_done_source :
  assert property (@(posedge clk) disable iff (!rst_n) prb_done_valid |-> $past(|done_q, 2))
  else $error("completion with nothing done");

  a_done_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    prb_done_valid |-> !done_q[prb_done_tid[TID_W-1:0]] && !active_q[prb_done_tid[TID_W-1:0]])
  else $error("completion reported twice");

  a_owner_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    prb_done_valid && prb_done_owner_valid |-> prb_done_holders[prb_done_owner])
  else $error("owner left after the probe is not a holder");

endmodule

bind vhn_probe vhn_probe_chk #(.TRK_N(TRK_N)) u_chk (.*);
