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
configuration. The full tile, ``wren_sdn`` and ``wren_pwc`` have not been
synthesized yet. Slack is the worst setup slack at
the WC corner. Area is the sum of the cell areas and includes the macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Register to register (ps)
     - Worst of all groups (ps)
   * - ``wren_l1i``
     - 45,804
     - 6,444
     - 6,770
     - 1,137
     - 728
   * - ``wren_l1d``
     - 87,647
     - 10,280
     - 12,424
     - 1,036
     - 636
   * - ``wren_rni``
     - 22,104
     - 3,871
     - 3,082
     - 1,849
     - 979
   * - ``wren_l2s`` (4 macros)
     - 64,128
     - 10,864
     - 20,199
     - 1,455
     - 976
   * - ``wren_mtq``
     - 47,992
     - 6,951
     - 6,547
     - 1,010
     - 644
   * - ``wren_ptw``
     - 29,572
     - 3,959
     - 3,893
     - 1,567
     - 1,127
   * - ``wren_axi``
     - 1,710
     - 412
     - 268
     - 1,859
     - 1,481
   * - ``wren_csr``
     - 7,658
     - 1,257
     - 1,126
     - 1,690
     - 1,385
   * - ``wren_ras``
     - 3,792
     - 741
     - 545
     - 2,006
     - 1,616

Every unit meets 2500 ps with margin before placement. The deepest register
to register paths have 25 to 28 cells and run through the miss buffers of the
L1s and the answer engine of the MTQ.
