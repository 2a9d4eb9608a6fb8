module vhn_trk_pick_sweep #(
    parameter integer N = 128,
    parameter integer ID_W = 7
) (
    clk,
    rst_n,
    req,
    sweep,
    sweep_turn,
    take,
    valid,
    grant,
    id
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire [N-1:0] sweep;
  input wire sweep_turn;
  input wire take;
  output wire valid;
  output wire [N-1:0] grant;
  output wire [ID_W-1:0] id;

  // Sweep evictions and the other entries each keep their own round-robin pointer. A shared
  // pointer would be moved into the borrowed range by every sweep grant, and the other entries'
  // turns would then wrap to the lowest index, so entries just below that range were never picked.
  wire [N-1:0] sweep_req = req & sweep;
  wire [N-1:0] other_req = req & ~sweep;
  wire sweep_any = sweep_req != {N{1'b0}};
  wire other_any = other_req != {N{1'b0}};

  // an offer that was not taken is repeated unchanged until it is
  reg hold_q;
  reg hold_sweep_q;
  reg [N-1:0] hold_grant_q;

  wire sweep_pick = hold_q ? hold_sweep_q : (sweep_any && (sweep_turn || !other_any));
  wire [N-1:0] sweep_arb_req = hold_q ? (hold_sweep_q ? hold_grant_q : {N{1'b0}}) : sweep_req;
  wire [N-1:0] other_arb_req = hold_q ? (hold_sweep_q ? {N{1'b0}} : hold_grant_q) : other_req;
  wire [N-1:0] sweep_grant;
  wire [N-1:0] other_grant;

  vhn_rr_arb #(
      .N(N)
  ) u_sweep_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(sweep_arb_req),
      .advance(take && sweep_pick),
      .grant(sweep_grant)
  );

  vhn_rr_arb #(
      .N(N)
  ) u_other_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(other_arb_req),
      .advance(take && !sweep_pick),
      .grant(other_grant)
  );

  assign grant = sweep_pick ? sweep_grant : other_grant;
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
      hold_sweep_q <= 1'b0;
      hold_grant_q <= {N{1'b0}};
    end else begin
      hold_q <= valid && !take;
      hold_sweep_q <= sweep_pick;
      hold_grant_q <= grant;
    end
  end

endmodule
