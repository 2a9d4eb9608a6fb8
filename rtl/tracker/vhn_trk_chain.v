module vhn_trk_chain (
    clk,
    alloc_take,
    alloc_prev,
    chain_wait,
    rel_valid,
    rel_tid,
    handoff_valid,
    handoff_tid,
    splice_valid,
    splice_tid,
    splice_prev,
    prev,
    prev_spliced,
    pred_gone
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire alloc_take;
  input wire [HTAG_W-1:0] alloc_prev;
  input wire chain_wait;

  // retirements and line hand-offs of the previous cycle
  input wire [2:0] rel_valid;
  input wire [3*HTAG_W-1:0] rel_tid;
  input wire handoff_valid;
  input wire [HTAG_W-1:0] handoff_tid;

  // an eviction leaving the chain, and its own predecessor
  input wire splice_valid;
  input wire [HTAG_W-1:0] splice_tid;
  input wire [HTAG_W-1:0] splice_prev;

  output wire [HTAG_W-1:0] prev;
  output wire prev_spliced;
  output wire pred_gone;

  reg [HTAG_W-1:0] prev_q;

  // the line may be released by one of up to three retirements or a hand-off of the previous cycle
  wire prev_released = (rel_valid[0] && (rel_tid[0*HTAG_W+:HTAG_W] == prev_q)) ||
      (rel_valid[1] && (rel_tid[1*HTAG_W+:HTAG_W] == prev_q)) ||
      (rel_valid[2] && (rel_tid[2*HTAG_W+:HTAG_W] == prev_q)) ||
      (handoff_valid && (handoff_tid == prev_q));

  // a release of the spliced predecessor's own predecessor in the same cycle counts as ours
  assign prev_spliced = splice_valid && (splice_tid == prev_q);
  wire splice_released = (rel_valid[0] && (rel_tid[0*HTAG_W+:HTAG_W] == splice_prev)) ||
      (rel_valid[1] && (rel_tid[1*HTAG_W+:HTAG_W] == splice_prev)) ||
      (rel_valid[2] && (rel_tid[2*HTAG_W+:HTAG_W] == splice_prev)) ||
      (handoff_valid && (handoff_tid == splice_prev));
  assign pred_gone = prev_released || (prev_spliced && splice_released);

  always @(posedge clk) begin
    if (prev_spliced && chain_wait) begin
      prev_q <= splice_prev;
    end
    if (alloc_take) begin
      prev_q <= alloc_prev;
    end
  end

  assign prev = prev_q;

endmodule
