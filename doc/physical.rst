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

``syn/constraint.sdc`` is shared by the tile, the units and the layout runs,
and has no timing exceptions.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock ``clk_i`` period
     - 2500 ps (400 MHz)
   * - input delay, maximum and minimum
     - 500 ps and 200 ps on every input but ``clk_i``
   * - output delay, maximum and minimum
     - 500 ps and 50 ps on every output

Port delays count from the clock pin of one flop of the unit itself, not
from the ideal clock edge. Every unit sits on the tile's single clock tree, so
a neighbouring unit's flop sees about the same insertion delay as the unit's
own, and the minimum input delay stands for that flop's clock-to-Q and a
short path. Before clock tree synthesis the reference pin has no insertion
delay, so synthesis timing is the same as from the ideal edge. After it, the
flops of a small unit see 70 to 250 ps of insertion delay, and those of
``wren_l2s``, whose macros spread its flops, about 600 ps. Counted from the
ideal edge, the minimum input delay of 200 ps left its inputs 367 ps short of
hold after clock tree synthesis, and the hold repair ran out of buffers.
Units laid out before this reference was used were constrained from the ideal
edge and must be laid out again with it.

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
figures below. The present column was run on the RTL with the local fill
register of the ring interface, the unicast ejection of its request and
response stops and the registered ``tile_id_i`` strap, together with the
hold limit of ``wren_sdn`` and ``wren_ptw``. Yosys took 33 minutes at 1.5 GB
at its peak, on a machine shared with other builds. The same RTL before the
hold limit was merged gave 583,966 cells, 78,024 flops, 93,187 um2, 88.0 ps
register to register over 53 levels, 410.6 ps on ``input``, 1,032.3 ps on
``output`` and no negative slack, in 42 minutes. The
previous column was run on the RTL of commit ``f8c8efa``, with the
registered recall of the L1s, the walker start change and the shootdown
cancel, in about 75 minutes. The earlier column was run on the RTL with the
registered walk cache ports and with the link reset synchronizer fed from
its own copy of the tile reset, before the 16-entry data miss buffer, and
took 76 minutes with Yosys at 1.3 GB at its peak.

.. list-table::
   :header-rows: 1

   * - Figure
     - Present
     - Previous
     - Earlier
   * - Cells
     - 584,583
     - 585,276
     - 515,419
   * - Flops
     - 78,109
     - 77,858
     - 70,945
   * - Macros
     - 4
     - 4
     - 4
   * - Area (um2)
     - 93,276
     - 93,247
     - 84,123
   * - Worst ``clk_i`` (register to register) slack
     - 21.9 ps over 54 levels
     - -52.2 ps over 61 levels
     - 389 ps
   * - Worst ``input`` slack
     - 514.2 ps over 36 levels (``down_link_ready_i`` to the RAS records)
     - -27.8 ps over 48 levels (``tile_id_i`` to an L1D token register)
     - 628 ps (``down_link_ready_i`` to the MTQ request register)
   * - Worst ``output`` slack
     - 989.0 ps (L1D miss buffer state to ``dlookup_ready_o``)
     - 1,011.1 ps (L1D miss buffer state to ``dlookup_ready_o``)
     - 1,246 ps (L1D miss buffer state to ``dlookup_ready_o``)
   * - Total negative slack
     - 0 ps
     - -988.1 ps
     - 0 ps

The present RTL meets 2500 ps before placement. Its worst register to
register path is the local miss itself. It starts at the token count of the
data L1's ledger (``tokens_used_o``), passes the ring interface's
token turn, the data L1's direct issue and the ring interface's choice of
the local miss, and ends at the slice's per-tile cap register
(``u_l2s/u_input.u_admit/full_q``), which counts the inside bits after the
admission of the cycle. The eight cap registers have 21.9 to 96.3 ps of
slack (88 to 169 ps before the hold limit was merged). The margin is that of a
netlist without wires between the units, and the local miss has no cycle
left to give (see Known limits).

On the RTL of commit ``f8c8efa`` the tile missed 2500 ps before placement.
Its worst register to register path started at the token count of the
instruction L1's ledger (``u_l1i.u_l1/u_miss/u_ledger/tokens_used_o``),
passed the ring interface's token turn, the data L1's direct issue and the
home hash of its miss, and ended at the miss tracker's free entry register
(``u_mtq/free_q``). Each unit met 2500 ps on its own, because the unit
constraints budget 500 ps at each port and these paths cross several ports
in one cycle. A timing run on that netlist, to each failing endpoint in
turn, showed three structures:

.. list-table::
   :header-rows: 1

   * - Endpoints
     - Slack
     - Path
   * - ``u_mtq/free_q``, ``u_mtq/resv_avail_o`` and 12 address pins of the
       L2 way macros
     - -52.2 ps to -1.3 ps
     - the local injection of the data L1's miss into the request stop's
       pass grant, on into the ejection of the request at the buffer head,
       the slice's ring admission and its arbitration
   * - 2 ``token_q`` and 82 ``timer_q`` flops of the data L1's miss buffer
     - -48.7 ps to -0.4 ps
     - the select of the slice's response merge (``u_l2s/u_rsp``), which
       drives the whole response and reached the ring interface at 547 ps,
       through the requester compare that steers a local fill, into the data
       L1's fill checks
   * - 24 of the same flops, from ``tile_id_i``
     - -27.8 ps to -0.95 ps
     - the same compare and fill checks, from the port's 500 ps input delay

The first path was false in operation. A stop ejects a flit on the pass
grant only when it copies a broadcast, which the request class never
carries, but synthesis could not tell this from the flit's stored bits. A
register on the local request or on the token turn would have left the
second structure, and a registered strap alone would have left both
register to register structures. The RTL therefore has three changes. The
request and response stops are built with ``Broadcast`` off and eject
without the pass grant. The ring interface registers every local fill,
which adds one cycle to an L1 miss that its own slice answers. The tile
registers ``tile_id_i`` in reset, so the strap's input delay reaches no
compare.

The cluster tests of ``test-top2`` below were run with seed 1 on the RTL
before and after these changes, and gave the same figures after them once
the hold limit was merged in. The local miss now takes the whole bound of
8 cycles, and the remote figures are unchanged. The worst slice of
``walk_rate`` lost some of its margin to the target of 16 cycles a walk.

.. list-table::
   :header-rows: 1

   * - Figure, two-tile testbench
     - Before
     - After
   * - ``latency``, L1 miss to fill, local home slice
     - 7 cycles
     - 8 cycles
   * - ``latency``, L1 miss to fill, remote home slice
     - 11 cycles
     - 11 cycles
   * - ``latency_hops``, worst at 0 and 1 hops
     - 7 and 11 cycles
     - 8 and 11 cycles
   * - ``walk_rate``, worst slice
     - 13.1 cycles a walk
     - 14.0 cycles a walk
   * - ``walk_rate_slices``, slices 0 and 1
     - 12.7 and 12.5 cycles a walk
     - 12.9 and 12.5 cycles a walk

On the RTL of the earlier column the worst register to register path had 30
cells. Its invalidation operand drove the 128 entries' invalidation compares
through one buffer with 132 loads, which took 440 ps.

Two path families failed on the RTL before the registered walk cache ports
and the link reset copy, which gave 511,467
cells, 70,250 flops, 83,538 um2, -58,211 ps register to register and
-4,411,183 ps of total negative slack.

* The data input of the ring's link reset synchronizer
  (``u_rni/u_link_rst``) was one of the 11,253 loads of the tile's
  synchronized reset net, which has no buffer tree before placement. The
  synchronizer now samples ``rst_copy_no`` of ``wren_rst_sync``, a copy of
  the reset from a flop of its own, and the link reset's timing at the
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
changed. The rows marked "16-entry data miss buffer" were run on the RTL
with the data TLB's 16 miss entries, the four-bit requester entry field and
the miss tracker without its takeover of a merge slot. The row marked
"walker start" was run on the RTL in which each walker works out a new walk
after its step logic, before the hold limit. The rows marked "registered
recall" were run on the present RTL of the L1s, with the recall of a waiting
answer registered and the token wants decoded from the entry registers. The
rows marked "shootdown cancel" were run on the RTL before the hold limit, in
which a slot that gives up cancels its request, every broadcast carries the
sequencer's timing, lost requests and dones are repeated within two periods,
and the unit ports are timed from a flop of the unit's own clock tree. The
rows marked "hold limit" were run on the present RTL. The row marked "local
fill register" was run on the present RTL of the ring interface, which
registers local fills and ejects unicast flits without the pass grant.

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
     - 50,587
     - 6,687
     - 7,431
     - 920
     - 507
     - registered recall
   * - ``wren_l1d``
     - 139,027
     - 13,429
     - 18,874
     - 630
     - 202
     - registered recall
   * - ``wren_rni``
     - 24,834
     - 4,320
     - 3,526
     - 1,647
     - 953
     - local fill register
   * - ``wren_l2s`` (4 macros)
     - 88,709
     - 14,616
     - 23,606
     - 1,227
     - 601
     - 16-entry data miss buffer
   * - ``wren_pwc``
     - 155,247
     - 21,919
     - 23,255
     - 905
     - 636
     - registered walk cache
   * - ``wren_mtq``
     - 53,594
     - 7,350
     - 7,051
     - 908
     - 680
     - 16-entry data miss buffer
   * - ``wren_ptw``
     - 38,387
     - 4,286
     - 4,749
     - 673
     - 538
     - hold limit
   * - ``wren_axi``
     - 1,758
     - 398
     - 268
     - 1,935
     - 1,542
     - current
   * - ``wren_sdn``
     - 24,077
     - 3,100
     - 3,110
     - 789
     - 423
     - hold limit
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

Every run in the table meets 2500 ps register to register on its own before
placement. The deepest register to register paths have 23 to 42 cells and run through
the miss buffers of the L1s, the answer engine of the MTQ and the walkers'
guest table register.

On the present RTL, ``make synth-unit UNIT=wren_sdn`` gives 24,077 cells,
3,100 flops and 3,110 um2, against 13,166 cells and 2,315 flops on the RTL
of the rows marked "current". Its worst setup slack is 788.7 ps in the
``clk_i`` group, over 36 levels from the originator's request valid register
to its request register, 536.6 ps in the ``input`` group, from
``inv_tx_ready_i`` to ``err_fatal_o``, and 422.9 ps in the ``output`` group,
over 33 levels from the originator's request valid register to
``err_fatal_o``. Before the hold limit the same target gave 23,212 cells,
567.3 ps in the ``clk_i`` group and 229.0 ps on a path of 31 levels from
``tile_id_i`` to ``err_fatal_o``.
``make synth-unit UNIT=wren_rni`` on the RTL with the local fill register
gives 1,647.0 ps in the ``clk_i`` group, in the invalidation stop's buffer
count, and 952.7 ps in the ``input`` and ``output`` groups, from ``dmiss_i``
to ``local_req_o`` over 11 levels. On the earlier RTL the worst of those
groups was 913.9 ps, from ``dmiss_i`` to ``ring_req_valid_o`` over 14
levels, through the pass grant of the request stop, which no longer reaches
the ejection of a unicast class.

The first run of ``wren_l1d`` with 16 data miss entries missed the clock by
406 ps register to register and by 805 ps from the cleaning input, with
138,104 cells, 13,421 flops and 18,637 um2. Every failing path ended at the
token ledger, which counted the next state of every entry's token bit per
home. The ledger then counted the registered token bits and added the token
taken in the cycle, which gave 139,161 cells, 13,421 flops, 18,693 um2 and
227.0 ps register to register, but the path from ``clean_i`` through the
miss entries' cleaning match and the recall of a waiting answer to the
ledger's ``token_wanted`` register still missed by 172.4 ps over 48 levels.
The recall is now registered and acts a cycle later, and the token wants are
decoded from the entry registers, so the ledger has no register behind the
cleaning match. ``make synth-unit`` then gives the figures below.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``wren_l1d``
     - ``wren_l1i``
   * - Cells
     - 139,027
     - 50,587
   * - Flops
     - 13,429
     - 6,687
   * - Area (um2)
     - 18,874.0
     - 7,431.1
   * - ``clk_i`` (register to register) slack
     - 629.8 ps, 42 levels
     - 920.3 ps, 30 levels
   * - ``input`` slack
     - 202.3 ps, 42 levels
     - 507.1 ps, 32 levels
   * - ``output`` slack
     - 638.0 ps, 19 levels
     - 1,004.4 ps, 12 levels
   * - Total negative slack
     - 0 ps
     - 0 ps

In both units the worst ``input`` path starts at the epoch of ``clean_i``,
and the worst register to register path at an entry's issue epoch. Both run
through the fill checks to an entry's token bit. The worst ``output`` path
runs from ``issue_ok_i`` to ``miss_req_o``.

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

On the RTL before the walker start change, ``make synth-unit
UNIT=wren_ptw`` gave 38,963 cells, 4,271 flops and 4,814 um2, with 271.0 ps
register to register over 51 cells, 633.2 ps on the ``input`` group and
1,050.0 ps on ``output``. The worst path started at the check stage's
response valid (``u_check.rsp_valid_o``), offered one walker's answer with
the check response, passed the answer arbiter and the dispatch's pick of the
lowest free walker, and then ran through the whole next-state logic of the
new walk in another walker, its G-stage launch and restart checks included,
to its start epoch register. At the layout configuration, which has two
walkers, the same RTL gave 20,305 cells and 204.5 ps register to register
over 50 cells. A run at the layout configuration sets the top's parameters
through the environment::

   SYN_PARAMS="Cfg WrenCfgLayout" make synth-unit UNIT=wren_ptw

Each walker now works out a new walk from the dispatched request alone,
after its step logic, so that the start only selects between finished
values, and the walk's cycles are unchanged. Both runs on that RTL, before
the hold limit, gave the figures below.

.. list-table::
   :header-rows: 1

   * - ``make synth-unit UNIT=wren_ptw``
     - Shipped configuration
     - ``SYN_PARAMS="Cfg WrenCfgLayout"``
   * - Cells
     - 37,980
     - 19,590
   * - Flops
     - 4,271
     - 2,333
   * - Area (um2)
     - 4,722.1
     - 2,457.6
   * - ``clk_i`` (register to register) slack
     - 779.2 ps over 35 cells
     - 1,097.8 ps over 30 cells
   * - ``input`` slack
     - 771.3 ps over 29 cells
     - 792.5 ps over 28 cells
   * - ``output`` slack
     - 982.6 ps over 23 cells (to ``walk_event_o``)
     - 1,197.9 ps over 19 cells (to ``walk_ready_o``)
   * - Total negative slack
     - 0 ps
     - 0 ps

In both, the worst ``clk_i`` path runs from the check stage's response valid
through one walker's early answer, the answer arbiter and the dispatch into
the start of a walker, and ends at that walker's G-stage table register
(``u_guest.table_o``). At the shipped configuration the answer is that of
``g_walker[2]`` and the start that of ``g_walker[3]``. At the layout
configuration ``g_walker[1]`` both answers and starts. The worst ``input``
path runs from the memory response (``mem_rsp_i``) to the same kind of
register.

With the hold limit, which names one held walker at a time and restarts a
marked walk after its exclusive write, ``make synth-unit UNIT=wren_ptw``
gives the table's ``wren_ptw`` row: 38,387 cells, 4,286 flops and 4,749 um2,
with 673.0 ps register to register over 44 levels, from a walker's no-fill
mark (``u_restart.nofill_o``) to the held requester register
(``hold_requester_o``), 537.5 ps on ``input`` from ``mem_rsp_i`` to the same
register, and 1,155.1 ps on ``output``. The layout configuration was not run
on this RTL, and ``make pnr-unit UNIT=wren_ptw`` has not been run on it.

Place and route
---------------

At the layout configuration (``WrenCfgLayout``: 8-entry L1s, 64 L2 sets, 8
MTQ entries, 2 walkers and 8 + 8 walk cache entries) the tile maps to 218,613
cells and 36,997 um2, of which the four ``fakeram7_64x256`` macros take 6,070
um2. The router handles about 40,000 cells within 10 GB, so the tile is not
laid out whole. ``make pnr`` lays out each of the eleven units as its own top
instead, at the same configuration and from the same ``syn/config.mk`` and
``syn/constraint.sdc``, and runs the whole tile's netlist in two gate-level
tests. To run all of it, smallest unit first, use::

   make pnr

To lay out one unit, or to run only one gate-level test, use::

   make pnr-unit UNIT=wren_mtq
   make pnr-gate
   make gate-test

Each unit goes through the flow's ``synth``, ``floorplan``, ``place``,
``cts`` and ``route`` steps with three threads, afresh in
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

.. list-table::
   :header-rows: 1

   * - File in ``build/pnr/<module>/``
     - Contents
   * - ``figures.txt``
     - slack at both corners, cells, area, utilization, DRC count, unrouted
       nets, wire length, run time and peak memory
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

The figures below were measured by ``make pnr-unit`` for each unit, which is
the step that ``make pnr`` runs, on a machine shared with other builds (load
average 12 to 17 on 8 cores), so the run times are long for the size. Cells
count the routed design without fill, tap and decap cells, so they include
the buffers of placement, clock tree and hold repair. Area is the cell area.
Slack is in ps, after OpenRCX extraction. None of these units contains a
macro.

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
     - 2,220
     - 312
     - 0
     - 1,439.1
     - 70.9
     - 1,745.4
     - 39.2
     - ``make pnr-unit UNIT=wren_axi``
   * - ``wren_ras``
     - 5,677
     - 684
     - 0
     - 1,534.9
     - 43.0
     - 1,785.3
     - 38.9
     - ``make pnr-unit UNIT=wren_ras``
   * - ``wren_csr``
     - 9,507
     - 1,269
     - 0
     - 1,178.8
     - 63.1
     - 1,426.5
     - 38.9
     - ``make pnr-unit UNIT=wren_csr``
   * - ``wren_mtq``
     - 14,299
     - 2,057
     - 0
     - 414.4
     - 61.9
     - 987.6
     - 37.0
     - ``make pnr-unit UNIT=wren_mtq``
   * - ``wren_pwc``
     - 21,854
     - 3,404
     - 0
     - 723.0
     - 56.5
     - 1,398.9
     - 29.2
     - ``make pnr-unit UNIT=wren_pwc``
   * - ``wren_sdn``
     - 18,368
     - 2,330
     - 0
     - 172.2
     - 54.4
     - 992.0
     - 35.1
     - ``make pnr-unit UNIT=wren_sdn``
   * - ``wren_l1i``
     - 25,684
     - 3,745
     - 0
     - 150.3
     - 73.9
     - 1,045.7
     - 32.5
     - ``make pnr-unit UNIT=wren_l1i``
   * - ``wren_l1d``
     - 33,526
     - 4,702
     - 0
     - 65.2
     - 80.2
     - 1,119.1
     - 34.2
     - ``make pnr-unit UNIT=wren_l1d``

Every net of these units is routed and the router reports no violation.
Utilization is the cell area over the core. Run time covers the flow's steps
from synthesis to detailed route, and peak memory is the largest of any step.
``wren_pwc`` and ``wren_sdn`` ran with three threads and the others with four.

.. list-table::
   :header-rows: 1

   * - Unit
     - Utilization
     - DRC
     - Wire (um)
     - Run time
     - Peak memory
   * - ``wren_axi``
     - 47.0%
     - 0
     - 7,408
     - 13 min
     - 2.0 GB
   * - ``wren_ras``
     - 50.6%
     - 0
     - 18,681
     - 30 min
     - 3.5 GB
   * - ``wren_csr``
     - 45.6%
     - 0
     - 45,476
     - 22 min
     - 3.9 GB
   * - ``wren_mtq``
     - 42.3%
     - 0
     - 69,101
     - 42 min
     - 5.5 GB
   * - ``wren_pwc``
     - 42.5%
     - 0
     - 126,778
     - 104 min
     - 8.0 GB
   * - ``wren_sdn``
     - 44.0%
     - 0
     - 65,282
     - 209 min
     - 6.0 GB
   * - ``wren_l1i``
     - 41.2%
     - 0
     - 142,902
     - 66 min
     - 9.6 GB
   * - ``wren_l1d``
     - 40.9%
     - 0
     - 222,170
     - 74 min
     - 12.0 GB

The ``wren_pwc`` row comes from the walk cache with its lookup and fill
ports registered, laid out from the RTL of commit ``a2cc526`` at a load
average of 13 to 29. Its detailed router needed seven iterations (5,650
violations after the first) and took 83 of the 104 minutes. The worst setup
path at WC runs from ``inv_i[12]`` to ``u_stage_g/ppn_o[24]``, and the worst
hold path at BC from ``req_valid_q`` to ``rsp_valid_o``. Before the ports were
registered, the same unit gave 21,482 cells, 509.9 ps of setup slack at WC
and 37.0 ps of hold slack at BC.

``wren_sdn`` was laid out from the RTL of commit ``7dd103f``, before the
shootdown cancel, the carried timing and the repeats within two periods, so
it must be laid out again. Its detailed
router needed four iterations (4,761 violations after the first), and the
run took 209 minutes because other builds filled the machine's memory (load
average up to 44). The worst setup path at WC starts at ``rst_ni`` and ends
at a pending bit of the cleaning stage (``u_clean/pending_q``).

``wren_l1i`` and ``wren_l1d`` were laid out from the RTL of commit
``8c6ba8b``, with the registered recall, at a load average of 7 to 28. The
units of the L1 have not changed since, and the package changed only in
shootdown message types that the L1 does not use.

The other three units have no routed result of the current RTL, so ``make
pnr`` as a whole has not been run to its end. The table below gives how far
each had come when it was last read. The flow's synthesis step at the layout
configuration, with ``syn/config.mk``, maps each unit to the cell count
shown, before any buffering. For comparison, the synthesis step of ``make
pnr-unit UNIT=wren_sdn`` gave 15,929 cells and that of ``make pnr-unit
UNIT=wren_pwc`` 20,942. Each unit is below the router's budget of 40,000
cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Mapped cells
     - Macros
     - State
   * - ``wren_ptw``
     - 20,397
     - 0
     - detailed routing, fourth iteration
   * - ``wren_rni``
     - 23,235
     - 0
     - global routing, with two threads, not run again
   * - ``wren_l2s``
     - 34,059
     - 4
     - detailed routing, stopped by the machine's memory

The count of ``wren_l2s`` comes from an earlier synthesis step and was not
measured on the current RTL.

``make pnr-unit UNIT=wren_l2s`` was run twice with four threads. In the
first run, timed from ideal clocks at the ports, hold repair during clock
tree synthesis reached the flow's limit of buffers (9,808) with -147 ps
left, because the unit's clock insertion delay of about 610 ps exceeds the
200 ps minimum input delay. With the ports timed from a flop of the unit's
own clock tree, the second run passed clock tree synthesis and global
routing, and its detailed router reported 11,934 violations after its first
iteration and was at 6,068 in its second when the machine ran out of memory
and the router, at 19.5 GB, was stopped. It needs a machine with more free
memory, or fewer threads.

``make pnr-unit UNIT=wren_ptw`` was started again on the walker before its
start change, from the RTL of commit ``a2cc526`` with three threads. Its
clock tree synthesis added 17 hold buffers and repaired a setup violation of 50.7 ps at WC into a
guest table register of the first walker. After global routing, the flow
estimated -7.3 ps of setup slack at WC and left 7 endpoints unrepaired, the
worst at the fault register of the second walker
(``g_walker[1].u_walker/u_control/fault_q[0]``). These are the flow's
estimates before extraction, so whether the unit meets setup is decided by
the check, which has not run yet. The detailed router reported 5,701
violations after its first iteration, 987 after its second and 688 after its
third, and was in its fourth when it was last read. That worst path started
at the check stage's response valid. The walker start was changed after
this run (see Results), and the unit has not been laid out again since.

An earlier run of ``wren_rni`` with two threads reached the end of clock tree
synthesis with no setup violation at WC, after 786 hold buffers were added.

``make pnr-gate`` passed: the tile at the layout configuration mapped to
218,613 cells, every control output was known and low after 8 cycles of reset
and known in each of the 1,242 cycles checked, and every register read
matched. The target took 51 minutes, nearly all of it synthesis, with 2.4 GB
at its peak, on the same shared machine. ``make gate-test`` then passed on
the same netlist. Its figures are in the verification document.

Known limits
------------

The full tile meets 2500 ps before placement with ideal clocks and without
wire parasitics. Whether it still does after placement, clock tree and
routing is not known, because the tile is never laid out whole. The units
are laid out alone, so the wires between units and the tile's reset and clock
trees are not part of any layout, and the port delays of the SDC stand in for
them.

The full tile's worst register to register path, a local miss from the L1
token counts into the slice's per-tile cap registers, has 21.9 ps of slack
before placement and crosses four units, so it is the path most likely to
fail once wires are added. It cannot take another register without a cycle
of the local miss, which now takes the whole bound of 8 cycles.
