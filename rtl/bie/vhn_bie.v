module vhn_bie #(
    parameter integer TRK_N = 128,
    parameter integer TRK_EV_N = 20
) (
    clk,
    rst_n,
    pf_ev_valid_p3,
    pf_ev_lline_p3,
    pf_ev_way_p3,
    pf_ev_waiter_p3,
    bie_ev_ok,
    bie_rev_valid,
    bie_rev_lline,
    amap_rev_valid,
    amap_rev_ok,
    amap_rev_sline,
    bie_ev_valid,
    bie_ev_lline,
    bie_ev_sline,
    bie_ev_way,
    bie_ev_noprobe,
    trk_ev_ready,
    trk_ev_ok,
    trk_ev_tid,
    trk_ev_retire_valid,
    trk_ev_retire_tid,
    bie_release_valid,
    bie_release_tid,
    bie_err_valid,
    bie_err_code,
    bie_err_addr,
    rcfg_sv_valid,
    rcfg_sv_lline,
    rcfg_sv_way,
    bie_sv_ready,
    bie_sw_valid,
    bie_sw_lline,
    bie_sw_sline,
    bie_sw_way,
    bie_sw_noprobe,
    trk_sw_ready,
    bie_sw_busy,
    trk_pf_upd_valid,
    pf_trk_upd_ready,
    trk_pf_upd_lline,
    trk_pf_upd_way,
    trk_pf_upd_state,
    bie_ev_free
);

  // shared definitions, of which this module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // victim from the probe filter
  input wire pf_ev_valid_p3;
  input wire [LOCAL_LINE_W-1:0] pf_ev_lline_p3;
  input wire [PF_WAY_W-1:0] pf_ev_way_p3;
  input wire [HTAG_W-1:0] pf_ev_waiter_p3;
  output wire bie_ev_ok;

  // reverse decode of the victim line
  output wire bie_rev_valid;
  output wire [LOCAL_LINE_W-1:0] bie_rev_lline;
  input wire amap_rev_valid;
  input wire amap_rev_ok;
  input wire [LINE_ADDR_W-1:0] amap_rev_sline;

  // eviction entry allocation in the tracker
  output wire bie_ev_valid;
  output wire [LOCAL_LINE_W-1:0] bie_ev_lline;
  output wire [LINE_ADDR_W-1:0] bie_ev_sline;
  output wire [PF_WAY_W-1:0] bie_ev_way;
  output wire bie_ev_noprobe;
  input wire trk_ev_ready;
  input wire trk_ev_ok;
  input wire [HTAG_W-1:0] trk_ev_tid;

  // release of the waiting allocation when its eviction retires
  input wire trk_ev_retire_valid;
  input wire [HTAG_W-1:0] trk_ev_retire_tid;
  output wire bie_release_valid;
  output wire [HTAG_W-1:0] bie_release_tid;

  output wire bie_err_valid;
  output wire [3:0] bie_err_code;
  output wire [LINE_ADDR_W-1:0] bie_err_addr;

  // sweep victims, which borrow general entries and have no waiter
  input wire rcfg_sv_valid;
  input wire [LOCAL_LINE_W-1:0] rcfg_sv_lline;
  input wire [PF_WAY_W-1:0] rcfg_sv_way;
  output wire bie_sv_ready;
  output wire bie_sw_valid;
  output wire [LOCAL_LINE_W-1:0] bie_sw_lline;
  output wire [LINE_ADDR_W-1:0] bie_sw_sline;
  output wire [PF_WAY_W-1:0] bie_sw_way;
  output wire bie_sw_noprobe;
  input wire trk_sw_ready;
  output wire bie_sw_busy;

  // probe-filter updates, which can write a queued victim's way invalid
  input wire trk_pf_upd_valid;
  input wire pf_trk_upd_ready;
  input wire [LOCAL_LINE_W-1:0] trk_pf_upd_lline;
  input wire [PF_WAY_W-1:0] trk_pf_upd_way;
  input wire [1:0] trk_pf_upd_state;

  // eviction room not yet claimed, for the probe filter's room order
  output wire [$clog2(TRK_N+1)-1:0] bie_ev_free;

  localparam integer TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;
  localparam integer EV_DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam integer COUNT_W = 3;
  localparam integer CLAIMED_W = $clog2(TRK_N + 1) + 1;

  // eviction queue: victims wait here for the reverse decode and for an eviction entry
  reg [LOCAL_LINE_W-1:0] slot_lline_q[0:EV_DEPTH-1];
  reg [LINE_ADDR_W-1:0] slot_sline_q[0:EV_DEPTH-1];
  reg [PF_WAY_W-1:0] slot_way_q[0:EV_DEPTH-1];
  reg [HTAG_W-1:0] slot_waiter_q[0:EV_DEPTH-1];
  reg [EV_DEPTH-1:0] slot_decoded_q;
  reg [EV_DEPTH-1:0] slot_noprobe_q;
  reg [PTR_W-1:0] tail_q;
  reg [PTR_W-1:0] decode_q;
  reg [PTR_W-1:0] head_q;
  reg [COUNT_W-1:0] count_q;
  reg [COUNT_W-1:0] undecoded_q;
  reg rev_busy_q;
  reg [PTR_W-1:0] rev_slot_q;
  reg ev_ok_q;
  reg [CLAIMED_W-1:0] claimed_q;

  // sweep queue, declared here because it shares the reverse decode
  reg [LOCAL_LINE_W-1:0] sw_lline_q[0:EV_DEPTH-1];
  reg [LINE_ADDR_W-1:0] sw_sline_q[0:EV_DEPTH-1];
  reg [PF_WAY_W-1:0] sw_way_q[0:EV_DEPTH-1];
  reg [EV_DEPTH-1:0] sw_decoded_q;
  reg [EV_DEPTH-1:0] sw_noprobe_q;
  reg [PTR_W-1:0] sw_tail_q;
  reg [PTR_W-1:0] sw_decode_q;
  reg [PTR_W-1:0] sw_head_q;
  reg [COUNT_W-1:0] sw_count_q;
  reg [COUNT_W-1:0] sw_undecoded_q;
  reg rev_sweep_q;

  // A victim whose way is written invalid while it waits here is dropped and its waiter released,
  // because its eviction would chain behind the transaction that wrote it, which can wait for the
  // waiter. An update in the cycle of the hand-over is caught by the tracker once it is chained.
  reg [EV_DEPTH-1:0] slot_busy_q;
  reg [EV_DEPTH-1:0] slot_gone_q;
  reg inval_valid_q;
  reg [LOCAL_LINE_W-1:0] inval_lline_q;
  reg [PF_WAY_W-1:0] inval_way_q;
  wire [EV_DEPTH-1:0] gone_now;
  wire head_gone = slot_gone_q[head_q] || gone_now[head_q];
  wire drop = slot_decoded_q[head_q] && head_gone && !trk_ev_retire_valid;

  wire push = pf_ev_valid_p3;
  wire take = bie_ev_valid && trk_ev_ready;
  wire pop = take || drop;
  wire rev_issue = (undecoded_q != {COUNT_W{1'b0}});
  wire rev_done = rev_busy_q && amap_rev_valid && !rev_sweep_q;

  // sweep victims are decoded only when no normal victim waits
  wire sw_push = rcfg_sv_valid && bie_sv_ready;
  wire sw_pop = bie_sw_valid && trk_sw_ready;
  wire sw_rev_issue = !rev_issue && (sw_undecoded_q != {COUNT_W{1'b0}});
  wire sw_rev_done = rev_busy_q && amap_rev_valid && rev_sweep_q;
  wire [COUNT_W-1:0] count_next = count_q + {{(COUNT_W - 1) {1'b0}}, push} -
                                  {{(COUNT_W - 1) {1'b0}}, pop};
  reg release_valid_q;

  // victims queued or holding an eviction entry, freed a cycle after retirement to keep the table
  // read off this path
  wire [CLAIMED_W-1:0] claimed_next = claimed_q + {{(CLAIMED_W - 1) {1'b0}}, push} -
                                   {{(CLAIMED_W - 1) {1'b0}}, release_valid_q};
  wire [COUNT_W-1:0] count_push = count_q + {{(COUNT_W - 1) {1'b0}}, push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= {PTR_W{1'b0}};
      decode_q <= {PTR_W{1'b0}};
      head_q <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      undecoded_q <= {COUNT_W{1'b0}};
      slot_decoded_q <= {EV_DEPTH{1'b0}};
      rev_busy_q <= 1'b0;
      ev_ok_q <= 1'b0;
      claimed_q <= {CLAIMED_W{1'b0}};
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (rev_issue) begin
        decode_q <= decode_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
        slot_decoded_q[head_q] <= 1'b0;
      end
      if (rev_done) begin
        slot_decoded_q[rev_slot_q] <= 1'b1;
      end
      count_q <= count_next;
      undecoded_q <= undecoded_q + {{(COUNT_W - 1) {1'b0}}, push} -
                     {{(COUNT_W - 1) {1'b0}}, rev_issue};
      rev_busy_q <= rev_issue || sw_rev_issue;
      claimed_q <= claimed_next;
      // every queued victim already has an eviction entry to go to, so the queue never waits
      ev_ok_q <= trk_ev_ok && (count_push < EV_DEPTH[COUNT_W-1:0]) &&
          (claimed_next < TRK_EV_N[CLAIMED_W-1:0]);
    end
  end

  // a failed reverse decode leaves the local line in the system line field, and the eviction
  // then writes its way invalid without probes
  always @(posedge clk) begin
    if (push) begin
      slot_lline_q[tail_q]  <= pf_ev_lline_p3;
      slot_way_q[tail_q]    <= pf_ev_way_p3;
      slot_waiter_q[tail_q] <= pf_ev_waiter_p3;
    end
    if (rev_issue) begin
      rev_slot_q <= decode_q;
    end else if (sw_rev_issue) begin
      rev_slot_q <= sw_decode_q;
    end
    if (rev_done) begin
      slot_sline_q[rev_slot_q] <= amap_rev_ok ? amap_rev_sline :
          {{(LINE_ADDR_W - LOCAL_LINE_W) {1'b0}}, slot_lline_q[rev_slot_q]};
      slot_noprobe_q[rev_slot_q] <= !amap_rev_ok;
    end
  end

  assign bie_ev_ok = ev_ok_q;

  localparam integer FREE_W = $clog2(TRK_N + 1);
  assign bie_ev_free = TRK_EV_N[FREE_W-1:0] - claimed_q[FREE_W-1:0];

  genvar e;
  generate
    for (e = 0; e < EV_DEPTH; e = e + 1) begin : g_gone
      assign gone_now[e] = slot_busy_q[e] && inval_valid_q && (slot_lline_q[e] == inval_lline_q) &&
          (slot_way_q[e] == inval_way_q);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_valid_q <= 1'b0;
      slot_busy_q   <= {EV_DEPTH{1'b0}};
      slot_gone_q   <= {EV_DEPTH{1'b0}};
    end else begin
      inval_valid_q <= trk_pf_upd_valid && pf_trk_upd_ready && (trk_pf_upd_state == PFS_I);
      slot_gone_q <= (slot_gone_q | gone_now) &
          ~(pop ? ({{(EV_DEPTH - 1) {1'b0}}, 1'b1} << head_q) : {EV_DEPTH{1'b0}});
      slot_busy_q <= (slot_busy_q &
          ~(pop ? ({{(EV_DEPTH - 1) {1'b0}}, 1'b1} << head_q) : {EV_DEPTH{1'b0}})) |
          (push ? ({{(EV_DEPTH - 1) {1'b0}}, 1'b1} << tail_q) : {EV_DEPTH{1'b0}});
    end
  end

  always @(posedge clk) begin
    inval_lline_q <= trk_pf_upd_lline;
    inval_way_q   <= trk_pf_upd_way;
  end

  // reverse decode, answered one cycle later
  assign bie_rev_valid = rev_issue || sw_rev_issue;
  assign bie_rev_lline = rev_issue ? slot_lline_q[decode_q] : sw_lline_q[sw_decode_q];

  // sweep queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_tail_q <= {PTR_W{1'b0}};
      sw_decode_q <= {PTR_W{1'b0}};
      sw_head_q <= {PTR_W{1'b0}};
      sw_count_q <= {COUNT_W{1'b0}};
      sw_undecoded_q <= {COUNT_W{1'b0}};
      sw_decoded_q <= {EV_DEPTH{1'b0}};
      rev_sweep_q <= 1'b0;
    end else begin
      if (sw_push) begin
        sw_tail_q <= sw_tail_q + 1'b1;
      end
      if (sw_rev_issue) begin
        sw_decode_q <= sw_decode_q + 1'b1;
      end
      if (sw_pop) begin
        sw_head_q <= sw_head_q + 1'b1;
        sw_decoded_q[sw_head_q] <= 1'b0;
      end
      if (sw_rev_done) begin
        sw_decoded_q[rev_slot_q] <= 1'b1;
      end
      sw_count_q <= sw_count_q + {{(COUNT_W - 1) {1'b0}}, sw_push} -
          {{(COUNT_W - 1) {1'b0}}, sw_pop};
      sw_undecoded_q <= sw_undecoded_q + {{(COUNT_W - 1) {1'b0}}, sw_push} -
          {{(COUNT_W - 1) {1'b0}}, sw_rev_issue};
      rev_sweep_q <= sw_rev_issue;
    end
  end

  always @(posedge clk) begin
    if (sw_push) begin
      sw_lline_q[sw_tail_q] <= rcfg_sv_lline;
      sw_way_q[sw_tail_q]   <= rcfg_sv_way;
    end
    if (sw_rev_done) begin
      sw_sline_q[rev_slot_q] <= amap_rev_ok ? amap_rev_sline :
          {{(LINE_ADDR_W - LOCAL_LINE_W) {1'b0}}, sw_lline_q[rev_slot_q]};
      sw_noprobe_q[rev_slot_q] <= !amap_rev_ok;
    end
  end

  assign bie_sv_ready = sw_count_q < EV_DEPTH[COUNT_W-1:0];
  assign bie_sw_valid = sw_decoded_q[sw_head_q];
  assign bie_sw_lline = sw_lline_q[sw_head_q];
  assign bie_sw_sline = sw_sline_q[sw_head_q];
  assign bie_sw_way = sw_way_q[sw_head_q];
  assign bie_sw_noprobe = sw_noprobe_q[sw_head_q];
  assign bie_sw_busy = sw_count_q != {COUNT_W{1'b0}};

  // eviction entry request
  assign bie_ev_valid = slot_decoded_q[head_q] && !head_gone;
  assign bie_ev_lline = slot_lline_q[head_q];
  assign bie_ev_sline = slot_sline_q[head_q];
  assign bie_ev_way = slot_way_q[head_q];
  assign bie_ev_noprobe = slot_noprobe_q[head_q];

  // waiter of each eviction entry
  reg [TRK_N-1:0] waiter_valid_q;
  reg [HTAG_W-1:0] waiter_q[0:TRK_N-1];
  reg [HTAG_W-1:0] release_tid_q;

  wire [TID_W-1:0] alloc_row = trk_ev_tid[TID_W-1:0];
  wire [TID_W-1:0] retire_row = trk_ev_retire_tid[TID_W-1:0];

  // tids are HTAG_W bits at every size, and only the low bits index the table
  wire [HTAG_W-1:0] unused_tids = trk_ev_tid ^ trk_ev_retire_tid;

  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiter_valid_q  <= {TRK_N{1'b0}};
      release_valid_q <= 1'b0;
    end else begin
      for (r = 0; r < TRK_N; r = r + 1) begin
        if (take && (alloc_row == r[TID_W-1:0])) begin
          waiter_valid_q[r] <= 1'b1;
        end else if (trk_ev_retire_valid && (retire_row == r[TID_W-1:0])) begin
          waiter_valid_q[r] <= 1'b0;
        end
      end
      release_valid_q <= (trk_ev_retire_valid && waiter_valid_q[retire_row]) || drop;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      waiter_q[alloc_row] <= slot_waiter_q[head_q];
    end
    if (trk_ev_retire_valid) begin
      release_tid_q <= waiter_q[retire_row];
    end else if (drop) begin
      release_tid_q <= slot_waiter_q[head_q];
    end
  end

  assign bie_release_valid = release_valid_q;
  assign bie_release_tid   = release_tid_q;

  // failed reverse decode
  reg err_valid_q;
  reg [LOCAL_LINE_W-1:0] err_lline_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= (rev_done || sw_rev_done) && !amap_rev_ok;
    end
  end

  always @(posedge clk) begin
    if (rev_done) begin
      err_lline_q <= slot_lline_q[rev_slot_q];
    end else if (sw_rev_done) begin
      err_lline_q <= sw_lline_q[rev_slot_q];
    end
  end

  assign bie_err_valid = err_valid_q;
  assign bie_err_code  = ERR_DECODE;
  assign bie_err_addr  = {{(LINE_ADDR_W - LOCAL_LINE_W) {1'b0}}, err_lline_q};

endmodule
