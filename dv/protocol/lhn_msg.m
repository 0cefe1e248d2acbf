-- message-level model of the home node protocol
--
-- The network is unordered: every message sits in its own slot, indexed by
-- line, core and opcode, and any occupied slot may be delivered next. A slot
-- that is already full when a message is sent is an error, so the model also
-- checks that at most one message of each kind per core and line is in flight.

const
  NCORE: 3;
  NADDR: 2;
  NPTR: 1;
  AWAIT_NOTICES: true;
  AWAIT_EVERY_PENDING: false;
  ANSWER_AWAITED_EARLY: false;
  ABSORB_OWN_NOTICE: false;
  RESOLVE_IN_COMPLETION: false;
  ABSORB_OWNER_NOTICE: false;
  HOLD_FOR_REPORT: true;
  FULL_COUNT_AT_DISPATCH: false;
  SWEEP: true;
  ERRORS: true;
  LEAVE: true;
  JOIN: true;
  REQ_LIMIT: 0;

type
  Core: scalarset(NCORE);
  Addr: scalarset(NADDR);
  Val: 0..1;
  Count: 0..NCORE;
  ReqCount: 0..8;

  CoreState: enum {
    CS_I, CS_S, CS_E, CS_M, CS_O,
    CS_IS, CS_IM, CS_SM, CS_OM,
    CS_EV_S, CS_EV_E, CS_EV_M, CS_EV_O, CS_EV_INV
  };

  CoreLine: record
    st: CoreState;
    val: Val;
    wb: boolean;
    data_seen: boolean;
    comp_seen: boolean;
  end;

  MsgType: enum {
    REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_EVICT, REQ_WRITEBACK,
    SNP_INV, SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_TO_HOME,
    SNP_BCAST_COUNTED, SNP_BCAST_FULL,
    RSPI_SNP_ACK, RSPI_COMP_ACK, DAT_WRITEBACK,
    RSPO_COMP, RSPO_GRANT, RSPO_EVICT_ACK, RSPO_WB_PULL, RSPO_WB_DONE,
    DAT_READ, DAT_FWD
  };

  Grant: enum { GRANT_S, GRANT_E, GRANT_M };

  Msg: record
    valid: boolean;
    req: Core;
    val: Val;
    comp_follows: boolean;
    evict_pending: boolean;
    data: boolean;
    grant: Grant;
  end;

  DirMode: enum { MODE_INVALID, MODE_POINTER, MODE_COUNTED, MODE_UNKNOWN };
  DirState: enum { DST_S, DST_EM, DST_O };

  DirEntry: record
    mode: DirMode;
    st: DirState;
    owner: Core;
    shr: array[Core] of boolean;
    count: Count;
  end;

  Notice: enum { NT_NONE, NT_EVICT, NT_WB };

  TrkKind: enum { TK_NONE, TK_RS, TK_RU, TK_BI, TK_WB };
  Resp: enum { RESP_NONE, RESP_DATA, RESP_GRANT, RESP_COMP };
  Bcast: enum { BC_NONE, BC_HELD, BC_SENT };
  Claim: enum { CL_NONE, CL_AWAIT, CL_FULL, CL_COUNTED };

  Trk: record
    kind: TrkKind;
    req: Core;
    acks: Count;
    resp: Resp;
    grant: Grant;
    sent: boolean;
    comp_ack: boolean;
    bc: Bcast;
    full: boolean;
    counted: boolean;
    owner: Core;
    inv: array[Core] of boolean;
    await: array[Core] of boolean;
    early: array[Core] of boolean;
    pull: array[Core] of boolean;
  end;

  BcastSlot: record
    live: boolean;
    dest: array[Core] of boolean;
  end;

  LeavePhase: enum {
    LV_RUN, LV_FLUSH, LV_DRAIN, LV_SCAN, LV_WAIT_SNOOP, LV_WAIT_BCAST, LV_DONE
  };

var
  cache: array[Core] of array[Addr] of CoreLine;
  net: array[Addr] of array[Core] of array[MsgType] of Msg;
  dir: array[Addr] of DirEntry;
  trk: array[Addr] of Trk;
  bslot: array[Addr] of BcastSlot;
  evq: array[Addr] of array[Core] of Notice;
  mem: array[Addr] of Val;
  latest: array[Addr] of Val;
  mask: array[Core] of boolean;
  leave_phase: LeavePhase;
  leave_core: Core;
  requests: ReqCount;

-- network

procedure ClearSlot(a: Addr; c: Core; op: MsgType);
begin
  undefine net[a][c][op];
  net[a][c][op].valid := false;
end;

procedure Send(a: Addr; c: Core; op: MsgType);
begin
  assert !net[a][c][op].valid "second message of one kind in flight";
  net[a][c][op].valid := true;
end;

procedure SendSnoop(a: Addr; c: Core; op: MsgType; r: Core; cf: boolean);
begin
  Send(a, c, op);
  net[a][c][op].req := r;
  net[a][c][op].comp_follows := cf;
end;

procedure SendData(a: Addr; c: Core; op: MsgType; v: Val; g: Grant; cf: boolean);
begin
  Send(a, c, op);
  net[a][c][op].val := v;
  net[a][c][op].grant := g;
  net[a][c][op].comp_follows := cf;
end;

procedure SendAck(a: Addr; c: Core; pend: boolean; has_data: boolean; v: Val);
begin
  Send(a, c, RSPI_SNP_ACK);
  net[a][c][RSPI_SNP_ACK].evict_pending := pend;
  net[a][c][RSPI_SNP_ACK].data := has_data;
  if has_data then
    net[a][c][RSPI_SNP_ACK].val := v;
  endif;
end;

function NoticeInFlight(a: Addr; c: Core): boolean;
begin
  return net[a][c][REQ_EVICT].valid | net[a][c][REQ_WRITEBACK].valid
         | evq[a][c] != NT_NONE;
end;

function BcastInFlight(a: Addr): boolean;
begin
  return exists c: Core do
    net[a][c][SNP_BCAST_COUNTED].valid | net[a][c][SNP_BCAST_FULL].valid
  endexists;
end;

-- core state classes

function Reader(s: CoreState): boolean;
begin
  return s = CS_S | s = CS_E | s = CS_M | s = CS_O | s = CS_SM | s = CS_OM;
end;

function Owner(s: CoreState): boolean;
begin
  return s = CS_E | s = CS_M | s = CS_O | s = CS_OM
         | s = CS_EV_E | s = CS_EV_M | s = CS_EV_O;
end;

function Evicting(s: CoreState): boolean;
begin
  return s = CS_EV_S | s = CS_EV_E | s = CS_EV_M | s = CS_EV_O | s = CS_EV_INV;
end;

function BufferData(s: CoreState): boolean;
begin
  return s = CS_EV_E | s = CS_EV_M | s = CS_EV_O;
end;

function Pending(s: CoreState): boolean;
begin
  return s = CS_IS | s = CS_IM | s = CS_SM | s = CS_OM;
end;

-- directory helpers

function HasOwner(a: Addr): boolean;
begin
  return (dir[a].mode = MODE_POINTER | dir[a].mode = MODE_COUNTED)
         & dir[a].st != DST_S;
end;

function IsOwner(a: Addr; c: Core): boolean;
begin
  if HasOwner(a) then
    return dir[a].owner = c;
  endif;
  return false;
end;

function PtrSharers(a: Addr): Count;
var n: Count;
begin
  n := 0;
  for c: Core do
    if dir[a].shr[c] then n := n + 1; endif;
  endfor;
  return n;
end;

function Names(a: Addr; c: Core): boolean;
begin
  if IsOwner(a, c) then return true; endif;
  if dir[a].mode = MODE_POINTER then return dir[a].shr[c]; endif;
  return false;
end;

procedure DirClear(a: Addr);
begin
  undefine dir[a];
  dir[a].mode := MODE_INVALID;
end;

procedure DirExclusive(a: Addr; r: Core);
begin
  undefine dir[a];
  dir[a].mode := MODE_POINTER;
  dir[a].st := DST_EM;
  dir[a].owner := r;
  for c: Core do dir[a].shr[c] := false; endfor;
end;

-- add a sharer, falling back to counted mode when the pointers run out
procedure DirAddSharer(a: Addr; r: Core);
var holders: Count;
begin
  if dir[a].mode = MODE_COUNTED then
    dir[a].count := dir[a].count + 1;
  else
    holders := PtrSharers(a) + 1;
    if HasOwner(a) then holders := holders + 1; endif;
    if holders <= NPTR then
      dir[a].shr[r] := true;
    else
      dir[a].count := PtrSharers(a) + 1;
      undefine dir[a].shr;
      dir[a].mode := MODE_COUNTED;
    endif;
  endif;
end;

procedure DirRemoveOwner(a: Addr);
begin
  undefine dir[a].owner;
  dir[a].st := DST_S;
  if dir[a].mode = MODE_POINTER & PtrSharers(a) = 0 then
    DirClear(a);
  endif;
end;

-- trackers

procedure TrkNew(a: Addr; k: TrkKind);
begin
  undefine trk[a];
  trk[a].kind := k;
  trk[a].acks := 0;
  trk[a].resp := RESP_NONE;
  trk[a].sent := false;
  trk[a].comp_ack := true;
  trk[a].bc := BC_NONE;
  trk[a].full := false;
  trk[a].counted := false;
  for c: Core do
    trk[a].inv[c] := false;
    trk[a].await[c] := false;
    trk[a].early[c] := false;
    trk[a].pull[c] := false;
  endfor;
end;

function NoPulls(a: Addr): boolean;
begin
  return forall c: Core do !trk[a].pull[c] endforall;
end;

function NoAwait(a: Addr): boolean;
begin
  return forall c: Core do !trk[a].await[c] endforall;
end;

-- the answer is out, every ack, awaited notice and pulled write-back is in
function Finished(a: Addr): boolean;
begin
  return trk[a].sent & NoAwait(a) & NoPulls(a);
end;

-- only an active head resolves notices, never a completion entry
function HeadActive(a: Addr): boolean;
begin
  return trk[a].kind != TK_NONE & (RESOLVE_IN_COMPLETION | !Finished(a));
end;

procedure TryRelease(a: Addr);
begin
  if trk[a].kind != TK_NONE & Finished(a) & trk[a].comp_ack
     & (trk[a].bc = BC_NONE | (!HOLD_FOR_REPORT & trk[a].bc = BC_SENT)) then
    undefine trk[a];
    trk[a].kind := TK_NONE;
  endif;
end;

procedure Progress(a: Addr);
begin
  if trk[a].kind != TK_NONE & !trk[a].sent & trk[a].bc != BC_HELD
     & trk[a].acks = 0 & NoPulls(a) then
    trk[a].sent := true;
    switch trk[a].resp
    case RESP_DATA:
      SendData(a, trk[a].req, DAT_READ, mem[a], trk[a].grant, false);
    case RESP_GRANT:
      Send(a, trk[a].req, RSPO_GRANT);
    case RESP_COMP:
      Send(a, trk[a].req, RSPO_COMP);
    case RESP_NONE:
    endswitch;
  endif;
  TryRelease(a);
end;

-- snoop issue

procedure SnoopInv(a: Addr; c: Core);
begin
  SendSnoop(a, c, SNP_INV, c, false);
  trk[a].inv[c] := true;
  trk[a].acks := trk[a].acks + 1;
end;

procedure InvSharers(a: Addr);
begin
  for c: Core do
    if dir[a].shr[c] then
      SnoopInv(a, c);
    endif;
  endfor;
end;

procedure InvOtherSharers(a: Addr; r: Core);
begin
  for c: Core do
    if dir[a].shr[c] & c != r then
      SnoopInv(a, c);
    endif;
  endfor;
end;

-- expected acks of a counted broadcast, from the true core states
function TrueCounted(a: Addr): Count;
var n: Count;
begin
  n := 0;
  for c: Core do
    if !IsOwner(a, c) then
      if cache[c][a].st = CS_S | cache[c][a].st = CS_SM then
        n := n + 1;
      elsif cache[c][a].st = CS_EV_S & NoticeInFlight(a, c) then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function MaskCount(): Count;
var n: Count;
begin
  n := 0;
  for c: Core do
    if mask[c] then n := n + 1; endif;
  endfor;
  return n;
end;

-- the dispatch leaves the broadcast with snoop issue, which sends it later
procedure BcastCounted(a: Addr);
begin
  assert dir[a].count = TrueCounted(a) "counted broadcast expects wrong ack count";
  trk[a].counted := true;
  trk[a].bc := BC_HELD;
  trk[a].acks := trk[a].acks + dir[a].count;
  if HasOwner(a) then
    trk[a].owner := dir[a].owner;
  endif;
end;

procedure BcastFull(a: Addr);
begin
  trk[a].full := true;
  trk[a].bc := BC_HELD;
  if FULL_COUNT_AT_DISPATCH then
    trk[a].acks := trk[a].acks + MaskCount();
  endif;
end;

-- mask and full-ack count are taken together when the flit is sent
procedure BcastSend(a: Addr);
var excl: boolean;
begin
  bslot[a].live := true;
  for c: Core do
    excl := false;
    if trk[a].counted & !isundefined(trk[a].owner) then
      excl := trk[a].owner = c;
    endif;
    bslot[a].dest[c] := mask[c] & !excl;
    if bslot[a].dest[c] then
      if trk[a].full then
        Send(a, c, SNP_BCAST_FULL);
        if !FULL_COUNT_AT_DISPATCH then
          trk[a].acks := trk[a].acks + 1;
        endif;
      else
        Send(a, c, SNP_BCAST_COUNTED);
        if trk[a].kind = TK_RU then
          net[a][c][SNP_BCAST_COUNTED].req := trk[a].req;
        endif;
      endif;
    endif;
  endfor;
  trk[a].bc := BC_SENT;
end;

-- notice resolution by the active head

procedure AnswerStale(a: Addr; c: Core; k: Notice);
begin
  if k = NT_EVICT then
    Send(a, c, RSPO_EVICT_ACK);
  else
    Send(a, c, RSPO_WB_DONE);
  endif;
end;

function NoticeClaim(a: Addr; c: Core): Claim;
var k: Notice;
    own: boolean;
    owner: boolean;
begin
  k := evq[a][c];
  if k = NT_NONE | !HeadActive(a) then return CL_NONE; endif;

  own := false;
  if trk[a].kind = TK_RS | trk[a].kind = TK_RU then
    own := trk[a].req = c;
  endif;
  if ABSORB_OWN_NOTICE then own := false; endif;
  owner := false;
  if trk[a].counted & !isundefined(trk[a].owner) then
    owner := trk[a].owner = c;
  endif;

  if ABSORB_OWNER_NOTICE & trk[a].counted & !own then
    return CL_COUNTED;
  endif;
  if trk[a].inv[c] then
    if trk[a].await[c] | ANSWER_AWAITED_EARLY then return CL_AWAIT; endif;
    return CL_NONE;
  endif;
  if trk[a].full & !own then return CL_FULL; endif;
  if trk[a].counted & !own & !owner & k = NT_EVICT then return CL_COUNTED; endif;
  return CL_NONE;
end;

procedure ClaimNotice(a: Addr; c: Core);
var k: Notice;
begin
  k := evq[a][c];
  switch NoticeClaim(a, c)
  case CL_AWAIT:
    if trk[a].await[c] then
      trk[a].await[c] := false;
    else
      trk[a].early[c] := true;
    endif;
    AnswerStale(a, c, k);
  case CL_FULL:
    if k = NT_EVICT then
      Send(a, c, RSPO_EVICT_ACK);
    else
      trk[a].pull[c] := true;
      Send(a, c, RSPO_WB_PULL);
    endif;
  case CL_COUNTED:
    assert trk[a].acks > 0 "counted notice below zero";
    trk[a].acks := trk[a].acks - 1;
    if k = NT_EVICT then
      Send(a, c, RSPO_EVICT_ACK);
    else
      trk[a].pull[c] := true;
      Send(a, c, RSPO_WB_PULL);
    endif;
  else
    error "notice claimed without a rule";
  endswitch;
  evq[a][c] := NT_NONE;
  Progress(a);
end;

-- home: requests

procedure IssueReadShared(a: Addr; r: Core);
begin
  TrkNew(a, TK_RS);
  trk[a].req := r;
  trk[a].comp_ack := false;
  switch dir[a].mode
  case MODE_INVALID:
    trk[a].resp := RESP_DATA;
    trk[a].grant := GRANT_E;
    DirExclusive(a, r);
  case MODE_POINTER, MODE_COUNTED:
    assert !Names(a, r) "read shared from a listed core";
    if dir[a].st = DST_S then
      trk[a].resp := RESP_DATA;
      trk[a].grant := GRANT_S;
    else
      SendSnoop(a, dir[a].owner, SNP_FWD_SHARED, r, false);
      trk[a].acks := 1;
      dir[a].st := DST_O;
    endif;
    DirAddSharer(a, r);
  case MODE_UNKNOWN:
    BcastFull(a);
    trk[a].resp := RESP_DATA;
    trk[a].grant := GRANT_E;
    DirExclusive(a, r);
  endswitch;
  Progress(a);
end;

procedure IssueReadUnique(a: Addr; r: Core);
var o: Core;
    cf: boolean;
begin
  TrkNew(a, TK_RU);
  trk[a].req := r;
  trk[a].comp_ack := false;
  trk[a].grant := GRANT_M;
  switch dir[a].mode
  case MODE_INVALID:
    trk[a].resp := RESP_DATA;
    trk[a].grant := GRANT_E;
  case MODE_POINTER:
    if dir[a].st = DST_S then
      InvOtherSharers(a, r);
      if dir[a].shr[r] then
        trk[a].resp := RESP_GRANT;
      elsif trk[a].acks > 0 then
        SendData(a, r, DAT_READ, mem[a], GRANT_E, true);
        trk[a].resp := RESP_COMP;
      else
        trk[a].resp := RESP_DATA;
        trk[a].grant := GRANT_E;
      endif;
    else
      o := dir[a].owner;
      InvOtherSharers(a, r);
      if o = r then
        assert dir[a].st = DST_O "unique request from the exclusive owner";
        trk[a].resp := RESP_GRANT;
      elsif dir[a].shr[r] then
        SnoopInv(a, o);
        trk[a].resp := RESP_GRANT;
      else
        cf := trk[a].acks > 0;
        SendSnoop(a, o, SNP_FWD_UNIQUE, r, cf);
        trk[a].inv[o] := true;
        trk[a].acks := trk[a].acks + 1;
        if cf then
          trk[a].resp := RESP_COMP;
        endif;
      endif;
    endif;
  case MODE_COUNTED:
    BcastCounted(a);
    if dir[a].st = DST_S then
      trk[a].resp := RESP_DATA;
    elsif dir[a].owner = r then
      trk[a].resp := RESP_GRANT;
    else
      SendSnoop(a, dir[a].owner, SNP_FWD_UNIQUE, r, true);
      trk[a].inv[dir[a].owner] := true;
      trk[a].acks := trk[a].acks + 1;
      trk[a].resp := RESP_COMP;
    endif;
  case MODE_UNKNOWN:
    BcastFull(a);
    trk[a].resp := RESP_DATA;
  endswitch;
  DirExclusive(a, r);
  Progress(a);
end;

procedure IssueBackInv(a: Addr);
begin
  TrkNew(a, TK_BI);
  switch dir[a].mode
  case MODE_POINTER:
    InvSharers(a);
  case MODE_COUNTED:
    BcastCounted(a);
  case MODE_UNKNOWN:
    BcastFull(a);
  case MODE_INVALID:
    error "back-invalidation of an invalid entry";
  endswitch;
  if HasOwner(a) then
    SendSnoop(a, dir[a].owner, SNP_TO_HOME, dir[a].owner, false);
    trk[a].inv[dir[a].owner] := true;
    trk[a].acks := trk[a].acks + 1;
  endif;
  DirClear(a);
  Progress(a);
end;

-- home: notices that run on their own

procedure IssueNotice(a: Addr; c: Core);
var k: Notice;
    pull: boolean;
begin
  k := evq[a][c];
  evq[a][c] := NT_NONE;
  pull := false;
  switch dir[a].mode
  case MODE_INVALID:
    AnswerStale(a, c, k);
  case MODE_POINTER:
    if IsOwner(a, c) then
      DirRemoveOwner(a);
      pull := k = NT_WB;
      if !pull then Send(a, c, RSPO_EVICT_ACK); endif;
    elsif dir[a].shr[c] then
      assert k = NT_EVICT "writeback from a listed sharer";
      dir[a].shr[c] := false;
      if dir[a].st = DST_S & PtrSharers(a) = 0 then
        DirClear(a);
      endif;
      Send(a, c, RSPO_EVICT_ACK);
    else
      AnswerStale(a, c, k);
    endif;
  case MODE_COUNTED:
    if IsOwner(a, c) then
      DirRemoveOwner(a);
      pull := k = NT_WB;
      if !pull then Send(a, c, RSPO_EVICT_ACK); endif;
    else
      assert k = NT_EVICT "writeback from a counted sharer";
      assert dir[a].count > 0 "counted notice below zero";
      dir[a].count := dir[a].count - 1;
      if dir[a].count = 0 then
        if HasOwner(a) then
          dir[a].mode := MODE_POINTER;
          for d: Core do dir[a].shr[d] := false; endfor;
        else
          DirClear(a);
        endif;
      endif;
      Send(a, c, RSPO_EVICT_ACK);
    endif;
  case MODE_UNKNOWN:
    pull := k = NT_WB;
    if !pull then Send(a, c, RSPO_EVICT_ACK); endif;
  endswitch;
  if pull then
    TrkNew(a, TK_WB);
    trk[a].req := c;
    trk[a].pull[c] := true;
    Send(a, c, RSPO_WB_PULL);
    Progress(a);
  endif;
end;

-- home: responses

procedure HomeReceive(a: Addr; c: Core; op: MsgType);
var m: Msg;
begin
  m := net[a][c][op];
  ClearSlot(a, c, op);
  switch op
  case REQ_EVICT, REQ_WRITEBACK:
    assert evq[a][c] = NT_NONE "second notice for one line";
    if op = REQ_EVICT then evq[a][c] := NT_EVICT; else evq[a][c] := NT_WB; endif;
  case RSPI_SNP_ACK:
    assert trk[a].kind = TK_RS | trk[a].kind = TK_RU | trk[a].kind = TK_BI
      "snoop ack without a transaction";
    assert trk[a].acks > 0 "snoop ack beyond the expected count";
    trk[a].acks := trk[a].acks - 1;
    if m.data then mem[a] := m.val; endif;
    if m.evict_pending then
      assert !trk[a].full "full-ack from a core with a notice pending";
      if AWAIT_NOTICES & (trk[a].inv[c] | AWAIT_EVERY_PENDING) then
        if trk[a].early[c] then
          trk[a].early[c] := false;
        else
          trk[a].await[c] := true;
        endif;
      endif;
    endif;
    Progress(a);
  case RSPI_COMP_ACK:
    assert (trk[a].kind = TK_RS | trk[a].kind = TK_RU) "comp ack without a transaction";
    assert trk[a].req = c & !trk[a].comp_ack "comp ack from the wrong core";
    trk[a].comp_ack := true;
    Progress(a);
  case DAT_WRITEBACK:
    assert trk[a].kind != TK_NONE "writeback data without a transaction";
    assert trk[a].pull[c] "writeback data not pulled";
    trk[a].pull[c] := false;
    mem[a] := m.val;
    Progress(a);
  else
    error "home received a home-to-core message";
  endswitch;
end;

-- cores

procedure CoreFinish(a: Addr; c: Core);
begin
  switch cache[c][a].st
  case CS_IS:
    cache[c][a].st := CS_S;
  case CS_IM, CS_SM:
    cache[c][a].st := CS_M;
  endswitch;
  cache[c][a].data_seen := false;
  cache[c][a].comp_seen := false;
  Send(a, c, RSPI_COMP_ACK);
end;

procedure CoreDrop(a: Addr; c: Core; s: CoreState);
begin
  cache[c][a].st := s;
  if s = CS_I | s = CS_EV_INV then
    undefine cache[c][a].val;
  elsif s = CS_IM & !cache[c][a].data_seen then
    undefine cache[c][a].val;
  endif;
end;

procedure CoreReceive(a: Addr; c: Core; op: MsgType);
var m: Msg;
    s: CoreState;
    v: Val;
    own: boolean;
begin
  m := net[a][c][op];
  ClearSlot(a, c, op);
  s := cache[c][a].st;
  if Reader(s) | BufferData(s) then
    v := cache[c][a].val;
  else
    v := 0;
  endif;
  switch op
  case SNP_INV:
    switch s
    case CS_I, CS_IS, CS_IM:
      SendAck(a, c, false, false, 0);
    case CS_S:
      CoreDrop(a, c, CS_I);
      SendAck(a, c, false, false, 0);
    case CS_SM:
      CoreDrop(a, c, CS_IM);
      SendAck(a, c, false, false, 0);
    case CS_O:
      CoreDrop(a, c, CS_I);
      SendAck(a, c, false, false, 0);
    case CS_OM:
      CoreDrop(a, c, CS_IM);
      SendAck(a, c, false, false, 0);
    case CS_EV_S, CS_EV_O, CS_EV_INV:
      CoreDrop(a, c, CS_EV_INV);
      SendAck(a, c, true, false, 0);
    else
      error "SnpInv to an exclusive owner";
    endswitch;
  case SNP_FWD_SHARED:
    switch s
    case CS_E, CS_M, CS_O:
      cache[c][a].st := CS_O;
      SendData(a, m.req, DAT_FWD, v, GRANT_S, m.comp_follows);
      SendAck(a, c, false, false, 0);
    case CS_OM:
      SendData(a, m.req, DAT_FWD, v, GRANT_S, m.comp_follows);
      SendAck(a, c, false, false, 0);
    case CS_EV_E, CS_EV_M, CS_EV_O:
      cache[c][a].st := CS_EV_O;
      SendData(a, m.req, DAT_FWD, v, GRANT_S, m.comp_follows);
      SendAck(a, c, true, false, 0);
    else
      error "SnpFwdShared to a core without the data";
    endswitch;
  case SNP_FWD_UNIQUE:
    switch s
    case CS_E, CS_M, CS_O:
      CoreDrop(a, c, CS_I);
      SendData(a, m.req, DAT_FWD, v, GRANT_M, m.comp_follows);
      SendAck(a, c, false, false, 0);
    case CS_OM:
      CoreDrop(a, c, CS_IM);
      SendData(a, m.req, DAT_FWD, v, GRANT_M, m.comp_follows);
      SendAck(a, c, false, false, 0);
    case CS_EV_E, CS_EV_M, CS_EV_O:
      CoreDrop(a, c, CS_EV_INV);
      SendData(a, m.req, DAT_FWD, v, GRANT_M, m.comp_follows);
      SendAck(a, c, true, false, 0);
    else
      error "SnpFwdUnique to a core without the data";
    endswitch;
  case SNP_TO_HOME:
    switch s
    case CS_E, CS_M, CS_O:
      CoreDrop(a, c, CS_I);
      SendAck(a, c, false, true, v);
    case CS_OM:
      CoreDrop(a, c, CS_IM);
      SendAck(a, c, false, true, v);
    case CS_EV_E, CS_EV_M, CS_EV_O:
      CoreDrop(a, c, CS_EV_INV);
      SendAck(a, c, true, true, v);
    else
      error "SnpToHome to a core without the data";
    endswitch;
  case SNP_BCAST_COUNTED:
    own := false;
    if !isundefined(m.req) then own := m.req = c; endif;
    if own & s != CS_SM then s := CS_I; endif;
    switch s
    case CS_S:
      CoreDrop(a, c, CS_I);
      SendAck(a, c, false, false, 0);
    case CS_SM:
      CoreDrop(a, c, CS_IM);
      SendAck(a, c, false, false, 0);
    case CS_I, CS_IS, CS_IM, CS_EV_S, CS_EV_E, CS_EV_M, CS_EV_O, CS_EV_INV:
    else
      error "counted broadcast reached an owner";
    endswitch;
  case SNP_BCAST_FULL:
    switch s
    case CS_I, CS_IS, CS_IM:
      SendAck(a, c, false, false, 0);
    case CS_S, CS_E:
      CoreDrop(a, c, CS_I);
      SendAck(a, c, false, false, 0);
    case CS_M, CS_O:
      CoreDrop(a, c, CS_I);
      SendAck(a, c, false, true, v);
    case CS_SM:
      CoreDrop(a, c, CS_IM);
      SendAck(a, c, false, false, 0);
    case CS_OM:
      CoreDrop(a, c, CS_IM);
      SendAck(a, c, false, true, v);
    else
      error "full-ack broadcast taken with a notice pending";
    endswitch;
  case DAT_READ:
    if s = CS_IS & (m.grant = GRANT_S | m.grant = GRANT_E) then
      if m.grant = GRANT_S then cache[c][a].st := CS_S; else cache[c][a].st := CS_E; endif;
      cache[c][a].val := m.val;
      cache[c][a].data_seen := false;
      cache[c][a].comp_seen := false;
      Send(a, c, RSPI_COMP_ACK);
    elsif (s = CS_IM | s = CS_SM) & (m.grant = GRANT_E | m.grant = GRANT_M) then
      cache[c][a].val := m.val;
      if m.comp_follows & !cache[c][a].comp_seen then
        cache[c][a].data_seen := true;
      else
        CoreFinish(a, c);
      endif;
    else
      error "read data in an unexpected state";
    endif;
  case DAT_FWD:
    if (s = CS_IS & m.grant = GRANT_S) | ((s = CS_IM | s = CS_SM) & m.grant = GRANT_M) then
      cache[c][a].val := m.val;
      if m.comp_follows & !cache[c][a].comp_seen then
        cache[c][a].data_seen := true;
      else
        CoreFinish(a, c);
      endif;
    else
      error "forwarded data in an unexpected state";
    endif;
  case RSPO_GRANT:
    if s = CS_SM | s = CS_OM then
      cache[c][a].st := CS_M;
      cache[c][a].data_seen := false;
      cache[c][a].comp_seen := false;
      Send(a, c, RSPI_COMP_ACK);
    else
      error "grant without a copy";
    endif;
  case RSPO_COMP:
    if Pending(s) & !cache[c][a].comp_seen then
      if cache[c][a].data_seen then
        CoreFinish(a, c);
      else
        cache[c][a].comp_seen := true;
      endif;
    else
      error "unexpected comp";
    endif;
  case RSPO_EVICT_ACK:
    if (s = CS_EV_S | s = CS_EV_E | s = CS_EV_O | s = CS_EV_INV) & !cache[c][a].wb then
      CoreDrop(a, c, CS_I);
      undefine cache[c][a].wb;
    else
      error "unexpected EvictAck";
    endif;
  case RSPO_WB_DONE:
    if s = CS_EV_INV & cache[c][a].wb then
      CoreDrop(a, c, CS_I);
      undefine cache[c][a].wb;
    else
      error "WritebackDone while the buffer holds the data";
    endif;
  case RSPO_WB_PULL:
    if (s = CS_EV_M | s = CS_EV_O) & cache[c][a].wb then
      SendData(a, c, DAT_WRITEBACK, cache[c][a].val, GRANT_M, false);
      CoreDrop(a, c, CS_I);
      undefine cache[c][a].wb;
    else
      error "WritebackPull without data";
    endif;
  else
    error "core received a core-to-home message";
  endswitch;
end;

function ToHome(op: MsgType): boolean;
begin
  return op = REQ_READ_SHARED | op = REQ_READ_UNIQUE | op = REQ_EVICT
         | op = REQ_WRITEBACK | op = RSPI_SNP_ACK | op = RSPI_COMP_ACK
         | op = DAT_WRITEBACK;
end;

function TrkOf(a: Addr; c: Core): boolean;
begin
  if trk[a].kind = TK_RS | trk[a].kind = TK_RU | trk[a].kind = TK_WB then
    return trk[a].req = c;
  endif;
  return false;
end;

procedure CountRequest();
begin
  if REQ_LIMIT > 0 then requests := requests + 1; endif;
end;

function MayRequest(c: Core): boolean;
begin
  if !mask[c] then return false; endif;
  if REQ_LIMIT > 0 & requests >= REQ_LIMIT then return false; endif;
  if leave_phase = LV_RUN then return true; endif;
  return leave_core != c;
end;

startstate
begin
  for a: Addr do
    for c: Core do
      undefine cache[c][a];
      cache[c][a].st := CS_I;
      cache[c][a].data_seen := false;
      cache[c][a].comp_seen := false;
      evq[a][c] := NT_NONE;
      for op: MsgType do ClearSlot(a, c, op); endfor;
    endfor;
    DirClear(a);
    undefine trk[a];
    trk[a].kind := TK_NONE;
    undefine bslot[a];
    bslot[a].live := false;
    mem[a] := 0;
    latest[a] := 0;
  endfor;
  for c: Core do mask[c] := true; endfor;
  leave_phase := LV_RUN;
  undefine leave_core;
  requests := 0;
end;

-- core actions

ruleset c: Core; a: Addr do

  rule "core ReadShared"
    cache[c][a].st = CS_I & MayRequest(c)
  ==>
  begin
    cache[c][a].st := CS_IS;
    Send(a, c, REQ_READ_SHARED);
    CountRequest();
  end;

  rule "core ReadUnique"
    (cache[c][a].st = CS_I | cache[c][a].st = CS_S | cache[c][a].st = CS_O)
    & MayRequest(c)
  ==>
  begin
    switch cache[c][a].st
    case CS_I: cache[c][a].st := CS_IM;
    case CS_S: cache[c][a].st := CS_SM;
    case CS_O: cache[c][a].st := CS_OM;
    endswitch;
    Send(a, c, REQ_READ_UNIQUE);
    CountRequest();
  end;

  rule "core store"
    cache[c][a].st = CS_E | cache[c][a].st = CS_M
  ==>
  begin
    cache[c][a].st := CS_M;
    cache[c][a].val := 1 - cache[c][a].val;
    latest[a] := cache[c][a].val;
  end;

  rule "core evicts"
    (cache[c][a].st = CS_S | cache[c][a].st = CS_E
     | cache[c][a].st = CS_M | cache[c][a].st = CS_O)
    & forall b: Addr do !Evicting(cache[c][b].st) endforall
  ==>
  begin
    switch cache[c][a].st
    case CS_S:
      cache[c][a].st := CS_EV_S;
      undefine cache[c][a].val;
      cache[c][a].wb := false;
    case CS_E:
      cache[c][a].st := CS_EV_E;
      cache[c][a].wb := false;
    case CS_M:
      cache[c][a].st := CS_EV_M;
      cache[c][a].wb := true;
    case CS_O:
      cache[c][a].st := CS_EV_O;
      cache[c][a].wb := true;
    endswitch;
    if cache[c][a].wb then
      Send(a, c, REQ_WRITEBACK);
    else
      Send(a, c, REQ_EVICT);
    endif;
  end;

endruleset;

-- network delivery

ruleset a: Addr; c: Core; op: MsgType do

  rule "deliver"
    net[a][c][op].valid
    & op != REQ_READ_SHARED & op != REQ_READ_UNIQUE
    & !(op = SNP_BCAST_FULL & Evicting(cache[c][a].st))
  ==>
  begin
    if ToHome(op) then
      HomeReceive(a, c, op);
    else
      CoreReceive(a, c, op);
    endif;
  end;

  rule "home issues request"
    (op = REQ_READ_SHARED | op = REQ_READ_UNIQUE)
    & net[a][c][op].valid & trk[a].kind = TK_NONE
  ==>
  begin
    ClearSlot(a, c, op);
    if op = REQ_READ_SHARED then
      IssueReadShared(a, c);
    else
      IssueReadUnique(a, c);
    endif;
  end;

endruleset;

-- home actions

ruleset a: Addr; c: Core do

  rule "home issues notice"
    evq[a][c] != NT_NONE & trk[a].kind = TK_NONE
  ==>
  begin
    IssueNotice(a, c);
  end;

  rule "active head claims a notice"
    NoticeClaim(a, c) != CL_NONE
  ==>
  begin
    ClaimNotice(a, c);
  end;

endruleset;

ruleset a: Addr do

  rule "snoop issue sends a broadcast"
    trk[a].kind != TK_NONE & trk[a].bc = BC_HELD & !bslot[a].live
  ==>
  begin
    BcastSend(a);
    Progress(a);
  end;

  rule "mesh reports broadcast delivered"
    bslot[a].live & !BcastInFlight(a)
  ==>
  begin
    undefine bslot[a];
    bslot[a].live := false;
    if trk[a].kind != TK_NONE & trk[a].bc = BC_SENT then
      trk[a].bc := BC_NONE;
      Progress(a);
    endif;
  end;

  rule "sweep back-invalidation"
    SWEEP & dir[a].mode != MODE_INVALID & trk[a].kind = TK_NONE
  ==>
  begin
    IssueBackInv(a);
  end;

  rule "uncorrectable directory error"
    ERRORS & dir[a].mode != MODE_UNKNOWN
  ==>
  begin
    undefine dir[a];
    dir[a].mode := MODE_UNKNOWN;
  end;

endruleset;

-- a run with a request limit ends here, which is not a deadlock
rule "request limit reached, all idle"
  REQ_LIMIT > 0 & requests >= REQ_LIMIT
  & forall a: Addr do
      trk[a].kind = TK_NONE & !bslot[a].live
      & forall c: Core do
          evq[a][c] = NT_NONE
          & forall op: MsgType do !net[a][c][op].valid endforall
        endforall
    endforall
==>
begin
end;

-- domain exit sequencer

ruleset x: Core do

  rule "software starts a core leave"
    LEAVE & leave_phase = LV_RUN
  ==>
  begin
    leave_phase := LV_FLUSH;
    leave_core := x;
  end;

endruleset;

rule "core flushed, DOMAIN_CTL written"
  leave_phase = LV_FLUSH
  & forall a: Addr do cache[leave_core][a].st = CS_I endforall
==>
begin
  leave_phase := LV_DRAIN;
end;

rule "leave: own transactions drained"
  leave_phase = LV_DRAIN
  & forall a: Addr do
      !net[a][leave_core][REQ_READ_SHARED].valid
      & !net[a][leave_core][REQ_READ_UNIQUE].valid
      & !TrkOf(a, leave_core)
    endforall
==>
begin
  leave_phase := LV_SCAN;
end;

ruleset a: Addr do
  rule "leave: scan back-invalidates"
    leave_phase = LV_SCAN & trk[a].kind = TK_NONE & Names(a, leave_core)
  ==>
  begin
    IssueBackInv(a);
  end;
endruleset;

rule "leave: scan done"
  leave_phase = LV_SCAN & forall a: Addr do !Names(a, leave_core) endforall
==>
begin
  leave_phase := LV_WAIT_SNOOP;
end;

rule "leave: named snoops drained, mask cleared"
  leave_phase = LV_WAIT_SNOOP
  & forall a: Addr do
      !net[a][leave_core][SNP_INV].valid
      & !net[a][leave_core][SNP_FWD_SHARED].valid
      & !net[a][leave_core][SNP_FWD_UNIQUE].valid
      & !net[a][leave_core][SNP_TO_HOME].valid
    endforall
==>
begin
  mask[leave_core] := false;
  leave_phase := LV_WAIT_BCAST;
end;

rule "leave: broadcasts delivered, DONE"
  leave_phase = LV_WAIT_BCAST
  & forall a: Addr do
      !bslot[a].live | !bslot[a].dest[leave_core]
    endforall
==>
begin
  leave_phase := LV_DONE;
end;

-- broadcasts held for a join are those not yet sent
rule "core joins between broadcasts"
  JOIN & leave_phase = LV_DONE
  & forall a: Addr do !bslot[a].live endforall
==>
begin
  mask[leave_core] := true;
  leave_phase := LV_RUN;
  undefine leave_core;
end;

-- an eviction buffer stops counting once its notice has been answered
function LiveOwner(a: Addr; c: Core): boolean;
begin
  if !Owner(cache[c][a].st) then return false; endif;
  if Evicting(cache[c][a].st) then return NoticeInFlight(a, c); endif;
  return true;
end;

-- safety

invariant "single writer or multiple readers"
  forall a: Addr do forall c: Core do
    ((cache[c][a].st = CS_E | cache[c][a].st = CS_M) ->
      forall d: Core do d = c | !Reader(cache[d][a].st) endforall)
    & (LiveOwner(a, c) -> forall d: Core do d = c | !LiveOwner(a, d) endforall)
  endforall endforall;

invariant "every copy holds the latest value"
  forall a: Addr do forall c: Core do
    (Reader(cache[c][a].st) | LiveOwner(a, c)) -> cache[c][a].val = latest[a]
  endforall endforall;

invariant "memory is current when no core owns the line"
  forall a: Addr do
    ((forall c: Core do
        !LiveOwner(a, c)
        & !net[a][c][DAT_WRITEBACK].valid
        & !net[a][c][RSPI_SNP_ACK].valid
        & !net[a][c][DAT_FWD].valid
        & !(cache[c][a].st = CS_IM & cache[c][a].data_seen)
        & !(cache[c][a].st = CS_SM & cache[c][a].data_seen)
      endforall)
     & trk[a].kind = TK_NONE) -> mem[a] = latest[a]
  endforall;

invariant "a free line's directory entry is exact"
  forall a: Addr do
    trk[a].kind != TK_NONE | dir[a].mode = MODE_UNKNOWN
    | (forall c: Core do
        (LiveOwner(a, c) -> IsOwner(a, c))
        & (dir[a].mode = MODE_INVALID ->
             !(Reader(cache[c][a].st) | (cache[c][a].st = CS_EV_S & NoticeInFlight(a, c))))
        & (dir[a].mode = MODE_POINTER ->
             ((cache[c][a].st = CS_S | cache[c][a].st = CS_SM
               | (cache[c][a].st = CS_EV_S & NoticeInFlight(a, c))) -> dir[a].shr[c]))
      endforall
      & (dir[a].mode = MODE_COUNTED -> dir[a].count = TrueCounted(a)))
  endforall;

invariant "a core outside the domain holds nothing and gets nothing"
  leave_phase != LV_DONE
  | forall a: Addr do
      cache[leave_core][a].st = CS_I
      & forall op: MsgType do ToHome(op) | !net[a][leave_core][op].valid endforall
    endforall;

-- progress

liveness "every line lock frees"
  forall a: Addr do trk[a].kind = TK_NONE endforall;

liveness "every request completes"
  forall a: Addr do forall c: Core do
    !Pending(cache[c][a].st) & !Evicting(cache[c][a].st)
  endforall endforall;

liveness "a core leave finishes"
  leave_phase = LV_RUN | leave_phase = LV_DONE;
