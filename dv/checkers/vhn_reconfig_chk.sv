module vhn_reconfig_chk #(
    parameter int PF_SETS = 8192
) (
    clk,
    rst_n,
    reg_cmd_valid,
    reg_cmd_op,
    reg_cmd_arg,
    rcfg_busy,
    rcfg_refused,
    rcfg_last_op,
    rcfg_home_ready,
    rcfg_mode,
    rcfg_way_en,
    rcfg_socket_en,
    rcfg_epoch,
    rcfg_arb_hold,
    rcfg_port_req_en,
    rcfg_pf_clear,
    pf_clear_busy,
    pf_ecc_uerr,
    rcfg_snap,
    trk_snap_empty,
    amap_busy,
    rcfg_flush_valid,
    rcfg_flush_targets,
    prb_flush_ready,
    ing_rsp_valid,
    ing_rsp_hdr,
    reg_port_socket,
    link_up,
    rcfg_err_valid,
    rcfg_err_code,
    rcfg_err_addr,
    sync_flood_req,
    rcfg_sw_valid,
    rcfg_sw_set,
    pf_sw_ready,
    rcfg_sv_valid,
    rcfg_sv_way,
    bie_sv_ready,
    bie_sw_busy,
    trk_sw_busy,
    rcfg_sw_remove,
    rcfg_sw_owned,
    rescue_q,
    ing_req_empty,
    rcfg_bcast_en,
    rcfg_grant_refuse
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic reg_cmd_valid;
  input logic [CMD_OP_W-1:0] reg_cmd_op;
  input logic [CMD_ARG_W-1:0] reg_cmd_arg;
  input logic rcfg_busy;
  input logic rcfg_refused;
  input logic [CMD_OP_W-1:0] rcfg_last_op;
  input logic rcfg_home_ready;
  input logic [1:0] rcfg_mode;
  input logic [PF_WAYS-1:0] rcfg_way_en;
  input logic [NUM_SOCKETS-1:0] rcfg_socket_en;
  input logic rcfg_epoch;
  input logic rcfg_arb_hold;
  input logic [NUM_PORTS-1:0] rcfg_port_req_en;
  input logic rcfg_pf_clear;
  input logic pf_clear_busy;
  input logic pf_ecc_uerr;
  input logic rcfg_snap;
  input logic trk_snap_empty;
  input logic amap_busy;
  input logic rcfg_flush_valid;
  input logic [NUM_SOCKETS-1:0] rcfg_flush_targets;
  input logic prb_flush_ready;
  input logic [NUM_PORTS-1:0] ing_rsp_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  input logic [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input logic [NUM_PORTS-1:0] link_up;
  input logic rcfg_err_valid;
  input logic [3:0] rcfg_err_code;
  input logic [LINE_ADDR_W-1:0] rcfg_err_addr;
  input logic sync_flood_req;
  input logic rcfg_sw_valid;
  input logic [$clog2(PF_SETS)-1:0] rcfg_sw_set;
  input logic pf_sw_ready;
  input logic rcfg_sv_valid;
  input logic [PF_WAY_W-1:0] rcfg_sv_way;
  input logic bie_sv_ready;
  input logic bie_sw_busy;
  input logic trk_sw_busy;
  input logic rcfg_sw_remove;
  input logic rcfg_sw_owned;
  input logic rescue_q;
  input logic [NUM_PORTS-1:0] ing_req_empty;
  input logic [NUM_SOCKETS-1:0] rcfg_bcast_en;
  input logic [NUM_SOCKETS-1:0] rcfg_grant_refuse;


  wire command = reg_cmd_valid && reg_cmd_op != CMD_NOP;
  wire flush_taken = rcfg_flush_valid && prb_flush_ready;

  // flush-done answers by socket
  logic [NUM_SOCKETS-1:0] answered;
  always_comb begin
    answered = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ing_rsp_valid[p] && ing_rsp_hdr[p*RSP_HDR_W+RSP_OPC_LSB+:RSP_OPC_W] == RSP_FLUSH_DONE)
        answered[reg_port_socket[p*SOCKET_W+:SOCKET_W]] = 1'b1;
    end
  end

  // sockets whose link is down, and those whose link fell this cycle
  logic [  NUM_PORTS-1:0] link_up_d;
  logic [NUM_SOCKETS-1:0] down;
  logic [NUM_SOCKETS-1:0] lost;
  always_comb begin
    down = '0;
    lost = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!link_up[p]) down[reg_port_socket[p*SOCKET_W+:SOCKET_W]] = 1'b1;
      if (link_up_d[p] && !link_up[p]) lost[reg_port_socket[p*SOCKET_W+:SOCKET_W]] = 1'b1;
    end
  end

  // history; a socket whose link is down counts as answered
  logic started;
  logic cleared;
  logic [1:0] since_snap;
  logic snap_drained;
  logic [NUM_SOCKETS-1:0] owed;
  logic [2:0] hold_run;
  logic flush_valid_d;
  logic [NUM_SOCKETS-1:0] flush_targets_d;
  logic flush_ready_d;
  logic [1:0] mode_d;
  logic epoch_d;
  logic amap_busy_d;
  logic uerr_d;
  logic busy_d;
  logic home_ready_d;
  logic [PF_WAYS-1:0] way_en_d;
  logic [NUM_SOCKETS-1:0] socket_en_d;
  logic [CMD_OP_W-1:0] last_op_d;
  logic [1:0] command_d;
  logic [CMD_OP_W-1:0] op_d[2];
  logic [CMD_ARG_W-1:0] arg_d[2];
  logic pf_clear_d;
  logic snap_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      cleared <= 1'b0;
      since_snap <= '0;
      snap_drained <= 1'b0;
      owed <= '0;
      hold_run <= '0;
      flush_valid_d <= 1'b0;
      mode_d <= MODE_BROADCAST;
      epoch_d <= 1'b0;
      uerr_d <= 1'b0;
      busy_d <= 1'b0;
      home_ready_d <= 1'b0;
      command_d <= '0;
      pf_clear_d <= 1'b0;
      snap_d <= 1'b0;
    end else begin
      started <= 1'b1;
      if (rcfg_pf_clear) cleared <= 1'b1;
      if (rcfg_snap) begin
        since_snap   <= '0;
        snap_drained <= 1'b0;
      end else begin
        if (since_snap != 2'd3) since_snap <= since_snap + 2'd1;
        if (since_snap >= 2'd1 && trk_snap_empty) snap_drained <= 1'b1;
      end
      owed <= (owed & ~answered & ~down) | (flush_taken ? rcfg_flush_targets : '0);
      hold_run <= !(rcfg_arb_hold && !rescue_q) ? 3'd0 :
          (hold_run == 3'd7) ? hold_run : hold_run + 3'd1;
      flush_valid_d <= rcfg_flush_valid;
      mode_d <= rcfg_mode;
      epoch_d <= rcfg_epoch;
      uerr_d <= pf_ecc_uerr;
      busy_d <= rcfg_busy;
      home_ready_d <= rcfg_home_ready;
      command_d <= {command_d[0], command};
      pf_clear_d <= rcfg_pf_clear;
      snap_d <= rcfg_snap;
    end
  end

  always_ff @(posedge clk) begin
    flush_targets_d <= rcfg_flush_targets;
    link_up_d <= link_up;
    flush_ready_d <= prb_flush_ready;
    amap_busy_d <= amap_busy;
    way_en_d <= rcfg_way_en;
    socket_en_d <= rcfg_socket_en;
    last_op_d <= rcfg_last_op;
    op_d <= '{reg_cmd_op, op_d[0]};
    arg_d <= '{reg_cmd_arg, arg_d[0]};
  end

  // disable iff samples the asynchronous reset, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET

  // flush-cache request handshake
  a_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_valid_d && !flush_ready_d |-> rcfg_flush_valid && rcfg_flush_targets == flush_targets_d);

  a_flush_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_flush_valid |-> rcfg_busy && rcfg_flush_targets != '0);

  a_flush_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_flush_valid && !flush_valid_d |->
      (snap_drained && rcfg_mode == MODE_WARMUP) || $onehot(rcfg_flush_targets));

  // pulses and the start-up sequence
  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pf_clear_d |-> !rcfg_pf_clear);

  a_snap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snap_d |-> !rcfg_snap);

  a_snap_in_flow :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_snap |-> rcfg_busy);

  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) home_ready_d |-> rcfg_home_ready);

  a_ready_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_home_ready && !home_ready_d |-> cleared && !pf_clear_busy);

  a_no_flow_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_home_ready |-> !rcfg_busy);

  // modes: directed only through warm-up, and never with every way disabled
  a_mode_code :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_mode != 2'd3);

  a_directed_via_warmup :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_mode == MODE_DIRECTED && mode_d != MODE_DIRECTED |-> mode_d == MODE_WARMUP);

  a_directed_all_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_mode == MODE_DIRECTED && mode_d != MODE_DIRECTED |-> (owed & rcfg_socket_en) == '0);

  a_warmup_from_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_mode == MODE_WARMUP && mode_d != MODE_WARMUP |-> mode_d == MODE_BROADCAST);

  a_link_loss_ends_warmup :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && rcfg_mode == MODE_WARMUP && |(lost & owed & rcfg_socket_en) |=>
      rcfg_mode == MODE_BROADCAST);

  a_warmup_is_flow :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_mode == MODE_WARMUP |-> rcfg_busy);

  a_uerr_to_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && uerr_d && mode_d != MODE_BROADCAST |-> rcfg_mode == MODE_BROADCAST);

  a_ways_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_mode != MODE_BROADCAST |-> rcfg_way_en != '0);

  a_no_way_disable_warmup :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && mode_d == MODE_WARMUP |-> (way_en_d & ~rcfg_way_en) == '0);

  a_way_disable_sweeps :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && mode_d == MODE_DIRECTED && (way_en_d & ~rcfg_way_en) != '0 |-> rcfg_busy);

  // sweep: every set read once after the snapshot has drained, victims only in disabled ways,
  // and the flow ends only when every sweep eviction has retired. The count restarts at each
  // snapshot, because two lost sockets are removed back to back without BUSY falling between.
  logic [$clog2(PF_SETS):0] sweep_reads;
  logic sweep_on;
  wire sweep_read = rcfg_sw_valid && pf_sw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_reads <= '0;
      sweep_on <= 1'b0;
    end else begin
      if (!rcfg_busy || rcfg_snap) begin
        sweep_reads <= '0;
        sweep_on <= 1'b0;
      end else if (sweep_read) begin
        sweep_reads <= sweep_reads + 1'b1;
        sweep_on <= 1'b1;
      end
    end
  end

  a_sweep_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_read |-> rcfg_busy && snap_drained && (rcfg_mode == MODE_DIRECTED || rescue_q) &&
      rcfg_sw_set == sweep_reads[$clog2(PF_SETS)-1:0] && sweep_reads < PF_SETS);

  a_sweep_victim_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_sv_valid && !rcfg_sw_remove |-> rcfg_busy && !rcfg_way_en[rcfg_sv_way]);

  a_sweep_ends_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_d && !rcfg_busy && sweep_on |-> !rcfg_sv_valid && !bie_sw_busy && !trk_sw_busy &&
      (sweep_reads == PF_SETS || rcfg_mode == MODE_BROADCAST));

  // a removal sweep reads every set even when another removal follows with BUSY still high
  logic sw_remove_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sw_remove_d <= 1'b0;
    else sw_remove_d <= rcfg_sw_remove;
  end

  a_remove_sweep_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    sw_remove_d && !rcfg_sw_remove |-> sweep_reads == PF_SETS || rcfg_mode == MODE_BROADCAST);

  // a removal sweep of a socket lost in directed mode reads every set after a filter error, with
  // acceptance held, the socket a broadcast target and only its owned entries evicted
  logic rescue_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rescue_d <= 1'b0;
    else rescue_d <= rescue_q;
  end

  a_rescue_sweep_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    sw_remove_d && !rcfg_sw_remove && rescue_d |-> sweep_reads == PF_SETS);

  a_rescue_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rescue_q |-> rcfg_busy && rcfg_arb_hold && rcfg_mode == MODE_BROADCAST &&
      rcfg_bcast_en == rcfg_socket_en && rcfg_port_req_en != '1 && rcfg_sw_owned);

  a_owned_only_in_rescue :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_sw_owned |-> rescue_q);

  // removal: a socket leaves only at the end of a flow, one at a time, and the ports held for it
  // are released; a second lost socket keeps the controller busy
  a_socket_removed_in_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && (socket_en_d & ~rcfg_socket_en) != '0 |-> busy_d &&
      $onehot(socket_en_d & ~rcfg_socket_en));

  a_removed_ports_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && (socket_en_d & ~rcfg_socket_en) != '0 |-> rcfg_port_req_en == '1);

  // broadcast targets leave out at most the departing socket, and only while it is removed
  a_bcast_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_bcast_en != rcfg_socket_en |-> rcfg_busy && (rcfg_bcast_en & ~rcfg_socket_en) == '0 &&
      $onehot(rcfg_socket_en & ~rcfg_bcast_en));

  logic bcast_drop_held;
  always_comb begin
    bcast_drop_held = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!rcfg_bcast_en[reg_port_socket[p*SOCKET_W+:SOCKET_W]] &&
          rcfg_socket_en[reg_port_socket[p*SOCKET_W+:SOCKET_W]] && rcfg_port_req_en[p])
        bcast_drop_held = 1'b0;
    end
  end

  a_bcast_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_drop_held);

  // grants are refused to one enabled socket, and its removal flush goes out only after the
  // transactions allocated before the refusal have completed
  a_refuse_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_grant_refuse != '0 |-> rcfg_busy &&
      $onehot(rcfg_grant_refuse) && (rcfg_grant_refuse & ~rcfg_socket_en) == '0);

  // the snapshot counts only if the allocation stage already saw the refusal when it was taken
  logic [NUM_SOCKETS-1:0] refuse_d;
  logic refused_snap;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_d <= '0;
      refused_snap <= 1'b0;
    end else begin
      refuse_d <= rcfg_grant_refuse;
      if (rcfg_grant_refuse == '0) refused_snap <= 1'b0;
      else if (rcfg_snap && refuse_d == rcfg_grant_refuse) refused_snap <= 1'b1;
    end
  end

  a_refused_flush_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && rcfg_flush_valid && !flush_valid_d && mode_d != MODE_WARMUP |->
      rcfg_grant_refuse == rcfg_flush_targets && refused_snap && snap_drained);

  a_ports_held_in_flow :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_port_req_en != '1 |-> rcfg_busy);

  a_remove_sweep_directed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_sw_remove |-> rcfg_busy && rcfg_port_req_en != '1);

  // epoch switch: flip only under the hold, with the decode stages empty
  a_epoch_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && rcfg_epoch != epoch_d |-> hold_run >= 3'd2 && !amap_busy_d);

  // the specified limit of the arbiter hold of an epoch switch, which never runs beside a rescue
  a_epoch_hold_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && rcfg_epoch != epoch_d |-> hold_run <= 3'd4);

  a_hold_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_run >= 3'd2 && !amap_busy_d |-> !rcfg_arb_hold && rcfg_epoch != epoch_d);

  a_hold_is_flow :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_arb_hold |-> rcfg_busy);

  // commands
  a_busy_refuses :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_d[0] && busy_d |-> rcfg_refused && rcfg_last_op == last_op_d);

  a_reserved_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_d[0] && op_d[0] > CMD_EPOCH_SWITCH |-> rcfg_refused);

  a_remove_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_d[0] && op_d[0] == CMD_REMOVE_SOCKET && !socket_en_d[arg_d[0][SOCKET_W-1:0]] |->
      rcfg_refused);

  logic flood_d;
  always_ff @(posedge clk) flood_d <= sync_flood_req;

  a_flood_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) command_d[0] && flood_d |-> rcfg_refused);

  a_accept_records_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    command_d[0] && !rcfg_refused |-> rcfg_last_op == op_d[0]);

  a_refusal_logged :
  assert property (@(posedge clk) disable iff (!rst_n) command_d[1] && $past(
      rcfg_refused
  ) |-> rcfg_err_valid && rcfg_err_code == ERR_REFUSED &&
      rcfg_err_addr == {8'd0, arg_d[1], 12'd0, op_d[1]});

  a_error_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_err_valid |-> rcfg_err_code inside {ERR_REFUSED, ERR_LINK_DOWN, ERR_UNEXPECTED});

  c_directed :
  cover property (@(posedge clk) disable iff (!rst_n) rcfg_mode == MODE_DIRECTED);
  c_warmup_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_d == MODE_WARMUP && rcfg_mode == MODE_BROADCAST);
  c_epoch_flip :
  cover property (@(posedge clk) disable iff (!rst_n) started && rcfg_epoch != epoch_d);
  c_epoch_hold_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
    started && rcfg_epoch != epoch_d && hold_run == 3'd4);
  c_refuse_owed :
  cover property (@(posedge clk) disable iff (!rst_n) (rcfg_grant_refuse & owed) != '0);
  c_bcast_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rcfg_bcast_en != rcfg_socket_en);
  c_flush_wait :
  cover property (@(posedge clk) disable iff (!rst_n) rcfg_flush_valid && !prb_flush_ready);
  c_removal_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) rcfg_sw_remove && sweep_read);
  c_rescue_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) rescue_q && sweep_read);
  c_sweep_ended_uerr :
  cover property (@(posedge clk) disable iff (!rst_n)
    sweep_on && busy_d && !rcfg_busy && rcfg_mode == MODE_BROADCAST);

  // verilator lint_on SYNCASYNCNET

endmodule

bind vhn_reconfig vhn_reconfig_chk #(.PF_SETS(PF_SETS)) u_chk (.*);
