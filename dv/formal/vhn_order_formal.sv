module vhn_order_formal #(
    parameter integer TRK_N = 4
) (
    clk,
    rst_n,
    rcfg_epoch,
    alloc_valid,
    alloc_tid,
    alloc_port,
    alloc_flit,
    alloc_err,
    wr_done_valid,
    wr_done_tid,
    wr_resp_valid,
    wr_resp_line,
    rel_valid,
    rel_tid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // each entry has a write-buffer line of its own index
  localparam integer WB_LINES = TRK_N;
  localparam integer LINE_W = $clog2(WB_LINES);

  input logic clk;
  input logic rst_n;
  input logic rcfg_epoch;
  input logic alloc_valid;
  input logic [HTAG_W-1:0] alloc_tid;
  input logic [PORT_W-1:0] alloc_port;
  input logic [REQ_W-1:0] alloc_flit;
  input logic alloc_err;
  input logic wr_done_valid;
  input logic [HTAG_W-1:0] wr_done_tid;
  input logic wr_resp_valid;
  input logic [LINE_W-1:0] wr_resp_line;
  input logic [1:0] rel_valid;
  input logic [2*HTAG_W-1:0] rel_tid;

  logic [TRK_N-1:0] ord_hold;
  logic [TRK_N-1:0] ord_resp_wait;
  logic flip_ok;

  // entry fields, written at allocation
  logic [PORT_W-1:0] port_q[TRK_N];
  logic [STREAM_W-1:0] stream_q[TRK_N];
  logic [TRK_N-1:0] epoch_q;
  logic [TRK_N*PORT_W-1:0] ent_port;
  logic [TRK_N*STREAM_W-1:0] ent_stream;

  for (genvar g = 0; g < TRK_N; g++) begin : g_field
    assign ent_port[g*PORT_W+:PORT_W] = port_q[g];
    assign ent_stream[g*STREAM_W+:STREAM_W] = stream_q[g];
  end

  vhn_trk_order #(
      .TRK_N   (TRK_N),
      .WB_LINES(WB_LINES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcfg_epoch   (rcfg_epoch),
      .alloc_valid  (alloc_valid),
      .alloc_tid    (alloc_tid),
      .alloc_port   (alloc_port),
      .alloc_flit   (alloc_flit),
      .alloc_epoch  (rcfg_epoch),
      .alloc_err    (alloc_err),
      .ent_port     (ent_port),
      .ent_stream   (ent_stream),
      .ent_epoch    (epoch_q),
      .wr_done_valid(wr_done_valid),
      .wr_done_tid  (wr_done_tid),
      .wr_done_line (wr_done_tid[LINE_W-1:0]),
      .wr_done_moved(1'b0),
      .wr_done_from ('0),
      .wr_resp_valid(wr_resp_valid),
      .wr_resp_line (wr_resp_line),
      .rel_valid    (rel_valid),
      .rel_tid      (rel_tid),
      .ord_hold     (ord_hold),
      .ord_resp_wait(ord_resp_wait),
      .flip_ok      (flip_ok)
  );

  `include "vhn_formal_reset.svh"

  // what the entries have done
  wire [3:0] alloc_opc = alloc_flit[REQ_OPC_LSB+:REQ_OPC_W];
  wire alloc_ok = alloc_valid && !alloc_err;
  wire alloc_posted = alloc_ok && alloc_opc == REQ_NC_WRITE && alloc_flit[REQ_POSTED_BIT];
  wire alloc_barrier = alloc_ok && (alloc_opc == REQ_FENCE || alloc_opc == REQ_FLUSH);

  logic [TRK_N-1:0] live_q;
  logic [TRK_N-1:0] posted_q;
  logic [TRK_N-1:0] barrier_q;
  logic [TRK_N-1:0] released_q;
  logic [TRK_N-1:0] performed_q;
  logic [TRK_N-1:0] responded_q;
  logic [TRK_N-1:0] rel_vec;
  logic [TRK_N-1:0] alloc_vec;
  logic flip_ok_q;
  logic epoch_q1;
  logic alloc_q;

  always_comb begin
    rel_vec = '0;
    for (int k = 0; k < 2; k++) begin
      if (rel_valid[k] && int'(rel_tid[k*HTAG_W+:HTAG_W]) < TRK_N) begin
        rel_vec[rel_tid[k*HTAG_W+:HTAG_W]] = 1'b1;
      end
    end
    alloc_vec = '0;
    if (alloc_valid && int'(alloc_tid) < TRK_N) alloc_vec[alloc_tid] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      posted_q <= '0;
      barrier_q <= '0;
      released_q <= '0;
      performed_q <= '0;
      responded_q <= '0;
      epoch_q <= '0;
      flip_ok_q <= 1'b0;
      epoch_q1 <= 1'b0;
      alloc_q <= 1'b0;
      for (int i = 0; i < TRK_N; i++) begin
        port_q[i]   <= '0;
        stream_q[i] <= '0;
      end
    end else begin
      flip_ok_q <= flip_ok;
      epoch_q1  <= rcfg_epoch;
      alloc_q   <= alloc_valid;
      for (int i = 0; i < TRK_N; i++) begin
        if (alloc_vec[i]) begin
          live_q[i] <= 1'b1;
          posted_q[i] <= alloc_posted;
          barrier_q[i] <= alloc_barrier;
          released_q[i] <= 1'b0;
          performed_q[i] <= 1'b0;
          responded_q[i] <= 1'b0;
          port_q[i] <= alloc_port;
          stream_q[i] <= alloc_flit[REQ_STREAM_LSB+:STREAM_W];
          epoch_q[i] <= rcfg_epoch;
        end else begin
          if (rel_vec[i]) live_q[i] <= 1'b0;
          if (live_q[i] && !ord_hold[i]) released_q[i] <= 1'b1;
          if (wr_done_valid && int'(wr_done_tid) == i) performed_q[i] <= 1'b1;
          if (wr_resp_valid && int'(wr_resp_line) == i) responded_q[i] <= 1'b1;
        end
      end
    end
  end

  // only the opcode and the posted-write fields of a request reach the order unit
  localparam [REQ_W-1:0] FLIT_USED = (REQ_W'((1 << REQ_OPC_W) - 1) << REQ_OPC_LSB)
      | (REQ_W'((1 << STREAM_W) - 1) << REQ_STREAM_LSB) | (REQ_W'(1) << REQ_RELAXED_BIT)
      | (REQ_W'(1) << REQ_POSTED_BIT);
  wire [REQ_W-1:0] flit_used = FLIT_USED;

  // Entries are allocated free, from any source and stream, in the current epoch, which flips only
  // while flip_ok has been high and nothing is allocated around the flip.
  always_comb begin
    if (alloc_valid) begin
      assume (int'(alloc_tid) < TRK_N && (!live_q[alloc_tid] || rel_vec[alloc_tid]));
      assume ((alloc_flit & ~flit_used) == '0);
    end
    if (!first_q && rcfg_epoch != epoch_q1) assume (flip_ok_q && !alloc_q && !alloc_valid);
  end

  // A posted write is performed once after its hold has fallen, and answered once after that. A
  // posted write retires after its answer, or unperformed once released (a lost requester), and a
  // barrier once released. Other requests retire at any time.
  always_comb begin
    if (wr_done_valid) begin
      assume (int'(wr_done_tid) < TRK_N && live_q[wr_done_tid] && !performed_q[wr_done_tid]);
      if (posted_q[wr_done_tid]) assume (released_q[wr_done_tid] && !rel_vec[wr_done_tid]);
    end
    if (wr_resp_valid) begin
      assume (live_q[wr_resp_line] && posted_q[wr_resp_line] && performed_q[wr_resp_line]
              && !responded_q[wr_resp_line]);
    end
    for (int k = 0; k < 2; k++) begin
      if (rel_valid[k]) assume (int'(rel_tid[k*HTAG_W+:HTAG_W]) < TRK_N);
    end
    if (rel_valid[0] && rel_valid[1]) assume (rel_tid[0+:HTAG_W] != rel_tid[HTAG_W+:HTAG_W]);
    for (int i = 0; i < TRK_N; i++) begin
      if (rel_vec[i]) begin
        assume (live_q[i]);
        if (posted_q[i]) assume (responded_q[i] || (released_q[i] && !performed_q[i]));
        if (barrier_q[i]) assume (released_q[i]);
      end
    end
  end

  // allocation order: older_q[i][j] is set while entry j was allocated before entry i
  logic [TRK_N-1:0] older_q[TRK_N];
  logic [TRK_N-1:0] relaxed_q;
  logic [TRK_N-1:0] fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TRK_N; i++) older_q[i] <= '0;
      relaxed_q <= '0;
      fence_q   <= '0;
    end else begin
      for (int i = 0; i < TRK_N; i++) begin
        if (alloc_vec[i]) begin
          older_q[i]   <= live_q & ~rel_vec;
          relaxed_q[i] <= alloc_flit[REQ_RELAXED_BIT];
          fence_q[i]   <= alloc_ok && alloc_opc == REQ_FENCE;
        end else begin
          older_q[i] <= older_q[i] & ~alloc_vec;
        end
      end
    end
  end

  // What each entry must wait for, from the rules of the posted-write order. An open fence, and a
  // previous barrier of the same kind, count until their own hold has fallen.
  logic [TRK_N-1:0] open_write;
  logic [TRK_N-1:0] fence_done;
  logic [TRK_N-1:0] flush_done;
  logic [TRK_N-1:0] blocked;

  always_comb begin
    for (int i = 0; i < TRK_N; i++) begin
      open_write[i] = live_q[i] && posted_q[i] && !performed_q[i];
    end
    for (int w = 0; w < TRK_N; w++) begin
      fence_done[w] = 1'b1;
      flush_done[w] = 1'b1;
      for (int x = 0; x < TRK_N; x++) begin
        if (older_q[w][x] && port_q[x] == port_q[w]) begin
          if (open_write[x]) fence_done[w] = 1'b0;
          if (live_q[x] && posted_q[x]) flush_done[w] = 1'b0;
        end
      end
    end
    for (int w = 0; w < TRK_N; w++) begin
      blocked[w] = 1'b0;
      for (int x = 0; x < TRK_N; x++) begin
        if (older_q[w][x] && port_q[x] == port_q[w] && posted_q[w]) begin
          if (open_write[x] && !relaxed_q[w] && !relaxed_q[x] && stream_q[x] == stream_q[w]) begin
            blocked[w] = 1'b1;
          end
          if (open_write[x] && epoch_q[x] != epoch_q[w]) blocked[w] = 1'b1;
          if (live_q[x] && barrier_q[x] && fence_q[x] && ord_hold[x]) blocked[w] = 1'b1;
        end
        if (older_q[w][x] && port_q[x] == port_q[w] && barrier_q[w] && live_q[x] && barrier_q[x]
            && fence_q[x] == fence_q[w] && ord_hold[x]) begin
          blocked[w] = 1'b1;
        end
      end
      if (barrier_q[w] && (fence_q[w] ? !fence_done[w] : !flush_done[w])) blocked[w] = 1'b1;
    end
  end

  // O1: no entry passes the order. O2: a hold ends within ORDER_LAG cycles once nothing older
  // that it must wait for is left, so every hold is bounded by the entries ahead of it. O3: once a
  // hold has fallen it stays low until the write is performed.
  // The epoch hold of a performed write that still waits for its response rises again after two
  // flips, because its epoch bit then matches the current epoch. The tracker reads the hold only in
  // the order wait, which a write leaves before it is performed, so O2 stops at the performance.
  localparam integer ORDER_LAG = 3;
  logic [2:0] free_age_q[TRK_N];

  for (genvar g = 0; g < TRK_N; g++) begin : g_order
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_age_q[g] <= '0;
      end else if (live_q[g] && !alloc_vec[g] && !blocked[g]) begin
        free_age_q[g] <= (free_age_q[g] != '1) ? free_age_q[g] + 1'b1 : free_age_q[g];
      end else begin
        free_age_q[g] <= '0;
      end
    end

    always_comb begin
      if (check && live_q[g]) begin
        if (!ord_hold[g]) assert (!blocked[g]);
        if (!performed_q[g] && int'(free_age_q[g]) >= ORDER_LAG) assert (!ord_hold[g]);
        if (!performed_q[g] && released_q[g]) assert (!ord_hold[g]);
      end
    end
  end

  // Invariants for the induction. They tie the counts, tags, chain pointers and wait bits of the
  // unit to what the harness has seen, and are proved with the order properties.
  logic [TRK_N-1:0] in_stream;
  logic [TRK_N-1:0] younger_in_stream;
  logic [TRK_N-1:0] older_in_stream;
  logic [TRK_N-1:0] d_posted;
  logic [TRK_N-1:0] d_open;

  always_comb begin
    d_posted = dut.posted_q;
    d_open   = dut.unperformed_q;
    for (int i = 0; i < TRK_N; i++) in_stream[i] = live_q[i] && posted_q[i] && !relaxed_q[i];
    for (int i = 0; i < TRK_N; i++) begin
      younger_in_stream[i] = 1'b0;
      older_in_stream[i]   = 1'b0;
      for (int j = 0; j < TRK_N; j++) begin
        if (in_stream[i] && in_stream[j] && port_q[j] == port_q[i] && stream_q[j] == stream_q[i]) begin
          if (older_q[j][i]) younger_in_stream[i] = 1'b1;
          if (older_q[i][j] && !performed_q[j]) older_in_stream[i] = 1'b1;
        end
      end
    end
  end

  function automatic logic [TRK_N-1:0] of_port(logic [PORT_W-1:0] port);
    for (int x = 0; x < TRK_N; x++) of_port[x] = port_q[x] == port;
  endfunction

  function automatic logic [TRK_N-1:0] owned_by(int owner, logic fence);
    for (int x = 0; x < TRK_N; x++) begin
      owned_by[x] = fence ? (int'(dut.fence_owner_q[x]) == owner) :
          (int'(dut.flush_owner_q[x]) == owner);
    end
  endfunction

  always_comb begin
    if (check) begin
      // allocation order is a total order of the live entries
      for (int i = 0; i < TRK_N; i++) begin
        assert (!older_q[i][i]);
        for (int j = 0; j < TRK_N; j++) begin
          if (live_q[i] && live_q[j] && i != j) assert (older_q[i][j] != older_q[j][i]);
          for (int k = 0; k < TRK_N; k++) begin
            if (live_q[i] && live_q[j] && live_q[k] && older_q[i][j] && older_q[j][k]) begin
              assert (older_q[i][k]);
            end
          end
        end
      end

      for (int i = 0; i < TRK_N; i++) begin
        // harness history
        if (live_q[i]) begin
          assert (!(posted_q[i] && barrier_q[i]));
          assert (!fence_q[i] || barrier_q[i]);
          assert (!responded_q[i] || performed_q[i]);
          if (posted_q[i] && performed_q[i]) assert (released_q[i]);
          if (released_q[i]) assert (!blocked[i]);
        end

        // entry state
        assert (dut.posted_q[i] == (live_q[i] && posted_q[i]));
        assert (dut.unperformed_q[i] == (live_q[i] && posted_q[i] && !performed_q[i]));
        assert (dut.resp_due_q[i] == (live_q[i] && posted_q[i] && !responded_q[i]));
        if (live_q[i] && posted_q[i]) begin
          assert (dut.line_known_q[i] == performed_q[i]);
          if (performed_q[i]) assert (int'(dut.buf_line_q[i]) == i);
        end
        if (dut.fence_open_q[i]) assert (live_q[i] && fence_q[i] && !released_q[i]);
        if (dut.flush_open_q[i]) begin
          assert (live_q[i] && barrier_q[i] && !fence_q[i] && !released_q[i]);
        end

        // stream chain
        assert (dut.stream_last_q[i] == (in_stream[i] && !performed_q[i] && !younger_in_stream[i]));
        if (in_stream[i] && !performed_q[i] && older_in_stream[i]) assert (dut.stream_wait_q[i]);
        if (d_posted[i] && dut.stream_wait_q[i]) begin
          assert (in_stream[i] && int'(dut.stream_pred_q[i]) < TRK_N);
          assert (in_stream[dut.stream_pred_q[i]] && !performed_q[dut.stream_pred_q[i]]);
          assert (port_q[dut.stream_pred_q[i]] == port_q[i]);
          assert (stream_q[dut.stream_pred_q[i]] == stream_q[i]);
          assert (older_q[i][dut.stream_pred_q[i]]);
          for (int j = 0; j < TRK_N; j++) begin
            if (in_stream[j] && port_q[j] == port_q[i] && stream_q[j] == stream_q[i]
                && older_q[i][j]) begin
              assert (int'(dut.stream_pred_q[i]) == j || older_q[dut.stream_pred_q[i]][j]);
            end
          end
        end

        // fence wait of a write
        if (d_posted[i] && dut.fence_wait_q[i]) begin
          assert (int'(dut.fence_pred_q[i]) < TRK_N);
          assert (dut.fence_open_q[dut.fence_pred_q[i]]);
          assert (port_q[dut.fence_pred_q[i]] == port_q[i] && older_q[i][dut.fence_pred_q[i]]);
        end
        for (int f = 0; f < TRK_N; f++) begin
          if (d_posted[i] && dut.fence_open_q[f] && port_q[f] == port_q[i] && older_q[i][f]) begin
            assert (dut.fence_wait_q[i]);
            assert (int'(dut.fence_pred_q[i]) == f || older_q[dut.fence_pred_q[i]][f]);
          end
        end

        // writes taken by a barrier
        if (d_open[i] && dut.fence_tag_q[i]) begin
          assert (int'(dut.fence_owner_q[i]) < TRK_N);
          assert (dut.fence_open_q[dut.fence_owner_q[i]]);
          assert (port_q[dut.fence_owner_q[i]] == port_q[i]);
          assert (older_q[dut.fence_owner_q[i]][i]);
        end
        if (d_posted[i] && dut.flush_tag_q[i]) begin
          assert (int'(dut.flush_owner_q[i]) < TRK_N);
          assert (dut.flush_open_q[dut.flush_owner_q[i]]);
          assert (port_q[dut.flush_owner_q[i]] == port_q[i]);
          assert (older_q[dut.flush_owner_q[i]][i]);
        end
        if (dut.fence_open_q[i]) begin
          assert (int'(dut.count_q[i]) == $countones(d_open & dut.fence_tag_q & owned_by(i, 1'b1)));
          for (int x = 0; x < TRK_N; x++) begin
            if (d_open[x] && port_q[x] == port_q[i] && older_q[i][x]) begin
              assert (dut.fence_tag_q[x]);
              assert (int'(dut.fence_owner_q[x]) == i || older_q[i][dut.fence_owner_q[x]]);
            end
          end
        end
        if (dut.flush_open_q[i]) begin
          assert (int'(dut.count_q[i]) == $countones(
              d_posted & dut.flush_tag_q & owned_by(i, 1'b0)
          ));
          for (int x = 0; x < TRK_N; x++) begin
            if (d_posted[x] && port_q[x] == port_q[i] && older_q[i][x]) begin
              assert (dut.flush_tag_q[x]);
              assert (int'(dut.flush_owner_q[x]) == i || older_q[i][dut.flush_owner_q[x]]);
            end
          end
        end

        // previous barrier of the same kind
        if (dut.fence_open_q[i] && dut.barrier_wait_q[i]) begin
          assert (int'(dut.barrier_pred_q[i]) < TRK_N);
          assert (dut.fence_open_q[dut.barrier_pred_q[i]]);
          assert (port_q[dut.barrier_pred_q[i]] == port_q[i]);
          assert (older_q[i][dut.barrier_pred_q[i]]);
        end
        if (dut.flush_open_q[i] && dut.barrier_wait_q[i]) begin
          assert (int'(dut.barrier_pred_q[i]) < TRK_N);
          assert (dut.flush_open_q[dut.barrier_pred_q[i]]);
          assert (port_q[dut.barrier_pred_q[i]] == port_q[i]);
          assert (older_q[i][dut.barrier_pred_q[i]]);
        end
        for (int f = 0; f < TRK_N; f++) begin
          if (port_q[f] == port_q[i] && older_q[i][f] && ((dut.fence_open_q[i] && dut.fence_open_q[f])
              || (dut.flush_open_q[i] && dut.flush_open_q[f]))) begin
            assert (dut.barrier_wait_q[i]);
            assert (int'(dut.barrier_pred_q[i]) == f || older_q[dut.barrier_pred_q[i]][f]);
          end
        end
        if (dut.fence_ready_q[i] && dut.fence_open_q[i]) begin
          assert (dut.count_q[i] == '0 && !dut.barrier_wait_q[i]);
        end
        if (dut.flush_ready_q[i] && dut.flush_open_q[i]) begin
          assert (dut.count_q[i] == '0 && !dut.barrier_wait_q[i]);
        end

        // last barrier of each kind of the source
        if (dut.fence_open_q[i]) begin
          assert (dut.last_fence_ok_q[port_q[i]]);
          assert (int'(dut.last_fence_q[port_q[i]]) < TRK_N);
          assert (dut.fence_open_q[dut.last_fence_q[port_q[i]]]);
          assert (port_q[dut.last_fence_q[port_q[i]]] == port_q[i]);
          assert (int'(dut.last_fence_q[port_q[i]]) == i || older_q[dut.last_fence_q[port_q[i]]][i]);
        end
        if (dut.flush_open_q[i]) begin
          assert (dut.last_flush_ok_q[port_q[i]]);
          assert (int'(dut.last_flush_q[port_q[i]]) < TRK_N);
          assert (dut.flush_open_q[dut.last_flush_q[port_q[i]]]);
          assert (port_q[dut.last_flush_q[port_q[i]]] == port_q[i]);
          assert (int'(dut.last_flush_q[port_q[i]]) == i || older_q[dut.last_flush_q[port_q[i]]][i]);
        end

        // writes of the previous epoch are older than those of the current one
        for (int j = 0; j < TRK_N; j++) begin
          if (d_open[i] && d_open[j] && port_q[i] == port_q[j] && epoch_q[i] != rcfg_epoch
              && epoch_q[j] == rcfg_epoch) begin
            assert (older_q[j][i]);
          end
        end
      end

      // counts of each source
      for (int s = 0; s < NUM_PORTS; s++) begin
        assert (int'(dut.fence_free_q[s]) == $countones(d_open & ~dut.fence_tag_q & of_port(s)));
        assert (int'(dut.flush_free_q[s]) == $countones(d_posted & ~dut.flush_tag_q & of_port(s)));
        assert (int'(dut.epoch_count_q[2*s]) == $countones(d_open & ~epoch_q & of_port(s)));
        assert (int'(dut.epoch_count_q[2*s+1]) == $countones(d_open & epoch_q & of_port(s)));
        if (dut.flip_ok_q) assert (dut.epoch_count_q[2*s+!epoch_q1] == '0);
      end
    end
  end

  // an older write of the same source performed while the entry waits
  logic [TRK_N-1:0] write_ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ahead_q <= '0;
    end else begin
      for (int i = 0; i < TRK_N; i++) begin
        if (alloc_vec[i]) begin
          write_ahead_q[i] <= 1'b0;
        end else if (wr_done_valid && older_q[i][wr_done_tid] && posted_q[wr_done_tid]
                     && port_q[wr_done_tid] == port_q[i]) begin
          write_ahead_q[i] <= 1'b1;
        end
      end
    end
  end

  // One trace of a whole fence and flush sequence of a source: a fence released after an older
  // write was performed, and a flush and a younger write both released after the fence.
  logic full_sequence;

  always_comb begin
    full_sequence = 1'b0;
    for (int f = 0; f < TRK_N; f++) begin
      for (int l = 0; l < TRK_N; l++) begin
        for (int w = 0; w < TRK_N; w++) begin
          if (live_q[f] && barrier_q[f] && fence_q[f] && released_q[f] && write_ahead_q[f]
              && live_q[l] && barrier_q[l] && !fence_q[l] && released_q[l] && older_q[l][f]
              && write_ahead_q[l] && live_q[w] && posted_q[w] && released_q[w] && older_q[w][f]
              && port_q[l] == port_q[f] && port_q[w] == port_q[f]) begin
            full_sequence = 1'b1;
          end
        end
      end
    end
  end

  // a write held behind another, a fence and a flush reach the end of their holds, and a performed
  // write is held again
  always_comb begin
    if (check) begin
      cover (full_sequence);
      for (int i = 0; i < TRK_N; i++) begin
        cover (live_q[i] && posted_q[i] && performed_q[i] && ord_hold[i]);
        cover (live_q[i] && posted_q[i] && released_q[i] && older_q[i] != '0 && performed_q != '0);
        cover (live_q[i] && barrier_q[i] && fence_q[i] && released_q[i] && older_q[i] != '0);
        cover (live_q[i] && barrier_q[i] && !fence_q[i] && released_q[i] && older_q[i] != '0);
      end
    end
  end

endmodule
