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

endmodule
