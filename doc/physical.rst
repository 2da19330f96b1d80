Physical design
===============

The tile is synthesized and timed with the stock OpenROAD flow on the ASAP7
platform. Each L2 way maps to one ``fakeram7_256x256`` macro, and every other
array is built from flops. ``make synth`` runs the flow's synthesis step on the
full tile at the shipped configuration and then times the netlist at the slow
corner. ``make pnr`` places and routes the design at the layout
configuration one unit at a time, and runs the tile's synthesized netlist in
two gate-level tests.

Running synthesis
-----------------

You need OpenROAD-flow-scripts, with ``FLOW_HOME`` set to its ``flow``
folder. To synthesize and time the whole tile, run::

   make synth

To synthesize one unit as its own top, name its module::

   make synth-unit UNIT=wren_l1d

To synthesize a unit at the layout configuration instead, set the top's
parameters through the environment::

   SYN_PARAMS="Cfg WrenCfgLayout" make synth-unit UNIT=wren_ptw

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
       path of each path group, and for the tile the worst paths between
       and through units and the unit check
   * - ``timing.rpt``
     - the worst path of each group in full, the 40 worst endpoints and the
       worst hold path at the fast corner
   * - ``units.rpt``
     - for the tile only, the worst path between each pair of units and the
       worst path through each unit (see Paths between units)
   * - ``synth_stat.txt``
     - the flow's cell statistics
   * - ``flow.log``, ``sta.log``
     - the output of the flow and of the timing run

The design is read by slang with ``SYNTHESIS`` and ``WREN_ASAP7`` defined,
so ``wren_ram_sp`` instantiates the macros. Unless ``SYN_PARAMS`` is set,
every module's ``Cfg`` parameter keeps its default, ``WrenCfgDefault``, and
struct ports reach the netlist as flat bit vectors. ``SYNTH_ARGS = -noabc``
leaves the mapping to the flow's own ABC run against the slow corner's
libraries. ``SYNTH_HIERARCHICAL = 1``
keeps every module above the platform's size threshold (1,000 NAND2
equivalents) as its own block through mapping, because ABC's run time grows
faster than the logic and the flat tile did not finish in three hours. Each
walk cache entry (``wren_pwc_entry``) carries the ``keep_hierarchy``
attribute for the same reason. The timing run reads the netlist flat.

Constraints
-----------

``syn/constraint.sdc`` is shared by the tile, the units and the layout runs,
and has no timing exceptions. Each of its figures carries its reason in the
file.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock ``clk_i`` period
     - 2500 ps (400 MHz)
   * - input and output delay, maximum
     - 500 ps on every input but ``clk_i`` and on every output
   * - input delay, minimum, ring ports
     - -170 ps on ``ring_in_i``, ``ring_out_credit_i``, ``up_link_ready_i``
       and ``down_link_ready_i``
   * - input delay, minimum, other ports
     - -70 ps on every other input but ``clk_i``
   * - output delay, minimum
     - -30 ps on every output, so each output must hold for 30 ps after the
       unit's clock

Port delays count from the clock pin of one flop of the unit itself, not
from the ideal clock edge. Before clock tree synthesis the reference pin has
no insertion delay, so synthesis timing is the same as from the ideal edge.
After it, the flops of a small unit see 70 to 250 ps of insertion delay, and
those of ``wren_l2s``, whose macros spread its flops, about 600 ps. Counted
from the ideal edge, a minimum input delay of 200 ps left the inputs of
``wren_l2s`` 367 ps short of hold after clock tree synthesis, more than the
flow's hold repair could mend with its buffers.

The minimum delays split the hold window of each boundary, the skew between
the two clocks plus the receiver's hold time, between its two sides. The
sender must hold each output for the clock-to-Q and wire that the receiver
counts on, and the receiver's paths from the port must cover the skew and its
own hold time. The figures come from the BC Liberty files and the clock trees
of the unit layouts:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Source
   * - Clock-to-Q of the sending flop
     - 30 ps
     - the fastest flop at BC, ``DFFHQNx1`` at 5 ps clock slew and 0.72 fF,
       32.2 ps, rounded down
   * - Wire to the neighbour
     - 0 ps
     - a neighbour can place its flop against the shared boundary
   * - Hold time of the receiving flop
     - up to 18.3 ps
     - ``DFFASRHQNx1`` at clock slews up to 40 ps, which the timing run
       takes from the library at each flop
   * - Skew between two units of one tile
     - 100 ps
     - ``wren_ras`` places its flops 78.6 to 93.4 ps from its clock pin at
       BC, a spread of 16% of its insertion delay, which is taken of the
       tile tree's 600 ps
   * - Skew between two tiles
     - 200 ps
     - the ring ports join the trees of two tiles, which share no branch, so
       the skew of each adds

The minimum input delay is the clock-to-Q and wire less the skew: -70 ps
inside the tile and -170 ps at the ring ports, where ``wren_rni`` of one
tile faces ``wren_rni`` of the next. The SDC selects the ring inputs by name,
in ``wren_rni`` and in ``wren_tile``. The ring outputs keep the -30 ps of
every output, because the receiving tile covers the skew. A link with no logic
between two flops, such as the ring credit from ``credit_out_q`` of one tile
into ``credit_q`` of the next, must therefore be padded by hold buffers at
the receiving inputs. The tile's other ports (AXI, APB, cluster port and
straps) take the figures of one tile, so the blocks that face them must share
the tile's tree or meet its skew. The skews are a budget for the trees of
the tile and the cluster, which are never laid out here. The tile's tree must
place the flops of every unit, ``wren_l2s`` included, within 100 ps of each
other at BC, and the flops of ``wren_rni`` at two neighbouring tiles must be
within 200 ps of each other, the cluster's distribution of ``clk_i``
included.

Setup is checked at the WC corner (SS, 0.63 V, 100 C) and hold at the BC
corner (FF, 0.77 V, 25 C). The clock is ideal, no wire load or parasitics are
applied, and nets are not buffered, so the figures are post-synthesis
estimates. The inputs miss hold at BC in these runs, because the hold
buffers that cover the negative minimum input delays are added only after
clock tree synthesis, and hold is signed off on the layouts. Recovery and
removal checks are left out, because the reset nets have no buffer tree
before placement. The paths are reported in three groups:
``clk_i`` for register to register, ``input`` for paths from an input port
and ``output`` for paths to an output port. A unit's port delays stand for the
neighbouring units, so its ``input`` and ``output`` paths are only a guide,
and its ``clk_i`` group is the one to fix in its own RTL.

Paths between units
~~~~~~~~~~~~~~~~~~~

In the full tile no port delay stands between the units, and no layout
covers the wires between them. The timing run of ``make synth`` therefore
also checks the register to register paths that cross unit boundaries. A
unit is an instance of ``wren_tile`` whose module is kept through synthesis
(``u_l1d``, ``u_rni``, ``u_l2s`` and the other units of ``make pnr``). The
tile's own cells and the small modules flattened into it count as the tile.

A path through a unit enters it from another unit or the tile and leaves it
again, so it crosses at least two unit boundaries. Every such path must have
at least 200 ps of slack at the WC corner. For each unit the run searches all
paths that pass a pin where a net enters the unit and then a pin that the
unit drives outside itself. ``units.rpt`` lists the worst path between each
pair of start and end units, and the worst path through each unit with the
number of endpoints below the margin. The run adds these lines to
``summary.txt``:

.. list-table::
   :header-rows: 1

   * - Line
     - Contents
   * - ``between_units``
     - the worst path that crosses at least one unit boundary, with the units
       it passes
   * - ``through_unit``
     - the worst path through a unit
   * - ``unit_check``
     - ``PASS``, or ``FAIL`` with the count of endpoints below 200 ps on
       paths through a unit

``make synth`` fails unless the check passes.

Results
-------

``make synth`` gives the figures below for the full tile at the shipped
configuration at commit 6d82224. The RTL of ``wren_l1i``, ``wren_l1d`` and
``wren_sdn`` has changed since. The run took 55 minutes, with 4.6 GB at its peak in the timing
run, on a machine shared with unit layouts.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - Cells
     - 608,560
     - ``make synth``
   * - Flops
     - 79,263
     - ``make synth``
   * - Macros
     - 4
     - ``make synth``
   * - Area (um2)
     - 95,653
     - ``make synth``
   * - Worst ``clk_i`` (register to register) slack
     - 214.6 ps over 51 levels, from the ring interface's response ejection
       (``u_rni/rsp_eject_valid_q``) through the data L1's fill checks to
       the lap count of its miss entries
       (``u_l1d.u_l1/u_miss/u_entries/laps_q``)
     - ``make synth``
   * - Worst ``input`` slack
     - 473.2 ps over 34 levels, from ``down_link_ready_i`` to the RAS records
     - ``make synth``
   * - Worst ``output`` slack
     - 728.3 ps, from the data L1's output register to ``dlookup_ready_o``
     - ``make synth``
   * - Total negative slack
     - 0 ps
     - ``make synth``
   * - Worst path through a unit
     - 593.5 ps over 42 levels, from the read pointer of the ring interface's
       invalidation buffer through the shootdown engine into the RAS records,
       ``unit_check`` ``PASS``
     - ``make synth``

The tile meets 2500 ps before placement. Its worst register to register
paths cross one unit boundary. They start at the ring interface's response
ejection and pass the data L1's fill checks and its window of answerable
generations to the entry timers and lap counts of the miss entries.

Timing choices in the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~

Eight choices in the RTL exist to meet the clock. They are listed here so
that you keep them when you change the units involved.

.. list-table::
   :header-rows: 1

   * - Choice
     - Reason
   * - The ring interface's request and response stops are built with
       ``Broadcast`` off and eject a unicast flit without the pass grant.
     - A stop needs the pass grant only when it copies a broadcast, which
       these classes never carry, but synthesis cannot tell this from the
       flit's stored bits. With the grant, the data L1's local miss ran
       through the request stop's pass grant and the ejection into the
       slice's admission and arbitration in one cycle, which missed 2500 ps.
   * - The ring interface registers every local fill.
     - The select of the slice's response merge drives the whole response.
       Without the register it reached the requester compare that steers a
       local fill and the data L1's fill checks in the same cycle. The
       register adds one cycle to an L1 miss that its own slice answers,
       which then takes the whole bound of 8 cycles.
   * - The data L1 builds its direct request from the first new miss of the
       cycle, whether or not the miss may go direct.
     - The token offer of ``wren_rni`` then reaches only ``miss_valid_o``.
       When the offer also selected the request's fields, the local miss ran
       from the L1's token count through the offer, the field select, the
       ring interface's home hash of the request and its choice of the local
       miss into the slice's admission, with 32.4 ps of slack.
   * - The slice's admission looks up a local request among the own tile's
       bits, selected by the registered ``tile_id``, and compares both
       outcomes of the own tile's cap before the local admission is known.
     - The local request arrives late in the cycle. Before, its admission
       decoded the requester's bit and counted the 20 bits of its tile into
       the cap register (``full_q``), about 800 ps of the path above.
   * - The tile registers its ``tile_id_i`` strap in reset.
     - The strap's 500 ps input delay would otherwise reach the same
       requester compare and fill checks.
   * - The ring's link reset synchronizer (``u_rni/u_link_rst``) samples
       ``rst_copy_no`` of ``wren_rst_sync``, a copy of the tile reset from a
       flop of its own.
     - The tile's synchronized reset net has thousands of loads and no buffer
       tree before placement, so a synchronizer fed from it cannot be timed.
       The link reset's timing at the ports is the same.
   * - The data L1's token register keeps every admission token for one more
       cycle, and the registered entry state then decides whether it is still
       held.
     - Whether an answered entry keeps its token follows from the next state of
       its window, which a fill reaches late in the cycle. Decided before the
       register, it puts the response ejection of ``wren_rni`` 127.1 ps past
       the clock in ``make synth``. The held token is the same in every
       cycle.
   * - Each walk cache array registers its lookup and fill before the
       compares.
     - The lookup and fill start at a walker's state and pass the walker port
       arbitration in ``wren_ptw`` (about 670 ps) before one request net
       drives the 128 entry compares. A lookup is answered one cycle later.
       The fill register's 192 loads take about 308 ps and start the walk
       cache's worst register to register path.

Units
~~~~~

``make synth-unit`` synthesizes each unit as its own top at the shipped
configuration. Slack is the worst setup slack at the WC
corner in each path group. Area is the sum of the cell areas and includes the
four macros of ``wren_l2s``. Every unit has changed since the run that the
table gives, and the README's measured results give the slack of each unit
synthesized alone since.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - ``clk_i`` slack (ps)
     - ``input`` slack (ps)
     - ``output`` slack (ps)
     - Make target
   * - ``wren_axi``
     - 1,758
     - 398
     - 268
     - 1,934.5
     - 1,541.7
     - 1,638.1
     - ``make synth-unit UNIT=wren_axi``
   * - ``wren_ras``
     - 3,792
     - 741
     - 545
     - 2,006.1
     - 1,615.9
     - 1,826.3
     - ``make synth-unit UNIT=wren_ras``
   * - ``wren_csr``
     - 7,356
     - 1,257
     - 1,096
     - 1,695.4
     - 1,395.9
     - 1,395.9
     - ``make synth-unit UNIT=wren_csr``
   * - ``wren_sdn``
     - 24,368
     - 3,119
     - 3,148
     - 733.2
     - 521.8
     - 372.6
     - ``make synth-unit UNIT=wren_sdn``
   * - ``wren_rni``
     - 24,834
     - 4,320
     - 3,526
     - 1,647.0
     - 952.7
     - 952.7
     - ``make synth-unit UNIT=wren_rni``
   * - ``wren_ptw``
     - 38,387
     - 4,286
     - 4,749
     - 673.0
     - 537.5
     - 1,155.1
     - ``make synth-unit UNIT=wren_ptw``
   * - ``wren_l1i``
     - 50,587
     - 6,687
     - 7,431
     - 920.3
     - 507.1
     - 1,004.4
     - ``make synth-unit UNIT=wren_l1i``
   * - ``wren_mtq``
     - 53,594
     - 7,350
     - 7,051
     - 908.3
     - 679.5
     - 713.1
     - ``make synth-unit UNIT=wren_mtq``
   * - ``wren_l2s``
     - 88,976
     - 14,624
     - 23,625
     - 1,206.7
     - 653.9
     - 653.9
     - ``make synth-unit UNIT=wren_l2s``
   * - ``wren_l1d``
     - 138,981
     - 13,429
     - 18,743
     - 630.3
     - 181.8
     - 914.0
     - ``make synth-unit UNIT=wren_l1d``
   * - ``wren_pwc``
     - 155,247
     - 21,919
     - 23,255
     - 904.5
     - 635.6
     - 1,555.5
     - ``make synth-unit UNIT=wren_pwc``

Every unit meets 2500 ps in every group. The tightest figures are the data
L1's ``input`` group, from the epoch of ``clean_i`` through the fill checks to
an entry's miss timer, and the shootdown engine's ``output`` group, from the
originator's request valid register to ``err_fatal_o``.

Place and route
---------------

At the layout configuration (``WrenCfgLayout``: 8-entry L1s, 64 L2 sets, 8
MTQ entries, 2 walkers and 8 + 8 walk cache entries) the tile maps to 243,116
cells (``make pnr-gate``), with four ``fakeram7_64x256`` macros. The router
handles about 40,000 cells within 10 GB, so the tile is not laid out whole. ``make pnr`` lays out each of the eleven units as its own top
instead, at the same configuration and from the same ``syn/config.mk`` and
``syn/constraint.sdc``, and runs the whole tile's netlist in two gate-level
tests. To run all of it, smallest unit first, use::

   make pnr

To lay out one unit, or to run only one gate-level test, use::

   make pnr-unit UNIT=wren_mtq
   make pnr-gate
   make gate-test

Each unit goes through the flow's ``synth``, ``floorplan``, ``place``,
``cts`` and ``route`` steps with ``PNR_CORES`` threads, afresh in
``build/pnr/<module>/``. The routed design is then loaded, its parasitics are
extracted with OpenRCX, and it is timed at both corners with recovery and
removal checks included. A unit passes when:

* every net with two or more pins has wires,
* the detailed router's last violation count is 0 and its DRC report lists
  no violation,
* the worst setup slack and the worst hold slack are not negative at WC or
  at BC.

A missing log, report or figure fails the unit. ``make pnr`` goes on with the
next unit after a failure, prints the figures of every unit and fails at the
end, naming the units that failed.

.. list-table::
   :header-rows: 1

   * - Flow setting
     - Value
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``CORE_MARGIN``
     - 40%, 1, 2 um
   * - ``PLACE_DENSITY``
     - 0.60
   * - ``REMOVE_ABC_BUFFERS``
     - 1, so the floorplan skips timing repair, because the unbuffered reset
       net misses by tens of nanoseconds before placement
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
   * - ``NUM_CORES``
     - 3, set by ``PNR_CORES``, to leave room for other jobs on a shared
       machine
   * - hold buffer budget of ``repair_timing``
     - 100% of the cells, set by ``syn/hold_repair.tcl`` after clock tree
       synthesis and global routing, because the flow's 20% stopped the hold
       repair of ``wren_ras`` at -56.5 ps

.. list-table::
   :header-rows: 1

   * - File in ``build/pnr/<module>/``
     - Contents
   * - ``figures.txt``
     - slack at both corners, cells, area, utilization, the earliest and
       latest clock arrival at a flop at BC, DRC count, unrouted nets, wire
       length, run time and peak memory
   * - ``summary.txt``
     - the figures measured on the routed design
   * - ``timing.rpt``
     - the worst setup and hold path at each corner in full and the 20
       worst endpoints of each
   * - ``flow.log``, ``check.log``
     - the output of the flow and of the check

Gate-level test
~~~~~~~~~~~~~~~

``make pnr-gate`` synthesizes the whole tile at the layout configuration and
simulates the netlist in Icarus Verilog with the platform's RVT cell models
and ``empty.v``. The ``fakeram7`` macros have no models in the platform, so
``dv/gate`` has its own, which write or read one word at a clock edge like
``wren_ram_model``. Every flop and every macro word starts unknown.

The test (``dv/gate/wren_gate_tb.sv``) holds ``rst_ni`` low for 8 cycles and
checks that the 29 control outputs are known and low: every valid, ready and
acknowledge, the three flit valids of ``ring_out_o``, ``ring_in_credit_o``,
``link_ready_o``, the AXI and APB handshakes, ``apb_pslverr_o`` and
``irq_o``. From there to the end it checks every cycle that they are known.
After reset it runs the register checks of the cluster test ``registers`` on
one tile: the identification and configuration registers must read the
layout configuration, an unmapped and an unaligned offset must answer with
an error, and a control register must be written and read back while the
identification register ignores a write. It then runs 1,200 more cycles, past
the memory port's drain interval. A lone tile cannot complete its sync
request without the ring, so its lookup ports stay not ready and the test
makes no lookup.

``make gate-test`` puts the same netlist at tile 0 of an eight-tile ring whose
other tiles are RTL, and runs lookups, a global invalidate and register reads
through it under Verilator. It is described under Gate-level tests in the
verification document.

Layout results
~~~~~~~~~~~~~~

``make pnr-unit`` lays out each unit alone at the layout configuration, the
step that ``make pnr`` runs for every unit. Cells count the routed design
without fill, tap and decap cells, so they include the buffers of placement,
clock tree and hold repair. Area is the cell area. Slack is in ps, after
OpenRCX extraction. Every unit but ``wren_l2s`` was laid out under the
present constraints. ``wren_l1d`` and ``wren_rni`` were laid out at commit
6d82224, the others on the present RTL. The RTL of ``wren_l1d`` has changed
since, and that of ``wren_rni`` in its assertions only.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Make target
   * - ``wren_axi``
     - 3,550
     - 413
     - 0
     - 1,273.4
     - 85.0
     - 1,655.9
     - 11.5
     - ``make pnr-unit UNIT=wren_axi``
   * - ``wren_ras``
     - 9,380
     - 954
     - 0
     - 1,265.0
     - 88.2
     - 1,665.8
     - 17.1
     - ``make pnr-unit UNIT=wren_ras``
   * - ``wren_pwc``
     - 23,546
     - 3,527
     - 0
     - 543.4
     - 69.1
     - 1,294.6
     - 15.8
     - ``make pnr-unit UNIT=wren_pwc``
   * - ``wren_csr``
     - 10,453
     - 1,349
     - 0
     - 797.0
     - 90.6
     - 1,355.5
     - 18.6
     - ``make pnr-unit UNIT=wren_csr``
   * - ``wren_mtq``
     - 27,699
     - 3,977
     - 0
     - 168.9
     - 84.4
     - 918.5
     - 12.8
     - ``make pnr-unit UNIT=wren_mtq``
   * - ``wren_ptw``
     - 22,903
     - 2,762
     - 0
     - 321.4
     - 85.3
     - 1,222.2
     - 12.8
     - ``make pnr-unit UNIT=wren_ptw``
   * - ``wren_sdn``
     - 30,363
     - 3,691
     - 0
     - 104.4
     - 80.0
     - 884.8
     - 12.2
     - ``make pnr-unit UNIT=wren_sdn``
   * - ``wren_rni``
     - 40,918
     - 4,819
     - 0
     - 151.9
     - 72.9
     - 860.7
     - 2.8
     - ``make pnr-unit UNIT=wren_rni``
   * - ``wren_l1i``
     - 31,028
     - 4,264
     - 0
     - 53.2
     - 70.3
     - 1,107.1
     - 14.7
     - ``make pnr-unit UNIT=wren_l1i``
   * - ``wren_l1d``
     - 38,729
     - 5,166
     - 0
     - 23.7
     - 74.9
     - 1,090.1
     - 17.2
     - ``make pnr-unit UNIT=wren_l1d``

Under the present constraints ``wren_ras`` needs 3,703 hold buffers, 3,698
after clock tree synthesis and 5 after global routing, which raise it from
5,677 to 9,380 cells and its utilization from 50.6% to 70.6%. Its worst
hold path at BC runs from ``err_i`` to a record flop. ``wren_rni`` needs
14,334 hold buffers after clock tree synthesis, for 4,671 endpoints, and
242 after global routing, which raise it to 40,918 cells. Its ring inputs
carry the skew of two trees in their minimum delay, and its worst hold path
at BC runs from ``up_link_ready_i`` to the credit count of its invalidation
stop, with 2.8 ps.

Every net of the units above is routed and the router reports no
violation. Utilization is the cell area over the core. The clock tree
column gives the earliest and latest arrival of ``clk_i`` at a flop at BC.
The constraints allow 100 ps of skew between the flops of two units. Run
time covers the flow's steps from synthesis to detailed route, with the
number of threads, and peak memory is the largest of any step. The units
ran on a machine shared with other builds, so the run times are long for
the size.

.. list-table::
   :header-rows: 1

   * - Unit
     - Utilization
     - Router DRC violations
     - Wire (um)
     - Clock tree at BC (ps)
     - Run time, threads
     - Peak memory
     - Make target
   * - ``wren_axi``
     - 63.6%
     - 0
     - 11,137
     - 66.5 to 71.3
     - 8 min, 3
     - 3.4 GB
     - ``make pnr-unit UNIT=wren_axi``
   * - ``wren_ras``
     - 70.6%
     - 0
     - 31,901
     - 72.4 to 79.7
     - 43 min, 3
     - 2.9 GB
     - ``make pnr-unit UNIT=wren_ras``
   * - ``wren_pwc``
     - 44.0%
     - 0
     - 132,065
     - 105.4 to 116.4
     - 42 min, 3
     - 8.1 GB
     - ``make pnr-unit UNIT=wren_pwc``
   * - ``wren_csr``
     - 47.9%
     - 0
     - 44,465
     - 71.2 to 78.3
     - 24 min, 2
     - 3.7 GB
     - ``make pnr-unit UNIT=wren_csr``
   * - ``wren_mtq``
     - 43.5%
     - 0
     - 176,549
     - 108.5 to 125.1
     - 81 min, 3
     - 9.9 GB
     - ``make pnr-unit UNIT=wren_mtq``
   * - ``wren_ptw``
     - 45.8%
     - 0
     - 113,541
     - 97.9 to 109.5
     - 69 min, 3
     - 7.2 GB
     - ``make pnr-unit UNIT=wren_ptw``
   * - ``wren_sdn``
     - 45.6%
     - 0
     - 123,524
     - 111.3 to 127.0
     - 95 min, 3
     - 8.9 GB
     - ``make pnr-unit UNIT=wren_sdn``
   * - ``wren_rni``
     - 55.1%
     - 0
     - 164,988
     - 110.2 to 126.2
     - 63 min, 3
     - 10.8 GB
     - ``make pnr-unit UNIT=wren_rni``
   * - ``wren_l1i``
     - 43.1%
     - 0
     - 159,030
     - 117.2 to 143.6
     - 102 min, 3
     - 10.2 GB
     - ``make pnr-unit UNIT=wren_l1i``
   * - ``wren_l1d``
     - 42.7%
     - 0
     - 238,758
     - 137.2 to 156.5
     - 71 min, 3
     - 12.3 GB
     - ``make pnr-unit UNIT=wren_l1d``

``wren_l2s`` misses the layout target. It did not pass in two attempts. It
is larger than the router's budget of about 40,000 cells, and its detailed
router has not finished within the machine's memory. Its best
attempt, with two threads, passed placement, clock tree synthesis and global
routing and gave the figures below. It ran on the RTL before the admission
reported two discards of one cycle as two events, which adds a few flops to
the slice. The slack is the flow's estimate after
global routing, before extraction.

.. list-table::
   :header-rows: 1

   * - Figure of ``wren_l2s``
     - Value
     - Make target
   * - Instances at the floorplan
     - 43,755
     - ``make pnr-unit UNIT=wren_l2s``
   * - Instances after placement
     - 47,423
     - ``make pnr-unit UNIT=wren_l2s``
   * - Core area (um2)
     - 31,688
     - ``make pnr-unit UNIT=wren_l2s``
   * - Macros
     - 4 ``fakeram7_64x256``
     - ``make pnr-unit UNIT=wren_l2s``
   * - Setup slack WC after global routing
     - +10.2 ps
     - ``make pnr-unit UNIT=wren_l2s``
   * - Clock minimum period after global routing
     - 2,489.78 ps
     - ``make pnr-unit UNIT=wren_l2s``
   * - Hold violations after global routing
     - none
     - ``make pnr-unit UNIT=wren_l2s``
   * - Detailed routing
     - stopped at 50% of its first iteration, at 15.1 GB
     - ``make pnr-unit UNIT=wren_l2s``

The other attempt ran out of memory at 19.5 GB. With four threads, the
detailed router's first iteration took 28 minutes and ended with 8,489
violations. ``make pnr`` as a whole has not been run, because it needs a
routed ``wren_l2s``.

``make pnr-gate`` and ``make gate-test`` passed on the tile's netlist at the
layout configuration at commit 04528e0, with the figures below. The RTL of
``wren_l1i``, ``wren_l1d``, ``wren_rni`` and ``wren_sdn`` has changed since.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - Cells of the tile
     - 243,116
     - ``make pnr-gate``
   * - Synthesis time
     - 12 minutes with the Icarus test, 0.69 GB at the peak of synthesis
     - ``make pnr-gate``
   * - Control outputs from unknown state
     - all 29 known and low at the end of the 8 reset cycles, and known in
       each of the 1,242 cycles after it, 1,250 cycles in all
     - ``make pnr-gate``
   * - Register reads
     - every read matched
     - ``make pnr-gate``
   * - Lookups through the netlist at tile 0 of eight
     - 96 accepted, answered and checked by the reference model
     - ``make gate-test``
   * - AXI reads of the walkers
     - 7
     - ``make gate-test``
   * - Global invalidate (epoch 265)
     - acknowledged by tiles 1 to 7, completed in 43 cycles with status OK
     - ``make gate-test``
   * - Checks
     - 217 passed, 0 failed
     - ``make gate-test``
   * - Verilating the ring test
     - 10 min 8 s, 5.29 GB
     - ``make gate-test``
   * - Compiling the ring test
     - 5 min 25 s, 0.99 GB
     - ``make gate-test``

Known limits
------------

The full tile meets 2500 ps before placement with ideal clocks and without
wire parasitics. Whether it still does after placement, clock tree and
routing is not known, because the tile is never laid out whole. The units
are laid out alone, so the wires between units and the tile's reset and clock
trees are not part of any layout, and the port delays of the SDC stand in for
them.

The worst register to register path of the tile has 214.6 ps before
placement and crosses the boundary from ``wren_rni`` into ``wren_l1d`` (see
Results), so it is the path most likely to fail once wires are added.

``wren_l2s`` has no routed layout, so no unit layout covers the L2 slice and
its macros, and ``make pnr`` does not pass as a whole. Its 47,423 instances after
placement exceed the router's budget of about 40,000, and its detailed
router has not finished within the memory of the machine.
