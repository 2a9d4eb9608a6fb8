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
    id,
    first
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
  input wire [N-1:0] first;

  // classes: sweep, then first and other in the remaining slots
  wire [N-1:0] sweep_req = req & sweep;
  wire [N-1:0] first_req = req & first & ~sweep;
  wire [N-1:0] other_req = req & ~first & ~sweep;
  wire sweep_any = sweep_req != {N{1'b0}};
  wire first_any = first_req != {N{1'b0}};
  wire other_any = other_req != {N{1'b0}};

  reg hold_q;
  reg hold_sweep_q;
  reg hold_first_q;
  reg [N-1:0] hold_grant_q;

  wire sweep_pick = hold_q ? hold_sweep_q : (sweep_any && (sweep_turn || !(first_any || other_any)));
  wire first_pick = hold_q ? hold_first_q : (!sweep_pick && first_any);
  wire other_pick = !sweep_pick && !first_pick;

  // each class keeps its own pointer, so a pick of one class never skips entries of another
  wire [N-1:0] sweep_arb_req = hold_q ? (hold_sweep_q ? hold_grant_q : {N{1'b0}}) : sweep_req;
  wire [N-1:0] first_arb_req = hold_q ? (hold_first_q ? hold_grant_q : {N{1'b0}}) : first_req;
  wire [N-1:0] other_arb_req = hold_q ? ((hold_sweep_q || hold_first_q) ? {N{1'b0}} : hold_grant_q) :
      other_req;
  wire [N-1:0] sweep_grant;
  wire [N-1:0] first_grant;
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
  ) u_first_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(first_arb_req),
      .advance(take && first_pick),
      .grant(first_grant)
  );

  vhn_rr_arb #(
      .N(N)
  ) u_other_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(other_arb_req),
      .advance(take && other_pick),
      .grant(other_grant)
  );

  assign grant = sweep_pick ? sweep_grant : (first_pick ? first_grant : other_grant);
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
      hold_first_q <= 1'b0;
      hold_grant_q <= {N{1'b0}};
    end else begin
      hold_q <= valid && !take;
      hold_sweep_q <= sweep_pick;
      hold_first_q <= first_pick;
      hold_grant_q <= grant;
    end
  end

endmodule
