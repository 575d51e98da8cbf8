Pre-decode and decode
=====================

The build path turns instruction-cache windows into micro-op groups in two
units. ``cfe_predecode`` aligns the bytes of each fetch block into
instructions, checks the block's prediction against what it finds, and hands
groups of up to 6 instructions of one block to ``cfe_decode``. The decoder
expands, matches, decodes, cracks and fuses them and writes groups of up to
8 micro-ops toward the micro-op queue and the micro-op cache fill buffer.
What each instruction becomes is defined in the decode table document; these
notes cover the machinery around it.

Pipeline
--------

====================== ==================================================== =========
Stage                  Work                                                 Register
====================== ==================================================== =========
window                 accept ``cfe_fetch_window_t``, start slot from the   ``s1_*``
                       block start and the carried end, 16-halfword
                       boundary chain, control-transfer class per halfword
align and decode 1     end checks and pre-decode redirect, pick up to 6     ``d2_*``
                       instruction starts, build ``cfe_inst_group_t``, then
                       compressed expansion, encoding match, table decode,
                       microcode detection, on the skid register or the
                       group of the align stage
decode 2               sequencer starts, fusion, cracking, packing into at  ``out_*``
                       most 8 micro-ops
====================== ==================================================== =========

A window taken in cycle *t* gives its first decode group on ``dec_valid_o``
in cycle *t + 3* when nothing stalls. The boundary chain and the decode with
fusion are the two long paths of these units, so we end each of them in a
register. The align stage has no output register. Its group selection (start
ranking and the 16-to-6 lane select) runs in front of decode 1 in the same
cycle, which saves one cycle on every redirect to the build path.
A window that holds more than 6 instructions takes one extra align cycle per
6, and a decode group of more than 8 micro-ops or with a placeholder in the
middle takes one extra decode 2 cycle per part. A placeholder leaves decode 2
one cycle after its start.

Decode 1 takes a group from the pre-decode whenever its skid register
(``skid_*``) is empty, so ``inst_ready_o`` comes from registers only and
the ready of the queue ends at decode 1. A group that decode 2 cannot take in
its first cycle waits in the skid register, and decode 1 works on the skid
register while it is full. The skid register adds no cycle to the path and
keeps one group per cycle.

The pre-decode runs on ``clk_i``. The decoder runs on the gated decoder clock,
so every one of its state changes comes with work or a flush, both of which
keep the clock enabled. ``idle_o`` is high when the decoder has no group in
either stage and no group is offered by the pre-decode. It is low while
``rst_ni`` is low, so a gate built on it keeps the decoder clock running in
reset. The decoder state has an asynchronous reset and needs no clock for it,
but the history flops of the assertions would otherwise keep their initial
value when the clock is gated through the whole reset.

Alignment
---------

The window register holds the 32 bytes of one block. Its instruction starts
are found by a chain over the 16 halfwords that begins at the start slot: a
start at halfword *k* is followed by a start at *k + 1* for a 16-bit and at
*k + 2* for a 32-bit instruction. Only starts up to ``end_slot`` belong to the
block, so the last instruction may run past ``end_slot`` or out of the window.

The start slot is the later of the block start (``blk.pc[4:1]``) and the
carried end. The carried end is the end of the last instruction of the
previous block when that block was not predicted taken, so a sequential block
never starts inside an instruction that the previous block delivered. This
covers the 32-bit instruction at halfword 15, which makes the next window's
block start at halfword 1, and a block that ends at a conditional branch in
the middle of a window. It applies only to the block of the next FTQ entry and
only when that block directly follows the carrying one. Every window of a
block replaces it, and it is dropped after a taken block, a faulting window, a
window with no instruction of its block, a flush and a block streamed from the
micro-op cache (``streamed_i``, one cycle after the block enters S2). A streamed
block never reaches pre-decode, and the micro-op cache moves the start of the
first block it sends after it. A later pass through the same window can come
under the carrying entry's successor index once the FTQ has come round, and it
must not start at the stale end.

A 32-bit instruction at halfword 15 (a straddler) is held as its lower half
until the next window arrives:

* a sequential window (the next 32 bytes) gives the upper half and then its
  own block,
* a window with ``extra = 1`` gives only the upper half and is otherwise
  dropped. An extra window that arrives when no lower half is held is dropped.

The straddler goes to the decoder alone, as the last instruction of its own
block (``block_last = 1``), with both source lines (``line_valid = 11``),
``installed`` of both windows (low when it is handed over with a redirect, see
below) and the epoch of the first.

A window with a fault gives one instruction at the block's start slot with
the fault, ``inst = 0`` and ``rvc = 0``, and nothing else. A fault on the
window that completes a straddler is reported on the straddler with
``fault_upper = 1``. After a fault instruction has been handed over, the
pre-decode drops every window until the next flush, because the queue takes
nothing after a fault micro-op.

Pre-decode redirect
-------------------

When the window of a block is in the align stage for the first cycle, we
check the instructions found against the prediction. The earliest
offending instruction raises a one-cycle ``pd_redirect_o``. At the same
instruction a missed jump wins over an end error.

============== ======================================= ===========================================
Kind           Condition                               Fields
============== ======================================= ===========================================
PdMissedJump   a direct jump (``jal``, ``c.j``) or a   ``slot`` and ``rvc`` of the jump,
               return starts before ``end_slot``, or   ``taken = 1``, ``br_kind`` BrCall for a
               at ``end_slot`` of a block not          ``jal`` with ``rd`` x1 or x5, BrRet for a
               predicted taken                         return, else BrJump, ``target`` the jump
                                                       target or 0 for a return
PdFirstReturn  a missed return as above that is the    ``slot`` and ``rvc`` of the return,
               first instruction of its block, in a    ``taken = 1``, BrRet, ``target`` the
               block not predicted taken, unless its   block's ``target``
               window completes a straddler of the
               block before
PdNoBranch     predicted taken and the instruction at  ``slot = end_slot``, ``rvc`` of that
               ``end_slot`` is no control transfer     instruction, ``taken = 0``, BrNone,
                                                       ``target`` the end of that instruction
PdWrongEnd     predicted taken, or ``end_slot`` below  ``slot`` and ``rvc`` as below,
               15, and ``end_slot`` is no instruction  ``taken = 0``, BrNone, ``target`` the end
               start                                   of that instruction
PdWrongEnd     predicted taken at halfword 15 as a     ``slot = 15``, ``rvc = 0``, ``taken = 0``,
               16-bit instruction, but the             BrNone, ``target = pc + 4``
               instruction there is 32-bit
PdWrongEnd     not predicted taken, ending at a        ``slot = end_slot``, ``rvc`` of that
               branch (``end_slot`` below 15 or        instruction, ``taken = 0``, the block's
               ``taken_kind`` not BrNone), and         ``taken_kind``, ``target`` the end of that
               ``taken_rvc`` does not match the        instruction
               instruction at ``end_slot``
PdWrongEnd     predicted taken, the instruction at     ``slot = end_slot``, ``rvc`` of that
               ``end_slot`` is a control transfer,     instruction, ``taken = 1``, the block's
               ``taken_rvc`` does not match it, and    ``taken_kind`` and ``target``
               it is not the 32-bit case above
============== ======================================= ===========================================

A return is ``jalr`` with ``rs1`` x1 or x5 and ``rd`` neither x1 nor x5, or
``c.jr`` with ``rs1`` x1 or x5. ``c.jal`` does not exist in RV64C. For a
wrong end, the slot is that of the 32-bit instruction covering ``end_slot``
(``rvc = 0``). A block can also start after its ``end_slot``, for example
when a straddler of the block before covers halfword 0 and the prediction
ends the block there. The block is then cut after its first instruction, with
the slot and ``rvc`` of that instruction and its end as ``target``. Cutting it
at ``end_slot`` would leave a block that starts after its end, and its
refetch would raise the same redirect again without end. Only when the
window holds no start of the block at all is the slot ``end_slot`` with
``rvc = 1``. The return stack supplies the target of a return, so a
``PdMissedJump`` return has ``target = 0``. For a block not predicted taken
the predictor sends the return stack top at the block's start in ``target``,
and a ``PdFirstReturn`` passes it on.

An instruction that an encoding-match entry turns into a placeholder counts as
no control transfer in these checks, because its routine carries no prediction
and the fall-through must follow it. At a predicted-taken end it raises
``PdNoBranch``, and it is never a missed jump. The window stage matches the
32-bit form of every start against the same entries as decode 1 (the
expansion of a compressed transfer), so the check adds nothing to the align
stage. A straddler is matched when its upper half arrives, unless that window
faulted. A matched straddler predicted taken then raises ``PdNoBranch`` at
halfword 15 with ``target`` pc + 4 (see below for its hand-over).
A patch swap changes the entries only in a cycle followed by a flush, so
pre-decode and decode 1 always see one image for an instruction that is
delivered.

A predicted-taken end of the wrong length keeps its prediction, so the FTQ
restarts at the same target, the return stack repair pushes the return
address after the real instruction for a call, and the rewritten entry trains
the BTB with the right length. The rule covers every halfword of the window
and both lengths. A 32-bit instruction at halfword 15 predicted as 16-bit is
cut as not taken instead, as the table gives, because it needs the next window.

The head of a redirect is the block's instructions before the redirect slot
and the instruction at the slot, which carries the corrected prediction and
ends its block. A ``PdFirstReturn`` is such an instruction. It is the whole
head, handed over with ``pred_taken`` set and the block's ``target`` as
``pred_target``. Any other missed return is cut, so the head stops before the
return and the FTQ fetches the block again from the return. The check is made
when the window enters the align stage, but the redirect is raised only once
the head has gone to decode. While it waits, the window hands its head to
decode in groups of up to 6, as any window does, and no lane past the head is
valid. The redirect goes out in the cycle in which decode takes the last group
of the head, or in the window's first align cycle when nothing of the head is
left to hand over. Decode back-pressure therefore only delays the redirect,
and nothing past the head is ever offered. After raising the redirect the
pre-decode drops every window until ``flush_i.valid``. Instructions handed
over before the redirect are on the correct path and stay valid.

``pd_keep_o`` is set with the redirect whenever the FTQ can go on behind the
head without fetching any of it again:

* for a missed jump, a first return, a wrong end or a no-branch, when the
  instruction at the slot is part of the head,
* for a missed return that is cut, when the block has an instruction before
  the return, all of which decode has taken by then.

It is low for a missed return that starts a block predicted taken, for a
redirect slot that holds no instruction start of the block (an end before the
block's first instruction, or a window with no start of the block), and for a
32-bit instruction at halfword 15 that was predicted as 16-bit, because that
instruction needs the next window. The full flush then fetches the block again
from the delivery point. A head that decode took first stays as far as it was
written into the queue before the flush, and the rest of it is discarded.

A flush can come at any time before the redirect. It discards the window,
and the FTQ presents the blocks again from the delivery point, so a head group
that decode has taken but not delivered is fetched once more and none is lost.

A straddling jump or return at halfword 15 is checked when its upper half
arrives, and the instructions of its block before it have been handed over by
then. A straddling ``jal`` is handed over with its new prediction as the whole
head of its own redirect, which goes out with ``pd_keep_o`` when decode takes
it. A straddling return that starts its block goes the same way as a
``PdFirstReturn`` with the block's ``target``, which the held lower half keeps.
Any other straddling return is not handed over. Its redirect goes out in the
first align cycle of the completing window, with ``pd_keep_o`` when its block
has an instruction before halfword 15, and the FTQ fetches the block again from
the return. A straddler whose next window does not follow is not handed over
either and raises its wrong end without ``pd_keep_o``.

A window that completes a straddler of the block before it can also need a
redirect of its own block. A group holds one block, so the straddler is then
the whole head, with the fields of its own block, and none of the window's own
instructions is handed over. When decode takes the straddler, the redirect goes
out with ``pd_keep_o`` and ``pd_straddler_o`` set. The FTQ then fetches the
redirected block again from its first instruction after the straddler. The
straddler thus reaches decode once and ahead of everything that follows it. It
is handed over with ``installed`` low, so the micro-op cache never takes its
block. Otherwise that block would be cached whole, and on its next pass the
cached part of the redirected block would stream after it from the micro-op
cache, which does not check for missed jumps. A missed jump there would then
reach the back end as a mispredict on every pass. The matched straddler
predicted taken is the head of its own ``PdNoBranch``, without a prediction,
and when decode takes it the redirect goes out with ``pd_keep_o`` and without
``pd_straddler_o``, so its block goes on at pc + 4 and is not fetched again.

``inst_valid_o`` does not wait for the redirect check. A window offers a group
when it holds an instruction start not yet handed over, except in two cases
decided from flops loaded with the window. Either its first instruction is a
return at the redirect slot, a missed one in a block predicted taken or a
predicted-taken end of the other length, or the straddler it completes is not
handed over (a straddling return that is cut or a window that does not
follow). The first case uses per-slot masks of the return forms against the
first-start mask and the jump or transfer mask, and those two leave out
matched instructions as the checks do. In every other case the first remaining
instruction lies in the head, so the check reaches only the lane valids of
``inst_group_o`` and the registered redirect outputs.

``slot_wb_o`` pulses in the first align cycle of every checked window (not for
extra windows or faulting windows), with the conditional branches
(``cond_mask``), the compressed ones among them (``cond_rvc``) and the other
control transfers (``other_mask``) among the block's instruction starts,
leaving out matched instructions. With a redirect it covers only the slots
before the redirect slot, because a head that reaches the queue before a full
flush is not fetched again. It pulses once more with a redirect whose head is
kept (``pd_keep_o``), covering the slots up to the redirect slot, because that
block is not fetched again. A window that completes a straddler and has a
redirect, of its own block or of the straddler's, writes nothing back for its
own block, which is fetched again or lies on the wrong path, and the
straddler's block was written back with its own window. A straddler at
halfword 15 is classified by its lower half, which holds the opcode. The FTQ
ORs every pulse into its entry.

Decode
------

Decode 1 works on the skid register while it is full and on the group offered
by the align stage otherwise. Each of the 6 lanes expands a compressed
instruction, matches the 32-bit form against the 8 encoding-match entries and
decodes it with the table.

Starts go out one per cycle on ``start_valid_o``/``start_o`` in program order,
and ``start_valid_o`` is low in a cycle with a flush. They are sent from the
decode 2 registers only (``d2_uop0_q`` carries the entry and the 32-bit
instruction of a placeholder), so compressed expansion and the entry lookup
stay off the path to the sequencer. A placeholder starts the sequencer in the
cycle its group arrives in decode 2 at the earliest (``d2_sent_q`` marks the
starts already sent). Decode 2 hands over a group that ends with a placeholder
only after the start of that placeholder was accepted in an earlier cycle, so
every start reaches the sequencer before its placeholder reaches the queue.

The sequencer holds only one start beyond the routine it is fetching, and
that routine waits in the sequencer until the queue has taken its
placeholder. A decoder that held a group until all of its starts were out
would therefore deadlock on a group of three or more placeholders (a run of
vector segment loads, for example). Because decode 2 hands over each
placeholder as soon as its own start is out, the placeholder of the oldest
started routine can always move on.

Decode 2 forms fused pairs from the oldest lane up and then packs the lanes
into groups of whole instructions. A group ends when the next instruction
does not fit into 8 micro-ops, and right after a placeholder, so a
placeholder is always the last valid lane. The rest of the pre-decode group
stays in decode 2 and goes out in the next cycle. A group never mixes two
pre-decode groups, so it never holds two fetch blocks.

Fill collection
---------------

Every decode group is also a micro-op cache fill. ``fill_valid_o`` is
``dec_valid_o && dec_ready_i`` outside a flush cycle, and ``fill_o`` is
registered with the group.

================= ============================================================
Field             Value
================= ============================================================
``group``         the decode group as handed to the queue
``window``        ``pc[47:5]`` of the group's first instruction
``start_slot``    start halfword of the group's first instruction, which for a
                  fused pair is its first instruction
``block_first``   the group holds the block's first instruction
``block_last``    the group holds the block's last instruction
``line_valid``    01, or 11 when the group holds a straddler
``line``          the block's line, and the second window's line of a straddler
``installed``     AND of ``installed`` over the group's instructions
``epoch``         the epoch of the group's first window
``cacheable``     0 when any micro-op of the group has a fault (fetch fault or
                  illegal instruction)
================= ============================================================

Interface
---------

``cfe_predecode``:

================== === =====================================================
Port               Dir Use
================== === =====================================================
``flush_i``        in  discards the window, held half, carried end, output
                       register and drop state at the end of the cycle
``enc_match_i``    in  read in the window stage
``win_*``          in  one window per handshake, taken only when the
                       align stage is free or finishes in this cycle
``streamed_i``     in  a block went to the micro-op cache's S2 in the cycle
                       before, drops the carried end
``inst_*``         out instruction group, valid prefix, one block, held
                       while ``inst_ready_i`` is low, driven from the
                       align stage registers, ``inst_valid_o`` from flops
                       and independent of ``inst_ready_i``
``pd_redirect_o``  out one-cycle pulse, registered, in the cycle after
                       decode took the last group of the head
``pd_keep_o``      out with ``pd_redirect_o``, the FTQ goes on behind the
                       head, which decode has taken whole
``pd_straddler_o`` out with ``pd_keep_o``, the head that decode took is
                       the straddler of the block before the redirected one,
                       and nothing of the redirected block
``slot_wb_o``      out one-cycle pulse per checked block, registered
================== === =====================================================

``cfe_decode``:

================= === ====================================================
Port              Dir Use
================= === ====================================================
``inst_*``        in  instruction group from the pre-decode,
                      ``inst_ready_o`` is low only while the skid
                      register is full or in a flush cycle
``enc_match_i``   in  read in decode 1
``gen_i``         in  copied into every micro-op in decode 1
``dec_*``         out micro-op group, registered, held while ``dec_ready_i``
                      is low
``start_*``       out sequencer start, one per placeholder, in order
``fill_*``        out fill collection, see above
``idle_o``        out no work held or offered
================= === ====================================================

Verification
------------

We test both units together in one testbench (``dv/unit/decode/tb_decode.sv``,
``make unit-decode``). It builds random programs of segments joined by
taken jumps (``jal``, ``c.j``, some landing the jump on halfword 15), with
random RV64GC encodings from the opcode table, random compressed halfwords,
random 32-bit words, vector arithmetic and memory encodings, CSR, fence and
system instructions, and fusion candidates with and without matching
registers. About one segment in 8 begins with a window of 6 to 8 microcoded
instructions (segment loads and stores, fences, ``mret``, ``sret``), padded
to the window start with ``c.nop``, so a whole pre-decode group is
placeholders. A model of the FTQ and the
instruction cache presents the blocks, extra windows, random faults, and on
purpose wrong predictions of all redirect kinds, among them an end slot before
the block's first instruction (also in the window that completes a
straddler). A last program puts ``c.j``,
``c.jalr``, ``c.jr ra``, ``jal x0``, ``jal x1``, ``jalr x1`` and ``ret`` at
every halfword of a window, each predicted taken with the other length until
its redirect is seen, and the run fails unless all 96 cases of halfword,
length and kind (jump, call, return) raise their redirect. Each program after
the first has two encoding-match entries for the exact form of segment ends
that jump or branch to their own fall-through (straddlers, branches and other
jumps in turn), and no entry that matches a transfer elsewhere. Such an end is
predicted taken until its ``PdNoBranch`` is seen, or from the start in one
case in four, and is then fetched through.
Every block that is not taken carries a target of its own, which stands for
the return stack top, and a missed return that starts such a block expects a
``PdFirstReturn`` with that target unless its window completes a straddler of
the block before.
A directed case ends a block at a not-taken branch and presents the next FTQ
entry at the start of the same window, with and without ``streamed_i`` in
between. Flushes come at random, after each redirect and after each fetch
fault, restarting from the delivery point as the FTQ does.

The queue side applies random backpressure on the decode port and models the
sequencer's start port as the sequencer behaves:

* one routine runs and one more start is held, and the start port is ready
  only while the held place is empty,
* a routine ends 3 to 6 cycles after it begins, and not before the queue has
  taken its placeholder,
* the queue takes no decode group after a placeholder until that routine has
  ended.

A watchdog fails the run when no instruction is delivered for 2,000 cycles.

The expected values come from a reference decode in the testbench, written
from the decode table and the RISC-V specification: a name, mask and match
table of the scalar instructions, a vector decode that reads the legality
lists in the form of the table, and a compressed expansion that takes its
immediate scrambles as written in the table. The testbench checks every
pre-decode instruction, every micro-op field, each sequencer start against
its placeholder, every fill, every redirect and every slot write-back, and
the group rules. With every redirect that has ``pd_keep_o`` set, the
instructions handed over must end exactly at the redirect slot, right before
the return of a missed return that is cut, or, with ``pd_straddler_o``, at the
straddler of the block before, and nothing may be offered after any redirect.
A missed return is handed over only as a ``PdFirstReturn``. Segment ends
include returns, and directed cases put a matched ``ret`` and a matched
``c.jr ra`` first in a block, predicted taken there and not. Further directed
cases start a block at a missed return:

* ``c.jr ra`` at halfword 0 and ``ret`` at halfword 5, once in a block not
  predicted taken and once in a block predicted taken at a later branch,
* ``ret`` at halfword 15, completed once by the extra window and once by the
  next block's window,
* ``c.jr ra`` at halfword 1, in the window that completes a straddler of the
  block before.

It fails when a listed case (straddlers, upper-half faults, each redirect and
fusion kind, missed returns, a kept head of more than one group, a head that
waits for decode, a kept straddling jump and return, slot write-backs before a
redirect, a matched first return, each of the 7 directed first returns, a
straddler kept with the redirect of its completing window, matched ends of
each kind and a matched transfer inside a block, the carry after a streamed
block, placeholders, a group of 6 placeholders, a start accepted after its
group has left the pre-decode, matches, cracks, a reset in mid-traffic) was
never reached.

============================== ========================================
Run                            Result
============================== ========================================
``make unit-decode``           PASS, 7 programs, 11,110 cycles,
                               563 flushes, 61 groups of 6 placeholders,
                               96 of 96 slot program cases, 81 kept
                               heads of more than one group, 71 kept
                               heads that waited for decode, 38 kept
                               returns, 12 kept straddling jumps and 7
                               kept straddling returns, 2 straddling
                               first returns handed over, 44 straddlers
                               kept with the redirect of their
                               completing window, 105 ends before the
                               first instruction (42 of them right
                               after a straddler), 28 matched ends
                               predicted taken (11 straddlers, 14
                               branches), 19 matched transfers inside
                               a block, 4 of 4 matched first returns,
                               7 of 7 directed first returns
seeds 9, 11 and 22             PASS, 10,310, 11,484 and 10,997 cycles
                               (``unit_decode_seed*`` in ``make test``)
seeds 2 to 8, 10, 12, 13, 31   PASS, 10,483 to 11,642 cycles each, a
and 47                         first return handed over in the window
                               path on seeds 11, 31 and 47 and a
                               straddling one on all but seed 5
the same testbench with the    FAIL, first error 3,145 ns in, a block
taken-end length check         delivered past its missing redirect
removed from pre-decode
the same testbench with        FAIL, watchdog: no instruction delivered
decode 1 holding a group       for 2,000 cycles, at the first window of
until all of its starts are    placeholders
out
three hand-made RTL faults     each caught (link length of a compressed
                               jump, carried end, fusion into ``x0``)
two hand-made faults in the    each caught, the first by its directed
first-return path              case and an assertion, the second by
                               random blocks and its directed case (a
                               first return handed over in the window
                               that completes a straddler, target 0 on
                               a straddling first return)
mutant row 41 (``slli`` never  caught by ``make unit-decode``, first
marked for fusion)             38 errors, the first a micro-op mismatch
table decode against the       0 differences in 400,000 random 16-bit,
top-level reference decode     32-bit, vector and system encodings
(one-off run)
``latency_vector`` top-level   worst 22, mean 16.5 cycles over 2
test, micro-op cache miss      redirects (worst 37, mean 17.5 over 4
path, microcoded target        with the start from decode 1). Both
                               miss the limit of 13 cycles. The class
                               mixes I-cache hits and misses.
``make synth``, full design,   decode 41,644 cells, worst end point
slow corner                    +608.2 ps into ``d2_uop0_q``, start
                               path +2,321.2 ps (15 levels, from
                               ``d2_valid_q``), against +353.1 ps
                               (57 levels) with the start from decode 1
generic-gate synthesis of      32,500 cells, longest path 106 two-input
``cfe_predecode`` (Yosys, ABC) levels, from ``end_slot`` through the
                               redirect target adder (ripple-mapped).
                               The same run without the encoding match
                               gives 14,900 cells and 104 levels, so
                               the 17 matchers cost about 17,600 cells
                               and end in the window stage registers
generic-gate synthesis of      46,700 cells (42,900 without the skid
``cfe_decode`` (Yosys, ABC)    register and the start rework), longest
                               path 41 levels, from the pre-decode
                               output through expansion, match and
                               table decode to ``d2_sent_q``
generic-gate synthesis of      64,000 cells, longest path 103 two-input
both units together, align     levels (99 with the output register),
stage without output register  still from ``end_slot`` through the
(Yosys, ABC)                   redirect target adder, so the new path
                               through group selection into decode 1
                               is shorter than that
============================== ========================================

The decoder runs on a clock gate enabled by ``!idle_o`` or a flush, as in
the top level while the micro-op cache streams, and the testbench counts the
cycles in which it was gated. The timing of the start path is given in the synthesis notes.

Known limits
------------

* ``win_ready_o`` of the pre-decode still depends on ``inst_ready_i``
  within the cycle, but that ready now comes from the decoder's skid
  register. The skid register holds a whole instruction group (about 1,050
  flops).
* The pre-decode does not report a held straddler half. The queue must not
  return to stream mode before the block that holds the straddler has been
  delivered (its ``block_last``).
* A straddler is classified for the slot write-back by its lower half, before
  its upper half is matched, so a matched straddling branch is still reported
  in ``cond_mask`` and the BTB may hold it. A prediction of it taken costs a
  kept ``PdNoBranch``, which removes it again.
* A fused micro-op stands at its second instruction. The micro-op cache
  keeps, per slot, how far back the pair starts, so a lookup at the first
  instruction of a pair hits. A fill that begins with a fused pair other than
  ``auipc`` + ``addi`` or ``auipc`` + ``jalr`` is not cached, because the first
  instruction's length is not known there.
