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
   * - Count loops at 4 micro-ops per cycle
     - segment load routine 7.1 micro-ops in 2.9 cycles, whole-register move
       4.9 in 1.8 cycles after the previous instruction, against 2.5 and 1.5
       (``make test``, ``routine_rate_*``)
     - The sequencer hands each routine out in ceil(n/4) consecutive cycles
       (0 of 50 instances late in both tests), and once a loop streams from the
       micro-op cache each pair of routines takes 2.5 and 1.5 cycles on
       average. The loss is warm-up. The first instances after a loop entry
       wait on fetch and on two mispredicts of the loop branch, and the loop
       runs from decode until the build path, which holds several iterations,
       has drained (about 80 cycles). Capping how many blocks build mode sends
       ahead of delivery would shorten that phase; it is not built.
   * - Target 3, a patch that adds words without detour fields
     - 3 cycles over the unpatched entry for one added word (8 against 5,
       ``make unit-useq``, patch cost line)
     - Without the detour fields the sequencer learns of the jump out to the
       patch RAM and of the jump back only when it reads those words, so it
       waits on both reads. With the fields the same patch costs 1 cycle (6
       against 5), and a wrong return address 2. The limit holds only for
       patches that describe their added words in the CAM entry.
   * - Layout at the slow and fast corners
     - ``cfe_predecode``, ``cfe_useq`` and ``cfe_patch`` pass, the patch unit
       with the clock tree figure before its last measured one (``make pnr``).
       No other design has a complete layout that passes.
     - See Layout below.

Layout
~~~~~~

``make pnr`` fails. The pre-decoder, the sequencer, the FTQ, the next-fetch
predictor and the micro-op cache's unit piece were laid out on the current RTL,
and the other units, which it leaves unchanged, keep their rows from earlier
runs. No ECO or metal change was made, so no ECO script exists. Most runs were stopped
before their last step, for memory or for time. The store piece misses its
budgets before layout. Figures are the worst slack at the last stage each run
reached, from its flow reports. A figure after global routing still has
estimated wires.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Design
     - Best figure on the current RTL
     - Reason and what is left
   * - ``cfe_predecode``
     - passes (24,931 cells, every net routed, no DRC, WC setup +17.3 ps, hold
       +60.5 ps, BC setup +381.2 ps, hold +12.7 ps)
     - Laid out on the current RTL.
   * - ``cfe_useq``
     - passes (24,449 cells, every net routed, no DRC, WC setup +13.6 ps, hold
       +71.1 ps, BC setup +168.5 ps, hold +8.3 ps)
     - Laid out on the current RTL, with the unit's clock insertion figure
       (189/119 ps). Its own tree measured 191/121 ps.
   * - ``cfe_patch``
     - passes (20,253 cells, every net routed, no DRC, WC setup +26.1 ps,
       hold +89.0 ps, BC setup +132.3 ps, hold +3.9 ps)
     - The read enable now comes from the sequencer's run flop. The run used
       the clock insertion figure 195/150 ps; its own tree measured 239/166 ps,
       which the SDC now holds. A run with that figure met WC setup after
       global routing (+21.3 ps, no hold violation), and its router was
       killed by the kernel for memory beside other jobs.
   * - ``cfe_ftq``
     - passes (26,470 cells, every net routed, no DRC, WC setup +13.6 ps, hold
       +62.6 ps, BC setup +148.3 ps, hold +12.5 ps)
     - Laid out on the current RTL. Its own tree measured 191/122 ps against
       the 194/121 ps in the SDC. The laid-out netlist passes ``smoke`` in the
       reduced-size top in the same 3,430 cycles as the RTL (``make gate-test
       GATE_UNITS=cfe_ftq GATE_PNR_DIRS=...``).
   * - ``cfe_rasind``
     - WC setup -4.1 ps (TNS -4.6 ps) after global routing, on ``p2_blk_i`` to
       a checkpoint write flop. ``stall_o`` now comes from registers and no
       longer fails. Detailed routing had not finished when this list was
       written.
     - ``p2_blk_i`` into a checkpoint write flop is about 4 ps short after
       global routing. A carry-select split of the return address adder is
       not built.
   * - ``cfe_dirp``
     - WC setup -2.8 ps (TNS -8.4 ps) on ``train_rd_i`` to a metadata macro and
       2 hold violations after global routing. Its router was killed by the
       kernel for memory at 10.1 GB, beside other jobs. The run before the clock and hold
       settings below had 366 hold violations after CTS, down to -87 ps at BC
       on input-to-macro read pins (``repair_i`` to the checkpoint read
       enable).
     - The macros' clock tree had one H-tree level and over 100 um of
       unbuffered wire, so the far macros are clocked up to 125 ps after the
       flops, and the read pins cannot be buffered for hold without missing
       setup. Buffered clock wires (``CTS_BUF_DISTANCE``) and repeated hold
       repair took the hold violations from 366 to 2. A CTS run with macro
       clustering crashed.
   * - ``cfe_icache``
     - WC setup -66.6 ps after global routing, on ``redirect_i`` (the fence)
       to ``win_o.installed``, BC hold +13.2 ps
     - The fence now reaches the RAMs only through their chip enables and
       picks the installed flag last (about -12 ps in the flow's synthesis
       with no wires). That RTL was not laid out. Detailed routing was stopped
       at 30 % at 14.6 GB.
   * - ``cfe_nfp``
     - WC setup -49.2 ps (TNS -10,574 ps, 308 end points) after global routing
       on the current RTL, on ``train_rd_idx_i`` to the BTB's metadata read
       register, with no hold violation. The detailed router was stopped at
       21.6 GB in its first pass, to leave the machine's memory to the other
       layouts.
     - The P0 request now comes from the unit's own copy of the sweep flag,
       which removed the earlier ``sweep_i`` to ``p0_req_o`` miss. The training
       read index arrives 143 ps before the edge (its budget plus the unit's
       insertion delay), and four gates of the metadata read multiplexer and a
       buffer that hold repair placed on the same path take longer.
       Registering the index before the read is not built. A run before
       had WC hold -122 ps on ``restart_valid_i`` to ``p0_idle_q``, because the
       minimum input delay is the fast-corner insertion (401 ps) while the
       unit's own tree is 524 ps and more at the slow corner. A minimum input
       delay per corner is not built.
   * - ``cfe_decode``
     - no complete run. A run on a decode 2 merge restructuring that was not
       kept reached global routing at WC setup -92.7 ps on ``dec_ready_i`` to
       ``fill_valid_o``, and its router was killed by the kernel for memory.
     - The budgets leave ``dec_ready_i`` to ``fill_valid_o`` 49 ps, less than
       the clock uncertainty, and ``rst_ni`` reaches ``idle_o`` with 70 ps less
       than its input delay, so neither path can pass under the unit budgets
       with any logic. Both need the boundary between decode and the
       micro-op cache and queue to change, with budgets to match. The
       restructuring broke the top-level group checks (``a_one_block``) in
       ``latency_loop`` and ``latency_vector`` with a registered idle term,
       so the decoder's RTL is kept as it was.
   * - ``cfe_uop_queue``
     - WC setup -108.8 ps (TNS -17,740 ps) after detailed placement, with the
       queue's clock insertion figure, worst on ``redirect_i`` to
       ``commit_boundary_o`` after global placement. The run was stopped in CTS
       for time. The first run, without the figure, missed by 240.4 ps after CTS.
     - ``redirect_i`` reaches ``commit_boundary_o`` and ``dec_clk_en_o``
       through one gate with about 95 ps between the two budgets, about half
       of it in the port buffers.
   * - ``cfe_uc_slice``, ``cfe_uc_fill_data``
     - slice: WC setup -22.9 ps (TNS -1,657 ps) after global routing, and the
       router was killed by the kernel for memory. Fill data: a run to CTS
       without timing repair, for its clock insertion figure (230/150 ps),
       which is not in the SDC yet.
     - Both meet their budgets in ``make piece-sta`` (+35.1 and +176.7 ps).
       The first fill-data run stopped in CTS, where hold repair against the
       40 ps minimum input delay reached the buffer limit.
   * - ``cfe_uc_store``
     - -57.0 ps in ``make piece-sta``, not laid out
     - The path from the data RAM through the compaction to
       ``fetch_ready_o`` has less slack than one clock uncertainty in the
       full-size design, so ``data_rdata_o`` has a closed window. Moving the
       data RAMs into the unit piece is not built.
   * - ``cfe_uop_cache_ctrl``
     - WC setup -144.8 ps after CTS on the current RTL (33,882 cells), on
       ``first_blk_i`` to ``ic_req_valid_o``, stopped in CTS for time
       (-116.3 ps in ``make piece-sta``)
     - ``first_blk_i`` to ``ic_req_blk_o`` is a pass-through that the unit
       budgets leave 30 to 50 ps after the clock uncertainty. Sending the
       first block to the I-cache without the micro-op cache is not built.

Other points:

- The units' minimum input delay is the fast-corner insertion of their own
  tree, and hold is also checked at the slow corner, where that tree is
  later. Units with large trees (the next-fetch predictor) miss hold on input
  paths at the slow corner for that reason.
- The detailed routers of the macro units took far more memory than their
  cell counts suggest (16.9 GB for the next-fetch predictor, 14.6 GB for the
  I-cache), so ``make pnr`` keeps designs past 25,000 cells out of the flow at
  the same time. On a 24 GB machine two such routers and a third layout do not
  fit.
- The top's own logic between the units (43 flops and about a hundred gates at
  the reduced size) is timed in ``make synth`` and not laid out. A layout of it
  alone would be mostly the feedthrough wires between units (28,593 port bits).
- Unit-alone ``make synth TOP=...`` maps and links every unit, but misses its
  port budgets on combinational paths through the unit or a neighbour, because
  the two ends of such a budget come from different worst paths.
- Three changes made for timing move work between units: the sequencer now
  asks the patch unit to read in every cycle of a routine (``pram_run``) and
  holds the Q1 words itself, the micro-op cache forms the store's port state
  from the store's valid and ready bits, and the top masks the indirect
  table's stall in the restart window. None of them was reviewed from notes
  before its RTL. Their unit and top-level tests pass with the same cycle
  counts where they were compared.
- ``syn/budgets/cfe_patch.tcl`` and ``cfe_useq.tcl`` keep rows for the old
  ``pram_en`` ports, which match no port now. ``pram_run`` keeps a third of the
  cycle until the next ``make budgets``, and is driven from a flop.

Failing tests
-------------

- ``first_block_fills``: 12 of its 2,578 redirects meet a micro-op cache fill
  cycle, against the 20 the test asks for. Fills now wait while the lookup
  holds the tag port for the first block after a redirect, so they meet fewer
  redirects on this program. The case itself is still reached there and in the
  ``redirect_fill_*`` tests.
- ``long_routine_commit_held``: with rename held since reset, a ``COMMIT``
  written while the serializing CSR routine of the start-up code waits,
  partly written, in the micro-op queue stays pending for 2,000 STATUS polls
  (the run ends at cycle 6,643). The swap waits for rename to take a routine
  that the queue holds in part, as the interface notes state, so a boot or
  patch flow that polls ``PENDING`` before it lets rename run waits for ever.
  Flushing a routine that rename has not started and fetching its instruction
  again after the swap would remove the wait; it is not built.
- ``miss_burst_in_flight``: at most 7 L2 reads are in flight against the 8
  the test asks for. The design before this tree's changes also reaches 7
  under the current testbench, whose added state moves the random stream, and
  under the earlier testbench it reached 8 on the test's seed and 7 on 2 of the
  seeds 1001 to 1006 (``make seeds-miss_burst_in_flight``). The program does
  not bring 8 misses together on every stream, and no stronger program is
  written yet.
- ``commit_redirect`` on seed 102, which is not in the test list, ended with
  only 4 of 16 fence.i redirects meeting a pending commit on an earlier tree.
  This looks like a limit of that seed's stimulus.

No other test of the list failed in the coverage build of the local ``.ci/run``
on the current RTL.

Features not complete
---------------------

- Layout, above.
- The gate-level checks (``make gate-xstart``, ``make gate-test``) pass on
  synthesis netlists of the current RTL. No unit ran a laid-out netlist of the
  current RTL.
- ``make formal`` proves the micro-op queue, the FTQ, the instruction cache
  miss registers, the micro-op cache arrays and fill buffer, and the patch
  commit. The lookup side of the micro-op cache has no proof, and the front
  end's epoch age count is an assumption of the micro-op cache proof. The
  queue, FTQ and miss register proofs are bounded (7, 20 and 24 cycles). The
  return stack has no proof.

Weaknesses found
----------------

- A taken 32-bit jump at halfword 15 whose target is the start of the next
  window, inside its own upper half (``jal x0, .+2``), loses the instruction
  there when a flush rewinds fetch before anything of the next entry is
  written, or when the completing window raises a redirect that keeps the
  straddler. Both rules step the next entry on by the carried halfword without
  checking that the straddler's entry was not taken. This was found by reading
  the notes, and no test reaches it.
- A first block that falls through at the window end after a redirect reads
  the next window even when halfword 15 holds no straddler, which costs one
  instruction cache data read per such redirect.
- A micro-op cache fill waits from a flush that sends a first block until that
  block's P2 cycle has passed, so fills behind frequent mispredicts, or behind a
  first block that arrives late, are installed a few cycles later.
- A patch restart before the first block after a back-end redirect is taken
  ends that block's first-block handling. The rewind sends it again as an
  ordinary block, which costs 3 cycles on a micro-op cache hit and the extra
  window at a window end. It needs a patch commit written within about two
  cycles of a mispredict. Keeping the handling would need a kept restart
  address and a copy that follows P2 into an entry that fetch has not taken.
- On the micro-op cache path, a block cut by a missed jump whose routine and
  jump share the last stream group loses its rest to the flush and is fetched
  again after the routine, because the compaction stage holds that rest behind
  the routine.
- Each predictor table's training buffer has a third entry, about 900 flops at
  full size. Inside the restart window a full buffer does not take the port,
  and the FTQ holds its training reads while a buffer holds two writes. A
  buffer still full when the window closes takes the port once, behind the
  first block.
- The FTQ sends a kept missed return as a first block, and the lookup lets the
  block after a kept flush split once the kept head has drained. These two
  rules were added after the review of the multi-group head, to win back the
  micro-op cache path after a kept return, and were not reviewed from their
  notes before their RTL. Their first version hung fetch on
  ``latency_fifth_jump_uc`` and delivered a wrong path on
  ``redirects_patch_midflight``, which the second version mends.
- The first routine at a back-end redirect target is shown to rename at its
  first sequencer write, so rename may see it split over groups. Every other
  routine of up to 60 hidden micro-ops is shown whole.
- The claim offer in the cycle that takes a placeholder runs from the queue's
  take decision into the FTQ's claim flop. The full-size synthesis meets it,
  with the FTQ's worst end point at +232.4 ps (``make synth``).
- A missed return that starts a block predicted taken (a BTB or micro-BTB
  entry that aliases onto the block start) is cut, because the block's
  target is then the taken branch's, so nothing is handed on and the block is
  fetched again. So is a first return in the window that completes a straddler
  of the block before. Both cost cycles only, about 12 on the micro-op cache
  path and 17 on the instruction cache path after a redirect. The decode and
  micro-op cache unit benches reach both, and no target 2 test measures them.
- A redirect that leaves an entry not taken keeps the target of its P2 write.
  When P2 predicted a taken jump other than a return there, that target is the
  jump's and not the return stack top, so a missed return first in a refetch
  of the entry is handed on with it and costs a back-end mispredict.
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
  105 cycles from the COMMIT write to the swap were measured in the
  ``endless_commit_*`` tests (``make coverage``).
- The micro-op cache's S2 now raises a missed-jump redirect for a direct jump,
  call or return in a streamed block that the BTB does not hold. It was taken out
  once, because ``queue_fill_chain`` then held 56 micro-ops against 60 behind one
  of its 26 stalls. The trace found the cause outside the design: the redirect
  removed 111 back-end mispredicts, so the first, untrained lap of new code fell
  inside that stall, where each block costs a pre-decode missed-jump redirect
  (8 cycles) because training waits for commit. The test's bound assumed a
  trained path, and now stops at the first taken transfer that has not run
  before. No other ``queue_fill_*`` figure changed.
- A jump that never commits (a ``j .`` at a program's end reached on a wrong
  path) is redirected by S2 on every lap, 6 cycles apart, until the back end
  redirects. Pre-decode does the same at 8 cycles.
- A picked or waiting pre-decode or micro-op cache redirect now survives a patch
  restart and a P2 override of its own or a younger block. Before, such a
  redirect could be dropped after its instruction was delivered, so the back end
  could receive a wrong path without a mispredict. That case was found by
  reading the notes and never seen in a test. The ``drop_*`` tests met swaps
  within two cycles after a pre-decode redirect 9 to 26 times per run (on the
  RTL before the change) and no override that close, so the override case is
  reached only by the FTQ proof and the assertions.
- A back end may report a block on ``commit_i`` only once it has taken a
  micro-op of a younger block or sent a redirect that names the block. The
  earlier wording of the interface let a back end report a block whose missed
  return, or whose rest after a patch swap, was still to come under the same
  index. In testbench runs that reported that early, this freed the entry and
  skipped the return, restarted fetch 2 bytes early, or hung fetch. The FTQ
  now ignores a report of a block that delivery has not passed, and
  ``a_commit_behind_delivery`` fails on one that does not repeat the last
  report. A back end built to the earlier wording must change.
- The instruction cache's late data read has no directed unit case for a
  redirect in the late-read cycle or for a serial lookup beside a late read;
  only the unit's random traffic reaches them.
- A P0 read waits a cycle when the indirect table's training buffer is full,
  even when it reads the other bank. On the return stack and call tests this
  changes the run length by at most 0.4 % (``redirects_ras_wrong_path`` runs
  2.3 % shorter).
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
  patch unit, the instruction cache, the FTQ and the pre-decoder have a clock
  tree figure in the SDC.
