module vhn_bie_victim (
    way_valid,
    way_state,
    way_sharers,
    way_usable,
    victim_found,
    victim_free,
    victim_way
);

  // shared definitions, of which this module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COUNT_W = 4;
  localparam integer KEY_W = COUNT_W + 1;

  input wire [PF_WAYS-1:0] way_valid;
  input wire [PF_WAYS*PFE_STATE_W-1:0] way_state;
  input wire [PF_WAYS*PFE_SHARERS_W-1:0] way_sharers;
  input wire [PF_WAYS-1:0] way_usable;
  output wire victim_found;
  output wire victim_free;
  output reg [PF_WAY_W-1:0] victim_way;

  // holder count: sharers plus the owner in EM and O
  reg [KEY_W-1:0] key[0:PF_WAYS-1];
  reg [COUNT_W-1:0] count;
  reg [PFE_STATE_W-1:0] state;
  integer w;
  integer s;

  always @* begin
    for (w = 0; w < PF_WAYS; w = w + 1) begin
      state = way_state[w*PFE_STATE_W+:PFE_STATE_W];
      count = {{(COUNT_W - 1) {1'b0}}, (state == PFS_EM) || (state == PFS_O)};
      for (s = 0; s < PFE_SHARERS_W; s = s + 1) begin
        count = count + {{(COUNT_W - 1) {1'b0}}, way_sharers[w*PFE_SHARERS_W+s]};
      end
      key[w] = way_valid[w] ? {1'b1, count} : {KEY_W{1'b0}};
    end
  end

  // every usable way against every other: the lowest key wins, then the lowest way
  reg [PF_WAYS-1:0] win;
  integer i;
  integer j;

  always @* begin
    for (i = 0; i < PF_WAYS; i = i + 1) begin
      win[i] = way_usable[i];
      for (j = 0; j < PF_WAYS; j = j + 1) begin
        if (j < i) begin
          win[i] = win[i] && (!way_usable[j] || (key[i] < key[j]));
        end else if (j > i) begin
          win[i] = win[i] && (!way_usable[j] || (key[i] <= key[j]));
        end
      end
    end
  end

  integer k;

  always @* begin
    victim_way = {PF_WAY_W{1'b0}};
    for (k = 0; k < PF_WAYS; k = k + 1) begin
      if (win[k]) begin
        victim_way = victim_way | k[PF_WAY_W-1:0];
      end
    end
  end

  assign victim_found = |way_usable;
  assign victim_free  = |(way_usable & ~way_valid);

endmodule
