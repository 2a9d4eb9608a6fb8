module vhn_rcfg_cmd (
    clk,
    rst_n,
    reg_cmd_valid,
    reg_cmd_op,
    reg_cmd_arg,
    sync_flood_req,
    idle,
    rcfg_mode,
    rcfg_way_en,
    rcfg_socket_en,
    lost_pending,
    cmd_accept,
    cmd_refuse,
    lost_start,
    lost_live,
    rm_pick,
    arg_ways,
    arg_socket,
    ways_sweep,
    rcfg_refused,
    rcfg_last_op
);

  // the shared include files define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  input wire reg_cmd_valid;
  input wire [CMD_OP_W-1:0] reg_cmd_op;
  input wire [CMD_ARG_W-1:0] reg_cmd_arg;
  input wire sync_flood_req;

  // sequencer state
  input wire idle;
  input wire [1:0] rcfg_mode;
  input wire [PF_WAYS-1:0] rcfg_way_en;
  input wire [NUM_SOCKETS-1:0] rcfg_socket_en;
  input wire [NUM_SOCKETS-1:0] lost_pending;

  output reg cmd_accept;
  output wire cmd_refuse;
  output wire lost_start;
  output wire [NUM_SOCKETS-1:0] lost_live;
  output wire [SOCKET_W-1:0] rm_pick;
  output wire [PF_WAYS-1:0] arg_ways;
  output wire [SOCKET_W-1:0] arg_socket;
  output wire ways_sweep;
  output wire rcfg_refused;
  output wire [CMD_OP_W-1:0] rcfg_last_op;

  reg refused_q;
  reg [CMD_OP_W-1:0] last_op_q;

  // a lost socket's removal goes ahead of any command
  wire cmd = reg_cmd_valid && reg_cmd_op != CMD_NOP;
  assign lost_live  = lost_pending & rcfg_socket_en;
  assign lost_start = idle && |lost_live;
  wire [NUM_SOCKETS-1:0] lost_first = lost_live & (~lost_live + 1'b1);
  reg [SOCKET_W-1:0] lost_id;
  integer f;

  always @(*) begin
    lost_id = {SOCKET_W{1'b0}};
    for (f = 0; f < NUM_SOCKETS; f = f + 1) begin
      if (lost_first[f]) begin
        lost_id = lost_id | f[SOCKET_W-1:0];
      end
    end
  end

  assign arg_ways = reg_cmd_arg[PF_WAYS-1:0];
  assign arg_socket = reg_cmd_arg[SOCKET_W-1:0];
  assign rm_pick = lost_start ? lost_id : arg_socket;

  // refusal rules
  wire ways_refused = rcfg_mode != MODE_BROADCAST && arg_ways == {PF_WAYS{1'b0}};
  assign ways_sweep = rcfg_mode == MODE_DIRECTED && |(rcfg_way_en & ~arg_ways);

  always @(*) begin
    cmd_accept = 1'b0;
    if (cmd && idle && !lost_start && !sync_flood_req) begin
      case (reg_cmd_op)
        CMD_BROADCAST: cmd_accept = 1'b1;
        CMD_DIRECTED: cmd_accept = rcfg_mode == MODE_BROADCAST && |rcfg_way_en;
        CMD_SET_WAYS: cmd_accept = !ways_refused;
        CMD_ADD_SOCKET: cmd_accept = 1'b1;
        CMD_REMOVE_SOCKET: cmd_accept = rcfg_socket_en[arg_socket];
        CMD_EPOCH_SWITCH: cmd_accept = 1'b1;
        default: cmd_accept = 1'b0;
      endcase
    end
  end

  assign cmd_refuse = cmd && !cmd_accept;

  // outcome of the last command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
      last_op_q <= CMD_NOP;
    end else if (cmd_accept) begin
      refused_q <= 1'b0;
      last_op_q <= reg_cmd_op;
    end else if (cmd_refuse) begin
      refused_q <= 1'b1;
    end
  end

  assign rcfg_refused = refused_q;
  assign rcfg_last_op = last_op_q;

endmodule
