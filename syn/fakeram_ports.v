// ports of the ASAP7 RAM macros that vhn_ram_sp instantiates under synthesis

module fakeram7_64x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [255:0] wd_in;
  output wire [255:0] rd_out;
endmodule

module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [6:0] addr_in;
  input wire [63:0] wd_in;
  output wire [63:0] rd_out;
endmodule

module fakeram7_2048x39 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [10:0] addr_in;
  input wire [38:0] wd_in;
  output wire [38:0] rd_out;
endmodule
