module vhn_trk_posted_chk #(
    parameter integer TRK_N = 128,
    parameter integer WB_LINES = 64
) (
    clk,
    rst_n
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;

  localparam integer LINE_W = $clog2(WB_LINES);

  // what is known of each entry, by allocation order
  typedef struct {
    bit live;
    longint seq;
    int port;
    logic [3:0] opc;
    bit posted;
    bit relaxed;
    int stream;
    bit epoch;
    bit performed;
    bit line_ok;
    logic [LINE_W-1:0] line;
    bit responded;
  } pw_t;

  pw_t ent[TRK_N];
  longint seq_next;

  wire alloc = vhn_tracker.req_valid && !vhn_tracker.req_err;
  wire [HTAG_W-1:0] alloc_tid = vhn_tracker.req_tid;
  wire [REQ_W-1:0] alloc_flit = vhn_tracker.req_flit;
  wire [3:0] rsp_opc = vhn_tracker.trk_rsp_hdr[RSP_OPC_LSB+:RSP_OPC_W];
  wire [HTAG_W-1:0] rsp_tid = vhn_tracker.trk_rsp_hdr[RSP_HTAG_LSB+:HTAG_W];

  function automatic bit is_pw(int t);
    return ent[t].live && (ent[t].opc == REQ_NC_WRITE) && ent[t].posted;
  endfunction

  // an earlier posted write that a later one must not pass
  function automatic bit must_precede(int x, int w);
    if (!is_pw(x) || (x == w) || (ent[x].port != ent[w].port) || (ent[x].seq > ent[w].seq)) return 1'b0;
    if (!ent[x].relaxed && !ent[w].relaxed && (ent[x].stream == ent[w].stream)) return 1'b1;
    if (ent[x].epoch != ent[w].epoch) return 1'b1;
    for (int f = 0; f < TRK_N; f++) begin
      if (ent[f].live && (ent[f].opc == REQ_FENCE) && (ent[f].port == ent[w].port) &&
          (ent[f].seq > ent[x].seq) && (ent[f].seq < ent[w].seq))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TRK_N; t++) ent[t].live <= 1'b0;
      seq_next <= 0;
    end else begin
      // a performed posted write has no earlier unperformed write that it must follow
      if (vhn_tracker.mem_wr_done_valid && is_pw(vhn_tracker.mem_wr_done_tid)) begin
        int w;
        w = vhn_tracker.mem_wr_done_tid;
        for (int x = 0; x < TRK_N; x++) begin
          if (must_precede(x, w) && !ent[x].performed) begin
            $error("posted write %0d (port %0d stream %0d) performed before earlier write %0d", w, ent[w].port,
                   ent[w].stream, x);
          end
        end
        ent[w].performed <= 1'b1;
        ent[w].line_ok <= 1'b1;
        ent[w].line <= vhn_tracker.mem_wr_done_line;
      end

      // write-buffer lines of performed writes and their responses
      for (int x = 0; x < TRK_N; x++) begin
        if (is_pw(x) && ent[x].line_ok && !ent[x].responded) begin
          if (vhn_tracker.mem_wr_resp_valid && (ent[x].line == vhn_tracker.mem_wr_resp_line)) begin
            ent[x].responded <= 1'b1;
          end else if (vhn_tracker.mem_wr_done_moved && (ent[x].line == vhn_tracker.mem_wr_done_from)) begin
            ent[x].line <= vhn_tracker.mem_wr_done_line;
          end
        end
      end

      // a fence is answered once the earlier posted writes of its source are performed, a flush once
      // they have had their write responses
      if (vhn_tracker.trk_rsp_valid && (rsp_opc == RSP_DONE) && ent[rsp_tid].live &&
          ((ent[rsp_tid].opc == REQ_FENCE) || (ent[rsp_tid].opc == REQ_FLUSH))) begin
        for (int x = 0; x < TRK_N; x++) begin
          if (is_pw(x) && (ent[x].port == ent[rsp_tid].port) && (ent[x].seq < ent[rsp_tid].seq)) begin
            if (!ent[x].performed) $error("barrier %0d answered before posted write %0d was performed", rsp_tid, x);
            else if ((ent[rsp_tid].opc == REQ_FLUSH) && !ent[x].responded)
              $error("flush %0d answered before the write response of posted write %0d", rsp_tid, x);
          end
        end
      end

      // a retired fence or flush no longer orders anything, so it is dropped with its writes
      for (int x = 0; x < TRK_N; x++) begin
        if (vhn_tracker.retire_vec[x] && !is_pw(x)) ent[x].live <= 1'b0;
        if (vhn_tracker.retire_vec[x] && is_pw(x)) begin
          if (ent[x].performed && !ent[x].responded) $error("posted write %0d retired before its write response", x);
          ent[x].live <= 1'b0;
        end
      end

      if (alloc) begin
        ent[alloc_tid] <= '{
            live: 1'b1,
            seq: seq_next,
            port: int'(vhn_tracker.req_port),
            opc: alloc_flit[REQ_OPC_LSB+:REQ_OPC_W],
            posted: alloc_flit[REQ_POSTED_BIT],
            relaxed: alloc_flit[REQ_RELAXED_BIT],
            stream: int'(alloc_flit[REQ_STREAM_LSB+:STREAM_W]),
            epoch: vhn_tracker.req_epoch,
            performed: 1'b0,
            line_ok: 1'b0,
            line: '0,
            responded: 1'b0
        };
        seq_next <= seq_next + 1;
      end
    end
  end

endmodule

bind vhn_tracker vhn_trk_posted_chk #(
    .TRK_N(TRK_N),
    .WB_LINES(WB_LINES)
) u_posted_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
