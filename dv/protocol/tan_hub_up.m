-- =============================================================================
-- tan_hub_up.m : hub up path cycle model with fuse-wait bound
-- =============================================================================

-- ---------------------------------------------------------------- sizes
const
  LEAVES   : 2;
  LEVELS   : 1;                -- hub levels between a leaf and the root
  T        : 3;                -- fuse box access cycles
  LEN_REQ  : 4;                -- FUSE_REQ flits
  LEN_RSP  : 6;                -- REG_RSP flits
  TURN     : 12;               -- last access cycle to the leaf's next handshake, less three

  -- fuse-wait bound in cycles, first flit to the first cycle of the access
  HOP      : LEN_REQ + 2;      -- handshake to whole in the next buffer
  GAP      : 3 + HOP;          -- root pop to the next pop, credit round trip
  PERIOD   : (T + 1 > GAP) ? T + 1 : GAP;
  BOUND    : (LEVELS + 1) * HOP + (LEAVES - 2 + LEVELS) * PERIOD + LEVELS * LEN_RSP;

  SOURCES  : 2 * LEAVES + 1;   -- child buffers, then the merged response

-- ---------------------------------------------------------------- types
type
  port_t   : 0..LEAVES-1;
  class_t  : 0..1;             -- 0 request, 1 response
  index_t  : 0..LEN_RSP-1;
  source_t : 0..SOURCES-1;
  wait_t   : 0..BOUND;
  raise_t  : array [0..LEAVES-1] of boolean;
  host_t   : enum { H_IDLE, H_UNICAST, H_BROADCAST };
  fuse_t   : enum { F_IDLE, F_OFFER, F_SENT, F_TURN };
  reg_t    : enum { R_NONE, R_UNICAST, R_BROADCAST };

  -- one flit on a link or in an input flop
  flit_t : record
    valid : boolean;
    class : class_t;
    index : index_t;
    leaf  : port_t;
    bcast : boolean;
  end;

  leaf_t : record
    fuse    : fuse_t;
    turn    : 0..TURN;
    reg     : reg_t;
    tx      : flit_t;          -- s_up flop
    credit  : array [class_t] of 0..1;
    capture : array [class_t] of boolean;
    last    : class_t;         -- own arbiter, last class sent
    waiting : boolean;
    wait    : wait_t;
  end;

  state_t : record
    leaf        : array [port_t] of leaf_t;

    hub_in      : array [port_t] of flit_t;
    hub_expect  : array [port_t] of index_t;
    hub_whole   : array [port_t] of array [class_t] of boolean;
    hub_bcast   : array [port_t] of boolean;
    hub_pulse   : array [port_t] of array [class_t] of boolean;
    hub_pending : array [port_t] of boolean;
    hub_merged  : boolean;
    hub_req_last : port_t;     -- request round robin, last port granted
    hub_rsp_last : 0..LEAVES;  -- response round robin, LEAVES is the merged one
    hub_was_req  : boolean;    -- last grant was a request
    hub_tx      : flit_t;      -- s_up flop towards the root
    hub_credit  : array [class_t] of 0..1;
    hub_capture : array [class_t] of boolean;

    root_in     : flit_t;
    root_expect : index_t;
    root_req    : boolean;     -- one-entry fuse buffer whole
    root_req_leaf : port_t;
    root_rsp    : boolean;     -- REG_RSP whole, taken at once
    root_rsp_bcast : boolean;
    root_rsp_leaf  : port_t;
    root_pulse  : array [class_t] of boolean;
    server      : 0..T;        -- cycles of the current access left
    server_leaf : port_t;

    host        : host_t;
    host_leaf   : port_t;
  end;

var
  s : state_t;

-- ---------------------------------------------------------------- helpers
function length(c: class_t): index_t;
begin
  if c = 0 then return LEN_REQ - 1; else return LEN_RSP - 1; endif;
end;

function idle_flit(): flit_t;
var f: flit_t;
begin
  undefine f;
  f.valid := false;
  return f;
end;

function first_flit(c: class_t; l: port_t; b: boolean): flit_t;
var f: flit_t;
begin
  undefine f;
  f.valid := true; f.class := c; f.index := 0; f.leaf := l;
  if c = 1 then f.bcast := b; endif;
  return f;
end;

-- the serializer may take a packet: idle or on its last flit
function tx_free(f: flit_t): boolean;
begin
  if !f.valid then return true; endif;
  return f.index = length(f.class);
end;

function next_flit(f: flit_t): flit_t;
var g: flit_t;
begin
  if !f.valid then return f; endif;
  if f.index = length(f.class) then return idle_flit(); endif;
  g := f;
  g.index := f.index + 1;
  return g;
end;

function carries(f: flit_t; c: class_t): boolean;
begin
  if !f.valid then return false; endif;
  return f.class = c;
end;

function source_whole(x: state_t; k: source_t): boolean;
var p: port_t; c: class_t;
begin
  if k = SOURCES - 1 then return x.hub_merged; endif;
  p := k / 2; c := k % 2;
  if !x.hub_whole[p][c] then return false; endif;
  if c = 1 then return !x.hub_bcast[p]; endif;
  return true;
end;

-- ================================================================= one clock cycle

procedure cycle(raise: raise_t; start: 0..LEAVES+1);
var
  n      : state_t;
  req_pick : boolean;
  rsp_pick : boolean;
  req_port : port_t;
  rsp_port : 0..LEAVES;
  k      : 0..LEAVES;
  c      : class_t;
  offer  : array [class_t] of boolean;
  merged : boolean;
begin
  n := s;

  -- credit pulses last one cycle
  for c2: class_t do
    n.root_pulse[c2] := false;
    for p: port_t do n.hub_pulse[p][c2] := false; end;
  end;

  -- ------------------------------------------------------------ root
  n.root_in := s.hub_tx;

  if s.root_in.valid then
    assert s.root_in.index = s.root_expect "packets interleaved at the root";
    if s.root_in.index = length(s.root_in.class) then
      n.root_expect := 0;
      if s.root_in.class = 0 then
        assert !s.root_req "root fuse buffer overrun";
        n.root_req := true;
        n.root_req_leaf := s.root_in.leaf;
      else
        assert !s.root_rsp "root response buffer overrun";
        n.root_rsp := true;
        n.root_rsp_bcast := s.root_in.bcast;
        n.root_rsp_leaf := s.root_in.leaf;
      endif;
    else
      n.root_expect := s.root_in.index + 1;
    endif;
  else
    assert s.root_expect = 0 "packet cut at the root";
  endif;

  -- REG_RSP taken in the first cycle it is whole
  if s.root_rsp then
    if s.root_rsp_bcast then
      assert s.host = H_BROADCAST "merged response without a broadcast";
    else
      assert s.host = H_UNICAST & s.host_leaf = s.root_rsp_leaf "REG_RSP from the wrong leaf";
    endif;
    n.root_rsp := false;
    undefine n.root_rsp_bcast;
    undefine n.root_rsp_leaf;
    n.root_pulse[1] := true;
    n.host := H_IDLE;
    undefine n.host_leaf;
  endif;

  -- fuse server, buffer popped when the access starts
  if s.server > 0 then
    n.server := s.server - 1;
    if s.server = 1 then
      n.leaf[s.server_leaf].fuse := F_TURN;
      n.leaf[s.server_leaf].turn := TURN;
      undefine n.server_leaf;
    endif;
  elsif s.root_req then
    n.root_req := false;
    n.root_pulse[0] := true;
    n.server := T;
    n.server_leaf := s.root_req_leaf;
    undefine n.root_req_leaf;
    n.leaf[s.root_req_leaf].waiting := false;
  endif;

  -- ------------------------------------------------------------ hub to root
  n.hub_tx := next_flit(s.hub_tx);
  for c2: class_t do
    n.hub_capture[c2] := s.root_pulse[c2];
    if s.hub_capture[c2] then
      assert s.hub_credit[c2] = 0 "hub credit above one";
      n.hub_credit[c2] := 1;
    endif;
  end;

  -- One round robin per class, and the classes alternate when both have
  -- a packet, as the hub's arbiter does.
  if tx_free(s.hub_tx) then
    req_pick := false;
    rsp_pick := false;
    if s.hub_credit[0] = 1 then
      for step: 1..LEAVES do
        k := (s.hub_req_last + step) % LEAVES;
        if !req_pick & source_whole(s, 2 * k) then
          req_pick := true;
          req_port := k;
        endif;
      end;
    endif;
    if s.hub_credit[1] = 1 then
      for step: 1..LEAVES + 1 do
        k := (s.hub_rsp_last + step) % (LEAVES + 1);
        if !rsp_pick & ((k = LEAVES & s.hub_merged) | (k < LEAVES & source_whole(s, 2 * k + 1))) then
          rsp_pick := true;
          rsp_port := k;
        endif;
      end;
    endif;
    if rsp_pick & (!req_pick | s.hub_was_req) then
      n.hub_rsp_last := rsp_port;
      n.hub_was_req := false;
      if rsp_port = LEAVES then
        n.hub_tx := first_flit(1, 0, true);
        n.hub_merged := false;
      else
        n.hub_tx := first_flit(1, rsp_port, false);
        n.hub_whole[rsp_port][1] := false;
        n.hub_pulse[rsp_port][1] := true;
      endif;
      n.hub_credit[1] := n.hub_credit[1] - 1;
    elsif req_pick then
      n.hub_req_last := req_port;
      n.hub_was_req := true;
      n.hub_tx := first_flit(0, req_port, false);
      n.hub_whole[req_port][0] := false;
      n.hub_pulse[req_port][0] := true;
      n.hub_credit[0] := n.hub_credit[0] - 1;
    endif;
  endif;

  -- ------------------------------------------------------------ hub child ports
  merged := false;
  for p: port_t do
    n.hub_in[p] := s.leaf[p].tx;

    if s.hub_in[p].valid then
      alias f: s.hub_in[p] do
        assert f.index = s.hub_expect[p] "packets interleaved at the hub";
        if f.index = 0 then
          assert !s.hub_whole[p][f.class] "hub buffer overrun";
        endif;
        if f.index = length(f.class) then
          n.hub_expect[p] := 0;
          n.hub_whole[p][f.class] := true;
          if f.class = 1 then n.hub_bcast[p] := f.bcast; endif;
        else
          n.hub_expect[p] := f.index + 1;
        endif;
      end;
    else
      assert s.hub_expect[p] = 0 "packet cut at the hub";
    endif;

    -- broadcast response merged, buffer popped at once
    if s.hub_whole[p][1] & s.hub_bcast[p] then
      assert s.hub_pending[p] "broadcast response without a broadcast";
      n.hub_whole[p][1] := false;
      n.hub_bcast[p] := false;
      n.hub_pulse[p][1] := true;
      n.hub_pending[p] := false;
      merged := true;
    endif;
  end;
  if merged & !(exists p: port_t do n.hub_pending[p] end) then
    assert !s.hub_merged "merge register overrun";
    n.hub_merged := true;
  endif;

  -- ------------------------------------------------------------ leaves
  for p: port_t do
    alias l: s.leaf[p] do
      alias m: n.leaf[p] do
        m.tx := next_flit(l.tx);
        for c2: class_t do
          m.capture[c2] := s.hub_pulse[p][c2];
          if l.capture[c2] then
            assert l.credit[c2] = 0 "leaf credit above one";
            m.credit[c2] := 1;
          endif;
        end;

        if l.waiting then
          assert l.wait < BOUND "fuse wait bound exceeded";
          m.wait := l.wait + 1;
        endif;

        if l.fuse = F_TURN then
          if l.turn > 0 then m.turn := l.turn - 1; else m.fuse := F_IDLE; undefine m.turn; endif;
        endif;

        if l.fuse = F_IDLE & raise[p] then
          m.fuse := F_OFFER;
        endif;

        -- own arbiter, alternating between the classes
        offer[0] := l.fuse = F_OFFER & l.credit[0] = 1;
        offer[1] := l.reg != R_NONE & l.credit[1] = 1;
        if tx_free(l.tx) & (offer[0] | offer[1]) then
          if offer[0] & offer[1] then c := 1 - l.last;
          elsif offer[0] then c := 0;
          else c := 1;
          endif;
          m.last := c;
          m.credit[c] := m.credit[c] - 1;
          m.tx := first_flit(c, p, l.reg = R_BROADCAST);
          if c = 0 then
            m.fuse := F_SENT;
            m.waiting := true;
            m.wait := 0;
          else
            m.reg := R_NONE;
          endif;
        endif;

        if !m.waiting then undefine m.wait; endif;
      end;
    end;
  end;

  -- ------------------------------------------------------------ host
  if s.host = H_IDLE & start > 0 then
    if start <= LEAVES then
      n.host := H_UNICAST;
      n.host_leaf := start - 1;
      n.leaf[start - 1].reg := R_UNICAST;
    else
      n.host := H_BROADCAST;
      for p: port_t do
        n.hub_pending[p] := true;
        n.leaf[p].reg := R_BROADCAST;
      end;
    endif;
  endif;

  s := n;
end;

-- ================================================================= inputs

ruleset r0: boolean; r1: boolean; start: 0..LEAVES+1 do
  rule "clock"
    (r0 -> s.leaf[0].fuse = F_IDLE) & (r1 -> s.leaf[1].fuse = F_IDLE)
    & (start > 0 -> s.host = H_IDLE)
  ==>
  var raise: raise_t;
  begin
    raise[0] := r0;
    raise[1] := r1;
    cycle(raise, start);
  end;
end;

-- ================================================================= start

startstate
begin
  undefine s;
  for p: port_t do
    s.leaf[p].fuse := F_IDLE;
    s.leaf[p].reg := R_NONE;
    s.leaf[p].tx := idle_flit();
    s.leaf[p].last := 1;
    s.leaf[p].waiting := false;
    s.hub_in[p] := idle_flit();
    s.hub_expect[p] := 0;
    s.hub_bcast[p] := false;
    s.hub_pending[p] := false;
    for c: class_t do
      s.leaf[p].credit[c] := 1;
      s.leaf[p].capture[c] := false;
      s.hub_whole[p][c] := false;
      s.hub_pulse[p][c] := false;
    end;
  end;
  s.hub_merged := false;
  s.hub_req_last := LEAVES - 1;
  s.hub_rsp_last := LEAVES;
  s.hub_was_req := false;
  s.hub_tx := idle_flit();
  s.root_in := idle_flit();
  s.root_expect := 0;
  s.root_req := false;
  s.root_rsp := false;
  s.server := 0;
  s.host := H_IDLE;
  for c: class_t do
    s.hub_credit[c] := 1;
    s.hub_capture[c] := false;
    s.root_pulse[c] := false;
  end;
end;

-- ================================================================= properties

ruleset p: port_t; c: class_t do
  invariant "child link credit conserved"
    s.leaf[p].credit[c] + (s.leaf[p].capture[c] ? 1 : 0) + (s.hub_pulse[p][c] ? 1 : 0)
      + ((carries(s.leaf[p].tx, c) | carries(s.hub_in[p], c) | s.hub_whole[p][c]) ? 1 : 0) = 1;

  liveness "hub buffer drains"
    !s.hub_whole[p][c];
end;

ruleset c: class_t do
  invariant "parent link credit conserved"
    s.hub_credit[c] + (s.hub_capture[c] ? 1 : 0) + (s.root_pulse[c] ? 1 : 0)
      + ((carries(s.hub_tx, c) | carries(s.root_in, c)
          | (c = 0 & s.root_req) | (c = 1 & s.root_rsp)) ? 1 : 0) = 1;
end;

liveness "merged response sent"
  !s.hub_merged;

ruleset p: port_t do
  invariant "fuse request waits only while sent"
    s.leaf[p].waiting -> s.leaf[p].fuse = F_SENT;
end;
