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
    mem_err_addr,
    mem_perf_event
);

  // the shared definitions cover every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  // write-buffer merge and forward, for the performance counters
  output wire [MEM_EVENT_W-1:0] mem_perf_event;

  localparam integer LINE_W = $clog2(WB_LINES);
  localparam integer TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;
  localparam integer AR_DEPTH = 4;
  localparam integer AR_PTR_W = 2;
  // every read holds a forwarding credit in cycle 6, so back-to-back forwards run at one in three
  localparam integer FWD_DEPTH = 2;
  localparam integer RBUF_DEPTH = 2;
  localparam integer REQ_DEPTH = 2;
  localparam integer FILL_DEPTH = 4;

  integer i;

  // ports accept nothing until the cycle after reset
  reg live_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // cycle 6: write-buffer match
  reg rd_valid_s6_q;
  reg [HTAG_W-1:0] rd_tid_s6_q;
  reg [LOCAL_LINE_W-1:0] rd_lline_s6_q;
  wire rd_hit_s6;
  wire [LINE_W-1:0] rd_line_s6;
  wire rd_poison_s6;

  reg fwd_valid_s7_q;
  reg [HTAG_W-1:0] fwd_tid_s7_q;
  reg [LINE_W-1:0] fwd_line_s7_q;
  reg fwd_poison_s7_q;
  reg fwd_valid_s8_q;
  reg [HTAG_W-1:0] fwd_tid_s8_q;
  reg fwd_poison_s8_q;
  wire [LINE_BITS-1:0] fwd_data_s8;

  wire ar_full;
  wire ar_empty;
  wire [2:0] ar_level;
  wire fwd_full;
  wire fwd_empty;
  wire [1:0] fwd_level;

  wire [2:0] fwd_inflight = {2'b00, rd_valid_s6_q} + {2'b00, fwd_valid_s7_q} +
      {2'b00, fwd_valid_s8_q} + {1'b0, fwd_level};
  assign mem_mrd_ready = live_q && (ar_level + {2'b00, rd_valid_s6_q} < AR_DEPTH[2:0]) &&
      (fwd_inflight < FWD_DEPTH[2:0]);

  wire mrd_go = trk_mrd_valid && mem_mrd_ready;
  wire ar_push = rd_valid_s6_q && !rd_hit_s6;
  wire fwd_go_s6 = rd_valid_s6_q && rd_hit_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s6_q <= 1'b0;
      rd_tid_s6_q <= {HTAG_W{1'b0}};
      rd_lline_s6_q <= {LOCAL_LINE_W{1'b0}};
      fwd_valid_s7_q <= 1'b0;
      fwd_tid_s7_q <= {HTAG_W{1'b0}};
      fwd_line_s7_q <= {LINE_W{1'b0}};
      fwd_poison_s7_q <= 1'b0;
      fwd_valid_s8_q <= 1'b0;
      fwd_tid_s8_q <= {HTAG_W{1'b0}};
      fwd_poison_s8_q <= 1'b0;
    end else begin
      rd_valid_s6_q <= mrd_go;
      if (mrd_go) begin
        rd_tid_s6_q   <= trk_mrd_tid;
        rd_lline_s6_q <= trk_mrd_lline;
      end
      fwd_valid_s7_q <= fwd_go_s6;
      if (fwd_go_s6) begin
        fwd_tid_s7_q <= rd_tid_s6_q;
        fwd_line_s7_q <= rd_line_s6;
        fwd_poison_s7_q <= rd_poison_s6;
      end
      fwd_valid_s8_q <= fwd_valid_s7_q;
      if (fwd_valid_s7_q) begin
        fwd_tid_s8_q <= fwd_tid_s7_q;
        fwd_poison_s8_q <= fwd_poison_s7_q;
      end
    end
  end

  // line address of every read sent to DRAM, for the error log
  reg [LOCAL_LINE_W-1:0] rd_lline_tab_q[0:TRK_N-1];
  always @(posedge clk) begin
    if (ar_push) begin
      rd_lline_tab_q[rd_tid_s6_q[TID_W-1:0]] <= rd_lline_s6_q;
    end
  end

  // cycle 7: AXI read address
  reg [AR_DEPTH-1:0] ar_valid_q;
  reg [HTAG_W-1:0] ar_tid_q[0:AR_DEPTH-1];
  reg [LOCAL_LINE_W-1:0] ar_lline_q[0:AR_DEPTH-1];
  reg [AR_PTR_W-1:0] ar_wr_ptr_q;
  reg [AR_PTR_W-1:0] ar_rd_ptr_q;
  reg [2:0] ar_count_q;

  assign ar_level = ar_count_q;
  assign ar_empty = (ar_count_q == 3'd0);
  assign ar_full  = (ar_count_q == AR_DEPTH[2:0]);
  wire ar_pop = m_axi_arvalid && m_axi_arready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q  <= {AR_DEPTH{1'b0}};
      ar_wr_ptr_q <= {AR_PTR_W{1'b0}};
      ar_rd_ptr_q <= {AR_PTR_W{1'b0}};
      ar_count_q  <= 3'd0;
    end else begin
      for (i = 0; i < AR_DEPTH; i = i + 1) begin
        if (ar_push && (ar_wr_ptr_q == i[AR_PTR_W-1:0])) begin
          ar_valid_q[i] <= 1'b1;
        end else if (ar_pop && (ar_rd_ptr_q == i[AR_PTR_W-1:0])) begin
          ar_valid_q[i] <= 1'b0;
        end
      end
      if (ar_push) begin
        ar_wr_ptr_q <= ar_wr_ptr_q + 1'b1;
      end
      if (ar_pop) begin
        ar_rd_ptr_q <= ar_rd_ptr_q + 1'b1;
      end
      ar_count_q <= ar_count_q + {2'b00, ar_push} - {2'b00, ar_pop};
    end
  end

  always @(posedge clk) begin
    if (ar_push) begin
      ar_tid_q[ar_wr_ptr_q]   <= rd_tid_s6_q;
      ar_lline_q[ar_wr_ptr_q] <= rd_lline_s6_q;
    end
  end

  assign m_axi_arvalid = !ar_empty;
  assign m_axi_arid = {{(AXI_ID_W - HTAG_W) {1'b0}}, ar_tid_q[ar_rd_ptr_q]};
  assign m_axi_araddr = {ar_lline_q[ar_rd_ptr_q], {LINE_OFF_W{1'b0}}};
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = AXI_SIZE_LINE;
  assign m_axi_arburst = AXI_BURST_INCR;

  // forwarded lines, read in cycle 7 and queued in cycle 8
  wire fwd_pop;
  wire [HTAG_W+LINE_BITS:0] fwd_head;
  vhn_fifo #(
      .WIDTH  (HTAG_W + 1 + LINE_BITS),
      .DEPTH  (FWD_DEPTH),
      .LEVEL_W(2)
  ) u_fwd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(fwd_valid_s8_q),
      .push_data({fwd_tid_s8_q, fwd_poison_s8_q, fwd_data_s8}),
      .pop(fwd_pop),
      .pop_data(fwd_head),
      .empty(fwd_empty),
      .full(fwd_full),
      .level(fwd_level)
  );

  // read data from DRAM
  reg r_err_q;
  reg [3:0] r_err_code_q;
  reg [LOCAL_LINE_W-1:0] r_err_lline_q;
  wire rbuf_full;
  wire rbuf_empty;
  wire [1:0] rbuf_level;
  wire rbuf_pop;
  wire [HTAG_W+LINE_BITS:0] rbuf_head;

  assign m_axi_rready = live_q && !rbuf_full && !r_err_q;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_resp_err = m_axi_rresp[1];
  wire r_poison = r_resp_err || m_axi_ruser;

  vhn_fifo #(
      .WIDTH  (HTAG_W + 1 + LINE_BITS),
      .DEPTH  (RBUF_DEPTH),
      .LEVEL_W(2)
  ) u_rbuf_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(r_fire),
      .push_data({m_axi_rid[HTAG_W-1:0], r_poison, m_axi_rdata}),
      .pop(rbuf_pop),
      .pop_data(rbuf_head),
      .empty(rbuf_empty),
      .full(rbuf_full),
      .level(rbuf_level)
  );

  // data buffer writes: DRAM data and forwarded lines take turns
  reg dw_hold_q;
  reg dw_sel_fwd_q;
  reg dw_fwd_first_q;
  wire dw_sel_fwd = dw_hold_q ? dw_sel_fwd_q : (!fwd_empty && (rbuf_empty || dw_fwd_first_q));
  wire [HTAG_W+LINE_BITS:0] dw_head = dw_sel_fwd ? fwd_head : rbuf_head;
  assign mem_dw_valid = dw_sel_fwd ? !fwd_empty : !rbuf_empty;
  assign mem_dw_slot  = dw_head[HTAG_W+LINE_BITS:LINE_BITS+1];
  assign mem_dw_data  = dw_head[LINE_BITS-1:0];
  wire dw_fire = mem_dw_valid && dbuf_mem_wready;
  assign fwd_pop  = dw_fire && dw_sel_fwd;
  assign rbuf_pop = dw_fire && !dw_sel_fwd;

  reg done_q;
  reg [HTAG_W-1:0] done_tid_q;
  reg done_poison_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_hold_q <= 1'b0;
      dw_sel_fwd_q <= 1'b0;
      dw_fwd_first_q <= 1'b0;
      done_q <= 1'b0;
      done_tid_q <= {HTAG_W{1'b0}};
      done_poison_q <= 1'b0;
    end else begin
      dw_hold_q <= mem_dw_valid && !dbuf_mem_wready;
      dw_sel_fwd_q <= dw_sel_fwd;
      if (dw_fire) begin
        dw_fwd_first_q <= !dw_sel_fwd;
      end
      done_q <= dw_fire;
      if (dw_fire) begin
        done_tid_q <= mem_dw_slot;
        done_poison_q <= dw_head[LINE_BITS];
      end
    end
  end

  assign mem_mrd_done_valid = done_q;
  assign mem_mrd_done_tid = done_tid_q;
  assign mem_mrd_done_poison = done_poison_q;

  // whole-slot writes: slot read, then the fill queue
  wire req_full;
  wire req_empty;
  wire [1:0] req_level;
  wire [HTAG_W+LOCAL_LINE_W:0] req_head;
  wire fill_full;
  wire fill_empty;
  wire [2:0] fill_level;
  wire fill_take;
  wire [HTAG_W+LOCAL_LINE_W+LINE_BITS:0] fill_head;

  reg [DBUF_RD_LAT-1:0] slot_rd_valid_q;
  reg [HTAG_W+LOCAL_LINE_W:0] slot_rd_meta_q[0:DBUF_RD_LAT-1];
  reg [2:0] slot_rd_count;
  always @(*) begin
    slot_rd_count = 3'd0;
    for (i = 0; i < DBUF_RD_LAT; i = i + 1) begin
      slot_rd_count = slot_rd_count + {2'b00, slot_rd_valid_q[i]};
    end
  end

  assign mem_mwr_ready = live_q && !req_full;
  wire mwr_go = trk_mwr_valid && mem_mwr_ready;
  assign mem_dr_valid = !req_empty && (fill_level + slot_rd_count < FILL_DEPTH[2:0]);
  assign mem_dr_slot  = req_head[HTAG_W+LOCAL_LINE_W:LOCAL_LINE_W+1];
  wire dr_fire = mem_dr_valid && dbuf_mem_rready;

  vhn_fifo #(
      .WIDTH  (HTAG_W + LOCAL_LINE_W + 1),
      .DEPTH  (REQ_DEPTH),
      .LEVEL_W(2)
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(mwr_go),
      .push_data({trk_mwr_tid, trk_mwr_lline, trk_mwr_poison}),
      .pop(dr_fire),
      .pop_data(req_head),
      .empty(req_empty),
      .full(req_full),
      .level(req_level)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_rd_valid_q <= {DBUF_RD_LAT{1'b0}};
    end else begin
      slot_rd_valid_q <= {slot_rd_valid_q[DBUF_RD_LAT-2:0], dr_fire};
    end
  end

  always @(posedge clk) begin
    slot_rd_meta_q[0] <= req_head;
    for (i = 1; i < DBUF_RD_LAT; i = i + 1) begin
      slot_rd_meta_q[i] <= slot_rd_meta_q[i-1];
    end
  end

  wire fill_push = slot_rd_valid_q[DBUF_RD_LAT-1];
  wire [HTAG_W+LOCAL_LINE_W:0] fill_meta = slot_rd_meta_q[DBUF_RD_LAT-1];

  vhn_fifo #(
      .WIDTH  (HTAG_W + LOCAL_LINE_W + 1 + LINE_BITS),
      .DEPTH  (FILL_DEPTH),
      .LEVEL_W(3)
  ) u_fill_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(fill_push),
      .push_data({fill_meta, dbuf_mem_rdata}),
      .pop(fill_take),
      .pop_data(fill_head),
      .empty(fill_empty),
      .full(fill_full),
      .level(fill_level)
  );

  // write buffer
  wire [HTAG_W-1:0] fill_tid = fill_head[HTAG_W+LOCAL_LINE_W+LINE_BITS:LOCAL_LINE_W+LINE_BITS+1];
  wire [LOCAL_LINE_W-1:0] fill_lline = fill_head[LOCAL_LINE_W+LINE_BITS:LINE_BITS+1];
  // a read still waiting for its AR handshake keeps writes of its line out of the buffer
  reg fill_hold;
  reg merge_hold;
  always @(*) begin
    fill_hold  = rd_valid_s6_q && (rd_lline_s6_q == fill_lline);
    merge_hold = rd_valid_s6_q && (rd_lline_s6_q == aio_mwr_lline);
    for (i = 0; i < AR_DEPTH; i = i + 1) begin
      if (ar_valid_q[i] && (ar_lline_q[i] == fill_lline)) begin
        fill_hold = 1'b1;
      end
      if (ar_valid_q[i] && (ar_lline_q[i] == aio_mwr_lline)) begin
        merge_hold = 1'b1;
      end
    end
  end

  wire b_hold;
  wire berr_valid;
  wire [LOCAL_LINE_W-1:0] berr_lline;

  wire wb_merge;

  vhn_mem_wbuf #(
      .WB_LINES(WB_LINES)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .wb_live(live_q),
      .rd_lline_s6(rd_lline_s6_q),
      .rd_hit_s6(rd_hit_s6),
      .rd_line_s6(rd_line_s6),
      .rd_poison_s6(rd_poison_s6),
      .fwd_valid_s7(fwd_valid_s7_q),
      .fwd_line_s7(fwd_line_s7_q),
      .fwd_data_s8(fwd_data_s8),
      .fill_valid(!fill_empty),
      .fill_tid(fill_tid),
      .fill_lline(fill_lline),
      .fill_poison(fill_head[LINE_BITS]),
      .fill_data(fill_head[LINE_BITS-1:0]),
      .fill_take(fill_take),
      .fill_hold(fill_hold),
      .rsv_valid(trk_rsv_valid),
      .rsv_tid(trk_rsv_tid),
      .rsv_ready(mem_rsv_ready),
      .aio_valid(aio_mwr_valid),
      .aio_tid(aio_mwr_tid),
      .aio_lline(aio_mwr_lline),
      .aio_data(aio_mwr_data),
      .aio_poison(aio_mwr_poison),
      .aio_ready(mem_aio_ready),
      .merge_hold(merge_hold),
      .wr_done_valid(mem_wr_done_valid),
      .wr_done_tid(mem_wr_done_tid),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .b_hold(b_hold),
      .berr_valid(berr_valid),
      .berr_lline(berr_lline),
      .merge_valid(wb_merge)
  );

  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = AXI_SIZE_LINE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_wstrb   = {LINE_BYTES{1'b1}};
  assign m_axi_wlast   = 1'b1;

  // error log events; a pending event holds its own channel
  reg b_err_q;
  reg [LOCAL_LINE_W-1:0] b_err_lline_q;
  reg err_b_first_q;
  wire err_sel_b = b_err_q && (!r_err_q || err_b_first_q);
  assign b_hold = b_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_err_q <= 1'b0;
      r_err_code_q <= ERR_NONE;
      r_err_lline_q <= {LOCAL_LINE_W{1'b0}};
      b_err_q <= 1'b0;
      b_err_lline_q <= {LOCAL_LINE_W{1'b0}};
      err_b_first_q <= 1'b0;
    end else begin
      if (r_fire && r_poison) begin
        r_err_q <= 1'b1;
        r_err_code_q <= r_resp_err ? ERR_AXI : ERR_POISON;
        r_err_lline_q <= rd_lline_tab_q[m_axi_rid[TID_W-1:0]];
      end else if (r_err_q && !err_sel_b) begin
        r_err_q <= 1'b0;
      end
      if (berr_valid) begin
        b_err_q <= 1'b1;
        b_err_lline_q <= berr_lline;
      end else if (err_sel_b) begin
        b_err_q <= 1'b0;
      end
      if (r_err_q && b_err_q) begin
        err_b_first_q <= !err_sel_b;
      end
    end
  end

  // every beat is the last; a dropped beat completes like a written one
  wire unused_mem = &{
    1'b0,
    m_axi_rid[AXI_ID_W-1:HTAG_W],
    m_axi_rresp[0],
    m_axi_rlast,
    dbuf_mem_wdropped,
    dbuf_mem_rvalid,
    ar_full,
    fwd_full,
    rbuf_level,
    req_level,
    fill_full
  };

  assign mem_err_valid = r_err_q || b_err_q;
  assign mem_err_code = err_sel_b ? ERR_AXI : r_err_code_q;
  assign mem_err_addr = {
    {(LINE_ADDR_W - LOCAL_LINE_W) {1'b0}}, err_sel_b ? b_err_lline_q : r_err_lline_q
  };

  // performance events
  assign mem_perf_event[MEM_EVENT_MERGE] = wb_merge;
  assign mem_perf_event[MEM_EVENT_FWD] = fwd_valid_s7_q;

endmodule
