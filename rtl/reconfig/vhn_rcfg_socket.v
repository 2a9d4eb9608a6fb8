module vhn_rcfg_socket (
    clk,
    rst_n,
    reg_port_socket,
    link_up,
    ing_rsp_valid,
    ing_rsp_hdr,
    ras_port_lost,
    ras_lost_valid,
    ras_lost_socket,
    rcfg_socket_en,
    rm_socket,
    rm_pick,
    flush_taken,
    flush_targets,
    socket_down,
    socket_fell,
    socket_flush_done,
    socket_gone,
    socket_lost,
    rm_ports,
    arg_ports,
    flush_outstanding,
    unexpected
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // ports, their sockets and their links
  input wire [NUM_PORTS*SOCKET_W-1:0] reg_port_socket;
  input wire [NUM_PORTS-1:0] link_up;
  input wire [NUM_PORTS-1:0] ing_rsp_valid;
  // only the opcodes of the response headers are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_PORTS*RSP_HDR_W-1:0] ing_rsp_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_PORTS-1:0] ras_port_lost;
  input wire ras_lost_valid;
  input wire [SOCKET_W-1:0] ras_lost_socket;
  input wire [NUM_SOCKETS-1:0] rcfg_socket_en;

  // the socket being removed, and flush probes taken
  input wire [SOCKET_W-1:0] rm_socket;
  input wire [SOCKET_W-1:0] rm_pick;
  input wire flush_taken;
  input wire [NUM_SOCKETS-1:0] flush_targets;

  output wire [NUM_SOCKETS-1:0] socket_down;
  output wire [NUM_SOCKETS-1:0] socket_fell;
  output wire [NUM_SOCKETS-1:0] socket_flush_done;
  output wire [NUM_SOCKETS-1:0] socket_gone;
  output wire [NUM_SOCKETS-1:0] socket_lost;
  output wire [NUM_PORTS-1:0] rm_ports;
  output wire [NUM_PORTS-1:0] arg_ports;
  output wire [NUM_SOCKETS-1:0] flush_outstanding;
  output wire [NUM_PORTS-1:0] unexpected;

  genvar p;
  genvar s;

  reg [NUM_PORTS-1:0] link_up_q;
  reg [NUM_SOCKETS-1:0] flush_outstanding_q;

  // per-socket view of the links and of flush-done answers
  wire [NUM_PORTS-1:0] link_fell = link_up_q & ~link_up;
  wire [NUM_SOCKETS*NUM_PORTS-1:0] socket_port_down;
  wire [NUM_SOCKETS*NUM_PORTS-1:0] socket_port_fell;
  wire [NUM_SOCKETS*NUM_PORTS-1:0] socket_port_done;
  wire [NUM_SOCKETS*NUM_PORTS-1:0] socket_port_lost;
  wire [NUM_PORTS-1:0] port_flush_done;
  wire [NUM_PORTS-1:0] port_flush_expected;

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      wire [ SOCKET_W-1:0] socket = reg_port_socket[p*SOCKET_W+:SOCKET_W];
      wire [RSP_OPC_W-1:0] opcode = ing_rsp_hdr[p*RSP_HDR_W+RSP_OPC_LSB+:RSP_OPC_W];

      assign port_flush_done[p] = ing_rsp_valid[p] && opcode == RSP_FLUSH_DONE;
      assign rm_ports[p] = socket == rm_socket;
      assign arg_ports[p] = socket == rm_pick;
      assign port_flush_expected[p] = flush_outstanding_q[socket];

      for (s = 0; s < NUM_SOCKETS; s = s + 1) begin : g_map
        wire mapped = socket == s;

        assign socket_port_down[s*NUM_PORTS+p] = mapped && !link_up[p];
        assign socket_port_fell[s*NUM_PORTS+p] = mapped && link_fell[p];
        assign socket_port_done[s*NUM_PORTS+p] = mapped && port_flush_done[p];
        assign socket_port_lost[s*NUM_PORTS+p] = mapped && ras_port_lost[p];
      end
    end

    for (s = 0; s < NUM_SOCKETS; s = s + 1) begin : g_socket
      assign socket_down[s] = |socket_port_down[s*NUM_PORTS+:NUM_PORTS];
      assign socket_fell[s] = |socket_port_fell[s*NUM_PORTS+:NUM_PORTS];
      assign socket_flush_done[s] = |socket_port_done[s*NUM_PORTS+:NUM_PORTS];
      assign socket_gone[s] = |socket_port_lost[s*NUM_PORTS+:NUM_PORTS];
    end
  endgenerate

  // sockets lost by a falling link or a report from the RAS unit
  wire [NUM_SOCKETS-1:0] ras_lost = ras_lost_valid ?
      ({{(NUM_SOCKETS - 1) {1'b0}}, 1'b1} << ras_lost_socket) : {NUM_SOCKETS{1'b0}};
  assign socket_lost = (socket_fell | ras_lost) & rcfg_socket_en;

  // flush answers still owed, across flows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_outstanding_q <= {NUM_SOCKETS{1'b0}};
      link_up_q <= {NUM_PORTS{1'b0}};
    end else begin
      link_up_q <= link_up;
      flush_outstanding_q <= (flush_outstanding_q | (flush_taken ? flush_targets :
          {NUM_SOCKETS{1'b0}})) & ~socket_flush_done & ~socket_down & ~socket_gone;
    end
  end

  assign flush_outstanding = flush_outstanding_q;
  assign unexpected = port_flush_done & ~port_flush_expected;

endmodule
