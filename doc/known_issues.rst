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
     - segment load routine 7.1 micro-ops in 3.7 cycles, whole-register move
       4.9 in 2.9 cycles after the previous instruction, against 2.5 and 1.5
       (``make test``, ``routine_rate_*``)
     - The sequencer hands each routine out in ceil(n/4) consecutive cycles
       (``make unit-useq``, and 0 of 50 instances late in both tests). The
       queue keeps a routine hidden until its last micro-op is written, so
       that a flush can roll it back, and its output is 8 wide, so a
       9-micro-op routine reaches rename one cycle late. The first instances
       after a loop entry wait on fetch and raise the mean. The
       whole-register move took 2.0 cycles before the redirect latency work
       (kept head of a pre-decode redirect, early lookup) and 2.9 after it.
       The cause of that rise has not been found.
   * - Layout at the slow and fast corners
     - only ``cfe_predecode`` laid out: every net routed, no DRC, setup +166.9
       and hold +92.1 ps at WC, setup +846.5 and hold +13.5 ps at BC
       (``make pnr``)
     - The reduced-size wrapper synthesizes to 589,294 cells in the flow, so
       the units are laid out one by one at the reduced size. The direction
       predictor is 76,154 cells at that size, over the 40,000-cell limit of
       the target, and the other units were not reached in the time of the
       run. ``make pnr`` therefore fails.

Failing tests
-------------

- ``fence_mix_fill`` fails in ``make coverage`` (and in ``make test`` on seeds 1, 4,
  16 and 23, which are not in the list): after the compressed ``beqz`` at
  0x80002898 of ``redirect_fill`` falls through, the jump at 0x8000289a is not
  delivered and a fault micro-op for 0x8000289c is, so delivery leaves the
  correct path. This is data corruption. A trace of the FTQ shows the cause. The
  BTB learns conditional branches from pre-decode and from commit with their
  length unknown, and stores them as 32-bit. A block that ends at such a branch
  (its second conditional branch) and falls through makes the next block start
  4 bytes after the branch, inside the jump behind it, and nothing on the fetch
  side caught the 2-byte gap. The fault is older than the other entries here:
  the design before the tagged table index change passes these seeds, and the
  same design with only that change fails seed 4, because the new predictions
  end more blocks at such a branch. The test passed in every earlier run of the
  list. The fix is to carry each conditional branch's length from pre-decode
  into the BTB, or to end a block at a branch of unknown length only when it is
  predicted taken.

- ``make gate-test`` (outside CI): the gate-level smoke test on the
  reduced-size netlist delivers the wrong-path instruction behind the first
  direct jump that the predictors do not know (cycle 139 on ``loop_alu``,
  where the RTL of the same size passes in 3,410 cycles). Verilator could not
  build the whole netlist in the memory of this machine, so each unit is a
  library of its own. The decoder runs on the gated clock, and the cause,
  the netlist or an ordering race between the libraries, is not isolated.
- ``commit_redirect`` on seed 102, which is not in the test list, ends with
  only 4 of 16 fence.i redirects meeting a pending commit. The old and the
  fixed sequencer give the same counts, so this looks like a limit of that
  seed's stimulus.

No other test in ``make test`` or ``make coverage`` fails.

Features not complete
---------------------

- Layout and the gate-level test, above. The reset-from-X check of the
  netlist passes (``make gate-xstart``).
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
- A block whose head is kept on a pre-decode redirect is not checked again, so
  its slots get no write-back and its other branches miss BTB training until a
  later pass checks the block.
- In a redirect cycle, pre-decode offers a kept head only if decode takes it,
  so ``inst_valid_o`` depends on decode's registered ready in that cycle.
- Rows 21, 22 and 34 of the mutant table are proved equivalent rather than
  killed, each by a miter of the unit against its faulty copy from the same
  all-zero start (rows 22 and 34 at the small size). Row 22's proof takes
  about 28 minutes, so ``make mutants`` and the CI run are well over their
  half-hour aim.
- The single-instruction decoder gave one mutant row instead of two, because
  the draw script takes half of each draw from control lines and that file has
  none.
- Ageing a fill while it waits in the write entry is checked only by the
  micro-op cache proof and ``a_no_worn_fill``. A fill waits there for one
  cycle, and any epoch step in that cycle already fails the epoch check, so no
  stimulus shows that part alone.
- A sequencer group held by rename could grow when a 4-word group waited in
  Q1 (found by reading). The fix covers it, but no test reaches that case.
- The queue holds 16 block records, so a long run of windows with one or two
  micro-ops each keeps it below 64 entries. No test measures this.
- The FTQ relies on commits moving forward (a rule of the interface) and on
  pre-decode and micro-op cache redirects never naming a committed block (which
  the fetch side keeps). Its proof states both as constraints on its inputs, and
  a run with free inputs breaks the pointer order without them.
- The return stack checkpoints its top pointer and top entry only, so a wrong
  path that pops twice and pushes can corrupt the entry below the restored top.
  ``ras_overflow_fast`` stays within the count of a plain 32-entry stack.
- The loop predictor's P0 lookup takes the matching entry with the lowest
  entry index, not the lowest slot, so a block in front of two tracked loop
  branches of one window can follow the later one (found by reading, not seen
  in a test).
- ``shared_window`` runs at about 1.4 micro-ops per cycle, because a return
  right behind its call sees a stale return stack top at P0 and is overridden
  at P2 on every pass.
- The instruction cache picks its victim with an LFSR, not pseudo-LRU, and a
  miss's window leaves only after the whole line has arrived.
- The reference model cannot see decode group boundaries, so it accepts an
  eligible pair fused or unfused.
- In ``make synth`` the decode clock gate's enable latch ends with 0.0 ps, on a
  path from pre-decode through decode and the queue. The report was not read
  for time borrowing, so the margin of that path is not known.
- The 40 ps minimum delay on every input against a clock tree of 100 to 170 ps
  needs hold buffers on nearly every input bit in layout (4,736 in the
  pre-decoder, 24% of its area).
