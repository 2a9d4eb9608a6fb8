module vhn_trk_pick #(
    parameter integer N = 128,
    parameter integer ID_W = 7
) (
    clk,
    rst_n,
    req,
    take,
    valid,
    grant,
    id
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire take;
  output wire valid;
  output wire [N-1:0] grant;
  output wire [ID_W-1:0] id;

  // an offer that was not taken is repeated unchanged until it is
  reg hold_q;
  reg [N-1:0] hold_grant_q;

  wire [N-1:0] arb_req = hold_q ? hold_grant_q : req;

  vhn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req),
      .advance(take),
      .grant(grant)
  );

  assign valid = |grant;

  vhn_onehot_enc #(
      .N(N),
      .W(ID_W)
  ) u_id (
      .onehot(grant),
      .index (id)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_grant_q <= {N{1'b0}};
    end else begin
      hold_q <= valid && !take;
      hold_grant_q <= grant;
    end
  end

endmodule
