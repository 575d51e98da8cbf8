Known issues
============

This list holds every missed target, failing test, missing feature and known
weakness of the block as it stands, each with its reason. Figures name the make
target that measured them.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Target
     - Best figure
     - Reason
   * - Target 2, micro-op cache hit, microcoded and patched targets
     - worst 10 cycles against 9, mean 7.5, over 559 and 519 samples
       (``make test``, ``latency_targets_uc``), and 11 on two of 174
       microcoded samples of ``latency_patched``
     - The micro-BTB misses the first block after the redirect, so P1 ends it
       at the window end, and P2 then moves the end to the return. The override
       flushes the block after fetch has taken it and fetches it again (3
       cycles). Plain and straddler targets stay within 9 (worst 8 and 5). We
       built and measured a rewrite in place for an override that keeps the end
       slot, and did not keep it: 1,052 of 1,093 first-block overrides on this
       test move the end slot, and the worst case did not change. The remaining
       ways are for S2 to trim a streamed first block to the shorter P2 end, or
       for the first block to wait for its P2 when the micro-BTB missed it. Both
       are scheme changes and neither is built. The two 11-cycle samples of
       ``latency_patched`` are resumes to a block that the micro-BTB predicts
       taken at its loop branch. P2 predicts it not taken, moves the end later
       and flushes the block after its routine has started. Both overrides
       were wrong (the back end redirects 11 cycles later), and neither way
       above covers an override that moves the end later.
   * - Target 2, instruction cache hit, straddler targets
     - worst 14 cycles against 13, mean 12.9, over 348 samples
       (``make test``, ``latency_targets_ic``)
     - One sample takes 14 and the others 12 or 13. That straddler runs into
       the next line, so it needs two windows, and the way predictor misses on
       both lines, which adds a replay cycle to each lookup. The drop of a
       straddler whose completing window redirects its own block (22 to 24
       cycles) is fixed. Plain, microcoded and patched targets on this path
       stay within 13 (worst 11, 13 and 13).
   * - Count loops at 4 micro-ops per cycle
     - segment load routine 7.1 micro-ops in 3.0 cycles, whole-register move
       4.9 in 1.9 cycles after the previous instruction, against 2.5 and 1.5
       (``make test``, ``routine_rate_*``)
     - The sequencer hands each routine out in ceil(n/4) consecutive cycles
       (0 of 50 instances late in both tests), and once a loop streams from the
       micro-op cache each pair of routines takes 2.5 and 1.5 cycles on
       average. The loss is warm-up. The first instances after a loop entry
       wait on fetch and on two mispredicts of the loop branch, and the loop
       runs from decode until the build path, which holds several iterations,
       has drained (about 80 cycles). Capping how many blocks build mode sends
       ahead of delivery would shorten that phase; it is not built.
   * - Layout at the slow and fast corners
     - ``cfe_predecode``, ``cfe_ftq`` and ``cfe_useq`` passed on older RTL (every
       net routed, no DRC, no negative setup or hold slack at WC and BC). No
       unit has a complete layout of the current RTL (``make pnr``, see below).
     - See Layout below.

Layout
~~~~~~

``make pnr`` lays out the units one by one from one config and SDC, the
direction predictor at full size, the instruction cache at the layout size
``CfeLayoutCfg`` and the others at the reduced size. The figures are in the
layout section of the synthesis notes. Port budgets now come from the
boundary times of the full-size synthesis (``make budgets``), and the minimum
input delay from the unit's own clock tree.

- ``cfe_predecode`` (WC setup +166.9 and hold +92.1 ps, BC setup +846.5 and
  hold +13.5 ps), ``cfe_ftq`` (22,147 cells, WC +20.9 and +62.6 ps, BC +534.4
  and +12.2 ps) and ``cfe_useq`` (26,225 cells, WC +35.1 and +20.0 ps, BC
  +563.2 and +10.4 ps) passed with the earlier flat budgets, on RTL older than
  the current pre-decoder and FTQ. They were not laid out again.
- ``cfe_dirp`` at full size, second run, with the per-slot P2 directions
  (28,112 cells after synthesis, 36,313 after CTS, 26 macros, 5,083 hold
  buffers): after global routing WC setup misses by 73.4 ps on ``p0_req_i`` to
  ``stall_o``, whose new boundary times (748 and 811 ps) leave 3 ps for the
  gate, and WC hold by 143.4 ps on ``flush_i`` to ``u_loop.flush_q``. Hold
  repair does not buffer that flop, because its setup slack at BC (168.6 ps) is
  below its hold shortfall at WC, and the SDC can give only one minimum input
  delay for both corners. Registering the flush where it is formed, in the FTQ
  or ``cfe_nfp``, is the fix, and is not built. BC setup is -32.8 ps and BC
  hold -112.4 ps on the same end points. The router was stopped by the
  machine's memory limit as detailed routing began, so there are no routed-net
  or DRC figures.
- ``cfe_patch``, second run (11,329 cells after synthesis, 19,424 after global
  routing, 8 macros, 572 hold buffers against 6,502 in the first run): after
  global routing WC setup misses by 15.6 ps (total -15.7 ps) on the patch RAM
  addresses from ``pram_row_i``, where hold buffer chains against the macro's
  50 ps hold take 269 of the 361 ps left. WC hold +25.2, BC setup +106.6 and BC
  hold +15.0 ps. A minimum input delay per port from the full design, or a
  register on the row in the sequencer, is the fix. Detailed routing ran for
  two hours and was stopped by the machine's memory limit in its third pass,
  with 650 violations left (5,340 after the first pass), so there are no final
  routed-net or DRC figures.
- The last two layouts ran beside test, mutant, synthesis and
  gate-level runs, and both routers were stopped for memory. A
  layout needs the machine to itself from detailed routing on.
- ``cfe_icache`` has its clock tree figure in the SDC now. Its second layout did
  not run, because both layout slots were taken.
- ``cfe_rasind`` (18,500 cells) and ``cfe_nfp`` (35,437) fit at the layout size
  but have only the flow's synthesis.
- ``cfe_decode`` (44,010 cells), ``cfe_uop_queue`` (44,303, or 40,523 with area
  mapping) and ``cfe_uop_cache`` (108,638) are over 40,000 cells at every size
  and need a split into modules that are laid out one by one. Laying out the
  decode lanes as blocks makes the rest larger (50,698 cells).
- Unit-alone ``make synth TOP=...`` maps and links every unit, but misses its
  port budgets on combinational paths through the unit or a neighbour, because
  the two ends of such a budget come from different worst paths. Moving the two
  ends apart until the unit has its delay was tried and not kept: decode's
  ``inst_valid_i`` to ``idle_o`` has 0.3 ps of slack in the full design, less
  than three separately timed segments need, so that path needs a register.

Failing tests
-------------

- ``latency_targets_uc`` and ``latency_targets_ic`` (``make test``): the target 2
  misses above.
- ``commit_redirect`` on seed 102, which is not in the test list, ended with
  only 4 of 16 fence.i redirects meeting a pending commit on an earlier tree.
  This looks like a limit of that seed's stimulus.

No other test in ``make test`` fails (257 of 259 pass).

Features not complete
---------------------

- Layout, above.
- The gate-level checks were not repeated after the last two fixes (the
  long-routine keep in the queue and sequencer, and the not-installed
  straddler in pre-decode). Before them ``make gate-xstart`` passed on the whole
  reduced-size netlist and ``make gate-test`` passed with each of the eleven
  unit netlists in the RTL of the other units, four of them (decoder,
  instruction cache, return stack, micro-op cache) on netlists of the RTL
  before the predictor, pre-decode and queue changes. No unit ran a laid-out
  netlist, because none exists.
- ``make formal`` proves the micro-op queue, the FTQ, the instruction cache
  miss registers, the micro-op cache arrays and fill buffer, and the patch
  commit. The lookup side of the micro-op cache has no proof, and the front
  end's epoch age count is an assumption of the micro-op cache proof. The
  queue, FTQ and miss register proofs are bounded (7, 12 and 20 cycles). The
  return stack has no proof.

Weaknesses found
----------------

- A straddler kept with its completing window's redirect goes to decode as
  not installed, so its block is not cached. Without that, a cached block
  holding the straddler streamed beside a block whose missed jump only
  pre-decode finds, and the back end took a mispredict on every pass of the
  start-up loop of ``patch_midflight``. About 95 of that loop's 256 passes run
  inside the 1,024-cycle reset sweep, in which every block is predicted to
  fall through and training is dropped, so each takes a pre-decode redirect
  on the ``c.j`` after the straddler. The first training after the sweep
  learns it (last redirect at cycle 1,034 of ``latency_patched``). Removing the
  mispredicts moved the timing of two resumes of ``latency_patched`` onto a
  first-block P2 override (11 cycles, see Missed targets).
- A routine with more than 60 hidden micro-ops (12 at the reduced size, where
  the 13-micro-op trap entry qualifies) is shown to rename before its end. Only
  a patched routine can be that long at full size. The show now counts its
  instruction as delivered, and until its last group is taken a fetch-side
  flush leaves the routine in the queue and the sequencer. Before that change a
  pre-decode redirect or P2 override after the show delivered the routine's
  first micro-ops again (``long_routine_*``). A shown routine with no end word
  holds a pending patch commit until the next back-end redirect, which swaps
  in its own cycle (``endless_commit_*``). The notes give no limit on that
  wait, so target 4 cannot hold while the back end runs such a routine. Up to
  112 cycles from the COMMIT write to the swap were measured
  (``endless_commit_before``).
- The tests that inject redirects (65 of 248) run differently in the coverage
  build than in the plain build with the same seeds, while the plain build
  repeats exactly for every ``+verilator+seed`` and random-reset mode tried. A
  counted event near its floor can then pass in one build and fail in the
  other (``port_shape_redirects`` saw 6 and 3 splits against a floor of 5 on
  one pass of ``rvc_windows``, and now runs three). Every floor of a counted
  event now holds with at least twice its value in both builds, and the tests
  that inject redirects were checked on three more values of ``+seed``.
- ``long_routine_61_c`` (seed 1) no longer meets a shown routine with a P2
  override while streaming, so that case is reached only by the other seeds of
  the ``long_routine`` tests.
- Lanes behind an illegal instruction in a decoder group are written with it
  when they share its write, so rename can see them behind the fault
  micro-op, as before partial writes.
- The ``uop_queue`` proof takes about 20 minutes at depth 7 on a loaded
  machine, against about a minute before partial writes.
- The FTQ rewrites an offered fetch block in place when P2 overrides it before
  fetch takes it, and a window waiting at the instruction cache output takes
  new ``installed`` and ``epoch`` values. Both are exceptions to the handshake
  rule, stated in the interface notes and in the top-level assertions.
- In pre-decode, a 32-bit instruction at halfword 15 held as 16-bit is still cut
  as a not-taken end. A jump or return there is redirected again from its upper
  half, and an indirect call is left to the back end.
- After a back-end redirect on a block the FTQ does not hold, the return stack
  keeps only its top three values as a hint. Deeper entries come from the
  committed stack, which lacks calls whose commit has not been trained yet.
- The two micro-ops of a cracked instruction can be split across two output
  groups. The interface notes said only routines could be, and now allow it.
- Three changes to the micro-op cache made after its storage review were not
  reviewed again: five fields written as zero and kept per block, the block
  context in the compaction, and S2 moving the packet by whole lines.
- The queue's output now comes from the bank read registers through one
  rotation, not from an output register. This was reviewed from the notes
  after it was built.
- ``routine_rate`` in the testbench attributes the micro-ops of two routines
  that end in one output group to the last one.
- Rows 21 and 34 of the mutant table are proved equivalent rather than killed,
  each by a miter of the unit against its faulty copy from the same all-zero
  start, at the small size.
- The single-instruction decoder gave one mutant row instead of two, because
  the draw script takes half of each draw from control lines and that file has
  none.
- Ageing a fill while it waits in the write entry is checked only by the
  micro-op cache proof and ``a_no_worn_fill``. A fill waits there for one
  cycle, and any epoch step in that cycle already fails the epoch check, so no
  stimulus shows that part alone.
- The FTQ relies on commits moving forward (a rule of the interface) and on
  pre-decode and micro-op cache redirects never naming a committed block (which
  the fetch side keeps). Its proof states both as constraints on its inputs, and
  a run with free inputs breaks the pointer order without them.
- The instruction cache picks its victim with an LFSR, not pseudo-LRU, and a
  miss's window leaves only after the whole line has arrived.
- The reference model cannot see decode group boundaries, so it accepts an
  eligible pair fused or unfused.
- Hold repair still adds thousands of buffers in the direction predictor
  (5,083 at CTS, 8,260 in its first run), and 572 in the patch unit (6,502 in
  its first run with the old 40 ps minimum). The direction predictor, the
  patch unit and the instruction cache have a clock tree figure in the SDC.
