module vhn_trk_dwell_chk #(
    parameter integer TRK_N = 128,
    parameter integer TRK_EV_N = 20,
    // cycles of scheduling allowed per period, a figure of the testbench
    parameter integer SCHED_LIMIT = 4096
) (
    clk,
    rst_n,
    reg_timeout,
    sync_flood_req
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_regs.vh"
  `include "vhn_trk_state.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [TIMEOUT_W-1:0] reg_timeout;
  input logic sync_flood_req;

  localparam integer EV_LO = TRK_N - TRK_EV_N;

  // entry view
  logic [TRK_N-1:0] valid;
  logic [TRK_N-1:0] alloc;
  logic [TRK_N-1:0] memory_wait;
  logic [4:0] state[TRK_N];

  for (genvar g = 0; g < TRK_N; g++) begin : g_view
    assign valid[g] = u_tracker.ent_valid[g];
    assign alloc[g] = u_tracker.req_vec[g] || u_tracker.ev_vec[g];
    assign state[g] = u_tracker.g_ent[g].u_ent.st_q;
    assign memory_wait[g] = state[g] == S_DATA || state[g] == S_RSV || state[g] == S_MWR
        || state[g] == S_MWRW || state[g] == S_FIN;
  end

  // allocation order; an eviction allocated beside a request had its handshake first
  logic [TRK_N-1:0] older_q[TRK_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TRK_N; i++) older_q[i] <= '0;
    end else begin
      for (int i = 0; i < TRK_N; i++) begin
        if (alloc[i]) older_q[i] <= valid | ((i < EV_LO) ? u_tracker.ev_vec : '0);
        else older_q[i] <= older_q[i] & ~alloc;
      end
    end
  end

  // one period of the retirement bound at the live TIMEOUT value
  wire [3:0] prescale = reg_timeout[TIMEOUT_PRESCALE_LSB+:TIMEOUT_PRESCALE_W];
  wire [3:0] probe_limit = reg_timeout[TIMEOUT_PROBE_LSB+:TIMEOUT_LIMIT_W];
  wire [3:0] pull_limit = reg_timeout[TIMEOUT_PULL_LSB+:TIMEOUT_LIMIT_W];
  wire [3:0] credit_limit = reg_timeout[TIMEOUT_CREDIT_LSB+:TIMEOUT_LIMIT_W];
  wire timeouts_off = probe_limit == 0 || pull_limit == 0 || credit_limit == 0;
  longint period;
  assign period = longint'(probe_limit + 2 * pull_limit + 2 * credit_limit) << (prescale + 4);

  // A lookup and its replays count as one state. Cycles spent on memory, by the entry or by one
  // allocated before it, and cycles of a sync flood or of a timeout turned off are not counted,
  // because no limit applies to them.
  for (genvar g = 0; g < TRK_N; g++) begin : g_dwell
    logic [4:0] phase;
    logic [4:0] phase_q;
    logic counted;
    longint dwell_q;
    longint dwell;
    int ahead_q;
    int ahead;
    longint period_q;
    longint period_max;
    logic held;
    longint hold_q;
    longint hold;

    assign phase = (state[g] == S_LOOK) ? S_ISSUE : state[g];
    assign counted = state[g] != S_IDLE && state[g] != S_CHAIN && !sync_flood_req && !timeouts_off
        && !memory_wait[g] && (older_q[g] & valid & memory_wait) == '0;
    assign dwell = ((phase == phase_q) ? dwell_q : 0) + longint'(counted);
    assign ahead = (phase == phase_q) ? ahead_q : $countones(older_q[g] & valid);
    assign period_max = (phase == phase_q && period_q > period) ? period_q : period;
    assign held = state[g] == S_ORD && u_tracker.ord_hold[g];
    assign hold = held ? ((phase == phase_q) ? hold_q : 0) + longint'(counted) : 0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        phase_q <= S_IDLE;
        dwell_q <= 0;
        ahead_q <= 0;
        period_q <= 0;
        hold_q <= 0;
      end else begin
        phase_q <= phase;
        dwell_q <= dwell;
        ahead_q <= ahead;
        period_q <= period_max;
        hold_q <= hold;
      end
    end

    // an entry with k entries allocated before it leaves a state within k + 1 periods
    a_dwell :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[g] != S_IDLE && state[g] != S_CHAIN |-> dwell < longint'(ahead + 1) * (period_max + SCHED_LIMIT))
    else $error("entry %0d counted %0d cycles in state %0d with %0d entries ahead", g, dwell, state[g], ahead);

    // the posted-write order wait has the same bound, counted only while the hold is high
    a_order_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        held |-> hold < longint'(ahead + 1) * (period_max + SCHED_LIMIT))
    else $error("entry %0d held by the posted-write order for %0d counted cycles with %0d entries ahead", g, hold, ahead);
  end

endmodule

bind vhn_top vhn_trk_dwell_chk #(
    .TRK_N   (TRK_N),
    .TRK_EV_N(TRK_EV_N)
) u_dwell_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_timeout   (reg_timeout),
    .sync_flood_req(sync_flood_req)
);
