-- SIZES AND SWITCHES
const
  NC        : 2;      -- clusters
  NH        : 2;      -- homes, each owning one line
  NV        : 2;      -- data values
  BUF       : 1;      -- buffer depth of every channel at every hop, one message
  MAX_REQ   : 3;      -- requests in one run, re-sends not counted
  MAX_HANG  : 1;      -- clusters that stop answering in one run
  MAX_UE    : 1;      -- uncorrectable filter errors in one run
  ONE_REQ   : false;  -- one request outstanding per cluster

  -- Each switch set to true puts back a rule that the model shows to fail (make plan).
  PLAN_READMIT_ZERO : false;  -- homes re-admit one at a time, the split counts from zero when it reopens
  PLAN_READMIT_KEEP : false;  -- homes re-admit one at a time, the split keeps its counts
  PLAN_EARLY_LIVE   : false;  -- homes re-admit one at a time, every count restarts when the split reopens
  PLAN_PEER_DELAY   : false;  -- a registered copy of the other home's fence outlasts the re-admission

  -- feature set of one run, the Makefile picks these per configuration
  USE_UE      : true;
  USE_HANG    : true;
  USE_DROP    : true;   -- clusters drop shared lines silently
  USE_READMIT : true;
  ANY_CREDIT  : false;  -- a cluster may re-send with a protocol credit of the other home

type
  Clu   : scalarset(NC);
  Home  : scalarset(NH);   -- home h owns line h, so homes and lines are one symmetric set
  Val   : 0..NV-1;
  Cr    : 0..BUF;
  PCr   : 0..2;

  CState : enum { CI, CSC, CUC, CUD };
  ReqOp  : enum { R_RS, R_RU };
  FState : enum { F_I, F_S, F_U, F_ERR };
  TStage : enum { T_BCAST, T_ACTIVE };
  Cause  : enum { FC_NONE, FC_OWN, FC_PEER };
  UpCh   : enum { C_REQ, C_RSPU, C_DATU };
  DnCh   : enum { C_SNP, C_RSPD, C_DATD };
  Op     : enum { M_NONE, M_RS, M_RU, M_SNPU, M_SNPS, M_SNPRESP, M_SNPDATA, M_COMPACK, M_RETRY, M_PCRD, M_COMPDATA };

  -- LINK MESSAGES
  -- A buffer is one message, with op M_NONE when empty.
  Msg : record
    op     : Op;
    home   : Home;      -- line of a request, slice of an upstream htid, sender of a downstream message
    retry  : boolean;
    credit : Home;      -- home whose protocol credit a re-send used, for the check only
    st     : CState;
    held   : boolean;
    v      : Val;
    p      : boolean;
  end;

  -- CLUSTER
  CLine : record
    st      : CState;
    v       : Val;
    p       : boolean;
    active  : boolean;
    op      : ReqOp;
    retried : boolean;
    got     : boolean;     -- CompData in, CompAck still to send
  end;

  Cluster : record
    line     : array [Home] of CLine;
    pc       : array [Home] of PCr;    -- protocol credits per home
    unanswered : array [Home] of PCr;  -- RetryAcks without their PCrdGrant yet
    cr       : array [UpCh] of Cr;     -- link credits toward the split
    retDn    : boolean;                -- SNP, RSP down and DAT down counts still to return
    seen     : boolean;                -- a credit from the split arrived since the restart
    hung     : boolean;
    back     : boolean;                -- re-admitted after a fence
  end;

  -- HOME
  Tracker : record
    valid    : boolean;
    agent    : Clu;
    op       : ReqOp;
    stage    : TStage;
    snpOp    : Op;
    snpPend  : array [Clu] of boolean;
    snpWait  : array [Clu] of boolean;
    ownerSnp : boolean;
    owner    : Clu;
    held     : boolean;     -- an answer to the broadcast said held
    reqGone  : boolean;     -- requester fenced
    dataPend : boolean;
    compAck  : boolean;
    grant    : CState;
  end;

  HomeNode : record
    st      : FState;
    pres    : array [Clu] of boolean;
    t       : Tracker;
    resv    : array [Clu] of 0..1;
    pcrd    : array [Clu] of 0..1;
    owed    : record n : 0..NC; q : array [0..NC-1] of Clu; end;
    cr      : array [Clu] of array [DnCh] of Cr;   -- link credits toward the split
    retUp   : array [Clu] of boolean;              -- REQ, RSP up and DAT up counts still to return
    fenced  : array [Clu] of boolean;
    cause   : array [Clu] of Cause;
    armed   : array [Clu] of boolean;
    swept   : array [Clu] of boolean;
    peer    : array [Clu] of boolean;              -- fence of the other home, not yet followed
    poison  : boolean;                             -- a fence has happened since reset
  end;

var
  cl    : array [Clu] of Cluster;

  -- link split, one per cluster
  spOpen  : array [Clu] of boolean;
  spUp    : array [Clu] of array [UpCh] of Msg;                    -- from the cluster
  spDn    : array [Clu] of array [Home] of array [DnCh] of Msg;    -- from each home
  spCr    : array [Clu] of array [Home] of array [UpCh] of Cr;     -- credits toward each home
  spDnCr  : array [Clu] of array [DnCh] of Cr;                     -- credits toward the cluster
  spRetUp : array [Clu] of boolean;                                -- REQ, RSP up and DAT up counts owed to the cluster
  spRetDn : array [Clu] of array [Home] of boolean;                -- SNP, RSP down and DAT down counts owed to each home

  clIn  : array [Clu] of array [DnCh] of Msg;                   -- cluster's buffers
  hmIn  : array [Home] of array [Clu] of array [UpCh] of Msg;   -- home's buffers for each cluster
  hm    : array [Home] of HomeNode;
  mem   : array [Home] of record v : Val; p : boolean; end;
  gLast : array [Home] of Val;
  gReq  : 0..MAX_REQ;
  gHang : 0..MAX_HANG;
  gUE   : 0..MAX_UE;

-- QUEUE HELPERS
procedure Push(var x : Msg; m : Msg);
begin
  assert x.op = M_NONE "buffer overflow";
  x := m;
end;

procedure Pop(var x : Msg);
begin
  undefine x;
  x.op := M_NONE;
end;

function Held(x : Msg) : Cr;
begin
  return (x.op = M_NONE) ? 0 : 1;
end;

procedure AddCredit(var x : Cr);
begin
  assert x < BUF "credit count exceeds the buffers";
  x := x + 1;
end;

-- the full count of a channel, returned after a reset or a reopening
procedure AddCount(var x : Cr);
begin
  assert x = 0 "credit count exceeds the buffers";
  x := BUF;
end;

-- ISOLATION AND REOPENING
procedure ClearCluster(c : Clu);
begin
  for l : Home do
    undefine cl[c].line[l];
    cl[c].line[l].st := CI;
    cl[c].line[l].active := false;
    cl[c].pc[l] := 0;
    cl[c].unanswered[l] := 0;
  endfor;
  for u : UpCh do cl[c].cr[u] := 0; endfor;
  for d : DnCh do Pop(clIn[c][d]); endfor;
  cl[c].retDn := false;
  cl[c].seen := false;
end;

-- The split stops the link and holds every count at zero until it reopens.
procedure Isolate(c : Clu);
begin
  spOpen[c] := false;
  for u : UpCh do Pop(spUp[c][u]); endfor;
  for h : Home do
    for d : DnCh do Pop(spDn[c][h][d]); endfor;
    if !PLAN_READMIT_KEEP then
      for u : UpCh do spCr[c][h][u] := 0; endfor;
    endif;
    spRetDn[c][h] := false;
  endfor;
  for d : DnCh do spDnCr[c][d] := 0; endfor;
  spRetUp[c] := false;
  ClearCluster(c);
end;

-- A home's own side of the link, as after reset: no credit toward the split, its own counts to return.
procedure RestartHome(h : Home; c : Clu);
begin
  for d : DnCh do hm[h].cr[c][d] := 0; endfor;
  hm[h].retUp[c] := true;
end;

procedure Reopen(c : Clu);
begin
  spOpen[c] := true;
  spRetUp[c] := true;
  for d : DnCh do spDnCr[c][d] := 0; endfor;
  cl[c].retDn := true;
  cl[c].seen := false;
  cl[c].back := true;
  for h : Home do
    assert forall u : UpCh do hmIn[h][c][u].op = M_NONE endforall "home buffer not empty at the reopening";
    if !PLAN_READMIT_ZERO & !PLAN_READMIT_KEEP then
      hm[h].fenced[c] := false;
      hm[h].armed[c] := false;
      hm[h].cause[c] := FC_NONE;
      RestartHome(h, c);
    endif;
    if !PLAN_READMIT_KEEP then
      for u : UpCh do spCr[c][h][u] := 0; endfor;
    endif;
    spRetDn[c][h] := true;
    if !PLAN_PEER_DELAY then hm[h].peer[c] := false; endif;
  endfor;
end;

-- SENDING
procedure SendUp(c : Clu; u : UpCh; m : Msg);
begin
  assert cl[c].cr[u] > 0 "cluster sent without a link credit";
  cl[c].cr[u] := cl[c].cr[u] - 1;
  Push(spUp[c][u], m);
end;

-- Messages for a cluster this home has fenced are discarded as issued, and the split discards what
-- reaches it while the link is isolated, returning no credit.
procedure SendDn(h : Home; c : Clu; d : DnCh; m : Msg);
begin
  if hm[h].fenced[c] then return; endif;
  assert hm[h].cr[c][d] > 0 "home sent without a link credit";
  hm[h].cr[c][d] := hm[h].cr[c][d] - 1;
  if !spOpen[c] then return; endif;
  Push(spDn[c][h][d], m);
end;

procedure ReturnUp(h : Home; c : Clu; u : UpCh);
begin
  if spOpen[c] | PLAN_READMIT_KEEP then AddCredit(spCr[c][h][u]); endif;
end;

function CanSendDn(h : Home; c : Clu; d : DnCh) : boolean;
begin
  return hm[h].fenced[c] | hm[h].cr[c][d] > 0;
end;

procedure SendRetry(h : Home; c : Clu);
var m : Msg;
begin
  undefine m;
  m.op := M_RETRY; m.home := h;
  SendDn(h, c, C_RSPD, m);
end;

-- PREDICATES
function Live(h : Home; c : Clu) : boolean;
begin
  return !hm[h].fenced[c];
end;

function SnoopsOut(h : Home) : boolean;
begin
  return exists c : Clu do hm[h].t.snpPend[c] | hm[h].t.snpWait[c] endexists;
end;

function FreeTrk(h : Home) : boolean;   -- tracker free beyond the reservations
begin
  return !hm[h].t.valid & forall c : Clu do hm[h].resv[c] = 0 endforall;
end;

function Idle(c : Clu) : boolean;
begin
  return forall l : Home do !cl[c].line[l].active endforall;
end;

-- something of this home that only the cluster can end
function Waits(h : Home; c : Clu) : boolean;
begin
  if hm[h].resv[c] > 0 | hm[h].pcrd[c] > 0 then return true; endif;
  if !hm[h].t.valid then return false; endif;
  if hm[h].t.snpPend[c] | hm[h].t.snpWait[c] then return true; endif;
  return hm[h].t.agent = c & !hm[h].t.reqGone & (hm[h].t.dataPend | hm[h].t.compAck);
end;

-- OWED ORDER
procedure OwedPush(h : Home; c : Clu);
begin
  hm[h].owed.q[hm[h].owed.n] := c;
  hm[h].owed.n := hm[h].owed.n + 1;
end;

procedure OwedRemove(h : Home; c : Clu);
var n : 0..NC; q : array [0..NC-1] of Clu;
begin
  n := 0;
  undefine q;
  for i : 0..NC-1 do
    if i < hm[h].owed.n then
      if hm[h].owed.q[i] != c then q[n] := hm[h].owed.q[i]; n := n + 1; endif;
    endif;
  endfor;
  hm[h].owed.q := q;
  hm[h].owed.n := n;
end;

procedure GrantOwed(h : Home);
var c : Clu;
begin
  if hm[h].owed.n > 0 & FreeTrk(h) then
    c := hm[h].owed.q[0];
    OwedRemove(h, c);
    hm[h].resv[c] := 1;
    hm[h].pcrd[c] := 1;
  endif;
end;

-- LOOKUP
procedure PoisonMem(h : Home);
begin
  mem[h].v := 0;
  mem[h].p := true;
end;

procedure Snoop(h : Home; c : Clu; op : Op);
begin
  hm[h].t.snpOp := op;
  hm[h].t.snpPend[c] := true;
end;

procedure Decide(h : Home);
var a : Clu; o : Clu; rs : boolean;
begin
  a := hm[h].t.agent;
  rs := hm[h].t.op = R_RS;
  hm[h].t.stage := T_ACTIVE;

  switch hm[h].st
  case F_ERR:
    hm[h].t.stage := T_BCAST;
    for c : Clu do
      if c != a & Live(h, c) then Snoop(h, c, M_SNPU); endif;
    endfor;
    return;

  case F_I:
    hm[h].st := rs ? F_S : F_U;
    for c : Clu do hm[h].pres[c] := (c = a); endfor;

  case F_S:
    if rs then
      hm[h].pres[a] := true;
    else
      for c : Clu do
        if hm[h].pres[c] & c != a & Live(h, c) then Snoop(h, c, M_SNPU); endif;
      endfor;
      hm[h].st := F_U;
      for c : Clu do hm[h].pres[c] := (c = a); endfor;
    endif;

  case F_U:
    for c : Clu do if hm[h].pres[c] then o := c; endif; endfor;
    assert o != a "request from the owner";
    if Live(h, o) then
      Snoop(h, o, rs ? M_SNPS : M_SNPU);
      hm[h].t.ownerSnp := true;
      hm[h].t.owner := o;
    else
      PoisonMem(h);
    endif;
    hm[h].st := rs ? F_S : F_U;
    for c : Clu do hm[h].pres[c] := (c = a) | (rs & c = o & Live(h, o)); endfor;
  endswitch;

  hm[h].t.dataPend := true;
  hm[h].t.grant := rs ? CSC : CUC;
end;

-- Every live holder has been invalidated, so the entry is exact again. Without a held answer after a
-- fence the line may have been dirty in the fenced cluster.
procedure EndBroadcast(h : Home);
begin
  if !hm[h].t.held & hm[h].poison then PoisonMem(h); endif;
  hm[h].st := F_I;
  undefine hm[h].pres;
  if hm[h].t.reqGone then
    hm[h].t.stage := T_ACTIVE;
  else
    Decide(h);
  endif;
end;

procedure OpenTrk(h : Home; c : Clu; op : ReqOp);
begin
  assert !hm[h].t.valid "no tracker for an accepted request";
  undefine hm[h].t;
  hm[h].t.valid := true;
  hm[h].t.agent := c;
  hm[h].t.op := op;
  for i : Clu do hm[h].t.snpPend[i] := false; hm[h].t.snpWait[i] := false; endfor;
  hm[h].t.ownerSnp := false;
  hm[h].t.held := false;
  hm[h].t.reqGone := false;
  hm[h].t.dataPend := false;
  hm[h].t.compAck := false;
  Decide(h);
end;

procedure CloseTrk(h : Home);
begin
  undefine hm[h].t;
  hm[h].t.valid := false;
  GrantOwed(h);
end;

-- FENCE
procedure Fence(h : Home; f : Clu; cause : Cause);
begin
  if cause = FC_OWN then
    assert cl[f].hung "timeout of a cluster that has not stopped";
  else
    assert exists g : Home do g != h & hm[g].fenced[f] endexists "peer fence without a fence at the other home";
  endif;

  hm[h].fenced[f] := true;
  hm[h].cause[f] := cause;
  hm[h].swept[f] := false;
  hm[h].armed[f] := false;
  hm[h].poison := true;
  if !PLAN_PEER_DELAY then hm[h].peer[f] := false; endif;
  for g : Home do
    if g != h & (!hm[g].fenced[f] | PLAN_PEER_DELAY) then hm[g].peer[f] := true; endif;
  endfor;
  if spOpen[f] then Isolate(f); endif;

  -- own side of the link
  for u : UpCh do Pop(hmIn[h][f][u]); endfor;
  for d : DnCh do hm[h].cr[f][d] := 0; endfor;
  hm[h].retUp[f] := false;
  hm[h].resv[f] := 0;
  hm[h].pcrd[f] := 0;
  OwedRemove(h, f);

  -- snoops answered on its behalf, its own request ended
  if hm[h].t.valid then
    if hm[h].t.snpPend[f] | hm[h].t.snpWait[f] then
      hm[h].t.snpPend[f] := false;
      hm[h].t.snpWait[f] := false;
      if hm[h].t.ownerSnp & hm[h].t.owner = f then PoisonMem(h); endif;
    endif;
    if hm[h].t.agent = f then
      hm[h].t.reqGone := true;
      hm[h].t.dataPend := false;
      hm[h].t.compAck := false;
    endif;
  endif;

  GrantOwed(h);
end;

-- START
-- The run starts after the credit exchange that follows reset.
startstate "reset"
begin
  for c : Clu do
    ClearCluster(c);
    for u : UpCh do cl[c].cr[u] := BUF; endfor;
    cl[c].seen := true;
    cl[c].hung := false;
    cl[c].back := false;
    spOpen[c] := true;
    for u : UpCh do Pop(spUp[c][u]); endfor;
    for h : Home do
      for d : DnCh do Pop(spDn[c][h][d]); endfor;
      for u : UpCh do spCr[c][h][u] := BUF; endfor;
      spRetDn[c][h] := false;
    endfor;
    for d : DnCh do spDnCr[c][d] := BUF; endfor;
    spRetUp[c] := false;
  endfor;
  for h : Home do
    undefine hm[h];
    hm[h].st := F_I;
    hm[h].t.valid := false;
    hm[h].owed.n := 0;
    hm[h].poison := false;
    for c : Clu do
      for u : UpCh do Pop(hmIn[h][c][u]); endfor;
      for d : DnCh do hm[h].cr[c][d] := BUF; endfor;
      hm[h].retUp[c] := false;
      hm[h].resv[c] := 0;
      hm[h].pcrd[c] := 0;
      hm[h].fenced[c] := false;
      hm[h].cause[c] := FC_NONE;
      hm[h].armed[c] := false;
      hm[h].swept[c] := false;
      hm[h].peer[c] := false;
    endfor;
    mem[h].v := 0;
    mem[h].p := false;
    gLast[h] := 0;
  endfor;
  gReq := 0;
  gHang := 0;
  gUE := 0;
end;

-- CLUSTER REQUESTS
ruleset c : Clu; l : Home do

  rule "cluster read shared"
    !cl[c].hung & !cl[c].line[l].active & (!ONE_REQ | Idle(c)) & cl[c].line[l].st = CI
    & cl[c].cr[C_REQ] > 0 & gReq < MAX_REQ
  ==>
  var m : Msg;
  begin
    gReq := gReq + 1;
    cl[c].line[l].active := true; cl[c].line[l].op := R_RS;
    cl[c].line[l].retried := false; cl[c].line[l].got := false;
    undefine m;
    m.op := M_RS; m.home := l; m.retry := true;
    SendUp(c, C_REQ, m);
  end;

  rule "cluster read unique"
    !cl[c].hung & !cl[c].line[l].active & (!ONE_REQ | Idle(c)) & cl[c].line[l].st = CI
    & cl[c].cr[C_REQ] > 0 & gReq < MAX_REQ
  ==>
  var m : Msg;
  begin
    gReq := gReq + 1;
    cl[c].line[l].active := true; cl[c].line[l].op := R_RU;
    cl[c].line[l].retried := false; cl[c].line[l].got := false;
    undefine m;
    m.op := M_RU; m.home := l; m.retry := true;
    SendUp(c, C_REQ, m);
  end;

  rule "cluster store"
    !cl[c].hung & !cl[c].line[l].active & cl[c].line[l].st = CUC & !cl[c].line[l].p
  ==>
  begin
    cl[c].line[l].v := (cl[c].line[l].v + 1) % NV;
    cl[c].line[l].st := CUD;
    gLast[l] := cl[c].line[l].v;
  end;

  rule "cluster drops shared copy"
    USE_DROP & !cl[c].hung & !cl[c].line[l].active & cl[c].line[l].st = CSC
  ==>
  begin
    cl[c].line[l].st := CI;
    undefine cl[c].line[l].v;
    undefine cl[c].line[l].p;
  end;

  rule "cluster sends CompAck"
    !cl[c].hung & cl[c].line[l].active & cl[c].line[l].got & cl[c].cr[C_RSPU] > 0
  ==>
  var m : Msg;
  begin
    undefine m;
    m.op := M_COMPACK; m.home := l;
    SendUp(c, C_RSPU, m);
    cl[c].line[l].active := false;
    undefine cl[c].line[l].op; undefine cl[c].line[l].retried; undefine cl[c].line[l].got;
  end;

endruleset;

-- The credit spent must belong to the request's home. ANY_CREDIT lets the cluster break that rule to
-- show what the home then does.
ruleset c : Clu; l : Home; g : Home do
  rule "cluster re-sends a retried request"
    !cl[c].hung & cl[c].line[l].active & cl[c].line[l].retried
    & (g = l | ANY_CREDIT) & cl[c].pc[g] > 0 & cl[c].cr[C_REQ] > 0
  ==>
  var m : Msg;
  begin
    cl[c].pc[g] := cl[c].pc[g] - 1;
    cl[c].line[l].retried := false;
    undefine m;
    m.op := (cl[c].line[l].op = R_RS) ? M_RS : M_RU;
    m.home := l; m.retry := false; m.credit := g;
    SendUp(c, C_REQ, m);
  end;
endruleset;

-- CLUSTER RECEIVES
ruleset c : Clu do

  rule "cluster answers a snoop"
    !cl[c].hung & clIn[c][C_SNP].op != M_NONE
    & (cl[c].line[clIn[c][C_SNP].home].st = CUD -> cl[c].cr[C_DATU] > 0)
    & (cl[c].line[clIn[c][C_SNP].home].st != CUD -> cl[c].cr[C_RSPU] > 0)
  ==>
  var m : Msg; a : Msg; l : Home; s : CState;
  begin
    m := clIn[c][C_SNP];
    Pop(clIn[c][C_SNP]);
    AddCredit(spDnCr[c][C_SNP]);
    l := m.home;
    s := cl[c].line[l].st;
    assert m.op = M_SNPU | m.op = M_SNPS "unexpected snoop";

    undefine a;
    a.home := l;
    if s = CUD then
      a.op := M_SNPDATA; a.v := cl[c].line[l].v; a.p := cl[c].line[l].p;
      SendUp(c, C_DATU, a);
    else
      a.op := M_SNPRESP; a.held := s != CI;
      SendUp(c, C_RSPU, a);
    endif;

    if m.op = M_SNPU | s = CI then
      cl[c].line[l].st := CI;
      undefine cl[c].line[l].v;
      undefine cl[c].line[l].p;
    else
      cl[c].line[l].st := CSC;
    endif;
  end;

  rule "cluster takes RSP down"
    !cl[c].hung & clIn[c][C_RSPD].op != M_NONE
  ==>
  var m : Msg; l : Home;
  begin
    m := clIn[c][C_RSPD];
    Pop(clIn[c][C_RSPD]);
    AddCredit(spDnCr[c][C_RSPD]);
    l := m.home;
    switch m.op
    case M_RETRY:
      assert cl[c].line[l].active & !cl[c].line[l].retried & !cl[c].line[l].got "unexpected RetryAck";
      cl[c].line[l].retried := true;
      assert cl[c].unanswered[l] < 2 "RetryAck count overflow";
      cl[c].unanswered[l] := cl[c].unanswered[l] + 1;
    case M_PCRD:
      assert cl[c].unanswered[l] > 0 "PCrdGrant without a RetryAck of its home";
      cl[c].unanswered[l] := cl[c].unanswered[l] - 1;
      assert cl[c].pc[l] < 2 "protocol credit overflow";
      cl[c].pc[l] := cl[c].pc[l] + 1;
    else
      error "unexpected message on RSP down";
    endswitch;
  end;

  rule "cluster takes DAT down"
    !cl[c].hung & clIn[c][C_DATD].op != M_NONE
  ==>
  var m : Msg; l : Home;
  begin
    m := clIn[c][C_DATD];
    Pop(clIn[c][C_DATD]);
    AddCredit(spDnCr[c][C_DATD]);
    l := m.home;
    assert m.op = M_COMPDATA "unexpected message on DAT down";
    assert cl[c].line[l].active & !cl[c].line[l].retried & !cl[c].line[l].got "unexpected CompData";
    assert m.p | m.v = gLast[l] "stale data returned to a cluster";
    cl[c].line[l].got := true;
    cl[c].line[l].st := m.st;
    cl[c].line[l].v := m.v;
    cl[c].line[l].p := m.p;
  end;

  -- as after its own reset, once it has seen a credit from the split
  rule "cluster returns its SNP, RSP down and DAT down credits"
    !cl[c].hung & cl[c].retDn & cl[c].seen
  ==>
  begin
    for d : DnCh do AddCount(spDnCr[c][d]); endfor;
    cl[c].retDn := false;
  end;

  rule "cluster stops answering"
    USE_HANG & !cl[c].hung & gHang < MAX_HANG
  ==>
  begin
    cl[c].hung := true;
    gHang := gHang + 1;
  end;

endruleset;

-- LINK SPLIT
ruleset c : Clu; u : UpCh do
  rule "split passes an upstream flit to its home"
    spOpen[c] & spUp[c][u].op != M_NONE & spCr[c][spUp[c][u].home][u] > 0
  ==>
  var m : Msg; h : Home;
  begin
    m := spUp[c][u];
    h := m.home;
    Pop(spUp[c][u]);
    AddCredit(cl[c].cr[u]);
    spCr[c][h][u] := spCr[c][h][u] - 1;
    Push(hmIn[h][c][u], m);
  end;
endruleset;

-- Any home's head may go next, so every merge order is explored, and each home's order is kept.
ruleset c : Clu; h : Home; d : DnCh do
  rule "split merges a downstream flit"
    spOpen[c] & spDn[c][h][d].op != M_NONE & spDnCr[c][d] > 0
  ==>
  begin
    Push(clIn[c][d], spDn[c][h][d]);
    Pop(spDn[c][h][d]);
    spDnCr[c][d] := spDnCr[c][d] - 1;
    AddCredit(hm[h].cr[c][d]);
  end;
endruleset;

ruleset c : Clu do
  rule "split returns REQ, RSP up and DAT up credits to the cluster"
    spOpen[c] & spRetUp[c]
  ==>
  begin
    for u : UpCh do AddCount(cl[c].cr[u]); endfor;
    spRetUp[c] := false;
    cl[c].seen := true;
  end;
endruleset;

ruleset c : Clu; h : Home do
  rule "split returns SNP, RSP down and DAT down credits to a home"
    spRetDn[c][h] & !hm[h].fenced[c]
  ==>
  begin
    for d : DnCh do AddCount(hm[h].cr[c][d]); endfor;
    spRetDn[c][h] := false;
  end;

  -- pulses to an isolated split
  rule "home returns REQ, RSP up and DAT up credits to the split"
    hm[h].retUp[c] & !hm[h].fenced[c]
  ==>
  begin
    if spOpen[c] | PLAN_READMIT_KEEP then
      for u : UpCh do AddCount(spCr[c][h][u]); endfor;
    endif;
    hm[h].retUp[c] := false;
  end;
endruleset;

-- HOME INGRESS
-- A re-sent request without a reservation here is never retried. It waits at the head until no agent
-- is owed a tracker and one is free beyond the reservations.
function IngressReady(h : Home; c : Clu) : boolean;
var m : Msg;
begin
  m := hmIn[h][c][C_REQ];
  return (!m.retry & hm[h].resv[c] > 0)
       | (FreeTrk(h) & hm[h].owed.n = 0)
       | (m.retry & CanSendDn(h, c, C_RSPD));
end;

ruleset h : Home; c : Clu do

  rule "home takes a request"
    hmIn[h][c][C_REQ].op != M_NONE & !hm[h].fenced[c] & IngressReady(h, c)
  ==>
  var m : Msg;
  begin
    m := hmIn[h][c][C_REQ];
    Pop(hmIn[h][c][C_REQ]);
    ReturnUp(h, c, C_REQ);
    assert m.home = h "request routed to the wrong home";
    if !m.retry & !ANY_CREDIT then
      assert m.credit = h "protocol credit of another home used";
    endif;

    if !m.retry & hm[h].resv[c] > 0 then
      hm[h].resv[c] := 0;
    elsif FreeTrk(h) & hm[h].owed.n = 0 then
    else
      assert m.retry "request with allow_retry 0 retried";
      SendRetry(h, c);
      OwedPush(h, c);
      return;
    endif;
    OpenTrk(h, c, (m.op = M_RS) ? R_RS : R_RU);
  end;

  rule "home sends PCrdGrant"
    hm[h].pcrd[c] > 0 & !hm[h].fenced[c] & hm[h].cr[c][C_RSPD] > 0
  ==>
  var m : Msg;
  begin
    hm[h].pcrd[c] := 0;
    undefine m;
    m.op := M_PCRD; m.home := h;
    SendDn(h, c, C_RSPD, m);
  end;

  rule "home sends a snoop"
    hm[h].t.valid & hm[h].t.snpPend[c] & CanSendDn(h, c, C_SNP)
  ==>
  var m : Msg;
  begin
    undefine m;
    m.op := hm[h].t.snpOp; m.home := h;
    SendDn(h, c, C_SNP, m);
    hm[h].t.snpPend[c] := false;
    hm[h].t.snpWait[c] := true;
  end;

  rule "home takes RSP up"
    hmIn[h][c][C_RSPU].op != M_NONE
  ==>
  var m : Msg;
  begin
    m := hmIn[h][c][C_RSPU];
    Pop(hmIn[h][c][C_RSPU]);
    ReturnUp(h, c, C_RSPU);
    assert m.home = h "response routed to the wrong home";
    assert hm[h].t.valid "response to a free tracker";
    switch m.op
    case M_COMPACK:
      assert hm[h].t.agent = c & hm[h].t.compAck "unexpected CompAck";
      hm[h].t.compAck := false;
    case M_SNPRESP:
      assert hm[h].t.snpWait[c] "unexpected SnpResp";
      hm[h].t.snpWait[c] := false;
      if m.held then hm[h].t.held := true; endif;
    else
      error "unexpected message on RSP up";
    endswitch;
  end;

  rule "home takes DAT up"
    hmIn[h][c][C_DATU].op != M_NONE
  ==>
  var m : Msg;
  begin
    m := hmIn[h][c][C_DATU];
    Pop(hmIn[h][c][C_DATU]);
    ReturnUp(h, c, C_DATU);
    assert m.home = h "data routed to the wrong home";
    assert m.op = M_SNPDATA & hm[h].t.valid & hm[h].t.snpWait[c] "unexpected SnpRespData";
    hm[h].t.snpWait[c] := false;
    hm[h].t.held := true;
    mem[h].v := m.v;
    mem[h].p := m.p;
  end;

endruleset;

-- HOME TRACKER
ruleset h : Home do

  rule "broadcast complete, lookup again"
    hm[h].t.valid & hm[h].t.stage = T_BCAST & !SnoopsOut(h)
  ==>
  begin
    EndBroadcast(h);
  end;

  rule "home sends CompData"
    hm[h].t.valid & hm[h].t.stage = T_ACTIVE & hm[h].t.dataPend & !SnoopsOut(h)
    & CanSendDn(h, hm[h].t.agent, C_DATD)
  ==>
  var m : Msg;
  begin
    undefine m;
    m.op := M_COMPDATA; m.home := h; m.st := hm[h].t.grant;
    m.v := mem[h].v; m.p := mem[h].p;
    SendDn(h, hm[h].t.agent, C_DATD, m);
    hm[h].t.dataPend := false;
    hm[h].t.compAck := true;
  end;

  rule "tracker closes"
    hm[h].t.valid & hm[h].t.stage = T_ACTIVE & !SnoopsOut(h) & !hm[h].t.dataPend & !hm[h].t.compAck
  ==>
  begin
    CloseTrk(h);
  end;

  rule "uncorrectable filter error"
    USE_UE & gUE < MAX_UE & hm[h].st != F_ERR
  ==>
  begin
    gUE := gUE + 1;
    hm[h].st := F_ERR;
    undefine hm[h].pres;
  end;

endruleset;

-- FENCING
-- A timer expires only when the cluster cannot answer: it has stopped, or the split has isolated it.
ruleset h : Home; c : Clu do

  rule "agent timeout fences a cluster"
    !hm[h].fenced[c] & (cl[c].hung | !spOpen[c]) & Waits(h, c)
  ==>
  begin
    Fence(h, c, FC_OWN);
  end;

  rule "peer fence"
    hm[h].peer[c] & !hm[h].fenced[c]
  ==>
  begin
    Fence(h, c, FC_PEER);
  end;

  rule "sweep"
    hm[h].fenced[c] & !hm[h].swept[c] & !hm[h].t.valid
  ==>
  begin
    if (hm[h].st = F_S | hm[h].st = F_U) & hm[h].pres[c] then
      if hm[h].st = F_U then
        PoisonMem(h);
        hm[h].st := F_I;
        undefine hm[h].pres;
      else
        hm[h].pres[c] := false;
        if forall i : Clu do !hm[h].pres[i] endforall then
          hm[h].st := F_I;
          undefine hm[h].pres;
        endif;
      endif;
    endif;
    hm[h].swept[c] := true;
  end;

  -- Software writes READMIT only after it has restarted the cluster.
  rule "software writes READMIT"
    USE_READMIT & hm[h].fenced[c] & hm[h].swept[c] & !hm[h].armed[c] & !cl[c].hung & !spOpen[c]
    & !(hm[h].t.valid & hm[h].t.agent = c)
  ==>
  begin
    if PLAN_READMIT_ZERO | PLAN_READMIT_KEEP | PLAN_EARLY_LIVE then
      hm[h].fenced[c] := false;
      hm[h].cause[c] := FC_NONE;
      hm[h].peer[c] := false;
      if !PLAN_EARLY_LIVE then RestartHome(h, c); endif;
    else
      hm[h].armed[c] := true;
    endif;
  end;

endruleset;

ruleset c : Clu do

  rule "software restarts a fenced cluster"
    USE_READMIT & cl[c].hung & forall h : Home do hm[h].fenced[c] endforall
  ==>
  begin
    cl[c].hung := false;
  end;

  -- one event for both homes and the split
  rule "joint re-admission"
    !spOpen[c] & !cl[c].hung
    & forall h : Home do
        (PLAN_READMIT_ZERO | PLAN_READMIT_KEEP | PLAN_EARLY_LIVE) ? !hm[h].fenced[c] : hm[h].armed[c]
      endforall
  ==>
  begin
    Reopen(c);
  end;

endruleset;

-- INVARIANTS
invariant "one writer or many readers"
  forall l : Home do forall a : Clu do forall b : Clu do
    (a != b & (cl[a].line[l].st = CUC | cl[a].line[l].st = CUD)) -> cl[b].line[l].st = CI
  endforall endforall endforall;

invariant "presence at each home covers every holder"
  forall c : Clu do forall l : Home do
    cl[c].line[l].st != CI
    -> ( hm[l].st = F_ERR
       | ((hm[l].st = F_S | hm[l].st = F_U) & hm[l].pres[c])
       | (hm[l].t.valid & (hm[l].t.snpPend[c] | hm[l].t.snpWait[c])) )
  endforall endforall;

invariant "a U entry names one owner"
  forall h : Home do
    hm[h].st = F_U -> forall a : Clu do forall b : Clu do
      (a != b & hm[h].pres[a]) -> !hm[h].pres[b] endforall endforall
  endforall;

invariant "cached data is the last written value"
  forall c : Clu do forall l : Home do
    (cl[c].line[l].st != CI & !cl[c].line[l].p) -> cl[c].line[l].v = gLast[l]
  endforall endforall;

-- A count plus what sits in the receiver's buffer plus what is still to be returned is the buffer depth.
invariant "link credits of an open link add up to the buffers"
  forall c : Clu do spOpen[c] ->
    ( forall u : UpCh do cl[c].cr[u] + Held(spUp[c][u]) + (spRetUp[c] ? BUF : 0) = BUF endforall
    & forall d : DnCh do spDnCr[c][d] + Held(clIn[c][d]) + (cl[c].retDn ? BUF : 0) = BUF endforall
    & forall h : Home do hm[h].fenced[c] |
        ( forall u : UpCh do spCr[c][h][u] + Held(hmIn[h][c][u]) + (hm[h].retUp[c] ? BUF : 0) = BUF endforall
        & forall d : DnCh do hm[h].cr[c][d] + Held(spDn[c][h][d]) + (spRetDn[c][h] ? BUF : 0) = BUF endforall )
      endforall )
  endforall;

invariant "protocol credits of each home match its retried requests"
  ANY_CREDIT | forall c : Clu do forall l : Home do
    cl[c].pc[l] + cl[c].unanswered[l] = ((cl[c].line[l].active & cl[c].line[l].retried) ? 1 : 0)
  endforall endforall;

-- Written for the chosen rules only, since the plans re-admit homes one at a time.
invariant "the split is isolated exactly while a home fences the cluster"
  PLAN_READMIT_ZERO | PLAN_READMIT_KEEP | PLAN_EARLY_LIVE
  | forall c : Clu do !spOpen[c] = exists h : Home do hm[h].fenced[c] endexists endforall;

invariant "armed only while fenced and swept"
  forall h : Home do forall c : Clu do
    hm[h].armed[c] -> (hm[h].fenced[c] & hm[h].swept[c])
  endforall endforall;

-- DRAIN
-- The request budget makes every path finite, so a state without an enabled rule that is not drained
-- is a hang. The verifier runs with stuck-state detection and this rule keeps drained states live.
function Drained() : boolean;
begin
  return forall h : Home do
           !hm[h].t.valid & forall c : Clu do hm[h].resv[c] = 0 & hm[h].pcrd[c] = 0 endforall
         endforall
       & forall c : Clu do
           cl[c].hung | (spOpen[c] & Idle(c))
         endforall;
end;

rule "drained"
  Drained()
==>
begin
end;

-- CORNER CASES
-- Two requests of each cluster are needed, one holding each home's tracker and one retried there.
cover "RetryAck from one home and PCrdGrant from the other in flight to one cluster"
  MAX_REQ < 4 | exists c : Clu do exists a : Home do exists b : Home do
    a != b
    & ( spDn[c][a][C_RSPD].op = M_RETRY | (clIn[c][C_RSPD].op = M_RETRY & clIn[c][C_RSPD].home = a) )
    & ( spDn[c][b][C_RSPD].op = M_PCRD | (clIn[c][C_RSPD].op = M_PCRD & clIn[c][C_RSPD].home = b) )
  endexists endexists endexists;

cover "cluster fenced by a home on its own timeout"
  !USE_HANG | exists h : Home do exists c : Clu do hm[h].cause[c] = FC_OWN endexists endexists;

cover "peer fence"
  !USE_HANG | exists h : Home do exists c : Clu do hm[h].cause[c] = FC_PEER endexists endexists;

cover "both homes fence on their own timeouts"
  !USE_HANG | exists c : Clu do forall h : Home do hm[h].cause[c] = FC_OWN endforall endexists;

cover "armed at one home while the other has not armed"
  !USE_READMIT | PLAN_READMIT_ZERO | PLAN_READMIT_KEEP | PLAN_EARLY_LIVE
  | exists c : Clu do exists a : Home do exists b : Home do
      hm[a].armed[c] & !hm[b].armed[c] & hm[b].fenced[c]
    endexists endexists endexists;

cover "armed at both homes, before the re-admission"
  !USE_READMIT | PLAN_READMIT_ZERO | PLAN_READMIT_KEEP | PLAN_EARLY_LIVE
  | exists c : Clu do forall h : Home do hm[h].armed[c] endforall endexists;

cover "broadcast while a cluster is armed"
  !USE_READMIT | !USE_UE | exists h : Home do exists c : Clu do
    hm[h].armed[c] & hm[h].t.valid & hm[h].t.stage = T_BCAST
  endexists endexists;

cover "re-admitted cluster holds a line again"
  !USE_READMIT | exists c : Clu do exists l : Home do
    cl[c].back & cl[c].line[l].st != CI
  endexists endexists;

cover "re-sent request waits at a home where it holds no reservation"
  !ANY_CREDIT | exists h : Home do exists c : Clu do
    hmIn[h][c][C_REQ].op != M_NONE & !hmIn[h][c][C_REQ].retry & hm[h].resv[c] = 0
    & !(FreeTrk(h) & hm[h].owed.n = 0)
  endexists endexists;
