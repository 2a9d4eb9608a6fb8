module vhn_top_port_chk (
    clk,
    rst_n,
    req_in_valid,
    req_in_credit,
    rsp_in_valid,
    rsp_in_credit,
    prb_out_valid,
    prb_out_credit,
    rsp_out_valid,
    rsp_out_credit,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_ruser,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wuser,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    home_ready
);

  `include "vhn_msg.vh"
  `include "vhn_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] req_in_valid;
  input logic [NUM_PORTS-1:0] req_in_credit;
  input logic [NUM_PORTS-1:0] rsp_in_valid;
  input logic [NUM_PORTS-1:0] rsp_in_credit;
  input logic [NUM_PORTS-1:0] prb_out_valid;
  input logic [NUM_PORTS-1:0] prb_out_credit;
  input logic [NUM_PORTS-1:0] rsp_out_valid;
  input logic [NUM_PORTS-1:0] rsp_out_credit;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic [AXI_ID_W-1:0] m_axi_arid;
  input logic [LOCAL_ADDR_W-1:0] m_axi_araddr;
  input logic [7:0] m_axi_arlen;
  input logic [2:0] m_axi_arsize;
  input logic [1:0] m_axi_arburst;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic [AXI_ID_W-1:0] m_axi_rid;
  input logic [LINE_BITS-1:0] m_axi_rdata;
  input logic [1:0] m_axi_rresp;
  input logic m_axi_rlast;
  input logic m_axi_ruser;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [AXI_ID_W-1:0] m_axi_awid;
  input logic [LOCAL_ADDR_W-1:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [LINE_BITS-1:0] m_axi_wdata;
  input logic [LINE_BYTES-1:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_wuser;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [AXI_ID_W-1:0] m_axi_bid;
  input logic [1:0] m_axi_bresp;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic home_ready;

  // a flop whose reset net starts low sees no falling edge in simulation and is cleared only by the
  // first clock edge, so the reset checks start after one edge in reset
  bit reset_seen_q = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen_q <= 1'b1;
  wire in_reset = reset_seen_q && !rst_n;

  // nothing moves on a port while the logic behind it is in reset
  a_no_probe_in_reset : assert property (@(posedge clk) in_reset |-> !(|prb_out_valid));
  a_no_rsp_in_reset : assert property (@(posedge clk) in_reset |-> !(|rsp_out_valid));
  a_no_credit_in_reset : assert property (@(posedge clk) in_reset |-> !(|req_in_credit) && !(|rsp_in_credit));
  a_no_axi_in_reset :
  assert property (@(posedge clk) in_reset |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);
  a_not_ready_in_reset : assert property (@(posedge clk) in_reset |-> !home_ready);

  // the home drives no valid and returns no credit until it is ready
  a_no_out_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !home_ready |-> !(|prb_out_valid) && !(|rsp_out_valid) && !(|req_in_credit) && !(|rsp_in_credit));

  // the links send nothing toward a home that is not ready
  // A flit already on its way when rst_n falls is allowed, so the edges in reset are left out.
  a_no_in_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !home_ready |-> !(|req_in_valid) && !(|rsp_in_valid));
  c_ready_wait : cover property (@(posedge clk) rst_n && reset_seen_q && !home_ready);

  // credit counters per port and channel, cleared with home_ready
  genvar p;
  for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
    integer req_cnt;
    integer rsp_cnt;
    integer prb_cnt;
    integer rsp_out_cnt;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_cnt <= 0;
        rsp_cnt <= 0;
        prb_cnt <= 0;
        rsp_out_cnt <= 0;
      end else if (!home_ready) begin
        req_cnt <= 0;
        rsp_cnt <= 0;
        prb_cnt <= 0;
        rsp_out_cnt <= 0;
      end else begin
        req_cnt <= req_cnt + req_in_credit[p] - req_in_valid[p];
        rsp_cnt <= rsp_cnt + rsp_in_credit[p] - rsp_in_valid[p];
        prb_cnt <= prb_cnt + prb_out_credit[p] - prb_out_valid[p];
        rsp_out_cnt <= rsp_out_cnt + rsp_out_credit[p] - rsp_out_valid[p];
      end
    end

    a_req_in_credit :
    assert property (@(posedge clk) disable iff (!rst_n || !home_ready) req_in_valid[p] |-> req_cnt > 0);
    a_rsp_in_credit :
    assert property (@(posedge clk) disable iff (!rst_n || !home_ready) rsp_in_valid[p] |-> rsp_cnt > 0);
    a_prb_out_credit :
    assert property (@(posedge clk) disable iff (!rst_n || !home_ready) prb_out_valid[p] |-> prb_cnt > 0);
    a_rsp_out_credit :
    assert property (@(posedge clk) disable iff (!rst_n || !home_ready) rsp_out_valid[p] |-> rsp_out_cnt > 0);

    // the home never grants more than its buffers hold
    a_req_credit_max : assert property (@(posedge clk) disable iff (!rst_n) req_cnt <= REQ_BUF_DEPTH);
    a_rsp_credit_max : assert property (@(posedge clk) disable iff (!rst_n) rsp_cnt <= RSP_BUF_DEPTH);
    a_req_credit_min : assert property (@(posedge clk) disable iff (!rst_n) req_cnt >= 0);
    a_rsp_credit_min : assert property (@(posedge clk) disable iff (!rst_n) rsp_cnt >= 0);
  end

  // AXI: a valid stays up with stable payload until its handshake
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) &&
                   $stable(m_axi_araddr) && $stable(m_axi_arlen) && $stable(m_axi_arsize) &&
                   $stable(m_axi_arburst));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid) &&
                   $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awsize) &&
                   $stable(m_axi_awburst));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) &&
                   $stable(m_axi_wstrb) && $stable(m_axi_wlast) && $stable(m_axi_wuser));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(m_axi_rid) &&
                   $stable(m_axi_rdata) && $stable(m_axi_rresp) && $stable(m_axi_rlast) && $stable(m_axi_ruser));
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(m_axi_bid) && $stable(m_axi_bresp));

  // AXI: control known out of reset
  a_axi_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}));
  a_w_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !$isunknown({m_axi_wdata, m_axi_wuser}));
  a_port_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({prb_out_valid, rsp_out_valid, req_in_credit, rsp_in_credit, home_ready}));

  // APB: setup then access, request held until PREADY
  a_apb_setup : assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite) &&
                   $stable(pwdata));
  a_apb_known : assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready));
  a_apb_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && pready && !pwrite |-> !$isunknown({prdata, pslverr}));

endmodule

bind vhn_top vhn_top_port_chk u_port_chk (.*);
