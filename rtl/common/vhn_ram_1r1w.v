module vhn_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 512,
    parameter integer ADDR_W = 6
) (
    clk,
    we,
    waddr,
    wdata,
    re,
    raddr,
    rdata
);

  input wire clk;
  input wire we;
  input wire [ADDR_W-1:0] waddr;
  input wire [WIDTH-1:0] wdata;
  input wire re;
  input wire [ADDR_W-1:0] raddr;
  output wire [WIDTH-1:0] rdata;

  // macro choice
  localparam integer KIND_MODEL = 0;
  localparam integer KIND_64X64 = 1;

`ifdef SYNTHESIS
  // arrays over 4,096 bits must be macros, because synthesis and the layout flow refuse larger
  // register arrays
  localparam integer MACRO_MIN_BITS = 4097;
  localparam integer KIND = (DEPTH * WIDTH < MACRO_MIN_BITS) ? KIND_MODEL :
                            (DEPTH <= 64)                   ? KIND_64X64 : KIND_MODEL;
`else
  localparam integer KIND = KIND_MODEL;
`endif

  generate
    if (KIND == KIND_64X64) begin : g_64x64
      localparam integer TILE_W = 64;
      localparam integer TILE_ADDR_W = 6;
      localparam integer TILES = (WIDTH + TILE_W - 1) / TILE_W;
      wire [TILES*TILE_W-1:0] tile_wdata;
      // the padding bits of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TILES*TILE_W-1:0] tile_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ TILE_ADDR_W-1:0] tile_waddr;
      wire [ TILE_ADDR_W-1:0] tile_raddr;
      genvar t;

      assign tile_wdata[WIDTH-1:0] = wdata;
      if (TILES * TILE_W > WIDTH) begin : g_wpad
        assign tile_wdata[TILES*TILE_W-1:WIDTH] = {(TILES * TILE_W - WIDTH) {1'b0}};
      end
      assign tile_waddr[ADDR_W-1:0] = waddr;
      assign tile_raddr[ADDR_W-1:0] = raddr;
      if (TILE_ADDR_W > ADDR_W) begin : g_apad
        assign tile_waddr[TILE_ADDR_W-1:ADDR_W] = {(TILE_ADDR_W - ADDR_W) {1'b0}};
        assign tile_raddr[TILE_ADDR_W-1:ADDR_W] = {(TILE_ADDR_W - ADDR_W) {1'b0}};
      end

      // whole words only, so every mask bit is on
      for (t = 0; t < TILES; t = t + 1) begin : g_tile
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata[t*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[t*TILE_W+:TILE_W])
        );
      end

      assign rdata = tile_rdata[WIDTH-1:0];
    end else begin : g_model
      // behavioural model; synthesis maps arrays over 4,096 bits to the platform's macros
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem_q[waddr] <= wdata;
        end
      end

`ifdef SYNTHESIS
      always @(posedge clk) begin
        if (re) begin
          rdata_q <= mem_q[raddr];
        end
      end
`else
      // The macros leave a read of the row written in the same cycle undefined, so the model
      // returns unknown bits for it and a caller that lets the two meet fails its data checks.
      always @(posedge clk) begin
        if (re) begin
          rdata_q <= (we && (waddr == raddr)) ? {WIDTH{1'bx}} : mem_q[raddr];
        end
      end
`endif

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
