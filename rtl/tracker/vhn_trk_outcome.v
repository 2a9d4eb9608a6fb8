module vhn_trk_outcome (
    opc,
    is_ev,
    socket,
    listed,
    lst_state,
    lst_owner,
    targets,
    probed,
    holders,
    owner_valid,
    owner,
    dirty,
    grant,
    upd_state,
    upd_owner,
    upd_sharers,
    mwr_due
);

  // each module uses only part of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "vhn_msg.vh"
  `include "vhn_pf.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [3:0] opc;
  input wire is_ev;
  input wire [SOCKET_W-1:0] socket;
  input wire [NUM_SOCKETS-1:0] listed;
  input wire [1:0] lst_state;
  input wire [PFE_OWNER_W-1:0] lst_owner;
  input wire [NUM_SOCKETS-1:0] targets;
  input wire probed;
  input wire [NUM_SOCKETS-1:0] holders;
  input wire owner_valid;
  input wire [SOCKET_W-1:0] owner;
  input wire dirty;
  output reg [2:0] grant;
  output reg [1:0] upd_state;
  output reg [PFE_OWNER_W-1:0] upd_owner;
  output reg [PFE_SHARERS_W-1:0] upd_sharers;
  output wire mwr_due;

  function automatic [SOCKET_W-1:0] encode;
    input [NUM_SOCKETS-1:0] vec;
    integer k;
    begin
      encode = {SOCKET_W{1'b0}};
      for (k = 0; k < NUM_SOCKETS; k = k + 1) begin
        if (vec[k]) begin
          encode = encode | k[SOCKET_W-1:0];
        end
      end
    end
  endfunction

  // request classes
  wire op_read_shared = !is_ev && (opc == REQ_RD_SHARED);
  wire op_read_excl = !is_ev && ((opc == REQ_RD_EXCL) || (opc == REQ_UPGRADE));
  wire op_release = !is_ev && ((opc == REQ_WRITEBACK) || (opc == REQ_EVICT_CLEAN));
  wire op_nc_read = !is_ev && (opc == REQ_NC_READ);

  // the requester of a cache request takes its grant, the rest keep or lose roles
  wire [NUM_SOCKETS-1:0] req_oh = is_ev ? {NUM_SOCKETS{1'b0}} : ({{(NUM_SOCKETS-1){1'b0}}, 1'b1} << socket);
  wire [NUM_SOCKETS-1:0] req_mask = (op_read_shared || op_read_excl || op_release) ? req_oh : {NUM_SOCKETS{1'b0}};
  wire [NUM_SOCKETS-1:0] probed_vec = probed ? targets : {NUM_SOCKETS{1'b0}};
  wire lst_has_owner = (lst_state == PFS_EM) || (lst_state == PFS_O);
  wire [NUM_SOCKETS-1:0] lst_own_oh = lst_has_owner ? ({{(NUM_SOCKETS-1){1'b0}}, 1'b1} << lst_owner) : {NUM_SOCKETS{1'b0}};
  wire [NUM_SOCKETS-1:0] lst_sharers = listed & ~lst_own_oh;

  // listed sockets that were not probed
  wire [NUM_SOCKETS-1:0] keep_owner = lst_own_oh & ~probed_vec & ~req_mask;
  wire [NUM_SOCKETS-1:0] keep_sharers = lst_sharers & ~probed_vec & ~req_mask;

  // probed sockets, from the collected answers
  wire [NUM_SOCKETS-1:0] own_oh = owner_valid ? ({{(NUM_SOCKETS-1){1'b0}}, 1'b1} << owner) : {NUM_SOCKETS{1'b0}};
  wire [NUM_SOCKETS-1:0] probe_owner = own_oh & probed_vec & ~req_mask;
  wire [NUM_SOCKETS-1:0] probe_sharers = holders & probed_vec & ~req_mask & ~probe_owner;

  // a read probe leaves the owner in its listed role, a downgrade leaves it in O
  wire owner_was_listed = |(lst_own_oh & probe_owner);
  wire probe_owner_em = op_nc_read && (owner_was_listed ? (lst_state == PFS_EM) :
      ((probe_sharers | keep_sharers | keep_owner) == {NUM_SOCKETS{1'b0}}));

  wire [NUM_SOCKETS-1:0] em_vec = ((lst_state == PFS_EM) ? keep_owner : {NUM_SOCKETS{1'b0}}) |
      (probe_owner_em ? probe_owner : {NUM_SOCKETS{1'b0}});
  wire [NUM_SOCKETS-1:0] o_vec = ((lst_state == PFS_O) ? keep_owner : {NUM_SOCKETS{1'b0}}) |
      (probe_owner_em ? {NUM_SOCKETS{1'b0}} : probe_owner);
  wire [NUM_SOCKETS-1:0] s_vec = keep_sharers | probe_sharers;
  wire grant_e = op_read_shared && ((em_vec | o_vec | s_vec) == {NUM_SOCKETS{1'b0}});
  wire [NUM_SOCKETS-1:0] s_final = s_vec | (op_read_shared ? req_oh : {NUM_SOCKETS{1'b0}});

  always @(*) begin
    upd_owner   = {PFE_OWNER_W{1'b0}};
    upd_sharers = {PFE_SHARERS_W{1'b0}};
    if (op_read_excl || grant_e) begin
      upd_state = PFS_EM;
      upd_owner = socket;
    end else if (em_vec != {NUM_SOCKETS{1'b0}}) begin
      upd_state = PFS_EM;
      upd_owner = encode(em_vec);
    end else if (o_vec != {NUM_SOCKETS{1'b0}}) begin
      upd_state   = PFS_O;
      upd_owner   = encode(o_vec);
      upd_sharers = s_final & ~o_vec;
    end else if (s_final != {NUM_SOCKETS{1'b0}}) begin
      upd_state   = PFS_S;
      upd_sharers = s_final;
    end else begin
      upd_state = PFS_I;
    end
  end

  always @(*) begin
    if (op_read_excl) begin
      grant = CST_M;
    end else if (op_read_shared) begin
      grant = grant_e ? CST_E : CST_S;
    end else begin
      grant = CST_I;
    end
  end

  // dirty data that no probed socket kept goes to memory unless the requester takes M
  assign mwr_due = dirty && (is_ev || ((op_read_shared || op_nc_read) && (probe_owner == {NUM_SOCKETS{1'b0}})));

endmodule
