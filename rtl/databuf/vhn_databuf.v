module vhn_databuf #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    trk_alloc_valid,
    trk_alloc_tid,
    ing_dw_valid,
    ing_dw_slot,
    ing_dw_data,
    dbuf_ing_ready,
    mem_dw_valid,
    mem_dw_slot,
    mem_dw_data,
    dbuf_mem_wready,
    dbuf_mem_wdropped,
    egr_dr_valid,
    egr_dr_slot,
    dbuf_egr_rready,
    dbuf_egr_rvalid,
    dbuf_egr_rdata,
    mem_dr_valid,
    mem_dr_slot,
    dbuf_mem_rready,
    dbuf_mem_rvalid,
    dbuf_mem_rdata,
    aio_dr_valid,
    aio_dr_slot,
    dbuf_aio_rready,
    dbuf_aio_rvalid,
    dbuf_aio_rdata
);

  `include "vhn_msg.vh"

  input wire clk;
  input wire rst_n;

  // a new entry opens its slot; memory data may land until a socket's data does
  input wire trk_alloc_valid;
  input wire [HTAG_W-1:0] trk_alloc_tid;

  // socket data (probe-ack data or full-line write data)
  input wire ing_dw_valid;
  input wire [HTAG_W-1:0] ing_dw_slot;
  input wire [LINE_BITS-1:0] ing_dw_data;
  output wire dbuf_ing_ready;

  // memory read data or data forwarded from the write buffer; dropped once socket data has landed
  input wire mem_dw_valid;
  input wire [HTAG_W-1:0] mem_dw_slot;
  input wire [LINE_BITS-1:0] mem_dw_data;
  output wire dbuf_mem_wready;
  output wire dbuf_mem_wdropped;

  // readers; data follows an accepted read by exactly DBUF_RD_LAT cycles
  input wire egr_dr_valid;
  input wire [HTAG_W-1:0] egr_dr_slot;
  output wire dbuf_egr_rready;
  output wire dbuf_egr_rvalid;
  output wire [LINE_BITS-1:0] dbuf_egr_rdata;
  input wire mem_dr_valid;
  input wire [HTAG_W-1:0] mem_dr_slot;
  output wire dbuf_mem_rready;
  output wire dbuf_mem_rvalid;
  output wire [LINE_BITS-1:0] dbuf_mem_rdata;
  input wire aio_dr_valid;
  input wire [HTAG_W-1:0] aio_dr_slot;
  output wire dbuf_aio_rready;
  output wire dbuf_aio_rvalid;
  output wire [LINE_BITS-1:0] dbuf_aio_rdata;

endmodule
