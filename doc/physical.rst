Physical design
===============

The tile is synthesized and timed with the stock OpenROAD flow on the ASAP7
platform. Each L2 way maps to one ``fakeram7_256x256`` macro, and every other
array is built from flops. ``make synth`` runs the flow's synthesis step on the
full tile at the shipped configuration and then times the netlist at the slow
corner. ``make pnr``, which would place and route a tile at the layout
configuration, is not built yet.

Running synthesis
-----------------

You need OpenROAD-flow-scripts, with ``FLOW_HOME`` set to its ``flow``
folder. To synthesize and time the whole tile, run::

   make synth

To synthesize one unit as its own top, name its module::

   make synth-unit UNIT=wren_l1d

Either target first copies ``rtl/`` into the run folder, so you can go on
editing the RTL while a run is in progress. The file list is expanded from
``rtl/tile.f`` for the tile, or from ``rtl/common.f`` and the list that names
the unit. The results go to ``build/syn/<module>/``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``summary.txt``
     - cell, flop and macro counts, area, worst setup slack and the worst
       path of each path group
   * - ``timing.rpt``
     - the worst path of each group in full, the 40 worst endpoints and the
       worst hold path at the fast corner
   * - ``synth_stat.txt``
     - the flow's cell statistics
   * - ``flow.log``, ``sta.log``
     - the output of the flow and of the timing run

The design is read by slang with ``SYNTHESIS`` and ``WREN_ASAP7`` defined,
so ``wren_ram_sp`` instantiates the macros. Every module's ``Cfg`` parameter
keeps its default, ``WrenCfgDefault``, and struct ports reach the netlist as
flat bit vectors. Synthesis is flat, with ``SYNTH_ARGS = -noabc`` so that the
flow maps the design through its own ABC run against the slow corner's
libraries.

Constraints
-----------

``syn/constraint.sdc`` is shared by the tile and the units and has no timing
exceptions.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock ``clk_i`` period
     - 2500 ps (400 MHz)
   * - input delay, maximum and minimum
     - 500 ps and 50 ps on every input but ``clk_i``
   * - output delay, maximum and minimum
     - 500 ps and 50 ps on every output

Setup is checked at the WC corner (SS, 0.63 V, 100 C) and hold at the BC
corner (FF, 0.77 V, 25 C). The clock is ideal, no wire load or parasitics are
applied, and nets are not buffered, so the figures are post-synthesis
estimates. Recovery and removal checks are left out, because the reset nets
have no buffer tree before placement. The paths are reported in three groups:
``clk_i`` for register to register, ``input`` for paths from an input port
and ``output`` for paths to an output port. A unit's port delays stand for the
neighbouring units, so its ``input`` and ``output`` paths are only a guide,
and its ``clk_i`` group is the one to fix in its own RTL.

Results
-------

Each unit was synthesized on its own with ``make synth-unit`` at the shipped
configuration. Slack is the worst setup slack at the WC corner. Area is the
sum of the cell areas and includes the macros. The rows marked "current" were
run on the RTL as it stands except the starvation hold's release path (a
small change to ``wren_sdn``, ``wren_ptw`` and ``wren_l1_miss``), and the
rows marked "before" were run before the changes to the L1 miss buffer, the
slice split and the shootdown engine's failure rules and were not rerun.
``wren_pwc`` was started on the current RTL, and the flow's ABC mapping of
it was still running after more than an hour, as was the full tile's (see
Known limits).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Register to register (ps)
     - Worst of all groups (ps)
     - RTL
   * - ``wren_l1i``
     - 48,063
     - 6,599
     - 7,073
     - 1,046
     - 612
     - current
   * - ``wren_l1d``
     - 94,988
     - 10,556
     - 13,301
     - 903
     - 533
     - current
   * - ``wren_rni``
     - 22,205
     - 3,910
     - 3,108
     - 1,846
     - 973
     - current
   * - ``wren_l2s`` (4 macros)
     - 64,128
     - 10,864
     - 20,199
     - 1,455
     - 976
     - before
   * - ``wren_mtq``
     - 50,155
     - 6,983
     - 6,747
     - 980
     - 644
     - current
   * - ``wren_ptw``
     - 32,214
     - 4,057
     - 4,157
     - 1,351
     - 947
     - current
   * - ``wren_axi``
     - 1,758
     - 398
     - 268
     - 1,935
     - 1,542
     - current
   * - ``wren_sdn``
     - 13,166
     - 2,315
     - 1,899
     - 1,295
     - 597
     - current
   * - ``wren_csr``
     - 7,658
     - 1,257
     - 1,126
     - 1,690
     - 1,385
     - before
   * - ``wren_ras``
     - 3,792
     - 741
     - 545
     - 2,006
     - 1,616
     - before

Every unit that finished meets 2500 ps with margin before placement. The
deepest register to register paths have 23 to 30 cells and run through the
miss buffers of the L1s, the answer engine of the MTQ and the walkers' restart
count.

Known limits
------------

``make synth`` on the full tile was started at the shipped configuration and
had not finished after more than three hours on a machine shared with other
builds. Yosys's own passes completed, and the flow's ABC mapping of the flat
tile was still running. ``wren_pwc``, whose 64-entry fully associative
arrays with longest-prefix selection are the largest single block of logic
outside the L1s, showed the same long ABC run on its own. No full-tile
timing figure exists yet, and ``wren_pwc`` has no synthesis result. ``make
pnr`` is not built.
