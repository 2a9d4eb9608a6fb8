module vhn_netlist_chk (
    input logic clk,
    input logic rst_n,
    input logic [vhn_tb_pkg::NUM_PORTS-1:0] req_in_credit,
    input logic [vhn_tb_pkg::NUM_PORTS-1:0] rsp_in_credit,
    input logic [vhn_tb_pkg::NUM_PORTS-1:0] prb_out_valid,
    input logic [vhn_tb_pkg::NUM_PORTS-1:0] rsp_out_valid,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic pready,
    input logic pslverr,
    input logic home_ready,
    input logic irq_error,
    input logic sync_flood_req,
    input logic reconfig_busy
);

  wire [4*vhn_tb_pkg::NUM_PORTS+10:0] control = {
    req_in_credit,
    rsp_in_credit,
    prb_out_valid,
    rsp_out_valid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    pready,
    pslverr,
    home_ready,
    irq_error,
    sync_flood_req,
    reconfig_busy
  };

  bit reset_seen = 0;
  longint cycles_checked = 0;
  longint cycles_unknown = 0;

  // every clock edge after the first reset has ended
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1;
    else if (reset_seen) begin
      cycles_checked++;
      if ($isunknown(control)) begin
        if (cycles_unknown < 10) $display("%0t control outputs unknown after reset: %b", $time, control);
        cycles_unknown++;
      end
    end
  end

  final begin
    $display("netlist check: %0d cycles after reset, %0d with an unknown control output", cycles_checked,
             cycles_unknown);
    if (cycles_checked == 0 || cycles_unknown != 0) $error("netlist check failed");
  end

endmodule
