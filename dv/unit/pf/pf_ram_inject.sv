`timescale 1ns / 1ps

package pf_inject_pkg;
  longint cycle;
  bit armed;
  longint stamp;
  int bit_a;
  int bit_b;
  int flips;
endpackage

// records each RAM's last write and flips stored bits on request; simulation builds use the behavioural model
module pf_ram_inject #(
    parameter integer WIDTH  = 39,
    parameter integer ADDR_W = 11
) (
    input logic clk,
    input logic ce,
    input logic we,
    input logic [ADDR_W-1:0] addr
);

  longint last_write = -1;
  logic [ADDR_W-1:0] last_addr;

  always @(posedge clk) begin
    if (ce && we) begin
      last_write = pf_inject_pkg::cycle;
      last_addr  = addr;
    end
  end

  // flip on the falling edge, away from the RAM's own read and write
  always @(negedge clk) begin
    logic [WIDTH-1:0] mask;
    if (pf_inject_pkg::armed && (pf_inject_pkg::stamp == last_write)) begin
      mask = '0;
      mask[pf_inject_pkg::bit_a%WIDTH] = 1'b1;
      if (pf_inject_pkg::bit_b >= 0) mask[pf_inject_pkg::bit_b%WIDTH] = 1'b1;
      vhn_ram_sp.g_model.mem_q[last_addr] = vhn_ram_sp.g_model.mem_q[last_addr] ^ mask;
      pf_inject_pkg::flips++;
      last_write = -1;
    end
  end

endmodule

bind vhn_ram_sp pf_ram_inject #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_inject (
    .clk (clk),
    .ce  (ce),
    .we  (we),
    .addr(addr)
);
