Verification
============

The design is verified by unit testbenches for the hardest units and by a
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
       single-bit error and detection of every double-bit error, RAM model
   * - ``test-l1d``, ``test-l1i``
     - ``dv/l1d``, ``dv/l1i``
     - lookups on every port, merges, fills and their drop rules, parity,
       cleaning during misses, timeouts and retries, fills slower than the
       timeout while the response register is full, and the response bound
       with a ring that refuses every miss
   * - ``test-rni``
     - ``dv/rni``
     - rings of two and eight stops at full rate, throughput per class,
       parity drops, a neighbour reset alone, and a full ring that needs the
       two-credit injection rule
   * - ``test-l2s``
     - ``dv/l2s``
     - the slice and miss tracker with a walker model: hits, misses, merges,
       fills, SECDED errors, probes, scans and flash clears during traffic,
       epoch holds, reservations, and the hold tag on every answer of a held
       walk with its count
   * - ``test-ptw``
     - ``dv/ptw``
     - walks of every page size and fault case against a reference walk,
       A/D updates with failed exclusive writes, bus errors, no-fill marking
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
     - the shootdown engine on a ring model, and each counterexample of the
       protocol models
   * - ``test-csr``
     - ``dv/csr``
     - every register, counter snapshots, error records, injection, and the
       register header against the RTL
   * - ``test-top2``, ``test-top8``
     - ``dv/tb``
     - the cluster testbench on two and eight tiles, checked by the
       transaction-level reference model, with resets of one tile in
       mid-traffic and shootdown failures forced on the ring and at the
       cluster port

Cluster testbench builds
------------------------

The two cluster testbenches are built by Verilator from the same sources
with ``NumTiles`` set to 2 and to 8. Every tile instance shares one compiled
tile model, so the eight-tile build differs from the two-tile one mainly in
the testbench's own bus models. Each test runs in a process of its own
(``fork`` around each branch of the test dispatch), so the simulator compiles
each test as a separate function. Run as one process, all the tests were
inlined into one function of over 100,000 lines, whose compile alone took
more than 20 minutes.

.. list-table::
   :header-rows: 1

   * - Build
     - Wall time
     - Largest process
   * - ``build/tb2/Vtb_top``
     - 4 min 22 s
     - 1.1 GB
   * - ``build/tb8/Vtb_top``
     - 16 min 40 s
     - 2.4 GB

Both were measured with ``/usr/bin/time`` on an 8-core machine with 24 GiB
that was running other builds at the same time (load average 9 to 16), with
four build jobs each (``TB_BUILD_JOBS``), so on an idle machine they are
shorter. With four jobs, at most four compiler processes of a build run at
once.

Cluster targets and corner cases
--------------------------------

These cluster tests run on either ring size, taking the tile count from the
testbench's ``NumTiles``. Each measured target prints a ``TARGET`` line with
its requirement, the measured value and PASS or FAIL.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``latency_hops``
     - measures an L1 miss that hits the home slice at every distance, from
       every tile, against 8 cycles locally and 8 plus 2 per link crossed
   * - ``walk_rate_slices``
     - measures the walk rate of each slice with 40-cycle memory, warm walk
       caches and random loads over 64 MiB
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
       on the invalidated page and on other pages of the slice
   * - ``corner_misaligned``
     - misaligned superpages at every level of Sv39 and Sv48 at the single,
       VS and G stages, bad NAPOT encodings, and aligned controls
   * - ``corner_inv_drop``
     - drops one invalidation request, broadcast, acknowledgement and done by
       flipping its parity on a link while lookups and fences load the ring,
       and checks the retransmission, the records and the moved page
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

The testbench can hold one AXI read by address until the test releases it, and
can flip the parity of one invalidation flit on the link into a tile. It counts
the flits of each class that arrive at every tile's ring input, and the slice
requests for one watched page by requesting tile and L1.

A cluster test that fails on the design as it stands is listed, with its
reason, in ``dv/tb/known_failures.txt``. It still runs and prints its result,
but does not fail ``make test``. The README's known-issues list names the
same tests.

Protocol models
---------------

``make model`` checks the shootdown protocol with rumur. It runs outside
``make test`` and is described in the protocol model document.

Cross-check with QEMU
---------------------

``make xcheck`` checks single-stage Sv39 and Sv48 translations against an
instruction-set simulator. The requirements name Spike, which no package
registry reachable here serves, so the check uses QEMU's RISC-V system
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

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults planted
in a copy of the RTL, never in the design itself. Each row gives the line
before and after, and the test that must catch it. The lines were drawn with
``shuf`` by ``dv/mutants/draw.py``, half from control logic, and a unit's
share was added when its own tests first passed. When a later change moves a
drawn line, its row follows the line's text to the new line number. ``make mutants`` applies each
row to a copy of the RTL and runs its test. A failing test or assertion, or
the testbench's cycle watchdog, kills a mutant. A build error or a wall-clock
time-out does not. A survivor listed in ``dv/mutants/equivalent.tsv`` is
run through ``dv/mutants/prove.sh``, which asks eqy to prove the mutated unit
equivalent to the design, and counts as caught only if the proof succeeds.
``dv/mutants/waived.tsv`` lists the survivors that are waived, with the
reason. ``dv/mutants/known_survivors.tsv`` lists the survivors that still
need a test or a finished proof. They are reported but do not fail the run,
and the README lists them among the known issues.
