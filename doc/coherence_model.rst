Micro-op cache coherence models
===============================

The micro-op cache must stay a subset of the instruction cache by physical
line, and must never hold or deliver micro-ops from stale bytes, a stale
translation or an old microcode image. We model-checked these rules in Murphi
before writing the RTL. There are two models in ``model/``, both checked with
rumur by ``make model``:

- ``uc_messages.m`` holds the message protocol: I-cache lines, MSHRs, AXI
  responses, the ITLB and its walk, the fill buffer and the micro-op lines,
  with fence.i, sfence.vma, patch swaps, stores to code and page remaps. Every
  step is one message or event, in any interleaving.
- ``uc_pipeline.m`` holds the pipeline that reads this state and writes it
  later, one rule per clock cycle: tag lookup, data read and streaming, the
  I-cache and decode stages of the build path, the fill buffer and its write,
  back-invalidation, flash invalidation, the sequencer, the micro-op queue,
  back-end redirects and the patch commit with its drain, swap and rewind.

Each model carries a few constants that switch on a rule we adopted after a
counterexample (see `Counterexamples`_). Setting one to ``false`` replays the
trace.

Message model
-------------

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - virtual lines (windows)
     - 2, line ``v`` indexes I-cache set ``v``, and a block of window 0 can
       straddle into window 1
   * - physical lines
     - 2
   * - I-cache
     - 2 sets of 1 way
   * - MSHRs
     - 2, each with one AXI ID
   * - fill buffer
     - 1 entry of up to 2 source lines
   * - micro-op cache
     - one group per window
   * - contents versions
     - 0 to 1 (one store to physical line 0)
   * - translation versions
     - 0 to 1 (one remap of virtual line 0)
   * - epoch
     - modulo 2

Contents
~~~~~~~~

A fetch block asks for its window and, for a straddler, the next window. Each
window is translated by the ITLB (a miss starts the single walk, which reads the
page table when it starts), then looks up the I-cache. A miss joins an
allocating MSHR of the same line (a prefetch MSHR becomes a demand MSHR) or
takes a free MSHR, which reads memory at once, so the response carries the
oldest contents L2 could return. A miss of window 0 also prefetches line 1 when
its translation is known and the line is absent and not in flight. An AXI
response is either good or an error. A good response of an allocating MSHR
writes the victim way and raises back-invalidation for it. An error faults a
demand waiter and is dropped for a prefetch.

Delivered windows go through decode into the fill buffer and the fill is
written when it is alive, its epoch is current, every source line was installed
and its age is below the epoch modulus. A back-invalidation steps the epoch, as
the RTL does, and every window and fill counts the epoch steps since it left
the I-cache (its age, saturating at the modulus). fence.i flash-invalidates the
I-cache and the micro-op cache and turns MSHRs in flight into no-allocate
MSHRs. sfence.vma clears the ITLB, marks the walk stale and flashes the
micro-op cache. A patch swap flashes the micro-op cache and is followed later
by its fetch-side flush. A mispredict redirect flushes the fetch side. Stores
and remaps change memory and the page table at any time.

Pipeline model
--------------

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - size
   * - program
     - W0 once then W1 twice, forever (6 positions, two instructions per
       window); slot 1 of W0 is microcoded under both images, slot 1 of W1
       only under the new image (an encoding match added by the patch)
   * - micro-op cache
     - one set of 2 ways shared by W0 and W1, entry offset per group
   * - build path
     - I-cache stage, one decode stage of one instruction per cycle
   * - fill buffer
     - 1 entry
   * - sequencer
     - one held start, routines of 2 groups
   * - micro-op queue
     - 2 instructions
   * - patch images
     - 2 (generation modulo 2)
   * - epoch
     - modulo 4
   * - stalls
     - rename and I-cache stalls of at most 1 cycle in a row

Contents
~~~~~~~~

Each cycle the inputs are chosen freely: a back-end redirect (mispredict,
fence.i or sfence.vma, exception, resume), an I-cache event (miss stall or
back-invalidation of the line of W0 or W1), the APB commit write, and rename
ready. The FTQ presents one block per cycle. The tag lookup of a block hits
when a valid group of its window holds an instruction at its start offset. A
hit is streamed once the build path holds nothing older. The data read follows
in the next cycle and the stream write one cycle later. A miss goes through the
I-cache stage, where the window is stamped with the epoch, and then through
decode, which writes one instruction per cycle into the queue and into the fill
buffer. A microcoded instruction is a placeholder that sends a start to the
sequencer. The queue then takes only sequencer groups until the last one.

The patch commit follows the plan: the commit write sets pending, the
sequencer starts no routine while pending, the queue raises the boundary once
the sequencer is idle and no routine is partly written, the swap follows in
the next cycle (or in the cycle of a back-end redirect while pending), and the
FTQ raises FlushPatch one cycle after the swap and rewinds to the delivery
point.

Properties
----------

Both models check the following. A reference state that the design never
reads carries the truth: ghost bits mark a window or fill whose source line was
replaced, that saw a flash after its bytes left the I-cache, or that mixes two
images.

.. list-table::
   :header-rows: 1

   * - kind
     - property
     - model
   * - ownership
     - every valid micro-op line's source lines are installed with the same
       physical line and contents version
     - messages
   * - ownership
     - no valid group whose source line was replaced, at most one valid group
       per window
     - pipeline
   * - data
     - no I-cache line, micro-op line or delivered window holds contents older
       than the last fence.i or a translation older than the last sfence.vma,
       no ITLB entry older than the last sfence.vma
     - messages
   * - data
     - no valid group from before a flash invalidation or from another image
       than the active one
     - both
   * - order
     - every queue write is the next correct-path instruction, so nothing is
       lost or duplicated across redirects, swaps and rewinds
     - pipeline
   * - order
     - every instruction and every sequencer group written into the queue was
       translated under the image active after that cycle, and a routine's
       entry and body come from one image
     - pipeline
   * - deadlock
     - every waiter sits on a busy demand MSHR of its own line, and at most one
       allocating MSHR exists per line
     - messages
   * - deadlock
     - in cycles with no redirect, event, commit write or stall, the queue is
       written (or a swap happens) at least every 8 cycles, and a pending
       commit completes within 8 such cycles
     - pipeline

Deadlock in the pipeline model is a bounded-progress assertion, not a
temporal property. A redirect always clears a hang, so a reachability check
would pass a design that relies on one.

Results
-------

``make model`` generates each verifier with ``rumur --threads 2 --pack-state
off --deadlock-detection stuck``, compiles it with ``gcc -O2 -mcx16`` and
fails if a model reports an error or does not finish within 300 s. Times are
wall-clock times for two threads, as the verifier reports them. The whole
target took about 3 minutes on a loaded machine, including generation and
compilation.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time
     - result
   * - ``uc_messages``
     - 898,396
     - 7,608,518
     - 50 s
     - no error
   * - ``uc_pipeline``
     - 497,560
     - 11,188,224
     - 117 s
     - no error

The first message model (3 physical lines, stores and remaps on every line,
epoch modulo 4) explored 21 million states in 581 s. We cut it down to the
sizes above, which keep every collision the properties need.

Rules
-----

The plan is silent on the following points. The models pass with these
rules, and the specification takes them as written.

#. A back-invalidation of (set, way) kills every window read from that line
   that is still between the I-cache data read and the fill buffer (I-cache
   output, aligner, both decode stages), including a window read in the
   back-invalidation cycle. The window is still delivered but is not cached.
   Stepping the epoch at every back-invalidation also meets this rule, at the
   cost of dropping every fill in flight.
#. The fill buffer compares the epoch of every window it is built from. A
   straddler whose second window carries another epoch than the first is not
   written.
#. fence.i, sfence.vma and the patch swap drop the buffered fill, complete or
   not. The epoch check remains for windows still in flight.
#. A back-invalidation and a fill write in the same cycle that name the same
   line leave the group invalid.
#. A fill write wins over a tag lookup of its set, which repeats. A data read
   must return the group that its tag compare selected, so a fill write and a
   data read of one set never share a cycle. Either the write waits (the
   model holds the write and the tag lookup of that set for one cycle) or the
   read waits and its block compares the tags again after the write.
#. A lookup that hit streams its group even if a back-invalidation clears the
   group's valid bit in the lookup cycle. Only a fill write changes the data
   RAM, and the bytes behind the group are still the memory contents.
#. A fill finds its window's valid group and overwrites that way. Otherwise
   it takes a free way, or else the least recently written way. A block that
   reaches decode while the fill buffer holds another fill is delivered but
   not cached.
#. The queue takes no write from the boundary cycle through the swap cycle,
   and none in the FlushPatch cycle after it. The FTQ rewinds to the delivery
   point as it stands in the swap cycle.
#. A placeholder whose routine has not started does not count as a partly
   written routine, so the boundary may fall just before it.
#. Every fetch-side flush ends the queue's wait for the routine of a
   placeholder (the rewind point lies before the microcoded instruction, which
   is fetched and translated again) and drops a start held in the sequencer.
   The sequencer takes a start only in a cycle with no flush and no back-end
   redirect.
#. The trap-entry routine of an exception starts in the first cycle after
   the FlushBackend flush in which no commit is pending, so that flush does
   not discard it and it runs under one image.
#. A no-allocate MSHR takes no waiters, and a prefetch MSHR that gains a
   waiter becomes a demand MSHR (already in the plan, and checked here).
#. The RTL meets rule 1 by stepping the epoch at every back-invalidation. The
   epoch wraps, so a fill whose oldest window may have seen as many epoch steps
   as the epoch has values is dropped, whatever its epoch.

Counterexamples
---------------

Each trace below comes from the model with its rule switched off. The plan as
written fails rules 1 and 10, and the RTL's form of rule 1 needs rule 13.
Rules 2 and 3 close gaps that the plan covers only through timing or ordering,
and we keep them so that correctness does not rest on either.

Window in decode when its line is replaced (rule 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pipeline trace (``BinvKillsInFlight`` false):

#. Cycles 1 and 2: block W0 is looked up and misses.
#. Cycle 3: the I-cache reads W0's line at (set, way). In the same cycle a
   refill of another line writes its tag into (set, way) and raises binv. The
   binv matches no micro-op line and no buffered fill.
#. Cycles 4 and 5: W0 is decoded into the fill buffer, which records
   (set, way) as its source.
#. Cycle 6: the fill is written. The group's source now holds another line.

The message model finds the same gap in a longer form. A miss on line P0 is
in flight on MSHR 0 when sfence.vma flushes the fetch side (MSHR 0 stays
allocating because only fence.i clears that). The page is remapped to P1, a new
miss on MSHR 1 fills way 0 and its window goes to decode. MSHR 0 then returns
and replaces way 0, and the window reaches the fill buffer after the binv.

Fix: rule 1. The plan's form is a kill bit with the window's source lines in
each stage from the I-cache output to decode 2, compared against binv
(``BinvKillsInFlight``). The RTL steps the epoch at every binv instead
(``BinvStepsEpoch``), which the message model now checks together with rule 13.
The trace above replays with both constants false.

Tests:

- Micro-op cache unit testbench. Stimulus: send a fill group for window W
  sourced from (s, w) and raise binv (s, w) in the cycle the group arrives,
  and in separate runs one and two cycles before it (modelling the window in
  the decode stages, which the unit sees as a kill flag). Expected: no group
  of W is written, and the next lookup of W misses.
- Top-level testbench, small configuration. Stimulus: a loop whose body line
  L and a second line M map to one I-cache set of a one-way view (fill the
  other ways first), with the L2 model delaying M's response so that it
  lands 1 to 3 cycles after L's window leaves the I-cache. Expected: the
  subset assertion holds, the next iteration of L misses the micro-op cache,
  and the delivered stream matches the reference model.

Straddler windows with two epochs (rule 2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Message trace (``EpochEveryWindow`` false):

#. A block of window 0 straddles into window 1. Both miss, on MSHRs 0 and 1.
#. MSHR 1 returns first. Window 1 leaves the I-cache with epoch 0.
#. A patch swap flashes the micro-op cache (epoch 1).
#. MSHR 0 returns. Window 0 leaves with epoch 1.
#. The fill takes epoch 1 from its first window and is written, although
   window 1 left the I-cache before the swap.

The I-cache returns a block's window before its extra window, which closes
this in the RTL as planned. The rule removes the dependence on that order and
costs one comparator.

Tests:

- Micro-op cache unit testbench. Stimulus: a two-group fill of one window
  whose second group (the straddler's) carries epoch e while the first
  carries e + 1, and the reverse. Expected: no group is written.
- Top-level testbench. Stimulus: a 32-bit instruction at byte 30 of a window
  whose next line misses, with patch commits and sfence.vma issued in each
  cycle between the two windows' returns. Expected: the delivered stream
  matches the reference model and no micro-op carries the old generation
  after the swap.

Buffered fill across two flashes (rule 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Message trace (``FlashClearsFill`` false, epoch modulo 2):

#. Window 0 misses, is filled and goes to the fill buffer with epoch 0.
#. fence.i (epoch 1), then a second fence.i (epoch 0).
#. The fill is written with a matching epoch and a source line that the
   first fence.i invalidated.

With a 4-bit epoch the same trace needs 16 flashes while the fill waits. The
pipeline model, in which a complete fill is written in the next cycle or the
one after, passes without the rule. Rule 3 makes the fill buffer safe
whatever the epoch width and the write delay.

Test: micro-op cache unit testbench. Stimulus: a complete fill, with a
fence.i redirect, an sfence.vma redirect or patch_swap 0 to 5 cycles after it
arrives. Expected: no group is written when the flash comes up to its W1 cycle
(3 cycles after the fill), the next lookup of the window misses in every case,
and epoch_o has stepped once.

Window across a whole epoch cycle (rule 13)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Message trace (``EpochAgeBound`` false, epoch modulo 2):

#. A block of window 0 straddles into window 1. Both miss, on MSHRs 0 and 1.
#. MSHR 0 returns. Its binv steps the epoch to 1, and window 0 leaves the
   I-cache with epoch 1.
#. A patch swap flashes the micro-op cache (epoch 0).
#. MSHR 1 returns. Its binv steps the epoch back to 1, and window 1 leaves
   with epoch 1.
#. Both windows are decoded into one fill with epoch 1, which is current
   again, and the fill is written although window 0 left before the swap.

With the 4-bit epoch of the RTL the same trace needs 16 steps while a window
waits between the I-cache and the fill write, for example when rename holds
decode while prefetches and misses keep installing lines.

Fix: rule 13. The front end bounds the epoch steps since the oldest window in
the build path left the I-cache, and each fill buffer entry carries its own
count. An entry whose count reaches 16 is dropped.

Test: micro-op cache unit testbench. Stimulus: a block is sent to the
instruction cache and decode is held. The window's line is back-invalidated,
then 15 or more other lines, and the fill then arrives with the epoch of its
read. Runs with 16 and 32 back-invalidations expect no write and a miss on the
next lookup. Runs with none (a hit) and with 17 (the epoch check alone) are
the controls. Without the bound the runs with 16 and 32 wrote the stale fill.

Queue waits for a routine that was discarded (rule 10)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pipeline trace (``FlushClearsRoutineWait`` false):

#. Cycles 1 to 4: W0 misses, reaches decode, and slot 0 is written.
#. Cycle 5: decode writes the placeholder of slot 1 and the queue now takes
   only sequencer groups. The commit write sets pending in the same cycle, so
   the start waits in the sequencer.
#. Cycle 6: the sequencer is idle and no routine is partly written, so the
   queue raises the boundary.
#. Cycle 7: swap, generation 1.
#. Cycle 8: FlushPatch rewinds the FTQ to the delivery point (slot 1 of W0)
   and drops the held start.
#. Cycles 9 onward: W0 slot 1 is fetched and decoded again, but the queue
   still waits for sequencer groups of the old placeholder. Nothing is
   written again.

Fix: rule 10. The flush ends the queue's wait for the routine and the
refetched instruction is translated under the new image. Rule 9 states why the
boundary may fall there.

Tests:

- Micro-op queue in the micro-op cache unit testbench. Stimulus: write a group
  ending in a placeholder, raise commit_pending in the same cycle, keep
  seq_idle high, then pulse patch_swap and the FlushPatch flush. Expected:
  commit_boundary rises once, deliver_o points at the placeholder's
  instruction, and after the flush the queue accepts a new group for that
  instruction.
- Top-level testbench. Stimulus: a segment load (microcoded) in a loop, with
  the patch loader issuing COMMIT at every cycle offset relative to the
  placeholder's decode, on both the build path and the stream path. Expected:
  the commit completes within 64 cycles, every routine's micro-ops carry one
  generation, and every micro-op after the swap carries the new generation.

Limits
------

The models leave out the following. Each is a reduced size or a part of the
fetch side that does not write the coherence state.

- Messages: one way per I-cache set, two windows and two physical lines, one
  store and one remap, no AXI beat interleaving within a line (IDs interleave
  by step order), no ITLB permissions, faults, ASIDs or privilege (sfence.vma
  invalidates everything), no micro-op cache replacement, and the patch image
  itself (a swap is a flash only).
- Pipeline: a fixed program without taken branches out of a window, no
  predictor, P2 rule, override or pre-decode redirect, no carried end or
  straddler (the message model has the straddler), decode 1 and 2 merged and
  one instruction per cycle, the sequencer's Q0 to Q2 merged, rename taking
  whole instructions, no serializing stop, I-cache misses as a stall of one
  cycle, and no back-invalidation in a stall cycle.
- The data read and fill write collision of rule 5 is not reachable in the
  pipeline model, because a stream restarts only after the build path drains
  and a fill is written in the cycle after decode ends. The rule stays because
  the RTL can hold a fill longer.
- Deadlock is checked as bounded progress under quiet inputs (8 cycles), not
  as a fairness property.
