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
    dbuf_egr_rdata,
    ras_port_lost,
    sync_flood_req,
    egr_credit_wait,
    egr_prb_held,
    trk_pull_valid,
    trk_pull_port,
    trk_pull_hdr,
    egr_rsp_ready_both
);

  // the shared definitions hold more names than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  // lost ports and sync flood
  input wire [NUM_PORTS-1:0] ras_port_lost;
  input wire sync_flood_req;
  output wire [NUM_PORTS-1:0] egr_credit_wait;

  // ports whose probe queue the flood holds
  output wire [NUM_PORTS-1:0] egr_prb_held;

  // pulls on a second lane; a port takes one on each lane when both entries are free
  input wire trk_pull_valid;
  input wire [PORT_W-1:0] trk_pull_port;
  input wire [RSP_HDR_W-1:0] trk_pull_hdr;
  output wire [NUM_PORTS-1:0] egr_rsp_ready_both;

  localparam integer PRB_DEPTH = 4;
  localparam integer PRB_LEVEL_W = 3;
  localparam integer RSP_DEPTH = 2;
  localparam integer ENT_W = 1;
  localparam integer NUM_ENT = NUM_PORTS * RSP_DEPTH;
  localparam integer TAG_W = PORT_W + ENT_W;
  localparam integer RDQ_W = TAG_W + HTAG_W;
  localparam integer RDQ_LEVEL_W = $clog2(NUM_ENT + 1);
  localparam integer CREDIT_W = 6;
  localparam [ENT_W-1:0] ENT_NONE = 0;
  localparam [ENT_W-1:0] ENT_ONE = 1;

  // home readiness
  reg  live_q;
  wire idle;
  wire live = live_q && rcfg_home_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= rcfg_home_ready && (live_q || idle);
    end
  end

  // probe queues
  wire [NUM_PORTS-1:0] prb_push;
  wire [NUM_PORTS-1:0] prb_pop;
  wire [NUM_PORTS-1:0] prb_send;
  wire [NUM_PORTS-1:0] prb_leave;
  wire [NUM_PORTS-1:0] prb_starved;
  wire [NUM_PORTS-1:0] prb_empty;
  wire [NUM_PORTS-1:0] prb_full;
  reg [NUM_PORTS-1:0] prb_out_valid_q;
  reg [PRB_W-1:0] prb_out_flit_q[0:NUM_PORTS-1];

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_prb
      wire [PRB_W-1:0] head;
      wire [PRB_LEVEL_W-1:0] level;
      reg [CREDIT_W-1:0] credit_q;

      assign egr_prb_ready[p] = live && !prb_full[p];
      assign prb_push[p] = prb_egr_valid[p] && egr_prb_ready[p];
      assign prb_leave[p] = live && !prb_empty[p] && !sync_flood_req &&
          (ras_port_lost[p] || (credit_q != {CREDIT_W{1'b0}}));
      assign prb_send[p] = prb_leave[p] && !ras_port_lost[p];
      assign prb_starved[p] = live && !prb_empty[p] && !sync_flood_req &&
          (credit_q == {CREDIT_W{1'b0}});
      assign prb_pop[p] = prb_leave[p] || (!live && !prb_empty[p]);

      vhn_fifo #(
          .WIDTH  (PRB_W),
          .DEPTH  (PRB_DEPTH),
          .LEVEL_W(PRB_LEVEL_W)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (prb_push[p]),
          .push_data(prb_egr_flit),
          .pop      (prb_pop[p]),
          .pop_data (head),
          .empty    (prb_empty[p]),
          .full     (prb_full[p]),
          .level    (level)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q <= {CREDIT_W{1'b0}};
        end else if (!rcfg_home_ready) begin
          credit_q <= {CREDIT_W{1'b0}};
        end else begin
          credit_q <= credit_q + {{(CREDIT_W - 1) {1'b0}}, prb_out_credit[p]}
              - {{(CREDIT_W - 1) {1'b0}}, prb_send[p]};
        end
      end

      always @(posedge clk) begin
        if (prb_send[p]) begin
          prb_out_flit_q[p] <= head;
        end
      end

      assign prb_out_valid[p] = prb_out_valid_q[p] && rcfg_home_ready;
      assign prb_out_flit[p*PRB_W+:PRB_W] = prb_out_flit_q[p];

      wire unused_level = ^level;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_out_valid_q <= {NUM_PORTS{1'b0}};
    end else begin
      prb_out_valid_q <= prb_send;
    end
  end

  // response entries
  // an entry is reserved when the response is accepted and filled when its slot data returns
  reg [NUM_ENT-1:0] ent_busy_q;
  reg [NUM_ENT-1:0] ent_full_q;
  reg [NUM_ENT-1:0] ent_line_q;
  reg [RSP_HDR_W-1:0] ent_hdr_q[0:NUM_ENT-1];
  reg [LINE_BITS-1:0] ent_data_q[0:NUM_ENT-1];
  reg [ENT_W-1:0] alloc_ptr_q[0:NUM_PORTS-1];
  reg [ENT_W-1:0] head_ptr_q[0:NUM_PORTS-1];

  // Acceptance is decoded per port and entry from the lane's valid and port, with no index into
  // the ready vector, because both arrive late from the tracker's pick.
  wire [NUM_PORTS-1:0] accept_here;
  wire [NUM_PORTS-1:0] pull_here;
  wire rsp_accept = |accept_here;
  // an error response carries a zero line and reads no slot
  wire rsp_with_data = trk_rsp_hdr[RSP_DATA_BIT]
      && (trk_rsp_hdr[RSP_STATUS_LSB+:RSP_STATUS_W] != STS_ERROR);
  wire [TAG_W-1:0] accept_tag = {trk_rsp_port, alloc_ptr_q[trk_rsp_port]};

  // slot reads, in acceptance order
  wire rdq_push = rsp_accept && rsp_with_data;
  wire rdq_pop;
  wire rdq_empty;
  wire rdq_full;
  wire [RDQ_W-1:0] rdq_head;
  wire [RDQ_LEVEL_W-1:0] rdq_level;

  vhn_fifo #(
      .WIDTH  (RDQ_W),
      .DEPTH  (NUM_ENT),
      .LEVEL_W(RDQ_LEVEL_W)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rdq_push),
      .push_data({accept_tag, trk_rsp_hdr[RSP_HTAG_LSB+:HTAG_W]}),
      .pop      (rdq_pop),
      .pop_data (rdq_head),
      .empty    (rdq_empty),
      .full     (rdq_full),
      .level    (rdq_level)
  );

  assign egr_dr_valid = live && !rdq_empty;
  assign egr_dr_slot = rdq_head[HTAG_W-1:0];
  assign rdq_pop = (egr_dr_valid && dbuf_egr_rready) || (!live && !rdq_empty);

  wire unused_rdq = ^{rdq_full, rdq_level};

  // slot data return
  reg [DBUF_RD_LAT-1:0] rd_pipe_valid_q;
  reg [TAG_W-1:0] rd_pipe_tag_q[0:DBUF_RD_LAT-1];
  wire ret_valid = rd_pipe_valid_q[DBUF_RD_LAT-1] && dbuf_egr_rvalid;
  wire [TAG_W-1:0] ret_tag = rd_pipe_tag_q[DBUF_RD_LAT-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pipe_valid_q <= {DBUF_RD_LAT{1'b0}};
      for (i = 0; i < DBUF_RD_LAT; i = i + 1) begin
        rd_pipe_tag_q[i] <= {TAG_W{1'b0}};
      end
    end else begin
      rd_pipe_valid_q[0] <= live && egr_dr_valid && dbuf_egr_rready;
      rd_pipe_tag_q[0]   <= rdq_head[HTAG_W+:TAG_W];
      for (i = 1; i < DBUF_RD_LAT; i = i + 1) begin
        rd_pipe_valid_q[i] <= live && rd_pipe_valid_q[i-1];
        rd_pipe_tag_q[i]   <= rd_pipe_tag_q[i-1];
      end
    end
  end

  // per-port response queues
  wire [NUM_PORTS-1:0] rsp_send;
  wire [NUM_PORTS-1:0] rsp_leave;
  wire [NUM_PORTS-1:0] rsp_starved;
  reg [NUM_PORTS-1:0] rsp_out_valid_q;
  reg [RSP_HDR_W-1:0] rsp_out_hdr_q[0:NUM_PORTS-1];
  reg [LINE_BITS-1:0] rsp_out_data_q[0:NUM_PORTS-1];

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_rsp
      wire [TAG_W-1:0] head_tag = {p[PORT_W-1:0], head_ptr_q[p]};
      wire [TAG_W-1:0] tail_tag = {p[PORT_W-1:0], alloc_ptr_q[p]};
      wire [ENT_W-1:0] next_ptr = alloc_ptr_q[p] + ENT_ONE;
      wire [TAG_W-1:0] next_tag = {p[PORT_W-1:0], next_ptr};
      reg [CREDIT_W-1:0] credit_q;

      assign egr_rsp_ready[p] = live && !ent_busy_q[tail_tag];
      assign egr_rsp_ready_both[p] = live && !ent_busy_q[tail_tag] && !ent_busy_q[next_tag];

      // a pull to the port of the completion lane goes in behind it
      assign accept_here[p] = trk_rsp_valid && (trk_rsp_port == p) && egr_rsp_ready[p];
      assign pull_here[p] = trk_pull_valid && (trk_pull_port == p) &&
          (accept_here[p] ? egr_rsp_ready_both[p] : egr_rsp_ready[p]);
      assign rsp_leave[p] = live && ent_busy_q[head_tag] && ent_full_q[head_tag]
          && (ras_port_lost[p] || (credit_q != {CREDIT_W{1'b0}}));
      assign rsp_send[p] = rsp_leave[p] && !ras_port_lost[p];
      assign rsp_starved[p] = live && ent_busy_q[head_tag] && ent_full_q[head_tag] &&
          (credit_q == {CREDIT_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          alloc_ptr_q[p] <= {ENT_W{1'b0}};
          head_ptr_q[p]  <= {ENT_W{1'b0}};
        end else if (!live) begin
          alloc_ptr_q[p] <= {ENT_W{1'b0}};
          head_ptr_q[p]  <= {ENT_W{1'b0}};
        end else begin
          alloc_ptr_q[p] <= alloc_ptr_q[p] + (accept_here[p] ? ENT_ONE : ENT_NONE) +
              (pull_here[p] ? ENT_ONE : ENT_NONE);
          if (rsp_leave[p]) begin
            head_ptr_q[p] <= head_ptr_q[p] + 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_q <= {CREDIT_W{1'b0}};
        end else if (!rcfg_home_ready) begin
          credit_q <= {CREDIT_W{1'b0}};
        end else begin
          credit_q <= credit_q + {{(CREDIT_W - 1) {1'b0}}, rsp_out_credit[p]}
              - {{(CREDIT_W - 1) {1'b0}}, rsp_send[p]};
        end
      end

      always @(posedge clk) begin
        if (rsp_send[p]) begin
          rsp_out_hdr_q[p] <= ent_hdr_q[head_tag];
        end
        if (rsp_send[p]) begin
          rsp_out_data_q[p] <= ent_line_q[head_tag] ? ent_data_q[head_tag] : {LINE_BITS{1'b0}};
        end
      end

      assign rsp_out_valid[p] = rsp_out_valid_q[p] && rcfg_home_ready;
      assign rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W] = rsp_out_hdr_q[p];
      assign rsp_out_data[p*LINE_BITS+:LINE_BITS] = rsp_out_data_q[p];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_out_valid_q <= {NUM_PORTS{1'b0}};
    end else begin
      rsp_out_valid_q <= rsp_send;
    end
  end

  // entry state
  genvar k;
  generate
    for (k = 0; k < NUM_ENT; k = k + 1) begin : g_ent
      localparam integer PORT = k / RSP_DEPTH;
      localparam integer ENTRY = k % RSP_DEPTH;
      wire [ENT_W-1:0] pull_ptr = alloc_ptr_q[PORT] + (accept_here[PORT] ? ENT_ONE : ENT_NONE);
      wire alloc = accept_here[PORT] && (alloc_ptr_q[PORT] == ENTRY[ENT_W-1:0]);
      wire alloc_pull = pull_here[PORT] && (pull_ptr == ENTRY[ENT_W-1:0]);
      wire fill = ret_valid && (ret_tag == k);
      wire leave = rsp_leave[PORT] && (head_ptr_q[PORT] == ENTRY[ENT_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_busy_q[k] <= 1'b0;
          ent_full_q[k] <= 1'b0;
        end else if (!live) begin
          ent_busy_q[k] <= 1'b0;
          ent_full_q[k] <= 1'b0;
        end else if (alloc) begin
          ent_busy_q[k] <= 1'b1;
          ent_full_q[k] <= !rsp_with_data;
        end else if (alloc_pull) begin
          ent_busy_q[k] <= 1'b1;
          ent_full_q[k] <= 1'b1;
        end else begin
          if (leave) begin
            ent_busy_q[k] <= 1'b0;
          end
          if (fill) begin
            ent_full_q[k] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (alloc) begin
          ent_hdr_q[k]  <= trk_rsp_hdr;
          ent_line_q[k] <= rsp_with_data;
        end else if (alloc_pull) begin
          ent_hdr_q[k]  <= trk_pull_hdr;
          ent_line_q[k] <= 1'b0;
        end
        if (fill) begin
          ent_data_q[k] <= dbuf_egr_rdata;
        end
      end
    end
  endgenerate

  assign egr_credit_wait = (prb_starved | rsp_starved) & ~ras_port_lost;
  assign egr_prb_held = {NUM_PORTS{sync_flood_req}} & ~prb_empty;

  assign idle = (&prb_empty) && rdq_empty && !(|ent_busy_q) && !(|rd_pipe_valid_q);

endmodule
