module vhn_pick_formal #(
    parameter integer TRK_N = 4,
    parameter integer TRK_EV_N = 1,
    parameter integer LOOKUP = 0,
    parameter integer ROOM_KEPT = 0,
    parameter integer ROOM_GAP = 3
) (
    clk,
    rst_n,
    want,
    want_bank,
    sweep_vec,
    bank_room,
    sweep_read
);

  localparam integer ID_W = $clog2(TRK_N);
  localparam integer BANKS = 2;
  localparam integer COUNT_W = 8;

  // An owed head is taken within ROOM_GAP + 1 cycles. Each entry ahead of an op in its class is
  // served as head at most once before it, and the turns of the other classes come between.
  localparam integer WAIT_TURNS = LOOKUP ? 4 * (TRK_N - TRK_EV_N) : 2 * TRK_N;
  localparam integer WAIT_LIMIT = WAIT_TURNS * (ROOM_GAP + 1);

  input logic clk;
  input logic rst_n;
  input logic [TRK_N-1:0] want;
  input logic [TRK_N-1:0] want_bank;
  input logic [TRK_N-1:0] sweep_vec;
  input logic [BANKS-1:0] bank_room;
  input logic sweep_read;

  wire [TRK_N-1:0] ev_pool = {{TRK_EV_N{1'b1}}, {(TRK_N - TRK_EV_N) {1'b0}}};

  // reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  wire check = rst_n && !first_q;

  // entries: an op waits until it is taken, on the bank of its line
  logic [TRK_N-1:0] pending_q;
  logic [TRK_N-1:0] bank_q;
  logic [TRK_N-1:0] sweep_q;
  logic [TRK_N-1:0] bank_ok;

  always_comb begin
    for (int e = 0; e < TRK_N; e++) bank_ok[e] = bank_room[bank_q[e]];
  end

  wire [TRK_N-1:0] first_vec = LOOKUP ? ev_pool : {TRK_N{1'b0}};
  logic valid;
  logic take;
  logic [TRK_N-1:0] grant;
  logic [ID_W-1:0] id;

  vhn_trk_pick_sweep #(
      .N(TRK_N),
      .ID_W(ID_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(pending_q),
      .room(bank_ok),
      .sweep(sweep_q),
      .take(take),
      .valid(valid),
      .grant(grant),
      .id(id),
      .first(first_vec)
  );

  // filter port readiness
  // The sweep has one read in the filter at a time and its report comes 3 or more cycles later,
  // so a sweep read takes the lookup port in at most one slot of 4 cycles.
  logic turn_filter_q;
  logic [2:0] sweep_recent_q;
  wire sweep_first = LOOKUP && sweep_read && turn_filter_q && (sweep_recent_q == 3'b000);

  assign take = valid && bank_room[bank_q[id]] && !sweep_first;

  // Each eviction lookup follows a request lookup that took a victim, so in the lookup job an
  // eviction starts to wait only against a request taken before it.
  logic [1:0] victims_q;
  wire [TRK_N-1:0] starts = want & ~pending_q;
  wire ev_start = (starts & ev_pool) != {TRK_N{1'b0}};
  wire req_taken = take && ((grant & ~ev_pool & ~sweep_q) != {TRK_N{1'b0}});

  always_comb begin
    if (check && LOOKUP) begin
      assume ($countones(starts & ev_pool) <= 1);
      assume (!ev_start || (victims_q != 2'd0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victims_q <= 2'd0;
    end else begin
      victims_q <= victims_q + (req_taken && (victims_q != 2'd3)) - (LOOKUP && ev_start);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= {TRK_N{1'b0}};
      bank_q <= {TRK_N{1'b0}};
      sweep_q <= {TRK_N{1'b0}};
      turn_filter_q <= 1'b0;
      sweep_recent_q <= 3'b000;
    end else begin
      sweep_recent_q <= {sweep_recent_q[1:0], sweep_first};
      turn_filter_q <= !turn_filter_q;
      for (int e = 0; e < TRK_N; e++) begin
        if (take && grant[e]) begin
          pending_q[e] <= 1'b0;
        end else if (!pending_q[e] && want[e]) begin
          pending_q[e] <= 1'b1;
          bank_q[e] <= want_bank[e];
          sweep_q[e] <= sweep_vec[e] && !ev_pool[e];
        end
      end
    end
  end

  // A bank is without room for at most ROOM_GAP cycles in a row, because each bank queue issues
  // its head within a few cycles and room returns with one free op.
  logic [COUNT_W-1:0] full_q[BANKS];
  logic [COUNT_W-1:0] wait_q[TRK_N];
  logic [COUNT_W-1:0] room_wait_q[TRK_N];
  logic [COUNT_W-1:0] free_wait_q[TRK_N];

  // cycles in which the filter refuses an offer are not the picker's to spend
  wire refused = valid && !take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) full_q[b] <= {COUNT_W{1'b0}};
      for (int e = 0; e < TRK_N; e++) wait_q[e] <= {COUNT_W{1'b0}};
      for (int e = 0; e < TRK_N; e++) room_wait_q[e] <= {COUNT_W{1'b0}};
      for (int e = 0; e < TRK_N; e++) free_wait_q[e] <= {COUNT_W{1'b0}};
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        full_q[b] <= bank_room[b] ? {COUNT_W{1'b0}} : full_q[b] + 1'b1;
      end
      for (int e = 0; e < TRK_N; e++) begin
        wait_q[e] <= (pending_q[e] && !(take && grant[e])) ? wait_q[e] + 1'b1 : {COUNT_W{1'b0}};
        room_wait_q[e] <= (pending_q[e] && (&bank_room) && !(take && grant[e])) ?
            room_wait_q[e] + 1'b1 : {COUNT_W{1'b0}};
        free_wait_q[e] <= (pending_q[e] && !(take && grant[e])) ? free_wait_q[e] + !refused :
            {COUNT_W{1'b0}};
      end
    end
  end

  always_comb begin
    if (check) begin
      for (int b = 0; b < BANKS; b++) assume (full_q[b] <= ROOM_GAP);
    end
  end

  // picker state: a held offer is one waiting op, and each pointer masks a top range
  function automatic logic top_range(logic [TRK_N-1:0] mask);
    return (mask == {TRK_N{1'b0}}) || ((mask | (mask - 1'b1)) == {TRK_N{1'b1}});
  endfunction

  wire [TRK_N-1:0] held = dut.hold_grant_q;
  wire [TRK_N-1:0] owed = dut.owed_grant_q;

  always_comb begin
    if (check) begin
      assert (!dut.hold_q || ((held != '0) && ((held & (held - 1'b1)) == '0)));
      assert (!dut.hold_q || ((held & ~pending_q) == '0));
      assert (top_range(dut.u_sweep_arb.mask_q));
      assert (top_range(dut.u_first_arb.mask_q));
      assert (top_range(dut.u_other_arb.mask_q));
      assert (top_range(dut.u_spare_arb.mask_q));
      assert (!dut.hold_q || !dut.hold_sweep_q || ((held & ~sweep_q) == '0));
      assert (!dut.hold_q || !dut.hold_first_q || ((held & (sweep_q | ~first_vec)) == '0));
      assert (!dut.hold_q || !dut.hold_head_q || dut.hold_sweep_q || dut.hold_first_q ||
              ((held & (sweep_q | first_vec)) == '0));
      assert (!(dut.hold_sweep_q && dut.hold_first_q));
      assert (dut.hold_head_q || !(dut.hold_sweep_q || dut.hold_first_q));
      assert (!(dut.owed_sweep_q && dut.owed_first_q));
      assert (!dut.spare_stop_q || dut.owed_q);
      assert (!dut.owed_q || ((owed != '0) && ((owed & (owed - 1'b1)) == '0)));
      assert (!dut.owed_q || ((owed & ~pending_q) == '0));
      assert (!dut.owed_q || !dut.hold_q ||
              (dut.hold_head_q ? (held == owed) : ((held & owed) == '0)));
      assert (!dut.owed_q || !dut.owed_sweep_q || ((owed & ~sweep_q) == '0));
      assert (!dut.owed_q || !dut.owed_first_q || ((owed & (sweep_q | ~first_vec)) == '0));
      assert (!dut.owed_q || dut.owed_sweep_q || dut.owed_first_q ||
              ((owed & (sweep_q | first_vec)) == '0));
      for (int e = 0; e < TRK_N; e++) begin
        assert (pending_q[e] || ((wait_q[e] == '0) && (free_wait_q[e] == '0)));
      end
      assert (LOOKUP || !refused);
    end
  end

  // P1: every op waiting for a filter port, eviction or not, is taken within WAIT_LIMIT cycles,
  // on the lookup port not counting the cycles in which the filter refuses an offer
  // P2: while every bank has room, an op is taken within two heads per entry
  always_comb begin
    if (check) begin
      for (int e = 0; e < TRK_N; e++) begin
        if (ROOM_KEPT) begin
          assert (room_wait_q[e] < 2 * TRK_N);
        end else begin
          assert ((LOOKUP ? free_wait_q[e] : wait_q[e]) < WAIT_LIMIT);
        end
      end
    end
  end

endmodule
