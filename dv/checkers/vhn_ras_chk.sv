module vhn_ras_chk (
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
    sync_flood_req,
    rcfg_mode,
    trk_unexp_count,
    prb_unexp_count,
    rcfg_unexp_count,
    timeout_valid,
    timeout_addr,
    ras_log_overflow,
    ras_class_count,
    link_up,
    rcfg_socket_en,
    reg_port_socket,
    lost_q,
    absent_q,
    port_timeout,
    rcfg_flush_wait,
    flush_expired,
    ras_port_lost,
    ras_port_gone
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic reg_irq_en;
  input logic reg_sync_flood_en;
  input logic reg_err_clear;
  input logic trk_err_valid;
  input logic [3:0] trk_err_code;
  input logic [LINE_ADDR_W-1:0] trk_err_addr;
  input logic pf_ecc_cerr;
  input logic pf_ecc_uerr;
  input logic [LOCAL_LINE_W-1:0] pf_ecc_lline;
  input logic mem_err_valid;
  input logic [3:0] mem_err_code;
  input logic [LINE_ADDR_W-1:0] mem_err_addr;
  input logic prb_err_valid;
  input logic [3:0] prb_err_code;
  input logic [LINE_ADDR_W-1:0] prb_err_addr;
  input logic bie_err_valid;
  input logic [3:0] bie_err_code;
  input logic [LINE_ADDR_W-1:0] bie_err_addr;
  input logic rcfg_err_valid;
  input logic [3:0] rcfg_err_code;
  input logic [LINE_ADDR_W-1:0] rcfg_err_addr;
  input logic ras_log_valid;
  input logic ras_log_fatal;
  input logic [3:0] ras_log_code;
  input logic [LINE_ADDR_W-1:0] ras_log_addr;
  input logic [15:0] ras_log_count;
  input logic [15:0] ras_cerr_count;
  input logic irq_error;
  input logic sync_flood_req;
  input logic [1:0] rcfg_mode;
  input logic [PORT_W:0] trk_unexp_count;
  input logic [PORT_W:0] prb_unexp_count;
  input logic [PORT_W:0] rcfg_unexp_count;
  input logic timeout_valid;
  input logic [LINE_ADDR_W-1:0] timeout_addr;
  input logic ras_log_overflow;
  input logic [ERR_CLASSES*ERR_CLASS_W-1:0] ras_class_count;
  input logic [NUM_PORTS-1:0] link_up;
  input logic [NUM_SOCKETS-1:0] rcfg_socket_en;
  input logic [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input logic [NUM_PORTS-1:0] lost_q;
  input logic [NUM_PORTS-1:0] absent_q;
  input logic [NUM_PORTS-1:0] port_timeout;
  input logic [NUM_SOCKETS-1:0] rcfg_flush_wait;
  input logic [NUM_SOCKETS-1:0] flush_expired;
  input logic [NUM_PORTS-1:0] ras_port_lost;
  input logic [NUM_PORTS-1:0] ras_port_gone;


  typedef struct packed {
    logic valid;
    logic [3:0] code;
    logic [LINE_ADDR_W-1:0] addr;
  } report_t;

  function automatic bit is_fatal(input logic [3:0] code);
    return code == ERR_PF_UNCORRECTED || code == ERR_PROBE_TIMEOUT ||
        (code == ERR_LINK_DOWN && rcfg_mode != MODE_DIRECTED);
  endfunction

  // unexpected responses of the tracker, probe engine and controller are counted from their counts
  function automatic bit self_counted(input int k, input logic [3:0] code);
    return (k == 1 || k == 3 || k == 5) && code == ERR_UNEXPECTED;
  endfunction

  // this cycle's events, uncorrectable ECC first and corrected ECC last
  localparam int REPORTS = 8;
  report_t reports[REPORTS];
  always_comb begin
    reports[0] = '{pf_ecc_uerr, ERR_PF_UNCORRECTED, LINE_ADDR_W'(pf_ecc_lline)};
    reports[1] = '{trk_err_valid, trk_err_code, trk_err_addr};
    reports[2] = '{mem_err_valid, mem_err_code, mem_err_addr};
    reports[3] = '{prb_err_valid, prb_err_code, prb_err_addr};
    reports[4] = '{bie_err_valid, bie_err_code, bie_err_addr};
    reports[5] = '{rcfg_err_valid, rcfg_err_code, rcfg_err_addr};
    reports[6] = '{timeout_valid, ERR_PROBE_TIMEOUT, timeout_addr};
    reports[7] = '{pf_ecc_cerr, ERR_PF_CORRECTED, LINE_ADDR_W'(pf_ecc_lline)};
  end

  // reference log
  logic model_valid;
  logic model_fatal;
  logic [3:0] model_code;
  logic [LINE_ADDR_W-1:0] model_addr;
  int unsigned model_count;
  int unsigned model_cerr;
  logic model_flood;
  logic model_overflow;
  int unsigned model_class[ERR_CLASSES];
  logic started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid <= 1'b0;
      model_fatal <= 1'b0;
      model_code <= ERR_NONE;
      model_addr <= '0;
      model_count <= 0;
      model_cerr <= 0;
      model_flood <= 1'b0;
      model_overflow <= 1'b0;
      for (int c = 0; c < ERR_CLASSES; c++) model_class[c] <= 0;
      started <= 1'b0;
    end else begin
      automatic logic valid = model_valid && !reg_err_clear;
      automatic logic fatal = model_fatal && !reg_err_clear;
      automatic logic [3:0] code = reg_err_clear ? ERR_NONE : model_code;
      automatic logic [LINE_ADDR_W-1:0] addr = reg_err_clear ? '0 : model_addr;
      automatic int unsigned count = reg_err_clear ? 0 : model_count;
      automatic int unsigned cerr = reg_err_clear ? 0 : model_cerr;
      automatic int unsigned arrived = trk_unexp_count + prb_unexp_count + rcfg_unexp_count;
      automatic bit was_empty = !valid;
      automatic int unsigned klass[ERR_CLASSES];
      for (int c = 0; c < ERR_CLASSES; c++) klass[c] = reg_err_clear ? 0 : model_class[c];
      klass[ERR_UNEXPECTED-1] += trk_unexp_count + prb_unexp_count + rcfg_unexp_count;
      started <= 1'b1;
      for (int pass = 0; pass < 2; pass++) begin
        for (int k = 0; k < REPORTS; k++) begin
          if (reports[k].valid && (pass == 1 || is_fatal(reports[k].code))) begin
            if (!valid || (is_fatal(reports[k].code) && !fatal)) begin
              valid = 1'b1;
              fatal = is_fatal(reports[k].code);
              code  = reports[k].code;
              addr  = reports[k].addr;
            end
          end
        end
      end
      for (int k = 0; k < REPORTS; k++) begin
        if (reports[k].valid && !self_counted(k, reports[k].code)) begin
          arrived++;
          if (reports[k].code != ERR_NONE && reports[k].code <= ERR_CLASSES) klass[reports[k].code-1]++;
        end
        if (reports[k].valid && is_fatal(reports[k].code) && reg_sync_flood_en) model_flood <= 1'b1;
      end
      if (pf_ecc_cerr) cerr = cerr + 1;
      model_valid <= valid;
      model_fatal <= fatal;
      model_code  <= code;
      model_addr  <= addr;
      count += arrived;
      model_overflow <= (model_overflow && !reg_err_clear) || (was_empty ? arrived > 1 : arrived > 0);
      for (int c = 0; c < ERR_CLASSES; c++) model_class[c] <= (klass[c] > 'hffff) ? 'hffff : klass[c];
      model_count <= (count > 'hffff) ? 'hffff : count;
      model_cerr  <= (cerr > 'hffff) ? 'hffff : cerr;
    end
  end

  // disable iff samples the asynchronous reset, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET

  a_log_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> ras_log_valid == model_valid && ras_log_fatal == model_fatal &&
      (!model_valid || (ras_log_code == model_code && ras_log_addr == model_addr)));

  a_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> 32'(ras_log_count) == model_count && 32'(ras_cerr_count) == model_cerr);

  a_overflow_matches :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> ras_log_overflow == model_overflow);

  a_class_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> ras_class_count[ERR_CLASS_W*0+:ERR_CLASS_W] == model_class[0][15:0] &&
      ras_class_count[ERR_CLASS_W*1+:ERR_CLASS_W] == model_class[1][15:0] &&
      ras_class_count[ERR_CLASS_W*2+:ERR_CLASS_W] == model_class[2][15:0] &&
      ras_class_count[ERR_CLASS_W*3+:ERR_CLASS_W] == model_class[3][15:0] &&
      ras_class_count[ERR_CLASS_W*4+:ERR_CLASS_W] == model_class[4][15:0] &&
      ras_class_count[ERR_CLASS_W*5+:ERR_CLASS_W] == model_class[5][15:0] &&
      ras_class_count[ERR_CLASS_W*6+:ERR_CLASS_W] == model_class[6][15:0] &&
      ras_class_count[ERR_CLASS_W*7+:ERR_CLASS_W] == model_class[7][15:0] &&
      ras_class_count[ERR_CLASS_W*8+:ERR_CLASS_W] == model_class[8][15:0]);

  a_flood_matches :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> sync_flood_req == model_flood);

  a_flood_held :
  assert property (@(posedge clk) disable iff (!rst_n) sync_flood_req |=> sync_flood_req);

  // a flush answer waits for writes that the flood holds, so no flush wait expires in a flood
  a_flood_flush_untimed :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_flood_req && $past(sync_flood_req) |-> flush_expired == '0)
  else $error("flush wait timed out in a sync flood");

  c_flood_flush_wait :
  cover property (@(posedge clk) disable iff (!rst_n) sync_flood_req && rcfg_flush_wait != '0);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq_error == (ras_log_valid && reg_irq_en));

  a_fatal_logged :
  assert property (@(posedge clk) disable iff (!rst_n) ras_log_fatal |-> ras_log_valid);

  c_replace :
  cover property (@(posedge clk) disable iff (!rst_n)
    ras_log_valid && !ras_log_fatal && !reg_err_clear && pf_ecc_uerr);
  c_many :
  cover property (@(posedge clk) disable iff (!rst_n)
    trk_err_valid && mem_err_valid && prb_err_valid && pf_ecc_cerr);
  c_unexpected_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) trk_unexp_count > 1 || prb_unexp_count > 1);
  c_overflow_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) ras_log_overflow && reg_err_clear);
  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) ras_log_count == 16'hffff);

  // every error class logged
  c_logged_decode :
  cover property (@(posedge clk) disable iff (!rst_n) ras_log_valid && ras_log_code == ERR_DECODE);
  c_logged_pf_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
    ras_log_valid && ras_log_code == ERR_PF_CORRECTED);
  c_logged_pf_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_n)
    ras_log_valid && ras_log_code == ERR_PF_UNCORRECTED);
  c_logged_axi :
  cover property (@(posedge clk) disable iff (!rst_n) ras_log_valid && ras_log_code == ERR_AXI);
  c_logged_poison :
  cover property (@(posedge clk) disable iff (!rst_n) ras_log_valid && ras_log_code == ERR_POISON);
  c_logged_unexpected :
  cover property (@(posedge clk) disable iff (!rst_n)
    ras_log_valid && ras_log_code == ERR_UNEXPECTED);
  c_logged_probe_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
    ras_log_valid && ras_log_code == ERR_PROBE_TIMEOUT);
  c_logged_link_down :
  cover property (@(posedge clk) disable iff (!rst_n) ras_log_valid && ras_log_code == ERR_LINK_DOWN);
  c_logged_refused :
  cover property (@(posedge clk) disable iff (!rst_n) ras_log_valid && ras_log_code == ERR_REFUSED);

  // absent and lost ports
  logic [NUM_PORTS-1:0] port_enabled;
  logic [NUM_PORTS-1:0] link_before;
  logic [NUM_PORTS-1:0] lost_before;
  logic [NUM_PORTS-1:0] enabled_before;
  logic [NUM_PORTS-1:0] absent_before;
  logic [NUM_PORTS-1:0] timeout_before;

  always_comb
    for (int p = 0; p < NUM_PORTS; p++)
      port_enabled[p] = rcfg_socket_en[reg_port_socket[p*SOCKET_W+:SOCKET_W]];

  always_ff @(posedge clk) begin
    link_before <= link_up;
    lost_before <= lost_q;
    enabled_before <= port_enabled;
    absent_before <= absent_q;
    timeout_before <= port_timeout;
  end

  a_absent_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) (absent_q & lost_q) == '0);

  a_absent_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> (absent_q & link_before) == '0);

  a_absent_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    ras_port_lost == (lost_q | absent_q) && (absent_q & ~ras_port_gone) == '0);

  a_lost_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> (lost_before & enabled_before & ~lost_q) == '0);

  // a loss needs a falling link or a timeout, and an absent port is never lost at once
  a_lost_needs_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> (lost_q & ~lost_before & ((link_before & ~timeout_before) | absent_before)) == '0);

  c_absent_comes_up :
  cover property (@(posedge clk) disable iff (!rst_n) started && (absent_q & link_up) != '0);
  c_removed_link_down :
  cover property (@(posedge clk) disable iff (!rst_n) started && (lost_before & absent_q) != '0);

  // verilator lint_on SYNCASYNCNET

endmodule

bind vhn_ras vhn_ras_chk u_chk (.*);
