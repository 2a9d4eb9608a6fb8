module vhn_onehot_enc #(
    parameter integer N = 8,
    parameter integer W = 3
) (
    onehot,
    index
);

  input wire [N-1:0] onehot;
  output reg [W-1:0] index;

  // an input with more than one bit set gives the OR of their indices
  integer i;
  always @(*) begin
    index = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (onehot[i]) begin
        index = index | i[W-1:0];
      end
    end
  end

endmodule
