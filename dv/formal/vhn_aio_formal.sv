module vhn_aio_formal #(
    // merges that can be between their pulled data or cancel and their completion, which is the
    // general pool of the tracker harness at TRK_N 4
    parameter integer MERGE_N = 2
) (
    clk,
    rst_n,
    ing_mw_valid,
    ing_mw_tid,
    ing_mw_mask,
    dbuf_aio_rready,
    dbuf_aio_rvalid,
    mem_aio_ready,
    trk_aio_opc,
    trk_aio_aop,
    trk_aio_asize,
    trk_aio_poison,
    trk_mw_cancel_valid,
    trk_mw_cancel_tid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CANCEL_WAIT = 3;
  localparam integer ENTRIES = 6;
  localparam integer COUNT_W = 4;

  input logic clk;
  input logic rst_n;
  input logic ing_mw_valid;
  input logic [HTAG_W-1:0] ing_mw_tid;
  input logic [LINE_BYTES-1:0] ing_mw_mask;
  input logic dbuf_aio_rready;
  input logic dbuf_aio_rvalid;
  input logic mem_aio_ready;
  input logic [3:0] trk_aio_opc;
  input logic [REQ_AOP_W-1:0] trk_aio_aop;
  input logic trk_aio_asize;
  input logic trk_aio_poison;
  input logic trk_mw_cancel_valid;
  input logic [HTAG_W-1:0] trk_mw_cancel_tid;

  // line data and addresses take no part in the drain
  wire [LINE_BITS-1:0] ing_mw_data = '0;
  wire [LINE_BITS-1:0] dbuf_aio_rdata = '0;
  wire [LOCAL_LINE_W-1:0] trk_aio_lline = '0;
  wire [SYS_ADDR_W-1:0] trk_aio_addr = '0;

  logic aio_ing_ready;
  logic [HTAG_W-1:0] aio_query_tid;
  logic aio_dr_valid;
  logic [HTAG_W-1:0] aio_dr_slot;
  logic aio_mwr_valid;
  logic [HTAG_W-1:0] aio_mwr_tid;
  logic [LOCAL_LINE_W-1:0] aio_mwr_lline;
  logic [LINE_BITS-1:0] aio_mwr_data;
  logic aio_mwr_poison;
  logic aio_done_valid;
  logic [HTAG_W-1:0] aio_done_tid;
  logic aio_cancel_ready;

  vhn_atomic_io dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_mw_valid       (ing_mw_valid),
      .ing_mw_tid         (ing_mw_tid),
      .ing_mw_data        (ing_mw_data),
      .ing_mw_mask        (ing_mw_mask),
      .aio_ing_ready      (aio_ing_ready),
      .aio_query_tid      (aio_query_tid),
      .trk_aio_lline      (trk_aio_lline),
      .trk_aio_addr       (trk_aio_addr),
      .trk_aio_opc        (trk_aio_opc),
      .trk_aio_aop        (trk_aio_aop),
      .trk_aio_asize      (trk_aio_asize),
      .aio_dr_valid       (aio_dr_valid),
      .aio_dr_slot        (aio_dr_slot),
      .dbuf_aio_rready    (dbuf_aio_rready),
      .dbuf_aio_rvalid    (dbuf_aio_rvalid),
      .dbuf_aio_rdata     (dbuf_aio_rdata),
      .aio_mwr_valid      (aio_mwr_valid),
      .aio_mwr_tid        (aio_mwr_tid),
      .aio_mwr_lline      (aio_mwr_lline),
      .aio_mwr_data       (aio_mwr_data),
      .aio_mwr_poison     (aio_mwr_poison),
      .mem_aio_ready      (mem_aio_ready),
      .aio_done_valid     (aio_done_valid),
      .aio_done_tid       (aio_done_tid),
      .trk_aio_poison     (trk_aio_poison),
      .trk_mw_cancel_valid(trk_mw_cancel_valid),
      .trk_mw_cancel_tid  (trk_mw_cancel_tid),
      .aio_cancel_ready   (aio_cancel_ready)
  );

  `include "vhn_formal_reset.svh"

  // merges taken by the unit and not yet completed
  wire ing_go = ing_mw_valid && aio_ing_ready;
  wire cancel_go = trk_mw_cancel_valid && aio_cancel_ready;
  logic [COUNT_W-1:0] inflight_q;
  logic [COUNT_W-1:0] refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      refused_q  <= '0;
    end else begin
      inflight_q <= inflight_q + COUNT_W'(ing_go || cancel_go) - COUNT_W'(aio_done_valid);
      refused_q  <= (trk_mw_cancel_valid && !aio_cancel_ready) ? refused_q + 1'b1 : '0;
    end
  end

  // Every merge belongs to a general tracker entry, which has one merge at a time, so the merges
  // in the unit and those offered to it never number more than the general entries.
  always_comb begin
    if (check) begin
      assume (int'(inflight_q) + int'(ing_mw_valid) + int'(trk_mw_cancel_valid) <= MERGE_N);
    end
  end

  // the unit never fills, and takes an offered cancel within CANCEL_WAIT cycles
  always_comb begin
    if (check) begin
      assert (int'(dut.used_q) < ENTRIES);
      if (int'(refused_q) + 1 >= CANCEL_WAIT && trk_mw_cancel_valid) assert (aio_cancel_ready);
      cover (trk_mw_cancel_valid && aio_cancel_ready && int'(refused_q) + 1 == CANCEL_WAIT);
    end
  end

  // Invariants for the induction: the merges counted here are the entries in use, the line in the
  // output register and the completion, and the ring pointers span the entries in use, the issued
  // ones among them, and the reads and results in flight for issued entries that are not ready.
  function automatic int span(input int from, input int to);
    span = (to >= from) ? to - from : to + ENTRIES - from;
  endfunction

  wire [ENTRIES-1:0] in_flight = (dut.arr_valid_q[0] ? ENTRIES'(1) << dut.arr_ent_q[0] : '0)
      | (dut.arr_valid_q[1] ? ENTRIES'(1) << dut.arr_ent_q[1] : '0)
      | (dut.alu_valid_q ? ENTRIES'(1) << dut.alu_ent_q : '0);

  always_comb begin
    if (check) begin
      assert (int'(inflight_q) == int'(dut.used_q) + int'(dut.out_valid_q) + int'(aio_done_valid));
      assert (int'(dut.alloc_ptr_q) < ENTRIES && int'(dut.issue_ptr_q) < ENTRIES
              && int'(dut.head_ptr_q) < ENTRIES);
      assert (int'(dut.used_q) == span(int'(dut.head_ptr_q), int'(dut.alloc_ptr_q)));
      assert (int'(dut.unissued_q) == span(int'(dut.issue_ptr_q), int'(dut.alloc_ptr_q)));
      assert (dut.unissued_q <= dut.used_q);
      assert ($countones(
          in_flight
      ) == int'(dut.arr_valid_q[0]) + int'(dut.arr_valid_q[1]) + int'(dut.alu_valid_q));
      for (int i = 0; i < ENTRIES; i++) begin
        if (dut.ent_ready_q[i] || in_flight[i]) begin
          assert (span(int'(dut.head_ptr_q), i) < int'(dut.used_q) - int'(dut.unissued_q));
        end
        if (in_flight[i]) assert (!dut.ent_ready_q[i]);
      end
    end
  end

endmodule
