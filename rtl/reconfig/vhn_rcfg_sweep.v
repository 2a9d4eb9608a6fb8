module vhn_rcfg_sweep #(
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

  // shared definitions, of which this module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SET_W = $clog2(PF_SETS);
  localparam integer TAG_W = LOCAL_LINE_W - SET_W;

  input wire clk;
  input wire rst_n;

  // control from the flow
  input wire sweep_start;
  input wire sweep_stop;
  output wire sweep_busy;

  // set reads into the probe-filter lookup port
  output wire rcfg_sw_valid;
  output wire [SET_W-1:0] rcfg_sw_set;
  input wire pf_sw_ready;

  // ways of the set read that hold an entry to evict, with every way's tag
  input wire pf_sw_valid_p3;
  input wire [PF_WAYS-1:0] pf_sw_ways_p3;
  input wire [PF_WAYS*TAG_W-1:0] pf_sw_tags_p3;

  // victims to the back-invalidation engine, one per cycle
  output wire rcfg_sv_valid;
  output wire [LOCAL_LINE_W-1:0] rcfg_sv_lline;
  output reg [PF_WAY_W-1:0] rcfg_sv_way;
  input wire bie_sv_ready;

  reg reading_q;
  reg pending_q;
  reg [SET_W-1:0] set_q;
  reg [SET_W-1:0] read_set_q;
  reg [PF_WAYS-1:0] ways_q;
  reg [PF_WAYS*TAG_W-1:0] tags_q;

  // one set at a time: the next read waits until the last set's victims have left
  wire buffer_empty = ways_q == {PF_WAYS{1'b0}};
  wire issue = rcfg_sw_valid && pf_sw_ready;
  wire last_set = set_q == {SET_W{1'b1}};

  // A set read that finds an uncorrectable error stops the sweep in the next cycle, the first one
  // in which the next read could leave, so the stop also holds that read back.
  assign rcfg_sw_valid = reading_q && !sweep_stop && !pending_q && buffer_empty;
  assign rcfg_sw_set   = set_q;

  // lowest way still to evict
  wire [PF_WAYS-1:0] way_pick = ways_q & (~ways_q + 1'b1);
  reg [TAG_W-1:0] tag_pick;
  integer w;

  always @(*) begin
    rcfg_sv_way = {PF_WAY_W{1'b0}};
    tag_pick = {TAG_W{1'b0}};
    for (w = 0; w < PF_WAYS; w = w + 1) begin
      if (way_pick[w]) begin
        rcfg_sv_way = rcfg_sv_way | w[PF_WAY_W-1:0];
        tag_pick = tag_pick | tags_q[w*TAG_W+:TAG_W];
      end
    end
  end

  assign rcfg_sv_valid = !buffer_empty;
  assign rcfg_sv_lline = {tag_pick, read_set_q};

  wire victim_taken = rcfg_sv_valid && bie_sv_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      pending_q <= 1'b0;
      set_q <= {SET_W{1'b0}};
      read_set_q <= {SET_W{1'b0}};
      ways_q <= {PF_WAYS{1'b0}};
    end else begin
      if (sweep_start) begin
        reading_q <= 1'b1;
        set_q <= {SET_W{1'b0}};
      end else if (sweep_stop) begin
        reading_q <= 1'b0;
      end else if (issue) begin
        set_q <= set_q + 1'b1;
        reading_q <= !last_set;
      end

      if (issue) begin
        pending_q  <= 1'b1;
        read_set_q <= set_q;
      end else if (pf_sw_valid_p3) begin
        pending_q <= 1'b0;
      end

      if (pf_sw_valid_p3) begin
        ways_q <= pf_sw_ways_p3;
      end else if (victim_taken) begin
        ways_q <= ways_q & ~way_pick;
      end
    end
  end

  always @(posedge clk) begin
    if (pf_sw_valid_p3) begin
      tags_q <= pf_sw_tags_p3;
    end
  end

  assign sweep_busy = reading_q || pending_q || !buffer_empty;

endmodule
