Microcode
=========

Instructions that expand past two micro-ops are run by the microcode sequencer
(``cfe_useq``). Decode or the micro-op cache hands the sequencer the 32-bit form
of the instruction and an entry address, and the sequencer reads 64-bit words
from a 2,048-word ROM or from the 512-word patch RAM and turns each word into
one or more micro-ops. Up to 4 micro-ops leave the sequencer per cycle.

The word format and the expansion rules below are exact, so that a reference
model can expand any microcoded instruction from the ROM hex image and the
patch image alone. Trap entry, ``mret`` and ``sret`` are also listed micro-op by
micro-op in `Trap entry and return`_, so that they can be modelled without the
image.

Address space
-------------

Microcode addresses are 12 bits wide.

.. list-table::
   :header-rows: 1

   * - Address
     - Word read
   * - 0x000 to 0x7FF
     - ROM word ``a``
   * - 0x800 to 0xFFF
     - patch RAM word ``a[8:0]`` (bits 10:9 are ignored)

Every address, ROM or patch, is first looked up in the active patch CAM (see
`Patch CAM`_). The successor of address ``a`` is ``(a + 1) mod 4096``.

The ROM image is written by the assembler as ``build/ucode/rom.hex``: 2,048
lines, line ``n`` holds word ``n`` as 16 hexadecimal digits, most significant
first, readable by ``$readmemh``.

Word format
-----------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:60
     - ``UNIT``
     - ``cfe_unit_e`` of the micro-op
   * - 59:52
     - ``OP``
     - operation code, copied to the micro-op
   * - 51:43
     - ``RD``
     - destination selector (9-bit form)
   * - 42:34
     - ``RS1``
     - source 1 selector (9-bit form)
   * - 33:25
     - ``RS2``
     - source 2 selector (9-bit form)
   * - 24:20
     - ``RS3``
     - source 3 selector (5-bit form)
   * - 19:18
     - ``SEQ``
     - 0 next, 1 jump, 2 end, 3 end and serialize
   * - 17:16
     - ``COUNT``
     - 0 once, 1 ``nf + 1``, 2 ``nr + 1``, 3 once (reserved)
   * - 15:14
     - ``STEP``
     - register offset added per copy, 0 to 3
   * - 13:12
     - ``IMM``
     - 0 none, 1 word value, 2 context word, 3 copy offset
   * - 11:0
     - ``VALUE``
     - jump target when ``SEQ`` is jump, otherwise the immediate for ``IMM = 1``

Every word produces at least one micro-op. There is no word that only
sequences.

Register selectors
~~~~~~~~~~~~~~~~~~

The 9-bit selector of ``RD``, ``RS1`` and ``RS2`` is ``{class[1:0], kind,
code[5:0]}``. The 5-bit selector of ``RS3`` is ``{class[1:0], offset, field[1:0]}``,
which is always an instruction field.

.. list-table::
   :header-rows: 1

   * - Selector
     - Register of the micro-op
   * - class = 0 (``RegNone``)
     - ``{RegNone, 0}``, every other bit ignored
   * - kind = 0
     - ``{class, code}``: a fixed register. For the integer class, indices 32
       to 63 are the microcode temporaries.
   * - kind = 1
     - ``{class, 0, field + offset}``: an instruction field, where ``code[1:0]``
       selects the field and ``code[2]`` adds the copy offset. ``code[5:3]`` are
       ignored.

The fields are 0 ``rd`` (``inst[11:7]``), 1 ``rs1`` (``inst[19:15]``), 2 ``rs2``
(``inst[24:20]``) and 3 ``rs3`` (``inst[31:27]``). When the offset is added the
sum is taken modulo 32, so the index stays in 0 to 31.

Copies and the register offset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A word is expanded ``n`` times, where ``n`` follows from ``COUNT`` and the
instruction:

* once: ``n = 1``
* ``nf + 1``: ``n = inst[31:29] + 1`` (segment count, or register count of a
  whole-register load or store)
* ``nr + 1``: ``n = inst[17:15] + 1`` (register count of ``vmv<nr>r.v``, whose
  ``simm5`` holds ``nr - 1``)

Copy ``k`` (0 to ``n - 1``) has the register offset ``k * STEP``. The offset is
added to every instruction-field selector whose offset bit is set, and it is
reported in the immediate (``IMM = 3``) and in ``aux``. All copies of one word
are identical except for the offset, and only the last copy of the last word
carries ``last`` (see `Sequencing`_).

Immediate
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``IMM``
     - ``use_imm``
     - ``imm``
   * - 0
     - 0
     - 0
   * - 1
     - 1
     - ``VALUE`` sign-extended from 12 bits
   * - 2
     - 1
     - context word ``VALUE[1:0]`` of the routine
   * - 3
     - 1
     - the copy offset, zero-extended

Every routine has four 32-bit context words. A routine started for an
instruction has no trap, and a trap-entry routine has no instruction.

.. list-table::
   :header-rows: 1

   * - Word
     - Instruction routine
     - Trap-entry routine
   * - 0
     - the 32-bit instruction
     - 0
   * - 1
     - 0
     - cause word ``{trap_intr, 27'b0, trap}`` of the redirect
   * - 2
     - 0
     - ``trap_value[31:0]`` of the redirect
   * - 3
     - 0
     - ``trap_value[63:32]`` of the redirect

A jump word has its target in ``VALUE``, so ``IMM = 1`` or ``IMM = 2`` on a jump
word reads the target bits. The assembler refuses both combinations.

Other micro-op fields
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``unit``, ``op``
     - ``UNIT`` and ``OP`` of the word
   * - ``aux[2:0]``
     - ``inst[14:12]`` (``inst`` is context word 0)
   * - ``aux[3]``
     - ``inst[25]`` (``vm``)
   * - ``aux[6:4]``
     - ``inst[31:29]`` (``nf``)
   * - ``aux[7]``
     - 0
   * - ``aux[12:8]``
     - copy offset
   * - ``aux[15:13]``
     - ``inst[28:26]`` (``mew``, ``mop``)
   * - ``pc``, ``rvc``, ``ftq_idx``, ``slot``
     - from the start of the routine
   * - ``first``
     - 1 on the first copy of the entry word only
   * - ``last``
     - 1 on the last copy of the word that ends the routine
   * - ``serialize``
     - 1 on the micro-op with ``last`` when that word has ``SEQ = 3``
   * - ``from_rom``, ``from_patch``
     - ``from_patch`` when the word came from the patch RAM (CAM hit or an
       address at 0x800 and above), otherwise ``from_rom``. Exactly one is set.
   * - ``gen``
     - the patch generation the routine was read under
   * - ``fused``, ``pred_taken``, ``pred_target``, ``fault``, ``fault_upper``
     - 0

Sequencing
----------

After all copies of the word at address ``a``, the routine continues according
to ``SEQ``:

* 0 next: at ``a + 1``
* 1 jump: at ``VALUE``
* 2 end: the routine ends, and its last micro-op is the last copy of this word
* 3 end and serialize: as end, and that micro-op also has ``serialize``

A routine that never reaches an end word runs until a back-end redirect
abandons it, or a fetch-side flush before the micro-op queue shows it early.
Once shown it is kept across fetch-side flushes, and a pending patch commit
then waits for the next back-end redirect.

Starts
------

A routine starts from one of three places. Starts are served in program order,
one routine at a time, and a routine's micro-ops are all delivered before the
next routine's first.

.. list-table::
   :header-rows: 1

   * - Start
     - Entry address
     - Instruction and context
   * - decode 2 registers (``dec_start_i``)
     - ``entry``
     - ``inst``, ``pc``, ``rvc``, ``ftq_idx``, ``slot`` of the start
   * - micro-op cache data stage (``uc_start_i``)
     - ``entry``
     - as above
   * - back-end exception (``RedirException``)
     - ``UcTrapBase + 16 * {s, trap_intr, trap}``, where ``s`` is 1 when
       ``trap_priv`` is ``PrivS``
     - ``inst = 0``, ``pc = redirect_i.target``, ``rvc``, ``ftq_idx`` and
       ``slot`` of the redirect, and the trap's context words

The entry addresses of the instruction routines are the ``Uc`` constants of
``cfe_pkg``. Decode uses the entry of an encoding-match entry instead when one
matches (see the decode table), and such an entry may point anywhere,
including the patch RAM.

The sequencer holds one start beyond the routine it is fetching.
``uc_start_ready_o`` and ``dec_start_ready_o`` are high while that holding
place is empty, and the micro-op cache wins when both ports are valid in one
cycle, because a micro-op cache start is always the older one. A start that
arrives while the sequencer is free begins in the same cycle.

While a patch commit is pending no routine begins. The boundary also waits for
a routine that the queue has shown early to end. A held start does not count
as a routine in progress, so ``idle_o`` stays high and the commit can reach its
boundary. The fetch-side flush that follows the swap then drops the held start,
and its instruction is fetched again under the new image. A trap-entry routine
waits for the pending commit to swap, so it runs entirely on the new image.
When the commit becomes pending only after the exception redirect, the
sequencer is idle, so the boundary and the swap come before the routine begins.
The ``FlushPatch`` flush that follows keeps the trap start here and the trap
mode of the micro-op queue, and the routine then begins under the new
generation.

A back-end redirect abandons the routine in progress and any start not yet
begun. A fetch-side flush (``flush_i.valid``) abandons a routine started from
decode or from the micro-op cache, but not a trap-entry routine or a pending
trap start, because the flush that follows an exception redirect must not lose
the trap. It also spares a routine that the micro-op queue has shown to rename
early (``keep_i``, from ``seq_keep_o`` of the queue), because its instruction
then counts as delivered and is not fetched again. The queue raises ``keep_i`` in
the same way in a pre-decode, micro-op cache or override flush while the FTQ has
claimed the oldest routine, which may still be in Q0 alone, and fetch then
restarts after its instruction. In such a flush the group on ``seq_*`` may still
be taken, and a kept stage goes on as if there had been no flush.

``keep_i`` is high from the cycle after the show up to and including the cycle
in which the queue takes the routine's group with ``last``, so the shown
routine is then the oldest in the sequencer. A flush in such a cycle keeps
every stage that holds it (Q0 context, Q1, Q2 and the carry) and the group on
``seq_*``, and drops the start buffer and every stage of a younger routine.
Each begin gives its routine a 2-bit tag that no stage with work holds, and the
tag travels with the routine's stages. A stage is kept when its tag equals the
tag of the oldest stage that holds work. At most three routines hold stages when
one begins, so a tag is always free, and a routine that waits keeps a tag of its
own however many routines begin and are dropped behind it.
A routine begun behind the shown one is dropped by any flush, including one in
the cycle after the shown routine's last group is taken. No routine other than
a trap entry begins in a flush cycle, so every stage that a keeping flush loads
belongs to the kept routine.

Patch CAM
---------

The active CAM has 32 entries. Entry ``i`` holds ``VALID``, ``ADDR[11:0]``,
``MASK[11:0]`` and ``TARGET[8:0]`` (whose low 2 bits always equal ``ADDR[1:0]``)
plus the detour fields below. Address ``a`` matches entry ``i`` when

``VALID[i] and (a & ~MASK[i]) == (ADDR[i] & ~MASK[i])``

and the lowest matching entry wins. The word at ``a`` is then replaced by patch
RAM word

``p = ((TARGET & ~MASK) | (a & MASK))[8:0]``, with ``p[1:0] = a[1:0]``

so the substituted word is in the same bank as ``a``. A hit on one word or a
masked block substitutes in place and costs nothing. The substituted word is
interpreted exactly like any other, including its ``SEQ`` field, and its
successor is computed from ``a`` (a next word goes on at ``a + 1``, which is
looked up in turn).

Detour
~~~~~~

A patch that needs more words than it replaces jumps out to the patch RAM and
back. The patched word jumps to patch address ``0x800 + p + 1``, the added words
follow it in the patch RAM, and the last added word jumps back. The CAM entry
can describe this detour (``DETOUR``, ``LENGTH`` of 1 to 4 added words, and
``RETURN`` address) so that the sequencer follows it without waiting to read
the jump words. The detour applies only when ``a == ADDR`` exactly.

The detour fields are a fetch hint and never change the expansion. The words'
own ``SEQ`` fields decide which micro-ops are produced. When the hint
disagrees with the words the sequencer refetches along the words' path and
only loses cycles.

Timing
------

The pipeline has three stages:

* Q0 forms 4 consecutive addresses starting at any address (one per bank,
  bank ``a[1:0]``) and looks each up in the CAM
* Q1 reads each bank from the ROM or, where its address hit, from the same bank
  of the patch RAM, and checks the words' sequencing against what Q0 fetched
* Q2 fills the fields from the instruction and hands up to 4 micro-ops to the
  micro-op queue

A start is registered, so the first micro-ops leave Q2 three cycles after the
start is accepted (rename ready), unless Q2 holds them to fill a group.

Q0 issues one group of up to 4 words per cycle. The ROM answers within Q0, so
Q0 reads the sequencing of ROM words itself. It cuts a group after a ROM end or
jump, follows a ROM jump in the next cycle, and begins the next routine in the
cycle after the group with the end. A group is also cut after a word that hits
a detour entry. Patch RAM words arrive in Q1, so these cases are checked there
and cost one dead Q0 cycle:

* a jump or an end in a patch word
* a ROM end that follows a patch word in its group
* a patch word that disagrees with a detour hint

Q2 expands a word with ``n`` copies at 4 micro-ops per cycle, so count loops run
at 4 per cycle. It packs across group boundaries. Lanes are filled first from a
carry of up to 3 micro-ops left by the previous beat, then from the current
beat, and what does not fit 4 lanes stays in the carry. A part-filled group is
sent only for the routine's last micro-ops, or when a 4-word group waits in Q1
behind it. Two routines never share a group. While rename holds back a group, an
empty Q2 is not refilled from Q1, because the new beat would change the group on
offer.

With rename ready and the next start waiting, routines therefore follow each
other with no dead cycle, and an unpatched routine of ``n`` micro-ops leaves
the sequencer in ``ceil(n/4)`` consecutive cycles.

Example: an aligned 8-word routine ``w0`` to ``w7`` takes two Q0 cycles. A patch
adds one word ``q`` after ``w1``: entry ``ADDR = w1``, ``TARGET = p``, detour of
length 1 returning to ``w2``. The patched ``w1`` (patch word ``p``) jumps to
``0x800 + p + 1``, where ``q`` jumps back to ``w2``. Q0 then fetches ``w0``
and ``w1``, then ``q``, then ``w2`` to ``w5``, then ``w6`` and ``w7``. Q2 holds
``w0`` and ``w1``, sends them with ``q`` once ``w2`` to ``w5`` wait in Q1, and
the routine leaves in 3 consecutive cycles (``ceil(9/4)``), ending 2 cycles
after the unpatched one.

Interface to the patch unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CAM and the patch RAM belong to the patch unit. The sequencer reaches them
through these ports (types from ``cfe_ucode_pkg``):

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``cam_addr[4]``
     - sequencer to patch unit
     - Q0 address of each bank
   * - ``cam_result[4]``
     - patch unit to sequencer, same cycle
     - hit, patch word index, detour, detour length and return address
   * - ``pram_run``
     - sequencer to patch unit
     - a routine is running, so the patch unit reads the active patch RAM
       banks at the end of every cycle
   * - ``pram_rdata[4]``
     - patch unit to sequencer, next cycle
     - the rows read, held until the next read of that bank
   * - ``patch_swap``
     - patch unit to sequencer, same cycle
     - the images swap at the end of this cycle, counted as a commit event

The patch unit decides which banks read and forms their rows itself, from the
same Q0 lookup that it returns on ``cam_result``. With ``pram_run`` high, a bank
reads when its Q0 address ``a`` hits or is at 0x800 and above, also when the
group is cut before that bank. A bank that hits reads row ``p[8:2]`` of its
patch word index ``p``, and one that misses reads row ``a[8:2]``. The unit takes
``p[1:0]`` from ``a[1:0]`` whatever was written to ``TARGET[1:0]``, so ``p`` is
always in the bank of ``a``. The reads and rows are therefore a function of
``pram_run``, ``cam_addr`` and the active CAM alone.

Q1 takes the patch words from the RAM in its first cycle and holds them while
it waits, so a read made while Q0 stalls replaces no word in use. The enable
therefore comes from a flop and not from the Q0 issue decision.

A read of a bank outside the group changes nothing that is used. Q0 issues only
when Q1 is free or hands its group on in the same cycle, so no stage needs the
rows held before, and Q1 uses only the banks of the lanes in its group.

The sequencer sends only the run bit, because a read or row formed there from
the CAM result would cross between the two units three times (address out, CAM
result back, read out) and reach the macro pins late in the cycle, where the
hold buffers that those pins need leave no room.

Each image has its own four bank macros. The macros of the active image take
only the sequencer's reads, and those of the staging image only the APB
accesses, so an APB access never disturbs the rows held for Q1. A swap changes
which macros ``pram_rdata`` shows. It happens only while the sequencer is idle
(no work in Q0, Q1, Q2 or the carry) or with a back-end redirect, which empties
every stage, so Q1 never uses a row held across a swap.

Measured cost
~~~~~~~~~~~~~

The unit testbench measures the trap routine of an illegal instruction taken
in M (13 aligned words at 0x420) from the cycle its start is accepted to its
last micro-op, with rename always ready:

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
     - Extra
   * - unpatched
     - 5
     - 0
   * - one word substituted in place
     - 5
     - 0
   * - aligned block of 4 words substituted in place (mask 3)
     - 5
     - 0
   * - one word added after ``w1`` with a detour entry
     - 6
     - 1
   * - the same patch without the detour fields
     - 8
     - 3
   * - the same patch with a wrong detour return address
     - 7
     - 2

With the detour the 14 micro-ops leave in 4 consecutive cycles. The
specification's limit of 2 cycles for a patched entry therefore holds for a patch
that describes each added block of words with the detour fields of its CAM
entry. A patch that adds one word with plain jumps and no detour fields costs 3 cycles.
A whole-register load of 8 registers (9 micro-ops) takes 3 cycles.

Routines
--------

The ROM source is ``ucode/cfe_microcode.uasm``. ``ucode/ucasm.py`` assembles it
into ``rtl/ucode/cfe_ucode_rom.sv`` and ``build/ucode/rom.hex``. The micro-op
operation codes used by the ROM are listed below. The back end reads them
together with the unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Code
     - Name
     - Operation
   * - ``UnitAlu``
     - 0xC0
     - ``umov``
     - rd = rs1
   * - ``UnitAlu``
     - 0xC1
     - ``uli``
     - rd = imm sign-extended to 64 bits
   * - ``UnitAlu``
     - 0xC2
     - ``upc``
     - rd = pc of the micro-op
   * - ``UnitAlu``
     - 0xC3
     - ``ustatus_trap``
     - rd = status rs1 updated for a trap into privilege ``imm`` (3 M, 1 S):
       ``xPIE = xIE``, ``xIE = 0``, ``xPP`` (``MPP`` or ``SPP``) = the
       privilege the trap is taken from
   * - ``UnitAlu``
     - 0xC4
     - ``ustatus_mret``
     - rd = ``mstatus`` rs1 updated for ``mret``: ``MIE = MPIE``, ``MPIE = 1``,
       ``MPP = U``, and ``MPRV = 0`` when the old ``MPP`` is not M
   * - ``UnitAlu``
     - 0xC5
     - ``ustatus_sret``
     - rd = ``mstatus`` rs1 updated for ``sret``: ``SIE = SPIE``, ``SPIE = 1``,
       ``SPP = U``, ``MPRV = 0``
   * - ``UnitAlu``
     - 0xC6
     - ``ucause``
     - rd = ``{imm[31], 32'b0, imm[30:0]}``, the cause word as ``xcause``
   * - ``UnitAlu``
     - 0xC7
     - ``ujoin``
     - rd = ``{imm, rs1[31:0]}``
   * - ``UnitAlu``
     - 0xC8
     - ``uvector``
     - rd = ``{rs1[63:2], 2'b00}``, plus ``4 * rs2[62:0]`` when ``rs1[1:0]``
       is 1 (vectored) and ``rs2[63]`` is set (interrupt)
   * - ``UnitCsr``
     - 0xC0
     - ``ucsrr``
     - rd = CSR at ``imm``
   * - ``UnitCsr``
     - 0xC1
     - ``ucsrw``
     - CSR at ``imm`` = rs1
   * - ``UnitCsr``
     - 0xC2
     - ``ucsrop``
     - the instruction's own CSR operation (``imm`` = instruction), rd, rs1
   * - ``UnitStore``
     - 0xC0
     - ``udrain``
     - wait until the store buffer is empty
   * - ``UnitSystem``
     - 0xC0
     - ``uxret``
     - return from privilege ``imm`` (3 M, 1 S) to address rs1, in the
       privilege held in rs2 (``MPP`` for M, ``SPP`` for S, status before the
       return)
   * - ``UnitSystem``
     - 0xC1
     - ``utrap``
     - jump to rs1 and enter privilege ``imm`` (3 M, 1 S)
   * - ``UnitSystem``
     - 0xC2
     - ``ufence``
     - order memory as the fence in ``imm`` (instruction)
   * - ``UnitSystem``
     - 0xC3
     - ``ufencei``
     - synchronize instruction and data streams
   * - ``UnitSystem``
     - 0xC4
     - ``usfence``
     - address translation fence, address rs1, ASID rs2
   * - ``UnitSystem``
     - 0xC5
     - ``uresume``
     - request the resume redirect to ``pc + 4``
   * - ``UnitVload``
     - 0xC0 to 0xC3
     - ``usegld``, ``usegls``, ``usegldx``, ``uwrld``
     - one field of a unit-stride, strided or indexed segment load, one
       register of a whole-register load. Base rs1, stride or index rs2,
       field or register number in ``imm``
   * - ``UnitVstore``
     - 0xC0 to 0xC3
     - ``usegst``, ``usegsts``, ``usegstx``, ``uwrst``
     - as the loads, store data in rs3
   * - ``UnitVec``
     - 0xC0
     - ``uvmvr``
     - rd = rs2, one register

Temporaries are written ``t0`` to ``t31`` (integer registers 32 to 63). In the
table below ``rd+k`` means the instruction's ``rd`` field plus the copy offset
``k``, and ``n`` copies are listed as one line. Every routine starts at its
entry address and its words are consecutive except where a jump is shown.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Routine
     - Entry
     - Micro-ops
   * - ``UcVlseg``
     - 0x040
     - ``umov t0 = x[rs1]``; ``nf + 1`` x ``usegld v[rd+k] (t0, v0), imm k``, end
   * - ``UcVlsseg``
     - 0x060
     - ``umov t0 = x[rs1]``; ``umov t1 = x[rs2]``; ``nf + 1`` x ``usegls v[rd+k]
       (t0, t1), imm k``, end
   * - ``UcVlxseg``
     - 0x080
     - ``umov t0 = x[rs1]``; ``nf + 1`` x ``usegldx v[rd+k] (t0, v[rs2]), imm k``,
       end
   * - ``UcVsseg``
     - 0x0A0
     - ``umov t0 = x[rs1]``; ``nf + 1`` x ``usegst (t0), data v[rd+k], imm k``,
       end
   * - ``UcVssseg``
     - 0x0C0
     - ``umov t0 = x[rs1]``; ``umov t1 = x[rs2]``; ``nf + 1`` x ``usegsts (t0,
       t1), data v[rd+k], imm k``, end
   * - ``UcVsxseg``
     - 0x0E0
     - ``umov t0 = x[rs1]``; ``nf + 1`` x ``usegstx (t0, v[rs2]), data v[rd+k],
       imm k``, end
   * - ``UcVlr``
     - 0x100
     - ``umov t0 = x[rs1]``; ``nf + 1`` x ``uwrld v[rd+k] (t0), imm k``, end
   * - ``UcVsr``
     - 0x120
     - ``umov t0 = x[rs1]``; ``nf + 1`` x ``uwrst (t0), data v[rd+k], imm k``, end
   * - ``UcVmvr``
     - 0x140
     - ``nr + 1`` x ``uvmvr v[rd+k] = v[rs2+k]``, end
   * - ``UcMret``
     - 0x160
     - see `Trap entry and return`_
   * - ``UcSret``
     - 0x180
     - see `Trap entry and return`_
   * - ``UcFence``
     - 0x1A0
     - ``udrain``; ``ufence imm inst``, end
   * - ``UcFenceI``
     - 0x1C0
     - ``udrain``; ``ufencei``; ``uresume``, end and serialize
   * - ``UcSfenceVma``
     - 0x1E0
     - ``udrain``; ``usfence (x[rs1], x[rs2])``; ``uresume``, end and serialize
   * - ``UcCsrSerial``
     - 0x200
     - ``udrain``; ``ucsrop x[rd] = x[rs1], imm inst``; ``uresume``, end and
       serialize
   * - trap entry
     - 0x400 to 0x7F0
     - see `Trap entry and return`_

The exact words, including the operand classes, are in the hex image, which is
the reference for the instruction routines. The table is a reading aid.

Trap entry and return
---------------------

An exception redirect starts the trap-entry routine at

``UcTrapBase + 16 * {s, trap_intr, trap[3:0]}`` (0x400 to 0x7F0)

where ``s`` is 1 when ``trap_priv`` is ``PrivS`` and 0 otherwise. There are 64
routines, one for each target privilege and cause, so that a patch can change
the entry of one cause alone. In the ROM the 32 routines of one privilege are
identical, because the cause and the trap value reach the micro-ops as context
words. Each routine delivers the 13 micro-ops below, in this order.

.. list-table:: Trap entry (``X`` is ``m`` for M and ``s`` for S)
   :header-rows: 1
   :widths: 5 14 14 10 10 10 37

   * - #
     - ``unit``
     - ``op``
     - ``rd``
     - ``rs1``
     - ``rs2``
     - ``imm`` (``use_imm = 1`` unless shown)
   * - 0
     - ``UnitAlu``
     - 0xC2 ``upc``
     - t0
     - none
     - none
     - 0, ``use_imm = 0``
   * - 1
     - ``UnitCsr``
     - 0xC1 ``ucsrw``
     - none
     - t0
     - none
     - ``Xepc`` (0x341, 0x141)
   * - 2
     - ``UnitAlu``
     - 0xC6 ``ucause``
     - t1
     - none
     - none
     - cause word ``{trap_intr, 27'b0, trap}``
   * - 3
     - ``UnitCsr``
     - 0xC1 ``ucsrw``
     - none
     - t1
     - none
     - ``Xcause`` (0x342, 0x142)
   * - 4
     - ``UnitAlu``
     - 0xC1 ``uli``
     - t2
     - none
     - none
     - ``trap_value[31:0]``
   * - 5
     - ``UnitAlu``
     - 0xC7 ``ujoin``
     - t2
     - t2
     - none
     - ``trap_value[63:32]``
   * - 6
     - ``UnitCsr``
     - 0xC1 ``ucsrw``
     - none
     - t2
     - none
     - ``Xtval`` (0x343, 0x143)
   * - 7
     - ``UnitCsr``
     - 0xC0 ``ucsrr``
     - t3
     - none
     - none
     - ``Xstatus`` (0x300, 0x100)
   * - 8
     - ``UnitAlu``
     - 0xC3 ``ustatus_trap``
     - t3
     - t3
     - none
     - privilege (3, 1)
   * - 9
     - ``UnitCsr``
     - 0xC1 ``ucsrw``
     - none
     - t3
     - none
     - ``Xstatus`` (0x300, 0x100)
   * - 10
     - ``UnitCsr``
     - 0xC0 ``ucsrr``
     - t4
     - none
     - none
     - ``Xtvec`` (0x305, 0x105)
   * - 11
     - ``UnitAlu``
     - 0xC8 ``uvector``
     - t4
     - t4
     - t1
     - 0, ``use_imm = 0``
   * - 12
     - ``UnitSystem``
     - 0xC1 ``utrap``
     - none
     - t4
     - none
     - privilege (3, 1)

``mret`` and ``sret`` start like any other microcoded instruction, from their
entries ``UcMret`` and ``UcSret``, and deliver these 5 micro-ops.

.. list-table:: Trap return (``mret`` value first, then ``sret``)
   :header-rows: 1
   :widths: 5 14 22 8 8 8 35

   * - #
     - ``unit``
     - ``op``
     - ``rd``
     - ``rs1``
     - ``rs2``
     - ``imm`` (``use_imm = 1``)
   * - 0
     - ``UnitCsr``
     - 0xC0 ``ucsrr``
     - t0
     - none
     - none
     - ``mepc`` 0x341, ``sepc`` 0x141
   * - 1
     - ``UnitCsr``
     - 0xC0 ``ucsrr``
     - t1
     - none
     - none
     - ``mstatus`` 0x300 for both
   * - 2
     - ``UnitAlu``
     - 0xC4 ``ustatus_mret``, 0xC5 ``ustatus_sret``
     - t2
     - t1
     - none
     - 0, ``use_imm = 0``
   * - 3
     - ``UnitCsr``
     - 0xC1 ``ucsrw``
     - none
     - t2
     - none
     - ``mstatus`` 0x300 for both
   * - 4
     - ``UnitSystem``
     - 0xC0 ``uxret``
     - none
     - t0
     - t1
     - privilege returned from (3, 1)

``sret`` works on ``mstatus`` rather than ``sstatus`` because it must clear
``MPRV``, which ``sstatus`` does not show.

In both tables ``t0`` to ``t4`` are the integer registers 32 to 36 (``rd.cls =
RegInt``), "none" is ``{RegNone, 0}``, and ``rs3`` is none. Every other field
follows `Other micro-op fields`_:

* ``pc``, ``rvc``, ``ftq_idx`` and ``slot`` are those of the redirect for trap
  entry, and of the instruction for a return
* ``aux`` is 0 for trap entry (context word 0 is 0). For a return it is formed
  from the instruction as for every routine, which gives 0x8010 for ``mret``
  and 0x8000 for ``sret``
* ``first`` is set on micro-op 0 only, and ``last`` and ``serialize`` on the
  final micro-op only
* ``from_rom`` is set on every micro-op of an unpatched routine, and ``gen``
  is the active generation
* ``fused``, ``pred_taken``, ``pred_target``, ``fault`` and ``fault_upper`` are 0

A patched routine delivers what its patch words say instead, under the rules
of `Patch CAM`_.

The block only delivers these micro-ops, and the back end executes them in
order. ``ustatus_trap`` reads the privilege the trap is taken from out of the back
end's own state, which changes only at ``utrap``. After the routine's
serializing micro-op the back end sends ``RedirResume`` to the handler address
with the new privilege on ``csr_i``. After a return it does the same with the
return address.

Patch images and generations
----------------------------

The patch unit holds an active and a staging image (patch RAM bank, CAM,
encoding-match table). APB writes reach the staging image only. A commit
swaps the two when the sequencer is idle at an instruction boundary, or in the
cycle of a back-end redirect while the commit is pending, and increments the
generation (8 bits, wrapping, 0 after reset). After a commit the staging image
holds the previous active image.

Every micro-op carries the generation of the image it was expanded from. A
reference model keeps the image of each generation and expands a routine with
the image of the generation on its micro-ops. No routine mixes two images. The
register map is in the patch register note.
