module vhn_trk_snap_chk (
    clk,
    rst_n,
    rcfg_socket_en,
    rcfg_bcast_en,
    rcfg_grant_refuse,
    rcfg_snap,
    req_valid,
    req_socket,
    req_flit,
    req_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [NUM_SOCKETS-1:0] rcfg_socket_en;
  input logic [NUM_SOCKETS-1:0] rcfg_bcast_en;
  input logic [NUM_SOCKETS-1:0] rcfg_grant_refuse;
  input logic rcfg_snap;
  input logic req_valid;
  input logic [SOCKET_W-1:0] req_socket;
  // only the opcode is read
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [REQ_W-1:0] req_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic req_err;

  wire [REQ_OPC_W-1:0] opc = req_flit[REQ_OPC_LSB+:REQ_OPC_W];
  wire cache_req = opc == REQ_RD_SHARED || opc == REQ_RD_EXCL || opc == REQ_UPGRADE;

  // A departing socket is left out of the broadcast targets exactly while its ports are held. The
  // rescue sweep of a socket lost in directed mode makes it a target again, but holds every port.
  wire [NUM_SOCKETS-1:0] held = rcfg_socket_en & ~rcfg_bcast_en;

  // sockets whose refusal or port hold was already up at a snapshot
  logic [NUM_SOCKETS-1:0] refused_snapped;
  logic [NUM_SOCKETS-1:0] held_snapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_snapped <= '0;
      held_snapped <= '0;
    end else begin
      refused_snapped <= rcfg_grant_refuse & (refused_snapped | {NUM_SOCKETS{rcfg_snap}});
      held_snapped <= held & (held_snapped | {NUM_SOCKETS{rcfg_snap}});
    end
  end

  // disable iff samples the asynchronous reset, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET

  // a cache request that the refusal missed is allocated no later than the snapshot that waits for it
  a_refusal_snap_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && cache_req && refused_snapped[req_socket] |-> req_err)
  else $error("cache request of socket %0d allocated without refusal after the refusal snapshot", req_socket);

  // every request picked before the port hold is allocated no later than the hold snapshot
  a_hold_snap_covers :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !held_snapped[req_socket])
  else $error("request of departing socket %0d allocated after the removal snapshot", req_socket);

  c_refusal_missed :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_valid && cache_req && rcfg_grant_refuse[req_socket] && !req_err);
  c_refusal_met :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_valid && cache_req && rcfg_grant_refuse[req_socket] && req_err && !refused_snapped[req_socket]);
  c_hold_missed :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_valid && held[req_socket] && !held_snapped[req_socket]);

  // verilator lint_on SYNCASYNCNET

endmodule

bind vhn_tracker vhn_trk_snap_chk u_snap_chk (.*);
