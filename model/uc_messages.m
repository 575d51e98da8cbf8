-- SIZES
const
  NumVa: 2;  -- virtual lines, line v indexes I-cache set v
  NumPa: 2;  -- physical lines
  NumWays: 1;
  NumMshrs: 2;
  MaxVer: 1;  -- stores to physical line 0
  MaxXver: 1;  -- remaps of virtual line 0
  EpochMod: 2;

  -- Rules adopted after counterexamples. Set one to false to replay its trace.
  BinvKillsInFlight: false;  -- binv also kills windows between the data stage and the fill buffer
  BinvStepsEpoch: true;  -- binv steps the epoch, which kills those windows instead
  EpochAgeBound: true;  -- a fill whose oldest window may have seen EpochMod epoch steps is dropped
  FlashClearsFill: true;  -- every flash invalidation drops the buffered fill
  EpochEveryWindow: true;  -- a fill is alive only if all its windows carry one epoch

type
  VaId: 0..NumVa-1;
  PaId: 0..NumPa-1;
  WayId: 0..NumWays-1;
  MshrId: 0..NumMshrs-1;
  PartId: 0..1;  -- window of the block and, for a straddler, the next window
  Ver: 0..MaxVer;
  Xver: 0..MaxXver;
  Epoch: 0..EpochMod-1;
  Age: 0..EpochMod;  -- epoch steps since a window left the I-cache, saturating

  PartState: enum {PartIdle, PartXlate, PartLookup, PartWait, PartDone, PartFault};

  LineId: record
    set: VaId;
    way: WayId;
  end;

  IcLine: record
    valid: boolean;
    pa: PaId;
    ver: Ver;
  end;

  Mshr: record
    busy: boolean;
    alloc: boolean;  -- cleared by fence.i: the line is never installed
    demand: boolean;  -- false for a prefetch without a waiter
    set: VaId;
    pa: PaId;
    ver: Ver;  -- contents read by L2 for this request
  end;

  Mapping: record
    valid: boolean;
    pa: PaId;
    xver: Xver;
  end;

  Walk: record
    busy: boolean;
    stale: boolean;
    va: VaId;
    pa: PaId;
    xver: Xver;
  end;

  -- one window on its way from the I-cache to decode
  Part: record
    state: PartState;
    va: VaId;
    pa: PaId;
    xver: Xver;
    mshr: MshrId;
    ver: Ver;
    line: LineId;
    installed: boolean;
    epoch: Epoch;
    age: Age;
    alive: boolean;
    flashed: boolean;  -- ghost: a flash invalidation happened since the bytes left
  end;

  Source: record
    line: LineId;
    pa: PaId;
    ver: Ver;
    va: VaId;
    xver: Xver;
  end;

  Fill: record
    valid: boolean;
    window: VaId;
    count: 1..2;
    source: array [PartId] of Source;
    installed: boolean;
    epoch: Epoch;
    age: Age;
    alive: boolean;
    flashed: boolean;  -- ghost
  end;

  UcGroup: record
    valid: boolean;
    count: 1..2;
    source: array [PartId] of Source;
    flashed: boolean;  -- ghost
  end;

-- STATE
var
  mem: array [PaId] of Ver;
  fenced: array [PaId] of Ver;  -- contents the last fence.i made visible
  table: array [VaId] of Mapping;  -- page table
  sfenced: array [VaId] of Xver;  -- translation the last sfence.vma made visible
  tlb: array [VaId] of Mapping;
  walk: Walk;
  ic: array [VaId] of array [WayId] of IcLine;
  mshr: array [MshrId] of Mshr;
  part: array [PartId] of Part;
  fill: Fill;
  uc: array [VaId] of UcGroup;
  epoch: Epoch;
  flush_pending: boolean;  -- patch swap done, FlushPatch not yet seen

-- HELPERS
function SameLine(a: LineId; b: LineId): boolean;
begin
  return a.set = b.set & a.way = b.way;
end;

function FetchIdle(): boolean;
begin
  return forall p: PartId do part[p].state = PartIdle endforall;
end;

procedure ClearPart(p: PartId);
begin
  undefine part[p];
  part[p].state := PartIdle;
end;

procedure ClearFill();
begin
  undefine fill;
  fill.valid := false;
end;

procedure ClearWalk();
begin
  undefine walk;
  walk.busy := false;
end;

procedure ClearMshr(m: MshrId);
begin
  undefine mshr[m];
  mshr[m].busy := false;
end;

procedure ClearGroup(w: VaId);
begin
  undefine uc[w];
  uc[w].valid := false;
end;

procedure FlushFetch();
begin
  for p: PartId do ClearPart(p); endfor;
end;

procedure StepEpoch();
begin
  epoch := (epoch + 1) % EpochMod;
  for p: PartId do
    if part[p].state = PartDone & part[p].age < EpochMod then
      part[p].age := part[p].age + 1;
    endif;
  endfor;
  if fill.valid & fill.age < EpochMod then
    fill.age := fill.age + 1;
  endif;
end;

procedure FlashUc();
begin
  for w: VaId do ClearGroup(w); endfor;
  StepEpoch();
  for p: PartId do
    if part[p].state = PartDone then part[p].flashed := true; endif;
  endfor;
  if fill.valid then
    fill.flashed := true;
    if FlashClearsFill then ClearFill(); endif;
  endif;
end;

-- The I-cache writes a new tag into (set, way).
procedure BackInvalidate(l: LineId);
var match: boolean;
begin
  for w: VaId do
    if uc[w].valid then
      match := false;
      for i: PartId do
        if i < uc[w].count & SameLine(uc[w].source[i].line, l) then
          match := true;
        endif;
      endfor;
      if match then ClearGroup(w); endif;
    endif;
  endfor;
  if fill.valid then
    for i: PartId do
      if i < fill.count & SameLine(fill.source[i].line, l) then
        fill.alive := false;
      endif;
    endfor;
  endif;
  if BinvStepsEpoch then
    StepEpoch();
  endif;
  if BinvKillsInFlight then
    for p: PartId do
      if part[p].state = PartDone & SameLine(part[p].line, l) then
        part[p].alive := false;
      endif;
    endfor;
  endif;
end;

function InFlight(pa: PaId; set: VaId): boolean;
begin
  return exists m: MshrId do mshr[m].busy & mshr[m].pa = pa & mshr[m].set = set endexists;
end;

function Present(pa: PaId; set: VaId): boolean;
begin
  return exists y: WayId do ic[set][y].valid & ic[set][y].pa = pa endexists;
end;

-- STARTSTATE
startstate
begin
  for a: PaId do mem[a] := 0; fenced[a] := 0; endfor;
  for v: VaId do
    table[v].valid := true;
    table[v].pa := v;
    table[v].xver := 0;
    sfenced[v] := 0;
    undefine tlb[v];
    tlb[v].valid := false;
    for y: WayId do
      undefine ic[v][y];
      ic[v][y].valid := false;
    endfor;
    ClearGroup(v);
  endfor;
  ClearWalk();
  for m: MshrId do ClearMshr(m); endfor;
  FlushFetch();
  ClearFill();
  epoch := 0;
  flush_pending := false;
end;

-- FETCH REQUESTS
ruleset v: VaId; straddle: boolean do
  rule "fetch block"
    FetchIdle() & !flush_pending & (!straddle | v + 1 < NumVa)
  ==>
  begin
    part[0].state := PartXlate;
    part[0].va := v;
    part[0].alive := true;
    part[0].flashed := false;
    if straddle then
      part[1].state := PartXlate;
      part[1].va := v + 1;
      part[1].alive := true;
      part[1].flashed := false;
    endif;
  end;
endruleset;

-- TRANSLATION
ruleset p: PartId do
  rule "itlb hit"
    part[p].state = PartXlate & tlb[part[p].va].valid
  ==>
  begin
    part[p].pa := tlb[part[p].va].pa;
    part[p].xver := tlb[part[p].va].xver;
    part[p].state := PartLookup;
  end;

  rule "itlb miss starts walk"
    part[p].state = PartXlate & !tlb[part[p].va].valid & !walk.busy
  ==>
  begin
    walk.busy := true;
    walk.stale := false;
    walk.va := part[p].va;
    walk.pa := table[part[p].va].pa;
    walk.xver := table[part[p].va].xver;
  end;
endruleset;

rule "walk response"
  walk.busy
==>
begin
  if !walk.stale then
    tlb[walk.va].valid := true;
    tlb[walk.va].pa := walk.pa;
    tlb[walk.va].xver := walk.xver;
  endif;
  ClearWalk();
end;

-- TAG LOOKUP AND MISS HANDLING
ruleset p: PartId do
  rule "icache lookup"
    part[p].state = PartLookup
  ==>
  var set: VaId; hit: boolean; joined: boolean; free: boolean; m: MshrId; n: VaId;
  begin
    set := part[p].va;
    hit := false;
    for y: WayId do
      if !hit & ic[set][y].valid & ic[set][y].pa = part[p].pa then
        hit := true;
        part[p].state := PartDone;
        part[p].ver := ic[set][y].ver;
        part[p].line.set := set;
        part[p].line.way := y;
        part[p].installed := true;
        part[p].epoch := epoch;
        part[p].age := 0;
      endif;
    endfor;

    -- join an allocating MSHR of the same line
    joined := false;
    if !hit then
      for k: MshrId do
        if !joined & mshr[k].busy & mshr[k].alloc & mshr[k].pa = part[p].pa & mshr[k].set = set then
          joined := true;
          mshr[k].demand := true;
          part[p].state := PartWait;
          part[p].mshr := k;
        endif;
      endfor;
    endif;

    -- new MSHR, then next-line prefetch
    if !hit & !joined then
      free := false;
      for k: MshrId do
        if !free & !mshr[k].busy then
          free := true;
          m := k;
        endif;
      endfor;
      if free then
        mshr[m].busy := true;
        mshr[m].alloc := true;
        mshr[m].demand := true;
        mshr[m].set := set;
        mshr[m].pa := part[p].pa;
        mshr[m].ver := mem[part[p].pa];
        part[p].state := PartWait;
        part[p].mshr := m;
        if set + 1 < NumVa then
          n := set + 1;
          if tlb[n].valid & !Present(tlb[n].pa, n) & !InFlight(tlb[n].pa, n) then
            free := false;
            for k: MshrId do
              if !free & !mshr[k].busy then
                free := true;
                m := k;
              endif;
            endfor;
            if free then
              mshr[m].busy := true;
              mshr[m].alloc := true;
              mshr[m].demand := false;
              mshr[m].set := n;
              mshr[m].pa := tlb[n].pa;
              mshr[m].ver := mem[tlb[n].pa];
            endif;
          endif;
        endif;
      endif;
    endif;
  end;
endruleset;

-- AXI RESPONSES (one step per line, beats of different IDs interleave freely)
ruleset m: MshrId; failed: boolean; victim: WayId do
  rule "axi response"
    mshr[m].busy
  ==>
  var l: LineId;
  begin
    if failed then
      for p: PartId do
        if part[p].state = PartWait & part[p].mshr = m then
          assert mshr[m].demand "error response on a prefetch MSHR that has a waiter";
          part[p].state := PartFault;
        endif;
      endfor;
    else
      if mshr[m].alloc then
        l.set := mshr[m].set;
        l.way := victim;
        BackInvalidate(l);
        ic[l.set][victim].valid := true;
        ic[l.set][victim].pa := mshr[m].pa;
        ic[l.set][victim].ver := mshr[m].ver;
      endif;
      for p: PartId do
        if part[p].state = PartWait & part[p].mshr = m then
          assert part[p].pa = mshr[m].pa "response for another line";
          part[p].state := PartDone;
          part[p].ver := mshr[m].ver;
          part[p].line.set := mshr[m].set;
          part[p].line.way := victim;
          part[p].installed := mshr[m].alloc;
          part[p].epoch := epoch;
          part[p].age := 0;
        endif;
      endfor;
    endif;
    ClearMshr(m);
  end;
endruleset;

-- DECODE INTO THE FILL BUFFER
rule "decode window"
  !FetchIdle() &
  forall p: PartId do
    part[p].state = PartIdle | part[p].state = PartDone | part[p].state = PartFault
  endforall
==>
var cacheable: boolean; count: 1..2;
begin
  cacheable := part[0].state = PartDone &
               (part[1].state = PartIdle | part[1].state = PartDone);
  if cacheable & !fill.valid then
    count := (part[1].state = PartDone) ? 2 : 1;
    fill.valid := true;
    fill.window := part[0].va;
    fill.count := count;
    fill.installed := true;
    fill.alive := true;
    fill.flashed := false;
    fill.epoch := part[0].epoch;
    fill.age := 0;
    for p: PartId do
      if p < count then
        fill.source[p].line := part[p].line;
        fill.source[p].pa := part[p].pa;
        fill.source[p].ver := part[p].ver;
        fill.source[p].va := part[p].va;
        fill.source[p].xver := part[p].xver;
        fill.installed := fill.installed & part[p].installed;
        fill.alive := fill.alive & part[p].alive &
                      (!EpochEveryWindow | part[p].epoch = part[0].epoch);
        fill.flashed := fill.flashed | part[p].flashed;
        if part[p].age > fill.age then fill.age := part[p].age; endif;
      endif;
    endfor;
  endif;
  FlushFetch();
end;

rule "fill write"
  fill.valid
==>
begin
  if fill.alive & fill.installed & fill.epoch = epoch & (!EpochAgeBound | fill.age < EpochMod) then
    uc[fill.window].valid := true;
    uc[fill.window].count := fill.count;
    uc[fill.window].flashed := fill.flashed;
    for i: PartId do
      if i < fill.count then
        uc[fill.window].source[i] := fill.source[i];
      else
        undefine uc[fill.window].source[i];
      endif;
    endfor;
  endif;
  ClearFill();
end;

-- BACK END AND SOFTWARE
rule "mispredict redirect"
  !FetchIdle()
==>
begin
  FlushFetch();
end;

rule "fence.i"
  true
==>
begin
  FlushFetch();
  FlashUc();
  for s: VaId do
    for y: WayId do
      undefine ic[s][y];
      ic[s][y].valid := false;
    endfor;
  endfor;
  for m: MshrId do
    if mshr[m].busy then mshr[m].alloc := false; endif;
  endfor;
  for a: PaId do fenced[a] := mem[a]; endfor;
end;

rule "sfence.vma"
  true
==>
begin
  FlushFetch();
  FlashUc();
  for v: VaId do
    undefine tlb[v];
    tlb[v].valid := false;
    sfenced[v] := table[v].xver;
  endfor;
  if walk.busy then walk.stale := true; endif;
end;

rule "patch swap"
  !flush_pending
==>
begin
  FlashUc();
  flush_pending := true;
end;

rule "flush after patch swap"
  flush_pending
==>
begin
  FlushFetch();
  flush_pending := false;
end;

ruleset a: PaId do
  rule "store to code"
    a = 0 & mem[a] < MaxVer
  ==>
  begin
    mem[a] := mem[a] + 1;
  end;
endruleset;

ruleset v: VaId; a: PaId do
  rule "remap page"
    v = 0 & table[v].pa != a & table[v].xver < MaxXver
  ==>
  begin
    table[v].pa := a;
    table[v].xver := table[v].xver + 1;
  end;
endruleset;

-- OWNERSHIP
invariant "micro-op lines are a subset of the I-cache"
  forall w: VaId do
    uc[w].valid ->
      forall i: PartId do
        i >= uc[w].count |
        (ic[uc[w].source[i].line.set][uc[w].source[i].line.way].valid &
         ic[uc[w].source[i].line.set][uc[w].source[i].line.way].pa = uc[w].source[i].pa &
         ic[uc[w].source[i].line.set][uc[w].source[i].line.way].ver = uc[w].source[i].ver)
      endforall
  endforall;

-- DATA
invariant "no I-cache line older than the last fence.i"
  forall s: VaId do forall y: WayId do
    ic[s][y].valid -> ic[s][y].ver >= fenced[ic[s][y].pa]
  endforall endforall;

invariant "no micro-op line from before a flash invalidation"
  forall w: VaId do uc[w].valid -> !uc[w].flashed endforall;

invariant "no micro-op line with stale bytes or translation"
  forall w: VaId do
    uc[w].valid ->
      forall i: PartId do
        i >= uc[w].count |
        (uc[w].source[i].ver >= fenced[uc[w].source[i].pa] &
         uc[w].source[i].xver >= sfenced[uc[w].source[i].va])
      endforall
  endforall;

invariant "no delivered window with stale bytes or translation"
  forall p: PartId do
    part[p].state = PartDone ->
      (part[p].ver >= fenced[part[p].pa] & part[p].xver >= sfenced[part[p].va])
  endforall;

invariant "no ITLB entry older than the last sfence.vma"
  forall v: VaId do tlb[v].valid -> tlb[v].xver >= sfenced[v] endforall;

-- DEADLOCK
invariant "every waiter has an MSHR that answers it"
  forall p: PartId do
    part[p].state = PartWait ->
      (mshr[part[p].mshr].busy & mshr[part[p].mshr].pa = part[p].pa &
       mshr[part[p].mshr].set = part[p].va & mshr[part[p].mshr].demand)
  endforall;

invariant "at most one MSHR installs a line"
  forall m: MshrId do forall k: MshrId do
    (m != k & mshr[m].busy & mshr[k].busy & mshr[m].alloc & mshr[k].alloc) ->
      !(mshr[m].pa = mshr[k].pa & mshr[m].set = mshr[k].set)
  endforall endforall;
