-- two sockets, one line homed in socket 0, two cores per socket
-- socket 0 bridge acts as home-side bridge, socket 1 bridge as requester side

const
  NCORE    : 2;
  NOUT     : 2;
  NIN      : 2;
  NST      : 2;
  NGEN     : 4;
  NVAL     : 2;
  QLEN     : 2;
  MAXFAULT : 0;
  TIMEOUTS : 0;
  LINKDOWN : 1;
  WBFABRIC : 0;
  HOMECORES : 2;
  CLEANSNOOP : 0;
  RESEND   : 1;
  REQEXPIRY : 1;

type
  SockId : 0..1;
  CoreId : 0..NCORE-1;
  Val    : 0..NVAL-1;
  GenT   : 0..NGEN-1;
  Tag    : 0..1;
  OutId  : 0..NOUT-1;
  InId   : 0..NIN-1;
  StId   : 0..NST-1;
  Agent  : 0..2;

  Data : record v : Val; p : boolean; end;
  CSt  : enum { C_I, C_S, C_E };
  Op   : enum { OP_RS, OP_RU, OP_WB };
  SnpK : enum { K_SNPS, K_SNPU };
  FRsp : enum { F_CDS, F_CDE, F_COMP, F_CDBID, F_ERR };
  LOp  : enum { L_RS, L_RU, L_WB, L_CANCEL,
                L_SNPS, L_SNPU, L_SNPCANCEL,
                L_COMP, L_CDBID, L_ERR, L_SRI, L_SRS, L_CACK, L_SCACK,
                L_CDS, L_CDE, L_WDATA, L_WDCANCEL, L_SRDI, L_SRDS };
  Cls  : enum { Q_REQ, Q_SNP, Q_RSP, Q_DAT };
  Msg  : record op : LOp; tag : Tag; gen : GenT; d : Data; end;
  Queue : record n : 0..QLEN; m : array [0..QLEN-1] of Msg; end;
  FaultK : enum { FT_DROP, FT_DUP, FT_POISON };
  Cause : enum { E_ORPHAN, E_DUP, E_LATE, E_ILLEGAL, E_OVERRUN, E_TIMEOUT,
                 E_GENEX, E_LINKDOWN };

  CoreRec : record
    st   : CSt;
    d    : Data;
    busy : boolean;
    op   : Op;
    rv   : boolean;
    rk   : FRsp;
    rd   : Data;
    sv   : boolean;
    sk   : SnpK;
    gave : boolean;
  end;

  HPhase : enum { HP_IDLE, HP_SNOOP, HP_ACK, HP_WDATA };
  RqKind : enum { RQ_CORE, RQ_IN, RQ_ST };
  HomeRec : record
    mem  : Data;
    dir  : array [Agent] of CSt;
    ph   : HPhase;
    rk   : RqKind;
    ri   : 0..1;
    ag   : Agent;
    op   : Op;
    pend : array [Agent] of boolean;
  end;

  OeSt : enum { OE_FREE, OE_WAIT, OE_SENT, OE_WDATA };
  OutRec : record
    st   : OeSt;
    core : CoreId;
    op   : Op;
    gen  : GenT;
    arr  : boolean;
  end;

  IsSt : enum { IS_FREE, IS_DEFER, IS_SNOOP, IS_DONE };
  DefK : enum { DW_OUT, DW_CACK };
  IsnRec : record
    st   : IsSt;
    tag  : Tag;
    gen  : GenT;
    k    : SnpK;
    dk   : DefK;
    di   : 0..1;
    pend : array [CoreId] of boolean;
    sh   : boolean;
    dv   : boolean;
    d    : Data;
    cx   : boolean;
  end;

  IeSt : enum { IE_FREE, IE_WAIT, IE_PRE, IE_HOME, IE_WDATA };
  InRec : record
    st  : IeSt;
    op  : Op;
    tag : Tag;
    gen : GenT;
    acc : boolean;
    cx  : boolean;
    hrv : boolean;
    hrk : FRsp;
    hrd : Data;
  end;

  SsSt : enum { SS_FREE, SS_FAR, SS_WB };
  SKind : enum { SK_HOME, SK_PRE, SK_BI };
  StRec : record
    st     : SsSt;
    kind   : SKind;
    k      : SnpK;
    gen    : GenT;
    ie     : InId;
    joined : boolean;
    retry  : boolean;
    arr    : boolean;
    wd     : Data;
    first  : GenT;
    kept   : boolean;
    ksh    : boolean;
    late   : boolean;
  end;

  FiltSt : enum { FI, FS, FE };
  LinkSt : enum { LK_UP, LK_DRAIN, LK_DOWN };

var
  core    : array [SockId] of array [CoreId] of CoreRec;
  home    : HomeRec;
  hreq    : array [CoreId] of record v : boolean; op : Op; end;
  q       : array [SockId] of array [Cls] of Queue;

  ob      : array [OutId] of OutRec;
  ostale  : array [OutId] of array [GenT] of boolean;
  cack    : array [CoreId] of boolean;
  isn     : IsnRec;

  ib      : array [InId] of InRec;
  st      : array [StId] of StRec;
  sstale  : array [StId] of array [GenT] of boolean;
  filt    : FiltSt;
  b0s     : record v : boolean; k : SnpK; end;

  link    : LinkSt;
  flushed : boolean;

  armed   : record v : boolean; dr : SockId; c : Cls; f : FaultK; end;
  faults  : 0..MAXFAULT;
  anomaly : boolean;
  lastval : Val;
  lost    : boolean;
  needless : boolean;

-- helpers

function Space(dr : SockId; c : Cls) : boolean;
begin
  return q[dr][c].n < QLEN;
end;

function Space2(dr : SockId; c : Cls) : boolean;
begin
  return q[dr][c].n + 1 < QLEN;
end;

function HasData(op : LOp) : boolean;
begin
  return op = L_CDS | op = L_CDE | op = L_WDATA | op = L_SRDI | op = L_SRDS;
end;

procedure Log(c : Cause);
begin
  -- a clean run never logs anything
  if !anomaly then
    error "unexpected message in a run with no fault or timeout";
  end;
end;

-- a resent Cancel waits until the previous copy has been received, which
-- keeps the number of copies on the link to one
function Queued(dr : SockId; c : Cls; op : LOp; tag : Tag; gen : GenT) : boolean;
begin
  for x : 0..QLEN-1 do
    if x < q[dr][c].n then
      if q[dr][c].m[x].op = op & q[dr][c].m[x].tag = tag & q[dr][c].m[x].gen = gen then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure QPush(dr : SockId; c : Cls; m : Msg);
begin
  if q[dr][c].n = QLEN then
    Log(E_OVERRUN);
  else
    q[dr][c].m[q[dr][c].n] := m;
    q[dr][c].n := q[dr][c].n + 1;
  end;
end;

function NextGen(g : GenT) : GenT;
begin
  if g = NGEN-1 then return 0; else return g + 1; end;
end;

-- home (socket 0)

procedure HomeToReq(k : FRsp; d : Data);
begin
  switch home.rk
  case RQ_CORE:
    assert !core[0][home.ri].rv "core response slot busy";
    core[0][home.ri].rv := true;
    core[0][home.ri].rk := k;
    if k = F_CDS | k = F_CDE then core[0][home.ri].rd := d; end;
  case RQ_IN:
    assert !ib[home.ri].hrv "inbound response slot busy";
    ib[home.ri].hrv := true;
    ib[home.ri].hrk := k;
    if k = F_CDS | k = F_CDE then ib[home.ri].hrd := d; end;
  case RQ_ST:
    error "snoop tracker gets no home response";
  end;
end;

procedure HomeIdle();
begin
  home.ph := HP_IDLE;
  undefine home.rk;
  undefine home.ri;
  undefine home.ag;
  undefine home.op;
end;

procedure HomeGrant();
var s : CSt;
begin
  s := C_E;
  if home.op = OP_RS then
    for o : Agent do
      if o != home.ag & home.dir[o] != C_I then s := C_S; end;
    end;
  end;
  home.dir[home.ag] := s;
  home.ph := HP_ACK;
  if s = C_E then HomeToReq(F_CDE, home.mem); else HomeToReq(F_CDS, home.mem); end;
end;

procedure HomeSnoop(o : Agent; k : SnpK);
begin
  home.pend[o] := true;
  if o = 2 then
    assert !b0s.v "bridge snoop slot busy";
    b0s.v := true;
    b0s.k := k;
  else
    assert !core[0][o].sv "core snoop slot busy";
    core[0][o].sv := true;
    core[0][o].sk := k;
  end;
end;

procedure HomeStart(rk : RqKind; ri : 0..1; ag : Agent; op : Op);
var any : boolean;
begin
  assert home.ph = HP_IDLE "home not idle";
  home.rk := rk;
  home.ri := ri;
  home.ag := ag;
  home.op := op;
  if op = OP_WB then
    if home.dir[ag] = C_E then
      home.ph := HP_WDATA;
      if rk = RQ_ST then
        -- snoop tracker write: data follows at once
        home.mem := st[ri].wd;
        home.dir[ag] := C_I;
        HomeIdle();
      else
        HomeToReq(F_CDBID, home.mem);
      end;
    else
      if rk != RQ_ST then HomeToReq(F_COMP, home.mem); end;
      HomeIdle();
    end;
  else
    home.ph := HP_SNOOP;
    any := false;
    for o : Agent do
      if o != ag & ((op = OP_RS & home.dir[o] = C_E) | (op = OP_RU & home.dir[o] != C_I)) then
        HomeSnoop(o, (op = OP_RS) ? K_SNPS : K_SNPU);
        any := true;
      end;
    end;
    if !any then HomeGrant(); end;
  end;
end;

procedure HomeSnpResp(o : Agent; sh : boolean; dv : boolean; d : Data);
var any : boolean;
begin
  assert home.ph = HP_SNOOP & home.pend[o] "unexpected snoop response at home";
  home.pend[o] := false;
  if sh then home.dir[o] := C_S; else home.dir[o] := C_I; end;
  if dv then home.mem := d; end;
  any := false;
  for a : Agent do if home.pend[a] then any := true; end; end;
  if !any then HomeGrant(); end;
end;

procedure HomeAck();
begin
  assert home.ph = HP_ACK "CompAck when home not waiting";
  HomeIdle();
end;

procedure HomeWData(d : Data);
begin
  assert home.ph = HP_WDATA "write data when home not waiting";
  home.mem := d;
  home.dir[home.ag] := C_I;
  HomeIdle();
end;

-- memory and owner stay, because the owner can be one granted after the snoop
procedure HomeWCancel();
begin
  assert home.ph = HP_WDATA "write cancel when home not waiting";
  HomeIdle();
end;

function PoisonData() : Data;
var d : Data;
begin
  d.v := 0;
  d.p := true;
  return d;
end;

-- link send with fault injection and decode-time checks

-- an entry that nothing in flight or stale can name restarts its generation
-- at 0, which keeps idle generations out of the state
function OutQuiet(e : OutId) : boolean;
begin
  for g : GenT do if ostale[e][g] then return false; end; end;
  for x : 0..QLEN-1 do
    if x < q[1][Q_REQ].n then if q[1][Q_REQ].m[x].tag = e then return false; end; end;
    if x < q[1][Q_DAT].n then
      if (q[1][Q_DAT].m[x].op = L_WDATA | q[1][Q_DAT].m[x].op = L_WDCANCEL)
         & q[1][Q_DAT].m[x].tag = e then
        return false;
      end;
    end;
    if x < q[0][Q_RSP].n then if q[0][Q_RSP].m[x].tag = e then return false; end; end;
    if x < q[0][Q_DAT].n then if q[0][Q_DAT].m[x].tag = e then return false; end; end;
  end;
  for i : InId do
    if ib[i].st != IE_FREE then if ib[i].tag = e then return false; end; end;
  end;
  return true;
end;

function StQuiet(j : StId) : boolean;
begin
  for g : GenT do if sstale[j][g] then return false; end; end;
  for x : 0..QLEN-1 do
    if x < q[0][Q_SNP].n then if q[0][Q_SNP].m[x].tag = j then return false; end; end;
    if x < q[1][Q_RSP].n then if q[1][Q_RSP].m[x].tag = j then return false; end; end;
    if x < q[1][Q_DAT].n then
      if q[1][Q_DAT].m[x].op != L_WDATA & q[1][Q_DAT].m[x].op != L_WDCANCEL
         & q[1][Q_DAT].m[x].tag = j then
        return false;
      end;
    end;
  end;
  if isn.st != IS_FREE then if isn.tag = j then return false; end; end;
  return true;
end;

procedure CanonOut(e : OutId);
begin
  if ob[e].st = OE_FREE & OutQuiet(e) then undefine ob[e].gen; end;
end;

procedure CanonSt(j : StId);
begin
  if st[j].st = SS_FREE & StQuiet(j) then undefine st[j].gen; end;
end;

procedure CanonAll();
begin
  for e : OutId do CanonOut(e); end;
  for j : StId do CanonSt(j); end;
end;

procedure QPop(dr : SockId; c : Cls);
begin
  assert q[dr][c].n > 0 "pop of empty queue";
  for i : 0..QLEN-2 do
    q[dr][c].m[i] := q[dr][c].m[i+1];
  end;
  q[dr][c].n := q[dr][c].n - 1;
  undefine q[dr][c].m[q[dr][c].n];
  CanonAll();
end;

function NewGen(g : GenT; stale : array [GenT] of boolean) : GenT;
var n : GenT;
begin
  if isundefined(g) then return 0; end;
  n := NextGen(g);
  while stale[n] do n := NextGen(n); end;
  return n;
end;

procedure FreeOutEntry(e : OutId);
begin
  ob[e].st := OE_FREE;
  undefine ob[e].core;
  undefine ob[e].op;
  ob[e].arr := false;
  CanonAll();
end;

procedure Decode(dr : SockId; c : Cls; m : Msg);
var keep : boolean;
begin
  keep := true;
  if dr = 0 & (c = Q_RSP | c = Q_DAT) then
    -- responses to the outbound tracker of socket 1, checked in arrival order
    if m.op = L_CACK then
      keep := false;
      if ostale[m.tag][m.gen] then
        ostale[m.tag][m.gen] := false;
      else
        Log(E_ORPHAN);
      end;
    elsif ob[m.tag].st = OE_SENT & ob[m.tag].gen = m.gen & !ob[m.tag].arr then
      ob[m.tag].arr := true;
    elsif ostale[m.tag][m.gen] then
      ostale[m.tag][m.gen] := false;
      Log(E_LATE);
      keep := false;
    elsif ob[m.tag].st != OE_FREE & ob[m.tag].gen = m.gen then
      Log(E_DUP);
      keep := false;
    else
      Log(E_ORPHAN);
      keep := false;
    end;
  elsif dr = 1 & (c = Q_RSP | c = Q_DAT) & m.op != L_WDATA & m.op != L_WDCANCEL then
    -- snoop responses to the snoop tracker of socket 0
    if m.op = L_SCACK then
      keep := false;
      if sstale[m.tag][m.gen] then
        sstale[m.tag][m.gen] := false;
      else
        Log(E_ORPHAN);
      end;
    elsif st[m.tag].st = SS_FAR & st[m.tag].gen = m.gen & !st[m.tag].arr then
      st[m.tag].arr := true;
    elsif sstale[m.tag][m.gen] & st[m.tag].st = SS_FAR & st[m.tag].retry
          & st[m.tag].first = m.gen & filt = FE then
      -- late data of the first snoop still answers for the line, and a late
      -- dataless answer lets the resent snoop's answer stand
      Log(E_LATE);
      if !HasData(m.op) then
        st[m.tag].late := true;
        keep := false;
      end;
    elsif sstale[m.tag][m.gen] then
      Log(E_LATE);
      keep := false;
    elsif st[m.tag].st != SS_FREE & st[m.tag].gen = m.gen then
      Log(E_DUP);
      keep := false;
    else
      Log(E_ORPHAN);
      keep := false;
    end;
  end;
  if keep then QPush(dr, c, m); end;
  CanonAll();
end;

procedure Send(dr : SockId; c : Cls; op : LOp; tag : Tag; gen : GenT; d : Data);
var m : Msg;
    f : FaultK;
begin
  -- a duplicate injected by the link can take the slot of a later message,
  -- which the receiver then drops as a pool overrun
  if link != LK_UP then return; end;
  m.op := op;
  m.tag := tag;
  m.gen := gen;
  if HasData(op) then m.d := d; else undefine m.d; end;
  if armed.v & armed.dr = dr & armed.c = c then
    f := armed.f;
    armed.v := false;
    undefine armed.dr;
    undefine armed.c;
    undefine armed.f;
    if f = FT_DROP then
      lost := true;
      return;
    end;
    if f = FT_POISON & HasData(op) then m.d.p := true; end;
    Decode(dr, c, m);
    if f = FT_DUP then Decode(dr, c, m); end;
  else
    Decode(dr, c, m);
  end;
end;

function NoData() : Data;
var d : Data;
begin
  undefine d;
  return d;
end;

-- socket 1 bridge: outbound side

procedure SnoopLocal1();
begin
  isn.st := IS_SNOOP;
  undefine isn.dk;
  undefine isn.di;
  isn.sh := false;
  isn.dv := false;
  for c : CoreId do
    assert !core[1][c].sv "socket 1 core snoop slot busy";
    core[1][c].sv := true;
    core[1][c].sk := isn.k;
    isn.pend[c] := true;
  end;
end;

procedure FreeIsn();
begin
  isn.st := IS_FREE;
  undefine isn.tag;
  undefine isn.gen;
  undefine isn.k;
  undefine isn.dk;
  undefine isn.di;
  for c : CoreId do isn.pend[c] := false; end;
  undefine isn.sh;
  undefine isn.dv;
  undefine isn.d;
  isn.cx := false;
  CanonAll();
end;

procedure OutFreed(e : OutId; tocack : boolean; c : CoreId);
begin
  if isn.st = IS_DEFER & isn.dk = DW_OUT & isn.di = e then
    if tocack then
      isn.dk := DW_CACK;
      isn.di := c;
    else
      SnoopLocal1();
    end;
  end;
  FreeOutEntry(e);
end;

procedure CackDone(c : CoreId);
begin
  assert cack[c] "CompAck with no table entry";
  cack[c] := false;
  if isn.st = IS_DEFER & isn.dk = DW_CACK & isn.di = c then
    SnoopLocal1();
  end;
end;

function OutConflict(e : OutId) : boolean;
begin
  for o : OutId do
    if o != e & (ob[o].st = OE_SENT | ob[o].st = OE_WDATA) then return true; end;
  end;
  for c : CoreId do
    if cack[c] then return true; end;
  end;
  return false;
end;

procedure CoreResp(s : SockId; c : CoreId; k : FRsp; d : Data);
begin
  assert !core[s][c].rv "core response slot busy";
  core[s][c].rv := true;
  core[s][c].rk := k;
  if k = F_CDS | k = F_CDE then core[s][c].rd := d; else undefine core[s][c].rd; end;
end;

-- socket 0 bridge: inbound side, filter and snoop tracker

procedure FreeIn(i : InId);
begin
  ib[i].st := IE_FREE;
  undefine ib[i].op;
  undefine ib[i].tag;
  undefine ib[i].gen;
  ib[i].acc := false;
  ib[i].cx := false;
  ib[i].hrv := false;
  undefine ib[i].hrk;
  undefine ib[i].hrd;
  CanonAll();
end;

function StDataQueued(j : StId) : boolean;
begin
  for x : 0..QLEN-1 do
    if x < q[1][Q_DAT].n then
      if q[1][Q_DAT].m[x].op != L_WDATA & q[1][Q_DAT].m[x].op != L_WDCANCEL
         & q[1][Q_DAT].m[x].tag = j then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure FreeSt(j : StId);
begin
  st[j].st := SS_FREE;
  undefine st[j].kind;
  undefine st[j].k;
  undefine st[j].ie;
  st[j].joined := false;
  st[j].retry := false;
  st[j].arr := false;
  undefine st[j].wd;
  undefine st[j].first;
  undefine st[j].kept;
  undefine st[j].ksh;
  st[j].late := false;
  CanonAll();
end;

function InLive(i : InId) : boolean;
begin
  return ib[i].st = IE_PRE | ib[i].st = IE_HOME | ib[i].st = IE_WDATA;
end;

function AnyStLive() : boolean;
begin
  for j : StId do if st[j].st != SS_FREE then return true; end; end;
  return false;
end;

function AnyInAlloc() : boolean;
begin
  for i : InId do if ib[i].st != IE_FREE then return true; end; end;
  return false;
end;

-- far request continues after its snoop of the far socket
procedure InToHome(i : InId);
begin
  if ib[i].cx then
    FreeIn(i);
  else
    if ib[i].op = OP_RS then
      if filt = FI then filt := FS; end;
    else
      filt := FE;
    end;
    ib[i].st := IE_HOME;
    ib[i].acc := false;
  end;
end;

procedure StartSnoop(j : StId; kind : SKind; k : SnpK);
begin
  st[j].st := SS_FAR;
  st[j].kind := kind;
  st[j].k := k;
  st[j].gen := NewGen(st[j].gen, sstale[j]);
  st[j].joined := false;
  st[j].retry := false;
  st[j].arr := false;
  st[j].kept := false;
  undefine st[j].ksh;
  st[j].late := false;
  Send(0, Q_SNP, (k = K_SNPS) ? L_SNPS : L_SNPU, j, st[j].gen, NoData());
end;

-- result of a far snoop, or of a timed-out one
procedure StResult(j : StId; sh : boolean; dv : boolean; d : Data);
var i : InId;
begin
  if sh then filt := FS; else filt := FI; end;
  switch st[j].kind
  case SK_HOME:
    -- a far read the home has not answered keeps the state it wrote
    for x : InId do
      if ib[x].st = IE_HOME & ib[x].op != OP_WB then
        filt := (ib[x].op = OP_RS) ? FS : FE;
      end;
    end;
    HomeSnpResp(2, sh, dv, d);
    FreeSt(j);
  case SK_BI:
    filt := FI;
    if st[j].joined then
      HomeSnpResp(2, false, dv, d);
      FreeSt(j);
    elsif dv then
      st[j].st := SS_WB;
      st[j].wd := d;
    else
      FreeSt(j);
    end;
  case SK_PRE:
    i := st[j].ie;
    if st[j].joined then
      HomeSnpResp(2, false, dv, d);
      FreeSt(j);
      InToHome(i);
    elsif dv then
      st[j].st := SS_WB;
      st[j].wd := d;
    else
      FreeSt(j);
      InToHome(i);
    end;
  end;
end;

-- late data of the first snoop waits in the entry for the resent snoop's answer
function Held(j : StId) : boolean;
begin
  return st[j].st = SS_FAR & !isundefined(st[j].wd.p);
end;

-- the answer of the first snoop was lost on the link, or the snoop itself
procedure AnswerPoisoned(j : StId; sh : boolean);
begin
  if !lost & link = LK_UP then needless := true; end;
  StResult(j, sh, true, PoisonData());
end;

function FirstFreeSt() : StId;
begin
  for j : StId do if st[j].st = SS_FREE then return j; end; end;
  error "no free snoop tracker entry";
end;

function AnyStFree() : boolean;
begin
  for j : StId do if st[j].st = SS_FREE then return true; end; end;
  return false;
end;

-- link down: both bridges drain at once

procedure TakeLinkDown();
begin
  if link = LK_UP then
    link := LK_DRAIN;
    flushed := false;
    for dr : SockId do
      for c : Cls do
        q[dr][c].n := 0;
        for x : 0..QLEN-1 do undefine q[dr][c].m[x]; end;
      end;
    end;
    armed.v := false;
    undefine armed.dr;
    undefine armed.c;
    undefine armed.f;
  end;
end;

startstate
begin
  for dr : SockId do for c : Cls do q[dr][c].n := 0; end; end;
  for e : OutId do ob[e].st := OE_FREE; undefine ob[e].gen; end;
  for j : StId do st[j].st := SS_FREE; undefine st[j].gen; end;
  for i : InId do ib[i].st := IE_FREE; end;
  isn.st := IS_FREE;
  for e : OutId do for g : GenT do ostale[e][g] := false; end; end;
  for j : StId do for g : GenT do sstale[j][g] := false; end; end;
  for s : SockId do
    for c : CoreId do
      core[s][c].st := C_I;
      undefine core[s][c].d;
      core[s][c].busy := false;
      undefine core[s][c].op;
      core[s][c].rv := false;
      undefine core[s][c].rk;
      undefine core[s][c].rd;
      core[s][c].sv := false;
      undefine core[s][c].sk;
      core[s][c].gave := false;
    end;
  end;
  home.mem.v := 0;
  home.mem.p := false;
  for a : Agent do
    home.dir[a] := C_I;
    home.pend[a] := false;
  end;
  HomeIdle();
  for c : CoreId do
    hreq[c].v := false;
    undefine hreq[c].op;
    cack[c] := false;
  end;
  for dr : SockId do
    for c : Cls do
      q[dr][c].n := 0;
      undefine q[dr][c].m;
    end;
  end;
  for e : OutId do
    undefine ob[e].gen;
    FreeOutEntry(e);
    for g : GenT do ostale[e][g] := false; end;
  end;
  FreeIsn();
  for i : InId do FreeIn(i); end;
  for j : StId do
    undefine st[j].gen;
    FreeSt(j);
    for g : GenT do sstale[j][g] := false; end;
  end;
  filt := FI;
  b0s.v := false;
  undefine b0s.k;
  link := LK_UP;
  flushed := false;
  armed.v := false;
  undefine armed.dr;
  undefine armed.c;
  undefine armed.f;
  faults := 0;
  anomaly := false;
  lastval := 0;
  lost := false;
  needless := false;
end;

-- cores

ruleset s : SockId; c : CoreId do

  alias me : core[s][c] do

  rule "store"
    !me.busy & me.st = C_E & !me.d.p & (s = 0 | link = LK_UP)
  ==>
    me.d.v := (me.d.v = NVAL-1) ? 0 : me.d.v + 1;
    lastval := me.d.v;
  end;

  rule "silent drop of S"
    !me.busy & me.st = C_S
  ==>
    me.st := C_I;
    undefine me.d;
  end;

  -- cores of socket 0 from HOMECORES up stay idle in I, which cuts the model's size
  ruleset op : Op do
    rule "core request"
      !me.busy & !me.rv & (s = 1 | c < HOMECORES)
      & ((op = OP_RS & me.st = C_I) | (op = OP_RU & me.st != C_E) | (op = OP_WB & me.st = C_E))
      & (s = 0 | exists e : OutId do ob[e].st = OE_FREE & link = LK_UP
                   & exists g : GenT do !ostale[e][g] end end)
    ==>
      var done : boolean;
      begin
      me.busy := true;
      me.op := op;
      if s = 0 then
        hreq[c].v := true;
        hreq[c].op := op;
      else
        -- outbound allocation, lowest free entry, skipping stale generations
        done := false;
        for e : OutId do
          if !done & ob[e].st = OE_FREE then
            ob[e].op := op;
            ob[e].core := c;
            ob[e].st := OE_WAIT;
            ob[e].arr := false;
            ob[e].gen := NewGen(ob[e].gen, ostale[e]);
            -- no response for this tag and generation may still be in flight
            for x : 0..QLEN-1 do
              for cl : Cls do
                if x < q[0][cl].n & (cl = Q_RSP | cl = Q_DAT) then
                  assert !(q[0][cl].m[x].tag = e & q[0][cl].m[x].gen = ob[e].gen)
                    "response in flight for a reused outbound generation";
                end;
              end;
            end;
            done := true;
          end;
        end;
      end;
    end;
  end;

  -- WriteData waits in its send queue for a credit, which a WriteData left
  -- on the link by a timed-out far entry can hold
  rule "core takes response"
    me.rv & (s = 1 & me.rk = F_CDBID & link = LK_UP -> Space(1, Q_DAT))
  ==>
    switch me.rk
    case F_CDS, F_CDE:
      assert me.busy & me.op != OP_WB "CompData without read";
      me.st := (me.rk = F_CDS) ? C_S : C_E;
      me.d := me.rd;
      if !me.d.p & (s = 0 | link = LK_UP) then
        assert me.d.v = lastval "good data differs from last value written";
      end;
      me.busy := false;
      undefine me.op;
      if s = 0 then HomeAck(); else CackDone(c); end;
    case F_CDBID:
      assert me.busy & me.op = OP_WB "CompDBID without WriteBack";
      if me.gave then
        assert s = 1 & me.st = C_I "write cancel in the home socket";
      else
        assert me.st = C_E "CompDBID after a snoop took the data";
      end;
      if s = 0 then
        HomeWData(me.d);
      else
        for e : OutId do
          if ob[e].st = OE_WDATA & ob[e].core = c then
            if link = LK_UP then
              assert Space(1, Q_DAT) "no credit for WriteData";
              if me.gave then
                Send(1, Q_DAT, L_WDCANCEL, e, ob[e].gen, NoData());
              else
                Send(1, Q_DAT, L_WDATA, e, ob[e].gen, me.d);
              end;
            end;
            OutFreed(e, false, c);
          end;
        end;
      end;
      me.st := C_I;
      undefine me.d;
      me.busy := false;
      undefine me.op;
      me.gave := false;
    case F_COMP:
      assert me.busy & me.op = OP_WB "Comp without WriteBack";
      me.st := C_I;
      undefine me.d;
      me.busy := false;
      undefine me.op;
      me.gave := false;
    case F_ERR:
      assert me.busy "ErrResp without request";
      if me.op = OP_WB then
        me.st := C_I;
        undefine me.d;
      end;
      me.busy := false;
      undefine me.op;
      me.gave := false;
    end;
    me.rv := false;
    undefine me.rk;
    undefine me.rd;
  end;

  -- A writeback that has not yet left is either found by the bridge and
  -- answered Comp, or, with WBFABRIC, taken as one still waiting in the fabric,
  -- which goes on and is cancelled at its CompDBID. Only core 0 of socket 1
  -- takes that path, because the cores are symmetric.
  -- with CLEANSNOOP, a far core whose E copy equals memory may answer
  -- without data
  ruleset found : boolean; clean : boolean do
  rule "core takes snoop"
    me.sv & (s = 0 | Space(1, Q_DAT))
    & (found | (WBFABRIC = 1 & s = 1 & c = 0 & me.busy & me.op = OP_WB & me.st = C_E))
    & (clean -> CLEANSNOOP = 1 & s = 1 & me.st = C_E & !me.busy & !me.d.p
                & !home.mem.p & me.d.v = home.mem.v)
  ==>
    var sh : boolean;
        dv : boolean;
        d  : Data;
    begin
      sh := false;
      dv := false;
      undefine d;
      if clean then
        sh := me.sk = K_SNPS;
        if sh then
          me.st := C_S;
        else
          me.st := C_I;
          undefine me.d;
        end;
      elsif me.st = C_E then
        dv := true;
        d := me.d;
        if me.sk = K_SNPS & !(me.busy & me.op = OP_WB) then
          sh := true;
          me.st := C_S;
        else
          me.st := C_I;
          undefine me.d;
        end;
      elsif me.st = C_S then
        if me.sk = K_SNPS then
          sh := true;
        else
          me.st := C_I;
          undefine me.d;
        end;
      end;
      me.sv := false;
      undefine me.sk;
      if s = 0 then
        HomeSnpResp(c, sh, dv, d);
      else
        assert isn.st = IS_SNOOP & isn.pend[c] "snoop response with no snoop entry";
        isn.pend[c] := false;
        -- the snoop took the data of a writeback still waiting to leave
        if dv & me.busy & me.op = OP_WB then
          me.gave := true;
          for e : OutId do
            if found & ob[e].st = OE_WAIT & ob[e].core = c then
              CoreResp(1, c, F_COMP, NoData());
              OutFreed(e, false, c);
            end;
          end;
        end;
        if sh then isn.sh := true; end;
        if dv then
          isn.dv := true;
          isn.d := d;
        end;
        if forall x : CoreId do !isn.pend[x] end then isn.st := IS_DONE; end;
      end;
  end;
  end;

  end;
end;

-- home of socket 0

ruleset c : CoreId do
  rule "home takes core request"
    home.ph = HP_IDLE & hreq[c].v
  ==>
    hreq[c].v := false;
    HomeStart(RQ_CORE, c, c, hreq[c].op);
    undefine hreq[c].op;
  end;
end;

ruleset i : InId do
  rule "home takes bridge request"
    home.ph = HP_IDLE & ib[i].st = IE_HOME & !ib[i].acc
  ==>
    ib[i].acc := true;
    HomeStart(RQ_IN, i, 2, ib[i].op);
  end;
end;

ruleset j : StId do
  rule "home takes snoop tracker write"
    home.ph = HP_IDLE & st[j].st = SS_WB
  ==>
    var i : InId;
        pre : boolean;
    begin
      pre := st[j].kind = SK_PRE;
      if pre then i := st[j].ie; end;
      HomeStart(RQ_ST, j, 2, OP_WB);
      FreeSt(j);
      if pre then InToHome(i); end;
  end;
end;

-- socket 1 bridge

ruleset e : OutId do
  rule "outbound request leaves"
    ob[e].st = OE_WAIT & !OutConflict(e) & Space(1, Q_REQ) & link = LK_UP
  ==>
    ob[e].st := OE_SENT;
    Send(1, Q_REQ, (ob[e].op = OP_RS) ? L_RS : ((ob[e].op = OP_RU) ? L_RU : L_WB),
         e, ob[e].gen, NoData());
  end;

  rule "outbound timeout"
    TIMEOUTS = 1 & REQEXPIRY = 1 & link = LK_UP
    & (ob[e].st = OE_WAIT | (ob[e].st = OE_SENT & !ob[e].arr))
    & (ob[e].st = OE_WAIT | Space(1, Q_REQ))
  ==>
    var wb : boolean;
    begin
    anomaly := true;
    wb := ob[e].op = OP_WB;
    CoreResp(1, ob[e].core, F_ERR, NoData());
    if ob[e].st = OE_SENT then
      ostale[e][ob[e].gen] := true;
      Send(1, Q_REQ, L_CANCEL, e, ob[e].gen, NoData());
    end;
    OutFreed(e, false, 0);

    -- the requester drops its data while the far home still records this
    -- socket as owner, so the far drain must write the line poisoned
    if wb then TakeLinkDown(); end;
  end;

  ruleset g : GenT do
    rule "cancel resent"
      TIMEOUTS = 1 & RESEND = 1 & link = LK_UP & ostale[e][g] & Space(1, Q_REQ)
      & !Queued(1, Q_REQ, L_CANCEL, e, g)
    ==>
      Send(1, Q_REQ, L_CANCEL, e, g, NoData());
    end;
  end;
end;

rule "socket 1 takes response"
  q[0][Q_RSP].n > 0
==>
  var m : Msg;
      c : CoreId;
  begin
    m := q[0][Q_RSP].m[0];
    QPop(0, Q_RSP);
    assert ob[m.tag].st = OE_SENT & ob[m.tag].gen = m.gen "response passed decode with no entry";
    c := ob[m.tag].core;
    switch m.op
    case L_COMP:
      assert ob[m.tag].op = OP_WB "Comp for a read";
      CoreResp(1, c, F_COMP, NoData());
      OutFreed(m.tag, false, c);
    case L_CDBID:
      assert ob[m.tag].op = OP_WB "CompDBID for a read";
      CoreResp(1, c, F_CDBID, NoData());
      ob[m.tag].st := OE_WDATA;
    case L_ERR:
      CoreResp(1, c, F_ERR, NoData());
      OutFreed(m.tag, false, c);
    else
      error "unexpected opcode on socket 1 response class";
    end;
end;

rule "socket 1 takes data"
  q[0][Q_DAT].n > 0
==>
  var m : Msg;
      c : CoreId;
  begin
    m := q[0][Q_DAT].m[0];
    QPop(0, Q_DAT);
    assert ob[m.tag].st = OE_SENT & ob[m.tag].gen = m.gen "data passed decode with no entry";
    c := ob[m.tag].core;
    if m.op = L_CDS | m.op = L_CDE then
      assert ob[m.tag].op != OP_WB "CompData for a WriteBack";
      assert !(ob[m.tag].op = OP_RU & m.op = L_CDS) "shared grant for ReadUnique";
      CoreResp(1, c, (m.op = L_CDS) ? F_CDS : F_CDE, m.d);
      cack[c] := true;
      OutFreed(m.tag, true, c);
    else
      error "unexpected opcode on socket 1 data class";
    end;
end;

rule "socket 1 takes snoop"
  q[0][Q_SNP].n > 0
  & (q[0][Q_SNP].m[0].op = L_SNPCANCEL -> Space(1, Q_RSP))
  & (q[0][Q_SNP].m[0].op = L_SNPCANCEL & isn.st = IS_DEFER
     & isn.tag = q[0][Q_SNP].m[0].tag & isn.gen = q[0][Q_SNP].m[0].gen -> Space2(1, Q_RSP))
  & (q[0][Q_SNP].m[0].op != L_SNPCANCEL ->
       (isn.st = IS_FREE | (isn.tag = q[0][Q_SNP].m[0].tag & isn.gen = q[0][Q_SNP].m[0].gen)))
==>
  var m : Msg;
  begin
    m := q[0][Q_SNP].m[0];
    QPop(0, Q_SNP);
    if m.op = L_SNPCANCEL then
      if isn.st != IS_FREE & isn.tag = m.tag & isn.gen = m.gen then
        if isn.st = IS_DEFER then
          -- never issued, so the caches are taken to answer I
          FreeIsn();
          Send(1, Q_RSP, L_SRI, m.tag, m.gen, NoData());
          Send(1, Q_RSP, L_SCACK, m.tag, m.gen, NoData());
        else
          isn.cx := true;
        end;
      else
        Send(1, Q_RSP, L_SCACK, m.tag, m.gen, NoData());
      end;
    elsif isn.st != IS_FREE then
      Log(E_DUP);
    else
      isn.tag := m.tag;
      isn.gen := m.gen;
      isn.k := (m.op = L_SNPS) ? K_SNPS : K_SNPU;
      isn.cx := false;
      isn.st := IS_DEFER;
      for e : OutId do
        if (ob[e].st = OE_SENT & ob[e].arr) | ob[e].st = OE_WDATA then
          isn.dk := DW_OUT;
          isn.di := e;
        end;
      end;
      for c : CoreId do
        if cack[c] then
          isn.dk := DW_CACK;
          isn.di := c;
        end;
      end;
      if isundefined(isn.dk) then SnoopLocal1(); end;
    end;
end;

rule "socket 1 snoop response leaves"
  isn.st = IS_DONE & Space(1, Q_RSP) & Space(1, Q_DAT)
  & (isn.cx & !isn.dv -> Space2(1, Q_RSP))
==>
  if isn.cx then
    if isn.dv then
      Send(1, Q_DAT, isn.sh ? L_SRDS : L_SRDI, isn.tag, isn.gen, isn.d);
    else
      Send(1, Q_RSP, isn.sh ? L_SRS : L_SRI, isn.tag, isn.gen, NoData());
    end;
    Send(1, Q_RSP, L_SCACK, isn.tag, isn.gen, NoData());
  elsif isn.dv then
    Send(1, Q_DAT, isn.sh ? L_SRDS : L_SRDI, isn.tag, isn.gen, isn.d);
  else
    Send(1, Q_RSP, isn.sh ? L_SRS : L_SRI, isn.tag, isn.gen, NoData());
  end;
  FreeIsn();
end;

-- socket 0 bridge

rule "socket 0 takes request"
  q[1][Q_REQ].n > 0 & Space(0, Q_RSP)
  & (q[1][Q_REQ].m[0].op != L_CANCEL ->
       exists i : InId do ib[i].st = IE_FREE
         | (ib[i].tag = q[1][Q_REQ].m[0].tag & ib[i].gen = q[1][Q_REQ].m[0].gen) end)
==>
  var m : Msg;
      done : boolean;
  begin
    m := q[1][Q_REQ].m[0];
    QPop(1, Q_REQ);
    if m.op = L_CANCEL then
      for i : InId do
        if ib[i].st != IE_FREE & ib[i].tag = m.tag & ib[i].gen = m.gen then
          switch ib[i].st
          case IE_WAIT:
            if ib[i].op = OP_WB then ib[i].cx := true; else FreeIn(i); end;
          case IE_PRE, IE_HOME:
            ib[i].cx := true;
          case IE_WDATA:
            HomeWData(PoisonData());
            filt := FI;
            FreeIn(i);
          end;
        end;
      end;
      Send(0, Q_RSP, L_CACK, m.tag, m.gen, NoData());
    else
      done := false;
      for i : InId do
        if ib[i].st != IE_FREE & ib[i].tag = m.tag & ib[i].gen = m.gen then
          Log(E_DUP);
          done := true;
        end;
      end;
      for i : InId do
        if !done & ib[i].st = IE_FREE then
          ib[i].st := IE_WAIT;
          ib[i].op := (m.op = L_RS) ? OP_RS : ((m.op = L_RU) ? OP_RU : OP_WB);
          ib[i].tag := m.tag;
          ib[i].gen := m.gen;
          ib[i].acc := false;
          ib[i].cx := false;
          done := true;
        end;
      end;
    end;
end;

ruleset i : InId do
  rule "far request starts"
    ib[i].st = IE_WAIT & !AnyStLive()
    & !(exists x : InId do x != i & InLive(x) end)
    & Space(0, Q_RSP) & Space(0, Q_SNP) & AnyStFree()
  ==>
    var j : StId;
    begin
    if ib[i].op = OP_WB then
      if filt = FE then
        ib[i].st := IE_HOME;
        ib[i].acc := false;
      else
        if !ib[i].cx then Send(0, Q_RSP, L_COMP, ib[i].tag, ib[i].gen, NoData()); end;
        FreeIn(i);
      end;
    elsif (ib[i].op = OP_RS & filt = FE) | (ib[i].op = OP_RU & filt != FI) then
      -- snoop the far socket first, always unique: its dirty data is written
      -- back, which clears the bridge's ownership at the home
      ib[i].st := IE_PRE;
      j := FirstFreeSt();
      st[j].ie := i;
      StartSnoop(j, SK_PRE, K_SNPU);
    else
      InToHome(i);
    end;
  end;

  rule "home response leaves for far socket"
    ib[i].st = IE_HOME & ib[i].hrv & Space(0, Q_RSP) & Space(0, Q_DAT)
  ==>
    switch ib[i].hrk
    case F_CDS, F_CDE:
      if !ib[i].cx then
        Send(0, Q_DAT, (ib[i].op = OP_RS) ? L_CDS : L_CDE, ib[i].tag, ib[i].gen, ib[i].hrd);
      end;
      HomeAck();
      FreeIn(i);
    case F_CDBID:
      if ib[i].cx | link != LK_UP then
        HomeWData(PoisonData());
        filt := FI;
        FreeIn(i);
      else
        Send(0, Q_RSP, L_CDBID, ib[i].tag, ib[i].gen, NoData());
        ib[i].st := IE_WDATA;
        ib[i].hrv := false;
        undefine ib[i].hrk;
      end;
    case F_COMP:
      if !ib[i].cx then Send(0, Q_RSP, L_COMP, ib[i].tag, ib[i].gen, NoData()); end;
      FreeIn(i);
    else
      error "unexpected home response to inbound entry";
    end;
  end;

  rule "far write data timeout"
    TIMEOUTS = 1 & REQEXPIRY = 1 & ib[i].st = IE_WDATA
  ==>
    anomaly := true;
    HomeWData(PoisonData());
    filt := FI;
    FreeIn(i);
  end;
end;

rule "socket 0 takes write data or snoop data"
  q[1][Q_DAT].n > 0
==>
  var m : Msg;
      found : boolean;
  begin
    m := q[1][Q_DAT].m[0];
    QPop(1, Q_DAT);
    if m.op = L_WDATA | m.op = L_WDCANCEL then
      found := false;
      for i : InId do
        if ib[i].st = IE_WDATA & ib[i].tag = m.tag & ib[i].gen = m.gen then
          -- a cancel leaves the filter to the far socket's new owner
          if m.op = L_WDATA then
            HomeWData(m.d);
            filt := FI;
          else
            HomeWCancel();
          end;
          FreeIn(i);
          found := true;
        end;
      end;
      if !found then Log(E_ORPHAN); end;
    elsif Held(m.tag) & st[m.tag].gen = m.gen then
      StResult(m.tag, st[m.tag].ksh, true, st[m.tag].wd);
    elsif st[m.tag].st = SS_FAR & st[m.tag].gen = m.gen then
      if m.op = L_SRDS & (st[m.tag].k = K_SNPU | filt = FS) then Log(E_ILLEGAL); end;
      if filt = FS then Log(E_ILLEGAL); end;
      StResult(m.tag, m.op = L_SRDS, true, m.d);
    elsif st[m.tag].st = SS_FAR & st[m.tag].retry & st[m.tag].first = m.gen then
      -- late data of the first snoop answers for the line once the resent
      -- snoop's answer has been taken, which keeps the line from a new far
      -- owner and that answer from a reused generation
      if st[m.tag].kept then
        StResult(m.tag, m.op = L_SRDS, true, m.d);
      else
        st[m.tag].wd := m.d;
        st[m.tag].ksh := m.op = L_SRDS;
      end;
    else
      -- the entry has already answered from late data
      assert anomaly "snoop data passed decode with no entry";
    end;
end;

rule "socket 0 takes snoop response"
  q[1][Q_RSP].n > 0
==>
  var m : Msg;
  begin
    m := q[1][Q_RSP].m[0];
    QPop(1, Q_RSP);
    if Held(m.tag) & st[m.tag].gen = m.gen then
      StResult(m.tag, st[m.tag].ksh, true, st[m.tag].wd);
    elsif st[m.tag].st = SS_FAR & st[m.tag].gen = m.gen then
      if m.op = L_SRS & st[m.tag].k = K_SNPU then Log(E_ILLEGAL); end;
      if st[m.tag].retry & filt = FE & !st[m.tag].late then
        if sstale[m.tag][st[m.tag].first] | StDataQueued(m.tag) then
          -- the first snoop's data may still come, so the dataless answer waits
          st[m.tag].kept := true;
          st[m.tag].ksh := m.op = L_SRS;
        else
          -- the SnpCancelAck came first with no answer of the first snoop
          AnswerPoisoned(m.tag, m.op = L_SRS);
        end;
      else
        StResult(m.tag, m.op = L_SRS, false, NoData());
      end;
    else
      -- the entry has already answered from late data
      assert anomaly "snoop response passed decode with no entry";
    end;
end;

ruleset j : StId do
  rule "kept snoop answer settles"
    st[j].st = SS_FAR & st[j].kept & !StDataQueued(j)
    & (st[j].late | !sstale[j][st[j].first])
  ==>
    if st[j].late then
      StResult(j, st[j].ksh, false, NoData());
    else
      AnswerPoisoned(j, st[j].ksh);
    end;
  end;
end;

rule "local-home snoop at bridge"
  b0s.v
  & !(exists j : StId do st[j].st != SS_FREE & st[j].kind = SK_HOME end)
  & !(exists i : InId do ib[i].st = IE_WDATA end)
  & Space(0, Q_SNP) & AnyStFree()
==>
  var joined : boolean;
      i : InId;
  begin
    -- a back-invalidation or far-request snoop in progress answers it
    joined := false;
    for j : StId do
      if st[j].st != SS_FREE & (st[j].kind = SK_BI | st[j].kind = SK_PRE) then
        joined := true;
        if st[j].st = SS_FAR then
          st[j].joined := true;
        else
          HomeSnpResp(2, false, true, st[j].wd);
          if st[j].kind = SK_PRE then
            i := st[j].ie;
            FreeSt(j);
            InToHome(i);
          else
            FreeSt(j);
          end;
        end;
      end;
    end;
    if !joined then
      if link != LK_UP then
        -- the drain answers without a far snoop, and the sweep has nothing
        -- left to write for the line
        if filt = FE then
          HomeSnpResp(2, false, true, PoisonData());
        else
          HomeSnpResp(2, false, false, NoData());
        end;
        filt := FI;
      elsif filt = FI then
        HomeSnpResp(2, false, false, NoData());
      elsif filt = FS & b0s.k = K_SNPS then
        HomeSnpResp(2, true, false, NoData());
      else
        StartSnoop(FirstFreeSt(), SK_HOME, b0s.k);
      end;
    end;
    b0s.v := false;
    undefine b0s.k;
  end;

rule "back-invalidation starts"
  link = LK_UP & filt != FI & !AnyStLive() & !AnyInAlloc() & Space(0, Q_SNP)
==>
  StartSnoop(0, SK_BI, K_SNPU);
end;

ruleset j : StId do
  rule "snoop tracker timeout"
    TIMEOUTS = 1 & link = LK_UP & st[j].st = SS_FAR & (!st[j].arr | st[j].kept)
    & Space2(0, Q_SNP)
  ==>
    anomaly := true;
    sstale[j][st[j].gen] := true;
    Send(0, Q_SNP, L_SNPCANCEL, j, st[j].gen, NoData());
    if !st[j].retry then
      st[j].first := st[j].gen;
      st[j].gen := NewGen(st[j].gen, sstale[j]);
      st[j].retry := true;
      Send(0, Q_SNP, (st[j].k = K_SNPS) ? L_SNPS : L_SNPU, j, st[j].gen, NoData());
    else
      if Held(j) then
        StResult(j, st[j].ksh, true, st[j].wd);
      elsif filt = FE then
        StResult(j, false, true, PoisonData());
      else
        StResult(j, false, false, NoData());
      end;
      if LINKDOWN = 1 then TakeLinkDown(); end;
    end;
  end;

  ruleset g : GenT do
    rule "snoop cancel resent"
      TIMEOUTS = 1 & RESEND = 1 & link = LK_UP & sstale[j][g] & Space(0, Q_SNP)
      & !Queued(0, Q_SNP, L_SNPCANCEL, j, g)
    ==>
      Send(0, Q_SNP, L_SNPCANCEL, j, g, NoData());
    end;
  end;
end;

-- link down and drain

rule "drain outbound entry"
  link = LK_DRAIN & exists e : OutId do ob[e].st = OE_WAIT | ob[e].st = OE_SENT end
==>
  for e : OutId do
    if ob[e].st = OE_WAIT | ob[e].st = OE_SENT then
      if ob[e].op = OP_WB then
        CoreResp(1, ob[e].core, F_COMP, NoData());
      else
        CoreResp(1, ob[e].core, F_ERR, NoData());
      end;
      OutFreed(e, false, 0);
      return;
    end;
  end;
end;

rule "drain far snoop"
  link = LK_DRAIN & isn.st = IS_DEFER
==>
  FreeIsn();
end;

rule "drain snoop tracker entry"
  link = LK_DRAIN & exists j : StId do st[j].st = SS_FAR end
==>
  for j : StId do
    if st[j].st = SS_FAR then
      if Held(j) then
        StResult(j, st[j].ksh, true, st[j].wd);
      elsif filt = FE then
        StResult(j, false, true, PoisonData());
      else
        StResult(j, false, false, NoData());
      end;
      return;
    end;
  end;
end;

rule "drain inbound entry"
  link = LK_DRAIN & exists i : InId do ib[i].st = IE_WAIT | ib[i].st = IE_WDATA end
==>
  for i : InId do
    if ib[i].st = IE_WAIT then
      FreeIn(i);
      return;
    elsif ib[i].st = IE_WDATA then
      HomeWData(PoisonData());
      filt := FI;
      FreeIn(i);
      return;
    end;
  end;
end;

rule "drain filter sweep"
  link = LK_DRAIN & filt != FI & !AnyInAlloc() & !AnyStLive() & home.ph = HP_IDLE
==>
  if filt = FE & home.dir[2] = C_E then
    home.mem := PoisonData();
    home.dir[2] := C_I;
  end;
  filt := FI;
end;

rule "drain flush of remote lines"
  link = LK_DRAIN & !flushed
  & forall e : OutId do ob[e].st = OE_FREE end
  & forall c : CoreId do !cack[c] & !core[1][c].rv end
  & isn.st = IS_FREE
==>
  for c : CoreId do
    core[1][c].st := C_I;
    undefine core[1][c].d;
  end;
  flushed := true;
end;

rule "quiesced"
  link = LK_DRAIN & flushed & filt = FI & !AnyInAlloc() & !AnyStLive()
  & forall e : OutId do ob[e].st = OE_FREE end
==>
  link := LK_DOWN;
  for e : OutId do for g : GenT do ostale[e][g] := false; end; end;
  for j : StId do for g : GenT do sstale[j][g] := false; end; end;
  CanonAll();
end;

rule "link enabled"
  link = LK_DOWN
==>
  link := LK_UP;
  flushed := false;
end;

-- faults on the link

ruleset dr : SockId; c : Cls; f : FaultK do
  rule "arm link fault"
    faults < MAXFAULT & link = LK_UP & (f = FT_POISON -> c = Q_DAT)
  ==>
    faults := faults + 1;
    anomaly := true;
    armed.v := true;
    armed.dr := dr;
    armed.c := c;
    armed.f := f;
  end;
end;

-- invariants

-- copies in socket 1 are discarded by the drain flush once the link is down
-- a copy whose writeback is outstanding is neither read nor written again
function Counted(s : SockId) : boolean;
begin
  return s = 0 | link = LK_UP;
end;

function Live(s : SockId; c : CoreId) : boolean;
begin
  return Counted(s) & core[s][c].st != C_I & !(core[s][c].busy & core[s][c].op = OP_WB);
end;

invariant "single writer"
  forall s1 : SockId do forall c1 : CoreId do
    (Live(s1, c1) & core[s1][c1].st = C_E) ->
      forall s2 : SockId do forall c2 : CoreId do
        (s1 = s2 & c1 = c2) | !Live(s2, c2)
      end end
  end end;

invariant "data value"
  forall s : SockId do forall c : CoreId do
    (Live(s, c) & !core[s][c].d.p) -> core[s][c].d.v = lastval
  end end;

invariant "one outbound transaction per line"
  forall e1 : OutId do forall e2 : OutId do
    (e1 != e2 & (ob[e1].st = OE_SENT | ob[e1].st = OE_WDATA)) ->
      !(ob[e2].st = OE_SENT | ob[e2].st = OE_WDATA)
  end end;

invariant "one inbound transaction per line"
  forall i1 : InId do forall i2 : InId do
    (i1 != i2 & InLive(i1)) -> !InLive(i2)
  end end;

invariant "no poison where no data was lost"
  !needless;

ruleset s : SockId; c : CoreId do
  liveness "every request completes"
    !core[s][c].busy;
end;
