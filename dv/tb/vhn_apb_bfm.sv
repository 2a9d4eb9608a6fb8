module vhn_apb_bfm (
    input  logic                                 clk,
    output logic                                 psel,
    output logic                                 penable,
    output logic                                 pwrite,
    output logic [vhn_tb_pkg::APB_ADDR_W-1:0]    paddr,
    output logic [                      31:0]    pwdata,
    input  logic [                      31:0]    prdata,
    input  logic                                 pready,
    input  logic                                 pslverr
);

  import vhn_tb_pkg::*;

  int timeout_cycles = 100000;
  bit trace = $test$plusargs("APB_TRACE");

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
  end

  task automatic access(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit err);
    int waited;
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > timeout_cycles) begin
        tb_error($sformatf("APB access to %h never completed", addr));
        break;
      end
    end while (!pready);
    rdata = prdata;
    err = pslverr;
    if (trace) $display("%0d APB %s %h %h err %0d", cycle, write ? "write" : "read", addr, write ? wdata : rdata, err);
    psel <= 0;
    penable <= 0;
  endtask

  // the end of one access of a pair: a command or clear write takes one wait state, every
  // other access none
  task automatic pair_ready(input bit write, input logic [APB_ADDR_W-1:0] addr);
    @(posedge clk);
    if (!pready) begin
      if (!(write && (addr == REG_CMD || addr == REG_ERR_CLEAR || addr == REG_PERF_CTRL)))
        tb_error($sformatf("APB access to %h took a wait state", addr));
      @(posedge clk);
      if (!pready) tb_error($sformatf("APB access to %h took two wait states", addr));
    end
  endtask

  // two transfers with psel held, the second setup phase in the cycle after the first access phase
  // ends
  task automatic pair(input bit write0, input logic [APB_ADDR_W-1:0] addr0, input logic [31:0] wdata0,
                      output logic [31:0] rdata0, output bit err0, input bit write1,
                      input logic [APB_ADDR_W-1:0] addr1, input logic [31:0] wdata1, output logic [31:0] rdata1,
                      output bit err1);
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write0;
    paddr <= addr0;
    pwdata <= wdata0;
    @(posedge clk);
    penable <= 1;
    pair_ready(write0, addr0);
    rdata0 = prdata;
    err0 = pslverr;

    penable <= 0;
    pwrite <= write1;
    paddr <= addr1;
    pwdata <= wdata1;
    @(posedge clk);
    penable <= 1;
    pair_ready(write1, addr1);
    rdata1 = prdata;
    err1 = pslverr;
    if (trace)
      $display("%0d APB pair %h err %0d, %h err %0d", cycle, addr0, err0, addr1, err1);
    psel <= 0;
    penable <= 0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    access(1, addr, data, unused, err);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data, output bit err);
    access(0, addr, '0, data, err);
  endtask

  task automatic write_ok(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) tb_error($sformatf("APB write %h = %h answered with PSLVERR", addr, data));
  endtask

  task automatic read_ok(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) tb_error($sformatf("APB read %h answered with PSLVERR", addr));
  endtask

  // poll until (register & mask) == value
  task automatic poll(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      input int max_reads, output bit ok);
    logic [31:0] data;
    ok = 0;
    for (int i = 0; i < max_reads; i++) begin
      read_ok(addr, data);
      if ((data & mask) == value) begin
        ok = 1;
        return;
      end
      repeat (8) @(posedge clk);
    end
  endtask

  // reconfiguration command; refused is the command status bit after the command finished
  task automatic command(input logic [3:0] op, input logic [15:0] arg, input int max_reads, output bit refused,
                         output bit done);
    logic [31:0] st;
    write_ok(REG_CMD, {arg, 12'd0, op});
    done = 0;
    refused = 0;
    for (int i = 0; i < max_reads; i++) begin
      read_ok(REG_CMD_STATUS, st);
      if (!st[CMDST_BUSY_BIT]) begin
        done = 1;
        refused = st[CMDST_REFUSED_BIT];
        return;
      end
      repeat (16) @(posedge clk);
    end
  endtask

endmodule
