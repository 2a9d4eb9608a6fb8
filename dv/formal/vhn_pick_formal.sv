module vhn_pick_formal #(
    parameter integer TRK_N = 4,
    parameter integer TRK_EV_N = 1,
    parameter integer LOOKUP = 0,
    parameter integer ROOM_KEPT = 0,
    parameter integer ROOM_GAP = 12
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

  // Each entry ahead of an op in its class is served as head at most once before it, and the
  // turns of the other classes come between. An owed head is taken within ROOM_GAP + 1 cycles on
  // the update port. On the lookup port a spare offer that the filter refused is held, and it can
  // take the first room of the owed bank once, so an owed head there takes up to twice as long.
  localparam integer WAIT_TURNS = LOOKUP ? 4 * (TRK_N - TRK_EV_N) : 2 * TRK_N;
  localparam integer HEAD_CYCLES = (LOOKUP ? 2 : 1) * (ROOM_GAP + 1);
  localparam integer WAIT_LIMIT = WAIT_TURNS * HEAD_CYCLES;
  localparam integer COUNT_W = $clog2(WAIT_LIMIT + 1) + 1;

  input logic clk;
  input logic rst_n;
  input logic [TRK_N-1:0] want;
  input logic [TRK_N-1:0] want_bank;
  input logic [TRK_N-1:0] sweep_vec;
  input logic [BANKS-1:0] bank_room;
  input logic sweep_read;

  wire [TRK_N-1:0] ev_pool = {{TRK_EV_N{1'b1}}, {(TRK_N - TRK_EV_N) {1'b0}}};

  `include "vhn_formal_reset.svh"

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
      turn_filter_q  <= !turn_filter_q;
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

  // A bank is without room for at most ROOM_GAP cycles in a row. The bank-room job proves 12 for
  // the filter's queues outside a filter clear.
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

  // Invariants for the induction. The wait of an op is split into the heads taken since it
  // started to wait and the cycles since the last head, because refused cycles are not counted
  // and can stretch a wait past any induction window. The first class is empty on the update
  // port, and no offer there is refused or held. The room-kept job needs none of them.
  if (!ROOM_KEPT) begin : g_rank
    localparam integer HEADS_MAX = WAIT_TURNS - 1;

    wire head_take = take && dut.head_pick;
    logic [COUNT_W-1:0] gap_q;
    logic [COUNT_W-1:0] heads_q[TRK_N];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gap_q <= {COUNT_W{1'b0}};
        for (int e = 0; e < TRK_N; e++) heads_q[e] <= {COUNT_W{1'b0}};
      end else begin
        gap_q <= (pending_q == '0 || head_take) ? {COUNT_W{1'b0}} : gap_q + !refused;
        for (int e = 0; e < TRK_N; e++) begin
          heads_q[e] <= (pending_q[e] && !(take && grant[e])) ? heads_q[e] + head_take :
              {COUNT_W{1'b0}};
        end
      end
    end

    // owed entry and its bank
    logic [ID_W-1:0] owed_id;
    logic owed_bank;

    always_comb begin
      owed_id = '0;
      for (int e = 0; e < TRK_N; e++) if (owed[e]) owed_id = ID_W'(e);
      owed_bank = bank_q[owed_id];
    end

    wire [COUNT_W-1:0] owed_full = full_q[owed_bank];
    wire held_head = dut.hold_q && dut.hold_head_q;
    wire held_spare = dut.hold_q && !dut.hold_head_q;

    // The committed head is the owed head, or else a held head offer. Classes are 0 sweep, 1
    // first and 2 other.
    wire committed = dut.owed_q || held_head;
    wire [TRK_N-1:0] committed_vec = dut.owed_q ? owed : held;
    wire committed_sweep = dut.owed_q ? dut.owed_sweep_q : dut.hold_sweep_q;
    wire committed_first = dut.owed_q ? dut.owed_first_q : dut.hold_first_q;

    function automatic int lowest(logic [TRK_N-1:0] mask);
      lowest = 0;
      for (int x = TRK_N - 1; x >= 0; x--) if (mask[x]) lowest = x;
    endfunction

    function automatic int class_of(int e);
      return sweep_q[e] ? 0 : (first_vec[e] ? 1 : 2);
    endfunction

    // position of a class: its committed head, or else its pointer
    function automatic int position(int cls);
      int committed_cls;
      committed_cls = committed_sweep ? 0 : (committed_first ? 1 : 2);
      if (committed && committed_cls == cls) return lowest(committed_vec);
      case (cls)
        0: return lowest(dut.u_sweep_arb.mask_q);
        1: return lowest(dut.u_first_arb.mask_q);
        default: return lowest(dut.u_other_arb.mask_q);
      endcase
    endfunction

    // heads of the other classes before the next head of class cls
    function automatic int turns(int cls, logic rest_turn, logic other_turn);
      case (cls)
        0: return rest_turn ? 1 : 0;
        1: return (rest_turn ? 0 : 1) + (other_turn ? 2 : 0);
        default: return (rest_turn ? 0 : 1) + ((other_turn || !LOOKUP) ? 0 : 2);
      endcase
    endfunction

    // Heads that can still come before entry e: the entries of its class between the position and
    // e, each with the turns of the other classes, and the turns before the next head of its
    // class. A committed head of another class was chosen before e may have arrived, so it comes
    // first and the turns are counted from where its take leaves them.
    function automatic int rank(int e);
      int cls;
      int from;
      int ahead;
      int committed_cls;
      int lead;
      cls   = class_of(e);
      from  = position(cls);
      ahead = 0;
      for (int x = 0; x < TRK_N; x++) begin
        if (((from <= e) ? (x >= from && x < e) : (x >= from || x < e))
            && (first_vec[x] == (cls == 1))) begin
          ahead++;
        end
      end
      committed_cls = committed_sweep ? 0 : (committed_first ? 1 : 2);
      if (committed && committed_cls != cls) begin
        case (committed_cls)
          0: lead = 1 + turns(cls, 1'b1, dut.other_turn_q);
          1: lead = 1 + turns(cls, 1'b0, 1'b1);
          default: lead = 1 + turns(cls, 1'b0, 1'b0);
        endcase
      end else begin
        lead = turns(cls, dut.rest_turn_q, dut.other_turn_q);
      end
      return ((cls == 0 || !LOOKUP) ? 2 : 4) * ahead + lead;
    endfunction

    always_comb begin
      if (check) begin
        assert ((sweep_q & ev_pool) == '0);
        assert (!held_spare || dut.owed_q);
        assert (LOOKUP || (!dut.hold_q && !dut.spare_stop_q));
        for (int e = 0; e < TRK_N; e++) assert (LOOKUP || wait_q[e] == free_wait_q[e]);
        if (!dut.owed_q) assert (gap_q == '0);
        if (dut.owed_q && !dut.spare_stop_q && !held_head) assert (gap_q <= owed_full);
        if (dut.owed_q && dut.spare_stop_q && held_spare) assert (gap_q <= ROOM_GAP);
        if (dut.owed_q && dut.spare_stop_q && !dut.hold_q) begin
          assert (gap_q <= ROOM_GAP + 1 + owed_full);
        end
        assert (gap_q < HEAD_CYCLES);
        for (int e = 0; e < TRK_N; e++) begin
          if (pending_q[e]) begin
            assert (int'(free_wait_q[e]) <= int'(heads_q[e]) * HEAD_CYCLES + int'(gap_q));
            assert (int'(heads_q[e]) + rank(e) <= HEADS_MAX);
          end
        end
      end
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
