module vhn_perf (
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

  // the shared include files define more names than the counters use
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // control and read port from the register file
  input wire reg_perf_freeze;
  input wire reg_perf_clear;
  input wire reg_perf_read;
  input wire [PERF_INDEX_W-1:0] reg_perf_index;
  input wire reg_perf_hi;
  output wire [31:0] perf_rdata;

  // event taps
  input wire rcfg_home_ready;
  input wire ing_req_valid_s1;
  input wire [REQ_OPC_W-1:0] ing_req_opc_s1;
  input wire ing_req_stall;
  input wire trk_gen_ok;
  input wire trk_prb_valid;
  input wire prb_trk_ready;
  input wire trk_prb_bcast;
  input wire [NUM_SOCKETS-1:0] trk_prb_targets;
  input wire pf_rsp_valid_p3;
  input wire [1:0] pf_rsp_result_p3;
  input wire bie_ev_valid;
  input wire trk_ev_ready;
  input wire bie_sw_valid;
  input wire trk_sw_ready;
  input wire dbuf_mem_wdropped;
  input wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire m_axi_awvalid;
  input wire m_axi_awready;
  input wire [MEM_EVENT_W-1:0] mem_perf_event;

  localparam integer INC_W = $clog2(NUM_SOCKETS + 1);
  localparam integer HI_W = PERF_W - 32;

  // the probe targets are counted ahead of their tap register, so that the 48-bit add has the
  // next cycle to itself
  reg [INC_W-1:0] prb_count;
  integer s;

  always @(*) begin
    prb_count = {INC_W{1'b0}};
    for (s = 0; s < NUM_SOCKETS; s = s + 1) begin
      prb_count = prb_count + {{(INC_W - 1) {1'b0}}, trk_prb_targets[s]};
    end
  end

  // event taps, registered as they arrive
  reg req_valid_q;
  reg [REQ_OPC_W-1:0] req_opc_q;
  reg req_stall_q;
  reg trk_full_q;
  reg prb_valid_q;
  reg prb_bcast_q;
  reg [INC_W-1:0] prb_count_q;
  reg pf_valid_q;
  reg [1:0] pf_result_q;
  reg evict_q;
  reg drop_q;
  reg axi_read_q;
  reg axi_write_q;
  reg [MEM_EVENT_W-1:0] mem_event_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_opc_q <= {REQ_OPC_W{1'b0}};
      req_stall_q <= 1'b0;
      trk_full_q <= 1'b0;
      prb_valid_q <= 1'b0;
      prb_bcast_q <= 1'b0;
      prb_count_q <= {INC_W{1'b0}};
      pf_valid_q <= 1'b0;
      pf_result_q <= 2'd0;
      evict_q <= 1'b0;
      drop_q <= 1'b0;
      axi_read_q <= 1'b0;
      axi_write_q <= 1'b0;
      mem_event_q <= {MEM_EVENT_W{1'b0}};
    end else begin
      req_valid_q <= ing_req_valid_s1;
      req_opc_q <= ing_req_opc_s1;
      req_stall_q <= ing_req_stall;
      trk_full_q <= rcfg_home_ready && !trk_gen_ok;
      prb_valid_q <= trk_prb_valid && prb_trk_ready;
      prb_bcast_q <= trk_prb_bcast;
      prb_count_q <= prb_count;
      pf_valid_q <= pf_rsp_valid_p3;
      pf_result_q <= pf_rsp_result_p3;
      evict_q <= (bie_ev_valid && trk_ev_ready) || (bie_sw_valid && trk_sw_ready);
      drop_q <= dbuf_mem_wdropped;
      axi_read_q <= m_axi_arvalid && m_axi_arready;
      axi_write_q <= m_axi_awvalid && m_axi_awready;
      mem_event_q <= mem_perf_event;
    end
  end

  // increments
  reg [INC_W*PERF_NUM-1:0] inc;
  integer n;

  function automatic [INC_W-1:0] one(input event_bit);
    one = {{(INC_W - 1) {1'b0}}, event_bit};
  endfunction

  always @(*) begin
    inc = {(INC_W * PERF_NUM) {1'b0}};
    inc[PERF_RD_SHARED*INC_W+:INC_W] = one(req_valid_q && (req_opc_q == REQ_RD_SHARED));
    inc[PERF_RD_EXCL*INC_W+:INC_W] = one(req_valid_q && (req_opc_q == REQ_RD_EXCL));
    inc[PERF_UPGRADE*INC_W+:INC_W] = one(req_valid_q && (req_opc_q == REQ_UPGRADE));
    inc[PERF_WRITEBACK*INC_W+:INC_W] = one(req_valid_q && (req_opc_q == REQ_WRITEBACK));
    inc[PERF_EVICT_CLEAN*INC_W+:INC_W] = one(req_valid_q && (req_opc_q == REQ_EVICT_CLEAN));
    inc[PERF_NC_READ*INC_W+:INC_W] = one(req_valid_q && (req_opc_q == REQ_NC_READ));
    inc[PERF_NC_WRITE*INC_W+:INC_W] = one(req_valid_q && (req_opc_q == REQ_NC_WRITE));
    inc[PERF_ATOMIC*INC_W+:INC_W] = one(req_valid_q && (req_opc_q == REQ_ATOMIC));
    inc[PERF_FLUSH_FENCE*INC_W+:INC_W] =
        one(req_valid_q && ((req_opc_q == REQ_FLUSH) || (req_opc_q == REQ_FENCE)));
    inc[PERF_PRB_DIRECTED*INC_W+:INC_W] =
        (prb_valid_q && !prb_bcast_q) ? prb_count_q : {INC_W{1'b0}};
    inc[PERF_PRB_BCAST*INC_W+:INC_W] = (prb_valid_q && prb_bcast_q) ? prb_count_q : {INC_W{1'b0}};
    inc[PERF_PF_HIT*INC_W+:INC_W] = one(pf_valid_q && (pf_result_q == PFR_HIT));
    inc[PERF_PF_MISS*INC_W+:INC_W] =
        one(pf_valid_q && ((pf_result_q == PFR_MISS) || (pf_result_q == PFR_EVICT)));
    inc[PERF_PF_EVICT*INC_W+:INC_W] = one(evict_q);
    inc[PERF_SPEC_DROP*INC_W+:INC_W] = one(drop_q);
    inc[PERF_AXI_READ*INC_W+:INC_W] = one(axi_read_q);
    inc[PERF_AXI_WRITE*INC_W+:INC_W] = one(axi_write_q);
    inc[PERF_WB_MERGE*INC_W+:INC_W] = one(mem_event_q[MEM_EVENT_MERGE]);
    inc[PERF_WB_FWD*INC_W+:INC_W] = one(mem_event_q[MEM_EVENT_FWD]);
    inc[PERF_TRK_FULL*INC_W+:INC_W] = one(trk_full_q);
    inc[PERF_REQ_STALL*INC_W+:INC_W] = one(req_stall_q);
  end

  // counters
  reg [PERF_W-1:0] count_q[0:PERF_NUM-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < PERF_NUM; n = n + 1) begin
        count_q[n] <= {PERF_W{1'b0}};
      end
    end else if (reg_perf_clear) begin
      for (n = 0; n < PERF_NUM; n = n + 1) begin
        count_q[n] <= {PERF_W{1'b0}};
      end
    end else if (!reg_perf_freeze) begin
      for (n = 0; n < PERF_NUM; n = n + 1) begin
        count_q[n] <= count_q[n] + {{(PERF_W - INC_W) {1'b0}}, inc[n*INC_W+:INC_W]};
      end
    end
  end

  // read: the low half takes a copy of the high half, which a read of the high half returns
  reg [PERF_W-1:0] selected;

  always @(*) begin
    selected = {PERF_W{1'b0}};
    for (n = 0; n < PERF_NUM; n = n + 1) begin
      if (reg_perf_index == n[PERF_INDEX_W-1:0]) begin
        selected = count_q[n];
      end
    end
  end

  reg snap_valid_q;
  reg [PERF_INDEX_W-1:0] snap_index_q;
  reg [HI_W-1:0] snap_hi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
      snap_index_q <= {PERF_INDEX_W{1'b0}};
      snap_hi_q <= {HI_W{1'b0}};
    end else if (reg_perf_clear) begin
      snap_valid_q <= 1'b0;
    end else if (reg_perf_read && !reg_perf_hi) begin
      snap_valid_q <= 1'b1;
      snap_index_q <= reg_perf_index;
      snap_hi_q <= selected[PERF_W-1:32];
    end
  end

  wire snap_hit = snap_valid_q && (snap_index_q == reg_perf_index);
  wire [HI_W-1:0] read_hi = snap_hit ? snap_hi_q : selected[PERF_W-1:32];

  assign perf_rdata = reg_perf_hi ? {{(64 - PERF_W) {1'b0}}, read_hi} : selected[31:0];

endmodule
