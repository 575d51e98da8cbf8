Decode table
============

This table defines how every RV64GCV instruction (RV64IMAFDC, Zicsr, Zifencei
and V 1.0) becomes micro-ops (``cfe_uop_t``). The reference model expands
committed instructions with it, so every value that a delivered micro-op
carries is given here. Bit fields use the names of the RISC-V unprivileged
specification (``inst[11:7]`` is ``rd``, ``inst[19:15]`` is ``rs1``,
``inst[24:20]`` is ``rs2``, ``inst[31:27]`` is ``rs3``).

Decode works on the 32-bit form. A compressed instruction is first expanded
to its 32-bit form (see `Compressed expansion`_), then the encoding match, the
table below, cracking and fusion are applied exactly as for a 32-bit
instruction.

Common fields
-------------

Every micro-op of an instruction carries the fields below. For a fused pair
they come from the second instruction of the pair.

=============== ==============================================================
Field           Value
=============== ==============================================================
``pc``          address of the instruction's first byte
``rvc``         1 when the instruction was 16 bits long
``ftq_idx``     FTQ entry of the block that holds the instruction
``slot``        ``pc[4:1]``, the halfword of the instruction's start
``first``       1 on the instruction's first micro-op
``last``        1 on the instruction's last micro-op
``fused``       1 on a fused micro-op, else 0
``from_rom``    0
``from_patch``  0
``serialize``   0
``pred_taken``  1 only on the ``UnitBranch`` micro-op of the instruction that
                ends a predicted-taken block
``pred_target`` the block's predicted target where ``pred_taken`` is 1, else 0
``fault``       ``FaultNone`` unless given otherwise below
``fault_upper`` 1 only on a fetch-fault micro-op whose fault came from the
                second half of a straddling instruction
``gen``         ``gen_i`` in the cycle the instruction passes decode 1
=============== ==============================================================

A single micro-op has ``first = last = 1``. A cracked instruction has
``first = 1, last = 0`` on its first micro-op and ``first = 0, last = 1`` on
its second.

Operand conventions
-------------------

* A register operand is ``{cls, idx}``. Architectural registers use index
  0 to 31. ``x0`` is written as ``RegInt`` index 0. An unused operand is
  ``RegNone`` index 0.
* ``use_imm`` is 1 exactly when the row below gives an immediate. Where no
  immediate is given, ``imm`` is 0. Where no aux value is given, ``aux`` is 0.
* Immediates are 32 bits. The usual RISC-V immediates are used:

  ======= =====================================================================
  Name    Value (``sext`` sign-extends to 32 bits)
  ======= =====================================================================
  I-imm   ``sext(inst[31:20])``
  S-imm   ``sext({inst[31:25], inst[11:7]})``
  B-imm   ``sext({inst[31], inst[7], inst[30:25], inst[11:8], 1'b0})``
  U-imm   ``{inst[31:12], 12'b0}``
  J-imm   ``sext({inst[31], inst[19:12], inst[20], inst[30:21], 1'b0})``
  shamt   ``inst[25:20]`` zero-extended (``inst[24:20]`` for the W forms)
  uimm    ``inst[19:15]`` zero-extended (CSR immediate forms)
  simm5   ``sext(inst[19:15])`` (vector immediate forms)
  ======= =====================================================================

* A 32-bit immediate is sign-extended to 64 bits by its user.

Scalar integer
--------------

``UnitAlu`` operations. Immediate forms (OP-IMM, OP-IMM-32) use the same
operation as the register form with ``rs2 = RegNone``, ``use_imm = 1`` and
``imm`` as shown.

==== ========== ==============================================================
Op   Name       Instructions
==== ========== ==============================================================
0x00 ADD        ``add``; ``addi`` (I-imm)
0x01 SUB        ``sub``
0x02 SLL        ``sll``; ``slli`` (shamt)
0x04 SLT        ``slt``; ``slti`` (I-imm)
0x06 SLTU       ``sltu``; ``sltiu`` (I-imm)
0x08 XOR        ``xor``; ``xori`` (I-imm)
0x0A SRL        ``srl``; ``srli`` (shamt)
0x0B SRA        ``sra``; ``srai`` (shamt)
0x0C OR         ``or``; ``ori`` (I-imm)
0x0E AND        ``and``; ``andi`` (I-imm)
0x10 ADDW       ``addw``; ``addiw`` (I-imm)
0x11 SUBW       ``subw``
0x12 SLLW       ``sllw``; ``slliw`` (shamt)
0x1A SRLW       ``srlw``; ``srliw`` (shamt)
0x1B SRAW       ``sraw``; ``sraiw`` (shamt)
0x20 AUIPC      ``auipc``: ``rd = pc + imm``, U-imm, ``rs1 = RegNone``
0x21 LUI        ``lui``: ``rd = imm``, U-imm, ``rs1 = RegNone``
0x22 LINK       second micro-op of a cracked jump: ``rd = pc + imm``, ``imm``
                is the instruction length (2 or 4)
0x30 FUSE_LI    fused ``lui`` + ``addi``
0x31 FUSE_LIW   fused ``lui`` + ``addiw``
0x32 FUSE_AUIPC fused ``auipc`` + ``addi``
0x33 FUSE_ZEXT  fused ``slli`` + ``srli``
==== ========== ==============================================================

The register-register rows use ``rd``, ``rs1``, ``rs2`` of class ``RegInt``.
The immediate rows use ``rd`` and ``rs1``. Note that the operation value is
``{W, funct3, inst[30]}`` for every row from 0x00 to 0x1B.

``UnitMul`` and ``UnitDiv`` take ``rd``, ``rs1``, ``rs2`` (``RegInt``). The
operation value is ``{W, funct3}``.

==== ======== ====================================================
Op   Unit     Instructions
==== ======== ====================================================
0x00 Mul      ``mul``
0x01 Mul      ``mulh``
0x02 Mul      ``mulhsu``
0x03 Mul      ``mulhu``
0x10 Mul      ``mulw``
0x04 Div      ``div``
0x05 Div      ``divu``
0x06 Div      ``rem``
0x07 Div      ``remu``
0x14 Div      ``divw``
0x15 Div      ``divuw``
0x16 Div      ``remw``
0x17 Div      ``remuw``
==== ======== ====================================================

Control transfers
-----------------

``UnitBranch`` operations. A branch micro-op never writes a register
(``rd = RegNone``). A jump with ``rd`` other than ``x0`` is cracked (see
`Cracks`_).

==== ========== =============================================================
Op   Name       Operands
==== ========== =============================================================
0x00 BEQ        ``rs1``, ``rs2``, B-imm
0x01 BNE        ``rs1``, ``rs2``, B-imm
0x04 BLT        ``rs1``, ``rs2``, B-imm
0x05 BGE        ``rs1``, ``rs2``, B-imm
0x06 BLTU       ``rs1``, ``rs2``, B-imm
0x07 BGEU       ``rs1``, ``rs2``, B-imm
0x08 JAL        J-imm (target ``pc + imm``)
0x09 JALR       ``rs1``, I-imm (target ``(rs1 + imm) & ~1``)
0x0A FUSE_CALL  fused ``auipc`` + ``jalr``
==== ========== =============================================================

Loads and stores
----------------

``UnitLoad`` micro-ops take ``rd``, ``rs1`` (``RegInt``) and I-imm. A store is
always cracked into an address micro-op and a data micro-op (see `Cracks`_).
The operation value is ``funct3`` for integer accesses and ``0x10 | funct3``
for floating-point accesses, and ``0x80`` is added on the store data
micro-op. Loads and stores, integer and floating point, have ``aux = 0``.

==== ======= =========================== ==================================
Op   Unit    Load                        Store (address / data)
==== ======= =========================== ==================================
0x00 Load    ``lb``                      ``sb``: 0x00 / 0x80
0x01 Load    ``lh``                      ``sh``: 0x01 / 0x81
0x02 Load    ``lw``                      ``sw``: 0x02 / 0x82
0x03 Load    ``ld``                      ``sd``: 0x03 / 0x83
0x04 Load    ``lbu``
0x05 Load    ``lhu``
0x06 Load    ``lwu``
0x12 Load    ``flw`` (``rd`` is RegFp)   ``fsw``: 0x12 / 0x92
0x13 Load    ``fld`` (``rd`` is RegFp)   ``fsd``: 0x13 / 0x93
==== ======= =========================== ==================================

Atomics
-------

``UnitAmo`` micro-ops take ``rd``, ``rs1`` and ``rs2`` (``RegInt``; ``rs2`` is
``RegNone`` for ``lr``). The operation value is ``{D, funct5}`` where D is 1
for the doubleword forms (``funct3 = 011``), so ``lr.d`` is 0x22. ``aux[0]``
is ``rl`` (``inst[25]``) and ``aux[1]`` is ``aq`` (``inst[26]``).

====== ========== ====== ========== ====== ==========
funct5 Name       funct5 Name       funct5 Name
====== ========== ====== ========== ====== ==========
0x00   amoadd     0x04   amoxor     0x10   amomin
0x01   amoswap    0x08   amoor      0x14   amomax
0x02   lr         0x0C   amoand     0x18   amominu
0x03   sc                           0x1C   amomaxu
====== ========== ====== ========== ====== ==========

Floating point
--------------

``UnitFpu`` takes every F and D instruction except division and square root,
which go to ``UnitFdiv``. The operation value is ``{D, code}`` where D
(``op[7]``) is 1 when ``fmt`` (``inst[26:25]``) is 01. ``aux[2:0]`` is
``funct3`` (``inst[14:12]``, the rounding mode where there is one) on every
floating-point micro-op. Rounding-mode values are not checked by decode.

====== ============= ====================================== ==================
Code   Name          Instructions                           Operands
====== ============= ====================================== ==================
0x00   FMADD         ``fmadd.s/d``                          fd, fs1, fs2, fs3
0x01   FMSUB         ``fmsub.s/d``                          fd, fs1, fs2, fs3
0x02   FNMSUB        ``fnmsub.s/d``                         fd, fs1, fs2, fs3
0x03   FNMADD        ``fnmadd.s/d``                         fd, fs1, fs2, fs3
0x04   FADD          ``fadd.s/d``                           fd, fs1, fs2
0x05   FSUB          ``fsub.s/d``                           fd, fs1, fs2
0x06   FMUL          ``fmul.s/d``                           fd, fs1, fs2
0x08   FSGNJ         ``fsgnj.s/d``                          fd, fs1, fs2
0x09   FSGNJN        ``fsgnjn.s/d``                         fd, fs1, fs2
0x0A   FSGNJX        ``fsgnjx.s/d``                         fd, fs1, fs2
0x0B   FMIN          ``fmin.s/d``                           fd, fs1, fs2
0x0C   FMAX          ``fmax.s/d``                           fd, fs1, fs2
0x0D   FCVT_FF       ``fcvt.s.d`` (D=0), ``fcvt.d.s`` (D=1) fd, fs1
0x0E   FEQ           ``feq.s/d``                            xd, fs1, fs2
0x0F   FLT           ``flt.s/d``                            xd, fs1, fs2
0x10   FLE           ``fle.s/d``                            xd, fs1, fs2
0x11   FCLASS        ``fclass.s/d``                         xd, fs1
0x12   FMV_XF        ``fmv.x.w``, ``fmv.x.d``               xd, fs1
0x14   FCVT_W        ``fcvt.w.s/d``                         xd, fs1
0x15   FCVT_WU       ``fcvt.wu.s/d``                        xd, fs1
0x16   FCVT_L        ``fcvt.l.s/d``                         xd, fs1
0x17   FCVT_LU       ``fcvt.lu.s/d``                        xd, fs1
0x18   FCVT_FW       ``fcvt.s/d.w``                         fd, xs1
0x19   FCVT_FWU      ``fcvt.s/d.wu``                        fd, xs1
0x1A   FCVT_FL       ``fcvt.s/d.l``                         fd, xs1
0x1B   FCVT_FLU      ``fcvt.s/d.lu``                        fd, xs1
0x1C   FMV_FX        ``fmv.w.x``, ``fmv.d.x``               fd, xs1
====== ============= ====================================== ==================

``UnitFdiv``: code 0x00 FDIV (``fdiv.s/d``: fd, fs1, fs2) and code 0x01
FSQRT (``fsqrt.s/d``: fd, fs1).

In the operand column ``fd``/``fsN`` are ``RegFp`` and ``xd``/``xsN`` are
``RegInt``, taken from ``rd``, ``rs1``, ``rs2``, ``rs3``.

The legal OP-FP encodings (``inst[6:0] = 1010011``, ``fmt`` 00 or 01) are:

============== =============================================================
``funct5``     Condition
============== =============================================================
00000 to 00011 any ``rs2`` and ``funct3`` (FADD, FSUB, FMUL, FDIV)
01011          ``rs2 = 0`` (FSQRT)
00100          ``funct3`` 0, 1, 2 (FSGNJ, FSGNJN, FSGNJX)
00101          ``funct3`` 0, 1 (FMIN, FMAX)
01000          ``fmt = 00, rs2 = 00001`` or ``fmt = 01, rs2 = 00000``
10100          ``funct3`` 2, 1, 0 (FEQ, FLT, FLE)
11100          ``rs2 = 0``, ``funct3`` 0 (FMV_XF) or 1 (FCLASS)
11000          ``rs2`` 0 to 3 (FCVT_W, FCVT_WU, FCVT_L, FCVT_LU)
11010          ``rs2`` 0 to 3 (FCVT_FW, FCVT_FWU, FCVT_FL, FCVT_FLU)
11110          ``rs2 = 0, funct3 = 0`` (FMV_FX)
============== =============================================================

The fused multiply-add opcodes are legal for ``fmt`` 00 and 01.

CSR and system
--------------

``UnitCsr`` operation value is ``funct3``: 1 ``csrrw``, 2 ``csrrs``,
3 ``csrrc``, 5 ``csrrwi``, 6 ``csrrsi``, 7 ``csrrci``. ``rd`` is ``RegInt``.
The register forms take ``rs1`` (``RegInt``). The immediate forms take
``rs1 = RegNone``, ``use_imm = 1`` and ``imm`` = uimm. ``aux[11:0]`` is the
CSR address (``inst[31:20]``). Decode does not check that a CSR exists or that
the privilege allows it. Serializing CSR writes are microcoded (see
`Microcoded instructions`_).

``UnitSystem`` operations, no operands: 0x00 ``ecall`` (0x00000073), 0x01
``ebreak`` (0x00100073), 0x02 ``wfi`` (0x10500073). Every other encoding with
``opcode = 1110011`` and ``funct3 = 000`` is illegal unless it is ``mret``,
``sret`` or ``sfence.vma``. ``funct3 = 100`` is illegal.

Vector
------

Every vector micro-op (``UnitVec``, ``UnitVload``, ``UnitVstore``) has the
same ``aux`` layout:

=========== ==============================================================
aux bits    Contents
=========== ==============================================================
``[2:0]``   ``inst[14:12]`` (``funct3`` for OP-V, width for memory)
``[3]``     ``inst[25]`` (``vm``)
``[8:4]``   ``inst[19:15]`` (``vs1``, ``rs1`` or the immediate field)
``[13:9]``  ``inst[24:20]`` (``vs2``, ``rs2`` or ``lumop``/``sumop``)
``[15:14]`` 0
=========== ==============================================================

**Arithmetic** (``opcode = 1010111``). ``UnitVec``, operation value
``{category, funct6}`` where the category is 0 for OPIVV/OPIVX/OPIVI
(``funct3`` 000, 100, 011), 1 for OPMVV/OPMVX (010, 110) and 2 for
OPFVV/OPFVF (001, 101). Operands:

* ``rd = RegVec vd``, except ``RegInt`` for VWXUNARY0 (``vmv.x.s``,
  ``vcpop.m``, ``vfirst.m``) and ``RegFp`` for VWFUNARY0 (``vfmv.f.s``).
* ``rs2 = RegVec vs2``, except ``RegNone`` for VRXUNARY0 and VRFUNARY0, whose
  ``vs2`` field is a sub-code.
* ``rs1`` follows ``funct3``: ``RegVec vs1`` for the VV forms, ``RegInt rs1``
  for IVX and MVX, ``RegFp rs1`` for FVF, and ``RegNone`` with ``use_imm = 1``
  and ``imm`` = simm5 for IVI. It is ``RegNone`` for VWXUNARY0, VXUNARY0,
  VMUNARY0, VWFUNARY0, VFUNARY0 and VFUNARY1, whose ``vs1`` field is a sub-code.
* ``rs3 = RegNone``. ``vm`` is read from ``aux[3]``.

The legal ``funct6`` values per form, in hex (V: the VV form, X: the scalar
form, I: the immediate form, F: the FVF form):

============= =================================================================
Category      funct6 and legal forms
============= =================================================================
OPI           00 VXI, 02 VX, 03 XI, 04 VX, 05 VX, 06 VX, 07 VX, 09 VXI,
              0A VXI, 0B VXI, 0C VXI, 0E VXI, 0F XI, 10 VXI, 11 VXI, 12 VX,
              13 VX, 17 VXI, 18 VXI, 19 VXI, 1A VX, 1B VX, 1C VXI, 1D VXI,
              1E XI, 1F XI, 20 VXI, 21 VXI, 22 VX, 23 VX, 25 VXI, 27 VX,
              28 VXI, 29 VXI, 2A VXI, 2B VXI, 2C VXI, 2D VXI, 2E VXI, 2F VXI,
              30 V, 31 V
OPM           00 to 07 V, 08 to 0B VX, 0E X, 0F X, 10 VX, 12 V, 14 V, 17 V,
              18 to 1F V, 20 to 27 VX, 29 VX, 2B VX, 2D VX, 2F VX,
              30 to 38 VX, 3A VX, 3B VX, 3C VX, 3D VX, 3E X, 3F VX
OPF           00 VF, 01 V, 02 VF, 03 V, 04 VF, 05 V, 06 VF, 07 V, 08 VF,
              09 VF, 0A VF, 0E F, 0F F, 10 VF, 12 V, 13 V, 17 F, 18 VF, 19 VF,
              1B VF, 1C VF, 1D F, 1F F, 20 VF, 21 F, 24 VF, 27 F, 28 to 2F VF,
              30 VF, 31 V, 32 VF, 33 V, 34 VF, 36 VF, 38 VF, 3C to 3F VF
============= =================================================================

OPI funct6 0x27 in the I form is ``vmv<nr>r.v`` and is microcoded. The
sub-coded groups are legal only for these sub-codes:

============ ======== ====== =================================================
Group        Category funct6 Legal sub-codes
============ ======== ====== =================================================
VWXUNARY0    OPM, V   0x10   ``vs1`` 00000, 10000, 10001
VRXUNARY0    OPM, X   0x10   ``vs2`` 00000
VXUNARY0     OPM, V   0x12   ``vs1`` 00010 to 00111
VMUNARY0     OPM, V   0x14   ``vs1`` 00001, 00010, 00011, 10000, 10001
VWFUNARY0    OPF, V   0x10   ``vs1`` 00000
VRFUNARY0    OPF, F   0x10   ``vs2`` 00000
VFUNARY0     OPF, V   0x12   ``vs1`` 00000 to 00011, 00110 to 01100,
                             01110 to 10111
VFUNARY1     OPF, V   0x13   ``vs1`` 00000, 00100, 00101, 10000
============ ======== ====== =================================================

Decode does not check the reserved forms that depend on ``vm`` (such as
``vadc`` with ``vm = 1``) or on ``vtype`` (register group alignment).

**Configuration** (``opcode = 1010111``, ``funct3 = 111``). ``UnitVec``,
category 3:

==== ============ ============================================================
Op   Name         Operands
==== ============ ============================================================
0xC0 VSETVLI      ``inst[31] = 0``: ``rd``, ``rs1`` (``RegInt``), ``imm`` =
                  ``inst[30:20]`` zero-extended
0xC1 VSETIVLI     ``inst[31:30] = 11``: ``rd`` (``RegInt``), ``imm`` =
                  ``inst[29:20]`` zero-extended, the AVL is ``aux[8:4]``
0xC2 VSETVL       ``inst[31:25] = 1000000``: ``rd``, ``rs1``, ``rs2``
                  (``RegInt``)
==== ============ ============================================================

Other values of ``inst[31:25]`` with ``inst[31:30] = 10`` are illegal.

**Memory** (LOAD-FP 0000111 and STORE-FP 0100111 with width 000, 101, 110 or
111). Fields: ``nf = inst[31:29]``, ``mew = inst[28]``, ``mop = inst[27:26]``,
``lumop``/``sumop = inst[24:20]``. ``mew = 1`` is illegal. With ``nf = 0``
and not a whole-register access, one micro-op:

==== ============== =========================================================
Op   Name           Encoding
==== ============== =========================================================
0x00 unit-stride    ``mop = 00``, ``lumop``/``sumop = 00000``
0x01 mask           ``mop = 00``, ``lumop``/``sumop = 01011``, width 000,
                    ``vm = 1`` (``vlm.v``, ``vsm.v``)
0x02 fault-first    ``mop = 00``, ``lumop = 10000`` (loads only)
0x04 strided        ``mop = 10``
0x08 indexed-unord. ``mop = 01``
0x0C indexed-ord.   ``mop = 11``
==== ============== =========================================================

A load is ``UnitVload`` with ``rd = RegVec vd``. A store is ``UnitVstore`` with
``rd = RegNone`` and ``rs3 = RegVec vs3`` (``inst[11:7]``). Both take
``rs1 = RegInt`` base, and ``rs2 = RegInt rs2`` for strided, ``RegVec vs2``
for indexed, ``RegNone`` otherwise. Other ``lumop``/``sumop`` values are
illegal. Vector memory micro-ops have ``use_imm = 0``.

Cracks
------

Two instruction classes become exactly two micro-ops, in this order.

=============== ============================== ===============================
Instruction     Micro-op 0                     Micro-op 1
=============== ============================== ===============================
``jal`` with    ``UnitBranch`` JAL, J-imm,     ``UnitAlu`` LINK, ``rd``,
``rd != x0``    ``rd = RegNone``               ``imm`` = length
``jalr`` with   ``UnitBranch`` JALR, ``rs1``,  ``UnitAlu`` LINK, ``rd``,
``rd != x0``    I-imm, ``rd = RegNone``        ``imm`` = length
store           ``UnitStore`` address op,      ``UnitStore`` data op (+0x80),
(``sb`` to      ``rs1``, S-imm                 ``rs2`` (``RegInt``, or
``fsd``)                                       ``RegFp`` for ``fsw``/``fsd``)
=============== ============================== ===============================

The jump reads ``rs1`` before the link is written, so ``jalr ra, 0(ra)``
is correct. ``pred_taken`` and ``pred_target`` sit on micro-op 0.
Other fields of both micro-ops follow `Operand conventions`_ (the LINK
micro-op has ``use_imm = 1``, the store data micro-op ``use_imm = 0``).

Fusion
------

Two adjacent instructions fuse into one micro-op when all of these hold:

* both come from the same fetch block and the same pre-decode group,
* the pair matches a row below after compressed expansion,
* the first instruction's ``rd`` is not ``x0`` and equals the second
  instruction's ``rs1`` and ``rd``,
* neither instruction has a fetch fault, is illegal, microcoded or matched by
  the encoding match.

Pairs are formed from the oldest instruction of the group up: when
instruction *i* fuses with *i+1*, instruction *i+1* does not start another
pair. The fused micro-op carries the common fields of the second
instruction, with ``fused = 1`` and ``first = last = 1``. Because ``auipc``
is always 32 bits long, the ``auipc`` of a fused pair is at ``pc - 4``.

=================== ======================== ====================================
Pair                Micro-op                 Fields and result
=================== ======================== ====================================
``lui``; ``addi``   Alu 0x30 FUSE_LI         ``rd``, ``imm`` = U-imm of the ``lui``,
                                             ``aux[11:0]`` = imm[11:0] of the
                                             ``addi``. Result
                                             ``sext64(imm) + sext64(aux[11:0])``
``lui``; ``addiw``  Alu 0x31 FUSE_LIW        fields as 0x30. Result
                                             ``sext64((imm + sext(aux[11:0]))[31:0])``
``auipc``; ``addi`` Alu 0x32 FUSE_AUIPC      fields as 0x30. Result
                                             ``pc - 4 + sext64(imm) + sext64(aux[11:0])``
``auipc``; ``jalr`` Branch 0x0A FUSE_CALL    fields as 0x30, ``rd`` is the link
                                             register. Target
                                             ``(pc - 4 + sext64(imm) + sext64(aux[11:0])) & ~1``,
                                             link ``pc + length`` of the ``jalr``
``slli``; ``srli``  Alu 0x33 FUSE_ZEXT       ``rd``, ``rs1`` of the ``slli``,
(same shamt)                                 ``imm`` = shamt. Result
                                             ``rs1 & (2^(64 - shamt) - 1)``
=================== ======================== ====================================

All fused micro-ops have ``use_imm = 1`` and no other register operands
(``rs1 = RegNone`` except for FUSE_ZEXT). Note that ``slliw``/``srliw`` do not
fuse. A fused ``jalr`` is not cracked.

Microcoded instructions
-----------------------

A microcoded instruction becomes one placeholder micro-op: ``unit =
UnitUcode``, ``op = 0``, ``imm`` = the 32-bit form of the instruction,
``aux[11:0]`` = the entry address, registers ``RegNone``, ``use_imm = 0``,
``first = last = 1``. It is placed as the last valid lane of its decode group
and never delivered. The instruction also starts the sequencer with the same
entry address.

=============== ===============================================================
Entry           Pattern
=============== ===============================================================
``UcVlseg``     vector load, ``nf != 0``, ``mop = 00``, ``lumop`` 00000 or 10000
``UcVlsseg``    vector load, ``nf != 0``, ``mop = 10``
``UcVlxseg``    vector load, ``nf != 0``, ``mop`` 01 or 11
``UcVsseg``     vector store, ``nf != 0``, ``mop = 00``, ``sumop = 00000``
``UcVssseg``    vector store, ``nf != 0``, ``mop = 10``
``UcVsxseg``    vector store, ``nf != 0``, ``mop`` 01 or 11
``UcVlr``       ``vl<nr>re<eew>.v``: load, ``mop = 00``, ``lumop = 01000``,
                ``vm = 1``, ``nf`` 0, 1, 3 or 7
``UcVsr``       ``vs<nr>r.v``: store, ``mop = 00``, ``sumop = 01000``,
                ``vm = 1``, width 000, ``nf`` 0, 1, 3 or 7
``UcVmvr``      ``vmv<nr>r.v``: OPIVI, ``funct6 = 100111``, ``vm = 1``,
                ``simm5`` 0, 1, 3 or 7
``UcMret``      ``mret`` (0x30200073)
``UcSret``      ``sret`` (0x10200073)
``UcFence``     ``fence`` (MISC-MEM, ``funct3 = 000``, any other bits)
``UcFenceI``    ``fence.i`` (MISC-MEM, ``funct3 = 001``, any other bits)
``UcSfenceVma`` ``sfence.vma`` (``inst[31:25] = 0001001``, ``inst[14:7] = 0``)
``UcCsrSerial`` serializing CSR write (below)
=============== ===============================================================

Other whole-register, mask and ``vmv<nr>r.v`` variants (``vm = 0``, other
``nf`` or ``simm5`` values, a whole-register store with width other than 000,
mask accesses with ``nf != 0``) are illegal.

A CSR instruction is a serializing write when it writes (``csrrw`` and
``csrrwi`` always, ``csrrs``, ``csrrc``, ``csrrsi``, ``csrrci`` when the
``rs1``/uimm field is not 0) to one of: ``sstatus`` 0x100, ``senvcfg`` 0x10A,
``satp`` 0x180, ``mstatus`` 0x300, ``misa`` 0x301, ``menvcfg`` 0x30A,
``pmpcfg0`` to ``pmpcfg15`` 0x3A0 to 0x3AF, ``pmpaddr0`` to ``pmpaddr63``
0x3B0 to 0x3EF.

Encoding match
--------------

The patch unit supplies 8 entries (``cfe_enc_match_t``: valid, value, mask,
entry). An instruction whose 32-bit form satisfies ``(inst & mask) ==
(value & mask)`` for a valid entry becomes a placeholder (as above) with that
entry's address. The lowest matching index wins. The match is checked on
every instruction with a 32-bit form, including illegal 32-bit encodings
and instructions that would otherwise be microcoded, and it takes priority
over the table. It is not checked for a fetch-fault instruction or for an
illegal compressed instruction, which has no 32-bit form.

Illegal encodings and fetch faults
----------------------------------

An illegal instruction becomes one micro-op with ``unit = UnitNone``,
``op = 0``, ``fault = FaultIllegal``, registers ``RegNone``, ``use_imm = 0``,
``aux = 0`` and ``imm`` = the instruction's bits as fetched (a 16-bit
instruction zero-extended). Every encoding not defined in this table is
illegal, including every 32-bit opcode not listed, the reserved compressed
encodings below, and these scalar cases:

* OP-IMM shifts with ``inst[31:26]`` other than 000000 (010000 for
  ``srai``), OP-IMM-32 shifts with ``inst[31:25]`` other than 0000000
  (0100000 for ``sraiw``), OP-IMM-32 ``funct3`` other than 000, 001, 101,
* OP and OP-32 with ``funct7`` other than 0000000, 0100000 (only for
  ``sub``, ``sra``, ``subw``, ``sraw``) and 0000001 (OP-32 with ``funct3``
  000, 100 to 111 only),
* loads with ``funct3 = 111``, stores with ``funct3`` 100 to 111, branches
  with ``funct3`` 010 or 011, ``jalr`` with ``funct3 != 000``,
* AMO with ``funct3`` other than 010, 011, ``funct5`` not listed, or
  ``lr`` with ``rs2 != 0``,
* MISC-MEM with ``funct3`` other than 000, 001,
* LOAD-FP/STORE-FP widths 001 and 100, floating point with ``fmt`` 10 or 11.

A fetch fault (``FaultInstAccess`` or ``FaultInstPage`` from the instruction
cache) becomes one micro-op with ``unit = UnitNone``, ``op = 0``, the fault,
``fault_upper`` as reported by pre-decode, registers ``RegNone``, ``imm = 0``
and ``aux = 0``. A fetch fault wins over everything else. Because the length
of a faulting instruction is unknown, its micro-op has ``rvc = 0``. Its
``pc`` and ``slot`` are those of the first instruction the faulting window
was to deliver, or of the straddling instruction when ``fault_upper = 1``.

Compressed expansion
--------------------

``rd'``, ``rs1'``, ``rs2'`` are ``8 + inst[4:2]`` or ``8 + inst[9:7]`` as usual.
Immediates are those of the RVC specification. RV64C is assumed, so
``c.jal`` does not exist (its encoding is ``c.addiw``).

============ ============================================ =====================
Quadrant/f3  Instruction and expansion                    Illegal when
============ ============================================ =====================
0/000        ``c.addi4spn`` → ``addi rd', x2, nzuimm``    ``nzuimm = 0`` (this
                                                          includes 0x0000)
0/001        ``c.fld`` → ``fld rd', uimm(rs1')``
0/010        ``c.lw`` → ``lw rd', uimm(rs1')``
0/011        ``c.ld`` → ``ld rd', uimm(rs1')``
0/100        reserved                                     always
0/101        ``c.fsd`` → ``fsd rs2', uimm(rs1')``
0/110        ``c.sw`` → ``sw rs2', uimm(rs1')``
0/111        ``c.sd`` → ``sd rs2', uimm(rs1')``
1/000        ``c.addi``, ``c.nop`` → ``addi rd, rd, imm``
1/001        ``c.addiw`` → ``addiw rd, rd, imm``          ``rd = 0``
1/010        ``c.li`` → ``addi rd, x0, imm``
1/011        ``rd = 2``: ``c.addi16sp`` →                 ``nzimm = 0``
             ``addi x2, x2, nzimm``; else ``c.lui`` →
             ``lui rd, nzimm``
1/100        ``c.srli``, ``c.srai`` → ``srli``/``srai``   ``inst[12:10] = 111``
             ``rd', rd', shamt``; ``c.andi`` →            with ``inst[6:5]``
             ``andi rd', rd', imm``; ``c.sub``,           10 or 11
             ``c.xor``, ``c.or``, ``c.and``, ``c.subw``,
             ``c.addw`` → the R-type form
             ``rd', rd', rs2'``
1/101        ``c.j`` → ``jal x0, offset``
1/110        ``c.beqz`` → ``beq rs1', x0, offset``
1/111        ``c.bnez`` → ``bne rs1', x0, offset``
2/000        ``c.slli`` → ``slli rd, rd, shamt``
2/001        ``c.fldsp`` → ``fld rd, uimm(x2)``
2/010        ``c.lwsp`` → ``lw rd, uimm(x2)``             ``rd = 0``
2/011        ``c.ldsp`` → ``ld rd, uimm(x2)``             ``rd = 0``
2/100        ``c.jr`` → ``jalr x0, 0(rs1)``;              ``c.jr`` with
             ``c.mv`` → ``add rd, x0, rs2``;              ``rs1 = 0``
             ``c.ebreak`` → ``ebreak``;
             ``c.jalr`` → ``jalr x1, 0(rs1)``;
             ``c.add`` → ``add rd, rd, rs2``
2/101        ``c.fsdsp`` → ``fsd rs2, uimm(x2)``
2/110        ``c.swsp`` → ``sw rs2, uimm(x2)``
2/111        ``c.sdsp`` → ``sd rs2, uimm(x2)``
============ ============================================ =====================

HINT encodings (for example ``c.addi`` with ``imm = 0``, ``c.li`` or
``c.lui`` with ``rd = 0``, ``c.slli`` or ``c.srli`` with ``shamt = 0``) are
legal and expand like the instruction they resemble. The expanded
instruction then decodes through the table, so ``c.jalr`` is cracked,
``c.sw`` is cracked and ``c.lui`` + ``c.addi`` can fuse. Every micro-op of a
compressed instruction has ``rvc = 1``.

The compressed immediates, for reference:

================================ =============================================
Instruction                      Immediate bits
================================ =============================================
``c.addi4spn``                   ``nzuimm[5:4|9:6|2|3] = inst[12:5]``
``c.lw``, ``c.sw``               ``uimm[5:3] = inst[12:10]``,
                                 ``uimm[2|6] = inst[6:5]``
``c.ld``, ``c.sd``, ``c.fld``,   ``uimm[5:3] = inst[12:10]``,
``c.fsd``                        ``uimm[7:6] = inst[6:5]``
``c.addi``, ``c.addiw``,         ``imm[5] = inst[12]``,
``c.li``, ``c.andi``             ``imm[4:0] = inst[6:2]``, sign-extended
``c.addi16sp``                   ``nzimm[9] = inst[12]``,
                                 ``nzimm[4|6|8:7|5] = inst[6:2]``
``c.lui``                        ``nzimm[17] = inst[12]``,
                                 ``nzimm[16:12] = inst[6:2]``, sign-extended
``c.slli``, ``c.srli``,          ``shamt[5] = inst[12]``,
``c.srai``                       ``shamt[4:0] = inst[6:2]``
``c.j``                          ``offset[11|4|9:8|10|6|7|3:1|5] = inst[12:2]``
``c.beqz``, ``c.bnez``           ``offset[8|4:3] = inst[12:10]``,
                                 ``offset[7:6|2:1|5] = inst[6:2]``
``c.lwsp``                       ``uimm[5] = inst[12]``,
                                 ``uimm[4:2|7:6] = inst[6:2]``
``c.ldsp``, ``c.fldsp``          ``uimm[5] = inst[12]``,
                                 ``uimm[4:3|8:6] = inst[6:2]``
``c.swsp``                       ``uimm[5:2|7:6] = inst[12:7]``
``c.sdsp``, ``c.fsdsp``          ``uimm[5:3|8:6] = inst[12:7]``
================================ =============================================

Decode groups
-------------

Decode hands over groups of at most 8 micro-ops (``cfe_uop_group_t``, valid
prefix) in program order. A group holds whole instructions from one fetch
block only. A placeholder is always the last valid lane of its group, so an
instruction after a placeholder starts a new group. An instruction that does
not fit in the current group waits for the next one. How instructions are
split into groups is otherwise free, and the reference model must compare
the micro-op stream, not the grouping.
