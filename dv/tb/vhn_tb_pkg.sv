package vhn_tb_pkg;

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"

  typedef logic [LINE_BITS-1:0] line_t;
  typedef logic [LINE_BYTES-1:0] mask_t;
  typedef logic [LINE_ADDR_W-1:0] lineaddr_t;
  typedef logic [SYS_ADDR_W-1:0] sysaddr_t;

  // decoded messages
  typedef struct {
    logic [3:0] opc;
    logic [RTAG_W-1:0] rtag;
    sysaddr_t addr;
    logic [STREAM_W-1:0] stream;
    logic relaxed;
    logic posted;
    logic full;
    logic [REQ_AOP_W-1:0] aop;
    logic asize;
  } req_msg_t;

  typedef struct {
    logic [3:0] opc;
    logic [RTAG_W-1:0] rtag;
    logic [HTAG_W-1:0] htag;
    logic [2:0] state;
    logic [1:0] status;
    logic cancel;
    logic has_data;
  } rsp_msg_t;

  typedef struct {
    logic [2:0] opc;
    logic [HTAG_W-1:0] htag;
    lineaddr_t line;
  } prb_msg_t;

  // one flit on a link channel, with the cycle from which it may move on
  typedef struct {
    logic [REQ_W-1:0] req;
    logic [RSP_HDR_W-1:0] hdr;
    line_t data;
    mask_t mask;
    logic [PRB_W-1:0] prb;
    longint due;
    int epoch;
  } flit_t;

  // socket operations driven by tests
  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_RD_SHARED,
    OP_RD_EXCL,
    OP_UPGRADE,
    OP_EVICT,
    OP_NC_READ,
    OP_NC_WRITE,
    OP_ATOMIC,
    OP_FLUSH,
    OP_FENCE,
    OP_WAIT,
    OP_QUIET
  } sock_op_e;

  typedef struct {
    int op;
    sysaddr_t addr;
    line_t data;
    mask_t mask;
    bit posted;
    bit full;
    logic [2:0] aop;
    bit asize;
    logic [STREAM_W-1:0] stream;
    bit relaxed;
    int cycles;
  } sock_cmd_t;

  // socket and link knobs
  typedef struct {
    bit random_en;
    int issue_pct;
    int max_outst;
    longint pool_base;
    int pool_lines;
    int cache_sets;
    int cache_ways;
    bit unlimited;
    bit keep_lines;
    int w_load;
    int w_store;
    int w_evict;
    int w_nc_read;
    int w_nc_write;
    int w_atomic;
    int w_fence;
    int w_flush;
    int probe_delay_max;
    bit fresh_lines;
    bit flush_hold;
    bit flush_keep_late;
    bit flush_issue;
    bit flush_ignore;
    // answers that a socket holds back, so that the home's wait on it times out
    bit mute_probes;
    bit mute_pulls;
    bit mute_acks;
    // a departing socket keeps issuing through its flush, and only non-coherent requests after it
    bit depart;
  } sock_cfg_t;

  typedef struct {
    int prb_depth;
    int rsp_depth;
    int lat_min;
    int lat_max;
    int credit_pct;
    bit req_hold;
    bit rsp_hold;
  } link_cfg_t;

  typedef struct {
    int rd_lat_min;
    int rd_lat_max;
    int wr_lat_min;
    int wr_lat_max;
    int ar_ready_pct;
    // above 1, a read address is taken only in every ar_period-th cycle
    int ar_period;
    int aw_ready_pct;
    int w_ready_pct;
    bit reorder;
  } mem_cfg_t;

  // cache line of a socket model
  typedef struct {
    logic [2:0] state;
    line_t data;
  } cline_t;

  // write-back buffer entry
  typedef struct {
    line_t data;
    bit given;
    bit sent;
  } wbent_t;

  // outstanding request of a socket model
  typedef struct {
    req_msg_t req;
    lineaddr_t line;
    line_t data;
    mask_t mask;
    bit store_after;
    line_t store_data;
    mask_t store_mask;
    bit pulled;
    bit wrote;
    bit old_valid;
    line_t old_line;
    logic [2:0] prior_state;
    bit expect_error;
    bit expect_poison;
    bit flush_member;
    longint issued;
    int mode_epoch;
    bit sent;
    longint sent_at;
    bit maybe_error;
  } outst_t;

  // cycle count and run state
  longint cycle = 0;
  int errors = 0;
  int warnings = 0;
  bit tx_stop = 0;
  bit reset_seen = 0;

  // channels between socket models and link models
  flit_t req_txq[NUM_PORTS][$];
  flit_t rsp_txq[NUM_PORTS][$];
  flit_t prb_rxq[NUM_PORTS][$];
  flit_t rsp_rxq[NUM_PORTS][$];

  // test command queues
  sock_cmd_t cmd_q[NUM_PORTS][$];

  // knobs
  sock_cfg_t sock_cfg[NUM_PORTS];
  link_cfg_t link_cfg[NUM_PORTS];
  mem_cfg_t mem_cfg;
  bit mem_bresp_err;

  // per-port restart epoch: bumped by the link on every home_ready fall
  int port_epoch[NUM_PORTS];
  bit port_active[NUM_PORTS];
  bit link_down[NUM_PORTS];
  // the link stays up but drops what the home sends, for a socket that the home gave up on
  bit link_discard[NUM_PORTS];

  // cycle in which each request's pulled data left the socket's link, by port and rtag
  longint wr_data_sent[NUM_PORTS][int];

  // responses that a test sends on a port's RSP channel behind the socket model's back, with the cycle
  // from which each may go; the home is expected to drop them
  flit_t rsp_inject_q[NUM_PORTS][$];
  longint stat_rsp_injected;

  // socket model progress, for tests that wait on it
  int sock_pending[NUM_PORTS];
  bit sock_busy[NUM_PORTS];
  // a flush-cache probe has reached the socket and its flush done has not been sent
  bit sock_flushing[NUM_PORTS];

  int error_limit = 30;

  function automatic void tb_error(string msg);
    errors++;
    if (errors <= error_limit) $display("%0d ERROR %s", cycle, msg);
    if (errors == error_limit + 1) $display("%0d ERROR further errors suppressed", cycle);
  endfunction

  // a home that left ready forgets every message in flight on the port
  function automatic void port_restart(int p);
    port_epoch[p]++;
    req_txq[p].delete();
    rsp_txq[p].delete();
    prb_rxq[p].delete();
    rsp_rxq[p].delete();
    rsp_inject_q[p].delete();
  endfunction

  function automatic void tb_warn(string msg);
    warnings++;
    if (warnings <= 30) $display("%0d WARN %s", cycle, msg);
  endfunction

  // flit packing
  function automatic logic [REQ_W-1:0] pack_req(req_msg_t m);
    logic [REQ_W-1:0] f;
    f = '0;
    f[REQ_OPC_LSB+:REQ_OPC_W] = m.opc;
    f[REQ_RTAG_LSB+:RTAG_W] = m.rtag;
    f[REQ_ADDR_LSB+:SYS_ADDR_W] = m.addr;
    f[REQ_STREAM_LSB+:STREAM_W] = m.stream;
    f[REQ_RELAXED_BIT] = m.relaxed;
    f[REQ_POSTED_BIT] = m.posted;
    f[REQ_FULL_BIT] = m.full;
    f[REQ_AOP_LSB+:REQ_AOP_W] = m.aop;
    f[REQ_ASIZE_BIT] = m.asize;
    return f;
  endfunction

  function automatic req_msg_t unpack_req(logic [REQ_W-1:0] f);
    req_msg_t m;
    m.opc = f[REQ_OPC_LSB+:REQ_OPC_W];
    m.rtag = f[REQ_RTAG_LSB+:RTAG_W];
    m.addr = f[REQ_ADDR_LSB+:SYS_ADDR_W];
    m.stream = f[REQ_STREAM_LSB+:STREAM_W];
    m.relaxed = f[REQ_RELAXED_BIT];
    m.posted = f[REQ_POSTED_BIT];
    m.full = f[REQ_FULL_BIT];
    m.aop = f[REQ_AOP_LSB+:REQ_AOP_W];
    m.asize = f[REQ_ASIZE_BIT];
    return m;
  endfunction

  function automatic logic [RSP_HDR_W-1:0] pack_rsp(rsp_msg_t m);
    logic [RSP_HDR_W-1:0] h;
    h = '0;
    h[RSP_OPC_LSB+:RSP_OPC_W] = m.opc;
    h[RSP_RTAG_LSB+:RTAG_W] = m.rtag;
    h[RSP_HTAG_LSB+:HTAG_W] = m.htag;
    h[RSP_STATE_LSB+:RSP_STATE_W] = m.state;
    h[RSP_STATUS_LSB+:RSP_STATUS_W] = m.status;
    h[RSP_CANCEL_BIT] = m.cancel;
    h[RSP_DATA_BIT] = m.has_data;
    return h;
  endfunction

  function automatic rsp_msg_t unpack_rsp(logic [RSP_HDR_W-1:0] h);
    rsp_msg_t m;
    m.opc = h[RSP_OPC_LSB+:RSP_OPC_W];
    m.rtag = h[RSP_RTAG_LSB+:RTAG_W];
    m.htag = h[RSP_HTAG_LSB+:HTAG_W];
    m.state = h[RSP_STATE_LSB+:RSP_STATE_W];
    m.status = h[RSP_STATUS_LSB+:RSP_STATUS_W];
    m.cancel = h[RSP_CANCEL_BIT];
    m.has_data = h[RSP_DATA_BIT];
    return m;
  endfunction

  function automatic prb_msg_t unpack_prb(logic [PRB_W-1:0] f);
    prb_msg_t m;
    m.opc = f[PRB_OPC_LSB+:PRB_OPC_W];
    m.htag = f[PRB_HTAG_LSB+:HTAG_W];
    m.line = f[PRB_ADDR_LSB+:LINE_ADDR_W];
    return m;
  endfunction

  function automatic logic [PRB_W-1:0] pack_prb(prb_msg_t m);
    logic [PRB_W-1:0] f;
    f = '0;
    f[PRB_OPC_LSB+:PRB_OPC_W] = m.opc;
    f[PRB_HTAG_LSB+:HTAG_W] = m.htag;
    f[PRB_ADDR_LSB+:LINE_ADDR_W] = m.line;
    return f;
  endfunction

  function automatic string req_name(logic [3:0] opc);
    case (opc)
      REQ_RD_SHARED: return "RD_SHARED";
      REQ_RD_EXCL: return "RD_EXCL";
      REQ_UPGRADE: return "UPGRADE";
      REQ_WRITEBACK: return "WRITEBACK";
      REQ_EVICT_CLEAN: return "EVICT_CLEAN";
      REQ_NC_READ: return "NC_READ";
      REQ_NC_WRITE: return "NC_WRITE";
      REQ_ATOMIC: return "ATOMIC";
      REQ_FLUSH: return "FLUSH";
      REQ_FENCE: return "FENCE";
      default: return $sformatf("REQ%0d", opc);
    endcase
  endfunction

  function automatic string rsp_name(logic [3:0] opc);
    case (opc)
      RSP_PRB_ACK: return "PRB_ACK";
      RSP_PRB_ACK_DATA: return "PRB_ACK_DATA";
      RSP_COMP_ACK: return "COMP_ACK";
      RSP_WR_DATA: return "WR_DATA";
      RSP_FLUSH_DONE: return "FLUSH_DONE";
      RSP_DATA: return "DATA";
      RSP_UPG_GRANT: return "UPG_GRANT";
      RSP_PULL: return "PULL";
      RSP_DONE: return "DONE";
      default: return $sformatf("RSP%0d", opc);
    endcase
  endfunction

  function automatic string cst_name(logic [2:0] s);
    case (s)
      CST_I: return "I";
      CST_S: return "S";
      CST_E: return "E";
      CST_O: return "O";
      CST_M: return "M";
      default: return "?";
    endcase
  endfunction

  // line data helpers
  function automatic line_t merge_line(line_t old, line_t data, mask_t mask);
    line_t r;
    r = old;
    for (int b = 0; b < LINE_BYTES; b++) if (mask[b]) r[b*8+:8] = data[b*8+:8];
    return r;
  endfunction

  function automatic line_t random_line();
    line_t r;
    for (int w = 0; w < LINE_BITS / 32; w++) r[w*32+:32] = $urandom;
    return r;
  endfunction

  function automatic mask_t random_mask();
    mask_t m;
    m = {$urandom, $urandom};
    if (m == '0) m[0] = 1'b1;
    return m;
  endfunction

  function automatic int urange(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic void default_knobs();
    mem_cfg.rd_lat_min = 20;
    mem_cfg.rd_lat_max = 20;
    mem_cfg.wr_lat_min = 20;
    mem_cfg.wr_lat_max = 20;
    mem_cfg.ar_ready_pct = 100;
    mem_cfg.ar_period = 0;
    mem_cfg.aw_ready_pct = 100;
    mem_cfg.w_ready_pct = 100;
    mem_cfg.reorder = 1;
    mem_bresp_err = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      sock_cfg[p].random_en = 0;
      sock_cfg[p].issue_pct = 30;
      sock_cfg[p].max_outst = 8;
      sock_cfg[p].pool_base = 0;
      sock_cfg[p].pool_lines = 32;
      sock_cfg[p].cache_sets = 4;
      sock_cfg[p].cache_ways = 2;
      sock_cfg[p].unlimited = 0;
      sock_cfg[p].keep_lines = 1;
      sock_cfg[p].w_load = 30;
      sock_cfg[p].w_store = 30;
      sock_cfg[p].w_evict = 10;
      sock_cfg[p].w_nc_read = 8;
      sock_cfg[p].w_nc_write = 10;
      sock_cfg[p].w_atomic = 6;
      sock_cfg[p].w_fence = 0;
      sock_cfg[p].w_flush = 0;
      sock_cfg[p].probe_delay_max = 0;
      sock_cfg[p].fresh_lines = 0;
      sock_cfg[p].flush_hold = 0;
      sock_cfg[p].flush_keep_late = 0;
      sock_cfg[p].flush_issue = 0;
      sock_cfg[p].flush_ignore = 0;
      sock_cfg[p].mute_probes = 0;
      sock_cfg[p].mute_pulls = 0;
      sock_cfg[p].mute_acks = 0;
      sock_cfg[p].depart = 0;
      link_cfg[p].prb_depth = 4;
      link_cfg[p].rsp_depth = 4;
      link_cfg[p].lat_min = 1;
      link_cfg[p].lat_max = 1;
      link_cfg[p].credit_pct = 100;
      link_cfg[p].req_hold = 0;
      link_cfg[p].rsp_hold = 0;
      port_epoch[p] = 0;
      port_active[p] = 0;
      link_down[p] = 0;
      link_discard[p] = 0;
      sock_pending[p] = 0;
      sock_busy[p] = 0;
      sock_flushing[p] = 0;
    end
  endfunction

endpackage
