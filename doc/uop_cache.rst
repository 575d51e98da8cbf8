Micro-op cache and delivery
===========================

The micro-op cache front end takes fetch blocks from the FTQ in program order,
looks each one up in the micro-op cache, and either streams its micro-ops from the
cache or passes the block to the instruction cache for the build path. The
micro-op queue takes micro-ops from the cache, the decoders and the microcode
sequencer in program order and hands up to 8 per cycle to rename. It also keeps
the delivery mode and drives the power enables of the decoders and the
instruction cache data arrays.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cfe_uop_cache``
     - flush and flash, epoch and epoch age, end of a kept block, events
   * - ``cfe_uc_lookup``
     - front end, lookup and decision (S1), instruction cache requests, tag port
       arbitration, delivery mode and build-path drain
   * - ``cfe_uc_store``
     - tag and data arrays, valid bits and source lines, replacement, fill write
       and back-invalidation
   * - ``cfe_uc_stream``
     - data stage (S2), microcode starts, the check of the block end and of
       missed jumps
   * - ``cfe_uc_fill_buffer``
     - assembly of decode's fill groups into one line group per window
   * - ``cfe_uc_compact``
     - compaction buffer between the data stage and the queue
   * - ``cfe_uc_shift``
     - packet view of the compaction buffer, the packet shifted by the slot
       offset within its line
   * - ``cfe_uop_queue``
     - 64-entry queue, source order, microcode hand-over, commit boundary,
       delivery mode and power enables
   * - ``cfe_uop_queue_store``
     - entry banks of the queue

Organisation
------------

The cache has 64 sets of 8 ways, and a way holds one line of 8 micro-op slots.
The set is VA[10:5], so every 32-byte window has its own set. A line group
holds the instructions of one byte range of a window, in up to 3 ways filled in
order, so a group holds up to 24 micro-ops. A range that needs more is not
cached. A window can have several groups, as long as their byte ranges do not
overlap, whatever the context they were filled in. This keeps two hot blocks of
one window apart when they do not share bytes, for example a function that
returns at 0x0a and another one that starts at 0x10 of the same window.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Kind
   * - Tags, one RAM per way
     - 64 x 122 bits
     - ``cfe_ram_1p``
   * - Data, one RAM per way
     - 64 x 8 stored micro-ops (984 bits)
     - ``cfe_ram_1p``, only the ways of the hit group are enabled
   * - Valid bits
     - 64 x 8
     - flops, reset
   * - Source lines, two per way
     - 64 x 8 x 2 x 6 bits (valid, way, set bits 7 to 5), of which 4,608 are
       kept
     - flops, valid reset
   * - Recently-used bits
     - 64 x 8
     - flops, reset

A cached micro-op is stored as ``cfe_uop_store_t`` (123 bits), which leaves out
the ``pc`` and ``pred_target`` of ``cfe_uop_t`` (219 bits). The fill buffer
packs each micro-op as it arrives, and the micro-ops stay in this form up to the
output register of the compaction buffer. The ``pc`` follows from the window and
the slot, and ``ftq_idx``, ``pred_taken`` and ``pred_target`` are taken from the
current block, so a cached window serves any block that enters it. Under
``SYNTHESIS`` the data RAM of a way maps to 4 macros of 64x256 instead of 7, so
the data takes 32 macros instead of 56, and the fill buffer's two entries hold
4,608 fewer flops. A microcoded instruction takes one slot that holds its
``UnitUcode`` placeholder (``imm`` is the instruction, ``aux[11:0]`` the entry
address).

The fill buffer writes five fields of the stored form as zero, and S2 keeps
them zero, so no flop or select of the cache carries them:

* ``ftq_idx`` and ``pred_taken``, which the compaction output takes from the
  block,
* ``fault``, because a group with a fault is not cached,
* ``from_rom`` and ``from_patch``, which decode never sets.

Tag fields
----------

Every way of a group carries the same window and context fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``va``
     - 37
     - VA[47:11], the window address above the set index
   * - ``asid``
     - 16
     - ASID of the fill, compared only when translated
   * - ``translated``
     - 1
     - regime of the fill: ``satp`` mode not bare and privilege not M
   * - ``priv``
     - 2
     - privilege of the fill, so a user lookup never hits a supervisor group
   * - ``pos``
     - 2
     - place of this way in its group (0 to 2)
   * - ``len``
     - 2
     - ways in the group
   * - ``count``
     - 4
     - slots filled in this way
   * - ``off``
     - 8 x 4
     - start halfword of each slot's instruction (of the second one for a fused
       pair)
   * - ``lead``
     - 8 x 2
     - halfwords from the first instruction of a fused pair to ``off`` (0 when
       not fused)
   * - ``grp_start``
     - 4
     - start halfword of the group's first instruction
   * - ``grp_end``
     - 6
     - end byte of the group's last instruction (2 to 34)

A group covers the bytes from ``2 x grp_start`` up to ``grp_end``, and all its
ways carry the same two fields, which also tell the groups of one window apart.
Source lines
------------

Every way records the instruction cache lines its micro-ops were decoded from,
so that back-invalidation can find it. The records sit in flops beside the
valid bits, because back-invalidation compares them in its own cycle. A window
can only come from two lines:

* its own line, which holds the window's bytes,
* the next line, which holds the second half of a 32-bit instruction at
  halfword 15 of the upper window of a line.

Decode fuses pairs only inside one pre-decode group, which holds one fetch block
of one window, so the first instruction of a fused pair is never in another
window or line.

The instruction cache set is PA[5+m:6] for m set bits, and PA[11:6] equals
VA[11:6] for every page size. The micro-op cache set is VA[4+k:5] for k set
bits. Its bits k-1 to 1 therefore give the low n = min(m, k - 1) set bits of the
own line (n is 5 at the full size, with 256 instruction cache sets and 64
micro-op cache sets, and 4 at the reduced size, with 16 and 64). The low n set
bits of the next line are one higher, modulo 2^n, also across a page. Every way
stores two records of fixed role, each with the line's way and the set bits of
``cfe_line_id_t`` above n (bits 7 to 5 at the full size, and bits 7 to 4, all
zero, at the reduced size).

.. list-table::
   :header-rows: 1

   * - Record
     - Bits at full size
     - Reconstructed line
   * - own
     - valid, way (2), set bits 7 to 5 (3)
     - low set bits = micro-op cache set bits n to 1
   * - next
     - valid, way (2), set bits 7 to 5 (3)
     - low set bits = micro-op cache set bits n to 1, plus 1 (only in a set
       whose bit 0 is 1)

At W1 each source line of the fill is sorted into its record by its low n set
bits. Every way that W1 writes gets both records of the fill, and a way never
keeps records of an older group. A fill with a line that fits neither record,
or two lines for one record, is not written. This cannot happen for fills of
one translation, and dropping such a fill keeps every written way findable.

Of the coherence rules, this form touches only the subset of the instruction
cache. A record names exactly one line, so back-invalidation removes the same
ways as with whole line ids. Flash, the epoch check and fills racing redirects
do not read the records.

Flop storage
------------

Every register group outside the RAMs has a reason to exist, listed here. Bits
are those of the RTL at the full size, before synthesis merges duplicate flops.
A stored micro-op counts 111 bits, because the five fields written as zero are
removed by synthesis.

.. list-table::
   :header-rows: 1

   * - Group
     - Bits
     - Reason
   * - Valid bits
     - 512
     - a way holds a group, cleared by back-invalidation and flash in one cycle
   * - Recently-used bits
     - 512
     - victim choice
   * - Source records
     - 4,608
     - back-invalidation in its own cycle (see `Source lines`_). Own records in
       all 64 sets and next records in the 32 sets whose bit 0 is 1, 6 bits
       each. The RTL declares next records in every set, and synthesis removes
       the 1,536 bits that are never written.
   * - Fill buffer micro-ops, two entries
     - 2 x 24 x 111
     - one window assembles while the one before waits for the tag port
   * - Fill buffer entry fields, two entries
     - 2 x 112
     - window, context, epoch, age, source lines, byte range and state of each
       entry
   * - S1 block and context
     - 130
     - the tag compare starts from flops, and the block is held while it waits
   * - Front-end state
     - 107
     - routing mode, carried halfword, build-path drain, wait count, epoch, age
       mark and last delivery
   * - S2 block, slot fields and stream redirect
     - 368
     - the packet stays in the data RAM outputs, so S2 keeps only its block,
       slot offsets, selection, started placeholders and the registered redirect
   * - Compaction carry
     - 7 x 111 + 102
     - rest of a packet with its block (window, target, FTQ index, taken and
       end slot)
   * - Compaction output
     - 8 x 219 + 8
     - ``uc_group_o`` leaves flops

Lookup and streaming
--------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F0
     - block accepted from the FTQ, tags of its set read from every way
   * - S1
     - tag compare, hit or miss, start and end slots, data read of the hit ways
       or request to the instruction cache
   * - S2
     - 24 stored micro-ops from the hit ways, microcode starts, check of the
       block end and of missed jumps
   * - Compaction
     - up to 8 micro-ops of whole instructions, with the block fields added,
       into an output register
   * - Queue
     - write in the cycle the compaction output is valid, visible to rename in the
       next cycle

A block hits when the valid group of its window, in the current context, whose
byte range holds the block's start halfword has an instruction that starts
there. The start is the block's ``pc`` or, for a sequential block after a
32-bit instruction at halfword 15, one halfword later. A fused micro-op stands
at its second instruction, so the lookup takes its pair to start ``lead``
halfwords earlier. A block that starts at the second instruction of a pair, or
ends between the two, misses, because the fused micro-op does the work of
both. The slots from the start to the instruction that covers ``end_slot`` are
streamed. If the group ends before ``end_slot``, the block is
split: the head streams and the rest goes to the instruction cache with its
``pc`` moved to the end of the group. A block that misses goes to the
instruction cache with its ``pc`` moved past a carried halfword. The matching
ways are found from the tags alone, and assertions check that they form exactly
one group and that the groups of one window never overlap.

The S1 decision feeds the data RAM enables and ``fetch_ready_o`` in the same
cycle, so two measures keep it short. The block's context (privilege, regime
and ASID) is captured from ``csr_i`` when the block is accepted, so the tag
compare starts from flops. The per-slot predicates (start hit, covered end, end
inside a fused pair, selected slots) are formed for every way in parallel with
the tag compare, which then only selects among them.

The compaction buffer holds a carry of up to 7 micro-ops and reads the packet in
S2 directly from the data RAM outputs, which hold while S2 waits. Each cycle it
takes the carry and then the packet, cuts after the last whole instruction within
8 lanes or right after a placeholder, and moves the rest of the packet into the
carry once it fits. Windows are joined, so 8 micro-ops per cycle are sustained
when windows average 8 or more.

Both the packet and the carry hold stored micro-ops. The carry is only refilled
from a packet once it has emptied, so all its micro-ops belong to one block, and
it keeps that block (``cfe_fetch_block_t``) once. An output group therefore mixes
at most two blocks, the carry's and the packet's. Each of the 8 output lanes
takes the block of its source and rebuilds the full micro-op before the output
register:

* ``ftq_idx`` is the block's,
* ``pred_taken`` is set when the block is predicted taken, ``slot`` equals its
  ``end_slot`` and the unit is ``UnitBranch``,
* ``pc`` is the window with ``slot`` and a zero bit 0,
* ``pred_target`` is the block's ``target`` when ``pred_taken`` is set, and zero
  otherwise.

The output register and ``uc_group_o`` keep the full ``cfe_uop_t``. The next
packet slot (the first selected slot plus the slots already handed on) comes
from flops. S2 moves the places of the packet down by the whole lines below
that slot, which only moves the one-hot way vectors of the places, and the
compaction buffer shifts the result by the offset of the slot within its line.
The lanes and the carry select from the first 15 outputs, so no lane selects
among all 24 slots. A placeholder that waits for its start has not been handed
on, so S2 finds it in the moved packet (assertion ``a_ph_in_lanes``). The
placeholder checks and the end check read the unit of every slot in its own
place.
The stored form touches no coherence rule, because it changes neither what is
cached nor when a group is written, invalidated or streamed.

S2 sends one ``cfe_seq_start_t`` per placeholder, in order, on ``start_o``. The
compaction buffer takes slots only up to the first placeholder whose start has
not been taken yet. The sequencer holds one start at a time, so each placeholder
has to reach the queue, which then drains its routine, before the next start is
taken. Decode starts the
sequencer for younger instructions through its own port, so the front end sends
no block to the instruction cache while S2 still holds a start. Otherwise the
sequencer could take a younger start first and wait on a queue that waits for
the older placeholder.

For a predicted-taken block that the group covers, S2 checks the end. If no
instruction starts at ``end_slot`` it raises ``uc_redirect_o`` with
``PdWrongEnd``; if the instruction there has no ``UnitBranch`` micro-op it raises
``PdNoBranch``. The redirect names the instruction that covers ``end_slot``
(slot, length, fall-through target) with ``taken`` = 0. The block streams up to
that instruction, and the front end then takes no block until ``flush_i``.
A placeholder there has no ``UnitBranch`` micro-op, so it raises ``PdNoBranch``
as pre-decode does for an encoding-matched instruction, and S2 never takes it
for a missed jump.
A not-taken block that ends at a branch (``end_slot`` below 15 or
``taken_kind`` not BrNone) is checked too. If the instruction covering
``end_slot`` does not end where ``taken_rvc`` says, S2 raises ``PdWrongEnd``
with the block's ``taken_kind``, so the next block never starts inside or
behind that instruction. A predicted-taken end at a branch of the other length
raises ``PdWrongEnd`` as well, with the block's ``taken_kind``, ``taken`` = 1
and the block's ``target``, so the entry is rewritten with the real length
and a call pushes the right return address.

Missed jumps
~~~~~~~~~~~~

S2 also finds the direct jumps, calls and returns that the prediction missed,
with the same meaning as pre-decode. A selected slot holds a missed jump when
its micro-op is ``UnitBranch`` with

* ``op`` JAL (``jal`` and ``c.j``), or
* ``op`` JALR, ``rs1`` x1 or x5, and no link written to x1 or x5 (a return),

and the slot is not the ``end_slot`` of a predicted-taken block. A return
writes no link when its micro-op has ``last`` set (``rd`` is x0), or when the
LINK micro-op in the next slot has an ``rd`` other than x1 and x5. A fused
``auipc`` and ``jalr`` (FUSE_CALL) writes its ``rs1`` as link, so it is never a
return, as in pre-decode.

A stored micro-op already holds every field the check needs: ``unit``, ``op``,
``rs1`` and ``imm`` (the J-immediate of a ``jal``), ``rvc``, ``slot`` and
``last``, and the ``rd`` of the LINK micro-op of a call. The line needs no new
field, and no flop is added beyond the existing redirect register.

The first missed jump of the streamed range ends the block. S2 raises
``uc_redirect_o`` with ``PdMissedJump`` and ``taken`` set. It names the jump's
slot and length, and its kind is ``BrCall`` for a ``jal`` that links x1 or x5,
``BrJump`` for another ``jal`` and ``BrRet`` for a return. The target is the
jump's PC plus the sign-extended ``imm`` for a ``jal``. A return is reported
with target 0, and the FTQ takes the target from the return stack checkpoint
of the entry. A return in the first selected slot of a block predicted not
taken is reported as ``PdFirstReturn`` instead (below). A missed jump takes
priority over the end check of the same block, and a block raises at most one
redirect.

The slots after the cut are neither delivered nor started:

* A jump or call is delivered with its LINK micro-op. S2 hands the compaction
  buffer the block cut there, predicted taken at the jump's slot with the
  jump's kind and target, so the jump leaves with ``pred_taken`` and
  ``pred_target`` set, as in pre-decode's kept head.
* A return in the first selected slot of a block predicted not taken is
  delivered like a jump, with its LINK micro-op if it has one. For such a block
  the predictor sends the return stack top at the block start in ``target``.
  S2 cuts the block after the return, predicted taken there with kind
  ``BrRet`` and the block's ``target``, so the return leaves with
  ``pred_taken`` and that target. The redirect is ``PdFirstReturn`` with
  ``br_kind`` ``BrRet``, ``taken`` set and the same target, and the FTQ
  handles it as a missed jump. A 32-bit return at halfword 15 is stored whole,
  so it follows the same rule.
* Any other return is not delivered, because its target is not known here.
  The slots before it are delivered, and a block predicted taken that starts
  at the return delivers nothing. The flush refetches the entry from the
  return, which is then predicted taken with the return stack's target.
* A placeholder behind the cut sends no start.

We first held a jump back like a return, so that a refetch after a dropped
redirect would meet the jump again. That added the redirect's round trip to
every back-end redirect whose target is a missed jump, and a straddling
``jal`` at such a target took 11 cycles to its first micro-op against at most
9. A delivered jump relies on the FTQ acting on the redirect once it is
picked (see Known issues).

The FTQ handles the redirect as one from pre-decode. It rewrites the entry,
repairs the history and the return stack (a call pushes the address after the
jump), and the flush sets the fetch pointer from the delivery point. Nothing
younger than the cut reaches the queue, and the front end takes no block
until the flush, as after any stream redirect.

S2 finds the redirect in its first cycle, which also stops S1, and holds it
until the compaction buffer takes the last part of the block up to the cut.
``uc_redirect_o`` goes out in the next cycle, and the end check's redirect waits
in the same way. That part is then offered to the queue in the same cycle, or a
cycle later when it went into the compaction carry, and never before the FTQ
sees the redirect. The flush comes two cycles after it, so a block of several
stream groups, or one whose routine lies in an earlier S2 group than the cut,
reaches the queue before the flush and is not fetched again. A block that the
queue does not take in those cycles loses its rest to the flush, and the FTQ
presents it again from the delivery point or after a claimed routine. This
happens behind a rename stall, and when the routine and the cut share the last
S2 group and the rest behind the placeholder waits in the carry while the queue
writes the routine.

A split block can carry a missed jump in its streamed head, which the end
check never did, because that needs a group that covers the end. S1 passes
the head to S2 in one cycle and raises ``ic_req_valid_o`` for the rest from
the next cycle on, which is the head's first S2 cycle. A redirect in that
cycle gates ``ic_req_valid_o`` and clears S1, so the rest is never requested
and no raised request is withdrawn.

The check runs beside the placeholder and end checks. It decodes ``unit``,
``op``, ``rs1`` and ``last`` of every place, and ``rd`` of the place after it,
from the data RAM outputs. The first missed jump limits the count and the
available slots that S2 hands the compaction buffer, and the placeholders
that may start. Its valid joins the existing redirect valid into S1's leave
and ``ic_req_valid_o``, as the end check did before. The target adder feeds
``uc_redirect_q`` and the block fields of the compaction output and carry,
never the handshake. Whether a return is delivered depends on its place only
through the first place of a not-taken block, which is decoded from flops
(``s2_first_q`` and the block's ``taken``). The cut select therefore gains one
gate and no term from the RAM outputs. The target is read from the jump's lane in S2's first
cycle, before anything of the packet has been handed on. No synthesis run covers these
paths yet.

``ic_req_extra_o`` is set for a block predicted taken at a 32-bit instruction at
halfword 15, and for the first block after a back-end redirect or a refetch when
it goes to the instruction cache, is predicted not taken and ends at halfword 15.

After a flush with ``first_valid_i`` S1 waits for the first block, holding only
its start, until ``fetch_valid_i`` brings it or another flush ends the wait. It
is ready for the block in every cycle of the wait, so the block is always taken
in the cycle the FTQ sends it (from P1, or from the rewritten entry for a kept
missed return), with its fields from ``first_blk_i``. The
tags read from ``first_pc_i`` in the flush cycle stay on the RAM outputs while
S1 waits. If a fill took the port in the flush cycle, S1 reads them again during
the wait. The block is compared in its arrival cycle and keeps the rules of the
first block (the extra window and the tag reads below) until it leaves S1.

From the take until the block's P2 has finished, ``first_p2_i`` is high, and S1
reads the block's tags again in each of those cycles from a held set, so the last
read is that of the P2 cycle. A block in S1 then can only be the first block, and
its own read again serves as well. With ``refetch_i`` in an override flush cycle,
S1 takes the block that the FTQ offers again and compares it against those tags
in that cycle. Its fields come from ``first_blk_i`` except the address, which is
the one S1 took with the first block (the window from ``s1_blk_q``, the start
from a copy that a split does not move), because the instruction cache needs the
tag bits of ``ic_req_blk_o`` before ``first_blk_i`` arrives. A hit loads S2 in the flush cycle, and a miss raises
``ic_req_valid_o`` with ``ic_req_refetch_o``. If the tags were not read in the P2
cycle, S1 holds the block and reads them first. Fills keep off the tag port while
the lookup holds it for the first block (``fill_hold``), from the flush cycle
until ``first_p2_i`` falls, and in the redirect cycle the fill's W0 read is
stopped at the arrays and repeats later, so that ``redirect_i`` stays off the
lookup's read path.

Fill buffer
-----------

Decode sends every group it hands to the queue also on ``fill_i``. The fill
buffer has an assembling entry and a write entry.

* A group that continues the assembling block (same window, not
  ``block_first``) is appended. A block that starts in the same window exactly
  where the assembled one ended, not taken, is appended too, so one group can
  hold several blocks of a window.
* The assembling entry is closed when its block ended taken or at the window
  end, when decode is idle, or when a group of another window arrives. It then
  moves to the write entry if that is free, and is dropped otherwise.
* The entry dies when a group has ``installed`` = 0, ``cacheable`` = 0 or
  another epoch, when it needs more than 24 slots or a third source line, when a
  back-invalidation matches one of its source lines, at a flash, and when its
  epoch age reaches 16 (see `Epoch age`_).
* A flush or back-end redirect drops an assembling entry that is inside a
  block. A whole block survives, because its translation is correct on any
  path.
* The context (ASID, regime, privilege) is taken from ``csr_i`` when the first
  group arrives.

The write entry is written in two cycles. W0 reads the tags of its set and W1
picks the ways and writes tags and data. The ways are chosen in this order: the
ways of the window's groups that overlap the fill and free ways, then ways whose
recently-used bit is clear, then any way. A victim way takes its whole group
with it, and every group of the window that overlaps the fill is invalidated in
any context. Groups of the window that do not overlap the fill stay. A fill
whose range a group of the window already covers in the same context is dropped
without a write, so entries at different offsets of one group do not evict it.
Replacement state is one recently-used bit per way, set for every way of a hit
or written group, and cleared in the set when all would be set.

W1 also finds the first instruction of each fused pair, because a fused
micro-op carries the slot of the pair's second instruction. Inside a fill the
pair starts where the micro-op before it ends. For the fill's first micro-op,
decode sends the start of the group's first instruction with every group
(``start_slot``), and the fill buffer keeps it with the entry. Any pair of the
fusion list can therefore head a group, whatever the lengths of its two
instructions. The fill buffer also compares ``start_slot`` with the end of the
assembled block when it appends a block of the same window.

Invalidation
------------

* ``binv_i`` invalidates, in its own cycle, every way whose source lines include
  that instruction cache line. The own record is compared in the sets whose bits
  n to 1 equal the line's low n set bits (two sets at the full size), and the
  next record in the sets whose bit 0 is 1 and whose bits n to 1, plus 1, equal
  them (one set at the full size). A record matches when its valid bit is set
  and its way and upper set bits equal those of ``binv_i.line``.
* ``redirect_i`` with ``RedirFenceI`` or ``RedirSfenceVma``, and
  ``patch_swap_i``, clear every valid bit (flash).
* ``epoch_o`` steps at every flash and at every back-invalidation. A window that
  left the instruction cache before a back-invalidation may still be in
  pre-decode or decode, where no buffered fill can see the invalidation. Its
  fill carries the older epoch and is not written.

Epoch age
~~~~~~~~~

The epoch is 4 bits and comes round again after 16 steps. A window held in
decode across 16 steps (rename stalls decode while prefetches and misses keep
installing lines) would carry a current epoch again, and its stale micro-ops
would be written. We therefore bound the number of steps a fill can have seen
and drop the fill when the bound reaches 16.

* The front end keeps ``age_q``, an upper bound on the epoch steps since the
  oldest window in the build path left the instruction cache. It saturates at
  16.
* ``age_q`` returns to 0 when the build path is flushed (``flush_i`` without
  ``flush_keep_i``) or has drained (the same drain check as the delivery mode,
  below). A flush that keeps leaves the kept head in decode, so it does not
  restart the count.
* Otherwise it is refreshed by a marked block. The first block sent to the
  instruction cache while no mark is pending becomes the mark, and counts the
  steps from the cycle it is sent. When ``deliver_i`` reaches the mark's end,
  every window still in flight belongs to a younger block, so ``age_q`` takes
  the mark's count and the next block sent becomes the new mark.
* Each fill buffer entry keeps its own count. It takes ``age_q`` when a group
  arrives (the larger of the two when appending) and steps with the epoch. An
  entry whose count reaches 16 dies, and the write entry is only requested
  while its count is below 16 (assertion ``a_no_worn_fill``).

In steady build mode the bound is refreshed at every mark, so fills are lost
only when 16 lines are installed while one block crosses the build path.

Order of colliding requests
---------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Fill and lookup in one cycle
     - The fill wins the tag port (W0 and W1). A block accepted in W0 at the
       set that W0 reads takes that read. Any other block accepted in those
       cycles reads its tags again, and a block whose set W1 writes reads them
       again after the write. In build mode a block that found the port busy
       goes to the instruction cache.
   * - Fill write and data read in one cycle
     - The data read waits, S1 holds.
   * - Back-invalidation and lookup in one cycle
     - The lookup sees the valid bits before the invalidation.
   * - Back-invalidation against a buffered fill
     - The fill dies in that cycle, also in its W1 cycle, where the write is
       suppressed.
   * - Back-invalidation of another line in a W1 cycle
     - The ways that W1 writes are valid after the cycle and hold the fill's
       records, whatever line their old records named. Other matching ways are
       cleared.
   * - Flash against a buffered fill
     - The fill dies, also in its W1 cycle, where the write is suppressed, so
       every valid bit is clear after a flash cycle. Fills still in decode fail
       the epoch check.
   * - Flash against a lookup
     - fence.i and sfence.vma arrive as back-end redirects, which empty the
       pipeline in the same cycle. After a patch swap the queue takes nothing
       until the flush that follows.

Delivery mode
-------------

The front end routes blocks (``fe_build_o``), and the queue keeps the delivery
mode, which says which source it drains (``stream_o``).

* Stream to build: a block that misses or is split sends the front end to
  build at that block and offset. The queue moves to build once the cache path
  (S2, compaction buffer and its output) is empty, because those micro-ops are
  older than anything decode produces.
* Build to stream: in build mode every block is still looked up. A block that
  hits in full switches back once the build path has delivered everything older
  and the queue is in build mode. The front end records the FTQ index and
  ``end_slot`` of the last block sent to the instruction cache, and the build
  path has drained when ``deliver_i`` has reached that block's end and decode
  is idle. An aligner that holds the first half of a straddler has not
  delivered the straddler, so this also covers the partial instruction.
* A hit waits for the drain until 24 cycles in a row pass without a delivery,
  and does not wait when the last block sent to the instruction cache ran to the
  window end and decode has been idle for two cycles, because then the missing
  half of a straddler may only come with this very block. A loop of microcoded
  instructions can hold several iterations in the build path, which take longer
  than 24 cycles to drain while they still deliver. A hit that stops waiting
  is sent to the instruction cache like a miss and never switches the mode, so
  only a drained build path returns the front end to stream. A group that
  waits on ``uc_*`` when pre-decode keeps a head was therefore streamed before
  the build path started (``a_keep_older``), and it stays offered through that
  flush (``a_keep_holds_group``). The rest of a block cut there is still
  delivered before any younger block.
* Any flush or back-end redirect returns both to stream, except a flush that
  keeps (``flush_keep_i``), which reaches neither the queue nor decode and leaves
  the mode to the drain check. The first block after such a flush is looked up
  as after any flush once the kept head has drained. A full hit streams and a
  partial hit is split, and both wait for the drain by the rules above. A kept
  missed return comes with ``first_valid_i`` (see Redirects in the prediction
  notes), so its tags are read in the flush cycle.
* ``fe_build_o`` is registered. A block that switches back to stream followed at
  once by a block that misses then still gives the queue one cycle of stream
  mode, in which it turns to the cache source and drains it before it follows
  the front end to build again.

The carried end is tracked from the tags in stream mode. In build mode the
aligner keeps it, and blocks go to the instruction cache unchanged. Every block
that enters S2 drops the aligner's carried end (``streamed_o``), because a block
streams only once the build path has delivered every older block, and the next
block that reaches the aligner then follows the streamed one. The front end
still needs it for the lookup that switches back, so it takes it from the
delivery point: when ``deliver_i`` reaches the end of the last built block with
an end byte of 34, the next sequential block is looked up from halfword 1.

Micro-op queue
--------------

The queue holds 64 micro-ops in 8 banks by index, written 8 and read 8 per
cycle. Every bank is a RAM wrapper (``cfe_ram_1r1w``) of its own. On a write,
bank b takes lane (b - write pointer) mod 8 and writes one row.

The registered read data of the banks is the output group. In a cycle in which
the group on the output is taken, or the output is empty, each bank reads the
row that holds its entry of the next group, which starts at the head pointer
(the first entry not yet on the output). In the next cycle one rotation by the
group's start puts the 8 bank outputs in lane order on ``uop_o``. No lane selects
among all 64 entries. In any other cycle the banks do not read and hold their
outputs, so the group stays stable while rename holds it. The wrappers are
built write-first, and an entry written in the cycle of its read is returned
from a copy of the write data. Each bank takes at most one write and one read
per cycle, because the 8 lanes of a write or of a group fall in 8 different
banks.

A bank is as deep as the queue when a bank of that depth is over the 4,096 bits
that the wrapper keeps in flops. At full size every bank then has 64 rows of
218 bits, and the wrapper places it in four ``fakeregfile_64x64`` macros. A bank
of 8 rows in flops costs about 50 cells per bit of its width, which the macros
remove. In ``CfeSmallCfg`` a bank of 16 rows would stay in flops, so it keeps 2
rows (16 entries over the 8 banks).

The write and read pointers run over all the slots of the banks as a ring (512
at full size, 16 in ``CfeSmallCfg``) and carry one bit above the ring index, so
the entries in use are the difference of the write and read pointers without
ambiguity in both builds. At most ``uop_queue_entries`` slots are in use. The
space check compares the entries in use with ``uop_queue_entries``, not with the
ring size. The proof runs on ``CfeSmallCfg``, where the ring and the queue have
the same size. The full-size ring is covered by the unit test and the top-level
tests, with an assertion that the entries in use never exceed
``uop_queue_entries``.

The read address of the banks comes from the head pointer register alone.
``uop_ready_i`` and ``redirect_i`` reach the read enable, and the write of the
cycle reaches the write-first compare and the count of the next group. These
paths end at ``ren_in`` of the 32 macros and at flops, and ``make synth`` times
them (see Synthesis and timing).

``uop_o.valid`` comes from a register of the group's count. The next group
holds the entries that were visible from the head pointer at the start of the
read cycle, at most 8. When none of them waits, a write that becomes visible in
the read cycle joins the group instead, behind the hidden routine entries that
it completes, and the write-first banks return it, so a micro-op can reach
rename in the cycle after its write. A write behind waiting entries waits for
the next read. This keeps the groups that rename sees as they were with an
output register. The banks could also pack such a write behind the waiting
entries, but two short routines then end in one group, and the routine rate
measurement of the testbench cannot tell their micro-ops apart. Lanes past the
valid prefix show what their banks last read and have no meaning.

A back-end redirect empties the queue in the next cycle. The group shown in
the redirect cycle is not counted as taken, and rename discards it.

Entries
~~~~~~~

An entry holds the whole micro-op except ``pc[0]``. The PC and the predicted
target are kept with every entry, not once per fetch block, so a write needs
room for its entries and nothing else. Because a group that does not fit is
written in part (see Partial writes), the queue fills to 64 behind a rename
stall whatever the shape of the windows and groups.

In the fetch unit the FTQ holds at most 48 blocks, and no block commits while
rename stalls, so blocks of one micro-op each stop the queue at 48 micro-ops.
Blocks of two or more micro-ops fill it to 64.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Reason
   * - compact micro-op (``cfe_uop_store_t``)
     - 123
     - every field goes to rename
   * - ``pc[47:1]``
     - 47
     - the PC of the micro-op. It is kept whole because the micro-ops of a
       trap-entry routine carry the trap PC with the slot of the instruction
       that the redirect named, so ``pc[4:1]`` can differ from ``slot``.
       ``pc[0]`` is always zero and is not stored.
   * - ``pred_target``
     - 48
     - the predicted target, zero unless ``pred_taken`` is set

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Bits
   * - Entry banks
     - 8 banks of 64 rows by 218 bits, four ``fakeregfile_64x64`` each (the
       last 38 bits of the fourth macro are tied to zero and never read)
     - 13,952 per bank
   * - Write-first copies
     - one word and a flag per bank
     - 1,752

Block records sized from the configuration would need one record per entry in
the worst case. The FTQ depth does not bound them, because a block that holds a
microcoded instruction takes up to three records (the lanes before it, the
routine with its whole PC and the lanes after it) and a trap-entry routine takes
one with no block. 64 records of 96 bits in 8 banks that each take a write per
cycle would be 16 more macros, and entries of 123 bits and a record index would
still take three macros per bank, 40 macros against 32. The records would also
keep the record write selection (one of 8 starting lanes per record bank), the
record read selection in every lane and the count of free records, which the
per-entry scheme does not have.

Write rules
~~~~~~~~~~~

One source writes entries per cycle, and only while its turn has come:

* The cache source in stream mode and the decoders in build mode, one group at
  a time, in part when it does not fit. A group with a placeholder writes the
  lanes before it, and the queue then takes sequencer groups until one with
  ``last``.
* A group that holds nothing but a placeholder writes no entry. It is taken in
  the same cycle as the sequencer group that ends the routine before it, as
  long as that group has no ``serialize`` or fault micro-op. Back-to-back
  microcoded instructions then leave the queue without a gap between their
  routines.
* After ``RedirException`` the queue takes the trap-entry routine from the
  sequencer. Its micro-ops have no fetch block, so the P2 rule does not apply to
  them and they do not move the delivery point.

.. list-table::
   :header-rows: 1

   * - Rule
     - Behaviour
   * - P2
     - a group is written only if ``p2_done_i`` is set for the FTQ entry of
       every lane
   * - Flush or redirect
     - no write in a cycle with ``flush_i.valid`` or ``redirect_i.valid``
   * - Serialize or fault
     - after a micro-op with ``serialize`` or a fault, no write until the next
       back-end redirect
   * - Space
     - a group is taken once the queue has room for all of its lanes not yet
       written. With less room the queue writes as many of them as fit and
       keeps ready low
   * - Commit
     - with ``commit_pending_i``, once ``seq_idle_i`` and no routine partly
       written, ``commit_boundary_o`` is raised for one cycle, and nothing is
       written from that cycle until the ``FlushPatch`` flush or a back-end
       redirect
   * - Delivery point
     - ``deliver_o`` names the youngest instruction whose last micro-op was
       written this cycle, end byte = 2 x slot + 2 or 4. The write that shows a
       routine early also names its instruction (see Partial writes)

Partial writes
~~~~~~~~~~~~~~

A source offers a group and holds it with its data until the queue raises
ready, as every handshake of the block does. When the lanes of the group not
yet written do not fit, the queue writes the leading ones that fit into the free
entries and leaves ready low. It counts the lanes already written in a register
(``part_q``), and the next write of the same group starts at that lane. Bank b
then takes lane (b - write pointer + ``part_q``) mod 8, and its row is computed
from the write pointer as before. The queue raises ready in the cycle it writes
the last lanes, and clears ``part_q`` then.

The source therefore never moves the rest of a group. A source that shifted its
rest down to lane 0 would put a shifter into the compaction output of the
micro-op cache, on the S2 path, and into decode and the sequencer. In the queue
the lane offset comes from a register, and the take check compares the count of
the group with the free entries plus ``part_q``, a sum of registers, so the
paths from the source groups get no deeper.

The count of a group is its lanes that write entries. A placeholder writes
none, so a group with a placeholder is taken, and ``part_q`` cleared, in the
cycle that writes its last lane before the placeholder, and a group that holds
only a placeholder is taken with no free entry. The sequencer's first group of
a routine therefore always starts at lane 0.

Only one source writes until its group is taken, so one ``part_q`` serves all
three. The sources drop their groups on a back-end redirect and on every flush
that reaches the queue, and the queue clears ``part_q`` in those cycles. A
pre-decode flush that keeps its block's head reaches neither the queue nor the
group on the cache or decode output, so the count stays valid across it.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - One free entry
     - the lane at ``part_q`` is written and ``part_q`` steps by one. The rest
       is written once rename frees entries, in as many parts as the room allows
   * - Back-end redirect after a split
     - the queue empties in the next cycle and ``part_q`` is cleared. The cache
       and the sequencer drop their groups in the redirect cycle, decode in the
       cycle of the FTQ flush that follows, and the queue writes in neither
   * - Fetch-side flush after a split
     - the written lanes stay, because they hold whole instructions that moved
       the delivery point, and the FTQ presents again from that point. A hidden
       first micro-op of a cracked instruction is removed (see below)
   * - Split across a hand-over
     - the queue moves to build only when the cache output is empty, so the rest
       of a split cache group is written first. The front end returns to stream
       only once the delivery point has reached the end of the last built block
       and decode is idle, so the rest of a split decoder group is written first.
       A hit that stops waiting for the drain goes to the instruction cache and
       does not switch (see Delivery mode). The queue also stays in build while
       a decoder group is written in part, whatever ``fe_build_i`` shows
   * - Sequencer
     - groups of up to 4 micro-ops split in the same way. Their entries are
       hidden until the routine's last micro-op is written anyway, unless the
       routine is shown early. The routine ends, and a group that holds only a
       placeholder is taken beside it, only in the cycle that takes the group
       with ``last``
   * - Commit boundary
     - nothing is written from the boundary cycle on, and the ``FlushPatch``
       flush drops the rest of the group like any fetch-side flush
   * - Serialize or fault
     - the stop starts with the write that holds the micro-op, and the rest of
       its group is never written. The group stays offered and untaken until
       the back-end redirect or a fetch-side flush. A serialize micro-op ends its
       routine and so its sequencer group, and pre-decode sends nothing after a
       fetch fault. Lanes behind an illegal instruction in a decoder group are
       written with it when they share its write, as they were before partial
       writes

A write may split the two micro-ops of a cracked instruction. Rename sees
entries only up to the end of the last whole instruction written (the last lane
with ``last``), so the first micro-op stays hidden until the second one is
written, as the micro-ops of a routine do. The delivery point moves only on a
micro-op with ``last`` in any case. A fetch-side flush that meets such a hidden
micro-op moves the write pointer back to the visible pointer, and the FTQ
presents the instruction again from the delivery point, so neither micro-op is
lost or repeated. A back-end redirect empties the queue anyway. At most one
micro-op is hidden this way, and it never holds up the output, because the
entries ahead of it stay visible.

The sequencer drops its routine on a fetch-side flush, unless the FTQ has claimed
it (below). To keep the stream free of duplicates, the micro-ops of a routine are hidden from rename until its last
micro-op is written, and a fetch-side flush that meets a partly written routine
removes those micro-ops again. The refetched instruction then starts its routine
anew. Two kinds of routine are shown early instead: the first routine after a
back-end redirect, when it belongs to the redirect target, and a routine too
long to hide. No ROM routine is long enough to reach the limit below at full
size (the longest, trap entry, has 13 micro-ops), so only a patched routine is
shown for its length.

We show the first routine after a redirect at its first sequencer write, the
write that leaves it partly written, because a fetch-side flush never has to
remove it and hiding it costs a cycle of the redirect latency. A flag
(``fresh_q``) is set by a back-end redirect of any kind but ``RedirException``,
cleared by an exception redirect and cleared by the first write of an entry. A
placeholder-only group writes no entry, and fetch-side flushes leave the flag
alone. The show takes the flag only in sequencer mode, so the cycle that takes
the placeholder never shows anything. When the routine's first sequencer write
finds the flag set, its placeholder is the oldest lane taken since the redirect,
so the routine belongs to the instruction at the redirect target. The reasons it
never has to be dropped are these:

* That instruction is on the correct path, and every fetch-side flush rewinds to
  the delivery point, which the show has moved past it, or to a later claim.
* No pre-decode or micro-op cache redirect can name an older instruction. One
  that names this instruction (a wrong or missing branch at a taken end) leaves
  it in its block, because a placeholder is never taken for a missed jump or
  return.
* The placeholder is taken only once its block has passed P2. The override flush
  of that block comes in the cycle its ``p2_done_i`` bit rises, and the queue
  writes nothing in a flush cycle, so the override has acted before the
  placeholder is taken. Later blocks are fetched again after the routine.
* The commit boundary needs an idle sequencer and no open routine, so no patch
  swap falls inside the routine and ``FlushPatch`` never meets it. A flush before
  the first write writes nothing, and the FTQ, whose delivery point is still
  fresh, presents the redirect target again, so the flag stays valid.

The show then works as for a long routine (below). ``deliver_o`` names the
instruction in the show write, ``seq_keep_o`` is high from the next cycle until
the group with ``last`` is taken, and the claim offer falls. The queue is empty at
the show, so the first group is written whole and reaches rename in the next
cycle. A routine of one sequencer group is written whole anyway and is not
affected. Every other routine, and every trap-entry routine, is hidden as before.
A patched routine with no end word that is shown this way holds a pending commit
until the next back-end redirect, as a long one does once shown.

A routine with more than ``uop_queue_entries`` - 4 micro-ops hidden (60 at full
size, 12 in ``CfeSmallCfg``) is shown early to avoid a deadlock. The write that
passes the limit makes the whole routine written so far visible, and every
later write of the routine is visible at once. The queue raises ``deliver_o``
in the show write with the routine's instruction (its ``ftq_idx`` and the end
of its slot), although no micro-op with ``last`` is written. The instruction
then counts as delivered, and a later fetch-side flush makes the FTQ present
again from the instruction after it. The write with ``last`` raises the same
point once more, which the FTQ and the drain check take as no change.

``seq_keep_o`` is high from the cycle after the show write up to and including
the cycle that takes the group with ``last``. A back-end redirect clears it at
the end of its own cycle, so it is low in the ``FlushBackend`` cycle that
follows. While it is high:

* a fetch-side flush (pre-decode, P2 override or patch commit) leaves the
  routine open in the queue, keeps ``part_q`` and removes no entry,
* the sequencer keeps every stage that holds the shown routine and the group it
  offers, and drops the start buffer and any younger routine,
* the queue goes on taking sequencer groups until the one with ``last``.

Only a back-end redirect or reset drops a shown routine. Nothing younger than
the routine can be in the queue while it is written, because the queue takes
only sequencer groups until the routine ends, so the refetched instructions
line up behind it. A flush meets the show write only when it keeps a
claimed routine (below), and the FTQ then counts that delivery, because the queue
writes nothing else in a flush cycle.

The queue offers the routine that it waits for on ``claim_offer_o`` (the
instruction's ``ftq_idx`` and end byte, taken from the placeholder lane). The
offer starts in the cycle that takes the placeholder and lasts until a write
reaches the routine's last group, while the sequencer is busy, the queue is not
in trap mode and the routine is not shown early. It is dropped in every cycle
with a delivery. While ``claim_i`` is high, a pre-decode, micro-op cache or
override flush raises ``seq_keep_o`` in its own cycle, removes no entry, keeps
sequencer mode and ``part_q``, and lets the routine write in the flush cycle.
The source group that held the placeholder is gone after such a flush, so a
routine that ends in the flush cycle takes no placeholder with it. A patch
restart or a back-end redirect clears the claim first, so those flushes drop the
routine as before. A pre-decode flush that keeps its head reaches neither the
queue nor the sequencer. It raises no ``seq_keep_o``, delays no write and keeps
the start buffer, whether a routine is claimed or not, so a keeping flush in the
cycle of a claimed routine's last write changes nothing.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - Pre-decode redirect or P2 override in the cycle after the show
     - ``seq_keep_o`` is high, the routine continues, and the FTQ presents
       again after the routine's instruction, because the show moved the
       delivery point in the cycle before
   * - Fetch-side flush in the cycle of the routine's last write
     - the write waits for the cycle after the flush, with the routine kept
   * - Fetch-side flush in the cycle after the last write
     - ``seq_keep_o`` is low and the delivery point is already past the
       instruction. A routine opened by a placeholder-only group taken beside
       the last write is an ordinary hidden routine, so the queue closes it,
       the sequencer drops it and its instruction is fetched again
   * - Micro-op cache kill
     - it stays inside the micro-op cache and reaches neither the queue nor the
       sequencer
   * - Back-end redirect during the rest of the routine
     - the queue empties, the sequencer drops every stage, and ``seq_keep_o``
       falls. An exception redirect starts its trap-entry routine as usual
   * - Patch commit pending
     - the boundary needs an idle sequencer and no open routine, so it waits for
       the routine's end. The ``FlushPatch`` flush therefore never meets a
       shown routine
   * - Fault or serialize in the rest of the routine
     - the queue stops at that write as for any routine, and the back-end
       redirect drops the rest. A fetch-side flush before that redirect keeps
       the stop and the routine
   * - Stream or build mode at the show
     - the cache and decode groups are dropped by the flush in either mode, and
       the mode register is not involved
   * - Group written in part at the show
     - the sequencer holds its group unchanged across the flush, so ``part_q``
       stays valid. No cracked pair can be hidden at the show, because the
       routine follows whole instructions

A trap-entry routine over the limit is shown and raises ``seq_keep_o`` in the
same way, but it moves no delivery point. It is never met by a pre-decode or
override flush, because the FTQ is idle from an exception redirect until the
next redirect.

A patch commit that becomes pending after an exception redirect reaches its
boundary before the trap-entry routine begins, because the sequencer is idle
and holds the trap start until the swap. The ``FlushPatch`` flush that follows
leaves the queue in trap mode, so the routine is still taken from the
sequencer when it begins.

Because a routine is hidden until its last write, a routine of more than 8
micro-ops that is not shown early needs two output groups after that write. It
reaches rename one cycle later than ceil(n/4) cycles after the instruction
before it, even when the sequencer and the queue write it without a gap.

Power enables
-------------

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``ic_data_en_o``
     - low while the queue is in stream mode and the front end routes to the
       micro-op cache
   * - ``dec_clk_en_o``
     - low in that state while decode is idle; high in any cycle with a flush or
       a back-end redirect, so decode can clear

``uops_out_o`` and ``insts_out_o`` count the micro-ops and the instructions
(micro-ops with ``last``) that rename took. ``events_o`` of the queue counts the
micro-ops written from each source and flags stream mode. All of these are
registered and report the cycle before, so no path runs from ``redirect_i`` or
``uop_ready_i`` to an output of the block. ``events_o`` of the
cache flags a hit (a block to S2), a stream-mode miss, a fill write and a
back-invalidation that removed a way.

Ports added between the two units
---------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``fe_build``
     - ``cfe_uop_cache.fe_build_o``
     - ``cfe_uop_queue.fe_build_i``
     - blocks go to the instruction cache
   * - ``uc_idle``
     - ``cfe_uop_cache.uc_idle_o``
     - ``cfe_uop_queue.uc_idle_i``
     - no micro-op in S2 or the compaction buffer
   * - ``uc_stream``
     - ``cfe_uop_queue.stream_o``
     - ``cfe_uop_cache.stream_i``
     - delivery mode of the queue
   * - ``deliver``
     - ``cfe_uop_queue.deliver_o``
     - ``cfe_uop_cache.deliver_i``
     - delivery point, for the drain check
   * - ``dec_idle``
     - ``cfe_decode.idle_o``
     - ``cfe_uop_cache.dec_idle_i``
     - decode holds no work
   * - ``uc_streamed``
     - ``cfe_uop_cache.streamed_o``
     - ``cfe_predecode.streamed_i``
     - a block entered S2 in the cycle before, so pre-decode drops its carried
       end

Timing
------

We synthesized the unit alone with ``make synth TOP=cfe_uop_cache
BUILD=build/synth_uc`` (ASAP7 slow corner, 3,125 ps, a third of the cycle
taken as budget on every input and output port). Every run maps the data
arrays to 32 macros of 64x256.

.. list-table::
   :header-rows: 1

   * - RTL
     - Worst slack
     - Total negative slack
     - Worst path
   * - Compact storage and fused heads
     - -736 ps
     - -3,261 ps
     - ``csr_i`` to ``fetch_ready_o`` through the tag compare
   * - Slot predicates per way
     - -538 ps
     - -854 ps
     - ``flush_i`` to ``fetch_ready_o`` through the compaction buffer
   * - Context from flops
     - -583 ps
     - -900 ps
     - ``flush_i`` to ``fetch_ready_o`` through the compaction buffer

In the first run the path from the tag RAM outputs to ``fetch_ready_o`` had
163 ps of slack and the one to the data RAM enables 984 ps, and the worst path
between flops was -54 ps (``csr_i`` to ``s2_started_q``). With the per-way
predicates every path that ends in a flop or a RAM pin met, with 189 ps left in
the worst. Both remaining failures run from an input port to ``fetch_ready_o``
and charge both port budgets. In the fetch unit ``csr_i`` comes from the core's
CSRs and ``flush_i`` from a flop of the FTQ. With the context taken from flops
no path from ``csr_i`` is left among the worst, the tag RAM reaches
``fetch_ready_o`` with 619 ps of slack and the data RAM enables with 1,477 ps,
and every path that ends in a flop or a RAM pin has at least 196 ps. The last
change leaves ``kill_i`` out of the compaction buffer's packet valid, so that
the flush reaches ``fetch_ready_o`` only through its direct gating. It has not
been synthesized yet. No stage was added, so the redirect latency on a hit is
unchanged.

Verification
------------

``make unit-uop_cache`` runs ``tb_uop_cache``. It drives the cache with a model
of the program, the instruction cache and decode, and drives the queue with a
model of its three sources, on fixed seeds and with assertions on.

For the cache, the testbench keeps a code region of 256 windows (four per set)
with a random layout of 16- and 32-bit instructions, straddlers, cracked
instructions, branches and microcoded instructions. A random walk over a hot
set of windows makes the blocks, with some predicted-taken ends that are wrong.
The testbench plays the instruction cache (installs with back-invalidation and
random evictions) and decode (fill groups with source lines, epoch and
installed, and the delivery point). It adds fetch-side flushes, mispredicts,
fence.i, sfence.vma, patch swaps and context changes. Every micro-op carries a
token naming its window, instruction, code version, source line installations
and context, and the checks are:

* every streamed micro-op is the next one of its block in program order, with
  the block's ``pc``, ``ftq_idx`` and prediction;
* no streamed micro-op comes from a line evicted, or a code version replaced,
  before its block was accepted, or from another context (the subset rule);
* every block is streamed, sent to the instruction cache, or split between the
  two at the end of the streamed part, exactly once, and a block sent whole goes
  at its ``pc`` or its carried start;
* a stream redirect comes exactly for a wrong predicted-taken end (no
  instruction, no branch or a branch of the other length there), of the right
  kind (the random run ends not-taken blocks at the window end only, so the
  not-taken length check is left to a directed test, and its branches are all
  conditional, so missed jumps are left to the directed tests as well);
* every microcode start matches its streamed placeholder, in order;
* with the cache output taken only in the delivery mode the queue would be in,
  no block streams while an older block is still in the build path.

The run starts with 1,500 cycles that alternate between two blocks of one
window at disjoint offsets. The first ends at a taken branch, and the second
starts one instruction after it and jumps back. After the first 500 cycles,
every block of this phase must stream from the cache. With one group per
window, as the cache was first built, 131 of the 214 blocks of this phase went
to the instruction cache and the test failed.

After the random run the testbench resets the cache and runs directed tests
that drive the ports and check the fill and lookup events.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - Epoch wrap
     - A block goes to the instruction cache and decode is held. The window's
       line and then other lines are back-invalidated (0, 16, 17 and 32 in
       all), and the fill arrives with the epoch of its read.
     - No write and a miss with 16 and 32, a write and a hit with none, no
       write with 17.
   * - Epoch age at the write entry
     - As above, with 15 steps from back-invalidations of other lines, some of
       them patch swaps in a second run. The fill arrives with ``age_q`` at 15
       and the epoch of its read, or with the current epoch in a third run. A
       back-invalidation of another line comes in its hand-over cycle, in its
       W0 cycle or not at all.
     - A write and a hit only for the current epoch without a further step.
       Otherwise no write and a miss, also when the 16th step brings the epoch
       round to the stamp in the write cycle.
   * - Back-invalidation of a buffered fill
     - The first group of a fill arrives, and its line is back-invalidated 2 or
       1 cycles before, in the same cycle or 1 or 2 cycles after.
     - No write, and the next lookup misses.
   * - Straddler with two epochs
     - The two groups of one fill carry epochs one step apart, in either order.
     - No write, and the next lookup misses.
   * - Flash against a complete fill
     - fence.i, sfence.vma or a patch swap 0 to 5 cycles after the fill.
     - No write up to 3 cycles, a miss afterwards, and one epoch step.
   * - Back-invalidation of an older group in W1
     - A group of 4 slots is cached from one line. A fill of 12 slots of the same
       window from another line takes that group's way and a free one, and the
       older group's line is back-invalidated in the W1 cycle.
     - The fill is written, and a block of its 12 slots hits. After a
       back-invalidation of the fill's line it misses.
   * - Flash in W1
     - fence.i, sfence.vma or a patch swap in the W1 cycle of a complete fill.
     - No write, and the next lookup misses.
   * - Halt after a stream redirect
     - A hit whose predicted-taken end holds an ALU instruction, with the next
       block offered.
     - A redirect, then no block accepted or looked up until the flush.
   * - Branch at the block end
     - A hit that ends on its branch.
     - The block streams and raises no redirect.
   * - Not-taken end length
     - A hit that ends not taken (``BrCond``) at a 16-bit branch at slot 2,
       predicted as 16 bits and then as 32 bits.
     - No redirect for 16 bits. For 32 bits one ``PdWrongEnd`` redirect at
       slot 2 with ``rvc`` set, ``br_kind`` ``BrCond``, ``taken`` clear and the
       target at byte 6 of the window.
   * - Taken end length
     - A hit that ends taken (``BrCall``) at a 16-bit branch at slot 2,
       predicted as 16 bits and then as 32 bits.
     - No redirect for 16 bits. For 32 bits one ``PdWrongEnd`` redirect at
       slot 2 with ``rvc`` set, ``br_kind`` ``BrCall``, ``taken`` set and the
       block's target.
   * - Missed jump
     - A hit of slots 0 to 7 whose block ends not taken at slot 7, with a
       ``c.j`` at slot 2 and ALU instructions around it.
     - One ``PdMissedJump`` redirect at slot 2 with ``rvc`` set, ``br_kind``
       ``BrJump``, ``taken`` set and the target at the window plus 4 plus the
       immediate. Slots 0 to 2 delivered, the ``c.j`` with ``pred_taken`` and
       that target, nothing after it.
   * - Missed call
     - As above with a ``jal ra`` at slot 2 (JAL and LINK with ``rd`` x1),
       and once more with a placeholder at slot 6.
     - ``br_kind`` ``BrCall``, ``rvc`` clear, both micro-ops of the call
       delivered, nothing after them, and no sequencer start.
   * - Missed return
     - As above with ``c.jr ra`` at slot 2.
     - ``br_kind`` ``BrRet`` and target 0. Slots 0 and 1 delivered.
   * - Missed return at the block start
     - A not-taken block from slot 2 to 7 with the ``c.jr ra`` of slot 2 and a
       return address in its target, and once more with a ``jalr x6, 0(ra)``
       there (JALR and LINK with ``rd`` x6).
     - One ``PdFirstReturn`` redirect at slot 2 with ``br_kind`` ``BrRet``,
       ``taken`` set and the block's target. The return delivered with
       ``pred_taken`` and that target, with its LINK micro-op, and nothing
       after it.
   * - Missed return at the start of a taken block
     - A block from the ``c.jr ra`` of slot 2 predicted taken at the ALU
       instruction of slot 5.
     - One ``PdMissedJump`` redirect at slot 2 with ``br_kind`` ``BrRet`` and
       target 0, and nothing delivered.
   * - Missed jumps with other ends
     - A ``c.j`` at slot 2 and another at slot 4. A ``c.j`` at slot 2 in a
       block predicted taken at the ALU instruction of slot 5.
     - One ``PdMissedJump`` redirect at slot 2, and slots 0 to 2 delivered.
   * - Missed straddler
     - A hit of slots 8 to 15 of an upper window whose slot 15 holds a
       ``jal`` or a ``jalr x0, 0(ra)`` of 32 bits, and a not-taken block of
       slot 15 alone with the return.
     - One ``PdMissedJump`` redirect at slot 15 with ``rvc`` clear. Slots 8 to
       15 delivered for the ``jal``, slots 8 to 14 for the return. For the
       block of slot 15 one ``PdFirstReturn`` redirect with the block's target,
       and the return delivered with ``pred_taken`` and that target.
   * - Missed jump in a split head
     - A block to slot 12 over a group of slots 0 to 7 with a ``c.j`` at slot
       2, with the instruction cache ready and not ready.
     - One ``PdMissedJump`` redirect, slots 0 to 2 delivered, and
       ``ic_req_valid_o`` never raised.
   * - Jump at the taken end
     - A hit that ends taken (``BrJump``) at its ``c.j``, and a block that
       runs past a ``jalr`` through x6 and a ``jalr ra, 0(ra)``.
     - No redirect, and every micro-op delivered.
   * - Flush with an empty front end
     - A flush after a streamed block has left.
     - No micro-op after the flush.
   * - Fused pair at the head of a fill
     - A fill that begins with c.slli and c.srli, or with lui and addi.
     - The fill is written, and a block that starts at the pair hits.

Throughout the directed tests, ``events_o.back_inval`` must never be set in a
cycle without ``binv_i``. In the missed-jump tests a delivered jump or return
must never leave ``uc_group_o`` before the cycle of its redirect.

In the epoch-age runs the last step falls in the hand-over cycle or in W0,
which is the only cycle a fill waits in the write entry, because fills win the
tag port. A step in W0 moves the epoch off the stamp in that same cycle, so the
epoch check drops the fill before its count matters. Only the hand-over runs
depend on the write entry counting the step of its hand-over cycle.

The eight micro-op cache rows of the mutant table are killed by this test. Row
25 revives an assembling fill whose line is back-invalidated. The epoch step
of that back-invalidation drops the fill anyway, so the mutant changes no
output, and it is caught by the assertion ``a_binv_kills_assembly`` in the fill
buffer, which states the source-line rule on its own.

For the queue, the checks are program order without loss or duplicates across
flushes mid-routine and back-end redirects, the P2 rule, no write after a
serializing or fault micro-op or after the commit boundary, the source of each
mode, the delivery point, and the PC and predicted target of every micro-op
against the values the testbench gave it. Blocks of the queue's stimulus share a
window now and then, and trap-entry routines carry a PC whose bits 4 to 1 differ
from their slot. Half the redirects that restart fetch land on a routine of 5 to
10 micro-ops, which the queue shows at its first write, and a flush follows
such a show more often than the base rate. While ``seq_keep_o`` is high a flush
leaves the routine with the sequencer model, which presents again from the
instruction after it. The run fails when no flush keeps a shown routine.

After the random run the queue test runs 20,000 cycles more with rename stalled
in runs of 1 to 120 cycles, between runs of 1 to 40 cycles of the random ready,
so the queue fills and writes groups in part. The sequencer holds an offered
group until it is taken or flushed, as the handshake rules require. A part
write names the youngest instruction it finishes on ``deliver_o``, and after a
fetch-side flush the testbench presents again from the first instruction that
the delivery point does not cover, as the FTQ does. The phase counts part
writes, those of the sequencer, those that end inside an instruction (from the
queue's write counts against the finished instructions), and the flushes and
back-end redirects in the cycle after a part write, which the phase raises on
purpose now and then. It fails when any of these counts is zero.

Then the test fills the queue behind a rename stall of 200 cycles, from empty,
with windows of one or two micro-ops that each have an FTQ entry and a
predicted-taken target of their own. A group holds 1, 3, 4 or 8 such windows.
Two more shapes give the first window one micro-op and every other window two,
in groups of 4 and 3 windows, so a write splits a pair when one entry is free.
The queue's write counts must add up to 64 for every shape, and the delivery
point must cover all of them but the first half of a split pair. Then all of
them must be delivered in order with their PC and target. The stall runs and
the fill shapes draw their stall lengths from a generator of their own. The
stall phase runs beside the cache test and changes its random sequence.

A directed test of the queue works five scenes behind a rename stall and
compares the micro-ops at rename with the program order of each scene:

* one free entry, where one lane of a decoder group of 8 is written and the
  rest waits until rename frees entries,
* a cracked pair that meets the one free entry, followed by a pre-decode flush,
  and again followed by the commit boundary and its ``FlushPatch`` flush. The
  pair is presented again and reaches rename once,
* a part write of 4 lanes followed by a back-end redirect in the next cycle,
  after which only the new path reaches rename,
* a routine of 6 micro-ops whose last group finds one free entry, with the next
  placeholder alone in a decoder group. That group must be taken in the cycle
  that takes the rest of the routine.

The directed test of a routine shown early (see the verification notes) also
works the first routine after a redirect. A 6-micro-op routine whose placeholder
is the first lane after a resume must raise ``deliver_o`` in its first write and
reach rename in the next cycle, and a ``FlushOverride`` one or three cycles later
must keep it, in build and in stream mode, also after a patch restart between
the placeholder and the first write. With a plain instruction ahead of the
placeholder the routine stays hidden, and the flush removes its first group. An
exception redirect in the cycle after a resume must leave its trap-entry routine
hidden, with no ``deliver_o`` and no ``seq_keep_o``.

.. list-table::
   :header-rows: 1

   * - Run (40,000 cycles, seed 1)
     - Result
   * - Cache blocks, streamed micro-ops, build blocks
     - 14,433, 26,953, 9,288
   * - Pair phase: blocks after warm-up, blocks sent to the instruction cache
     - 771, 0
   * - Fill groups, back-invalidations, flashes
     - 11,696, 1,040, 73
   * - Stream redirects, microcode starts, fill and lookup clashes on one set
     - 50, 800, 141
   * - Queue (20,000 cycles): micro-ops delivered, boundaries, redirects,
       fetch-side flushes, flushes that keep a shown routine
     - 55,351, 73, 344, 424, 39
   * - Queue stall runs (20,000 cycles): part writes, of the sequencer, inside
       an instruction. Flushes and redirects in the next cycle, flushes with a
       hidden first half
     - 292, 74, 105. 6, 61, 35
   * - Queue fill: micro-ops written with windows of one micro-op in groups of
       1, 8 and 3 windows, with windows of two in groups of 1, 4 and 3, and with
       a first window of one in groups of 4 and 3
     - 64, 64, 64 and 64, 64, 64 and 64, 64 (before part writes 64, 64, 63
       and 64, 64, 60)
   * - Queue split scenes, scenes of a routine shown early
     - 5 and 21 scenes, no error
   * - Directed tests
     - 65 runs, no error
   * - Errors
     - none, PASS

Three faults put into copies of the RTL were each caught by this test: no
roll-back of a partly written routine, no back-invalidation of the valid bits,
and no epoch check in the fill buffer. The first finding of the test was a fill
built from a line that was evicted while its window was in decode, which led to
the epoch step at every back-invalidation.

The top-level testbench found four more faults, all fixed: a switch back to
stream that the queue did not see when the next block missed at once (now
``fe_build_o`` is registered), a lost carried end when switching back after a
built straddler (now taken from the delivery point), a deadlock between a
window of several microcoded instructions and the one-deep start port of the
sequencer (now the compaction buffer releases slots up to the next unstarted
placeholder), and a miss that waited for the instruction cache and then left the
front end in stream mode.

A later check of the back-end model counts direct jumps and returns of the
correct path that arrive without ``pred_taken``. Before S2 checked for missed
jumps, the cache streamed past a ``c.j`` that is the fifth branch of its window,
which the BTB never keeps, on 299 of 300 laps of ``missed_jump_fast`` (339
back-end mispredicts), and past returns in ``straddle`` and ``uc_one_window``.
With the check, no such jump or return arrives in any of the 32 top-level tests
we ran, and ``missed_jump_fast`` has 42 mispredicts. The rate tests report the
same cycle counts and micro-op rates as before.

Only 74% of the micro-ops of ``loop_matrix`` came from the cache at first. A
window whose first instruction is the ``auipc`` of a fused pair was filled with
its group starting at the ``addi``, so the sequential block into that window
missed on every iteration, and the refill was dropped as covered. The lookup
now starts a fused pair at its first instruction. Several groups per window
came in at the same time, for two hot blocks of one window at disjoint offsets,
which replaced each other with one group per window. ``loop_matrix`` does not
have that case.

We also ran the top-level testbench with the whole fetch unit as it stood:
the random and redirect tests on all 23 programs, and the smoke, reset, patch,
encoding-match, rate and latency tests. All of them passed. The measured targets
that depend most on this unit were:

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
   * - Rate, ``loop_alu`` and ``loop_hash``
     - 7.35 and 7.30 micro-ops per cycle, 99.9% and 99.5% from the cache
   * - Rate, ``loop_matrix``
     - 6.32 micro-ops per cycle, 99.4% from the cache
   * - Redirect to first micro-op on a cache hit
     - mean 6.0 to 6.2 cycles, worst 10 (target 9 missed in the worst case)
   * - Redirect to first micro-op on a cache miss
     - mean 12.3 to 15.0 cycles, worst 20 (target 13 missed)

The routine-rate tests measure, for 50 instances of the hottest routine, the
cycles from the previous instruction to the routine's last micro-op at the
output. With one source writing per cycle, the queue refused the sequencer in
the cycle of every placeholder-only group. Taking that group beside the last
sequencer group of the routine before it removes the gap.

.. list-table::
   :header-rows: 1

   * - Measurement
     - One source per cycle
     - Placeholder beside the routine end
     - Target
   * - ``routine_rate_vector``, routine 0x040 (7.1 micro-ops), mean cycles
     - 3.5
     - 3.1
     - 2.5
   * - ``routine_rate_patch``, routine 0x140 (4.9 micro-ops), mean cycles
     - 1.8
     - 2.0
     - 1.5
   * - ``vector_seg`` loop, cycles per iteration
     - 33
     - 21
     -
   * - ``patch_midflight`` loop, cycles per iteration
     - 16
     - 13
     -

The loop figures are the spacing of consecutive instances of one routine, and
the first column was measured with the placeholder rule turned off in a copy of
the RTL. Both means still miss the target. Once the loops settle, every instance of
routine 0x140 (``vmv8r.v`` with 8 micro-ops in 2 cycles, ``vmv2r.v`` with 2 in
1) and of ``vlseg4e32.v`` (5 in 2) meets ceil(n/4). The mean of routine 0x140 is
raised by the first instances after the loop is entered (12, 1, 8, 1 and 6
cycles), which wait on fetch. ``vlseg8e32.v`` has 9 micro-ops and takes 4 cycles
instead of 3, because of the two output groups after its last write.

A count loop that falls into build mode during warm-up used to stay there. Each
lookup of the loop's first block was accepted in the W0 cycle of the fill that
the iteration before had made of the same window, so it had no tags and went to
the instruction cache. A hit that
was found gave up after 24 cycles, while the build path held five iterations (ten
blocks) and needed about 80 cycles to drain. The lookup now takes the W0 read when
it is at the same set, and the wait counts only cycles in a row without a delivery.
``routine_rate_patch`` dropped from 2.9 to 2.3 cycles and ``routine_rate_vector``
from 3.7 to 3.0. After the switch to stream, the pair of routines in each loop
meets the target on average (1.5 and 2.5 cycles). The rest is warm-up: the first
instances after loop entry, and the loop iterations in build mode until the build
path has drained.

A miss costs one cycle more than the plan assumes, because the tags are read in
the cycle the block is accepted and compared in the next, before the request
goes to the instruction cache. The reduced configuration is only linted.
