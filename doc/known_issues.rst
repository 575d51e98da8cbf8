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
     - segment load routine 7.1 micro-ops in 3.0 cycles, whole-register move
       4.9 in 2.3 cycles after the previous instruction, against 2.5 and 1.5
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
     - ``cfe_predecode``, ``cfe_ftq`` and ``cfe_useq`` pass (every net routed, no DRC, no
       negative setup or hold slack at WC and BC). The other units do not have
       a complete layout (``make pnr``, see below).
     - See Layout below.

Layout
~~~~~~

``make pnr`` lays out the units one by one at the reduced size, and the direction
predictor at full size, from one config and SDC. Two rounds of runs gave these
results. The figures are in the layout section of the synthesis notes.

- ``cfe_predecode``: pass, WC setup +166.9 and hold +92.1 ps, BC setup +846.5 and
  hold +13.5 ps.
- ``cfe_ftq``: pass, 22,147 cells, WC setup +20.9 and hold +62.6 ps, BC setup
  +534.4 and hold +12.2 ps.
- ``cfe_dirp`` at full size: setup misses by 11.9 ps at WC after global routing, on
  the outputs ``stall_o`` and ``p0_loop_exit_o``, which are combinational from
  ``p0_pc_i`` and get a third of the cycle under the port budgets. Detailed
  routing was stopped at 9.1 GB. The full design times these paths end to end
  with positive slack (``make synth``).
- ``cfe_useq``: pass, 26,225 cells, WC setup +35.1 and hold +20.0 ps, BC setup
  +563.2 and hold +10.4 ps.
- ``cfe_rasind`` (20,514 cells after synthesis): setup +597.0 and hold +15.0 ps
  after global routing. Its detailed routing was stopped to free memory for
  other runs.
- ``cfe_decode`` (44,010 cells) and ``cfe_icache`` (117,616) are over the
  40,000-cell limit at the reduced size. The flow's synthesis of
  ``cfe_uop_cache`` was stopped to free the machine, and ``cfe_nfp``,
  ``cfe_patch`` and ``cfe_uop_queue`` were not reached.
- The layouts ran on the design before the conditional branch length fix and
  the later prediction changes, the pre-decoder's on an earlier one still.

Failing tests
-------------

- ``queue_fill_chain`` (``make test``): after 300-cycle rename stalls on windows
  of one or two micro-ops the queue holds 15 to 16 micro-ops, against at least 57.
  Every such window takes one or two of the queue's 16 block records, so a write
  runs out of records long before the queue is full. With ``loop_alu`` the same
  test holds 58 or more. Fetch runs 2.00, 1.02 and 1.51 micro-ops per cycle on
  two-, one- and mixed-micro-op windows, one block per cycle.
- ``commit_redirect`` on seed 102, which is not in the test list, ends with
  only 4 of 16 fence.i redirects meeting a pending commit. The old and the
  fixed sequencer give the same counts, so this looks like a limit of that
  seed's stimulus.

No other test in ``make test`` or ``make coverage`` fails. A sweep of 2,254 runs
outside the test list (other seeds, stress options of the bus models and the back
end, and 150 new branch-heavy random programs) found no data corruption and no
hang other than the block-end length fault, which is fixed. Every case of that
fault passed with the fix alone (521 runs), before the later prediction changes
were merged.

Features not complete
---------------------

- Layout, above.
- ``make gate-test`` passes with each of the eleven unit netlists in the RTL of
  the other units (3,413 cycles, as the RTL), and ``make gate-xstart`` passes on
  the whole netlist. These netlists were synthesized from the design before the
  conditional branch length fix and the return stack, loop predictor and shared
  tag read changes, and have not been run again since. The earlier miss at cycle
  139 came from Verilator's blocking evaluation of the PDK's flop models, and
  nonblocking models of the sequential cells fix it without an RTL change. The
  whole netlist in one Verilator build does not fit in this machine's memory.
- ``make formal`` proves the micro-op queue, the FTQ, the instruction cache
  miss registers, the micro-op cache arrays and fill buffer, and the patch
  commit. The lookup side of the micro-op cache has no proof, and the front
  end's epoch age count is an assumption of the micro-op cache proof. The
  queue, FTQ and miss register proofs are bounded (7, 12 and 20 cycles).

Weaknesses found
----------------

- Target 2 is met with no margin: worst 9 of 9 cycles on a micro-op cache hit
  and 13 of 13 for a microcoded target on the instruction cache path. The
  instruction cache path gets only 1 to 28 samples per test. An override of
  the first block after a redirect still flushes it, and the second block
  after a back-end redirect waits for its P2, which costs about 0.4% on
  ``rate_loop_alu``.
- A predicted-taken block end whose instruction has the other length is not
  redirected, except a straddler at the window's end. Its only effect is a
  wrong return address pushed for a call, which the back end corrects. Training
  takes the length of a conditional end from pre-decode.
- In a redirect cycle, pre-decode offers a kept head only if decode takes it,
  so ``inst_valid_o`` depends on decode's registered ready in that cycle.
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
- The return stack checkpoints its top pointer and its top two entries. A wrong
  path that returns three times and then calls still corrupts an entry below
  the restored top. A return right behind two returns that are still in P1 and
  P2 is overridden at P2, and so is a return in the first block after a
  redirect, whose P0 runs before the stack is restored. The second checkpoint
  array adds about 20,700 cells to ``cfe_rasind`` at full size.
- On the ``redirects_*`` tests of ``call_heavy``, ``ras_nested_leaf`` and
  ``ras_overflow`` 110, 103 and 91 returns go to a wrong target, where a plain
  32-entry stack on the correct path gets 0, 0 and 19. The cause has not been
  traced.
- The instruction cache picks its victim with an LFSR, not pseudo-LRU, and a
  miss's window leaves only after the whole line has arrived.
- The reference model cannot see decode group boundaries, so it accepts an
  eligible pair fused or unfused.
- The 40 ps minimum delay on every input against a clock tree of 100 to 170 ps
  needs hold buffers on nearly every input bit in layout (4,736 in the
  pre-decoder, 24% of its area).
- ``make synth TOP=cfe_dirp`` and ``TOP=cfe_rasind`` stop on a Yosys assertion
  once two ``cfe_ram_1r1w`` instances of the unit are renamed to the same
  module, and ``TOP=cfe_loop_pred`` gives an empty netlist. The full-size
  ``make synth`` and the layout flow are not affected.
