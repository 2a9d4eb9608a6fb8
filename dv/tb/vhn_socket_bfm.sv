// the port number is an input rather than a parameter, so that all eight sockets share one compiled module
module vhn_socket_bfm (
    input logic clk,
    input int   port
);

  import vhn_tb_pkg::*;
  import vhn_ref_pkg::*;

  int epoch_seen;
  bit line_busy[longint];
  bit fill_pending[longint];
  bit rtag_used[256];
  int next_rtag;
  int n_outst;
  longint fresh_count;

  // poisoned lines in the cache and in the write-back buffer
  bit line_poison[longint];
  bit wb_poison[longint];

  // flush-cache probe in progress, and lines granted after it arrived
  bit flush_active;
  logic [HTAG_W-1:0] flush_htag;
  bit flush_late[longint];

  // a departing socket stops issuing once only its answer is left, and after the answer issues
  // non-coherent requests alone
  bit depart_closing;
  bit depart_done;
  int depart_after;

  // requests sent after the flush done; the removal waits for an empty REQ buffer, so the socket stops
  // after a few to let it finish
  localparam int DEPART_AFTER_MAX = 6;

  // test command in progress
  bit cmd_active;
  sock_cmd_t cmd;
  int wait_left;
  int probe_stall;

  initial begin
    epoch_seen = 0;
    next_rtag = 0;
    n_outst = 0;
    fresh_count = 0;
    flush_active = 0;
    depart_closing = 0;
    depart_done = 0;
    depart_after = 0;
    cmd_active = 0;
    wait_left = 0;
    probe_stall = 0;
  end

  // outgoing messages
  function automatic void send_req(req_msg_t m);
    flit_t f;
    f = '{default: '0};
    f.req = pack_req(m);
    f.due = cycle + urange(link_cfg[port].lat_min, link_cfg[port].lat_max);
    f.epoch = port_epoch[port];
    req_txq[port].push_back(f);
  endfunction

  function automatic void send_rsp(logic [3:0] opc, logic [HTAG_W-1:0] htag, logic [2:0] state,
                                   bit cancel, bit with_data, line_t data, mask_t mask,
                                   bit poison = 0);
    rsp_msg_t m;
    flit_t f;
    m = '{default: '0};
    m.opc = opc;
    m.htag = htag;
    m.state = state;
    m.status = (with_data && poison) ? STS_POISON : STS_OK;
    m.cancel = cancel;
    m.has_data = with_data;
    f = '{default: '0};
    f.hdr = pack_rsp(m);
    f.data = with_data ? data : '0;
    f.mask = with_data ? mask : '0;
    f.due = cycle + urange(link_cfg[port].lat_min, link_cfg[port].lat_max);
    f.epoch = port_epoch[port];
    rsp_txq[port].push_back(f);
  endfunction

  function automatic int alloc_rtag();
    for (int i = 0; i < 256; i++) begin
      int t;
      t = (next_rtag + i) % 256;
      if (!rtag_used[t]) begin
        rtag_used[t] = 1;
        next_rtag = (t + 1) % 256;
        return t;
      end
    end
    return -1;
  endfunction

  // start a request; the line stays busy until it retires
  function automatic int issue_req(logic [3:0] opc, sysaddr_t addr, sock_cmd_t c, bit busy);
    req_msg_t m;
    outst_t o;
    int t;
    t = alloc_rtag();
    if (t < 0) return -1;
    m = '{default: '0};
    m.opc = opc;
    m.rtag = t[RTAG_W-1:0];
    m.addr = addr;
    m.stream = c.stream;
    m.relaxed = c.relaxed;
    m.posted = c.posted;
    m.full = c.full;
    m.aop = c.aop;
    m.asize = c.asize;
    o = '{default: '0};
    o.req = m;
    o.line = line_of(addr);
    o.data = c.data;
    o.mask = c.full ? '1 : c.mask;
    o.prior_state = cache_state(port, line_of(addr));
    o.expect_error = (!addr_mapped(addr) && !(opc inside {REQ_FLUSH, REQ_FENCE})) || !socket_enabled[port];
    // sent after the flush done, so the home may serve it or refuse it
    o.maybe_error = depart_done;
    if (depart_done) depart_after++;
    o.issued = cycle;
    o.mode_epoch = mode_uncertain ? -1 : mode_epoch;
    outst[port][t] = o;
    trace(o.line, $sformatf("port %0d sends %s rtag %0d", port, req_name(opc), t));
    if (busy) line_busy[o.line] = 1;
    n_outst++;
    send_req(m);
    // a posted write with a decode error is dropped without a response
    if (opc == REQ_NC_WRITE && c.posted && o.expect_error) retire(t);
    return t;
  endfunction

  function automatic void retire(int t);
    outst_t o;
    o = outst[port][t];
    if (o.req.opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE, REQ_WRITEBACK, REQ_EVICT_CLEAN,
                          REQ_NC_READ, REQ_NC_WRITE, REQ_ATOMIC})
      if (line_busy.exists(o.line)) line_busy.delete(o.line);
    if (fill_pending.exists(o.line)) fill_pending.delete(o.line);
    outst[port].delete(t);
    rtag_used[t] = 0;
    n_outst--;
  endfunction

  // poison
  function automatic bit poisoned(lineaddr_t line);
    return holds(port, line) && line_poison.exists(line);
  endfunction

  function automatic void set_poison(lineaddr_t line, bit value);
    if (value) line_poison[line] = 1;
    else if (line_poison.exists(line)) line_poison.delete(line);
  endfunction

  // the reference model and some tests drop cached lines and write-back entries directly, so stale
  // marks are removed every cycle before a line can be filled again
  function automatic void prune_poison();
    lineaddr_t stale[$];
    foreach (line_poison[l]) if (!holds(port, l)) stale.push_back(l);
    foreach (stale[i]) line_poison.delete(stale[i]);
    stale.delete();
    foreach (wb_poison[l]) if (!wbbuf[port].exists(l)) stale.push_back(l);
    foreach (stale[i]) wb_poison.delete(stale[i]);
  endfunction

  // capacity
  function automatic int set_of(lineaddr_t line);
    return int'(line % sock_cfg[port].cache_sets);
  endfunction

  function automatic int set_fill(int set);
    int n;
    n = 0;
    foreach (caches[port][l]) if (set_of(l) == set) n++;
    foreach (fill_pending[l]) if (set_of(l) == set && !holds(port, l)) n++;
    return n;
  endfunction

  function automatic bit start_evict(lineaddr_t line);
    sock_cmd_t c;
    logic [2:0] s;
    wbent_t w;
    s = cache_state(port, line);
    c = '{default: '0};
    if (s == CST_I) return 1;
    if (s inside {CST_M, CST_O}) begin
      w.data = caches[port][line].data;
      w.given = 0;
      w.sent = 1;
      if (issue_req(REQ_WRITEBACK, addr_of(line), c, 1) < 0) return 0;
      wbbuf[port][line] = w;
      if (poisoned(line)) wb_poison[line] = 1;
      else if (wb_poison.exists(line)) wb_poison.delete(line);
    end else begin
      if (issue_req(REQ_EVICT_CLEAN, addr_of(line), c, 1) < 0) return 0;
    end
    cache_set_state(port, line, CST_I);
    set_poison(line, 0);
    return 1;
  endfunction

  // make room in the line's set; 1 when a fill may start
  function automatic bit make_room(lineaddr_t line);
    int set;
    lineaddr_t victims[$];
    if (sock_cfg[port].unlimited) return 1;
    set = set_of(line);
    if (set_fill(set) < sock_cfg[port].cache_ways) return 1;
    foreach (caches[port][l])
      if (set_of(l) == set && !line_busy.exists(l) && !wbbuf[port].exists(l)) victims.push_back(l);
    if (victims.size() == 0) return 0;
    void'(start_evict(victims[$urandom % victims.size()]));
    return 0;
  endfunction

  function automatic bit start_fill(logic [3:0] opc, sock_cmd_t c, bit store_after);
    int t;
    lineaddr_t line;
    line = line_of(c.addr);
    if (!make_room(line)) return 0;
    t = issue_req(opc, {line, 6'd0}, c, 1);
    if (t < 0) return 0;
    fill_pending[line] = 1;
    outst[port][t].store_after = store_after;
    outst[port][t].store_data = c.data;
    outst[port][t].store_mask = c.mask;
    return 1;
  endfunction

  // one operation; 0 means try again later
  function automatic bit start_op(sock_cmd_t c);
    lineaddr_t line;
    logic [2:0] s;
    int t;
    line = line_of(c.addr);
    if (c.op inside {OP_FLUSH, OP_FENCE}) begin
      if (n_outst >= sock_cfg[port].max_outst) return 0;
      return issue_req(c.op == OP_FLUSH ? REQ_FLUSH : REQ_FENCE, c.addr, c, 0) >= 0;
    end
    if (line_busy.exists(line) || wbbuf[port].exists(line)) return 0;
    if (n_outst >= sock_cfg[port].max_outst) return 0;
    s = cache_state(port, line);
    case (c.op)
      OP_LOAD: begin
        if (s != CST_I) return 1;
        return start_fill(REQ_RD_SHARED, c, 0);
      end
      OP_STORE: begin
        case (s)
          CST_M: begin
            cache_store(port, line, c.data, c.mask);
            return 1;
          end
          CST_E: begin
            cache_set_state(port, line, CST_M);
            cache_store(port, line, c.data, c.mask);
            return 1;
          end
          CST_S, CST_O: begin
            t = issue_req(REQ_UPGRADE, {line, 6'd0}, c, 1);
            if (t < 0) return 0;
            outst[port][t].store_after = 1;
            outst[port][t].store_data = c.data;
            outst[port][t].store_mask = c.mask;
            return 1;
          end
          default: return start_fill(REQ_RD_EXCL, c, 1);
        endcase
      end
      OP_RD_SHARED: begin
        if (s != CST_I) return 1;
        return start_fill(REQ_RD_SHARED, c, 0);
      end
      OP_RD_EXCL: begin
        if (s == CST_M) return 1;
        return start_fill(REQ_RD_EXCL, c, 0);
      end
      OP_UPGRADE: begin
        if (!(s inside {CST_S, CST_O})) return start_fill(REQ_RD_EXCL, c, 0);
        return issue_req(REQ_UPGRADE, {line, 6'd0}, c, 1) >= 0;
      end
      OP_EVICT: return start_evict(line);
      OP_NC_READ: return issue_req(REQ_NC_READ, c.addr, c, 1) >= 0;
      OP_NC_WRITE: return issue_req(REQ_NC_WRITE, c.addr, c, 1) >= 0;
      OP_ATOMIC: return issue_req(REQ_ATOMIC, c.addr, c, 1) >= 0;
      default: return 1;
    endcase
  endfunction

  // random stimulus
  function automatic lineaddr_t pick_line();
    longint n;
    if (sock_cfg[port].fresh_lines) begin
      // an odd multiplier spreads fresh lines over every set without repeating one
      n = (fresh_count * NUM_PORTS + port) * 64'd2654435761;
      fresh_count++;
      return lineaddr_t'(sock_cfg[port].pool_base + (n % sock_cfg[port].pool_lines));
    end
    return lineaddr_t'(sock_cfg[port].pool_base + ($urandom % sock_cfg[port].pool_lines));
  endfunction

  function automatic sock_cmd_t random_cmd();
    sock_cmd_t c;
    int total;
    int pick;
    sock_cfg_t k;
    k = sock_cfg[port];
    c = '{default: '0};
    c.addr = addr_of(pick_line());
    c.data = random_line();
    c.mask = random_mask();
    total = k.w_load + k.w_store + k.w_evict + k.w_nc_read + k.w_nc_write + k.w_atomic + k.w_fence + k.w_flush;
    pick = int'($urandom % (total > 0 ? total : 1));
    if ((pick -= k.w_load) < 0) c.op = OP_LOAD;
    else if ((pick -= k.w_store) < 0) c.op = OP_STORE;
    else if ((pick -= k.w_evict) < 0) c.op = OP_EVICT;
    else if ((pick -= k.w_nc_read) < 0) c.op = OP_NC_READ;
    else if ((pick -= k.w_nc_write) < 0) c.op = OP_NC_WRITE;
    else if ((pick -= k.w_atomic) < 0) c.op = OP_ATOMIC;
    else if ((pick -= k.w_fence) < 0) c.op = OP_FENCE;
    else c.op = OP_FLUSH;
    if (depart_done && !(c.op inside {OP_NC_WRITE, OP_ATOMIC})) c.op = OP_NC_READ;
    if (c.op == OP_EVICT && caches[port].size() > 0) begin
      lineaddr_t held[$];
      foreach (caches[port][l]) held.push_back(l);
      c.addr = addr_of(held[$urandom % held.size()]);
    end
    c.posted = depart_done ? 0 : $urandom % 2;
    c.full = ($urandom % 3) == 0;
    c.stream = $urandom % 4;
    c.relaxed = ($urandom % 8) == 0;
    c.aop = $urandom % 6;
    c.asize = $urandom % 2;
    c.addr[5:0] = 6'($urandom % 64) & (c.asize ? 6'h38 : 6'h3c);
    if (c.op == OP_ATOMIC) begin
      int off;
      off = int'(c.addr[5:0]);
      c.mask = '0;
      for (int b = 0; b < (c.asize ? 8 : 4); b++) c.mask[off+b] = 1'b1;
      if (c.aop == AOP_CAS) begin
        // compare with the current value half of the time so that swaps happen
        if ($urandom % 2 && !is_unknown(line_of(c.addr)))
          for (int b = 0; b < (c.asize ? 8 : 4); b++)
            c.data[(off+b)*8+:8] = golden_get(line_of(c.addr))[(off+b)*8+:8];
        for (int b = 0; b < (c.asize ? 8 : 4); b++) c.mask[(off^8)+b] = 1'b1;
      end
    end
    return c;
  endfunction

  // probes
  function automatic void handle_probe();
    flit_t f;
    prb_msg_t m;
    logic [2:0] s;
    line_t d;
    bit held_poisoned;
    if (prb_rxq[port].size() == 0 || prb_rxq[port][0].due > cycle) return;
    if (sock_cfg[port].mute_probes) return;
    if (probe_stall > 0) begin
      probe_stall--;
      return;
    end
    probe_stall = urange(0, sock_cfg[port].probe_delay_max);
    f = prb_rxq[port].pop_front();
    m = unpack_prb(f.prb);
    trace(m.line, $sformatf("port %0d takes probe %0d, wb %0d", port, m.opc, wbbuf[port].exists(m.line)));

    if (m.opc == PRB_FLUSH_CACHE) begin
      if (flush_active) tb_error($sformatf("port %0d: flush-cache probe while a flush runs", port));
      flush_active = 1;
      flush_htag = m.htag;
      flush_late.delete();
      return;
    end

    // a pending write-back gives its data to the first probe only
    if (wbbuf[port].exists(m.line)) begin
      if (!wbbuf[port][m.line].given) begin
        wbbuf[port][m.line].given = 1;
        send_rsp(RSP_PRB_ACK_DATA, m.htag, CST_I, 0, 1, wbbuf[port][m.line].data, '1,
                 wb_poison.exists(m.line));
      end else send_rsp(RSP_PRB_ACK, m.htag, CST_I, 0, 0, '0, '0);
      return;
    end

    s = cache_state(port, m.line);
    d = (s == CST_I) ? '0 : caches[port][m.line].data;
    held_poisoned = poisoned(m.line);
    case (m.opc)
      PRB_INV: begin
        if (s inside {CST_M, CST_O}) send_rsp(RSP_PRB_ACK_DATA, m.htag, s, 0, 1, d, '1, held_poisoned);
        else send_rsp(RSP_PRB_ACK, m.htag, s, 0, 0, '0, '0);
        if (s != CST_I) cache_set_state(port, m.line, CST_I);
        set_poison(m.line, 0);
      end
      PRB_DOWNGRADE: begin
        if (s inside {CST_M, CST_O}) send_rsp(RSP_PRB_ACK_DATA, m.htag, s, 0, 1, d, '1, held_poisoned);
        else send_rsp(RSP_PRB_ACK, m.htag, s, 0, 0, '0, '0);
        if (s == CST_M) cache_set_state(port, m.line, CST_O);
        if (s == CST_E) cache_set_state(port, m.line, CST_S);
      end
      PRB_READ: begin
        if (s inside {CST_M, CST_O}) send_rsp(RSP_PRB_ACK_DATA, m.htag, s, 0, 1, d, '1, held_poisoned);
        else send_rsp(RSP_PRB_ACK, m.htag, s, 0, 0, '0, '0);
      end
      default: tb_error($sformatf("port %0d: probe opcode %0d", port, m.opc));
    endcase
  endfunction

  // responses
  function automatic void handle_response();
    flit_t f;
    rsp_msg_t m;
    outst_t o;
    int t;
    logic [2:0] own;
    if (rsp_rxq[port].size() == 0 || rsp_rxq[port][0].due > cycle) return;
    f = rsp_rxq[port].pop_front();
    m = unpack_rsp(f.hdr);
    t = int'(m.rtag);
    if (!outst[port].exists(t)) return;
    o = outst[port][t];
    own = cache_state(port, o.line);

    case (m.opc)
      RSP_DATA: begin
        if (!sock_cfg[port].mute_acks) send_rsp(RSP_COMP_ACK, m.htag, CST_I, 0, 0, '0, '0);
        if (m.status == STS_ERROR) begin
          retire(t);
          return;
        end
        if (o.req.opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE}) begin
          grant_seen(port, o.line, m.htag);
          if (flush_active) begin
            flush_late[o.line] = 1;
            flush_late_grants[port]++;
          end
        end
        case (o.req.opc)
          REQ_RD_SHARED: begin
            cache_install(port, o.line, m.state, f.data);
            set_poison(o.line, m.status == STS_POISON);
          end
          REQ_RD_EXCL: begin
            cache_install(port, o.line, CST_M, f.data);
            set_poison(o.line, m.status == STS_POISON);
          end
          REQ_UPGRADE:
            if (own != CST_I) begin
              cache_set_state(port, o.line, CST_M);
              if (m.status == STS_POISON) set_poison(o.line, 1);
            end else begin
              cache_install(port, o.line, CST_M, f.data);
              set_poison(o.line, m.status == STS_POISON);
            end
          default: ;
        endcase
        if (o.store_after && holds(port, o.line)) cache_store(port, o.line, o.store_data, o.store_mask);
        retire(t);
      end
      RSP_UPG_GRANT: begin
        if (!sock_cfg[port].mute_acks) send_rsp(RSP_COMP_ACK, m.htag, CST_I, 0, 0, '0, '0);
        grant_seen(port, o.line, m.htag);
        if (flush_active) begin
          flush_late[o.line] = 1;
          flush_late_grants[port]++;
        end
        if (own != CST_I) begin
          cache_set_state(port, o.line, CST_M);
          if (o.store_after) cache_store(port, o.line, o.store_data, o.store_mask);
        end
        retire(t);
      end
      RSP_PULL: begin
        if (sock_cfg[port].mute_pulls) return;
        case (o.req.opc)
          REQ_WRITEBACK:
            if (!wbbuf[port].exists(o.line) || wbbuf[port][o.line].given)
              send_rsp(RSP_WR_DATA, m.htag, CST_I, 1, 0, '0, '0);
            else begin
              wbbuf[port][o.line].given = 1;
              send_rsp(RSP_WR_DATA, m.htag, CST_I, 0, 1, wbbuf[port][o.line].data, '1,
                       wb_poison.exists(o.line));
            end
          REQ_NC_WRITE: send_rsp(RSP_WR_DATA, m.htag, CST_I, 0, 1, o.data, o.mask);
          REQ_ATOMIC: send_rsp(RSP_WR_DATA, m.htag, CST_I, 0, 1, o.data, o.mask);
          default: ;
        endcase
      end
      RSP_DONE: begin
        if (o.req.opc == REQ_WRITEBACK && wbbuf[port].exists(o.line)) begin
          wbbuf[port].delete(o.line);
          if (wb_poison.exists(o.line)) wb_poison.delete(o.line);
        end
        retire(t);
      end
      default: ;
    endcase
  endfunction

  function automatic bit in_pool(lineaddr_t line);
    return longint'(line) >= sock_cfg[port].pool_base &&
        longint'(line) < sock_cfg[port].pool_base + sock_cfg[port].pool_lines;
  endfunction

  // a departing socket keeps the lines of its own pool that were granted after the probe
  function automatic bit flush_keeps(lineaddr_t line);
    if (sock_cfg[port].depart) return flush_late.exists(line) && in_pool(line);
    return sock_cfg[port].flush_keep_late && flush_late.exists(line);
  endfunction

  // a departing socket answers once its write-backs and clean evictions have been answered and no
  // cache request outside its pool is left; only non-coherent requests can be outstanding then
  function automatic bit depart_settled();
    int keys[$];
    outst_keys(port, keys);
    foreach (keys[k])
      if (outst[port][keys[k]].req.opc inside {REQ_WRITEBACK, REQ_EVICT_CLEAN} ||
          (outst[port][keys[k]].req.opc inside {REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE} &&
           !in_pool(outst[port][keys[k]].line)))
        return 0;
    return wbbuf[port].size() == 0 && req_txq[port].size() == 0;
  endfunction

  // flush cache: write back and invalidate everything, then report; with flush_ignore set the
  // socket does neither
  function automatic void flush_progress();
    lineaddr_t held[$];
    if (!flush_active || sock_cfg[port].flush_ignore) return;
    foreach (caches[port][l]) if (!flush_keeps(l)) held.push_back(l);
    if (held.size() > 0) begin
      foreach (held[i]) begin
        if (n_outst >= 200) break;
        if (!line_busy.exists(held[i])) void'(start_evict(held[i]));
      end
      return;
    end
    if (sock_cfg[port].depart) begin
      depart_closing = 1;
      if (!depart_settled() || sock_cfg[port].flush_hold) return;
      depart_done = 1;
      depart_after = 0;
    end else if (n_outst > 0 || wbbuf[port].size() > 0 || sock_cfg[port].flush_hold) return;
    send_rsp(RSP_FLUSH_DONE, flush_htag, CST_I, 0, 0, '0, '0);
    flush_active = 0;
    depart_closing = 0;
  endfunction

  // after a restart: the home forgot everything, so resend write-backs still holding data
  function automatic void restart();
    epoch_seen = port_epoch[port];
    line_busy.delete();
    fill_pending.delete();
    for (int i = 0; i < 256; i++) rtag_used[i] = 0;
    n_outst = 0;
    flush_active = 0;
    depart_closing = 0;
    depart_done = 0;
    probe_stall = 0;
    foreach (wbbuf[port][l]) wbbuf[port][l].sent = 0;
  endfunction

  // held until the map is programmed again, or the home would answer them with a decode error
  function automatic void resend_writebacks();
    sock_cmd_t c;
    c = '{default: '0};
    if (!map_valid) return;
    foreach (wbbuf[port][l])
      if (!wbbuf[port][l].sent && !line_busy.exists(l)) begin
        if (issue_req(REQ_WRITEBACK, addr_of(l), c, 1) < 0) return;
        wbbuf[port][l].sent = 1;
      end
  endfunction

  // with flush_issue set, test commands keep going out while the flush runs
  function automatic void issue();
    sock_cmd_t c;
    if (flush_active && !sock_cfg[port].flush_issue && !sock_cfg[port].depart) return;
    resend_writebacks();
    if (!cmd_active && cmd_q[port].size() > 0) begin
      cmd = cmd_q[port].pop_front();
      cmd_active = 1;
      wait_left = cmd.cycles;
    end
    if (cmd_active) begin
      case (cmd.op)
        OP_WAIT: begin
          if (wait_left > 0) wait_left--;
          else cmd_active = 0;
        end
        OP_QUIET: if (n_outst == 0 && wbbuf[port].size() == 0) cmd_active = 0;
        default: if (start_op(cmd)) cmd_active = 0;
      endcase
      return;
    end
    if (sock_cfg[port].random_en && (!flush_active || (sock_cfg[port].depart && !depart_closing)) &&
        !(depart_done && depart_after >= DEPART_AFTER_MAX) &&
        n_outst < sock_cfg[port].max_outst &&
        int'($urandom % 100) < sock_cfg[port].issue_pct) begin
      c = random_cmd();
      void'(start_op(c));
    end
  endfunction

  // a posted write retires once its data has reached the home
  function automatic void retire_posted();
    int keys[$];
    outst_keys(port, keys);
    foreach (keys[k])
      if (outst[port][keys[k]].req.opc == REQ_NC_WRITE && outst[port][keys[k]].req.posted &&
          outst[port][keys[k]].wrote)
        retire(keys[k]);
  endfunction

  always @(posedge clk) begin
    if (port_epoch[port] != epoch_seen) restart();
    prune_poison();
    if (!sock_cfg[port].depart) depart_done = 0;
    retire_posted();
    if (port_active[port] && !tx_stop) begin
      handle_probe();
      handle_response();
      flush_progress();
      issue();
    end
    sock_pending[port] = n_outst + wbbuf[port].size();
    sock_flushing[port] = flush_active;
    sock_busy[port] = cmd_active || cmd_q[port].size() > 0 || n_outst > 0 || flush_active ||
        wbbuf[port].size() > 0;
  end

endmodule
