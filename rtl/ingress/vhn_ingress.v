module vhn_ingress #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    req_in_valid,
    req_in_flit,
    req_in_credit,
    rsp_in_valid,
    rsp_in_hdr,
    rsp_in_data,
    rsp_in_mask,
    rsp_in_credit,
    rcfg_home_ready,
    rcfg_arb_hold,
    rcfg_port_req_en,
    trk_gen_ok,
    trk_wb_ok,
    ing_req_valid_s1,
    ing_req_port_s1,
    ing_req_flit_s1,
    ing_rsp_valid,
    ing_rsp_hdr,
    ing_dw_valid,
    ing_dw_slot,
    ing_dw_data,
    dbuf_ing_ready,
    trk_merge_vec,
    ing_mw_valid,
    ing_mw_tid,
    ing_mw_data,
    ing_mw_mask,
    aio_ing_ready
);

  `include "vhn_msg.vh"

  input wire clk;
  input wire rst_n;

  // socket-side request and response channels, one lane per port
  input wire [NUM_PORTS-1:0] req_in_valid;
  input wire [NUM_PORTS*REQ_W-1:0] req_in_flit;
  output wire [NUM_PORTS-1:0] req_in_credit;
  input wire [NUM_PORTS-1:0] rsp_in_valid;
  input wire [NUM_PORTS*RSP_HDR_W-1:0] rsp_in_hdr;
  input wire [NUM_PORTS*LINE_BITS-1:0] rsp_in_data;
  input wire [NUM_PORTS*LINE_BYTES-1:0] rsp_in_mask;
  output wire [NUM_PORTS-1:0] rsp_in_credit;

  // control
  input wire rcfg_home_ready;
  input wire rcfg_arb_hold;
  input wire [NUM_PORTS-1:0] rcfg_port_req_en;

  // pool room for one more pick, counted by the tracker
  input wire trk_gen_ok;
  input wire trk_wb_ok;

  // picked request, cycle 1
  output wire ing_req_valid_s1;
  output wire [PORT_W-1:0] ing_req_port_s1;
  output wire [REQ_W-1:0] ing_req_flit_s1;

  // response headers, one lane per port; a data response shows here in the cycle its data is written
  output wire [NUM_PORTS-1:0] ing_rsp_valid;
  output wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;

  // probe-ack data and full-line write data into the entry's data slot
  output wire ing_dw_valid;
  output wire [HTAG_W-1:0] ing_dw_slot;
  output wire [LINE_BITS-1:0] ing_dw_data;
  input wire dbuf_ing_ready;

  // pulled write data for entries that merge, to atomics and I/O
  input wire [TRK_N-1:0] trk_merge_vec;
  output wire ing_mw_valid;
  output wire [HTAG_W-1:0] ing_mw_tid;
  output wire [LINE_BITS-1:0] ing_mw_data;
  output wire [LINE_BYTES-1:0] ing_mw_mask;
  input wire aio_ing_ready;

endmodule
