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
    aio_ing_ready,
    ras_port_lost,
    trk_wr_open,
    prb_ack_open,
    ing_rsp_idle,
    ing_req_stall,
    ing_req_empty
);

  // the shared definitions hold more names than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  // a lost port's requests are drained and its later responses dropped, and a line is written
  // only where its header is expected
  input wire [NUM_PORTS-1:0] ras_port_lost;
  input wire [NUM_PORTS-1:0] trk_wr_open;
  input wire [NUM_PORTS-1:0] prb_ack_open;

  // the port's responses received so far have all been passed on
  output wire [NUM_PORTS-1:0] ing_rsp_idle;

  // a REQ buffer holds a request and none is picked
  output wire ing_req_stall;

  // REQ buffers that hold no request, for a socket removal
  output wire [NUM_PORTS-1:0] ing_req_empty;

  localparam integer REQ_LEVEL_W = $clog2(REQ_BUF_DEPTH + 1);
  localparam integer RSP_LEVEL_W = $clog2(RSP_BUF_DEPTH + 1);
  localparam integer TAG_SPACE = 1 << HTAG_W;

  // home readiness
  reg  live_q;
  wire all_empty;
  wire live = live_q && rcfg_home_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= rcfg_home_ready && (live_q || all_empty);
    end
  end

  // request buffers
  wire [NUM_PORTS-1:0] req_push;
  wire [NUM_PORTS-1:0] req_pop;
  wire [NUM_PORTS-1:0] req_empty;

  assign ing_req_empty = req_empty;
  wire [NUM_PORTS-1:0] req_full;
  wire [NUM_PORTS*REQ_W-1:0] req_head;
  wire [NUM_PORTS-1:0] req_eligible;
  wire [NUM_PORTS-1:0] req_grant;
  wire [NUM_PORTS-1:0] req_drain = {NUM_PORTS{live}} & ras_port_lost & ~req_empty;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_req
      wire [REQ_LEVEL_W-1:0] level;
      wire [REQ_OPC_W-1:0] opc = req_head[p*REQ_W+REQ_OPC_LSB+:REQ_OPC_W];
      wire pool_ok = trk_gen_ok || (trk_wb_ok && (opc == REQ_WRITEBACK));

      assign req_push[p] = req_in_valid[p] && live;
      assign req_pop[p] = req_grant[p] || req_drain[p] || (!live && !req_empty[p]);
      assign req_eligible[p] = live && !req_empty[p] && rcfg_port_req_en[p] && !rcfg_arb_hold
          && pool_ok && !ras_port_lost[p];

      vhn_fifo #(
          .WIDTH  (REQ_W),
          .DEPTH  (REQ_BUF_DEPTH),
          .LEVEL_W(REQ_LEVEL_W)
      ) u_buf (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (req_push[p]),
          .push_data(req_in_flit[p*REQ_W+:REQ_W]),
          .pop      (req_pop[p]),
          .pop_data (req_head[p*REQ_W+:REQ_W]),
          .empty    (req_empty[p]),
          .full     (req_full[p]),
          .level    (level)
      );

      wire unused_level = ^{req_full[p], level};
    end
  endgenerate

  assign ing_req_stall = live && !(&req_empty) && !(|req_eligible);

  // request pick, cycle 1
  vhn_rr_arb #(
      .N(NUM_PORTS)
  ) u_req_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_eligible),
      .advance(1'b1),
      .grant  (req_grant)
  );

  reg [REQ_W-1:0] pick_flit;
  reg [PORT_W-1:0] pick_port;
  integer i;

  always @(*) begin
    pick_flit = {REQ_W{1'b0}};
    pick_port = {PORT_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      pick_flit = pick_flit | ({REQ_W{req_grant[i]}} & req_head[i*REQ_W+:REQ_W]);
      pick_port = pick_port | ({PORT_W{req_grant[i]}} & i[PORT_W-1:0]);
    end
  end

  reg req_valid_s1_q;
  reg [PORT_W-1:0] req_port_s1_q;
  reg [REQ_W-1:0] req_flit_s1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1_q <= 1'b0;
      req_port_s1_q  <= {PORT_W{1'b0}};
    end else begin
      req_valid_s1_q <= |req_eligible;
      if (|req_eligible) begin
        req_port_s1_q <= pick_port;
      end
    end
  end

  always @(posedge clk) begin
    if (|req_eligible) begin
      req_flit_s1_q <= pick_flit;
    end
  end

  assign ing_req_valid_s1 = req_valid_s1_q;
  assign ing_req_port_s1  = req_port_s1_q;
  assign ing_req_flit_s1  = req_flit_s1_q;

  // response buffers
  reg out_valid_q;
  reg [PORT_W-1:0] out_port_q;
  wire out_fire;
  wire [NUM_PORTS-1:0] rsp_pop;
  wire [NUM_PORTS-1:0] rsp_empty;
  wire [NUM_PORTS-1:0] rsp_head_valid;
  wire [NUM_PORTS*RSP_HDR_W-1:0] rsp_head_hdr;
  wire [NUM_PORTS*LINE_BITS-1:0] rsp_line_data;
  wire [NUM_PORTS*LINE_BYTES-1:0] rsp_line_mask;
  wire [NUM_PORTS-1:0] plain_go;
  wire [NUM_PORTS-1:0] line_req;
  wire [NUM_PORTS-1:0] line_grant;
  wire [NUM_PORTS-1:0] line_take;
  wire [NUM_PORTS-1:0] rsp_drop = {NUM_PORTS{live}} & ras_port_lost & rsp_in_valid;
  reg [RSP_HDR_W-1:0] out_hdr_q;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_rsp
      wire [RSP_HDR_W-1:0] head_hdr = rsp_head_hdr[p*RSP_HDR_W+:RSP_HDR_W];
      wire out_here = out_valid_q && (out_port_q == p);

      vhn_ingress_rsp_buf u_buf (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (!live),
          .push      (rsp_in_valid[p] && live && !ras_port_lost[p]),
          .push_hdr  (rsp_in_hdr[p*RSP_HDR_W+:RSP_HDR_W]),
          .push_data (rsp_in_data[p*LINE_BITS+:LINE_BITS]),
          .push_mask (rsp_in_mask[p*LINE_BYTES+:LINE_BYTES]),
          .pop       (rsp_pop[p]),
          .head_valid(rsp_head_valid[p]),
          .head_hdr  (rsp_head_hdr[p*RSP_HDR_W+:RSP_HDR_W]),
          .head_data (rsp_line_data[p*LINE_BITS+:LINE_BITS]),
          .head_mask (rsp_line_mask[p*LINE_BYTES+:LINE_BYTES]),
          .empty     (rsp_empty[p])
      );

      // a plain header waits while a line of its own port is in the output register, which keeps
      // the port's order and one header per lane
      assign plain_go[p] = live && rsp_head_valid[p] && !head_hdr[RSP_DATA_BIT] && !out_here;
      assign line_req[p] = live && rsp_head_valid[p] && head_hdr[RSP_DATA_BIT];
      assign rsp_pop[p] = plain_go[p] || line_take[p];
      assign ing_rsp_idle[p] = rsp_empty[p] && !out_here;

      assign ing_rsp_valid[p] = plain_go[p] || (out_fire && (out_port_q == p));
      assign ing_rsp_hdr[p*RSP_HDR_W+:RSP_HDR_W] = out_here ? out_hdr_q : head_hdr;
    end
  endgenerate

  // shared data write port
  reg out_merge_q;
  reg [LINE_BITS-1:0] out_data_q;
  reg [LINE_BYTES-1:0] out_mask_q;

  wire out_expected;

  // A line leaves when its destination is ready, whether or not it is expected, so that the
  // lane valid never waits for the tracker's and probe engine's decode of the header.
  assign out_fire = live && out_valid_q && (out_merge_q ? aio_ing_ready : dbuf_ing_ready);

  wire out_open = live && (!out_valid_q || out_fire);
  wire out_load = out_open && (|line_req);

  vhn_rr_arb #(
      .N(NUM_PORTS)
  ) u_line_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (line_req),
      .advance(out_open),
      .grant  (line_grant)
  );

  assign line_take = line_grant & {NUM_PORTS{out_open}};

  reg [RSP_HDR_W-1:0] line_hdr;
  reg [LINE_BITS-1:0] line_data;
  reg [LINE_BYTES-1:0] line_mask;
  reg [PORT_W-1:0] line_port;

  always @(*) begin
    line_hdr  = {RSP_HDR_W{1'b0}};
    line_data = {LINE_BITS{1'b0}};
    line_mask = {LINE_BYTES{1'b0}};
    line_port = {PORT_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      line_hdr = line_hdr | ({RSP_HDR_W{line_grant[i]}} & rsp_head_hdr[i*RSP_HDR_W+:RSP_HDR_W]);
      line_data = line_data | ({LINE_BITS{line_grant[i]}} & rsp_line_data[i*LINE_BITS+:LINE_BITS]);
      line_mask = line_mask | ({LINE_BYTES{line_grant[i]}} & rsp_line_mask[i*LINE_BYTES+:LINE_BYTES]);
      line_port = line_port | ({PORT_W{line_grant[i]}} & i[PORT_W-1:0]);
    end
  end

  // merge or slot write
  wire [TAG_SPACE-1:0] merge_vec;
  wire [HTAG_W-1:0] line_htag = line_hdr[RSP_HTAG_LSB+:HTAG_W];
  wire line_merge = (line_hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_WR_DATA) && merge_vec[line_htag];

  assign merge_vec[TRK_N-1:0] = trk_merge_vec;
  generate
    if (TRK_N < TAG_SPACE) begin : g_merge_pad
      assign merge_vec[TAG_SPACE-1:TRK_N] = {(TAG_SPACE - TRK_N) {1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_port_q  <= {PORT_W{1'b0}};
      out_merge_q <= 1'b0;
    end else if (!live) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
      out_port_q  <= line_port;
      out_merge_q <= line_merge;
    end else if (out_fire) begin
      out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_hdr_q  <= line_hdr;
      out_data_q <= line_data;
      out_mask_q <= line_mask;
    end
  end

  // a line that no transaction expects leaves without a write, and its header is reported
  assign out_expected = trk_wr_open[out_port_q] || prb_ack_open[out_port_q];

  assign ing_dw_valid = live && out_valid_q && !out_merge_q && out_expected;
  assign ing_dw_slot = out_hdr_q[RSP_HTAG_LSB+:HTAG_W];
  assign ing_dw_data = out_data_q;
  assign ing_mw_valid = live && out_valid_q && out_merge_q && out_expected;
  assign ing_mw_tid = out_hdr_q[RSP_HTAG_LSB+:HTAG_W];
  assign ing_mw_data = out_data_q;
  assign ing_mw_mask = out_mask_q;

  assign all_empty = (&req_empty) && (&rsp_empty) && !out_valid_q;

  // credit return
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_credit
      reg [REQ_LEVEL_W-1:0] req_owed_q;
      reg [RSP_LEVEL_W-1:0] rsp_owed_q;
      reg req_credit_q;
      reg rsp_credit_q;
      wire req_give = live && (req_owed_q != {REQ_LEVEL_W{1'b0}});
      wire rsp_give = live && (rsp_owed_q != {RSP_LEVEL_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_owed_q   <= {REQ_LEVEL_W{1'b0}};
          rsp_owed_q   <= {RSP_LEVEL_W{1'b0}};
          req_credit_q <= 1'b0;
          rsp_credit_q <= 1'b0;
        end else if (!rcfg_home_ready) begin
          req_owed_q   <= {REQ_LEVEL_W{1'b0}};
          rsp_owed_q   <= {RSP_LEVEL_W{1'b0}};
          req_credit_q <= 1'b0;
          rsp_credit_q <= 1'b0;
        end else if (!live) begin
          req_owed_q   <= all_empty ? REQ_BUF_DEPTH[REQ_LEVEL_W-1:0] : {REQ_LEVEL_W{1'b0}};
          rsp_owed_q   <= all_empty ? RSP_BUF_DEPTH[RSP_LEVEL_W-1:0] : {RSP_LEVEL_W{1'b0}};
          req_credit_q <= 1'b0;
          rsp_credit_q <= 1'b0;
        end else begin
          req_owed_q <= req_owed_q + {{(REQ_LEVEL_W - 1) {1'b0}}, req_grant[p] || req_drain[p]}
              - {{(REQ_LEVEL_W - 1) {1'b0}}, req_give};
          rsp_owed_q <= rsp_owed_q + {{(RSP_LEVEL_W - 1) {1'b0}}, rsp_pop[p]}
              + {{(RSP_LEVEL_W - 1) {1'b0}}, rsp_drop[p]} - {{(RSP_LEVEL_W - 1) {1'b0}}, rsp_give};
          req_credit_q <= req_give;
          rsp_credit_q <= rsp_give;
        end
      end

      assign req_in_credit[p] = req_credit_q && rcfg_home_ready;
      assign rsp_in_credit[p] = rsp_credit_q && rcfg_home_ready;
    end
  endgenerate

endmodule
