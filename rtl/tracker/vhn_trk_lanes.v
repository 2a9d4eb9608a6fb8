module vhn_trk_lanes #(
    parameter integer TRK_N = 128
) (
    ing_rsp_valid,
    ing_rsp_hdr,
    ent_valid,
    ent_port,
    ent_ack_open,
    ent_pull_open,
    ent_cancel_ok,
    ack_in,
    wr_in,
    wr_cancel,
    wr_poison,
    prb_poison,
    unexp_valid,
    unexp_addr,
    unexp_count,
    wr_open
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [NUM_PORTS-1:0] ing_rsp_valid;
  input wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  input wire [TRK_N-1:0] ent_valid;
  input wire [TRK_N*PORT_W-1:0] ent_port;
  input wire [TRK_N-1:0] ent_ack_open;
  input wire [TRK_N-1:0] ent_pull_open;
  input wire [TRK_N-1:0] ent_cancel_ok;

  // per entry, from the lane of the entry's own port
  output reg [TRK_N-1:0] ack_in;
  output reg [TRK_N-1:0] wr_in;
  output reg [TRK_N-1:0] wr_cancel;
  output reg [TRK_N-1:0] wr_poison;

  // poisoned probe data, from any lane
  output reg [TRK_N-1:0] prb_poison;

  // the first lane whose response nothing expects
  output reg unexp_valid;
  output reg [LINE_ADDR_W-1:0] unexp_addr;
  output reg [PORT_W:0] unexp_count;

  // per lane, whether write data with the lane's header is expected, without the lane's valid
  output reg [NUM_PORTS-1:0] wr_open;

  reg [RSP_HDR_W-1:0] hdr;
  reg [3:0] opc;
  reg [HTAG_W-1:0] htag;
  reg cancel;
  reg poison;
  reg [TRK_N-1:0] sel;
  reg [TRK_N-1:0] mine;
  reg ack_ok;
  reg wr_ok;
  reg bad;

  integer p;
  integer i;
  always @(*) begin
    ack_in = {TRK_N{1'b0}};
    wr_in = {TRK_N{1'b0}};
    wr_cancel = {TRK_N{1'b0}};
    wr_poison = {TRK_N{1'b0}};
    prb_poison = {TRK_N{1'b0}};
    unexp_valid = 1'b0;
    unexp_addr = {LINE_ADDR_W{1'b0}};
    unexp_count = {(PORT_W + 1) {1'b0}};
    for (p = NUM_PORTS - 1; p >= 0; p = p - 1) begin
      hdr = ing_rsp_hdr[p*RSP_HDR_W+:RSP_HDR_W];
      opc = hdr[RSP_OPC_LSB+:RSP_OPC_W];
      htag = hdr[RSP_HTAG_LSB+:HTAG_W];
      cancel = hdr[RSP_CANCEL_BIT];
      poison = (hdr[RSP_STATUS_LSB+:RSP_STATUS_W] == STS_POISON);
      for (i = 0; i < TRK_N; i = i + 1) begin
        sel[i]  = ing_rsp_valid[p] && (htag == i[HTAG_W-1:0]);
        mine[i] = sel[i] && ent_valid[i] && (ent_port[i*PORT_W+:PORT_W] == p[PORT_W-1:0]);
      end

      // an answer counts only from the requester's port and in the state that waits for it
      ack_ok = |(mine & ent_ack_open);
      wr_ok  = |(mine & ent_pull_open & (cancel ? ent_cancel_ok : {TRK_N{1'b1}}));
      if (opc == RSP_COMP_ACK) begin
        ack_in = ack_in | mine;
      end
      if (opc == RSP_WR_DATA) begin
        wr_in = wr_in | mine;
        wr_cancel = wr_cancel | (cancel ? mine : {TRK_N{1'b0}});
        wr_poison = wr_poison | (poison ? mine : {TRK_N{1'b0}});
      end
      if ((opc == RSP_PRB_ACK_DATA) && poison) begin
        prb_poison = prb_poison | sel;
      end

      // probe acks and flush done belong to the probe engine and reconfiguration
      case (opc)
        RSP_PRB_ACK, RSP_PRB_ACK_DATA, RSP_FLUSH_DONE: bad = 1'b0;
        RSP_COMP_ACK: bad = !ack_ok;
        RSP_WR_DATA: bad = !wr_ok;
        default: bad = 1'b1;
      endcase
      if (ing_rsp_valid[p] && bad) begin
        unexp_count = unexp_count + 1'b1;
        unexp_valid = 1'b1;
        unexp_addr = {LINE_ADDR_W{1'b0}};
        unexp_addr[PORT_W-1:0] = p[PORT_W-1:0];
        unexp_addr[6+:RSP_HDR_W] = hdr;
      end
    end
  end

  // the data-slot guard reads the header alone, apart from the lane valid
  reg [RSP_HDR_W-1:0] open_hdr;
  reg [TRK_N-1:0] named;
  integer q;
  integer n;

  always @(*) begin
    wr_open = {NUM_PORTS{1'b0}};
    for (q = 0; q < NUM_PORTS; q = q + 1) begin
      open_hdr = ing_rsp_hdr[q*RSP_HDR_W+:RSP_HDR_W];
      for (n = 0; n < TRK_N; n = n + 1) begin
        named[n] = (open_hdr[RSP_HTAG_LSB+:HTAG_W] == n[HTAG_W-1:0]) && ent_valid[n] &&
            (ent_port[n*PORT_W+:PORT_W] == q[PORT_W-1:0]);
      end
      wr_open[q] = (open_hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_WR_DATA) && !open_hdr[RSP_CANCEL_BIT] &&
          (|(named & ent_pull_open));
    end
  end

endmodule
