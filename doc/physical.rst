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
flat bit vectors. ``SYNTH_ARGS = -noabc`` leaves the mapping to the flow's
own ABC run against the slow corner's libraries. ``SYNTH_HIERARCHICAL = 1``
keeps every module above the platform's size threshold (1,000 NAND2
equivalents) as its own block through mapping, because ABC's run time grows
faster than the logic and the flat tile did not finish in three hours. Each
walk cache entry (``wren_pwc_entry``) carries the ``keep_hierarchy``
attribute for the same reason. The timing run reads the netlist flat.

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

``make synth`` on the full tile at the shipped configuration gave the
figures below. It was run on the RTL with the registered walk cache ports
and with the link reset synchronizer fed from its own copy of the tile
reset. Synthesis took 76 minutes and timing a few more, with Yosys at
1.3 GB at its peak, on a machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full tile
   * - Cells
     - 515,419
   * - Flops
     - 70,945
   * - Macros
     - 4
   * - Area (um2)
     - 84,123
   * - Worst ``clk_i`` (register to register) slack
     - 389 ps (an invalidation operand of the shootdown engine through the
       S-stage walk cache compares to the answer register)
   * - Worst ``input`` slack
     - 628 ps (``down_link_ready_i`` to the MTQ request register)
   * - Worst ``output`` slack
     - 1,246 ps (L1D miss buffer state to ``dlookup_ready_o``)
   * - Total negative slack
     - 0 ps

Every path group meets 2500 ps before placement. The worst register to
register path has 30 cells. Its invalidation operand drives the 128 entries'
invalidation compares through one buffer with 132 loads, which takes 440 ps.

Two path families failed on the RTL before these changes, which gave 511,467
cells, 70,250 flops, 83,538 um2, -58,211 ps register to register and
-4,411,183 ps of total negative slack.

* The data input of the ring's link reset synchronizer
  (``u_rni/u_link_rst``) was one of the 11,253 loads of the tile's
  synchronized reset net, which has no buffer tree before placement. The
  synchronizer now samples ``rst_copy_no`` of ``wren_rst_sync``, a copy of
  the reset from a flop with one load, and the link reset's timing at the
  ports is unchanged.
* The walk cache lookup and fill paths started at a walker's state, passed
  the walker port arbitration in ``wren_ptw`` (670 ps) and reached the 128
  entry compares through one request net of 191 loads (-718.5 ps). Each walk
  cache array now registers its lookup and fill, so these paths end at the
  registers, and a lookup is answered one cycle later.

Each unit was also synthesized on its own with ``make synth-unit`` at the
shipped configuration, with flat mapping. Slack is the worst setup slack at
the WC corner. Area is the sum of the cell areas and includes the macros.
The rows marked "registered walk cache" were run on the RTL with the
registered walk cache ports. The rows marked "current" were run on the RTL
before that change and also before the starvation hold's release path and
the held-walk count (``wren_sdn``, ``wren_ptw``, ``wren_mtq`` and
``wren_l1_miss``) and the repeated recovery flush (``wren_sdn``) were
changed.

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
     - 62,469
     - 10,865
     - 20,180
     - 1,465
     - 1,039
     - current
   * - ``wren_pwc``
     - 155,247
     - 21,919
     - 23,255
     - 905
     - 636
     - registered walk cache
   * - ``wren_mtq``
     - 50,155
     - 6,983
     - 6,747
     - 980
     - 644
     - current
   * - ``wren_ptw``
     - 37,225
     - 4,251
     - 4,651
     - 904
     - 628
     - registered walk cache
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
     - current
   * - ``wren_ras``
     - 3,792
     - 741
     - 545
     - 2,006
     - 1,616
     - current

Every unit meets 2500 ps register to register on its own before placement.
The deepest register to register paths have 23 to 35 cells and run through
the miss buffers of the L1s, the answer engine of the MTQ and the walkers'
guest table register.

Each walk cache array registers its lookup and fill before the compares.
Before that change, ``make synth-unit UNIT=wren_pwc`` gave 154,686 cells,
21,365 flops, 23,069 um2, 1,000 ps register to register and 102 ps on the
``input`` group, from the fill port through the duplicate compare to the age
bits. With the registers, that path starts at the fill register, whose 192
loads take 308 ps, and has 905 ps of slack. The worst ``input`` path then
runs from ``inv_valid_i`` through the invalidation compares to the answer
register (636 ps). ``make synth-unit
UNIT=wren_ptw`` gave the same netlist before and after the change, because
the register is on the walk cache side of the walker ports.

Known limits
------------

The full tile meets 2500 ps before placement with ideal clocks and without
wire parasitics. Whether it still does after placement, clock tree and
routing is not known, because ``make pnr`` is not built.
