Patch registers
===============

The patch unit (``cfe_patch``) is an APB4 slave on the security controller's
port, synchronous to ``clk_i``. Registers are 32 bits wide at word-aligned byte
offsets within a 4 KiB window (``paddr[11:0]``). The C view is
``include/cfe_patch_regs.h``.

Software builds a patch in the staging image (patch RAM words, CAM entries and
encoding-match entries) and then writes ``COMMIT``. The hardware swaps the
staging and active images at the next safe point and steps the generation. The
microcode note describes how the active image is used.

Transfers
---------

* ``pready`` is low while ``rst_ni`` is low and high from the first clock edge
  after reset. Every access then completes in its first access-phase cycle,
  with no wait states. A transfer whose setup phase is in the first cycle after
  reset is served normally.
* A write takes effect at the end of its access phase. A read returns the
  register value at the access phase.
* ``prdata`` is 0 for a write and for any access with ``pslverr``.

Errors
------

These accesses complete with ``pslverr`` set and change nothing:

.. list-table::
   :header-rows: 1

   * - Case
     - Condition
   * - non-secure access
     - ``pprot[1]`` set, read or write
   * - partial write
     - write with ``pstrb`` other than ``4'b1111``
   * - unmapped offset
     - an offset not in the map below, including ``paddr[1:0]`` not 0
   * - write to a read-only register
     - write to ``ID`` or ``STATUS``
   * - staging write during a commit
     - write to any register other than ``COMMIT`` while ``STATUS.PENDING`` is set
   * - second commit
     - write to ``COMMIT`` with bit 0 set while ``STATUS.PENDING`` is set

The checks are made in this order, but every case has the same outcome.
Reads need only a secure access to a mapped offset, and a read during a
commit is served normally.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0x000
     - ``ID``
     - RO
     - 0xCFE1_0001
   * - 0x004
     - ``STATUS``
     - RO
     - 0x0000_0000
   * - 0x008
     - ``COMMIT``
     - WO
     - 0x0000_0000
   * - 0x010
     - ``RAM_ADDR``
     - RW
     - 0x0000_0000
   * - 0x014
     - ``RAM_DATA_LO``
     - RW
     - 0x0000_0000
   * - 0x018
     - ``RAM_DATA_HI``
     - RW
     - 0x0000_0000
   * - 0x100 + 8i, i = 0 to 31
     - ``CAM_ADDR[i]``
     - RW
     - 0x0000_0000
   * - 0x104 + 8i, i = 0 to 31
     - ``CAM_MAP[i]``
     - RW
     - 0x0000_0000
   * - 0x200 + 16i, i = 0 to 7
     - ``ENC_VALUE[i]``
     - RW
     - 0x0000_0000
   * - 0x204 + 16i, i = 0 to 7
     - ``ENC_MASK[i]``
     - RW
     - 0x0000_0000
   * - 0x208 + 16i, i = 0 to 7
     - ``ENC_ENTRY[i]``
     - RW
     - 0x0000_0000

Every other offset is unmapped, including 0x00C, 0x01C to 0x0FC, 0x20C + 16i
and everything from 0x280 up.

Fields
------

Bits not listed read as 0 and are ignored on write.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Access
     - Meaning
   * - ``ID``
     - 31:0
     - ``ID``
     - RO
     - 0xCFE1_0001
   * - ``STATUS``
     - 0
     - ``PENDING``
     - RO
     - a commit is requested and the swap has not happened yet
   * - ``STATUS``
     - 15:8
     - ``GEN``
     - RO
     - active generation, steps by 1 (wrapping) at each swap
   * - ``COMMIT``
     - 0
     - ``GO``
     - WO
     - writing 1 requests a commit, writing 0 has no effect. Reads return 0.
   * - ``RAM_ADDR``
     - 8:0
     - ``INDEX``
     - RW
     - staging patch RAM word index, 0 to 511
   * - ``RAM_DATA_LO``
     - 31:0
     - ``DATA``
     - RW
     - write: low half of the next RAM word. Read: low half of staging RAM word
       ``INDEX``.
   * - ``RAM_DATA_HI``
     - 31:0
     - ``DATA``
     - RW
     - write: stores ``{RAM_DATA_HI, RAM_DATA_LO}`` (the value last written to
       ``RAM_DATA_LO``) into staging RAM word ``INDEX`` and increments
       ``INDEX`` modulo 512. Read: high half of staging RAM word ``INDEX``.
   * - ``CAM_ADDR[i]``
     - 31
     - ``VALID``
     - RW
     - entry takes part in the match
   * - ``CAM_ADDR[i]``
     - 30
     - ``DETOUR``
     - RW
     - the entry describes a detour (fetch hint)
   * - ``CAM_ADDR[i]``
     - 29:28
     - ``LENGTH``
     - RW
     - number of detour words minus 1 (1 to 4 words)
   * - ``CAM_ADDR[i]``
     - 27:16
     - ``RETURN``
     - RW
     - address fetched after the detour words
   * - ``CAM_ADDR[i]``
     - 11:0
     - ``ADDR``
     - RW
     - microcode address
   * - ``CAM_MAP[i]``
     - 24:16
     - ``TARGET``
     - RW
     - patch RAM word index. Bits 17:16 always read as ``ADDR[1:0]`` of the
       same entry and writes to them are ignored, so a target stays in the bank
       of its address.
   * - ``CAM_MAP[i]``
     - 11:0
     - ``MASK``
     - RW
     - address bits ignored in the match
   * - ``ENC_VALUE[i]``
     - 31:0
     - ``VALUE``
     - RW
     - instruction bits to match
   * - ``ENC_MASK[i]``
     - 31:0
     - ``MASK``
     - RW
     - instruction bits that take part in the match
   * - ``ENC_ENTRY[i]``
     - 31
     - ``VALID``
     - RW
     - entry takes part in the match
   * - ``ENC_ENTRY[i]``
     - 11:0
     - ``ENTRY``
     - RW
     - microcode entry address for a matching instruction

The ``RAM_DATA_LO`` write value is kept in a holding register that is not
readable. Reads of the CAM and encoding-match registers return the staging
copy. The active copies and the active RAM bank are not readable. The RAM is
read in the setup phase, so a ``RAM_DATA_LO`` or ``RAM_DATA_HI`` read whose
setup phase falls in the cycle of a swap returns the word of the bank that
became active.

Commit
------

1. Software writes the staging RAM words (``RAM_ADDR`` once, then ``LO``,
   ``HI`` pairs), the CAM entries and the encoding-match entries.
2. Software writes 1 to ``COMMIT``. The write completes at once and sets
   ``PENDING``. The sequencer starts no new routine from then on.
3. When the sequencer is idle and no routine is partly delivered, the micro-op
   queue signals the boundary, and in the next cycle the images swap, ``GEN``
   steps and ``PENDING`` clears (``patch_swap_o`` is high in that cycle). A
   back-end redirect while ``PENDING`` is set swaps in the redirect's own cycle
   instead. A routine that the micro-op queue holds in part must first be taken
   by rename, so ``PENDING`` stays set while rename holds it.
4. Software polls ``STATUS`` until ``PENDING`` is clear.

After the swap the staging image holds the previous active image, so the next
patch must rewrite every staging register and every RAM word it relies on. The
staging image is all zero (every entry invalid) after reset, and the active
image is empty, so the ROM is in use. RAM contents are not reset, but no
address reaches the patch RAM until a CAM or encoding-match entry points to
it.

Events
------

The sequencer counts a patch hit in every cycle in which a word it fetches
hits the CAM, and a swap in the cycle the images swap (``events_o`` shows it a
cycle later).
