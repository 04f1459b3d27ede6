-- =============================================================================
-- scr_coherence.m : scrub engine data coherence, cycle model
-- =============================================================================

-- ---------------------------------------------------------------- sizes
const
  HARD_ROW      : 1;
  HARD_MUX      : 1;
  C0_MUX        : 0;           -- word of the column held by spare column 0
  KIND          : 0;           -- preferred spare kind, 0 row, 1 column
  SPARE_FLAW    : 0;           -- 1 lets a spare fail its test
  STEAL         : 2;
  RESETS        : 1;
  SOFTS         : 1;
  SOFT_SITE     : 12;          -- the one site a soft error may hit, 12 any
  HARDS         : 1;
  RAW_LAT       : 3;
  ECC_LAT       : 6;
  LOW_MAX       : 0;           -- longest run of ready-low cycles, 0 off
  STALL         : 0;           -- cycles a repair may go without progress, 0 off
  LIVE          : 1;           -- 0 skips the liveness checks, which dominate large runs

  -- rule switches, 1 is the rule as this model fixes it
  FIX_BYPASS    : 1;           -- fix also sees the snoop in the cycle of the ecc result
  QUEUE_EARLY   : 1;           -- mirror hold when the queue is full at the end of the cycle
  WINDOW_WAIT   : 1;           -- window drained no earlier than its second cycle
  SHADOW_CANCEL : 1;           -- a cancelled copy write leaves the crossing shadow alone
  MIRROR_YIELD  : 1;           -- a pending step access follows every mirror access
  RMW_WBACK     : 1;           -- a fix write-back to the row cancels a read-modify-write
  FULL_DRAIN    : 0;           -- 1 adds the full-queue hold of the engine as built

  EVENTS        : 18;

-- ---------------------------------------------------------------- types
type
  row_t    : 0..1;
  mux_t    : 0..1;
  word_t   : 0..3;
  spare_t  : 0..1;
  bit_t    : enum { B_BULK, B_C0, B_CH };
  class_t  : enum { CLEAN, CORRECTED, UNCORR };
  phase_t  : enum { P_IDLE, P_CAPTURE, P_DECIDE, P_TEST, P_COPY, P_WINDOW, P_STROBE, P_CHECK };
  slot_st  : enum { S_WBACK, S_REREAD, S_WAIT };
  step_t   : enum { T_ISSUE, T_WAIT, T_WRITE, T_CROSS, T_DONE };
  rstep_t  : enum { RD1, GAP, WR0, RD2, WR1, RD3 };
  owner_t  : enum { O_TEST, O_COPY, O_MIRROR };
  act_t    : enum { A_NONE, A_RMW, A_MIRROR_WORD, A_MIRROR_CROSS, A_COPY_READ,
                    A_COPY_WRITE, A_COPY_CROSS, A_TEST_ROW, A_CHECK_READ, A_KEEP };

  -- Data is kept as freshness. A cell is fresh when it holds the last
  -- functional write of its word, and stale for older data or a test
  -- pattern. A functional write makes the word's live cells fresh and every
  -- other copy of the word stale.
  cell_t : record
    fresh : boolean;
    soft  : boolean;           -- one flipped bit
  end;

  decode_t : record
    cls   : class_t;
    fresh : boolean;
    bit   : bit_t;
  end;

  -- scrub read or reread on its way to the ecc result
  pipe_t : record
    valid  : boolean;
    reread : boolean;
    addr   : word_t;
    cls    : class_t;
    bit    : bit_t;
    fresh  : boolean;
    dirty  : boolean;
  end;

  slot_t : record
    state : slot_st;
    addr  : word_t;
    bit   : bit_t;
    fresh : boolean;
  end;

  rmw_t : record
    on    : boolean;
    owner : owner_t;
    row   : row_t;
    step  : rstep_t;
    wait  : 0..RAW_LAT;
    keep  : cell_t;            -- spare column 0 cell as first read
    data  : boolean;           -- bit for spare column 1
    retry : boolean;
  end;

  entry_t : record
    index : 0..1;              -- word of the row, or row of the column
    fresh : boolean;
  end;

  state_t : record
    -- macro
    main      : array [row_t] of array [mux_t] of cell_t;
    srow      : array [mux_t] of cell_t;
    scol      : array [spare_t] of array [row_t] of cell_t;
    xcell     : array [spare_t] of cell_t;
    row_en    : boolean;
    col_en    : boolean;
    hard      : boolean;

    -- port and budgets
    ready     : boolean;
    low       : 0..LOW_MAX;
    softs     : 0..SOFTS;
    hards     : 0..HARDS;
    resets    : 0..RESETS;

    -- scrub and fix
    scrub_on  : boolean;
    repair_on : boolean;
    starve    : 0..STEAL;
    walk      : word_t;
    pipe      : array [1..ECC_LAT] of pipe_t;
    slots     : 0..2;
    slot      : array [0..1] of slot_t;

    -- repair and migration
    phase     : phase_t;
    kind      : 0..1;
    row_bad   : boolean;
    col_bad   : boolean;
    rot_done  : boolean;
    strobe    : boolean;
    pos       : 0..3;
    step      : step_t;
    wait      : 0..ECC_LAT;
    data      : boolean;
    cancel    : boolean;
    fail      : boolean;
    shadow    : boolean;
    rmw       : rmw_t;
    queue     : 0..2;
    entry     : array [0..1] of entry_t;
    cross     : boolean;
    yield     : boolean;
    held      : boolean;       -- mig_hold was asserted in the last cycle
    drain     : boolean;       -- full-queue episode
    gave      : boolean;       -- the step had its access in the episode
    stall     : 0..STALL;
  end;

var
  s : state_t;

-- ---------------------------------------------------------------- macro
function word_of(r: row_t; m: mux_t): word_t;
begin
  return r * 2 + m;
end;

function on_spare_row(x: state_t; r: row_t): boolean;
begin
  return x.row_en & r = HARD_ROW;
end;

-- spare-column cell j of row r, or the crossing cell when the row is repaired
function get_cell(x: state_t; j: spare_t; r: row_t): cell_t;
begin
  if on_spare_row(x, r) then return x.xcell[j]; endif;
  return x.scol[j][r];
end;

procedure set_cell(var x: state_t; j: spare_t; r: row_t; c: cell_t);
begin
  if on_spare_row(x, r) then x.xcell[j] := c; else x.scol[j][r] := c; endif;
end;

function clean(f: boolean): cell_t;
var c: cell_t;
begin
  c.fresh := f;
  c.soft := false;
  return c;
end;

-- A cell whose freshness differs from the bulk, or that is flipped, is one
-- wrong bit of the word.
function wrong(c: cell_t; base: cell_t): boolean;
begin
  return c.soft != (c.fresh != base.fresh);
end;

-- word (r, m) as a normal read returns it, decoded
function compose(x: state_t; r: row_t; m: mux_t): decode_t;
var
  base : cell_t;
  errs : 0..3;
  bit  : bit_t;
  d    : decode_t;
begin
  if on_spare_row(x, r) then base := x.srow[m]; else base := x.main[r][m]; endif;
  errs := 0;
  bit := B_BULK;
  if base.soft then errs := errs + 1; endif;
  if m = C0_MUX then
    if wrong(get_cell(x, 0, r), base) then errs := errs + 1; bit := B_C0; endif;
  endif;
  if m = HARD_MUX then
    if x.col_en then
      if wrong(get_cell(x, 1, r), base) then errs := errs + 1; bit := B_CH; endif;
    elsif x.hard & r = HARD_ROW & !on_spare_row(x, r) then
      errs := errs + 1;
      bit := B_CH;
    endif;
  endif;

  undefine d;
  d.fresh := base.fresh;
  if errs = 0 then
    d.cls := CLEAN;
  elsif errs = 1 then
    d.cls := CORRECTED;
    d.bit := bit;
  else
    d.cls := UNCORR;
  endif;
  return d;
end;

-- live cells of word k all hold its last write, flips aside
function live_fresh(x: state_t; k: word_t): boolean;
var r: row_t; m: mux_t; c: cell_t;
begin
  r := k / 2;
  m := k % 2;
  if on_spare_row(x, r) then c := x.srow[m]; else c := x.main[r][m]; endif;
  if !c.fresh then return false; endif;
  if m = C0_MUX then
    c := get_cell(x, 0, r);
    if !c.fresh then return false; endif;
  endif;
  if m = HARD_MUX & x.col_en then
    c := get_cell(x, 1, r);
    if !c.fresh then return false; endif;
  endif;
  return true;
end;

function decodes(x: state_t; k: word_t): boolean;
var d: decode_t;
begin
  d := compose(x, k / 2, k % 2);
  return d.cls != UNCORR & d.fresh;
end;

-- normal write through the repair
procedure write_word(var x: state_t; r: row_t; m: mux_t; f: boolean);
begin
  if on_spare_row(x, r) then x.srow[m] := clean(f); else x.main[r][m] := clean(f); endif;
  if m = C0_MUX then set_cell(x, 0, r, clean(f)); endif;
  if m = HARD_MUX & x.col_en then set_cell(x, 1, r, clean(f)); endif;
end;

-- The word whose data a soft-error site holds. Sites 0 to 3 are main words,
-- 4 to 7 spare-column cells, 8 and 9 spare-row words, 10 and 11 crossing cells.
function soft_word(k: 0..11): word_t;
begin
  if k < 4 then return k; endif;
  if k < 6 then return word_of(k - 4, C0_MUX); endif;
  if k < 8 then return word_of(k - 6, HARD_MUX); endif;
  if k < 10 then return word_of(HARD_ROW, k - 8); endif;
  if k = 10 then return word_of(HARD_ROW, C0_MUX); endif;
  return word_of(HARD_ROW, HARD_MUX);
end;

procedure flip(var x: state_t; k: 0..11);
begin
  if k < 4 then
    x.main[k / 2][k % 2].soft := true;
  elsif k < 8 then
    x.scol[(k - 4) / 2][(k - 4) % 2].soft := true;
  elsif k < 10 then
    x.srow[k - 8].soft := true;
  else
    x.xcell[k - 10].soft := true;
  endif;
end;

-- ---------------------------------------------------------------- engine
function idle_pipe(): pipe_t;
var p: pipe_t;
begin
  undefine p;
  p.valid := false;
  return p;
end;

function idle_rmw(): rmw_t;
var w: rmw_t;
begin
  undefine w;
  w.on := false;
  return w;
end;

function fresh_rmw(owner: owner_t; r: row_t; f: boolean): rmw_t;
var w: rmw_t;
begin
  undefine w;
  w.on := true;
  w.owner := owner;
  w.row := r;
  w.step := RD1;
  w.retry := false;
  if owner != O_TEST then w.data := f; endif;
  return w;
end;

function restart(w: rmw_t): rmw_t;
var v: rmw_t;
begin
  if w.owner = O_TEST then v := fresh_rmw(O_TEST, w.row, false);
  else v := fresh_rmw(w.owner, w.row, w.data);
  endif;
  v.retry := true;
  return v;
end;

function copy_done(x: state_t): boolean;
begin
  if x.kind = 0 then return x.pos = 3; endif;
  return x.pos = 2;
end;

-- access of the test, copy or check step, mirror aside
function step_action(x: state_t): act_t;
begin
  switch x.phase
  case P_TEST:
    if x.kind = 0 & x.pos < 3 then return A_TEST_ROW; endif;
    if x.kind = 1 & x.pos < 2 then return A_RMW; endif;
  case P_COPY:
    if x.step = T_ISSUE then return A_COPY_READ; endif;
    if x.step = T_WRITE & !x.cancel then
      if x.kind = 0 then return A_COPY_WRITE; endif;
      return A_RMW;
    endif;
    if x.step = T_CROSS then return A_COPY_CROSS; endif;
  case P_CHECK:
    if x.step = T_ISSUE then return A_CHECK_READ; endif;
  else
  endswitch;
  return A_NONE;
end;

-- Mirror entries go first, except that a pending step access follows every
-- mirror access.
function mirror_turn(x: state_t): boolean;
begin
  if x.queue = 0 then return false; endif;
  if FULL_DRAIN = 1 & x.held then return true; endif;
  if MIRROR_YIELD = 1 & x.yield then return step_action(x) = A_NONE; endif;
  return true;
end;

-- read-modify-write that runs this cycle, started at once when due
function current_rmw(x: state_t): rmw_t;
begin
  if x.rmw.on then return x.rmw; endif;
  if x.cross | x.phase = P_IDLE | x.phase = P_CAPTURE | x.phase = P_DECIDE | x.phase = P_STROBE then
    return idle_rmw();
  endif;
  if mirror_turn(x) then
    if x.kind = 1 then return fresh_rmw(O_MIRROR, x.entry[0].index, x.entry[0].fresh); endif;
    return idle_rmw();
  endif;
  if step_action(x) = A_RMW then
    if x.phase = P_TEST then return fresh_rmw(O_TEST, x.pos, false); endif;
    return fresh_rmw(O_COPY, x.pos, x.data);
  endif;
  return idle_rmw();
end;

function mig_action(x: state_t): act_t;
var w: rmw_t;
begin
  if x.phase = P_IDLE | x.phase = P_CAPTURE | x.phase = P_DECIDE | x.phase = P_STROBE then
    return A_NONE;
  endif;
  w := current_rmw(x);
  if w.on then
    if w.step = GAP then return A_NONE; endif;
    return A_RMW;
  endif;
  if x.cross then return A_MIRROR_CROSS; endif;
  if mirror_turn(x) then return A_MIRROR_WORD; endif;

  -- A held cycle with nothing to do is kept by a discarded read, so that
  -- no write-back reaches the port while ready is held low.
  if FULL_DRAIN = 1 & x.held & step_action(x) = A_NONE then return A_KEEP; endif;
  return step_action(x);
end;

-- oldest fix slot that needs an access, 2 for none
function fix_pick(x: state_t): 0..2;
begin
  for i: 0..1 do
    if i < x.slots then
      if x.slot[i].state != S_WAIT then return i; endif;
    endif;
  end;
  return 2;
end;

procedure engine_reset(var x: state_t);
begin
  x.ready := true;
  x.scrub_on := false;
  x.repair_on := false;
  x.starve := 0;
  x.walk := 0;
  for k: 1..ECC_LAT do x.pipe[k] := idle_pipe(); end;
  x.slots := 0;
  undefine x.slot;
  x.phase := P_IDLE;
  undefine x.kind;
  x.row_bad := false;
  x.col_bad := false;
  x.strobe := false;
  undefine x.rot_done;
  undefine x.pos;
  undefine x.step;
  undefine x.wait;
  undefine x.data;
  undefine x.cancel;
  undefine x.fail;
  undefine x.shadow;
  x.rmw := idle_rmw();
  x.queue := 0;
  undefine x.entry;
  x.cross := false;
  x.yield := false;
  x.held := false;
  x.drain := false;
  x.gave := false;
  if STALL > 0 then x.stall := 0; endif;
end;

-- Every copy of word k that the engine holds becomes older than the
-- functional write taken in this cycle.
procedure stale(var x: state_t; k: word_t);
var r: row_t; m: mux_t;
begin
  r := k / 2;
  m := k % 2;
  for i: 1..ECC_LAT do
    if x.pipe[i].valid then
      if !x.pipe[i].reread & x.pipe[i].addr = k then x.pipe[i].fresh := false; endif;
    endif;
  end;
  for i: 0..1 do
    if i < x.slots then
      if x.slot[i].addr = k then x.slot[i].fresh := false; endif;
    endif;
  end;
  for i: 0..1 do
    if i < x.queue then
      if (x.kind = 0 & r = HARD_ROW & x.entry[i].index = m)
         | (x.kind = 1 & m = HARD_MUX & x.entry[i].index = r) then
        x.entry[i].fresh := false;
      endif;
    endif;
  end;
  if x.phase = P_COPY then
    if x.step = T_WAIT | x.step = T_WRITE then
      if (x.kind = 0 & r = HARD_ROW & m = x.pos) | (x.kind = 1 & m = HARD_MUX & r = x.pos) then
        x.data := false;
      endif;
    endif;
  endif;
  if (x.phase = P_COPY | x.phase = P_WINDOW) & x.kind = 0 & k = word_of(HARD_ROW, C0_MUX) then
    x.shadow := false;
  endif;
  -- cells that no longer serve the word
  if !x.row_en then
    if r = HARD_ROW then
      x.srow[m].fresh := false;
      if m = C0_MUX then x.xcell[0].fresh := false; endif;
      if m = HARD_MUX then x.xcell[1].fresh := false; endif;
    endif;
  elsif r = HARD_ROW then
    x.main[r][m].fresh := false;
  endif;
  if !x.col_en & m = HARD_MUX & !on_spare_row(x, r) then
    x.scol[1][r].fresh := false;
  endif;
end;

procedure stale_rmw(var w: rmw_t; k: word_t);
begin
  if w.on & w.row = k / 2 then
    if w.step != RD1 & k % 2 = C0_MUX then w.keep.fresh := false; endif;
    if w.owner != O_TEST & k % 2 = HARD_MUX then w.data := false; endif;
  endif;
end;

-- ================================================================= one clock cycle

procedure cycle(fn: 0..5; ev: 0..EVENTS);
var
  n        : state_t;
  reset    : boolean;
  take     : boolean;
  fwrite   : boolean;
  faddr    : word_t;
  frow     : row_t;
  fmux     : mux_t;
  act      : act_t;
  w        : rmw_t;
  fix      : 0..2;
  walk_req : boolean;
  valid    : boolean;
  granted  : boolean;
  src      : 0..3;
  d        : decode_t;
  c        : cell_t;
  steal    : boolean;
  hold     : boolean;
  enq      : boolean;
  deq      : boolean;
  progress : boolean;
  hit      : boolean;
  kept     : 0..2;
  line     : boolean;
  gap      : boolean;
  ran      : boolean;
  skip     : boolean;
begin
  n := s;
  reset := ev = 14;
  progress := false;

  -- ------------------------------------------------------------ functional port
  take := fn > 0;
  fwrite := fn >= 2;
  if fwrite then faddr := fn - 2; else faddr := word_of(HARD_ROW, HARD_MUX); endif;
  frow := faddr / 2;
  fmux := faddr % 2;

  -- ------------------------------------------------------------ engine requests
  if reset then
    act := A_NONE;
    fix := 2;
    walk_req := false;
    w := s.rmw;
  else
    act := mig_action(s);
    w := current_rmw(s);
    fix := fix_pick(s);
    walk_req := s.scrub_on & s.slots < 2;
  endif;
  valid := act != A_NONE | fix < 2 | walk_req;
  granted := valid & !take;
  if !granted then src := 0;
  elsif act != A_NONE then src := 1;
  elsif fix < 2 then src := 2;
  else src := 3;
  endif;
  gap := w.on & w.step = GAP;
  ran := s.rmw.on | (src = 1 & act = A_RMW);

  -- ------------------------------------------------------------ macro access
  -- a read of any word may be taken, so every word is checked
  if take & !fwrite then
    for k: word_t do
      assert decodes(s, k) "functional read misses the last write";
    end;
  endif;
  if fwrite then
    stale(n, faddr);
    write_word(n, frow, fmux, true);
  endif;

  -- walk read
  n.pipe[1] := idle_pipe();
  if src = 3 then
    d := compose(s, s.walk / 2, s.walk % 2);
    if d.cls = CORRECTED then
      n.pipe[1].valid := true;
      n.pipe[1].reread := false;
      n.pipe[1].addr := s.walk;
      n.pipe[1].bit := d.bit;
      n.pipe[1].fresh := d.fresh;
      n.pipe[1].dirty := false;
    endif;
    n.walk := (s.walk + 1) % 4;
  endif;

  -- fix write-back or reread
  if src = 2 then
    alias sl: s.slot[fix] do
      if sl.state = S_WBACK then
        assert sl.fresh "write-back undoes a functional write";
        write_word(n, sl.addr / 2, sl.addr % 2, sl.fresh);
        n.slot[fix].state := S_REREAD;
      else
        d := compose(s, sl.addr / 2, sl.addr % 2);
        n.pipe[1].valid := true;
        n.pipe[1].reread := true;
        n.pipe[1].addr := sl.addr;
        n.pipe[1].cls := d.cls;
        if d.cls = CORRECTED then n.pipe[1].bit := d.bit; endif;
        n.slot[fix].state := S_WAIT;
      endif;
    end;
  endif;

  -- migration access
  if src = 1 then
    switch act
    case A_RMW:
      switch w.step
      case RD1:
        w.keep := get_cell(s, 0, w.row);
        w.step := GAP;
        w.wait := RAW_LAT - 1;
      case WR0, WR1:
        c := get_cell(s, 0, w.row);
        assert w.keep = c | (w.keep.fresh & !w.keep.soft)
          "read-modify-write undoes a write to spare column 0";
        set_cell(n, 0, w.row, w.keep);
        if w.step = WR0 then
          set_cell(n, 1, w.row, clean(false));
          w.step := RD2;
        elsif w.owner = O_TEST then
          set_cell(n, 1, w.row, clean(false));
          w.step := RD3;
        else
          set_cell(n, 1, w.row, clean(w.data));
          w.on := false;
        endif;
      case RD2, RD3:
        c := get_cell(s, 1, w.row);
        if c.soft then n.fail := true; endif;
        if w.step = RD2 then w.step := WR1; else w.on := false; endif;
      else
        error "read-modify-write access in its gap";
      endswitch;
    case A_MIRROR_WORD:
      n.srow[s.entry[0].index] := clean(s.entry[0].fresh);
      if s.entry[0].index = C0_MUX then
        n.shadow := s.entry[0].fresh;
        n.cross := true;
      endif;
    case A_MIRROR_CROSS:
      n.xcell[0] := clean(s.shadow);
      n.cross := false;
    case A_COPY_READ:
      if s.kind = 0 then d := compose(s, HARD_ROW, s.pos); else d := compose(s, s.pos, HARD_MUX); endif;
      assert d.cls != UNCORR "copy read uncorrectable";
      n.data := d.fresh;
      n.cancel := false;
      n.step := T_WAIT;
      n.wait := ECC_LAT;
      progress := true;
    case A_COPY_WRITE:
      n.srow[s.pos] := clean(s.data);
    case A_COPY_CROSS:
      n.xcell[0] := clean(s.shadow);
      n.pos := 3;
      n.step := T_DONE;
      progress := true;
    case A_TEST_ROW:
      if s.pos < 2 then
        n.srow[s.pos] := clean(false);
      else
        n.xcell[0] := clean(false);
        n.xcell[1] := clean(false);
        n.step := T_WAIT;
        n.wait := RAW_LAT;
      endif;
      n.pos := s.pos + 1;
      progress := true;
    case A_CHECK_READ:
      n.step := T_WAIT;
      n.wait := ECC_LAT;
      progress := true;
    else
    endswitch;
  endif;

  -- ------------------------------------------------------------ events
  if ev >= 1 & ev <= 12 then
    flip(n, ev - 1);
    n.softs := s.softs - 1;
  endif;
  if ev = 13 then
    n.hard := true;
    n.hards := s.hards - 1;
  endif;
  if ev = 15 then
    n.scrub_on := true;
    n.repair_on := true;
  endif;

  -- ------------------------------------------------------------ ecc pipeline and tracker
  for k: 2..ECC_LAT do
    n.pipe[k] := s.pipe[k - 1];
    if s.pipe[k - 1].valid & fwrite then
      if !s.pipe[k - 1].reread & s.pipe[k - 1].addr = faddr then
        n.pipe[k].dirty := true;
        n.pipe[k].fresh := false;
      endif;
    endif;
  end;

  -- fix slots, snoop cancels first
  kept := 0;
  for i: 0..1 do
    if i < s.slots then
      hit := false;
      if fwrite & n.slot[i].addr = faddr then hit := n.slot[i].state != S_WAIT; endif;
      if !hit then
        n.slot[kept] := n.slot[i];
        kept := kept + 1;
      endif;
    endif;
  end;

  -- ecc result of a scrub read or reread
  if s.pipe[ECC_LAT].valid then
    alias p: s.pipe[ECC_LAT] do
      if p.reread then
        hit := false;
        for i: 0..1 do
          if !hit & i < kept then
            if n.slot[i].state = S_WAIT then
              hit := true;
              if p.cls = CORRECTED then
                if p.bit = n.slot[i].bit then
                  assert s.hard & p.addr = word_of(HARD_ROW, HARD_MUX) & p.bit = B_CH
                    "hard cell reported where none is";
                  if s.repair_on & s.phase = P_IDLE then n.phase := P_CAPTURE; endif;
                endif;
              endif;
              if i = 0 & kept = 2 then n.slot[0] := n.slot[1]; endif;
              kept := kept - 1;
            endif;
          endif;
        end;
        assert hit "reread result without a slot";
      else
        hit := p.dirty;
        if FIX_BYPASS = 1 & fwrite & faddr = p.addr then hit := true; endif;
        if !hit & kept < 2 then
          n.slot[kept].state := S_WBACK;
          n.slot[kept].addr := p.addr;
          n.slot[kept].bit := p.bit;
          n.slot[kept].fresh := p.fresh & !(fwrite & faddr = p.addr);
          kept := kept + 1;
        endif;
      endif;
    end;
  endif;
  n.slots := kept;
  for i: 0..1 do
    if i >= kept then undefine n.slot[i]; endif;
  end;

  -- ------------------------------------------------------------ migration
  -- read-modify-write gap, cancel and retry
  if gap then
    if w.wait = 1 then
      if w.owner = O_TEST then w.step := WR0; else w.step := WR1; endif;
      undefine w.wait;
    else
      w.wait := w.wait - 1;
    endif;
  endif;
  if s.rmw.on then
    if s.rmw.step != RD1 then
      if fwrite & frow = w.row then
        if w.owner = O_COPY & fmux = HARD_MUX then
          w.on := false;
        else
          w := restart(w);
        endif;
      elsif RMW_WBACK = 1 & src = 2 then
        if s.slot[fix].state = S_WBACK & s.slot[fix].addr / 2 = w.row then
          w := restart(w);
        endif;
      endif;
    endif;
  endif;
  if w.on then
    if w.step != RD1 | w.retry then
      n.rmw := w;
      if fwrite then stale_rmw(n.rmw, faddr); endif;
    else
      n.rmw := idle_rmw();
    endif;
  else
    n.rmw := idle_rmw();
  endif;

  -- end of a read-modify-write
  deq := src = 1 & act = A_MIRROR_WORD;
  if ran & !w.on then
    switch w.owner
    case O_TEST:
      n.pos := w.row + 1;
      if w.row = 1 then
        n.step := T_WAIT;
        n.wait := RAW_LAT;
      endif;
      progress := true;
    case O_COPY:
      n.pos := w.row + 1;
      if w.row = 1 then n.step := T_DONE; else n.step := T_ISSUE; endif;
      undefine n.data;
      undefine n.cancel;
      progress := true;
    case O_MIRROR:
      deq := true;
    endswitch;
  elsif ran & w.owner != O_MIRROR & !w.retry then
    progress := true;
  endif;

  -- mirror queue
  line := s.phase = P_COPY | s.phase = P_WINDOW | s.phase = P_STROBE;
  enq := false;
  if line & fwrite then
    if s.kind = 0 then enq := frow = HARD_ROW; else enq := fmux = HARD_MUX; endif;
  endif;
  if deq then
    n.entry[0] := n.entry[1];
    n.queue := s.queue - 1;
  endif;
  if enq then
    assert n.queue < 2 "mirror queue overflow";
    if s.kind = 0 then n.entry[n.queue].index := fmux; else n.entry[n.queue].index := frow; endif;
    n.entry[n.queue].fresh := true;
    n.queue := n.queue + 1;
  endif;
  for i: 0..1 do
    if i >= n.queue then undefine n.entry[i]; endif;
  end;

  -- turn between mirror and step accesses
  if src = 1 then
    if act = A_MIRROR_WORD | (act = A_RMW & w.owner = O_MIRROR & !s.rmw.on) then
      n.yield := true;
    elsif act != A_MIRROR_CROSS & !(act = A_RMW & w.owner = O_MIRROR) then
      n.yield := false;
    endif;
  endif;

  -- copy of one word: cancel, wait, write
  if s.phase = P_COPY then
    if s.step = T_WAIT | s.step = T_WRITE then
      if s.kind = 0 then
        hit := fwrite & frow = HARD_ROW & fmux = s.pos;
      else
        hit := fwrite & frow = s.pos & fmux = HARD_MUX;
      endif;
      if hit & !(ran & w.owner = O_COPY) then n.cancel := true; endif;

      skip := false;
      if s.step = T_WAIT then
        progress := true;
        if s.wait = 1 then
          n.step := T_WRITE;
          undefine n.wait;
          if s.kind = 0 & s.pos = C0_MUX & !(SHADOW_CANCEL = 1 & n.cancel) then
            n.shadow := n.data;
          endif;
          skip := n.cancel;
        else
          n.wait := s.wait - 1;
        endif;
      elsif !(ran & w.owner = O_COPY) then
        skip := n.cancel | (src = 1 & act = A_COPY_WRITE);
      endif;

      -- cancelled write skipped because the mirror carries newer data
      if skip then
        progress := true;
        n.pos := s.pos + 1;
        undefine n.data;
        undefine n.cancel;
        if s.pos = 1 then
          if s.kind = 0 then n.step := T_CROSS; else n.step := T_DONE; endif;
        else
          n.step := T_ISSUE;
        endif;
      endif;
    endif;
  endif;

  -- ------------------------------------------------------------ allocation
  switch s.phase
  case P_CAPTURE:
    if ev = 16 then n.phase := P_DECIDE; endif;
  case P_DECIDE:
    progress := true;
    if KIND = 0 & !s.row_bad & !s.row_en then n.kind := 0;
    elsif KIND = 1 & !s.col_bad & !s.col_en then n.kind := 1;
    elsif !s.row_bad & !s.row_en then n.kind := 0;
    elsif !s.col_bad & !s.col_en then n.kind := 1;
    else
      n.phase := P_IDLE;
    endif;
    if n.phase = P_DECIDE then
      n.phase := P_TEST;
      n.pos := 0;
      n.step := T_ISSUE;
      n.fail := false;
    endif;
  case P_TEST:
    if ev = 18 then n.fail := true; endif;
    if s.step = T_WAIT then
      progress := true;
      if s.wait = 1 then
        undefine n.wait;
        if n.fail then
          if s.kind = 0 then n.row_bad := true; else n.col_bad := true; endif;
          n.phase := P_DECIDE;
          undefine n.pos;
          undefine n.step;
        else
          n.phase := P_COPY;
          n.pos := 0;
          n.step := T_ISSUE;
          n.rot_done := false;
          if s.kind = 0 then n.shadow := false; endif;
        endif;
        undefine n.fail;
      else
        n.wait := s.wait - 1;
      endif;
    endif;
  case P_COPY:
    if ev = 17 then n.rot_done := true; endif;
    if copy_done(s) & s.rot_done then
      n.phase := P_WINDOW;
      n.pos := 0;
      undefine n.step;
      undefine n.rot_done;
      progress := true;
    endif;
  case P_WINDOW:
    n.pos := 1;
    if s.queue = 0 & !s.rmw.on & !s.cross & (WINDOW_WAIT = 0 | s.pos = 1) then
      n.strobe := true;
      n.phase := P_STROBE;
      progress := true;
    endif;
  case P_STROBE:
    progress := true;
    n.strobe := false;
    if s.kind = 0 then
      n.row_en := true;
      for m: mux_t do
        assert n.srow[m].fresh "spare row misses the last data";
      end;
      assert n.xcell[0].fresh "crossing cell misses the last data";
    else
      n.col_en := true;
      for r: row_t do
        c := get_cell(n, 1, r);
        assert c.fresh "spare column misses the last data";
      end;
    endif;
    assert !(n.row_en & n.col_en) "second repair";
    assert s.queue = 0 "mirror entry left at the update";
    n.phase := P_CHECK;
    n.pos := 0;
    n.step := T_ISSUE;
    undefine n.shadow;
  case P_CHECK:
    if s.step = T_WAIT then
      progress := true;
      if s.wait = 1 then
        n.phase := P_IDLE;
      else
        n.wait := s.wait - 1;
      endif;
    endif;
  else
  endswitch;
  if n.phase = P_IDLE | n.phase = P_CAPTURE then
    undefine n.kind;
    undefine n.rot_done;
    undefine n.pos;
    undefine n.step;
    undefine n.wait;
    undefine n.data;
    undefine n.cancel;
    undefine n.fail;
    undefine n.shadow;
  endif;

  -- ------------------------------------------------------------ guard and ready
  steal := false;
  n.starve := 0;
  if STEAL > 0 & valid & !granted then
    if s.starve + 1 = STEAL then steal := true; else n.starve := s.starve + 1; endif;
  endif;

  if FULL_DRAIN = 1 then
    if s.drain & src = 1 & act != A_MIRROR_WORD & act != A_MIRROR_CROSS & act != A_KEEP then
      if act != A_RMW | w.owner != O_MIRROR then n.gave := true; endif;
    endif;
    if s.drain & s.queue = 0 & !s.cross & !s.rmw.on & (s.gave | step_action(s) = A_NONE) then
      n.drain := false;
      n.gave := false;
    endif;
    if n.queue = 2 & !s.drain then
      n.drain := true;
      n.gave := false;
    endif;
  endif;

  if QUEUE_EARLY = 1 then hold := n.queue = 2; else hold := s.queue = 2; endif;
  hold := hold | n.drain;
  if n.rmw.on then hold := hold | n.rmw.retry; endif;
  hold := hold | s.phase = P_WINDOW;
  n.ready := !(hold | steal);
  if FULL_DRAIN = 1 then n.held := hold; endif;

  if LOW_MAX > 0 then
    n.low := 0;
    if !s.ready then
      assert s.low < LOW_MAX "ready low too long";
      n.low := s.low + 1;
    endif;
  endif;

  if STALL > 0 then
    n.stall := 0;
    if !(progress | s.phase = P_IDLE | s.phase = P_CAPTURE) then
      if !(s.phase = P_COPY & copy_done(s) & !s.rot_done) then
        assert s.stall < STALL "repair makes no progress";
        n.stall := s.stall + 1;
      endif;
    endif;
  endif;

  -- ------------------------------------------------------------ engine reset
  if reset then
    engine_reset(n);
    n.resets := s.resets - 1;
  endif;

  s := n;
end;

-- ================================================================= inputs

-- fn: 0 idle, 1 read, 2 to 5 write of a word.
-- ev: 0 none, 1 to 12 soft error site, 13 hard cell, 14 engine reset,
-- 15 scrub and repair enabled, 16 capture ends, 17 write rotation ends,
-- 18 the spare under test has a flaw.
ruleset fn: 0..5; ev: 0..EVENTS do
  rule "clock"
    (fn = 0 | s.ready)
    & (ev >= 1 & ev <= 12 -> s.softs > 0 & soft_word(ev - 1) != word_of(HARD_ROW, HARD_MUX)
                           & (SOFT_SITE = 12 | SOFT_SITE = ev - 1))
    & (ev = 13 -> s.hards > 0)
    & (ev = 14 -> s.resets > 0)
    & (ev = 15 -> !s.scrub_on & s.phase = P_IDLE)
    & (ev = 16 -> s.phase = P_CAPTURE)
    & (ev = 17 -> s.phase = P_COPY & !s.rot_done)
    & (ev = 18 -> SPARE_FLAW = 1 & s.phase = P_TEST & !s.fail)
  ==>
  begin
    cycle(fn, ev);
  end;
end;

-- ================================================================= start

startstate
begin
  undefine s;
  for r: row_t do
    for m: mux_t do
      s.main[r][m] := clean(true);
    end;
    s.scol[0][r] := clean(true);
    s.scol[1][r] := clean(false);
  end;
  for m: mux_t do
    s.srow[m] := clean(false);
  end;
  for j: spare_t do
    s.xcell[j] := clean(false);
  end;
  s.row_en := false;
  s.col_en := false;
  s.hard := false;

  if LOW_MAX > 0 then s.low := 0; endif;
  s.softs := SOFTS;
  s.hards := HARDS;
  s.resets := RESETS;
  engine_reset(s);
  s.scrub_on := true;
  s.repair_on := true;
end;

-- ================================================================= properties

ruleset k: word_t do
  invariant "every word decodes to its last write"
    decodes(s, k);

  invariant "every live cell holds the last write"
    live_fresh(s, k);
end;

liveness "repair ends"
  LIVE = 0 | s.phase = P_IDLE;

liveness "hard cell repaired"
  LIVE = 0 | !s.hard | s.row_en | s.col_en | (s.row_bad & s.col_bad);
