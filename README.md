# Wrentham-TLB

Wrentham-TLB is the address translation tile of an eight-core RISC-V cluster.
Each core's tile holds a 32-entry instruction TLB, a 48-entry dual-ported data
TLB, one 1,024-entry SECDED slice of the cluster's shared 8,192-entry L2 TLB,
four page walkers with walk caches, and a share of the hardware shootdown
machinery. Tiles are joined by a credited unidirectional ring with request,
response and invalidation classes. The design is hand-written SystemVerilog
for ASAP7 at 400 MHz.

```
              core lookups (I, D0, D1)        fence / command     cluster port
                     |                               |                 |
          +----------v-----------+           +-------v-----------------v--+
          |  wren_l1i  wren_l1d  |<--clean---|          wren_sdn          |
          +----------+-----------+           +--+------+------+-------+---+
                     | misses / fills            |      |      |       |
          +----------v-----------+    probes,    |      |      |       |
 ring in  |       wren_rni       |<---scans------+      |      |       |
 -------->|  home routing, stops |   epoch              |      |       |
 <--------|  req / rsp / inv     |---------------+      |      |       |
 ring out +----------+-----------+               |      |      |       |
                     | local and ring requests   |      |      |       |
          +----------v-----------+     +---------v--+   |      |       |
          |  wren_l2s  4 x 256   |<--->|  wren_mtq  |   |      |       |
          |  SECDED single-port  |     |  16 misses |   |      |       |
          +----------^-----------+     +-----+------+   |      |       |
                     | fills, G-stage        | walks    |      |       |
          +----------+-----------+     +-----v------+   |      |       |
          |       wren_pwc       |<--->|  wren_ptw  |<--+      |       |
          |  64 S + 64 G entries |     | 4 walkers  |          |       |
          +----------------------+     +-----+------+          |       |
                                             |                 |       |
                                       +-----v------+   +------v-------v-+
                                AXI4 <-|  wren_axi  |   | wren_ras       |
                                       +------------+   | wren_csr  APB4 |
                                                        +----------------+
```

## Features

Each unit below is built and passes its own testbench. The cluster testbench
drives every tile port. On two tiles 26 of its 32 tests pass, and the others
are known issues.

- L1 TLBs (`wren_l1i`, `wren_l1d`): fully associative, 32 and 48 entries,
  4 KiB, 64 KiB NAPOT, 2 MiB, 1 GiB and 512 GiB pages, one lookup a cycle on
  the instruction side and two on the data side, hits answered in the next
  cycle, per-entry parity and permission results beside each match line,
  miss buffers with merge, epochs, generations, timeouts and retries.
- Ring interface (`wren_rni`): home routing by hash, three credited classes
  with 6-flit input buffers, parity checked at the buffer write, link-ready
  credit recovery, and injection only with two downstream credits.
- L2 slice and miss tracker (`wren_l2s`, `wren_mtq`): 4 ways by 256 sets on
  single-port RAMs with SECDED correction and write-back, probes, scans and
  flash clears, 16 miss entries with reservations, merge and epoch hold.
- Walkers and walk caches (`wren_ptw`, `wren_pwc`): four concurrent walkers,
  Sv39, Sv48, Sv39x4 and Sv48x4 with nested walks, Svnapot, Svpbmt, hardware
  A/D update by exclusive pairs, no-fill marking with restart and the
  starvation hold, 64 + 64 parity-protected non-leaf entries.
- Shootdown engine (`wren_sdn`): fence, command and cluster ports, originator
  and inbound slots, the sequencer on tile 0 with retransmission, failure
  reporting, 16-bit epochs, sync after a tile reset and recovery after a
  sequencer reset. The protocol was model-checked with rumur first.
- Memory port (`wren_axi`): AXI4 with eight IDs, exclusive pairs, error
  responses, a drain interval after reset and a write channel that finishes
  a half-accepted write across a reset.
- Error records, registers and counters (`wren_ras`, `wren_csr`): one record
  per error source, interrupt, one-shot fault injection, 64-bit event
  counters, and the C header `sw/include/wren_regs.h`.

## Test command

```
make lint test elab
```

`lint` runs Verilator with `-Wall` and slang on the shipped build, `test` runs
the unit and cluster testbenches under Verilator with assertions on and random
initial state, and `elab` has Yosys read the whole tile and fail on any latch,
combinational loop, undriven or multiply driven net. `.ci/run` runs the same
command on a clean checkout and then `make mutants`. `make model` runs the
protocol models with rumur, and `make synth-unit UNIT=<module>` synthesizes
and times one unit on ASAP7. The Verilator, slang, Yosys and OpenROAD tools
are those of the machine image; `.ci/run` checks that they are present.

## Measured results

Figures from the cluster testbench were taken on two tiles.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| L1 hit | answered in the next cycle | 1 cycle | `test-top2` (latency) |
| L1 miss, local home slice | at most 8 cycles | 7 cycles | `test-top2` (latency) |
| L1 miss, remote home slice | at most 8 + 2 per link (12 on two tiles) | 11 cycles | `test-top2` (latency) |
| Walk rate per slice | one walk per 16 cycles or better | one per 14.5 cycles, worst slice | `test-top2` (walk_rate) |
| Global single-page invalidate, idle | at most 80 cycles across eight tiles | 33 cycles across two tiles, eight not measured | `test-top2`, `test-top8` (shootdown_time) |
| Global single-page invalidate, busy | at most 400 cycles across eight tiles | 33 cycles across two tiles, eight not measured | `test-top2`, `test-top8` (shootdown_time) |
| Walker occupancy, warm single-stage walk, 40-cycle memory | budget of 52 cycles | 49 cycles | `test-ptw` |
| Ring class throughput | one flit a cycle | 400 flits in 400 cycles over 4 hops | `test-rni` |
| Clock, each unit but `wren_sdn` and `wren_pwc`, post-synthesis WC corner | 2500 ps | worst register-to-register slack 1010 ps (`wren_mtq`) | `make synth-unit` |

## Known issues

The cluster tests that fail are listed with their reasons in
`dv/tb/known_failures.txt`. They run in `make test` and print KNOWN-FAIL
without failing it. On two tiles, 26 of the 32 cluster tests pass.

- Cluster tests on eight tiles have never completed on the design: the one
  build attempted ran out of memory on a loaded machine.
- The shootdown time targets apply across eight tiles and are not measured
  there.
- An instruction lookup was answered with a page fault where the page tables
  give a translation (`random_sv39` seed 1).
- Instruction lookups under response backpressure got no response within the
  bound (`backpressure`).
- A lookup after a reset of tile 0 returned a translation that a completed
  fence had invalidated (`sequencer_reset`).
- After a reset of one tile, a lookup got another address space's
  translation from its home slice's walk (`tile_reset`).
- The reference model expects a PBMTE change to take effect at once, while
  the specification lets a cached translation stand until a fence (`faults`).
- An injected walk-cache parity fault was never recorded at the tile level
  (`inject`).
- An L1 miss that the ring interface keeps refusing has no timeout until it
  is issued, so the response bound depends on the miss being taken.
- The L1 unit test `recall` fails on seed 10, which `make test` does not run.
- Mutant M21 survives its test, which needs a check of the walker's
  `implicit_access` on every answer. Mutants M18, M22 and M29 count as caught
  only when their equivalence proof finishes within its time limit
  (`dv/mutants/known_survivors.tsv`).
- Not built: `make pnr`, the `coverage` and `formal` targets, the software
  cross-check against an instruction-set simulator, and full-tile
  `make synth`. `wren_sdn` and `wren_pwc` have not been synthesized.
- The starvation hold can be overtaken: the hold's release and the starved
  walk's response travel on different ring classes.
- After a sequencer reset, a tile that does not answer the epoch query within
  the retries can be flushed with an epoch it already holds.
- An inbound invalidate is acknowledged to the fabric even when its local
  shootdown failed. Only the fatal record reports it.
- A slot repeats its request until a done arrives, so fences hang if tile 0
  cannot be reached.
- The sequencer's timer starts when a broadcast is loaded, not when it is
  sent, so a stalled ring can cause early repeats.
- A walk marked no-fill restarts at once, not after the tile epoch reaches the
  epoch of the invalidation that marked it, which the protocol model's rule 9
  asks for to guarantee progress under the hold.
- After any no-fill mark, new walks bypass the walk caches and the slice's
  G-stage entries until the tile epoch advances.
- A walk-cache hit loses the global bit of the levels it skips, so such
  translations are cached as non-global.
- The ring stop has no synchronizer on its neighbours' link-ready and credit
  inputs, whose asynchronous reset can change them mid-cycle.
- A stop whose downstream buffer stays within one slot of full keeps passing
  through and can hold off its own injection while that lasts.
- The L1 multiple-match path cannot be reached by legal traffic and is not
  tested.
- At power-on `rst_ni` must stay low for 1,026 cycles, because the AXI write
  channel's reset hold starts from unknown state.
- A tile reset withdraws a raised AXI read address without its handshake.

## Documents

- `doc/interface.rst`: everything seen at the tile's ports and registers.
- `doc/microarchitecture.rst`: the units and the signals between them.
- `doc/protocol_model.rst`: the shootdown protocol, its rules and its models.
- `doc/design_review.rst`: the faults found in review, their fixes and tests.
- `doc/verification.rst`: the testbenches and the mutant runs.
- `doc/physical.rst`: synthesis and timing.
