module vhn_probe #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    reg_port_socket,
    link_up,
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
    prb_err_addr
);

  `include "vhn_msg.vh"
  `include "vhn_regs.vh"

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input wire [NUM_PORTS-1:0] link_up;

  // probe work from the tracker; targets are sockets
  input wire trk_prb_valid;
  input wire [HTAG_W-1:0] trk_prb_tid;
  input wire [2:0] trk_prb_opc;
  input wire [LINE_ADDR_W-1:0] trk_prb_sline;
  input wire [NUM_SOCKETS-1:0] trk_prb_targets;
  output wire prb_trk_ready;

  // flush-cache probes from reconfiguration
  input wire rcfg_flush_valid;
  input wire [NUM_SOCKETS-1:0] rcfg_flush_targets;
  output wire prb_flush_ready;

  // per-port probe issue to egress; the flit is shared by every lane
  output wire [NUM_PORTS-1:0] prb_egr_valid;
  output wire [PRB_W-1:0] prb_egr_flit;
  input wire [NUM_PORTS-1:0] egr_prb_ready;

  // acknowledgments, one lane per port
  input wire [NUM_PORTS-1:0] ing_rsp_valid;
  input wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;

  // all acknowledgments in, with the holders left after the probe
  output wire prb_done_valid;
  output wire [HTAG_W-1:0] prb_done_tid;
  output wire prb_done_dirty;
  output wire [NUM_SOCKETS-1:0] prb_done_holders;
  output wire prb_done_owner_valid;
  output wire [SOCKET_W-1:0] prb_done_owner;

  output wire prb_err_valid;
  output wire [3:0] prb_err_code;
  output wire [LINE_ADDR_W-1:0] prb_err_addr;

endmodule
