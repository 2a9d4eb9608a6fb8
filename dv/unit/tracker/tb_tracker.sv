`timescale 1ns / 1ps

module tb_tracker #(
    parameter integer TRK_N = 32,
    parameter integer TRK_WB_N = 2,
    parameter integer TRK_EV_N = 4,
    parameter integer TRK_SWEEP_N = 8
);

  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"

  localparam integer GEN_N = TRK_N - TRK_WB_N - TRK_EV_N;

  typedef logic [LOCAL_LINE_W-1:0] lline_t;
  typedef logic [2:0] cst_t;

  typedef struct {
    logic [1:0] state;
    logic [SOCKET_W-1:0] owner;
    logic [NUM_SOCKETS-1:0] sharers;
    int way;
  } entry_t;

  // what the testbench knows of each tracker entry
  typedef struct {
    bit live;
    bit is_ev;
    bit noprobe;
    longint seq;
    int port;
    int socket;
    logic [3:0] opc;
    logic [RTAG_W-1:0] rtag;
    lline_t lline;
    logic [1:0] dec;
    bit posted;
    bit full;
    longint alloc_cycle;
    bit chained;
    int waiter;
    bit error_case;
    logic [1:0] mode;
    bit looked_up;
    logic [1:0] pf_result;
    entry_t prior;
    int pf_way;
    bit ev_wait;
    bit released_by_bie;
    bit probed;
    bit probe_done;
    logic [NUM_SOCKETS-1:0] targets;
    logic [2:0] prb_opc;
    cst_t answered[NUM_SOCKETS];
    bit dirty;
    bit mrd;
    bit mrd_done;
    bit mwr;
    bit rsv;
    bit pulled;
    bit wr_data;
    bit cancelled;
    bit responded;
    logic [3:0] rsp_opc;
    cst_t grant;
    bit ack_due;
    bit acked;
    bit upd_sent;
    bit upd_done;
    bit successor_checked;
    bit line_free;
  } trk_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1.25 clk = ~clk;
  always @(negedge clk) cycle++;

  // unit ports
  logic [1:0] rcfg_mode = MODE_DIRECTED;
  logic [NUM_SOCKETS-1:0] rcfg_socket_en = '1;
  logic [NUM_SOCKETS-1:0] rcfg_bcast_en = '1;
  logic [NUM_SOCKETS-1:0] rcfg_grant_refuse = '0;
  logic [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  logic ing_req_valid_s1 = 1'b0;
  logic [REQ_W-1:0] ing_req_flit_s1 = '0;
  wire trk_gen_ok;
  wire trk_wb_ok;
  wire trk_alloc_valid;
  wire [HTAG_W-1:0] trk_alloc_tid;
  logic amap_req_valid_s3 = 1'b0;
  logic [PORT_W-1:0] amap_req_port_s3 = '0;
  logic [REQ_W-1:0] amap_req_flit_s3 = '0;
  lline_t amap_req_lline_s3 = '0;
  logic [1:0] amap_req_dec_s3 = '0;
  logic amap_req_epoch_s3 = 1'b0;
  wire trk_pf_valid;
  wire [1:0] trk_pf_op;
  wire [HTAG_W-1:0] trk_pf_tid;
  wire [LOCAL_LINE_W-1:0] trk_pf_lline;
  wire [PF_WAY_W-1:0] trk_pf_way;
  wire [1:0] trk_pf_state;
  wire [PFE_OWNER_W-1:0] trk_pf_owner;
  wire [PFE_SHARERS_W-1:0] trk_pf_sharers;
  logic pf_trk_ready = 1'b0;
  wire trk_pf_upd_valid;
  wire [HTAG_W-1:0] trk_pf_upd_tid;
  wire [LOCAL_LINE_W-1:0] trk_pf_upd_lline;
  wire [PF_WAY_W-1:0] trk_pf_upd_way;
  wire [1:0] trk_pf_upd_state;
  wire [PFE_OWNER_W-1:0] trk_pf_upd_owner;
  wire [PFE_SHARERS_W-1:0] trk_pf_upd_sharers;
  logic pf_trk_upd_ready = 1'b0;
  logic pf_rsp_valid_p3 = 1'b0;
  logic [HTAG_W-1:0] pf_rsp_tid_p3 = '0;
  logic [1:0] pf_rsp_result_p3 = '0;
  logic [PF_WAY_W-1:0] pf_rsp_way_p3 = '0;
  logic [1:0] pf_rsp_state_p3 = '0;
  logic [PFE_OWNER_W-1:0] pf_rsp_owner_p3 = '0;
  logic [PFE_SHARERS_W-1:0] pf_rsp_sharers_p3 = '0;
  logic pf_rsp_uerr_p3 = 1'b0;
  logic pf_upd_done_valid = 1'b0;
  logic [HTAG_W-1:0] pf_upd_done_tid = '0;
  logic bie_ev_valid = 1'b0;
  lline_t bie_ev_lline = '0;
  logic [LINE_ADDR_W-1:0] bie_ev_sline = '0;
  logic [PF_WAY_W-1:0] bie_ev_way = '0;
  logic bie_ev_noprobe = 1'b0;
  wire trk_ev_ready;
  wire trk_ev_ok;
  wire [HTAG_W-1:0] trk_ev_tid;
  wire trk_ev_retire_valid;
  wire [HTAG_W-1:0] trk_ev_retire_tid;
  logic bie_release_valid = 1'b0;
  logic [HTAG_W-1:0] bie_release_tid = '0;
  wire trk_prb_valid;
  wire [HTAG_W-1:0] trk_prb_tid;
  wire [2:0] trk_prb_opc;
  wire [LINE_ADDR_W-1:0] trk_prb_sline;
  wire [NUM_SOCKETS-1:0] trk_prb_targets;
  logic prb_trk_ready = 1'b0;
  logic prb_done_valid = 1'b0;
  logic [HTAG_W-1:0] prb_done_tid = '0;
  logic prb_done_dirty = 1'b0;
  logic [NUM_SOCKETS-1:0] prb_done_holders = '0;
  logic prb_done_owner_valid = 1'b0;
  logic [SOCKET_W-1:0] prb_done_owner = '0;
  logic [NUM_PORTS-1:0] ing_rsp_valid = '0;
  logic [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr = '0;
  wire [TRK_N-1:0] trk_merge_vec;
  wire trk_mrd_valid;
  wire [HTAG_W-1:0] trk_mrd_tid;
  wire [LOCAL_LINE_W-1:0] trk_mrd_lline;
  logic mem_mrd_ready = 1'b0;
  logic mem_mrd_done_valid = 1'b0;
  logic [HTAG_W-1:0] mem_mrd_done_tid = '0;
  logic mem_mrd_done_poison = 1'b0;
  wire trk_mwr_valid;
  wire [HTAG_W-1:0] trk_mwr_tid;
  wire [LOCAL_LINE_W-1:0] trk_mwr_lline;
  wire trk_mwr_poison;
  logic mem_mwr_ready = 1'b0;
  wire trk_rsv_valid;
  wire [HTAG_W-1:0] trk_rsv_tid;
  logic mem_rsv_ready = 1'b0;
  logic mem_wr_done_valid = 1'b0;
  logic [HTAG_W-1:0] mem_wr_done_tid = '0;
  logic [5:0] mem_wr_done_line = '0;
  logic mem_wr_resp_valid = 1'b0;
  logic [5:0] mem_wr_resp_line = '0;
  logic rcfg_epoch = 1'b0;
  wire trk_flip_ok;
  logic [HTAG_W-1:0] aio_query_tid = '0;
  wire [LOCAL_LINE_W-1:0] trk_aio_lline;
  wire [SYS_ADDR_W-1:0] trk_aio_addr;
  wire [3:0] trk_aio_opc;
  wire [REQ_AOP_W-1:0] trk_aio_aop;
  wire trk_aio_asize;
  logic aio_done_valid = 1'b0;
  logic [HTAG_W-1:0] aio_done_tid = '0;
  wire trk_rsp_valid;
  wire [PORT_W-1:0] trk_rsp_port;
  wire [RSP_HDR_W-1:0] trk_rsp_hdr;
  logic [NUM_PORTS-1:0] egr_rsp_ready = '0;
  logic [NUM_PORTS-1:0] egr_rsp_ready_both = '0;
  wire trk_pull_valid;
  wire [PORT_W-1:0] trk_pull_port;
  wire [RSP_HDR_W-1:0] trk_pull_hdr;
  logic rcfg_snap = 1'b0;
  wire trk_snap_empty;
  wire trk_err_valid;
  wire [3:0] trk_err_code;
  wire [LINE_ADDR_W-1:0] trk_err_addr;

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) reg_port_socket[p*SOCKET_W+:SOCKET_W] = p[SOCKET_W-1:0];
  end

  vhn_tracker #(
      .TRK_N(TRK_N),
      .TRK_WB_N(TRK_WB_N),
      .TRK_EV_N(TRK_EV_N),
      .TRK_SWEEP_N(TRK_SWEEP_N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rcfg_mode(rcfg_mode),
      .rcfg_socket_en(rcfg_socket_en),
      .reg_port_socket(reg_port_socket),
      .ing_req_valid_s1(ing_req_valid_s1),
      .ing_req_flit_s1(ing_req_flit_s1),
      .trk_gen_ok(trk_gen_ok),
      .trk_wb_ok(trk_wb_ok),
      .trk_alloc_valid(trk_alloc_valid),
      .trk_alloc_tid(trk_alloc_tid),
      .amap_req_valid_s3(amap_req_valid_s3),
      .amap_req_port_s3(amap_req_port_s3),
      .amap_req_flit_s3(amap_req_flit_s3),
      .amap_req_lline_s3(amap_req_lline_s3),
      .amap_req_dec_s3(amap_req_dec_s3),
      .amap_req_epoch_s3(amap_req_epoch_s3),
      .trk_pf_valid(trk_pf_valid),
      .trk_pf_op(trk_pf_op),
      .trk_pf_tid(trk_pf_tid),
      .trk_pf_lline(trk_pf_lline),
      .trk_pf_way(trk_pf_way),
      .trk_pf_state(trk_pf_state),
      .trk_pf_owner(trk_pf_owner),
      .trk_pf_sharers(trk_pf_sharers),
      .pf_trk_ready(pf_trk_ready),
      .trk_pf_upd_valid(trk_pf_upd_valid),
      .trk_pf_upd_tid(trk_pf_upd_tid),
      .trk_pf_upd_lline(trk_pf_upd_lline),
      .trk_pf_upd_way(trk_pf_upd_way),
      .trk_pf_upd_state(trk_pf_upd_state),
      .trk_pf_upd_owner(trk_pf_upd_owner),
      .trk_pf_upd_sharers(trk_pf_upd_sharers),
      .pf_trk_upd_ready(pf_trk_upd_ready),
      .pf_rsp_valid_p3(pf_rsp_valid_p3),
      .pf_rsp_tid_p3(pf_rsp_tid_p3),
      .pf_rsp_result_p3(pf_rsp_result_p3),
      .pf_rsp_way_p3(pf_rsp_way_p3),
      .pf_rsp_state_p3(pf_rsp_state_p3),
      .pf_rsp_owner_p3(pf_rsp_owner_p3),
      .pf_rsp_sharers_p3(pf_rsp_sharers_p3),
      .pf_rsp_uerr_p3(pf_rsp_uerr_p3),
      .pf_upd_done_valid(pf_upd_done_valid),
      .pf_upd_done_tid(pf_upd_done_tid),
      .bie_ev_valid(bie_ev_valid),
      .bie_ev_lline(bie_ev_lline),
      .bie_ev_sline(bie_ev_sline),
      .bie_ev_way(bie_ev_way),
      .bie_ev_noprobe(bie_ev_noprobe),
      .trk_ev_ready(trk_ev_ready),
      .trk_ev_ok(trk_ev_ok),
      .trk_ev_tid(trk_ev_tid),
      .trk_ev_retire_valid(trk_ev_retire_valid),
      .trk_ev_retire_tid(trk_ev_retire_tid),
      .bie_release_valid(bie_release_valid),
      .bie_release_tid(bie_release_tid),
      .trk_prb_valid(trk_prb_valid),
      .trk_prb_tid(trk_prb_tid),
      .trk_prb_opc(trk_prb_opc),
      .trk_prb_sline(trk_prb_sline),
      .trk_prb_targets(trk_prb_targets),
      .prb_trk_ready(prb_trk_ready),
      .prb_done_valid(prb_done_valid),
      .prb_done_tid(prb_done_tid),
      .prb_done_dirty(prb_done_dirty),
      .prb_done_holders(prb_done_holders),
      .prb_done_owner_valid(prb_done_owner_valid),
      .prb_done_owner(prb_done_owner),
      .ing_rsp_valid(ing_rsp_valid),
      .ing_rsp_hdr(ing_rsp_hdr),
      .trk_merge_vec(trk_merge_vec),
      .trk_mrd_valid(trk_mrd_valid),
      .trk_mrd_tid(trk_mrd_tid),
      .trk_mrd_lline(trk_mrd_lline),
      .mem_mrd_ready(mem_mrd_ready),
      .mem_mrd_done_valid(mem_mrd_done_valid),
      .mem_mrd_done_tid(mem_mrd_done_tid),
      .mem_mrd_done_poison(mem_mrd_done_poison),
      .trk_mwr_valid(trk_mwr_valid),
      .trk_mwr_tid(trk_mwr_tid),
      .trk_mwr_lline(trk_mwr_lline),
      .trk_mwr_poison(trk_mwr_poison),
      .mem_mwr_ready(mem_mwr_ready),
      .trk_rsv_valid(trk_rsv_valid),
      .trk_rsv_tid(trk_rsv_tid),
      .mem_rsv_ready(mem_rsv_ready),
      .mem_wr_done_valid(mem_wr_done_valid),
      .mem_wr_done_tid(mem_wr_done_tid),
      .aio_query_tid(aio_query_tid),
      .trk_aio_lline(trk_aio_lline),
      .trk_aio_addr(trk_aio_addr),
      .trk_aio_opc(trk_aio_opc),
      .trk_aio_aop(trk_aio_aop),
      .trk_aio_asize(trk_aio_asize),
      .aio_done_valid(aio_done_valid),
      .aio_done_tid(aio_done_tid),
      .trk_rsp_valid(trk_rsp_valid),
      .trk_rsp_port(trk_rsp_port),
      .trk_rsp_hdr(trk_rsp_hdr),
      .egr_rsp_ready(egr_rsp_ready),
      .rcfg_snap(rcfg_snap),
      .trk_snap_empty(trk_snap_empty),
      .trk_err_valid(trk_err_valid),
      .trk_err_code(trk_err_code),
      .trk_err_addr(trk_err_addr),
      .rcfg_epoch(rcfg_epoch),
      .mem_wr_done_line(mem_wr_done_line),
      .mem_wr_done_moved(1'b0),
      .mem_wr_done_from(6'd0),
      .mem_wr_resp_valid(mem_wr_resp_valid),
      .mem_wr_resp_line(mem_wr_resp_line),
      .trk_flip_ok(trk_flip_ok),
      .ras_port_lost('0),
      .prb_done_lost('0),
      .prb_done_dropped(1'b0),
      .trk_unexp_count(),
      .trk_sock_wait(),
      .trk_ent_port(),
      .trk_wr_open(),
      .trk_aio_poison(),
      .trk_mw_cancel_valid(),
      .trk_mw_cancel_tid(),
      .aio_cancel_ready(1'b1),
      .bie_sw_valid(1'b0),
      .bie_sw_lline('0),
      .bie_sw_sline('0),
      .bie_sw_way('0),
      .bie_sw_noprobe(1'b0),
      .trk_sw_ready(),
      .trk_sw_busy(),
      .rcfg_sw_hold(1'b0),
      .pf_room_wait('0),
      .pf_bank_room('1),
      .rcfg_bcast_en(rcfg_bcast_en),
      .rcfg_grant_refuse(rcfg_grant_refuse),
      .egr_rsp_ready_both(egr_rsp_ready_both),
      .trk_pull_valid(trk_pull_valid),
      .trk_pull_port(trk_pull_port),
      .trk_pull_hdr(trk_pull_hdr)
  );

  // test control
  string test_name;
  int seed;
  longint watchdog_limit;
  int errors = 0;
  int max_errors = 10;

  function automatic void tb_error(string msg);
    errors++;
    $display("%0d ERROR %s", cycle, msg);
    if (errors >= max_errors) begin
      $display("FAIL %s: stopped after %0d errors", test_name, errors);
      $error("test failed");
      $finish;
    end
  endfunction

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $display("FAIL %s: watchdog at cycle %0d, %0d errors", test_name, cycle, errors + 1);
      $error("watchdog");
      $finish;
    end
  end

  `include "trk_models.svh"
  `include "trk_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 100000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    reset_models();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_test();
    drain();
    final_checks();
    $display("allocated %0d, responses %0d, probes %0d, reads %0d, writes %0d, updates %0d, evictions %0d",
             n_alloc, n_rsp, n_prb, n_mrd, n_mwr, n_upd, n_ev);
    if (n_early_rsp > 0) $display("%0d responses went out before their eviction finished", n_early_rsp);
    if (n_waiter_successors > 0) $display("%0d waiters had a successor look their line up", n_waiter_successors);
    if (n_ev_noprobe > 0) $display("%0d evictions retired without probes", n_ev_noprobe);
    if (n_ev_wide > 0) $display("%0d evictions probed every enabled socket", n_ev_wide);
    if (errors == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $error("test failed");
    end
    $finish;
  end

endmodule
