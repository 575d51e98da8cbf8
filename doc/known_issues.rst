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
   * - Target 2, micro-op cache hit: at most 9 cycles from redirect to first
       micro-op
     - worst 10 on plain, straddler and microcoded targets and 13 on a
       patched target, mean 6.0 to 9.7 (``make test``, ``latency_*``)
     - The FTQ offers the first block after a redirect from P1, and the tags
       are compared a cycle after the block is accepted. A P2 override right
       after the redirect flushes the first block. Starting the lookup from
       the redirect target needs the back-end flush in the redirect's own
       cycle, which changes the flush contract of every fetch-side unit, and
       keeping an overridden block's micro-ops needs a partial flush. Neither
       has been attempted.
   * - Target 2, instruction cache hit: at most 13 cycles
     - worst 17 to 18 on plain targets and 16 on a microcoded target, mean
       10.0 to 13.3 (``make test``, ``latency_*``)
     - The causes above, and a pre-decode redirect on the target block runs the
       whole path again. Pre-decode and micro-op cache redirects now act from a
       register, for timing, which added one cycle to this path. The sequencer
       start now leaves from the decode 2 registers, which adds one cycle to a
       microcoded target on this path. The testbench groups these samples by
       the micro-op cache lookup, so an instruction cache miss can fall in this
       group.
   * - Count loops at 4 micro-ops per cycle
     - segment load routine 7.1 micro-ops in 3.6 cycles, whole-register move
       4.9 in 2.0 cycles after the previous instruction, against 2.5 and 1.5
       (``make test``, ``routine_rate_*``)
     - The sequencer hands each routine out in ceil(n/4) consecutive cycles
       (``make unit-useq``, 200 back-to-back routines). The queue keeps a
       routine hidden until its last micro-op is written, so that a flush can
       roll it back, and its output is 8 wide, so a 9-micro-op routine reaches
       rename one cycle late. The first instances after a loop entry wait on
       fetch and raise the mean.
   * - Timing at 3,125 ps, slow corner, full size
     - worst -442.2 ps, total -2,757,415 ps, 8,993 failing end points
       (``make synth``)
     - The return stack (-442.2 ps) and the global history (-340.6 ps) are
       written at the end of a path from the BTB read at P2 through the walk
       over a window's four branches, the direction predictor, the final
       prediction and the FTQ. The walk grew when a second BTB entry per window
       was added, and no fix of it has been tried. The micro-BTB update
       (-4.9 ps) lies on the same path, and the micro-op cache fill buffer
       (-34.4 ps) is reached from the FTQ through the queue's ready and decode.
       Two rounds of fixes so far took the design from -755.1 ps with 1,825
       input-to-output paths to the figure here with none, and every other unit
       passes.

Failing tests
-------------

No test in ``make test`` or ``make coverage`` fails.

Features not complete
---------------------

- The cover points for a mispredict, a fence.i and an sfence.vma while a patch
  commit is pending are hit only 2 to 4 times each, on two fixed seeds
  (``make coverage``), so a change of timing can lose them.
- ``make formal`` proves the micro-op queue, the FTQ and the instruction cache
  miss registers. The micro-op cache (no valid way names an invalidated line, no
  fill from an invalidated line) and the patch commit (no routine from two
  generations, swap only at a drained boundary) have no proof. They are checked
  in every top-level test by the bound assertions ``a_uc_subset_of_ic``,
  ``a_swap_at_boundary``, ``a_boundary_drained`` and ``a_one_generation``.
- ``make pnr`` and the gate-level checks have not been run.

Weaknesses found
----------------

- Four mutants survive their unit test (rows 20, 21, 22 and 34 of
  ``dv/mutants/mutants.tsv``, ``make mutants``). Each looks equivalent by
  reading, for the reason given in ``dv/mutants/known_survivors.txt``, but none
  has been proved equivalent with eqy, and the table's two waivers are already
  taken. Row 20 was killed by a test of the prediction side before the FTQ
  redirect was registered, and survives the merged design.
- The single-instruction decoder gave one mutant row instead of two, because
  the draw script takes half of each draw from control lines and that file has
  none.
- The queue holds 16 block records, so a long run of windows with one or two
  micro-ops each keeps it below 64 entries. No test measures this.
- The FTQ relies on commits moving forward (a rule of the interface) and on
  pre-decode and micro-op cache redirects never naming a committed block (which
  the fetch side keeps). Its proof states both as constraints on its inputs, and
  a run with free inputs breaks the pointer order without them.
- The return stack checkpoints its top pointer and top entry only, so a wrong
  path that pops twice and pushes can corrupt the entry below the restored top.
  ``ras_overflow_fast`` counts 13 returns to a wrong target against 19 for a
  plain 32-entry stack.
- ``shared_window`` runs at about 1.4 micro-ops per cycle, because a return
  right behind its call sees a stale return stack top at P0 and is overridden
  at P2 on every pass.
- The instruction cache picks its victim with an LFSR, not pseudo-LRU, and a
  miss's window leaves only after the whole line has arrived.
- The reference model cannot see decode group boundaries, so it accepts an
  eligible pair fused or unfused.
- The queue counterexample of the coherence model (rule 10) has no directed
  test of its own. The random queue test commits with the patch flush.
