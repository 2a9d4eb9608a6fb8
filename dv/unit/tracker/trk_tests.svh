// tracker unit tests, included in tb_tracker

int rtag_next[NUM_PORTS];
bit sock_busy[lline_t][NUM_SOCKETS];

function automatic void issue(int port, logic [3:0] opc, lline_t l, logic [1:0] dec = DEC_OK, bit posted = 1'b0,
                              bit full = 1'b1, int stream = 0, bit relaxed = 1'b0);
  req_t r;
  int s;
  s = socket_of_port(port);
  r.flit = make_flit(opc, rtag_next[port], l, posted, full, stream, relaxed);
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
  drain();

  // a socket under removal in broadcast mode: its cache requests are refused, the rest are served,
  // and broadcasts leave it out
  rcfg_mode <= MODE_BROADCAST;
  rcfg_grant_refuse <= 8'h08;
  rcfg_bcast_en <= 8'hf7;
  @(posedge clk);
  foreach (opcs[i]) issue(3, opcs[i], line_of(760 + i));
  foreach (opcs[i]) issue(5, opcs[i], line_of(780 + i));
  drain();
  if (n_err != errs) tb_error("refused requests logged");
  rcfg_grant_refuse <= '0;
  rcfg_bcast_en <= '1;
  rcfg_mode <= MODE_DIRECTED;
  @(posedge clk);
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
// shares of posted writes and of fences and flushes, in percent, ahead of the other requests
int posted_pct = 0;
int barrier_pct = 0;

// epoch flips every so many cycles, as the reconfiguration controller makes them
int flip_every = 0;
longint n_flips = 0;

always @(posedge clk) begin
  if (rst_n && (flip_every > 0) && (cycle % flip_every == 0) && trk_flip_ok) begin
    rcfg_epoch <= !rcfg_epoch;
    amap_req_epoch_s3 <= !rcfg_epoch;
    n_flips++;
  end
end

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
  if (pick < posted_pct) begin
    issue(p, REQ_NC_WRITE, l, DEC_OK, 1'b1, $urandom_range(1), $urandom_range(3), $urandom_range(99) < 15);
    return;
  end
  if (pick < posted_pct + barrier_pct) begin
    issue(p, $urandom_range(1) ? REQ_FLUSH : REQ_FENCE, l);
    return;
  end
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
  if (!$value$plusargs("POSTED=%d", posted_pct)) posted_pct = 0;
  if (!$value$plusargs("BARRIER=%d", barrier_pct)) barrier_pct = 0;
  if (!$value$plusargs("FLIP=%d", flip_every)) flip_every = 0;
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
  if ((flip_every > 0) && (n_flips < 2)) tb_error($sformatf("%0d epoch flips", n_flips));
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

// a preloaded line in a way of a full set
function automatic void place(lline_t l, int set, int way, logic [1:0] state, int owner,
                              logic [NUM_SOCKETS-1:0] sharers, bit dirty_owner = 1'b1);
  preload(l, state, owner, sharers, dirty_owner);
  dir[l].way = way;
  full_set[l] = set;
endfunction

// newest entry allocated on a line since a sequence number, -1 if none
function automatic int find_entry(lline_t l, bit is_ev, logic [3:0] opc, longint since);
  int found;
  found = -1;
  for (int t = 0; t < TRK_N; t++) begin
    if (!ent[t].live || (ent[t].is_ev != is_ev) || (ent[t].lline != l) || (ent[t].seq < since)) continue;
    if (!is_ev && (ent[t].opc != opc)) continue;
    if ((found < 0) || (ent[t].seq > ent[found].seq)) found = t;
  end
  return found;
endfunction

task automatic wait_entry(output int t, input lline_t l, input bit is_ev, input logic [3:0] opc,
                          input longint since, input string what);
  t = -1;
  for (int n = 0; (n < 200) && (t < 0); n++) begin
    @(negedge clk);
    t = find_entry(l, is_ev, opc, since);
  end
  if (t < 0) tb_error($sformatf("%s on line %h never allocated", what, l));
endtask

// the memory model keeps a read until it is let go
function automatic void hold_read(int t);
  foreach (mrd_q[i]) if (mrd_q[i].tid == t) mrd_q[i].due = cycle + 64'd1000000000;
endfunction

function automatic void let_read_go(int t);
  foreach (mrd_q[i]) if (mrd_q[i].tid == t) mrd_q[i].due = cycle + mem_lat;
endfunction

// stop with the entries still owing work if the models are not idle within the bound
task automatic wait_idle(int bound, string what);
  int n;
  for (n = 0; (n < bound) && !idle(); n++) @(negedge clk);
  if (idle()) begin
    $display("%0d %s done after %0d cycles", cycle, what, n);
    return;
  end
  tb_error($sformatf("%s not done within %0d cycles", what, bound));
  final_checks();
  $display("FAIL %s: %0d errors", test_name, errors);
  $error("test failed");
  $finish;
endtask

// eviction pool as the tracker reports it: an entry is handed out only after its last retirement
bit ev_busy[TRK_N];
int ev_busy_count = 0;
longint n_ev_retired = 0;
longint n_ev_early = 0;

always @(posedge clk) begin
  int t;
  if (rst_n && bie_ev_valid && trk_ev_ready) begin
    t = int'(trk_ev_tid);
    if (ev_busy[t]) tb_error($sformatf("eviction handed entry %0d, which has not retired", t));
    else ev_busy_count++;
    ev_busy[t] = 1'b1;
    if (ev_busy_count > TRK_EV_N) tb_error($sformatf("%0d evictions in a pool of %0d", ev_busy_count, TRK_EV_N));
  end
  if (rst_n && trk_ev_retire_valid) begin
    t = int'(trk_ev_retire_tid);
    if (!ev_busy[t]) tb_error($sformatf("entry %0d retired as an eviction twice", t));
    else ev_busy_count--;
    ev_busy[t] = 1'b0;
    n_ev_retired++;
    if (!ent[t].looked_up) n_ev_early++;
  end
end

// entry that must stay silent from a cycle on, until it is allocated again
int silent_tid = -1;

always @(posedge clk) begin
  if (rst_n && (silent_tid >= 0)) begin
    if (trk_alloc_valid && (int'(trk_alloc_tid) == silent_tid)) silent_tid = -1;
    else if ((trk_rsp_valid && (int'(trk_rsp_hdr[RSP_HTAG_LSB+:HTAG_W]) == silent_tid)) ||
             (trk_pull_valid && (int'(trk_pull_hdr[RSP_HTAG_LSB+:HTAG_W]) == silent_tid)) ||
             (trk_pf_valid && (int'(trk_pf_tid) == silent_tid)) ||
             (trk_pf_upd_valid && (int'(trk_pf_upd_tid) == silent_tid)) ||
             (trk_prb_valid && (int'(trk_prb_tid) == silent_tid)) ||
             (trk_mrd_valid && (int'(trk_mrd_tid) == silent_tid)) ||
             (trk_mwr_valid && (int'(trk_mwr_tid) == silent_tid)) ||
             (trk_rsv_valid && (int'(trk_rsv_tid) == silent_tid)))
      tb_error($sformatf("entry %0d did more work after its late read data", silent_tid));
  end
end

// write-backs that release evictions early, with the eviction pool full
task automatic test_evict_pool_hang();
  lline_t victim[TRK_EV_N];
  lline_t reader[TRK_EV_N];
  int writeback[TRK_EV_N];
  int read[TRK_EV_N];
  int eviction[TRK_EV_N];
  longint since;
  longint ev0;
  rcfg_mode <= MODE_DIRECTED;
  @(posedge clk);

  // one full set per victim, which socket 1 holds M in way 0, with fillers held by three sockets
  for (int i = 0; i < TRK_EV_N; i++) begin
    victim[i] = line_of(5000 + 20 * i);
    reader[i] = line_of(5000 + 20 * i + PF_WAYS);
    place(victim[i], i, 0, PFS_EM, 1, '0);
    for (int w = 1; w < PF_WAYS; w++) place(line_of(5000 + 20 * i + w), i, w, PFS_S, 0, 8'h70);
    full_set[reader[i]] = i;
  end

  // each victim held by its write-back, with a shared read chained behind
  hold_egress = 1'b1;
  ev0 = n_ev;
  for (int i = 0; i < TRK_EV_N; i++) begin
    since = alloc_seq;
    issue(1, REQ_WRITEBACK, victim[i]);
    wait_entry(writeback[i], victim[i], 1'b0, REQ_WRITEBACK, since, "write-back");
    if (writeback[i] < 0) return;
    while (!ent[writeback[i]].looked_up) @(negedge clk);
    since = alloc_seq;
    issue(3, REQ_RD_SHARED, victim[i]);
    wait_entry(read[i], victim[i], 1'b0, REQ_RD_SHARED, since, "shared read");
    if (read[i] < 0) return;
  end

  // the misses are sent from four ports at once, so that every victim is chosen before the last
  // eviction entry is taken and trk_ev_ok falls
  since = alloc_seq;
  for (int i = 0; i < TRK_EV_N; i++) issue(4 + i % 4, REQ_RD_SHARED, reader[i]);
  for (int i = 0; i < TRK_EV_N; i++) begin
    wait_entry(eviction[i], victim[i], 1'b1, '0, since, "eviction");
    if (eviction[i] < 0) return;
    if ((chain[victim[i]].size() != 3) || (chain[victim[i]][0] != writeback[i]) || (chain[victim[i]][1] != read[i]) ||
        (chain[victim[i]][2] != eviction[i]))
      tb_error($sformatf("line %h is not chained write-back, read, eviction", victim[i]));
  end
  repeat (8) @(posedge clk);
  if (n_ev - ev0 != TRK_EV_N) tb_error($sformatf("%0d evictions allocated, expected %0d", n_ev - ev0, TRK_EV_N));
  if (trk_ev_ok) tb_error("trk_ev_ok high with every eviction entry taken");

  // the write-backs go, write each victim invalid and release its eviction
  hold_egress = 1'b0;
  wait_idle(2000, "write-backs, reads and evictions");
  if (n_ev_early != TRK_EV_N)
    tb_error($sformatf("%0d evictions released early, expected %0d", n_ev_early, TRK_EV_N));
  if (n_ev - ev0 != 2 * TRK_EV_N)
    tb_error($sformatf("%0d evictions, expected %0d (one more for each read of a victim)", n_ev - ev0, 2 * TRK_EV_N));
  if (n_ev_retired != n_ev) tb_error($sformatf("%0d of %0d evictions retired", n_ev_retired, n_ev));
  if (!trk_ev_ok) tb_error("trk_ev_ok low with every eviction retired");
  for (int i = 0; i < TRK_EV_N; i++) begin
    if (!ent[read[i]].responded || (ent[read[i]].grant != CST_E))
      tb_error($sformatf("shared read %0d of line %h not granted E", read[i], victim[i]));
  end
endtask

// exclusive read of a line whose last entry has handed it on and waits only for its read
task automatic late_read_then_exclusive(int a, lline_t l, string what);
  int c;
  int n;
  longint since;
  since = alloc_seq;
  issue(5, REQ_RD_EXCL, l);
  wait_entry(c, l, 1'b0, REQ_RD_EXCL, since, "exclusive read");
  if (c < 0) return;
  for (n = 0; (n < 400) && !(ent[c].acked && ent[c].upd_done); n++) @(negedge clk);
  if (!(ent[c].acked && ent[c].upd_done))
    tb_error($sformatf("%s: exclusive read %0d (looked up %0d, answered %0d) not done %0d cycles after allocation while the read of %0d was out",
                       what, c, ent[c].looked_up, ent[c].responded, n, a));
  else $display("%0d %s: exclusive read %0d done %0d cycles after allocation", cycle, what, c, n);

  // late data lands and the entry retires without further work
  let_read_go(a);
  while (!ent[a].mrd_done) @(negedge clk);
  silent_tid = a;
  wait_idle(1000, {what, ": late read and the rest of the line"});
endtask

// shared read answered from the owner's dirty data, with its speculative read held
task automatic dirty_read_held(output int a, input lline_t l);
  longint since;
  since = alloc_seq;
  issue(3, REQ_RD_SHARED, l);
  wait_entry(a, l, 1'b0, REQ_RD_SHARED, since, "shared read");
  if (a < 0) return;
  while (!ent[a].mrd) @(negedge clk);
  hold_read(a);
endtask

// an entry that has handed its line on must drop out of the line match
task automatic test_handoff_match();
  lline_t l;
  int a;
  int b;
  int n;
  longint since;
  rcfg_mode <= MODE_DIRECTED;
  @(posedge clk);

  // socket 1 owns the line dirty in O and socket 2 shares it
  for (int gap = 0; gap < 9; gap++) begin
    l = line_of(5200 + gap);
    preload(l, PFS_O, 1, 8'h04);
    prb_lat = 12;
    dirty_read_held(a, l);
    if (a < 0) return;
    since = alloc_seq;
    issue(2, REQ_EVICT_CLEAN, l);
    wait_entry(b, l, 1'b0, REQ_EVICT_CLEAN, since, "clean eviction");
    if (b < 0) return;
    if ((chain[l].size() != 2) || (chain[l][0] != a)) tb_error($sformatf("clean eviction %0d not chained behind %0d", b, a));
    prb_lat = 4;

    // the clean eviction completes while the read is still out, and the exclusive read is
    // decoded around its retirement
    for (n = 0; (n < 400) && !ent[b].responded; n++) @(negedge clk);
    repeat (gap) @(negedge clk);
    late_read_then_exclusive(a, l, $sformatf("hand-off, %0d cycles after the clean eviction's answer", gap));
    if (!ent[a].dirty || !ent[a].acked || !ent[a].upd_done)
      tb_error($sformatf("shared read %0d not done with the owner's data", a));
    if (!(ent[b].responded && ent[b].upd_done)) tb_error($sformatf("clean eviction %0d not done", b));
  end

  // the same without a successor: the read is the only work left when the next request arrives
  for (int gap = 0; gap < 9; gap++) begin
    l = line_of(5220 + gap);
    preload(l, PFS_EM, 1, '0, 1'b1);
    dirty_read_held(a, l);
    if (a < 0) return;
    for (n = 0; (n < 400) && !ent[a].acked; n++) @(negedge clk);
    repeat (gap) @(negedge clk);
    late_read_then_exclusive(a, l, $sformatf("no successor, %0d cycles after the ack", gap));
    if (!ent[a].dirty) tb_error($sformatf("shared read %0d not answered from the owner's data", a));
  end
endtask

// A read T of line N picks V as its victim while posted writes P1 to N and P2 to V of one source
// and stream wait in order: P2 for P1, P1 behind T, T for its eviction, and the eviction is chained
// behind P2. The eviction is held back until P2 is allocated. With +EV_LATE=1 it is handed over only after P2 has written V invalid, so it
// is released at its allocation rather than by the update. With +BCAST=1 the home switches to
// broadcast mode after T's lookup, so P2 writes no filter entry and the mode releases the eviction.
task automatic test_posted_evict();
  lline_t victim;
  lline_t line_n;
  int read_t;
  int write_1;
  int write_2;
  int eviction;
  int ev_late;
  int bcast;
  longint since;
  longint ev0;
  longint early0;
  longint write_1_done;
  longint write_2_pull;
  if (!$value$plusargs("EV_LATE=%d", ev_late)) ev_late = 0;
  if (!$value$plusargs("BCAST=%d", bcast)) bcast = 0;
  rcfg_mode <= MODE_DIRECTED;
  @(posedge clk);

  // V is the only line of its set with one holder, so it is the victim of a miss on N
  victim = line_of(7000);
  line_n = line_of(7000 + PF_WAYS);
  place(victim, 0, 0, PFS_EM, 1, '0);
  for (int w = 1; w < PF_WAYS; w++) place(line_of(7000 + w), 0, w, PFS_S, 0, 8'h70);
  full_set[line_n] = 0;

  hold_bie = 1'b1;
  ev0 = n_ev;
  early0 = n_ev_early;
  since = alloc_seq;
  issue(3, REQ_RD_SHARED, line_n);
  wait_entry(read_t, line_n, 1'b0, REQ_RD_SHARED, since, "read T");
  if (read_t < 0) return;
  since = alloc_seq;
  issue(2, REQ_NC_WRITE, line_n, DEC_OK, 1'b1);
  wait_entry(write_1, line_n, 1'b0, REQ_NC_WRITE, since, "posted write P1");
  if (write_1 < 0) return;
  if (bcast != 0) begin
    for (int n = 0; (n < 200) && (bie_q.size() == 0); n++) @(negedge clk);
    if (bie_q.size() == 0) tb_error("T's lookup chose no victim");
    rcfg_mode <= MODE_BROADCAST;
    // entries that have not looked up yet issue in broadcast mode
    for (int t = 0; t < TRK_N; t++) if (ent[t].live && !ent[t].looked_up) ent[t].mode = MODE_BROADCAST;
    @(posedge clk);
  end
  since = alloc_seq;
  issue(2, REQ_NC_WRITE, victim, DEC_OK, 1'b1);
  wait_entry(write_2, victim, 1'b0, REQ_NC_WRITE, since, "posted write P2");
  if (write_2 < 0) return;

  // the eviction chains behind P2, before or after P2 has written V invalid
  if (ev_late != 0) begin
    for (int n = 0; (n < 500) && !ent[write_2].upd_done; n++) @(negedge clk);
    if (!ent[write_2].upd_done) tb_error("P2 did not write its filter entry before its order wait");
    if (ent[write_2].pulled) tb_error("P2 pulled its data before P1 was performed");
  end
  hold_bie = 1'b0;
  wait_entry(eviction, victim, 1'b1, '0, since, "eviction of V");
  if (eviction < 0) return;
  if ((ev_late == 0) && ent[write_2].upd_done) tb_error("the eviction was chained after P2's update");
  if (n_ev - ev0 != 1) tb_error($sformatf("%0d evictions, expected the one of V", n_ev - ev0));

  // nothing waits for ever, and P2 pulls only once P1 is in the write buffer
  write_1_done = -1;
  write_2_pull = -1;
  for (int n = 0; (n < 3000) && !idle(); n++) begin
    @(negedge clk);
    if (mem_wr_done_valid && (int'(mem_wr_done_tid) == write_1) && (write_1_done < 0)) write_1_done = cycle;
    if (trk_pull_valid && (int'(trk_pull_hdr[RSP_HTAG_LSB+:HTAG_W]) == write_2) && (write_2_pull < 0))
      write_2_pull = cycle;
  end
  if (!idle()) tb_error("read T, P1, P2 and the eviction did not finish within 3000 cycles");
  if ((write_1_done < 0) || (write_2_pull < 0)) tb_error("P1 was not performed or P2 not pulled");
  else if (write_2_pull <= write_1_done)
    tb_error($sformatf("P2 pulled in cycle %0d, before P1 was performed in cycle %0d", write_2_pull, write_1_done));
  if (n_ev_early - early0 != 1) tb_error("the eviction of V was not released early");
  if (!ent[read_t].responded) tb_error("read T not answered");
  $display("%0d P1 performed in cycle %0d, P2 pulled in cycle %0d", cycle, write_1_done, write_2_pull);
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
    "evict_pool_hang": test_evict_pool_hang();
    "handoff_match": test_handoff_match();
    "posted_evict": test_posted_evict();
    default: tb_error($sformatf("unknown test %s", test_name));
  endcase
endtask
