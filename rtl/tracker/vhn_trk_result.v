module vhn_trk_result #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    rcfg_bcast_en,
    pf_rsp_valid_p3,
    pf_rsp_tid_p3,
    pf_rsp_result_p3,
    pf_rsp_way_p3,
    pf_rsp_state_p3,
    pf_rsp_owner_p3,
    pf_rsp_sharers_p3,
    pf_rsp_uerr_p3,
    prb_done_valid,
    prb_done_tid,
    prb_done_dirty,
    prb_done_holders,
    prb_done_owner_valid,
    prb_done_owner,
    prb_done_lost,
    ent_opc,
    ent_socket,
    ent_bcast,
    ent_upg_data,
    ent_listed,
    ent_lst_state,
    ent_lst_owner,
    ent_targets,
    r_vec,
    r_replay,
    r_has_way,
    r_way,
    r_evict,
    r_ev_miss,
    r_absent,
    r_upg_data,
    r_listed,
    r_lst_state,
    r_lst_owner,
    r_targets,
    r_grant,
    r_mwr_due,
    r_upd_state,
    r_upd_owner,
    r_upd_sharers,
    q_vec,
    q_dirty,
    q_poison,
    q_mwr_due,
    q_grant,
    q_upd_state,
    q_upd_owner,
    q_upd_sharers,
    ent_ev,
    prb_done_dropped,
    look_uerr
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */


  input wire clk;
  input wire rst_n;
  input wire [NUM_SOCKETS-1:0] rcfg_bcast_en;

  input wire pf_rsp_valid_p3;
  input wire [HTAG_W-1:0] pf_rsp_tid_p3;
  input wire [1:0] pf_rsp_result_p3;
  input wire [PF_WAY_W-1:0] pf_rsp_way_p3;
  input wire [1:0] pf_rsp_state_p3;
  input wire [PFE_OWNER_W-1:0] pf_rsp_owner_p3;
  input wire [PFE_SHARERS_W-1:0] pf_rsp_sharers_p3;
  input wire pf_rsp_uerr_p3;

  input wire prb_done_valid;
  input wire [HTAG_W-1:0] prb_done_tid;
  input wire prb_done_dirty;
  input wire [NUM_SOCKETS-1:0] prb_done_holders;
  input wire prb_done_owner_valid;
  input wire [SOCKET_W-1:0] prb_done_owner;
  input wire [NUM_SOCKETS-1:0] prb_done_lost;

  input wire [TRK_N*REQ_OPC_W-1:0] ent_opc;
  input wire [TRK_N*SOCKET_W-1:0] ent_socket;
  input wire [TRK_N-1:0] ent_bcast;
  input wire [TRK_N-1:0] ent_upg_data;
  input wire [TRK_N*NUM_SOCKETS-1:0] ent_listed;
  input wire [TRK_N*PFE_STATE_W-1:0] ent_lst_state;
  input wire [TRK_N*PFE_OWNER_W-1:0] ent_lst_owner;
  input wire [TRK_N*NUM_SOCKETS-1:0] ent_targets;

  // lookup result, one cycle after P3
  output wire [TRK_N-1:0] r_vec;
  output wire r_replay;
  output wire r_has_way;
  output wire [PF_WAY_W-1:0] r_way;
  output wire r_evict;
  output wire r_ev_miss;
  output wire r_absent;
  output wire r_upg_data;
  output wire [NUM_SOCKETS-1:0] r_listed;
  output wire [1:0] r_lst_state;
  output wire [PFE_OWNER_W-1:0] r_lst_owner;
  output reg [NUM_SOCKETS-1:0] r_targets;
  output wire [2:0] r_grant;
  output wire r_mwr_due;
  output wire [PFE_STATE_W-1:0] r_upd_state;
  output wire [PFE_OWNER_W-1:0] r_upd_owner;
  output wire [PFE_SHARERS_W-1:0] r_upd_sharers;

  // probe completion, one cycle after prb_done
  output wire [TRK_N-1:0] q_vec;
  output wire q_dirty;
  output wire q_poison;
  output wire q_mwr_due;
  output wire [2:0] q_grant;
  output wire [PFE_STATE_W-1:0] q_upd_state;
  output wire [PFE_OWNER_W-1:0] q_upd_owner;
  output wire [PFE_SHARERS_W-1:0] q_upd_sharers;
  input wire [TRK_N-1:0] ent_ev;
  input wire prb_done_dropped;
  output wire [TRK_N-1:0] look_uerr;

  reg r_valid_q;
  reg [HTAG_W-1:0] r_tid_q;
  reg [1:0] r_result_q;
  reg [PF_WAY_W-1:0] r_way_q;
  reg [1:0] r_state_q;
  reg [PFE_OWNER_W-1:0] r_owner_q;
  reg [PFE_SHARERS_W-1:0] r_sharers_q;
  reg r_uerr_q;

  reg q_valid_q;
  reg [HTAG_W-1:0] q_tid_q;
  reg q_dirty_q;
  reg [NUM_SOCKETS-1:0] q_holders_q;
  reg q_owner_valid_q;
  reg [SOCKET_W-1:0] q_owner_q;
  reg [NUM_SOCKETS-1:0] q_lost_q;
  reg q_dropped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      q_valid_q <= 1'b0;
    end else begin
      r_valid_q <= pf_rsp_valid_p3;
      q_valid_q <= prb_done_valid;
    end
  end

  always @(posedge clk) begin
    r_tid_q <= pf_rsp_tid_p3;
    r_result_q <= pf_rsp_result_p3;
    r_way_q <= pf_rsp_way_p3;
    r_state_q <= pf_rsp_state_p3;
    r_owner_q <= pf_rsp_owner_p3;
    r_sharers_q <= pf_rsp_sharers_p3;
    r_uerr_q <= pf_rsp_uerr_p3;
    q_tid_q <= prb_done_tid;
    q_dirty_q <= prb_done_dirty;
    q_holders_q <= prb_done_holders;
    q_owner_valid_q <= prb_done_owner_valid;
    q_owner_q <= prb_done_owner;
    q_lost_q <= prb_done_lost;
    q_dropped_q <= prb_done_dropped;
  end

  // entry fields of the two results
  reg [TRK_N-1:0] r_sel;
  reg [TRK_N-1:0] q_sel;
  reg [REQ_OPC_W-1:0] r_opc;
  reg [SOCKET_W-1:0] r_socket;
  reg r_bcast;
  reg r_entry_upg_data;
  reg [REQ_OPC_W-1:0] q_opc;
  reg [SOCKET_W-1:0] q_socket;
  reg [NUM_SOCKETS-1:0] q_listed;
  reg [1:0] q_lst_state;
  reg [PFE_OWNER_W-1:0] q_lst_owner;
  reg [NUM_SOCKETS-1:0] q_targets;
  reg q_bcast;

  integer i;
  always @(*) begin
    r_opc = {REQ_OPC_W{1'b0}};
    r_socket = {SOCKET_W{1'b0}};
    r_bcast = 1'b0;
    r_entry_upg_data = 1'b0;
    q_opc = {REQ_OPC_W{1'b0}};
    q_socket = {SOCKET_W{1'b0}};
    q_listed = {NUM_SOCKETS{1'b0}};
    q_lst_state = PFS_I;
    q_lst_owner = {PFE_OWNER_W{1'b0}};
    q_targets = {NUM_SOCKETS{1'b0}};
    q_bcast = 1'b0;
    for (i = 0; i < TRK_N; i = i + 1) begin
      r_sel[i] = r_valid_q && (r_tid_q == i[HTAG_W-1:0]);
      q_sel[i] = q_valid_q && (q_tid_q == i[HTAG_W-1:0]);
      if (r_sel[i]) begin
        r_opc = r_opc | ent_opc[i*REQ_OPC_W+:REQ_OPC_W];
        r_socket = r_socket | ent_socket[i*SOCKET_W+:SOCKET_W];
        r_bcast = r_bcast | ent_bcast[i];
        r_entry_upg_data = r_entry_upg_data | ent_upg_data[i];
      end
      if (q_sel[i]) begin
        q_opc = q_opc | ent_opc[i*REQ_OPC_W+:REQ_OPC_W];
        q_socket = q_socket | ent_socket[i*SOCKET_W+:SOCKET_W];
        q_listed = q_listed | ent_listed[i*NUM_SOCKETS+:NUM_SOCKETS];
        q_lst_state = q_lst_state | ent_lst_state[i*2+:2];
        q_lst_owner = q_lst_owner | ent_lst_owner[i*PFE_OWNER_W+:PFE_OWNER_W];
        q_targets = q_targets | ent_targets[i*NUM_SOCKETS+:NUM_SOCKETS];
        q_bcast = q_bcast | ent_bcast[i];
      end
    end
  end

  assign r_vec = r_sel;
  assign q_vec = q_sel;

  // lookups that fell back to broadcast, kept per entry for the probe completion
  reg [TRK_N-1:0] look_uerr_q;
  integer u;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_uerr_q <= {TRK_N{1'b0}};
    end else begin
      for (u = 0; u < TRK_N; u = u + 1) begin
        if (r_sel[u]) begin
          look_uerr_q[u] <= r_uerr_q;
        end
      end
    end
  end

  wire q_look_uerr = |(q_sel & look_uerr_q);
  assign look_uerr = look_uerr_q;

  // evictions, in the eviction pool or in general entries borrowed by a sweep
  wire r_is_ev = (r_sel & ent_ev) != {TRK_N{1'b0}};
  wire q_is_ev = (q_sel & ent_ev) != {TRK_N{1'b0}};

  // lookup result
  wire r_hit = (r_result_q == PFR_HIT);
  wire r_alloc_op = !r_is_ev && ((r_opc == REQ_RD_SHARED) || (r_opc == REQ_RD_EXCL) ||
      (r_opc == REQ_UPGRADE));
  wire r_known = r_hit && !r_uerr_q;
  wire r_has_owner = (r_state_q == PFS_EM) || (r_state_q == PFS_O);
  wire [NUM_SOCKETS-1:0] r_owner_oh = r_has_owner ?
      ({{(NUM_SOCKETS - 1) {1'b0}}, 1'b1} << r_owner_q) : {NUM_SOCKETS{1'b0}};
  wire [NUM_SOCKETS-1:0] r_req_oh = {{(NUM_SOCKETS - 1) {1'b0}}, 1'b1} << r_socket;

  assign r_replay = (r_result_q == PFR_REPLAY);
  // after an uncorrectable error only an allocating lookup writes, to free its reserved way
  assign r_has_way = (r_hit && (r_alloc_op || !r_uerr_q)) ||
      (r_alloc_op && ((r_result_q == PFR_MISS) || (r_result_q == PFR_EVICT)));
  assign r_way = r_way_q;
  assign r_evict = (r_result_q == PFR_EVICT);
  assign r_ev_miss = r_is_ev && !r_hit && !r_uerr_q;
  assign r_absent = !r_hit && !r_uerr_q;
  assign r_listed = r_known ? ((r_sharers_q & ~r_owner_oh) | r_owner_oh) : {NUM_SOCKETS{1'b0}};
  assign r_lst_state = r_known ? r_state_q : PFS_I;
  assign r_lst_owner = r_owner_q;

  // a mode other than directed at the lookup, or an uncorrectable error in the set, makes this
  // transaction broadcast, evictions included
  wire r_use_bcast = r_bcast || r_uerr_q;
  wire [NUM_SOCKETS-1:0] r_owner_known = r_known ? r_owner_oh : {NUM_SOCKETS{1'b0}};

  always @(*) begin
    r_targets = {NUM_SOCKETS{1'b0}};
    if (r_is_ev) begin
      r_targets = r_use_bcast ? rcfg_bcast_en : r_listed;
    end else begin
      case (r_opc)
        REQ_RD_SHARED: begin
          r_targets = r_use_bcast ? (rcfg_bcast_en & ~r_req_oh) : (r_owner_known & ~r_req_oh);
        end
        REQ_RD_EXCL, REQ_UPGRADE: begin
          r_targets = (r_use_bcast ? rcfg_bcast_en : r_listed) & ~r_req_oh;
        end
        REQ_NC_READ: begin
          r_targets = r_use_bcast ? rcfg_bcast_en : r_owner_known;
        end
        REQ_NC_WRITE, REQ_ATOMIC: begin
          r_targets = r_use_bcast ? rcfg_bcast_en : r_listed;
        end
        default: begin
          r_targets = {NUM_SOCKETS{1'b0}};
        end
      endcase
    end
  end

  // an upgrade whose copy is not listed reads memory and completes as a read exclusive
  assign r_upg_data = !r_is_ev && (r_opc == REQ_UPGRADE) && !r_entry_upg_data &&
      (r_use_bcast || ((r_listed & r_req_oh) == {NUM_SOCKETS{1'b0}}));

  vhn_trk_outcome u_r_outcome (
      .opc(r_opc),
      .is_ev(r_is_ev),
      .socket(r_socket),
      .listed(r_listed),
      .lst_state(r_lst_state),
      .lst_owner(r_lst_owner),
      .targets(r_targets),
      .probed(1'b0),
      .holders({NUM_SOCKETS{1'b0}}),
      .owner_valid(1'b0),
      .owner({SOCKET_W{1'b0}}),
      .dirty(1'b0),
      .grant(r_grant),
      .upd_state(r_upd_state),
      .upd_owner(r_upd_owner),
      .upd_sharers(r_upd_sharers),
      .mwr_due(r_mwr_due)
  );

  // probe completion, poisoned when no other socket gave dirty data and the listed owner was lost
  wire q_has_owner = (q_lst_state == PFS_EM) || (q_lst_state == PFS_O);
  wire [NUM_SOCKETS-1:0] q_owner_oh = q_has_owner ?
      ({{(NUM_SOCKETS - 1) {1'b0}}, 1'b1} << q_lst_owner) : {NUM_SOCKETS{1'b0}};

  // A transaction looked up outside directed mode, or whose lookup read an uncorrectable error,
  // has no owner to go by, so any target lost before its answer may have held the dirty data.
  assign q_poison = !q_dirty_q && ((|(q_lost_q & q_owner_oh)) ||
      ((q_bcast || q_look_uerr) && q_dropped_q));
  assign q_dirty  = q_dirty_q;

  vhn_trk_outcome u_q_outcome (
      .opc(q_opc),
      .is_ev(q_is_ev),
      .socket(q_socket),
      .listed(q_listed),
      .lst_state(q_lst_state),
      .lst_owner(q_lst_owner),
      .targets(q_targets),
      .probed(1'b1),
      .holders(q_holders_q),
      .owner_valid(q_owner_valid_q),
      .owner(q_owner_q),
      .dirty(q_dirty_q || q_poison),
      .grant(q_grant),
      .upd_state(q_upd_state),
      .upd_owner(q_upd_owner),
      .upd_sharers(q_upd_sharers),
      .mwr_due(q_mwr_due)
  );

endmodule
