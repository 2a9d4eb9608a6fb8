// line i of the test range
function automatic lineaddr_t L(longint i);
  return lineaddr_t'(map_base_block * BLOCK_LINES + i);
endfunction

// a line outside every range
function automatic lineaddr_t unmapped(longint i);
  return lineaddr_t'(longint'(50) * BLOCK_LINES + i);
endfunction

// sets of the filter that a test sized by the filter spreads its lines over, all of them unless
// +FILTER_SETS limits the test to the first ones
function automatic int filter_sets();
  int sets;
  if (!$value$plusargs("FILTER_SETS=%d", sets)) return PF_SETS;
  if (sets <= 0 || sets > PF_SETS) begin
    tb_error($sformatf("FILTER_SETS %0d outside 1 to %0d", sets, PF_SETS));
    return PF_SETS;
  end
  return sets;
endfunction

function automatic line_t pattern(int tag);
  line_t r;
  for (int w = 0; w < LINE_BITS / 32; w++) r[w*32+:32] = {16'(tag), 16'(w)} ^ 32'h0f0f_0000;
  return r;
endfunction

task automatic all_unlimited();
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].unlimited = 1;
endtask

task automatic step(int p, sock_op_e op, lineaddr_t line);
  do_op(p, op, line);
  wait_ports(1 << p);
endtask

task automatic step_store(int p, lineaddr_t line, int tag);
  do_store(p, line, pattern(tag));
  wait_ports(1 << p);
endtask

// every coherent flow from every port, one step at a time, then in races
task automatic flow_suite(int first, int nports, longint base);
  lineaddr_t x;
  for (int i = 0; i < nports; i++) begin
    int p;
    int q;
    int r;
    p = first + i;
    q = first + (i + 1) % nports;
    r = first + (i + 2) % nports;
    x = L(base + i);
    step(p, OP_LOAD, x);
    step(q, OP_LOAD, x);
    step_store(r, x, 100 + i);
    step(p, OP_LOAD, x);
    step_store(p, x, 200 + i);
    step(q, OP_LOAD, x);
    step(r, OP_LOAD, x);
    step_store(q, x, 300 + i);
    step(p, OP_NC_READ, x);
    step(r, OP_LOAD, x);
    step(q, OP_EVICT, x);
    step(r, OP_LOAD, x);
    step(r, OP_EVICT, x);
    step(p, OP_RD_EXCL, x);
    step(p, OP_EVICT, x);
  end

  // races on one line
  for (int round = 0; round < 8; round++) begin
    x = L(base + 64 + round % 2);
    for (int i = 0; i < nports; i++) begin
      case ((round + i) % 4)
        0: do_op(first + i, OP_LOAD, x);
        1: do_store(first + i, x, pattern(1000 + round * 16 + i), random_mask());
        2: do_op(first + i, OP_UPGRADE, x);
        default: do_op(first + i, OP_EVICT, x);
      endcase
    end
    wait_idle();
  end
endtask

task automatic t_smoke();
  configure_map();
  step(0, OP_LOAD, L(0));
  step_store(1, L(0), 1);
  step(2, OP_LOAD, L(0));
  step(3, OP_NC_READ, L(0));
  do_nc_write(4, L(1), pattern(2), 64'h00ff_00ff_00ff_00ff, 0, 0);
  wait_idle();
  step(5, OP_LOAD, L(1));
endtask

task automatic t_coherent_broadcast();
  configure_map();
  flow_suite(0, NUM_PORTS, 0);
endtask

task automatic t_coherent_directed();
  configure_map();
  enter_directed();
  flow_suite(0, NUM_PORTS, 0);
  enter_broadcast();
  flow_suite(0, NUM_PORTS, 256);
endtask

// warm-up held open by one socket that delays its flush done
task automatic t_coherent_warmup();
  logic [1:0] mode;
  bit ok;
  configure_map();
  step(7, OP_LOAD, L(500));
  step_store(6, L(501), 5);
  sock_cfg[7].flush_hold = 1;
  idle_mask = 8'h7f;
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  apb.poll(REG_STATUS, 32'h6, 32'(MODE_WARMUP) << STATUS_MODE_LSB, 10000, ok);
  if (!ok) tb_error("mode never read warm-up");
  ref_mode = MODE_WARMUP;
  mode_uncertain = 0;
  flow_suite(0, 7, 0);
  read_mode(mode);
  if (mode != MODE_WARMUP) tb_error($sformatf("mode %0d while a flush done is missing", mode));
  mode_uncertain = 1;
  mode_epoch++;
  sock_cfg[7].flush_hold = 0;
  idle_mask = '1;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up", mode));
  ref_mode = MODE_DIRECTED;
  mode_uncertain = 0;
  // the lines held before warm-up were flushed to memory
  step(3, OP_LOAD, L(500));
  step(4, OP_LOAD, L(501));
  flow_suite(0, NUM_PORTS, 256);
endtask

// a flush whose write-backs wait for request credits: flush done must still follow them
task automatic t_flush_order();
  bit ok;
  logic [1:0] mode;
  configure_map();
  for (int i = 0; i < 6; i++) step_store(2, L(600 + i), 1700 + i);
  step(5, OP_LOAD, L(610));
  link_cfg[2].req_hold = 1;
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'd0, 12'd0, CMD_DIRECTED});
  wait_cycles(PF_SETS / PF_BANKS + 600);
  read_mode(mode);
  if (mode == MODE_DIRECTED) tb_error("directed mode entered while a flushed write-back was held");
  link_cfg[2].req_hold = 0;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up", mode));
  ref_mode = MODE_DIRECTED;
  mode_uncertain = 0;
  for (int i = 0; i < 6; i++) step(3 + i % 4, OP_LOAD, L(600 + i));
  step(6, OP_LOAD, L(610));
  step_store(1, L(610), 1710);
endtask

// write-backs from M and from O, clean evictions, in both modes
task automatic wb_suite(longint base);
  for (int i = 0; i < NUM_PORTS; i++) begin
    lineaddr_t x;
    x = L(base + i);
    step_store(i, x, 400 + i);
    step(i, OP_EVICT, x);
    step((i + 1) % NUM_PORTS, OP_LOAD, x);
    step_store(i, x, 500 + i);
    step((i + 3) % NUM_PORTS, OP_LOAD, x);
    step((i + 4) % NUM_PORTS, OP_LOAD, x);
    step(i, OP_EVICT, x);
    step((i + 3) % NUM_PORTS, OP_EVICT, x);
    step((i + 5) % NUM_PORTS, OP_RD_EXCL, x);
    step((i + 4) % NUM_PORTS, OP_EVICT, x);
  end
  // capacity evictions from small caches
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].cache_sets = 2;
    sock_cfg[p].cache_ways = 2;
  end
  for (int i = 0; i < 24; i++) begin
    do_store(i % NUM_PORTS, L(base + 32 + i), pattern(600 + i));
    do_op((i + 1) % NUM_PORTS, OP_LOAD, L(base + 32 + (i + 7) % 24));
  end
  wait_idle();
endtask

task automatic t_writeback();
  configure_map();
  wb_suite(0);
  enter_directed();
  wb_suite(256);
endtask

// more lines in one probe-filter set than it has ways; the design is built with few sets
task automatic t_evict_full_set();
  int sets;
  configure_map();
  all_unlimited();
  enter_directed();
  sets = PF_SETS;
  for (int i = 0; i < 40; i++) begin
    lineaddr_t x;
    x = L(longint'(i) * sets);
    if (i % 3 == 0) do_store(i % NUM_PORTS, x, pattern(700 + i));
    else do_op(i % NUM_PORTS, OP_LOAD, x);
    if (i % 5 == 0) do_op((i + 1) % NUM_PORTS, OP_LOAD, x);
    if (i % 4 == 3) wait_idle();
  end
  wait_idle();
  for (int i = 0; i < 40; i++) begin
    do_op((i + 2) % NUM_PORTS, OP_LOAD, L(longint'(i) * sets));
    if (i % 2 == 0) do_store((i + 3) % NUM_PORTS, L(longint'(i) * sets), pattern(800 + i));
  end
  wait_idle();
  for (int i = 0; i < 40; i++) step((i + 5) % NUM_PORTS, OP_NC_READ, L(longint'(i) * sets));
endtask

// non-coherent reads and writes, full and partial, from holders and others
task automatic nc_suite(longint base);
  for (int i = 0; i < NUM_PORTS; i++) begin
    lineaddr_t x;
    int q;
    x = L(base + i);
    q = (i + 1) % NUM_PORTS;
    do_nc_write(i, x, pattern(900 + i), '1, 0, 1);
    wait_idle();
    step(q, OP_NC_READ, x);
    do_nc_write(q, x, pattern(910 + i), 64'h0000_ffff_0000_00f0, 0, 0);
    wait_idle();
    step(i, OP_LOAD, x);
    do_nc_write(q, x, pattern(920 + i), 64'h8000_0000_0000_0001, 1, 0);
    wait_idle();
    step(i, OP_LOAD, x);
    step_store(i, x, 930 + i);
    // the requester's own cache is probed too
    do_nc_write(i, x, pattern(940 + i), 64'h0f0f_0f0f_0f0f_0f0f, 1, 0);
    wait_idle();
    step_store(i, x, 950 + i);
    step(i, OP_NC_READ, x);
    do_nc_write(i, x, pattern(960 + i), '1, 0, 1);
    wait_idle();
    step(q, OP_LOAD, x);
  end
  // posted streams back to back
  for (int i = 0; i < 32; i++) do_nc_write(i % 2, L(base + 16 + i % 5), pattern(970 + i), random_mask(), 1, i % 3 == 0, i % 2);
  wait_idle();
  for (int i = 0; i < 5; i++) step(3, OP_NC_READ, L(base + 16 + i));
endtask

task automatic t_nc();
  configure_map();
  nc_suite(0);
  enter_directed();
  nc_suite(256);
endtask

task automatic atomic_suite(longint base);
  for (int aop = 0; aop < 6; aop++)
    for (int size = 0; size < 2; size++) begin
      lineaddr_t x;
      sysaddr_t a;
      x = L(base + aop * 2 + size);
      a = addr_of(x) + 8 * (aop % 4) + 4 * (size == 0 ? aop % 2 : 0);
      do_atomic(0, a, aop[2:0], size[0], 64'h0123_4567_89ab_cdef, 64'h1111_2222_3333_4444);
      wait_idle();
      step_store(2, x, 1100 + aop);
      do_atomic(1, a, aop[2:0], size[0], 64'hffff_0000_ffff_0001, 64'h5555_6666_7777_8888);
      wait_idle();
      step(1, OP_LOAD, x);
      do_atomic(1, a, aop[2:0], size[0], 64'h7, 64'h9);
      wait_idle();
      // back to back on one line
      for (int k = 0; k < 4; k++) do_atomic(k, a, AOP_ADD, size[0], 64'd1);
      do_atomic(4, a, AOP_CAS, size[0], 64'd0, 64'd77);
      wait_idle();
    end
  // a compare that succeeds
  step_store(3, L(base + 20), 1200);
  do_atomic(5, addr_of(L(base + 20)), AOP_CAS, 1, pattern(1200)[63:0], 64'hdead_beef_0000_0001);
  wait_idle();
  step(6, OP_LOAD, L(base + 20));
endtask

task automatic t_atomics();
  configure_map();
  atomic_suite(0);
  enter_directed();
  atomic_suite(256);
endtask

task automatic t_decode_error();
  logic [31:0] v;
  lineaddr_t bad;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  bad = unmapped(3);
  step(1, OP_LOAD, bad);
  step(1, OP_RD_EXCL, bad);
  step(2, OP_NC_READ, bad);
  do_nc_write(2, bad, pattern(1), '1, 0, 1);
  do_nc_write(2, bad, pattern(2), '1, 1, 1);
  wait_idle();
  do_atomic(3, addr_of(bad), AOP_ADD, 1, 64'd5);
  wait_idle();
  apb.read_ok(REG_ERR_STATUS, v);
  if (!v[0]) tb_error("error log empty after decode errors");
  if (v[1]) tb_error("decode error logged as fatal");
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_DECODE) tb_error($sformatf("error code %0d, expected ERR_DECODE", v[3:0]));
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v != bad[31:0]) tb_error($sformatf("error address %h, expected %h", v, bad[31:0]));
  apb.read_ok(REG_ERR_ADDR_HI, v);
  if (v[7:0] != bad[39:32]) tb_error($sformatf("error address high %h, expected %h", v[7:0], bad[39:32]));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 6) tb_error($sformatf("error count %0d, expected 6", v[15:0]));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[0]) tb_error("error log still valid after clear");
  apb.read_ok(REG_ERR_COUNT, v);
  if (v != 0) tb_error("error count not cleared");
  // good lines still work
  step(1, OP_LOAD, L(1));
  step_store(2, L(1), 9);
endtask

// requests to an MMIO range get error responses and are logged as decode errors
task automatic t_decode_mmio();
  logic [31:0] v;
  lineaddr_t io;
  configure_map();

  // the copy not in use gets the same DRAM range and one MMIO block
  apb.write_ok(REG_AMAP0_BASE + AMAP_RANGE_BASE_OFS, 32'd1);
  apb.write_ok(REG_AMAP0_BASE + AMAP_RANGE_LIMIT_OFS, 32'd1);
  apb.write_ok(REG_AMAP0_BASE + AMAP_RANGE_LOCAL_OFS, 32'd0);
  apb.write_ok(REG_AMAP0_BASE + AMAP_RANGE_CTRL_OFS, 32'h1);
  apb.write_ok(REG_AMAP0_BASE + AMAP_MMIO_OFS, 32'h8000_0000 | 32'd60);
  apb.write_ok(REG_AMAP0_BASE + AMAP_MMIO_OFS + 12'h4, 32'd60);
  apb.read_ok(REG_AMAP0_BASE + AMAP_MMIO_OFS, v);
  if (v != (32'h8000_0000 | 32'd60)) tb_error($sformatf("MMIO base reads %h", v));
  apb.read_ok(REG_AMAP0_BASE + AMAP_MMIO_OFS + 12'h4, v);
  if (v != 32'd60) tb_error($sformatf("MMIO limit reads %h", v));
  order_epoch_begin();
  expect_command(CMD_EPOCH_SWITCH, 16'd0);
  order_epoch_end();

  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  io = lineaddr_t'(longint'(60) * BLOCK_LINES + 5);
  step(1, OP_LOAD, io);
  step(2, OP_NC_READ, io);
  do_nc_write(2, io, pattern(1), '1, 0, 1);
  wait_idle();

  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_DECODE) tb_error($sformatf("error code %0d, expected ERR_DECODE", v[3:0]));
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v != io[31:0]) tb_error($sformatf("error address %h, expected %h", v, io[31:0]));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 3) tb_error($sformatf("error count %0d, expected 3", v[15:0]));

  step(1, OP_LOAD, L(1));
  step_store(2, L(1), 9);
endtask

// an upgrade chained behind a read exclusive that took its copy
task automatic upgrade_chain_suite(longint base);
  for (int i = 0; i < 8; i++) begin
    lineaddr_t x;
    int a;
    int b;
    x = L(base + i);
    a = i % NUM_PORTS;
    b = (i + 3) % NUM_PORTS;
    step(a, OP_LOAD, x);
    step(b, OP_LOAD, x);
    if (i % 2) begin
      do_store(b, x, pattern(1300 + i));
      do_op(a, OP_RD_EXCL, x);
      do_store(a, x, pattern(1310 + i), 64'hff);
    end else begin
      do_op(b, OP_RD_EXCL, x);
      do_store(b, x, pattern(1320 + i));
      do_store(a, x, pattern(1330 + i), 64'hff00);
    end
    wait_idle();
    step((i + 5) % NUM_PORTS, OP_LOAD, x);
  end
  // upgrade by a dirty owner: its own data must survive
  for (int i = 0; i < 4; i++) begin
    lineaddr_t x;
    x = L(base + 16 + i);
    step_store(i, x, 1340 + i);
    step(i + 4, OP_LOAD, x);
    step_store(i, x, 1350 + i);
    step(i + 4, OP_LOAD, x);
  end
endtask

task automatic t_upgrade_chain();
  configure_map();
  upgrade_chain_suite(0);
  enter_directed();
  upgrade_chain_suite(256);
endtask

// a write-back held on the link while other sockets probe its line
task automatic wb_cross_suite(longint base);
  for (int i = 0; i < 6; i++) begin
    lineaddr_t x;
    int a;
    int b;
    int c;
    x = L(base + i);
    a = 1 + i % 3;
    b = 4 + i % 2;
    c = 7;
    step_store(a, x, 1400 + i);
    if (i >= 3) step(c, OP_LOAD, x);
    link_cfg[a].req_hold = 1;
    do_op(a, OP_EVICT, x);
    wait_cycles(20);
    case (i % 3)
      0: begin
        step(b, OP_LOAD, x);
        step(c, OP_LOAD, x);
      end
      1: begin
        step_store(b, x, 1410 + i);
        step(c, OP_LOAD, x);
      end
      default: begin
        step(b, OP_NC_READ, x);
        step(c, OP_LOAD, x);
      end
    endcase
    link_cfg[a].req_hold = 0;
    wait_idle();
    step(0, OP_NC_READ, x);
    step(a, OP_LOAD, x);
  end
endtask

task automatic t_wb_cross();
  configure_map();
  wb_cross_suite(0);
  enter_directed();
  wb_cross_suite(256);
endtask

// two writes to one line while the memory completes writes out of order
task automatic t_axi_reorder();
  configure_map();
  mem_cfg.wr_lat_min = 1;
  mem_cfg.wr_lat_max = 150;
  mem_cfg.rd_lat_min = 5;
  mem_cfg.rd_lat_max = 80;
  mem_cfg.reorder = 1;
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < 16; i++) begin
      lineaddr_t x;
      x = L(i);
      do_nc_write(0, x, pattern(1500 + i), '1, i % 2, 1);
      do_nc_write(1, x, pattern(1520 + i), 64'h00ff, 0, 0);
      do_nc_write(0, x, pattern(1540 + i), 64'hff00, 1, 0);
      do_store(2 + i % 4, x, pattern(1560 + i));
      do_op(2 + i % 4, OP_EVICT, x);
      do_nc_write(6, x, pattern(1580 + i), '1, 1, 1);
    end
    wait_idle();
    drain_memory();
    for (int i = 0; i < 16; i++) do_op(7, OP_NC_READ, L(i));
    wait_idle();
    if (round == 0) enter_directed();
  end
endtask

task automatic random_knobs(int lines, bit harsh);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].random_en = 1;
    sock_cfg[p].issue_pct = 40;
    sock_cfg[p].max_outst = 6;
    sock_cfg[p].pool_base = L(0);
    sock_cfg[p].pool_lines = lines;
    sock_cfg[p].cache_sets = 4;
    sock_cfg[p].cache_ways = 2;
    sock_cfg[p].probe_delay_max = harsh ? 4 : 0;
    link_cfg[p].lat_min = 1;
    link_cfg[p].lat_max = harsh ? 8 : 2;
    link_cfg[p].credit_pct = harsh ? 60 : 100;
    link_cfg[p].prb_depth = 1 + $urandom % 6;
    link_cfg[p].rsp_depth = 1 + $urandom % 6;
  end
  mem_cfg.rd_lat_min = 8;
  mem_cfg.rd_lat_max = harsh ? 150 : 40;
  mem_cfg.wr_lat_min = 4;
  mem_cfg.wr_lat_max = harsh ? 150 : 40;
  mem_cfg.ar_ready_pct = harsh ? 60 : 100;
  mem_cfg.aw_ready_pct = harsh ? 60 : 100;
  mem_cfg.w_ready_pct = harsh ? 60 : 100;
endtask

task automatic t_random();
  string mode;
  int cycles;
  int lines;
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("LINES=%d", lines)) lines = 48;
  configure_map();
  if (mode != "broadcast") enter_directed();
  random_knobs(lines, 1);
  if (mode == "mixed") begin
    // probe mode changes under traffic
    for (int k = 0; k < 4; k++) begin
      wait_cycles(cycles / 5);
      mode_uncertain = 1;
      mode_epoch++;
      if (k % 2 == 0) expect_command(CMD_BROADCAST, 0);
      else expect_command(CMD_DIRECTED, 0);
      ref_mode = (k % 2 == 0) ? MODE_BROADCAST : MODE_DIRECTED;
      mode_uncertain = 0;
    end
    wait_cycles(cycles / 5);
  end else wait_cycles(cycles);
endtask

// reset of the home in mid-traffic, then accesses from the first cycle after it
task automatic t_reset_mid();
  logic [31:0] v;
  bit err;
  lineaddr_t held[$];
  configure_map();
  enter_directed();
  random_knobs(40, 0);
  wait_cycles(3000);
  stop_random();
  reset_home(6, 0);

  // in reset's synchronizer and the clear: only STATUS reads are answered
  wait_cycles(2);
  apb.read(REG_STATUS, v, err);
  if (err) tb_error("STATUS read refused after reset ended");
  if (v[STATUS_INIT_DONE_BIT] && !home_ready) tb_error("STATUS.INIT_DONE set before home_ready");
  apb.write(REG_CTRL, 32'h1, err);
  if (!err && !home_ready) tb_error("CTRL write accepted before home_ready");
  wait_home_ready();

  // first cycle after home_ready: the map is empty again, so a request gets a decode error
  do_op(2, OP_LOAD, L(3));
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_MODE_LSB+:2] != MODE_BROADCAST) tb_error("home left reset in a mode other than broadcast");
  wait_cycles(300);

  // lines cached across the reset stay coherent in broadcast mode
  configure_map();
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint lines[$];
    cache_keys(p, lines);
    foreach (lines[k]) held.push_back(lineaddr_t'(lines[k]));
  end
  foreach (held[i]) begin
    do_op((i + 3) % NUM_PORTS, OP_LOAD, held[i]);
    if (i % 3 == 0) do_store((i + 5) % NUM_PORTS, held[i], pattern(1600 + i));
    if (i % 8 == 7) wait_idle();
  end
  wait_idle();
  enter_directed();
  random_knobs(40, 0);
  wait_cycles(3000);
endtask

// error responses and poison from memory
task automatic t_mem_errors();
  logic [31:0] v;
  configure_map();
  mem_rresp[sys_to_local(L(10))] = AXI_RESP_SLVERR;
  mem_rresp[sys_to_local(L(11))] = AXI_RESP_DECERR;
  mem_poison[sys_to_local(L(12))] = 1;
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  step(1, OP_NC_READ, L(10));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_AXI) tb_error($sformatf("error code %0d, expected ERR_AXI", v[3:0]));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  step(2, OP_NC_READ, L(12));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_POISON) tb_error($sformatf("error code %0d, expected ERR_POISON", v[3:0]));
  step(2, OP_NC_READ, L(11));
  step(3, OP_LOAD, L(12));
  step(3, OP_EVICT, L(12));
  mem_rresp.delete();
  mem_poison.delete();
  step(4, OP_LOAD, L(13));
endtask

// register reset values and access rules
task automatic t_apb();
  logic [31:0] v;
  bit err;
  apb.read_ok(REG_ID, v);
  if (v != VHN_ID_VALUE) tb_error($sformatf("ID %h", v));
  apb.read_ok(REG_PORT_SOCKET, v);
  if (v != 32'h00fa_c688) tb_error($sformatf("PORT_SOCKET %h after reset", v));
  apb.read_ok(REG_SOCKET_EN, v);
  if (v != 32'hff) tb_error($sformatf("SOCKET_EN %h after reset", v));
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'hffff) tb_error($sformatf("WAY_EN %h after reset", v));
  apb.read_ok(REG_STATUS, v);
  if (v != 32'h1) tb_error($sformatf("STATUS %h after reset, expected INIT_DONE only", v));
  apb.write(REG_ID, 32'h0, err);
  if (!err) tb_error("write to ID accepted");
  apb.write(REG_AMAP0_BASE, 32'h5, err);
  if (!err) tb_error("write to the address-map copy in use accepted");
  apb.write(12'h3f0, 32'h5, err);
  if (!err) tb_error("write to an unmapped address accepted");
  apb.write_ok(REG_CTRL, 32'h3);
  apb.read_ok(REG_CTRL, v);
  if (v != 32'h3) tb_error($sformatf("CTRL reads %h", v));
  apb.write_ok(REG_CTRL, 32'h0);
  // a refused command
  begin
    bit refused;
    run_command(4'd12, 16'd0, refused);
    if (!refused) tb_error("reserved command not refused");
    apb.read_ok(REG_ERR_INFO, v);
    if (v[3:0] != ERR_REFUSED) tb_error($sformatf("error code %0d, expected ERR_REFUSED", v[3:0]));
    run_command(CMD_SET_WAYS, 16'h0000, refused);
    apb.read_ok(REG_WAY_EN, v);
    if (refused || v != 0) tb_error("SET_WAYS 0 in broadcast mode should be accepted");
    run_command(CMD_DIRECTED, 16'd0, refused);
    if (!refused) tb_error("warm-up accepted with no way enabled");
    expect_command(CMD_SET_WAYS, 16'hffff);
    // adding an enabled socket changes nothing
    add_socket(3);
    apb.read_ok(REG_SOCKET_EN, v);
    if (v != 32'hff) tb_error($sformatf("SOCKET_EN %h after adding an enabled socket", v));
  end
  begin
    int identity[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) identity[p] = p;
    set_port_socket(identity);
    apb.read_ok(REG_PORT_SOCKET, v);
    if (v != 32'h00fa_c688) tb_error($sformatf("PORT_SOCKET reads %h", v));
  end
  check_perf_zero("after reset");
  configure_map();
  step(0, OP_LOAD, L(0));

  // one uncached load in broadcast mode: one request, seven probes, one memory read
  begin
    longint expect_count[PERF_NUM];
    logic [11:0] addr;
    foreach (expect_count[n]) expect_count[n] = 0;
    expect_count[PERF_RD_SHARED] = 1;
    expect_count[PERF_PRB_BCAST] = NUM_SOCKETS - 1;
    expect_count[PERF_AXI_READ] = 1;
    check_perf(expect_count, "after one load");

    // frozen counters miss a load; the clear bit reads as zero
    apb.write_ok(REG_PERF_CTRL, 32'h1);
    apb.read_ok(REG_PERF_CTRL, v);
    if (v != 32'h1) tb_error($sformatf("PERF_CTRL reads %h with FREEZE set", v));
    step(1, OP_LOAD, L(1));
    check_perf(expect_count, "while frozen");
    apb.write_ok(REG_PERF_CTRL, 32'h0);
    step(2, OP_LOAD, L(2));
    expect_count[PERF_RD_SHARED] = 2;
    expect_count[PERF_PRB_BCAST] = 2 * (NUM_SOCKETS - 1);
    expect_count[PERF_AXI_READ] = 2;
    check_perf(expect_count, "after the freeze");
    apb.write_ok(REG_PERF_CTRL, 32'h2);
    apb.read_ok(REG_PERF_CTRL, v);
    if (v != 32'h0) tb_error($sformatf("PERF_CTRL reads %h after a clear", v));
    check_perf_zero("after a clear");

    // a carry between the two reads does not tear the value: the high half comes from the
    // copy that the low-half read took, until another counter's low half is read
    @(negedge clk);
`ifdef VHN_NETLIST
    tb_error("the counter preset needs the RTL");
`else
    dut.u_perf.count_q[PERF_AXI_READ] = 48'h0000_ffff_ffff;
    dut.u_perf.u_chk.model[PERF_AXI_READ] = 64'h0000_ffff_ffff;
`endif
    apb.read_ok(REG_PERF_BASE + 12'(8 * PERF_AXI_READ), v);
    if (v != 32'hffff_ffff) tb_error($sformatf("AXI_READ low half %h after the preset", v));
    step(3, OP_LOAD, L(3));
    apb.read_ok(REG_PERF_BASE + 12'(8 * PERF_AXI_READ + 4), v);
    if (v != 32'h0) tb_error($sformatf("AXI_READ high half %h, expected the copy 0", v));
    apb.read_ok(REG_PERF_BASE + 12'(8 * PERF_RD_SHARED), v);
    apb.read_ok(REG_PERF_BASE + 12'(8 * PERF_AXI_READ + 4), v);
    if (v != 32'h1) tb_error($sformatf("AXI_READ high half %h after another low read", v));
    apb.read_ok(REG_PERF_BASE + 12'(8 * PERF_AXI_READ), v);
    if (v != 32'h0) tb_error($sformatf("AXI_READ low half %h after the carry", v));

    // counters are read-only, and the block ends after the last counter
    addr = REG_PERF_BASE + 12'(8 * PERF_RD_SHARED);
    apb.write(addr, 32'h5, err);
    if (!err) tb_error("write to a performance counter accepted");
    addr = REG_PERF_BASE + 12'(8 * PERF_NUM);
    apb.read(addr, v, err);
    if (!err) tb_error($sformatf("read of %h past the last counter accepted", addr));
  end
endtask

// every performance counter against an expected count, low half first
task automatic check_perf(longint expect_count[PERF_NUM], string when);
  logic [31:0] lo;
  logic [31:0] hi;
  longint value;
  for (int n = 0; n < PERF_NUM; n++) begin
    apb.read_ok(REG_PERF_BASE + 12'(8 * n), lo);
    apb.read_ok(REG_PERF_BASE + 12'(8 * n + 4), hi);
    if (hi[31:16] != 0) tb_error($sformatf("counter %0d high register %h has bits above 15", n, hi));
    value = {hi[15:0], lo};
    if (value != expect_count[n])
      tb_error($sformatf("counter %0d reads %0d %s, expected %0d", n, value, when, expect_count[n]));
  end
endtask

task automatic check_perf_zero(string when);
  longint zero[PERF_NUM];
  foreach (zero[n]) zero[n] = 0;
  check_perf(zero, when);
endtask

// addresses outside the register map: gaps, the top of the space and unaligned offsets
task automatic t_apb_decode();
  logic [11:0] outside[$] = '{12'h00c, 12'h3a8, 12'h040, 12'h07c, 12'h0a0, 12'h150, 12'h3f0, 12'hffc,
                              12'h001, 12'h002, 12'h003, 12'h006, 12'h009, 12'h00b, 12'h016, 12'h03d};
  logic [31:0] v;
  bit err;
  apb.write_ok(REG_CTRL, 32'h1);
  foreach (outside[i]) begin
    apb.read(outside[i], v, err);
    if (!err) tb_error($sformatf("read of unmapped address %h accepted", outside[i]));
    if (v != 0) tb_error($sformatf("refused read of %h returned %h", outside[i], v));
    apb.write(outside[i], 32'h2, err);
    if (!err) tb_error($sformatf("write to unmapped address %h accepted", outside[i]));
  end

  // nothing written, and the neighbours still answer
  apb.read_ok(REG_CTRL, v);
  if (v != 32'h1) tb_error($sformatf("CTRL reads %h after refused writes", v));
  apb.read_ok(REG_ID, v);
  if (v != VHN_ID_VALUE) tb_error($sformatf("ID %h", v));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v != 0) tb_error($sformatf("ERR_COUNT %h after refused accesses", v));
  apb.write_ok(REG_CTRL, 32'h0);
endtask

// longest run of cycles with requests waiting and no REQ credit returned on any port
int gap_now;
int gap_max;
bit gap_on;
always @(posedge clk)
  if (gap_on) begin
    bit waiting;
    waiting = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (req_txq[p].size() > 0) waiting = 1;
    if (waiting && req_in_credit == 0) gap_now++;
    else gap_now = 0;
    if (gap_now > gap_max) gap_max = gap_now;
  end

// epoch switches under traffic with posted writes and fences; both copies map the same range
task automatic t_epoch_switch();
  configure_map();
  random_knobs(40, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].w_fence = 4;
    sock_cfg[p].w_nc_write = 20;
  end
  gap_now = 0;
  gap_max = 0;
  gap_on = 1;
  for (int k = 0; k < 4; k++) begin
    wait_cycles(1500);
    configure_map();
  end
  wait_cycles(1500);
  gap_on = 0;
  $display("longest acceptance gap with requests waiting: %0d cycles (target 64)", gap_max);
  if (gap_max > 64) tb_error($sformatf("no request accepted for %0d cycles", gap_max));
endtask

// one enabled way: every miss in a set evicts, with write-backs, posted writes and fences on the same lines
task automatic t_one_way();
  logic [31:0] v;
  int cycles;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 15000;
  configure_map();
  expect_command(CMD_SET_WAYS, 16'h0001);
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'h1) tb_error($sformatf("WAY_EN %h after setting one way", v));
  enter_directed();
  random_knobs(24, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].w_fence = 3;
    sock_cfg[p].w_nc_write = 15;
    sock_cfg[p].w_evict = 15;
  end
  wait_cycles(cycles);
endtask

// ways disabled in directed mode under traffic: the sweep evicts their entries, then they come back
task automatic t_way_disable();
  logic [31:0] v;
  longint start;
  bit ok;
  int lines;
  int cache_sets;
  int cache_ways;
  int polls;
  if (!$value$plusargs("LINES=%d", lines)) lines = 200;
  if (!$value$plusargs("CACHE_SETS=%d", cache_sets)) cache_sets = 4;
  if (!$value$plusargs("CACHE_WAYS=%d", cache_ways)) cache_ways = 2;
  configure_map();
  enter_directed();
  random_knobs(lines, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].cache_sets = cache_sets;
    sock_cfg[p].cache_ways = cache_ways;
  end
  wait_cycles(4000);
  gap_now = 0;
  gap_max = 0;
  gap_on = 1;
  start = cycle;
  // the low ways fill first, so disabling them leaves entries to sweep
  expect_command(CMD_SET_WAYS, 16'hff00);
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'hff00) tb_error($sformatf("WAY_EN %h after disabling ways 0 to 7", v));
  if (!$value$plusargs("SWEEP_POLLS=%d", polls)) polls = 2000;
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, polls, ok);
  if (!ok) tb_error("way-disable sweep still busy");
  $display("way-disable sweep: %0d cycles", cycle - start);
  wait_cycles(2000);
  expect_command(CMD_SET_WAYS, 16'hffff);
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10, ok);
  if (!ok) tb_error("re-enabling ways started a flow");
  wait_cycles(2000);
  gap_on = 0;
  $display("longest acceptance gap with requests waiting: %0d cycles (target 64)", gap_max);
  if (gap_max > 64) tb_error($sformatf("no request accepted for %0d cycles", gap_max));
endtask

// a way is disabled while an allocation into it is in flight: the sweep waits for the
// transaction, then evicts the entry it wrote into the disabled way
task automatic t_sweep_alloc_race();
  logic [31:0] v;
  lineaddr_t a;
  bit ok;
  configure_map();
  enter_directed();
  mem_cfg.rd_lat_min = 300;
  mem_cfg.rd_lat_max = 300;

  // the filter is empty after warm-up, so the read reserves way 0 of its set
  a = L(5);
  do_op(0, OP_LOAD, a);
  wait_cycles(30);
  apb.write_ok(REG_CMD, {16'hfffe, 12'd0, CMD_SET_WAYS});
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_BUSY_BIT]) tb_error("way disable finished while the allocation was in flight");
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 2000, ok);
  if (!ok) tb_error("way-disable sweep still busy");
  wait_ports(8'h01);
  if (cache_state(0, a) != CST_I) tb_error("the line allocated into the disabled way was not evicted");

  // the line is served again from an enabled way, with every holder listed
  mem_cfg.rd_lat_min = 20;
  mem_cfg.rd_lat_max = 40;
  step(0, OP_LOAD, a);
  step(1, OP_LOAD, a);
  step_store(2, a, 7);
  step(0, OP_LOAD, a);
endtask

// a reset in the middle of a sweep: the home comes back in broadcast mode with every way enabled
task automatic t_sweep_mid_reset();
  logic [31:0] v;
  configure_map();
  enter_directed();
  random_knobs(1500, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].cache_sets = 16;
    sock_cfg[p].cache_ways = 4;
  end
  wait_cycles(4000);
  apb.write_ok(REG_CMD, {16'hff00, 12'd0, CMD_SET_WAYS});
  wait_cycles(60);
  apb.read_ok(REG_STATUS, v);
  if (!v[STATUS_BUSY_BIT]) tb_error("sweep over before the reset");
  stop_random();
  reset_home(6, 0);
  wait_home_ready();
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'hffff) tb_error($sformatf("WAY_EN %h after reset, expected all ways", v));
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_BUSY_BIT] || v[STATUS_MODE_LSB+:2] != MODE_BROADCAST)
    tb_error($sformatf("STATUS %h after reset, expected broadcast and not busy", v));
  wait_cycles(300);
  configure_map();
  enter_directed();
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].random_en = 1;
  wait_cycles(3000);
  expect_command(CMD_SET_WAYS, 16'hff00);
  wait_cycles(1000);
endtask

// a socket that stopped issuing is removed under traffic from the others: its flush writes its
// dirty lines back, the sweep clears it from the filter in directed mode, and its later requests
// get error responses
task automatic t_remove_socket();
  logic [31:0] v;
  string mode;
  int gone;
  if (!$value$plusargs("MODE=%s", mode)) mode = "directed";
  gone = 5;
  configure_map();
  if (mode == "directed") enter_directed();
  random_knobs(300, 0);
  for (int p = 0; p < NUM_PORTS; p++) begin
    sock_cfg[p].cache_sets = 16;
    sock_cfg[p].cache_ways = 4;
  end
  wait_cycles(4000);
  sock_cfg[gone].random_en = 0;
  wait_ports(8'h1 << gone);
  expect_command(CMD_REMOVE_SOCKET, 16'(gone));
  apb.read_ok(REG_SOCKET_EN, v);
  if (v != (32'hff & ~(32'h1 << gone))) tb_error($sformatf("SOCKET_EN %h after removing socket %0d", v, gone));
  socket_enabled[gone] = 0;
  wait_cycles(3000);
  stop_random();
  wait_idle();
  step(gone, OP_LOAD, L(3));
  step(gone, OP_NC_READ, L(3));
  wait_ports(8'h1 << gone);
  step(2, OP_LOAD, L(3));

  // the socket comes back with an empty cache
  expect_command(CMD_ADD_SOCKET, 16'(gone));
  apb.read_ok(REG_SOCKET_EN, v);
  if (v != 32'hff) tb_error($sformatf("SOCKET_EN %h after adding socket %0d back", v, gone));
  socket_enabled[gone] = 1;
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].random_en = 1;
  wait_cycles(3000);
  stop_random();
  wait_idle();
endtask

// a socket that holds no line loses its link under traffic
task automatic t_link_down();
  logic [31:0] v;
  bit ok;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  random_knobs(40, 0);
  sock_cfg[7].random_en = 0;
  wait_cycles(1500);
  link_down[7] = 1;
  wait_cycles(1500);
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[1:0] != 2'b11) tb_error($sformatf("ERR_STATUS %h after a link went down, expected a fatal error", v));
  apb.read_ok(REG_ERR_INFO, v);
  if (v[3:0] != ERR_LINK_DOWN) tb_error($sformatf("error code %0d, expected ERR_LINK_DOWN", v[3:0]));
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (v[2:0] != 3'd7) tb_error($sformatf("error address %h, expected socket 7", v));
  apb.poll(REG_SOCKET_EN, 32'hff, 32'h7f, 1000, ok);
  if (!ok) begin
    apb.read_ok(REG_SOCKET_EN, v);
    tb_error($sformatf("SOCKET_EN %h after socket 7 was lost, expected 7f", v));
  end
  socket_enabled[7] = !ok;
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_SYNC_FLOOD_BIT] || sync_flood_req) tb_error("sync flood raised while it is not enabled");
  stop_random();
  idle_mask = 8'h7f;
  wait_idle();
  // a disabled socket's requests are answered with errors
  link_down[7] = 0;
  wait_cycles(50);
  if (ok) begin
    step(7, OP_LOAD, L(3));
    step(7, OP_NC_READ, L(3));
    do_nc_write(7, L(3), pattern(5), '1, 0, 1);
    wait_ports(8'h80);
    step(2, OP_LOAD, L(3));
  end
  idle_mask = '1;
endtask

// idle-miss latency, request flit to ARVALID
task automatic measure_latency(string label);
  longint worst;
  lat_samples = 0;
  lat_max = 0;
  lat_sum = 0;
  for (int i = 0; i < 16; i++) begin
    lat_armed = 0;
    do_op(i % 4, OP_LOAD, L(4000 + i * 17));
    wait_idle();
    wait_cycles(50);
  end
  worst = lat_max;
  $display("latency %s: idle miss to ARVALID %0d cycles worst, %0d samples (target 8)", label, worst,
           lat_samples);
  if (lat_samples < 16) tb_error($sformatf("only %0d latency samples", lat_samples));
  if (worst > 8) tb_error($sformatf("idle-miss latency %0d cycles exceeds 8", worst));
endtask

task automatic t_perf_latency();
  configure_map();
  mem_cfg.ar_ready_pct = 100;
  measure_latency("broadcast");
  enter_directed();
  measure_latency("directed");
endtask

longint credits_counted;
bit counting;
always @(posedge clk) if (counting) credits_counted += $countones(req_in_credit[3:0]);

// order in which data responses leave, by home tag, and the cycle from each one to its acknowledgment
longint data_seen;
longint data_in_sequence;
int last_data_htag = -1;
longint data_sent_at[NUM_PORTS][int];
int ack_delay_min;
int ack_delay_max;
always @(posedge clk)
  if (counting)
    for (int p = 0; p < 4; p++) begin
      rsp_msg_t m;
      if (rsp_out_valid[p]) begin
        m = unpack_rsp(rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W]);
        if (m.opc == RSP_DATA) begin
          if (last_data_htag >= 0) begin
            data_seen++;
            if (int'(m.htag) == (last_data_htag + 1) % TRK_N) data_in_sequence++;
          end
          last_data_htag = int'(m.htag);
          data_sent_at[p][int'(m.htag)] = cycle;
        end
      end
      if (rsp_in_valid[p]) begin
        m = unpack_rsp(rsp_in_hdr[p*RSP_HDR_W+:RSP_HDR_W]);
        if (m.opc == RSP_COMP_ACK && data_sent_at[p].exists(int'(m.htag))) begin
          int delay;
          delay = int'(cycle - data_sent_at[p][int'(m.htag)]);
          data_sent_at[p].delete(int'(m.htag));
          if (delay < ack_delay_min) ack_delay_min = delay;
          if (delay > ack_delay_max) ack_delay_max = delay;
        end
      end
    end

// directed mode, sockets 0 to 3 only, reads of uncached lines drawn at random, memory at one line
// per cycle after 60 in AR order
task automatic t_perf_throughput();
  real rate;
  real in_sequence;
  int window;
  if (!$value$plusargs("WINDOW=%d", window)) window = 20000;
  configure_map();

  // sockets 4 to 7 leave, then warm-up with the four that stay
  for (int p = 4; p < NUM_PORTS; p++) remove_socket(p);
  enter_directed();
  chk.sweep_period = 0;

  mem_cfg.ar_ready_pct = 100;
  mem_cfg.rd_lat_min = 60;
  mem_cfg.rd_lat_max = 60;
  mem_cfg.reorder = 0;
  for (int p = 0; p < 4; p++) begin
    sock_cfg[p].max_outst = 128;
    sock_cfg[p].unlimited = 1;
    link_cfg[p].prb_depth = 31;
    link_cfg[p].rsp_depth = 31;
    link_cfg[p].credit_pct = 100;
    link_cfg[p].lat_min = 1;
    link_cfg[p].lat_max = 1;
  end

  // Lines are drawn at random, because the sockets' own fresh-line sequence spreads its lines evenly
  // over the sets and banks and so keeps the home's transactions finishing in order.
  fresh_base = 0;
  fresh_span = BLOCK_LINES / 2;
  fresh_ports = 8'h0f;
  wait_cycles(2000);

  credits_counted = 0;
  data_seen = 0;
  data_in_sequence = 0;
  last_data_htag = -1;
  ack_delay_min = 1 << 30;
  ack_delay_max = 0;
  counting = 1;
  wait_cycles(window);
  counting = 0;
  stop_fresh_reads();

  rate = real'(credits_counted) / real'(window);
  in_sequence = data_seen > 0 ? real'(data_in_sequence) / real'(data_seen) : 1.0;
  $display("throughput: %0d requests accepted in %0d cycles, %.3f per cycle (target 0.9), %0d of %0d data responses follow their predecessor's home tag (%.3f)",
           credits_counted, window, rate, data_in_sequence, data_seen, in_sequence);
  $display("acknowledgments %0d to %0d cycles after their data responses at the ports", ack_delay_min,
           ack_delay_max);
  if (rate < 0.9) tb_error($sformatf("throughput %.3f requests per cycle is below 0.9", rate));

  // transactions that finish in home-tag order are the easiest case for the home, so the measurement
  // must not fall back to it
  if (data_seen < longint'(window) / 2) tb_error($sformatf("only %0d data responses in the window", data_seen));
  if (in_sequence > 0.5)
    tb_error($sformatf("%.3f of the data responses follow their predecessor's home tag, the order is sequential",
                       in_sequence));

  // the sockets acknowledge as late as the case allows, 2 cycles after taking the data, which is
  // 3 cycles at the ports
  if (ack_delay_min != 3 || ack_delay_max != 3)
    tb_error($sformatf("acknowledgments %0d to %0d cycles after their data, expected 3", ack_delay_min,
                       ack_delay_max));
endtask

// probe flits on a mix of 80% private lines, broadcast against directed
task automatic probe_mix(longint base, int ops);
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int i = 0; i < ops; i++) begin
      lineaddr_t x;
      int pick;
      pick = (i * 7 + p * 3) % 10;
      if (pick < 8) x = L(base + p * 64 + (i * 5) % 24);
      else x = L(base + 1024 + (i * 3 + p) % 12);
      if ((i + p) % 5 < 2) do_store(p, x, pattern(i));
      else if ((i + p) % 11 == 0) do_op(p, OP_EVICT, x);
      else do_op(p, OP_LOAD, x);
    end
  end
  wait_idle(200000);
endtask

task automatic t_perf_probe();
  longint start_count;
  longint bcast;
  longint directed;
  real ratio;
  configure_map();
  start_count = stat_prb_out;
  probe_mix(0, 300);
  bcast = stat_prb_out - start_count;
  enter_directed();
  start_count = stat_prb_out;
  probe_mix(4096, 300);
  directed = stat_prb_out - start_count;
  ratio = real'(directed) / real'(bcast);
  $display("probe traffic: %0d probes broadcast, %0d directed, ratio %.3f (target 0.10)", bcast, directed, ratio);
  if (ratio > 0.10) tb_error($sformatf("directed mode sends %.3f of the broadcast probes, above 0.10", ratio));
endtask

task automatic run_test(string name);
  case (name)
    "smoke": t_smoke();
    "apb": t_apb();
    "apb_decode": t_apb_decode();
    "coherent_broadcast": t_coherent_broadcast();
    "coherent_warmup": t_coherent_warmup();
    "coherent_directed": t_coherent_directed();
    "writeback": t_writeback();
    "evict_full_set": t_evict_full_set();
    "nc": t_nc();
    "atomics": t_atomics();
    "decode_error": t_decode_error();
    "decode_mmio": t_decode_mmio();
    "upgrade_chain": t_upgrade_chain();
    "wb_cross": t_wb_cross();
    "axi_reorder": t_axi_reorder();
    "mem_errors": t_mem_errors();
    "reset_mid": t_reset_mid();
    "random": t_random();
    "perf_latency": t_perf_latency();
    "perf_throughput": t_perf_throughput();
    "perf_probe": t_perf_probe();
    "flush_order": t_flush_order();
    "link_down": t_link_down();
    "remove_socket": t_remove_socket();
    "sweep_alloc_race": t_sweep_alloc_race();
    "sweep_mid_reset": t_sweep_mid_reset();
    "epoch_switch": t_epoch_switch();
    "one_way": t_one_way();
    "way_disable": t_way_disable();
    default: begin
      bit found;
      run_group_test(name, found);
      if (!found) tb_error($sformatf("no test named %s", name));
    end
  endcase
endtask
