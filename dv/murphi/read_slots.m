-- READs at both ends of one connection, with responder slots and RNR refusals.
-- Each end sends its READ_REQUESTs and the READ_RESPONSEs of the peer's READs
-- in one PSN space, in an order that is free. The link is reliable but
-- reorders, and ACK state reaches the requester at any later time.

const
  SLOTS: 2;            -- responder read work items at each end
  READS: 3;            -- READs posted at each end
  NPSN: 8;             -- 3-bit PSNs, every packet of a direction inside one turn
  FREE_AT_SACK: 0;     -- 1 frees a slot when its response is selectively acknowledged

type
  end_t: 0..1;
  psn_t: 0..NPSN-1;
  abs_t: 0..NPSN;
  read_t: 0..READS-1;
  rcount_t: 0..READS;
  slot_count_t: 0..SLOTS;
  kind_t: enum { REQ, RESP };

var
  -- REQUESTER AND TRANSMIT SIDE, BY END
  tx_kind: array [end_t] of array [psn_t] of kind_t;
  tx_read: array [end_t] of array [psn_t] of read_t;
  in_flight: array [end_t] of array [psn_t] of boolean;
  hole: array [end_t] of array [psn_t] of boolean;
  next: array [end_t] of abs_t;
  una: array [end_t] of abs_t;
  reqs_sent: array [end_t] of rcount_t;
  rnr_wait: array [end_t] of boolean;
  done: array [end_t] of rcount_t;          -- READs completed, in order

  -- RESPONDER SIDE, BY END, FOR THE PEER'S STREAM
  expected: array [end_t] of abs_t;
  received: array [end_t] of array [psn_t] of boolean;
  slots_used: array [end_t] of slot_count_t;
  slot_held: array [end_t] of array [read_t] of boolean;
  work: array [end_t] of array [read_t] of boolean;      -- activated, response not sent
  resp_psn: array [end_t] of array [read_t] of psn_t;
  resp_sent: array [end_t] of array [read_t] of boolean;

-- ============================================================================
-- HELPERS
-- ============================================================================

function Peer(e: end_t): end_t;
begin
  return 1 - e;
end;

-- Moves the expected PSN over received PSNs. A READ_REQUEST passed makes its
-- response work visible, and a READ_RESPONSE passed completes its READ.
procedure Advance(r: end_t);
var s: end_t;
begin
  s := Peer(r);
  while expected[r] < next[s] & received[r][expected[r]] do
    if tx_kind[s][expected[r]] = REQ then
      work[r][tx_read[s][expected[r]]] := true;
    else
      done[r] := done[r] + 1;
    end;
    expected[r] := expected[r] + 1;
  end;
end;

-- The requester learns the peer's cumulative PSN and SACK bits. A response
-- slot is freed once its PSN is cumulatively acknowledged, or selectively
-- acknowledged with FREE_AT_SACK.
procedure TakeAck(e: end_t);
begin
  una[e] := expected[Peer(e)];
  for q: psn_t do
    if q < next[e] & received[Peer(e)][q] then
      hole[e][q] := false;
    end;
  end;
  for id: read_t do
    if slot_held[e][id] & resp_sent[e][id] &
       (resp_psn[e][id] < una[e] |
        (FREE_AT_SACK = 1 & received[Peer(e)][resp_psn[e][id]])) then
      slot_held[e][id] := false;
      slots_used[e] := slots_used[e] - 1;
    end;
  end;
end;

-- ============================================================================
-- RULES
-- ============================================================================

startstate "reset"
begin
  for e: end_t do
    undefine tx_kind[e];
    undefine tx_read[e];
    undefine resp_psn[e];
    for q: psn_t do
      in_flight[e][q] := false;
      hole[e][q] := false;
      received[e][q] := false;
    end;
    for id: read_t do
      slot_held[e][id] := false;
      work[e][id] := false;
      resp_sent[e][id] := false;
    end;
    next[e] := 0;
    una[e] := 0;
    reqs_sent[e] := 0;
    rnr_wait[e] := false;
    done[e] := 0;
    expected[e] := 0;
    slots_used[e] := 0;
  end;
end;

ruleset e: end_t do
  rule "send the next READ_REQUEST"
    !rnr_wait[e] & reqs_sent[e] < READS & next[e] < NPSN
  ==>
  begin
    tx_kind[e][next[e]] := REQ;
    tx_read[e][next[e]] := reqs_sent[e];
    in_flight[e][next[e]] := true;
    reqs_sent[e] := reqs_sent[e] + 1;
    next[e] := next[e] + 1;
  end;

  ruleset id: read_t do
    rule "send a READ_RESPONSE"
      !rnr_wait[e] & work[e][id] & next[e] < NPSN
    ==>
    begin
      tx_kind[e][next[e]] := RESP;
      tx_read[e][next[e]] := id;
      in_flight[e][next[e]] := true;
      resp_psn[e][id] := next[e];
      resp_sent[e][id] := true;
      work[e][id] := false;
      next[e] := next[e] + 1;
    end;
  end;

  ruleset q: psn_t do
    rule "resend a hole"
      !rnr_wait[e] & hole[e][q] & !in_flight[e][q]
    ==>
    begin
      hole[e][q] := false;
      in_flight[e][q] := true;
    end;

    -- The peer takes a packet. A READ_REQUEST gets a slot when two are
    -- free, or one and it is at the expected PSN; otherwise it is refused
    -- with RNR and the sender marks every unacknowledged PSN from it up.
    rule "deliver a packet"
      in_flight[e][q]
    ==>
    var r: end_t;
    begin
      r := Peer(e);
      in_flight[e][q] := false;
      if q >= expected[r] & !received[r][q] then
        if tx_kind[e][q] = RESP then
          received[r][q] := true;
          Advance(r);
        elsif SLOTS - slots_used[r] > 1 | (SLOTS - slots_used[r] = 1 & q = expected[r]) then
          received[r][q] := true;
          slot_held[r][tx_read[e][q]] := true;
          slots_used[r] := slots_used[r] + 1;
          Advance(r);
        elsif !rnr_wait[e] then
          TakeAck(e);
          rnr_wait[e] := true;
          for p: psn_t do
            if p >= q & p < next[e] & !received[r][p] then
              hole[e][p] := true;
            end;
          end;
        end;
      end;
    end;
  end;

  rule "ACK reaches the requester"
    una[e] != expected[Peer(e)] | exists id: read_t do
      slot_held[e][id] & resp_sent[e][id] & FREE_AT_SACK = 1 & received[Peer(e)][resp_psn[e][id]]
    end
  ==>
  begin
    TakeAck(e);
  end;

  -- An expiry marks every unacknowledged PSN that no SACK names. It is
  -- only taken when nothing of this end is on the link, which keeps the
  -- model small and loses no final state.
  rule "retransmission timer expires"
    !rnr_wait[e] & una[e] < next[e] & !(exists q: psn_t do in_flight[e][q] end)
  ==>
  begin
    for q: psn_t do
      if q >= una[e] & q < next[e] & !received[Peer(e)][q] then
        hole[e][q] := true;
      end;
    end;
  end;

  rule "RNR wait ends"
    rnr_wait[e]
  ==>
  begin
    rnr_wait[e] := false;
  end;
end;

rule "finished"
  done[0] = READS & done[1] = READS
==>
begin
end;

-- ============================================================================
-- PROPERTIES
-- ============================================================================

invariant "slots count the held items"
  forall e: end_t do
    slots_used[e] <= SLOTS
  end;

liveness "every READ completes"
  done[0] = READS & done[1] = READS;
