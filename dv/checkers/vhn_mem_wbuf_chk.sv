module vhn_mem_wbuf_chk #(
    parameter int WB_LINES = 64
) (
    clk,
    rst_n,
    sync_flood,
    fwd_valid_s7,
    rsv_valid,
    rsv_ready,
    aio_valid,
    aio_ready,
    aio_go,
    fill_take,
    rsv_q,
    filled_q,
    sent_q,
    blocked_q,
    rd_pick,
    aio_match,
    fwd_bank_oh,
    wr_bank_oh,
    send_bank_grant,
    send_go,
    send_oh,
    wr_oh,
    rsv_oh,
    b_oh,
    superseded,
    wait_on,
    w_room,
    fill_direct,
    direct_oh,
    w_read_q
);

  localparam int BANKS = 4;

  input logic clk;
  input logic rst_n;
  input logic fwd_valid_s7;
  input logic rsv_valid;
  input logic rsv_ready;
  input logic aio_valid;
  input logic aio_ready;
  input logic aio_go;
  input logic fill_take;
  input logic [WB_LINES-1:0] rsv_q;
  input logic [WB_LINES-1:0] filled_q;
  input logic [WB_LINES-1:0] sent_q;
  input logic [WB_LINES-1:0] blocked_q;
  input logic [WB_LINES-1:0] rd_pick;
  input logic [WB_LINES-1:0] aio_match;
  input logic [BANKS-1:0] fwd_bank_oh;
  input logic [BANKS-1:0] wr_bank_oh;
  input logic [BANKS-1:0] send_bank_grant;
  input logic send_go;
  input logic [WB_LINES-1:0] send_oh;
  input logic [WB_LINES-1:0] wr_oh;
  input logic [WB_LINES-1:0] rsv_oh;
  input logic [WB_LINES-1:0] b_oh;
  input logic [WB_LINES-1:0] superseded;
  input logic [WB_LINES-1:0] wait_on;
  input logic w_room;
  input logic sync_flood;
  input logic fill_direct;
  input logic [WB_LINES-1:0] direct_oh;
  input logic w_read_q;

  wire [WB_LINES-1:0] free = ~(rsv_q | filled_q | sent_q);
  wire [BANKS-1:0] send_bank_oh = send_go ? send_bank_grant : '0;

  // line states are exclusive
  a_state_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (rsv_q & filled_q) == '0 &&
      (rsv_q & sent_q) == '0 && (filled_q & sent_q) == '0);
  a_blocked_filled :
  assert property (@(posedge clk) disable iff (!rst_n) (blocked_q & ~filled_q) == '0);

  // one access per bank per cycle
  a_bank_single :
  assert property (@(posedge clk) disable iff (!rst_n) (fwd_bank_oh & wr_bank_oh) == '0 &&
      (fwd_bank_oh & send_bank_oh) == '0 && (wr_bank_oh & send_bank_oh) == '0);
  a_fwd_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_valid_s7 |-> $onehot(fwd_bank_oh));

  // moves between states
  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_oh & ~(free | rsv_q)) == '0 && $onehot0(
      wr_oh
  ));
  a_merge_target :
  assert property (@(posedge clk) disable iff (!rst_n) aio_go |-> (wr_oh & rsv_q) != '0);
  a_fill_target :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> (wr_oh & free) != '0);
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_take && aio_go));
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n) (rsv_oh & ~free) == '0 &&
      (rsv_oh & wr_oh) == '0 && $onehot0(
      rsv_oh
  ));
  a_reserve_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_ready |-> free != '0);
  a_send_filled :
  assert property (@(posedge clk) disable iff (!rst_n) (send_oh & ~(filled_q & ~blocked_q)) == '0
      && $onehot0(
      send_oh
  ) && (send_oh & superseded) == '0);
  a_b_sent :
  assert property (@(posedge clk) disable iff (!rst_n) (b_oh & ~sent_q) == '0);
  a_supersede_filled :
  assert property (@(posedge clk) disable iff (!rst_n) (superseded & ~filled_q) == '0 && $onehot0(
      superseded
  ));
  a_wait_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      wait_on
  ) && (wait_on & ~(sent_q | send_oh)) == '0);

  // a fill sent straight to AXI takes a free line, shares the queues with no other send, and
  // has no older copy of its line on AXI
  a_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_direct |-> fill_take && !send_go && !w_read_q && !sync_flood && wait_on == '0 &&
      (direct_oh & free) != '0 && $onehot(direct_oh));

  // lookups find at most one line
  a_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_pick));
  a_reservation_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aio_match));
  a_merge_has_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) aio_valid |-> aio_match != '0);

  // No line is parked: a filled line that no older copy blocks is sent within a bound of cycles
  // in which the AXI write queues have room, so a flush never waits on the buffer itself.
  localparam int PARK_LIMIT = 256;
  int park_q[WB_LINES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < WB_LINES; i++) park_q[i] <= 0;
    end else begin
      for (int i = 0; i < WB_LINES; i++) begin
        // a sync flood holds every line on purpose
        if (!filled_q[i] || blocked_q[i] || send_oh[i] || sync_flood) park_q[i] <= 0;
        else if (w_room) park_q[i] <= park_q[i] + 1;
      end
    end
  end

  for (genvar g = 0; g < WB_LINES; g++) begin : g_park
    a_not_parked :
    assert property (@(posedge clk) disable iff (!rst_n) park_q[g] < PARK_LIMIT);
  end

  wire unused_chk = ^{rsv_valid, aio_ready};

endmodule

bind vhn_mem_wbuf vhn_mem_wbuf_chk #(.WB_LINES(WB_LINES)) u_chk (.*);
