// unit models around the tracker, and the checks made at each of its outputs

bit trace = 1'b0;
trk_t ent[TRK_N];
trk_t blank_ent;
int chain[lline_t][$];
entry_t dir[lline_t];
cst_t cst[lline_t][NUM_SOCKETS];
bit wb_data[lline_t][NUM_SOCKETS];
bit line_ev_pending[lline_t];
// lines of the sets that a test keeps full, with their set number
int full_set[lline_t];

typedef struct {
  logic [REQ_W-1:0] flit;
  lline_t lline;
  logic [1:0] dec;
} req_t;

typedef struct {
  longint due;
  int tid;
  int kind;
  int value;
} event_t;

// readiness and latency knobs, in percent and cycles
int pf_ready_pct = 100;
int prb_ready_pct = 100;
int mrd_ready_pct = 100;
int mwr_ready_pct = 100;
int egr_ready_pct = 100;
int pf_lat = 3;
int prb_lat = 4;
int mem_lat = 6;
int sock_lat = 2;
int evict_pct = 0;
int noprobe_pct = 0;
int replay_pct = 0;
bit hold_egress = 1'b0;
bit hold_bie = 1'b0;

req_t req_q[NUM_PORTS][$];
bit pipe_valid[1:3];
req_t pipe_req[1:3];
int pipe_port[1:3];
bit pipe_last_valid = 1'b0;
req_t pipe_last;
int pipe_last_port;

event_t pf_rsp_q[$];
event_t pf_done_q[$];
event_t prb_q[$];
event_t mrd_q[$];
event_t wr_q[$];
event_t aio_q[$];
// write-buffer lines awaiting their write response, as the tid field of an event
event_t resp_q[$];
bit aio_now;
bit wb_line_busy[64];
event_t lane_q[NUM_PORTS][$];
int release_q[$];
int ack_next[$];

typedef struct {
  lline_t lline;
  int way;
  int waiter;
  bit noprobe;
} victim_t;
victim_t bie_q[$];

longint n_alloc = 0;
longint n_rsp = 0;
longint n_prb = 0;
longint n_mrd = 0;
longint n_mwr = 0;
longint n_upd = 0;
longint n_ev = 0;
longint n_err = 0;
longint n_early_rsp = 0;
longint n_waiter_successors = 0;
longint n_ev_noprobe = 0;
longint n_noprobe_invalidated = 0;
longint n_ev_wide = 0;
longint alloc_seq = 0;
longint line_lookup_seq[lline_t];
longint first_alloc = -1;
longint last_alloc = -1;
int next_way = 0;

function automatic logic [LINE_ADDR_W-1:0] sline_of(lline_t l);
  return {{(LINE_ADDR_W - LOCAL_LINE_W) {1'b0}}, l};
endfunction

function automatic int socket_of_port(int p);
  return int'(reg_port_socket[p*SOCKET_W+:SOCKET_W]);
endfunction

function automatic bit is_cache_read(logic [3:0] opc);
  return (opc == REQ_RD_SHARED) || (opc == REQ_RD_EXCL) || (opc == REQ_UPGRADE);
endfunction

function automatic bit needs_ack(logic [3:0] opc);
  return is_cache_read(opc) || (opc == REQ_NC_READ) || (opc == REQ_ATOMIC);
endfunction

function automatic bit is_merge(int t);
  return (ent[t].opc == REQ_ATOMIC) || ((ent[t].opc == REQ_NC_WRITE) && !ent[t].full);
endfunction

function automatic bit chained_kind(int t);
  return ent[t].is_ev || (!ent[t].error_case && (ent[t].opc != REQ_FLUSH) && (ent[t].opc != REQ_FENCE));
endfunction

function automatic logic [REQ_W-1:0] make_flit(logic [3:0] opc, int rtag, lline_t l, bit posted = 1'b0,
                                              bit full = 1'b1, int stream = 0, bit relaxed = 1'b0);
  logic [REQ_W-1:0] f;
  f = '0;
  f[REQ_OPC_LSB+:REQ_OPC_W] = opc;
  f[REQ_RTAG_LSB+:RTAG_W] = rtag[RTAG_W-1:0];
  f[REQ_ADDR_LSB+:SYS_ADDR_W] = {sline_of(l), 6'd8};
  f[REQ_POSTED_BIT] = posted;
  f[REQ_STREAM_LSB+:STREAM_W] = stream[STREAM_W-1:0];
  f[REQ_RELAXED_BIT] = relaxed;
  f[REQ_FULL_BIT] = full;
  f[REQ_ASIZE_BIT] = 1'b1;
  return f;
endfunction

// cache state after a probe, and whether the answer carries data
function automatic cst_t after_probe(logic [2:0] opc, cst_t s);
  case (opc)
    PRB_INV: return CST_I;
    PRB_DOWNGRADE: return (s == CST_M) ? CST_O : ((s == CST_E) ? CST_S : s);
    default: return s;
  endcase
endfunction

// listed role of each socket in an entry
function automatic void roles_of(entry_t e, output cst_t role[NUM_SOCKETS]);
  for (int s = 0; s < NUM_SOCKETS; s++) role[s] = CST_I;
  if (e.state == PFS_EM) role[e.owner] = CST_E;
  if ((e.state == PFS_O) || (e.state == PFS_S)) begin
    for (int s = 0; s < NUM_SOCKETS; s++) if (e.sharers[s]) role[s] = CST_S;
  end
  if (e.state == PFS_O) role[e.owner] = CST_O;
endfunction

function automatic bit listed(entry_t e, int s);
  cst_t role[NUM_SOCKETS];
  roles_of(e, role);
  return role[s] != CST_I;
endfunction

// sockets holding the line after the transaction, by the entry rule
function automatic void holders_after(int t, output cst_t post[NUM_SOCKETS]);
  roles_of(ent[t].prior, post);
  if (ent[t].mode == MODE_BROADCAST) begin
    for (int s = 0; s < NUM_SOCKETS; s++) post[s] = CST_I;
  end
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    if (ent[t].probed && ent[t].targets[s]) begin
      post[s] = ent[t].dirty && (ent[t].answered[s] == CST_I) ? CST_I :
                after_probe(ent[t].prb_opc, ent[t].answered[s]);
    end
  end
  if ((ent[t].opc == REQ_WRITEBACK) || (ent[t].opc == REQ_EVICT_CLEAN)) post[ent[t].socket] = CST_I;
endfunction

function automatic bit others_hold(int t);
  cst_t post[NUM_SOCKETS];
  holders_after(t, post);
  for (int s = 0; s < NUM_SOCKETS; s++) if ((s != ent[t].socket) && (post[s] != CST_I)) return 1'b1;
  return 1'b0;
endfunction

function automatic entry_t expected_entry(int t);
  entry_t e;
  cst_t post[NUM_SOCKETS];
  e = '{PFS_I, '0, '0, ent[t].pf_way};
  if (ent[t].is_ev || (ent[t].opc == REQ_NC_WRITE) || (ent[t].opc == REQ_ATOMIC)) return e;
  holders_after(t, post);
  if (is_cache_read(ent[t].opc)) post[ent[t].socket] = ent[t].grant;
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    if ((post[s] == CST_E) || (post[s] == CST_M)) begin
      e.state = PFS_EM;
      e.owner = s[SOCKET_W-1:0];
      return e;
    end
  end
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    if (post[s] == CST_O) begin
      e.state = PFS_O;
      e.owner = s[SOCKET_W-1:0];
    end else if (post[s] == CST_S) begin
      e.sharers[s] = 1'b1;
      if (e.state == PFS_I) e.state = PFS_S;
    end
  end
  return e;
endfunction

function automatic logic [NUM_SOCKETS-1:0] expected_targets(int t);
  logic [NUM_SOCKETS-1:0] v;
  cst_t role[NUM_SOCKETS];
  int r;
  r = ent[t].socket;
  v = '0;
  if (!chained_kind(t) || ent[t].noprobe) return '0;
  if (ent[t].mode != MODE_DIRECTED) begin
    v = rcfg_bcast_en;
    if (!ent[t].is_ev && is_cache_read(ent[t].opc)) v[r] = 1'b0;
    if (!ent[t].is_ev && (ent[t].opc inside {REQ_WRITEBACK, REQ_EVICT_CLEAN})) v = '0;
    return v;
  end
  if (ent[t].pf_result != PFR_HIT) return '0;
  roles_of(ent[t].prior, role);
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    if (role[s] == CST_I) continue;
    if (ent[t].is_ev) v[s] = 1'b1;
    else case (ent[t].opc)
      REQ_RD_SHARED: if (((role[s] == CST_E) || (role[s] == CST_O)) && (s != r)) v[s] = 1'b1;
      REQ_RD_EXCL, REQ_UPGRADE: if (s != r) v[s] = 1'b1;
      REQ_NC_READ: if ((role[s] == CST_E) || (role[s] == CST_O)) v[s] = 1'b1;
      REQ_NC_WRITE, REQ_ATOMIC: v[s] = 1'b1;
      default: ;
    endcase
  end
  return v & rcfg_socket_en;
endfunction

function automatic logic [2:0] expected_prb_opc(int t);
  if (ent[t].is_ev) return PRB_INV;
  case (ent[t].opc)
    REQ_RD_SHARED: return PRB_DOWNGRADE;
    REQ_NC_READ: return PRB_READ;
    default: return PRB_INV;
  endcase
endfunction

// per-line serialization: line work only from the head of the chain
function automatic void check_head(int t, string what);
  lline_t l;
  if (!ent[t].live) begin
    tb_error($sformatf("%s from idle entry %0d", what, t));
    return;
  end
  if (!chained_kind(t)) begin
    tb_error($sformatf("%s for entry %0d, which has no line work", what, t));
    return;
  end
  l = ent[t].lline;
  if (!chain.exists(l) || (chain[l].size() == 0) || (chain[l][0] != t)) begin
    tb_error($sformatf("%s for entry %0d on line %h while entry %0d is ahead of it", what, t, l,
                       (chain.exists(l) && chain[l].size() > 0) ? chain[l][0] : -1));
  end
endfunction

function automatic void free_line(int t);
  lline_t l;
  if (ent[t].line_free || !chained_kind(t)) return;
  ent[t].line_free = 1'b1;
  l = ent[t].lline;
  for (int i = 0; i < chain[l].size(); i++) begin
    if (chain[l][i] == t) begin
      chain[l].delete(i);
      break;
    end
  end
endfunction

function automatic string obligations(int t);
  string s;
  s = "";
  if (!ent[t].responded && !(ent[t].opc == REQ_NC_WRITE && ent[t].posted) && !ent[t].is_ev) s = {s, " response"};
  if (ent[t].ack_due && !ent[t].acked) s = {s, " completion ack"};
  if (ent[t].upd_sent && !ent[t].upd_done) s = {s, " probe-filter update"};
  if (ent[t].mrd && !ent[t].mrd_done) s = {s, " memory read"};
  if (ent[t].probed && !ent[t].probe_done) s = {s, " probes"};
  if (ent[t].is_ev && !ent[t].line_free) s = {s, " eviction retirement"};
  if (!ent[t].error_case && !ent[t].is_ev && (ent[t].opc == REQ_NC_WRITE) && !ent[t].mwr) s = {s, " memory write"};
  if (ent[t].is_ev && ent[t].looked_up && (ent[t].pf_result == PFR_HIT) && !ent[t].upd_sent)
    s = {s, " victim way never written invalid"};
  if (!ent[t].error_case && !ent[t].is_ev && (ent[t].mode != MODE_BROADCAST) && is_cache_read(ent[t].opc) &&
      !ent[t].upd_sent)
    s = {s, " probe-filter update never sent"};
  return s;
endfunction

// entries that are certainly still occupied, by pool
function automatic void occupied(output int general, output int writeback, output int eviction);
  general = 0;
  writeback = 0;
  eviction = 0;
  for (int t = 0; t < TRK_N; t++) begin
    if (!ent[t].live || (obligations(t) == "")) continue;
    if (ent[t].is_ev) eviction++;
    else if (ent[t].opc == REQ_WRITEBACK) writeback++;
    else general++;
  end
endfunction

task automatic on_alloc(int t, req_t r, int port);
  string owed;
  int general;
  int writeback;
  int eviction;
  if (ent[t].live) begin
    owed = obligations(t);
    if (owed != "") tb_error($sformatf("entry %0d reallocated while it still owes:%s", t, owed));
  end
  occupied(general, writeback, eviction);
  if (r.flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_WRITEBACK) begin
    if (general + writeback + 1 > GEN_N + TRK_WB_N) tb_error("write-back pool and general pool overrun");
  end else if (general + 1 > GEN_N) begin
    tb_error($sformatf("general pool overrun: %0d entries occupied", general + 1));
  end
  ent[t] = blank_ent;
  ent[t].live = 1'b1;
  ent[t].port = port;
  ent[t].socket = socket_of_port(port);
  ent[t].opc = r.flit[REQ_OPC_LSB+:REQ_OPC_W];
  ent[t].rtag = r.flit[REQ_RTAG_LSB+:RTAG_W];
  ent[t].lline = r.lline;
  ent[t].dec = r.dec;
  ent[t].posted = r.flit[REQ_POSTED_BIT];
  ent[t].full = r.flit[REQ_FULL_BIT];
  ent[t].alloc_cycle = cycle;
  ent[t].seq = alloc_seq++;
  ent[t].mode = rcfg_mode;
  ent[t].pf_way = -1;
  ent[t].waiter = -1;
  ent[t].error_case = (r.dec != DEC_OK) || !rcfg_socket_en[ent[t].socket] ||
      (rcfg_grant_refuse[ent[t].socket] && (ent[t].opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE}));
  if (ent[t].error_case && (ent[t].opc inside {REQ_FLUSH, REQ_FENCE}) && rcfg_socket_en[ent[t].socket])
    ent[t].error_case = 1'b0;
  ent[t].ack_due = 1'b0;
  if (chained_kind(t)) chain[r.lline].push_back(t);
  if (trace) $display("%0d alloc %0d opc %0d port %0d line %h dec %0d", cycle, t, ent[t].opc, port, r.lline, r.dec);
  n_alloc++;
  if (first_alloc < 0) first_alloc = cycle;
  last_alloc = cycle;
endtask

task automatic on_pf_update();
  int t;
  entry_t want;
  lline_t l;
  t = int'(trk_pf_upd_tid);
  l = trk_pf_upd_lline;
  if (trace) $display("%0d pf update from %0d line %h state %0d", cycle, t, l, trk_pf_upd_state);
  if (!ent[t].live || !ent[t].looked_up) begin
    tb_error($sformatf("update from entry %0d without a lookup", t));
    return;
  end
  if (l != ent[t].lline) tb_error($sformatf("update of entry %0d on line %h, expected %h", t, l, ent[t].lline));
  if (needs_ack(ent[t].opc) && !ent[t].is_ev && !ent[t].acked && !ent[t].error_case && ent[t].responded)
    tb_error($sformatf("entry %0d updated the probe filter before its completion ack", t));
  if (ent[t].ev_wait && !ent[t].released_by_bie)
    tb_error($sformatf("entry %0d wrote its reserved way before its eviction finished", t));
  want = expected_entry(t);
  if ((int'(trk_pf_upd_way) != ent[t].pf_way) || (trk_pf_upd_state != want.state) ||
      ((want.state inside {PFS_EM, PFS_O}) && (trk_pf_upd_owner != want.owner)) ||
      ((want.state inside {PFS_O, PFS_S}) && (trk_pf_upd_sharers != want.sharers))) begin
    tb_error($sformatf("entry %0d (opc %0d, socket %0d) wrote way %0d state %0d owner %0d sharers %02h, expected way %0d state %0d owner %0d sharers %02h",
                       t, ent[t].opc, ent[t].socket, trk_pf_upd_way, trk_pf_upd_state, trk_pf_upd_owner, trk_pf_upd_sharers,
                       ent[t].pf_way, want.state, want.owner, want.sharers));
  end
  if (line_lookup_seq.exists(l) && (line_lookup_seq[l] > ent[t].seq))
    tb_error($sformatf("entry %0d updated line %h after a later entry had looked it up", t, l));
  ent[t].upd_sent = 1'b1;
  if (ent[t].noprobe) n_noprobe_invalidated++;
  if (trk_pf_upd_state == PFS_I) dir.delete(l);
  else dir[l] = '{trk_pf_upd_state, trk_pf_upd_owner, trk_pf_upd_sharers, int'(trk_pf_upd_way)};
  pf_done_q.push_back('{cycle + 2, t, 0, 0});
  n_upd++;
endtask

task automatic on_pf_op();
  int t;
  lline_t l;
  t = int'(trk_pf_tid);
  l = trk_pf_lline;
  if (trace) $display("%0d pf op %0d from %0d line %h", cycle, trk_pf_op, t, l);
  check_head(t, "probe-filter lookup");
  if (ent[t].is_ev) ent[t].mode = rcfg_mode;
  else if (ent[t].mode == MODE_BROADCAST) tb_error($sformatf("entry %0d looked up in broadcast mode", t));

  // every earlier entry of the line has had its update pass P1
  for (int u = 0; u < TRK_N; u++) begin
    if ((u == t) || !ent[u].live || !chained_kind(u) || (ent[u].lline != l) || (ent[u].seq > ent[t].seq)) continue;
    if (ent[u].upd_sent && !ent[u].upd_done) begin
      tb_error($sformatf("entry %0d looked up line %h before the update of entry %0d had passed P1%s", t, l, u,
                         ent[u].ev_wait ? " (an eviction waiter)" : ""));
    end else if (ent[u].ev_wait && ent[u].upd_done && !ent[u].successor_checked) begin
      ent[u].successor_checked = 1'b1;
      n_waiter_successors++;
    end
  end
  if (!line_lookup_seq.exists(l) || (line_lookup_seq[l] < ent[t].seq)) line_lookup_seq[l] = ent[t].seq;
  if (ent[t].is_ev || !is_cache_read(ent[t].opc)) begin
    if (trk_pf_op != PFOP_LOOKUP) tb_error($sformatf("entry %0d (opc %0d) used lookup op %0d", t, ent[t].opc, trk_pf_op));
  end else if (trk_pf_op != PFOP_LOOKUP_ALLOC) begin
    tb_error($sformatf("cache read %0d used lookup op %0d", t, trk_pf_op));
  end
  if (l != ent[t].lline) tb_error($sformatf("lookup of entry %0d on line %h, expected %h", t, l, ent[t].lline));
  pf_rsp_q.push_back('{cycle + pf_lat, t, int'(trk_pf_op), 0});
endtask

// P3 result from the filter model
task automatic pf_result(int t, int op);
  lline_t l;
  l = ent[t].lline;
  pf_rsp_valid_p3 <= 1'b1;
  pf_rsp_tid_p3 <= t[HTAG_W-1:0];
  pf_rsp_uerr_p3 <= 1'b0;
  ent[t].looked_up = 1'b1;
  if (trace) $display("%0d pf result for %0d: %s", cycle, t, dir.exists(l) ? "hit" : "miss");
  if (dir.exists(l)) begin
    ent[t].pf_result = PFR_HIT;
    ent[t].prior = dir[l];
    ent[t].pf_way = dir[l].way;
    pf_rsp_result_p3 <= PFR_HIT;
    pf_rsp_way_p3 <= dir[l].way[PF_WAY_W-1:0];
    pf_rsp_state_p3 <= dir[l].state;
    pf_rsp_owner_p3 <= dir[l].owner;
    pf_rsp_sharers_p3 <= dir[l].sharers;
    return;
  end
  ent[t].prior = '{PFS_I, '0, '0, -1};
  ent[t].pf_result = PFR_MISS;
  pf_rsp_result_p3 <= PFR_MISS;
  if (op == PFOP_LOOKUP_ALLOC) begin
    if (full_set.exists(l)) begin
      full_set_miss(t);
      return;
    end
    if ($urandom_range(99) < replay_pct) begin
      ent[t].looked_up = 1'b0;
      pf_rsp_result_p3 <= PFR_REPLAY;
      return;
    end
    ent[t].pf_way = next_way;
    next_way = (next_way + 1) % PF_WAYS;
    pf_rsp_way_p3 <= ent[t].pf_way[PF_WAY_W-1:0];
    if (($urandom_range(99) < evict_pct) && (dir.size() > 0) && trk_ev_ok && (bie_q.size() == 0)) begin
      lline_t v;
      bit found;
      found = 1'b0;
      foreach (dir[k]) begin
        if ((k != l) && !line_ev_pending.exists(k)) begin
          v = k;
          found = 1'b1;
          if ($urandom_range(3) == 0) break;
        end
      end
      if (found) begin
        ent[t].pf_result = PFR_EVICT;
        ent[t].ev_wait = 1'b1;
        ent[t].pf_way = dir[v].way;
        pf_rsp_result_p3 <= PFR_EVICT;
        pf_rsp_way_p3 <= ent[t].pf_way[PF_WAY_W-1:0];
        line_ev_pending[v] = 1'b1;
        bie_q.push_back('{v, ent[t].pf_way, t, $urandom_range(99) < noprobe_pct});
      end
    end
  end
endtask

function automatic int holder_count(entry_t e);
  cst_t role[NUM_SOCKETS];
  int n;
  roles_of(e, role);
  n = 0;
  for (int s = 0; s < NUM_SOCKETS; s++) if (role[s] != CST_I) n++;
  return n;
endfunction

// free-way and victim choice of the filter, with the pending table taken from the entries
task automatic full_set_miss(int t);
  lline_t l;
  lline_t held[PF_WAYS];
  bit valid[PF_WAYS];
  bit reserved[PF_WAYS];
  int set;
  int way;
  int fewest;
  l = ent[t].lline;
  set = full_set[l];
  for (int w = 0; w < PF_WAYS; w++) begin
    valid[w] = 1'b0;
    reserved[w] = 1'b0;
  end
  foreach (dir[k]) begin
    if (full_set.exists(k) && (full_set[k] == set)) begin
      valid[dir[k].way] = 1'b1;
      held[dir[k].way] = k;
    end
  end
  for (int u = 0; u < TRK_N; u++) begin
    if ((u == t) || !ent[u].live || ent[u].is_ev || !ent[u].looked_up || !is_cache_read(ent[u].opc)) continue;
    if (!(ent[u].pf_result inside {PFR_MISS, PFR_EVICT}) || ent[u].upd_done || (ent[u].pf_way < 0)) continue;
    if (full_set.exists(ent[u].lline) && (full_set[ent[u].lline] == set)) reserved[ent[u].pf_way] = 1'b1;
  end

  // lowest free way
  for (int w = 0; w < PF_WAYS; w++) begin
    if (!valid[w] && !reserved[w]) begin
      ent[t].pf_way = w;
      pf_rsp_way_p3 <= w[PF_WAY_W-1:0];
      if (trace) $display("%0d full set %0d: free way %0d for %0d", cycle, set, w, t);
      return;
    end
  end

  // victim with the fewest holders, lowest way on a tie
  way = -1;
  fewest = NUM_SOCKETS + 1;
  for (int w = 0; w < PF_WAYS; w++) begin
    if (!valid[w] || reserved[w] || line_ev_pending.exists(held[w])) continue;
    if (holder_count(dir[held[w]]) < fewest) begin
      fewest = holder_count(dir[held[w]]);
      way = w;
    end
  end
  if ((way < 0) || !trk_ev_ok || (bie_q.size() > 0)) begin
    ent[t].looked_up = 1'b0;
    pf_rsp_result_p3 <= PFR_REPLAY;
    if (trace) $display("%0d full set %0d: replay for %0d", cycle, set, t);
    return;
  end
  ent[t].pf_result = PFR_EVICT;
  ent[t].ev_wait = 1'b1;
  ent[t].pf_way = way;
  pf_rsp_result_p3 <= PFR_EVICT;
  pf_rsp_way_p3 <= way[PF_WAY_W-1:0];
  line_ev_pending[held[way]] = 1'b1;
  bie_q.push_back('{held[way], way, t, 1'b0});
  if (trace) $display("%0d full set %0d: victim %h in way %0d for %0d", cycle, set, held[way], way, t);
endtask

task automatic on_probe();
  int t;
  lline_t l;
  logic [NUM_SOCKETS-1:0] want;
  logic [NUM_SOCKETS-1:0] holders;
  bit owner_valid;
  int owner;
  t = int'(trk_prb_tid);
  if (trace) $display("%0d probe %0d from %0d targets %02h", cycle, trk_prb_opc, t, trk_prb_targets);
  check_head(t, "probe");
  if (((ent[t].mode != MODE_BROADCAST) || ent[t].is_ev) && !ent[t].looked_up)
    tb_error($sformatf("entry %0d probed before its lookup", t));
  if (ent[t].noprobe) tb_error($sformatf("eviction %0d probed a victim whose reverse decode failed", t));
  if (ent[t].is_ev && (ent[t].mode != MODE_DIRECTED)) n_ev_wide++;
  if (ent[t].probed) tb_error($sformatf("entry %0d probed twice", t));
  l = ent[t].lline;
  want = expected_targets(t);
  if ((trk_prb_targets != want) || (trk_prb_opc != expected_prb_opc(t)) || (trk_prb_sline != sline_of(l))) begin
    tb_error($sformatf("entry %0d (opc %0d, socket %0d, mode %0d) probe opc %0d targets %02h line %h, expected opc %0d targets %02h line %h",
                       t, ent[t].opc, ent[t].socket, ent[t].mode, trk_prb_opc, trk_prb_targets, trk_prb_sline,
                       expected_prb_opc(t), want, sline_of(l)));
  end
  ent[t].probed = 1'b1;
  ent[t].targets = trk_prb_targets;
  ent[t].prb_opc = trk_prb_opc;
  ent[t].dirty = 1'b0;
  holders = '0;
  owner_valid = 1'b0;
  owner = 0;
  for (int s = 0; s < NUM_SOCKETS; s++) begin
    if (!trk_prb_targets[s]) continue;
    ent[t].answered[s] = cst[l][s];
    if ((cst[l][s] == CST_I) && wb_data[l][s]) begin
      ent[t].dirty = 1'b1;
      wb_data[l][s] = 1'b0;
      continue;
    end
    if ((cst[l][s] == CST_M) || (cst[l][s] == CST_O)) ent[t].dirty = 1'b1;
    cst[l][s] = after_probe(trk_prb_opc, cst[l][s]);
    if (cst[l][s] != CST_I) holders[s] = 1'b1;
    if (cst[l][s] inside {CST_M, CST_O, CST_E}) begin
      owner_valid = 1'b1;
      owner = s;
    end
  end
  prb_q.push_back('{cycle + prb_lat, t, {owner_valid, owner[SOCKET_W-1:0]}, {ent[t].dirty, holders}});
  n_prb++;
endtask

task automatic on_mrd();
  int t;
  t = int'(trk_mrd_tid);
  if (trace) $display("%0d memory read from %0d", cycle, t);
  check_head(t, "memory read");
  if (ent[t].mrd) tb_error($sformatf("entry %0d read memory twice", t));
  if (trk_mrd_lline != ent[t].lline) tb_error($sformatf("entry %0d read line %h", t, trk_mrd_lline));
  if (!ent[t].is_ev && ((ent[t].opc inside {REQ_WRITEBACK, REQ_EVICT_CLEAN, REQ_FLUSH, REQ_FENCE}) ||
                        ((ent[t].opc == REQ_NC_WRITE) && ent[t].full)))
    tb_error($sformatf("entry %0d (opc %0d) read memory", t, ent[t].opc));
  if ((ent[t].opc == REQ_UPGRADE) && (ent[t].mode == MODE_DIRECTED) && ent[t].looked_up &&
      listed(ent[t].prior, ent[t].socket))
    tb_error($sformatf("upgrade %0d read memory although its requester is listed", t));
  ent[t].mrd = 1'b1;
  mrd_q.push_back('{cycle + mem_lat, t, 0, 0});
  n_mrd++;
endtask

task automatic on_mwr();
  int t;
  t = int'(trk_mwr_tid);
  check_head(t, "memory write");
  if (trk_mwr_lline != ent[t].lline) tb_error($sformatf("entry %0d wrote line %h", t, trk_mwr_lline));
  if ((ent[t].opc == REQ_WRITEBACK) && !ent[t].is_ev && ent[t].cancelled && !ent[t].dirty)
    tb_error($sformatf("cancelled write-back %0d written to memory", t));
  ent[t].mwr = 1'b1;
  wr_q.push_back('{cycle + mem_lat, t, 0, 0});
  n_mwr++;
endtask

task automatic on_rsp(input logic [PORT_W-1:0] rsp_port, input logic [RSP_HDR_W-1:0] hdr, input bit pull_lane);
  int t;
  int p;
  logic [3:0] opc;
  cst_t state;
  logic [1:0] status;
  logic [3:0] want_opc;
  cst_t want_state;
  logic [1:0] want_status;
  bit want_data;
  p = int'(rsp_port);
  t = int'(hdr[RSP_HTAG_LSB+:HTAG_W]);
  opc = hdr[RSP_OPC_LSB+:RSP_OPC_W];
  state = hdr[RSP_STATE_LSB+:RSP_STATE_W];
  status = hdr[RSP_STATUS_LSB+:RSP_STATUS_W];
  if (trace) $display("%0d response %0d to port %0d for %0d state %0d status %0d", cycle, opc, p, t, state, status);
  n_rsp++;
  if (!egr_rsp_ready[p]) tb_error($sformatf("response to port %0d while its queue is full", p));
  if (pull_lane != (opc == RSP_PULL)) tb_error($sformatf("response %0d for %0d on the %s lane", opc, t, pull_lane ? "pull" : "completion"));
  if (pull_lane && trk_rsp_valid && (trk_rsp_port == rsp_port) && !egr_rsp_ready_both[p])
    tb_error($sformatf("two responses to port %0d, which had room for one", p));
  if (!ent[t].live || ent[t].is_ev) begin
    tb_error($sformatf("response with htag %0d, which no request holds", t));
    return;
  end
  if ((p != ent[t].port) || (hdr[RSP_RTAG_LSB+:RTAG_W] != ent[t].rtag)) begin
    tb_error($sformatf("entry %0d answered on port %0d rtag %0d, expected port %0d rtag %0d", t, p,
                       hdr[RSP_RTAG_LSB+:RTAG_W], ent[t].port, ent[t].rtag));
  end

  // data pull
  if (opc == RSP_PULL) begin
    check_head(t, "data pull");
    if (!(ent[t].opc inside {REQ_WRITEBACK, REQ_NC_WRITE, REQ_ATOMIC}) || ent[t].error_case || ent[t].pulled)
      tb_error($sformatf("entry %0d (opc %0d) pulled data", t, ent[t].opc));
    if (is_merge(t) && (!ent[t].rsv || !(ent[t].mrd_done || ent[t].dirty) || !trk_merge_vec[t]))
      tb_error($sformatf("merge %0d pulled before its old line and write-buffer line were ready", t));
    if ((ent[t].opc != REQ_WRITEBACK) && !ent[t].probe_done && (expected_targets(t) != '0))
      tb_error($sformatf("write %0d pulled before its probes completed", t));
    ent[t].pulled = 1'b1;
    if (is_merge(t)) aio_q.push_back('{cycle + sock_lat + 3, t, 0, 0});
    else begin
      ent[t].cancelled = (ent[t].opc == REQ_WRITEBACK) && !wb_data[ent[t].lline][ent[t].socket];
      if (ent[t].opc == REQ_WRITEBACK) wb_data[ent[t].lline][ent[t].socket] = 1'b0;
      lane_q[p].push_back('{cycle + sock_lat, t, RSP_WR_DATA, ent[t].cancelled});
    end
    return;
  end

  // final response
  if (ent[t].responded) tb_error($sformatf("entry %0d answered twice", t));
  ent[t].responded = 1'b1;
  want_status = STS_OK;
  want_state = CST_I;
  want_data = 1'b0;
  if (ent[t].error_case) begin
    want_status = STS_ERROR;
    case (ent[t].opc)
      REQ_WRITEBACK, REQ_EVICT_CLEAN, REQ_NC_WRITE, REQ_FLUSH, REQ_FENCE: want_opc = RSP_DONE;
      default: want_opc = RSP_DATA;
    endcase
    if ((ent[t].opc == REQ_NC_WRITE) && ent[t].posted) tb_error($sformatf("posted write %0d with an error answered", t));
    if (ent[t].looked_up || ent[t].probed || ent[t].mrd || ent[t].pulled)
      tb_error($sformatf("error request %0d did line work", t));
  end else begin
    case (ent[t].opc)
      REQ_RD_SHARED: begin
        want_opc = RSP_DATA;
        want_state = others_hold(t) ? CST_S : CST_E;
      end
      REQ_RD_EXCL: begin
        want_opc = RSP_DATA;
        want_state = CST_M;
      end
      REQ_UPGRADE: begin
        want_state = CST_M;
        want_opc = ((ent[t].mode == MODE_DIRECTED) && listed(ent[t].prior, ent[t].socket)) ? RSP_UPG_GRANT : RSP_DATA;
      end
      REQ_NC_READ, REQ_ATOMIC: want_opc = RSP_DATA;
      default: want_opc = RSP_DONE;
    endcase
    if (chained_kind(t)) check_head(t, "response");
    if (ent[t].ev_wait && !ent[t].released_by_bie) n_early_rsp++;
    if ((expected_targets(t) != '0) && !ent[t].probe_done)
      tb_error($sformatf("entry %0d (opc %0d, mode %0d) answered before its probes (issued %0d, expected targets %02h)", t,
                         ent[t].opc, ent[t].mode, ent[t].probed, expected_targets(t)));
    if ((want_opc == RSP_DATA) && !ent[t].mrd_done && !ent[t].dirty && (ent[t].opc != REQ_ATOMIC))
      tb_error($sformatf("entry %0d sent data with no memory read or probe data", t));
    if ((ent[t].opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_NC_READ, REQ_ATOMIC}) && !ent[t].mrd && !ent[t].dirty)
      tb_error($sformatf("entry %0d (opc %0d) answered without a memory read", t, ent[t].opc));
    if ((ent[t].opc == REQ_WRITEBACK) && !ent[t].cancelled && !ent[t].mwr)
      tb_error($sformatf("write-back %0d answered before its memory write", t));
    if ((ent[t].opc == REQ_NC_WRITE) && ent[t].posted) tb_error($sformatf("posted write %0d answered", t));
    if (is_merge(t) && !ent[t].pulled) tb_error($sformatf("merge %0d answered before its pull", t));
  end
  want_data = (want_opc == RSP_DATA);
  if ((opc != want_opc) || (status != want_status) || ((want_opc == RSP_DATA) && (state != want_state)) ||
      ((want_opc == RSP_UPG_GRANT) && (state != CST_M)) || (hdr[RSP_DATA_BIT] != want_data)) begin
    tb_error($sformatf("entry %0d (opc %0d, socket %0d, mode %0d) answered opc %0d state %0d status %0d data %0d, expected opc %0d state %0d status %0d",
                       t, ent[t].opc, ent[t].socket, ent[t].mode, opc, state, status, hdr[RSP_DATA_BIT],
                       want_opc, want_state, want_status));
  end
  ent[t].grant = state;
  if (opc inside {RSP_DATA, RSP_UPG_GRANT}) begin
    ent[t].ack_due = 1'b1;
    if (is_cache_read(ent[t].opc)) cst[ent[t].lline][ent[t].socket] = (opc == RSP_UPG_GRANT) ? CST_M : state;
    lane_q[p].push_back('{cycle + sock_lat, t, RSP_COMP_ACK, 0});
  end else begin
    free_line(t);
  end
endtask

task automatic reset_models();
  for (int t = 0; t < TRK_N; t++) ent[t] = blank_ent;
  chain.delete();
  pf_rsp_q.delete();
  pf_done_q.delete();
  prb_q.delete();
  mrd_q.delete();
  wr_q.delete();
  aio_q.delete();
  resp_q.delete();
  for (int k = 0; k < 64; k++) wb_line_busy[k] = 1'b0;
  release_q.delete();
  bie_q.delete();
  line_ev_pending.delete();
  for (int p = 0; p < NUM_PORTS; p++) begin
    lane_q[p].delete();
    req_q[p].delete();
  end
  for (int k = 1; k <= 3; k++) pipe_valid[k] = 1'b0;
  pipe_last_valid = 1'b0;
endtask

function automatic int due_index(ref event_t q[$], input longint now);
  for (int i = 0; i < q.size(); i++) if (q[i].due <= now) return i;
  return -1;
endfunction

// monitor first, then the models drive the next cycle
int rr_port = 0;

always @(posedge clk) begin
  int i;
  if (rst_n) begin
    // allocation, one cycle after the decode result
    if (trk_alloc_valid) begin
      if (!pipe_last_valid) tb_error("allocation without a decoded request");
      else on_alloc(int'(trk_alloc_tid), pipe_last, pipe_last_port);
    end else if (pipe_last_valid) begin
      tb_error($sformatf("decoded request from port %0d not allocated", pipe_last_port));
    end

    if (trk_pf_upd_valid && pf_trk_upd_ready) on_pf_update();
    if (trk_pf_valid && pf_trk_ready) on_pf_op();

    if (trk_prb_valid && prb_trk_ready) on_probe();
    if (trk_mrd_valid && mem_mrd_ready) on_mrd();
    if (trk_mwr_valid && mem_mwr_ready) on_mwr();
    if (trk_rsv_valid && mem_rsv_ready) begin
      if (!is_merge(int'(trk_rsv_tid))) tb_error($sformatf("entry %0d reserved a write-buffer line", trk_rsv_tid));
      check_head(int'(trk_rsv_tid), "write-buffer reservation");
      ent[trk_rsv_tid].rsv = 1'b1;
      wr_q.push_back('{cycle + 40000000, int'(trk_rsv_tid), 1, 0});
    end
    if (trk_rsp_valid) on_rsp(trk_rsp_port, trk_rsp_hdr, 1'b0);
    if (trk_pull_valid) on_rsp(trk_pull_port, trk_pull_hdr, 1'b1);
    // completion acks presented in the cycle that ended
    foreach (ack_next[k]) begin
      ent[ack_next[k]].acked = 1'b1;
      free_line(ack_next[k]);
    end
    ack_next.delete();

    if (trk_err_valid) begin
      n_err++;
      if (trk_err_code != ERR_DECODE) tb_error($sformatf("tracker error code %0d", trk_err_code));
    end

    // eviction entries
    if (bie_ev_valid && trk_ev_ready) begin
      victim_t v;
      int t;
      v = bie_q.pop_front();
      t = int'(trk_ev_tid);
      if (ent[t].live && (obligations(t) != "")) tb_error($sformatf("eviction into busy entry %0d", t));
      ent[t] = blank_ent;
      ent[t].live = 1'b1;
      ent[t].is_ev = 1'b1;
      ent[t].lline = v.lline;
      ent[t].waiter = v.waiter;
      ent[t].noprobe = v.noprobe;
      ent[t].mode = rcfg_mode;
      ent[t].alloc_cycle = cycle;
      ent[t].seq = alloc_seq++;
      ent[t].pf_way = v.way;
      chain[v.lline].push_back(t);
      if (trace)
        $display("%0d eviction %0d of line %h for %0d%s", cycle, t, v.lline, v.waiter, v.noprobe ? ", no probes" : "");
      n_ev++;
    end
    if (trk_ev_retire_valid) begin
      int t;
      t = int'(trk_ev_retire_tid);
      if (trace) $display("%0d eviction %0d retired", cycle, t);
      if (!ent[t].live || !ent[t].is_ev) tb_error($sformatf("retirement of %0d, which is no eviction", t));
      else begin
        if (ent[t].probed && !ent[t].probe_done) tb_error($sformatf("eviction %0d retired before its probes", t));
        if (ent[t].upd_sent && !ent[t].upd_done) tb_error($sformatf("eviction %0d retired before its update", t));
        if (ent[t].dirty && !ent[t].mwr) tb_error($sformatf("eviction %0d dropped dirty data", t));
        if (ent[t].looked_up && (ent[t].pf_result == PFR_HIT) && !ent[t].upd_sent)
          tb_error($sformatf("eviction %0d retired without writing way %0d invalid", t, ent[t].pf_way));
        if (ent[t].noprobe) begin
          if (ent[t].mwr) tb_error($sformatf("eviction %0d without probes wrote memory", t));
          n_ev_noprobe++;
        end
        free_line(t);
        line_ev_pending.delete(ent[t].lline);
        if (ent[t].waiter >= 0) release_q.push_back(ent[t].waiter);
      end
    end
  end

  // filter model
  pf_rsp_valid_p3 <= 1'b0;
  pf_upd_done_valid <= 1'b0;
  i = due_index(pf_rsp_q, cycle);
  if (i >= 0) begin
    pf_result(pf_rsp_q[i].tid, pf_rsp_q[i].kind);
    pf_rsp_q.delete(i);
  end
  i = due_index(pf_done_q, cycle);
  if (i >= 0) begin
    pf_upd_done_valid <= 1'b1;
    pf_upd_done_tid <= pf_done_q[i].tid[HTAG_W-1:0];
    ent[pf_done_q[i].tid].upd_done = 1'b1;
    pf_done_q.delete(i);
  end
  pf_trk_ready <= ($urandom_range(99) < pf_ready_pct);
  pf_trk_upd_ready <= ($urandom_range(99) < pf_ready_pct);

  // probe engine model
  prb_done_valid <= 1'b0;
  i = due_index(prb_q, cycle);
  if (i >= 0) begin
    prb_done_valid <= 1'b1;
    prb_done_tid <= prb_q[i].tid[HTAG_W-1:0];
    prb_done_owner_valid <= prb_q[i].kind[SOCKET_W];
    prb_done_owner <= prb_q[i].kind[SOCKET_W-1:0];
    prb_done_dirty <= prb_q[i].value[NUM_SOCKETS];
    prb_done_holders <= prb_q[i].value[NUM_SOCKETS-1:0];
    ent[prb_q[i].tid].probe_done = 1'b1;
    prb_q.delete(i);
  end
  prb_trk_ready <= ($urandom_range(99) < prb_ready_pct);

  // memory model
  mem_mrd_done_valid <= 1'b0;
  mem_wr_done_valid <= 1'b0;
  i = due_index(mrd_q, cycle);
  if (i >= 0) begin
    mem_mrd_done_valid <= 1'b1;
    mem_mrd_done_tid <= mrd_q[i].tid[HTAG_W-1:0];
    mem_mrd_done_poison <= 1'b0;
    ent[mrd_q[i].tid].mrd_done = 1'b1;
    mrd_q.delete(i);
  end
  // a merged line is performed in the cycle the merge unit reports it, like a whole line
  mem_wr_resp_valid <= 1'b0;
  i = due_index(resp_q, cycle);
  if (i >= 0) begin
    mem_wr_resp_valid <= 1'b1;
    mem_wr_resp_line <= resp_q[i].tid[5:0];
    wb_line_busy[resp_q[i].tid] = 1'b0;
    resp_q.delete(i);
  end
  aio_now = 1'b0;
  i = due_index(aio_q, cycle);
  if (i < 0) i = due_index(wr_q, cycle);
  else i = -2;
  if (i != -1) begin
    int line;
    int t;
    line = -1;
    for (int k = 0; k < 64; k++) if (!wb_line_busy[k] && line < 0) line = k;
    if (line >= 0) begin
      t = (i == -2) ? aio_q[due_index(aio_q, cycle)].tid : wr_q[i].tid;
      wb_line_busy[line] = 1'b1;
      resp_q.push_back('{cycle + $urandom_range(40, 3), line, 0, 0});
      mem_wr_done_valid <= 1'b1;
      mem_wr_done_tid <= t[HTAG_W-1:0];
      mem_wr_done_line <= line[5:0];
      // a performed posted write has written its filter entry already and hands its line on
      if ((ent[t].opc == REQ_NC_WRITE) && ent[t].posted && !ent[t].is_ev) free_line(t);
      if (i >= 0) wr_q.delete(i);
      aio_now = (i == -2);
    end
  end
  mem_mrd_ready <= ($urandom_range(99) < mrd_ready_pct);
  mem_mwr_ready <= ($urandom_range(99) < mwr_ready_pct);
  mem_rsv_ready <= ($urandom_range(99) < mwr_ready_pct);

  // merge unit model: the merged line is written into the reserved line
  aio_done_valid <= 1'b0;
  i = due_index(aio_q, cycle);
  if (i >= 0 && aio_now) begin
    aio_done_valid <= 1'b1;
    aio_done_tid <= aio_q[i].tid[HTAG_W-1:0];
    ent[aio_q[i].tid].mwr = 1'b1;
    for (int k = 0; k < wr_q.size(); k++) begin
      if ((wr_q[k].tid == aio_q[i].tid) && (wr_q[k].kind == 1)) wr_q.delete(k);
    end
    aio_q.delete(i);
  end

  // socket answers on the response lanes, one per port and cycle
  for (int p = 0; p < NUM_PORTS; p++) begin
    logic [RSP_HDR_W-1:0] h;
    ing_rsp_valid[p] <= 1'b0;
    i = due_index(lane_q[p], cycle);
    if (i >= 0) begin
      h = '0;
      h[RSP_OPC_LSB+:RSP_OPC_W] = lane_q[p][i].kind[3:0];
      h[RSP_HTAG_LSB+:HTAG_W] = lane_q[p][i].tid[HTAG_W-1:0];
      if (lane_q[p][i].kind == RSP_WR_DATA) begin
        h[RSP_CANCEL_BIT] = lane_q[p][i].value[0];
        h[RSP_DATA_BIT] = !lane_q[p][i].value[0];
        ent[lane_q[p][i].tid].wr_data = 1'b1;
      end else begin
        ack_next.push_back(lane_q[p][i].tid);
      end
      ing_rsp_valid[p] <= 1'b1;
      ing_rsp_hdr[p*RSP_HDR_W+:RSP_HDR_W] <= h;
      lane_q[p].delete(i);
    end
  end

  // back-invalidation engine model
  bie_release_valid <= 1'b0;
  if (release_q.size() > 0) begin
    int w;
    w = release_q.pop_front();
    bie_release_valid <= 1'b1;
    bie_release_tid <= w[HTAG_W-1:0];
    ent[w].released_by_bie = 1'b1;
  end
  if ((bie_q.size() > 0) && !hold_bie) begin
    bie_ev_valid <= 1'b1;
    bie_ev_lline <= bie_q[0].lline;
    bie_ev_sline <= bie_q[0].noprobe ? '0 : sline_of(bie_q[0].lline);
    bie_ev_way <= bie_q[0].way[PF_WAY_W-1:0];
    bie_ev_noprobe <= bie_q[0].noprobe;
  end else begin
    bie_ev_valid <= 1'b0;
    bie_ev_noprobe <= 1'b0;
  end

  // egress
  for (int p = 0; p < NUM_PORTS; p++) begin
    bit ready;
    ready = !hold_egress && ($urandom_range(99) < egr_ready_pct);
    egr_rsp_ready[p] <= ready;
    egr_rsp_ready_both[p] <= ready && ($urandom_range(1) == 0);
  end

  // ingress pick from the pool flags of the cycle that ended, then the two decode stages
  pipe_last_valid = pipe_valid[3];
  pipe_last = pipe_req[3];
  pipe_last_port = pipe_port[3];
  for (int k = 3; k > 1; k--) begin
    pipe_valid[k] = pipe_valid[k-1];
    pipe_req[k] = pipe_req[k-1];
    pipe_port[k] = pipe_port[k-1];
  end
  pipe_valid[1] = 1'b0;
  if (rst_n) begin
    for (int k = 0; k < NUM_PORTS; k++) begin
      int p;
      p = (rr_port + k) % NUM_PORTS;
      if (req_q[p].size() == 0) continue;
      if (!(trk_gen_ok || ((req_q[p][0].flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_WRITEBACK) && trk_wb_ok))) continue;
      pipe_valid[1] = 1'b1;
      pipe_req[1] = req_q[p].pop_front();
      pipe_port[1] = p;
      rr_port = (p + 1) % NUM_PORTS;
      break;
    end
  end else begin
    for (int k = 1; k <= 3; k++) pipe_valid[k] = 1'b0;
  end
  ing_req_valid_s1 <= pipe_valid[1];
  ing_req_flit_s1 <= pipe_req[1].flit;
  amap_req_valid_s3 <= pipe_valid[3];
  amap_req_port_s3 <= pipe_port[3][PORT_W-1:0];
  amap_req_flit_s3 <= pipe_req[3].flit;
  amap_req_lline_s3 <= pipe_req[3].lline;
  amap_req_dec_s3 <= pipe_req[3].dec;
end
