module vhn_rst_sync (
    clk,
    rst_n,
    rst_sync_n
);

  input wire clk;
  input wire rst_n;
  output wire rst_sync_n;

  // the second stage is the block's asynchronous reset, so its flops are clocked data and a reset net
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[1];

endmodule
