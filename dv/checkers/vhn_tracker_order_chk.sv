module vhn_tracker_order_chk #(
    parameter integer TRK_N = 128,
    parameter integer TRK_EV_N = 20
) (
    clk,
    rst_n
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_trk_state.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;

  localparam integer EV_LO = TRK_N - TRK_EV_N;

  // entry view
  logic [TRK_N-1:0] on_line;
  logic [TRK_N-1:0] head;
  logic [TRK_N-1:0] busy;
  logic [TRK_N-1:0] alloc;
  logic [LOCAL_LINE_W-1:0] line[TRK_N];

  for (genvar g = 0; g < TRK_N; g++) begin : g_view
    assign on_line[g] = vhn_tracker.ent_valid[g] && vhn_tracker.ent_linked[g];
    assign head[g] = on_line[g] && !vhn_tracker.ent_chained[g];
    assign busy[g] = vhn_tracker.ent_mrd_ready[g] || vhn_tracker.ent_pf_ready[g]
        || vhn_tracker.ent_pf_update[g] || vhn_tracker.ent_prb_ready[g]
        || vhn_tracker.ent_rsp_ready[g] || vhn_tracker.ent_rsv_ready[g]
        || vhn_tracker.ent_mwr_ready[g];
    assign alloc[g] = vhn_tracker.req_vec[g] || vhn_tracker.ev_vec[g];
    assign line[g] = vhn_tracker.ent_lline[g*LOCAL_LINE_W+:LOCAL_LINE_W];
  end

  // allocation order; an eviction allocated beside a request had its handshake first
  logic [TRK_N-1:0] older_q[TRK_N];
  logic [TRK_N-1:0] had_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TRK_N; i++) older_q[i] <= '0;
      had_line_q <= '0;
    end else begin
      for (int i = 0; i < TRK_N; i++) begin
        if (alloc[i]) begin
          older_q[i] <= vhn_tracker.ent_valid | ((i < EV_LO) ? vhn_tracker.ev_vec : '0);
        end else begin
          older_q[i] <= older_q[i] & ~alloc;
        end
      end
      had_line_q <= (had_line_q | on_line) & vhn_tracker.ent_valid & ~alloc;
    end
  end

  // one head per line, and it is the oldest entry of its line
  logic [TRK_N-1:0] second_head;
  logic [TRK_N-1:0] older_waits;

  always_comb begin
    second_head = '0;
    older_waits = '0;
    for (int g = 0; g < TRK_N; g++) begin
      for (int h = 0; h < TRK_N; h++) begin
        if (h != g && line[g] == line[h]) begin
          if (h > g && head[g] && head[h]) second_head[g] = 1'b1;
          if (head[g] && on_line[h] && older_q[g][h]) older_waits[g] = 1'b1;
        end
      end
    end
  end

  a_one_head :
  assert property (@(posedge clk) disable iff (!rst_n) second_head == '0);
  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) older_waits == '0);

  // an entry waiting on its line, or one that handed its line on, starts no work
  a_chained_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (vhn_tracker.ent_chained & busy) == '0);
  a_handed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (had_line_q & ~on_line & busy) == '0);

endmodule

bind vhn_tracker vhn_tracker_order_chk #(
    .TRK_N   (TRK_N),
    .TRK_EV_N(TRK_EV_N)
) u_order_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
