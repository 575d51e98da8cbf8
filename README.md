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
- 32-entry return stack checkpointed per block (pointer and top two entries),
  with the calls and returns still in P1 and P2 applied to the P0 top;
  512-entry indirect target table.
- 64 KiB 4-way instruction cache with way prediction, 8 misses in flight,
  next-line prefetch, 256-bit AXI4 read port; 48-entry ITLB with 4 KiB, 2 MiB and
  1 GiB pages.
- Pre-decode across windows, lines and pages; 6 decoders with compressed
  expansion, cracking, pair fusion and an 8-entry encoding match.
- Micro-op cache of 64 sets by 8 ways of 8 micro-ops, kept a subset of the
  instruction cache and flushed by fence.i, sfence.vma and patch commits. It
  stores micro-ops without their PC and predicted target (32 data macros of
  64x256).
- Microcode sequencer with a 2,048-word ROM, a 512-word patch RAM, a 32-entry
  address CAM and an APB4 patch port with an atomic commit. Trap entry honours
  `medeleg` and `mideleg`, writes the full cause and `xtval`, and takes vectored
  interrupts, as the RISC-V privileged architecture defines them.
- 64-entry micro-op queue of eight banks, kept in RAM wrappers that are read a
  cycle ahead, that gates the decoders and the instruction cache data arrays
  while the micro-op cache streams. Its output and every other output leave
  flops.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file list `rtl/cfe_ifu.f` |
| `dv/` | testbench, bus-functional models, unit testbenches, test programs (`dv/tests/cases`), proofs (`dv/formal`), cover points (`dv/cover`), mutants (`dv/mutants`) |
| `doc/` | specification and engineering notes (reStructuredText), starting with `doc/interface.rst` |
| `syn/` | timing constraints, flow configuration, reduced-size wrapper |
| `include/` | C header of the patch unit's APB registers |
| `ucode/` | microcode source and its assembler, which generates `rtl/ucode/cfe_ucode_rom.sv` |
| `model/` | Murphi models of the micro-op cache coherence protocol |

## Use

The test command, which `.ci/run` calls, is

```
make lint elab mutants formal coverage
```

`make coverage` runs the whole test list of `make test` on builds with line,
branch and user coverage, so it gives the test verdict and the measured targets
as well as the coverage figures and cover points. `make test` runs the same list
without coverage.

`make synth` synthesizes and times the full-size design, and `make synth-units
SYNTH_UNITS="..."` maps named units again into that run. `make pnr` lays out the
units one by one from `syn/config.mk` and `syn/constraints.sdc`, because the
reduced-size wrapper `cfe_ifu_small` is 589,294 cells in the flow's synthesis.
The units run at the reduced size (`CfeSmallCfg`), except the direction
predictor, which runs at full size, where its tables are 26 macros (27,481
cells). `make gate` synthesizes the reduced-size wrapper, checks in Icarus that
the whole netlist leaves reset from unknown state with every control output
known, and runs the smoke test once per unit netlist, with the other units in
RTL, in Verilator. `make model` runs the Murphi models. None of these runs in CI. The RISC-V cross
compiler and QEMU come from Debian's packages (`gcc-riscv64-unknown-elf`,
`qemu-system-riscv`). The correct-path instruction stream comes from QEMU, which
replaces Spike because no registry reachable here serves Spike.

## Measured results

The target figures come from the whole test list, run by `make coverage` in the
last CI run, on the programs in `dv/tests/cases`, with the figures of the
requirements beside them. The list holds 209 tests. 208 passed, and
`queue_fill_chain` failed as listed in `doc/known_issues.rst`: on a long run of
windows with one or two micro-ops each, the queue holds 16 micro-ops behind a
rename stall instead of filling, because such windows use up its 16 block records.

| Target | Requirement | Measured | |
| --- | --- | --- | --- |
| 1. Micro-ops per cycle over 20,000 cycles, rename always ready | at least 5.5 | 7.33 (`loop_alu`), 7.29 (`loop_hash`), 6.32 (`loop_matrix`) | met |
| 1. Share from the micro-op cache | at least 85% | 99.8%, 99.5%, 99.4% | met |
| 1. Data-way reads per delivered instruction | below 0.2 | 0.002 to 0.006 | met |
| 2. Redirect to first micro-op, micro-op cache hit | at most 9 cycles | worst 9 (8 for a patched target), mean 5.0 to 8.6 | met |
| 2. Redirect to first micro-op, instruction cache path | at most 13 cycles | worst 13 (microcoded), 12 plain and straddler, 11 patched, mean 8.0 to 13.0 | met |
| 3. Patched entry cost over unpatched | at most 2 cycles | in place -1.1 to -0.6, jump patch -0.1 to 0.4 | met |
| 4. Patch commit to first patched micro-op | at most 64 cycles | 26 | met |

Overrides and mispredicts per 1,000 instructions on the loop programs are 0.0 to
0.2 and 0.2 to 0.3. Microcode count loops deliver a segment load routine in 3.0
cycles and a whole-register move in 2.3 after the previous instruction, against
2.5 and 1.5 at 4 micro-ops per cycle (`routine_rate_*`, missed). The verification
notes trace every item of the requirements to the top-level tests that check it.
A sweep of 2,254 runs outside the test list, with other seeds, stress options of
the bus and back-end models and 150 new branch-heavy random programs, found no
data corruption and no hang other than the conditional branch length fault, which
is fixed.

| Check | Make target | Result |
| --- | --- | --- |
| Full-size timing at 3,125 ps, slow corner | `make synth` | met, no failing end point, worst flop end point +237.1 ps, 840,752 cells |
| Combinational paths from an input to an output | `make synth` | none |
| Formal proofs | `make formal` | 5 pass: micro-op cache arrays and fill buffer and patch commit unbounded, micro-op queue, FTQ and miss registers bounded at 7, 12 and 20 cycles |
| Mutants | `make mutants` | 41 rows: 37 killed, 2 proved equivalent by miters (rows 21, 34), 2 waived, no survivor |
| Line and branch coverage, cover points | `make coverage` | 98.2% of lines, 99.1% of branches (at least 90%), 51 of 51 cover points hit |
| Layout, slow and fast corners | `make pnr` | fails: pre-decoder, FTQ and sequencer routed with no DRC and no negative setup or hold slack; direction predictor 11.9 ps short of setup after global routing; the other units not complete or over 40,000 cells |
| Reset from unknown state, reduced-size netlist | `make gate-xstart` | every control output known |
| Smoke test on each unit netlist in the RTL top | `make gate-test` | all 11 units and the laid-out FTQ pass in 3,413 cycles, as the RTL |

The gate-level figures come from netlists of the design before the last
prediction, pre-decode and micro-op cache changes and were not taken again since. The CI run
(`.ci/run`) took 29 minutes on a shared machine. Because `make pnr` does not pass,
the block is not released yet.

`doc/known_issues.rst` lists every miss with its reason, `doc/synthesis.rst` the
timing figures per unit and `doc/verification.rst` the tests, proofs and coverage.
