// reset in the first cycle
logic first_q = 1'b1;

always_ff @(posedge clk) first_q <= 1'b0;

always_comb begin
  if (first_q) assume (!rst_n);
end

wire check = rst_n && !first_q;
