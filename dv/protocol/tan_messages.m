-- =============================================================================
-- tan_messages.m : access network message protocol model
-- =============================================================================

-- ---------------------------------------------------------------- sizes
const
  LEAVES      : 2;
  BCAST       : LEAVES;        -- identifier 254
  NONE        : LEAVES + 1;    -- broadcast read or uncovered identifier
  NET_RESETS  : 2;
  CTRL_RESETS : 2;             -- per leaf
  ROOT_DEPTH  : 3;             -- one REG_REQ and one FUSE_RSP per leaf
  PORT_DEPTH  : 2;             -- one REG_REQ and one FUSE_RSP
  UP_DEPTH    : 2;             -- one packet per class

-- ---------------------------------------------------------------- types
type
  leaf_t   : 0..LEAVES-1;
  id_t     : 0..LEAVES+1;
  class_t  : 0..1;             -- 0 request, 1 response
  ptype_t  : enum { REG_REQ, FUSE_RSP, FUSE_REQ, REG_RSP };
  access_t : enum { PROG_IN, PROG_OUT };   -- a read is carried as a program

  packet_t : record
    kind    : ptype_t;
    id      : id_t;
    access  : access_t;        -- FUSE_REQ only
    refused : boolean;         -- FUSE_RSP only
  end;

  root_queue_t : record
    count : 0..ROOT_DEPTH;
    slot  : array [0..ROOT_DEPTH-1] of packet_t;
  end;
  port_queue_t : record
    count : 0..PORT_DEPTH;
    slot  : array [0..PORT_DEPTH-1] of packet_t;
  end;
  up_queue_t : record
    count : 0..UP_DEPTH;
    slot  : array [0..UP_DEPTH-1] of packet_t;
  end;

  buffer_t : record
    full   : boolean;
    packet : packet_t;
  end;

  phase_t  : enum { H_IDLE, H_SETUP, H_ACCESS };
  server_t : enum { S_IDLE, S_ACCESS };
  fuse_t   : enum { F_IDLE, F_SEND, F_WAIT, F_PRESENT };
  reg_t    : enum { R_IDLE, R_SEND };

  controller_t : record
    request  : boolean;        -- m_fuse_read or m_fuse_prog high
    access   : access_t;
    captured : boolean;        -- FUSE_REQ taken for this access since the last network reset
    pulses   : 0..1;           -- pulses for this access since the last network reset
  end;

  leaf_state_t : record
    credit   : array [class_t] of 0..1;
    fuse     : fuse_t;
    armed    : boolean;        -- both requests seen low since the last start
    dropped  : boolean;        -- controller dropped the request in flight
    access   : access_t;
    refused  : boolean;        -- response presented
    reg      : reg_t;
    reg_id   : id_t;
  end;

-- ---------------------------------------------------------------- state
var
  host_phase   : phase_t;
  host_target  : id_t;

  root_busy    : boolean;
  root_target  : id_t;
  root_down    : root_queue_t;
  root_buffer  : buffer_t;     -- one-entry FUSE_REQ buffer
  server       : server_t;
  server_req   : packet_t;

  hub_credit   : array [class_t] of 0..1;
  hub_buffer   : array [leaf_t] of array [class_t] of buffer_t;
  hub_pending  : array [leaf_t] of boolean;
  hub_merged   : boolean;
  hub_up       : up_queue_t;
  hub_down     : array [leaf_t] of port_queue_t;

  leaf         : array [leaf_t] of leaf_state_t;
  leaf_up      : array [leaf_t] of up_queue_t;
  ctrl         : array [leaf_t] of controller_t;

  resets_left  : 0..NET_RESETS;
  ctrl_resets  : array [leaf_t] of 0..CTRL_RESETS;

-- ---------------------------------------------------------------- helpers
function class_of(p: packet_t): class_t;
begin
  if p.kind = FUSE_REQ then return 0; else return 1; endif;
end;

function inside(a: access_t): boolean;
begin
  return a = PROG_IN;
end;

function fuse_req(i: leaf_t; a: access_t): packet_t;
var p: packet_t;
begin
  undefine p;
  p.kind := FUSE_REQ; p.id := i; p.access := a;
  return p;
end;

function fuse_rsp(i: id_t; r: boolean): packet_t;
var p: packet_t;
begin
  undefine p;
  p.kind := FUSE_RSP; p.id := i; p.refused := r;
  return p;
end;

function reg_packet(k: ptype_t; i: id_t): packet_t;
var p: packet_t;
begin
  undefine p;
  p.kind := k; p.id := i;
  return p;
end;

procedure push_root(p: packet_t);
begin
  assert root_down.count < ROOT_DEPTH "root down queue overrun";
  root_down.slot[root_down.count] := p;
  root_down.count := root_down.count + 1;
end;

procedure pop_root();
begin
  for k: 0..ROOT_DEPTH-2 do root_down.slot[k] := root_down.slot[k+1]; end;
  undefine root_down.slot[ROOT_DEPTH-1];
  root_down.count := root_down.count - 1;
end;

procedure push_port(i: leaf_t; p: packet_t);
begin
  assert hub_down[i].count < PORT_DEPTH "hub down queue overrun";
  hub_down[i].slot[hub_down[i].count] := p;
  hub_down[i].count := hub_down[i].count + 1;
end;

procedure pop_port(i: leaf_t);
begin
  for k: 0..PORT_DEPTH-2 do hub_down[i].slot[k] := hub_down[i].slot[k+1]; end;
  undefine hub_down[i].slot[PORT_DEPTH-1];
  hub_down[i].count := hub_down[i].count - 1;
end;

procedure push_up(var q: up_queue_t; p: packet_t);
begin
  assert q.count < UP_DEPTH "up link overrun";
  q.slot[q.count] := p;
  q.count := q.count + 1;
end;

procedure pop_up(var q: up_queue_t);
begin
  for k: 0..UP_DEPTH-2 do q.slot[k] := q.slot[k+1]; end;
  undefine q.slot[UP_DEPTH-1];
  q.count := q.count - 1;
end;

function up_count(q: up_queue_t; c: class_t): 0..UP_DEPTH;
var n: 0..UP_DEPTH;
begin
  n := 0;
  for k: 0..UP_DEPTH-1 do
    if k < q.count then
      if class_of(q.slot[k]) = c then n := n + 1; endif;
    endif;
  end;
  return n;
end;

-- Credit pulses are taken as returned at once. Their timing is the cycle model's.
procedure return_hub_credit(c: class_t);
begin
  assert hub_credit[c] = 0 "hub credit above one";
  hub_credit[c] := 1;
end;

procedure return_leaf_credit(i: leaf_t; c: class_t);
begin
  assert leaf[i].credit[c] = 0 "leaf credit above one";
  leaf[i].credit[c] := 1;
end;

procedure clear_leaf(i: leaf_t);
begin
  undefine leaf[i];
  leaf[i].credit[0] := 1;
  leaf[i].credit[1] := 1;
  leaf[i].fuse := F_IDLE;
  leaf[i].armed := true;
  leaf[i].dropped := false;
  leaf[i].reg := R_IDLE;
end;

procedure clear_network();
begin
  root_busy := false;
  undefine root_target;
  undefine root_down;
  root_down.count := 0;
  undefine root_buffer;
  root_buffer.full := false;
  server := S_IDLE;
  undefine server_req;
  undefine hub_buffer;
  hub_merged := false;
  undefine hub_up;
  hub_up.count := 0;
  undefine hub_down;
  undefine leaf_up;
  for c: class_t do
    hub_credit[c] := 1;
  end;
  for i: leaf_t do
    hub_pending[i] := false;
    hub_down[i].count := 0;
    leaf_up[i].count := 0;
    clear_leaf(i);
    for c: class_t do
      hub_buffer[i][c].full := false;
    end;
  end;
end;

-- Every FUSE_REQ or FUSE_RSP of leaf i anywhere in the network.
function in_flight(i: leaf_t): 0..8;
var n: 0..8;
begin
  n := 0;
  for k: 0..UP_DEPTH-1 do
    if k < leaf_up[i].count then
      if leaf_up[i].slot[k].kind = FUSE_REQ then n := n + 1; endif;
    endif;
    if k < hub_up.count then
      if hub_up.slot[k].kind = FUSE_REQ & hub_up.slot[k].id = i then n := n + 1; endif;
    endif;
  end;
  if hub_buffer[i][0].full then n := n + 1; endif;
  if root_buffer.full then
    if root_buffer.packet.id = i then n := n + 1; endif;
  endif;
  if server != S_IDLE then
    if server_req.id = i then n := n + 1; endif;
  endif;
  for k: 0..ROOT_DEPTH-1 do
    if k < root_down.count then
      if root_down.slot[k].kind = FUSE_RSP & root_down.slot[k].id = i then n := n + 1; endif;
    endif;
  end;
  for k: 0..PORT_DEPTH-1 do
    if k < hub_down[i].count then
      if hub_down[i].slot[k].kind = FUSE_RSP then n := n + 1; endif;
    endif;
  end;
  return n;
end;

function quiet(): boolean;
begin
  if host_phase != H_IDLE | root_busy | root_down.count != 0 | root_buffer.full
     | server != S_IDLE | hub_merged | hub_up.count != 0 then
    return false;
  endif;
  for c: class_t do
    if hub_credit[c] != 1 then return false; endif;
  end;
  for i: leaf_t do
    if hub_pending[i] | hub_down[i].count != 0 | leaf_up[i].count != 0
       | leaf[i].fuse != F_IDLE | leaf[i].reg != R_IDLE | ctrl[i].request then
      return false;
    endif;
    for c: class_t do
      if hub_buffer[i][c].full | leaf[i].credit[c] != 1 then
        return false;
      endif;
    end;
  end;
  return true;
end;

-- ================================================================= host and root

ruleset t: id_t do
  rule "host setup"
    host_phase = H_IDLE
  ==>
  begin
    host_phase := H_SETUP;
    host_target := t;
  end;
end;

rule "root takes setup"
  host_phase = H_SETUP
==>
begin
  if host_target = NONE then
    host_phase := H_IDLE;          -- PSLVERR, nothing sent
    undefine host_target;
  else
    root_busy := true;
    root_target := host_target;
    push_root(reg_packet(REG_REQ, host_target));
    host_phase := H_ACCESS;
  endif;
end;

rule "root ends access held across reset"
  host_phase = H_ACCESS & !root_busy
==>
begin
  host_phase := H_IDLE;            -- PSLVERR, never sent
  undefine host_target;
end;

rule "root takes REG_RSP"
  hub_up.count > 0 & hub_up.slot[0].kind = REG_RSP
==>
begin
  assert root_busy "REG_RSP without a host access";
  assert host_phase = H_ACCESS "REG_RSP without a host access phase";
  assert hub_up.slot[0].id = root_target "REG_RSP from the wrong target";
  pop_up(hub_up);
  return_hub_credit(1);
  root_busy := false;
  undefine root_target;
  host_phase := H_IDLE;
  undefine host_target;
end;

rule "root takes FUSE_REQ"
  hub_up.count > 0 & hub_up.slot[0].kind = FUSE_REQ
==>
begin
  assert !root_buffer.full "root fuse buffer overrun";
  root_buffer.full := true;
  root_buffer.packet := hub_up.slot[0];
  pop_up(hub_up);
end;

rule "server starts access"
  server = S_IDLE & root_buffer.full
==>
var p: packet_t;
begin
  p := root_buffer.packet;
  return_hub_credit(0);
  undefine root_buffer.packet;
  root_buffer.full := false;
  server := S_ACCESS;
  server_req := p;

  -- pulse accounting per controller access
  if p.access = PROG_IN then
    alias c: ctrl[p.id] do
      if c.request & c.captured & !leaf[p.id].dropped then
        assert c.pulses = 0 "second pulse for one controller access";
        c.pulses := c.pulses + 1;
      endif;
    end;
  endif;
end;

rule "server ends access"
  server = S_ACCESS
==>
begin
  push_root(fuse_rsp(server_req.id, !inside(server_req.access)));
  server := S_IDLE;
  undefine server_req;
end;

-- ================================================================= hub

rule "hub forwards down"
  root_down.count > 0
==>
var p: packet_t;
begin
  p := root_down.slot[0];
  pop_root();
  if p.kind = REG_REQ & p.id = BCAST then
    assert !hub_merged "broadcast while a merged response waits";
    for i: leaf_t do
      assert !hub_pending[i] "broadcast while a merge is open";
      hub_pending[i] := true;
      push_port(i, p);
    end;
  else
    assert p.id < LEAVES "down packet for no port";
    push_port(p.id, p);
  endif;
end;

ruleset i: leaf_t do
  rule "hub captures up packet"
    leaf_up[i].count > 0
  ==>
  var p: packet_t; c: class_t;
  begin
    p := leaf_up[i].slot[0];
    c := class_of(p);
    pop_up(leaf_up[i]);
    assert !hub_buffer[i][c].full "hub buffer overrun";
    if p.kind = REG_RSP & p.id = BCAST then
      -- consumed by the merge, buffer freed at once
      assert hub_pending[i] "broadcast response without a broadcast";
      hub_pending[i] := false;
      return_leaf_credit(i, 1);
      hub_merged := true;
      for k: leaf_t do
        if hub_pending[k] then hub_merged := false; endif;
      end;
    else
      hub_buffer[i][c].full := true;
      hub_buffer[i][c].packet := p;
    endif;
  end;
end;

ruleset i: leaf_t; c: class_t do
  rule "hub sends buffer up"
    hub_buffer[i][c].full & hub_credit[c] = 1
  ==>
  begin
    push_up(hub_up, hub_buffer[i][c].packet);
    hub_credit[c] := 0;
    undefine hub_buffer[i][c].packet;
    hub_buffer[i][c].full := false;
    return_leaf_credit(i, c);
  end;
end;

rule "hub sends merged response"
  hub_merged & hub_credit[1] = 1
==>
begin
  push_up(hub_up, reg_packet(REG_RSP, BCAST));
  hub_credit[1] := 0;
  hub_merged := false;
end;

-- ================================================================= leaves

ruleset i: leaf_t do
  rule "leaf takes down packet"
    hub_down[i].count > 0
  ==>
  var p: packet_t;
  begin
    p := hub_down[i].slot[0];
    pop_port(i);
    if p.kind = REG_REQ then
      assert leaf[i].reg = R_IDLE "REG_REQ while a response is pending";
      assert p.id = i | p.id = BCAST "REG_REQ for another leaf";
      leaf[i].reg := R_SEND;     -- transfer, or error answer in controller reset
      leaf[i].reg_id := p.id;
    else
      assert p.id = i "FUSE_RSP for another leaf";
      assert leaf[i].fuse = F_WAIT "FUSE_RSP without a request in flight";
      if leaf[i].dropped then
        leaf[i].fuse := F_IDLE;  -- discarded
        undefine leaf[i].access;
        leaf[i].dropped := false;
      else
        assert ctrl[i].request & ctrl[i].captured "response for an access the controller ended";
        leaf[i].fuse := F_PRESENT;
        leaf[i].refused := p.refused;
      endif;
    endif;
  end;

  rule "leaf sends REG_RSP"
    leaf[i].reg = R_SEND & leaf[i].credit[1] = 1
  ==>
  begin
    push_up(leaf_up[i], reg_packet(REG_RSP, leaf[i].reg_id));
    leaf[i].credit[1] := 0;
    leaf[i].reg := R_IDLE;
    undefine leaf[i].reg_id;
  end;

  rule "leaf starts fuse request"
    leaf[i].fuse = F_IDLE & leaf[i].armed & ctrl[i].request
  ==>
  begin
    assert !ctrl[i].captured "second FUSE_REQ for one controller access";
    ctrl[i].captured := true;
    leaf[i].fuse := F_SEND;
    leaf[i].armed := false;
    leaf[i].access := ctrl[i].access;
  end;

  rule "leaf sends FUSE_REQ"
    leaf[i].fuse = F_SEND & leaf[i].credit[0] = 1
  ==>
  begin
    push_up(leaf_up[i], fuse_req(i, leaf[i].access));
    leaf[i].credit[0] := 0;
    leaf[i].fuse := F_WAIT;
  end;

  -- ------------------------------------------------------------ controller
  ruleset a: access_t do
    rule "controller raises request"
      !ctrl[i].request
    ==>
    begin
      ctrl[i].request := true;
      ctrl[i].access := a;
      ctrl[i].captured := false;
      ctrl[i].pulses := 0;
    end;
  end;

  rule "controller samples and drops"
    ctrl[i].request & leaf[i].fuse = F_PRESENT
  ==>
  begin
    assert leaf[i].access = ctrl[i].access "response of another access presented";
    assert leaf[i].refused = !inside(ctrl[i].access) "refusal mismatch";
    ctrl[i].request := false;
    undefine ctrl[i].access;
    leaf[i].fuse := F_IDLE;
    undefine leaf[i].access;
    undefine leaf[i].refused;
    leaf[i].armed := true;
  end;

  rule "controller reset"
    ctrl_resets[i] > 0
  ==>
  begin
    ctrl_resets[i] := ctrl_resets[i] - 1;
    ctrl[i].request := false;
    undefine ctrl[i].access;
    leaf[i].armed := true;
    if leaf[i].fuse = F_PRESENT then
      leaf[i].fuse := F_IDLE;
      undefine leaf[i].access;
      undefine leaf[i].refused;
    elsif leaf[i].fuse != F_IDLE then
      leaf[i].dropped := true;
    endif;
  end;
end;

-- ================================================================= network reset

rule "network reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  clear_network();
  if host_phase = H_SETUP then host_phase := H_ACCESS; endif;
  for i: leaf_t do
    ctrl[i].captured := false;
    ctrl[i].pulses := 0;
  end;
end;

-- ================================================================= start

startstate
begin
  undefine host_target;
  host_phase := H_IDLE;
  clear_network();
  undefine ctrl;
  for i: leaf_t do
    ctrl[i].request := false;
    ctrl[i].captured := false;
    ctrl[i].pulses := 0;
    ctrl_resets[i] := CTRL_RESETS;
  end;
  resets_left := NET_RESETS;
end;

-- ================================================================= properties

ruleset i: leaf_t do
  invariant "one fuse packet per request in flight"
    in_flight(i) = (leaf[i].fuse = F_WAIT ? 1 : 0);

  invariant "response presented only to a waiting controller"
    leaf[i].fuse = F_PRESENT -> ctrl[i].request;
end;

ruleset i: leaf_t; c: class_t do
  invariant "leaf credit conserved"
    leaf[i].credit[c] + (hub_buffer[i][c].full ? 1 : 0)
      + up_count(leaf_up[i], c) = 1;
end;

ruleset c: class_t do
  invariant "hub credit conserved"
    hub_credit[c] + up_count(hub_up, c)
      + ((c = 0 & root_buffer.full) ? 1 : 0) = 1;
end;

invariant "merge open only for a broadcast"
  (exists i: leaf_t do hub_pending[i] end | hub_merged) -> (root_busy & root_target = BCAST);

liveness "network can return to quiet"
  quiet();
