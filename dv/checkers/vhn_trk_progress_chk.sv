module vhn_trk_progress_chk #(
    parameter integer TRK_N = 128,
    parameter integer TRK_EV_N = 20,
    // cycles an entry may keep waiting on a socket whose port is lost
    parameter integer LOSS_LIMIT = 3,
    // cycles a probe-filter bank may be without room in a row outside a clear (bankroom-gap)
    parameter integer ROOM_GAP = 12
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

  localparam [4:0] S_LAST = S_ORD;

  // rank of each state, listed from S_ORD down to S_IDLE; a posted write writes its filter entry
  // before its order wait, the other requests after their data steps
  localparam [20*5-1:0] RANK_POSTED = {
    5'd8, 5'd19, 5'd18, 5'd7, 5'd6, 5'd17, 5'd16, 5'd15, 5'd14, 5'd13,
    5'd12, 5'd11, 5'd10, 5'd9, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1, 5'd0
  };
  localparam [20*5-1:0] RANK_OTHER = {
    5'd12, 5'd19, 5'd18, 5'd17, 5'd16, 5'd15, 5'd14, 5'd13, 5'd11, 5'd10,
    5'd9, 5'd8, 5'd7, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1, 5'd0
  };

  function automatic int rank(input logic [4:0] st, input bit posted);
    if (st > S_LAST) return 0;
    return posted ? int'(RANK_POSTED[st*5+:5]) : int'(RANK_OTHER[st*5+:5]);
  endfunction

  // an entry retires only while it holds its entry, so once per allocation
  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (vhn_tracker.retire_vec & ~vhn_tracker.ent_valid) == '0)
  else $error("entry retired while free");

  // what each entry is, by allocation order, to tell what its order hold waits for
  // The order unit sees a retirement one cycle after the entry is freed, so the lag here is one
  // cycle longer than the unit's own.
  localparam integer ORDER_LAG = 4;

  typedef struct {
    bit live;
    longint seq;
    int port;
    int stream;
    bit posted;
    bit relaxed;
    bit fence;
    bit flush;
    bit epoch;
    bit performed;
  } order_t;

  order_t ent[TRK_N];

  // longest filter port wait seen, and cycles in which evictions waited for bank room
  int filter_wait_max = 0;

  // An owed head is taken within ROOM_GAP + 1 cycles on the update port and 2(ROOM_GAP + 1) on the
  // lookup port, where a held spare offer can take the owed bank's first room once. Each entry
  // ahead of an op in its class is served as head at most once before it, and the turns of the
  // other classes come between.
  localparam integer UPDATE_WAIT_LIMIT = 2 * TRK_N * (ROOM_GAP + 1);
  localparam integer LOOKUP_WAIT_LIMIT = 8 * (TRK_N - TRK_EV_N) * (ROOM_GAP + 1);
  longint evict_bank_waits = 0;

  wire [TRK_N-1:0] evict_blocked = vhn_tracker.ent_ev & ~vhn_tracker.bank_ok &
      (vhn_tracker.ent_pf_ready | vhn_tracker.ent_pf_update);

  always @(posedge clk) begin
    if (rst_n && (evict_blocked != '0)) evict_bank_waits <= evict_bank_waits + 1;
  end
  longint seq_next;
  wire alloc = vhn_tracker.req_valid && !vhn_tracker.req_err;
  wire [REQ_W-1:0] alloc_flit = vhn_tracker.req_flit;
  wire [3:0] alloc_opc = alloc_flit[REQ_OPC_LSB+:REQ_OPC_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TRK_N; t++) ent[t].live <= 1'b0;
      seq_next <= 0;
    end else begin
      if (vhn_tracker.mem_wr_done_valid) ent[vhn_tracker.mem_wr_done_tid].performed <= 1'b1;
      for (int t = 0; t < TRK_N; t++) begin
        if (vhn_tracker.retire_vec[t]) ent[t].live <= 1'b0;
      end
      if (alloc) begin
        ent[vhn_tracker.req_tid] <= '{
            live: 1'b1,
            seq: seq_next,
            port: int'(vhn_tracker.req_port),
            stream: int'(alloc_flit[REQ_STREAM_LSB+:STREAM_W]),
            posted: alloc_opc == REQ_NC_WRITE && alloc_flit[REQ_POSTED_BIT],
            relaxed: alloc_flit[REQ_RELAXED_BIT],
            fence: alloc_opc == REQ_FENCE,
            flush: alloc_opc == REQ_FLUSH,
            epoch: vhn_tracker.req_epoch,
            performed: 1'b0
        };
        seq_next <= seq_next + 1;
      end
    end
  end

  // An entry is blocked by an older unperformed write of its stream or of the other epoch, or by
  // an open fence of its source. A barrier is blocked by older writes of its source, unperformed
  // (fence) or not retired (flush), and by the previous barrier of its kind until that is released.
  function automatic bit blocked(int w);
    for (int x = 0; x < TRK_N; x++) begin
      if (x != w && ent[x].live && ent[x].port == ent[w].port && ent[x].seq < ent[w].seq) begin
        bit open_write;
        open_write = ent[x].posted && !ent[x].performed;
        if (ent[w].posted) begin
          if (open_write && !ent[w].relaxed && !ent[x].relaxed && ent[x].stream == ent[w].stream)
            return 1'b1;
          if (open_write && ent[x].epoch != ent[w].epoch) return 1'b1;
          if (ent[x].fence && vhn_tracker.ord_hold[x]) return 1'b1;
        end
        if (ent[w].fence && (open_write || (ent[x].fence && vhn_tracker.ord_hold[x]))) return 1'b1;
        if (ent[w].flush && (ent[x].posted || (ent[x].flush && vhn_tracker.ord_hold[x])))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // older entries of the same source, listed when the order lags
  function automatic void show_older(int w);
    for (int x = 0; x < TRK_N; x++) begin
      if (ent[x].live && ent[x].port == ent[w].port && ent[x].seq < ent[w].seq) begin
        $display("  older %0d posted %0d fence %0d flush %0d performed %0d hold %0d", x,
                 ent[x].posted, ent[x].fence, ent[x].flush, ent[x].performed,
                 vhn_tracker.ord_hold[x]);
      end
    end
  endfunction

  // filter port pickers: a held offer is one entry that still asks, and each pointer masks a
  // top range of entries
  function automatic bit top_range(logic [TRK_N-1:0] mask);
    return (mask == '0) || ((mask | (mask - 1'b1)) == '1);
  endfunction

  function automatic bit top_ranges(logic [TRK_N-1:0] sweep, logic [TRK_N-1:0] first,
                                    logic [TRK_N-1:0] other);
    return top_range(sweep) && top_range(first) && top_range(other);
  endfunction

  wire [TRK_N-1:0] lookup_held = vhn_tracker.u_pf_pick.hold_grant_q;
  wire [TRK_N-1:0] update_held = vhn_tracker.u_upd_pick.hold_grant_q;
  wire lookup_held_one = $onehot(lookup_held);
  wire update_held_one = $onehot(update_held);
  wire lookup_held_ok = !vhn_tracker.u_pf_pick.hold_q ||
      (lookup_held_one && (lookup_held & ~vhn_tracker.ent_pf_ready) == '0);
  wire update_held_ok = !vhn_tracker.u_upd_pick.hold_q ||
      (update_held_one && (update_held & ~vhn_tracker.ent_pf_update) == '0);
  wire [TRK_N-1:0] lookup_sweep_mask = vhn_tracker.u_pf_pick.u_sweep_arb.mask_q;
  wire [TRK_N-1:0] lookup_first_mask = vhn_tracker.u_pf_pick.u_first_arb.mask_q;
  wire [TRK_N-1:0] lookup_other_mask = vhn_tracker.u_pf_pick.u_other_arb.mask_q;
  wire [TRK_N-1:0] update_sweep_mask = vhn_tracker.u_upd_pick.u_sweep_arb.mask_q;
  wire [TRK_N-1:0] update_first_mask = vhn_tracker.u_upd_pick.u_first_arb.mask_q;
  wire [TRK_N-1:0] update_other_mask = vhn_tracker.u_upd_pick.u_other_arb.mask_q;
  wire [TRK_N-1:0] lookup_spare_mask = vhn_tracker.u_pf_pick.u_spare_arb.mask_q;
  wire [TRK_N-1:0] update_spare_mask = vhn_tracker.u_upd_pick.u_spare_arb.mask_q;
  wire lookup_pointers_ok = top_ranges(lookup_sweep_mask, lookup_first_mask, lookup_other_mask) &&
      top_range(lookup_spare_mask);
  wire update_pointers_ok = top_ranges(update_sweep_mask, update_first_mask, update_other_mask) &&
      top_range(update_spare_mask);

  a_pick_lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_held_ok)
  else $error("lookup picker holds an offer of no waiting entry");
  a_pick_update_held :
  assert property (@(posedge clk) disable iff (!rst_n) update_held_ok)
  else $error("update picker holds an offer of no waiting entry");
  a_pick_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_pointers_ok && update_pointers_ok)
  else $error("a filter port pointer masks no top range");

  for (genvar g = 0; g < TRK_N; g++) begin : g_entry
    wire [4:0] state = vhn_tracker.g_ent[g].u_ent.st_q;
    wire [PORT_W-1:0] port = vhn_tracker.ent_port[g*PORT_W+:PORT_W];
    wire lost_wait = vhn_tracker.trk_sock_wait[g] && vhn_tracker.ras_port_lost[port];
    int free_q;
    int lost_q;
    bit fell_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q <= 0;
        lost_q <= 0;
        fell_q <= 1'b0;
      end else begin
        fell_q <= !(vhn_tracker.req_vec[g] || vhn_tracker.ev_vec[g]) &&
            (fell_q || (ent[g].live && !vhn_tracker.ord_hold[g]));
        free_q <= (state == S_ORD && !blocked(g)) ? free_q + 1 : 0;
        lost_q <= lost_wait ? lost_q + 1 : 0;
      end
    end

    // the order wait ends in the cycle after its hold falls, and a hold ends
    a_order_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
      state == S_ORD && !vhn_tracker.ord_hold[g] |=> vhn_tracker.g_ent[g].u_ent.st_q != S_ORD)
    else $error("entry %0d stayed in its order wait after its hold fell", g);
    a_order_passed :
    assert property (@(posedge clk) disable iff (!rst_n)
      state == S_ORD && !vhn_tracker.ord_hold[g] |-> !blocked(
        g
    ))
    else $error("entry %0d released by the posted-write order while an older entry holds it", g);
    a_order_lag :
    assert property (@(posedge clk) disable iff (!rst_n)
      state == S_ORD && free_q >= ORDER_LAG |-> !vhn_tracker.ord_hold[g])
    else begin
      $error(
          "entry %0d (posted %0d fence %0d flush %0d) still held %0d cycles after its order was free",
          g, ent[g].posted, ent[g].fence, ent[g].flush, free_q);
      show_older(g);
    end

    // The hold of a performed write can rise again, so the order wait must come before the
    // performance and a hold that has fallen must stay low until then.
    a_order_unperformed :
    assert property (@(posedge clk) disable iff (!rst_n)
      state == S_ORD && ent[g].live |-> !ent[g].performed)
    else $error("entry %0d in its order wait after its write was performed", g);
    a_order_hold_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      ent[g].live && fell_q && !ent[g].performed |-> !vhn_tracker.ord_hold[g])
    else $error("entry %0d held again by the posted-write order before its write", g);

    // The states of an entry follow their rank, except a lookup replay and the memory write of a
    // requester lost in its acknowledgment wait.
    logic [4:0] state_was;
    wire posted_op = vhn_tracker.g_ent[g].u_ent.op_posted;
    wire moved = state != state_was && state_was != S_IDLE && state != S_IDLE;
    wire walked_back = rank(state, posted_op) <= rank(state_was, posted_op);
    wire excused = (state_was == S_LOOK && state == S_ISSUE)
        || (state_was == S_ACK && state == S_MWR);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) state_was <= S_IDLE;
      else state_was <= state;
    end

    a_state_order :
    assert property (@(posedge clk) disable iff (!rst_n) moved && !excused |-> !walked_back)
    else $error("entry %0d went back from state %0d to %0d", g, state_was, state);

    // filter port waits
    wire lookup_want = vhn_tracker.ent_pf_ready[g] &&
        !(vhn_tracker.pf_room_wait[g] && !vhn_tracker.ent_ev[g]);
    wire lookup_taken = vhn_tracker.pf_grant[g] && vhn_tracker.pf_trk_ready;
    wire update_want = vhn_tracker.ent_pf_update[g];
    wire update_taken = vhn_tracker.upd_grant[g] && vhn_tracker.pf_trk_upd_ready;
    wire update_stalled = vhn_tracker.upd_valid && !vhn_tracker.pf_trk_upd_ready;
    wire lookup_stalled = vhn_tracker.pf_valid && !vhn_tracker.pf_trk_ready;
    int lookup_wait_q;
    int update_wait_q;
    int lookup_free_q;
    int update_free_q;
    int update_room_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lookup_wait_q <= 0;
        update_wait_q <= 0;
        lookup_free_q <= 0;
        update_free_q <= 0;
        update_room_q <= 0;
      end else begin
        lookup_wait_q <= (lookup_want && !lookup_taken) ? lookup_wait_q + 1 : 0;
        update_wait_q <= (update_want && !update_taken) ? update_wait_q + 1 : 0;
        lookup_free_q <= (lookup_want && !lookup_taken) ? lookup_free_q + !lookup_stalled : 0;
        update_free_q <= (update_want && !update_taken) ? update_free_q + !update_stalled : 0;
        if (!update_want || !(&vhn_tracker.pf_bank_room) || update_taken) update_room_q <= 0;
        else if (!update_stalled) update_room_q <= update_room_q + 1;
      end
    end

    always @(posedge clk) begin
      if (lookup_wait_q > filter_wait_max) filter_wait_max <= lookup_wait_q;
      if (update_wait_q > filter_wait_max) filter_wait_max <= update_wait_q;
    end

    // Cycles in which the filter refuses the offer on the port are not counted. The limits
    // hold only while no bank is without room for more than ROOM_GAP cycles in a row.
    a_filter_lookup_wait :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_free_q < LOOKUP_WAIT_LIMIT)
    else $error("entry %0d waited %0d cycles for a filter lookup", g, lookup_free_q);
    a_filter_update_wait :
    assert property (@(posedge clk) disable iff (!rst_n) update_free_q < UPDATE_WAIT_LIMIT)
    else $error("entry %0d waited %0d cycles for a filter update", g, update_free_q);

    // While every bank has room, an update is taken within two heads per entry. Cycles in which
    // the filter refuses the offer on the port, as during a filter clear, are not counted.
    a_filter_update_room :
    assert property (@(posedge clk) disable iff (!rst_n) update_room_q < 2 * TRK_N)
    else $error("entry %0d waited %0d cycles for a filter update with bank room", g, update_room_q);

    // a transaction waiting on a lost socket is terminated
    a_lost_terminated :
    assert property (@(posedge clk) disable iff (!rst_n) lost_q < LOSS_LIMIT)
    else $error("entry %0d still waits on lost port %0d", g, port);
  end

endmodule

bind vhn_tracker vhn_trk_progress_chk #(
    .TRK_N(TRK_N),
    .TRK_EV_N(TRK_EV_N)
) u_progress_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
