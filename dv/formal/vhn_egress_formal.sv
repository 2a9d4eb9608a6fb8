module vhn_egress_formal (
    clk,
    rst_n,
    rcfg_home_ready,
    prb_out_credit,
    rsp_out_credit,
    prb_link_free,
    rsp_link_free,
    prb_link_depth,
    rsp_link_depth,
    prb_egr_valid,
    prb_egr_flit,
    trk_rsp_valid,
    trk_rsp_port,
    trk_rsp_hdr,
    trk_pull_valid,
    trk_pull_port,
    trk_pull_hdr,
    dbuf_egr_rready,
    dbuf_egr_rvalid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // a link grants at most this many credits per channel
  localparam integer LINK_CREDITS = 31;
  localparam integer COUNT_W = 6;

  input logic clk;
  input logic rst_n;
  input logic rcfg_home_ready;
  input logic [NUM_PORTS-1:0] prb_out_credit;
  input logic [NUM_PORTS-1:0] rsp_out_credit;
  input logic [NUM_PORTS-1:0] prb_link_free;
  input logic [NUM_PORTS-1:0] rsp_link_free;
  input logic [NUM_PORTS*COUNT_W-1:0] prb_link_depth;
  input logic [NUM_PORTS*COUNT_W-1:0] rsp_link_depth;
  input logic [NUM_PORTS-1:0] prb_egr_valid;
  input logic [PRB_W-1:0] prb_egr_flit;
  input logic trk_rsp_valid;
  input logic [PORT_W-1:0] trk_rsp_port;
  input logic [RSP_HDR_W-1:0] trk_rsp_hdr;
  input logic trk_pull_valid;
  input logic [PORT_W-1:0] trk_pull_port;
  input logic [RSP_HDR_W-1:0] trk_pull_hdr;
  input logic dbuf_egr_rready;
  input logic dbuf_egr_rvalid;

  // line data takes no part in flow control
  wire [LINE_BITS-1:0] dbuf_egr_rdata = '0;

  logic [NUM_PORTS-1:0] prb_out_valid;
  logic [NUM_PORTS*PRB_W-1:0] prb_out_flit;
  logic [NUM_PORTS-1:0] rsp_out_valid;
  logic [NUM_PORTS*RSP_HDR_W-1:0] rsp_out_hdr;
  logic [NUM_PORTS*LINE_BITS-1:0] rsp_out_data;
  logic [NUM_PORTS-1:0] egr_prb_ready;
  logic [NUM_PORTS-1:0] egr_rsp_ready;
  logic [NUM_PORTS-1:0] egr_rsp_ready_both;
  logic egr_dr_valid;
  logic [HTAG_W-1:0] egr_dr_slot;

  vhn_egress dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rcfg_home_ready(rcfg_home_ready),
      .prb_out_valid  (prb_out_valid),
      .prb_out_flit   (prb_out_flit),
      .prb_out_credit (prb_out_credit),
      .rsp_out_valid  (rsp_out_valid),
      .rsp_out_hdr    (rsp_out_hdr),
      .rsp_out_data   (rsp_out_data),
      .rsp_out_credit (rsp_out_credit),
      .prb_egr_valid  (prb_egr_valid),
      .prb_egr_flit   (prb_egr_flit),
      .egr_prb_ready  (egr_prb_ready),
      .trk_rsp_valid  (trk_rsp_valid),
      .trk_rsp_port   (trk_rsp_port),
      .trk_rsp_hdr    (trk_rsp_hdr),
      .egr_rsp_ready  (egr_rsp_ready),
      .egr_dr_valid   (egr_dr_valid),
      .egr_dr_slot    (egr_dr_slot),
      .dbuf_egr_rready(dbuf_egr_rready),
      .dbuf_egr_rvalid(dbuf_egr_rvalid),
      .dbuf_egr_rdata (dbuf_egr_rdata),
      .ras_port_lost  ('0),
      .sync_flood_req (1'b0),
      .egr_credit_wait(),
      .egr_prb_held   (),
      .trk_pull_valid (trk_pull_valid),
      .trk_pull_port  (trk_pull_port),
      .trk_pull_hdr   (trk_pull_hdr),
      .egr_rsp_ready_both(egr_rsp_ready_both)
  );

  `include "vhn_formal_reset.svh"

  // each link has a buffer of its own depth per channel, granted once home_ready is high
  logic [NUM_PORTS*COUNT_W-1:0] prb_link_depth_q;
  logic [NUM_PORTS*COUNT_W-1:0] rsp_link_depth_q;

  always_ff @(posedge clk) begin
    prb_link_depth_q <= prb_link_depth;
    rsp_link_depth_q <= rsp_link_depth;
  end

  always_comb begin
    if (!first_q) assume (prb_link_depth == prb_link_depth_q && rsp_link_depth == rsp_link_depth_q);
  end

  // reachability of a full link buffer and of a send on the last credit
  always_comb begin
    if (check) begin
      cover (g_port[0].prb_used_q == g_port[0].prb_depth && g_port[0].prb_depth >= 3);
      cover (rsp_out_valid[1] && g_port[1].rsp_credit_q == 1 && g_port[1].rsp_depth >= 2);
    end
  end

  genvar p;
  for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
    wire  [COUNT_W-1:0] prb_depth = prb_link_depth[p*COUNT_W+:COUNT_W];
    wire  [COUNT_W-1:0] rsp_depth = rsp_link_depth[p*COUNT_W+:COUNT_W];
    logic [COUNT_W-1:0] prb_spare_q;
    logic [COUNT_W-1:0] rsp_spare_q;
    logic [COUNT_W-1:0] prb_used_q;
    logic [COUNT_W-1:0] rsp_used_q;
    logic [COUNT_W-1:0] prb_credit_q;
    logic [COUNT_W-1:0] rsp_credit_q;

    always_comb begin
      assume (prb_depth != '0 && int'(prb_depth) <= LINK_CREDITS);
      assume (rsp_depth != '0 && int'(rsp_depth) <= LINK_CREDITS);
      if (prb_out_credit[p]) assume (rcfg_home_ready && prb_spare_q != '0);
      if (rsp_out_credit[p]) assume (rcfg_home_ready && rsp_spare_q != '0);
      if (prb_link_free[p]) assume (prb_used_q != '0);
      if (rsp_link_free[p]) assume (rsp_used_q != '0);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !rcfg_home_ready) begin
        prb_spare_q  <= prb_depth;
        rsp_spare_q  <= rsp_depth;
        prb_used_q   <= '0;
        rsp_used_q   <= '0;
        prb_credit_q <= '0;
        rsp_credit_q <= '0;
      end else begin
        prb_spare_q  <= prb_spare_q + COUNT_W'(prb_link_free[p]) - COUNT_W'(prb_out_credit[p]);
        rsp_spare_q  <= rsp_spare_q + COUNT_W'(rsp_link_free[p]) - COUNT_W'(rsp_out_credit[p]);
        prb_used_q   <= prb_used_q + COUNT_W'(prb_out_valid[p]) - COUNT_W'(prb_link_free[p]);
        rsp_used_q   <= rsp_used_q + COUNT_W'(rsp_out_valid[p]) - COUNT_W'(rsp_link_free[p]);
        prb_credit_q <= prb_credit_q + COUNT_W'(prb_out_credit[p]) - COUNT_W'(prb_out_valid[p]);
        rsp_credit_q <= rsp_credit_q + COUNT_W'(rsp_out_credit[p]) - COUNT_W'(rsp_out_valid[p]);
      end
    end

    // the home's own counter plus the flit in its output register is the link's count
    wire [COUNT_W-1:0] prb_counter = dut.g_prb[p].credit_q;
    wire [COUNT_W-1:0] rsp_counter = dut.g_rsp[p].credit_q;
    wire prb_in_flight = dut.prb_out_valid_q[p];
    wire rsp_in_flight = dut.rsp_out_valid_q[p];

    always_comb begin
      if (check) begin
        if (prb_out_valid[p]) assert (prb_credit_q != '0);
        if (rsp_out_valid[p]) assert (rsp_credit_q != '0);
        assert (int'(prb_credit_q) <= LINK_CREDITS);
        assert (int'(rsp_credit_q) <= LINK_CREDITS);
        assert (int'(prb_counter) + int'(prb_in_flight) == int'(prb_credit_q));
        assert (int'(rsp_counter) + int'(rsp_in_flight) == int'(rsp_credit_q));
        assert (int'(prb_used_q) <= int'(prb_depth));
        assert (int'(rsp_used_q) <= int'(rsp_depth));
        assert (int'(prb_spare_q) + int'(prb_used_q) + int'(prb_credit_q) == int'(prb_depth));
        assert (int'(rsp_spare_q) + int'(rsp_used_q) + int'(rsp_credit_q) == int'(rsp_depth));
      end
    end
  end

endmodule
