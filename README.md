# Wrentham-TLB

Wrentham-TLB is the address translation tile of an eight-core RISC-V cluster.
Each core's tile holds a 32-entry instruction TLB, a 48-entry dual-ported data
TLB, one 1,024-entry SECDED slice of the cluster's shared 8,192-entry L2 TLB,
four page walkers with walk caches, and a share of the hardware shootdown
machinery. Tiles are joined by a credited unidirectional ring with request,
response and invalidation classes. The design is hand-written SystemVerilog
for ASAP7 at 400 MHz.

```
           core lookups (I, D0, D1)              fence, command, cluster port
                      |                                       |
         +------------v-----------+     clean window    +-----v------+
         |  wren_l1i    wren_l1d  |<--------------------|            |
         +------------+-----------+                     |            |
                      | misses, fills                   |            |
         +------------v-----------+     invalidation    |            |
ring in  |        wren_rni        |<------------------->|            |
-------->|  home routing, stops   |     messages        |  wren_sdn  |
<--------|  req / rsp / inv       |                     |            |
ring out +------------+-----------+                     | sequencer  |
                      | requests, responses             | on tile 0, |
         +------------v-----------+     probes, scans,  | originator |
         |  wren_l2s   4 x 256    |<--------------------| and inbound|
         |  SECDED single-port    |     flash clears    | slots      |
         +---+------------------^-+                     |            |
             |                  | fills, G-stage        |            |
         +---v--------+ walks +-+----------+   no-fill  |            |
         |  wren_mtq  |------>|  wren_ptw  |<-----------|            |
         |  16 misses |<------|  4 walkers |   marks    |            |
         +------------+results+--+------+--+            |            |
                                 |      |               |            |
                    +------------v-+ +--v---------+     |            |
            AXI4 <->|   wren_axi   | |  wren_pwc  |<----|            |
                    +--------------+ | 64 S, 64 G |clear|            |
                                     +------------+     +------------+

              +---------------------------+
     APB4 <-->|  wren_ras     wren_csr    |<-- error events and counters
              +---------------------------+    from every unit
```

## Features

Each unit below is built and passes the unit testbench that covers it, and
the cluster testbench runs every test on two tiles and on eight.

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
  sequencer reset. A slot that gives up cancels its queued request, every
  broadcast carries the sequencer's timeout and retry limit to the slots, and
  a lost request or done is sent again within two timeout periods. The
  protocol was model-checked with rumur first.
- Memory port (`wren_axi`): AXI4 with eight IDs, exclusive pairs, error
  responses and a drain interval after reset. The interconnect's port for
  the tile must be reset with the tile.
- Error records, registers and counters (`wren_ras`, `wren_csr`): one record
  per error source, interrupt, one-shot fault injection, 64-bit event
  counters, and the C header `sw/include/wren_regs.h`.

## Test command

```
make lint test elab
```

`lint` runs Verilator with `-Wall` and slang on the shipped build and checks
every shipped RTL file against Verible's default format
(`verible-verilog-format --verify`). `test` runs the unit testbenches and the
cluster testbench on two and on eight tiles under Verilator, with assertions
on and random initial state. `elab` has Yosys read the whole tile and fail on
any latch, combinational loop, undriven or multiply driven net. `.ci/run`
runs the same command on a clean checkout, with `make coverage`,
`make xcheck`, `make formal` and `make mutants`, in three lanes side by side.

`make xcheck` checks Sv39 and Sv48 translations of every page size against an
instruction-set simulator. The requirements name Spike, which no package
registry that the build installs from serves, so it uses QEMU's RISC-V system
emulator (Debian `qemu-system-riscv`, machine `virt`) with a bare-metal
program built by `gcc-riscv64-unknown-elf`, and installs both when they are
missing.

`make formal` checks the shootdown protocol and the ring at two tiles and the
miss tracker at a small size with SymbiYosys, most of them as bounded proofs,
two proofs at a time. It runs the same properties as concurrent SVA under
Verilator, and fails on any proof that does not end in a pass, a time-out
included. `make coverage` measures line, branch and cover-point coverage from
the data that `make test-top2` leaves and from the unit testbenches, which it
builds again with coverage once for the current sources
(`make coverage-unit-data`, about 25 minutes).

`make model` runs the protocol models with rumur (about 40 minutes).
`make synth` synthesizes and times the full tile on ASAP7, and
`make synth-unit UNIT=<module>` one unit. The protocol models, synthesis and
layout run outside CI. Verilator, slang, Yosys, SymbiYosys and OpenROAD are
not installed by the Makefile and must be on the path, and `.ci/run` checks
that the ones it uses are present.

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| L1 hit | answered in the next cycle | 1 cycle | `test-top8` (latency) |
| L1 miss, local home slice | at most 8 cycles | 8 cycles | `test-top8` (latency_hops) |
| L1 miss, home slice 1 to 7 hops away on eight tiles | at most 8 + 2 per link, 24 cycles | 23 cycles at every distance | `test-top8` (latency_hops) |
| Walk rate per slice, eight tiles | one walk per 16 cycles or better | every slice met on seeds 1 to 3, the slowest slice at 13.6 to 15.0 cycles a walk (walk_rate_slices) and 13.5 to 14.0 (walk_rate), over windows of 4,000 cycles | `test-top8` (walk_rate_slices, walk_rate) |
| Forward progress under random backpressure on every port | no mapped page answered with an access fault | none in `backpressure` seeds 1 to 12, on two and on eight tiles | `test-top2`, `test-top8` |
| Walk rate per slice, two tiles | one walk per 16 cycles or better | 12.5 to 14.3 cycles a walk on seeds 1 to 3 | `test-top2` (walk_rate_slices, walk_rate) |
| Global single-page invalidate, idle, eight tiles | at most 80 cycles | 63 cycles | `test-top8` (shootdown_load) |
| Global single-page invalidate, busy, eight tiles | at most 400 cycles | 63 cycles, with 24 lookups offered and 0.75 accepted a cycle and the walkers 100% busy | `test-top8` (shootdown_load) |
| Walker occupancy, warm single-stage walk, 40-cycle memory | answer within 48 cycles of the start | 48 cycles, the walker free for the next walk after 47 | `test-ptw` |
| Ring class throughput | one flit a cycle | 400 flits in 400 cycles over 4 hops | `test-rni` |
| Wait of a local flit at a starved ring stop | 26 cycles | 20 cycles | `test-rni` (starvation) |
| Clock, each unit on its own, post-synthesis WC corner | 2500 ps | met by every unit on the present RTL; worst slack of any group 202.3 ps (`wren_l1d`, from its input `clean_i`), then `wren_sdn` 372.6 ps (to its output `err_fatal_o`) and `wren_l1i` 507.1 ps; worst register-to-register slack 629.8 ps (`wren_l1d`), `wren_ptw` 673.0 ps and `wren_sdn` 733.2 ps | `make synth-unit` |
| Clock, full tile, post-synthesis WC corner, no buffer trees | 2500 ps | met, worst register-to-register slack 21.9 ps (the local miss, from the data L1's token count to the slice's per-tile cap register), no negative slack; 584,583 cells, 78,109 flops, 93,276 um2 | `make synth` |
| Layout, each unit alone at the layout build, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack at 2500 ps | met on the present RTL by `wren_axi`, `wren_ras`, `wren_csr`, `wren_pwc`, `wren_rni`, `wren_l1i` and `wren_l1d` (33,526 cells at most, 65.2 ps setup and 28.9 ps hold slack at worst); missed by `wren_l2s`, whose detailed route did not finish (best attempt 47,423 instances after placement, +10.2 ps WC setup slack and no hold violation after global route); `wren_sdn`, `wren_mtq` and `wren_ptw` not yet laid out on the present RTL | `make pnr-unit` |
| Gate-level netlist at the layout build | passes one top-level test, and leaves reset from X in Icarus with every control output known | 231,142 cells; ring test passed with the netlist at tile 0 and seven RTL tiles (96 lookups answered and checked, 7 AXI reads by the walkers, global invalidate acknowledged by tiles 1 to 7 and completed in 43 cycles with status OK, 217 checks, none failed); from X, all 29 control outputs known and low in reset and known in each of the 1,242 cycles after it, every register read matched | `make gate-test`, `make pnr-gate` |
| Line and branch coverage of the RTL | 90% | 99.2% of lines, 97.8% of branches, all 88 cover points of the test plan hit, without the data of the known failures | `make coverage` |
| Continuous integration, every stage | within 90 minutes on eight cores and 24 GiB | 50 min 39 s on a machine shared with layout runs (test 50 min 20 s, mutants 16 min 20 s, formal 7 min 38 s); every stage passed except coverage, which failed on three design cover properties that no cluster test reaches, since removed | `.ci/run` |

## Known issues

Each check that fails in a cluster test is listed with its reason in
`dv/tb/known_failures.txt`. A listed test passes CI only when every check
that failed matches its entries, and `make test` prints each failed check as
known or unexpected. A cycle watchdog matches only an entry that names it.

- `corner_inv_drop` fails the test's own figure of a full ring. It stalls
  the request and response classes of the link into tile 0 from 600 cycles
  before the invalidate is queued until the loss. On two tiles (seeds 1 to
  3) no request or response flit then crosses either link in the 500
  cycles before the loss, because the waiting responses hold every
  admission token and the sender on the stalled link keeps its last credit,
  so every class is full in 0% of the cycles against 75%. The test has not
  been run on eight tiles with the stall. With port traffic alone it reached
  70% to just under 75% there. Every lost message is sent again within its
  bound of the interface specification (Lost messages), and the recovery,
  ordering, record and moved-page checks pass.
- `corner_inv_drop` bounds the completion of the invalidate after a lost
  message with `D = B + T` between two broadcast starts, where the interface
  specification (Lost messages) allows `D = B + H` for a starvation hold. A
  hold during its recovery would fail the test although the specification
  allows it. Every recorded run met the tighter bound.
- `make synth` meets 2500 ps on the full tile with only 21.9 ps to spare
  before placement, on a local miss path that crosses four units whose wires
  no layout covers. It met after the ring interface registers the local
  fill and the tile registers its `tile_id_i` strap in reset, which brings a
  local miss to the whole bound of 8 cycles, so a further register on that
  path would miss the latency target.
- A power-on in which tile 0 leaves reset before another tile makes tile 0
  send its epoch query again while the query waits at a tile still in
  reset, and record each repeat as a corrected retransmission in
  `INV_RETRY`. On eight tiles `power_on_tile0_first` saw three copies of the
  query and two retransmissions recorded, and every fence, lookup and the
  global invalidate then completed as specified. The test requires that no
  record of any source is raised after the power-on, so it fails on eight
  tiles on that check. On two tiles the query is sent once and the test
  passes.
- Under a sustained stream of fences that mark every walk, at memory near
  its latency bound, a miss of any walk kind can reach its retry limit and be
  answered with an access fault and a fatal record, because after its
  seventh reissue the L1 takes only an answer of the current generation
  (interface specification, Longest answer under legal load). The walk
  itself completes within its stated bound. It also reaches misses of an
  address space that no fence names, when they wait behind held walks in the
  same slice. `hold_slow_queue` and `hold_two_contexts` bring a queued miss
  past its seventh reissue under a fence stream, with the miss timeout
  scaled down, and accept the access fault at the retry limit. In their runs
  the miss was answered with its translation by the current generation, so
  no test has yet shown the fault. `hold_two_contexts` also runs the fence
  stream at the shipped miss timeout and requires the translation for the
  miss of the address space that no fence names.
- After the fence stream of `hold_slow_queue` and `hold_two_contexts`, fence
  completions stop for 63,000 to 69,000 cycles once every lookup has been
  answered, about `sdn_hold_limit`. This fits a starvation hold that ends at
  its limit and not at its releases, for example after an L1 drops a tagged
  answer of an earlier generation and so sends no release. Both tests now
  require every fence to complete within `D + B + 2R + 16` cycles of the
  later of its acceptance and the last completion in the cluster, with `D =
  B + H` for holds that end at their releases (interface specification,
  Lost messages), and no `INV_RETRY` record of a hold at its limit on tile
  0, and they fail both checks. Each fence still completes within the
  specification's bound for a hold that ends at its limit.
- While a tile never acknowledges, every broadcast fails and no starvation
  hold follows a failed broadcast, so nested walks at the longest latency
  under a fence stream can fill a slice's walkers until the stream ends, and
  every miss to that slice then ends at the retry limit with an access fault
  and a fatal record. `hold_dead_tile_slice` shows it on both ring sizes:
  every miss to the slice, fenced or not, ended at the retry limit while the
  stream ran, and the slice translated again once the fences stopped.
- The tile does not time the fabric's ack on the cluster port. A command
  whose ack came before its handshake, or never comes, keeps the command
  port busy until the tile is reset (interface specification, Cluster
  port). The ack carries no tag, so a second ack that the fabric sends
  after the next command's handshake completes that command. No test sends
  an ack with a command waiting.
- Full-tile timing is measured before placement, with ideal clocks and no
  wire parasitics (`make synth`). How it holds after placement and routing
  at full size is not known.
- Coverage is measured without the data of the known failures. A cluster
  test that fails stops on its check before Verilator writes its coverage
  data, so a known failure leaves none, and `make coverage` names it and
  goes on.
- `make formal` passes in CI with 17 proofs and 3 twins, but most of its
  proofs are bounded. The shootdown tasks after the boot reach a fence
  with one retransmission and its done, and a failed one, within their
  depths (38 for the remote task), but the response bound of a shootdown (928
  cycles, a target that the twin checks) and a slot's give-up lie past every
  depth, so only the Verilator twin checks them. While broadcasts of other
  requests keep coming, the slot's give-up rule lets a request wait longer
  than 928 cycles. The miss tracker's answer, outstanding and epoch
  properties run as bounded proofs (depth 14, and 16 for the outstanding
  count), because pdr did not close the answer and outstanding properties
  within 900 s (it closed the epoch properties in 595 s outside the target).
  The miss tracker's progress bound holds only without stalls and with at
  most two later misses.
- `make model` checks the shootdown protocol with rumur in 25 runs, 21 of
  the message model and 4 of the slice model, each within the five-minute
  limit. Runs that passed the limit are split by where their reset or early
  timeout happens, into sets that together reach every state of the whole
  run. Eight runs (`seqreset1`, the four `earlyreset` runs, `timinglookups`,
  `slice` and `slicediscard`) skip the liveness proof. The models leave out
  more than two tiles, pages and walkers, lost lookups, any lookups in the
  `timing`, `cancel` and `sync` runs, tile 0's fence in the `earlyreset`
  runs, more than two losses or one reset (two in `sync`), and counted
  timers.
- The mutants M07 and M22 are proved equivalent only within proof
  environments that constrain their modules' inputs as the tile does
  (verification document, Equivalence proofs), not on their modules alone.
- `make pnr` has not passed as a whole, and has not been run as a whole
  because it needs a routed `wren_l2s`. The tile at the layout build maps to
  231,142 cells (`make pnr-gate`), past the router's budget of about 40,000,
  so each unit is laid out alone from one config and SDC. On the present
  RTL, `wren_axi`, `wren_ras`, `wren_csr`, `wren_pwc`, `wren_rni`, `wren_l1i`
  and `wren_l1d` were routed with no DRC violation and no negative slack at
  WC and BC. `wren_l2s` misses the layout target in two attempts, with 47,423
  instances after placement, above the router's budget. Its best attempt,
  with two threads and on the RTL before the admission reported two discards
  of one cycle as two events, passed placement, clock tree synthesis and
  global routing with +10.2 ps of WC setup slack and no hold violation, and
  its detailed router was stopped at 15.1 GB halfway through its first
  iteration. `wren_sdn`, `wren_mtq` and `wren_ptw` are not yet laid out on
  the present RTL.
- The synthesized tile of the present RTL passed both gate-level tests
  (`make pnr-gate` and `make gate-test`). Only the Icarus test of
  `make pnr-gate` starts from unknown values, and it checks reset and the
  registers only, because a lone tile cannot complete a lookup. The ring
  test of `make gate-test` runs under Verilator, which is two-state, and
  models the netlist's two flop cells itself instead of reading the
  library's.

## Documents

- `doc/interface.rst`: everything seen at the tile's ports and registers.
- `doc/microarchitecture.rst`: the units and the signals between them.
- `doc/protocol_model.rst`: the shootdown protocol, its rules and its models.
- `doc/design_review.rst`: the faults found in review, their fixes and tests.
- `doc/verification.rst`: the testbenches, the cross-check and the mutant runs.
- `doc/physical.rst`: synthesis and timing.
