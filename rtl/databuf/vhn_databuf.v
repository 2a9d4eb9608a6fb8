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

  localparam integer NUM_BANKS = 4;
  localparam integer BANK_SEL_W = 2;
  localparam integer BANK_DEPTH = TRK_N / NUM_BANKS;
  localparam integer ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam integer TID_W = $clog2(TRK_N);

  // requesters of one bank, in arbiter order
  localparam integer NUM_REQ = 5;
  localparam integer REQ_ING = 0;
  localparam integer REQ_MEM_WR = 1;
  localparam integer REQ_EGR = 2;
  localparam integer REQ_MEM_RD = 3;
  localparam integer REQ_AIO = 4;

  // readers, in the order of their output registers
  localparam integer NUM_RD = 3;
  localparam integer RD_EGR = 0;
  localparam integer RD_MEM = 1;
  localparam integer RD_AIO = 2;

  // memory data is dropped once socket data has landed or is waiting for the same slot
  reg [TRK_N-1:0] landed_q;

  wire mem_same_slot = ing_dw_valid && (ing_dw_slot == mem_dw_slot);
  wire mem_drop = mem_dw_valid && (landed_q[mem_dw_slot[TID_W-1:0]] || mem_same_slot);

  // bank requests
  wire [NUM_REQ-1:0] req_valid;
  wire [NUM_REQ*HTAG_W-1:0] req_slot;

  assign req_valid[REQ_ING] = ing_dw_valid;
  assign req_valid[REQ_MEM_WR] = mem_dw_valid && !mem_drop;
  assign req_valid[REQ_EGR] = egr_dr_valid;
  assign req_valid[REQ_MEM_RD] = mem_dr_valid;
  assign req_valid[REQ_AIO] = aio_dr_valid;
  assign req_slot[REQ_ING*HTAG_W+:HTAG_W] = ing_dw_slot;
  assign req_slot[REQ_MEM_WR*HTAG_W+:HTAG_W] = mem_dw_slot;
  assign req_slot[REQ_EGR*HTAG_W+:HTAG_W] = egr_dr_slot;
  assign req_slot[REQ_MEM_RD*HTAG_W+:HTAG_W] = mem_dr_slot;
  assign req_slot[REQ_AIO*HTAG_W+:HTAG_W] = aio_dr_slot;

  // slot to bank and row
  wire [NUM_REQ*BANK_SEL_W-1:0] req_bank;
  wire [NUM_REQ*ROW_W-1:0] req_row;
  wire unused_slot_bits = ^{req_slot, trk_alloc_tid};

  genvar q;
  generate
    for (q = 0; q < NUM_REQ; q = q + 1) begin : g_slot
      assign req_bank[q*BANK_SEL_W+:BANK_SEL_W] = req_slot[q*HTAG_W+:BANK_SEL_W];
      if (BANK_DEPTH > 1) begin : g_row
        assign req_row[q*ROW_W+:ROW_W] = req_slot[q*HTAG_W+BANK_SEL_W+:ROW_W];
      end else begin : g_one_row
        assign req_row[q*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      end
    end
  endgenerate

  wire [NUM_BANKS*NUM_REQ-1:0] bank_grant;
  wire [NUM_BANKS*LINE_BITS-1:0] bank_rdata;
  reg [NUM_REQ-1:0] req_grant;
  wire [NUM_BANKS-1:0] ing_win;

  // requests as they stand if the ingress asks
  wire [NUM_REQ-1:0] req_valid_if_ing = {
    req_valid[NUM_REQ-1:REQ_MEM_WR+1],
    mem_dw_valid && !landed_q[mem_dw_slot[TID_W-1:0]] && (ing_dw_slot != mem_dw_slot),
    1'b1
  };

  genvar b;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      reg [NUM_REQ-1:0] bank_req;
      reg [ROW_W-1:0] bank_row;
      integer r;

      always @(*) begin
        for (r = 0; r < NUM_REQ; r = r + 1) begin
          bank_req[r] = req_valid[r] && (req_bank[r*BANK_SEL_W+:BANK_SEL_W] == b);
        end
      end

      // round robin, the requester after the last winner first
      reg  [NUM_REQ-1:0] mask_q;
      wire [NUM_REQ-1:0] req_masked = bank_req & mask_q;
      wire [NUM_REQ-1:0] grant_masked = req_masked & (~req_masked + 1'b1);
      wire [NUM_REQ-1:0] grant_plain = bank_req & (~bank_req + 1'b1);
      wire [NUM_REQ-1:0] grant = (|req_masked) ? grant_masked : grant_plain;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_q <= {NUM_REQ{1'b1}};
        end else if (|bank_req) begin
          mask_q <= ~((grant << 1) - 1'b1);
        end
      end

      assign bank_grant[b*NUM_REQ+:NUM_REQ] = grant;

      // The ingress is told whether its write would win this bank before its own request is
      // known, because that request comes late through the tracker's and probe engine's
      // expectation. It holds the lowest index, so it loses only to a requester past the last
      // winner.
      reg [NUM_REQ-1:0] other_req;

      always @(*) begin
        for (r = 0; r < NUM_REQ; r = r + 1) begin
          other_req[r] = (r != REQ_ING) && req_valid_if_ing[r] &&
              (req_bank[r*BANK_SEL_W+:BANK_SEL_W] == b);
        end
      end

      assign ing_win[b] = mask_q[REQ_ING] || !(|(other_req & mask_q));

      wire write = grant[REQ_ING] || grant[REQ_MEM_WR];

      always @(*) begin
        bank_row = {ROW_W{1'b0}};
        for (r = 0; r < NUM_REQ; r = r + 1) begin
          bank_row = bank_row | ({ROW_W{grant[r]}} & req_row[r*ROW_W+:ROW_W]);
        end
      end

      vhn_ram_sp #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (LINE_BITS),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .ce   (|grant),
          .we   (write),
          .addr (bank_row),
          .wdata(grant[REQ_ING] ? ing_dw_data : mem_dw_data),
          .rdata(bank_rdata[b*LINE_BITS+:LINE_BITS])
      );
    end
  endgenerate

  integer i;
  always @(*) begin
    req_grant = {NUM_REQ{1'b0}};
    for (i = 0; i < NUM_BANKS; i = i + 1) begin
      req_grant = req_grant | bank_grant[i*NUM_REQ+:NUM_REQ];
    end
  end

  // writer handshakes
  assign dbuf_ing_ready = ing_win[req_bank[REQ_ING*BANK_SEL_W+:BANK_SEL_W]];
  assign dbuf_mem_wready = req_grant[REQ_MEM_WR] || mem_drop;
  assign dbuf_mem_wdropped = mem_drop;

  // landed and filled bits
  // a new allocation wins over a stray socket write to its slot in the same cycle
  reg [TRK_N-1:0] landed_next;
  reg [TRK_N-1:0] filled_q;
  reg [TRK_N-1:0] filled_next;

  always @(*) begin
    landed_next = landed_q;
    filled_next = filled_q;
    if (req_grant[REQ_ING]) begin
      landed_next[ing_dw_slot[TID_W-1:0]] = 1'b1;
      filled_next[ing_dw_slot[TID_W-1:0]] = 1'b1;
    end
    if (req_grant[REQ_MEM_WR]) begin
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
  wire [NUM_RD-1:0] rd_accept;
  wire [NUM_RD*BANK_SEL_W-1:0] rd_bank;
  wire [NUM_RD-1:0] rd_filled;
  reg [NUM_RD-1:0] rd_s1_q;
  reg [NUM_RD-1:0] rd_filled_s1_q;
  reg [NUM_RD*BANK_SEL_W-1:0] rd_bank_s1_q;
  reg [NUM_RD-1:0] rd_s2_q;
  reg [LINE_BITS-1:0] rd_data_s2_q[0:NUM_RD-1];

  assign rd_accept[RD_EGR] = req_grant[REQ_EGR];
  assign rd_accept[RD_MEM] = req_grant[REQ_MEM_RD];
  assign rd_accept[RD_AIO] = req_grant[REQ_AIO];
  assign rd_bank[RD_EGR*BANK_SEL_W+:BANK_SEL_W] = req_bank[REQ_EGR*BANK_SEL_W+:BANK_SEL_W];
  assign rd_bank[RD_MEM*BANK_SEL_W+:BANK_SEL_W] = req_bank[REQ_MEM_RD*BANK_SEL_W+:BANK_SEL_W];
  assign rd_bank[RD_AIO*BANK_SEL_W+:BANK_SEL_W] = req_bank[REQ_AIO*BANK_SEL_W+:BANK_SEL_W];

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

  assign dbuf_egr_rready = req_grant[REQ_EGR];
  assign dbuf_mem_rready = req_grant[REQ_MEM_RD];
  assign dbuf_aio_rready = req_grant[REQ_AIO];
  assign dbuf_egr_rvalid = rd_s2_q[RD_EGR];
  assign dbuf_mem_rvalid = rd_s2_q[RD_MEM];
  assign dbuf_aio_rvalid = rd_s2_q[RD_AIO];
  assign dbuf_egr_rdata  = rd_data_s2_q[RD_EGR];
  assign dbuf_mem_rdata  = rd_data_s2_q[RD_MEM];
  assign dbuf_aio_rdata  = rd_data_s2_q[RD_AIO];

endmodule
