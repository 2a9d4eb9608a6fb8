module vhn_trk_alloc #(
    parameter integer TRK_N = 128,
    parameter integer TRK_WB_N = 4,
    parameter integer TRK_EV_N = 20,
    parameter integer TRK_SWEEP_N = 32
) (
    clk,
    rst_n,
    rcfg_socket_en,
    reg_port_socket,
    ing_req_valid_s1,
    ing_req_flit_s1,
    trk_gen_ok,
    trk_wb_ok,
    amap_req_valid_s3,
    amap_req_port_s3,
    amap_req_flit_s3,
    amap_req_lline_s3,
    amap_req_dec_s3,
    amap_req_epoch_s3,
    bie_ev_valid,
    bie_ev_lline,
    bie_ev_sline,
    bie_ev_way,
    bie_ev_noprobe,
    trk_ev_ready,
    trk_ev_ok,
    trk_ev_tid,
    ent_valid,
    ent_linked,
    ent_lline,
    rel_valid,
    rel_tid,
    splice_take,
    splice_back,
    req_valid,
    req_tid,
    req_vec,
    req_head,
    req_prev,
    req_port,
    req_socket,
    req_flit,
    req_lline,
    req_epoch,
    req_err,
    req_dec_err,
    ev_vec,
    ev_head,
    ev_prev,
    ev_lline,
    ev_sline,
    ev_way,
    ev_noprobe,
    ev_match,
    bie_sw_valid,
    bie_sw_lline,
    bie_sw_sline,
    bie_sw_way,
    bie_sw_noprobe,
    trk_sw_ready,
    sw_vec,
    trk_sw_busy,
    rcfg_sw_hold
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GEN_N = TRK_N - TRK_WB_N - TRK_EV_N;
  localparam integer WB_LO = GEN_N;
  localparam integer EV_LO = GEN_N + TRK_WB_N;
  localparam integer ROOM_W = $clog2(TRK_N + 1);
  localparam integer SW_LO = GEN_N - TRK_SWEEP_N;
  localparam integer BORROW_W = $clog2(TRK_SWEEP_N + 1);

  input wire clk;
  input wire rst_n;
  input wire [NUM_SOCKETS-1:0] rcfg_socket_en;
  input wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;

  // picks in cycle 1 reserve pool room
  input wire ing_req_valid_s1;
  // only the opcode of a pick matters here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] ing_req_flit_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire trk_gen_ok;
  output wire trk_wb_ok;

  // decoded request, cycle 3
  input wire amap_req_valid_s3;
  input wire [PORT_W-1:0] amap_req_port_s3;
  input wire [REQ_W-1:0] amap_req_flit_s3;
  input wire [LOCAL_LINE_W-1:0] amap_req_lline_s3;
  input wire [1:0] amap_req_dec_s3;
  input wire amap_req_epoch_s3;

  // eviction entries
  input wire bie_ev_valid;
  input wire [LOCAL_LINE_W-1:0] bie_ev_lline;
  input wire [LINE_ADDR_W-1:0] bie_ev_sline;
  input wire [PF_WAY_W-1:0] bie_ev_way;
  input wire bie_ev_noprobe;
  output wire trk_ev_ready;
  output wire trk_ev_ok;
  output wire [HTAG_W-1:0] trk_ev_tid;

  // entry table
  input wire [TRK_N-1:0] ent_valid;
  input wire [TRK_N-1:0] ent_linked;
  input wire [TRK_N*LOCAL_LINE_W-1:0] ent_lline;
  input wire [1:0] rel_valid;
  input wire [2*HTAG_W-1:0] rel_tid;

  // an eviction leaving its chain early, and its predecessor one-hot
  input wire [TRK_N-1:0] splice_take;
  input wire [TRK_N-1:0] splice_back;

  // request allocation, cycle 5
  output wire req_valid;
  output wire [HTAG_W-1:0] req_tid;
  output wire [TRK_N-1:0] req_vec;
  output wire req_head;
  output reg [HTAG_W-1:0] req_prev;
  output reg [PORT_W-1:0] req_port;
  output reg [SOCKET_W-1:0] req_socket;
  output reg [REQ_W-1:0] req_flit;
  output reg [LOCAL_LINE_W-1:0] req_lline;
  output reg req_epoch;
  output wire req_err;
  output wire req_dec_err;

  // eviction allocation, the cycle after the handshake
  output wire [TRK_N-1:0] ev_vec;
  output wire ev_head;
  output reg [HTAG_W-1:0] ev_prev;
  output reg [LOCAL_LINE_W-1:0] ev_lline;
  output reg [LINE_ADDR_W-1:0] ev_sline;
  output reg [PF_WAY_W-1:0] ev_way;
  output reg ev_noprobe;

  // entries on the eviction's line at its handshake
  output wire [TRK_N-1:0] ev_match;
  // sweep evictions in borrowed general entries
  input wire bie_sw_valid;
  input wire [LOCAL_LINE_W-1:0] bie_sw_lline;
  input wire [LINE_ADDR_W-1:0] bie_sw_sline;
  input wire [PF_WAY_W-1:0] bie_sw_way;
  input wire bie_sw_noprobe;
  output wire trk_sw_ready;
  output wire [TRK_N-1:0] sw_vec;
  output wire trk_sw_busy;
  input wire rcfg_sw_hold;

  function automatic [HTAG_W-1:0] encode;
    input [TRK_N-1:0] vec;
    integer k;
    begin
      encode = {HTAG_W{1'b0}};
      for (k = 0; k < TRK_N; k = k + 1) begin
        if (vec[k]) begin
          encode = encode | k[HTAG_W-1:0];
        end
      end
    end
  endfunction

  function automatic [TRK_SWEEP_N-1:0] decode_sweep;
    input valid;
    input [HTAG_W-1:0] tid;
    integer k;
    reg [HTAG_W-1:0] t;
    begin
      for (k = 0; k < TRK_SWEEP_N; k = k + 1) begin
        t = SW_LO[HTAG_W-1:0] + k[HTAG_W-1:0];
        decode_sweep[k] = valid && (tid == t);
      end
    end
  endfunction

  function automatic linked_req;
    input [3:0] code;
    input [1:0] dec;
    input enabled;
    begin
      linked_req = enabled && (dec == DEC_OK) && (code != REQ_FLUSH) && (code != REQ_FENCE);
    end
  endfunction

  // pool room, counted from the pick so that an allocation never finds its pool empty
  wire sw_take;
  wire sw_first_now;
  wire sw_borrow;
  wire give_back;
  wire rel_held0;
  wire rel_held1;
  reg [ROOM_W-1:0] gen_room_q;
  reg [ROOM_W-1:0] wb_room_q;
  reg s2_wb_pool_q;
  reg s3_wb_pool_q;

  wire s1_writeback = (ing_req_flit_s1[REQ_OPC_LSB+:REQ_OPC_W] == REQ_WRITEBACK);
  wire pick_wb_pool = ing_req_valid_s1 && s1_writeback && (wb_room_q != {ROOM_W{1'b0}});
  wire pick_gen_pool = ing_req_valid_s1 && !pick_wb_pool;

  localparam [HTAG_W-1:0] WB_FIRST = WB_LO[HTAG_W-1:0];
  localparam [HTAG_W-1:0] EV_FIRST = EV_LO[HTAG_W-1:0];
  wire rel_gen0 = rel_valid[0] && (rel_tid[0+:HTAG_W] < WB_FIRST) && !rel_held0;
  wire rel_gen1 = rel_valid[1] && (rel_tid[HTAG_W+:HTAG_W] < WB_FIRST) && !rel_held1;
  wire rel_wb0 = rel_valid[0] && (rel_tid[0+:HTAG_W] >= WB_FIRST) && (rel_tid[0+:HTAG_W] < EV_FIRST);
  wire rel_wb1 = rel_valid[1] && (rel_tid[HTAG_W+:HTAG_W] >= WB_FIRST) &&
      (rel_tid[HTAG_W+:HTAG_W] < EV_FIRST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_room_q <= GEN_N[ROOM_W-1:0];
      wb_room_q <= TRK_WB_N[ROOM_W-1:0];
      s2_wb_pool_q <= 1'b0;
      s3_wb_pool_q <= 1'b0;
    end else begin
      gen_room_q <= gen_room_q - {{(ROOM_W - 1) {1'b0}}, pick_gen_pool} -
          {{(ROOM_W - 1) {1'b0}}, sw_borrow} + {{(ROOM_W - 1) {1'b0}}, rel_gen0} +
          {{(ROOM_W - 1) {1'b0}}, rel_gen1} + {{(ROOM_W - 1) {1'b0}}, give_back};
      wb_room_q <= wb_room_q - {{(ROOM_W - 1) {1'b0}}, pick_wb_pool} +
          {{(ROOM_W - 1) {1'b0}}, rel_wb0} + {{(ROOM_W - 1) {1'b0}}, rel_wb1};
      s2_wb_pool_q <= pick_wb_pool;
      s3_wb_pool_q <= s2_wb_pool_q;
    end
  end

  // ingress registers its pick, so the room it sees must already exclude the pick shown in s1; in
  // the sweep's cycles it also leaves one entry to a waiting sweep eviction
  assign trk_gen_ok = (gen_room_q > ({{(ROOM_W - 1) {1'b0}}, pick_gen_pool} +
      {{(ROOM_W - 1) {1'b0}}, sw_first_now}));
  assign trk_wb_ok = trk_gen_ok || (wb_room_q > {{(ROOM_W - 1) {1'b0}}, pick_wb_pool});

  // request in the allocation stage
  reg s4_valid_q;
  reg s4_wb_pool_q;
  reg s4_linked_q;
  reg s4_disabled_q;
  reg [1:0] s4_dec_q;
  reg [TRK_N-1:0] req_match_q;

  // eviction in the allocation stage
  reg [TRK_N-1:0] ev_match_q;
  reg same_line_q;

  // next free entry of each pool, chosen a cycle ahead
  reg [GEN_N-1:0] gen_free_q;
  reg [TRK_WB_N-1:0] wb_free_q;
  reg [TRK_EV_N-1:0] ev_free_q;
  reg ev_any_q;
  reg [HTAG_W-1:0] gen_free_tid_q;
  reg [HTAG_W-1:0] wb_free_tid_q;
  reg [HTAG_W-1:0] ev_free_tid_q;

  assign req_valid = s4_valid_q;
  assign req_tid   = s4_wb_pool_q ? wb_free_tid_q : gen_free_tid_q;

  wire [GEN_N-1:0] gen_taken = (s4_valid_q && !s4_wb_pool_q) ? gen_free_q : {GEN_N{1'b0}};
  wire [TRK_WB_N-1:0] wb_taken = (s4_valid_q && s4_wb_pool_q) ? wb_free_q : {TRK_WB_N{1'b0}};
  wire ev_take = bie_ev_valid && ev_any_q;
  wire [TRK_EV_N-1:0] ev_taken = ev_take ? ev_free_q : {TRK_EV_N{1'b0}};
  reg [TRK_EV_N-1:0] ev_alloc_q;
  reg ev_valid;

  // A sweep eviction borrows a free general entry of the top TRK_SWEEP_N and keeps it for later
  // sweep evictions while the sweep runs (rcfg_sw_hold), up to TRK_SWEEP_N entries. A new borrow
  // takes general room, and the entries go back to the pool one per cycle once the sweep has
  // ended. Sweep evictions share the allocation fields with the eviction pool, which goes first.
  reg [TRK_SWEEP_N-1:0] sw_free_q;
  reg sw_any_q;
  reg sw_held_q;
  reg [TRK_SWEEP_N-1:0] sw_alloc_q;
  reg [TRK_SWEEP_N-1:0] borrowed_q;
  reg [BORROW_W-1:0] borrowed_count_q;

  // In every other cycle a new borrow goes ahead of the ingress for freed room, which then needs
  // one more entry of room to pick. In the other cycles the ingress goes first, and the sweep must
  // leave room for a pick that this cycle may still make. A new borrow that has waited SWEEP_WAIT
  // cycles goes first in every cycle, eviction-pool takes included, because entries that free one
  // at a time in the ingress's cycles would otherwise all go to the ingress.
  // A borrow made while the ingress is refused owes the ingress the next unit of room, so the sweep
  // does not go first again until trk_gen_ok has been asserted. Otherwise an aged sweep would take
  // every entry that frees while the memory is slow, and no request would be accepted.
  localparam integer SWEEP_WAIT = 8;
  localparam integer WAIT_W = $clog2(SWEEP_WAIT + 1);
  reg sweep_turn_q;
  reg [WAIT_W-1:0] sweep_wait_q;
  reg ingress_owed_q;
  wire sw_limit = borrowed_count_q < TRK_SWEEP_N[BORROW_W-1:0];
  wire sw_want = bie_sw_valid && !sw_held_q && sw_limit;
  wire sw_aged = sweep_wait_q == SWEEP_WAIT[WAIT_W-1:0];
  assign sw_first_now = ((sweep_turn_q && !ev_take) || sw_aged) && sw_want && sw_any_q &&
      !ingress_owed_q;
  wire sw_room = gen_room_q > ({{(ROOM_W - 1) {1'b0}}, pick_gen_pool} +
      {{(ROOM_W - 1) {1'b0}}, !sw_first_now});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_turn_q   <= 1'b0;
      sweep_wait_q   <= {WAIT_W{1'b0}};
      ingress_owed_q <= 1'b0;
    end else begin
      sweep_turn_q <= !sweep_turn_q;
      sweep_wait_q <= (!sw_want || sw_borrow) ? {WAIT_W{1'b0}} :
          sweep_wait_q + {{(WAIT_W - 1) {1'b0}}, !sw_aged};
      ingress_owed_q <= (ingress_owed_q || sw_borrow) && !trk_gen_ok;
    end
  end

  assign trk_sw_ready = sw_any_q && !ev_take && (sw_held_q || (sw_room && sw_limit));
  assign sw_take = bie_sw_valid && trk_sw_ready;
  assign sw_borrow = sw_take && !sw_held_q;
  wire [TRK_SWEEP_N-1:0] sw_taken = sw_take ? sw_free_q : {TRK_SWEEP_N{1'b0}};
  wire [GEN_N-1:0] sw_taken_gen = {sw_taken, {SW_LO{1'b0}}};
  wire [GEN_N-1:0] sw_alloc_gen = ev_valid ? {sw_alloc_q, {SW_LO{1'b0}}} : {GEN_N{1'b0}};
  wire [GEN_N-1:0] borrowed_gen = {borrowed_q, {SW_LO{1'b0}}};

  assign req_vec = s4_valid_q ? {{TRK_EV_N{1'b0}}, wb_taken, gen_taken} : {TRK_N{1'b0}};
  assign ev_vec  = ev_valid ? {ev_alloc_q, {TRK_WB_N{1'b0}}, sw_alloc_q, {SW_LO{1'b0}}} :
      {TRK_N{1'b0}};

  wire [GEN_N-1:0] gen_cand = ~ent_valid[0+:GEN_N] & ~gen_taken & ~sw_taken_gen & ~sw_alloc_gen &
      ~borrowed_gen;
  wire [TRK_WB_N-1:0] wb_cand = ~ent_valid[WB_LO+:TRK_WB_N] & ~wb_taken;
  wire [TRK_EV_N-1:0] ev_cand = ~ent_valid[EV_LO+:TRK_EV_N] & ~ev_taken &
      (ev_valid ? ~ev_alloc_q : {TRK_EV_N{1'b1}});
  wire [GEN_N-1:0] gen_first = gen_cand & (~gen_cand + 1'b1);
  wire [TRK_WB_N-1:0] wb_first = wb_cand & (~wb_cand + 1'b1);
  wire [TRK_EV_N-1:0] ev_first = ev_cand & (~ev_cand + 1'b1);

  // a held entry that is free goes before a new borrow
  wire [TRK_SWEEP_N-1:0] sw_alloc_now = ev_valid ? sw_alloc_q : {TRK_SWEEP_N{1'b0}};
  wire [TRK_SWEEP_N-1:0] held_free = borrowed_q & ~ent_valid[SW_LO+:TRK_SWEEP_N] & ~sw_taken &
      ~sw_alloc_now;
  wire [TRK_SWEEP_N-1:0] held_first = held_free & (~held_free + 1'b1);

  // the lowest free entry is left only to a request in cycle 3, which takes it next
  wire s3_gen_pool = amap_req_valid_s3 && !s3_wb_pool_q;
  wire [TRK_SWEEP_N-1:0] sw_cand = gen_cand[SW_LO+:TRK_SWEEP_N] &
      ~(s3_gen_pool ? gen_first[SW_LO+:TRK_SWEEP_N] : {TRK_SWEEP_N{1'b0}});
  wire [TRK_SWEEP_N-1:0] sw_first = sw_cand & (~sw_cand + 1'b1);
  wire held_any = held_free != {TRK_SWEEP_N{1'b0}};

  // after the sweep, held entries go back as they are free, one per cycle
  assign give_back = !rcfg_sw_hold && held_any;
  wire [TRK_SWEEP_N-1:0] given = give_back ? held_first : {TRK_SWEEP_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_free_q <= {TRK_SWEEP_N{1'b0}};
      sw_any_q <= 1'b0;
      sw_held_q <= 1'b0;
      sw_alloc_q <= {TRK_SWEEP_N{1'b0}};
      borrowed_q <= {TRK_SWEEP_N{1'b0}};
      borrowed_count_q <= {BORROW_W{1'b0}};
    end else begin
      sw_free_q <= held_any ? held_first : sw_first;
      sw_any_q <= rcfg_sw_hold && (held_any || (sw_cand != {TRK_SWEEP_N{1'b0}}));
      sw_held_q <= held_any;
      sw_alloc_q <= sw_taken;
      borrowed_q <= (borrowed_q & ~given) | (sw_borrow ? sw_taken : {TRK_SWEEP_N{1'b0}});
      borrowed_count_q <= borrowed_count_q + {{(BORROW_W - 1) {1'b0}}, sw_borrow} -
          {{(BORROW_W - 1) {1'b0}}, give_back};
    end
  end

  assign rel_held0 = |(decode_sweep(rel_valid[0], rel_tid[0+:HTAG_W]) & borrowed_q);
  assign rel_held1 = |(decode_sweep(rel_valid[1], rel_tid[HTAG_W+:HTAG_W]) & borrowed_q);

  assign sw_vec = {{(TRK_N - GEN_N) {1'b0}}, borrowed_q, {SW_LO{1'b0}}};
  assign trk_sw_busy = (borrowed_q & (ent_valid[SW_LO+:TRK_SWEEP_N] | sw_taken | sw_alloc_now)) !=
      {TRK_SWEEP_N{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_free_q <= {GEN_N{1'b0}};
      wb_free_q <= {TRK_WB_N{1'b0}};
      ev_free_q <= {TRK_EV_N{1'b0}};
      ev_any_q <= 1'b0;
      gen_free_tid_q <= {HTAG_W{1'b0}};
      wb_free_tid_q <= {HTAG_W{1'b0}};
      ev_free_tid_q <= {HTAG_W{1'b0}};
    end else begin
      gen_free_q <= gen_first;
      wb_free_q <= wb_first;
      ev_free_q <= ev_first;
      ev_any_q <= (ev_cand != {TRK_EV_N{1'b0}});
      gen_free_tid_q <= encode({{(TRK_N - GEN_N) {1'b0}}, gen_first});
      wb_free_tid_q <= encode({{TRK_EV_N{1'b0}}, wb_first, {GEN_N{1'b0}}});
      ev_free_tid_q <= encode({ev_first, {(GEN_N + TRK_WB_N) {1'b0}}});
    end
  end

  assign trk_ev_ready = ev_any_q;
  assign trk_ev_tid = ev_free_tid_q;
  // every victim that the filter accepts is counted against the pool by the back-invalidation
  // engine, so one free entry is enough
  assign trk_ev_ok = ev_any_q;

  // line match against the table and against this cycle's allocations
  wire s3_linked = linked_req(
      amap_req_flit_s3[REQ_OPC_LSB+:REQ_OPC_W],
      amap_req_dec_s3,
      rcfg_socket_en[reg_port_socket[amap_req_port_s3*SOCKET_W+:SOCKET_W]]
  );
  wire s4_line_s3 = s4_valid_q && s4_linked_q && (req_lline == amap_req_lline_s3);
  wire ev_line_s3 = ev_valid && (ev_lline == amap_req_lline_s3);
  wire [LOCAL_LINE_W-1:0] ev_in_lline = ev_take ? bie_ev_lline : bie_sw_lline;
  wire ev_in_take = ev_take || sw_take;
  wire s4_line_ev = s4_valid_q && s4_linked_q && (req_lline == ev_in_lline);
  wire ev_line_ev = ev_valid && (ev_lline == ev_in_lline);

  reg [TRK_N-1:0] req_match_d;
  reg [TRK_N-1:0] ev_match_d;
  integer i;
  always @(*) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      req_match_d[i] = ent_valid[i] && ent_linked[i] &&
          (ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W] == amap_req_lline_s3);
      ev_match_d[i] = ent_valid[i] && ent_linked[i] &&
          (ent_lline[i*LOCAL_LINE_W+:LOCAL_LINE_W] == ev_in_lline);
    end
    if (s4_line_s3) begin
      req_match_d = req_match_d | req_vec;
    end
    if (ev_line_s3) begin
      req_match_d = req_match_d | ev_vec;
    end
    if (s4_line_ev) begin
      ev_match_d = ev_match_d | req_vec;
    end
    if (ev_line_ev) begin
      ev_match_d = ev_match_d | ev_vec;
    end
  end

  // a new entry waits for the youngest entry of its line, the tail, unless the tail has just
  // retired or handed its line on; an eviction whose handshake came with the request's decode
  // was allocated first, so the request waits behind it
  reg [TRK_N-1:0] tail_q;
  wire [TRK_N-1:0] on_line = ent_valid & ent_linked;
  wire req_behind_ev = same_line_q && ev_valid && s4_valid_q && s4_linked_q;
  wire [TRK_N-1:0] req_pred = !(s4_valid_q && s4_linked_q) ? {TRK_N{1'b0}} :
      (req_behind_ev ? ev_vec : (req_match_q & tail_q & on_line));
  wire [TRK_N-1:0] ev_pred = ev_valid ? (ev_match_q & tail_q & on_line) : {TRK_N{1'b0}};

  assign ev_match = ev_match_q;

  assign req_head = (req_pred == {TRK_N{1'b0}});
  assign ev_head  = (ev_pred == {TRK_N{1'b0}});

  always @(*) begin
    req_prev = encode(req_pred);
    ev_prev  = encode(ev_pred);
  end

  // a spliced tail hands the tail back to its predecessor unless a new entry chains behind it now
  wire splice_tail = ((splice_take & tail_q & ~req_pred & ~ev_pred) != {TRK_N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {TRK_N{1'b0}};
    end else begin
      tail_q <= (tail_q & ~req_pred & ~ev_pred & ~req_vec & ~ev_vec & ~splice_take) |
          ((s4_valid_q && s4_linked_q) ? req_vec : {TRK_N{1'b0}}) |
          (req_behind_ev ? {TRK_N{1'b0}} : ev_vec) |
          (splice_tail ? splice_back : {TRK_N{1'b0}});
    end
  end

  // stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s4_wb_pool_q <= 1'b0;
      s4_linked_q <= 1'b0;
      s4_disabled_q <= 1'b0;
      s4_dec_q <= DEC_OK;
      ev_valid <= 1'b0;
      same_line_q <= 1'b0;
      ev_alloc_q <= {TRK_EV_N{1'b0}};
    end else begin
      s4_valid_q <= amap_req_valid_s3;
      s4_wb_pool_q <= s3_wb_pool_q;
      s4_linked_q <= s3_linked;
      s4_disabled_q <= !rcfg_socket_en[reg_port_socket[amap_req_port_s3*SOCKET_W+:SOCKET_W]];
      s4_dec_q <= amap_req_dec_s3;
      ev_valid <= ev_in_take;
      same_line_q <= amap_req_valid_s3 && s3_linked && ev_in_take &&
          (amap_req_lline_s3 == ev_in_lline);
      ev_alloc_q <= ev_taken;
    end
  end

  always @(posedge clk) begin
    req_port <= amap_req_port_s3;
    req_socket <= reg_port_socket[amap_req_port_s3*SOCKET_W+:SOCKET_W];
    req_flit <= amap_req_flit_s3;
    req_lline <= amap_req_lline_s3;
    req_epoch <= amap_req_epoch_s3;
    req_match_q <= req_match_d;
    if (ev_take) begin
      ev_lline <= bie_ev_lline;
      ev_sline <= bie_ev_sline;
      ev_way <= bie_ev_way;
      ev_noprobe <= bie_ev_noprobe;
    end else if (sw_take) begin
      ev_lline <= bie_sw_lline;
      ev_sline <= bie_sw_sline;
      ev_way <= bie_sw_way;
      ev_noprobe <= bie_sw_noprobe;
    end
    if (ev_in_take) begin
      ev_match_q <= ev_match_d;
    end
  end

  // flush and fence carry no address, so only a disabled socket fails them
  wire s4_no_addr = (req_flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_FLUSH) ||
      (req_flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_FENCE);
  assign req_dec_err = s4_valid_q && !s4_disabled_q && !s4_no_addr && (s4_dec_q != DEC_OK);
  assign req_err = s4_disabled_q || (!s4_no_addr && (s4_dec_q != DEC_OK));

endmodule
