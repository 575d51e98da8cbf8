Design review
=============

The plan was reviewed before any design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could show.
A second reading of the plan added the last three rows. Each row gives the
failing case, its severity, the fix taken into the design, and the test or run
that covers it, by its name in ``make test``. A part marked "planned" is in the
test plan and not yet in the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The micro-BTB predicts taken at byte 12, the fetch side takes the block,
       and P2 overrides to not taken. Bytes 16 to 31 of the window are lost.
     - high
     - An override flushes the fetch side from its block on and rewinds the
       fetch pointer. No micro-op of a block is queued before its P2. A
       redirect that loses the arbitration is held.
     - ``override_after_redirect``, ``random_override_redirect``,
       ``redirects_override_redirect``; assertion ``a_p2_done`` in the queue
   * - A 32-bit instruction at byte 30 ends in the next window. Stream mode
       delivers it, misses on the next window at byte 0, and build mode decodes
       the upper halfword as an instruction.
     - high
     - The fetch side carries the end of the last delivered instruction into
       the next sequential block in both modes and across mode switches. Build
       mode returns to stream only with an empty aligner.
     - ``straddle_fast``, ``random_straddle``, ``redirects_straddle``,
       ``latency_straddler``
   * - Several fills of one window (a one-window loop right after a flash, or
       entries at byte 12 and byte 0) leave two groups that a lookup delivers
       twice.
     - high
     - Groups of one window never overlap, and a lookup selects exactly one
       group. A fill that overlaps a group or a buffered fill of its window
       replaces it or is dropped.
     - ``uc_one_window_fast``, ``random_uc_one_window``,
       ``redirects_uc_one_window``; assertions ``a_groups_disjoint`` and
       ``a_fill_no_overlap`` in the micro-op cache
   * - A 12-micro-op routine arrives 4 per cycle and never forms a whole
       instruction, so a queue that takes only whole instructions hangs.
     - high
     - The sequencer writes routines over several cycles with first and last
       flags. The commit boundary never falls inside a routine.
     - ``random_vector_seg``, ``random_patch_midflight``
   * - A linked return stack advances its allocation pointer on every push, so
       32 calls of a leaf inside depth 3 overwrite the callers' returns.
     - medium
     - A plain 32-entry circular stack with a checkpoint of the pointer and the
       top two values, and a P0 top that applies the calls and returns still in
       P1 and P2. Its wrong-path limit is written in the prediction notes.
     - ``ras_nested_leaf_fast``, ``random_ras_nested_leaf``,
       ``ras_overflow_fast``, ``random_ras_overflow``, ``redirects_ras_overflow``,
       ``unit-dirp``
   * - A miss in flight holds the old bytes of a line; fence.i marks it
       no-allocate; fetch misses again, waits on it and caches the old bytes as
       micro-ops. A waiter on a prefetch that gets an error hangs.
     - high
     - No-allocate MSHRs take no waiters. A prefetch that gains a waiter becomes
       a demand miss and reports its error. A fill needs every source line
       installed.
     - ``smc_slow_line``, ``fetch_error_prefetch``, ``random_fetch_error``,
       ``redirects_fetch_error``
   * - S-mode code on a page with U clear fills the micro-op cache; after sret
       to U mode with the same ASID a user jump hits and streams the kernel
       code without a page fault.
     - high
     - The privilege of the fill is part of the micro-op cache tag.
     - ``user_kernel_window_fast``, ``random_user_kernel_window``,
       ``redirects_user_kernel_window``
   * - A mispredict in an older entry wins the swap cycle of a pending commit,
       and the held swap rewinds to a discarded entry; or a trap-entry routine
       straddles the swap.
     - high
     - The swap happens in the back-end redirect's own cycle with no rewind, and
       the sequencer starts no routine while a commit is pending.
     - ``patch_redirect_sweep``
   * - The loop predictor's correct exit is a 2-bubble override and retrains
       the micro-BTB, so 47 micro-ops in 7 blocks fall from 6.7 to 4.3 per
       cycle.
     - high
     - The loop predictor marks the exit iteration ahead of time. Its overrides
       do not retrain the micro-BTB. The budget counts overrides.
     - ``rate_loop_alu``, ``rate_loop_hash``, ``rate_loop_matrix``
   * - A CAM hit that jumps to the patch RAM and back leaves dead Q0 cycles, so
       a patched entry costs 3 cycles.
     - high
     - In-place substitution by bank. The patch target keeps the address's low
       2 bits.
     - ``patch_cost``
   * - A microcoded first instruction on the instruction cache path reaches 13
       or 14 cycles after a redirect, and a straddler at byte 30 waits for the
       next block's FTQ write.
     - high
     - The sequencer starts from decode (now from the decode 2 registers, for
       timing) and from the micro-op cache data stage. The fetch side follows
       P0 after a redirect.
     - ``latency_loop``, ``latency_vector``, ``latency_straddler``,
       ``latency_patched``
   * - A one-word count loop for an 8-register load runs at half a micro-op per
       cycle because every jump leaves a dead Q0 cycle.
     - medium
     - A repeat count from an instruction field, expanded 4 per cycle in Q2.
     - ``routine_rate_vector``, ``routine_rate_patch``
   * - A window cached for ASID 2 holds an add at 0x1008. ASID 1 trains the BTB,
       which has no ASID, with a taken branch at 0x1008. Back in ASID 2 the
       block hits in stream mode and continues at the branch target, and
       nothing checks that the slot holds a branch.
     - high
     - On a micro-op cache hit the predicted-taken end slot must hold a control
       transfer, otherwise the micro-op cache raises a pre-decode redirect. The
       test back end issues mispredicts only for control transfers.
     - ``asid_stale_btb_fast``, ``random_asid_stale_btb``,
       ``redirects_asid_stale_btb``
   * - f ends at 0x100a and g starts at 0x1010 in the same window. With one
       group per window, f's and g's fills replace each other and both miss on
       every iteration.
     - high
     - Several groups per window with disjoint byte ranges, within the
       three-way limit. A fill evicts only the groups it overlaps, and a lookup
       selects the one group that holds the start offset.
     - ``shared_window_share``, ``random_shared_window``,
       ``redirects_shared_window``
   * - A patch adds one word after w1 of an aligned 8-word routine. The jumps
       out and back cost a dead cycle each and cut the 4-word groups short, so
       the routine takes 6 Q0 cycles instead of 2.
     - high
     - A CAM entry also holds the detour's length and return address, so Q0
       follows both jumps without dead cycles.
     - ``patch_cost`` (one word added after w0), ``patch_detour_w1`` (one word
       added after w1 of a two-word routine, because the ROM holds no 8-word
       routine)

Faults found later
------------------

These faults were found after the review by the tests, the coherence model, the
mutants and synthesis, not by a second review of the plan. Each changed the
design and has its test.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A window is read from a line that is then back-invalidated 16 times
       while decode is held. The 4-bit epoch matches again and the stale fill
       is written.
     - high
     - The front end bounds the epoch steps since the oldest window in the
       build path was read, and each buffered fill counts its own steps and
       dies at 16 (rule 13 of the message model).
     - directed cases in ``unit-uop_cache``; assertion ``a_no_worn_fill``
   * - ``uop_o.valid`` was gated by ``redirect_i.valid`` in the same cycle, a
       combinational round trip through the back end.
     - high
     - ``uop_o`` leaves an output register. The back end discards the group
       shown in its redirect cycle, and the queue does not count it as taken.
       The APB response and ``events_o`` also leave flops.
     - ``make synth`` reports no input-to-output path; every top-level test
   * - A trap delegated to S mode through ``medeleg`` or ``mideleg`` entered M
       mode, interrupts had no interrupt bit, and no routine wrote ``xtval`` or
       handled vectored ``xtvec``.
     - high
     - The exception redirect carries the target privilege, the full cause and
       the trap value. One trap-entry routine per privilege and cause, and
       ``mret`` and ``sret`` as the privileged architecture defines them.
     - ``unit-useq`` trap cases, ``random_trap_mret``, ``redirects_*``
   * - A walker answer to a request from before a reset arrives in the first
       cycle after it.
     - medium
     - The answer is dropped when no walk waits. The walker must answer or drop
       an old request before it accepts a new one.
     - ``reset_stale_walk_page_split``
   * - A window with a third control transfer mispredicts it on every pass, and
       the wrong paths it starts corrupt the return stack after overflow.
     - medium
     - A second BTB entry under the same tag holds a window's third and fourth
       branches.
     - ``shared_window_share``, ``ras_overflow_fast`` (bounded by a plain
       32-entry stack computed by the reference model)
   * - A fill that begins with a fused pair other than ``auipc`` + ``addi`` or
       ``auipc`` + ``jalr`` is never cached.
     - low
     - The fill carries the start of its first instruction, so any pair of the
       fixed list can head a group.
     - directed case in ``unit-uop_cache``
   * - The decoder clock stays gated through reset, so checks on it start from
       random state.
     - low
     - The decoder reports busy while in reset, so its clock runs.
     - ``unit_decode_seed9``, ``unit_decode_seed11``, ``unit_decode_seed22``
   * - The pre-decode carried end of an earlier pass is applied to a block of a
       later pass that starts in the same window.
     - high
     - The carried end applies only to the next FTQ entry.
     - ``redirects_rand_s3``
   * - A fill 15 epoch steps old moves to the write entry in a cycle with
       another step. The write entry neither adds that step nor ages while it
       waits, so the wrapped epoch matches and the fill is written.
     - high
     - The write entry takes the step of the hand-over cycle and counts every
       step while it waits.
     - ``uop_cache`` proof (``a_uc_no_stale_fill``), ``dir_fill_age`` in
       ``unit-uop_cache``
   * - A patch flush after a commit boundary that fell just before an
       unstarted routine's placeholder leaves the queue waiting for sequencer
       groups, so nothing is written again.
     - high
     - Every fetch-side flush ends the queue's wait for the routine and drops a
       held start (rule 10 of the pipeline model).
     - ``unit_uop_cache_routine_flush``
   * - Rename holds a group of the sequencer that is only the carry of a
       routine's end. Q1 moves into the empty Q2, and the group on offer
       changes while it is held.
     - high
     - An empty Q2 is refilled only when the offered group is taken.
     - ``commit_redirect_mix``, ``stall_bursts_detour_mix``; assertion
       ``a_hold`` in the sequencer
   * - The commit event of a patch swap reaches ``events_o`` a cycle later than
       the interface gives.
     - low
     - The event is taken from the swap itself and registered once at the top.
     - ``commit_redirect_swap_cycle``
   * - After an override, P0 looks up the next blocks of one window under one
       history, and the tagged tables index by window, so the blocks share one
       entry and a patterned branch is never learned.
     - medium
     - The block's start slot enters the tagged table row index.
     - ``branch_pattern_fast``
   * - The history push and the repair shared one fold shift, which put the
       four-branch walk of P2 in front of the tagged table index and every
       speculative update (-442 ps at full size).
     - medium
     - The push and the repair have shift paths of their own, and the return
       stack push is written a cycle after P2 with a read bypass.
     - ``make synth``; ``unit-dirp``, ``ras_overflow_fast``
   * - A block ends at its second conditional branch, a compressed one that the
       BTB learnt with its length unknown and stored as 32-bit, and falls
       through. The next block starts 4 bytes after the branch, inside the
       instruction behind it, and a fault micro-op is delivered.
     - high
     - Pre-decode hands each conditional branch's length to BTB training
       through the slot write-back and the FTQ. Pre-decode and the micro-op
       cache also redirect a not-taken block end of the wrong length to the
       right fall-through address.
     - ``cond_fall_redirects``, ``cond_fall_fence``, ``fence_mix_fill``,
       ``rvc_windows_*``, ``sweep_rvc_fall``, ``unit-dirp``, ``unit-decode``
   * - BTB training picks the lowest conditional branch that pre-decode found,
       even when the entry already holds it, so a second never-taken branch of
       a window with no block start before it is never learned.
     - low
     - Training picks the lowest pre-decode branch that the merged entry does
       not hold, from a held-slot mask built beside the insert chain.
     - ``unit-dirp`` (two-branch window)
   * - The loop predictor's P0 lookup and its training take the matching entry
       with the lowest index, so a block in front of two tracked loop branches
       of one window follows the later one.
     - low
     - Both take the entry with the lowest slot, from a slot order kept in
       registers.
     - ``unit-dirp`` (two loops in one window)
   * - A wrong path that returns twice and then calls overwrites the entry below
       the restored return stack top, and a return right behind its call sees
       the stack before the call at P0 and is overridden on every pass.
     - medium
     - The checkpoint holds the top two values, and P0 applies the calls and
       returns of the blocks in P1 and P2 to the top it reads.
     - ``unit-dirp`` (call kernel and directed wrong path),
       ``shared_window_share``
   * - A microcoded loop that fell into build mode never returned to stream.
       Each lookup met the fill of the same window on the tag port and missed,
       and a hit gave up after 24 cycles while the build path still held several
       iterations.
     - medium (performance)
     - A lookup of the set that a fill reads in its first write cycle takes the
       same read, and the drain wait counts 24 cycles without a delivery.
     - ``routine_rate_patch``, ``routine_rate_vector``

Review of the kept head and the early lookup
--------------------------------------------

The pre-decode redirect that keeps its block's head and the micro-op cache lookup
from the restart address changed the flush rules, so they were reviewed in the same
way, from the requirements and the design notes alone. The review found no fault
that a test could show. It found the notes silent or contradictory in the places
below, which are now written out as the RTL behaves.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The FTQ rewind sets the fetch pointer from the delivery point in every
       flush cycle, so a kept head and the group before it in decode would be
       delivered twice.
     - high as written
     - A flush that keeps moves the fetch pointer to the entry after the
       rewritten one and leaves the delivery point running (FTQ notes, Rewind).
     - ``kept_head_stalls``, ``kept_head_fast``
   * - The notes return the micro-op cache and queue to stream mode on any
       flush, while the keeping flush does not reach the queue.
     - medium
     - The keeping flush reaches neither the queue nor decode and leaves the mode
       to the drain check.
     - ``kept_head_stalls``
   * - The epoch age count restarts on every flush, but a keeping flush leaves
       the head in decode, so a fill from it could carry too small an age.
     - high as written
     - The count restarts only on a flush that empties decode, as the RTL does.
     - no directed test; the ``uop_cache`` proof takes the count as given
   * - The units cannot tell a keeping pre-decode flush from a full one by its
       source.
     - medium
     - The FTQ raises ``flush_keep_o`` with the entry and the last kept slot.
     - ``kept_head_detour``, ``redirects_kept_head``
   * - The notes describe the missed-return cut two ways.
     - low
     - The head ends before the return, ``pd_keep_o`` is set, and the FTQ
       fetches the entry again from the return.
     - ``kept_head_fast``
   * - A kept block is never checked again, so its slots get no write-back and
       its other branches miss BTB training.
     - low
     - Pre-decode pulses ``slot_wb_o`` with the kept head, for the slots up to
       the redirect slot.
     - ``unit-decode`` (kept head write-back check)
   * - The early lookup does not say what an exception does.
     - low
     - An exception restarts no prediction and starts no lookup.
     - ``redirects_kept_head``
