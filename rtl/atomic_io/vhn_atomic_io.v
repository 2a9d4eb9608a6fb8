module vhn_atomic_io #(
    // merge entries carry their own tid, so the tracker size does not matter here
    /* verilator lint_off UNUSEDPARAM */
    parameter integer TRK_N = 128
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    ing_mw_valid,
    ing_mw_tid,
    ing_mw_data,
    ing_mw_mask,
    aio_ing_ready,
    aio_query_tid,
    trk_aio_lline,
    trk_aio_addr,
    trk_aio_opc,
    trk_aio_aop,
    trk_aio_asize,
    aio_dr_valid,
    aio_dr_slot,
    dbuf_aio_rready,
    dbuf_aio_rvalid,
    dbuf_aio_rdata,
    aio_mwr_valid,
    aio_mwr_tid,
    aio_mwr_lline,
    aio_mwr_data,
    aio_mwr_poison,
    mem_aio_ready,
    aio_done_valid,
    aio_done_tid,
    trk_aio_poison,
    trk_mw_cancel_valid,
    trk_mw_cancel_tid,
    aio_cancel_ready
);

  // the shared definitions cover every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // pulled write data of partial writes and atomics
  input wire ing_mw_valid;
  input wire [HTAG_W-1:0] ing_mw_tid;
  input wire [LINE_BITS-1:0] ing_mw_data;
  input wire [LINE_BYTES-1:0] ing_mw_mask;
  output wire aio_ing_ready;

  // entry fields of the transaction being merged
  output wire [HTAG_W-1:0] aio_query_tid;
  input wire [LOCAL_LINE_W-1:0] trk_aio_lline;
  input wire [SYS_ADDR_W-1:0] trk_aio_addr;
  input wire [3:0] trk_aio_opc;
  input wire [REQ_AOP_W-1:0] trk_aio_aop;
  input wire trk_aio_asize;

  // old line from the slot, which keeps it as the atomic's response
  output wire aio_dr_valid;
  output wire [HTAG_W-1:0] aio_dr_slot;
  input wire dbuf_aio_rready;
  input wire dbuf_aio_rvalid;
  input wire [LINE_BITS-1:0] dbuf_aio_rdata;

  // merged line into the reserved write-buffer line
  output wire aio_mwr_valid;
  output wire [HTAG_W-1:0] aio_mwr_tid;
  output wire [LOCAL_LINE_W-1:0] aio_mwr_lline;
  output wire [LINE_BITS-1:0] aio_mwr_data;
  output wire aio_mwr_poison;
  input wire mem_aio_ready;

  output wire aio_done_valid;
  output wire [HTAG_W-1:0] aio_done_tid;

  // poison of the old line, and merges whose pulled data will never arrive
  input wire trk_aio_poison;
  input wire trk_mw_cancel_valid;
  input wire [HTAG_W-1:0] trk_mw_cancel_tid;
  output wire aio_cancel_ready;

  // an entry lives from the pulled data to the result stage, six cycles at one merge per cycle
  localparam integer ENTRIES = 6;
  localparam integer ENT_W = 3;
  localparam integer WORD_W = 4;
  localparam integer WORD_LSB = 2;
  localparam [ENT_W-1:0] ENT_LAST = ENTRIES[ENT_W-1:0] - 1'b1;
  localparam [ENT_W-1:0] ENT_COUNT = ENTRIES[ENT_W-1:0];

  integer i;
  integer j;

  // lane of an aligned 4- or 8-byte operand, zero-extended
  function automatic [63:0] lane_of;
    input [LINE_BITS-1:0] line;
    input [WORD_W-1:0] word;
    input wide;
    begin
      if (wide) begin
        lane_of = line[64*word[WORD_W-1:1]+:64];
      end else begin
        lane_of = {32'd0, line[32*word+:32]};
      end
    end
  endfunction

  function automatic [ENT_W-1:0] next_ent;
    input [ENT_W-1:0] ptr;
    begin
      next_ent = (ptr == ENT_LAST) ? {ENT_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  reg live_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // merge entries, allocated on arrival of the pulled data and freed into the output stage
  reg [HTAG_W-1:0] ent_tid_q[0:ENTRIES-1];
  reg [LINE_BITS-1:0] ent_line_q[0:ENTRIES-1];
  reg [LINE_BYTES-1:0] ent_mask_q[0:ENTRIES-1];
  reg [LOCAL_LINE_W-1:0] ent_lline_q[0:ENTRIES-1];
  reg [WORD_W-1:0] ent_word_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] ent_wide_q;
  reg [ENTRIES-1:0] ent_atomic_q;
  reg [REQ_AOP_W-1:0] ent_aop_q[0:ENTRIES-1];
  reg [63:0] ent_result_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] ent_ready_q;
  reg [ENTRIES-1:0] ent_cancel_q;
  reg [ENTRIES-1:0] ent_poison_q;

  reg [ENT_W-1:0] alloc_ptr_q;
  reg [ENT_W-1:0] issue_ptr_q;
  reg [ENT_W-1:0] head_ptr_q;
  reg [ENT_W-1:0] used_q;
  reg [ENT_W-1:0] unissued_q;

  assign aio_ing_ready = live_q && (used_q != ENT_COUNT);
  wire ing_go = ing_mw_valid && aio_ing_ready;

  // a cancelled merge takes an entry with an empty mask and no operation, so the old line is
  // written back unchanged and the tracker sees the usual completion
  assign aio_cancel_ready = aio_ing_ready && !ing_mw_valid;
  wire cancel_go = trk_mw_cancel_valid && aio_cancel_ready;
  wire alloc_go = ing_go || cancel_go;

  // old line read, with the entry's fields from the tracker
  assign aio_dr_valid = (unissued_q != {ENT_W{1'b0}});
  wire dr_go = aio_dr_valid && dbuf_aio_rready;

  reg [DBUF_RD_LAT-1:0] arr_valid_q;
  reg [ENT_W-1:0] arr_ent_q[0:DBUF_RD_LAT-1];
  wire arr_go = arr_valid_q[DBUF_RD_LAT-1];
  wire [ENT_W-1:0] arr_ent = arr_ent_q[DBUF_RD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_q <= {DBUF_RD_LAT{1'b0}};
    end else begin
      arr_valid_q <= {arr_valid_q[DBUF_RD_LAT-2:0], dr_go};
    end
  end

  always @(posedge clk) begin
    arr_ent_q[0] <= issue_ptr_q;
    for (i = 1; i < DBUF_RD_LAT; i = i + 1) begin
      arr_ent_q[i] <= arr_ent_q[i-1];
    end
  end

  // entry reads at issue, arrival and head
  reg [HTAG_W-1:0] issue_tid;
  reg [LINE_BITS-1:0] arr_new;
  reg [LINE_BYTES-1:0] arr_mask;
  reg [WORD_W-1:0] arr_word;
  reg arr_wide;
  reg arr_atomic;
  reg [REQ_AOP_W-1:0] arr_aop;
  reg arr_hit;
  reg [HTAG_W-1:0] head_tid;
  reg [LOCAL_LINE_W-1:0] head_lline;
  reg [LINE_BITS-1:0] head_stored;
  reg [63:0] head_result;
  reg [WORD_W-1:0] head_word;
  reg head_wide;
  reg head_atomic;
  reg head_ready;
  reg head_cancel;
  reg head_poison;
  always @(*) begin
    issue_tid = {HTAG_W{1'b0}};
    arr_new = {LINE_BITS{1'b0}};
    arr_mask = {LINE_BYTES{1'b0}};
    arr_word = {WORD_W{1'b0}};
    arr_wide = 1'b0;
    arr_atomic = 1'b0;
    arr_aop = {REQ_AOP_W{1'b0}};
    arr_hit = 1'b0;
    head_tid = {HTAG_W{1'b0}};
    head_lline = {LOCAL_LINE_W{1'b0}};
    head_stored = {LINE_BITS{1'b0}};
    head_result = 64'd0;
    head_word = {WORD_W{1'b0}};
    head_wide = 1'b0;
    head_atomic = 1'b0;
    head_ready = 1'b0;
    head_cancel = 1'b0;
    head_poison = 1'b0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (issue_ptr_q == i[ENT_W-1:0]) begin
        issue_tid = ent_tid_q[i];
      end
      if (arr_ent == i[ENT_W-1:0]) begin
        arr_new = ent_line_q[i];
        arr_mask = ent_mask_q[i];
        arr_word = ent_word_q[i];
        arr_wide = ent_wide_q[i];
        arr_atomic = ent_atomic_q[i];
        arr_aop = ent_aop_q[i];
        arr_hit = 1'b1;
      end
      if (head_ptr_q == i[ENT_W-1:0]) begin
        head_tid = ent_tid_q[i];
        head_lline = ent_lline_q[i];
        head_stored = ent_line_q[i];
        head_result = ent_result_q[i];
        head_word = ent_word_q[i];
        head_wide = ent_wide_q[i];
        head_atomic = ent_atomic_q[i];
        head_ready = ent_ready_q[i];
        head_cancel = ent_cancel_q[i];
        head_poison = ent_poison_q[i];
      end
    end
  end

  assign aio_dr_slot   = issue_tid;
  assign aio_query_tid = issue_tid;

  // byte merge of a partial write, operand capture of an atomic
  reg [LINE_BITS-1:0] arr_merged;
  always @(*) begin
    for (j = 0; j < LINE_BYTES; j = j + 1) begin
      arr_merged[8*j+:8] = arr_mask[j] ? arr_new[8*j+:8] : dbuf_aio_rdata[8*j+:8];
    end
  end

  // the compare-and-swap value sits 8 bytes away from the compare value
  wire [WORD_W-1:0] arr_swap_word = arr_word ^ 4'b0010;

  // The operands are registered on arrival and the result is written into the entry a cycle
  // later, because the 64-bit add does not fit behind the entry select of the head.
  wire alu_load = arr_go && arr_hit;
  reg alu_valid_q;
  reg [ENT_W-1:0] alu_ent_q;
  reg [REQ_AOP_W-1:0] alu_aop_q;
  reg [63:0] alu_old_q;
  reg [63:0] alu_operand_q;
  reg [63:0] alu_swap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_valid_q <= 1'b0;
    end else begin
      alu_valid_q <= alu_load;
    end
  end

  always @(posedge clk) begin
    if (alu_load) begin
      alu_ent_q <= arr_ent;
      alu_aop_q <= arr_aop;
      alu_old_q <= lane_of(dbuf_aio_rdata, arr_word, arr_wide);
      alu_operand_q <= lane_of(arr_new, arr_word, arr_wide);
      alu_swap_q <= lane_of(arr_new, arr_swap_word, arr_wide);
    end
  end

  reg [63:0] alu_result;
  always @(*) begin
    case (alu_aop_q)
      AOP_ADD:  alu_result = alu_old_q + alu_operand_q;
      AOP_AND:  alu_result = alu_old_q & alu_operand_q;
      AOP_OR:   alu_result = alu_old_q | alu_operand_q;
      AOP_XOR:  alu_result = alu_old_q ^ alu_operand_q;
      AOP_SWAP: alu_result = alu_operand_q;
      AOP_CAS:  alu_result = (alu_old_q == alu_operand_q) ? alu_swap_q : alu_old_q;
      default:  alu_result = alu_old_q;
    endcase
  end

  reg [LINE_BITS-1:0] head_line;
  always @(*) begin
    for (j = 0; j < LINE_BYTES; j = j + 1) begin
      if (head_atomic && !head_cancel && (head_wide ? (j[5:3] == head_word[WORD_W-1:1]) : (j[5:2] == head_word))) begin
        head_line[8*j+:8] = head_wide ? head_result[8*(j%8)+:8] : head_result[8*(j%4)+:8];
      end else begin
        head_line[8*j+:8] = head_stored[8*j+:8];
      end
    end
  end

  // merged line into the write buffer
  reg out_valid_q;
  reg [HTAG_W-1:0] out_tid_q;
  reg [LOCAL_LINE_W-1:0] out_lline_q;
  reg [LINE_BITS-1:0] out_line_q;
  reg out_poison_q;

  wire out_go = aio_mwr_valid && mem_aio_ready;
  wire head_go = head_ready && (!out_valid_q || mem_aio_ready);

  assign aio_mwr_valid = out_valid_q;
  assign aio_mwr_tid = out_tid_q;
  assign aio_mwr_lline = out_lline_q;
  assign aio_mwr_data = out_line_q;
  assign aio_mwr_poison = out_poison_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= {ENT_W{1'b0}};
      issue_ptr_q <= {ENT_W{1'b0}};
      head_ptr_q <= {ENT_W{1'b0}};
      used_q <= {ENT_W{1'b0}};
      unissued_q <= {ENT_W{1'b0}};
      ent_ready_q <= {ENTRIES{1'b0}};
      out_valid_q <= 1'b0;
    end else begin
      if (alloc_go) begin
        alloc_ptr_q <= next_ent(alloc_ptr_q);
      end
      if (dr_go) begin
        issue_ptr_q <= next_ent(issue_ptr_q);
      end
      if (head_go) begin
        head_ptr_q <= next_ent(head_ptr_q);
      end
      used_q <= used_q + {{(ENT_W - 1) {1'b0}}, alloc_go} - {{(ENT_W - 1) {1'b0}}, head_go};
      unissued_q <= unissued_q + {{(ENT_W - 1) {1'b0}}, alloc_go} - {{(ENT_W - 1) {1'b0}}, dr_go};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (alu_valid_q && (alu_ent_q == i[ENT_W-1:0])) begin
          ent_ready_q[i] <= 1'b1;
        end else if (head_go && (head_ptr_q == i[ENT_W-1:0])) begin
          ent_ready_q[i] <= 1'b0;
        end
      end
      if (head_go) begin
        out_valid_q <= 1'b1;
      end else if (out_go) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (alloc_go && (alloc_ptr_q == i[ENT_W-1:0])) begin
        ent_tid_q[i] <= ing_go ? ing_mw_tid : trk_mw_cancel_tid;
        ent_line_q[i] <= ing_go ? ing_mw_data : {LINE_BITS{1'b0}};
        ent_mask_q[i] <= ing_go ? ing_mw_mask : {LINE_BYTES{1'b0}};
        ent_cancel_q[i] <= !ing_go;
      end
      if (dr_go && (issue_ptr_q == i[ENT_W-1:0])) begin
        ent_poison_q[i] <= trk_aio_poison;
        ent_lline_q[i] <= trk_aio_lline;
        ent_word_q[i] <= trk_aio_addr[LINE_OFF_W-1:WORD_LSB];
        ent_wide_q[i] <= trk_aio_asize;
        ent_atomic_q[i] <= (trk_aio_opc == REQ_ATOMIC);
        ent_aop_q[i] <= trk_aio_aop;
      end
      if (arr_go && (arr_ent == i[ENT_W-1:0])) begin
        ent_line_q[i] <= arr_atomic ? dbuf_aio_rdata : arr_merged;
      end
      if (alu_valid_q && (alu_ent_q == i[ENT_W-1:0])) begin
        ent_result_q[i] <= alu_result;
      end
    end
    if (head_go) begin
      out_tid_q <= head_tid;
      out_lline_q <= head_lline;
      out_line_q <= head_line;
      out_poison_q <= head_poison;
    end
  end

  // completion follows the accepted line
  reg done_q;
  reg [HTAG_W-1:0] done_tid_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      done_tid_q <= {HTAG_W{1'b0}};
    end else begin
      done_q <= out_go;
      if (out_go) begin
        done_tid_q <= out_tid_q;
      end
    end
  end
  assign aio_done_valid = done_q;
  assign aio_done_tid   = done_tid_q;

  // the line is rebuilt from the slot, so only the byte offset of the address is used
  wire unused_aio = &{1'b0, trk_aio_addr[SYS_ADDR_W-1:LINE_OFF_W], trk_aio_addr[WORD_LSB-1:0], dbuf_aio_rvalid};

endmodule
