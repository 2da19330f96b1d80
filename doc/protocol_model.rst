Shootdown protocol models
=========================

The shootdown protocol is checked by two Murphi models, run with the rumur
model checker before and beside the RTL of ``wren_sdn``. The message model
(``dv/model/sdn_protocol.m``) follows every invalidation-class message between
the tiles and the sequencer, together with the lookups, walks and fills that
the epochs must keep correct. The slice model (``dv/model/sdn_slice.m``)
follows the L2 slice pipeline cycle by cycle while a shootdown cleans it. What
the models found, and every rule that had to be decided to make them pass, is
written down here, and the rules in the last section are the ones that
``wren_sdn`` implements.

Running the models
------------------

You run the models with ``make model``. The target installs nothing. It
fails at once when ``rumur`` is not on the path (Debian package ``rumur``).
For each run it copies a model into ``build/model``, overrides the constants
that the run names, generates the verifier, compiles it with ``cc -O2
-mcx16`` and runs it with a limit of five minutes. A run fails on any error,
invariant, assertion, deadlock or liveness failure, and on reaching the time
limit. The target prints each run's state count and wall time, and the trace
of a failed run is in ``build/model/NAME.log``. A run that is listed as a
known issue in ``mk/model.mk`` (``MODEL_KNOWN_FAILURES``) must fail with a
counterexample. It is reported and the target goes on, and the
target fails if such a run passes or reaches the limit. The target is not
part of ``make test``.

You can give a list of run names in ``MODEL_SELECT`` to make only those runs,
for example ``make model MODEL_SELECT="reset0 reset1"``. The verifiers use
every core, so on a shared machine you run the target under ``nice`` and
never two verifiers at once. The five-minute limit applies to every run, and
a run that needs more is cut down or split into runs that cover
complementary cases (see What the models leave out).

Each model has switches named ``RULE_...``. With a switch at ``true`` the
model follows the rule described below, and with it at ``false`` it follows
the protocol as first written, which is how the counterexamples were
reproduced. Every run of ``make model`` leaves every switch at ``true``.

Message model
-------------

The message model has two tiles. Tile 0 is the sequencer and tile 1 is the
home slice of the one page that the model translates, so a miss from tile 0
and its fill cross the ring. Both tiles have an originator slot, tile 1 can
also have an inbound invalidate, and each originator issues one fence (two in
the ``hold`` run). Software writes the page table entry, giving it a new
version, just before each fence.

.. list-table::
   :header-rows: 1

   * - Part
     - What the model keeps
   * - Ring
     - one in-order channel from the sequencer to each tile and one back,
       three messages deep, and lossless lookup request and response channels
   * - Tile
     - the tile epoch and its valid bit, the sync state, the cleaning steps
       (L1 window and marking, slice probe, epoch advance with the
       acknowledgement), the pending broadcast, the hold flag and one output
       register per message kind
   * - L1
     - one entry and one miss with its generation, issue epoch and latest
       matching invalidation, and the release register of the starvation
       hold, which counts the answers it releases
   * - Home slice
     - the L2 entry, one MTQ entry per requester with the epoch wait, and one
       walk whose read, queued fill, no-fill mark, restart and restart count
       are separate steps, with the hold tag on every answer of the walk and
       the count of tagged answers
   * - Sequencer
     - the queue of one request per slot per tile, the kept done of each
       entry with its done owed again, the drop of a repeat of the broadcast
       in progress, the cancel with the catch-up form of the copies that
       have not left, one broadcast at a time
       with acknowledgements, timeout, repeats to missing tiles, the retry
       limit and the catch-up broadcast after a failure, the hold with its
       balance of counted and released answers, and the
       epoch query and recovery flush after its own reset
   * - Timing
     - each tile's ``SDN_CTRL`` timeout as long or short, the value that the
       last broadcast taken carried, and the value that the sequencer latched
       for the broadcast in progress. Every register starts long in the
       ``timing`` run (software raised it) and returns to short in a reset.
   * - Faults
     - the loss of any invalidation message on a link of tile 1, a timeout
       that fires while the answer is still on its way, a reset of tile 1
       and a reset of tile 0 (the sequencer), each within a budget per run

The model keeps the order of each ring class as the design does. A broadcast
that reaches an idle tile whose pending register is full starts the pending
broadcast and takes its place in the register, as the cleaning engine of
``wren_sdn`` does. A broadcast of the sequencer to a tile waits behind an epoch
query to that tile that has not left, because both leave through the
sequencer's one output register.

The home takes every lookup request off its channel when it arrives. A
request whose requester already has one inside the slice (held, walking, or
answered but not yet sent) is discarded without a record, and any other
waits in the requester's MTQ entry until the home's epoch is valid and not
older than the request's. The entry stands for the inside bit and the
admission queue, and it is freed as the answer is placed on the response
channel. The L1 of this model takes only the current generation, so the
response of an earlier generation is counted as one that a gap reissue left
behind, and a miss whose reissue was discarded is answered after its next
timeout. The slice model covers the earlier generation's answer. Neither
model has the design's window of answerable generations (see What the
models leave out).

A timeout is enabled when its answer can no longer arrive (its message was
lost or its holder was reset), and also once per run while the answer is on
its way, so that late answers and duplicates are explored. A slot's timeout
is also enabled while its answer is on its way when the slot's window is
short and the sequencer times long, which is how a window sized from the
wrong register runs out before the sequencer's repeats. At most two windows
run out that way in a run (``SHORT_BUDGET``), which is enough for a fence to
repeat and then give up. Without that bound a sync with a short window is
sent again with a new number at every step of its broadcast, and the
``timing`` run did not finish. Epochs are kept
modulo 32 and compared by serial-number arithmetic over a window of 16,
starting at 29 so that they wrap during a run. Request numbers are 4 bits, as
in the hardware. A message that its receiver does not expect stops the run
with an error.

The model checks these properties:

* After a shootdown completes with ``StatusOk``, no L1 holds a translation
  older than the page table entry that the shootdown followed (invariant).
* A done completes only the request that it was sent for (assertion on the
  version that the request carried).
* No response reaches an L1 with no miss waiting for it, counting the
  responses that a reset or a gap reissue leaves behind (assertion).
* No channel or register overflows, and no message reaches a receiver that
  does not take it (assertions).
* No broadcast starts for a request that its slot no longer waits for,
  unless a cancel of it is on its way, in runs without a loss or reset
  (assertion).
* No slot gives up while its request is queued or being broadcast because
  its window was shorter than the sequencer's timing (error).
* A walk restarts at most the restart limit plus one times between two
  sequencer resets (invariant).
* No L1 drops the answer of a held walk for a broadcast that followed the
  hold, in runs without a sequencer reset, a loss or an early timeout
  (error in the fill rule).
* No state is stuck with work outstanding (deadlock check).
* From every state, a state with every slot idle, every miss answered and the
  sequencer idle can be reached (liveness).

Slice model
-----------

The slice model has one slice with its own L1, the L1 of one remote tile and
one page. Each rule is one clock cycle, and its parameters choose what the
environment does in that cycle: a new local miss, the remote tile's oldest
request reaching the home, the walker's leaf read reaching memory or
returning, the remote response leaving the slice or reaching its L1, a
G-stage lookup taking an arbitration slot, a miss timeout of the remote L1,
and one shootdown event (a fence at the home tile, or the remote tile opening
or closing its cleaning window).

The pipeline has the four stages of the architecture: arbitration, RAM read,
SECDED and tag compare, and hit select with the response. Arbitration takes
one operation a cycle in the order probe, fill, G-stage lookup, MTQ replay,
and then the local and ring requests, which alternate when both wait. A
lookup reads the array and is stamped with the tile epoch in the RAM read
stage, a fill writes the array in that stage, and a probe clears the entry
when it retires. The tile epoch advances one cycle after the probe retires,
and a request whose epoch is newer than the stamp is held in its MTQ entry
and replayed when the epoch catches up. The files default to two fences.

Admission follows the interface specification (Ring, Admission) and the
microarchitecture document (L2 slice, Admission):

* The remote tile's requests and responses travel on in-order ring channels
  two deep. Every request is ejected at the home in the cycle it arrives.
* The slice keeps one inside bit per requester. A request whose bit was set
  at the start of the cycle is discarded without a record, and any other is
  admitted and sets it. A response clears its requester's bit in the cycle
  it leaves the slice, so a request that arrives in that cycle is still
  discarded.
* An admitted ring request goes straight to arbitration when the admission
  queue is empty and the lookup slot is free, and otherwise waits in the
  admission queue, which has one entry (``(N - 1) * T`` with two tiles and
  one token each).
* The remote L1 reissues its miss with the next generation at a timeout and
  after dropping a fill of the current generation, with the newer of its
  tile epoch and its latest matching invalidation as the issue epoch. A
  timeout can fire at any cycle once nothing of the miss is on its way, and
  once a run (``EARLY_BUDGET``) while it is. A fill of an earlier generation
  of the allocation installs when its issue epoch is not older than the
  allocation and its epoch is not older than its issue epoch or the latest
  matching invalidation, and is ignored otherwise, as is every fill that
  reaches the L1 with no miss waiting. Generations are counted modulo 4, and
  after three reissues only the current generation is taken. The design's
  L1 keeps a window of answerable generations instead, which the model
  leaves out.

These are the only stalls and bypasses in the model, because the
specification states no others. A reservation is always free, because the
MTQ has one entry per requester, and the tile epoch is always valid.

The slice model checks these properties:

* No L1 holds a translation older than the last completed shootdown
  (invariant).
* No fill reaches the local L1 with no miss waiting for it (error), and no
  response register, ring channel or the admission queue overflows
  (assertions).
* Each requester has at most one request inside the slice, in the admission
  queue, the local queue, the pipeline, its MTQ entry or the response
  register, and exactly one while its inside bit is set (invariant). Every
  answer of the slice goes to a requester whose bit is set (assertion). So a
  reissue that arrives while an earlier generation is inside is discarded
  and the slice answers each admitted request once.
* Every miss of both L1s is eventually answered (liveness), and no state is
  stuck.
* A miss whose current generation was discarded at the home is answered by
  the earlier generation's response (error when that response is ignored,
  ``CHECK_DISCARD_ANSWERED``). This check found the trace under Finding of
  the slice model, and it passes with the remedy given there.

What the models leave out
-------------------------

* Two tiles, one page and one walk. Eight tiles, other pages, merging of
  different pages and several walkers are not modelled.
* Fences are all global in the message model, and every fence matches the
  page, so local fences and address matching are not modelled.
* Only tile 0 looks up in most runs (``LOOKUPS_TILE1`` false), because the
  lookups of a second L1 multiply the state space past the time limit.
* Lookup requests and responses are never lost. The L1 miss timeout fires
  only when nothing of the miss is in flight.
* The L1s keep no window of answerable generations. The design's L1 miss
  entry takes an answer of any of up to eight generations that it has sent
  and that no later answer has settled, probes its home once after its
  answer, and asks the shootdown engine for a broadcast when the probe stays
  unanswered or its generations no longer tell its requests apart
  (microarchitecture document, L1 TLBs, Window of unanswered generations).
  The models have none of these: the message model's L1 takes only the
  current generation, the slice model's remote L1 takes an
  earlier generation only until its third reissue and goes on reissuing
  after it, and an L1 of either model frees its miss when it is answered.
  The probes, and the sync or catch-up that an L1 asks for, are not
  modelled.
* The ``loss`` run loses at most one invalidation message, and the
  ``silent`` runs at most two, which is what it takes for a tile to miss a
  broadcast and its repeat. The other runs lose none. At most one timeout
  fires early in the ``early``, ``earlyreset`` and ``sync`` runs, and two in
  the ``cancel`` run. At most two slot windows run out because they are
  short, which only the ``timing`` runs reach. The sequencer and each
  originator slot give up after one repeat. The ``sync`` run has two resets of
  tile 1 and no lookups, and every other run has at most one reset.
* The cluster port and the fabric are not modelled, and neither are the
  ack's tag and the fabric timeout. The inbound slot is modelled as a second
  originator on tile 1.
* Timers are not counted. A timeout is a rule, so starting the sequencer's
  timer when its flit leaves changes nothing in the model. The slots'
  round-robin turns and probes are not modelled either: a pass over the
  slot's entry or a missed done is exactly a timeout whose answer can no
  longer arrive, which the model already explores. The smaller period of the
  first broadcast after a raise of the timeout is not modelled, because the
  model's timing is never raised during a run.
* The rule that a superseded broadcast keeps no done has no switch, and no
  run joins a reset of tile 1 with a lost request and a second fence from
  it, so that case (row 51 of the design review) is covered by the unit test
  ``kept_done_after_reset`` only.
* When the sequencer takes a cancel of the broadcast in progress, each copy
  that has not left for its tile is either never sent or sent in catch-up
  form (rule 3), and the model explores both, because ``wren_sdn`` sends the
  copy it has loaded into its output register and never sends a repeat that
  it has not loaded yet. The next broadcast waits until the copies have left.
  When a broadcast ends with every acknowledgement or at its timeout, the
  model drops the repeats that it has not sent, where ``wren_sdn`` sends the
  one in its output register ahead of the done. That copy is a duplicate,
  which its tile acknowledges at once. No property of the model checks a
  copy after its request was answered, so the ``cancel`` run with
  ``RULE_CANCELLED_CATCH_UP`` false, which keeps the request's operands in
  the copy, finds nothing (260,613 states). The unit test
  ``cancelled_copy_at_output`` checks the catch-up form.
* The recovery flush jumps 8 of the model's 32 epochs past the highest
  reply, against 256 of 65,536 in the hardware, and every run has at most
  one sequencer reset, so the model does not check the jump against several
  resets in a row.
* Liveness is checked in the rumur sense: from every reachable state a
  completion state is reachable. Fairness, and so a bound on the number of
  retries that a miss may see, is not checked. The ``seqreset1``,
  ``earlyreset``, ``timinglookups``, ``slice`` and ``slicediscard`` runs
  skip the liveness proof. The proof of ``seqreset1`` had settled fewer than
  10,000 of its 3.3 million liveness constraints 50 s after its search
  ended. Liveness was not tried in the ``earlyreset`` runs, whose searches
  are the largest.
  ``slicediscard`` explores the states whose liveness the ``sliceearly``
  runs prove.
* A run that passed the time limit is split into runs that allow its reset
  or its early timeout only in complementary places, counted by the
  broadcasts started before the reset (``RESET_FIRST`` and ``RESET_LAST``),
  by whether the sequencer is collecting a broadcast (``RESET_DURING``), and
  by whether the early timeout is a slot's or the sequencer's
  (``EARLY_KIND``) or comes before the first fence or after it
  (``EARLY_PHASE``). Every state of the whole run is reached by one run of
  its set, and each run's steps are steps of the whole run, so the set
  checks everything that the whole run would, liveness included.
* The ``earlyreset`` runs, which join an early timeout with a sequencer
  reset, have one fence from tile 1 and none from tile 0. With tile 0's fence
  as well the whole run had not finished after ten minutes and 19 million
  states.
* The ``timing``, ``cancel`` and ``sync`` runs have no lookups. With the
  lookups of tile 0, ``timing`` explored 11.4 million states in 103 s and
  then reached the time limit with 10.3 million of them still to prove for
  liveness, so ``timinglookups`` runs it without the liveness proof.
  ``cancel`` with those lookups passed without liveness in 189 s and 18.1
  million states, too close to the limit, and ``sync`` had passed 34.9
  million states when it reached the limit.
* The message model has one L1 a tile, so a release always carries one
  answer and a held walk tags at most two. The ``holdmerge`` run has lookups
  from both tiles, so that a held walk answers a remote and a local
  requester, and a restart limit of 0, so that its two fences are enough to
  reach a hold and a broadcast after it.
* A tile of the message model asks for a hold in every acknowledgement while
  its walk is held, where ``wren_sdn`` asks only in the cleaning that restarts
  the named walk and in duplicates of that epoch (rule 10). The two also
  differ for a walk marked while its answer is ready: the model restarts it
  and asks, while ``wren_sdn`` lets it answer with its older epoch and does
  not ask. The model answers every requester of a walk in one step and has
  no sampled requester or tag enable, so the ``hold`` and ``holdmerge`` runs
  check the asking rule of the first proposal, not the one that is built.
  No property is known that the built rule breaks.
* The slice model has one way, one walker and two requesters, no SECDED
  replay slot, no PLRU, and G-stage lookups only as arbitration bubbles.
* Each tile has one miss entry and a cap of one in the slice model, so a
  request that is not a reissue never finds its tile at the cap, and the
  over-cap drop with its ``UNEXPECTED`` record is not reached. Its causes,
  a requester reset and a retry-limit answer, are not modelled either. The
  token wait at the requester and the L1I and L1D turn are left out, and the
  local L1 never times out.
* The ``slice`` run has two fences and no early timeout, so no reissue
  arrives while an earlier generation is inside, and it skips the liveness
  proof. The ``sliceearly0`` and ``sliceearly1`` runs have one fence and one
  early timeout, before the fence and from the fence on. Two fences with an
  early timeout, with the ring channels two deep, had passed 1.6 million
  states after 362 s without finishing, and the liveness proof of the
  ``slice`` run still had 595,000 of its 615,000 states to go after 30 s.

Results
-------

The table lists the runs of ``make model`` with the constants that each run
overrides in its model, the number of states that it explored and the wall
time of its verifier. Liveness is checked unless the row says otherwise. The
broadcasts that a reset is placed after or before include the recovery flush
and the catch-ups.

.. list-table::
   :header-rows: 1
   :widths: 14 10 46 14 10

   * - Run
     - Model
     - Constants changed
     - States
     - Time
   * - ``loss``
     - message
     - none (the defaults: one loss, a fence from each tile)
     - 426,975
     - 18 s
   * - ``home``
     - message
     - ``LOOKUPS_TILE1=true``, no loss
     - 923,041
     - 41 s
   * - ``early``
     - message
     - no loss, one early timeout
     - 1,064,648
     - 47 s
   * - ``reset0``
     - message
     - no loss, one reset of tile 1 before the first broadcast
     - 344,357
     - 14 s
   * - ``reset1``
     - message
     - no loss, one reset of tile 1 after the first broadcast started
     - 1,063,855
     - 45 s
   * - ``seqreset0``
     - message
     - no loss, one sequencer reset before the first broadcast
     - 1,240,057
     - 54 s
   * - ``seqreset1``
     - message
     - no loss, one sequencer reset after the first broadcast started
       and before the second, no liveness
     - 3,313,021
     - 42 s
   * - ``seqreset2``
     - message
     - no loss, one sequencer reset after the second broadcast started
     - 1,919,362
     - 84 s
   * - ``earlyreset0``
     - message
     - no loss, one early timeout, one sequencer reset before the first
       broadcast, one fence from tile 1 only, no liveness
     - 3,320,379
     - 36 s
   * - ``earlyresetidle``
     - message
     - as ``earlyreset0``, with the reset after the first broadcast
       started and while none is collected
     - 6,147,243
     - 57 s
   * - ``earlyresetslot``
     - message
     - as ``earlyreset0``, with the reset after the first broadcast
       started and while one is collected, and the early timeout at a
       slot
     - 5,793,293
     - 49 s
   * - ``earlyresetseq``
     - message
     - as ``earlyresetslot``, with the early timeout at the sequencer
     - 5,906,906
     - 50 s
   * - ``sync``
     - message
     - ``LOOKUPS=false``, no loss, one early timeout, two resets of
       tile 1, two fences from tile 1 only
     - 811,752
     - 36 s
   * - ``silent``
     - message
     - two losses, one fence from tile 0 only
     - 40,088
     - 2 s
   * - ``silent2``
     - message
     - two losses
     - 2,773,143
     - 122 s
   * - ``inbound``
     - message
     - no loss, an inbound invalidate on tile 1
     - 1,450,264
     - 60 s
   * - ``hold``
     - message
     - no loss, two fences from tile 0
     - 228,186
     - 9 s
   * - ``holdmerge``
     - message
     - ``LOOKUPS_TILE1=true``, no loss, two fences from tile 0 only,
       ``RESTART_LIMIT=0``
     - 238,550
     - 10 s
   * - ``cancel``
     - message
     - ``LOOKUPS=false``, no loss, two early timeouts,
       ``SLOT_RETRIES=1``
     - 272,835
     - 11 s
   * - ``timing``
     - message
     - ``LOOKUPS=false``, ``TIMING_RAISED=true``, no loss, one reset of
       tile 1
     - 189,771
     - 9 s
   * - ``timinglookups``
     - message
     - ``TIMING_RAISED=true``, no loss, one reset of tile 1, no
       liveness
     - 11,361,096
     - 109 s
   * - ``slice``
     - slice
     - two fences, no early timeout, ``CHECK_DISCARD_ANSWERED=false``,
       no liveness
     - 626,895
     - 28 s
   * - ``sliceearly0``
     - slice
     - one fence, one early timeout before it,
       ``CHECK_DISCARD_ANSWERED=false``
     - 323,073
     - 69 s
   * - ``sliceearly1``
     - slice
     - one fence, one early timeout from the fence on,
       ``CHECK_DISCARD_ANSWERED=false``
     - 358,267
     - 80 s
   * - ``slicediscard``
     - slice
     - one fence, one early timeout, no liveness
     - 417,633
     - 16 s

Every run ended with no error found. The figures are from one ``make model``
under ``nice``, with rumur's default threads, on the shared eight-core
machine at a load average of 10 to 26. The target took 39 minutes, of which
the 25 verifiers took 18 minutes and generating and compiling them the rest.
The longest run, ``silent2``, took 122 s.

The counterexamples listed below were found on the model version of their
finding. On this version, with one switch at ``false`` and every other
constant of the run kept, ``cancel`` fails with ``RULE_CANCEL`` or
``RULE_REPEAT_ANSWERED`` (a broadcast of a request that its slot has already
answered), ``sync`` fails with ``RULE_SYNC_AT_DONE`` (a done that completes
a request it was not sent for), and ``timing`` without liveness fails with
``RULE_CARRIED_TIMING`` (a slot that gives up while the sequencer still
works on its request).

The hold rule of rule 10 was then given its switch, ``RULE_HOLD_OUTLASTS_WALK``.
With it false, the ``hold`` constants with one early timeout (``EARLY_BUDGET=1``)
and no liveness fail the invariant that a walk restarts at most the restart
limit plus one times, after 1,584,460 states in 32 s: the hold after the
second fence ends while the held answer is on its way, and the third
broadcast restarts the walk again. With the switch true the guard of the rule
"hold timeout" is the one it had before, so every run of ``make model`` keeps
its state space. Of those runs, ``hold`` (228,186 states, 11 s), ``holdmerge``
(238,550 states, 10 s) and ``early`` (1,064,648 states, 20 s) were run again on
this version and passed with the state counts they had before. A whole
``make model`` on this version then passed every run in 37 minutes, with the
state count of every run as in the table, the longest run being
``timinglookups`` (117 s).

Finding of the slice model
--------------------------

The ``slicediscard`` run checks that a miss whose reissue was discarded at
the home is answered by the earlier generation's response, as the interface
specification states (Where requests meet). It finds a trace, with one fence
and the epochs starting at 6, in which that response cannot answer the miss:

1. A fence is broadcast, and the home starts cleaning for epoch 7. The
   remote tile has not opened its cleaning window yet.
2. Generation 0 of the remote miss, with issue epoch 6, reaches the home,
   misses in the slice, and its walk starts with start epoch 6.
3. The remote miss timeout expires while the walk runs, and the L1 reissues
   generation 1, also with issue epoch 6.
4. The answer of generation 0 (``epoch`` 6) leaves the slice in the cycle in
   which generation 1 arrives, so generation 1 is discarded.
5. In the next cycle the remote tile opens its cleaning window, so the miss
   takes 7 as its latest matching invalidation, and the answer of
   generation 0 reaches the L1. Its ``epoch`` is older than the latest
   matching invalidation, so it cannot be installed.

An L1 that ignored that answer would have nothing of the miss on its way,
and would answer the miss only after its next timeout, spending one retry.
The sequence needs a timeout that expires while the walk runs, which legal
load does not cause, so it costs time and retries but never a wrong
translation. It arises because the home discards the reissue. A reissue
that was looked up would be answered, and its answer, dropped for the same
reason, would reissue the miss at once. Generation 1 can equally arrive
while generation 0 is still walking, and the cleaning window can open at
any time before the answer reaches the L1.

The L1 treats an earlier generation's fill that fails its epoch checks like
a dropped fill of the current generation. A sent miss is reissued at once
with the next generation, keeping its token and its retry count (see the
microarchitecture document, L1 TLBs). When the home has discarded the
current generation, nothing of the miss is inside and the reissue is
admitted. If the current generation is still inside, the home discards the
reissue and answers the current generation. The slice model's remote L1
does the same, and ``slicediscard`` passes with it. The unit test
``discarded_reissue`` in ``test-l1d`` and ``test-l1i`` replays the trace on
the RTL. A cluster test can force the sequence with a home whose walk
outlasts one miss timeout, and a fence matching the page that reaches the
requester after its reissue and before the answer. It should then see the
miss answered without a second expiry.

Properties at the ports
-----------------------

``make formal`` states the checks of both models again at two tiles, as
SymbiYosys properties on the RTL and as concurrent SVA run under Verilator.
The verification document gives each harness, its depths and its results. The
table names the property that states each check, or gives the reason why the
check cannot be stated at the ports of a harness.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Model check
     - Property (harness)
     - What the harness cannot reach
   * - After a shootdown completes with ``StatusOk``, no L1 holds an older
       translation (message model), and no L1 holds a translation older than
       the last completed shootdown (slice model)
     - ``CleanedBeforeAnswer``, ``DoneAfterEveryTile`` (shootdown)
     - The harness ends at the L1 and slice cleaning ports. That an L1 or
       slice given a covering command then holds no matching entry, and that
       an L1 drops a fill older than its window, is left to ``make test-l1d``,
       ``test-l1i`` and ``test-l2s``.
   * - A done completes only the request that it was sent for
     - ``FenceAnsweredOnce``, ``CommandAnsweredOnce``, ``InboundAckedOnce``,
       ``DoneAfterEveryTile`` (shootdown)
     -
   * - A failed broadcast ends its request with ``StatusFailed`` and a fatal
       record, not a hang (rules 4, 11 and 16)
     - ``FailedAfterFatal``, ``FatalNamesMissing``, ``FailedDoneDelivered``,
       ``BroadcastProgress`` (shootdown)
     -
   * - A repeat or duplicate is acknowledged and never cleaned again
       (rules 5 and 6)
     - ``RetransmissionCleanedOnce``, ``RecoveryCleanedOnce``,
       ``AckCountedForItsBroadcast`` (shootdown)
     -
   * - Every admitted request gets exactly one response, and no fill
       reaches an L1 with no miss waiting for it
     - ``AnswerOnce``, ``OutstandingBounded`` (miss tracker)
     - Responses left behind by a reset are not followed, because the miss
       tracker harness is reset only at its start.
   * - Each requester has at most one request inside the slice, and a
       discarded reissue's miss is answered by the earlier generation (slice
       model)
     - none
     - The slice's admission and the L1 are in no harness.
   * - No channel or register overflows
     - ``BufferNeverOverflows``, ``CreditNeverNegative``,
       ``CreditWithinDepth`` (ring), ``AnswerHeld`` (miss tracker)
     - The shootdown output registers replace an unsent message by design
       (rule 2), so they have no overflow to check. The response registers
       of the slice model belong to the L2 slice, which is in no harness.
   * - No message reaches a receiver that does not take it
     - ``NoUnexpectedMessage`` (shootdown)
     -
   * - A walk restarts at most the restart limit plus one times
     - none
     - The walker is in no harness, and ``walk_hold`` is a free input of the
       shootdown harness.
   * - No L1 drops the answer of a held walk for a later broadcast
     - none
     - The L1 fill check and the walker are in no harness, and the shootdown
       harness takes the hold, the releases and the counts as free inputs.
   * - A slot gives up only when the sequencer cannot be reached, and a
       request that its slot has answered is not broadcast afterwards (rule
       11, which the models cannot check because they count no time)
     - ``NoBroadcastAfterAnswer`` (shootdown), ``GiveUpOnlyWhenUnreachable``
       (shootdown twin)
     - A slot probes two periods (14 cycles) after a send in the harness,
       within the depths, so the proofs see repeats and the sequencer's
       handling of them. A give-up needs 12 periods without a broadcast or
       two counted failures, past every depth, so only the twin checks it.
   * - The sequencer's balance of counted and released answers stays within
       the number of tiles
     - none
     - The shootdown harness takes the counts and releases as free inputs,
       which may break the bound at will. The bound holds because of the
       home slice and the L1s, which are in no harness.
   * - A miss entry has one request outstanding
     - none
     - This is a rule of the L1, which is in no harness. The miss tracker
       harness assumes it: its L1 model issues a miss entry's next
       generation only after the previous one is answered or taken over.
   * - The model's own limits (the count of responses left behind, the
       broadcast budget)
     - none
     - They bound the state of the model and check nothing of the protocol.
   * - No state is stuck with work outstanding, and an idle state is always
       reachable
     - ``BroadcastProgress``, ``AnswerWithinBound``, ``FailedDoneDelivered``
       (shootdown), ``Delivered`` (ring), ``AnswerWithinBound`` (miss
       tracker)
     - A bounded proof states progress only as a bound on the wait, and only
       for requests that it sees answered within its depth.

Counterexamples
---------------

Each counterexample is kept as a case in ``dv/tests/cases/sdn``, which the
``wren_sdn`` unit testbench replays (``make test-sdn``). A case gives the
message sequence that broke the protocol as comments, followed by the commands
that drive the same sequence into four ``wren_sdn`` instances on the
testbench's ring model.

.. list-table::
   :header-rows: 1
   :widths: 22 18 40 20

   * - Case
     - Found by
     - What broke
     - Rule now in the protocol
   * - ``output_deadlock.case``
     - message model, ``RULE_ALWAYS_ACCEPT`` false, one-message channels,
       one loss, one reset
     - The sequencer could not take an acknowledgement while its done waited
       for room behind a repeated broadcast, and the tile could not take that
       broadcast while its own acknowledgement waited for the sequencer. The
       first version of the model, in which every receiver needed room for
       its answer, deadlocked the same way.
     - Every receiver takes every message (rule 2)
   * - ``epoch_at_cleaning_start.case``
     - slice model, ``RULE_ADVANCE_AFTER_PROBE`` false
     - With the epoch advanced when the probe is issued, a lookup that reads
       the array one cycle before the probe clears it is stamped with the new
       epoch, and the L1 installs the old translation after the shootdown
       completes.
     - The epoch advances at the acknowledgement (rule 7)
   * - ``fill_after_probe.case``
     - slice model, ``RULE_MARK_BEFORE_PROBE`` false
     - A walk that read the old entry returns after the probe is issued. Its
       queued fill is written after the probe retires, and a later lookup
       hits it with the new epoch.
     - Walks and queued fills are marked before the slice command (rule 7)
   * - ``catch_up_after_failure.case``
     - message model, ``RULE_CATCH_UP`` false, two losses
     - The broadcast to tile 1 and its repeat are lost, and the shootdown
       fails. Tile 0 has cleaned and issues a miss homed on tile 1 with the
       failed epoch, which tile 1's slice holds until its own epoch catches
       up. No broadcast follows, so the miss waits forever.
     - A catch-up broadcast follows every failure (rule 16)
   * - ``sync_number_reuse.case``
     - message model, ``RULE_SYNC_NEW_NUMBER`` false, two resets of tile 1,
       one early timeout
     - A sync repeated with its own number got two dones. A second reset
       came between them, so the new life of tile 1 took the old second done
       as its sync's done, and then took the done of the old life's fence as
       the done of its own fence, which had never been broadcast.
     - A sync is never repeated with its number (rule 12)
   * - ``recovery_epoch_collision.case``
     - message model, ``RULE_QUERY_RECEIVED`` false, one sequencer reset
     - Tile 1 answered the query with its completed epoch while it was still
       cleaning the next one, so the recovery flush reused that epoch. The
       old acknowledgement completed the flush, the flush was later taken as
       a gap behind a newer broadcast and moved tile 1's epoch back, and a
       miss issued with the newer epoch was held for ever.
     - The query reply gives the newest epoch received (rule 14)
   * - ``fence_stream_starves_walk.case``
     - message model, ``RULE_HOLD`` false, two fences from tile 0
     - Each broadcast marks the restarted walk again before it answers, so
       the walk restarts without bound.
     - The starvation hold (rule 10)
   * - ``hold_lost_in_sequencer_reset.case``
     - message model, one sequencer reset
     - The hold is lost when the sequencer resets, and its recovery flush
       marks the walk once more. This is within the rules, and the case
       checks that nothing hangs.
     - The hold bounds restarts between sequencer resets (rule 10)
   * - ``own_epoch_lost_in_reset.case``
     - cluster test ``sequencer_reset``, seed 6
     - Tile 0 cleaned its own copy of a broadcast and issued a miss with its
       epoch while the ring copy waited in its output. Both were lost in its
       reset, the recovery flush reused that epoch, and the late response to
       the old miss matched a new miss of the same entry and generation,
       which installed a translation of another address space.
     - The recovery flush jumps past every epoch in use (rule 14)
   * - ``silent_tile_in_recovery.case``
     - rule 14 as first built
     - A tile that did not answer the query held the epochs of two failed
       broadcasts, and the recovery flush with the next epoch after the
       highest reply moved its epoch back.
     - The recovery flush jumps past every epoch in use (rule 14)
   * - ``slot_gives_up.case``
     - rule 11 as first built
     - A slot repeated its request until a done arrived, so a fence, command
       or inbound invalidate hung while tile 0 could not be reached.
     - A slot gives up after the retry limit (rule 11)
   * - ``fabric_reports_failure.case``
     - rule 15 as first built
     - An inbound invalidate was acknowledged to the fabric with no status
       when its shootdown failed, and a command ignored a failure in the
       fabric.
     - Failed status on the cluster port (rule 15)
   * - ``fabric_ack_duplicate.case``
     - the cluster port as first built
     - A second ack of a command after the next command's handshake
       completed the next command before the fabric had applied it.
     - Tagged acks on the cluster port (rule 15)
   * - ``fabric_ack_early.case``
     - the cluster port as first built
     - An ack one cycle before the handshake was stray, and the command
       then waited for ever, which kept the command port busy.
     - Tagged acks on the cluster port (rule 15)
   * - ``fabric_ack_other_tag.case``
     - the cluster port's tag
     - An ack with another tag must not complete the waiting command.
     - Tagged acks on the cluster port (rule 15)
   * - ``fabric_ack_after_reset.case``
     - the cluster port as first built
     - A late ack of a command from before a tile reset completed the first
       command after it.
     - Tagged acks on the cluster port (rule 15)
   * - ``fabric_timeout.case``
     - the cluster port as first built
     - A command whose ack never came kept the command port busy until a
       reset.
     - The fabric timeout (rule 15)
   * - ``stalled_ring_repeat.case``
     - rule 4 as first built
     - The sequencer's timer started when a broadcast was loaded, so a stalled
       ring output caused repeats and a failure before any tile could answer.
     - The timer starts when the flit leaves (rule 4)
   * - ``hold_times_out.case``
     - rule 10 as first built
     - A hold that no release ended left the sequencer silently at the
       timeout, so a lost release could not be seen.
     - A hold timeout raises a corrected event (rule 10)
   * - ``hold_outlasts_walk.case``
     - cluster test ``hold_slow_memory``, and the message model with
       ``RULE_HOLD_OUTLASTS_WALK`` false
     - A hold ended at the shootdown timeout while the held walk, restarted
       from the root at slow memory, was still reading, so the next broadcast
       restarted it again and no hold did its job.
     - The hold ends at ``sdn_hold_limit``, which outlasts every walk
       (rule 10)
   * - ``release_after_delivery.case``
     - message model, ``RULE_RELEASE_AT_REQUESTER`` false, ``hold`` run
     - The home tile released the hold when its walk answered. The release
       reached the sequencer on the invalidation class, the next broadcast
       reached tile 0 before the walk's answer on the response class, and
       tile 0 dropped the answer as older than its latest matching
       invalidation, so the walk started over.
     - The requester releases the hold (rule 10)
   * - ``cancel_after_give_up.case``
     - message model, ``RULE_CANCEL`` false, ``cancel`` run
     - Tile 0's fence repeated its request and gave up while the repeat was
       on its way. The repeat was queued and broadcast after the fence's
       answer.
     - A slot that gives up cancels its request (rule 11)
   * - ``cancelled_copy_at_output.case``
     - cluster test ``row45_reset_giveup``
     - A cancel ended tile 0's broadcast at the sequencer, but the copy that
       waited in tile 0's ring output behind tile 1 in reset kept the fence's
       operands and left after the fence was answered failed. The case holds
       a first copy there, and then a repeat to a tile that does not answer.
     - A copy of a cancelled broadcast still in tile 0 leaves in catch-up
       form (rule 3)
   * - ``repeat_of_broadcast_in_progress.case``
     - message model, ``RULE_REPEAT_ANSWERED`` false, ``cancel`` run
     - A repeat of tile 1's request reached the sequencer while that request
       was being broadcast, was queued, and was broadcast a second time after
       the done.
     - A repeat of the broadcast in progress is dropped, and a completed one
       is answered from its kept done (rule 3)
   * - ``carried_timing.case``
     - message model, ``RULE_CARRIED_TIMING`` false, ``timing`` run
     - After a reset of tile 1 alone, its slot's window was sized from its own
       register, shorter than the sequencer's, and its fence gave up while
       the sequencer still worked on it.
     - Windows are sized from the timing that the last broadcast carried
       (rules 4 and 11)
   * - ``sync_of_earlier_life.case``
     - message model, ``RULE_SYNC_AT_DONE`` false, ``sync`` run
     - Tile 1 completed its sync at the first copy of its previous life's sync
       broadcast, before its own sync had reached tile 0. The previous life's
       queued fence was then broadcast, and its done completed the new life's
       fence of the same number.
     - A sync completes at its done (rule 12)
   * - ``merged_answer_overtaken.case``
     - message model, ``RULE_RELEASE_EVERY_ANSWER`` false, ``holdmerge`` run
     - A held walk at tile 1 answered tile 1's own miss and tile 0's miss
       merged behind it, both tagged. Tile 0's release ended the hold, and
       the next broadcast reached tile 1 ahead of its own answer, which its
       L1 dropped as older than its latest matching invalidation.
     - Every tagged answer is released, against the home tile's count
       (rule 10)
   * - ``query_waits_on_reset.case``
     - cluster test ``power_on_tile0_first`` on eight tiles
     - Tile 0 left reset first, and its query waited on the ring ahead of a
       tile still in reset. The sequencer repeated it at each period and
       recorded every repeat as a retransmission, although nothing was lost.
       The case holds tile 2 in reset while tile 0 resets, once past one
       period and once so that the first copy comes back just before the
       period ends.
     - A query repeat is recorded only once a loss shows (rule 11)
   * - ``query_lost_recorded.case``, ``query_reply_lost_recorded.case``
     - the fix of ``query_waits_on_reset.case``
     - A query copy lost on the way to tile 2, and tile 2's lost reply, must
       still be recorded, once the next copy comes back and when the repeat
       is sent.
     - A query repeat is recorded only once a loss shows (rule 11)
   * - ``query_repeat_unrecorded.case``
     - cluster test ``registers``
     - After a fault-free power-on every tile other than 0 held an
       ``INV_RETRY`` record, because the repeat of its sync on the
       sequencer's epoch query was recorded like a repeat after a loss. The
       case resets tile 0 while a fence of tile 3 waits for its done.
     - A repeat on an epoch query raises no retransmission event (rule 11)

The ``earlyreset`` constants, before they were split into four runs, once
ended in a deadlock that was an error of the model, not of the protocol. The model let a newer broadcast start at an idle
tile ahead of the one in the tile's pending register. After an early timeout
the sequencer's repeat of its recovery flush waited in tile 1's pending
register, the next broadcast passed it, and the flush, started afterwards, was
taken as a gap that moved tile 1's epoch back, so a miss held in tile 1's slice
waited for ever. The ring and the pending register of ``wren_sdn`` keep the
order, and the model now does too. With the old order the constants of the
whole run reached the deadlock after 4.0 million states.

The first two findings of the design review (a read during cleaning stamped
with the new epoch, and a queued fill written after the probe) are
reproduced by the cases on the epoch at cleaning start and on the fill after
the probe.
Switching off ``RULE_REISSUE_AT_INVALIDATION``, ``RULE_RESTART_AFTER_EPOCH``
or ``RULE_SYNC_CLEARS_QUEUE`` gave no counterexample in the run of the same
constants. The first two are progress rules, whose loss the rumur liveness
check cannot see. The third closes a case that needs a request from before a
reset to be still queued when the sync arrives, which the runs did not
reach, and is kept for the argument under rule 13.

Protocol rules
--------------

These rules complete the architecture's description of the shootdown. Every
message is a ``wren_inv_msg_t`` on the invalidation class of the ring, and
fields that a message does not use are zero.

1. **Messages.**

   .. list-table::
      :header-rows: 1

      * - Message
        - ``msg``, ``bcast``, ``dst``
        - Fields used
      * - request
        - ``InvRequest``, 0, tile 0
        - ``src``, ``slot``, ``reqnum``, ``resend``, ``origin``,
          ``global_inv``, ``sync``, ``op``
      * - cancel
        - ``InvCancel``, 0, tile 0
        - ``src``, ``slot``, ``reqnum``
      * - broadcast
        - ``InvBroadcast``, 1, any
        - ``epoch``, ``origin``, ``slot``, ``reqnum``, ``global_inv``,
          ``sync``, ``timing``, ``op``
      * - repeat of a broadcast
        - ``InvBroadcast``, 0, the missing tile
        - as the broadcast
      * - acknowledgement
        - ``InvAck``, 0, tile 0
        - ``src``, ``epoch``, ``hold``
      * - release
        - ``InvRelease``, 0, tile 0
        - ``src``, ``epoch``, ``count`` (answers released)
      * - count
        - ``InvRelease``, 0, tile 0, with ``hold`` set
        - ``src``, ``epoch``, ``hold``, ``count`` (answers tagged)
      * - done
        - ``InvDone``, 0, the originating tile
        - ``slot``, ``reqnum``, ``sync``, ``status``, ``epoch``, ``op``
      * - epoch query
        - ``InvQuery``, 1, any
        - ``src``, ``reqnum`` (copy number)
      * - query reply
        - ``InvQuery``, 0, tile 0
        - ``src``, ``epoch_valid``, ``epoch``

   A sync request has ``sync`` set and zero operands, and its broadcast
   cleans nothing. The sequencer's recovery flush is a broadcast with
   ``sync`` and ``op.full`` set. Messages between a tile and its own
   sequencer (tile 0) stay inside the tile and never use the ring. A tile
   drops every ring flit whose ``src`` is its own. A message that the tile
   does not take (a request, cancel, acknowledgement or query reply at a tile
   other than 0, or an unknown type) is dropped with an uncorrected error
   event.

2. **Every message is taken when it arrives.** No receiver waits for room
   for its answer. A tile holds at most one acknowledgement, one query reply
   and one request per slot in output registers, and a newer message of a
   kind replaces an unsent one. The sequencer has one output register for
   broadcasts, repeats, dones and queries, and starts the next broadcast only
   after the previous done has left, so a done always reaches its tile ahead
   of any later broadcast.

3. **Sequencer queue.** The sequencer keeps one entry per slot per tile
   (``2 × num_tiles`` entries). A request replaces the entry of its slot. A
   sync request also clears the entry of the tile's other slot. The
   sequencer picks entries round-robin (the first queued entry after the last
   one picked), and runs one broadcast at a time, each with the previous
   epoch plus one. A catch-up and a recovery flush take no turn. A request
   that repeats the broadcast in progress (its entry and number, not a sync),
   from the cycle in which that entry is picked, is dropped.

   The sequencer keeps, per entry, the number, status and epoch of the last
   completed request, written when its done is loaded, and sends that done
   again for a request with ``resend`` set and the same number, when its
   output register is free and not needed for a broadcast. A sync of the tile,
   a request with another number for the entry and a cancel of the kept
   number drop the kept done. When one of them arrives while the entry's
   broadcast is in progress, that broadcast is superseded and its done is not
   kept. A cancel drops the queued request of its number, and a cancel of the
   broadcast in progress ends it as failed: no done, a fatal event naming the
   tiles that had not acknowledged, and a catch-up. Every copy of the ended
   broadcast that has not yet gone onto the ring, in the sequencer or in
   tile 0's ring output, leaves in catch-up form (``sync`` set, ``origin``
   tile 0, no operands), so a tile only moves its epoch on with it.

4. **Acknowledgements and repeats.** The sequencer counts an acknowledgement
   only when its epoch is the epoch of the broadcast in progress. Its timer
   stays at zero while a flit of the sequencer waits in its own output
   register or in the tile's ring output register, and counts from the cycle
   in which the last one is accepted onto the ring, so a stalled ring delays
   the timeout instead of causing repeats. A broadcast latches
   ``SDN_CTRL`` of tile 0 when it starts and carries it in ``timing``. Its
   period is the smaller of that timeout and the previous broadcast's, and
   its retry limit is the latched one. When a period passes
   without every acknowledgement, it repeats the broadcast to each missing
   tile, one flit a cycle, and restarts the timer.
   At the timeout after ``sdn_retries`` repeats it sends the done with
   ``StatusFailed`` and raises a fatal event whose information holds the
   bitmap of missing tiles in its low bits and the epoch in its top 16 bits.
   The recovery flush sends no done.

5. **Broadcast at a tile.** A broadcast is a gap when the tile's epoch is not
   valid, when it is a recovery flush whose epoch is not the tile epoch, or
   when its epoch is newer than the tile epoch but not the next one. A
   broadcast with the next epoch is cleaned normally. Any other broadcast,
   a repeated recovery flush included, is a duplicate and is acknowledged
   at once, with the tile's current hold flag. A gap is cleaned as a full
   flush (every L1 entry, flash clear of the slice, every walk cache entry,
   every walk marked no-fill) and its epoch is adopted.

6. **Broadcast during cleaning.** A copy of the broadcast being cleaned is
   dropped, because its acknowledgement follows the cleaning. Any other
   broadcast waits in a one-entry pending register, and a newer one replaces
   it. A broadcast that is replaced there is never cleaned, so the next one
   is a gap at that tile.

7. **Cleaning order.** The L1 window opens (for a global invalidate, for a
   fence from this tile and for a gap) and walk marking is requested in the
   same cycle. After ``mark_done`` the slice command is issued (flash clear
   for a full flush or an SFENCE.VMA without address and ID, probe for an
   address fence other than HFENCE.GVMA, scan otherwise) and the walk caches
   are invalidated. After both are done the tile epoch takes the broadcast's
   epoch, the window closes and the acknowledgement is sent. A sync broadcast
   with the next epoch skips straight to the epoch advance.

8. **Misses and fills.** A miss allocated while a window is open takes the
   window's epoch as its latest matching invalidation. A miss issues, and
   reissues after a dropped fill, with the newer of the tile epoch and its
   latest matching invalidation as its issue epoch, so the home slice holds
   it until its own cleaning is done instead of answering with a fill that
   the L1 would drop. The L1 drops a fill whose generation or ``issue_epoch``
   differs from its entry's, or whose ``epoch`` is older than the entry's
   issue epoch or latest matching invalidation.

9. **Walk restart.** A walk marked no-fill makes no fill, abandons itself when
   its read returns, and restarts from the root once the tile epoch has
   reached the epoch of the invalidation that marked it, taking that epoch as
   its start epoch. The marking gives that epoch (``mark_epoch_o``, the epoch
   of the broadcast being cleaned, which the tile adopts at the
   acknowledgement) with ``mark_valid_o``. A walk restarted earlier would carry the old epoch, and
   every L1 that has cleaned would drop its answer.

10. **Starvation hold.** ``wren_ptw`` raises ``walk_hold`` while a walk that
    has restarted ``walk_restart_limit`` times is busy, and names one held
    walker (``hold_requester``). The name stays on its walker until that
    walk's answer is taken, a new walk starts on the walker or its hold
    falls, and then passes to the next held walker in round-robin order, so
    a held walk waits for at most ``walkers - 2`` named walks, because the
    reserve walker gives a marked walk back instead of restarting it and is
    never held. With
    ``mark_done`` the walkers report whether the mark hit the named walker
    and will restart it (``hold_marked``). A walk whose answer is being
    offered or taken in the mark's cycle is not restarted and does not
    count. A walk marked no-fill restarts from every other state, also after
    a successful exclusive write and in place of the release of an exclusive
    read, so the report means that the walk starts again with the epoch of
    this broadcast.

    The tile clears its ask bit when it starts a cleaning and sets it at
    ``mark_done`` to ``walk_hold && hold_marked``. The acknowledgement of
    that cleaning carries the bit in ``hold``, a duplicate of the same epoch
    repeats it and any other duplicate carries 0, so a sync or catch-up that
    marks nothing never asks. An asking cleaning samples the named walk's
    requester and sets the tag enable. The enable is cleared by a cleaning
    that does not ask, by the count of the walk's own epoch, and when
    ``walk_hold`` falls. While the enable is set, the home tile marks the
    miss entry of the sampled requester and sets ``hold`` in every answer of
    that walk, to its first requester and to each requester merged behind
    it. So one walk of each asking tile is tagged per hold, and its start
    epoch is the epoch of the broadcast that asked.

    After the last answer the home tile sends a count (``InvRelease`` with
    ``hold`` set) with the number of answers it tagged and the walk's start
    epoch. Every response with ``hold`` set that reaches an L1 is released
    once: its tile sends a release (``InvRelease``) with the response's
    ``epoch`` and the number of such responses in ``count``. The L1 releases
    at once a response that it takes, one that reports a fault and one whose
    miss entry no longer waits for it. A miss entry that still waits and
    cannot take the response (another generation, or read too early) issues
    its miss again at once and owes the release until its next response, of
    any kind, or its retry limit. The ignored response has just left the
    home, and the hold keeps every broadcast back, so the new request is
    answered from the slice before the hold ends. The releases come from the
    requesters, not from the home tile, so they cannot overtake the
    answers. A tile keeps one
    unsent release and one unsent count. A new one of the same epoch adds
    its number to the unsent one (saturating at 31), one of a newer epoch
    replaces it, and one of an older epoch is dropped, because during a
    hold no broadcast is newer than the held one.

    The sequencer takes a count or release only when its epoch is the epoch
    of the broadcast it holds after or is collecting, so one left from an
    earlier hold ends nothing. It adds each count to a balance and subtracts
    each release. After the done of a broadcast that every tile acknowledged
    and whose acknowledgements asked for a hold, it starts nothing until
    every tile that asked has sent its count and the balance is zero or
    below, or until ``sdn_hold_limit`` cycles have passed since the done
    left its output register. The hold timer starts once, and the kept dones
    that it sends again during the hold do not restart it. Counts and
    releases may arrive in any order, and before the done. ``SDN_CTRL``
    does not time the hold.

    A release or count that is lost, a tagged answer that is lost on the
    ring, and a requester or home tile that is reset leave the hold to its
    limit.
    A hold that ends at its limit raises a corrected event (bit 3 of the
    retry record's information). The hold is lost in a reset of the
    sequencer, and the recovery flush then marks the walk and asks again.
    ``sdn_hold_limit`` must outlast the longest hold that ends at its
    releases (interface specification, Lost messages). The model counts no
    time, so there it is the guard of the rule "hold timeout", which is
    enabled only while no held answer is on its way. With
    ``RULE_HOLD_OUTLASTS_WALK`` false the rule is also enabled once per run
    while the held answer is on its way, which is the hold that ended at the
    shootdown timeout before this rule. The rule reports an error when it ends a
    hold in a run with no loss and no reset, so a hold that waits for a
    release that cannot come is found. With ``RULE_RELEASE_DROPPED`` false an
    L1 releases only the responses that it takes, and with
    ``RULE_RELEASE_OWED`` false it releases the others at once.

11. **Request numbers and repeats.** Each slot counts its requests in a
    4-bit number. The tile keeps the timing of the last broadcast it took
    (first copy or repeat), and its own ``SDN_CTRL`` until the first one after
    reset. A period below is the kept timeout, and the limits use the kept
    retry limit ``r``. A broadcast of a new epoch is *heard* in the cycle
    after it reaches the tile, whether or not it is later replaced in the
    tile's pending register.

    A slot repeats its request, with the same number and ``resend`` set, in
    four cases. It repeats it two periods after the latest send or after its
    own broadcast was heard, and at once when a broadcast is heard after its
    own one without its done, when the round-robin turn passes its entry, or
    on an epoch query. Every repeat but the one on an epoch query raises a corrected
    retransmission event, because that one follows every sequencer reset,
    power-on included, whether or not a message was lost. The sequencer's repeat
    of the query is recorded only once a copy or a reply shows lost
    (interface specification, Shootdown), because at power-on a copy can wait
    for a tile in reset for longer than a period. The turn is followed from a *reference*, the first broadcast of a
    queued request heard after the send. A later broadcast whose entry lies
    after the reference and not before the slot's entry, or any other entry
    when the reference is the slot's entry itself, passes it. This is exact
    on a cluster without losses, because the reference ends only with this
    tile's acknowledgement, which leaves after the request, so the request
    was queued before the next pick. A probe (the repeat after two periods)
    keeps the reference. A repeat on a pass or a missed done clears it and
    counts as a failure, and so do ``4 × num_tiles + 2`` broadcasts of other
    requests without the own one.

    The slot gives up when a failure is counted after ``r`` of them, or when
    its tile has taken no broadcast or query for ``(r + 1) × 2 × (r + 2)``
    periods and then ``sdn_hold_limit + 34 × num_tiles + 72`` cycles since
    the later of its send and the last one taken. The period count stops at
    its limit while the cycles run. Only a broadcast that every tile
    acknowledged is followed by a hold, so the slot's tile took it shortly
    before the hold began, and the cycles past the periods cover one hold at
    its limit, the done's wait at tile 0's output and the next broadcast's
    way round the ring at every timeout and retry limit. Its fence,
    command or inbound invalidate completes with ``StatusFailed``, the tile
    raises a fatal event whose bitmap names tile 0, with the tile epoch in the
    top 16 bits, and the slot sends ``InvCancel`` from its request register.
    A new request of the slot may replace a cancel that has not left. A done
    that arrives later is dropped. A done completes a slot only if its slot,
    number and sync flag match, and a matching done in the cycle of a repeat
    or a give-up wins, so the slot raises no event for it.

12. **Sync after a reset.** A tile other than 0 leaves reset with its epoch
    not valid and sends a sync on its originator slot with the next number.
    A sync is never repeated with the same number: every repeat of rule 11
    sends a new sync with the next number, so no sync has two dones. A sync
    waits ``2 × (r + 2)`` periods instead of two before it is sent again,
    because a new sync while its broadcast fails at a silent tile would fail
    again. The sync's done completes the sync, whatever its status, when the
    tile has adopted, or is adopting, a broadcast. Otherwise the tile sends a
    new sync. Until the sync completes, the tile sends no other request, drops
    every other done, and its fence, command and cluster-in ports are not
    ready. ``accept`` is high once the epoch is valid and the sync has
    completed. Tile 0 sends no sync, because its sequencer's recovery flush
    gives it its epoch.

    Completing a sync when the tile acknowledges the first copy of one of its
    own sync broadcasts was considered and rejected (``RULE_SYNC_AT_DONE``
    false). A copy of an earlier life's sync broadcast can reach the new life
    before the new life's sync has reached tile 0, so the earlier life's
    queued fence is still broadcast, and its done, with a number that the new
    life uses again, completes the new life's fence.

13. **Sync at the sequencer.** A sync from a tile clears that tile's queued
    requests and kept dones, and supersedes a broadcast of that tile in
    progress, so nothing that the tile sent before its reset is broadcast
    after the sync or answered from a kept done, and every done from before
    the reset reaches the tile ahead of the sync's own broadcast. Together with rule 12 this keeps a done from a
    previous life of the tile from completing a request of the new one, even
    across two resets.

14. **Sequencer reset.** After its reset the sequencer broadcasts an epoch
    query. Every tile answers with the newest epoch it has received (a
    pending broadcast, the one being cleaned, or its tile epoch) and whether
    it has one. When every tile has answered, or after ``sdn_retries``
    repeats of the query, the sequencer sends the recovery flush with the
    highest epoch plus 257, 256 past the next one (257 when no tile has
    one). It collects the flush's
    acknowledgements like any broadcast and then serves its queue. Requests
    lost in the reset are repeated by their slots.

    The jump is needed because the replies can miss epochs that were used.
    Tile 0 takes its own copy of a broadcast inside the tile as soon as it
    leaves the sequencer, while the ring copy may still wait in the tile's
    output, so tile 0 can have cleaned, and issued misses with, an epoch that
    is lost in its reset and that no other tile received. A tile that does
    not answer the query may hold the epochs of failed broadcasts that no
    answering tile received. With the next epoch, the flush could be older
    than an epoch that a tile holds, or equal to the issue epoch of a miss
    from before the reset, whose late response would then match a new miss
    of the same entry and generation. The jump is safe while fewer than 256
    broadcasts in a row fail at every tile that answers, each of which
    raises a fatal event. It is kept small because a request issued before
    a reset must still compare as older than the tile epochs after several
    sequencer resets in a row, and a quarter of the epoch space per
    recovery broke that comparison after two resets.

15. **Global invalidates and the cluster port.** A command takes the
    originator slot with ``global_inv`` set and is sent out of the cluster
    port at the same time with a tag of the tile's epoch and a serial number.
    The slot is freed at the local done. The command port accepts no new
    command until the response of the previous one, which is given when both
    the local done and the fabric's side have ended. The fabric's side ends
    at the first ``cluster_out_ack_i`` that names the command's tag in or
    after its handshake cycle, or at the fabric timeout, and every other ack
    is stray. Its status is ``StatusFailed`` when the local done failed,
    when ``cluster_out_ack_failed_i`` was high with the fabric's
    acknowledgement or when the fabric timed out.
    An inbound invalidate takes the inbound slot, with ``global_inv`` set,
    and ``cluster_in_ack_o`` pulses at its local done whatever its status,
    with ``cluster_in_ack_failed_o`` high when that status is
    ``StatusFailed`` or the slot gave up. The inbound slot waits on nothing
    outbound.

16. **Catch-up after a failure.** After a broadcast ends with
    ``StatusFailed``, the sequencer's next broadcast is a catch-up broadcast
    with the next epoch: ``sync`` set, zero operands, ``origin`` tile 0 and
    no done. A tile in step takes it like a sync broadcast and only advances
    its epoch. A tile that missed the failed broadcast takes it as a gap,
    flushes everything and adopts the epoch, so its slice stops holding
    requests that carry the failed epoch. A failed catch-up broadcast is not
    followed by another, so each request whose broadcast fails at a tile
    that never answers costs two fatal events and no more. This holds for a
    sync too, because a sync completes on a failed done (rule 12).

Open points
-----------

* The home tile names one held walker at a time and passes the name
  round-robin (rule 10). The models have one walker, one L1 per tile and no
  time, so the naming, the sampled requester, the release and count
  registers and both timers are not modelled, and a walk tagged in the
  middle of a hold, which rule 10 excludes, is not explored.
* A sync completes at its done also while the tile cleans a broadcast,
  holds one in its pending register or takes one in the cycle of the done
  (rule 12). The message model completes it in the first two cases and does
  not explore the third.
