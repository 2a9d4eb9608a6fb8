module vhn_trk_pick_sweep #(
    parameter integer N = 128,
    parameter integer ID_W = 7
) (
    clk,
    rst_n,
    req,
    room,
    sweep,
    take,
    valid,
    grant,
    id,
    first
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  input wire [N-1:0] room;
  input wire [N-1:0] sweep;
  input wire take;
  output wire valid;
  output wire [N-1:0] grant;
  output wire [ID_W-1:0] id;
  input wire [N-1:0] first;

  // classes: sweep, and first and other sharing the remaining turns
  wire [N-1:0] sweep_req = req & sweep;
  wire [N-1:0] first_req = req & first & ~sweep;
  wire [N-1:0] other_req = req & ~first & ~sweep;
  wire sweep_any = sweep_req != {N{1'b0}};
  wire first_any = first_req != {N{1'b0}};
  wire other_any = other_req != {N{1'b0}};

  reg hold_q;
  reg hold_head_q;
  reg hold_sweep_q;
  reg hold_first_q;
  reg [N-1:0] hold_grant_q;
  reg rest_turn_q;
  reg other_turn_q;
  reg owed_q;
  reg owed_sweep_q;
  reg owed_first_q;
  reg [N-1:0] owed_grant_q;
  reg spare_stop_q;

  // an owed entry that stops asking frees its turn
  wire owed = owed_q && ((owed_grant_q & req) != {N{1'b0}});

  // The turns and every class pointer stay on the next waiting entry, the head, whether or not
  // its bank has room, until that entry is taken. A head whose bank has no room is owed the next
  // room of its bank, and later arrivals ahead of it in its class are kept out of its arbiter.
  wire rest_first = first_any && (!other_turn_q || !other_any);
  wire head_sweep_new = sweep_any && (!rest_turn_q || !(first_any || other_any));
  wire head_first_new = !head_sweep_new && rest_first;
  wire head_other_new = !head_sweep_new && !rest_first && other_any;
  wire head_sweep = owed ? owed_sweep_q : head_sweep_new;
  wire head_first = owed ? owed_first_q : head_first_new;
  wire head_other = owed ? !(owed_sweep_q || owed_first_q) : head_other_new;

  wire [N-1:0] sweep_head;
  wire [N-1:0] first_head;
  wire [N-1:0] other_head;
  wire [N-1:0] spare_grant;

  wire [N-1:0] head_new = head_sweep ? sweep_head : (head_first ? first_head :
      (head_other ? other_head : {N{1'b0}}));
  wire head_ready = (head_new & room) != {N{1'b0}};

  // a head without room lends the slot to the spare pick, which moves no class pointer
  wire head_pick = hold_q ? hold_head_q : head_ready;
  wire sweep_pick = head_pick && (hold_q ? hold_sweep_q : head_sweep);
  wire first_pick = head_pick && (hold_q ? hold_first_q : head_first);
  wire other_pick = head_pick && !sweep_pick && !first_pick;
  wire spare_pick = !head_pick;

  // a held offer is fed back to the arbiter that made it, so that its pointer moves past it
  wire hold_other = hold_head_q && !hold_sweep_q && !hold_first_q;
  wire owed_other = !(owed_sweep_q || owed_first_q);
  wire [N-1:0] sweep_open = owed ? (owed_sweep_q ? owed_grant_q : {N{1'b0}}) : sweep_req;
  wire [N-1:0] first_open = owed ? (owed_first_q ? owed_grant_q : {N{1'b0}}) : first_req;
  wire [N-1:0] other_open = owed ? (owed_other ? owed_grant_q : {N{1'b0}}) : other_req;
  wire [N-1:0] sweep_arb_req = hold_q ? (hold_sweep_q ? hold_grant_q : {N{1'b0}}) : sweep_open;
  wire [N-1:0] first_arb_req = hold_q ? (hold_first_q ? hold_grant_q : {N{1'b0}}) : first_open;
  wire [N-1:0] other_arb_req = hold_q ? (hold_other ? hold_grant_q : {N{1'b0}}) : other_open;
  wire [N-1:0] spare_arb_req = hold_q ? (hold_head_q ? {N{1'b0}} : hold_grant_q) :
      (spare_stop_q ? {N{1'b0}} : (req & room));

  vhn_rr_arb #(
      .N(N)
  ) u_sweep_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(sweep_arb_req),
      .advance(take && sweep_pick),
      .grant(sweep_head)
  );

  vhn_rr_arb #(
      .N(N)
  ) u_first_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(first_arb_req),
      .advance(take && first_pick),
      .grant(first_head)
  );

  vhn_rr_arb #(
      .N(N)
  ) u_other_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(other_arb_req),
      .advance(take && other_pick),
      .grant(other_head)
  );

  vhn_rr_arb #(
      .N(N)
  ) u_spare_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(spare_arb_req),
      .advance(take && spare_pick),
      .grant(spare_grant)
  );

  assign grant = hold_q ? hold_grant_q : (head_ready ? head_new : spare_grant);
  assign valid = |grant;

  vhn_onehot_enc #(
      .N(N),
      .W(ID_W)
  ) u_id (
      .onehot(grant),
      .index (id)
  );

  // offer hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_head_q <= 1'b0;
      hold_sweep_q <= 1'b0;
      hold_first_q <= 1'b0;
      hold_grant_q <= {N{1'b0}};
    end else begin
      hold_q <= valid && !take;
      hold_head_q <= head_pick;
      hold_sweep_q <= sweep_pick;
      hold_first_q <= first_pick;
      hold_grant_q <= grant;
    end
  end

  // owed head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
      owed_sweep_q <= 1'b0;
      owed_first_q <= 1'b0;
      owed_grant_q <= {N{1'b0}};
    end else if (owed) begin
      if (take && head_pick) begin
        owed_q <= 1'b0;
      end
    end else begin
      owed_q <= !hold_q && !head_ready && (head_new != {N{1'b0}});
      owed_sweep_q <= head_sweep_new;
      owed_first_q <= head_first_new;
      owed_grant_q <= head_new;
    end
  end

  // A spare offer that has to be held can keep the port while the owed bank has room, so after
  // one such offer the spare pick waits until the owed entry is taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_stop_q <= 1'b0;
    end else begin
      spare_stop_q <= owed && !(take && head_pick) && (spare_stop_q || (hold_q && !hold_head_q));
    end
  end

  // turns: sweep and the rest alternate, and within the rest first and other alternate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rest_turn_q  <= 1'b0;
      other_turn_q <= 1'b0;
    end else if (take && head_pick) begin
      rest_turn_q <= sweep_pick;
      if (!sweep_pick) begin
        other_turn_q <= first_pick;
      end
    end
  end

endmodule
