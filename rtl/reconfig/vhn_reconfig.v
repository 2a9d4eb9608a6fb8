module vhn_reconfig (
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
    rcfg_err_addr
);

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"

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

endmodule
