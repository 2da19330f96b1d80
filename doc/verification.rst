Verification
============

The design is tested by unit testbenches for the hardest units and by a
cluster testbench that drives every tile port. Every testbench is module-based
SystemVerilog run under Verilator with assertions on and random initial state
(``+verilator+rand+reset+2``), on fixed seeds, with a cycle watchdog. Expected
values come from models written in the testbenches, never from the design.
Each run ends with a line ``N passed, N failed``.

Running the tests
-----------------

``make test`` builds and runs every testbench. ``make test-<name>`` runs one
of them. Build output goes to ``build/``, or to the folder that you give in
``BUILD``. ``RTL`` names the RTL tree to test, which is how the mutant runs
test a modified copy.

.. list-table::
   :header-rows: 1

   * - Target
     - Testbench
     - What it covers
   * - ``test-common``
     - ``dv/common``
     - FIFO and arbiter against queue models, SECDED correction of every
       single-bit error and detection of every double-bit error, RAM model,
       error event merge with both sources in one cycle, runs of collisions,
       a saturated hold and random traffic against a hold model
   * - ``test-l1d``, ``test-l1i``
     - ``dv/l1d``, ``dv/l1i``
     - lookups on every port, merges, fills and their drop rules, parity,
       cleaning during misses, timeouts and retries, followers that outlive a
       leader at the retry limit, fills slower than the timeout while the
       response register is full, the response bound with a ring that
       refuses every miss, six misses to one home sharing one admission
       token without spending their retries, a follower that times out
       while its leader holds the home's only token, the token kept by
       a reissue sent after a late fill answered its miss, and a miss whose
       reissue was discarded at the home, reissued at once without a retry
       when the earlier generation's fill was read before a matching
       invalidation, and the first cycle of a cleaning window, in which a
       fill read before the window is dropped, a miss allocated in a window
       of one cycle is marked, and a waiting answer is held back in the next
       cycle and answered only after its page is walked again
   * - ``test-rni``
     - ``dv/rni``
     - rings of two and eight stops at full rate, throughput per class,
       parity drops, a neighbour reset alone, a full ring that needs the
       two-credit injection rule, requests passing a home whose slice takes
       nothing, and the last admission token of a home offered to one L1 at
       a time
   * - ``test-l2s``
     - ``dv/l2s``
     - the slice and miss tracker with a walker model: hits, misses, merges,
       fills, SECDED errors, probes, scans and flash clears during traffic,
       epoch holds, reservations, the hold tag on every answer of a held
       walk with its count, merged requesters answered from one walk result
       (a returned leaf or a shared fault), the dispatch wait of every
       miss against the other 15 entries, a reissue of a merged miss that
       is not admitted while its earlier generation is inside, every
       admission token inside
       at once, the drop of requests over a tile's cap after a
       requester reset, walks given back by the reserve walker (queued again
       at their age, never offered to it again, the reserve port offering the
       oldest other miss), and G-stage lookups served within 16 cycles during
       a scan that still clears every set
   * - ``test-ptw``
     - ``dv/ptw``
     - walks of every page size and fault case against a reference walk,
       A/D updates with failed exclusive writes, bus errors, no-fill marking,
       other accesses to the page judged against every result as the MTQ
       judges a merged requester, address fences for another page of a
       walk's context up to the restart hold, the round-robin naming of held
       walkers at a restart limit of 0, which marks restart the named
       walk and are reported for the hold, and the reserve walker, which
       gives a marked walk back, never holds, and takes a new walk while the
       one it gave back waits for another walker
   * - ``test-pwc``
     - ``dv/pwc``
     - walk cache lookups, fills, parity and invalidation against a model
   * - ``test-axi``
     - ``dv/axi``
     - ID pool, exclusive pairs, backpressure, errors, the drain interval, a
       reset between a write's address and data, no valid during reset and a
       request in the first cycle after reset
   * - ``test-sdn``
     - ``dv/sdn``
     - the shootdown engine on a ring model, each counterexample of the
       protocol models, and the starvation hold's limit, requests, release
       and count registers and the slots' allowance through a hold, with a
       hold limit of 32 periods. A fabric model returns each outbound
       invalidate's tag with its ack, and the cases send duplicate, early,
       mistagged and post-reset acks and withhold an ack past the fabric
       timeout, each judged against the cluster port's rules. Every message
       sent, on the ring or inside tile 0, must have zero in the fields that
       its type does not use, and each cycle's shootdown event must equal the
       fences, commands and inbound invalidates taken in it
   * - ``test-csr``
     - ``dv/csr``
     - every register, counter snapshots, a count of several shootdowns in
       one cycle, error records, injection, and the register header against
       the RTL
   * - ``test-top2``, ``test-top8``
     - ``dv/tb``
     - the cluster testbench on two and eight tiles, checked by the
       transaction-level reference model, with resets of one tile in
       mid-traffic and shootdown failures forced on the ring and at the
       cluster port

``make test-units`` runs every target of the table except the two cluster
targets. ``dv/tb/run_tests.sh`` runs the cluster tests of ``TB_TESTS``,
``TB_JOBS`` at a time (the machine's cores unless you set it). It prints each
test's wall time as the test ends and, at the end, the slowest 15 with the
time of the whole run. The tests named in ``TB_FIRST`` start before the others
and in that order, so that the longest ones do not end last.

Known failures
~~~~~~~~~~~~~~

A cluster test that fails on the design as it stands is listed in
``dv/tb/known_failures.txt``, one line for each check that it fails. A line
holds the test (or ``name:seed`` for one seed), then ``tb2`` or ``tb8`` if it
holds for one ring size only, then the failing check in double quotes, and
then the reason::

   walk_rate_slices tb8 "TARGET walk rate, slice 1: " too few walks reach the slice

At the end of its run a test prints one ``CHECK FAIL`` line for each check
that failed. A check that failed more than once prints its first message and
its count. A missed target prints ``CHECK FAIL TARGET`` with its name,
requirement and measured value. A test in which no check passed prints a line
saying so. The quoted check of an entry is a shell pattern (``*`` matches any
text) that must match part of the line after ``CHECK FAIL``.

``dv/tb/run_tests.sh`` reports a listed test as ``KNOWN-FAIL``, which does not
fail ``make test``, only when every one of these holds:

- the run ended at its own verdict line (``TEST <name> ... FAIL``);
- the log holds no simulator error, such as a failed assertion;
- every ``CHECK FAIL`` line matches an entry of the test, and the cycle
  watchdog's line matches only an entry whose check begins with
  ``watchdog:``, so a watchdog expiry is known only where it is listed by
  name.

Anything else fails the run, including a crash and a wall-clock time-out. For
every failed test the script prints each failed check marked ``known`` or
``unexpected``. A listed test that passes is reported as ``PASS`` with a
reminder to remove its entries, and a line of the file that does not parse
fails the run. ``make coverage`` takes its list of known failures from these
verdicts.

Cluster testbench builds
------------------------

The two cluster testbenches are built by Verilator from the same sources
with ``NumTiles`` set to 2 and to 8. Each test runs in a process of its own
(``fork`` around each branch of the test dispatch), so the simulator compiles
each test as a separate function instead of inlining every test into one.

Verilator flattens the design before it writes C++, so every tile instance
has code of its own. ``wren_tile`` is not inlined into the testbench and has
one C++ class, but each instance's logic is scheduled and written out
separately (for example ``nba_comb`` functions for ``g_tile[0]`` to
``g_tile[7]``), and the eight-tile model holds eight copies of the tile's
code, about 227,000 lines each. A ``no_inline`` setting for the tile or its
units does not change this. Only Verilator's hierarchical build
(``--hierarchical``) compiles a module once for all its instances, and it
does not allow the references into the tile that the probe tests and the
cover points of the coverage build make (for example
``g_tile[t].u_tile.u_mtq.free_q``).

Verilator's ``-fno-inline-funcs-eager`` shrinks the code, because Verilator
then calls each pure function (one that refers to nothing outside itself)
instead of inlining it at every call site. The testbenches are not built with
it, because it changes the random stimulus of a fixed seed. With it,
``hold_tile_reset`` seed 26 on two tiles accepted 479 lookups by cycle 5,000
against 486 without it, and then failed a translation check after the tile
reset ("tile 1 port D1 lookup of 000000081003c2d8 taken in the first ready
cycle", PPN ``1b084dfc`` against ``3628a5a3`` expected), while the same seed
passes without it. Which random draws move, and whether that failure is one
of the design or of the test, is not yet analysed. The largest test coroutine
comes from the tasks inlined into each test and their loops over the tiles
unrolled (``corner_l2_double`` is 164,000 lines on eight tiles and
``audit_ids`` 141,000).

Each build runs in two steps. Verilator writes the C++ model to
``build/tb2`` or ``build/tb8`` and exits, which frees its own memory before
the compiler jobs start. The model's own makefile then compiles it with
``TB_BUILD_JOBS`` compiler jobs (4 unless you set it), at the optimization
levels of ``TB_OPT`` (``-O1``, and ``-O0`` for the slow paths). Every
generated file is compiled on its own (``--output-groups 0``), because
Verilator otherwise joins its output into one compile unit for each build
job, and a few compiler processes then run for most of the build. The target
prints the wall time and the largest process of each step, which
``/usr/bin/time`` writes to ``verilate.time`` and ``compile.time`` in the
build folder. The two-tile build is also the coverage model (see Coverage).

The table gives both builds as they are made and, for comparison, with
``-fno-inline-funcs-eager``, each with two compiler jobs. The size of the
generated C++ does not depend on the machine. The times were measured with
``/usr/bin/time -v`` on an 8-core machine with 24 GiB that was running other
testbench builds, proofs and layouts at the same time, at a load average of
12 to 20 for the first two rows and 20 to 37 for the last two, with the memory
at times full. The CPU time is the sum of user and system time.

.. list-table::
   :header-rows: 1

   * - Build
     - Generated C++
     - Largest test coroutine
     - Verilating
     - Compiling
     - Largest process
   * - ``build/tb2/Vtb_top`` with coverage
     - 1,329,833 lines in 175 files
     - 40,536 lines (``audit_ids``)
     - 1 min 38 s, 98 s CPU
     - 17 min 1 s, 617 s CPU
     - 0.90 GB, Verilator
   * - ``build/tb8/Vtb_top``
     - 3,565,308 lines in 269 files
     - 164,133 lines (``corner_l2_double``)
     - 19 min 41 s, 448 s CPU
     - stopped after 14 of 269 files
     - 2.38 GB, Verilator
   * - ``build/tb2/Vtb_top`` with coverage and ``-fno-inline-funcs-eager``
     - 822,999 lines in 144 files
     - 10,952 lines (``corner_l2_double``)
     - 6 min 51 s, 161 s CPU
     - 41 min 17 s, 785 s CPU (324 s of it system time)
     - 0.60 GB, a compiler job
   * - ``build/tb8/Vtb_top`` with ``-fno-inline-funcs-eager``
     - 2,216,904 lines in 196 files
     - 13,666 lines (``corner_l2_double``)
     - 17 min 36 s, 314 s CPU
     - 55 min 57 s, 1,322 s CPU (348 s of it system time)
     - 1.64 GB, Verilator

The option cut the C++ of both builds by 38 %, in the eight-tile build the
tile code by 27 % (from 2,467,035 to 1,815,330 lines) and the test code by
64 %. The compilers' user time for the two-tile build fell from 570 s to
461 s. The wall times of the last two rows grew with the load and the system
time with the memory pressure, so they do not show the gain. On the walker's
unit testbench the option cut the C++ from 430,400 to 317,600 lines and
``make test-ptw`` from 220 s to 149 s of CPU time, and every seed passed.

Cluster test times
~~~~~~~~~~~~~~~~~~

Every test of ``TB_TESTS`` (100 entries) was run on the two-tile build with
``-fno-inline-funcs-eager`` by ``make test-top2 TB_JOBS=2``, at a load average
of 28 to 35. The run took 21 min 37 s, 99 tests passed and
``hold_tile_reset`` seed 26 failed as described above. The slowest tests,
which ``TB_FIRST`` starts first:

.. list-table::
   :header-rows: 1

   * - Test
     - Wall time on two tiles
   * - ``hold_tile_reset:26``
     - 111 s
   * - ``sdn_no_sequencer``
     - 109 s
   * - ``row45_reset_giveup:19``
     - 86 s
   * - ``hold_two_contexts:25``, ``hold_dead_tile_slice:28``
     - 79 s each
   * - ``backpressure`` seeds 1 to 12
     - 55 to 76 s each
   * - ``tile_reset:5``
     - 67 s
   * - ``sequencer_reset:6``
     - 60 s
   * - ``hold_release_lost:23``, ``dr_credit_reset:10``
     - 59 s each
   * - ``hold_slow_queue:24``
     - 58 s

The whole list has not been run on the eight-tile build since the tests of
the last full cluster run below were added. Twelve of the tests above were run
on the eight-tile build with ``-fno-inline-funcs-eager``, two at a time at a
load average of about 30, and every one passed, ``hold_tile_reset`` seed 26
included. ``row45_reset_giveup:19`` took 226 s, ``hold_dead_tile_slice:28``
218 s, ``hold_tile_reset:26`` 141 s, ``hold_two_contexts:25`` 132 s,
``sdn_no_sequencer`` 123 s, ``hold_slow_queue:24`` 100 s,
``hold_release_lost:23`` 65 s, ``backpressure:5`` 53 s and ``tile_reset:5``
48 s. The power-on tests (5 and 8 s) and ``audit_cluster_reset`` (6 s) are
short.

Full cluster run
~~~~~~~~~~~~~~~~

A full run of the cluster tests, made before the ring interface registered
the local fill, built both testbenches with three compiler jobs each and ran ``make test-top2`` while the eight-tile testbench was
built, then ``make test-top8``, each with ``TB_JOBS=3``. Both lists hold the
85 entries of ``TB_TESTS``.

.. list-table::
   :header-rows: 1

   * - Target
     - Passed
     - Known failures
     - Unexpected failures
     - Wall time
   * - ``test-top2``
     - 85
     - 0
     - 0
     - 2 min 36 s
   * - ``test-top8``
     - 82
     - 3
     - 0
     - 9 min 0 s

The known failures on eight tiles are the three seeds of
``corner_inv_drop``, which fail only the ``TARGET`` of a full ring (see A
full ring below). In ``hold_release_lost`` the next broadcast left tile 0
67,586 cycles after the done of the held broadcast crossed the link out of
tile 0, on both ring sizes, and 67,861 (two tiles) and 67,879 (eight tiles)
cycles after the held broadcast. A run before the last change to
``hold_release_lost``, which added its severity check of the hold record,
gave the same tallies in 2 min 43 s and 9 min 50 s. ``hold_slow_queue``,
``hold_two_contexts``, ``ctrl_enable_traffic`` and ``ctrl_miss_walk_traffic``
were added to ``TB_TESTS`` after that run and have been run only on their
own, on both ring sizes. ``miss_refused_ring`` was added later still and
has been run on its own on both ring sizes.

Cluster targets and corner cases
--------------------------------

These cluster tests run on either ring size, taking the tile count from the
testbench's ``NumTiles``. Each measured target prints a ``TARGET`` line with
its requirement, the measured value and PASS or FAIL.

Every test also runs the checks of the bus models. The core model fails a
lookup that is not answered within the response bound of the interface
specification, which the testbench works out from the configuration as
``ceil((l1i_miss_entries + l1d_miss_entries) / C) * ((miss_retries + 3) *
miss_timeout + 96)``, with ``C`` the smaller of the two token caps. That is
3,539,178 cycles on two tiles and 11,797,260 on eight. The core model takes
every response within 16 cycles of its valid, and the memory model fails an
access that it has not answered within ``mem_latency_bound`` cycles of its
address handshake. The longest answer under legal load (4,759,310 cycles
on eight tiles) is not checked, because most tests fence far more often than legal
load allows.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``latency_hops``
     - measures an L1 miss that hits the home slice at every distance, from
       every tile, against 8 cycles locally and 8 plus 2 per link crossed
   * - ``walk_rate_slices``
     - measures the walk rate of each slice with 40-cycle memory, warm walk
       caches and random loads over 64 MiB, and prints for each tile the
       data miss entries in use, those waiting for a token by home, and the
       token round trip of an L2 hit and of a walk, and for each home slice
       the misses offered and sent a cycle (see Walk rate below)
   * - ``shootdown_load``
     - times a global single-page invalidate idle and under load, and prints
       the lookups offered and accepted a cycle and each tile's walker
       occupancy from ``WALK_CYCLES``
   * - ``corner_nested_hold``
     - holds a nested walk's G-stage leaf read until the invalidate's
       broadcast reaches the walker's tile, with the page moved before the
       invalidate, and checks the lookup and every later lookup for the new
       page
   * - ``corner_ad_ppn``
     - lets another agent move a page between the exclusive read and write of
       an A/D update, and checks that the retry walks the new entry
   * - ``corner_l2_double``
     - arms an L2 double-bit error as the slice's cleaning starts, with hits
       on the invalidated page and on other pages of the slice, sweeps every
       page of the slice twice, and requires the error record unless the
       flip was taken before the slice acknowledged. It then arms one on a
       quiet slice whose set holds four pages, reads the set until the
       record appears, and checks its severity, a single rewalk and every
       translation
   * - ``corner_misaligned``
     - misaligned superpages at every level of Sv39 and Sv48 at the single,
       VS and G stages, bad NAPOT encodings, and aligned controls
   * - ``corner_inv_drop``
     - drops one request, broadcast, acknowledgement and done of a global
       invalidate by flipping its parity on a link, while lookups, local
       fences, global invalidates and inbound invalidates from every tile
       load the ring (see A full ring below). It checks that the same
       message crosses the link again within its bound, that the
       invalidate's done comes within its bound, that the load kept
       every lookup port and shootdown slot in use, the records, the status
       of the invalidate and the moved page. It prints the load of every
       link and class before the loss and through the recovery, with a
       ``TARGET`` line for the request and response classes on eight tiles
   * - ``corner_l1_overlap``
     - caches a second translation over an address that tile 0's data L1
       already holds (a 2 MiB or 64 KiB page over a 4 KiB page, a global
       page over another ASID's page, a 4 KiB page under a 2 MiB page with
       D clear), with the tables changed and only another tile fenced, and
       prints whether the next lookup hit and which translation it returned
   * - ``corner_global_scheme``
     - caches global 4 KiB, 2 MiB and 1 GiB pages of an Sv39 and of an Sv48
       space on tile 0, looks them up from every tile and port under the
       other owner and under an Sv39 and an Sv48 space of other ASIDs that
       map nothing there, and accepts only the lookup's own page fault or
       the global translation at its own page size
   * - ``hold_race``
     - loops fences of a guest from every tile against a cold nested walk
       of that guest, and checks that the walk completes with a correct
       translation within the response bound and that no hold ends at its
       timeout
   * - ``hold_merged``
     - misses one cold nested page from both L1s of every tile, so that
       every other requester merges behind the walker's own, loops fences of
       its guest, and checks every translation, that each L1 of the other
       tiles sends its request to the home slice once (a dropped answer is
       asked again), and that no hold ends at its timeout
   * - ``hold_slow_memory``
     - answers every read in 700 to 1,000 cycles, inside the memory's
       latency bound, loops ASID fences from every tile against a cold
       single-stage walk on tile 0 for the last tile until the lookup is
       answered or a hold ends at its limit, and then checks the
       translation and that no hold ended at its limit (design review row
       57). A hold that ends at its limit sets bit 3 of the information of
       tile 0's ``INV_RETRY`` record, which keeps only its first event's
       information. The test therefore reads the record every 16 cycles
       while the fences loop and clears it whenever its first event was
       another retransmission, such as a repeat of tile 0's own fence
   * - ``hold_release_lost``
     - runs the slow memory and ASID fence stream of ``hold_slow_memory``
       and flips the parity of the first ``InvRelease`` on the link into
       tile 0, which is the release of the held walk's answer. Since a
       release is not repeated, the hold must end at ``sdn_hold_limit``.
       The test checks that the lookup is answered once with its
       translation, that tile 0's ``INV_RETRY`` record is corrected and
       shows a hold at its limit (bit 3 of the information) no earlier than
       ``sdn_hold_limit`` cycles after the held broadcast left tile 0, that
       the next broadcast leaves tile 0 ``sdn_hold_limit`` to
       ``sdn_hold_limit + B`` cycles after the held one with a newer epoch
       (``B`` the longest broadcast, as in the interface specification,
       Lost messages), that tile 0
       recorded the loss in ``RING_INV`` as corrected, that no fence fails
       and no tile holds an ``SDN_FATAL`` record, and that every tile then
       translates the page
   * - ``hold_dead_tile_slice``
     - drops every acknowledgement of the last tile and loops HFENCE.GVMA
       of one guest by VMID from every tile, with reads in 700 to 1,000
       cycles, while six cold Sv48 over Sv48x4 misses of that guest go to
       slice 0. ``SDN_CTRL`` stays at its reset value, so that a failed
       broadcast and its catch-up take about 10,240 cycles, and each
       broadcast cleans the guest's walk cache entries, so that no walk of
       24 reads of at least 700 cycles completes between two of them.
       ``MISS_CTRL`` is set to a timeout of 16,384 and three retries on
       every tile. Misses of a guest that no fence names then go to slice 0
       from the healthy tiles and to every other slice from every tile. The
       test requires that at least as many fenced misses as the slice has
       walkers are still open 4,000 cycles after they were sent, and
       reports how many unfenced misses in slice 0 ended at the retry limit,
       which the reserve walker's bound does not decide at these values. It
       checks that every fence ends with ``StatusFailed``,
       that tile 0's ``SDN_FATAL`` record names the silent tile alone and
       counts every failed fence, that no other tile gives up, that every
       lookup is answered once within the response bound at those values,
       with its translation or with an access fault at the retry limit and a
       fatal ``MISS_RETRY`` record for each, and that the healthy tiles'
       lookups of other slices get their translations. Once the stream ends
       it misses slice 0 again from both guests, requires translations, and
       fences once more with ``StatusOk`` after the tile acknowledges again
   * - ``hold_slow_nested``
     - answers every read and write in 700 to 1,000 cycles and loops
       HFENCE.GVMA of one guest by VMID from every tile against a cold Sv48
       over Sv48x4 store on tile 0 for the last tile, alone in its slice,
       whose VS-stage leaf and five G-stage leaves have A and D clear. The
       VS root alone lies in its G-stage root entry, so that each start of
       the walk reads that entry once. The test requires more than
       ``WALK_CTRL.RESTART_LIMIT`` reads of it, and checks that an
       ``InvRelease`` carrying the epoch of the last broadcast before the
       answer reaches tile 0, that the walk's last memory access is answered
       within ``L × (W_ad + C) + N_w`` cycles of the lookup's acceptance
       (Longest answer under legal load, 353,082 at the shipped values on
       eight tiles), that the lookup is answered once with its translation
       and no ``MISS_RETRY_D`` record, since that bound ends before the
       retry limit of 1,048,560 cycles,
       that every A and D bit the walk needs is set, and that no hold ends
       at its limit
   * - ``hold_slow_queue``
     - answers every read in 700 to 1,000 cycles and keeps every tile at its
       admission tokens for tile 0's slice with single-stage misses of one
       ASID whose leaves have A and D set, so that a miss of the last tile
       queues behind 15 entries (design review row 61). The queue runs
       twice. The first run sends no fences and keeps the shipped miss
       timeout, and the test checks that the queued miss is answered with
       its translation within its service time (Longest answer under legal
       load) and that no record is raised. That service time counts the
       ring both ways, the wait for dispatch, the walk and the answers
       ahead, at three accesses a walk, which is 18,400 cycles on eight
       tiles. The second run loops ASID fences from every tile and sets
       every tile's miss timeout to 1,000 cycles, and it fails unless the
       queued miss is still open seven miss timeouts and 256 cycles (7,256
       cycles) after its acceptance. By then its request can have been
       reissued seven times, which fills its window of unanswered
       generations when no answer has come (microarchitecture document,
       Window of unanswered generations). In both runs the test checks
       that every miss is answered once within ``B``, that an access fault
       comes only at the retry limit with a fatal ``MISS_RETRY_D`` record
       counting it, and that every request admitted at tile 0 is answered
       within ``ceil(mtq_entries / walkers)`` times the walk bound under a fence
       stream (Longest answer under legal load) plus the 2,048 cycles of
       answers ahead (2,865,056 cycles on eight tiles), counted from its
       admission because the testbench cannot see its dispatch. A request
       that reaches tile 0 while its tile is at its token cap counts as
       discarded, not admitted. Every miss of the first run must get the
       translation of its page, and every miss of the second run its
       translation or the access fault at its retry limit. The test prints
       the generation of every request and answer of the queued miss on the
       ring. Under the fence stream it also times every fence and command
       from its acceptance to its response, and polls tile 0's
       ``INV_RETRY`` record every 256 cycles until the cluster is idle. Each
       must complete within ``Q × D + B`` cycles of its acceptance and
       within ``D + B + 2R + 16`` cycles of the later of its acceptance and
       the last fence or command completion in the cluster, with ``D = B +
       H`` for a hold that ends at its releases (interface specification,
       Lost messages).
       The second bound covers the broadcast in progress, the hold after
       it, the next broadcast, the ring both ways and the core's 16 cycles.
       On eight tiles they are 981,576 and 62,457 cycles, and on two tiles
       246,144 and 62,385, with ``H`` at its eight-tile value of 60,201.
       No ``INV_RETRY`` record of a hold that ended at its limit (bit 3 of
       its information) may appear. Both bounds and the measured waits are
       printed
   * - ``hold_two_contexts``
     - runs the queue of ``hold_slow_queue`` with nested Sv39 over Sv39x4
       misses of VMID 3 and a queued miss of VMID 5, whose tables are warmed
       first, so that no fence names the queued miss (design review row
       68). In the second run HFENCE.VVMA of VMID 3 loops from every tile's
       fence port and HFENCE.GVMA of VMID 3 from the command port of every
       tile but the last. The miss timeout is 3,000 cycles, and the queued
       miss must still be open 21,256 cycles after its acceptance. A third
       run repeats the fence stream at the shipped miss timeout with a new
       queued miss of VMID 5, which must be answered with its translation,
       never an access fault (interface specification, Longest answer under
       legal load). The service time of the first run counts 15 accesses a
       walk, 81,760 cycles on eight tiles. Every run makes the checks of
       ``hold_slow_queue``, and both runs under the fence stream check the
       fence bounds and the hold record
   * - ``reach_fences``
     - fills guest pages under two ASIDs of one VMID and one ASID of
       another, moves them at the G or VS stage, sends HFENCE.GVMA with every
       operand combination and HFENCE.VVMA with every combination from the
       fence port, and checks that every page the fence covers translates to
       its new frame on the fencing tile, and every other lookup against the
       reference model
   * - ``reach_ad_errors``
     - answers the exclusive writes of A/D updates with SLVERR and then
       DECERR, for a store needing D and a load needing A from every tile,
       and checks the access faults, the unchanged entries and the AXI error
       record
   * - ``nested_sv39_sv48x4``, ``nested_sv48_sv39x4``
     - run the nested test with a guest scheme and a G-stage scheme of
       different depths
   * - ``reach_retry_l1i``, ``reach_retry_l1d``
     - set a miss timeout of 150 cycles and two retries on one tile, and hold
       the leaf entry read of one lookup on the instruction or the data port.
       Released after one timeout, the reissued miss must be answered with
       the translation and leave no record. Held past the limit of 450
       cycles, the lookup must get one answer only, an access fault 450 to
       514 cycles after it was accepted, and the L1's retry record must be
       fatal with a count of one, with its summary bit and the interrupt set.
       The test then releases the read, checks that no second answer
       follows, masks and unmasks the interrupt, clears the record and looks
       the page up again
   * - ``reach_l2_double_sdn``
     - arms the double-bit injection before the last of four fills of one L2
       set, then starts a shootdown from the slice's tile: an address fence
       of that page, an ASID fence of another address space, an address
       fence and a global invalidate of an unmapped page of the set, and a
       full fence. As the broadcast reaches the slice, the slice tile's
       instruction L1 and the other tile's data L1 miss on the set. It
       checks the record's severity and every translation, and requires a
       round in which the record appeared between the broadcast's arrival
       and the slice's acknowledgement
   * - ``reach_l1_parity_block``
     - caches an aligned block of 32 pages in tile 0's data or instruction
       L1, arms the parity injection before the fill of the last page or
       before the refill of a page fenced out of the full block, looks every
       page up twice and requires the parity record
   * - ``row45_reset_giveup``
     - sets ``SDN_CTRL`` to a timeout of 256 and three retries on every
       tile, fences once so that a broadcast carries that timing, holds
       tile 1 in reset for one and a half give-up times while lookups miss
       on every port and the other tiles fence, and fences from tile 0 (and
       from tile 7 on eight tiles) while it is held, on pages that no other
       fence names. Each of these fences must end with ``StatusFailed``
       while tile 1 is still in reset, with a fatal ``SDN_FATAL`` record at
       its origin (naming tile 0 at an origin other than tile 0), and no
       broadcast of it may leave tile 0 after its answer. Once tile 1 is
       back and the shootdowns that waited for it have ended, every tile
       fences and misses again with no failed status and no new
       ``SDN_FATAL`` record. The misses that other tiles had inside tile
       1's slice when it was reset are lost there and are reissued only at
       their miss timeout (65,535 cycles). On seed 19 the miss entries of
       tile 0 (and of tiles 4 and 7 on eight tiles) stayed full, with their
       lookup ports not ready, from before the reset until about cycle
       68,000, and the test waits for those answers too. The test prints
       the first broadcast copies that leave tile 0 once tile 1 is back
   * - ``row46_carried_timing``
     - raises ``SDN_CTRL.TIMEOUT`` to 65,535 on every tile, waits for a
       broadcast that carries it, resets tile 3 (tile 1 on two tiles) alone
       under load once it owes no acknowledgement, and fences from it with
       the first acknowledgement of the broadcast lost on the link into
       tile 0. The fence must complete with ``StatusOk``. The test prints
       when the lost acknowledgement crossed the link again and the tile's
       ``SDN_FATAL`` record
   * - ``reset_stale_responses``
     - fills every miss entry of the last tile with misses homed on other
       tiles while memory answers in 700 to 1,000 cycles, resets the tile
       while the walks run, and misses other pages on the same homes as soon
       as its ports are ready, with memory still as slow. It follows the tile's requests and the
       responses to it on the ring, requires a response from before the
       reset to reach an entry whose new miss is open, checks that every
       request after the reset carries an epoch newer than every one before
       it, and checks every answer against the reference model. Before the
       reset it waits for as many requests as the tile can have inside
       other slices, which on each home is the number of its misses there
       that get a miss entry, up to its tokens for that home (13 of the 14
       tokens on eight tiles, because the instruction L1's four entries
       leave one home with a single miss)
   * - ``reset_first_accesses``
     - resets each tile in turn in mid-traffic, with one of its fences taken
       and not yet answered, a lookup waiting at each lookup port, and a
       fence and a command queued that name two cached pages moved during
       the reset. It starts a read of ``WALK_CTRL`` (changed before the
       reset) in the first cycle out of reset. The read must answer without
       a wait state with the reset value, each port's first request must be
       taken in its first ready cycle and answered once, the fence and
       command with ``StatusOk``, no lookup port may be ready before a
       broadcast has reached the tile (tile 0: before its recovery flush has
       left it), and the moved pages must translate to their new frames on
       the tile and, for the command, on every tile
   * - ``hold_tile_reset``
     - slows the reads of the last tile to 700 to 1,000 cycles and walks a
       cold page there for tile 0 under ASID fences until the walk is held,
       while every tile misses on other pages. The first release or count
       on the link into tile 0 is lost, so the hold runs to its limit, and
       tile 4 (tile 1 on two tiles) is reset inside it with a lookup waiting
       at every port. In the first round one tile fences at a time and stops
       once the hold is asked, so the reset tile's sync must be the first
       broadcast after the hold and must complete within ``L_h + B`` of the
       done that started the hold. In the second round every fence and
       cluster port keeps a fence queued, and the bound is ``L_h + (Q - 1) ×
       D + B`` (interface specification, Longest reset). The done is taken
       as it leaves tile 0 on the ring, or, for a done that stays in tile 0,
       as the last acknowledgement of its epoch to reach tile 0. The test
       checks that the tile leaves reset inside the hold, that no lookup
       port is ready before the sync's done reaches the tile, that every
       port opens within the bound, that each port's first lookup is taken
       in its first ready cycle and answered with its translation, that the
       held lookup is answered with its translation, and that every fence
       completes with ``StatusOk`` and no tile holds an ``SDN_FATAL`` record
   * - ``hold_path_reset``
     - walks a cold page on the last tile for tile 3 under ASID fences from
       every tile with the last tile's reads slowed, stops the fences once
       the home asks for a hold, and resets tile 1, which lies on the
       route of the held answer, once its acknowledgement of that epoch has
       left it, for the hold limit and 2,000 to 4,000 cycles more. Tile 3
       misses other pages homed on tiles 4 to 6 meanwhile, whose answers
       queue on the same route. On two tiles no third tile exists, so the
       held walk's home is reset instead. During the reset the page is moved
       and a command from tile 0 fences it. The test checks that tile 0
       records a hold at its limit during the reset, that the lookup is
       answered once, with the old or the new frame, before its retry
       limit, and with the old frame only if a fill of it reached tile 3
       before tile 3 acknowledged the command's broadcast (on two tiles,
       where tile 0 is the requester and its acknowledgement stays inside
       the tile, before the command's response), that the command
       completes with ``StatusOk``, that no tile
       holds an ``SDN_FATAL`` record, and that every port of every tile then
       translates the page to its new frame. It prints whether the held
       answer or the next broadcast reached tile 3 first, and how many
       requests its L1 sent for the page
   * - ``audit_ids``
     - maps the same addresses under single-stage ASIDs that differ only in
       bit 15, G-stage contexts whose VMIDs differ only in bit 13, and VS
       contexts of both kinds, looks each context up from every tile and port
       one after the other, so that each meets its partner's cached entries,
       and checks every answer against its own context's frame. It then moves
       one of each pair and fences it by ASID, address and ASID, VMID, and
       with global SFENCE.VMA and HFENCE.VVMA commands, and checks the moved
       and the unmoved contexts where the fence reaches
   * - ``audit_nested_sizes``
     - combines every VS-stage page size with G-stage sizes of 4 KiB, 64 KiB,
       2 MiB, 1 GiB and 512 GiB (Sv48 over Sv48x4), with non-zero PBMT at one
       or both stages, and G-stage leaves and VS-table pages with A or D
       clear under each ADUE and PBMTE setting. Every answer, a miss and then
       a hit, is checked against a result worked out by hand (frame, the
       smaller page size, the VS stage's PBMT when non-zero, and the faulting
       guest address of an explicit or implicit access), and the A and D bits
       that the walkers must set or leave clear are read from memory
   * - ``audit_cluster_port``
     - sends a global invalidate of every fence kind with every operand
       combination and full-width identifiers, and checks that each one
       leaves its tile's cluster port once with its operands, the whole
       address field included, and that local
       fences and inbound invalidates send nothing out. It checks that global
       HFENCE.GVMA and HFENCE.VVMA commands reach the L1s of every tile, and
       that two acknowledgements with no outbound invalidate outstanding are
       recorded in ``UNEXPECTED`` and do not answer the next command
   * - ``audit_cluster_reset``
     - resets every tile at once, twice, in mid-traffic with walks and
       shootdowns in progress, with a lookup waiting at every port and a fence,
       a command and an inbound invalidate queued on every tile. It checks a
       register read whose setup phase is the first cycle out of reset, that
       each port's first request is taken in its first ready cycle and
       answered once, the fence, command and inbound status, and that no
       lookup port of a tile other than tile 0 opens before the done of its
       sync reaches it. Tile 0 sends no sync and takes its own copy of the
       recovery flush inside the tile, so the test checks that the recovery
       flush leaves tile 0 and that no port of tile 0 opens before every
       other tile's reply to the epoch query has reached it
   * - ``audit_records``
     - walks into a leaf table that answers SLVERR and a level-1 table that
       answers DECERR from every tile, and checks the access faults, that
       the ``AXI`` record is uncorrected on exactly the home tiles of those
       pages, and the interrupt with uncorrected records enabled. It then
       answers two reads that were never issued on a quiet tile, and checks
       the ``AXI`` record and later translations
   * - ``power_on_tile0_first``
     - releases the power-on reset of tile 0 first and of the other tiles in
       ring order, each 1 to 40 cycles after the one before, except the last
       tile and, on eight tiles, tile 2, which leave reset 200 to 500 cycles
       past the time after which the sequencer repeats a query (``T + R``,
       1,064 cycles on eight tiles and 1,040 on two). From reset a lookup
       waits at every lookup port, a fence at every tile's fence port and a
       global invalidate at tile 0's command port. While a tile is in reset
       none of its ready or valid outputs, ``link_ready_o``, ring credits or
       ``irq_o`` may be high. Each port's first lookup must be taken in its
       first ready cycle and answered with its translation, and the lookup
       ports of a tile other than 0 may open only after every tile has left
       reset and a broadcast has reached it. Every fence and the global
       invalidate must end with ``StatusOk``, and every tile other than 0
       must acknowledge the invalidate's broadcast. On eight tiles the epoch
       query must be repeated while it waits at tile 1 for tile 2. No tile
       may then hold a record of any source, since a fault-free power-on
       leaves ``RAS_STATUS`` at zero (interface specification, Error records), and the
       count of ``INV_RETRY`` must equal ``RETRANSMIT``. A tile other than 0
       must have had its sync and fence done within their repeat windows.
       The test prints tile 0's repeats of its query and its broadcasts
       beside its ``RETRANSMIT``
   * - ``power_on_last_first``
     - the same with the last tile released first and tile 0 last, the long
       gaps before tile 0 and, on eight tiles, tile 5. The global invalidate
       waits at the last tile, and no tile can complete its sync before
       tile 0 has left reset
   * - ``ctrl_enable_traffic``
     - clears ``ENABLE.L2``, then ``ENABLE.PWC``, then both, on the last
       tile while lookups and walks are in flight on every tile and entries
       are rewritten and fenced, and sets them again on a quiet cluster, as
       the row for control writes in the interface specification (Where
       requests meet) describes. While a bit is clear, the tile's ``L2_HIT``
       or its ``PWC_HIT_S`` and ``PWC_HIT_G`` counters must not move from a
       read made after the write. Pages walked only while the slice was
       disabled, one of them by a walk whose leaf read was held across the
       write, must miss in the slice after the enable and hit when looked up
       again. A walk next to one made while the walk caches were disabled
       must find nothing cached, and the walk after it must hit. Pages
       cached before the write are moved, those of one 2 MiB region through
       a new leaf table, and a global invalidate by ASID while the bit is
       clear must complete with ``StatusOk``. After the enable every tile and
       port must translate them to their new frames, and every lookup must be
       answered once. The counters are read from about two cycles after the
       write, so a hit in those cycles is not seen, and only the slice has a
       walk held across the write
   * - ``ctrl_miss_walk_traffic``
     - writes ``MISS_CTRL`` and ``WALK_CTRL`` during lookups from every tile,
       as the same row describes. A data miss of the last tile to tile 0's
       slice, whose leaf read has been held for 450 cycles, must be sent
       again within 64 cycles plus 4 for each tile once the timeout falls to 200
       cycles with 3 retries, and must be answered once with its translation
       after the read is released. A miss accepted under these values whose
       read is withheld must end with an access fault no earlier than 800
       cycles after acceptance and no later than 864 cycles after its request
       reached the home, since its timeout stands still while it waits for an
       admission token. Every answer of the tile accepted under them must come
       within their response bound, and the ``MISS_RETRY_I`` and
       ``MISS_RETRY_D`` records must count the tile's access faults as fatal.
   * - ``cluster_ack_duplicate``
     - acks a command of the last tile once, then sends that ack again with
       the failed flag 5 cycles after the next command's handshake, and the
       next command's own ack 300 cycles after it. The next command must
       complete only after its own ack, with ``StatusOk``, and the tile's
       ``UNEXPECTED`` record must hold one uncorrected event with
       information ``0x401``, with no other record valid on any tile
   * - ``cluster_ack_early``
     - sets ``FABRIC_CTRL`` on tile 1 to 3,000 cycles and reads it back. The
       fabric acks an offered command one cycle before it takes it, and
       sends the command's own ack 40 cycles after the handshake. The command
       must complete after its own ack with ``StatusOk``, and ``UNEXPECTED``
       must hold one event with information ``0x400``. A second command is
       acked only one cycle before its handshake. It must complete with
       ``StatusFailed`` from 3,001 to 3,021 cycles after its handshake, with
       the same ``UNEXPECTED`` record and a fatal ``SDN_FATAL`` record of
       count 1 whose information has bit 8 set and the epoch field of the
       command's tag in bits 31:16. A third command, acked normally, must
       complete with ``StatusOk`` and leave no record
   * - ``cluster_ack_missing``
     - sends no ack for a command of tile 0 with ``FABRIC_CTRL`` at 3,000.
       While it waits, a local fence of every other tile and an inbound
       invalidate of every tile must complete. The command must time out
       as in ``cluster_ack_early``, with the ``SDN_FATAL`` record and no
       ``UNEXPECTED`` record, and the next command, acked normally, must
       complete with ``StatusOk``
   * - ``cluster_ack_reset``
     - hands a command of tile 0 over and resets tile 0 500 cycles later,
       before the ack, with the next command waiting at the command port,
       so that it is offered in the first cycle after the reset. The ack of
       the command from before the reset comes 5 cycles after the next
       command's handshake, and the next command's own ack 300 cycles after
       it. The next command must complete after its own ack with
       ``StatusOk``, and ``UNEXPECTED`` must hold one event with information
       ``0x400``, with no other record valid on any tile
       Written over a miss that has waited past the timeout, a retry limit of
       one must answer it with an access fault one timeout after the write,
       and a limit of zero within 64 cycles. A cold walk homed on the last
       tile, whose reads take 700 to 1,000 cycles, is then restarted by three
       ASID fences from tile 0 for a lookup of tile 0 (tile 2 on eight
       tiles) without asking for a hold. ``RESTART_LIMIT`` then falls to 2,
       and the tile's acknowledgement of the next fence must ask for one. The
       test checks the answer with the hold bit, the count of the walk's tile
       and, on eight tiles, the release of tile 2 at tile 0, that the fence
       after it completes with no hold ended at its limit, and the walk's
       translation. With the reset values written back, every tile and port
       must translate the test's pages
   * - ``axi_stray_read``
     - disables the walk caches and the L2 slice on one tile, so that each
       of its own lookups walks from the root, and measures when the root
       read's request is accepted (the cycle before ``axi_ar_valid_o``
       rises) and on which ID. For every offset from 8 cycles before to 24
       after that acceptance, the memory then answers that ID with an R that
       was never asked for, about half of them a valid 1 GiB leaf, and
       holds AR not ready until the stray is taken, so that the ID has
       nothing outstanding when it arrives. Each lookup must be answered
       with its own frame from the real R, and the ``AXI`` record must count
       the stray as its one event, with no other record valid. A wrong
       translation is flushed with a full fence before the next offset. The
       test fails an offset that it could not place on the root read's ID
   * - ``axi_stray_write``
     - loads pages whose leaf has A clear with ADUE set on a tile without
       walk caches or L2 slice, and measures how many cycles after the
       EXOKAY answer of the exclusive read the exclusive write's request is
       accepted. For each offset from 3 cycles before that acceptance (but
       after the read's answer) to 6 after it, a B with SLVERR and one with
       DECERR arrive on the read's ID while AW is held not ready. Each
       lookup must be answered with its frame, A must be set in memory and
       the ``AXI`` record must count the stray as its one event
   * - ``miss_late_answer``
     - slows the reads of a home tile to 900 cycles and clears its
       ``ENABLE``, sets ``MISS_CTRL`` of another tile to TIMEOUT 100 with
       RETRIES 7, then 2, 3, 6 and 15, and loads a page homed there. The
       load must be answered with an access fault 0 to 64 cycles after its
       retry limit, while its first request is still inside the home, with
       a fatal ``MISS_RETRY_D`` record. A load of another page on the same
       port and home follows at RETRIES 15, with TIMEOUT 100 until as many
       of its requests have reached the home as bring its generation back
       to that of the first request, then 4,000. It must be answered with
       its own frame. The test prints every request and slice response of
       the two loads with its miss-buffer entry, generation and epoch
   * - ``miss_late_answer_fetch``
     - does the same as ``miss_late_answer`` with fetches on the instruction
       port. The home's reads take 900 cycles with its ``ENABLE`` clear, and
       ``MISS_CTRL`` of the requester is set to TIMEOUT 100 with RETRIES 7,
       then 2, 3, 6 and 15. Each first fetch must be answered with an access
       fault 0 to 64 cycles after its retry limit, while its first request
       is still inside the home, with a fatal ``MISS_RETRY_I`` record. A
       fetch of another executable page on the same port and home follows
       at RETRIES 15, with TIMEOUT 100 until its generation has come back to
       that of the first request, then 4,000. It must be answered with its
       own frame. The requests and slice responses of both fetches are
       printed as in ``miss_late_answer``
   * - ``miss_probe_chain``
     - measures the time W from acceptance to answer of a load homed on
       another tile, whose memory answers 60 cycles after each address and
       whose walk caches are off, then sets tile 0's ``MISS_CTRL`` to
       RETRIES 15 and TIMEOUT W - 6, so that a miss times out just before
       its walk's answer comes back. A fetch and then loads and fetches of
       other pages homed there must each be answered within the response
       bound with their frames, at most one request of a page may follow its
       answer, tile 0 must send no request in the 8,000 idle cycles after the
       tokens are due back, and every port of tile 0 must be ready at the end
   * - ``miss_lost_free``
     - flips the parity of every request flit of the requester for its home
       on the link out of the requester, so that each is lost, with ``MISS_CTRL`` at TIMEOUT 100 and
       RETRIES 9, and fills every miss entry of one L1 with misses homed on
       one other tile. Each must be answered with an access fault between
       its retry limit and the response bound after exactly ten requests,
       with a fatal ``MISS_RETRY`` record counting them all. Once the losses
       stop, one more miss must be taken and translated within
       ``16 + 2 × TIMEOUT + 32 + 1,000`` cycles of the last access fault.
       It runs for fetches from tile 0, for fetches to tile 0 from another
       tile, and for loads on D0 and D1 from tile 0
   * - ``miss_reissue_limit``
     - loses every request flit of tile 0 by parity for 1,500 cycles, with
       ``MISS_CTRL`` at TIMEOUT 150 and RETRIES 12, while a load of a page
       homed on another tile and three more loads of it, 100 cycles apart on
       D0 and D1, wait. Tile 0 must send a request of the page at each expiry
       until one is answered, lost ones included, all four loads must be
       answered with the page's frame, and ``MISS_RETRY_D`` must stay empty
   * - ``miss_retry_count``
     - loses every request flit of a tile to tile 0, with ``MISS_CTRL`` at
       TIMEOUT 100 and RETRIES 3. Loads of one page on D0 and D1, accepted in
       one cycle, must both be answered with an access fault 400 to 464
       cycles later, and ``MISS_RETRY_D`` must count 2. A second round adds a
       third load a cycle later, and the count must rise by the number of
       access faults
   * - ``miss_refused_ring``
     - sets tile 0's ``MISS_CTRL`` to TIMEOUT 100 and RETRIES 3 and
       translates a load of a page homed on tile 2 (tile 1 on two tiles),
       then holds tile 1, the next tile on the ring, in reset for 30,000
       cycles from cycle S, so that tile 0 cannot send. Twelve lookups of
       other pages with the same home are presented from S+1, one every
       150 cycles on I, D0 and D1 in turn, and one more on each port at
       S+3301. Each must be accepted and answered exactly once, within the
       response bound of its acceptance (6,960 cycles on eight tiles, 2,088
       on two), and with an access fault if answered while tile 1 is in
       reset. ``MISS_RETRY_I`` and ``MISS_RETRY_D`` must count the access
       faults of their L1. Once tile 1 has been out of reset for 6,000
       cycles, every page is looked up again on its own port and must be
       translated. The ``UNEXPECTED`` records of tile 0 and the home are
       printed, not checked
   * - ``vsatp_bare_switch``
     - maps 64 guest pages under one VMID with hgatp Sv39x4, each straight
       through the G stage to one frame and through a vsatp Sv39 table with
       ASID 0 to another. On one tile, 16 pages are loaded with vsatp Bare
       (ASID 0) and, once answered, with vsatp Sv39, then 16 others in the
       other order, and the same again with fetches. Every answer must carry
       the frame of its own vsatp mode
   * - ``nonleaf_dau``
     - sets D, A or U in one non-leaf entry at every level of Sv39 and Sv48
       single-stage tables, of Sv39x4 and Sv48x4 tables under a guest with
       vsatp Bare, and of the G-stage path of a data page and of the first
       VS-stage table below the root under Sv39 and Sv48 guests. Each entry
       points to valid tables down to a valid leaf. A load from U mode and
       one from S mode below each entry must be answered with a page fault,
       or a guest page fault with the data page's guest physical address
       (implicit 0) or the address of the VS-stage entry (implicit 1). No
       tile may read a table below the bad entry, which the test checks at
       the AXI read address ports. It also checks that the reference model
       gives the same single answer
   * - ``mxr_implicit``
     - builds Sv39 over Sv39x4 and Sv48 over Sv48x4 guests whose VS-stage
       root is readable at the G stage and whose VS-stage tables below it are
       execute-only there, with every data page readable, writable and
       executable at both stages. Loads, stores, fetches and HLVX from VU
       mode on every tile are made with mstatus.MXR 0, then 1, then 0, the
       last round also on pages under the same tables that were not looked
       up before. Every answer must be a guest page fault of an implicit
       access whose ``gpa`` is the entry of the first table below the root
   * - ``l2_inject_once``
     - arms ``RAS_INJECT.L2_SINGLE`` or ``L2_DOUBLE`` (the seed picks which)
       on the last tile right after power-on, so that the misses of every
       tile to its slice are filled by the first walks after the AXI drain
       interval, and then arms the other one on the quiet cluster before
       more misses. The memory holds the tile's read data from the first
       leaf read until 60 cycles pass without another. The test
       checks that two leaf reads were answered in consecutive cycles, that
       the arm bit is clear after the fills, and,
       after one read of every filled page from another tile, that the
       target's record counts exactly one event and the other L2 record is
       clear. Every translation is checked against the reference model, and
       a failed design assertion fails the run
   * - ``inv_unused_fields``
     - checks every invalidation flit on every link, from the power-on reset
       through local fences (full, by address, by ASID, by VMID), global
       invalidates, inbound invalidates and a nested walk held against a
       stream of G-stage fences with ``RESTART_LIMIT`` at 1. Each field that
       its message does not use (protocol model document, Protocol rules,
       rule 1) must be zero, and only broadcasts and epoch queries may have
       ``bcast`` set. Every kind of message except cancels and repeats must
       cross a link at least once
   * - ``shootdown_count``
     - on the last tile and on tile 0 of an idle cluster, presents an
       SFENCE.VMA by ASID and an inbound invalidate so that both are taken in
       the same cycle, and then 40 cycles apart. The test checks the cycles
       of both handshakes, and ``SHOOTDOWN`` must rise by 2 each time

The four ``cluster_ack`` tests were run with the seeds of ``TB_TESTS`` on
two tiles, and pass on both ring sizes in a full run of the cluster tests.
On the cluster port before the ack carried a tag,
``cluster_ack_duplicate`` and ``cluster_ack_reset`` failed because the ack
of an earlier command completed the next one before its own ack, and
``cluster_ack_early`` and ``cluster_ack_missing`` failed because a command
with no ack after its handshake never completed and the tile had no
``FABRIC_CTRL``. On the tagged and timed port all four pass, together with
``audit_cluster_port``, ``sdn_fabric_fail`` and ``registers``. The commands
that time out complete 3,002 cycles after their handshake.

The testbench can answer every access to an address range with an AXI error,
or only its writes, and can answer a read that was never issued or send a
cluster-port acknowledgement with no outbound invalidate outstanding. It can
also send one R or B on an ID with nothing outstanding so that its handshake
falls in a chosen cycle, given outright or counted from the EXOKAY answer of
the next exclusive read, and hold the address channel of its kind not ready
until the stray is taken. It can hold one AXI read by address until the test
releases it, and
can flip the parity of one invalidation flit on the link into a tile. The fabric model can also be scripted, so that
it sends only the acks that a test queues, each in a given cycle and naming a
given handshake, or acks an offered outbound invalidate one cycle before it
takes it. When a
test sets a tile's miss retry limit in the reference model, the model also
accepts an access fault for a lookup of that tile answered that many cycles
or more after it was accepted. It counts
the flits of each class that arrive at every tile's ring input, and the slice
requests for one watched page by requesting tile and L1. The corner tests also
follow the credits of each class on every link, so that the input slots in use
at a stop are known from the ring ports alone, and keep a trace of the
invalidation flits.

To replay a failure, run the test with its seed and add ``+trace_page=<hex>``
with the failing address's 4 KiB page number, which prints every lookup of
that page with its answer, and ``+show_spaces``, which prints every page of
each random address space as it is built. ``+trace_inv`` prints every
invalidation flit on every link and, every 1,000 cycles, each tile's reset,
link and lookup port readiness and the lookups, fences, commands and inbound
invalidates that it has outstanding.

A full ring
~~~~~~~~~~~

``corner_inv_drop`` loses one message of a global invalidate from the last
tile: its request or one acknowledgement on the link into tile 0, which every
one of them crosses, and its broadcast or its done on the link into the
originating tile. The test picks the flit by the invalidated page, so the
lost message always belongs to that invalidate. The ring is loaded by
traffic at the ports alone. Every lookup port misses in its L1 on pages whose
home is another tile's slice, which the test has filled first, and every
tile keeps a local fence, a global invalidate and an inbound invalidate
queued. These fences name one page under an ASID that the lookups do not
use. The L1 miss entries of the load then take no invalidation epoch from
them and keep their fills, and the slices stay warm. The load runs for 800
cycles and a further time of up to two shootdown timeouts, which the seed
picks, before the invalidate is queued, so that each seed queues it at
another point of the sequencer's round-robin turn. It then runs until the
lost message has crossed its link again.

A class of a link counts as full in a cycle in which its sender sends a flit
on the link or holds no credit of the class. Before the rounds, the test
misses once from every tile on a warm page of every other home on the idle
ring and takes two times for each tile and home: the round trip at the ring
ports, from the request flit leaving the tile to its response arriving, and
the whole miss, from the lookup's acceptance to its answer. A tile holds an
admission token for at least the first of these and at most about the
second. With ``T = mtq_entries / num_tiles`` tokens held for ``H`` cycles, a
tile sends at most ``T / H`` requests a cycle to that home. The token ceiling
of a link and class is the sum of ``T / H`` over every tile and home whose
requests (or responses) cross the link, at most 100 %, and the test prints it
for both times. It bounds the cycles in which a flit is sent, not those
without a credit.

The test is judged as follows:

.. list-table::
   :header-rows: 1

   * - Measure
     - Two tiles
     - Eight tiles
   * - request and response classes of every link, in the 500 cycles before
       the loss
     - printed beside the token ceiling
     - a ``TARGET``: full in at least 75 % of the cycles
   * - request and response classes of every link, from the loss to the
       repeat
     - printed beside the ceiling of the tokens and the ordering rule
     - the same
   * - invalidation class of every link, from the loss to the repeat
     - printed
     - printed
   * - every lookup port and every originator and inbound slot, from the
       loss to the repeat
     - no more than two cycles without a request or invalidate presented or
       in progress
     - the same
   * - the lost message
     - sent again on its link within its bound
     - the same
   * - the done of the global invalidate
     - reaches the originating tile within the completion bound of the lost
       message, counted from the invalidate's first request leaving the tile
     - the same
   * - the global invalidate, every other fence and every lookup
     - the invalidate completes with ``StatusOk``, every fence completes, the
       receiver's ``RING_INV`` record and a retransmission are counted, and
       every tile translates the moved page to its new frame, checked with
       every other lookup by the reference model
     - the same

The 75 % figure is the testbench's own measure of a full ring, not one of
the requirements, so it is asserted only where the rules of the design
allow it. Before the loss no request waits for a cleaning, so only the
tokens set a ceiling. On eight tiles a
request and its response cross all eight links between them, four on
average each, so a tile that issues ``r`` misses a cycle loads every link
of each class with about ``4 r`` flits a cycle, and 75 % needs ``r`` of 0.19.
The token caps allow more than that, so the figure is asserted. On two tiles
every request and response flit is injected by the tile that sends it on
the link, and a stop injects only with two credits, so these classes never
run out of credits and are full only while they carry a flit. The 8 tokens
of one tile for the other slice then bound each class, and the figure is
printed beside that ceiling.

While a lost broadcast is recovered, the tile that lost it holds the
requests that carry the new epoch in its miss tracker until it has cleaned
the repeat, one shootdown timeout later. Each other tile then gets at most
its ``T`` requests that were inside at the loss and ``T`` more answered at that
home in the whole recovery, so in that round a tile and that home count
``2 T`` flits over the recovery instead of ``T / H`` a cycle. The misses of the
other tiles that wait for a token to that home also fill their L1 miss
entries, which this ceiling leaves out. Through the recovery the figures are
therefore printed and not asserted, on both ring sizes. The invalidation
class has no token ceiling, because a tile has one originator slot, which
its fence and command ports share, and one inbound slot, and the sequencer
runs one broadcast at a time.

The bounds of each lost message are the interface specification's
(Shootdown, Lost messages): the longest time from its loss to its repeat,
and the longest time in which the invalidate then completes. The test
counts the completion from the invalidate's first request leaving its tile
to its done arriving there. ``lost_bound`` in ``wren_tb_pkg`` computes both
bounds for every message type of that table from the timeout and retry
limit that tile 0's ``SDN_CTRL`` gives every broadcast, and from the tile
count. In the table below ``T`` is that timeout, not the token cap above. The test reads them from tile 0 and leaves them at their reset
values (1,024 and 4). It waits for up to eight repeat bounds and 4,000
cycles, so that a late repeat is reported with its delay.

.. list-table::
   :header-rows: 1

   * - Lost message
     - Repeat bound
     - Two tiles
     - Eight tiles
     - Completion bound
     - Two tiles
     - Eight tiles
   * - request
     - ``2T + R``
     - 2,064
     - 2,088
     - ``2T + R + Q × D + B``
     - 11,500
     - 36,832
   * - broadcast, acknowledgement
     - ``T + 2N + R``
     - 1,044
     - 1,080
     - ``Q × D + T + B``
     - 10,460
     - 35,768
   * - done
     - ``2T + R``
     - 2,064
     - 2,088
     - ``Q × D + B + 2T + R``
     - 11,500
     - 36,832

Here ``N`` is the tile count, ``Q = 2N``, ``R = 4N + 8`` and ``B = T + 2N +
40``, as the interface specification defines them. The test takes ``D = B +
T`` between two broadcast starts, where the specification allows ``D = B +
H`` for a starvation hold after a broadcast. Its completion bounds are
therefore tighter than the specification's, and a hold during the recovery
would fail the test although the specification allows it. The test
loses only the messages of a fence or command. The losses of a sync's request or done, a query, a
release and a cancel, which the same table bounds, need a reset or a held
walk and are not part of it.

Results of the full ring
^^^^^^^^^^^^^^^^^^^^^^^^

The test was run with seeds 1 to 3 on both ring sizes, by
``dv/tb/run_tests.sh`` as ``make test-top2`` and ``make test-top8`` run it.
On the idle ring the round trip at the ring ports was 6 cycles on two tiles
and 18 on eight, to every home, and the whole miss 11 and 23 cycles. The
tokens therefore allow a flit in every cycle on every link, except on two
tiles with a token held for the whole miss (73 %). The three seeds gave the
same repeat and completion times. In every round no lookup port or
shootdown slot went more than two cycles without load, each slot held an
accepted invalidate in 98 to 100 % of the cycles, every lost message was
sent again within its bound, the global invalidate completed with
``StatusOk`` within its completion bound, and every record, fence,
ordering and moved-page check passed. The shares below are taken over all
links of the class pair and all three seeds, rounded to whole percent, so a
link printed at 75 % can have missed the target.

.. list-table:: Two tiles
   :header-rows: 1

   * - Lost message
     - Sent again after (bound)
     - Done after (bound)
     - Full before the loss
     - Full through the recovery
   * - request
     - 63 (2,064)
     - 140 (11,500)
     - 64 to 66 %
     - 62 to 67 %
   * - broadcast
     - 1,028 (1,044)
     - 1,105 (10,460)
     - 65 to 66 %
     - 66 to 67 % for the misses homed on tile 0, 1 % for those homed on
       tile 1
   * - acknowledgement
     - 1,019 (1,044)
     - 1,096 (10,460)
     - 64 to 66 %
     - 66 to 67 %
   * - done
     - 13 (2,064)
     - 90 (11,500)
     - 64 to 66 %
     - 54 to 69 %

.. list-table:: Eight tiles
   :header-rows: 1

   * - Lost message
     - Sent again after (bound)
     - Done after (bound)
     - Full before the loss
     - Full through the recovery
   * - request
     - 585 (2,088)
     - 1,202 (36,832)
     - 70 to 80 %
     - 72 to 81 %
   * - broadcast
     - 1,028 (1,080)
     - 1,639 (35,768)
     - 72 to 82 %
     - 37 to 76 %
   * - acknowledgement
     - 1,019 (1,080)
     - 1,630 (35,768)
     - 57 to 80 %
     - 72 to 79 %
   * - done
     - 25 (2,088)
     - 642 (36,832)
     - 72 to 79 %
     - 44 to 92 %

The invalidation class was busy in 4 to 36 % of the cycles on eight tiles
and 6 to 15 % on two while a lost request or done was recovered, and in at
most 1 % while the sequencer waited for a lost broadcast or
acknowledgement. It never ran short of credits.

A lost request is sent again when the next broadcast shows that the
round-robin turn has passed its entry, and a lost done is followed by a
repeat when the next broadcast reaches the tile, so both come well inside
the two periods of their bound.

On two tiles every seed passes. On eight tiles every seed fails only the
``TARGET`` of a full ring, and is listed in the known failures with that
check. In every round of seeds 1 and 2 and in the round of the lost
broadcast of seed 3, one to eleven of the 16 request and response classes
of the links were full in 70 % to just under 75 % of the 500 cycles before
the loss, with the tokens allowing every cycle. On seed 3,
in the 500 cycles before the lost acknowledgement, the response class of
every link was full in only 57 to 62 % and the request class held no credit
in 16 to 18 % of the cycles, so requests waited at the stops while fewer
responses came back. The sequencer started 13 broadcasts in that window, as
in the windows before the other two losses of the seed, and no tile's lookup
ports or shootdown slots looked different at the ports (``+trace_inv``), so
the cause of that window has not been found. On two
tiles the figures lie below the 73 % that the tokens allow when held for the
whole miss.

A link model that held back every credit that tile 0 returned for its
request and response classes, from 600 cycles before the invalidate was
queued until the loss, was tried on two tiles with seeds 1 to 3. It emptied
the ring instead of filling it: the responses of the remote misses waited
behind the stalled link and held every admission token, so in the 500 cycles
before every loss no request or response flit crossed either link. The test
therefore runs with port traffic alone.

Walk rate
~~~~~~~~~

``walk_rate`` and ``walk_rate_slices`` map 16,384 pages of 4 KiB (64 MiB)
with A and D set in one address space, warm every slice's walk cache with one
walk for each leaf table, and then let every data port of every tile offer a
random load each cycle. After 500 cycles they count, for 4,000 cycles, the
reads of each tile's walkers in the leaf tables, one a walk. The warm-up
walks one page of each leaf table, so the slices hold few entries when the
window starts, and about one miss in ten hits the L2 slice. One
walk per 16 cycles then needs about 0.069 misses a cycle offered to every
home slice, 0.56 for the cluster.

``walk_rate_slices`` also prints the data miss path of every tile over the
same window. A miss holds its data miss entry from acceptance until it is
answered, and an admission token from its issue until its fill arrives. The
table gives the range over the eight tiles and seeds 1 to 3 on eight tiles,
with eight data miss entries (the design before its miss buffer was
deepened) and with 16.

.. list-table::
   :header-rows: 1

   * - Measured over the window
     - 8 data miss entries
     - 16 data miss entries
   * - data miss entries in use a tile
     - 7.30 to 7.42
     - 15.32 to 15.41
   * - waiting for a token a tile (most for one or two homes)
     - 0.48 to 1.01
     - 4.57 to 6.11
   * - tokens held for each home (cap 2)
     - 0.33 to 1.38
     - 0.54 to 1.97
   * - token round trip of an L2 hit, cycles
     - 17.8 to 23.0
     - 18.6 to 22.6
   * - token round trip of a walk, cycles
     - 91.6 to 96.0
     - 123.1 to 134.2
   * - misses offered to one home a cycle
     - 0.069 to 0.085
     - 0.075 to 0.093
   * - walkers busy in the slowest slice
     - 77 to 79 %
     - 87 to 92 %
   * - worst slice, cycles a walk
     - 15.8 to 16.3
     - 13.7 to 14.4

With eight entries the misses were short of entries, not of tokens. A tile
had about 6.7 misses issued (7.4 in use, of which 0.7 waited for a token), and
with nine in ten misses walked the mean round trip was about
0.9 x 94 + 0.1 x 20 = 87 cycles. The tile therefore carried
6.7 / 87 = 0.077 misses a cycle, and the cluster 0.62, or 0.077 for each
home. That is only 12 % above the 0.069 that one walk per 16 cycles needs,
and over a window of 4,000 cycles the misses offered to one home vary by
about as much, so a slice missed the target on some seeds (slice 1 at 16.3 in
seed 1). Eight entries carry at most 8 / 87 = 0.092 misses a cycle a tile
even with no wait for a token. The two tokens of a remote home carry
2 / 87 = 0.023 misses a cycle from each tile, 0.18 for each home from eight
tiles, and the tiles held only 0.8 of them on average.

The data TLB's miss buffer therefore has 16 entries. A tile then has about
10.2 misses issued (15.4 in use, 5.2 waiting for a token), which would carry
0.12 misses a cycle at the round trips of eight entries. The walkers become
the limit instead. Four walkers, each busy about 50 cycles a walk, complete
at most one walk per 12.5 cycles in a slice, so walks wait for a walker, the
round trip of a walk grows to about 129 cycles, and a tile carries
10.2 / 117 = 0.087 misses a cycle. The waits for a token now gather at the
busiest homes, which keeps those slices' walkers busy. On eight tiles every
slice completed between 270 and 320 walks in the window, 12.5 to 14.8 cycles
a walk.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Eight tiles, walks in 4,000 cycles, worst slice
     - Two tiles, walks in 4,000 cycles, worst slice
   * - ``walk_rate``
     - 1
     - 298 to 320, 13.4 cycles a walk
     - 304 to 318, 13.2 cycles a walk
   * - ``walk_rate``
     - 2
     - 270 to 320, 14.8
     - 312 to 320, 12.8
   * - ``walk_rate``
     - 3
     - 289 to 320, 13.8
     - 320 in both, 12.5
   * - ``walk_rate_slices``
     - 1
     - 278 to 320, 14.4
     - 314 to 320, 12.7
   * - ``walk_rate_slices``
     - 2
     - 293 to 320, 13.7
     - 310 to 318, 12.9
   * - ``walk_rate_slices``
     - 3
     - 288 to 318, 13.9
     - 292 to 320, 13.7

These runs are part of ``test-top8`` and ``test-top2``. The two-tile runs
were made before the token ledger counted the registered token bits (see
the microarchitecture document, Admission tokens), which makes a token given
back visible one cycle later. Every run in this section was made before the
ring interface registered the local fill (physical design document,
Results), so the walk rates of the present RTL are those of the README's
measured results.

Coverage
--------

``make coverage`` measures the line and branch coverage of the RTL and the
test plan's cover points. The two-tile cluster testbench of ``make test`` is
built with Verilator's line and user coverage (toggle coverage is off), so
``test-top2`` leaves one data file for each cluster test in
``build/coverage/data/tb2``, with the list of tests that it ran. ``make
coverage`` reads those files and builds no cluster testbench of its own. When
that list is missing or older than the two-tile build, it runs ``test-top2``
first. It then builds each unit testbench
with the same options, ``COV_UNIT_JOBS`` at a time (2 unless you set it), and
runs it on its own seeds. The unit testbenches of ``make test`` are built
without coverage, because the mutant runs build them again for every mutant.
The shipped configuration of each unit is used, so the small walk cache and
the layout build of the L2 slice are not part of it. ``verilator_coverage`` merges the
data files, and ``dv/coverage/report.py`` prints the coverage of each unit
under ``rtl/``, the exclusions, the largest uncovered blocks and every cover
point. The full list of uncovered blocks is written to
``build/coverage/uncovered.txt``. Testbench code is left out of line coverage
by ``dv/coverage/testbench.vlt``.

A branch is one of Verilator's branch points, which are the arms of every
``if``, ``case`` and conditional operator. The points of one source position
are summed over every instance and every build, so a module that is copied for
each parameter value (the walkers) counts once. The target fails when the line
or the branch total is under 90 %, when a cover point is never hit, when an
exclusion has no reason or matches no point, when a test or seed fails or
leaves no data file, when the two-tile run ran another test list, and when no
points can be read. A known failure counts with whatever data it leaves. When
it stops on its failed check it leaves no data file, and the target names it
and goes on without its data. A test without a verdict did not run, and its
missing data fails the target, known failure or not. The report gives the
number of cluster tests whose data it read and names the others. You can run
``make coverage-report`` to report again from the data files in place.

``dv/coverage/exclusions.txt`` lists the RTL lines that the shipped build
cannot reach, each as a file, a line range and a reason. It holds constant
functions, which are evaluated for localparams during elaboration and never
run in simulation, a ``default`` arm of a state case whose enum names
every value of the state register, and two branches of the L1 array that
are described below.

The cover points are in ``dv/tb/wren_tb_cover.svh``, which ``tb_top``
includes only when ``WREN_COVER`` is defined, as it is in the coverage build.
Every point is counted over both tiles.

.. list-table::
   :header-rows: 1

   * - Cover points
     - What they count
   * - ``cg_scheme``
     - accepted lookups by single-stage scheme, by guest and G-stage scheme
       and their cross, and by access type
   * - ``cg_response``
     - lookup responses by page size and by fault
   * - ``cg_fence``
     - fences by kind crossed with the address and identifier operands, and
       fence responses by status
   * - ``cg_memory``
     - AXI read and write responses by result
   * - ``c_err_*``
     - an error record from every source except an unexpected invalidation
       message
   * - ``c_merge``, ``c_pwc_hit_s``, ``c_pwc_hit_g``, ``c_ad_update``
     - miss merges, walk cache hits of each stage and A/D updates
   * - ``c_stall_*``
     - a stall on the instruction port, the first data port, their response
       ports, the fence port and the AXI address channels
   * - ``c_reset_traffic``, ``c_reset_first_access``
     - a reset of the sequencer's tile and of another tile during traffic, and
       a lookup in the first cycle after the tile's synchronized reset ends
   * - ``c_inv_during_guest_read``
     - a shootdown marking the walkers while one waits for a G-stage PTE read
   * - ``c_excl_fail_retry``
     - a failed exclusive A/D update followed by an update within 64 cycles
   * - ``c_l2_double_in_shootdown``
     - an L2 double-bit error while the tile is cleaning for a shootdown
   * - ``c_misaligned_superpage``
     - a PTE check that faults on a misaligned superpage leaf
   * - ``c_retransmit_ring_full``
     - an invalidation retransmission while a ring class of the tile has no
       credit

The figures below come from an earlier run of ``make test-top2`` followed by
``make coverage``, with 73 of the present 85 cluster tests, and the README's
measured results give the totals of a later run. The earlier run was made on
an 8-core machine with 24 GiB that was running other builds at the same time
(load average 20 to 23). The two-tile build took
10 min 47 s with two build jobs, as given under the cluster testbench above.
``test-top2`` then ran the 73 cluster tests two at a time in 8 min 17 s.
``make coverage`` read their data without building or running the cluster
testbench again, built and ran the unit testbenches one at a time
(``COV_UNIT_JOBS=1``), and passed after 32 min 56 s. Its largest process used
0.60 GB.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``axi``
     - 38 of 38 (100 %)
     - 50 of 50 (100 %)
   * - ``common``
     - 14 of 14 (100 %)
     - 26 of 26 (100 %)
   * - ``l1``
     - 390 of 390 (100 %)
     - 137 of 138 (99.3 %)
   * - ``l2``
     - 324 of 332 (97.6 %)
     - 168 of 170 (98.8 %)
   * - ``ptw``
     - 377 of 386 (97.7 %)
     - 225 of 232 (97.0 %)
   * - ``pwc``
     - 122 of 126 (96.8 %)
     - 42 of 42 (100 %)
   * - ``ras``
     - 166 of 166 (100 %)
     - 53 of 54 (98.1 %)
   * - ``rni``
     - 64 of 64 (100 %)
     - 72 of 72 (100 %)
   * - ``sdn``
     - 223 of 223 (100 %)
     - 194 of 200 (97.0 %)
   * - ``wren_tile``
     - no line points
     - 2 of 2 (100 %)
   * - Total
     - 1718 of 1739 (98.8 %)
     - 969 of 986 (98.3 %)

All 88 cover points were hit. The retry limit records of both L1s come from
``reach_retry_l1i`` and ``reach_retry_l1d``, and the L2 double-bit error
during a shootdown from ``reach_l2_double_sdn``. The figures are without
the data of ``corner_inv_drop``, a known failure that stopped on its failed
check and left no coverage data file, which the report names. Every other
cluster test and every unit seed passed and left its data.

The 38 points left uncovered, in 22 blocks, are listed in
``build/coverage/uncovered.txt``.
Among them is the L1's multiple-match branch (``wren_l1_array``), which
needs two valid entries of one L1 that match the same lookup. An install
removes every older entry that overlaps the new one, so the overlaps that
``corner_l1_overlap`` builds from the ports leave one entry. A parity
injection changes an entry only at its next fill, and
``reach_l1_parity_block`` armed it while the L1 held every page of an
aligned block of 32, without reaching the branch. The specification does not
say which bit the injection flips, so no test can aim it at a tag bit. The
branch is therefore excluded, with that reason. So is the L1's last victim
choice, which is taken only when every recent bit is set. That needs every
entry touched in one cycle, and two lookups and an install touch at most
three.

Protocol models
---------------

``make model`` checks the shootdown protocol with rumur. It runs outside
``make test`` and is described in the protocol model document.

Formal proofs
-------------

``make formal`` checks the shootdown protocol and the ring at two tiles, and
the miss tracker, with SymbiYosys, and runs the same properties as concurrent
SVA under Verilator. Most of its proofs are bounded (see Results). It runs outside ``make test``. The proofs and the
simulation twins run ``FORMAL_JOBS`` at a time (2 unless you set it), longest
first. Each proof has a time limit of ``PROOF_TIMEOUT`` seconds (900 unless you
set it), which is added to a copy of its ``.sby`` file so that SymbiYosys stops
its own solvers. The target prints each result and time as it finishes and a
summary at the end. It fails unless every proof and every twin leaves a
``PASS``: a failed assertion, an unreached cover statement, a proof that runs
out of time (``TIMEOUT``) or ends undecided (``UNKNOWN``), a front-end error, a
missing result, a twin that does not build and a concurrent assertion that
fails in simulation all fail it. The only exception is a twin property listed
in ``dv/formal/known_failures.txt``, whose failures are reported as known.
The logs and traces are in ``build/formal``.

The proof front end reads the RTL with its assertions left out, because it
takes only immediate assertions and clocked assertions of one expression.
Each harness is therefore split in two. A bench (``dv/formal/*_bench.sv``)
holds the design, its surroundings and the ghost state of the checks, and
gives one output bit for each property. The proof top
(``dv/formal/wren_formal_sdn.sv``, ``wren_formal_rni.sv``,
``wren_formal_mtq.sv``) asserts those bits with immediate assertions, holds
reset in the first cycle, and states the cover points. Every input of a bench
is a free choice that any value may take, because the bench itself keeps each
request until it is taken and bounds every delay, so the proofs assume nothing
beyond reset, except where a task below says so. Registers without reset
start at zero in the proofs. The buffer slots, the output and ejected flits,
and the miss tracker's entries and payload registers are read only after they
are written, and the two flops of the link reset synchronizer hold zero after
any reset of two cycles, so this loses no trace. The simulation top
(``*_tb.sv``) drives the same bench with random choices for 20,000 cycles,
resetting it every 2,000 cycles (shootdown), 500 cycles (ring) or 200 cycles
(miss tracker), and states each property as a concurrent assertion on the
bench's signals.

Shootdown harness
~~~~~~~~~~~~~~~~~

Two ``wren_sdn`` instances with ``WrenCfgFormal`` are joined by a ring of
two, modelled as one register in each direction. A flit leaves its register
within two cycles and is delivered to the other tile, or dropped. One flit
may be dropped in each run. The walk marking, slice cleaning, walk cache
invalidation, fabric acknowledgement and response ready of each tile answer
within two cycles. Fences, global invalidates and inbound invalidates arrive
at any time on both tiles, with the kind, both use flags, address bit 12 and
ASID bit 0 free and every other operand bit zero. The walk hold, the release
and the count of each tile are free. The control port sets a shootdown
timeout of 6 cycles and one retry. The timeout is shorter than a broadcast's
round trip whenever a handshake is slow, so the proofs see early timeouts,
repeats that cross acknowledgements, and failures, at a small depth.

The bench follows every request from its acceptance to its answer. At each
tile it follows the latest cleaning that started after the acceptance and
covers the request's operands (the same operands, or a full flush): the walk
marking with its epoch, the slice command and its done, the walk cache
invalidation and its done, the L1 window from the marking to the epoch advance
(at the originating tile, and at every tile for a global invalidate), and the
tile epoch reaching the marking's epoch. That is as far as the harness
reaches. The L1s, the slice and the walkers are not in it, so the checks end
at their cleaning ports, and the unit testbenches show that those units act on
the commands. The bench also keeps the sequencer's latest fatal record and
whether a fatal record was raised while each request was open.

The shootdown properties are these. A fence, command or inbound invalidate is
answered once, and no second one is taken before the answer. A done with
``StatusOk`` completes a request only when every tile holds the done's epoch or
a newer one, and that epoch is newer than the sequencer's epoch when the
request was taken. A request answered with ``StatusOk`` was cleaned at every
tile as described above (``CleanedBeforeAnswer``). A request answered with
``StatusFailed`` follows a fatal record: a done with ``StatusFailed`` carries
the epoch of the sequencer's latest fatal record, and a slot that gives up
raises its own record naming tile 0 (``FailedAfterFatal``). The sequencer's
fatal record names at least one tile and the failed epoch, and every tile that
it does not name holds that epoch (``FatalNamesMissing``). The done of a
failed broadcast reaches its originating tile within 24 cycles unless a flit
was lost, which allows for the six other flit sources of tile 0 ahead of it at
three cycles each (``FailedDoneDelivered``). The sequencer counts an
acknowledgement only from a tile that holds the broadcast's epoch, ends a
broadcast that has not failed only after every tile holds its epoch, and ends
every broadcast within 24 cycles, not counting the cycles in which its flit
waits for the ring. A repeated broadcast is acknowledged again but never
cleaned a second time, and no tile raises an unexpected-message error. The
sequencer never starts a broadcast of a request that its slot has already
answered or given up, unless a flit was lost or the slot's tile fell silent
(``NoBroadcastAfterAnswer``). Every request is answered within
``(retries + 1) × (4 × 2 + 3) × 2 × (retries + 2) × (timeout + 1) + 4``
cycles of its acceptance (``AnswerWithinBound``, 928 cycles). The 4 cycles
are the wait for the response to be taken. The figure is a target that the
twin checks, not the latest give-up of the slot's present rule. A slot gives
up after ``(retries + 1) × 2 × (retries + 2)`` periods without a broadcast or
query, or at its ``retries + 1``-th failure, and a failure can wait for
``4 × 2 + 2`` broadcasts of other requests. While such broadcasts and their
catch-ups keep coming less than that silence apart, the rule lets a slot wait
longer than 928 cycles. The twin alone checks that a slot gives up only when
its tile is silent (``GiveUpOnlyWhenUnreachable``), because a window is
longer than every depth.

The tasks differ in what they leave free and where they start:

* ``safety`` checks every property from reset with every choice free.
* ``recovery`` checks from reset that a repeated recovery flush is never
  cleaned a second time. It covers the case in which a tile's acknowledgement
  of the flush reaches the sequencer just after its timer has expired, or is
  dropped, so that the flush is repeated to a tile that has already cleaned
  it. Such a tile holds the flush's epoch and acknowledges the repeat without
  cleaning.
* ``answer`` proves fences on tile 0 with one flit that may be lost,
  ``remote`` fences on tile 1 with one flit that may be lost, and ``silent``
  fences on tile 0 while tile 1 may fall silent at any time, after which every
  flit that it sends is lost and no other flit is. ``remote_cover`` and
  ``silent_cover`` reach the answers of these tasks. The five tasks use a
  prompt bench (``Prompt``), in which every handshake is answered in the cycle
  it is offered and only fences are issued.
* ``cover`` reaches a fence answered with ``StatusOk``, a dropped flit and a
  retransmission, with every handshake free and fences on tile 0 only.

Every task but ``safety`` and ``recovery`` starts from the state that the
bench reaches 42 cycles after reset with prompt handshakes and no request,
loss or hold. The proof script simulates those cycles with Yosys and takes
their final state as the initial state. In that state the sequencer has
queried both tiles and cleaned its recovery flush, tile 1 has completed its
sync (its second, because it sends a new sync when it hears the epoch
query), and every register of the ring is empty. ``safety`` explores every trace of the
boot itself, with every handshake free, and the other tasks reach further
into the protocol at the same cost. A trace that needs a slow handshake after
the boot is seen only by ``safety``, to its depth, and by ``cover``.

Depths
~~~~~~

Two protocol sequences set the depths at two tiles. The first is a broadcast
with one retransmission and the done: the request reaches the sequencer, the
broadcast is sent, the timeout expires and the broadcast is repeated, and then
either the tile cleans and acknowledges and the done ends the fence with
``StatusOk``, or the second timeout fails the broadcast and the done ends it
with ``StatusFailed``. The failed case is the longer, because it waits for two
timeouts. With a timeout of 6 cycles every broadcast to tile 1 is repeated
once, because its acknowledgement takes longer than a period. The second is
the repeat of a lost request or done of tile 1: its slot sends the request
again with the resend flag two periods after its send, or after its own
broadcast reached the tile, and the sequencer broadcasts the request, or sends
its kept done again without a broadcast. A lost request is answered last,
because its broadcast starts only after the repeat. Tile 0's requests and
dones do not cross the ring, so only tile 1 has the second sequence. The
cover tasks reach these answers at the steps given, counted from the boot
state, which shows that the depth covers each.

.. list-table::
   :header-rows: 1

   * - Sequence
     - Step
     - Depth
   * - Fence on tile 1, answered with ``StatusOk``, with a retransmission,
       and with a broadcast of the sequencer lost
     - 22 (``remote_cover``)
     - 38 (``remote``)
   * - Fence on tile 1 whose done was lost (step 21), sent again two periods
       after its broadcast reached the tile (step 23), and answered from the
       kept done
     - 31 (``remote_cover``)
     - 38 (``remote``)
   * - Fence on tile 1 whose request was lost (step 4), sent again after two
       periods (step 15), broadcast with a retransmission and answered
     - 36 (``remote_cover``)
     - 38 (``remote``)
   * - Fence on tile 0 with tile 1 silent: broadcast, repeat, failure and the
       sequencer's fatal record (step 22), done and answer with
       ``StatusFailed``
     - 25 (``silent_cover``)
     - 26 (``silent``, ``answer``)

The ``remote`` task's depth of 38 checks one step past the latest of these
answers. The ``answer`` task runs the bench of ``silent`` with a loss in place
of the silence, so the same sequence at tile 0 ends by step 25 too. The
``safety`` task (depth 24) ends before tile 1's sync completes, so it checks
the boot, the recovery flush, the first sync and the fences of tile 0 that
the sequencer takes meanwhile, with every handshake free. The ``cover`` task
(depth 20) and ``recovery`` (depth 30) cover their own statements, as listed
below. ``AnswerWithinBound`` is longer than every depth, so no bounded proof
sees a request reach the bound, and only the twin checks it.

Ring harness
~~~~~~~~~~~~

Two ``wren_rni`` instances with ``WrenCfgFormal`` are joined in a ring, each
with its link reset driven by the tile reset, and with
the buffer of each class three flits deep instead of six to keep the proof
small. Both data ports of each tile offer misses for either slice, each tile
offers slice responses for either tile and invalidations to the other tile or
to every tile, all at any time. The bench marks one flit of each class, the
first that the choices pick, by setting bit 0 of its epoch, and follows it
from its injection to its ejection. Each home ejects every request on
arrival, as the slice takes it. The token ledgers of both L1s are free
inputs within the formal build's cap of one token a home. Each stop's link
reset comes from the tile reset, as in the tile. No parity fault is
injected.

Miss tracker harness
~~~~~~~~~~~~~~~~~~~~

One ``wren_mtq`` with ``WrenCfgFormal`` (two entries and two merge slots) is
driven at its ports by a model of its slice, walkers and L1 miss entries.
Every check rests on the ports alone.

The slice model takes a reservation whenever ``resv_avail_o`` is high, holds
up to two lookups with a reservation and ends at most one lookup a cycle. A
lookup ends as an array hit, whose reservation is returned later on
``resv_return_i``, or as a lookup outcome. A replay is taken when the slice's
ready is high and ends later as a hold, as a hit answered from the array or as
a miss, ahead of any new lookup in the same cycle. A request is held when its
epoch is newer than the tile epoch or the tile epoch is not valid, and may be
held at any other time. The walker model takes a walk when its ready is high
and answers every walk once, with the tile epoch at dispatch or any later one
(a walk restarted after a shootdown), a free fault, free permissions at both
stages, a free no-fill mark, a free ``leaf_valid`` and a free
``fault_shared`` that is set only with a fault. It writes the walk's identity
(VPN bit 0, ASID bit 0, ``needs``, its requester being the tracked one, the
fault, both result marks, the no-fill mark and the epoch) into the PPN of the
result, which every answer carries, so the checks can tell which walk
answered a requester. The tile epoch is
not valid until a free time, then moves forward by at most one a cycle up to
3. A new request has VPN bit 0, ASID bit 0, the access, the privilege,
``needs.virt`` and its epoch (the tile epoch, one less or one more) free, and
every other field zero. The walk hold and its requester are free.

The requests follow the L1's rule that one miss entry has at most one live
miss. Untracked misses come from two L1 miss entries of tile 0, and the bench
counts their generations in two bits. A miss entry whose latest miss has been
answered issues a new miss with free fields. Otherwise it reissues that miss
with the same fields, the next generation and a free epoch. A generation that
is still owed an answer is not issued again. The bench owes an answer to
every admitted generation until it is answered. The slice's admission lets no
reissue through while an earlier generation of its miss is inside, so these
reissues are a wider load than the tracker meets in the tile, and each
generation is answered on its own.

One miss is tracked. The first lookup that the choices mark is admitted with
a requester (tile 1) that no other miss uses, and it may then be held,
replayed, merged, dispatched again or answered from the array. While it is
owed an answer it may be reissued once, as generation 1 with a free epoch.
The tile epoch is counted in two bits and widened, so the upper epoch bits of
every register are constant. The entries task proves its properties for
every depth with the property directed reachability engine of abc (pdr), and
the ports task by k-induction of depth 8, both with every choice free. The
answers, outstanding and epochs tasks are bounded, also with every choice
free. The cover task reaches every way in which the tracked miss is answered
by step 9 and five misses waiting at once in step 14, so the answers and
epochs tasks (depth 14) cover every answer of the tracked miss that the
cover statements name, and the outstanding task (depth 16) covers a full
tracker. With pdr, the epochs properties were proved for every depth in
595 s of a separate run on the present files, and the answers and
outstanding properties did not finish within 900 s, which is why they run
as bounded proofs in ``make formal``.

The progress task adds fairness. Every ready is high, every walk result,
replay outcome and returned reservation comes in the cycle after it may
first come, the tile epoch becomes valid and steps up to 3 at once, a replay
is held only when its epoch is newer than the tile epoch, and at most two
misses are admitted after the tracked one, a reissue among them. The latest
generation of the tracked miss must then be answered within 25 cycles of its
own admission, which bmc checks to depth 42, so for generations admitted in
the first 16 cycles. The wait starts again at a reissue, because a reissue
that finds its earlier generation at the head of an entry needs a walk of its
own. When the wait was counted from the first generation, bmc found a trace
in which a reissue admitted 12 cycles after the first generation was
answered more than 25 cycles after the first generation's admission.

Without the bound on later misses nothing bounds the wait. Every store that
merges behind the walk that the tracked load is merged behind, and fails the
check with it, is dispatched again ahead of the load, because a store among
the merged requesters is dispatched again first. With stalls of up to two
cycles and no bound on later misses, bmc found a trace in which the tracked
miss waited more than 32 cycles this way. With stalls of up to one cycle and
the bound, the longest wait that bmc found grew with the depth (37 cycles at
depth 42), which is why the task runs without stalls. The simulation top
runs the fair environment with stalls of up to one cycle and checks the
progress bound at 48 cycles.


Two assumptions of the progress task remain: no stalls on the walk, dispatch
and fill paths, and at most two misses admitted after the tracked one. They
stay because of the dispatch order above, which lets later stores overtake a
merged load for as long as they keep coming, so no bound holds without them.
A bound with stalls and any number of later misses needs a dispatch order in
which a requester that has waited is served before later ones, and the
progress task will be widened when the tracker has one.

Results
~~~~~~~

A bounded model check (bmc) proves that no trace of up to the stated depth
violates the property, counting cycles from reset, or from the boot state in
the shootdown tasks that start there. The miss tracker's pdr and k-induction
proofs hold at every depth. The shootdown and ring proofs are all bounded.

The shootdown bmc tasks join their assertions into one output with abc's
``orpos`` before ``bmc3`` (engine ``abc orpos; bmc3``), which fails exactly
when one of the assertions fails. Without it ``bmc3`` solves every assertion
in every frame on its own. On the present shootdown RTL, at a load average
of about 30, the solver took 31 s that way and 13 s with the joined output
for ``silent``, and 189 s and 138 s for ``remote``. SymbiYosys simulates a failing trace again and names each
assertion that fails in it, so the report loses nothing.

The table lists one run of ``make formal FORMAL_JOBS=2`` on the present
files, in the order in which the target starts them. The machine had 8 cores
and was running other builds, layouts and simulations at the same time, at a
load average of 18 to 27. Each time is that of the whole task, front end
and, for a twin, its Verilator build included. The front end of a shootdown
bmc task took 45 s to 65 s of each time in this run. Every task and twin
passed, and the whole target took 868 s.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Mode and depth
     - Start
     - Result
     - Time
   * - shootdown ``remote``
     - ``abc orpos; bmc3``
     - bmc, 38
     - boot state
     - pass
     - 258 s
   * - shootdown ``safety``
     - ``abc orpos; bmc3``
     - bmc, 24
     - reset
     - pass
     - 160 s
   * - shootdown ``remote_cover``
     - ``smtbmc --nopresat yices``
     - cover, 38
     - boot state
     - reached
     - 96 s
   * - ring ``safety``
     - ``smtbmc --nopresat yices``
     - bmc, 22
     - reset
     - pass
     - 94 s
   * - shootdown ``answer``
     - ``abc orpos; bmc3``
     - bmc, 26
     - boot state
     - pass
     - 70 s
   * - miss tracker ``progress``
     - ``abc bmc3``
     - bmc, 42
     - reset
     - pass
     - 112 s
   * - shootdown ``silent``
     - ``abc orpos; bmc3``
     - bmc, 26
     - boot state
     - pass
     - 76 s
   * - shootdown ``recovery``
     - ``abc orpos; bmc3``
     - bmc, 30
     - reset
     - pass
     - 105 s
   * - shootdown ``silent_cover``
     - ``smtbmc --nopresat yices``
     - cover, 26
     - boot state
     - reached
     - 111 s
   * - shootdown ``cover``
     - ``smtbmc --nopresat yices``
     - cover, 20
     - boot state
     - reached
     - 95 s
   * - miss tracker ``outstanding``
     - ``abc bmc3``
     - bmc, 16
     - reset
     - pass
     - 111 s
   * - miss tracker ``entries``
     - ``abc pdr``
     - pdr, unbounded
     - reset
     - pass
     - 95 s
   * - miss tracker ``answers``
     - ``abc bmc3``
     - bmc, 14
     - reset
     - pass
     - 66 s
   * - miss tracker ``epochs``
     - ``abc bmc3``
     - bmc, 14
     - reset
     - pass
     - 44 s
   * - miss tracker ``cover``
     - ``smtbmc --nopresat yices``
     - cover, 16
     - reset
     - reached
     - 24 s
   * - ring ``cover``
     - ``smtbmc --nopresat yices``
     - cover, 20
     - reset
     - reached
     - 14 s
   * - miss tracker ``ports``
     - ``smtbmc yices``
     - k-induction, 8
     - reset
     - pass
     - 10 s
   * - shootdown twin
     - Verilator
     - 20,000 cycles
     - reset
     - pass
     - 96 s
   * - ring twin
     - Verilator
     - 20,000 cycles
     - reset
     - pass
     - 50 s
   * - miss tracker twin
     - Verilator
     - 20,000 cycles
     - reset
     - pass
     - 43 s

The covers were reached in these steps: ``cover`` a dropped flit in step 6, a
retransmission in step 13 and a fence answered with ``StatusOk`` in step 18,
``remote_cover`` a fence of tile 1 answered with ``StatusOk``, after a
retransmission and after a lost broadcast in step 22, from its kept done in
step 31 and after its lost request was sent again in step 36,
``silent_cover`` the sequencer's fatal record in step 22 and the failed
fence's answer in step 25, the miss tracker's ``cover`` every answer of the
tracked miss by step 9 and five misses waiting in step 14, and the ring's
``cover`` a request in step 10, a response and an invalidation in step 11 and
the last token turning to the L1D in step 2. In the shootdown twin, 212
fences were answered with ``StatusOk`` (102 on tile 1) and 21 with
``StatusFailed``, 104 broadcasts failed while tile 1 was silent three times,
10 flits were dropped (one request among them) and 427 inbound invalidates
ended with ``StatusOk``. The originating slots sent a fence, command or sync
request again 2,311 times on a sign of loss (a repeat on an epoch query is
not a retransmission and is not counted), and the sequencer sent a kept done
again 371 times. The longest wait for an answer was 231 cycles, against the bound of
928, and the longest wait for the done of a failed broadcast 5 cycles.
``GiveUpOnlyWhenUnreachable`` and ``RecoveryCleanedOnce`` did not fail, and
no other property failed. The same twin build was also run with seeds 2 to 9
outside ``make formal``. None failed, they lost up to five requests each
(none with seed 3), and the longest wait for an answer was 250 cycles.

The starvation hold of design review row 57 changed the shootdown RTL after
that run, and the harness's answer bound gained the slots' hold allowance
(1,074 cycles). The shootdown tasks and twin were then run again, one at a
time with ``make formal-proof-sdn.TASK`` and ``make formal-twin-sdn.sdn``, on
a shared machine at a load average of about 8. Each passed: ``safety`` in
48 s, ``recovery`` 25 s, ``answer`` 27 s, ``cover`` 27 s, ``silent`` 22 s,
``silent_cover`` 29 s, ``remote`` 93 s, ``remote_cover`` 51 s and the twin in
13 s. In that twin run 220 fences were answered with ``StatusOk`` and 18 with
``StatusFailed``, 10 flits were dropped, and the longest wait for an answer
was 251 cycles. The ring and miss tracker tasks were not run again. The
depths are those of the table. The formal build's hold limit of 6 cycles is
within them, and the slots' allowance after their silence periods is not.

The properties, the tasks that check them and their concurrent twins are
these.

.. list-table::
   :header-rows: 1

   * - Property
     - Tasks
     - SVA twin
   * - A fence, command or inbound invalidate is answered once, and no second
       one is taken before the answer
     - shootdown ``safety``, ``answer``, ``remote``, ``silent``
     - ``FenceAnsweredOnce``, ``CommandAnsweredOnce``, ``InboundAckedOnce``
   * - A done with ``StatusOk`` completes a request only when every tile holds
       its epoch, which is newer than the sequencer's epoch at acceptance
     - as above
     - ``DoneAfterEveryTile``, ``InboundDoneAfterEveryTile``
   * - A request answered with ``StatusOk`` was cleaned at every tile after
       its acceptance, up to the cleaning ports
     - as above
     - ``CleanedBeforeAnswer``
   * - A request answered with ``StatusFailed`` follows the fatal record of
       its failed broadcast or of its slot
     - as above
     - ``FailedAfterFatal``
   * - The sequencer's fatal record names at least one tile and the failed
       epoch, and every tile that it does not name holds that epoch
     - as above
     - ``FatalNamesMissing``
   * - The done of a failed broadcast reaches its originator within 24
       cycles unless a flit was lost
     - as above
     - ``FailedDoneDelivered``
   * - The sequencer counts an acknowledgement only from a tile that holds
       the broadcast's epoch, and ends a broadcast that has not failed only
       after every tile holds it
     - as above
     - ``AckCountedForItsBroadcast``, ``SequencerDoneAfterEveryTile``
   * - A repeated broadcast is acknowledged again but never cleaned a second
       time, the recovery flush excepted
     - as above
     - ``RetransmissionCleanedOnce``
   * - Every broadcast ends with a done or a failure within 24 cycles, not
       counting the cycles in which a flit of the sequencer waits for the
       ring
     - as above
     - ``BroadcastProgress``
   * - No tile raises an unexpected-message error
     - as above
     - ``NoUnexpectedMessage``
   * - The sequencer never broadcasts a request that its slot has answered
       or given up, unless a flit was lost or the slot's tile fell silent
     - as above
     - ``NoBroadcastAfterAnswer``
   * - Every request is answered within its bound (928 cycles). No task is
       deep enough to see a request reach it.
     - as above
     - ``AnswerWithinBound``
   * - A repeated recovery flush is never cleaned a second time
     - shootdown ``recovery``
     - ``RecoveryCleanedOnce``
   * - A slot gives up only when its tile is silent, so never on tile 0
       (the protocol's rule on request numbers and timeouts)
     - none, a window lies past every depth
     - ``GiveUpOnlyWhenUnreachable``
   * - Cover: a dropped flit, a retransmission, a fence answered with
       ``StatusOk``
     - shootdown ``cover``
     - none
   * - Cover: a fence on tile 1 answered with ``StatusOk``, after a
       retransmission, after its broadcast was lost, after its request was
       lost and sent again, and from its kept done sent again
     - shootdown ``remote_cover``
     - none
   * - Cover: the sequencer's fatal record, and a fence answered with
       ``StatusFailed``, with tile 1 silent
     - shootdown ``silent_cover``
     - none
   * - The tracked flit of each class is ejected once, at its destination,
       and only after its injection
     - ring ``safety``
     - ``OnceAtDestination``
   * - The tracked flit of each class is ejected within 16 cycles of its
       injection, the request class excepted when it is blocked (for flits
       injected in the first five cycles)
     - ring ``safety``
     - ``Delivered``
   * - A stop sends only with a credit, its credits and the credit in flight
       to it never exceed the buffer depth, and its buffer is never written
       when full
     - ring ``safety``
     - ``CreditNeverNegative``, ``CreditWithinDepth``,
       ``BufferNeverOverflows``
   * - A home's last admission token is never offered to both L1s
     - ring ``safety``
     - ``LastTokenToOneL1``
   * - Cover: the tracked flit of each class arrives, a response and an
       invalidation arrive while requests are blocked, and the last token of
       a home goes to the L1D while both L1s want it
     - ring ``cover``
     - none
   * - The tracked miss gets one answer for each generation, none before its
       admission and none for a superseded generation
     - miss tracker ``answers``
     - ``AnswerOnce``
   * - The answers never outnumber the admitted misses, and at
       most five wait
     - miss tracker ``outstanding``
     - ``OutstandingBounded``, ``OutstandingWithinEntries``
   * - The tracked miss is answered only from a walk of its page, ASID bit 0
       and ``needs.virt``, with the right fault, epochs and no-fill mark, and
       no answer is older than its ``issue_epoch``
     - miss tracker ``epochs``
     - ``MergeSameWalk``, ``AnswerEpochs``, ``AnswerNotOlderThanIssue``
   * - A walk or a replay is issued only for an entry that has none
       outstanding
     - miss tracker ``entries``
     - ``WalkEntryOnce``, ``ReplayEntryOnce``
   * - A held request is replayed only at its epoch, and the answer, walk and
       replay outputs hold their payload until taken
     - miss tracker ``ports``
     - ``ReplayAtEpoch``, ``AnswerHeld``, ``WalkHeld``, ``ReplayHeld``
   * - In the fair environment, the tracked miss's latest generation is
       answered within 25 cycles of its admission (for generations admitted
       in the first 16 cycles)
     - miss tracker ``progress``
     - ``AnswerWithinBound``, ``ReissueAnswerWithinBound`` (at 48 cycles,
       with stalls)
   * - Cover: the tracked miss answered in each of the ways that the miss
       tracker harness section lists, and five misses waiting at once
     - miss tracker ``cover``
     - none

These are not proved. No bounded task reaches a request's answer bound, so
``AnswerWithinBound`` of the shootdown harness holds only in simulation, and
so do ``GiveUpOnlyWhenUnreachable`` and the part of
``NoBroadcastAfterAnswer`` that needs a slot's window to run out. The
shootdown tasks after the boot start from one boot state, and all but
``cover`` see only prompt handshakes. The shootdown and ring properties were
not tried with pdr or k-induction. The miss tracker's answers, outstanding
and epochs properties are bounded in ``make formal``. The miss tracker's
harness has two entries and leaves out the count of tagged answers
(``held_count_o``), the victim fields and epochs past 3, and its progress
task holds only under the assumptions given above.

Gate-level tests
----------------

Two tests run the tile's synthesized netlist at the layout configuration
(``WrenCfgLayout``). Both read the platform's RVT cell models where the
OpenROAD flow installs them, and use the ``fakeram7`` models in ``dv/gate``
for the RAM macros. Synthesis itself is described in the physical design
document.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - Tiles
     - What it covers
   * - ``make pnr-gate``
     - Icarus Verilog
     - the netlist alone
     - every control output known and low after reset from unknown state,
       and known in every later cycle, and the register reads of the cluster
       test ``registers``
   * - ``make gate-test``
     - Verilator
     - the netlist at tile 0 and RTL tiles 1 to 7
     - misses that walk over the netlist's AXI port and over the ring, L1
       hits, lookups from an RTL tile served by the netlist's slice, a
       global invalidate from the netlist's command port, and register reads

``make gate-test`` reuses the netlist of ``make pnr-gate`` when the RTL
snapshot beside it matches ``rtl/``, and otherwise synthesizes afresh. The
ring must have eight tiles, because ``num_tiles`` is part of the
configuration that the netlist was synthesized with. The netlist sits at
tile 0, so it is also the cluster's invalidation sequencer, and the seven RTL
tiles are built with the same configuration. Its top is renamed
``wren_gate_netlist`` in a copy in ``build/gate``, because the RTL tiles use
the name ``wren_tile``. ``dv/gate/wren_gate_tile.sv`` has the ports of
``wren_tile`` and connects each struct port by name to the netlist's flat
vector of the same width. A warning of Verilator on the wrapper or the
netlist fails the build. Each tile is driven by the core, AXI memory,
cluster port and APB models of the cluster testbench, and the reference
model checks every response.

The library's flop cells are built from primitive tables. With them,
Verilator grew past 6.6 GB on the netlist's 33,237 flops and was stopped
before it finished. The ring test therefore reads every combinational cell
from the library and takes the two flop cells that the netlist uses
(``DFFHQx4`` and ``DFFASRHQNx1``, with its asynchronous set winning over its
reset as in the library's table) from ``dv/gate/wren_gate_flops.v``. The
Icarus test reads the library's own flop cells.

The test (``dv/gate/wren_gate_ring_tb.sv``) runs these steps:

#. It holds every tile in reset for 8 cycles and waits for every
   ``link_ready_o``.
#. It builds one Sv39 address space with three 4 KiB pages and one 2 MiB
   page whose lookups are homed at tile 0, and as many homed at other
   tiles, and waits for the drain interval of the AXI port.
#. Every port of tile 0 looks up every page (exec, load and store), and the
   instruction and first data port of tile 4 look up the pages homed at
   tile 0. These miss, and walk over the AXI port of tile 0 or of the home
   tile. Tile 0 must have made AXI reads.
#. The same lookups again. Each port of tile 0 must hit in its L1 at least
   once.
#. It reads ``ID``, ``CONFIG0``, ``CONFIG1`` and the low word of
   ``LOOKUP_D0`` of tile 0 over APB.
#. It moves every page to a new frame and sends a global invalidate (SFENCE.VMA
   without operands) to the command port of tile 0. The command must complete
   with ``StatusOk`` and be sent once out of the cluster port, and each of
   tiles 1 to 7 must send an ``InvAck`` with the epoch of its broadcast.
#. The lookups of the first step again, which must return the new frames.

Every answer of tiles 0 and 4 is also compared with the translation that the
test computes from its own page tables (no fault, the PPN of the 4 KiB page,
the page size and PBMT 0), and each tile must answer as many lookups as were
issued to it. The test fails on any mismatch, on a stall of 18,448 cycles
(the response bound plus 2,000) and on its watchdog at cycle 60,000.
Verilator simulates two states only, so the ring test starts from random
values (``+verilator+rand+reset+2``), and the check from unknown state is the
one of ``make pnr-gate``.

Both tests passed on the netlist of 243,116 cells. The ring test ran 2,212
cycles, checked 96 lookups against the page tables and the reference model
(217 checks, none failed), saw all seven acknowledgements of the global
invalidate, which completed 43 cycles after it was accepted, and read every
register as expected. The figures below were measured on a machine shared
with layout runs and cluster tests.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Largest process
     - Make target
   * - synthesis and the Icarus test
     - 12 min 22 s
     - 0.69 GB in synthesis, the Icarus run not measured
     - ``make pnr-gate``
   * - verilating the ring test
     - 10 min 8 s
     - 5.29 GB
     - ``make gate-test``
   * - compiling 195 files, 2 at a time
     - 5 min 25 s
     - 0.99 GB
     - ``make gate-test``
   * - running the ring test
     - 1 s
     - 25 MB
     - ``make gate-test``

``make gate-test`` verilates again only when a source is newer than the
model in ``build/gate``, so a second run with nothing changed takes seconds.

As a check of the test itself, bit 0 of the PPN in ``ilookup_rsp_o`` was
inverted in a copy of the renamed netlist, and the same test was built from
that copy outside the make target. It failed 48 of its 217 checks, each of
the 24 instruction answers of tile 0 once against the page tables and once in
the reference model.

Cross-check with QEMU
---------------------

``make xcheck`` checks single-stage Sv39 and Sv48 translations against an
instruction-set simulator. The requirements name Spike, which no package
registry that the build installs from serves, so the check uses QEMU's RISC-V system
emulator (Debian package ``qemu-system-riscv``, machine ``virt``, CPU ``rv64``
with Svnapot) and the bare-metal compiler from ``gcc-riscv64-unknown-elf``.
The target installs both packages with ``apt-get`` when they are missing.

The program in ``sw/xcheck`` builds the tables for both schemes with pages of
every size (4 KiB, 64 KiB NAPOT, 2 MiB, 1 GiB, and 512 GiB in Sv48), fills
every frame that it loads from with the frame's own number, and loads three
words through each mapping with translation on. It prints each load's
virtual address and value over the UART. The same table builder, compiled
for the host, writes the table image that the cluster test ``xcheck`` loads
into the AXI memory model. The test looks every loaded address up on both
data ports of every tile and passes only if the tile's PPN, the reference
model's translation and the value that QEMU loaded agree.

The target fails on a QEMU exit other than a pass, on its 60 s time limit,
on any UART line that does not parse, on a table checksum that differs from
the image, on a missing load, and on any disagreement in the cluster test.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults that are planted in a copy of
the RTL, never in the design itself. Each row gives the unit, whether the line
is control or data logic, the file, the line before and after the fault, and
the test that must catch it. ``dv/mutants/draw.py`` drew the lines with
``shuf``, half from control logic, and picked each fault from a fixed list of
operators. A unit's share was added when its own tests first passed. Later
draws only add rows. A row leaves the table only when the mutant does not
build or its logic is gone from the design, and a line that moves, within its
file or to another one, keeps its row.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

Three rows have left the table since it was first committed, and two of them
are back.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Fault
     - What happened
   * - M05
     - ``TurnPass = 1'b0`` to ``1'b1`` in the ring stop
     - Left before its first run because it does not build. The turn
       enumeration then holds two equal values, which Verilator rejects as an
       overlapping enumeration value. It still fails that way on the current
       RTL, so it stays out. No row was drawn in its place.
   * - M12
     - the VPN compare of a walk cache fill, ``==`` to ``!=``
     - Left when each walk cache entry moved into a block of its own, and M32
       was drawn as a new row then. The compare had only moved, to the entry's
       duplicate compare (``fill_same_o`` in ``wren_pwc_entry.sv``), so the
       row should have stayed. It is back under its own number, with the same
       fault on that line.
   * - M13
     - the full invalidation that cancels a fill, ``1'b1`` to ``1'b0``
     - Left when the cancel check moved into the function ``fill_cleared``,
       and M33 was drawn as a new row then. The check had only moved, so the
       row is back under its own number, with the same fault on the arm of
       ``fill_cleared`` that clears a fill on a full invalidation. The
       function is called where a fill is registered and where it is
       written, so the fault now reaches both.

M32 and M33 stay, since later draws only add rows. No row has been redrawn
and no fault rewritten. Every other row keeps the old and new text that it was
drawn with, and only its file and line hint followed the moves (M07 into the
slice's response path, M21 and M22 into the walker's control and restart
modules, M29 and M30 into the miss buffer's entry module). M12 and M13 carry
the text of their new lines, with the same operator change as before. The
table has 32 rows.

Running the mutants
~~~~~~~~~~~~~~~~~~~

``make mutants`` starts the equivalence proof of every row listed in
``dv/mutants/equivalent.tsv`` and, beside them, the tests of the other rows.
Each row is applied to its own copy of the RTL in ``build/mutants/<id>`` and
the row's test runs on that copy, ``MUTANT_JOBS`` proofs and tests at a time
(2 unless you set it). The tests start with the slowest of the last full run
(``test-ptw``, then ``test-sdn``, ``test-l1d`` and ``test-csr``), so that the
jobs end close together. After the proofs, the test of each listed row whose
proof did not finish is run. The test of a proved row is not run, because a
test cannot kill an equivalent mutant. A failing test or
assertion, or the testbench's cycle watchdog, kills a mutant. A build error or
a wall-clock time-out does not. The time-out (``MUTANT_TIMEOUT``, 3,600 s
unless you set it) is only a backstop, because every unit testbench ends a hung
run with its own cycle watchdog. Each result line gives the mutant, its
outcome, the line that was changed, the test and its time.

The line number in a row is only a hint, because later changes move lines.
``dv/mutants/apply.sh`` looks for the row's old text instead. Where that text
stands on several lines of the file, it keeps the lines whose next non-blank
line matches the row's entry in ``dv/mutants/anchors.tsv``, and of those the
one nearest the listed number. ``draw.py`` writes the anchor when it draws a
line whose text repeats. A result line ends with ``moved from <n>`` when the
line was found elsewhere, so you can bring the table up to date. The file
itself is not searched for elsewhere, so when a line moves to another file you
must change the row's file. A row whose text is gone is reported as ``GONE``,
and one with two candidates equally near as ``AMBIGUOUS``.

A mutant passes when its test kills it or its proof finishes and finds no
difference within ``MUTANT_PROOF_TIMEOUT`` (1,800 s unless you set it). When a proof
does not finish, the row's test is run like any other. A survivor passes only
when it is listed in ``dv/mutants/waived.tsv`` with its reason, and at most
two rows may be listed there. Every other survivor fails the run, and so does
a row that is ``GONE``, ``AMBIGUOUS``, ``NOBUILD`` or ``TIMEOUT``. A survivor
that is listed in ``dv/mutants/known_survivors.tsv`` is reported with its
reason but still fails. The run prints the counts of killed, proved, waived,
known-survivor and failed rows, its wall time and ``<n> passed, <m> failed``,
where the passed count holds the killed and the proved mutants.
``waived.tsv`` and ``known_survivors.tsv`` hold no rows at present.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``dv/mutants/prove.sh`` writes a proof job for each listed row into
``build/mutants/proof/<id>``, with the design as gold and the mutated copy as
gate, at the top module, parameters and environment that ``equivalent.tsv``
gives. ``make mutant-proofs`` runs the listed proofs alone. A proof that finds
a difference, stops on an error or runs out of time does not count. You can
point ``prove.sh`` at another list in ``EQUIVALENT``, which is how the checks
of the method below were run.

Five rows are proved with eqy. Each side is read flat, and every register is
cut into an input for its output and an output for its next value, reset
included (``expose -dff -cut``). Only the ports keep their names, so eqy
matches the registers by name and proves each partition, which is
combinational, with its ``sat`` strategy. The proof shows that every output
and every register's next value agree for any inputs and any shared register
state. Since both sides leave reset in the same state, this covers every trace
from reset. It also covers states that reset cannot reach, so it can fail for a
mutant that is equivalent from reset. The registers are cut before eqy
partitions the design. With the registers left in, the constraints of a
partition that held a register could not be met from the undefined start
state that eqy's ``sat`` strategy uses, so every such partition passed, and
eqy reported equivalence for M23, which ``test-sdn`` kills. With the cut,
the same proof reports a difference for M12, M21, M23, M24 and M32, which their
tests kill, and for M07.

M07 changes a reset value, which a one-cycle proof cannot accept, so it is
proved from reset with SymbiYosys instead. The job joins both sides in a
miter with shared inputs, and ``abc pdr`` proves that their outputs agree in
every cycle. This proof is unbounded.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Tool
     - Top
     - Sizes
     - Why the mutant is equivalent
     - Wall time
   * - M07
     - SymbiYosys, ``abc pdr``
     - ``wren_mutant_l2s_rsp_env``
     - ``WrenCfgFormal``, a two-entry hit queue
     - See below.
     - 67 s
   * - M18
     - eqy
     - ``wren_csr``
     - as built
     - The extra pass selects counter 17. The record range decodes to indices
       0 to 13 and the counter range to 0 to 16, so no address reaches it.
     - 34 s
   * - M22
     - eqy
     - ``wren_mutant_walker_env``
     - as built
     - See below.
     - 441 s
   * - M26
     - eqy
     - ``wren_sdn_slots``
     - as built
     - The extra pass writes slot 2 of two-slot packed arrays. A write past
       the end of an array is dropped, and the pass writes nothing else.
     - 86 s
   * - M29
     - eqy
     - ``wren_l1_miss``
     - ``Entries`` = 2
     - The extra pass writes one entry past the end of the request array,
       which is dropped.
     - 382 s
   * - M33
     - eqy
     - ``wren_pwc_array``
     - ``Entries`` = 2
     - The extra pass of the lowest-one prefix shifts by the vector's whole
       width, which gives zero. It runs only when ``Entries`` is a power of
       two, as 2 is.
     - 48 s

The wall times are those of the proofs in the full run described below, two
proofs at a time and two partitions of each eqy proof at a time
(``PROOF_JOBS``, 2 unless you set it), at a load average of 15 to 20 from
other builds. The M22 proof came nearest to the limit. In an earlier
run with one partition at a time, at a load average of 25 to 29, it took 724
s.

M07 changes the reset value of ``lock_valid_q`` in the slice's response path
from 0 to 1. Until the first clock edge after reset, the mutant then selects
the hit queue, which is empty, instead of an MTQ answer. The MTQ drives its
answer valid from a register that the same reset clears, so no answer is
valid in that cycle and nothing can be seen. The proof top
``dv/mutants/env/wren_mutant_l2s_rsp_env.sv`` holds the response path in reset
in the first cycle and leaves reset free after it, so resets under traffic are
covered. It feeds the answer valid through a register that reset clears, as
the MTQ does, and takes that register's next value from a free input. It
compares the response only while it is valid and the answer ready only while
the answer is valid, because the ring interface and the MTQ act on nothing
else. With a free answer valid in place of the register, the same proof finds
a difference.

M22 changes the default arm of ``new_canonical`` in the walker's restart
module. The walker reads that bit only when stage 1 is not Bare, so the change
shows only for stage-1 mode code 3, which ``wren_mode_e`` does not name. The
walker alone is therefore not equivalent, and a proof with a free mode field
fails. In the tile, every mode comes from ``mode_of`` in the L1 decode, which
never returns code 3, and the L1 miss buffer, the L2 slice and the miss tracker
copy it to the walker unchanged. A test cannot kill the mutant, because no
request of the tile carries code 3. The proof top
``dv/mutants/env/wren_mutant_walker_env.sv`` therefore feeds both mode fields
of the walker's start request through ``mode_of`` from free four-bit fields.

Full mutant run
~~~~~~~~~~~~~~~

A full run of ``make mutants MUTANT_JOBS=2`` was made on the shared machine of
eight cores and 24 GiB, at a load average of 15 to 24 from other builds. It
took 2,534 s (42 minutes) and ended with ``32 passed, 0 failed``, with 26
mutants killed, 6 proved equivalent, none waived and no known survivor. The
proofs took the first 9 minutes of it. The test times are wall-clock times of
each mutant's build and test, and the proof times those of the proofs above.

======  ===========  ==================================  ===========
Mutant  Test         Result                              Time
======  ===========  ==================================  ===========
M01     test-common  killed                              27 s
M02     test-common  killed                              29 s
M03     test-rni     killed                              156 s
M04     test-rni     killed                              156 s
M06     test-l2s     killed                              125 s
M07     test-l2s     proved by SymbiYosys, test not run  67 s proof
M08     test-l2s     killed                              125 s
M09     test-l2s     killed                              106 s
M10     test-l2s     killed                              104 s
M11     test-l2s     killed                              128 s
M12     test-pwc     killed                              136 s
M13     test-pwc     killed                              158 s
M14     test-axi     killed                              49 s
M15     test-axi     killed                              52 s
M16     test-csr     killed                              166 s
M17     test-csr     killed                              163 s
M18     test-csr     proved by eqy, test not run         34 s proof
M19     test-ptw     killed                              353 s
M20     test-ptw     killed                              351 s
M21     test-ptw     killed                              227 s
M22     test-ptw     proved by eqy, test not run         441 s proof
M23     test-sdn     killed                              169 s
M24     test-sdn     killed                              205 s
M25     test-sdn     killed                              203 s
M26     test-sdn     proved by eqy, test not run         86 s proof
M27     test-l1d     killed                              175 s
M28     test-l1d     killed                              140 s
M29     test-l1d     proved by eqy, test not run         382 s proof
M30     test-l1d     killed                              171 s
M31     test-l1d     killed                              184 s
M32     test-pwc     killed                              83 s
M33     test-pwc     proved by eqy, test not run         48 s proof
======  ===========  ==================================  ===========

The rows on the shootdown engine, the ring interface and the common cells
were run again on the present RTL, one at a time with
``dv/mutants/run_one.sh``, at a load average of 14 to 26. M01 (31 s), M02
(32 s), M03 (180 s), M04 (166 s), M23 (193 s), M24 (94 s) and M25 (64 s)
were killed, and ``dv/mutants/prove.sh`` proved M26 equivalent again in 52 s.
M24's text and anchor also match the clear of the command tracker after its
answer, which lay nearer its old line hint, and the mutant survived there,
so its line hint was moved to the command start, as was M26's.

The command tracker's acked flag has since moved into ``wren_sdn_fabric``
as the state of the command's fabric side, so M24 now starts that side as
answered, and a command would be answered without its ack. Run alone with
``dv/mutants/run_one.sh`` at a load average of about 20, it was killed by
``test-sdn`` in 1,225 s. The table above gives the mutant as it was before.

Continuous integration
----------------------

``.ci/run`` runs every CI check on a clean checkout. It installs
the Debian packages that it needs when they are missing (``make``,
``python3``, ``g++``, ``perl``, ``time``, ``qemu-system-riscv`` and
``gcc-riscv64-unknown-elf``), checks that Verilator, slang, Yosys, SymbiYosys,
eqy and ``verible-verilog-format`` are on the path, and then runs ten stages
in four lanes side by side. Each lane starts with its longest work:

- ``make test-top8``, the eight-tile cluster testbench, whose build and tests
  take longest;
- ``make test-top2``, then ``make test-units``, ``make xcheck`` and ``make
  coverage``, because the cross-check and coverage use the two-tile build and
  the coverage data of its tests;
- ``make formal``, then ``make coverage-unit-data``, which builds and runs the
  unit testbenches with coverage once for the current sources, so that ``make
  coverage`` only reads their data (it waits for this stage);
- ``make lint`` and ``make elab``, then ``make mutants``.

``test-top8``, ``test-top2`` and ``test-units`` (every unit testbench of
``make test``) together run what ``make test`` runs. A lane goes on after a
failed stage, so that every stage reports. Each stage writes its log to
``build/ci/<stage>.log``. When a stage ends, its log is printed whole,
followed by a line with its result and wall time, so the logs of stages that
run at once never interleave. The run ends with a table of the stages' exit
codes and wall times, the wall time of the whole run, and the sum of the ``N
passed, N failed`` lines of every log. A failed stage counts as one more
failure in that sum, and the run fails if any stage fails. ``HOME`` is an
empty folder for the whole run.

The job counts are set for eight cores and scaled to the cores that
``nproc`` reports, with at least one job each, so a two-core machine runs one
job in each lane. ``.ci/run`` prints the counts that it chose, and you can
set each of them in the environment. It fixes ``TB_TIMEOUT``,
``PROOF_TIMEOUT`` and ``MUTANT_PROOF_TIMEOUT``.

.. list-table::
   :header-rows: 1

   * - Variable
     - Eight cores
     - Two cores
     - What it bounds
   * - ``CI_TB8_JOBS``
     - 3
     - 1
     - compiler jobs of the eight-tile build, then its cluster tests that run
       at once
   * - ``CI_TB2_JOBS``
     - 2
     - 1
     - the same for the two-tile build
   * - ``CI_UNIT_JOBS``
     - 2
     - 1
     - unit testbench targets of ``make test-units`` that run at once
   * - ``FORMAL_JOBS``
     - 2
     - 1
     - proofs and twins that run at once
   * - ``COV_UNIT_JOBS``
     - 2
     - 1
     - unit coverage builds that run at once
   * - ``MUTANT_JOBS``
     - 3
     - 1
     - mutant proofs and tests that run at once
   * - ``TB_TIMEOUT``
     - 900 s
     - 900 s
     - each cluster test
   * - ``PROOF_TIMEOUT``
     - 900 s
     - 900 s
     - each proof of ``make formal``
   * - ``MUTANT_PROOF_TIMEOUT``
     - 1,800 s
     - 1,800 s
     - each equivalence proof of a mutant
   * - ``CI_STAGE_LIMIT``
     - 7,200 s
     - 7,200 s
     - each stage, which fails when it runs longer

A proof that fails, is not decided within its limit or stops on an error
fails ``make formal``. In ``make mutants``, a mutant whose test runs past its
limit fails the stage, and so does a survivor whose equivalence proof does
not finish, unless it is one of the at most two waived rows.

The run must finish within 60 minutes on an 8-core machine with 24 GiB, and
within 120 minutes on two cores. The README's measured results give the
latest run. A run of the earlier layout, in three lanes with ``make test``
as one stage, on a clean clone stopped at its stage limit of 6,000 s: the
eight-tile build alone ran 64 min and the two-tile build 18 min, both started
together, while ``make formal`` took 14 min, ``make mutants`` 32 min and
``make coverage-unit-data`` 25 min. The four lanes ran as ``.ci/run`` on a
clean clone on eight cores, with a full-tile synthesis beside them, in 51 min
45 s. The eight-tile lane set that time (13 min 20 s verilating, then
compiling and 104 tests in 682 s at three at a time). ``test-top2`` took 18
min 53 s, ``make mutants`` 11 min 38 s, ``make coverage-unit-data`` 10 min
13 s, ``test-units`` 7 min 27 s and ``make formal`` 5 min 46 s. The run has
not been made on two cores.
