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
       epoch holds and reservations
   * - ``test-ptw``
     - ``dv/ptw``
     - walks of every page size and fault case against a reference walk,
       A/D updates with failed exclusive writes, bus errors, no-fill marking
   * - ``test-pwc``
     - ``dv/pwc``
     - walk cache lookups, fills, parity and invalidation against a model
   * - ``test-axi``
     - ``dv/axi``
     - ID pool, exclusive pairs, backpressure, errors, the drain interval and
       a reset between a write's address and data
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
       transaction-level reference model

A cluster test that fails on the design as it stands is listed, with its
reason, in ``dv/tb/known_failures.txt``. It still runs and prints its result,
but does not fail ``make test``. The README's known-issues list names the
same tests.

Protocol models
---------------

``make model`` checks the shootdown protocol with rumur. It runs outside
``make test`` and is described in the protocol model document.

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
