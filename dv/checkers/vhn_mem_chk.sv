module vhn_mem_chk #(
    parameter int WB_LINES = 64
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
    mem_wr_done_line,
    mem_err_valid,
    mem_err_code,
    mem_err_addr,
    ar_push,
    ar_pop,
    ar_full,
    ar_empty,
    rd_valid_s6_q,
    rd_hit_s6,
    rd_lline_s6_q,
    fill_push
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [AXI_ID_W-1:0] m_axi_arid;
  input logic [LOCAL_ADDR_W-1:0] m_axi_araddr;
  input logic [7:0] m_axi_arlen;
  input logic [2:0] m_axi_arsize;
  input logic [1:0] m_axi_arburst;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic [AXI_ID_W-1:0] m_axi_rid;
  input logic [LINE_BITS-1:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rlast;
  input logic m_axi_ruser;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [AXI_ID_W-1:0] m_axi_awid;
  input logic [LOCAL_ADDR_W-1:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [LINE_BITS-1:0] m_axi_wdata;
  input logic [LINE_BYTES-1:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_wuser;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [AXI_ID_W-1:0] m_axi_bid;
  input logic [1:0] m_axi_bresp;
  input logic trk_mrd_valid;
  input logic [HTAG_W-1:0] trk_mrd_tid;
  input logic [LOCAL_LINE_W-1:0] trk_mrd_lline;
  input logic mem_mrd_ready;
  input logic mem_mrd_done_valid;
  input logic [HTAG_W-1:0] mem_mrd_done_tid;
  input logic mem_mrd_done_poison;
  input logic mem_dw_valid;
  input logic [HTAG_W-1:0] mem_dw_slot;
  input logic [LINE_BITS-1:0] mem_dw_data;
  input logic dbuf_mem_wready;
  input logic dbuf_mem_wdropped;
  input logic trk_mwr_valid;
  input logic [HTAG_W-1:0] trk_mwr_tid;
  input logic [LOCAL_LINE_W-1:0] trk_mwr_lline;
  input logic trk_mwr_poison;
  input logic mem_mwr_ready;
  input logic mem_dr_valid;
  input logic [HTAG_W-1:0] mem_dr_slot;
  input logic dbuf_mem_rready;
  input logic dbuf_mem_rvalid;
  input logic [LINE_BITS-1:0] dbuf_mem_rdata;
  input logic trk_rsv_valid;
  input logic [HTAG_W-1:0] trk_rsv_tid;
  input logic mem_rsv_ready;
  input logic aio_mwr_valid;
  input logic [HTAG_W-1:0] aio_mwr_tid;
  input logic [LOCAL_LINE_W-1:0] aio_mwr_lline;
  input logic [LINE_BITS-1:0] aio_mwr_data;
  input logic aio_mwr_poison;
  input logic mem_aio_ready;
  input logic mem_wr_done_valid;
  input logic [HTAG_W-1:0] mem_wr_done_tid;
  input logic [$clog2(WB_LINES)-1:0] mem_wr_done_line;
  input logic mem_err_valid;
  input logic [3:0] mem_err_code;
  input logic [LINE_ADDR_W-1:0] mem_err_addr;
  input logic ar_push;
  input logic ar_pop;
  input logic ar_full;
  input logic ar_empty;
  input logic rd_valid_s6_q;
  input logic rd_hit_s6;
  input logic [LOCAL_LINE_W-1:0] rd_lline_s6_q;
  input logic fill_push;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire mrd_fire = trk_mrd_valid && mem_mrd_ready;
  wire mwr_fire = trk_mwr_valid && mem_mwr_ready;
  wire rsv_fire = trk_rsv_valid && mem_rsv_ready;
  wire aio_fire = aio_mwr_valid && mem_aio_ready;
  wire dw_fire = mem_dw_valid && dbuf_mem_wready;

  // a flop whose reset net starts low sees no falling edge in simulation and is cleared only by the
  // first clock edge, so the reset check starts after one edge in reset
  bit reset_seen_q = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;

  // nothing is accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen_q && !rst_n |-> !(mem_mrd_ready || mem_mwr_ready || mem_rsv_ready ||
      mem_aio_ready || m_axi_rready || m_axi_bready || m_axi_arvalid || m_axi_awvalid ||
      m_axi_wvalid || mem_dw_valid || mem_dr_valid));

  // handshakes this unit drives
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser}
  ));
  a_dw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) mem_dw_valid && !dbuf_mem_wready |=>
      mem_dw_valid && $stable(
      {mem_dw_slot, mem_dw_data}
  ));
  a_dr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) mem_dr_valid && !dbuf_mem_rready |=>
      mem_dr_valid && $stable(
      mem_dr_slot
  ));

  // handshakes driven toward this unit
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser}
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));
  a_mrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mrd_valid && !mem_mrd_ready |=>
      trk_mrd_valid && $stable(
      {trk_mrd_tid, trk_mrd_lline}
  ));
  a_mwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mwr_valid && !mem_mwr_ready |=>
      trk_mwr_valid && $stable(
      {trk_mwr_tid, trk_mwr_lline, trk_mwr_poison}
  ));
  a_rsv_hold :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rsv_valid && !mem_rsv_ready |=>
      trk_rsv_valid && $stable(
      trk_rsv_tid
  ));
  a_aio_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aio_mwr_valid && !mem_aio_ready |=>
      aio_mwr_valid && $stable(
      {aio_mwr_tid, aio_mwr_lline, aio_mwr_data, aio_mwr_poison}
  ));

  // one beat per line
  a_ar_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen == 8'd0 &&
      m_axi_arsize == AXI_SIZE_LINE && m_axi_arburst == AXI_BURST_INCR &&
      m_axi_araddr[LINE_OFF_W-1:0] == '0 && m_axi_arid[AXI_ID_W-1:HTAG_W] == '0);
  a_aw_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen == 8'd0 &&
      m_axi_awsize == AXI_SIZE_LINE && m_axi_awburst == AXI_BURST_INCR &&
      m_axi_awaddr[LINE_OFF_W-1:0] == '0 && int'(m_axi_awid) < WB_LINES);
  a_w_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast &&
      (&m_axi_wstrb));
  a_r_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rlast);

  // ids in flight on AXI
  logic [2**AXI_ID_W-1:0] ar_open_q;
  logic [2**AXI_ID_W-1:0] aw_open_q;
  logic [LOCAL_LINE_W-1:0] aw_line_q[2**AXI_ID_W];
  longint aw_time_q[2**AXI_ID_W];
  int aw_minus_w_q;
  longint now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_open_q <= '0;
      aw_open_q <= '0;
      aw_minus_w_q <= 0;
      now_q <= 0;
    end else begin
      now_q <= now_q + 1;
      if (ar_fire) ar_open_q[m_axi_arid] <= 1'b1;
      if (r_fire) ar_open_q[m_axi_rid] <= 1'b0;
      if (aw_fire) begin
        aw_open_q[m_axi_awid] <= 1'b1;
        aw_line_q[m_axi_awid] <= m_axi_awaddr[LOCAL_ADDR_W-1:LINE_OFF_W];
        aw_time_q[m_axi_awid] <= now_q;
      end
      if (b_fire) aw_open_q[m_axi_bid] <= 1'b0;
      aw_minus_w_q <= aw_minus_w_q + int'(aw_fire) - int'(w_fire);
    end
  end

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_open_q[m_axi_arid]);
  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> ar_open_q[m_axi_rid]);
  a_awid_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_open_q[m_axi_awid]);
  a_bid_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> aw_open_q[m_axi_bid]);
  // AW and W of a line leave through separate queues of 2 and 4 entries
  a_w_follows_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_minus_w_q >= -2 && aw_minus_w_q <= 4);

  // at most one write per line between its AW and its B
  logic aw_line_busy;
  always_comb begin
    aw_line_busy = 1'b0;
    for (int i = 0; i < 2 ** AXI_ID_W; i++) begin
      if (aw_open_q[i] && aw_line_q[i] == m_axi_awaddr[LOCAL_ADDR_W-1:LINE_OFF_W]) begin
        aw_line_busy = 1'b1;
      end
    end
  end
  a_one_write_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_line_busy);

  // a line is buffered from its performed write until the B of an AW sent after that write; a
  // write sent straight from the fill has its AW in the cycle its performed write is reported
  logic [LOCAL_LINE_W-1:0] wr_line_q[2**HTAG_W];
  longint performed_q[logic [LOCAL_LINE_W-1:0]];
  int performed_in_q[logic [LOCAL_LINE_W-1:0]];
  bit buffered_q[logic [LOCAL_LINE_W-1:0]];

  // a reset of the home empties the write buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      performed_q.delete();
      performed_in_q.delete();
      buffered_q.delete();
    end else begin
      if (mwr_fire) wr_line_q[trk_mwr_tid] <= trk_mwr_lline;
      if (aio_fire) wr_line_q[aio_mwr_tid] <= aio_mwr_lline;
      if (mem_wr_done_valid) begin
        performed_q[wr_line_q[mem_wr_done_tid]] = now_q;
        performed_in_q[wr_line_q[mem_wr_done_tid]] = int'(mem_wr_done_line);
        buffered_q[wr_line_q[mem_wr_done_tid]]  = 1'b1;
      end
      if (b_fire && aw_open_q[m_axi_bid] && performed_q.exists(aw_line_q[m_axi_bid])) begin
        if ((aw_time_q[m_axi_bid] > performed_q[aw_line_q[m_axi_bid]]) ||
            ((aw_time_q[m_axi_bid] == performed_q[aw_line_q[m_axi_bid]]) &&
             (int'(m_axi_bid) == performed_in_q[aw_line_q[m_axi_bid]]))) begin
          buffered_q[aw_line_q[m_axi_bid]] = 1'b0;
        end
      end
    end
  end

  logic ar_line_buffered;
  logic s6_miss_buffered;
  always_comb begin
    ar_line_buffered = buffered_q.exists(m_axi_araddr[LOCAL_ADDR_W-1:LINE_OFF_W]) &&
        buffered_q[m_axi_araddr[LOCAL_ADDR_W-1:LINE_OFF_W]];
    s6_miss_buffered = buffered_q.exists(rd_lline_s6_q) && buffered_q[rd_lline_s6_q];
  end
  a_no_read_of_buffered_line :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_line_buffered);
  a_buffered_line_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_s6_q && s6_miss_buffered |->
      rd_hit_s6);

  // every completion belongs to an open request
  logic [2**HTAG_W-1:0] rd_open_q;
  logic [2**HTAG_W-1:0] wr_open_q;
  logic [2**HTAG_W-1:0] rsv_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_open_q  <= '0;
      wr_open_q  <= '0;
      rsv_open_q <= '0;
    end else begin
      if (mrd_fire) rd_open_q[trk_mrd_tid] <= 1'b1;
      if (mem_mrd_done_valid) rd_open_q[mem_mrd_done_tid] <= 1'b0;
      if (mwr_fire) wr_open_q[trk_mwr_tid] <= 1'b1;
      if (aio_fire) wr_open_q[aio_mwr_tid] <= 1'b1;
      if (mem_wr_done_valid) wr_open_q[mem_wr_done_tid] <= 1'b0;
      if (rsv_fire) rsv_open_q[trk_rsv_tid] <= 1'b1;
      if (aio_fire) rsv_open_q[aio_mwr_tid] <= 1'b0;
    end
  end

  a_mrd_tid_free :
  assert property (@(posedge clk) disable iff (!rst_n) mrd_fire |-> !rd_open_q[trk_mrd_tid]);
  a_mrd_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) mem_mrd_done_valid |->
      rd_open_q[mem_mrd_done_tid]);
  a_dw_open :
  assert property (@(posedge clk) disable iff (!rst_n) mem_dw_valid |-> rd_open_q[mem_dw_slot]);
  a_wr_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wr_done_valid |->
      wr_open_q[mem_wr_done_tid]);
  a_merge_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) aio_mwr_valid |-> rsv_open_q[aio_mwr_tid]);
  a_rsv_once :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_fire |-> !rsv_open_q[trk_rsv_tid]);

  // a read completes the cycle after its data is written or dropped
  a_mrd_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n) dw_fire |=> mem_mrd_done_valid &&
      mem_mrd_done_tid == $past(
      mem_dw_slot
  ));
  a_mrd_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mem_mrd_done_valid |-> $past(dw_fire));

  // an idle read reaches AR two cycles after its transfer
  a_idle_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mrd_fire && ar_empty && !rd_valid_s6_q &&
      !$past(
      mrd_fire
  ) ##1 !rd_hit_s6 |=> m_axi_arvalid && m_axi_arid[HTAG_W-1:0] == $past(
      trk_mrd_tid, 2
  ));

  // AR queue
  a_ar_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_push && ar_full |-> ar_pop);
  a_ar_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) ar_pop |-> !ar_empty);

  // slot data follows an accepted read by the data-buffer latency
  a_slot_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fill_push == dbuf_mem_rvalid);

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n) mem_err_valid |->
      mem_err_code == ERR_AXI || mem_err_code == ERR_POISON);
  a_err_local :
  assert property (@(posedge clk) disable iff (!rst_n) mem_err_valid |->
      mem_err_addr[LINE_ADDR_W-1:LOCAL_LINE_W] == '0);

  wire unused_chk = ^{m_axi_rdata, mem_mrd_done_poison, dbuf_mem_wdropped, mem_dr_slot,
      dbuf_mem_rdata, mem_err_addr, trk_mwr_poison, aio_mwr_data, aio_mwr_poison, m_axi_wdata, m_axi_wuser,
      m_axi_bresp, m_axi_rresp, m_axi_ruser, mem_dw_data};

endmodule

bind vhn_mem vhn_mem_chk #(.WB_LINES(WB_LINES)) u_chk (.*);
