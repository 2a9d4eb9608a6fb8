module vhn_ram_sp #(
    parameter integer DEPTH  = 2048,
    parameter integer WIDTH  = 39,
    parameter integer ADDR_W = 11
) (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  input wire clk;
  input wire ce;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  // macro choice
  localparam integer KIND_MODEL = 0;
  localparam integer KIND_64X256 = 1;
  localparam integer KIND_128X64 = 2;
  localparam integer KIND_2048X39 = 3;

`ifdef SYNTHESIS
  // arrays over 4,096 bits must be macros, because synthesis and the layout flow refuse larger
  // register arrays; the macros have no write mask, so wide words are split into tiles side by side
  localparam integer MACRO_MIN_BITS = 4097;
  localparam integer KIND = (DEPTH * WIDTH < MACRO_MIN_BITS) ? KIND_MODEL :
                            (DEPTH <= 64)                   ? KIND_64X256 :
                            (DEPTH <= 128)                  ? KIND_128X64 :
                            (DEPTH <= 2048)                 ? KIND_2048X39 : KIND_MODEL;
`else
  localparam integer KIND = KIND_MODEL;
`endif

  generate
    if (KIND == KIND_64X256) begin : g_64x256
      localparam integer TILE_W = 256;
      localparam integer TILE_ADDR_W = 6;
      localparam integer TILES = (WIDTH + TILE_W - 1) / TILE_W;
      wire [TILES*TILE_W-1:0] tile_wdata;
      // the padding bits of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILES*TILE_W-1:0] tile_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ TILE_ADDR_W-1:0] tile_addr;
      genvar t;

      assign tile_wdata[WIDTH-1:0] = wdata;
      if (TILES * TILE_W > WIDTH) begin : g_wpad
        assign tile_wdata[TILES*TILE_W-1:WIDTH] = {(TILES * TILE_W - WIDTH) {1'b0}};
      end
      assign tile_addr[ADDR_W-1:0] = addr;
      if (TILE_ADDR_W > ADDR_W) begin : g_apad
        assign tile_addr[TILE_ADDR_W-1:ADDR_W] = {(TILE_ADDR_W - ADDR_W) {1'b0}};
      end

      for (t = 0; t < TILES; t = t + 1) begin : g_tile
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[t*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[t*TILE_W+:TILE_W])
        );
      end

      assign rdata = tile_rdata[WIDTH-1:0];
    end else if (KIND == KIND_128X64) begin : g_128x64
      localparam integer TILE_W = 64;
      localparam integer TILE_ADDR_W = 7;
      localparam integer TILES = (WIDTH + TILE_W - 1) / TILE_W;
      wire [TILES*TILE_W-1:0] tile_wdata;
      // the padding bits of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILES*TILE_W-1:0] tile_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ TILE_ADDR_W-1:0] tile_addr;
      genvar t;

      assign tile_wdata[WIDTH-1:0] = wdata;
      if (TILES * TILE_W > WIDTH) begin : g_wpad
        assign tile_wdata[TILES*TILE_W-1:WIDTH] = {(TILES * TILE_W - WIDTH) {1'b0}};
      end
      assign tile_addr[ADDR_W-1:0] = addr;
      if (TILE_ADDR_W > ADDR_W) begin : g_apad
        assign tile_addr[TILE_ADDR_W-1:ADDR_W] = {(TILE_ADDR_W - ADDR_W) {1'b0}};
      end

      for (t = 0; t < TILES; t = t + 1) begin : g_tile
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[t*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[t*TILE_W+:TILE_W])
        );
      end

      assign rdata = tile_rdata[WIDTH-1:0];
    end else if (KIND == KIND_2048X39) begin : g_2048x39
      localparam integer TILE_W = 39;
      localparam integer TILE_ADDR_W = 11;
      localparam integer TILES = (WIDTH + TILE_W - 1) / TILE_W;
      wire [TILES*TILE_W-1:0] tile_wdata;
      // the padding bits of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILES*TILE_W-1:0] tile_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ TILE_ADDR_W-1:0] tile_addr;
      genvar t;

      assign tile_wdata[WIDTH-1:0] = wdata;
      if (TILES * TILE_W > WIDTH) begin : g_wpad
        assign tile_wdata[TILES*TILE_W-1:WIDTH] = {(TILES * TILE_W - WIDTH) {1'b0}};
      end
      assign tile_addr[ADDR_W-1:0] = addr;
      if (TILE_ADDR_W > ADDR_W) begin : g_apad
        assign tile_addr[TILE_ADDR_W-1:ADDR_W] = {(TILE_ADDR_W - ADDR_W) {1'b0}};
      end

      for (t = 0; t < TILES; t = t + 1) begin : g_tile
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata[t*TILE_W+:TILE_W]),
            .rd_out (tile_rdata[t*TILE_W+:TILE_W])
        );
      end

      assign rdata = tile_rdata[WIDTH-1:0];
    end else begin : g_model
      // behavioural model; synthesis maps arrays over 4,096 bits to the platform's macros
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_q[addr] <= wdata;
          end else begin
            rdata_q <= mem_q[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
