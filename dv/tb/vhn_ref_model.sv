package vhn_ref_pkg;

  import vhn_tb_pkg::*;

  // address map as programmed by the testbench: one DRAM range, no interleave
  longint map_base_block = 1;
  longint map_limit_block = 1;
  longint map_local_block = 0;
  localparam longint BLOCK_LINES = 64'd1 << (AMAP_BLOCK_LSB - LINE_OFF_W);

  // serialization-order value of every line touched
  line_t golden[longint];
  mask_t unknown_bytes[longint];

  // socket caches, write-back buffers and outstanding requests
  cline_t caches[NUM_PORTS][longint];
  wbent_t wbbuf[NUM_PORTS][longint];
  outst_t outst[NUM_PORTS][int];
  int pull_map[NUM_PORTS][int];
  int port_socket[NUM_PORTS];
  bit socket_enabled[NUM_PORTS];

  // memory model store, keyed by local line address
  line_t mem_store[longint];
  bit mem_poison[longint];
  logic [1:0] mem_rresp[longint];

  // A port is lost from the first cycle in which its link_up is sampled low, and its answers are dropped
  // from the next. A timeout has no port of its own: its answers are dropped from the edge before
  // irq_error is first sampled high, or else from the test's report. The removal that follows has taken
  // the socket out of SOCKET_EN at the first fall of reconfig_busy.
  longint lost_at[NUM_PORTS];
  longint gone_at[NUM_PORTS];
  longint busy_fell_at = -1;
  bit link_fall_seen[NUM_PORTS];

  // arrival index of each request, and the cycle in which each arrival's REQ credit came back
  int arrival_of[NUM_PORTS][int];
  longint pick_cycle[NUM_PORTS][int];

  // cycle in which the home answered a request with data, a grant or a pull
  longint served_at[NUM_PORTS][int];

  // Cache reads of lost sockets that left their REQ buffers before the loss and whose own lookup was
  // not seen by then, by line. Such a read still completes, and writes the dirty data that it collects.
  typedef struct {
    int port;
    int rtag;
    outst_t req;
  } lost_read_t;
  lost_read_t lost_reads_waiting[longint][$];

  // A request of a socket whose link fell that may have left its REQ buffer before the loss, kept until
  // its credit can have come back. It was taken as possibly picked, and is settled by its credit.
  typedef struct {
    int port;
    int rtag;
    int index;
    outst_t req;
    bit owner_evicted;
    bit freed;
  } loss_pick_t;
  loss_pick_t loss_picks[$];

  // a transaction that the socket of a falling link may owe an answer, decided once the answers that the
  // fall still lets in have been taken
  typedef struct {
    int h;
    int port;
    lineaddr_t line;
    longint looked_up_at;
    bit writer;
    bit reader;
    bit read_pending;
  } loss_owed_t;
  loss_owed_t loss_owed[$];

  // upgrades of a socket whose link fell that wait for an acknowledgment, by tracker index
  int loss_upgrades[$];

  // the lost_at that socket_lost assumed for a link whose fall it had not seen, or -1
  longint loss_settle_at[NUM_PORTS] = '{default: -1};

  // probe mode as the testbench knows it
  logic [1:0] ref_mode = MODE_BROADCAST;
  bit mode_uncertain = 0;
  int mode_epoch = 0;
  bit map_valid = 0;

  // statistics
  longint stat_req_in;
  longint stat_req_in_port[NUM_PORTS];
  longint stat_prb_out;
  longint stat_prb_port[NUM_PORTS];
  longint stat_rsp_out;
  longint stat_reads_checked;
  longint stat_status_poison;
  longint stat_status_free;
  longint stat_ar;
  longint stat_aw;
  longint last_req_in_cycle;
  longint last_req_in_seen;
  longint lat_samples;
  longint lat_max;
  longint lat_sum;
  bit lat_armed;

  // keys of one port's tables; a foreach over a variable-indexed table is not portable
  function automatic void outst_keys(int p, ref int keys[$]);
    int r;
    keys.delete();
    if (outst[p].first(r)) do keys.push_back(r); while (outst[p].next(r));
  endfunction

  function automatic void cache_keys(int p, ref longint keys[$]);
    longint l;
    keys.delete();
    if (caches[p].first(l)) do keys.push_back(l); while (caches[p].next(l));
  endfunction

  function automatic void wbbuf_keys(int p, ref longint keys[$]);
    longint l;
    keys.delete();
    if (wbbuf[p].first(l)) do keys.push_back(l); while (wbbuf[p].next(l));
  endfunction

  // event trace of one line, for debugging
  longint trace_line = -1;

  function automatic void trace(lineaddr_t line, string msg);
    if (longint'(line) == trace_line) $display("%0d TRACE %h %s", cycle, line, msg);
  endfunction

  function automatic bit addr_mapped(sysaddr_t addr);
    longint block;
    block = longint'(addr >> AMAP_BLOCK_LSB);
    return map_valid && block >= map_base_block && block <= map_limit_block;
  endfunction

  function automatic longint sys_to_local(lineaddr_t line);
    return longint'(line) - map_base_block * BLOCK_LINES + map_local_block * BLOCK_LINES;
  endfunction

  function automatic lineaddr_t local_to_sys(longint local_line);
    return lineaddr_t'(local_line - map_local_block * BLOCK_LINES + map_base_block * BLOCK_LINES);
  endfunction

  function automatic lineaddr_t line_of(sysaddr_t addr);
    return addr[SYS_ADDR_W-1:LINE_OFF_W];
  endfunction

  function automatic sysaddr_t addr_of(lineaddr_t line);
    return {line, {LINE_OFF_W{1'b0}}};
  endfunction

  // memory content before any write
  function automatic line_t line_init(longint local_line);
    line_t r;
    for (int w = 0; w < LINE_BITS / 32; w++) r[w*32+:32] = {local_line[23:0], 8'(w)} ^ 32'h5a00_0000;
    return r;
  endfunction

  function automatic line_t mem_read(longint local_line);
    if (mem_store.exists(local_line)) return mem_store[local_line];
    return line_init(local_line);
  endfunction

  function automatic line_t golden_get(lineaddr_t line);
    if (golden.exists(line)) return golden[line];
    return line_init(sys_to_local(line));
  endfunction

  // lines whose value a test checks by itself, such as those of a range that moves
  bit unchecked[longint];

  // bytes whose value a reset of the home left undefined
  function automatic mask_t unknown_of(lineaddr_t line);
    if (unchecked.exists(longint'(line))) return '1;
    if (unknown_bytes.exists(line)) return unknown_bytes[line];
    return '0;
  endfunction

  function automatic bit is_unknown(lineaddr_t line);
    return unknown_of(line) != '0;
  endfunction

  function automatic bit same_known(lineaddr_t line, line_t a, line_t b);
    mask_t u;
    u = unknown_of(line);
    if (u == '0) return a === b;
    for (int k = 0; k < LINE_BYTES; k++) if (!u[k] && a[k*8+:8] !== b[k*8+:8]) return 0;
    return 1;
  endfunction

  // recent values of each line, for reads that do not stop a holder from writing
  typedef struct {
    longint at;
    line_t value;
  } hist_t;
  hist_t history[longint][$];

  function automatic void golden_set(lineaddr_t line, line_t value, mask_t written = '1);
    hist_t h;
    h.at = cycle;
    h.value = golden_get(line);
    history[line].push_back(h);
    if (history[line].size() > 16) void'(history[line].pop_front());
    golden[line] = value;
    if (unknown_bytes.exists(line)) begin
      unknown_bytes[line] &= ~written;
      if (unknown_bytes[line] == '0) unknown_bytes.delete(line);
    end
  endfunction

  // the value was the line's value at some time since the given cycle
  function automatic bit held_since(lineaddr_t line, line_t value, longint since);
    if (value === golden_get(line)) return 1;
    if (!history.exists(line)) return 0;
    foreach (history[line][i]) if (history[line][i].at >= since && history[line][i].value === value) return 1;
    return 0;
  endfunction

  function automatic logic [2:0] cache_state(int p, lineaddr_t line);
    if (caches[p].exists(line)) return caches[p][line].state;
    return CST_I;
  endfunction

  function automatic bit holds(int p, lineaddr_t line);
    return cache_state(p, line) != CST_I;
  endfunction

  // single writer or multiple readers, and every copy equal to the line's value
  function automatic void check_line(lineaddr_t line, string where);
    int writers;
    int owners;
    int readers;
    line_t value;
    writers = 0;
    owners = 0;
    readers = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (given_up_unseen(p)) continue;
      case (cache_state(p, line))
        CST_M, CST_E: writers++;
        CST_O: owners++;
        CST_S: readers++;
        default: ;
      endcase
    end
    if (writers > 1 || (writers == 1 && owners + readers > 0) || owners > 1)
      tb_error($sformatf("%s: line %h held by %0d E/M, %0d O, %0d S", where, line, writers, owners,
                         readers));
    if (unknown_of(line) == '1) return;
    value = golden_get(line);
    for (int p = 0; p < NUM_PORTS; p++)
      if (holds(p, line) && !given_up_unseen(p) && !same_known(line, caches[p][line].data, value))
        tb_error($sformatf("%s: port %0d holds stale data for line %h in %s", where, p, line,
                           cst_name(cache_state(p, line))));
  endfunction

  // lines changed in this cycle, checked by the global checker at the end of the cycle
  lineaddr_t touched[$];
  string touched_where[$];

  function automatic void touch(lineaddr_t line, string where);
    touched.push_back(line);
    touched_where.push_back(where);
  endfunction

  function automatic void check_touched();
    while (touched.size() > 0) check_line(touched.pop_front(), touched_where.pop_front());
    loss_settle();
  endfunction

  // cache updates from the socket models
  function automatic void cache_install(int p, lineaddr_t line, logic [2:0] state, line_t data);
    cline_t c;
    c.state = state;
    c.data = data;
    caches[p][line] = c;
    trace(line, $sformatf("port %0d installs %s", p, cst_name(state)));
    touch(line, $sformatf("install on port %0d", p));
  endfunction

  function automatic void cache_set_state(int p, lineaddr_t line, logic [2:0] state);
    trace(line, $sformatf("port %0d goes to %s", p, cst_name(state)));
    if (state == CST_I) begin
      if (caches[p].exists(line)) caches[p].delete(line);
    end else caches[p][line].state = state;
    touch(line, $sformatf("state change on port %0d", p));
  endfunction

  function automatic void cache_store(int p, lineaddr_t line, line_t data, mask_t mask);
    line_t value;
    if (!(caches[p].exists(line) && caches[p][line].state == CST_M)) begin
      tb_error($sformatf("store by port %0d to line %h without M", p, line));
      return;
    end
    // the only copy defines a line whose value a reset left undefined
    if (is_unknown(line)) golden_set(line, caches[p][line].data);
    value = merge_line(caches[p][line].data, data, mask);
    trace(line, $sformatf("port %0d stores", p));
    caches[p][line].data = value;
    golden_set(line, value);
    touch(line, $sformatf("store on port %0d", p));
  endfunction

  function automatic bit other_holder(int p, lineaddr_t line);
    for (int q = 0; q < NUM_PORTS; q++) if (q != p && holds(q, line)) return 1;
    return 0;
  endfunction

  // the same, leaving out the sockets whose answers the home may have dropped
  function automatic bit other_holder_except(int p, lineaddr_t line, logic [NUM_PORTS-1:0] skip);
    for (int q = 0; q < NUM_PORTS; q++) if (q != p && !skip[q] && holds(q, line)) return 1;
    return 0;
  endfunction

  // the home may still count a socket whose eviction or write-back it has not yet served
  function automatic bit other_evicting(int p, lineaddr_t line);
    int keys[$];
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p) continue;
      outst_keys(q, keys);
      foreach (keys[k])
        if (outst[q][keys[k]].line == line && outst[q][keys[k]].req.opc inside {REQ_EVICT_CLEAN, REQ_WRITEBACK})
          return 1;
    end
    return 0;
  endfunction

  // grants whose probe-filter update has not been written yet
  typedef struct {
    int tid;
    longint at;
  } grant_t;
  grant_t grant_window[NUM_PORTS][longint];
  int grant_port[int];
  lineaddr_t grant_line[int];
  bit socket_leaving[NUM_PORTS];

  function automatic void grant_seen(int p, lineaddr_t line, logic [HTAG_W-1:0] htag);
    grant_t g;
    g.tid = int'(htag);
    g.at = cycle;
    grant_window[p][longint'(line)] = g;
    grant_port[g.tid] = p;
    grant_line[g.tid] = line;
  endfunction

  function automatic void inclusion_update_done(int tid);
    int p;
    longint line;
    if (!grant_port.exists(tid)) return;
    p = grant_port[tid];
    line = longint'(grant_line[tid]);
    if (grant_window[p].exists(line) && grant_window[p][line].tid == tid) grant_window[p].delete(line);
    grant_port.delete(tid);
    grant_line.delete(tid);
  endfunction

  function automatic bit inclusion_active();
    return ref_mode == MODE_DIRECTED && !mode_uncertain && map_valid;
  endfunction

  function automatic void grants_forget();
    for (int p = 0; p < NUM_PORTS; p++) grant_window[p].delete();
    grant_port.delete();
    grant_line.delete();
  endfunction

  // socket removal and addition as the testbench commands them
  function automatic void socket_remove_begin(int p);
    socket_leaving[p] = 1;
  endfunction

  // A removal with flush in broadcast mode answers the departing socket's cache reads with errors
  // from the cycle after the command; a read that reached the home before it may be served either way.
  // The window is opened when the command is written and closed when the socket leaves SOCKET_EN.
  longint grants_refused_after[NUM_PORTS];

  function automatic bit cache_read(logic [3:0] opc);
    return opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE};
  endfunction

  // a read whose response the home drops when its socket is lost
  function automatic bit own_read(logic [3:0] opc);
    return cache_read(opc) || opc == REQ_NC_READ;
  endfunction

  function automatic void grants_refused_begin(int socket, longint at);
    int keys[$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_socket[p] != socket || !socket_enabled[p] || link_down[p] || link_discard[p]) continue;
      grants_refused_after[p] = at;
      outst_keys(p, keys);
      foreach (keys[k])
        if (cache_read(outst[p][keys[k]].req.opc) && outst[p][keys[k]].sent) begin
          if (outst[p][keys[k]].sent_at > at) outst[p][keys[k]].expect_error = 1;
          else outst[p][keys[k]].maybe_error = 1;
        end
    end
  endfunction

  // a refused removal refuses no grant
  function automatic void grants_refused_cancel(int socket);
    int keys[$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_socket[p] != socket || grants_refused_after[p] < 0) continue;
      outst_keys(p, keys);
      foreach (keys[k])
        if (cache_read(outst[p][keys[k]].req.opc) && outst[p][keys[k]].sent &&
            outst[p][keys[k]].sent_at > grants_refused_after[p] && socket_enabled[p])
          outst[p][keys[k]].expect_error = 0;
      grants_refused_after[p] = -1;
    end
  endfunction

  // A socket removed with its flush must have given up every line; one that it still holds was granted
  // after its flush-cache probe and is reported. A lost socket's lines are dropped with it.
  function automatic void socket_removed(int p);
    longint lines[$];
    cache_keys(p, lines);
    if (!link_down[p] && !link_discard[p])
      foreach (lines[k])
        tb_error($sformatf("port %0d holds line %h in %s after its socket was removed with a flush", p,
                           lines[k], cst_name(caches[p][lines[k]].state)));
    foreach (lines[k])
      if (caches[p][lines[k]].state inside {CST_M, CST_O}) begin
        unknown_bytes[lines[k]] = '1;
        trace(lineaddr_t'(lines[k]), $sformatf("owned by removed port %0d", p));
      end
    caches[p].delete();
    wbbuf[p].delete();
    grant_window[p].delete();
    order_forget(p);
    socket_enabled[p] = 0;
    socket_leaving[p] = 0;
  endfunction

  // grants that reached a socket while its flush-cache probe was being served
  int flush_late_grants[NUM_PORTS];

  function automatic void socket_added(int p);
    for (int i = loss_picks.size() - 1; i >= 0; i--) if (loss_picks[i].port == p) loss_picks.delete(i);
    for (int i = loss_owed.size() - 1; i >= 0; i--) if (loss_owed[i].port == p) loss_owed.delete(i);
    loss_settle_at[p] = -1;
    socket_enabled[p] = 1;
    grants_refused_after[p] = -1;
    lost_at[p] = -1;
    gone_at[p] = -1;
    link_fall_seen[p] = 0;
  endfunction

  // last line each port read, for tests that observe the order of other ports' writes
  line_t read_value[NUM_PORTS][longint];
  logic [1:0] read_status[NUM_PORTS][longint];

  // The carry of an add and the compare of a compare-and-swap reach every byte of the operand, so one
  // unknown byte of the old value leaves all of them unknown.
  function automatic void atomic_unknown(lineaddr_t line, sysaddr_t addr, logic [2:0] aop, bit asize);
    int nbytes;
    int off;
    mask_t range;
    if (!(aop inside {AOP_ADD, AOP_CAS})) return;
    nbytes = asize ? 8 : 4;
    off = int'(addr[LINE_OFF_W-1:0]) & ~(nbytes - 1);
    range = '0;
    for (int b = 0; b < nbytes; b++) range[off+b] = 1'b1;
    if ((unknown_of(line) & range) != '0) unknown_bytes[longint'(line)] = unknown_of(line) | range;
  endfunction

  // atomics on aligned 4 or 8 bytes
  function automatic line_t atomic_apply(line_t old, line_t operand, sysaddr_t addr,
                                         logic [2:0] aop, bit asize);
    int off;
    int nbytes;
    logic [63:0] cur;
    logic [63:0] arg;
    logic [63:0] swp;
    logic [63:0] res;
    logic [63:0] size_mask;
    line_t r;
    nbytes = asize ? 8 : 4;
    off = int'(addr[LINE_OFF_W-1:0]) & ~(nbytes - 1);
    size_mask = asize ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
    cur = '0;
    arg = '0;
    swp = '0;
    for (int b = 0; b < nbytes; b++) begin
      cur[b*8+:8] = old[(off+b)*8+:8];
      arg[b*8+:8] = operand[(off+b)*8+:8];
      swp[b*8+:8] = operand[((off^8)+b)*8+:8];
    end
    case (aop)
      AOP_ADD: res = (cur + arg) & size_mask;
      AOP_AND: res = cur & arg;
      AOP_OR: res = cur | arg;
      AOP_XOR: res = cur ^ arg;
      AOP_SWAP: res = arg;
      AOP_CAS: res = (cur == arg) ? swp : cur;
      default: res = cur;
    endcase
    r = old;
    for (int b = 0; b < nbytes; b++) r[(off+b)*8+:8] = res[b*8+:8];
    return r;
  endfunction

  function automatic string where_of(int p, rsp_msg_t m, outst_t o);
    return $sformatf("port %0d %s rtag %0d line %h: %s htag %0d", p, req_name(o.req.opc), m.rtag,
                     o.line, rsp_name(m.opc), m.htag);
  endfunction

  // posted writes, fences and flushes of each source, in the order the home received them
  typedef struct {
    longint seq;
    int index;
    logic [3:0] opc;
    int rtag;
    logic [STREAM_W-1:0] stream;
    bit relaxed;
    longint local_line;
    longint alt_line;
    longint wrote_at;
    bit responded;
  } order_rec_t;

  // an epoch switch: flits of port p with index below old_count[p] were decoded under the old copy
  typedef struct {
    int old_count[NUM_PORTS];
    longint first_new;
  } epoch_fence_t;

  // pull, fence and flush order checked against the records
  bit order_checks = 1;
  // local block of the copy being switched to while a range moves, -1 otherwise
  longint map_alt_local_block = -1;
  order_rec_t order_q[NUM_PORTS][$];
  longint order_seq = 0;
  int arrivals[NUM_PORTS];
  int req_credits_seen[NUM_PORTS];
  epoch_fence_t epoch_fences[$];
  epoch_fence_t epoch_open;
  longint stat_order_pulls;
  longint stat_order_done;

  // a posted write frees its rtag when its data arrives, so only a write still waiting for it matches
  function automatic int order_find(int p, int rtag, logic [3:0] opc);
    for (int i = 0; i < order_q[p].size(); i++)
      if (order_q[p][i].rtag == rtag && order_q[p][i].opc == opc &&
          !(opc == REQ_NC_WRITE && order_q[p][i].wrote_at >= 0))
        return i;
    return -1;
  endfunction

  // flits of a port that have left its REQ buffer, counted by the credits returned after the first eight
  function automatic int req_removed(int p);
    return req_credits_seen[p] > REQ_BUF_DEPTH ? req_credits_seen[p] - REQ_BUF_DEPTH : 0;
  endfunction

  function automatic void order_req_in(int p, req_msg_t m);
    order_rec_t r;
    int t;
    t = int'(m.rtag);
    arrivals[p]++;
    if (!outst[p].exists(t) || outst[p][t].expect_error) return;
    if (!(m.opc inside {REQ_FENCE, REQ_FLUSH} || (m.opc == REQ_NC_WRITE && m.posted))) return;
    r.seq = order_seq;
    r.index = arrivals[p] - 1;
    r.opc = m.opc;
    r.rtag = t;
    r.stream = m.stream;
    r.relaxed = m.relaxed;
    r.local_line = sys_to_local(line_of(m.addr));
    r.alt_line = map_alt_local_block < 0 ? r.local_line :
        r.local_line + (map_alt_local_block - map_local_block) * BLOCK_LINES;
    r.wrote_at = -1;
    r.responded = 0;
    order_q[p].push_back(r);
  endfunction

  function automatic bit across_epoch(int p, order_rec_t earlier, order_rec_t later);
    foreach (epoch_fences[i])
      if (earlier.index < epoch_fences[i].old_count[p] && later.seq >= epoch_fences[i].first_new) return 1;
    return 0;
  endfunction

  // a posted write's pull: every write it is ordered after has been performed
  function automatic void order_pull(int p, int rtag, string where);
    int w;
    order_rec_t wr;
    w = order_find(p, rtag, REQ_NC_WRITE);
    if (w < 0 || !order_checks) return;
    wr = order_q[p][w];
    stat_order_pulls++;
    for (int i = 0; i < w; i++) begin
      order_rec_t e;
      bit fenced;
      e = order_q[p][i];
      if (e.opc != REQ_NC_WRITE || e.wrote_at >= 0) continue;
      if (!wr.relaxed && !e.relaxed && e.stream == wr.stream)
        tb_error($sformatf("%s: pulled before the earlier posted write rtag %0d of stream %0d was performed",
                           where, e.rtag, e.stream));
      fenced = 0;
      for (int j = i + 1; j < w; j++) if (order_q[p][j].opc == REQ_FENCE) fenced = 1;
      if (fenced)
        tb_error($sformatf("%s: pulled past a fence before the earlier posted write rtag %0d was performed",
                           where, e.rtag));
      if (across_epoch(p, e, wr))
        tb_error($sformatf("%s: pulled after an epoch switch before the posted write rtag %0d of the old epoch was performed",
                           where, e.rtag));
    end
  endfunction

  function automatic void order_wrote(int p, int rtag);
    int w;
    w = order_find(p, rtag, REQ_NC_WRITE);
    if (w >= 0) order_q[p][w].wrote_at = cycle;
  endfunction

  // a fence is answered once the earlier posted writes are performed, a flush once they have their write responses
  function automatic void order_done(int p, int rtag, logic [3:0] opc, string where);
    int f;
    f = order_find(p, rtag, opc);
    if (f < 0) return;
    if (order_checks) stat_order_done++;
    for (int i = 0; i < f && order_checks; i++) begin
      order_rec_t e;
      e = order_q[p][i];
      if (e.opc != REQ_NC_WRITE) continue;
      if (e.wrote_at < 0)
        tb_error($sformatf("%s: answered before the earlier posted write rtag %0d was performed", where, e.rtag));
      else if (opc == REQ_FLUSH && !e.responded)
        tb_error($sformatf("%s: answered before the earlier posted write rtag %0d had its write response", where,
                           e.rtag));
    end
    order_q[p].delete(f);
    order_prune(p);
  endfunction

  // a write response for a write whose address was accepted after a posted write's data arrived
  function automatic void order_write_responded(longint local_line, longint aw_cycle);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < order_q[p].size(); i++)
        if (order_q[p][i].opc == REQ_NC_WRITE &&
            (order_q[p][i].local_line == local_line || order_q[p][i].alt_line == local_line) &&
            order_q[p][i].wrote_at >= 0 && order_q[p][i].wrote_at < aw_cycle)
          order_q[p][i].responded = 1;
      order_prune(p);
    end
  endfunction

  // records that constrain nothing any more
  function automatic void order_prune(int p);
    int i;
    i = 0;
    while (i < order_q[p].size())
      if (order_q[p][i].opc == REQ_NC_WRITE && order_q[p][i].wrote_at >= 0 && order_q[p][i].responded)
        order_q[p].delete(i);
      else i++;
  endfunction

  // epoch switch as a fence for every source: taken before the command is written and after BUSY clears
  function automatic void order_epoch_begin();
    for (int p = 0; p < NUM_PORTS; p++) epoch_open.old_count[p] = req_removed(p);
  endfunction

  function automatic void order_epoch_end();
    epoch_open.first_new = order_seq;
    epoch_fences.push_back(epoch_open);
    if (epoch_fences.size() > 8) void'(epoch_fences.pop_front());
  endfunction

  // a source whose requests are no longer served
  function automatic void order_forget(int p);
    order_q[p].delete();
  endfunction

  function automatic void order_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      order_q[p].delete();
      arrivals[p] = 0;
      req_credits_seen[p] = 0;
    end
    epoch_fences.delete();
  endfunction

  // a flit that the home received on a port's request channel
  function automatic void home_req_in(int p, logic [REQ_W-1:0] flit);
    req_msg_t m;
    m = unpack_req(flit);
    if (outst[p].exists(int'(m.rtag)) && !outst[p][int'(m.rtag)].sent) begin
      outst[p][int'(m.rtag)].sent = 1;
      outst[p][int'(m.rtag)].sent_at = cycle;
      // a request taken in the cycle of the command may be picked on either side of it
      if (grants_refused_after[p] >= 0 && cycle > grants_refused_after[p] && cache_read(m.opc))
        outst[p][int'(m.rtag)].expect_error = 1;
      else if (grants_refused_after[p] >= 0 && cycle == grants_refused_after[p] && cache_read(m.opc))
        outst[p][int'(m.rtag)].maybe_error = 1;
    end
    arrival_of[p][int'(m.rtag)] = arrivals[p];
    served_at[p].delete(int'(m.rtag));
    stat_req_in++;
    stat_req_in_port[p]++;
    last_req_in_cycle = cycle;
    lat_armed = 1;
    order_req_in(p, unpack_req(flit));
    order_seq++;
  endfunction

  // a probe that the home sent
  function automatic void home_prb_out(int p, logic [PRB_W-1:0] flit);
    prb_msg_t m;
    m = unpack_prb(flit);
    trace(m.line, $sformatf("probe %0d htag %0d to port %0d", m.opc, m.htag, p));
    stat_prb_out++;
    stat_prb_port[p]++;
    if (!port_active[p]) tb_error($sformatf("probe to port %0d that has no socket", p));
    else if (!socket_enabled[p] && !socket_leaving[p])
      tb_error($sformatf("probe %0d to port %0d whose socket is not enabled", m.opc, p));
  endfunction

  // Each tracker index is followed at the ports: the probes sent with it, the answers taken for them
  // and its memory read. After a socket is lost, the status of a read is predicted from these.
  typedef enum int {
    LOOKUP_OUTSIDE,
    LOOKUP_DIRECTED,
    LOOKUP_UNKNOWN
  } lookup_e;

  typedef struct {
    lineaddr_t line;
    longint looked_up_at;
    lookup_e lookup;
    bit read_seen;
    bit read_poisoned;
    logic [NUM_PORTS-1:0] probed;
    longint probed_at[NUM_PORTS];
    longint read_at;
    logic [NUM_PORTS-1:0] owner_probed;
    logic [NUM_PORTS-1:0] answered;
    logic [NUM_PORTS-1:0] answered_late;
    longint answered_at[NUM_PORTS];
    logic [NUM_PORTS-1:0] kept;
    logic [NUM_PORTS-1:0] kept_owner;
    logic [NUM_PORTS-1:0] dirty_from;
    logic [2:0] probe_opc;
    bit dirty;
    bit poisoned_data;
    longint poisoned_at;
    bit requester_lost;
    int requester;
    int requester_rtag;
    longint answered_cycle;
    logic [2:0] granted;
    bit upgrade;
    bit comp_ack_seen;
    bit partial_write;
    bit dirty_released;
    bit broadcast;
    longint claimed_at;
    int claimed_by;
    bit owner_unsure;
    longint final_at;
    bit copy_saved;
    bit copy_had;
    bit copy_was;
    bit copy_free;
  } htx_t;

  htx_t htx[int];

  // A test that silences a socket until its wait times out names it here. Until the test reports the
  // loss, an answer from it after irq_error rose may have been dropped by the home.
  bit timeout_suspect[NUM_PORTS];

  // earliest cycle at which the home may have given such a socket up, from the test's limit, or -1
  longint timeout_from[NUM_PORTS];

  // poison of the home's copy of a line, once the model has predicted a write of it, and the lines whose
  // copy the specification lets be either until a read shows it
  bit home_poison[longint];
  bit home_poison_free[longint];

  // A cache read of a socket lost in directed mode that the home picked before the loss still
  // completes, and its entry then names the lost socket as owner. A transaction picked before the loss
  // may be ordered on either side of that read, so it leaves the line's poison free.
  longint lost_read_at[longint];

  // lines of non-coherent writes and atomics of lost sockets that were not performed
  bit lost_writes[longint];

  // pick of a lost socket's write-back that writes its line poisoned, which requests picked before it
  // are ordered ahead of
  longint lost_writeback_pick[longint];

  function automatic bit lost_read_early(longint line, longint picked);
    return lost_read_at.exists(line) && picked <= lost_read_at[line];
  endfunction

  // A request picked before a lost write-back of its line is ordered ahead of it, so the write-back's
  // poisoned write comes after whatever the request writes. Picks a cycle apart leave the order free.
  function automatic void writeback_poison_last(longint line, longint picked);
    if (picked < 0 || !lost_writeback_pick.exists(line) || picked > lost_writeback_pick[line] + 1) return;
    if (picked < lost_writeback_pick[line] - 1) begin
      home_poison[line] = 1;
      home_poison_free.delete(line);
    end else if (!home_poison[line]) home_poison_free[line] = 1;
  endfunction

  function automatic void set_home_poison(longint line, bit poisoned, longint picked = -1);
    home_poison[line] = poisoned;
    if (lost_read_early(line, picked)) begin
      home_poison_free[line] = 1;
      writeback_poison_last(line, picked);
      return;
    end
    home_poison_free.delete(line);
    lost_read_at.delete(line);
    writeback_poison_last(line, picked);
  endfunction

  // every lookup between a warm-up command and the fall of BUSY is made outside directed mode
  bit warmup_running = 0;
  int uerr_epoch = -1;
  longint irq_rose_at = -1;
  // set by a test that saw a poisoned read raise irq_error before a timeout it reports, so that the
  // rise does not date the loss
  bit irq_rise_other = 0;

  // a silenced socket whose timeout may have been logged, whose cache the home may have given up before
  // the test reports the loss
  function automatic bit given_up_unseen(int p);
    return timeout_suspect[p] && irq_rose_at >= 0;
  endfunction

  // a silenced socket whose timeout may have been logged can already be given up and swept from the
  // filter before the test reports the loss
  function automatic bit inclusion_port(int p);
    return port_active[p] && socket_enabled[p] && !socket_leaving[p] && !link_down[p] && !link_discard[p] &&
        !(timeout_suspect[p] && irq_rose_at >= 0);
  endfunction

  // last read beat with m_axi_ruser high or an error response, which the error log takes as well
  longint poison_beat_at = -1;

  // a timeout whose loss the ports did not show, so that an answer taken in the cycle it was reported
  // may have been dropped as well
  bit loss_blurred[NUM_PORTS];
  localparam int TRK_N_MAX = 1 << HTAG_W;

  // outcomes of one read that the model accepts
  typedef struct {
    bit may_ok;
    bit may_poison;
    string why;
  } status_pred_t;

  function automatic lookup_e lookup_now();
    if (warmup_running || uerr_epoch == mode_epoch) return LOOKUP_OUTSIDE;
    if (mode_uncertain) return LOOKUP_UNKNOWN;
    return ref_mode == MODE_DIRECTED ? LOOKUP_DIRECTED : LOOKUP_OUTSIDE;
  endfunction

  function automatic void htx_begin(int h, lineaddr_t line);
    htx_t r;
    r.line = line;
    r.looked_up_at = cycle;
    r.lookup = lookup_now();
    r.read_seen = 0;
    r.read_poisoned = 0;
    r.probed = '0;
    for (int q = 0; q < NUM_PORTS; q++) r.probed_at[q] = -1;
    r.read_at = -1;
    r.owner_probed = '0;
    r.answered = '0;
    r.answered_late = '0;
    for (int q = 0; q < NUM_PORTS; q++) r.answered_at[q] = -1;
    r.kept = '0;
    r.kept_owner = '0;
    r.dirty_from = '0;
    r.probe_opc = '0;
    r.dirty = 0;
    r.poisoned_data = 0;
    r.poisoned_at = -1;
    r.requester_lost = 0;
    r.requester = -1;
    r.requester_rtag = -1;
    r.answered_cycle = -1;
    r.granted = CST_I;
    r.upgrade = 0;
    r.comp_ack_seen = 0;
    r.partial_write = 0;
    r.dirty_released = 0;
    r.claimed_at = -1;
    r.claimed_by = -1;
    r.owner_unsure = 0;
    r.final_at = -1;
    r.copy_saved = 0;
    r.copy_had = 0;
    r.copy_was = 0;
    r.copy_free = 0;
    r.broadcast = r.lookup == LOOKUP_OUTSIDE && ref_mode == MODE_BROADCAST && !warmup_running && uerr_epoch != mode_epoch;
    htx[h] = r;
  endfunction

  // a socket that holds the line E, M or O, or owes its dirty data to a write-back, is the entry's owner
  function automatic bit owner_of(int p, lineaddr_t line);
    return cache_state(p, line) inside {CST_E, CST_M, CST_O} || (wbbuf[p].exists(line) && !wbbuf[p][line].given);
  endfunction

  function automatic void port_probe(int p, prb_msg_t m);
    int h;
    if (m.opc == PRB_FLUSH_CACHE) return;
    h = int'(m.htag);
    if (!htx.exists(h) || htx[h].line != m.line || htx[h].probed[p] ||
        (htx[h].final_at >= 0 && cycle > htx[h].final_at)) begin
      htx_t old;
      bit same;
      same = htx.exists(h) && htx[h].line == m.line;
      if (same) old = htx[h];
      htx_begin(h, m.line);

      // The ports are walked in order, so the probes that the new transaction sent in this cycle to ports
      // below p went to the old record, as did a memory read issued after the old transaction was answered.
      if (same) begin
        for (int q = 0; q < NUM_PORTS; q++)
          if (old.probed[q] && old.probed_at[q] == cycle) begin
            htx[h].probed[q] = 1'b1;
            htx[h].probed_at[q] = cycle;
            htx[h].owner_probed[q] = old.owner_probed[q];
          end
        if (old.read_seen && old.answered_cycle >= 0 && old.read_at > old.answered_cycle) begin
          htx[h].read_seen = 1;
          htx[h].read_poisoned = old.read_poisoned;
          htx[h].read_at = old.read_at;
          htx[h].looked_up_at = old.read_at;
        end
      end
    end
    htx[h].probed[p] = 1'b1;
    htx[h].probed_at[p] = cycle;
    htx[h].probe_opc = m.opc;
    if (owner_of(p, m.line)) htx[h].owner_probed[p] = 1'b1;
    lost_nc_read_probed(h);
  endfunction

  // A lost socket's own NC_READ that left its REQ buffer before the loss, and whose lookup comes after
  // it, is not seen probing the socket. Outside directed mode the socket may still be among its targets,
  // so the read may write its line poisoned even when no answer carries data, and the poison is left
  // free. A data answer settles it through lost_read_lookup.
  function automatic void lost_nc_read_probed(int h);
    longint line;
    line = longint'(htx[h].line);
    if (!lost_reads_waiting.exists(line) || htx[h].lookup == LOOKUP_DIRECTED || htx[h].requester >= 0 ||
        htx[h].dirty || (home_poison.exists(line) && home_poison[line]))
      return;
    foreach (lost_reads_waiting[line][i])
      if (lost_reads_waiting[line][i].req.req.opc == REQ_NC_READ &&
          record_fits(lost_reads_waiting[line][i].port, lost_reads_waiting[line][i].req, htx[h])) begin
        if (!home_poison_free.exists(line))
          trace(htx[h].line, $sformatf("htag %0d may be the lookup of lost port %0d's NC_READ", h,
                                       lost_reads_waiting[line][i].port));
        home_poison_free[line] = 1;
        return;
      end
  endfunction

  // a response that arrives after its port was lost is dropped by the home
  function automatic void port_answer(int p, rsp_msg_t m);
    int h;
    int lost_lookup;
    h = int'(m.htag);
    lost_lookup = 0;
    if (htx.exists(h))
      trace(htx[h].line, $sformatf("home takes %s htag %0d from port %0d, lost at %0d, irq rose at %0d", rsp_name(m.opc),
                                   m.htag, p, lost_at[p], irq_rose_at));
    if (lost_at[p] >= 0 && cycle > lost_at[p]) return;
    if (m.opc == RSP_COMP_ACK && htx.exists(h) && htx[h].requester == p) htx[h].comp_ack_seen = 1;
    if (!(m.opc inside {RSP_PRB_ACK, RSP_PRB_ACK_DATA})) return;
    if (!htx.exists(h) || !htx[h].probed[p] || htx[h].answered[p]) return;
    if (m.opc == RSP_PRB_ACK_DATA) lost_lookup = lost_read_lookup(h);
    htx[h].answered[p] = 1'b1;
    htx[h].answered_at[p] = cycle;

    // an answer to a probe sent before the record was given to a lost read is that read's, and a later
    // transaction that takes over the htag drops it
    if (htx[h].requester >= 0 && lost_at[htx[h].requester] >= 0 && htx[h].final_at < 0 &&
        htx[h].probed_at[p] <= htx[h].answered_cycle)
      htx[h].answered_cycle = cycle;
    if (timeout_suspect[p] && irq_rose_at >= 0) htx[h].answered_late[p] = 1'b1;
    if (loss_blurred[p] && cycle == lost_at[p]) htx[h].answered_late[p] = 1'b1;
    if (m.state != CST_I && (htx[h].probe_opc == PRB_DOWNGRADE || htx[h].probe_opc == PRB_READ)) htx[h].kept[p] = 1'b1;
    // the answer carries the state before the probe, and a downgrade leaves E as S
    if ((htx[h].probe_opc == PRB_READ && m.state inside {CST_E, CST_M, CST_O}) ||
        (htx[h].probe_opc == PRB_DOWNGRADE && m.state inside {CST_M, CST_O}))
      htx[h].kept_owner[p] = 1'b1;
    // dirty data that its socket gave up reaches memory through a write or a merge, unless a requester
    // granted M takes it; a socket that keeps the line in O or M keeps the dirty copy
    if (m.opc == RSP_PRB_ACK_DATA && m.status != STS_POISON) begin
      htx[h].dirty = 1;
      htx[h].dirty_from[p] = 1'b1;
      if (!htx[h].kept[p]) htx[h].dirty_released = 1;
      // A lost socket's write that is not performed still writes the dirty data its probes collected.
      // While another port has a request on the line, the record may be that request's instead.
      if (!htx[h].kept[p] && htx[h].requester < 0 && lost_writes.exists(longint'(htx[h].line))) begin
        if (other_request(-1, htx[h].line)) begin
          home_poison[longint'(htx[h].line)] = 0;
          home_poison_free[longint'(htx[h].line)] = 1;
        end else set_home_poison(longint'(htx[h].line), 0);
      end
      // a merge writes the dirty data unpoisoned, and so does a transaction whose requester is lost,
      // also when the socket that gave the data kept the line
      if ((!htx[h].kept[p] && htx[h].partial_write) || htx[h].requester_lost) set_home_poison(longint'(htx[h].line), 0);
      else if (!htx[h].kept[p] && lost_lookup == 2) home_poison_free[longint'(htx[h].line)] = 1;
    end

    // poisoned probe data keeps its poison through every merge and write of the line
    if (m.opc == RSP_PRB_ACK_DATA && m.status == STS_POISON) begin
      htx[h].poisoned_data = 1;
      htx[h].poisoned_at = cycle;
      if (!htx[h].kept[p] && htx[h].requester < 0 && lost_writes.exists(longint'(htx[h].line))) begin
        if (other_request(-1, htx[h].line)) begin
          home_poison[longint'(htx[h].line)] = 0;
          home_poison_free[longint'(htx[h].line)] = 1;
        end else begin
          home_poison[longint'(htx[h].line)] = 1;
          home_poison_free.delete(longint'(htx[h].line));
        end
      end
      if ((!htx[h].kept[p] && htx[h].partial_write) || htx[h].requester_lost) set_home_poison(longint'(htx[h].line), 1);
      else if (!htx[h].kept[p] && lost_lookup == 2) home_poison_free[longint'(htx[h].line)] = 1;
    end

    // An invalidating record without a requester may be an eviction, which writes the dirty data it
    // collects with that data's poison. A request that claims the record later restores the copy.
    if (m.opc == RSP_PRB_ACK_DATA && !htx[h].kept[p] && htx[h].requester < 0 && !htx[h].requester_lost &&
        !htx[h].partial_write && htx[h].probe_opc == PRB_INV && !htx[h].broadcast &&
        !lost_writes.exists(longint'(htx[h].line)) && !htx[h].copy_saved) begin
      htx[h].copy_saved = 1;
      htx[h].copy_had = home_poison.exists(longint'(htx[h].line));
      htx[h].copy_was = htx[h].copy_had && home_poison[longint'(htx[h].line)];
      htx[h].copy_free = home_poison_free.exists(longint'(htx[h].line));
      home_poison[longint'(htx[h].line)] = m.status == STS_POISON;
      home_poison_free.delete(longint'(htx[h].line));
    end
  endfunction

  // a record without a requester that no request sent by its start can still be the lookup of
  function automatic bit record_unowned(int h);
    int keys[$];
    if (htx[h].requester >= 0 || htx[h].requester_lost || htx[h].claimed_at >= 0) return 0;
    if (lost_reads_waiting.exists(longint'(htx[h].line))) return 0;
    foreach (loss_picks[i]) if (loss_picks[i].req.line == htx[h].line) return 0;
    foreach (loss_owed[i]) if (loss_owed[i].h == h) return 0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      outst_keys(q, keys);
      foreach (keys[k])
        if (outst[q][keys[k]].line == htx[h].line && outst[q][keys[k]].sent &&
            outst[q][keys[k]].sent_at <= htx[h].looked_up_at && !(outst[q][keys[k]].req.opc inside {REQ_FLUSH, REQ_FENCE}))
          return 0;
    end
    return 1;
  endfunction

  function automatic void port_mem_read(int h, longint local_line);
    lineaddr_t line;
    line = local_to_sys(local_line);
    trace(line, $sformatf("memory read htag %0d", h));
    if (!htx.exists(h) || htx[h].line != line || htx[h].read_seen ||
        (htx[h].final_at >= 0 && cycle > htx[h].final_at))
      htx_begin(h, line);
    else if (record_unowned(h)) begin
      htx_t old;

      // An eviction reads no memory, so this read begins a later transaction on the htag, which also
      // sent the probes of this cycle. The eviction's poison stays in the home's copy.
      trace(line, $sformatf("htag %0d of an eviction taken over", h));
      old = htx[h];
      htx_begin(h, line);
      for (int q = 0; q < NUM_PORTS; q++)
        if (old.probed[q] && old.probed_at[q] == cycle) begin
          htx[h].probed[q] = 1'b1;
          htx[h].probed_at[q] = cycle;
          htx[h].owner_probed[q] = old.owner_probed[q];
          htx[h].probe_opc = old.probe_opc;
        end
    end
    htx[h].read_seen = 1;
    htx[h].read_at = cycle;
  endfunction

  function automatic void port_mem_data(int h, bit poisoned);
    if (poisoned) poison_beat_at = cycle;
    if (!htx.exists(h) || !htx[h].read_seen) return;
    htx[h].read_poisoned = poisoned;
  endfunction

  // a removal under way when the socket was lost
  bit leaving_at_loss[NUM_PORTS];

  function automatic void port_link_fell(int p);
    if (lost_at[p] >= 0 && link_fall_seen[p]) return;
    if (lost_at[p] < 0 && !socket_enabled[p] && !socket_leaving[p]) return;
    if (lost_at[p] < 0) leaving_at_loss[p] = socket_leaving[p];
    lost_at[p] = cycle;
    link_fall_seen[p] = 1;
  endfunction

  function automatic void port_link_rose(int p);
    if (gone_at[p] < 0) return;
    lost_at[p] = -1;
    gone_at[p] = -1;
    link_fall_seen[p] = 0;
  endfunction

  function automatic void port_busy_fell();
    longint line;
    busy_fell_at = cycle;
    for (int p = 0; p < NUM_PORTS; p++) if (lost_at[p] >= 0 && gone_at[p] < 0) gone_at[p] = cycle;
    warmup_running = 0;

    // a removal ends only after the lost socket's reads have completed
    if (lost_reads_waiting.first(line))
      do
        for (int i = lost_reads_waiting[line].size() - 1; i >= 0; i--)
          if (gone_at[lost_reads_waiting[line][i].port] >= 0) lost_reads_waiting[line].delete(i);
      while (lost_reads_waiting.next(line));
  endfunction

  // a partial write on a line that a lost target may have held dirty: certain once the target is lost
  // with the write's probe unanswered, free when no probe to it was seen. In directed mode only a probe
  // of the line's owner counts, as for a read.
  function automatic void write_loss(int p, outst_t o, int h, output bit certain, output bit possible);
    bit all_certain;
    certain = 0;
    possible = 0;
    if (!htx.exists(h) || htx[h].line != o.line || htx[h].dirty) return;
    if (htx[h].lookup == LOOKUP_DIRECTED) begin
      for (int q = 0; q < NUM_PORTS; q++)
        if (htx[h].probed[q] && htx[h].owner_probed[q] && !htx[h].answered[q] && lost_at[q] >= 0 && cycle >= lost_at[q])
          certain = 1;
      return;
    end
    lost_targets(p, o, htx[h], picked_at(p, int'(o.req.rtag), o.sent_at), all_certain, possible);
    for (int q = 0; q < NUM_PORTS; q++)
      if (htx[h].probed[q] && !htx[h].answered[q] && lost_at[q] >= 0 && cycle >= lost_at[q]) certain = 1;
    // an answer that the home may have dropped leaves the poison free
    if (!certain && late_answers(htx[h]) != '0) possible = 1;
    if (htx[h].lookup == LOOKUP_UNKNOWN && (certain || possible)) begin
      certain = 0;
      possible = 1;
    end
  endfunction

  function automatic bit home_copy_poisoned(lineaddr_t line, int h);
    longint local_line;
    local_line = sys_to_local(line);
    if (htx.exists(h) && htx[h].line == line && htx[h].read_seen && htx[h].read_poisoned &&
        mem_rresp.exists(local_line))
      return 1;
    if (home_poison.exists(longint'(line))) return home_poison[longint'(line)];
    if (htx.exists(h) && htx[h].line == line && htx[h].read_seen) return htx[h].read_poisoned;
    return mem_poison.exists(local_line) || mem_rresp.exists(local_line);
  endfunction

  // answers taken up to a cycle belong to an earlier transaction on the htag
  function automatic void htx_drop_answers(int h, longint upto);
    if (htx[h].poisoned_data && htx[h].poisoned_at <= upto) htx[h].poisoned_data = 0;
    for (int q = 0; q < NUM_PORTS; q++)
      if (htx[h].answered_at[q] <= upto) begin
        htx[h].dirty_from[q] = 1'b0;
        htx[h].kept[q] = 1'b0;
        htx[h].kept_owner[q] = 1'b0;
      end
    htx[h].dirty = htx[h].dirty_from != 0;
    htx[h].dirty_released = (htx[h].dirty_from & ~htx[h].kept) != 0;
  endfunction

  function automatic void htx_answered(int p, outst_t o, int h, logic [2:0] granted);
    served_at[p][int'(o.req.rtag)] = cycle;
    if (!htx.exists(h) || htx[h].line != o.line) return;

    // the record was a request's, not an eviction's
    if (htx[h].copy_saved && htx[h].requester < 0) begin
      if (htx[h].copy_had) home_poison[longint'(htx[h].line)] = htx[h].copy_was;
      else home_poison.delete(longint'(htx[h].line));
      if (htx[h].copy_free) home_poison_free[longint'(htx[h].line)] = 1;
      htx[h].copy_saved = 0;
      if (home_poison.exists(longint'(htx[h].line)))
        writeback_poison_last(longint'(htx[h].line), picked_at(p, int'(o.req.rtag), o.sent_at));
    end

    // A record that socket_lost could not give to the lost read alone goes to this request when it
    // fits it, and is otherwise the lost read's, taken over. A request that took over the htag would
    // have probed again a live socket that the record shows probed, which would have begun a new record.
    if (htx[h].requester < 0 && htx[h].claimed_at >= 0) begin
      if (!record_fits(p, o, htx[h])) htx_drop_answers(h, htx[h].claimed_at);
      else if (!reprobed_by(p, htx[h])) htx[h].owner_unsure = 1;
      if (!htx[h].owner_unsure) htx[h].claimed_at = -1;
    end

    // A later request to the line can reuse the htag without a memory read or a probe of its own, so
    // the record still holds the earlier transaction's poisoned or dirty answers. They are dropped here.
    // The start-time test in predict_status does not cover this. A request that reached the home before
    // the earlier lookup, and took the freed index only after that transaction retired, passes the test.
    // This happens behind a lost socket's read, whose record socket_lost gives a requester for the
    // purpose. The merge test of a write and the dirty-release rule after a read also use these fields
    // without the test.
    if (htx[h].requester >= 0 && (htx[h].requester != p || htx[h].requester_rtag != int'(o.req.rtag))) begin
      htx_drop_answers(h, htx[h].answered_cycle);
      htx[h].answered_cycle = -1;
      htx[h].owner_unsure = 0;
      htx[h].claimed_at = -1;
      htx[h].claimed_by = -1;
    end
    if (htx[h].answered_cycle < 0) htx[h].answered_cycle = cycle;
    htx[h].requester_rtag = int'(o.req.rtag);
    htx[h].requester = p;
    htx[h].granted = granted;
    htx[h].upgrade = o.req.opc == REQ_UPGRADE;
  endfunction

  // the probe that a request's transaction sends, or -1 for a request that probes nothing
  function automatic int probe_of(logic [3:0] opc);
    case (opc)
      REQ_RD_SHARED: return int'(PRB_DOWNGRADE);
      REQ_RD_EXCL, REQ_UPGRADE, REQ_NC_WRITE, REQ_ATOMIC: return int'(PRB_INV);
      REQ_NC_READ: return int'(PRB_READ);
      default: return -1;
    endcase
  endfunction

  // A lookup record may be the request's own when it began after the request reached the home, its
  // probes are those of the request, and a cache read did not probe its own requester.
  function automatic bit record_fits(int p, outst_t o, htx_t r);
    if (r.line != o.line || !o.sent || r.looked_up_at < o.sent_at || probe_of(o.req.opc) < 0) return 0;
    if (cache_read(o.req.opc) && r.probed[p]) return 0;
    return r.probed == '0 || int'(r.probe_opc) == probe_of(o.req.opc);
  endfunction

  // a broadcast request of port p would probe a live socket that the record shows probed
  function automatic bit reprobed_by(int p, htx_t r);
    if (!r.broadcast || ref_mode != MODE_BROADCAST || mode_uncertain) return 0;
    for (int q = 0; q < NUM_PORTS; q++)
      if (r.probed[q] && q != p && q != r.claimed_by && lost_at[q] < 0 && socket_enabled[q] && !socket_leaving[q])
        return 1;
    return 0;
  endfunction

  // another socket's request, not yet answered, that the record may belong to as well
  function automatic bit record_contested(int p, htx_t r);
    int keys[$];
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p) continue;
      outst_keys(q, keys);
      foreach (keys[k])
        if (!served_at[q].exists(keys[k]) && !outst[q][keys[k]].expect_error && record_fits(q, outst[q][keys[k]], r))
          return 1;
    end
    return 0;
  endfunction

  // a lost socket whose answer kept the line counts as a holder for the grant, though its copy is gone,
  // unless the home may have dropped that answer
  function automatic bit lost_kept(int p, lineaddr_t line, int h);
    logic [NUM_PORTS-1:0] late;
    if (!htx.exists(h) || htx[h].line != line) return 0;
    late = late_answers(htx[h]);
    for (int q = 0; q < NUM_PORTS; q++) if (q != p && htx[h].kept[q] && lost_at[q] >= 0 && !late[q]) return 1;
    return 0;
  endfunction

  // lines a lost socket held or was being granted when it was lost
  bit lost_held[NUM_PORTS][longint];

  // In directed mode the filter lists a lost socket until its removal sweep, so a read picked before the
  // fall of reconfig_busy that ends the removal may be granted S on a copy that the socket dropped.
  function automatic bit lost_listed(int p, lineaddr_t line, longint picked);
    for (int q = 0; q < NUM_PORTS; q++)
      if (q != p && lost_at[q] >= 0 && lost_held[q].exists(longint'(line)) && (gone_at[q] < 0 || picked < gone_at[q]))
        return 1;
    return 0;
  endfunction

  // A poisoned read is written back poisoned unless a socket answered its probe keeping the line in E,
  // M or O. The answer decides, not the caches at the response: a socket that has evicted the line
  // since still counts, because its eviction is ordered behind the read, and a lost socket that the
  // test has not yet reported still shows the copy that went with it. An answer that the home may have
  // dropped does not count, because a poisoned read shows that it was dropped. With dropped set, the
  // function asks instead for such an answer that the home may have dropped, because irq_error does
  // not date a timeout whose rise may have come from another error.
  function automatic bit owner_left(int p, outst_t o, int h, bit dropped = 0);
    logic [NUM_PORTS-1:0] late;
    if (!htx.exists(h) || htx[h].line != o.line || htx[h].looked_up_at < o.sent_at) return 0;
    late = late_answers(htx[h]);
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p && cache_read(o.req.opc)) continue;
      if (htx[h].answered[q] && htx[h].kept_owner[q] && late[q] == dropped) return 1;
    end
    return 0;
  endfunction

  // the cycle in which the request's REQ credit came back, or the cycle it arrived if none has
  function automatic longint picked_at(int p, int rtag, longint arrived);
    int index;
    if (!arrival_of[p].exists(rtag)) return arrived;
    index = arrival_of[p][rtag];
    if (pick_cycle[p].exists(index)) return pick_cycle[p][index];
    return arrived;
  endfunction

  // The home gives a timed-out socket up from the edge before irq_error is first sampled high, so an
  // answer from a silenced socket on or after that edge may have been dropped. Until the test reports
  // the loss, that timeout cannot be told from another error.
  function automatic logic [NUM_PORTS-1:0] late_answers(htx_t r);
    logic [NUM_PORTS-1:0] late;
    late = r.answered_late;
    for (int q = 0; q < NUM_PORTS; q++)
      if (r.answered[q] && timeout_suspect[q] && irq_rose_at >= 0 && r.answered_at[q] >= irq_rose_at - 1)
        late[q] = 1'b1;
    return late & r.probed;
  endfunction

  // an answer taken when the home may already have given its socket up, which irq_error does not show
  // because the log already held an error
  function automatic void answer_maybe_dropped(int h, int p);
    if (!htx[h].answered[p] || htx[h].answered_at[p] < timeout_from[p]) return;
    htx[h].answered_late[p] = 1'b1;
    if (htx[h].requester >= 0 && !(home_poison.exists(longint'(htx[h].line)) && home_poison[longint'(htx[h].line)]))
      home_poison_free[longint'(htx[h].line)] = 1;
  endfunction

  // an answer taken before the test reported a timeout, from a socket the home had already given up
  function automatic void answer_dropped(int h, int p);
    if (!htx[h].answered[p] || htx[h].answered_at[p] <= lost_at[p]) return;
    trace(htx[h].line, $sformatf("answer of htag %0d from port %0d at %0d dropped by the timeout", h, p,
                                 htx[h].answered_at[p]));
    // a read already answered was predicted with the answer, so its line's copy is no longer known
    if (htx[h].requester >= 0 && !(home_poison.exists(longint'(htx[h].line)) && home_poison[longint'(htx[h].line)]))
      home_poison_free[longint'(htx[h].line)] = 1;
    htx[h].answered[p] = 1'b0;
    htx[h].answered_late[p] = 1'b0;
    htx[h].kept[p] = 1'b0;
    htx[h].kept_owner[p] = 1'b0;
    htx[h].dirty_from[p] = 1'b0;
    htx[h].dirty = htx[h].dirty_from != 0;
    htx[h].dirty_released = (htx[h].dirty_from & ~htx[h].kept) != 0;
  endfunction

  // A socket lost while the transaction still counted it as a probe target, and that had not answered
  // before the loss. A probe seen on its port makes the poison certain. With none seen, the probe may
  // have been chosen after the loss or not at all, so either status is correct. That window opens at
  // the loss and closes at the fall of reconfig_busy that ends the socket's removal: a request picked
  // from its REQ buffer after that fall no longer counts the socket. A timeout opens it when irq_error
  // rises, since no port names the socket.
  function automatic void lost_targets(int p, outst_t o, htx_t r, longint picked, output bit certain,
                                       output bit possible);
    certain = 0;
    possible = 0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      bit lost;
      if (!port_active[q] || r.answered[q]) continue;
      if (q == p && cache_read(o.req.opc)) continue;
      if (r.probed[q]) begin
        certain = 1;
        continue;
      end
      lost = lost_at[q] >= 0 && (gone_at[q] < 0 || picked < gone_at[q]);
      // an enabled socket is left unprobed only when it was lost, here by a timeout not yet reported
      if (lost || (socket_enabled[q] && !socket_leaving[q] && irq_rose_at >= 0)) possible = 1;
    end
  endfunction

  // A transaction probed by broadcast chooses its targets when it reaches the head of its line, which its
  // first memory read or probe shows, so a socket lost after that owes it an answer though no probe was
  // seen. A socket whose removal had begun may already have been held, and a timeout that the ports did
  // not show has no known cycle. A record begun more than 4 cycles before the request's REQ credit came
  // back is an earlier transaction's on a reused htag.
  function automatic bit targeted_before_loss(int p, outst_t o, htx_t r, longint picked);
    if (!r.broadcast || r.looked_up_at < picked - 4) return 0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (!port_active[q] || r.answered[q] || (q == p && cache_read(o.req.opc))) continue;
      if (lost_at[q] >= 0 && !loss_blurred[q] && !leaving_at_loss[q] && r.looked_up_at < lost_at[q]) return 1;
    end
    return 0;
  endfunction

  function automatic bit owner_answered_before_loss(htx_t r);
    for (int q = 0; q < NUM_PORTS; q++)
      if (r.owner_probed[q] && r.answered[q] && lost_at[q] >= 0 && r.answered_at[q] <= lost_at[q]) return 1;
    return 0;
  endfunction

  // Outside directed mode (broadcast, warm-up, or a lookup that found an uncorrectable error) a read is
  // poisoned when a lost socket among its targets had not answered it before the loss. In directed mode
  // it is poisoned when its probe to the line's owner went unanswered, and the home's copy of a line that
  // a lost socket owned is poisoned from the loss. A dirty answer from another socket clears the poison
  // in both modes.
  function automatic status_pred_t predict_status_of(int p, outst_t o, int h);
    status_pred_t s;
    htx_t r;
    bit have;
    bit certain;
    bit possible;
    bit owner_lost;
    bit copy_poisoned;
    certain = 0;
    possible = 0;
    owner_lost = 0;
    // A record begun before the request was sent is an earlier transaction's, left on an htag that this
    // one took without a memory read or a probe of its own. This is needed beside the drop in
    // htx_answered for a record that no response claimed, such as an eviction's, whose answers that
    // drop cannot tell from the new transaction's.
    have = htx.exists(h) && htx[h].line == o.line && htx[h].looked_up_at >= o.sent_at;
    if (have) begin
      r = htx[h];
      lost_targets(p, o, r, picked_at(p, int'(o.req.rtag), o.sent_at), certain, possible);
      if (targeted_before_loss(p, o, r, picked_at(p, int'(o.req.rtag), o.sent_at))) certain = 1;
      for (int q = 0; q < NUM_PORTS; q++) if (r.probed[q] && !r.answered[q] && r.owner_probed[q]) owner_lost = 1;
    end
    copy_poisoned = home_copy_poisoned(o.line, h);

    // A directed read that took the answer of the line's owner before the owner was lost returns what
    // its own memory read gave, because the loss poisons the home's copy only for later transactions.
    if (copy_poisoned && have && r.lookup == LOOKUP_DIRECTED && r.read_seen && owner_answered_before_loss(r))
      copy_poisoned = r.read_poisoned;

    s.may_poison = 0;
    s.may_ok = 1;
    s.why = "clean line";
    if (copy_poisoned) s.why = "the home's copy is poisoned";
    else if (have && r.lookup == LOOKUP_OUTSIDE && certain) s.why = "a lost probe target owed an answer";
    else if (have && r.lookup == LOOKUP_DIRECTED && owner_lost) s.why = "the lost owner owed an answer";
    if (s.why != "clean line") begin
      s.may_poison = 1;
      s.may_ok = 0;
    end
    if (copy_poisoned && lost_writeback_pick.exists(longint'(o.line)) &&
        picked_at(p, int'(o.req.rtag), o.sent_at) <= lost_writeback_pick[longint'(o.line)] + 1) begin
      s.may_ok = 1;
      s.why = "a lost write-back may be ordered after the read";
    end

    // either status where the specification leaves it free, or where the testbench does not know the mode
    if (!s.may_poison && home_poison_free.exists(longint'(o.line))) begin
      s.may_poison = 1;
      s.why = "the home's copy may be poisoned";
    end
    if (!s.may_poison && lost_read_early(longint'(o.line), picked_at(p, int'(o.req.rtag), o.sent_at))) begin
      s.may_poison = 1;
      s.why = "a lost socket's read of the line may be ordered first";
    end
    if (have && !s.may_poison) begin
      if (r.lookup == LOOKUP_OUTSIDE && possible) s.why = "a lost socket may still have been a target";
      if (r.lookup == LOOKUP_UNKNOWN && (certain || possible || owner_lost)) s.why = "the lookup mode is not known";
      if (s.why != "clean line") s.may_poison = 1;
    end

    if (have && late_answers(r) != 0) begin
      s.may_poison = 1;
      s.why = "an answer came after a timeout not yet reported";
    end

    if (have && r.dirty) begin
      s.may_poison = late_answers(r) != 0;
      s.may_ok = 1;
      s.why = "dirty probe data";
    end
    if (have && r.poisoned_data && !r.dirty) begin
      s.may_poison = 1;
      s.may_ok = 0;
      s.why = "poisoned probe data";
    end
    if (o.expect_poison) begin
      s.may_poison = 1;
      s.may_ok = 0;
      s.why = "expected by the test";
    end
    return s;
  endfunction

  // A record that may be a lost read's as well as this request's is judged both ways.
  function automatic status_pred_t predict_status(int p, outst_t o, int h);
    status_pred_t s;
    status_pred_t other;
    htx_t saved;
    s = predict_status_of(p, o, h);
    if (!htx.exists(h) || htx[h].line != o.line || !htx[h].owner_unsure) return s;
    saved = htx[h];
    htx_drop_answers(h, saved.claimed_at);
    other = predict_status_of(p, o, h);
    htx[h] = saved;
    if ((other.may_ok && !s.may_ok) || (other.may_poison && !s.may_poison))
      s.why = $sformatf("%s, or %s if the record was a lost read's", s.why, other.why);
    s.may_ok |= other.may_ok;
    s.may_poison |= other.may_poison;
    return s;
  endfunction

  // a response that the home sent: every field is predicted here
  function automatic void home_rsp_out(int p, logic [RSP_HDR_W-1:0] hdr, line_t data);
    rsp_msg_t m;
    outst_t o;
    string where;
    line_t expect_data;
    logic [2:0] own;
    bit strict_mode;
    status_pred_t pred;
    longint picked;
    logic [NUM_PORTS-1:0] late;
    m = unpack_rsp(hdr);
    stat_rsp_out++;
    if (!outst[p].exists(int'(m.rtag))) begin
      tb_error($sformatf("port %0d: %s rtag %0d htag %0d matches no outstanding request", p,
                         rsp_name(m.opc), m.rtag, m.htag));
      return;
    end
    // a read that met the start of a removal may be refused
    if (outst[p][int'(m.rtag)].maybe_error && m.status == STS_ERROR) outst[p][int'(m.rtag)].expect_error = 1;
    o = outst[p][int'(m.rtag)];
    where = where_of(p, m, o);
    picked = picked_at(p, int'(o.req.rtag), o.sent_at);
    // a request that overlapped a mode change may be served under either mode
    strict_mode = !mode_uncertain && o.mode_epoch == mode_epoch;
    trace(o.line, $sformatf("home sends %s status %0d", where, m.status));
    own = cache_state(p, o.line);

    // decode errors
    if (o.expect_error) begin
      if (m.status != STS_ERROR) tb_error($sformatf("%s: status %0d, expected ERROR", where, m.status));
      if (m.opc == RSP_PULL) tb_error($sformatf("%s: data pulled for a request with a decode error", where));
      if (m.opc == RSP_DATA && data !== '0) tb_error($sformatf("%s: error response carries nonzero data", where));
      if (m.opc == RSP_DATA && m.state != CST_I) tb_error($sformatf("%s: error response grants %s", where, cst_name(m.state)));
      if (m.opc == RSP_DATA && !(o.req.opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE, REQ_NC_READ, REQ_ATOMIC}))
        tb_error($sformatf("%s: DATA not expected", where));
      if (m.opc == RSP_DONE && !(o.req.opc inside {REQ_WRITEBACK, REQ_EVICT_CLEAN, REQ_NC_WRITE, REQ_FLUSH, REQ_FENCE}))
        tb_error($sformatf("%s: DONE not expected", where));
      if (m.opc == RSP_DONE && o.req.opc == REQ_NC_WRITE && o.req.posted)
        tb_error($sformatf("%s: response to a posted write with a decode error", where));
      return;
    end

    case (m.opc)
      RSP_DATA: begin
        if (!(o.req.opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE, REQ_NC_READ, REQ_ATOMIC}))
          tb_error($sformatf("%s: DATA not expected", where));
        if (o.req.opc == REQ_ATOMIC && !o.wrote)
          tb_error($sformatf("%s: atomic answered before its operands arrived", where));
        if (!m.has_data) tb_error($sformatf("%s: DATA without payload", where));

        // status
        htx_answered(p, o, int'(m.htag), m.state);
        if (htx.exists(int'(m.htag)) && htx[int'(m.htag)].line == o.line) htx[int'(m.htag)].final_at = cycle;
        pred = predict_status(p, o, int'(m.htag));
        if (pred.may_ok && pred.may_poison) stat_status_free++;
        else if (pred.may_poison) stat_status_poison++;
        if (!((m.status == STS_OK && pred.may_ok) || (m.status == STS_POISON && pred.may_poison)))
          tb_error($sformatf("%s: status %0d, expected %s (%s)", where, m.status,
                             pred.may_poison ? "POISON" : "OK", pred.why == "" ? "clean line" : pred.why));
        else if (m.status == STS_POISON && m.state != CST_M && !owner_left(p, o, int'(m.htag))) begin
          // If that answer was taken, the read is poisoned by its data and writes nothing, so the
          // home's copy is left free.
          if (owner_left(p, o, int'(m.htag), 1) && !home_copy_poisoned(o.line, -1)) begin
            home_poison[longint'(o.line)] = 0;
            home_poison_free[longint'(o.line)] = 1;
          end else set_home_poison(longint'(o.line), 1, picked);
        end
        else if (m.status == STS_OK && home_poison_free.exists(longint'(o.line)))
          set_home_poison(longint'(o.line), 0, picked);
        if (m.status == STS_OK && m.state != CST_M && htx.exists(int'(m.htag)) && htx[int'(m.htag)].line == o.line &&
            htx[int'(m.htag)].dirty_released)
          set_home_poison(longint'(o.line), 0, picked);

        // granted state
        case (o.req.opc)
          REQ_RD_SHARED: begin
            // a holder whose answer the home may have dropped counts as answering I, which allows E
            late = '0;
            if (htx.exists(int'(m.htag)) && htx[int'(m.htag)].line == o.line) late = late_answers(htx[int'(m.htag)]);
            if (other_holder_except(p, o.line, late) || lost_kept(p, o.line, int'(m.htag))) begin
              if (m.state != CST_S)
                tb_error($sformatf("%s: granted %s while another socket holds the line", where,
                                   cst_name(m.state)));
            end else if (!other_holder(p, o.line) && !other_evicting(p, o.line) && strict_mode &&
                       !lost_listed(p, o.line, picked_at(p, int'(o.req.rtag), o.sent_at))) begin
              if (m.state != CST_E)
                tb_error($sformatf("%s: granted %s, expected E (no other holder)", where, cst_name(m.state)));
            end else if (!(m.state inside {CST_S, CST_E}))
              tb_error($sformatf("%s: granted %s", where, cst_name(m.state)));
          end
          REQ_RD_EXCL, REQ_UPGRADE:
            if (m.state != CST_M) tb_error($sformatf("%s: granted %s, expected M", where, cst_name(m.state)));
          default:
            if (m.state != CST_I) tb_error($sformatf("%s: state %s, expected I", where, cst_name(m.state)));
        endcase

        // upgrade of a copy still held in directed mode
        if (o.req.opc == REQ_UPGRADE && own != CST_I && ref_mode == MODE_DIRECTED && strict_mode)
          tb_error($sformatf("%s: DATA for an upgrade whose copy is still held, expected UPG_GRANT", where));

        read_value[p][longint'(o.line)] = data;
        read_status[p][longint'(o.line)] = m.status;

        // data in the line's serialization order
        if (o.req.opc == REQ_ATOMIC) expect_data = o.old_line;
        else expect_data = golden_get(o.line);
        if (m.status == STS_POISON) begin
          unknown_bytes[o.line] = '1;
        end else if (o.req.opc == REQ_UPGRADE && own != CST_I) begin
          // the requester keeps its own copy, so the payload is not used
        end else if (o.req.opc == REQ_ATOMIC ? !o.old_valid : unknown_of(o.line) == '1) begin
          // the line lost its value in a reset of the home; it is known again once written
        end else begin
          stat_reads_checked++;
          // an E or M holder keeps writing through a non-coherent read of its line
          if (o.req.opc == REQ_NC_READ && held_since(o.line, data, o.issued)) begin
          end else if (!same_known(o.line, data, expect_data)) begin
            tb_error($sformatf("%s: data differs from the last value written", where));
            $display("  expected %h", expect_data);
            $display("  seen     %h", data);
          end
        end
      end

      RSP_UPG_GRANT: begin
        htx_answered(p, o, int'(m.htag), CST_M);
        if (htx.exists(int'(m.htag)) && htx[int'(m.htag)].line == o.line) htx[int'(m.htag)].final_at = cycle;
        if (o.req.opc != REQ_UPGRADE) tb_error($sformatf("%s: UPG_GRANT not expected", where));
        else if (own == CST_I)
          tb_error($sformatf("%s: UPG_GRANT to a socket whose copy was invalidated", where));
        else if (ref_mode != MODE_DIRECTED && strict_mode)
          tb_error($sformatf("%s: UPG_GRANT outside directed mode", where));
        if (m.status != STS_OK) tb_error($sformatf("%s: status %0d", where, m.status));
      end

      RSP_PULL: begin
        htx_answered(p, o, int'(m.htag), CST_I);
        if (!(o.req.opc inside {REQ_WRITEBACK, REQ_NC_WRITE, REQ_ATOMIC}))
          tb_error($sformatf("%s: PULL not expected", where));
        else if (o.pulled) tb_error($sformatf("%s: second PULL", where));
        outst[p][int'(m.rtag)].pulled = 1;
        pull_map[p][int'(m.htag)] = int'(m.rtag);
        if (o.req.opc == REQ_NC_WRITE && o.req.posted) order_pull(p, int'(m.rtag), where);
      end

      RSP_DONE: begin
        case (o.req.opc)
          REQ_WRITEBACK, REQ_NC_WRITE:
            if (!o.wrote) tb_error($sformatf("%s: DONE before the write data", where));
          REQ_EVICT_CLEAN, REQ_FLUSH, REQ_FENCE: ;
          default: tb_error($sformatf("%s: DONE not expected", where));
        endcase
        if (o.req.opc == REQ_NC_WRITE && o.req.posted) tb_error($sformatf("%s: DONE for a posted write", where));
        if (m.status != STS_OK) tb_error($sformatf("%s: status %0d", where, m.status));
        if (o.req.opc inside {REQ_FENCE, REQ_FLUSH}) order_done(p, int'(m.rtag), o.req.opc, where);
      end

      default: tb_error($sformatf("%s: opcode not sent by the home", where));
    endcase
  endfunction

  // a response that the home received
  function automatic void home_rsp_in(int p, logic [RSP_HDR_W-1:0] hdr, line_t data, mask_t mask);
    rsp_msg_t m;
    int r;
    outst_t o;
    longint picked;
    m = unpack_rsp(hdr);
    if (m.opc != RSP_WR_DATA) return;
    if (pull_map[p].exists(int'(m.htag)) && outst[p].exists(pull_map[p][int'(m.htag)]))
      trace(outst[p][pull_map[p][int'(m.htag)]].line, $sformatf("home receives WR_DATA cancel %0d full %0d from port %0d", m.cancel, outst[p][pull_map[p][int'(m.htag)]].req.full, p));
    if (!pull_map[p].exists(int'(m.htag))) begin
      tb_error($sformatf("port %0d: WR_DATA htag %0d without a PULL", p, m.htag));
      return;
    end
    r = pull_map[p][int'(m.htag)];
    pull_map[p].delete(int'(m.htag));
    if (!outst[p].exists(r)) return;
    o = outst[p][r];
    picked = picked_at(p, r, o.sent_at);
    outst[p][r].wrote = 1;
    if (o.req.opc == REQ_NC_WRITE && o.req.posted) order_wrote(p, r);
    case (o.req.opc)
      REQ_WRITEBACK: begin
        if (!m.cancel && !same_known(o.line, data, golden_get(o.line)))
          tb_error($sformatf("port %0d: write-back of line %h is not the line's last value", p, o.line));
        if (!m.cancel) set_home_poison(longint'(o.line), m.status == STS_POISON, picked);
      end
      REQ_NC_WRITE: begin
        bit own_record;
        logic [NUM_PORTS-1:0] sure_dirty;
        own_record = htx.exists(int'(m.htag)) && htx[int'(m.htag)].line == o.line;
        sure_dirty = own_record ? htx[int'(m.htag)].dirty_from & ~late_answers(htx[int'(m.htag)]) : '0;

        // a write merged onto dirty probe data, or over the whole line, leaves no older poison
        if (o.req.full || sure_dirty != '0) set_home_poison(longint'(o.line), m.status == STS_POISON, picked);
        else if (own_record && htx[int'(m.htag)].dirty) begin
          // The home may have dropped every dirty answer after a timeout that the ports did not show, and
          // then merges onto the line that the lost owner left poisoned, so either outcome is allowed.
          if (m.status == STS_POISON) set_home_poison(longint'(o.line), 1, picked);
          else begin
            home_poison[longint'(o.line)] = 0;
            home_poison_free[longint'(o.line)] = 1;
          end
        end else begin
          bit certain;
          bit possible;
          bit was_free;
          was_free = home_poison_free.exists(longint'(o.line));
          write_loss(p, o, int'(m.htag), certain, possible);
          if (m.status == STS_POISON || o.expect_poison || home_copy_poisoned(o.line, -1) || certain ||
              (htx.exists(int'(m.htag)) && htx[int'(m.htag)].line == o.line && htx[int'(m.htag)].poisoned_data))
            set_home_poison(longint'(o.line), 1, picked);
          else if (was_free || possible) home_poison_free[longint'(o.line)] = 1;
          else set_home_poison(longint'(o.line), 0, picked);
          if (htx.exists(int'(m.htag)) && htx[int'(m.htag)].line == o.line) htx[int'(m.htag)].partial_write = 1;
        end
        golden_set(o.line, merge_line(golden_get(o.line), data, o.req.full ? '1 : mask), o.req.full ? '1 : mask);
      end
      REQ_ATOMIC: begin
        outst[p][r].old_line = golden_get(o.line);
        outst[p][r].old_valid = !is_unknown(o.line);
        golden_set(o.line, atomic_apply(golden_get(o.line), data, o.req.addr, o.req.aop, o.req.asize), '0);
        atomic_unknown(o.line, o.req.addr, o.req.aop, o.req.asize);
      end
      default: ;
    endcase
    if (o.req.opc inside {REQ_NC_WRITE, REQ_ATOMIC}) touch(o.line, "home write");
  endfunction

  // a reset of the home alone: lines whose data was inside the home become unknown
  function automatic bit dirty_in_socket(longint l);
    for (int p = 0; p < NUM_PORTS; p++)
      if (cache_state(p, l) inside {CST_M, CST_O} || (wbbuf[p].exists(l) && !wbbuf[p][l].given)) return 1;
    return 0;
  endfunction

  function automatic void home_reset();
    bit lost[longint];
    int keys[$];
    longint lines[$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      outst_keys(p, keys);
      foreach (keys[k])
        if (!(outst[p][keys[k]].req.opc inside {REQ_FLUSH, REQ_FENCE})) lost[longint'(outst[p][keys[k]].line)] = 1;
      wbbuf_keys(p, lines);
      foreach (lines[k]) if (wbbuf[p][lines[k]].given) lost[lines[k]] = 1;
    end
    foreach (golden[l]) if (!dirty_in_socket(l) && mem_read(sys_to_local(l)) !== golden[l]) lost[l] = 1;
    foreach (lost[l])
      if (!dirty_in_socket(l)) begin
        unknown_bytes[l] = '1;
        trace(lineaddr_t'(l), "value lost in the reset");
      end
    grants_forget();
    order_reset();
    poison_forget();
    for (int p = 0; p < NUM_PORTS; p++) begin
      outst[p].delete();
      pull_map[p].delete();
      grants_refused_after[p] = -1;
      wbbuf_keys(p, lines);
      foreach (lines[k]) if (wbbuf[p][lines[k]].given) wbbuf[p].delete(lines[k]);
    end
  endfunction

  // memory must hold every line that no socket holds dirty
  // A line written poisoned has no value to compare, because every later read of it returns
  // STS_POISON, so its data is skipped where the model expected or allowed that poison.
  function automatic void final_check();
    int checked;
    int bad;
    int poisoned;
    checked = 0;
    bad = 0;
    poisoned = 0;
    foreach (golden[l]) begin
      bit dirty_held;
      bit poison_ok;
      longint local_line;
      dirty_held = 0;
      for (int p = 0; p < NUM_PORTS; p++)
        if (cache_state(p, l) inside {CST_M, CST_O} || wbbuf[p].exists(l)) dirty_held = 1;
      if (dirty_held || unknown_of(l) == '1) continue;
      checked++;
      local_line = sys_to_local(lineaddr_t'(l));
      poison_ok = (home_poison.exists(l) && home_poison[l]) || home_poison_free.exists(l);
      if (mem_poison.exists(local_line) && poison_ok) begin
        poisoned++;
        trace(lineaddr_t'(l), "written poisoned, data not compared");
      end else if (!same_known(l, mem_read(local_line), golden[l])) begin
        bad++;
        tb_error($sformatf("memory holds a stale value for line %h", l));
        $display("  expected %h", golden[l]);
        $display("  memory   %h, poisoned %0d", mem_read(local_line), mem_poison.exists(local_line));
      end
      check_line(l, "end of test");
    end
    $display("%0d memory check: %0d lines compared, %0d stale, %0d written poisoned", cycle, checked, bad, poisoned);
  endfunction

  function automatic void reset_model();
    golden.delete();
    unknown_bytes.delete();
    unchecked.delete();
    history.delete();
    mem_store.delete();
    mem_poison.delete();
    mem_rresp.delete();
    poison_forget();
    for (int p = 0; p < NUM_PORTS; p++) begin
      caches[p].delete();
      wbbuf[p].delete();
      outst[p].delete();
      pull_map[p].delete();
      port_socket[p] = p;
      socket_enabled[p] = 1;
      socket_leaving[p] = 0;
      grants_refused_after[p] = -1;
      stat_req_in_port[p] = 0;
      stat_prb_port[p] = 0;
    end
    grants_forget();
    order_reset();
    stat_order_pulls = 0;
    stat_order_done = 0;
    stat_req_in = 0;
    stat_prb_out = 0;
    stat_rsp_out = 0;
    stat_reads_checked = 0;
    stat_status_poison = 0;
    stat_status_free = 0;
    stat_ar = 0;
    stat_aw = 0;
    lat_samples = 0;
    lat_max = 0;
    lat_sum = 0;
    lat_armed = 0;
  endfunction

  // The newest transaction seen on a line, or -1.
  function automatic int htx_of_line(lineaddr_t line);
    int h;
    int found;
    longint at;
    found = -1;
    at = -1;
    if (htx.first(h))
      do
        if (htx[h].line == line && htx[h].looked_up_at > at) begin
          found = h;
          at = htx[h].looked_up_at;
        end
      while (htx.next(h));
    return found;
  endfunction

  // An upgrade looked up outside directed mode whose requester is lost before its RSP_COMP_ACK has arrived
  // writes its line poisoned, or unpoisoned with another socket's dirty answer, which may still come.
  function automatic void upgrade_requester_lost(int h);
    if (htx[h].lookup != LOOKUP_OUTSIDE || htx[h].requester_lost) return;
    htx[h].requester_lost = 1;
    set_home_poison(longint'(htx[h].line), !htx[h].dirty);
  endfunction

  // a directed-mode lookup that found an uncorrectable error was probed by broadcast; the test names
  // its line from the error log
  function automatic void uerr_lookup(lineaddr_t line);
    int h;
    h = htx_of_line(line);
    if (h >= 0) htx[h].lookup = LOOKUP_OUTSIDE;
  endfunction

  // a read of the lost socket on the line that the home has not answered, sent by the lookup of the
  // transaction seen probing the line, which may then be its own
  function automatic bit read_pending(int p, lineaddr_t line, longint looked_up_at);
    int keys[$];
    outst_keys(p, keys);
    foreach (keys[k])
      if (outst[p][keys[k]].line == line && outst[p][keys[k]].sent && outst[p][keys[k]].sent_at <= looked_up_at &&
          outst[p][keys[k]].req.opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE, REQ_NC_READ})
        return 1;
    return 0;
  endfunction

  // a read of the lost socket that the record may be the lookup of, which a cache read that the record
  // probed cannot be
  function automatic bit own_read_fits(int p, htx_t r);
    int keys[$];
    outst_keys(p, keys);
    foreach (keys[k])
      if ((cache_read(outst[p][keys[k]].req.opc) || outst[p][keys[k]].req.opc == REQ_NC_READ) &&
          record_fits(p, outst[p][keys[k]], r))
        return 1;
    return 0;
  endfunction

  // the lost socket's own NC_READ of the line, or with nc clear its cache read, sent by the transaction's
  // lookup
  function automatic bit own_read_pending(int p, lineaddr_t line, longint looked_up_at, bit nc);
    int keys[$];
    outst_keys(p, keys);
    foreach (keys[k])
      if (outst[p][keys[k]].line == line && outst[p][keys[k]].sent && outst[p][keys[k]].sent_at <= looked_up_at &&
          (nc ? outst[p][keys[k]].req.opc == REQ_NC_READ : cache_read(outst[p][keys[k]].req.opc)))
        return 1;
    return 0;
  endfunction

  // a request of a port other than p on the line, to which a record without a requester may belong
  function automatic bit other_request(int p, lineaddr_t line);
    int keys[$];
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == p) continue;
      outst_keys(q, keys);
      foreach (keys[k])
        if (outst[q][keys[k]].line == line && outst[q][keys[k]].sent &&
            !(outst[q][keys[k]].req.opc inside {REQ_FLUSH, REQ_FENCE}))
          return 1;
    end
    return 0;
  endfunction

  // a non-coherent write or atomic of the lost socket on the line that was not performed, sent by the
  // transaction's lookup
  function automatic bit write_pending(int p, lineaddr_t line, longint looked_up_at);
    int keys[$];
    outst_keys(p, keys);
    foreach (keys[k])
      if (outst[p][keys[k]].line == line && outst[p][keys[k]].sent && !outst[p][keys[k]].wrote &&
          outst[p][keys[k]].req.opc inside {REQ_NC_WRITE, REQ_ATOMIC} && outst[p][keys[k]].sent_at <= looked_up_at)
        return 1;
    return 0;
  endfunction

  // A transaction outside directed mode that a lost socket owed an answer poisons its line even when its
  // own requester is lost too, because the owing socket may have held the line dirty. With the requester
  // gone no answer will show it, so the home's copy is marked here. A lost socket's own write probes the
  // socket as well, and that probe may still wait for a credit at the loss. It is owed all the same once
  // the write's transaction was seen before the loss and no other request on the line can own the record.
  // Otherwise the write may wait behind another transaction and choose its targets after the hold, so
  // the line's poison is left free. A lost socket's own NC_READ probes the socket in the same way. A read
  // whose probe another socket answered keeping the line in E, M or O writes nothing. With later set, the
  // home has not yet sampled the link low, so the decision waits for the answers that the fall lets in.
  function automatic void owed_without_requester(int h, int p, bit later);
    htx_t r;
    bit writer;
    bit reader;
    loss_owed_t w;
    r = htx[h];
    if (r.lookup != LOOKUP_OUTSIDE || r.dirty) return;
    writer = r.requester < 0 && write_pending(p, r.line, r.looked_up_at);
    if (r.requester < 0 ? !(own_read_fits(p, r) || writer) : !(r.requester == p || lost_at[r.requester] >= 0))
      return;
    // a record with no probe yet is the NC_READ's when the socket has no cache read of the line
    reader = (r.requester < 0 || r.requester == p) && !writer &&
        own_read_pending(p, r.line, r.looked_up_at, 1) &&
        (r.probed != '0 ? r.probe_opc == PRB_READ : !own_read_pending(p, r.line, r.looked_up_at, 0));
    w.h = h;
    w.port = p;
    w.line = r.line;
    w.looked_up_at = r.looked_up_at;
    w.writer = writer;
    w.reader = reader;
    w.read_pending = read_pending(p, r.line, r.looked_up_at);
    if (later) loss_owed.push_back(w);
    else owed_decide(w);
  endfunction

  function automatic void owed_decide(loss_owed_t w);
    htx_t r;
    bit owed;
    bit writer;
    bit reader;
    int h;
    int p;
    h = w.h;
    p = w.port;
    if (!htx.exists(h) || htx[h].line != w.line || htx[h].looked_up_at != w.looked_up_at || htx[h].dirty) return;
    r = htx[h];
    writer = w.writer;
    reader = w.reader;
    owed = 0;
    for (int q = 0; q < NUM_PORTS; q++)
      if (r.probed[q] && !r.answered[q] && (q == p || lost_at[q] >= 0)) owed = 1;
    if (writer && !r.answered[p] && !loss_blurred[p] && r.looked_up_at < lost_at[p] && !w.read_pending &&
        !other_request(p, r.line))
      owed = 1;
    if (reader && !r.answered[p] && !loss_blurred[p] && r.looked_up_at < lost_at[p] && !other_request(p, r.line))
      owed = 1;
    if (!writer && (r.answered & r.kept_owner) != '0) begin
      owed = 0;
      reader = 0;
    end
    // a live socket's dirty answer that comes after the loss is still written, unpoisoned
    if (owed) begin
      set_home_poison(longint'(r.line), 1);
      if (!writer) htx[h].requester_lost = 1;
    end else if ((writer || reader) && !r.answered[p] &&
                 !(home_poison.exists(longint'(r.line)) && home_poison[longint'(r.line)]))
      home_poison_free[longint'(r.line)] = 1;
  endfunction

  // Outside directed mode a socket's own NC_WRITE or ATOMIC probes the socket as well, so the lost
  // socket owes that answer unless it answered first or another socket gave dirty data. Until the write's
  // transaction is seen the ports do not show whether it chose its targets before the hold, so the poison
  // is left free here and settled by owed_without_requester.
  function automatic bit own_write_owed(int p, outst_t o);
    int h;
    h = htx_of_line(o.line);
    if (h >= 0 && htx[h].looked_up_at >= o.sent_at && htx[h].requester < 0)
      return !(htx[h].lookup == LOOKUP_DIRECTED || htx[h].answered[p] || htx[h].dirty);
    return lookup_now() != LOOKUP_DIRECTED;
  endfunction

  function automatic void poison_forget();
    htx.delete();
    home_poison.delete();
    home_poison_free.delete();
    lost_read_at.delete();
    lost_writes.delete();
    lost_writeback_pick.delete();
    warmup_running = 0;
    uerr_epoch = -1;
    irq_rose_at = -1;
    irq_rise_other = 0;
    poison_beat_at = -1;
    busy_fell_at = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lost_at[p] = -1;
      gone_at[p] = -1;
      timeout_from[p] = -1;
      link_fall_seen[p] = 0;
      lost_held[p].delete();
      timeout_suspect[p] = 0;
      arrival_of[p].delete();
      pick_cycle[p].delete();
      served_at[p].delete();
      loss_settle_at[p] = -1;
    end
    loss_picks.delete();
    loss_owed.delete();
    loss_upgrades.delete();
    lost_reads_waiting.delete();
  endfunction

  // The home drops the response of a cache read picked before the loss, so the record of the latest
  // lookup on its line gets no requester, and a later request that takes over its htag without a
  // memory read would be predicted from the dirty answers the lost read took. The record is given
  // the lost read as requester, so that those answers are dropped as for any other takeover.
  // A record whose probes do not fit the read is another request's. One that fits another waiting
  // request as well, such as a read whose probe to the lost socket still waited for a credit, is
  // settled by the response that uses it. A read that may have been dropped claims no record, and its
  // lookup, if one comes, shows that it was picked.
  function automatic void lost_read_record(int p, int rtag, outst_t o, bit picked);
    int h;
    bit fits;
    bit known;
    longint line;
    lost_read_t w;
    line = longint'(o.line);
    h = htx_of_line(o.line);
    fits = h >= 0 && htx[h].requester < 0 && record_fits(p, o, htx[h]);

    // a read whose own lookup may still come
    known = 0;
    if (lost_reads_waiting.exists(line))
      for (int i = 0; i < lost_reads_waiting[line].size(); i++)
        if (lost_reads_waiting[line][i].port == p && lost_reads_waiting[line][i].rtag == rtag) known = 1;
    if (!known && (!fits || record_contested(p, htx[h]))) begin
      w.port = p;
      w.rtag = rtag;
      w.req = o;
      lost_reads_waiting[line].push_back(w);
    end
    if (!picked || !fits) return;
    if (record_contested(p, htx[h])) begin
      htx[h].claimed_at = cycle;
      htx[h].claimed_by = p;
    end else begin
      htx[h].requester = p;
      htx[h].requester_rtag = rtag;
      htx[h].answered_cycle = cycle;
    end
  endfunction

  // A record that gets its first data answer after the loss may be the lookup of a waiting lost read:
  // 1 when it is, and the record takes the read as its lost requester, 2 when another request may own
  // it as well, 0 when it is not.
  function automatic int lost_read_lookup(int h);
    longint line;
    line = longint'(htx[h].line);
    if (!lost_reads_waiting.exists(line) || htx[h].requester >= 0 || htx[h].requester_lost) return 0;
    for (int i = 0; i < lost_reads_waiting[line].size(); i++) begin
      lost_read_t w;
      w = lost_reads_waiting[line][i];
      if (!record_fits(w.port, w.req, htx[h])) continue;
      if (record_contested(w.port, htx[h])) return 2;
      htx[h].requester = w.port;
      htx[h].requester_rtag = w.rtag;
      htx[h].answered_cycle = cycle;
      htx[h].requester_lost = 1;
      trace(htx[h].line, $sformatf("htag %0d is the lookup of lost port %0d's %s", h, w.port, req_name(w.req.req.opc)));
      lost_reads_waiting[line].delete(i);
      if (lost_reads_waiting[line].size() == 0) lost_reads_waiting.delete(line);
      return 1;
    end
    return 0;
  endfunction

  function automatic void loss_pick_settle(loss_pick_t w);
    int p;
    outst_t o;
    longint line;
    p = w.port;
    o = w.req;
    line = longint'(o.line);

    // a write-back dropped from the buffer writes nothing
    if (!pick_cycle[p].exists(w.index) || pick_cycle[p][w.index] > lost_at[p] + 2) begin
      if (o.req.opc == REQ_WRITEBACK && w.freed) home_poison_free.delete(line);
      return;
    end
    if (pick_cycle[p][w.index] > lost_at[p] + 1) begin
      if (own_read(o.req.opc)) lost_read_record(p, w.rtag, o, 0);
      return;
    end
    trace(o.line, $sformatf("%s of lost port %0d left its REQ buffer before the loss", req_name(o.req.opc), p));
    case (o.req.opc)
      REQ_WRITEBACK: begin
        set_home_poison(line, 1);
        lost_writeback_pick[line] = pick_cycle[p][w.index];
      end
      REQ_EVICT_CLEAN: begin
        lost_held[p].delete(line);
        if (w.owner_evicted) lost_read_at[line] = lost_at[p];
      end
      default: lost_read_record(p, w.rtag, o, 1);
    endcase
  endfunction

  // Once the fall of a lost link has been seen and the credits up to the edge on which the loss takes
  // effect have come back, the requests kept by socket_lost are settled, and the reads it timed by its
  // assumed loss take the edge seen. The credit of a request picked on the edge that first samples the
  // link low comes back on the edge after the loss takes effect, so the settling waits for cycle lost_at
  // + 3, because this runs on the falling edge in either order with the cycle count and would otherwise
  // miss that credit.
  function automatic void loss_settle();
    longint line;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (loss_settle_at[p] < 0 || !link_fall_seen[p] || cycle < lost_at[p] + 3) continue;
      foreach (loss_picks[i]) if (loss_picks[i].port == p) loss_pick_settle(loss_picks[i]);
      for (int i = loss_picks.size() - 1; i >= 0; i--) if (loss_picks[i].port == p) loss_picks.delete(i);
      foreach (loss_owed[i]) if (loss_owed[i].port == p) owed_decide(loss_owed[i]);
      for (int i = loss_owed.size() - 1; i >= 0; i--) if (loss_owed[i].port == p) loss_owed.delete(i);
      for (int i = loss_upgrades.size() - 1; i >= 0; i--) begin
        int h;
        h = loss_upgrades[i];
        if (!htx.exists(h) || htx[h].requester != p) continue;
        if (htx[h].upgrade && !htx[h].comp_ack_seen) upgrade_requester_lost(h);
        loss_upgrades.delete(i);
      end
      if (lost_read_at.first(line))
        do if (lost_read_at[line] == loss_settle_at[p]) lost_read_at[line] = lost_at[p]; while (lost_read_at.next(line));
      loss_settle_at[p] = -1;
    end
  endfunction

  // Whether a request of a lost port left its REQ buffer before the loss: 2 when its credit came back
  // by the edge on which the loss took effect, 1 when it came back on the edge after, which a credit
  // returned a cycle late for a request picked before the loss shares with one of a dropped request, 0
  // when it was dropped. Credits of dropped requests also come back.
  function automatic int picked_before_loss(int p, int rtag, longint sure);
    int index;
    // an rtag's arrival record is left from an earlier request until the request reaches the home
    if (!outst[p].exists(rtag) || !outst[p][rtag].sent || !arrival_of[p].exists(rtag)) return 0;
    index = arrival_of[p][rtag];

    // A link loss is told to the model before the home has sampled the link low, so the next ones in
    // the buffer may still be picked. loss_settle decides them once their credits can have come back.
    if (!pick_cycle[p].exists(index))
      return cycle <= lost_at[p] + 2 && index < req_removed(p) + (lost_at[p] + 3 - cycle) ? 1 : 0;
    if (pick_cycle[p][index] <= sure) return 2;
    if (pick_cycle[p][index] <= lost_at[p] + 2) return 1;
    return 0;
  endfunction

  // A socket lost with its link or by a timeout is dropped with its cache, and its later requests get
  // error responses. A line whose value it alone held becomes unknown. With owned_poisoned set
  // (directed mode) the home's copy of every line that the filter lists it as owner of is poisoned.
  // A write-back that the home has picked from its REQ buffer is written poisoned in every mode.
  function automatic void socket_lost(int p, bit owned_poisoned, ref lineaddr_t owned[$]);
    int evicted_clean[longint];
    longint lines[$];
    int keys[$];
    longint sure;
    bit by_timeout;
    bit settle_later;
    owned.delete();
    timeout_suspect[p] = 0;

    // An irq_error rise just after a poisoned read beat may come from that read, and the timeout then
    // entered a log that already held an error, which hides the loss.
    by_timeout = irq_rose_at > 1 && irq_rose_at >= timeout_from[p] && !irq_rise_other &&
        !(poison_beat_at >= irq_rose_at - 8 && poison_beat_at <= irq_rose_at);

    // answers from a timed-out socket are dropped from the edge before irq_error is first sampled high
    if (lost_at[p] < 0) begin
      loss_blurred[p] = 0;
      leaving_at_loss[p] = socket_leaving[p];
      // The link is driven low on the next edge at the latest, and the home takes a response on the
      // first edge at which it samples the link low. port_link_fell sets the edge it sees.
      if (link_down[p]) lost_at[p] = cycle + 1;
      else if (irq_rose_at <= 1) lost_at[p] = cycle;
      else if (by_timeout) begin
        lost_at[p] = irq_rose_at - 2;
        for (int h = 0; h < TRK_N_MAX; h++) if (htx.exists(h)) answer_dropped(h, p);

        // BUSY reads 1 from a loss until the removal of the lost socket ends, so a fall of BUSY since
        // the loss, before the test reported it, ended that removal
        if (busy_fell_at > lost_at[p] + 1) gone_at[p] = busy_fell_at;
      end else begin
        lost_at[p] = cycle;
        loss_blurred[p] = 1;
        for (int h = 0; h < TRK_N_MAX; h++) if (htx.exists(h)) answer_maybe_dropped(h, p);
      end
    end
    // A request whose REQ credit came back by the edge on which the loss takes effect left its buffer
    // before the loss. Until the fall of a link is seen, only the credits seen so far are sure, and the
    // requests that may still follow are settled once their credits can have come back.
    settle_later = link_down[p] && (!link_fall_seen[p] || cycle <= lost_at[p] + 1);
    if (settle_later) sure = cycle;
    else if (link_down[p] || by_timeout) sure = lost_at[p] + 1;
    else if (timeout_from[p] >= 0) sure = timeout_from[p] - 1;
    else sure = lost_at[p];
    irq_rise_other = 0;
    timeout_from[p] = -1;
    lost_held[p].delete();
    cache_keys(p, lines);
    foreach (lines[k]) begin
      logic [2:0] s;
      lost_held[p][lines[k]] = 1;
      s = cache_state(p, lineaddr_t'(lines[k]));
      if (s inside {CST_M, CST_O}) unknown_bytes[lines[k]] = '1;
      if (owned_poisoned && s inside {CST_E, CST_M, CST_O}) begin
        owned.push_back(lineaddr_t'(lines[k]));
        unknown_bytes[lines[k]] = '1;
        set_home_poison(lines[k], 1);
      end
    end
    wbbuf_keys(p, lines);
    foreach (lines[k])
      if (!wbbuf[p][lines[k]].given) begin
        unknown_bytes[lines[k]] = '1;
        if (owned_poisoned) set_home_poison(lines[k], 1);
      end
    outst_keys(p, keys);
    foreach (keys[k]) begin
      outst_t o;
      int h;
      bit was_free;
      o = outst[p][keys[k]];
      was_free = home_poison_free.exists(longint'(o.line));
      if (o.req.opc == REQ_WRITEBACK && !o.wrote) begin
        unknown_bytes[o.line] = '1;
        // A write-back whose data a probe took writes nothing in directed mode, where its lookup does
        // not find the socket as owner. No other mode can tell, so the line is written poisoned even
        // when a probe answer already carried the data, because the cancel that a live socket would
        // send in its place never comes.
        if (!(wbbuf[p].exists(o.line) && wbbuf[p][o.line].given) || !owned_poisoned) begin
          int served;
          served = picked_before_loss(p, keys[k], sure);
          case (served)
            2: begin
              set_home_poison(longint'(o.line), 1);
              lost_writeback_pick[longint'(o.line)] = pick_cycle[p][arrival_of[p][keys[k]]];
            end
            1: if (!(home_poison.exists(longint'(o.line)) && home_poison[longint'(o.line)]))
              home_poison_free[longint'(o.line)] = 1;
            default: ;
          endcase

          // a transaction that took the data from the socket is ordered ahead of the write-back, so its
          // write of that data does not outlast the poisoned one
          if (served != 0)
            for (h = 0; h < TRK_N_MAX; h++)
              if (htx.exists(h) && htx[h].line == o.line && htx[h].dirty_from[p]) htx[h].dirty_released = 0;
        end
      end
      if (cache_read(o.req.opc)) lost_held[p][longint'(o.line)] = 1;

      // a clean eviction dropped from the REQ buffer leaves the socket listed until the removal sweep
      if (o.req.opc == REQ_EVICT_CLEAN && picked_before_loss(p, keys[k], sure) != 2)
        lost_held[p][longint'(o.line)] = 1;
      if (o.req.opc inside {REQ_NC_WRITE, REQ_ATOMIC} && !o.wrote) lost_writes[longint'(o.line)] = 1;

      // a write whose pull is cancelled writes the dirty data that its probes took before the loss
      if (o.req.opc inside {REQ_NC_WRITE, REQ_ATOMIC} && !o.wrote)
        foreach (pull_map[p][pulled])
          if (pull_map[p][pulled] == keys[k] && htx.exists(pulled) && htx[pulled].line == o.line &&
              htx[pulled].looked_up_at >= o.sent_at && htx[pulled].dirty_released && !htx[pulled].poisoned_data)
            set_home_poison(longint'(o.line), 0);

      if (o.req.opc inside {REQ_NC_WRITE, REQ_ATOMIC} && !o.wrote && o.sent && !o.expect_error &&
          picked_before_loss(p, keys[k], sure) != 0 && own_write_owed(p, o) &&
          !(home_poison.exists(longint'(o.line)) && home_poison[longint'(o.line)]))
        home_poison_free[longint'(o.line)] = 1;

      // A clean eviction of a line held in E leaves the entry naming the socket as owner until it is
      // performed, so only a transaction allocated before the loss may still find it there once the
      // eviction is known to be taken. Without its credit back, it may be taken in the two cycles before
      // the loss takes effect or dropped, which leaves the socket named until the removal sweep.
      if (owned_poisoned && o.req.opc == REQ_EVICT_CLEAN && o.prior_state == CST_E &&
          !(home_poison.exists(longint'(o.line)) && home_poison[longint'(o.line)])) begin
        if (picked_before_loss(p, keys[k], sure) == 2) lost_read_at[longint'(o.line)] = lost_at[p];
        else home_poison_free[longint'(o.line)] = 1;
      end
      if (o.req.opc == REQ_EVICT_CLEAN) begin
        int taken;
        taken = picked_before_loss(p, keys[k], sure);
        if (taken != 0) evicted_clean[longint'(o.line)] = taken;
      end

      // A read granted after the loss is not seen at the ports, and its entry names the lost socket as
      // owner once the owed RSP_COMP_ACK counts as received, so the home's copy may be poisoned. A read
      // that the home takes in the two cycles before the loss takes effect returns its credit only after
      // this call, so a read without a credit yet may still have been granted.
      if (owned_poisoned && cache_read(o.req.opc)) begin
        unknown_bytes[o.line] = '1;
        if (!(home_poison.exists(longint'(o.line)) && home_poison[longint'(o.line)]))
          home_poison_free[longint'(o.line)] = 1;
        lost_read_at[longint'(o.line)] = lost_at[p];
      end

      // An upgrade's record that another request may own as well leaves the line's poison free.
      if (o.req.opc == REQ_UPGRADE) begin
        h = htx_of_line(o.line);
        if (h >= 0 && htx[h].requester < 0 && record_fits(p, o, htx[h])) begin
          if (!record_contested(p, htx[h])) upgrade_requester_lost(h);
          else if (!(home_poison.exists(longint'(o.line)) && home_poison[longint'(o.line)]))
            home_poison_free[longint'(o.line)] = 1;
        end
      end

      if (own_read(o.req.opc) && picked_before_loss(p, keys[k], sure) == 2)
        lost_read_record(p, keys[k], o, 1);
      else if (own_read(o.req.opc) && picked_before_loss(p, keys[k], sure) == 1 && !settle_later)
        lost_read_record(p, keys[k], o, 0);

      // requests whose credits may still come back before the loss takes effect
      if (settle_later && picked_before_loss(p, keys[k], sure) == 1 &&
          (own_read(o.req.opc) || o.req.opc == REQ_EVICT_CLEAN ||
           (o.req.opc == REQ_WRITEBACK && !o.wrote &&
            (!(wbbuf[p].exists(o.line) && wbbuf[p][o.line].given) || !owned_poisoned)))) begin
        loss_pick_t w;
        w.port = p;
        w.rtag = keys[k];
        w.index = arrival_of[p][keys[k]];
        w.req = o;
        w.freed = !was_free && home_poison_free.exists(longint'(o.line));
        w.owner_evicted = 0;
        if (owned_poisoned && o.req.opc == REQ_EVICT_CLEAN) begin
          w.owner_evicted = o.prior_state == CST_E;
          for (h = 0; h < TRK_N_MAX; h++)
            if (htx.exists(h) && htx[h].line == o.line && htx[h].requester == p &&
                htx[h].granted inside {CST_E, CST_M} && !htx[h].comp_ack_seen)
              w.owner_evicted = 1;
          if (home_poison.exists(longint'(o.line)) && home_poison[longint'(o.line)]) w.owner_evicted = 0;
        end
        loss_picks.push_back(w);
      end
    end
    if (settle_later) loss_settle_at[p] = lost_at[p];
    for (int h = 0; h < TRK_N_MAX; h++) begin
      if (!htx.exists(h)) continue;
      // E or M sent to it but not yet acknowledged: the entry names it as owner once its acknowledgment
      // counts. A clean eviction of the line that the home took from it before the loss is ordered after
      // that read and clears the entry, so only a lookup ordered between the two, which was allocated
      // before the loss, is poisoned.
      if (owned_poisoned && htx[h].requester == p && htx[h].granted inside {CST_E, CST_M} && !htx[h].comp_ack_seen) begin
        if (!evicted_clean.exists(longint'(htx[h].line))) set_home_poison(longint'(htx[h].line), 1);
        else if (evicted_clean[longint'(htx[h].line)] == 2) lost_read_at[longint'(htx[h].line)] = lost_at[p];
        else if (!(home_poison.exists(longint'(htx[h].line)) && home_poison[longint'(htx[h].line)]))
          home_poison_free[longint'(htx[h].line)] = 1;
      end
      // an acknowledgment that the fall of the link still lets in is waited for
      if (htx[h].requester == p && htx[h].upgrade && !htx[h].comp_ack_seen) begin
        if (settle_later) loss_upgrades.push_back(h);
        else upgrade_requester_lost(h);
      end
      owed_without_requester(h, p, settle_later);

      // A directed lookup of its own write that probed it as owner is poisoned when that answer never
      // came, although the socket may already have dropped the line on taking the probe.
      if (owned_poisoned && htx[h].lookup == LOOKUP_DIRECTED && htx[h].requester < 0 && htx[h].probed[p] &&
          htx[h].owner_probed[p] && !htx[h].answered[p] && !htx[h].dirty &&
          write_pending(p, htx[h].line, htx[h].looked_up_at) && !record_contested(p, htx[h]))
        set_home_poison(longint'(htx[h].line), 1);
      if (htx[h].partial_write && htx[h].lookup == LOOKUP_OUTSIDE && htx[h].probed[p] && !htx[h].answered[p] &&
          !htx[h].dirty)
        set_home_poison(longint'(htx[h].line), 1);
    end
    caches[p].delete();
    wbbuf[p].delete();
    outst[p].delete();
    pull_map[p].delete();
    grant_window[p].delete();
    order_forget(p);
    socket_enabled[p] = 0;
  endfunction

endpackage
