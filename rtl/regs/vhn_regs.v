module vhn_regs (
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

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // configuration
  output wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  output wire [2*AMAP_CFG_W-1:0] reg_amap_cfg;
  output wire reg_irq_en;
  output wire reg_sync_flood_en;

  // commands and log clear
  output wire reg_cmd_valid;
  output wire [CMD_OP_W-1:0] reg_cmd_op;
  output wire [CMD_ARG_W-1:0] reg_cmd_arg;
  output wire reg_err_clear;

  // status
  input wire rcfg_home_ready;
  input wire [1:0] rcfg_mode;
  input wire rcfg_epoch;
  input wire [PF_WAYS-1:0] rcfg_way_en;
  input wire [NUM_SOCKETS-1:0] rcfg_socket_en;
  input wire rcfg_busy;
  input wire rcfg_refused;
  input wire [CMD_OP_W-1:0] rcfg_last_op;
  input wire ras_log_valid;
  input wire ras_log_fatal;
  input wire [3:0] ras_log_code;
  input wire [LINE_ADDR_W-1:0] ras_log_addr;
  input wire [15:0] ras_log_count;
  input wire [15:0] ras_cerr_count;
  input wire sync_flood_req;

  // error log extensions and timeouts
  input wire ras_log_overflow;
  input wire [PORT_W-1:0] ras_log_port;
  input wire [HTAG_W-1:0] ras_log_tid;
  input wire [ERR_CLASSES*ERR_CLASS_W-1:0] ras_class_count;
  output wire [TIMEOUT_W-1:0] reg_timeout;

  // performance counters
  output wire reg_perf_freeze;
  output wire reg_perf_clear;
  output wire reg_perf_read;
  output wire [PERF_INDEX_W-1:0] reg_perf_index;
  output wire reg_perf_hi;
  input wire [31:0] perf_rdata;

  localparam [11:0] AMAP_COPY_MASK = 12'hf00;
  localparam integer AMAP_END = {20'd0, AMAP_MMIO_OFS} + AMAP_MMIO * {20'd0, AMAP_MMIO_STRIDE};
  localparam integer PERF_END = {20'd0, REG_PERF_BASE} + 8 * PERF_NUM;
  localparam [23:0] PORT_SOCKET_RESET = 24'hfac688;
  localparam integer MMIO_EN_REG_BIT = 31;
  localparam integer RANGE_CTRL_W = RCFG_INDEX_LSB + RCFG_INDEX_W;
  localparam integer MMIO_BASE_OFS = AMAP_RANGES * RANGE_CFG_W;
  localparam integer MMIO_REG_W = 3;

  genvar c;
  genvar r;

  // register state
  reg irq_en_q;
  reg sync_flood_en_q;
  reg [NUM_PORTS*SOCKET_W-1:0] port_socket_q;
  reg [2*AMAP_CFG_W-1:0] amap_cfg_q;
  reg [TIMEOUT_W-1:0] timeout_q;
  reg perf_freeze_q;
  reg perf_clear_q;

  // address decode
  wire aligned = paddr[1:0] == 2'b00;
  wire [11:0] word_addr = {paddr[11:2], 2'b00};
  wire amap_hit = aligned && ((paddr & AMAP_COPY_MASK) == REG_AMAP0_BASE ||
      (paddr & AMAP_COPY_MASK) == REG_AMAP1_BASE) && paddr[7:0] < AMAP_END[7:0];
  wire amap_copy = (paddr & AMAP_COPY_MASK) == REG_AMAP1_BASE;
  wire amap_is_mmio = paddr[7:0] >= AMAP_MMIO_OFS[7:0];
  wire [1:0] amap_range = paddr[5:4];
  wire [1:0] amap_reg = paddr[3:2];
  wire amap_mmio = paddr[MMIO_REG_W];
  wire perf_hit = aligned && word_addr >= REG_PERF_BASE && word_addr < PERF_END[11:0];
  wire [11:0] class_offset = word_addr - REG_ERR_CLASS_BASE;
  wire class_hit = aligned && word_addr >= REG_ERR_CLASS_BASE &&
      class_offset < 12'd4 * ERR_CLASS_REGS[11:0];
  wire [ERR_CLASS_REGS*2*ERR_CLASS_W-1:0] class_padded = {
    {(ERR_CLASS_REGS * 2 - ERR_CLASSES) * ERR_CLASS_W{1'b0}}, ras_class_count
  };

  reg mapped;
  reg writable;

  always @(*) begin
    mapped   = 1'b1;
    writable = 1'b0;
    if (amap_hit) begin
      writable = 1'b1;
    end else if (perf_hit || class_hit) begin
      writable = 1'b0;
    end else if (!aligned) begin
      mapped = 1'b0;
    end else begin
      case (word_addr)
        REG_ID, REG_STATUS, REG_SOCKET_EN, REG_WAY_EN, REG_CMD_STATUS: writable = 1'b0;
        REG_PERF_CTRL: writable = 1'b1;
        REG_ERR_STATUS, REG_ERR_INFO, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_COUNT:
        writable = 1'b0;
        REG_CTRL, REG_PORT_SOCKET, REG_CMD, REG_ERR_CLEAR, REG_TIMEOUT: writable = 1'b1;
        default: mapped = 1'b0;
      endcase
    end
  end

  // read data
  reg [31:0] amap_read;
  reg [31:0] read_value;

  always @(*) begin
    amap_read = 32'd0;
    if (amap_is_mmio) begin : mmio_read
      reg [MMIO_CFG_W-1:0] mmio;
      mmio = amap_cfg_q[amap_copy*AMAP_CFG_W+MMIO_BASE_OFS+amap_mmio*MMIO_CFG_W+:MMIO_CFG_W];
      if (paddr[2]) begin
        amap_read[AMAP_BLOCK_W-1:0] = mmio[MCFG_LIMIT_LSB+:AMAP_BLOCK_W];
      end else begin
        amap_read[AMAP_BLOCK_W-1:0] = mmio[MCFG_BASE_LSB+:AMAP_BLOCK_W];
        amap_read[MMIO_EN_REG_BIT]  = mmio[MCFG_EN_BIT];
      end
    end else begin : range_read
      reg [RANGE_CFG_W-1:0] range;
      range = amap_cfg_q[amap_copy*AMAP_CFG_W+amap_range*RANGE_CFG_W+:RANGE_CFG_W];
      case (amap_reg)
        2'd0: amap_read[AMAP_BLOCK_W-1:0] = range[RCFG_BASE_LSB+:AMAP_BLOCK_W];
        2'd1: amap_read[AMAP_BLOCK_W-1:0] = range[RCFG_LIMIT_LSB+:AMAP_BLOCK_W];
        2'd2: amap_read[RANGE_CTRL_W-1:0] = range[RANGE_CTRL_W-1:0];
        default: amap_read[AMAP_LOCAL_BLOCK_W-1:0] = range[RCFG_LOCAL_LSB+:AMAP_LOCAL_BLOCK_W];
      endcase
    end
  end

  always @(*) begin
    read_value = 32'd0;
    if (amap_hit) begin
      read_value = amap_read;
    end else if (class_hit) begin
      read_value = class_padded[class_offset[4:2]*32+:32];
    end else if (perf_hit) begin
      read_value = perf_rdata;
    end else begin
      case (word_addr)
        REG_ID: read_value = VHN_ID_VALUE;
        REG_STATUS: begin
          read_value[STATUS_INIT_DONE_BIT] = rcfg_home_ready;
          read_value[STATUS_MODE_LSB+:2] = rcfg_mode;
          read_value[STATUS_EPOCH_BIT] = rcfg_epoch;
          read_value[STATUS_BUSY_BIT] = rcfg_busy;
          read_value[STATUS_SYNC_FLOOD_BIT] = sync_flood_req;
        end
        REG_CTRL: begin
          read_value[CTRL_IRQ_EN_BIT] = irq_en_q;
          read_value[CTRL_SYNC_FLOOD_EN_BIT] = sync_flood_en_q;
        end
        REG_PORT_SOCKET: read_value[NUM_PORTS*SOCKET_W-1:0] = port_socket_q;
        REG_SOCKET_EN: read_value[NUM_SOCKETS-1:0] = rcfg_socket_en;
        REG_WAY_EN: read_value[PF_WAYS-1:0] = rcfg_way_en;
        REG_CMD_STATUS: begin
          read_value[CMDST_BUSY_BIT] = rcfg_busy;
          read_value[CMDST_REFUSED_BIT] = rcfg_refused;
          read_value[CMDST_OP_LSB+:CMD_OP_W] = rcfg_last_op;
        end
        REG_ERR_STATUS: begin
          read_value[1:0] = {ras_log_fatal, ras_log_valid};
          read_value[ERR_STATUS_OVERFLOW_BIT] = ras_log_overflow;
        end
        REG_ERR_INFO: begin
          read_value[3:0] = ras_log_code;
          read_value[ERR_INFO_PORT_LSB+:PORT_W] = ras_log_port;
          read_value[ERR_INFO_TID_LSB+:HTAG_W] = ras_log_tid;
        end
        REG_TIMEOUT: read_value[TIMEOUT_W-1:0] = timeout_q;
        REG_ERR_ADDR_LO: read_value = ras_log_addr[31:0];
        REG_ERR_ADDR_HI: read_value[LINE_ADDR_W-33:0] = ras_log_addr[LINE_ADDR_W-1:32];
        REG_ERR_COUNT: read_value = {ras_cerr_count, ras_log_count};
        REG_PERF_CTRL: read_value[PERF_CTRL_FREEZE_BIT] = perf_freeze_q;
        default: read_value = 32'd0;
      endcase
    end
  end

  // refusals known in the setup phase
  wire status_read = !pwrite && aligned && word_addr == REG_STATUS;
  wire refuse_setup = !mapped || (!rcfg_home_ready && !status_read) || (pwrite && !writable);

  // the units act on these writes a cycle after the write is performed
  wire slow_write = pwrite && aligned &&
      (word_addr == REG_CMD || word_addr == REG_ERR_CLEAR || word_addr == REG_PERF_CTRL);

  // setup phase: decide and fetch, so that PRDATA and PSLVERR leave flops.
  // the active-copy check repeats in the access phase, because an epoch switch
  // can flip rcfg_epoch between the two phases.
  wire setup = psel && !penable;
  wire access = psel && penable;

  reg refuse_q;
  reg amap_write_q;
  reg amap_copy_q;
  reg [31:0] rdata_q;
  reg wait_q;
  reg held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_q <= 1'b1;
      amap_write_q <= 1'b0;
      amap_copy_q <= 1'b0;
      rdata_q <= 32'd0;
    end else if (setup) begin
      refuse_q <= refuse_setup;
      amap_write_q <= pwrite && amap_hit;
      amap_copy_q <= amap_copy;
      rdata_q <= (pwrite || refuse_setup) ? 32'd0 : read_value;
    end
  end

  // A command or clear is performed in a wait state, so that its effect is in place when the
  // access completes and a read set up in the next cycle returns it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      wait_q <= setup && slow_write && !refuse_setup;
      held_q <= wait_q;
    end
  end

  wire active_copy_write = amap_write_q && (amap_copy_q == rcfg_epoch);
  wire refuse = refuse_q || active_copy_write;
  wire write_ok = access && pwrite && !refuse && !held_q;

  assign pready  = !wait_q;
  assign pslverr = access && refuse;
  assign prdata  = rdata_q;

  // control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q <= 1'b0;
      sync_flood_en_q <= 1'b0;
      port_socket_q <= PORT_SOCKET_RESET;
      timeout_q <= TIMEOUT_RESET;
    end else if (write_ok) begin
      if (word_addr == REG_CTRL) begin
        irq_en_q <= pwdata[CTRL_IRQ_EN_BIT];
        sync_flood_en_q <= pwdata[CTRL_SYNC_FLOOD_EN_BIT];
      end
      if (word_addr == REG_PORT_SOCKET) begin
        port_socket_q <= pwdata[NUM_PORTS*SOCKET_W-1:0];
      end
      if (word_addr == REG_TIMEOUT) begin
        timeout_q <= pwdata[TIMEOUT_W-1:0] & TIMEOUT_FIELDS;
      end
    end
  end

  // address-map copies
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_copy
      wire copy_write = write_ok && amap_hit && (amap_copy == c);

      for (r = 0; r < AMAP_RANGES; r = r + 1) begin : g_range
        localparam integer LSB = c * AMAP_CFG_W + r * RANGE_CFG_W;

        wire range_write = copy_write && !amap_is_mmio && (amap_range == r);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            amap_cfg_q[LSB+:RANGE_CFG_W] <= {RANGE_CFG_W{1'b0}};
          end else if (range_write) begin
            case (amap_reg)
              2'd0: amap_cfg_q[LSB+RCFG_BASE_LSB+:AMAP_BLOCK_W] <= pwdata[AMAP_BLOCK_W-1:0];
              2'd1: amap_cfg_q[LSB+RCFG_LIMIT_LSB+:AMAP_BLOCK_W] <= pwdata[AMAP_BLOCK_W-1:0];
              2'd2: amap_cfg_q[LSB+:RANGE_CTRL_W] <= pwdata[RANGE_CTRL_W-1:0];
              default:
              amap_cfg_q[LSB+RCFG_LOCAL_LSB+:AMAP_LOCAL_BLOCK_W] <= pwdata[AMAP_LOCAL_BLOCK_W-1:0];
            endcase
          end
        end
      end

      for (r = 0; r < AMAP_MMIO; r = r + 1) begin : g_mmio
        localparam integer LSB = c * AMAP_CFG_W + MMIO_BASE_OFS + r * MMIO_CFG_W;

        wire mmio_write = copy_write && amap_is_mmio && (amap_mmio == r);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            amap_cfg_q[LSB+:MMIO_CFG_W] <= {MMIO_CFG_W{1'b0}};
          end else if (mmio_write) begin
            if (paddr[2]) begin
              amap_cfg_q[LSB+MCFG_LIMIT_LSB+:AMAP_BLOCK_W] <= pwdata[AMAP_BLOCK_W-1:0];
            end else begin
              amap_cfg_q[LSB+MCFG_BASE_LSB+:AMAP_BLOCK_W] <= pwdata[AMAP_BLOCK_W-1:0];
              amap_cfg_q[LSB+MCFG_EN_BIT] <= pwdata[MMIO_EN_REG_BIT];
            end
          end
        end
      end
    end
  endgenerate

  // command and clear pulses
  reg cmd_valid_q;
  reg [CMD_OP_W-1:0] cmd_op_q;
  reg [CMD_ARG_W-1:0] cmd_arg_q;
  reg err_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_op_q <= CMD_NOP;
      cmd_arg_q <= {CMD_ARG_W{1'b0}};
      err_clear_q <= 1'b0;
    end else begin
      cmd_valid_q <= write_ok && word_addr == REG_CMD;
      err_clear_q <= write_ok && word_addr == REG_ERR_CLEAR && pwdata[0];
      if (write_ok && word_addr == REG_CMD) begin
        cmd_op_q  <= pwdata[CMD_OP_W-1:0];
        cmd_arg_q <= pwdata[31:32-CMD_ARG_W];
      end
    end
  end

  // performance counter control; a low-half read in the setup phase copies the high half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_freeze_q <= 1'b0;
      perf_clear_q  <= 1'b0;
    end else begin
      perf_clear_q <= write_ok && word_addr == REG_PERF_CTRL && pwdata[PERF_CTRL_CLEAR_BIT];
      if (write_ok && word_addr == REG_PERF_CTRL) begin
        perf_freeze_q <= pwdata[PERF_CTRL_FREEZE_BIT];
      end
    end
  end

  assign reg_perf_freeze = perf_freeze_q;
  assign reg_perf_clear = perf_clear_q;
  assign reg_perf_read = setup && !pwrite && perf_hit && !refuse_setup;
  // the counter block starts on a 256-byte boundary
  assign reg_perf_index = paddr[PERF_INDEX_W+2:3];
  assign reg_perf_hi = paddr[2];

  assign reg_port_socket = port_socket_q;
  assign reg_amap_cfg = amap_cfg_q;
  assign reg_irq_en = irq_en_q;
  assign reg_sync_flood_en = sync_flood_en_q;
  assign reg_cmd_valid = cmd_valid_q;
  assign reg_cmd_op = cmd_op_q;
  assign reg_cmd_arg = cmd_arg_q;
  assign reg_err_clear = err_clear_q;
  assign reg_timeout = timeout_q;

endmodule
