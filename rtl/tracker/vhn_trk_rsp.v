module vhn_trk_rsp #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    ent_rsp_ready,
    ent_port,
    ent_rtag,
    ent_rsp_opc,
    ent_rsp_state,
    ent_rsp_status,
    ent_rsp_data,
    egr_rsp_ready,
    egr_rsp_ready_both,
    rsp_take,
    trk_rsp_valid,
    trk_rsp_port,
    trk_rsp_hdr,
    trk_pull_valid,
    trk_pull_port,
    trk_pull_hdr
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire [TRK_N-1:0] ent_rsp_ready;
  input wire [TRK_N*PORT_W-1:0] ent_port;
  input wire [TRK_N*RTAG_W-1:0] ent_rtag;
  input wire [TRK_N*4-1:0] ent_rsp_opc;
  input wire [TRK_N*3-1:0] ent_rsp_state;
  input wire [TRK_N*2-1:0] ent_rsp_status;
  input wire [TRK_N-1:0] ent_rsp_data;

  // room for one response, and for one on each lane in the same cycle
  input wire [NUM_PORTS-1:0] egr_rsp_ready;
  input wire [NUM_PORTS-1:0] egr_rsp_ready_both;

  output wire [TRK_N-1:0] rsp_take;

  // completion lane: every response but RSP_PULL
  output wire trk_rsp_valid;
  output reg [PORT_W-1:0] trk_rsp_port;
  output reg [RSP_HDR_W-1:0] trk_rsp_hdr;

  // pull lane
  output wire trk_pull_valid;
  output reg [PORT_W-1:0] trk_pull_port;
  output reg [RSP_HDR_W-1:0] trk_pull_hdr;

  // lane class and port of each waiting entry
  reg [TRK_N-1:0] is_pull;
  reg [NUM_PORTS-1:0] cmp_wants;
  reg [NUM_PORTS-1:0] pull_wants;
  integer i;

  always @(*) begin
    cmp_wants  = {NUM_PORTS{1'b0}};
    pull_wants = {NUM_PORTS{1'b0}};
    for (i = 0; i < TRK_N; i = i + 1) begin
      is_pull[i] = (ent_rsp_opc[i*4+:4] == RSP_PULL);
      if (ent_rsp_ready[i] && is_pull[i]) begin
        pull_wants[ent_port[i*PORT_W+:PORT_W]] = 1'b1;
      end
      if (ent_rsp_ready[i] && !is_pull[i]) begin
        cmp_wants[ent_port[i*PORT_W+:PORT_W]] = 1'b1;
      end
    end
  end

  // the lane that goes first alternates every cycle and needs room for one response at its
  // port; the other lane needs room for two unless the first has nothing for that port, so the
  // egress never gets two responses for a port with one free entry
  reg pull_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_first_q <= 1'b0;
    end else begin
      pull_first_q <= !pull_first_q;
    end
  end

  wire [NUM_PORTS-1:0] cmp_room = pull_first_q ?
      (egr_rsp_ready_both | (egr_rsp_ready & ~pull_wants)) : egr_rsp_ready;
  wire [NUM_PORTS-1:0] pull_room = pull_first_q ? egr_rsp_ready :
      (egr_rsp_ready_both | (egr_rsp_ready & ~cmp_wants));

  // a response goes only to a port with room, so an offer is always taken
  reg [TRK_N-1:0] cmp_cand;
  reg [TRK_N-1:0] pull_cand;

  always @(*) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      cmp_cand[i]  = ent_rsp_ready[i] && !is_pull[i] && cmp_room[ent_port[i*PORT_W+:PORT_W]];
      pull_cand[i] = ent_rsp_ready[i] && is_pull[i] && pull_room[ent_port[i*PORT_W+:PORT_W]];
    end
  end

  wire [ TRK_N-1:0] cmp_grant;
  wire [HTAG_W-1:0] cmp_id;
  wire [ TRK_N-1:0] pull_grant;
  wire [HTAG_W-1:0] pull_id;

  vhn_trk_pick #(
      .N(TRK_N),
      .ID_W(HTAG_W)
  ) u_cmp_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(cmp_cand),
      .take(1'b1),
      .valid(trk_rsp_valid),
      .grant(cmp_grant),
      .id(cmp_id)
  );

  vhn_trk_pick #(
      .N(TRK_N),
      .ID_W(HTAG_W)
  ) u_pull_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(pull_cand),
      .take(1'b1),
      .valid(trk_pull_valid),
      .grant(pull_grant),
      .id(pull_id)
  );

  assign rsp_take = cmp_grant | pull_grant;

  // headers, each a one-hot select of entry fields
  reg [RTAG_W-1:0] cmp_rtag;
  reg [3:0] cmp_opc;
  reg [2:0] cmp_state;
  reg [1:0] cmp_status;
  reg cmp_data;
  reg [RTAG_W-1:0] pull_rtag;

  always @(*) begin
    trk_rsp_port = {PORT_W{1'b0}};
    cmp_rtag = {RTAG_W{1'b0}};
    cmp_opc = 4'd0;
    cmp_state = 3'd0;
    cmp_status = 2'd0;
    cmp_data = 1'b0;
    trk_pull_port = {PORT_W{1'b0}};
    pull_rtag = {RTAG_W{1'b0}};
    for (i = 0; i < TRK_N; i = i + 1) begin
      if (cmp_grant[i]) begin
        trk_rsp_port = trk_rsp_port | ent_port[i*PORT_W+:PORT_W];
        cmp_rtag = cmp_rtag | ent_rtag[i*RTAG_W+:RTAG_W];
        cmp_opc = cmp_opc | ent_rsp_opc[i*4+:4];
        cmp_state = cmp_state | ent_rsp_state[i*3+:3];
        cmp_status = cmp_status | ent_rsp_status[i*2+:2];
        cmp_data = cmp_data | ent_rsp_data[i];
      end
      if (pull_grant[i]) begin
        trk_pull_port = trk_pull_port | ent_port[i*PORT_W+:PORT_W];
        pull_rtag = pull_rtag | ent_rtag[i*RTAG_W+:RTAG_W];
      end
    end
  end

  always @(*) begin
    trk_rsp_hdr = {RSP_HDR_W{1'b0}};
    trk_rsp_hdr[RSP_OPC_LSB+:RSP_OPC_W] = cmp_opc;
    trk_rsp_hdr[RSP_RTAG_LSB+:RTAG_W] = cmp_rtag;
    trk_rsp_hdr[RSP_HTAG_LSB+:HTAG_W] = cmp_id;
    trk_rsp_hdr[RSP_STATE_LSB+:RSP_STATE_W] = cmp_state;
    trk_rsp_hdr[RSP_STATUS_LSB+:RSP_STATUS_W] = cmp_status;
    trk_rsp_hdr[RSP_DATA_BIT] = cmp_data;
  end

  // a pull carries only its tags
  always @(*) begin
    trk_pull_hdr = {RSP_HDR_W{1'b0}};
    trk_pull_hdr[RSP_OPC_LSB+:RSP_OPC_W] = RSP_PULL;
    trk_pull_hdr[RSP_RTAG_LSB+:RTAG_W] = pull_rtag;
    trk_pull_hdr[RSP_HTAG_LSB+:HTAG_W] = pull_id;
  end

endmodule
