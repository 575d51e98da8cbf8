-- SIZES
-- The program runs W0 once and W1 twice, forever, so W1 is a one-window loop
-- that meets its own fill. Position p is block p / 2, slot p % 2. Slot 1 of W0
-- is microcoded under both images, slot 1 of W1 only under image 1 (an
-- encoding match added by the patch). W0 and W1 share one micro-op cache set
-- of two ways, so a fill of one window meets lookups and data reads of the other.
const
  NumPos: 6;
  QueueCap: 2;  -- instructions
  EpochMod: 4;
  StallMax: 1;  -- longest rename or I-cache stall in a row
  IdleBound: 8;  -- quiet cycles without progress that count as a hang
  PendBound: 8;  -- quiet cycles a commit may stay pending

  -- Rules adopted after counterexamples. Set one to false to replay its trace.
  BinvKillsInFlight: true;  -- binv also kills windows in the I-cache and decode stages
  FillYieldsToDataRead: true;  -- a fill write waits for a data read of its set
  FlushClearsRoutineWait: true;  -- a fetch-side flush ends the wait for a routine
  FlashClearsFill: true;  -- every flash invalidation drops the buffered fill

type
  Pos: 0..NumPos-1;
  Win: 0..1;
  Slot: 0..1;
  Way: 0..1;
  Gen: 0..1;
  Epoch: 0..EpochMod-1;
  Count: 0..QueueCap;
  Step: 0..1;  -- a routine is two sequencer groups

  Redirect: enum {RedNone, RedMispredict, RedFlash, RedException, RedResume};
  Event: enum {EvNone, EvIcStall, EvBinv0, EvBinv1};

  Lookup: record
    valid: boolean;
    pos: Pos;
  end;

  Stream: record
    valid: boolean;
    pos: Pos;  -- next instruction to hand over
    fresh: boolean;  -- data read happens this cycle
    gen: Gen;  -- image the group was decoded under, read at the tag stage
  end;

  Icache: record
    valid: boolean;
    pos: Pos;
    alive: boolean;
    dead: boolean;  -- ghost: source line replaced
  end;

  Decode: record
    valid: boolean;
    pos: Pos;  -- next instruction to decode
    first: boolean;  -- next instruction is the block's first
    filling: boolean;  -- this block owns the fill buffer
    epoch: Epoch;
    alive: boolean;
    dead: boolean;  -- ghost
    flashed: boolean;  -- ghost
  end;

  FillBuffer: record
    valid: boolean;
    window: Win;
    entry: Slot;
    complete: boolean;
    epoch: Epoch;
    alive: boolean;
    gen: Gen;  -- ghost: image of the first instruction
    mixed: boolean;  -- ghost: instructions decoded under two images
    dead: boolean;  -- ghost
    flashed: boolean;  -- ghost
  end;

  Group: record
    valid: boolean;
    window: Win;
    entry: Slot;
    gen: Gen;  -- ghost
    mixed: boolean;  -- ghost
    dead: boolean;  -- ghost
    flashed: boolean;  -- ghost
  end;

  Sequencer: record
    busy: boolean;
    trap: boolean;
    pos: Pos;
    step: Step;
    entry_gen: Gen;  -- image that chose the entry address
    held: boolean;  -- start waiting for the sequencer
    held_pos: Pos;
    held_gen: Gen;
  end;

  Queue: record
    count: Count;  -- whole instructions not yet renamed
    wait: boolean;  -- taking sequencer groups only
    wait_trap: boolean;
    wait_pos: Pos;
    wait_step: Step;
    deliver: Pos;  -- end of the youngest instruction written
  end;

-- STATE
var
  fetch_ptr: Pos;
  fetch_on: boolean;  -- cleared by an exception until the resume redirect
  flush_valid: boolean;
  flush_target: Pos;
  lk: Lookup;
  da: Stream;
  ic: Icache;
  dec: Decode;
  fb: FillBuffer;
  uc: array [Way] of Group;  -- the one set
  mru: Way;
  epoch: Epoch;
  seq: Sequencer;
  trap_req: boolean;
  q: Queue;
  gen: Gen;  -- active patch image
  pending: boolean;
  boundary: boolean;  -- commit boundary raised last cycle
  blocked: boolean;  -- no queue writes until the swap
  ren_stall: 0..StallMax;
  ic_stall: 0..StallMax;

  -- reference
  expect: Pos;  -- next correct-path instruction
  trapped: boolean;  -- trap routine owed or written, waiting for resume
  return_pos: Pos;
  idle: 0..IdleBound;
  pend_age: 0..PendBound;

-- PROGRAM
function WinOf(p: Pos): Win;
begin
  return (p < 2) ? 0 : 1;
end;

function SlotOf(p: Pos): Slot;
begin
  return p % 2;
end;

function IsUcode(p: Pos; g: Gen): boolean;
begin
  return SlotOf(p) = 1 & (WinOf(p) = 0 | g = 1);
end;

function NextWindow(p: Pos): Pos;
begin
  return ((p / 2 + 1) % 3) * 2;
end;

-- HELPERS
procedure ClearLookup();
begin
  undefine lk;
  lk.valid := false;
end;

procedure ClearStream();
begin
  undefine da;
  da.valid := false;
end;

procedure ClearIcache();
begin
  undefine ic;
  ic.valid := false;
end;

procedure ClearDecode();
begin
  undefine dec;
  dec.valid := false;
end;

procedure ClearFill();
begin
  undefine fb;
  fb.valid := false;
end;

procedure ClearGroup(y: Way);
begin
  undefine uc[y];
  uc[y].valid := false;
end;

procedure ClearSequencer();
begin
  undefine seq;
  seq.busy := false;
  seq.held := false;
end;

procedure EndRoutine();
begin
  undefine seq.trap;
  undefine seq.pos;
  undefine seq.step;
  undefine seq.entry_gen;
  seq.busy := false;
end;

procedure ClearWait();
begin
  undefine q.wait_trap;
  undefine q.wait_pos;
  undefine q.wait_step;
  q.wait := false;
end;

function HitWay(p: Pos): boolean;
begin
  return exists y: Way do
    uc[y].valid & uc[y].window = WinOf(p) & uc[y].entry <= SlotOf(p)
  endexists;
end;

function ValidGroups(w: Win): 0..2;
var n: 0..2;
begin
  n := 0;
  for y: Way do
    if uc[y].valid & uc[y].window = w then n := n + 1; endif;
  endfor;
  return n;
end;

-- STARTSTATE
startstate
begin
  fetch_ptr := 0;
  fetch_on := true;
  flush_valid := false;
  undefine flush_target;
  ClearLookup();
  ClearStream();
  ClearIcache();
  ClearDecode();
  ClearFill();
  for y: Way do ClearGroup(y); endfor;
  mru := 0;
  epoch := 0;
  ClearSequencer();
  trap_req := false;
  q.count := 0;
  ClearWait();
  q.deliver := 0;
  gen := 0;
  pending := false;
  boundary := false;
  blocked := false;
  ren_stall := 0;
  ic_stall := 0;
  expect := 0;
  trapped := false;
  undefine return_pos;
  idle := 0;
  pend_age := 0;
end;

-- CYCLE
ruleset red: Redirect; ev: Event; commit_write: boolean; ren: boolean do
  rule "cycle"
    (red != RedResume | (trapped & !trap_req & !seq.busy & !q.wait & q.count = 0)) &
    ((red != RedMispredict & red != RedFlash & red != RedException) | !trapped) &
    (ren | ren_stall < StallMax) &
    (ev != EvIcStall | (ic.valid & ic_stall < StallMax)) &
    (!commit_write | !pending)
  ==>
  var
    backend: boolean;
    flushing: boolean;
    swap: boolean;
    flash: boolean;
    bnd: boolean;
    write_ok: boolean;
    gen_next: Gen;
    seq_write: boolean;
    da_write: boolean;
    da_leaves: boolean;
    dec_write: boolean;
    dec_leaves: boolean;
    dec_pos: Pos;
    ucode: boolean;
    p: Pos;
    fill_ready: boolean;
    fill_write: boolean;
    lk_hold: boolean;
    lk_leaves: boolean;
    hit: boolean;
    hit_gen: Gen;
    ic_leaves: boolean;
    target: Pos;
    progress: boolean;
    quiet: boolean;
    binv: boolean;
    binv_win: Win;
    victim: Way;
    found: boolean;
    seq_start: boolean;
    trap_start: boolean;
    wrote: boolean;
  begin
    -- COMBINATIONAL DECISIONS FROM THE CURRENT STATE
    backend := red != RedNone;
    flushing := flush_valid;
    swap := (boundary & !backend) | (pending & backend);
    flash := red = RedFlash | swap;
    gen_next := swap ? (gen + 1) % 2 : gen;
    binv := ev = EvBinv0 | ev = EvBinv1;
    binv_win := (ev = EvBinv1) ? 1 : 0;

    -- boundary once pending, sequencer idle and no routine partly written
    bnd := pending & !boundary & !blocked & !backend & !seq.busy &
           !(q.wait & q.wait_step > 0);
    write_ok := !backend & !flushing & !blocked & !bnd & !boundary;

    -- sequencer group
    seq_write := write_ok & seq.busy & q.wait & q.count < QueueCap &
                 seq.trap = q.wait_trap & (seq.trap | seq.pos = q.wait_pos) &
                 seq.step = q.wait_step;

    -- stream write, whole block, placeholder last
    da_write := false;
    if write_ok & !q.wait & da.valid & !da.fresh then
      if SlotOf(da.pos) = 0 then
        if IsUcode(da.pos + 1, da.gen) then
          da_write := q.count < QueueCap & !seq.held;
        else
          da_write := q.count + 2 <= QueueCap;
        endif;
      else
        da_write := IsUcode(da.pos, da.gen) ? !seq.held : q.count < QueueCap;
      endif;
    endif;
    da_leaves := da_write;

    -- build write, one instruction per cycle
    dec_write := false;
    dec_leaves := false;
    if write_ok & !q.wait & !da.valid & dec.valid then
      dec_pos := dec.pos;
      ucode := IsUcode(dec_pos, gen);
      dec_write := ucode ? !seq.held : q.count < QueueCap;
      dec_leaves := dec_write & (ucode | SlotOf(dec_pos) = 1);
    endif;

    -- fill write against the data read and the tag lookup of one set
    fill_ready := fb.valid & fb.complete;
    fill_write := fill_ready;
    if FillYieldsToDataRead & fill_ready & da.valid & da.fresh then
      fill_write := false;
    endif;
    lk_hold := lk.valid & (fill_write | (FillYieldsToDataRead & fill_ready & !fill_write));

    -- I-cache stage moves on into decode
    ic_leaves := ic.valid & ev != EvIcStall & (!dec.valid | dec_leaves);

    -- tag lookup result
    lk_leaves := false;
    hit := false;
    if lk.valid & !lk_hold then
      if HitWay(lk.pos) & !ic.valid & (!dec.valid | dec_leaves) then
        hit := true;
        found := false;
        for y: Way do
          if !found & uc[y].valid & uc[y].window = WinOf(lk.pos) & uc[y].entry <= SlotOf(lk.pos) then
            found := true;
            hit_gen := uc[y].gen;
            assert !uc[y].mixed "group mixes two images";
          endif;
        endfor;
        lk_leaves := !da.valid | da_leaves;
      else
        lk_leaves := !ic.valid | ic_leaves;
      endif;
    endif;

    seq_start := !seq.busy & seq.held & !pending & !flushing & !backend & !trap_req;
    trap_start := !seq.busy & trap_req & !pending & !flushing & !backend;

    -- ORDER AND IMAGE CHECKS ON QUEUE WRITES
    wrote := seq_write | da_write | dec_write;

    if seq_write then
      assert seq.entry_gen = gen_next & gen = gen_next "routine runs a stale or mixed image";
      if seq.trap then
        assert trapped "trap routine without an exception";
      else
        assert seq.pos = expect "routine out of order";
      endif;
    endif;

    if da_write then
      assert da.gen = gen_next "stream write from a stale image";
    endif;

    if dec_write then
      assert dec_pos = expect "build write lost or duplicated an instruction";
      assert gen = gen_next "build write from a stale image";
    endif;

    -- STATE UPDATE: QUEUE
    if seq_write then
      if seq.step = 1 then
        q.count := q.count + 1;
        if !seq.trap then
          q.deliver := (seq.pos + 1) % NumPos;
          expect := (seq.pos + 1) % NumPos;
        endif;
        ClearWait();
        EndRoutine();
      else
        q.wait_step := 1;
        seq.step := 1;
      endif;
    endif;

    if da_write then
      p := da.pos;
      if SlotOf(p) = 0 then
        assert p = expect "stream write lost or duplicated an instruction";
        q.count := q.count + 1;
        q.deliver := p + 1;
        expect := p + 1;
        p := p + 1;
      endif;
      assert p = expect "stream write lost or duplicated an instruction";
      if IsUcode(p, da.gen) then
        q.wait := true;
        q.wait_trap := false;
        q.wait_pos := p;
        q.wait_step := 0;
        seq.held := true;
        seq.held_pos := p;
        seq.held_gen := da.gen;
      else
        q.count := q.count + 1;
        q.deliver := (p + 1) % NumPos;
        expect := (p + 1) % NumPos;
      endif;
      ClearStream();
    endif;

    if dec_write then
      if IsUcode(dec_pos, gen) then
        q.wait := true;
        q.wait_trap := false;
        q.wait_pos := dec_pos;
        q.wait_step := 0;
        seq.held := true;
        seq.held_pos := dec_pos;
        seq.held_gen := gen;
      else
        q.count := q.count + 1;
        q.deliver := (dec_pos + 1) % NumPos;
        expect := (dec_pos + 1) % NumPos;
      endif;

      -- group into the fill buffer
      if dec.first then
        dec.first := false;
        if !fb.valid then
          fb.valid := true;
          fb.window := WinOf(dec_pos);
          fb.entry := SlotOf(dec_pos);
          fb.complete := SlotOf(dec_pos) = 1;
          fb.epoch := dec.epoch;
          fb.alive := dec.alive;
          fb.gen := gen;
          fb.mixed := false;
          fb.dead := dec.dead;
          fb.flashed := dec.flashed;
          dec.filling := true;
        endif;
      elsif dec.filling & fb.valid & !fb.complete then
        fb.mixed := fb.mixed | fb.gen != gen;
        fb.alive := fb.alive & dec.alive;
        fb.dead := fb.dead | dec.dead;
        fb.flashed := fb.flashed | dec.flashed;
        fb.complete := SlotOf(dec_pos) = 1;
      endif;

      if dec_leaves then
        ClearDecode();
      else
        dec.pos := dec_pos + 1;
      endif;
    endif;

    -- rename takes one whole instruction
    if ren & q.count > 0 & !backend then
      q.count := q.count - 1;
    endif;

    -- STATE UPDATE: FILL WRITE
    if fill_write then
      if fb.alive & fb.epoch = epoch then
        -- replace the window's group, else take a free way, else the older way
        found := false;
        victim := (mru + 1) % 2;
        for y: Way do
          if !found & uc[y].valid & uc[y].window = fb.window then found := true; victim := y; endif;
        endfor;
        if !found then
          for y: Way do
            if !found & !uc[y].valid then found := true; victim := y; endif;
          endfor;
        endif;
        uc[victim].valid := true;
        uc[victim].window := fb.window;
        uc[victim].entry := fb.entry;
        uc[victim].gen := fb.gen;
        uc[victim].mixed := fb.mixed;
        uc[victim].dead := fb.dead;
        uc[victim].flashed := fb.flashed;
        mru := victim;
      endif;
      ClearFill();
    endif;

    -- STATE UPDATE: BACK-INVALIDATION (wins over a fill write of the same cycle; the
    -- I-cache stage counts only in the cycle it reads)
    if binv then
      for y: Way do
        if uc[y].valid & uc[y].window = binv_win then ClearGroup(y); endif;
      endfor;
      if fb.valid & fb.window = binv_win then
        fb.alive := false;
        fb.dead := true;
      endif;
      if dec.valid & WinOf(dec.pos) = binv_win then
        dec.dead := true;
        if BinvKillsInFlight then dec.alive := false; endif;
      endif;
      if ic_leaves & WinOf(ic.pos) = binv_win then
        ic.dead := true;
        if BinvKillsInFlight then ic.alive := false; endif;
      endif;
    endif;

    -- STATE UPDATE: STREAM AND LOOKUP
    if da.valid & da.fresh then
      -- data read of the way that hit; a write in this cycle took the RAM port
      if fill_write then
        undefine da.gen;
      endif;
      da.fresh := false;
    endif;

    if ic_leaves then
      dec.valid := true;
      dec.pos := ic.pos;
      dec.first := true;
      dec.filling := false;
      dec.epoch := epoch;
      dec.alive := ic.alive;
      dec.dead := ic.dead;
      dec.flashed := false;
      ClearIcache();
    endif;

    if lk_leaves then
      if hit then
        da.valid := true;
        da.pos := lk.pos;
        da.fresh := true;
        da.gen := hit_gen;
      else
        ic.valid := true;
        ic.pos := lk.pos;
        ic.alive := true;
        ic.dead := false;
      endif;
      ClearLookup();
    endif;

    if !lk.valid & fetch_on & !flushing then
      lk.valid := true;
      lk.pos := fetch_ptr;
      fetch_ptr := NextWindow(fetch_ptr);
    endif;

    -- STATE UPDATE: SEQUENCER
    if seq_start then
      seq.busy := true;
      seq.trap := false;
      seq.pos := seq.held_pos;
      seq.step := 0;
      seq.entry_gen := seq.held_gen;
      seq.held := false;
      undefine seq.held_pos;
      undefine seq.held_gen;
    elsif trap_start then
      seq.busy := true;
      seq.trap := true;
      undefine seq.pos;
      seq.step := 0;
      seq.entry_gen := gen_next;
      trap_req := false;
      q.wait := true;
      q.wait_trap := true;
      undefine q.wait_pos;
      q.wait_step := 0;
    endif;

    -- STATE UPDATE: FETCH-SIDE FLUSH (registered a cycle earlier)
    if flushing then
      fetch_ptr := flush_target;
      ClearLookup();
      ClearStream();
      ClearIcache();
      ClearDecode();
      if fb.valid & !fb.complete then ClearFill(); endif;
      if seq.busy & !seq.trap then ClearSequencer(); endif;
      seq.held := false;
      undefine seq.held_pos;
      undefine seq.held_gen;
      if FlushClearsRoutineWait & q.wait & !q.wait_trap then ClearWait(); endif;
      flush_valid := false;
      undefine flush_target;
    endif;

    -- STATE UPDATE: PATCH COMMIT
    if boundary & !backend then
      -- swap
      flush_valid := true;
      flush_target := q.deliver;
    endif;
    if swap then
      gen := gen_next;
      pending := false;
      boundary := false;
      blocked := false;
    elsif bnd then
      boundary := true;
      blocked := true;
    endif;
    if commit_write then
      pending := true;
    endif;

    -- STATE UPDATE: FLASH INVALIDATION
    if flash then
      for y: Way do ClearGroup(y); endfor;
      epoch := (epoch + 1) % EpochMod;
      if dec.valid then dec.flashed := true; endif;
      if fb.valid then
        fb.flashed := true;
        if FlashClearsFill then ClearFill(); endif;
      endif;
    endif;

    -- STATE UPDATE: BACK-END REDIRECT
    if backend then
      target := (q.deliver + NumPos - q.count) % NumPos;
      assert target = (expect + NumPos - q.count) % NumPos "delivery point lost";
      expect := target;
      q.count := 0;
      ClearWait();
      ClearSequencer();
      trap_req := false;
      if red = RedException then
        trap_req := true;
        trapped := true;
        return_pos := target;
        fetch_on := false;
      elsif red = RedResume then
        target := return_pos;
        expect := return_pos;
        undefine return_pos;
        trapped := false;
        fetch_on := true;
      endif;
      q.deliver := target;
      flush_valid := true;
      flush_target := target;
    endif;

    -- ENVIRONMENT BOUNDS
    ren_stall := ren ? 0 : ren_stall + 1;
    ic_stall := (ev = EvIcStall) ? ic_stall + 1 : 0;

    -- PROGRESS
    quiet := red = RedNone & ev = EvNone & !commit_write & ren;
    progress := wrote | swap | (trapped & !trap_req & !seq.busy & !q.wait);
    if progress | !quiet then
      idle := 0;
    else
      assert idle + 1 < IdleBound "fetch side makes no progress";
      idle := idle + 1;
    endif;
    if pending & quiet then
      assert pend_age + 1 < PendBound "patch commit never completes";
      pend_age := pend_age + 1;
    else
      pend_age := 0;
    endif;
  end;
endruleset;

-- OWNERSHIP
invariant "at most one valid group per window"
  forall w: Win do ValidGroups(w) <= 1 endforall;

invariant "no micro-op group whose source line was replaced"
  forall y: Way do uc[y].valid -> !uc[y].dead endforall;

-- DATA
invariant "no micro-op group from before a flash invalidation"
  forall y: Way do uc[y].valid -> !uc[y].flashed endforall;

invariant "no micro-op group from an older image"
  forall y: Way do uc[y].valid -> uc[y].gen = gen endforall;
