module vhn_egress_chk (
    clk,
    rst_n,
    rcfg_home_ready,
    prb_out_valid,
    prb_out_flit,
    prb_out_credit,
    rsp_out_valid,
    rsp_out_hdr,
    rsp_out_data,
    rsp_out_credit,
    prb_egr_valid,
    prb_egr_flit,
    egr_prb_ready,
    trk_rsp_valid,
    trk_rsp_port,
    trk_rsp_hdr,
    egr_rsp_ready,
    egr_dr_valid,
    egr_dr_slot,
    dbuf_egr_rready,
    dbuf_egr_rvalid,
    dbuf_egr_rdata,
    ras_port_lost,
    sync_flood_req,
    egr_credit_wait,
    egr_prb_held,
    prb_leave,
    rsp_leave,
    trk_pull_valid,
    trk_pull_port,
    trk_pull_hdr,
    egr_rsp_ready_both
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic [NUM_PORTS-1:0] ras_port_lost;
  input logic sync_flood_req;
  input logic [NUM_PORTS-1:0] egr_credit_wait;
  input logic [NUM_PORTS-1:0] egr_prb_held;
  input logic [NUM_PORTS-1:0] prb_leave;
  input logic [NUM_PORTS-1:0] rsp_leave;
  input logic rst_n;
  input logic rcfg_home_ready;
  input logic [NUM_PORTS-1:0] prb_out_valid;
  input logic [NUM_PORTS*PRB_W-1:0] prb_out_flit;
  input logic [NUM_PORTS-1:0] prb_out_credit;
  input logic [NUM_PORTS-1:0] rsp_out_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] rsp_out_hdr;
  input logic [NUM_PORTS*LINE_BITS-1:0] rsp_out_data;
  input logic [NUM_PORTS-1:0] rsp_out_credit;
  input logic [NUM_PORTS-1:0] prb_egr_valid;
  input logic [PRB_W-1:0] prb_egr_flit;
  input logic [NUM_PORTS-1:0] egr_prb_ready;
  input logic trk_rsp_valid;
  input logic [PORT_W-1:0] trk_rsp_port;
  input logic [RSP_HDR_W-1:0] trk_rsp_hdr;
  input logic [NUM_PORTS-1:0] egr_rsp_ready;
  input logic egr_dr_valid;
  input logic [HTAG_W-1:0] egr_dr_slot;
  input logic dbuf_egr_rready;
  input logic dbuf_egr_rvalid;
  input logic [LINE_BITS-1:0] dbuf_egr_rdata;
  input logic trk_pull_valid;
  input logic [PORT_W-1:0] trk_pull_port;
  input logic [RSP_HDR_W-1:0] trk_pull_hdr;
  input logic [NUM_PORTS-1:0] egr_rsp_ready_both;

  // the egress counts up to this many credits per port and channel
  localparam integer CREDIT_MAX = 63;

  wire rsp_acc = trk_rsp_valid && egr_rsp_ready[trk_rsp_port];
  function automatic logic reads_slot(input logic [RSP_HDR_W-1:0] hdr);
    reads_slot = hdr[RSP_DATA_BIT] && hdr[RSP_STATUS_LSB+:RSP_STATUS_W] != STS_ERROR;
  endfunction

  wire rsp_acc_data = rsp_acc && reads_slot(trk_rsp_hdr);

  // a pull to the port of an accepted completion needs both entries of that port
  wire pull_acc = trk_pull_valid && ((rsp_acc && (trk_pull_port == trk_rsp_port)) ?
      egr_rsp_ready_both[trk_pull_port] : egr_rsp_ready[trk_pull_port]);

  // the tracker offers only what the egress takes, and the pull lane carries pulls alone
  a_rsp_taken :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rsp_valid |-> rsp_acc);
  a_pull_taken :
  assert property (@(posedge clk) disable iff (!rst_n) trk_pull_valid |-> pull_acc);
  a_pull_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_pull_valid |-> trk_pull_hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_PULL && !trk_pull_hdr[RSP_DATA_BIT]);
  a_both_within_one :
  assert property (@(posedge clk) disable iff (!rst_n) (egr_rsp_ready_both & ~egr_rsp_ready) == '0);
  wire read_acc = egr_dr_valid && dbuf_egr_rready;

  // nothing leaves, and nothing is taken, while the home is not ready
  a_quiet_prb :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_home_ready |-> prb_out_valid == '0);
  a_quiet_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_home_ready |-> rsp_out_valid == '0);
  a_closed_prb :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_home_ready |-> egr_prb_ready == '0);
  a_closed_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_home_ready |-> egr_rsp_ready == '0);

  // slot read handshake
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr_dr_valid && !dbuf_egr_rready |=> egr_dr_valid || !rcfg_home_ready);
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n) egr_dr_valid && !dbuf_egr_rready |=> $stable(
      egr_dr_slot
  ) || !rcfg_home_ready);

  // link credits as the socket sees them; the home never sends without one
  int prb_credit[NUM_PORTS];
  int rsp_credit[NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        prb_credit[p] <= 0;
        rsp_credit[p] <= 0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!rcfg_home_ready) begin
          prb_credit[p] <= 0;
          rsp_credit[p] <= 0;
        end else begin
          prb_credit[p] <= prb_credit[p] + int'(prb_out_credit[p]) - int'(prb_out_valid[p]);
          rsp_credit[p] <= rsp_credit[p] + int'(rsp_out_credit[p]) - int'(rsp_out_valid[p]);
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_prb_credit :
    assert property (@(posedge clk) disable iff (!rst_n) prb_out_valid[p] |-> prb_credit[p] > 0);
    a_rsp_credit :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_out_valid[p] |-> rsp_credit[p] > 0);
    a_prb_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n) prb_credit[p] <= CREDIT_MAX);
    a_rsp_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_credit[p] <= CREDIT_MAX);
  end

  // the home's counter plus the flit in its output register is the link's count, which a link
  // keeps within its limit of granted credits
  localparam integer LINK_CREDITS = 31;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_count
    a_prb_counter :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(vhn_egress.g_prb[p].credit_q) + int'(vhn_egress.prb_out_valid_q[p]) == prb_credit[p]);
    a_rsp_counter :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(vhn_egress.g_rsp[p].credit_q) + int'(vhn_egress.rsp_out_valid_q[p]) == rsp_credit[p]);
    a_prb_link_limit :
    assert property (@(posedge clk) disable iff (!rst_n) prb_credit[p] <= LINK_CREDITS);
    a_rsp_link_limit :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_credit[p] <= LINK_CREDITS);
  end

  // per-port order and contents of probes and responses, and the slot of every read
  logic [PRB_W-1:0] prb_q[NUM_PORTS][$];
  logic [RSP_HDR_W-1:0] rsp_q[NUM_PORTS][$];
  logic [LINE_BITS-1:0] line_q[NUM_PORTS][$];
  logic [HTAG_W-1:0] slot_q[$];
  logic [PORT_W-1:0] read_port_q[$];
  logic [PORT_W-1:0] return_port_q[$];
  int prb_count[NUM_PORTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !rcfg_home_ready) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        prb_q[p].delete();
        rsp_q[p].delete();
        line_q[p].delete();
      end
      slot_q.delete();
      read_port_q.delete();
      return_port_q.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        prb_count[p] <= 0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (prb_out_valid[p]) begin
          if (prb_q[p].size() == 0) begin
            $error("egress: probe on port %0d that was never queued", p);
          end else begin
            if (prb_out_flit[p*PRB_W+:PRB_W] !== prb_q[p][0]) begin
              $error("egress: port %0d probe %h, expected %h", p, prb_out_flit[p*PRB_W+:PRB_W],
                     prb_q[p][0]);
            end
            void'(prb_q[p].pop_front());
          end
        end
        // flits for a lost port leave without a credit and are not sent
        if (prb_leave[p] && ras_port_lost[p]) begin
          if (prb_q[p].size() == 0) $error("egress: probe dropped on port %0d that was never queued", p);
          else void'(prb_q[p].pop_front());
        end
        if (prb_egr_valid[p] && egr_prb_ready[p]) begin
          prb_q[p].push_back(prb_egr_flit);
        end
        if (rsp_out_valid[p]) begin
          if (rsp_q[p].size() == 0) begin
            $error("egress: response on port %0d that was never accepted", p);
          end else begin
            if (rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W] !== rsp_q[p][0]) begin
              $error("egress: port %0d response %h, expected %h", p,
                     rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W], rsp_q[p][0]);
            end
            if (!reads_slot(rsp_q[p][0])) begin
              if (rsp_out_data[p*LINE_BITS+:LINE_BITS] !== '0) begin
                $error("egress: port %0d response without a slot read carries nonzero data", p);
              end
            end else begin
              if (line_q[p].size() == 0) begin
                $error("egress: port %0d sent a data response before its line returned", p);
              end else begin
                if (rsp_out_data[p*LINE_BITS+:LINE_BITS] !== line_q[p][0]) begin
                  $error("egress: port %0d response data differs from its slot", p);
                end
                void'(line_q[p].pop_front());
              end
            end
            void'(rsp_q[p].pop_front());
          end
        end
        if (rsp_leave[p] && ras_port_lost[p]) begin
          if (rsp_q[p].size() == 0) begin
            $error("egress: response dropped on port %0d that was never accepted", p);
          end else begin
            if (reads_slot(rsp_q[p][0])) begin
              if (line_q[p].size() == 0) $error("egress: port %0d dropped a response before its line", p);
              else void'(line_q[p].pop_front());
            end
            void'(rsp_q[p].pop_front());
          end
        end
      end
      if (dbuf_egr_rvalid) begin
        if (return_port_q.size() == 0) begin
          $error("egress: slot data returned with no read in flight");
        end else begin
          line_q[return_port_q[0]].push_back(dbuf_egr_rdata);
          void'(return_port_q.pop_front());
        end
      end
      if (read_acc) begin
        if (slot_q.size() == 0) begin
          $error("egress: slot read with no data response waiting");
        end else begin
          if (egr_dr_slot !== slot_q[0]) begin
            $error("egress: read of slot %0d, expected %0d", egr_dr_slot, slot_q[0]);
          end
          void'(slot_q.pop_front());
          return_port_q.push_back(read_port_q[0]);
          void'(read_port_q.pop_front());
        end
      end
      if (rsp_acc) begin
        rsp_q[trk_rsp_port].push_back(trk_rsp_hdr);
      end
      if (pull_acc) begin
        rsp_q[trk_pull_port].push_back(trk_pull_hdr);
      end
      if (rsp_acc_data) begin
        slot_q.push_back(trk_rsp_hdr[RSP_HTAG_LSB+:HTAG_W]);
        read_port_q.push_back(trk_rsp_port);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        prb_count[p] <= prb_q[p].size();
      end
    end
  end

  a_flood_no_probe :
  assert property (@(posedge clk) disable iff (!rst_n) $past(sync_flood_req) |-> prb_out_valid == '0);

  // probes held by the flood are reported, and only a response waits for a credit meanwhile
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flood
    a_flood_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rcfg_home_ready && $past(sync_flood_req) |-> egr_prb_held[p] == (prb_count[p] > 0));

    a_flood_credit_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        rcfg_home_ready && sync_flood_req && egr_credit_wait[p] |->
        rsp_credit[p] == int'(rsp_out_valid[p]));
  end

  // a port with work and credit sends within two cycles, whatever the other ports do
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_progress
    a_prb_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        rcfg_home_ready && prb_count[p] > 0 && prb_credit[p] >= 2 && !sync_flood_req &&
        !ras_port_lost[p] |-> ##[0:1] (prb_out_valid[p] || !rcfg_home_ready || sync_flood_req ||
        ras_port_lost[p]));

    a_lost_silent :
    assert property (@(posedge clk) disable iff (!rst_n)
        ras_port_lost[p] && $past(ras_port_lost[p]) |-> !prb_out_valid[p] && !rsp_out_valid[p]);
  end

endmodule

bind vhn_egress vhn_egress_chk u_chk (.*);
