-- Packets and ACKs carry the absolute PSN as a ghost. The wire value is
-- (ISN + absolute) mod PSN_SPACE, and every end works on wire values only,
-- then asserts that its reading matches the ghost.

const
  PSN_SPACE: 8;
  ISN: 6;              -- wraps after two packets
  W: 2;                -- window, 2W <= PSN_SPACE
  REORDER: 1;          -- reordering allowance for hole marking
  DUP_RANGE: 4;        -- late-duplicate range behind the expected PSN
  DATA_LIFE: 6;        -- PSN_SPACE - W
  ACK_LIFE: 7;         -- PSN_SPACE - 1
  NMSG: 4;
  MAXLEN: 2;
  MAXP: 8;             -- NMSG * MAXLEN
  CAP_DATA: 2;
  CAP_ACK: 2;
  FENCE_DEPTH: 2;
  RETRY_LIMIT: 1;
  COALESCE: 0;         -- 1 lets any placed packet request an ACK
  BAD_WRITES: 1;       -- 0 leaves out the access error
  FIXED: 0;            -- 1 sends two-packet SEND and WRITE messages in turn
  LATE_COVER: 0;       -- 1 where the sizes let a packet fall behind the window
  LIVE_CHECK: 1;       -- 0 drops the liveness check, which is slow on large runs
  PROGRESS_RUN: 0;     -- 1 stops counting retries so progress is strict
  FIRST_MODE: 0;       -- 0 preempt, 1 wait
  MODES: 2;            -- 1 explores only the first mode
  FIRST_LEN: 0;        -- 1 or 2 fixes the length of the first message
  PROBE: 1;            -- 0 leaves out the tail-loss probe

type
  abs_t: 0..MAXP;
  psn_t: 0..MAXP-1;
  wire_t: 0..PSN_SPACE-1;
  msg_t: 0..NMSG-1;
  count_t: 0..NMSG;
  len_t: 1..MAXLEN;
  kind_t: enum { SEND, WRITE, BAD_WRITE };
  mode_t: enum { PREEMPT, WAIT };
  syn_t: enum { SYN_OK, SYN_RNR, SYN_ACCESS };
  cause_t: enum { NO_ERROR, ACCESS_ERROR, RETRY_ERROR };
  host_t: enum { UNWRITTEN, ISSUED, LANDED };
  done_t: enum { PENDING, RETIRED, FLUSHED };
  sack_t: array [0..W-1] of boolean;      -- bit i names PSN cum + i
  ack_t: record
    cum: abs_t;
    sack: sack_t;
    syn: syn_t;
    nak: psn_t;                           -- refused PSN, NAK only
  end;
  packet_t: record
    psn: psn_t;
    ack_req: boolean;
  end;
  fence_t: record
    psn: psn_t;
    ack_req: boolean;
    exp: abs_t;                           -- gap snapshot at commit
    sack: sack_t;
  end;

var
  -- MESSAGE TABLE, FILLED WHEN A MESSAGE STARTS
  mode: mode_t;
  msg_kind: array [msg_t] of kind_t;
  msg_len: array [msg_t] of len_t;
  msg_first: array [msg_t] of psn_t;
  msg_recv_seq: array [msg_t] of count_t;  -- SEND only

  -- REQUESTER
  s_una: abs_t;
  s_next: abs_t;
  s_started: count_t;                     -- messages begun
  s_sends: count_t;                       -- SEND messages begun
  s_hole: array [psn_t] of boolean;
  s_rtx: array [psn_t] of boolean;
  s_sacked: array [psn_t] of boolean;
  s_high_sack: psn_t;
  s_retired: count_t;
  s_retry: 0..RETRY_LIMIT;
  s_rnr_wait: boolean;
  s_rnr_psn: psn_t;
  s_cause: cause_t;
  s_done: array [msg_t] of done_t;

  -- RESPONDER
  r_exp: abs_t;                           -- gap tracker expected PSN
  r_seen: array [psn_t] of boolean;       -- gap tracker admitted PSNs
  fence: array [0..FENCE_DEPTH-1] of fence_t;
  fence_count: 0..FENCE_DEPTH;
  r_placed: abs_t;
  r_placed_sack: sack_t;
  r_recv_posted: count_t;
  r_recv_seq: count_t;
  r_cqe: array [msg_t] of boolean;
  r_ack_queued: boolean;
  r_nak_queued: boolean;
  r_nak_syn: syn_t;
  r_nak_psn: psn_t;
  host: array [psn_t] of host_t;          -- ghost host memory

  -- LINK
  data_ch: array [0..CAP_DATA-1] of packet_t;
  data_count: 0..CAP_DATA;
  ack_ch: array [0..CAP_ACK-1] of ack_t;
  ack_count: 0..CAP_ACK;

-- ============================================================================
-- HELPERS
-- ============================================================================

function Wire(a: abs_t): wire_t;
begin
  return (ISN + a) % PSN_SPACE;
end;

function Dist(x: wire_t; y: wire_t): wire_t;
begin
  return (x + PSN_SPACE - y) % PSN_SPACE;
end;

function MsgOf(a: psn_t): msg_t;
begin
  for m: msg_t do
    if m < s_started then
      if msg_first[m] <= a & a < msg_first[m] + msg_len[m] then
        return m;
      end;
    end;
  end;
  error "PSN of no message";
  return 0;
end;

function IsLast(a: psn_t): boolean;
var m: msg_t;
begin
  m := MsgOf(a);
  return a = msg_first[m] + msg_len[m] - 1;
end;

function MsgLanded(m: msg_t): boolean;
begin
  for a: psn_t do
    if msg_first[m] <= a & a < msg_first[m] + msg_len[m] then
      if host[a] != LANDED then
        return false;
      end;
    end;
  end;
  return true;
end;

-- Current primary message has sent some but not all of its packets.
function InMessage(): boolean;
begin
  if s_started = 0 then
    return false;
  end;
  return s_next < msg_first[s_started - 1] + msg_len[s_started - 1];
end;

function PrimaryWork(): boolean;
begin
  return InMessage() | s_started < NMSG;
end;

function WindowOpen(): boolean;
begin
  return s_next - s_una < W;
end;

function HasHole(): boolean;
begin
  for p: psn_t do
    if s_hole[p] then
      return true;
    end;
  end;
  return false;
end;

function SenderActive(): boolean;
begin
  return s_cause = NO_ERROR & !s_rnr_wait;
end;

-- Transmit choice. Wait mode lets holes go first at a message boundary, and
-- inside a message only while the window is closed.
function ChooseRetransmit(): boolean;
begin
  if !SenderActive() | !HasHole() then
    return false;
  end;
  if mode = PREEMPT then
    return true;
  end;
  return !(InMessage() & WindowOpen());
end;

function ChoosePrimary(): boolean;
begin
  return SenderActive() & PrimaryWork() & WindowOpen() & !ChooseRetransmit();
end;

function AckKey(x: ack_t): 0..100000;
var key: 0..100000;
begin
  key := x.cum;
  if x.syn = SYN_RNR then
    key := key + 10 * (1 + x.nak);
  elsif x.syn = SYN_ACCESS then
    key := key + 10 * (11 + x.nak);
  end;
  for i: 0..W-1 do
    key := key * 2;
    if x.sack[i] then
      key := key + 1;
    end;
  end;
  return key;
end;

function PacketKey(x: packet_t): 0..2*MAXP;
begin
  if x.ack_req then
    return 2 * x.psn + 1;
  end;
  return 2 * x.psn;
end;

function Done(): boolean;
begin
  return s_cause != NO_ERROR | s_retired = NMSG;
end;

-- ============================================================================
-- LINK
-- ============================================================================

-- Both queues are kept sorted, so a link holding the same packets in another
-- order is the same state.
procedure PutData(a: packet_t);
var i: 0..CAP_DATA;
begin
  assert data_count < CAP_DATA "data link overflow";
  i := data_count;
  while i > 0 & PacketKey(data_ch[i - 1]) > PacketKey(a) do
    data_ch[i] := data_ch[i - 1];
    i := i - 1;
  end;
  data_ch[i] := a;
  data_count := data_count + 1;
end;

procedure TakeData(k: 0..CAP_DATA-1);
var i: 0..CAP_DATA;
begin
  i := k;
  while i + 1 < data_count do
    data_ch[i] := data_ch[i + 1];
    i := i + 1;
  end;
  data_count := data_count - 1;
  undefine data_ch[data_count];
end;

procedure PutAck(x: ack_t);
var i: 0..CAP_ACK;
begin
  assert ack_count < CAP_ACK "ACK link overflow";
  i := ack_count;
  while i > 0 & AckKey(ack_ch[i - 1]) > AckKey(x) do
    ack_ch[i] := ack_ch[i - 1];
    i := i - 1;
  end;
  ack_ch[i] := x;
  ack_count := ack_count + 1;
end;

procedure TakeAck(k: 0..CAP_ACK-1);
var i: 0..CAP_ACK;
begin
  i := k;
  while i + 1 < ack_count do
    ack_ch[i] := ack_ch[i + 1];
    i := i + 1;
  end;
  ack_count := ack_count - 1;
  undefine ack_ch[ack_count];
end;

-- Packet lifetime: a data packet is gone before the sender's next PSN passes
-- it by more than DATA_LIFE, an ACK before it passes the cumulative PSN by
-- more than ACK_LIFE.
procedure ExpireOld();
var k: 0..CAP_ACK;
begin
  while data_count > 0 & s_next - data_ch[0].psn > DATA_LIFE do
    TakeData(0);
  end;
  k := 0;
  while k < ack_count do
    if s_next - ack_ch[k].cum > ACK_LIFE then
      TakeAck(k);
    else
      k := k + 1;
    end;
  end;
end;

-- ============================================================================
-- REQUESTER
-- ============================================================================

procedure EnterError(cause: cause_t);
begin
  s_cause := cause;
  for m: msg_t do
    if m >= s_retired then
      assert s_done[m] = PENDING "descriptor completed twice";
      s_done[m] := FLUSHED;
    end;
  end;
  for p: psn_t do
    s_hole[p] := false;
    s_rtx[p] := false;
    s_sacked[p] := false;
  end;
  undefine s_high_sack;
  s_rnr_wait := false;
  undefine s_rnr_psn;
end;

procedure Transmit(a: psn_t; ack_req: boolean);
var x: packet_t;
begin
  x.psn := a;
  x.ack_req := ack_req;
  PutData(x);
  ExpireOld();
end;

procedure Advance(cum: abs_t);
var m: msg_t;
begin
  if cum > s_una then
    s_retry := 0;
  end;
  s_una := cum;
  for p: psn_t do
    if p < s_una then
      s_hole[p] := false;
      s_rtx[p] := false;
      s_sacked[p] := false;
    end;
  end;
  if !isundefined(s_high_sack) then
    if s_high_sack < s_una then
      undefine s_high_sack;
    end;
  end;
  if !isundefined(s_rnr_psn) then
    if s_rnr_psn < s_una then
      undefine s_rnr_psn;
    end;
  end;

  -- retire in order
  while s_retired < s_started &
        msg_first[s_retired] + msg_len[s_retired] <= s_una do
    m := s_retired;
    assert s_done[m] = PENDING "descriptor retired twice";
    assert MsgLanded(m) "descriptor retired before its bytes landed";
    if msg_kind[m] = SEND then
      assert r_cqe[m] "SEND retired before the receive completion";
    end;
    s_done[m] := RETIRED;
    s_retired := s_retired + 1;
  end;
end;

procedure TakeSack(x: ack_t);
begin
  -- highest selectively acknowledged PSN
  for i: 0..W-1 do
    if i > 0 & x.sack[i] then
      assert x.cum + i < s_next "SACK of an unsent PSN";
      if isundefined(s_high_sack) then
        s_high_sack := x.cum + i;
      elsif s_high_sack < x.cum + i then
        s_high_sack := x.cum + i;
      end;
      s_hole[x.cum + i] := false;
      s_sacked[x.cum + i] := true;
    end;
  end;

  -- hole marking below it
  if !isundefined(s_high_sack) then
    for p: psn_t do
      if s_una <= p & p < s_next then
        if !s_sacked[p] & p + REORDER <= s_high_sack & !s_rtx[p] then
          s_hole[p] := true;
        end;
      end;
    end;
  end;
end;

procedure TakeNak(x: ack_t);
var d: wire_t;
var refused: psn_t;
begin
  d := Dist(Wire(x.nak), Wire(s_una));
  if d < s_next - s_una then
    refused := s_una + d;
    assert refused = x.nak "NAK names a PSN aliased into the window";
    if x.syn = SYN_RNR then
      assert msg_kind[MsgOf(refused)] = SEND "RNR NAK for a packet that is no SEND";
      s_rnr_wait := true;
      s_rnr_psn := refused;
    else
      assert msg_kind[MsgOf(refused)] = BAD_WRITE "access NAK for a valid packet";
      EnterError(ACCESS_ERROR);
    end;
  else
    assert x.nak < s_una "NAK for an unsent PSN";
  end;
end;

procedure TakeAckFrame(x: ack_t);
var d: wire_t;
begin
  d := Dist(Wire(x.cum), Wire(s_una));
  if d <= s_next - s_una then
    assert x.cum = s_una + d "cumulative PSN aliased into the window";
    assert !x.sack[0] "SACK bit 0 set";
    Advance(x.cum);
    TakeSack(x);
    if x.syn != SYN_OK then
      TakeNak(x);
    end;
  else
    assert x.cum < s_una "ACK beyond the next PSN";
  end;
end;

-- ============================================================================
-- RESPONDER
-- ============================================================================

function GapSack(): sack_t;
var s: sack_t;
begin
  for i: 0..W-1 do
    s[i] := i > 0 & r_exp + i < MAXP;
    if s[i] then
      s[i] := r_seen[r_exp + i];
    end;
  end;
  return s;
end;

function AnySack(s: sack_t): boolean;
begin
  for i: 0..W-1 do
    if s[i] then
      return true;
    end;
  end;
  return false;
end;

procedure Refuse(a: psn_t; syn: syn_t);
begin
  -- one NAK slot; a second refusal waits for the sender's timer
  if !r_nak_queued then
    r_nak_queued := true;
    r_nak_syn := syn;
    r_nak_psn := a;
  end;
end;

procedure Admit(a: psn_t; ack_req: boolean);
var m: msg_t;
begin
  m := MsgOf(a);
  assert host[a] = UNWRITTEN "packet placed twice";
  assert !r_cqe[m] "write into a completed buffer";
  host[a] := ISSUED;
  r_seen[a] := true;
  while r_exp < MAXP & r_seen[r_exp] do
    r_exp := r_exp + 1;
  end;
  fence[fence_count].psn := a;
  fence[fence_count].ack_req := ack_req;
  fence[fence_count].exp := r_exp;
  fence[fence_count].sack := GapSack();
  fence_count := fence_count + 1;
end;

procedure Receive(x: packet_t; cached: boolean);
var a: psn_t;
var d: wire_t;
var p: 0..MAXP+PSN_SPACE;
var m: msg_t;
begin
  a := x.psn;
  d := Dist(Wire(a), Wire(r_exp));
  if d < W then
    p := r_exp + d;
    assert p = a "late packet aliased into the window";
    if r_seen[p] then
      assert host[p] != UNWRITTEN "duplicate verdict for a new packet";
      r_ack_queued := true;
    else
      m := MsgOf(p);
      if msg_kind[m] = BAD_WRITE then
        Refuse(p, SYN_ACCESS);
      elsif msg_kind[m] = SEND & (msg_recv_seq[m] >= r_recv_posted | !cached) then
        Refuse(p, SYN_RNR);
      else
        Admit(p, x.ack_req);
      end;
    end;
  elsif PSN_SPACE - d <= DUP_RANGE then
    assert a < r_exp "duplicate verdict for a new packet";
    r_ack_queued := true;
  else
    assert a < r_exp "packet beyond the window";
  end;
end;

-- B response of the oldest fenced packet; only now does the responder
-- record see it.
procedure LeaveFence(coalesce: boolean);
var e: fence_t;
var m: msg_t;
var gap_before: boolean;
begin
  e := fence[0];
  for i: 0..FENCE_DEPTH-1 do
    if i + 1 < fence_count then
      fence[i] := fence[i + 1];
    end;
  end;
  fence_count := fence_count - 1;
  undefine fence[fence_count];
  host[e.psn] := LANDED;

  -- placed view
  assert e.exp >= r_placed "placed PSN moved back";
  for q: psn_t do
    if r_placed <= q & q < e.exp then
      assert host[q] = LANDED "placed PSN ahead of the host writes";
      m := MsgOf(q);
      if IsLast(q) & msg_kind[m] = SEND then
        assert msg_recv_seq[m] = r_recv_seq "receive completion out of order";
        assert MsgLanded(m) "receive completion before its bytes landed";
        assert !r_cqe[m] "receive completion twice";
        r_cqe[m] := true;
        r_recv_seq := r_recv_seq + 1;
      end;
    end;
  end;
  for i: 0..W-1 do
    if i > 0 & e.sack[i] then
      assert host[e.exp + i] = LANDED "placed bitmap ahead of the host writes";
    end;
  end;
  gap_before := AnySack(r_placed_sack);
  r_placed := e.exp;
  r_placed_sack := e.sack;

  -- ACK request
  if e.ack_req | gap_before != AnySack(e.sack) | coalesce then
    r_ack_queued := true;
  end;
end;

-- ============================================================================
-- RULES
-- ============================================================================

ruleset i: 0..MODES-1 do
  startstate "reset"
  begin
    if FIRST_MODE + i = 0 then
      mode := PREEMPT;
    else
      mode := WAIT;
    end;
    undefine msg_kind;
    undefine msg_len;
    undefine msg_first;
    undefine msg_recv_seq;

    s_una := 0;
    s_next := 0;
    s_started := 0;
    s_sends := 0;
    for p: psn_t do
      s_hole[p] := false;
      s_rtx[p] := false;
      s_sacked[p] := false;
      r_seen[p] := false;
      host[p] := UNWRITTEN;
    end;
    undefine s_high_sack;
    s_retired := 0;
    s_retry := 0;
    s_rnr_wait := false;
    undefine s_rnr_psn;
    s_cause := NO_ERROR;
    for m: msg_t do
      s_done[m] := PENDING;
      r_cqe[m] := false;
    end;

    r_exp := 0;
    undefine fence;
    fence_count := 0;
    r_placed := 0;
    for i: 0..W-1 do
      r_placed_sack[i] := false;
    end;
    r_recv_posted := 0;
    r_recv_seq := 0;
    r_ack_queued := false;
    r_nak_queued := false;
    undefine r_nak_syn;
    undefine r_nak_psn;

    undefine data_ch;
    data_count := 0;
    undefine ack_ch;
    ack_count := 0;
  end;
end;

-- REQUESTER RULES

ruleset kind: kind_t; len: len_t do
  rule "send first packet of a message"
    ChoosePrimary() & !InMessage() & data_count < CAP_DATA &
    s_next + len <= MAXP & (kind != BAD_WRITE | BAD_WRITES = 1) &
    (FIXED = 0 | (len = MAXLEN & (kind = SEND) = (s_started % 2 = 0))) &
    (FIRST_LEN = 0 | s_started > 0 | len = FIRST_LEN)
  ==>
  begin
    msg_kind[s_started] := kind;
    msg_len[s_started] := len;
    msg_first[s_started] := s_next;
    if kind = SEND then
      msg_recv_seq[s_started] := s_sends;
      s_sends := s_sends + 1;
    end;
    s_started := s_started + 1;
    s_next := s_next + 1;
    Transmit(s_next - 1, len = 1 | !WindowOpen());
  end;
end;

rule "send next packet of the message"
  ChoosePrimary() & InMessage() & data_count < CAP_DATA
==>
begin
  s_next := s_next + 1;
  Transmit(s_next - 1, !InMessage() | !WindowOpen());
end;

rule "retransmit lowest hole"
  ChooseRetransmit() & data_count < CAP_DATA
==>
var p: psn_t;
begin
  for q := MAXP - 1 to 0 by -1 do
    if s_hole[q] then
      p := q;
    end;
  end;
  s_hole[p] := false;
  s_rtx[p] := true;
  Transmit(p, true);
end;

rule "retransmission timer expires"
  SenderActive() & s_una < s_next
==>
begin
  if s_retry = RETRY_LIMIT then
    EnterError(RETRY_ERROR);
  else
    if PROGRESS_RUN = 0 then
      s_retry := s_retry + 1;
    end;
    for p: psn_t do
      s_rtx[p] := false;
    end;
    s_hole[s_una] := true;

    -- tail past the highest SACK
    for p: psn_t do
      if s_una <= p & p < s_next then
        if isundefined(s_high_sack) then
          s_hole[p] := true;
        elsif s_high_sack < p then
          s_hole[p] := true;
        end;
      end;
    end;
  end;
end;

-- The probe marks N - 1, and una while the highest SACK is above it
function ProbeTop(): boolean;
begin
  return !s_sacked[s_next - 1] & !s_hole[s_next - 1] & !s_rtx[s_next - 1];
end;

function ProbeUna(): boolean;
begin
  if isundefined(s_high_sack) then
    return false;
  end;
  return s_una < s_high_sack & !s_hole[s_una] & !s_rtx[s_una];
end;

-- The probe fires at most once per arming in the design. Letting it fire at
-- any time covers every timing of that one probe.
rule "tail-loss probe fires"
  PROBE = 1 & SenderActive() & s_una < s_next & s_retry = 0 &
  (ProbeTop() | ProbeUna())
==>
begin
  if ProbeUna() then
    s_hole[s_una] := true;
  end;
  if ProbeTop() then
    s_hole[s_next - 1] := true;
  end;
end;

rule "receiver-not-ready delay ends"
  s_cause = NO_ERROR & s_rnr_wait
==>
begin
  s_rnr_wait := false;
  if !isundefined(s_rnr_psn) then
    for p: psn_t do
      if s_rnr_psn <= p & p < s_next & !s_sacked[p] then
        s_hole[p] := true;
        s_rtx[p] := false;
      end;
    end;
  end;
  undefine s_rnr_psn;
end;

-- A delivery that leaves its copy on the link is a duplication.
ruleset k: 0..CAP_ACK-1; keep: boolean do
  rule "requester takes an ACK"
    k < ack_count
  ==>
  var x: ack_t;
  begin
    x := ack_ch[k];
    if !keep then
      TakeAck(k);
    end;
    if s_cause = NO_ERROR then
      TakeAckFrame(x);
    end;
  end;
end;

-- RESPONDER RULES

rule "host posts a receive descriptor"
  r_recv_posted < NMSG
==>
begin
  r_recv_posted := r_recv_posted + 1;
end;

-- An uncached receive descriptor refuses a SEND like a missing one.
ruleset k: 0..CAP_DATA-1; keep: boolean; cached: boolean do
  rule "responder takes a packet"
    k < data_count & fence_count < FENCE_DEPTH
  ==>
  var x: packet_t;
  begin
    x := data_ch[k];
    if !keep then
      TakeData(k);
    end;
    Receive(x, cached);
  end;
end;

ruleset coalesce: 0..COALESCE do
  rule "write response leaves the fence"
    fence_count > 0
  ==>
  begin
    LeaveFence(coalesce = 1);
  end;
end;

rule "responder sends an ACK"
  r_ack_queued & ack_count < CAP_ACK
==>
var x: ack_t;
begin
  for q: psn_t do
    if q < r_placed then
      assert host[q] = LANDED "ACK covers a PSN not landed";
    end;
  end;
  x.cum := r_placed;
  x.sack := r_placed_sack;
  x.syn := SYN_OK;
  undefine x.nak;
  PutAck(x);
  r_ack_queued := false;
end;

rule "responder sends a NAK"
  r_nak_queued & ack_count < CAP_ACK
==>
var x: ack_t;
begin
  x.cum := r_placed;
  x.sack := r_placed_sack;
  x.syn := r_nak_syn;
  x.nak := r_nak_psn;
  PutAck(x);
  r_nak_queued := false;
  undefine r_nak_syn;
  undefine r_nak_psn;
end;

-- LINK RULES

ruleset k: 0..CAP_DATA-1 do
  rule "link loses a packet"
    k < data_count
  ==>
  begin
    TakeData(k);
  end;
end;

ruleset k: 0..CAP_ACK-1 do
  rule "link loses an ACK"
    k < ack_count
  ==>
  begin
    TakeAck(k);
  end;
end;

rule "finished"
  Done()
==>
begin
end;

-- ============================================================================
-- PROPERTIES
-- ============================================================================

invariant "requester window"
  s_una <= s_next & s_next - s_una <= W;

invariant "cumulative never passes the responder"
  s_una <= r_placed & r_placed <= r_exp & r_exp <= s_next;

invariant "retired messages landed"
  forall m: msg_t do
    s_done[m] = RETIRED -> MsgLanded(m)
  end;

liveness "every message completes"
  LIVE_CHECK = 0 | s_retired = NMSG | s_cause = ACCESS_ERROR |
  s_cause = RETRY_ERROR;

cover "wait mode retransmits inside a message"
  (MODES = 1 & FIRST_MODE = 0) |
  mode = WAIT & InMessage() & !WindowOpen() & ChooseRetransmit();

cover "late packet dropped as out of window"
  LATE_COVER = 0 | exists k: 0..CAP_DATA-1 do
    k < data_count & data_ch[k].psn + DUP_RANGE < r_exp
  end;

cover "RNR NAK in flight"
  exists k: 0..CAP_ACK-1 do
    k < ack_count & ack_ch[k].syn = SYN_RNR
  end;
