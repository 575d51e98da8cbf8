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
     - worst 10 on plain and microcoded targets, 13 on a patched target, mean
       6.0 to 9.7 (``make test``, ``latency_*``)
     - The FTQ offers the first block after a redirect from P1, and the tags
       are compared a cycle after the block is accepted. A P2 override right
       after the redirect adds its flush. Reading the tags in the redirect cycle
       took one cycle off but broke two redirect tests, so it was taken out.
   * - Target 2, instruction cache hit: at most 13 cycles
     - worst 16 to 17 on plain targets, 37 on a microcoded and 21 on a patched
       target, mean 9.8 to 21 (``make test``, ``latency_*``)
     - A clean hit takes 9 cycles. The worst cases are a pre-decode redirect on
       the target block, which runs the whole path a second time, and a P2
       override right after the redirect.
   * - Count loops at 4 micro-ops per cycle (design review)
     - segment load 2.0, whole-register move 2.7 per cycle
       (``make test``, ``routine_rate_*``)
     - Not yet traced. The sequencer's unit test delivers a whole-register
       load of 8 registers as 9 micro-ops in 3 cycles.
   * - Timing at 3125 ps, slow corner
     - ``cfe_ftq`` -1,050 ps, ``cfe_decode`` -206 ps, ``cfe_dirp`` -111 ps
       (``make synth TOP=<unit>``, unit alone)
     - The micro-op cache redirect reaches the restart PC through the
       arbiter in one cycle, decode sends the sequencer start through compressed
       expansion and the entry lookup, and the loop predictor's exit output is
       computed in P0. Registering the redirect was tried and broke the
       prediction unit test, so it was taken out. The full-size design has not
       been timed, and the micro-op cache, queue, return stack and sequencer
       have not been synthesized alone.

Failing tests
-------------

No test in ``make test`` fails. These runs outside the list fail:

- ``unit-dirp`` with seed 8 shows two overrides at the exit block of its loop
  kernel, where the test allows none.
- ``tb_decode`` with seeds 9, 11 and 22 stops on ``a_hold_group`` before the
  first window. The assertion's own flops run on the gated decoder clock and
  keep their random initial value when that clock does not tick in reset.

Features not built
------------------

- ``make pnr``, ``make coverage`` and ``make formal`` have not been run, and
  full-size synthesis did not finish.
- The micro-op queue's entry array (14,016 bits) is built of flops, because it
  is written and read 8 wide. The layout flow refuses a flop array of that size
  unless the queue is split into banks of at most 4,096 bits.

Weaknesses found
----------------

- The BTB holds two branches per window, so code with three control transfers
  in one window mispredicts the third on every pass (``shared_window_share``
  runs at 0.45 micro-ops per cycle for that reason).
- After return-stack overflow with nested mispredicts, ``ras_overflow_fast``
  counts 27 returns predicted to a wrong target against 19 for a plain
  32-entry stack.
- The instruction cache picks its victim with an LFSR, not pseudo-LRU, and a
  miss's window leaves only after the whole line has arrived.
- The 4-bit micro-op cache epoch steps on every back-invalidation and can alias
  after 16 steps while a fill waits.
- A fill that begins with a fused pair other than ``auipc`` + ``addi`` or
  ``auipc`` + ``jalr`` is not cached.
- The reference model cannot see decode group boundaries, so it accepts an
  eligible pair fused or unfused.
- The testbench does not return stale AXI or walker responses in the first
  cycle after reset, and sends sfence.vma only for every address and ASID.
- Two instruction cache mutants are waived (``dv/mutants/mutants.tsv`` gives
  the reasons): one is equivalent, the other changes only the victim way.

Surviving mutants
-----------------

Eight of the 30 mutants survive their unit's test (``make mutants``). They are
listed with their reasons in ``dv/mutants/known_survivors.txt`` and need new
tests. Five are in the prediction side, whose unit test checks history repair
and ordering closely but prediction quality only through loose bounds. Three are
in the micro-op cache: a buffered fill that outlives a back-invalidation of its
source line (a coherence fault that the unit test's subset model does not see,
and the first counterexample of the coherence model), a front end that keeps
streaming after its own redirect, and a back-invalidation flag stuck high.
