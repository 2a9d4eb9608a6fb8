module vhn_mem_wbuf #(
    parameter integer WB_LINES = 64
) (
    clk,
    rst_n,
    wb_live,
    sync_flood,
    rd_lline_s6,
    rd_hit_s6,
    rd_line_s6,
    rd_poison_s6,
    fwd_valid_s7,
    fwd_line_s7,
    fwd_data_s8,
    fill_valid,
    fill_tid,
    fill_lline,
    fill_poison,
    fill_data,
    fill_take,
    fill_hold,
    rsv_valid,
    rsv_tid,
    rsv_ready,
    aio_valid,
    aio_tid,
    aio_lline,
    aio_data,
    aio_poison,
    aio_ready,
    merge_hold,
    wr_done_valid,
    wr_done_tid,
    wr_done_line,
    wr_done_moved,
    wr_done_from,
    wr_resp_valid,
    wr_resp_line,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wuser,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    b_hold,
    berr_valid,
    berr_lline,
    merge_valid
);

  // the shared definitions cover every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 4;
  localparam integer BANK_W = 2;
  localparam integer BANK_LINES = WB_LINES / BANKS;
  localparam integer LINE_W = $clog2(WB_LINES);
  localparam integer ROW_W = (BANK_LINES > 1) ? $clog2(BANK_LINES) : 1;
  localparam integer AW_DEPTH = 2;
  localparam integer W_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire wb_live;
  input wire sync_flood;

  // read match in cycle 6, forwarding read in cycle 7, data in cycle 8
  input wire [LOCAL_LINE_W-1:0] rd_lline_s6;
  output wire rd_hit_s6;
  output wire [LINE_W-1:0] rd_line_s6;
  output wire rd_poison_s6;
  input wire fwd_valid_s7;
  input wire [LINE_W-1:0] fwd_line_s7;
  output wire [LINE_BITS-1:0] fwd_data_s8;

  // whole lines read from the data buffer
  input wire fill_valid;
  input wire [HTAG_W-1:0] fill_tid;
  input wire [LOCAL_LINE_W-1:0] fill_lline;
  input wire fill_poison;
  input wire [LINE_BITS-1:0] fill_data;
  output wire fill_take;
  input wire fill_hold;

  // reservations and the merged lines that use them
  input wire rsv_valid;
  input wire [HTAG_W-1:0] rsv_tid;
  output wire rsv_ready;
  input wire aio_valid;
  input wire [HTAG_W-1:0] aio_tid;
  input wire [LOCAL_LINE_W-1:0] aio_lline;
  input wire [LINE_BITS-1:0] aio_data;
  input wire aio_poison;
  output wire aio_ready;
  input wire merge_hold;

  output wire wr_done_valid;
  output wire [HTAG_W-1:0] wr_done_tid;

  // the line a performed write entered, and the unsent older copy whose writes it now carries
  output wire [LINE_W-1:0] wr_done_line;
  output wire wr_done_moved;
  output wire [LINE_W-1:0] wr_done_from;

  // B response of a line, which completes every write the line carries
  output wire wr_resp_valid;
  output wire [LINE_W-1:0] wr_resp_line;

  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AXI_ID_W-1:0] m_axi_awid;
  output wire [LOCAL_ADDR_W-1:0] m_axi_awaddr;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [LINE_BITS-1:0] m_axi_wdata;
  output wire m_axi_wuser;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire b_hold;
  output wire berr_valid;
  output wire [LOCAL_LINE_W-1:0] berr_lline;

  // a write replaced an unsent copy of its line
  output wire merge_valid;

  integer i;
  integer b;
  integer r;

  function automatic [ROW_W-1:0] row_of;
    input [LINE_W-1:0] line;
    integer k;
    begin
      row_of = {ROW_W{1'b0}};
      for (k = 0; k + BANK_W < LINE_W; k = k + 1) begin
        row_of[k] = line[k+BANK_W];
      end
    end
  endfunction

  function automatic [LINE_W-1:0] line_of;
    input [ROW_W-1:0] row;
    input [BANK_W-1:0] bank;
    integer k;
    begin
      line_of = {{(LINE_W - BANK_W) {1'b0}}, bank};
      for (k = BANK_W; k < LINE_W; k = k + 1) begin
        line_of[k] = row[k-BANK_W];
      end
    end
  endfunction

  // line state: free, reserved for a merge, filled and not yet sent, sent and awaiting B
  reg [WB_LINES-1:0] rsv_q;
  reg [WB_LINES-1:0] filled_q;
  reg [WB_LINES-1:0] sent_q;
  reg [WB_LINES-1:0] blocked_q;
  reg [WB_LINES-1:0] poison_q;
  reg [LOCAL_LINE_W-1:0] tag_q[0:WB_LINES-1];
  reg [HTAG_W-1:0] tid_q[0:WB_LINES-1];
  reg [LINE_W-1:0] wait_q[0:WB_LINES-1];

  wire [WB_LINES-1:0] free = ~(rsv_q | filled_q | sent_q);
  wire [WB_LINES-1:0] held = filled_q | sent_q;

  // read match, newest copy first
  reg [WB_LINES-1:0] rd_match;
  always @(*) begin
    for (i = 0; i < WB_LINES; i = i + 1) begin
      rd_match[i] = held[i] && (tag_q[i] == rd_lline_s6);
    end
  end

  wire [WB_LINES-1:0] rd_match_filled = rd_match & filled_q;
  wire [WB_LINES-1:0] rd_pick = (|rd_match_filled) ? rd_match_filled : (rd_match & sent_q);
  reg  [  LINE_W-1:0] rd_line_enc;
  always @(*) begin
    rd_line_enc = {LINE_W{1'b0}};
    for (i = 0; i < WB_LINES; i = i + 1) begin
      if (rd_pick[i]) begin
        rd_line_enc = rd_line_enc | i[LINE_W-1:0];
      end
    end
  end

  assign rd_hit_s6 = |rd_match;
  assign rd_line_s6 = rd_line_enc;
  assign rd_poison_s6 = |(rd_pick & poison_q);

  // free lines per bank
  reg [BANK_LINES-1:0] free_row[0:BANKS-1];
  reg [BANKS-1:0] has_free;
  reg [BANKS-1:0] has_two_free;
  reg [ROW_W-1:0] first_free_row[0:BANKS-1];
  reg [ROW_W-1:0] last_free_row[0:BANKS-1];
  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      for (r = 0; r < BANK_LINES; r = r + 1) begin
        free_row[b][r] = free[r*BANKS+b];
      end
      has_free[b] = |free_row[b];
      has_two_free[b] = 1'b0;
      first_free_row[b] = {ROW_W{1'b0}};
      last_free_row[b] = {ROW_W{1'b0}};
      for (r = BANK_LINES - 1; r >= 0; r = r - 1) begin
        if (free_row[b][r]) begin
          first_free_row[b] = r[ROW_W-1:0];
        end
      end
      for (r = 0; r < BANK_LINES; r = r + 1) begin
        if (free_row[b][r]) begin
          last_free_row[b] = r[ROW_W-1:0];
        end
      end
      if (|(free_row[b] & (free_row[b] - 1'b1))) begin
        has_two_free[b] = 1'b1;
      end
    end
  end

  // forwarding read owns its bank in cycle 7
  wire [BANK_W-1:0] fwd_bank = fwd_line_s7[BANK_W-1:0];
  wire [ROW_W-1:0] fwd_row = row_of(fwd_line_s7);
  wire [BANKS-1:0] fwd_bank_oh = fwd_valid_s7 ? (4'b0001 << fwd_bank) : 4'b0000;

  // AW/W issue, decided from flops first: one candidate per bank, then a bank that forwarding
  // and a waiting merge leave free
  reg [BANKS-1:0] merge_wait_q;
  wire [WB_LINES-1:0] send_ok = filled_q & ~blocked_q;
  wire aw_full;
  wire aw_empty;
  wire [1:0] aw_level;
  wire w_full;
  wire w_empty;
  wire [2:0] w_level;
  reg w_read_q;
  reg [BANK_W-1:0] w_bank_q;
  reg w_poison_q;
  wire w_room = !aw_full && (w_level + {2'b00, w_read_q} < W_DEPTH[2:0]);

  reg [BANK_LINES-1:0] send_row[0:BANKS-1];
  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      for (r = 0; r < BANK_LINES; r = r + 1) begin
        send_row[b][r] = send_ok[r*BANKS+b];
      end
    end
  end

  wire [BANK_LINES-1:0] cand_grant[0:BANKS-1];
  reg [BANKS-1:0] send_bank_ok;
  reg [BANKS-1:0] bank_advance;
  wire [BANKS-1:0] send_bank_grant;
  wire send_go = |send_bank_ok;

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_cand
      vhn_rr_arb #(
          .N(BANK_LINES)
      ) u_cand_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(send_row[gb]),
          .advance(bank_advance[gb]),
          .grant(cand_grant[gb])
      );
    end
  endgenerate

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      send_bank_ok[b] = wb_live && !sync_flood && w_room && (|send_row[b]) && !fwd_bank_oh[b] && !merge_wait_q[b];
      bank_advance[b] = send_bank_grant[b];
    end
  end

  vhn_rr_arb #(
      .N(BANKS)
  ) u_send_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(send_bank_ok),
      .advance(send_go),
      .grant(send_bank_grant)
  );

  reg [BANK_W-1:0] send_bank;
  reg [ ROW_W-1:0] send_row_sel;
  always @(*) begin
    send_bank = {BANK_W{1'b0}};
    send_row_sel = {ROW_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (send_bank_grant[b]) begin
        send_bank = send_bank | b[BANK_W-1:0];
        for (r = 0; r < BANK_LINES; r = r + 1) begin
          if (cand_grant[b][r]) begin
            send_row_sel = send_row_sel | r[ROW_W-1:0];
          end
        end
      end
    end
  end
  wire [LINE_W-1:0] send_line = line_of(send_row_sel, send_bank);
  wire [WB_LINES-1:0] send_oh = send_go ? ({{(WB_LINES - 1) {1'b0}}, 1'b1} << send_line) : {WB_LINES{1'b0}};
  wire [BANKS-1:0] send_bank_oh = send_go ? send_bank_grant : {BANKS{1'b0}};

  // reservation takes the last free row of a bank
  wire rsv_go = rsv_valid && rsv_ready;
  wire [BANKS-1:0] rsv_bank_grant;
  vhn_rr_arb #(
      .N(BANKS)
  ) u_rsv_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(has_free),
      .advance(rsv_go),
      .grant(rsv_bank_grant)
  );

  reg [BANK_W-1:0] rsv_bank;
  always @(*) begin
    rsv_bank = {BANK_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (rsv_bank_grant[b]) begin
        rsv_bank = rsv_bank | b[BANK_W-1:0];
      end
    end
  end
  wire [ ROW_W-1:0] rsv_row = last_free_row[rsv_bank];
  wire [LINE_W-1:0] rsv_line = line_of(rsv_row, rsv_bank);

  assign rsv_ready = wb_live && (|has_free);

  // merged line into its reservation, written in the cycle it is accepted because the merge
  // is complete for the tracker one cycle later
  wire aio_go;
  assign aio_ready = aio_go;

  reg [WB_LINES-1:0] aio_match;
  always @(*) begin
    for (i = 0; i < WB_LINES; i = i + 1) begin
      aio_match[i] = rsv_q[i] && (tid_q[i] == aio_tid);
    end
  end

  reg [LINE_W-1:0] aio_line;
  reg [ BANKS-1:0] aio_bank_oh;
  always @(*) begin
    aio_line = {LINE_W{1'b0}};
    aio_bank_oh = {BANKS{1'b0}};
    for (i = 0; i < WB_LINES; i = i + 1) begin
      if (aio_match[i]) begin
        aio_line = aio_line | i[LINE_W-1:0];
        aio_bank_oh[i%BANKS] = 1'b1;
      end
    end
  end

  // one write per cycle into a bank the reads leave free; fill and merge take turns
  reg aio_turn_q;
  wire fill_first = fill_valid && !aio_turn_q;
  wire aio_can = wb_live && aio_valid && !merge_hold && (|aio_match) &&
      !(|(aio_bank_oh & (fwd_bank_oh | send_bank_oh)));
  assign aio_go = aio_can && !fill_first;

  wire [BANKS-1:0] rsv_bank_oh = rsv_go ? (4'b0001 << rsv_bank) : 4'b0000;
  wire [BANKS-1:0] fill_allowed = has_free & ~fwd_bank_oh & ~send_bank_oh & (has_two_free | ~rsv_bank_oh);
  wire fill_go = wb_live && fill_valid && !fill_hold && (|fill_allowed) && !aio_go;
  assign fill_take = fill_go;

  wire [BANKS-1:0] fill_bank_grant;
  vhn_rr_arb #(
      .N(BANKS)
  ) u_fill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(fill_allowed),
      .advance(fill_go),
      .grant(fill_bank_grant)
  );

  reg [BANK_W-1:0] fill_bank;
  always @(*) begin
    fill_bank = {BANK_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      if (fill_bank_grant[b]) begin
        fill_bank = fill_bank | b[BANK_W-1:0];
      end
    end
  end
  wire [ROW_W-1:0] fill_row = first_free_row[fill_bank];
  wire [LINE_W-1:0] fill_line = line_of(fill_row, fill_bank);

  // the line being written, and older copies of it
  wire wr_go = aio_go || fill_go;
  wire [LINE_W-1:0] wr_line = aio_go ? aio_line : fill_line;
  wire [BANK_W-1:0] wr_bank = wr_line[BANK_W-1:0];
  wire [ROW_W-1:0] wr_row = row_of(wr_line);
  wire [BANKS-1:0] wr_bank_oh = wr_go ? (4'b0001 << wr_bank) : 4'b0000;
  wire [LOCAL_LINE_W-1:0] wr_lline = aio_go ? aio_lline : fill_lline;
  wire wr_poison = aio_go ? aio_poison : fill_poison;
  wire [HTAG_W-1:0] wr_tid = aio_go ? aio_tid : fill_tid;
  wire [LINE_BITS-1:0] wr_data = aio_go ? aio_data : fill_data;

  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire [LINE_W-1:0] b_line = m_axi_bid[LINE_W-1:0];
  wire [WB_LINES-1:0] b_oh = b_fire ? ({{(WB_LINES - 1) {1'b0}}, 1'b1} << b_line) : {WB_LINES{1'b0}};

  reg [WB_LINES-1:0] wr_match;
  always @(*) begin
    for (i = 0; i < WB_LINES; i = i + 1) begin
      wr_match[i] = wr_go && held[i] && (tag_q[i] == wr_lline);
    end
  end

  // an unsent copy is superseded; a copy on AXI, or leaving for it now, holds the new line
  // back until its B
  wire [WB_LINES-1:0] superseded = wr_match & filled_q & ~send_oh;
  wire [WB_LINES-1:0] wait_on = wr_match & (sent_q | send_oh) & ~b_oh;
  reg  [  LINE_W-1:0] wait_line;
  always @(*) begin
    wait_line = {LINE_W{1'b0}};
    for (i = 0; i < WB_LINES; i = i + 1) begin
      if (wait_on[i]) begin
        wait_line = wait_line | i[LINE_W-1:0];
      end
    end
  end

  // a fill goes straight to AW and W when no other line leaves and no older copy is on AXI;
  // skipping the bank read keeps a line within 64 cycles from fill to free at 60-cycle write
  // responses
  wire fill_direct = fill_go && !send_go && !w_read_q && w_room && !sync_flood && !(|wait_on);

  // banks: one access each per cycle
  wire [LINE_BITS-1:0] bank_rdata[0:BANKS-1];
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      wire fwd_here = fwd_bank_oh[gb];
      wire wr_here = wr_bank_oh[gb];
      wire send_here = send_bank_oh[gb];
      wire [ROW_W-1:0] addr = fwd_here ? fwd_row : (wr_here ? wr_row : send_row_sel);
      vhn_ram_sp #(
          .DEPTH (BANK_LINES),
          .WIDTH (LINE_BITS),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk(clk),
          .ce(fwd_here || wr_here || send_here),
          .we(wr_here),
          .addr(addr),
          .wdata(wr_data),
          .rdata(bank_rdata[gb])
      );
    end
  endgenerate

  reg [BANK_W-1:0] fwd_bank_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_bank_q <= {BANK_W{1'b0}};
    end else if (fwd_valid_s7) begin
      fwd_bank_q <= fwd_bank;
    end
  end
  assign fwd_data_s8 = bank_rdata[fwd_bank_q];

  // line state
  wire [WB_LINES-1:0] rsv_oh = rsv_go ? ({{(WB_LINES - 1) {1'b0}}, 1'b1} << rsv_line) : {WB_LINES{1'b0}};
  wire [WB_LINES-1:0] wr_oh = wr_go ? ({{(WB_LINES - 1) {1'b0}}, 1'b1} << wr_line) : {WB_LINES{1'b0}};
  wire [WB_LINES-1:0] direct_oh = fill_direct ? wr_oh : {WB_LINES{1'b0}};
  reg [WB_LINES-1:0] unblock;
  always @(*) begin
    for (i = 0; i < WB_LINES; i = i + 1) begin
      unblock[i] = b_fire && (wait_q[i] == b_line);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_q <= {WB_LINES{1'b0}};
      filled_q <= {WB_LINES{1'b0}};
      sent_q <= {WB_LINES{1'b0}};
      blocked_q <= {WB_LINES{1'b0}};
      aio_turn_q <= 1'b0;
      merge_wait_q <= {BANKS{1'b0}};
    end else begin
      rsv_q <= (rsv_q & ~wr_oh) | rsv_oh;
      filled_q <= (filled_q & ~send_oh & ~superseded) | (wr_oh & ~direct_oh);
      sent_q <= (sent_q & ~b_oh) | send_oh | direct_oh;
      blocked_q <= (blocked_q & ~unblock & ~superseded & ~wr_oh) | (wr_oh & {WB_LINES{|wait_on}});
      if (aio_valid && fill_valid) begin
        aio_turn_q <= !aio_go;
      end
      merge_wait_q <= (aio_valid && !aio_go) ? aio_bank_oh : {BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < WB_LINES; i = i + 1) begin
      if (wr_oh[i]) begin
        tag_q[i] <= wr_lline;
        poison_q[i] <= wr_poison;
        wait_q[i] <= wait_line;
      end
      if (rsv_oh[i]) begin
        tid_q[i] <= rsv_tid;
      end
    end
  end

  // performed writes
  reg [LINE_W-1:0] moved_line;
  always @(*) begin
    moved_line = {LINE_W{1'b0}};
    for (i = 0; i < WB_LINES; i = i + 1) begin
      if (superseded[i]) begin
        moved_line = moved_line | i[LINE_W-1:0];
      end
    end
  end

  reg wr_done_q;
  reg [HTAG_W-1:0] wr_done_tid_q;
  reg [LINE_W-1:0] wr_done_line_q;
  reg wr_done_moved_q;
  reg [LINE_W-1:0] wr_done_from_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_q <= 1'b0;
      wr_done_tid_q <= {HTAG_W{1'b0}};
      wr_done_line_q <= {LINE_W{1'b0}};
      wr_done_moved_q <= 1'b0;
      wr_done_from_q <= {LINE_W{1'b0}};
    end else begin
      wr_done_q <= wr_go;
      wr_done_moved_q <= wr_go && (|superseded);
      if (wr_go) begin
        wr_done_tid_q  <= wr_tid;
        wr_done_line_q <= wr_line;
        wr_done_from_q <= moved_line;
      end
    end
  end
  assign wr_done_valid = wr_done_q;
  assign wr_done_tid   = wr_done_tid_q;
  assign wr_done_line  = wr_done_line_q;
  assign wr_done_moved = wr_done_moved_q;
  assign wr_done_from  = wr_done_from_q;

  // write responses, reported a cycle after the handshake like the performed writes
  reg wr_resp_q;
  reg [LINE_W-1:0] wr_resp_line_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_resp_q <= 1'b0;
      wr_resp_line_q <= {LINE_W{1'b0}};
    end else begin
      wr_resp_q <= b_fire;
      if (b_fire) begin
        wr_resp_line_q <= b_line;
      end
    end
  end
  assign wr_resp_valid = wr_resp_q;
  assign wr_resp_line  = wr_resp_line_q;

  // AW queue and W data queue
  wire aw_pop = m_axi_awvalid && m_axi_awready;
  wire [LINE_W+LOCAL_LINE_W-1:0] aw_head;
  vhn_fifo #(
      .WIDTH  (LINE_W + LOCAL_LINE_W),
      .DEPTH  (AW_DEPTH),
      .LEVEL_W(2)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(send_go || fill_direct),
      .push_data(fill_direct ? {fill_line, fill_lline} : {send_line, tag_q[send_line]}),
      .pop(aw_pop),
      .pop_data(aw_head),
      .empty(aw_empty),
      .full(aw_full),
      .level(aw_level)
  );

  // under sync flood only a write whose address or data has been presented goes on
  reg aw_shown_q;
  reg w_shown_q;
  reg signed [4:0] aw_ahead_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_shown_q <= 1'b0;
      w_shown_q  <= 1'b0;
      aw_ahead_q <= 5'sd0;
    end else begin
      aw_shown_q <= m_axi_awvalid && !m_axi_awready;
      w_shown_q <= m_axi_wvalid && !m_axi_wready;
      aw_ahead_q <= aw_ahead_q + $signed(
          {4'd0, aw_pop}
      ) - $signed(
          {4'd0, m_axi_wvalid && m_axi_wready}
      );
    end
  end

  assign m_axi_awvalid = !aw_empty && (!sync_flood || aw_shown_q || (aw_ahead_q < 5'sd0));
  assign m_axi_awid = {{(AXI_ID_W - LINE_W) {1'b0}}, aw_head[LINE_W+LOCAL_LINE_W-1:LOCAL_LINE_W]};
  assign m_axi_awaddr = {aw_head[LOCAL_LINE_W-1:0], {LINE_OFF_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_read_q   <= 1'b0;
      w_bank_q   <= {BANK_W{1'b0}};
      w_poison_q <= 1'b0;
    end else begin
      w_read_q <= send_go;
      if (send_go) begin
        w_bank_q   <= send_bank;
        w_poison_q <= poison_q[send_line];
      end
    end
  end

  wire w_pop = m_axi_wvalid && m_axi_wready;
  wire [LINE_BITS:0] w_head;
  vhn_fifo #(
      .WIDTH  (LINE_BITS + 1),
      .DEPTH  (W_DEPTH),
      .LEVEL_W(3)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(w_read_q || fill_direct),
      .push_data(fill_direct ? {fill_poison, fill_data} : {w_poison_q, bank_rdata[w_bank_q]}),
      .pop(w_pop),
      .pop_data(w_head),
      .empty(w_empty),
      .full(w_full),
      .level(w_level)
  );

  assign m_axi_wvalid = !w_empty && (!sync_flood || w_shown_q || (aw_ahead_q > 5'sd0));
  assign m_axi_wdata  = w_head[LINE_BITS-1:0];
  assign m_axi_wuser  = w_head[LINE_BITS];

  // write responses
  assign m_axi_bready = wb_live && !b_hold;
  assign berr_valid   = b_fire && m_axi_bresp[1];
  assign berr_lline   = tag_q[b_line];

  // okay and exclusive okay are not told apart; status outputs are for the checker
  wire unused_wbuf = &{1'b0, m_axi_bid[AXI_ID_W-1:LINE_W], m_axi_bresp[0], aw_level, w_full};

  assign merge_valid = |superseded;

endmodule
