module vhn_ingress_chk #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    req_in_valid,
    req_in_flit,
    req_in_credit,
    rsp_in_valid,
    rsp_in_hdr,
    rsp_in_data,
    rsp_in_mask,
    rsp_in_credit,
    rcfg_home_ready,
    rcfg_arb_hold,
    rcfg_port_req_en,
    trk_gen_ok,
    trk_wb_ok,
    ing_req_valid_s1,
    ing_req_port_s1,
    ing_req_flit_s1,
    ing_rsp_valid,
    ing_rsp_hdr,
    ing_dw_valid,
    ing_dw_slot,
    ing_dw_data,
    dbuf_ing_ready,
    trk_merge_vec,
    ing_mw_valid,
    ing_mw_tid,
    ing_mw_data,
    ing_mw_mask,
    aio_ing_ready,
    ras_port_lost,
    trk_wr_open,
    prb_ack_open,
    req_drain,
    rsp_drop,
    ing_rsp_idle
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic [NUM_PORTS-1:0] ras_port_lost;
  input logic [NUM_PORTS-1:0] trk_wr_open;
  input logic [NUM_PORTS-1:0] prb_ack_open;
  input logic [NUM_PORTS-1:0] req_drain;
  input logic [NUM_PORTS-1:0] rsp_drop;
  input logic [NUM_PORTS-1:0] ing_rsp_idle;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] req_in_valid;
  input logic [NUM_PORTS*REQ_W-1:0] req_in_flit;
  input logic [NUM_PORTS-1:0] req_in_credit;
  input logic [NUM_PORTS-1:0] rsp_in_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] rsp_in_hdr;
  input logic [NUM_PORTS*LINE_BITS-1:0] rsp_in_data;
  input logic [NUM_PORTS*LINE_BYTES-1:0] rsp_in_mask;
  input logic [NUM_PORTS-1:0] rsp_in_credit;
  input logic rcfg_home_ready;
  input logic rcfg_arb_hold;
  input logic [NUM_PORTS-1:0] rcfg_port_req_en;
  input logic trk_gen_ok;
  input logic trk_wb_ok;
  input logic ing_req_valid_s1;
  input logic [PORT_W-1:0] ing_req_port_s1;
  input logic [REQ_W-1:0] ing_req_flit_s1;
  input logic [NUM_PORTS-1:0] ing_rsp_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  input logic ing_dw_valid;
  input logic [HTAG_W-1:0] ing_dw_slot;
  input logic [LINE_BITS-1:0] ing_dw_data;
  input logic dbuf_ing_ready;
  input logic [TRK_N-1:0] trk_merge_vec;
  input logic ing_mw_valid;
  input logic [HTAG_W-1:0] ing_mw_tid;
  input logic [LINE_BITS-1:0] ing_mw_data;
  input logic [LINE_BYTES-1:0] ing_mw_mask;
  input logic aio_ing_ready;

  wire dw_fire = ing_dw_valid && dbuf_ing_ready;
  wire mw_fire = ing_mw_valid && aio_ing_ready;

  function automatic logic merging(input logic [HTAG_W-1:0] tid);
    merging = (int'(tid) < TRK_N) && trk_merge_vec[tid];
  endfunction

  // data write handshakes
  a_dw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dw_valid && !dbuf_ing_ready |=> ing_dw_valid || !rcfg_home_ready);
  a_dw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_dw_valid && !dbuf_ing_ready |=> !rcfg_home_ready
      || ($stable(
      ing_dw_slot
  ) && $stable(
      ing_dw_data
  )));
  a_mw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_mw_valid && !aio_ing_ready |=> ing_mw_valid || !rcfg_home_ready);
  a_mw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_mw_valid && !aio_ing_ready |=> !rcfg_home_ready
      || ($stable(
      ing_mw_tid
  ) && $stable(
      ing_mw_data
  ) && $stable(
      ing_mw_mask
  )));
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_dw_valid && ing_mw_valid));

  // merge routing
  a_mw_merging :
  assert property (@(posedge clk) disable iff (!rst_n) mw_fire |-> merging(ing_mw_tid));

  // nothing is taken in or handed on while the home is not ready
  a_no_credit_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rcfg_home_ready |-> req_in_credit == '0 && rsp_in_credit == '0);
  a_no_lane_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_home_ready |-> ing_rsp_valid == '0);
  a_no_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rcfg_home_ready |-> !ing_dw_valid && !ing_mw_valid);

  // a pick honours the hold, the port enables and the tracker's pool room of the cycle before
  logic [NUM_PORTS-1:0] port_en_d;
  always_ff @(posedge clk) port_en_d <= rcfg_port_req_en;

  a_pick_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) ing_req_valid_s1 |-> !$past(
      rcfg_arb_hold
  ) && port_en_d[ing_req_port_s1] && ($past(
      trk_gen_ok
  ) || ($past(
      trk_wb_ok
  ) && ing_req_flit_s1[REQ_OPC_LSB+:REQ_OPC_W] == REQ_WRITEBACK)));

  // credits as the socket sees them, and what the buffers hold
  int req_credit[NUM_PORTS];
  int rsp_credit[NUM_PORTS];
  int req_held  [NUM_PORTS];
  int rsp_held  [NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        req_credit[p] <= 0;
        rsp_credit[p] <= 0;
        req_held[p]   <= 0;
        rsp_held[p]   <= 0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!rcfg_home_ready) begin
          req_credit[p] <= 0;
          rsp_credit[p] <= 0;
          req_held[p]   <= 0;
          rsp_held[p]   <= 0;
        end else begin
          req_credit[p] <= req_credit[p] + int'(req_in_credit[p]) - int'(req_in_valid[p]);
          rsp_credit[p] <= rsp_credit[p] + int'(rsp_in_credit[p]) - int'(rsp_in_valid[p]);
          req_held[p] <= req_held[p] + int'(req_in_valid[p])
              - int'(ing_req_valid_s1 && int'(ing_req_port_s1) == p) - int'(req_drain[p]);
          rsp_held[p] <= rsp_held[p] + int'(rsp_in_valid[p]) - int'(ing_rsp_valid[p])
              - int'(rsp_drop[p]);
        end
      end
    end
  end

  // the line register beyond the response buffer holds one flit whose credit has gone back
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_req_sender_credit :
    assert property (@(posedge clk) disable iff (!rst_n) req_in_valid[p] |-> req_credit[p] > 0);
    a_rsp_sender_credit :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_in_valid[p] |-> rsp_credit[p] > 0);
    a_req_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_credit[p] + req_held[p] <= REQ_BUF_DEPTH);
    a_rsp_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_credit[p] + rsp_held[p] <= RSP_BUF_DEPTH + 1);
  end

  // credit loops and buffer bounds
  localparam integer REQ_LEVEL_W = $clog2(REQ_BUF_DEPTH + 1);
  localparam integer RSP_LEVEL_W = $clog2(RSP_BUF_DEPTH + 1);
  localparam integer RSP_PTR_W = $clog2(RSP_BUF_DEPTH);

  wire live_q = vhn_ingress.live_q;
  wire req_valid_s1_q = vhn_ingress.req_valid_s1_q;
  wire [PORT_W-1:0] req_port_s1_q = vhn_ingress.req_port_s1_q;
  wire out_valid_q = vhn_ingress.out_valid_q;
  wire [PORT_W-1:0] out_port_q = vhn_ingress.out_port_q;

  a_idle_stages :
  assert property (@(posedge clk) disable iff (!rst_n) !live_q |-> !req_valid_s1_q && !out_valid_q);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_loop
    wire [REQ_LEVEL_W-1:0] req_level = vhn_ingress.g_req[p].u_buf.level_q;
    wire [REQ_LEVEL_W-1:0] req_owed = vhn_ingress.g_credit[p].req_owed_q;
    wire req_returning = vhn_ingress.g_credit[p].req_credit_q;
    wire req_picked = req_valid_s1_q && (int'(req_port_s1_q) == p);
    wire [RSP_LEVEL_W-1:0] hdr_level = vhn_ingress.g_rsp[p].u_buf.u_hdr.level_q;
    wire [RSP_PTR_W-1:0] hdr_rd_ptr = vhn_ingress.g_rsp[p].u_buf.u_hdr.rd_ptr_q;
    wire [RSP_PTR_W-1:0] hdr_wr_ptr = vhn_ingress.g_rsp[p].u_buf.u_hdr.wr_ptr_q;
    wire [RSP_LEVEL_W-1:0] rsp_owed = vhn_ingress.g_credit[p].rsp_owed_q;
    wire rsp_returning = vhn_ingress.g_credit[p].rsp_credit_q;
    wire rsp_out_here = out_valid_q && (int'(out_port_q) == p);
    wire [RSP_LEVEL_W-1:0] line_level = vhn_ingress.g_rsp[p].u_buf.u_line.level_q;
    wire line_push = vhn_ingress.g_rsp[p].u_buf.u_line.push;
    wire line_full = vhn_ingress.g_rsp[p].u_buf.u_line.full;
    wire line_pop = vhn_ingress.g_rsp[p].u_buf.u_line.pop;
    wire hdr_push = vhn_ingress.g_rsp[p].u_buf.u_hdr.push;
    wire hdr_full = vhn_ingress.g_rsp[p].u_buf.u_hdr.full;
    wire hdr_pop = vhn_ingress.g_rsp[p].u_buf.u_hdr.pop;
    wire req_drop = vhn_ingress.req_push[p] && vhn_ingress.req_full[p] && !vhn_ingress.req_pop[p];
    logic [RSP_HDR_W-1:0] hdr_slot[RSP_BUF_DEPTH];
    int data_headers;

    for (genvar k = 0; k < RSP_BUF_DEPTH; k++) begin : g_slot
      assign hdr_slot[k] = vhn_ingress.g_rsp[p].u_buf.u_hdr.slot_q[k];
    end

    always_comb begin
      data_headers = 0;
      for (int k = 0; k < RSP_BUF_DEPTH; k++) begin
        if (k < int'(hdr_level) && hdr_slot[(int'(hdr_rd_ptr)+k)%RSP_BUF_DEPTH][RSP_DATA_BIT]) begin
          data_headers++;
        end
      end
    end

    a_req_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !req_drop);
    a_req_level :
    assert property (@(posedge clk) disable iff (!rst_n) int'(req_level) <= REQ_BUF_DEPTH);
    a_req_owed :
    assert property (@(posedge clk) disable iff (!rst_n) int'(req_owed) <= REQ_BUF_DEPTH);
    a_req_loop :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q |-> req_credit[p] + int'(req_level) + int'(req_owed) + int'(req_returning)
        == REQ_BUF_DEPTH);
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q |-> req_held[p] == int'(req_level) + int'(req_picked));
    a_req_picked_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q && req_picked |-> int'(req_owed) + int'(req_returning) != 0);
    a_req_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !live_q |-> req_credit[p] == 0 && req_held[p] == 0 && !req_returning);

    a_rsp_hdr_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !(hdr_push && hdr_full && !hdr_pop));
    a_rsp_line_no_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !(line_push && line_full && !line_pop));
    a_rsp_level :
    assert property (@(posedge clk) disable iff (!rst_n) int'(hdr_level) <= RSP_BUF_DEPTH);
    a_rsp_owed :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rsp_owed) <= RSP_BUF_DEPTH);
    a_rsp_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(hdr_wr_ptr) == (int'(hdr_rd_ptr) + int'(hdr_level)) % RSP_BUF_DEPTH);
    a_rsp_loop :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q |-> rsp_credit[p] + int'(hdr_level) + int'(rsp_owed) + int'(rsp_returning)
        == RSP_BUF_DEPTH);
    a_rsp_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q |-> rsp_held[p] == int'(hdr_level) + int'(rsp_out_here));
    // the ras unit ends a lost port's waits on this flag, so it must not rise while a response
    // of the port, with or without data, is still to be passed on
    a_rsp_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q |-> ing_rsp_idle[p] == (rsp_held[p] == 0));
    a_rsp_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !live_q |-> rsp_credit[p] == 0 && rsp_held[p] == 0 && !rsp_returning);
    a_rsp_lines :
    assert property (@(posedge clk) disable iff (!rst_n) int'(line_level) == data_headers);
    // a data header at the head is offered to the data lane whatever arrives behind it
    a_rsp_line_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        vhn_ingress.live && vhn_ingress.rsp_head_valid[p]
        && vhn_ingress.rsp_head_hdr[p*RSP_HDR_W+RSP_DATA_BIT] |-> vhn_ingress.line_req[p]);
  end

  // every flit comes out once, in its port's order, with its own data
  typedef struct packed {
    logic [RSP_HDR_W-1:0]  hdr;
    logic [LINE_BITS-1:0]  data;
    logic [LINE_BYTES-1:0] mask;
  } rsp_flit_t;

  logic [REQ_W-1:0] req_q[NUM_PORTS][$];
  rsp_flit_t rsp_q[NUM_PORTS][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !rcfg_home_ready) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        req_q[p].delete();
        rsp_q[p].delete();
      end
    end else begin
      if (ing_req_valid_s1) begin
        if (req_q[ing_req_port_s1].size() == 0) begin
          $error("ingress: request picked from empty port %0d", ing_req_port_s1);
        end else begin
          if (ing_req_flit_s1 !== req_q[ing_req_port_s1][0]) begin
            $error("ingress: port %0d request %h, expected %h", ing_req_port_s1, ing_req_flit_s1,
                   req_q[ing_req_port_s1][0]);
          end
          void'(req_q[ing_req_port_s1].pop_front());
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ing_rsp_valid[p]) begin
          if (rsp_q[p].size() == 0) begin
            $error("ingress: response lane %0d with nothing buffered", p);
          end else begin
            rsp_flit_t head;
            logic [HTAG_W-1:0] htag;
            head = rsp_q[p][0];
            htag = head.hdr[RSP_HTAG_LSB+:HTAG_W];
            if (ing_rsp_hdr[p*RSP_HDR_W+:RSP_HDR_W] !== head.hdr) begin
              $error("ingress: lane %0d header %h, expected %h", p,
                     ing_rsp_hdr[p*RSP_HDR_W+:RSP_HDR_W], head.hdr);
            end
            if (head.hdr[RSP_DATA_BIT] && !(trk_wr_open[p] || prb_ack_open[p])) begin
              if (dw_fire || mw_fire) begin
                $error("ingress: lane %0d data that nothing expects was written", p);
              end
            end else if (head.hdr[RSP_DATA_BIT]) begin
              if (head.hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_WR_DATA && merging(htag)) begin
                if (!mw_fire || ing_mw_tid !== htag || ing_mw_data !== head.data
                    || ing_mw_mask !== head.mask) begin
                  $error("ingress: lane %0d merge data does not match its header", p);
                end
              end else if (!dw_fire || ing_dw_slot !== htag || ing_dw_data !== head.data) begin
                $error("ingress: lane %0d slot data does not match its header", p);
              end
            end
            void'(rsp_q[p].pop_front());
          end
        end
        if (req_drain[p]) begin
          if (req_q[p].size() == 0) $error("ingress: port %0d request drained from an empty buffer", p);
          else void'(req_q[p].pop_front());
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (req_in_valid[p]) begin
          req_q[p].push_back(req_in_flit[p*REQ_W+:REQ_W]);
        end
        if (rsp_in_valid[p] && !rsp_drop[p]) begin
          rsp_q[p].push_back({
                             rsp_in_hdr[p*RSP_HDR_W+:RSP_HDR_W],
                             rsp_in_data[p*LINE_BITS+:LINE_BITS],
                             rsp_in_mask[p*LINE_BYTES+:LINE_BYTES]
                             });
        end
      end
    end
  end

  // a data transfer always shows on exactly one lane
  logic [NUM_PORTS-1:0] data_lane;
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      data_lane[p] = ing_rsp_valid[p] && ing_rsp_hdr[p*RSP_HDR_W+RSP_DATA_BIT];
    end
  end

  // flits of a lost port are dropped on arrival
  a_lost_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_drop & ~(rsp_in_valid & ras_port_lost)) == '0);

  a_data_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(data_lane));
  a_data_lane_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dw_fire || mw_fire) == ((data_lane & (trk_wr_open | prb_ack_open)) != '0));

endmodule

bind vhn_ingress vhn_ingress_chk #(.TRK_N(TRK_N)) u_chk (.*);
