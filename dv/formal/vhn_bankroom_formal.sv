module vhn_bankroom_formal #(
    parameter integer PF_SETS = 16,
    parameter integer TRK_N = 4,
    parameter integer ROOM_GAP = 12
) (
    clk,
    rst_n,
    rcfg_way_en,
    rcfg_pf_clear,
    trk_pf_valid,
    trk_pf_alloc,
    trk_pf_tid,
    trk_pf_lline,
    trk_pf_upd_valid,
    trk_pf_upd_tid,
    trk_pf_upd_lline,
    trk_pf_upd_way,
    trk_pf_upd_state,
    bie_ev_ok,
    rcfg_sw_valid,
    rcfg_sw_set,
    rcfg_sw_remove,
    rcfg_sw_socket,
    rcfg_sw_owned,
    bie_ev_free
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SET_W = $clog2(PF_SETS);
  localparam integer COUNT_W = 5;

  input logic clk;
  input logic rst_n;
  input logic [PF_WAYS-1:0] rcfg_way_en;
  input logic rcfg_pf_clear;
  input logic trk_pf_valid;
  input logic trk_pf_alloc;
  input logic [HTAG_W-1:0] trk_pf_tid;
  input logic [LOCAL_LINE_W-1:0] trk_pf_lline;
  input logic trk_pf_upd_valid;
  input logic [HTAG_W-1:0] trk_pf_upd_tid;
  input logic [LOCAL_LINE_W-1:0] trk_pf_upd_lline;
  input logic [PF_WAY_W-1:0] trk_pf_upd_way;
  input logic [1:0] trk_pf_upd_state;
  input logic bie_ev_ok;
  input logic rcfg_sw_valid;
  input logic [SET_W-1:0] rcfg_sw_set;
  input logic rcfg_sw_remove;
  input logic [SOCKET_W-1:0] rcfg_sw_socket;
  input logic rcfg_sw_owned;
  input logic [$clog2(TRK_N+1)-1:0] bie_ev_free;

  // the lookup port carries lookups only, and the answers of the filter are not used here
  /* verilator lint_off PINCONNECTEMPTY */
  logic [PF_BANKS-1:0] bank_room;
  logic clear_busy;

  vhn_pf #(
      .PF_SETS(PF_SETS),
      .TRK_N  (TRK_N)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rcfg_way_en       (rcfg_way_en),
      .rcfg_pf_clear     (rcfg_pf_clear),
      .pf_clear_busy     (clear_busy),
      .trk_pf_valid      (trk_pf_valid),
      .trk_pf_op         (trk_pf_alloc ? PFOP_LOOKUP_ALLOC : PFOP_LOOKUP),
      .trk_pf_tid        (trk_pf_tid),
      .trk_pf_lline      (trk_pf_lline),
      .trk_pf_way        ('0),
      .trk_pf_state      ('0),
      .trk_pf_owner      ('0),
      .trk_pf_sharers    ('0),
      .pf_trk_ready      (),
      .trk_pf_upd_valid  (trk_pf_upd_valid),
      .trk_pf_upd_tid    (trk_pf_upd_tid),
      .trk_pf_upd_lline  (trk_pf_upd_lline),
      .trk_pf_upd_way    (trk_pf_upd_way),
      .trk_pf_upd_state  (trk_pf_upd_state),
      .trk_pf_upd_owner  ('0),
      .trk_pf_upd_sharers('0),
      .pf_trk_upd_ready  (),
      .pf_rsp_valid_p3   (),
      .pf_rsp_tid_p3     (),
      .pf_rsp_result_p3  (),
      .pf_rsp_way_p3     (),
      .pf_rsp_state_p3   (),
      .pf_rsp_owner_p3   (),
      .pf_rsp_sharers_p3 (),
      .pf_rsp_uerr_p3    (),
      .pf_upd_done_valid (),
      .pf_upd_done_tid   (),
      .bie_ev_ok         (bie_ev_ok),
      .pf_ev_valid_p3    (),
      .pf_ev_lline_p3    (),
      .pf_ev_way_p3      (),
      .pf_ev_waiter_p3   (),
      .pf_ecc_cerr       (),
      .pf_ecc_uerr       (),
      .pf_ecc_lline      (),
      .rcfg_sw_valid     (rcfg_sw_valid),
      .rcfg_sw_set       (rcfg_sw_set),
      .pf_sw_ready       (),
      .pf_sw_valid_p3    (),
      .pf_sw_ways_p3     (),
      .pf_sw_tags_p3     (),
      .rcfg_sw_remove    (rcfg_sw_remove),
      .rcfg_sw_socket    (rcfg_sw_socket),
      .rcfg_sw_owned     (rcfg_sw_owned),
      .bie_ev_free       (bie_ev_free),
      .pf_room_wait      (),
      .pf_bank_room      (bank_room)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  `include "vhn_formal_reset.svh"

  // A bank is without room for at most ROOM_GAP cycles in a row outside a filter clear, because
  // its queue issues whenever its head is not held back by a lookup of its own set in P2 or P3.
  // A clear stops every queue, so a run starts again when the clear ends.
  logic [COUNT_W-1:0] full_q[PF_BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < PF_BANKS; b++) full_q[b] <= '0;
    end else begin
      for (int b = 0; b < PF_BANKS; b++) begin
        if (bank_room[b] || clear_busy || rcfg_pf_clear) begin
          full_q[b] <= '0;
        end else if (full_q[b] != '1) begin
          full_q[b] <= full_q[b] + 1'b1;
        end
      end
    end
  end

  // each queue holds at most its depth, as many ops as its pointers span
  logic [PF_BANKS-1:0] queue_ok;

  // and every op that it holds is on its own bank
  localparam integer LINE_LSB = PFE_SHARERS_W + PFE_OWNER_W + PFE_STATE_W + PF_WAY_W;

  for (genvar g = 0; g < PF_BANKS; g++) begin : g_level
    wire  [2:0] level = dut.g_queue[g].level_q;
    wire  [1:0] span = dut.g_queue[g].wr_ptr_q - dut.g_queue[g].rd_ptr_q;
    logic [3:0] slot_ok;

    for (genvar k = 0; k < 4; k++) begin : g_slot
      wire [1:0] place = 2'(k) - dut.g_queue[g].rd_ptr_q;
      wire [PF_BANK_W-1:0] bank = dut.g_queue[g].slot_q[k][LINE_LSB+:PF_BANK_W];
      assign slot_ok[k] = (3'(place) >= level) || (bank == PF_BANK_W'(g));
    end

    assign queue_ok[g] = (level <= 3'd4) && (span == level[1:0]) && (&slot_ok);
  end

  always_comb begin
    if (check) begin
      for (int b = 0; b < PF_BANKS; b++) begin
        assert (queue_ok[b]);
        assert (full_q[b] <= ROOM_GAP);
      end
    end
  end

endmodule
