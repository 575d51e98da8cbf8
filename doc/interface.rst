Interface specification
=======================

Cefalonia-IFU is the instruction fetch unit of an RV64GCV core. It predicts fetch
blocks, fetches them through a micro-op cache or an instruction cache, and hands
micro-ops to rename, up to 8 per cycle. This document gives everything that is
visible at its ports and registers. The testbench and the reference model are
written from it.

All ports are synchronous to ``clk_i``. There is one clock domain and one reset,
so the block has no partial reset. Types are those of ``cfe_pkg``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``CfeDefaultCfg``
     - Configuration struct with every table size. ``CfeSmallCfg`` is the
       reduced build used for proofs and layout trials (``syn/cfe_ifu_small.sv``).
   * - ``axi_req_t``, ``axi_resp_t``
     - ``cfe_axi_req_t``, ``cfe_axi_resp_t``
     - AXI4 read request and response structs. A replacement type must keep
       the field names.
   * - ``ptw_req_t``, ``ptw_resp_t``
     - ``cfe_ptw_req_t``, ``cfe_ptw_resp_t``
     - Page-walker request and response structs.
   * - ``apb_req_t``, ``apb_resp_t``
     - ``cfe_apb_req_t``, ``cfe_apb_resp_t``
     - APB4 request and response structs.

The two configurations hold the sizes below.

.. list-table::
   :header-rows: 1

   * - Field
     - ``CfeDefaultCfg``
     - ``CfeSmallCfg``
   * - ``ubtb_entries``
     - 64
     - 8
   * - ``btb_sets`` x ``btb_ways``
     - 1024 x 4
     - 64 x 2
   * - ``bimodal_entries``
     - 8192
     - 512
   * - ``tage_tables`` x ``tage_entries``
     - 6 x 1024, histories up to 256 bits
     - 6 x 64, histories up to 256 bits
   * - ``ras_entries``
     - 32
     - 8
   * - ``itt_entries``
     - 512
     - 32
   * - ``ftq_entries``
     - 48
     - 8
   * - ``ic_sets`` x ``ic_ways``
     - 256 x 4 (64 KiB, 64-byte lines)
     - 16 x 2 (2 KiB, 64-byte lines)
   * - ``mshr_entries``
     - 8
     - 2
   * - ``itlb_entries``
     - 48
     - 4
   * - ``uc_sets`` x ``uc_ways`` x ``uc_slots``
     - 64 x 8 x 8, 3 ways per window
     - 64 x 4 x 8, 3 ways per window
   * - ``rom_words``, ``patch_words``
     - 2048, 512
     - 2048, 512
   * - ``patch_cam_entries``
     - 32
     - 4
   * - ``uop_queue_entries``
     - 64
     - 16
   * - ``sweep_cycles``
     - 1024
     - 64

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - Clock, 320 MHz target.
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous active-low reset. It must be released synchronously to
       ``clk_i``.
   * - ``test_en_i``
     - in
     - ``logic``
     - Forces the decoder clock gate open for scan. Tie low in operation.
   * - ``boot_addr_i``
     - in
     - ``logic [47:0]``
     - First fetch address after reset. The block uses its value in the first
       cycle after ``rst_ni`` rises. Must be halfword aligned.
   * - ``csr_i``
     - in
     - ``cfe_csr_t``
     - Privilege mode, ``satp`` mode and ASID.
   * - ``redirect_i``
     - in
     - ``cfe_redirect_t``
     - Back-end redirect, at most one per cycle, no handshake.
   * - ``commit_i``
     - in
     - ``cfe_commit_t``
     - Commit of fetch blocks, no handshake.
   * - ``uop_o``
     - out
     - ``cfe_uop_group_t``
     - Up to 8 micro-ops for rename, a valid prefix.
   * - ``uop_ready_i``
     - in
     - ``logic``
     - Rename takes every valid lane of ``uop_o`` in a cycle with ready high.
   * - ``axi_req_o``, ``axi_resp_i``
     - out, in
     - ``axi_req_t``, ``axi_resp_t``
     - AXI4 read master to L2 (AR and R channels), 256-bit data.
   * - ``ptw_req_o``, ``ptw_resp_i``
     - out, in
     - ``ptw_req_t``, ``ptw_resp_t``
     - Request and response port to the core's shared page walker.
   * - ``apb_req_i``, ``apb_resp_o``
     - in, out
     - ``apb_req_t``, ``apb_resp_t``
     - APB4 slave for microcode patches, from the security controller.
   * - ``events_o``
     - out
     - ``cfe_events_t``
     - Per-cycle event counts for performance counters.

Micro-op output
---------------

``uop_o`` is driven from the read registers of the micro-op queue through one
8-way lane rotation, and no input reaches it in the same cycle. ``uop_o.valid``
is a valid prefix: lane 0 is the oldest micro-op and no valid lane follows an
invalid one. Lanes past the valid prefix have no meaning. When ``uop_ready_i`` is high, rename takes every valid lane
and the next group appears in the next cycle. While ``uop_ready_i`` is low the
group is held stable. Micro-ops arrive in program order. The two micro-ops of a
cracked instruction, like the micro-ops of a routine, may be split across two
groups, so rename must not expect an instruction to end within a group. The
queue's own writes may split a cracked pair as well, but the queue shows the
first micro-op to rename only once the second one is written.

A group shown in a cycle with ``redirect_i.valid`` is not taken, whatever
``uop_ready_i`` is. Rename must discard it, and the block does not count it in
``events_o.uops_out`` or ``events_o.insts_out``. From the next cycle
``uop_o.valid`` is zero until micro-ops of the new path arrive.

.. list-table:: Micro-op fields (``cfe_uop_t``)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``unit``
     - 4
     - Execution unit class (``cfe_unit_e``). ``UnitNone`` marks a fault or an
       illegal instruction. ``UnitUcode`` never appears at this port.
   * - ``op``
     - 8
     - Operation within the unit, numbered in the decode table document.
   * - ``rd``, ``rs1``, ``rs2``, ``rs3``
     - 8 each
     - Register class (none, integer, floating point, vector) and index.
       Indices 32 to 63 of the integer class are microcode temporaries.
   * - ``use_imm``
     - 1
     - The second source is ``imm`` rather than ``rs2``.
   * - ``imm``
     - 32
     - Immediate, formed as the decode table states. For an illegal
       instruction it holds the instruction bits.
   * - ``aux``
     - 16
     - Operation modifiers (rounding mode, CSR address, fence bits, vector
       fields), per the decode table.
   * - ``pc``
     - 48
     - Address of the instruction.
   * - ``rvc``
     - 1
     - The instruction is 16 bits long.
   * - ``ftq_idx``, ``slot``
     - 6, 4
     - FTQ entry of the instruction's block and the halfword at which the
       instruction starts in its 32-byte window. A redirect names an
       instruction by these two fields.
   * - ``first``, ``last``
     - 1, 1
     - First and last micro-op of the instruction.
   * - ``fused``
     - 1
     - The micro-op carries two adjacent instructions (decode table fusion list).
       ``pc``, ``slot`` and ``rvc`` are those of the second instruction, so a
       redirect or a fault names the pair by its second instruction. The
       decode table says how each fused operation uses the first one's address.
   * - ``from_rom``, ``from_patch``
     - 1, 1
     - Produced by the microcode sequencer from the ROM or from the patch RAM.
   * - ``serialize``
     - 1
     - Last micro-op of a serializing routine. Nothing follows until a
       back-end redirect.
   * - ``pred_taken``, ``pred_target``
     - 1, 48
     - Prediction for the control transfer that ends a fetch block. Set only
       on that instruction's control-transfer micro-op, which is the first
       micro-op of a cracked jump, and zero on every other micro-op.
   * - ``fault``, ``fault_upper``
     - 3, 1
     - Fetch fault (access fault, page fault, illegal instruction). With
       ``fault_upper`` the faulting address is ``pc + 2``, the second half of a
       straddling instruction. Nothing follows a fault micro-op until a
       back-end redirect.
   * - ``gen``
     - 8
     - Patch generation under which the micro-op was translated.

Handshakes
----------

Every valid and ready pair of the block, at its ports and between its units,
follows two rules:

* a valid, once raised, holds with its data until it is taken (valid and
  ready high in one cycle) or flushed,
* a valid never depends on the ready of the same interface within the cycle.

A ready may depend on its valid. A flush may drop a valid in the flush cycle
itself. On ``dec_*``, ``uc_*`` and ``seq_*`` the micro-op queue may write the
leading lanes of a group while it keeps ready low, when it has room for part of
the group only. The source keeps offering the whole group unchanged, and the
queue writes the rest from the lane where it stopped and raises ready in the
cycle it writes the last lanes. The top level checks the first rule with one assertion per internal
pair, with the flush below.

.. list-table::
   :header-rows: 1

   * - Pair
     - From
     - To
     - Flush
   * - ``fetch_*``
     - FTQ
     - micro-op cache
     - FTQ flush, or a P2 override in the cycle of the offer
   * - ``ic_req_*``
     - micro-op cache
     - instruction cache
     - FTQ flush or back-end redirect, except the request of a first block offered
       again in an override flush cycle (``ic_req_refetch``), which is taken in
       that cycle
   * - ``win_*``
     - instruction cache
     - pre-decode
     - FTQ flush or back-end redirect
   * - ``pd_*``
     - pre-decode
     - decode
     - FTQ flush
   * - ``dec_*``
     - decode
     - micro-op queue
     - FTQ flush that does not keep a pre-decode head
   * - ``dec_start_*``
     - decode
     - sequencer
     - as ``dec_*``
   * - ``uc_*``
     - micro-op cache
     - micro-op queue
     - FTQ flush that does not keep a pre-decode head, or back-end redirect
   * - ``uc_start_*``
     - micro-op cache
     - sequencer
     - FTQ flush that does not keep a pre-decode head, or back-end redirect
   * - ``seq_*``
     - sequencer
     - micro-op queue
     - as ``dec_*`` while ``seq_keep`` is low (no routine shown early, or claimed
       in a pre-decode, micro-op cache or override flush), or back-end redirect

Every back-end redirect is followed in the next cycle by an FTQ flush
(``FlushBackend``), which never keeps a pre-decode head. It drops ``dec_*`` and
``dec_start_*`` a cycle after the redirect, and the micro-op queue writes
nothing in the redirect cycle or in the flush cycle.

Two exceptions are part of the design. A P2 override of a block that fetch has
not taken rewrites the FTQ entry in place with no flush, so the offer changes
to the new prediction. A window waiting at the instruction cache output takes
``installed`` and ``epoch`` at its hand-over, so ``epoch`` follows every
back-invalidation and ``installed`` may fall while the rest of the window is
held.

Redirects
---------

The back end drives ``redirect_i`` for one cycle. ``ftq_idx`` and ``slot`` name the
redirecting instruction as delivered, and ``rvc`` its length. The kinds are:

.. list-table::
   :header-rows: 1

   * - Kind
     - Effect
   * - ``RedirMispredict``
     - The block of ``ftq_idx`` now ends at the named instruction, with the
       actual outcome (``taken``, ``target``, ``br_kind``). Every younger block,
       the queue and every micro-op in flight are dropped, the predictors are
       repaired, and fetch restarts at ``target`` if taken, otherwise after the
       instruction.
   * - ``RedirException``
     - Everything in flight is dropped and the trap-entry routine chosen by
       ``trap_priv``, ``trap_intr`` and ``trap`` is delivered from the
       sequencer (see `Exception redirect`_). Fetch then stays idle until the
       next redirect of another kind (normally ``RedirResume`` with the handler
       address).
   * - ``RedirFenceI``
     - As a mispredict to ``target``, and the instruction cache and the micro-op
       cache are invalidated. Misses in flight complete but are not installed.
   * - ``RedirSfenceVma``
     - As a mispredict to ``target``. ITLB entries that match ``sfence_va`` and
       ``sfence_asid`` (or every address or ASID when ``sfence_all_va`` or
       ``sfence_all_asid`` is set) are invalidated. Global entries are kept
       unless ``sfence_all_asid`` is set. A walk in flight is answered but its
       result is discarded. The micro-op cache is invalidated.
   * - ``RedirResume``
     - As a mispredict to ``target``. Used after a serializing routine and after
       trap entry.

For ``RedirResume``, ``RedirFenceI`` and ``RedirSfenceVma`` fetch restarts at
``target`` whatever ``taken`` is, and ``taken`` and ``br_kind`` give the named
instruction's outcome to the predictors' repair, as for a mispredict.
``br_kind`` is ``BrCall`` for a ``jal``, ``jalr`` or ``c.jalr`` that writes x1
or x5, ``BrRet`` for a ``jalr`` or ``c.jr`` that reads x1 or x5 and writes
neither, and ``BrCond``, ``BrJump`` or ``BrIndir`` for every other branch, direct
jump and indirect jump.

The first micro-op after a redirect is the first micro-op of the instruction at
the new fetch address. A redirect whose ``ftq_idx`` names no block the FTQ holds
(any redirect before the first block is delivered after reset, or a resume after
trap entry whose block was freed) restarts fetch at ``target`` and changes no FTQ
entry. A redirect may name a block that has been reported only while no
younger block is held (as after trap entry). A mispredict must name a block the
FTQ holds. The back end may send a redirect in any cycle, also while
an earlier one is still taking effect. The younger one wins.

Exception redirect
~~~~~~~~~~~~~~~~~~

The back end resolves a trap completely before it sends the exception redirect.
It picks the trap, applies ``medeleg`` or ``mideleg``, and chooses the value for
``xtval``. The block reads no trap CSR. It turns the redirect into a trap-entry
routine whose micro-ops write ``xepc``, ``xcause``, ``xtval`` and ``xstatus``
and jump to the handler. The microcode note lists those micro-ops exactly.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``ftq_idx``, ``slot``, ``rvc``
     - The trapping instruction as delivered. For an interrupt, the
       instruction that has not run because of the interrupt, or the youngest
       delivered instruction when the next one has not been delivered (see
       `Commit`_).
   * - ``target``
     - The address that goes to ``xepc``: the trapping instruction's address,
       or for an interrupt the address of the instruction that has not run
       (the one named above, or the one after it when the youngest delivered
       instruction is named).
   * - ``trap_intr``
     - 1 for an interrupt, 0 for an exception.
   * - ``trap``
     - Exception code, or interrupt code when ``trap_intr`` is set, 0 to 15.
       The ``cfe_trap_e`` names are the exception codes. ``xcause`` is
       ``trap_intr`` in bit 63 and ``trap`` in bits 3:0, with every other bit
       zero.
   * - ``trap_priv``
     - ``PrivM`` or ``PrivS``, the privilege the trap enters. The back end
       delegates an exception to S through ``medeleg`` and an interrupt through
       ``mideleg``, and only when the trap is taken from U or S. ``PrivU`` is
       not a valid value and enters M.
   * - ``trap_value``
     - The 64-bit value for ``xtval``, as the privileged architecture defines
       it for the cause. It must be zero for an interrupt. The block passes it
       through unchanged.

``taken``, ``br_kind`` and the ``sfence_*`` fields are ignored on an exception
redirect, and the trap fields are ignored on every other kind. The handler's
privilege reaches ``csr_i`` with the redirect that follows the routine.

Redirect sources
~~~~~~~~~~~~~~~~

Inside the block, redirects come from four sources with a fixed priority: back
end, patch restart, pre-decode, P2 override. At most one acts per cycle. A
redirect that loses is held and acts later unless the winner discarded the block
it came from. A pre-decode or micro-op cache redirect is therefore kept through
a patch restart and through an override of its own or a younger block. It is
removed by a back-end redirect, by an override or pre-decode redirect of an
older block, or when it arrives behind a picked redirect of an older or the
same block. Redirects that arrive in a flush cycle, while fetch is idle, or for
a block outside the queue are ignored. A redirect that waits through a patch
restart or an override flush no longer spares the head that decode took, so it
acts with a full flush and fetch restarts from the delivery point, or after a
routine that the FTQ has claimed (see the microarchitecture notes).

Commit
------

``commit_i.valid`` with ``ftq_idx`` reports that every instruction of that block,
and of every older block, has committed or been discarded. Entries are trained
and freed in order. An entry that has not been reported stays allocated, so a
back end that never commits stops fetch after 48 blocks.

A block is complete once the back end has taken a micro-op of a younger block,
or has sent a redirect that names the block itself. The back end may report a
block only when it is complete and every instruction of it that was taken has
committed or been discarded. The report may come in the cycle of the redirect
that completes the block. A redirect drops every block younger than the one it
names, and from then on their indices name new blocks, so a dropped block is
never reported. A block may be reported again until a micro-op of a younger
block has been taken (the trap-entry routine carries the index of the trapping
block), and a report that names no block the FTQ holds is ignored.

Neither a pause in delivery nor the end of a group or of an instruction closes
a block, because the rest of a block can arrive later under the same
``ftq_idx``:

- Pre-decode and the micro-op cache hand on a return that the branch
  predictor missed only when it is the first instruction of a block predicted
  not taken, and cut every other one from its block. The instructions ahead of
  a cut return are delivered, and the block is fetched again from the return a
  few cycles later.
- A patch swap that falls inside a block restarts fetch at the instruction
  boundary, and the rest of the block follows the swap.

In both cases the rest of the block arrives before any micro-op of a younger
block, so the first micro-op of a younger block always closes the blocks
before it. An interrupt taken while nothing after the youngest delivered
instruction has arrived names that instruction, with ``target`` the address
after it, and so completes its block.

Commits must move forward. A commit never names a block older than one already
reported, because the FTQ keeps its pointer order only under that rule.

CSR inputs
----------

``csr_i`` gives the privilege mode (U, S or M), the ``satp`` mode (bare, Sv39,
Sv48) and the ASID. Fetch in M mode or with ``satp`` bare is untranslated. The
back end may change them only from the cycle after rename takes a serializing
or fault micro-op (or from the cycle of an exception redirect) up to and
including the cycle of the redirect that follows, and must follow the change
with that redirect.
The fetch unit registers ``csr_i`` and acts on it a cycle later, so the change
must be on ``csr_i`` no later than the cycle of that redirect.

AXI4 read port
--------------

The port has the AR and R channels only. Each of the 8 MSHRs owns one ID (the
MSHR index), so at most one burst per ID is outstanding and responses of
different IDs may return in any order and interleave beat by beat.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``ar.addr``
     - Address of the critical 32-byte half of the 64-byte line
   * - ``ar.len``, ``ar.size``, ``ar.burst``
     - 1 (2 beats), 5 (32 bytes), WRAP
   * - ``ar.cache``
     - ``4'b0010`` (normal, non-bufferable, modifiable)
   * - ``ar.prot``
     - bit 2 set (instruction), bit 1 clear, bit 0 set in S and M mode
   * - ``r_ready``
     - High from the second cycle after reset

A response of SLVERR or DECERR on either beat leaves the line unallocated. A
demand fetch that waits for the line receives an instruction access fault. An
error on a prefetch is dropped, and a later demand for that line issues a new
request. fence.i marks every request in flight as no-allocate: its data can feed
the fetch that waits for it but is never installed.

An L2 that outlives a reset of the block must answer or drop every burst it
accepted before the reset before it accepts the first AR after it, because the
block reuses the IDs from reset on.

Page-walker port
----------------

A request is a ``req_valid`` and ``req_ready`` handshake carrying the VPN, the ASID
and the ``satp`` mode of the fetch that missed. At most one request is
outstanding. The response is a one-cycle ``resp_valid`` with the leaf PPN, page
size (4 KiB, 2 MiB, 1 GiB), the leaf's permission bits, and page-fault and
access-fault flags. A response is always accepted. One that was made stale by an
``sfence.vma``, by a redirect or by a change of the ASID, the ``satp`` mode or
translation on ``csr_i`` is discarded, and so is one that arrives while no
request is outstanding (the answer to a request made before a reset). The port carries no request ID, so the walker
must answer or drop a request made before a reset before it accepts the first
request made after it. The ITLB checks execute permission, the U bit against the privilege
mode and the A bit, and raises an instruction page fault on a failure.

The block sends the whole VPN with the mode. The walker answers with a page
fault a request whose VPN bits above the mode's top bit (bits 47:39 in Sv39) are
not copies of that bit. The back end takes the page fault itself for a redirect
target whose bits 63:48 are not the sign extension for the mode.

APB4 register port
------------------

The registers are 32 bits wide at the byte offsets below. A transfer completes
with ``pready`` high in its access phase, with no wait state. Every access is accepted from the
first cycle after reset. The request is held from its setup phase and the response
leaves from flops, so no APB input reaches ``apb_resp_o`` in the same cycle.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0xCFE1_0001
     - Block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - bit 0 commit pending, bits 15:8 active generation
   * - 0x008
     - ``COMMIT``
     - WO
     - 0
     - Writing 1 to bit 0 requests a commit. Other bits are ignored.
   * - 0x010
     - ``RAM_ADDR``
     - RW
     - 0
     - bits 8:0 staging patch RAM word index
   * - 0x014
     - ``RAM_DATA_LO``
     - RW
     - 0
     - Low half of the word to write; a read returns the low half of the
       staging word at ``RAM_ADDR``
   * - 0x018
     - ``RAM_DATA_HI``
     - RW
     - 0
     - Writing it stores ``{RAM_DATA_HI, RAM_DATA_LO}`` at ``RAM_ADDR`` in the
       staging RAM and increments ``RAM_ADDR``
   * - 0x100 + 8i
     - ``CAM_ADDR[i]``, i = 0 to 31
     - RW
     - 0
     - bit 31 valid, bits 11:0 microcode address
   * - 0x104 + 8i
     - ``CAM_MAP[i]``
     - RW
     - 0
     - bits 24:16 patch RAM word index (its low 2 bits must equal those of
       the address), bits 11:0 mask of address bits ignored in the match
   * - 0x200 + 16i
     - ``ENC_VALUE[i]``, i = 0 to 7
     - RW
     - 0
     - Instruction bits to match
   * - 0x204 + 16i
     - ``ENC_MASK[i]``
     - RW
     - 0
     - Bits that take part in the match
   * - 0x208 + 16i
     - ``ENC_ENTRY[i]``
     - RW
     - 0
     - bit 31 valid, bits 11:0 microcode entry address

The microcode designer's document on the patch registers gives the same map with
the detour fields of the CAM. Writes reach only the staging copies. A commit
swaps the staging and active copies, so after a commit the staging copy holds the
previous image, and software rewrites every register and the whole RAM before the
next commit.

These accesses get ``pslverr`` and change nothing:

- any access with ``pprot[1]`` set (non-secure)
- a write with ``pstrb`` other than ``4'b1111``
- an access to an unmapped offset, and a write to a read-only register
- a write to a staging register or the RAM while a commit is pending
- a write of 1 to ``COMMIT`` while a commit is pending

Patch commit
------------

A commit completes on APB at once and sets the pending flag. From then on the
sequencer starts no new routine. It finishes the routine it is running under the
old image, delivery stops at the next instruction boundary, and then in one
cycle the images swap, the generation steps, the micro-op cache is invalidated,
and fetch restarts at the boundary. Micro-ops already delivered or queued are
older than the boundary. Every instruction delivered after the swap is
translated under the new image, and no instruction ever has micro-ops from both.
The swap waits for rename to take a routine that the micro-op queue holds in
part, so ``PENDING`` stays set while rename holds such a routine.

A back-end redirect while a commit is pending makes the swap happen in the
redirect's own cycle. A trap-entry routine started by that redirect runs on the
new image.

Events
------

``events_o`` gives the counts of the previous cycle, from flops. ``uops_out`` and ``insts_out``
count what rename took. ``pred`` counts P2 overrides, FTQ-full cycles, pre-decode
redirects and back-end mispredicts; ``ic`` data-way reads (0 to 2 per cycle), demand misses,
prefetches, ITLB misses and way mispredicts; ``uc`` micro-op cache hits, misses,
fills and back-invalidations; ``uq`` the micro-ops written into the queue from each source (also those that a
later flush drops) and the stream mode; ``seq`` patch hits and patch swaps. A swap is counted in the cycle the
images swap, not in the cycle of the ``COMMIT`` write.

Reset
-----

While ``rst_ni`` is low every valid bit, pointer and state is cleared,
``uop_o.valid`` is zero, ``axi_req_o.ar_valid``, ``axi_req_o.r_ready`` and
``ptw_req_o.req_valid`` are low, and ``apb_resp_o.pready`` is low. RAM contents
are not reset. After reset:

- the predictor sweeps its valid state for ``sweep_cycles`` cycles (1,024 in the
  default build, 64 in the reduced one) and predicts every block fall-through
  meanwhile, so fetch starts at ``boot_addr_i`` at once
- ``r_ready`` rises in the second cycle, and an R beat is ignored as stale
  unless it answers an AR accepted after reset
- a walker response is ignored unless it answers a request issued after reset
- ``redirect_i``, ``commit_i`` and ``uop_ready_i`` are obeyed from the first cycle
- an APB access in the first cycle is served normally
- the patch image is empty (no CAM or encoding match valid), the generation is 0,
  and the ROM is in use

Requests that meet on one resource
----------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Fill and lookup of one micro-op cache set in one cycle
     - The fill wins the RAM port and the lookup repeats in the next cycle.
   * - Instruction cache eviction of a line that a buffered micro-op cache fill
       was built from
     - The fill is discarded, so no micro-op line ever outlives its source line.
   * - fence.i against misses in flight
     - The misses complete and deliver their bytes to their waiting fetch, but
       nothing is installed and nothing is cached as micro-ops. A later miss to
       the same line takes a new MSHR.
   * - sfence.vma against a walk in flight
     - The response is taken and discarded, and the fetch that needed it walks
       again.
   * - Back-end redirect against held internal redirects
     - The back-end redirect wins and every held redirect is dropped.
   * - Back-end redirect against a pending commit
     - The swap happens in the redirect's cycle, with no rewind.
   * - Report on ``commit_i`` and back-end redirect in one cycle
     - The redirect acts, and the report frees its block and every older one.
       The report must not name a block younger than the redirect's.
   * - Second COMMIT or a staging write during a commit
     - PSLVERR, no effect.
   * - Instruction cache refill of a line whose window is between the cache
       read and the fill buffer
     - The back-invalidation kills the window's fill, so nothing from the old
       line is cached. A back-invalidation also beats a fill write of the same
       line in the same cycle.
   * - Flash invalidation (fence.i, sfence.vma, patch swap) against a buffered
       fill, or a straddler whose two windows carry different epochs
     - The fill is dropped. Every window of a fill must carry the current
       epoch when the fill is written, and fewer than 16 epoch steps may have
       passed since its oldest window left the instruction cache.
   * - Back-invalidation of a group in the cycle a lookup hits it
     - The lookup still streams the group. Its micro-ops were translated from
       bytes that were current when they were read.
   * - Patch commit pending when a microcoded instruction is queued but its
       routine has not started
     - The instruction is not partly written, so the boundary falls before it.
       The flush after the swap ends the queue's wait for the routine and the
       instruction is fetched again and runs on the new image.
   * - Demand miss against a prefetch in flight for the same line
     - The demand waits on it and the prefetch becomes a demand request that
       reports its error.
