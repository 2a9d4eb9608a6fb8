module vhn_egress (
    clk,
    rst_n,
    rcfg_home_ready,
    prb_out_valid,
    prb_out_flit,
    prb_out_credit,
    rsp_out_valid,
    rsp_out_hdr,
    rsp_out_data,
    rsp_out_credit,
    prb_egr_valid,
    prb_egr_flit,
    egr_prb_ready,
    trk_rsp_valid,
    trk_rsp_port,
    trk_rsp_hdr,
    egr_rsp_ready,
    egr_dr_valid,
    egr_dr_slot,
    dbuf_egr_rready,
    dbuf_egr_rvalid,
    dbuf_egr_rdata
);

  `include "vhn_msg.vh"

  input wire clk;
  input wire rst_n;

  input wire rcfg_home_ready;

  // socket-side probe and response channels, one lane per port
  output wire [NUM_PORTS-1:0] prb_out_valid;
  output wire [NUM_PORTS*PRB_W-1:0] prb_out_flit;
  input wire [NUM_PORTS-1:0] prb_out_credit;
  output wire [NUM_PORTS-1:0] rsp_out_valid;
  output wire [NUM_PORTS*RSP_HDR_W-1:0] rsp_out_hdr;
  output wire [NUM_PORTS*LINE_BITS-1:0] rsp_out_data;
  input wire [NUM_PORTS-1:0] rsp_out_credit;

  // probes, the same flit to every selected lane
  input wire [NUM_PORTS-1:0] prb_egr_valid;
  input wire [PRB_W-1:0] prb_egr_flit;
  output wire [NUM_PORTS-1:0] egr_prb_ready;

  // responses; a header with the data bit set reads its entry's slot
  input wire trk_rsp_valid;
  input wire [PORT_W-1:0] trk_rsp_port;
  input wire [RSP_HDR_W-1:0] trk_rsp_hdr;
  output wire [NUM_PORTS-1:0] egr_rsp_ready;

  output wire egr_dr_valid;
  output wire [HTAG_W-1:0] egr_dr_slot;
  input wire dbuf_egr_rready;
  input wire dbuf_egr_rvalid;
  input wire [LINE_BITS-1:0] dbuf_egr_rdata;

endmodule
