module vhn_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer LEVEL_W = 3,
    parameter integer REGISTERED_HEAD = 0
) (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    pop_data,
    empty,
    full,
    level
);

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] pop_data;
  output wire empty;
  output wire full;
  output wire [LEVEL_W-1:0] level;

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer PTR_LAST = DEPTH - 1;

  reg [WIDTH-1:0] slot_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [LEVEL_W-1:0] level_q;

  wire do_push = push && (!full || pop);
  wire do_pop = pop && !empty;

  // pointers and level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      level_q  <= {LEVEL_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        level_q <= level_q + 1'b1;
      end else if (do_pop && !do_push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // storage is not reset; the level says which slots hold data
  always @(posedge clk) begin
    if (do_push) begin
      slot_q[wr_ptr_q] <= push_data;
    end
  end

  generate
    if (REGISTERED_HEAD != 0) begin : g_head
      // the head word is kept in a register of its own, loaded with the word that the next cycle
      // reads, so that the slot mux sits before the clock instead of behind it
      wire [PTR_W-1:0] next_ptr = (rd_ptr_q == PTR_LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} :
          rd_ptr_q + 1'b1;
      wire [WIDTH-1:0] next_word = (do_push && (wr_ptr_q == next_ptr)) ? push_data :
          slot_q[next_ptr];
      reg [WIDTH-1:0] head_q;
      wire [WIDTH-1:0] same_word = (do_push && (wr_ptr_q == rd_ptr_q)) ? push_data : head_q;

      always @(posedge clk) begin
        head_q <= do_pop ? next_word : same_word;
      end

      assign pop_data = head_q;
    end else if ((1 << PTR_W) == DEPTH) begin : g_read
      assign pop_data = slot_q[rd_ptr_q];
    end else begin : g_read_guarded
      // a depth that is not a power of two leaves pointer values that never occur; they read zero
      // so that simulation and the netlist agree
      assign pop_data = (rd_ptr_q <= PTR_LAST[PTR_W-1:0]) ? slot_q[rd_ptr_q] : {WIDTH{1'b0}};
    end
  endgenerate

  assign empty = (level_q == {LEVEL_W{1'b0}});
  assign full  = (level_q == DEPTH[LEVEL_W-1:0]);
  assign level = level_q;

endmodule
