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
   * - micro-op queue banks, ``u_uop_queue.u_store.g_bank[0..7].u_ram``
     - 64 x 218
     - ``fakeregfile_64x64``, 1 x 4
     - 32

That is 155 macros, as the netlists of the last full run and of the queue run
after it (see Micro-op queue breakdown) count them. The indirect-predictor metadata (``u_rasind.u_meta``, 48 x 80) and
the RAS checkpoints (``u_rasind.u_ras_ckpt``, 48 x 52, and ``u_rasind.u_ras_below``,
48 x 47) are under 4,096 bits and stay in flops.

Results
-------

A complete ``make synth`` at full size of the current RTL meets the clock with
no failing end point and no combinational path from an input to an output:
701,479 cells, 75,773 flops and 155 macros, worst slack +237.2 ps at the FTQ's
``first_p2_o`` flop, on a path across units from a micro-op cache data RAM
output. The micro-op cache's own worst end point is at +289.9 ps, the
next-fetch predictor's at +386.6 ps and the sequencer's at +755.6 ps. The tables
below are from the run before the timing changes of the layout round (673,964 cells, worst flop end point +96.3 ps at the micro-op
cache's data RAM address, on a path from ``redirect_i`` through the instruction
cache). These figures move by tens to hundreds of picoseconds between mappings
of the same RTL.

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
     - 148,696
     - 14,500
     - 48
     - +96.3
     - 0
     - 0
   * - ``u_ftq``
     - 89,658
     - 8,857
     - 0
     - +232.4
     - 0
     - 0
   * - ``u_rasind``
     - 96,856
     - 15,664
     - 4
     - +412.5
     - 0
     - 0
   * - ``u_icache``
     - 88,926
     - 13,047
     - 16
     - +655.6
     - 0
     - 0
   * - ``u_nfp``
     - 61,211
     - 6,562
     - 21
     - +514.5
     - 0
     - 0
   * - ``u_uop_queue``
     - 47,068
     - 1,848
     - 32
     - +635.8
     - 0
     - 0
   * - ``u_decode``
     - 42,474
     - 4,622
     - 0
     - +661.8
     - 0
     - 0
   * - ``u_patch``
     - 31,505
     - 4,344
     - 8
     - +1179.5
     - 0
     - 0
   * - ``u_dirp``
     - 29,210
     - 2,330
     - 26
     - +324.5
     - 0
     - 0
   * - ``u_useq``
     - 15,813
     - 1,570
     - 0
     - +713.9
     - 0
     - 0
   * - ``u_predecode``
     - 22,439
     - 916
     - 0
     - +1141.5
     - 0
     - 0
   * - ``u_dec_clk_gate``
     - 3
     - 0
     - 0
     - +274.8
     - 0
     - 0
   * - ``cfe_ifu_top``
     - 105
     - 43
     - 0
     - +580.2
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

Micro-op cache area
~~~~~~~~~~~~~~~~~~~

In the full-size ``make synth`` of the design before the changes below, the
micro-op cache logic was 300,480 cells and 22,315 flops beside its 48 macros,
3.7 times the logic of the instruction cache. We broke it down by part with
``syn/synth.tcl`` itself, naming each part as the top of a run of its own
(``SYNTH_TOP=cfe_uop_cache`` with ``SYNTH_UNIT`` set to ``cfe_uop_cache`` and to
``u_stream``, and ``SYNTH_TOP=cfe_uc_compact``). The store and fill buffer row is
the rest of the unit. The structure columns count bits in Yosys' generic netlist with the
hierarchy kept (``stat -width`` after ``memory_map``, before mapping), with a
multiplexer counted in 2-input multiplexer bits. These runs are not kept in the
repository.

.. list-table:: Micro-op cache before the changes
   :header-rows: 1

   * - Part
     - Cells
     - Flops
     - Mux bits
     - Compare bits
     - Largest structures
   * - front end and S1 (``cfe_uop_cache`` logic)
     - 8,573
     - 236
     - 2,282
     - 602
     - per-way slot predicates beside the tag compare
   * - data stage S2 (``cfe_uc_stream``)
     - 8,694
     - 363
     - 27,634
     - 296
     - way select of the 24 stored micro-ops
   * - compaction (``cfe_uc_compact``)
     - 135,340
     - 3,303
     - 89,672
     - 2,103
     - 15 lanes and carry entries that each select one of 24 full micro-ops
       (219 bits), carry of 7 full micro-ops
   * - store and fill buffer (``cfe_uc_store``, ``cfe_uc_fill_buffer``)
     - 147,873
     - 18,413
     - 144,668
     - 14,247
     - source lines (11,264 flops and a 10-bit compare for each of 1,024
       records), whole-array write multiplexers of the source lines, fill
       buffer slots that each select one of 8 lanes, data write select
   * - whole unit
     - 300,480
     - 22,315
     - 264,256
     - 17,248
     - 48 macros

The changes keep every feature, width and rate:

* The source lines are kept as own and next records of way and set bits 7 to 5
  (6 bits each, 4,608 bits in all), because the micro-op cache set gives the
  other set bits (see the micro-op cache notes, Source lines). A record is
  written with one enable per set and way.
* The data stage and the compaction buffer move stored micro-ops. Five fields
  that the cache never needs (``ftq_idx``, ``pred_taken``, ``fault``,
  ``from_rom``, ``from_patch``) are written as zero by the fill buffer, so 111
  bits of a micro-op are carried. The carry keeps its block once, and the 8
  output lanes rebuild ``ftq_idx``, ``pred_taken``, ``pc`` and ``pred_target``.
* S2 moves the packet down by whole lines through the one-hot way vectors of
  its places, and the compaction buffer shifts the result by the slot offset
  within a line (three stages instead of five). Lanes and carry pick from the
  first 15 outputs.
* The fill buffer rotates an incoming group to its fill count once, so each slot
  takes one rotated lane.
* The way select of S2 and the data write of a fill are one-hot AND-OR selects.

The unit figures after the changes come from ``make synth-units
SYNTH_UNITS=u_uop_cache`` in a copy of that full run. The compaction buffer and
the fill buffer were mapped again alone as above, and the third row is the rest
of the unit.

With the new unit netlist, ``make synth-sta`` passes with no failing end point.
The micro-op cache's worst end point is ``mark_age_q`` in the top of the unit
(+563.0 ps, 36 levels), reached from ``redirect_i`` through the micro-op queue,
and the design has 682,941 cells, 81,502 flops and 123 macros. The unit's logic
is now 1.7 times that of the instruction cache.

.. list-table:: Micro-op cache after the changes
   :header-rows: 1

   * - Part
     - Cells
     - Flops
   * - compaction (``cfe_uc_compact``)
     - 45,797
     - 2,644
   * - fill buffer (``cfe_uc_fill_buffer``)
     - 24,349
     - 5,548
   * - front end, S1, S2 and store
     - 72,398
     - 6,232
   * - whole unit
     - 142,544
     - 14,424

Micro-op queue breakdown
~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` maps ``u_uop_queue`` flat, to 122,640 cells and 15,225 flops. For
the split below we ran Yosys on ``cfe_uop_queue`` alone at full size with the
steps of ``syn/synth.tcl`` and the hierarchy kept, which gives 125,983 cells
because ABC cannot merge logic across the sub-module boundaries. The structures
are read from the same run before mapping.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Flops
     - Main structures
   * - Entry banks, 8 ``cfe_ram_1r1w`` of 8 x 127 bits
     - 50,048
     - 10,168
     - 8,128 storage flops with their write enables, and per bank an 8-to-1 row
       read, a read register and a write-first copy
   * - Record banks, 8 ``cfe_ram_1r1w`` of 2 x 96 bits
     - 14,368
     - 3,080
     - 1,536 storage flops, and per bank a read register and a write-first copy
   * - ``cfe_uop_queue_store`` outside the banks
     - 34,788
     - 48
     - write selection (8 banks, 8-to-1 of 219 bits), read rotation (8 lanes,
       8-to-1 of 127 bits), record write selection (72 2-to-1 muxes of 96 bits),
       record selection (8 lanes, 8-to-1 of 96 bits, 72 4-bit compares)
   * - ``cfe_uop_queue``
     - 26,779
     - 1,929
     - output register (1,752 flops), pass-through and source selection (64 2-to-1
       muxes of 219 bits), window compares of the record starts (14 of 43 bits),
       pointers and control
   * - Total
     - 125,983
     - 15,225
     -

A bank of 8 rows in flops costs about 49 cells per bit of its width, so storage
and its networks are four fifths of the queue.

With the PC and target in every entry, banks of 64 rows in register-file macros
and the output taken from the bank read registers (see Micro-op cache and
delivery, Micro-op queue), the same hierarchical run gives the figures below.
They were taken before the last change to the group count, which adds 28 cells
in the flat run.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Flops
     - Macros
     - Main structures
   * - Entry banks, 8 ``cfe_ram_1r1w`` of 64 x 218 bits
     - 9,776
     - 1,752
     - 32
     - per bank a write-first copy, its compare and the read select
   * - ``cfe_uop_queue_store`` outside the banks
     - 27,295
     - 0
     - 0
     - write selection (8 banks, 8-to-1 of 219 bits), read rotation (8 lanes,
       8-to-1 of 218 bits)
   * - ``cfe_uop_queue``
     - 11,173
     - 79
     - 0
     - source selection, pointers, counts and control
   * - Total
     - 48,244
     - 1,831
     - 32
     -

The block records, the record networks, the output register and the
pass-through are gone. The two selections of 8 lanes are now most of the queue.

``make synth-units SYNTH_UNITS=u_uop_queue`` on top of the last full run maps
the queue flat to 45,794 cells, 1,831 flops and 32 ``fakeregfile_64x64`` macros,
with no array left in flops. The whole design then has 764,031 cells, 75,999
flops and 155 macros and meets the clock with no failing end point. The queue's
worst end point is ``state_q`` with +959.3 ps, reached from ``redirect_i``, and
no end point in the queue, the macro pins included, has less. The worst end point
of the micro-op cache is still ``u_stream.u_compact.carry_q``, reached from
``redirect_i`` through the queue, now with +384.5 ps (38 levels) against +237.1 ps
(42 levels). The paths from ``uop_ready_i`` end at the read enables of the
macros, and no port reaches their read addresses.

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

* Micro-op cache ``mark_age_q`` (+563.0 ps, 36 levels), from ``redirect_i``
  through the micro-op queue. Before the area changes its closest end point was
  ``u_stream.u_compact.carry_q`` (+237.1 ps, 42 levels) on the same path.
* FTQ (+352.8 ps) and direction predictor (+365.2 ps), on the paths from the
  next-fetch predictor's P2 registers.
* The decode clock gate's enable latch (``DLLx1``, open while the clock is low).
  OpenSTA checks its D pin against the opening edge, 1,502.5 ps after the 60 ps
  uncertainty, and the enable from pre-decode's ``s1_end_q`` arrived at 1,498 ps
  in the run before the last changes, which showed as +4.7 ps with no time
  borrowed (+274.8 ps in the current run). The latch may borrow up to
  1,551.4 ps (half the period less its 11.1 ps setup time), so the latest arrival
  it accepts is 3,053.9 ps and the real margin was about 1,556 ps. OpenSTA infers no
  clock gating check on the AND gate behind the latch.

Layout
------

``make pnr`` runs the stock OpenROAD flow (ORFS, platform asap7) from
``syn/config.mk`` and ``syn/constraints.sdc``. The flow's synthesis of the
reduced-size wrapper ``cfe_ifu_small`` gives 589,294 cells and 36 macros, far past
40,000 cells, so the units are laid out one by one. Each run takes the unit
module as ``DESIGN_NAME`` and sets its ``Cfg`` parameter through the flow's
``VERILOG_TOP_PARAMS``, at the size given in the table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Reason
   * - ``cfe_predecode``, ``cfe_useq``, ``cfe_ftq``, ``cfe_patch``
     - reduced (``CfeSmallCfg``)
     - under 40,000 cells at that size
   * - ``cfe_dirp``
     - full (``CfeDefaultCfg``)
     - its arrays are macros only at full size (27,481 cells, 26 macros)
   * - ``cfe_icache``, ``cfe_rasind``, ``cfe_nfp``
     - layout size (``CfeLayoutCfg`` in ``syn/cfe_layout_pkg.sv``)
     - full-depth RAMs as macros, flop structures at the reduced size
   * - pieces of ``cfe_uop_queue`` and ``cfe_uop_cache``
     - layout size
     - over 40,000 cells as one layout at every size, see Layout pieces below
   * - pieces of ``cfe_decode``
     - no size parameter
     - 44,010 cells as one layout, see Layout pieces below

The layout size starts from the full size and takes the reduced size for the
fields that only size flop structures. The depths of the RAM macros stay as
built.

.. list-table::
   :header-rows: 1

   * - Field
     - Layout size
     - Full size
   * - ``itlb_entries``, ``mshr_entries``, ``ic_ways``
     - 4, 2, 2
     - 48, 8, 4
   * - ``ftq_entries``
     - 8
     - 48
   * - ``ras_entries``, ``ubtb_entries``
     - 8, 8
     - 32, 64
   * - ``btb_ways``
     - 2
     - 4
   * - ``uc_ways``
     - 4
     - 8

At the reduced size the direction predictor's twelve tagged table banks, two
bimodal banks and the checkpoint and metadata RAMs are all under 4,096 bits, so
they stay in flops. The flow's synthesis then gives 76,154 cells, 12,538 of them
flops. At full size the arrays are 26 macros and the layout covers the design as
it is built.

The I-cache has 117,616 cells at the reduced size, where its tag and data arrays
are flops, and 82,214 at full size. A unit-alone ``make synth TOP=cfe_icache``
puts 20,673 of them in the cache itself (with 16 macros), 25,282 in the 48-entry
ITLB, 24,240 in the eight miss buffers and 11,736 in the response queue. The
layout size keeps the full-size sets (256, so the tag and data RAMs stay macros).
The flow's synthesis then gives 31,494 cells and 8 macros. With four ways it gave
41,621 cells.

The other units were synthesized in the flow with
``make pnr PNR_DESIGNS=UNIT PNR_TARGET=synth``, and the variants named below with
the flow's own ``synth`` target and the variable given. The return stack keeps its
512-entry ITT in macros, and its per-block checkpoint, metadata and commit
arrays shrink with ``ftq_entries``. The next-fetch predictor keeps the 1,024 BTB
sets in macros. Its micro-BTB and per-block state alone took it to 41,413 cells,
so the BTB also takes two ways.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Full size (``make synth``)
   * - ``cfe_rasind``
     - 18,500
     - 3,034
     - 4
     - 96,510
   * - ``cfe_nfp``
     - 35,437
     - 4,932
     - 8
     - 57,871
   * - ``cfe_uop_queue``
     - 44,303
     - 1,831
     - 32
     - 45,794
   * - ``cfe_uop_cache``
     - 108,638
     - 11,597
     - 24
     - 142,008
   * - ``cfe_decode``
     - 44,010
     - 4,622
     - 0
     - 42,882

The micro-op queue and the micro-op cache are over 40,000 cells at the layout
size, and the decoder has no size parameter. With the flow's area mapping
(``ABC_AREA=1``) the queue still has 40,523 cells. These three units are laid out
in pieces.

Layout pieces
~~~~~~~~~~~~~

A piece is one sub-module instance of a unit with the pieces below it cut out,
or the unit itself with its pieces cut out (the ``_ctrl`` piece). The pieces are
listed in ``syn/pieces.mk`` with their unit, the path of one instance and the
modules cut out of them, and ``PNR_DESIGNS`` names them like units. A piece run
gives the flow its unit as ``DESIGN_NAME`` and its own name as ``CFE_PIECE``,
which names the result folders, the budget file in ``syn/budgets`` and the clock
tree entry in the SDC. Only the micro-op cache is laid out in pieces. The
decoder (44,010 cells) and the queue (45,396) are laid out whole, as units.

The flow reads the whole unit at its size, because a piece takes its parameters
and types from the unit (the tag type of the micro-op cache ways, for example).
``syn/pnr_piece.tcl`` runs in the flow's canonicalize step. It gives the piece's
instance module the unit's name, so that the later steps find their top, and
flattens everything in it except the cut modules. The cut modules are mapped to
gates with the generic steps of a synthesis, and two rounds of ``opt_hier`` carry
their constants, unused pins and tied pins into the piece as a flat synthesis of
the unit would. The pins of every cut instance then become ports of the piece,
named after the instance and the pin, except the clock and reset, which are the
piece's own.

The cuts fall where a piece port is driven or taken by logic on one side and a
flop on the other, so no net runs straight from one cut pin to another. Such a
feedthrough gets the same boundary time on both sides and fails by the clock
uncertainty whatever its slack. The compaction keeps its steering fields (unit,
last, slot) and block fields, and the other 102 bits of each micro-op go through
three identical 34-bit slices (``cfe_uc_slice``), laid out once. The fill
buffer's micro-op storage is ``cfe_uc_fill_data``. The unit forms the store's
port state (busy, tags lost, shared tag, fill write) from the store's exported
valid and ready bits, so no path enters the store and leaves it in the same
cycle.

.. list-table::
   :header-rows: 1

   * - Piece
     - Instance
     - Cut out
     - Cells
     - Ports
     - Macros
   * - ``cfe_uop_cache_ctrl``
     - ``cfe_uop_cache``
     - slices, store
     - 35,080
     - 14,093
     - 0
   * - ``cfe_uc_slice``
     - ``u_lookup.u_stream.u_compact.g_slice[0].u_slice``
     - none
     - 10,981
     - 1,107
     - 0
   * - ``cfe_uc_store``
     - ``u_store``
     - fill data
     - 32,216
     - 10,300
     - 24
   * - ``cfe_uc_fill_data``
     - ``u_store.u_fill_buffer.u_data``
     - none
     - 19,016
     - 3,963
     - 0

The cells and macros are from ``make pnr PNR_DESIGNS=PIECE PNR_TARGET=synth``
(``synth_stat.txt``). The fill-data piece keeps 576 flops that always hold zero,
because the piece does not see its constant inputs. The unit piece has more
ports than two-track spacing allows on the edge of its die, so its pins go on
every track, M7 carries pins on its top and bottom edges as well, and its core
utilization is 15 %. The store and fill-data pieces also take pins on every
track.

A piece's layout places the ports of its cut instances on its own edge, as it
does for a unit's ports, and the budgets stand for the wires to the instance.

``make piece-sta`` times the flow's synthesis of every piece against its budgets
(``syn/piece_sta.tcl``, ideal clocks, no wires) and fails on negative slack.

.. list-table::
   :header-rows: 1

   * - Piece
     - WC setup (ps)
     - Worst end point
   * - ``cfe_uop_cache_ctrl``
     - -116.3
     - ``ic_req_blk_o`` from ``first_blk_i``, a pass-through between two unit
       budgets that leaves 30 to 50 ps after the clock uncertainty
   * - ``cfe_uc_slice``
     - +35.1
     -
   * - ``cfe_uc_store``
     - -57.0
     - ``data_rdata_o``, a closed window on the data way read (the full-size
       path from the data RAM through the compaction to ``fetch_ready_o`` has
       less slack than one clock uncertainty)
   * - ``cfe_uc_fill_data``
     - +176.7
     -

The two misses are not from the cuts. The store's would go if the data RAMs
moved into the unit piece, and the unit piece's if the first block went to the
I-cache without passing through the micro-op cache. Neither is built.

* ``make pnr`` lays out every design of ``PNR_DESIGNS`` in its own make job,
  ``PNR_JOBS`` (2) at once with ``PNR_CORES`` (4) threads each, through
  ``syn/pnr_design.sh``, which writes each design's verdict to
  ``build/pnr/status`` and its output to ``build/pnr/DESIGN.log``. The summary at
  the end prints every design's clock tree and sign-off figures and verdict, and
  fails unless every design passed.
* A design past ``PNR_LARGE_CELLS`` (25,000) cells after synthesis waits until no
  other such design is in the flow. The detailed routers of the next-fetch
  predictor and the I-cache (35,437 and 31,494 cells) took 16.9 and 14.6 GB.
* A design past ``PNR_MAX_CELLS`` (50,000) cells is not laid out and fails.
* ``make pnr PNR_DESIGNS=cfe_ftq`` lays out one unit or piece
  (``PNR_DESIGNS=cfe_uc_store``), and ``PNR_DESIGNS=cfe_ifu_small`` takes the
  whole wrapper.
* ``make pnr PNR_TARGET=synth`` stops every run after the flow's synthesis, and
  ``PNR_TARGET=cts`` after clock tree synthesis.

The flow writes its logs, reports and results under ``build/pnr/*/asap7/UNIT/base``.
When every unit has run, ``syn/pnr_clock.tcl`` reports the clock insertion delay
of each unit that reached CTS (``cfe_clock.txt``, earliest and latest sink at each
corner), and ``syn/pnr_report.tcl`` is run for each complete layout. It loads the
final database with its extracted parasitics and writes the cells, macros, area,
routed nets, router DRC count, and the setup and hold worst slack and TNS at the WC
and BC corners to ``cfe_summary.txt`` in the unit's report folder, which the target
prints. The DRC count is read from the router's report and must match the last
count in the router's log. Only nets with two or more pins count as nets to route.
The target fails after the last unit on a missing file, a line of the DRC report
it cannot parse, an unrouted net, a DRC violation or negative slack. The worst
paths of a failing check are written to ``cfe_failing_paths.rpt``.

Port budgets
~~~~~~~~~~~~

The top of the fetch unit keeps a third of the cycle at every port, because the
back end and L2 launch and capture in flops. A unit laid out alone gets budgets
that add up with those of its neighbours along the real paths instead.
``make budgets``, run after a full-size ``make synth``, reads the linked netlists
in OpenSTA (``syn/budgets.tcl``) and gives every unit port a boundary time, which
it writes to ``syn/budgets/UNIT.tcl``. The SDC sets the maximum input delay of an
input port to its boundary time and the maximum output delay of an output port to
the cycle less its boundary time, so the launch side and the capture side of a
cross-unit path sum to the cycle. A port with no timed path in the full design
keeps a third of the cycle.

For each bit the script takes the arrival time at the boundary and the slack of
the worst path through it (at the loads inside the unit for an input, at the
driver for an output). Each side of the boundary keeps one clock uncertainty,
because both are laid out with it. Of the slack left, each side first gets up to
200 ps for the wires and buffers that layout adds whatever the logic depth, and
the rest is shared in proportion to the delay on each side. A bus takes one time
in the window common to its bits, and where its bits have none (a late bit with a
short path beside an early bit with a deep one) each bit gets its own.

A unit whose output is combinational from an input gets the budget of that path
between its two boundary times. The two ends take their times from their own
worst paths, though, so the time between them can be shorter than the path
through the unit, and where the whole path has little slack each of the three
segments needs its own clock uncertainty. The unit-alone synthesis below shows
where this happens.

A piece gets its budgets from a synthesis of its own unit instead
(``make piece-budgets``, ``syn/split_synth.tcl`` and ``syn/split_budgets.tcl``).
Yosys maps the unit at full size with the steps of ``syn/synth.tcl``, keeping the
cut modules of ``syn/pieces.mk`` as hierarchy, and ``opt_hier`` carries the
constants across their boundaries as in the layout flow. OpenSTA times the
hierarchical netlist with the unit's own budgets at the unit's ports, and every
pin of a kept instance gets a boundary time by the rules above. The six decode
lanes are one piece, so a lane port takes the window common to all six. The unit
piece keeps the unit's budgets at the unit's ports, and each cut pin takes the
time of the cut piece's port on both sides, so the two pieces sum to the cycle
along the real path. A piece port wired straight to a cut pin is one net, so the
two share the window common to both, and a unit input wired straight to a cut pin
bounds the cut pin's window by the unit's time. Such a feedthrough gets no time
of its own in the piece. A bit whose window is closed (less slack than one clock
uncertainty) takes the middle of its bounds and is listed in
``build/pieces/UNIT/budgets.log``.

The full design is timed with ideal clocks, while a layout propagates its own
tree. On the chip the flops of the neighbouring units sit on trees balanced with
this one, so in layout every boundary time moves later by the unit's earliest
clock insertion delay at the slow corner (inputs later, outputs earlier, the sum
still the cycle). Synthesis alone moves nothing.

Clock trees and hold
~~~~~~~~~~~~~~~~~~~~

The minimum input delay of a unit is the clock insertion delay of the launching
flop, taken as the earliest sink of the unit's own tree at the fast corner. The
launching flop's clock-to-output time is left out as margin. The figures come
from ``cfe_clock.txt`` of a run to CTS and are written in the SDC with the unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - WC insertion (ps)
     - BC insertion (ps)
     - Run
   * - ``cfe_patch``
     - 239.0 to 300.0
     - 166.5 to 209.9
     - the passing layout, which ran with the earlier figure 195/150
   * - ``cfe_useq``
     - 189.3 to 237.2
     - 118.7 to 154.7
     - a run stopped in detailed routing, without a figure of its own
   * - ``cfe_nfp``
     - 524.3 to 677.0
     - 400.7 to 487.1
     - a run to CTS without timing repair
   * - ``cfe_decode``
     - 317.0 to 397.6
     - 216.0 to 281.2
     - a run on a decode 2 restructuring that was not kept
   * - ``cfe_uop_queue``
     - 322.3 to 430.5
     - 217.5 to 297.2
     - a run without a figure of its own, on the RTL before the redirect changes
   * - ``cfe_dirp``
     - 338.8 to 501.5
     - 250.8 to 388.3
     - a run to CTS on the RTL before the new stall, with the 2 um halo
   * - ``cfe_icache``
     - 391.5 to 617.3
     - 282.9 to 541.9
     - a run to CTS at the layout size without timing repair

A unit without a figure keeps 40 ps, against trees of 100 ps and more, and needs
hold buffers on most input bits.

Flow settings
~~~~~~~~~~~~~

These settings differ from the flow's defaults:

* ``SYNTH_MEMORY_MAX_BITS`` is 19,456. Yosys turns the four case tables of the
  microcode ROM into read-only memories of up to 512 x 38 bits, which map to logic.
  The RAM wrappers put every writable array over 4,096 bits in macros.
* Timing repair may add hold buffers up to the instance count instead of 20 % of it
  (``syn/pnr_hold.tcl``, run before CTS and global routing), for the units that
  keep the 40 ps minimum input delay. With it the pre-decoder needed 3,605 hold
  buffers (24 % of its area), and the default limit stopped at 2,474.
* ``HOLD_SLACK_MARGIN`` is 15 ps, because hold is repaired on estimated parasitics
  and the detailed routes can take a few picoseconds off the fast-corner slack.
* The direction predictor's macros are placed with a 4 um halo and a 1 um
  placement blockage. With the 2 um halo of the other units its macros sat in
  rows with 4 um channels, fully blocked, and the detailed placement inside CTS
  found no site for three clock buffers near their clock pins.
* The direction predictor's clock tree buffers wires longer than 30 um
  (``CTS_BUF_DISTANCE``), because its first tree ran over 100 um unbuffered to
  the far macros. Its hold repair runs up to four rounds
  (``CFE_HOLD_ROUNDS``, ``syn/pnr_hold.tcl``), while the hold TNS still
  improves, because one round left flop-to-macro chains that a second round
  fixed.
* The FTQ's setup repair works to a 20 ps margin (``SETUP_SLACK_MARGIN``).
* The decoder and the queue run at 30 % utilization, because their 5,381 and
  6,442 ports do not fit around the die that 40 % gives. Pin groups
  (``syn/pnr_decode_pins.tcl``, ``syn/pnr_queue_pins.tcl``) keep each input
  beside the output it reaches through one gate. The queue's 32 macros are
  placed by script (``syn/pnr_queue_macros.tcl``) in facing column pairs, one
  pair for each 64-bit tile of the entry, with every pin edge on a 22 um
  channel.
* The micro-op cache's unit, store and fill-data pieces put their pins on every
  track, and the unit piece also on M7 at 15 % utilization.

Results
~~~~~~~

The layouts of the current RTL and their figures are listed in the known
issues (Layout). The table below keeps the runs of earlier rounds.

Figures are from ``make pnr`` on a machine shared with other jobs. Cells are
standard cells after layout, hold buffers included, and the area is their own
area without the macros. Slack is the worst slack in ps, with the TNS after it.

.. list-table::
   :header-rows: 1

   * - Unit and target
     - Cells (synthesis / last stage)
     - Macros
     - Last stage
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``cfe_patch``, ``make pnr PNR_DESIGNS=cfe_patch PNR_CORES=2``
     - 11,329 / 20,377
     - 8
     - detailed routing, stopped
     - +327.7 / 0
     - +94.6 / 0
     - +697.0 / 0
     - +4.4 / 0
   * - ``cfe_patch``, second run, ``make pnr PNR_DESIGNS=cfe_patch PNR_CORES=3``
     - 11,329 / 19,424
     - 8
     - global routing, detailed routing stopped
     - -15.6 / -15.7
     - +25.2 / 0
     - +106.6 / 0
     - +15.0 / 0
   * - ``cfe_patch``, third run, ``make pnr PNR_DESIGNS=cfe_patch PNR_CORES=3``
     - 11,245 / 20,315
     - 8
     - routed, 20,858 of 20,858 nets, 0 DRC
     - -4.1 / -4.1
     - +90.2 / 0
     - +128.5 / 0
     - +8.8 / 0
   * - ``cfe_rasind``, second run, ``make pnr PNR_DESIGNS=cfe_rasind PNR_CORES=3``
     - 18,405 / -
     - 8
     - global routing, detailed routing killed for memory
     - -3.3 / -4.7
     - -
     - -
     - +15.1 / 0
   * - ``cfe_useq``, ``make pnr PNR_DESIGNS=cfe_useq PNR_CORES=3``
     - 17,565 / -
     - 0
     - global routing, detailed routing running
     - +0.8 / 0
     - -
     - -
     - +15.2 / 0
   * - ``cfe_ftq``, ``make pnr PNR_DESIGNS=cfe_ftq PNR_CORES=2``
     - 16,329 / -
     - 0
     - global routing, detailed routing running
     - -37.9 / -132.6
     - -
     - -
     - +15.5 / 0
   * - ``cfe_dirp``, ``make pnr PNR_DESIGNS=cfe_dirp PNR_CORES=3``
     - 28,142 / 47,992
     - 26
     - global routing, detailed routing stopped
     - -233.5 / -527.5
     - -179.7 / -3,844.7
     - +74.9 / 0
     - -100.2 / -2,861.5
   * - ``cfe_dirp``, second run, per-slot P2 directions
     - 28,112 / 36,313
     - 26
     - global routing, detailed routing stopped
     - -72.8 / -82.8
     - -232.9 / -6,228.9
     - -32.8 / -32.8
     - -112.4 / -2,181.9
   * - ``cfe_dirp``, third run, ``make pnr PNR_DESIGNS=cfe_dirp PNR_CORES=3``
     - 27,980 / 36,425
     - 26
     - CTS, stopped in hold repair
     - -21.9 / -2,177.3
     - -
     - -
     - -105.2 / -5,213.9
   * - ``cfe_dirp``, fourth run, P2 clock gate, ``PNR_TARGET=cts PNR_CORES=2``
     - 27,391 / -
     - 26
     - CTS, stopped in setup repair
     - -122.7 / -
     - -
     - -
     - -
   * - ``cfe_icache``, ``make pnr PNR_DESIGNS=cfe_icache PNR_TARGET=synth``
     - 31,494 / -
     - 8
     - flow synthesis
     - -
     - -
     - -
     - -

The third patch run is the only complete layout of a unit's current RTL. The others have
no complete detailed routes, so there is no routed net or DRC count for them. For the first patch run and the direction predictor the slack
figures are those of ``syn/pnr_report.tcl`` and of the same commands on the
global routing databases, with parasitics estimated from placement. The flow's
own report after global routing, with parasitics from the global routes, gives
the direction predictor -251.5 ps of setup slack (TNS -564.0 ps) and one hold
violation of -105.5 ps at WC. Both detailed routings were stopped because they
could not finish in the time and the router of a unit this size takes 7 to 9 GB,
more than the machine had to spare.

The patch unit's layout was already running with the earlier SDC (a third of the
cycle on every port and 40 ps minimum input delay). Hold repair inserted 6,496
buffers at CTS and 6 after global routing, which is 57 % of the synthesized cell
count. Global routing with its timing repair took 38 min. Its detailed routing
was stopped in the first pass, 25 min in, when the machine's available memory
had fallen to 2 GB.

The second run of the patch unit has the port budgets and the clock tree
figure in the SDC. Its figures are after global routing, with parasitics from
the global routes. Hold repair inserted 560 buffers at CTS for 2,077 end points
and 12 after global routing, against 6,502 in the first run. Global routing
ended 38 min after the start of the run. The first pass of detailed routing took
65 min and left 5,340 violations. The router was stopped by the machine's
memory limit in the third pass with 650 violations left, after 2 h 10 min and at
a peak of 7.0 GB.

The two failing setup end points are RAM addresses of the patch image, reached
from ``pram_row_i`` (-15.6 ps at WC). The port's boundary time is 2,677 ps, so
its input delay in layout is 2,872 ps. The fakeram macros need 50 ps of hold,
and with the 60 ps uncertainty, the 15 ps margin and the macro clock at 172 ps
at the fast corner, the 150 ps minimum input delay leaves each bit a chain of
hold buffers. On the worst bit the eight buffers take 269 ps at the slow corner,
of the 361 ps between the input delay and the macro's setup time. A minimum input
delay from the shortest path to the port in the full design, rather than from
the launching clock alone, would remove most of the chain.

On earlier RTL the sequencer and the FTQ were laid out again with the
budgets of the full-size synthesis. After global routing the sequencer meets
setup by 0.8 ps, and the FTQ misses by 37.9 ps on ``patch_restart_i`` to
``adv_o``, which runs from an input to an output through the unit and so gets
the budget of the whole path. Their detailed routing was running when these
notes were written.

The FTQ's ``patch_restart_i`` now comes from flops in the top, and the FTQ and
the pre-decoder have clock tree figures in the SDC from their own runs. On the
current RTL the pre-decoder passes: 24,257 cells, all 25,122 nets routed, no
DRC violation, WC setup +16.6 ps and hold +54.8 ps, BC setup +395.9 ps and hold
+10.3 ps, with a clock tree of 138.5 to 183.5 ps at WC. Its worst path runs
from ``s1_end_q`` through the missed jump's target adder to the predicted
target of a lane of ``inst_group_o``. The FTQ, on the RTL one change before the
current one (23,362 cells), routes every net with no DRC violation and meets
hold and BC setup, and misses WC setup by 49.2 ps (TNS -519.1 ps) on
``redirect_i`` to ``repair_o``, where the repair compares the redirect's target
with the entry read through the rewrite's index multiplexer. The earlier
failures of this round, ``p2_override_i`` to ``override_o`` (now formed in the
top) and ``fetch_ready_i`` to ``first_pc_o`` (now a last select between two
precomputed addresses), are gone from its failing paths. The known issues give
each run.

The third run of the patch unit, with the RAM rows formed in the unit and its
macros in two columns facing the core, routed every net with no DRC violation.
Its detailed routing took 1 h 53 min from the global routing database, from
2,689 violations after the first pass to none, at a peak of
7.6 GB. It misses WC setup at one end point
by 4.1 ps: ``pram_en_i`` to the chip enable of one patch RAM macro. The port's
boundary time is 2,784 ps, so 341 ps remain for the path, and hold repair put
six buffers on it (6,257 hold buffers at CTS and 83 after global routing in all),
because the minimum input delay is the launching clock's insertion delay while
the macro needs 50 ps of hold. The enable comes from the sequencer late in its
cycle; a register on it in the sequencer, or a minimum input delay from the
shortest path in the full design, would close it. Hold is met at both corners.

The second run of the return stack, with its stall from registers, ended after
global routing at -3.3 ps WC setup (TNS -4.7 ps) on ``p2_blk_i`` into a
checkpoint write flop, with hold met (+15.1 ps at BC, 109 hold buffers). After
CTS it had stood at -21.8 ps on ``ckpt_top_o``. Its detailed routing ran beside
the patch unit's router, and the kernel's out-of-memory handler stopped it at
7.7 GB in the second pass with 2,289 violations.

The direction predictor ran on the RTL with the new stall and with the port
budgets and clock tree figures of this change. The budgets were computed before
the micro-op cache netlist of the full run was in, and differ from the committed
ones by 3 ps on ``p0_en_i`` and ``p2_fire_i``. The tree of this run reaches its
sinks from 361.8 to 504.6 ps at the slow corner and from 263.9 to 391.1 ps at the
fast corner, later than in the run to CTS whose figures are in the SDC, so the
SDC stays below the tree. Hold repair inserted 8,260 buffers at CTS for 2,688
end points, because an input that ends on a late sink still needs buffers for
the spread of the tree, the 60 ps uncertainty and the 15 ps margin.

After CTS and after global routing the worst setup path is the combinational
path from ``p2_cond_slot_i`` to ``p2_cond_taken_o`` (-236.8 and -233.5 ps at WC). Its boundary times are 980 and 1,450 ps,
which leaves 410 ps for the path through the unit, and the unit-alone synthesis
times it at +24.4 ps with ideal wires. In layout the path takes 646 ps. It runs
from the next-fetch predictor's P2 walk through the direction lookup and back
into its P2 block, so it cannot close in separate layouts and must be
registered. That moves the P2 direction a cycle later and changes the next-fetch
predictor as much as this unit. After CTS the other failing setup end points were the
read addresses of the checkpoint RAM (-68.3 ps), which ``repair_i`` reaches at
its boundary time of 2,641 ps. The worst hold path
is ``flush_i`` to ``u_loop.p2_hit_q`` at WC (-126.0 ps after CTS), where the
slow-corner tree sits later than the fast-corner figure of the minimum input
delay.

After the patch unit was stopped, the I-cache started a run to CTS at the layout
size (``make pnr PNR_DESIGNS=cfe_icache PNR_TARGET=cts SKIP_CTS_REPAIR_TIMING=1``)
to give its clock tree figure for the SDC. Its figure is now in the SDC.

The third run of the direction predictor (27,980 cells after the flow's
synthesis, 36,425 after CTS) had the boundary times from before the registered
indirect table stall. Its reports show these causes for the three failing paths.

- After detailed placement the clock is still ideal, while every input delay
  already holds the 338 ps insertion delay of the tree to come. The -424.6 ps
  on ``p1_go_i`` therefore contains 338 ps that the propagated clock gives back
  at the capturing flop. After CTS the same path missed by 21.9 ps (TNS
  -2,177.3 ps), and it was the worst end point when setup repair stopped.
- ``p1_go_i`` arrives at 3,065 ps, and the 398 ps left by its budget must carry
  the enable of all 284 P2 metadata flops. Its buffer tree took 232 ps and the
  load mux in front of each flop 110 ps. The budget adds up with the next-fetch
  predictor's ``p1_go_o`` (2,727 ps on both sides).
- ``itt_fold_o`` (-73.6 ps partway through setup repair, better than -21.9 ps at
  its end) had a boundary time of 1,351 ps in that run. The committed budgets
  give it 1,914 ps, the time of the return stack's ``itt_fold_i``, so its
  output delay is now 563 ps smaller.
- The hold misses at the metadata RAM write pins (-105.2 ps at BC, TNS
  -5,213.9 ps) start at the clock tree. CTS builds one tree for the macros and
  one for the flops, and at the fast corner the macro tree reached the write
  clock at 290 ps while the register tree reached the metadata flop at 236 ps.
  With the 60 ps uncertainty, the 50 ps macro hold time and the 15 ps margin
  the path needs 164 ps and has 59 ps. Hold repair left the worst pin at
  -105.2 ps through all 3,220 iterations. Each metadata flop also drives its
  own load mux, whose hold slack is under the margin, and the resizer backs out
  a hold buffer that lowers the worst setup slack, which these flops held. This
  reading of the resizer was not checked with a run.

A fourth run tried the metadata flops on a clock gate (``cfe_clock_gate``)
enabled by ``p1_go_i``, which removes the load muxes and ends the port at one
latch. The RTL passed ``unit-dirp`` and ten top-level tests with logs equal to
those of the unchanged RTL. The flow's synthesis gave 27,391 cells. After
detailed placement the worst setup path moved to ``p0_go_i`` into the P1
index flops (-282.7 ps with the ideal clock, TNS -188,807.8 ps), and the gate
added a clock gating check on its AND gate (-28.2 ps setup at WC and -42.7 ps
hold at BC with the ideal clock). CTS built the gated tree (284 sinks, 3
buffer levels) below a leaf of the 5-level register tree. CTS run again with
``-balance_levels`` built the same tree and reported the option as obsolete.
The metadata flops were therefore clocked late, and ``p2_slot_taken_o``
missed by 320.2 ps before setup repair and by 122.7 ps when the run was
stopped. The gate was taken out again, so the unit is as in
the third run.

The I-cache run to placement with the wider macro spacing has no result yet.
Its first start was stopped in macro placement when the machine's available
memory fell under 4 GB, and its second start did not reach detailed placement
in the time. The next-fetch predictor was not run.

Earlier runs
~~~~~~~~~~~~

These layouts ran on earlier RTL with a third of the cycle on every port and the
40 ps minimum input delay.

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

* ``cfe_dirp`` and ``cfe_rasind``, see Results above.
* ``cfe_icache`` at the layout size, after the flow's synthesis (31,494 cells).
* The pieces of ``cfe_decode``, ``cfe_uop_queue`` and ``cfe_uop_cache`` have
  the flow's synthesis only, see Layout pieces above.
* ``cfe_nfp`` (35,437 cells at the layout size) was synthesized in the flow
  only.
* The whole wrapper ``cfe_ifu_small`` (589,294 cells). Its synthesis in the flow
  took 113 min, most of it in ABC.

Unit-alone synthesis
~~~~~~~~~~~~~~~~~~~~

Every unit of the top except the micro-op cache was synthesized alone with
``make synth TOP=UNIT BUILD=build/unit_UNIT`` and timed against the committed
budgets, and so was the loop predictor. Every run maps its unit and its
submodules and links. Cells include the unit's own
submodule runs. The failures are all on port budgets, on combinational paths
through the unit or through its neighbour and back.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack (ps)
     - Worst path
   * - ``cfe_dirp``
     - 27,819
     - +24.4
     - ``p2_cond_slot_i`` to ``p2_cond_taken_o``
   * - ``cfe_loop_pred`` (a third of the cycle on its ports)
     - 5,170
     - +206.6
     - ``p0_pc_i`` to ``p0_exit_o``
   * - ``cfe_predecode``
     - 12,824
     - +23.4
     - ``s1_taken_q`` to ``inst_valid_o``
   * - ``cfe_patch``
     - 38,506
     - +40.3
     - ``cam_addr_i`` to ``cam_result_o``
   * - ``cfe_clock_gate``
     - 3
     - 0.0
     - the enable latch
   * - ``cfe_decode``
     - 42,527
     - -29.9
     - ``inst_valid_i`` to ``idle_o``
   * - ``cfe_useq``
     - 17,943
     - -127.4
     - ``fetch_pc_q`` to ``cam_addr_o``, which returns through the patch CAM
   * - ``cfe_icache``
     - 81,931
     - -184.6
     - ``redirect_i`` to ``win_o``
   * - ``cfe_nfp``
     - 57,625
     - -202.0
     - ``p2_cond_taken_i`` to ``p2_blk_o``
   * - ``cfe_uop_queue``
     - 120,385
     - -263.3
     - ``seq_group_i`` to ``seq_ready_o``
   * - ``cfe_rasind``
     - 67,003
     - -513.0
     - ``itt_fold_i`` to ``stall_o``
   * - ``cfe_ftq``
     - 84,594
     - -705.4
     - ``redirect_i`` to ``repair_o``
   * - ``cfe_uop_cache``
     - not run
     -
     - stopped to keep memory for the layouts

Direction predictor timing
~~~~~~~~~~~~~~~~~~~~~~~~~~

The earlier layout missed setup on ``stall_o`` and ``p0_loop_exit_o``, which were
both combinational from ``p0_pc_i``. With a third of the cycle as the port budget
on each side these paths had 1,002 ps for their logic, and hold repair put part
of the 350 ps of buffers that each input bit needed against the 40 ps minimum
input delay on ``p0_pc_i``, ahead of its branches.

The table read stall compared the bank of each P0 table index with the head of a
full training buffer. It now stalls a P0 read on any full buffer whatever its
bank. The direction predictor follows every table's buffer from the same pushes
and drains as the table sees (a count and the bank of each write in order), so
``stall_o`` comes from registers and ``p0_req_i`` only. A read of the other bank
then waits a cycle while the forced write drains. An assertion checks that every
stall of a table finds its buffer full in the tracked state. ``make unit-dirp``
passes, and so do the top-level tests of the loop predictor and the stalls:

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``smoke``, ``trip_count_fast``, ``random_trip_count``, ``redirects_trip_count``
     - pass
   * - ``random_loop_alu``, ``redirects_loop_alu``, ``stall_bursts_loop``,
       ``ftq_hold_loop``, ``unit_dirp_seed8``
     - pass
   * - ``rate_loop_alu``
     - pass, 7.33 micro-ops per cycle over 20,000 cycles
   * - ``latency_loop``
     - pass, worst 7 and mean 5.0 cycles
   * - ``shared_window_share``
     - pass, 100.0 % of micro-ops from the micro-op cache

The loop predictor's exit mark still follows its P0 tag match on ``p0_pc_i``. The
next-fetch predictor uses it in the same cycle to take the loop branch out of the
micro-BTB lookup, so a registered mark would apply to the wrong block, and moving
the match a cycle earlier needs the next P0 address from ``cfe_nfp``. The path
starts at the next-fetch predictor's ``p0_pc_q`` and now gets the budget of the
whole path, from a boundary time of 473 ps at ``p0_pc_i`` to 1,826 ps at
``p0_loop_exit_o``. The unit-alone synthesis gives it +605.3 ps, and after CTS
the layout has +238.6 ps on ``p0_loop_exit_o`` and +279.0 ps on ``stall_o`` at WC.

The layout missed setup on the combinational path from ``p2_cond_slot_i`` to
``p2_cond_taken_o``, which ran from the BTB's final walk in the next-fetch
predictor through the direction lookup and back into the walk. The direction
predictor now gives each of the two branch positions a direction for all 16
slots (``p2_slot_taken_o``) and the loop predictor's decision per slot
(``p2_slot_loop_o``), from its P2 registers alone, and the walk selects them by
slot. The slots still go to the direction predictor, for the speculative loop
counts that are written at the end of the cycle. Every prediction is the same in
every cycle.

The layout also missed hold from ``flush_i`` to ``u_loop.p2_hit_q``. In the CTS
log this end point stays at -126.0 ps through every iteration of the hold repair,
which ends unable to repair all hold checks within the margin. The flush arrives
at 3,128 ps at the latest (boundary time 2,790 ps and the 338 ps insertion) and
at 250 ps at the earliest, and the clock reaches that flop at 324 ps at WC. The
repair only adds a buffer where the driver has the setup slack for it, and both
nets on the way were shared with paths of little slack. The input buffer of
``flush_i`` also drove ``p1_hit_q`` (74.9 ps of setup slack at BC), and the last
gate before ``p2_hit_q`` also took ``p1_go_i`` (95.7 ps at WC), both with
parasitics estimated from placement on the global routing database. The minimum
input delay cannot rise, because 250 ps is already the earliest sink at the fast
corner and one figure serves both corners. The loop predictor then registered
the flush and masked both hit flags with it a cycle later, which gave the same
flags in every cycle, so ``flush_i`` loaded a single flop.

The second layout, with the per-slot P2 directions, missed setup on ``p0_req_i``
to ``stall_o`` (-73.4 ps at WC after global routing). The boundary times of the
two ports in the full-size synthesis are 748 and 811 ps, and the 60 ps clock
uncertainty of the layout takes all but 3 ps of the 63 ps between them, which
the AND gate and the input and output buffers of the layout had to share.
``stall_o`` is now high whenever one of the tracked buffers is full, from
registers alone. The top ANDs it with the next-fetch predictor's ``p0_req``
before it joins the other stalls at the FTQ's ``stall_i``, so the pipeline
stalls in exactly the same cycles as before. Inside the unit ``p0_req_i`` now
only reaches the tables' own stall flags, which only the assertions read.

The same layout missed hold on ``flush_i`` to ``u_loop.flush_q`` (-143.4 ps at
WC, and -32.8 ps of setup and -112.4 ps of hold at BC on the same end point). The
flush is the FTQ's ``kill_o`` or ``override_o``. Both depend on ``stall_i`` and
come late in the cycle, so the flop had no setup slack to give to hold buffers.
The top now registers the OR of the two, and the loop predictor masks its P1 and
P2 hit flags with ``flush_i`` in place of its own register. The flag registers
load the masked flags whether the pipeline moves or not, so a dropped block's
flag is gone from the cycle after the flush on. P2 is always empty while
``flush_i`` is high, because the kill or override of the cycle before emptied it,
so the P2 outputs, the speculative count update and the loop checkpoint take the
unmasked P2 flag. ``flush_i`` therefore reaches only the exit estimates of P0
(and ``p0_loop_exit_o``) and the two flag registers, and no path from it reaches
``p2_slot_loop_o`` or ``p2_slot_taken_o``. It starts from a flop, with the setup
slack that hold repair needs. The new flop in the top takes the place of the
loop predictor's, on the same late path from the FTQ, so it belongs beside the
FTQ's outputs in the floorplan. ``make synth`` times it at the slow corner only,
and the top's logic is not laid out on its own, so its hold is not timed.

An assertion in the loop predictor checks that no block moves into P1 or P2
while ``flush_i`` is high, and two more that both flags are clear in the cycle
after unless a new block moved into P1. Another checks in every cycle that each
tracked buffer count equals the count of its table.

``make unit-dirp`` passes. Its whole prediction side, loop kernel and call
kernel scenes give the same counts as before the change. The unit-alone scene
now drives the flush as the top does, so its own counts differ. The top-level
tests below report the same cycles, mispredicts, overrides, redirects and
TARGET lines as before the change, and ``latency_targets_uc`` fails as before.

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
   * - smoke and loops
     - ``smoke``, ``trip_count_fast``, ``random_trip_count``, ``latency_loop``,
       ``rate_loop_alu``, ``rate_loop_matrix``, ``random_loop_hash``
   * - tagged tables
     - ``random_branch_pattern``, ``random_rand_s2``
   * - redirects
     - ``redirects_branch_pattern``, ``redirects_loop_alu``,
       ``redirects_loop_matrix``, ``redirects_trip_count``,
       ``redirects_override_redirect``, ``redirects_rand_s1``
   * - conditional fall-through
     - ``cond_fall_redirects``, ``cond_fall_fence``, ``random_cond_fall``,
       ``redirects_cond_fall``
   * - stalls and latency
     - ``stall_bursts_loop``, ``ftq_hold_loop``, ``latency_targets_uc``
   * - others
     - ``reset_loop_alu``, ``random_loop_alu``, ``random_override_redirect``,
       ``random_switch_table``, ``redirects_rand_s3``, ``redirects_call_heavy``,
       ``queue_fill_loop``, ``long_routine_copies_loop``

``make synth-units`` on the full-size run with ``u_dirp``, ``u_nfp`` and the logic
of the top mapped again (the top's own name in ``SYNTH_UNITS``, because the ports
between the two units changed) gives 639,241 cells and no failing end point. The
direction predictor has 27,705 cells and +304.5 ps, the next-fetch predictor
58,159 cells and +459.0 ps.

For the registered stall and flush, ``make synth-units SYNTH_UNITS="u_dirp u_nfp
cfe_ifu_top"`` on a copy of the last full-size run gives 641,617 cells and no
failing end point. The results are below, against the full run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Worst slack (ps)
     - Worst slack in the full run (ps)
   * - ``u_dirp``
     - 27,770
     - 2,073
     - +164.2
     - +198.6
   * - ``u_nfp``
     - 57,799
     - 5,994
     - +374.7
     - +409.8
   * - ``cfe_ifu_top``
     - 84
     - 39
     - +666.9
     - +731.5

The worst paths of the direction predictor, the next-fetch predictor, the FTQ
and the return stack are the same path as in the full run. It starts at a P2
register of the direction predictor and runs through ``p2_slot_taken_o``, the
BTB walk, the override and the FTQ's advance back to ``p0_go``. The direction
predictor's part of it, up to ``p2_slot_taken_o``, takes 874.4 ps against
840.0 ps, which is the difference between the two mappings of the unit, and
all four units lose the same 34.4 ps. The top's worst end point is the new
flush register (+666.9 ps), and its worst path from that register, through the
exit mark into the micro-BTB, has +1,570.3 ps. The worst path through
``stall_o`` has +1,670.3 ps. The budgets in ``syn/budgets`` come from this run,
with ``flush_i`` at 472 ps and ``stall_o`` at 748 ps, and ``p0_req_i`` has no
timed path left.

Indirect table timing
~~~~~~~~~~~~~~~~~~~~~

The first layout of ``cfe_rasind`` at the layout size missed setup at WC by
564.6 ps after global routing, on the path from ``itt_fold_i`` to ``stall_o``.
The stall was the indirect table's read stall, which compared the bank of the
P0 index, a hash of ``p0_pc_i`` and the fold, with the head of a full training
buffer. The boundary times gave the fold 1,351 ps and the stall 1,076 ps, so
the stall was due before the fold arrived.

The indirect table now follows the direction predictor. A P0 read stalls on a
full training buffer whatever its bank. ``cfe_rasind`` follows the buffer from
the same pushes and drains (a count and the bank of each write in order), and
``stall_o`` is the full flag of that state. The top ORs it with the direction
predictor's stall and ANDs the two with ``p0_req``. ``cfe_pred_table`` is
unchanged, and so are its instances in the BTB and the direction predictor.
Assertions check that every stall of the table finds the tracked buffer full,
that the tracked count equals the table's and that no read goes ahead while the
buffer is full.

``make lint``, ``make elab`` and ``make unit-dirp`` pass. In the unit, the whole
prediction side at ``CfeSmallCfg`` gives 11,931 blocks against 11,932 before,
and every other count is the same. The top-level tests below were run on the
change and on the RTL before it. All pass except ``latency_targets_uc``, which
fails as before, and every mispredict count is the same except in
``redirects_ras_wrong_path``. Indirect mispredicts are the same in every test.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles before
     - Cycles after
     - Mispredicts before
     - Mispredicts after
   * - ``ras_nested_leaf_fast``
     - 7,558
     - 7,562
     - 91
     - 91
   * - ``ras_wrong_path_random``
     - 27,565
     - 27,423
     - 395
     - 395
   * - ``ras_deep_wrong_path_fast``
     - 43,021
     - 43,023
     - 228
     - 228
   * - ``random_call_heavy``
     - 13,644
     - 13,643
     - 428
     - 428
   * - ``wrong_path_calls``
     - 13,588
     - 13,642
     - 427
     - 427
   * - ``ftq_hold_calls``
     - 75,792
     - 75,795
     - 2,687
     - 2,687
   * - ``redirects_ras_wrong_path``
     - 23,171
     - 22,631
     - 180
     - 175

The redirects test injects redirects at random cycles, so a shift of one cycle
puts later redirects on other blocks. The tests with the same cycle and
mispredict counts before and after are ``smoke``, ``ras_overflow_fast``,
``ras_stage_sweep``, ``ras_overflow_stalls``, ``redirects_call_heavy``,
``random_indirect_pattern``, ``redirects_indirect_pattern``,
``indirect_pattern_fast``, ``redirects_switch_table``, ``redirects_rand_s1``,
``redirects_jump_chain``, ``port_shape_calls``, ``sweep_heavy_injection``,
``rate_loop_alu`` (7.33 micro-ops per cycle),
``rate_loop_hash`` (7.30), ``rate_loop_matrix`` (6.32) and
``latency_targets_uc``.

``make synth-units SYNTH_UNITS="u_rasind u_dirp u_nfp cfe_ifu_top"`` on a copy
of the last full-size run, which had not yet seen the registered direction
predictor stall, gives 641,489 cells and no failing end point. The return stack
has 96,382 cells and +262.4 ps, on the same path from the direction predictor
through ``p0_go`` as the other predictors. The direction predictor has
+161.8 ps and the next-fetch predictor +374.7 ps. The budgets in
``syn/budgets`` come from this run. ``stall_o`` of ``cfe_rasind`` now has a
boundary time of 589 ps, ``itt_fold_i`` 1,914 ps and ``p0_pc_i`` 804 ps, and
``p0_req_i`` has no timed path left. The FTQ's ``stall_i`` moves from 1,183 to
942 ps.

What was not run
----------------

* Detailed routing with the new budgets, and the layouts under Units without a
  complete layout.
* The second I-cache layout at the layout size, because the patch unit's
  detailed routing held the first layout slot.
* A layout of ``cfe_rasind`` with the registered stall, and of ``cfe_nfp`` at
  the layout size, which has only the flow's synthesis.
* The unit-alone synthesis of the micro-op cache.
* The fast corner, hold timing and reset recovery in ``make synth``.
* The flow's complete ABC script at full size.
