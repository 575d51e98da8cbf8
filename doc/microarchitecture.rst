Microarchitecture
=================

The fetch unit is decoupled. A branch predictor runs ahead of fetch and writes
fetch blocks into a 48-entry fetch target queue (FTQ). The fetch side takes the
blocks in order and turns them into micro-ops along one of two paths:

- the stream path, which reads whole decoded windows from the micro-op cache and
  leaves the instruction cache data arrays and the decoders idle
- the build path, which reads the instruction cache, pre-decodes and decodes, and
  fills the micro-op cache on the way

Instructions that expand past two micro-ops run from the microcode sequencer,
whose ROM can be patched in the field. Every micro-op passes through one 64-entry
queue to rename.

.. code-block:: text

                  redirect_i  commit_i
                      |          |
        +-------------v----------v---------------+
        |  cfe_nfp   cfe_dirp   cfe_rasind       |   P0 - P2
        |        \      |       /                |
        |         cfe_ftq (48 blocks)            |
        +-------------------+--------------------+
                            | fetch blocks, flush
        +-------------------v--------------------+
        |  cfe_uop_cache (front end, tags, data) |----> stream -----+
        +-------------------+--------------------+                  |
                            | build-mode blocks                     |
        +-------------------v--------------------+                  |
        |  cfe_icache + cfe_itlb   <--> AXI4, PTW|                  |
        +-------------------+--------------------+                  |
                            | 32-byte windows                       |
        +-------------------v--------------------+    fills         |
        |  cfe_predecode -> cfe_decode (6 wide)  |---------> uop $  |
        +---------+-------------------+----------+                  |
                  | routine starts    | micro-ops                   |
        +---------v----------+        |                             |
        | cfe_useq, cfe_patch|<-- APB4|                             |
        +---------+----------+        |                             |
                  |                   v                             v
        +---------v-------------------------------------------------+
        |  cfe_uop_queue (64 entries, mode, power enables)           |--> rename, 8 wide
        +------------------------------------------------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Notes
   * - Next-fetch predictor
     - ``cfe_nfp``
     - 64-entry micro-BTB, 4,096-entry 4-way BTB, P0 to P2 pipeline and override
   * - Direction predictor
     - ``cfe_dirp``
     - 8K bimodal, 6 tagged tables of 1K, loop predictor, speculative history
   * - Return and indirect
     - ``cfe_rasind``
     - 32-entry return stack, 512-entry indirect target table
   * - Fetch target queue
     - ``cfe_ftq``
     - 48 blocks, redirect arbitration, restart state, training at commit
   * - Micro-op cache
     - ``cfe_uop_cache``
     - 64 sets by 8 ways of 8 slots, fetch front end, fill buffer, invalidation
   * - Instruction cache and ITLB
     - ``cfe_icache``, ``cfe_itlb``
     - 64 KiB 4-way VIPT, way predictor, 8 MSHRs, prefetch, 48-entry ITLB
   * - Pre-decode
     - ``cfe_predecode``
     - Byte buffer across blocks, 6 instructions per cycle, early redirect
   * - Decoders
     - ``cfe_decode``
     - Compressed expansion, cracking, pair fusion, encoding match
   * - Microcode sequencer
     - ``cfe_useq``
     - 2,048-word ROM, 4 micro-ops per cycle, repeat counts
   * - Patch unit
     - ``cfe_patch``
     - APB4 slave, 32-entry CAM, 8 encoding matches, 512-word patch RAM, commit
   * - Micro-op queue
     - ``cfe_uop_queue``
     - Ordered delivery from three sources, mode, clock and data enables

Shared pieces are the package ``cfe_pkg``, the RAM wrappers ``cfe_ram_1p`` and
``cfe_ram_1r1w``, the clock gate ``cfe_clock_gate`` and the FIFO ``cfe_fifo``.
No unit instantiates the FIFO at present. It drives its output from its flops,
lowers ``in_ready_o`` when full and drops a push in a flush cycle.
Every table size is a field of the configuration struct, and ``CfeSmallCfg``
elaborates the same RTL at reduced sizes.

Fetch blocks and the delivery point
-----------------------------------

A fetch block starts at any halfword and ends at the first of its window end, its
first predicted-taken control transfer or its second conditional branch. It
never crosses a 32-byte window. The FTQ hands blocks to the fetch side with the
first byte to deliver and the last halfword at which an instruction of the block
may start.

We keep one rule for nearly every flush of the fetch side. Whatever the cause
(P2 override, pre-decode redirect, patch restart, back-end redirect), the fetch
side drops everything it holds and the FTQ presents blocks again from the
delivery point, the end of the youngest instruction written into the micro-op
queue, or from a claimed routine (see Microcoded instructions). The queue itself
is emptied only by a back-end redirect. This keeps the
override and patch cases simple at the cost of refetching the few blocks that
were in flight behind the delivery point. Because a block's micro-ops enter the
queue only after its P2, an override never has to take back a queued micro-op.

A further exception saves a refetch on the instruction cache path. Pre-decode
raises its redirect only after it has handed decode the block's instructions up
to the redirecting slot, in as many decode groups as they need, the slot
carrying the new prediction. The flush that follows then reaches only the
micro-op cache front end, the instruction cache and pre-decode, so none of
those instructions is fetched again. A missed return with instructions of its
block before it is cut before the return, whose block is fetched again from it,
because its target comes from the return stack checkpoint. A missed return that
starts a block predicted not taken is handed on as the whole head, with the
block's target, which the predictor fills with the return stack top at the
block start. The full flush remains for a missed return that starts a block
predicted taken, for a redirect slot with no instruction of the block, and for a
32-bit instruction at halfword 15 that was predicted as 16-bit.

The micro-op cache raises its redirect when the compaction buffer takes the
last part of the block up to the cut, so that part is offered to the queue no
earlier than the cycle in which the FTQ first sees the redirect. The full flush
follows two cycles later. With the queue taking a group per cycle the block has
been written by then, and nothing of it is fetched again, unless a routine
shares the block's last stream group with the cut (see the micro-op cache
notes).

After a back-end redirect that restarts prediction the micro-op cache reads its
tags in the next cycle from the registered restart address and waits for the
first block, whose prediction it takes straight from P1 in whatever cycle P1
sends it. A predictor stall or a full FTQ can hold the block back for any number
of cycles. While the lookup waits, fills keep off the tag port and nothing else
reads it, so the tags stay on the RAM outputs and the block is compared in its
arrival cycle. The first block stays the first block until the fetch side takes
it or another flush comes. Every later block waits for its own P2 before it is
accepted, until the first micro-op is delivered. An exception restarts no
prediction and starts no lookup.

From the take of the first block until its P2 has finished, the FTQ raises
``first_p2_o`` from a flop. In each of those cycles the micro-op cache reads the
block's tags again and the FTQ copies the P2 block, so the last read and the last
copy are those of the P2 cycle, however long P2 was held. When that P2 changes
the block's end, the override flush in the next cycle offers the block again from
the copy (``refetch_o``). The lookup compares it in the flush cycle against the
tags read in the P2 cycle, and on a miss its request enters the instruction cache
in the same cycle, which takes that one request after emptying its queue. The
override then costs 2 cycles instead of 3, whenever its P2 finishes. A micro-op
cache fill waits while the lookup holds the tag port for the first block, from
the flush until the block's P2 has finished, and in the redirect cycle its tag
read is stopped at the arrays. A flush between the take and the P2 ends
``first_p2_o``. An override of the first block after such a flush (a patch
restart holds P2 for a cycle and flushes) reads the tags again in its flush
cycle and offers the block a cycle later. A patch restart before the take ends
the first-block handling too. Its rewind offers the block from its entry once
its P2 has written it, as a later block.

A first block that misses the micro-op cache, is predicted not taken and ends at
halfword 15 also asks for the next window, so that a 32-bit first instruction
there does not wait for the next block's P2. Pre-decode takes only the upper half
of a straddler from that window and drops the rest, and it keeps the block's
carried end, so the next sequential block still starts after the 2 bytes.

A 32-bit instruction that starts at byte 30 ends 2 bytes into the next window.
Both paths start the next sequential block after those 2 bytes, and the delivery
point carries them across a rewind.

Microcoded instructions
-----------------------

Decode and the micro-op cache pass a microcoded instruction on as one placeholder
lane, and send its start to the sequencer in program order, from the decode 2
registers or from the micro-op cache data stage. The queue writes the lanes before the
placeholder, then the sequencer's routine until its last micro-op, then goes on.
The placeholder never reaches rename. This lets the sequencer's Q0 overlap the
rest of the pipeline while keeping one ordered write port into the queue.

A routine that the queue waits for can be claimed, so that a flush caused by a
younger instruction does not drop it and fetch it again. The queue offers the
routine from the cycle it takes the placeholder until it writes the routine's
last group, while the sequencer holds it. The FTQ takes the claim in a cycle with
no flush, back-end redirect, patch restart or delivery, once the entry has passed
P2 and every pre-decode or micro-op cache redirect that can still act (at the
inputs, held or picked) names a later instruction. While the claim is valid, a
pre-decode, micro-op cache or override flush keeps the routine in the sequencer
and in the queue, lets it write in the flush cycle, and rewinds fetch to the end
of the claimed instruction through the same logic as the delivery point. A
pre-decode flush that keeps its head reaches neither the queue nor the sequencer,
so it leaves a claimed routine, its writes and the start buffer alone. The next delivery, a
back-end redirect or a patch restart clears the claim, and the last two drop the
routine, so fetch rewinds from the delivery point and the instruction runs again
on the image that is then active.

Power
-----

In stream mode the queue lowers the decoder clock enable and the instruction
cache data-array enables. The decoder clock stays on for a flush and while the
decoders hold work, so their state always clears.

Unit notes
----------

The unit documents give the detail: prediction, instruction cache, decode and the
decode table, micro-op cache, microcode and patch registers, the coherence model,
and verification.
