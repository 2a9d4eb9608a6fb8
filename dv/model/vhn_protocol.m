const
  SOCKET_COUNT: 3;
  LINE_COUNT: 2;
  VALUE_COUNT: 2;

  -- scope of a run, set per run by make model, because the whole protocol at
  -- this size does not finish in five minutes
  START_DIRECTED: true;
  -- 0 none, 1 warm-up into directed mode, 2 one return to broadcast mode and
  -- a warm-up from there
  MODE_CHANGES: 0;
  HOST_BRIDGE: false;
  REQUEST_LIMIT: 2;
  -- a second request outstanding must be a write-back or cross one
  CROSS_WRITEBACK: false;
  -- 0 never, 1 at any time, 2 only for a socket that a transaction looked up
  -- before directed mode began still waits on or was requested by
  LINK_DOWN: 0;

type
  Socket: scalarset(SOCKET_COUNT);
  Line: scalarset(LINE_COUNT);
  Value: scalarset(VALUE_COUNT);

  CacheState: enum { CST_I, CST_S, CST_E, CST_O, CST_M };
  Mode: enum { BROADCAST, WARMUP, DIRECTED };
  Flow: enum { FLOW_IDLE, FLOW_DRAIN, FLOW_FLUSH };
  Op: enum { REQ_RD_SHARED, REQ_RD_EXCL, REQ_UPGRADE, REQ_WRITEBACK, REQ_EVICT_CLEAN,
             REQ_NC_READ, REQ_NC_WRITE, EVICTION };
  ProbeOp: enum { PRB_INV, PRB_DOWNGRADE, PRB_READ };
  HomeOp: enum { RSP_DATA, RSP_UPG_GRANT, RSP_PULL, RSP_DONE };
  SocketOp: enum { RSP_PRB_ACK, RSP_PRB_ACK_DATA, RSP_COMP_ACK, RSP_WR_DATA };
  WritebackState: enum { WB_NONE, WB_HELD, WB_GIVEN };
  PfState: enum { PFS_EM, PFS_O, PFS_S };
  Hold: enum { HOLD_NONE, HOLD_S, HOLD_O, HOLD_EM };
  Phase: enum { PH_LOOKUP, PH_PROBE, PH_PULL, PH_COMP, PH_RELEASE };
  AckState: enum { ACK_NONE, ACK_WAIT, ACK_I, ACK_S, ACK_E, ACK_O, ACK_M };

  -- value is undefined while poisoned
  Data: record
    poison: boolean;
    value: Value;
  end;

  RequestMsg: record
    valid: boolean;
    op: Op;
  end;

  BridgeRequestMsg: record
    valid: boolean;
    op: Op;
    line: Line;
  end;

  SocketMsg: record
    valid: boolean;
    op: SocketOp;
    held: CacheState;
    cancel: boolean;
    data: Data;
  end;

  LineCopy: record
    state: CacheState;
    data: Data;
    writeback: WritebackState;
    wb_data: Data;
    pending: boolean;
    op: Op;
    flush: boolean;
  end;

  Bridge: record
    busy: boolean;
    op: Op;
    line: Line;
  end;

  SocketState: record
    up: boolean;
    line: array [Line] of LineCopy;
    flushing: boolean;
    bridge: Bridge;
  end;

  Transaction: record
    active: boolean;
    op: Op;
    requester: Socket;
    bridge: boolean;
    mode: Mode;
    old: boolean;
    phase: Phase;
    probe: ProbeOp;
    ack: array [Socket] of AckState;
    hit: boolean;
    allocated: boolean;
    listed: boolean;
    dirty: boolean;
    data: Data;
    grant: CacheState;
    read_fixed: boolean;
    read_value: Value;
    lost_owner: boolean;
  end;

  Eviction: record
    pending: boolean;
    old: boolean;
    waiter: Line;
  end;

  Entry: record
    valid: boolean;
    tag: Line;
    state: PfState;
    owner: Socket;
    sharer: array [Socket] of boolean;
  end;

  Reservation: record
    valid: boolean;
    line: Line;
  end;

var
  sock: array [Socket] of SocketState;

  -- socket to home; what the home sends takes effect at the socket when it is sent
  req_channel: array [Socket] of array [Line] of RequestMsg;
  bridge_req_channel: array [Socket] of BridgeRequestMsg;
  socket_rsp_channel: array [Socket] of array [Line] of SocketMsg;
  bridge_rsp_channel: array [Socket] of array [Line] of SocketMsg;
  flush_done: array [Socket] of boolean;

  tx: array [Line] of Transaction;
  eviction: array [Line] of Eviction;
  entry: Entry;
  reservation: Reservation;
  mode: Mode;
  flow: Flow;
  flush_wait: array [Socket] of boolean;
  memory: array [Line] of Data;
  flood: boolean;
  returned: boolean;

  -- ghost: value of the last write in each line's serialization order
  last: array [Line] of Value;

-- helpers

procedure clear_request(var m: RequestMsg);
begin
  undefine m;
  m.valid := false;
end;

procedure clear_socket_msg(var m: SocketMsg);
begin
  undefine m;
  m.valid := false;
end;

procedure send_socket_msg(var m: SocketMsg; op: SocketOp);
begin
  assert !m.valid "socket response channel already holds a message";
  undefine m;
  m.valid := true;
  m.op := op;
  m.cancel := false;
end;

procedure set_poisoned(var d: Data);
begin
  undefine d;
  d.poison := true;
end;

function is_coherent(op: Op): boolean;
begin
  return op = REQ_RD_SHARED | op = REQ_RD_EXCL | op = REQ_UPGRADE;
end;

function ack_of(c: CacheState): AckState;
begin
  switch c
  case CST_I: return ACK_I;
  case CST_S: return ACK_S;
  case CST_E: return ACK_E;
  case CST_O: return ACK_O;
  else return ACK_M;
  end;
end;

function owner_listed(s: Socket; l: Line): boolean;
begin
  if !entry.valid then return false; endif;
  if entry.tag != l | entry.state = PFS_S then return false; endif;
  return entry.owner = s;
end;

function listed(s: Socket; l: Line): boolean;
begin
  if !entry.valid then return false; endif;
  if entry.tag != l then return false; endif;
  return entry.sharer[s] | owner_listed(s, l);
end;

function listed_hold(s: Socket; l: Line): Hold;
begin
  if owner_listed(s, l) then
    if entry.state = PFS_EM then return HOLD_EM; endif;
    return HOLD_O;
  endif;
  if listed(s, l) then return HOLD_S; endif;
  return HOLD_NONE;
end;

function probed_hold(p: ProbeOp; a: AckState): Hold;
begin
  if p = PRB_INV | a = ACK_I then return HOLD_NONE; endif;
  switch a
  case ACK_S: return HOLD_S;
  case ACK_O: return HOLD_O;
  case ACK_E:
    if p = PRB_DOWNGRADE then return HOLD_S; endif;
    return HOLD_EM;
  else
    if p = PRB_DOWNGRADE then return HOLD_O; endif;
    return HOLD_EM;
  end;
end;

-- what socket s holds of line l once the active transaction completes
function hold_after(l: Line; s: Socket): Hold;
begin
  if !sock[s].up then return HOLD_NONE; endif;
  if tx[l].op = EVICTION then return HOLD_NONE; endif;
  if !tx[l].bridge & tx[l].requester = s then
    switch tx[l].op
    case REQ_RD_SHARED:
      if tx[l].grant = CST_E then return HOLD_EM; endif;
      return HOLD_S;
    case REQ_RD_EXCL, REQ_UPGRADE:
      return HOLD_EM;
    else
      return HOLD_NONE;
    end;
  endif;
  if tx[l].ack[s] = ACK_NONE then return listed_hold(s, l); endif;
  return probed_hold(tx[l].probe, tx[l].ack[s]);
end;

function others_hold(l: Line): boolean;
begin
  return exists s: Socket do
    (tx[l].bridge | s != tx[l].requester) & hold_after(l, s) != HOLD_NONE
  endexists;
end;

-- someone other than memory keeps the line dirty after the transaction
function owner_remains(l: Line): boolean;
begin
  if !tx[l].bridge & is_coherent(tx[l].op) & sock[tx[l].requester].up then
    if tx[l].op != REQ_RD_SHARED & tx[l].phase != PH_PROBE then return true; endif;
  endif;
  return exists s: Socket do
    sock[s].up & tx[l].probe != PRB_INV & (tx[l].ack[s] = ACK_O | tx[l].ack[s] = ACK_M)
  endexists;
end;

-- an eviction still waiting for its turn is finished once its victim's way
-- no longer holds the victim; a running one finishes by itself
procedure check_victim_gone();
begin
  for v: Line do
    if eviction[v].pending & !(tx[v].active & tx[v].op = EVICTION) then
      if !entry.valid | entry.tag != v then
        undefine eviction[v];
        eviction[v].pending := false;
      endif;
    endif;
  endfor;
end;

procedure invalidate_entry();
begin
  undefine entry;
  entry.valid := false;
  check_victim_gone();
end;

procedure write_entry(l: Line);
var
  hold: array [Socket] of Hold;
  owners: 0..SOCKET_COUNT;
  sharers: 0..SOCKET_COUNT;
  exclusive: boolean;
begin
  owners := 0;
  sharers := 0;
  exclusive := false;
  for s: Socket do
    hold[s] := hold_after(l, s);
    if hold[s] = HOLD_EM | hold[s] = HOLD_O then
      owners := owners + 1;
      exclusive := hold[s] = HOLD_EM;
    elsif hold[s] = HOLD_S then
      sharers := sharers + 1;
    endif;
  endfor;
  assert owners <= 1 "two owners in one entry";
  assert !exclusive | sharers = 0 "exclusive owner with sharers";

  if owners = 0 & sharers = 0 then
    invalidate_entry();
    return;
  endif;

  undefine entry;
  entry.valid := true;
  entry.tag := l;
  if exclusive then
    entry.state := PFS_EM;
  elsif owners = 1 then
    entry.state := PFS_O;
  else
    entry.state := PFS_S;
  endif;
  for s: Socket do
    entry.sharer[s] := hold[s] = HOLD_S;
    if hold[s] = HOLD_EM | hold[s] = HOLD_O then entry.owner := s; endif;
  endfor;
  check_victim_gone();
end;

procedure retire(l: Line);
begin
  if tx[l].dirty & !owner_remains(l) then
    memory[l] := tx[l].data;
  endif;

  -- a transaction allocated before the warm-up clear writes no entry after it,
  -- because its way may hold a line allocated since
  if tx[l].op = EVICTION then
    if tx[l].hit & !tx[l].old then invalidate_entry(); endif;
    undefine eviction[l];
    eviction[l].pending := false;
  elsif mode != BROADCAST & tx[l].mode != BROADCAST & !tx[l].old & (tx[l].hit | tx[l].allocated) then
    write_entry(l);
  endif;

  if tx[l].allocated then
    undefine reservation;
    reservation.valid := false;
  endif;

  undefine tx[l];
  tx[l].active := false;
end;

function waits_for_eviction(l: Line): boolean;
begin
  return tx[l].allocated & exists v: Line do eviction[v].pending & eviction[v].waiter = l endexists;
end;

procedure complete(l: Line);
begin
  if waits_for_eviction(l) then
    tx[l].phase := PH_RELEASE;
  else
    retire(l);
  endif;
end;

-- sockets: what a probe and a home response do at the socket

procedure socket_answers_probe(s: Socket; l: Line; p: ProbeOp);
var
  held: CacheState;
begin
  alias c: sock[s].line[l] do
  alias m: socket_rsp_channel[s][l] do

  if c.writeback = WB_HELD then
    assert c.state = CST_I "write-back buffer beside a valid copy";
    send_socket_msg(m, RSP_PRB_ACK_DATA);
    m.held := CST_I;
    m.data := c.wb_data;
    c.writeback := WB_GIVEN;
    undefine c.wb_data;
  elsif c.writeback = WB_GIVEN then
    send_socket_msg(m, RSP_PRB_ACK);
    m.held := CST_I;
  else
    held := c.state;
    if held = CST_M | held = CST_O then
      send_socket_msg(m, RSP_PRB_ACK_DATA);
      m.data := c.data;
    else
      send_socket_msg(m, RSP_PRB_ACK);
    endif;
    m.held := held;

    -- a read probe leaves write permission, so a non-coherent read is ordered
    -- at the exclusive holder's answer
    if p = PRB_READ & (held = CST_E | held = CST_M) then
      if !c.data.poison then
        tx[l].read_fixed := true;
        tx[l].read_value := last[l];
      endif;
    endif;

    switch p
    case PRB_INV:
      c.state := CST_I;
    case PRB_DOWNGRADE:
      if held = CST_M then c.state := CST_O; endif;
      if held = CST_E then c.state := CST_S; endif;
    else
    end;
    if c.state = CST_I then
      undefine c.data;
      c.flush := false;
    endif;
  endif;

  endalias;
  endalias;
end;

procedure socket_takes_response(s: Socket; l: Line; op: HomeOp; grant: CacheState; d: Data);
begin
  alias c: sock[s].line[l] do

  switch op
  case RSP_DATA:
    assert c.pending & is_coherent(c.op) "data without a read";
    if c.op = REQ_UPGRADE & c.state != CST_I then
      assert grant = CST_M "upgrade answered without M";
    else
      assert c.state = CST_I "data for a line already held";
      if !d.poison then
        assert d.value = last[l] "read returned a stale value";
      endif;
      c.data := d;
    endif;
    c.state := grant;
    c.pending := false;
    undefine c.op;
    send_socket_msg(socket_rsp_channel[s][l], RSP_COMP_ACK);

  case RSP_UPG_GRANT:
    assert c.pending & c.op = REQ_UPGRADE "grant without an upgrade";
    assert c.state = CST_S | c.state = CST_O "grant to a socket that lost its copy";
    c.state := CST_M;
    c.pending := false;
    undefine c.op;
    send_socket_msg(socket_rsp_channel[s][l], RSP_COMP_ACK);

  case RSP_PULL:
    assert c.pending & c.op = REQ_WRITEBACK "pull without a write-back";
    send_socket_msg(socket_rsp_channel[s][l], RSP_WR_DATA);
    if c.writeback = WB_HELD then
      socket_rsp_channel[s][l].data := c.wb_data;
      c.writeback := WB_GIVEN;
      undefine c.wb_data;
    else
      assert c.writeback = WB_GIVEN "pull of an empty write-back buffer";
      socket_rsp_channel[s][l].cancel := true;
    endif;

  case RSP_DONE:
    assert c.pending & (c.op = REQ_WRITEBACK | c.op = REQ_EVICT_CLEAN) "done without a request";
    c.pending := false;
    undefine c.op;
    c.writeback := WB_NONE;
    undefine c.wb_data;
  end;

  endalias;
end;

procedure bridge_takes_response(s: Socket; l: Line; op: HomeOp);
begin
  alias b: sock[s].bridge do
  assert b.busy & b.line = l "bridge response without a request";
  switch op
  case RSP_DATA:
    assert b.op = REQ_NC_READ "data for a bridge write";
    send_socket_msg(bridge_rsp_channel[s][l], RSP_COMP_ACK);
    undefine b;
    b.busy := false;
  case RSP_PULL:
    assert b.op = REQ_NC_WRITE "pull without a bridge write";
    send_socket_msg(bridge_rsp_channel[s][l], RSP_WR_DATA);
  case RSP_DONE:
    assert b.op = REQ_NC_WRITE "done for a bridge read";
    undefine b;
    b.busy := false;
  else
    error "unexpected response to the bridge";
  end;
  endalias;
end;

procedure probe(s: Socket; l: Line);
begin
  tx[l].ack[s] := ACK_WAIT;
  socket_answers_probe(s, l, tx[l].probe);
end;

procedure respond(l: Line; op: HomeOp; grant: CacheState);
var
  s: Socket;
begin
  s := tx[l].requester;
  tx[l].grant := grant;
  if tx[l].bridge then
    bridge_takes_response(s, l, op);
  else
    socket_takes_response(s, l, op, grant, tx[l].data);
  endif;
end;

-- every probe answered: respond, pull or finish
procedure proceed(l: Line);
begin
  alias t: tx[l] do

  if t.op = EVICTION then
    retire(l);
  elsif t.op = REQ_EVICT_CLEAN then
    if sock[t.requester].up then respond(l, RSP_DONE, CST_I); endif;
    complete(l);
  elsif !sock[t.requester].up then
    -- requester gone: no response, no pull, nothing performed
    complete(l);
  else
    switch t.op
    case REQ_RD_SHARED:
      if others_hold(l) then
        respond(l, RSP_DATA, CST_S);
      else
        respond(l, RSP_DATA, CST_E);
      endif;
      t.phase := PH_COMP;
    case REQ_RD_EXCL:
      respond(l, RSP_DATA, CST_M);
      t.phase := PH_COMP;
    case REQ_UPGRADE:
      if t.listed then
        respond(l, RSP_UPG_GRANT, CST_M);
      else
        respond(l, RSP_DATA, CST_M);
      endif;
      t.phase := PH_COMP;
    case REQ_NC_READ:
      if !t.data.poison then
        if t.read_fixed then
          assert t.data.value = t.read_value "non-coherent read returned a stale value";
        else
          assert t.data.value = last[l] "non-coherent read returned a stale value";
        endif;
      endif;
      respond(l, RSP_DATA, CST_I);
      t.phase := PH_COMP;
    case REQ_NC_WRITE, REQ_WRITEBACK:
      t.phase := PH_PULL;
      respond(l, RSP_PULL, CST_I);
    end;
  endif;

  endalias;
end;

procedure start(l: Line; op: Op; bridge: boolean);
begin
  undefine tx[l];
  tx[l].active := true;
  tx[l].op := op;
  tx[l].bridge := bridge;
  tx[l].old := false;
  tx[l].phase := PH_LOOKUP;
  tx[l].hit := false;
  tx[l].allocated := false;
  tx[l].listed := false;
  tx[l].dirty := false;
  tx[l].read_fixed := false;
  tx[l].lost_owner := false;
  for t: Socket do tx[l].ack[t] := ACK_NONE; endfor;
end;

function needs_allocation(l: Line): boolean;
begin
  if mode = BROADCAST | !is_coherent(tx[l].op) then return false; endif;
  return !(entry.valid & entry.tag = l);
end;

-- guards

-- each socket has one request outstanding at a time, from its cache or its host bridge
function socket_busy(s: Socket): boolean;
begin
  return sock[s].bridge.busy | exists l: Line do sock[s].line[l].pending endexists;
end;

function busy_sockets(): 0..SOCKET_COUNT;
var
  count: 0..SOCKET_COUNT;
begin
  count := 0;
  for s: Socket do
    if sock[s].up & socket_busy(s) then count := count + 1; endif;
  endfor;
  return count;
end;

function writeback_pending(): boolean;
begin
  return exists u: Socket do exists l: Line do
    sock[u].up & sock[u].line[l].pending & sock[u].line[l].op = REQ_WRITEBACK
  endexists endexists;
end;

function may_request(s: Socket; writeback: boolean): boolean;
begin
  if !sock[s].up | socket_busy(s) then return false; endif;
  if busy_sockets() = 0 then return true; endif;
  if busy_sockets() >= REQUEST_LIMIT then return false; endif;
  return !CROSS_WRITEBACK | writeback | writeback_pending();
end;

function bridge_busy(): boolean;
begin
  return exists s: Socket do sock[s].up & sock[s].bridge.busy endexists;
end;

-- to keep the model small, no request is issued during warm-up, and requests go
-- one at a time after a link down and beside a host-bridge request
function may_issue(s: Socket; writeback: boolean): boolean;
begin
  if flow != FLOW_IDLE then return false; endif;
  if bridge_busy() | exists u: Socket do !sock[u].up endexists then
    return sock[s].up & busy_sockets() = 0;
  endif;
  return may_request(s, writeback);
end;

function flush_done_ready(s: Socket): boolean;
begin
  return sock[s].up & sock[s].flushing
    & forall l: Line do
        !sock[s].line[l].flush
        & !(sock[s].line[l].pending
            & (sock[s].line[l].op = REQ_WRITEBACK | sock[s].line[l].op = REQ_EVICT_CLEAN))
      endforall;
end;

-- a line marked by a flush-cache probe can always be written back or dropped with a notice
function flush_eviction_ready(s: Socket; l: Line): boolean;
begin
  if !sock[s].up then return false; endif;
  if !sock[s].line[l].flush then return false; endif;
  return sock[s].line[l].state != CST_I
    & may_request(s, sock[s].line[l].state = CST_M | sock[s].line[l].state = CST_O);
end;

function lookup_ready(l: Line): boolean;
begin
  return !flood & tx[l].active & tx[l].phase = PH_LOOKUP & !(needs_allocation(l) & reservation.valid);
end;

function acks_arrived(l: Line): boolean;
begin
  return tx[l].active & tx[l].phase = PH_PROBE
    & forall s: Socket do tx[l].ack[s] = ACK_WAIT -> socket_rsp_channel[s][l].valid endforall;
end;

function acks_ready(l: Line): boolean;
begin
  return tx[l].active & tx[l].phase = PH_PROBE & forall s: Socket do tx[l].ack[s] != ACK_WAIT endforall;
end;

function release_ready(l: Line): boolean;
begin
  return tx[l].active & tx[l].phase = PH_RELEASE & !waits_for_eviction(l);
end;

function lost_requester(l: Line): boolean;
begin
  if !tx[l].active then return false; endif;
  if tx[l].phase != PH_COMP & tx[l].phase != PH_PULL then return false; endif;
  return !sock[tx[l].requester].up;
end;

function drain_done(): boolean;
begin
  return !flood & flow = FLOW_DRAIN
    & forall l: Line do
        !(tx[l].active & tx[l].old) & !(eviction[l].pending & eviction[l].old)
      endforall;
end;

function flush_complete(): boolean;
begin
  return !flood & flow = FLOW_FLUSH & forall s: Socket do !flush_wait[s] endforall;
end;

-- some step needs no new request from any socket
function progress_possible(): boolean;
begin
  return drain_done() | flush_complete()
    | exists l: Line do
        (!flood & !tx[l].active & eviction[l].pending)
        | lookup_ready(l) | acks_arrived(l) | release_ready(l) | lost_requester(l)
      endexists
    | exists s: Socket do
        flush_done[s] | flush_done_ready(s)
        | exists l: Line do
            flush_eviction_ready(s, l)
            | socket_rsp_channel[s][l].valid | bridge_rsp_channel[s][l].valid
            | (!flood & !tx[l].active & req_channel[s][l].valid)
            | (!flood & !tx[l].active & bridge_req_channel[s].valid & bridge_req_channel[s].line = l)
          endexists
      endexists;
end;

function quiet(): boolean;
begin
  return flow = FLOW_IDLE
    & forall l: Line do !tx[l].active & !eviction[l].pending endforall
    & forall s: Socket do
        !flush_done[s] & !bridge_req_channel[s].valid
        & forall l: Line do
            !req_channel[s][l].valid & !socket_rsp_channel[s][l].valid & !bridge_rsp_channel[s][l].valid
          endforall
      endforall;
end;

startstate
begin
  for s: Socket do
    undefine sock[s];
    sock[s].up := true;
    sock[s].flushing := false;
    sock[s].bridge.busy := false;
    for l: Line do
      sock[s].line[l].state := CST_I;
      sock[s].line[l].writeback := WB_NONE;
      sock[s].line[l].pending := false;
      sock[s].line[l].flush := false;
      clear_request(req_channel[s][l]);
      clear_socket_msg(socket_rsp_channel[s][l]);
      clear_socket_msg(bridge_rsp_channel[s][l]);
    endfor;
    undefine bridge_req_channel[s];
    bridge_req_channel[s].valid := false;
    flush_done[s] := false;
    flush_wait[s] := false;
  endfor;

  for l: Line do
    undefine tx[l];
    tx[l].active := false;
    undefine eviction[l];
    eviction[l].pending := false;
    memory[l].poison := false;
  endfor;

  -- memory starts with one value everywhere, so symmetry makes the choice free
  for l: Line do
    for v: Value do
      memory[l].value := v;
      last[l] := v;
    endfor;
  endfor;

  undefine entry;
  entry.valid := false;
  undefine reservation;
  reservation.valid := false;
  -- a directed start stands for the end of a warm-up with every cache empty
  if START_DIRECTED then mode := DIRECTED; else mode := BROADCAST; endif;
  flow := FLOW_IDLE;
  flood := false;
  returned := false;
end;

-- sockets: requests and stores

ruleset s: Socket; l: Line do

  alias c: sock[s].line[l] do

  rule "read shared"
    may_issue(s, false) & c.state = CST_I
  ==>
  begin
    c.pending := true;
    c.op := REQ_RD_SHARED;
    req_channel[s][l].valid := true;
    req_channel[s][l].op := REQ_RD_SHARED;
  endrule;

  rule "read exclusive"
    may_issue(s, false) & c.state = CST_I
  ==>
  begin
    c.pending := true;
    c.op := REQ_RD_EXCL;
    req_channel[s][l].valid := true;
    req_channel[s][l].op := REQ_RD_EXCL;
  endrule;

  rule "upgrade"
    may_issue(s, false) & (c.state = CST_S | c.state = CST_O)
  ==>
  begin
    c.pending := true;
    c.op := REQ_UPGRADE;
    req_channel[s][l].valid := true;
    req_channel[s][l].op := REQ_UPGRADE;
  endrule;

  rule "write back"
    (may_issue(s, true) | flush_eviction_ready(s, l)) & (c.state = CST_M | c.state = CST_O)
  ==>
  begin
    c.writeback := WB_HELD;
    c.wb_data := c.data;
    c.state := CST_I;
    undefine c.data;
    c.flush := false;
    c.pending := true;
    c.op := REQ_WRITEBACK;
    req_channel[s][l].valid := true;
    req_channel[s][l].op := REQ_WRITEBACK;
  endrule;

  rule "clean eviction notice"
    (may_issue(s, false) | flush_eviction_ready(s, l)) & (c.state = CST_E | c.state = CST_S)
  ==>
  begin
    c.state := CST_I;
    undefine c.data;
    c.flush := false;
    c.pending := true;
    c.op := REQ_EVICT_CLEAN;
    req_channel[s][l].valid := true;
    req_channel[s][l].op := REQ_EVICT_CLEAN;
  endrule;

  ruleset v: Value do
    rule "store"
      sock[s].up & (c.state = CST_E | c.state = CST_M) & !c.data.poison
    ==>
    begin
      c.state := CST_M;
      c.data.value := v;
      last[l] := v;
    endrule;
  endruleset;

  endalias;

  rule "bridge reads"
    HOST_BRIDGE & may_issue(s, false) & busy_sockets() = 0
  ==>
  begin
    sock[s].bridge.busy := true;
    sock[s].bridge.op := REQ_NC_READ;
    sock[s].bridge.line := l;
    bridge_req_channel[s].valid := true;
    bridge_req_channel[s].op := REQ_NC_READ;
    bridge_req_channel[s].line := l;
  endrule;

  rule "bridge writes"
    HOST_BRIDGE & may_issue(s, false) & busy_sockets() = 0
  ==>
  begin
    sock[s].bridge.busy := true;
    sock[s].bridge.op := REQ_NC_WRITE;
    sock[s].bridge.line := l;
    bridge_req_channel[s].valid := true;
    bridge_req_channel[s].op := REQ_NC_WRITE;
    bridge_req_channel[s].line := l;
  endrule;

endruleset;

-- flush done waits for the done of every write-back and clean eviction notice
ruleset s: Socket do
  rule "socket sends flush done"
    flush_done_ready(s)
  ==>
  begin
    sock[s].flushing := false;
    flush_done[s] := true;
  endrule;
endruleset;

-- home: allocation and lookup

ruleset s: Socket; l: Line do

  rule "home allocates request"
    !flood & !tx[l].active & req_channel[s][l].valid
  ==>
  begin
    start(l, req_channel[s][l].op, false);
    tx[l].requester := s;
    clear_request(req_channel[s][l]);
  endrule;

  rule "home allocates bridge request"
    !flood & !tx[l].active & bridge_req_channel[s].valid & bridge_req_channel[s].line = l
  ==>
  begin
    start(l, bridge_req_channel[s].op, true);
    tx[l].requester := s;
    undefine bridge_req_channel[s];
    bridge_req_channel[s].valid := false;
  endrule;

endruleset;

ruleset l: Line do

  rule "home starts eviction"
    !flood & !tx[l].active & eviction[l].pending
  ==>
  var
    old: boolean;
  begin
    old := eviction[l].old;
    start(l, EVICTION, false);
    tx[l].old := old;
  endrule;

  -- a miss that finds the way reserved replays, which the guard models as waiting
  rule "home looks up"
    lookup_ready(l)
  ==>
  var
    targets: array [Socket] of boolean;
    victim: Line;
  begin
    alias t: tx[l] do

    t.mode := mode;
    t.hit := mode != BROADCAST & entry.valid & entry.tag = l;
    if t.op = EVICTION then t.hit := entry.valid & entry.tag = l; endif;

    if needs_allocation(l) then
      t.allocated := true;
      if entry.valid then
        victim := entry.tag;
        assert !eviction[victim].pending "second eviction of one victim";
        eviction[victim].pending := true;
        eviction[victim].old := false;
        eviction[victim].waiter := l;
      endif;
      reservation.valid := true;
      reservation.line := l;
    endif;

    for u: Socket do
      if !sock[u].up then
        targets[u] := false;
      elsif t.op = EVICTION then
        targets[u] := listed(u, l);
      elsif t.op = REQ_WRITEBACK | t.op = REQ_EVICT_CLEAN then
        targets[u] := false;
      elsif t.mode = DIRECTED then
        targets[u] := listed(u, l) & (t.bridge | u != t.requester);
      else
        targets[u] := t.bridge | u != t.requester;
      endif;
    endfor;

    switch t.op
    case REQ_RD_SHARED: t.probe := PRB_DOWNGRADE;
    case REQ_NC_READ: t.probe := PRB_READ;
    else t.probe := PRB_INV;
    end;

    if t.op = REQ_UPGRADE then
      t.listed := t.mode = DIRECTED & listed(t.requester, l);
    endif;

    switch t.op
    case REQ_RD_SHARED, REQ_RD_EXCL, REQ_NC_READ, REQ_NC_WRITE:
      t.data := memory[l];
    case REQ_UPGRADE:
      if !t.listed then t.data := memory[l]; endif;
    else
    end;

    t.phase := PH_PROBE;
    for u: Socket do
      if targets[u] then probe(u, l); endif;
    endfor;
    if acks_ready(l) then proceed(l); endif;

    endalias;
  endrule;

endruleset;

-- home: answers from sockets

ruleset s: Socket; l: Line do

  rule "home takes completion ack"
    socket_rsp_channel[s][l].valid & socket_rsp_channel[s][l].op = RSP_COMP_ACK
  ==>
  begin
    clear_socket_msg(socket_rsp_channel[s][l]);
    assert tx[l].active "completion ack without a transaction";
    assert tx[l].phase = PH_COMP & !tx[l].bridge & tx[l].requester = s "unexpected completion ack";
    complete(l);
  endrule;

  rule "home takes write data"
    socket_rsp_channel[s][l].valid & socket_rsp_channel[s][l].op = RSP_WR_DATA
  ==>
  var
    m: SocketMsg;
  begin
    m := socket_rsp_channel[s][l];
    clear_socket_msg(socket_rsp_channel[s][l]);
    assert tx[l].active "write data without a transaction";
    assert tx[l].phase = PH_PULL & tx[l].op = REQ_WRITEBACK & tx[l].requester = s "unexpected write data";
    if !m.cancel then
      memory[l] := m.data;
    endif;
    respond(l, RSP_DONE, CST_I);
    complete(l);
  endrule;

  rule "home takes bridge response"
    bridge_rsp_channel[s][l].valid
  ==>
  var
    m: SocketMsg;
  begin
    m := bridge_rsp_channel[s][l];
    clear_socket_msg(bridge_rsp_channel[s][l]);
    alias t: tx[l] do
    assert t.active "bridge response without a transaction";
    assert t.bridge & t.requester = s "bridge response for another transaction";
    if m.op = RSP_COMP_ACK then
      assert t.phase = PH_COMP & t.op = REQ_NC_READ "unexpected bridge completion ack";
      complete(l);
    else
      assert m.op = RSP_WR_DATA & t.phase = PH_PULL & t.op = REQ_NC_WRITE "unexpected bridge write data";
      -- the merge always changes the line, so a stale copy shows
      if t.data.poison then
        set_poisoned(memory[l]);
      else
        for v: Value do
          if v != t.data.value then
            memory[l].value := v;
            last[l] := v;
          endif;
        endfor;
      endif;
      t.dirty := false;
      respond(l, RSP_DONE, CST_I);
      complete(l);
    endif;
    endalias;
  endrule;

endruleset;

ruleset l: Line do

  -- the home takes the probe acks of a transaction together; the order in which
  -- it takes them changes nothing that any other step can see
  rule "home takes probe acks"
    acks_arrived(l)
  ==>
  begin
    alias t: tx[l] do
    for s: Socket do
      if t.ack[s] = ACK_WAIT then
        alias m: socket_rsp_channel[s][l] do
        assert m.op = RSP_PRB_ACK | m.op = RSP_PRB_ACK_DATA "unexpected probe ack";
        t.ack[s] := ack_of(m.held);
        if m.op = RSP_PRB_ACK_DATA then
          assert !t.dirty "two probe acks with data";
          t.dirty := true;
          t.data := m.data;
        endif;
        clear_socket_msg(m);
        endalias;
      endif;
    endfor;
    if t.lost_owner & !t.dirty then
      t.dirty := true;
      set_poisoned(t.data);
    endif;
    endalias;
    proceed(l);
  endrule;

  rule "home releases waiter"
    release_ready(l)
  ==>
  begin
    retire(l);
  endrule;

  -- a requester that went offline owes no completion ack and no write data
  rule "home ends transaction of a lost requester"
    lost_requester(l)
  ==>
  begin
    complete(l);
  endrule;

endruleset;

-- modes and warm-up

procedure start_warmup();
begin
  mode := WARMUP;
  flow := FLOW_DRAIN;
  invalidate_entry();
  for l: Line do
    if tx[l].active then tx[l].old := true; endif;
    if eviction[l].pending then eviction[l].old := true; endif;
  endfor;
end;

-- to keep the model small, a return from directed mode warms up again at once,
-- so that no lookup is made in broadcast mode between the two, and the mode
-- stays as it is after a link down
rule "start warm-up"
  MODE_CHANGES = 1 & !flood & mode = BROADCAST & flow = FLOW_IDLE & forall u: Socket do sock[u].up endforall
==>
begin
  start_warmup();
endrule;

rule "return to broadcast and warm up"
  MODE_CHANGES = 2 & !returned & !flood & mode = DIRECTED & forall u: Socket do sock[u].up endforall
==>
begin
  returned := true;
  start_warmup();
endrule;

rule "send flush-cache probes"
  drain_done()
==>
begin
  flow := FLOW_FLUSH;
  for s: Socket do
    if sock[s].up then
      flush_wait[s] := true;
      sock[s].flushing := true;
      for l: Line do
        sock[s].line[l].flush := sock[s].line[l].state != CST_I;
      endfor;
    endif;
  endfor;
endrule;

ruleset s: Socket do
  rule "home takes flush done"
    flush_done[s]
  ==>
  begin
    flush_done[s] := false;
    assert flow = FLOW_FLUSH & flush_wait[s] "unexpected flush done";
    flush_wait[s] := false;
  endrule;
endruleset;

rule "enter directed"
  flush_complete()
==>
begin
  mode := DIRECTED;
  flow := FLOW_IDLE;
endrule;

-- link down

ruleset s: Socket do
  rule "link down"
    !flood & forall u: Socket do sock[u].up endforall
    & (LINK_DOWN = 1
       | (LINK_DOWN = 2 & exists l: Line do
            tx[l].active & tx[l].phase != PH_LOOKUP & tx[l].mode != DIRECTED
            & (tx[l].ack[s] = ACK_WAIT
               | (tx[l].op != EVICTION & !tx[l].bridge & tx[l].requester = s))
          endexists))
  ==>
  var
    owned: boolean;
  begin
    if mode != DIRECTED then
      -- owned lines cannot be found, so the home requests sync flood
      flood := true;
    else
      for l: Line do
        owned := false;
        if tx[l].active & tx[l].phase != PH_LOOKUP then
          alias t: tx[l] do
          -- an exclusive holder that answered a read probe may have written since
          if t.ack[s] = ACK_NONE | t.ack[s] = ACK_WAIT then
            owned := owner_listed(s, l);
            -- a transaction that probed by broadcast cannot rely on the entry, so the
            -- line is poisoned unless another socket supplies the dirty data
            if t.mode != DIRECTED & t.op != EVICTION then
              owned := !t.bridge & t.requester = s & (t.op = REQ_UPGRADE | t.op = REQ_WRITEBACK);
              if t.phase = PH_PROBE & (owned | t.ack[s] = ACK_WAIT) then
                t.lost_owner := true;
                owned := false;
              endif;
            endif;
          else
            owned := probed_hold(t.probe, t.ack[s]) = HOLD_EM | probed_hold(t.probe, t.ack[s]) = HOLD_O;
          endif;
          if !t.bridge & t.op != EVICTION & t.requester = s & t.phase != PH_PROBE then
            if t.grant = CST_E | t.grant = CST_M then owned := true; endif;
          endif;
          if t.ack[s] = ACK_WAIT then t.ack[s] := ACK_I; endif;
          if owned then
            t.dirty := true;
            set_poisoned(t.data);
          endif;
          endalias;
        elsif owner_listed(s, l) then
          owned := true;
          set_poisoned(memory[l]);
        endif;

        -- sweep the socket out of the entry unless a transaction past its lookup will drop it
        if !(tx[l].active & tx[l].phase != PH_LOOKUP) & listed(s, l) then
          if owner_listed(s, l) then
            undefine entry.owner;
            if exists u: Socket do entry.sharer[u] endexists then
              entry.state := PFS_S;
            else
              invalidate_entry();
            endif;
          else
            entry.sharer[s] := false;
            if entry.state = PFS_S & !exists u: Socket do entry.sharer[u] endexists then
              invalidate_entry();
            endif;
          endif;
        endif;
      endfor;
    endif;

    undefine sock[s];
    sock[s].up := false;
    for l: Line do
      clear_request(req_channel[s][l]);
      clear_socket_msg(socket_rsp_channel[s][l]);
      clear_socket_msg(bridge_rsp_channel[s][l]);
    endfor;
    undefine bridge_req_channel[s];
    bridge_req_channel[s].valid := false;
    flush_done[s] := false;
    flush_wait[s] := false;
  endrule;
endruleset;

-- sync flood stops the machine until reset; those states are not explored
assume "no sync flood" !flood;

invariant "single writer or multiple readers"
  forall l: Line do forall s: Socket do forall u: Socket do
    (s != u & sock[s].up & sock[u].up) ->
      (((sock[s].line[l].state = CST_E | sock[s].line[l].state = CST_M) -> sock[u].line[l].state = CST_I)
       & !((sock[s].line[l].state = CST_O | sock[s].line[l].state = CST_M)
           & (sock[u].line[l].state = CST_O | sock[u].line[l].state = CST_M)))
  endforall endforall endforall;

invariant "every copy holds the last value"
  forall l: Line do forall s: Socket do
    (sock[s].up & sock[s].line[l].state != CST_I & !sock[s].line[l].data.poison)
      -> sock[s].line[l].data.value = last[l]
  endforall endforall;

invariant "write-back buffer holds the last value"
  forall l: Line do forall s: Socket do
    (sock[s].up & sock[s].line[l].writeback = WB_HELD & !sock[s].line[l].wb_data.poison)
      -> sock[s].line[l].wb_data.value = last[l]
  endforall endforall;

invariant "directed mode lists every holder"
  mode = DIRECTED ->
    forall l: Line do forall s: Socket do
      (sock[s].up & (sock[s].line[l].state != CST_I | sock[s].line[l].writeback = WB_HELD))
        -> (listed(s, l)
            | (tx[l].active & tx[l].op != EVICTION & !tx[l].bridge & tx[l].requester = s
               & (tx[l].phase = PH_COMP | tx[l].phase = PH_RELEASE)))
    endforall endforall;

-- sockets can always issue more requests, so a hang shows as a state that
-- cannot move without one
invariant "unfinished work can progress" quiet() | progress_possible();

-- a covered situation that a scope cannot reach is waived for that scope
cover "second probe of a write-back already given"
  (START_DIRECTED & MODE_CHANGES = 0) | REQUEST_LIMIT < 2
  | exists l: Line do exists s: Socket do
      tx[l].active & tx[l].ack[s] = ACK_WAIT & sock[s].up & sock[s].line[l].writeback = WB_GIVEN
    endexists endexists;

cover "upgrade keeps its own dirty data"
  (START_DIRECTED & MODE_CHANGES = 0)
  | exists l: Line do
      tx[l].active & tx[l].op = REQ_UPGRADE & tx[l].phase = PH_COMP & !tx[l].listed
      & sock[tx[l].requester].up & sock[tx[l].requester].line[l].state != CST_I
      & !tx[l].data.poison & !sock[tx[l].requester].line[l].data.poison
      & sock[tx[l].requester].line[l].data.value != tx[l].data.value
    endexists;

cover "flush waits for a write-back"
  MODE_CHANGES = 0
  | exists s: Socket do exists l: Line do
      sock[s].up & sock[s].flushing & sock[s].line[l].pending & sock[s].line[l].op = REQ_WRITEBACK
    endexists endexists;

cover "directed mode entered while a warm-up transaction runs"
  MODE_CHANGES = 0
  | (mode = DIRECTED & exists l: Line do tx[l].active & tx[l].phase != PH_LOOKUP & tx[l].mode = WARMUP endexists);

cover "non-coherent request probes its own modified copy"
  !HOST_BRIDGE
  | exists l: Line do
      tx[l].active & tx[l].bridge & (tx[l].ack[tx[l].requester] = ACK_M | tx[l].ack[tx[l].requester] = ACK_O)
    endexists;

cover "link down poisons an owned line"
  LINK_DOWN = 0
  | exists l: Line do
      (memory[l].poison | (tx[l].active & tx[l].dirty & tx[l].data.poison))
    endexists;

cover "allocation waited for its eviction"
  (!START_DIRECTED & MODE_CHANGES = 0)
  | exists l: Line do tx[l].active & tx[l].phase = PH_RELEASE endexists;
