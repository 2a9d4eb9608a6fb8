// APB register map, byte addresses of 32-bit registers

localparam integer APB_ADDR_W = 12;

localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_STATUS = 12'h004;
localparam [11:0] REG_CTRL = 12'h008;
localparam [11:0] REG_PORT_SOCKET = 12'h010;
localparam [11:0] REG_SOCKET_EN = 12'h014;
localparam [11:0] REG_WAY_EN = 12'h018;
localparam [11:0] REG_CMD = 12'h01c;
localparam [11:0] REG_CMD_STATUS = 12'h020;
localparam [11:0] REG_PERF_CTRL = 12'h024;
localparam [11:0] REG_ERR_STATUS = 12'h028;
localparam [11:0] REG_ERR_INFO = 12'h02c;
localparam [11:0] REG_ERR_ADDR_LO = 12'h030;
localparam [11:0] REG_ERR_ADDR_HI = 12'h034;
localparam [11:0] REG_ERR_CLEAR = 12'h038;
localparam [11:0] REG_ERR_COUNT = 12'h03c;
localparam [11:0] REG_AMAP0_BASE = 12'h100;
localparam [11:0] REG_AMAP1_BASE = 12'h200;
localparam [11:0] REG_PERF_BASE = 12'h300;

localparam [31:0] VHN_ID_VALUE = 32'h56484e01;

// status register bits
localparam integer STATUS_INIT_DONE_BIT = 0;
localparam integer STATUS_MODE_LSB = 1;
localparam integer STATUS_EPOCH_BIT = 3;
localparam integer STATUS_BUSY_BIT = 4;
localparam integer STATUS_SYNC_FLOOD_BIT = 5;

// control register bits
localparam integer CTRL_IRQ_EN_BIT = 0;
localparam integer CTRL_SYNC_FLOOD_EN_BIT = 1;

// performance counter control bits
localparam integer PERF_CTRL_FREEZE_BIT = 0;
localparam integer PERF_CTRL_CLEAR_BIT = 1;

// performance counters: counter n reads at REG_PERF_BASE + 8n (bits 31:0) and 8n + 4 (bits 47:32)
localparam integer PERF_W = 48;
localparam integer PERF_NUM = 21;
localparam integer PERF_INDEX_W = 5;
localparam integer PERF_RD_SHARED = 0;
localparam integer PERF_RD_EXCL = 1;
localparam integer PERF_UPGRADE = 2;
localparam integer PERF_WRITEBACK = 3;
localparam integer PERF_EVICT_CLEAN = 4;
localparam integer PERF_NC_READ = 5;
localparam integer PERF_NC_WRITE = 6;
localparam integer PERF_ATOMIC = 7;
localparam integer PERF_FLUSH_FENCE = 8;
localparam integer PERF_PRB_DIRECTED = 9;
localparam integer PERF_PRB_BCAST = 10;
localparam integer PERF_PF_HIT = 11;
localparam integer PERF_PF_MISS = 12;
localparam integer PERF_PF_EVICT = 13;
localparam integer PERF_SPEC_DROP = 14;
localparam integer PERF_AXI_READ = 15;
localparam integer PERF_AXI_WRITE = 16;
localparam integer PERF_WB_MERGE = 17;
localparam integer PERF_WB_FWD = 18;
localparam integer PERF_TRK_FULL = 19;
localparam integer PERF_REQ_STALL = 20;

// memory-path events for the counters
localparam integer MEM_EVENT_W = 2;
localparam integer MEM_EVENT_FWD = 0;
localparam integer MEM_EVENT_MERGE = 1;

// probe modes
localparam [1:0] MODE_BROADCAST = 2'd0;
localparam [1:0] MODE_WARMUP = 2'd1;
localparam [1:0] MODE_DIRECTED = 2'd2;

// reconfiguration commands: opcode in bits 3:0, argument in bits 31:16
localparam [3:0] CMD_NOP = 4'd0;
localparam [3:0] CMD_BROADCAST = 4'd1;
localparam [3:0] CMD_DIRECTED = 4'd2;
localparam [3:0] CMD_SET_WAYS = 4'd3;
localparam [3:0] CMD_ADD_SOCKET = 4'd4;
localparam [3:0] CMD_REMOVE_SOCKET = 4'd5;
localparam [3:0] CMD_EPOCH_SWITCH = 4'd6;
localparam integer CMD_OP_W = 4;
localparam integer CMD_ARG_W = 16;

// command status bits
localparam integer CMDST_BUSY_BIT = 0;
localparam integer CMDST_REFUSED_BIT = 1;
localparam integer CMDST_OP_LSB = 4;

// address map copy: four DRAM ranges of four registers, then two MMIO ranges of two
localparam integer AMAP_RANGES = 4;
localparam integer AMAP_MMIO = 2;
localparam [11:0] AMAP_RANGE_STRIDE = 12'h010;
localparam [11:0] AMAP_RANGE_BASE_OFS = 12'h000;
localparam [11:0] AMAP_RANGE_LIMIT_OFS = 12'h004;
localparam [11:0] AMAP_RANGE_CTRL_OFS = 12'h008;
localparam [11:0] AMAP_RANGE_LOCAL_OFS = 12'h00c;
localparam [11:0] AMAP_MMIO_OFS = 12'h040;
localparam [11:0] AMAP_MMIO_STRIDE = 12'h008;

// range granule: bases and limits count 64 MiB blocks of the system address
localparam integer AMAP_BLOCK_LSB = 26;
localparam integer AMAP_BLOCK_W = 20;
localparam integer AMAP_LOCAL_BLOCK_W = 10;

// one copy of the map as a flat bus from the register file
localparam integer RCFG_EN_BIT = 0;
localparam integer RCFG_WAYS_LSB = 1;
localparam integer RCFG_WAYS_W = 2;
localparam integer RCFG_GRAN_LSB = 3;
localparam integer RCFG_GRAN_W = 3;
localparam integer RCFG_INDEX_LSB = 6;
localparam integer RCFG_INDEX_W = 3;
localparam integer RCFG_BASE_LSB = 9;
localparam integer RCFG_LIMIT_LSB = 29;
localparam integer RCFG_LOCAL_LSB = 49;
localparam integer RANGE_CFG_W = 59;
localparam integer MCFG_EN_BIT = 0;
localparam integer MCFG_BASE_LSB = 1;
localparam integer MCFG_LIMIT_LSB = 21;
localparam integer MMIO_CFG_W = 41;
localparam integer AMAP_CFG_W = 318;

// address decode result
localparam [1:0] DEC_OK = 2'd0;
localparam [1:0] DEC_MMIO = 2'd1;
localparam [1:0] DEC_NO_RANGE = 2'd2;
localparam [1:0] DEC_OTHER_HOME = 2'd3;

// error log codes
localparam [3:0] ERR_NONE = 4'd0;
localparam [3:0] ERR_DECODE = 4'd1;
localparam [3:0] ERR_PF_CORRECTED = 4'd2;
localparam [3:0] ERR_PF_UNCORRECTED = 4'd3;
localparam [3:0] ERR_AXI = 4'd4;
localparam [3:0] ERR_POISON = 4'd5;
localparam [3:0] ERR_UNEXPECTED = 4'd6;
localparam [3:0] ERR_PROBE_TIMEOUT = 4'd7;
localparam [3:0] ERR_LINK_DOWN = 4'd8;
localparam [3:0] ERR_REFUSED = 4'd9;

// timeouts and error-log extensions
localparam [11:0] REG_TIMEOUT = 12'h044;
localparam [11:0] REG_ERR_CLASS_BASE = 12'h050;
localparam integer ERR_CLASSES = 9;
localparam integer ERR_CLASS_W = 16;
localparam integer ERR_CLASS_REGS = 5;
localparam integer TIMEOUT_PRESCALE_LSB = 0;
localparam integer TIMEOUT_PRESCALE_W = 4;
localparam integer TIMEOUT_PROBE_LSB = 8;
localparam integer TIMEOUT_PULL_LSB = 12;
localparam integer TIMEOUT_CREDIT_LSB = 16;
localparam integer TIMEOUT_LIMIT_W = 4;
localparam integer TIMEOUT_W = 20;
localparam [TIMEOUT_W-1:0] TIMEOUT_RESET = 20'hfff04;
localparam [TIMEOUT_W-1:0] TIMEOUT_FIELDS = 20'hfff0f;
localparam integer TICK_BASE_LOG2 = 4;
localparam integer FLUSH_TICK_LOG2 = 8;
localparam integer ERR_STATUS_OVERFLOW_BIT = 2;
localparam integer ERR_INFO_PORT_LSB = 8;
localparam integer ERR_INFO_TID_LSB = 16;
