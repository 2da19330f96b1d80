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

Each unit below is built and passes its own testbench, and the cluster
testbench runs every test on two tiles and on eight.

- L1 TLBs (`wren_l1i`, `wren_l1d`): fully associative, 32 and 48 entries,
  4 KiB, 64 KiB NAPOT, 2 MiB, 1 GiB and 512 GiB pages, one lookup a cycle on
  the instruction side and two on the data side, hits answered in the next
  cycle, per-entry parity and permission results beside each match line,
  miss buffers with merge, epochs, generations, and a timeout that runs from
  acceptance, so every lookup is answered within the response bound. A miss
  that follows another of the same page keeps its own retries, and takes the
  page over when the leading miss reaches the retry limit.
- Ring interface (`wren_rni`): home routing by hash, three credited classes
  with 6-flit input buffers, parity checked at the buffer write, link-ready
  credit recovery, injection only with two downstream credits and a
  starvation hold that bounds the wait of a local flit, and ring outputs that
  change only at a clock edge, also at reset. A miss enters the ring only
  with an admission token for its home slice, so every request is taken at
  its home on arrival and a busy slice never blocks the ring.
- L2 slice and miss tracker (`wren_l2s`, `wren_mtq`): 4 ways by 256 sets on
  single-port RAMs with SECDED correction and write-back, probes, scans and
  flash clears, an admission queue with a per-tile cap, 16 miss entries with
  merge, oldest-first dispatch and epoch hold, and every merged requester
  answered from one walk result.
- Walkers and walk caches (`wren_ptw`, `wren_pwc`): four concurrent walkers,
  Sv39, Sv48, Sv39x4 and Sv48x4 with nested walks, Svnapot, Svpbmt, hardware
  A/D update by exclusive pairs, no-fill marking with restart after the
  marking epoch and the starvation hold, a faulting walk's leaf and a mark
  for faults that every access meets, 64 + 64 parity-protected non-leaf
  entries that keep the global bit.
- Shootdown engine (`wren_sdn`): fence, command and cluster ports with a
  failed status in both directions, originator and inbound slots with a
  retry limit, the sequencer on tile 0 with retransmission, failure
  reporting, 16-bit epochs, sync after a tile reset and recovery after a
  sequencer reset. The protocol was model-checked with rumur first.
- Memory port (`wren_axi`): AXI4 with eight IDs, exclusive pairs, error
  responses, a drain interval after reset, and an interconnect port that is
  reset with the tile.
- Error records, registers and counters (`wren_ras`, `wren_csr`): one record
  per error source, interrupt, one-shot fault injection, 64-bit event
  counters, and the C header `sw/include/wren_regs.h`.

## Test command

```
make lint test elab
```

`lint` runs Verilator with `-Wall` and slang on the shipped build and checks
every shipped RTL file against Verible's default format
(`verible-verilog-format --verify`), `test` runs
the unit testbenches and the cluster testbench on two and on eight tiles
under Verilator with assertions on and random initial state, and `elab` has
Yosys read the whole tile and fail on any latch, combinational loop, undriven
or multiply driven net. `.ci/run` runs the same command on a clean checkout,
with `make coverage`, `make xcheck`, `make formal` and `make mutants`, in three
lanes side by side.

`make xcheck` checks Sv39 and Sv48 translations of every page size against an
instruction-set simulator. The requirements name Spike, which no package
registry reachable here serves, so it uses QEMU's RISC-V system emulator
(Debian `qemu-system-riscv`, machine `virt`) with a bare-metal program built
by `gcc-riscv64-unknown-elf`, and installs both when they are missing.
`make model` runs the protocol models with rumur (about 40 minutes).
`make formal` proves the shootdown protocol and the ring at two tiles and the
miss tracker at a small size with SymbiYosys, two proofs at a time, and runs the
same properties as concurrent SVA under Verilator. It fails on any proof that
does not end in a pass, a time-out included. `make coverage` measures
line, branch and cover-point coverage from the data that `make test-top2`
leaves and from the unit testbenches, which it builds again with coverage
once for the current sources (`make coverage-unit-data`, about 25 minutes). `make synth` synthesizes and times
the full tile on ASAP7, and `make synth-unit UNIT=<module>` one unit. The
protocol models and synthesis run outside CI. The Verilator, slang, Yosys,
SymbiYosys and OpenROAD tools are those of the machine image; `.ci/run` checks
that the ones it uses are present.

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| L1 hit | answered in the next cycle | 1 cycle | `test-top8` (latency) |
| L1 miss, local home slice | at most 8 cycles | 7 cycles | `test-top8` (latency_hops) |
| L1 miss, home slice 1 to 7 hops away on eight tiles | at most 8 + 2 per link, 24 cycles | 23 cycles at every distance | `test-top8` (latency_hops) |
| Walk rate per slice, eight tiles | one walk per 16 cycles or better | 13.1 to 16.3 cycles a walk, slice 1 misses (walk_rate_slices); 13.7 to 15.2 (walk_rate) | `test-top8` (walk_rate_slices, walk_rate) |
| Forward progress under random backpressure on every port | no mapped page answered with an access fault | none in `backpressure` seeds 1 to 12, on two and on eight tiles | `test-top2`, `test-top8` |
| Walk rate per slice, two tiles | one walk per 16 cycles or better | 13.5 and 12.9 cycles a walk | `test-top2` (walk_rate_slices) |
| Global single-page invalidate, idle, eight tiles | at most 80 cycles | 63 cycles | `test-top8` (shootdown_load) |
| Global single-page invalidate, busy, eight tiles | at most 400 cycles | 63 cycles, with 24 lookups offered and 0.75 accepted a cycle and the walkers 100% busy | `test-top8` (shootdown_load) |
| Walker occupancy, warm single-stage walk, 40-cycle memory | answer within 48 cycles of the start | 48 cycles, the walker free for the next walk after 47 | `test-ptw` |
| Ring class throughput | one flit a cycle | 400 flits in 400 cycles over 4 hops | `test-rni` |
| Wait of a local flit at a starved ring stop | 26 cycles | 20 cycles | `test-rni` (starvation) |
| Clock, each unit on its own, post-synthesis WC corner | 2500 ps | every unit met; worst register-to-register slack 293.5 ps (`wren_ptw`, from the check response through the answer arbitration to the next walk's start), `wren_mtq` not run again since its dispatch bypass | `make synth-unit` |
| Clock, full tile, post-synthesis WC corner, no buffer trees | 2500 ps | met, worst register-to-register slack 389 ps, no negative slack; 515,419 cells, 70,945 flops, 84,123 um2 | `make synth` |
| Layout, each unit alone at the layout build, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack at 2500 ps | met by `wren_axi`, `wren_ras`, `wren_csr`, `wren_mtq`, `wren_pwc` and `wren_sdn` (21,482 cells at most, 172 ps setup and 35 ps hold slack at worst); `wren_ptw`, `wren_rni` and `wren_pwc` with its registered ports started but not finished, `wren_l1i`, `wren_l1d` and `wren_l2s` not started | `make pnr-unit` |
| Gate-level netlist at the layout build | passes one top-level test, and leaves reset from X in Icarus with every control output known | ring test passed with the netlist at tile 0 and seven RTL tiles (96 lookups, 217 checks, none failed, global invalidate acknowledged by tiles 1 to 7); from X, all 29 control outputs known and low in reset and known in each of the 1,242 cycles checked | `make gate-test`, `make pnr-gate` |
| Line and branch coverage of the RTL | 90% | 98.9% of lines, 98.2% of branches, 88 of 88 cover points, without the data of the known failure `corner_inv_drop` | `make coverage` |
| Continuous integration, every stage | within 90 minutes on eight cores and 24 GiB | 47 min 6 s | `.ci/run` |

## Known issues

The cluster tests that fail are listed with their reasons in
`dv/tb/known_failures.txt`. They run in `make test` and print KNOWN-FAIL
without failing it.

- Walk rate on eight tiles: `walk_rate` meets one walk per 16 cycles (worst
  slice 15.2), but in `walk_rate_slices` slice 1 completes one walk per 16.3
  cycles, with the other slices between 13.1 and 15.2. The walker is not what
  limits that slice. Its walkers are busy in 77% of the cycles, and a walker
  is free while a walk waits in only 113 of the 4,000 cycles, so too few walks
  reach the slice. Three attempts have been made at this target: the ring's
  admission tokens, so that no request waits on the ring, then the shorter
  walker and the dispatch bypass. Two tiles meet the target.
- `corner_inv_drop` misses its 75% full-ring figure. It loads the ring by
  traffic at the ports alone, with every shootdown slot kept busy. On eight
  tiles the request and response classes of every link are full in 75 to 79%
  of the cycles while a lost request or done is recovered, and in 71 to 81%
  while a lost acknowledgement is. On two tiles they are full in 70 to 72%.
  With each tile's 8 tokens for the other slice, that is a token held about
  11 cycles a miss, where 75% needs at most 10.7. While a lost broadcast is
  recovered, the tile that lost it holds the other tiles' newer-epoch
  requests until it cleans the repeat, so their tokens let at most
  `(num_tiles - 1) * T` requests to it onto the ring in the whole recovery.
  The links to and from that tile were then full in 1 to 2% of the cycles on
  two tiles, and every link in 22 to 58% on eight, where the misses waiting
  for those tokens fill the L1 miss entries. On two tiles that part of the
  figure cannot be met under the specified rules. Its recovery and ordering
  checks pass.
- A tile held in reset stops the ring, so a broadcast in progress cannot
  go on, and nothing restarts the window of a slot waiting on another tile.
  After five windows (61,440 cycles at the shipped values) such a fence ends
  with the failed status and a fatal record naming tile 0, and its queued
  repeat is broadcast after its answer once the tile is back (design review
  row 45). The fence is answered with the failed status, so no wrong
  translation is returned, and the interface specification does not yet
  state the longest reset that a shootdown survives.
- `SDN_CTRL` is reset with its tile, so after a tile is reset alone its slots
  size their windows from the reset values while the sequencer times
  broadcasts with tile 0's. If software has raised the timeout on tile 0, a
  fence from the reset tile can give up before the sequencer's repeat
  completes it (design review row 46). Software must write the same
  `SDN_CTRL` to a tile after its reset as to the others.
- Full-tile timing is met before placement, with ideal clocks and no wire
  parasitics (`make synth`). Whether it holds after placement and routing at
  full size is not known.
- Coverage is measured without the data of `corner_inv_drop`. A cluster
  test that fails stops on its check before Verilator writes its coverage
  data, so the known failure leaves none, and `make coverage` names it and
  goes on. The MTQ's takeover of a merge slot by a reissue is not reached
  (6 points), because admission now discards a reissue whose earlier
  generation is still inside its home.
- `make formal` passes in CI: 17 proofs and 3 twins in 20 min 32 s. Most of
  its proofs are bounded. The shootdown tasks after the boot reach a fence
  with one retransmission and its done, and a failed one, within their depth
  of 26, but the response bound of a shootdown (928 cycles) and a slot's
  give-up lie past every depth, so only the Verilator twin checks them. The
  miss tracker's answer and epoch properties run as bounded proofs (depths 14
  and 16) because pdr did not close the answer properties within 900 s (it
  closed the epoch properties in 595 s outside the target). The miss
  tracker's progress bound holds only without stalls and with at most two
  later misses.
- The protocol model run with both an early timeout and a sequencer reset
  (`earlyreset` in `make model`) has a fence from tile 1 only. With tile 0's
  fence as well it ran past the models' five-minute limit without an error.
- Mutant M07 is waived as equivalent, with its reason in
  `dv/mutants/waived.tsv`, and has no proof. M24, also listed there, is now
  killed by `test-sdn`. M18, M22, M26, M29 and M33 are proved equivalent on
  their own modules in seconds each. In CI, `make mutants` took 35 min 34 s
  and ended with 29 passed and 0 failed (24 killed, 5 proved, 1 waived).
- `make pnr` has not passed as a whole. The tile at the layout build maps to
  218,613 cells (`make pnr-gate`), so it lays out each unit alone from one
  config and SDC.
  `wren_axi`, `wren_ras`, `wren_csr`, `wren_mtq`, `wren_sdn` and `wren_pwc`
  (before its ports were registered) were routed with no DRC violation and no
  negative slack at WC and BC. The layouts of `wren_ptw` (of the walker
  before it was shortened), `wren_rni` and `wren_pwc` with its registered
  ports were started but have no routed result (the state each reached is in
  the physical design document). `wren_l1i`, `wren_l1d` and `wren_l2s` have
  not been started (23,806 to 34,059 cells each after synthesis at the layout
  build).
- The synthesized tile is tested at gate level in two ways, and both passed
  when last run, which was before the shorter walker, the sync fix and the
  L1 reissue on a stale fill were added to the RTL.
  `make pnr-gate` runs it alone in Icarus from unknown state and checks reset
  and the registers only, because a lone tile cannot complete a lookup.
  `make gate-test` runs it under Verilator at tile 0 of an eight-tile ring
  whose other seven tiles are RTL (the netlist is built for eight tiles):
  96 lookups that miss, walk and then hit, checked against the test's page
  tables, a global invalidate from its command port acknowledged by every
  tile, and register reads. Verilator is two-state, so only the Icarus test
  starts from unknown values, and the ring test models the two flop cells of
  the netlist itself instead of reading the library's, whose tables took
  Verilator past 6.6 GB. Its build takes about 43 minutes (22.5 minutes and
  4.64 GB to verilate, 21 minutes to compile) at a load of about 24.

## Documents

- `doc/interface.rst`: everything seen at the tile's ports and registers.
- `doc/microarchitecture.rst`: the units and the signals between them.
- `doc/protocol_model.rst`: the shootdown protocol, its rules and its models.
- `doc/design_review.rst`: the faults found in review, their fixes and tests.
- `doc/verification.rst`: the testbenches, the cross-check and the mutant runs.
- `doc/physical.rst`: synthesis and timing.
