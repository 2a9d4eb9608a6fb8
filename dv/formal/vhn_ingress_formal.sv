module vhn_ingress_formal (
    clk,
    rst_n,
    req_in_valid,
    req_in_flit,
    rsp_in_valid,
    rsp_in_hdr,
    rcfg_home_ready,
    rcfg_arb_hold,
    rcfg_port_req_en,
    trk_gen_ok,
    trk_wb_ok,
    dbuf_ing_ready,
    trk_merge_vec,
    aio_ing_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TRK_N = 8;
  localparam integer COUNT_W = 6;

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] req_in_valid;
  input logic [NUM_PORTS*REQ_W-1:0] req_in_flit;
  input logic [NUM_PORTS-1:0] rsp_in_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] rsp_in_hdr;
  input logic rcfg_home_ready;
  input logic rcfg_arb_hold;
  input logic [NUM_PORTS-1:0] rcfg_port_req_en;
  input logic trk_gen_ok;
  input logic trk_wb_ok;
  input logic dbuf_ing_ready;
  input logic [TRK_N-1:0] trk_merge_vec;
  input logic aio_ing_ready;

  // line data and masks take no part in flow control
  wire [NUM_PORTS*LINE_BITS-1:0] rsp_in_data = '0;
  wire [NUM_PORTS*LINE_BYTES-1:0] rsp_in_mask = '0;

  logic [NUM_PORTS-1:0] req_in_credit;
  logic [NUM_PORTS-1:0] rsp_in_credit;
  logic ing_req_valid_s1;
  logic [PORT_W-1:0] ing_req_port_s1;
  logic [REQ_W-1:0] ing_req_flit_s1;
  logic [NUM_PORTS-1:0] ing_rsp_valid;
  logic [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  logic ing_dw_valid;
  logic [HTAG_W-1:0] ing_dw_slot;
  logic [LINE_BITS-1:0] ing_dw_data;
  logic ing_mw_valid;
  logic [HTAG_W-1:0] ing_mw_tid;
  logic [LINE_BITS-1:0] ing_mw_data;
  logic [LINE_BYTES-1:0] ing_mw_mask;

  vhn_ingress #(
      .TRK_N(TRK_N)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_in_valid    (req_in_valid),
      .req_in_flit     (req_in_flit),
      .req_in_credit   (req_in_credit),
      .rsp_in_valid    (rsp_in_valid),
      .rsp_in_hdr      (rsp_in_hdr),
      .rsp_in_data     (rsp_in_data),
      .rsp_in_mask     (rsp_in_mask),
      .rsp_in_credit   (rsp_in_credit),
      .rcfg_home_ready (rcfg_home_ready),
      .rcfg_arb_hold   (rcfg_arb_hold),
      .rcfg_port_req_en(rcfg_port_req_en),
      .trk_gen_ok      (trk_gen_ok),
      .trk_wb_ok       (trk_wb_ok),
      .ing_req_valid_s1(ing_req_valid_s1),
      .ing_req_port_s1 (ing_req_port_s1),
      .ing_req_flit_s1 (ing_req_flit_s1),
      .ing_rsp_valid   (ing_rsp_valid),
      .ing_rsp_hdr     (ing_rsp_hdr),
      .ing_dw_valid    (ing_dw_valid),
      .ing_dw_slot     (ing_dw_slot),
      .ing_dw_data     (ing_dw_data),
      .dbuf_ing_ready  (dbuf_ing_ready),
      .trk_merge_vec   (trk_merge_vec),
      .ing_mw_valid    (ing_mw_valid),
      .ing_mw_tid      (ing_mw_tid),
      .ing_mw_data     (ing_mw_data),
      .ing_mw_mask     (ing_mw_mask),
      .aio_ing_ready   (aio_ing_ready),
      .ras_port_lost   ('0),
      .trk_wr_open     ('1),
      .prb_ack_open    ('1),
      .ing_rsp_idle    ()
  );

  `include "vhn_formal_reset.svh"

  localparam integer RSP_LEVEL_W = $clog2(RSP_BUF_DEPTH + 1);
  localparam integer RSP_PTR_W = $clog2(RSP_BUF_DEPTH);

  // home side state shared by the ports
  wire live_q = dut.live_q;

  always_comb begin
    if (check && !live_q) assert (!dut.req_valid_s1_q && !dut.out_valid_q);
  end

  // reachability of full buffers and of the row RAM
  always_comb begin
    if (check) begin
      cover (g_port[0].req_level == REQ_BUF_DEPTH);
      cover (g_port[1].hdr_level == RSP_BUF_DEPTH && g_port[1].line_level >= 4);
      cover (g_port[2].rsp_out_here && g_port[2].rsp_credit_q == RSP_BUF_DEPTH);
    end
  end

  // socket side: credit counters and the flits each port holds in the home
  genvar p;
  for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
    logic [COUNT_W-1:0] req_credit_q;
    logic [COUNT_W-1:0] rsp_credit_q;
    logic [COUNT_W-1:0] req_held_q;
    logic [COUNT_W-1:0] rsp_held_q;
    wire req_out = ing_req_valid_s1 && (ing_req_port_s1 == p);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_credit_q <= '0;
        rsp_credit_q <= '0;
        req_held_q   <= '0;
        rsp_held_q   <= '0;
      end else if (!rcfg_home_ready) begin
        req_credit_q <= '0;
        rsp_credit_q <= '0;
        req_held_q   <= '0;
        rsp_held_q   <= '0;
      end else begin
        req_credit_q <= req_credit_q + COUNT_W'(req_in_credit[p]) - COUNT_W'(req_in_valid[p]);
        rsp_credit_q <= rsp_credit_q + COUNT_W'(rsp_in_credit[p]) - COUNT_W'(rsp_in_valid[p]);
        req_held_q   <= req_held_q + COUNT_W'(req_in_valid[p]) - COUNT_W'(req_out);
        rsp_held_q   <= rsp_held_q + COUNT_W'(rsp_in_valid[p]) - COUNT_W'(ing_rsp_valid[p]);
      end
    end

    // a socket sends only against a credit, and only while the home is ready
    always_comb begin
      if (req_in_valid[p]) assume (rcfg_home_ready && req_credit_q != '0);
      if (rsp_in_valid[p]) assume (rcfg_home_ready && rsp_credit_q != '0);
    end

    // credit loop of the request buffer
    wire [$clog2(REQ_BUF_DEPTH+1)-1:0] req_level = dut.g_req[p].u_buf.level_q;
    wire [$clog2(REQ_BUF_DEPTH+1)-1:0] req_owed = dut.g_credit[p].req_owed_q;
    wire req_returning = dut.g_credit[p].req_credit_q;
    wire req_picked = dut.req_valid_s1_q && (dut.req_port_s1_q == p);
    wire req_drop = dut.req_push[p] && dut.req_full[p] && !dut.req_pop[p];

    always_comb begin
      if (check) begin
        assert (int'(req_credit_q) + int'(req_held_q) <= REQ_BUF_DEPTH);
        assert (!req_drop);
        assert (int'(req_level) <= REQ_BUF_DEPTH);
        assert (int'(req_owed) <= REQ_BUF_DEPTH);
        assert (!live_q || int'(req_credit_q) + int'(req_level) + int'(req_owed)
            + int'(req_returning) == REQ_BUF_DEPTH);
        assert (!live_q || int'(req_held_q) == int'(req_level) + int'(req_picked));
        assert (!live_q || !req_picked || int'(req_owed) + int'(req_returning) != 0);
        assert (live_q || (req_credit_q == '0 && req_held_q == '0 && !req_returning));
      end
    end

    // credit loop of the response buffer; the line register holds one flit past it
    wire [RSP_LEVEL_W-1:0] hdr_level = dut.g_rsp[p].u_buf.u_hdr.level_q;
    wire [RSP_PTR_W-1:0] hdr_rd_ptr = dut.g_rsp[p].u_buf.u_hdr.rd_ptr_q;
    wire [RSP_PTR_W-1:0] hdr_wr_ptr = dut.g_rsp[p].u_buf.u_hdr.wr_ptr_q;
    wire [RSP_HDR_W-1:0] hdr_head = dut.g_rsp[p].u_buf.u_hdr.g_head.head_q;
    wire [RSP_HDR_W-1:0] hdr_at_rd_ptr = dut.g_rsp[p].u_buf.u_hdr.slot_q[hdr_rd_ptr];
    wire [RSP_LEVEL_W-1:0] rsp_owed = dut.g_credit[p].rsp_owed_q;
    wire rsp_returning = dut.g_credit[p].rsp_credit_q;
    wire rsp_out_here = dut.out_valid_q && (dut.out_port_q == p);
    wire hdr_drop = dut.g_rsp[p].u_buf.u_hdr.push && dut.g_rsp[p].u_buf.u_hdr.full
        && !dut.g_rsp[p].u_buf.u_hdr.pop;
    wire [RSP_LEVEL_W-1:0] line_level = dut.g_rsp[p].u_buf.u_line.level_q;
    wire [RSP_PTR_W-1:0] line_rd_ptr = dut.g_rsp[p].u_buf.u_line.rd_ptr_q;
    wire [RSP_PTR_W-1:0] line_wr_ptr = dut.g_rsp[p].u_buf.u_line.wr_ptr_q;
    wire line_drop = dut.g_rsp[p].u_buf.u_line.push && dut.g_rsp[p].u_buf.u_line.full
        && !dut.g_rsp[p].u_buf.u_line.pop;

    // headers with a line, counted in the header buffer's storage
    logic [RSP_LEVEL_W-1:0] data_headers;
    logic [RSP_PTR_W-1:0] slot;

    always_comb begin
      data_headers = '0;
      for (int k = 0; k < RSP_BUF_DEPTH; k++) begin
        slot = RSP_PTR_W'((int'(hdr_rd_ptr) + k) % RSP_BUF_DEPTH);
        if (k < int'(hdr_level) && dut.g_rsp[p].u_buf.u_hdr.slot_q[slot][RSP_DATA_BIT]) begin
          data_headers = data_headers + 1'b1;
        end
      end
    end

    always_comb begin
      if (check) begin
        assert (int'(rsp_credit_q) + int'(rsp_held_q) <= RSP_BUF_DEPTH + 1);
        assert (!hdr_drop);
        assert (!line_drop);
        assert (int'(hdr_level) <= RSP_BUF_DEPTH);
        assert (int'(rsp_owed) <= RSP_BUF_DEPTH);
        assert (int'(hdr_wr_ptr) == (int'(hdr_rd_ptr) + int'(hdr_level)) % RSP_BUF_DEPTH);
        assert (int'(line_wr_ptr) == (int'(line_rd_ptr) + int'(line_level)) % RSP_BUF_DEPTH);
        assert (int'(hdr_rd_ptr) < RSP_BUF_DEPTH && int'(line_rd_ptr) < RSP_BUF_DEPTH);
        assert (!live_q || int'(rsp_credit_q) + int'(hdr_level) + int'(rsp_owed)
            + int'(rsp_returning) == RSP_BUF_DEPTH);
        assert (!live_q || int'(rsp_held_q) == int'(hdr_level) + int'(rsp_out_here));
        assert (live_q || (rsp_credit_q == '0 && rsp_held_q == '0 && !rsp_returning));
        assert (hdr_level == '0 || hdr_head == hdr_at_rd_ptr);
        assert (line_level == data_headers);
        assert (!(dut.live && dut.rsp_head_valid[p] && dut.rsp_head_hdr[p*RSP_HDR_W+RSP_DATA_BIT])
            || dut.line_req[p]);
      end
    end
  end

endmodule
