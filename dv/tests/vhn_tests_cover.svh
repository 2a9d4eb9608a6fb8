// flip the given tag bits of the line's entry in way 0 of its set, in the RAM model behind the filter
task automatic pf_damage(lineaddr_t line, logic [1:0] bits);
  longint set;
  int row;
  logic [PFE_STATE_W-1:0] state;
  set = sys_to_local(line) % PF_SETS;
  row = int'(set / PF_BANKS);
`ifdef VHN_NETLIST
  state = PFS_I;
`else
  case (set % PF_BANKS)
    0: begin
      state = dut.u_pf.g_bank[0].g_way[0].u_ram.g_model.mem_q[row][PFE_STATE_LSB+:PFE_STATE_W];
      dut.u_pf.g_bank[0].g_way[0].u_ram.g_model.mem_q[row][PFE_TAG_LSB+:2] ^= bits;
    end
    1: begin
      state = dut.u_pf.g_bank[1].g_way[0].u_ram.g_model.mem_q[row][PFE_STATE_LSB+:PFE_STATE_W];
      dut.u_pf.g_bank[1].g_way[0].u_ram.g_model.mem_q[row][PFE_TAG_LSB+:2] ^= bits;
    end
    2: begin
      state = dut.u_pf.g_bank[2].g_way[0].u_ram.g_model.mem_q[row][PFE_STATE_LSB+:PFE_STATE_W];
      dut.u_pf.g_bank[2].g_way[0].u_ram.g_model.mem_q[row][PFE_TAG_LSB+:2] ^= bits;
    end
    default: begin
      state = dut.u_pf.g_bank[3].g_way[0].u_ram.g_model.mem_q[row][PFE_STATE_LSB+:PFE_STATE_W];
      dut.u_pf.g_bank[3].g_way[0].u_ram.g_model.mem_q[row][PFE_TAG_LSB+:2] ^= bits;
    end
  endcase
`endif
  if (state == PFS_I) tb_error($sformatf("no live entry for line %h in way 0 to damage", line));
endtask

task automatic expect_err_count(int errors, int corrected, string where);
  logic [31:0] v;
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 16'(errors) || v[31:16] != 16'(corrected))
    tb_error(
        $sformatf(
        "%s: ERR_COUNT %0d errors and %0d corrected, expected %0d and %0d", where, v[15:0], v[31:16], errors, corrected
        ));
endtask

task automatic expect_err_addr(longint addr, string where);
  logic [31:0] lo;
  logic [31:0] hi;
  apb.read_ok(REG_ERR_ADDR_LO, lo);
  apb.read_ok(REG_ERR_ADDR_HI, hi);
  if ({hi[7:0], lo} != 40'(addr))
    tb_error($sformatf("%s: error address %h, expected %h", where, {hi[7:0], lo}, 40'(addr)));
endtask

task automatic expect_overflow(bit overflow, string where);
  logic [31:0] v;
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[ERR_STATUS_OVERFLOW_BIT] != overflow)
    tb_error($sformatf("%s: ERR_STATUS.OVERFLOW %0d, expected %0d", where, v[ERR_STATUS_OVERFLOW_BIT], overflow));
endtask

task automatic write_range(logic [11:0] copy, int index, longint base, longint limit, longint local_block,
                           logic [31:0] ctrl);
  logic [11:0] range;
  range = copy + AMAP_RANGE_STRIDE * 12'(index);
  apb.write_ok(range + AMAP_RANGE_BASE_OFS, 32'(base));
  apb.write_ok(range + AMAP_RANGE_LIMIT_OFS, 32'(limit));
  apb.write_ok(range + AMAP_RANGE_LOCAL_OFS, 32'(local_block));
  apb.write_ok(range + AMAP_RANGE_CTRL_OFS, ctrl);
endtask

// requests to interleaved ranges whose way belongs to another home
task automatic t_cover_other_home();
  logic [31:0] st;
  logic [11:0] copy;
  lineaddr_t far[4];
  longint ar_before;
  longint aw_before;
  longint prb_before;
  configure_map();

  // Range 0 stays as the model knows it. Range 1 has two ways of 64 bytes at index 0 and range 2
  // four ways of 256 bytes at index 3. The model sees blocks 5 and 6 as outside every range, so it
  // expects the same error answers that lines of another home get.
  apb.read_ok(REG_STATUS, st);
  copy = st[STATUS_EPOCH_BIT] ? REG_AMAP0_BASE : REG_AMAP1_BASE;
  write_range(copy, 0, map_base_block, map_limit_block, map_local_block, 32'h1);
  write_range(copy, 1, 5, 5, 8, (32'd1 << RCFG_EN_BIT) | (32'd1 << RCFG_WAYS_LSB));
  write_range(copy, 2, 6, 6, 12,
              (32'd1 << RCFG_EN_BIT) | (32'd2 << RCFG_WAYS_LSB) | (32'd2 << RCFG_GRAN_LSB) | (32'd3 << RCFG_INDEX_LSB));
  order_epoch_begin();
  expect_command(CMD_EPOCH_SWITCH, 16'd0);
  order_epoch_end();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // address bit 6 set in range 1, address bits 9:8 other than 3 in range 2
  far[0] = lineaddr_t'(5 * BLOCK_LINES + 1);
  far[1] = lineaddr_t'(5 * BLOCK_LINES + 77);
  far[2] = lineaddr_t'(6 * BLOCK_LINES + 2);
  far[3] = lineaddr_t'(6 * BLOCK_LINES + 'h24);
  ar_before = stat_ar;
  aw_before = stat_aw;
  prb_before = stat_prb_out;
  step(1, OP_LOAD, far[0]);
  step(2, OP_NC_READ, far[1]);
  do_nc_write(3, far[2], pattern(40), '1, 0, 1);
  wait_ports(8'h08);
  step(4, OP_RD_EXCL, far[3]);

  expect_error_log(ERR_DECODE, 0, "requests of another home");
  expect_err_addr(longint'(far[0]), "first request of another home");
  expect_err_count(4, 0, "requests of another home");
  expect_class(ERR_DECODE, 4, "requests of another home");
  expect_overflow(1, "requests of another home");
  if (stat_ar != ar_before || stat_aw != aw_before)
    tb_error($sformatf(
             "%0d memory reads and %0d writes for requests of another home", stat_ar - ar_before, stat_aw - aw_before));
  if (stat_prb_out != prb_before)
    tb_error($sformatf("%0d probes for requests of another home", stat_prb_out - prb_before));
  if (cache_state(1, far[0]) != CST_I || cache_state(4, far[3]) != CST_I)
    tb_error("a line of another home was granted");

  // the home's own lines are still served under the new copy
  step_store(5, L(3), 41);
  step(6, OP_LOAD, L(3));
endtask

// a filter victim that no range of the current copy maps back to a system address
task automatic t_cover_reverse_miss();
  lineaddr_t x;
  lineaddr_t y;
  longint old_local;
  longint prb_before;
  configure_map();
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // a clean copy whose entry stays behind when the socket drops it silently
  x = L(5);
  step(2, OP_LOAD, x);
  if (cache_state(2, x) == CST_I) tb_error($sformatf("port 2 does not hold line %h after its load", x));
  wait_cycles(20);
  cache_set_state(2, x, CST_I);
  old_local = sys_to_local(x);

  // the new copy maps system block 2 to local block 1, so local block 0 has no range
  configure_map(2, 2, 1);

  // the same set, one enabled way: the miss chooses the old entry as victim
  y = L(5);
  if (sys_to_local(y) % PF_SETS != old_local % PF_SETS) tb_error("the new line is not in the old line's set");
  prb_before = stat_prb_out;
  step(3, OP_LOAD, y);
  if (stat_prb_out != prb_before)
    tb_error($sformatf("%0d probes sent for a victim that no range maps back", stat_prb_out - prb_before));
  expect_error_log(ERR_DECODE, 0, "victim that no range maps back");
  expect_err_addr(old_local, "victim that no range maps back");
  expect_err_count(1, 0, "victim that no range maps back");
  if (cache_state(3, y) == CST_I) tb_error($sformatf("port 3 does not hold line %h after its load", y));

  // the new line's entry works as usual
  step_store(4, y, 50);
  step(3, OP_LOAD, y);
  step(1, OP_LOAD, y);
endtask

// a corrected filter error is logged and counted once, then an uncorrectable one replaces it
task automatic t_cover_pf_ecc_log();
  lineaddr_t x;
  lineaddr_t y;
  logic [1:0] mode;
  configure_map();
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  x = L(40);
  y = L(41);
  step_store(1, x, 60);
  step_store(1, y, 61);
  wait_cycles(20);

  pf_damage(x, 2'b01);
  step(3, OP_LOAD, x);
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after a corrected filter error, expected directed", mode));
  expect_error_log(ERR_PF_CORRECTED, 0, "single-bit filter error");
  expect_err_addr(sys_to_local(x), "single-bit filter error");
  expect_err_count(1, 1, "single-bit filter error");
  expect_class(ERR_PF_CORRECTED, 1, "single-bit filter error");
  expect_overflow(0, "single-bit filter error");

  // the entry was written back corrected, so the next lookup finds no error
  step(4, OP_LOAD, x);
  step_store(5, x, 62);
  expect_err_count(1, 1, "lookups after the correction");

  // a fatal error replaces the logged corrected one
  pf_damage(y, 2'b11);
  read_through_pf_error(y);
  expect_err_count(2, 1, "double-bit error after a corrected one");
  expect_class(ERR_PF_CORRECTED, 1, "double-bit error after a corrected one");
  expect_class(ERR_PF_UNCORRECTED, 1, "double-bit error after a corrected one");
  expect_overflow(1, "double-bit error after a corrected one");
  step(0, OP_LOAD, x);
endtask

// an uncorrectable filter error met by a way-disable sweep ends it in broadcast mode
task automatic t_cover_sweep_uerr();
  lineaddr_t bad;
  lineaddr_t lines[$];
  logic [31:0] v;
  logic [1:0] mode;
  longint bad_set;
  bit ok;
  configure_map();
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // entries in way 0 spread over the filter, one of them damaged
  for (int i = 0; i < 8; i++) begin
    lines.push_back(L(i * (PF_SETS / 8) + 1));
    step_store(1 + i % 6, lines[i], 70 + i);
  end
  step(7, OP_LOAD, lines[2]);
  bad = L(PF_SETS * 5 / 8 + 3);
  step_store(3, bad, 80);
  wait_cycles(20);
  pf_damage(bad, 2'b11);
  bad_set = sys_to_local(bad) % PF_SETS;

  // way 0 is disabled, so the sweep reads every set until it meets the damaged entry
  mode_uncertain = 1;
  mode_epoch++;
  apb.write_ok(REG_CMD, {16'h0002, 12'd0, CMD_SET_WAYS});
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 20000, ok);
  if (!ok) tb_error("way-disable sweep still busy after an uncorrectable filter error");
  read_mode(mode);
  if (mode != MODE_BROADCAST)
    tb_error($sformatf("mode %0d after the sweep met a double-bit error, expected broadcast", mode));
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'h2) tb_error($sformatf("WAY_EN %h after the sweep ended early, expected the ways left disabled (2)", v));
  apb.read_ok(REG_CMD_STATUS, v);
  if (v[CMDST_REFUSED_BIT]) tb_error("CMD_SET_WAYS refused");
  expect_error_log(ERR_PF_UNCORRECTED, 1, "sweep through a double-bit error");
  expect_err_count(1, 0, "sweep through a double-bit error");
  apb.read_ok(REG_ERR_ADDR_LO, v);
  if (longint'(v) % PF_SETS != bad_set)
    tb_error($sformatf("error address %h is not in set %0d of the damaged entry", v, bad_set));

  // every line keeps one writer and its last value in broadcast mode
  step(0, OP_LOAD, bad);
  foreach (lines[i]) step(7 - i % 3, OP_LOAD, lines[i]);
  step_store(6, lines[7], 90);
  step(2, OP_LOAD, lines[7]);

  // directed mode returns through warm-up with the ways as they were left
  enter_directed();
  apb.read_ok(REG_WAY_EN, v);
  if (v != 32'h2) tb_error($sformatf("WAY_EN %h after warm-up, expected 2", v));
  step_store(1, bad, 91);
  step(4, OP_LOAD, bad);
endtask

// memory, tracker, probe engine and filter errors at once, every one counted
int cover_axi_errors = 0;
bit cover_axi_count = 0;
always @(posedge clk)
  if (cover_axi_count && m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rresp != AXI_RESP_OKAY)
    cover_axi_errors++;

task automatic t_cover_error_sources();
  localparam int DAMAGED = 32;
  localparam int FLOOD = 4000;
  lineaddr_t damaged[DAMAGED];
  longint injected;
  longint start;
  int unexpected;
  int readers[3] = '{0, 4, 5};
  configure_map();
  expect_command(CMD_SET_WAYS, 16'h0001);
  enter_directed();

  // Damaged entries sit in sets of their own and the failing memory lines in other sets. Port 1
  // gets a cache that keeps every damaged line, to avoid a clean eviction rewriting an entry.
  sock_cfg[1].cache_sets = DAMAGED;
  for (int k = 0; k < DAMAGED; k++) begin
    damaged[k] = L(k);
    do_op(1, OP_LOAD, damaged[k]);
  end
  for (int j = 0; j < 32; j++) mem_rresp[sys_to_local(L(200+j))] = j % 2 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  wait_ports(8'h02);
  wait_cycles(20);
  for (int k = 0; k < DAMAGED; k++) pf_damage(damaged[k], 2'b01);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  cover_axi_errors = 0;
  cover_axi_count = 1;
  injected = stat_rsp_injected;

  // ports 6 and 7 hold nothing and are never probed, so each of their responses is unexpected
  start = cycle + 10;
  for (int c = 0; c < FLOOD; c++) begin
    inject_unexpected(6, RSP_PRB_ACK, TRK_N - 1, 0, start + c);
    inject_unexpected(7, RSP_WR_DATA, TRK_N - 1, 1, start + c);
  end
  foreach (readers[i])
    for (int r = 0; r < 8; r++) begin
      for (int j = 0; j < 32; j++) do_op(readers[i], OP_NC_READ, L(200 + j));
      do_wait(readers[i], 150 + 40 * i);
    end
  for (int k = 0; k < DAMAGED; k++) begin
    do_wait(2 + k % 2, 60 + 17 * k % 50);
    do_op(2 + k % 2, OP_LOAD, damaged[k]);
  end
  wait_idle();
  while (stat_rsp_injected - injected < 2 * FLOOD && cycle - start < 4 * FLOOD) wait_cycles(100);
  wait_cycles(50);
  cover_axi_count = 0;
  mem_rresp.delete();

  unexpected = int'(stat_rsp_injected - injected);
  if (unexpected != 2 * FLOOD)
    tb_error($sformatf("%0d of %0d injected responses left the links", unexpected, 2 * FLOOD));
  if (cover_axi_errors == 0) tb_error("no memory read answered with an error");
  $display("%0d unexpected responses, %0d memory errors and %0d corrected filter errors", unexpected, cover_axi_errors,
           DAMAGED);
  expect_err_count(unexpected + cover_axi_errors + DAMAGED, DAMAGED, "errors of four sources");
  expect_class(ERR_UNEXPECTED, unexpected, "errors of four sources");
  expect_class(ERR_AXI, cover_axi_errors, "errors of four sources");
  expect_class(ERR_PF_CORRECTED, DAMAGED, "errors of four sources");
  expect_class(ERR_DECODE, 0, "errors of four sources");
  expect_class(ERR_PF_UNCORRECTED, 0, "errors of four sources");
  expect_overflow(1, "errors of four sources");
  foreach (damaged[k]) step(5, OP_LOAD, damaged[k]);
endtask

// more errors than the counts hold
task automatic t_cover_count_saturate();
  localparam int ROUNDS = 8250;
  longint injected;
  longint start;
  logic [31:0] v;
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  injected = stat_rsp_injected;
  start = cycle + 10;
  for (int c = 0; c < ROUNDS; c++)
    for (int p = 0; p < NUM_PORTS; p++)
      inject_unexpected(p, p % 2 ? RSP_PRB_ACK : RSP_COMP_ACK, TRK_N - 1, 0, start + c);
  while (stat_rsp_injected - injected < NUM_PORTS * ROUNDS && cycle - start < 4 * ROUNDS) wait_cycles(100);
  wait_cycles(50);
  if (stat_rsp_injected - injected != NUM_PORTS * ROUNDS)
    tb_error($sformatf("%0d of %0d injected responses left the links", stat_rsp_injected - injected, NUM_PORTS * ROUNDS
             ));
  expect_err_count(16'hffff, 0, "more errors than the count holds");
  expect_class(ERR_UNEXPECTED, 16'hffff, "more errors than the count holds");
  expect_error_log(ERR_UNEXPECTED, 0, "more errors than the count holds");
  expect_overflow(1, "more errors than the count holds");

  // a clear starts the counts again
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  apb.read_ok(REG_ERR_STATUS, v);
  if (v != 0) tb_error($sformatf("ERR_STATUS %h after a clear", v));
  expect_err_count(0, 0, "after a clear");
  inject_unexpected(3, RSP_PRB_ACK, TRK_N - 1, 0, cycle + 2);
  wait_cycles(30);
  expect_err_count(1, 0, "one error after a clear");
  expect_class(ERR_UNEXPECTED, 1, "one error after a clear");
  step(2, OP_LOAD, L(7));
endtask

// register accesses whose setup phase follows the previous access phase directly
task automatic expect_pair(bit write0, logic [11:0] addr0, logic [31:0] wdata0, logic [31:0] rdata0, bit err0,
                           bit write1, logic [11:0] addr1, logic [31:0] wdata1, logic [31:0] rdata1, bit err1);
  logic [31:0] seen0;
  logic [31:0] seen1;
  bit e0;
  bit e1;
  apb.pair(write0, addr0, wdata0, seen0, e0, write1, addr1, wdata1, seen1, e1);
  if (e0 != err0 || (!write0 && seen0 !== rdata0))
    tb_error($sformatf(
             "first of a pair, %s %h: data %h error %0d, expected %h error %0d",
             write0 ? "write" : "read",
             addr0,
             seen0,
             e0,
             rdata0,
             err0
             ));
  if (e1 != err1 || (!write1 && seen1 !== rdata1))
    tb_error($sformatf(
             "second of a pair, %s %h: data %h error %0d, expected %h error %0d",
             write1 ? "write" : "read",
             addr1,
             seen1,
             e1,
             rdata1,
             err1
             ));
endtask

task automatic t_cover_apb_back_to_back();
  logic [31:0] st;
  logic [11:0] spare;
  logic [11:0] live;
  configure_map();
  apb.read_ok(REG_STATUS, st);
  spare = st[STATUS_EPOCH_BIT] ? REG_AMAP0_BASE : REG_AMAP1_BASE;
  live  = st[STATUS_EPOCH_BIT] ? REG_AMAP1_BASE : REG_AMAP0_BASE;

  expect_pair(0, REG_ID, 0, VHN_ID_VALUE, 0, 0, REG_STATUS, 0, st, 0);
  expect_pair(1, REG_CTRL, 32'h1 << CTRL_IRQ_EN_BIT, 0, 0, 0, REG_CTRL, 0, 32'h1 << CTRL_IRQ_EN_BIT, 0);
  expect_pair(1, REG_CTRL, 32'h0, 0, 0, 1, REG_PERF_CTRL, 32'h1 << PERF_CTRL_FREEZE_BIT, 0, 0);
  expect_pair(0, REG_PERF_CTRL, 0, 32'h1 << PERF_CTRL_FREEZE_BIT, 0, 0, REG_CTRL, 0, 0, 0);
  expect_pair(1, spare + AMAP_RANGE_BASE_OFS, 32'h123, 0, 0, 0, spare + AMAP_RANGE_BASE_OFS, 0, 32'h123, 0);

  // a refused access next to an accepted one
  expect_pair(1, REG_ID, 32'h5, 0, 1, 0, REG_ID, 0, VHN_ID_VALUE, 0);
  expect_pair(1, live + AMAP_RANGE_BASE_OFS, 32'h7, 0, 1, 0, live + AMAP_RANGE_BASE_OFS, 0, 32'(map_base_block), 0);
  expect_pair(0, 12'hffc, 0, 0, 1, 1, REG_PERF_CTRL, 32'h0, 0, 0);
  expect_pair(0, REG_PERF_CTRL, 0, 0, 0, 0, REG_CMD, 0, 0, 0);
  apb.write_ok(spare + AMAP_RANGE_BASE_OFS, 32'h0);
  step_store(2, L(9), 95);
  step(3, OP_LOAD, L(9));
endtask

// Four ports keep bank 0 of a full filter busy with stores to lines that the others share, while
// three ports miss on new lines of the same bank, so the evictions of those misses wait for bank
// room beside requests that find it.
function automatic lineaddr_t line_at(int set, longint way);
  return L(way * PF_SETS + set);
endfunction

task automatic t_hammer_bank();
  int sets;
  int bank_sets;
  int bank_lines;
  int rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 150;
  sets = filter_sets();
  bank_sets = sets / PF_BANKS;
  bank_lines = bank_sets * PF_WAYS;
  configure_map();
  all_unlimited();
  enter_directed();
  for (int p = 0; p < NUM_PORTS; p++) sock_cfg[p].max_outst = 32;

  // every way of every set
  for (int i = 0; i < sets * PF_WAYS; i++) begin
    do_op(i % NUM_PORTS, OP_LOAD, line_at(i % sets, i / sets));
  end
  wait_idle(sets * PF_WAYS * 8);

  // bank 0 only: stores to cached lines and loads of new ones
  for (int k = 0; k < rounds; k++) begin
    for (int p = 0; p < 4; p++) begin
      int j;
      j = (k + 16 * p) % bank_lines;
      do_store(p, line_at(PF_BANKS * (j % bank_sets), j / bank_sets), pattern(1000 + k * 4 + p));
    end
    for (int p = 4; p < NUM_PORTS; p++) begin
      int n;
      n = k * 3 + p - 4;
      do_op(p, OP_LOAD, line_at(PF_BANKS * (n % bank_sets), PF_WAYS + n / bank_sets));
    end
  end
  wait_idle(rounds * 400);

  // every cached line of bank 0 read back
  for (int j = 0; j < bank_lines; j++) begin
    do_op(4 + j % 3, OP_LOAD, line_at(PF_BANKS * (j % bank_sets), j / bank_sets));
  end
  wait_idle(bank_lines * 100);

`ifdef VHN_NETLIST
  tb_error("the bank-room count needs the tracker checker of the RTL");
`else
  $display("%0d evictions waited for bank room in %0d cycles, longest filter port wait %0d cycles",
           cycle, dut.u_tracker.u_progress_chk.evict_bank_waits,
           dut.u_tracker.u_progress_chk.filter_wait_max);
  if (dut.u_tracker.u_progress_chk.evict_bank_waits == 0)
    tb_error("no eviction waited for bank room");
`endif
endtask

// A probe wait that began while the probe timeout was off is bounded by the limit written later.
// The limit is written once the wait has outlived 15 ticks, so its age has passed the new limit.
task automatic t_timeout_limit_late();
  logic [31:0] v;
  logic [31:0] classes[ERR_CLASS_REGS];
  configure_map();
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  step(1, OP_LOAD, L(700));

  // tick every 16 cycles, every limit off
  apb.write_ok(REG_TIMEOUT, 32'h0);
  link_cfg[5].rsp_hold = 1;
  do_op(2, OP_LOAD, L(701));
  wait_req_flit(2);
  expect_poison_for(2, L(701));
  wait_cycles(20 * 16);
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[0]) tb_error($sformatf("ERR_STATUS %h while every timeout is off", v));

  // a limit of 4 ticks ends the wait within 4 ticks of the write
  apb.write_ok(REG_TIMEOUT, SHORT_TIMEOUT);
  wait_cycles(4 * 16 + 32);
  apb.read_ok(REG_ERR_STATUS, v);
  if (!v[0]) begin
    tb_error("the probe wait did not time out within 4 ticks of its limit being set");
    link_cfg[5].rsp_hold = 0;
    wait_ports(1 << 2);
    return;
  end
  wait_ports(1 << 2);
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 5, 5, "probe timeout under a limit set late");

  // the lost socket's late answers are dropped, and traffic goes on without it
  link_cfg[5].rsp_hold = 0;
  idle_mask = 8'hdf;
  for (int i = 0; i < 8; i++) if (i != 5) step(i, OP_LOAD, L(702 + i));
  step_store(3, L(700), 7);
  step(4, OP_LOAD, L(700));
  idle_mask = '1;
  read_classes(classes);
  if (class_of(classes, ERR_PROBE_TIMEOUT) != 1)
    tb_error($sformatf("%0d timeouts counted, expected one", class_of(classes, ERR_PROBE_TIMEOUT)));
endtask

// The same for the pull wait of a write-back whose data socket 4 holds back: only the pull limit is
// written, so no other wait can end it.
task automatic t_timeout_limit_late_pull();
  logic [31:0] v;
  logic [31:0] classes[ERR_CLASS_REGS];
  configure_map();
  step_store(4, L(790), 3);
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // tick every 16 cycles, every limit off
  apb.write_ok(REG_TIMEOUT, 32'h0);
  link_cfg[4].rsp_hold = 1;
  do_op(4, OP_EVICT, L(790));
  wait_req_flit(4);
  wait_cycles(20 * 16);
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[0]) tb_error($sformatf("ERR_STATUS %h while every timeout is off", v));

  // a pull limit of 4 ticks ends the wait within 4 ticks of the write
  apb.write_ok(REG_TIMEOUT, 32'h4 << TIMEOUT_PULL_LSB);
  wait_cycles(4 * 16 + 32);
  apb.read_ok(REG_ERR_STATUS, v);
  if (!v[0]) tb_error("the pull wait did not time out within 4 ticks of its limit being set");
  expect_log(2'b11, ERR_PROBE_TIMEOUT, 4, 4, "pull timeout under a limit set late");
  read_classes(classes);
  if (class_of(classes, ERR_PROBE_TIMEOUT) != 1)
    tb_error($sformatf("%0d timeouts counted, expected one", class_of(classes, ERR_PROBE_TIMEOUT)));

  // the lost write-back writes its line poisoned, and the others go on without socket 4
  give_up_socket(4, 0);
  link_cfg[4].rsp_hold = 0;
  step(1, OP_LOAD, L(790));
  step(2, OP_LOAD, L(791));
endtask

// Status reads in the setup phase right after a command write: CMD_STATUS names the command just
// written, and STATUS.BUSY shows the flow that it started.
task automatic t_cmd_status_after_write();
  logic [31:0] st;
  logic [31:0] status_expect;
  bit ok;
  logic [1:0] mode;
  configure_map();
  expect_command(CMD_BROADCAST, 16'd0);
  apb.read_ok(REG_CMD_STATUS, st);
  if (st != 32'(CMD_BROADCAST) << CMDST_OP_LSB) tb_error($sformatf("CMD_STATUS %h after an accepted command", st));

  // a reserved opcode is always refused
  status_expect = 32'(CMD_BROADCAST) << CMDST_OP_LSB | 32'h1 << CMDST_REFUSED_BIT;
  expect_pair(1, REG_CMD, 32'h7, 0, 0, 0, REG_CMD_STATUS, 0, status_expect, 0);
  apb.read_ok(REG_CMD_STATUS, st);
  if (st != status_expect) tb_error($sformatf("CMD_STATUS %h after a refused command", st));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // warm-up clears the filter for PF_SETS / PF_BANKS cycles, busy from its acceptance on
  mode_uncertain = 1;
  mode_epoch++;
  begin
    logic [31:0] seen;
    logic [31:0] unused;
    bit e0;
    bit e1;
    apb.pair(1, REG_CMD, {16'd0, 12'd0, CMD_DIRECTED}, unused, e0, 0, REG_STATUS, 0, seen, e1);
    if (e0 || e1) tb_error("a command write and status read pair answered with PSLVERR");
    if (!seen[STATUS_BUSY_BIT]) tb_error($sformatf("STATUS %h right after CMD_DIRECTED, BUSY expected", seen));
  end
  apb.read_ok(REG_CMD_STATUS, st);
  if (st[CMDST_OP_LSB+:CMD_OP_W] != CMD_DIRECTED || st[CMDST_REFUSED_BIT])
    tb_error($sformatf("CMD_STATUS %h while warm-up runs", st));
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  if (!ok) tb_error("warm-up never ended");
  read_mode(mode);
  if (mode != MODE_DIRECTED) tb_error($sformatf("mode %0d after warm-up", mode));
  ref_mode = MODE_DIRECTED;
  mode_uncertain = 0;
  step(2, OP_LOAD, L(20));
  step_store(3, L(20), 9);
  step(4, OP_LOAD, L(20));
endtask

// Unexpected RSP_FLUSH_DONE answers on three ports in three cycles running; each one is counted.
task automatic t_flush_done_unexpected_count();
  logic [31:0] v;
  logic [31:0] classes[ERR_CLASS_REGS];
  longint due;
  longint injected_before;
  configure_map();
  step(1, OP_LOAD, L(30));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  injected_before = stat_rsp_injected;
  due = cycle + 4;
  for (int k = 0; k < 3; k++) for (int p = 1; p < 4; p++) inject_unexpected(p, RSP_FLUSH_DONE, 0, 0, due + k);
  wait_cycles(40);
  if (stat_rsp_injected - injected_before != 9)
    tb_error($sformatf("%0d of 9 flush-done answers left the links", stat_rsp_injected - injected_before));
  read_classes(classes);
  if (class_of(classes, ERR_UNEXPECTED) != 9)
    tb_error($sformatf("%0d unexpected responses counted, expected 9", class_of(classes, ERR_UNEXPECTED)));
  apb.read_ok(REG_ERR_COUNT, v);
  if (v[15:0] != 16'd9) tb_error($sformatf("ERR_COUNT.ERRORS %0d, expected 9", v[15:0]));
  expect_log(2'b01, ERR_UNEXPECTED, -1, 1, "unexpected flush done");
  expect_overflow(1, "unexpected flush done");
  step(2, OP_LOAD, L(30));
endtask

// Reads whose setup phase follows a clear write at once: the error log and counts read empty after
// ERR_CLEAR, and a counter reads zero after PERF_CTRL.CLEAR while no event arrives.
task automatic t_clear_then_read();
  logic [11:0] perf_lo;
  logic [31:0] v;
  perf_lo = REG_PERF_BASE + 12'(8 * PERF_AXI_READ);
  configure_map();
  step(1, OP_LOAD, L(40));
  step(2, OP_LOAD, unmapped(3));
  wait_idle();
  wait_cycles(10);

  // the log holds the decode error until the clear
  apb.read_ok(REG_ERR_STATUS, v);
  if (v != 32'h1) tb_error($sformatf("ERR_STATUS %h after a decode error", v));
  expect_pair(1, REG_ERR_CLEAR, 32'h1, 0, 0, 0, REG_ERR_STATUS, 0, 32'h0, 0);
  step(3, OP_LOAD, unmapped(4));
  wait_cycles(10);
  expect_pair(1, REG_ERR_CLEAR, 32'h1, 0, 0, 0, REG_ERR_COUNT, 0, 32'h0, 0);
  step(4, OP_LOAD, unmapped(5));
  wait_cycles(10);
  expect_pair(1, REG_ERR_CLEAR, 32'h1, 0, 0, 0, REG_ERR_INFO, 0, 32'h0, 0);

  // a load reads memory, and the idle home counts nothing after the clear
  apb.write_ok(REG_PERF_CTRL, 32'h1 << PERF_CTRL_CLEAR_BIT);
  step(5, OP_LOAD, L(41));
  wait_idle();
  wait_cycles(10);
  expect_pair(1, REG_PERF_CTRL, 32'h1 << PERF_CTRL_CLEAR_BIT, 0, 0, 0, perf_lo, 0, 32'h0, 0);
  step(6, OP_LOAD, L(40));
endtask

// Reads whose setup phase follows a command write at once: WAY_EN and STATUS.MODE show the
// command, whose effect the register description gives as immediate.
task automatic t_cmd_effect_after_write();
  logic [31:0] v;
  bit ok;
  configure_map();
  step(1, OP_LOAD, L(50));
  enter_directed();

  // ways disabled in directed mode are swept, and victim choice stops using them at once
  expect_pair(1, REG_CMD, {16'h00ff, 12'd0, CMD_SET_WAYS}, 0, 0, 0, REG_WAY_EN, 0, 32'h0000_00ff, 0);
  apb.poll(REG_STATUS, 32'h1 << STATUS_BUSY_BIT, 32'h0, 10000, ok);
  if (!ok) tb_error("way-disable sweep never ended");
  step(2, OP_LOAD, L(50));

  // broadcast mode for the next lookup
  mode_uncertain = 1;
  mode_epoch++;
  apb.read_ok(REG_STATUS, v);
  v[STATUS_MODE_LSB+:2] = MODE_BROADCAST;
  expect_pair(1, REG_CMD, {16'd0, 12'd0, CMD_BROADCAST}, 0, 0, 0, REG_STATUS, 0, v, 0);
  ref_mode = MODE_BROADCAST;
  mode_uncertain = 0;

  // newly enabled ways are used at once
  expect_pair(1, REG_CMD, {16'hffff, 12'd0, CMD_SET_WAYS}, 0, 0, 0, REG_WAY_EN, 0, 32'h0000_ffff, 0);
  step(3, OP_LOAD, L(50));
  step_store(4, L(51), 3);
  step(5, OP_LOAD, L(51));
endtask

// The home restarts while socket 7's link is down, and the link comes up later. The link never
// fell, so socket 7 is not lost: its probes count as answered with state I until the link is up,
// and its requests are served once it is.
task automatic t_link_up_after_reset();
  logic [31:0] v;
  configure_map();
  step(1, OP_LOAD, L(60));
  link_down[7] = 1;
  reset_home(10);
  configure_map();
  idle_mask = 8'h7f;
  apb.write_ok(REG_ERR_CLEAR, 32'h1);

  // broadcast reads while the link is down
  step(1, OP_LOAD, L(61));
  step(2, OP_NC_READ, L(61));
  step_store(3, L(63), 4);
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_BUSY_BIT]) tb_error($sformatf("STATUS %h busy with no flow and no loss", v));
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[0]) begin
    logic [31:0] info;
    apb.read_ok(REG_ERR_INFO, info);
    tb_error($sformatf("ERR_STATUS %h, ERR_INFO %h with no error", v, info));
  end

  // the link comes up and socket 7 takes part
  link_down[7] = 0;
  wait_cycles(50);
  idle_mask = '1;
  step(7, OP_LOAD, L(62));
  step(7, OP_LOAD, L(61));
  step(4, OP_LOAD, L(63));
  step_store(7, L(63), 5);
  step(5, OP_LOAD, L(63));
  apb.read_ok(REG_SOCKET_EN, v);
  if (v != 32'hff) tb_error($sformatf("SOCKET_EN %h, expected every socket", v));
endtask

// Socket 6 is lost by its link and removed, then added back while its link is still down. The
// port is no longer lost once the socket has left SOCKET_EN, so the added socket's probes count as
// answered with state I until its link comes up, and it takes part from then on.
task automatic t_link_up_after_remove();
  logic [31:0] v;
  configure_map();
  step(1, OP_LOAD, L(70));
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  link_down[6] = 1;
  idle_mask = 8'hbf;
  wait_cycles(20);
  wait_busy_clear("removal of socket 6 after its link went down");
  expect_socket_en(8'hbf, "removal of socket 6 after its link went down");
  expect_log(2'b11, ERR_LINK_DOWN, 6, -1, "link of socket 6 down");
  socket_removed(6);

  // added back with the link still down
  apb.write_ok(REG_ERR_CLEAR, 32'h1);
  socket_added(6);
  expect_command(CMD_ADD_SOCKET, 16'd6);
  expect_socket_en(8'hff, "socket 6 added back with its link down");
  step(1, OP_LOAD, L(71));
  step(2, OP_NC_READ, L(71));
  step_store(3, L(72), 6);
  apb.read_ok(REG_STATUS, v);
  if (v[STATUS_BUSY_BIT]) tb_error($sformatf("STATUS %h busy with no flow and no loss", v));
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[0]) begin
    logic [31:0] info;
    apb.read_ok(REG_ERR_INFO, info);
    tb_error($sformatf("ERR_STATUS %h, ERR_INFO %h with no error", v, info));
  end

  // the link comes up and socket 6 takes part
  link_down[6] = 0;
  wait_cycles(50);
  idle_mask = '1;
  step(6, OP_LOAD, L(71));
  step(6, OP_LOAD, L(72));
  step_store(6, L(73), 7);
  step(4, OP_LOAD, L(73));
  step(5, OP_LOAD, L(70));
  apb.read_ok(REG_ERR_STATUS, v);
  if (v[0]) tb_error($sformatf("ERR_STATUS %h after socket 6 came back", v));
endtask

task automatic run_cover_test(string name, output bit found);
  found = 1;
  case (name)
    "cover_other_home": t_cover_other_home();
    "cover_reverse_miss": t_cover_reverse_miss();
    "cover_pf_ecc_log": t_cover_pf_ecc_log();
    "cover_sweep_uerr": t_cover_sweep_uerr();
    "cover_error_sources": t_cover_error_sources();
    "cover_count_saturate": t_cover_count_saturate();
    "cover_apb_back_to_back": t_cover_apb_back_to_back();
    "hammer_bank": t_hammer_bank();
    "timeout_limit_late": t_timeout_limit_late();
    "timeout_limit_late_pull": t_timeout_limit_late_pull();
    "cmd_status_after_write": t_cmd_status_after_write();
    "flush_done_unexpected_count": t_flush_done_unexpected_count();
    "clear_then_read": t_clear_then_read();
    "cmd_effect_after_write": t_cmd_effect_after_write();
    "link_up_after_reset": t_link_up_after_reset();
    "link_up_after_remove": t_link_up_after_remove();
    default: found = 0;
  endcase
endtask
