Microarchitecture
=================

A Wrentham-TLB tile (``wren_tile``) contains the instruction and data L1
TLBs, the ring interface, the L2 slice and its miss tracker, the walkers and
their walk caches, the memory port, the shootdown engine, and the error
record and register units. Each is a module of its own, and the sections
below give the signals between them. What is seen at the tile's own ports is
in the interface specification. Every type named here is declared in
``wren_pkg``.

Conventions
-----------

Every unit takes ``clk_i`` and ``rst_ni``. The tile's reset input is
synchronized once by ``wren_rst_sync`` and the synchronized reset goes to every
unit, so a unit never sees a reset that deasserts out of step with the clock.
The tile loads its ``tile_id_i`` strap into a register on every edge while
the synchronizer's reset copy is low, and every unit's ``tile_id_i`` is that
register, so the strap's port delay reaches no compare in the units.
Every unit takes ``parameter wren_cfg_t Cfg = WrenCfgDefault`` and reads its
sizes from it. Request and response structs are type parameters that default
to the package types named below.

A valid/ready pair transfers in a cycle where both are high. A ready never
depends combinationally on the valid of the same interface. A valid, once
raised, is held with its payload stable until the transfer, with the one
exception given under Ring interface for a copy of a cancelled broadcast.
Interfaces described as "always accepted" have no ready and the receiver must
take the transfer in the cycle it is offered.

The tile epoch (``epoch``) is the epoch of the last invalidation whose cleaning
has completed on this tile. ``epoch_valid`` is low from reset until the first
broadcast has been adopted. ``accept`` is high once ``epoch_valid`` is high and
the done of the tile's sync request has arrived. Epochs compare with
``epoch_newer`` (serial-number arithmetic over 16 bits).

Shared primitives
-----------------

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
   * - ``wren_fifo``
     - ``type data_t``, ``Depth``
     - ``push_valid_i``, ``push_ready_o``, ``push_data_i``, ``pop_valid_o``,
       ``pop_ready_i``, ``pop_data_o``, ``count_o``. Flop storage, output
       read from storage, no fall-through. ``push_ready_o`` is low when full.
   * - ``wren_rr_arb``
     - ``NumReq``
     - ``request_i[NumReq]``, ``grant_o[NumReq]`` (one-hot, combinational),
       ``advance_i`` (moves the priority past the granted requester)
   * - ``wren_ram_sp``
     - ``Words``, ``Width``
     - ``enable_i``, ``write_i``, ``addr_i``, ``wdata_i``, ``rdata_o``.
       Single port, read data in the cycle after the read, no write mask.
       Maps to ``fakeram7_256x256`` or ``fakeram7_64x256`` when
       ``WREN_ASAP7`` is defined, and to its own behavioural model otherwise.
   * - ``wren_secded_enc``
     - ``DataWidth``
     - ``data_i``, ``code_o``. Extended Hamming code, ``secded_checks``
       check bits.
   * - ``wren_secded_dec``
     - ``DataWidth``
     - ``code_i``, ``data_o`` (corrected), ``single_o``, ``double_o``
   * - ``wren_parity``
     - ``Width``
     - ``data_i``, ``parity_o`` (even parity)
   * - ``wren_err_merge``
     - ``type err_t``, ``CountWidth``
     - ``first_i``, ``second_i``, ``err_o``. Passes ``first_i`` when it is
       valid. A ``second_i`` event that meets a ``first_i`` event or held
       events is held, and held events are reported one a cycle in cycles
       without a ``first_i`` event. Until none is held, they carry the
       information of the first held event and the highest severity of the
       held events. Up to ``2**CountWidth - 1`` events are held, and a
       further one is dropped.
   * - ``wren_rst_sync``
     -
     - ``clk_i``, ``rst_ni``, ``rst_no`` (asynchronous assertion,
       two-flop synchronized deassertion), ``rst_copy_no`` (the same reset
       from a flop of its own)

Tile-wide signals
-----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Type
     - Meaning
   * - ``tile_id``
     - ``wren_tile``
     - ``logic [TileWidth-1:0]``
     - ring position, the ``tile_id_i`` strap registered while the tile is
       in reset
   * - ``epoch``, ``epoch_valid``
     - ``wren_sdn``
     - ``logic [EpochWidth-1:0]``, ``logic``
     - tile epoch
   * - ``accept``
     - ``wren_sdn``
     - ``logic``
     - lookups may be accepted
   * - ``ctrl``
     - ``wren_csr``
     - ``wren_ctrl_t``
     - timeouts, retry limits and enables
   * - ``inject``, ``inject_done``
     - ``wren_ras``, units
     - ``wren_inject_t``
     - one-shot fault injection: an armed bit stays high until the unit
       pulses its done bit after flipping one stored or transmitted bit

Every unit that detects an error drives a ``wren_err_t`` per error source
(``err_*_o``), valid for one cycle per event, to ``wren_ras``. Every unit that
counts an event drives a pulse to ``wren_csr`` through ``wren_events_t``, or
a count where one cycle can hold several events.

L1 TLBs (wren_l1i, wren_l1d)
----------------------------

Both are built from one module, ``wren_l1``, with a parameter for the number
of lookup ports (one for instruction, two for data), the entry count and the
miss-buffer depth. The data TLB's miss buffer has 16 entries. A walk holds
its entry for about 95 cycles under load on eight tiles while the walkers
keep up (``walk_rate_slices`` in ``test-top8``), and at that time eight
entries would not keep enough misses in flight from a tile to load every
slice's walkers (see Walk rate in the verification document).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``lookup_valid_i``, ``lookup_ready_o``, ``lookup_req_i``
     - in/out/in
     - per port, ``wren_lookup_req_t``
     - core lookup
   * - ``lookup_rsp_valid_o``, ``lookup_rsp_ready_i``, ``lookup_rsp_o``
     - out/in/out
     - per port, ``wren_lookup_rsp_t``
     - core response, one per request
   * - ``miss_valid_o``, ``miss_ready_i``, ``miss_req_o``
     - out/in/out
     - ``wren_l2_req_t``
     - miss to ``wren_rni``
   * - ``fill_valid_i``, ``fill_i``
     - in
     - ``wren_l2_rsp_t``
     - response from ``wren_rni``, always accepted
   * - ``issue_ok_i``
     - in
     - ``logic [num_tiles-1:0]``
     - per home tile, a miss without a token may take one
   * - ``tokens_used_o``
     - out
     - ``logic [num_tiles-1:0][TokenCountWidth-1:0]``
     - per home tile, entries holding a token, registered
   * - ``token_wanted_o``, ``token_taken_o``
     - out
     - ``logic [num_tiles-1:0]``
     - per home tile, an entry waits for a token, decoded from the entry
       registers, and an entry took one in the last cycle, registered
   * - ``clean_valid_i``, ``clean_start_i``, ``clean_i``
     - in
     - ``wren_l1_clean_t``
     - cleaning window from ``wren_sdn``
   * - ``epoch_i``, ``accept_i``, ``tile_id_i``, ``ctrl_i``
     - in
     -
     - tile-wide
   * - ``inject_i``, ``inject_done_o``
     - in/out
     - ``logic``
     - parity fault injection
   * - ``err_parity_o``, ``err_retry_o``
     - out
     - ``wren_err_t``
     - parity event, retry-limit event
   * - ``lookup_event_o``, ``miss_event_o``
     - out
     - per port
     - counter pulses
   * - ``release_valid_o``, ``release_epoch_o``, ``release_count_o``
     - out
     - ``logic``, ``logic [EpochWidth-1:0]``,
       ``logic [ReleaseCountWidth-1:0]``
     - releases of tagged fills, their ``epoch`` and number (1 to 3),
       registered
   * - ``resync_o``
     - out
     - ``logic``
     - an answered entry waits for a broadcast (see Window of unanswered
       generations), registered

A lookup is accepted and compared in cycle 0, and a hit or a fault found
there is answered in cycle 1. A miss takes the cycles below. While the lookup
is compared, its page is also compared with every miss-buffer entry in use
and with the misses about to allocate, and the result is registered. In
cycle 1 the first new miss of the cycle whose page matched nothing is
presented on ``miss_req_o`` directly from the lookup-stage register, while it
allocates its entry. The request is built from the first new miss of the
cycle even when it cannot go direct, so the token offer reaches only
``miss_valid_o``, and the ring interface's home hash and the slice's
admission lookup start from flops. If ``wren_rni`` does not take it in cycle 1, the miss
output register holds it from cycle 2. Any other miss allocates or merges into an
entry in cycle 1 and issues through round-robin arbitration into the miss
output register, so it is presented one cycle later.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Miss path
   * - 0
     - lookup, miss found, page compared with the miss buffer
   * - 1
     - entry allocated, ``miss_valid_o`` high (new page)
   * - F
     - ``fill_valid_i`` high, answer written into the entry, install registered
   * - F + 1
     - ``lookup_rsp_valid_o`` high with the answer, entry written into the array

An answer waiting in the miss buffer is driven onto ``lookup_rsp_o`` past an
empty response register. When the core does not take it, it moves into the
response register and is held there. Lookups are not accepted while an answer
waits. With the slice's response 5 cycles after the miss handshake, and one
more cycle in the local fill register of ``wren_rni``, a local L1 miss is
answered in cycle 8, the bound of the interface specification (cluster test
``latency``).

Lookups, fills and cleaning:

* Each miss-buffer entry holds the issue epoch (``epoch_i`` at allocation),
  the latest matching invalidation epoch, a generation count and a timeout.
* ``clean_start_i`` pulses in the first cycle of a cleaning window. In that
  cycle every matching entry is invalidated. While ``clean_valid_i`` is high,
  every miss-buffer entry whose context matches the operands, existing or
  allocated during the window and whatever its address, takes
  ``clean_i.epoch`` as its latest matching invalidation. Cleaning has priority
  over lookups.
* A fill is checked against the open window in the cycle it arrives, the
  window's first cycle included, so a fill read before the window is dropped
  even when it arrives together with ``clean_start_i``. A miss that allocates
  in that cycle is marked like the others. The marks are recorded in the
  entries, so a window of one cycle is enough.
* A translation that waits in the miss buffer in a cycle of a matching window,
  and is not taken in that cycle, is recalled and issued again as a new miss.
  The recall is registered, so that the cleaning match, which comes late in
  the cycle, does not run on through the restart logic. In the next cycle the
  answer is held back from its port, and the entry enters ``MissIssue`` at the
  end of that cycle. A recalled answer is therefore never handed out after
  the cycle of the match. A waiting fault is not recalled.
* A fill counts for an entry only when its generation lies in the entry's
  window of unanswered generations and its ``issue_epoch`` is not older than
  the allocation (see Window of unanswered generations). A fill of an
  earlier generation of the window still answers the miss, in whichever
  state its reissue is (queued, in the miss output register or sent),
  because a slice that is slower than the timeout would otherwise never
  answer in time. Its ``issue_epoch`` must not be newer than the entry's,
  and its ``epoch`` not older than its ``issue_epoch`` or the latest
  matching invalidation. The reissue then goes out unanswered. A fill of the
  current generation is dropped, and the miss reissued with the next
  generation, when its ``issue_epoch`` differs from its entry's issue epoch,
  or when its ``epoch`` is older than the entry's issue epoch or its latest
  matching invalidation. A fill that names a sent miss (``MissWait``) but
  does not count for it shows that the home has just let go of an earlier
  request of the entry, which may have made it discard the current one, so
  the miss is reissued at once while its window has room. Any other fill is
  ignored.
* An earlier generation's fill whose ``issue_epoch`` passes the check above
  but whose ``epoch`` is older than its ``issue_epoch`` or the latest
  matching invalidation is dropped as well. When the miss was sent
  (``MissWait``), it is reissued at once with the next generation, keeping
  its token and its retry count. The home may have discarded the current
  generation while the earlier one was inside, and the earlier one's
  response has now left the home, so the reissue is admitted. When a
  reissue is still queued or in the miss output register, the dropped fill
  changes nothing, and that reissue goes out as it is.
* Every entry in use runs its own timeout from allocation until it is
  answered and restarts it only when it expires, through reissues, recalls
  and changes of leader alike (a ``miss_timeout`` of 0 turns the timeout
  off). The timer stands still only while the entry is queued for issue
  (``MissIssue``) without an admission token and ``issue_ok_i`` is low for
  its home (see below). A follower holds no token and keeps its timer
  running, because its leader may hold the home's last one. Each expiry
  counts a retry, and reissues the miss when it was sent. A miss that is
  queued, held in the miss output register or following a leader only
  counts the retry. The expiry after ``ctrl.miss_retries`` retries answers
  the entry with an access fault, one entry a cycle. A request already
  in the miss output register is still sent. Its fill answers nothing but
  still settles the entry's window (see Window of unanswered generations,
  and Admission tokens for the token it holds).
* Followers of an entry that reaches its limit keep their own retries. Those
  whose own limit expires in the same cycle are answered with it. The
  lowest-numbered of the others takes over the page and is
  issued with the next generation, and the rest follow it. A follower that
  is issued again as its own miss after a fill also keeps its retry count.
* Every request answered at its limit is a fatal retry event. The number of
  them in a cycle is registered, added to a saturating 16-bit count of
  waiting events, and ``err_retry_o`` raises one event a cycle while the
  count is not zero, with the entry and page of the last miss that reached
  its limit.
* An entry is offered to issue arbitration only in ``MissIssue``, which it
  enters at allocation or through ``restart`` (a reissue, a dropped fill, a
  recall, its own miss or a takeover). It leads its page from then, or from
  a direct issue, until it is answered.
* A miss is issued and reissued with the newer of the tile epoch and its
  latest matching invalidation as its issue epoch, so that the home slice
  holds it until its own cleaning is done.
* Misses merge by page and context, the context being each stage's mode, ASID
  and VMID, and the walk enables (ADUE and PBMTE). A request under
  other enables walks on its own, because its own enables decide whether a
  clear A or D bit is set or faults. A fill answers every merged request,
  and also a miss of its page that allocates in the cycle the fill is
  accepted, which could otherwise only walk the page again. A
  request whose access fails a G-stage permission of the filled translation,
  or a store whose D bit is clear at either stage, is issued again as its own
  miss. A VS-stage permission failure is answered as a page fault. A fault
  answers only the requests whose access needs match the request that was
  issued, and the others are issued again as their own misses.
* A G-stage permission failure on a hit is a miss, so that the walk reports
  the faulting guest physical address.
* A guest page fault answers with ``fill_i.gpa`` unchanged when
  ``fill_i.implicit_access`` is set, because it is then the address of the
  faulting VS-stage PTE. Otherwise the answer combines the guest page number of
  ``fill_i.gpa`` with the request's own page offset.
* Address fences match entries at the larger of the entry's size and its
  VS-stage leaf size (``vs_size``), never at the combined size alone.
* A fill with ``fill_i.hold`` set releases the hold when it is accepted
  (installed, or answering a fault), when it reports a fault, and when its
  entry is not in ``MissIssue``, ``MissOut`` or ``MissWait``. An entry in one
  of those states that cannot take it (another generation, ``fill_drop`` or
  ``late_drop``) owes the release instead: ``owed_q`` and ``owed_epoch_q``
  keep one owed release for each entry, a later one replacing it, and an
  entry in ``MissWait`` is issued again at once, keeping its token. The
  entry's next fill, of any kind, or its retry limit sends the owed release,
  and a reset drops it.
* Up to three releases meet in a cycle: the fill's own, the owed release of
  the fill's entry and that of the entry at its retry limit. The three are
  registered as they are decided, so that the fill decision does not run on
  into the epoch compares. The newest epoch among them is given on
  ``release_epoch_o`` with the number that carry it on ``release_count_o``
  two cycles after the fill, and the older ones are dropped, because their
  hold has ended.

Window of unanswered generations:

A home admits a request of an L1 entry only while no other request of the
entry is inside it, and answers each request that it admits once. The
requests of an entry reach its home in the order they are sent, and the
home's answers come back in the order they leave it. An answer therefore
settles its own request and every request of the entry sent before it:
those were answered earlier, discarded by the home, or lost. Every request
of one allocation goes to one home.

* Each entry keeps the oldest generation that may still be answered
  (``open_q``) and the number of generations from it to the newest one sent
  (``unanswered_q``, 0 to 8). The send on the miss port (``send_valid_i``,
  with the entry and generation of the flit) and a fill that counts for the
  entry update them in the same cycle, the fill first: a fill of generation
  ``x`` leaves ``open = x + 1``, and a send of generation ``s`` then leaves
  ``s - open + 1`` generations, or 1 with ``open = s`` when none was left.
* A generation is assigned at every allocation, restart, reissue and probe.
  A send whose generation lies inside the window names two requests that
  may still be answered, so it sets the entry's ``overflow_q``. An overflowed entry counts every generation as open until
  it is freed by a newer epoch. While its miss waits this is harmless,
  because every request of the miss asks for the same page.
* An entry is free for a new miss only when its window is empty, it is not
  overflowed and nothing of it waits to be sent (``drain`` is high while it
  is answered and one of these holds). So no answer of an earlier miss of
  the entry can reach a later one.
* Once its answer is taken, an entry that waits sends its request again as
  a probe, with the next generation and its own issue epoch. The probe
  reaches the home after every earlier request, so its answer settles the
  window. The answer is not installed and answers nothing. A fill of an
  earlier generation that settles part of the window after the probe left,
  within half the probe wait, sets ``rearm_q``, and the entry sends a second
  probe, because the home may have discarded the first behind that request.
  No third probe is sent, because each probe sent while the last is still
  walked would be discarded in turn, and so on for ever. The token hold and
  the probe wait both run from the first probe.
* An entry is stuck when its probes have been out for ``max(miss_timeout,
  4096)`` cycles (the probe wait) without the window emptying, or, once the
  answer is taken,
  when it is overflowed or its window is full so that no probe can be told
  apart. It then raises ``resync_o``. The shootdown engine of a tile other
  than tile 0 sends a sync when both of its slots are idle, and that of tile
  0 a catch-up broadcast (see Shootdown engine). When the tile epoch is
  newer than the entry's issue epoch, which is that of its newest request,
  the entry empties its window and clears ``overflow_q``, so it is free. Its
  next allocation counts only fills issued at the tile epoch of that
  allocation or later.

Admission tokens:

The miss buffer is the tile's ledger of admission tokens. A request is sent
to its home slice only by an entry that holds a token for that home, so the
home can always take it on arrival (see Ring interface). Each entry stores
its home tile (``home_hash`` of the page and VMID, worked out at allocation)
and a token bit.

* An entry without a token takes one in the cycle it is selected to issue,
  by the direct path or by arbitration, and only when ``issue_ok_i`` is high
  for its home. An entry that already holds a token (a reissue) is always
  eligible. At most one entry takes a token in a cycle, so arbitration offers
  no entry without a token while the direct path issues.
* The entry keeps the token through every reissue, including one on a
  dropped fill of an earlier generation, until it is answered, by a fill or
  at the retry limit. A follower holds no token, and an entry that issues
  again as its own miss after a fill, or after a recall, takes a new one.
* An entry whose request still waits in the miss output register keeps its
  token until the request leaves, and is not allocated again before then,
  because the home counts that request as inside once it is sent.
* The output register counts the cycles its request has been presented and
  notes whether it holds a probe. For a remote home, a request of an entry
  that no longer waits for an answer is withdrawn at the end of the first
  cycle in which it is not taken, and a probe at the end of the cycle in
  which it has been presented for ``miss_timeout`` cycles without being
  taken. A withdrawal never falls in a cycle in which the ring takes the
  request, and it is not counted as sent. The entry then holds its token only while its hold after
  the answer runs. A withdrawn first probe counts as the first probe, so
  the entry asks for a broadcast when the probe wait has passed since its
  answer. ``wren_rni`` holds no state for a ring request that is not taken
  (its ring turn moves only on a take), so only a request for the local
  slice, which the local pick locks, must stay presented until taken. The
  ring stop's starvation count restarts when nothing is offered, so a hold
  for a withdrawn request lasts one more cycle at most.
* An answered entry whose window is not empty keeps its token for
  ``miss_timeout`` cycles after its answer and after its first probe leaves,
  because a request of it may be inside the home, and then gives it back. A probe
  without a token takes one like a miss. With a ``miss_timeout`` of 0 the
  token goes back with the answer.
* The token register keeps a token that is given back for one cycle more,
  and the held token bit is decided from it and the registered entry state:
  the entry is in ``MissIssue``, ``MissOut`` or ``MissWait``, its request is
  in the output register and not withdrawn, or its hold after the answer
  still runs. The hold
  is compared with the ``miss_timeout`` of the cycle before, so the held bit
  is exactly the one that deciding from the next state would register, and
  no fill of the cycle reaches the token register.
* ``tokens_used_o`` counts the held token bits and the token taken in the
  cycle, so a token taken in a cycle is counted from the next cycle on, and
  a token given back is counted for one cycle more. The next state of the 16
  data miss entries is too deep to count within the cycle.
* ``token_wanted_o`` is decoded from the registered state and held token
  bits of the entries, so it is high in the cycles in which an entry is in
  ``MissIssue`` without a token. No fill or cleaning check of the cycle
  reaches it.

Ring interface (wren_rni)
-------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``imiss_valid_i``, ``imiss_ready_o``, ``imiss_i``
     - in/out/in
     - ``wren_l2_req_t``
     - L1I misses
   * - ``dmiss_valid_i``, ``dmiss_ready_o``, ``dmiss_i``
     - in/out/in
     - ``wren_l2_req_t``
     - L1D misses
   * - ``itokens_used_i``, ``itoken_wanted_i``, ``itoken_taken_i``,
       ``dtokens_used_i``, ``dtoken_wanted_i``, ``dtoken_taken_i``
     - in
     - per home tile
     - the token ledgers of the L1I and the L1D
   * - ``iissue_ok_o``, ``dissue_ok_o``
     - out
     - ``logic [num_tiles-1:0]``
     - per home tile, the L1 may take a token
   * - ``ifill_valid_o``, ``ifill_o``, ``dfill_valid_o``, ``dfill_o``
     - out
     - ``wren_l2_rsp_t``
     - responses steered to the L1 that asked
   * - ``local_req_valid_o``, ``local_req_ready_i``, ``local_req_o``
     - out/in/out
     - ``wren_l2_req_t``
     - misses homed on this tile, to ``wren_l2s``
   * - ``ring_req_valid_o``, ``ring_req_o``
     - out
     - ``wren_l2_req_t``
     - requests ejected from the ring at the input buffer head, always
       accepted
   * - ``slice_rsp_valid_i``, ``slice_rsp_ready_o``, ``slice_rsp_i``
     - in/out/in
     - ``wren_l2_rsp_t``
     - slice responses, local or remote by ``requester.tile``
   * - ``inv_tx_valid_i``, ``inv_tx_ready_o``, ``inv_tx_i``
     - in/out/in
     - ``wren_inv_msg_t``
     - invalidation-class injection from ``wren_sdn``
   * - ``inv_rx_valid_o``, ``inv_rx_o``
     - out
     - ``wren_inv_msg_t``
     - invalidation-class ejection, always accepted
   * - ``ring_out_o``, ``ring_out_credit_i``, ``ring_in_i``,
       ``ring_in_credit_o``
     -
     - ``wren_ring_flits_t``, ``wren_ring_credits_t``
     - the tile's ring ports
   * - ``link_ready_o``, ``up_link_ready_i``, ``down_link_ready_i``
     -
     - ``logic``
     - link-ready
   * - ``link_rst_ni``
     - in
     - ``logic``
     - a copy of ``rst_ni`` with its own flop, sampled by the link reset
       synchronizer
   * - ``inject_i``, ``inject_done_o``
     - in/out
     - ``logic [2:0]``
     - flit parity injection per class (bit 2 request, bit 1 response, bit 0
       invalidation), flipping parity bit 0 of the next flit sent
   * - ``err_req_o``, ``err_rsp_o``, ``err_inv_o``
     - out
     - ``wren_err_t``
     - parity drops per class

Routing and the ring:

* A miss goes to ``home_hash(vpn, vmid)`` where ``vmid`` is
  ``stage2.vmid`` for a guest request and zero otherwise. A local home goes
  to ``local_req``. A remote home is written straight into the request
  output register.
* Unicast flits are ejected at ``dst``. An invalidation flit with ``bcast``
  set is ejected at every stop and forwarded until it returns to ``src``,
  where it is removed.
* Local injection into a class needs two downstream credits, pass-through
  needs one, so that a class always keeps a free slot on the ring.
* Every class is ejected at its destination as soon as the flit reaches the
  head of the input buffer. The slice takes every request that it is
  offered (see Admission tokens).
* The request and response stops are built with ``Broadcast`` off. A flit of
  these classes is either ejected or forwarded, never both, so its ejection
  does not wait for the pass grant. The grant depends on the local
  injection, and for requests that comes late in the cycle from the L1 miss
  path, which would otherwise run on through the slice's admission into the
  MTQ's reservation count.
* While a broadcast copy offered on ``inv_tx_i`` waits, ``wren_sdn`` may
  rewrite it once into its catch-up form (``sync`` set, ``origin`` and
  operands zero, every other field unchanged), after the sequencer has taken
  a cancel of that broadcast. This is the only change of an offered payload
  in the tile, and ``InvTxHeld`` allows nothing else. The stop reads the flit
  and computes its parity only in the cycle in which it injects it, so the
  rewritten copy leaves with correct parity.
* Fills and invalidation messages taken off the ring pass through an ejection
  register, so they reach the L1 or ``wren_sdn`` one cycle after the input
  buffer. A local fill passes through a register of its own and reaches the
  L1 one cycle after it leaves the slice. The slice's response leaves its
  merge late in the cycle, and the L1's fill checks need most of a cycle,
  so the two are not timed in one cycle. A local response waits while a
  ring response for the same L1 is ejected, because both would reach that
  L1 in the next cycle.
* ``imiss_ready_o`` and ``dmiss_ready_o`` depend on the miss's home, and
  ``slice_rsp_ready_o`` on the response's requester, but never on their own
  valid. ``local_req_ready_i`` must not depend on ``local_req_valid_o``.
* The sender registers incoming credits, which makes the credit loop five
  cycles and is why the buffer has six slots.
* Each stop counts the cycles its local flit waits (``wait_q``) and records
  the downstream credits of the last eight cycles (``recent_q``). From the
  16th cycle of waiting it holds pass-through while ``recent_q`` shows two
  credits. A hold keeps a free slot of the class in place, and on a full ring
  that slot may be the class's only one. Because a hold ends within eight
  cycles of the downstream stop returning no more credits, a ring in which
  nothing moves has no hold in force, and the two-credit rule keeps it free
  of deadlock.
* Flit valids, credit returns and ``link_ready_o`` are flops in a link reset
  domain, whose reset ``wren_rst_edge_sync`` samples on both edges. It
  samples ``link_rst_ni``, which the tile drives from ``rst_copy_no`` of its
  reset synchronizer, so the sampled path starts at a flop with few loads
  (this synchronizer and the load enable of the registered ``tile_id``) and
  not on the tile-wide reset net. Their
  next state is low from the moment the stop's own reset asserts, so they
  clear at the first edge even before the link reset arrives.
  ``link_ready_o`` follows the stop's internal link-ready one cycle later.
  A stop counts credits and returns them only while both are high, because a
  credit that was in flight across a short reset would otherwise be counted
  by the sender and owed again by the receiver.

Admission tokens:

Each tile holds a fixed number of admission tokens for every home slice, and
a miss is sent only with one. Every home can then take each request as it
arrives, and a request never waits on the ring for a busy slice. With
``E = mtq_entries`` and ``N = num_tiles``, a tile holds ``T = E / N`` tokens
for each other home and ``L = E - (N - 1) * T`` for its own slice, so the
requests that can be inside one slice add up to at most ``E``.

.. list-table::
   :header-rows: 1

   * - Build
     - ``E``
     - ``N``
     - ``T``
     - ``L``
   * - Shipped
     - 16
     - 8
     - 2
     - 2
   * - Two-tile testbench
     - 16
     - 2
     - 8
     - 8
   * - Layout
     - 8
     - 8
     - 1
     - 1
   * - Formal
     - 2
     - 2
     - 1
     - 1

A build must have ``mtq_entries`` of at least ``num_tiles``, which an
elaboration assertion checks, so that every home has a token.

The L1I and the L1D share a tile's tokens. For each home, ``wren_rni``
subtracts both L1s' ``tokens_used`` from the cap (``L`` for the own tile,
``T`` otherwise, saturating at zero) and offers a token to both L1s while two
or more are free. The last free token is offered only to the L1 named by a
per-home turn register, so the two L1s never take it in the same cycle. The
turn passes to the other L1 when its holder takes a token for that home, or
when its holder does not want the home and the other does.

Three rules keep the ring free of deadlock:

1. Responses and invalidations are always ejected, because every response
   has its miss-buffer entry and the shootdown engine always has room for
   the messages addressed to it.
2. Requests are always ejected at their home on arrival, into an admission
   queue that has room for every token of the other tiles, or are dropped
   there when their requester is over its cap. Nothing in the request class
   waits on the slice or the MTQ.
3. Nothing that a walk needs uses the ring.

Tokens are not ring credits. The ring's own rules (two downstream credits to
inject, one to pass through, the starvation hold, and the credit recovery at
link-ready) apply to every flit as well, and a link reset leaves the tokens as
they are.

L2 slice (wren_l2s) and miss tracker (wren_mtq)
-----------------------------------------------

``wren_l2s`` holds the pipeline and the arrays. ``wren_mtq`` holds the miss
entries, the merge logic, the epoch wait and walk dispatch. Their private
interface is listed below with the directions seen from ``wren_l2s``. The
matching ``wren_mtq`` port has the same name with the opposite suffix.

``wren_l2s`` is built from the submodules below. Each is instantiated once per
slice, except ``wren_l2s_way``, which is instantiated once per way.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``wren_l2s_input``
     - the local miss queue, the admission queue of ring requests and the
       alternation between local and ring requests
   * - ``wren_l2s_admit``
     - one inside bit per requester miss-buffer entry, the per-tile caps and
       the drop record
   * - ``wren_l2s_clean``
     - the cleaning engine: the command register, the probe set or scan
       counter of the next step, and the count of steps still in the pipeline
   * - ``wren_l2s_way``
     - one way's RAM, its SECDED decoder and its tag and fence compare
   * - ``wren_l2s_state``
     - the valid, large, guest and global flags and the PLRU bits
   * - ``wren_l2s_rsp``
     - the queue of responses answered from the array and the merge with
       MTQ answers onto ``rsp_o``

.. list-table::
   :header-rows: 1

   * - Port (wren_l2s to wren_mtq)
     - Dir
     - Type
     - Meaning
   * - ``resv_take_o``
     - out
     - ``logic``
     - a local or ring request took a reservation at arbitration
   * - ``resv_return_o``
     - out
     - ``logic``
     - a response answered from the array has left ``rsp_o``, and its
       reservation is returned
   * - ``resv_avail_i``
     - in
     - ``logic``
     - registered, at least one reservation is free
   * - ``outcome_valid_o``, ``outcome_o``
     - out
     - ``wren_walk_req_t``
     - lookup outcome, registered at the end of cycle 5: a miss or hold of a
       new request, or any outcome of a replay. ``entry`` names the replayed
       entry, and ``victim_valid`` and ``victim_way`` name the way that a
       failing hit's fill overwrites.
   * - ``outcome_replay_o``, ``outcome_hold_o``, ``outcome_hit_o``
     - out
     - ``logic``
     - the lookup replayed ``outcome_o.entry``, its request is newer than the
       tile epoch, or the replay was answered from the array
   * - ``replay_valid_i``, ``replay_ready_o``, ``replay_entry_i``,
       ``replay_req_i``
     - in/out/in/in
     - ``logic [MtqIndexWidth-1:0]``, ``wren_l2_req_t``
     - a held request released into the pipeline, from a register
   * - ``answer_valid_i``, ``answer_ready_o``, ``answer_i``
     - in/out/in
     - ``wren_l2_rsp_t``
     - responses built from walk results, from a register

``wren_mtq`` also has these ports to the rest of the tile.

.. list-table::
   :header-rows: 1

   * - Port (wren_mtq)
     - Dir
     - Type
     - Meaning
   * - ``hold_valid_i``, ``hold_requester_i``
     - in
     - ``logic``, ``wren_requester_t``
     - tag enable (``walk_hold_o`` of ``wren_ptw`` and ``walk_held_o`` of
       ``wren_sdn``), and the dispatching requester of the walk to tag,
       sampled at the asking cleaning
   * - ``held_valid_o``, ``held_count_o``, ``held_epoch_o``
     - out
     - ``logic``, ``logic [HoldCountWidth-1:0]``, ``logic [EpochWidth-1:0]``
     - registered pulse after the last answer of a held walk, with the
       number of answers tagged and the walk's start epoch

The reservation count is the number of free entries less the reservations
held. A miss turns its reservation into an entry. A merge returns it at once.
A hit returns it when its response leaves ``rsp_o``, so the response queue of
``mtq_entries`` responses never overflows. A replayed entry that is answered
from the array is freed but keeps its reservation until the response leaves.

A miss merges into an entry that is queued or walking, for the same 4 KiB
page, ``stage1``, ``stage2``, ``enables`` and ``needs.virt``, when a free merge
slot exists (one per entry). A store merges only behind a store walk. A request
merges behind a walk already dispatched only if its epoch is not newer than the
tile epoch at dispatch. An entry that has been queued again for a redo (see
below) is closed and takes no new merges. Without a merge the miss keeps its
own entry and is dispatched.

An L1 miss has at most one requester in the MTQ, in an entry or in a merge
slot. The slice admits no request of an L1 miss entry while an earlier
generation of it is inside (see Admission below), so a reissue never meets its
earlier generation here, and the MTQ does not look for one.

On a walk result the entry answers its dispatching requester with the result,
then each merged requester, one a cycle. The result serves a merged requester
as it is when the requester has the dispatching requester's needs, or when
the result is a fault with ``fault_shared`` set. Otherwise the requester is
judged on its own access against the result's translation, which is present
when the walk succeeded or when the walker set ``leaf_valid`` with its fault.
The checks run in the order of the privileged specification, and the first
that fails decides:

.. list-table::
   :header-rows: 1

   * - Check against the result's translation
     - Answer to the merged requester
   * - no translation in the result
     - dispatched again
   * - VS-stage (or single-stage) permission fails
     - page fault
   * - store, VS-stage D clear, ``vs_adue`` (``adue`` for ``virt`` = 0) clear
     - page fault
   * - store, VS-stage D clear, ADUE set
     - dispatched again
   * - G-stage permission fails
     - guest page fault with the result's ``gpa``
   * - store, G-stage D clear, ``adue`` clear
     - guest page fault with the result's ``gpa``
   * - store, G-stage D clear, ``adue`` set
     - dispatched again
   * - every check passes
     - the translation, no fault

A two-stage result that holds a translation carries the final guest-physical
page in ``gpa`` for the G-stage rows. A requester is dispatched again only
when its answer depends on a walk that its own access needs and the result
does not hold: an A or D update, or a translation that the walk never reached.

The entry takes a store among the requesters dispatched again first, because
a store walk sets D and its result then serves the loads. The others stay
merged behind that walk. Every answer from a result carries the walk's start
epoch, so the L1's epoch checks and the no-fill restart of a walk apply to
each merged requester as to the dispatching one.

Dispatch takes queued entries in the order in which they were queued, and a
redo is queued behind every entry queued before it. An age matrix of 16 by 16
flops keeps the order, and the oldest queued entry is found in one cycle. A
queued entry therefore waits only for the other 15 entries of the MTQ, which
include the up to four entries already walking, four walks at a time. It is
dispatched within 4 walk times, whatever stream of new misses, reissues and
redos arrives after it, and its walk ends within 5 walk times of being queued.
A new miss that finds no entry queued goes straight into the dispatch
register, and the register is loaded again in the cycle that a walker takes
it. Because a closed entry takes no new requesters and every walk answers its
dispatching requester, an entry is queued again at most once for each of its
merged requesters. A merged requester is usually dispatched again at most
once, because a redo walk for a store sets D and every later check of the
entry is then decided. It waits for more than one redo only when a redo walk
faults before it reaches a translation (a VS-stage permission fault of a
two-stage walk, a leaf with A clear, or a fault in an A/D update) or when the
page tables change between walks, and then for at most one redo for each
requester ahead of it in the entry. Finished walks are taken for answering
round-robin, and an entry answers at most 17 requesters.

The highest walker of the slice is the reserve walker (see Walkers), which
gives back a walk that a broadcast marks. A result with ``requeue`` set
returns its entry to the queue at its age, with its merge slots, and flags
it as requeued until the entry takes a new miss or a redo. The dispatch
register takes the oldest queued entry as before, and ``walk_requeued_o``
tells the walkers whether that entry was requeued. While the dispatch
register holds a requeued entry that no walker takes, the reserve register
is loaded with the oldest queued entry that is not requeued and offered on
``reserve_valid_o``. Only one of the two registers is loaded in a cycle.
An entry in the dispatch register that is not requeued is older than every
entry that the reserve register could take, and the reserve walker takes it
from there. Without a requeued entry the reserve register stays empty, and
dispatch is as described above.

Admission comes ahead of dispatch. A local miss and a ring request each need
a free reservation at arbitration, and local and ring requests alternate when
both wait. A request is never refused once it has a reservation, because a
miss turns its reservation into an entry, so the order of admission is the
order of arbitration.

Array responses and MTQ answers alternate on ``rsp_o`` when both wait, and
the choice is held while ``rsp_ready_i`` is low.

A walking entry whose dispatching requester equals ``hold_requester_i``
while ``hold_valid_i`` is high is marked held until its last answer. Every
answer of a held entry has ``hold`` set, to the dispatching requester and to
each merged requester answered from the result. A merged requester that is
dispatched again is not tagged, because it is answered by a later walk of
its own, which counts its own restarts. With the last answer the entry
reports the number it tagged on ``held_count_o``, which the shootdown engine
sends to the sequencer. The count's 5 bits (``HoldCountWidth``) cover the
dispatching requester and every merge slot of one entry. Array responses
never have ``hold`` set.

``hold_requester_i`` names one walk, which ``wren_ptw`` samples when a
cleaning marks its named held walker and will restart it. It does not change
until the next such mark, so only the walk that the asking broadcast
restarted is tagged, and its count and releases carry that broadcast's epoch.
The tag enable falls at a cleaning that does not ask, at that walk's count
and when no walker is held. A held walk that is not named is restarted by
every broadcast that marks it, with no hold for it, until the name reaches
it. The name moves only when the named walk ends, so it reaches every held
walker of the slice after at most ``walkers - 2`` named walks, each of which
answers in the hold that follows its restart.
Admission:

* The slice keeps one inside bit for every miss-buffer entry of every tile,
  its own included (``num_tiles * (l1i_miss_entries + l1d_miss_entries)``,
  160 in the shipped build). A bit is set when its entry's request is
  admitted, and cleared when any response for that tile, port and entry
  leaves ``rsp_o``, whatever its generation.
* A request whose entry bit is already set is not admitted and makes no
  record. It is a reissue while an earlier generation is still inside, and
  the L1 takes that generation's answer as a late fill.
* A request from a tile whose set bits already number its cap (``T``, or
  ``L`` for the own tile) is dropped and recorded as uncorrected on
  ``err_admit_ring_o`` or ``err_admit_local_o``, with info bit 9 set, bit 8
  set for a local request, and bits 7:0 holding the requester's tile, port
  and entry. A ring drop and a local drop in one cycle give one event on
  each. This happens only after a requester reset or a retry-limit answer
  left an old request inside, and the L1 entry recovers through its
  timeout. The tile merges the two with a ``wren_err_merge`` that reports
  the ring drop first and holds the local one. A second ``wren_err_merge``
  shares the ``UNEXPECTED`` record with the shootdown engine, reporting the
  shootdown engine's event first and holding the admission event.
* The per-tile caps are registered from the next state of the bits, so the
  compare on the arriving request reads flops only. The local miss reaches
  the slice late in its cycle, through the L1's direct issue and the ring
  interface's choice, so it is kept off the count. A local request is looked
  up among the own tile's bits, which the registered ``tile_id`` selects
  (``LocalRequesterOwn`` asserts that it names that tile). Each tile's count
  is made without the local admission, both outcomes of the own tile's cap
  are compared ahead, and the admission only selects one of them.
  ``CapsMatchBits`` asserts in every cycle that each cap register equals the
  compare of its tile's bits.
* Admitted ring requests enter the admission queue of ``(N - 1) * T``
  entries (14 shipped), which holds every token of the other tiles and
  never fills. A request that arrives to an empty queue while the lookup
  slot is free goes straight to arbitration, so a remote hit takes no extra
  cycle. Local requests that are admitted enter the two-entry local queue,
  and the local handshake is the only one with a ready.
* The heads of both queues are taken only with a free MTQ reservation
  (``resv_avail_i``) and a valid tile epoch. While the epoch is not valid,
  after a reset, the admission queue goes on taking ring requests and the
  slice looks up none of them.
* Because the admitted requests of all tiles number at most
  ``mtq_entries``, and a request uses an entry only when it misses, an
  admitted request always gets its reservation once earlier answers leave.

Local and ring requests alternate when both wait, so that a busy local L1
cannot starve the ring. A lookup that finds a single-bit error in any valid way
uses the arbitration slot of cycle 5 to write the corrected words back,
skipping a way that a later fill has rewritten, and enters the pipeline again
from a retry queue ahead of cleaning. If it finds the error again, the way is
treated as a double-bit error.

A fence with ``full`` set runs as a flash clear, and an HFENCE.GVMA probe runs
as a scan, because guest entries cannot be found by guest physical address. A
probe clears every large entry whose guest bit matches the fence (clear for
SFENCE.VMA, set for HFENCE.VVMA), because the large flags and guest bits are
the only context held in flops.

.. list-table::
   :header-rows: 1

   * - Port (wren_l2s)
     - Dir
     - Type
     - Meaning
   * - ``local_req_valid_i``, ``local_req_ready_o``, ``local_req_i``
     - in/out/in
     - ``wren_l2_req_t``
     - local misses
   * - ``ring_req_valid_i``, ``ring_req_i``
     - in
     - ``wren_l2_req_t``
     - ring requests, always accepted
   * - ``rsp_valid_o``, ``rsp_ready_i``, ``rsp_o``
     - out/in/out
     - ``wren_l2_rsp_t``
     - responses to ``wren_rni``
   * - ``fill_valid_i``, ``fill_ready_o``, ``fill_i``
     - in/out/in
     - ``wren_l2_fill_t``
     - fills from ``wren_ptw``
   * - ``glookup_valid_i``, ``glookup_ready_o``, ``glookup_i``
     - in/out/in
     - ``wren_glookup_req_t``
     - G-stage lookups from ``wren_ptw``
   * - ``glookup_rsp_valid_o``, ``glookup_rsp_o``
     - out
     - ``wren_glookup_rsp_t``
     - always accepted
   * - ``clean_valid_i``, ``clean_ready_o``, ``clean_i``, ``clean_done_o``
     - in/out/in/out
     - ``wren_l2_clean_t``
     - probe, scan or flash clear, with a done pulse when retired
   * - ``epoch_i``, ``epoch_valid_i``, ``tile_id_i``, ``ctrl_i``
     - in
     -
     - tile-wide
   * - ``inject_single_i``, ``inject_double_i``, ``inject_done_o``
     - in/out
     -
     - SECDED fault injection, with one done bit per kind (bit 0 single, bit
       1 double)
   * - ``err_single_o``, ``err_double_o``
     - out
     - ``wren_err_t``
     - SECDED events
   * - ``err_admit_ring_o``, ``err_admit_local_o``
     - out
     - ``wren_err_t``
     - a ring or local request dropped over its tile's cap, registered

.. list-table::
   :header-rows: 1

   * - Port (wren_mtq, toward the walkers)
     - Dir
     - Type
     - Meaning
   * - ``walk_valid_o``, ``walk_ready_i``, ``walk_o``
     - out/in/out
     - ``wren_walk_req_t``
     - walk dispatch
   * - ``walk_requeued_o``
     - out
     - ``logic``
     - the entry in the dispatch register was given back by the reserve
       walker
   * - ``reserve_valid_o``, ``reserve_ready_i``, ``reserve_o``
     - out/in/out
     - ``wren_walk_req_t``
     - dispatch to the reserve walker
   * - ``walk_rsp_valid_i``, ``walk_rsp_i``
     - in
     - ``wren_walk_rsp_t``
     - walk result, always accepted, or with ``requeue`` set a walk given
       back

Pipeline and rules:

* Priority: a pending SECDED write-back, cleaning, fills, G-stage lookups,
  MTQ replays, then local and ring requests, one operation a cycle. Local
  and ring requests alternate when both wait, because a strict order lets a
  busy core starve remote requesters until their miss timeout.
* A scan gives a G-stage lookup that has waited behind 15 of its steps the
  next slot, so that a walk of a context that the fence does not name waits
  at most 16 cycles for each lookup. A probe or flash clear does not yield.
  The lookup may meet entries that the scan has not reached yet. A walk of
  the fenced context was marked before the scan started and restarts
  without using what it read, and one that starts later bypasses the slice's
  G-stage entries.
* ``hit_event_o`` and ``miss_event_o`` of ``wren_l2s`` and
  ``merge_event_o`` of ``wren_mtq`` pulse once per lookup outcome.
* The set index is ``set_hash(vpn, vmid)``. Entries larger than 4 KiB at
  either the combined size or the VS-stage leaf size are flagged large.
* A lookup takes a reservation of an MTQ entry at arbitration and returns it
  on a hit or a merge.
* A request whose ``epoch`` is newer than the tile epoch is held in its MTQ
  entry and replayed once the tile epoch catches up.
* A hit whose translation fails the request's G-stage permission, or a store
  that hits an entry whose D bit is clear at either stage, is a miss, and its
  fill overwrites that way. A VS-stage permission failure on a hit is
  answered as a page fault.
* A response carries the tile epoch at its array read (``epoch``) and the
  request's epoch (``issue_epoch``).
* A walk result answers the dispatching requester. A merged requester is
  answered from the result when the result decides its own access, and is
  dispatched again otherwise.
* Queued entries are dispatched oldest first, a redo queued again behind
  every entry queued before it. An entry that the reserve walker gave back
  goes only to the other walkers, and the reserve register offers the oldest
  entry that was not given back.

Walkers (wren_ptw)
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``walk_valid_i``, ``walk_ready_o``, ``walk_i``
     - in/out/in
     - ``wren_walk_req_t``
     - dispatch
   * - ``walk_requeued_i``
     - in
     - ``logic``
     - the dispatched walk was given back once and may not start on the
       reserve walker
   * - ``reserve_valid_i``, ``reserve_ready_o``, ``reserve_i``
     - in/out/in
     - ``wren_walk_req_t``
     - dispatch to the reserve walker
   * - ``walk_rsp_valid_o``, ``walk_rsp_o``
     - out
     - ``wren_walk_rsp_t``
     - result, always accepted
   * - ``fill_valid_o``, ``fill_ready_i``, ``fill_o``
     - out/in/out
     - ``wren_l2_fill_t``
     - L2 fills, from a fill queue that cleaning can mark
   * - ``glookup_valid_o``, ``glookup_ready_i``, ``glookup_o``,
       ``glookup_rsp_valid_i``, ``glookup_rsp_i``
     -
     - ``wren_glookup_req_t``, ``wren_glookup_rsp_t``
     - G-stage lookups into the local slice
   * - ``pwc_req_valid_o``, ``pwc_req_ready_i``, ``pwc_req_o``,
       ``pwc_rsp_valid_i``, ``pwc_rsp_i``
     -
     - ``wren_pwc_req_t``, ``wren_pwc_rsp_t``
     - walk cache lookup, answered two cycles after the handshake
   * - ``pwc_fill_valid_o``, ``pwc_fill_ready_i``, ``pwc_fill_o``
     - out/in/out
     - ``wren_pwc_fill_t``
     - walk cache fills
   * - ``mem_req_valid_o``, ``mem_req_ready_i``, ``mem_req_o``,
       ``mem_rsp_valid_i``, ``mem_rsp_i``
     -
     - ``wren_mem_req_t``, ``wren_mem_rsp_t``
     - memory port to ``wren_axi``
   * - ``mark_valid_i``, ``mark_i``, ``mark_done_o``
     - in/in/out
     - ``wren_inv_op_t``
     - no-fill marking from ``wren_sdn``, done pulse when every matching walk
       and queued fill has been marked
   * - ``mark_epoch_i``
     - in
     - ``logic [EpochWidth-1:0]``
     - epoch of the invalidation being cleaned, valid with ``mark_valid_i``
   * - ``walk_hold_o``
     - out
     - ``logic``
     - a walk has restarted ``ctrl.walk_restart_limit`` times and asks the
       sequencer to hold the next broadcast
   * - ``hold_requester_o``
     - out
     - ``wren_requester_t``
     - first requester of the named held walk, sampled at the last mark that
       hit it and will restart it
   * - ``hold_marked_o``
     - out
     - ``logic``
     - valid with ``mark_done_o``: the mark hit the named held walker and
       will restart it
   * - ``epoch_i``, ``ctrl_i``
     - in
     -
     - tile-wide
   * - ``walk_event_o``, ``busy_count_o``, ``ad_update_event_o``,
       ``excl_fail_event_o``
     - out
     -
     - counter events: a walk dispatched, the number of busy walkers, an
       exclusive write answered EXOKAY or OKAY

The highest walker (``walkers - 1``) is the reserve walker, and a build
needs at least two walkers. It takes its own port first, then a walk of the
dispatch port that was never given back when every other walker is busy.
The dispatch port otherwise goes to the lowest free walker, and one walk
starts in a cycle. The reserve walker never restarts a walk and never raises
its hold. Where another walker would restart a marked walk, after its
outstanding access and the wait for the marking epoch, it ends the walk
with a result that has ``requeue`` and ``nofill`` set and no fill, and the
MTQ queues the walk again. A walk of a context that fences keep naming
therefore holds the reserve walker for at most one walk and the time from
its marking to the restart, and misses of other contexts always reach a
walker. Without a marked walk on the reserve walker, dispatch is the same
as if every walker were alike.

A walk is stamped with the tile epoch at its start and its result carries that
epoch. A walk marked no-fill makes no L2 or PWC fill and keeps the marking
epoch (the newest one if it is marked again). It abandons itself when its
outstanding read returns, waits until the tile epoch is not older than the
marking epoch, and then restarts from the root with the tile epoch as its new
start epoch. A restarted walk reads its VS-stage or single-stage tables from
the root.

A mark opens a cleaning window that stays open until the tile epoch changes.
``wren_ptw`` keeps the mark's operands for the window, and a second mark
before the epoch changes widens it to every context. A walk that starts, or
restarts, while the window is open bypasses the walk caches and the slice's
G-stage entries only if its context matches the window's operands by the
no-fill rule (address ignored). Other walks use the caches, because the
cleaning cannot have removed an entry that they could hit.

Marks ignore the fence address, so a fence of an unrelated page of the same
context restarts a walk too. This is bounded rather than narrowed. A walk is
restarted at most once per broadcast, and after ``walk_restart_limit``
restarts (4 at reset) its walker raises ``walk_hold_o`` until it answers.
The reserve walker is never held, named or tagged.
``wren_ptw`` names one held walker in ``named_q``. The name stays until that
walk's answer is taken, a walk starts on the walker or its hold falls, and
then passes to the next held walker after it in round-robin order. The name
therefore moves also at a restart limit of 0, where a walker that takes a new
walk in its answer cycle never lowers its hold. ``hold_marked_o`` is
registered from the mark and the named walker's ``mark_restart`` output,
which is high when the mark hits the walk and the walk's next state is not
its answer. A marked walk restarts from every state but its answer: after a
successful exclusive write (the bit written is read back by the restarted
walk) and in place of the release of an exclusive read. The acknowledgement
of a cleaning that hit the named walk then asks the sequencer to hold the
next broadcast until the walk's answers have been taken, so the walk
completes in that hold. ``test-ptw`` runs a stream of address fences for
another page of the walk's context and checks that the walk restarts exactly
``walk_restart_limit`` times, that ``walk_hold_o`` rises, and that the walk
then answers within one walk time.

A walk that faults reports what its fault says about other accesses to the
same page, so that the MTQ can answer requesters merged behind it:

.. list-table::
   :header-rows: 1

   * - Result
     - Set for
   * - ``fault_shared``
     - a fault that every access to the page meets at the same step: a
       non-canonical address, an invalid or reserved encoding, a bad non-leaf
       entry, a misaligned or bad NAPOT leaf, a leaf with A clear and ADUE
       clear, and a bus error on a table read. The step must be one that
       every access takes: a VS-stage or single-stage step, the G-stage
       translation of a VS-stage table, or the final G-stage translation when
       the VS stage is Bare.
   * - ``leaf_valid``
     - a permission or D-bit fault at a leaf whose A bit is set, with the whole
       translation in ``xlate``: a single-stage leaf, or the final G-stage leaf
       combined with the VS-stage leaf.

Faults during an A/D update (its G-stage translation, the exclusive pair and
its bus errors) set neither, because only accesses that need that update
meet them. A leaf with A clear is never returned, because an access that used
it would first have to set A. A two-stage walk that faults at the VS-stage
leaf returns no leaf, because it has not translated the final guest-physical
address. A two-stage result with a translation carries the final
guest-physical page in ``gpa``.

A warm single-stage walk with 40-cycle memory is answered at most 48 cycles
after it starts: the start cycle, three cycles of walk cache lookup, the read
request, 41 cycles of read through the memory port and two cycles of PTE
check. The check is asked for in the cycle that the read data arrives, and
the answer and its L2 fill are offered with the check response. A walker
whose answer is taken takes the next walk in that same cycle, so it is held
for 47 cycles a walk, and ``walk_ready_o`` counts it as free. An answer that
has to wait for the result port keeps the walker in its answer state.

The start of a walker can therefore depend, in the same cycle, on the check
response of any walker, through the result port's arbiter and the dispatch's
pick of a free walker. So that this late start does not pass through
the walker's next-state logic, the walker works out a new walk from the
dispatched request alone, and the start only selects it over the next state
of the walk in progress. A walker is never started while it holds the
exclusive pair of an A/D update (assertion ``StartWithoutExclusive``), so a
nested walk that faults at its first G-stage step marks the fault as shared
without reading the walker's exclusive state.

On the RTL with this start, ``test-ptw`` measured the warm single-stage walk
at 48 cycles, and 64 warm walks on four walkers at 761 cycles. The walk rates of the cluster are given
under Walk rate in the verification document.

A walk that starts from a walk cache hit takes the entry's G bit as the G bit
of the levels it skipped. The G bit of a walk cache fill is the OR of the G
bits of every non-leaf PTE from the root down to the one filled.

Each walker is a ``wren_ptw_walker``, which connects the modules below and
drives the request valids from its walk state. The walk state
(``wren_walk_state_e`` in ``wren_ptw_pkg``) is one register for both stages,
and the G-stage steps of a nested walk share the memory, check and walk cache
ports with the VS-stage steps.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``wren_ptw_walker_control``
     - step sequence: walk state, VS-stage or single-stage position, A/D
       update (exclusive read, write and release), walk result, and the start
       and launch of each G-stage translation
   * - ``wren_ptw_walker_guest``
     - G-stage translation in progress: purpose, guest-physical page, level
       and table, the G-stage leaf from a slice lookup or a walk, and its
       combination with the VS-stage leaf
   * - ``wren_ptw_walker_restart``
     - decode of a new walk (two-stage, bare, canonical), walk cache bypass
       for an open cleaning window, no-fill mark, the marking epoch that a
       restart waits for, start epoch, and the restart count behind
       ``walk_hold_o``
   * - ``wren_ptw_walker_payload``
     - payloads of every request, fill and answer, taken from the walk state

Walk caches (wren_pwc)
----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``req_valid_i``, ``req_ready_o``, ``req_i``, ``rsp_valid_o``, ``rsp_o``
     -
     - ``wren_pwc_req_t``, ``wren_pwc_rsp_t``
     - longest-prefix lookup, answered two cycles after the handshake
   * - ``fill_valid_i``, ``fill_ready_o``, ``fill_i``
     - in/out/in
     - ``wren_pwc_fill_t``
     - fill of a non-leaf entry, written in the next cycle
   * - ``inv_valid_i``, ``inv_i``, ``inv_done_o``
     - in/in/out
     - ``wren_inv_op_t``
     - invalidation by operands, done pulse
   * - ``inject_i``, ``inject_done_o``, ``err_parity_o``
     -
     -
     - parity injection and events
   * - ``hit_s_event_o``, ``hit_g_event_o``
     - out
     -
     - counter pulses

A hit answers with the deepest matching entry's level, table and G bit.

Each array registers the lookup and the fill that reach it before they touch
an entry, so the walker port arbitration and the compares are in separate
cycles, and a request bit drives the compares of one array only. A lookup is
compared in the cycle after its handshake and answered in the cycle after
that. A fill is written in the cycle after its handshake. An invalidation
acts on the entries at once and is done in the next cycle, so a fill is
dropped by an invalidation that it matches in either of its two cycles.
Because lookups and fills take the same extra cycle, a lookup sees the fills
offered before it but not one offered in its own cycle, as without the
registers. A lookup that is registered when an invalidation or a parity
error arrives skips the entries that they clear.

Every entry is held in flops with one parity bit over tag and data, and the
parity of every valid entry is checked in every cycle, not only on lookups.
Each entry is its own block (``wren_pwc_entry``) holding the entry, its
parity check and its lookup, invalidation and duplicate compares. It carries
the ``keep_hierarchy`` attribute, so synthesis maps the 128 entries one by
one and the array's select logic on its own (see the physical design document).
Each array reports its lowest bad entry and invalidates it, one entry a
cycle, and the G-stage array reports only in cycles where the S-stage array
(single-stage and VS-stage tables) has none. A lookup skips bad entries. The
info field of the event holds the stage (bit 7) and the entry index (bits 6
to 0).

An armed injection flips bit 0 of the stored table number in the next fill
that is written. A fill that the same cycle's invalidation cancels is
skipped. With no fill written, it flips the same bit of the lowest good
valid entry that no invalidation clears in that cycle, S-stage array first.
``inject_done_o`` pulses in the next cycle, and the parity event follows one
cycle after that, whether or not a lookup reads the entry.

Memory port (wren_axi)
----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``mem_req_valid_i``, ``mem_req_ready_o``, ``mem_req_i``,
       ``mem_rsp_valid_o``, ``mem_rsp_o``
     -
     - ``wren_mem_req_t``, ``wren_mem_rsp_t``
     - walker requests and routed responses
   * - ``aw_valid_o``, ``aw_ready_i``, ``aw_o``, ``w_valid_o``, ``w_ready_i``,
       ``w_o``, ``b_valid_i``, ``b_ready_o``, ``b_i``, ``ar_valid_o``,
       ``ar_ready_i``, ``ar_o``, ``r_valid_i``, ``r_ready_o``, ``r_i``
     -
     - ``wren_axi_ax_t``, ``wren_axi_w_t``, ``wren_axi_b_t``,
       ``wren_axi_r_t``
     - AXI4 master
   * - ``err_o``
     - out
     - ``wren_err_t``
     - SLVERR, DECERR and unexpected responses

An exclusive write from a walker uses the ID of that walker's last exclusive
read, which stays allocated until the write's response or a ``MemRelease``.
The AR, AW and W registers, the response slots and the ID pool are all reset
by the tile's reset, so a reset drops a half-accepted write and every
outstanding access at once. A counter loaded with ``axi_drain`` at reset holds
the request side closed and drops every response until it reaches zero.

Shootdown engine (wren_sdn)
---------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``fence_valid_i``, ``fence_ready_o``, ``fence_i``,
       ``fence_rsp_valid_o``, ``fence_rsp_ready_i``, ``fence_rsp_o``
     -
     - ``wren_fence_req_t``, ``wren_fence_rsp_t``
     - core fence port
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``, ``cmd_rsp_valid_o``,
       ``cmd_rsp_ready_i``, ``cmd_rsp_o``
     -
     - ``wren_fence_req_t``, ``wren_fence_rsp_t``
     - core command port (global invalidate)
   * - ``cluster_out_valid_o``, ``cluster_out_ready_i``, ``cluster_out_o``,
       ``cluster_out_ack_i``, ``cluster_out_ack_failed_i``,
       ``cluster_in_valid_i``, ``cluster_in_ready_o``, ``cluster_in_i``,
       ``cluster_in_ack_o``, ``cluster_in_ack_failed_o``
     -
     - ``wren_fence_req_t``
     - cluster port
   * - ``cluster_out_tag_o``, ``cluster_out_ack_tag_i``
     - out, in
     - ``wren_cluster_tag_t``
     - tag of the outbound invalidate and of the fabric's ack
   * - ``inv_tx_valid_o``, ``inv_tx_ready_i``, ``inv_tx_o``, ``inv_rx_valid_i``,
       ``inv_rx_i``
     -
     - ``wren_inv_msg_t``
     - invalidation class of the ring
   * - ``epoch_o``, ``epoch_valid_o``, ``accept_o``
     - out
     -
     - tile-wide
   * - ``l1i_clean_valid_o``, ``l1d_clean_valid_o``, ``l1_clean_start_o``,
       ``l1_clean_o``
     - out
     - ``wren_l1_clean_t``
     - L1 cleaning window
   * - ``l2_clean_valid_o``, ``l2_clean_ready_i``, ``l2_clean_o``,
       ``l2_clean_done_i``
     -
     - ``wren_l2_clean_t``
     - slice cleaning
   * - ``pwc_inv_valid_o``, ``pwc_inv_o``, ``pwc_inv_done_i``
     -
     - ``wren_inv_op_t``
     - walk cache cleaning
   * - ``mark_valid_o``, ``mark_o``, ``mark_epoch_o``, ``mark_done_i``,
       ``walk_hold_i``
     -
     - ``wren_inv_op_t``
     - no-fill marking of walks and queued fills with the epoch of the
       marking broadcast, and the starvation hold
   * - ``hold_marked_i``
     - in
     - ``logic``
     - valid with ``mark_done_i``: the mark restarts the named held walk
   * - ``walk_held_o``
     - out
     - ``logic``
     - tag enable for the miss tracker, set by an asking cleaning
   * - ``irelease_valid_i``, ``irelease_epoch_i``, ``drelease_valid_i``,
       ``drelease_epoch_i``
     - in
     - ``logic``, ``logic [EpochWidth-1:0]``
     - held answers taken by the instruction and data L1s
   * - ``held_valid_i``, ``held_count_i``, ``held_epoch_i``
     - in
     - ``logic``, ``logic [HoldCountWidth-1:0]``, ``logic [EpochWidth-1:0]``
     - number of answers that a held walk of this tile's slice tagged, and
       the walk's start epoch
   * - ``ctrl_i``, ``tile_id_i``
     - in
     -
     - tile-wide
   * - ``err_retry_o``, ``err_fatal_o``, ``err_unexpected_o``,
       ``retransmit_event_o``
     - out
     -
     - events
   * - ``shootdown_event_o``
     - out
     - ``logic [ShootdownWidth-1:0]``
     - number of fences, commands and inbound invalidates taken in the
       cycle, up to 2 because a fence and a command share the originator
       slot

``mark_valid_o`` and ``pwc_inv_valid_o`` are one-cycle pulses, and
``l2_clean_done_i`` may arrive in the cycle of the ``l2_clean`` handshake or
later. Cleaning at a tile runs in this order: the L1 cleaning window opens, the walks
and queued fills are marked and ``mark_done_i`` is awaited, then the slice
command and the PWC invalidation are issued, and when both are done the tile
epoch advances, the window closes and the acknowledgement is sent.
``mark_epoch_o`` is valid with ``mark_valid_o`` and gives the epoch that the
tile adopts at the end of this cleaning, for a marked walk to wait for before
it restarts.

A broadcast with the next epoch is cleaned as it asks. A broadcast is a gap,
and is cleaned as a full flush, when the tile epoch is not valid, when its
epoch is newer than the tile epoch but not the next one, or when it is a
recovery flush whose epoch differs from the tile epoch. Every other
broadcast, a repeated recovery flush included, is a duplicate and is
acknowledged in the next cycle without cleaning.

The sequencer's timer is held at zero while one of its flits waits in its
output register or in the tile's ring output register, so it counts from
the cycle the last broadcast or repeat went onto the ring. Each broadcast
latches tile 0's ``SDN_CTRL`` into ``act_timing_q`` and carries it, and its
repeat period ``act_period_q`` is the smaller of that timeout and the
previous broadcast's. ``wren_sdn_queue`` holds the queue with its
round-robin arbiter, the kept done of each entry with its owed bit, the
drop of a repeat of the broadcast in progress (from the cycle in which its
entry is picked) and the cancel. ``wren_sdn`` keeps the timing of the last
broadcast taken and flags a broadcast of a new epoch (``heard_valid``) with
its entry index. It registers them (``heard_valid_q``), so that the slots
hear a broadcast or query in the cycle after the tile takes it, and
``wren_sdn_slots`` passes them to one ``wren_sdn_wait`` per slot. The
register keeps the output arbiter and the epoch compare off the paths from
the slots to the fatal record.

The sequencer registers a cancel of the broadcast in progress (``cancel_q``)
and acts on it in the next cycle, also for a cancel that arrived in the cycle
in which its entry was picked. From that cycle ``cancelled_o`` is high, with
the broadcast's epoch in ``cancelled_epoch_o``, until the next broadcast
starts. ``wren_sdn`` then turns every copy of that broadcast into its
catch-up form: a copy that leaves the sequencer at the output arbiter's
grant, which also gives tile 0 its own copy, and a copy that waits in the
tile's ring output register because the ring does not take it, which is
rewritten in place. A copy that ``wren_rni`` has taken is on the link and is
not changed.

The seven message registers share the ring output register through a
round-robin arbiter. A unicast to the tile itself is delivered at its grant
without the output register. While the output register holds a flit, the
sequencer's register is granted only when no other register is valid. On
tile 0 every other register carries a message that stays in the tile, so a
ring that does not take the output never holds up an acknowledgement or a
cancel to tile 0's own sequencer. On other tiles the sequencer sends nothing.

``wren_sdn_wait`` counts probe periods from the latest send (two, or
``2 × (sdn_retries + 2)`` for a sync), follows the round-robin turn from a
reference broadcast heard after the send, detects the own broadcast and a
missed done, counts entry broadcasts without the own one, and counts the
periods in which the tile took no broadcast or query. Once those periods
reach the silence limit, the period count stops and a second counter
(``allowance_q``, 17 bits shipped) counts ``sdn_hold_limit + 34 × num_tiles
+ 72`` more cycles before the slot gives up for silence. Both clear when the
tile takes a broadcast or query, for a new request and while the slot is
idle. A probe keeps the
reference, and a counted repeat clears it. ``retransmit_o`` marks the repeats
that follow a sign of loss, which are all but the repeat on an epoch query,
and only those raise ``err_retry_o`` and ``retransmit_event_o``. After ``sdn_retries`` counted
repeats, or after the silence limit, the slot gives up: the fence or command
completes with ``StatusFailed``, an inbound invalidate is acknowledged with
``cluster_in_ack_failed_o`` high, ``err_fatal_o`` names tile 0 in bit 0 of
its information, and the request register is loaded with ``InvCancel``. A
matching done in the same cycle masks every trigger, so the slot neither
repeats nor gives up. A sync is sent again with the next number, and its done
ends it whatever its status once ``epoch_valid`` or ``adopting`` is high.

An L1 that waits for a broadcast raises ``resync_i``. The originator slot
of a tile other than tile 0 then sends a sync, once both slots are idle, no
done is owed to the core and no fence or command is offered, because the
sequencer clears the queued requests and kept dones of a tile that syncs.
The sync's broadcast gives every tile a new epoch. Tile 0 sends no sync,
because its sequencer would take it for a catch-up. Its sequencer starts a
catch-up broadcast itself when ``resync_i`` is high, it is idle and no
queued request is granted in the cycle.

A release from an L1 is loaded into a release register and leaves through
the ring output as an ``InvRelease`` to tile 0, or inside the tile on tile
0, with the number of releases it carries in ``count``. Releases of both
L1s in one cycle with the same epoch add their numbers, and with different
epochs the newer one is kept. A release with the epoch of the one waiting in the
register adds to its number, saturating at 31, a release with a newer epoch
replaces it, and one with an older epoch is dropped. A held walk's count
from ``wren_mtq`` is loaded into a count register under the same rule and
leaves the same way as an ``InvRelease`` with ``hold`` set and the number in
``count``. The release and count registers are the sixth and seventh sources
of the output arbiter.

The cleaning logic clears its ask bit when a cleaning starts and sets it at
``mark_done_i`` to ``walk_hold_i && hold_marked_i``. The acknowledgement
carries the bit, and a duplicate repeats it only for the epoch of that
cleaning. An asking cleaning sets the tag enable (``walk_held_o``) and keeps
its epoch, and the enable falls at a cleaning that does not ask, at a count
with that epoch and when ``walk_hold_i`` falls. No message is sent when it
falls.

The sequencer keeps, for the broadcast in progress or held after, the set
of tiles whose acknowledgements asked for the hold, the set of tiles whose
count has arrived and a signed balance, which each count raises and each
release lowers by its ``count``. Only messages with the broadcast's epoch
are counted, and all three are cleared when the next broadcast starts. The
hold is released when every tile that asked for it has sent its count and
the balance is zero or below. The done of a broadcast leads to the hold
only if it is not released by then. In ``SeqHold`` a separate
``hold_timer_q`` of ``$clog2(sdn_hold_limit + 1)`` bits stays at zero until
the done has left the sequencer's output register and then counts every
cycle, unaffected by kept dones that leave later. The hold ends as released
or when the timer reaches ``sdn_hold_limit``, which raises the hold
timeout. ``timer_q`` keeps its role for broadcasts and the query.

``wren_sdn_query`` keeps the copies of the epoch query. The sequencer puts
the copy number in ``reqnum``, and ``wren_rni`` ejects an own ``InvQuery``
that comes back round the ring, which ``wren_sdn`` hands to the sequencer.
The unit keeps a bit for each copy still out (``out_q``), each copy back
(``back_q``) and each copy whose repeat is not yet judged (``pending_q``),
and counts the cycles since the last copy came back up to the guard ``2 ×
num_tiles + 32``. A repeat is recorded at once when the copy before it has
been back for the guard. Otherwise that copy is pending. A copy that comes
back marks every copy still out below it as lost, and each of those that is
pending is recorded. Once the guard has passed, every pending copy that is
back is recorded if a tile has not replied and dropped otherwise. The
sequencer collects replies in every state for this. The recorded repeats
wait in a 5-bit count and leave one a cycle, after the sequencer's own
repeats of a broadcast.

``err_retry_o`` is a corrected event. Bits 1:0 of its information mark a
repeat from the originator and inbound slots, bit 2 a repeat from the
sequencer and bit 3 a starvation hold that ended at ``sdn_hold_limit``
without its releases.

``wren_sdn_fabric``, inside ``wren_sdn_slots``, holds the outbound side of
the cluster port for the command in progress. Its state is idle, offered
(valid high before the handshake), waiting (handed over, no ack taken) or
answered (ack taken or timed out, until the command's response is taken).
At each command it advances a 24-bit serial register and loads the tag with
the tile epoch and the new serial. An ack is taken when its tag equals the
tag and the state is waiting, or offered with ``cluster_out_ready_i`` high,
and ``take_ack`` moves the state to answered with the ack's failed flag.
A 24-bit saturating age counter is 1 in the cycle after the handshake and
counts while waiting, and the wait expires when it reaches a nonzero
``ctrl_i.fabric_timeout`` without a taken ack. The expiry is registered as
``timeout_o`` with the tag's epoch. ``wren_sdn`` keeps a timeout that meets
a fatal event of the sequencer or a slot in a one-bit register, with its
epoch, and raises it in the first cycle without one. ``wren_sdn_slots``
raises ``cmd_ready_o`` only while ``epoch_valid_i`` is high, so the tag's
epoch field is always a valid tile epoch, and answers the command once both
the local done and the fabric side have ended. An elaboration check in
``wren_sdn`` holds ``fabric_timeout`` to the bound of the interface
specification (Cluster port).

``err_unexpected_o`` is an uncorrected event for a ring message that neither
the sequencer nor the tile takes, and for a stray acknowledgement on
``cluster_out_ack_i``, which ``wren_sdn_fabric`` registers with its
``cluster_out_ack_failed_i`` in info bit 0. The ring message is reported
first. A stray acknowledgement that meets one waits in a 16-bit count and is
reported in the next cycle without a ring message. The waiting
acknowledgements share one failed flag, the OR of their flags, which clears
when the count empties.

Errors and registers (wren_ras, wren_csr)
-----------------------------------------

``wren_ras`` keeps one error record per source and drives the interrupt and
the injection arm bits. ``wren_csr`` decodes the APB4 port, holds the control
registers and the event counters, and reaches the records, the interrupt
enables and the arm bits through a register interface to ``wren_ras``. The
register map and the timing that software sees are in the interface
specification. ``wren_err_rec_t``, ``NumSeverities`` and the register offsets
are declared in ``wren_regs_pkg``.

.. list-table::
   :header-rows: 1

   * - Port (wren_ras)
     - Dir
     - Type
     - Meaning
   * - ``err_i[NumErrSources]``
     - in
     - ``wren_err_t``
     - one event per source, indexed by ``wren_err_src_e``
   * - ``irq_o``
     - out
     - ``logic``
     - level interrupt, registered
   * - ``inject_o``, ``inject_done_i``
     - out/in
     - ``wren_inject_t``
     - armed targets, and a one-cycle pulse per target once its fault is
       applied
   * - ``rec_o[NumErrSources]``
     - out
     - ``wren_err_rec_t``
     - records, to ``wren_csr``
   * - ``clear_i``
     - in
     - ``logic [NumErrSources-1:0]``
     - clear pulse per record
   * - ``irq_enable_write_i``, ``irq_enable_i``, ``irq_enable_o``
     - in/in/out
     - ``logic [NumSeverities-1:0]``
     - interrupt enable per severity
   * - ``inject_arm_i``
     - in
     - ``wren_inject_t``
     - arm pulse per target

.. list-table::
   :header-rows: 1

   * - Port (wren_csr)
     - Dir
     - Type
     - Meaning
   * - ``tile_id_i``
     - in
     - ``logic [TileWidth-1:0]``
     - strap, read in ``CONFIG0``
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``,
       ``pstrb_i``, ``pprot_i``, ``pready_o``, ``prdata_o``, ``pslverr_o``
     -
     - 12-bit address, 32-bit data
     - APB4 slave, tile port ``apb_*``
   * - ``ctrl_o``
     - out
     - ``wren_ctrl_t``
     - control registers, registered
   * - ``events_i``
     - in
     - ``wren_events_t``
     - counter pulses, registered on entry. Bit 0 of ``lookup`` and ``miss``
       is the instruction port, and bits 1 and 2 are data ports 0 and 1.
       ``walkers_busy`` and ``shootdown`` are counts.
   * - ``ras_rec_i``, ``ras_irq_i``, ``ras_irq_enable_i``, ``ras_inject_i``
     - in
     -
     - from ``wren_ras`` (``rec_o``, ``irq_o``, ``irq_enable_o``,
       ``inject_o``)
   * - ``ras_clear_o``, ``ras_irq_enable_write_o``, ``ras_irq_enable_o``,
       ``ras_inject_arm_o``
     - out
     -
     - to ``wren_ras`` (``clear_i``, ``irq_enable_write_i``,
       ``irq_enable_i``, ``inject_arm_i``)

A transfer is decoded and its read data registered in the APB setup phase,
and a write is registered there and applied at the end of the access phase.
Each 64-bit counter adds its two halves side by side. The carry into the high
half is the carry out of the low bits that the increment can reach, gated by
the remaining low bits being all ones, so no add is wider than 32 bits.
