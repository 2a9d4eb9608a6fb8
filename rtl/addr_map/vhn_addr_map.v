module vhn_addr_map (
    clk,
    rst_n,
    reg_amap_cfg,
    rcfg_epoch,
    ing_req_valid_s1,
    ing_req_port_s1,
    ing_req_flit_s1,
    amap_req_valid_s3,
    amap_req_port_s3,
    amap_req_flit_s3,
    amap_req_lline_s3,
    amap_req_dec_s3,
    amap_req_epoch_s3,
    amap_busy,
    bie_rev_valid,
    bie_rev_lline,
    amap_rev_valid,
    amap_rev_ok,
    amap_rev_sline
);

  `include "vhn_msg.vh"
  `include "vhn_regs.vh"

  input wire clk;
  input wire rst_n;

  // configuration: both copies and the current epoch
  input wire [2*AMAP_CFG_W-1:0] reg_amap_cfg;
  input wire rcfg_epoch;

  // forward decode, cycles 2 and 3
  input wire ing_req_valid_s1;
  input wire [PORT_W-1:0] ing_req_port_s1;
  input wire [REQ_W-1:0] ing_req_flit_s1;
  output wire amap_req_valid_s3;
  output wire [PORT_W-1:0] amap_req_port_s3;
  output wire [REQ_W-1:0] amap_req_flit_s3;
  output wire [LOCAL_LINE_W-1:0] amap_req_lline_s3;
  output wire [1:0] amap_req_dec_s3;
  output wire amap_req_epoch_s3;
  output wire amap_busy;

  // reverse decode for back-invalidation, answer one cycle after the request
  input wire bie_rev_valid;
  input wire [LOCAL_LINE_W-1:0] bie_rev_lline;
  output wire amap_rev_valid;
  output wire amap_rev_ok;
  output wire [LINE_ADDR_W-1:0] amap_rev_sline;

endmodule
