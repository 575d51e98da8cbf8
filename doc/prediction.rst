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
     - P0 to P2 pipeline, micro-BTB (``cfe_ubtb``), main BTB, final prediction
       and the override request
   * - ``cfe_dirp``
     - bimodal table, tagged tables, loop predictor (``cfe_loop_pred``),
       speculative global history (``cfe_ghist``), history checkpoints
   * - ``cfe_rasind``
     - return stack with checkpoints, indirect target table
   * - ``cfe_ftq``
     - 48 blocks, pointers, redirect arbiter, fetch rewind, commit and training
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
     - PC register, micro-BTB lookup and next PC for the following cycle, loop
       exit mark, return stack top for returns, table indices from the PC and
       the folded histories, RAM reads issued
   * - P1
     - RAM data returns, BTB tag match, FTQ entry written with the micro-BTB
       block, block offered to fetch when the FTQ holds nothing older to fetch
   * - P2
     - final block from the BTB, direction predictor, loop predictor, return
       stack and indirect table; FTQ entry rewritten, ``p2_done`` set,
       history, loop counts and return stack updated, checkpoints and metadata
       written

The pipeline moves as a whole. It stalls when the FTQ is full and P1 holds a
block, when a table gives its port to a forced training write, and for one
cycle when a patch restart meets a pending override.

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
16-bit hash of the window address, the branch slot, kind, length, a two-bit
direction counter for conditional branches, a flag for a second conditional
branch that ends the block when not taken, and target bits 19 to 1. The upper
target bits are taken from the block, so a branch whose target leaves its 1 MiB
region is never stored and always costs an override.

A lookup considers the entries of the window at or after the start slot that
end a block (any unconditional entry, a conditional one whose counter says taken
or which is flagged as second branch) and takes the one with the lowest slot.
A return takes the return stack top. A miss gives a fall-through block.

The micro-BTB is written by every override except those decided by the loop
predictor, and at commit by every entry that a redirect corrected. The block's
own end entry is written or refreshed. Entries of the window between the block
start and that end ended the block too early: a conditional one moves its
counter toward not taken, any other is invalidated. Replacement is round robin.

Main BTB
--------

The BTB has ``btb_sets`` sets (1,024) of ``btb_ways`` ways (4), each way a
``cfe_pred_table`` of two banks. An entry is indexed by window address bits
[14:5], tagged by a 16-bit hash of the bits above, and holds up to two branches
of its window in slot order, each with slot, kind, length and a 47-bit target.
P1 compares the tags and keeps the hit way, P2 walks the branches at or after
the start slot and applies the block rules. The victim is the first empty way,
else a rotating way.

At commit, the entry read at prediction time (kept in the metadata RAM) is merged
with the block's outcome: its conditional branches, its end branch with the
target if taken, and the lowest conditional branch found by pre-decode
(``slot_wb_i``) that is not yet held. A slot that pre-decode reported as holding
no branch is removed. The way is written only if the entry changed.

Direction predictor
-------------------

The bimodal table holds 8,192 two-bit counters as 1,024 rows of eight, one row
per window hash and one counter per halfword pair. It is swept to weakly not
taken.

The six tagged tables have ``tage_entries`` entries (1,024), stored as rows of two
entries, one for each conditional branch position of a block. An entry holds a
three-bit counter, an 8-bit tag and a two-bit useful counter. Table t uses a
history of the length below, with the row index and the tag formed as::

    index(t) = pc[5 +: R] ^ pc[5+R +: R] ^ fold_index(t) ^ t        R = log2(rows) = 9
    tag(t)   = pc[5 +: 8] ^ pc[5+2R +: 8] ^ fold_tag1(t) ^ (fold_tag2(t) << 1)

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
speculative count. An entry is allocated at commit when a back-end mispredict
showed a conditional branch falling through. A committed exit whose count equals
the trip count raises the confidence, any other sets a new trip count and clears
it. With full confidence the loop predictor decides the branch at P2 (not taken
when the speculative count equals the trip count).

P0 looks the loop predictor up in parallel with the micro-BTB and adds the
iterations still in P1 and P2 to the speculative count. When that estimate
reaches the trip count and the micro-BTB predicts the same branch taken, P0
turns the block into a fall-through, so a correctly predicted exit costs no
override. The speculative counts are updated at P2 and checkpointed per block.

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
- return stack: top pointer and top value.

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

The return stack has 32 entries in flops and a top pointer. A call pushes at P2
(overflow wraps and overwrites the oldest entry), a return pops. Known limits:

- returns more than 32 levels deep mispredict,
- the checkpoint holds only the top pointer and top value, so a wrong path that
  pops two entries and then pushes overwrites the entry below the restored top,
  and the return after the next one mispredicts,
- P0 uses the top as of the last P2 update, so a return right behind a call or
  return still in P1 or P2 costs an override.

The indirect target table has 512 entries (a ``cfe_pred_table``), each with a
valid bit, a 10-bit tag, a two-bit confidence and a 47-bit target. Index and tag
hash the window address with the history fold. A hit replaces the BTB target of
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
corrected entry, a back-end mispredict and a slot with no branch. When the fetch
pointer equals the write pointer, the block in P1 is offered directly.

An offered block stays offered until fetch takes it or a flush comes. Its
contents stay the same, except that an override of that block before fetch has
taken it replaces the offer with the final block and raises no flush. The fetch
side must use the block of the cycle it takes it in.

Redirects
~~~~~~~~~

At most one redirect acts per cycle, in the order back end, patch restart,
pre-decode, P2 override.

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
     - as above, with no branch at the end and prediction restarting at the
       given target
   * - back end, exception
     - entry ends at the instruction; prediction and fetch stay idle until the
       next back-end redirect of another kind
   * - patch restart
     - fetch pointer rewinds to the delivery point; entries and prediction stay;
       ignored in a cycle with a back-end redirect
   * - pre-decode (``pd_redirect_i`` or ``uc_redirect_i``)
     - as a mispredict, with ``FlushPredecode``; held until its entry has passed
       P2; dropped when a back-end redirect, patch restart or override flushes
       the fetch side (pre-decode raises it again on the refetch); ignored in
       a flush cycle, while idle, or for an entry outside the queue; of two in
       one cycle the older entry wins
   * - P2 override
     - held (pipeline stalled) in a cycle with a patch restart, dropped by a
       back-end or pre-decode redirect

Every rewritten entry has ``p2_done`` set at once. ``flush_o`` is registered,
with the source of the redirect, and the fetch side is offered nothing in the
flush cycle.

Rewind
~~~~~~

The FTQ records the delivery point from ``deliver_i`` (entry and end byte of the
youngest instruction written into the queue), except in a flush cycle. In every
flush cycle the fetch pointer is set from it:

- if nothing of the entry was delivered yet (after a back-end redirect), the
  entry from its start,
- if the end byte is at most twice the end slot, the same entry with its PC at
  the end byte,
- otherwise the next entry, and if the end byte is past 32 and that entry starts
  at the next window, its PC two bytes later (the carried halfword of a
  straddler).

Commit and training
~~~~~~~~~~~~~~~~~~~

``commit_i`` sets the goal pointer. One entry per cycle is read from the
metadata RAMs and, in the next cycle, sent as a training request to the BTB,
micro-BTB (corrected entries only), bimodal and tagged tables, loop predictor and
indirect table, and then freed. Training during the reset sweep is dropped.

Tables and write buffers
~~~~~~~~~~~~~~~~~~~~~~~~

Every predictor RAM is single port, split into two banks by the low index bit.
A training write goes into a two-entry buffer per table and drains when its bank
is not read. A full buffer forces its oldest write onto its bank and stalls the
pipeline for that cycle if P0 reads the same bank. A buffered write is not seen
by a lookup, which only affects prediction.

After reset the FTQ counts ``sweep_cycles`` (1,024) cycles. During the sweep
every table writes its reset value into one row of each bank per cycle, no table
is read, every block is predicted fall-through, and training is dropped. Every
table must have at most ``sweep_cycles`` rows per bank.

Internal ports
--------------

``cfe_ftq`` keeps the ports of the top level and adds the pipeline control
(``adv_o``, ``kill_o``, ``restart_*``, ``override_o``, ``wptr_o``,
``sweep_*``, ``stall_i``), the P1 and P2 results of ``cfe_nfp``, the repair
request (``repair_o``) and the training request (``train_rd_o``,
``train_rd_idx_o``, ``train_o``). ``cfe_nfp`` passes the P0 address, the
conditional branch slots and the history bits to ``cfe_dirp``, and the final
block to ``cfe_rasind``.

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

Verification
------------

``make unit-dirp`` runs ``dv/unit/dirp/tb_dirp.sv``. It has three parts, all
checked against models written from this document:

- ``cfe_dirp`` alone, 40,000 cycles after the sweep: random blocks of up to two
  conditional branches pushed at P2, random overrides and stalls, redirects on
  a random live entry at a random instruction, and training traffic. After every
  cycle the folds and the newest 256 history bits are compared with a model
  that keeps the correct-path history as a list of blocks and computes each fold
  from its definition. In the cycle after a repair request the bypassed folds
  are compared.
- The whole prediction side at full size and at ``CfeSmallCfg``, 30,000 cycles
  each, on a synthetic program of 900 instructions of both lengths: loops,
  forward branches, jumps, indirect jumps alternating between two targets, four
  leaf functions and a chain of 40 nested calls, deeper than the return stack.
  Models of the fetch side (latency, ``p2_done`` rule, flush), pre-decode
  (missed jumps, taken slots with no branch, ends inside an instruction), the
  queue (random write width, delivery point) and the back end (random rate,
  mispredicts, exceptions with resume, commits) run around it, with random patch
  restarts and one reset halfway through, after which every model starts again
  and fetch resumes at the boot address. The back end checks every delivered
  instruction against the program order, so a lost, repeated or wrong-path
  instruction fails. The history model follows the P2 blocks and the redirects
  that act and checks the folds every cycle.
- The assertions of the modules: pointer order, no write into a full FTQ, one
  redirect per cycle, ``p2_done`` only on written entries, an offered block held
  until taken, the new block offered two cycles after a back-end redirect, write
  buffer bounds, one micro-BTB entry per slot, BTB branch order.

With seeds 1 to 6 all three parts pass.

.. list-table::
   :header-rows: 1

   * - Per run (seeds 1 to 6)
     - Full size
     - ``CfeSmallCfg``
   * - instructions checked
     - 25,200 to 26,100
     - 18,300 to 19,000
   * - back-end mispredicts
     - 1,070 to 1,097
     - 1,462 to 1,501
   * - pre-decode redirects
     - 477 to 531
     - 473 to 488
   * - overrides
     - 4,573 to 4,709
     - 4,029 to 4,155
   * - exceptions
     - 58 to 78
     - 37 to 56
   * - passes through the 41st call level after the reset
     - 22
     - 16
   * - history checks
     - about 26,550
     - about 27,900

The standalone part runs about 21,000 blocks and 2,200 repairs per seed.
Hand-made faults in the carried halfword skip, the rewind inside an entry, the
history replay and the second fold shift were each caught. The small
configuration found a wrong occupancy count for a power-of-two queue, which is
fixed.

Not tested here: prediction accuracy and the override rate on real programs (the
synthetic program overrides about one block in four, mostly on short loops with
alternating directions, which the micro-BTB counters cannot follow), the loop
exit mark at P0 (it rarely fires because the micro-BTB seldom predicts the loop
branch taken at the exit iteration), the expected count of return mispredicts
after an overflow, the hit rate of the indirect table (it is exercised but not
measured), and the interaction with the real fetch units, which the top-level
tests cover. The BTB keeps two branches per window, so windows with more
branches (dense call and return code) miss on the later ones and pay a
pre-decode redirect or a mispredict.
