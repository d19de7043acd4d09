-- Tsodilo-L1D message-level protocol model

const
  -- Every copy of a line carries one ghost bit: it holds the latest write or not.
  -- A FIX constant set to false gives that design-review case's counterexample
  -- (DR-09 at two caches, two lines and NID 1).
  NCACHE : 3;
  NLINE  : 1;
  NID    : 2;
  NMSHR  : 1;         -- MSHRs per cache

  FIX_DR01 : true;   -- an MSHR kills from its commit until its install
  FIX_DR04 : true;   -- the request type changes only before the grant
  FIX_DR05 : true;   -- the LR/SC window kills ReadShared too
  FIX_DR07 : true;   -- a data write counts as a change until it lands
  FIX_DR09 : true;   -- a supply copies into its own supply entry

  MEM_KILLS  : true; -- the memory side may kill what it cannot accept
  MEM_ERRORS : true;  -- a memory read may return SLVERR or DECERR
  AGING      : false; -- killed requests win first (off: any grant order)
  LRSC_MERGE : true;  -- an LR or SC may join a live read entry

type
  Cache : scalarset(NCACHE);
  Line  : scalarset(NLINE);
  Tid   : scalarset(NID);

  LState : enum { LS_I, LS_S, LS_E, LS_O, LS_M, LS_FILL, LS_UPG_S, LS_UPG_O,
                  LS_COPY_O, LS_COPY_I };

  Cmd : enum { CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_UPGRADE, CMD_MAKE_UNIQUE,
               CMD_WRITE_BACK, CMD_CLEAN_SHARED, CMD_CLEAN_INVALID,
               CMD_MAKE_INVALID };

  MPhase : enum { MPH_WAIT, MPH_BCAST, MPH_ORDERED, MPH_SNARF, MPH_SERVE,
                  MPH_CMPL };

  WPhase : enum { WB_WAIT, WB_BCAST, WB_DATA, WB_ACK, WB_GIVE };

  TPhase : enum { TX_BCAST, TX_DATA };

  Src : enum { SRC_MEM, SRC_SUP, SRC_WB };

  Mshr : record
    valid : boolean;
    cmd   : Cmd;
    phase : MPhase;
    aged  : boolean;
    tid   : Tid;
    ld    : boolean;
    st    : boolean;
    lr    : boolean;
    sc    : boolean;
    scwin : boolean;
    snf   : boolean;
    fin   : LState;
    lb    : boolean;
    err   : boolean;
  end;

  Wb : record
    valid : boolean;
    line  : Line;
    phase : WPhase;
    aged  : boolean;
    data  : boolean;
  end;

  Sup : record
    valid : boolean;
    line  : Line;
    tid   : Tid;
    ready : boolean;
    data  : boolean;
    clean : boolean;  -- own CleanShared: the line ends clean
    shr   : boolean;  -- another cache answered shared at that commit
  end;

  Txn : record
    busy  : boolean;
    line  : Line;
    req   : Cache;
    cmd   : Cmd;
    phase : TPhase;
    src   : Src;
    srcc  : Cache;
    kl    : array [Cache] of boolean;
    snarf : array [Cache] of boolean;
  end;

var
  ls    : array [Cache] of array [Line] of LState;
  cd    : array [Cache] of array [Line] of boolean;
  mshr  : array [Cache] of array [Line] of Mshr;
  resv  : array [Cache] of array [Line] of boolean;
  fpw   : array [Cache] of array [Line] of boolean;
  wpend : array [Cache] of array [Line] of boolean;
  wsc   : array [Cache] of array [Line] of boolean;
  wb    : array [Cache] of Wb;
  sup   : array [Cache] of Sup;
  txn   : array [Tid] of Txn;
  mem   : array [Line] of boolean;

-- State classes

function Readable(s : LState) : boolean;
begin
  return s = LS_S | s = LS_E | s = LS_O | s = LS_M | s = LS_UPG_S
       | s = LS_UPG_O | s = LS_COPY_O | s = LS_COPY_I;
end;

function Writable(s : LState) : boolean;
begin
  return s = LS_E | s = LS_M;
end;

function Owns(s : LState) : boolean;
begin
  return s = LS_O | s = LS_M | s = LS_UPG_O;
end;

function UpgKind(k : Cmd) : boolean;
begin
  return k = CMD_UPGRADE | k = CMD_MAKE_UNIQUE;
end;

function WantsData(k : Cmd) : boolean;
begin
  return k = CMD_READ_SHARED | k = CMD_READ_UNIQUE | k = CMD_CLEAN_SHARED
       | k = CMD_CLEAN_INVALID;
end;

function IsCbo(k : Cmd) : boolean;
begin
  return k = CMD_CLEAN_SHARED | k = CMD_CLEAN_INVALID | k = CMD_MAKE_INVALID;
end;

function VictimOn(c : Cache; l : Line) : boolean;
begin
  return wb[c].valid & wb[c].line = l;
end;

function VictimOwner(c : Cache; l : Line) : boolean;
begin
  return VictimOn(c, l) & (wb[c].phase = WB_WAIT | wb[c].phase = WB_BCAST);
end;

function LineInWindow(l : Line) : boolean;
begin
  return exists t : Tid do
    txn[t].busy & txn[t].phase = TX_BCAST & txn[t].line = l
  endexists;
end;

-- Snoop response of cache c to another agent's command k on line l

-- Kill that the snoop pipeline latches from the broadcast. Conditions that
-- can appear later in the window are only the supply-busy one below.

function SnoopKill(c : Cache; l : Line; k : Cmd) : boolean;
begin
  if mshr[c][l].valid then
    if mshr[c][l].phase = MPH_ORDERED | mshr[c][l].phase = MPH_SNARF
     | mshr[c][l].phase = MPH_CMPL then
      return true;
    endif;
    if mshr[c][l].phase = MPH_SERVE & FIX_DR01 then
      return true;
    endif;
  endif;
  if ls[c][l] = LS_COPY_O | ls[c][l] = LS_COPY_I then
    return true;
  endif;
  if VictimOn(c, l) & (wb[c].phase = WB_DATA | wb[c].phase = WB_ACK) then
    return true;
  endif;
  if fpw[c][l] & (FIX_DR05 | k != CMD_READ_SHARED) then
    return true;
  endif;
  return false;
end;

-- Kill that depends on the state at T+3: an owner whose supply entry is busy

function SupplyBusy(c : Cache; l : Line; k : Cmd) : boolean;
begin
  return Owns(ls[c][l]) & WantsData(k) & sup[c].valid;
end;

-- Rule 3: a snoop in the window that this cache will not kill

function WindowBlocks(c : Cache; l : Line) : boolean;
begin
  return exists t : Tid do
    txn[t].busy & txn[t].phase = TX_BCAST & txn[t].line = l
    & txn[t].req != c & !txn[t].kl[c]
  endexists;
end;

function OwnerCount(l : Line) : 0..4;
var n : 0..4;
begin
  n := 0;
  for c : Cache do
    if Owns(ls[c][l]) | ls[c][l] = LS_COPY_O then n := n + 1; endif;
    if VictimOwner(c, l) then n := n + 1; endif;
  endfor;
  return n;
end;

function OrderedCount(l : Line) : 0..4;
var n : 0..4;
begin
  n := 0;
  for c : Cache do
    if mshr[c][l].valid then
      if (mshr[c][l].phase = MPH_ORDERED | mshr[c][l].phase = MPH_CMPL
          | mshr[c][l].phase = MPH_SERVE) & !mshr[c][l].snf then
        n := n + 1;
      endif;
    endif;
    if VictimOn(c, l) & (wb[c].phase = WB_DATA | wb[c].phase = WB_ACK) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function MshrFree(c : Cache) : boolean;
var n : 0..NLINE;
begin
  n := 0;
  for l : Line do
    if mshr[c][l].valid then n := n + 1; endif;
  endfor;
  return n < NMSHR;
end;

function Eligible(l : Line) : boolean;
begin
  return !LineInWindow(l) & exists t : Tid do !txn[t].busy endexists;
end;

function AgedWaiting() : boolean;
begin
  return exists c : Cache do
    (exists l : Line do
       mshr[c][l].valid & mshr[c][l].phase = MPH_WAIT & mshr[c][l].aged
       & Eligible(l)
     endexists)
    | (wb[c].valid & wb[c].phase = WB_WAIT & wb[c].aged & Eligible(wb[c].line))
  endexists;
end;

function Quiet() : boolean;
begin
  return forall c : Cache do
      !wb[c].valid & !sup[c].valid
      & forall l : Line do !mshr[c][l].valid & !wpend[c][l] endforall
    endforall
    & forall t : Tid do !txn[t].busy endforall;
end;

-- Ghost data

procedure MakeLatest(c : Cache; l : Line);
begin
  for d : Cache do
    if !isundefined(cd[d][l]) then cd[d][l] := false; endif;
    if VictimOn(d, l) then wb[d].data := false; endif;
    if sup[d].valid & sup[d].line = l & sup[d].ready then
      sup[d].data := false;
    endif;
    if mshr[d][l].valid & mshr[d][l].phase = MPH_SERVE then
      mshr[d][l].lb := false;
    endif;
  endfor;
  mem[l] := false;
  cd[c][l] := true;
end;

procedure MakeMemLatest(l : Line);
begin
  for d : Cache do
    if !isundefined(cd[d][l]) then cd[d][l] := false; endif;
  endfor;
  mem[l] := true;
end;

-- Line and entry updates

procedure Invalidate(c : Cache; l : Line);
begin
  if ls[c][l] = LS_UPG_S | ls[c][l] = LS_UPG_O then
    ls[c][l] := LS_FILL;
  else
    ls[c][l] := LS_I;
  endif;
  undefine cd[c][l];
  resv[c][l] := false;
  fpw[c][l] := false;
end;

procedure FreeMshr(c : Cache; l : Line);
begin
  undefine mshr[c][l];
  mshr[c][l].valid := false;
end;

procedure NewMshr(c : Cache; l : Line; k : Cmd);
begin
  undefine mshr[c][l];
  mshr[c][l].valid := true;
  mshr[c][l].cmd := k;
  mshr[c][l].phase := MPH_WAIT;
  mshr[c][l].aged := false;
  mshr[c][l].ld := false;
  mshr[c][l].st := false;
  mshr[c][l].lr := false;
  mshr[c][l].sc := false;
  mshr[c][l].scwin := false;
  mshr[c][l].snf := false;
end;

procedure FreeWb(c : Cache);
begin
  undefine wb[c];
  wb[c].valid := false;
end;

procedure FreeSup(c : Cache);
begin
  undefine sup[c];
  sup[c].valid := false;
end;

procedure FreeTxn(t : Tid);
begin
  undefine txn[t];
  txn[t].busy := false;
end;

procedure StartCopy(c : Cache; l : Line; t : Tid; s : LState);
begin
  assert !sup[c].valid "supply entry busy at commit";
  ls[c][l] := s;
  undefine sup[c];
  sup[c].valid := true;
  sup[c].line := l;
  sup[c].tid := t;
  sup[c].ready := false;
  sup[c].clean := false;
  sup[c].shr := false;
  if s = LS_COPY_I then
    resv[c][l] := false;
    fpw[c][l] := false;
  endif;
end;

-- Effect of a committed command on a cache other than the requester

procedure SnoopCommit(c : Cache; l : Line; k : Cmd; t : Tid; var shared : boolean);
begin
  if ls[c][l] = LS_COPY_O | ls[c][l] = LS_COPY_I then
    error "command ordered on a line in copyback";
  endif;
  switch k
  case CMD_READ_SHARED:
    switch ls[c][l]
    case LS_M, LS_O, LS_UPG_O:
      StartCopy(c, l, t, LS_COPY_O);
      shared := true;
    case LS_E:
      ls[c][l] := LS_S;
      shared := true;
    case LS_S, LS_UPG_S:
      shared := true;
    else
    endswitch;
    if VictimOwner(c, l) then shared := true; endif;
    if mshr[c][l].valid then
      if mshr[c][l].phase = MPH_WAIT & mshr[c][l].cmd = CMD_READ_SHARED
         & mshr[c][l].ld & !mshr[c][l].st & !mshr[c][l].lr
         & !mshr[c][l].sc then
        mshr[c][l].phase := MPH_SNARF;
        mshr[c][l].tid := t;
        mshr[c][l].snf := true;
        mshr[c][l].fin := LS_S;
        mshr[c][l].aged := false;
        txn[t].snarf[c] := true;
        shared := true;
      endif;
    endif;
  case CMD_READ_UNIQUE, CMD_CLEAN_INVALID:
    switch ls[c][l]
    case LS_M, LS_O, LS_UPG_O:
      StartCopy(c, l, t, LS_COPY_I);
    case LS_E, LS_S, LS_UPG_S:
      Invalidate(c, l);
    else
    endswitch;
    if VictimOwner(c, l) then wb[c].phase := WB_GIVE; endif;
  case CMD_UPGRADE, CMD_MAKE_UNIQUE, CMD_MAKE_INVALID:
    if k = CMD_UPGRADE & Writable(ls[c][l]) then
      error "Upgrade ordered while another cache holds the line writable";
    endif;
    if Readable(ls[c][l]) then Invalidate(c, l); endif;
    if VictimOwner(c, l) then FreeWb(c); endif;
  case CMD_CLEAN_SHARED:
    if Readable(ls[c][l]) then shared := true; endif;
    if Owns(ls[c][l]) then StartCopy(c, l, t, LS_COPY_O); endif;
    if VictimOwner(c, l) then wb[c].phase := WB_GIVE; endif;
  case CMD_WRITE_BACK:
    if Writable(ls[c][l]) then
      error "WriteBack ordered while another cache holds the line writable";
    endif;
  endswitch;
end;

-- Ordering point: every agent's response, then commit or kill

procedure Order(t : Tid; memkill : boolean);
var l : Line;
    r : Cache;
    k : Cmd;
    kill : boolean;
    shared : boolean;
    moves : boolean;
begin
  l := txn[t].line;
  r := txn[t].req;
  k := txn[t].cmd;

  -- responses
  kill := memkill;
  for c : Cache do
    if c != r & (txn[t].kl[c] | SupplyBusy(c, l, k)) then kill := true; endif;
  endfor;
  if k = CMD_UPGRADE & !(ls[r][l] = LS_UPG_S | ls[r][l] = LS_UPG_O) then
    kill := true;
  endif;
  if IsCbo(k) & (ls[r][l] = LS_COPY_O | ls[r][l] = LS_COPY_I) then
    kill := true;
  endif;
  if IsCbo(k) & Owns(ls[r][l]) & WantsData(k) & sup[r].valid then
    kill := true;
  endif;

  if kill then
    -- killed: the ID frees and the requester retries aged
    FreeTxn(t);
    if k = CMD_WRITE_BACK then
      wb[r].phase := WB_WAIT;
      wb[r].aged := AGING;
    else
      mshr[r][l].phase := MPH_WAIT;
      mshr[r][l].aged := AGING;
      undefine mshr[r][l].tid;
      if k = CMD_UPGRADE & ls[r][l] = LS_FILL then
        -- stale Upgrade killed by its own requester
        if mshr[r][l].sc then
          assert !mshr[r][l].scwin "SC issued inside its window failed";
          mshr[r][l].sc := false;
          mshr[r][l].scwin := false;
        endif;
        if mshr[r][l].st | mshr[r][l].lr then
          mshr[r][l].cmd := CMD_READ_UNIQUE;
        else
          FreeMshr(r, l);
          ls[r][l] := LS_I;
        endif;
      endif;
    endif;
  else
    -- supplier
    moves := k = CMD_READ_SHARED | k = CMD_READ_UNIQUE | k = CMD_WRITE_BACK;
    txn[t].src := SRC_MEM;
    if k = CMD_WRITE_BACK then
      txn[t].src := SRC_WB;
      txn[t].srcc := r;
    endif;
    if WantsData(k) then
      for c : Cache do
        if (c != r | IsCbo(k)) & Owns(ls[c][l]) then
          txn[t].src := SRC_SUP;
          txn[t].srcc := c;
          moves := true;
        endif;
        if c != r & VictimOwner(c, l) then
          txn[t].src := SRC_WB;
          txn[t].srcc := c;
          moves := true;
        endif;
      endfor;
    endif;

    -- every other cache
    shared := false;
    for c : Cache do
      if c != r then SnoopCommit(c, l, k, t, shared); endif;
    endfor;

    -- the requester's own copy
    switch k
    case CMD_READ_SHARED, CMD_READ_UNIQUE:
      if !(mshr[r][l].valid & mshr[r][l].phase = MPH_BCAST) then
        error "commit for an MSHR not in the window";
      endif;
      mshr[r][l].phase := MPH_ORDERED;
      if k = CMD_READ_SHARED then
        if shared then mshr[r][l].fin := LS_S; else mshr[r][l].fin := LS_E; endif;
      else
        if txn[t].src = SRC_MEM then
          mshr[r][l].fin := LS_E;
        else
          mshr[r][l].fin := LS_M;
        endif;
      endif;
    case CMD_UPGRADE, CMD_MAKE_UNIQUE:
      if !(mshr[r][l].valid & mshr[r][l].phase = MPH_BCAST) then
        error "commit for an MSHR not in the window";
      endif;
      mshr[r][l].phase := MPH_SERVE;
      undefine mshr[r][l].tid;
      mshr[r][l].fin := LS_M;
      mshr[r][l].err := false;
      mshr[r][l].lb := true;
    case CMD_CLEAN_SHARED, CMD_CLEAN_INVALID, CMD_MAKE_INVALID:
      if !(mshr[r][l].valid & mshr[r][l].phase = MPH_BCAST) then
        error "commit for an MSHR not in the window";
      endif;
      if k = CMD_CLEAN_SHARED & Owns(ls[r][l]) then
        StartCopy(r, l, t, LS_COPY_O);
        sup[r].clean := true;
        sup[r].shr := shared;
      elsif k = CMD_CLEAN_INVALID & Owns(ls[r][l]) then
        StartCopy(r, l, t, LS_COPY_I);
      elsif k != CMD_CLEAN_SHARED & Readable(ls[r][l]) then
        Invalidate(r, l);
      endif;
      if k = CMD_MAKE_INVALID then MakeMemLatest(l); endif;
      if moves then
        mshr[r][l].phase := MPH_ORDERED;
      else
        FreeMshr(r, l);
      endif;
    case CMD_WRITE_BACK:
      if !(wb[r].valid & wb[r].phase = WB_BCAST) then
        error "commit for a writeback not in the window";
      endif;
      wb[r].phase := WB_DATA;
    endswitch;

    if moves then
      txn[t].phase := TX_DATA;
    else
      FreeTxn(t);
    endif;
  endif;
end;

-- Install of an MSHR whose data is in

procedure Install(c : Cache; l : Line);
var k : Cmd;
begin
  k := mshr[c][l].cmd;
  if mshr[c][l].err then
    -- every target answers ERROR and the line is not installed
    ls[c][l] := LS_I;
    undefine cd[c][l];
    FreeMshr(c, l);
    return;
  endif;

  switch k
  case CMD_READ_SHARED, CMD_READ_UNIQUE:
    if ls[c][l] != LS_FILL then error "fill for a line not pending"; endif;
    ls[c][l] := mshr[c][l].fin;
    cd[c][l] := mshr[c][l].lb;
    if mshr[c][l].ld then
      assert mshr[c][l].lb "load target served stale data";
    endif;
    if mshr[c][l].st | mshr[c][l].lr | mshr[c][l].sc then
      if k = CMD_READ_SHARED & ls[c][l] = LS_S then
        -- stores and atomics that came after the grant now need an Upgrade
        mshr[c][l].cmd := CMD_UPGRADE;
        mshr[c][l].phase := MPH_WAIT;
        mshr[c][l].aged := false;
        mshr[c][l].ld := false;
        mshr[c][l].snf := false;
        undefine mshr[c][l].fin;
        undefine mshr[c][l].lb;
        undefine mshr[c][l].err;
        ls[c][l] := LS_UPG_S;
        return;
      endif;
      if mshr[c][l].sc then
        if resv[c][l] then
          MakeLatest(c, l);
          ls[c][l] := LS_M;
          resv[c][l] := false;
          fpw[c][l] := false;
        else
          assert !mshr[c][l].scwin "SC issued inside its window failed";
        endif;
      endif;
      if mshr[c][l].st then
        MakeLatest(c, l);
        ls[c][l] := LS_M;
        resv[c][l] := false;
      endif;
      if mshr[c][l].lr then
        resv[c][l] := true;
        fpw[c][l] := true;
      endif;
    endif;
  case CMD_UPGRADE:
    if !(ls[c][l] = LS_UPG_S | ls[c][l] = LS_UPG_O) then
      error "Upgrade install on a line not held";
    endif;
    -- the commit dropped any owner without a copy-out, so the line is dirty
    ls[c][l] := LS_M;
    if mshr[c][l].st then
      MakeLatest(c, l);
      resv[c][l] := false;
    endif;
    if mshr[c][l].sc then
      if resv[c][l] then
        MakeLatest(c, l);
        resv[c][l] := false;
        fpw[c][l] := false;
      else
        assert !mshr[c][l].scwin "SC issued inside its window failed";
      endif;
    endif;
    if mshr[c][l].lr then
      resv[c][l] := true;
      fpw[c][l] := true;
    endif;
  case CMD_MAKE_UNIQUE:
    ls[c][l] := LS_M;
    MakeLatest(c, l);
    resv[c][l] := false;
  else
    error "install of an MSHR without data";
  endswitch;
  FreeMshr(c, l);
end;

-- Guards of the progress steps, shared by the rules and the deadlock check

function CanGrantMshr(c : Cache; l : Line; t : Tid) : boolean;
begin
  return mshr[c][l].valid & mshr[c][l].phase = MPH_WAIT & !txn[t].busy
       & !LineInWindow(l) & (mshr[c][l].aged | !AGING | !AgedWaiting());
end;

function CanGrantWb(c : Cache; t : Tid) : boolean;
begin
  return wb[c].valid & wb[c].phase = WB_WAIT & !txn[t].busy
       & !LineInWindow(wb[c].line) & (wb[c].aged | !AGING | !AgedWaiting());
end;

function CanCopy(c : Cache) : boolean;
begin
  return sup[c].valid & !sup[c].ready & (FIX_DR09 | !wb[c].valid);
end;

function CanBeat(t : Tid) : boolean;
begin
  return txn[t].busy & txn[t].phase = TX_DATA
       & (txn[t].src = SRC_SUP -> (sup[txn[t].srcc].valid & sup[txn[t].srcc].ready
                                   & sup[txn[t].srcc].tid = t));
end;

function CanProgress() : boolean;
begin
  return (exists t : Tid do
            (txn[t].busy & txn[t].phase = TX_BCAST) | CanBeat(t)
          endexists)
       | (exists c : Cache do
            CanCopy(c)
            | (wb[c].valid & wb[c].phase = WB_ACK)
            | (exists t : Tid do CanGrantWb(c, t) endexists)
            | (exists l : Line do
                 wpend[c][l]
                 | (mshr[c][l].valid & (mshr[c][l].phase = MPH_SERVE
                                        | mshr[c][l].phase = MPH_CMPL))
                 | (exists t : Tid do CanGrantMshr(c, l, t) endexists)
               endexists)
          endexists);
end;

-- Processor side: loads, stores and AMOs, LR, SC, CBOs, evictions

ruleset c : Cache; l : Line do

  rule "load miss"
    ls[c][l] = LS_I & !mshr[c][l].valid & !VictimOn(c, l)
    & !WindowBlocks(c, l)
    & MshrFree(c)
  ==>
  begin
    NewMshr(c, l, CMD_READ_SHARED);
    mshr[c][l].ld := true;
    ls[c][l] := LS_FILL;
  end;

  rule "store hit"
    Writable(ls[c][l]) & !mshr[c][l].valid & !wpend[c][l] & !fpw[c][l]
    & ((FIX_DR07 | ls[c][l] = LS_E) -> !WindowBlocks(c, l))
  ==>
  begin
    wpend[c][l] := true;
    wsc[c][l] := false;
  end;

  rule "store upgrade"
    (ls[c][l] = LS_S | ls[c][l] = LS_O) & !mshr[c][l].valid & !fpw[c][l]
    & !WindowBlocks(c, l)
    & MshrFree(c)
  ==>
  begin
    NewMshr(c, l, CMD_UPGRADE);
    mshr[c][l].st := true;
    if ls[c][l] = LS_S then ls[c][l] := LS_UPG_S; else ls[c][l] := LS_UPG_O; endif;
  end;

  rule "store miss"
    ls[c][l] = LS_I & !mshr[c][l].valid & !VictimOn(c, l) & !WindowBlocks(c, l)
    & MshrFree(c)
  ==>
  begin
    NewMshr(c, l, CMD_READ_UNIQUE);
    mshr[c][l].st := true;
    ls[c][l] := LS_FILL;
  end;

  rule "store merge"
    mshr[c][l].valid & !mshr[c][l].st & !fpw[c][l]
    & (mshr[c][l].cmd = CMD_READ_SHARED | mshr[c][l].cmd = CMD_READ_UNIQUE
       | mshr[c][l].cmd = CMD_UPGRADE)
  ==>
  begin
    if mshr[c][l].cmd = CMD_READ_SHARED then
      if mshr[c][l].phase = MPH_WAIT | !FIX_DR04 then
        mshr[c][l].cmd := CMD_READ_UNIQUE;
      endif;
    endif;
    mshr[c][l].st := true;
  end;

  -- An LR or SC joins a live read entry as a store does, an SC only with the reservation
  rule "lr merge"
    LRSC_MERGE & mshr[c][l].valid & !mshr[c][l].lr & !fpw[c][l]
    & (mshr[c][l].cmd = CMD_READ_SHARED | mshr[c][l].cmd = CMD_READ_UNIQUE
       | mshr[c][l].cmd = CMD_UPGRADE)
  ==>
  begin
    if mshr[c][l].cmd = CMD_READ_SHARED then
      if mshr[c][l].phase = MPH_WAIT | !FIX_DR04 then
        mshr[c][l].cmd := CMD_READ_UNIQUE;
      endif;
    endif;
    mshr[c][l].lr := true;
  end;

  rule "sc merge"
    LRSC_MERGE & resv[c][l] & mshr[c][l].valid & !mshr[c][l].sc & !fpw[c][l]
    & (mshr[c][l].cmd = CMD_READ_SHARED | mshr[c][l].cmd = CMD_READ_UNIQUE
       | mshr[c][l].cmd = CMD_UPGRADE)
  ==>
  begin
    if mshr[c][l].cmd = CMD_READ_SHARED then
      if mshr[c][l].phase = MPH_WAIT | !FIX_DR04 then
        mshr[c][l].cmd := CMD_READ_UNIQUE;
      endif;
    endif;
    mshr[c][l].sc := true;
  end;

  rule "write lands"
    wpend[c][l]
  ==>
  begin
    if !Writable(ls[c][l]) then
      error "data write landed in a line no longer held";
    endif;
    MakeLatest(c, l);
    ls[c][l] := LS_M;
    resv[c][l] := false;
    if wsc[c][l] then fpw[c][l] := false; endif;
    wpend[c][l] := false;
    undefine wsc[c][l];
  end;

  rule "lr hit"
    Writable(ls[c][l]) & !mshr[c][l].valid & !wpend[c][l] & !fpw[c][l]
    & !WindowBlocks(c, l)
  ==>
  begin
    resv[c][l] := true;
    fpw[c][l] := true;
  end;

  rule "lr miss"
    ls[c][l] = LS_I & !mshr[c][l].valid & !VictimOn(c, l) & !WindowBlocks(c, l)
    & MshrFree(c)
  ==>
  begin
    NewMshr(c, l, CMD_READ_UNIQUE);
    mshr[c][l].lr := true;
    ls[c][l] := LS_FILL;
  end;

  rule "sc hit"
    resv[c][l] & Writable(ls[c][l]) & !mshr[c][l].valid & !wpend[c][l]
    & !WindowBlocks(c, l)
  ==>
  begin
    wpend[c][l] := true;
    wsc[c][l] := true;
  end;

  rule "sc upgrade"
    resv[c][l] & (ls[c][l] = LS_S | ls[c][l] = LS_O) & !mshr[c][l].valid
    & !WindowBlocks(c, l)
    & MshrFree(c)
  ==>
  begin
    NewMshr(c, l, CMD_UPGRADE);
    mshr[c][l].sc := true;
    mshr[c][l].scwin := fpw[c][l];
    if ls[c][l] = LS_S then ls[c][l] := LS_UPG_S; else ls[c][l] := LS_UPG_O; endif;
  end;

  rule "window timeout"
    fpw[c][l] & !wpend[c][l]
  ==>
  begin
    fpw[c][l] := false;
  end;

  ruleset k : Cmd do
    rule "cbo"
      (IsCbo(k) | k = CMD_MAKE_UNIQUE)
      & !mshr[c][l].valid & !fpw[c][l] & !wpend[c][l] & !VictimOn(c, l)
      & (ls[c][l] = LS_I | ls[c][l] = LS_S | ls[c][l] = LS_E | ls[c][l] = LS_O
         | ls[c][l] = LS_M)
      & (k = CMD_MAKE_UNIQUE -> !Writable(ls[c][l]))
      & !WindowBlocks(c, l)
      & MshrFree(c)
    ==>
    begin
      NewMshr(c, l, k);
      if k = CMD_MAKE_UNIQUE then
        switch ls[c][l]
        case LS_I: ls[c][l] := LS_FILL;
        case LS_S: ls[c][l] := LS_UPG_S;
        case LS_O: ls[c][l] := LS_UPG_O;
        else
        endswitch;
      endif;
    end;
  endruleset;

  rule "evict"
    (ls[c][l] = LS_S | ls[c][l] = LS_E | ls[c][l] = LS_O | ls[c][l] = LS_M)
    & !mshr[c][l].valid & !fpw[c][l] & !wpend[c][l] & !WindowBlocks(c, l)
    & (Owns(ls[c][l]) -> (!wb[c].valid & (FIX_DR09 | !sup[c].valid)))
  ==>
  begin
    if Owns(ls[c][l]) then
      undefine wb[c];
      wb[c].valid := true;
      wb[c].line := l;
      wb[c].phase := WB_WAIT;
      wb[c].aged := false;
      wb[c].data := cd[c][l];
    endif;
    ls[c][l] := LS_I;
    undefine cd[c][l];
    resv[c][l] := false;
  end;

  -- MSHR side

  ruleset t : Tid do
    rule "mshr grant"
      CanGrantMshr(c, l, t)
    ==>
    begin
      undefine txn[t];
      txn[t].busy := true;
      txn[t].line := l;
      txn[t].req := c;
      txn[t].cmd := mshr[c][l].cmd;
      txn[t].phase := TX_BCAST;
      for d : Cache do
        txn[t].snarf[d] := false;
        txn[t].kl[d] := d != c & SnoopKill(d, l, mshr[c][l].cmd);
      endfor;
      mshr[c][l].phase := MPH_BCAST;
      mshr[c][l].tid := t;
      mshr[c][l].aged := false;
      -- rule 3: a pending data write replays under an unkilled snoop
      if FIX_DR07 then
        for d : Cache do
          if d != c & wpend[d][l] & !txn[t].kl[d] then
            wpend[d][l] := false;
            undefine wsc[d][l];
          endif;
        endfor;
      endif;
    end;
  endruleset;

  rule "mshr install"
    mshr[c][l].valid & mshr[c][l].phase = MPH_SERVE
  ==>
  begin
    Install(c, l);
  end;

  rule "cbo completion"
    mshr[c][l].valid & mshr[c][l].phase = MPH_CMPL
  ==>
  begin
    FreeMshr(c, l);
  end;

endruleset;

-- Writeback buffer and supply entry

ruleset c : Cache do

  ruleset t : Tid do
    rule "writeback grant"
      CanGrantWb(c, t)
    ==>
    var l : Line;
    begin
      l := wb[c].line;
      undefine txn[t];
      txn[t].busy := true;
      txn[t].line := l;
      txn[t].req := c;
      txn[t].cmd := CMD_WRITE_BACK;
      txn[t].phase := TX_BCAST;
      for d : Cache do
        txn[t].snarf[d] := false;
        txn[t].kl[d] := d != c & SnoopKill(d, l, CMD_WRITE_BACK);
      endfor;
      wb[c].phase := WB_BCAST;
      wb[c].aged := false;
    end;
  endruleset;

  rule "writeback acknowledged"
    wb[c].valid & wb[c].phase = WB_ACK
  ==>
  begin
    FreeWb(c);
  end;

  rule "supply copy done"
    CanCopy(c)
  ==>
  var l : Line;
  begin
    l := sup[c].line;
    sup[c].ready := true;
    sup[c].data := cd[c][l];
    switch ls[c][l]
    case LS_COPY_O:
      if sup[c].clean then
        if sup[c].shr then ls[c][l] := LS_S; else ls[c][l] := LS_E; endif;
      elsif mshr[c][l].valid & UpgKind(mshr[c][l].cmd) then
        ls[c][l] := LS_UPG_O;
      else
        ls[c][l] := LS_O;
      endif;
    case LS_COPY_I:
      if mshr[c][l].valid & UpgKind(mshr[c][l].cmd) then
        ls[c][l] := LS_FILL;
      else
        ls[c][l] := LS_I;
      endif;
      undefine cd[c][l];
    else
      error "supply copy from a line not in copyback";
    endswitch;
  end;

endruleset;

-- Bus: ordering point and response beats

ruleset t : Tid do

  ruleset mk : boolean do
    rule "order"
      txn[t].busy & txn[t].phase = TX_BCAST
      & (mk -> (MEM_KILLS & (WantsData(txn[t].cmd) | txn[t].cmd = CMD_WRITE_BACK)))
    ==>
    begin
      Order(t, mk);
    end;
  endruleset;

  ruleset e : boolean do
    rule "beats"
      CanBeat(t) & (e -> (MEM_ERRORS & txn[t].src = SRC_MEM))
    ==>
    var l : Line;
        r : Cache;
        d : boolean;
    begin
      l := txn[t].line;
      r := txn[t].req;

      -- source
      switch txn[t].src
      case SRC_MEM:
        d := mem[l];
      case SRC_SUP:
        d := sup[txn[t].srcc].data;
        FreeSup(txn[t].srcc);
      case SRC_WB:
        if !VictimOn(txn[t].srcc, l) then
          error "beats from a writeback entry that is gone";
        endif;
        d := wb[txn[t].srcc].data;
        if wb[txn[t].srcc].phase = WB_GIVE then FreeWb(txn[t].srcc); endif;
      endswitch;

      -- destination
      switch txn[t].cmd
      case CMD_READ_SHARED, CMD_READ_UNIQUE:
        if !(mshr[r][l].valid & mshr[r][l].phase = MPH_ORDERED) then
          error "beats for an MSHR that is not waiting";
        endif;
        mshr[r][l].phase := MPH_SERVE;
        undefine mshr[r][l].tid;
        mshr[r][l].lb := d;
        mshr[r][l].err := e;
        for c : Cache do
          if txn[t].snarf[c] then
            if !(mshr[c][l].valid & mshr[c][l].phase = MPH_SNARF) then
              error "beats for a snarfer that is not waiting";
            endif;
            mshr[c][l].phase := MPH_SERVE;
            undefine mshr[c][l].tid;
            mshr[c][l].lb := d;
            mshr[c][l].err := e;
          endif;
        endfor;
      case CMD_WRITE_BACK:
        if !(wb[r].valid & wb[r].phase = WB_DATA) then
          error "writeback beats from an entry not ordered";
        endif;
        mem[l] := d;
        wb[r].phase := WB_ACK;
      case CMD_CLEAN_SHARED, CMD_CLEAN_INVALID:
        if !(mshr[r][l].valid & mshr[r][l].phase = MPH_ORDERED) then
          error "CBO data for an MSHR that is not waiting";
        endif;
        mem[l] := d;
        mshr[r][l].phase := MPH_CMPL;
        undefine mshr[r][l].tid;
      else
        error "beats for a command without data";
      endswitch;

      FreeTxn(t);
    end;
  endruleset;

endruleset;

startstate
begin
  for c : Cache do
    for l : Line do
      ls[c][l] := LS_I;
      undefine cd[c][l];
      FreeMshr(c, l);
      resv[c][l] := false;
      fpw[c][l] := false;
      wpend[c][l] := false;
      undefine wsc[c][l];
    endfor;
    FreeWb(c);
    FreeSup(c);
  endfor;
  for t : Tid do FreeTxn(t); endfor;
  for l : Line do mem[l] := true; endfor;
end;

-- Invariants

invariant "at most one writable copy"
  forall l : Line do forall c : Cache do forall d : Cache do
    (c != d & Writable(ls[c][l])) -> !Readable(ls[d][l])
  endforall endforall endforall;

invariant "a writable copy has no victim beside it"
  forall l : Line do forall c : Cache do forall d : Cache do
    Writable(ls[c][l]) -> !VictimOn(d, l)
  endforall endforall endforall;

invariant "at most one owner"
  forall l : Line do OwnerCount(l) <= 1 endforall;

invariant "every readable copy holds the latest write"
  forall l : Line do forall c : Cache do
    Readable(ls[c][l]) -> cd[c][l]
  endforall endforall;

invariant "at most one ordered transaction per line"
  forall l : Line do OrderedCount(l) <= 1 endforall;

invariant "a window holds its reservation"
  forall l : Line do forall c : Cache do
    fpw[c][l] -> resv[c][l]
  endforall endforall;

-- Deadlock: whatever is outstanding, some bus, fill or completion step can move

invariant "no deadlock"
  Quiet() | CanProgress();
