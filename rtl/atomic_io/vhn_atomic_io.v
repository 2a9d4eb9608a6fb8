module vhn_atomic_io #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    ing_mw_valid,
    ing_mw_tid,
    ing_mw_data,
    ing_mw_mask,
    aio_ing_ready,
    aio_query_tid,
    trk_aio_lline,
    trk_aio_addr,
    trk_aio_opc,
    trk_aio_aop,
    trk_aio_asize,
    aio_dr_valid,
    aio_dr_slot,
    dbuf_aio_rready,
    dbuf_aio_rvalid,
    dbuf_aio_rdata,
    aio_mwr_valid,
    aio_mwr_tid,
    aio_mwr_lline,
    aio_mwr_data,
    aio_mwr_poison,
    mem_aio_ready,
    aio_done_valid,
    aio_done_tid
);

  `include "vhn_msg.vh"

  input wire clk;
  input wire rst_n;

  // pulled write data of partial writes and atomics
  input wire ing_mw_valid;
  input wire [HTAG_W-1:0] ing_mw_tid;
  input wire [LINE_BITS-1:0] ing_mw_data;
  input wire [LINE_BYTES-1:0] ing_mw_mask;
  output wire aio_ing_ready;

  // entry fields of the transaction being merged
  output wire [HTAG_W-1:0] aio_query_tid;
  input wire [LOCAL_LINE_W-1:0] trk_aio_lline;
  input wire [SYS_ADDR_W-1:0] trk_aio_addr;
  input wire [3:0] trk_aio_opc;
  input wire [REQ_AOP_W-1:0] trk_aio_aop;
  input wire trk_aio_asize;

  // old line from the slot, which keeps it as the atomic's response
  output wire aio_dr_valid;
  output wire [HTAG_W-1:0] aio_dr_slot;
  input wire dbuf_aio_rready;
  input wire dbuf_aio_rvalid;
  input wire [LINE_BITS-1:0] dbuf_aio_rdata;

  // merged line into the reserved write-buffer line
  output wire aio_mwr_valid;
  output wire [HTAG_W-1:0] aio_mwr_tid;
  output wire [LOCAL_LINE_W-1:0] aio_mwr_lline;
  output wire [LINE_BITS-1:0] aio_mwr_data;
  output wire aio_mwr_poison;
  input wire mem_aio_ready;

  output wire aio_done_valid;
  output wire [HTAG_W-1:0] aio_done_tid;

endmodule
