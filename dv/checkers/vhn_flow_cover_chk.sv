module vhn_flow_cover_chk (
    clk,
    rst_n,
    req_in_valid,
    req_in_flit,
    rsp_out_valid,
    rsp_out_hdr,
    link_up,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wuser,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pslverr,
    home_ready,
    reconfig_busy
);

  `include "vhn_msg.vh"
  `include "vhn_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_PORTS-1:0] req_in_valid;
  input logic [NUM_PORTS*REQ_W-1:0] req_in_flit;
  input logic [NUM_PORTS-1:0] rsp_out_valid;
  input logic [NUM_PORTS*RSP_HDR_W-1:0] rsp_out_hdr;
  input logic [NUM_PORTS-1:0] link_up;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic m_axi_wuser;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [31:0] pwdata;
  input logic pslverr;
  input logic home_ready;
  input logic reconfig_busy;

  localparam logic [31:0] PORT_SOCKET_RESET = 32'h00fa_c688;

  // flows seen at the ports; a busy period without a command just before it is the removal of a
  // lost socket
  typedef enum logic [2:0] {
    FLOW_NONE,
    FLOW_WARMUP,
    FLOW_SWEEP,
    FLOW_REMOVE,
    FLOW_LOSS,
    FLOW_EPOCH
  } flow_t;

  wire apb_write = psel && penable && pwrite && !pslverr;
  wire cmd_write = apb_write && paddr == REG_CMD && pwdata[3:0] != CMD_NOP;

  // requests and responses by port
  logic [NUM_PORTS-1:0] req_atomic;
  logic [NUM_PORTS-1:0] req_fence;
  logic [NUM_PORTS-1:0] req_posted;
  logic [NUM_PORTS-1:0] req_writeback;
  logic [RTAG_W-1:0] req_rtag[NUM_PORTS];
  logic [NUM_PORTS-1:0] rsp_data;
  logic [NUM_PORTS-1:0] rsp_done;
  logic [RTAG_W-1:0] rsp_rtag[NUM_PORTS];
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      automatic logic [REQ_W-1:0] flit = req_in_flit[p*REQ_W+:REQ_W];
      automatic logic [RSP_HDR_W-1:0] hdr = rsp_out_hdr[p*RSP_HDR_W+:RSP_HDR_W];
      req_atomic[p] = req_in_valid[p] && flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_ATOMIC;
      req_fence[p] = req_in_valid[p] && flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_FENCE;
      req_posted[p] = req_in_valid[p] && flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_NC_WRITE &&
          flit[REQ_POSTED_BIT] && !flit[REQ_RELAXED_BIT];
      req_writeback[p] = req_in_valid[p] && flit[REQ_OPC_LSB+:REQ_OPC_W] == REQ_WRITEBACK;
      req_rtag[p] = flit[REQ_RTAG_LSB+:RTAG_W];
      rsp_data[p] = rsp_out_valid[p] && hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_DATA;
      rsp_done[p] = rsp_out_valid[p] && hdr[RSP_OPC_LSB+:RSP_OPC_W] == RSP_DONE;
      rsp_rtag[p] = hdr[RSP_RTAG_LSB+:RTAG_W];
    end
  end

  // open atomics and fences by rtag, and posted writes held behind an open fence; the sockets
  // forget their transactions when home_ready falls
  logic [(1<<RTAG_W)-1:0] atomic_open[NUM_PORTS];
  logic [(1<<RTAG_W)-1:0] fence_open[NUM_PORTS];
  logic [NUM_PORTS-1:0] held_by_fence;
  logic [31:0] port_socket;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        atomic_open[p] <= '0;
        fence_open[p] <= '0;
      end
      held_by_fence <= '0;
      port_socket <= PORT_SOCKET_RESET;
    end else begin
      if (apb_write && paddr == REG_PORT_SOCKET) port_socket <= pwdata;
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic logic [(1<<RTAG_W)-1:0] atomics = atomic_open[p];
        automatic logic [(1<<RTAG_W)-1:0] fences = fence_open[p];
        if (rsp_data[p]) atomics[rsp_rtag[p]] = 1'b0;
        if (rsp_done[p]) fences[rsp_rtag[p]] = 1'b0;
        if (req_atomic[p]) atomics[req_rtag[p]] = 1'b1;
        if (req_fence[p]) fences[req_rtag[p]] = 1'b1;
        if (!home_ready) begin
          atomics = '0;
          fences = '0;
        end
        atomic_open[p] <= atomics;
        fence_open[p] <= fences;
        held_by_fence[p] <= fences != '0 && (held_by_fence[p] || (req_posted[p] && fence_open[p] != '0));
      end
    end
  end

  // traffic: a request flit on any port within the last 16 cycles
  logic [4:0] quiet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiet <= 5'd31;
    else if (|req_in_valid) quiet <= '0;
    else if (quiet != 5'd31) quiet <= quiet + 5'd1;
  end
  wire traffic = quiet < 5'd16 || |req_in_valid;

  // the last command, and the ports of the socket it names
  logic [3:0] cmd_op;
  logic [2:0] cmd_age;
  logic [NUM_PORTS-1:0] cmd_ports;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_op <= CMD_NOP;
      cmd_age <= 3'd7;
      cmd_ports <= '0;
    end else if (cmd_write) begin
      cmd_op <= pwdata[3:0];
      cmd_age <= '0;
      for (int p = 0; p < NUM_PORTS; p++)
        cmd_ports[p] <= port_socket[3*p+:3] == pwdata[16+:SOCKET_W];
    end else if (cmd_age != 3'd7) begin
      cmd_age <= cmd_age + 3'd1;
    end
  end

  flow_t start_kind;
  always_comb begin
    start_kind = FLOW_LOSS;
    if (cmd_age <= 3'd3) begin
      case (cmd_op)
        CMD_DIRECTED: start_kind = FLOW_WARMUP;
        CMD_SET_WAYS: start_kind = FLOW_SWEEP;
        CMD_REMOVE_SOCKET: start_kind = FLOW_REMOVE;
        CMD_EPOCH_SWITCH: start_kind = FLOW_EPOCH;
        default: start_kind = FLOW_LOSS;
      endcase
    end
  end

  // the running flow; a removal records whether its socket had atomics open at the start and
  // whether dirty lines left it during the flow (write-backs of its flush, or poisoned writes of
  // lines owned by a lost socket)
  logic busy_d;
  flow_t kind;
  logic [NUM_PORTS-1:0] leaving;
  logic atomics_at_start;
  logic dirty_left;
  wire start = reconfig_busy && !busy_d;
  wire finish = !reconfig_busy && busy_d;

  logic [NUM_PORTS-1:0] atomics_pending;
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) atomics_pending[p] = atomic_open[p] != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_d <= 1'b0;
      kind <= FLOW_NONE;
      leaving <= '0;
      atomics_at_start <= 1'b0;
      dirty_left <= 1'b0;
    end else begin
      busy_d <= reconfig_busy;
      if (start) begin
        automatic logic [NUM_PORTS-1:0] ports = start_kind == FLOW_REMOVE ? cmd_ports : ~link_up;
        kind <= start_kind;
        leaving <= ports;
        atomics_at_start <= (atomics_pending & ports) != '0;
        dirty_left <= 1'b0;
      end else if (reconfig_busy) begin
        if ((req_writeback & leaving) != '0 || (m_axi_wvalid && m_axi_wready && m_axi_wuser))
          dirty_left <= 1'b1;
        if (kind == FLOW_LOSS) leaving <= leaving | ~link_up;
      end else if (finish) begin
        kind <= FLOW_NONE;
      end
    end
  end

  // disable iff samples the asynchronous reset, which lint reads as a synchronous use
  // verilator lint_off SYNCASYNCNET

  // every reconfiguration flow started and finished under traffic
  c_warmup_start_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == FLOW_WARMUP && traffic);
  c_warmup_finish_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) finish && kind == FLOW_WARMUP && traffic);
  c_sweep_start_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == FLOW_SWEEP && traffic);
  c_sweep_finish_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) finish && kind == FLOW_SWEEP && traffic);
  c_remove_start_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == FLOW_REMOVE && traffic);
  c_remove_finish_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) finish && kind == FLOW_REMOVE && traffic);
  c_loss_start_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == FLOW_LOSS && traffic);
  c_loss_finish_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) finish && kind == FLOW_LOSS && traffic);
  c_epoch_start_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_kind == FLOW_EPOCH && traffic);
  c_epoch_finish_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) finish && kind == FLOW_EPOCH && traffic);

  // a socket is removed while it owns dirty lines and has atomics pending
  c_remove_dirty_atomics :
  cover property (@(posedge clk) disable iff (!rst_n)
    finish && (kind == FLOW_REMOVE || kind == FLOW_LOSS) && atomics_at_start && dirty_left);

  // an address-map epoch switch happens with posted writes waiting on a fence
  c_epoch_fence_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    start && start_kind == FLOW_EPOCH && held_by_fence != '0);

  // verilator lint_on SYNCASYNCNET

endmodule

bind vhn_top vhn_flow_cover_chk u_flow_cover_chk (.*);
