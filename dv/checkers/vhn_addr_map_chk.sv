module vhn_addr_map_chk (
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

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [2*AMAP_CFG_W-1:0] reg_amap_cfg;
  input logic rcfg_epoch;
  input logic ing_req_valid_s1;
  input logic [PORT_W-1:0] ing_req_port_s1;
  input logic [REQ_W-1:0] ing_req_flit_s1;
  input logic amap_req_valid_s3;
  input logic [PORT_W-1:0] amap_req_port_s3;
  input logic [REQ_W-1:0] amap_req_flit_s3;
  input logic [LOCAL_LINE_W-1:0] amap_req_lline_s3;
  input logic [1:0] amap_req_dec_s3;
  input logic amap_req_epoch_s3;
  input logic amap_busy;
  input logic bie_rev_valid;
  input logic [LOCAL_LINE_W-1:0] bie_rev_lline;
  input logic amap_rev_valid;
  input logic amap_rev_ok;
  input logic [LINE_ADDR_W-1:0] amap_rev_sline;


  typedef struct packed {
    logic [1:0] dec;
    logic [LOCAL_LINE_W-1:0] lline;
  } fwd_result_t;

  typedef struct packed {
    logic ok;
    logic [LINE_ADDR_W-1:0] sline;
  } rev_result_t;

  // byte-address model of the map, written from the register description
  function automatic longint unsigned field(input logic [AMAP_CFG_W-1:0] cfg, input int lsb,
                                            input int width);
    longint unsigned value = 0;
    for (int b = 0; b < width; b++) value[b] = cfg[lsb+b];
    return value;
  endfunction

  function automatic fwd_result_t model_forward(input logic [AMAP_CFG_W-1:0] cfg,
                                                input longint unsigned addr);
    fwd_result_t result = '{dec: DEC_NO_RANGE, lline: '0};
    longint unsigned block = addr >> AMAP_BLOCK_LSB;
    bit found = 0;
    for (int r = 0; r < AMAP_RANGES && !found; r++) begin
      int lsb = r * RANGE_CFG_W;
      longint unsigned base = field(cfg, lsb + RCFG_BASE_LSB, AMAP_BLOCK_W);
      longint unsigned limit = field(cfg, lsb + RCFG_LIMIT_LSB, AMAP_BLOCK_W);
      int ways = int'(field(cfg, lsb + RCFG_WAYS_LSB, RCFG_WAYS_W));
      int pos = LINE_OFF_W + int'(field(cfg, lsb + RCFG_GRAN_LSB, RCFG_GRAN_W));
      longint unsigned index = field(cfg, lsb + RCFG_INDEX_LSB, RCFG_INDEX_W);
      longint unsigned local_base = field(cfg, lsb + RCFG_LOCAL_LSB, AMAP_LOCAL_BLOCK_W);
      if (cfg[lsb+RCFG_EN_BIT] && block >= base && block <= limit) begin
        longint unsigned mask = (64'd1 << ways) - 1;
        longint unsigned offset = addr - (base << AMAP_BLOCK_LSB);
        longint unsigned removed = ((offset >> (pos + ways)) << pos) |
            (offset & ((64'd1 << pos) - 1));
        longint unsigned local_addr = removed + (local_base << AMAP_BLOCK_LSB);
        found = 1;
        result.dec = (((addr >> pos) & mask) == (index & mask)) ? DEC_OK : DEC_OTHER_HOME;
        result.lline = LOCAL_LINE_W'(local_addr >> LINE_OFF_W);
      end
    end
    for (int m = 0; m < AMAP_MMIO; m++) begin
      int lsb = AMAP_RANGES * RANGE_CFG_W + m * MMIO_CFG_W;
      if (cfg[lsb+MCFG_EN_BIT] && block >= field(
              cfg, lsb + MCFG_BASE_LSB, AMAP_BLOCK_W
          ) && block <= field(
              cfg, lsb + MCFG_LIMIT_LSB, AMAP_BLOCK_W
          ))
        result.dec = DEC_MMIO;
    end
    return result;
  endfunction

  function automatic rev_result_t model_reverse(input logic [AMAP_CFG_W-1:0] cfg,
                                                input longint unsigned local_addr);
    rev_result_t result = '{ok: 1'b0, sline: '0};
    for (int r = 0; r < AMAP_RANGES && !result.ok; r++) begin
      int lsb = r * RANGE_CFG_W;
      longint unsigned base = field(cfg, lsb + RCFG_BASE_LSB, AMAP_BLOCK_W);
      longint unsigned limit = field(cfg, lsb + RCFG_LIMIT_LSB, AMAP_BLOCK_W);
      int ways = int'(field(cfg, lsb + RCFG_WAYS_LSB, RCFG_WAYS_W));
      int pos = LINE_OFF_W + int'(field(cfg, lsb + RCFG_GRAN_LSB, RCFG_GRAN_W));
      longint unsigned index = field(cfg, lsb + RCFG_INDEX_LSB, RCFG_INDEX_W);
      longint unsigned local_base = field(cfg, lsb + RCFG_LOCAL_LSB, AMAP_LOCAL_BLOCK_W);
      if (cfg[lsb+RCFG_EN_BIT] && base <= limit) begin
        longint unsigned mask = (64'd1 << ways) - 1;
        longint unsigned relative = (local_addr - (local_base << AMAP_BLOCK_LSB)) &
            ((64'd1 << LOCAL_ADDR_W) - 1);
        longint unsigned window = ((limit - base + 1) << AMAP_BLOCK_LSB) >> ways;
        if (relative < window) begin
          longint unsigned system = ((relative >> pos) << (pos + ways)) |
              ((index & mask) << pos) | (relative & ((64'd1 << pos) - 1));
          system = system + (base << AMAP_BLOCK_LSB);
          result.ok = 1'b1;
          result.sline = system[SYS_ADDR_W-1:LINE_OFF_W];
        end
      end
    end
    return result;
  endfunction

  logic [AMAP_CFG_W-1:0] cfg_now;
  logic [AMAP_CFG_W-1:0] cfg_prev;
  fwd_result_t expect_s1;
  rev_result_t expect_rev;

  always_comb begin
    cfg_now = rcfg_epoch ? reg_amap_cfg[2*AMAP_CFG_W-1:AMAP_CFG_W] : reg_amap_cfg[AMAP_CFG_W-1:0];
    expect_s1 = model_forward(cfg_now, 64'(ing_req_flit_s1[REQ_ADDR_LSB+:SYS_ADDR_W]));
    expect_rev = model_reverse(cfg_prev, 64'({bie_rev_lline, {LINE_OFF_W{1'b0}}}));
  end

  // the reverse decode reads the copy that was in use one cycle earlier
  always_ff @(posedge clk) cfg_prev <= cfg_now;

  // request and expected results delayed to the answer cycle
  logic [2:0] age;
  logic [2:0] valid_d;
  logic [PORT_W-1:0] port_d[2];
  logic [REQ_W-1:0] flit_d[2];
  logic [1:0] epoch_d;
  fwd_result_t expect_d[2];
  logic rev_valid_d;
  rev_result_t expect_rev_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age <= '0;
      valid_d <= '0;
      rev_valid_d <= 1'b0;
    end else begin
      if (age != 3'd7) age <= age + 3'd1;
      valid_d <= {valid_d[1:0], ing_req_valid_s1};
      rev_valid_d <= bie_rev_valid;
    end
  end

  always_ff @(posedge clk) begin
    port_d <= '{ing_req_port_s1, port_d[0]};
    flit_d <= '{ing_req_flit_s1, flit_d[0]};
    epoch_d <= {epoch_d[0], rcfg_epoch};
    expect_d <= '{expect_s1, expect_d[0]};
    expect_rev_d <= expect_rev;
  end

  // disable iff samples the asynchronous reset, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET
  a_fwd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) amap_req_valid_s3 == valid_d[1]);

  a_fwd_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    amap_req_valid_s3 |-> amap_req_port_s3 == port_d[1] && amap_req_flit_s3 == flit_d[1] &&
      amap_req_epoch_s3 == epoch_d[1]);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) amap_busy == (|valid_d[1:0]));

  a_rev_latency :
  assert property (@(posedge clk) disable iff (!rst_n) amap_rev_valid == rev_valid_d);

  a_fwd_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
    amap_req_valid_s3 |-> amap_req_dec_s3 == expect_d[1].dec);

  a_fwd_local_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    amap_req_valid_s3 && amap_req_dec_s3 == DEC_OK |-> amap_req_lline_s3 == expect_d[1].lline);

  a_rev_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    amap_rev_valid |-> amap_rev_ok == expect_rev_d.ok &&
      (!amap_rev_ok || amap_rev_sline == expect_rev_d.sline));

  // an epoch flip never lands on a request in the decode stages
  a_epoch_flip_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    age != 3'd0 && rcfg_epoch != epoch_d[0] |-> valid_d == 3'b000);

  c_fwd_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
    amap_req_valid_s3 && amap_req_dec_s3 == DEC_OK);
  c_fwd_other_home :
  cover property (@(posedge clk) disable iff (!rst_n)
    amap_req_valid_s3 && amap_req_dec_s3 == DEC_OTHER_HOME);
  c_fwd_mmio :
  cover property (@(posedge clk) disable iff (!rst_n)
    amap_req_valid_s3 && amap_req_dec_s3 == DEC_MMIO);
  c_rev_miss :
  cover property (@(posedge clk) disable iff (!rst_n) amap_rev_valid && !amap_rev_ok);
  // verilator lint_on SYNCASYNCNET

endmodule

bind vhn_addr_map vhn_addr_map_chk u_chk (.*);
