module vhn_pf_pend #(
    parameter integer TRK_N = 128,
    parameter integer SET_W = 13
) (
    clk,
    rst_n,
    enter_valid,
    enter_tid,
    enter_set,
    enter_way,
    leave_valid,
    leave_tid,
    match_set,
    match_ways
);

  // shared definitions, of which this module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;

  input wire clk;
  input wire rst_n;

  // reservation entered at P3
  input wire enter_valid;
  input wire [HTAG_W-1:0] enter_tid;
  input wire [SET_W-1:0] enter_set;
  input wire [PF_WAY_W-1:0] enter_way;

  // reservation dropped once the owner's update has passed P1
  input wire leave_valid;
  input wire [HTAG_W-1:0] leave_tid;

  // ways reserved in one set, P2
  input wire [SET_W-1:0] match_set;
  output reg [PF_WAYS-1:0] match_ways;

  reg [TRK_N-1:0] row_valid_q;
  reg [SET_W-1:0] row_set_q[0:TRK_N-1];
  reg [PF_WAY_W-1:0] row_way_q[0:TRK_N-1];

  wire [TID_W-1:0] enter_row = enter_tid[TID_W-1:0];
  wire [TID_W-1:0] leave_row = leave_tid[TID_W-1:0];

  // tids are HTAG_W bits at every size, and only the low bits index the table
  wire [HTAG_W-1:0] unused_tids = enter_tid ^ leave_tid;

  integer r;

  // a tid enters only while it has no update in flight, so enter and leave never meet on one row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= {TRK_N{1'b0}};
    end else begin
      for (r = 0; r < TRK_N; r = r + 1) begin
        if (enter_valid && (enter_row == r[TID_W-1:0])) begin
          row_valid_q[r] <= 1'b1;
        end else if (leave_valid && (leave_row == r[TID_W-1:0])) begin
          row_valid_q[r] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (enter_valid) begin
      row_set_q[enter_row] <= enter_set;
      row_way_q[enter_row] <= enter_way;
    end
  end

  // reserved ways of the looked-up set
  integer m;

  always @* begin
    match_ways = {PF_WAYS{1'b0}};
    for (m = 0; m < TRK_N; m = m + 1) begin
      if (row_valid_q[m] && (row_set_q[m] == match_set)) begin
        match_ways[row_way_q[m]] = 1'b1;
      end
    end
  end

endmodule
