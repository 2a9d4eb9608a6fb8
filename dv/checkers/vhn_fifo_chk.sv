module vhn_fifo_chk #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 4,
    parameter integer LEVEL_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    input logic [WIDTH-1:0] pop_data,
    input logic empty,
    input logic full,
    input logic [LEVEL_W-1:0] level
);

  // the level must be able to count a full queue
  initial begin
    if (DEPTH < 1 || (DEPTH >> LEVEL_W) != 0) begin
      $error("vhn_fifo: LEVEL_W %0d cannot hold DEPTH %0d", LEVEL_W, DEPTH);
    end
  end

  // handshake rules
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // level bookkeeping
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) <= DEPTH);
  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (level == 0));
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (int'(level) == DEPTH));
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> level == $past(
      level
  ) + ($past(
      push
  ) && (!$past(
      full
  ) || $past(
      pop
  ))) - ($past(
      pop
  ) && !$past(
      empty
  )));

  // the head holds still until it is popped
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop |=> $stable(pop_data));

  wire unused_data = ^push_data;

endmodule

bind vhn_fifo vhn_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
) u_chk (.*);
