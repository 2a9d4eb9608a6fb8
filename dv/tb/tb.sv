`timescale 1ns / 1ps

module tb #(
    parameter integer TRK_N = 128,
    parameter integer TRK_WB_N = 4,
    parameter integer TRK_EV_N = 20,
    parameter integer TRK_SWEEP_N = 32,
    parameter integer PF_SETS = 8192,
    parameter integer WB_LINES = 64
);

  import vhn_tb_pkg::*;
  import vhn_ref_pkg::*;

  logic clk = 0;
  logic rst_n = 1;

  // a falling edge before the first clock edge, so every asynchronous reset takes effect at once
  initial #0.1 rst_n = 0;

  always #1.25 clk = ~clk;
  always @(negedge clk) cycle++;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // socket ports
  wire [NUM_PORTS-1:0] req_in_valid;
  wire [NUM_PORTS*REQ_W-1:0] req_in_flit;
  wire [NUM_PORTS-1:0] req_in_credit;
  wire [NUM_PORTS-1:0] rsp_in_valid;
  wire [NUM_PORTS*RSP_HDR_W-1:0] rsp_in_hdr;
  wire [NUM_PORTS*LINE_BITS-1:0] rsp_in_data;
  wire [NUM_PORTS*LINE_BYTES-1:0] rsp_in_mask;
  wire [NUM_PORTS-1:0] rsp_in_credit;
  wire [NUM_PORTS-1:0] prb_out_valid;
  wire [NUM_PORTS*PRB_W-1:0] prb_out_flit;
  wire [NUM_PORTS-1:0] prb_out_credit;
  wire [NUM_PORTS-1:0] rsp_out_valid;
  wire [NUM_PORTS*RSP_HDR_W-1:0] rsp_out_hdr;
  wire [NUM_PORTS*LINE_BITS-1:0] rsp_out_data;
  wire [NUM_PORTS-1:0] rsp_out_credit;
  wire [NUM_PORTS-1:0] link_up;

  // memory port
  wire m_axi_arvalid;
  wire m_axi_arready;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [LOCAL_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_rvalid;
  wire m_axi_rready;
  wire [AXI_ID_W-1:0] m_axi_rid;
  wire [LINE_BITS-1:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;
  wire m_axi_ruser;
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [LOCAL_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  wire m_axi_wready;
  wire [LINE_BITS-1:0] m_axi_wdata;
  wire [LINE_BYTES-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wuser;
  wire m_axi_bvalid;
  wire m_axi_bready;
  wire [AXI_ID_W-1:0] m_axi_bid;
  wire [1:0] m_axi_bresp;

  // registers and status
  wire psel;
  wire penable;
  wire pwrite;
  wire [APB_ADDR_W-1:0] paddr;
  wire [31:0] pwdata;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire home_ready;
  wire irq_error;
  wire sync_flood_req;
  wire reconfig_busy;

  // a netlist has its sizes built in, and the testbench is given the same ones
`ifdef VHN_NETLIST
  vhn_top dut (
`else
  vhn_top #(
      .TRK_N(TRK_N),
      .TRK_WB_N(TRK_WB_N),
      .TRK_EV_N(TRK_EV_N),
      .TRK_SWEEP_N(TRK_SWEEP_N),
      .PF_SETS(PF_SETS),
      .WB_LINES(WB_LINES)
  ) dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .req_in_valid(req_in_valid),
      .req_in_flit(req_in_flit),
      .req_in_credit(req_in_credit),
      .rsp_in_valid(rsp_in_valid),
      .rsp_in_hdr(rsp_in_hdr),
      .rsp_in_data(rsp_in_data),
      .rsp_in_mask(rsp_in_mask),
      .rsp_in_credit(rsp_in_credit),
      .prb_out_valid(prb_out_valid),
      .prb_out_flit(prb_out_flit),
      .prb_out_credit(prb_out_credit),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_hdr(rsp_out_hdr),
      .rsp_out_data(rsp_out_data),
      .rsp_out_credit(rsp_out_credit),
      .link_up(link_up),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .home_ready(home_ready),
      .irq_error(irq_error),
      .sync_flood_req(sync_flood_req),
      .reconfig_busy(reconfig_busy)
  );

  // one socket and link per port
  genvar gp;
  for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_port
    vhn_link_bfm link (
        .clk(clk),
        .port(gp),
        .home_ready(home_ready),
        .req_in_valid(req_in_valid[gp]),
        .req_in_flit(req_in_flit[gp*REQ_W+:REQ_W]),
        .req_in_credit(req_in_credit[gp]),
        .rsp_in_valid(rsp_in_valid[gp]),
        .rsp_in_hdr(rsp_in_hdr[gp*RSP_HDR_W+:RSP_HDR_W]),
        .rsp_in_data(rsp_in_data[gp*LINE_BITS+:LINE_BITS]),
        .rsp_in_mask(rsp_in_mask[gp*LINE_BYTES+:LINE_BYTES]),
        .rsp_in_credit(rsp_in_credit[gp]),
        .prb_out_valid(prb_out_valid[gp]),
        .prb_out_flit(prb_out_flit[gp*PRB_W+:PRB_W]),
        .prb_out_credit(prb_out_credit[gp]),
        .rsp_out_valid(rsp_out_valid[gp]),
        .rsp_out_hdr(rsp_out_hdr[gp*RSP_HDR_W+:RSP_HDR_W]),
        .rsp_out_data(rsp_out_data[gp*LINE_BITS+:LINE_BITS]),
        .rsp_out_credit(rsp_out_credit[gp]),
        .link_up(link_up[gp])
    );

    vhn_socket_bfm sock (
        .clk (clk),
        .port(gp)
    );
  end

  vhn_axi_mem mem (
      .clk(clk),
      .rst_n(rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .ruser(m_axi_ruser),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wuser(m_axi_wuser),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp)
  );

  vhn_apb_bfm apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // a removal with flush starts refusing the departing socket's cache reads as its command is
  // written (the wait state of the write), in every mode; a test that sees the command refused
  // cancels the window
  always @(posedge clk)
    if (psel && penable && !pready && pwrite && paddr == REG_CMD &&
        pwdata[CMD_OP_W-1:0] == CMD_REMOVE_SOCKET &&
        reconfig_busy === 1'b0)
      grants_refused_begin(int'(pwdata[16+:3]), cycle);

  vhn_global_chk #(
      .PF_SETS(PF_SETS)
  ) chk (
      .clk(clk)
  );

`ifdef VHN_NETLIST
  vhn_netlist_chk u_netlist_chk (
      .clk(clk),
      .rst_n(rst_n),
      .req_in_credit(req_in_credit),
      .rsp_in_credit(rsp_in_credit),
      .prb_out_valid(prb_out_valid),
      .rsp_out_valid(rsp_out_valid),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_bready(m_axi_bready),
      .pready(pready),
      .pslverr(pslverr),
      .home_ready(home_ready),
      .irq_error(irq_error),
      .sync_flood_req(sync_flood_req),
      .reconfig_busy(reconfig_busy)
  );
`endif

  string test_name;
  longint watchdog_limit;
  longint reset_release_cycle;
  int seed;

  // cycle watchdog
  always @(posedge clk)
    if (cycle >= watchdog_limit) begin
      $display("%0d ERROR watchdog expired", cycle);
      $display("FAIL %s: watchdog at cycle %0d, %0d errors", test_name, cycle, errors + 1);
      $error("watchdog");
      $finish;
    end

  // requests sent after tx_stop was set are held by the links
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // reset of the home and its memory controller, then wait for home_ready
  task automatic reset_home(int hold, bit wait_ready = 1);
    tx_stop = 1;
    @(posedge clk);
    @(posedge clk);
    @(negedge clk) rst_n = 0;
    home_reset();
    map_valid = 0;
    for (int p = 0; p < NUM_PORTS; p++) socket_enabled[p] = 1;
    ref_mode = MODE_BROADCAST;
    mode_uncertain = 0;
    repeat (hold) @(posedge clk);
    @(negedge clk) rst_n = 1;
    reset_release_cycle = cycle;
    tx_stop = 0;
    if (wait_ready) wait_home_ready();
  endtask

  task automatic wait_home_ready();
    longint limit;
    limit = PF_SETS / PF_BANKS + 2 + 32 + 4;
    while (!home_ready && cycle - reset_release_cycle <= limit + 1000) @(posedge clk);
    if (!home_ready) tb_error("home_ready did not rise");
    else if (cycle - reset_release_cycle > limit)
      tb_error($sformatf("home_ready rose %0d cycles after reset, limit %0d", cycle - reset_release_cycle,
                         limit));
  endtask

  // commands: write CMD, wait for STATUS.BUSY to clear, report refusal
  task automatic run_command(logic [3:0] op, logic [15:0] arg, output bit refused);
    logic [31:0] st;
    bit ok;
    apb.write_ok(REG_CMD, {arg, 12'd0, op});
    apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 200000, ok);
    if (!ok) tb_error($sformatf("command %0d still busy", op));
    apb.read_ok(REG_CMD_STATUS, st);
    refused = st[CMDST_REFUSED_BIT];
  endtask

  task automatic expect_command(logic [3:0] op, logic [15:0] arg);
    bit refused;
    run_command(op, arg, refused);
    if (refused) tb_error($sformatf("command %0d with argument %h was refused", op, arg));
  endtask

  // one DRAM range in the copy that is not in use, then an epoch switch
  task automatic configure_map(longint base_block = 1, longint limit_block = 1, longint local_block = 0);
    logic [31:0] st;
    logic [11:0] copy;
    apb.read_ok(REG_STATUS, st);
    copy = st[STATUS_EPOCH_BIT] ? REG_AMAP0_BASE : REG_AMAP1_BASE;
    apb.write_ok(copy + AMAP_RANGE_BASE_OFS, 32'(base_block));
    apb.write_ok(copy + AMAP_RANGE_LIMIT_OFS, 32'(limit_block));
    apb.write_ok(copy + AMAP_RANGE_LOCAL_OFS, 32'(local_block));
    apb.write_ok(copy + AMAP_RANGE_CTRL_OFS, 32'h1);
    order_epoch_begin();
    expect_command(CMD_EPOCH_SWITCH, 16'd0);
    order_epoch_end();
    apb.read_ok(REG_STATUS, st);
    if (st[STATUS_EPOCH_BIT] != (copy == REG_AMAP1_BASE))
      tb_error("STATUS.EPOCH did not flip on the epoch switch");
    map_base_block = base_block;
    map_limit_block = limit_block;
    map_local_block = local_block;
    map_valid = 1;
  endtask

  task automatic read_mode(output logic [1:0] mode);
    logic [31:0] st;
    apb.read_ok(REG_STATUS, st);
    mode = st[STATUS_MODE_LSB+:2];
  endtask

  // broadcast to directed through warm-up
  task automatic enter_directed();
    logic [1:0] mode;
    mode_uncertain = 1;
    mode_epoch++;
    expect_command(CMD_DIRECTED, 16'd0);
    read_mode(mode);
    if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up, expected directed", mode));
    ref_mode = MODE_DIRECTED;
    mode_uncertain = 0;
  endtask

  task automatic enter_broadcast();
    logic [1:0] mode;
    mode_uncertain = 1;
    mode_epoch++;
    expect_command(CMD_BROADCAST, 16'd0);
    read_mode(mode);
    if (mode != MODE_BROADCAST) tb_error($sformatf("mode %0d, expected broadcast", mode));
    ref_mode = MODE_BROADCAST;
    mode_uncertain = 0;
  endtask

  // socket ID of each port, 3 bits per port
  task automatic set_port_socket(int socket_of_port[NUM_PORTS]);
    logic [31:0] v;
    v = '0;
    for (int p = 0; p < NUM_PORTS; p++) v[3*p+:3] = 3'(socket_of_port[p]);
    apb.write_ok(REG_PORT_SOCKET, v);
    for (int p = 0; p < NUM_PORTS; p++) port_socket[p] = socket_of_port[p];
  endtask

  task automatic add_socket(int socket);
    expect_command(CMD_ADD_SOCKET, 16'(socket));
  endtask

  // socket commands
  function automatic sock_cmd_t mk(sock_op_e op, lineaddr_t line);
    sock_cmd_t c;
    c = '{default: '0};
    c.op = op;
    c.addr = addr_of(line);
    c.mask = '1;
    return c;
  endfunction

  task automatic do_op(int p, sock_op_e op, lineaddr_t line);
    cmd_q[p].push_back(mk(op, line));
  endtask

  task automatic do_store(int p, lineaddr_t line, line_t data, mask_t mask = '1);
    sock_cmd_t c;
    c = mk(OP_STORE, line);
    c.data = data;
    c.mask = mask;
    cmd_q[p].push_back(c);
  endtask

  task automatic do_nc_write(int p, lineaddr_t line, line_t data, mask_t mask, bit posted, bit full,
                             int stream = 0);
    sock_cmd_t c;
    c = mk(OP_NC_WRITE, line);
    c.data = data;
    c.mask = mask;
    c.posted = posted;
    c.full = full;
    c.stream = stream;
    cmd_q[p].push_back(c);
  endtask

  task automatic do_atomic(int p, sysaddr_t addr, logic [2:0] aop, bit asize, logic [63:0] operand,
                           logic [63:0] swap = 0);
    sock_cmd_t c;
    int off;
    int nbytes;
    c = mk(OP_ATOMIC, line_of(addr));
    nbytes = asize ? 8 : 4;
    off = int'(addr[5:0]) & ~(nbytes - 1);
    c.addr = addr;
    c.aop = aop;
    c.asize = asize;
    c.data = '0;
    c.mask = '0;
    for (int b = 0; b < nbytes; b++) begin
      c.data[(off+b)*8+:8] = operand[b*8+:8];
      c.data[((off^8)+b)*8+:8] = swap[b*8+:8];
      c.mask[off+b] = 1'b1;
    end
    cmd_q[p].push_back(c);
  endtask

  task automatic do_wait(int p, int cycles);
    sock_cmd_t c;
    c = '{default: '0};
    c.op = OP_WAIT;
    c.cycles = cycles;
    cmd_q[p].push_back(c);
  endtask

  // reads of lines not used before, drawn at random from fresh_span lines at fresh_base, kept queued
  // on every port of fresh_ports
  logic [NUM_PORTS-1:0] fresh_ports = '0;
  longint fresh_base;
  longint fresh_span;
  bit fresh_drawn[longint];

  always @(posedge clk)
    for (int p = 0; p < NUM_PORTS; p++)
      while (fresh_ports[p] && cmd_q[p].size() < 4) begin
        longint line;
        do line = fresh_base + longint'($urandom) % fresh_span; while (fresh_drawn.exists(line));
        fresh_drawn[line] = 1;
        do_op(p, OP_RD_SHARED, L(line));
      end

  task automatic stop_fresh_reads();
    fresh_ports = '0;
    for (int p = 0; p < NUM_PORTS; p++) cmd_q[p].delete();
  endtask

  // ports that wait_idle waits for
  logic [NUM_PORTS-1:0] idle_mask = '1;

  function automatic bit all_idle(logic [NUM_PORTS-1:0] mask);
    for (int p = 0; p < NUM_PORTS; p++)
      if (mask[p] && (sock_busy[p] || req_txq[p].size() > 0 || rsp_txq[p].size() > 0)) return 0;
    return 1;
  endfunction

  // wait until the sockets have finished their commands and their requests have retired
  // the wait runs in a process of its own and the task only hands it over, because a compiler that
  // inlines every task call would otherwise copy this body into each of the many call sites
  logic [NUM_PORTS-1:0] ports_wait_mask;
  int ports_wait_limit;
  int unsigned ports_wait_asked = 0;
  int unsigned ports_wait_done = 0;

  task automatic wait_ports(logic [NUM_PORTS-1:0] mask, int limit = 50000);
    ports_wait_mask = mask;
    ports_wait_limit = limit;
    ports_wait_asked++;
    wait (ports_wait_done == ports_wait_asked);
  endtask

  initial
    forever begin
      longint start;
      wait (ports_wait_done != ports_wait_asked);
      start = cycle;
      @(posedge clk);
      @(posedge clk);
      while (!all_idle(ports_wait_mask) && cycle - start < ports_wait_limit) @(posedge clk);
      if (!all_idle(ports_wait_mask)) begin
        tb_error($sformatf("sockets still busy after %0d cycles", ports_wait_limit));
        for (int p = 0; p < NUM_PORTS; p++) begin
          int keys[$];
          outst_keys(p, keys);
          foreach (keys[k])
            $display("  port %0d rtag %0d %s line %h issued at %0d pulled %0d wrote %0d", p, keys[k],
                     req_name(outst[p][keys[k]].req.opc), outst[p][keys[k]].line, outst[p][keys[k]].issued,
                     outst[p][keys[k]].pulled, outst[p][keys[k]].wrote);
        end
      end
      repeat (4) @(posedge clk);
      ports_wait_done = ports_wait_asked;
    end

  task automatic wait_idle(int limit = 50000);
    wait_ports(idle_mask, limit);
  endtask

  task automatic stop_random();
    for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].random_en = 0;
  endtask

  // wait until memory has seen every write
  task automatic drain_memory(int quiet = 300);
    longint last;
    last = stat_aw;
    for (int i = 0; i < 100; i++) begin
      repeat (quiet) @(posedge clk);
      if (stat_aw == last) return;
      last = stat_aw;
    end
  endtask

  task automatic finish_test();
    stop_random();
    for (int p = 0; p < NUM_PORTS; p++) begin
      sock_cfg[p].flush_hold = 0;
      link_cfg[p].req_hold = 0;
      link_cfg[p].rsp_hold = 0;
    end
    idle_mask = '1;
    wait_idle();
    drain_memory();
    final_check();
    $display("%0d requests, %0d probes, %0d responses, %0d reads checked, %0d AXI reads, %0d AXI writes",
             stat_req_in, stat_prb_out, stat_rsp_out, stat_reads_checked, stat_ar, stat_aw);
    if (order_checks)
      $display("%0d posted-write pulls and %0d fence or flush answers checked for order", stat_order_pulls,
               stat_order_done);
    else $display("posted-write order not checked in this test");
    $display("%0d probe-filter inclusion checks of holders in %0d directed-mode sweeps, %0d warm-up clears",
             chk.inclusion_checked, chk.inclusion_sweeps, chk.pf_clears);
    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $error("test failed");
    end
    $finish;
  endtask

  `include "vhn_tests_order.svh"
  `include "vhn_tests_sweep.svh"
  `include "vhn_tests_model.svh"
  `include "vhn_tests_ras.svh"
  `include "vhn_tests_ras2.svh"
  `include "vhn_tests_stress.svh"
  `include "vhn_tests_cover.svh"
  `include "vhn_tests_bound.svh"
  `include "vhn_tests_evict.svh"
  `include "vhn_tests_flood.svh"
  `include "vhn_tests.svh"

  // test groups
  // every file of tests runs from an initial block of its own and the dispatcher only hands the name
  // over, because Verilator inlines each task into its caller and would otherwise build all the test
  // bodies into one function
  localparam int GROUP_NONE = 0;
  localparam int GROUP_COUNT = 10;
  int test_group = GROUP_NONE;
  string group_test_name;
  bit group_found;

  task automatic run_group_test(string name, output bit found);
    group_test_name = name;
    found = 0;
    for (int group = 1; group < GROUP_COUNT && !found; group++) begin
      group_found = 0;
      test_group = group;
      wait (test_group == GROUP_NONE);
      found = group_found;
    end
  endtask

  initial
    forever begin
      wait (test_group == 1);
      run_order_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial
    forever begin
      wait (test_group == 2);
      run_sweep_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial
    forever begin
      wait (test_group == 3);
      run_model_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial
    forever begin
      wait (test_group == 4);
      run_ras_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial
    forever begin
      wait (test_group == 5);
      run_ras2_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial
    forever begin
      wait (test_group == 6);
      run_stress_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial
    forever begin
      wait (test_group == 7);
      run_cover_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial
    forever begin
      wait (test_group == 8);
      run_bound_test(group_test_name, group_found);
      if (!group_found) run_evict_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial
    forever begin
      wait (test_group == 9);
      run_flood_test(group_test_name, group_found);
      test_group = GROUP_NONE;
    end

  initial begin
    default_knobs();
    reset_model();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 400000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 0;
    if (!$value$plusargs("TRACE=%h", trace_line)) trace_line = -1;
    void'($value$plusargs("ORDER_CHECKS=%d", order_checks));
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    $display("test %s seed %0d TRK_N %0d PF_SETS %0d WB_LINES %0d", test_name, seed, TRK_N, PF_SETS,
             WB_LINES);
    for (int p = 0; p < NUM_PORTS; p++) port_active[p] = 1;
    reset_home(10);
    run_test(test_name);
    finish_test();
  end

endmodule
