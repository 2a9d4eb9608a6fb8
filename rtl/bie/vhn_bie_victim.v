module vhn_bie_victim (
    way_valid,
    way_count,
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
  input wire [PF_WAYS*COUNT_W-1:0] way_count;
  input wire [PF_WAYS-1:0] way_usable;
  output wire victim_found;
  output wire victim_free;
  output reg [PF_WAY_W-1:0] victim_way;

  // invalid ways first, then the fewest holders
  reg [KEY_W-1:0] key[0:PF_WAYS-1];
  integer w;

  always @* begin
    for (w = 0; w < PF_WAYS; w = w + 1) begin
      key[w] = way_valid[w] ? {1'b1, way_count[w*COUNT_W+:COUNT_W]} : {KEY_W{1'b0}};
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
