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
  output wire [LINE_BITS-1:0] head_data;
  output wire [LINE_BYTES-1:0] head_mask;
  output wire empty;

  localparam integer LEVEL_W = $clog2(RSP_BUF_DEPTH + 1);
  localparam integer LINE_W = LINE_BYTES + LINE_BITS;

  // headers
  wire hdr_empty;
  wire hdr_full;
  wire [LEVEL_W-1:0] hdr_level;
  wire hdr_pop = (pop || flush) && !hdr_empty;

  vhn_fifo #(
      .WIDTH          (RSP_HDR_W),
      .DEPTH          (RSP_BUF_DEPTH),
      .LEVEL_W        (LEVEL_W),
      .REGISTERED_HEAD(1)
  ) u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push && !flush),
      .push_data(push_hdr),
      .pop      (hdr_pop),
      .pop_data (head_hdr),
      .empty    (hdr_empty),
      .full     (hdr_full),
      .level    (hdr_level)
  );

  // lines, in flops with a read and a write every cycle; a line leaves with its header, also
  // when flushed, so the line at the head always belongs to a data header at the head
  wire line_empty;
  wire line_full;
  wire [LEVEL_W-1:0] line_level;
  wire [LINE_W-1:0] line_head;

  vhn_fifo #(
      .WIDTH  (LINE_W),
      .DEPTH  (RSP_BUF_DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push && !flush && push_hdr[RSP_DATA_BIT]),
      .push_data({push_mask, push_data}),
      .pop      (hdr_pop && head_hdr[RSP_DATA_BIT]),
      .pop_data (line_head),
      .empty    (line_empty),
      .full     (line_full),
      .level    (line_level)
  );

  wire unused_level = ^{hdr_full, hdr_level, line_full, line_level};

  assign head_valid = !hdr_empty;
  assign head_data = line_head[LINE_BITS-1:0];
  assign head_mask = line_head[LINE_BITS+:LINE_BYTES];
  assign empty = hdr_empty && line_empty;

endmodule
