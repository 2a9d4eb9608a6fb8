module vhn_atomic_io_chk (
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
    used_q,
    unissued_q,
    ent_ready_q,
    head_ptr_q,
    head_go,
    arr_go,
    trk_aio_poison,
    trk_mw_cancel_valid,
    trk_mw_cancel_tid,
    aio_cancel_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ENTRIES = 6;
  localparam int ENT_W = 3;

  input logic clk;
  input logic rst_n;
  input logic ing_mw_valid;
  input logic [HTAG_W-1:0] ing_mw_tid;
  input logic [LINE_BITS-1:0] ing_mw_data;
  input logic [LINE_BYTES-1:0] ing_mw_mask;
  input logic aio_ing_ready;
  input logic [HTAG_W-1:0] aio_query_tid;
  input logic [LOCAL_LINE_W-1:0] trk_aio_lline;
  input logic [SYS_ADDR_W-1:0] trk_aio_addr;
  input logic [3:0] trk_aio_opc;
  input logic [REQ_AOP_W-1:0] trk_aio_aop;
  input logic trk_aio_asize;
  input logic aio_dr_valid;
  input logic [HTAG_W-1:0] aio_dr_slot;
  input logic dbuf_aio_rready;
  input logic dbuf_aio_rvalid;
  input logic [LINE_BITS-1:0] dbuf_aio_rdata;
  input logic aio_mwr_valid;
  input logic [HTAG_W-1:0] aio_mwr_tid;
  input logic [LOCAL_LINE_W-1:0] aio_mwr_lline;
  input logic [LINE_BITS-1:0] aio_mwr_data;
  input logic aio_mwr_poison;
  input logic mem_aio_ready;
  input logic aio_done_valid;
  input logic [HTAG_W-1:0] aio_done_tid;
  input logic [ENT_W-1:0] used_q;
  input logic [ENT_W-1:0] unissued_q;
  input logic [ENTRIES-1:0] ent_ready_q;
  input logic [ENT_W-1:0] head_ptr_q;
  input logic head_go;
  input logic arr_go;
  input logic trk_aio_poison;
  input logic trk_mw_cancel_valid;
  input logic [HTAG_W-1:0] trk_mw_cancel_tid;
  input logic aio_cancel_ready;

  wire ing_fire = ing_mw_valid && aio_ing_ready;
  wire cancel_fire = trk_mw_cancel_valid && aio_cancel_ready;
  wire dr_fire = aio_dr_valid && dbuf_aio_rready;
  wire mwr_fire = aio_mwr_valid && mem_aio_ready;

  // a flop whose reset net starts low sees no falling edge in simulation and is cleared only by the
  // first clock edge, so the reset check starts after one edge in reset
  bit reset_seen_q = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;

  // nothing is accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen_q && !rst_n |-> !(aio_ing_ready || aio_dr_valid || aio_mwr_valid ||
      aio_done_valid));

  // handshakes
  a_ing_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ing_mw_valid && !aio_ing_ready |=>
      ing_mw_valid && $stable(
      {ing_mw_tid, ing_mw_data, ing_mw_mask}
  ));
  a_dr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aio_dr_valid && !dbuf_aio_rready |=>
      aio_dr_valid && $stable(
      aio_dr_slot
  ));
  a_mwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aio_mwr_valid && !mem_aio_ready |=>
      aio_mwr_valid && $stable(
      {aio_mwr_tid, aio_mwr_lline, aio_mwr_data, aio_mwr_poison}
  ));
  a_query_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) aio_dr_valid |-> aio_query_tid == aio_dr_slot);

  // entry buffer
  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= ENTRIES && unissued_q <= used_q);
  a_no_alloc_full :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_fire || cancel_fire) |-> used_q < ENTRIES);
  a_cancel_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_fire |-> !ing_mw_valid);
  a_issue_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) aio_dr_valid |-> unissued_q != 0);
  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) head_go |-> ent_ready_q[head_ptr_q]);
  a_data_timing :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_aio_rvalid == arr_go);

  // completion follows the accepted line
  a_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n) mwr_fire |=> aio_done_valid &&
      aio_done_tid == $past(
      aio_mwr_tid
  ));
  a_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) aio_done_valid |-> $past(mwr_fire));

  // reference merge, computed from the pulled data, the entry fields and the old line
  logic [2**HTAG_W-1:0] open_q;
  logic [LINE_BITS-1:0] new_q[2**HTAG_W];
  logic [LINE_BYTES-1:0] mask_q[2**HTAG_W];
  logic [LINE_BITS-1:0] expect_q[2**HTAG_W];
  logic [LOCAL_LINE_W-1:0] lline_q[2**HTAG_W];
  logic [5:0] offset_q[2**HTAG_W];
  logic atomic_q[2**HTAG_W];
  logic [REQ_AOP_W-1:0] aop_q[2**HTAG_W];
  logic wide_q[2**HTAG_W];
  logic cancel_q[2**HTAG_W];
  logic poison_q[2**HTAG_W];
  int read_tid_q[$];

  function automatic logic [LINE_BITS-1:0] reference(input logic [LINE_BITS-1:0] old_line,
                                                     input logic [HTAG_W-1:0] tid);
    logic [LINE_BITS-1:0] line;
    int bytes;
    int base;
    logic [63:0] old_value;
    logic [63:0] operand;
    logic [63:0] swap;
    logic [63:0] result;
    line = old_line;
    if (cancel_q[tid]) return line;
    if (!atomic_q[tid]) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (mask_q[tid][b]) line[8*b+:8] = new_q[tid][8*b+:8];
      end
      return line;
    end
    bytes = wide_q[tid] ? 8 : 4;
    base = int'(offset_q[tid]) / bytes * bytes;
    old_value = '0;
    operand = '0;
    swap = '0;
    for (int b = 0; b < bytes; b++) begin
      old_value[8*b+:8] = old_line[8*(base+b)+:8];
      operand[8*b+:8] = new_q[tid][8*(base+b)+:8];
      swap[8*b+:8] = new_q[tid][8*((base^8)+b)+:8];
    end
    case (aop_q[tid])
      AOP_ADD:  result = old_value + operand;
      AOP_AND:  result = old_value & operand;
      AOP_OR:   result = old_value | operand;
      AOP_XOR:  result = old_value ^ operand;
      AOP_SWAP: result = operand;
      AOP_CAS:  result = (old_value == operand) ? swap : old_value;
      default:  result = old_value;
    endcase
    for (int b = 0; b < bytes; b++) line[8*(base+b)+:8] = result[8*b+:8];
    return line;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      read_tid_q.delete();
    end else begin
      if (ing_fire) begin
        open_q[ing_mw_tid] <= 1'b1;
        new_q[ing_mw_tid]  <= ing_mw_data;
        mask_q[ing_mw_tid] <= ing_mw_mask;
        cancel_q[ing_mw_tid] <= 1'b0;
      end
      if (cancel_fire) begin
        open_q[trk_mw_cancel_tid] <= 1'b1;
        cancel_q[trk_mw_cancel_tid] <= 1'b1;
      end
      if (dr_fire) begin
        read_tid_q.push_back(int'(aio_dr_slot));
        lline_q[aio_dr_slot] <= trk_aio_lline;
        offset_q[aio_dr_slot] <= trk_aio_addr[LINE_OFF_W-1:0];
        atomic_q[aio_dr_slot] <= (trk_aio_opc == REQ_ATOMIC);
        aop_q[aio_dr_slot] <= trk_aio_aop;
        wide_q[aio_dr_slot] <= trk_aio_asize;
        poison_q[aio_dr_slot] <= trk_aio_poison;
      end
      if (dbuf_aio_rvalid && read_tid_q.size() > 0) begin
        automatic int tid = read_tid_q.pop_front();
        expect_q[tid] <= reference(dbuf_aio_rdata, tid[HTAG_W-1:0]);
      end
      if (aio_done_valid) open_q[aio_done_tid] <= 1'b0;
    end
  end

  a_tid_once :
  assert property (@(posedge clk) disable iff (!rst_n) ing_fire |-> !open_q[ing_mw_tid]);
  a_cancel_once :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_fire |-> !open_q[trk_mw_cancel_tid]);
  // the merged line keeps the poison of the line it was merged into
  a_merged_poison :
  assert property (@(posedge clk) disable iff (!rst_n) aio_mwr_valid |->
      aio_mwr_poison == poison_q[aio_mwr_tid]);
  a_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) aio_dr_valid |-> open_q[aio_dr_slot]);
  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) aio_mwr_valid |-> open_q[aio_mwr_tid]);
  a_merged_line :
  assert property (@(posedge clk) disable iff (!rst_n) aio_mwr_valid |->
      aio_mwr_data == expect_q[aio_mwr_tid] && aio_mwr_lline == lline_q[aio_mwr_tid]);

  // An old line with unknown bits makes the two sides of a_merged_line unknown as well, so it is
  // reported here under its own name. A line that nothing supplied reads as zero.
  a_old_line_known :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_aio_rvalid |-> !$isunknown(
      dbuf_aio_rdata
  ));
  a_merged_known :
  assert property (@(posedge clk) disable iff (!rst_n) aio_mwr_valid |-> !$isunknown(
      {aio_mwr_lline, aio_mwr_data, aio_mwr_poison}
  ));

endmodule

bind vhn_atomic_io vhn_atomic_io_chk u_chk (.*);
