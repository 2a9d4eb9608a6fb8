module vhn_rcfg_sweep_chk #(
    parameter integer PF_SETS = 8192
) (
    clk,
    rst_n,
    sweep_start,
    sweep_stop,
    sweep_busy,
    rcfg_sw_valid,
    rcfg_sw_set,
    pf_sw_ready,
    pf_sw_valid_p3,
    pf_sw_ways_p3,
    pf_sw_tags_p3,
    rcfg_sv_valid,
    rcfg_sv_lline,
    rcfg_sv_way,
    bie_sv_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SET_W = $clog2(PF_SETS);
  localparam integer TAG_W = LOCAL_LINE_W - SET_W;

  // cycles of one sweep in which it waits on neither the filter nor the back-invalidation engine
  localparam integer OWN_MAX = PF_SETS * (PF_WAYS + 2) + 2;

  input logic clk;
  input logic rst_n;
  input logic sweep_start;
  input logic sweep_stop;
  input logic sweep_busy;
  input logic rcfg_sw_valid;
  input logic [SET_W-1:0] rcfg_sw_set;
  input logic pf_sw_ready;
  input logic pf_sw_valid_p3;
  input logic [PF_WAYS-1:0] pf_sw_ways_p3;
  input logic [PF_WAYS*TAG_W-1:0] pf_sw_tags_p3;
  input logic rcfg_sv_valid;
  input logic [LOCAL_LINE_W-1:0] rcfg_sv_lline;
  input logic [PF_WAY_W-1:0] rcfg_sv_way;
  input logic bie_sv_ready;

  wire issue = rcfg_sw_valid && pf_sw_ready;
  wire taken = rcfg_sv_valid && bie_sv_ready;

  // reads of the running sweep, the read in the filter, and the victims owed from its report
  logic run_q;
  logic stopped_q;
  logic [SET_W:0] reads_q;
  logic [SET_W-1:0] read_set_q;
  logic read_open_q;
  logic [PF_WAYS-1:0] owed_q;
  logic [PF_WAYS*TAG_W-1:0] tags_q;
  int own_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      stopped_q <= 1'b0;
      reads_q <= '0;
      read_set_q <= '0;
      read_open_q <= 1'b0;
      owed_q <= '0;
      own_q <= 0;
    end else begin
      if (sweep_start) begin
        run_q <= 1'b1;
        stopped_q <= 1'b0;
        reads_q <= '0;
        own_q <= 0;
      end else begin
        if (run_q && !sweep_busy) run_q <= 1'b0;
        if (sweep_stop) stopped_q <= 1'b1;
        if (issue) reads_q <= reads_q + 1'b1;
        if (run_q && !read_open_q && !(rcfg_sw_valid && !pf_sw_ready)
            && !(rcfg_sv_valid && !bie_sv_ready)) begin
          own_q <= own_q + 1;
        end
      end

      if (issue) begin
        read_set_q  <= rcfg_sw_set;
        read_open_q <= 1'b1;
      end else if (pf_sw_valid_p3) begin
        read_open_q <= 1'b0;
      end

      if (pf_sw_valid_p3) begin
        owed_q <= pf_sw_ways_p3;
        tags_q <= pf_sw_tags_p3;
      end else if (taken) begin
        owed_q <= owed_q & ~(PF_WAYS'(1) << rcfg_sv_way);
      end
    end
  end

  wire [PF_WAYS-1:0] lowest_owed = owed_q & (~owed_q + 1'b1);

  // every set once and in order, none after a stop, and all of them unless stopped
  a_sweep_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> !sweep_busy)
  else $error("sweep started while one runs");
  a_sweep_busy_started :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> run_q)
  else $error("sweep busy without a start");
  a_sweep_set_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue |-> run_q && !stopped_q && int'(reads_q) < PF_SETS && rcfg_sw_set == reads_q[SET_W-1:0])
  else $error("sweep read of set %0d out of order", rcfg_sw_set);
  a_sweep_all_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_q && !sweep_busy && !sweep_start |-> stopped_q || int'(reads_q) == PF_SETS)
  else $error("sweep ended after %0d of %0d sets", reads_q, PF_SETS);

  // one read in the filter at a time, and each report answers it
  a_sweep_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_sw_valid |-> !read_open_q && owed_q == '0)
  else $error("sweep read offered before the last set was finished");
  a_sweep_report :
  assert property (@(posedge clk) disable iff (!rst_n) pf_sw_valid_p3 |-> read_open_q && owed_q == '0)
  else $error("sweep report without a read, or with victims still owed");

  // each reported way goes to the engine once, lowest first, with its tag and set
  a_sweep_victim_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_sv_valid == (owed_q != '0))
  else $error("sweep victims offered differ from the ways reported");
  a_sweep_victim_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_sv_valid |-> lowest_owed == (PF_WAYS'(1) << rcfg_sv_way) &&
      rcfg_sv_lline == {tags_q[rcfg_sv_way*TAG_W+:TAG_W], read_set_q})
  else $error("sweep victim way %0d or its line is wrong", rcfg_sv_way);

  // the sweep never waits on itself for longer than its own work
  a_sweep_own_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) run_q |-> own_q < OWN_MAX)
  else $error("sweep spent %0d cycles of its own", own_q);

endmodule

bind vhn_rcfg_sweep vhn_rcfg_sweep_chk #(.PF_SETS(PF_SETS)) u_chk (.*);
