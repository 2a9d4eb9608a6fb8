module vhn_rr_arb #(
    parameter integer N = 8
) (
    clk,
    rst_n,
    req,
    advance,
    grant
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire advance;
  output wire [N-1:0] grant;

  // the requester after the last winner has the highest priority
  reg  [N-1:0] mask_q;

  wire [N-1:0] req_masked = req & mask_q;
  wire [N-1:0] grant_masked = req_masked & (~req_masked + 1'b1);
  wire [N-1:0] grant_plain = req & (~req + 1'b1);

  assign grant = (|req_masked) ? grant_masked : grant_plain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {N{1'b1}};
    end else if (advance && (|req)) begin
      mask_q <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
