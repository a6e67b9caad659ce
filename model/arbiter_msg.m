-- Feed arbiter ordering rules at message level: headers and verdicts of two
-- lines, standby capture and replay, gap expiry and resynchronisation

const
  NP: 3;                -- packets in a run, sequences 0 .. NP-1
  Q: 3;                 -- descriptors per standby buffer
  MAXF: 1;              -- faults in one run, over both lines
  START_KNOWN: true;    -- start with expected = 0 instead of after reset
  EXPIRE_ANYTIME: false;

type
  seq_t: 0..NP;         -- NP only appears as a corrupted header sequence
  line_t: 0..1;
  qidx_t: 0..Q-1;
  qcnt_t: 0..Q;
  vst_t: enum {V_PEND, V_GOOD};
  desc_t: record
    seq: seq_t;
    st: vst_t;
  end;
  ctx_t: enum {C_IDLE, C_LIVE, C_CAPT, C_DROP};
  fwd_t: enum {F_IDLE, F_LIVE, F_REPLAY};
  mode_t: enum {M_NORMAL, M_RESYNC};

var
  -- lines
  nxt: array[line_t] of seq_t;
  swapped: array[line_t] of boolean;
  inframe: array[line_t] of boolean;
  frBad: array[line_t] of boolean;
  frSeq: array[line_t] of seq_t;
  frReal: array[line_t] of seq_t;
  faults: 0..MAXF;

  -- arbiter
  mode: mode_t;
  expKnown: boolean;
  expSeq: seq_t;
  fwd: fwd_t;
  fwdLine: line_t;
  ctx: array[line_t] of ctx_t;
  q: array[line_t] of array[qidx_t] of desc_t;
  qn: array[line_t] of qcnt_t;

  -- checker
  fwdGood: array[seq_t] of boolean;
  lost: array[seq_t] of boolean;
  delivered: array[seq_t] of boolean;
  started: boolean;
  firstSeq: seq_t;

-- Checker

procedure CheckOrder(s: seq_t);
begin
  assert !fwdGood[s] "packet forwarded twice";
  for t: seq_t do
    if t < s & !(fwdGood[t] | lost[t] | (started & t < firstSeq)) then
      error "packet forwarded ahead of a lower one";
    end;
  end;
end;

procedure EmitStart(s: seq_t);
begin
  if !started then
    started := true;
    firstSeq := s;
  end;
  CheckOrder(s);
end;

procedure EmitEnd(s: seq_t; good: boolean);
begin
  if good then
    CheckOrder(s);
    fwdGood[s] := true;
  end;
end;

procedure EmitLoss(first: seq_t; next: seq_t);
begin
  for t: seq_t do
    if t >= first & t < next then
      assert !fwdGood[t] "forwarded packet declared lost";
      lost[t] := true;
    end;
  end;
end;

-- Standby queues

function HeadIs(l: line_t; s: seq_t): boolean;
begin
  return qn[l] > 0 & q[l][0].seq = s;
end;

procedure PopHead(l: line_t);
begin
  for i: qidx_t do
    if i < Q - 1 then
      q[l][i] := q[l][i + 1];
    end;
  end;
  undefine q[l][Q - 1];
  qn[l] := qn[l] - 1;
end;

procedure DropTail(l: line_t);
begin
  undefine q[l][qn[l] - 1];
  qn[l] := qn[l] - 1;
end;

-- Arbiter: header and verdict of one line

procedure Hdr(l: line_t; s: seq_t);
begin
  if ctx[l] != C_IDLE then
    error "header before the previous verdict";
  end;

  if mode = M_NORMAL & fwd = F_IDLE & expKnown & s = expSeq
     & !HeadIs(0, expSeq) & !HeadIs(1, expSeq) then
    fwd := F_LIVE;
    fwdLine := l;
    ctx[l] := C_LIVE;
    EmitStart(s);
  elsif expKnown & s < expSeq then
    ctx[l] := C_DROP;
  elsif qn[l] > 0 & s <= q[l][qn[l] - 1].seq then
    ctx[l] := C_DROP;
  elsif qn[l] < Q then
    q[l][qn[l]].seq := s;
    q[l][qn[l]].st := V_PEND;
    qn[l] := qn[l] + 1;
    ctx[l] := C_CAPT;
  else
    ctx[l] := C_DROP;
  end;
end;

procedure Vrd(l: line_t; bad: boolean);
begin
  switch ctx[l]
  case C_IDLE:
    error "verdict with no header";
  case C_LIVE:
    if fwd != F_LIVE | fwdLine != l then
      error "live verdict with no live packet";
    end;
    EmitEnd(expSeq, !bad);
    if !bad then
      expSeq := expSeq + 1;
    end;
    fwd := F_IDLE;
    undefine fwdLine;
  case C_CAPT:
    if qn[l] = 0 then
      error "captured verdict with no descriptor";
    end;
    if q[l][qn[l] - 1].st != V_PEND then
      error "captured verdict for a finished descriptor";
    end;
    if fwd = F_REPLAY & fwdLine = l & qn[l] = 1 then
      if bad then
        EmitEnd(q[l][0].seq, false);
        PopHead(l);
        fwd := F_IDLE;
        undefine fwdLine;
      else
        q[l][0].st := V_GOOD;
      end;
    elsif bad then
      DropTail(l);
    else
      q[l][qn[l] - 1].st := V_GOOD;
    end;
  case C_DROP:
  end;
  ctx[l] := C_IDLE;
end;

function GapOpen(): boolean;
begin
  if mode != M_NORMAL | fwd != F_IDLE | !expKnown then
    return false;
  end;
  if HeadIs(0, expSeq) | HeadIs(1, expSeq) then
    return false;
  end;
  for l: line_t do
    if qn[l] > 0 then
      if q[l][0].st = V_GOOD & q[l][0].seq > expSeq then
        return true;
      end;
    end;
  end;
  return false;
end;

function LinesDone(): boolean;
begin
  for l: line_t do
    if inframe[l] | nxt[l] < NP | swapped[l] then
      return false;
    end;
  end;
  return true;
end;

function LowestHead(): line_t;
begin
  if qn[0] = 0 then
    return 1;
  elsif qn[1] = 0 then
    return 0;
  elsif q[1][0].seq < q[0][0].seq then
    return 1;
  else
    return 0;
  end;
end;

function HeadBelow(l: line_t): boolean;
begin
  if !expKnown | qn[l] = 0 then
    return false;
  end;
  return q[l][0].seq < expSeq;
end;

function ReplayDone(): boolean;
begin
  return q[fwdLine][0].st = V_GOOD;
end;

-- Lowest head must not be a duplicate still waiting to be discarded
function ResyncReady(): boolean;
var
  l: line_t;
begin
  if qn[0] = 0 & qn[1] = 0 then
    return false;
  end;
  l := LowestHead();
  if HeadBelow(l) then
    return false;
  end;
  return q[l][0].st = V_GOOD;
end;

-- Line rules

ruleset l: line_t do

  rule "send"
    !inframe[l] & (nxt[l] < NP | swapped[l])
  ==>
  begin
    inframe[l] := true;
    frReal[l] := nxt[l];
    frSeq[l] := nxt[l];
    frBad[l] := false;
    if swapped[l] then
      swapped[l] := false;
      nxt[l] := nxt[l] + 2;
    else
      nxt[l] := nxt[l] + 1;
    end;
    Hdr(l, frSeq[l]);
  end;

  ruleset c: seq_t do
    rule "send bad, header sequence c"
      !inframe[l] & nxt[l] < NP & !swapped[l] & faults < MAXF
    ==>
    begin
      faults := faults + 1;
      inframe[l] := true;
      frReal[l] := nxt[l];
      frSeq[l] := c;
      frBad[l] := true;
      nxt[l] := nxt[l] + 1;
      Hdr(l, c);
    end;
  end;

  rule "lose"
    !inframe[l] & nxt[l] < NP & !swapped[l] & faults < MAXF
  ==>
  begin
    faults := faults + 1;
    nxt[l] := nxt[l] + 1;
  end;

  rule "repeat"
    !inframe[l] & nxt[l] > 0 & !swapped[l] & faults < MAXF
  ==>
  begin
    faults := faults + 1;
    inframe[l] := true;
    frReal[l] := nxt[l] - 1;
    frSeq[l] := nxt[l] - 1;
    frBad[l] := false;
    Hdr(l, frSeq[l]);
  end;

  rule "reorder"
    !inframe[l] & nxt[l] + 1 < NP & !swapped[l] & faults < MAXF
  ==>
  begin
    faults := faults + 1;
    inframe[l] := true;
    frReal[l] := nxt[l] + 1;
    frSeq[l] := nxt[l] + 1;
    frBad[l] := false;
    swapped[l] := true;
    Hdr(l, frSeq[l]);
  end;

  rule "verdict"
    inframe[l]
  ==>
  begin
    if !frBad[l] then
      delivered[frReal[l]] := true;
    end;
    Vrd(l, frBad[l]);
    inframe[l] := false;
    undefine frBad[l];
    undefine frSeq[l];
    undefine frReal[l];
  end;

  -- Arbiter rules per line

  rule "replay start"
    mode = M_NORMAL & fwd = F_IDLE & expKnown & HeadIs(l, expSeq)
    & (l = 0 | !HeadIs(0, expSeq))
  ==>
  begin
    fwd := F_REPLAY;
    fwdLine := l;
    EmitStart(expSeq);
  end;

  rule "discard duplicate head"
    HeadBelow(l) & !(fwd = F_REPLAY & fwdLine = l)
  ==>
  begin
    if ctx[l] = C_CAPT & qn[l] = 1 then
      ctx[l] := C_DROP;
    end;
    PopHead(l);
  end;

end;

-- Arbiter rules

rule "replay end"
  fwd = F_REPLAY & ReplayDone()
==>
begin
  EmitEnd(q[fwdLine][0].seq, true);
  PopHead(fwdLine);
  expSeq := expSeq + 1;
  fwd := F_IDLE;
  undefine fwdLine;
end;

rule "window expires"
  GapOpen() & (EXPIRE_ANYTIME | LinesDone())
==>
begin
  mode := M_RESYNC;
end;

rule "resynchronise"
  mode = M_RESYNC & fwd = F_IDLE & ResyncReady()
==>
var
  l: line_t;
begin
  l := LowestHead();
  if expKnown & q[l][0].seq > expSeq then
    EmitLoss(expSeq, q[l][0].seq);
  end;
  expSeq := q[l][0].seq;
  expKnown := true;
  mode := M_NORMAL;
  fwd := F_REPLAY;
  fwdLine := l;
  EmitStart(expSeq);
end;

rule "finished"
  LinesDone() & fwd = F_IDLE & qn[0] = 0 & qn[1] = 0
==>
begin
  for s: seq_t do
    if expKnown & s < expSeq then
      assert fwdGood[s] | lost[s] | s < firstSeq "packet neither forwarded nor declared lost";
    end;
    if START_KNOWN & MAXF <= 1 & s < NP then
      assert fwdGood[s] "a single fault lost a packet";
    end;
    if delivered[s] & START_KNOWN & MAXF <= 1 then
      assert !lost[s] "a delivered packet was declared lost";
    end;
  end;
end;

invariant "single fault declares nothing lost"
  !(START_KNOWN & MAXF <= 1) | forall s: seq_t do !lost[s] end;

startstate
begin
  for l: line_t do
    nxt[l] := 0;
    swapped[l] := false;
    inframe[l] := false;
    undefine frBad[l];
    undefine frSeq[l];
    undefine frReal[l];
    ctx[l] := C_IDLE;
    qn[l] := 0;
    for i: qidx_t do
      undefine q[l][i];
    end;
  end;
  faults := 0;
  fwd := F_IDLE;
  undefine fwdLine;
  for s: seq_t do
    fwdGood[s] := false;
    lost[s] := false;
    delivered[s] := false;
  end;
  if START_KNOWN then
    mode := M_NORMAL;
    expKnown := true;
    expSeq := 0;
    started := true;
    firstSeq := 0;
  else
    mode := M_RESYNC;
    expKnown := false;
    undefine expSeq;
    started := false;
    undefine firstSeq;
  end;
end;
