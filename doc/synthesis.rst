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
``make synth TOP=cfe_nfp BUILD=build/synth/unit_nfp``. Its submodule instances then
become the units, and its ports get the port budgets of ``syn/constraints.sdc``.

``make pnr`` runs the stock OpenROAD flow on ``syn/config.mk`` with the reduced-size
wrapper ``cfe_ifu_small`` (``CfeSmallCfg``), with its results under ``build/pnr``. It is
not part of CI.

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

Figures are from ``make synth`` at full size. We ran it twice on a machine shared
with other jobs (load average 25 to 35 on 8 cores), so every Yosys run had about
a quarter of a core and the wall times below are far longer than on an idle
machine.

* Run 1 maps the RTL before the decode start change. Its Yosys runs took
  43 minutes, the micro-op cache ending last, and OpenSTA 4 minutes.
* Run 2 maps the current RTL. Its Yosys runs took 28 minutes, the micro-op cache
  again ending last (1,669 s, 1.4 GB peak), and OpenSTA 7 minutes, so the whole
  target took 35 minutes.

The earlier flow, one Yosys process for the whole design, took 27 minutes of Yosys
on the same machine for the RTL of run 1, started at a lower load, and reported a
worst slack of -776.2 ps and a total of -1,388,064 ps. Those figures come from its
own reports and were not repeated. The table gives run 2. Run 1 differs only in
the decode unit (44,710 cells, +515.6 ps) and the sequencer (+353.1 ps), and by
up to 59 ps in the predictors, whose RTL did not change.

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
     - 359,024
     - 26,845
     - 72
     - -257.8
     - -210,584.3
     - 5,858
   * - ``u_uop_queue``
     - 181,678
     - 14,049
     - 0
     - +625.9
     - 0
     - 0
   * - ``u_icache``
     - 85,083
     - 12,972
     - 16
     - -261.7
     - -10,856.8
     - 87
   * - ``u_ftq``
     - 72,242
     - 7,827
     - 0
     - -712.4
     - -47,329.0
     - 75
   * - ``u_rasind``
     - 52,529
     - 8,272
     - 4
     - +39.9
     - 0
     - 0
   * - ``u_nfp``
     - 49,701
     - 5,182
     - 19
     - +460.4
     - 0
     - 0
   * - ``u_decode``
     - 41,644
     - 4,618
     - 0
     - +608.2
     - 0
     - 0
   * - ``u_patch``
     - 31,042
     - 4,294
     - 8
     - +556.1
     - 0
     - 0
   * - ``u_dirp``
     - 22,039
     - 2,045
     - 26
     - +182.0
     - 0
     - 0
   * - ``u_predecode``
     - 11,548
     - 849
     - 0
     - +1,151.2
     - 0
     - 0
   * - ``u_useq``
     - 10,438
     - 851
     - 0
     - +593.8
     - 0
     - 0
   * - ``u_dec_clk_gate``
     - 3
     - 0
     - 0
     - +257.3
     - 0
     - 0
   * - top-level logic
     - 2
     - 0
     - 0
     - none
     - 0
     - 0
   * - outputs (``ports``)
     -
     -
     -
     - -755.1
     - -3,074.7
     - 13
   * - cross-unit paths
     -
     -
     -
     - -557.0
     - -211,335.2
     - 5,538
   * - whole design
     - 916,973
     - 87,804
     - 145
     - -755.1
     - -271,844.9
     - 6,033

Cells are standard cells only, macros are counted apart. The cross-unit row counts
each failing end point once, with its worst path that crosses a unit boundary, so
it overlaps the unit rows. The target fails today on negative slack and on 1,825
combinational paths from an input to an output.

Paths that pass in the full design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Patch CAM. Alone the unit passed by 73.8 ps on its lookup from ``cam_addr_i``
  to ``cam_result_o``, with a third of the cycle budgeted at each port. In the
  full design the path runs from the sequencer's ``cam_addr_o`` flops through the
  CAM and back into the sequencer, and its worst register-to-register slack is
  +980.6 ps (48 levels). Through the same pins the worst path of all ends at
  ``events_o[1]`` with +232.6 ps (38 levels), against the output budget.
* Decode, sequencer start. Alone the start failed by 205.7 ps. In the full
  design of run 1 the path from the pre-decode's ``s1_starts_q`` through decode 1
  into the sequencer's ``ctx_q`` had +353.1 ps (57 levels). The start is now sent
  from the decode 2 registers, and in run 2 the worst path into the sequencer
  comes from the micro-op queue instead (+593.8 ps into ``q1_patch_q``). The
  worst path of decode itself ends in ``d2_uop0_q`` with +608.2 ps (50 levels).
* Direction predictor. The loop exit mark failed alone by 110.9 ps. In the full
  design the worst path of ``u_dirp`` ends in its checkpoint write data with
  +182.0 ps (62 levels, from the next-fetch predictor's ``p2_btb_q``).
* Return and indirect predictor, +39.9 ps into ``stack_q`` (65 levels, from
  ``p2_btb_q`` through the next-fetch and direction predictors and the FTQ).
  This is the smallest positive margin in the design.

Failing paths
~~~~~~~~~~~~~

These are the worst end points of run 2, which match run 1 within 1 ps. Every
one of them passes through the micro-op cache.

* FTQ, ``pd_held_q``. From ``csr_i[21]`` through the micro-op cache, -712.4 ps
  (63 levels), and from the FTQ's own ``wptr_o`` through the micro-op queue and
  the micro-op cache back into the FTQ, -557.0 ps (78 levels). The second one is
  the worst cross-unit path.
* Micro-op cache fill buffer, ``asm_q``. From the FTQ's ``wptr_o`` through the
  micro-op queue and decode, -257.8 ps (77 levels).
* Micro-op cache data RAM address. From ``redirect_i.valid``, -104.5 ps
  (27 levels).
* I-cache, ITLB ``used_q``. From ``csr_i[21]`` through the micro-op cache,
  -261.7 ps (56 levels).
* Outputs, ``events_o``. From ``csr_i[21]`` through the micro-op cache and the
  I-cache, -755.1 ps (44 levels), the worst path of the design.

Ports
~~~~~

Combinational paths from a data input to an output, which the interface must not
have:

.. list-table::
   :header-rows: 1

   * - Input
     - Output
     - Paths
   * - ``redirect_i``
     - ``uop_o`` (every bit)
     - 1,760
   * - ``apb_req_i``
     - ``apb_resp_o``
     - 33
   * - ``redirect_i``
     - ``events_o``
     - 29
   * - ``csr_i``
     - ``events_o``
     - 3

What was not run
----------------

* Place and route (``make pnr``). The flow's synthesis step accepted the
  reduced-size design with its macros (no memory over 4,096 bits left), and the
  run was stopped there.
* The fast corner, hold timing and reset recovery.
* The flow's complete ABC script at full size.
