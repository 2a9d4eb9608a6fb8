module vhn_sweep_formal #(
    parameter integer PF_SETS   = 4,
    parameter integer ENV_BOUND = 0
) (
    clk,
    rst_n,
    sweep_start,
    sweep_stop,
    pf_sw_ready,
    pf_sw_valid_p3,
    pf_sw_ways_p3,
    pf_sw_tags_p3,
    bie_sv_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SET_W = $clog2(PF_SETS);
  localparam integer TAG_W = LOCAL_LINE_W - SET_W;

  // filter answer: a sweep read waits at most one cycle for the lookup port and reports 3 to 6
  // cycles after it was accepted, and the back-invalidation engine takes a victim within 2 cycles
  localparam integer READY_MAX = 2;
  localparam integer REPORT_MIN = 3;
  localparam integer REPORT_MAX = 6;
  localparam integer VICTIM_MAX = 2;
  localparam integer SWEEP_MAX = PF_SETS * (READY_MAX + REPORT_MAX + PF_WAYS * VICTIM_MAX) + 2;

  localparam integer COUNT_W = 10;

  input logic clk;
  input logic rst_n;
  input logic sweep_start;
  input logic sweep_stop;
  input logic pf_sw_ready;
  input logic pf_sw_valid_p3;
  input logic [PF_WAYS-1:0] pf_sw_ways_p3;
  input logic [PF_WAYS*TAG_W-1:0] pf_sw_tags_p3;
  input logic bie_sv_ready;

  logic sweep_busy;
  logic rcfg_sw_valid;
  logic [SET_W-1:0] rcfg_sw_set;
  logic rcfg_sv_valid;
  logic [LOCAL_LINE_W-1:0] rcfg_sv_lline;
  logic [PF_WAY_W-1:0] rcfg_sv_way;

  vhn_rcfg_sweep #(
      .PF_SETS(PF_SETS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_start   (sweep_start),
      .sweep_stop    (sweep_stop),
      .sweep_busy    (sweep_busy),
      .rcfg_sw_valid (rcfg_sw_valid),
      .rcfg_sw_set   (rcfg_sw_set),
      .pf_sw_ready   (pf_sw_ready),
      .pf_sw_valid_p3(pf_sw_valid_p3),
      .pf_sw_ways_p3 (pf_sw_ways_p3),
      .pf_sw_tags_p3 (pf_sw_tags_p3),
      .rcfg_sv_valid (rcfg_sv_valid),
      .rcfg_sv_lline (rcfg_sv_lline),
      .rcfg_sv_way   (rcfg_sv_way),
      .bie_sv_ready  (bie_sv_ready)
  );

  `include "vhn_formal_reset.svh"

  wire check_safe = check && ENV_BOUND == 0;
  wire issue = rcfg_sw_valid && pf_sw_ready;
  wire taken = rcfg_sv_valid && bie_sv_ready;

  // read in the filter pipeline, and its age
  logic read_open_q;
  logic [3:0] read_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= 1'b0;
      read_age_q  <= '0;
    end else if (issue) begin
      read_open_q <= 1'b1;
      read_age_q  <= 4'd1;
    end else if (pf_sw_valid_p3) begin
      read_open_q <= 1'b0;
    end else if (read_open_q) begin
      read_age_q <= read_age_q + 1'b1;
    end
  end

  // the controller starts a sweep only while none runs, and each accepted read gets one report
  always_comb begin
    if (sweep_start) assume (!sweep_busy && !sweep_stop);
    if (pf_sw_valid_p3) assume (read_open_q && int'(read_age_q) >= REPORT_MIN);
    if (read_open_q && int'(read_age_q) >= REPORT_MAX) assume (pf_sw_valid_p3);
  end

  // reads of this sweep, the report being handed out, and the victims still owed from it
  logic run_q;
  logic stopped_q;
  logic [SET_W:0] reads_q;
  logic [SET_W-1:0] read_set_q;
  logic [PF_WAYS-1:0] owed_q;
  logic [PF_WAYS*TAG_W-1:0] tags_q;
  logic [COUNT_W-1:0] elapsed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      stopped_q <= 1'b0;
      reads_q <= '0;
      read_set_q <= '0;
      owed_q <= '0;
      elapsed_q <= '0;
    end else begin
      if (sweep_start) begin
        run_q <= 1'b1;
        stopped_q <= 1'b0;
        reads_q <= '0;
        elapsed_q <= '0;
      end else begin
        if (run_q && !sweep_busy) run_q <= 1'b0;
        if (sweep_stop) stopped_q <= 1'b1;
        if (issue) reads_q <= reads_q + 1'b1;
        if (run_q && elapsed_q != '1) elapsed_q <= elapsed_q + 1'b1;
      end

      if (issue) read_set_q <= rcfg_sw_set;

      if (pf_sw_valid_p3) begin
        owed_q <= pf_sw_ways_p3;
      end else if (taken) begin
        owed_q <= owed_q & ~(PF_WAYS'(1) << rcfg_sv_way);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pf_sw_valid_p3) tags_q <= pf_sw_tags_p3;
  end

  wire [PF_WAYS-1:0] lowest_owed = owed_q & (~owed_q + 1'b1);

  // each set once, in order, and none after a stop; a sweep that was not stopped read them all
  always_comb begin
    if (check_safe) begin
      if (issue) begin
        assert (run_q && !stopped_q && !sweep_start);
        assert (int'(reads_q) < PF_SETS && rcfg_sw_set == reads_q[SET_W-1:0]);
      end
      if (run_q && !sweep_busy && !sweep_start) assert (stopped_q || int'(reads_q) == PF_SETS);
    end
  end

  // every reported way goes to the engine exactly once, lowest first, with its tag and set
  always_comb begin
    if (check_safe) begin
      assert (rcfg_sv_valid == (owed_q != '0));
      if (pf_sw_valid_p3) assert (owed_q == '0);
      if (rcfg_sv_valid) begin
        assert (lowest_owed == (PF_WAYS'(1) << rcfg_sv_way));
        assert (rcfg_sv_lline == {tags_q[rcfg_sv_way*TAG_W+:TAG_W], read_set_q});
      end
      if (rcfg_sw_valid) assert (!read_open_q && owed_q == '0);
    end
  end

  // the engine's own copy of the report, the read in flight and the set counter, for induction
  always_comb begin
    if (check_safe) begin
      assert (dut.ways_q == owed_q && dut.read_set_q == read_set_q);
      if (owed_q != '0) assert (dut.tags_q == tags_q);
      assert (dut.pending_q == read_open_q);
      if (read_open_q) assert (int'(read_age_q) <= REPORT_MAX && owed_q == '0);
      if (run_q && !stopped_q) assert (dut.set_q == reads_q[SET_W-1:0]);
      if (dut.reading_q) assert (run_q && !stopped_q && int'(reads_q) < PF_SETS);
      if (!run_q) assert (!dut.reading_q);
      if (run_q && !stopped_q && !dut.reading_q) assert (int'(reads_q) == PF_SETS);
    end
  end

  // a sweep after reset, one with all ways of a set to evict, and a stopped one are reached
  always_comb begin
    if (check) begin
      cover (run_q && !sweep_busy && !stopped_q);
      cover (taken && owed_q == '1);
      cover (run_q && !sweep_busy && stopped_q && reads_q != '0);
    end
  end

  // with a bounded filter and engine every sweep ends within SWEEP_MAX cycles of its start
  if (ENV_BOUND > 0) begin : g_bounded
    logic [1:0] ready_wait_q;
    logic [1:0] victim_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_wait_q  <= '0;
        victim_wait_q <= '0;
      end else begin
        ready_wait_q  <= (rcfg_sw_valid && !pf_sw_ready) ? ready_wait_q + 1'b1 : '0;
        victim_wait_q <= (rcfg_sv_valid && !bie_sv_ready) ? victim_wait_q + 1'b1 : '0;
      end
    end

    always_comb begin
      if (rcfg_sw_valid && int'(ready_wait_q) + 1 >= READY_MAX) assume (pf_sw_ready);
      if (rcfg_sv_valid && int'(victim_wait_q) + 1 >= VICTIM_MAX) assume (bie_sv_ready);
      if (check && run_q) assert (int'(elapsed_q) < SWEEP_MAX);
    end
  end

endmodule
