// tracker unit tests, included in tb_tracker

int rtag_next[NUM_PORTS];
bit sock_busy[lline_t][NUM_SOCKETS];

function automatic void issue(int port, logic [3:0] opc, lline_t l, logic [1:0] dec = DEC_OK, bit posted = 1'b0,
                              bit full = 1'b1);
  req_t r;
  int s;
  s = socket_of_port(port);
  r.flit = make_flit(opc, rtag_next[port], l, posted, full);
  r.lline = l;
  r.dec = dec;
  rtag_next[port] = (rtag_next[port] + 1) % 256;
  if (!cst.exists(l)) for (int k = 0; k < NUM_SOCKETS; k++) cst[l][k] = CST_I;
  if (!wb_data.exists(l)) for (int k = 0; k < NUM_SOCKETS; k++) wb_data[l][k] = 1'b0;
  if (dec == DEC_OK) begin
    if (opc == REQ_WRITEBACK) begin
      wb_data[l][s] = 1'b1;
      cst[l][s] = CST_I;
    end
    if (opc == REQ_EVICT_CLEAN) cst[l][s] = CST_I;
  end
  req_q[port].push_back(r);
endfunction

// an entry in the filter model and the matching cache states
function automatic void preload(lline_t l, logic [1:0] state, int owner, logic [NUM_SOCKETS-1:0] sharers,
                                bit dirty_owner = 1'b1);
  for (int k = 0; k < NUM_SOCKETS; k++) begin
    cst[l][k] = CST_I;
    wb_data[l][k] = 1'b0;
  end
  if (state == PFS_I) begin
    dir.delete(l);
    return;
  end
  if (state == PFS_EM) sharers = '0;
  if (state == PFS_S) owner = 0;
  dir[l] = '{state, owner[SOCKET_W-1:0], sharers, next_way};
  next_way = (next_way + 1) % PF_WAYS;
  for (int k = 0; k < NUM_SOCKETS; k++) if (sharers[k]) cst[l][k] = CST_S;
  if (state == PFS_EM) cst[l][owner] = dirty_owner ? CST_M : CST_E;
  if (state == PFS_O) cst[l][owner] = CST_O;
endfunction

function automatic bit idle();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if ((req_q[p].size() > 0) || (lane_q[p].size() > 0)) return 1'b0;
  end
  if (pipe_valid[1] || pipe_valid[2] || pipe_valid[3] || pipe_last_valid) return 1'b0;
  if ((pf_rsp_q.size() > 0) || (pf_done_q.size() > 0) || (prb_q.size() > 0) || (mrd_q.size() > 0) ||
      (aio_q.size() > 0) || (bie_q.size() > 0) || (release_q.size() > 0) || (ack_next.size() > 0))
    return 1'b0;
  for (int t = 0; t < TRK_N; t++) if (ent[t].live && (obligations(t) != "")) return 1'b0;
  return 1'b1;
endfunction

task automatic drain(int limit = 20000);
  int n;
  n = 0;
  while (!idle() && (n < limit)) begin
    @(negedge clk);
    n++;
  end
  if (trace) $display("%0d drained after %0d cycles", cycle, n);
  repeat (8) @(posedge clk);
endtask

function automatic void final_checks();
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (req_q[p].size() > 0) tb_error($sformatf("%0d requests of port %0d never picked", req_q[p].size(), p));
  end
  for (int t = 0; t < TRK_N; t++) begin
    if (ent[t].live && (obligations(t) != "")) tb_error($sformatf("entry %0d (opc %0d) still owes:%s", t, ent[t].opc,
                                                                  obligations(t)));
  end
  if (!trk_gen_ok || !trk_wb_ok) tb_error("pools not free after the drain");
  if (!trk_snap_empty) begin
    // no snapshot was taken, so the flag must read empty
    tb_error("snapshot not empty");
  end
endfunction

function automatic lline_t line_of(int n);
  return lline_t'(n * 37 + 5);
endfunction

// each request type on idle and cached lines, in directed and broadcast modes
task automatic test_basic();
  int n;
  logic [1:0] modes[2];
  modes = '{MODE_DIRECTED, MODE_BROADCAST};
  n = 0;
  foreach (modes[m]) begin
    rcfg_mode <= modes[m];
    @(posedge clk);

    // misses
    issue(0, REQ_RD_SHARED, line_of(n++));
    issue(1, REQ_RD_EXCL, line_of(n++));
    issue(2, REQ_NC_READ, line_of(n++));
    issue(3, REQ_NC_WRITE, line_of(n++));
    issue(4, REQ_NC_WRITE, line_of(n++), DEC_OK, 1'b0, 1'b0);
    issue(5, REQ_ATOMIC, line_of(n++));
    issue(6, REQ_FLUSH, line_of(n++));
    issue(7, REQ_FENCE, line_of(n++));
    drain();

    // read shared of a line held M, E, O and S elsewhere
    preload(line_of(n), PFS_EM, 3, '0, 1'b1);
    issue(1, REQ_RD_SHARED, line_of(n++));
    preload(line_of(n), PFS_EM, 3, '0, 1'b0);
    issue(1, REQ_RD_SHARED, line_of(n++));
    preload(line_of(n), PFS_O, 2, 8'h30);
    issue(1, REQ_RD_SHARED, line_of(n++));
    preload(line_of(n), PFS_S, 0, 8'h24);
    issue(1, REQ_RD_SHARED, line_of(n++));
    preload(line_of(n), PFS_EM, 1, '0, 1'b1);
    issue(1, REQ_RD_SHARED, line_of(n++));
    drain();

    // exclusive reads, upgrades listed and not listed, non-coherent traffic to cached lines
    preload(line_of(n), PFS_O, 2, 8'h0a);
    issue(4, REQ_RD_EXCL, line_of(n++));
    preload(line_of(n), PFS_S, 0, 8'h1c);
    issue(3, REQ_UPGRADE, line_of(n++));
    preload(line_of(n), PFS_O, 5, 8'h06);
    issue(5, REQ_UPGRADE, line_of(n++));
    preload(line_of(n), PFS_S, 0, 8'h06);
    issue(5, REQ_UPGRADE, line_of(n++));
    preload(line_of(n), PFS_EM, 6, '0, 1'b1);
    issue(2, REQ_NC_READ, line_of(n++));
    preload(line_of(n), PFS_O, 6, 8'h81);
    issue(2, REQ_NC_WRITE, line_of(n++));
    preload(line_of(n), PFS_S, 0, 8'h81);
    issue(7, REQ_ATOMIC, line_of(n++));
    drain();

    // write-backs and clean evictions
    preload(line_of(n), PFS_EM, 2, '0, 1'b1);
    issue(2, REQ_WRITEBACK, line_of(n++));
    preload(line_of(n), PFS_O, 3, 8'h11);
    issue(3, REQ_WRITEBACK, line_of(n++));
    preload(line_of(n), PFS_S, 0, 8'h12);
    issue(4, REQ_EVICT_CLEAN, line_of(n++));
    preload(line_of(n), PFS_EM, 5, '0, 1'b0);
    issue(5, REQ_EVICT_CLEAN, line_of(n++));
    drain();
  end
endtask

// one line, many requesters: served one at a time in allocation order
task automatic test_chain();
  lline_t l;
  int p;
  rcfg_mode <= MODE_DIRECTED;
  egr_ready_pct = 60;
  prb_lat = 7;
  for (int round = 0; round < 12; round++) begin
    l = line_of(500 + round);
    preload(l, (round % 3 == 0) ? PFS_I : ((round % 3 == 1) ? PFS_EM : PFS_S), round % 8, 8'h05);
    for (int k = 0; k < 8; k++) begin
      p = (round + k) % NUM_PORTS;
      case ((round + k) % 5)
        0: issue(p, REQ_RD_SHARED, l);
        1: issue(p, REQ_RD_EXCL, l);
        2: issue(p, REQ_NC_READ, l);
        3: issue(p, REQ_NC_WRITE, l);
        default: issue(p, REQ_ATOMIC, l);
      endcase
    end
    if (round % 4 == 3) drain();
  end

  // an upgrade behind the read exclusive that takes its copy
  l = line_of(600);
  preload(l, PFS_S, 0, 8'h0c);
  issue(2, REQ_RD_EXCL, l);
  issue(3, REQ_UPGRADE, l);
  drain();
  rcfg_mode <= MODE_BROADCAST;
  l = line_of(601);
  preload(l, PFS_I, 0, 8'h00);
  cst[l][3] = CST_S;
  cst[l][2] = CST_S;
  issue(2, REQ_RD_EXCL, l);
  issue(3, REQ_UPGRADE, l);
endtask

// decode errors and requests from a disabled socket
task automatic test_errors();
  int n;
  logic [3:0] opcs[10];
  longint errs;
  opcs = '{REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE, REQ_WRITEBACK, REQ_EVICT_CLEAN, REQ_NC_READ, REQ_NC_WRITE,
           REQ_ATOMIC, REQ_FLUSH, REQ_FENCE};
  rcfg_mode <= MODE_DIRECTED;
  @(posedge clk);
  n = 0;
  foreach (opcs[i]) begin
    issue(i % NUM_PORTS, opcs[i], line_of(700 + i), DEC_MMIO + (i % 3));
    n++;
  end
  issue(1, REQ_NC_WRITE, line_of(720), DEC_NO_RANGE, 1'b1);
  drain();
  errs = n_err;
  if (errs != 9) tb_error($sformatf("%0d decode errors reported, expected 9", errs));

  rcfg_socket_en <= 8'hfb;
  @(posedge clk);
  foreach (opcs[i]) issue(2, opcs[i], line_of(730 + i));
  drain();
  if (n_err != errs) tb_error("requests of a disabled socket logged");
  rcfg_socket_en <= 8'hff;
  @(posedge clk);
  issue(2, REQ_RD_SHARED, line_of(750));
endtask

// pool limits with every response held back
task automatic test_pools();
  longint n0;
  rcfg_mode <= MODE_DIRECTED;
  hold_egress = 1'b1;
  @(posedge clk);
  n0 = n_alloc;
  for (int k = 0; k < GEN_N + 6; k++) issue(k % NUM_PORTS, REQ_RD_SHARED, line_of(800 + k));
  repeat (GEN_N + 40) @(posedge clk);
  if (n_alloc - n0 != GEN_N) tb_error($sformatf("%0d reads allocated with responses held, expected %0d", n_alloc - n0, GEN_N));
  if (trk_gen_ok) tb_error("trk_gen_ok high with the general pool full");

  // write-backs still fit their own pool
  n0 = n_alloc;
  for (int k = 0; k < TRK_WB_N + 2; k++) begin
    preload(line_of(900 + k), PFS_EM, 1, '0, 1'b1);
    issue(1, REQ_WRITEBACK, line_of(900 + k));
  end
  repeat (40) @(posedge clk);
  if (n_alloc - n0 != TRK_WB_N) tb_error($sformatf("%0d write-backs allocated, expected %0d", n_alloc - n0, TRK_WB_N));
  if (trk_wb_ok) tb_error("trk_wb_ok high with both pools full");

  // evictions have their own pool
  n0 = n_ev;
  prb_ready_pct = 0;
  for (int k = 0; k < TRK_EV_N + 2; k++) begin
    preload(line_of(950 + k), PFS_S, 0, 8'h03);
    bie_q.push_back('{line_of(950 + k), k, -1, 1'b0});
  end
  repeat (60) @(posedge clk);
  if (n_ev - n0 != TRK_EV_N) tb_error($sformatf("%0d evictions allocated, expected %0d", n_ev - n0, TRK_EV_N));
  if (trk_ev_ok) tb_error("trk_ev_ok high with the eviction pool full");
  prb_ready_pct = 100;
  hold_egress = 1'b0;
endtask

// every model answers at once: one allocation per cycle
task automatic test_throughput();
  longint n0;
  longint c0;
  int total;
  string mode;
  if (!$value$plusargs("MODE=%s", mode)) mode = "directed";
  rcfg_mode <= (mode == "broadcast") ? MODE_BROADCAST : MODE_DIRECTED;
  pf_lat = 3;
  prb_lat = 1;
  mem_lat = 2;
  sock_lat = 1;
  @(posedge clk);
  total = 800;
  for (int k = 0; k < total; k++) issue(k % 4, REQ_RD_SHARED, line_of(2000 + k));
  while (n_alloc == 0) @(posedge clk);
  n0 = n_alloc;
  c0 = cycle;
  repeat (500) @(posedge clk);
  if (n_alloc - n0 < 495) tb_error($sformatf("%0d allocations in 500 cycles", n_alloc - n0));
  $display("throughput, %s mode: %0d allocations in 500 cycles", mode, n_alloc - n0);
endtask

// random mixes of legal requests
task automatic random_request(int lines_count);
  lline_t l;
  int p;
  int s;
  int pick;
  p = $urandom_range(NUM_PORTS - 1);
  s = socket_of_port(p);
  l = line_of(3000 + $urandom_range(lines_count - 1));
  if (!cst.exists(l)) for (int k = 0; k < NUM_SOCKETS; k++) cst[l][k] = CST_I;
  if (!wb_data.exists(l)) for (int k = 0; k < NUM_SOCKETS; k++) wb_data[l][k] = 1'b0;
  pick = $urandom_range(99);
  if (pick < 20) begin
    issue(p, REQ_NC_READ, l);
    return;
  end
  if (pick < 28) begin
    issue(p, REQ_NC_WRITE, l, DEC_OK, 1'b0, $urandom_range(1));
    return;
  end
  if (pick < 33) begin
    issue(p, REQ_ATOMIC, l);
    return;
  end
  if (pick < 35) begin
    issue(p, $urandom_range(1) ? REQ_FLUSH : REQ_FENCE, l);
    return;
  end
  if (pick < 37) begin
    issue(p, REQ_RD_SHARED, l, DEC_OTHER_HOME);
    return;
  end

  // cache requests: one per socket and line, legal for the socket's state
  if (sock_busy.exists(l) && sock_busy[l][s]) return;
  case (cst[l][s])
    CST_I: issue(p, $urandom_range(1) ? REQ_RD_SHARED : REQ_RD_EXCL, l);
    CST_S: issue(p, $urandom_range(1) ? REQ_UPGRADE : REQ_EVICT_CLEAN, l);
    CST_E: issue(p, REQ_EVICT_CLEAN, l);
    CST_O: issue(p, $urandom_range(1) ? REQ_UPGRADE : REQ_WRITEBACK, l);
    default: issue(p, REQ_WRITEBACK, l);
  endcase
  sock_busy[l][s] = 1'b1;
endtask

// a socket may issue its next cache request for a line once the last one is answered
always @(posedge clk) begin
  if (trk_rsp_valid && (trk_rsp_hdr[RSP_OPC_LSB+:RSP_OPC_W] != RSP_PULL)) begin
    int t;
    t = int'(trk_rsp_hdr[RSP_HTAG_LSB+:HTAG_W]);
    if (ent[t].live && !ent[t].is_ev && sock_busy.exists(ent[t].lline)) sock_busy[ent[t].lline][ent[t].socket] = 1'b0;
  end
end

function automatic logic [1:0] mode_of(string mode);
  if (mode == "broadcast") return MODE_BROADCAST;
  if (mode == "warmup") return MODE_WARMUP;
  return MODE_DIRECTED;
endfunction

task automatic test_random();
  int count;
  int lines_count;
  int successors_wanted;
  string mode;
  if (!$value$plusargs("COUNT=%d", count)) count = 1500;
  if (!$value$plusargs("LINES=%d", lines_count)) lines_count = 24;
  if (!$value$plusargs("MODE=%s", mode)) mode = "directed";
  rcfg_mode <= mode_of(mode);
  pf_ready_pct = 80;
  prb_ready_pct = 70;
  mrd_ready_pct = 80;
  mwr_ready_pct = 80;
  egr_ready_pct = 70;
  if (!$value$plusargs("EVICT=%d", evict_pct)) evict_pct = (mode == "broadcast") ? 0 : 15;
  if (!$value$plusargs("NOPROBE=%d", noprobe_pct)) noprobe_pct = 0;
  replay_pct = (mode == "broadcast") ? 0 : 10;
  @(posedge clk);
  for (int k = 0; k < count; k++) begin
    random_request(lines_count);
    if ($urandom_range(3) == 0) @(posedge clk);
    while ((req_q[0].size() + req_q[1].size() + req_q[2].size() + req_q[3].size() + req_q[4].size() +
            req_q[5].size() + req_q[6].size() + req_q[7].size()) > 16)
      @(posedge clk);
  end

  // the eviction checks must have had work
  drain();
  if ((evict_pct > 0) && (mode != "broadcast") && (n_ev == 0)) tb_error("no eviction in a test that asks for them");
  if ($value$plusargs("WAITER_SUCCESSORS=%d", successors_wanted) && (n_waiter_successors < successors_wanted))
    tb_error($sformatf("%0d eviction waiters had a successor on their line, expected at least %0d",
                       n_waiter_successors, successors_wanted));
  if ((noprobe_pct > 0) && (n_ev_noprobe == 0)) tb_error("no eviction without probes retired");
endtask

// victims whose reverse decode failed
task automatic test_evict_noprobe();
  int rounds;
  logic [1:0] states[3];
  rounds = 8;
  states = '{PFS_EM, PFS_O, PFS_S};
  rcfg_mode <= MODE_DIRECTED;
  evict_pct = 100;
  noprobe_pct = 100;
  @(posedge clk);
  for (int round = 0; round < rounds; round++) begin
    preload(line_of(4000 + round), states[round % 3], (round + 1) % NUM_SOCKETS, 8'h42, round % 2);
    issue(round % NUM_PORTS, (round % 2) ? REQ_RD_EXCL : REQ_RD_SHARED, line_of(4100 + round));
    if (round % 4 == 3) begin
      // a second miss right behind, while the first eviction may still be queued
      issue((round + 3) % NUM_PORTS, REQ_RD_SHARED, line_of(4200 + round));
    end
    drain();
  end
  if (n_ev_noprobe < rounds) tb_error($sformatf("%0d evictions without probes retired, expected at least %0d",
                                                n_ev_noprobe, rounds));
  if (n_ev_noprobe != n_ev) tb_error($sformatf("%0d of %0d evictions ran without probes", n_ev_noprobe, n_ev));
  if (n_noprobe_invalidated != n_ev_noprobe)
    tb_error($sformatf("%0d of %0d evictions without probes wrote their way invalid", n_noprobe_invalidated,
                       n_ev_noprobe));

  // a probed eviction after them
  noprobe_pct = 0;
  preload(line_of(4300), PFS_O, 2, 8'h09);
  issue(5, REQ_RD_EXCL, line_of(4301));
  drain();
  if (n_ev_noprobe == n_ev) tb_error("no eviction with probes after the ones without");
endtask

// evictions in broadcast and warm-up modes
task automatic test_evict_modes();
  string mode;
  int rounds;
  longint wide0;
  logic [1:0] states[3];
  if (!$value$plusargs("MODE=%s", mode)) mode = "broadcast";
  rounds = 6;
  states = '{PFS_EM, PFS_O, PFS_S};
  evict_pct = 100;

  // socket 4 is disabled and must not be probed
  rcfg_socket_en <= 8'hef;
  @(posedge clk);
  wide0 = n_ev_wide;
  for (int round = 0; round < rounds; round++) begin
    int port;
    bit victim_chosen;
    port = (round % 2) ? 6 : 1;
    rcfg_mode <= (mode == "warmup") ? MODE_WARMUP : MODE_DIRECTED;
    hold_bie = (mode == "broadcast");
    @(posedge clk);
    preload(line_of(4400 + round), states[round % 3], (round % 2) ? 2 : 7, 8'h88, round % 2);
    issue(port, (round % 3 == 2) ? REQ_RD_SHARED : REQ_RD_EXCL, line_of(4500 + round));
    // the victim is chosen in directed mode and handed over after the switch, as a queued eviction would be
    if (mode == "broadcast") begin
      victim_chosen = 1'b0;
      for (int n = 0; (n < 200) && !victim_chosen; n++) begin
        @(posedge clk);
        victim_chosen = (bie_q.size() > 0);
      end
      if (!victim_chosen) tb_error($sformatf("round %0d: no victim chosen", round));
      rcfg_mode <= MODE_BROADCAST;
      repeat (2) @(posedge clk);
      hold_bie = 1'b0;
    end
    drain();
  end
  if (n_ev_wide - wide0 < rounds) tb_error($sformatf("%0d evictions probed in %s mode, expected %0d",
                                                     n_ev_wide - wide0, mode, rounds));
  rcfg_socket_en <= 8'hff;
  rcfg_mode <= MODE_DIRECTED;
endtask

task automatic run_test();
  case (test_name)
    "basic": test_basic();
    "chain": test_chain();
    "errors": test_errors();
    "pools": test_pools();
    "throughput": test_throughput();
    "random": test_random();
    "evict_noprobe": test_evict_noprobe();
    "evict_modes": test_evict_modes();
    default: tb_error($sformatf("unknown test %s", test_name));
  endcase
endtask
