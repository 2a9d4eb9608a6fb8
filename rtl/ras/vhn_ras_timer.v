module vhn_ras_timer #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    reg_timeout,
    trk_sock_wait,
    trk_ent_port,
    egr_credit_wait,
    ras_tick,
    pull_expired,
    credit_expired,
    rcfg_flush_wait,
    sync_flood_req,
    flush_expired
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // bits 7:4 of the register are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TIMEOUT_W-1:0] reg_timeout;
  /* verilator lint_on UNUSEDSIGNAL */

  // entries waiting on their requester (pull data or completion acknowledgment)
  input wire [TRK_N-1:0] trk_sock_wait;
  input wire [TRK_N*PORT_W-1:0] trk_ent_port;

  // ports whose egress holds a flit for lack of a credit
  input wire [NUM_PORTS-1:0] egr_credit_wait;

  output wire ras_tick;
  output wire [NUM_PORTS-1:0] pull_expired;
  output wire [NUM_PORTS-1:0] credit_expired;

  // sockets owing RSP_FLUSH_DONE
  input wire [NUM_SOCKETS-1:0] rcfg_flush_wait;
  input wire sync_flood_req;
  output wire [NUM_SOCKETS-1:0] flush_expired;

  localparam integer PRESCALE_W = TICK_BASE_LOG2 + (1 << TIMEOUT_PRESCALE_W);
  localparam integer AGE_W = TIMEOUT_LIMIT_W;

  // shared tick
  reg [PRESCALE_W-1:0] prescale_q;
  reg tick_q;

  wire [TIMEOUT_PRESCALE_W-1:0] prescale = reg_timeout[TIMEOUT_PRESCALE_LSB+:TIMEOUT_PRESCALE_W];
  wire [PRESCALE_W-1:0] tick_mask = ~({PRESCALE_W{1'b1}} << ({1'b0, prescale} + TICK_BASE_LOG2[4:0]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= {PRESCALE_W{1'b0}};
      tick_q <= 1'b0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      tick_q <= (prescale_q & tick_mask) == tick_mask;
    end
  end

  assign ras_tick = tick_q;

  wire [AGE_W-1:0] pull_limit = reg_timeout[TIMEOUT_PULL_LSB+:TIMEOUT_LIMIT_W];
  wire [AGE_W-1:0] credit_limit = reg_timeout[TIMEOUT_CREDIT_LSB+:TIMEOUT_LIMIT_W];

  // A flush-cache answer follows the write-back of a whole cache, so its age counts the probe limit
  // in units of 256 ticks, which makes the reset limit about one million cycles.
  wire [AGE_W-1:0] flush_limit = reg_timeout[TIMEOUT_PROBE_LSB+:TIMEOUT_LIMIT_W];
  reg [FLUSH_TICK_LOG2-1:0] flush_count_q;
  reg flush_tick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_count_q <= {FLUSH_TICK_LOG2{1'b0}};
      flush_tick_q  <= 1'b0;
    end else begin
      flush_tick_q <= tick_q && (flush_count_q == {FLUSH_TICK_LOG2{1'b1}});
      if (tick_q) begin
        flush_count_q <= flush_count_q + 1'b1;
      end
    end
  end

  // a wait expires on a tick at or past its limit, and a zero limit never does
  wire [TRK_N-1:0] entry_expired;
  reg [NUM_PORTS-1:0] pull_expired_q;
  reg [NUM_PORTS-1:0] pull_ports;
  integer t;

  genvar g;
  generate
    for (g = 0; g < TRK_N; g = g + 1) begin : g_entry
      reg [AGE_W-1:0] age_q;

      assign entry_expired[g] = trk_sock_wait[g] && tick_q && (pull_limit != {AGE_W{1'b0}}) &&
          (age_q >= pull_limit - 1'b1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_q <= {AGE_W{1'b0}};
        end else if (!trk_sock_wait[g]) begin
          age_q <= {AGE_W{1'b0}};
        end else if (tick_q && (age_q != {AGE_W{1'b1}})) begin
          age_q <= age_q + 1'b1;
        end
      end
    end

    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_port
      vhn_ras_age #(
          .AGE_W(AGE_W)
      ) u_age (
          .clk(clk),
          .rst_n(rst_n),
          .wait_valid(egr_credit_wait[g]),
          .tick(tick_q),
          .limit(credit_limit),
          .expired(credit_expired[g])
      );
    end

    // A flush age stops in a flood, because the answer waits for write-backs whose writes, and
    // the probes chained ahead of them, the flood holds.
    for (g = 0; g < NUM_SOCKETS; g = g + 1) begin : g_flush
      vhn_ras_age #(
          .AGE_W(AGE_W)
      ) u_age (
          .clk(clk),
          .rst_n(rst_n),
          .wait_valid(rcfg_flush_wait[g]),
          .tick(flush_tick_q && !sync_flood_req),
          .limit(flush_limit),
          .expired(flush_expired[g])
      );
    end
  endgenerate

  always @(*) begin
    pull_ports = {NUM_PORTS{1'b0}};
    for (t = 0; t < TRK_N; t = t + 1) begin
      if (entry_expired[t]) begin
        pull_ports[trk_ent_port[t*PORT_W+:PORT_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_expired_q <= {NUM_PORTS{1'b0}};
    end else begin
      pull_expired_q <= pull_ports;
    end
  end

  assign pull_expired = pull_expired_q;

endmodule
