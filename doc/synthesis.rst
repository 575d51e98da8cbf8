Synthesis and timing
====================

The full-size fetch unit (``cfe_ifu_top`` with ``CfeDefaultCfg``) is synthesized with
Yosys for ASAP7 and timed with OpenSTA at the slow corner (SS, RVT cells) against
``syn/constraints.sdc``, a 3125 ps clock (320 MHz). Every unit instantiated by the top
stays a module of its own and is flattened inside, so cells, area and paths are
reported per unit. Logic across a unit boundary is not optimized.

Running it
----------

``make synth`` copies ``rtl/`` and ``syn/`` to ``build/synth/src`` and works on that
copy, so edits made during the run do not change it. It first checks the
macro-mapped RAM wrappers (``syn/tb_ram_map.sv`` in Icarus), then runs
``syn/synth.tcl`` in Yosys and ``syn/sta.tcl`` in OpenSTA. Yosys runs on one core and
stays under 2.1 GB. On a loaded machine the generic steps took 22 minutes and ABC took
between 2 and 12 minutes per unit, so a full run takes over an hour.

.. list-table::
   :header-rows: 1

   * - File in ``build/synth``
     - Contents
   * - ``stat.txt``
     - cells and area per unit and for the whole design
   * - ``memories.txt``
     - arrays that stayed flops, with their size in bits
   * - ``netlist.v``
     - mapped netlist, one module per unit
   * - ``unit_paths.txt``
     - the 10 worst paths per unit (slack in ps, logic depth, start and end point)
   * - ``worst_paths.txt``, ``wns.txt``, ``tns.txt``
     - full reports of the worst paths, worst and total negative slack

``make pnr`` runs the stock OpenROAD flow on ``syn/config.mk`` with the reduced-size
wrapper ``cfe_ifu_small`` (``CfeSmallCfg``), with its results under ``build/pnr``. It is
not part of CI.

Synthesis follows the OpenROAD flow for ASAP7: the slang front end with
``SYNTHESIS`` defined, the Kogge-Stone adder map, ``dfflibmap`` and ABC with the flow's
dont-use list and the 3125 ps target. The steps of Yosys' ``synth`` are run one by one
without its ``check`` pass, which spends minutes in its loop search on the flattened
units and finds nothing that ``make elab`` does not already check. ABC runs one round
of the flow's speed script without its choice step (``&dch``), because the full
script took 10 minutes on the decode unit and 12 on the I-cache. Before placement the
reset net has no buffer tree, so its recovery paths are not timed
(``set_false_path -from rst_ni`` in ``syn/sta.tcl`` only). Clocks are ideal and no wire
load is applied.

One unit can be synthesized and timed alone by naming it as the top, for example
``make synth TOP=cfe_nfp BUILD=build/synth/unit_nfp``. Its ports then get the port
budgets of ``syn/constraints.sdc``.

RAM macros
----------

``cfe_ram_1p`` and ``cfe_ram_1r1w`` keep their behavioural model in simulation. With
``SYNTHESIS`` defined, an array over 4,096 bits is tiled from one macro shape and a
smaller array stays in flops. The wrapper picks the shape with the lowest total cost,
where a macro costs its footprint with the 2 um placement halo plus a fixed 400 um²
for power straps and pin access. The last column is padded with zeros. Deep arrays
are split into rows selected by the upper address bits, and the row of the last read
is registered to pick the read data.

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
   * - micro-op cache data, ``u_uop_cache.g_way[0..7].u_data_ram``
     - 64 x 1752
     - ``fakeram7_64x256``, 1 x 7
     - 56
   * - micro-op cache tags, ``u_uop_cache.g_way[0..7].u_tag_ram``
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
     - 48 x 132
     - ``fakeregfile_64x64``, 1 x 3
     - 3

That is 145 macros. The indirect-predictor metadata (``u_rasind.u_meta``, 48 x 80) and
the RAS checkpoints (``u_rasind.u_ras_ckpt``, 48 x 52) are under 4,096 bits and stay
in flops. The reduced size uses 16 ``fakeram7_128x64`` and 32 ``fakeram7_64x256``.

Results
-------

The first full-size run (``make synth``, then still with the flow's complete ABC
script) finished generic synthesis and flop mapping for every unit, and ABC for the
first six units below, before the figures were taken. Cells and area are for
standard cells only. The macros add 171,889 um² in all.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Std-cell area (um²)
     - Macro area (um²)
   * - ``u_icache``
     - 82,857
     - 12,972
     - 11,398
     - 24,767
   * - ``u_uop_queue``
     - 180,514
     - 14,049
     - 20,137
     - 0
   * - ``u_decode``
     - 36,698
     - 3,581
     - 4,749
     - 0
   * - ``u_patch``
     - 30,566
     - 4,294
     - 4,237
     - 2,752
   * - ``u_predecode``
     - 12,634
     - 1,803
     - 1,755
     - 0
   * - ``u_useq``
     - 10,131
     - 851
     - 1,205
     - 0
   * - ``u_uop_cache``
     - not mapped
     - 26,845
     -
     - 90,479
   * - ``u_ftq``
     - not mapped
     - 7,579
     -
     - 0
   * - ``u_rasind``
     - not mapped
     - 8,272
     -
     - 1,376
   * - ``u_nfp``
     - not mapped
     - 4,550
     -
     - 44,718
   * - ``u_dirp``
     - not mapped
     - 2,043
     -
     - 7,797

There are 86,840 flops in all. The six mapped units alone have 353,400 cells, so the
whole design is well over 400,000 cells. The micro-op queue is the largest unit. Its
entry array (64 entries of 219 bits in eight banks) is built from 14,016 flops, and
every read lane selects one of the 64 entries.

Because the full-size timing was not finished, the units below were also
synthesized and timed one at a time (``make synth TOP=cfe_<unit>``), with a third of
the cycle budgeted on each side of every port. A path that enters and leaves a unit
combinationally therefore keeps only a third of the cycle.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Std-cell area (um²)
     - Worst slack (ps)
     - Total negative slack (ps)
   * - ``cfe_predecode``
     - 14,058
     - 1,878
     - +729.7
     - 0
   * - ``cfe_icache``
     - 81,543
     - 11,450
     - +549.5
     - 0
   * - ``cfe_decode``
     - 44,901
     - 5,749
     - -205.7
     - -15,562
   * - ``cfe_patch``
     - 35,119
     - 4,516
     - +73.8
     - 0
   * - ``cfe_ftq``
     - 71,946
     - 8,807
     - -1,050.1
     - -147,552
   * - ``cfe_nfp``
     - 50,470
     - 6,322
     - +172.4
     - 0
   * - ``cfe_dirp``
     - 22,854
     - 2,765
     - -110.9
     - -110.9

Failing paths
-------------

The patch unit passes, but only by 73.8 ps on its combinational CAM lookup
(``cam_addr_i`` to ``cam_result_o``, 19 levels), which will get tighter once the
sequencer's side of that path is added.

The next-fetch predictor now passes (``make synth TOP=cfe_nfp
BUILD=build/synth/unit_nfp``, worst +172.4 ps from ``train_i`` to the registered
merged BTB entry, 44 levels). It had three failing paths:

- BTB training into the write buffer, 50 levels, -380.0 ps. The merged entry is
  now registered, and the change compare and the buffer write follow one
  cycle later.
- Loop exit reach, from ``p0_loop_slot_i`` through the micro-BTB's end-slot
  selection to ``p0_loop_reach_o``, 40 levels, -851.5 ps. The compare is now
  made per micro-BTB entry beside the tag match (+437.8 ps, 12 levels).
- Loop exit mark to the next PC, from ``p0_loop_slot_i`` through the micro-BTB
  select to ``p0_pc_q``, 53 levels, -356.7 ps (hidden behind the reach path
  before). The micro-BTB now finds the lowest and the next lowest entry without
  the mark, and the mark selects between their blocks and next PCs at the end.

FTQ, micro-op cache redirect to the restart PC
  From ``uc_redirect_i`` (the stream-mode pre-decode redirect) through the redirect
  arbitration and the entry rewrite to ``restart_pc_o``, 45 levels, -1,050.1 ps, and on
  to ``entry_q`` and ``wptr_q``, 45 levels, -54.5 ps. The redirect enters, is
  arbitrated and leaves for the predictors in one cycle. ``uc_redirect_i`` should be
  registered at the FTQ (or sent from a flop by the micro-op cache) and
  ``restart_pc_o`` driven from the arbitrated, registered redirect, which adds one
  cycle to this redirect only. A registered version of both pre-decode redirects
  reached -228.1 ps (back-end ``redirect_i`` to ``restart_pc_o``, 27 levels) but
  failed the prediction unit test, so it is not in, and the figures above stand.

Direction predictor, loop exit mark
  From ``p0_pc_i`` through the loop predictor's tag match and trip compare to
  ``p0_loop_exit_o``, 23 levels, -110.9 ps (``make synth TOP=cfe_dirp
  BUILD=build/synth/unit_dirp``), the only failing path of the unit. It enters and
  leaves the unit in P0, so it keeps only a third of the cycle here. In the full
  design it starts at the P0 PC register and ends in the micro-BTB's late exit
  select, which leaves it more than the port budget, but that has not been timed.

Decode, sequencer start from D1
  From ``inst_group_i`` through RVC expansion and the microcode entry lookup of D1 to
  ``start_o``, 25 levels, -205.7 ps. The inside of the unit meets timing (worst
  +827.5 ps into ``d2_uop0_q``). In the full design the path runs from the
  pre-decode output flops to the sequencer, so it has more than the port budget and
  may pass. To be safe, the start should be sent only from D2 (``d2_uop0_q``, which
  already carries the entry and the instruction), at the cost of one cycle of
  sequencer start latency.

What was not run
----------------

- Full-size timing. The full-size run had not finished ABC for the micro-op cache,
  the FTQ, both predictors and the indirect predictor, so no full-size path is
  reported and cross-unit paths are only seen through the port budgets above.
- Unit-alone timing of the micro-op cache, the micro-op queue, the indirect
  predictor and the sequencer.
- Place and route (``make pnr``). The flow's synthesis step accepted the reduced-size
  design with its macros (no memory over 4,096 bits left), and the run was stopped
  there.
- The fast corner, hold timing and reset recovery.
