module vhn_pf_room #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    clear,
    p3_valid,
    p3_tid,
    p3_wants_room,
    bie_ev_ok,
    bie_ev_free,
    room_take,
    room_wait
);

  // shared definitions, of which this module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;
  localparam integer COUNT_W = $clog2(TRK_N + 1);

  input wire clk;
  input wire rst_n;
  input wire clear;

  // lookup in P3, and whether it needs a victim
  input wire p3_valid;
  input wire [HTAG_W-1:0] p3_tid;
  input wire p3_wants_room;

  // eviction room of the back-invalidation engine
  input wire bie_ev_ok;
  input wire [COUNT_W-1:0] bie_ev_free;

  output wire room_take;
  output wire [TRK_N-1:0] room_wait;

  // tids are HTAG_W bits at every size, and only the low bits index the tables
  wire [TID_W-1:0] row = p3_tid[TID_W-1:0];
  wire [HTAG_W-1:0] unused_tid = p3_tid;

  // waiting transactions in the order in which they were first refused
  reg [TID_W-1:0] order_q[0:TRK_N-1];
  reg [TID_W-1:0] head_q;
  reg [TID_W-1:0] tail_q;
  reg [COUNT_W-1:0] count_q;
  reg [TRK_N-1:0] queued_q;
  reg [TRK_N-1:0] granted_q;
  reg [COUNT_W-1:0] promised_q;

  wire queue_empty = count_q == {COUNT_W{1'b0}};
  wire spare = promised_q < bie_ev_free;
  wire granted = granted_q[row];
  wire queued = queued_q[row];

  // A granted transaction keeps its unit of room until its lookup takes a victim or needs none.
  // Others take room only while nobody waits and a unit is not promised.
  assign room_take = p3_valid && p3_wants_room && bie_ev_ok && (granted || (queue_empty && spare));

  wire park = p3_valid && p3_wants_room && !room_take && !granted && !queued && !clear;
  wire settle = p3_valid && granted && (room_take || !p3_wants_room);
  wire grant = !queue_empty && spare && !clear;
  wire [TID_W-1:0] grant_row = order_q[head_q];

  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= {TID_W{1'b0}};
      tail_q <= {TID_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      queued_q <= {TRK_N{1'b0}};
      granted_q <= {TRK_N{1'b0}};
      promised_q <= {COUNT_W{1'b0}};
    end else if (clear) begin
      head_q <= {TID_W{1'b0}};
      tail_q <= {TID_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      queued_q <= {TRK_N{1'b0}};
      granted_q <= {TRK_N{1'b0}};
      promised_q <= {COUNT_W{1'b0}};
    end else begin
      if (park) begin
        tail_q <= tail_q + 1'b1;
      end
      if (grant) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + {{(COUNT_W - 1) {1'b0}}, park} - {{(COUNT_W - 1) {1'b0}}, grant};
      promised_q <= promised_q + {{(COUNT_W - 1) {1'b0}}, grant} - {{(COUNT_W - 1) {1'b0}}, settle};
      for (r = 0; r < TRK_N; r = r + 1) begin
        if (park && (row == r[TID_W-1:0])) begin
          queued_q[r] <= 1'b1;
        end else if (grant && (grant_row == r[TID_W-1:0])) begin
          queued_q[r] <= 1'b0;
        end
        if (grant && (grant_row == r[TID_W-1:0])) begin
          granted_q[r] <= 1'b1;
        end else if (settle && (row == r[TID_W-1:0])) begin
          granted_q[r] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (park) begin
      order_q[tail_q] <= row;
    end
  end

  assign room_wait = queued_q;

endmodule
