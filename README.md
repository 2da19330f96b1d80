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
  merge, oldest-first dispatch with a reserve register for misses that were
  not given back, epoch hold, and every merged requester answered from one
  walk result.
- Walkers and walk caches (`wren_ptw`, `wren_pwc`): four concurrent walkers,
  the highest of them a reserve walker that gives a walk marked by a fence
  back to the miss tracker, so that walks of a fenced address space never
  take every walker,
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
  a lost request or done is sent again within two timeout periods. Every
  tagged answer that reaches an L1 releases the starvation hold, and a
  repeat of the epoch query is recorded only when a copy or a reply was
  lost. The cluster port's outbound invalidate carries a tag that the
  fabric's ack must return, and a command whose ack does not come within
  `FABRIC_CTRL.TIMEOUT` completes with the failed status and a fatal record.
  The protocol was model-checked with rumur first.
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
`make xcheck`, `make formal` and `make mutants`, in four lanes side by side,
with `make test` split into `test-top8`, `test-top2` and `test-units` and the
job counts of each lane scaled to the cores that `nproc` reports. No test is
moved out of `make test`.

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
| Walk rate per slice, eight tiles | one walk per 16 cycles or better | every slice met on seeds 1 to 3, the slowest slice at 13.9 to 15.0 cycles a walk (walk_rate_slices) and 13.5 to 14.0 (walk_rate), over windows of 4,000 cycles | `test-top8` (walk_rate_slices, walk_rate) |
| Forward progress under random backpressure on every port | no mapped page answered with an access fault | none in `backpressure` seeds 1 to 12, on two and on eight tiles | `test-top2`, `test-top8` |
| Walk rate per slice, two tiles | one walk per 16 cycles or better | 12.5 to 14.3 cycles a walk on seeds 1 to 3 | `test-top2` (walk_rate_slices, walk_rate) |
| Global single-page invalidate, idle, eight tiles | at most 80 cycles | 63 cycles | `test-top8` (shootdown_load) |
| Global single-page invalidate, busy, eight tiles | at most 400 cycles | 63 cycles, with 24 lookups offered and 0.75 accepted a cycle and the walkers 100% busy | `test-top8` (shootdown_load) |
| Walker occupancy, warm single-stage walk, R valid 40 cycles after the AR handshake at the tile's AXI port | answer within 48 cycles of the start | `WALK_CYCLES` rises by 49 for each of 32 walks made one at a time. The AR handshake comes 12 cycles after the lookup handshake, R valid 40 cycles later and the answer 10 cycles after that (62 cycles in all). For 256 walks back to back on the four walkers of one slice it rises by 49.0 a walk, each of the four AXI IDs in use is issued every 49.0 cycles, and the lookups, queued on every tile, are answered 62 to 781 cycles (mean 370) after their handshake on two tiles and 62 to 2,411 (mean 1,189) on eight. Seed 57, the same occupancy on both ring sizes | `test-top2` (walker_occupancy) |
| Ring class throughput | one flit a cycle | 400 flits in 400 cycles over 4 hops | `test-rni` |
| Wait of a local flit at a starved ring stop | 26 cycles | 20 cycles | `test-rni` (starvation) |
| Clock, each unit on its own, post-synthesis WC corner | 2500 ps | met on the present RTL by `wren_axi` (1,916.9 ps register to register, 1,524.7 ps at its ports), `wren_l2s` (1,183.1 ps, 718.8 ps), `wren_ptw` (674.4 ps, 514.6 ps) and `wren_csr` (1,725.9 ps, 1,348.0 ps); met by `wren_sdn` (680.7 ps, 368.2 ps), `wren_l1d` (217.6 ps register to register, 32.3 ps from its input `fill_i`), and `wren_l1i`, `wren_rni`, `wren_mtq`, `wren_pwc` and `wren_ras` (629.8 ps at worst) on earlier versions of their RTL, and not synthesized alone since | `make synth-unit` |
| Clock, full tile, post-synthesis WC corner, no buffer trees | 2500 ps | met at commit 779e87a, before the last change to the L1 miss buffer, with 113.1 ps register to register (60 levels, from the data L1 miss entries' registered timeout through the retry-limit picks to the count of retry events), 473.2 ps from the inputs, 728.4 ps to the outputs, no negative slack; 611,586 cells, 79,357 flops, 96,054 um2. The check of the paths that leave a unit and enter it again did not run to its end at that commit; at 6d82224 every such path had 593.5 ps or more | `make synth` |
| Layout, each unit alone at the layout build, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack at 2500 ps | under the present port constraints, on the present RTL but for `wren_l1d`, laid out at commit 6d82224 and changed since, and `wren_rni`, laid out at that commit and changed since in its assertions only: met by `wren_axi` (3,550 cells, 1,273.4 ps WC setup, 11.5 ps BC hold), `wren_ras` (9,380 cells, 1,265.0 ps, 17.1 ps), `wren_csr` (10,453 cells, 797.0 ps, 18.6 ps), `wren_pwc` (23,546 cells, 543.4 ps, 15.8 ps), `wren_ptw` (22,903 cells, 321.4 ps, 12.8 ps), `wren_mtq` (27,699 cells, 168.9 ps, 12.8 ps), `wren_sdn` (30,363 cells, 104.4 ps, 12.2 ps), `wren_rni` (40,918 cells, 151.9 ps, 2.8 ps), `wren_l1i` (31,028 cells, 53.2 ps, 14.7 ps) and `wren_l1d` (38,729 cells, 23.7 ps, 17.2 ps); missed by `wren_l2s`, whose detailed route did not finish (best attempt 47,423 instances after placement, +10.2 ps WC setup slack and no hold violation after global route) | `make pnr-unit` |
| Gate-level netlist at the layout build | passes one top-level test, and leaves reset from X in Icarus with every control output known | at commit 04528e0, whose tile RTL has changed since in `wren_l1i`, `wren_l1d`, `wren_rni` and `wren_sdn`: 243,116 cells; ring test passed with the netlist at tile 0 and seven RTL tiles (96 lookups answered and checked, global invalidate completed in 43 cycles with status OK, 217 checks, none failed); from X, all 29 control outputs known and low in reset and known in each of the 1,242 cycles after it | `make gate-test`, `make pnr-gate` |
| Line and branch coverage of the RTL | 90% | 99.0% of lines, 97.3% of branches, all 88 cover points of the test plan hit, without the data of the known failures | `make coverage` |
| Continuous integration, every stage | within 60 minutes on eight cores and 24 GiB, within 120 minutes on two cores | 56 min 51 s for the eight-tile stage on a clean clone on eight cores, with a full-tile synthesis and a unit layout beside it (test-top2 19 min 35 s, mutants 13 min 0 s, unit coverage data 11 min 14 s, test-units 8 min 28 s, formal 5 min 33 s); every stage passed, the cluster stages with only the listed checks failing; the run's own summary line was not recorded, so the figure is the eight-tile stage's log from start to end; not measured on two cores, where it is estimated at 150 to 170 minutes | `.ci/run` |

## Known issues

Each check that fails in a cluster test is listed with its reason in
`dv/tb/known_failures.txt`. A listed test passes CI only when every check
that failed matches its entries, and `make test` prints each failed check as
known or unexpected. A cycle watchdog matches only an entry that names it.

- `corner_inv_drop` fails on eight tiles only the test's own figure of a
  full ring. Traffic at the ports alone keeps the request or response class
  of some links full in only 70% to just under 75% of the 500 cycles before
  the loss, against 75%, although the tokens would allow every cycle, and on
  seed 3 the window before the lost acknowledgement reached only 57 to 62%
  on the response class. A link model that withheld the credit returns of
  one link emptied the ring instead on two tiles, because the waiting
  responses held every admission token, so it was not adopted. Every lost
  message is sent again within its bound of the interface specification
  (Lost messages) on both ring sizes, and the recovery, ordering, record and
  moved-page checks pass.
- `corner_inv_drop` bounds the completion of the invalidate after a lost
  message with `D = B + T` between two broadcast starts, where the interface
  specification (Lost messages) allows `D = B + H` for a starvation hold. A
  hold during its recovery would fail the test although the specification
  allows it. Every recorded run met the tighter bound.
- Under a sustained stream of fences that mark every walk, beyond the legal
  fence rate and at memory near its latency bound, a miss of the fenced
  address space can reach its retry limit and be answered with an access
  fault and a fatal record, because its home discards every reissue while
  the first request is inside, and a walk that the stream restarts may not
  answer that request within the retry limit (interface specification,
  Longest answer under legal load). Every starvation hold ends at its
  releases, so the fence stream of `hold_slow_queue` and `hold_two_contexts`
  runs without long pauses in which the queued walks could finish, and at
  their scaled miss timeouts of 1,000 and 3,000 cycles some misses of the
  fenced address space end at their retry limit. On the RTL before the L1
  miss entries' window of unanswered generations, 13 and 12 misses ended so
  on two tiles, and on eight tiles also a miss of the unfenced address
  space, whose reserve walker bound lies far above the scaled retry limit.
  With the window, 7 and 2 misses ended so on two tiles (seeds 24 and 25).
  On the earlier RTL some of these access faults came 1,000 to 3,000 cycles
  after the tests' bound, which they count from acceptance while the miss
  timer stands still during the wait for an admission token. This is not
  yet analysed. Both tests are listed on those checks. Their fence
  completion and hold record checks pass on both ring sizes. Misses of an
  address space that no fence names are translated: the reserve walker of
  each slice gives back every walk that a fence marks, and
  `hold_two_contexts` at the shipped miss timeout requires the translation
  of such a miss.
- While a tile never acknowledges, every broadcast fails and no starvation
  hold follows a failed broadcast, so nested walks of the fenced address
  space do not complete until the stream ends, and their misses end at the
  retry limit with an access fault and a fatal record. The reserve walker
  gives such a walk back at the first broadcast that marks it, so misses of
  other address spaces to that slice are still walked
  (`hold_dead_tile_slice`).
- A miss of an address space that no fence names is outside the reserve
  walker's bound when it must be walked again behind another requester of
  its entry, or when its walk or those ahead of it set A or D bits, so under
  a fence stream of another address space it can still end at its retry
  limit. No test makes this happen.
- With Verilator's `-fno-inline-funcs-eager`, which cuts the testbenches'
  C++ by 38 %, the random stimulus of a fixed seed changes, and
  `hold_tile_reset` seed 26 on two tiles then failed a translation check
  after the tile reset (tile 1 port D1, PPN `1b084dfc` seen against
  `3628a5a3` expected), on the earlier RTL.
  The builds do not use the option. Whether the failure is one of the
  design or of the test is not yet analysed.
- Runs of the two-tile cluster tests at seeds that CI does not use (every
  test at seeds 101 to 104, and the random, hold, corner, shootdown and
  fence tests at 105 to 120, 784 runs at commit 6d82224) failed in the ways below beyond the listed checks, and
  in one way that is mended (two retry events of one cycle counted as one).
  Each failure repeated on a second run.
  These seeds are not in CI.
- `hold_tile_reset` seeds 102, 105 and 120 fail the check of the first
  lookup after a tile reset in a hold. The core model keeps a lookup of the
  background traffic valid through the reset, and the tile takes it in its
  first ready cycle, ahead of the test's own lookup, and answers it with
  its page's only frame, which the reference model accepts. The check
  expects the test's own lookup, so the fault is the test's.
- `inv_unused_fields` seed 103 checks the invalidation flits of the first
  cycle, before the ring outputs go low at the first rising edge of the
  power-on reset, and reports their power-on values as flits with used
  fields. The fault is the test's.
- The held queue checks of `hold_slow_queue` (seeds 104 and 120) and
  `hold_two_contexts` (seed 108) fail on two tiles as the listed eight-tile
  entry does, with answers 944 to 2,953 cycles after the test's bound. The
  forward progress check fails as listed at every seed of `hold_slow_queue`
  from 101 to 120 and at 12 of those 20 seeds of `hold_two_contexts`.
- `.ci/run` does not compile the tile once for all tiles. Verilator writes
  each tile instance's logic apart, so the eight-tile testbench holds eight
  copies of the tile's code, and its hierarchical build, which would compile
  one, does not allow the references into the tile that the probe tests and
  the cover points make.
- A reset of tile 0 while copies of its earlier epoch query still wait on
  the ring behind a tile in reset can record up to `SDN_CTRL.RETRIES` query
  repeats in `INV_RETRY` and `RETRANSMIT` that follow no loss. A lost reply
  that a later copy's reply hides within the guard (2 x `num_tiles` + 32
  cycles) after a stall of more than one timeout is not recorded. No test
  makes either happen.
- A late ack on the cluster port can still complete a later command if it
  arrives 2^24 or more cycles after its own handshake and the tile has
  taken no new epoch in between. With `FABRIC_CTRL.TIMEOUT` at 0 the timer
  is off, and a command without its ack keeps the command port busy until a
  reset. A fabric timeout that finds an earlier one still waiting for a free
  cycle of the fatal record is counted with it. No test makes a fabric
  timeout meet another fatal event (interface specification, Cluster port).
- An answered L1 miss entry whose probes stay unanswered, or whose requests
  outnumber the eight generations of the requester field, is freed by the
  next epoch that its tile adopts, and its next miss takes only answers
  issued at that epoch or later. Epochs compare modulo 2^16, so a request
  that stays inside its home while 32,768 or more broadcasts pass could
  have its answer taken by a later miss of the entry. Under legal load a
  request is answered within 358,400 cycles, in which at most two
  broadcasts are allowed. No test makes this happen.
- An L1 miss entry freed by a broadcast while its probe is still walked at
  its home sends its next miss behind that probe if the miss has the same
  home, and the new miss's requests are discarded until the probe is
  answered. At register values whose retry limit is below two home service
  times (TIMEOUT 30,000 with RETRIES 15, say) the new miss can end at its
  retry limit under legal load. No test makes this happen.
- Each L1 has one miss output register, so while the ring refuses a miss
  for a remote home, a miss of the same L1 for the tile's own slice waits
  behind it and can end with an access fault at its retry limit although
  its home is healthy. No test makes this happen.
- An answered L1 miss entry whose later requests may still be answered
  sends its request to its home again as a probe, and once more if an
  earlier request is answered after it, which the home walks when it misses
  in the slice. It happens only after a reissue, so at the
  shipped miss timeout only for misses whose home takes longer than 65,535
  cycles. A probe that the home still walks one miss timeout after it left
  no longer holds a token, so a miss of the same tile that takes the token
  can be discarded at the home and recorded in `UNEXPECTED`, as the
  interface specification (Admission) allows. Probes unanswered after
  `max(TIMEOUT, 4096)` cycles cost a broadcast.
- `make synth` checks only the paths that enter a unit and leave it again.
  The tile's own cells (the reset synchronizer, the `tile_id_i` register and
  the error merges) count as no unit, so a path from one unit through them
  into another counts as one crossing. Full-tile timing is measured before
  placement, with ideal clocks and no wire parasitics. How it holds after
  placement and routing at full size is not known.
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
  243,116 cells (`make pnr-gate`), past the router's
  budget of about 40,000, so each unit is laid out alone from one config and
  SDC. The SDC's minimum port delays are those that a neighbour delivers, so
  that the two sides of each boundary cover its hold window (physical design
  document, Constraints). Under them `wren_axi`, `wren_ras`, `wren_csr`,
  `wren_pwc`, `wren_ptw`, `wren_mtq`, `wren_sdn`, `wren_rni`, `wren_l1i` and
  `wren_l1d` were routed with no DRC violation and no negative slack at WC
  and BC, `wren_l1d` and `wren_rni` at commit 6d82224 and the others on
  the present RTL. `wren_l1d` has changed since and is to be laid out
  again, and `wren_rni` has changed in its assertions only. `wren_rni`
  needs 14,576 hold buffers under
  them. `wren_l2s` misses the layout
  target in two attempts, with 47,423 instances after placement, above the
  router's budget. Its best attempt, with two threads and on an older RTL,
  passed placement, clock tree synthesis and global routing with +10.2 ps of
  WC setup slack and no hold violation, and its detailed router was stopped
  at 15.1 GB halfway through its first iteration.
- Only the Icarus test of `make pnr-gate` starts from unknown values, and it
  checks reset and the registers only, because a lone tile cannot complete a
  lookup. The ring test of `make gate-test` runs under Verilator, which is
  two-state, and models the netlist's two flop cells itself instead of
  reading the library's.

## Documents

- `doc/interface.rst`: everything seen at the tile's ports and registers.
- `doc/microarchitecture.rst`: the units and the signals between them.
- `doc/protocol_model.rst`: the shootdown protocol, its rules and its models.
- `doc/design_review.rst`: the faults found in review, their fixes and tests.
- `doc/verification.rst`: the testbenches, the cross-check and the mutant runs.
- `doc/physical.rst`: synthesis and timing.
