module vhn_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    reg_port_socket,
    reg_amap_cfg,
    reg_irq_en,
    reg_sync_flood_en,
    reg_cmd_valid,
    reg_cmd_op,
    reg_cmd_arg,
    reg_err_clear,
    rcfg_home_ready,
    rcfg_mode,
    rcfg_epoch,
    rcfg_way_en,
    rcfg_socket_en,
    rcfg_busy,
    rcfg_refused,
    rcfg_last_op,
    ras_log_valid,
    ras_log_fatal,
    ras_log_code,
    ras_log_addr,
    ras_log_count,
    ras_cerr_count,
    sync_flood_req
);

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // configuration
  output wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  output wire [2*AMAP_CFG_W-1:0] reg_amap_cfg;
  output wire reg_irq_en;
  output wire reg_sync_flood_en;

  // commands and log clear
  output wire reg_cmd_valid;
  output wire [CMD_OP_W-1:0] reg_cmd_op;
  output wire [CMD_ARG_W-1:0] reg_cmd_arg;
  output wire reg_err_clear;

  // status
  input wire rcfg_home_ready;
  input wire [1:0] rcfg_mode;
  input wire rcfg_epoch;
  input wire [PF_WAYS-1:0] rcfg_way_en;
  input wire [NUM_SOCKETS-1:0] rcfg_socket_en;
  input wire rcfg_busy;
  input wire rcfg_refused;
  input wire [CMD_OP_W-1:0] rcfg_last_op;
  input wire ras_log_valid;
  input wire ras_log_fatal;
  input wire [3:0] ras_log_code;
  input wire [LINE_ADDR_W-1:0] ras_log_addr;
  input wire [15:0] ras_log_count;
  input wire [15:0] ras_cerr_count;
  input wire sync_flood_req;

endmodule
