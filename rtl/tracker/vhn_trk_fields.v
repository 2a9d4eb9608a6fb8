module vhn_trk_fields (
    clk,
    alloc_take,
    alloc_as_ev,
    alloc_flit,
    alloc_lline,
    alloc_port,
    alloc_socket,
    alloc_epoch,
    ev_lline,
    ev_sline,
    ev_way,
    ev,
    issue_take,
    bcast_targets,
    look_take,
    r_way,
    r_listed,
    r_lst_state,
    r_lst_owner,
    look_targets,
    r_upd_state,
    r_upd_owner,
    r_upd_sharers,
    probe_take,
    q_upd_state,
    q_upd_owner,
    q_upd_sharers,
    lline,
    addr,
    opc,
    port,
    socket,
    rtag,
    aop,
    asize,
    posted,
    relaxed,
    stream,
    epoch,
    full,
    op_rd_shared,
    op_rd_excl,
    op_upgrade,
    op_writeback,
    op_evict_clean,
    op_nc_read,
    op_full_write,
    op_merge,
    op_atomic,
    op_coherent,
    op_posted,
    listed,
    lst_state,
    lst_owner,
    targets,
    way,
    upd_state,
    upd_owner,
    upd_sharers
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  `include "vhn_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;

  // allocation of a request or of an eviction
  input wire alloc_take;
  input wire alloc_as_ev;
  input wire [REQ_W-1:0] alloc_flit;
  input wire [LOCAL_LINE_W-1:0] alloc_lline;
  input wire [PORT_W-1:0] alloc_port;
  input wire [SOCKET_W-1:0] alloc_socket;
  input wire alloc_epoch;
  input wire [LOCAL_LINE_W-1:0] ev_lline;
  input wire [LINE_ADDR_W-1:0] ev_sline;
  input wire [PF_WAY_W-1:0] ev_way;
  input wire ev;

  // broadcast decision, lookup result and probe result
  input wire issue_take;
  input wire [NUM_SOCKETS-1:0] bcast_targets;
  input wire look_take;
  input wire [PF_WAY_W-1:0] r_way;
  input wire [NUM_SOCKETS-1:0] r_listed;
  input wire [1:0] r_lst_state;
  input wire [PFE_OWNER_W-1:0] r_lst_owner;
  input wire [NUM_SOCKETS-1:0] look_targets;
  input wire [1:0] r_upd_state;
  input wire [PFE_OWNER_W-1:0] r_upd_owner;
  input wire [PFE_SHARERS_W-1:0] r_upd_sharers;
  input wire probe_take;
  input wire [1:0] q_upd_state;
  input wire [PFE_OWNER_W-1:0] q_upd_owner;
  input wire [PFE_SHARERS_W-1:0] q_upd_sharers;

  output reg [LOCAL_LINE_W-1:0] lline;
  output reg [SYS_ADDR_W-1:0] addr;
  output reg [3:0] opc;
  output reg [PORT_W-1:0] port;
  output reg [SOCKET_W-1:0] socket;
  output reg [RTAG_W-1:0] rtag;
  output reg [REQ_AOP_W-1:0] aop;
  output reg asize;
  output reg posted;
  output reg relaxed;
  output reg [STREAM_W-1:0] stream;
  output reg epoch;
  output wire full;

  // request classes; an eviction has none
  output wire op_rd_shared;
  output wire op_rd_excl;
  output wire op_upgrade;
  output wire op_writeback;
  output wire op_evict_clean;
  output wire op_nc_read;
  output wire op_full_write;
  output wire op_merge;
  output wire op_atomic;
  output wire op_coherent;
  output wire op_posted;
  output reg [NUM_SOCKETS-1:0] listed;
  output reg [1:0] lst_state;
  output reg [PFE_OWNER_W-1:0] lst_owner;
  output reg [NUM_SOCKETS-1:0] targets;
  output reg [PF_WAY_W-1:0] way;
  output reg [1:0] upd_state;
  output reg [PFE_OWNER_W-1:0] upd_owner;
  output reg [PFE_SHARERS_W-1:0] upd_sharers;

  reg full_q;

  // request fields
  always @(posedge clk) begin
    if (alloc_take) begin
      if (alloc_as_ev) begin
        way <= ev_way;
        lline <= ev_lline;
        addr <= {ev_sline, {LINE_OFF_W{1'b0}}};
        opc <= 4'd0;
        port <= {PORT_W{1'b0}};
        socket <= {SOCKET_W{1'b0}};
        rtag <= {RTAG_W{1'b0}};
        aop <= {REQ_AOP_W{1'b0}};
        asize <= 1'b0;
        posted <= 1'b0;
        relaxed <= 1'b0;
        stream <= {STREAM_W{1'b0}};
        epoch <= 1'b0;
        full_q <= 1'b0;
      end else begin
        lline <= alloc_lline;
        addr <= alloc_flit[REQ_ADDR_LSB+:SYS_ADDR_W];
        opc <= alloc_flit[REQ_OPC_LSB+:REQ_OPC_W];
        port <= alloc_port;
        socket <= alloc_socket;
        rtag <= alloc_flit[REQ_RTAG_LSB+:RTAG_W];
        aop <= alloc_flit[REQ_AOP_LSB+:REQ_AOP_W];
        asize <= alloc_flit[REQ_ASIZE_BIT];
        posted <= alloc_flit[REQ_POSTED_BIT];
        relaxed <= alloc_flit[REQ_RELAXED_BIT];
        stream <= alloc_flit[REQ_STREAM_LSB+:STREAM_W];
        epoch <= alloc_epoch;
        full_q <= alloc_flit[REQ_FULL_BIT];
      end
    end

    // probe targets and the filter entry to write back
    if (issue_take) begin
      listed <= {NUM_SOCKETS{1'b0}};
      lst_state <= PFS_I;
      lst_owner <= {PFE_OWNER_W{1'b0}};
      targets <= bcast_targets;
    end else if (look_take) begin
      way <= r_way;
      listed <= r_listed;
      lst_state <= r_lst_state;
      lst_owner <= r_lst_owner;
      targets <= look_targets;
      upd_state <= ev ? PFS_I : r_upd_state;
      upd_owner <= r_upd_owner;
      upd_sharers <= r_upd_sharers;
    end

    if (probe_take) begin
      upd_state   <= q_upd_state;
      upd_owner   <= q_upd_owner;
      upd_sharers <= q_upd_sharers;
    end
  end

  function automatic [8:0] classes;
    input [3:0] code;
    input full_line;
    input is_ev;
    begin
      classes = 9'd0;
      if (!is_ev) begin
        classes[0] = (code == REQ_RD_SHARED);
        classes[1] = (code == REQ_RD_EXCL);
        classes[2] = (code == REQ_UPGRADE);
        classes[3] = (code == REQ_WRITEBACK);
        classes[4] = (code == REQ_EVICT_CLEAN);
        classes[5] = (code == REQ_NC_READ);
        classes[6] = (code == REQ_NC_WRITE) && full_line;
        classes[7] = ((code == REQ_NC_WRITE) && !full_line) || (code == REQ_ATOMIC);
        classes[8] = (code == REQ_ATOMIC);
      end
    end
  endfunction

  assign full = full_q;

  wire [8:0] op_class = classes(opc, full_q, ev);

  assign op_rd_shared = op_class[0];
  assign op_rd_excl = op_class[1];
  assign op_upgrade = op_class[2];
  assign op_writeback = op_class[3];
  assign op_evict_clean = op_class[4];
  assign op_nc_read = op_class[5];
  assign op_full_write = op_class[6];
  assign op_merge = op_class[7];
  assign op_atomic = op_class[8];
  assign op_coherent = op_rd_shared || op_rd_excl || op_upgrade;
  assign op_posted = (opc == REQ_NC_WRITE) && posted && !ev;

endmodule
