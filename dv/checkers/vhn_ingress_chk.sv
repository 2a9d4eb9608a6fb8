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
    aio_ing_ready
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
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
              - int'(ing_req_valid_s1 && int'(ing_req_port_s1) == p);
          rsp_held[p] <= rsp_held[p] + int'(rsp_in_valid[p]) - int'(ing_rsp_valid[p]);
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
            if (head.hdr[RSP_DATA_BIT]) begin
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
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (req_in_valid[p]) begin
          req_q[p].push_back(req_in_flit[p*REQ_W+:REQ_W]);
        end
        if (rsp_in_valid[p]) begin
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

  a_data_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(data_lane));
  a_data_lane_fire :
  assert property (@(posedge clk) disable iff (!rst_n) (dw_fire || mw_fire) == (data_lane != '0));

endmodule

bind vhn_ingress vhn_ingress_chk #(.TRK_N(TRK_N)) u_chk (.*);
