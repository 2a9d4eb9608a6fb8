module vhn_ingress_rsp_buf (
    clk,
    rst_n,
    flush,
    push,
    push_hdr,
    push_data,
    push_mask,
    pop,
    head_valid,
    head_hdr,
    head_line_valid,
    head_data,
    head_mask,
    empty
);

  // the shared definitions hold more names than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;

  input wire push;
  input wire [RSP_HDR_W-1:0] push_hdr;
  input wire [LINE_BITS-1:0] push_data;
  input wire [LINE_BYTES-1:0] push_mask;

  // a pop of a header with the data bit also takes the line beside it
  input wire pop;
  output wire head_valid;
  output wire [RSP_HDR_W-1:0] head_hdr;
  output wire head_line_valid;
  output wire [LINE_BITS-1:0] head_data;
  output wire [LINE_BYTES-1:0] head_mask;
  output wire empty;

  localparam integer LEVEL_W = $clog2(RSP_BUF_DEPTH + 1);
  localparam integer ROW_W = $clog2(RSP_BUF_DEPTH);
  localparam integer ROW_LAST = RSP_BUF_DEPTH - 1;
  localparam integer LINE_W = LINE_BYTES + LINE_BITS;

  // headers
  wire hdr_empty;
  wire hdr_full;
  wire [LEVEL_W-1:0] hdr_level;

  vhn_fifo #(
      .WIDTH  (RSP_HDR_W),
      .DEPTH  (RSP_BUF_DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push && !flush),
      .push_data(push_hdr),
      .pop      (pop || (flush && !hdr_empty)),
      .pop_data (head_hdr),
      .empty    (hdr_empty),
      .full     (hdr_full),
      .level    (hdr_level)
  );

  wire unused_hdr = ^{hdr_full, hdr_level};

  // the oldest line waits in the stage register and later ones in the row RAM
  reg stage_valid_q;
  reg [LINE_W-1:0] stage_q;
  reg [ROW_W-1:0] wr_row_q;
  reg [ROW_W-1:0] rd_row_q;
  reg [LEVEL_W-1:0] row_count_q;
  reg read_pending_q;
  wire [LINE_W-1:0] row_rdata;

  wire push_line = push && !flush && push_hdr[RSP_DATA_BIT];
  wire take_line = pop && head_hdr[RSP_DATA_BIT];
  wire stage_free = !stage_valid_q || take_line;
  wire rows_empty = (row_count_q == {LEVEL_W{1'b0}}) && !read_pending_q;
  wire bypass = push_line && rows_empty && stage_free;
  wire row_write = push_line && !bypass;

  // an arriving line owns the RAM port, so the read waits a cycle
  wire row_read = !flush && !row_write && !rows_empty && !read_pending_q && stage_free;

  vhn_ram_sp #(
      .DEPTH (RSP_BUF_DEPTH),
      .WIDTH (LINE_W),
      .ADDR_W(ROW_W)
  ) u_rows (
      .clk  (clk),
      .ce   (row_write || row_read),
      .we   (row_write),
      .addr (row_write ? wr_row_q : rd_row_q),
      .wdata({push_mask, push_data}),
      .rdata(row_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_row_q <= {ROW_W{1'b0}};
      rd_row_q <= {ROW_W{1'b0}};
      row_count_q <= {LEVEL_W{1'b0}};
      read_pending_q <= 1'b0;
      stage_valid_q <= 1'b0;
    end else if (flush) begin
      wr_row_q <= {ROW_W{1'b0}};
      rd_row_q <= {ROW_W{1'b0}};
      row_count_q <= {LEVEL_W{1'b0}};
      read_pending_q <= 1'b0;
      stage_valid_q <= 1'b0;
    end else begin
      if (row_write) begin
        wr_row_q <= (wr_row_q == ROW_LAST[ROW_W-1:0]) ? {ROW_W{1'b0}} : wr_row_q + 1'b1;
      end
      if (row_read) begin
        rd_row_q <= (rd_row_q == ROW_LAST[ROW_W-1:0]) ? {ROW_W{1'b0}} : rd_row_q + 1'b1;
      end
      if (row_write && !row_read) begin
        row_count_q <= row_count_q + 1'b1;
      end else if (row_read && !row_write) begin
        row_count_q <= row_count_q - 1'b1;
      end
      read_pending_q <= row_read;
      if (bypass || read_pending_q) begin
        stage_valid_q <= 1'b1;
      end else if (take_line) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (bypass) begin
      stage_q <= {push_mask, push_data};
    end else if (read_pending_q) begin
      stage_q <= row_rdata;
    end
  end

  assign head_valid = !hdr_empty;
  assign head_line_valid = stage_valid_q;
  assign head_data = stage_q[LINE_BITS-1:0];
  assign head_mask = stage_q[LINE_BITS+:LINE_BYTES];
  assign empty = hdr_empty && !stage_valid_q && rows_empty;

endmodule
