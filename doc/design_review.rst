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
     - The carried end applies only to the next FTQ entry, and a block
       streamed from the micro-op cache drops it, so it never outlives a lap
       of the FTQ.
     - ``redirects_rand_s3``, ``carried_end_bursts``, ``carried_end_hold``,
       ``carry_after_stream`` in ``unit-decode``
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
   * - A fence.i, sfence.vma, resume or interrupt redirect names a call or return
       that has run. The FTQ rewrote its entry with no branch, so the repair
       replayed no push or pop, and every return of the frames below went to a
       wrong target (99, 90 and 84 wrong returns on the ``redirects_*`` runs of
       ``call_heavy``, ``ras_nested_leaf`` and ``ras_overflow``).
     - high
     - Such a redirect keeps the entry's call or return and its push or pop
       when fetch does not restart at it.
     - ``redirects_call_heavy``, ``redirects_ras_nested_leaf``,
       ``redirects_ras_overflow`` (every ``redirects_*`` and ``ras_*`` test
       fails above the plain-stack count)
   * - The back-end model injected interrupts right after calls and returns,
       although an interrupt names an instruction that has not run.
     - medium (testbench)
     - Interrupts are no longer injected after a transfer. Other injected
       redirects that name a transfer carry its kind and direction.
     - ``redirects_*``
   * - A predicted-taken block end whose instruction has the other length (a
       compressed call where the BTB holds a 32-bit one) pushed a wrong return
       address.
     - medium
     - Pre-decode and the micro-op cache redirect it with the block's own
       prediction and the real length, so the repair pushes the right address
       and the BTB learns the length.
     - ``end_length_swap_fast``, ``end_length_swap_random``, ``unit-decode``
       slot program (96 cases), ``unit-uop_cache`` taken end length
   * - Decode not ready in a pre-decode redirect cycle. Pre-decode offered the
       kept head only if decode took it, so ``inst_valid_o`` depended on
       ``inst_ready_i``.
     - low
     - The head is offered whatever the ready is and held until taken or
       flushed. ``pd_keep_o`` is set only if decode takes it in the redirect
       cycle.
     - ``unit-decode`` (held head), ``a_pd_hold`` and the hold assertions at the
       top level
   * - Windows of one or two micro-ops used up the queue's 16 block records and
       held it at 16 micro-ops behind a rename stall.
     - medium (performance)
     - Every queue entry keeps its own PC and predicted target, and the records
       are gone.
     - ``queue_fill_chain``, ``queue_fill_one``, ``queue_fill_two``,
       ``queue_fill_mixed``, ``queue_fill_loop``, queue unit test fill phases
   * - An override flush of the first block after a redirect also cleared the
       hold on the second block, so the second block's own override flushed the
       first again (17 cycles to the first micro-op on an instruction cache hit).
     - medium (target 2)
     - Until the first micro-op after a redirect is delivered, every block after
       the first waits for its P2.
     - ``latency_targets_ic``
   * - A first block fetched again after an override lost the early tag read of
       the micro-op cache.
     - low
     - The FTQ repeats the early read from the entry.
     - ``latency_targets_uc``, ``latency_targets_ic``
   * - A straddler whose completing window raises a pre-decode redirect for the
       next block is dropped by the full flush and fetched again (22 to 24
       cycles on an instruction cache hit).
     - medium (target 2)
     - The straddler is the kept head of that redirect (``pd_straddler_o``),
       and the redirected block is fetched again from its first instruction
       after the straddler.
     - ``latency_targets_ic`` (worst 14, known failure for another cause),
       ``unit-decode``
   * - The direction predictor's ``stall_o`` was combinational from ``p0_pc_i``
       and missed setup by 11.9 ps in its unit layout.
     - medium (timing)
     - A P0 read stalls on any full training buffer, tracked in the unit from
       its own pushes and drains.
     - ``a_block_when_full``, ``unit-dirp``, loop tests
   * - A flat third of the cycle on every unit port does not add up along the
       paths between units.
     - medium (timing)
     - Port budgets are taken from the boundary times of the full-size
       synthesis (``make budgets``), and the minimum input delay from the unit's
       own clock tree.
     - unit-alone ``make synth``, ``make pnr``
   * - The interface notes said that only sequencer micro-ops may be split
       across two output groups. A check in the back-end model showed that the
       two micro-ops of a cracked instruction are split too, in the queue before
       and after its rework.
     - low
     - The interface notes allow the split, as for routines.
     - none (the check was removed with the rule)
   * - The BTB sent the slot of each conditional branch to the direction
       predictor and took its direction back in the same P2 cycle, so one path
       crossed both units (233.5 ps short at WC in the direction predictor's
       layout).
     - medium (timing)
     - The direction predictor gives a direction for every slot from P2
       registers, and the BTB selects by slot.
     - ``unit-dirp`` and 20 top-level tests with logs equal to those before the
       change, ``make synth-units``, ``make pnr``
   * - The loop predictor's flush input loaded several flops whose setup slack at
       the fast corner was below their hold shortfall at the slow one, so hold
       repair could not buffer it.
     - medium (timing)
     - The flush is registered in the loop predictor and masks the hit flags.
       The one flop left still cannot be repaired (see the known issues).
     - ``unit-dirp``, ``make pnr``
   * - A patched routine of more than 60 micro-ops is shown to rename before its
       end, and a pre-decode redirect or a P2 override while the sequencer
       still writes it makes rename receive its first micro-ops again
       (``long_routine_120``, seed 461).
     - high (duplicated micro-ops)
     - The show counts the routine's instruction as delivered, and the queue
       and the sequencer keep the routine across a fetch-side flush until its
       last group is taken (see the review below).
     - ``long_routine_*``, ``unit_uop_cache_long_show``, sequencer unit scene
   * - Once a straddler kept with its completing window's redirect was handed
       over, its block was cached whole and streamed beside the cached start of
       the next block, whose missed jump only pre-decode checks. The back end
       then took a mispredict on every pass of such a loop (plain target 13
       cycles on ``latency_patched``, 87 mispredicts against 14).
     - medium
     - Such a straddler goes to decode as not installed, so its block is not
       cached.
     - ``latency_patched``, ``latency_vector``, decode testbench installed
       checks
   * - The patch RAM row input ``pram_row_i`` meets the macro's 50 ps hold only
       through chains of hold buffers, which cost 15.6 ps of setup at WC in the
       patch unit's layout.
     - medium (timing)
     - The patch unit forms each bank's row and read from its own CAM lookup,
       and the sequencer sends only its issue bit (see the review below).
     - ``make pnr PNR_DESIGNS=cfe_patch`` (third run, +10.35 ps after global
       routing)
   * - The direction predictor's ``stall_o`` was ``p0_req_i`` and its buffer
       flags, with 3 ps left for the gate between the two boundary times, and
       its flush came late from the top into a flop that hold repair could not
       buffer.
     - medium (timing)
     - The stall comes from registers and the top qualifies it with the P0
       request. The top registers the flush, and the loop predictor masks its
       hit flags with it directly (see the review below).
     - ``unit-dirp``, ``make synth-units``, ``make pnr PNR_DESIGNS=cfe_dirp``
   * - The indirect table's ``stall_o`` was combinational from its read address
       (``itt_fold_i`` and ``p0_pc_i``), 564.6 ps short at WC after global
       routing.
     - high (timing)
     - A P0 read stalls on a full training buffer whatever its bank. The unit
       follows the buffer from its pushes and drains, so ``stall_o`` comes from
       registers, and the top qualifies it with the P0 request.
     - ``unit-dirp``, ``ras_*``, ``make synth-units``
   * - The micro-op cache streamed past a direct jump, call or return that the
       BTB did not hold (the fifth branch of a window, a return after a
       straddler), so the back end took a mispredict on every lap
       (``missed_jump_fast``, 299 of 300 laps).
     - medium
     - Open. S2 of the micro-op cache was given a missed-jump redirect as
       pre-decode has (see the review below), which fixed these tests, but
       ``queue_fill_chain`` then held 56 micro-ops against 60 behind one
       stall, so the change was taken out again.
     - ``missed_jump_*``, ``missed_return_*`` (failing)
   * - A patch commit that became pending one cycle after an interrupt redirect
       swapped at a boundary, and the ``FlushPatch`` flush that followed cleared
       the queue's trap mode. The trap-entry routine was never taken and fetch
       stopped (``endless_commit_interrupt``, seed 593).
     - high (hang)
     - A fetch-side flush keeps the queue's trap mode, so the routine is taken
       once, of the new generation.
     - ``endless_commit_*``, ``unit_uop_cache_routine_flush`` scene 4
   * - ``port_shape_redirects`` saw 6 split instructions in the plain build and 3
       in the coverage build against its floor of 5, and failed CI.
     - low (test)
     - It runs three passes of ``rvc_windows``. Every counted floor was checked
       in both builds and on three more seeds, and three tests got denser
       stimulus.
     - ``port_shape_*``, ``sfence_page_split``, ``commit_redirect_*``
   * - The instruction cache's detailed placement found no site for 68 cells
       between its tag macros.
     - medium (layout)
     - Its macros are spaced as the direction predictor's. Not run yet.
     - ``make pnr PNR_DESIGNS=cfe_icache``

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

Review of the return stack buffer
---------------------------------

The return stack with a speculative buffer over a committed stack changed the
checkpoint and repair scheme, so its notes were reviewed before its RTL, from
the requirements, the interface notes and the changed prediction notes alone.
The reviewer worked wrong paths of calls and returns (three returns and a
call, a call and returns past the committed top), overflow of both stacks, a
redirect in P0, P1 and P2 of a call and of a return, a return in the first
block after a redirect, a return behind two returns in flight, nested
mispredicts, a commit meeting a repair, and reset, and found no fault in these.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A held redirect and a redirect on a block the FTQ does not hold meet in
       consecutive cycles, and the base pointer passes the allocation pointer.
     - medium
     - A restore takes the base pointer back to the restored allocation pointer
       when it is ahead, and a redirect without repair takes the allocation
       pointer after any restore in its cycle.
     - ``unit-dirp`` directed cases for both orders and random redirects without
       repair, ``a_buffer_bound``
   * - The notes did not give the cycle of the committed stack write against the
       base pointer move, nor the source of the committed return address.
     - low
     - Both act at the end of the commit cycle, and the address comes from the
       final entry's PC, end slot and length.
     - ``unit-dirp`` 90-deep recursion and deep random phases
   * - The notes did not say whether a commit takes its call from the P2
       prediction or from the rewritten entry.
     - low
     - From the rewritten entry in the training request.
     - ``unit-dirp`` repairs of call blocks with each replay kind

Review of the micro-op cache storage
------------------------------------

The narrow source line records and the stored micro-op form up to the output
lanes changed how the micro-op cache holds and moves its data, so the notes were
reviewed before the RTL in the same way. The reviewer worked straddlers (also
across pages), aliased set bits, a back-invalidation that hits a way in each
candidate set, a fill racing a back-invalidation of its own line, fills that fit
neither record, compaction with the PC and target rebuilt at the lanes, a taken
branch in mid-line and a mispredict in a fill cycle, and found no fault in these.
Three later changes were not reviewed again: five fields written as zero and
kept per block, the block context in the compaction, and S2 moving the packet
by whole lines.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A back-invalidation of an older group's line clears ways that the fill
       writes in the same cycle and leaves a broken group.
     - high
     - The fill's write sets its ways after the clear, and the collision table
       of the notes says so.
     - ``unit-uop_cache`` (``dir_binv_in_w1``, fails with the order reversed),
       ``a_uc_binv_clears``
   * - The notes did not order a flash against a fill write in the same cycle.
     - high as written
     - The write is suppressed, as the RTL already did, and the notes say so.
     - ``unit-uop_cache`` (``dir_flash_in_w1`` for fence.i, sfence.vma and a
       patch swap, ``dir_flash_buffered``), ``a_uc_no_stale_fill``
   * - The record rule held only while the micro-op cache index covers exactly
       the instruction cache set bits 4 to 0, which the reduced size breaks.
     - high at the reduced size
     - The rule is written for any index width, and the RTL takes that width
       from the configuration.
     - ``uop_cache`` proof at the reduced size
   * - The notes did not say which ways of a group get the records.
     - low
     - Every written way gets both records of its fill.
     - ``a_uc_binv_clears``, ``dir_binv_in_w1``
   * - A fused pair across a window edge would belong to no record.
     - low
     - None needed, because decode fuses only within one window. The notes say
       so.
     - ``dir_fused_head``, ``unit-decode``

Review of the micro-op queue entries
------------------------------------

Keeping the PC and predicted target in every queue entry, with banks as deep as
the queue in register-file macros, was reviewed from the notes before its RTL.
A later change that drives ``uop_o`` from the bank read registers through one
rotation, without the output register, was built before its review and reviewed
from the notes afterwards. The second review found no fault in a held group with
writes arriving, a write in the take cycle, an empty queue, a redirect while a
group is shown, the rotation at every head bank and across the ring wrap, reset,
or the sizes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Behind a rename stall nothing commits, so the 48-entry FTQ stops windows
       of one micro-op at 48 blocks, and a queue of 64 cannot fill with them.
     - low
     - The notes give the bound. Groups of two or more micro-ops fill the queue
       to 64, and the tests expect the smaller of 64 and what the next 40
       blocks hold.
     - queue unit test fill phases, ``queue_fill_one``, ``queue_fill_two``
   * - A fixed release threshold of 60 and a space limit of 64 hang the reduced
       size with its 16 entries.
     - high as written
     - Both come from the configuration, as the RTL already did.
     - ``make formal`` (queue cover), queue unit test
   * - Full and empty look the same when the ring is as large as the queue.
     - low
     - The pointers carry one bit above the ring index.
     - queue proof, ``a_no_overflow``
   * - A bank load could take stale rows written in the load cycle.
     - low
     - The banks read in the load cycle with write-first.
     - queue unit test, queue proof
   * - ``uop_ready_i`` reached the read addresses of the macros.
     - low
     - The read address comes from the head register, and the ready reaches only
       the read enables.
     - ``make synth-units SYNTH_UNITS=u_uop_queue``
   * - The two micro-ops of a cracked instruction can be split across output
       groups, against the interface notes.
     - high as written
     - The interface notes allow the split (see Faults found later).
     - none
   * - The notes did not say that the write-first copy and its flag load only
       in a read cycle and hold otherwise.
     - low
     - Held groups are checked lane by lane by the back-end model, which fails a
       group that changes while ``uop_ready_i`` is low.
     - every top-level test
   * - Lanes past the valid prefix are no longer zero.
     - low
     - The interface notes say that they have no meaning.
     - none
   * - A routine with more than 60 hidden micro-ops (12 at the reduced size) is
       shown early, and a fetch-side flush of its instruction after that would
       deliver the shown micro-ops twice. A patch routine can be that long.
     - high
     - The flush can occur (see Faults found later), and the routine is now
       kept across it.
     - ``long_routine_*``

Review of partial queue writes
------------------------------

The queue takes the leading lanes of a group that does not fit, keeps its ready
low, and counts the lanes written, so the source offers the same group until
the rest is written. This was reviewed from the notes before its RTL. The review
found no fault in the split arithmetic, a split with one free entry, the ring
wrap, a redirect or flush in the cycle after a split, the commit boundary after a
split, a split routine end, or reset. The queue proof found the last row.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A flush that keeps a pre-decode head leaves the micro-op cache group in
       place, but the interface table dropped it on every FTQ flush, so the rest
       of a split cache group and the first lanes of the next decoder group
       would be lost.
     - low (notes)
     - The table names the flush that keeps a head as the exception, and
       ``a_keep_holds_group`` checks it.
     - ``unit-uop_cache``, top-level tests
   * - A sequencer group with a placeholder, split by a write, would skip
       sequencer lanes if it were taken only at the routine's end.
     - low (notes)
     - The count leaves the placeholder out, the group is taken when its last
       real lane is written, and a placeholder-only group needs no free entry.
     - ``tb_uq_split``, sequencer stall runs, queue proof
   * - Lanes behind a serialize or fault micro-op in one write.
     - low (notes)
     - The queue writes a group only up to its first serializing or fault
       micro-op and takes the group with that lane.
     - queue unit random test, queue proof (``a_uq_nothing_after_stop``)
   * - A back-end redirect without a drop of the decoder group.
     - low (notes)
     - Every redirect is followed by a back-end FTQ flush that never keeps, and
       the queue writes in neither cycle. The notes say so.
     - ``tb_uq_split`` redirect scene
   * - A hit that stops waiting at the 24-cycle drain limit could go to stream
       mode while a decoder group is written only in part.
     - low (notes)
     - A timed-out hit goes to the instruction cache and the mode does not
       change.
     - queue proof
   * - The test notes expected 63 and 60 micro-ops for some fill shapes.
     - low (notes)
     - Every shape now expects 64.
     - ``unit-uop_cache`` fill phases
   * - ``fe_build_i`` falls while a decoder group is written in part, the queue
       goes to stream with lanes counted, and the cache group is written from
       the wrong lane.
     - high in the proof only, because the front end drains decode first
     - The queue stays in build until the partial write is done.
     - ``make formal`` (queue)

Review of the straddler hand-over
---------------------------------

A window that completes a straddler and raises a redirect for its own block
offers the straddler as the redirect's kept head. This was reviewed from the
notes before its RTL. The review found no fault in a missed return or jump after
the straddler, other wrong ends, a straddler that decode takes late or not at
all, an upper half that misses or faults, a redirect or override in the
hand-over cycle, or a micro-op cache hit on the refetch.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A block predicted to end at halfword 0, right after a straddler, starts
       after its own end, so its wrong-end redirect repeats and nothing after
       the straddler is delivered.
     - high
     - Pre-decode cuts such a block after its first instruction.
     - ``unit-decode`` (blocks that end before their first instruction)
   * - Keep on a redirect whose slot holds a straddler that is not in the head
       (a 32-bit instruction at halfword 15 predicted as 16-bit).
     - low (notes)
     - The notes say keep is low unless the instruction at the slot is in the
       head, except for a missed return, as the RTL did.
     - ``unit-decode`` length and straddling jump cases
   * - The redirects table said a pre-decode redirect acts as a mispredict,
       against the rewind from the delivery point.
     - low (notes)
     - The row is reworded.
     - none
   * - The kept entry of a straddler in entry 47 when the redirected entry is 0.
     - low (verification)
     - The wrap is explicit and asserted (``a_keep_idx_held``).
     - assertion only

Review of the in-place override
-------------------------------

A P2 override that changes only the target of a streamed first block was to
rewrite its FTQ entry without a flush, to meet target 2 on a micro-op cache hit.
The review found that the first block is in S1 or in its first S2 cycle at its
override, so the scheme as written never fired, and four gaps in the notes. The
scheme was then built with the review's fix (a hold flag set when a whole hit
leaves S1) and measured, and it was not kept. It kept 42 blocks on ``latency_targets_uc``.
Of the 1,093 first-block overrides that flushed before the change, 1,052 moved
the end slot, because the micro-BTB had missed the block, and such an override
must still flush. The worst case stayed at 10 cycles.

Review of the kept long routine
-------------------------------

A routine shown early now moves the delivery point past its instruction, and
while the queue's ``seq_keep_o`` is high a fetch-side flush leaves the routine
open in the queue and spares its stages in the sequencer. This was reviewed from
the notes before its RTL. The review found no fault in a pre-decode redirect, a
P2 override or a micro-op cache kill in the cycle after the show or in the last
write cycle, a back-end redirect or exception during the rest of the routine, a
pending patch commit, a show in stream or build mode, a part write at the show,
or the FTQ rewind to the next instruction.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The notes kept ``seq_keep_o`` high for a cycle after the routine's last
       write, so a flush then would keep the next, younger routine.
     - high as written
     - The RTL already lowers ``seq_keep_o`` in the cycle that takes the last
       group, and the notes now say so. Only stages with the tag of the oldest
       routine are kept, and ``a_keep_one_routine`` checks that it stays the
       shown one.
     - ``unit_uop_cache_long_show``, sequencer unit scene with a younger
       routine (a copy that ignores the tags fails it)
   * - When ``seq_keep_o`` falls after a back-end redirect was not stated.
     - low (notes)
     - It is low in the back-end flush cycle that follows the redirect.
     - ``long_routine_inject``, queue unit scene
   * - What rename sees after the show was not stated.
     - low (notes)
     - Later writes are visible at once, the last write repeats the same
       delivery point, and a shown trap-entry routine keeps but delivers
       nothing.
     - queue unit delivery checks
   * - A routine with no end word is stopped only by a back-end redirect once
       shown, and holds a pending patch commit until then.
     - low (notes)
     - The notes say so. Listed as a known issue.
     - none


Review of the registered predictor stall and flush
--------------------------------------------------

The direction predictor's stall now comes from its buffer state alone and the top
qualifies it with the P0 request, and the top registers the flush that the loop
predictor's hit flags see. This was reviewed from the notes before its RTL. The
review found no fault in the moved gate (both ends use the same request net), in
kill cycles, the exception wait, the reset sweep or a reset in mid-operation, and
found no combinational loop.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - After a flush with P0 stalled, an unmasked P1 flag could be kept and
       bring back a dropped block's loop hit, marking the exit an iteration
       early.
     - medium
     - None needed in the RTL, because the flag registers already load the
       masked flags. The notes say so, and two assertions check that both flags
       are clear after a flush.
     - ``unit-dirp``, 30 top-level tests with identical counts
   * - The mask on the P2 outputs put the top's flush on the P2 walk path.
     - low
     - The P2 outputs, the count update and the checkpoint take the unmasked
       flag, because P2 is empty while the flush is high (asserted).
     - ``unit-dirp``, ``make synth-units``
   * - No timing was given for the new flop in the top.
     - low
     - ``make synth-units`` gives +666.9 ps at its input at the slow corner.
       Hold and the fast corner are not timed, because the top's own logic is
       not laid out alone.
     - ``make synth-units``
   * - The notes did not say when a table counts as read.
     - low (notes)
     - A table reads only on ``p0_en`` and drains otherwise, and the tracked
       counts are asserted equal to the tables' own.
     - ``unit-dirp``
   * - The unit testbench had to drive the registered flush and qualify the
       stall itself.
     - low (verification)
     - Both benches drive the unit as the top does.
     - ``unit-dirp``
   * - The 3 ps left between the boundary times did not add up.
     - low (notes)
     - The notes say that the 60 ps clock uncertainty takes the rest.
     - none

Review of the patch RAM rows in the patch unit
----------------------------------------------

The patch unit now forms each bank's RAM row and read from its own CAM lookup,
and the sequencer sends only its issue bit. The review worked a hit and a miss
per bank in one group across the ROM and patch addresses, wrap-around, aligned and
unaligned masked block hits, a detour group, a Q0 stall with Q1 holding data, a
swap in the cycle of a read and a reset in mid-operation, and found no case where
a word, a read cycle or a micro-op changes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A CAM hit changes the group cut, so a per-bank read enable from the
       sequencer crossed the two units three times, like the row.
     - medium (timing)
     - The read enable is the sequencer's issue bit alone, and the patch unit
       gates each bank with its own hit or a patch address.
     - ``unit-useq``, ``patch_*``, ``make pnr PNR_DESIGNS=cfe_patch``
   * - A target whose low bits differ from the address's could read another
       bank.
     - low (notes)
     - None in the RTL, because the CAM takes those bits from the address. The
       notes say so.
     - ``unit-useq``, CAM bank assertion
   * - An APB access could disturb the rows held for Q1.
     - low (notes)
     - The notes state that each image has its own four macros.
     - ``unit-useq``, ``patch_mid``
   * - A held row could be read across a swap.
     - low (notes)
     - The notes state that a swap needs the sequencer idle or a redirect.
     - ``make formal`` patch commit proof, ``patch_mid``
   * - A patch without detour fields costs 3 cycles over the unpatched entry.
     - medium
     - Listed as a target 3 miss for such patches.
     - ``unit-useq`` patch cost line

Review of missed jumps in the micro-op cache
--------------------------------------------

S2 of the micro-op cache was to find a direct jump, call or return in the
streamed range that is not the block's predicted-taken end, raise a missed-jump
redirect and cut the block there. This was reviewed from the notes before its
RTL and built. It was taken out once after ``queue_fill_chain`` failed on it, and
put back when that failure was traced to the test's bound, which assumed a trained
path for a stall that met the first lap of new code. The review found the jump classification, the target sum, the history, loop and
return stack repair, the rewind for each cut, part writes that split a jump from
its link and the placeholders behind the cut correct.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A redirect that the FTQ has picked is dropped by a patch restart or a
       younger override in its pick or act cycle. If its instruction is
       already in the queue (a streamed jump, the instruction at a wrong end,
       a kept head), the rewind starts after it and the redirect is not raised
       again, so a wrong path reaches the back end.
     - high
     - The FTQ keeps a stored redirect through a patch restart and through an
       override of its own or a younger block (reviewed below). Holding the
       jump back in the micro-op cache was tried first and made
       ``latency_straddler`` miss (11 against 9).
     - ``missed_jump_patch``, ``drop_*``; the FTQ assertion on instructions
       delivered past a stored redirect
   * - The notes did not say when a split block's rest goes to the instruction
       cache.
     - low (notes)
     - It is raised from the head's first S2 cycle and held off by the
       redirect.
     - ``unit-uop_cache``, missed jump in a split head, cache ready and busy
   * - The interface lets the back end commit a block once its last delivered
       instruction arrives, and a return cut from the block is delivered later
       with the same FTQ index.
     - high
     - The commit rule now completes a block only once a younger block's
       micro-op was taken or a redirect named the block (reviewed below).
     - ``commit_asap_*``, ``early_commit_*``; ``a_commit_behind_delivery``
   * - No directed cases for a jump at halfword 15, two missed jumps in one
       block, or a missed jump ahead of a taken end that is not a branch.
     - low (verification)
     - Added.
     - ``unit-uop_cache``


Review of stored redirects kept through flushes
-----------------------------------------------

A picked or waiting pre-decode or micro-op cache redirect now survives a patch
restart and an override of its own or a younger block, and acts in the cycle of
that flush or the next. This was reviewed from the notes before its RTL. The
review found the override of the redirect's own block, an override of a younger
block in the pick cycle, a patch restart in the act cycle with a kept head, and a
back-end redirect in the pick and act cycles correct.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An override of an older block drops the stored redirect's entry, and P1
       writes a new block into the same index before the pick, so the stale
       redirect rewrites an unrelated block.
     - high
     - A waiting candidate is dropped in the cycle after the write pointer
       moved, before P1 can write its entry again, and a picked one in its act
       cycle.
     - FTQ proof, ``drop_mix_*``
   * - An older redirect arriving in a younger one's act cycle was dropped, and
       the refetch started past a delivered instruction of the older block.
     - high
     - Only an arrival that is not older than the acting redirect is dropped.
       An older one waits and acts next with a full flush.
     - FTQ proof, ``missed_jump_patch``
   * - A missed-return candidate lost its target read to a repair on the same
       port and was dropped.
     - medium
     - The candidate waits and the read is issued again in the next cycle.
     - ``missed_return_*``, ``commit_asap_ras_redirects``
   * - No bound on how long a stored redirect waits after the flush it
       survives, so the refetch could hand over instructions past it.
     - low (notes)
     - It acts in the flush cycle or the next, once its entry has passed P2,
       and an assertion checks that nothing past it is delivered in between.
     - FTQ assertion, ``drop_*``
   * - The interface and the prediction notes named different removal cases.
     - low (notes)
     - Every removal case is listed once in the interface notes.
     - none

Review of the commit rule
-------------------------

A block is now complete, and may be reported on ``commit_i``, only once the back
end has taken a micro-op of a younger block or sent a redirect that names the
block itself. The earlier wording allowed a report while a missed return cut from
the block, or the rest of a block after a patch swap, was still to come under the
same index. A testbench back end that reported at each instruction end showed a
skipped return and a fetch hang. This was reviewed from the notes before the
FTQ assertion was written. The review found no deadlock: at most the youngest
delivered block cannot be reported, and fence, trap and serializing redirects
name their own block.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A redirect on an older block made younger blocks complete, although their
       indices are reused by the new path, so a report freed an entry of the
       new path.
     - high
     - Only a redirect that names the block itself completes it. Dropped blocks
       are never reported.
     - ``a_commit_behind_delivery``, FTQ proof
   * - A report and the redirect that completes its block in the same cycle had
       no stated order.
     - low (notes)
     - Allowed, with a row in the table of requests that meet.
     - ``commit_asap_*``
   * - The trap-entry routine's index and a repeated report were not described.
     - low (notes)
     - It carries the trapping block's index and does not move the delivery
       point. Repeated reports are allowed until a younger micro-op arrives, and
       a report of a block the FTQ does not hold is ignored.
     - ``redirects_trap_mret``, ``commit_asap_ras_redirects``
   * - An interrupt taken with no next instruction delivered had no stated
       index.
     - low (notes)
     - It names the youngest delivered instruction with the next address as
       target, which completes that block.
     - ``redirects_*``
   * - A micro-op cache group waiting at a kept head could seem to overtake the
       head.
     - low (notes)
     - It is older by design, stated in the micro-op cache notes and checked by
       its assertions.
     - testbench stream-order check
   * - The notes promised that the rest of a cut block is the return with
       ``pred_taken`` set, which a refill error or changed code breaks.
     - low (notes)
     - They now say only that the rest of the block comes before any younger
       block.
     - none

Review of the late data read
----------------------------

A hit of the instruction cache whose data way was not read (a way mispredict or
a serial lookup) no longer replays. Its window enters the response queue as a
late entry, and the data RAM of the hit way is read in the same cycle, beside the
next lookup. This was reviewed from the notes after its RTL was built. The review
found no wrong data, lost or repeated window or hang in fills, probes, tag writes,
redirects, MSHR waiters, faults or a reset in mid-operation.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A second lookup in the same set issues beside the late read with the
       stale way and mispredicts again (4 data reads for 2 windows).
     - medium
     - A lookup in the late read's set waits one cycle and takes the corrected
       way, at no cycle cost.
     - ``unit-icache``, ``latency_targets_ic``
   * - The notes claimed at most one data read per window.
     - low (notes)
     - One when predicted or serial, two on a mispredict, and up to two in a
       cycle.
     - none
   * - The behaviour with the response queue full was not defined.
     - low (notes)
     - Free space is taken from the start of the cycle. A hit, fault or miss
       waits, and a mispredict replays once and then waits as a hit.
     - ``unit-icache`` random backpressure
   * - A redirect in the cycle of the mispredict was missing from the table of
       requests that meet.
     - low (notes)
     - No late read happens in that cycle. Added to the table, with an
       assertion and the late-entry flag in the reset list.
     - ``unit-icache`` random redirects
   * - Two windows in the same half still cost a cycle each, and a serial
       lookup was held although it reads no data.
     - low (notes)
     - The notes say so, and only a lookup that reads data in that half is held.
     - ``unit-icache``

Review of encoding-matched control transfers
--------------------------------------------

An encoding-matched ``jal``, ``jalr`` or branch at a predicted-taken block end
left as a placeholder while fetch went on at the predicted target. Pre-decode
now counts a matched instruction as no control transfer, which ends such a block
not taken with ``PdNoBranch``. This was reviewed from the notes before its RTL.
The review found no fault in a kept or held head, a seventh start, a matched
``c.j``, call or return, a fused ``auipc`` and ``jalr``, a straddler completed
for the block after it, a micro-op cache hit with a cached placeholder, or a
patch swap between pre-decode and decode.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A matched straddler whose routine jumps is trained taken again by the
       back end's mispredict, so every pass fetches the extra window, raises
       ``PdNoBranch``, flushes and fetches the block again from halfword 15.
     - medium
     - The matched straddler is the kept head of its own ``PdNoBranch``,
       without a prediction, so its block goes on at pc + 4 with no refetch.
     - ``unit-decode`` (matched straddlers predicted taken)
   * - A matched straddling ``jal`` is still reported in ``other_mask``, and
       a branch in ``cond_mask``, because the window is written back before
       the upper half arrives.
     - low (notes)
     - ``other_mask`` inserts nothing in the BTB. The branch case is a known
       limit in the pre-decode notes, and with the fix above a prediction of
       it costs a kept redirect and no refetch.
     - ``unit-decode`` slot write-back checks
   * - The notes did not say that the straddler match is off when its upper
       half faults, as decode treats a fault.
     - low (notes)
     - The match and the missed-jump check of a straddler are off when its
       completing window faults, and the notes say so.
     - ``unit-decode`` upper-half faults, not aimed at matched straddlers
   * - A redirect held through a patch restart could be taken as keeping a
       head that the restart's flush had already dropped.
     - low (notes)
     - The FTQ already ends the keeping of a redirect that waits through a
       patch restart or an override flush (``a_held_no_keep``,
       ``a_picked_no_keep``). The interface now states it.
     - ``missed_jump_patch``, ``drop_mix_swaps``

Review of a final end for the first block
-----------------------------------------

A scheme was proposed in which an override of the first block after a back-end
redirect no longer fetches the block again. The fetch side keeps its lookups and
takes the block's final end from the FTQ, and the micro-op cache's data stage
and pre-decode hold the block until then. It was reviewed from its notes before
its RTL, and the findings below were taken into the scheme. The scheme is not in
the design (see the target 2 rows of the known issues), so no test of this tree
covers the rows. The review found no fault in an override that moves the end
later with the lookup stage empty, a P2 stalled by a training write, a back-end
redirect in T+3 or T+4, a patch restart in T+2 or T+3, a non-branch straddler as
first block, or a full FTQ.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A redirect to a window whose cached group ends at a return at slot 9,
       with the micro-BTB missing the block, is split by S1 in T+2. The final
       end lies before the rest of the split, so the block was to be fetched
       again (11 cycles for a microcoded target, against 10 before).
     - medium
     - The rest of a split first block waits in S1 while S2 holds the head,
       and is sent with the final end when that end reaches it.
     - not in the design
   * - A first instruction handed on early, followed by an aliased P2 end at
       or inside it (a split block, or a fused pair at the start), led to a
       refetch from the delivery point with no end check, so the back end got
       a wrong path and no mispredict.
     - high
     - A fused pair waits like a branch, and S2 runs its end check on the
       final end.
     - not in the design
   * - A taken 32-bit end at halfword 15 was fetched again on the micro-op
       cache path too, where the group holds the whole instruction.
     - medium
     - Only a block sent to the instruction cache without the next window is
       fetched again.
     - not in the design
   * - The end register and the index compare of its users were not stated.
     - low
     - Only the P2 of the pending entry loads the register, and every user
       compares the entry index.
     - not in the design
   * - The refetch request had no place in the redirect order.
     - low (notes)
     - It acts as an override flush below the back end, a patch restart and a
       pre-decode redirect.
     - not in the design
   * - A take of the first block in its own P2 cycle was not covered.
     - low
     - It is pending with the final end already loaded.
     - not in the design

Review of the first-block refetch, the first block's extra window and the claimed routine
-----------------------------------------------------------------------------------------

Three fetch-side rules were changed to meet the redirect latency limits, and the
notes of the change were reviewed before its RTL by a reviewer who had only the
requirements, the interface notes and those notes. An override of the first block
after a back-end redirect now sends it again in the flush cycle, a first block that
falls through at the window end also asks for the next window, and a routine that
the queue waits for can be claimed so that a younger redirect's flush keeps it
(see the microarchitecture notes). Every finding below was taken into the design.
The review found no fault in a back-end redirect in +3 or +4, a claim meeting a
fence or a patch commit, a flush in the offer or accept cycle, two routines in one
group (given the first fix), a return cut behind a claimed routine, a full queue
with a partly written last group, a dropped or faulting extra window, or a page
crossing on it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A claim taken in the cycle that writes the claimed routine's last group
       stays valid after the instruction is delivered. A younger flush then
       keeps the next routine while fetch rewinds to the first one's end, so the
       second instruction is delivered twice.
     - high
     - A delivery clears the claim with priority over a new one. The queue
       drops its offer and the FTQ refuses a claim in every cycle with a
       delivery.
     - ``claim_pair_fast``, ``claim_pair_stalls``, ``claim_pair_heavy``,
       ``claim_pair_bursts``; assertions ``a_claim_after_delivery`` in the FTQ
       and ``a_claim_routine`` in the queue; the FTQ and queue proofs
   * - A pre-decode flush that keeps its head, while a claim is valid, was to
       rewind from the claim and send the queue back to lane 0 of a source group
       it still held, so that lanes were written twice.
     - high
     - A kept flush is outside every claim rule. It acts as before and the
       claim stays valid through it.
     - ``claim_kept_fast``, ``claim_kept_stalls``, ``claim_kept_bursts``
   * - A claimed jump forced into microcode by an encoding entry, at the taken
       end of its block and straddling halfword 15, was to rewind to the target
       plus 2 bytes.
     - high
     - The claim rewinds through the same logic as the delivery point, which
       goes to the next entry's own start after a taken end and skips the
       carried 2 bytes only for a sequential entry.
     - ``enc_jal_end_match``, ``enc_jal_end_stalls``; assertion
       ``a_claim_taken_end``; FTQ proof
   * - A patch swap in +3, which wins over the first block's override, leaves
       the tags read in +3 stale, and a refetch that acted later from them could
       stream a line of the old image.
     - high
     - The tags read in the first block's P2 cycle and the copy of its P2 block
       serve only an override flush that follows that P2 cycle with no flush
       in between. Any other override of the first block reads the tags again
       in its flush cycle, as before.
     - ``first_block_swaps``, ``first_block_swaps_random``,
       ``first_block_patch`` with ``+strict_stale``; assertion ``a_refetch_copy``
   * - A micro-op cache fill that takes the tag port in +3 moves the refetch's
       compare to +5 and its first micro-op to +10.
     - medium
     - A fill waits while the lookup holds the tag port for the first block
       after a flush, from the flush until the block's P2 cycle has passed,
       and in the redirect cycle its tag read is stopped at the arrays.
     - ``first_block_fills``, ``first_block_fills_random``,
       ``first_block_swaps_fence``, ``latency_override_uc``
   * - The 2 carried bytes of a straddler completed by the extra window could be
       skipped twice, once by the carried end and once by a rewind.
     - low
     - Pre-decode keeps the block's carried end through an extra window, and
       the rewind skips the bytes only when the next entry starts its window.
     - ``make unit-decode`` (extra windows of blocks not taken),
       ``latency_window_end_ic``, ``latency_window_end_plain_ic``
   * - The cycle figures of the notes disagreed by a cycle between sections.
     - low
     - The latency tests measure every path and kind.
     - ``latency_override_uc``, ``latency_override_ic``,
       ``latency_window_end_*``, ``latency_fifth_jump_uc``,
       ``latency_skipped_line_ic``

Review of the restart window, the late first block, multi-group heads and the early-shown routine
-------------------------------------------------------------------------------------------------

Four changes were made to meet the redirect latency limits whatever delays the
first block, and the notes of each were reviewed before its RTL by a reviewer
who had only the requirements, the interface notes and those notes. The
predictor tables keep their training writes off the port while the first block
after a restart passes P0 to P2, the first block after a flush stays the first
block until it is taken and its override takes the fast refetch whenever its P2
ends, a pre-decode redirect keeps its head over as many decode groups as it
spans, and the queue shows the routine at a redirect target at its first write
(see the microarchitecture notes). Every finding below was taken into the
design except where the fix column says otherwise. The review found no fault in
the traced cases of a stall in +1 to +4, a patch restart that holds P2, the
repeated training read, kills and patch restarts between the take and P2,
invalidations during a long wait, back-end, override and patch restart flushes
in each cycle of a multi-group head, missed returns at ranks 0 and 6, the
straddler cases, claims on a routine in an earlier head group, or faults,
interrupts and patch commits around an early-shown routine.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The FTQ is full and the back end mispredicts its youngest entry. With
       training held for the whole window, no entry is freed until +5, so the
       first block leaves P1 in +6, misses every limit, and its P2 falls
       outside the window.
     - medium
     - The window counts only cycles in which the pipeline advances, so a P1
       block waiting for a full FTQ keeps it open. Training is held only
       while a buffer already holds two writes, and never while P1 waits for
       a full FTQ.
     - FTQ proof (cover of a training read through a hold),
       ``latency_stall_*``, ``restart_training_*``
   * - Code whose every block is overridden keeps a window that overrides
       reopen high, so nothing trains and prediction slows by about a third.
     - low
     - Overrides open no window. An overridden first block is sent again
       from the FTQ and is not predicted again.
     - ``ras_deep_wrong_path_fast`` (cycle count as before), the ``loop_*``
       target 1 tests
   * - The prediction notes gave the stall's cost in terms that the late
       first block change makes untrue, and a window length that a reload
       makes longer.
     - low
     - The notes give the cost as cycles added to the first block's schedule.
     - notes
   * - A patch restart before the first block is taken ends its first-block
       handling, so the rewound block is fetched as an ordinary one, 3 cycles
       late on a micro-op cache hit and without the extra window.
     - low
     - Not built. Keeping the handling would need a kept restart address and a
       copy that follows P2 into an entry that fetch has not taken. It costs
       cycles only, after a patch commit written right after a mispredict, and
       is listed in the known issues.
     - ``first_block_patch``, ``first_block_swaps`` (correctness only)
   * - The first block's invariants had no assertion, and the refetch copy
       assertion was thought to encode the +3 and +4 schedule.
     - low
     - Assertions on the P2 flag, the first offer from P1, the wait and the
       tags found by every fast refetch. ``a_refetch_copy`` holds unchanged.
     - ``make unit-uop_cache`` (first blocks 0 to 3 cycles late with P2 held
       0 to 2 cycles), FTQ proof, ``latency_stall_*``
   * - A return covered by an encoding entry, first in its block, was thought
       to block the window with nothing offered and no redirect.
     - high
     - No change needed, because a matched start is no jump or transfer in the
       window's masks. The check found a predicted return end of the other
       length as a second case that offers nothing, which now raises its
       redirect at once.
     - ``make unit-decode`` (matched ``ret`` and ``c.jr ra`` first in a block),
       assertion ``a_blocked_raises``
   * - A flush that keeps a multi-group head lands in the cycle of a claimed
       routine's last write, which was thought to delay the write or drop a
       second routine's start.
     - medium
     - No change needed, because a keeping flush never reaches the queue,
       decode or the sequencer. The notes now say so.
     - ``latency_late_jump_ic``, ``head_kept_*``
   * - A head handed over ahead of a redirect without keep reaches the queue,
       and its conditional branches were never written back.
     - low
     - A redirecting window writes back the slots before its redirect in its
       first align cycle.
     - ``make unit-decode``, ``head_kept_*``
   * - On the micro-op cache path, a cut block whose routine and jump share the
       last stream group still loses its rest to the flush.
     - low
     - Not built, because the compaction stage holds the rest behind the
       routine. Listed in the known issues.
     - ``missed_jump_*`` (correctness only)
   * - The decode testbench rule that a kept head ends at the redirect slot
       fails on the straddler of the block before.
     - low
     - The rule allows the straddler with ``pd_straddler_o``.
     - ``make unit-decode``
   * - An exception redirect right after another redirect would leave the
       early-show flag set for the trap-entry routine in the notes as written.
     - low
     - An exception redirect clears the flag, as built. The notes say so.
     - queue proof, ``make unit-uop_cache``
   * - The notes did not say which write shows the routine, and a show at the
       placeholder's take could hang behind a pending patch commit.
     - low
     - The show is the routine's first sequencer write, and the rule is gated
       with the sequencer source.
     - queue assertions, ``latency_stall_uc``

Review of the handed-on first return
------------------------------------

A missed return that is the first instruction of a block predicted not taken
was cut like any missed return, so nothing of the block was handed on and the
whole block was fetched again. The change hands such a return on with the
block's target, which now carries the return stack top at the block start. Its
notes were reviewed before the RTL, from the requirements, the interface notes
and the changed notes alone. The reviewer worked a wrong hint, a back-end
redirect in the same and the next cycles, a patch restart with the return in
decode, a second handed-on return after a refetch, an override of a younger
block, a full FTQ and a full queue, chained first returns, a hint equal to the
return's own address, stack overflow, the block-closing rule at the port, a
return matched into microcode, a redirect in a fill cycle and BTB training, and
found no fault in these.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A back-end mispredict lands on a return whose block start the BTB does
       not hold. The block is predicted to fall through and the return, its
       first instruction, is cut, so the first micro-op comes 12 cycles after
       the redirect on a micro-op cache hit and 17 on an instruction cache hit,
       against 9 and 13 in target 2.
     - medium
     - Every not-taken block carries the return stack top at its start in its
       target. Pre-decode and the micro-op cache hand the return on as
       ``PdFirstReturn`` with that target, and the FTQ acts on it as on a
       missed jump, with no checkpoint read and a pop in the repair. A wrong
       target costs a back-end mispredict only.
     - ``make unit-dirp`` (restart at the reported target with a pop for every
       ``PdFirstReturn``, and the run fails without one),
       ``latency_return_uc``, ``latency_return_ic``
   * - A straddling first return (a 32-bit return at halfword 15) and a first
       return in a block predicted taken (a BTB or micro-BTB entry aliasing
       onto the block start) stay on the cut path and still take about 12 and
       17 cycles.
     - low
     - A straddling return is handed on where pre-decode already joins the two
       halves, and the FTQ keeps its straddler rules for it unchanged. Not
       built for a block predicted taken, whose target is then the taken
       branch's, so the return stays cut and costs cycles only.
     - ``make unit-decode`` and ``make unit-uop_cache`` (a straddling return
       that starts its block is handed on), none for the aliased block (cycles
       only)
   * - The value of the target was not defined exactly. When the micro-BTB
       predicts block E as a return that pops in P1 and P2 overrides E to not
       taken, a top read after the pop gives T0 instead of E's start top T1.
     - medium
     - P1 and P2 both send the top at the block start, the value that the
       block's checkpoint holds before its own and any younger block's update:
       P1 the top that the micro-BTB lookup used in P0, registered with the
       block, and P2 the stack top while the block is in P2.
     - ``make unit-dirp`` (the target of every not-taken block at P1 and at P2
       against the return stack model's top at the block start)

Review of the counted delivery, the routine tags and the handed-on first return
-------------------------------------------------------------------------------

Three schemes were reviewed from their notes after their RTL was built, by a
reviewer who read only the requirements and the notes: the FTQ counts a delivery
in a flush that keeps a head or a claimed routine by one rule in the delivery
point and the redirect unit, a routine begin takes a tag that no sequencer stage
with work holds, and a missed return that starts a block predicted not taken is
handed on with the return stack top that the block carries. The review found no
fault in a resume on the first block delivered after reset (in an ordinary, a
keeping and a claimed flush cycle), redirects before any delivery, an exception
reported before or after its resume, back-to-back redirects, a full FTQ, a kept
routine held by rename for hundreds of cycles behind repeated override flushes,
a pending patch commit, two keeping flushes in a row, an overflowed return
stack, a call in the block before, a P2 override of the block, a straddler
ahead of the return, a resume onto the return, a patch restart between pick and
act, or the reset sweep.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 32-bit ``jal x0, .+2`` at halfword 15 of window W is predicted taken,
       so the next entry starts at W+32, inside the jump's own upper half. The
       jump is written, the next window misses the instruction cache, and a P2
       override of a younger block flushes before anything of the next entry
       is written. The rewind sees an end byte past 32 and a next entry at the
       sequential window, and restarts at W+34, so the instruction at W+32 is
       never delivered. The kept straddler rule of a pre-decode redirect in the
       completing window skips the same halfword.
     - low
     - Step two bytes on only when the entry that holds the straddler is not
       taken. Not built, because it needs code that jumps into its own upper
       half. Listed as a known issue.
     - none
   * - The notes did not say what happens to a routine begin in the cycle of a
       keeping flush. A begin that loaded the context there would survive the
       flush as a younger routine, and its micro-ops would be delivered twice.
     - low (notes)
     - None needed in the RTL, which begins no routine but a trap entry in a
       flush cycle. The notes now say so.
     - ``make unit-useq`` (the kept routine scenes)
