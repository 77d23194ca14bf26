-- Record data is reduced to its age: 0 is the latest committed value, 1 the
-- one before it, 2 anything older. A writeback commits when it is accepted
-- and ages every other copy of its record. Configuration records age the
-- same way under configuration writes.

const
  CLIENTS: 2;
  KEYS: 3;             -- records (connection and record type)
  LINES: 2;
  DEPTH: 1;            -- response FIFO entries and credits per client
  MAX_LOCKS: 2;        -- locks client 0 holds or waits for at once
  OTHER_LOCKS: 1;      -- the same for every other client
  ANY_ORDER: 1;        -- client 0 locks in any order, one lock unanswered
  CONFIG: 1;           -- configuration snapshots and writes
  LIVE_CHECK: 1;       -- 0 drops the liveness check, which is slow on large runs

type
  client_t: 0..CLIENTS-1;
  key_t: 0..KEYS-1;
  line_t: 0..LINES-1;
  age_t: 0..2;
  credit_t: 0..DEPTH;
  op_t: enum { SNAP, LOCK, WRITEBACK, RELEASE, CFG_WRITE, CFG_SNAP };
  hold_t: enum { FREE, WAITING, HELD };
  choice_t: 0..6*KEYS;                    -- 0 idle, then op and key
  cfg_choice_t: 0..KEYS;                  -- configuration snapshot key, KEYS for none

  tag_t: record
    valid: boolean;
    key: key_t;
    locked: boolean;
    dirty: boolean;
    age: age_t;                           -- cache data RAM
  end;

  stage_l_t: record
    valid: boolean;
    client: client_t;
    op: op_t;
    key: key_t;
    gen: boolean;
    expect: age_t;                        -- snapshot: age it must return
    woken: boolean;                       -- came from the parking slot
  end;

  stage_r_t: record
    valid: boolean;
    client: client_t;
    op: op_t;
    key: key_t;
    expect: age_t;
    line: line_t;
    fill: boolean;                        -- lock miss, line written in R
    data: age_t;                          -- read data after the bypasses
    evict: boolean;
    evict_key: key_t;
    evict_data: age_t;
    mismatch: boolean;
    granted: boolean;                     -- lock bit taken in L
  end;

  slot_t: record
    valid: boolean;
    key: key_t;
    gen: boolean;
    woken: boolean;
    full: boolean;                        -- parked on a miss with every line locked
  end;

  entry_t: record
    lock: boolean;
    cfg: boolean;                         -- configuration snapshot
    key: key_t;
    mismatch: boolean;
  end;

  -- configuration snapshot pipeline, stage L and stage R
  cfg_stage_t: record
    valid: boolean;
    client: client_t;
    key: key_t;
    expect: age_t;
    data: age_t;                          -- stage R: read data
  end;

var
  tag: array [line_t] of tag_t;
  victim_ptr: line_t;
  sram: array [key_t] of age_t;           -- record SRAM
  gen: array [key_t] of boolean;          -- generation copy of the record pipeline
  cfg: array [key_t] of age_t;            -- configuration SRAM
  cfg_l: cfg_stage_t;
  cfg_r: cfg_stage_t;
  stage_l: stage_l_t;
  stage_r: stage_r_t;
  rr: client_t;
  slot: array [client_t] of slot_t;
  credits: array [client_t] of credit_t;
  fifo: array [client_t] of array [0..DEPTH-1] of entry_t;
  fifo_count: array [client_t] of 0..DEPTH;
  hold: array [client_t] of array [key_t] of hold_t;
  -- answers awaited by each client, in acceptance order
  pend: array [client_t] of array [0..DEPTH-1] of entry_t;

-- ============================================================================
-- CLIENT CHOICES
-- ============================================================================

function ChoiceOp(x: choice_t): op_t;
begin
  switch (x - 1) / KEYS
  case 0: return SNAP;
  case 1, 2: return LOCK;
  case 3: return WRITEBACK;
  case 4: return RELEASE;
  else return CFG_WRITE;
  end;
end;

-- A lock that carries an old generation, as after a create it has not seen.
function ChoiceOld(x: choice_t): boolean;
begin
  return (x - 1) / KEYS = 2;
end;

function ChoiceKey(x: choice_t): key_t;
begin
  return (x - 1) % KEYS;
end;

function LockCount(c: client_t): 0..KEYS;
var n: 0..KEYS;
begin
  n := 0;
  for k: key_t do
    if hold[c][k] != FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Client rules of the store: no second lock of a held record, locks in
-- ascending order, writeback and release only of a held lock. With
-- ANY_ORDER client 0 follows the builder instead: locks in any order, but a
-- new lock only once no lock of its own is unanswered, or in the cycle that
-- the last answer is taken (answered).
function Legal(c: client_t; x: choice_t; answered: boolean): boolean;
var k: key_t;
begin
  if x = 0 then
    return true;
  end;
  k := ChoiceKey(x);
  switch ChoiceOp(x)
  case SNAP:
    return true;
  case CFG_WRITE:
    return CONFIG = 1;
  case LOCK:
    if hold[c][k] != FREE then
      return false;
    end;
    if LockCount(c) >= (c = 0 ? MAX_LOCKS : OTHER_LOCKS) then
      return false;
    end;
    if c = 0 & ANY_ORDER = 1 then
      for j: key_t do
        if hold[c][j] = WAITING & !answered then
          return false;
        end;
      end;
      return true;
    end;
    for j: key_t do
      if hold[c][j] != FREE & j >= k then
        return false;
      end;
    end;
    return true;
  else
    return hold[c][k] = HELD;
  end;
end;

-- ============================================================================
-- HELPERS
-- ============================================================================

function Lookup(k: key_t): 0..LINES;
begin
  for l: line_t do
    if tag[l].valid & tag[l].key = k then
      return l;
    end;
  end;
  return LINES;
end;

function PickVictim(): 0..LINES;
var l: line_t;
begin
  for i: line_t do
    if !tag[i].valid then
      return i;
    end;
  end;
  for i: line_t do
    l := (victim_ptr + i) % LINES;
    if !tag[l].locked then
      return l;
    end;
  end;
  return LINES;
end;

function Older(a: age_t): age_t;
begin
  if a = 2 then
    return 2;
  end;
  return a + 1;
end;

-- A writeback commits at acceptance: every other copy of its record ages.
procedure Commit(k: key_t);
begin
  sram[k] := Older(sram[k]);
  for l: line_t do
    if tag[l].valid & tag[l].key = k then
      tag[l].age := Older(tag[l].age);
    end;
  end;
  if stage_l.valid & stage_l.key = k & stage_l.op = SNAP then
    stage_l.expect := Older(stage_l.expect);
  end;
  if stage_r.valid then
    if stage_r.evict & stage_r.evict_key = k then
      stage_r.evict_data := Older(stage_r.evict_data);
    end;
    if stage_r.key = k & (stage_r.op = SNAP | stage_r.op = LOCK) then
      stage_r.data := Older(stage_r.data);
      if stage_r.op = SNAP then
        stage_r.expect := Older(stage_r.expect);
      end;
    end;
  end;
end;

-- A configuration write commits at acceptance, as a writeback does.
procedure CommitConfig(k: key_t);
begin
  cfg[k] := Older(cfg[k]);
  if cfg_l.valid & cfg_l.key = k then
    cfg_l.expect := Older(cfg_l.expect);
  end;
  if cfg_r.valid & cfg_r.key = k then
    cfg_r.expect := Older(cfg_r.expect);
    cfg_r.data := Older(cfg_r.data);
  end;
end;

procedure WakeSlots(k: key_t);
begin
  for c: client_t do
    if slot[c].valid & (slot[c].key = k | slot[c].full) then
      slot[c].woken := true;
    end;
  end;
end;

-- ============================================================================
-- STAGE R
-- ============================================================================

-- RAM writes of stage R, which stage L sees only through the bypasses
function LineWrite(w: stage_r_t): boolean;
begin
  return w.valid & (w.op = WRITEBACK | (w.op = LOCK & w.fill));
end;

function LineData(w: stage_r_t): age_t;
begin
  if w.op = WRITEBACK then
    return 0;
  end;
  return w.data;
end;

function SramWrite(w: stage_r_t): boolean;
begin
  return w.valid & w.evict;
end;

procedure StageR(var undo: boolean; var undo_key: key_t);
var e: entry_t;
begin
  undo := false;
  if !stage_r.valid then
    return;
  end;

  -- response
  if stage_r.op = SNAP | stage_r.op = LOCK then
    if stage_r.op = SNAP then
      assert stage_r.data = stage_r.expect "snapshot returned stale data";
    elsif !stage_r.mismatch then
      assert stage_r.data = 0 "lock returned stale data";
    end;
    assert fifo_count[stage_r.client] < DEPTH "response FIFO overflow";
    e.lock := stage_r.op = LOCK;
    e.cfg := false;
    e.key := stage_r.key;
    e.mismatch := stage_r.mismatch;
    fifo[stage_r.client][fifo_count[stage_r.client]] := e;
    fifo_count[stage_r.client] := fifo_count[stage_r.client] + 1;
  end;

  if stage_r.op = LOCK & stage_r.granted & stage_r.mismatch then
    undo := true;
    undo_key := stage_r.key;
  end;
end;

procedure ApplyR(w: stage_r_t; undo: boolean; undo_key: key_t);
var l: 0..LINES;
begin
  if LineWrite(w) then
    tag[w.line].age := LineData(w);
  end;
  if SramWrite(w) then
    sram[w.evict_key] := w.evict_data;
  end;
  if w.valid & w.op = CFG_WRITE then
    cfg[w.key] := 0;
  end;
  if undo then
    l := Lookup(undo_key);
    assert l < LINES "undo of a lock with no line";
    tag[l].locked := false;
    WakeSlots(undo_key);
  end;
end;

-- ============================================================================
-- STAGE L
-- ============================================================================

function ReadLine(w: stage_r_t; l: line_t): age_t;
begin
  if LineWrite(w) then
    if w.line = l then
      return LineData(w);
    end;
  end;
  return tag[l].age;
end;

function ReadSram(w: stage_r_t; k: key_t): age_t;
begin
  if SramWrite(w) then
    if w.evict_key = k then
      return w.evict_data;
    end;
  end;
  return sram[k];
end;

procedure Park(c: client_t; k: key_t; g: boolean; full: boolean);
begin
  assert !slot[c].valid "parking slot already taken";
  slot[c].valid := true;
  slot[c].key := k;
  slot[c].gen := g;
  slot[c].woken := false;
  slot[c].full := full;
end;

procedure StageL(w: stage_r_t; undo: boolean; undo_key: key_t);
var l: 0..LINES;
var v: 0..LINES;
var r: stage_r_t;
var x: stage_l_t;
begin
  undefine r;
  r.valid := false;
  x := stage_l;
  if !x.valid then
    stage_r := r;
    return;
  end;

  r.valid := true;
  r.client := x.client;
  r.op := x.op;
  r.key := x.key;
  r.fill := false;
  r.evict := false;
  r.mismatch := false;
  r.granted := false;
  l := Lookup(x.key);

  switch x.op
  case SNAP:
    r.expect := x.expect;
    if l < LINES then
      r.data := ReadLine(w, l);
    else
      r.data := ReadSram(w, x.key);
    end;

  case LOCK:
    r.mismatch := x.gen != gen[x.key];
    if l < LINES then
      if tag[l].locked then
        Park(x.client, x.key, x.gen, false);
        -- the undo in stage R of this cycle frees the record at once
        if undo & undo_key = x.key then
          slot[x.client].woken := true;
        end;
        r.valid := false;
      else
        tag[l].locked := true;
        r.granted := true;
        r.line := l;
        r.data := ReadLine(w, l);
      end;
    else
      v := PickVictim();
      if v = LINES then
        Park(x.client, x.key, x.gen, true);
        if undo then
          slot[x.client].woken := true;
        end;
        r.valid := false;
      else
        if tag[v].valid then
          victim_ptr := (v + 1) % LINES;
          if tag[v].dirty then
            r.evict := true;
            r.evict_key := tag[v].key;
            r.evict_data := ReadLine(w, v);
          end;
        end;
        tag[v].valid := true;
        tag[v].key := x.key;
        tag[v].locked := true;
        tag[v].dirty := false;
        r.granted := true;
        r.fill := true;
        r.line := v;
        r.data := ReadSram(w, x.key);
      end;
    end;

  case CFG_WRITE:
    gen[x.key] := !gen[x.key];

  case WRITEBACK, RELEASE:
    assert l < LINES & tag[l].locked "writeback or release of an unlocked record";
    tag[l].locked := false;
    if x.op = WRITEBACK then
      tag[l].dirty := true;
      r.line := l;
    else
      r.valid := false;
    end;
    WakeSlots(x.key);
  end;

  if !r.valid then
    undefine r;
    r.valid := false;
  end;
  stage_r := r;
end;

-- ============================================================================
-- STAGE A
-- ============================================================================

function ClassOf(c: client_t; x: choice_t): 0..3;
begin
  if x != 0 then
    if ChoiceOp(x) = WRITEBACK | ChoiceOp(x) = RELEASE | ChoiceOp(x) = CFG_WRITE then
      return 1;
    end;
  end;
  if slot[c].valid then
    if slot[c].woken then
      return 2;
    end;
    return 0;
  end;
  if x = 0 | credits[c] = 0 then
    return 0;
  end;
  if stage_l.valid & stage_l.client = c & stage_l.op = LOCK then
    return 0;
  end;
  return 3;
end;

-- ============================================================================
-- CYCLE
-- ============================================================================

-- The rule names two response ports even where there is one client.
function Pending(c: 0..1): boolean;
begin
  if c >= CLIENTS then
    return false;
  end;
  return fifo_count[c] > 0;
end;

-- Client 0's oldest answer is a lock answer.
function LockAnswer(): boolean;
begin
  if fifo_count[0] = 0 then
    return false;
  end;
  return fifo[0][0].lock;
end;

-- One client offers a request at its port in a cycle, and one client may
-- offer a configuration snapshot at its own port (ck < KEYS). A second offer
-- to either pipeline could only lose the arbitration or win it in place of
-- the first, so every outcome of stage A is still reached. Parked locks
-- compete on their own. A writeback or release stands for one at the
-- client's writeback port, so the same client can offer a configuration
-- snapshot beside it.
ruleset offer: client_t; x: choice_t; cc: client_t; ck: cfg_choice_t;
        pop0: boolean; pop1: boolean do
  rule "clock"
    Legal(offer, x, offer = 0 & pop0 & LockAnswer()) &
    (x != 0 | offer = 0) &
    (ck < KEYS -> CONFIG = 1 & !(cc = offer & x != 0 & ChoiceOp(x) != WRITEBACK &
                                  ChoiceOp(x) != RELEASE)) &
    (ck = KEYS -> cc = 0) &
    (!pop0 | Pending(0)) & (!pop1 | Pending(1))
  ==>
  var undo: boolean;
  var undo_key: key_t;
  var w: stage_r_t;
  var choice: array [client_t] of choice_t;
  var pop: array [client_t] of boolean;
  var cls: array [client_t] of 0..3;
  var best: 0..3;
  var winner: 0..CLIENTS;
  var cfg_win: boolean;
  var c: client_t;
  var n: stage_l_t;
  var e: entry_t;
  var f: cfg_stage_t;
  var pushed: 0..CLIENTS;
  begin
    for i: client_t do
      choice[i] := 0;
    end;
    choice[offer] := x;
    for i: client_t do
      pop[i] := i = 0 ? pop0 : pop1;
    end;

    -- stage A decides on the state at the start of the cycle
    best := 0;
    for i: client_t do
      cls[i] := ClassOf(i, choice[i]);
      if cls[i] != 0 & (best = 0 | cls[i] < best) then
        best := cls[i];
      end;
    end;
    winner := CLIENTS;
    if best != 0 then
      for i: client_t do
        c := (rr + i) % CLIENTS;
        if winner = CLIENTS & cls[c] = best then
          winner := c;
        end;
      end;
    end;

    -- The configuration pipeline takes no snapshot while a configuration
    -- write is in stage L, and no client with a parked lock or a lock in
    -- stage L, so answers keep the order of acceptance.
    cfg_win := ck < KEYS & !slot[cc].valid & credits[cc] > 0 &
      !(stage_l.valid & stage_l.client = cc & stage_l.op = LOCK) &
      !(stage_l.valid & stage_l.op = CFG_WRITE);

    -- response ports see the FIFOs as the cycle starts
    for i: client_t do
      if pop[i] then
        e := fifo[i][0];
        assert pend[i][0].lock = e.lock & pend[i][0].cfg = e.cfg & pend[i][0].key = e.key
          "answer out of order";
        for j: 0..DEPTH-1 do
          if j + 1 < fifo_count[i] then
            fifo[i][j] := fifo[i][j + 1];
          end;
          if j + 1 < DEPTH then
            pend[i][j] := pend[i][j + 1];
          end;
        end;
        undefine pend[i][DEPTH - 1];
        fifo_count[i] := fifo_count[i] - 1;
        undefine fifo[i][fifo_count[i]];
        credits[i] := credits[i] + 1;
        if e.lock then
          assert hold[i][e.key] = WAITING "lock response for no request";
          if e.mismatch then
            hold[i][e.key] := FREE;
          else
            hold[i][e.key] := HELD;
          end;
        end;
      end;
    end;

    -- stages R and L
    undefine undo_key;
    w := stage_r;
    pushed := CLIENTS;
    if w.valid & (w.op = SNAP | w.op = LOCK) then
      pushed := w.client;
    end;
    StageR(undo, undo_key);
    StageL(w, undo, undo_key);

    -- configuration stage R pushes its answer, stage L reads the RAM before
    -- this cycle's writes
    if cfg_r.valid then
      assert cfg_r.data = cfg_r.expect "configuration snapshot returned stale data";
      assert pushed != cfg_r.client "two answers pushed for one client";
      assert fifo_count[cfg_r.client] < DEPTH "response FIFO overflow";
      e.lock := false;
      e.cfg := true;
      e.key := cfg_r.key;
      e.mismatch := false;
      fifo[cfg_r.client][fifo_count[cfg_r.client]] := e;
      fifo_count[cfg_r.client] := fifo_count[cfg_r.client] + 1;
    end;
    undefine f;
    f.valid := false;
    if cfg_l.valid then
      assert !(w.valid & w.op = CFG_WRITE) "configuration RAM read and written in one cycle";
      f := cfg_l;
      f.data := cfg[cfg_l.key];
    end;
    cfg_r := f;
    ApplyR(w, undo, undo_key);

    -- acceptance into the configuration pipeline, ahead of a configuration
    -- write accepted in the same cycle
    undefine f;
    f.valid := false;
    if cfg_win then
      f.valid := true;
      f.client := cc;
      f.key := ck;
      f.expect := 0;
      e.lock := false;
      e.cfg := true;
      e.key := ck;
      e.mismatch := false;
      pend[cc][DEPTH - credits[cc]] := e;
      credits[cc] := credits[cc] - 1;
    end;
    cfg_l := f;

    -- acceptance into stage L
    undefine n;
    n.valid := false;
    if winner != CLIENTS then
      c := winner;
      rr := (c + 1) % CLIENTS;
      n.valid := true;
      n.client := c;
      n.woken := best = 2;
      if best = 2 then
        n.op := LOCK;
        n.key := slot[c].key;
        n.gen := slot[c].gen;
        undefine slot[c];
        slot[c].valid := false;
      else
        n.op := ChoiceOp(choice[c]);
        n.key := ChoiceKey(choice[c]);
        e.cfg := false;
        e.key := n.key;
        e.mismatch := false;
        switch n.op
        case SNAP:
          n.expect := 0;
          e.lock := false;
          pend[c][DEPTH - credits[c]] := e;
          credits[c] := credits[c] - 1;
        case LOCK:
          n.gen := gen[n.key] != ChoiceOld(choice[c]);
          e.lock := true;
          pend[c][DEPTH - credits[c]] := e;
          credits[c] := credits[c] - 1;
          hold[c][n.key] := WAITING;
        case WRITEBACK:
          Commit(n.key);
          hold[c][n.key] := FREE;
        case CFG_WRITE:
          CommitConfig(n.key);
        else
          hold[c][n.key] := FREE;
        end;
      end;
    end;
    stage_l := n;

  end;
end;

startstate "reset"
begin
  for l: line_t do
    undefine tag[l];
    tag[l].valid := false;
    tag[l].locked := false;
  end;
  victim_ptr := 0;
  for k: key_t do
    sram[k] := 0;
    gen[k] := false;
    cfg[k] := 0;
  end;
  undefine cfg_l;
  cfg_l.valid := false;
  undefine cfg_r;
  cfg_r.valid := false;

  undefine stage_l;
  stage_l.valid := false;
  undefine stage_r;
  stage_r.valid := false;
  rr := 0;
  for c: client_t do
    undefine slot[c];
    slot[c].valid := false;
    credits[c] := DEPTH;
    undefine fifo[c];
    undefine pend[c];
    fifo_count[c] := 0;
    for k: key_t do
      hold[c][k] := FREE;
    end;
  end;
end;

-- ============================================================================
-- PROPERTIES
-- ============================================================================

-- Lock bits and owners match one for one: a granted lock in stage R, a lock
-- response in a FIFO, or a held lock.
function Owners(k: key_t): 0..CLIENTS*(DEPTH+1)+1;
var n: 0..CLIENTS*(DEPTH+1)+1;
begin
  n := 0;
  if stage_l.valid then
    if (stage_l.op = WRITEBACK | stage_l.op = RELEASE) & stage_l.key = k then
      n := n + 1;
    end;
  end;
  if stage_r.valid then
    if stage_r.op = LOCK & stage_r.key = k & stage_r.granted then
      n := n + 1;
    end;
  end;
  for c: client_t do
    if hold[c][k] = HELD then
      n := n + 1;
    end;
    for j: 0..DEPTH-1 do
      if j < fifo_count[c] then
        if fifo[c][j].lock & fifo[c][j].key = k & !fifo[c][j].mismatch then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

invariant "one owner per lock"
  forall k: key_t do
    Owners(k) = (Lookup(k) < LINES ? (tag[Lookup(k)].locked ? 1 : 0) : 0)
  end;

invariant "one line per record"
  forall l: line_t do
    forall m: line_t do
      (l != m & tag[l].valid & tag[m].valid) -> tag[l].key != tag[m].key
    end
  end;

invariant "clean line matches its record"
  forall l: line_t do
    (tag[l].valid & !tag[l].dirty & !tag[l].locked) -> tag[l].age = sram[tag[l].key]
  end;

invariant "a record out of the cache is current in its SRAM"
  forall k: key_t do
    (Lookup(k) = LINES & !(stage_r.valid & stage_r.evict & stage_r.evict_key = k))
      -> sram[k] = 0
  end;

invariant "credits count the outstanding requests"
  forall c: client_t do
    credits[c] + fifo_count[c] +
    (stage_l.valid & stage_l.client = c & (stage_l.op = SNAP | stage_l.op = LOCK) ? 1 : 0) +
    (stage_r.valid & stage_r.client = c & (stage_r.op = SNAP | stage_r.op = LOCK) ? 1 : 0) +
    (cfg_l.valid & cfg_l.client = c ? 1 : 0) + (cfg_r.valid & cfg_r.client = c ? 1 : 0) +
    (slot[c].valid ? 1 : 0) = DEPTH
  end;

invariant "configuration SRAM current once its write has landed"
  forall k: key_t do
    !(stage_l.valid & stage_l.op = CFG_WRITE & stage_l.key = k) &
    !(stage_r.valid & stage_r.op = CFG_WRITE & stage_r.key = k) -> cfg[k] = 0
  end;

liveness "every lock and request drains"
  LIVE_CHECK = 0 |
  forall c: client_t do
    !slot[c].valid & fifo_count[c] = 0 &
    forall k: key_t do hold[c][k] = FREE end
  end &
  !stage_l.valid & !stage_r.valid & !cfg_l.valid & !cfg_r.valid;

cover "parked lock answered by the writeback bypass"
  stage_r.valid & stage_r.op = WRITEBACK & stage_l.valid & stage_l.op = LOCK &
  stage_l.key = stage_r.key;

-- Where the sizes cannot evict a record, or cannot lock every line while a
-- lock waits, the cover points that need it are trivially true.
cover "lock parked on a full cache"
  KEYS <= LINES | MAX_LOCKS + (CLIENTS - 1) * OTHER_LOCKS <= LINES |
  exists c: client_t do slot[c].valid & slot[c].full end;

cover "undo of a mismatched lock"
  stage_r.valid & stage_r.granted & stage_r.mismatch;

cover "configuration snapshot beside a record request"
  CONFIG = 0 | cfg_l.valid & stage_l.valid & stage_l.op != CFG_WRITE;

cover "configuration snapshot accepted with a write of its record"
  CONFIG = 0 | cfg_r.valid & stage_r.valid & stage_r.op = CFG_WRITE & cfg_r.key = stage_r.key;

cover "dirty eviction"
  KEYS <= LINES | stage_r.valid & stage_r.evict;
