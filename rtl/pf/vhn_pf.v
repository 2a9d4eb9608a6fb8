module vhn_pf #(
    parameter integer PF_SETS = 8192,
    parameter integer TRK_N   = 128
) (
    clk,
    rst_n,
    rcfg_way_en,
    rcfg_pf_clear,
    pf_clear_busy,
    trk_pf_valid,
    trk_pf_op,
    trk_pf_tid,
    trk_pf_lline,
    trk_pf_way,
    trk_pf_state,
    trk_pf_owner,
    trk_pf_sharers,
    pf_trk_ready,
    trk_pf_upd_valid,
    trk_pf_upd_tid,
    trk_pf_upd_lline,
    trk_pf_upd_way,
    trk_pf_upd_state,
    trk_pf_upd_owner,
    trk_pf_upd_sharers,
    pf_trk_upd_ready,
    pf_rsp_valid_p3,
    pf_rsp_tid_p3,
    pf_rsp_result_p3,
    pf_rsp_way_p3,
    pf_rsp_state_p3,
    pf_rsp_owner_p3,
    pf_rsp_sharers_p3,
    pf_rsp_uerr_p3,
    pf_upd_done_valid,
    pf_upd_done_tid,
    bie_ev_ok,
    pf_ev_valid_p3,
    pf_ev_lline_p3,
    pf_ev_way_p3,
    pf_ev_waiter_p3,
    pf_ecc_cerr,
    pf_ecc_uerr,
    pf_ecc_lline,
    rcfg_sw_valid,
    rcfg_sw_set,
    pf_sw_ready,
    pf_sw_valid_p3,
    pf_sw_ways_p3,
    pf_sw_tags_p3,
    rcfg_sw_remove,
    rcfg_sw_socket,
    rcfg_sw_owned,
    bie_ev_free,
    pf_room_wait,
    pf_bank_room
);

  // shared definitions, of which this module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // configuration and the clear sweep
  input wire [PF_WAYS-1:0] rcfg_way_en;
  input wire rcfg_pf_clear;
  output wire pf_clear_busy;

  // lookups, P0; the entry fields of this port are not used since updates have their own port
  input wire trk_pf_valid;
  input wire [1:0] trk_pf_op;
  input wire [HTAG_W-1:0] trk_pf_tid;
  input wire [LOCAL_LINE_W-1:0] trk_pf_lline;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PF_WAY_W-1:0] trk_pf_way;
  input wire [1:0] trk_pf_state;
  input wire [PFE_OWNER_W-1:0] trk_pf_owner;
  input wire [PFE_SHARERS_W-1:0] trk_pf_sharers;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pf_trk_ready;

  // updates, P0
  input wire trk_pf_upd_valid;
  input wire [HTAG_W-1:0] trk_pf_upd_tid;
  input wire [LOCAL_LINE_W-1:0] trk_pf_upd_lline;
  input wire [PF_WAY_W-1:0] trk_pf_upd_way;
  input wire [1:0] trk_pf_upd_state;
  input wire [PFE_OWNER_W-1:0] trk_pf_upd_owner;
  input wire [PFE_SHARERS_W-1:0] trk_pf_upd_sharers;
  output wire pf_trk_upd_ready;

  // lookup results, P3
  output wire pf_rsp_valid_p3;
  output wire [HTAG_W-1:0] pf_rsp_tid_p3;
  output wire [1:0] pf_rsp_result_p3;
  output wire [PF_WAY_W-1:0] pf_rsp_way_p3;
  output wire [1:0] pf_rsp_state_p3;
  output wire [PFE_OWNER_W-1:0] pf_rsp_owner_p3;
  output wire [PFE_SHARERS_W-1:0] pf_rsp_sharers_p3;
  output wire pf_rsp_uerr_p3;

  // update has passed P1
  output wire pf_upd_done_valid;
  output wire [HTAG_W-1:0] pf_upd_done_tid;

  // victim of an eviction result, to the back-invalidation engine
  input wire bie_ev_ok;
  output wire pf_ev_valid_p3;
  output wire [LOCAL_LINE_W-1:0] pf_ev_lline_p3;
  output wire [PF_WAY_W-1:0] pf_ev_way_p3;
  output wire [HTAG_W-1:0] pf_ev_waiter_p3;

  // ECC events
  output wire pf_ecc_cerr;
  output wire pf_ecc_uerr;
  output wire [LOCAL_LINE_W-1:0] pf_ecc_lline;

  // sweep reads, and the ways of the set that hold an entry in a disabled way or, for a removal,
  // an entry that lists the socket
  input wire rcfg_sw_valid;
  input wire [$clog2(PF_SETS)-1:0] rcfg_sw_set;
  output wire pf_sw_ready;
  output wire pf_sw_valid_p3;
  output wire [PF_WAYS-1:0] pf_sw_ways_p3;
  output wire [PF_WAYS*(LOCAL_LINE_W-$clog2(PF_SETS))-1:0] pf_sw_tags_p3;
  input wire rcfg_sw_remove;
  input wire [SOCKET_W-1:0] rcfg_sw_socket;
  input wire rcfg_sw_owned;

  // eviction room left, and the transactions that wait for a unit of it and must not look up
  input wire [$clog2(TRK_N+1)-1:0] bie_ev_free;
  output wire [TRK_N-1:0] pf_room_wait;

  // banks whose queue can take an op now
  output wire [PF_BANKS-1:0] pf_bank_room;

  localparam integer SET_W = $clog2(PF_SETS);
  localparam integer ROW_W = SET_W - PF_BANK_W;
  localparam integer BANK_SETS = PF_SETS / PF_BANKS;
  localparam integer TAG_W = LOCAL_LINE_W - SET_W;
  localparam integer ENTRY_W = PFE_TAG_LSB + TAG_W;
  localparam integer CODE_W = ENTRY_W + PFE_ECC_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam integer QUEUE_LEVEL_W = 3;
  localparam integer QUEUE_ROOM_MAX = QUEUE_DEPTH - 2;
  localparam integer HOLDER_COUNT_W = 4;

  // queued op: {op, tid, line, way, state, owner, sharers}
  localparam integer OPF_SHARERS_LSB = 0;
  localparam integer OPF_OWNER_LSB = OPF_SHARERS_LSB + PFE_SHARERS_W;
  localparam integer OPF_STATE_LSB = OPF_OWNER_LSB + PFE_OWNER_W;
  localparam integer OPF_WAY_LSB = OPF_STATE_LSB + PFE_STATE_W;
  localparam integer OPF_LINE_LSB = OPF_WAY_LSB + PF_WAY_W;
  localparam integer OPF_TID_LSB = OPF_LINE_LSB + LOCAL_LINE_W;
  localparam integer OPF_OP_LSB = OPF_TID_LSB + HTAG_W;
  localparam integer OP_W = OPF_OP_LSB + 2;

  // clear sweep
  reg clear_busy_q;
  // ops are refused until the first sweep after reset, because the RAM content is unknown before it
  reg cleared_q;
  reg [ROW_W-1:0] clear_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy_q <= 1'b0;
      cleared_q <= 1'b0;
      clear_row_q <= {ROW_W{1'b0}};
    end else if (clear_busy_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (clear_row_q == {ROW_W{1'b1}}) begin
        clear_busy_q <= 1'b0;
        cleared_q <= 1'b1;
      end
    end else if (rcfg_pf_clear) begin
      clear_busy_q <= 1'b1;
      clear_row_q  <= {ROW_W{1'b0}};
    end
  end

  assign pf_clear_busy = clear_busy_q;

  // P0: bank queues, each taking one lookup and one update per cycle
  wire [PF_BANKS-1:0] queue_push_lookup;
  wire [PF_BANKS-1:0] queue_push_update;
  wire [PF_BANKS-1:0] queue_pop;
  wire [PF_BANKS-1:0] queue_empty;
  wire [PF_BANKS-1:0] queue_room;
  wire [PF_BANKS*OP_W-1:0] queue_head;

  wire [OP_W-1:0] lookup_in = {
    trk_pf_op,
    trk_pf_tid,
    trk_pf_lline,
    {PF_WAY_W{1'b0}},
    PFS_I,
    {PFE_OWNER_W{1'b0}},
    {PFE_SHARERS_W{1'b0}}
  };
  wire [OP_W-1:0] update_in = {
    PFOP_UPDATE,
    trk_pf_upd_tid,
    trk_pf_upd_lline,
    trk_pf_upd_way,
    trk_pf_upd_state,
    trk_pf_upd_owner,
    trk_pf_upd_sharers
  };
  wire [OP_W-1:0] sweep_in = {
    PFOP_SWEEP,
    {HTAG_W{1'b0}},
    {{(LOCAL_LINE_W - SET_W) {1'b0}}, rcfg_sw_set},
    {PF_WAY_W{1'b0}},
    PFS_I,
    {PFE_OWNER_W{1'b0}},
    {PFE_SHARERS_W{1'b0}}
  };

  // Each port needs room for two ops in the bank of its own op, so neither ready depends on the
  // other port's op, and a bank that a sweep keeps full holds back only the ops for that bank.
  wire accept_ok = cleared_q && !clear_busy_q && !rcfg_pf_clear;
  wire lookup_room = queue_room[trk_pf_lline[PF_BANK_W-1:0]];
  wire update_room = queue_room[trk_pf_upd_lline[PF_BANK_W-1:0]];
  wire sweep_room = queue_room[rcfg_sw_set[PF_BANK_W-1:0]];

  // A sweep read takes the lookup port in every other cycle while it waits and its bank has room,
  // and in any cycle the tracker leaves the port idle. The tracker's ready does not look at its
  // own valid.
  reg sweep_turn_q;
  wire sweep_first = rcfg_sw_valid && sweep_room && sweep_turn_q;
  wire sweep_accept = rcfg_sw_valid && accept_ok && sweep_room && (sweep_turn_q || !trk_pf_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_turn_q <= 1'b0;
    end else begin
      sweep_turn_q <= !sweep_turn_q;
    end
  end

  assign pf_trk_ready = accept_ok && lookup_room && !sweep_first;
  assign pf_trk_upd_ready = accept_ok && update_room;
  assign pf_bank_room = queue_room;
  assign pf_sw_ready = sweep_accept;

  wire lookup_accept = (trk_pf_valid && pf_trk_ready) || sweep_accept;
  wire update_accept = trk_pf_upd_valid && pf_trk_upd_ready;
  wire [OP_W-1:0] lookup_op_in = sweep_accept ? sweep_in : lookup_in;
  wire [PF_BANK_W-1:0] lookup_bank = sweep_accept ? rcfg_sw_set[PF_BANK_W-1:0] :
      trk_pf_lline[PF_BANK_W-1:0];
  wire [PF_BANK_W-1:0] update_bank = trk_pf_upd_lline[PF_BANK_W-1:0];

  genvar b;
  generate
    for (b = 0; b < PF_BANKS; b = b + 1) begin : g_queue
      reg [OP_W-1:0] slot_q[0:QUEUE_DEPTH-1];
      reg [QUEUE_PTR_W-1:0] wr_ptr_q;
      reg [QUEUE_PTR_W-1:0] rd_ptr_q;
      reg [QUEUE_LEVEL_W-1:0] level_q;

      wire push_update = queue_push_update[b];
      wire push_lookup = queue_push_lookup[b];
      wire [QUEUE_PTR_W-1:0] lookup_slot = wr_ptr_q + {{(QUEUE_PTR_W - 1) {1'b0}}, push_update};
      wire [QUEUE_LEVEL_W-1:0] pushes = {{(QUEUE_LEVEL_W - 1) {1'b0}}, push_update} +
          {{(QUEUE_LEVEL_W - 1) {1'b0}}, push_lookup};

      assign queue_push_update[b] = update_accept && (update_bank == b);
      assign queue_push_lookup[b] = lookup_accept && (lookup_bank == b);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_ptr_q <= {QUEUE_PTR_W{1'b0}};
          rd_ptr_q <= {QUEUE_PTR_W{1'b0}};
          level_q  <= {QUEUE_LEVEL_W{1'b0}};
        end else begin
          wr_ptr_q <= wr_ptr_q + pushes[QUEUE_PTR_W-1:0];
          if (queue_pop[b]) begin
            rd_ptr_q <= rd_ptr_q + 1'b1;
          end
          level_q <= level_q + pushes - {{(QUEUE_LEVEL_W - 1) {1'b0}}, queue_pop[b]};
        end
      end

      // an update accepted with a lookup of the same bank goes first, so the lookup sees it
      always @(posedge clk) begin
        if (push_update) begin
          slot_q[wr_ptr_q] <= update_in;
        end
        if (push_lookup) begin
          slot_q[lookup_slot] <= lookup_op_in;
        end
      end

      assign queue_head[b*OP_W+:OP_W] = slot_q[rd_ptr_q];
      assign queue_empty[b] = (level_q == {QUEUE_LEVEL_W{1'b0}});
      assign queue_room[b] = (level_q <= QUEUE_ROOM_MAX[QUEUE_LEVEL_W-1:0]);
    end
  endgenerate

  // P2 and P3 lookup registers, declared here for the same-set stall
  reg p2_valid_q;
  reg [1:0] p2_op_q;
  reg [HTAG_W-1:0] p2_tid_q;
  reg [LOCAL_LINE_W-1:0] p2_lline_q;
  reg p3_valid_q;
  reg [1:0] p3_op_q;
  reg [HTAG_W-1:0] p3_tid_q;
  reg [LOCAL_LINE_W-1:0] p3_lline_q;

  // P1: issue from the queue heads, one lookup and one update per cycle on different banks
  wire [PF_BANKS-1:0] lookup_req;
  wire [PF_BANKS-1:0] update_req;
  wire [PF_BANKS-1:0] lookup_grant;
  wire [PF_BANKS-1:0] update_grant;
  wire [PF_BANKS*CODE_W-1:0] head_code;
  wire [PF_BANKS*ROW_W-1:0] head_row;

  generate
    for (b = 0; b < PF_BANKS; b = b + 1) begin : g_head
      wire [1:0] op = queue_head[b*OP_W+OPF_OP_LSB+:2];
      wire [LOCAL_LINE_W-1:0] lline = queue_head[b*OP_W+OPF_LINE_LSB+:LOCAL_LINE_W];
      wire [SET_W-1:0] set = lline[SET_W-1:0];
      wire [ENTRY_W-1:0] entry = {
        lline[LOCAL_LINE_W-1:SET_W],
        queue_head[b*OP_W+OPF_STATE_LSB+:PFE_STATE_W],
        queue_head[b*OP_W+OPF_OWNER_LSB+:PFE_OWNER_W],
        queue_head[b*OP_W+OPF_SHARERS_LSB+:PFE_SHARERS_W]
      };
      wire [PFE_ECC_W-1:0] check;

      // A lookup waits while an older lookup of its set is in P2 or P3. An update waits as well, so
      // that no way changes between a lookup's read and its victim choice. A victim written invalid
      // in that window would be evicted behind the transaction that wrote it, which can wait on
      // the lookup's own transaction.
      wire same_set = (p2_valid_q && (p2_lline_q[SET_W-1:0] == set)) ||
                      (p3_valid_q && (p3_lline_q[SET_W-1:0] == set));

      assign lookup_req[b] = !queue_empty[b] && (op != PFOP_UPDATE) && !same_set && !clear_busy_q;
      assign update_req[b] = !queue_empty[b] && (op == PFOP_UPDATE) && !same_set && !clear_busy_q;
      assign head_row[b*ROW_W+:ROW_W] = set[SET_W-1:PF_BANK_W];

      vhn_secded_enc #(
          .DATA_W (ENTRY_W),
          .CHECK_W(PFE_ECC_W)
      ) u_enc (
          .data (entry),
          .check(check)
      );

      assign head_code[b*CODE_W+:CODE_W] = {check, entry};
    end
  endgenerate

  vhn_rr_arb #(
      .N(PF_BANKS)
  ) u_lookup_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(lookup_req),
      .advance(1'b1),
      .grant(lookup_grant)
  );

  vhn_rr_arb #(
      .N(PF_BANKS)
  ) u_update_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(update_req),
      .advance(1'b1),
      .grant(update_grant)
  );

  assign queue_pop = lookup_grant | update_grant;

  // granted heads
  reg [OP_W-1:0] lookup_op;
  reg [OP_W-1:0] update_op;
  reg [CODE_W-1:0] update_code;
  integer g;

  always @* begin
    lookup_op   = {OP_W{1'b0}};
    update_op   = {OP_W{1'b0}};
    update_code = {CODE_W{1'b0}};
    for (g = 0; g < PF_BANKS; g = g + 1) begin
      if (lookup_grant[g]) begin
        lookup_op = lookup_op | queue_head[g*OP_W+:OP_W];
      end
      if (update_grant[g]) begin
        update_op   = update_op | queue_head[g*OP_W+:OP_W];
        update_code = update_code | head_code[g*CODE_W+:CODE_W];
      end
    end
  end

  wire lookup_issue = |lookup_grant;
  wire update_issue = |update_grant;
  wire [PF_WAY_W-1:0] update_way = update_op[OPF_WAY_LSB+:PF_WAY_W];
  wire [HTAG_W-1:0] update_tid = update_op[OPF_TID_LSB+:HTAG_W];

  // A transaction whose lookup came before the latest clear writes nothing, because its entry
  // describes the filter before the clear. Its update still clears its pending row.
  localparam integer TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;
  reg [TRK_N-1:0] fresh_q;
  wire update_fresh = fresh_q[update_tid[TID_W-1:0]];

  // single-way macros; an update enables only its own way, the sweep writes a whole set
  wire [PF_BANKS*PF_WAYS*CODE_W-1:0] ram_rdata;
  wire [CODE_W-1:0] ram_wdata = clear_busy_q ? {CODE_W{1'b0}} : update_code;

  genvar w;
  generate
    for (b = 0; b < PF_BANKS; b = b + 1) begin : g_bank
      wire [ROW_W-1:0] addr = clear_busy_q ? clear_row_q : head_row[b*ROW_W+:ROW_W];
      wire write = clear_busy_q || (update_grant[b] && update_fresh);

      for (w = 0; w < PF_WAYS; w = w + 1) begin : g_way
        wire enable = clear_busy_q || lookup_grant[b] ||
            (update_grant[b] && update_fresh && (update_way == w));

        vhn_ram_sp #(
            .DEPTH (BANK_SETS),
            .WIDTH (CODE_W),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk(clk),
            .ce(enable),
            .we(write),
            .addr(addr),
            .wdata(ram_wdata),
            .rdata(ram_rdata[(b*PF_WAYS+w)*CODE_W+:CODE_W])
        );
      end
    end
  endgenerate

  // update done, the cycle after the write
  reg upd_done_valid_q;
  reg [HTAG_W-1:0] upd_done_tid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_done_valid_q <= 1'b0;
    end else begin
      upd_done_valid_q <= update_issue;
    end
  end

  always @(posedge clk) begin
    if (update_issue) begin
      upd_done_tid_q <= update_tid;
    end
  end

  assign pf_upd_done_valid = upd_done_valid_q;
  assign pf_upd_done_tid   = upd_done_tid_q;

  // P2 registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= lookup_issue;
    end
  end

  always @(posedge clk) begin
    if (lookup_issue) begin
      p2_op_q <= lookup_op[OPF_OP_LSB+:2];
      p2_tid_q <= lookup_op[OPF_TID_LSB+:HTAG_W];
      p2_lline_q <= lookup_op[OPF_LINE_LSB+:LOCAL_LINE_W];
    end
  end

  // P2: correct the 16 ways of the set read in P1
  wire [PF_BANKS-1:0] issue_bank = {{(PF_BANKS - 1) {1'b0}}, 1'b1} <<
      lookup_op[OPF_LINE_LSB+:PF_BANK_W];
  wire [PF_WAYS*ENTRY_W-1:0] p2_entry;
  wire [PF_WAYS-1:0] p2_cerr;
  wire [PF_WAYS-1:0] p2_uerr;
  wire [PF_WAYS-1:0] p2_reserved;
  wire [PF_WAYS*HOLDER_COUNT_W-1:0] p2_count;

  generate
    for (w = 0; w < PF_WAYS; w = w + 1) begin : g_correct
      // each way keeps its own decoded copy of the bank of p2_lline_q, so that a select drives
      // one word rather than all sixteen
      reg [PF_BANKS-1:0] bank_q;
      reg [CODE_W-1:0] code;
      integer k;

      always @(posedge clk) begin
        if (lookup_issue) begin
          bank_q <= issue_bank;
        end
      end

      always @* begin
        code = {CODE_W{1'b0}};
        for (k = 0; k < PF_BANKS; k = k + 1) begin
          code = code | ({CODE_W{bank_q[k]}} & ram_rdata[(k*PF_WAYS+w)*CODE_W+:CODE_W]);
        end
      end

      vhn_secded_dec #(
          .DATA_W (ENTRY_W),
          .CHECK_W(PFE_ECC_W)
      ) u_dec (
          .data(code[ENTRY_W-1:0]),
          .check(code[CODE_W-1:ENTRY_W]),
          .data_out(p2_entry[w*ENTRY_W+:ENTRY_W]),
          .cerr(p2_cerr[w]),
          .uerr(p2_uerr[w])
      );

      // holders for victim choice: sharers plus the owner in EM and O
      reg [HOLDER_COUNT_W-1:0] count;
      reg [PFE_STATE_W-1:0] state;
      integer c;

      always @* begin
        state = p2_entry[w*ENTRY_W+PFE_STATE_LSB+:PFE_STATE_W];
        count = {{(HOLDER_COUNT_W - 1) {1'b0}}, (state == PFS_EM) || (state == PFS_O)};
        for (c = 0; c < PFE_SHARERS_W; c = c + 1) begin
          count = count + {{(HOLDER_COUNT_W - 1) {1'b0}}, p2_entry[w*ENTRY_W+PFE_SHARERS_LSB+c]};
        end
      end

      assign p2_count[w*HOLDER_COUNT_W+:HOLDER_COUNT_W] = count;
    end
  endgenerate

  // pending allocations: entered at P3, matched at P2, dropped once the update has passed P1
  wire pend_enter;
  wire [PF_WAY_W-1:0] pend_way;

  vhn_pf_pend #(
      .TRK_N(TRK_N),
      .SET_W(SET_W)
  ) u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .enter_valid(pend_enter),
      .enter_tid(p3_tid_q),
      .enter_set(p3_lline_q[SET_W-1:0]),
      .enter_way(pend_way),
      .leave_valid(update_issue),
      .leave_tid(update_tid),
      .match_set(p2_lline_q[SET_W-1:0]),
      .match_ways(p2_reserved)
  );

  // P3 registers
  reg [PF_WAYS*ENTRY_W-1:0] p3_entry_q;
  reg p3_cerr_q;
  reg [PF_WAYS-1:0] p3_uerr_q;
  reg [PF_WAYS-1:0] p3_reserved_q;
  reg [PF_WAYS*HOLDER_COUNT_W-1:0] p3_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always @(posedge clk) begin
    if (p2_valid_q) begin
      p3_op_q <= p2_op_q;
      p3_tid_q <= p2_tid_q;
      p3_lline_q <= p2_lline_q;
      p3_entry_q <= p2_entry;
      p3_cerr_q <= |p2_cerr;
      p3_uerr_q <= p2_uerr;
      p3_reserved_q <= p2_reserved;
      p3_count_q <= p2_count;
    end
  end

  // P3: tag match over every valid way, reserved ones included
  wire [  TAG_W-1:0] p3_tag = p3_lline_q[LOCAL_LINE_W-1:SET_W];
  wire [  SET_W-1:0] p3_set = p3_lline_q[SET_W-1:0];
  wire [PF_WAYS-1:0] way_valid;
  wire [PF_WAYS-1:0] way_hit;

  generate
    for (w = 0; w < PF_WAYS; w = w + 1) begin : g_match
      wire [PFE_STATE_W-1:0] state = p3_entry_q[w*ENTRY_W+PFE_STATE_LSB+:PFE_STATE_W];
      wire [TAG_W-1:0] tag = p3_entry_q[w*ENTRY_W+PFE_TAG_LSB+:TAG_W];

      assign way_valid[w] = (state != PFS_I) && !p3_uerr_q[w];
      assign way_hit[w]   = way_valid[w] && (tag == p3_tag);
    end
  endgenerate

  reg [PF_WAY_W-1:0] hit_way;
  integer h;

  always @* begin
    hit_way = {PF_WAY_W{1'b0}};
    for (h = PF_WAYS - 1; h >= 0; h = h - 1) begin
      if (way_hit[h]) begin
        hit_way = h[PF_WAY_W-1:0];
      end
    end
  end

  // free way or victim, never a disabled, reserved or uncorrectable way
  wire [PF_WAYS-1:0] way_usable = rcfg_way_en & ~p3_reserved_q & ~p3_uerr_q;
  wire victim_found;
  wire victim_free;
  wire [PF_WAY_W-1:0] victim_way;

  vhn_bie_victim u_victim (
      .way_valid(way_valid),
      .way_count(p3_count_q),
      .way_usable(way_usable),
      .victim_found(victim_found),
      .victim_free(victim_free),
      .victim_way(victim_way)
  );

  wire p3_hit = |way_hit;
  wire p3_alloc = (p3_op_q == PFOP_LOOKUP_ALLOC) && !p3_hit;
  wire take_free = p3_alloc && victim_free;
  wire wants_room = p3_alloc && !victim_free && victim_found;

  // Eviction room goes to waiting transactions in the order in which they were refused. Without
  // an order, fixed eviction and probe latencies let the same transactions win the room round
  // after round while others wait thousands of cycles.
  wire p3_lookup = p3_valid_q && (p3_op_q != PFOP_SWEEP);
  wire room_take;

  vhn_pf_room #(
      .TRK_N(TRK_N)
  ) u_room (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_busy_q),
      .p3_valid(p3_lookup),
      .p3_tid(p3_tid_q),
      .p3_wants_room(wants_room),
      .bie_ev_ok(bie_ev_ok),
      .bie_ev_free(bie_ev_free),
      .room_take(room_take),
      .room_wait(pf_room_wait)
  );

  wire take_victim = wants_room && room_take;

  wire [PFE_TAG_LSB-1:0] hit_fields = p3_entry_q[hit_way*ENTRY_W+:PFE_TAG_LSB];
  wire [TAG_W-1:0] victim_tag = p3_entry_q[victim_way*ENTRY_W+PFE_TAG_LSB+:TAG_W];

  assign pend_enter = p3_valid_q && (take_free || take_victim);
  assign pend_way   = victim_way;

  // result
  reg [1:0] result;

  always @* begin
    if (p3_hit) begin
      result = PFR_HIT;
    end else if (!p3_alloc || take_free) begin
      result = PFR_MISS;
    end else if (take_victim) begin
      result = PFR_EVICT;
    end else begin
      result = PFR_REPLAY;
    end
  end

  wire p3_sweep = p3_op_q == PFOP_SWEEP;

  assign pf_rsp_valid_p3 = p3_valid_q && !p3_sweep;
  assign pf_rsp_tid_p3 = p3_tid_q;
  assign pf_rsp_result_p3 = result;
  assign pf_rsp_way_p3 = p3_hit ? hit_way : (take_free || take_victim) ? victim_way : {PF_WAY_W{1'b0}};
  assign pf_rsp_state_p3 = p3_hit ? hit_fields[PFE_STATE_LSB+:PFE_STATE_W] : PFS_I;
  assign pf_rsp_owner_p3 = p3_hit ? hit_fields[PFE_OWNER_LSB+:PFE_OWNER_W] : {PFE_OWNER_W{1'b0}};
  assign pf_rsp_sharers_p3 = p3_hit ? hit_fields[PFE_SHARERS_LSB+:PFE_SHARERS_W] : {PFE_SHARERS_W{1'b0}};
  assign pf_rsp_uerr_p3 = p3_valid_q && !p3_sweep && (|p3_uerr_q);

  // victim to the back-invalidation engine
  assign pf_ev_valid_p3 = p3_valid_q && take_victim;
  assign pf_ev_lline_p3 = {victim_tag, p3_set};
  assign pf_ev_way_p3 = victim_way;
  assign pf_ev_waiter_p3 = p3_tid_q;

  // a lookup result makes its transaction's later update count, until the next clear
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= {TRK_N{1'b0}};
    end else if (clear_busy_q) begin
      fresh_q <= {TRK_N{1'b0}};
    end else begin
      for (t = 0; t < TRK_N; t = t + 1) begin
        if (pf_rsp_valid_p3 && (p3_tid_q[TID_W-1:0] == t[TID_W-1:0])) begin
          fresh_q[t] <= 1'b1;
        end
      end
    end
  end

  // sweep result: valid entries in disabled ways, or entries that list the departing socket
  // (only those it owns once a filter error has ended directed mode, since a shared line is clean)
  wire [PF_WAYS-1:0] way_lists;

  generate
    for (w = 0; w < PF_WAYS; w = w + 1) begin : g_lists
      wire [PFE_STATE_W-1:0] state = p3_entry_q[w*ENTRY_W+PFE_STATE_LSB+:PFE_STATE_W];
      wire [PFE_OWNER_W-1:0] owner = p3_entry_q[w*ENTRY_W+PFE_OWNER_LSB+:PFE_OWNER_W];
      wire [PFE_SHARERS_W-1:0] sharers = p3_entry_q[w*ENTRY_W+PFE_SHARERS_LSB+:PFE_SHARERS_W];
      wire owned = (state == PFS_EM) || (state == PFS_O);

      assign way_lists[w] = (sharers[rcfg_sw_socket] && !rcfg_sw_owned) ||
          (owned && (owner == rcfg_sw_socket));
    end
  endgenerate

  assign pf_sw_valid_p3 = p3_valid_q && p3_sweep;
  assign pf_sw_ways_p3  = way_valid & (rcfg_sw_remove ? way_lists : ~rcfg_way_en);

  generate
    for (w = 0; w < PF_WAYS; w = w + 1) begin : g_sweep_tag
      assign pf_sw_tags_p3[w*TAG_W+:TAG_W] = p3_entry_q[w*ENTRY_W+PFE_TAG_LSB+:TAG_W];
    end
  endgenerate

  // ECC events, with the looked-up line
  assign pf_ecc_cerr  = p3_valid_q && p3_cerr_q;
  assign pf_ecc_uerr  = p3_valid_q && (|p3_uerr_q);
  assign pf_ecc_lline = p3_lline_q;

endmodule
