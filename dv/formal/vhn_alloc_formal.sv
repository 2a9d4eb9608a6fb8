module vhn_alloc_formal #(
    parameter integer TRK_N = 8,
    parameter integer TRK_WB_N = 1,
    parameter integer TRK_EV_N = 1,
    parameter integer TRK_SWEEP_N = 2,
    parameter integer RETIRE_MAX = 0,
    parameter integer WAIT_LIMIT = 0,
    parameter integer REFUSE_LIMIT = 0
) (
    clk,
    rst_n,
    offer,
    offer_writeback,
    bie_ev_valid,
    bie_sw_valid,
    rcfg_sw_hold,
    retire0,
    retire0_tid,
    retire1,
    retire1_tid,
    retire_ev
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GEN_N = TRK_N - TRK_WB_N - TRK_EV_N;
  localparam integer EV_LO = GEN_N + TRK_WB_N;
  localparam integer SW_LO = GEN_N - TRK_SWEEP_N;
  localparam integer TID_W = $clog2(TRK_N);
  localparam integer SWEEP_WAIT = 8;
  localparam integer COUNT_W = 5;

  input logic clk;
  input logic rst_n;
  input logic offer;
  input logic offer_writeback;
  input logic bie_ev_valid;
  input logic bie_sw_valid;
  input logic rcfg_sw_hold;
  input logic retire0;
  input logic [TID_W-1:0] retire0_tid;
  input logic retire1;
  input logic [TID_W-1:0] retire1_tid;
  input logic retire_ev;

  // an ingress pick is registered in the cycle the pool allows it, and reaches cycle 3 two cycles
  // later
  logic trk_gen_ok;
  logic trk_wb_ok;
  logic s1_valid_q;
  logic s1_writeback_q;
  logic s2_valid_q;
  logic s2_writeback_q;
  logic s3_valid_q;
  logic s3_writeback_q;

  wire [REQ_W-1:0] s1_flit = {{(REQ_W - 4) {1'b0}}, s1_writeback_q ? REQ_WRITEBACK : REQ_RD_SHARED};
  wire [REQ_W-1:0] s3_flit = {{(REQ_W - 4) {1'b0}}, s3_writeback_q ? REQ_WRITEBACK : REQ_RD_SHARED};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_writeback_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_writeback_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_writeback_q <= 1'b0;
    end else begin
      s1_valid_q <= offer && (offer_writeback ? trk_wb_ok : trk_gen_ok);
      s1_writeback_q <= offer_writeback;
      s2_valid_q <= s1_valid_q;
      s2_writeback_q <= s1_writeback_q;
      s3_valid_q <= s2_valid_q;
      s3_writeback_q <= s2_writeback_q;
    end
  end

  // an allocated entry is valid from the next cycle, and a retirement frees its entry and is
  // announced on its release lane in the next cycle
  logic [TRK_N-1:0] valid_q;
  logic [1:0] rel_valid_q;
  logic [2*HTAG_W-1:0] rel_tid_q;
  logic [TRK_N-1:0] req_vec;
  logic [TRK_N-1:0] ev_vec;
  logic [TRK_N-1:0] retire_vec;

  always_comb begin
    retire_vec = '0;
    if (retire0) retire_vec[retire0_tid] = 1'b1;
    if (retire1) retire_vec[retire1_tid] = 1'b1;
    if (retire_ev) retire_vec[EV_LO] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      rel_valid_q <= '0;
      rel_tid_q <= '0;
    end else begin
      valid_q <= (valid_q | req_vec | ev_vec) & ~retire_vec;
      rel_valid_q <= {retire1, retire0};
      rel_tid_q <= {HTAG_W'(retire1_tid), HTAG_W'(retire0_tid)};
    end
  end

  logic trk_ev_ready;
  logic trk_ev_ok;
  logic [HTAG_W-1:0] trk_ev_tid;
  logic req_valid;
  logic [HTAG_W-1:0] req_tid;
  logic req_head;
  logic [HTAG_W-1:0] req_prev;
  logic [PORT_W-1:0] req_port;
  logic [SOCKET_W-1:0] req_socket;
  logic [REQ_W-1:0] req_flit;
  logic [LOCAL_LINE_W-1:0] req_lline;
  logic req_epoch;
  logic req_err;
  logic req_dec_err;
  logic ev_head;
  logic [HTAG_W-1:0] ev_prev;
  logic [LOCAL_LINE_W-1:0] ev_lline;
  logic [LINE_ADDR_W-1:0] ev_sline;
  logic [PF_WAY_W-1:0] ev_way;
  logic ev_noprobe;
  logic [TRK_N-1:0] ev_match;
  logic trk_sw_ready;
  logic [TRK_N-1:0] sw_vec;
  logic trk_sw_busy;

  vhn_trk_alloc #(
      .TRK_N(TRK_N),
      .TRK_WB_N(TRK_WB_N),
      .TRK_EV_N(TRK_EV_N),
      .TRK_SWEEP_N(TRK_SWEEP_N)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rcfg_socket_en   ({NUM_SOCKETS{1'b1}}),
      .reg_port_socket  ({NUM_PORTS * SOCKET_W{1'b0}}),
      .ing_req_valid_s1 (s1_valid_q),
      .ing_req_flit_s1  (s1_flit),
      .trk_gen_ok       (trk_gen_ok),
      .trk_wb_ok        (trk_wb_ok),
      .amap_req_valid_s3(s3_valid_q),
      .amap_req_port_s3 ({PORT_W{1'b0}}),
      .amap_req_flit_s3 (s3_flit),
      .amap_req_lline_s3({LOCAL_LINE_W{1'b0}}),
      .amap_req_dec_s3  (DEC_OK),
      .amap_req_epoch_s3(1'b0),
      .bie_ev_valid     (bie_ev_valid),
      .bie_ev_lline     ({LOCAL_LINE_W{1'b0}}),
      .bie_ev_sline     ({LINE_ADDR_W{1'b0}}),
      .bie_ev_way       ({PF_WAY_W{1'b0}}),
      .bie_ev_noprobe   (1'b0),
      .trk_ev_ready     (trk_ev_ready),
      .trk_ev_ok        (trk_ev_ok),
      .trk_ev_tid       (trk_ev_tid),
      .ent_valid        (valid_q),
      .ent_linked       ({TRK_N{1'b0}}),
      .ent_lline        ({TRK_N * LOCAL_LINE_W{1'b0}}),
      .rel_valid        (rel_valid_q),
      .rel_tid          (rel_tid_q),
      .splice_take      ({TRK_N{1'b0}}),
      .splice_back      ({TRK_N{1'b0}}),
      .req_valid        (req_valid),
      .req_tid          (req_tid),
      .req_vec          (req_vec),
      .req_head         (req_head),
      .req_prev         (req_prev),
      .req_port         (req_port),
      .req_socket       (req_socket),
      .req_flit         (req_flit),
      .req_lline        (req_lline),
      .req_epoch        (req_epoch),
      .req_err          (req_err),
      .req_dec_err      (req_dec_err),
      .ev_vec           (ev_vec),
      .ev_head          (ev_head),
      .ev_prev          (ev_prev),
      .ev_lline         (ev_lline),
      .ev_sline         (ev_sline),
      .ev_way           (ev_way),
      .ev_noprobe       (ev_noprobe),
      .ev_match         (ev_match),
      .bie_sw_valid     (bie_sw_valid),
      .bie_sw_lline     ({LOCAL_LINE_W{1'b0}}),
      .bie_sw_sline     ({LINE_ADDR_W{1'b0}}),
      .bie_sw_way       ({PF_WAY_W{1'b0}}),
      .bie_sw_noprobe   (1'b0),
      .trk_sw_ready     (trk_sw_ready),
      .sw_vec           (sw_vec),
      .trk_sw_busy      (trk_sw_busy),
      .rcfg_sw_hold     (rcfg_sw_hold)
  );

  `include "vhn_formal_reset.svh"

  wire  ev_take = bie_ev_valid && trk_ev_ready;
  wire  sw_take = bie_sw_valid && trk_sw_ready;

  // retirements name valid entries, at most two general or write-back ones and the eviction
  // pool's first, and a sweep eviction is offered only from the second cycle of the sweep's hold
  // and stays until it is taken
  logic sw_wait_q;
  logic hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_wait_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      sw_wait_q <= bie_sw_valid && !trk_sw_ready;
      hold_q <= rcfg_sw_hold;
    end
  end

  always_comb begin
    if (retire0) assume (int'(retire0_tid) < EV_LO && valid_q[retire0_tid]);
    if (retire1) assume (int'(retire1_tid) < EV_LO && valid_q[retire1_tid]);
    if (retire0 && retire1) assume (retire0_tid != retire1_tid);
    if (retire_ev) assume (valid_q[EV_LO]);
    if (bie_sw_valid) assume (rcfg_sw_hold && hold_q);
    if (sw_wait_q) assume (bie_sw_valid);
  end

  // a new borrow, seen a cycle later in the held set, that was made while the ingress was refused
  // room, and no room offered to the ingress since
  logic gen_ok_q;
  logic [TRK_SWEEP_N-1:0] held_q;
  logic owed_before_q;
  wire new_borrow = (sw_vec[SW_LO+:TRK_SWEEP_N] & ~held_q) != '0;
  wire ingress_owed = (owed_before_q || new_borrow) && !gen_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_ok_q <= 1'b0;
      held_q <= '0;
      owed_before_q <= 1'b0;
    end else begin
      gen_ok_q <= trk_gen_ok;
      held_q <= sw_vec[SW_LO+:TRK_SWEEP_N];
      owed_before_q <= ingress_owed;
    end
  end

  // the sweep's wait below its borrow limit, and whether an entry of its range that it does not
  // hold was released after SWEEP_WAIT cycles of it while no borrow was owed to the ingress
  logic [COUNT_W-1:0] wait_q;
  logic owed_q;
  wire [TRK_SWEEP_N-1:0] held = sw_vec[SW_LO+:TRK_SWEEP_N];
  wire waits = bie_sw_valid && !trk_sw_ready && (held != '1);

  function automatic logic range_free(input logic valid, input logic [HTAG_W-1:0] tid);
    range_free = valid && int'(tid) >= SW_LO && int'(tid) < GEN_N && !sw_vec[tid[TID_W-1:0]];
  endfunction

  wire released = range_free(
      rel_valid_q[0], rel_tid_q[0+:HTAG_W]
  ) || range_free(
      rel_valid_q[1], rel_tid_q[HTAG_W+:HTAG_W]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      owed_q <= 1'b0;
    end else if (!waits) begin
      wait_q <= '0;
      owed_q <= 1'b0;
    end else begin
      if (wait_q != '1) wait_q <= wait_q + 1'b1;
      owed_q <= owed_q || (released && int'(wait_q) >= SWEEP_WAIT - 1 && !ingress_owed);
    end
  end

  // pool room: the idle entries that the sweep does not hold, less the picks on their way to
  // allocation and the releases not yet counted
  int idle_count;
  int flight_count;
  int rel_count;
  int wb_idle_count;
  int wb_flight_count;
  int wb_rel_count;

  always_comb begin
    idle_count = 0;
    for (int i = 0; i < GEN_N; i++) begin
      if (!valid_q[i] && !sw_vec[i]) idle_count++;
    end
    flight_count = int'(s2_valid_q && !dut.s2_wb_pool_q) + int'(s3_valid_q && !dut.s3_wb_pool_q) +
        int'(dut.s4_valid_q && !dut.s4_wb_pool_q);
    rel_count = int'(dut.rel_gen0) + int'(dut.rel_gen1);
    wb_idle_count = 0;
    for (int i = GEN_N; i < EV_LO; i++) begin
      if (!valid_q[i]) wb_idle_count++;
    end
    wb_flight_count = int'(s2_valid_q && dut.s2_wb_pool_q) + int'(s3_valid_q && dut.s3_wb_pool_q) +
        int'(dut.s4_valid_q && dut.s4_wb_pool_q);
    wb_rel_count = int'(dut.rel_wb0) + int'(dut.rel_wb1);
  end

  // stage and lane state of the allocation unit against the harness, for induction
  logic s4_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid_q <= 1'b0;
    else s4_valid_q <= s3_valid_q;
  end

  wire [GEN_N-1:0] idle_gen = ~valid_q[GEN_N-1:0] & ~sw_vec[GEN_N-1:0];
  wire [GEN_N-1:0] gen_now = (s4_valid_q && !dut.s4_wb_pool_q) ? dut.gen_free_q : '0;
  wire [GEN_N-1:0] idle_left = idle_gen & ~gen_now;

  always_comb begin
    if (check) begin
      assert (dut.s4_valid_q == s4_valid_q);
      if (dut.s2_wb_pool_q) assert (s2_valid_q);
      if (dut.s3_wb_pool_q) assert (s3_valid_q);
      if (dut.s4_wb_pool_q) assert (s4_valid_q);
      if (rel_valid_q[0])
        assert (int'(rel_tid_q[0+:HTAG_W]) < EV_LO && !valid_q[rel_tid_q[TID_W-1:0]]);
      if (rel_valid_q[1])
        assert (int'(rel_tid_q[HTAG_W+:HTAG_W]) < EV_LO && !valid_q[rel_tid_q[HTAG_W+:TID_W]]);
      if (rel_valid_q == 2'b11) assert (rel_tid_q[0+:HTAG_W] != rel_tid_q[HTAG_W+:HTAG_W]);
      assert ($countones(sw_vec) == int'(dut.borrowed_count_q));
      assert ((dut.gen_free_q & (dut.gen_free_q - 1'b1)) == '0);
      assert ((dut.sw_free_q & (dut.sw_free_q - 1'b1)) == '0);
      assert ((dut.sw_alloc_q & (dut.sw_alloc_q - 1'b1)) == '0);
      if (dut.ev_valid) assert ((dut.sw_alloc_q & ~held) == '0);
      if (!dut.ev_valid) assert (dut.sw_alloc_q == '0);
      if (s4_valid_q && !dut.s4_wb_pool_q)
        assert ((dut.gen_free_q & (valid_q[GEN_N-1:0] | sw_vec[GEN_N-1:0])) == '0 &&
          dut.gen_free_q != '0);
      if (s4_valid_q && dut.s4_wb_pool_q)
        assert (dut.wb_free_q != '0 && (dut.wb_free_q & valid_q[GEN_N+:TRK_WB_N]) == '0);
      assert ((dut.wb_free_q & (dut.wb_free_q - 1'b1)) == '0);
      if (s4_valid_q && !dut.s4_wb_pool_q && dut.sw_any_q)
        assert ((dut.gen_free_q[SW_LO+:TRK_SWEEP_N] & dut.sw_free_q) == '0);
      if (dut.sw_any_q && !dut.sw_held_q)
        assert (dut.sw_free_q != '0 && (dut.sw_free_q & (held |
          valid_q[SW_LO+:TRK_SWEEP_N])) == '0);
      if (dut.sw_any_q && dut.sw_held_q)
        assert (dut.sw_free_q != '0 && (dut.sw_free_q & ~held) == '0 &&
          (dut.sw_free_q & valid_q[SW_LO+:TRK_SWEEP_N]) == '0);
    end
  end

  always_comb begin
    if (check) begin
      assert (int'(dut.gen_room_q) + flight_count + rel_count == idle_count);
      assert (int'(dut.wb_room_q) + wb_flight_count + wb_rel_count == wb_idle_count);
      if (req_valid) assert ((req_vec & (valid_q | sw_vec)) == '0 && req_vec != '0);
      assert ((ev_vec & valid_q) == '0 && (ev_vec & req_vec) == '0);
      if (owed_q && bie_sw_valid && !ev_take) assert (trk_sw_ready);
      if (owed_before_q && new_borrow) assert (gen_ok_q);
      assert (dut.ingress_owed_q == ingress_owed);

      // the wait as the allocation unit counts it, and what an owed eviction finds there
      if (!dut.sw_held_q)
        assert (int'(dut.sweep_wait_q) == (int'(wait_q) < SWEEP_WAIT ? int'(wait_q) : SWEEP_WAIT));
      if (owed_q) assert (dut.sw_any_q);
      if (owed_q && !dut.sw_held_q) begin
        assert (dut.gen_room_q > dut.pick_gen_pool);
        assert (idle_left[GEN_N-1:SW_LO] != '0);
      end
    end
  end

  // a borrow after the wait, taken from a single freed entry of the range
  always_comb begin
    if (check) begin
      cover (owed_q && sw_take && held == '0);
    end
  end

  // with RETIRE_MAX above 0 no general or write-back entry stays valid for more than RETIRE_MAX
  // cycles, a wait for a new borrow lasts at most WAIT_LIMIT of the cycles that the eviction pool
  // leaves free, and an ingress that keeps offering a general-pool request is refused for at most
  // REFUSE_LIMIT cycles in a row
  if (RETIRE_MAX > 0) begin : g_bound
    logic [4:0] age_q[EV_LO];
    logic [5:0] free_wait_q;
    logic [5:0] refused_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < EV_LO; i++) age_q[i] <= '0;
        free_wait_q <= '0;
        refused_q <= '0;
      end else begin
        for (int i = 0; i < EV_LO; i++) age_q[i] <= valid_q[i] ? age_q[i] + 1'b1 : '0;
        if (!waits) free_wait_q <= '0;
        else if (!ev_take && free_wait_q != '1) free_wait_q <= free_wait_q + 1'b1;
        if (!(offer && !offer_writeback && !trk_gen_ok)) refused_q <= '0;
        else if (refused_q != '1) refused_q <= refused_q + 1'b1;
      end
    end

    always_comb begin
      for (int i = 0; i < EV_LO; i++) begin
        if (valid_q[i] && int'(age_q[i]) >= RETIRE_MAX - 1) assume (retire_vec[i]);
        if (check) assert (!valid_q[i] || int'(age_q[i]) < RETIRE_MAX);
      end
      if (check) assert (int'(free_wait_q) <= WAIT_LIMIT);
      if (check && REFUSE_LIMIT > 0) assert (int'(refused_q) <= REFUSE_LIMIT);
    end
  end

endmodule
