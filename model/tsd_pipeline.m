-- Tsodilo-L1D tag and state pipeline model

const
  -- One L1 and one line, cycle by cycle, against one abstract other agent. A FIX
  -- constant set to false gives that review case's counterexample.
  NWORD : 2;          -- words in one data row

  FIX_DR01 : true;    -- the MSHR kills from its commit until its install
  FIX_DR04 : true;    -- a store after the grant waits and then upgrades
  FIX_DR05 : true;    -- the LR/SC window kills ReadShared too
  FIX_DR07 : true;    -- rule 3 covers data writes until they land, and a
                      -- copy-out waits for writes pending to its line
  FIX_AMO_ROW : true; -- rule 5 covers the AMO stages (second review, case 4)

  -- The drain check takes far longer than the rest of the run, so make model
  -- leaves it off and make model-drain turns it on.
  CHECK_DRAIN : false;

type
  Word : 0..NWORD-1;
  Age : 0..4;

  LState : enum { LS_I, LS_S, LS_E, LS_O, LS_M, LS_FILL, LS_UPG_S, LS_UPG_O,
                  LS_COPY_O, LS_COPY_I };

  Op : enum { OP_NONE, OP_LOAD, OP_STORE, OP_AMO, OP_LR, OP_SC, OP_EVICT, OP_HOLE };

  Cmd : enum { CMD_NONE, CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_UPGRADE };

  MPhase : enum { MPH_WAIT, MPH_BCAST, MPH_ORDERED, MPH_SERVE };

  Row : array [Word] of boolean;

  Pass : record
    valid : boolean;
    op    : Op;
    word  : Word;
    s1st  : LState;     -- state read in S1, with the S2 bypass
    plain : LState;     -- state read in S1 without it
    snap  : Row;        -- row read in S1
    wr    : boolean;    -- writes the data row
  end;

  Snoop : record
    valid : boolean;
    own   : boolean;
    cmd   : Cmd;
    age   : Age;
    kl    : boolean;    -- kill latched at T+1
    kill  : boolean;    -- response at T+3
  end;

  Mshr : record
    valid : boolean;
    cmd   : Cmd;
    phase : MPhase;
    ld    : boolean;
    wr    : boolean;
    lr    : boolean;
    fin   : LState;
    lb    : Row;
  end;

  Entry : record
    valid  : boolean;
    copied : boolean;
    done   : boolean;   -- completion registered, freed next cycle
    data   : Row;
  end;

  StateWrite : record
    valid : boolean;
    st    : LState;
  end;

var
  st    : LState;        -- as reads see it, through the snoop write bypass
  spw   : StateWrite;    -- snoop pipeline write decided last cycle, landing now
  arr   : Row;           -- ghost: each word of the array holds the latest write
  s1    : Pass;
  s2    : Pass;
  s3    : Pass;
  s4    : Pass;          -- AMO write stage
  drop  : boolean;       -- the pass ahead of S2 dropped the intent S2 was given
  snp   : Snoop;         -- the line's one slot in the snoop window
  mshr  : Mshr;
  vic   : Entry;         -- victim entry
  sup   : Entry;         -- supply entry
  resv  : boolean;
  fpw   : boolean;
  envc  : boolean;       -- another agent holds a copy
  envx  : boolean;       -- another agent holds the line writable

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

-- Rule 3: a snoop in the window that this cache does not kill. Before T+1 the
-- kill is not known, so it counts.

function WindowBlocks() : boolean;
begin
  return snp.valid & !snp.own & (isundefined(snp.kl) | !snp.kl);
end;

-- Rule 3 for a load hit: a snoop in the last two window cycles (T+3, T+4)

function LoadWindowBlocks() : boolean;
begin
  return WindowBlocks() & snp.age >= 3;
end;

-- The state with the snoop write decided in this cycle taken in

function Decided() : LState;
begin
  if spw.valid then return spw.st; else return st; endif;
end;

-- The state write S2 makes if the pass goes ahead. An SC's intent does not
-- wait for its reservation, and an LR or SC on a shared line intends the
-- Upgrade state although the pass then replays.

function Intent(o : Op; s : LState; merge : boolean) : LState;
begin
  if merge then return s; endif;
  switch o
  case OP_LOAD:
    if s = LS_I then return LS_FILL; endif;
  case OP_STORE, OP_AMO, OP_SC, OP_LR:
    if s = LS_I then return LS_FILL; endif;
    if o = OP_LR & Writable(s) then return s; endif;
    if s = LS_E then return LS_M; endif;
    if s = LS_S then return LS_UPG_S; endif;
    if s = LS_O then return LS_UPG_O; endif;
  case OP_EVICT:
    if s = LS_S | s = LS_E then return LS_I; endif;
    if s = LS_M | s = LS_O then return LS_COPY_I; endif;
  else
  endswitch;
  return s;
end;

-- Rule 5: data writes pending in S1 to S3, and in the AMO stage

function WritePending() : boolean;
begin
  return (s1.valid & s1.wr) | (s2.valid & s2.wr) | (s3.valid & s3.wr)
       | (FIX_AMO_ROW & s4.valid);
end;

function AnyWritePending() : boolean;
begin
  return (s1.valid & s1.wr) | (s2.valid & s2.wr) | (s3.valid & s3.wr)
       | s4.valid;
end;

function Quiet() : boolean;
begin
  return !s1.valid & !s2.valid & !s3.valid & !s4.valid & !snp.valid
       & !mshr.valid & !vic.valid & !sup.valid & !spw.valid;
end;

procedure Drop(var p : Pass);
begin
  undefine p;
  p.valid := false;
end;

procedure SetState(s : LState);
begin
  st := s;
  if !Readable(s) then undefine arr; endif;
end;

-- The snoop pipeline's state write is registered and lands one cycle after
-- it is decided. Reads in the landing cycle see it through the bypass.

procedure SnoopWrite(s : LState);
begin
  assert !spw.valid "two snoop state writes in one cycle";
  if s != st then
    spw.valid := true;
    spw.st := s;
  endif;
end;

procedure FreeMshr();
begin
  undefine mshr;
  mshr.valid := false;
end;

procedure FreeEntry(var e : Entry);
begin
  undefine e;
  e.valid := false;
end;

procedure NewMshr(k : Cmd);
begin
  undefine mshr;
  mshr.valid := true;
  mshr.cmd := k;
  mshr.phase := MPH_WAIT;
  mshr.ld := false;
  mshr.wr := false;
  mshr.lr := false;
end;

-- A row write lands: the written word is the latest, and every copy of it read
-- earlier is now stale.

procedure StaleWord(var q : Pass; x : Word);
begin
  if q.valid then
    if !isundefined(q.snap[x]) then q.snap[x] := false; endif;
  endif;
end;

procedure WriteRow(var p : Pass);
var x : Word;
begin
  for w : Word do
    if w = p.word then arr[w] := true; else arr[w] := p.snap[w]; endif;
  endfor;
  x := p.word;
  StaleWord(s1, x);
  StaleWord(s2, x);
  StaleWord(s3, x);
  StaleWord(s4, x);
end;

procedure EnvWrite();
begin
  if Readable(st) then for w : Word do arr[w] := false; endfor; endif;
  for w : Word do
    StaleWord(s1, w);
    StaleWord(s2, w);
    StaleWord(s3, w);
    StaleWord(s4, w);
  endfor;
  if mshr.valid & mshr.phase = MPH_SERVE then
    for w : Word do mshr.lb[w] := false; endfor;
  endif;
  if vic.valid & vic.copied then for w : Word do vic.data[w] := false; endfor; endif;
  if sup.valid & sup.copied then for w : Word do sup.data[w] := false; endfor; endif;
end;

function RowLatest(r : Row) : boolean;
begin
  return forall w : Word do r[w] endforall;
end;

-- One clock cycle. The ruleset parameters are this cycle's inputs.

ruleset op : Op; w : Word; sn : Cmd; gr : boolean; bt : boolean;
        ek : boolean; ew : boolean; vd : boolean do
rule "cycle"
  -- a new pass needs a free S0 slot under rule 5
  (op != OP_NONE -> !WritePending())
  & (op = OP_NONE | op = OP_LOAD | op = OP_STORE | op = OP_AMO | w = 0)
  -- another agent's request: only to a line it may ask for, one per line
  & (sn != CMD_NONE -> (!snp.valid & !gr
                        & (sn = CMD_READ_SHARED -> !envc)
                        & (sn = CMD_READ_UNIQUE -> !envx)
                        & sn != CMD_UPGRADE))
  -- grant of this cache's request
  & (gr -> (mshr.valid & mshr.phase = MPH_WAIT & !snp.valid))
  -- beats for this cache's ordered request
  & (bt -> (mshr.valid & mshr.phase = MPH_ORDERED))
  -- the other agents kill the transaction in its response cycle
  & (ek -> (snp.valid & snp.age = 3))
  -- a store by the agent that holds the line writable
  & (ew -> envx)
  -- the victim's WriteBack completes
  & (vd -> (vic.valid & vic.copied & !vic.done))
==>
var
  n1, n2, n3, n4 : Pass;
  commit : boolean;
  kind : Cmd;
  ownc : boolean;
  sw : boolean;        -- S2 writes the line state this cycle
  landing : boolean;   -- last cycle's snoop write lands this cycle
  retire : boolean;    -- the snoop leaves the window after this cycle
  fillw : boolean;
  k : boolean;
  s : LState;
  plain : LState;      -- state as S1 reads it without the S2 intent
  intent : LState;
  intends : boolean;
  arr0 : Row;
  wrote : Row;
begin
  -- the registered snoop write lands, and every read of this cycle sees it
  landing := spw.valid;
  if spw.valid then
    SetState(spw.st);
    undefine spw;
    spw.valid := false;
  endif;

  arr0 := arr;
  for x : Word do wrote[x] := false; endfor;
  undefine n1; n1.valid := false;
  undefine n2; n2.valid := false;
  undefine n3; n3.valid := false;
  undefine n4; n4.valid := false;
  commit := false;
  sw := false;
  retire := false;

  -- Snoop pipeline: latch at T+1, respond at T+3, commit at T+4

  if snp.valid then
    if snp.age = 1 then
      if snp.own then
        snp.kl := false;
      else
        k := false;
        if mshr.valid then
          if mshr.phase = MPH_ORDERED then k := true; endif;
          if mshr.phase = MPH_SERVE & FIX_DR01 then k := true; endif;
        endif;
        if st = LS_COPY_O | st = LS_COPY_I then k := true; endif;
        if fpw & (FIX_DR05 | snp.cmd != CMD_READ_SHARED) then k := true; endif;
        snp.kl := k;
      endif;
    endif;
    if snp.age = 3 then
      k := snp.kl | ek;
      if !snp.own & Owns(st) & sup.valid then k := true; endif;
      if snp.own & snp.cmd = CMD_UPGRADE & !(st = LS_UPG_S | st = LS_UPG_O) then
        k := true;
      endif;
      snp.kill := k;
    endif;
    if snp.age = 4 then
      kind := snp.cmd;
      ownc := snp.own;
      if snp.kill then
        if ownc then
          mshr.phase := MPH_WAIT;
          if kind = CMD_UPGRADE & st = LS_FILL then
            mshr.cmd := CMD_READ_UNIQUE;
          endif;
        endif;
      else
        commit := true;
      endif;
      -- the snoop stays in the window for rule 3 until the end of its commit cycle
      retire := true;
    else
      snp.age := snp.age + 1;
    endif;
  endif;

  if commit then
    if ownc then
      switch kind
      case CMD_READ_SHARED:
        mshr.phase := MPH_ORDERED;
        if envc then mshr.fin := LS_S; else mshr.fin := LS_E; endif;
        envx := false;
      case CMD_READ_UNIQUE:
        mshr.phase := MPH_ORDERED;
        mshr.fin := LS_M;
        envc := false;
        envx := false;
      case CMD_UPGRADE:
        mshr.phase := MPH_SERVE;
        mshr.fin := LS_M;
        mshr.lb := arr;
        envc := false;
        envx := false;
      else
      endswitch;
    else
      -- another agent's request changes this cache's line first
      switch kind
      case CMD_READ_SHARED:
        switch st
        case LS_M, LS_O, LS_UPG_O:
          assert !sup.valid "supply entry busy at commit";
          sup.valid := true; sup.copied := false; undefine sup.data;
          SnoopWrite(LS_COPY_O);
        case LS_E:
          SnoopWrite(LS_S);
        case LS_COPY_O, LS_COPY_I:
          error "ReadShared ordered on a line in copyback";
        else
        endswitch;
        if vic.valid then
          assert vic.copied & RowLatest(vic.data) "victim supplied stale data";
        endif;
        envx := !Readable(Decided()) & !vic.valid;
        envc := true;
      case CMD_READ_UNIQUE:
        switch st
        case LS_M, LS_O, LS_UPG_O:
          assert !sup.valid "supply entry busy at commit";
          sup.valid := true; sup.copied := false; undefine sup.data;
          SnoopWrite(LS_COPY_I);
        case LS_E, LS_S:
          SnoopWrite(LS_I);
        case LS_UPG_S:
          SnoopWrite(LS_FILL);
        case LS_COPY_O, LS_COPY_I:
          error "ReadUnique ordered on a line in copyback";
        else
        endswitch;
        if vic.valid then
          assert vic.copied & RowLatest(vic.data) "victim supplied stale data";
          FreeEntry(vic);
        endif;
        resv := false;
        fpw := false;
        envc := true;
        -- the other agent writes once it has the data
        envx := !sup.valid;
      else
      endswitch;
    endif;
  endif;

  -- AMO write stage

  if s4.valid then
    if FIX_DR07 & WindowBlocks() then
      -- replays: rule 3 holds a data write until it lands
    else
      if !Writable(st) then error "AMO write landed in a line no longer held"; endif;
      WriteRow(s4);
      wrote[s4.word] := true;
      if st != LS_M then
        assert !landing "rule 1: an AMO state write met a snoop write";
        st := LS_M;
      endif;
      resv := false;
    endif;
  endif;

  -- S3: load response, store and SC writes land, AMO goes to its ALU stage

  if s3.valid then
    if s3.op = OP_LOAD then
      assert s3.snap[s3.word] "load answered a stale word";
    elsif s3.wr & FIX_DR07 & WindowBlocks() then
      -- replays
    elsif s3.op = OP_AMO then
      n4 := s3;
    elsif s3.wr then
      if !Writable(st) then error "store write landed in a line no longer held"; endif;
      WriteRow(s3);
      wrote[s3.word] := true;
      if st != LS_M then
        assert !landing "rule 1: a store state write met a snoop write";
        st := LS_M;
      endif;
      if s3.op = OP_SC then
        resv := false;
        fpw := false;
      else
        resv := false;
      endif;
    endif;
  endif;

  -- S2: hit or miss action, state write, rules 1 to 3

  plain := st;
  intends := false;
  if s2.valid then
    if drop then s := s2.plain; else s := s2.s1st; endif;
    intent := Intent(s2.op, s, mshr.valid);
    intends := intent != s;
    k := false;    -- replay
    -- rule 2: the state changed since the S1 read
    if st != s then k := true; endif;
    -- rule 1: a snoop write landing now was decided in this pass's S1 cycle,
    -- after its read, so rule 2 replays the pass; checked below
    switch s2.op
    case OP_LOAD:
      if Readable(s) then
        -- rule 3: a load hit replays at T+3 and T+4 of a snoop to its line
        if !k & !LoadWindowBlocks() then
          n3 := s2;
        endif;
      elsif !k then
        if s = LS_I then
          if mshr.valid | vic.valid | WindowBlocks() then
            k := true;
          else
            NewMshr(CMD_READ_SHARED);
            mshr.ld := true;
            SetState(LS_FILL);
            sw := true;
          endif;
        elsif s = LS_FILL & mshr.valid & mshr.cmd != CMD_UPGRADE
              & mshr.phase != MPH_SERVE then
          mshr.ld := true;
        else
          k := true;
        endif;
      endif;
    case OP_STORE, OP_AMO, OP_SC:
      if s2.op = OP_SC & !resv then
        assert !fpw "SC inside its window failed";
        -- SC fails without bus traffic
      elsif s2.op != OP_SC & fpw then
        -- another thread's write waits for the LR/SC window
        k := true;
      elsif Writable(s) then
        -- rule 3: a write to an M line changes no state, only the data
        if k | ((FIX_DR07 | s = LS_E) & WindowBlocks()) then
          k := true;
        else
          if s = LS_E then st := LS_M; sw := true; endif;
          n3 := s2;
          n3.wr := true;
        endif;
      elsif s2.op = OP_SC then
        -- an SC that needs an Upgrade is left to the message model
        k := true;
      elsif k then
      elsif s = LS_S | s = LS_O then
        if mshr.valid | WindowBlocks() then
          k := true;
        else
          NewMshr(CMD_UPGRADE);
          mshr.wr := true;
          if s = LS_S then st := LS_UPG_S; else st := LS_UPG_O; endif;
          sw := true;
        endif;
      elsif s = LS_I then
        if mshr.valid | vic.valid | WindowBlocks() then
          k := true;
        else
          NewMshr(CMD_READ_UNIQUE);
          mshr.wr := true;
          SetState(LS_FILL);
          sw := true;
        endif;
      elsif (s = LS_FILL | s = LS_UPG_S | s = LS_UPG_O) & mshr.valid
            & mshr.phase != MPH_SERVE then
        if mshr.cmd = CMD_READ_SHARED
           & (mshr.phase = MPH_WAIT | !FIX_DR04) then
          mshr.cmd := CMD_READ_UNIQUE;
        endif;
        mshr.wr := true;
      else
        k := true;
      endif;
    case OP_LR:
      if Writable(s) & !k & !WindowBlocks() & !fpw then
        resv := true;
        fpw := true;
      elsif s = LS_I & !k & !mshr.valid & !vic.valid & !WindowBlocks() then
        NewMshr(CMD_READ_UNIQUE);
        mshr.lr := true;
        SetState(LS_FILL);
        sw := true;
      endif;
    case OP_EVICT:
      if (s = LS_S | s = LS_E) & !k & !fpw & !WindowBlocks() then
        SetState(LS_I);
        resv := false;
        sw := true;
      elsif (s = LS_M | s = LS_O) & !k & !fpw & !WindowBlocks() & !vic.valid then
        vic.valid := true;
        vic.copied := false;
        vic.done := false;
        undefine vic.data;
        -- the state stays until the copy-out has read the row
        st := LS_COPY_I;
        sw := true;
      endif;
    else
    endswitch;
  endif;

  if sw then
    assert !landing "rule 1: a pass state write met a snoop write";
    assert st = intent "S2 wrote a state it did not intend";
  endif;

  -- S1: tag and state read with the S2 bypass (rule 4), row read

  drop := false;
  if s1.valid then
    n2 := s1;
    n2.plain := plain;
    if intends then n2.s1st := intent; else n2.s1st := plain; endif;
    drop := intends & !sw;
    if s1.op = OP_LOAD & Readable(st) then
      assert !isundefined(s1.snap[s1.word]) "load hit without a row read";
      assert s1.snap[s1.word] "load read a stale word";
    endif;
  endif;

  -- S0: the new pass reads the row that S1 will see

  if op != OP_NONE & op != OP_HOLE then
    undefine n1;
    n1.valid := true;
    n1.op := op;
    n1.word := w;
    n1.wr := op = OP_STORE | op = OP_AMO | op = OP_SC;
    if !isundefined(arr0[0]) then
      n1.snap := arr0;
      for x : Word do
        if wrote[x] then n1.snap[x] := false; endif;
      endfor;
    endif;
  endif;

  -- Fill port: install when no processor pass writes the state this cycle

  fillw := false;
  if mshr.valid & mshr.phase = MPH_SERVE & !sw & !landing & op = OP_NONE then
    fillw := true;
    if mshr.cmd = CMD_UPGRADE then
      if !(st = LS_UPG_S | st = LS_UPG_O) then
        error "Upgrade install on a line not held";
      endif;
    elsif st != LS_FILL then
      error "fill for a line not pending";
    endif;
    arr := mshr.lb;
    if mshr.ld then assert RowLatest(mshr.lb) "load target served stale data"; endif;
    if mshr.cmd = CMD_READ_SHARED & mshr.fin = LS_S & (mshr.wr | mshr.lr) then
      st := LS_UPG_S;
      mshr.cmd := CMD_UPGRADE;
      mshr.phase := MPH_WAIT;
      mshr.ld := false;
      undefine mshr.fin;
      undefine mshr.lb;
    else
      st := mshr.fin;
      if mshr.wr then
        for x : Word do arr[x] := true; endfor;
        st := LS_M;
      endif;
      if mshr.lr & Writable(st) then
        resv := true;
        fpw := true;
      endif;
      FreeMshr();
    endif;
  endif;

  -- Copy-out and supply read their row once no write to it is pending

  if sup.valid & !sup.copied & (st = LS_COPY_O | st = LS_COPY_I)
     & !vic.valid & (!FIX_DR07 | !AnyWritePending()) then
    sup.copied := true;
    sup.data := arr;
    assert RowLatest(arr) "supply read a stale row";
    if st = LS_COPY_O then
      if mshr.valid then SnoopWrite(LS_UPG_O); else SnoopWrite(LS_O); endif;
    else
      if mshr.valid then SnoopWrite(LS_FILL); else SnoopWrite(LS_I); endif;
    endif;
  elsif vic.valid & !vic.copied & st = LS_COPY_I & !sup.valid
        & (!FIX_DR07 | !AnyWritePending()) then
    vic.copied := true;
    vic.data := arr;
    assert RowLatest(arr) "copy-out read a stale row";
    SnoopWrite(LS_I);
  endif;

  -- the supply data leaves on its beats one cycle later
  if sup.valid & sup.copied & !fillw then
    assert RowLatest(sup.data) "supply carried stale data";
    FreeEntry(sup);
    if !Readable(Decided()) then envx := true; endif;
  endif;

  -- Free a victim a cycle after its completion, which is registered
  if vic.valid & vic.done then
    FreeEntry(vic);
  endif;
  if vd & vic.valid then
    assert RowLatest(vic.data) "writeback carried stale data";
    vic.done := true;
  endif;

  if retire then
    undefine snp;
    snp.valid := false;
  endif;

  -- Bus inputs

  if bt then
    mshr.phase := MPH_SERVE;
    for x : Word do mshr.lb[x] := true; endfor;
  endif;

  if gr then
    snp.valid := true;
    snp.own := true;
    snp.cmd := mshr.cmd;
    snp.age := 0;
    undefine snp.kl;
    undefine snp.kill;
    mshr.phase := MPH_BCAST;
  endif;

  if sn != CMD_NONE then
    snp.valid := true;
    snp.own := false;
    snp.cmd := sn;
    snp.age := 0;
    undefine snp.kl;
    undefine snp.kill;
  endif;

  if ew then EnvWrite(); endif;

  -- Registers

  if n3.valid then undefine n3.plain; endif;
  if n4.valid then undefine n4.plain; endif;
  s4 := n4;
  s3 := n3;
  s2 := n2;
  s1 := n1;
end;
endruleset;

-- Events between cycles

rule "other agent drops its copy"
  envc & !snp.valid
==>
begin
  envc := false;
  envx := false;
end;

rule "window timeout"
  fpw & !(s1.valid & s1.op = OP_SC) & !(s2.valid & s2.op = OP_SC)
  & !(s3.valid & s3.op = OP_SC)
==>
begin
  fpw := false;
end;

startstate
begin
  st := LS_I;
  undefine spw;
  spw.valid := false;
  undefine arr;
  undefine s1; s1.valid := false;
  undefine s2; s2.valid := false;
  undefine s3; s3.valid := false;
  undefine s4; s4.valid := false;
  drop := false;
  undefine snp; snp.valid := false;
  FreeMshr();
  FreeEntry(vic);
  FreeEntry(sup);
  resv := false;
  fpw := false;
  envc := false;
  envx := false;
end;

invariant "at most one writable copy"
  Writable(Decided()) -> !envc;

invariant "the other agent writes only while this cache holds no copy"
  envx -> !(Readable(Decided()) & Decided() != LS_COPY_O & Decided() != LS_COPY_I);

invariant "every readable word holds the latest write"
  Readable(st) -> RowLatest(arr);

invariant "a window holds write permission"
  fpw -> (resv & Writable(Decided()));

cover "a pass reads the state in the cycle a snoop write is decided"
  spw.valid & s2.valid;

cover "a load reads the state in the cycle a snoop write is decided"
  spw.valid & s2.valid & s2.op = OP_LOAD;

cover "a pass reads the state in the cycle a copyback ends"
  spw.valid & (st = LS_COPY_O | st = LS_COPY_I) & s2.valid;

cover "a pass decides on the plain read after the pass ahead dropped its intent"
  drop & s2.valid;

cover "a victim entry stays a cycle after its completion"
  vic.valid & vic.done;

liveness "the pipeline and every entry drain"
  !CHECK_DRAIN | Quiet();
