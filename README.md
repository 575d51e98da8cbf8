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
  streams. It writes the part of a group that fits and takes the rest in later
  cycles, so it fills to 64 behind a rename stall. Its output leaves the bank
  read registers through one lane rotation, and every other output leaves flops.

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
SYNTH_UNITS="..."` maps named units (and the top's own logic, by its module name)
again into that run. `make pnr` lays out the units one by one from
`syn/config.mk` and `syn/constraints.sdc`, because the reduced-size wrapper
`cfe_ifu_small` is 589,294 cells in the flow's synthesis. The direction predictor
runs at full size, where its tables are 26 macros. The instruction cache, the
return stack, the next-fetch predictor, the queue and the micro-op cache run at
`CfeLayoutCfg`, which keeps every RAM at full depth and takes the reduced size
for fields that size only flop structures. The other units run at the reduced
size (`CfeSmallCfg`). The decoder (44,010 cells) and the queue (45,396) are laid
out whole. The micro-op cache (108,638 cells) is past what one layout can route
here, so it is laid out in four pieces (`syn/pieces.mk`): its own logic with
the lookup and the compaction's control, one of the three identical compaction
slices, the store, and the fill buffer's micro-op storage. Port budgets come from the boundary times of the
full-size synthesis (`make budgets`), and those of the pieces from a full-size
synthesis of the micro-op cache with the pieces kept as hierarchy
(`make piece-budgets`). `make pnr` runs `PNR_JOBS` layouts at once (2) with
`PNR_CORES` cores each (4), and a design past 25,000 cells waits until no other
such design is in the flow, because the routers of such designs took up to 17 GB here. Each
design's output goes to `build/pnr/DESIGN.log`, and the summary at the end
gives every design's verdict and fails unless all of them pass. `make gate` synthesizes the reduced-size
wrapper, checks in Icarus that the whole netlist leaves reset from unknown state
with every control output known, and runs the smoke test once per unit netlist,
with the other units in RTL, in Verilator (`GATE_UNITS="..."` limits it to named
units, `GATE_JOBS=2` builds two at a time). `make model` runs the Murphi models. None of these runs in CI. The
RISC-V cross compiler and QEMU come from Debian's packages
(`gcc-riscv64-unknown-elf`, `qemu-system-riscv`). The correct-path instruction
stream comes from QEMU, which replaces Spike because no registry reachable here
serves Spike.

A back end that integrates the block must report a fetch block on `commit_i` only
after it has taken a micro-op of a younger block or sent a redirect that names
the block itself, because delivery can pause inside a block and go on under the
same FTQ index (a cut return, a patch swap). The FTQ checks this with
`a_commit_behind_delivery`; `doc/interface.rst` gives the rule.

## Measured results

The target figures come from the tests named beside them, run on the current
RTL in the coverage build of the local `.ci/run` below, on the programs in
`dv/tests/cases`, with the figures of the requirements beside them. The three
tests known to fail are listed with their reasons in `doc/known_issues.rst`.

| Target | Requirement | Measured | |
| --- | --- | --- | --- |
| 1. Micro-ops per cycle over 20,000 cycles, rename always ready | at least 5.5 | 7.33 (`loop_alu`), 7.31 (`loop_hash`), 6.36 (`loop_matrix`) | met |
| 1. Share from the micro-op cache | at least 85% | 99.8%, 99.6%, 99.5% | met |
| 1. Data-way reads per delivered instruction | below 0.2 | 0.001 to 0.002 | met |
| 2. Redirect to first micro-op, micro-op cache hit | at most 9 cycles | `latency_targets_uc` (at least 520 samples a class): plain 7, straddler 5, microcoded and patched 9; `latency_override_uc` (P2 ends the first block elsewhere than the micro-BTB): plain 7, microcoded and patched 9; `latency_refetch_uc` 9, `latency_window_end_uc` 7, `latency_fifth_jump_uc` 7; `latency_stall_uc` and `latency_stall_plain_uc` (redirects under heavy predictor training, 3,515 microcoded and 17,748 plain samples): plain 7, microcoded 9; `latency_straddler` plain 5; `latency_return_uc` (mispredicts onto a return whose block start the BTB does not hold, 467 samples) 5 | met |
| 2. Redirect to first micro-op, instruction cache hit | at most 13 cycles | `latency_targets_ic` (at least 337 samples a class): plain and straddler 10, microcoded and patched 12; `latency_override_ic`: microcoded and patched 12; `latency_refetch_ic` 12, `latency_skipped_line_ic` 11, `latency_window_end_ic` 11, `latency_window_end_plain_ic` straddler 9; `latency_late_jump_*` and `latency_late_return_*` (a missed jump or return past the first decode group of the first block): plain 10, microcoded 11; `latency_stall_ic` and `latency_stall_plain_ic`: plain 11, microcoded 12; `latency_return_ic` (172 samples) 9 | met |
| 3. Patched entry cost over unpatched | at most 2 cycles | in place -0.1 and 0.0, jump patch with detour fields 0.9 and 1.0 (`patch_cost`); 3 for a patch that adds a word without detour fields (`make unit-useq`) | met with detour fields |
| 4. Patch commit to first patched micro-op | at most 64 cycles | 23 (`patch_latency`); a commit waits for the next back-end redirect while a shown routine with no end word runs (up to 105 cycles in the `endless_commit_*` tests) | met but for that case |

A P2 override of the first block after a redirect sends it again in the
override flush cycle, with its tags read in its P2 cycle, however late the block
arrives or however long its P2 is held. A first block that falls through at the
window end also asks for the next window. While the first block after a restart
passes P0 to P2, no predictor table lets a training write take its port. A
pre-decode redirect keeps its head over as many decode groups as it spans, and
the routine of the instruction at a back-end redirect target is shown to rename
at its first write. A routine that the queue waits for is claimed once no older
redirect can act, and a younger redirect's flush keeps it. A missed return that
starts a block predicted not taken is handed on with the return stack top that
the block carries, so a redirect onto a return that the BTB does not hold is not
fetched twice. Overrides and mispredicts per
1,000 instructions on the loop programs are 0.0 to 0.2 and 0.2 to 0.3.
Microcode count loops deliver a segment load routine in 2.9 cycles and a
whole-register move in 1.8 after the previous instruction, against 2.5 and 1.5 at
4 micro-ops per cycle (`routine_rate_*`, missed). Behind 300-cycle rename stalls
the queue holds 64 of 64 micro-ops in every stall of every `queue_fill_*` test
but `queue_fill_mixed` (at least 63, against its bound of 61) and
`queue_fill_one`, whose one-micro-op windows the
48-entry FTQ bounds. On
every `redirects_*` and `ras_*` test the return stack predicts no more returns to
a wrong target than a plain 32-entry stack on the correct path. Patched routines
of 61 to 4,096 micro-ops, shown to rename before their end, are delivered once
across pre-decode redirects and P2 overrides (`long_routine_*`). A direct jump,
call or return that the BTB does not hold gets a missed-jump redirect from
pre-decode or from the micro-op cache, so no correct-path jump reaches the back
end unpredicted in the `missed_jump_*` and `missed_return_*` tests. A back end
that reports each block as early as the commit rule allows passes the return,
straddler and patch tests (`commit_asap_*`, `early_commit_*`). The verification
notes trace every item of the requirements to the top-level tests that check it.

| Check | Make target | Result |
| --- | --- | --- |
| Lint and elaboration | `make lint elab` | pass |
| Full-size timing at 3,125 ps, slow corner | `make synth` | met, no failing end point, worst slack +237.2 ps, 701,479 cells, 75,773 flops, 155 macros |
| Combinational paths from an input to an output | `make synth` | none |
| Formal proofs | `make formal` | 5 pass: micro-op cache arrays and fill buffer and patch commit unbounded, micro-op queue, FTQ and miss registers bounded at 7, 20 and 24 cycles |
| Mutants | `make mutants` | 40 rows: 36 killed, 2 proved equivalent by miters (rows 21, 34), 2 waived, no survivor |
| Top-level and unit tests | `make coverage` | 469 pass, 3 known failures |
| Line and branch coverage, cover points | `make coverage` | 98.0% of lines, 99.4% of branches (at least 90%), 51 of 51 cover points hit |
| Layout, slow and fast corners | `make pnr` | fails: the pre-decoder and the sequencer pass on the current RTL, and the patch unit passes with the clock tree figure before its last measured one; the FTQ routes with no DRC and misses WC setup by 30.6 ps on one end point (`boot_addr_i` to `restart_pc_o`); the return stack and direction predictor missed setup by 2.8 to 4.1 ps after global routing; the I-cache, next-fetch predictor, queue, compaction slice and the micro-op cache's unit piece miss by 22.9 to 144.8 ps at their last stage, the decoder has no complete run, the fill-data piece ran to CTS only, and the store piece misses its budgets before layout; most runs were stopped by memory or time before sign-off; see the known issues |
| Reset from unknown state, reduced-size netlist | `make gate-xstart` | pass, no unknown control output in 200 cycles after reset (554,222 cells) |
| Smoke test on each unit netlist in the RTL top | `make gate-test` | pass on all eleven unit netlists from synthesis, each in 3,430 cycles, the same as the RTL |

The local `.ci/run` passed on a clean clone of the current RTL, with an empty
HOME, in 55 minutes beside two layouts. Later commits change documents and one
comment in the sequencer. Because `make pnr` does not pass, the block is not
released yet.

`doc/known_issues.rst` lists every miss with its reason, `doc/synthesis.rst` the
timing figures per unit and `doc/verification.rst` the tests, proofs and coverage.
