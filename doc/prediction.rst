Prediction and fetch target queue
=================================

The prediction side runs ahead of fetch and writes one fetch block per cycle
into the fetch target queue (FTQ). It is built from four units and a few
helpers, all in ``rtl/pred``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cfe_nfp``
     - P0 to P2 pipeline, micro-BTB (``cfe_ubtb``), return stack top for P0,
       main BTB (``cfe_btb``) and the override request
   * - ``cfe_btb``
     - main BTB read and tag match, final block walk at P2, metadata and
       training
   * - ``cfe_dirp``
     - bimodal table, tagged tables, loop predictor (``cfe_loop_pred``),
       speculative global history (``cfe_ghist``), history checkpoints
   * - ``cfe_rasind``
     - return stack with checkpoints, indirect target table
   * - ``cfe_ftq``
     - 48 blocks, pointers, fetch rewind, commit and training
   * - ``cfe_ftq_redirect``
     - redirect arbiter, registered pre-decode redirect, rewrite of the
       redirected entry and the repair request
   * - ``cfe_ftq_pkg``
     - FTQ entry and rewrite types, queue age helpers
   * - ``cfe_pred_table``
     - banked single-port table with a training write buffer and the reset sweep
   * - ``cfe_pred_pkg``
     - predicted block, repair and training request types, history constants

Every table larger than 4,096 bits sits in ``cfe_ram_1p`` (through
``cfe_pred_table``) or ``cfe_ram_1r1w``. The FTQ keeps its per-entry fields in
flops, each array below 4,096 bits. The checkpoints and training metadata sit in
``cfe_ram_1r1w`` arrays indexed by FTQ entry, one per predictor.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - PC register, loop predictor lookup, micro-BTB lookup and next PC for the
       following cycle, return stack top for returns, table indices from the PC
       and the folded histories, RAM reads issued
   * - P1
     - RAM data returns, BTB tag match, FTQ entry written with the micro-BTB
       block, block offered to fetch when the FTQ holds nothing older to fetch
   * - P2
     - final block from the BTB, direction predictor, loop predictor, return
       stack and indirect table; FTQ entry rewritten, ``p2_done`` set,
       history, loop counts and return stack updated, checkpoints and metadata
       written

The pipeline moves as a whole. It stalls when the FTQ is full and P1 holds a
block while P2 is empty, when a table gives its port to a forced training write
(never while the restart window is high, see Tables and write buffers), and
for one cycle when a patch restart meets a pending override. When the FTQ is
full and both P1 and P2 hold a block, the P2 block still has to write the
youngest entry. The FTQ then drops the P0 and P1 blocks with ``override_o``, as
for an override but with no flush and no count in ``overrides``, and P0 predicts
the dropped block again behind the P2 block. The decision comes from flops, so
it adds no path from the redirect inputs to ``adv_o``.

When the final block differs from the micro-BTB block in end slot, direction,
kind, length or (if taken) target, P2 asks for an override. If the override
wins the arbiter, the P0 and P1 blocks are dropped, the write pointer goes back
to the entry after the P2 block, and P0 restarts at the P2 next address. This
costs two bubbles. The fetch side is flushed (source ``FlushOverride``) only if
the fetch pointer has passed the overridden entry, which includes the case where
fetch takes the block in the override cycle.

After a back-end redirect in cycle T, ``flush_o`` is high in T+1 and P0 runs the
new address in T+1. The new block is offered to fetch from P1 in T+2, before its
FTQ write has completed, and its ``p2_done`` bit is set at the end of T+3.

Until the first micro-op after the redirect is delivered, every later block is
offered only once its P2 has written its entry. An override of such a block then
rewrites an offer that fetch has not taken, and the first block is not flushed.
Only an override of the first block itself can flush it.

The first block is offered from P1 in the cycle P1 writes it, T+2 or later after
a stall or a full FTQ. The micro-op cache waits for it with an empty lookup stage
and takes it in that cycle, so the first block never waits in an entry and
``first_blk_o``, taken from P1, is the offered block. From that take until the
block's P2 has finished with no flush in between, ``first_p2_o`` is high. It is
a flop, set by the take from P1 and cleared by the next P2 write or by any flush
decision. In each cycle with ``first_p2_o`` the FTQ copies the P2 block,
and the micro-op cache reads the block's tags. When the P2 that finishes
overrides the block, the FTQ raises ``refetch_o`` in the flush cycle with the
copy on ``first_blk_o`` and moves the fetch pointer past the block. The micro-op
cache takes the block in that cycle against the tags read in the P2 cycle. On
the undisturbed schedule the take is in T+2, the P2 in T+3 and the flush in T+4.
A later take or a held P2 moves the flush by as many cycles.

An override of the first block that comes in the cycle of another flush, or
after one since the take (a patch restart holds P2 for one cycle and flushes),
rewinds to the first block's entry and raises ``first_valid_o`` again in the
flush cycle, with the entry's start on ``first_pc_o`` and the rewritten block on
``first_blk_o`` a cycle later, so the micro-op cache reads its tags a cycle
ahead as it did after the redirect. A patch restart before the take ends the
first-block handling, so its rewind offers the block from its entry once its P2
has written it, as a later block. No refetch happens while a routine is claimed.

We looked at offering the first block from P0 instead. P0 holds the new address
only in T+1, which is the flush cycle, and every fetch-side unit drops the work
it took in that cycle. An offer from P0 would therefore need either a flush that
is not registered or a fetch side that keeps a block taken in the flush cycle,
both of which change the interface contract. T+2 is the earliest cycle that
keeps the contract, so the offer stays at P1. The redirect budget (Cefalonia-IFU
architecture, "Redirect priority and latency") starts the tag lookup alongside
P0, so the P1 offer costs one cycle on both paths (at most 9 cycles on a
micro-op cache hit, 13 on an instruction cache hit). Each path has about three
cycles of slack there, which leaves about two. The first queue write is not
delayed, because ``p2_done`` (end of T+3) is set before any micro-op of the
block can reach the queue.

Block rules
-----------

A block starts at any halfword and ends at the first of:

- the end of its 32-byte window (``end_slot`` 15, kind ``BrNone``),
- the first branch predicted taken (jumps, calls and returns always are),
- the second conditional branch, predicted not taken.

A not-taken block that ends at its second conditional branch continues at the
fall-through address of that branch, which can lie inside the same window. This
is the only case where a not-taken block is not followed by the next window.
Such a block carries the branch in ``taken_kind`` (``BrCond``) and its length in
``taken_rvc`` with ``taken`` low.

Micro-BTB
---------

The micro-BTB has 64 fully associative entries in flops. An entry holds a
16-bit hash of the window address, the branch slot, kind, length, the
direction state of a conditional branch (below), a flag for a second conditional
branch that ends the block when not taken, and target bits 19 to 1. The upper
target bits are taken from the block, so a branch whose target leaves its 1 MiB
region is never stored and always costs an override.

A lookup considers the entries of the window at or after the start slot that
end a block (any unconditional entry, a conditional one that predicts taken or
which is flagged as second branch) and takes the one with the lowest slot.
A return takes the return stack top. A miss gives a fall-through block. When
the loop predictor marks the exit iteration of a loop branch, the conditional
entry at that slot is left out of the lookup and the block goes on to the next
entry or to the window end.

The mark comes late in P0 (after the loop predictor's tag match), so it is kept
off the select. The lookup finds the lowest and the next lowest entry without
the mark and forms the block and next PC of both. The mark can only remove the
lowest entry, so a 4-bit compare of its slot with the exit slot picks one of the
two at the end. ``p0_loop_reach`` is made per entry in the same way: the block
reaches the exit slot unless a matching entry lies below it.

The micro-BTB learns what P2 predicts, not the outcome, so that the two agree on
hot blocks. Every block that leaves P2 is written into the micro-BTB one cycle
later (the registered update keeps the final prediction off the lookup path).
The block's own end entry is written or refreshed. Entries of the window between
the block start and that end ended the block too early, so a conditional one is
trained not taken and any other is invalidated. A block in which the loop
predictor decided an exit is not written, so the back edge stays taken for the
next pass. Commit does not write the micro-BTB, because a corrected block
reaches it through P2 once the main tables have been trained. Replacement is
round robin.

The direction state of a conditional entry is kept in four fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Use
   * - ``ctr_q``
     - 2
     - hysteresis counter, moved one step toward each P2 direction
   * - ``alt_q``
     - 2
     - P2 direction changes in a row, cleared when the direction repeats
   * - ``last_q``
     - 1
     - latest P2 direction
   * - ``phase_q``
     - 1
     - direction given by the latest lookup (speculative)

With ``alt_q`` at 3 the entry is taken as alternating and predicts the opposite
of ``phase_q``, else it predicts ``ctr_q[1]``. Every lookup writes its direction
into ``phase_q`` of the conditional entries it passed or ended at. An override
drops the P0 and P1 lookups, so the registered update of an overridden block
puts the P2 direction back into ``phase_q``, and the lookup in that cycle sees it
through a bypass. A back-end or pre-decode redirect leaves ``phase_q`` as it is,
which can cost one override per alternating entry until it falls back in step.

Main BTB
--------

The BTB has ``btb_sets`` sets (1,024) of ``btb_ways`` ways (4), each way a
``cfe_pred_table`` of two banks. An entry is indexed by window address bits
[14:5], tagged by a 16-bit hash of the bits above, and holds up to two branches
of its window in slot order, each with slot, kind, length and a 47-bit target.

A window can use two entries of its set under the same tag. The first holds
the window's two lowest branches and the second, marked by its ``second`` bit,
the next two. P1 compares the tags of all ways and keeps the hit way of each
entry. P2 walks up to four branches at or after the start slot, the first
entry's and then the second's, and applies the block rules. The walk is built
for every outcome of the two conditional branches the direction predictor
reports, and their late directions select one, so the directions pass through
two multiplexers only. Bit 0 of a return or indirect target is zero in the walk,
as the return stack and the indirect table send it. A block that starts
past the window's second branch (the return point after two calls, for
example) is therefore predicted from the second entry.

The first entry's victim is the first empty way, else a rotating way that is
not the second entry's way. The second entry's victim is the first empty way
other than the first entry's, else the rotating way, stepped past the first
entry's way. Every configuration must have at least two ways.

A window's fifth and later branches are not kept. A missed jump, call or
return costs a redirect from pre-decode or, for a streamed block, from the
micro-op cache, a missed taken conditional branch costs a
back-end mispredict, and a missed not-taken conditional branch pushes no
history bit (prediction and repair agree on this, so the history stays exact).
We looked at entries keyed by slot, one branch per way. They would hold at most
4,096 branches in the same 4,096 entries instead of 8,192, halve the reach on
sparse code, and need P2 to sort the hits of four ways by slot. The second
entry spends a way only on windows with more than two branches, and the slot
order across the two entries is fixed by the split at training.

At commit, the entries read at prediction time (kept in the metadata RAM) are
merged with the block's outcome as one list of up to four branches in slot
order: the block's conditional branches, its end branch with the target if
taken, and the lowest conditional branch found by pre-decode (``slot_wb_i``)
that is not yet held, if the list has room. A slot that pre-decode reported as
holding no branch is removed. The list is split again into the first and
second entry, both are registered, and in the next cycle each is written (into
the write buffer of its way) only if it changed. A second entry that loses its
last branch is written invalid. The chained merge and the compare did not fit
in one cycle together.

The slots that count as held are taken from the entries read and the block's
own branches, not from the end of the insert chain, so the pre-decode pick runs
beside the chain. The two agree unless the list overflowed, and a full list
takes no pre-decode branch. A window with two never-taken conditional branches
and no block start between them learns the first on one pass and the second on
the next.

A conditional branch takes its length from pre-decode (``cond_rvc``) when
pre-decode checked the block, and otherwise keeps the length already stored,
so every branch is learned with its own length. A stored length can still be
wrong for a window that aliases another or whose code changed. Pre-decode and
the micro-op cache therefore compare the length of every block end with the
instruction there:

* a not-taken end of the wrong length is redirected to its real fall-through,
  with ``taken`` clear,
* a predicted-taken end of the wrong length is redirected with its own
  prediction (``taken``, kind and target) and the real length.

Both redirects keep the branch kind, so the rewritten entry trains the right
length. For a taken call the return stack repair pushes the address after the
real instruction, so a call never leaves a wrong return address on the stack.
The check covers every halfword of the window. In pre-decode a 32-bit
instruction at halfword 15 predicted as 16-bit is the exception, because it
needs the next window. It is cut as not taken at its own slot and checked
again as a straddler. The micro-op cache holds the whole straddler and
redirects it like any other taken end.

Direction predictor
-------------------

The bimodal table holds 8,192 two-bit counters as 1,024 rows of eight, one row
per window hash and one counter per halfword pair. It is swept to weakly not
taken.

The six tagged tables have ``tage_entries`` entries (1,024), stored as rows of two
entries, one for each conditional branch position of a block. An entry holds a
three-bit counter, an 8-bit tag and a two-bit useful counter. Table t uses a
history of the length below, with the row index and the tag formed as::

    index(t) = pc[5 +: R] ^ pc[5+R +: R] ^ fold_index(t) ^ t ^ (pc[4:1] << (R-4))    R = log2(rows) = 9
    tag(t)   = pc[5 +: 8] ^ pc[5+2R +: 8] ^ fold_tag1(t) ^ (fold_tag2(t) << 1)

The block's start slot (``pc[4:1]``) enters the index because P0 does not see
the history bits of the blocks in P1 and P2. After an override or a redirect the
next three blocks are looked up under the same history, and without the slot
the blocks of one window would share one entry. On ``branch_pattern_fast`` (two
branches on a pattern of period 5 in one window) the shared entry gave 689
mispredicts after 20,000 instructions, and the slot brings this down to 1.

.. list-table::
   :header-rows: 1

   * - Table
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - History bits
     - 5
     - 10
     - 22
     - 48
     - 110
     - 256

The lengths scale with ``tage_max_hist`` (256ths: 5, 10, 22, 48, 110, 256). The
provider is the longest table whose tag matches, the alternate the next one or
the bimodal counter. At commit the provider counter moves toward the outcome,
its useful counter moves when provider and alternate disagreed, and a wrong
prediction allocates one entry in the shortest longer table whose useful counter
is zero (counter weak in the outcome direction). When there is none, the useful
counters of the longer tables are decremented. A row is written only if it
changed.

Loop predictor
~~~~~~~~~~~~~~

Eight entries in flops, each tagged by window and slot, hold a trip count
(taken outcomes before the exit), a two-bit confidence, a committed count and a
speculative count. An entry is allocated at commit for a conditional branch
that fell through, either after a back-end mispredict or after an override that
turned the micro-BTB's taken prediction of that branch into not taken (FTQ flag
``exit_override`` with the slot in ``exit_slot``). The second case catches loops
whose exit the tagged tables already predict. A confident victim is not replaced
but loses one step of confidence, so a trained loop survives the first few
candidates that meet it. A committed exit whose count equals the trip count raises the
confidence, any other sets a new trip count and clears it. A taken outcome that
would carry the committed count past 1,023 drops the entry. With full confidence
the loop predictor decides the branch at P2 (not taken when the speculative
count equals the trip count).

A kill or an override drops the blocks in P0 and P1, and a kill drops the P2
block as well. The loop predictor keeps its P1 and P2 hit flags in that cycle and
masks them in the next, with ``flush_i`` (registered in the top). The flag
registers load the masked flags in that cycle whether the pipeline moves or not.
No block moves into P1 or P2 in the flush cycle, and a P2 block that leaves in it
clears its flag as it leaves, so the masked flags equal flags cleared in the
flush cycle. P2 is empty while ``flush_i`` is high, so only the P0 exit
estimates and the flag registers take the masked flags.

The slots of the block's conditional branches are known only late in P2, from
the BTB's final walk. The direction predictor therefore gives each branch
position a direction for every one of the 16 slots, with the bimodal counter of
that slot's pair and the loop predictor's decision where a confident entry sits
at that slot. The walk selects each branch's direction by its slot. The slots
still reach the direction predictor, where they update the speculative loop
counts when the block fires.

P0 looks the loop predictor up ahead of the micro-BTB select. The estimate is
the speculative count corrected for the blocks in P1 and P2 that hold the loop
branch (``p0_loop_reach``): each adds one iteration, and a marked exit among
them starts the count again from zero. When a confident entry's estimate equals
the trip count, P0 raises the exit mark, the micro-BTB passes over the loop
branch, and P2 agrees with the fall-through, so a correctly predicted exit costs
no override. Every entry forms its own estimate and compares it with its trip
count from registers alone, so the P0 tag match only selects a ready exit flag
and the entry's slot. The mark then adds the loop tag match, the first-match
select and the late select of the micro-BTB (above) to the next-PC path. The
speculative counts are updated at P2 and checkpointed per block.

A window can hold two tracked loop branches. Among the matching entries, P0
takes the one with the lowest slot at or after the block start, which is the
first loop branch the block reaches, and training at commit takes the same
entry. The slot order of the entries is compared from registers, so the
first-match select is an AND-OR of the tag matches as before. Equal slots fall
back to the lower entry index.

Global history and checkpoints
------------------------------

The global history is a 512-bit circular buffer with a pointer to the newest
bit. Each conditional branch of a block, up to and including its end, pushes one
bit at P2 (the direction used for the block). The buffer is long enough for 256
history bits plus two bits for each of the 48 entries and the pipeline.

Each tagged table keeps three folded histories: the index fold of R bits and two
tag folds of 8 and 7 bits. With h[0] the newest bit, bit j of a fold of width W
over a history of length L is the XOR of all h[i] with i < L and i mod W = j.
The folds are kept incrementally (rotate left by one, insert the new bit, remove
h[L-1] at position L mod W) for up to two bits per cycle. The indirect table
uses the index fold of table 2.

At P2 every predictor writes a checkpoint of its speculative state before the
block into the entry of that block:

- history: pointer and the 18 folds,
- loop predictor: all speculative counts, and the entry and slot the block hit,
- return stack: allocation pointer, depth, the top two values and the buffer
  indices of the top three entries (below).

Repair
~~~~~~

Every redirect that rewrites an entry (back end or pre-decode) sends a repair
request in its cycle. The predictors read the checkpoint of that entry and in
the next cycle restore it and replay the block up to the redirecting instruction:

- one 0 bit for each conditional branch of the block before that instruction,
- the actual direction of the instruction if it is a conditional branch,
- a push of the return address for a call, a pop for a return,
- for the loop entry of the block, a reset if its branch lies before the
  instruction, or the actual outcome if it is the instruction.

The lookup in the repair cycle sees the repaired folds through a bypass. A
patch restart leaves prediction untouched and needs no repair. An override
needs no repair because history, loop counts and return stack are updated only
at P2, in order, with the final prediction. The history and folds
after a repair therefore equal those of a predictor that never left the correct
path, and so do the loop counts, except that an entry allocated at commit starts
its speculative count at zero while younger blocks of its loop may be in
flight. The rewritten entry
keeps the same branch list, so a later redirect of the same entry replays the
same way.

Return stack and indirect targets
---------------------------------

The return stack is kept in two parts. A committed stack of 32 entries
(``ras_entries``) holds the return addresses of committed calls, indexed by
call depth modulo 32 like a plain circular stack. A speculative buffer of 64
entries holds the return addresses of calls that have passed P2 and not yet
committed. Each buffer entry also holds the index of the entry below it, so
the predicted path's stack is a linked list that starts at its top, runs
through buffer entries and continues in the committed stack once it reaches a
committed call.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Use
   * - committed stack
     - 32 x 47
     - return address bits 47:1 of committed calls, written at commit
   * - buffer value
     - 64 x 47
     - return address of a call that has passed P2
   * - buffer link
     - 64 x 6
     - index of the entry below, written with the value
   * - allocation pointer
     - 7
     - next buffer entry to write, with a wrap bit
   * - base pointer
     - 7
     - oldest buffer entry whose call has not committed, with a wrap bit
   * - depth
     - 5
     - entries on the predicted path, modulo 32
   * - top window
     - 3 x 54
     - value, buffer index and live bit of the top three entries

Buffer entries from the base pointer up to the allocation pointer are live. A
call at P2 writes its return address and the index of the current top into the
entry at the allocation pointer and advances that pointer, so a push never
overwrites a live entry. A return at P2 pops the top. An entry counts as live
only if its live bit is set and its index lies between the two pointers. The
link of a live entry E is followed only if it lies between the base pointer
and E, because a link that fails this test names a slot that has been
committed or allocated again since E was written. In both cases the entry
below is a committed call, and its value is read from the committed stack at
its depth. A push on top of a committed entry stores its own index as the
link, which always fails the test.

The top window holds the top three entries in registers, and the P0 and P2
reads take their values from it. A push shifts the window down. A pop shifts it up and
refills the third entry from the entry below it, which takes two chained reads
of the buffer (link, then value) or one read of the committed stack, all from
registers. The P2 push and pop only select among the three next states. The
buffer write of a push is made one cycle later from a register, so the P2 walk
does not drive the write enables of 64 entries. The entry it writes is the top,
and the refill only reads entries two or more pushes older. A push also clears
the live bit of any window entry that holds the index it allocates.

Every block commit sets the base pointer to the allocation pointer in the
block's checkpoint, plus one for a call, and a committed call writes its return
address into the committed stack at the depth in its checkpoint. The call flag
and the return address (from the PC, end slot and length) are those of the final
FTQ entry in the training request, after any rewrite, so a block whose call was
cut off by a redirect neither moves the base pointer past it nor writes it. The
commit acts in the cycle after the training read of the FTQ entry, during the
reset sweep too, and the committed stack write and the base pointer move take
effect together at the end of that cycle. A copy of the depth and the allocation
pointer sits in a third checkpoint array that only this read uses. The base
pointer only moves forward (the wrap bits decide the direction), which matters
after the redirect described next.

A back-end redirect on a block the FTQ does not hold sets the base pointer to
the allocation pointer, after any restore that acts in the same cycle. The
buffer entries of the dropped blocks are then free, the window values stay as a
hint, and entries below the window are read from the committed stack. Commits
of older blocks that are still being trained do not move the base pointer back.
Such a redirect can be followed by the repair of a committed block that has not
been trained yet, whose allocation pointer lies below the base pointer. A
restore therefore takes the base pointer back to the restored allocation
pointer when it lies ahead of it. The entries in between belong to dropped
blocks and are free.

Sizes
~~~~~

Every block in the FTQ pushes at most once, and a buffer entry stays live until
its block commits, so at most 48 entries (``ftq_entries``) are live at any time.
The buffer has the next power of two, 64 entries, and it cannot overflow. An
assertion checks that a push never finds 64 live entries. The committed stack
keeps the architectural 32 entries. A return whose call lies more than 32
committed levels deep gets whatever the committed stack holds at that depth,
as it would from a plain 32-entry stack on the correct path.

P0 read
~~~~~~~

The blocks in P1 and P2 have not reached the stack when P0 reads it for a
return. P0 therefore applies the calls and returns that the micro-BTB gave
those blocks, first the P2 block and then the P1 block, to the window values
``ras_top``, ``ras_below`` and ``ras_third`` (t0, t1, t2 below). A call adds its
own return address (a1 for the call in P1, a2 for the call in P2).

.. list-table::
   :header-rows: 1

   * - P2 block
     - P1 block: none
     - P1 block: call
     - P1 block: return
   * - none
     - t0
     - a1
     - t1
   * - call
     - a2
     - a1
     - t0
   * - return
     - t1
     - a1
     - t2

When P2 changes a call or return of the micro-BTB, the override drops the P0
block, so these micro-BTB operations are exact for every P0 block that stays.
All inputs come from pipeline registers and the window, so the P2 walk does not
reach the P0 top.

Checkpoint and repair
~~~~~~~~~~~~~~~~~~~~~

At P2 each block checkpoints the stack before it. Because no live entry is
overwritten, the pointers and indices restore the whole stack, and the values
are stored only where a read of the arrays would be too late.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reason
   * - top value
     - 47
     - top for the P0 block in the repair cycle, and the target of a cut
       return, which the FTQ reads
   * - second value
     - 47
     - top for the P0 block in the repair cycle when the replay pops
   * - indices of the top three entries
     - 3 x 6
     - window after the restore, links of later pushes and refills
   * - live bits of the top three entries
     - 3
     - tell buffer entries from committed ones, whose index is stale
   * - depth
     - 5
     - committed stack index of entries that have left the buffer
   * - allocation pointer
     - 7
     - frees the entries of the wrong path, and sets the base pointer at commit

The fields sit in two arrays of 48 entries, 66 bits (top value, depth,
allocation pointer, first index and live bit) read by repairs and by the FTQ,
and 61 bits read by repairs only. Both stay below 4,096 bits and in flops. The
third array holds depth and allocation pointer again (12 bits) for the commit.

A repair reads the checkpoint in its cycle and acts in the next, which is also
the cycle in which P0 runs the first block after the redirect. In that cycle
the P0 top comes straight from the read data: the return address of the
replayed call, the second value if the replay pops, else the top value. At the
end of the cycle the pointers, the depth and the window are loaded from the
checkpoint with the replay applied. The window entries that the checkpoint
holds no value for are read from the buffer or the committed stack by their
index, with the same refill logic as a pop. A replayed call writes the buffer
entry at the checkpoint's allocation pointer. A wrong path's pushes all went to
entries at or above that pointer, so every live entry below the restored top is
unchanged, and the restored stack equals the stack of the correct path at the
redirected block, for any wrong path that fits in the FTQ. Nested redirects
restore older checkpoints the same way.

We looked at copying the whole 32-entry stack into every checkpoint, which
would need 72,192 bits of RAM and a 1,504-bit restore. Copying the top two
values, as before, left entries further down exposed to the wrong path's
pushes. The buffer costs 3,392 bits of flops, and the three checkpoint arrays
6,672 bits.

Before this scheme most wrong returns on the ``redirects_*`` tests came from a
different cause. A fence.i, sfence.vma, resume or interrupt redirect that names
a call or return rewrote the entry with no branch, so the repair replayed no
push or pop although the instruction had run. On ``ras_nested_leaf`` a resume
named the call at 0x800000d4, the stack lost its return address 0x800000d8, and
the return at 0x800000a8 and the three returns below it all mispredicted. The
FTQ now keeps such a call or return (see Redirects). The table gives the
returns to a wrong target with seed 23 (``redirects_*``) and the test seeds.

.. list-table::
   :header-rows: 1

   * - Test
     - Before
     - Now
     - Plain 32-entry stack on the correct path
   * - ``redirects_call_heavy``
     - 99
     - 0
     - 0
   * - ``redirects_ras_nested_leaf``
     - 90
     - 0
     - 0
   * - ``redirects_ras_overflow``
     - 84
     - 19
     - 19
   * - ``ras_overflow_fast``
     - 16
     - 19
     - 19
   * - ``ras_nested_leaf_fast``, ``ras_wrong_path_fast``,
       ``ras_wrong_path_random``, ``random_call_heavy``
     - 0
     - 0
     - 0

Known limits:

- a return whose call lies more than 32 committed levels deep mispredicts, as
  with a plain stack,
- after a back-end redirect on a block the FTQ does not hold, only the window
  keeps the old top three values, and deeper entries come from the committed
  stack.

The indirect target table has 512 entries (a ``cfe_pred_table``), each with a
valid bit, a 10-bit tag, a two-bit confidence and a 47-bit target. Index and tag
hash the window address, the block's start slot and the history fold. The start
slot keeps apart calls that end different blocks of one window under the same
history (two calls in a row, for example), which would otherwise take each
other's targets on every pass. A hit replaces the BTB target of
an indirect jump or a call at P2; on a miss the BTB target is used. At commit a
mispredicted target lowers the confidence of a hit entry or, without confidence
or hit, writes the new target; a correct hit raises the confidence.

Fetch target queue
------------------

The FTQ holds 48 entries between three pointers, each with a wrap bit:

.. list-table::
   :header-rows: 1

   * - Pointer
     - Meaning
   * - write
     - next entry P1 writes; steps back on an override and on a rewrite
   * - fetch
     - next entry offered on ``fetch_valid_o``; rewinds on every flush
   * - commit
     - oldest entry; moves after the entry's training request
   * - train
     - next entry whose metadata is read for training

An entry holds the start PC, end slot, direction, kind, length, target, the
conditional branch list, the slots found by pre-decode, and flags for a
corrected entry, a back-end mispredict, a slot with no branch and an exit
override. When the fetch
pointer equals the write pointer, the block in P1 is offered directly.

The target of a block predicted not taken is the return stack top at the block
start, the value that the block's checkpoint holds, so that a missed return
first in the block can be handed on with it. P1 sends the top that the
micro-BTB lookup used in P0, registered with the block, and the mux sits after
the P1 flops. P2 sends the stack top while the block is in P2 (the stack moves
when a block leaves P2). The choice is made for every walk of the BTB before the
directions select one, so it adds nothing behind the late directions, and the
override compare and the micro-BTB update keep the walk's own target (a
not-taken conditional end keeps its branch target for the micro-BTB). The FTQ
writes the P2 target of every block. A redirect that leaves an entry not
taken does not write the target, so the entry keeps its P2 value. That value
is the jump target when P2 predicted a taken jump other than a return, and a
stack that overflowed gives an old value, so the field is only a hint. A wrong
hint costs a back-end mispredict, because the return's micro-op carries exactly
the target the FTQ restarts at.

An offered block stays offered until fetch takes it or a flush comes. Its
contents stay the same, except that an override of that block before fetch has
taken it replaces the offer with the final block and raises no flush. The fetch
side must use the block of the cycle it takes it in.

Redirects
~~~~~~~~~

At most one redirect acts per cycle, in the order back end, patch restart,
pre-decode, P2 override. The patch restart is the patch swap at a commit
boundary. The top forms it from flops (a pending commit and the registered
boundary), because a swap in a back-end redirect cycle is covered by that
redirect, and this keeps ``redirect_i`` off the FTQ's pipeline advance.

.. list-table::
   :header-rows: 1

   * - Redirect
     - Action
   * - back end, mispredict
     - entry ends at the instruction with the actual direction, kind and
       target; write and fetch pointers go behind it; delivery point reset to
       the next entry's start; repair; prediction restarts at the target if
       taken, else at the instruction address plus 2 or 4
   * - back end, fence.i, sfence.vma, resume
     - as above, with the named instruction's outcome (``taken``,
       ``br_kind``) in the entry and the repair, and prediction restarting at
       the given target whatever ``taken`` is. The entry is not marked
       corrected or mispredicted. A call or return that ends the entry at the
       named slot is kept, with its push or pop, when the target is not the
       instruction's own address (the instruction has run), also when
       ``br_kind`` is ``BrNone``
   * - back end, exception
     - entry ends at the instruction; prediction and fetch stay idle until the
       next back-end redirect of another kind; a call or return at the named
       slot is kept under the same rule as for a resume
   * - back end, on a block the FTQ does not hold
     - no entry is rewritten and nothing is repaired; write and fetch pointers
       go to the oldest uncommitted entry, dropping every entry not yet
       committed; prediction restarts at the given target (stays idle for an
       exception)
   * - patch restart
     - fetch pointer rewinds to the delivery point; entries and prediction stay;
       ignored in a cycle with a back-end redirect
   * - pre-decode (``pd_redirect_i`` or ``uc_redirect_i``)
     - entry, write pointer, repair and restart as for a mispredict, with
       ``FlushPredecode``, in the cycle after it is picked (below), but the
       delivery point stays as recorded and the flush sets the fetch pointer
       from it (see Rewind); picked once its entry has passed P2, and for a cut
       return one cycle later; kept through a patch restart or an override of
       its own or a younger block, and dropped only by a back-end redirect, when its
       entry leaves the queue, or when it arrives behind a picked redirect of an
       entry that is not younger (below); ignored in a flush cycle, while idle,
       or for an entry outside the queue; of two in one cycle the older entry
       wins
   * - P2 override
     - held (pipeline stalled) in a cycle with a patch restart, dropped by a
       back-end or pre-decode redirect

Every rewritten entry has ``p2_done`` set at once. ``flush_o`` is registered,
with the source of the redirect, and the fetch side is offered nothing in the
flush cycle.

Pre-decode and micro-op cache redirects are picked in one cycle and act from a
register in the next, so the age compare of the candidates never reaches the
restart address, the entry write or the write pointer. In the pick cycle only
the candidate and its entry index are stored. In the act cycle the restart
address is formed from the stored target, or for a fall-through from the start
PC of the stored entry plus the slot and length.

A stored redirect, picked or still waiting for its pick, must act even when a
flush comes first. The instruction that raised it may already be in the
micro-op queue (a jump cut by the micro-op cache, the instruction at a wrong
end, or a kept head), so the delivery point lies past it and the refetch would
never raise it again. We therefore keep it as follows:

- A patch restart in the act cycle holds the picked redirect in its register,
  and it acts in the next cycle without a back-end redirect or patch restart.
  A patch restart in the pick cycle leaves the candidate held, and it is picked
  in the flush cycle that follows once its entry has passed P2.
- An override of the redirect's own block or of a younger block leaves the
  stored redirect as it is.
- A back-end redirect drops every stored redirect.
- A stored redirect whose entry has left the queue is dropped. This happens
  after an override of an older block or the act of an older pre-decode
  redirect, whose flush refetches the block if it is still on the path. A
  waiting candidate is dropped in the cycle after the write pointer moved,
  before P1 can write its entry again, and a picked one in its act cycle.
- A candidate that arrives in the act cycle is dropped if its entry is not
  older than the acting one, because the act flushes the fetch side and nothing
  younger than the redirect was handed over. An older one waits and acts next.

A stored redirect acts in the cycle of the flush it survived or in the cycle
after it, once its entry has passed P2. The refetch hands nothing over that
early, and an assertion checks that no instruction past a stored redirect is
delivered between such a flush and the act. A redirect held through a flush
never keeps its head, because that flush has already dropped decode, so its
own flush is a full one. An override still acts in the pick cycle, because the
picked redirect may wait behind a patch restart.

Against the direct version this costs one cycle on every pre-decode redirect,
and the flush follows two cycles after the redirect arrives. This is safe
because pre-decode and the micro-op cache hand over nothing past the
redirecting instruction until the flush. Both raise their redirect only once
the block up to that instruction has left them, pre-decode when decode takes
the last group of the head and the micro-op cache when its compaction buffer
takes the last part of the cut block. The instruction is therefore never
delivered before its redirect reaches the FTQ, and a redirect that the FTQ
ignores in a flush cycle is raised again by the refetch.

A back-end redirect counts as held when its entry lies between the commit and
write pointers, has passed P2, lies at most one entry past the entry of the last
delivered instruction, and some delivery has counted since reset (see Rewind). The
entry past it is allowed because the named instruction may be a routine whose
last micro-op is not yet written. A freed block's index can meanwhile name a
new entry that nothing was delivered from, and such a redirect is not held. Any
other redirect (one before the first delivery after reset, or a
resume after trap entry whose block was freed) leaves the history and loop
counts as they are, because prediction state is only a hint, and frees the
return stack's buffer entries. A mispredict must name a held entry, which an
assertion checks.

Neither pre-decode nor the micro-op cache has a return stack, so a missed
return reaches the FTQ in one of two ways:

- A return that is the first instruction of its block handed on in this fetch,
  in a block predicted not taken, comes as ``PdFirstReturn`` with the block's
  ``target``, the return stack top at the block start (see Fetch target queue).
  The unit hands the return on, predicted taken to that target. The FTQ handles
  it as a missed jump: no checkpoint read, the target is the redirect's own, a
  kept head ends at the return, and the fetch pointer moves to the entry after
  the rewritten one.
- Every other missed return (one with an instruction of its block before it, or
  in a block predicted taken) is cut from its block and comes as
  ``PdMissedJump`` with kind ``BrRet`` and target 0.

Both rewrite the entry with kind ``BrRet``, so the repair pops the return stack
and the entry trains the BTB with the return at its slot. The pick marks a cut
return in the stored rewrite (``cut_ret``), and only that bit selects the
refetch of the return and the last kept slot before it.

For a cut return the FTQ takes the target from the return stack checkpoint of
the entry. A block holds at most one call or
return and a return ends it, so the top value of the checkpoint (the top at the
block start) is the return address. The checkpoint sits in a registered RAM in
``cfe_rasind``, so the FTQ reads it through ``ckpt_rd_o`` and picks the
redirect in the next cycle if it is still the oldest candidate. The read is
issued from the held candidate or straight from the input, ahead of the age
compare, and counts only if the entry had passed P2 when it was issued. The
read shares the port of the repair read. A repair in that cycle leaves the
candidate waiting, and the read is issued again in the next cycle. The target is stored with the
picked redirect, used for the restart and written into the rewritten entry.

Rewind
~~~~~~

The FTQ records the delivery point from ``deliver_i`` (entry and end byte of the
youngest instruction written into the queue). A delivery counts unless it comes
in a flush cycle that keeps neither a head nor the claimed routine. The same
rule decides whether anything has been delivered since reset or since a
back-end redirect. The delivery point keeps a
wrap bit as the pointers do, because after a back-end redirect on the youngest
entry of a full FTQ the point sits on the write pointer, whose index is that of
the oldest entry. In every
flush cycle but one that keeps (below) the fetch pointer is set from it:

- if nothing of the entry was delivered yet (after a back-end redirect), the
  entry from its start,
- if the end byte is at most twice the end slot, the same entry with its PC at
  the end byte,
- otherwise the next entry, and if the end byte is past 32 and that entry starts
  at the next window, its PC two bytes later (the carried halfword of a
  straddler).

The queue offers the routine it waits for on ``claim_offer_i``. The FTQ takes
the claim (``claim_o``, from a flop) in a cycle with no flush, back-end redirect,
patch restart, delivery or held claim, and no override before the first delivery
after a redirect, when the entry is held and has passed P2 and every pre-decode
or micro-op cache redirect at the inputs, held or picked names a younger entry or
a slot at or after the instruction's end. A delivery, a back-end redirect or a
patch restart clears it. A pre-decode or override flush that does not keep a head
rewinds from the claim instead of the delivery point, by the rules above, and
takes the queue's delivery in its own cycle.

A pre-decode redirect with ``pd_keep_i`` set keeps its block's head, which
pre-decode has already handed to decode, in one or more groups. The FTQ rewrites the entry as for any
pre-decode redirect and raises ``FlushPredecode`` with ``flush_keep_o``, which
names the entry and the last kept slot. That flush does not reach decode, the
sequencer or the queue, and the delivery point goes on from ``deliver_i`` in its
cycle. The fetch pointer moves to the entry after the rewritten one, whose
prediction starts at the new target. A ``PdFirstReturn`` keeps its head by the
same rules, with the return as its last instruction. For a cut return the head
ends at the slot before the return, and the fetch pointer stays on the
rewritten entry with its PC at the return, so the return is fetched again and takes its target from
the return stack. The return then reaches the back end under the same
entry index, after the head and ahead of every younger block. The FTQ sends the
return as a first block. In the pick cycle it loads ``first_pc_q`` with the
return's address and the block copy with the rewritten entry, and in the flush
cycle it raises ``first_valid_o``, so the micro-op cache reads the return's tags
then and compares the block in its arrival cycle, the cycle after the flush. A
flush already under way in the pick cycle ends the keeping, and the flush is
then a full one.

A back-end redirect can still land on a kept return before it is delivered, for
example a resume after the last instruction of the head. The BTB does not hold
the return yet, so the block predicted at its address falls through to the
window end, and the micro-op cache or pre-decode hands the return on as the
first return of that block, with the block's target.

With ``pd_straddler_i`` also set, the kept head is the straddler at slot 15 of
the entry before the rewritten one, and nothing of the rewritten entry was
handed over. The flush names that earlier entry (entry 47 when the rewritten
one is entry 0) and slot 15, and the fetch pointer stays on the rewritten entry. Its PC is moved two bytes on when the
entry starts at its window, as in the rewind after a straddler, because
pre-decode forgets the carried halfword in the flush. ``pd_straddler_i`` is
held with the keep through the extra cycle of a cut return.

Commit and training
~~~~~~~~~~~~~~~~~~~

``commit_i`` sets the goal pointer when it names an entry older than the
delivery point, or the entry of a held back-end redirect in the same cycle. Any
other report is ignored. Under the commit rule it can only repeat the last
report, whose index may already name a new entry once prediction has run 47
blocks ahead. One entry per cycle is read from the
metadata RAMs and, in the next cycle, sent as a training request to the BTB,
micro-BTB (corrected entries only), bimodal and tagged tables, loop predictor and
indirect table, and then freed. Training during the reset sweep is dropped.
While ``train_hold_i`` is high no entry is read, except in a cycle in which P1
holds a block against a full FTQ (see Tables and write buffers).

A report frees the named entry, so the FTQ relies on the back end reporting a
block only once a micro-op of a younger block has reached it, or once it has
sent a redirect on the block. Delivery can pause inside a
block and go on later under the same index: after a kept missed return the
fetch pointer stays on the rewritten entry until the return is fetched again,
and a patch restart inside a block rewinds to the delivery point in the same
entry. A report in that pause would free the entry under the fetch pointer. The
pointer order would then break, and a rewind from a freed delivery point would
skip the rest of the block, while a mispredict of the late return would name a
free entry.

A block can only be reported after a younger block has been written into the
queue, so the delivery point has moved past it by then. Until the next delivery
after a redirect the delivery point is the entry after the redirected one,
because the trap-entry routine does not move the delivery point. The assertion
``a_commit_behind_delivery`` checks the rule from the FTQ's side: a report of a
held entry that the FTQ ignores must name the last reported block. A report in
the cycle of a held back-end redirect must not name a younger entry
(``a_commit_not_past_redirect``). The FTQ proof assumes a stricter form of the
rule for its commit input.

Tables and write buffers
~~~~~~~~~~~~~~~~~~~~~~~~

Every predictor RAM is single port, split into two banks by the low index bit.
A training write goes into a three-entry buffer per table and drains when its
bank is not read. A buffer that holds two or more writes forces its oldest
write onto its bank, except while the restart window below is high. In the BTB
the forced write stalls the pipeline for that cycle if P0 reads the same bank.
The direction predictor and the indirect table stall a P0 read on any buffer
that forces a write, whatever the bank, so that their stalls come from
registers alone (see Internal ports). A table reads only in a cycle with
``p0_en`` (a P0 request in a cycle that advances). Outside the reset sweep a
buffered write therefore drains in every cycle in which P0 is idle or stalled,
or reads the other bank. A buffered write is not seen by a lookup, which only
affects prediction.

The first block after a restart reads the tables in P0 in the cycle after the
restart (T+1), is offered to fetch from P1 in T+2 and reaches P2 in T+3, where
an override of it is decided. Every stall in these cycles adds a cycle to the
first block's schedule. The top therefore holds ``restart_window_q`` high from
the cycle after a cycle with either of

- ``kill_o`` with ``restart_valid_o`` (a back-end redirect other than an
  exception, a pre-decode or micro-op cache redirect in its act cycle, the
  first cycle after reset),
- a patch restart, whose rewind can offer the P1 block directly,

until three cycles that advance have passed. A cycle in which P1 holds a block
against a full FTQ (no P2 block) does not count, so a first block that waits
for an entry keeps the window through its own P1 and P2 cycles. A restart
inside the window starts it again. While the window is high:

- no buffer forces a write and no table stalls P0. Buffered writes still drain
  when their bank is not read,
- while some buffer holds two or more writes (``train_busy_o`` of the units),
  the FTQ reads no training metadata (``train_hold_i``), except in a cycle in
  which P1 holds a block against a full FTQ. No table is read in such a cycle,
  so every buffered write drains, and the request frees the entry that P1
  waits for.

A request read in the window, or in the cycle before it, reaches the tables
in the next cycle, and the third buffer entry takes its write. A buffer
reaches three writes only after a cycle of the window in which P0 read the
tables while it held two, because in any other cycle a buffer with two writes
drains. Training is held in such a cycle, so no new request reaches a buffer
that holds three. The BTB's training takes two cycles more (the registered
request and the merged entries), so its writes can arrive later. The merged
entries wait in place while a way they name holds three writes, and the
request stage waits behind them. By the same argument no request arrives
while they wait. No write is lost and no buffer overflows. When the window
falls, a buffer with two or three writes forces one write per cycle, which can
stall P0 for two cycles behind the first block.

An override opens no window. An overridden first block is sent again from the
FTQ, from its copy of the P2 block or from the entry, without a new
prediction. The block that P0 starts after an override is not a first block,
so a stall there costs one cycle as before. A window on every override would
hold training for as long as overrides follow each other every three cycles
(``ras_deep_wrong_path_fast`` took 87,377 cycles with it against 61,569).

The window takes three flops in the top. The third entries take about 900
flops at full size, 257 in the direction predictor, 72 in the indirect table
and 568 in the four BTB ways. Training waits in fewer than one window cycle in
a hundred on the programs of the unit testbench. Holding it through every
window instead delayed training after each restart and cost an extra
mispredict in the warm-up of ``loop_alu``. We also looked at sending the
request of the restart cycle again after the window, which needs no third
entry. Its entry then stays allocated through the window, and after a
mispredict on the youngest entry of a full FTQ the first block waited four
cycles in P1.

After reset the FTQ counts ``sweep_cycles`` (1,024) cycles. During the sweep
every table writes its reset value into one row of each bank per cycle, no table
is read, every block is predicted fall-through, and training is dropped. Every
table must have at most ``sweep_cycles`` rows per bank.

Internal ports
--------------

``cfe_ftq`` keeps the ports of the top level and adds the pipeline control
(``adv_o``, ``kill_o``, ``restart_*``, ``override_o``, ``wptr_o``,
``sweep_*``, ``stall_i``), the P1 and P2 results of ``cfe_nfp``, the repair
request (``repair_o``), the return stack checkpoint read (``ckpt_rd_o``,
``ckpt_rd_idx_o``, ``ckpt_top_i``) and the training request (``train_rd_o``,
``train_rd_idx_o``, ``train_o``). ``cfe_nfp`` passes the P0 address, the
conditional branch slots and the history bits to ``cfe_dirp``, and the final
block to ``cfe_rasind``. ``cfe_dirp`` returns the exit mark and the loop slot
(``p0_loop_exit``, ``p0_loop_slot``) to the micro-BTB, and ``cfe_nfp`` tells the
loop predictor whether the P0 block holds that slot (``p0_loop_reach``).

These ports of the prediction units meet logic in the top:

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``stall_o`` of ``cfe_dirp``
     - some training buffer of the direction predictor holds two or more
       writes and ``read_first_i`` is low. The top ORs it with the stall of
       ``cfe_rasind``, ANDs the two with ``p0_req`` and ORs the result with
       the stall of ``cfe_nfp`` into the FTQ's ``stall_i``.
   * - ``stall_o`` of ``cfe_rasind``
     - the training buffer of the indirect table holds two or more writes,
       from registers. The top masks it in the restart window, then joins it
       with the direction predictor's stall.
   * - ``read_first_i`` of ``cfe_dirp``, ``cfe_rasind`` and ``cfe_nfp``
     - ``restart_window_q`` of the top. No buffer forces a write, and no
       table stalls P0.
   * - ``train_busy_o`` of ``cfe_dirp``, ``cfe_rasind`` and ``cfe_nfp``
     - some training buffer of the unit (the BTB ways for ``cfe_nfp``) holds
       two or more writes, from registers.
   * - ``train_hold_i`` of ``cfe_ftq``
     - ``restart_window_q`` of the top ANDed with the OR of the three
       ``train_busy_o``. No training metadata is read, except while P1 holds
       a block against a full FTQ.
   * - ``flush_i`` of ``cfe_dirp``
     - ``kill_o`` or ``override_o`` of the FTQ, registered in the top, so it
       is high in the cycle after the one that dropped the P0 and P1 blocks.

``kill_o`` drops the blocks in P0 to P2. ``restart_valid_o`` tells P0 to start
again at ``restart_pc_o`` and is asserted only in a cycle with ``kill_o``. The
FTQ asserts it for a back-end redirect of any kind but exception, for a
pre-decode or micro-op cache redirect in its act cycle, and in the first cycle
after reset. A kill without it (an exception) leaves P0 idle. In every other
cycle it is low, including override and patch restart cycles, because an
override restarts P0 from the P2 block and a patch restart leaves prediction
running.

Events
------

.. list-table::
   :header-rows: 1

   * - Field
     - Counted
   * - ``overrides``
     - override acting this cycle
   * - ``ftq_full``
     - FTQ full
   * - ``pd_redirect``
     - pre-decode redirect acting this cycle
   * - ``be_mispredict``
     - back-end redirect of kind mispredict

Timing
------

Each unit was synthesized alone at the slow corner with ``make synth
TOP=cfe_nfp BUILD=build/synth/unit_nfp`` (likewise ``TOP=cfe_ftq`` and
``TOP=cfe_dirp``), at 3125 ps
with a third of the cycle budgeted on each side of every port.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack before (ps)
     - Worst slack now (ps)
     - Worst path now
   * - ``cfe_nfp``
     - 56,028
     - +172.4
     - +224.5
     - ``p2_cond_taken_i`` to ``p2_override_o``, 17 levels
   * - ``cfe_ftq``
     - 78,318
     - -1,050.1
     - -614.1
     - ``redirect_i`` to ``restart_pc_o``, 36 levels
   * - ``cfe_dirp``
     - 23,304
     - -110.9
     - +268.8
     - ``p0_pc_i`` to ``p0_loop_exit_o``, 15 levels

In ``cfe_nfp`` three changes remove the failing paths: the BTB training merge
is registered before the change compare and the write buffer (was -380.0 ps),
``p0_loop_reach`` is made per micro-BTB entry (was -851.5 ps), and the loop
exit mark selects late between the two lowest micro-BTB entries (the next-PC
path from ``p0_loop_slot_i`` to ``p0_pc_q`` was -356.7 ps once the reach path
was fixed). The micro-BTB now holds 34,600 cells.

The second BTB entry made the training merge work on four branches instead of
two, and its path from ``train_i`` through the chained inserts to the registered
first entry failed by 35.3 ps at the unit's port budget. The training request
and the metadata read for it are now registered at the unit's input, so a BTB
write lands one cycle later. The merge then passes with 466.2 ps to spare, and
the unit's worst path is the P2 walk over four branches to ``p2_override_o``
(``make synth TOP=cfe_nfp BUILD=build/synth_nfp4``).

In ``cfe_dirp`` the exit mark selected the matching entry's speculative count
first and then corrected and compared it (23 levels). Each of the eight entries
now compares its own corrected count in parallel with the tag match, which
takes the path to 15 levels for 450 more cells. The mark and the zero-bubble
exit behave as before. We have not yet timed this path through the micro-BTB
select in the full design.

The FTQ now acts on pre-decode and micro-op cache redirects from a register
(see Redirects), and no path from those inputs reaches ``restart_pc_o``, an
entry or a pointer in the same cycle. Paths inside the unit pass with
at least +582.6 ps. The worst path left is the back-end redirect to ``restart_pc_o``
(-614.1 ps, 36 levels), because a not-taken mispredict restarts after the
redirecting instruction and its address needs the entry read and the
fall-through adder in the redirect's own cycle. It is a port-to-port path with
a third of the cycle budgeted on each side. In the full design it ends at the
P0 address register of ``cfe_nfp`` instead.

An earlier version of this change failed the unit testbench on the loop kernel
(back-end mispredicts rose from 108 to 132, with four overrides at the loop
exit). The design was not the cause. The testbench counted loop exits from
reset, and six of its ten warm-up exits fell in the reset sweep, during which
nothing is trained, so the count began while the loop predictor was still
gaining confidence. Overrides from the tagged tables at the exit block then fell
inside the count or outside it depending on the timing of earlier redirects.
The testbench now counts exits after the sweep. Its missed-return check also
read the arbiter's candidate in the cycle the rewrite acts, and it now uses the
``pd_redirect`` event and the repair request instead.

Verification
------------

``make unit-dirp`` runs ``dv/unit/dirp/tb_dirp.sv``. It has six parts, all
checked against models written from this document:

- ``cfe_dirp`` alone, 40,000 cycles after the sweep: random blocks of up to two
  conditional branches pushed at P2, random overrides and stalls, redirects on
  a random live entry at a random instruction, and training traffic. After every
  cycle the folds and the newest 256 history bits are compared with a model
  that keeps the correct-path history as a list of blocks and computes each fold
  from its definition. In the cycle after a repair request the bypassed folds
  are compared. The testbench drives the unit as the top does: ``flush_i`` is
  its own kill or override registered, ``stall_o`` is ANDed with its P0
  request, and an override moves no block into P1 or P2 in its cycle or the
  next. Repairs and overrides open a window of three cycles with
  ``read_first_i`` high. As from the FTQ, no training request follows a
  window cycle in which P0 read the tables while ``train_busy_o`` was high.
  The run fails unless at least 50 table cycles of a window meet a buffer
  with two writes and some buffer uses its third entry.
- The whole prediction side at full size and at ``CfeSmallCfg``, 30,000 cycles
  each, on a synthetic program of 900 instructions of both lengths: loops,
  forward branches, jumps, indirect jumps alternating between two targets, four
  leaf functions and a chain of 40 nested calls, deeper than the return stack.
  The restart window and the training hold are formed as in the top. Models
  of the fetch side (latency, ``p2_done`` rule, flush), pre-decode (missed
  jumps, a missed return first in a not-taken block handed on as
  ``PdFirstReturn`` with the block's target, other missed returns reported with
  target 0, taken slots with no branch, ends inside an instruction), the queue (random write width, delivery
  point) and the back end (random rate, mispredicts, exceptions with resume,
  commits) run around it, with random patch restarts and one reset halfway
  through. Half of the exceptions commit the trapping block and wait 60 to 90
  cycles, so the resume names a freed entry. In the first cycle after the reset
  the back end sends a resume to a program address other than the boot address
  while the FTQ is empty. A resume on a freed entry or after the reset must
  restart at its target with no rewrite and no repair, and one on a held entry
  must rewrite it. From the second cycle after an exception until the resume,
  nothing may leave P2 or be offered to fetch. The back end checks every delivered
  instruction against the program order, so a lost, repeated or wrong-path
  instruction fails. The history model follows the P2 blocks and the redirects
  that act and checks the folds every cycle. A return stack model follows the
  same events and the commits. It keeps the predicted path's stack as its
  entries by depth, each tagged with the block that pushed it, a full copy of
  them per block, and a plain 32-entry stack written at commit. Every return at P2, every
  micro-BTB return target formed at P0, every restart of a missed return and
  the target of every not-taken block sent at P1 and at P2 must match the
  model's top. A ``PdFirstReturn`` must restart prediction at its reported
  target, with a pop in the repair. An entry of a committed block may instead read the
  plain stack's value at its depth, and an entry of a block dropped without a
  repair is not checked. The run fails if any of these cases never occurs. Each
  instance draws its stimulus from its own random stream seeded from the
  simulator seed, so the three programs do not disturb each other.
- The whole prediction side at full size for 12,000 cycles on a loop kernel
  with the same models (no exceptions, patch restarts or reset): a counted loop
  of trip count 10 holding a branch that alternates, a loop of trip count 3 and
  a jump back to the start. It checks the delivered instructions as above, and
  it fails if the counted loop has not exited 50 times after the reset sweep or
  if any override hits its exit block between the 11th and the 50th of those
  exits. Exits during the sweep are not counted, because every block is then
  predicted fall-through and no exit can allocate a loop entry.
- The whole prediction side at full size for 4,000 cycles with pre-decode slot
  write-back, on a window of 4-byte instructions with never-taken conditional
  branches at slots 2 and 6, closed by a 16-bit loop branch in the next window
  (no exceptions, patch restarts or reset). From the 20th pass after the sweep,
  every not-taken block that starts at the window must carry both branches. A
  pick of the lowest pre-decode branch, held or not, fails this check (714
  errors with seed 1), because the first branch is picked again on every pass.
- The return stack alone (``tb_pred_parts.sv``), with P2 blocks, repairs,
  commits, redirects without repair and checkpoint reads driven directly, against
  the same kind of model. The top, second and third entries are checked every
  cycle, and the top alone in the repair cycle. Directed sequences come first: a
  wrong path that returns three times and then calls, repairs whose replay pops
  and pushes followed by returns, a younger and then an older block repaired in
  consecutive cycles, a redirect without repair right after a repair and right
  before the repair of a committed block, and a recursion 90 calls deep and
  back. Then 30,000 cycles of random traffic follow, with the FTQ often full.
  The run fails if any of these cases never occurs.
- Directed checks (``tb_pred_parts.sv`` and the end of ``tb_dirp.sv``). A loop
  entry trained to a trip count of zero right after a reset that left an
  iteration in P2 must mark its exit in P0, and the same entry must be dropped
  after 1,024 taken outcomes in a row. A target learned by the indirect table at
  commit must hit under the same history and miss under another. A 16-row
  ``cfe_pred_table`` gets random writes beside reads that hold its buffer full,
  and after each of 200 such rounds every row is read back against a model once
  the buffer has drained. Windows of three cycles with ``read_first_i`` stand
  for the restart window, with writes as the FTQ sends them, and no read may
  be blocked in them. The run fails unless a window meets a buffer with two
  writes and the third entry is used.
- The assertions of the modules: pointer order, no write into a full FTQ, one
  redirect per cycle, ``p2_done`` only on written entries, an offered block held
  until taken, a picked pre-decode redirect acting in the next cycle unless an
  older redirect wins, a stored pre-decode redirect leaving only by acting, a
  back-end redirect or the loss of its entry, the new block offered two cycles after a back-end
  redirect, write
  buffer bounds, no training stall while the restart window is high, no BTB
  training request while its merged entries wait, one micro-BTB entry per
  slot, BTB branch order, the exit mark passing over the loop branch, the exit
  mark only on a loop predictor hit.

The testbench counts the blocks that leave P2 after the sweep and prints the
overrides per thousand blocks of each program. With seeds 1 to 10 all six
parts pass.

Seed 8 used to fail the loop kernel with overrides at its 11th and 12th exits.
A loop entry marks exits only after five committed exits: the one that
allocates it, the one that sets the trip count and three that confirm it. The
allocating exit must be mispredicted, which needs the back edge learned in the
BTB and bimodal table after the sweep. The testbench counted its ten warm-up
exits from reset, and five of them fall inside the sweep, so the window had no
margin. On seed 8 the back edge was learned one exit later than on seed 1 and
the entry became confident one exit too late. The warm-up now counts from the
end of the sweep, and the check window keeps its 40 exits and its bound of
zero.

.. list-table::
   :header-rows: 1

   * - Overrides per thousand blocks (seeds 1 to 6)
     - Before
     - Now
   * - loop kernel
     - 276 (seed 1)
     - 6 to 8
   * - synthetic program, full size
     - 341 (seed 1)
     - 315 to 333
   * - synthetic program, ``CfeSmallCfg``
     - 341 (seed 1)
     - 323 to 328
   * - overrides at the counted loop's exit, exits 11 to 50 after the sweep
     - 0 (exit predicted fall-through by the micro-BTB, back edge overridden
       on every pass)
     - 0

The "before" column was measured with the same testbench on the previous
design. It trained the micro-BTB only on overrides and corrected commits, never
on a block the loop predictor decided, had no alternating mode, allocated loop
entries only on back-end mispredicts, and turned the exit block into a
fall-through at the window end. On the loop kernel the back edges stayed
predicted not taken and about every fourth block overrode. With the mark forced off, the loop kernel gives 278 per thousand
and 41 exit overrides, and the testbench fails. The synthetic program changes
little because its overrides come from micro-BTB misses (more than 64 blocks
end at a taken branch, 8 in the small configuration), from the indirect jumps
that alternate between two targets, and from returns right behind a call. In a
one-off run with a 512-entry micro-BTB the full-size figure fell from 320 to
155 per thousand, which puts about half of it on capacity.

.. list-table::
   :header-rows: 1

   * - Per run (seeds 1 to 6)
     - Full size
     - ``CfeSmallCfg``
     - Loop kernel
   * - instructions checked
     - 23,700 to 25,500
     - 17,500 to 18,000
     - 22,000 to 22,400
   * - back-end mispredicts
     - 958 to 996
     - 1,405 to 1,426
     - 108 to 119
   * - pre-decode redirects
     - 631 to 689
     - 603 to 623
     - 91 to 96
   * - missed returns checked against the return stack model
     - 158 to 165
     - 106 to 124
     - no returns
   * - returns handed on as ``PdFirstReturn`` that acted
     - 11 to 15
     - 2
     - no returns
   * - overrides
     - 4,048 to 4,433
     - 3,741 to 3,862
     - 34 to 47
   * - exceptions
     - 51 to 74
     - 36 to 53
     - none
   * - resumes on a held entry, on a freed entry
     - 23 to 37, 16 to 37
     - 16 to 30, 19 to 25
     - none
   * - passes through the 41st call level
     - 19 to 21
     - 15
     - no calls
   * - history checks
     - about 26,600
     - about 27,930
     - about 10,950

The standalone part runs about 21,000 blocks and 2,200 repairs per seed.
Hand-made faults in the carried halfword skip, the rewind inside an entry, the
history replay and the second fold shift were each caught, and so was a
restart at the target 0 of a pre-decode return. So were a not-taken block
sent with its old target at P1 or at P2, and a ``PdFirstReturn`` restarted at
the checkpoint top. A return handed on retires with a wrong target 0 to 2 times
per run. In the seed 1 run all three such cases were the return of the fifth level of
the 40-deep call chain, whose stack entry the deeper calls had overwritten, as
on a plain 32-entry stack. The small
configuration found a wrong occupancy count for a power-of-two queue, which is
fixed.

Not tested here: prediction accuracy and the override rate on real programs,
the expected count of return mispredicts after an overflow, the hit rate of the indirect table (it is exercised but not
measured), and the interaction with the real fetch units, which the top-level
tests cover. The cost of dropping a window's fifth branch is not measured.
