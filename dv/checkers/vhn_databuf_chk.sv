module vhn_databuf_chk #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    trk_alloc_valid,
    trk_alloc_tid,
    ing_dw_valid,
    ing_dw_slot,
    ing_dw_data,
    dbuf_ing_ready,
    mem_dw_valid,
    mem_dw_slot,
    mem_dw_data,
    dbuf_mem_wready,
    dbuf_mem_wdropped,
    egr_dr_valid,
    egr_dr_slot,
    dbuf_egr_rready,
    dbuf_egr_rvalid,
    dbuf_egr_rdata,
    mem_dr_valid,
    mem_dr_slot,
    dbuf_mem_rready,
    dbuf_mem_rvalid,
    dbuf_mem_rdata,
    aio_dr_valid,
    aio_dr_slot,
    dbuf_aio_rready,
    dbuf_aio_rvalid,
    dbuf_aio_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic trk_alloc_valid;
  input logic [HTAG_W-1:0] trk_alloc_tid;
  input logic ing_dw_valid;
  input logic [HTAG_W-1:0] ing_dw_slot;
  input logic [LINE_BITS-1:0] ing_dw_data;
  input logic dbuf_ing_ready;
  input logic mem_dw_valid;
  input logic [HTAG_W-1:0] mem_dw_slot;
  input logic [LINE_BITS-1:0] mem_dw_data;
  input logic dbuf_mem_wready;
  input logic dbuf_mem_wdropped;
  input logic egr_dr_valid;
  input logic [HTAG_W-1:0] egr_dr_slot;
  input logic dbuf_egr_rready;
  input logic dbuf_egr_rvalid;
  input logic [LINE_BITS-1:0] dbuf_egr_rdata;
  input logic mem_dr_valid;
  input logic [HTAG_W-1:0] mem_dr_slot;
  input logic dbuf_mem_rready;
  input logic dbuf_mem_rvalid;
  input logic [LINE_BITS-1:0] dbuf_mem_rdata;
  input logic aio_dr_valid;
  input logic [HTAG_W-1:0] aio_dr_slot;
  input logic dbuf_aio_rready;
  input logic dbuf_aio_rvalid;
  input logic [LINE_BITS-1:0] dbuf_aio_rdata;

  // a reader waits behind the two others of its bank and the memory write of its slot
  localparam integer MAX_WAIT = 4;

  wire ing_acc = ing_dw_valid && dbuf_ing_ready;
  wire mem_w_acc = mem_dw_valid && dbuf_mem_wready;
  wire mem_w_store = mem_w_acc && !dbuf_mem_wdropped;
  wire egr_acc = egr_dr_valid && dbuf_egr_rready;
  wire mem_r_acc = mem_dr_valid && dbuf_mem_rready;
  wire aio_acc = aio_dr_valid && dbuf_aio_rready;

  // slots stay inside the tracker
  a_ing_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) ing_dw_valid |-> int'(ing_dw_slot) < TRK_N);
  a_mem_w_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) mem_dw_valid |-> int'(mem_dw_slot) < TRK_N);
  a_egr_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) egr_dr_valid |-> int'(egr_dr_slot) < TRK_N);
  a_mem_r_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) mem_dr_valid |-> int'(mem_dr_slot) < TRK_N);
  a_aio_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) aio_dr_valid |-> int'(aio_dr_slot) < TRK_N);

  // read data follows acceptance by exactly the read latency, and only then
  a_egr_lat :
  assert property (@(posedge clk) disable iff (!rst_n) egr_acc |-> ##DBUF_RD_LAT dbuf_egr_rvalid);
  a_egr_only :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_egr_rvalid |-> $past(
      egr_acc, DBUF_RD_LAT
  ));
  a_mem_lat :
  assert property (@(posedge clk) disable iff (!rst_n) mem_r_acc |-> ##DBUF_RD_LAT dbuf_mem_rvalid);
  a_mem_only :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_mem_rvalid |-> $past(
      mem_r_acc, DBUF_RD_LAT
  ));
  a_aio_lat :
  assert property (@(posedge clk) disable iff (!rst_n) aio_acc |-> ##DBUF_RD_LAT dbuf_aio_rvalid);
  a_aio_only :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_aio_rvalid |-> $past(
      aio_acc, DBUF_RD_LAT
  ));

  // no requester starves
  a_ing_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ing_dw_valid && !dbuf_ing_ready) [* MAX_WAIT] |=> !ing_dw_valid || dbuf_ing_ready);
  a_mem_w_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_dw_valid && !dbuf_mem_wready) [* MAX_WAIT] |=> !mem_dw_valid || dbuf_mem_wready);
  a_egr_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (egr_dr_valid && !dbuf_egr_rready) [* MAX_WAIT] |=> !egr_dr_valid || dbuf_egr_rready);
  a_mem_r_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_dr_valid && !dbuf_mem_rready) [* MAX_WAIT] |=> !mem_dr_valid || dbuf_mem_rready);
  a_aio_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aio_dr_valid && !dbuf_aio_rready) [* MAX_WAIT] |=> !aio_dr_valid || dbuf_aio_rready);

  // the bank of a slot is its low bit; a dropped memory write takes no bank
  wire same_bank_w = ing_dw_slot[0] == mem_dw_slot[0];

  a_one_write_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_acc && mem_w_store && same_bank_w));
  a_one_read_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(egr_acc && mem_r_acc && egr_dr_slot[0] == mem_dr_slot[0])
      && !(egr_acc && aio_acc && egr_dr_slot[0] == aio_dr_slot[0])
      && !(mem_r_acc && aio_acc && mem_dr_slot[0] == aio_dr_slot[0]));

  // a row is never read and written in one cycle
  function automatic logic reads_slot(input logic [HTAG_W-1:0] slot);
    reads_slot = (egr_acc && egr_dr_slot == slot) || (mem_r_acc && mem_dr_slot == slot)
        || (aio_acc && aio_dr_slot == slot);
  endfunction

  a_no_read_of_ing_write :
  assert property (@(posedge clk) disable iff (!rst_n) ing_acc |-> !reads_slot(ing_dw_slot));
  a_no_read_of_mem_write :
  assert property (@(posedge clk) disable iff (!rst_n) mem_w_store |-> !reads_slot(mem_dw_slot));

  // memory data waits only for socket data of its bank, never for a reader
  a_mem_w_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dw_valid && !dbuf_mem_wready |-> ing_acc && same_bank_w);
  a_mem_w_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dw_valid && !dbuf_mem_wready ##1 mem_dw_valid && $stable(mem_dw_slot)
      |-> dbuf_mem_wready);

  // socket data waits for memory data of its bank or for a reader of its slot
  a_ing_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dw_valid && !dbuf_ing_ready |-> (mem_w_store && same_bank_w)
      || (egr_dr_valid && egr_dr_slot == ing_dw_slot)
      || (mem_dr_valid && mem_dr_slot == ing_dw_slot)
      || (aio_dr_valid && aio_dr_slot == ing_dw_slot));

  // a reader waits for another reader of its bank or for memory data of its slot
  a_egr_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_dr_valid && !dbuf_egr_rready |-> (mem_r_acc && mem_dr_slot[0] == egr_dr_slot[0])
      || (aio_acc && aio_dr_slot[0] == egr_dr_slot[0])
      || (mem_dw_valid && mem_dw_slot == egr_dr_slot));
  a_mem_r_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dr_valid && !dbuf_mem_rready |-> (egr_acc && egr_dr_slot[0] == mem_dr_slot[0])
      || (aio_acc && aio_dr_slot[0] == mem_dr_slot[0])
      || (mem_dw_valid && mem_dw_slot == mem_dr_slot));
  a_aio_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      aio_dr_valid && !dbuf_aio_rready |-> (egr_acc && egr_dr_slot[0] == aio_dr_slot[0])
      || (mem_r_acc && mem_dr_slot[0] == aio_dr_slot[0])
      || (mem_dw_valid && mem_dw_slot == aio_dr_slot));

  // landed bits and the memory drop rule
  logic [TRK_N-1:0] landed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed <= '0;
    end else begin
      if (ing_acc) landed[ing_dw_slot] <= 1'b1;
      if (trk_alloc_valid) landed[trk_alloc_tid] <= 1'b0;
    end
  end

  a_drop_only_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) dbuf_mem_wdropped |-> mem_w_acc);
  a_drop_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_w_acc |-> dbuf_mem_wdropped == (landed[mem_dw_slot]
                                          || (ing_dw_valid && (ing_dw_slot == mem_dw_slot))));

  // contents: every read returns the last line stored in its slot since the slot was
  // allocated, or zero if there is none
  logic [LINE_BITS-1:0] shadow[TRK_N];
  logic [TRK_N-1:0] filled;
  logic [LINE_BITS-1:0] expect_egr[DBUF_RD_LAT];
  logic [LINE_BITS-1:0] expect_mem[DBUF_RD_LAT];
  logic [LINE_BITS-1:0] expect_aio[DBUF_RD_LAT];
  logic [DBUF_RD_LAT-1:0] known_egr, known_mem, known_aio;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled    <= '0;
      known_egr <= '0;
      known_mem <= '0;
      known_aio <= '0;
    end else begin
      if (ing_acc) begin
        shadow[ing_dw_slot]  <= ing_dw_data;
        filled[ing_dw_slot] <= 1'b1;
      end
      if (mem_w_store) begin
        shadow[mem_dw_slot]  <= mem_dw_data;
        filled[mem_dw_slot] <= 1'b1;
      end
      if (trk_alloc_valid) filled[trk_alloc_tid] <= 1'b0;
      known_egr[0]  <= egr_acc;
      known_mem[0]  <= mem_r_acc;
      known_aio[0]  <= aio_acc;
      expect_egr[0] <= filled[egr_dr_slot] ? shadow[egr_dr_slot] : '0;
      expect_mem[0] <= filled[mem_dr_slot] ? shadow[mem_dr_slot] : '0;
      expect_aio[0] <= filled[aio_dr_slot] ? shadow[aio_dr_slot] : '0;
      for (int i = 1; i < DBUF_RD_LAT; i++) begin
        known_egr[i]  <= known_egr[i-1];
        known_mem[i]  <= known_mem[i-1];
        known_aio[i]  <= known_aio[i-1];
        expect_egr[i] <= expect_egr[i-1];
        expect_mem[i] <= expect_mem[i-1];
        expect_aio[i] <= expect_aio[i-1];
      end
    end
  end

  // exact compare, unknown bits included
  a_egr_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_egr_rvalid && known_egr[DBUF_RD_LAT-1] |-> dbuf_egr_rdata === expect_egr[DBUF_RD_LAT-1]);
  a_mem_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_mem_rvalid && known_mem[DBUF_RD_LAT-1] |-> dbuf_mem_rdata === expect_mem[DBUF_RD_LAT-1]);
  a_aio_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbuf_aio_rvalid && known_aio[DBUF_RD_LAT-1] |-> dbuf_aio_rdata === expect_aio[DBUF_RD_LAT-1]);

endmodule

bind vhn_databuf vhn_databuf_chk #(.TRK_N(TRK_N)) u_chk (.*);
