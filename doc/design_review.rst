Design review
=============

The architecture was reviewed for faults before design work began, by working
concrete cases through it: operations that meet on the same state, full
queues, errors and resets in mid-operation, and the latency and rate budgets.
A second review of the plan added the cases at the end of the table, and the
review of end-to-end admission added rows 37 to 42, and the review of the
slot's restarting window added rows 43 to 46. Working that review's open
points through the slots added rows 47 and 48, and row 49 was found by the
slice model. Row 50 and the review of the cancel, the carried timing and the
slots' repeats (rows 51 to 56) changed the shootdown protocol, and rows 45 and
46 now give the fix that is in the design. Row 57 was found by a cluster test
with slow memory, the review of its fix added rows 58 to 65, and the
review of the fix as built added rows 66 to 69. The review of the cluster
port's stray acknowledgements and of the error record's merge added rows 70
to 76, and row 77 was seen in a cluster test. The fixes of
rows 68, 70 to 72 and 77, of the recording of epoch query repeats and of the
local miss's timing, with their review, added rows 78 to 96. The late answer
of a miss answered at its retry limit (row 97) and the review of its fix
added rows 97 to 102. Faults of the miss window's drain seen at the tile's
ports (rows 103 to 106) and the review of their fix added rows 103 to 112,
the review of its second probe rows 113 to 117, and the review of the
withdrawal of refused requests (row 110) rows 118 to 123.
Each row
gives the failing case, its severity, the fix now in the design, and the test
or run that covers it. A cluster test named here that fails on the design as
it stands is listed, with its reason, in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A lookup reads the slice just before a probe clears its page, but the
       slice epoch has already advanced, so the stale hit carries the new
       epoch and an already cleaned L1 installs it.
     - Critical
     - The tile epoch is the last epoch whose cleaning completed and
       advances at the acknowledgement. Held requests are released then,
       and an L1 also drops fills older than the entry's issue epoch.
     - ``test-l2s`` (epoch_clean), ``test-sdn`` (case
       epoch_at_cleaning_start), ``make model`` (slice), cluster test
       ``dr_clean_race``
   * - 2
     - A finished walk's queued L2 fill is written after the probe for its
       page has found nothing and the tile has acknowledged.
     - Critical
     - Cleaning marks no-fill every matching walk and every matching queued
       L2 or PWC fill before the probe enters the pipeline.
     - ``test-ptw`` (marking), ``test-sdn`` (case fill_after_probe),
       ``make model`` (slice), cluster test ``dr_walk_race``
   * - 3
     - A load walk sets only A, and a later store hits the L2 entry with D
       clear and is answered without a walk. A load merged behind a store
       walk gets the store's page fault.
     - Critical
     - Requests carry the access type. A store that hits a D-clear entry is a
       miss whose fill overwrites that way, a store merges only with a walk
       that sets D, and each merged requester is checked on its own access
       or dispatched again.
     - ``test-l2s`` (store_dirty), ``test-l1d`` (D-clear store), cluster
       test ``dr_store_dirty``
   * - 4
     - Two clusters each hold a global invalidate in their one originator
       slot, waiting for the fabric, and each receives the other's
       invalidate at a busy tile.
     - Critical
     - An inbound slot that never waits on anything outbound, the
       originator slot freed at the local done with the fabric
       acknowledgement tracked apart, and a sequencer queue of one request
       per slot per tile.
     - ``test-sdn`` (crossing invalidates), ``make model`` (inbound),
       cluster test ``dr_crossing``
   * - 5
     - Three lookups issue while one MTQ entry is free and all three miss,
       so two are lost and end as access faults.
     - Critical
     - A lookup reserves an MTQ entry at issue and returns it on a hit or a
       merge.
     - ``test-l2s`` (reservation), cluster test ``dr_mtq_full``
   * - 6
     - After a tile reset the alternating sequence bit matches the
       sequencer's stored done, so the first fence completes without a
       broadcast.
     - Critical
     - No duplicate detection at the sequencer, 4-bit request numbers in
       dones, a sync request after reset, and every done dropped until the
       sync's done arrives.
     - ``test-sdn`` (reset tests, case sync_number_reuse), ``make model``
       (``reset0``, ``reset1``, ``sync``), cluster test ``dr_fence_after_reset``
   * - 7
     - A tile reset to epoch 0 holds requests stamped 300 forever, and after
       a sequencer reset epochs restart and compare wrongly.
     - Critical
     - An epoch-valid bit, a sync request after a tile reset, and an epoch
       query followed by a full-flush broadcast after a sequencer reset.
     - ``test-sdn`` (sequencer reset, case recovery_epoch_collision),
       ``make model`` (``seqreset0`` to ``seqreset2``), cluster tests
       ``dr_epoch_reset`` and ``sequencer_reset``
   * - 8
     - The receiver's buffer holds flits of a sender that was reset alone,
       whose credit returns are lost or counted twice.
     - Critical
     - Link-ready in both directions, credit returns withheld while the
       neighbour is down, exactly the free slots returned when it comes up,
       and the sender's count starting at zero.
     - ``test-rni`` (neighbor_reset), cluster test ``dr_credit_reset``
   * - 9
     - A read from before a reset returns after a timed drain interval, on
       an ID that a new walk reuses, and fills the L2 with old data.
     - Critical
     - The specification bounds the memory's response latency, the drain
       interval is sized from it, and the memory model checks the bound.
     - ``test-axi`` (drain), cluster test ``dr_stale_read`` with the
       memory model's latency-bound check
   * - 10
     - Response injection and a separate ejection stage put a remote hit at
       23 to 24 cycles against 24.
     - Major
     - A miss is written straight into the ring output register, the slice
       takes ring requests from the input buffer head and builds remote
       responses into the output register.
     - ``test-rni`` (latency), cluster test ``latency``
   * - 11
     - Compare, a 48-to-1 select, parity over the selected entry and the
       permission checks in series do not fit 2.5 ns.
     - Critical
     - Each entry's parity and permission results are worked out beside its
       match line and selected with the same one-hot vector.
     - ``test-l1d`` (hit answered in the next cycle), cluster test
       ``latency``. The clock itself is checked by ``make synth``
   * - 12
     - Parity over a 265-bit request flit, route, arbitration and select in
       one cycle leave no margin.
     - Major
     - Parity is checked at the input buffer write and kept as one bad bit
       per slot, and the slice's admission is a registered count.
     - ``test-rni`` (parity), cluster test ``inject``
   * - 13
     - With registered ports on both sides the credit loop is five cycles,
       so 4-flit buffers limit a link to 0.8 flits a cycle.
     - Minor
     - 6-flit input buffers.
     - ``test-rni`` (throughput)
   * - 14
     - About 48,000 flops and 130,000 cells take hours to route.
     - Minor
     - The layout build is 243,116 cells, so each unit is laid out alone at
       that build from one config and SDC, and synthesis times the full
       size.
     - ``make pnr`` unit by unit (the physical design document, Layout
       results, gives the state of each unit), ``make pnr-gate`` and
       ``make gate-test``
   * - 15
     - A walker is busy about 53 cycles, so the walk-rate budget holds only
       with A and D preset and one address space.
     - Minor
     - The measurement presets A and D and uses one address space.
     - ``test-ptw`` (walker busy cycles), cluster tests ``walk_rate`` and
       ``walk_rate_slices`` on seeds 1 to 3. With the admission tokens and a
       16-entry data miss buffer every slice meets the target (the README's
       measured results give the figures). Eight entries left the slices
       short of misses on eight tiles (16.3 cycles a walk in one slice).
   * - 16
     - A 2 MiB VS page mapped by 4 KiB G-stage pages leaves 4 KiB combined
       entries. A fence by the address of one of them leaves the others in
       the L1 and in other slice sets.
     - Critical
     - Entries record the VS-stage leaf size. The L1 matches address fences
       at that size, and the slice flags an entry large when either size is
       over 4 KiB, so the probe clears it.
     - ``test-l1d`` (fence_vs_size)
   * - 17
     - Every input buffer of a class fills with pass-through and injected
       flits bound seven hops away, and no head flit can move.
     - Critical
     - Local injection needs two downstream credits and pass-through one, so
       every class keeps a free slot.
     - ``test-rni`` (full_ring, which deadlocks without the rule)
   * - 18
     - A miss allocated while its tile is cleaning, before the tile epoch
       advances, accepts a stale response stamped with the old epoch from a
       slice whose copy of the broadcast was lost.
     - Critical
     - From the start of L1 cleaning to the acknowledgement, every miss of
       matching context, existing or new, takes the broadcast's epoch as its
       latest matching invalidation.
     - ``test-l1d`` (miss_in_window), ``make model`` (every message-model
       run)
   * - 19
     - A steady stream of fences in one address space marks a walk no-fill
       during every read, so it never completes.
     - Major
     - After a set number of restarts the walker raises a hold, and the
       tile's acknowledgement asks the sequencer to hold the next broadcast.
       The MTQ tags every answer of the held walk, including those of
       requesters merged behind it, and the home tile reports how many it
       tagged. Each L1 that takes a tagged answer sends a release, and the
       sequencer holds the next broadcast until the releases add up to the
       count, so no answer is overtaken.
     - ``test-ptw`` (restart hold), ``test-sdn`` (hold test, cases
       fence_stream_starves_walk, release_after_delivery and
       merged_answer_overtaken), ``test-l2s`` (merge behind a held walk),
       ``make model`` (hold, holdmerge), cluster tests ``hold_race`` and
       ``hold_merged``
   * - 20
     - A response to a miss from before a tile reset arrives after the reset,
       passes the generation and epoch checks of a new miss in the same
       entry, and installs the wrong page.
     - Critical
     - Lookups are accepted only after the sync's done, responses echo the
       request's issue epoch, and a response whose echo differs is dropped.
     - ``test-l1d`` (fill_across_reset), ``make model`` (``reset0``,
       ``reset1``)
   * - 21
     - A tile reset between an accepted write address and its data beat
       leaves the memory pairing the next write's data with the old address.
     - Critical
     - The interconnect's slave port for a tile is reset with the tile by
       the same ``rst_ni``, so both ends forget a half-accepted write and no
       flop of the tile depends on its power-on value.
     - ``test-axi`` (reset_between_aw_and_w, reset_between_w_and_aw,
       reset_with_ar_raised), the memory model's reset check in every
       cluster test
   * - 22
     - A ring stop whose downstream buffer stays within one slot of full
       passes through every cycle, and its own flit, which needs two
       credits, never leaves.
     - Major
     - After 16 cycles of waiting the stop holds pass-through while its
       downstream stop keeps returning credits, so the local flit leaves
       within a bound and the two-credit rule is kept.
     - ``test-rni`` (starvation)
   * - 23
     - A neighbour's asynchronous reset changes its flit valids, credit
       returns and link-ready between clock edges, and this tile samples them
       without a synchronizer.
     - Major
     - Every ring output that reaches another tile is a flop whose reset is
       synchronized on both edges, so it changes only at a clock edge.
     - ``test-rni`` (reset_between_edges)
   * - 24
     - Tile 0 cannot be reached, and a slot repeats its request forever, so
       the fence or command never completes.
     - Critical
     - Each slot gives up after the retry limit and completes with failed
       status and a fatal record naming the sequencer.
     - ``test-sdn`` (slot_gives_up), cluster test ``sdn_no_sequencer``
   * - 25
     - An inbound invalidate whose local shootdown failed is acknowledged to
       the fabric as a success, and a failure the fabric reports is lost.
     - Major
     - The cluster port's acknowledgements carry a failed status in both
       directions.
     - ``test-sdn`` (fabric_reports_failure), cluster tests
       ``sdn_fabric_fail`` and ``sdn_silent_tile``
   * - 26
     - After a sequencer reset, a tile that does not answer the epoch query
       is flushed with an epoch it already holds, takes the flush as a
       duplicate and keeps stale entries.
     - Critical
     - The recovery flush's epoch is 257 past the highest epoch that the
       query collected, 256 past the next one, which is newer than any epoch
       a tile can hold within the specification's in-flight bound.
     - ``test-sdn`` (silent_tile_in_recovery, own_epoch_lost_in_reset),
       ``make model``, cluster test ``sdn_query_silent``
   * - 27
     - The sequencer's retransmission timer starts when a broadcast is
       loaded, so a stalled ring causes early repeats.
     - Minor
     - The timer starts when the broadcast is accepted onto the ring.
     - ``test-sdn`` (stalled_ring_repeat)
   * - 28
     - A walk marked no-fill restarts at once, before the tile epoch reaches
       the marking invalidation, and is marked again by the same cleaning.
     - Major
     - A marked walk keeps the marking epoch and restarts from the root once
       the tile epoch has reached it.
     - ``test-ptw`` (restart waits for the marking epoch)
   * - 29
     - A walk that starts from a cached non-leaf level loses the global bit
       of the levels it skips, so a global translation is cached as
       non-global and survives a fence by ASID that it should not survive.
     - Major
     - Walk cache entries keep the accumulated global bit and return it on a
       hit.
     - ``test-ptw`` (global bit through the walk cache)
   * - 30
     - An L1 miss that the ring interface keeps refusing has no timeout until
       it is issued, so its answer can come after the response bound.
     - Major
     - The miss timeout runs from acceptance in every waiting state.
     - ``test-l1d`` (ring_refuses)
   * - 31
     - A store whose ADUE enable is set merges in the L1 behind a miss of the
       same page with ADUE clear, and gets that miss's page fault.
     - Critical
     - L1 misses merge only under equal walk enables, as the MTQ already
       required.
     - ``test-l1d`` (enables)
   * - 32
     - A walk under load takes longer than the miss timeout, and its fill,
       arriving after the reissue, is dropped for its old generation, so the
       lookup ends in an access fault at the retry limit.
     - Major
     - A fill of an earlier generation of the same miss is taken when its
       epochs show it is still valid.
     - ``test-l1d`` (late_fill), cluster test ``backpressure``
   * - 33
     - A lookup merges behind a walk of the same page for another requester,
       and that walk faults for the other requester's needs. The MTQ walks
       the page again for each remaining requester, one redo at a time, and
       each redo waits behind the whole dispatch queue. With the MTQ full and
       the ring refusing reissues, the lookup reaches the miss retry limit
       and ends in an access fault.
     - Major
     - The walker returns the faulting leaf (``leaf_valid``) and marks a
       fault that every access meets (``fault_shared``), and the MTQ answers
       each merged requester from the result, walking it again only for an
       update or a translation the walk did not reach. A reissue of a merged
       miss is not admitted while its earlier generation is inside (row 39).
       Dispatch is oldest first, so a redo or reissue waits for at most the other 15
       entries, and the miss timeout and retry limit now exceed the longest
       answer under legal load.
     - ``test-ptw`` (other accesses judged against every result),
       ``test-l2s`` (merged requesters answered from one walk result,
       dispatch wait), cluster test ``backpressure``
   * - 34
     - Merged stores that each fail their check against a shared walk result
       are dispatched again ahead of first walks, and an endless stream of
       them could keep a merged load of the same entry waiting.
     - Minor
     - An entry queued again for a redo takes no new merges, so its merged
       requesters are answered within one walk each, and dispatch is oldest
       first, so the redo waits for at most the other 15 entries.
     - ``test-l2s`` (dispatch wait of every miss)
   * - 35
     - The sequencer runs one broadcast at a time and each tile has one
       originator and one inbound slot, so traffic at the ports cannot fill
       the invalidation class of a link, and the corner case of a lost
       invalidation recovered while the ring is full cannot be built from the
       ports.
     - Minor
     - None in the RTL. The test loads the ring from the ports alone and
       asserts its own figure of a full ring only where the design's rules
       allow it (verification document, A full ring).
     - cluster test ``corner_inv_drop`` (listed as a known failure)
   * - 36
     - A lookup merges in the L1 behind a miss that later reaches the retry
       limit, and is answered with that miss's access fault although its own
       timeout, counted from its later acceptance, has retries left.
     - Major
     - A follower keeps its own retries. When its leader fails, a follower
       that has not reached its own limit takes over the page and is issued
       again, and the other followers follow it.
     - ``test-l1d`` and ``test-l1i`` (follower_takeover), ``test-l1d``
       (follower_own_miss)
   * - 37
     - A request at the head of a stop's request buffer waits for an MTQ
       reservation at its home and holds every request behind it, those for
       other tiles included. On eight tiles under random walks the slice
       downstream of a busy one completes one walk per 16.6 cycles against
       16.
     - Major
     - Admission is end to end. A tile sends a request only with a token for
       its home, and every home ejects each request on arrival into an
       admission queue that holds every token of the other tiles.
     - ``test-rni`` (busy_home, last_token), ``test-l2s`` (reservation,
       epoch_invalid), cluster tests ``walk_rate`` and ``walk_rate_slices``
       with each slice's admission waits printed
   * - 38
     - A miss issued by the direct path from the lookup stage took no token,
       and a pending-load term in the ring interface counted a token that the
       ledger also counted, so a home could be over-subscribed or starved.
     - Major
     - One ledger. An entry takes its token in the cycle it is selected, by
       the direct path or by arbitration, and the registered count includes
       that cycle's selection, with no pending term.
     - ``test-l1d`` (tokens), the ledger and cap assertions in every unit and
       cluster test
   * - 39
     - The home counted messages per requester tile, so a slow walk's
       reissue counted twice and requests were dropped on a healthy cluster.
     - Major
     - The home keeps one inside bit per requester miss-buffer entry. A
       reissue whose entry is inside is not admitted and makes no record,
       and the L1 takes the earlier generation's answer.
     - ``test-l2s`` (shared_result, the reissue of a merged miss)
   * - 40
     - With the MTQ reservation demoted to an assertion, local reissues whose
       earlier generations were still inside took more entries than the MTQ
       holds.
     - Critical
     - The reservation still gates the slice taking the head of the local
       and the admission queue. The head may wait, because both queues hold
       every token and MTQ entries free without the ring.
     - ``test-l2s`` (reservation, over_cap)
   * - 41
     - A cap of two tokens serialises one core's misses to one home, and the
       wait for a token ran the miss timeout, so misses that wait reached
       the retry limit with no fault anywhere.
     - Major
     - A miss's timeout stands still only while it waits for a token that
       its home has none left to offer. The interface specification states the response bound with the token wait and the
       legal load under which no miss reaches the retry limit.
     - ``test-l1d`` (tokens, six misses to one home with one token)
   * - 42
     - The remote latency budget had no margin left if the admission queue
       added a register stage to the remote path.
     - Minor
     - The admission queue replaces the ring request skid register and keeps
       its bypass, so a request that finds it empty while the lookup slot is
       free goes straight to arbitration.
     - cluster test ``latency_hops`` on eight tiles
   * - 43
     - Tile 3 never acknowledges, and a fence from tile 2 is queued behind a
       request whose broadcast fails and the catch-up broadcast that follows
       it. The two last ``2 × (sdn_retries + 1)`` timeout periods before the
       fence's own broadcast starts, which outlasts the slot's fixed wait for
       its done and its repeats. The slot gives up with ``StatusFailed`` and
       a fatal record naming tile 0 while the sequencer is working, and the
       fence is still broadcast after its answer.
     - Major
     - A slot waits for a window of ``2 × (sdn_retries + 2)`` timeout
       periods, which starts again each time its tile takes the first copy
       of a broadcast, at most ``4 × num_tiles + 2`` times for each send.
       Row 50 replaced this window with the slot rules now in the design.
     - ``test-sdn`` (case queued_behind_failure), ``NoBroadcastAfterAnswer``
       in the shootdown twin
   * - 44
     - Tile 5 never acknowledges, and tile 3 is reset alone. The broadcast of
       tile 3's sync fails at tile 5, so its done carries ``StatusFailed``
       and tile 3 sends a new sync, whose broadcast fails the same way. The
       sync never completes, so tile 3's lookup, fence, command and
       cluster-in ports stay not ready for as long as tile 5 is silent, and
       the sequencer raises two fatal events for every sync instead of two
       in all.
     - Critical
     - A sync completes on its done whatever the status once the tile has
       adopted, or is adopting, a broadcast. A failed status then names
       other tiles, and the sequencer's fatal record already reports them.
       The sync costs two fatal events, its broadcast's and the catch-up's.
     - ``test-sdn`` (case sync_beside_silent_tile: ports ready within 2,000
       cycles, exactly four fatal records at tile 0 for a failed fence and
       the sync), ``SyncEndsAtAdoptedDone`` in ``wren_sdn_slots``
   * - 45
     - Tile 1 is held in reset while a fence from tile 0 is being broadcast.
       Tile 0 cannot send to tile 1, so the sequencer's flit waits in the
       ring output with the timer at zero and no broadcast starts. Nothing
       restarts the slot's window, so after five windows (61,440 cycles at
       the shipped values, about 154 µs at 400 MHz) the fence ends with
       ``StatusFailed`` and a fatal record naming tile 0, whose sequencer is
       in the same tile. When tile 1 leaves reset, the fence's repeat, still
       queued, is broadcast after its answer. Fences of other tiles whose
       requests reach tile 0 fail and are broadcast late the same way.
     - Major
     - A slot that gives up sends ``InvCancel`` with the request's number. The
       sequencer drops a queued request of that number, and a cancel of the
       broadcast in progress ends it as failed with no done (row 56). The
       interface specification states the longest tile reset after which a
       waiting shootdown and a waiting miss still complete.
     - ``test-sdn`` (cancel_after_give_up, cancelled_copy_at_output),
       ``make model`` (``cancel``, which fails with ``RULE_CANCEL`` false),
       cluster test ``row45_reset_giveup``, and for the same lone reset
       ``reset_stale_responses`` (stale responses dropped after it) and
       ``reset_first_accesses`` (an access at each port in its first cycle)
   * - 46
     - Software sets ``SDN_CTRL.TIMEOUT`` to 65,535 on every tile, and tile 3
       is then reset alone, so its timeout returns to 1,024. A fence from
       tile 3 is broadcast and one acknowledgement is lost. The sequencer
       would repeat after 65,535 cycles, but tile 3's window is 12,288
       cycles and no other broadcast starts, so the slot repeats four times
       and gives up after 61,440 cycles with ``StatusFailed`` and a fatal
       record naming tile 0. The sequencer's repeat then completes the
       shootdown, its done is dropped, and the queued repeat of the fence is
       broadcast after its answer. The window is sized from the slot's own
       ``SDN_CTRL`` and the sequencer's timing from tile 0's, and nothing
       keeps the two equal.
     - Major
     - Each broadcast carries the timeout and retry limit that the sequencer
       applies to it, and both slots of a tile size their windows from those
       of the last broadcast that the tile took. A tile takes one before its
       sync completes, so no request is timed with its own values.
     - ``test-sdn`` (carried_timing), ``make model`` (``timing``, which fails
       with ``RULE_CARRIED_TIMING`` false), cluster test
       ``row46_carried_timing``
   * - 47
     - Tile 2 never acknowledges, and tile 3 is reset while a fence from
       tile 1 is being broadcast. Tile 3's sync waits for the rest of that
       broadcast, its catch-up and its own broadcast, up to
       ``3 × (sdn_retries + 1)`` timeout periods, but its window of
       ``sdn_retries + 2`` periods never restarts. The sync times out, and
       the new one either replaces it in the queue or makes its done stale,
       while each failed sync broadcast brings a catch-up that delays the
       next. Tile 3 sends syncs until a done happens to arrive inside the
       window of the latest one, and each failed sync costs two fatal
       events. With the fix of row 44 alone, the case below at four tiles
       ends after 3,537 cycles with ten fatal records instead of four.
     - Major
     - A sync waits with the request window of ``2 × (sdn_retries + 2)``
       periods and restarts it at the first copy of each broadcast, at most
       ``4 × num_tiles + 2`` times for each sync sent, as a request does.
       Row 50 replaced this window with the slot rules now in the design.
     - ``test-sdn`` (case sync_queued_beside_silent_tile: ports ready within
       4,000 cycles, exactly four fatal records at tile 0)
   * - 48
     - A done arrives in the cycle in which its slot's window runs out for
       the last time. The done wins the slot's state and the response
       status, and withdraws the repeat, but the give-up still raises a fatal
       event naming tile 0, and an inbound invalidate is acknowledged with
       ``cluster_in_ack_failed_o`` high although its done was ok. A done in
       the cycle of an earlier expiry raises a retry event the same way.
     - Major
     - A matching done masks the slot's timeout in the same cycle, so the
       slot neither repeats, nor gives up, nor raises an event.
     - ``AnsweredSlotNeverRepeats`` and ``AnsweredInboundNeverRepeats`` in
       ``wren_sdn_slots``, checked in every ``test-sdn`` run and in the
       shootdown twin. No test is known to reach that exact cycle.
   * - 49
     - With ring admission, generation 0 of a miss (issue epoch 6) walks at
       its home past one miss timeout, and the reissue, generation 1, reaches
       the home while generation 0 is still inside, so it is discarded. The
       requester then opens a cleaning window for a matching invalidation
       (epoch 7), and generation 0's answer (``epoch`` 6) reaches the L1
       after it. The L1 ignores that answer as a stale fill of an earlier
       generation, so nothing of the miss is on its way until its next
       timeout, which spends one retry.
     - Minor
     - A fill of an earlier generation of the allocation that is read before
       the latest matching invalidation is dropped, and a sent miss is
       reissued at once with the next generation. It keeps its token and its
       retry count, and the reissue is admitted because the earlier
       generation's response has left the home.
     - ``test-l1d`` and ``test-l1i`` (discarded_reissue), ``make model``
       (slicediscard)
   * - 50
     - Every slot of every tile is busy and broadcasts run back to back. A
       lost request or done is repeated only when the slot's window of
       ``2 × (sdn_retries + 2)`` periods runs out, and the window restarts at
       every broadcast heard, up to ``4 × num_tiles + 2`` times, so the repeat
       can come more than 10,000 cycles (25 µs) after the loss, and no bound
       was stated for it.
     - Major
     - The sequencer drops a request that repeats the broadcast in progress
       and answers a resent request that it has completed from the done it
       kept, so a repeat never costs a broadcast. A slot repeats two periods
       after a send without its done, at once when a broadcast shows that its
       request or done was lost, and gives up only when its tile hears no
       broadcast for ``(sdn_retries + 1) × 2 × (sdn_retries + 2)`` periods
       or its request was passed over ``sdn_retries + 1`` times. The interface
       specification states the bound for each message.
     - ``test-sdn`` (lost_request_repeat, lost_done_repeat,
       repeat_of_broadcast_in_progress), ``make model`` (``cancel``, which
       fails with ``RULE_REPEAT_ANSWERED`` false), cluster test
       ``corner_inv_drop``
   * - 51
     - Tile 3 is reset while the broadcast of its fence number 2 waits for its
       acknowledgement. Its sync clears its kept dones, then the fence
       completes and keeps its done. The new life's first fence takes number
       2 again, and its resend is answered from the kept done without a
       broadcast, so old translations stay in every other tile.
     - Critical
     - A sync of the tile, another number of the entry or a cancel supersedes
       the broadcast in progress, whose done is then not kept. Only a request
       marked as resent is answered from a kept done, so a number that comes
       round again after lost requests is broadcast.
     - ``test-sdn`` (kept_done_after_reset)
   * - 52
     - Tile 3 takes the first copy of its sync broadcast, loses the
       acknowledgement and is reset again. With the sync completed at its own
       broadcast, the repeat of that broadcast has the same sync number as the
       new life's sync, completes it, and the new life issues misses with the
       epoch of its previous life's misses, whose late responses then match.
       Completing at the first copy only still fails in the message model: a
       copy of an earlier life's sync broadcast completes the new life's sync
       before that sync has cleared the earlier life's queued fence, whose done
       then completes the new life's fence of the same number.
     - Critical
     - A sync completes at its own done, as before this change. It is sent
       again only with a new number and waits ``2 × (sdn_retries + 2)``
       periods, so no sync has two dones and a done from an earlier life
       never completes it.
     - ``test-sdn`` (sync_of_earlier_life), ``make model`` (``sync``, which
       fails with ``RULE_SYNC_AT_DONE`` false)
   * - 53
     - Every request of tile 3 is lost while other tiles keep fencing. Each
       probe cleared the slot's round-robin reference, so no pass over its
       entry was counted, and broadcasts came too often for the silence to end
       the wait. The fence waited for as long as the others fenced.
     - Critical
     - A probe keeps the reference, and only a counted repeat clears it. A
       pass from an entry back to itself is a whole turn. A slot also counts
       a failure after ``4 × num_tiles + 2`` entry broadcasts without its own.
     - ``test-sdn`` (unreachable_while_busy)
   * - 54
     - A request is lost, and the next two broadcasts leave its entry after
       them in round-robin order. The slot took the request as queued and
       stopped probing, so on an idle cluster it gave up after the silence
       with ``StatusFailed``.
     - Critical
     - The probe runs whatever the broadcasts show. A turn that passes over
       the entry proves a loss, and nothing proves that a request is queued.
     - ``test-sdn`` (lost_request_repeat)
   * - 55
     - Tile 0's timeout is raised 64 times while tile 5 still carries the old
       one. The first copy of the next broadcast to tile 5 is lost and is
       repeated only after the new timeout, so tile 5 hears no broadcast for
       longer than its wait and gives up although the fence is under way.
     - Major
     - A broadcast's period is the smaller of its own timeout and the
       previous broadcast's, so every tile hears a repeat within the timing
       that it carries.
     - ``test-sdn`` (raised_timeout_lost_copy)
   * - 56
     - Tile 1 is held in reset while tile 0's fence is being broadcast. The
       fence gives up and cancels, but the cancel found no queued request, so
       the broadcast went on and its copies and repeats reached every tile
       after the answer.
     - Major
     - A cancel of the broadcast in progress ends it as failed with no done
       and a fatal record naming the tiles that had not acknowledged, and the
       catch-up brings those tiles into step. A copy of it that is still in
       tile 0, in the sequencer or waiting in the ring output behind the
       tile in reset, leaves in catch-up form and only moves each tile's
       epoch on. A copy that went onto the ring before the sequencer took the
       cancel is still delivered.
     - ``test-sdn`` (cancel_after_give_up, cancelled_copy_at_output),
       ``make model`` (``cancel``)
   * - 57
     - Memory answers each read in 700 to 1,000 cycles, inside its latency
       bound, while fences of one address space arrive about every 1,100
       cycles. Each broadcast restarts every walk of that context from the
       root, and a walk restarted ``walk_restart_limit`` times raises its
       hold (row 19). The sequencer then holds the next broadcast for at
       most ``sdn_timeout`` cycles (1,024 at reset), but a single-stage Sv39
       walk from the root reads three entries, at least 2,100 cycles here
       and up to 3,168 under legal load (25,344 for a nested walk). Every
       hold ends at its timeout, the next broadcast restarts the walk, and
       a walk completes only when a gap between broadcasts happens to be
       long enough. In ``reset_stale_responses`` on eight tiles (seeds 1 to
       3) the 513 to 518 broadcasts of 600,000 cycles led to 493 to 501
       holds, and every hold that ended did so at its timeout. On seed
       1 no lookup of any tile was answered before cycle 150,000, at cycle
       50,000 all 28 walkers of tiles 0 to 6 were waiting for a read in
       walks begun about 48,900 cycles before, and the walks that completed
       took 73,000 to 95,000 cycles on average in each slice, after up to
       231 restarts.
     - Major
     - A hold ends at its releases, and only a hold whose count or releases
       cannot arrive ends at ``sdn_hold_limit`` (67,584 cycles, 64 walk
       accesses at the longest latency), a build constant that outlasts the
       longest walk with every A/D update. The limit counts from the done's
       departure, and kept dones sent again do not restart it. A slot gives
       up for silence only after its periods and then the hold limit, so a
       hold never ends a wait. One walk of each asking tile is tagged per
       hold, the walk that the broadcast restarted, and the slice names its
       held walkers in round-robin order (rows 58 to 60). The release and
       count registers add numbers of one epoch, keep the newer epoch and
       drop an older one.
     - cluster tests ``hold_slow_memory``, ``hold_release_lost`` and
       ``reset_stale_responses``,
       ``test-sdn`` (hold_outlasts_walk, hold_times_out, kept_done_in_hold,
       release_keeps_newest) and ``HoldTimerMonotonic`` in ``wren_sdn_seq``,
       the message model with ``RULE_HOLD_OUTLASTS_WALK`` false
   * - 58
     - Tile 2's named held walk, a single-stage store walk whose leaf has D
       clear, waits for its exclusive write when broadcast ``e`` marks it.
       The acknowledgement asks for the hold, but the write succeeds and the
       walk answers without a restart, with its older start epoch. No count
       of epoch ``e`` comes, and the hold runs to its limit with nothing
       lost. A walk waiting for the result port, or releasing an exclusive
       read before its answer, did the same.
     - Major
     - A marked walk restarts after a successful exclusive write and in
       place of the release of an exclusive read. A mark counts for the
       hold only when the walk's next state is not its answer, so a walk
       whose answer is offered or taken in the mark's cycle asks nothing.
     - ``test-ptw`` (hold_marked_write, hold_marked_answer),
       ``MarkedWalkRestarts`` in ``wren_ptw_walker``
   * - 59
     - Tile 2's named walk X and tile 4's walk Y are both restarted by
       broadcast ``e``, and only tile 2 asks. Y becomes named on tile 4
       while tile 4's tag enable is still set from an earlier hold, so the
       miss tracker tags Y as well. Y's release reaches the sequencer while
       its count waits at tile 4, X's count then closes the balance, and
       the next broadcast overtakes X's answer on its way to tile 1, whose
       L1 drops it. The same happens on one holder tile when the name moves
       to a second walk during the hold.
     - Major
     - One walk of each asking tile is tagged per hold. The named walk's
       requester is sampled when the cleaning hits it, and the tag enable
       is set by an asking cleaning and cleared by a cleaning that does not
       ask, by the count with the asking epoch and when no walker is held.
     - ``test-ptw`` (hold_requester_sampled), ``test-sdn``
       (hold_other_context)
   * - 60
     - At ``WALK_CTRL.RESTART_LIMIT`` 0 walker 0 takes a new walk in the
       cycle that its answer is taken, so its hold never falls, and a name
       that moves only when the hold falls stays on walker 0 for good.
       Walker 3's nested walk is never named, every broadcast restarts it,
       and its misses end in access faults.
     - Major
     - The name moves when the named walk's answer is taken, when a walk
       starts on its walker or when its hold falls.
     - ``test-ptw`` (held_walker_round_robin), ``NamedChangesAtWalkEnd`` in
       ``wren_ptw``
   * - 61
     - Under a fence stream at slow memory a single-stage miss with A and D
       set is dispatched behind 15 entries. After its seventh reissue
       (458,745 cycles) the L1 takes only the current generation, so the
       walk that answers later is ignored and every later service must end
       within one miss timeout. The miss is answered with an access fault at
       its retry limit on a mapped page. The plan had taken nested misses as
       the only ones exposed.
     - Major
     - The case is now met by the window of answerable generations (row
       97). After its seventh reissue the miss entry's window of eight
       generations is full. The entry then counts each expiry without
       reissuing and takes the answer of any generation in the window that
       passes its epoch checks. The late walk therefore answers the miss
       when it comes before the retry limit. A miss whose walk answers none
       of its requests by then still ends with an access fault. The
       interface specification (Longest answer under legal load) states the
       retry limit as the threshold and that it applies to every walk kind
       under a sustained fence stream, and the README lists it as a known
       issue.
     - cluster test ``hold_slow_queue`` on two and eight tiles, with a
       miss timeout of 1,000 cycles in place of the shipped one, which
       accepts the translation or the access fault at the retry limit with
       its fatal record. On both sizes the miss was still open at its
       seventh reissue and was then answered with its translation, 10,024
       (two tiles) and 10,036 (eight tiles) cycles after acceptance, by a
       request of the current generation after the L1 had dropped the
       answer of an earlier one. No miss reached its retry limit, so the
       access fault has not been seen in a test
   * - 62
     - The longest walk was counted at 42 accesses, leaving out exclusive
       writes that fail because another walker set a bit of a shared table
       entry, which the interface specification treats as normal. With
       those it makes 53, and the release can wait behind two probes and a
       count at the tile's output, so the longest hold that ends at its
       releases is 59,682 cycles, not 47,977.
     - Minor
     - The figures are stated with 53 accesses and a 2,658-cycle tail. The
       hold limit stays at 64 accesses, and a build must have
       ``mem_latency_bound`` of at least 234.
     - arithmetic only, no test counts the 53 accesses
   * - 63
     - ``SDN_CTRL`` is (``TIMEOUT`` 64, ``RETRIES`` 0) and a hold runs to its
       limit. Tile 7 takes the broadcast early and the next one late, so its
       silence is 67,946 cycles against a limit of four periods plus the
       hold limit (67,840), and its slot gives up during a healthy fence.
     - Minor
     - The slot's allowance after its silence periods is ``sdn_hold_limit +
       34 × num_tiles + 72`` cycles, which covers the ring and broadcast
       times at every timeout.
     - ``test-sdn`` (short_timeout_hold) checks that no slot gives up in a
       hold at its limit at that timing. The testbench's ring is faster than
       the worst case, so it also passes with the hold limit alone, and the
       margin rests on the arithmetic.
   * - 64
     - Under a fence stream a tile leaves reset during a hold. Its sync waits
       for the hold and for up to 15 other queue entries, each followed by a
       hold, so its lookup ports open up to 980,094 cycles after the hold's
       done, not within the hold limit as first stated.
     - Minor
     - The interface specification (Longest reset) gives ``L_h + (Q - 1) ×
       D + B`` under a fence stream, and ``L_h + B`` after a hold with
       nothing else queued.
     - cluster test ``hold_tile_reset`` on two and eight tiles, which resets
       a tile in a hold that runs to its limit, once with no other request
       queued and once under a fence stream at every fence and cluster
       port, and checks that the tile's sync completes and its lookup ports
       open within these bounds and not before the sync's done, that the
       lookup offered at each port in its first ready cycle is answered with
       its translation, and that the other tiles' misses and fences complete
   * - 65
     - Tile 2's cleaning of ``e`` hit its named walk, so its acknowledgement
       asked. The next broadcast is tile 6's sync, which tile 2 takes without
       marking, and its acknowledgement repeated the bit. A hold followed
       the sync, no walk carried its epoch, and the hold ran to its limit.
     - Minor
     - The ask bit is cleared when every cleaning starts, set at
       ``mark_done`` and repeated only by duplicates of the same epoch.
     - ``test-sdn`` (sync_after_held)
   * - 66
     - Tile 7's held walk answers a requester on tile 3, by way of tiles 0,
       1 and 2. Tile 1 is reset after its acknowledgement and held for
       70,000 cycles. The hold ends at its limit before tile 1 returns, the
       next broadcast overtakes the stalled answer, tile 3's L1 drops it, and
       the miss is walked again from no restarts.
     - Minor
     - None in the RTL, because a hold timed from the ring output would let
       a slot's silence grow with the reset. The interface specification
       (Longest answer under legal load) states the outcome.
     - cluster test ``hold_path_reset`` on two and eight tiles, which holds
       tile 1 in reset for longer than the hold limit while the held answer
       waits behind it (on two tiles, with no third tile, the held walk's
       home instead), and checks that the hold ends at its limit, that the
       miss is answered once with its translation before its retry limit,
       that the requester returns the old translation only from a fill that
       reached it before it had cleaned the broadcast of the command that
       moved the page, and that no tile returns the old translation after
       the command has completed
   * - 67
     - The message model restarts and asks for a walk marked while its
       answer is ready, where the RTL answers it with its older epoch and
       does not ask, and the model has no sampled requester or tag enable.
       The protocol model document said the two differ only for a broadcast
       that cleans nothing.
     - Minor
     - The protocol model document (What the models leave out) says that
       the ``hold`` and ``holdmerge`` runs check the first proposal's asking
       rule.
     - none, no model switch follows the built rule
   * - 68
     - A miss of VMID 5, which no fence names, waits for a walker behind 15
       held nested walks of VMID 3 under a fence stream at slow memory. It
       is dispatched after about 483,560 cycles, past the seven reissues
       after which its L1 takes only the current generation, and it ends at
       its retry limit (1,048,560 cycles) with an access fault on a mapped
       page.
     - Minor
     - The reserve walker of each slice (row 89).
     - cluster test ``hold_two_contexts`` on two and eight tiles, with a
       miss timeout of 3,000 cycles in place of the shipped one and the same
       checks as row 61. On both sizes the miss of VMID 5 was still open at
       its seventh reissue and was then answered with its translation,
       36,026 (two tiles) and 36,038 (eight tiles) cycles after acceptance,
       by a request of the current generation after the L1 had dropped the
       answer of an earlier one. No miss reached its retry limit, so the
       access fault has not been seen in a test
   * - 69
     - While tile 5 never acknowledges, every broadcast fails and marks
       every 10,352 cycles with no hold, so no nested walk of the fenced
       context (at least 25,344 cycles) completes. Four of them fill a
       slice's walkers, and every other miss to that slice ends in an
       access fault.
     - Minor
     - None in the RTL for the fenced context, because the fatal record
       already names the silent tile. The reserve walker (row 89) keeps
       other contexts of the slice translated.
     - cluster test ``hold_dead_tile_slice`` on two and eight tiles, which
       drops every acknowledgement of the last tile, loops HFENCE.GVMA of
       one guest from every tile at the reset ``SDN_CTRL`` with reads in 700
       to 1,000 cycles, sends six nested misses of that guest to slice 0 and
       then misses of an unfenced guest to slice 0 and to the other slices.
       It requires at least one unfenced miss in slice 0 to end with an
       access fault at the retry limit, and accepts that answer with its
       fatal record for every miss in slice 0. On both sizes every fenced
       and every unfenced miss in slice 0 ended that way, the misses of the
       other slices were translated, and slice 0 translated again once the
       fences stopped
   * - 70
     - Command A's ack arrives and A completes. The fabric sends a second
       ack of A after command B's handshake, and the tile takes it as B's,
       so B completes before the fabric has applied it.
     - Major
     - The outbound invalidate carries a tag (``cluster_out_tag_o``: the
       tile epoch at the command's take and a 24-bit serial), and the fabric
       returns it with its ack (``cluster_out_ack_tag_i``). Only an ack with
       the waiting invalidate's tag, in or after its handshake cycle, is
       taken, and every other ack is recorded as stray in ``UNEXPECTED``
       (bit 10, bit 0 the failed flag) and dropped (interface
       specification, Cluster port).
     - ``test-sdn`` (cases fabric_ack_duplicate and fabric_ack_other_tag,
       both of which failed on a probe build whose ack ignored the tag), the
       formal harness of ``wren_sdn`` (a stray ack choice of the fabric and
       the property CommandAfterItsAck, every sdn task and the twin passed),
       cluster test ``audit_cluster_port`` (stray acks with no command, two
       tiles), and the cluster test of a duplicate ack after the next
       handshake on branch ring
   * - 71
     - Tile 0 is reset while the fabric's ack of command A is pending, takes
       command B at once, and the late ack of A completes B, or, with no
       command waiting, raises an uncorrected record.
     - Major
     - The tag's epoch field separates the lives of a tile. The command
       port takes a command only while the tile's epoch is valid, which
       after a reset is newer than every epoch before it, so a late ack of
       A never names B, even with the same serial, and is recorded as
       stray. The fabric's end of the port is still reset with the tile.
     - ``test-sdn`` (case fabric_ack_after_reset, in which B and C share a
       serial, and which failed on a probe build whose tag had no epoch
       field), cluster test of a tile reset with an ack pending on branch
       ring
   * - 72
     - The fabric sends its ack one cycle before the handshake while valid
       is high and ready low, and no other. The ack is stray, and the
       command never completes.
     - Major
     - The ack before the handshake stays stray whatever its tag. The tile
       times the fabric with ``FABRIC_CTRL.TIMEOUT`` (bits 23:0, reset
       ``fabric_timeout``): a command without its ack that many cycles after
       its handshake completes with ``StatusFailed`` and an ``SDN_FATAL``
       event with bit 8 and the tag's epoch in bits 31:16. A later ack is
       stray.
     - ``test-sdn`` (cases fabric_ack_early and fabric_timeout, and mutant
       M24, which starts a command's fabric side as answered and which
       ``test-sdn`` killed), cluster tests of an early ack with a command
       waiting and of no ack at all on branch ring
   * - 73
     - A ring request of a reset tile and a local request after a
       retry-limit answer are both over their caps in one cycle, and the
       admission gives one event, so ``COUNT`` is short by one.
     - Major
     - The admission reports both, and the tile merges them behind the
       shootdown engine's events without loss.
     - ``test-l2s`` (both discards in one cycle), ``test-common`` (the
       merge's collisions and saturation)
   * - 74
     - A stray ack at cycle t and an unexpected ring message at t + 1 meet
       in the record at t + 1, because the ack is registered first.
     - Minor
     - The interface specification (Cluster port) makes the stray ack an
       event of the cycle after it arrives.
     - none, no test makes the two events meet
   * - 75
     - A stray ack with the failed flag after a good first ack is recorded
       without the flag.
     - Minor
     - The record's information carries the flag in bit 0.
     - none, no test sends a stray ack with the failed flag, and only the
       shootdown engine's assertions check the bit
   * - 76
     - Events that meet a full wait are dropped, and a record cleared while
       events waited shows a ``COUNT`` that never counts them.
     - Minor
     - The interface specification (Admission) states when a wait is full
       and that a reset of the tile clears the events that wait.
     - ``test-common`` (err_merge saturation)
   * - 77
     - Under a fence stream at slow memory, fence completions stop for
       63,000 to 69,000 cycles once every lookup has been answered, about
       ``sdn_hold_limit`` (67,584). A hold that ends at its limit and not at
       its releases fits this, for example when an L1 drops a tagged answer
       of an earlier generation after its seventh reissue and so sends no
       release.
     - Minor
     - The L1 releases or owes the release of every tagged answer that reaches
       it (row 78).
     - cluster tests ``hold_slow_queue`` and ``hold_two_contexts``, which
       check every fence against ``D + B + 2R + 16`` from the later of its
       acceptance and the last completion in the cluster, and require no
       record of a hold at its limit (row 78)

   * - 78
     - Under a fence stream at slow memory (cluster test ``hold_slow_queue``,
       two tiles, seed 24) broadcast 0x111 asks for a hold at cycle 13,827.
       The held walk's only tagged answer, generation 2 of tile 1's L1D entry
       1 with issue epoch 0x102, reaches tile 1 at cycle 17,079, where the
       entry waits for a later generation after its seventh reissue, so the
       L1 ignores it and sends no release. The home's count of one is never
       matched, no ``InvRelease`` of tile 1 appears on the ring, and the next
       broadcast leaves tile 0 at cycle 81,419, 67,584 cycles after the
       done. Fence completions stop at 15 from cycle 15,000 to 81,000.
       ``hold_two_contexts`` (seed 25) stops at 28 fences from 55,000 to
       115,000 cycles the same way. This is row 77.
     - Minor
     - Every tagged answer that reaches an L1 is released once. The L1
       releases at once an answer that it takes, one that reports a fault
       and one whose entry no longer waits. An entry that still waits and
       cannot take it (another generation, ``fill_drop`` or ``late_drop``)
       issues the miss again at once, keeping its token, and owes the
       release in ``owed_q`` until its next fill of any kind or its retry
       limit. The L1 gives the newest of up to three releases a cycle with
       their number, which ``wren_sdn`` adds. ``E`` gains 518 cycles for the
       new request and its answer, so ``H`` is 60,200 and ``D`` 61,280, and
       the Lost messages and walk bound figures are restated.
     - ``test-l1d`` and ``test-l1i`` (release: an ignored generation and a
       dropped answer owe the release, the next answer settles it with the
       right number, an entry that no longer waits releases at once, the
       retry limit settles an owed release, an untagged fill releases
       nothing), ``make model`` runs ``hold`` and ``holdmerge`` with the hold
       timeout reporting a hold that ends at its limit with nothing lost.
       Cluster tests on two tiles with an -O0 build: in ``hold_slow_queue:24``
       the fences no longer stop (15 done at cycle 15,000, 25 at 20,000, 29
       at 25,000, where they stayed at 15 until 81,000 before), but 12 of 31
       misses, the target included, now reach the retry limit of the scaled
       1,000-cycle timeout with an access fault, and ``hold_two_contexts:25``
       ends 10 misses so. Both fail the global forward progress check and
       are listed as known failures. ``hold_release_lost:23`` and
       ``hold_slow_memory`` pass. In a full run of the cluster tests on two
       and eight tiles both held queue tests passed their checks of the hold
       bound and record, and failed only the listed checks of access faults
       at the scaled miss timeouts
   * - 79
     - Releasing at once for an ignored tagged answer ends the hold while the
       miss still waits. In ``hold_slow_queue`` the next broadcast's scan
       clears the page, the miss walks again from the root under the fence
       stream, each expiry moves it to a new generation whose earlier
       answer is ignored and released, and it ends at its retry limit with
       an access fault, where the hold to its limit had answered it.
     - Major
     - The owed release of the row above. The ignored answer has just left
       the home, so the new request is admitted, and no broadcast runs in the
       hold, so it hits the page in the slice and its answer settles the
       release.
     - ``test-l1d`` and ``test-l1i`` (release). The cluster runs show that
       the access faults of row 61 still come for walks that are not held:
       the stalls of row 77 had let every queued walk finish, and without them
       misses at the scaled timeouts end at their retry limit
   * - 80
     - The protocol model document (rule 10) and the microarchitecture's port
       table for ``release_valid_o`` still said that an answer that the L1
       drops or ignores releases nothing and leaves the hold to its limit.
     - Minor
     - Both state the release rule with the owed release, and the
       microarchitecture gives ``release_count_o``.
     - review of the documents only
   * - 81
     - At a power-on that releases tile 0 first on eight tiles (cluster test
       ``power_on_tile0_first``, seed 30), the epoch query waits on the ring
       ahead of a tile still in reset while the sequencer's timer runs, and
       each repeat is recorded in ``INV_RETRY`` and ``RETRANSMIT``: three
       copies of the query and two retransmissions, with nothing lost. On two
       tiles the query waits in tile 0's own output, the timer stands still
       and no repeat is sent.
     - Minor
     - Each copy of the query carries its number in ``reqnum`` and comes back
       to tile 0 round the ring, where ``wren_rni`` ejects it. ``wren_sdn_query``
       records a repeat when the copy before it has been back for ``G = 2 ×
       num_tiles + 32`` cycles, when a later copy comes back first, or ``G``
       cycles after that copy comes back if a tile has still not replied. A
       copy that waits at a tile in reset raises no record.
     - ``test-sdn`` (query_waits_on_reset, query_lost_recorded,
       query_reply_lost_recorded), ``test-rni`` (an own query is delivered
       once more at its source), ``make formal`` proofs ``sdn:safety`` and
       ``sdn:recovery`` and the ``sdn`` twin. Cluster tests on two tiles:
       ``power_on_tile0_first:30``, ``power_on_last_first:31``,
       ``sequencer_reset:6`` and ``sdn_query_silent:18`` pass, but two tiles
       never show the stall. On eight tiles ``power_on_tile0_first`` passed
       in a full run of the cluster tests, with no record raised
   * - 82
     - A reset of tile 0 while copies of its earlier query wait behind a tile
       in reset: the old copies come back ahead of the new ones and mark new
       copies as lost, so up to ``SDN_CTRL.RETRIES`` repeats are recorded
       that follow no loss. The plan had said one.
     - Minor
     - None in the RTL, because a copy carries nothing that tells tile 0's
       lives apart. The interface specification (Shootdown) and the
       registers document (``INV_RETRY``) state up to ``SDN_CTRL.RETRIES``
       events.
     - none, no test resets tile 0 with copies of its query stalled
   * - 83
     - A reply trails its copy by up to about 26 cycles at the replying
       tile's output. A copy that came back just before the query expired,
       with the replies still on their way, made the repeat count as a
       retransmission at a fault-free power-on.
     - Major
     - A repeat is recorded at once only when the copy before it has been
       back for the guard ``G``, and is otherwise judged ``G`` cycles after
       that copy comes back. A lost reply that a later copy's reply hides
       within the guard after a stall of more than one period is not
       recorded.
     - ``test-sdn`` (query_waits_on_reset, whose second round brings the first
       copy back four cycles before the query expires on four tiles)
   * - 84
     - As first planned, the command port kept its ready rule while the take
       also needed a valid epoch, so a command offered on tile 0 in the
       first cycle after its reset, before the recovery flush, completed its
       handshake and was never tracked or answered.
     - Critical
     - ``cmd_ready_o`` is the former rule and a valid tile epoch, a
       registered term, and the take is the handshake itself. An assertion
       (CommandWithEpoch) checks that no command is taken without a valid
       epoch.
     - ``test-sdn`` (case fabric_command_after_reset), cluster case on
       branch ring
   * - 85
     - As first planned, no ``FABRIC_CTRL.TIMEOUT`` value covered the
       completion of a global invalidate in another cluster whose hold ends
       at its limit (1,099,704 cycles), so a healthy fabric could time out
       with a failed status and a fatal record, and a zero could not turn
       the timer off.
     - Major
     - The field and the serial are 24 bits, 0 turns the timer off, and the
       reset value (1,179,648 cycles shipped) is at least ``Q × (B + L_h) +
       B + fabric_latency_bound`` (1,165,240), with the new configuration
       value ``fabric_latency_bound`` (65,536) stated beside
       ``mem_latency_bound``. ``wren_sdn`` checks the rule on its
       configuration at elaboration.
     - ``test-csr`` (reset value, field mask, header), cluster test
       ``registers`` (reset value, two tiles), elaboration of every build
   * - 86
     - As first planned, the fabric's end of the port was no longer reset
       with the tile, so the fabric could not learn that an inbound
       invalidate in progress was dropped in a tile reset, and waited for
       its ack for ever.
     - Major
     - The interface specification keeps the reset of the fabric's end of
       the port with the tile. Only a late outbound ack from before the
       reset is tolerated, as a stray ack.
     - cluster test ``audit_cluster_reset`` (two tiles)
   * - 87
     - A fabric timeout in the same cycle as a fatal event of the sequencer
       or a slot would be counted with it, so ``COUNT`` is short by one.
     - Minor
     - ``wren_sdn`` holds the timeout in a one-bit register with its epoch
       and records it in the first cycle without another fatal event. A
       timeout that finds one still held is recorded with it, which needs
       fatal events in more than four cycles in a row and is stated.
     - assertions FabricTimeoutHeld and FabricTimeoutRecorded in the unit
       and cluster runs. No test makes the events meet
   * - 88
     - A late ack that arrives 2^24 or more cycles after its own handshake,
       with no new tile epoch in between, can name a later command with the
       same serial and complete it. With ``FABRIC_CTRL.TIMEOUT`` at 0 a
       command without its ack keeps the command port busy.
     - Minor
     - None in the RTL. The interface specification (Cluster port) states
       both, and the README lists them.
     - none
   * - 89
     - A miss of VMID 5, which no fence names, is queued in slice 0 behind 15
       nested misses of VMID 3 under fences of VMID 3 from every tile and
       reads in 700 to 1,000 cycles. Dispatch is oldest first, and every
       walker holds a VMID 3 walk that each broadcast restarts and that
       completes only in its turn of the starvation hold, so the VMID 5 miss
       reaches a walker only after about ``walkers × N_w`` (483,560) cycles,
       past its seventh reissue, and can end at its retry limit with an
       access fault (row 68).
     - Major
     - The highest walker of each slice is the reserve walker. It gives a
       marked walk back to the MTQ (result with ``requeue`` set, after the
       epoch wait, no fill) instead of restarting it and never raises its
       hold. The MTQ queues the walk again at its age and flags it, a
       flagged walk goes only to the other walkers (``walk_requeued``), and
       while the dispatch register holds a flagged walk the reserve register
       offers the oldest unflagged one. A miss whose walk no broadcast marks
       then waits for the reserve walker behind at most 15 entries of at most
       ``W + C`` each and is answered within 440,544 cycles of taking its
       token, well before its retry limit. The L1 takes the answer of any
       generation in the miss entry's window (row 97), so the seventh
       reissue is not a limit. Rows 61 and 69 keep their outcome for the
       fenced context.
     - ``test-ptw`` (reserve walker sends a marked walk back and never
       holds, and the requeue path in the random runs with marks),
       ``test-l2s`` (requeue from the reserve walker, and 5 % requeues in the
       random traffic), assertions ``ReserveNeverHolds``,
       ``RequeuedNotOnReserve``, ``ReserveNeverRestarts``,
       ``ReserveNeverRequeued`` and ``OneRegisterLoads``, and cluster test
       ``hold_two_contexts`` at the shipped miss timeout. On two tiles
       (seed 25) the VMID 5 miss was answered with its translation 24,475
       cycles after acceptance, with one request, against the seventh reissue
       at 458,745. The test still fails its check that no hold ends at its
       limit, which belongs to the hold's release path and not to this
       change. On eight tiles the miss of VMID 5 at the shipped timeout was
       also translated, and at the scaled 3,000-cycle timeout one such miss
       ended at its retry limit, which the reserve bound does not cover
   * - 90
     - Under legal load a broadcast marks a walk on the reserve walker. The
       walk is given back and waits for another walker, so a broadcast can
       cost two walks and the epoch wait instead of one, and the token wait
       of nine service times grows with it.
     - Major
     - The interface specification (Longest answer under legal load) gives
       the restarts term as 102,400 cycles, the service time as 357,888, the
       token wait as 3,220,992, the longest answer as 3,579,392, the last six
       terms as 358,400, one loss as 423,935 and, under Longest reset, the
       reset of another tile as 624,625. Walk rate and the latency figures do
       not change, because without a requeue dispatch is as before.
     - arithmetic only, no test reaches the legal-load worst case. Without
       a requeue dispatch is unchanged. On two tiles ``walk_rate`` gave a
       worst slice of 14.0, 13.0 and 12.5 cycles a walk (seeds 1 to 3) and
       ``walk_rate_slices`` 12.9 and 12.5, 12.9 and 12.5, 12.5 and 14.3, the
       figures of seed 1 equal to a run of the RTL before the change, and
       ``latency_hops`` 8 and 11 cycles against 8 and 12. On eight tiles the
       worst slice was 13.5 to 14.0 (``walk_rate``) and 13.9 to 15.0
       (``walk_rate_slices``) cycles a walk, and every remote miss took 23
       cycles against 24
   * - 91
     - The reserve bound assumed 1,056 cycles an access, but a G-stage lookup
       of a nested walk can wait about 261 cycles behind each whole-slice scan
       of an HFENCE stream (5 lookups a walk, 16 walks), 20,880 cycles in all,
       which puts the bound past the seventh reissue.
     - Major
     - A scan gives a G-stage lookup that has waited behind 15 of its steps
       the next slot (``ScanYieldsToLookup``). Probes and flash clears do not
       yield. The lookup may meet entries that the scan has not reached, but
       a walk of the fenced context was marked before the scan started and
       restarts without using what it read, and one that starts later
       bypasses the slice's G-stage entries. The bound adds 1,280 cycles.
       A bound past the seventh reissue does not cost the miss its answer,
       because the L1 takes the answer of any generation in the miss
       entry's window (row 97) until the retry limit, which the bound stays
       well inside.
     - ``test-l2s`` (G-stage lookups during a scan: 13 lookups served, the
       longest after 15 cycles, every set still cleared)
   * - 92
     - Held walks now sit on at most ``walkers - 1`` walkers, and a walk of a
       fenced context may first spend ``W_ad + C`` on the reserve walker
       before it is given back.
     - Minor
     - The fence-stream walk bound is ``L × (W_ad + C) + (walkers - 1) ×
       N_w`` from the dispatch to a walker other than the reserve walker
       (596,416 cycles with ``H`` = 60,200 of the hold's owed release,
       594,862 with the present 59,682), plus at most ``W_ad + C``
       before it. The name reaches every held walker after at most ``walkers
       - 2`` named walks (microarchitecture, Walkers, and protocol model,
       rule 10).
     - arithmetic only. ``hold_slow_queue`` checks every admission against the
       older bound with four walkers
   * - 93
     - While a tile never acknowledges, nested walks of the fenced context
       fill a slice's walkers, and every other miss to that slice ended at
       its retry limit (row 69).
     - Minor
     - The reserve walker gives such a walk back at the first failed
       broadcast that marks it, so misses of other contexts to that slice
       are answered under the reserve rule. Only misses of the fenced
       context end at their retry limit.
     - cluster test ``hold_dead_tile_slice``, which no longer requires an
       access fault for an unfenced miss in slice 0, because at its scaled
       miss timing the reserve rule decides neither answer. On two tiles
       (seed 28) none of the 4 unfenced misses in slice 0 and all 6 fenced
       misses ended at the retry limit, and the test passed. It also passed
       on eight tiles
   * - 94
     - A miss of a context that no fence names needs a redo behind another
       requester of its entry, or its walks and those ahead of it set A or D
       bits. The reserve bound leaves both out, as the legal-load table does,
       so such a miss can still be answered after its seventh reissue under
       a fence stream of another context, and then only by a walk served
       within one miss timeout.
     - Minor
     - None in the RTL for the bound. The part of the case after the
       seventh reissue is now met by the window of answerable generations
       (row 97). The miss entry takes the answer of any generation in its
       window, so such a miss is answered by a walk that answers any of its
       requests before the retry limit, and ends at that limit only when
       none does. The interface specification (Longest answer under legal
       load) states that the figure leaves out A and D updates and a merged
       requester that has to be walked again.
     - none, found by reasoning; no test sets A or D bits or forces a redo
       behind fenced walks
   * - 95
     - The review of the plan found no fault. It asked that the premise of
       the direct request's fields, that the direct port can only be the
       first port with a new miss, be checked in the RTL.
     - Minor
     - ``DirectIsFirst`` in ``wren_l1_miss`` asserts that ``direct_port`` is
       within the first new miss and that at most one port is first.
     - ``test-l1d`` and the two-tile cluster tests of the row below, which
       run with assertions on
   * - 96
     - On the full tile, the local miss met 2500 ps with 32.4 ps of slack
       before placement (21.9 ps in an earlier run), over 55 levels from the
       data L1's ledger token count to the slice's per-tile cap register
       (``u_l2s/u_input.u_admit/full_q``). The path ran l1d, rni, l1d, rni
       and l2s in one cycle: the token offer, the offer's select of the
       direct request's fields, the ring interface's home hash and choice
       of the local miss, and the admission's bit decode and 20-bit count.
       No layout covers the wires between units, and the local miss has no
       cycle to give.
     - Major
     - The data L1 builds its direct request from the first new miss of the
       cycle, so the token offer reaches only ``miss_valid_o``
       (``DirectIsFirst`` asserts that the direct port is always that
       miss). The slice looks up a local request among the own tile's bits
       by the registered ``tile_id`` and compares both outcomes of the own
       cap ahead of the local admission (``CapsMatchBits`` checks every cap
       register against its tile's bits every cycle). No register, cycle or
       count changes, and the admission rule and its records stay as the
       interface specification (Admission) states them. ``make synth``
       reports the paths between units (``units.rpt``) and fails when a
       path through a unit has less than 200 ps.
     - ``test-l2s`` (local_cap_edge), ``test-l1d``, ``test-rni``, cluster
       tests latency, latency_hops, walk_rate, walk_rate_slices,
       backpressure, reset_first_accesses, dr_credit_reset and dr_mtq_full
       on two tiles, ``make synth-unit`` for ``wren_l1d`` and ``wren_l2s``.
       ``make synth`` gave the local miss 796.2 ps, but the tile missed
       2500 ps by 146.1 ps on the data L1's release count (row 78), which
       the L1 now counts a cycle after it registers the release events, and
       with that register the full tile met 2500 ps with 149.3 ps
   * - 97
     - A miss reissued at each expiry while its home still walks its first
       request ends at its retry limit. Its entry is free, the next miss
       takes it, and that miss's generations pass the old one's again while
       its own requests are discarded behind the old request. The old walk's
       answer then matches the new miss by entry, generation and issue
       epoch and answers it with the old page's translation (TIMEOUT 100,
       RETRIES 7, memory 900 cycles per access; also RETRIES 2, 3, 6 and
       15, and under a fence stream at legal register values).
     - Critical
     - Each miss entry keeps the window of generations that may still be
       answered, from the oldest to the newest sent. The home holds one
       request of an entry at a time and answers in order, so an answer
       settles its generation and every older one. An entry is allocated
       only with an empty window, a fill counts only within the window and
       from the allocation's epoch on, and no generation is assigned that
       would give the window two requests of one generation sets the
       entry's overflow when it is sent (row 105). An answered entry probes its home once
       and, after an earlier answer, once more, and is freed by a probe's
       answer or by a newer tile epoch (row 98).
     - ``test-l1d`` and ``test-l1i`` (answered_reuse, same home, another
       home and the lost answer), fails on the earlier RTL with the old
       page's PPN; cluster tests miss_late_answer and
       miss_late_answer_fetch
   * - 98
     - The window of a miss that sent eight requests to a slow home is
       full when the one request inside has its answer dropped by parity.
       No probe can go out, no fill comes, and the entry keeps its token.
       Two such entries take both tokens of the home, and misses to it wait
       for a token with their timers stopped.
     - Critical
     - An entry whose window is full or overflowed when its answer is
       taken, or whose probes are unanswered ``max(miss_timeout, 4096)``
       cycles after the first left, raises the L1's ``resync_o``. A tile other than
       tile 0 sends a sync when both slots are idle, and tile 0's sequencer
       a catch-up broadcast. Once the tile epoch is newer than the entry's
       issue epoch, the entry is free, and its next allocation counts only
       answers issued at the allocation's epoch or later. An answered entry
       gives its token back one miss timeout after its answer and after its
       probe.
     - ``test-l1d`` and ``test-l1i`` (answered_reuse lost answer and one
       probe), cluster test miss_lost_free on tile 0 and another tile
   * - 99
     - Had the new window started at any broadcast and freed the entry, a
       stale probe answer of the old miss would name the new miss's current
       generation with the old issue epoch, force a drop and a restart that
       settles nothing and finds the window full, and end the new miss at
       its limit.
     - Major
     - A stale answer carries an issue epoch older than the new
       allocation's, so it counts for nothing and only restarts a sent
       miss, and a restart no longer waits for room in the window, so the
       new miss goes on. Only a stuck entry is freed at a broadcast.
     - ``SendPastWindowOrOverflow`` and ``FreeOnlySettled`` in
       ``wren_l1_miss_entries``, in every unit and cluster run. No test
       delivers a stale answer after a broadcast has freed its entry
   * - 100
     - An answered entry that keeps its token until its window empties
       holds the token for two home service times, past the response bound
       of the interface specification, and misses behind it wait.
     - Major
     - The token is kept one miss timeout after the answer and after each
       probe. The interface specification (Response bound, Longest answer
       under legal load) adds the hold: ``B_t = B + 2 * miss_timeout + 32``,
       11,797,260 cycles shipped, and 4,759,310 for the longest answer.
     - ``test-l1d`` (follower_token, tokens, orphan_token)
   * - 101
     - With ``MISS_CTRL.TIMEOUT`` written to 0 after the miss, an entry
       whose last requests were discarded would send no probe and keep its
       entry and token for good.
     - Major
     - The probe goes out when the wait starts, whatever the timeout, and
       one that stays unanswered for 4,096 cycles at a timeout of 0 leads
       to a broadcast that frees the entry.
     - ``test-l1d`` (answered_reuse one probe, at a timeout below 4,096)
   * - 102
     - A late answer and the send of the next generation from the output
       register can meet in one cycle, and applying only the answer would
       leave the window empty while that request is on its way.
     - Minor
     - The fill is applied first and the send after it in the same cycle.
       ``SendPastWindowOrOverflow`` asserts that every send lies past the
       settled window or overflows the entry.
     - ``test-l1d`` (late_fill, discarded_reissue, random)
   * - 103
     - An answered entry probes after every answer that leaves a later
       generation open. When each probe is still inside the home as the
       next one arrives (timeout just below the walk time), the entry sends
       a probe every 11 to 13 cycles for good, keeps its token, and with two
       such entries no miss of the tile reaches that home again.
     - Critical
     - The entry sends at most two probes in its drain, the second only
       when an earlier request's answer arrives after the first left, so a
       first probe discarded behind that request is replaced once. Answers
       no longer restart the token hold, which runs one miss timeout after
       the answer and after the first probe leaves.
     - Cluster test miss_probe_chain (fails on the earlier RTL),
       ``test-l1d`` and ``test-l1i`` (answered_reuse one probe)
   * - 104
     - An entry whose requests or probe were lost waits 524,287 cycles
       before it probes again, and one whose eight newest requests went
       unanswered waits for a newer tile epoch, which tile 0 never asks
       for. Its port is not ready while every entry waits.
     - Critical
     - The probe waits ``max(miss_timeout, 4096)`` cycles, then the entry
       asks for a broadcast, which tile 0's sequencer sends as a catch-up
       (row 98).
     - Cluster test miss_lost_free (fails on the earlier RTL)
   * - 105
     - A miss whose requests are lost stops reissuing once eight
       generations are open, below ``MISS_CTRL.RETRIES``, and ends with an
       access fault that the ring would have answered.
     - Major
     - A sent miss is reissued at every expiry. A send whose generation is
       already open sets the entry's overflow, which counts every generation
       as open while the miss waits and frees the entry only at a newer
       tile epoch.
     - Cluster test miss_reissue_limit (fails on the earlier RTL)
   * - 106
     - Two data misses that reach their retry limit in one cycle add one
       ``MISS_RETRY_D`` event.
     - Minor
     - The L1 counts the requests answered at their limit in a cycle into a
       saturating count of waiting events and reports one a cycle.
     - Cluster test miss_retry_count (fails on the earlier RTL),
       ``test-l1d`` (timeout, follower_takeover)
   * - 107
     - Had an answer that empties the window also freed an overflowed
       entry, an aliased later generation would stay open, and its answer
       could reach the next miss at the same tile epoch.
     - Critical
     - An overflowed entry counts every generation as open and is freed
       only at a newer tile epoch.
     - ``FreeOnlySettled`` in ``wren_l1_miss_entries``, in every unit and
       cluster run; cluster test miss_reissue_limit overflows its entries
   * - 108
     - Epochs compare modulo 2^16. A request that stays inside its home
       while 32,768 or more broadcasts pass (fences to a silent tile, each
       with its catch-up) carries an issue epoch that compares as newer
       than a later allocation of its entry, so its answer could be taken.
     - Critical, outside legal load
     - None in the design. It is listed in the README's known issues.
     - No test
   * - 109
     - At the shipped timeout a probe that the home walks for longer than
       one miss timeout no longer holds its token, and a miss of the same
       tile that takes the token is discarded at the home with an
       ``UNEXPECTED`` record.
     - Minor
     - None. The interface specification (Admission) names this case, and
       the miss recovers through its timeout.
     - No test
   * - 110
     - A probe that waits in the miss output register while the ring
       refuses it keeps its entry and token, and misses of the tile to that
       home wait for a token with their timers stopped for as long as the
       link refuses.
     - Major, only while a link refuses
     - A request of an answered miss that waits for the ring is withdrawn
       from the output register unsent, and so is a probe that the ring has
       refused for a miss timeout, and each gives its token back. A
       withdrawn probe counts as sent, so the entry then asks for a
       broadcast.
     - ``miss_refused_ring``
   * - 111
     - Retry events of misses that fail in every cycle on three ports
       outnumber one recorded a cycle, and past 65,535 waiting events the
       rest are not counted.
     - Minor
     - None. The register description gives the limit.
     - No test
   * - 112
     - With the probe wait equal to a miss timeout below a probe's round
       trip, every drained entry asks for a broadcast, and fences wait
       behind the syncs.
     - Major
     - The probe waits at least 4,096 cycles.
     - ``test-l1d`` and ``test-l1i`` (answered_reuse one probe, timeout
       100)
   * - 113
     - With ``MISS_CTRL.TIMEOUT`` at 0 the token goes back when the first
       probe leaves, and a miss of the tile that takes it can be discarded
       at the home over the cap, or an entry freed after 4,096 cycles can
       send its next miss behind a probe still inside the home. With no
       timeout that miss is never sent again.
     - Major, only with the timeout off
     - None. The interface specification (Response bound) says that a
       timeout of 0 turns the bound off and that a discarded request is then
       never sent again.
     - No test
   * - 114
     - An entry freed by a broadcast while its probe is still walked at its
       home (a probe of a page that faulted walks again) sends its next miss
       to the same home behind that probe, and the new miss's requests are
       discarded until the probe is answered. Under legal load at register
       values whose retry limit is below two service times (TIMEOUT 30,000
       with RETRIES 15) it can end at its retry limit.
     - Major
     - None in the design. It is listed in the README's known issues.
     - No test
   * - 115
     - A first probe waiting in the miss output register keeps the token,
       so at a small timeout the token is handed on later than
       ``2 * miss_timeout + 32`` cycles after the answer.
     - Minor
     - The interface specification gives the hold as ``max(2 *
       miss_timeout + 32, miss_timeout + 80)``, which is unchanged at the
       shipped values. A probe that the ring refuses is withdrawn after
       one miss timeout (row 110).
     - No test
   * - 116
     - A first probe admitted at the home while the answer of an earlier
       request is on its way back is followed by a second probe, which the
       home discards behind the first, so the entry is freed only by a
       broadcast.
     - Minor
     - None. It costs one broadcast.
     - No test
   * - 117
     - A second probe that waits for a token keeps its entry from becoming
       stuck, so the entry is held for that wait as well.
     - Minor
     - The interface specification (Response bound) counts that wait in
       the time until the entry is free.
     - No test
   * - 118
     - A probe queued behind another miss in the output register while the
       ring refuses was thought to keep its token until that miss ends.
     - Not a fault of the design
     - A queued probe holds its token only while the hold after the answer
       runs, and takes a new one when it is loaded, so each hold is bounded.
     - No test
   * - 119
     - A miss for the tile's own slice waits in the L1's one miss output
       register behind a miss for a remote home that the ring refuses, and
       ends with an access fault at its retry limit although its home is
       healthy.
     - Major, only while a link refuses
     - None in the design. It is listed in the README's known issues.
     - No test
   * - 120
     - An entry freed by a broadcast while its probe is still in the output
       register would make the probe look like the next miss's request.
     - Not a fault of the design
     - An entry whose probe is in the output register is neither stuck nor
       free, so no broadcast frees it before the probe leaves.
     - No test
   * - 121
     - A stale request kept in the output register for a miss timeout after
       its miss was answered puts the probe, and the token hold, later than
       ``2 * miss_timeout + 32`` cycles after the answer.
     - Minor
     - A stale request for a remote home is withdrawn in the first cycle
       after the answer in which the ring does not take it.
     - ``miss_refused_ring``
   * - 122
     - A token that stays with an entry when it is freed would let one L1
       keep both tokens of a home for its next miss.
     - Not a fault of the design
     - A free entry that does not drain holds no token, and a new miss
       takes one through the turn of ``wren_rni``.
     - No test
   * - 123
     - A request withdrawn while the ring stop holds pass-through for it
       leaves the hold on with nothing offered, and with a miss timeout
       below the starvation count every probe under saturated pass-through
       traffic is withdrawn.
     - Minor
     - The hold lasts one cycle more at most, because the starvation count
       restarts when nothing is offered. A timeout that short already ends
       remote misses at their retry limit.
     - Assertion HoldOnlyWhileWaiting
