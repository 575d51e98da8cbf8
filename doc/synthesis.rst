Synthesis and timing
====================

The full-size fetch unit (``cfe_ifu_top`` with ``CfeDefaultCfg``) is synthesized with
Yosys for ASAP7 and timed with OpenSTA at the slow corner (SS, RVT cells) against
``syn/constraints.sdc``, a 3125 ps clock (320 MHz). Every unit instance of the top is
mapped by a Yosys run of its own, and one more run maps the few cells of the top
itself with the units as black boxes. OpenSTA then reads the top and all unit
netlists, links them and times the whole design. A path that leaves one unit and
ends in another is therefore timed through the real logic on both sides, and only
the top-level ports get budgets. Logic across a unit boundary is not optimized.

Running it
----------

``make synth`` copies ``rtl/`` and ``syn/`` to ``build/synth/src`` and works on that
copy, so edits made during the run do not change it. The steps are:

* check the macro-mapped RAM wrappers against a plain array (``syn/tb_ram_map.sv``
  in Icarus),
* run ``syn/synth.tcl`` for the top (``SYNTH_UNIT`` set to the top's name), which
  also writes the list of unit instances to ``units.txt``,
* run ``syn/synth.tcl`` once per unit instance, ``SYNTH_JOBS`` (default 5) at a time
  through ``xargs -P``, the largest units first,
* run ``syn/sta.tcl`` in OpenSTA on the linked netlists (``make synth-sta`` repeats
  this step alone).

After an RTL change inside a few units, ``make synth-units SYNTH_UNITS="u_dirp
u_rasind"`` maps only the named instances again, from a fresh copy of ``rtl/``
and ``syn/``, into a synth folder that a full ``make synth`` filled, and then runs
``make synth-sta``. The other unit netlists and the top are kept from the full
run, so a change to the top or to a unit's ports needs the full target. The
target fails on an empty list or a name that is not in ``unit_names.txt``.

Each Yosys run reads the whole design with slang (8 s), renames the unit modules
to the names of their source modules (``cfe_ftq`` for ``u_ftq``, and so on), keeps
the one it maps and flattens it. The target fails when a Yosys run fails, when a
unit netlist is missing or links empty, when a count file or ``units.txt`` holds a
line the script cannot parse, and when the timing has negative slack or a
combinational path from a data input to an output.

.. list-table::
   :header-rows: 1

   * - File in ``build/synth``
     - Contents
   * - ``summary.txt``
     - worst and total negative slack and the number of failing end points for the
       whole design, per unit and for cross-unit paths, with cells, flops and
       macros per unit, the count of port-to-port paths and the result line
   * - ``unit_paths.txt``
     - the 5 worst end points of each unit (slack in ps, logic depth, start and
       end point, units passed)
   * - ``cross_paths.txt``
     - the 20 worst cross-unit paths
   * - ``port_paths.txt``, ``port_paths_detail.txt``
     - every combinational path from a data input to an output, and the 5 worst
       in full
   * - ``worst_paths.txt``, ``wns.txt``, ``tns.txt``
     - full reports of the worst paths, worst and total negative slack from OpenSTA
   * - ``netlist/``, ``stat/``, ``counts/``, ``memories/``, ``log/``
     - mapped netlist, Yosys statistics, cell counts, arrays left to flops and the
       log of each run

An end point belongs to the unit whose cell it is on, and the top-level outputs
form the group ``ports``. A cross-unit path is launched by a flop or macro, passes
the boundary of a unit instance and ends on a flop or macro. For each end point
only its worst such path counts. The reset net has no buffer tree before
placement, so its recovery paths are not timed (``set_false_path -from rst_ni``
in ``syn/sta.tcl`` only). Clocks are ideal and no wire load is applied.

One unit can still be synthesized alone by naming it as the top, for example
``make synth TOP=cfe_nfp BUILD=build/unit_nfp``. Its direct submodule instances then
become the units, and its ports get its own port budgets (see Port budgets below).
When two instances share a source module, as the checkpoint and metadata RAMs of
the direction predictor do, each module is named after its instance
(``cfe_ram_1r1w_u_ckpt``), because their parameters differ. A unit may have
combinational paths from its inputs to its outputs. They are listed in
``port_paths.txt`` and timed against the budgets, and only the top of the fetch
unit fails on them.

``make pnr`` lays the units out at the reduced size (see Layout below). It is not
part of CI.

Mapping
-------

Synthesis follows the OpenROAD flow for ASAP7: the slang front end with
``SYNTHESIS`` defined, the Kogge-Stone adder map, ``dfflibmap`` and ABC with the
flow's dont-use list and the 3125 ps target. The steps of Yosys' ``synth`` are run
one by one without its ``check`` pass, which spends minutes in its loop search on
the flattened units and finds nothing that ``make elab`` does not already check.

ABC runs one round of the flow's speed script without its choice step:
``&st; &syn2; &if -g -K 6; &synch2; &nf``, then buffering and sizing (``buffer -c``,
``upsize -c``, ``dnsize -c``). We leave out ``&dch`` and the repeated rounds
because the full script took 10 minutes on the decode unit and 12 on the I-cache,
and the micro-op cache (359,024 cells) is over four times the size of the I-cache.
Its run ends last, so its ABC time sets the length of the whole target.

RAM macros
----------

``cfe_ram_1p`` and ``cfe_ram_1r1w`` keep their behavioural model in simulation. With
``SYNTHESIS`` defined, an array over 4,096 bits is tiled from one macro shape and a
smaller array stays in flops. The shape table, the cost and the tiling arithmetic
are constant functions in ``cfe_ram_pkg``, which both wrappers call. The wrapper
picks the shape with the lowest total cost, where a macro costs its footprint with
the 2 um placement halo plus a fixed 400 um² for power straps and pin access. The
last column is padded with zeros. Deep arrays are split into rows selected by the
upper address bits, and the row of the last read is registered to pick the read
data.

.. list-table::
   :header-rows: 1

   * - Macro (depth x width)
     - Ports
     - Footprint (um)
     - Cost (um²)
   * - ``fakeram7_256x256``
     - one port
     - 33.25 x 84.0
     - 3678
   * - ``fakeram7_64x256``
     - one port
     - 33.25 x 46.8
     - 2292
   * - ``fakeram7_128x64``
     - one port
     - 16.72 x 21.6
     - 930
   * - ``fakeram7_256x32``
     - one port
     - 8.36 x 42.0
     - 969
   * - ``fakeregfile_64x64``
     - one read, one write
     - 8.36 x 28.0
     - 796

The wrapper also knows ``fakeram7_2048x39``, ``fakeram7_256x34``, ``fakeram7_64x21``,
``fakeram7_64x25``, ``fakeram7_64x28``, ``fakeregfile_128x64`` and
``fakeregfile_32x46``, which no RAM of either configuration picks today.

The platform's Verilog views of these macros are blackboxes or placeholders (a
write ORs the data into the word), so the behavioural models in ``rtl/common`` (one
file per macro used) define their function as follows. A one-port macro
reads when ``ce_in`` is set and ``we_in`` is clear, and its output holds through
write and idle cycles. A register file writes the bits set in ``wmask_in`` and a read
of the row written in the same cycle returns the old contents. Both match the
wrappers, so a macro bought for tape-out must hold its output in the same way, or
the wrapper needs a hold register. ``syn/tb_ram_map.sv`` checks the mapped wrappers
against a plain array model in Icarus (``iverilog -g2012 -DSYNTHESIS`` with the
models). The I-cache unit testbench also passes with ``SYNTHESIS`` defined and the
models, at both sizes. The models are not in ``rtl/cfe_ifu.f``, so any tool that reads
the RTL with ``SYNTHESIS`` defined must add them, as ``make elab`` does, or read the
macros' Liberty files as blackboxes, as the synthesis scripts do.

Full-size mapping
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM (instances)
     - Depth x width
     - Macro, rows x columns
     - Macros
   * - I-cache data, ``u_icache.g_data[0..7].u_data_ram``
     - 256 x 256
     - ``fakeram7_256x256``, 1 x 1
     - 8
   * - I-cache tags, ``u_icache.g_tag[0..3].u_tag_ram``
     - 256 x 36
     - ``fakeram7_128x64``, 2 x 1
     - 8
   * - micro-op cache data, ``u_uop_cache.u_store.g_way[0..7].u_data_ram``
     - 64 x 984
     - ``fakeram7_64x256``, 1 x 4
     - 32
   * - micro-op cache tags, ``u_uop_cache.u_store.g_way[0..7].u_tag_ram``
     - 64 x 102
     - ``fakeram7_128x64``, 1 x 2
     - 16
   * - BTB banks, ``u_nfp.g_btb_way[0..3].u_way.g_bank[0..1].u_ram``
     - 512 x 129
     - ``fakeram7_256x256``, 2 x 1
     - 16
   * - TAGE banks, ``u_dirp.g_tage[0..5].g_table.u_table.g_bank[0..1].u_ram``
     - 256 x 26
     - ``fakeram7_256x32``, 1 x 1
     - 12
   * - bimodal banks, ``u_dirp.u_bimodal.g_bank[0..1].u_ram``
     - 512 x 16
     - ``fakeram7_256x32``, 2 x 1
     - 4
   * - indirect target table, ``u_rasind.u_itt.g_bank[0..1].u_ram``
     - 256 x 60
     - ``fakeram7_128x64``, 2 x 1
     - 4
   * - patch RAM, ``u_patch.g_image[0..1].g_bank[0..3].u_ram``
     - 128 x 64
     - ``fakeram7_128x64``, 1 x 1
     - 8
   * - direction checkpoints, ``u_dirp.u_ckpt``
     - 48 x 277
     - ``fakeregfile_64x64``, 1 x 5
     - 5
   * - direction metadata, ``u_dirp.u_meta``
     - 48 x 284
     - ``fakeregfile_64x64``, 1 x 5
     - 5
   * - next-fetch metadata, ``u_nfp.u_meta``
     - 48 deep, the BTB metadata of a block
     - ``fakeregfile_64x64``, 1 x 5
     - 5

That is 123 macros, as the netlist of the last run counts them. The indirect-predictor metadata (``u_rasind.u_meta``, 48 x 80) and
the RAS checkpoints (``u_rasind.u_ras_ckpt``, 48 x 52, and ``u_rasind.u_ras_below``,
48 x 47) are under 4,096 bits and stay in flops.

Results
-------

Figures are from a complete ``make synth`` at full size of the RTL as it stands,
run at ``SYNTH_JOBS=2`` on a machine shared with other jobs. The design meets the
clock with no failing end point, 840,752 cells, 89,393 flops and 123 macros. The
worst flop end point is the micro-op cache's compaction carry
(``u_stream.u_compact.carry_q``, +237.1 ps, 42 levels), reached from the redirect
input through the micro-op queue. The decode clock gate's latch shows +35.7 ps,
against its opening edge (see Closest paths).

The same run on the tree before the conditional branch length fix, the two-entry
return stack checkpoint, the loop predictor's slot order and the shared tag read
gave +4.7 ps at the latch and +265.3 ps at the FTQ's ``pd_held_q`` as its worst
flop end point, with 809,749 cells. The second checkpoint array adds about 20,700
cells to ``u_rasind``. Before the queue's ready was fixed, the full run missed the
clock by 60.5 ps, with a total of -5,680.3 ps over 562 end points. The run before the redirect latency
changes (first lookup from the restart address, kept head of a pre-decode
redirect), the queue store behind the RAM wrappers and the tagged table index
change met timing with +46.2 ps, no failing end point and 794,329 cells. On that run the same path had +106.4 ps at
``pd_held_q``. The run before the predictor and fill buffer changes below gave
-442.2 ps, a total of -2,757,415.4 ps and 8,993 failing end points. The earlier
flow, one Yosys process for the whole design, reported -776.2 ps on the RTL before
this work.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
     - Total negative slack (ps)
     - Failing end points
   * - ``u_uop_cache``
     - 300,480
     - 22,315
     - 48
     - +237.1
     - 0
     - 0
   * - ``u_ftq``
     - 78,821
     - 8,724
     - 0
     - +352.8
     - 0
     - 0
   * - ``u_uop_queue``
     - 122,640
     - 15,225
     - 0
     - +770.9
     - 0
     - 0
   * - ``u_icache``
     - 82,214
     - 13,021
     - 16
     - +649.3
     - 0
     - 0
   * - ``u_nfp``
     - 56,740
     - 5,994
     - 21
     - +396.5
     - 0
     - 0
   * - ``u_rasind``
     - 69,571
     - 10,628
     - 4
     - +438.6
     - 0
     - 0
   * - ``u_decode``
     - 42,485
     - 4,622
     - 0
     - +678.1
     - 0
     - 0
   * - ``u_patch``
     - 31,242
     - 4,344
     - 8
     - +910.6
     - 0
     - 0
   * - ``u_dirp``
     - 27,451
     - 2,045
     - 26
     - +365.2
     - 0
     - 0
   * - ``u_useq``
     - 16,145
     - 1,562
     - 0
     - +738.1
     - 0
     - 0
   * - ``u_predecode``
     - 12,879
     - 875
     - 0
     - +1,174.0
     - 0
     - 0
   * - ``u_dec_clk_gate``
     - 3
     - 0
     - 0
     - +35.7
     - 0
     - 0
   * - top-level logic
     - 81
     - 38
     - 0
     - +723.2
     - 0
     - 0
   * - outputs (``ports``)
     -
     -
     -
     - +1,307.6
     - 0
     - 0
   * - whole design
     - 809,904
     - 86,287
     - 123
     - 0.0
     - 0
     - 0

Cells are standard cells only, macros are counted apart. There is no
combinational path from an input to an output.

Against the first run, the micro-op queue went from 181,678 to 109,037 cells and
from 14,049 to 11,593 flops (banked storage of compact micro-ops, no array over
1,016 bits), and the micro-op cache from 72 to 48 macros (compact micro-ops in the
data ways, 123 bits instead of 219). Reading the queue store through the RAM
wrappers a cycle ahead then added the read registers, the write-first copies and
a copy of the record before the head (121,422 cells and 15,225 flops).

Paths fixed since the first run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* FTQ, ``pd_held_q`` (was -712.4 ps). Pre-decode and micro-op cache redirects act
  from a register, and the override flush is decided for both outcomes of the fetch
  handshake from flops, with ``fetch_take`` as the last gate. Now +106.4 ps.
* I-cache, ITLB ``used_q`` (was -261.7 ps). Hits update the replacement bits a
  cycle late from registered matches, ``csr_i`` is registered at the top, and the
  free request slot is written every cycle. Now +764.5 ps.
* Outputs (was -755.1 ps and 1,825 input-to-output paths). ``uop_o``,
  ``events_o`` and the APB response leave flops.
* Decode, sequencer start (was -205.7 ps alone). The start leaves from the decode 2
  registers (+2,321.2 ps in the second run).
* Patch CAM. It passed alone by 73.8 ps and passes in the full design, where the
  worst path through it ends in the patch RAM enables with +821.8 ps.
* Return stack ``stack_q``, global history ``u_ghist.hist_q`` and micro-BTB update
  (were -442.2, -340.6 and -4.9 ps, 74 levels at worst). The paths started at
  ``p2_btb_q`` and ran through the P2 walk over a window's four branches and the
  direction predictor into the history folds. From there they went through the
  tagged table index, the table read stall, the FTQ's ``adv_o`` and the P2 fire
  into every speculative update. The folds reach the index only after a repair,
  but the push and the repair shared one shift, so the walk stayed on that path
  in the netlist. The push and the repair now shift folds of their own, and the
  lookup takes the repaired ones. The return stack also writes a P2 push one
  cycle later from a register, and the top and the checkpoint read past that
  register. The walk now drives the stack pointer and that register, not the
  write enables of all 32 entries. Now +418.4 ps in ``u_rasind``, +403.6 ps in
  ``u_dirp`` and +459.6 ps in ``u_nfp``.
* Micro-op cache fill buffer, ``asm_q`` (was -34.4 ps, 69 levels). The fill valid
  comes late from the FTQ's ``cptr_q`` through the micro-op queue's ready and
  decode. The next assembly state is now built from flops for both values of the
  valid, which selects one of them last. The unit's worst end point is now a
  register of the stream compaction (+127.9 ps).

* FTQ ``pd_held_q`` and micro-op cache stream compaction ``carry_q`` (were -60.5
  and -31.2 ps, 71 and 68 levels). The paths started at the FTQ's ``wptr_q``,
  which masks ``p2_done_o`` with the entries in use, and ran through the queue's
  P2 check of every micro-op cache lane into ``uc_ready_o``. The check picked a
  lane's done bit with a compare loop over the 48 FTQ entries, which Yosys mapped
  to a priority chain of about 1,100 ps. The bit is now indexed directly. The path
  from ``wptr_o`` now ends in the queue store with +820.6 ps, and the two end
  points are reached from the redirect input with +270.4 and +299.7 ps. The
  ``rate_loop_*``, ``routine_rate_*`` and ``latency_*`` tests report the same
  cycle counts and TARGET lines as before the change.

The return stack, history and fill buffer changes keep the behaviour cycle for
cycle. Yosys proves the new history and fill buffer equivalent to the previous RTL
(``equiv_make``, ``equiv_simple`` and ``equiv_induct``), and a random simulation of
400,000 cycles compared the return stack with its previous version. Neither check is
kept in the repository. The predictor and micro-op cache unit tests pass, and the
top-level tests of the predictor (``smoke``, ``random_*`` and ``redirects_*`` of
``call_heavy``, ``switch_table`` and ``rand_s1``, ``ras_overflow_fast``,
``shared_window_share`` and the ``rate_loop_*`` tests among them) report the same
cycle counts and TARGET lines as before.

Closest paths
~~~~~~~~~~~~~

* Micro-op cache ``u_stream.u_compact.carry_q`` (+237.1 ps, 42 levels), from
  ``redirect_i`` through the micro-op queue.
* FTQ (+352.8 ps) and direction predictor (+365.2 ps), on the paths from the
  next-fetch predictor's P2 registers.
* The decode clock gate's enable latch (``DLLx1``, open while the clock is low).
  OpenSTA checks its D pin against the opening edge, 1,502.5 ps after the 60 ps
  uncertainty, and the enable from pre-decode's ``s1_end_q`` arrived at 1,498 ps
  in the run before the last changes, which showed as +4.7 ps with no time
  borrowed (+35.7 ps in the last run). The latch may borrow up to
  1,551.4 ps (half the period less its 11.1 ps setup time), so the latest arrival
  it accepts is 3,053.9 ps and the real margin was about 1,556 ps. OpenSTA infers no
  clock gating check on the AND gate behind the latch.

Layout
------

``make pnr`` runs the stock OpenROAD flow (ORFS, platform asap7) from
``syn/config.mk`` and ``syn/constraints.sdc``. The flow's synthesis of the
reduced-size wrapper ``cfe_ifu_small`` gives 589,294 cells and 36 macros, far past
40,000 cells, so the units are laid out one by one. Each run takes the unit
module as ``DESIGN_NAME`` and sets its ``Cfg`` parameter to ``CfeSmallCfg`` through the
flow's ``VERILOG_TOP_PARAMS``. Every unit port gets the port budgets of the SDC, a
third of the cycle as the maximum delay and 40 ps as the minimum. Paths that cross
units are therefore timed by ``make synth`` only.

The direction predictor is laid out at full size instead (``CFE_FULL_SIZE_UNITS``
in ``syn/config.mk``). At the reduced size its twelve tagged table banks, two
bimodal banks and the checkpoint and metadata RAMs are all under 4,096 bits, so
they stay in flops. The flow's synthesis then gives 76,154 cells, 12,538 of them
flops. A Yosys run that keeps the hierarchy puts 58 % of the unit's logic in these
arrays and 25 % in the global history, which has the same size in both
configurations. At full size the arrays are 26 macros and the unit has 27,481
cells, under the limit, and the layout covers the design as it is built.

* ``make pnr`` lays out the units of ``PNR_DESIGNS`` in turn, smallest first. A unit
  with more than ``PNR_MAX_CELLS`` (40,000) cells after synthesis is not laid out
  and fails the target, because 60,000 cells take about 18 GB in the router.
* ``make pnr PNR_DESIGNS=cfe_ftq`` lays out one unit, and ``PNR_DESIGNS=cfe_ifu_small``
  takes the whole wrapper.
* ``make pnr PNR_TARGET=synth`` stops every run after the flow's synthesis.
* ``PNR_CORES`` (default 4) sets the threads of the flow.

The flow writes its logs, reports and results under ``build/pnr/*/asap7/UNIT/base``.
When every unit has run, ``syn/pnr_report.tcl`` is run in OpenROAD for each of them.
It loads the final database with its extracted parasitics and writes the cells,
macros, area, routed nets, router DRC count, and the setup and hold worst slack and
TNS at the WC and BC corners to ``cfe_summary.txt`` in the unit's report folder,
which the target prints. The DRC count is read from the router's report and must
match the last count in the router's log. Only nets with two or more pins count as
nets to route. The target fails after the last unit on a missing file, a line of
the DRC report it cannot parse, an unrouted net, a DRC violation or negative slack.
The worst paths of a failing check are written to ``cfe_failing_paths.rpt``.

Flow settings
~~~~~~~~~~~~~

Three settings differ from the flow's defaults:

* ``SYNTH_MEMORY_MAX_BITS`` is 19,456. Yosys turns the four case tables of the
  microcode ROM into read-only memories of up to 512 x 38 bits, which map to logic.
  The RAM wrappers put every writable array over 4,096 bits in macros.
* Timing repair may add hold buffers up to the instance count instead of 20 % of it
  (``syn/pnr_hold.tcl``, run before CTS and global routing). Every data input
  reaches its flops with the 40 ps minimum delay against a propagated clock tree
  of 100 to 170 ps, so hold repair puts a chain of buffers on most input bits. The
  pre-decoder needed 3,605 of them, and the default limit stopped at 2,474.
* ``HOLD_SLACK_MARGIN`` is 15 ps, because hold is repaired on estimated parasitics
  and the detailed routes can take a few picoseconds off the fast-corner slack.

Results
~~~~~~~

Figures are from ``make pnr`` on the RTL as it stands, on a machine shared with other
jobs. Cells are standard cells after layout, hold buffers included, and the area
is their own area without the macros. Slack is the worst slack in ps, with the TNS
after it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (synthesis / layout)
     - Macros
     - Area (um²)
     - Routed nets
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Run time
   * - ``cfe_predecode``, first run
     - 11,251 / 15,332
     - 0
     - 1,665.7
     - 15,674 of 15,674
     - 0
     - +182.7 / 0
     - +58.5 / 0
     - +870.6 / 0
     - -1.4 / -3.1
     - 82 min
   * - ``cfe_predecode``, with the hold margin
     - 11,251 / 16,461
     - 0
     - 1,748.0
     - 16,803 of 16,803
     - 0
     - +166.9 / 0
     - +92.1 / 0
     - +846.5 / 0
     - +13.5 / 0
     - 39 min
   * - ``cfe_ftq``
     - 13,861 / 22,147
     - 0
     - 2,351.4
     - 22,605 of 22,605
     - 0
     - +20.9 / 0
     - +62.6 / 0
     - +534.4 / 0
     - +12.2 / 0
     - 148 min
   * - ``cfe_useq``
     - 16,816 / 26,225
     - 0
     - 2,731.2
     - 26,854 of 26,854
     - 0
     - +35.1 / 0
     - +20.0 / 0
     - +563.2 / 0
     - +10.4 / 0
     - 68 min (routing on)

The FTQ ran with three threads next to two other layouts and several simulation
builds, and its detailed routing alone took 134 min. After global routing its
closest path was the combinational path from ``redirect_i`` to ``restart_pc_o``
with +0.4 ps, which ended at +20.9 ps after detailed routing.

The sequencer's first detailed routing was killed by the kernel's out-of-memory
handler at 6.6 GB, beside two other layouts. The second started again from its
global routing database and needed eight passes, from 6,972 violations after the
first to none, with a peak of 9.3 GB. Its time is that of the routing and the
steps after it.

The first run of the pre-decoder repaired hold without a margin and ends 1.4 ps
short at the fast corner. The failing paths are flop to flop inside the unit, with
the 60 ps clock uncertainty on the hold check:

* ``s1_cti_q[13]`` to ``slot_wb_o[13]`` through one AND4 gate (-1.4 ps),
* ``carry_end_q[1]`` to itself through an OA21 and an AO31 gate (-0.7 ps).

These are not RTL faults. We added the 15 ps hold margin for them and laid the
pre-decoder out again from CTS, with 4,736 hold buffers. That run passes every
check. Its run time adds the synthesis and placement of the first run (10 min) to
its own 29 min, and the first run routed while the machine was more heavily
loaded.

Units without a complete layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Figures after global routing are the flow's own (``5_global_route.rpt``), with
parasitics estimated from the global routes.

* ``cfe_dirp`` at full size (27,481 cells and 26 macros after synthesis) reached
  detailed routing. The router had grown to 9.1 GB in its first pass, with two
  other layouts on the machine, and the run was stopped there. After global routing
  the unit had 39,736 cells, hold was met with +13.4 ps and setup missed by 11.9 ps
  (TNS -24.4 ps) at the slow corner. The two failing end points are the outputs
  ``stall_o`` and ``p0_loop_exit_o``.
* ``cfe_rasind`` (20,514 cells after synthesis) met setup with +597.0 ps and hold
  with +15.0 ps after global routing. Its detailed routing reached 7.9 GB with
  5,322 violations after the first pass and was stopped to free the machine.
* ``cfe_decode`` (44,010 cells) and ``cfe_icache`` (117,616) are over
  ``PNR_MAX_CELLS`` after the flow's synthesis at the reduced size. The flow's
  synthesis of ``cfe_uop_cache`` was stopped to free the machine.
* ``cfe_nfp``, ``cfe_patch`` and ``cfe_uop_queue`` were not reached in the time.
* The whole wrapper ``cfe_ifu_small`` (589,294 cells). Its synthesis in the flow
  took 113 min, most of it in ABC.

Direction predictor timing
~~~~~~~~~~~~~~~~~~~~~~~~~~

Both failing outputs are combinational from ``p0_pc_i``. The table read stall
compares the bank of each P0 table index with the head of a full training write
buffer, and the loop predictor's exit mark follows its P0 tag match. With a third
of the cycle as the port budget on each side, these paths have 1,002 ps for their
logic, and after CTS the worst of them had 1.4 ps left.

The clock reaches the macros and registers up to 517 ps after the clock pin at the
slow corner and about 320 ps at the fast corner, against 183 to 224 ps at the slow
corner in the sequencer. The macro clock tree has sink wires of 288 um on average,
and CTS delays the register tree to match it. An input bit then needs about 350 ps
of hold buffers at the fast corner against the 40 ps minimum input delay. Repair placed some of them on ``p0_pc_i`` ahead of
its branches, and that took the two outputs below zero. Smaller macro clusters
(``-macro_clustering_size 2``, a diameter of 30 um) made the skew worse, and
``-delay_buffer_derate 0`` did not change the tree.

In the full design the same paths run from the next-fetch predictor's P0 logic
back into it, and ``make synth`` times them end to end with positive slack. We see
two ways to pass the unit layout without touching the budgets:

* stall a read on a full write buffer whatever its bank, which takes ``p0_pc_i``
  out of ``stall_o`` and costs a cycle on some reads,
* keep a setup margin in hold repair, so that hold buffers go on the branches to
  the registers and not on the shared input nets.

What was not run
----------------

* Layout of the units under Units without a complete layout.
* The fast corner, hold timing and reset recovery.
* The flow's complete ABC script at full size.
