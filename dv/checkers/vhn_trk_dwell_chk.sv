module vhn_trk_dwell_chk #(
    parameter integer TRK_N = 128,
    parameter integer TRK_EV_N = 20,
    // cycles of scheduling allowed per period or per state, a figure of the testbench
    parameter integer SCHED_LIMIT = 4096
) (
    clk,
    rst_n,
    reg_timeout,
    sync_flood_req,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bready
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
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic m_axi_bvalid;
  input logic m_axi_bready;

  localparam integer EV_LO = TRK_N - TRK_EV_N;

  // 19 states, a lookup with its replays as one, and the memory write of a late loss twice
  localparam integer WORK_STATES = 21;
  localparam integer ORDER_LAG = 4;

  // entry view
  logic [TRK_N-1:0] valid;
  logic [TRK_N-1:0] alloc;
  logic [TRK_N-1:0] memory_wait;
  logic [TRK_N-1:0] evict_wait;
  logic [4:0] state[TRK_N];

  for (genvar g = 0; g < TRK_N; g++) begin : g_view
    assign valid[g] = u_tracker.ent_valid[g];
    assign alloc[g] = u_tracker.req_vec[g] || u_tracker.ev_vec[g];
    assign state[g] = u_tracker.g_ent[g].u_ent.st_q;
    assign memory_wait[g] = state[g] == S_DATA || state[g] == S_RSV || state[g] == S_MWR
        || state[g] == S_MWRW || state[g] == S_FIN;
    assign evict_wait[g] = state[g] == S_EVW;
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

  // An entry that waits for its victim's eviction is taken as on memory while any entry is,
  // because the eviction is allocated after it and can wait on memory itself or behind other
  // entries of the victim line.
  wire any_memory_wait = (valid & memory_wait) != '0;
  wire [TRK_N-1:0] on_memory = valid & (memory_wait | (evict_wait & {TRK_N{any_memory_wait}}));

  // answers the memory owes
  int reads_open;
  int addresses_open;
  int data_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= 0;
      addresses_open <= 0;
      data_open <= 0;
    end else begin
      reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready)
          - int'(m_axi_rvalid && m_axi_rready);
      addresses_open <= addresses_open + int'(m_axi_awvalid && m_axi_awready)
          - int'(m_axi_bvalid && m_axi_bready);
      data_open <= data_open + int'(m_axi_wvalid && m_axi_wready)
          - int'(m_axi_bvalid && m_axi_bready);
    end
  end

  // an R or B beat that the home leaves waiting is answered already
  int reads_owed;
  int writes_owed;
  assign reads_owed = reads_open - int'(m_axi_rvalid && !m_axi_rready);
  assign writes_owed = ((addresses_open < data_open) ? addresses_open : data_open)
      - int'(m_axi_bvalid && !m_axi_bready);
  wire memory_owes = reads_owed > 0 || writes_owed > 0
      || (m_axi_arvalid && !m_axi_arready) || (m_axi_awvalid && !m_axi_awready)
      || (m_axi_wvalid && !m_axi_wready);

  // Cycles of a sync flood or of a timeout turned off are not counted, nor cycles in which the
  // memory owes an answer while the entry or one allocated before it is on memory, because no
  // limit applies to them. An entry works outside its chain and order waits for less than one
  // period at the largest TIMEOUT value of its life plus SCHED_LIMIT cycles per state. The oldest
  // entry retires within that plus the order lag, and every entry within TRK_N such periods.
  for (genvar g = 0; g < TRK_N; g++) begin : g_retire
    wire live = valid[g];
    wire oldest = live && (older_q[g] & valid) == '0;
    wire working = live && state[g] != S_CHAIN && state[g] != S_ORD;
    wire behind_memory = on_memory[g] || (older_q[g] & on_memory) != '0;
    wire counted = !sync_flood_req && !timeouts_off && !(memory_owes && behind_memory);
    longint period_q;
    longint period_max;
    longint work_limit;
    longint work_q;
    longint lead_q;
    longint age_q;

    assign period_max = (period_q > period) ? period_q : period;
    assign work_limit = longint'(WORK_STATES) * SCHED_LIMIT + period_max;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        period_q <= 0;
        work_q <= 0;
        lead_q <= 0;
        age_q <= 0;
      end else begin
        period_q <= live ? period_max : 0;
        work_q <= live ? work_q + longint'(working && counted) : 0;
        lead_q <= oldest ? lead_q + longint'(counted) : 0;
        age_q <= live ? age_q + longint'(counted) : 0;
      end
    end

    a_own_work :
    assert property (@(posedge clk) disable iff (!rst_n) work_q < work_limit)
    else
      $error("entry %0d worked %0d counted cycles outside its waits, limit %0d", g, work_q,
             work_limit);
    a_retire_lead :
    assert property (@(posedge clk) disable iff (!rst_n) lead_q < work_limit + ORDER_LAG + 1)
    else $error("entry %0d still live %0d counted cycles after it became the oldest", g, lead_q);
    a_retire_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        age_q < longint'(TRK_N) * (work_limit + ORDER_LAG + 1))
    else $error("entry %0d live for %0d counted cycles", g, age_q);
  end

endmodule

bind vhn_top vhn_trk_dwell_chk #(
    .TRK_N   (TRK_N),
    .TRK_EV_N(TRK_EV_N)
) u_dwell_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_timeout   (reg_timeout),
    .sync_flood_req(sync_flood_req),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready)
);
