module vhn_rcfg_err (
    clk,
    rst_n,
    cmd_refuse,
    reg_cmd_op,
    reg_cmd_arg,
    link_lost,
    unexpected,
    ing_rsp_hdr,
    rcfg_err_valid,
    rcfg_err_code,
    rcfg_err_addr,
    rcfg_unexp_count
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire cmd_refuse;
  input wire [CMD_OP_W-1:0] reg_cmd_op;
  input wire [CMD_ARG_W-1:0] reg_cmd_arg;
  input wire [NUM_SOCKETS-1:0] link_lost;
  input wire [NUM_PORTS-1:0] unexpected;
  input wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;

  output wire rcfg_err_valid;
  output wire [3:0] rcfg_err_code;
  output wire [LINE_ADDR_W-1:0] rcfg_err_addr;
  output wire [PORT_W:0] rcfg_unexp_count;

  localparam integer CMD_WORD_W = 32;

  genvar p;
  integer u;

  // refusals, link losses and unexpected flush-done answers, one report per cycle
  reg refuse_pending_q;
  reg [CMD_WORD_W-1:0] refuse_word_q;
  reg [NUM_SOCKETS-1:0] link_pending_q;
  reg [NUM_PORTS-1:0] unexpected_pending_q;
  reg [NUM_PORTS*RSP_HDR_W-1:0] unexpected_hdr_q;
  reg err_valid_q;
  reg [3:0] err_code_q;
  reg [LINE_ADDR_W-1:0] err_addr_q;

  wire [NUM_SOCKETS-1:0] link_pick = link_pending_q & (~link_pending_q + 1'b1);
  wire [NUM_PORTS-1:0] unexpected_pick = unexpected_pending_q & (~unexpected_pending_q + 1'b1);

  wire [SOCKET_W-1:0] link_pick_id;
  wire [PORT_W-1:0] unexpected_pick_port;
  wire [RSP_HDR_W-1:0] unexpected_pick_hdr;

  vhn_onehot_enc #(
      .N(NUM_SOCKETS),
      .W(SOCKET_W)
  ) u_link_id (
      .onehot(link_pick),
      .index (link_pick_id)
  );

  vhn_onehot_enc #(
      .N(NUM_PORTS),
      .W(PORT_W)
  ) u_unexpected_port (
      .onehot(unexpected_pick),
      .index (unexpected_pick_port)
  );

  vhn_onehot_mux #(
      .N(NUM_PORTS),
      .W(RSP_HDR_W)
  ) u_unexpected_hdr (
      .select(unexpected_pick),
      .data(unexpected_hdr_q),
      .out(unexpected_pick_hdr)
  );

  wire report_refuse = refuse_pending_q;
  wire report_link = !report_refuse && |link_pending_q;
  wire report_unexpected = !report_refuse && !report_link && |unexpected_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_pending_q <= 1'b0;
      refuse_word_q <= {CMD_WORD_W{1'b0}};
      link_pending_q <= {NUM_SOCKETS{1'b0}};
      unexpected_pending_q <= {NUM_PORTS{1'b0}};
      err_valid_q <= 1'b0;
      err_code_q <= ERR_NONE;
      err_addr_q <= {LINE_ADDR_W{1'b0}};
    end else begin
      refuse_pending_q <= cmd_refuse;
      if (cmd_refuse) begin
        refuse_word_q <= {reg_cmd_arg, {(CMD_WORD_W - CMD_ARG_W - CMD_OP_W) {1'b0}}, reg_cmd_op};
      end
      link_pending_q <= (link_pending_q & ~(report_link ? link_pick : {NUM_SOCKETS{1'b0}})) |
          link_lost;
      unexpected_pending_q <= (unexpected_pending_q &
          ~(report_unexpected ? unexpected_pick : {NUM_PORTS{1'b0}})) | unexpected;

      err_valid_q <= report_refuse || report_link || report_unexpected;
      if (report_refuse) begin
        err_code_q <= ERR_REFUSED;
        err_addr_q <= {{(LINE_ADDR_W - CMD_WORD_W) {1'b0}}, refuse_word_q};
      end else if (report_link) begin
        err_code_q <= ERR_LINK_DOWN;
        err_addr_q <= {{(LINE_ADDR_W - SOCKET_W) {1'b0}}, link_pick_id};
      end else if (report_unexpected) begin
        err_code_q <= ERR_UNEXPECTED;
        err_addr_q <= {
          {(LINE_ADDR_W - RSP_HDR_W - 6) {1'b0}},
          unexpected_pick_hdr,
          {(6 - PORT_W) {1'b0}},
          unexpected_pick_port
        };
      end
    end
  end

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_unexpected
      always @(posedge clk) begin
        if (unexpected[p]) begin
          unexpected_hdr_q[p*RSP_HDR_W+:RSP_HDR_W] <= ing_rsp_hdr[p*RSP_HDR_W+:RSP_HDR_W];
        end
      end
    end
  endgenerate

  // Unexpected answers are counted as they arrive, because one still pending on a port takes a
  // later one into its report. The count is delayed to leave with the first report of its cycle.
  reg [PORT_W:0] unexpected_count;
  reg [PORT_W:0] arrived_q;
  reg [PORT_W:0] unexpected_count_q;

  always @(*) begin
    unexpected_count = {(PORT_W + 1) {1'b0}};
    for (u = 0; u < NUM_PORTS; u = u + 1) begin
      unexpected_count = unexpected_count + {{PORT_W{1'b0}}, unexpected[u]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= {(PORT_W + 1) {1'b0}};
      unexpected_count_q <= {(PORT_W + 1) {1'b0}};
    end else begin
      arrived_q <= unexpected_count;
      unexpected_count_q <= arrived_q;
    end
  end

  assign rcfg_unexp_count = unexpected_count_q;
  assign rcfg_err_valid = err_valid_q;
  assign rcfg_err_code  = err_code_q;
  assign rcfg_err_addr  = err_addr_q;

endmodule
