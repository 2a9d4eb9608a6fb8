module vhn_addr_map (
    clk,
    rst_n,
    reg_amap_cfg,
    rcfg_epoch,
    ing_req_valid_s1,
    ing_req_port_s1,
    ing_req_flit_s1,
    amap_req_valid_s3,
    amap_req_port_s3,
    amap_req_flit_s3,
    amap_req_lline_s3,
    amap_req_dec_s3,
    amap_req_epoch_s3,
    amap_busy,
    bie_rev_valid,
    bie_rev_lline,
    amap_rev_valid,
    amap_rev_ok,
    amap_rev_sline
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // configuration: both copies and the current epoch
  input wire [2*AMAP_CFG_W-1:0] reg_amap_cfg;
  input wire rcfg_epoch;

  // forward decode, cycles 2 and 3
  input wire ing_req_valid_s1;
  input wire [PORT_W-1:0] ing_req_port_s1;
  input wire [REQ_W-1:0] ing_req_flit_s1;
  output wire amap_req_valid_s3;
  output wire [PORT_W-1:0] amap_req_port_s3;
  output wire [REQ_W-1:0] amap_req_flit_s3;
  output wire [LOCAL_LINE_W-1:0] amap_req_lline_s3;
  output wire [1:0] amap_req_dec_s3;
  output wire amap_req_epoch_s3;
  output wire amap_busy;

  // reverse decode for back-invalidation, answer one cycle after the request
  input wire bie_rev_valid;
  input wire [LOCAL_LINE_W-1:0] bie_rev_lline;
  output wire amap_rev_valid;
  output wire amap_rev_ok;
  output wire [LINE_ADDR_W-1:0] amap_rev_sline;

  // line address split: block number above, line within the 64 MiB block below
  localparam integer BLOCK_LINE_W = AMAP_BLOCK_LSB - LINE_OFF_W;
  localparam integer MAX_WAYS_LOG = (1 << RCFG_WAYS_W) - 1;
  localparam integer MAX_GRAN = (1 << RCFG_GRAN_W) - 1;
  localparam integer SPAN_W = AMAP_LOCAL_BLOCK_W + MAX_WAYS_LOG;
  localparam integer STRETCH_W = SPAN_W + BLOCK_LINE_W;
  localparam integer MMIO_BASE_OFS = AMAP_RANGES * RANGE_CFG_W;

  genvar c;
  genvar r;
  genvar m;
  integer i;

  // ing_req_*_s1 leave flops in the ingress, so the range match runs in the s1 cycle and the
  // outputs at s3 are flops for the tracker's line match

  // s1: range match, interleave check and block offset in both copies
  wire [AMAP_BLOCK_W-1:0] block_s1 = ing_req_flit_s1[REQ_ADDR_LSB+AMAP_BLOCK_LSB+:AMAP_BLOCK_W];
  wire [MAX_GRAN+RCFG_INDEX_W-1:0] window_s1 =
      ing_req_flit_s1[REQ_ADDR_LSB+LINE_OFF_W+:MAX_GRAN+RCFG_INDEX_W];

  wire [2*2-1:0] copy_dec_s1;
  wire [2*SPAN_W-1:0] copy_offset_s1;
  wire [2*RCFG_WAYS_W-1:0] copy_ways_s1;
  wire [2*RCFG_GRAN_W-1:0] copy_gran_s1;
  wire [2*AMAP_LOCAL_BLOCK_W-1:0] copy_local_s1;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_copy
      wire [AMAP_CFG_W-1:0] cfg_s1 = reg_amap_cfg[c*AMAP_CFG_W+:AMAP_CFG_W];
      wire [AMAP_RANGES-1:0] range_hit_s1;
      wire [AMAP_RANGES-1:0] range_home_s1;
      wire [AMAP_RANGES*SPAN_W-1:0] range_offset_s1;
      wire [AMAP_MMIO-1:0] mmio_hit_s1;

      for (r = 0; r < AMAP_RANGES; r = r + 1) begin : g_fwd
        wire [ RANGE_CFG_W-1:0] cfg = cfg_s1[r*RANGE_CFG_W+:RANGE_CFG_W];
        wire [ RCFG_WAYS_W-1:0] ways = cfg[RCFG_WAYS_LSB+:RCFG_WAYS_W];
        wire [ RCFG_GRAN_W-1:0] gran = cfg[RCFG_GRAN_LSB+:RCFG_GRAN_W];
        wire [RCFG_INDEX_W-1:0] index = cfg[RCFG_INDEX_LSB+:RCFG_INDEX_W];
        wire [AMAP_BLOCK_W-1:0] base = cfg[RCFG_BASE_LSB+:AMAP_BLOCK_W];
        wire [AMAP_BLOCK_W-1:0] limit = cfg[RCFG_LIMIT_LSB+:AMAP_BLOCK_W];
        wire [RCFG_INDEX_W-1:0] way_mask = ~({RCFG_INDEX_W{1'b1}} << ways);
        wire [RCFG_INDEX_W-1:0] select = window_s1[{1'b0, gran}+:RCFG_INDEX_W];

        assign range_hit_s1[r] = cfg[RCFG_EN_BIT] && (block_s1 >= base) && (block_s1 <= limit);
        assign range_home_s1[r] = ((select ^ index) & way_mask) == {RCFG_INDEX_W{1'b0}};
        assign range_offset_s1[r*SPAN_W+:SPAN_W] = block_s1[SPAN_W-1:0] - base[SPAN_W-1:0];
      end

      for (m = 0; m < AMAP_MMIO; m = m + 1) begin : g_mmio
        wire [  MMIO_CFG_W-1:0] cfg = cfg_s1[MMIO_BASE_OFS+m*MMIO_CFG_W+:MMIO_CFG_W];
        wire [AMAP_BLOCK_W-1:0] base = cfg[MCFG_BASE_LSB+:AMAP_BLOCK_W];
        wire [AMAP_BLOCK_W-1:0] limit = cfg[MCFG_LIMIT_LSB+:AMAP_BLOCK_W];

        assign mmio_hit_s1[m] = cfg[MCFG_EN_BIT] && (block_s1 >= base) && (block_s1 <= limit);
      end

      // lowest matching range wins; ranges are not meant to overlap
      reg [1:0] pick_dec;
      reg [SPAN_W-1:0] pick_offset;
      reg [RCFG_WAYS_W-1:0] pick_ways;
      reg [RCFG_GRAN_W-1:0] pick_gran;
      reg [AMAP_LOCAL_BLOCK_W-1:0] pick_local;
      integer n;

      always @(*) begin
        pick_dec = DEC_NO_RANGE;
        pick_offset = {SPAN_W{1'b0}};
        pick_ways = {RCFG_WAYS_W{1'b0}};
        pick_gran = {RCFG_GRAN_W{1'b0}};
        pick_local = {AMAP_LOCAL_BLOCK_W{1'b0}};
        for (n = AMAP_RANGES - 1; n >= 0; n = n - 1) begin
          if (range_hit_s1[n]) begin
            pick_dec = range_home_s1[n] ? DEC_OK : DEC_OTHER_HOME;
            pick_offset = range_offset_s1[n*SPAN_W+:SPAN_W];
            pick_ways = cfg_s1[n*RANGE_CFG_W+RCFG_WAYS_LSB+:RCFG_WAYS_W];
            pick_gran = cfg_s1[n*RANGE_CFG_W+RCFG_GRAN_LSB+:RCFG_GRAN_W];
            pick_local = cfg_s1[n*RANGE_CFG_W+RCFG_LOCAL_LSB+:AMAP_LOCAL_BLOCK_W];
          end
        end
        if (|mmio_hit_s1) begin
          pick_dec = DEC_MMIO;
        end
      end

      assign copy_dec_s1[c*2+:2] = pick_dec;
      assign copy_offset_s1[c*SPAN_W+:SPAN_W] = pick_offset;
      assign copy_ways_s1[c*RCFG_WAYS_W+:RCFG_WAYS_W] = pick_ways;
      assign copy_gran_s1[c*RCFG_GRAN_W+:RCFG_GRAN_W] = pick_gran;
      assign copy_local_s1[c*AMAP_LOCAL_BLOCK_W+:AMAP_LOCAL_BLOCK_W] = pick_local;
    end
  endgenerate

  // stage 2 registers; the epoch is taken with the request so that a flip never splits it, and
  // it picks the copy only in s2 so that it stays off the compares
  reg valid_s2_q;
  reg [PORT_W-1:0] port_s2_q;
  reg [REQ_W-1:0] flit_s2_q;
  reg epoch_s2_q;
  reg [2*2-1:0] copy_dec_s2_q;
  reg [2*SPAN_W-1:0] copy_offset_s2_q;
  reg [2*RCFG_WAYS_W-1:0] copy_ways_s2_q;
  reg [2*RCFG_GRAN_W-1:0] copy_gran_s2_q;
  reg [2*AMAP_LOCAL_BLOCK_W-1:0] copy_local_s2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      epoch_s2_q <= 1'b0;
      copy_dec_s2_q <= {DEC_NO_RANGE, DEC_NO_RANGE};
    end else begin
      valid_s2_q <= ing_req_valid_s1;
      if (ing_req_valid_s1) begin
        epoch_s2_q <= rcfg_epoch;
        copy_dec_s2_q <= copy_dec_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_req_valid_s1) begin
      port_s2_q <= ing_req_port_s1;
      flit_s2_q <= ing_req_flit_s1;
      copy_offset_s2_q <= copy_offset_s1;
      copy_ways_s2_q <= copy_ways_s1;
      copy_gran_s2_q <= copy_gran_s1;
      copy_local_s2_q <= copy_local_s1;
    end
  end

  wire [1:0] dec_s2 = epoch_s2_q ? copy_dec_s2_q[2+:2] : copy_dec_s2_q[0+:2];
  wire [SPAN_W-1:0] offset_s2 = epoch_s2_q ? copy_offset_s2_q[SPAN_W+:SPAN_W] :
      copy_offset_s2_q[0+:SPAN_W];
  wire [RCFG_WAYS_W-1:0] ways_s2 = epoch_s2_q ? copy_ways_s2_q[RCFG_WAYS_W+:RCFG_WAYS_W] :
      copy_ways_s2_q[0+:RCFG_WAYS_W];
  wire [RCFG_GRAN_W-1:0] gran_s2 = epoch_s2_q ? copy_gran_s2_q[RCFG_GRAN_W+:RCFG_GRAN_W] :
      copy_gran_s2_q[0+:RCFG_GRAN_W];
  wire [AMAP_LOCAL_BLOCK_W-1:0] local_s2 = epoch_s2_q ?
      copy_local_s2_q[AMAP_LOCAL_BLOCK_W+:AMAP_LOCAL_BLOCK_W] :
      copy_local_s2_q[0+:AMAP_LOCAL_BLOCK_W];

  // s2: drop the interleave bits and move to the local window
  wire [BLOCK_LINE_W-1:0] inner_s2 = flit_s2_q[REQ_ADDR_LSB+LINE_OFF_W+:BLOCK_LINE_W];
  wire [STRETCH_W-1:0] relative_s2 = {offset_s2, inner_s2};
  reg [LOCAL_LINE_W-1:0] squeezed_s2;

  always @(*) begin
    case (ways_s2)
      2'd0: squeezed_s2 = relative_s2[LOCAL_LINE_W-1:0];
      2'd1: squeezed_s2 = relative_s2[LOCAL_LINE_W:1];
      2'd2: squeezed_s2 = relative_s2[LOCAL_LINE_W+1:2];
      default: squeezed_s2 = relative_s2[LOCAL_LINE_W+2:3];
    endcase
  end

  wire [BLOCK_LINE_W-1:0] keep_mask_s2 = ~({BLOCK_LINE_W{1'b1}} << gran_s2);
  wire [BLOCK_LINE_W-1:0] local_inner_s2 = (inner_s2 & keep_mask_s2) |
      (squeezed_s2[BLOCK_LINE_W-1:0] & ~keep_mask_s2);
  wire [AMAP_LOCAL_BLOCK_W-1:0] local_block_s2 =
      squeezed_s2[BLOCK_LINE_W+:AMAP_LOCAL_BLOCK_W] + local_s2;

  // stage 3 registers
  reg valid_s3_q;
  reg [PORT_W-1:0] port_s3_q;
  reg [REQ_W-1:0] flit_s3_q;
  reg epoch_s3_q;
  reg [1:0] dec_s3_q;
  reg [LOCAL_LINE_W-1:0] lline_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
      epoch_s3_q <= 1'b0;
      dec_s3_q   <= DEC_NO_RANGE;
    end else begin
      valid_s3_q <= valid_s2_q;
      if (valid_s2_q) begin
        epoch_s3_q <= epoch_s2_q;
        dec_s3_q   <= dec_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (valid_s2_q) begin
      port_s3_q  <= port_s2_q;
      flit_s3_q  <= flit_s2_q;
      lline_s3_q <= {local_block_s2, local_inner_s2};
    end
  end

  assign amap_req_valid_s3 = valid_s3_q;
  assign amap_req_port_s3 = port_s3_q;
  assign amap_req_flit_s3 = flit_s3_q;
  assign amap_req_lline_s3 = lline_s3_q;
  assign amap_req_dec_s3 = dec_s3_q;
  assign amap_req_epoch_s3 = epoch_s3_q;
  assign amap_busy = valid_s2_q || valid_s3_q;

  // range spans (limit - base) are registered to take a 20-bit subtract off the reverse path.
  // they lag a register write by one cycle, which only touches the copy not in use.
  reg [2*AMAP_RANGES*AMAP_BLOCK_W-1:0] span_q;
  reg [2*AMAP_RANGES-1:0] span_ok_q;

  generate
    for (r = 0; r < 2 * AMAP_RANGES; r = r + 1) begin : g_span
      localparam integer LSB = (r / AMAP_RANGES) * AMAP_CFG_W + (r % AMAP_RANGES) * RANGE_CFG_W;

      wire [ RANGE_CFG_W-1:0] cfg = reg_amap_cfg[LSB+:RANGE_CFG_W];
      wire [AMAP_BLOCK_W-1:0] base = cfg[RCFG_BASE_LSB+:AMAP_BLOCK_W];
      wire [AMAP_BLOCK_W-1:0] limit = cfg[RCFG_LIMIT_LSB+:AMAP_BLOCK_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          span_q[r*AMAP_BLOCK_W+:AMAP_BLOCK_W] <= {AMAP_BLOCK_W{1'b0}};
          span_ok_q[r] <= 1'b0;
        end else begin
          span_q[r*AMAP_BLOCK_W+:AMAP_BLOCK_W] <= limit - base;
          span_ok_q[r] <= cfg[RCFG_EN_BIT] && (limit >= base);
        end
      end
    end
  endgenerate

  // reverse decode: local window match, index reinsertion, base added back
  wire [AMAP_LOCAL_BLOCK_W-1:0] rev_block = bie_rev_lline[BLOCK_LINE_W+:AMAP_LOCAL_BLOCK_W];
  wire [BLOCK_LINE_W-1:0] rev_inner = bie_rev_lline[BLOCK_LINE_W-1:0];

  wire [AMAP_RANGES-1:0] rev_hit;
  wire [AMAP_RANGES*LINE_ADDR_W-1:0] rev_line;

  // The copy in use is registered per range with its masks, so that the epoch select and the
  // mask arithmetic stay off the reverse path. It lags a flip by one cycle, which is harmless
  // because a range that sockets cache must read the same in both copies across a flip.
  generate
    for (r = 0; r < AMAP_RANGES; r = r + 1) begin : g_rev
      localparam integer LOW = r * RANGE_CFG_W;
      localparam integer HIGH = AMAP_CFG_W + r * RANGE_CFG_W;

      wire [AMAP_BLOCK_W-1:0] span = rcfg_epoch ?
          span_q[(AMAP_RANGES+r)*AMAP_BLOCK_W+:AMAP_BLOCK_W] : span_q[r*AMAP_BLOCK_W+:AMAP_BLOCK_W];
      wire span_ok = rcfg_epoch ? span_ok_q[AMAP_RANGES+r] : span_ok_q[r];
      wire [RCFG_WAYS_W-1:0] ways = rcfg_epoch ? reg_amap_cfg[HIGH+RCFG_WAYS_LSB+:RCFG_WAYS_W] :
          reg_amap_cfg[LOW+RCFG_WAYS_LSB+:RCFG_WAYS_W];
      wire [RCFG_GRAN_W-1:0] gran = rcfg_epoch ? reg_amap_cfg[HIGH+RCFG_GRAN_LSB+:RCFG_GRAN_W] :
          reg_amap_cfg[LOW+RCFG_GRAN_LSB+:RCFG_GRAN_W];
      wire [RCFG_INDEX_W-1:0] index = rcfg_epoch ? reg_amap_cfg[HIGH+RCFG_INDEX_LSB+:RCFG_INDEX_W] :
          reg_amap_cfg[LOW+RCFG_INDEX_LSB+:RCFG_INDEX_W];
      wire [AMAP_BLOCK_W-1:0] base = rcfg_epoch ? reg_amap_cfg[HIGH+RCFG_BASE_LSB+:AMAP_BLOCK_W] :
          reg_amap_cfg[LOW+RCFG_BASE_LSB+:AMAP_BLOCK_W];
      wire [AMAP_LOCAL_BLOCK_W-1:0] local_base = rcfg_epoch ?
          reg_amap_cfg[HIGH+RCFG_LOCAL_LSB+:AMAP_LOCAL_BLOCK_W] :
          reg_amap_cfg[LOW+RCFG_LOCAL_LSB+:AMAP_LOCAL_BLOCK_W];

      wire [BLOCK_LINE_W-1:0] low_mask = ~({BLOCK_LINE_W{1'b1}} << gran);
      wire [RCFG_GRAN_W:0] index_top = {1'b0, gran} + {2'b00, ways};
      wire [BLOCK_LINE_W-1:0] index_mask = ~({BLOCK_LINE_W{1'b1}} << index_top) & ~low_mask;
      wire [BLOCK_LINE_W-1:0] index_field = {{(BLOCK_LINE_W - RCFG_INDEX_W) {1'b0}}, index} << gran;

      // copy in use
      reg [AMAP_BLOCK_W-1:0] span_use_q;
      reg span_ok_use_q;
      reg [RCFG_WAYS_W-1:0] ways_use_q;
      reg [AMAP_BLOCK_W-1:0] base_use_q;
      reg [AMAP_LOCAL_BLOCK_W-1:0] local_base_use_q;
      reg [BLOCK_LINE_W-1:0] low_mask_use_q;
      reg [BLOCK_LINE_W-1:0] index_mask_use_q;
      reg [BLOCK_LINE_W-1:0] index_field_use_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          span_use_q <= {AMAP_BLOCK_W{1'b0}};
          span_ok_use_q <= 1'b0;
          ways_use_q <= {RCFG_WAYS_W{1'b0}};
          base_use_q <= {AMAP_BLOCK_W{1'b0}};
          local_base_use_q <= {AMAP_LOCAL_BLOCK_W{1'b0}};
          low_mask_use_q <= {BLOCK_LINE_W{1'b0}};
          index_mask_use_q <= {BLOCK_LINE_W{1'b0}};
          index_field_use_q <= {BLOCK_LINE_W{1'b0}};
        end else begin
          span_use_q <= span;
          span_ok_use_q <= span_ok;
          ways_use_q <= ways;
          base_use_q <= base;
          local_base_use_q <= local_base;
          low_mask_use_q <= low_mask;
          index_mask_use_q <= index_mask & ~low_mask;
          index_field_use_q <= index_field & index_mask;
        end
      end

      // the local window wraps at the top of the local space, as the forward add does
      wire [AMAP_LOCAL_BLOCK_W-1:0] relative = rev_block - local_base_use_q;
      wire [SPAN_W-1:0] key_full = {relative, rev_inner[BLOCK_LINE_W-1-:MAX_WAYS_LOG]};
      wire [SPAN_W-1:0] key = key_full >> (MAX_WAYS_LOG[RCFG_WAYS_W-1:0] - ways_use_q);

      wire [BLOCK_LINE_W-1:0] spread = rev_inner << ways_use_q;
      wire [BLOCK_LINE_W-1:0] inner = (rev_inner & low_mask_use_q) | index_field_use_q |
          (spread & ~(low_mask_use_q | index_mask_use_q));
      wire [AMAP_BLOCK_W-1:0] block = base_use_q + {{(AMAP_BLOCK_W - SPAN_W) {1'b0}}, key};

      assign rev_hit[r] = span_ok_use_q && ({{(AMAP_BLOCK_W - SPAN_W) {1'b0}}, key} <= span_use_q);
      assign rev_line[r*LINE_ADDR_W+:LINE_ADDR_W] = {block, inner};
    end
  endgenerate

  reg rev_ok;
  reg [LINE_ADDR_W-1:0] rev_sline;

  always @(*) begin
    rev_ok = 1'b0;
    rev_sline = {LINE_ADDR_W{1'b0}};
    for (i = AMAP_RANGES - 1; i >= 0; i = i - 1) begin
      if (rev_hit[i]) begin
        rev_ok = 1'b1;
        rev_sline = rev_line[i*LINE_ADDR_W+:LINE_ADDR_W];
      end
    end
  end

  reg rev_valid_q;
  reg rev_ok_q;
  reg [LINE_ADDR_W-1:0] rev_sline_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rev_valid_q <= 1'b0;
      rev_ok_q <= 1'b0;
    end else begin
      rev_valid_q <= bie_rev_valid;
      if (bie_rev_valid) begin
        rev_ok_q <= rev_ok;
      end
    end
  end

  always @(posedge clk) begin
    if (bie_rev_valid) begin
      rev_sline_q <= rev_sline;
    end
  end

  assign amap_rev_valid = rev_valid_q;
  assign amap_rev_ok = rev_ok_q;
  assign amap_rev_sline = rev_sline_q;

endmodule
