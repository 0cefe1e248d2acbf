const
  NSET: 2;
  NLPS: 2;
  NTRK: 3;
  NCMP: 1;
  VECTOR_CORRECTION: true;
  PORT_RULE: true;

type
  Set: scalarset(NSET);
  Index: scalarset(NLPS);
  Ver: 0..1;
  Trk: scalarset(NTRK);
  Cmp: scalarset(NCMP);
    Depth: 2..5;

  Line: record
    set: Set;
    index: Index;
  end;

  TrkState: enum { T_FREE, T_QUEUED, T_PIPE, T_ACTIVE, T_WAIT };

  Tracker: record
    st: TrkState;
    line: Line;
    notice: boolean;
    lock: boolean;
    head: boolean;
    tail: boolean;
    next: Trk;
    compack: boolean;
  end;

  Completion: record
    valid: boolean;
    line: Line;
    tail: boolean;
    next: Trk;
    compack: boolean;
  end;

  IssueReg: record
    valid: boolean;
    trk: Trk;
  end;

  Stage: record
    valid: boolean;
    trk: Trk;
    hazard: boolean;
    vtrk: array[Trk] of boolean;
    vcmp: array[Cmp] of boolean;
    ver: Ver;
  end;

    Dispatch: record
    valid: boolean;
    trk: Trk;
  end;

  Posted: record
    valid: boolean;
    set: Set;
    ver: Ver;
  end;

var
  trk: array[Trk] of Tracker;
  cmp: array[Cmp] of Completion;
  d1: IssueReg;
    stage: array[Depth] of Stage;
  d6: Dispatch;
  slot: Posted;
  ram: array[Set] of Ver;
  dir: array[Set] of Ver;

-- helpers

function SameLine(a: Line; b: Line): boolean;
begin
  return a.set = b.set & a.index = b.index;
end;

function InD6(t: Trk): boolean;
begin
  return d6.valid & d6.trk = t;
end;

function Searched(d: Depth): boolean;
begin
  return stage[d].valid & !stage[d].hazard & !trk[stage[d].trk].head;
end;

function Held(d: Depth): boolean;
begin
  return exists t: Trk do stage[d].vtrk[t] & t != stage[d].trk endexists
    | exists c: Cmp do stage[d].vcmp[c] endexists;
end;

function HeadAtD5(): boolean;
begin
  return stage[5].valid & !stage[5].hazard
    & (trk[stage[5].trk].head | !Held(5));
end;

procedure FreeTracker(t: Trk);
begin
  undefine trk[t];
  trk[t].st := T_FREE;
end;

procedure FreeCompletion(c: Cmp);
begin
  undefine cmp[c];
  cmp[c].valid := false;
end;

procedure Wake(t: Trk);
begin
  assert trk[t].st = T_WAIT & trk[t].lock & !trk[t].head "woken entry is not waiting";
  trk[t].head := true;
  trk[t].st := T_QUEUED;
end;

-- search vector correction

procedure CorrectRelease(t: Trk);
begin
  if VECTOR_CORRECTION then
    for d: Depth do
      if Searched(d) then stage[d].vtrk[t] := false; endif;
    endfor;
  endif;
end;

procedure CorrectMove(t: Trk; c: Cmp);
begin
  if VECTOR_CORRECTION then
    for d: Depth do
      if Searched(d) then
        stage[d].vcmp[c] := stage[d].vtrk[t];
        stage[d].vtrk[t] := false;
      endif;
    endfor;
  endif;
end;

procedure CorrectCompletion(c: Cmp);
begin
  if VECTOR_CORRECTION then
    for d: Depth do
      if Searched(d) then stage[d].vcmp[c] := false; endif;
    endfor;
  endif;
end;

-- d5 lock result

procedure Link(t: Trk; d: Depth);
var
  linked: boolean;
begin
  for u: Trk do
    if stage[d].vtrk[u] & u != t then
      assert trk[u].st != T_FREE & trk[u].lock & SameLine(trk[u].line, trk[t].line) "chained behind a freed or reused entry";
    endif;
  endfor;
  for c: Cmp do
    if stage[d].vcmp[c] then
      assert cmp[c].valid & SameLine(cmp[c].line, trk[t].line) "chained behind a freed or reused entry";
    endif;
  endfor;

  trk[t].lock := true;
  trk[t].head := false;
  trk[t].st := T_WAIT;
  linked := false;

  -- notices directly behind the head
  if trk[t].notice then
    for u: Trk do
      if stage[d].vtrk[u] & u != t & trk[u].head then
        linked := true;
        trk[t].tail := trk[u].tail;
        if !trk[u].tail then trk[t].next := trk[u].next; endif;
        trk[u].tail := false;
        trk[u].next := t;
      endif;
    endfor;
    for c: Cmp do
      if stage[d].vcmp[c] then
        linked := true;
        trk[t].tail := cmp[c].tail;
        if !cmp[c].tail then trk[t].next := cmp[c].next; endif;
        cmp[c].tail := false;
        cmp[c].next := t;
      endif;
    endfor;

  -- requests at the tail
  else
    trk[t].tail := true;
    for u: Trk do
      if stage[d].vtrk[u] & u != t & trk[u].tail then
        linked := true;
        trk[u].tail := false;
        trk[u].next := t;
      endif;
    endfor;
    for c: Cmp do
      if stage[d].vcmp[c] & cmp[c].tail then
        linked := true;
        cmp[c].tail := false;
        cmp[c].next := t;
      endif;
    endfor;
  endif;

  assert linked "chained behind a freed or reused entry";
end;

-- one clock edge

procedure Clock(squeeze: boolean);
var
  set1: Set;
  replay1: boolean;
  lookup: boolean;
    t: Trk;
  s: Set;
  next2: Stage;
  next6: Dispatch;
  write: boolean;
  wver: Ver;
begin
  -- d1 set hazard and port
  lookup := false;
  undefine next2;
  next2.valid := false;
  if d1.valid then
    t := d1.trk;
    set1 := trk[t].line.set;
        replay1 := exists d: Depth do
        stage[d].valid & trk[stage[d].trk].line.set = set1
      endexists
      | (slot.valid & slot.set = set1);

    -- A full slot with a d5 operation that may write takes the port from the
    -- lookup. The rule does not wait for the lock result of that operation.
    if PORT_RULE & slot.valid & stage[5].valid & !stage[5].hazard then
      replay1 := true;
    endif;

    lookup := !replay1;
    next2.valid := true;
    next2.trk := t;
    next2.hazard := replay1;
    if lookup then
      next2.ver := ram[set1];
      if !trk[t].head then
        for u: Trk do
          next2.vtrk[u] := trk[u].st != T_FREE & trk[u].lock & SameLine(trk[u].line, trk[t].line);
        endfor;
        for c: Cmp do
          next2.vcmp[c] := cmp[c].valid & SameLine(cmp[c].line, trk[t].line);
        endfor;
      endif;
    endif;
  endif;

    -- d5 lock result and row write
  undefine next6;
  next6.valid := false;
  write := false;
  wver := 0;
  if stage[5].valid then
    t := stage[5].trk;
    s := trk[t].line.set;
    next6.valid := true;
    next6.trk := t;
    if stage[5].hazard then
      trk[t].st := T_QUEUED;
    else
      assert stage[5].ver = dir[s] "stale directory read";
      if !trk[t].head & Held(5) then
        Link(t, 5);
      else
        if !trk[t].head then
          trk[t].lock := true;
          trk[t].head := true;
          trk[t].tail := true;
        endif;
        if squeeze then
          trk[t].st := T_QUEUED;
        else
                    trk[t].st := T_ACTIVE;
          dir[s] := 1 - dir[s];
          write := true;
          wver := dir[s];
        endif;
      endif;
    endif;
  endif;

  -- bank port and posted slot
  if !lookup & slot.valid then
    ram[slot.set] := slot.ver;
    undefine slot;
    slot.valid := false;
  endif;
  if write then
    assert !slot.valid "posted write lost";
    slot.valid := true;
    slot.set := trk[stage[5].trk].line.set;
    slot.ver := wver;
  endif;

  -- advance
  d6 := next6;
  stage[5] := stage[4];
  stage[4] := stage[3];
  stage[3] := stage[2];
  stage[2] := next2;
  undefine d1;
  d1.valid := false;
end;

procedure IssueOp(t: Trk);
begin
  trk[t].st := T_PIPE;
  d1.valid := true;
  d1.trk := t;
end;

startstate
begin
  for t: Trk do FreeTracker(t); endfor;
  for c: Cmp do FreeCompletion(c); endfor;
  undefine d1;
  d1.valid := false;
  for d: Depth do
    undefine stage[d];
    stage[d].valid := false;
  endfor;
    undefine d6;
  d6.valid := false;
  undefine slot;
  slot.valid := false;
  for s: Set do
    ram[s] := 0;
    dir[s] := 0;
  endfor;
end;

-- clock edges with new, re-issued or no operations

-- Every clock rule is one edge of one bank. The finish and CompAck rules
-- below fire between edges and take effect at the next edge, so several of
-- them can share one edge.

ruleset squeeze: boolean do

  rule "clock"
    !squeeze | HeadAtD5()
  ==>
  begin
    Clock(squeeze);
  end;

  ruleset t: Trk; ls: Set; li: Index; notice: boolean do
    rule "clock, new operation issued"
      trk[t].st = T_FREE & (!squeeze | HeadAtD5())
    ==>
    begin
      trk[t].line.set := ls;
      trk[t].line.index := li;
      trk[t].notice := notice;
      trk[t].lock := false;
      trk[t].head := false;
      trk[t].compack := false;
      Clock(squeeze);
      IssueOp(t);
    end;
  endruleset;

  ruleset t: Trk do
    rule "clock, tracker re-issued"
      trk[t].st = T_QUEUED & !InD6(t) & (!squeeze | HeadAtD5())
    ==>
    begin
      Clock(squeeze);
      IssueOp(t);
    end;
  endruleset;

endruleset;

-- tracker completion and CompAck

ruleset t: Trk do

  rule "CompAck to tracker"
    trk[t].st = T_ACTIVE & !InD6(t) & !trk[t].notice & !trk[t].compack
  ==>
  begin
    trk[t].compack := true;
  end;

  rule "tracker finished, lock released"
    trk[t].st = T_ACTIVE & !InD6(t) & (trk[t].notice | trk[t].compack)
  ==>
  begin
    CorrectRelease(t);
    if !trk[t].tail then Wake(trk[t].next); endif;
    FreeTracker(t);
  end;

  ruleset c: Cmp do
    rule "tracker finished, lock moved to completion entry"
      trk[t].st = T_ACTIVE & !InD6(t) & !trk[t].notice & !trk[t].compack & !cmp[c].valid
    ==>
    begin
      CorrectMove(t, c);
      cmp[c].valid := true;
      cmp[c].line := trk[t].line;
      cmp[c].tail := trk[t].tail;
      if !trk[t].tail then cmp[c].next := trk[t].next; endif;
      cmp[c].compack := false;
      FreeTracker(t);
    end;
  endruleset;

endruleset;

ruleset c: Cmp do

  rule "CompAck to completion entry"
    cmp[c].valid & !cmp[c].compack
  ==>
  begin
    cmp[c].compack := true;
  end;

  rule "completion entry released"
    cmp[c].valid & cmp[c].compack
  ==>
  begin
    CorrectCompletion(c);
    if !cmp[c].tail then Wake(cmp[c].next); endif;
    FreeCompletion(c);
  end;

endruleset;

-- safety

invariant "at most one head per line"
  forall t: Trk do
    (trk[t].st != T_FREE & trk[t].head) ->
      (forall u: Trk do
         u = t | trk[u].st = T_FREE | !trk[u].head | !SameLine(trk[u].line, trk[t].line)
       endforall
       & forall c: Cmp do !cmp[c].valid | !SameLine(cmp[c].line, trk[t].line) endforall)
  endforall
  & forall c: Cmp do forall e: Cmp do
    c = e | !cmp[c].valid | !cmp[e].valid | !SameLine(cmp[c].line, cmp[e].line)
  endforall endforall;

invariant "every waiting operation has exactly one live predecessor"
  forall t: Trk do
    trk[t].st = T_WAIT ->
      ((exists u: Trk do
          trk[u].st != T_FREE & trk[u].lock & !trk[u].tail & trk[u].next = t
          & SameLine(trk[u].line, trk[t].line)
        endexists
        | exists c: Cmp do
          cmp[c].valid & !cmp[c].tail & cmp[c].next = t & SameLine(cmp[c].line, trk[t].line)
        endexists)
       & forall u: Trk do forall v: Trk do
           u = v | trk[u].st = T_FREE | trk[v].st = T_FREE
           | !trk[u].lock | !trk[v].lock | trk[u].tail | trk[v].tail
           | trk[u].next != t | trk[v].next != t
         endforall endforall)
  endforall;

invariant "every chain link names a waiting operation"
  forall t: Trk do
    (trk[t].st != T_FREE & trk[t].lock & !trk[t].tail) ->
      (trk[trk[t].next].st = T_WAIT & SameLine(trk[trk[t].next].line, trk[t].line))
  endforall
  & forall c: Cmp do
    (cmp[c].valid & !cmp[c].tail) ->
      (trk[cmp[c].next].st = T_WAIT & SameLine(trk[cmp[c].next].line, cmp[c].line))
  endforall;

invariant "every tracker in the pipeline is in exactly one stage"
  forall t: Trk do
    (trk[t].st = T_PIPE) =
      ((d1.valid & d1.trk = t)
       | exists d: Depth do stage[d].valid & stage[d].trk = t endexists)
    & ((d1.valid & d1.trk = t) ->
         forall d: Depth do !stage[d].valid | stage[d].trk != t endforall)
    & forall d: Depth do forall e: Depth do
        d = e | !stage[d].valid | !stage[e].valid | stage[d].trk != stage[e].trk
      endforall endforall
  endforall;

invariant "the bank holds the latest row of every set"
  forall s: Set do
    (slot.valid & slot.set = s) -> slot.ver = dir[s]
  endforall
  & forall s: Set do
    !(slot.valid & slot.set = s) -> ram[s] = dir[s]
  endforall;

-- progress

liveness "every operation can finish"
  forall t: Trk do trk[t].st = T_FREE endforall;
