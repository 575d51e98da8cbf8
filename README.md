# Cefalonia-IFU

Cefalonia-IFU is the decoupled instruction fetch unit of an RV64GCV server core,
in synthesizable SystemVerilog. A branch predictor runs ahead of fetch and fills a
48-entry fetch target queue. Fetch streams up to 8 micro-ops per cycle from a
4,096-entry micro-op cache, or decodes 6 instructions per cycle from a 64 KiB
instruction cache when the micro-op cache misses. Long instructions run from a
microcode ROM that can be patched in the field over APB.

```
  redirect, commit ---> [ micro-BTB | BTB | TAGE + loop | RAS | ITT ] --> FTQ (48)
                                                                           |
                     +-----------------------------------------------------+
                     v                                                     v
        micro-op cache (64 x 8 x 8) --stream--+            I-cache 64 KiB + ITLB <--> AXI4, walker
                     ^                        |                            |
                     +------- fills ----------|---- pre-decode -> decode (6 wide)
                                              |                    |
                     microcode ROM + patch <--|--------------------+      APB4 -> patch unit
                                              v
                                 micro-op queue (64) --> rename, 8 per cycle
```

## Features

- Next-fetch prediction with a 64-entry zero-bubble micro-BTB and a 4,096-entry
  4-way BTB, one 32-byte fetch block per cycle, P2 override.
- TAGE-class direction predictor: 8K-entry bimodal, 6 tagged tables of 1K entries
  on histories up to 256 bits, loop predictor, exact history repair on every
  redirect.
- 32-entry return stack checkpointed per block, 512-entry indirect target table.
- 64 KiB 4-way instruction cache with way prediction, 8 misses in flight,
  next-line prefetch, 256-bit AXI4 read port; 48-entry ITLB with 4 KiB, 2 MiB and
  1 GiB pages.
- Pre-decode across windows, lines and pages; 6 decoders with compressed
  expansion, cracking, pair fusion and an 8-entry encoding match.
- Micro-op cache of 64 sets by 8 ways of 8 micro-ops, kept a subset of the
  instruction cache and flushed by fence.i, sfence.vma and patch commits.
- Microcode sequencer with a 2,048-word ROM, a 512-word patch RAM, a 32-entry
  address CAM and an APB4 patch port with an atomic commit.
- 64-entry micro-op queue that gates the decoders and the instruction cache data
  arrays while the micro-op cache streams.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file list `rtl/cfe_ifu.f` |
| `dv/` | testbench, bus-functional models, unit testbenches, test programs (`dv/tests/cases`) |
| `doc/` | specification and engineering notes (reStructuredText), starting with `doc/interface.rst` |
| `syn/` | timing constraints, flow configuration, reduced-size wrapper |
| `include/` | C header of the patch unit's APB registers |
| `ucode/` | microcode source and its assembler, which generates `rtl/ucode/cfe_ucode_rom.sv` |
| `model/` | Murphi models of the micro-op cache coherence protocol |

## Use

The test command, which `.ci/run` calls, is

```
make lint elab mutants test
```

`make model` runs the Murphi models (outside CI). The RISC-V cross compiler and
QEMU come from Debian's packages (`gcc-riscv64-unknown-elf`,
`qemu-system-riscv`). The correct-path instruction stream comes from QEMU, which
replaces Spike because no registry reachable here serves Spike.

## Measured results

All figures come from `make test` (95 tests, all passing), on the programs in
`dv/tests/cases`, with the targets of the requirements beside them.

| Target | Requirement | Measured | |
| --- | --- | --- | --- |
| 1. Micro-ops per cycle over 20,000 cycles, rename always ready | at least 5.5 | 7.35 (`loop_alu`), 7.30 (`loop_hash`), 6.32 (`loop_matrix`) | met |
| 1. Share from the micro-op cache | at least 85% | 99.9%, 99.5%, 99.4% | met |
| 1. Data-way reads per delivered instruction | below 0.2 | 0.002 to 0.006 | met |
| 2. Redirect to first micro-op, micro-op cache hit | at most 9 cycles | worst 10 (13 for a patched target), mean 6.0 | missed |
| 2. Redirect to first micro-op, instruction cache hit | at most 13 cycles | worst 16 to 17 (37 microcoded), mean 9.8 to 11.8 | missed |
| 3. Patched entry cost over unpatched | at most 2 cycles | in place -1.0 to -0.4, jump patch 0.0 to 1.1 | met |
| 4. Patch commit to first patched micro-op | at most 64 cycles | 26 | met |

Overrides and mispredicts per 1,000 instructions on the loop programs are 0.0 to
0.2 and 0.2 to 0.4. Unit-alone synthesis at the slow corner (`make synth
TOP=<unit>`) meets 3,125 ps for pre-decode, the instruction cache, the patch unit
and the next-fetch predictor and fails for the FTQ, decode and the direction
predictor. `doc/known_issues.rst` lists every miss with its reason, and
`doc/synthesis.rst` the timing figures.
