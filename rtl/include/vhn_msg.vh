// socket protocol: opcodes and flit fields, shared by every port and virtual channel

// sizes
localparam integer SYS_ADDR_W = 46;
localparam integer LINE_ADDR_W = 40;
localparam integer LOCAL_LINE_W = 30;
localparam integer LOCAL_ADDR_W = 36;
localparam integer LINE_OFF_W = 6;
localparam integer LINE_BITS = 512;
localparam integer LINE_BYTES = 64;
localparam integer NUM_PORTS = 8;
localparam integer PORT_W = 3;
localparam integer NUM_SOCKETS = 8;
localparam integer SOCKET_W = 3;
localparam integer HTAG_W = 7;
localparam integer RTAG_W = 8;
localparam integer STREAM_W = 4;

// request virtual channel, socket to home
localparam [3:0] REQ_RD_SHARED = 4'd0;
localparam [3:0] REQ_RD_EXCL = 4'd1;
localparam [3:0] REQ_UPGRADE = 4'd2;
localparam [3:0] REQ_WRITEBACK = 4'd3;
localparam [3:0] REQ_EVICT_CLEAN = 4'd4;
localparam [3:0] REQ_NC_READ = 4'd5;
localparam [3:0] REQ_NC_WRITE = 4'd6;
localparam [3:0] REQ_ATOMIC = 4'd7;
localparam [3:0] REQ_FLUSH = 4'd8;
localparam [3:0] REQ_FENCE = 4'd9;

// request flit fields
localparam integer REQ_OPC_LSB = 0;
localparam integer REQ_OPC_W = 4;
localparam integer REQ_RTAG_LSB = 4;
localparam integer REQ_ADDR_LSB = 12;
localparam integer REQ_STREAM_LSB = 58;
localparam integer REQ_RELAXED_BIT = 62;
localparam integer REQ_POSTED_BIT = 63;
localparam integer REQ_FULL_BIT = 64;
localparam integer REQ_AOP_LSB = 65;
localparam integer REQ_AOP_W = 3;
localparam integer REQ_ASIZE_BIT = 68;
localparam integer REQ_W = 69;

// atomic operations, on aligned 4 or 8 bytes (size bit 0 or 1)
localparam [2:0] AOP_ADD = 3'd0;
localparam [2:0] AOP_AND = 3'd1;
localparam [2:0] AOP_OR = 3'd2;
localparam [2:0] AOP_XOR = 3'd3;
localparam [2:0] AOP_SWAP = 3'd4;
localparam [2:0] AOP_CAS = 3'd5;

// probe virtual channel, home to socket
localparam [2:0] PRB_INV = 3'd0;
localparam [2:0] PRB_DOWNGRADE = 3'd1;
localparam [2:0] PRB_READ = 3'd2;
localparam [2:0] PRB_FLUSH_CACHE = 3'd3;

localparam integer PRB_OPC_LSB = 0;
localparam integer PRB_OPC_W = 3;
localparam integer PRB_HTAG_LSB = 3;
localparam integer PRB_ADDR_LSB = 10;
localparam integer PRB_W = 50;

// response virtual channel, socket to home
localparam [3:0] RSP_PRB_ACK = 4'd0;
localparam [3:0] RSP_PRB_ACK_DATA = 4'd1;
localparam [3:0] RSP_COMP_ACK = 4'd2;
localparam [3:0] RSP_WR_DATA = 4'd3;
localparam [3:0] RSP_FLUSH_DONE = 4'd4;

// response virtual channel, home to socket
localparam [3:0] RSP_DATA = 4'd8;
localparam [3:0] RSP_UPG_GRANT = 4'd9;
localparam [3:0] RSP_PULL = 4'd10;
localparam [3:0] RSP_DONE = 4'd11;

// response header fields; data and byte mask travel beside the header
localparam integer RSP_OPC_LSB = 0;
localparam integer RSP_OPC_W = 4;
localparam integer RSP_RTAG_LSB = 4;
localparam integer RSP_HTAG_LSB = 12;
localparam integer RSP_STATE_LSB = 19;
localparam integer RSP_STATE_W = 3;
localparam integer RSP_STATUS_LSB = 22;
localparam integer RSP_STATUS_W = 2;
localparam integer RSP_CANCEL_BIT = 24;
localparam integer RSP_DATA_BIT = 25;
localparam integer RSP_HDR_W = 26;

// cache line states, in probe acks (state held before the probe) and grants
localparam [2:0] CST_I = 3'd0;
localparam [2:0] CST_S = 3'd1;
localparam [2:0] CST_E = 3'd2;
localparam [2:0] CST_O = 3'd3;
localparam [2:0] CST_M = 3'd4;

// response status
localparam [1:0] STS_OK = 2'd0;
localparam [1:0] STS_POISON = 2'd1;
localparam [1:0] STS_ERROR = 2'd2;

// ingress buffer depths, which are also the initial credits the home grants; seven lines of data
// and mask keep a port's response line buffer in flops, under the 4,096-bit limit
localparam integer REQ_BUF_DEPTH = 8;
localparam integer RSP_BUF_DEPTH = 7;

// memory port
localparam integer AXI_ID_W = 8;
localparam [2:0] AXI_SIZE_LINE = 3'd6;
localparam [1:0] AXI_BURST_INCR = 2'd1;
localparam [1:0] AXI_RESP_OKAY = 2'd0;
localparam [1:0] AXI_RESP_SLVERR = 2'd2;
localparam [1:0] AXI_RESP_DECERR = 2'd3;

// data buffer read latency from an accepted read to its data
localparam integer DBUF_RD_LAT = 2;
