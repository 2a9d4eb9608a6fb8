module vhn_ras #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    reg_irq_en,
    reg_sync_flood_en,
    reg_err_clear,
    reg_timeout,
    reg_port_socket,
    rcfg_mode,
    rcfg_socket_en,
    link_up,
    trk_err_valid,
    trk_err_code,
    trk_err_addr,
    trk_unexp_count,
    trk_sock_wait,
    trk_ent_port,
    pf_ecc_cerr,
    pf_ecc_uerr,
    pf_ecc_lline,
    mem_err_valid,
    mem_err_code,
    mem_err_addr,
    prb_err_valid,
    prb_err_code,
    prb_err_addr,
    prb_unexp_count,
    prb_timeout_sockets,
    bie_err_valid,
    bie_err_code,
    bie_err_addr,
    rcfg_err_valid,
    rcfg_err_code,
    rcfg_err_addr,
    rcfg_unexp_count,
    egr_credit_wait,
    ing_rsp_idle,
    ras_tick,
    ras_port_lost,
    ras_port_gone,
    ras_port_absent,
    ras_lost_valid,
    ras_lost_socket,
    ras_log_valid,
    ras_log_fatal,
    ras_log_overflow,
    ras_log_code,
    ras_log_port,
    ras_log_tid,
    ras_log_addr,
    ras_log_count,
    ras_cerr_count,
    ras_class_count,
    irq_error,
    sync_flood_req,
    rcfg_flush_wait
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
  input wire [TIMEOUT_W-1:0] reg_timeout;
  input wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input wire [1:0] rcfg_mode;
  input wire [NUM_SOCKETS-1:0] rcfg_socket_en;
  input wire [NUM_PORTS-1:0] link_up;

  // error events
  input wire trk_err_valid;
  input wire [3:0] trk_err_code;
  input wire [LINE_ADDR_W-1:0] trk_err_addr;
  input wire [PORT_W:0] trk_unexp_count;
  input wire [TRK_N-1:0] trk_sock_wait;
  input wire [TRK_N*PORT_W-1:0] trk_ent_port;
  input wire pf_ecc_cerr;
  input wire pf_ecc_uerr;
  input wire [LOCAL_LINE_W-1:0] pf_ecc_lline;
  input wire mem_err_valid;
  input wire [3:0] mem_err_code;
  input wire [LINE_ADDR_W-1:0] mem_err_addr;
  input wire prb_err_valid;
  input wire [3:0] prb_err_code;
  input wire [LINE_ADDR_W-1:0] prb_err_addr;
  input wire [PORT_W:0] prb_unexp_count;
  input wire [NUM_SOCKETS-1:0] prb_timeout_sockets;
  input wire bie_err_valid;
  input wire [3:0] bie_err_code;
  input wire [LINE_ADDR_W-1:0] bie_err_addr;
  input wire rcfg_err_valid;
  input wire [3:0] rcfg_err_code;
  input wire [LINE_ADDR_W-1:0] rcfg_err_addr;
  input wire [PORT_W:0] rcfg_unexp_count;
  input wire [NUM_PORTS-1:0] egr_credit_wait;
  input wire [NUM_PORTS-1:0] ing_rsp_idle;

  // lost sockets
  output wire ras_tick;
  output wire [NUM_PORTS-1:0] ras_port_lost;
  output wire [NUM_PORTS-1:0] ras_port_gone;
  output wire [NUM_PORTS-1:0] ras_port_absent;
  output wire ras_lost_valid;
  output wire [SOCKET_W-1:0] ras_lost_socket;

  // error log: first error held until cleared, every error counted
  output wire ras_log_valid;
  output wire ras_log_fatal;
  output wire ras_log_overflow;
  output wire [3:0] ras_log_code;
  output wire [PORT_W-1:0] ras_log_port;
  output wire [HTAG_W-1:0] ras_log_tid;
  output wire [LINE_ADDR_W-1:0] ras_log_addr;
  output wire [15:0] ras_log_count;
  output wire [15:0] ras_cerr_count;
  output wire [ERR_CLASSES*ERR_CLASS_W-1:0] ras_class_count;

  output wire irq_error;
  output wire sync_flood_req;

  input wire [NUM_SOCKETS-1:0] rcfg_flush_wait;

  localparam integer SOURCES = 8;
  localparam integer COUNT_W = 16;
  localparam integer SUM_W = 6;
  localparam integer UNEXP_HTAG_LSB = 6 + RSP_HTAG_LSB;

  integer i;
  integer c;

  // timeouts
  wire [NUM_PORTS-1:0] pull_expired;
  wire [NUM_PORTS-1:0] credit_expired;
  wire [NUM_SOCKETS-1:0] flush_expired;

  vhn_ras_timer #(
      .TRK_N(TRK_N)
  ) u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .reg_timeout(reg_timeout),
      .trk_sock_wait(trk_sock_wait),
      .trk_ent_port(trk_ent_port),
      .egr_credit_wait(egr_credit_wait),
      .ras_tick(ras_tick),
      .pull_expired(pull_expired),
      .credit_expired(credit_expired),
      .rcfg_flush_wait(rcfg_flush_wait),
      .sync_flood_req(sync_flood_req),
      .flush_expired(flush_expired)
  );

  // per-port view of sockets, links and timeouts
  reg [  NUM_PORTS-1:0] lost_q;
  reg [  NUM_PORTS-1:0] absent_q;
  reg [  NUM_PORTS-1:0] port_enabled;
  reg [  NUM_PORTS-1:0] port_timeout;
  reg [NUM_SOCKETS-1:0] timeout_rise;

  always @(*) begin
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      port_enabled[i] = rcfg_socket_en[reg_port_socket[i*SOCKET_W+:SOCKET_W]];
      port_timeout[i] = !lost_q[i] && !absent_q[i] && (pull_expired[i] || credit_expired[i] ||
          prb_timeout_sockets[reg_port_socket[i*SOCKET_W+:SOCKET_W]] ||
          flush_expired[reg_port_socket[i*SOCKET_W+:SOCKET_W]]);
    end
  end

  // A port is absent, not lost, until its link is first seen up, so that a socket that is not
  // fitted or trains late poisons nothing. A lost port stays lost until its socket has been
  // removed, and is then absent while its link stays down.
  wire [NUM_PORTS-1:0] went_down = ~link_up & ~lost_q & ~absent_q;
  wire [NUM_PORTS-1:0] lost_end = lost_q & ~port_enabled;
  wire [NUM_PORTS-1:0] lost_d = (lost_q | (went_down & port_enabled) | port_timeout) & ~lost_end;
  wire [NUM_PORTS-1:0] absent_d = (absent_q | lost_end | (went_down & ~port_enabled)) & ~link_up;

  // the reconfiguration controller sees a link fall itself, so it is told only of timeouts
  always @(*) begin
    timeout_rise = {NUM_SOCKETS{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (port_timeout[i] && port_enabled[i]) begin
        timeout_rise[reg_port_socket[i*SOCKET_W+:SOCKET_W]] = 1'b1;
      end
    end
  end

  reg [NUM_SOCKETS-1:0] tell_pending_q;
  reg tell_valid_q;
  reg [SOCKET_W-1:0] tell_socket_q;
  reg [SOCKET_W-1:0] tell_pick_id;
  reg [NUM_PORTS-1:0] timeout_pending_q;

  wire [NUM_SOCKETS-1:0] tell_pick = tell_pending_q & (~tell_pending_q + 1'b1);

  always @(*) begin
    tell_pick_id = {SOCKET_W{1'b0}};
    for (i = 0; i < NUM_SOCKETS; i = i + 1) begin
      if (tell_pick[i]) begin
        tell_pick_id = i[SOCKET_W-1:0];
      end
    end
  end

  wire [NUM_PORTS-1:0] timeout_pick = timeout_pending_q & (~timeout_pending_q + 1'b1);
  reg [PORT_W-1:0] timeout_port;
  reg [SOCKET_W-1:0] timeout_socket;

  always @(*) begin
    timeout_port   = {PORT_W{1'b0}};
    timeout_socket = {SOCKET_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (timeout_pick[i]) begin
        timeout_port   = i[PORT_W-1:0];
        timeout_socket = reg_port_socket[i*SOCKET_W+:SOCKET_W];
      end
    end
  end

  wire timeout_valid = |timeout_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= {NUM_PORTS{1'b0}};
      absent_q <= {NUM_PORTS{1'b1}};
      tell_pending_q <= {NUM_SOCKETS{1'b0}};
      tell_valid_q <= 1'b0;
      tell_socket_q <= {SOCKET_W{1'b0}};
      timeout_pending_q <= {NUM_PORTS{1'b0}};
    end else begin
      lost_q <= lost_d;
      absent_q <= absent_d;
      tell_pending_q <= (tell_pending_q & ~tell_pick) | timeout_rise;
      tell_valid_q <= |tell_pending_q;
      if (|tell_pending_q) begin
        tell_socket_q <= tell_pick_id;
      end
      timeout_pending_q <= (timeout_pending_q & ~timeout_pick) | port_timeout;
    end
  end

  // an absent port's flits are dropped as a lost port's are
  assign ras_port_lost   = lost_q | absent_q;
  assign ras_port_absent = absent_q;

  // waits on a lost port end once the responses it sent before the loss have been passed on
  assign ras_port_gone   = (lost_q & ing_rsp_idle) | absent_q;
  assign ras_lost_valid  = tell_valid_q;
  assign ras_lost_socket = tell_socket_q;

  // event sources in priority order among equals: uncorrectable ECC first, corrected ECC last
  wire [LINE_ADDR_W-1:0] ecc_addr = {{(LINE_ADDR_W - LOCAL_LINE_W) {1'b0}}, pf_ecc_lline};
  wire [LINE_ADDR_W-1:0] timeout_addr = {{(LINE_ADDR_W - SOCKET_W) {1'b0}}, timeout_socket};

  wire [SOURCES-1:0] event_valid = {
    pf_ecc_cerr,
    timeout_valid,
    rcfg_err_valid,
    bie_err_valid,
    prb_err_valid,
    mem_err_valid,
    trk_err_valid,
    pf_ecc_uerr
  };
  wire [SOURCES*4-1:0] event_code = {
    ERR_PF_CORRECTED,
    ERR_PROBE_TIMEOUT,
    rcfg_err_code,
    bie_err_code,
    prb_err_code,
    mem_err_code,
    trk_err_code,
    ERR_PF_UNCORRECTED
  };
  wire [SOURCES*LINE_ADDR_W-1:0] event_addr = {
    ecc_addr,
    timeout_addr,
    rcfg_err_addr,
    bie_err_addr,
    prb_err_addr,
    mem_err_addr,
    trk_err_addr,
    ecc_addr
  };

  // unexpected responses of the tracker, probe engine and reconfiguration controller are counted
  // from their own counts, because each reports only one of several
  wire [SOURCES-1:0] event_counted;
  wire [SOURCES-1:0] event_fatal;

  genvar e;
  generate
    for (e = 0; e < SOURCES; e = e + 1) begin : g_event
      wire [3:0] code = event_code[e*4+:4];
      wire own_count = (e == 1 || e == 3 || e == 5) && code == ERR_UNEXPECTED;

      assign event_counted[e] = event_valid[e] && !own_count;
      assign event_fatal[e] = event_valid[e] && (code == ERR_PF_UNCORRECTED ||
          code == ERR_PROBE_TIMEOUT || (code == ERR_LINK_DOWN && rcfg_mode != MODE_DIRECTED));
    end
  endgenerate

  // pick the first fatal event, or else the first event
  wire [SOURCES-1:0] fatal_first = event_fatal & (~event_fatal + 1'b1);
  wire [SOURCES-1:0] any_first = event_valid & (~event_valid + 1'b1);
  wire [SOURCES-1:0] pick = (|event_fatal) ? fatal_first : any_first;

  reg [3:0] pick_code;
  reg [LINE_ADDR_W-1:0] pick_addr;
  reg [SUM_W-1:0] event_sum;
  reg [SUM_W-1:0] class_sum[0:ERR_CLASSES-1];

  wire [SUM_W-1:0] unexp_sum = {{(SUM_W - PORT_W - 1) {1'b0}}, trk_unexp_count} +
      {{(SUM_W - PORT_W - 1) {1'b0}}, prb_unexp_count} +
      {{(SUM_W - PORT_W - 1) {1'b0}}, rcfg_unexp_count};

  always @(*) begin
    pick_code = ERR_NONE;
    pick_addr = {LINE_ADDR_W{1'b0}};
    event_sum = unexp_sum;
    for (c = 0; c < ERR_CLASSES; c = c + 1) begin
      class_sum[c] = (c + 1 == {28'd0, ERR_UNEXPECTED}) ? unexp_sum : {SUM_W{1'b0}};
    end
    for (i = 0; i < SOURCES; i = i + 1) begin
      if (pick[i]) begin
        pick_code = event_code[i*4+:4];
        pick_addr = event_addr[i*LINE_ADDR_W+:LINE_ADDR_W];
      end
      event_sum = event_sum + {{(SUM_W - 1) {1'b0}}, event_counted[i]};
      for (c = 0; c < ERR_CLASSES; c = c + 1) begin
        if (event_counted[i] && {28'd0, event_code[i*4+:4]} == c + 1) begin
          class_sum[c] = class_sum[c] + 1'b1;
        end
      end
    end
  end

  // port and tracker index of the picked event, where it has them
  reg [PORT_W-1:0] pick_port;
  reg [HTAG_W-1:0] pick_tid;

  always @(*) begin
    pick_port = {PORT_W{1'b0}};
    pick_tid  = {HTAG_W{1'b0}};
    if (pick_code == ERR_UNEXPECTED) begin
      pick_port = pick_addr[PORT_W-1:0];
      pick_tid  = pick_addr[UNEXP_HTAG_LSB+:HTAG_W];
    end else if (pick_code == ERR_PROBE_TIMEOUT) begin
      pick_port = timeout_port;
    end
  end

  // log
  reg log_valid_q;
  reg log_fatal_q;
  reg log_overflow_q;
  reg [3:0] log_code_q;
  reg [PORT_W-1:0] log_port_q;
  reg [HTAG_W-1:0] log_tid_q;
  reg [LINE_ADDR_W-1:0] log_addr_q;
  reg [COUNT_W-1:0] log_count_q;
  reg [COUNT_W-1:0] cerr_count_q;
  reg sync_flood_q;

  wire any_event = (|event_valid) || (unexp_sum != {SUM_W{1'b0}});
  wire log_empty = reg_err_clear || !log_valid_q;
  wire log_take = |event_valid && (log_empty || (|event_fatal && !log_fatal_q));

  // an error that finds the log full, or that arrives beside the one taken, sets the overflow
  wire more_events = event_sum > {{(SUM_W - 1) {1'b0}}, 1'b1};
  wire overflow = log_empty ? more_events : any_event;

  // counts restart from zero in the cycle of a clear, so that its own events are kept
  wire [COUNT_W-1:0] count_base = reg_err_clear ? {COUNT_W{1'b0}} : log_count_q;
  wire [COUNT_W-1:0] cerr_base = reg_err_clear ? {COUNT_W{1'b0}} : cerr_count_q;
  wire [COUNT_W:0] count_sum = {1'b0, count_base} + {{(COUNT_W + 1 - SUM_W) {1'b0}}, event_sum};
  wire [COUNT_W:0] cerr_sum = {1'b0, cerr_base} + {{COUNT_W{1'b0}}, pf_ecc_cerr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
      log_fatal_q <= 1'b0;
      log_overflow_q <= 1'b0;
      log_code_q <= ERR_NONE;
      log_port_q <= {PORT_W{1'b0}};
      log_tid_q <= {HTAG_W{1'b0}};
      log_addr_q <= {LINE_ADDR_W{1'b0}};
      log_count_q <= {COUNT_W{1'b0}};
      cerr_count_q <= {COUNT_W{1'b0}};
      sync_flood_q <= 1'b0;
    end else begin
      if (log_take) begin
        log_valid_q <= 1'b1;
        log_fatal_q <= |event_fatal;
        log_code_q  <= pick_code;
        log_port_q  <= pick_port;
        log_tid_q   <= pick_tid;
        log_addr_q  <= pick_addr;
      end else if (reg_err_clear) begin
        log_valid_q <= 1'b0;
        log_fatal_q <= 1'b0;
        log_code_q  <= ERR_NONE;
        log_port_q  <= {PORT_W{1'b0}};
        log_tid_q   <= {HTAG_W{1'b0}};
        log_addr_q  <= {LINE_ADDR_W{1'b0}};
      end
      log_overflow_q <= (log_overflow_q && !reg_err_clear) || overflow;

      log_count_q <= count_sum[COUNT_W] ? {COUNT_W{1'b1}} : count_sum[COUNT_W-1:0];
      cerr_count_q <= cerr_sum[COUNT_W] ? {COUNT_W{1'b1}} : cerr_sum[COUNT_W-1:0];

      if (|event_fatal && reg_sync_flood_en) begin
        sync_flood_q <= 1'b1;
      end
    end
  end

  // a saturating count per error code, 1 upward
  genvar k;
  generate
    for (k = 0; k < ERR_CLASSES; k = k + 1) begin : g_class
      reg [ERR_CLASS_W-1:0] count_q;
      wire [ERR_CLASS_W-1:0] base = reg_err_clear ? {ERR_CLASS_W{1'b0}} : count_q;
      wire [ERR_CLASS_W:0] sum = {1'b0, base} + {{(ERR_CLASS_W + 1 - SUM_W) {1'b0}}, class_sum[k]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {ERR_CLASS_W{1'b0}};
        end else begin
          count_q <= sum[ERR_CLASS_W] ? {ERR_CLASS_W{1'b1}} : sum[ERR_CLASS_W-1:0];
        end
      end

      assign ras_class_count[k*ERR_CLASS_W+:ERR_CLASS_W] = count_q;
    end
  endgenerate

  assign ras_log_valid = log_valid_q;
  assign ras_log_fatal = log_fatal_q;
  assign ras_log_overflow = log_overflow_q;
  assign ras_log_code = log_code_q;
  assign ras_log_port = log_port_q;
  assign ras_log_tid = log_tid_q;
  assign ras_log_addr = log_addr_q;
  assign ras_log_count = log_count_q;
  assign ras_cerr_count = cerr_count_q;
  assign irq_error = log_valid_q && reg_irq_en;
  assign sync_flood_req = sync_flood_q;

endmodule
