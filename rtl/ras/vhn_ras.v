module vhn_ras (
    clk,
    rst_n,
    reg_irq_en,
    reg_sync_flood_en,
    reg_err_clear,
    trk_err_valid,
    trk_err_code,
    trk_err_addr,
    pf_ecc_cerr,
    pf_ecc_uerr,
    pf_ecc_lline,
    mem_err_valid,
    mem_err_code,
    mem_err_addr,
    prb_err_valid,
    prb_err_code,
    prb_err_addr,
    bie_err_valid,
    bie_err_code,
    bie_err_addr,
    rcfg_err_valid,
    rcfg_err_code,
    rcfg_err_addr,
    ras_log_valid,
    ras_log_fatal,
    ras_log_code,
    ras_log_addr,
    ras_log_count,
    ras_cerr_count,
    irq_error,
    sync_flood_req
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire reg_irq_en;
  input wire reg_sync_flood_en;
  input wire reg_err_clear;

  // error events
  input wire trk_err_valid;
  input wire [3:0] trk_err_code;
  input wire [LINE_ADDR_W-1:0] trk_err_addr;
  input wire pf_ecc_cerr;
  input wire pf_ecc_uerr;
  input wire [LOCAL_LINE_W-1:0] pf_ecc_lline;
  input wire mem_err_valid;
  input wire [3:0] mem_err_code;
  input wire [LINE_ADDR_W-1:0] mem_err_addr;
  input wire prb_err_valid;
  input wire [3:0] prb_err_code;
  input wire [LINE_ADDR_W-1:0] prb_err_addr;
  input wire bie_err_valid;
  input wire [3:0] bie_err_code;
  input wire [LINE_ADDR_W-1:0] bie_err_addr;
  input wire rcfg_err_valid;
  input wire [3:0] rcfg_err_code;
  input wire [LINE_ADDR_W-1:0] rcfg_err_addr;

  // error log: first error held until cleared, every error counted
  output wire ras_log_valid;
  output wire ras_log_fatal;
  output wire [3:0] ras_log_code;
  output wire [LINE_ADDR_W-1:0] ras_log_addr;
  output wire [15:0] ras_log_count;
  output wire [15:0] ras_cerr_count;

  output wire irq_error;
  output wire sync_flood_req;

  localparam integer SOURCES = 7;
  localparam integer COUNT_W = 16;
  localparam integer SUM_W = 3;

  integer i;

  // event sources in priority order among equals: uncorrectable ECC first, corrected ECC last
  wire [LINE_ADDR_W-1:0] ecc_addr = {{(LINE_ADDR_W - LOCAL_LINE_W) {1'b0}}, pf_ecc_lline};

  wire [SOURCES-1:0] event_valid = {
    pf_ecc_cerr,
    rcfg_err_valid,
    bie_err_valid,
    prb_err_valid,
    mem_err_valid,
    trk_err_valid,
    pf_ecc_uerr
  };
  wire [SOURCES*4-1:0] event_code = {
    ERR_PF_CORRECTED,
    rcfg_err_code,
    bie_err_code,
    prb_err_code,
    mem_err_code,
    trk_err_code,
    ERR_PF_UNCORRECTED
  };
  wire [SOURCES*LINE_ADDR_W-1:0] event_addr = {
    ecc_addr, rcfg_err_addr, bie_err_addr, prb_err_addr, mem_err_addr, trk_err_addr, ecc_addr
  };

  wire [SOURCES-1:0] event_fatal;

  genvar e;
  generate
    for (e = 0; e < SOURCES; e = e + 1) begin : g_event
      wire [3:0] code = event_code[e*4+:4];

      assign event_fatal[e] = event_valid[e] &&
          (code == ERR_PF_UNCORRECTED || code == ERR_PROBE_TIMEOUT || code == ERR_LINK_DOWN);
    end
  endgenerate

  // pick the first fatal event, or else the first event
  wire [SOURCES-1:0] fatal_first = event_fatal & (~event_fatal + 1'b1);
  wire [SOURCES-1:0] any_first = event_valid & (~event_valid + 1'b1);
  wire [SOURCES-1:0] pick = (|event_fatal) ? fatal_first : any_first;

  reg [3:0] pick_code;
  reg [LINE_ADDR_W-1:0] pick_addr;
  reg [SUM_W-1:0] event_sum;

  always @(*) begin
    pick_code = ERR_NONE;
    pick_addr = {LINE_ADDR_W{1'b0}};
    event_sum = {SUM_W{1'b0}};
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (pick[i]) begin
        pick_code = event_code[i*4+:4];
        pick_addr = event_addr[i*LINE_ADDR_W+:LINE_ADDR_W];
      end
      event_sum = event_sum + {{(SUM_W - 1) {1'b0}}, event_valid[i]};
    end
  end

  // log
  reg log_valid_q;
  reg log_fatal_q;
  reg [3:0] log_code_q;
  reg [LINE_ADDR_W-1:0] log_addr_q;
  reg [COUNT_W-1:0] log_count_q;
  reg [COUNT_W-1:0] cerr_count_q;
  reg sync_flood_q;

  wire log_empty = reg_err_clear || !log_valid_q;
  wire log_take = |event_valid && (log_empty || (|event_fatal && !log_fatal_q));

  // counts restart from zero in the cycle of a clear, so that its own events are kept
  wire [COUNT_W-1:0] count_base = reg_err_clear ? {COUNT_W{1'b0}} : log_count_q;
  wire [COUNT_W-1:0] cerr_base = reg_err_clear ? {COUNT_W{1'b0}} : cerr_count_q;
  wire [COUNT_W:0] count_sum = {1'b0, count_base} + {{(COUNT_W + 1 - SUM_W) {1'b0}}, event_sum};
  wire [COUNT_W:0] cerr_sum = {1'b0, cerr_base} + {{COUNT_W{1'b0}}, pf_ecc_cerr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q  <= 1'b0;
      log_fatal_q  <= 1'b0;
      log_code_q   <= ERR_NONE;
      log_addr_q   <= {LINE_ADDR_W{1'b0}};
      log_count_q  <= {COUNT_W{1'b0}};
      cerr_count_q <= {COUNT_W{1'b0}};
      sync_flood_q <= 1'b0;
    end else begin
      if (log_take) begin
        log_valid_q <= 1'b1;
        log_fatal_q <= |event_fatal;
        log_code_q  <= pick_code;
        log_addr_q  <= pick_addr;
      end else if (reg_err_clear) begin
        log_valid_q <= 1'b0;
        log_fatal_q <= 1'b0;
        log_code_q  <= ERR_NONE;
        log_addr_q  <= {LINE_ADDR_W{1'b0}};
      end

      log_count_q  <= count_sum[COUNT_W] ? {COUNT_W{1'b1}} : count_sum[COUNT_W-1:0];
      cerr_count_q <= cerr_sum[COUNT_W] ? {COUNT_W{1'b1}} : cerr_sum[COUNT_W-1:0];

      if (|event_fatal && reg_sync_flood_en) begin
        sync_flood_q <= 1'b1;
      end
    end
  end

  assign ras_log_valid = log_valid_q;
  assign ras_log_fatal = log_fatal_q;
  assign ras_log_code = log_code_q;
  assign ras_log_addr = log_addr_q;
  assign ras_log_count = log_count_q;
  assign ras_cerr_count = cerr_count_q;
  assign irq_error = log_valid_q && reg_irq_en;
  assign sync_flood_req = sync_flood_q;

endmodule
