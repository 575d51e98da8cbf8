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
- 32-entry committed return stack under a 64-entry speculative buffer that a
  wrong path never overwrites, so that a per-block checkpoint of pointers and
  the top entries restores it exactly; the calls and returns still in P1 and P2
  are applied to the P0 top. 512-entry indirect target table.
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
- 64-entry micro-op queue of eight banks in register-file macros, each entry
  with its own PC and predicted target, read a cycle ahead, that gates the
  decoders and the instruction cache data arrays while the micro-op cache
  streams. Its output leaves the bank read registers through one lane rotation,
  and every other output leaves flops.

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
The direction predictor runs at full size, where its tables are 26 macros, and
the instruction cache at `CfeLayoutCfg`, which keeps its full-depth RAMs and takes
the ITLB, miss buffers and ways of `CfeSmallCfg` (31,494 cells against 82,214 at
full size). The decoder is not laid out, because it has 42,527 cells at every
size. The other units run at the reduced size (`CfeSmallCfg`). Port budgets come
from the boundary times of the full-size synthesis (`make budgets`). `make gate` synthesizes the reduced-size wrapper, checks in Icarus that
the whole netlist leaves reset from unknown state with every control output
known, and runs the smoke test once per unit netlist, with the other units in
RTL, in Verilator. `make model` runs the Murphi models. None of these runs in CI. The RISC-V cross
compiler and QEMU come from Debian's packages (`gcc-riscv64-unknown-elf`,
`qemu-system-riscv`). The correct-path instruction stream comes from QEMU, which
replaces Spike because no registry reachable here serves Spike.

## Measured results

The target figures come from the whole test list of `make test`, run on the
current RTL, on the programs in `dv/tests/cases`, with the figures of the
requirements beside them. The list holds 235 tests. 232 passed, and three failed
as listed in `doc/known_issues.rst`: the two target 2 sample tests below, and
`queue_fill_loop`, where the queue holds 58 of 64 micro-ops behind some rename
stalls because it takes a write group only whole.

| Target | Requirement | Measured | |
| --- | --- | --- | --- |
| 1. Micro-ops per cycle over 20,000 cycles, rename always ready | at least 5.5 | 7.33 (`loop_alu`), 7.29 (`loop_hash`), 6.32 (`loop_matrix`) | met |
| 1. Share from the micro-op cache | at least 85% | 99.8%, 99.5%, 99.4% | met |
| 1. Data-way reads per delivered instruction | below 0.2 | 0.002 to 0.006 | met |
| 2. Redirect to first micro-op, micro-op cache hit | at most 9 cycles | `latency_targets_uc` (at least 514 samples a class): plain 8, straddler 5, microcoded and patched 10, means 5.0 to 7.5 | missed |
| 2. Redirect to first micro-op, instruction cache hit | at most 13 cycles | `latency_targets_ic` (at least 339 samples a class): plain 11, microcoded and patched 13, straddler 24, means 10.4 to 13.1 | missed |
| 3. Patched entry cost over unpatched | at most 2 cycles | in place -1.0 and -0.6, jump patch 0.0 and 0.4 | met |
| 4. Patch commit to first patched micro-op | at most 64 cycles | 23 | met |

Target 2 misses only where a P2 override flushes the first block after the
redirect (microcoded and patched targets on a micro-op cache hit) and where a
pre-decode redirect of the next block drops a straddler (8 of 347 straddler
samples on the instruction cache path). The older `latency_*` tests, with fewer
samples, stay within 9 and 13. Overrides and mispredicts per 1,000 instructions
on the loop programs are 0.0 to 0.1 and 0.2 to 0.3. Microcode count loops deliver
a segment load routine in 3.0 cycles and a whole-register move in 2.2 after the
previous instruction, against 2.5 and 1.5 at 4 micro-ops per cycle
(`routine_rate_*`, missed). On every `redirects_*` and `ras_*` test the return
stack predicts no more returns to a wrong target than a plain 32-entry stack on
the correct path (19 against 19 on `ras_overflow`, 0 on the others). The
verification notes trace every item of the requirements to the top-level tests
that check it.

| Check | Make target | Result |
| --- | --- | --- |
| Full-size timing at 3,125 ps, slow corner | `make synth`, then `make synth-units` for four units | met, no failing end point, worst flop end point +374.7 ps, 638,784 cells (micro-op cache 142,008, micro-op queue 45,794) |
| Combinational paths from an input to an output | `make synth` | none |
| Formal proofs | `make formal` | 5 pass: micro-op cache arrays and fill buffer and patch commit unbounded, micro-op queue, FTQ and miss registers bounded at 7, 12 and 20 cycles |
| Mutants | `make mutants` | 41 rows: 37 killed, 2 proved equivalent by miters (rows 21, 34), 2 waived, no survivor |
| Line and branch coverage, cover points | `make coverage` | 98.3% of lines, 99.3% of branches (at least 90%), 51 of 51 cover points hit |
| Layout, slow and fast corners | `make pnr` | fails: no unit has a complete layout of the current RTL; the direction predictor misses setup by 233.5 ps after global routing; see the known issues |
| Reset from unknown state, reduced-size netlist | `make gate-xstart` | not run on the current RTL |
| Smoke test on each unit netlist in the RTL top | `make gate-test` | not run on the current RTL |

The gate-level checks passed on netlists of the design before the return stack,
micro-op cache and micro-op queue changes, and were not run since. The CI run
(`.ci/run`) took 32 minutes on this machine. Because `make pnr` does not pass and
target 2 is missed, the block is not released yet.

`doc/known_issues.rst` lists every miss with its reason, `doc/synthesis.rst` the
timing figures per unit and `doc/verification.rst` the tests, proofs and coverage.
