module vhn_databuf #(
    parameter integer TRK_N = 128
) (
    clk,
    rst_n,
    trk_alloc_valid,
    trk_alloc_tid,
    ing_dw_valid,
    ing_dw_slot,
    ing_dw_data,
    dbuf_ing_ready,
    mem_dw_valid,
    mem_dw_slot,
    mem_dw_data,
    dbuf_mem_wready,
    dbuf_mem_wdropped,
    egr_dr_valid,
    egr_dr_slot,
    dbuf_egr_rready,
    dbuf_egr_rvalid,
    dbuf_egr_rdata,
    mem_dr_valid,
    mem_dr_slot,
    dbuf_mem_rready,
    dbuf_mem_rvalid,
    dbuf_mem_rdata,
    aio_dr_valid,
    aio_dr_slot,
    dbuf_aio_rready,
    dbuf_aio_rvalid,
    dbuf_aio_rdata
);

  // the shared definitions hold more names than this unit needs
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // a new entry opens its slot; memory data may land until a socket's data does
  input wire trk_alloc_valid;
  input wire [HTAG_W-1:0] trk_alloc_tid;

  // socket data (probe-ack data or full-line write data)
  input wire ing_dw_valid;
  input wire [HTAG_W-1:0] ing_dw_slot;
  input wire [LINE_BITS-1:0] ing_dw_data;
  output wire dbuf_ing_ready;

  // memory read data or data forwarded from the write buffer; dropped once socket data has landed
  input wire mem_dw_valid;
  input wire [HTAG_W-1:0] mem_dw_slot;
  input wire [LINE_BITS-1:0] mem_dw_data;
  output wire dbuf_mem_wready;
  output wire dbuf_mem_wdropped;

  // readers; data follows an accepted read by exactly DBUF_RD_LAT cycles
  input wire egr_dr_valid;
  input wire [HTAG_W-1:0] egr_dr_slot;
  output wire dbuf_egr_rready;
  output wire dbuf_egr_rvalid;
  output wire [LINE_BITS-1:0] dbuf_egr_rdata;
  input wire mem_dr_valid;
  input wire [HTAG_W-1:0] mem_dr_slot;
  output wire dbuf_mem_rready;
  output wire dbuf_mem_rvalid;
  output wire [LINE_BITS-1:0] dbuf_mem_rdata;
  input wire aio_dr_valid;
  input wire [HTAG_W-1:0] aio_dr_slot;
  output wire dbuf_aio_rready;
  output wire dbuf_aio_rvalid;
  output wire [LINE_BITS-1:0] dbuf_aio_rdata;

  localparam integer NUM_BANKS = 2;
  localparam integer BANK_SEL_W = 1;
  localparam integer BANK_DEPTH = TRK_N / NUM_BANKS;
  localparam integer ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam integer TID_W = $clog2(TRK_N);

  // readers, in arbiter order and in the order of their output registers
  localparam integer NUM_RD = 3;
  localparam integer RD_EGR = 0;
  localparam integer RD_MEM = 1;
  localparam integer RD_AIO = 2;

  // memory data is dropped once socket data has landed or is waiting for the same slot
  reg [TRK_N-1:0] landed_q;

  wire mem_same_slot = ing_dw_valid && (ing_dw_slot == mem_dw_slot);
  wire mem_drop = mem_dw_valid && (landed_q[mem_dw_slot[TID_W-1:0]] || mem_same_slot);
  wire mem_live = mem_dw_valid && !landed_q[mem_dw_slot[TID_W-1:0]];
  wire mem_store = mem_dw_valid && !mem_drop;

  // slot to bank and row
  wire unused_slot_bits = ^{
    ing_dw_slot, mem_dw_slot, egr_dr_slot, mem_dr_slot, aio_dr_slot, trk_alloc_tid
  };
  wire [BANK_SEL_W-1:0] ing_bank = ing_dw_slot[BANK_SEL_W-1:0];
  wire [BANK_SEL_W-1:0] mem_bank = mem_dw_slot[BANK_SEL_W-1:0];
  wire [ROW_W-1:0] ing_row;
  wire [ROW_W-1:0] mem_row;

  wire [NUM_RD-1:0] rd_valid;
  wire [NUM_RD*HTAG_W-1:0] rd_slot;
  wire [NUM_RD*BANK_SEL_W-1:0] rd_bank;
  wire [NUM_RD*ROW_W-1:0] rd_row;

  assign rd_valid[RD_EGR] = egr_dr_valid;
  assign rd_valid[RD_MEM] = mem_dr_valid;
  assign rd_valid[RD_AIO] = aio_dr_valid;
  assign rd_slot[RD_EGR*HTAG_W+:HTAG_W] = egr_dr_slot;
  assign rd_slot[RD_MEM*HTAG_W+:HTAG_W] = mem_dr_slot;
  assign rd_slot[RD_AIO*HTAG_W+:HTAG_W] = aio_dr_slot;

  genvar q;
  generate
    if (BANK_DEPTH > 1) begin : g_wr_row
      assign ing_row = ing_dw_slot[BANK_SEL_W+:ROW_W];
      assign mem_row = mem_dw_slot[BANK_SEL_W+:ROW_W];
    end else begin : g_wr_one_row
      assign ing_row = {ROW_W{1'b0}};
      assign mem_row = {ROW_W{1'b0}};
    end

    for (q = 0; q < NUM_RD; q = q + 1) begin : g_rd_slot
      assign rd_bank[q*BANK_SEL_W+:BANK_SEL_W] = rd_slot[q*HTAG_W+:BANK_SEL_W];
      if (BANK_DEPTH > 1) begin : g_row
        assign rd_row[q*ROW_W+:ROW_W] = rd_slot[q*HTAG_W+BANK_SEL_W+:ROW_W];
      end else begin : g_one_row
        assign rd_row[q*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      end
    end
  endgenerate

  // A read and a write of one row never meet in a bank, because the macros leave that read
  // undefined. A read waits while memory data for its slot is presented, so memory data never
  // waits for a reader. Socket data waits while a reader presents its slot.
  wire [NUM_RD-1:0] rd_req;
  wire [NUM_RD-1:0] rd_hits_ing;
  generate
    for (q = 0; q < NUM_RD; q = q + 1) begin : g_rd_req
      wire [HTAG_W-1:0] slot = rd_slot[q*HTAG_W+:HTAG_W];
      assign rd_req[q] = rd_valid[q] && !(mem_live && (slot == mem_dw_slot));
      assign rd_hits_ing[q] = rd_valid[q] && (slot == ing_dw_slot);
    end
  endgenerate

  wire [NUM_BANKS*NUM_RD-1:0] bank_rd_grant;
  wire [NUM_BANKS*LINE_BITS-1:0] bank_rdata;
  wire [NUM_BANKS-1:0] ing_win;
  wire [NUM_BANKS-1:0] ing_grant;
  wire [NUM_BANKS-1:0] mem_grant;

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      reg [NUM_RD-1:0] bank_rd_req;
      reg [ROW_W-1:0] bank_rd_row;
      integer r;

      always @(*) begin
        for (r = 0; r < NUM_RD; r = r + 1) begin
          bank_rd_req[r] = rd_req[r] && (rd_bank[r*BANK_SEL_W+:BANK_SEL_W] == b);
        end
      end

      // read port: round robin, the reader after the last winner first
      reg  [NUM_RD-1:0] rd_mask_q;
      wire [NUM_RD-1:0] rd_req_masked = bank_rd_req & rd_mask_q;
      wire [NUM_RD-1:0] rd_grant_masked = rd_req_masked & (~rd_req_masked + 1'b1);
      wire [NUM_RD-1:0] rd_grant_plain = bank_rd_req & (~bank_rd_req + 1'b1);
      wire [NUM_RD-1:0] rd_grant = (|rd_req_masked) ? rd_grant_masked : rd_grant_plain;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_mask_q <= {NUM_RD{1'b1}};
        end else if (|bank_rd_req) begin
          rd_mask_q <= ~((rd_grant << 1) - 1'b1);
        end
      end

      assign bank_rd_grant[b*NUM_RD+:NUM_RD] = rd_grant;

      always @(*) begin
        bank_rd_row = {ROW_W{1'b0}};
        for (r = 0; r < NUM_RD; r = r + 1) begin
          bank_rd_row = bank_rd_row | ({ROW_W{rd_grant[r]}} & rd_row[r*ROW_W+:ROW_W]);
        end
      end

      // write port: socket data and memory data take turns when both wait. The ingress is told
      // whether it would win before its own request is known, because that request comes late
      // through the tracker's and probe engine's expectation, so memory data is counted as it
      // would stand if the ingress asks.
      reg  ing_first_q;
      wire ing_here = ing_bank == b;
      wire mem_here = mem_bank == b;
      wire mem_if_ing = mem_live && mem_here && (ing_dw_slot != mem_dw_slot);

      assign ing_win[b]   = !(|rd_hits_ing) && (ing_first_q || !mem_if_ing);
      assign ing_grant[b] = ing_dw_valid && ing_here && ing_win[b];
      assign mem_grant[b] = mem_store && mem_here && !ing_grant[b];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ing_first_q <= 1'b1;
        end else if (ing_grant[b]) begin
          ing_first_q <= 1'b0;
        end else if (mem_grant[b]) begin
          ing_first_q <= 1'b1;
        end
      end

      vhn_ram_1r1w #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (LINE_BITS),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .we   (ing_grant[b] || mem_grant[b]),
          .waddr(ing_grant[b] ? ing_row : mem_row),
          .wdata(ing_grant[b] ? ing_dw_data : mem_dw_data),
          .re   (|rd_grant),
          .raddr(bank_rd_row),
          .rdata(bank_rdata[b*LINE_BITS+:LINE_BITS])
      );
    end
  endgenerate

  integer i;
  reg [NUM_RD-1:0] rd_accept;

  always @(*) begin
    rd_accept = {NUM_RD{1'b0}};
    for (i = 0; i < NUM_BANKS; i = i + 1) begin
      rd_accept = rd_accept | bank_rd_grant[i*NUM_RD+:NUM_RD];
    end
  end

  // writer handshakes
  assign dbuf_ing_ready = ing_win[ing_bank];
  assign dbuf_mem_wready = (|mem_grant) || mem_drop;
  assign dbuf_mem_wdropped = mem_drop;

  // landed and filled bits
  // a new allocation wins over a stray socket write to its slot in the same cycle
  reg [TRK_N-1:0] landed_next;
  reg [TRK_N-1:0] filled_q;
  reg [TRK_N-1:0] filled_next;

  always @(*) begin
    landed_next = landed_q;
    filled_next = filled_q;
    if (|ing_grant) begin
      landed_next[ing_dw_slot[TID_W-1:0]] = 1'b1;
      filled_next[ing_dw_slot[TID_W-1:0]] = 1'b1;
    end
    if (|mem_grant) begin
      filled_next[mem_dw_slot[TID_W-1:0]] = 1'b1;
    end
    if (trk_alloc_valid) begin
      landed_next[trk_alloc_tid[TID_W-1:0]] = 1'b0;
      filled_next[trk_alloc_tid[TID_W-1:0]] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= {TRK_N{1'b0}};
      filled_q <= {TRK_N{1'b0}};
    end else begin
      landed_q <= landed_next;
      filled_q <= filled_next;
    end
  end

  // read pipeline
  wire [NUM_RD-1:0] rd_filled;
  reg [NUM_RD-1:0] rd_s1_q;
  reg [NUM_RD-1:0] rd_filled_s1_q;
  reg [NUM_RD*BANK_SEL_W-1:0] rd_bank_s1_q;
  reg [NUM_RD-1:0] rd_s2_q;
  reg [LINE_BITS-1:0] rd_data_s2_q[0:NUM_RD-1];

  // A slot that nothing has written since its allocation reads as zero. A removal sweep
  // writes such a slot to memory poisoned, and stale data of an earlier transaction must
  // not leave the chip.
  assign rd_filled[RD_EGR] = filled_q[egr_dr_slot[TID_W-1:0]];
  assign rd_filled[RD_MEM] = filled_q[mem_dr_slot[TID_W-1:0]];
  assign rd_filled[RD_AIO] = filled_q[aio_dr_slot[TID_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1_q <= {NUM_RD{1'b0}};
      rd_filled_s1_q <= {NUM_RD{1'b0}};
      rd_bank_s1_q <= {(NUM_RD * BANK_SEL_W) {1'b0}};
      rd_s2_q <= {NUM_RD{1'b0}};
    end else begin
      rd_s1_q <= rd_accept;
      rd_filled_s1_q <= rd_filled;
      rd_bank_s1_q <= rd_bank;
      rd_s2_q <= rd_s1_q;
    end
  end

  reg [LINE_BITS-1:0] rd_data_s1[0:NUM_RD-1];
  integer k;

  always @(*) begin
    for (i = 0; i < NUM_RD; i = i + 1) begin
      rd_data_s1[i] = {LINE_BITS{1'b0}};
      for (k = 0; k < NUM_BANKS; k = k + 1) begin
        if (rd_bank_s1_q[i*BANK_SEL_W+:BANK_SEL_W] == k[BANK_SEL_W-1:0]) begin
          rd_data_s1[i] = bank_rdata[k*LINE_BITS+:LINE_BITS];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_RD; i = i + 1) begin
      if (rd_s1_q[i]) begin
        rd_data_s2_q[i] <= rd_data_s1[i] & {LINE_BITS{rd_filled_s1_q[i]}};
      end
    end
  end

  assign dbuf_egr_rready = rd_accept[RD_EGR];
  assign dbuf_mem_rready = rd_accept[RD_MEM];
  assign dbuf_aio_rready = rd_accept[RD_AIO];
  assign dbuf_egr_rvalid = rd_s2_q[RD_EGR];
  assign dbuf_mem_rvalid = rd_s2_q[RD_MEM];
  assign dbuf_aio_rvalid = rd_s2_q[RD_AIO];
  assign dbuf_egr_rdata  = rd_data_s2_q[RD_EGR];
  assign dbuf_mem_rdata  = rd_data_s2_q[RD_MEM];
  assign dbuf_aio_rdata  = rd_data_s2_q[RD_AIO];

endmodule
