module vhn_ras_age #(
    parameter integer AGE_W = 4
) (
    clk,
    rst_n,
    wait_valid,
    tick,
    limit,
    expired
);

  input wire clk;
  input wire rst_n;
  input wire wait_valid;
  input wire tick;
  input wire [AGE_W-1:0] limit;
  output reg expired;

  reg [AGE_W-1:0] age_q;

  // expires on any tick at or past the limit, and a zero limit never does
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q   <= {AGE_W{1'b0}};
      expired <= 1'b0;
    end else begin
      expired <= wait_valid && tick && (limit != {AGE_W{1'b0}}) && (age_q >= limit - 1'b1);
      if (!wait_valid) begin
        age_q <= {AGE_W{1'b0}};
      end else if (tick && (age_q != {AGE_W{1'b1}})) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

endmodule
