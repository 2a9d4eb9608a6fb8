module vhn_trk_order #(
    parameter integer TRK_N = 128,
    parameter integer WB_LINES = 64
) (
    clk,
    rst_n,
    rcfg_epoch,
    alloc_valid,
    alloc_tid,
    alloc_port,
    alloc_flit,
    alloc_epoch,
    alloc_err,
    ent_port,
    ent_stream,
    ent_epoch,
    wr_done_valid,
    wr_done_tid,
    wr_done_line,
    wr_done_moved,
    wr_done_from,
    wr_resp_valid,
    wr_resp_line,
    rel_valid,
    rel_tid,
    ord_hold,
    ord_resp_wait,
    flip_ok
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LINE_W = $clog2(WB_LINES);
  localparam integer COUNT_W = $clog2(TRK_N + 1);
  localparam integer SRC_N = NUM_PORTS;
  localparam integer EVENT_N = 3;

  input wire clk;
  input wire rst_n;
  input wire rcfg_epoch;

  // request allocation, cycle 5
  input wire alloc_valid;
  input wire [HTAG_W-1:0] alloc_tid;
  input wire [PORT_W-1:0] alloc_port;
  // only the opcode and the posted-write fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] alloc_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire alloc_epoch;
  input wire alloc_err;

  // fields of allocated entries
  input wire [TRK_N*PORT_W-1:0] ent_port;
  input wire [TRK_N*STREAM_W-1:0] ent_stream;
  input wire [TRK_N-1:0] ent_epoch;

  // performed writes, their write-buffer lines, and write responses by line
  input wire wr_done_valid;
  input wire [HTAG_W-1:0] wr_done_tid;
  input wire [LINE_W-1:0] wr_done_line;
  input wire wr_done_moved;
  input wire [LINE_W-1:0] wr_done_from;
  input wire wr_resp_valid;
  input wire [LINE_W-1:0] wr_resp_line;

  // request-pool retirements of the previous cycle
  input wire [1:0] rel_valid;
  input wire [2*HTAG_W-1:0] rel_tid;

  // a posted write may not pull, and a barrier may not answer, while its hold is high
  output wire [TRK_N-1:0] ord_hold;
  output wire [TRK_N-1:0] ord_resp_wait;
  output wire flip_ok;

  integer i;
  integer j;
  integer s;

  // allocation
  wire [3:0] alloc_opc = alloc_flit[REQ_OPC_LSB+:REQ_OPC_W];
  wire alloc_ok = alloc_valid && !alloc_err;
  wire alloc_posted = alloc_ok && (alloc_opc == REQ_NC_WRITE) && alloc_flit[REQ_POSTED_BIT];
  wire alloc_in_stream = alloc_posted && !alloc_flit[REQ_RELAXED_BIT];
  wire alloc_fence = alloc_ok && (alloc_opc == REQ_FENCE);
  wire alloc_flush = alloc_ok && (alloc_opc == REQ_FLUSH);
  wire [STREAM_W-1:0] alloc_stream = alloc_flit[REQ_STREAM_LSB+:STREAM_W];
  wire [PORT_W:0] alloc_epoch_index = {alloc_port, alloc_epoch};
  wire [TRK_N-1:0] alloc_vec = alloc_valid ?
      ({{(TRK_N - 1) {1'b0}}, 1'b1} << alloc_tid) : {TRK_N{1'b0}};

  // per-entry state
  reg [TRK_N-1:0] posted_q;
  reg [TRK_N-1:0] unperformed_q;
  reg [TRK_N-1:0] resp_due_q;
  reg [TRK_N-1:0] stream_last_q;
  reg [TRK_N-1:0] line_known_q;
  reg [LINE_W-1:0] buf_line_q[0:TRK_N-1];
  reg [TRK_N-1:0] stream_wait_q;
  reg [HTAG_W-1:0] stream_pred_q[0:TRK_N-1];
  reg [TRK_N-1:0] fence_wait_q;
  reg [HTAG_W-1:0] fence_pred_q[0:TRK_N-1];
  reg [TRK_N-1:0] fence_tag_q;
  reg [HTAG_W-1:0] fence_owner_q[0:TRK_N-1];
  reg [TRK_N-1:0] flush_tag_q;
  reg [HTAG_W-1:0] flush_owner_q[0:TRK_N-1];
  reg [TRK_N-1:0] fence_open_q;
  reg [TRK_N-1:0] flush_open_q;
  reg [TRK_N-1:0] barrier_wait_q;
  reg [HTAG_W-1:0] barrier_pred_q[0:TRK_N-1];
  reg [COUNT_W-1:0] count_q[0:TRK_N-1];

  // per-source state
  reg [COUNT_W-1:0] fence_free_q[0:SRC_N-1];
  reg [COUNT_W-1:0] flush_free_q[0:SRC_N-1];
  reg [COUNT_W-1:0] epoch_count_q[0:2*SRC_N-1];
  reg [SRC_N-1:0] last_fence_ok_q;
  reg [HTAG_W-1:0] last_fence_q[0:SRC_N-1];
  reg [SRC_N-1:0] last_flush_ok_q;
  reg [HTAG_W-1:0] last_flush_q[0:SRC_N-1];

  // events: a performed write, and two retirements
  wire [HTAG_W-1:0] event_tid[0:EVENT_N-1];
  assign event_tid[0] = wr_done_tid;
  assign event_tid[1] = rel_tid[0+:HTAG_W];
  assign event_tid[2] = rel_tid[HTAG_W+:HTAG_W];
  wire [EVENT_N-1:0] event_in = {rel_valid, wr_done_valid};

  reg [EVENT_N-1:0] event_posted;
  reg [EVENT_N-1:0] event_unperformed;
  reg [EVENT_N-1:0] event_fence_tag;
  reg [EVENT_N-1:0] event_flush_tag;
  reg [EVENT_N-1:0] event_epoch;
  reg [PORT_W-1:0] event_port[0:EVENT_N-1];
  reg [HTAG_W-1:0] event_fence_owner[0:EVENT_N-1];
  reg [HTAG_W-1:0] event_flush_owner[0:EVENT_N-1];

  always @(*) begin
    for (j = 0; j < EVENT_N; j = j + 1) begin
      event_posted[j] = 1'b0;
      event_unperformed[j] = 1'b0;
      event_fence_tag[j] = 1'b0;
      event_flush_tag[j] = 1'b0;
      event_epoch[j] = 1'b0;
      event_port[j] = {PORT_W{1'b0}};
      event_fence_owner[j] = {HTAG_W{1'b0}};
      event_flush_owner[j] = {HTAG_W{1'b0}};
      for (i = 0; i < TRK_N; i = i + 1) begin
        if (event_tid[j] == i[HTAG_W-1:0]) begin
          event_posted[j] = posted_q[i];
          event_unperformed[j] = unperformed_q[i];
          event_fence_tag[j] = fence_tag_q[i];
          event_flush_tag[j] = flush_tag_q[i];
          event_epoch[j] = ent_epoch[i];
          event_port[j] = ent_port[i*PORT_W+:PORT_W];
          event_fence_owner[j] = fence_owner_q[i];
          event_flush_owner[j] = flush_owner_q[i];
        end
      end
    end
  end

  // a write leaves the order when performed, or when it retires without having been performed
  wire [EVENT_N-1:0] end_event = event_in & event_posted & event_unperformed;
  wire [1:0] retire_event = rel_valid & event_posted[2:1];

  // the same, decoded per entry from its own bits to keep the event select off these paths
  reg [TRK_N-1:0] named;
  reg [TRK_N-1:0] ended;
  reg [TRK_N-1:0] retired;
  always @(*) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      named[i]   = 1'b0;
      retired[i] = 1'b0;
      for (j = 0; j < EVENT_N; j = j + 1) begin
        if (event_in[j] && (event_tid[j] == i[HTAG_W-1:0])) begin
          named[i] = 1'b1;
        end
      end
      for (j = 1; j < EVENT_N; j = j + 1) begin
        if (event_in[j] && (event_tid[j] == i[HTAG_W-1:0])) begin
          retired[i] = posted_q[i];
        end
      end
      ended[i] = named[i] && posted_q[i] && unperformed_q[i];
    end
  end

  // The stream predecessor of a waiting write has left the order. Its index is not reused while
  // the write waits, so any event that names it is its performance or its retirement.
  reg [TRK_N-1:0] stream_pred_done;
  always @(*) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      stream_pred_done[i] = 1'b0;
      for (j = 0; j < EVENT_N; j = j + 1) begin
        if (event_in[j] && (event_tid[j] == stream_pred_q[i])) begin
          stream_pred_done[i] = 1'b1;
        end
      end
    end
  end

  // counts owed by barriers and by sources
  reg [1:0] barrier_dec[0:TRK_N-1];
  reg [1:0] fence_free_dec[0:SRC_N-1];
  reg [1:0] flush_free_dec[0:SRC_N-1];
  reg [1:0] epoch_dec[0:2*SRC_N-1];
  always @(*) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      barrier_dec[i] = 2'd0;
      for (j = 0; j < EVENT_N; j = j + 1) begin
        if (end_event[j] && event_fence_tag[j] && (event_fence_owner[j] == i[HTAG_W-1:0])) begin
          barrier_dec[i] = barrier_dec[i] + 2'd1;
        end
      end
      for (j = 1; j < EVENT_N; j = j + 1) begin
        if (retire_event[j-1] && event_flush_tag[j] && (event_flush_owner[j] == i[HTAG_W-1:0]))
        begin
          barrier_dec[i] = barrier_dec[i] + 2'd1;
        end
      end
    end
    for (s = 0; s < SRC_N; s = s + 1) begin
      fence_free_dec[s] = 2'd0;
      flush_free_dec[s] = 2'd0;
      epoch_dec[2*s] = 2'd0;
      epoch_dec[2*s+1] = 2'd0;
      for (j = 0; j < EVENT_N; j = j + 1) begin
        if (end_event[j] && (event_port[j] == s[PORT_W-1:0])) begin
          if (!event_fence_tag[j]) begin
            fence_free_dec[s] = fence_free_dec[s] + 2'd1;
          end
          if (event_epoch[j]) begin
            epoch_dec[2*s+1] = epoch_dec[2*s+1] + 2'd1;
          end else begin
            epoch_dec[2*s] = epoch_dec[2*s] + 2'd1;
          end
        end
      end
      for (j = 1; j < EVENT_N; j = j + 1) begin
        if (retire_event[j-1] && !event_flush_tag[j] && (event_port[j] == s[PORT_W-1:0])) begin
          flush_free_dec[s] = flush_free_dec[s] + 2'd1;
        end
      end
    end
  end

  // barrier completion
  // Readiness is registered to keep the count compare out of the done-index path. A stale ready
  // bit is safe: a count only falls, a chain wait is never set again, and the open bit of a
  // barrier granted a cycle ago is already clear.
  reg [TRK_N-1:0] fence_ready_q;
  reg [TRK_N-1:0] flush_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_ready_q <= {TRK_N{1'b0}};
      flush_ready_q <= {TRK_N{1'b0}};
    end else begin
      for (i = 0; i < TRK_N; i = i + 1) begin
        fence_ready_q[i] <= fence_open_q[i] && !barrier_wait_q[i] && (count_q[i] == 0);
        flush_ready_q[i] <= flush_open_q[i] && !barrier_wait_q[i] && (count_q[i] == 0);
      end
    end
  end

  wire [TRK_N-1:0] fence_ready = fence_ready_q & fence_open_q;
  wire [TRK_N-1:0] flush_ready = flush_ready_q & flush_open_q;

  // Every ready barrier is done at once, so that a barrier never waits for the barriers of other
  // sources. Only the oldest open barrier of each kind of a source has no chain wait, so each
  // source has at most one ready fence and one ready flush, and its done index needs no pick.
  wire [TRK_N-1:0] fence_grant = fence_ready;
  wire [TRK_N-1:0] flush_grant = flush_ready;

  reg [SRC_N-1:0] fence_done;
  reg [SRC_N-1:0] flush_done;
  reg [HTAG_W-1:0] fence_done_tid[0:SRC_N-1];
  reg [HTAG_W-1:0] flush_done_tid[0:SRC_N-1];
  always @(*) begin
    for (s = 0; s < SRC_N; s = s + 1) begin
      fence_done[s] = 1'b0;
      flush_done[s] = 1'b0;
      fence_done_tid[s] = {HTAG_W{1'b0}};
      flush_done_tid[s] = {HTAG_W{1'b0}};
      for (i = 0; i < TRK_N; i = i + 1) begin
        if (ent_port[i*PORT_W+:PORT_W] == s[PORT_W-1:0]) begin
          if (fence_grant[i]) begin
            fence_done[s] = 1'b1;
            fence_done_tid[s] = fence_done_tid[s] | i[HTAG_W-1:0];
          end
          if (flush_grant[i]) begin
            flush_done[s] = 1'b1;
            flush_done_tid[s] = flush_done_tid[s] | i[HTAG_W-1:0];
          end
        end
      end
    end
  end

  // done barrier of the source of each entry
  reg [TRK_N-1:0] fence_pred_done;
  reg [TRK_N-1:0] barrier_pred_done;
  reg [PORT_W-1:0] own_port;
  always @(*) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      own_port = ent_port[i*PORT_W+:PORT_W];
      fence_pred_done[i] = fence_done[own_port] && (fence_pred_q[i] == fence_done_tid[own_port]);
      barrier_pred_done[i] = (fence_open_q[i] && fence_done[own_port] &&
          (barrier_pred_q[i] == fence_done_tid[own_port])) || (flush_open_q[i] &&
          flush_done[own_port] && (barrier_pred_q[i] == flush_done_tid[own_port]));
    end
  end

  // what a new entry waits for: the last unperformed write of its stream, found by matching the
  // source and stream of the one entry per stream that is marked last, and the last open fence and
  // flush of its source, each checked against its own entry so that a stale pointer to a reused
  // index is ignored
  wire [HTAG_W-1:0] fence_cand = last_fence_q[alloc_port];
  wire [HTAG_W-1:0] flush_cand = last_flush_q[alloc_port];

  reg [TRK_N-1:0] stream_match;
  reg [HTAG_W-1:0] stream_cand;
  reg fence_cand_live;
  reg flush_cand_live;
  always @(*) begin
    stream_cand = {HTAG_W{1'b0}};
    fence_cand_live = 1'b0;
    flush_cand_live = 1'b0;
    for (i = 0; i < TRK_N; i = i + 1) begin
      stream_match[i] = alloc_in_stream && stream_last_q[i] && !ended[i] &&
          (ent_port[i*PORT_W+:PORT_W] == alloc_port) &&
          (ent_stream[i*STREAM_W+:STREAM_W] == alloc_stream);
      if (stream_match[i]) begin
        stream_cand = stream_cand | i[HTAG_W-1:0];
      end
      if (fence_cand == i[HTAG_W-1:0]) begin
        fence_cand_live = fence_open_q[i] && !fence_grant[i] &&
            (ent_port[i*PORT_W+:PORT_W] == alloc_port);
      end
      if (flush_cand == i[HTAG_W-1:0]) begin
        flush_cand_live = flush_open_q[i] && !flush_grant[i] &&
            (ent_port[i*PORT_W+:PORT_W] == alloc_port);
      end
    end
  end

  wire stream_pred_ok = |stream_match;
  wire fence_pred_ok = last_fence_ok_q[alloc_port] && fence_cand_live;
  wire flush_pred_ok = last_flush_ok_q[alloc_port] && flush_cand_live;

  // per-source counts after this cycle's events
  wire [COUNT_W-1:0] fence_free_now = fence_free_q[alloc_port] - {{(COUNT_W - 2) {1'b0}},
      fence_free_dec[alloc_port]};
  wire [COUNT_W-1:0] flush_free_now = flush_free_q[alloc_port] - {{(COUNT_W - 2) {1'b0}},
      flush_free_dec[alloc_port]};

  // a barrier takes the writes of its source that no earlier barrier of its kind has taken
  reg [TRK_N-1:0] fence_take;
  reg [TRK_N-1:0] flush_take;
  always @(*) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      fence_take[i] = alloc_fence && posted_q[i] && unperformed_q[i] && !ended[i] &&
          !fence_tag_q[i] && (ent_port[i*PORT_W+:PORT_W] == alloc_port);
      flush_take[i] = alloc_flush && posted_q[i] && !retired[i] && !flush_tag_q[i] &&
          (ent_port[i*PORT_W+:PORT_W] == alloc_port);
    end
  end

  // per-entry control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_q <= {TRK_N{1'b0}};
      unperformed_q <= {TRK_N{1'b0}};
      resp_due_q <= {TRK_N{1'b0}};
      stream_last_q <= {TRK_N{1'b0}};
      line_known_q <= {TRK_N{1'b0}};
      stream_wait_q <= {TRK_N{1'b0}};
      fence_wait_q <= {TRK_N{1'b0}};
      fence_tag_q <= {TRK_N{1'b0}};
      flush_tag_q <= {TRK_N{1'b0}};
      fence_open_q <= {TRK_N{1'b0}};
      flush_open_q <= {TRK_N{1'b0}};
      barrier_wait_q <= {TRK_N{1'b0}};
      for (i = 0; i < TRK_N; i = i + 1) begin
        count_q[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < TRK_N; i = i + 1) begin
        if (alloc_vec[i]) begin
          posted_q[i] <= alloc_posted;
          unperformed_q[i] <= alloc_posted;
          resp_due_q[i] <= alloc_posted;
          stream_last_q[i] <= alloc_in_stream;
          line_known_q[i] <= 1'b0;
          stream_wait_q[i] <= stream_pred_ok;
          fence_wait_q[i] <= alloc_posted && fence_pred_ok;
          fence_tag_q[i] <= 1'b0;
          flush_tag_q[i] <= 1'b0;
          fence_open_q[i] <= alloc_fence;
          flush_open_q[i] <= alloc_flush;
          barrier_wait_q[i] <= (alloc_fence && fence_pred_ok) || (alloc_flush && flush_pred_ok);
          count_q[i] <= alloc_fence ? fence_free_now :
              (alloc_flush ? flush_free_now : {COUNT_W{1'b0}});
        end else begin
          posted_q[i] <= posted_q[i] && !retired[i];
          unperformed_q[i] <= unperformed_q[i] && !ended[i];
          stream_last_q[i] <= stream_last_q[i] && !ended[i] && !stream_match[i];
          resp_due_q[i] <= resp_due_q[i] && !retired[i] && !(wr_resp_valid && line_known_q[i] &&
              (buf_line_q[i] == wr_resp_line));
          if (wr_done_valid && (wr_done_tid == i[HTAG_W-1:0])) begin
            line_known_q[i] <= posted_q[i];
          end
          if (stream_pred_done[i]) begin
            stream_wait_q[i] <= 1'b0;
          end
          if (fence_pred_done[i]) begin
            fence_wait_q[i] <= 1'b0;
          end
          if (fence_take[i]) begin
            fence_tag_q[i] <= 1'b1;
          end
          if (flush_take[i]) begin
            flush_tag_q[i] <= 1'b1;
          end
          if (fence_grant[i]) begin
            fence_open_q[i] <= 1'b0;
          end
          if (flush_grant[i]) begin
            flush_open_q[i] <= 1'b0;
          end
          if (barrier_pred_done[i]) begin
            barrier_wait_q[i] <= 1'b0;
          end
          count_q[i] <= count_q[i] - {{(COUNT_W - 2) {1'b0}}, barrier_dec[i]};
        end
      end
    end
  end

  // index fields
  always @(posedge clk) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      if (alloc_vec[i]) begin
        stream_pred_q[i]  <= stream_cand;
        fence_pred_q[i]   <= fence_cand;
        barrier_pred_q[i] <= alloc_fence ? fence_cand : flush_cand;
      end
      if (wr_done_valid && (wr_done_tid == i[HTAG_W-1:0])) begin
        buf_line_q[i] <= wr_done_line;
      end else if (wr_done_moved && line_known_q[i] && (buf_line_q[i] == wr_done_from)) begin
        buf_line_q[i] <= wr_done_line;
      end
      if (fence_take[i]) begin
        fence_owner_q[i] <= alloc_tid;
      end
      if (flush_take[i]) begin
        flush_owner_q[i] <= alloc_tid;
      end
    end
  end

  // per-source state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fence_ok_q <= {SRC_N{1'b0}};
      last_flush_ok_q <= {SRC_N{1'b0}};
      for (s = 0; s < SRC_N; s = s + 1) begin
        fence_free_q[s] <= {COUNT_W{1'b0}};
        flush_free_q[s] <= {COUNT_W{1'b0}};
        epoch_count_q[2*s] <= {COUNT_W{1'b0}};
        epoch_count_q[2*s+1] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SRC_N; s = s + 1) begin
        fence_free_q[s] <= fence_free_q[s] - {{(COUNT_W - 2) {1'b0}}, fence_free_dec[s]};
        flush_free_q[s] <= flush_free_q[s] - {{(COUNT_W - 2) {1'b0}}, flush_free_dec[s]};
        epoch_count_q[2*s] <= epoch_count_q[2*s] - {{(COUNT_W - 2) {1'b0}}, epoch_dec[2*s]};
        epoch_count_q[2*s+1] <= epoch_count_q[2*s+1] - {{(COUNT_W - 2) {1'b0}}, epoch_dec[2*s+1]};
      end
      if (alloc_posted) begin
        fence_free_q[alloc_port] <= fence_free_now + 1'b1;
        flush_free_q[alloc_port] <= flush_free_now + 1'b1;
        epoch_count_q[alloc_epoch_index] <= epoch_count_q[alloc_epoch_index] -
            {{(COUNT_W - 2) {1'b0}}, epoch_dec[alloc_epoch_index]} + 1'b1;
      end
      if (alloc_fence) begin
        fence_free_q[alloc_port] <= {COUNT_W{1'b0}};
        last_fence_ok_q[alloc_port] <= 1'b1;
      end
      if (alloc_flush) begin
        flush_free_q[alloc_port] <= {COUNT_W{1'b0}};
        last_flush_ok_q[alloc_port] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_fence) begin
      last_fence_q[alloc_port] <= alloc_tid;
    end
    if (alloc_flush) begin
      last_flush_q[alloc_port] <= alloc_tid;
    end
  end

  // holds
  reg [SRC_N-1:0] epoch_busy[0:1];
  always @(*) begin
    for (s = 0; s < SRC_N; s = s + 1) begin
      epoch_busy[0][s] = (epoch_count_q[2*s] != {COUNT_W{1'b0}});
      epoch_busy[1][s] = (epoch_count_q[2*s+1] != {COUNT_W{1'b0}});
    end
  end

  // a write decoded under the current epoch waits while its source has unperformed writes of the
  // previous one
  wire [SRC_N-1:0] old_epoch_busy = epoch_busy[!rcfg_epoch];
  reg  [TRK_N-1:0] epoch_hold;
  always @(*) begin
    for (i = 0; i < TRK_N; i = i + 1) begin
      epoch_hold[i] = (ent_epoch[i] == rcfg_epoch) && old_epoch_busy[ent_port[i*PORT_W+:PORT_W]];
    end
  end

  assign ord_hold = (posted_q & (stream_wait_q | fence_wait_q | epoch_hold)) | fence_open_q |
      flush_open_q;
  assign ord_resp_wait = posted_q & resp_due_q;

  // the next flip waits until no write of the previous epoch is left unperformed
  reg flip_ok_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_ok_q <= 1'b1;
    end else begin
      flip_ok_q <= (old_epoch_busy == {SRC_N{1'b0}});
    end
  end
  assign flip_ok = flip_ok_q;

endmodule
