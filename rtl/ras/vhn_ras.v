module vhn_ras (
    clk,
    rst_n,
    reg_irq_en,
    reg_sync_flood_en,
    reg_err_clear,
    trk_err_valid,
    trk_err_code,
    trk_err_addr,
    pf_ecc_cerr,
    pf_ecc_uerr,
    pf_ecc_lline,
    mem_err_valid,
    mem_err_code,
    mem_err_addr,
    prb_err_valid,
    prb_err_code,
    prb_err_addr,
    bie_err_valid,
    bie_err_code,
    bie_err_addr,
    rcfg_err_valid,
    rcfg_err_code,
    rcfg_err_addr,
    ras_log_valid,
    ras_log_fatal,
    ras_log_code,
    ras_log_addr,
    ras_log_count,
    ras_cerr_count,
    irq_error,
    sync_flood_req
);

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"

  input wire clk;
  input wire rst_n;

  input wire reg_irq_en;
  input wire reg_sync_flood_en;
  input wire reg_err_clear;

  // error events
  input wire trk_err_valid;
  input wire [3:0] trk_err_code;
  input wire [LINE_ADDR_W-1:0] trk_err_addr;
  input wire pf_ecc_cerr;
  input wire pf_ecc_uerr;
  input wire [LOCAL_LINE_W-1:0] pf_ecc_lline;
  input wire mem_err_valid;
  input wire [3:0] mem_err_code;
  input wire [LINE_ADDR_W-1:0] mem_err_addr;
  input wire prb_err_valid;
  input wire [3:0] prb_err_code;
  input wire [LINE_ADDR_W-1:0] prb_err_addr;
  input wire bie_err_valid;
  input wire [3:0] bie_err_code;
  input wire [LINE_ADDR_W-1:0] bie_err_addr;
  input wire rcfg_err_valid;
  input wire [3:0] rcfg_err_code;
  input wire [LINE_ADDR_W-1:0] rcfg_err_addr;

  // error log: first error held until cleared, every error counted
  output wire ras_log_valid;
  output wire ras_log_fatal;
  output wire [3:0] ras_log_code;
  output wire [LINE_ADDR_W-1:0] ras_log_addr;
  output wire [15:0] ras_log_count;
  output wire [15:0] ras_cerr_count;

  output wire irq_error;
  output wire sync_flood_req;

endmodule
