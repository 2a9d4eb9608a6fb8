module vhn_regs_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    reg_port_socket,
    reg_amap_cfg,
    reg_irq_en,
    reg_sync_flood_en,
    reg_cmd_valid,
    reg_cmd_op,
    reg_cmd_arg,
    reg_err_clear,
    rcfg_home_ready,
    rcfg_mode,
    rcfg_epoch,
    rcfg_way_en,
    rcfg_socket_en,
    rcfg_busy,
    rcfg_refused,
    rcfg_last_op,
    ras_log_valid,
    ras_log_fatal,
    ras_log_code,
    ras_log_addr,
    ras_log_count,
    ras_cerr_count,
    sync_flood_req,
    ras_log_overflow,
    ras_log_port,
    ras_log_tid,
    ras_class_count,
    reg_timeout,
    reg_perf_freeze,
    reg_perf_clear,
    reg_perf_read,
    reg_perf_index,
    reg_perf_hi,
    perf_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic [31:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input logic [2*AMAP_CFG_W-1:0] reg_amap_cfg;
  input logic reg_irq_en;
  input logic reg_sync_flood_en;
  input logic reg_cmd_valid;
  input logic [CMD_OP_W-1:0] reg_cmd_op;
  input logic [CMD_ARG_W-1:0] reg_cmd_arg;
  input logic reg_err_clear;
  input logic ras_log_overflow;
  input logic [PORT_W-1:0] ras_log_port;
  input logic [HTAG_W-1:0] ras_log_tid;
  input logic [ERR_CLASSES*ERR_CLASS_W-1:0] ras_class_count;
  input logic [TIMEOUT_W-1:0] reg_timeout;
  input logic rcfg_home_ready;
  input logic [1:0] rcfg_mode;
  input logic rcfg_epoch;
  input logic [PF_WAYS-1:0] rcfg_way_en;
  input logic [NUM_SOCKETS-1:0] rcfg_socket_en;
  input logic rcfg_busy;
  input logic rcfg_refused;
  input logic [CMD_OP_W-1:0] rcfg_last_op;
  input logic ras_log_valid;
  input logic ras_log_fatal;
  input logic [3:0] ras_log_code;
  input logic [LINE_ADDR_W-1:0] ras_log_addr;
  input logic [15:0] ras_log_count;
  input logic [15:0] ras_cerr_count;
  input logic sync_flood_req;
  input logic reg_perf_freeze;
  input logic reg_perf_clear;
  input logic reg_perf_read;
  input logic [PERF_INDEX_W-1:0] reg_perf_index;
  input logic reg_perf_hi;
  input logic [31:0] perf_rdata;


  wire setup = psel && !penable;
  wire access = psel && penable;
  wire done = access && pready;
  wire done_ok = done && !pslverr;
  wire amap_access = paddr[11:8] == REG_AMAP0_BASE[11:8] || paddr[11:8] == REG_AMAP1_BASE[11:8];
  wire perf_access = paddr >= REG_PERF_BASE && int'(paddr) < int'(REG_PERF_BASE) + 8 * PERF_NUM;
  wire slow_access = paddr == REG_CMD || paddr == REG_ERR_CLEAR || paddr == REG_PERF_CTRL;

  // a write is performed in its first access cycle, which for a command or clear is a wait state
  wire wait_state = access && !pready;

  // previous cycle, for the protocol and for effects that show a cycle later
  logic started;
  logic setup_d;
  logic ready_d;
  logic wait_d;
  logic write_d;
  logic [APB_ADDR_W-1:0] paddr_d;
  logic pwrite_d;
  logic [31:0] pwdata_d;
  logic [2*AMAP_CFG_W-1:0] amap_cfg_d;
  logic amap_access_d;
  logic epoch_d;
  logic [NUM_PORTS*SOCKET_W-1:0] port_socket_d;
  logic perf_freeze_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      setup_d <= 1'b0;
      ready_d <= 1'b0;
      wait_d <= 1'b0;
      write_d <= 1'b0;
    end else begin
      started <= 1'b1;
      setup_d <= setup;
      ready_d <= rcfg_home_ready;
      wait_d <= wait_state;
      write_d <= (done_ok && pwrite && setup_d) || wait_state;
    end
  end

  // expected read data, from the register description and the status inputs
  function automatic logic [31:0] amap_value(input logic [2*AMAP_CFG_W-1:0] cfg,
                                             input logic copy_bit, input logic [7:0] offset_bits);
    int copy = copy_bit ? 1 : 0;
    int offset = int'(offset_bits);
    logic [31:0] value = '0;
    if (offset < 'h40) begin
      int lsb = copy * AMAP_CFG_W + (offset / 'h10) * RANGE_CFG_W;
      case ((offset / 4) % 4)
        0: for (int b = 0; b < AMAP_BLOCK_W; b++) value[b] = cfg[lsb+RCFG_BASE_LSB+b];
        1: for (int b = 0; b < AMAP_BLOCK_W; b++) value[b] = cfg[lsb+RCFG_LIMIT_LSB+b];
        2: for (int b = 0; b < 9; b++) value[b] = cfg[lsb+b];
        default: for (int b = 0; b < AMAP_LOCAL_BLOCK_W; b++) value[b] = cfg[lsb+RCFG_LOCAL_LSB+b];
      endcase
    end else if (offset < 'h50) begin
      int lsb = copy * AMAP_CFG_W + AMAP_RANGES * RANGE_CFG_W + ((offset - 'h40) / 8) * MMIO_CFG_W;
      if (offset % 8 == 0) begin
        for (int b = 0; b < AMAP_BLOCK_W; b++) value[b] = cfg[lsb+MCFG_BASE_LSB+b];
        value[31] = cfg[lsb+MCFG_EN_BIT];
      end else begin
        for (int b = 0; b < AMAP_BLOCK_W; b++) value[b] = cfg[lsb+MCFG_LIMIT_LSB+b];
      end
    end
    return value;
  endfunction

  logic [31:0] expect_read;

  always_comb begin
    expect_read = '0;
    case (paddr)
      REG_ID: expect_read = 32'h56484e01;
      REG_STATUS:
      expect_read = {26'd0, sync_flood_req, rcfg_busy, rcfg_epoch, rcfg_mode, rcfg_home_ready};
      REG_CTRL: expect_read = {30'd0, reg_sync_flood_en, reg_irq_en};
      REG_PORT_SOCKET: expect_read = {8'd0, reg_port_socket};
      REG_SOCKET_EN: expect_read = {24'd0, rcfg_socket_en};
      REG_WAY_EN: expect_read = {16'd0, rcfg_way_en};
      REG_CMD_STATUS: expect_read = {24'd0, rcfg_last_op, 2'd0, rcfg_refused, rcfg_busy};
      REG_ERR_STATUS: expect_read = {29'd0, ras_log_overflow, ras_log_fatal, ras_log_valid};
      REG_ERR_INFO: expect_read = {9'd0, ras_log_tid, 5'd0, ras_log_port, 4'd0, ras_log_code};
      REG_TIMEOUT: expect_read = {12'd0, reg_timeout};
      12'h050: expect_read = ras_class_count[0+:32];
      12'h054: expect_read = ras_class_count[32+:32];
      12'h058: expect_read = ras_class_count[64+:32];
      12'h05c: expect_read = ras_class_count[96+:32];
      12'h060: expect_read = {16'd0, ras_class_count[128+:16]};
      REG_ERR_ADDR_LO: expect_read = ras_log_addr[31:0];
      REG_ERR_ADDR_HI: expect_read = {24'd0, ras_log_addr[39:32]};
      REG_ERR_COUNT: expect_read = {ras_cerr_count, ras_log_count};
      REG_PERF_CTRL: expect_read = {31'd0, reg_perf_freeze};
      default:
      if (amap_access) expect_read = amap_value(reg_amap_cfg, paddr[9], paddr[7:0]);
      else if (perf_access) expect_read = perf_rdata;
    endcase
  end

  logic [31:0] expect_read_d;

  always_ff @(posedge clk) begin
    expect_read_d <= expect_read;
    paddr_d <= paddr;
    pwrite_d <= pwrite;
    pwdata_d <= pwdata;
    amap_cfg_d <= reg_amap_cfg;
    amap_access_d <= amap_access;
    epoch_d <= rcfg_epoch;
    port_socket_d <= reg_port_socket;
    perf_freeze_d <= reg_perf_freeze;
  end

  // disable iff samples the asynchronous reset, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET

  // APB protocol seen from the requester side
  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) started && access |-> setup_d || wait_d);

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && setup_d |-> paddr == paddr_d && pwrite == pwrite_d && (!pwrite || pwdata == pwdata_d));

  // one wait state for an accepted command or clear write, none for other accesses
  a_wait_only_slow :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_state |-> setup_d && pwrite && slow_access && ready_d);

  a_slow_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && setup_d && pwrite && slow_access && ready_d |-> !pready);

  a_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && !setup_d |-> pready);

  a_refused_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) done && (pwrite || pslverr) |-> prdata == '0);

  a_refused_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && !rcfg_home_ready && !(!pwrite && paddr == REG_STATUS) |-> pslverr);

  a_active_copy_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && pwrite && amap_access && paddr[9] == rcfg_epoch |-> pslverr);

  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && pwrite && (paddr == REG_ID || paddr == REG_STATUS || paddr == REG_SOCKET_EN ||
      paddr == REG_WAY_EN || paddr == REG_CMD_STATUS || paddr == REG_ERR_STATUS ||
      paddr == REG_ERR_COUNT || (paddr >= REG_ERR_CLASS_BASE && paddr <= 12'h060)) |-> pslverr);

  a_id_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_ok && !pwrite && paddr == REG_ID |-> prdata == VHN_ID_VALUE);

  // read data is taken in the setup phase
  a_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_ok && !pwrite && setup_d |-> prdata == expect_read_d);

  // side effects only from accepted writes
  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> reg_cmd_valid == (write_d && paddr_d == REG_CMD));

  a_cmd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_cmd_valid |-> reg_cmd_op == pwdata_d[CMD_OP_W-1:0] &&
      reg_cmd_arg == pwdata_d[31:32-CMD_ARG_W]);

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> reg_err_clear == (write_d && paddr_d == REG_ERR_CLEAR && pwdata_d[0]));

  a_amap_written_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && reg_amap_cfg != amap_cfg_d |-> write_d && amap_access_d);

  a_active_copy_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && rcfg_epoch == epoch_d |->
      (rcfg_epoch ? reg_amap_cfg[2*AMAP_CFG_W-1:AMAP_CFG_W] == amap_cfg_d[2*AMAP_CFG_W-1:AMAP_CFG_W] :
       reg_amap_cfg[AMAP_CFG_W-1:0] == amap_cfg_d[AMAP_CFG_W-1:0]));

  a_port_socket_written_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && reg_port_socket != port_socket_d |-> write_d && paddr_d == REG_PORT_SOCKET);

  a_port_socket_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !started |-> reg_port_socket == 24'hfac688);

  // performance counter control and read port
  a_perf_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> reg_perf_clear == (write_d && paddr_d == REG_PERF_CTRL && pwdata_d[1]));

  a_perf_freeze_written_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && reg_perf_freeze != perf_freeze_d |->
      write_d && paddr_d == REG_PERF_CTRL && reg_perf_freeze == pwdata_d[0]);

  a_perf_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    perf_access |-> int'(reg_perf_index) == (int'(paddr) - int'(REG_PERF_BASE)) / 8 &&
      reg_perf_hi == paddr[2]);

  a_perf_read_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_perf_read == (setup && !pwrite && perf_access && paddr[1:0] == 2'b00 && rcfg_home_ready));

  a_perf_counter_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) done && pwrite && perf_access |-> pslverr);

  c_refused_write :
  cover property (@(posedge clk) disable iff (!rst_n) done && pwrite && pslverr);
  c_amap_write :
  cover property (@(posedge clk) disable iff (!rst_n) done_ok && pwrite && amap_access);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) done && setup_d && $past(done, 2));
  c_read_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    done && !pwrite && setup_d && $past(done, 2) && $past(wait_state, 3));

  // verilator lint_on SYNCASYNCNET

endmodule

bind vhn_regs vhn_regs_chk u_chk (.*);
