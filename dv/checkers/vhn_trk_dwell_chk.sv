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
    m_axi_bready,
    pf_ev_valid_p3,
    pf_ev_waiter_p3,
    bie_ev_valid,
    trk_ev_ready,
    trk_ev_tid,
    trk_ev_retire_valid,
    trk_ev_retire_tid,
    bie_release_valid,
    bie_release_tid,
    pf_room_wait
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
  input logic pf_ev_valid_p3;
  input logic [HTAG_W-1:0] pf_ev_waiter_p3;
  input logic bie_ev_valid;
  input logic trk_ev_ready;
  input logic [HTAG_W-1:0] trk_ev_tid;
  input logic trk_ev_retire_valid;
  input logic [HTAG_W-1:0] trk_ev_retire_tid;
  input logic bie_release_valid;
  input logic [HTAG_W-1:0] bie_release_tid;
  input logic [TRK_N-1:0] pf_room_wait;

  localparam integer EV_LO = TRK_N - TRK_EV_N;

  // 19 states, a lookup with its replays as one, and the memory write of a late loss twice
  localparam integer WORK_STATES = 21;
  localparam integer ORDER_LAG = 4;

  // victims the engine can hold, with room to spare, and the lags of a hand-over and a release
  localparam integer VICTIM_N = 8;
  localparam integer ALLOC_LAG = 3;
  localparam integer RELEASE_LAG = 4;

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

  // A lookup refused eviction room waits for evictions of other lines to retire, and the eviction
  // wait for the victim's own, so both wait on entries that can be younger than the waiter.
  wire [TRK_N-1:0] room_wait = valid & pf_room_wait;
  wire [TRK_N-1:0] eviction_block = valid & (evict_wait | pf_room_wait);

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
  // allocated before it, cycles of a sync flood or of a timeout turned off, cycles refused eviction
  // room, and order-wait cycles behind an older entry that waits on evictions are not counted,
  // because no limit of the entry's own applies to them.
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
        && !memory_wait[g] && (older_q[g] & valid & memory_wait) == '0 && !room_wait[g]
        && !(state[g] == S_ORD && (older_q[g] & eviction_block) != '0);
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

    // An entry with k entries allocated before it leaves a state within k + 1 periods. The eviction
    // wait is left out, because the eviction and the entries ahead of it can be younger.
    a_dwell :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[g] != S_IDLE && state[g] != S_CHAIN && !evict_wait[g]
        |-> dwell < longint'(ahead + 1) * (period_max + SCHED_LIMIT))
    else $error("entry %0d counted %0d cycles in state %0d with %0d entries ahead", g, dwell, state[g], ahead);

    // the posted-write order wait has the same bound, counted only while the hold is high
    a_order_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        held |-> hold < longint'(ahead + 1) * (period_max + SCHED_LIMIT))
    else $error("entry %0d held by the posted-write order for %0d counted cycles with %0d entries ahead", g, hold, ahead);
  end

  // An entry that waits for its victim's eviction is taken as on memory while any entry is, for
  // the life of the entries behind it only, because the eviction is allocated after it and can
  // wait on memory itself or behind other entries of the victim line.
  wire any_memory_wait = (valid & memory_wait) != '0;
  wire [TRK_N-1:0] on_memory = valid & memory_wait;
  wire [TRK_N-1:0] on_memory_life = valid & (memory_wait | (evict_wait & {TRK_N{any_memory_wait}}));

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
  // limit applies to them. An entry works outside its chain, order, room and eviction waits for
  // less than one period at the largest TIMEOUT value of its life plus SCHED_LIMIT cycles per
  // state. The oldest entry retires within that plus the order lag, not counting its room and
  // eviction waits, and every entry within TRK_N such periods.
  for (genvar g = 0; g < TRK_N; g++) begin : g_retire
    wire live = valid[g];
    wire oldest = live && (older_q[g] & valid) == '0;
    wire working = live && state[g] != S_CHAIN && state[g] != S_ORD && !eviction_block[g];
    wire behind_memory = on_memory[g] || (older_q[g] & on_memory) != '0;
    wire behind_memory_life = on_memory_life[g] || (older_q[g] & on_memory_life) != '0;
    wire counted = !sync_flood_req && !timeouts_off && !(memory_owes && behind_memory);
    wire counted_life = !sync_flood_req && !timeouts_off && !(memory_owes && behind_memory_life);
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
        lead_q <= oldest ? lead_q + longint'(counted && !eviction_block[g]) : 0;
        age_q <= live ? age_q + longint'(counted_life) : 0;
      end
    end

    a_own_work :
    assert property (@(posedge clk) disable iff (!rst_n) work_q < work_limit)
    else
      $error("entry %0d worked %0d counted cycles outside its waits, limit %0d", g,
             $sampled(work_q), $sampled(work_limit));
    a_retire_lead :
    assert property (@(posedge clk) disable iff (!rst_n) lead_q < work_limit + ORDER_LAG + 1)
    else
      $error("entry %0d still live %0d counted cycles after it became the oldest", g,
             $sampled(lead_q));
    a_retire_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        age_q < longint'(TRK_N) * (work_limit + ORDER_LAG + 1))
    else $error("entry %0d live for %0d counted cycles", g, $sampled(age_q));
  end

  // victims of the back-invalidation engine, from its handshakes rather than its waiter table
  logic retire_q;
  int retire_waiter_q;
  int queue_q[VICTIM_N];
  int queue_count_q;
  int owner_q[TRK_N];
  logic [TRK_N-1:0] taken_q;
  logic [TRK_N-1:0] evicting_q;
  logic [TRK_N-1:0] victim_seen_q;
  int taken_age_q[TRK_N];

  // A release without a retirement in the cycle before is the drop of the queue head, which the
  // engine made a cycle earlier. Its next head can be taken in the cycle that shows the drop.
  wire take = bie_ev_valid && trk_ev_ready;
  wire drop = bie_release_valid && !retire_q;
  int take_slot;
  int queue_count;
  assign take_slot = int'(drop);
  assign queue_count = queue_count_q - int'(drop) - int'(take) + int'(pf_ev_valid_p3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
      retire_waiter_q <= 0;
      queue_count_q <= 0;
      for (int i = 0; i < VICTIM_N; i++) queue_q[i] <= 0;
      for (int i = 0; i < TRK_N; i++) begin
        owner_q[i] <= 0;
        taken_age_q[i] <= 0;
      end
      taken_q <= '0;
      evicting_q <= '0;
      victim_seen_q <= '0;
    end else begin
      retire_q <= trk_ev_retire_valid;
      retire_waiter_q <= owner_q[int'(trk_ev_retire_tid)];

      // queue in push order
      for (int i = 0; i < VICTIM_N; i++) begin
        if (i + int'(drop) + int'(take) < VICTIM_N) queue_q[i] <= queue_q[i+int'(drop)+int'(take)];
      end
      if (pf_ev_valid_p3 && queue_count > 0 && queue_count <= VICTIM_N)
        queue_q[queue_count-1] <= int'(pf_ev_waiter_p3);
      queue_count_q <= (queue_count < 0) ? 0 : queue_count;

      // eviction entries from the hand-over to the end of their life
      for (int e = EV_LO; e < TRK_N; e++) begin
        if (take && int'(trk_ev_tid) == e) begin
          owner_q[e] <= queue_q[take_slot];
          taken_q[e] <= 1'b1;
          taken_age_q[e] <= 0;
        end else if (taken_q[e] && valid[e]) begin
          taken_q[e] <= 1'b0;
          evicting_q[e] <= 1'b1;
        end else if (taken_q[e]) begin
          taken_age_q[e] <= taken_age_q[e] + 1;
        end else if (evicting_q[e] && !valid[e]) begin
          evicting_q[e] <= 1'b0;
        end
      end

      for (int i = 0; i < TRK_N; i++) begin
        if (alloc[i]) victim_seen_q[i] <= 1'b0;
        else if (pf_ev_valid_p3 && int'(pf_ev_waiter_p3) == i) victim_seen_q[i] <= 1'b1;
      end
    end
  end

  a_victim_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count >= 0 && queue_count <= VICTIM_N)
  else $error("victim queue of the engine at %0d victims", $sampled(queue_count));

  a_victim_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> queue_count_q > take_slot)
  else $error("eviction entry %0d taken with no victim queued", $sampled(trk_ev_tid));

  // the waiter of the victim that ended, or -1 for a release with no victim queued
  int release_waiter;
  assign release_waiter = retire_q ? retire_waiter_q : (queue_count_q > 0) ? queue_q[0] : -1;

  a_release_waiter :
  assert property (@(posedge clk) disable iff (!rst_n)
      bie_release_valid |-> int'(bie_release_tid) == release_waiter)
  else
    $error("release names entry %0d, the waiter of the ended victim is entry %0d",
           $sampled(bie_release_tid), $sampled(release_waiter));

  for (genvar e = EV_LO; e < TRK_N; e++) begin : g_taken
    a_evict_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) taken_age_q[e] < ALLOC_LAG)
    else $error("eviction entry %0d not allocated %0d cycles after its victim was taken", e, ALLOC_LAG);
  end

  // An entry in the eviction wait leaves it within RELEASE_LAG cycles of the end of its victim,
  // by the retirement of its eviction entry or by a drop from the queue.
  for (genvar g = 0; g < TRK_N; g++) begin : g_victim
    logic queued;
    logic evicting;
    int lag_q;

    always_comb begin
      queued = 1'b0;
      for (int i = 0; i < VICTIM_N; i++)
        if (i >= int'(drop) && i < queue_count_q && queue_q[i] == g) queued = 1'b1;
      evicting = 1'b0;
      for (int e = EV_LO; e < TRK_N; e++)
        if (owner_q[e] == g && (taken_q[e] || (evicting_q[e] && valid[e]))) evicting = 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) lag_q <= 0;
      else lag_q <= (evict_wait[g] && !queued && !evicting) ? lag_q + 1 : 0;
    end

    a_evict_victim :
    assert property (@(posedge clk) disable iff (!rst_n) evict_wait[g] |-> victim_seen_q[g])
    else $error("entry %0d waits for an eviction with no victim of its own", g);

    a_evict_release :
    assert property (@(posedge clk) disable iff (!rst_n) lag_q < RELEASE_LAG)
    else $error("entry %0d still waits %0d cycles after its victim's eviction ended", g,
           $sampled(lag_q));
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
    .m_axi_bready  (m_axi_bready),
    .pf_ev_valid_p3(pf_ev_valid_p3),
    .pf_ev_waiter_p3(pf_ev_waiter_p3),
    .bie_ev_valid(bie_ev_valid),
    .trk_ev_ready(trk_ev_ready),
    .trk_ev_tid(trk_ev_tid),
    .trk_ev_retire_valid(trk_ev_retire_valid),
    .trk_ev_retire_tid(trk_ev_retire_tid),
    .bie_release_valid(bie_release_valid),
    .bie_release_tid(bie_release_tid),
    .pf_room_wait(pf_room_wait)
);
