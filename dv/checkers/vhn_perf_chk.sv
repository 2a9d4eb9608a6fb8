module vhn_perf_chk (
    clk,
    rst_n,
    reg_perf_freeze,
    reg_perf_clear,
    reg_perf_read,
    reg_perf_index,
    reg_perf_hi,
    perf_rdata,
    rcfg_home_ready,
    ing_req_valid_s1,
    ing_req_opc_s1,
    ing_req_stall,
    trk_gen_ok,
    trk_prb_valid,
    prb_trk_ready,
    trk_prb_bcast,
    trk_prb_targets,
    pf_rsp_valid_p3,
    pf_rsp_result_p3,
    bie_ev_valid,
    trk_ev_ready,
    bie_sw_valid,
    trk_sw_ready,
    dbuf_mem_wdropped,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_awvalid,
    m_axi_awready,
    mem_perf_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic reg_perf_freeze;
  input logic reg_perf_clear;
  input logic reg_perf_read;
  input logic [PERF_INDEX_W-1:0] reg_perf_index;
  input logic reg_perf_hi;
  input logic [31:0] perf_rdata;
  input logic rcfg_home_ready;
  input logic ing_req_valid_s1;
  input logic [REQ_OPC_W-1:0] ing_req_opc_s1;
  input logic ing_req_stall;
  input logic trk_gen_ok;
  input logic trk_prb_valid;
  input logic prb_trk_ready;
  input logic trk_prb_bcast;
  input logic [NUM_SOCKETS-1:0] trk_prb_targets;
  input logic pf_rsp_valid_p3;
  input logic [1:0] pf_rsp_result_p3;
  input logic bie_ev_valid;
  input logic trk_ev_ready;
  input logic bie_sw_valid;
  input logic trk_sw_ready;
  input logic dbuf_mem_wdropped;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [MEM_EVENT_W-1:0] mem_perf_event;

  // events of this cycle, by counter, as the register description defines them
  longint events[PERF_NUM];

  always_comb begin
    logic accepted;
    logic probed;
    foreach (events[n]) events[n] = 0;
    accepted = ing_req_valid_s1;
    probed   = trk_prb_valid && prb_trk_ready;
    case (ing_req_opc_s1)
      REQ_RD_SHARED: events[PERF_RD_SHARED] = accepted;
      REQ_RD_EXCL: events[PERF_RD_EXCL] = accepted;
      REQ_UPGRADE: events[PERF_UPGRADE] = accepted;
      REQ_WRITEBACK: events[PERF_WRITEBACK] = accepted;
      REQ_EVICT_CLEAN: events[PERF_EVICT_CLEAN] = accepted;
      REQ_NC_READ: events[PERF_NC_READ] = accepted;
      REQ_NC_WRITE: events[PERF_NC_WRITE] = accepted;
      REQ_ATOMIC: events[PERF_ATOMIC] = accepted;
      REQ_FLUSH, REQ_FENCE: events[PERF_FLUSH_FENCE] = accepted;
      default: ;
    endcase
    if (probed && trk_prb_bcast) events[PERF_PRB_BCAST] = $countones(trk_prb_targets);
    if (probed && !trk_prb_bcast) events[PERF_PRB_DIRECTED] = $countones(trk_prb_targets);
    if (pf_rsp_valid_p3) begin
      if (pf_rsp_result_p3 == PFR_HIT) events[PERF_PF_HIT] = 1;
      if (pf_rsp_result_p3 == PFR_MISS || pf_rsp_result_p3 == PFR_EVICT) events[PERF_PF_MISS] = 1;
    end
    events[PERF_PF_EVICT] = (bie_ev_valid && trk_ev_ready) || (bie_sw_valid && trk_sw_ready);
    events[PERF_SPEC_DROP] = dbuf_mem_wdropped;
    events[PERF_AXI_READ] = m_axi_arvalid && m_axi_arready;
    events[PERF_AXI_WRITE] = m_axi_awvalid && m_axi_awready;
    events[PERF_WB_MERGE] = mem_perf_event[MEM_EVENT_MERGE];
    events[PERF_WB_FWD] = mem_perf_event[MEM_EVENT_FWD];
    events[PERF_TRK_FULL] = rcfg_home_ready && !trk_gen_ok;
    events[PERF_REQ_STALL] = ing_req_stall;
  end

  // model counters: an event of cycle t lands at the end of cycle t + 1 unless that cycle
  // freezes or clears
  longint events_d[PERF_NUM];
  longint model[PERF_NUM];
  logic snap_valid;
  int snap_index;
  longint snap_hi;
  localparam longint WRAP = 64'd1 << PERF_W;

  // a plain always block, so that a test may preset a model counter beside the design's
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (model[n]) begin
        model[n] <= 0;
        events_d[n] <= 0;
      end
      snap_valid <= 1'b0;
      snap_index <= 0;
      snap_hi <= 0;
    end else begin
      foreach (model[n]) begin
        events_d[n] <= events[n];
        if (reg_perf_clear) model[n] <= 0;
        else if (!reg_perf_freeze) model[n] <= (model[n] + events_d[n]) % WRAP;
      end
      if (reg_perf_clear) begin
        snap_valid <= 1'b0;
      end else if (reg_perf_read && !reg_perf_hi && int'(reg_perf_index) < PERF_NUM) begin
        snap_valid <= 1'b1;
        snap_index <= int'(reg_perf_index);
        snap_hi <= model[reg_perf_index] >> 32;
      end
    end
  end

  // the read port presents the selected half of the model counter
  logic [31:0] expect_rdata;

  always_comb begin
    longint value;
    expect_rdata = '0;
    if (int'(reg_perf_index) < PERF_NUM) begin
      value = model[reg_perf_index];
      if (!reg_perf_hi) expect_rdata = value[31:0];
      else if (snap_valid && snap_index == int'(reg_perf_index)) expect_rdata = snap_hi[31:0];
      else expect_rdata = {16'd0, value[47:32]};
    end
  end

  // verilator lint_off SYNCASYNCNET
  a_perf_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(reg_perf_index) < PERF_NUM |-> perf_rdata == expect_rdata);

  for (genvar n = 0; n < PERF_NUM; n++) begin : g_count
    wire [PERF_W-1:0] count = vhn_perf.count_q[n];

    a_perf_count :
    assert property (@(posedge clk) disable iff (!rst_n) longint'(count) == model[n]);
  end

  wire probe_many = trk_prb_valid && prb_trk_ready && ($countones(trk_prb_targets) > 1);

  c_perf_probe_many :
  cover property (@(posedge clk) disable iff (!rst_n) probe_many);
  c_perf_frozen_event :
  cover property (@(posedge clk) disable iff (!rst_n) reg_perf_freeze && ing_req_valid_s1);
  // verilator lint_on SYNCASYNCNET

endmodule

bind vhn_perf vhn_perf_chk u_chk (.*);
