module vhn_probe #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    reg_port_socket,
    ras_port_gone,
    ras_port_absent,
    ras_tick,
    reg_probe_limit,
    sync_flood_req,
    egr_prb_held,
    trk_prb_valid,
    trk_prb_tid,
    trk_prb_opc,
    trk_prb_sline,
    trk_prb_targets,
    prb_trk_ready,
    rcfg_flush_valid,
    rcfg_flush_targets,
    prb_flush_ready,
    prb_egr_valid,
    prb_egr_flit,
    egr_prb_ready,
    ing_rsp_valid,
    ing_rsp_hdr,
    prb_done_valid,
    prb_done_tid,
    prb_done_dirty,
    prb_done_holders,
    prb_done_owner_valid,
    prb_done_owner,
    prb_done_lost,
    prb_ack_open,
    prb_unexp_count,
    prb_timeout_sockets,
    prb_err_valid,
    prb_err_code,
    prb_err_addr,
    prb_done_dropped
);

  // shared definitions, of which this module uses a few
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // configuration
  input wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input wire [NUM_PORTS-1:0] ras_port_gone;
  input wire [NUM_PORTS-1:0] ras_port_absent;
  input wire ras_tick;
  input wire [TIMEOUT_LIMIT_W-1:0] reg_probe_limit;

  // probes held by the flood, in the issue window or in an egress queue
  input wire sync_flood_req;
  input wire [NUM_PORTS-1:0] egr_prb_held;

  // probe work from the tracker; targets are sockets
  input wire trk_prb_valid;
  input wire [HTAG_W-1:0] trk_prb_tid;
  input wire [2:0] trk_prb_opc;
  input wire [LINE_ADDR_W-1:0] trk_prb_sline;
  input wire [NUM_SOCKETS-1:0] trk_prb_targets;
  output wire prb_trk_ready;

  // flush-cache probes from reconfiguration
  input wire rcfg_flush_valid;
  input wire [NUM_SOCKETS-1:0] rcfg_flush_targets;
  output wire prb_flush_ready;

  // per-port probe issue to egress; the flit is shared by every lane
  output wire [NUM_PORTS-1:0] prb_egr_valid;
  output wire [PRB_W-1:0] prb_egr_flit;
  input wire [NUM_PORTS-1:0] egr_prb_ready;

  // acknowledgments, one lane per port
  input wire [NUM_PORTS-1:0] ing_rsp_valid;
  input wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;

  // all acknowledgments in, with the holders left after the probe
  output wire prb_done_valid;
  output wire [HTAG_W-1:0] prb_done_tid;
  output wire prb_done_dirty;
  output wire [NUM_SOCKETS-1:0] prb_done_holders;
  output wire prb_done_owner_valid;
  output wire [SOCKET_W-1:0] prb_done_owner;

  // targets answered for by the loss of their socket rather than by an acknowledgment
  output wire [NUM_SOCKETS-1:0] prb_done_lost;

  // per lane, whether a data acknowledgment with the lane's header is expected
  output wire [NUM_PORTS-1:0] prb_ack_open;

  output wire [PORT_W:0] prb_unexp_count;
  output wire [NUM_SOCKETS-1:0] prb_timeout_sockets;

  output wire prb_err_valid;
  output wire [3:0] prb_err_code;
  output wire [LINE_ADDR_W-1:0] prb_err_addr;

  // some target never answered because its socket was lost, before or after the probe
  output wire prb_done_dropped;

  localparam integer TID_W = (TRK_N > 1) ? $clog2(TRK_N) : 1;
  localparam integer SLOTS = 4;

  // socket of each port, and the sockets that have a live port
  wire [NUM_PORTS-1:0] port_live = ~ras_port_gone;
  reg [NUM_SOCKETS-1:0] port_socket_hot[0:NUM_PORTS-1];
  reg [NUM_SOCKETS-1:0] live_sockets;
  reg [NUM_SOCKETS-1:0] absent_sockets;
  reg [NUM_SOCKETS-1:0] gone_sockets;
  integer p;

  always @* begin
    live_sockets = {NUM_SOCKETS{1'b0}};
    absent_sockets = {NUM_SOCKETS{1'b0}};
    gone_sockets = {NUM_SOCKETS{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      port_socket_hot[p] = {NUM_SOCKETS{1'b0}};
      port_socket_hot[p][reg_port_socket[p*SOCKET_W+:SOCKET_W]] = 1'b1;
      if (port_live[p]) begin
        live_sockets = live_sockets | port_socket_hot[p];
      end
      if (ras_port_absent[p]) begin
        absent_sockets = absent_sockets | port_socket_hot[p];
      end else if (!port_live[p]) begin
        gone_sockets = gone_sockets | port_socket_hot[p];
      end
    end
  end

  // a socket whose link has not come up answers with state I and is not recorded as lost
  wire [NUM_SOCKETS-1:0] lost_sockets = ~live_sockets & ~(absent_sockets & ~gone_sockets);

  // job acceptance; a flush goes first
  reg [SLOTS-1:0] slot_valid_q;
  reg [SLOTS-1:0] slot_free_hot;
  integer f;

  always @* begin
    slot_free_hot = {SLOTS{1'b0}};
    for (f = SLOTS - 1; f >= 0; f = f - 1) begin
      if (!slot_valid_q[f]) begin
        slot_free_hot = {SLOTS{1'b0}};
        slot_free_hot[f] = 1'b1;
      end
    end
  end

  wire slot_free = !(&slot_valid_q);
  wire take_flush = rcfg_flush_valid && slot_free;
  wire take_trk = trk_prb_valid && slot_free && !rcfg_flush_valid;

  assign prb_flush_ready = slot_free;
  assign prb_trk_ready   = slot_free && !rcfg_flush_valid;

  wire [NUM_SOCKETS-1:0] job_targets = rcfg_flush_valid ? rcfg_flush_targets : trk_prb_targets;
  reg [NUM_PORTS-1:0] job_ports;
  integer j;

  always @* begin
    for (j = 0; j < NUM_PORTS; j = j + 1) begin
      job_ports[j] = port_live[j] && (|(job_targets & port_socket_hot[j]));
    end
  end

  wire job_alloc = (take_flush || take_trk) && (|job_ports);

  // issue window: the oldest job with a ready lane sends its flit on every ready lane
  reg [2:0] slot_opc_q[0:SLOTS-1];
  reg [HTAG_W-1:0] slot_htag_q[0:SLOTS-1];
  reg [LINE_ADDR_W-1:0] slot_sline_q[0:SLOTS-1];
  reg [NUM_PORTS-1:0] slot_ports_q[0:SLOTS-1];
  reg [SLOTS-1:0] slot_older_q[0:SLOTS-1];
  reg [SLOTS-1:0] slot_can;
  reg [SLOTS-1:0] slot_pick;
  reg [NUM_PORTS-1:0] slot_left[0:SLOTS-1];
  reg [NUM_PORTS-1:0] issue_lanes;
  reg [PRB_W-1:0] issue_flit;
  integer s;
  integer o;

  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_can[s] = slot_valid_q[s] && (|(slot_ports_q[s] & egr_prb_ready & port_live));
    end
    issue_lanes = {NUM_PORTS{1'b0}};
    issue_flit  = {PRB_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_pick[s] = slot_can[s];
      for (o = 0; o < SLOTS; o = o + 1) begin
        if (slot_can[o] && slot_older_q[o][s]) begin
          slot_pick[s] = 1'b0;
        end
      end
      if (slot_pick[s]) begin
        issue_lanes = issue_lanes | (slot_ports_q[s] & egr_prb_ready & port_live);
        issue_flit  = issue_flit | {slot_sline_q[s], slot_htag_q[s], slot_opc_q[s]};
      end
    end

    // lanes whose link went down are dropped without a flit
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_left[s] = slot_ports_q[s] & port_live & ~(slot_pick[s] ? egr_prb_ready : {NUM_PORTS{1'b0}});
    end
  end

  assign prb_egr_valid = issue_lanes;
  assign prb_egr_flit  = issue_flit;

  integer a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {SLOTS{1'b0}};
      for (a = 0; a < SLOTS; a = a + 1) begin
        slot_ports_q[a] <= {NUM_PORTS{1'b0}};
        slot_older_q[a] <= {SLOTS{1'b0}};
      end
    end else begin
      for (a = 0; a < SLOTS; a = a + 1) begin
        if (job_alloc && slot_free_hot[a]) begin
          slot_valid_q[a] <= 1'b1;
          slot_ports_q[a] <= job_ports;
          slot_older_q[a] <= {SLOTS{1'b0}};
        end else if (slot_valid_q[a]) begin
          slot_ports_q[a] <= slot_left[a];
          if (slot_left[a] == {NUM_PORTS{1'b0}}) begin
            slot_valid_q[a] <= 1'b0;
          end
          if (job_alloc) begin
            slot_older_q[a] <= slot_older_q[a] | slot_free_hot;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < SLOTS; a = a + 1) begin
      if (job_alloc && slot_free_hot[a]) begin
        slot_opc_q[a]   <= take_flush ? PRB_FLUSH_CACHE : trk_prb_opc;
        slot_htag_q[a]  <= take_flush ? {HTAG_W{1'b0}} : trk_prb_tid;
        slot_sline_q[a] <= take_flush ? {LINE_ADDR_W{1'b0}} : trk_prb_sline;
      end
    end
  end

  // acknowledgments: each lane clears the bit of its own port's socket
  reg [NUM_PORTS-1:0] ack_valid;
  reg [NUM_PORTS-1:0] ack_data;
  reg [HTAG_W-1:0] ack_tid[0:NUM_PORTS-1];
  reg [RSP_STATE_W-1:0] ack_state[0:NUM_PORTS-1];
  integer l;

  always @* begin
    for (l = 0; l < NUM_PORTS; l = l + 1) begin
      ack_tid[l] = ing_rsp_hdr[l*RSP_HDR_W+RSP_HTAG_LSB+:HTAG_W];
      ack_state[l] = ing_rsp_hdr[l*RSP_HDR_W+RSP_STATE_LSB+:RSP_STATE_W];
      ack_data[l] = (ing_rsp_hdr[l*RSP_HDR_W+RSP_OPC_LSB+:RSP_OPC_W] == RSP_PRB_ACK_DATA);
      ack_valid[l] = ing_rsp_valid[l] && (ack_data[l] ||
          (ing_rsp_hdr[l*RSP_HDR_W+RSP_OPC_LSB+:RSP_OPC_W] == RSP_PRB_ACK));
    end
  end

  // per-transaction state
  reg [TRK_N-1:0] active_q;
  reg [TRK_N-1:0] done_q;
  reg [NUM_SOCKETS-1:0] pending_q[0:TRK_N-1];
  reg [2:0] opc_q[0:TRK_N-1];
  reg [NUM_SOCKETS-1:0] holders_q[0:TRK_N-1];
  reg [TRK_N-1:0] owner_valid_q;
  reg [SOCKET_W-1:0] owner_q[0:TRK_N-1];
  reg [TRK_N-1:0] dirty_q;

  wire [TID_W-1:0] job_row = trk_prb_tid[TID_W-1:0];
  wire [NUM_SOCKETS-1:0] job_pending = trk_prb_targets & live_sockets;

  // acks matched against every entry; several lanes can hit one entry in a cycle
  reg [NUM_PORTS-1:0] ack_expected;
  reg [NUM_SOCKETS-1:0] ack_clear[0:TRK_N-1];
  reg [NUM_SOCKETS-1:0] ack_holders[0:TRK_N-1];
  reg [TRK_N-1:0] ack_owner_valid;
  reg [SOCKET_W-1:0] ack_owner[0:TRK_N-1];
  reg [TRK_N-1:0] ack_dirty;
  reg lane_hit;
  reg [2:0] probe_opc;
  reg [RSP_STATE_W-1:0] state;
  integer e;
  integer k;

  always @* begin
    ack_expected = {NUM_PORTS{1'b0}};
    for (e = 0; e < TRK_N; e = e + 1) begin
      ack_clear[e] = {NUM_SOCKETS{1'b0}};
      ack_holders[e] = {NUM_SOCKETS{1'b0}};
      ack_owner_valid[e] = 1'b0;
      ack_owner[e] = {SOCKET_W{1'b0}};
      ack_dirty[e] = 1'b0;
      probe_opc = opc_q[e];
      for (k = NUM_PORTS - 1; k >= 0; k = k - 1) begin
        state = ack_state[k];
        lane_hit = ack_valid[k] && ({1'b0, ack_tid[k]} == e[HTAG_W:0]) &&
            (|(pending_q[e] & port_socket_hot[k]));
        if (lane_hit) begin
          ack_expected[k] = 1'b1;
          ack_clear[e] = ack_clear[e] | port_socket_hot[k];
          ack_dirty[e] = ack_dirty[e] || ack_data[k];
          if ((state != CST_I) && (probe_opc != PRB_INV)) begin
            ack_holders[e] = ack_holders[e] | port_socket_hot[k];
          end
          if (((probe_opc == PRB_DOWNGRADE) && ((state == CST_M) || (state == CST_O))) ||
              ((probe_opc == PRB_READ) && ((state == CST_M) || (state == CST_O) || (state == CST_E)))) begin
            ack_owner_valid[e] = 1'b1;
            ack_owner[e] = reg_port_socket[k*SOCKET_W+:SOCKET_W];
          end
        end
      end
    end
  end

  // completion pick, one per cycle: round robin over groups of entries, then within the group
  localparam integer GROUP_N = (TRK_N >= 16) ? 16 : TRK_N;
  localparam integer GROUPS = TRK_N / GROUP_N;

  wire [GROUPS-1:0] group_req;
  wire [GROUPS-1:0] group_grant;
  wire [TRK_N-1:0] member_grant;
  wire [TRK_N-1:0] done_grant;
  reg [TID_W-1:0] done_row;
  integer d;

  genvar gi;
  generate
    for (gi = 0; gi < GROUPS; gi = gi + 1) begin : g_done_group
      assign group_req[gi] = |done_q[gi*GROUP_N+:GROUP_N];

      vhn_rr_arb #(
          .N(GROUP_N)
      ) u_member_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(done_q[gi*GROUP_N+:GROUP_N]),
          .advance(group_grant[gi]),
          .grant(member_grant[gi*GROUP_N+:GROUP_N])
      );

      assign done_grant[gi*GROUP_N+:GROUP_N] =
          group_grant[gi] ? member_grant[gi*GROUP_N+:GROUP_N] : {GROUP_N{1'b0}};
    end
  endgenerate

  generate
    if (GROUPS > 1) begin : g_group_arb
      vhn_rr_arb #(
          .N(GROUPS)
      ) u_group_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(group_req),
          .advance(1'b1),
          .grant(group_grant)
      );
    end else begin : g_one_group
      assign group_grant = group_req;
    end
  endgenerate

  always @* begin
    done_row = {TID_W{1'b0}};
    for (d = 0; d < TRK_N; d = d + 1) begin
      if (done_grant[d]) begin
        done_row = done_row | d[TID_W-1:0];
      end
    end
  end

  // a link that goes down answers for its socket, and an empty target vector completes at once
  reg [NUM_SOCKETS-1:0] pending_next[0:TRK_N-1];
  integer n;

  always @* begin
    for (n = 0; n < TRK_N; n = n + 1) begin
      pending_next[n] = pending_q[n] & ~ack_clear[n] & live_sockets;
    end
  end

  // sockets with a probe held by the flood
  reg [NUM_PORTS-1:0] window_ports;
  reg [NUM_PORTS-1:0] held_ports;
  reg [NUM_SOCKETS-1:0] held_sockets;
  integer h;

  always @* begin
    window_ports = {NUM_PORTS{1'b0}};
    for (h = 0; h < SLOTS; h = h + 1) begin
      if (slot_valid_q[h]) begin
        window_ports = window_ports | slot_ports_q[h];
      end
    end
    held_ports = egr_prb_held | (window_ports & {NUM_PORTS{sync_flood_req}});
    held_sockets = {NUM_SOCKETS{1'b0}};
    for (h = 0; h < NUM_PORTS; h = h + 1) begin
      if (held_ports[h]) begin
        held_sockets = held_sockets | port_socket_hot[h];
      end
    end
  end

  // targets answered by a loss, and the age of each wait for the timeout
  reg [NUM_SOCKETS-1:0] lost_q[0:TRK_N-1];
  reg [TIMEOUT_LIMIT_W-1:0] age_q[0:TRK_N-1];
  reg [NUM_SOCKETS-1:0] due_sockets;
  reg [NUM_SOCKETS-1:0] expired_sockets;
  reg [NUM_SOCKETS-1:0] timeout_q;
  integer t;

  // The entries do not record which of their probes have left, so a socket with any probe held
  // by the flood does not time out on any entry.
  always @* begin
    due_sockets = {NUM_SOCKETS{1'b0}};
    for (t = 0; t < TRK_N; t = t + 1) begin
      if (active_q[t] && ras_tick && (reg_probe_limit != {TIMEOUT_LIMIT_W{1'b0}}) &&
          (age_q[t] >= reg_probe_limit - 1'b1)) begin
        due_sockets = due_sockets | pending_q[t];
      end
    end
    expired_sockets = due_sockets & ~held_sockets;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= {NUM_SOCKETS{1'b0}};
      for (t = 0; t < TRK_N; t = t + 1) begin
        lost_q[t] <= {NUM_SOCKETS{1'b0}};
        age_q[t]  <= {TIMEOUT_LIMIT_W{1'b0}};
      end
    end else begin
      timeout_q <= expired_sockets;
      for (t = 0; t < TRK_N; t = t + 1) begin
        if (take_trk && (job_row == t[TID_W-1:0])) begin
          lost_q[t] <= trk_prb_targets & lost_sockets;
          age_q[t] <= {TIMEOUT_LIMIT_W{1'b0}};
        end else begin
          if (active_q[t]) begin
            lost_q[t] <= lost_q[t] | (pending_q[t] & ~ack_clear[t] & lost_sockets);
          end
          if (!active_q[t]) begin
            age_q[t] <= {TIMEOUT_LIMIT_W{1'b0}};
          end else if (ras_tick && (age_q[t] != {TIMEOUT_LIMIT_W{1'b1}})) begin
            age_q[t] <= age_q[t] + 1'b1;
          end
        end
      end
    end
  end

  assign prb_timeout_sockets = timeout_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= {TRK_N{1'b0}};
      done_q   <= {TRK_N{1'b0}};
      for (t = 0; t < TRK_N; t = t + 1) begin
        pending_q[t] <= {NUM_SOCKETS{1'b0}};
      end
    end else begin
      for (t = 0; t < TRK_N; t = t + 1) begin
        if (take_trk && (job_row == t[TID_W-1:0])) begin
          active_q[t]  <= 1'b1;
          pending_q[t] <= job_pending;
        end else begin
          pending_q[t] <= pending_next[t];
          if (active_q[t] && (pending_next[t] == {NUM_SOCKETS{1'b0}})) begin
            active_q[t] <= 1'b0;
            done_q[t]   <= 1'b1;
          end else if (done_grant[t]) begin
            done_q[t] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < TRK_N; t = t + 1) begin
      if (take_trk && (job_row == t[TID_W-1:0])) begin
        opc_q[t] <= trk_prb_opc;
        holders_q[t] <= {NUM_SOCKETS{1'b0}};
        owner_valid_q[t] <= 1'b0;
        dirty_q[t] <= 1'b0;
      end else begin
        holders_q[t] <= holders_q[t] | ack_holders[t];
        if (ack_owner_valid[t]) begin
          owner_valid_q[t] <= 1'b1;
          owner_q[t] <= ack_owner[t];
        end
        dirty_q[t] <= dirty_q[t] || ack_dirty[t];
      end
    end
  end

  // completion: the pick is registered, then its results are read
  reg pick_valid_q;
  reg [TID_W-1:0] pick_row_q;
  reg done_valid_q;
  reg [HTAG_W-1:0] done_tid_q;
  reg done_dirty_q;
  reg [NUM_SOCKETS-1:0] done_holders_q;
  reg done_owner_valid_q;
  reg [SOCKET_W-1:0] done_owner_q;
  reg [NUM_SOCKETS-1:0] done_lost_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= |done_q;
      done_valid_q <= pick_valid_q;
    end
  end

  always @(posedge clk) begin
    if (|done_q) begin
      pick_row_q <= done_row;
    end
    if (pick_valid_q) begin
      done_tid_q <= {{(HTAG_W - TID_W) {1'b0}}, pick_row_q};
      done_dirty_q <= dirty_q[pick_row_q];
      done_holders_q <= holders_q[pick_row_q];
      done_owner_valid_q <= owner_valid_q[pick_row_q];
      done_owner_q <= owner_q[pick_row_q];
      done_lost_q <= lost_q[pick_row_q];
    end
  end

  assign prb_done_valid = done_valid_q;
  assign prb_done_tid = done_tid_q;
  assign prb_done_dirty = done_dirty_q;
  assign prb_done_holders = done_holders_q;
  assign prb_done_owner_valid = done_owner_valid_q;
  assign prb_done_owner = done_owner_q;
  assign prb_done_lost = done_lost_q;
  assign prb_done_dropped = |done_lost_q;

  // the header alone decides, so the data-slot guard does not depend on the lane valid
  reg [NUM_PORTS-1:0] ack_open;
  integer g;

  reg [HTAG_W-1:0] open_tid;

  always @* begin
    for (g = 0; g < NUM_PORTS; g = g + 1) begin
      open_tid = ing_rsp_hdr[g*RSP_HDR_W+RSP_HTAG_LSB+:HTAG_W];
      ack_open[g] = (ing_rsp_hdr[g*RSP_HDR_W+RSP_OPC_LSB+:RSP_OPC_W] == RSP_PRB_ACK_DATA) &&
          ({1'b0, open_tid} < TRK_N[HTAG_W:0]) &&
          (|(pending_q[open_tid[TID_W-1:0]] & port_socket_hot[g]));
    end
  end

  assign prb_ack_open = ack_open;

  // Unexpected acks are dropped, all are counted and the lowest lane is reported. The lanes and
  // their headers are registered first, and the lane is chosen a cycle later, to keep the lane
  // choice and header multiplexer off the path from the ingress through the entry match.
  reg [NUM_PORTS-1:0] unexpected;
  reg [NUM_PORTS-1:0] unexpected_q;
  reg [NUM_PORTS*RSP_HDR_W-1:0] unexpected_hdr_q;

  always @* begin
    unexpected = ack_valid & ~ack_expected;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unexpected_q <= {NUM_PORTS{1'b0}};
    end else begin
      unexpected_q <= unexpected;
    end
  end

  // the headers are taken on any ack, so the capture enable does not wait for the entry match
  always @(posedge clk) begin
    if (|ack_valid) begin
      unexpected_hdr_q <= ing_rsp_hdr;
    end
  end

  reg err_valid_q;
  reg [PORT_W:0] unexp_count_q;
  reg [PORT_W:0] unexp_count;
  reg [PORT_W-1:0] err_port_q;
  reg [RSP_HDR_W-1:0] err_hdr_q;
  reg [PORT_W-1:0] unexpected_port;
  integer u;

  always @* begin
    unexpected_port = {PORT_W{1'b0}};
    unexp_count = {(PORT_W + 1) {1'b0}};
    for (u = NUM_PORTS - 1; u >= 0; u = u - 1) begin
      if (unexpected_q[u]) begin
        unexpected_port = u[PORT_W-1:0];
      end
      unexp_count = unexp_count + {{PORT_W{1'b0}}, unexpected_q[u]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q   <= 1'b0;
      unexp_count_q <= {(PORT_W + 1) {1'b0}};
    end else begin
      err_valid_q   <= |unexpected_q;
      unexp_count_q <= unexp_count;
    end
  end

  always @(posedge clk) begin
    if (|unexpected_q) begin
      err_port_q <= unexpected_port;
      err_hdr_q  <= unexpected_hdr_q[unexpected_port*RSP_HDR_W+:RSP_HDR_W];
    end
  end

  assign prb_unexp_count = unexp_count_q;
  assign prb_err_valid = err_valid_q;
  assign prb_err_code = ERR_UNEXPECTED;
  assign prb_err_addr = {{(LINE_ADDR_W - RSP_HDR_W - 6) {1'b0}}, err_hdr_q, 3'b000, err_port_q};

endmodule
