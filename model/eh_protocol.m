-- SIZES AND SWITCHES
const
  NC        : 2;      -- clusters
  NL        : 2;      -- line addresses, all in one set
  NW        : 1;      -- ways of the set
  NV        : 3;      -- data values
  AGENT_TRK : 2;      -- trackers agent requests may hold
  INT_TRK   : 1;      -- internal trackers, for victims
  NT        : AGENT_TRK + INT_TRK;
  IO_OPS    : 2;      -- I/O requests in flight, one AXI ID for writes
  CAP       : 2;      -- deepest link channel
  REQ_CAP   : 2;
  SNP_CAP   : 1;
  RSPU_CAP  : 1;
  RSPD_CAP  : 2;
  DATU_CAP  : 1;
  DATD_CAP  : 1;
  MAX_UE    : 1;      -- uncorrectable filter errors in one run
  MAX_HANG  : 1;      -- clusters that stop answering in one run
  MAX_CRED  : 2;
  ONE_REQ   : true;   -- one read, CleanUnique or atomic outstanding per cluster, beside its evictions
  MAX_REQ   : 3;      -- requests in one run, evictions beyond it only to flush a set with ERR ways

  -- Each switch set to true puts back a rule that the model shows to fail (make plan).
  PLAN_CU_ERR      : false;  -- CleanUnique counts as held and is left out of the ERR broadcast
  PLAN_RESERVATION : false;  -- a request with allow_retry set may use its agent's reservation
  PLAN_IO_ORDER    : false;  -- next write of an AXI ID goes once the previous one is allocated
  PLAN_TIMER       : false;  -- CompAck timer runs from the CompData, before the InvAcks are in
  PLAN_FENCE_ERR   : false;  -- ERR ways are not treated as a fenced cluster's lost lines
  PLAN_RESV_TIMER  : false;  -- only a tracker's wait runs the agent timer, a reservation does not
  PLAN_EVICT_HELD  : false;  -- an Evict's buffered clean line answers snoops as held
  PLAN_ERR_PARK    : false;  -- no ERR way taken for room, a held answer takes the last one, park until the clear
  PLAN_FLUSH_RUN   : false;  -- clusters go on reading while software flushes and clears
  PLAN_READMIT     : false;  -- misses in ERR sets are poisoned only while a cluster is fenced
  PLAN_PASS_FENCE  : false;  -- a clear pass that started with none fenced ends the poison state despite a fence inside it
  PLAN_STASH_U     : false;  -- the stash fill writes U {T} and grants UC
  PLAN_STASH_BUSY  : false;  -- a way stays busy while any tracker that looked it up is open, even once written I
  PLAN_FWD_TIMER   : false;  -- the owner's timer stops at its SnpResp, before the FwdData is in

  -- feature set of one run, the Makefile picks these per configuration
  USE_IO    : true;
  USE_ATOM  : true;
  USE_UE    : true;
  USE_HANG  : true;
  USE_DROP  : true;   -- clusters drop shared lines silently, not only to flush a set with ERR ways
  USE_READMIT : false; -- software re-admits a fenced cluster once it is swept
  USE_FORCE : false;   -- software may fence a stopped cluster with FENCE_FORCE during a clear pass
  USE_STASH : false;   -- I/O writes may ask to stash their line into a cluster

type
  Clu    : scalarset(NC);   -- clusters are alike, and the I/O port is kept apart from them
  Line   : scalarset(NL);  -- every line is in the one set, so lines are symmetric
  Way    : 0..NW-1;
  Trk    : 0..NT-1;
  Val    : 0..NV-1;
  Cnt    : 0..NC;
  Depth  : 0..CAP;
  Slot   : 0..CAP-1;
  IoIdx  : 0..IO_OPS-1;

  CState  : enum { CI, CSC, CUC, CUD };
  ReqOp   : enum { R_RS, R_RU, R_CU, R_WB, R_EV, R_AT };
  SnpOp   : enum { S_INV, S_UNIQUE, S_SHARED, S_FWDS, S_FWDU, S_STASH };
  RspUpOp : enum { U_SNPRESP, U_COMPACK, U_INVACK };
  RspDnOp : enum { D_COMP, D_DBID, D_RETRY, D_PCRD, D_INVACK };
  DatUpOp : enum { U_SNPDATA, U_WRDATA, U_ATDATA, U_FWDDATA };
  DatDnOp : enum { D_COMPDATA, D_ATDATA, D_STASH };   -- D_STASH is a CompData with stash set
  FState  : enum { F_I, F_S, F_U, F_ERR };
  TOp     : enum { T_RS, T_RU, T_CU, T_WB, T_EV, T_AT, T_IOR, T_IOW, T_VIC };
  TStage  : enum { T_ALLOC, T_PARK, T_OPND, T_BCAST, T_ACTIVE };
  IoOp    : enum { IO_RD, IO_WR };
  IoStage : enum { IO_QUEUED, IO_OWED, IO_ALLOC, IO_ORDERED };
  Pool    : enum { P_AGENT, P_INT };
  Pass    : enum { PS_IDLE, PS_READ, PS_WRITTEN };   -- clear pass, before and after the set's row
  StashSt : enum { SS_NONE, SS_ASKED, SS_OFFERED, SS_FILL, SS_GRANTED };

  -- LINK MESSAGES
  ReqMsg : record
    op    : ReqOp;
    line  : Line;
    retry : boolean;
  end;

  SnpMsg : record
    op   : SnpOp;
    line : Line;
    trk  : Trk;
  end;

  RspUpMsg : record
    op     : RspUpOp;
    trk    : Trk;
    held   : boolean;
    dirty  : boolean;
    fwd    : boolean;
  end;

  RspDnMsg : record
    op   : RspDnOp;
    line : Line;
    trk  : Trk;
    ack  : Cnt;
  end;

  DatUpMsg : record
    op     : DatUpOp;
    trk    : Trk;
    st     : CState;
    still  : boolean;
    poison : boolean;
    v      : Val;
  end;

  DatDnMsg : record
    op     : DatDnOp;
    line   : Line;
    trk    : Trk;
    st     : CState;
    ack    : Cnt;
    poison : boolean;
    v      : Val;
  end;

  ReqQ    : record n : Depth; q : array [Slot] of ReqMsg;   end;
  SnpQ    : record n : Depth; q : array [Slot] of SnpMsg;   end;
  RspUpQ  : record n : Depth; q : array [Slot] of RspUpMsg; end;
  RspDnQ  : record n : Depth; q : array [Slot] of RspDnMsg; end;
  DatUpQ  : record n : Depth; q : array [Slot] of DatUpMsg; end;
  DatDnQ  : record n : Depth; q : array [Slot] of DatDnMsg; end;

  Link : record
    req   : ReqQ;
    snp   : SnpQ;
    rspUp : RspUpQ;
    rspDn : RspDnQ;
    datUp : DatUpQ;
    datDn : DatDnQ;
  end;

  -- CLUSTER
  CLine : record
    st      : CState;
    v       : Val;
    poison  : boolean;
    ebSt    : CState;      -- eviction buffer of a WriteBack or Evict
    ebV     : Val;
    ebP     : boolean;
    active  : boolean;     -- one request outstanding on this line
    op      : ReqOp;
    retried : boolean;
    got     : boolean;     -- CompData, Comp or DBIDResp received
    gSt     : CState;
    gV      : Val;
    gP      : boolean;
    ackExp  : Cnt;
    acks    : Cnt;
    trk     : Trk;
  end;

  Cluster : record
    line    : array [Line] of CLine;
    credits : 0..MAX_CRED;
    hung    : boolean;
    fenced  : boolean;
    back    : boolean;     -- re-admitted after a fence
  end;

  -- HOME
  Entry : record
    st   : FState;
    tag  : Line;
    pres : array [Clu] of boolean;
  end;

  Tracker : record
    valid     : boolean;
    op        : TOp;
    fromIo    : boolean;
    agent     : Clu;         -- requesting cluster, undefined for I/O and victims
    line      : Line;
    pool      : Pool;
    stage     : TStage;
    io        : IoIdx;
    hasWay    : boolean;
    way       : Way;
    bcastDone : boolean;
    held      : boolean;     -- an answer to the ERR broadcast said held
    fromErr   : boolean;     -- entry written into an ERR way
    reqGone   : boolean;     -- requester fenced
    snpOp     : SnpOp;
    snpPend   : array [Clu] of boolean;
    snpWait   : array [Clu] of boolean;
    countInv  : boolean;
    owner     : Clu;
    ownerSnp  : boolean;
    lossPoison: boolean;     -- WriteBack from the U owner, or missed in a set with an ERR way
    fwdResp   : boolean;
    fwdDirty  : boolean;
    fwdData   : boolean;
    slot      : boolean;
    sv        : Val;
    sp        : boolean;
    needMem   : boolean;
    dataPend  : boolean;
    compPend  : boolean;
    dbidPend  : boolean;
    dataSent  : boolean;
    grantSt   : CState;
    ack       : Cnt;
    invRelay  : Cnt;
    invDone   : Cnt;         -- SnpInvs of the grant sent or answered on the cluster's behalf
    invRelayed: Cnt;
    compAck   : boolean;
    opWait    : boolean;
    done      : boolean;     -- atomic operated, I/O read delivered, I/O write performed
    wv        : Val;
    stashSt   : StashSt;
    stashTo   : Clu;
    ioDone    : boolean;     -- B sent while the stash goes on
  end;

  IoReq : record
    active : boolean;
    op     : IoOp;
    line   : Line;
    v      : Val;
    stage  : IoStage;
    age    : IoIdx;
    stash  : boolean;
    target : Clu;
  end;

  Owed : record
    io : boolean;
    c  : Clu;
  end;

  OwedQ : record
    n : 0..NC * NL + IO_OPS;
    q : array [0..NC * NL + IO_OPS - 1] of Owed;
  end;

  -- second half of a forward's answer, still to be sent
  FwdHalf : record
    data  : boolean;     -- FwdData, else the SnpResp
    trk   : Trk;
    st    : CState;
    dirty : boolean;
    p     : boolean;
    v     : Val;
  end;

var
  cl      : array [Clu] of Cluster;
  lk      : array [Clu] of Link;
  fw      : array [Way] of Entry;
  trk     : array [Trk] of Tracker;
  chain   : array [Line] of record n : 0..NT; q : array [Trk] of Trk; end;
  mem     : array [Line] of record v : Val; p : boolean; end;
  resv    : array [Clu] of 0..AGENT_TRK;
  resvIo  : 0..AGENT_TRK;
  owed    : OwedQ;
  pcrd    : array [Clu] of 0..MAX_CRED;
  io      : array [IoIdx] of IoReq;
  ioNext  : Val;
  gLast   : array [Line] of Val;
  gAccept : array [Line] of boolean;   -- loss reported to software, data no longer compared
  gUE     : 0..MAX_UE;
  gHang   : 0..MAX_HANG;
  gReq    : 0..MAX_REQ;
  swFlush : boolean;                   -- software runs the ERR way clear sequence
  swUE    : 0..MAX_UE;                 -- FILT_UE count when the flush began
  swDone  : array [Clu] of boolean;    -- cluster has flushed its cache
  gFencePoison : boolean;              -- a fence has happened since the last clear with none fenced
  swPass  : Pass;
  swPassStart : boolean;               -- a cluster was fenced when the pass started
  swPassFence : boolean;               -- a cluster was fenced while the pass ran
  gRepeat : boolean;                   -- the flush was repeated after a new error
  gStash  : array [Line] of boolean;   -- memory holds a stash fill's line, not granted unique or written since

  -- SnpStash accepted and its CompData not yet in. Kept out of the cluster record, because a field there
  -- changes the order in which the symmetry reduction compares clusters, and so the state counts.
  stashAcc : array [Clu] of array [Line] of boolean;

  -- Undefined while nothing is owed, and kept out of the cluster record for the same reason.
  fwdOwed : array [Clu] of FwdHalf;

-- QUEUE HELPERS
procedure PopReq(var x : ReqQ);
begin
  for i : Slot do if i < CAP - 1 then x.q[i] := x.q[i + 1]; endif; endfor;
  undefine x.q[CAP - 1];
  x.n := x.n - 1;
end;

procedure PopSnp(var x : SnpQ);
begin
  for i : Slot do if i < CAP - 1 then x.q[i] := x.q[i + 1]; endif; endfor;
  undefine x.q[CAP - 1];
  x.n := x.n - 1;
end;

procedure PopRspUp(var x : RspUpQ);
begin
  for i : Slot do if i < CAP - 1 then x.q[i] := x.q[i + 1]; endif; endfor;
  undefine x.q[CAP - 1];
  x.n := x.n - 1;
end;

procedure PopRspDn(var x : RspDnQ);
begin
  for i : Slot do if i < CAP - 1 then x.q[i] := x.q[i + 1]; endif; endfor;
  undefine x.q[CAP - 1];
  x.n := x.n - 1;
end;

procedure PopDatUp(var x : DatUpQ);
begin
  for i : Slot do if i < CAP - 1 then x.q[i] := x.q[i + 1]; endif; endfor;
  undefine x.q[CAP - 1];
  x.n := x.n - 1;
end;

procedure PopDatDn(var x : DatDnQ);
begin
  for i : Slot do if i < CAP - 1 then x.q[i] := x.q[i + 1]; endif; endfor;
  undefine x.q[CAP - 1];
  x.n := x.n - 1;
end;

procedure SendSnp(c : Clu; op : SnpOp; l : Line; t : Trk);
begin
  assert lk[c].snp.n < SNP_CAP "snoop channel overflow";
  lk[c].snp.q[lk[c].snp.n].op := op;
  lk[c].snp.q[lk[c].snp.n].line := l;
  lk[c].snp.q[lk[c].snp.n].trk := t;
  lk[c].snp.n := lk[c].snp.n + 1;
end;

procedure SendRspUp(c : Clu; op : RspUpOp; t : Trk; held : boolean; dirty : boolean; fwd : boolean);
var m : RspUpMsg;
begin
  assert lk[c].rspUp.n < RSPU_CAP "RSP up overflow";
  m.op := op; m.trk := t;
  if op = U_COMPACK then
    undefine m.held; undefine m.dirty; undefine m.fwd;
  else
    m.held := held; m.dirty := dirty; m.fwd := fwd;
  endif;
  lk[c].rspUp.q[lk[c].rspUp.n] := m;
  lk[c].rspUp.n := lk[c].rspUp.n + 1;
end;

procedure SendRspDn(c : Clu; op : RspDnOp; l : Line; t : Trk; ack : Cnt);
var m : RspDnMsg;
begin
  if cl[c].fenced then return; endif;
  assert lk[c].rspDn.n < RSPD_CAP "RSP down overflow";
  undefine m;
  m.op := op;
  m.line := l;
  if op != D_RETRY then m.trk := t; endif;
  if op = D_COMP then m.ack := ack; endif;
  lk[c].rspDn.q[lk[c].rspDn.n] := m;
  lk[c].rspDn.n := lk[c].rspDn.n + 1;
end;

procedure SendDatUp(c : Clu; op : DatUpOp; t : Trk; st : CState; still : boolean; p : boolean; v : Val);
var m : DatUpMsg;
begin
  assert lk[c].datUp.n < DATU_CAP "DAT up overflow";
  undefine m;
  m.op := op; m.trk := t;
  if op = U_FWDDATA then m.st := st; endif;
  if op = U_WRDATA then m.still := still; endif;
  if op != U_ATDATA then m.poison := p; m.v := v; endif;
  lk[c].datUp.q[lk[c].datUp.n] := m;
  lk[c].datUp.n := lk[c].datUp.n + 1;
end;

procedure SendDatDn(c : Clu; op : DatDnOp; l : Line; t : Trk; st : CState; ack : Cnt; p : boolean; v : Val);
var m : DatDnMsg;
begin
  if cl[c].fenced then return; endif;
  assert lk[c].datDn.n < DATD_CAP "DAT down overflow";
  undefine m;
  m.op := op; m.line := l; m.trk := t; m.poison := p; m.v := v;
  if op != D_ATDATA then m.st := st; m.ack := ack; endif;
  lk[c].datDn.q[lk[c].datDn.n] := m;
  lk[c].datDn.n := lk[c].datDn.n + 1;
end;

procedure SendPcrd(c : Clu);
begin
  if cl[c].fenced then return; endif;
  assert lk[c].rspDn.n < RSPD_CAP "RSP down overflow";
  undefine lk[c].rspDn.q[lk[c].rspDn.n];
  lk[c].rspDn.q[lk[c].rspDn.n].op := D_PCRD;
  lk[c].rspDn.n := lk[c].rspDn.n + 1;
end;

-- PREDICATES
function Live(c : Clu) : boolean;
begin
  return !cl[c].fenced;
end;

function Find(l : Line) : 0..NW;   -- way of a valid entry, NW on a miss
begin
  for w : Way do
    if (fw[w].st = F_S | fw[w].st = F_U) & fw[w].tag = l then return w; endif;
  endfor;
  return NW;
end;

function ErrSet() : boolean;
begin
  for w : Way do if fw[w].st = F_ERR then return true; endif; endfor;
  return false;
end;

function ErrCount() : 0..NW;
var n : 0..NW;
begin
  n := 0;
  for w : Way do if fw[w].st = F_ERR then n := n + 1; endif; endfor;
  return n;
end;

-- the last ERR way keeps every miss of the set broadcasting, so it stays until the clear
function ErrSpare() : boolean;
begin
  return ErrCount() >= 2 | (PLAN_ERR_PARK & ErrSet());
end;

function AnyFenced() : boolean;
begin
  for c : Clu do if cl[c].fenced then return true; endif; endfor;
  return false;
end;

-- With stashing, a way is busy only while it holds the line of the tracker that looked it up.
function Busy(w : Way) : boolean;
begin
  for t : Trk do
    if trk[t].valid & trk[t].hasWay & trk[t].way = w
       & (!USE_STASH | PLAN_STASH_BUSY | ((fw[w].st = F_S | fw[w].st = F_U) & fw[w].tag = trk[t].line)) then
      return true;
    endif;
  endfor;
  return false;
end;

function AgentUsed() : 0..NT;
var n : 0..NT;
begin
  n := 0;
  for t : Trk do
    if trk[t].valid & trk[t].pool = P_AGENT then n := n + 1; endif;
  endfor;
  return n;
end;

function Reserved() : 0..NT * 2;
var n : 0..NT * 2;
begin
  n := 0;
  for c : Clu do n := n + resv[c]; endfor;
  n := n + resvIo;
  return n;
end;

function FreeAgentTrk() : boolean;
begin
  return AgentUsed() + Reserved() < AGENT_TRK;
end;

function PoolUsed(p : Pool) : 0..NT;
var n : 0..NT;
begin
  n := 0;
  for t : Trk do
    if trk[t].valid & trk[t].pool = p then n := n + 1; endif;
  endfor;
  return n;
end;

function FreeTrk() : 0..NT;   -- NT when none
begin
  for t : Trk do if !trk[t].valid then return t; endif; endfor;
  return NT;
end;

function SnoopsOut(t : Trk) : boolean;
begin
  for c : Clu do
    if trk[t].snpPend[c] | trk[t].snpWait[c] then return true; endif;
  endfor;
  return false;
end;

function IsRead(op : TOp) : boolean;
begin
  return op = T_RS | op = T_RU | op = T_CU;
end;

function Holds(c : Clu; l : Line) : boolean;
begin
  return cl[c].line[l].st != CI | cl[c].line[l].ebSt != CI;
end;

function Flushing(c : Clu) : boolean;
begin
  return swFlush & !swDone[c];
end;

-- no new line is cached from the start of the flush until the clear
function MayRead() : boolean;
begin
  return !swFlush | PLAN_FLUSH_RUN;
end;

function Idle(c : Clu) : boolean;
begin
  return forall l : Line do !cl[c].line[l].active endforall;
end;

-- TRACKER HELPERS
procedure ClearTrk(t : Trk);
begin
  undefine trk[t];
  trk[t].valid := false;
end;

procedure OpenTrk(t : Trk; op : TOp; l : Line);
begin
  undefine trk[t];
  trk[t].valid := true;
  trk[t].op := op;
  trk[t].fromIo := false;
  trk[t].line := l;
  trk[t].pool := (op = T_VIC) ? P_INT : P_AGENT;
  trk[t].stage := T_ALLOC;
  trk[t].hasWay := false;
  trk[t].bcastDone := false;
  trk[t].held := false;
  trk[t].fromErr := false;
  trk[t].reqGone := false;
  for c : Clu do trk[t].snpPend[c] := false; trk[t].snpWait[c] := false; endfor;
  trk[t].countInv := false;
  trk[t].ownerSnp := false;
  trk[t].lossPoison := false;
  trk[t].fwdResp := true;
  trk[t].fwdDirty := false;
  trk[t].fwdData := true;
  trk[t].slot := false;
  trk[t].needMem := false;
  trk[t].dataPend := false;
  trk[t].compPend := false;
  trk[t].dbidPend := false;
  trk[t].dataSent := false;
  trk[t].ack := 0;
  trk[t].invRelay := 0;
  trk[t].invDone := 0;
  trk[t].invRelayed := 0;
  trk[t].compAck := false;
  trk[t].opWait := false;
  trk[t].done := false;
  trk[t].stashSt := SS_NONE;
  trk[t].ioDone := false;
  chain[l].q[chain[l].n] := t;
  chain[l].n := chain[l].n + 1;
end;

procedure ChainRemove(t : Trk);
var l : Line; k : 0..NT; found : boolean;
begin
  l := trk[t].line;
  found := false;
  for i : Trk do
    if i < chain[l].n then
      if chain[l].q[i] = t then found := true; endif;
      if found & i < chain[l].n - 1 then chain[l].q[i] := chain[l].q[i + 1]; endif;
    endif;
  endfor;
  assert found "tracker missing from its chain";
  chain[l].n := chain[l].n - 1;
  undefine chain[l].q[chain[l].n];
end;

-- The victim goes ahead of lookups of its line that are not decided yet.
procedure ChainToFront(t : Trk);
var l : Line; q : array [Trk] of Trk;
begin
  l := trk[t].line;
  q := chain[l].q;
  chain[l].q[0] := t;
  for i : Trk do
    if i > 0 & i < chain[l].n then chain[l].q[i] := q[i - 1]; endif;
  endfor;
end;

function ChainHead(t : Trk) : boolean;
begin
  return chain[trk[t].line].n > 0 & chain[trk[t].line].q[0] = t;
end;

procedure Snoop(t : Trk; c : Clu; op : SnpOp);
begin
  if cl[c].fenced then return; endif;
  trk[t].snpOp := op;
  trk[t].snpPend[c] := true;
end;

procedure MemToSlot(t : Trk);
var l : Line;
begin
  l := trk[t].line;
  trk[t].slot := true;
  trk[t].sv := mem[l].v;
  trk[t].sp := mem[l].p;
end;

-- Poisoned data is kept as value 0, as the home sends it, so that values under poison add no states.
procedure PoisonMem(l : Line);
begin
  mem[l].v := 0;
  mem[l].p := true;
end;

procedure PoisonLine(t : Trk);
var l : Line;
begin
  l := trk[t].line;
  trk[t].slot := true;
  trk[t].sv := 0;
  trk[t].sp := true;
  PoisonMem(l);
end;

procedure SlotToMem(t : Trk);
var l : Line;
begin
  l := trk[t].line;
  mem[l].v := trk[t].sv;
  mem[l].p := trk[t].sp;
end;

procedure Grant(t : Trk; st : CState);
begin
  if trk[t].reqGone then return; endif;
  trk[t].grantSt := st;
  trk[t].dataPend := true;
  trk[t].compAck := true;
end;

procedure OwedPush(m : Owed);
begin
  owed.q[owed.n] := m;
  owed.n := owed.n + 1;
end;

procedure OwedPushClu(c : Clu);
var m : Owed;
begin
  m.io := false; m.c := c;
  OwedPush(m);
end;

procedure OwedPushIo();
var m : Owed;
begin
  m.io := true; undefine m.c;
  OwedPush(m);
end;

procedure OwedPop();
begin
  for i : 0..NC * NL + IO_OPS - 1 do
    if i < owed.n - 1 then owed.q[i] := owed.q[i + 1]; endif;
  endfor;
  owed.n := owed.n - 1;
  undefine owed.q[owed.n];
end;

-- Gives a freed agent tracker to the oldest owed agent.
procedure GrantOwed();
var m : Owed;
begin
  if owed.n > 0 & FreeAgentTrk() then
    m := owed.q[0];
    OwedPop();
    if m.io then
      resvIo := resvIo + 1;
    else
      resv[m.c] := resv[m.c] + 1;
      pcrd[m.c] := pcrd[m.c] + 1;
    endif;
  endif;
end;

-- the requester of an agent tracker
function IsAgent(t : Trk; c : Clu) : boolean;
begin
  return trk[t].pool = P_AGENT & !trk[t].fromIo & trk[t].agent = c;
end;

-- LOOKUP DECISION
-- Allocates a way for a read-type miss. Returns false when the lookup must park.
function Allocate(t : Trk; st : FState) : boolean;
var l : Line; a : Clu; v : Trk; w : 0..NW; e : 0..NW; victim : 0..NW;
begin
  l := trk[t].line;
  a := trk[t].agent;
  w := NW; e := NW; victim := NW;
  for i : Way do
    if fw[i].st = F_I & w = NW then w := i; endif;
    if fw[i].st = F_ERR & !Busy(i) & e = NW then e := i; endif;
    if (fw[i].st = F_S | fw[i].st = F_U) & !Busy(i) & victim = NW then victim := i; endif;
  endfor;

  -- a broadcast that found the line held takes over one ERR way
  if trk[t].bcastDone & trk[t].held & ErrSpare() & e != NW then
    w := e;
  endif;

  -- no I way and no victim
  if w = NW & victim = NW & e != NW & ErrCount() >= 2 & !PLAN_ERR_PARK then
    w := e;
  endif;

  if w = NW then
    if victim = NW | PoolUsed(P_INT) >= INT_TRK then
      return false;
    endif;
    v := FreeTrk();
    OpenTrk(v, T_VIC, fw[victim].tag);
    ChainToFront(v);
    trk[v].stage := T_ACTIVE;
    if fw[victim].st = F_U then
      for c : Clu do
        if fw[victim].pres[c] then
          trk[v].owner := c;
          if Live(c) then Snoop(v, c, S_UNIQUE); trk[v].ownerSnp := true;
          else PoisonLine(v);
          endif;
        endif;
      endfor;
    else
      for c : Clu do
        if fw[victim].pres[c] then Snoop(v, c, S_INV); endif;
      endfor;
    endif;
    w := victim;
  endif;

  trk[t].fromErr := fw[w].st = F_ERR;
  fw[w].st := st;
  fw[w].tag := l;
  for c : Clu do fw[w].pres[c] := (c = a); endfor;
  trk[t].hasWay := true;
  trk[t].way := w;
  return true;
end;

-- Releases one ERR way after a broadcast found the line held, for requests that end with the line in I.
procedure ReleaseErr(t : Trk);
var done : boolean;
begin
  done := false;
  if trk[t].bcastDone & trk[t].held & ErrSpare() then
    for w : Way do
      if fw[w].st = F_ERR & !Busy(w) & !done then
        fw[w].st := F_I; undefine fw[w].tag; undefine fw[w].pres; done := true;
      endif;
    endfor;
  endif;
end;

-- Data for a miss once the broadcast is over: dirty data already in the slot, else memory or poison.
procedure MissData(t : Trk);
begin
  if trk[t].slot then return; endif;
  if trk[t].bcastDone & !trk[t].held & !PLAN_FENCE_ERR & ErrSet()
     & (PLAN_READMIT ? AnyFenced() : gFencePoison) then
    PoisonLine(t);
    gStash[trk[t].line] := false;
  else
    MemToSlot(t);
  endif;
end;

procedure StartBroadcast(t : Trk; withRequester : boolean);
var op : SnpOp;
begin
  trk[t].stage := T_BCAST;
  op := (trk[t].op = T_IOW) ? S_INV : S_UNIQUE;
  for c : Clu do
    if Live(c) & (!IsAgent(t, c) | withRequester) then Snoop(t, c, op); endif;
  endfor;
  if PLAN_CU_ERR & trk[t].op = T_CU then trk[t].held := true; endif;
end;

-- The fill's lookup. The write invalidated every holder and its tracker has held the line since, so no
-- ERR broadcast is needed and a held answer of the write's own broadcast takes no ERR way here.
procedure Fill(t : Trk);
var l : Line;
begin
  l := trk[t].line;
  trk[t].stage := T_ACTIVE;
  assert Find(l) = NW "stash fill finds its line in the filter";
  assert forall c : Clu do
           cl[c].fenced | !Holds(c, l) | (cl[c].line[l].active & cl[c].line[l].op = R_EV & cl[c].line[l].st = CI)
         endforall "stash fill of a line that a cluster holds";
  if !Allocate(t, PLAN_STASH_U ? F_U : F_S) then trk[t].stage := T_PARK; return; endif;
  trk[t].slot := true;
  trk[t].sv := trk[t].wv;
  trk[t].sp := false;
  trk[t].grantSt := PLAN_STASH_U ? CUC : CSC;
  trk[t].dataPend := true;
  trk[t].compAck := true;
  trk[t].stashSt := SS_GRANTED;
  gStash[l] := true;
end;

-- One F2 decision. Filter writes take effect at once, as F3 follows with no other lookup of the set between.
procedure Decide(t : Trk);
var l : Line; a : Clu; h : 0..NW; o : Clu; uLost : boolean; n : Cnt; self : boolean;
begin
  if trk[t].stashSt = SS_FILL then Fill(t); return; endif;

  l := trk[t].line;
  if !trk[t].fromIo then a := trk[t].agent; endif;
  h := Find(l);
  trk[t].stage := T_ACTIVE;
  if trk[t].op != T_RS & trk[t].op != T_IOR & trk[t].op != T_WB & trk[t].op != T_EV then
    gStash[l] := false;
  endif;

  -- stash dropped for a fenced target
  if trk[t].stashSt = SS_ASKED then
    if cl[trk[t].stashTo].fenced then trk[t].stashSt := SS_NONE; endif;
  endif;

  -- owner, ignoring fenced clusters
  uLost := false;
  if h != NW then
    if fw[h].st = F_U then
      for c : Clu do if fw[h].pres[c] then o := c; endif; endfor;
      uLost := cl[o].fenced;
    endif;
  endif;

  -- an atomic in an ERR set asks for its operand and broadcasts once it is in
  if h = NW & ErrSet() & !trk[t].bcastDone & trk[t].op = T_AT then
    trk[t].dbidPend := true;
    trk[t].opWait := true;
    trk[t].stage := T_OPND;
    return;
  endif;

  -- ERR broadcast before anything else
  if h = NW & ErrSet() & !trk[t].bcastDone & trk[t].op != T_WB & trk[t].op != T_EV then
    self := trk[t].op = T_CU & !PLAN_CU_ERR;
    StartBroadcast(t, self);
    if !SnoopsOut(t) then trk[t].stage := T_ACTIVE; trk[t].bcastDone := true; else return; endif;
  endif;

  switch trk[t].op
  case T_RS:
    if h = NW then
      if !Allocate(t, F_S) then trk[t].stage := T_PARK; return; endif;
      MissData(t);
      Grant(t, CSC);
    elsif fw[h].st = F_S then
      fw[h].pres[a] := true;
      trk[t].hasWay := true; trk[t].way := h;
      MemToSlot(t);
      Grant(t, CSC);
    else
      assert o != a | uLost "ReadShared from the owner";
      trk[t].hasWay := true; trk[t].way := h;
      if uLost then
        fw[h].st := F_S;
        for c : Clu do fw[h].pres[c] := (c = a); endfor;
        PoisonLine(t);
        Grant(t, CSC);
      else
        fw[h].st := F_S;
        fw[h].pres[a] := true;
        trk[t].owner := o; trk[t].ownerSnp := true;
        trk[t].fwdResp := false; trk[t].fwdData := false;
        trk[t].compAck := true;
        Snoop(t, o, S_FWDS);
      endif;
    endif;

  case T_RU, T_CU:
    if h = NW then
      if !Allocate(t, F_U) then trk[t].stage := T_PARK; return; endif;
      MissData(t);
      Grant(t, CUC);
    elsif fw[h].st = F_S then
      n := 0;
      for c : Clu do
        if fw[h].pres[c] & c != a & Live(c) then
          Snoop(t, c, S_INV); n := n + 1;
        endif;
      endfor;
      trk[t].countInv := true;
      trk[t].ack := n;
      trk[t].hasWay := true; trk[t].way := h;
      if trk[t].op = T_CU & fw[h].pres[a] then
        trk[t].compPend := true; trk[t].compAck := true; trk[t].grantSt := CUC;
      else
        MemToSlot(t);
        Grant(t, CUC);
      endif;
      fw[h].st := F_U;
      for c : Clu do fw[h].pres[c] := (c = a); endfor;
    else
      assert o != a | uLost "ReadUnique or CleanUnique from the owner";
      trk[t].hasWay := true; trk[t].way := h;
      for c : Clu do fw[h].pres[c] := (c = a); endfor;
      if uLost then
        PoisonLine(t);
        Grant(t, CUC);
      else
        trk[t].owner := o; trk[t].ownerSnp := true;
        trk[t].fwdResp := false; trk[t].fwdData := false;
        trk[t].compAck := true;
        Snoop(t, o, S_FWDU);
      endif;
    endif;

  case T_WB:
    trk[t].dbidPend := true;
    trk[t].opWait := true;
    trk[t].lossPoison := h = NW & ErrSet();
    if h != NW then
      trk[t].hasWay := true; trk[t].way := h;
      if fw[h].st = F_U & fw[h].pres[a] then
        trk[t].lossPoison := true;
        fw[h].st := F_I; undefine fw[h].tag; undefine fw[h].pres;
      else
        fw[h].pres[a] := false;
        if forall c : Clu do !fw[h].pres[c] endforall then
          fw[h].st := F_I; undefine fw[h].tag; undefine fw[h].pres;
        endif;
      endif;
    endif;

  case T_EV:
    trk[t].compPend := true;
    if h != NW then
      trk[t].hasWay := true; trk[t].way := h;
      fw[h].pres[a] := false;
      if forall c : Clu do !fw[h].pres[c] endforall then
        fw[h].st := F_I; undefine fw[h].tag; undefine fw[h].pres;
      endif;
    endif;

  case T_AT:
    if !trk[t].bcastDone then
      trk[t].dbidPend := true;
      trk[t].opWait := true;
    endif;
    if h = NW then
      ReleaseErr(t);
      MissData(t);
    else
      trk[t].hasWay := true; trk[t].way := h;
      if fw[h].st = F_U then
        if uLost then PoisonLine(t);
        else trk[t].owner := o; trk[t].ownerSnp := true; Snoop(t, o, S_UNIQUE); trk[t].needMem := true;
        endif;
      else
        for c : Clu do if fw[h].pres[c] then Snoop(t, c, S_INV); endif; endfor;
        MemToSlot(t);
      endif;
      fw[h].st := F_I; undefine fw[h].tag; undefine fw[h].pres;
    endif;

  case T_IOR:
    if h = NW then
      ReleaseErr(t);
      MissData(t);
    else
      trk[t].hasWay := true; trk[t].way := h;
      if fw[h].st = F_U & uLost then
        PoisonLine(t);
        fw[h].st := F_I; undefine fw[h].tag; undefine fw[h].pres;
      elsif fw[h].st = F_U then
        trk[t].owner := o; trk[t].ownerSnp := true; Snoop(t, o, S_SHARED); trk[t].needMem := true;
        fw[h].st := F_S;
      else
        MemToSlot(t);
      endif;
    endif;

  case T_IOW:
    if h = NW then
      ReleaseErr(t);
    else
      trk[t].hasWay := true; trk[t].way := h;
      for c : Clu do if fw[h].pres[c] then Snoop(t, c, S_INV); endif; endfor;
      fw[h].st := F_I; undefine fw[h].tag; undefine fw[h].pres;
    endif;

  else
    error "lookup of a victim";
  endswitch;
end;

-- Frees a tracker, releases the next waiter on its line and re-issues parked lookups.
procedure Close(t : Trk);
var wasAgent : boolean;
begin
  if trk[t].countInv & !trk[t].reqGone then
    assert trk[t].ack = trk[t].invDone "AckCount differs from the invalidations sent";
    assert trk[t].ack = trk[t].invRelayed "AckCount differs from the InvAcks relayed";
  endif;
  wasAgent := trk[t].pool = P_AGENT;
  ChainRemove(t);
  ClearTrk(t);
  for i : Trk do
    if trk[i].valid & trk[i].stage = T_PARK then trk[i].stage := T_ALLOC; endif;
  endfor;
  if wasAgent then GrantOwed(); endif;
end;

procedure IoClose(t : Trk);
var k : IoIdx;
begin
  k := trk[t].io;
  for j : IoIdx do
    if io[j].active & io[j].age > io[k].age then io[j].age := io[j].age - 1; endif;
  endfor;
  undefine io[k];
  io[k].active := false;
end;

-- Drops a fenced cluster's share of the protocol and completes its snoops on its behalf.
procedure Fence(f : Clu);
var l : Line; kept : OwedQ;
begin
  cl[f].fenced := true;
  gFencePoison := true;
  if swPass != PS_IDLE then swPassFence := true; endif;

  -- Nothing reads a fenced cluster's cache, so it is emptied to keep it from splitting states.
  for l : Line do
    undefine cl[f].line[l];
    cl[f].line[l].st := CI;
    cl[f].line[l].ebSt := CI;
    cl[f].line[l].active := false;
    stashAcc[f][l] := false;
  endfor;
  cl[f].credits := 0;
  undefine fwdOwed[f];
  swDone[f] := false;
  undefine lk[f];
  lk[f].req.n := 0; lk[f].snp.n := 0; lk[f].rspUp.n := 0;
  lk[f].rspDn.n := 0; lk[f].datUp.n := 0; lk[f].datDn.n := 0;
  resv[f] := 0;
  pcrd[f] := 0;
  kept := owed;
  undefine owed;
  owed.n := 0;
  for i : 0..NC * NL + IO_OPS - 1 do
    if i < kept.n then
      if kept.q[i].io | kept.q[i].c != f then OwedPush(kept.q[i]); endif;
    endif;
  endfor;

  for t : Trk do
    if trk[t].valid then
      l := trk[t].line;

      -- snoops to the fenced cluster
      if trk[t].snpPend[f] | trk[t].snpWait[f] then
        if trk[t].snpOp = S_INV & trk[t].countInv then
          if trk[t].snpPend[f] then trk[t].invDone := trk[t].invDone + 1; endif;
          trk[t].invRelay := trk[t].invRelay + 1;
        endif;
        trk[t].snpPend[f] := false;
        trk[t].snpWait[f] := false;
        if trk[t].ownerSnp & trk[t].owner = f & trk[t].snpOp != S_FWDS & trk[t].snpOp != S_FWDU
           & !trk[t].slot then
          PoisonLine(t);
          trk[t].needMem := false;
        endif;
      endif;

      -- a forward from the fenced owner, answered or not, whose line is not all in
      if trk[t].ownerSnp & trk[t].owner = f & (trk[t].snpOp = S_FWDS | trk[t].snpOp = S_FWDU)
         & (!trk[t].fwdResp | !trk[t].fwdData) then
        if !trk[t].fwdData then
          trk[t].fwdData := true;
          PoisonLine(t);
          Grant(t, (trk[t].snpOp = S_FWDS) ? CSC : CUC);
        elsif trk[t].snpOp = S_FWDS then
          SlotToMem(t);
        endif;
        trk[t].fwdResp := true;
      endif;

      -- a stash of the fenced target: declined on its behalf before the accept, a fenced ReadShared after it
      if trk[t].stashSt != SS_NONE then
        if trk[t].stashTo = f then
          if trk[t].stashSt = SS_FILL then trk[t].stage := T_ACTIVE; endif;
          if trk[t].stashSt = SS_GRANTED then trk[t].dataPend := false; trk[t].compAck := false; endif;
          trk[t].stashSt := SS_NONE;
        endif;
      endif;

      -- the fenced cluster's own requests
      if IsAgent(t, f) then
        trk[t].reqGone := true;
        if trk[t].stage = T_ALLOC | trk[t].stage = T_PARK then
          ChainRemove(t);
          ClearTrk(t);
        else
          if trk[t].op = T_WB & trk[t].opWait & trk[t].lossPoison then
            PoisonMem(l);
          endif;
          trk[t].opWait := false;
          trk[t].compAck := false;
          trk[t].dataPend := false;
          trk[t].compPend := false;
          trk[t].dbidPend := false;
          trk[t].invRelay := 0;
        endif;
      endif;
    endif;
  endfor;

  for t : Trk do
    if trk[t].valid & trk[t].stage = T_PARK then trk[t].stage := T_ALLOC; endif;
  endfor;
  for i : Trk do GrantOwed(); endfor;
end;

-- START
startstate "reset"
begin
  for c : Clu do
    for l : Line do
      undefine cl[c].line[l];
      cl[c].line[l].st := CI;
      cl[c].line[l].ebSt := CI;
      cl[c].line[l].active := false;
      stashAcc[c][l] := false;
    endfor;
    cl[c].credits := 0;
    cl[c].hung := false;
    cl[c].fenced := false;
    cl[c].back := false;
    undefine fwdOwed[c];
    undefine lk[c];
    lk[c].req.n := 0; lk[c].snp.n := 0; lk[c].rspUp.n := 0;
    lk[c].rspDn.n := 0; lk[c].datUp.n := 0; lk[c].datDn.n := 0;
    pcrd[c] := 0;
  endfor;
  for w : Way do undefine fw[w]; fw[w].st := F_I; endfor;
  for t : Trk do ClearTrk(t); endfor;
  for l : Line do
    undefine chain[l];
    chain[l].n := 0;
    mem[l].v := 0; mem[l].p := false;
    gLast[l] := 0;
    gAccept[l] := false;
    gStash[l] := false;
  endfor;
  for c : Clu do resv[c] := 0; endfor;
  resvIo := 0;
  undefine owed;
  owed.n := 0;
  for k : IoIdx do undefine io[k]; io[k].active := false; endfor;
  ioNext := 1;
  gUE := 0;
  gHang := 0;
  gReq := 0;
  swFlush := false;
  swUE := 0;
  for c : Clu do swDone[c] := false; endfor;
  gFencePoison := false;
  swPass := PS_IDLE;
  swPassStart := false;
  swPassFence := false;
  gRepeat := false;
end;

-- CLUSTER REQUESTS
ruleset c : Clu; l : Line do

  rule "cluster read shared"
    !cl[c].hung & !cl[c].fenced & !cl[c].line[l].active & (!ONE_REQ | Idle(c)) & cl[c].line[l].st = CI
    & !stashAcc[c][l]
    & cl[c].line[l].ebSt = CI & lk[c].req.n < REQ_CAP
    & gReq < MAX_REQ & MayRead()
  ==>
  begin
    gReq := gReq + 1;
    cl[c].line[l].active := true; cl[c].line[l].op := R_RS;
    cl[c].line[l].retried := false; cl[c].line[l].got := false; cl[c].line[l].acks := 0;
    lk[c].req.q[lk[c].req.n].op := R_RS;
    lk[c].req.q[lk[c].req.n].line := l;
    lk[c].req.q[lk[c].req.n].retry := true;
    lk[c].req.n := lk[c].req.n + 1;
  end;

  rule "cluster read unique"
    !cl[c].hung & !cl[c].fenced & !cl[c].line[l].active & (!ONE_REQ | Idle(c)) & cl[c].line[l].st = CI
    & !stashAcc[c][l]
    & cl[c].line[l].ebSt = CI & lk[c].req.n < REQ_CAP
    & gReq < MAX_REQ & MayRead()
  ==>
  begin
    gReq := gReq + 1;
    cl[c].line[l].active := true; cl[c].line[l].op := R_RU;
    cl[c].line[l].retried := false; cl[c].line[l].got := false; cl[c].line[l].acks := 0;
    lk[c].req.q[lk[c].req.n].op := R_RU;
    lk[c].req.q[lk[c].req.n].line := l;
    lk[c].req.q[lk[c].req.n].retry := true;
    lk[c].req.n := lk[c].req.n + 1;
  end;

  rule "cluster clean unique"
    !cl[c].hung & !cl[c].fenced & !cl[c].line[l].active & (!ONE_REQ | Idle(c)) & cl[c].line[l].st = CSC
    & !cl[c].line[l].poison & lk[c].req.n < REQ_CAP
    & gReq < MAX_REQ & MayRead()
  ==>
  begin
    gReq := gReq + 1;
    cl[c].line[l].active := true; cl[c].line[l].op := R_CU;
    cl[c].line[l].retried := false; cl[c].line[l].got := false; cl[c].line[l].acks := 0;
    lk[c].req.q[lk[c].req.n].op := R_CU;
    lk[c].req.q[lk[c].req.n].line := l;
    lk[c].req.q[lk[c].req.n].retry := true;
    lk[c].req.n := lk[c].req.n + 1;
  end;

  rule "cluster writeback"
    !cl[c].hung & !cl[c].fenced & !cl[c].line[l].active & cl[c].line[l].st = CUD
    & lk[c].req.n < REQ_CAP
    & (gReq < MAX_REQ | Flushing(c))
  ==>
  begin
    if gReq < MAX_REQ then gReq := gReq + 1; endif;
    cl[c].line[l].active := true; cl[c].line[l].op := R_WB;
    cl[c].line[l].retried := false; cl[c].line[l].got := false;
    cl[c].line[l].ebSt := CUD; cl[c].line[l].ebV := cl[c].line[l].v; cl[c].line[l].ebP := cl[c].line[l].poison;
    cl[c].line[l].st := CI; undefine cl[c].line[l].v; undefine cl[c].line[l].poison;
    lk[c].req.q[lk[c].req.n].op := R_WB;
    lk[c].req.q[lk[c].req.n].line := l;
    lk[c].req.q[lk[c].req.n].retry := true;
    lk[c].req.n := lk[c].req.n + 1;
  end;

  rule "cluster evict"
    !cl[c].hung & !cl[c].fenced & !cl[c].line[l].active & cl[c].line[l].st = CUC
    & lk[c].req.n < REQ_CAP
    & (gReq < MAX_REQ | Flushing(c))
  ==>
  begin
    if gReq < MAX_REQ then gReq := gReq + 1; endif;
    cl[c].line[l].active := true; cl[c].line[l].op := R_EV;
    cl[c].line[l].retried := false; cl[c].line[l].got := false;
    cl[c].line[l].ebSt := CUC; cl[c].line[l].ebV := cl[c].line[l].v; cl[c].line[l].ebP := cl[c].line[l].poison;
    cl[c].line[l].st := CI; undefine cl[c].line[l].v; undefine cl[c].line[l].poison;
    lk[c].req.q[lk[c].req.n].op := R_EV;
    lk[c].req.q[lk[c].req.n].line := l;
    lk[c].req.q[lk[c].req.n].retry := true;
    lk[c].req.n := lk[c].req.n + 1;
  end;

  rule "cluster atomic"
    USE_ATOM & !cl[c].hung & !cl[c].fenced & !cl[c].line[l].active & (!ONE_REQ | Idle(c))
    & !stashAcc[c][l]
    & (cl[c].line[l].st = CI | cl[c].line[l].st = CSC) & cl[c].line[l].ebSt = CI & lk[c].req.n < REQ_CAP
    & gReq < MAX_REQ & MayRead()
  ==>
  begin
    gReq := gReq + 1;
    cl[c].line[l].active := true; cl[c].line[l].op := R_AT;
    cl[c].line[l].retried := false; cl[c].line[l].got := false;
    lk[c].req.q[lk[c].req.n].op := R_AT;
    lk[c].req.q[lk[c].req.n].line := l;
    lk[c].req.q[lk[c].req.n].retry := true;
    lk[c].req.n := lk[c].req.n + 1;
  end;

  rule "cluster store"
    !cl[c].hung & !cl[c].fenced & !cl[c].line[l].active
    & cl[c].line[l].st = CUC & !cl[c].line[l].poison
  ==>
  begin
    cl[c].line[l].v := (cl[c].line[l].v + 1) % NV;
    cl[c].line[l].st := CUD;
    gLast[l] := cl[c].line[l].v;
    gAccept[l] := false;
    gStash[l] := false;
  end;

  rule "cluster drops shared copy"
    (USE_DROP | Flushing(c))
    & !cl[c].hung & !cl[c].fenced & !cl[c].line[l].active & cl[c].line[l].st = CSC
  ==>
  begin
    cl[c].line[l].st := CI; undefine cl[c].line[l].v; undefine cl[c].line[l].poison;
  end;

  rule "cluster re-sends a retried request"
    !cl[c].hung & !cl[c].fenced & cl[c].line[l].active & cl[c].line[l].retried
    & cl[c].credits > 0 & lk[c].req.n < REQ_CAP
  ==>
  begin
    cl[c].credits := cl[c].credits - 1;
    cl[c].line[l].retried := false;
    lk[c].req.q[lk[c].req.n].op := cl[c].line[l].op;
    lk[c].req.q[lk[c].req.n].line := l;
    lk[c].req.q[lk[c].req.n].retry := false;
    lk[c].req.n := lk[c].req.n + 1;
  end;

  -- CompAck once the data or Comp and every InvAck are in
  rule "cluster completes a read"
    !cl[c].hung & !cl[c].fenced & cl[c].line[l].active & cl[c].line[l].got
    & (cl[c].line[l].op = R_RS | cl[c].line[l].op = R_RU | cl[c].line[l].op = R_CU)
    & cl[c].line[l].acks = cl[c].line[l].ackExp & lk[c].rspUp.n < RSPU_CAP
  ==>
  begin
    cl[c].line[l].st := cl[c].line[l].gSt;
    cl[c].line[l].v := cl[c].line[l].gV;
    cl[c].line[l].poison := cl[c].line[l].gP;
    SendRspUp(c, U_COMPACK, cl[c].line[l].trk, false, false, false);
    cl[c].line[l].active := false;
    undefine cl[c].line[l].op; undefine cl[c].line[l].retried; undefine cl[c].line[l].got;
    undefine cl[c].line[l].gSt; undefine cl[c].line[l].gV; undefine cl[c].line[l].gP;
    undefine cl[c].line[l].ackExp; undefine cl[c].line[l].acks; undefine cl[c].line[l].trk;
  end;

endruleset;

-- CLUSTER RECEIVES
-- With stops modeled, a forward's FwdData and SnpResp leave in two steps, in either order, so that the
-- owner can stop between them. Elsewhere they leave together, which keeps those state spaces small.
procedure AnswerForward(c : Clu; t : Trk; st : CState; dirty : boolean; p : boolean; v : Val; dataFirst : boolean);
begin
  if !USE_HANG then
    SendDatUp(c, U_FWDDATA, t, st, false, p, v);
    SendRspUp(c, U_SNPRESP, t, true, dirty, true);
    return;
  endif;

  fwdOwed[c].trk := t;
  fwdOwed[c].data := !dataFirst;
  if dataFirst then
    SendDatUp(c, U_FWDDATA, t, st, false, p, v);
    fwdOwed[c].dirty := dirty;
  else
    SendRspUp(c, U_SNPRESP, t, true, dirty, true);
    fwdOwed[c].st := st; fwdOwed[c].p := p; fwdOwed[c].v := v;
  endif;
end;

ruleset c : Clu; dataFirst : boolean do
  rule "cluster answers a snoop"
    !cl[c].hung & !cl[c].fenced & lk[c].snp.n > 0 & lk[c].rspUp.n < RSPU_CAP & lk[c].datUp.n < DATU_CAP
    & lk[c].snp.q[0].op != S_STASH & isundefined(fwdOwed[c].trk)
    & (!dataFirst | (USE_HANG & (lk[c].snp.q[0].op = S_FWDS | lk[c].snp.q[0].op = S_FWDU)))
  ==>
  var m : SnpMsg; l : Line; s : CState; eb : boolean; v : Val; p : boolean;
  begin
    m := lk[c].snp.q[0];
    PopSnp(lk[c].snp);
    l := m.line;
    eb := cl[c].line[l].st = CI & cl[c].line[l].ebSt != CI;
    -- A clean line waiting for its Evict's Comp is dropped and reported not held, because the home has
    -- already taken it out of the filter and a held answer would release an ERR way.
    if eb & cl[c].line[l].op = R_EV & !PLAN_EVICT_HELD then
      eb := false;
      cl[c].line[l].ebSt := CI; undefine cl[c].line[l].ebV; undefine cl[c].line[l].ebP;
    endif;
    if eb then s := cl[c].line[l].ebSt; v := cl[c].line[l].ebV; p := cl[c].line[l].ebP;
    else
      s := cl[c].line[l].st;
      if s != CI then v := cl[c].line[l].v; p := cl[c].line[l].poison; endif;
    endif;

    switch m.op
    case S_INV:
      SendRspUp(c, U_INVACK, m.trk, s != CI, false, false);
      s := CI;
    case S_UNIQUE:
      if s = CUD then SendDatUp(c, U_SNPDATA, m.trk, CUD, false, p, v);
      else SendRspUp(c, U_SNPRESP, m.trk, s != CI, false, false);
      endif;
      s := CI;
    case S_SHARED:
      if s = CUD then SendDatUp(c, U_SNPDATA, m.trk, CUD, false, p, v);
      else SendRspUp(c, U_SNPRESP, m.trk, s != CI, false, false);
      endif;
      if s != CI then s := CSC; endif;
    case S_FWDS:
      if s != CI then
        AnswerForward(c, m.trk, CSC, s = CUD, p, v, dataFirst);
        s := CSC;
      else
        SendRspUp(c, U_SNPRESP, m.trk, false, false, false);
      endif;
    case S_FWDU:
      if s != CI then
        AnswerForward(c, m.trk, (s = CUD) ? CUD : CUC, s = CUD, p, v, dataFirst);
      else
        SendRspUp(c, U_SNPRESP, m.trk, false, false, false);
      endif;
      s := CI;
    endswitch;

    if eb then
      cl[c].line[l].ebSt := s;
    else
      cl[c].line[l].st := s;
      if s = CI then undefine cl[c].line[l].v; undefine cl[c].line[l].poison; endif;
    endif;
  end;
endruleset;

ruleset c : Clu do

  rule "cluster sends the rest of a forward answer"
    !cl[c].hung & !cl[c].fenced & !isundefined(fwdOwed[c].trk)
    & (fwdOwed[c].data -> lk[c].datUp.n < DATU_CAP) & (!fwdOwed[c].data -> lk[c].rspUp.n < RSPU_CAP)
  ==>
  begin
    if fwdOwed[c].data then
      SendDatUp(c, U_FWDDATA, fwdOwed[c].trk, fwdOwed[c].st, false, fwdOwed[c].p, fwdOwed[c].v);
    else
      SendRspUp(c, U_SNPRESP, fwdOwed[c].trk, true, fwdOwed[c].dirty, true);
    endif;
    undefine fwdOwed[c];
  end;

  rule "cluster takes RSP down"
    !cl[c].hung & !cl[c].fenced & lk[c].rspDn.n > 0
    & (lk[c].rspDn.q[0].op != D_DBID | lk[c].datUp.n < DATU_CAP)
  ==>
  var m : RspDnMsg; l : Line;
  begin
    m := lk[c].rspDn.q[0];
    PopRspDn(lk[c].rspDn);
    if m.op != D_PCRD then l := m.line; endif;
    switch m.op
    case D_RETRY:
      assert cl[c].line[l].active & !cl[c].line[l].retried & !cl[c].line[l].got "unexpected RetryAck";
      cl[c].line[l].retried := true;
    case D_PCRD:
      assert cl[c].credits < MAX_CRED "credit overflow";
      cl[c].credits := cl[c].credits + 1;
    case D_INVACK:
      assert cl[c].line[l].active & (cl[c].line[l].op = R_RU | cl[c].line[l].op = R_CU) "unexpected InvAck";
      cl[c].line[l].acks := cl[c].line[l].acks + 1;
      assert !cl[c].line[l].got | cl[c].line[l].acks <= cl[c].line[l].ackExp "more InvAcks than AckCount";
    case D_COMP:
      assert cl[c].line[l].active & !cl[c].line[l].got "unexpected Comp";
      if cl[c].line[l].op = R_EV then
        cl[c].line[l].active := false;
        cl[c].line[l].ebSt := CI; undefine cl[c].line[l].ebV; undefine cl[c].line[l].ebP;
        undefine cl[c].line[l].op; undefine cl[c].line[l].retried; undefine cl[c].line[l].got;
      else
        assert cl[c].line[l].op = R_CU "Comp for a request that needs data";
        assert cl[c].line[l].st = CSC "Comp without data to a cluster that lost its copy";
        cl[c].line[l].got := true;
        cl[c].line[l].gSt := CUC; cl[c].line[l].gV := cl[c].line[l].v; cl[c].line[l].gP := cl[c].line[l].poison;
        cl[c].line[l].ackExp := m.ack; cl[c].line[l].trk := m.trk;
        assert cl[c].line[l].acks <= m.ack "more InvAcks than AckCount";
      endif;
    case D_DBID:
      assert cl[c].line[l].active & !cl[c].line[l].got
             & (cl[c].line[l].op = R_WB | cl[c].line[l].op = R_AT) "unexpected DBIDResp";
      if cl[c].line[l].op = R_WB then
        SendDatUp(c, U_WRDATA, m.trk, CI, cl[c].line[l].ebSt = CUD, cl[c].line[l].ebP, cl[c].line[l].ebV);
        cl[c].line[l].active := false;
        cl[c].line[l].ebSt := CI; undefine cl[c].line[l].ebV; undefine cl[c].line[l].ebP;
        undefine cl[c].line[l].op; undefine cl[c].line[l].retried; undefine cl[c].line[l].got;
      else
        SendDatUp(c, U_ATDATA, m.trk, CI, false, false, 0);
        cl[c].line[l].got := true;
      endif;
    endswitch;
  end;

  rule "cluster takes DAT down"
    !cl[c].hung & !cl[c].fenced & lk[c].datDn.n > 0 & lk[c].datDn.q[0].op != D_STASH
  ==>
  var m : DatDnMsg; l : Line;
  begin
    m := lk[c].datDn.q[0];
    PopDatDn(lk[c].datDn);
    l := m.line;
    if m.op = D_COMPDATA then
      assert cl[c].line[l].active & !cl[c].line[l].got
             & (cl[c].line[l].op = R_RS | cl[c].line[l].op = R_RU | cl[c].line[l].op = R_CU) "unexpected CompData";
      assert m.poison | gAccept[l] | m.v = gLast[l] "stale data returned to a cluster";
      cl[c].line[l].got := true;
      cl[c].line[l].gSt := m.st; cl[c].line[l].gV := m.v; cl[c].line[l].gP := m.poison;
      cl[c].line[l].ackExp := m.ack; cl[c].line[l].trk := m.trk;
      assert cl[c].line[l].acks <= m.ack "more InvAcks than AckCount";
      if cl[c].line[l].st = CSC then
        cl[c].line[l].st := CI; undefine cl[c].line[l].v; undefine cl[c].line[l].poison;
      endif;
    else
      assert cl[c].line[l].active & cl[c].line[l].op = R_AT & cl[c].line[l].got "unexpected atomic return";
      cl[c].line[l].active := false;
      undefine cl[c].line[l].op; undefine cl[c].line[l].retried; undefine cl[c].line[l].got;
    endif;
  end;

  -- STASH AT THE TARGET
  -- StashAck is modeled as a SnpResp with fwd set, which keeps the message encoding of the configurations
  -- without stashing and so their state counts. A cluster whose reads are stopped for the flush declines.
  rule "cluster accepts a stash"
    !cl[c].hung & !cl[c].fenced & lk[c].snp.n > 0 & lk[c].snp.q[0].op = S_STASH & lk[c].rspUp.n < RSPU_CAP
    & !cl[c].line[lk[c].snp.q[0].line].active & MayRead()
  ==>
  var m : SnpMsg;
  begin
    m := lk[c].snp.q[0];
    PopSnp(lk[c].snp);
    assert !Holds(c, m.line) & !stashAcc[c][m.line] "SnpStash to a cluster that holds the line";
    stashAcc[c][m.line] := true;
    SendRspUp(c, U_SNPRESP, m.trk, false, false, true);
  end;

  -- a decline is always allowed, and the only answer while a request or eviction of the line is open
  rule "cluster declines a stash"
    !cl[c].hung & !cl[c].fenced & lk[c].snp.n > 0 & lk[c].snp.q[0].op = S_STASH & lk[c].rspUp.n < RSPU_CAP
  ==>
  var m : SnpMsg; l : Line;
  begin
    m := lk[c].snp.q[0];
    PopSnp(lk[c].snp);
    l := m.line;
    assert (!Holds(c, l) | (cl[c].line[l].active & cl[c].line[l].op = R_EV)) & !stashAcc[c][l]
           "SnpStash to a cluster that holds the line";

    -- An Evict's home tracker may close before its Comp arrives, so the clean line can still wait in the
    -- eviction buffer. It is dropped as for any other snoop.
    if cl[c].line[l].active & cl[c].line[l].op = R_EV then
      cl[c].line[l].ebSt := CI; undefine cl[c].line[l].ebV; undefine cl[c].line[l].ebP;
    endif;
    SendRspUp(c, U_SNPRESP, m.trk, false, false, false);
  end;

  rule "cluster takes a stash CompData"
    !cl[c].hung & !cl[c].fenced & lk[c].datDn.n > 0 & lk[c].datDn.q[0].op = D_STASH & lk[c].rspUp.n < RSPU_CAP
  ==>
  var m : DatDnMsg; l : Line;
  begin
    m := lk[c].datDn.q[0];
    PopDatDn(lk[c].datDn);
    l := m.line;
    assert m.ack = 0 "stash CompData with an AckCount";
    assert stashAcc[c][l] & !cl[c].line[l].active & !Holds(c, l) "stash CompData without an accept";
    assert m.poison | gAccept[l] | m.v = gLast[l] "stale data stashed into a cluster";
    stashAcc[c][l] := false;
    cl[c].line[l].st := m.st;
    cl[c].line[l].v := m.v;
    cl[c].line[l].poison := m.poison;
    SendRspUp(c, U_COMPACK, m.trk, false, false, false);
  end;

  rule "cluster stops answering"
    USE_HANG & !cl[c].hung & gHang < MAX_HANG
  ==>
  begin
    cl[c].hung := true;
    gHang := gHang + 1;
  end;

endruleset;

-- I/O PORT
-- A port's requests take its slots in order. A later write of the ID waits until every earlier one is
-- ordered (allocated under PLAN_IO_ORDER).
function IoSlotFree(k : IoIdx) : boolean;
begin
  return !io[k].active & forall j : IoIdx do j < k -> io[j].active endforall & gReq < MAX_REQ;
end;

function IoWritesOrdered() : boolean;
begin
  return forall j : IoIdx do
           (io[j].active & io[j].op = IO_WR)
           -> (io[j].stage = IO_ORDERED | (PLAN_IO_ORDER & io[j].stage = IO_ALLOC))
         endforall;
end;

procedure StartIo(k : IoIdx; l : Line; op : IoOp);
begin
  gReq := gReq + 1;
  io[k].active := true; io[k].op := op; io[k].line := l; io[k].stage := IO_QUEUED;
  if op = IO_WR then
    io[k].v := ioNext; ioNext := (ioNext + 1) % NV;
  endif;
  io[k].age := 0;
  for j : IoIdx do if io[j].active & j != k then io[k].age := io[k].age + 1; endif; endfor;
end;

ruleset l : Line; k : IoIdx do

  rule "I/O read"
    USE_IO & IoSlotFree(k)
  ==>
  begin
    StartIo(k, l, IO_RD);
  end;

  rule "I/O full-line write"
    USE_IO & IoSlotFree(k) & IoWritesOrdered()
  ==>
  begin
    StartIo(k, l, IO_WR);
    io[k].stash := false;
  end;

endruleset;

-- AWUSER asks for a stash into cluster c. A target out of range or not in STASH_ENABLE is dropped at
-- the bridge, which is the plain write above.
ruleset l : Line; k : IoIdx; c : Clu do
  rule "I/O full-line write with a stash"
    USE_STASH & IoSlotFree(k) & IoWritesOrdered()
  ==>
  begin
    StartIo(k, l, IO_WR);
    io[k].stash := true;
    io[k].target := c;
  end;
endruleset;

-- REQUEST INGRESS
ruleset c : Clu do
  rule "ingress takes a cluster request"
    lk[c].req.n > 0 & !cl[c].fenced & lk[c].rspDn.n < RSPD_CAP
  ==>
  var m : ReqMsg; t : 0..NT; useResv : boolean; op : TOp;
  begin
    m := lk[c].req.q[0];
    useResv := resv[c] > 0 & (!m.retry | PLAN_RESERVATION);
    if useResv then
      resv[c] := resv[c] - 1;
    elsif m.retry & FreeAgentTrk() & owed.n = 0 then
      -- free tracker beyond the reserved ones
    elsif m.retry then
      PopReq(lk[c].req);
      SendRspDn(c, D_RETRY, m.line, 0, 0);
      OwedPushClu(c);
      return;
    else
      error "re-sent request found no reservation";
    endif;
    PopReq(lk[c].req);
    t := FreeTrk();
    assert t != NT "no tracker for an accepted request";
    switch m.op
    case R_RS: op := T_RS;
    case R_RU: op := T_RU;
    case R_CU: op := T_CU;
    case R_WB: op := T_WB;
    case R_EV: op := T_EV;
    case R_AT: op := T_AT;
    endswitch;
    OpenTrk(t, op, m.line);
    trk[t].agent := c;
  end;
endruleset;

ruleset k : IoIdx do
  rule "ingress takes an I/O request"
    io[k].active & (io[k].stage = IO_QUEUED | (io[k].stage = IO_OWED & resvIo > 0))
    & forall j : IoIdx do
        (io[j].active & io[j].age < io[k].age) -> (io[j].stage = IO_ALLOC | io[j].stage = IO_ORDERED)
      endforall
  ==>
  var t : 0..NT;
  begin
    if resvIo > 0 then
      resvIo := resvIo - 1;
    elsif io[k].stage = IO_QUEUED & FreeAgentTrk() & owed.n = 0 then
    elsif io[k].stage = IO_QUEUED then
      OwedPushIo();
      io[k].stage := IO_OWED;
      return;
    else
      error "owed I/O request retried";
    endif;
    t := FreeTrk();
    assert t != NT "no tracker for an accepted I/O request";
    OpenTrk(t, (io[k].op = IO_RD) ? T_IOR : T_IOW, io[k].line);
    trk[t].fromIo := true;
    trk[t].io := k;
    if io[k].op = IO_WR then
      trk[t].wv := io[k].v;
      if io[k].stash then trk[t].stashSt := SS_ASKED; trk[t].stashTo := io[k].target; endif;
    endif;
    io[k].stage := IO_ALLOC;
  end;
endruleset;

ruleset c : Clu do
  rule "home sends PCrdGrant"
    pcrd[c] > 0 & !cl[c].fenced & lk[c].rspDn.n < RSPD_CAP
  ==>
  begin
    pcrd[c] := pcrd[c] - 1;
    SendPcrd(c);
  end;
endruleset;

-- HOME TRACKERS
ruleset t : Trk do

  rule "lookup"
    trk[t].valid & trk[t].stage = T_ALLOC & ChainHead(t)
  ==>
  begin
    Decide(t);
  end;

  rule "atomic operand in, broadcast"
    trk[t].valid & trk[t].stage = T_OPND & !trk[t].opWait & !trk[t].dbidPend
  ==>
  begin
    if trk[t].reqGone then
      trk[t].stage := T_ACTIVE;
    else
      StartBroadcast(t, true);
      if !SnoopsOut(t) then trk[t].bcastDone := true; trk[t].stage := T_ALLOC; endif;
    endif;
  end;

  rule "broadcast complete, lookup again"
    trk[t].valid & trk[t].stage = T_BCAST & !SnoopsOut(t)
  ==>
  begin
    trk[t].bcastDone := true;
    if trk[t].reqGone then
      trk[t].stage := T_ACTIVE;
    else
      trk[t].stage := T_ALLOC;
    endif;
  end;

  rule "home sends a snoop"
    trk[t].valid & exists c : Clu do trk[t].snpPend[c] & lk[c].snp.n < SNP_CAP endexists
  ==>
  begin
    for c : Clu do
      if trk[t].snpPend[c] & lk[c].snp.n < SNP_CAP then
        SendSnp(c, trk[t].snpOp, trk[t].line, t);
        trk[t].snpPend[c] := false;
        trk[t].snpWait[c] := true;
        if trk[t].snpOp = S_INV & trk[t].countInv then trk[t].invDone := trk[t].invDone + 1; endif;
      endif;
    endfor;
  end;

  rule "home sends CompData"
    trk[t].valid & trk[t].dataPend & trk[t].slot & !trk[t].fromIo
    & lk[trk[t].agent].datDn.n < DATD_CAP
  ==>
  begin
    SendDatDn(trk[t].agent, D_COMPDATA, trk[t].line, t, trk[t].grantSt, trk[t].ack, trk[t].sp, trk[t].sv);
    trk[t].dataPend := false;
    trk[t].dataSent := true;
  end;

  rule "home sends Comp"
    trk[t].valid & trk[t].compPend & !trk[t].fromIo & lk[trk[t].agent].rspDn.n < RSPD_CAP
  ==>
  begin
    SendRspDn(trk[t].agent, D_COMP, trk[t].line, t, trk[t].ack);
    trk[t].compPend := false;
    trk[t].dataSent := true;
  end;

  rule "home sends DBIDResp"
    trk[t].valid & trk[t].dbidPend & !trk[t].fromIo & lk[trk[t].agent].rspDn.n < RSPD_CAP
  ==>
  begin
    SendRspDn(trk[t].agent, D_DBID, trk[t].line, t, 0);
    trk[t].dbidPend := false;
  end;

  rule "home relays an InvAck"
    trk[t].valid & trk[t].invRelay > 0 & !trk[t].fromIo & lk[trk[t].agent].rspDn.n < RSPD_CAP
  ==>
  begin
    SendRspDn(trk[t].agent, D_INVACK, trk[t].line, t, 0);
    trk[t].invRelay := trk[t].invRelay - 1;
    trk[t].invRelayed := trk[t].invRelayed + 1;
  end;

  rule "home reads memory after a snoop without data"
    trk[t].valid & trk[t].needMem & !SnoopsOut(t)
  ==>
  begin
    trk[t].needMem := false;
    if !trk[t].slot then MemToSlot(t); endif;
  end;

  rule "atomic executes"
    trk[t].valid & trk[t].op = T_AT & trk[t].stage = T_ACTIVE & !trk[t].done & !trk[t].reqGone
    & !trk[t].opWait & trk[t].slot & !trk[t].needMem & !SnoopsOut(t)
    & lk[trk[t].agent].datDn.n < DATD_CAP
  ==>
  var l : Line; old : Val;
  begin
    l := trk[t].line;
    old := trk[t].sv;
    if !trk[t].sp then
      assert gAccept[l] | old = gLast[l] "atomic operated on stale data";
      mem[l].v := (old + 1) % NV; mem[l].p := false;
      gLast[l] := mem[l].v;
      gAccept[l] := false;
    else
      mem[l].v := old; mem[l].p := true;
    endif;
    SendDatDn(trk[t].agent, D_ATDATA, l, t, CI, 0, trk[t].sp, old);
    trk[t].done := true;
  end;

  rule "I/O read data returned"
    trk[t].valid & trk[t].op = T_IOR & trk[t].stage = T_ACTIVE & !trk[t].done
    & trk[t].slot & !trk[t].needMem & !SnoopsOut(t)
  ==>
  var l : Line;
  begin
    l := trk[t].line;
    assert trk[t].sp | gAccept[l] | trk[t].sv = gLast[l] "stale data returned on AXI R";
    trk[t].done := true;
  end;

  rule "I/O write performed"
    trk[t].valid & trk[t].op = T_IOW & trk[t].stage = T_ACTIVE & !trk[t].done & !SnoopsOut(t)
  ==>
  var l : Line;
  begin
    l := trk[t].line;
    for j : IoIdx do
      if io[j].active & io[j].op = IO_WR & io[j].age < io[trk[t].io].age then
        assert io[j].stage = IO_ORDERED "write of one AXI ID visible before an earlier one";
      endif;
    endfor;
    mem[l].v := trk[t].wv; mem[l].p := false;
    gLast[l] := trk[t].wv;
    gAccept[l] := false;
    io[trk[t].io].stage := IO_ORDERED;
    trk[t].done := true;

    -- B goes now, and the stash is offered
    if trk[t].stashSt = SS_ASKED then
      IoClose(t);
      trk[t].ioDone := true;
      Snoop(t, trk[t].stashTo, S_STASH);
      trk[t].stashSt := SS_OFFERED;
    endif;
  end;

  rule "home sends a stash CompData"
    trk[t].valid & trk[t].stashSt = SS_GRANTED & trk[t].dataPend & lk[trk[t].stashTo].datDn.n < DATD_CAP
  ==>
  begin
    SendDatDn(trk[t].stashTo, D_STASH, trk[t].line, t, trk[t].grantSt, 0, trk[t].sp, trk[t].sv);
    trk[t].dataPend := false;
    trk[t].dataSent := true;
  end;

  rule "tracker closes"
    trk[t].valid & trk[t].stage = T_ACTIVE & !SnoopsOut(t)
    & !trk[t].dataPend & !trk[t].compPend & !trk[t].dbidPend & trk[t].invRelay = 0
    & !trk[t].compAck & !trk[t].opWait & !trk[t].needMem & trk[t].fwdResp & trk[t].fwdData
    & (trk[t].op != T_AT | trk[t].done | trk[t].reqGone)
    & (trk[t].op != T_IOR | trk[t].done)
    & (trk[t].op != T_IOW | trk[t].done)
  ==>
  begin
    if (trk[t].op = T_IOR | trk[t].op = T_IOW) & !trk[t].ioDone then IoClose(t); endif;
    Close(t);
  end;

endruleset;

-- HOME RECEIVES
ruleset c : Clu do

  rule "home takes RSP up"
    lk[c].rspUp.n > 0
  ==>
  var m : RspUpMsg; t : Trk;
  begin
    m := lk[c].rspUp.q[0];
    PopRspUp(lk[c].rspUp);
    t := m.trk;
    assert trk[t].valid "response to a free tracker";
    switch m.op
    case U_COMPACK:
      assert trk[t].compAck & trk[t].dataSent
             & (IsAgent(t, c) | (trk[t].stashSt = SS_GRANTED & trk[t].stashTo = c)) "unexpected CompAck";
      assert trk[t].invRelay = 0 "CompAck before every InvAck was relayed";
      trk[t].compAck := false;
    case U_INVACK:
      assert trk[t].snpWait[c] & trk[t].snpOp = S_INV "unexpected InvAck";
      trk[t].snpWait[c] := false;
      if m.held & trk[t].stage = T_BCAST then trk[t].held := true; endif;
      if trk[t].countInv then trk[t].invRelay := trk[t].invRelay + 1; endif;
    case U_SNPRESP:
      assert trk[t].snpWait[c] & trk[t].snpOp != S_INV "unexpected SnpResp";
      trk[t].snpWait[c] := false;
      if trk[t].snpOp = S_STASH then
        assert !m.held & !m.dirty & trk[t].stashSt = SS_OFFERED "stash answered held";
        if m.fwd then
          trk[t].stashSt := SS_FILL;
          trk[t].agent := c;
          trk[t].held := false;
          trk[t].stage := T_ALLOC;
        else
          trk[t].stashSt := SS_NONE;
        endif;
      endif;
      if m.held & trk[t].stage = T_BCAST then trk[t].held := true; endif;
      if trk[t].snpOp = S_FWDS | trk[t].snpOp = S_FWDU then
        assert !trk[t].fwdResp "second SnpResp to a forward";
        trk[t].fwdResp := true;
        trk[t].fwdDirty := m.dirty;
        if !m.fwd then
          assert !trk[t].fwdData "forwarded data without a forward";
          trk[t].fwdData := true;
          MemToSlot(t);
          Grant(t, (trk[t].snpOp = S_FWDS) ? CSC : CUC);
        elsif trk[t].fwdData & m.dirty & trk[t].snpOp = S_FWDS then
          SlotToMem(t);
        endif;
      endif;
    endswitch;
  end;

  rule "home takes DAT up"
    lk[c].datUp.n > 0
  ==>
  var m : DatUpMsg; t : Trk;
  begin
    m := lk[c].datUp.q[0];
    PopDatUp(lk[c].datUp);
    t := m.trk;
    assert trk[t].valid "data to a free tracker";
    switch m.op
    case U_SNPDATA:
      assert trk[t].snpWait[c] & (trk[t].snpOp = S_UNIQUE | trk[t].snpOp = S_SHARED) "unexpected SnpRespData";
      trk[t].snpWait[c] := false;
      if trk[t].stage = T_BCAST then trk[t].held := true; endif;
      trk[t].slot := true; trk[t].sv := m.v; trk[t].sp := m.poison;
      SlotToMem(t);
    case U_FWDDATA:
      assert (trk[t].snpOp = S_FWDS | trk[t].snpOp = S_FWDU) & trk[t].owner = c & !trk[t].fwdData
             "unexpected forwarded data";
      trk[t].fwdData := true;
      trk[t].slot := true; trk[t].sv := m.v; trk[t].sp := m.poison;
      if !trk[t].reqGone then Grant(t, m.st); endif;
      if trk[t].fwdResp & trk[t].fwdDirty & trk[t].snpOp = S_FWDS then SlotToMem(t); endif;
    case U_WRDATA:
      assert trk[t].op = T_WB & IsAgent(t, c) & trk[t].opWait "unexpected WriteBack data";
      trk[t].opWait := false;
      if m.still then mem[trk[t].line].v := m.v; mem[trk[t].line].p := m.poison; endif;
    case U_ATDATA:
      assert trk[t].op = T_AT & IsAgent(t, c) & trk[t].opWait "unexpected atomic operand";
      trk[t].opWait := false;
    endswitch;
  end;

endruleset;

-- ERRORS AND RECOVERY
ruleset w : Way do
  rule "uncorrectable filter error"
    USE_UE & gUE < MAX_UE & fw[w].st != F_ERR
  ==>
  begin
    gUE := gUE + 1;
    fw[w].st := F_ERR;
    undefine fw[w].tag;
    undefine fw[w].pres;
  end;

  -- the sweep clears a fenced cluster's presence and poisons what it owned
  rule "sweep"
    (fw[w].st = F_S | fw[w].st = F_U) & !Busy(w) & chain[fw[w].tag].n = 0
    & exists c : Clu do cl[c].fenced & fw[w].pres[c] endexists
  ==>
  var l : Line;
  begin
    l := fw[w].tag;
    if fw[w].st = F_U then
      PoisonMem(l);
      fw[w].st := F_I; undefine fw[w].tag; undefine fw[w].pres;
    else
      for c : Clu do if cl[c].fenced then fw[w].pres[c] := false; endif; endfor;
      if forall c : Clu do !fw[w].pres[c] endforall then
        fw[w].st := F_I; undefine fw[w].tag; undefine fw[w].pres;
      endif;
    endif;
  end;
endruleset;

-- SOFTWARE
-- flush every cluster, clear the ERR ways, and repeat if FILT_UE moved meanwhile
rule "software starts a flush"
  ErrSet() & !swFlush
==>
begin
  swFlush := true;
  swUE := gUE;
  for c : Clu do swDone[c] := false; endfor;
end;

ruleset c : Clu do
  rule "cluster has flushed"
    Flushing(c) & !cl[c].hung & !cl[c].fenced & Idle(c)
    & forall l : Line do !Holds(c, l) & !stashAcc[c][l] endforall
  ==>
  begin
    swDone[c] := true;
  end;
endruleset;

rule "software starts a clear pass"
  swFlush & swPass = PS_IDLE & forall c : Clu do cl[c].fenced | swDone[c] endforall
==>
begin
  swPass := PS_READ;
  swPassStart := AnyFenced();
  swPassFence := false;

  -- Software has been told of the lost lines, so their data is no longer compared.
  if gFencePoison then
    for l : Line do if Find(l) = NW then gAccept[l] := true; gLast[l] := 0; endif; endfor;
  endif;
end;

rule "clear pass writes the set"
  swPass = PS_READ
==>
begin
  for w : Way do
    if fw[w].st = F_ERR then fw[w].st := F_I; endif;
  endfor;
  for t : Trk do
    if trk[t].valid & trk[t].stage = T_PARK then trk[t].stage := T_ALLOC; endif;
  endfor;
  swPass := PS_WRITTEN;
end;

rule "clear pass ends"
  swPass = PS_WRITTEN
==>
begin
  if !swPassStart & (!swPassFence | PLAN_PASS_FENCE) then gFencePoison := false; endif;
  swPass := PS_IDLE;
  swPassStart := false;
  swPassFence := false;

  if gUE != swUE then
    swUE := gUE;
    gRepeat := true;
    for c : Clu do swDone[c] := false; endfor;
  else
    swFlush := false;
    swUE := 0;
    for c : Clu do swDone[c] := false; endfor;
  endif;
end;

-- Re-admission after the sweep, with no request of the cluster open. It comes back empty and without
-- credits, and stops again only where MAX_HANG allows a second stop.
ruleset c : Clu do
  rule "software re-admits a fenced cluster"
    USE_READMIT & cl[c].fenced
    & forall w : Way do (fw[w].st = F_S | fw[w].st = F_U) -> !fw[w].pres[c] endforall
    & forall t : Trk do trk[t].valid -> !IsAgent(t, c) endforall
  ==>
  begin
    cl[c].hung := false;
    cl[c].fenced := false;
    if MAX_HANG >= 2 then cl[c].back := true; endif;
  end;
endruleset;

-- Taken only while a clear pass runs, where no timer can fence a cluster that has flushed.
ruleset c : Clu do
  rule "software forces a fence"
    USE_FORCE & cl[c].hung & !cl[c].fenced & swPass != PS_IDLE
  ==>
  begin
    Fence(c);
  end;
endruleset;

-- A timer may expire only on a cluster that has stopped, except that under PLAN_TIMER the CompAck
-- timer also runs while the requester itself still waits on a stopped sharer. The owner's timer of a
-- forward runs until its FwdData is in, past its SnpResp.
ruleset t : Trk; c : Clu do
  rule "agent timeout fences a cluster"
    trk[t].valid & !cl[c].fenced
    & ( (cl[c].hung
         & (trk[t].snpPend[c] | trk[t].snpWait[c]
            | (!PLAN_FWD_TIMER & trk[t].fwdResp & !trk[t].fwdData & trk[t].owner = c)
            | (IsAgent(t, c) & (trk[t].compAck | trk[t].opWait | trk[t].dataPend
                                   | trk[t].compPend | trk[t].dbidPend | trk[t].invRelay > 0))
            | (trk[t].stashSt = SS_GRANTED & trk[t].stashTo = c & (trk[t].dataPend | trk[t].compAck))))
      | (PLAN_TIMER & !cl[c].hung & IsAgent(t, c) & trk[t].compAck & trk[t].dataSent & trk[t].countInv
         & exists h : Clu do cl[h].hung & (trk[t].snpPend[h] | trk[t].snpWait[h]) endexists))
  ==>
  begin
    Fence(c);
  end;
endruleset;

-- An unused reservation runs the agent timer too, or a stopped cluster keeps it for good.
ruleset c : Clu do
  rule "agent timeout on an unused reservation"
    !PLAN_RESV_TIMER & cl[c].hung & !cl[c].fenced & (resv[c] > 0 | pcrd[c] > 0)
  ==>
  begin
    Fence(c);
  end;
endruleset;

-- INVARIANTS
invariant "only a stopped cluster is fenced"
  forall c : Clu do cl[c].fenced -> cl[c].hung endforall;

invariant "one writer or many readers"
  forall l : Line do forall a : Clu do forall b : Clu do
    (a != b & !cl[a].fenced & !cl[b].fenced & (cl[a].line[l].st = CUC | cl[a].line[l].st = CUD))
    -> cl[b].line[l].st = CI
  endforall endforall endforall;

invariant "presence covers every cached copy"
  forall c : Clu do forall l : Line do
    (!cl[c].fenced & Holds(c, l))
    -> ( ErrSet()
       | (Find(l) != NW & fw[Find(l)].pres[c])
       | (cl[c].line[l].active & (cl[c].line[l].op = R_WB | cl[c].line[l].op = R_EV))
       | exists t : Trk do trk[t].valid & trk[t].line = l & (trk[t].snpPend[c] | trk[t].snpWait[c]) endexists
       | exists i : Slot do i < lk[c].snp.n & lk[c].snp.q[i].line = l endexists )
  endforall endforall;

invariant "cached data is the last written value"
  forall c : Clu do forall l : Line do
    (!cl[c].fenced & cl[c].line[l].st != CI & !cl[c].line[l].poison & !gAccept[l])
    -> cl[c].line[l].v = gLast[l]
  endforall endforall;

-- Left out under PLAN_ERR_PARK, so that the run shows where the old rule leads.
invariant "a parked lookup waits for a decided tracker of its set"
  PLAN_ERR_PARK | forall t : Trk do
    (trk[t].valid & trk[t].stage = T_PARK)
    -> exists u : Trk do trk[u].valid & u != t & trk[u].stage = T_ACTIVE endexists
  endforall;

invariant "a U owner in the filter is the only holder"
  forall w : Way do
    fw[w].st = F_U -> forall a : Clu do forall b : Clu do
      (a != b & fw[w].pres[a]) -> !fw[w].pres[b] endforall endforall
  endforall;

invariant "a stashed line is never poisoned by its target's fence"
  forall l : Line do gStash[l] -> !mem[l].p endforall;

invariant "memory and the stashed copy agree"
  forall c : Clu do forall l : Line do
    (gStash[l] & !cl[c].fenced & cl[c].line[l].st = CSC)
    -> (cl[c].line[l].v = mem[l].v & cl[c].line[l].poison = mem[l].p)
  endforall endforall;

-- A pending fill needs the target's accept, and the target takes the fill's CompData only once, which
-- the rule that takes it checks.
invariant "a fill is taken at most once and only after an accept"
  forall t : Trk do
    (trk[t].valid & (trk[t].stashSt = SS_FILL | (trk[t].stashSt = SS_GRANTED & trk[t].dataPend)))
    -> stashAcc[trk[t].stashTo][trk[t].line]
  endforall
  & forall c : Clu do forall l : Line do
    stashAcc[c][l]
    -> exists t : Trk do
         trk[t].valid & trk[t].line = l & trk[t].stashSt != SS_NONE & trk[t].stashSt != SS_ASKED
         & trk[t].stashTo = c
       endexists
  endforall endforall;

-- DRAIN
-- The request budget makes every path finite, so a state without an enabled rule that is not drained
-- is a hang. The verifier runs with stuck-state detection and this rule keeps drained states live.
function Drained() : boolean;
begin
  return forall t : Trk do !trk[t].valid endforall
       & forall c : Clu do forall l : Line do
           cl[c].hung | (!cl[c].line[l].active & !stashAcc[c][l])
         endforall endforall
       & forall k : IoIdx do !io[k].active endforall
       & Reserved() = 0
       & forall c : Clu do pcrd[c] = 0 endforall;
end;

rule "drained"
  Drained()
==>
begin
end;

-- CORNER CASES
cover "owner writeback crosses a forwarded snoop"
  exists c : Clu do exists l : Line do
    cl[c].line[l].active & cl[c].line[l].op = R_WB & cl[c].line[l].ebSt = CUD
    & lk[c].snp.n > 0 & (lk[c].snp.q[0].op = S_FWDS | lk[c].snp.q[0].op = S_FWDU) & lk[c].snp.q[0].line = l
  endexists endexists;

cover "back-invalidation of a dirty line while a read of the set waits"
  (NW >= NL & !USE_UE) | exists v : Trk do exists r : Trk do
    trk[v].valid & trk[v].op = T_VIC & trk[v].ownerSnp & trk[v].snpWait[trk[v].owner]
    & cl[trk[v].owner].line[trk[v].line].st = CUD
    & trk[r].valid & r != v & IsRead(trk[r].op) & trk[r].line != trk[v].line
  endexists endexists;

cover "RetryAck and PCrdGrant in flight together"
  RSPD_CAP < 2 | exists c : Clu do
    lk[c].rspDn.n = 2 & lk[c].rspDn.q[0].op = D_RETRY & lk[c].rspDn.q[1].op = D_PCRD
  endexists;

cover "atomic on a line dirty in another cluster"
  !USE_ATOM | exists t : Trk do
    trk[t].valid & trk[t].op = T_AT & trk[t].ownerSnp & trk[t].snpWait[trk[t].owner]
    & cl[trk[t].owner].line[trk[t].line].st = CUD
  endexists;

cover "uncorrectable error on a dirty line"
  !USE_UE | ErrSet() & exists c : Clu do exists l : Line do
    cl[c].line[l].st = CUD & Find(l) = NW & !cl[c].line[l].active
  endexists endexists;

cover "CleanUnique from a cluster that lost its copy, in a set with an ERR way"
  !USE_UE | exists t : Trk do
    trk[t].valid & trk[t].op = T_CU & trk[t].stage = T_BCAST & cl[trk[t].agent].line[trk[t].line].st = CI
  endexists;

cover "forward to a cluster that is then fenced"
  !USE_HANG | exists t : Trk do
    trk[t].valid & trk[t].ownerSnp & cl[trk[t].owner].fenced
    & (trk[t].snpOp = S_FWDS | trk[t].snpOp = S_FWDU) & trk[t].slot & trk[t].sp
  endexists;

cover "owner stops after its SnpResp, before its FwdData"
  !USE_HANG | exists t : Trk do
    trk[t].valid & trk[t].fwdResp & !trk[t].fwdData & cl[trk[t].owner].hung & !cl[trk[t].owner].fenced
    & !isundefined(fwdOwed[trk[t].owner].trk)
  endexists;

cover "second I/O write looked up while the first waits"
  !USE_IO | exists t : Trk do exists u : Trk do
    trk[t].valid & trk[u].valid & trk[t].op = T_IOW & trk[u].op = T_IOW
    & trk[t].stage = T_ACTIVE & trk[u].stage = T_ALLOC
  endexists endexists;

cover "fenced cluster with an ERR way in the set"
  !USE_UE | !USE_HANG | ErrSet() & AnyFenced();

cover "miss in an ERR set served poisoned after the fenced cluster is re-admitted"
  !USE_READMIT | !AnyFenced() & gFencePoison & exists t : Trk do
    trk[t].valid & trk[t].bcastDone & !trk[t].held & trk[t].slot & trk[t].sp
  endexists;

cover "held miss takes an ERR way"
  !USE_UE | MAX_UE < 2 | exists t : Trk do trk[t].valid & trk[t].fromErr & trk[t].held endexists;

cover "miss without a holder takes an ERR way for room"
  !USE_UE | MAX_UE < 2 | exists t : Trk do trk[t].valid & trk[t].fromErr & !trk[t].held endexists;

-- The other way must be held by a decided agent tracker, so the cover needs two of them.
cover "lookup parked beside the last ERR way, no holder found"
  !USE_UE | AGENT_TRK < 2 | exists t : Trk do
    trk[t].valid & trk[t].stage = T_PARK & trk[t].bcastDone & !trk[t].held & ErrCount() = 1
  endexists;

cover "cluster fenced while a clear pass runs"
  !USE_FORCE | swPass != PS_IDLE & swPassFence;

cover "re-admitted cluster stops and is fenced again"
  !USE_READMIT | MAX_HANG < 2 | exists c : Clu do cl[c].back & cl[c].fenced endexists;

cover "flush repeated after a new error"
  !USE_UE | MAX_UE < 2 | gRepeat;

cover "whole-line I/O write broadcasts SnpInv to a holder"
  !USE_IO | !USE_UE | exists t : Trk do exists c : Clu do
    trk[t].valid & trk[t].op = T_IOW & trk[t].stage = T_BCAST & trk[t].snpWait[c] & Holds(c, trk[t].line)
  endexists endexists;

cover "clear pass between a held broadcast and its second lookup"
  !USE_IO | !USE_UE | exists t : Trk do
    trk[t].valid & trk[t].bcastDone & trk[t].held & trk[t].stage = T_ALLOC & !ErrSet()
  endexists;

cover "atomic broadcast after its operand reaches a holder"
  !USE_ATOM | !USE_UE | exists t : Trk do exists c : Clu do
    trk[t].valid & trk[t].op = T_AT & trk[t].stage = T_BCAST & !trk[t].opWait & trk[t].snpWait[c]
    & Holds(c, trk[t].line)
  endexists endexists;

cover "SnpStash reaches a target with a request of the line open"
  !USE_STASH | exists c : Clu do
    lk[c].snp.n > 0 & lk[c].snp.q[0].op = S_STASH & cl[c].line[lk[c].snp.q[0].line].active
  endexists;

cover "request of the line waits behind a granted fill"
  !USE_STASH | exists t : Trk do exists u : Trk do
    trk[t].valid & trk[t].stashSt = SS_GRANTED & trk[u].valid & u != t & trk[u].line = trk[t].line
    & trk[u].op != T_VIC
  endexists endexists;

cover "fill parked on a busy way"
  !USE_STASH | NW > 1 | exists t : Trk do trk[t].valid & trk[t].stashSt = SS_FILL & trk[t].stage = T_PARK endexists;

cover "fill opens a victim"
  !USE_STASH | NW > 1 | exists t : Trk do exists v : Trk do
    trk[t].valid & trk[t].stashSt = SS_GRANTED & trk[t].dataPend & trk[v].valid & trk[v].op = T_VIC
  endexists endexists;

cover "I/O request issued while a stash is open"
  !USE_STASH | exists t : Trk do
    trk[t].valid & trk[t].ioDone & trk[t].stashSt != SS_NONE
    & exists k : IoIdx do io[k].active endexists
  endexists;

cover "stash target stops before its answer"
  !USE_STASH | !USE_HANG | exists t : Trk do
    trk[t].valid & trk[t].stashSt = SS_OFFERED & cl[trk[t].stashTo].hung
  endexists;

cover "stash target stops after its accept, before its CompAck"
  !USE_STASH | !USE_HANG | exists t : Trk do
    trk[t].valid & trk[t].stashSt = SS_GRANTED & trk[t].compAck & cl[trk[t].stashTo].hung
  endexists;

cover "fill in a set with an ERR way"
  !USE_STASH | !USE_UE | exists t : Trk do trk[t].valid & trk[t].stashSt = SS_GRANTED & ErrSet() endexists;

cover "SnpStash reaches a target whose Evict of the line waits for its Comp"
  !USE_STASH | MAX_REQ < 3 | exists c : Clu do
    lk[c].snp.n > 0 & lk[c].snp.q[0].op = S_STASH & cl[c].line[lk[c].snp.q[0].line].active
    & cl[c].line[lk[c].snp.q[0].line].op = R_EV & cl[c].line[lk[c].snp.q[0].line].ebSt != CI
  endexists;

cover "fill while another cluster's Evict of the line waits for its Comp"
  !USE_STASH | MAX_REQ < 3 | exists t : Trk do exists c : Clu do
    trk[t].valid & trk[t].stashSt = SS_GRANTED & trk[t].dataPend & c != trk[t].stashTo
    & cl[c].line[trk[t].line].active & cl[c].line[trk[t].line].op = R_EV & cl[c].line[trk[t].line].ebSt != CI
  endexists endexists;

cover "SnpStash reaches a cluster whose reads are stopped for the flush"
  !USE_STASH | !USE_UE | swFlush & exists c : Clu do lk[c].snp.n > 0 & lk[c].snp.q[0].op = S_STASH endexists;
