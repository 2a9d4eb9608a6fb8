module vhn_trk_pick_chk #(
    parameter integer N = 128,
    parameter integer ID_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic take,
    input logic valid,
    input logic [N-1:0] grant,
    input logic [ID_W-1:0] id
);

  // one offer at a time, named by its index
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_valid_grant :
  assert property (@(posedge clk) disable iff (!rst_n) valid == (grant != '0));
  a_id_grant :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> grant[id]);

  // an offer not taken stays until it is
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !take |=> valid && $stable(grant));

  // a new offer is a request of this cycle
  a_offer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !$past(valid && !take) |-> (grant & req) != '0);

endmodule

bind vhn_trk_pick vhn_trk_pick_chk #(
    .N(N),
    .ID_W(ID_W)
) u_chk (.*);
