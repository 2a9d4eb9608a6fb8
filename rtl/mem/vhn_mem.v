module vhn_mem #(
    parameter integer TRK_N = 128,
    parameter integer WB_LINES = 64
) (
    clk,
    rst_n,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_ruser,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wuser,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    trk_mrd_valid,
    trk_mrd_tid,
    trk_mrd_lline,
    mem_mrd_ready,
    mem_mrd_done_valid,
    mem_mrd_done_tid,
    mem_mrd_done_poison,
    mem_dw_valid,
    mem_dw_slot,
    mem_dw_data,
    dbuf_mem_wready,
    dbuf_mem_wdropped,
    trk_mwr_valid,
    trk_mwr_tid,
    trk_mwr_lline,
    trk_mwr_poison,
    mem_mwr_ready,
    mem_dr_valid,
    mem_dr_slot,
    dbuf_mem_rready,
    dbuf_mem_rvalid,
    dbuf_mem_rdata,
    trk_rsv_valid,
    trk_rsv_tid,
    mem_rsv_ready,
    aio_mwr_valid,
    aio_mwr_tid,
    aio_mwr_lline,
    aio_mwr_data,
    aio_mwr_poison,
    mem_aio_ready,
    mem_wr_done_valid,
    mem_wr_done_tid,
    mem_err_valid,
    mem_err_code,
    mem_err_addr
);

  `include "vhn_msg.vh"
  `include "vhn_regs.vh"

  input wire clk;
  input wire rst_n;

  // AXI4 master, one beat per line
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [AXI_ID_W-1:0] m_axi_arid;
  output wire [LOCAL_ADDR_W-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [LINE_BITS-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_ruser;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [LOCAL_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [LINE_BITS-1:0] m_axi_wdata;
  output wire [LINE_BYTES-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wuser;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;

  // reads from the tracker, answered into the entry's data slot
  input wire trk_mrd_valid;
  input wire [HTAG_W-1:0] trk_mrd_tid;
  input wire [LOCAL_LINE_W-1:0] trk_mrd_lline;
  output wire mem_mrd_ready;
  output wire mem_mrd_done_valid;
  output wire [HTAG_W-1:0] mem_mrd_done_tid;
  output wire mem_mrd_done_poison;
  output wire mem_dw_valid;
  output wire [HTAG_W-1:0] mem_dw_slot;
  output wire [LINE_BITS-1:0] mem_dw_data;
  input wire dbuf_mem_wready;
  input wire dbuf_mem_wdropped;

  // whole-slot writes from the tracker
  input wire trk_mwr_valid;
  input wire [HTAG_W-1:0] trk_mwr_tid;
  input wire [LOCAL_LINE_W-1:0] trk_mwr_lline;
  input wire trk_mwr_poison;
  output wire mem_mwr_ready;
  output wire mem_dr_valid;
  output wire [HTAG_W-1:0] mem_dr_slot;
  input wire dbuf_mem_rready;
  input wire dbuf_mem_rvalid;
  input wire [LINE_BITS-1:0] dbuf_mem_rdata;

  // write-buffer reservations and merged lines from atomics and I/O
  input wire trk_rsv_valid;
  input wire [HTAG_W-1:0] trk_rsv_tid;
  output wire mem_rsv_ready;
  input wire aio_mwr_valid;
  input wire [HTAG_W-1:0] aio_mwr_tid;
  input wire [LOCAL_LINE_W-1:0] aio_mwr_lline;
  input wire [LINE_BITS-1:0] aio_mwr_data;
  input wire aio_mwr_poison;
  output wire mem_aio_ready;

  // a write is performed once its line is in the write buffer
  output wire mem_wr_done_valid;
  output wire [HTAG_W-1:0] mem_wr_done_tid;

  output wire mem_err_valid;
  output wire [3:0] mem_err_code;
  output wire [LINE_ADDR_W-1:0] mem_err_addr;

endmodule
