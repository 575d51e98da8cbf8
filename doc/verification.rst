Verification
============

Bus-functional models
---------------------

The L2 model and the page walker model share one sparse byte memory
(``cfe_tb_mem_pkg``). The testbench loads the program image into it, and the back-end
model writes the program's committed stores into it through the L2 model. Bytes that were
never loaded or written read as zero.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``mem_load_hex(path)``
     - load a program image, returns the number of bytes
   * - ``mem_read8``, ``mem_read(addr, size)``, ``mem_read64``, ``mem_read256``
     - little-endian reads, ``mem_read256`` returns the aligned 32-byte window
   * - ``mem_write8``, ``mem_write(addr, data, size)``
     - little-endian writes of 1 to 8 bytes
   * - ``mem_present``, ``mem_clear``
     - byte loaded or written, empty the memory

The L2 and walker models change their outputs at the rising clock edge, and the APB
master drives on the falling edge. The L2 and walker models count the protocol errors they
find in ``protocol_errors`` and also report them with ``$error``, which stops the run
unless Verilator's error limit is raised.

L2 model
~~~~~~~~

``cfe_axi_l2_bfm`` is an AXI4 read slave (AR and R channels). It accepts INCR and WRAP
bursts of up to 32 bytes a beat. Every burst waits a random latency, then its beats go out
one per cycle when the R channel is free, with random cycles without a beat. Bursts of one
ID return in order, while bursts of different IDs return out of order and their beats
interleave. Data is read from the memory at the AR handshake by default. A line requested
before a store commits then returns the old bytes, which is how the stale-line case of
self-modifying code is reached. ``RVALID`` and the beat are held until ``RREADY``.

.. list-table::
   :header-rows: 1

   * - Task
     - Plusarg
     - Default
     - Effect
   * - ``set_latency(min, max)``
     - ``+l2_lat_min=``, ``+l2_lat_max=``
     - 4, 20
     - cycles from the AR handshake to the first beat
   * - ``set_r_stall(pct)``
     - ``+l2_r_stall=``
     - 10
     - chance of no beat in a cycle with one ready
   * - ``set_ar_stall(pct)``
     - ``+l2_ar_stall=``
     - 10
     - chance of ``ARREADY`` low
   * - ``set_order(reorder, interleave)``
     - ``+l2_in_order`` clears both
     - 1, 1
     - return order across IDs and beat interleaving
   * - ``set_sample_at_ar(on)``
     -
     - 1
     - read the memory at the AR handshake (1) or at each beat (0)
   * - ``add_error_range(base, limit, resp)``, ``clear_error_ranges``
     - ``+l2_error_base=``, ``+l2_error_limit=``, ``+l2_error_decerr``
     - none
     - every beat of a burst that touches the range answers ``resp`` (SLVERR, or DECERR
       with ``+l2_error_decerr``)
   * - ``set_error_beat(beat)``
     - ``+l2_error_beat=``
     - -1
     - only beat ``beat`` (0 is the first beat sent) of such a burst carries the error,
       or every beat for -1
   * - ``add_slow_line(addr, cycles)``
     -
     - none
     - a burst that touches the 64-byte line of ``addr`` waits ``cycles`` for its first
       beat (the last value given applies to every slow line)
   * - ``apply_store(addr, data, size)``
     -
     -
     - write a committed store into the memory
   * - ``set_unique_ids(on)``
     -
     - 1
     - flag a second burst on an ID with one outstanding
   * - ``set_rready_check(on)``
     -
     - 1
     - flag ``RREADY`` low after the first cycle out of reset
       (``+l2_no_rready_check`` clears it)
   * - ``set_stale_after_reset(on)``
     -
     - 0
     - in the first cycle after a reset, show the next beat of the oldest burst that
       the reset dropped, with its data inverted (counted in ``stale_beats``)
   * - ``set_outlive_reset(on)``
     -
     - 0
     - keep every burst through a reset of the fetch unit (see below)

The model checks that the AR channel stays stable while ``ARREADY`` is low, that the burst
type is INCR or WRAP, that a WRAP burst has 2, 4, 8 or 16 beats and an address aligned to
the beat size, that the beat size is at most the bus width, and that an INCR burst stays in
one 4 KiB page. It counts AR handshakes (``ar_count``), beats (``beat_count``) and error
beats (``error_count``). The model shares the fetch unit's reset, which drops every burst.

With ``set_outlive_reset(1)`` the model is an L2 that runs on through a reset of the fetch
unit. It keeps its bursts, shows no new beat and takes no AR while ``rst_ni`` is low, and a
beat already shown waits for its handshake. ``RREADY`` high in a reset cycle is a protocol
error. After the reset, ``ARREADY`` stays low until every burst from before the reset has
been returned, and those beats go out once the first AR is offered, so they meet a miss
that waits on its AR. They are counted in ``stale_beats``.

Every test sets its own latency and stall figures in the L2 and walker models when it
starts. The plusargs of both models are applied again after that, so they override the
test's figures.

Page walker model
~~~~~~~~~~~~~~~~~

``cfe_ptw_bfm`` walks Sv39 and Sv48 tables in the shared memory from the root given by
``set_satp`` (the full ``satp`` value from the trace), ``set_root`` or ``+ptw_root=``
(hexadecimal PPN). It takes a request when ``req_ready`` is high, which drops at random
(``set_ready_stall``, ``+ptw_stall=``, default 10%), and answers after a random latency
(``set_latency``, ``+ptw_lat_min=``, ``+ptw_lat_max=``, default 2 to 12 cycles) with a
one-cycle ``resp_valid``. Leaves at level 0, 1 and 2 give 4 KiB, 2 MiB and 1 GiB pages, and
``perm`` holds the leaf's low 8 bits.

The walk raises a page fault for an invalid entry, a writable entry without read, nonzero
bits 63:54, a pointer at level 0, a misaligned superpage, a leaf at level 3 (Sv48) and a
VPN that is not sign-extended in Sv39. It raises an access fault when a table read falls
in a range set with ``add_access_fault_range``, or when the leaf's PPN does not fit in the
physical address. The A, U and X bits are left to the ITLB. A second request while a walk
is outstanding, a request that changes or drops before ``req_ready``, and a request with a
``satp`` mode other than Sv39 or Sv48 are protocol errors.

With ``set_stale_after_reset(1)``, a walk that was outstanding when a reset came is
answered in the first cycle after the reset, with the PPN moved to the next page of the
leaf's size, so that a design which installs the answer fetches wrong bytes. The model
takes no request in that cycle, as the interface requires. Such answers are counted in
``stale_responses``. Without a stale answer, ``req_ready`` is high in the first cycle.

APB master
~~~~~~~~~~

``cfe_apb_bfm`` drives the patch port. A transfer drives its setup phase on a falling
edge, its access phase one cycle later, and waits for ``PREADY`` for at most 1,000 cycles.
A reset during a transfer ends it with an error and counts it in ``aborted_count``.
Transfers are separated by one idle cycle. The staging tasks use the register map of the
patch registers note and secure, privileged accesses.

.. list-table::
   :header-rows: 1

   * - Task
     - Effect
   * - ``apb_write(addr, data, strb, prot, err)``, ``apb_read(addr, data, err)``
     - one transfer, ``err`` is ``PSLVERR``
   * - ``stage_ram(first, words, err)``
     - ``RAM_ADDR`` once, then a ``RAM_DATA_LO`` and ``RAM_DATA_HI`` pair per word
   * - ``stage_cam(index, addr_word, map_word, err)``
     - raw ``CAM_ADDR`` and ``CAM_MAP`` values, detour fields included
   * - ``stage_cam_simple(index, addr, mask, target, err)``
     - valid substitution entry
   * - ``stage_enc(index, entry, err)``
     - ``ENC_VALUE``, ``ENC_MASK`` and ``ENC_ENTRY`` from a ``cfe_enc_match_t``
   * - ``clear_staging(err)``
     - every CAM and encoding-match entry invalid
   * - ``stage_image(path, err)``
     - ``clear_staging``, then every entry of a patch image file
   * - ``commit(err)``, ``wait_commit_done(max_polls, err)``
     - write ``COMMIT``, poll ``STATUS.PENDING`` until it clears

A patch image file holds one entry a line, with hexadecimal fields, and ``#`` starts a
comment. Consecutive RAM words are staged with one ``RAM_ADDR`` write.

::

   ram INDEX WORD
   cam INDEX CAM_ADDR CAM_MAP
   enc INDEX ENC_VALUE ENC_MASK ENC_ENTRY

Programs and their images
-------------------------

Test programs live in ``dv/tests/cases``. They are built with
``riscv64-unknown-elf-gcc`` for rv64gcv (``-O2 -mcmodel=medany``), linked by
``lib/link.ld`` to start at ``0x8000_0000`` in M mode (the testbench boot address), and
started by ``lib/crt0.S``. The start-up code opens one PMP entry over the whole address
space (QEMU starts with none, and S and U code would fault), sets ``mstatus.FS`` and
``mstatus.VS``, clears the BSS and calls ``main``. A zero return writes ``0x5555`` to
the test finisher at ``0x10_0000``. A nonzero return, a ``test_fail(code)`` call or an
unexpected trap writes a failure code instead, which makes QEMU exit with a nonzero
status and the build stop. ``make programs`` builds, for every program ``NAME``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``build/programs/NAME.elf``
     - linked program
   * - ``build/programs/NAME.hex``
     - memory image
   * - ``build/programs/NAME.dis``
     - disassembly
   * - ``build/programs/NAME.trace``
     - correct-path instruction trace

The memory image is the byte-wide Verilog hex format of ``objcopy -O verilog
--verilog-data-width=1``, so ``$readmemh`` reads it into a byte array. A line ``@ADDR``
sets the byte address (hexadecimal, no prefix) and every other token is one byte at the
next address. Addresses are physical (the load addresses of the ELF sections). Page tables
are static data in the image, so the page walker model finds them without running any
start-up code.

Directed programs
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Program
     - Content
   * - ``loop_alu``
     - counted loop over 96 straight-line integer instructions, 16- and 32-bit mixed
   * - ``loop_hash``
     - C hash loop, unrolled 16 times
   * - ``loop_matrix``
     - C integer matrix product, inner loop unrolled, self-checking
   * - ``call_heavy``
     - nested calls of small functions and calls through a pointer table
   * - ``switch_table``
     - ``switch`` compiled to a jump table, mostly a repeating case pattern
   * - ``straddle``
     - 32-bit instructions at byte 30 of a window in a hot loop (including the back
       edge, a call and a branch target) and in cold code that crosses lines and a page
   * - ``vector_seg``
     - loop of segment (unit-stride, strided, indexed) and whole-register loads, stores
       and moves
   * - ``trap_mret``
     - ``ecall`` from M, S and U, illegal instruction, ``ebreak`` and ``c.ebreak``,
       ``mret``, ``sret`` with U ecalls delegated to S
   * - ``page_split_sv39``
     - S mode under Sv39 (see below)
   * - ``page_split_sv48``
     - U mode under Sv48 (see below)
   * - ``smc_fencei``
     - hot loop whose 32-bit and 16-bit instructions are rewritten before each of 16
       passes, each rewrite followed by ``fence.i``, then 8 cold sites each rewritten on
       the line right behind its own store and ``fence.i`` (so the old line is requested
       before the store commits), self-checking
   * - ``patch_midflight``
     - loop of microcoded instructions (``vmv8r.v``, ``vlseg8e32.v``, ``vs8r.v``,
       ``vl4re32.v``) in which the testbench commits a patch
   * - ``enc_match``
     - hot loop holding ``xori a5, a5, 0x5a5`` (``0x5a57c793``) and ``c.slli a4, 5``
       (expanded ``0x00571713``), the encodings that the testbench matches once the loop
       is cached
   * - ``carried_end``
     - a loop over three windows, each with a branch in its first half taken forward
       on every third pass, a straddler from the second window into the third, and a
       jump that gives 15 blocks every three passes
   * - ``latency_refetch``
     - six branches on random bits, each in its own window, taken to windows that start
       with ``vlseg2e32.v`` and jump back, and an ``sfence.vma`` on every pass
       (``latency_refetch_hot`` is built without it)
   * - ``latency_window_end``
     - eight branches on random bits, each taken to byte 30 of a window that holds
       ``vlseg2e32.v`` there and a jump back in the next window, half of them across a
       line and one on the last window of a page, and an ``sfence.vma`` on every pass.
       It is built without the fence (``latency_window_end_hot``), with a plain 32-bit
       ``addi`` (``latency_window_end_plain``) and with a ``c.addi``
       (``latency_window_end_short``) in place of the segment load
   * - ``latency_override``
     - indirect calls on random bits to 256 targets, one per window, each starting
       after 0 to 7 halfwords with an ``add``, a ``c.add``, ``vlseg2e32.v`` or
       ``vl1re8.v`` and returning within its window, behind direct calls to every
       target, with an ``sfence.vma`` every 8 calls (``latency_override_hot`` is
       built without it)
   * - ``latency_fifth_jump``
     - six branches on random bits, each taken to byte 16 of a window whose four
       branches ahead of it are taken in turn in a warm-up, so that the jump back
       after its ``vlseg2e32.v`` is the fifth branch of the window. Plain code fills
       the windows around each target and after each branch
   * - ``latency_skipped_line``
     - 132 groups of five lines, the first ending in a jump over the second, so that
       only next-line prefetch brings the second in, and 16 KiB of plain code after
       them, which moves the way prediction of every set off the skipped lines. An
       indirect jump then goes once to each skipped line, whose first window
       starts with ``vlseg8e32.v`` (an ``addi`` in the first four groups) and whose
       second starts with a jump back
   * - ``latency_late_jump``
     - 164 groups of five lines as in ``latency_skipped_line``, whose skipped line
       holds ``vlseg4e8.v``, five 32-bit ``addi`` and a jump back at halfword 12,
       the 7th instruction. It is built with a plain ``addi`` at the head
       (``_plain``), with a sixth ``addi`` that moves the jump to halfword 14
       (``_last``), with six ``c.addi`` that move it to halfword 8 (``_short``),
       with an ``addi`` that starts at byte 62 of the line before and straddles
       into the window, the jump being the 8th instruction (``_straddler``), and
       with a call to the line and a return in place of the jump
       (``latency_late_return``). The ``_last``, ``_short`` and return builds come
       with a segment load or a plain ``addi`` at the head. The first four groups
       hold an ``addi`` and the jump right behind it
   * - ``latency_stall``
     - six branches on random bits per iteration, each skipping three ALU
       instructions of both lengths, two of them taken to a ``vlseg4e8.v``, in a
       loop of six iterations that an ``sfence.vma`` and a jump back follow, so that
       the first iteration after the fence misses in the micro-op cache while the
       instruction cache holds the code (``latency_stall_plain`` has a plain 32-bit
       ``addi`` in place of each segment load)
   * - ``fault_follow``
     - a 32-byte window of an ``addi``, the illegal word ``0xffffffff`` and six
       ``addi``, called 400 times, with an M handler that steps over the word
   * - ``resume_first_block``
     - a window at the boot address of ``csrrw x0, satp, t0``, ``jalr ra`` to the
       fall-through at halfword 5 and, as the 8th instruction, a ``jal`` back to the
       boot address at halfword 11, three passes. It has no start-up code, so the
       ``satp`` write is the first instruction after reset (full trace)
   * - ``enc_match_jump``
     - hot loop holding ``j`` (``0x00c0006f``) and an always-taken ``bgez a0``
       (``0x00055663``), each skipping two adds that write registers no branch reads
   * - ``redirect_fill``
     - 9 KiB of straight-line code run 12 times, larger than the micro-op cache, with a
       branch on a random bit every 12 instructions, so mispredicts meet fills
   * - ``ras_overflow``
     - recursion 40 to 47 deep, a random branch and a call of one of two leaves in each
       frame on the way back up
   * - ``ras_nested_leaf``
     - a leaf called 40 times in a loop three frames deep, one function a window so
       that no window holds more than two branches
   * - ``override_redirect``
     - a branch at byte 12 of a window entered right after a random-bit mispredict,
       always taken for 400 iterations, then taken three times in four, so that P2
       overrides the micro-BTB with the FTQ empty, self-checking
   * - ``uc_one_window``
     - ``fence.i`` in every other round, then a loop that fits in one window and a
       routine entered at byte 12 and then at byte 0 of its window, self-checking
   * - ``drop_mix``
     - 400 laps of a ``c.j`` as the fifth branch of its window, a ``c.j`` and a call
       behind straddlers, a return two bytes into the window after a straddler, a
       loop of two or three passes, and four indirect calls through a table of eight
       targets with a branch after each, ``fence.i`` in every eighth lap,
       self-checking
   * - ``shared_window``
     - a hot loop calling ``f`` (bytes 0 to 9 of a window) and ``g`` (from byte 16 of
       the same window)
   * - ``fetch_error``
     - ``fence.i``, then code in the line before ``0x8008_0000`` that runs on into that
       line; a locked PMP entry makes the line fault in QEMU, and the fetch-error tests
       make it answer SLVERR in the L2 model
   * - ``user_kernel_window``
     - Sv39, S-mode code on a page with U clear calls a window 30 times, then ``sret``
       to U mode with the same ASID, where a jump into that window must take an
       instruction page fault, 20 rounds
   * - ``asid_stale_btb``
     - Sv39, VA ``0x4000_0000`` holds an ``add`` at ``0x4000_0008`` under ASID 2 and a
       taken jump there under ASID 1; M mode switches ``satp`` between the two without
       ``sfence.vma``, 12 rounds each, self-checking
   * - ``asid_call_length``
     - Sv39, VA ``0x4000_0000`` holds a call at ``0x4000_000c``, a 16-bit
       ``c.jalr`` under ASID 1 and a 32-bit ``jal`` under ASID 2, to a function at
       ``0x4000_0040`` in each; M mode switches ``satp`` between the two without
       ``sfence.vma``, 12 rounds of 30 calls each, self-checking
   * - ``long_routine``
     - whole-register moves behind branches on a random bit, at 32 call sites whose
       returns land in cold windows that end with a jump behind seven adds, then a
       hot loop of two moves beside a branch of period four, self-checking
   * - ``sfence_select``
     - Sv39, S-mode code on three 4 KiB pages (A, B and a global page G) and a 2 MiB
       page, run ten times a round under ASIDs 1 and 2; between the runs M mode issues
       ``sfence.vma`` with an address only, an ASID only, or both, on each kind of page
       (listed in the program), 4 rounds, self-checking
   * - ``walk_faults``
     - Sv39, S mode calls 20 faulting targets a round: on 4 KiB, 2 MiB and 1 GiB pages a
       leaf without X, without A and with U set, an invalid entry and a leaf beyond the
       physical address space, a misaligned 2 MiB and 1 GiB superpage, a 4 KiB leaf with
       W and not R, a pointer at level 0, and a VA above the Sv39 range; good pages of
       the three sizes hold leaf functions; odd rounds flush the TLB first, 8 rounds,
       self-checking (``menvcfg.ADUE`` is cleared so that QEMU faults on a clear A bit)
   * - ``page_split_mega``
     - Sv39, S mode calls the ends of three consecutive 2 MiB pages: a 32-bit
       instruction crossing into the next page, a 16-bit instruction ending the page
       with the next page following, and a 32-bit instruction crossing into an invalid
       range, which takes an instruction page fault on its upper half; the next page is
       dropped from the TLB before each crossing, 30 rounds, self-checking
   * - ``satp_chain``
     - Sv39, S mode under ASID 0xa1 runs a chain of 8 pages, each starting with
       ``sfence.vma`` of that ASID alone and ending with a ``csrrw`` of ``satp`` with
       the value it holds, so fetch runs on into the next page while the write
       serializes; M mode then switches ``satp`` to ASID 0 with no fence, where the same
       VAs map other code, 16 rounds each with a full fence first, self-checking
   * - ``itlb_capacity``
     - Sv39, S mode calls a leaf on each of 40 consecutive 4 KiB pages, 20 rounds with
       no ``sfence.vma``; each page has a physical page of its own, because QEMU shares
       one translation among the virtual addresses of a physical page
   * - ``fetch_error_jump``
     - ``fence.i``, then a jump from far away to byte 32 of the error line of
       ``fetch_error``, so that the fetch is a demand miss with no prefetch before it,
       20 rounds
   * - ``trip_count``
     - an inner loop of trip count 300 run 40 times, longer than the global history
   * - ``branch_pattern``
     - two branches that repeat a pattern of period 5 (taken four times in five, and
       twice in five) in a loop of 6,000 iterations, self-checking
   * - ``indirect_pattern``
     - an indirect call through a table of four leaves, selected by ``i mod 4``, after
       two branches on bits 0 and 1 of ``i``, 1,500 rounds
   * - ``rvc_windows``
     - compressed branches and jumps (``c.beqz``, ``c.bnez``, ``c.j``, ``c.jr``,
       ``c.jalr``) as first, second, third and fourth branch of a window, at its last
       halfword, beside 32-bit branches and in front of straddlers, on outcomes from a
       rotating 64-bit pattern that changes every 64 passes (10 patterns); RV64 has no
       ``c.jal``
   * - ``seq_back_to_back``
     - loop of 19 microcoded instructions back to back with routines of 1 to 9
       micro-ops, a ``fence`` among them, and a serializing ``csrs mstatus`` every
       eighth pass
   * - ``jump_chain``
     - chains of 40 windows, each holding two micro-ops, then one, then one and two in
       turn, entered at a different halfword in every window and left by a jump to the
       next, 220 passes each, self-checking
   * - ``ras_wrong_path``
     - a random branch three calls deep; on a mispredict the wrong path returns twice
       and calls a long leaf, so the correct path then returns through an entry that
       the wrong path overwrote, 600 passes, self-checking
   * - ``redirect_targets``
     - 3,600 indirect calls in a random order to targets of four kinds (``add``,
       ``vmv2r.v``, ``vl1re8.v`` and a 32-bit ``add`` at halfword 15), each returning
       at once; every kind has 32 cold targets 2 KiB apart, which share one micro-op
       cache set but fill exactly the 4 ways of 8 instruction cache sets, and 4 hot
       targets in windows of their own; the cold straddlers and two of the hot ones
       cross a 64-byte line; a first pass calls every target once
   * - ``ras_deep_wrong_path``
     - as ``ras_wrong_path`` (``lib/ras_wrong_path.inc``) one level deeper: on a
       mispredict the wrong path returns three times and then calls a leaf of 56
       windows, more than the FTQ holds, so it overwrites the third entry from the top
       before the redirect; 300 passes, self-checking
   * - ``ras_stage_sweep``
     - a loop of 10 iterations, then three calls down to a 32-bit return that starts
       a window, behind three windows of 32-bit ``addi``, 500 passes, self-checking
   * - ``end_length_swap``
     - 64 sites of 64 bytes, each with a call (``c.jalr`` or ``jalr ra``) or a jump
       (``c.j`` or ``jal``) at one halfword of its first window, 16 halfwords by two
       lengths by two kinds; after 12 passes the four bytes at every site are copied
       from a shadow copy that holds the other length at the same halfword, then
       ``fence.i`` and 12 more passes; self-checking
   * - ``queue_chain_one``, ``queue_chain_two``, ``queue_chain_mixed``
     - chains of 64 windows of one micro-op, of two, and of one and two in turn, as in
       ``jump_chain`` (``lib/window_chain.inc``), 200 passes
   * - ``uc_capacity``
     - a 6 KiB loop of 128 windows of eight cracked ``c.sd`` and eight ``c.addi`` (24
       micro-ops, a group of 3 ways) and 64 windows of eight 32-bit adds, so that 7
       ways of every micro-op cache set are in use, 60 laps; self-checking
   * - ``ic_capacity``
     - a 48 KiB loop of 32-bit adds, three lines in every instruction cache set, 3 laps
   * - ``miss_burst``
     - a chain of 32 jumps, one window in each 128-byte block, closed by ``fence.i``,
       12 rounds
   * - ``ubtb_chain``
     - a loop of 48 windows 64 bytes apart, each of seven adds and a jump to the next,
       500 laps
   * - ``itlb_full``
     - ``itlb_capacity`` built with 47 leaf pages, so that with the loop's own page 48
       translations are in use
   * - ``straight_code``
     - 600 32-bit ``addi`` from a line start, 75 windows with no control transfer,
       self-checking
   * - ``branch_periods``
     - a loop of six conditional branches, each falling through once in a fixed period
       of 2, 3, 4, 5, 3 and 4 passes, 4,000 passes, self-checking
   * - ``claim_pair``
     - 500 passes of a branch on a random bit into one of two windows that each hold
       two adds, a whole-register move (``vmv4r.v`` or ``vmv1r.v``), ``vlseg2e32.v``
       and more adds. The next window closes the pass with a ``c.j`` that the BTB
       never keeps, behind a straddler at halfword 15 in one pair and as the fifth
       branch of its window in the other
   * - ``claim_kept``
     - 256 cold windows, each calling from byte 28 one of two hot windows (a
       ``vlseg8e32.v`` or a ``vmv2r.v`` between adds, then ``c.jr``), whose return
       lands on a window with 0 to 4 adds and a ``c.j`` that no predictor has seen,
       two passes
   * - ``enc_jal_end``
     - 48 windows, each ending a block at a taken ``jal x0, 12`` (``0x00c0006f``)
       that skips two adds, straddling halfword 15 on even sites and at halfword 12 on
       odd ones, with a branch on a random bit and a ``c.j`` to the next site at the
       target, 60 passes
   * - ``claim_mix``
     - 1,500 indirect calls on random bits to 32 sites, each entered after 0 to 3
       halfwords, with 0 to 3 adds, one or two microcoded instructions and adds up to a
       32-bit add at halfword 15, left by a ``c.jr ra`` or a ``c.j`` at halfword 1 of the
       next window, which the BTB never keeps behind the straddler
   * - ``head_kept_cold``
     - 576 cold sites of 128 bytes, each entered once by an indirect call whose
       target is new on every call, with a direct jump, a ``jal ra`` call or a return
       as the 1st to 16th instruction from the target, behind a 32-bit ``addi``, a
       ``c.addi``, a straddler at byte 30, ``vlseg4e8.v``, ``vl1re8.v`` or
       ``vmv1r.v`` and adds, 16-bit in half of the sites and every other one 32-bit
       in the rest
   * - ``head_kept_hot``
     - 900 indirect calls on random bits, each behind four branches on random bits,
       to 270 sites entered after 0 to 15 halfwords, with one of the first
       instructions of ``head_kept_cold`` (or the straddler itself) and adds up to a
       32-bit add at halfword 15, and a jump, call or return at halfword 1 of the next
       window, the 2nd to 17th instruction from the target; an ``sfence.vma`` every 8
       calls (``head_kept_hot_uc`` is built without it)
   * - ``head_kept_length``
     - six rounds of 192 indirect calls on random bits to 192 sites with a ``c.j`` or
       ``jal``, a ``c.jalr`` or ``jalr ra``, or a ``c.jr ra`` or ``ret`` as the 1st to
       16th instruction behind a ``c.addi``, an ``addi``, ``vlseg4e8.v`` or
       ``vl1re8.v``; after each round the four bytes of every transfer are swapped
       with a shadow copy of the other length at the same halfword, then
       ``fence.i`` (full trace)
   * - ``restart_training``
     - 400 passes of six inner loops of six branches on random bits, each skipping
       three 16- and 32-bit adds to a target that starts with ``vlseg4e8.v``,
       ``vl1re8.v`` or an add, then an indirect jump on two random bits to one of
       four tails; the inner loop branch is taken five times in six and each pass
       ends with an ``sfence.vma`` (``restart_training_uc`` is built without it)

The two ASID programs take their page tables and the M-mode code that switches
``satp`` between runs from ``lib/asid_switch.inc``, and each adds its own code for
the two ASIDs and its own final count check.

The paging programs share ``lib/page_split.inc``. The page tables map:

.. list-table::
   :header-rows: 1

   * - VA
     - Page
     - PA
     - Content
   * - ``0x4000_0000``
     - 4 KiB
     - ``0x8020_0000``
     - ends in a 32-bit instruction that crosses into the next page
   * - ``0x4000_1000``
     - 4 KiB
     - ``0x8020_5000``
     - ends in a 16-bit instruction
   * - ``0x4000_2000``
     - 4 KiB
     - ``0x8020_7000``
     - ends in a 32-bit instruction whose upper half is on the invalid page
   * - ``0x4000_3000``
     - invalid
     -
     -
   * - ``0x4020_0000``
     - 2 MiB
     - ``0x8040_0000``
     - leaf function
   * - ``0x8000_0000``
     - 1 GiB
     - ``0x8000_0000``
     - identity, holds a leaf function

Before each crossing the program drops the next page from the TLB (``sfence.vma`` with
that address, issued by M mode on a U-mode ecall under Sv48), so the first half hits and
the second half misses. The third crossing takes an instruction page fault with ``tval``
``0x4000_3000``, and the M-mode handler resumes the loop. Each program runs 50 rounds.

Random programs
~~~~~~~~~~~~~~~

``dv/scripts/gen_random.py --seed N`` writes ``build/programs/rand_sN.S``, a pass loop
over random segments: straight-line integer code in 16- and 32-bit forms, forward branches
on an LFSR bit, short counted loops, calls of leaf functions, jump tables indexed by the
LFSR, whole-register and segment vector operations, ``fence`` and ``fence.i``, and shifts
by a halfword or to a window start. The seeds are fixed in ``RANDOM_SEEDS``
(``dv/programs.mk``), 1 to 8, and the generator draws only from Python's seeded
``random.Random``, so every build gives the same programs.

Two options add branch-heavy code. With ``--compressed-branches`` the program also holds
forward ``c.beqz`` and ``c.bnez`` on LFSR bits and short loops closed by ``c.bnez``, and
with ``--dense-branches`` it also holds runs of two to six forward branches, 16- and
32-bit mixed, with zero to two instructions between them (32-bit only without the first
option). With compressed branches ``a0`` and ``a5`` serve as loop count and branch
condition and leave the data registers. The rules for ``rand_bN`` (dense branches),
``rand_cN`` (compressed branches) and ``rand_dN`` (both options) build these programs for
any seed N, and ``make programs`` builds ``rand_b101`` and ``rand_d101`` (``BRANCH_PROGS``)
for the tests that use them. The options draw from the seeded generator only when given,
so the programs without them do not change.

Denser builds of case programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two case programs are built a second time with a define, for tests whose counted events
would otherwise sit close to their floors. ``vector_seg_stores`` is ``vector_seg`` with
a scalar store, which decode cracks into two micro-ops, in every pass of the loop
(``LOOP_STORE``). ``page_split_sv39_calls`` is ``page_split_sv39`` with sixteen calls to
the 2 MiB page in every round (``LEAF_CALLS=16``), so the micro-op cache holds the leaf
when the next round's fences arrive. ``make programs`` builds both
(``DENSE_CASE_PROGS``), and the tests that use them say so below.

Program statistics
~~~~~~~~~~~~~~~~~~

``dv/scripts/trace_stats.py`` splits a trace into fetch blocks as the predictor forms them
(a block ends at a taken transfer, at its window end or at its second conditional branch)
and counts the windows that hold 90% of the executed instructions. The loop programs meet
the block size that the rate target needs, and their hot code fits the micro-op cache:

.. list-table::
   :header-rows: 1

   * - Program
     - Instructions
     - Instructions per block
     - Hot windows
   * - ``loop_alu``
     - 147,036
     - 9.80
     - 9
   * - ``loop_hash``
     - 151,837
     - 9.95
     - 26
   * - ``loop_matrix``
     - 145,491
     - 7.57
     - 15

Instruction trace
-----------------

The correct-path instruction stream comes from QEMU (``qemu-system-riscv64 -M virt
-bios none``), not from Spike, because Spike is not served by any package registry we can
reach. QEMU runs with one instruction per translation block (``-accel
tcg,one-insn-per-tb=on``) and logs every executed block, every translation and every trap
(``-d in_asm,exec,nochain,int``). Each run is bounded by ``QEMU_TIMEOUT`` (120 s).
``dv/scripts/qemu_trace.py`` converts the log into the trace. It drops the reset stub
that QEMU runs below ``0x8000_0000`` and the jump-to-self loop that may run after the
finisher write. It fails when the log does not end at the finisher, and when the ``next``
field of a line is not the ``pc`` of the line after it.

The trace holds one executed instruction per line, in program order. Lines starting with
``#`` are comments. Every line has the same eleven fields, separated by single spaces, all
in hexadecimal without a prefix:

.. list-table::
   :header-rows: 1

   * - Field
     - Name
     - Meaning
   * - 1
     - ``pc``
     - address of the instruction
   * - 2
     - ``insn``
     - instruction bits, four digits for a 16-bit instruction and eight for a 32-bit one
   * - 3
     - ``len``
     - 2 or 4, or 0 for a fetch that faulted (``insn`` is then 0)
   * - 4
     - ``priv``
     - privilege the instruction runs in (0 U, 1 S, 3 M)
   * - 5
     - ``cause``
     - trap class taken by this instruction (``cfe_trap_e``), or ``ff`` for none
   * - 6
     - ``tval``
     - trap value, 0 without a trap
   * - 7
     - ``next``
     - address of the next executed instruction, the handler when a trap is taken
   * - 8
     - ``satp``
     - ``satp`` in effect for the next instruction
   * - 9
     - ``st_addr``
     - address of a store made by this instruction
   * - 10
     - ``st_size``
     - bytes stored (1, 2, 4 or 8), 0 without a store
   * - 11
     - ``st_data``
     - stored data, right aligned

An instruction with a cause other than ``ff`` did not retire. A fetch fault on the second
half of an instruction that crosses a page has ``tval`` equal to the page boundary, which
is ``pc + 2``. The privilege of a faulting fetch is that of the instruction before it,
because QEMU logs no block for it, so a program must not ``mret`` or ``sret`` straight to
a faulting address. The last line is the store to the test finisher.

Stores and ``satp`` need the register file, which QEMU logs only at a large cost
(``-d cpu``, about 2 KB per instruction), so each program is traced in one of two modes:

- A plain trace has ``satp`` 0 and no stores. The converter fails if the program writes
  ``satp`` or if the bytes of an instruction change between two translations.
- A full trace (programs listed in ``FULL_TRACE`` in ``dv/programs.mk``) records every
  integer store (``sb`` to ``sd`` and their compressed forms) and every ``satp`` value.
  The converter fails if code changes at an address that no recorded store wrote, so
  floating-point, vector and atomic stores must not write code. Code is kept per
  ``satp`` value, so one VA can hold different code in two address spaces. The first
  line is the comment ``# full``. For ``sfence.vma`` the values of ``rs1`` and ``rs2``
  are recorded in ``st_addr`` and ``st_data``, with ``st_size`` 0.

The back-end model hands each recorded store to the L2 model (``apply_store``) when the
store commits, so the next fetch after ``fence.i`` sees the new bytes of self-modifying
code. It hands each new ``satp`` value to the page walker model (``set_satp``).

Testbench
---------

The top-level testbench (``dv/tb/cfe_tb_top.sv``) is module based. It holds the fetch
unit in its default configuration, the AXI4 L2 model, the page-walker model, the APB4
model and the back-end model (``dv/tb/cfe_backend_bfm.sv``). ``dv/tb/files.f`` lists its
files after ``rtl/cfe_ifu.f``. It loads the program image into the shared memory, the
trace and the microcode ROM image into the reference model, ties ``boot_addr_i`` to
``0x8000_0000`` and starts in M mode with ``satp`` bare. Each run ends with one line,
``PASS name`` or ``FAIL name: reason``, and a non-zero exit code on failure.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+test=NAME``
     - test sequence (below)
   * - ``+prog=PATH``
     - memory image; the trace is the file of the same name ending in ``.trace``
       unless ``+trace=PATH`` is given
   * - ``+rom=PATH``
     - ROM hex image from the microcode assembler
   * - ``+seed=N``
     - seed of every random choice in the testbench
   * - ``+max_insts=N``
     - random tests stop with a pass after N retired instructions
   * - ``+max_cycles=N``
     - a run that has not finished by then fails
   * - ``+min_overrides=N``
     - the run fails with fewer than N overrides on ``events_o.pred.overrides``
   * - ``+max_ret_mispredicts=N``
     - the run fails when more than N returns were predicted to a wrong target (a
       return that the BTB did not find is counted apart and not checked)
   * - ``+max_ret_excess=N``
     - the run fails when more returns were predicted to a wrong target than the
       reference model's 32-entry circular stack gets wrong, plus N
   * - ``+exact_returns``
     - the run fails when a correct-path return whose plain-stack entry was written
       is predicted to another target than that entry (see `Reference model`_); a
       return that the BTB did not find is counted apart
   * - ``+expect_bus_error``
     - the run fails when no read got an error response
   * - ``+min_pd_redirects=N``
     - the run fails with fewer than N pre-decode redirects
       (``events_o.pred.pd_redirect``)
   * - ``+min_uc_share=N``, ``+rate_warmup=N``
     - in the ``rate`` test, measure from N cycles after the first micro-op and fail
       when the micro-op cache share is below N percent
   * - ``+slow_lat=N``
     - read latency of the rewritten lines in the ``smc_slow`` test (400)
   * - ``+sweep=N``
     - offsets swept by the ``patch_sweep`` test (24)
   * - ``+resets=N``
     - resets in the ``reset`` test (3)
   * - ``+reset_in_walk``
     - in the ``reset`` test, wait for a walk in flight rather than a read before each
       reset
   * - ``+stale_walk``
     - in the ``reset`` test, the walker model answers the walk that the reset dropped
   * - ``+satp_detour``
     - set ``satp_detour`` in the back-end model (see `Back-end model`_)
   * - ``+check_walk_state``
     - the run fails when a new walk request carries a ``satp`` mode or ASID other
       than those of ``csr_i`` in the cycle of one of the last two redirects
   * - ``+reset_half_burst``
     - in the ``reset_l2`` test, reset once the first beat of the read has been taken
       and before the second is shown
   * - ``+fence_in_walk``, ``+fence_gap=N``
     - in the ``sfence`` test, force an ``sfence.vma`` on the page of a walk in flight,
       in the three selective forms in turn, at most once every N cycles (300)
   * - ``+detour_word=N``
     - in the ``patch_cost`` test, place the jump patch on word N of the most frequent
       routine that has more than N words
   * - ``+max_mispredicts=N``, ``+max_ind_mispredicts=N``
     - the run fails with more than N back-end mispredicts, or more than N indirect
       jumps and calls (returns excluded) predicted to a wrong target
   * - ``+max_missed_jumps=N``
     - the run fails when more than N correct-path ``jal``, ``c.j`` and returns reach
       the back-end model without ``pred_taken``
   * - ``+check_ports``
     - check the port fields and reset outputs (see below)
   * - ``+enc_wait=N``, ``+min_matched_transfers=N``
     - in the ``enc_match`` test, commit the encoding match after N cycles (3,000), and
       fail with fewer than N control transfers replaced by their routine
   * - ``+min_target_samples=N``, ``+mispredict_delay_min=N``
     - samples that each target kind needs in the ``latency_targets`` test (200, and
       at 0 a kind with none is left out), and the least delay of a mispredict in
       cycles
   * - ``+check_fault_quiet``, ``+min_faults=N``
     - also fail on a lane after an illegal-instruction fault micro-op before the next
       redirect, and fail with fewer than N fault micro-ops taken
   * - ``+rounds=N``
     - redirects of each kind that must meet a pending commit in the
       ``commit_redirect`` test, within 4N tries (8)
   * - ``+check_swap_cycle``
     - in the ``commit_redirect`` test, also check the cycle in which the swap is
       reported
   * - ``+holds=N``
     - holds of every commit in the ``ftq_hold`` test (4)
   * - ``+wrong_path=N``
     - percent chance of a resume on a dropped wrong-path branch (``wrong_path_pct``);
       the run fails when none was sent
   * - ``+swaps=N``, ``+commit_bursts=N``, ``+drop_random``
     - in the ``drop_sweep`` test, N empty patch commits from the first pre-decode
       redirect on, commits held for 1 to N cycles every 20 to 220 cycles, and the
       stimulus of ``random`` rather than ``smoke``
   * - ``+min_swap_meets=N``, ``+min_override_meets=N``
     - in the ``drop_sweep`` test, the run fails with fewer than N swaps or P2
       overrides within two cycles after a pre-decode redirect
   * - ``+stall_detour``
     - in the ``stall_bursts`` test, commit a detour patch of the hot routine first
   * - ``+detour_words=N``, ``+detour_entry=H``
     - with ``+stall_detour``, the entry word keeps its copies and jumps to N added
       words in the patch RAM, on the routine at entry H (hexadecimal) if given
   * - ``+mispredict_from=N``
     - ``+max_mispredicts`` counts only the mispredicts after N retired instructions
   * - ``+max_walks=N``
     - the run fails with more than N accepted walk requests
   * - ``+stall_pct=N``
     - percent chance that rename starts a stall in a cycle, in place of the test's own
       value (``stall_bursts`` sets its own between the bursts)
   * - ``+stall_run=N``
     - each stall lasts 1 to N cycles at random (``stall_run_max``) rather than one
   * - ``+commit_asap``
     - report a block in the cycle after it is complete, with no lag
   * - ``+min_cut_returns=N``
     - the run fails with fewer than N missed returns cut from a kept head and
       fetched again
   * - ``+commit_open``
     - report the current block at every instruction end, which breaks the commit
       rule of the interface and must fail once a missed return is cut from a block
   * - ``+trace_swap``
     - print every redirect, swap and commit event with its cycle, for debugging
   * - ``+patch_entry=H``
     - in the ``latency_targets`` and ``drop_sweep`` tests, patch the routine at entry
       H (hexadecimal) in place before the program's calls start (in ``drop_sweep``
       every later swap turns the patch off or on again)
   * - ``+target_path=uc``, ``+target_path=ic``
     - in the ``latency_targets`` test, check and print only the micro-op cache hit
       path or only the instruction cache hit path
   * - ``+target_kind=NAME``
     - in the ``latency_targets`` test, only the kind NAME (plain, microcoded, patched,
       straddler) needs ``+min_target_samples``, and the others are checked when they
       have samples
   * - ``+target_return``
     - in the ``latency_targets`` test, count only the samples whose target is a
       return
   * - ``+force_mispredict_lo=H``, ``+force_mispredict_hi=H``
     - every correct-path conditional branch from address lo up to hi (hexadecimal,
       hi excluded) gets a mispredict with its outcome after the mispredict delay,
       even when it was predicted right. The run fails when none of them was
       predicted right
   * - ``+slow_shown=N``
     - slow samples printed per path and kind (3)
   * - ``+mispredict_delay_max=N``, ``+serial_delay_max=N``
     - longest delay in cycles of a mispredict redirect and of a serializing redirect
   * - ``+feature_from=N``, ``+max_reads_after=M``
     - the run fails with more than M L2 reads accepted after N retired instructions
   * - ``+min_reads_in_flight=N``
     - the run fails unless at some cycle N reads have been accepted on AR without
       their last R beat
   * - ``+min_prefetches=N``
     - the run fails with fewer than N prefetches on ``events_o.ic.prefetch``
   * - ``+min_decode_peak=N``, ``+min_decode_full=N``
     - the run fails unless some cycle writes N micro-ops from decode
       (``events_o.uq.from_decode``), or with fewer than N cycles that write 6
   * - ``+min_redirect_fills=N``
     - the run fails with fewer than N cycles in which ``redirect_i`` is valid and
       ``events_o.uc.fill`` is set
   * - ``+strict_stale``
     - fail when more micro-ops of an older generation than the active one are taken
       after a swap than the queue can have held (see `First blocks and claimed
       routines`_)
   * - ``+min_seq_flushes=N``
     - the run fails with fewer than N fetch-side redirects beside sequencer writes
   * - ``+min_early_swaps=N``, ``+min_swap_overrides=N``, ``+min_first_fills=N``
     - the run fails with fewer than N swaps in +1 to +4 after a back-end redirect,
       P2 overrides in +3 to +8 behind such a swap, or micro-op cache fills in +1 to
       +8
   * - ``+min_first_pd=N``, ``+min_busy_pd=N``, ``+min_met_pd=N``
     - the run fails with fewer than N back-end redirects followed by a pre-decode
       redirect in +2 or later before the next one, pre-decode redirects in a cycle
       with rename not ready,
       or pre-decode redirects within two cycles of a back-end redirect or a swap
   * - ``+min_full_overrides=N``
     - the run fails with fewer than N P2 overrides in +3 to +8 after a back-end
       redirect that found the FTQ full in -4 to +8 or 40 delivered blocks not yet
       reported
   * - ``+check_blocks``
     - check the FTQ index of every micro-op that rename takes against the commit
       rule of the interface (see `Back-end model`_), and fail when no redirect named
       a held block
   * - ``+expect_boot_flush``
     - the run fails unless the first queue write after reset is a sequencer write
       in the cycle after a pre-decode redirect acts (its flush cycle)

Back-end model
--------------

The back-end model takes micro-op groups under random backpressure (or with
``uop_ready_i`` always high for the target runs). It walks the trace one instruction at a
time and expands each one through the reference model when its first micro-op arrives.
Every delivered micro-op on the correct path is compared with the expected one, field by
field, except ``ftq_idx``, ``pred_taken`` and ``pred_target``, which belong to the
design. A micro-op that is missing, repeated, altered or out of order fails the test at
once.

The model redirects as the core's back end would:

- At the last micro-op of a control transfer it compares the prediction on the
  ``UnitBranch`` micro-op with the trace. On a wrong direction or target it sends
  ``RedirMispredict`` after a random resolution delay, with the FTQ index and slot of the
  branch as delivered, the actual direction, target and branch kind, and drops every
  micro-op until then. A conditional branch whose target equals its fall-through address
  is taken to be predicted right.
- Delivery that leaves the trace after any other instruction, or after a correctly
  predicted branch, is an error.
- A trap in the trace (including a fetch fault micro-op) gets ``RedirException`` with
  the instruction's address as target, the exception code in ``trap``, the trace's
  ``tval`` in ``trap_value``, and in ``trap_priv`` the privilege of the handler's first
  instruction, which shows whether QEMU delegated the trap through ``medeleg``. The
  trap-entry routine is then checked, and its serializing micro-op gets ``RedirResume``
  at the handler address from the trace.
- The serializing micro-op of a routine gets ``RedirFenceI`` (for ``fence.i``),
  ``RedirSfenceVma`` (for ``sfence.vma``) or ``RedirResume`` (otherwise), with the next
  address from the trace. The privilege and ``satp`` of ``csr_i`` change with that
  redirect. The fence takes its address and ASID from the operands in a full trace, with
  ``sfence_all_va`` or ``sfence_all_asid`` set for an ``x0`` operand. A plain trace
  has no operands, so its fences cover every address and ASID.
- Some tests also inject interrupts (``RedirException`` with ``trap_intr`` set, then
  ``RedirResume`` at the interrupted instruction), ``fence.i``, ``sfence.vma`` and
  resume redirects after random instructions. An interrupt is a software, timer or
  external one. In M mode it is an M-level cause taken in M. Below M mode it is either
  an M-level cause taken in M or an S-level cause delegated to S, with equal chance.
  An injected interrupt never follows a call, return or other transfer, because the
  interface names an interrupted instruction that has not run, and a resume after the
  trap entry would then drop the transfer's push or pop. An injected ``fence.i``,
  ``sfence.vma`` or resume that follows a transfer carries its ``br_kind`` and
  ``taken``, as a mispredict names its instruction with the actual outcome. A
  test can also force an interrupt, a resume, a ``fence.i``, or an ``sfence.vma`` with
  the fields of ``force_sfence``, at the next instruction end with no delay
  (``force_next``), or a mispredict at the next control transfer. A forced mispredict
  on a branch that was predicted right repeats its actual outcome, which the interface
  allows. With ``force_hold`` the forced redirect waits until the test calls
  ``release_held``, and every lane that arrives meanwhile is dropped, as rename drops
  what follows a redirecting instruction.
- With ``commit_hold`` no block is reported on ``commit_i``. The model counts the
  correct-path blocks delivered after the last reported one (``live_blocks``).
- With ``force_at_pc`` set, a forced interrupt, resume, ``sfence.vma`` or ``fence.i``
  waits for the end of the instruction at ``force_pc``. With ``repeat_after`` set to
  d, the next redirect is sent again, unchanged, d cycles after the first, and rename
  is held not ready in between so that nothing is taken.
- With ``endless_take_max`` set, a routine of the reference model that never reaches
  an end word is expected for a random 1 to ``endless_take_max`` micro-ops, none with
  ``last``, and the model then redirects after the instruction, with a resume or an
  interrupt (``endless_trap_pct``). Without it such a routine fails the test.
- With ``satp_detour`` set, a ``satp`` write in S or U mode puts M mode, ``satp`` bare
  and ASID 0 on ``csr_i`` from the cycle after rename takes its serializing micro-op,
  and the resume follows 4 to 20 cycles later with the state of the trace. The
  interface allows this, because fetch is stopped and the redirect carries the final
  state.
- With ``wrong_path_pct`` set, a branch micro-op that arrives behind a pending
  redirect (and so is dropped) gets, with that chance, a ``RedirResume`` of its own to
  its fall-through address, as a back end that resolves a younger wrong-path branch
  first would send. The pending redirect follows in a later cycle, at the earliest the
  next one, and must win.

Lanes seen in a redirect's own cycle are dropped, as the interface requires. A block is
reported on ``commit_i`` one to four cycles after the first instruction of a younger
block, or a redirect, has been taken. The model fails the run when an instruction of a block arrives
after a younger block has started with no redirect in between, because the commit
rule depends on that order. Stores recorded in the trace go to the L2 model
and new ``satp`` values to the walker model when their instruction retires.

The model also checks:

- ``uop_o`` is a valid prefix, and its valid mask and valid lanes stay stable while
  ``uop_ready_i`` is low,
- no ``UnitUcode`` placeholder is delivered, and ``pred_taken`` sits only on a
  ``UnitBranch`` micro-op,
- every micro-op of an instruction has the same generation, generations never step
  back in program order and never pass the active one, and after a swap at most 72
  micro-ops of an older generation (a full queue and one output group) are delivered,
- a watchdog fails a run that delivers no correct-path micro-op for 4,000 cycles.

The model counts the correct-path ``jal``, ``c.j`` and returns that arrive without
``pred_taken``. A missed jump, call or return costs a pre-decode redirect (Prediction
and fetch target queue, Main BTB), so none should reach the back end. Pre-decode
catches it on the decode path, and the micro-op cache must catch it on a hit. Every
test prints the count, and the tests with ``+max_missed_jumps=0`` fail on any.

The testbench also follows the order of every instruction that rename takes, on the
wrong path too, because the model drops those micro-ops unseen. An instruction must
start at the ``pred_target`` of the instruction before it when that one carried
``pred_taken``, otherwise right after it. After a redirect other than an exception it
must start at the redirect's target, and after reset at the boot address. A fused
micro-op may start 2 or 4 bytes further on, because it carries the address of its
second instruction. Nothing may follow a serializing micro-op before the next redirect.
The order is not followed from a fault micro-op or an exception redirect to the next
redirect. A stream that goes on past a predicted-taken jump, or stops at a jump
predicted to fall through, therefore fails even where the model has already sent a
mispredict.

Nothing may follow a fault micro-op that rename took, in its own group or in a later
cycle, before the next redirect. Every test checks this after a fetch fault. After an
illegal instruction it is checked only with ``+check_fault_quiet``.

With ``+check_blocks`` the testbench also follows the blocks at the ports. A block is
held from its first micro-op that rename takes until a report on ``commit_i`` names it
or a younger block. No micro-op may carry the index of a held block that is complete,
that is, one behind which a younger block has started, or one that a redirect other
than an exception has named. The FTQ allocates behind the named block, so the named
index stays closed until a micro-op of another index arrives, also when the named
block is reported first. A redirect that names no held block changes nothing, and
nothing is followed from an exception redirect to the next redirect, because the
trap-entry routine carries the trapping block's index. The first micro-op against the
rule fails the run.

Reference model
---------------

The reference model (``dv/tb/cfe_ref_decode_pkg.sv`` and ``dv/tb/cfe_ref_model_pkg.sv``)
is written from the decode table, the microcode note and the patch register note, never
from the RTL. It decodes the 32-bit form after compressed expansion, applies the
encoding-match entries of the micro-op's generation first, and expands microcoded
instructions word by word through the CAM, the patch RAM and the ROM image
(``build/tb/rom.hex``), with the copy counts, register offsets, immediates and
``aux`` fields of the word format.

Trap entry, ``mret`` and ``sret`` are expected from the micro-op lists of the microcode
note (its section on trap entry and return), not from the ROM image. The trap-entry list
takes its CSR addresses and privilege from ``trap_priv``, its cause word from
``trap_intr`` and ``trap``, and its trap value from ``trap_value``. When a CAM entry of the
generation covers a word of one of these routines, the routine is expanded through the
image instead, with the trap's context words.

A routine whose words lead back to an address already read never ends, because each
word depends on its address and the image alone. The model finds such a routine by
following its words and expands only as many micro-ops as the back-end model asks
for.

A control transfer that an encoding-match entry of its generation matches is no
transfer, because its routine replaces it. The back-end model then expects no
prediction and no mispredict for it, and goes on at its fall-through. The trace skips
the code between the transfer and its target, so the model reads that code from memory
into its trace. It must be a short forward run of plain instructions (no transfer,
store or routine), or the test fails.

It mirrors every APB write that the design accepts into a staging image and swaps
staging and active images when ``events_o.seq.commit`` reports a swap, so it holds the
image of every generation. A reset clears the tables and the generation and keeps the
RAM contents.

Fusion depends on the pre-decode group, which cannot be seen at the ports. The model
accepts a pair either fused or not when both instructions are adjacent in one 32-byte
window, decode through the table, match a row of the fusion list and carry no trap. A
fused micro-op for any other pair is an error. It carries the common fields of the
second instruction.

The model also counts the returns of the trace that a plain 32-entry circular return
stack predicts to a wrong target (``ret_stack_wrong``). A call pushes its fall-through
address, a return pops, an overflow overwrites the oldest entry, and a return that pops
an entry never written counts as wrong. ``+max_ret_excess`` compares the design's count
with this figure over the trace lines that the run reached. The same stack also gives
the expected target of each return (``ret_stack_targets``), and with
``+exact_returns`` the back-end model compares every correct-path return with it.

Test list
---------

``make test`` builds the testbench once with Verilator (assertions on, random initial
state), runs every unit test and every top-level test below with fixed seeds and
``+verilator+rand+reset+2``, prints the measured targets, and closes with
``test: N passed, N failed``. It fails when a test that is not in
``dv/tests/known_failures.txt`` fails. Known failures still run and are reported.
``make test-list`` prints the names. Logs are in ``build/tb/logs``. The testbench
and the unit models are built inside the parallel run, so the unit models compile
while the testbench does, and each model is built only when a source is newer.
A failed testbench build fails every top-level test.

.. list-table::
   :header-rows: 1

   * - Test
     - Program
     - Stimulus
   * - ``smoke``
     - first loop program
     - rename always ready, fixed L2 latency
   * - ``random_NAME``
     - every program
     - rename not ready 30% of cycles, L2 latency 2 to 40 cycles with AR and R stalls,
       reordered and interleaved responses, walker latency 1 to 30 cycles,
       mispredict resolution after 1 to 12 cycles
   * - ``redirects_NAME``
     - every program
     - as ``random``, plus injected interrupts, ``fence.i``, ``sfence.vma`` and resume
       redirects
   * - ``reset_NAME``
     - a loop and a random program
     - as ``random``, with three resets in mid-traffic, each while a read is in
       flight; in the first cycle after each, an APB read of ``ID``, a resume redirect
       to the boot address, rename ready, ``ARREADY`` high and an R beat of a burst
       from before the reset (inverted data, which the interface says is ignored);
       the trace is then checked from its start
   * - ``reset_l2_stale_burst``, ``reset_l2_half_burst``
     - first loop program
     - as ``smoke``, with one reset of two cycles while a read on ID 0 of a line other
       than the boot line is in flight, with none or one of its beats sent, and the L2
       model running on through the reset (``set_outlive_reset``); the old beats arrive
       while the first AR after the reset waits, and the trace is checked from its start
   * - ``satp_detour_slow_walk``, ``satp_detour_random``
     - ``satp_chain``
     - as ``smoke`` with walker latency 20 to 40 cycles, and as ``random``, with
       ``+satp_detour`` and ``+check_walk_state``; the ASID 0 run of the same VAs shows
       a translation installed under the wrong ASID
   * - ``patch_mid``, ``patch_jump``
     - patch program (a loop of microcoded instructions)
     - an in-place or jump patch of the most frequent routine committed while it runs,
       then a second commit; checks ``STATUS`` and the generation on every micro-op
   * - ``enc_match_xori``, ``enc_match_cslli``
     - encoding-match program
     - a hot ``xori``, or a ``c.slli`` that would fuse with the next ``srli``, is
       diverted to a one-word routine in the patch RAM by an encoding match while its
       window is in the micro-op cache
   * - ``rate_NAME``
     - every loop program
     - target 1
   * - ``latency_loop``, ``latency_vector``, ``latency_straddler``,
       ``latency_patched``
     - loop, vector, straddler and patch programs
     - target 2, with resume redirects injected after 2% of instructions; the last
       one runs with an in-place patch of its hot routine committed
   * - ``latency_targets_uc``, ``latency_targets_ic``
     - ``redirect_targets``
     - target 2 by target kind, with rename always ready and the whole-register load
       routine (0x100) patched in place; the first test checks the micro-op cache hit
       path and the second the instruction cache hit path
   * - ``patch_cost``
     - patch program
     - target 3
   * - ``patch_latency``
     - patch program
     - target 4
   * - ``override_after_redirect``
     - ``override_redirect``
     - as ``smoke``, at least one P2 override
   * - ``straddle_fast``
     - straddler program
     - as ``smoke``, so the hot loop streams from the micro-op cache
   * - ``uc_one_window_fast``
     - ``uc_one_window``
     - as ``smoke``
   * - ``ras_nested_leaf_fast``
     - ``ras_nested_leaf``
     - as ``smoke``, at most 10 returns predicted to a wrong target and none beyond
       those of a 32-entry stack
   * - ``ras_overflow_fast``
     - ``ras_overflow``
     - as ``smoke``, no more returns predicted to a wrong target than the reference
       model's plain 32-entry circular stack gets wrong on the trace
   * - ``smc_slow_line``
     - ``smc_fencei``
     - rename ready, and every line that the program both stores to and runs from takes
       400 cycles to read, so the old line's read is still in flight at ``fence.i``
   * - ``fetch_error_prefetch``
     - ``fetch_error``
     - as ``smoke``, with SLVERR on the line at ``0x8008_0000``; the same error range
       is set for ``random_fetch_error`` and ``redirects_fetch_error``
   * - ``user_kernel_window_fast``, ``asid_stale_btb_fast``
     - ``user_kernel_window``, ``asid_stale_btb``
     - as ``smoke``
   * - ``patch_redirect_sweep``
     - patch program
     - as ``random``; 48 in-place patch commits of the hot routine, each with a forced
       interrupt (the first 24) or resume (the last 24) at the first instruction end
       0 to 23 cycles after the ``COMMIT`` write, with ``STATUS`` and the swap checked
       each time; fails unless at least one redirect arrives before or in the swap
       cycle
   * - ``shared_window_share``
     - ``shared_window``
     - the rate measurement after 2,000 cycles of warm-up, failing below an 85%
       micro-op cache share
   * - ``patch_detour_w1``
     - patch program
     - target 3 with the jump patch on the second word of a two-word routine
   * - ``routine_rate_vector``, ``routine_rate_patch``
     - vector and patch programs
     - the most frequent routine over 50 instances with rename ready, timed as for
       target 3 and compared with the cycles its micro-ops take at 4 per cycle,
       rounded up per instance
   * - ``sfence_select_forms``
     - ``sfence_select``
     - as ``random``, with the ITLB and flush checks below
   * - ``sfence_select_in_walk``
     - ``sfence_select``
     - as ``sfence_select_forms`` with walker latency 30 to 60 cycles, and an
       ``sfence.vma`` forced on the page of a walk in flight; fails unless one fence
       arrives with a walk in flight
   * - ``sfence_page_split``
     - ``page_split_sv39_calls``
     - as ``sfence_select_forms``, on the address-only fences of the page-split program
   * - ``reset_walk_page_split``
     - ``page_split_sv39``
     - as ``reset_NAME``, each reset while a walk is in flight
   * - ``reset_stale_walk_page_split``
     - ``page_split_sv39``
     - as ``reset_walk_page_split``, and the walker answers the dropped walk in the
       first cycle after the reset with a wrong PPN, which the interface says is
       ignored
   * - ``commit_redirect_mix``, ``commit_redirect_mid``
     - ``patch_mispredict``, patch program
     - as ``random``; commits of the hot routine, the image alternating between a
       detour and an in-place copy, each behind a held mispredict, ``fence.i`` or
       ``sfence.vma`` (in turn) that is let go once ``STATUS`` shows the commit pending
       with rename stopped for 100 cycles; the redirect must bring the swap and the
       first micro-op after it must carry the new generation; each kind must arrive 8
       times with the commit pending, within 32 tries
   * - ``commit_redirect_swap_cycle``
     - ``patch_mispredict``
     - as ``commit_redirect_mix``, and the swap must show on ``events_o.seq.commit`` in
       the cycle after the redirect's own cycle
   * - ``commit_asap_ras``, ``commit_asap_ras_redirects``
     - ``ras_nested_leaf``, ``ras_wrong_path``
     - as ``smoke`` and ``redirects``, with every block reported in the cycle after
       it is complete (``+commit_asap``); at least 20 and 8 missed returns are cut
       from a kept head and fetched again
   * - ``commit_asap_straddle``, ``commit_asap_patch``
     - straddler program, patch program
     - as ``smoke`` and ``patch_mid``, with ``+commit_asap``
   * - ``apb_errors``
     - patch program
     - as ``random``; a staging RAM word read back through ``RAM_DATA_LO`` and the
       step of ``RAM_ADDR``, then every PSLVERR case of the interface, each followed by
       reads that show nothing changed, a ``COMMIT`` write with bit 0 clear, and staging writes and
       a second ``COMMIT`` while a commit is held pending; after each swap the staging
       registers must read as the model's previous image
   * - ``patch_mask``
     - patch program
     - as ``random``; four commits of one CAM entry with a mask of 2, 3, 4 and 2 low
       bits over an aligned block of ROM words copied to the patch RAM, the first and
       third with a lower entry that maps the routine's entry word alone to a different
       word
   * - ``reset_patch``
     - patch program
     - as ``random``; three rounds of a detour patch commit, then a reset cut into an
       APB write in its access phase, the first and third with another commit held
       pending; in the first cycle after reset an APB write, then ``STATUS``, the
       staging registers and 600 cycles without a patched micro-op
   * - ``fetch_error_decerr``, ``fetch_error_decerr_random``,
       ``fetch_error_upper_decerr``
     - ``fetch_error``, ``fetch_error_upper``
     - as ``fetch_error_prefetch`` (``random`` for the second), with DECERR
   * - ``fetch_error_beat0``, ``fetch_error_beat1``
     - ``fetch_error``
     - as ``fetch_error_prefetch``, with the error on the first or the second beat only
   * - ``fetch_error_jump_fast``, ``fetch_error_jump_beat1``,
       ``fetch_error_jump_decerr``
     - ``fetch_error_jump``
     - as ``smoke``, SLVERR on the line, on its second beat only, or DECERR
   * - ``walk_faults_fast``, ``page_split_mega_fast``
     - ``walk_faults``, ``page_split_mega``
     - as ``smoke``
   * - ``sfence_page_split_mega``
     - ``page_split_mega``
     - as ``sfence_page_split``
   * - ``itlb_capacity_fast``
     - ``itlb_capacity``
     - as ``smoke``, at most 82 walk requests; the 41 pages of the program fit the
       ITLB, so each is walked once, and the margin of another 41 leaves room for
       wrong-path walks, where an ITLB that cannot hold them walks about 800 times
   * - ``enc_match_add_masked``
     - encoding-match program
     - as ``enc_match_xori``, with value ``0x0000_0033`` and mask ``0xfe00_707f``, so that
       every ``add`` (two in the loop) is diverted and ``sub`` is not
   * - ``reset_walk_faults``
     - ``walk_faults``
     - as ``reset_stale_walk_page_split``
   * - ``trip_count_fast``
     - ``trip_count``
     - as ``smoke``, at most 4 mispredicts in the second half of the trace (after
       18,000 instructions, 20 loop exits)
   * - ``indirect_pattern_fast``
     - ``indirect_pattern``
     - as ``smoke``, at most 150 indirect calls predicted to a wrong target
   * - ``branch_pattern_fast``
     - ``branch_pattern``
     - as ``smoke``, at most 160 mispredicts after 20,000 instructions (2% of the
       about 8,000 runs of the two patterned branches that follow, where a bimodal
       table alone misses 40%)
   * - ``ftq_hold_loop``, ``ftq_hold_calls``
     - first loop program, ``call_heavy``
     - as ``smoke``; four holds of every commit for 2,500 cycles, after which at most 48
       blocks have been delivered since the last reported one and no instruction was
       delivered in the last 1,000 cycles; fetch must go on once commits return
   * - ``stall_bursts_patch``, ``stall_bursts_vector``, ``stall_bursts_loop``
     - patch, vector and first loop programs
     - as ``random``, with rename stopped for 50 to 400 cycles at a time
   * - ``stall_bursts_detour``, ``stall_bursts_detour_mix``
     - patch program, ``patch_mispredict``
     - as ``stall_bursts_patch``, under a detour patch of the hot routine
       (``+stall_detour``)
   * - ``wrong_path_rand``, ``wrong_path_calls``, ``wrong_path_mix``
     - first random program, ``call_heavy``, ``patch_mispredict``
     - as ``random``, with ``+wrong_path=50``
   * - ``ports_page_split_sv48``, ``reset_ports_loop``
     - ``page_split_sv48``, first loop program
     - as ``random`` and ``reset_NAME``, with the port checks below
   * - ``rvc_windows_fast``, ``rvc_windows_random``, ``rvc_windows_redirects``,
       ``rvc_windows_redirects_b``
     - ``rvc_windows``
     - as ``smoke``, ``random`` and ``redirects`` (two seeds) over the whole trace
   * - ``seq_stall_runs``, ``seq_stall_runs_b``, ``seq_stall_runs_vector``,
       ``seq_stall_runs_redirects``
     - ``seq_back_to_back``, vector program
     - as ``random`` and ``redirects``, with rename stalls of 1 to 10 cycles
       (``+stall_run=10``)
   * - ``seq_stall_runs_heavy``
     - ``seq_back_to_back``
     - as ``seq_stall_runs``, with a stall starting in half of the ready cycles
   * - ``seq_stall_runs_detour``
     - ``seq_back_to_back``
     - as ``stall_bursts_detour``, with stalls of 1 to 10 cycles between the bursts
   * - ``seq_stall_runs_copies``, ``seq_stall_runs_copies_b``
     - ``seq_back_to_back``
     - as ``seq_stall_runs_detour``, with the ``vmv<nr>r.v`` routine patched to its
       copies followed by 5 or 6 added words, so that a part-filled group of 1 or 2
       copies waits ahead of a 4-word group
   * - ``queue_fill_chain``
     - ``jump_chain``
     - the queue fill test below
   * - ``ras_wrong_path_fast``, ``ras_wrong_path_random``
     - ``ras_wrong_path``
     - as ``smoke`` with no more returns predicted to a wrong target than the
       reference model's 32-entry stack gets wrong, and as ``random``
   * - ``ras_deep_wrong_path_fast``, ``ras_deep_wrong_path_random``,
       ``ras_deep_wrong_path_resume``
     - ``ras_deep_wrong_path``
     - as ``smoke``, ``random``, and ``random`` with ``+wrong_path=50``, with
       ``+exact_returns``
   * - ``ras_stage_sweep``
     - ``ras_stage_sweep``
     - the stage sweep below, with ``+exact_returns``
   * - ``end_length_swap_fast``, ``end_length_swap_random``
     - ``end_length_swap``
     - as ``smoke`` and ``random`` over the whole trace, with ``+max_ret_excess=0`` and
       ``+exact_returns``
   * - ``queue_fill_one``, ``queue_fill_two``, ``queue_fill_mixed``,
       ``queue_fill_loop``
     - ``queue_chain_one``, ``queue_chain_two``, ``queue_chain_mixed``, first loop
       program
     - the queue fill test below
   * - ``sweep_rvc_fall``
     - ``rand_d101``
     - as ``random``, on a program whose blocks end at compressed branches that fall
       through
   * - ``sweep_dense_fence_mix``
     - ``rand_b101``
     - as ``fence_mix_fill``
   * - ``sweep_rename_stall``
     - ``switch_table``
     - as ``random``, with ``uop_ready_i`` low in 95% of cycles
   * - ``sweep_l2_slow``
     - ``rand_s3``
     - as ``random``, with an L2 latency of 300 to 500 cycles, for 8,000 instructions
   * - ``sweep_bus_stalls``
     - ``page_split_sv48``
     - as ``random``, with ``ARREADY``, the R beats and the walker's ``req_ready`` low in
       90% of cycles
   * - ``sweep_l2_in_order``
     - ``rand_s3``
     - as ``redirects``, with an L2 latency of 1 to 2 cycles, no stall cycles and bursts
       returned in order
   * - ``sweep_heavy_injection``
     - ``call_heavy``
     - as ``redirects``, with 100 interrupts, 100 resumes, 20 ``fence.i`` and 20
       ``sfence.vma`` per thousand instructions and ``+wrong_path=100``, for 8,000
       instructions
   * - ``long_routine_61``, ``long_routine_61_b``, ``long_routine_61_c``,
       ``long_routine_120``, ``long_routine_max``
     - ``long_routine``
     - the long routine test below with 60 (three seeds), 120 and 511 added words, for
       6,000 instructions
   * - ``long_routine_250_slow``, ``long_routine_max_slow``
     - ``long_routine``
     - as above with 250 and 511 added words and an L2 latency of 40 to 160 cycles
   * - ``long_routine_copies``, ``long_routine_copies_loop``
     - ``long_routine``
     - as above with 511 added words of ``nr + 1`` copies each (up to 4,096
       micro-ops), for 1,200 instructions (the call sites) and for 6,000 (with the
       hot loop)
   * - ``long_routine_inject``
     - ``long_routine``
     - as above with 200 added words, 40 interrupts and 30 each of ``fence.i`` and
       ``sfence.vma`` per thousand instructions, and ``+wrong_path=50``
   * - ``long_routine_commit_held``
     - ``long_routine``
     - as ``long_routine_61``, with the commit written while rename has held
       everything since reset
   * - ``endless_commit_before``, ``endless_commit_show``, ``endless_commit_end``
     - ``long_routine``
     - the routine with no end word test below, 24 commits written before the show,
       during it or after the last micro-op taken, at least 4 of them met (and at
       least 4 during the show with rename holding the routine)
   * - ``endless_commit_flush``
     - ``long_routine``
     - as above with the three moments in turn, and at least 4 pre-decode redirects
       or P2 overrides while rename holds a routine with no end word
   * - ``endless_commit_stall_runs``
     - ``long_routine``
     - as ``endless_commit_flush`` with rename stalls of 1 to 10 cycles
       (``+stall_run=10``)
   * - ``endless_commit_end_resume``, ``endless_commit_stall_resume``
     - ``long_routine``
     - as ``endless_commit_end`` and ``endless_commit_stall_runs``, with every such
       routine ended by a resume (``+endless_trap=0``)
   * - ``endless_commit_interrupt``
     - ``long_routine``
     - as ``endless_commit_end_resume``, with 40 interrupts per thousand instructions
       and each ``COMMIT`` written as the back-end model chooses an interrupt after
       an ordinary instruction
   * - ``ras_overflow_exact``, ``ras_overflow_wrong_path``, ``ras_overflow_stalls``
     - ``ras_overflow``
     - as ``smoke``, ``random`` with ``+wrong_path=50`` and ``stall_bursts``, with
       ``+exact_returns``, ``+max_ret_excess=0`` and ``+check_pred_fields``
   * - ``end_length_swap_stalls``
     - ``end_length_swap``
     - as ``stall_bursts``, with the same checks
   * - ``asid_call_length_fast``, ``asid_call_length_random``
     - ``asid_call_length``
     - as ``smoke`` and ``random``, with the same checks
   * - ``port_shape_calls``, ``port_shape_vector``, ``port_shape_redirects``
     - ``call_heavy``, ``vector_seg_stores``, ``rvc_windows_x3``
     - as ``random``, ``stall_bursts`` under a detour patch and ``redirects``, with
       ``+probe_ready`` and ``+check_pred_fields``, and at least 100, 5 and 5 cracked
       instructions split across two output groups

``rvc_windows_x3`` is ``rvc_windows`` built with three times its iterations, and
``vector_seg_stores`` is ``vector_seg`` with a store in its loop. On one pass of
``rvc_windows`` the split count of ``port_shape_redirects`` was 6 in the plain build
and 3 in the coverage build. The plain build gives the same cycles for every
``+verilator+seed`` and random-reset mode we tried, but the tests that inject
redirects (65 of 248) run differently in the coverage build, probably because the
testbench draws its random numbers in another order there (not confirmed). Three
passes give 11 and 9.

Tests of the new programs also run as ``random_NAME`` and ``redirects_NAME``, and those
of ``fetch_error_jump`` with its error range. Every ``redirects_NAME`` and ``ras_``
test runs with ``+max_ret_excess=0``.

With ``+check_ports`` the testbench also checks, in every cycle:

- every AR request has ``len`` 1, ``size`` 5, WRAP, a 32-byte aligned address,
  ``cache`` ``4'b0010`` and ``prot`` bits 2 and 1 of an instruction and secure access,
  and bit 0 as the privilege of ``csr_i`` once ``csr_i`` has been stable for 256 cycles,
- every walk request carries the ASID and ``satp`` mode of ``csr_i`` under the same
  condition,
- ``events_o.uops_out`` equals the number of micro-ops that rename took in the cycle
  before,
- while ``rst_ni`` is low, ``uop_o.valid``, ``ar_valid``, ``req_valid`` and ``pready``
  are all low.

The tests marked with these checks are the ``commit_redirect``, ``apb_errors``,
``patch_mask``, ``reset_patch``, ``walk_faults`` and ``itlb_capacity_fast`` tests
above, and ``ports_page_split_sv48`` and ``reset_ports_loop``.

The ``sfence`` test follows every page that a correct-path instruction was fetched from
under translation, with the size and G bit of the walk that covered it. A page is matched
by a fence as the interface says: the address when ``sfence_all_va`` is clear, and the
ASID when ``sfence_all_asid`` is clear, where a global page never matches an ASID. The
test fails when:

- a page matched by a fence is used again with no walk request for it after the fence,
- a page in use before a fence that did not match it is walked again before its next use,
- the first queue write after an ``sfence.vma`` or ``fence.i`` redirect (from the second
  cycle after it) holds micro-ops from the micro-op cache,
- no use followed a matching fence, no use followed a fence that kept the page, or no
  fence found the micro-op cache in use since the previous one.

There is no commit in the first cycle after reset, because the interface lets the back
end report a block only after it has received the block's micro-ops.

The ``queue_fill`` test keeps rename ready for 1,000 cycles and then stops it for 300,
in turn, with rename otherwise as in ``smoke``. Over each ready period but its first 150
cycles it measures micro-ops per cycle and per block. The testbench counts the
micro-ops written to the queue (``events_o.uq``) less those taken
(``events_o.uops_out``), from the third cycle after every back-end redirect. At the
end of a stall with no redirect in the last 450 cycles the count must reach the
micro-ops of the next 40 blocks of the trace, capped at the 64 entries of the queue.
A block ends at a taken transfer or a window end, and 40 blocks leave 8 FTQ entries
for blocks in flight. The block term cannot be dropped, because no block is committed
while rename is stopped, so the FTQ holds at most 48 blocks. Chains of single
micro-op windows can therefore never fill the queue, and their bound is 40. Every test
prints the highest count and the cycles at 57 or more, which show how often the
sequencer met a full queue.

The ``long_routine`` test patches the whole-register move routine (``UcVmvr``, one word
of ``nr + 1`` copies at 0x140). The CAM entry sends the word to patch RAM word 0, a copy
of it that jumps to word 1, and ``+long_words`` single ``umov`` words follow up to the
last, which ends the routine. A move of ``nr + 1`` registers then has ``nr + 1`` plus
that many micro-ops, 61 to 519 with 60 to 511 added words. With ``+long_copies`` every
added word has ``nr + 1`` copies too, up to 4,096 micro-ops. The patch is staged from
the start of ``main`` with rename held and committed with rename running again, because
the commit waits for the routine in progress, which waits for rename.
``+long_stage_at=0`` stages from reset and commits with rename still held, so a
serializing CSR routine of the start-up code waits in the queue while the commit is
pending. The test then runs as ``random`` with rename stopped for 20 to 200 cycles
after every 50 to 300.

The ``long_routine`` program calls a function whose move the micro-op cache streams
from 32 call sites, each with a move of its own that the decoders build. Every move
follows a branch on a random bit. On the first pass each return lands in a cold line
whose window ends with a jump behind seven adds, which pre-decode finds with a head too
long to keep, so the fetch side is flushed in full. A hot loop then streams two moves
beside a branch with a period of four, which only P2 learns. The back-end model checks
every micro-op once and in order. The testbench counts the routines that rename began
to take while the sequencer was still writing them, and the pre-decode redirects, P2
overrides and back-end redirects in those cycles, and prints the first eight such
events (every one with ``+long_events``).

The ``endless_routine`` test patches the same move routine into a loop. The CAM entry
sends the word to patch RAM word 0, a copy with its ``nr + 1`` copies that jumps to
word 1. Words 1 to n - 1 are ``umov`` words that each carry their own immediate, and
word n jumps back to word 1, where n is 2 to 90 at random for each image. The routine
never reaches an end word, so the queue shows it once 60 micro-ops are hidden. The
back-end model takes 1 to 240 of its micro-ops (``+endless_take_max``), counts the
instruction as done and sends a resume to the next instruction, or in 25% of cases an
interrupt there (``+endless_trap``). Rename runs as in ``random`` with
``+stall_run`` and the other stress options applied.

The first image is committed with rename held, as in the ``long_routine`` test. Each
of 24 rounds (``+endless_rounds``) then stages another loop and writes ``COMMIT`` at
one moment (``+endless_commit``):

- ``before``: the sequencer writes the queue, and rename holds and is offered no
  routine micro-op,
- ``show``: rename has taken part of a routine with no end word and the back-end
  model has not yet chosen its last micro-op,
- ``end``: the back-end model has just taken its last micro-op of such a routine,
- ``mix``: the three in turn,
- ``interrupt``: the back-end model has just chosen an interrupt after an ordinary
  instruction (with ``+inject_interrupt``), which it sends 0 to 3 cycles later.

The test fails when:

- a back-end redirect arrives with the commit pending (from the second cycle after
  the write) and the swap does not show on ``events_o.seq.commit`` in the next cycle,
  that is, in the redirect's own cycle,
- a swap that no redirect brought comes while rename holds part of such a routine,
  or ``STATUS.PENDING`` reads clear then,
- a commit written while rename held the routine swaps without a redirect,
- the first micro-op after a swap that a redirect brought has an older generation,
- a commit is still pending after 4,000 ``STATUS`` polls, or the moment is not met
  within 20,000 cycles,
- no such routine was taken past 60 micro-ops, or a floor below is not met.

The notes give no bound on how long such a commit stays pending, because only the
back end ends the routine. The test prints, for each moment, the commits, those
written with the routine held at rename, those that swapped in a redirect's cycle, and
the longest and mean cycles from the write to the swap. It also prints the routines
abandoned, the most micro-ops taken from one, and the pre-decode redirects and P2
overrides that met a held routine. ``+min_endless_commits``, ``+min_endless_held``,
``+min_endless_flush`` and ``+min_endless_stalls`` set floors for the commits at each
moment, the commits during the show with the routine held, the fetch-side flushes and
the rename stall cycles with a routine held.

With ``+probe_ready`` the testbench flips ``uop_ready_i`` for two time units in the
second half of every cycle and fails if any output of the block changes meanwhile.
With ``+check_pred_fields`` the back-end model fails on a ``pred_target`` without
``pred_taken`` and on ``pred_taken`` past the first micro-op of an instruction. Every
test prints the number of instructions whose two micro-ops rename took from two
groups, and ``+min_crack_splits`` sets a floor for it.

The ``ras_stage`` test runs as ``smoke`` and finds the return at a window start of its
program. A sample holds commits, forces a resume at the end of the instruction that
closes window n before the return (n = 0 to 2), and sends the same resume again d
cycles later (d = 1 to n + 5), eight rounds of every pair. The first resume acts in
cycle T, P0 runs its target in T+1, and P0 takes one block a cycle, so the second
resume meets the return in stage d - 1 - n (P0 to P2 for 0 to 2). That holds while the
pipeline does not stall. A sample therefore counts for its stage only when
``events_o`` shows no override and no full FTQ before the return passes P2, and when
no commit was sent in the 16 cycles before the first resume, so that no training
write can take a table port. With n = 0 the return is the first block after the
resume, whose P0 reads the return stack before the repair, and P2 overrides it in
T+3. ``events_o`` shows that override in T+4, which confirms the count of cycles at
the ports. The test fails unless each of P0, P1 and P2 was met by a counted sample,
and prints the counts.

``unit_uop_cache_routine_flush`` runs the micro-op cache unit binary with
``+routine_flush_only``, which runs only the directed queue test of the routine wait
(also part of ``unit_uop_cache``). It replays on one queue the pipeline trace of rule
10 in Micro-op cache coherence models (Counterexamples). An instruction and a
placeholder are written while the commit write sets pending, the queue raises the
boundary, and a ``FlushPatch`` flush follows the swap. Two more scenes start the
routine and flush it while it is partly written and hidden, once with
``FlushPredecode`` and once with ``FlushOverride``. In every scene the test expects:

- the delivery point at the placeholder's instruction after the first write,
- the refetched placeholder taken within 8 cycles of its offer,
- the whole routine taken, with the delivery point at its instruction's end,
- at rename, the first instruction and then each routine micro-op once and in order,
  with nothing of a discarded routine,
- one commit boundary in the first scene and none in the others.

With the flush no longer clearing the queue's sequencer mode (a copy of the design,
outside the repository), the first scene fails because the queue refuses the
refetched placeholder.

A fourth scene gives an exception redirect and sets pending in the back-end flush
cycle after it, as the commit write behind an interrupt does at the top level. The
test expects the boundary in that cycle, and after the swap and its ``FlushPatch``
flush it offers a 13-micro-op trap-entry routine of generation 1. Each group must be
taken within 8 cycles without moving the delivery point, and rename must see every
micro-op of the routine once, in order and with generation 1. With the flush also
clearing the queue's trap mode (the queue before it kept that mode), the fourth
scene fails because the queue refuses the routine and rename sees none of it.

``unit_uop_cache_long_show`` runs the same binary with ``+long_show_only``, the
directed queue test of a routine shown early (also part of ``unit_uop_cache``). A
70-micro-op routine follows an instruction in one FTQ entry, and a model of the
sequencer keeps its group across a flush only while ``seq_keep_o`` is high. The
scenes flush with ``FlushPredecode`` or ``FlushOverride`` one and three cycles
after the show, in build and in stream mode, and in the cycle that offers the last
group. Others show the routine with a part write, follow the show with a
back-end redirect, a pending commit or a fault micro-op, or take a
placeholder-only group beside the last write and flush its short routine in the
next cycle or the one after. The test expects:

- ``deliver_o`` at the routine's instruction in the show write,
- ``seq_keep_o`` high at every flush after the show and low after the last write,
- at rename, the instruction, every routine micro-op once and in order, then the
  instruction fetched again after the flush, and no instruction taken while the
  routine is open,
- an empty queue after the redirect, nothing past the fault's group, and one
  commit boundary after the routine's end.

The sequencer unit test runs a patched routine of 101 micro-ops with a younger routine
started behind it, flushes at each of 14 cycles from the rise of ``keep_i`` with
rename always ready and half the time, and expects the long routine once and
nothing of the younger one. With every stage kept while ``keep_i`` is high,
ignoring the routine tags (a copy of the design, outside the repository), it
reports micro-ops of the younger routine with no start.

A second scene holds a kept routine in Q2 behind a rename stall while routines
begin behind it, with a keep flush after every two begins, and expects only the
routine begun after the last flush to follow the kept one. With the earlier
sequencer, whose tag counted begins in 2 bits, the fourth begin took the kept
routine's tag and the scene fails at cycle 10,966 on a micro-op of a dropped
routine (``make unit-useq``, seeds 1 to 6).

Dropped redirects and early commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests aim at two hazards found in the notes. A pre-decode redirect that the FTQ
has picked can be dropped by a patch restart or a P2 override of a younger block, and
a return cut from its block arrives after the block could have been reported.

.. list-table::
   :header-rows: 1

   * - Test
     - Program
     - Stimulus
   * - ``drop_mix_fast``, ``drop_mix_random``, ``drop_mix_stalls``, ``drop_mix_fence``
     - ``drop_mix``
     - as ``smoke``, ``random`` and ``stall_bursts``, and ``random`` with 20
       injected ``fence.i`` per thousand instructions
   * - ``drop_mix_swaps``, ``drop_mix_bursts``, ``drop_mix_swap_bursts``
     - ``drop_mix``
     - ``drop_sweep`` with 200 empty patch commits, with commits held in bursts of up
       to 60 cycles, and with both under the ``random`` stimulus
   * - ``drop_jump_swap_bursts``
     - ``missed_jump``
     - ``drop_sweep`` with 200 empty patch commits and commit bursts of up to 60 cycles
   * - ``early_commit_NAME``
     - ``straddle``, ``uc_one_window``, ``ras_wrong_path``, ``ras_nested_leaf``,
       ``ras_overflow``, ``drop_mix``
     - ``+commit_asap`` under ``smoke``, ``random``, ``stall_bursts``, ``redirects``
       (``straddle``) and the swaps of ``drop_sweep``
   * - ``early_commit_straddle_swaps``, ``early_commit_straddle_swaps_random``,
       ``drop_straddle_swaps``
     - ``straddle``
     - ``drop_sweep`` with 200 empty patch commits, with ``+commit_asap`` under the
       ``smoke`` and ``random`` stimulus, and without it, so that swaps meet the
       restart behind a reported block

A dropped redirect shows as a correct-path instruction that is not the trace's next
one, or as a break in the stream order. ``drop_sweep`` prints the pre-decode
redirects, P2 overrides and swaps it saw on ``events_o``, and how many swaps and
overrides came within two cycles after a pre-decode redirect. The port does not show
whether a redirect was picked, so those counts only bound how often the case can have
been met. ``make seeds-NAME`` runs a listed test on ``SEED_COUNT`` seeds (20) from
``SEED_BASE`` (1001), two at a time, prints each seed's result and counts, and fails
if any seed fails. Its logs are in ``build/tb/seeds``.

Every ``drop_*`` test passed on 20 seeds (``make seeds-NAME``), and none showed a
dropped redirect. In the tests with swaps, 9 to 26 of the 200 swaps of each run came
within two cycles after a pre-decode redirect, and no override did in any test.
These tests first ran with a back end that reported a block as soon as the port
showed its last instruction (a predicted-taken end or the end of its window), which the
earlier wording of the commit rule allowed. With patch swaps, such a report of a block
that ends at a straddler or a taken end was followed by a restart 2 bytes early (at
the straddler's upper half) or by a fetch that delivered nothing more. The commit rule
now forbids that report, because the block may still go on under the same index, and
the FTQ checks the rule (``a_commit_behind_delivery``). The ``early_commit_*`` tests
therefore run with ``+commit_asap``, the earliest report the rule allows, and pass.

Repeated reports, FTQ capacity and resumes on branches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests hold the FTQ to three rules of the interface: a repeated report of a freed
block is ignored, a back end that never commits gets exactly 48 blocks, and a resume
repairs the predictors as a mispredict does.

.. list-table::
   :header-rows: 1

   * - Test
     - Program
     - Stimulus and check
   * - ``report_again_reuse``
     - ``straight_code``
     - ``report_again``: the line at the first line start past the middle of the
       straight run answers after 600 cycles. A resume names the instruction before it
       with that line's first instruction as target, and its block is reported in the
       resume's cycle and again 120 cycles later, with nothing taken in between. The
       run must finish on the trace, and it fails if the repeat was never sent.
   * - ``ftq_capacity``
     - ``straight_code``
     - ``ftq_capacity``: no report from reset, rename always ready. Once nothing has
       been taken for 2,000 cycles, exactly 48 blocks must have been delivered, each
       under an index of its own. Commits then resume and the trace must finish.
   * - ``ftq_capacity_mispredict``, ``ftq_capacity_resume``
     - ``straight_code``
     - as ``ftq_capacity``, then a mispredict (not taken) or a resume names the youngest
       delivered instruction with its successor as target, and commits resume 100
       cycles later. The trace check fails on any block delivered again.
   * - ``repair_resume_branches``
     - ``branch_periods``
     - ``repair_kinds``: after 20,000 instructions, 4,000 cycles with no redirect, then
       4,000 cycles of mispredicts and 4,000 cycles of resumes, each placed on a
       correctly predicted conditional branch every 20 to 60 cycles with its own
       outcome, target and ``BrCond``. Both kinds keep the path and repair alike, so the
       resume phase may have at most the mispredict phase's rate times its own
       instruction count, plus three standard deviations of that count as a Poisson
       count.
   * - ``repair_mispredict_branches``
     - ``branch_periods``
     - as ``repair_resume_branches`` with mispredicts in the second phase too, which
       shows that the bound holds between two phases of one kind.

``test_repair_resume`` (``branch_pattern_repair``) names the first instruction of the
loop, which is no branch, so its repair has no direction to push, and it does not see
a resume that drops the direction of a named branch.

Directed cases
~~~~~~~~~~~~~~

Each test here aims at one case against a rule of the notes, on a fixed seed. The
``carried_end_*`` tests aim at a split streamed block whose rest is lost when FTQ
indices wrap, and pass, because no seed tried reached that alias at full size.

.. list-table::
   :header-rows: 1

   * - Test
     - Program
     - Stimulus
   * - ``enc_match_jump``, ``enc_match_branch``
     - ``enc_match_jump``
     - as ``enc_match_xori``, with the predicted-taken ``j`` or ``bgez`` matched
       exactly once the loop is trained, and at least 100 matched transfers. The
       skipped adds must follow the routine, first from decode and then from the
       micro-op cache
   * - ``enc_match_jump_cold``
     - ``enc_match_jump``
     - as ``enc_match_jump``, with the commit before the loop first runs
       (``+enc_wait=0``)
   * - ``fault_follow_fast``, ``fault_follow_stalls``
     - ``fault_follow``
     - as ``smoke`` and ``stall_bursts``, with ``+check_fault_quiet`` and at least 100
       fault micro-ops
   * - ``resume_first_block``
     - ``resume_first_block``
     - as ``random``, with ``+check_blocks`` and ``+expect_boot_flush``. The first
       delivery after reset is the ``satp`` routine, written in the flush cycle of the
       pre-decode redirect at the ``jal``, which keeps the head, and the resume after
       the routine names that block. Fetch must go on under another index. The
       reduced configuration runs it through the gate-level build that swaps no unit
       (``make build/gate/top/rtl/resume_first_block.result
       GATE_TEST=resume_first_block``), outside ``make test``. With an FTQ whose
       redirect unit counts only deliveries outside a flush cycle, the test fails
       at both sizes on the block index check, and on 40 of 40 other seeds
       (``make seeds-resume_first_block SEED_COUNT=40``)
   * - ``carried_end_bursts``, ``carried_end_bursts_random``
     - ``carried_end``
     - ``drop_sweep`` with commits held for up to 300 cycles, and for up to 150 under
       the ``random`` stimulus, over the whole trace
   * - ``carried_end_hold``
     - ``carried_end``
     - ``ftq_hold`` with 30 holds, over the whole trace
   * - ``latency_refetch_ic``, ``latency_refetch_uc``
     - ``latency_refetch``, ``latency_refetch_hot``
     - ``latency_targets`` without a patch, with the mispredict sent 2 cycles after
       the branch, checking the instruction cache hit path and, without the fence,
       the micro-op cache hit path. Kinds with no sample are left out
       (``+min_target_samples=0``)
   * - ``latency_window_end_ic``, ``latency_window_end_uc``,
       ``latency_window_end_plain_ic``, ``latency_window_end_short_ic``
     - ``latency_window_end`` and its three builds
     - as ``latency_refetch_ic``, on targets at byte 30 of a window, where the first
       block is predicted to run to the window end. The target's own kind (microcoded,
       straddler for the plain ``addi``, plain for the ``c.addi``) needs 300 samples.
       The ``_uc`` test checks the micro-op cache hit path on the build without the
       fence
   * - ``latency_override_ic``, ``latency_override_uc``
     - ``latency_override``, ``latency_override_hot``
     - ``latency_targets`` with the whole-register load routine (0x100) patched in
       place, checking the instruction cache hit path and, without the fence, the
       micro-op cache hit path. The micro-BTB holds too few blocks to keep the
       targets, so P2 changes the end of the first block after most mispredicts.
       Kinds with no sample are left out (``+min_target_samples=0``)
   * - ``latency_fifth_jump_uc``, ``latency_skipped_line_ic``
     - ``latency_fifth_jump``, ``latency_skipped_line``
     - as ``latency_refetch_uc`` and ``latency_refetch_ic``, with a direct jump behind
       the segment load that the BTB does not hold, so that a missed-jump redirect
       from the micro-op cache or from pre-decode follows the routine on every
       sample. The plain code keeps P2 overrides out of the samples
   * - ``latency_late_jump_ic``, ``latency_late_jump_plain_ic``,
       ``latency_late_jump_last_ic``, ``latency_late_jump_last_plain_ic``,
       ``latency_late_jump_short_ic``, ``latency_late_jump_short_plain_ic``,
       ``latency_late_jump_straddler_ic``, ``latency_late_return_ic``,
       ``latency_late_return_plain_ic``
     - ``latency_late_jump`` and its builds
     - as ``latency_skipped_line_ic``, with a jump or a return that the BTB does
       not hold past the first decode group of the first block, so that
       pre-decode redirects at it on every sample. The head's own kind
       (microcoded, plain or straddler) needs 120 samples
   * - ``latency_stall_uc``, ``latency_stall_ic``, ``latency_stall_plain_uc``,
       ``latency_stall_plain_ic``
     - ``latency_stall``, ``latency_stall_plain``
     - ``latency_targets`` on one path each, with the mispredict sent 2 cycles after
       the branch and an L2 latency of 10 to 30 cycles, over the whole trace of
       320,461 instructions. The mispredicts train the direction predictor so often that
       its training buffers are often full when a redirect comes. Every target
       kind on the path is checked, and the microcoded kind (plain kind in the
       ``_plain`` tests) needs 2,000 samples on the micro-op cache path, 500 on the
       instruction cache path (10,000 and 3,000 in the ``_plain`` tests)
   * - ``latency_return_uc``, ``latency_return_ic``
     - ``latency_return_hot``, ``latency_return``
     - ``latency_targets`` on 600 calls on random bits to 200 functions, each a
       ``bne`` that is always taken over 2 to 6 adds to its return in the same
       window. Every such branch gets a mispredict 2 to 14 cycles after it arrives
       (``+force_mispredict_lo``), and the L2 answers in 10 to 30 cycles. About 190
       calls are the first of their function, whose return the BTB does not hold
       yet. Only samples that redirect to a return count (``+target_return``), and
       each test needs 100 on its path. An ``sfence.vma`` before every call keeps
       the functions out of the micro-op cache, and the ``_hot`` build leaves it out.
       Both fail with a design that cuts the first return and fetches it again
       (12 and 19 cycles), and both pass at the reduced size in the gate build
       named ``rtl``

First blocks and claimed routines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests aim at the first block after a back-end redirect and at routines that a
younger fetch-side flush meets: two routines of one window ahead of a missed jump, a
routine beside a pre-decode redirect that keeps its head, an encoding-matched ``jal``
at a taken block end, and patch swaps, fills and P2 overrides of the first block.
They pass on a design that refetches the block in full after each such flush, and
must keep passing when it keeps the routine or refetches the first block early.

Every test prints the fetch-side redirects (pre-decode, micro-op cache and P2
override) that came within 8 cycles after a sequencer write, where a routine may
still have been open. The port does not show whether it was, so the count only
bounds how often a flush met a routine. It also prints, counted from a back-end redirect in +0, the swaps in each
of +0 to +6, the overrides in +3 to +5, those in +3 to +8 behind a swap in +1 to +4,
and the micro-op cache fills in +1 to +8 (a fill waits while the lookup holds the
tag port for the first block, so the fills that meet it write by +8). ``events_o``
does not show micro-op cache
redirects, so the testbench takes them from the FTQ input.

With ``+strict_stale`` the testbench follows the micro-ops written to the queue
(``events_o.uq``) less those taken since the last back-end redirect. At a swap, at
most those and the ones written in the next cycle may still carry the older
generation, and after a back-end redirect only those written in its own cycle and
the next. A micro-op cache line whose tags were read before a swap and compared
after it would deliver the older generation past that bound.

.. list-table::
   :header-rows: 1

   * - Test
     - Program
     - Stimulus
   * - ``claim_pair_fast``, ``claim_pair_stalls``, ``claim_pair_heavy``,
       ``claim_pair_bursts``
     - ``claim_pair``
     - as ``smoke``, ``random`` with ``+stall_run=10``, the same with a stall starting
       in half of the ready cycles, and ``stall_bursts``; no missed jump may reach the
       back end, and at least 100 fetch-side redirects beside sequencer writes
   * - ``claim_kept_fast``, ``claim_kept_stalls``, ``claim_kept_bursts``
     - ``claim_kept``
     - as ``smoke``, ``random`` with ``+stall_run=10`` and ``stall_bursts``, with at
       least 200 pre-decode redirects and 200 fetch-side redirects beside sequencer
       writes
   * - ``enc_jal_end_match``, ``enc_jal_end_stalls``
     - ``enc_jal_end``
     - ``enc_match`` with ``+enc_value=00c0006f`` once the loop is trained, and the
       same with ``+stall_run=10``; at least 100 matched transfers over 40,000
       instructions
   * - ``first_block_swaps``, ``first_block_swaps_random``
     - ``latency_override_hot``
     - ``drop_sweep`` with 1,500 empty patch commits, under the ``smoke`` and the
       ``random`` stimulus, with ``+strict_stale``; at least 20 swaps in +1 to +4
       after a back-end redirect, and under ``smoke`` at least 20 overrides behind them
   * - ``first_block_swaps_fence``
     - ``latency_override``
     - as ``first_block_swaps`` on the build with the fence, with at least 20 fills in
       +1 to +8
   * - ``first_block_patch``
     - ``latency_override_hot``
     - ``patch_sweep`` with ``+strict_stale``
   * - ``first_block_fills``, ``first_block_fills_random``
     - ``latency_override``
     - as ``smoke`` and ``random``, with at least 20 redirects in a fill cycle and 50
       fills in +1 to +8
   * - ``stale_patch_mid``, ``stale_drop_mix_swaps``, ``stale_commit_redirect_mix``
     - patch program, ``drop_mix``, ``patch_mispredict``
     - ``patch_mid``, ``drop_mix_swaps`` and ``commit_redirect_mix`` with
       ``+strict_stale``
   * - ``claim_mix_random_N``, ``claim_mix_redirects_N``
     - ``claim_mix``
     - as ``random`` and ``redirects`` with ``+stall_run=10`` on seeds 3083, 3089,
       3091 and 3097, with at least 100 fetch-side redirects beside sequencer writes

Every test above passed on the design with the full refetch, in 9,000 to 91,000
cycles, and every one but ``first_block_fills`` passes on the current design (see
the known issues). On one pass of the design with the full refetch:

- ``claim_pair`` gave 170 to 320 micro-op cache redirects and 195 to 315 pre-decode
  redirects over its 500 passes under rename stalls, about 40 of each within 8 cycles
  after a sequencer write, and no missed jump at the back end.
- ``claim_kept`` gave about 605 pre-decode redirects, 262 to 270 of them beside a
  sequencer write.
- ``enc_jal_end_match`` replaced 1,810 transfers by their routine, with 65
  pre-decode and 9 micro-op cache redirects after the swap.
- ``first_block_swaps`` had 193 of its 1,500 swaps in +1 to +4 after a back-end
  redirect and 112 overrides behind them. Under the ``random`` stimulus 720
  micro-ops of an older generation were taken after swaps, none past the queue
  contents.
- ``first_block_swaps_fence`` and ``first_block_fills`` had 941 and 423 fills in +1
  to +4, and 821 and 296 redirects in a fill cycle.
- On the current design ``first_block_swaps`` has 149 swaps in +1 to +4, and
  ``first_block_swaps_fence`` and ``first_block_fills`` have 656 and 288 fills in
  +1 to +8 and 606 and 11 redirects in a fill cycle (``make coverage``).
- ``claim_mix`` gave 46 to 66 micro-op cache redirects and about 50 pre-decode
  redirects in 1,500 calls, so most of its returns and jumps behind the straddler
  are predicted once the BTB has seen them.

Heads kept and restarts under load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests guard three mechanisms around a predictor restart: the training reads
after a redirect, override or flush, the first-block handling of a first block that
arrives late or whose P2 is held, and a pre-decode redirect that keeps a head longer
than one decode group. Each can lose, repeat or leave stale micro-ops, or hang, so the
tests check the delivered stream against the model, with ``+strict_stale`` where patch
swaps run and ``+max_missed_jumps=0`` in every test. The missed transfer sits at every
position from 1 to 16 of the first block after a back-end redirect, behind each kind
of first instruction, and its pre-decode redirect meets rename stalls, injected
redirects and swaps that toggle an in-place patch of the ``vmv<nr>r.v`` (0x140) or
whole-register load (0x100) routine. Commits held for up to 400 cycles and let go in
one report keep training busy, or leave the FTQ nearly full, when mispredicts restart
the predictor.

Every test prints the back-end redirects with a P0 stall (``stall_i`` of the FTQ) in
+1 to +4, the stall cycles at each of those distances and the overrides in +3 to +8
after such a redirect, and the pre-decode redirects that follow a back-end redirect,
meet rename not ready, or come within two cycles of a back-end redirect or a swap.
The stall counts have no floor, because a design that keeps training off the tables
after a restart has no stall in +1 to +3. Each test stops after 8,500 to 47,000
instructions, or at the end of its trace, in 15,000 to 60,000 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Program
     - Stimulus
   * - ``head_kept_cold_fast``, ``head_kept_cold_stalls``, ``head_kept_cold_bursts``
     - ``head_kept_cold``
     - as ``smoke``, ``random`` with ``+stall_run=10`` and a stall starting in half of
       the ready cycles, and ``stall_bursts``
   * - ``head_kept_cold_slow``, ``head_kept_cold_redirects``
     - ``head_kept_cold``
     - as ``random`` with L2 latency of 30 to 90 cycles, and ``redirects`` with 60
       resumes and 20 interrupts per thousand instructions and ``+wrong_path=50``
   * - ``head_kept_cold_swaps``, ``head_kept_cold_detour``
     - ``head_kept_cold``
     - ``drop_sweep`` under ``random`` with 400 swaps and ``+patch_entry=140``, and
       ``stall_bursts`` with a detour patch of the routine at 0x140
   * - ``head_kept_hot_stalls``, ``head_kept_hot_bursts``, ``head_kept_hot_redirects``,
       ``head_kept_hot_swaps``, ``head_kept_hot_detour``
     - ``head_kept_hot``
     - as the ``head_kept_cold`` tests of the same names, the swaps with commits held
       for up to 60 cycles
   * - ``head_kept_hot_uc_stalls``, ``head_kept_hot_uc_swaps``
     - ``head_kept_hot_uc``
     - as ``head_kept_hot_stalls`` and ``head_kept_hot_swaps`` without commit bursts
   * - ``head_kept_length_fast``, ``head_kept_length_stalls``,
       ``head_kept_length_swaps``
     - ``head_kept_length``
     - as ``smoke``, ``random`` with ``+stall_run=10``, and ``drop_sweep`` under
       ``random`` with 400 swaps and ``+patch_entry=100``
   * - ``restart_training_fast``, ``restart_training_bursts``, ``restart_training_hold``
     - ``restart_training``
     - ``drop_sweep`` with commits held for up to 40 cycles under ``smoke``, for up to
       60 under ``random``, and for up to 400 under ``smoke`` with at least 50 overrides
       after a back-end redirect with the FTQ nearly full
   * - ``restart_training_swaps``, ``restart_training_redirects``,
       ``restart_training_uc_bursts``
     - ``restart_training``, ``restart_training_uc``
     - as ``restart_training_bursts`` with 400 swaps and ``+patch_entry=100``, as
       ``redirects`` with 60 resumes per thousand instructions and
       ``+wrong_path=50``, and as ``restart_training_bursts`` on the build without the
       fence
   * - ``restart_training_returns``, ``restart_training_calls``
     - ``ras_deep_wrong_path``, ``call_heavy``
     - ``drop_sweep`` under ``random`` with commits held for up to 60 cycles, and
       ``+wrong_path=50`` or 40 resumes per thousand instructions, with
       ``+exact_returns`` and ``+max_ret_excess=0``
   * - ``restart_training_trip``, ``restart_training_pattern``
     - ``trip_count``, ``branch_pattern``
     - as ``trip_count_fast`` and ``branch_pattern_fast``, under ``drop_sweep`` with
       commits held for up to 60 cycles
   * - ``first_override_full``, ``first_override_full_ic``,
       ``first_override_full_random``
     - ``latency_override_hot``, ``latency_override``
     - ``drop_sweep`` with ``+patch_entry=100`` and commits held for up to 400 cycles,
       the last under ``random`` with 400 swaps, with at least 50 overrides after a
       back-end redirect with the FTQ nearly full
   * - ``first_block_late_window_end``, ``first_block_late_refetch``
     - ``latency_window_end``, ``latency_refetch``
     - ``drop_sweep`` with commits held for up to 400 cycles, so that first blocks at a
       window end or at a segment load wait for a free entry, with at least 20
       overrides after a back-end redirect with the FTQ nearly full
   * - ``first_block_late_window_end_uc``
     - ``latency_window_end_hot``
     - ``drop_sweep`` under ``random`` with commits held for up to 60 cycles and 400
       swaps, with ``+strict_stale``

The ``head_kept`` tests need 500 to 800 pre-decode redirects, and 300 to 400
back-end redirects followed by one, the stall tests 100 with rename not ready, and the
redirect and swap tests 50 beside a back-end redirect or swap. The floors leave room
for a design that mispredicts less often after a kept head, and so has fewer
back-end redirects to count from. Every test passes on
the current design. There the ``head_kept`` tests have 447 to 1,028 back-end redirects
followed by a pre-decode redirect, and ``restart_training_hold`` has 134 back-end
redirects with a P0 stall in +1 to +4 among its 2,171 and 116 overrides with the
FTQ nearly full.

Requirements trace
------------------

The table maps every item of the requirements to the top-level tests that run it and
to what those tests check. We read each test named here. A row is tested when a check
of the test fails on a wrong outcome of that item. Exercised means the item is run but
only the general checks (the stream against the model, the subset checker, the patch
commit checks and the assertions) would see it fail. Every top-level test runs those
general checks. The targets that a test only prints as met or missed (see
`Measured targets`_) are tested by the ``target_met_NAME`` test of that test.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Tests
     - Checked
     - Status
   * - Micro-BTB and main BTB, one 32-byte block per cycle
     - ``rate_NAME``, ``override_after_redirect``
     - target 1 rate, at least one P2 override; the table sizes are not visible at the
       ports
     - tested
   * - Bimodal and tagged tables on global history
     - ``branch_pattern_fast``, every ``random_NAME`` and ``redirects_NAME``
     - at most 160 mispredicts over about 8,000 runs of two branches with a pattern
       of period 5, and the stream after every mispredict
     - tested
   * - Loop predictor
     - ``trip_count_fast``, ``unit_dirp``
     - at most 4 mispredicts over the last 20 exits of a loop of trip count 300, and
       the exit mark of the first of two loop branches in a window (unit test)
     - tested
   * - Block that ends at a compressed conditional branch and falls through
     - ``cond_fall_redirects``, ``cond_fall_fence``, ``fence_mix_fill``,
       ``unit_dirp``, ``unit_decode``
     - stream; in ``unit_dirp`` every P2 block that ends at a conditional branch
       carries that branch's length, and ``unit_decode`` cuts blocks at a branch
       with the wrong length and expects the redirect to its fall-through
     - tested
   * - History repaired exactly on every redirect
     - ``redirects_NAME``, ``fence_mix_fill``, ``commit_redirect_mid``,
       ``branch_pattern_repair``
     - the stream, and at most 160 mispredicts with 500 or more resumes at a loop
       head (see `Features against tests`_)
     - tested
   * - Return stack of 32 entries, checkpointed per block
     - every ``redirects_NAME`` and ``ras_*`` test, ``ras_deep_wrong_path_*``,
       ``ras_stage_sweep``, ``ras_overflow_exact``, ``ras_overflow_wrong_path``,
       ``ras_overflow_stalls``, ``end_length_swap_*``, ``unit_dirp``
     - no more returns to a wrong target than a 32-entry stack on the correct path,
       the whole stack restored after a wrong path that returns three times and
       calls, a redirect meeting a return in P0, P1 and P2, every predicted return
       of a program that overflows the stack equal to the plain stack's entry, also
       behind wrong-path resumes and rename stall bursts, and the unit test's own
       stack model on repairs, nested repairs and deep recursion
     - tested
   * - Taken block end of the other length
     - ``end_length_swap_fast``, ``end_length_swap_random``,
       ``end_length_swap_stalls``, ``asid_call_length_fast``,
       ``asid_call_length_random``
     - every predicted return equal to the plain stack's entry, so a call predicted
       at its old length would fail; the stream. The rewrite's ``fence.i`` empties
       the micro-op cache, so in ``end_length_swap`` only pre-decode checks the end.
       In ``asid_call_length`` the window of each ASID can stream from the micro-op
       cache, but the ports do not show whether S2 or pre-decode found the length
     - tested in part
   * - Indirect target table
     - ``indirect_pattern_fast``, ``switch_table`` and ``call_heavy`` tests
     - at most 150 wrong targets over 1,500 calls whose target follows the history
     - tested
   * - FTQ of 48 entries, restart from any entry
     - ``ftq_hold_loop``, ``ftq_hold_calls``, every ``redirects_NAME``,
       ``carried_end_*``
     - at most 48 blocks without a commit, then fetch stops and resumes; the restart
       point of every redirect through the stream; split streamed blocks and a
       carried halfword while the indices wrap
     - tested
   * - Instruction cache with way prediction, one data way per access
     - ``rate_NAME``
     - fewer than 0.2 data-way reads per instruction; one way per access is not
       checked access by access
     - tested in part
   * - Eight misses in flight, next-line prefetch, AXI4 read port
     - every test, ``ports_page_split_sv48`` and the tests with ``+check_ports``
     - the L2 model's protocol checks, the AR fields, the cover point of all eight
       miss registers busy
     - tested
   * - ITLB with 4 KiB, 2 MiB and 1 GiB pages, walker port
     - ``page_split_sv39``, ``sv48`` and ``mega`` tests, ``walk_faults_fast``,
       ``itlb_capacity_fast``, ``sfence_select_forms``, ``sfence_select_in_walk``
     - pages of all three sizes run and fault as the trace says, a fenced page walks
       again and a kept page does not, walk requests carry the ASID and mode, 41
       pages used in turn are not walked again
     - tested
   * - Pre-decode across blocks, lines and pages
     - ``straddle_fast``, ``latency_straddler``, page-split tests
     - stream
     - exercised
   * - Decoders, cracking to two micro-ops, fusion list
     - every test
     - every micro-op field by field against the decode table, fused pairs only from
       the fusion list
     - tested
   * - Micro-op cache share, ASID tag, inclusion, flush by ``fence.i`` and
       ``sfence.vma``
     - ``rate_NAME``, ``shared_window_share``, ``asid_stale_btb_fast``, the ``sfence``
       tests, every test
     - share of at least 85%, no micro-op of the other ASID, no micro-op cache write
       first after a flush, ``a_uc_subset_of_ic``
     - tested
   * - Microcode sequencer, its routines, 4 micro-ops per cycle
     - ``vector_seg`` and ``trap_mret`` tests, ``routine_rate_vector``,
       ``routine_rate_patch``
     - routines against the ROM image and the trap lists, every instance within
       ceil(n/4) cycles
     - tested
   * - Patch CAM with low-bit masks
     - ``patch_mask``
     - blocks of 4, 8 and 16 words, the lowest matching entry wins
     - tested
   * - Encoding match forcing microcode
     - ``enc_match_xori``, ``enc_match_cslli``, ``enc_match_add_masked``,
       ``enc_match_jump``, ``enc_match_jump_cold``, ``enc_match_branch``
     - the diverted instructions run from the patch RAM, also under a mask that
       leaves out the register fields, stream, a matched predicted-taken transfer
       followed by its fall-through
     - tested
   * - Patch RAM staged over APB, one commit write
     - ``patch_mid``, ``patch_jump``, ``patch_latency``, ``apb_errors``
     - ``STATUS``, the generation of every micro-op, the stream under each image, the
       read-back of a staging RAM word and of the staging registers
     - tested
   * - Commit drains the sequencer and invalidates the micro-op cache
     - ``patch_redirect_sweep``, ``commit_redirect_mid``, ``commit_redirect_mix``,
       ``long_routine_commit_held``
     - swap with or after the boundary, one generation per instruction, new generation
       first after a redirect that met a pending commit, the swap while rename holds a
       serializing routine (failing, known issues)
     - tested
   * - Redirect while an earlier one takes effect, the younger wins
     - ``wrong_path_rand``, ``wrong_path_calls``, ``wrong_path_mix``
     - stream after a resume on a wrong-path branch that the pending redirect
       overrides one or more cycles later
     - tested
   * - Micro-op queue with backpressure and flush
     - every ``random_NAME``, ``stall_bursts_NAME``, ``long_routine_*``
     - valid prefix, held group stable while rename is not ready; the long routines
       wrap the 512 slots of the ring many times
     - tested
   * - PC and predicted target kept per queue entry
     - every test, ``port_shape_*``, ``ras_overflow_*``, ``end_length_swap_stalls``
     - ``pc`` and ``slot`` of every micro-op against the model, also for trap entry
       (the trap PC with the named slot) in the ``redirects`` tests; ``pred_target``
       zero without ``pred_taken`` and ``pred_taken`` on the first micro-op only
     - tested
   * - The two micro-ops of a cracked instruction split across output groups
     - ``port_shape_calls``, ``port_shape_vector``, ``port_shape_redirects``
     - at least 100, 5 and 5 such instructions, each against the model
     - tested
   * - Valid held until taken or flushed, valid not dependent on ready
     - every test, ``port_shape_*``
     - the group on ``uop_o`` held stable while rename is not ready; no output
       follows ``uop_ready_i`` within a cycle; each internal pair by its top-level
       assertion
     - tested
   * - Routine of more than 60 micro-ops against fetch-side flushes
     - ``long_routine_*``
     - every micro-op once and in order
     - failing (known issues)
   * - Decoder and data-array enables while the cache streams
     - ``rate_NAME``
     - data-way reads per instruction; the decoder enable is not visible at the ports
     - tested in part
   * - Target 1, rate, share and data-way reads
     - ``rate_NAME``, ``target_met_rate_NAME``
     - the three figures against 5.5, 85% and 0.2
     - tested
   * - Target 2, redirect latency
     - ``latency_loop``, ``latency_vector``, ``latency_straddler``,
       ``latency_patched``, ``latency_targets_uc``, ``latency_targets_ic``,
       ``latency_refetch_uc``, ``latency_refetch_ic``, ``latency_override_uc``,
       ``latency_override_ic``, ``latency_window_end_*``, ``latency_fifth_jump_uc``,
       ``latency_skipped_line_ic``, ``latency_late_jump_*``, ``latency_late_return_*``,
       ``latency_stall_*``, ``latency_return_*``
     - worst case per path against 9 and 13 cycles, at least 200 samples of every
       target kind on each path in ``latency_targets_*``, microcoded targets
       refetched behind 50/50 branches, first blocks that P2 ends elsewhere than
       the micro-BTB, at least 300 samples of targets at byte 30 of a window,
       microcoded targets followed by a missed jump, missed jumps and returns
       past the first decode group of the first block, redirects under heavy
       predictor training, and redirects onto returns that the BTB does not hold
     - tested
   * - Target 3, patched entry cost
     - ``patch_cost``, ``patch_detour_w1``, their ``target_met_NAME`` tests
     - in-place and detour cost against 2 cycles
     - tested
   * - Target 4, commit to first patched micro-op
     - ``patch_latency``, ``target_met_patch_latency``
     - against 64 cycles
     - tested
   * - Stream equals the model, nothing lost or duplicated
     - every test
     - the back-end model
     - tested
   * - No stale translation after a commit
     - patch tests, ``commit_redirect_NAME``, ``enc_match_NAME``
     - generation rules of the back-end model, ``a_one_generation``,
       ``a_swap_at_boundary``
     - tested
   * - Micro-op cache a subset of the instruction cache
     - every test, ``back_inval_set_fast``
     - ``a_uc_subset_of_ic``
     - tested
   * - Straddler whose second half misses the ITLB (32-bit), 16-bit instruction at a
       page end followed by a miss
     - page-split tests, ``sfence_page_split``, ``page_split_mega_fast``,
       ``sfence_page_split_mega``
     - stream on 4 KiB and 2 MiB pages, fault on the upper half,
       ``c_straddler_itlb_miss``
     - tested
   * - Commit while the patched sequence is in flight
     - ``patch_mid``, ``patch_jump``, ``patch_redirect_sweep``
     - ``c_commit_midflight``, generation rules
     - tested
   * - Self-modifying code and ``fence.i`` on cached lines
     - ``smc_fencei`` tests, ``smc_slow_line``
     - stream of the rewritten code, ``c_fence_i_cached``
     - tested
   * - Redirect in the cycle of a micro-op cache fill
     - ``redirect_fill`` tests, ``fence_mix_fill``, ``redirect_fill_meet``
     - stream and subset checker, ``c_redirect_fill``, at least 20 such cycles
     - tested
   * - Return-stack overflow and nested mispredicts
     - ``ras_overflow_fast``, ``ras_overflow_exact``, ``ras_overflow_wrong_path``
     - wrong-target returns against the model's stack, every predicted return equal
       to its entry, ``c_ras_overflow_nested``
     - tested
   * - Encoding match on an instruction cached as micro-ops
     - ``enc_match_xori``, ``enc_match_cslli``
     - ``c_enc_divert_cached``, stream
     - tested
   * - Mispredict, ``fence.i`` and ``sfence.vma`` with a commit pending
     - ``commit_redirect_mid``, ``commit_redirect_mix``
     - as for the commit row above, 8 of each kind with the commit pending
     - tested
   * - SLVERR on a demand miss, on a prefetch
     - ``fetch_error_jump_fast``, ``fetch_error_prefetch``, ``fetch_error_upper_fast``
     - access fault where the trace has one, at least one error beat
     - tested
   * - DECERR
     - ``fetch_error_decerr``, ``fetch_error_decerr_random``,
       ``fetch_error_upper_decerr``, ``fetch_error_jump_decerr``
     - as for SLVERR
     - tested
   * - Error on one beat only
     - ``fetch_error_beat0``, ``fetch_error_beat1``, ``fetch_error_jump_beat1``
     - as for SLVERR, also when the demand's own half arrives without error
     - tested
   * - An error on a prefetch is dropped and the demand asks again
     - ``fetch_error_prefetch``
     - outcome only; the new request is not checked apart from a demand that waits
       on the prefetch
     - exercised
   * - Walker page fault on each page size
     - ``walk_faults_fast``, ``reset_walk_faults``, page-split tests
     - invalid entries at all levels, misaligned superpages, W without R, a pointer
       at level 0, a VA above Sv39
     - tested
   * - Walker access fault on each page size
     - ``walk_faults_fast``, ``walk_access_fault_fast``
     - a leaf beyond the physical address space on each size
     - tested
   * - ITLB permission faults (X, U, A)
     - ``walk_faults_fast``, ``user_kernel_window_fast``
     - each bit on each page size from S mode, U from U mode
     - tested
   * - Illegal instruction
     - ``trap_mret`` tests, ``fault_follow_fast``, ``fault_follow_stalls``
     - fault micro-op and trap-entry routine, nothing after the fault micro-op before
       the redirect (failing, known issues)
     - tested
   * - Every PSLVERR case
     - ``apb_errors``
     - PSLVERR, nothing changed (registers, ``STATUS``, the image after the swap)
     - tested
   * - Reset in mid-traffic with reads in flight
     - ``reset_NAME``, ``reset_ports_loop``
     - stale R beat ignored, the trace from its start
     - tested
   * - Reset with a walk in flight
     - ``reset_walk_page_split``, ``reset_stale_walk_page_split``,
       ``reset_walk_faults``
     - stale walk answer ignored, the trace from its start
     - tested
   * - Reset with a patch image, a commit pending and an APB write in its access phase
     - ``reset_patch``
     - the cut write has no effect, generation 0, ROM in use, staging registers clear
     - tested
   * - No port accepts a transfer in reset
     - ``reset_patch``, ``reset_walk_faults``, ``reset_ports_loop``
     - the four outputs are low in every reset cycle
     - tested
   * - Access in the first cycle after reset, on each port
     - every reset test, ``reset_patch``
     - resume redirect with rename ready, an APB read (and a write in ``reset_patch``),
       ``ARREADY`` high with a stale R beat, a stale walker answer; there is no commit
       in that cycle
     - tested
   * - Backpressure from rename, L2 and walker
     - ``random_NAME``, ``stall_bursts_NAME``
     - stream, held group stable, the models' protocol checks
     - tested

There is a single clock domain and a single reset, so the reset of one domain alone is
the reset above.

The tests added for this trace found three faults, in the sequencer's hold of a
group, in the cycle of the commit event and in the tagged table index, which are
fixed. They gave the figures below, each from its own result file after the fix:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ``commit_redirect_mid``
     - pass
     - 8 of 11 mispredicts, 8 of 9 ``fence.i`` and 8 of 9 ``sfence.vma`` met a pending
       commit
   * - ``commit_redirect_mix``
     - pass
     - 8 of 11 mispredicts, 8 of 13 ``fence.i`` and 8 of 14 ``sfence.vma`` met a
       pending commit; before the fix, assertion ``a_hold`` of the sequencer failed
       about 25 cycles after rename stopped behind a held mispredict
   * - ``commit_redirect_swap_cycle``
     - pass
     - the swap shows on ``events_o.seq.commit`` in the cycle after the redirect's
       cycle; before the fix it showed a cycle later
   * - ``apb_errors``
     - pass
     - 59 PSLVERR responses, 4 of 8 commits held pending for the write checks
   * - ``wrong_path_rand``, ``wrong_path_calls``, ``wrong_path_mix``
     - pass
     - 65, 306 and 657 resumes on wrong-path branches ahead of the pending redirect
   * - ``itlb_capacity_fast``
     - pass
     - 41 walk requests, one for each page
   * - ``ftq_hold_loop``, ``ftq_hold_calls``
     - pass
     - 47 blocks delivered with commits held, then no delivery
   * - ``trip_count_fast``
     - pass
     - the loop exit mispredicted 5 times, the last at cycle 3,024 of 14,255; 121
       mispredicts fell in the first 1,100 cycles, while the predictor sweeps its
       valid state after reset
   * - ``indirect_pattern_fast``
     - pass
     - 44 indirect calls predicted to a wrong target of 1,500
   * - ``branch_pattern_fast``
     - pass
     - 1 mispredict after 20,000 instructions (the loop exit) and 148 in the whole
       run of 19,189 cycles, where the tagged tables indexed by window alone gave
       689 and 1,332
   * - every other test of the trace, and the ``random`` and ``redirects`` tests of
       the new programs
     - pass
     -

Features against tests
----------------------

The table below lists every feature, rule and figure of the requirements once, with
the top-level tests that reach it and the check that fails when it is wrong. We call
a feature tested when a check of a named test fails on a wrong outcome and the test
also shows that the feature was reached (a floor on a count, a fault in the trace, or
an instruction kind that the program runs on every lap). It is weak when the feature
is reached but a fault in it could pass every check, for example a table size that
the ports never show. The detailed checks are in `Requirements trace`_ above.

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
     - Check
     - Status
   * - Micro-BTB of 64 entries, zero bubble
     - ``rate_ubtb_chain``, ``target_met_rate_ubtb_chain``
     - target 1 rate on a loop of 48 blocks that each end in a taken jump
     - tested
   * - Main BTB of 4,096 entries, 4 ways, one 32-byte block per cycle
     - ``rate_NAME``, ``override_after_redirect``
     - target 1 rate, at least one P2 override; the size is not visible
     - weak
   * - Bimodal base and 6 tagged tables
     - ``branch_pattern_fast``
     - at most 160 mispredicts after 20,000 instructions
     - tested
   * - Loop predictor
     - ``trip_count_fast``
     - at most 4 mispredicts over the last 20 loop exits
     - tested
   * - Speculative history repaired exactly on every redirect
     - ``branch_pattern_repair``
     - at most 160 mispredicts after 20,000 instructions with a resume redirect
       after 2% of instructions
     - tested
   * - Return stack of 32 entries, checkpointed per block
     - ``ras_*``, ``end_length_swap_*``, every ``redirects_NAME``
     - every predicted return equal to a plain 32-entry stack's entry
     - tested
   * - Indirect target table of 512 entries
     - ``indirect_pattern_fast``
     - at most 150 wrong targets of 1,500 history-dependent calls
     - tested
   * - FTQ of 48 entries, its full behaviour and restart from any entry
     - ``ftq_hold_loop``, ``ftq_hold_calls``, every ``redirects_NAME``,
       ``carried_end_*``
     - 47 blocks delivered with commits held, then none; the stream after every
       redirect; the stream while the indices wrap under streamed split blocks
     - tested
   * - Instruction cache of 64 KiB, 4 ways, 64-byte lines
     - ``ic_capacity_hold``
     - at most 16 L2 reads after the first lap of a 48 KiB loop
     - tested
   * - Way prediction, one data way per access
     - ``rate_NAME``
     - fewer than 0.2 data-way reads per instruction, not checked access by access
     - weak
   * - 8 misses in flight
     - ``miss_burst_in_flight``
     - 8 reads accepted on AR and not yet answered at some cycle
     - tested
   * - Next-line prefetch
     - ``miss_burst_in_flight``
     - at least 8 prefetches
     - tested
   * - AXI4 read port of 256 bits, bus errors
     - every test, ``fetch_error_*``, the ``+check_ports`` tests
     - the L2 model's protocol checks, the AR fields, access faults where the trace
       has them
     - tested
   * - An error on a prefetch is dropped and the demand asks again
     - ``fetch_error_prefetch``
     - the outcome only, the new request is not checked
     - weak
   * - ITLB of 48 entries, fully associative
     - ``itlb_capacity_fast``, ``itlb_full_fast``
     - at most 82 walks for 41 pages and 96 walks for 48 pages over 20 rounds
     - tested
   * - 4 KiB, 2 MiB and 1 GiB pages, walker port, fault reporting
     - page-split tests, ``walk_faults_fast``, ``walk_access_fault_fast``,
       ``user_kernel_window_fast``
     - the stream, and every page and access fault where the trace has one
     - tested
   * - Pre-decode across blocks, lines and pages
     - ``straddle_fast``, page-split tests, ``rvc_windows_*``
     - the stream, in which a wrong boundary changes every following micro-op
     - tested
   * - Compressed instructions
     - ``rvc_windows_*``, ``cond_fall_*``, every test
     - the stream against the decode table after expansion
     - tested
   * - Decoders 6 wide
     - ``ic_capacity_hold``
     - 6 micro-ops from decode in one cycle, and in at least 1,000 cycles
     - tested
   * - Cracking to at most two micro-ops, the fusion list
     - every test
     - every micro-op field by field, fused pairs only from the list
     - tested
   * - Vector instructions
     - ``vector_seg`` tests, ``port_shape_vector``
     - the stream, including every segment and whole-register routine
     - tested
   * - Micro-op cache of 64 sets by 8 ways, up to 3 ways per window
     - ``uc_capacity_share``
     - at least 85% of micro-ops from the cache with 7 ways of every set in use,
       two groups of 3 ways in each
     - tested
   * - Micro-op cache tags by virtual address and ASID
     - ``asid_stale_btb_fast``, ``asid_call_length_*``
     - no micro-op of the other ASID
     - tested
   * - Micro-op cache inclusive of the instruction cache
     - every test, ``back_inval_set_fast``
     - ``a_uc_subset_of_ic``
     - tested
   * - Micro-op cache flushed by ``fence.i`` and ``sfence.vma``
     - ``smc_fencei`` tests, ``smc_slow_line``, the ``sfence`` tests
     - the stream of rewritten and remapped code
     - tested
   * - Microcode ROM of 2,048 words
     - every test with microcode
     - the routines in use against the ROM image; words past the trap routines are
       never read
     - weak
   * - Microcode for segment and whole-register operations, trap entry and return,
       fences and serializing CSR writes
     - ``vector_seg``, ``trap_mret``, ``seq_back_to_back``, ``smc_fencei`` and
       ``sfence_select`` tests
     - each routine against the model
     - tested
   * - Sequencer, 4 micro-ops per cycle
     - ``routine_rate_vector``, ``routine_rate_patch``
     - every instance within ceil(n/4) cycles
     - tested
   * - Patch CAM of 32 entries with low-bit masks
     - ``patch_mask``, ``patch_last_entries``
     - masked blocks of 4 to 16 words, and entry 31 alone patching the hot routine
     - tested
   * - Encoding match of 8 entries
     - ``enc_match_*``, ``patch_last_entries``
     - the diverted instruction from the patch RAM, also through entry 7 alone, and a
       matched jump or branch followed by its fall-through
     - tested
   * - Patch RAM of 512 words, APB4 staging, one commit write
     - ``long_routine_max``, ``apb_errors``, ``patch_mid``, ``patch_jump``
     - 511 patch words, ``STATUS``, PSLVERR, the generation of every micro-op
     - tested
   * - Commit drains the sequencer and invalidates what it affects
     - ``patch_redirect_sweep``, ``commit_redirect_*``, ``endless_commit_*``
     - one generation per instruction, the swap at a boundary
     - tested
   * - Micro-op queue of 64 entries, backpressure and flush
     - every ``random_NAME``, ``stall_bursts_*``, ``queue_fill_*``
     - held group stable, the stream
     - tested
   * - Enables that hold decode and the data arrays idle while streaming
     - ``rate_NAME``
     - data-way reads per instruction; the decoder enable is not visible
     - weak
   * - Privilege modes, paging, traps and their return
     - ``trap_mret`` tests, ``user_kernel_window_fast``, page-split tests
     - trap fields and trap-entry lists against the model
     - tested
   * - ``fence.i`` and ``sfence.vma``
     - ``smc_*``, ``sfence_select_*``, ``sfence_page_split*``
     - the stream, a fenced page walked again and a kept one not
     - tested
   * - Interrupts and redirects of every kind, the younger one winning
     - every ``redirects_NAME``, ``wrong_path_*``, ``sweep_heavy_injection``
     - trap entry, resume and the stream after each
     - tested
   * - Reset in mid-traffic and an access in the first cycle after it
     - ``reset_*``, ``reset_patch``, ``reset_walk_*``
     - the trace from its start, stale answers ignored, outputs low in reset
     - tested
   * - Interface rules of ``uop_o`` and the prediction fields
     - ``port_shape_*``, the ``+check_ports`` tests
     - no output follows ``uop_ready_i``, held groups, prediction fields
     - tested
   * - Target 1
     - ``rate_NAME`` and ``target_met_rate_NAME`` for the loop programs and
       ``ubtb_chain``
     - rate, share and data-way reads against 5.5, 85% and 0.2
     - tested
   * - Target 2
     - ``latency_*``
     - worst case per path against 9 and 13 cycles
     - tested
   * - Target 3
     - ``patch_cost``, ``patch_detour_w1``, ``target_met_patch_cost``,
       ``target_met_patch_detour_w1``
     - in-place and detour cost against 2 cycles
     - tested
   * - Target 4
     - ``patch_latency``, ``target_met_patch_latency``
     - commit to first patched micro-op against 64 cycles
     - tested
   * - The stream equals the model's, no stale translation after a commit, the
       micro-op cache a subset of the instruction cache
     - every test
     - the back-end model, its generation rules, ``a_uc_subset_of_ic``
     - tested
   * - Straddler split across a page whose second half misses the ITLB
     - page-split tests, ``sfence_page_split*``
     - the stream on 4 KiB and 2 MiB pages, the fault on the upper half
     - tested
   * - Commit while the patched sequence is in flight
     - ``patch_mid``, ``patch_jump``, ``patch_redirect_sweep``
     - generation rules
     - tested
   * - Self-modifying code and ``fence.i`` on cached lines
     - ``smc_fencei`` tests, ``smc_slow_line``
     - the stream of the rewritten code
     - tested
   * - Redirect in the cycle of a micro-op cache fill
     - ``redirect_fill_meet``
     - at least 20 such cycles, then the stream and the subset checker
     - tested
   * - Return-stack overflow followed by nested mispredicts
     - ``ras_overflow_*``
     - every predicted return against the plain stack
     - tested
   * - Encoding match on an instruction cached as micro-ops
     - ``enc_match_xori``, ``enc_match_cslli``
     - the stream under the new generation
     - tested

Before the tests of this section were added, 31 of the 50 rows were tested, 18 weak
and one (the decode width) not tested. With them, 45 rows are tested and 5 are weak:
the main BTB and its size, way prediction access by access, the retry after a dropped
prefetch error, the ROM beyond the routines in use and the decoder enable. None is
untested. Every new test passes on the current design.

The new tests are these:

- ``uc_capacity_share`` runs the ``rate`` test on ``uc_capacity`` and fails below 85%
  of micro-ops from the micro-op cache after 3,000 cycles. A cache that could not keep
  groups of 3 ways would serve at most 14% here, and one with fewer ways would lose
  windows in every set.
- ``ic_capacity_hold`` fails with more than 16 L2 reads after the first lap of
  ``ic_capacity`` (13,000 instructions), with no cycle that writes 6 micro-ops from
  decode, or with fewer than 1,000 such cycles.
- ``miss_burst_in_flight`` runs ``miss_burst`` with L2 latency 200 to 240 cycles and
  fails unless 8 reads are accepted and not yet answered at some cycle, and with fewer
  than 8 prefetches. Because the response queue holds 4 windows, the 8 misses are 4
  demands and their 4 next-line prefetches.
- ``branch_pattern_repair`` (test ``repair_resume``) forces a resume after the first
  instruction of the hottest loop every 20 to 60 cycles, at least 500 times, and keeps
  the 160-mispredict bound of ``branch_pattern_fast``. The resume target starts a
  block at an instruction that is not a branch, so an exact repair leaves every
  prediction as it would have been. We first tried resumes after random instructions
  (``+inject_resume=20``), which gave 289 mispredicts after 20,000 instructions. A
  resume after a not-taken branch starts the next block inside its window with one
  more history bit, so the branches behind it are looked up with another history than
  in the trained blocks, and that count does not show an inexact repair.
- ``redirect_fill_meet`` runs ``redirect_fill`` with rename always ready and fails
  with fewer than 20 cycles in which ``redirect_i`` is valid beside
  ``events_o.uc.fill``.
- ``patch_last_entries`` (test ``last_entries``) patches the hot routine in place
  through CAM entry 31 alone and then diverts the hot plain instruction through
  encoding entry 7 alone. Each phase fails when no patched micro-op follows its
  commit, and the stream is checked against the model's image of each generation.
- ``itlb_full_fast`` fails with more than 96 walks over the 20 rounds of
  ``itlb_full``, where a smaller ITLB with LRU replacement would walk every page
  again in every round.
- ``rate_ubtb_chain`` runs the ``rate`` test on ``ubtb_chain``, where a bubble after
  each jump would halve the rate.
- ``target_met_NAME`` passes when its own test ``NAME`` passed and printed at least one
  ``TARGET`` line, none of them missed. It reads that test's log and runs nothing
  itself, and there is one for each ``rate_NAME`` test, ``patch_cost``,
  ``patch_detour_w1`` and ``patch_latency``.

The runs on the current design gave these figures:

.. list-table::
   :header-rows: 1

   * - Test
     - Figures
   * - ``uc_capacity_share``
     - 100.0% from the micro-op cache
   * - ``ic_capacity_hold``
     - 778 reads in all, 1 after the first lap, decode peak 6 in 4,611 cycles
   * - ``miss_burst_in_flight``
     - 8 reads in flight at most, 240 prefetches
   * - ``branch_pattern_repair``
     - 588 resumes, 158 mispredicts in the whole run of 46,838 instructions
   * - ``redirect_fill_meet``
     - 369 of 1,013 redirects in a fill cycle
   * - ``patch_last_entries``
     - routine 0x140 through CAM entry 31, ``0002b023`` through encoding entry 7
   * - ``itlb_full_fast``
     - 48 walks, one for each page
   * - ``rate_ubtb_chain``
     - 7.49 micro-ops per cycle, 99.7% from the micro-op cache
   * - ``target_met_*``
     - targets 1, 3 and 4 met, as in `Measured targets`_

``rate_ubtb_chain`` also shows 103 correct-path jumps delivered without
``pred_taken`` (the ``+max_missed_jumps`` count, which that test does not bound). They
come in the second lap, from windows that the micro-op cache streams before the BTB
has been trained on their jumps, the case of the missed-jump known issue.

Measured targets
----------------

Each figure is measured with rename always ready and printed by ``make test`` as a
``TARGET`` line, with ``met`` or ``MISSED`` against the requirement's figure.

#. Rate: a window of 20,000 cycles that starts at the first micro-op, so that cold
   misses fall inside it. Micro-ops per cycle counts correct-path micro-ops taken by the back end. The
   micro-op cache share is ``events_o.uq.from_uc`` over all micro-ops written to the
   queue. Data-way reads per instruction are ``events_o.ic.data_reads`` over retired
   instructions. Overrides (``events_o.pred.overrides``) and back-end mispredicts per
   1,000 instructions are printed beside them.
#. Redirect latency: from the cycle in which ``redirect_i`` is valid (cycle 0) to the
   cycle in which the first correct-path micro-op is on ``uop_o``, for every mispredict
   and resume redirect with rename ready throughout. Samples are grouped by the first
   micro-op cache lookup after the redirect (``events_o.uc.hit`` or ``miss``, else the
   source of the first queue write) and by the target. The reference model gives the
   target's kind: microcoded when its expansion comes from the ROM, patched when it
   comes from the patch RAM, a straddler when the trace shows a 32-bit instruction at
   halfword 15, and plain otherwise. The worst case of each group is compared with 9
   cycles (hit) or 13 cycles (miss, served by the instruction cache), and every latency
   test fails when a group is over its limit.

   A micro-op cache miss counts as an instruction cache hit only when the target's
   lines were resident. No L2 read of a line that holds a byte of the target's first
   instruction may be issued or in flight from 2 cycles before the redirect to 2 cycles
   after the first micro-op, and no walk may start in that time. The 2 cycles cover the
   fill of a line whose last beat has just arrived. Lines are compared by untranslated
   address, so the programs run in M mode. The samples that break the rule, and those
   with neither a lookup nor a queue write, are counted apart without a limit. A test
   with no sample on a checked path fails. In the ``latency_targets`` tests the lines
   are warmed by a first pass over every target, and each of the eight groups must
   reach 200 samples. A group over its limit also prints how many of its slow samples
   had a P2 override or a pre-decode redirect in between.
#. Patched entry cost: for each instance of the most frequent routine, the cycles from
   the previous instruction's last micro-op to the routine's last micro-op, averaged over
   20 instances without a redirect in between, unpatched, with an in-place patch of the
   entry word and with a one-word detour. The difference must be at most 2 cycles.
#. Patch commit latency: from the cycle of the ``COMMIT`` write to the first micro-op
   with ``from_patch`` set, for an in-place patch of a routine that runs in a loop, at
   most 64 cycles.

The last full run of the test list (``make coverage`` in the CI run, 209 tests, all
passed but ``queue_fill_chain``, which the known issues list) measured:

.. list-table::
   :header-rows: 1

   * - Target
     - Program or case
     - Measured
     - Requirement
     - Status
   * - 1, rate
     - ``loop_alu``, ``loop_hash``, ``loop_matrix``
     - 7.33, 7.29, 6.32 micro-ops per cycle
     - at least 5.5
     - met
   * - 1, micro-op cache share
     - ``loop_alu``, ``loop_hash``, ``loop_matrix``
     - 99.8%, 99.5%, 99.4%
     - at least 85%
     - met
   * - 1, data-way reads per instruction
     - the three loop programs
     - 0.002 to 0.006
     - below 0.2
     - met
   * - 2, micro-op cache hit
     - plain and straddler targets
     - worst 5 to 9 cycles (mean 5.0 to 5.1)
     - at most 9
     - met
   * - 2, micro-op cache hit
     - microcoded targets in ``vector_seg`` and ``patch_midflight``, patched
       targets in ``patch_midflight``
     - worst 9 and 8 cycles (mean 7.4 to 8.6)
     - at most 9
     - met
   * - 2, micro-op cache miss
     - plain targets
     - worst 8 to 12 cycles (mean 8.0 to 8.4, 8 to 30 samples per test)
     - at most 13
     - met
   * - 2, micro-op cache miss
     - microcoded target in ``vector_seg``, patched target in
       ``patch_midflight``, straddler target in ``straddle``
     - worst 13, 11 and 12 cycles (1 to 2 samples each)
     - at most 13
     - met
   * - 3, patched entry
     - routine 0x140, in place and one word added after w0
     - -1.1 and -0.1 cycles more than 3.4
     - at most 2
     - met
   * - 3, patched entry
     - routine 0x040, in place and one word added after w1
     - -0.6 and 0.4 cycles more than 4.6
     - at most 2
     - met
   * - 4, commit to first patched micro-op
     - in-place patch of routine 0x140
     - 26 cycles
     - at most 64
     - met
   * - routine rate, every instance in ceil(n/4) cycles
     - routines 0x040 and 0x140, 50 instances each
     - 0 instances over
     - none
     - met
   * - routine rate after the previous instruction
     - routine 0x040 (7.1 micro-ops), routine 0x140 (4.9 micro-ops)
     - 3.0 and 2.3 cycles
     - 2.5 and 1.5 cycles at 4 per cycle
     - missed
   * - micro-op cache share of two functions in one window
     - ``shared_window`` after 2,000 cycles
     - 100.0%
     - at least 85%
     - met

Overrides and mispredicts ran at 0.0 to 0.2 and 0.2 to 0.4 per 1,000 instructions on the
loop programs. ``make test`` prints the figures of the current design on every run.

Redirect latency by target
~~~~~~~~~~~~~~~~~~~~~~~~~~

The two ``latency_targets`` tests were run alone on the current design, outside a full
run. Each takes about 73,000 cycles. The first pass of ``redirect_targets`` reads 98
target lines from L2, and those samples are left out. Every other mispredict and resume
lands in one of the eight groups below.

.. list-table::
   :header-rows: 1

   * - Path
     - Target
     - Samples
     - Worst
     - Mean
     - Limit
     - Status
   * - micro-op cache hit
     - plain
     - 642
     - 8
     - 6.6
     - 9
     - met
   * - micro-op cache hit
     - microcoded
     - 552
     - 10
     - 8.7
     - 9
     - missed
   * - micro-op cache hit
     - patched
     - 510
     - 10
     - 8.9
     - 9
     - missed
   * - micro-op cache hit
     - straddler
     - 564
     - 5
     - 5.0
     - 9
     - met
   * - instruction cache hit
     - plain
     - 346
     - 11
     - 10.6
     - 13
     - met
   * - instruction cache hit
     - microcoded
     - 402
     - 13
     - 12.5
     - 13
     - met
   * - instruction cache hit
     - patched
     - 339
     - 13
     - 12.7
     - 13
     - met
   * - instruction cache hit
     - straddler
     - 348
     - 14
     - 12.9
     - 13
     - missed

The slow samples have two causes, which the tests print beside the first three slow
samples of each group.

* A P2 override of the first block flushes it, because fetch has already taken it. The
  override comes from the return at the end of the target, whose P0 runs before the
  return stack is restored. On a micro-op cache hit, plain targets then take 8 cycles
  instead of 5, and microcoded and patched targets 10 instead of 7. Later blocks wait
  for their P2 until the first micro-op, so further overrides no longer flush.
* A straddler on an instruction cache hit that runs into the next line takes 14 cycles
  when the way predictor misses on both of its lines, because each lookup replays
  once. One of 348 samples does, and the others take 12 or 13. A straddler whose
  completing window redirects its own block is now the kept head of that redirect,
  so it is no longer dropped (22 to 24 cycles before).

Both tests are in the known failures until the design meets the limits.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 41 deliberate test bugs, one-line RTL
faults that are never part of the product. ``dv/mutants/draw.py`` drew their lines
with ``shuf`` from each unit's RTL outside its assertions, and picked each fault
from a fixed list of operator swaps. The first draw took 6 rows from each of the
five units. A second draw added 2 rows each for the patch unit, the return and
indirect predictor, the direction predictor's tables and history, the miss
registers and the micro-op cache's stream and compaction stages, and one for the
single-instruction decoder, whose file has no control line for the other. It counts a line as control
logic when the line names a valid, ready, state, pointer, pending, flush, stall,
hit, enable, mode, busy, idle, full, empty, kill, alive, count, redirect, commit,
swap, select, grant or request signal, and draws half of each unit's rows from
such lines. Later draws only add rows. A row leaves the table only when its line
is gone or it does not build. A row whose line moved with a later edit follows
it. Rows 25 and 28 name lines of the fill buffer, whose assembly step now builds
its next state in a variable ``next`` instead of ``asm_d``, so their old and new
texts name that variable, with the same fault on the same statement. Rows 17 and 40 follow their lines
after a change of spacing and a line added above. Row 26 left the table, because
the end byte it faulted is now formed in a function that the queue's claim offer
shares, so its line is gone.

``make mutants`` copies the tree once per row, applies the fault, builds the
row's unit test once and runs it. The fault is caught when the test fails,
including by an assertion or the testbench's cycle watchdog. A build failure or a time-out
is not a catch. Two rows are waived, each with its reason in the table. A row
listed in ``dv/mutants/known_survivors.txt`` survives and is reported as known;
any other survivor fails the target. The proofs start first and then the rows of
the units whose models take longest to build (decode, micro-op cache, direction
predictor, sequencer, instruction cache), so that no long job starts late.

A row whose test column reads ``equiv:NAME`` is proved equivalent instead of
tested. ``dv/mutants/equiv.sh`` builds the harness ``dv/mutants/equiv/NAME.sv``
once from the original tree and once from the faulty copy, in two Yosys runs side
by side. When the two netlists are the same text after ``opt``, the fault was
folded away in synthesis and the row is proved without an engine. Otherwise the
script joins the two in a miter that asserts equal outputs for equal inputs, and
proves it with SymbiYosys (ABC signal correspondence, then PDR, which is
unbounded). Every flop starts at zero in both copies and reset is a free input,
so the two share their first state and the inputs can run them for any number of
cycles before a reset. A proof that fails, is undecided or runs past 60 minutes
fails the row.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Harness
     - Why the outputs cannot differ
   * - 21
     - micro-BTB update loop bound ``Entries + 1``
     - ``ubtb``, small size, every input free
     - the two extra passes read match bits past the top, which are unknown, and
       an unknown condition takes no branch
   * - 34
     - reset value of the indirect table's P1 sweep flag cleared
     - ``rasind_env``, small size, driven by ``cfe_nfp`` with the P0 address free
     - P1 moves only after a P0 go, which first loads the flag, so its reset value
       is never read

The harness of row 34 takes the P0 and P1 handshake from the next-fetch
predictor, because with a free ``p1_go_i`` P1 could read the reset value. As a
check that the miter can fail, row 33's fault in the same harness gives a
counterexample (at step 10 in the last run, which PDR does not keep short).

Row 20 (the FTQ's restart flag forced high) is killed by the pred side testbench
in ``unit-dirp``, which requires ``restart_valid_o`` only in a cycle with
``kill_o`` as the FTQ's internal ports say.

Row 22 names the BTB insert of the lowest conditional branch found by
pre-decode, which now passes the branch's length from pre-decode. Its fault
puts back the unknown length, which stores a compressed branch as 32-bit. The
pred side run with slot write-back in ``unit-dirp`` then sees a P2 block end at
such a branch with the wrong length, so the row is killed (``dv/mutants/run.sh``
on a table holding row 22 alone).

The last CI run (``MUTANT_JOBS=8``, on a machine shared with a full-size synthesis
and a layout) killed 37 rows, proved 2 equivalent and waived 2, with no survivor.
``make mutants`` took 17 minutes of the run's 29, ``make formal`` 2 and ``make
coverage`` 8.5. Each unit model was built once
per row.

Coverage
--------

``make coverage`` builds the top-level testbench and every unit testbench again with
Verilator line, branch and user coverage (``--coverage-line --coverage-user``, no
toggle coverage) in ``build/cov``, runs the whole test list there as ``make test``
does, merges the databases with ``verilator_coverage`` into
``build/cov/coverage.dat`` and checks them with ``dv/scripts/cov_report.py``. It
prints the test results, the measured targets and a table with the line and branch
figures of every RTL file, then one ``COVERAGE`` line per figure. The target fails
when a test outside the known failures fails, when the line or the branch figure over
the whole RTL is below 90%, or when a cover point is missed or absent from the
database.

A Verilator line point stands for one block of statements, and a branch point for
one arm of an ``if`` or ``case``. A point counts once however many instances hold
it. Coverage does not change what the design does or the testbench's random draws, so
the build in ``build/cov`` also serves as the test run in CI. The 13 tests that print
targets gave the same 39 ``TARGET`` lines from both builds.

Exclusions
~~~~~~~~~~

``dv/cover/exclusions.txt`` lists every exclusion with its reason. A line names a
file pattern, a line range and the reason. Reachable code is never excluded.

.. list-table::
   :header-rows: 1

   * - Files
     - Lines
     - Reason
   * - every RTL file
     - from the ``// ASSERTIONS`` marker to the end
     - assertion-only code, left out of synthesis
   * - ``cfe_ucode_rom.sv``
     - all
     - generated ROM table, one case arm per ROM row

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties in modules bound into the
design: ``cfe_tb_cover`` into ``cfe_ifu_top`` and ``cfe_tb_cover_apb`` into
``cfe_patch_apb``, which the sequencer unit test also compiles. ``dv/cover/points.txt``
lists the names that the report must find hit.

.. list-table::
   :header-rows: 1

   * - Points
     - Case
   * - ``c_KIND_STATE``
     - each redirect kind (``mispredict``, ``exception``, ``fence_i``, ``sfence``,
       ``resume``) in each pipeline state: ``stream`` and ``build`` (queue delivery
       mode), ``seq`` (sequencer running), ``commit`` (patch commit pending) and
       ``fill`` (a micro-op cache fill entering or in the write pipeline)
   * - ``c_uq_full``, ``c_uq_empty``, ``c_ftq_full``, ``c_ftq_empty``,
       ``c_mshr_all_busy``
     - full and empty queues, every miss register busy
   * - ``c_pslverr_nonsecure``, ``_partial``, ``_read_only``, ``_unmapped``,
       ``_staging``, ``_second_commit``
     - every PSLVERR case of the patch port, each error counted under its first cause
   * - ``c_fault_access``, ``c_fault_page``, ``c_fault_illegal``,
       ``c_fault_access_upper``, ``c_fault_page_upper``
     - every fault kind delivered to rename, on the instruction and on the upper half
       of a straddler
   * - ``c_walk_page_fault``, ``c_walk_access_fault``, ``c_bus_error``
     - page and access faults from the walker, an error beat from the L2
   * - ``c_straddler_itlb_miss``
     - a 32-bit instruction at the end of a page delivered after a walk for the next
       page
   * - ``c_commit_midflight``
     - a ``COMMIT`` write while the sequencer runs a routine
   * - ``c_fence_i_cached``
     - ``fence.i`` after micro-op cache hits
   * - ``c_redirect_fill``
     - a redirect in the cycle of a micro-op cache fill
   * - ``c_back_inval_live``
     - an instruction cache fill that back-invalidates a valid micro-op cache way
   * - ``c_ras_overflow_nested``
     - a return mispredict within 256 cycles of another, once the committed call
       depth has passed the return stack size
   * - ``c_enc_divert_cached``
     - a patched micro-op delivered while an encoding match is active, after micro-op
       cache hits before the swap

Results
~~~~~~~

The last run of ``make coverage``, as ``.ci/run`` runs it, passed 208 of the 209
tests, with ``queue_fill_chain`` failing as listed in the known issues, and gave the
figures below. Coverage builds split Verilator's generated functions
(``--output-split-cfuncs 2000``), because the sequencer unit test otherwise
produces one C++ function that gcc does not compile in reasonable time.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Requirement
     - Status
   * - Lines of the RTL
     - 800 of 815 points, 98.2%
     - 90%
     - met
   * - Branches of the RTL
     - 1,320 of 1,332 points, 99.1%
     - 90%
     - met
   * - Cover points
     - 51 of 51
     - all
     - met

The files below 90% on their own are ``cfe_useq`` (lines, 87.9%) and
``cfe_decode_vec`` (lines, 89.3%).
``commit_redirect_mid`` and ``commit_redirect_mix`` create a mispredict, a fence.i
and an sfence.vma while a patch commit is pending on purpose and fail unless each
kind arrives 8 times with the commit pending. ``back_inval_set_fast`` evicts
instruction cache lines that the micro-op cache holds (five loops 16 KiB apart
share one set), which reaches the back-invalidation of a live way.

Subset checker
~~~~~~~~~~~~~~

``cfe_tb_subset`` is bound into ``cfe_ifu_top`` and runs in every top-level test. It
keeps the tag of every instruction cache line as it is filled, and for every micro-op
cache way the tags that its source lines had when the way was written. Every cycle,
every valid way with a valid source line must find that line valid in the instruction
cache with the same tag. A way that outlives a back-invalidation, or a fill written
after its source line was replaced, fails the assertion ``a_uc_subset_of_ic``.


Patch commit checks
~~~~~~~~~~~~~~~~~~~

``cfe_tb_patch_check`` is bound into ``cfe_ifu_top`` as well. The swap must come in
the cycle after the queue raised its commit boundary, or with a back-end redirect
(``a_swap_at_boundary``), and the boundary must find the sequencer idle
(``a_boundary_drained``). Every micro-op after the first of an instruction must carry
the generation of the one before it (``a_one_generation``), so no routine is delivered
with words from two images.

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``dv/formal`` with SymbiYosys, up to three
at a time (``FORMAL_JOBS``) with the ``uop_cache`` proof, the longest, first, and
prints one ``FORMAL`` line per proof. The target fails when any task of a proof ends in anything but a pass, so a failed assertion, an
unreached cover statement, a time-out or an error all fail it. The logs and
counterexample traces are in ``build/formal``.

Each proof has a harness ``cfe_fv_UNIT`` that instantiates the unit at the small
configuration (``CfeSmallCfg``) or at a smaller one derived from it, leaves its inputs free and constrains them only as
its neighbours do. The properties live in a module ``cfe_UNIT_props`` of their own,
which is bound into the unit by a ``bind`` at the end of its file. The same file is
compiled into the top-level testbench, so every property also runs in every
top-level test at the full configuration. A property is one clocked expression
with ``disable iff`` on reset, which Yosys reads through ``read_slang`` and Verilator
runs as concurrent SVA. The few internal signals a property needs are connected in
that ``bind`` and nowhere else.

The ``uop_queue``, ``ftq`` and ``icache_mshr`` proofs are bounded model checks with
the ``abc bmc3`` engine. A bounded proof shows that no assertion fails in the first N
cycles after reset, for every input sequence that meets the harness constraints. The
``uop_cache`` and ``patch`` proofs run ``abc pdr``, which ends with either a
counterexample or an inductive invariant, so their pass holds for every cycle after
reset. Each proof also has a cover task (``smtbmc``) that must reach named states
within its own depth, so that the constraints are known to leave the interesting
cases open.

Run times are wall-clock times of one ``make formal FORMAL_JOBS=2`` on this machine
under load from other jobs, where the prove and cover tasks of a proof run side by
side. The ``uop_queue`` prove task dominates the target since the queue takes partial
writes, because its environment now holds source groups and its ordering model
follows the lanes written.

.. list-table::
   :header-rows: 1

   * - Proof
     - Properties
     - Depth
     - Cover task reaches
     - Prove, cover
   * - ``uop_queue``
     - ``a_uq_in_order``, ``a_uq_only_visible``, ``a_uq_take_fits``,
       ``a_uq_part_fills``, ``a_uq_no_stall``, ``a_uq_boundary_drained``,
       ``a_uq_nothing_after_stop``
     - 7 cycles
     - rollback under backpressure, early release of a long routine, full queue,
       a partial write
     - 1,195 s, 25 s
   * - ``ftq``
     - ``a_ftq_pointer_order``, ``a_ftq_fetch_in_order``,
       ``a_ftq_resume_from_entry``, ``a_ftq_write_after_entry``
     - 20 cycles
     - held mispredict and resume redirects, full FTQ, a redirect on the
       youngest entry of a full FTQ and its flush
     - 86 s, 3 s
   * - ``icache_mshr``
     - ``a_ic_id_unique``, ``a_ic_id_owned``, ``a_ic_fill_line``,
       ``a_ic_miss_bound``
     - 24 cycles
     - a fill with data, a fill with a bus error, a beat from before a reset
       while an AR on its ID waits
     - 38 s, 39 s
   * - ``uop_cache``
     - ``a_uc_binv_clears``, ``a_uc_no_stale_fill``
     - unbounded
     - a fill write, a fill with two source lines, a back-invalidation that clears a
       way, an assembling fill at the age bound
     - 45 s, 23 s
   * - ``patch``
     - ``a_patch_swap_at_boundary``, ``a_patch_swap_pending``,
       ``a_patch_gen_at_swap``, ``a_seq_no_begin_pending``, ``a_seq_idle_empty``,
       ``a_seq_one_image``, ``a_seq_one_generation``
     - unbounded
     - a swap at a boundary, a swap on a redirect while Q2 holds a group, a patch
       word delivered under a new generation, a pending commit that waits for the
       carry
     - 67 s, 57 s

Micro-op queue
~~~~~~~~~~~~~~

The harness numbers every micro-op written into the queue, modulo 256, from the last
back-end redirect. One number is watched. The proof leaves it free (the script turns
the undriven register into a constant of any value) and simulation draws a new one
after every reset and redirect. When the watched micro-op is handed to rename, it
must sit in the lane that its number gives and carry the contents it was written
with. Because the number is free, this covers every micro-op, so nothing is lost,
duplicated or reordered. A fetch-side flush that finds a routine open and not yet
released takes the count back to the routine's first micro-op, and the routine's
micro-ops must never reach rename. Rename must also see a micro-op in lane 0
whenever a visible one is waiting, and never a micro-op numbered past the first
serializing or fault micro-op since the redirect. A group is numbered only up to
its first such micro-op. The queue raises the commit boundary only while a
commit is pending, the sequencer is idle and no back-end redirect is present, which
the patch proof takes as given.

The proof gives each micro-op a free tag bit and free steering fields (placeholder,
``last``, ``serialize``, fault, FTQ index) and compares only the tag, which is enough
with a free watched number. Simulation compares the whole micro-op. The groups from
the micro-op cache, decode and the sequencer are valid prefixes, and a placeholder only
ends its group.

FTQ
~~~

The commit, train, goal (one past the youngest commit) and write pointers must stay in
that order, with at most ``ftq_entries`` entries between commit and write, and the fetch
pointer must lie between commit and write outside the flush cycle. A back-end redirect
on an entry that the FTQ holds must restart fetch at its target (taken branch, fence,
resume) or right behind the redirecting instruction in the entry's window, computed
from the start address that P1 wrote. The write pointer must then point right behind
that entry. An exception must not restart fetch. At the small configuration
the FTQ is first full at step 11, and a back-end redirect on its youngest entry
is flushed at step 13, so the depth of 20 cycles covers the rewind from a full
FTQ.

The harness keeps the FTQ's neighbours honest, and each constraint is what the core
guarantees:

- P2 names the block that P1 wrote in the cycle before, unless it was killed.
- Only fetched blocks are delivered, with an end byte of 2 to 34.
- A block commits once delivery has moved to a younger block, and commits move
  forward.
- No redirect names a block older than the last commit. A commit never names a
  block younger than a redirect in the same cycle or a pending pre-decode redirect.
- Pre-decode and the micro-op cache redirect only blocks that are neither delivered
  past nor committed, and no younger block is delivered while such a redirect is
  raised or held.

The harness reads the FTQ's commit, fetch, goal and delivery-point registers to state
these constraints. The patch restart and pre-decode redirects are left free but are
not checked for their resume address.

Instruction cache miss registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst goes out on an AXI ID only while no burst on that ID is in flight, and only
for a miss register that is open (the ID is the register index). Every fill must carry
the tag and set of the miss that was allocated, the error flag of its beats, and the
two beats in wrap order. The harness slave holds ``ARREADY`` low for at most one cycle
in a row and returns each beat of a burst within two cycles of the address or the
previous beat, with errors at random. It outlives a reset of the block, answers the
bursts it accepted before the reset, and holds ``ARREADY`` low until they are done. A
cover shows such a beat while an AR on its ID waits. With that slave, every accepted
miss gets its line or its error within 11 cycles of its allocation. The bound is
tight, because 10 cycles fail. Simulation runs the same checks with a bound of 1,024 cycles, because the
L2 model's slow lines take 400 cycles.

Micro-op cache arrays and fill buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness instantiates ``cfe_uc_store``, which holds the tag and data arrays, the
valid bits, the source lines of every way and the fill buffer. The configuration is
cut to four sets of two ways, lines of two slots and groups of two lines, which
leaves a tag array of 700 bits. Nothing reads the data array in the harness, so it
drops out of the model. The harness keeps the front end's epoch, which steps on every
flash and back-invalidation. Fill groups, back-invalidations, flashes, kills and the
age input are free, within these rules:

- a group's lanes are a valid prefix
- source lines lie in four instruction cache sets of two ways, and a group names the
  line of its own window or of the next window (a straddler)
- the epoch of a group lies at most ``age_i`` steps behind the current epoch, unless
  ``age_i`` has reached 16
- a lookup never reads data in a fill write cycle, and reads tags only when the port
  is free

Two properties follow. In the cycle after a back-invalidation, no valid way may name
the invalidated line in either source slot (``a_uc_binv_clears``). A fill must not be
written when a flash or a back-invalidation of one of its lines came after one of its
windows was read, when 16 or more epoch steps have passed since its oldest window was
read, or when it gathered more than two source lines (``a_uc_no_stale_fill``).
Together they give the subset rule of the subset checker at the boundary of the
arrays, with the instruction cache reduced to the back-invalidations it raises.

The check keeps the last 16 epoch steps, each with its flash flag and its
back-invalidated line. A group's read age is the distance from its epoch to the
current one, which is exact as long as ``age_i`` is below 16, and the steps within
that distance decide whether the group was already stale on arrival. Each fill is then
followed through the assembling and write entries by the fill buffer's own append and
hand-over signals, which the ``bind`` connects. Simulation runs the same check with
the real front end behind ``age_i``.

The first run of the proof failed, with a counterexample 5 cycles after reset:

#. A complete one-group fill arrives with epoch 1 while the epoch is 0 and
   ``age_i`` is 15, so its window was read 15 steps before.
#. In the next cycle the fill moves to the write entry and a back-invalidation of
   another line steps the epoch to 1. The window has now seen 16 steps, and its
   epoch matches again.
#. The write entry still held age 15, because the step of the hand-over cycle was
   not added and the entry did not age while it waited. The fill passed the epoch
   check and was written 2 cycles later.

Had one of the 15 earlier steps invalidated the fill's own line, a group from the
replaced line would have become valid. The write entry now takes the step of the
hand-over cycle and ages while it waits, and the proof passes. The unit test
``dir_fill_age`` of ``make unit-uop_cache`` replays the hand-over case in
simulation.

Patch commit
~~~~~~~~~~~~

The harness connects ``cfe_useq`` and ``cfe_patch``, with its APB register file and
CAM, as the top does. APB requests, starts from decode and from the micro-op cache,
redirects, flushes and the queue's ready are free. The patch RAM is cut to four rows
per bank (``patch_words`` of 16), and the row addresses are cut to their low bits,
which leaves the RAM contents as free as at full size. The microcode ROM is the full
table. The queue's commit boundary is a free input, raised only while a commit is
pending, the sequencer is idle and no back-end redirect is present, and the queue
takes no group in a flush or redirect cycle.

The patch unit must swap only in the cycle after the boundary or with a back-end
redirect (``a_patch_swap_at_boundary``), only while a commit is pending
(``a_patch_swap_pending``), and the generation must step exactly in the cycle after a
swap (``a_patch_gen_at_swap``). The sequencer must begin no routine while a commit is
pending (``a_seq_no_begin_pending``), and ``idle_o`` must be low while Q0, Q1, Q2 or
the carry holds work (``a_seq_idle_empty``). The generation must not change after a
cycle in which a stage held work, unless a back-end redirect emptied the stages in
that cycle (``a_seq_one_image``). Every CAM lookup and patch RAM read of a routine
therefore sees the image that was active when the routine began. The micro-ops of a
routine, from the first to the last that leaves the sequencer, must carry one
generation (``a_seq_one_generation``).

The three patch commit checks of the testbench map onto these proofs:

.. list-table::
   :header-rows: 1

   * - Simulation check
     - Proved by
   * - ``a_swap_at_boundary``
     - ``a_patch_swap_at_boundary`` (``patch``)
   * - ``a_boundary_drained``
     - ``a_uq_boundary_drained`` (``uop_queue``, 7 cycles)
   * - ``a_one_generation``
     - ``a_seq_one_generation`` and ``a_seq_one_image`` (``patch``), with the queue
       order of ``a_uq_in_order`` (``uop_queue``, 7 cycles)

Planted faults
~~~~~~~~~~~~~~

Each new property was run against a fault planted in a scratch copy of the RTL. The
micro-op cache faults were planted on top of the write entry fix above, so that the
known counterexample does not hide them.

.. list-table::
   :header-rows: 1

   * - Fault
     - Failing properties
   * - fill buffer write entry skips the epoch compare
     - ``a_uc_no_stale_fill``
   * - back-invalidation compares only the first source line of a way
     - ``a_uc_binv_clears``
   * - patch swap on the boundary itself instead of the cycle after
     - ``a_patch_swap_at_boundary``
   * - patch swap on the registered boundary without a pending commit
     - ``a_patch_swap_pending``
   * - generation steps at the commit write instead of the swap
     - ``a_patch_gen_at_swap``, ``a_seq_one_image``, ``a_seq_one_generation``
   * - routine start not held while a commit is pending
     - ``a_seq_no_begin_pending``, ``a_seq_one_image``
   * - trap routine not held while a commit is pending
     - ``a_seq_no_begin_pending``, ``a_seq_one_image``
   * - sequencer idle ignores the carry
     - ``a_seq_idle_empty``, ``a_seq_one_image``, ``a_seq_one_generation``
   * - queue boundary ignores the sequencer's idle
     - ``a_uq_boundary_drained``

Not proved
~~~~~~~~~~

- The front end's epoch age (``age_q`` in the micro-op cache), which must bound the
  epoch steps since the oldest window in the build path was read, is an assumption
  of the ``uop_cache`` proof. So is the instruction cache stamping each window with
  the epoch of its read. Simulation runs the store's properties with the real front
  end, and the subset checker covers the whole path.
- The lookup side of the micro-op cache (tag compare, streaming, the build path
  drain) has no proof.
- ``a_uq_boundary_drained`` and the queue order are bounded at 7 cycles, so the
  chain behind ``a_one_generation`` is only as deep as the ``uop_queue`` proof.
- The bounded proofs go no deeper than the table. Depths beyond those took more than
  ten minutes on this machine.

Gate-level simulation
---------------------

The netlist under test is the reduced-size wrapper ``cfe_ifu_small`` (``CfeSmallCfg``),
the design that ``make pnr`` lays out. ``make gate-netlist`` runs ``make synth`` with
``TOP=cfe_ifu_small`` into ``build/gate/synth`` and links the glue netlist and the unit
netlists into ``build/gate/cfe_ifu_small.v``. The wrapper holds a single instance of
``cfe_ifu_top``, so the synthesis script maps the units inside that instance, each in a
run of its own, as it does at full size. A negative slack fails ``make synth`` but
leaves the netlists complete, so the link step accepts a run that reached its timing
result and fails on a missing unit netlist. Neither the netlist nor any cell model is
committed. The timing step of the run behind the results below reports no failing
path at 3,125 ps and the slow corner.

.. list-table:: Netlist of the reduced-size wrapper
   :header-rows: 1

   * - Standard cells
     - Flops with reset (``DFFASRHQNx1``)
     - Flops without reset (``DFFHQx4``)
     - Latches
     - Macros
   * - 531,410
     - 5,687
     - 68,927
     - 1 (clock gate)
     - 36

Both checks read the platform's Verilog models of the RVT cells (the top-level test
only the combinational ones, see below) and its ``empty.v`` from ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, and the behavioural
macro models from ``rtl/common``. Neither check annotates delays, so they test the
function of the netlist, not its timing.

Top-level test
~~~~~~~~~~~~~~

``make gate-test`` runs one top-level test (``GATE_TEST``, ``smoke`` by default) once
per unit, each time with the netlist of that unit in place of its RTL and the rest of
``cfe_ifu_small`` in RTL. The decoder run also takes the netlist of its clock gate, so
eleven runs cover the twelve unit netlists. A unit with a laid-out netlist
(``<unit>/base/6_final.v`` under one of the folders in ``GATE_PNR_DIRS``) runs that
netlist, and every other unit runs its synthesis netlist from ``build/gate/units``.
Every unit runs before the verdict, and the summary gives each unit's result, netlist,
cycle count and build and run times.

The same target also builds the testbench with no unit swapped (the build named
``rtl``). That run must pass, and its cycle count is printed beside the count of each
unit, which should be the same because the netlist of a unit keeps the cycle timing of
its RTL.

``GATE_UNITS`` narrows the run to some units by module name, for example
``make gate-test GATE_UNITS="cfe_ftq cfe_dirp"``, and ``GATE_JOBS`` sets how many
unit builds run at once (one by default), the largest netlists first. A unit netlist
is copied into ``build/gate/units`` only when synthesis changed its text, and a unit
build depends on a checksum of its own netlist and of the testbench sources but not
on the RTL of the other units. A second run after an RTL change therefore builds and
runs again only the units whose netlist changed, and keeps the passed result of the
others, marked ``kept`` in the summary. This relies on synthesis giving the same text
for the same unit, which held in every run we compared, also from a copy of the build
folder in another tree. Synthesis itself always maps the whole wrapper again, because
``make gate-xstart`` needs a netlist of one design. A failed result always runs again.
To run every unit afresh, remove ``build/gate/top``.

The netlist, the builds and the results depend on checksum files in
``build/gate/stamps`` rather than on the times of the sources, so a build folder
copied into another tree (``cp -a``) is judged by the content of that tree's files.
A checksum file is written again only when its text changes. One side effect is that
``make -n`` lists every build as out of date, because it cannot tell whether a
checksum file would change.

The test takes the arguments and seed of the RTL test of the same name. Under
``CFE_GATE`` the testbench instantiates ``cfe_ifu_small`` and takes its sizes from
``CfeSmallCfg``. The bus models, the back-end model and the reference model are the
same as at RTL. The bound checkers that read RTL signals inside a unit (cover points,
subset checker, patch commit checks and the property modules of the FTQ, micro-op
queue, sequencer and miss handler) are left out. The patch unit's property module
reads only ports, so it stays bound to the patch netlist, and the property module of
the micro-op cache store has no instance to bind to once the micro-op cache is a
netlist. The assertions of the RTL units stay in, so each run also checks the netlist
unit against the handshakes of its RTL neighbours.

A single Verilator build of the whole netlist ran out of memory on this machine, while
a build with one unit netlist needs little more than the RTL build. The C++ is
compiled without optimization, which takes a fifth of the time. The Verilator run
grows faster than the netlist, because its module inlining step counts the instances
of a cell type once for every instance of that type (``perf`` on the Verilator process).
The instruction cache build took 16 minutes of Verilator time, almost all of it in
that step, and the micro-op cache netlist has 1.6 times as many such counts. With
inlining turned off (``-fno-inline``) the time moved to the scope step instead.

The Verilator builds do not use the platform's models of the flops, latches and clock
gates. Those models build every cell from a table primitive, and Verilator 5.052 runs
these primitives as blocking updates on the clock edge, so whether another flop or a
macro model sees the old or the new value of a netlist flop depends on the order of
evaluation. In the generated code of a pre-decode build, the primitive flops were
updated before the ``always_ff`` processes of the RTL sampled them.
``dv/gate/cfe_gate_seq_cells.sv`` models every sequential cell of the platform file
with the same ports and function, with nonblocking updates and no timing checks.
``make gate-xstart`` keeps the platform models, because Icarus evaluates the tables
event by event and the check depends on their X handling.

Reset from X
~~~~~~~~~~~~

``make gate-xstart`` runs ``dv/gate/cfe_gate_xstart.sv`` on the linked netlist in Icarus
Verilog (``-g2012 -gno-specify``). Every flop, latch and macro word starts at X. Reset
is asserted for 8 cycles, and every input other than the clock and reset is X for the
first half of them and idle after that (rename ready, no redirect, no commit, no APB
access, boot address ``0x8000_0000``). A small AXI responder answers each read with
NOPs after 6 cycles. The check reads these outputs at the end of reset and in each of
the next 200 cycles, and any X or Z bit fails it:

* ``uop_o.valid``
* ``axi_req_o.ar_valid`` and ``axi_req_o.r_ready``
* ``ptw_req_o.req_valid``
* ``apb_resp_o.pready`` and ``apb_resp_o.pslverr``
* every bit of ``events_o``

Icarus cannot read the package, so the make fragment passes the port widths from the
netlist and the AXI field widths from the package as parameters. The Icarus compile of
the whole netlist took 5.2 GB at its peak.

Results
~~~~~~~

The results below were taken on netlists of the current RTL, from one synthesis
of the wrapper (554,222 cells, worst slack +154.2 ps). Every unit ran its own
netlist of that synthesis.

.. list-table::
   :header-rows: 1

   * - Target
     - Stimulus
     - Result
     - Cycles
   * - ``make gate-xstart``
     - 8 reset cycles, 200 checked after reset
     - pass, no unknown control output, micro-ops out in 4 of the 200 cycles
     - 208
   * - ``make gate-xstart`` without reset (a copy of the testbench with ``rst_n``
       held high, run once by hand on an earlier netlist)
     - reset never asserted
     - fail as expected, 1,005 unknown outputs
     - 208
   * - ``make gate-test``
     - ``smoke``, ``loop_alu``, seed 1, 20,000 instructions, once per unit
     - pass in all eleven runs, with 20,001 instructions (table below)
     - 3,430 in every run

The RTL of ``cfe_ifu_small`` (the build named ``rtl``) passes the same test in
3,430 cycles with 20,003 micro-ops, 20,001 instructions, 8 mispredicts and 11
redirects, so only the reduced-size count is the reference for the netlists. A
unit run that passes with the same count of cycles, micro-ops, mispredicts and
redirects as the reference has the cycle timing of its RTL, and every unit run
below does.

A laid-out netlist of an earlier FTQ passed the same test, in a build with
``GATE_PNR_DIRS`` pointing at the layout results. Every run below takes the
synthesis netlist.

The build times below are wall-clock times on a shared machine beside a CI run
and layouts, one build at a time (``GATE_JOBS=1``), and are only a guide
for planning a run. Synthesis of the wrapper with ``SYNTH_JOBS=2`` took 7
minutes, and each test run took 3 to 5 seconds after its build.

.. list-table:: ``make gate-test``, one run per unit synthesis netlist
   :header-rows: 1

   * - Unit
     - Cells
     - Result
     - Cycles
     - Build (minutes)
   * - Patch unit (``cfe_patch``)
     - 13,427
     - pass
     - 3,430
     - 2
   * - Sequencer (``cfe_useq``)
     - 17,892
     - pass
     - 3,430
     - 1
   * - Decoder and its clock gate (``cfe_decode``)
     - 42,102 and 3
     - pass
     - 3,430
     - 2
   * - Pre-decode (``cfe_predecode``)
     - 22,743
     - pass
     - 3,430
     - 1
   * - Instruction cache (``cfe_icache``)
     - 119,453
     - pass
     - 3,430
     - 6
   * - Micro-op queue (``cfe_uop_queue``)
     - 65,957
     - pass
     - 3,430
     - 3
   * - Micro-op cache (``cfe_uop_cache``)
     - 105,295
     - pass
     - 3,430
     - 3
   * - Return stack and indirect predictor (``cfe_rasind``)
     - 28,160
     - pass
     - 3,430
     - 2
   * - Direction predictor (``cfe_dirp``)
     - 81,296
     - pass
     - 3,430
     - 3
   * - Next fetch predictor (``cfe_nfp``)
     - 36,386
     - pass
     - 3,430
     - 1
   * - FTQ (``cfe_ftq``)
     - 21,414
     - pass
     - 3,430
     - 1

Library build failure
~~~~~~~~~~~~~~~~~~~~~

The first version of ``make gate-test`` Verilated every unit netlist with the
platform's cell models into a library of its own (``--lib-create``) and linked the
eleven libraries into one testbench build. That build delivered the wrong-path
instruction at ``0x8000004a`` behind the ``jal`` at ``0x80000046`` in cycle 139 of
``smoke``. We traced it on the netlists and libraries of that run, with the RTL they
were synthesized from and the current testbench. That RTL passes ``smoke`` at the
reduced size in 3,410 cycles.

.. list-table:: Trace of the library build failure, rest of the design in RTL
   :header-rows: 1

   * - Netlist in the build
     - Cell models
     - Result
   * - all eleven libraries, glue logic and clock gate netlist
     - platform
     - fail in cycle 139, ``0x8000004a`` delivered
   * - all eleven libraries, glue logic and clock gate netlist
     - platform in the libraries, nonblocking in the glue
     - fail in cycle 139, ``0x8000004a`` delivered
   * - pre-decode and decode libraries
     - platform
     - fail in cycle 131, ``0x8000004a`` delivered
   * - FTQ and pre-decode libraries
     - platform
     - fail in cycle 139, ``0x8000004a`` delivered
   * - pre-decode library
     - platform
     - fail in cycle 131, ``0x8000004a`` delivered
   * - pre-decode netlist
     - nonblocking
     - pass, 3,410 cycles
   * - next fetch predictor library
     - platform
     - pass, 3,410 cycles
   * - next fetch predictor netlist
     - nonblocking
     - pass, 3,410 cycles
   * - micro-op cache library
     - platform
     - pass, 3,410 cycles

The failure follows the pre-decode netlist alone, without the decoder and its gated
clock, and only while its flops are the platform's table primitives. With the
nonblocking models the same netlist runs cycle for cycle like the RTL. The netlist and
the RTL therefore agree, and the miss came from the way Verilator evaluates the
platform models: their flops update with blocking assignments at the clock edge, so
the result depends on the order in which the flops of the edge are evaluated. We did
not trace which pre-decode flop took its value early. No RTL change was made for it.

Not run
~~~~~~~

* A gate-level test other than ``smoke``, and the full-size netlist.
* A timing-annotated simulation.
* The top-level test with every unit netlist in one build, which ran out of memory
  here. The runs above check each netlist against RTL neighbours, not against the
  netlists of the other units.
* The gate-level test on the laid-out netlists other than the FTQ's, which were not
  finished when these results were taken.
* The gate-level runs on changes made after the results above. A run on a later
  tree needs a new synthesis, and then builds again only the units whose netlist
  changed (``GATE_UNITS``).
