module vhn_onehot_mux #(
    parameter integer N = 8,
    parameter integer W = 1
) (
    select,
    data,
    out
);

  input wire [N-1:0] select;
  input wire [N*W-1:0] data;
  output reg [W-1:0] out;

  // an input with more than one bit set gives the OR of their fields
  integer i;
  always @(*) begin
    out = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (select[i]) begin
        out = out | data[i*W+:W];
      end
    end
  end

endmodule
