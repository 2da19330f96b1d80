Interface specification
=======================

A Wrentham-TLB tile translates the virtual addresses of one RISC-V core. A
cluster contains eight tiles joined by a unidirectional ring. Each tile holds
the core's instruction TLB and dual-ported data TLB, one slice of the
cluster's shared L2 TLB, four page walkers with walk caches, and a share of
the cluster's shootdown machinery. This document specifies everything that is
seen at a tile's ports and registers. Every type named here is declared in the
package ``wren_pkg``, and every size comes from its configuration struct
``wren_cfg_t``, whose default ``WrenCfgDefault`` is the shipped build.

Translation follows the RISC-V privileged specification with the H extension
(Sv39 and Sv48 for the VS and HS stages, Sv39x4 and Sv48x4 for the G stage,
Svnapot 64 KiB pages, Svpbmt and Svadu). Where this document is silent on the
result of a translation, that specification decides.

Clock and reset
---------------

The tile has one clock, ``clk_i`` (400 MHz target), and one active-low
asynchronous reset, ``rst_ni``. Reset deassertion is synchronized inside the
tile, so the tile leaves reset two cycles after ``rst_ni`` rises. While a tile
is in reset, none of its ports accepts a transfer and none of its outputs
presents one: from the second rising edge of ``clk_i`` after ``rst_ni``
falls, every ready and every valid output is low, ``link_ready_o`` is low and
``irq_o`` is low. The AXI valid outputs drop as soon as ``rst_ni`` falls (see
AXI4 master).

The ring outputs that reach another tile's flops (the flit valids of
``ring_out_o``, ``ring_in_credit_o`` and ``link_ready_o``) change only at a
rising edge of ``clk_i``, also when ``rst_ni`` falls between edges. They are
driven by flops whose reset is synchronized on both edges, and they go low at
the first rising edge after ``rst_ni`` falls. ``link_ready_o`` rises at the
third rising edge after the tile leaves reset. The flit payloads are registers
without reset and also change only at an edge. A neighbour can therefore
sample every ring input without a synchronizer.

At power-on, hold ``rst_ni`` low for at least two rising edges of ``clk_i``,
the depth of the reset synchronizer, as for any other reset.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Shipped
     - Meaning
   * - ``num_tiles``
     - 8
     - tiles on the ring, a power of two
   * - ``l1i_entries``, ``l1d_entries``
     - 32, 48
     - L1 entries
   * - ``l1i_miss_entries``, ``l1d_miss_entries``
     - 4, 16
     - L1 miss-buffer entries
   * - ``l2_ways``, ``l2_sets``
     - 4, 256
     - L2 slice geometry
   * - ``mtq_entries``, ``walkers``
     - 16, 4
     - miss tracker entries and walkers per slice
   * - ``pwc_s_entries``, ``pwc_g_entries``
     - 64, 64
     - walk cache entries per stage
   * - ``ring_depth``
     - 6
     - input buffer slots per class at each stop
   * - ``seq_queue_depth``
     - 16
     - sequencer queue entries, one per slot of each tile
   * - ``axi_ids``
     - 8
     - AXI IDs
   * - ``miss_timeout``, ``miss_retries``
     - 65535, 15
     - reset values of the L1 miss timeout and retry limit
   * - ``sdn_timeout``, ``sdn_retries``
     - 1024, 4
     - reset values of the shootdown timeout and retry limit
   * - ``walk_restart_limit``
     - 4
     - reset value of the walk restart limit (``WALK_CTRL``)
   * - ``axi_drain``
     - 1100
     - cycles after reset during which the AXI port drops responses
   * - ``mem_latency_bound``
     - 1024
     - longest AXI response latency the memory system must meet
   * - ``sdn_hold_limit``
     - 67584
     - cycles after which a starvation hold ends without its releases. It
       must be at least ``64 × (mem_latency_bound + 32)``, and
       ``mem_latency_bound`` at least 234, so that it outlasts the longest
       hold that ends at its releases (see Lost messages)
   * - ``fabric_latency_bound``
     - 65536
     - longest time the fabric adds to the completion of a global
       invalidate in the other clusters, from the handshake to the ack
   * - ``fabric_timeout``
     - 1179648
     - reset value of the fabric timeout (``FABRIC_CTRL``), 0 or at least
       the bound given under Cluster port

Lookup ports
------------

The tile has one instruction lookup port (``ilookup_*``) and two data lookup
ports (``dlookup_*[1:0]``). The three ports are independent.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``*lookup_valid_i``, ``*lookup_ready_o``
     - in, out
     - ``logic``
     - request handshake
   * - ``*lookup_req_i``
     - in
     - ``wren_lookup_req_t``
     - request
   * - ``*lookup_rsp_valid_o``, ``*lookup_rsp_ready_i``
     - out, in
     - ``logic``
     - response handshake
   * - ``*lookup_rsp_o``
     - out
     - ``wren_lookup_rsp_t``
     - response

A request carries a tag chosen by the core, the virtual address, the access
type (``AccLoad``, ``AccStore``, ``AccExec``, and ``AccHlvx`` for a
hypervisor load that requires execute permission), the effective privilege
(``PrivU``, ``PrivS`` or ``PrivM``), the virtualization mode ``virt`` and the
translation context (``wren_ctx_t``: satp, vsatp and hgatp, mstatus SUM and
MXR, vsstatus SUM and MXR, the menvcfg and henvcfg ADUE and PBMTE enables).
For hypervisor loads and stores the core gives the effective privilege and
virtualization mode of the access.

Each accepted request is answered exactly once, on its own port, with its
tag. A hit is answered in the cycle after the request is accepted. A miss is
answered later, and responses of one port can return in any order. A core
that issues two requests with the same tag on one port before the first is
answered cannot tell the responses apart. The response gives either a
translation or a fault:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``fault``
     - ``FaultNone``, ``FaultPage``, ``FaultGuest`` or ``FaultAccess``
   * - ``ppn``
     - physical page number of the 4 KiB page that holds the address
   * - ``size``
     - page size of the translation (``Size4K`` to ``Size512G``)
   * - ``pbmt``
     - effective Svpbmt attribute (the VS stage's when non-zero, else the G
       stage's)
   * - ``gpa``
     - for ``FaultGuest``, the faulting guest physical address
   * - ``implicit_access``
     - for ``FaultGuest``, set when the fault came from an implicit access
       to a VS-stage page table entry

SUM and MXR are applied to every lookup as the request gives them. A change of
an ADUE or PBMTE enable is like a change of the page tables: a translation
cached before the change can still be returned until a fence covers it.

A valid, once raised on any port of the tile, is held with its payload
unchanged until the transfer or a reset of the tile, and the same is expected
of the core, the memory system and the fabric.

The response handshake has its own ready. A port accepts a request only when
it can answer it, so a core that holds ``*lookup_rsp_ready_i`` low also stops
the acceptance of new requests on that port. ``*lookup_ready_o`` never depends
on ``*lookup_valid_i`` in the same cycle. A lookup port also stays not ready
while the tile's epoch is not valid or its sync request has not completed
(see Shootdown), which lasts a few tens of cycles after a reset on an idle
cluster. The sync completes at its done, also a failed one, so a tile that
never acknowledges delays it by the sync broadcast's retries, and it can wait
behind the queue and behind a failed broadcast and its catch-up.

Translation rules
~~~~~~~~~~~~~~~~~

A request is translated without a walk when every stage in use is Bare
(``priv`` is ``PrivM``, or ``virt`` is 0 and satp is Bare, or ``virt`` is 1
and both vsatp and hgatp are Bare). Its ``ppn`` is then ``vaddr[55:12]``, its
``size`` is ``Size4K`` and its ``pbmt`` is 0, and it is an access fault when
``vaddr[63:56]`` is not zero.

The checks of the RISC-V privileged specification apply in its order. An
address that is not canonical for the first stage in use is a page fault
(guest page fault, with ``gpa`` equal to the address, when the only stage in
use is the G stage and the address has bits set above the guest physical
address width). The page table entries are read as that specification's
translation process describes, with these outcomes:

* An invalid entry, reserved bits 60:54 set, W set without R, a misaligned
  superpage, a non-leaf entry at the last level, an N bit with a reserved
  encoding, a PBMT value of 3 or a non-zero PBMT with PBMTE clear, and N,
  PBMT, D, A or U set in a non-leaf entry of any stage are page faults, or
  guest page faults in a G-stage table.
* A permission failure is a page fault at the VS or single stage and a guest
  page fault at the G stage. Implicit reads of VS-stage entries are checked
  as implicit loads against the G stage, on which MXR has no effect, and
  their A/D writes as stores.
* A clear A bit, or a clear D bit for a store, is set by the walker when the
  stage's ADUE enable is set, and is a page fault (guest page fault) when it
  is clear.
* An AXI SLVERR or DECERR on any access of a walk is an access fault.

A store is never answered from a cached translation whose D bit is clear at
either stage. It is walked again, and the walker sets D.

A translation whose VS-stage or single-stage path has G set in any entry is
cached as global. It answers a lookup of any ASID (under the same VMID for a
guest) at that address, as the privileged specification allows for global
mappings. An address space that maps the same address without G, differently,
can therefore receive the global translation of another address space, with
its permissions checked against the lookup's own access. The match ignores the
translation scheme too, so a Sv48 lookup can receive a global translation
walked under Sv39, and the reverse, at an address that both schemes can name.

A 64 KiB translation (Svnapot) is cached from the entry that its walk read,
and it answers a lookup of any address in its 64 KiB range, as the privileged
specification allows for implicit reads of NAPOT entries. The walker sets A
and D only in the entry that it read, so the 16 entries of a range can differ
in A and D. A store to one page of the range can therefore be answered from
the cached translation of another page whose D bit the walker has set, also
while the store's own entry has D clear and ADUE is clear.

Latency
~~~~~~~

A request accepted in cycle 0 that misses in the L1 and hits in the L2 slice
of its own tile is answered with its response valid no later than cycle 8 on
an idle cluster. A request whose home slice is on another tile is answered
no later than cycle 8 plus 2 for each link that the request and its response
cross. The request travels from tile
``s`` to its home tile ``h`` and the response from ``h`` back to ``s``, so
together they always cross ``num_tiles`` links (16 extra cycles on the
shipped ring). The home tile of a request is given under Ring, Home routing.
These figures are for the shipped build.

Response bound
~~~~~~~~~~~~~~

A miss is sent to its home slice only with one of the tile's admission
tokens for that home (see Ring, Admission). Its miss timeout runs from
acceptance until it is answered, through the wait for the ring, the wait for
its response, the wait behind another miss to the same page and every
reissue. It stands still only while the miss waits for a token that its home
has none left to offer. The timeout restarts only when it expires, and each
expiry counts a retry. A miss that was sent is then reissued, and a miss that
the ring has not taken yet goes on waiting. The expiry after
``miss_retries`` retries answers the request with an access fault and a fatal
error record. A request that waits behind another miss to the same page keeps
its own timeout and retries. When that miss reaches its limit, the requests
behind it that have not reached their own are sent again as one miss, so a
request is answered with this access fault only at its own last expiry. A
response that arrives after its miss was reissued still answers it.

An answered miss whose requests may still be answered keeps its token for one
miss timeout after its answer and after the first probe that it then sends (see
Admission), and hands it on at most ``H = max(2 * miss_timeout + 32,
miss_timeout + 80)`` cycles after its answer when the core takes the answer
within 16 cycles. A request of an answered miss that still waits for the
ring is withdrawn without being sent, and so is a probe that the ring has not
taken ``miss_timeout`` cycles after it was ready to leave. The token then
goes back unless that hold still runs. A request for the tile's own slice is
never withdrawn. Its miss-buffer
entry is free again when a probe is answered, or at the latest
``max(miss_timeout, 4096)`` cycles after its answer, or after the first
probe left the tile if that is later, or after a second probe's wait for a token if that is later, and then as soon
as the tile adopts a broadcast. A miss whose timeout
runs is therefore answered within ``B = (miss_retries + 1) * miss_timeout + 64``
cycles of taking its token, and gives its token back within
``B_t = B + H``, using the values of the miss timeout and
retry registers. The wait for a token ends when one of the tile's misses that
hold a token for the same home gives it back, and the L1I and L1D take turns
at the last free token, so every accepted request is answered within
``ceil((l1i_miss_entries + l1d_miss_entries) / C) * B_t`` cycles of
acceptance, where ``C`` is the smaller of the two token caps. With the shipped
values (``C`` = 2, ``B_t`` = 1,179,726) this response bound is 11,797,260
cycles. A lost request or response, a home tile held in reset and a ring that
keeps refusing misses all end within it. A miss timeout of 0 turns the timeout
and the bound off. A request that its home then discards (see Admission) is
never sent again, so its miss may never be answered.

Longest answer under legal load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On a healthy cluster under legal load every miss is answered well before the
retry limit, so only a lost message or a reset can reach it. Legal load is
defined as follows:

.. list-table::
   :header-rows: 1

   * - Party
     - Requirement
   * - Memory
     - accepts each address within 16 cycles and answers within
       ``mem_latency_bound`` (1,024) cycles of the handshake
   * - Core
     - takes each answer on a response port within 16 cycles
   * - Fences
     - at most one broadcast (fence, command or inbound invalidate) per
       262,144 cycles in the cluster
   * - Page tables
     - the entries of a missing page are not rewritten while the miss is
       open, and no other agent fails a walker's exclusive write

Under these rules one access of a walk takes at most 1,056 cycles (the
memory's 1,040 and 16 for the walker's step and the shared memory port), and
a nested walk of 24 accesses takes at most 25,344 cycles (W). Each term below
is counted from the end of the one above it.

.. list-table::
   :header-rows: 1

   * - Term
     - Rule
     - Cycles
   * - wait for an admission token
     - the at most 19 other misses of its own tile to the same home take the
       home's two tokens (eight tiles) in turn, so the miss waits for at most
       nine of them, each served within the service time below and then
       keeping its token for up to two miss timeouts and 32 cycles (see
       Response bound)
     - 4,400,910
   * - ring, both ways
     - 8 links, at most 32 cycles a link and class
     - 512
   * - wait for dispatch
     - oldest-first dispatch, 15 other entries, 4 walkers
     - 101,376 (4 W)
   * - walk
     - 24 accesses
     - 25,344 (W)
   * - one redo of a merged requester
     - queued behind at most 15 entries, then walked
     - 126,720 (5 W)
   * - restarts
     - at most two broadcasts in the service time, each costing two walks
       and the epoch wait (a walk on the reserve walker is given back and
       waits for another walker)
     - 102,400
   * - answers
     - at most 272 answers ahead in the MTQ, and the core's 16 cycles
     - 2,048
   * - service time (the last five terms)
     -
     - 357,888
   * - longest answer
     -
     - 4,759,310

The miss timeout stands still during the wait for a token, so only the last
six terms, 358,400 cycles, count toward the retry limit of 1,048,560 cycles
(``(miss_retries + 1) * miss_timeout``). A request or response lost once is
reissued at the next expiry of the miss timeout, at most 65,535 cycles later,
and is then answered within the same 358,400 cycles, 423,935 in all. A walk that sets A or D makes two more accesses for each update,
and a merged requester is walked again more than once only when the walk of
another requester of its entry faults before it reaches a translation, or
when its page tables change while it waits. Neither is covered by these
figures.

Under this legal load no walk restarts often enough to be held. Under a
sustained stream of fences that mark every walk, which breaks the fence rate
above, every walk still completes within ``L × (W_ad + C) + (walkers - 1) ×
N_w`` cycles of its dispatch to a walker other than the reserve walker, where
``L`` is ``WALK_CTRL.RESTART_LIMIT``, ``N_w = W_ad + 2C + B + H`` and
``W_ad``, ``B`` and ``H`` are as under Lost messages. ``C`` = ``A`` + ``T``
(2,080), the walk's outstanding access and the cleaning of the marking
broadcast, with ``A`` and ``T`` as under Lost messages. That is 596,419
cycles at the shipped values for nested walks with every update, and 353,601
for such a walk with no other held walk in its slice. A walk that first went to the reserve walker spent
at most ``W_ad + C`` there before. The miss that waits for the walk is not
bounded in the same way. Its home discards its reissues while its first
request is inside (see Admission), and a walk restarted by the stream may not
answer that request within ``(miss_retries + 1) * miss_timeout``. Under such
a stream a miss of a context that the fences name can therefore reach its
retry limit and be answered with an access fault and a fatal record. It
never hangs.

The walks of a context that no fence names are kept apart from this. The
highest walker of each slice is the reserve walker. It gives a walk that a
broadcast marks back to the slice's queue instead of restarting it, and a
walk that has been given back goes only to the other walkers. The reserve
walker takes the oldest queued miss that has not been given back. A scan of
a slice gives a waiting G-stage lookup of a walker one slot in every 16. A
miss whose walk no broadcast marks (its context is named by no fence,
command or inbound invalidate while it is in the slice) therefore waits for
the reserve walker behind at most the 15 other entries, each of which holds
it for at most ``W + C``, whatever the walks of other contexts do. Counted
as in the table above, it is answered within ``R + 15 × (W + C) + W + A_q +
1,280`` = 440,544 cycles of taking its token, where ``R`` = 512 is the ring
both ways, ``A_q`` = 2,048 the answers ahead, and 1,280 the wait of its own
walk and the 15 others behind scans (5 G-stage lookups of 16 cycles a walk).
That is well before its retry limit, so fenced walks never bring it to that
limit. As in the table, the figure leaves out A and D updates and a merged
requester that has to be walked again.

While a tile never acknowledges, every broadcast fails, marks the walks of
its context and is followed by no hold, so nested walks of that context do
not complete until the fences stop, and misses of that context can end at
their retry limit with an access fault and a fatal record. A walk of that context
on the reserve walker is given back at the first broadcast that marks it, so
misses of other contexts to the same slice are still answered under the rule
above. Software should stop fencing after a fatal record that names a silent
tile.

A tile held in reset on the route of a held answer stops that answer. The
hold then ends at ``sdn_hold_limit``, the next broadcast can reach the
requester's L1 first, and the L1 drops the answer, so the miss is walked
again from no restarts.

Fence port
----------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``fence_valid_i``, ``fence_ready_o``, ``fence_req_i``
     - in, out, in
     - ``wren_fence_req_t``
     - local fence
   * - ``fence_rsp_valid_o``, ``fence_rsp_ready_i``, ``fence_rsp_o``
     - out, in, out
     - ``wren_fence_rsp_t``
     - completion with status

A fence request gives the instruction (``kind``), whether rs1 and rs2 were
given (``use_addr``, ``use_id``), the address (a virtual address, or for
HFENCE.GVMA the guest physical address), the ASID and the VMID.

.. list-table::
   :header-rows: 1

   * - Kind
     - Entries invalidated
   * - ``FenceSfenceVma``
     - translations made with ``virt`` = 0, by address and by ASID when
       given (an ASID fence keeps global entries)
   * - ``FenceHfenceVvma``
     - translations made with ``virt`` = 1 under ``vmid``, by guest virtual
       address and by ASID when given
   * - ``FenceHfenceGvma``
     - every translation made with ``virt`` = 1 under ``vmid`` (or under
       every VMID when ``use_id`` is 0), whatever the address

An address fence covers every cached translation that contains the leaf entry
for that address, including the 4 KiB pieces of a larger VS-stage page that
a smaller G-stage page split.

One fence is in progress per tile at a time, and ``fence_ready_o`` is low
until its response has been taken. A local fence invalidates the L1s of its
own tile and every L2 slice, walk cache and walk of the cluster. Its response
means that no lookup accepted on this tile after the response is taken
returns a translation that the fence invalidated, and no L2 slice or walker of
the cluster will return one to any tile. ``StatusFailed`` means that a tile
did not acknowledge within the retry limit, or that the sequencer on tile 0
could not be reached within the retry limit. The invalidation was still
applied on every tile that acknowledged.

Command port
------------

The command port (``cmd_*``, same signals and types as the fence port) takes
a global invalidate with the operands of a fence. A global invalidate also
invalidates the L1s of every tile and is sent out of the cluster port. Its
response comes once every tile has acknowledged and the fabric's
acknowledgement of it has arrived on ``cluster_out_ack_i`` or timed out (see
Cluster port). The status is ``StatusFailed`` when the shootdown in this
cluster failed, when the fabric reported a failure with
``cluster_out_ack_failed_i`` or when the acknowledgement timed out. The
command port and the fence port share the tile's originator slot, so one of
them is in progress at a time. A new command is also held until the previous
one has been answered. The command port takes a command only while the
tile's epoch is valid, so after a reset it waits for the tile's sync, and on
tile 0 for the recovery flush (see Reset of one tile alone).

Cluster port
------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``cluster_out_valid_o``, ``cluster_out_ready_i``, ``cluster_out_o``
     - out, in, out
     - ``wren_fence_req_t``
     - global invalidate to the fabric
   * - ``cluster_out_tag_o``
     - out
     - ``wren_cluster_tag_t``
     - tag of the outbound invalidate, part of its payload
   * - ``cluster_out_ack_i``
     - in
     - ``logic``
     - one-cycle pulse, the fabric has applied the outbound invalidate named
       by ``cluster_out_ack_tag_i``
   * - ``cluster_out_ack_tag_i``
     - in
     - ``wren_cluster_tag_t``
     - valid with ``cluster_out_ack_i``, the tag of the invalidate it answers
   * - ``cluster_out_ack_failed_i``
     - in
     - ``logic``
     - valid with ``cluster_out_ack_i``, the fabric reports that the
       outbound invalidate failed
   * - ``cluster_in_valid_i``, ``cluster_in_ready_o``, ``cluster_in_i``
     - in, out, in
     - ``wren_fence_req_t``
     - global invalidate from the fabric
   * - ``cluster_in_ack_o``
     - out
     - ``logic``
     - one-cycle pulse, the inbound invalidate has completed in this cluster
   * - ``cluster_in_ack_failed_o``
     - out
     - ``logic``
     - valid with ``cluster_in_ack_o``, the shootdown of the inbound
       invalidate in this cluster failed

One outbound invalidate is outstanding per tile. One inbound invalidate is
taken at a time, and ``cluster_in_ready_o`` stays low until its
acknowledgement has been sent. The acknowledgement is sent whatever the
status of the shootdown in this cluster, and ``cluster_in_ack_failed_o``
reports a failure with the same status rule as a fence response. Accepting
and completing an inbound
invalidate never waits on an outbound acknowledgement, so two clusters whose
global invalidates cross do not wait on each other.

Each outbound invalidate carries a tag in ``cluster_out_tag_o``, held with
``cluster_out_o`` from the cycle valid rises until the handshake. The fabric
returns the tag unchanged in ``cluster_out_ack_tag_i`` with the ack, and
treats it as opaque. The fabric must send one ack for each outbound
invalidate, in or after the cycle of its handshake. The fabric's end of the
port is reset with the tile, which is how the fabric learns that an inbound
invalidate in progress was dropped (see Reset of one tile alone). An ack that
the fabric still sends after a reset of the tile, for an invalidate handed
over before it, is stray and changes nothing.

.. list-table:: ``wren_cluster_tag_t``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 39:24
     - ``epoch``
     - the tile's epoch when the command was taken
   * - 23:0
     - ``serial``
     - the command's number since the tile's reset, starting at 1

The tile takes an ack as the answer of the outstanding invalidate only when
its tag equals the invalidate's tag, the handshake has taken place in that
cycle or earlier, no ack of the invalidate has been taken yet and the
invalidate has not timed out. Every other ack is stray, and it is dropped
without changing the command in progress. Stray acks include:

* an ack while no command is in progress, or after its command has been
  answered or has timed out;
* an ack before the handshake, the cycle before it included, whatever its
  tag;
* a second ack of an invalidate, also one that arrives after the next
  invalidate's handshake;
* an ack whose tag is not the outstanding invalidate's;
* an ack after a reset of the tile for an invalidate handed over before it.

The serial field advances by one for each command, and at most one command
is handed over a cycle, so two commands with the same serial are handed over
at least 2^24 cycles apart, which is more than the largest timeout (2^24 - 1
cycles). An ack that arrives within 2^24 - 1 cycles of its own invalidate's
handshake, and so every ack that comes within the timeout, therefore never
names a later invalidate. The epoch field separates the lives of a tile.
After a reset the tile takes a command only while its epoch is valid, and
that epoch is newer than every epoch the tile held before the reset (see
Reset of one tile alone), so a tag from before the reset never equals one
after it while fewer than 32,768 broadcasts lie between them. A late ack can
name a later invalidate only if it arrives 2^24 or more cycles after its own
handshake and the tile has taken no new epoch in between.

The tile times the fabric. The wait for an ack starts at the handshake, and
an ack is taken up to and including the cycle that lies
``FABRIC_CTRL.TIMEOUT`` cycles after the handshake cycle. If none has been
taken by the end of that cycle, the invalidate times out. The command then
completes with ``StatusFailed`` once its shootdown in this cluster has also
completed, and the tile raises a fatal event in the ``SDN_FATAL`` record. Its
information has bit 8 set and bits 31:16 hold the epoch field of the
invalidate's tag. Every other bit is clear, so no tile is named. The event
belongs to the cycle after the timeout, or to the first later cycle in which
neither the sequencer nor a slot raises a fatal event.

A value of 0 turns the timer off, so a command whose ack never comes then
keeps the command port busy until the tile is reset. A write of
``FABRIC_CTRL`` applies to a waiting invalidate from the cycle after the
write's access phase, so a smaller value can time it out at once. The tile
does not time the handshake itself, and ``cluster_out_valid_o`` stays high
until the fabric takes the invalidate. Fences and inbound invalidates go on
while a command waits for its ack.

The ack of a global invalidate comes once the invalidate has completed in
every other cluster. In another cluster of this design it takes an inbound
slot and completes within ``Q × (B + L_h) + B`` cycles (1,099,704 shipped),
the bound of a fence whose hold ends at its limit (see Lost messages). The
fabric must add at most ``fabric_latency_bound`` cycles (65,536 shipped) to
that, for its own transit and for clusters of other designs. A timeout of at
least ``Q × (B + L_h) + B + fabric_latency_bound`` (1,165,240 shipped)
therefore times out only a fabric that breaks its bound or a cluster that
loses a message. The shipped reset value, 1,179,648 cycles (2.95 ms at 400
MHz), meets it, and the tile checks the rule on its configuration when it
is built. Each lost invalidation message in the other cluster adds its loss
term from the Lost messages table, so you raise the timeout, or turn it off,
if the other clusters may lose messages while your commands wait.

The tile records a stray ack in the ``UNEXPECTED`` record as uncorrected,
with bit 10 of the information set, bit 0 set when
``cluster_out_ack_failed_i`` came with the ack, and every other bit clear. No
other unexpected event sets bit 10. The stray ack is an event of the cycle
after it arrives, and one that meets another unexpected event may be
recorded later still (see Admission). An ack that waits is recorded with bit
0 set when any stray ack that has waited since the wait was last empty came
with the failed flag.

Ring
----

The ring ports connect tile ``i``'s ``ring_out_o`` and ``ring_out_credit_i``
to tile ``i+1``'s ``ring_in_i`` and ``ring_in_credit_o`` (modulo
``num_tiles``). Each tile's ``link_ready_o`` goes to both neighbours, as
``down_link_ready_i`` of its upstream neighbour and ``up_link_ready_i`` of
its downstream neighbour. The tile's position is the ``tile_id_i`` strap, and
tile 0 also acts as the cluster's invalidation sequencer. The tile registers
the strap while it is in reset and uses only that register, so ``tile_id_i``
must be stable while ``rst_ni`` is low and for the whole time the tile is out
of reset. A change of the strap takes effect only through a reset.

Classes and credits
~~~~~~~~~~~~~~~~~~~

The ring has three classes on separate channels: requests
(``wren_ring_req_t``), responses (``wren_ring_rsp_t``) and invalidations
(``wren_ring_inv_t``). ``wren_ring_flits_t`` carries, per class, a valid bit,
the flit and its parity. ``wren_ring_credits_t`` carries one credit bit per
class in the reverse direction.

* Each stop has a ``ring_depth``-slot input buffer per class. A sender may
  send a flit of a class only when it holds a credit for that class, and a
  credit pulse returns one slot.
* A sender's credit count is zero out of reset and stays zero while its
  ``down_link_ready_i`` or its own ``link_ready_o`` is low. A receiver
  returns no credit while its ``up_link_ready_i`` or its own
  ``link_ready_o`` is low, except one credit decided before
  ``up_link_ready_i`` fell, which the sender, then in reset, does not count.
  Once both are high it returns exactly its free slots, one a cycle. A flit
  that arrives while ``up_link_ready_i`` is low is ignored.
* At each stop, pass-through and local injection share the output
  round-robin. A stop injects a local flit of a class only when it holds at
  least two credits for that class, and passes a flit through with one, so
  every class always keeps a free slot on the ring.
* A local flit that has waited 16 cycles makes its stop hold pass-through
  flits of that class in its input buffer, for as long as the downstream stop
  has returned at least two credits in the last eight cycles. The held flits
  keep their credits until they leave. The stop injects as soon as it holds
  two credits. If the downstream stop returns a credit at least every four
  cycles, the stop sends its next local flit of the class within 26 cycles,
  however much pass-through traffic it carries.
* A hop, meaning one link crossed, costs two cycles.
* Every flit is ejected at its destination on arrival, requests included.
  A request never waits on the ring for its home slice.

Parity
~~~~~~

A flit's parity has one bit per 32 flit bits. Bit ``g`` is the even parity of
flit bits ``32g`` to ``32g+31``, with bits above the flit's width taken as
zero (``req_parity``, ``rsp_parity`` and ``inv_parity`` in ``wren_pkg``).
Parity is checked as a flit is written into each stop's input buffer. A flit
with a parity error is dropped, its credit is returned and a corrected error
is recorded. Lost requests and responses are recovered by the L1's miss
timeout, and lost invalidation messages by retransmission.

Admission
~~~~~~~~~

A tile sends a request to a home slice only while it holds fewer requests
inside that slice than its token cap. With ``E = mtq_entries`` and ``N =
num_tiles``, the cap is ``T = E / N`` for each other tile's slice and ``L =
E - (N - 1) * T`` for the tile's own slice (2 and 2 shipped). A request is
inside from the cycle its home admits it until a response for the same tile,
L1 port and miss-buffer entry leaves the slice, whatever its generation. A
miss keeps its token through its reissues, so the requests of all tiles
inside one slice never number more than ``E``. A build must have
``mtq_entries`` of at least ``num_tiles``.

At its home, a request that arrives while an earlier generation of the same
entry is inside is discarded without a record, and the entry is answered by
that earlier generation. A request that arrives while its tile's cap is
already reached is discarded and recorded in the ``UNEXPECTED`` record as
uncorrected, with bit 9 of the information set, bit 8 set for a request from
the tile itself, and bits 7:0 holding the requester's tile, L1 port and
entry (``{tile, port, entry}``). This happens only after the requester was
reset, or when a request or probe of a miss that was already answered
reaches its home, or is still inside, after its entry gave its token back
(see Response bound). The
requester recovers through its miss timeout.

An L1 miss-buffer entry is not given to a new miss while a request of its
last miss may still be answered with an issue epoch that the new miss would
take, so no answer of one miss ever reaches a later miss of the entry.
Because a home answers the requests of an entry in the order they arrive and
discards them as above, an answer shows that every earlier request of the
entry was answered, discarded or lost. An entry whose miss was answered
while later requests were outstanding sends its request again to its home as
a probe, with the entry's next generation and issue epoch, once the core has
taken the answer. The answer to the probe is not used, and it frees the
entry. An answer of an earlier request that arrives after the probe left
shows that the home may have discarded the probe behind that request, so the
entry sends a second probe when such an answer arrives within
``max(miss_timeout, 4096) / 2`` cycles of the first probe. It never sends a
third, because a probe sent while the last one is still inside the home
would be discarded in turn. A probe that the ring refuses for a miss timeout
is withdrawn (see Response bound) and counts as one of the two.

The generation field tells eight requests of an entry apart. An entry asks
for a broadcast when its probes are still unanswered ``max(miss_timeout,
4096)`` cycles after it was answered, or after the first probe left the tile
if that is later, and at once when its answered
miss has more requests that may still be answered than the field tells
apart, so that it cannot send a probe. A tile other than tile 0 then sends a
sync, and tile 0's sequencer a catch-up broadcast (see Shootdown). Every
broadcast that the tile adopts moves its epoch on. Once the tile's epoch is
newer than the issue epoch of every request of the entry, the entry is free,
and the next miss of the entry takes only answers issued at the epoch of its
allocation or later.

The ``UNEXPECTED`` record takes one event a cycle. When events meet in a
cycle, the tile records an unexpected invalidation message first, then a
stray ack on the cluster port, then a discarded request from the ring, then a
discarded request from the tile itself. Each event that waits is recorded in a
later cycle with no event ahead of it, so ``COUNT`` includes it. While
discarded requests wait, each is recorded with the information of the first
of them.
Up to 65,535 stray acks, 65,535 discarded requests and, behind the ring's
discards, 65,535 discards of the tile's own requests can wait, and a further
one that meets a full wait is not recorded. A wait is full only when 65,535
events of its kind wait ahead of it, which ``COUNT`` no longer tells apart
from more once it saturates. A reset of the tile clears the events that
wait, as it clears the records.

Home routing
~~~~~~~~~~~~

An L1 miss goes to the slice of its home tile,
``home_hash(vpn, vmid, log2(num_tiles))``, where ``vpn`` is the 4 KiB page
number of the address (``vaddr[49:12]``) and ``vmid`` is hgatp's VMID for a
request with ``virt`` = 1 and zero otherwise. The function XORs the page
number's low ``log2(num_tiles)`` bits with a fold of the remaining page number
bits and of the VMID, three bits at a time. Requests whose home is the tile
itself do not use the ring.

Flit formats
~~~~~~~~~~~~

Every flit starts with its destination tile ``dst``. A request flit carries
the slice request ``wren_l2_req_t``: the requester (tile, L1 port, miss-buffer
entry and generation), the requester's epoch, the 4 KiB page number, the
access needs, the walk enables and each stage's mode, ASID or VMID and root.
A response flit carries ``wren_l2_rsp_t``: the requester, the epoch of the
request (``issue_epoch``), the epoch at which its data was read (``epoch``),
the hold bit (set on every answer of a walk that holds the sequencer), the
fault, the faulting guest physical address and the translation
(``wren_xlate_t``). An invalidation flit carries ``wren_inv_msg_t``, whose
message types are listed under Shootdown.

Shootdown
~~~~~~~~~

Every invalidation is serialized through the sequencer on tile 0 and given
the next 16-bit cluster epoch. Epochs compare by serial-number arithmetic
(``epoch_newer``).

.. list-table::
   :header-rows: 1

   * - Message
     - From
     - To
     - Content
   * - ``InvRequest``
     - originator slot or inbound slot
     - tile 0
     - originating tile, slot, 4-bit request number, resend flag, global
       flag, sync flag, operands
   * - ``InvCancel``
     - a slot that gives up
     - tile 0
     - slot, request number
   * - ``InvBroadcast``
     - tile 0
     - every tile (``bcast`` set)
     - epoch, originating tile, slot, request number, global flag, sync flag,
       operands, full flush, and the sequencer's timing for it (``timing``:
       timeout and retry limit)
   * - ``InvAck``
     - each tile
     - tile 0
     - epoch, hold
   * - ``InvRelease``
     - a tile whose L1s received responses with the hold bit
     - tile 0
     - the responses' epoch, their number in ``count``
   * - ``InvRelease`` count (``hold`` set)
     - the home tile of a held walk, after its last answer
     - tile 0
     - the walk's start epoch, the number of answers tagged in ``count``
   * - ``InvDone``
     - tile 0
     - originating tile
     - slot, request number, sync flag, status, the broadcast's epoch and
       operands (no operands in a done sent again from the kept record)
   * - ``InvQuery``
     - tile 0, after its own reset
     - every tile and back to tile 0 (``bcast`` set)
     - the copy number in ``reqnum``, 0 for the first copy
   * - ``InvQuery`` reply
     - each tile
     - tile 0
     - whether the tile's epoch is valid, and the newest epoch it has
       received

Every message names its sending tile in ``src``, and every field that the
table does not list for its type is zero.

A tile that receives a broadcast cleans its arrays and then acknowledges. A
local fence cleans the L1s of its originating tile only, and a global
invalidate cleans every L1. Both clean every L2 slice, walk cache and walk in
flight. A tile acknowledges duplicates of a broadcast it has already
processed. The sequencer repeats a broadcast to the tiles that have not
acknowledged within its period, and after the retry limit it completes the
request with ``StatusFailed`` and records a fatal error naming the missing
tiles, then sends one catch-up broadcast (``sync`` set, no operands) so that
the missing tiles resynchronize. The timer counts from the cycle in which a
broadcast is accepted onto the ring.

Every broadcast carries in ``timing`` the timeout and retry limit of tile 0's
``SDN_CTRL`` at its start, and the sequencer applies those to it. Its period
is the smaller of that timeout and the previous broadcast's, so a raise of
the timeout takes effect from the second broadcast after it. A tile keeps the
timing of the last broadcast it took (first copy or repeat), and both of its
slots size their windows from it. Until a tile takes its first broadcast
after reset, its own ``SDN_CTRL`` times its sync, so writing ``SDN_CTRL`` on a
tile other than 0 has no effect once that tile has taken a broadcast. Tile
0's ``SDN_CTRL`` also times the epoch query after its reset.

The sequencer queues one request per slot per tile, and a request replaces
the queued one of its slot. A request that repeats the broadcast in progress
(same slot, number and tile) is dropped, because its done follows. The
sequencer keeps the done of the last completed request of each slot, with
its status and its broadcast's epoch, and answers a request with the resend
flag and that number by sending the kept done again, without a broadcast. A
sync of the tile, a request with another number for the same slot, or a
cancel with the kept done's number drops the kept done, and a done is not kept for a broadcast in
progress that one of them has superseded. A cancel drops the queued request
of its number, and a cancel of the broadcast in progress ends that broadcast
as failed, with no done and a fatal record naming the tiles that had not
acknowledged, followed by the catch-up.

The sequencer takes a cancel in the cycle after it reaches tile 0, also when
it arrives in the cycle in which its request is picked. Every copy of the
cancelled broadcast (first copy or repeat) that tile 0 sends onto the ring
after that cycle is in catch-up form: ``sync`` set, ``origin`` tile 0 and no
operands. This holds for a copy that was waiting in tile 0's ring output
behind a stalled link and for one still in the sequencer, and tile 0 takes
its own copy in that form too. A tile takes such a copy like the catch-up, so
it only moves its epoch on, or flushes everything if it missed a broadcast. A
copy that went onto the ring earlier is still delivered, including a copy
held in the link buffers of the tiles ahead of a tile in reset. A slot
answers before its cancel reaches the sequencer. A slot of tile 0 hands its
cancel to the sequencer inside the tile, where messages that stay in the
tile go ahead of the sequencer's while the ring output is taken, and a slot
of another tile sends it over the ring, so a copy can still leave tile 0
between the answer and the cancel's arrival.

An originating slot sends its request, and sends it again with the resend
flag set in these cases:

* two periods after the latest send, or after its own broadcast reached the
  tile, without its done;
* at once, when a broadcast of a queued request reaches the tile after its
  own broadcast and its done has not come, because the done leaves tile 0
  ahead of the next broadcast;
* at once, when a broadcast shows that the round-robin turn has passed its
  entry (``2 × tile + slot``) since the send;
* at once, when an epoch query shows that the sequencer was reset.

The round-robin turn is followed from the first broadcast of a queued request
that reaches the tile after the send. The sequencer picks the first queued
entry after the last one it picked, a catch-up and a recovery flush do not
take a turn, and a broadcast cannot end without this tile's acknowledgement,
which leaves after the request. So a broadcast whose entry lies after the
reference and not before the slot's own entry shows that the request was
lost. A turn from an entry back to itself is a whole turn.

A repeat on an epoch query is not a retransmission, and it raises no
``INV_RETRY`` record and no ``RETRANSMIT`` count. It belongs to every reset of
the sequencer, power-on included, because a slot cannot tell whether its
request reached the sequencer before that reset. At power-on every tile other
than tile 0 therefore sends a new sync when it hears the query. The
sequencer serves its queue only after the recovery flush, so the new sync
takes the place of the first one and costs no broadcast. Every other repeat
of a slot, and every repeat of a broadcast by the sequencer, is a
retransmission.

A repeat of the epoch query is a retransmission only when a copy or a reply
was lost. Each copy of the query comes back to tile 0 round the ring after
the last tile has taken it, and the ring keeps the copies in order. With
``G = 2 × num_tiles + 32`` cycles (48 shipped), which covers the wait of a
reply behind its copy, the sequencer records a repeat of the query:

* when it is sent, if the copy before it came back at least ``G`` cycles
  earlier;
* when a later copy comes back first, because the copy before the repeat
  was then lost;
* ``G`` cycles after the copy before it comes back, if a tile has still not
  replied to any copy.

A copy that waits on the ring ahead of a tile in reset, as at a power-on
that releases tile 0 first, comes back after that reset, so the repeats sent
meanwhile are recorded only if a reply is then missing. A query repeat can
therefore raise its ``INV_RETRY`` event and ``RETRANSMIT`` count some time
after it was sent. A copy from before a reset of tile 0 that comes back
after it cannot be told apart from a copy of the new query, so a reset of
tile 0 while copies of its earlier query wait on the ring can record up to
``SDN_CTRL.RETRIES`` query repeats that follow no loss.

A slot gives up when its tile has taken no broadcast or query for
``(sdn_retries + 1) × 2 × (sdn_retries + 2)`` periods and then
``sdn_hold_limit + 34 × num_tiles + 72`` cycles (67,928 shipped) since the
later of its first send and the last one taken, or when ``sdn_retries + 1``
failures have been counted. The cycles past the periods cover one hold that
runs to its limit, in which no broadcast is sent, together with the ring and
broadcast times around it at any ``SDN_CTRL`` value. A failure is a pass over its entry, a missed done, or
``4 × num_tiles + 2`` broadcasts of other requests since the last failure
without its own, and each of them but the last sends the request again. Its
fence, command or
inbound invalidate completes with ``StatusFailed``, the tile raises a fatal
event whose bitmap names tile 0, and the slot sends ``InvCancel``. A new
request of the slot may replace a cancel that has not left, which has the
same effect at the sequencer. A done that arrives in the cycle of a repeat or
a give-up wins. A done that arrives after a give-up is dropped, so a fence
can end with ``StatusFailed`` although its done was on its way.

A tile other than tile 0 sends a sync request when it leaves reset. Its sync
completes at the sync's done, whatever the done's status, once the tile has
adopted a broadcast, is cleaning one, holds one waiting to be cleaned or
takes one in the cycle of the done. Otherwise the tile sends a new sync. A
done completes a request only when its sync flag matches the request's. A sync waits
``2 × (sdn_retries + 2)`` periods, not two, before it is sent again, because a
new sync while its broadcast fails at a silent tile would fail again. It is
sent again with a new number, never with its own, so no sync has two dones,
and a done from an earlier life of the tile never completes it. A sync never
gives up.

A tile other than tile 0 also sends a sync when one of its L1s asks for a
broadcast (see Admission), once neither of its slots has work, because the
sequencer clears the queued requests of a tile that syncs. Its broadcast
is taken like the catch-up. Tile 0 sends no sync. When one of its L1s asks
for a broadcast, its sequencer sends a catch-up broadcast once it is idle,
unless a queued request is picked first, since every broadcast moves the
epoch on.

After its own reset the sequencer sends an epoch query, and then a
recovery flush (``sync`` and ``op.full`` set) whose epoch is 257 past the
newest one reported, so that it is newer than any epoch that a tile which
did not answer, or tile 0 before its reset, may have used. A tile cleans the
recovery flush as a full flush unless its epoch is valid and equal to the
flush's epoch. In that case the flush is a repeat of one the tile has already
cleaned, and the tile only acknowledges it. The sequencer takes requests and
cancels during its query and recovery flush.

A walk that keeps being restarted by fences asks the sequencer to hold the
next broadcast. A walk is held once it has restarted ``WALK_CTRL.RESTART_LIMIT``
times, and each slice names one of its held walks at a time. The name passes
to the next held walker in round-robin order when the named walk ends or is
no longer held. A tile's acknowledgement asks for the hold only when the
cleaning of that broadcast marked the named walk and will restart it, so the
walk then starts again with that broadcast's epoch. Every answer of that one
walk, to its first requester and to each requester merged behind it, carries
the hold bit, and no other walk of the tile is tagged for the same hold. The
home tile tells the sequencer how many answers it tagged, and each tile whose
L1 receives a tagged answer sends ``InvRelease`` for it, both with the walk's
start epoch. The sequencer starts the next broadcast only when every tile
that asked has sent its count and the releases make up the counts, so that
broadcast cannot reach any of those L1s ahead of its answer.

An L1 releases a tagged answer when it takes it, when the answer reports a
fault, and when the miss entry that it names no longer waits for it (the
entry was answered, is free or holds another miss, also after a reset of the
tile). A miss entry that still waits but cannot take the answer, because it
is of another generation or was read before the miss was issued or before a
matching invalidation, sends its miss again at once and owes the release.
The owed release is sent with the entry's next answer, whether the L1 takes,
drops or ignores it, or when the entry reaches its retry limit, and a reset
of the tile drops it. The ignored answer has just left the home, so the new
request is admitted, and the slice still holds the page because no broadcast
runs during the hold. The hold therefore lasts until the miss is answered.

A hold that the releases do not end lasts ``sdn_hold_limit`` cycles from the
cycle in which the broadcast's done leaves the sequencer, and then raises a
corrected record. Done messages sent again during the hold do not restart
that count, and ``SDN_CTRL`` does not time the hold. The detailed protocol
rules are in the protocol model document.

Lost messages
^^^^^^^^^^^^^

The table gives, for the loss of one invalidation message, the longest time
from the loss to the repeat of the same message, and the longest time in
which the fence or command then completes. Legal load for these figures is
the heaviest the protocol allows: every slot of every tile busy and
broadcasts back to back, every broadcast marks every walk, memory answers at
``mem_latency_bound``, and every walk is a nested Sv48 over Sv48x4 walk with
every A/D update, with no other loss or reset. ``T`` is the timeout, ``r``
the retry limit, ``N = num_tiles``, ``Q = 2N`` the queue entries, ``R = 4N +
8`` the ring from a tile to tile 0 and back, ``B = T + 2N + 40`` the longest
broadcast on a healthy cluster, ``H`` the longest hold that ends at its
releases, ``L_h`` = ``sdn_hold_limit`` and ``D = B + H`` the longest time
between two broadcast starts. The figures are for the shipped values (``T`` =
1,024, ``r`` = 4, ``N`` = 8, ``L_h`` = 67,584) and assume that a tile cleans
any broadcast within ``T`` cycles.

``H`` is ``A + W_ad + E`` (60,201 shipped). ``A`` = ``mem_latency_bound`` +
32 is one walk access (1,056), and the restart of the held walk waits for at
most one. ``W_ad`` is 53 accesses (55,968): the 24 reads of the nested walk,
two more for each of the 7 A or D updates that it can need (five G-stage
leaves, the VS-stage leaf and the G-stage leaf of its update), the 4
reads that translate the VS-stage leaf's address for its update, and 11
exclusive reads and writes again after another walker's update of a shared
entry made one fail. ``E`` is the tail of the last answer (3,177): the MTQ
answers ahead of it and the core (2,048), the ring to the requester and from
it to tile 0 (512), the L1 and its two release registers (3), the wait at the
tile's ring output behind two slot probes and a count (96), and the new
request and its answer when the L1 owes the release of an answer that it
could not take (518). A hold that does
not end at its releases ends ``L_h`` after its done left the sequencer, so a
fence always completes within ``Q × (B + L_h) + B`` (1,099,704) cycles plus
the loss terms below.

.. list-table::
   :header-rows: 1

   * - Lost message
     - Loss to repeat
     - Shipped
     - Fence or command completes within
   * - ``InvRequest`` (also a resend)
     - ``2T + R``
     - 2,088
     - ``2T + R + Q × D + B`` (983,664)
   * - ``InvRequest`` of a sync
     - ``2 × (r + 2) × T + R``, or at once on a pass over its entry
     - 12,328
     - the sync completes within ``2 × (r + 2) × T + R + Q × D + B``
       (993,904)
   * - ``InvBroadcast`` (first copy or repeat)
     - ``T + 2N + R``
     - 1,080
     - ``Q × D + T + B`` (982,600)
   * - ``InvAck``
     - ``T + 2N + R``, as the acknowledgement of the repeat
     - 1,080
     - ``Q × D + T + B`` (982,600)
   * - ``InvDone``
     - ``2T + R``, as the kept done sent again
     - 2,088
     - ``Q × D + B + 2T + R`` (983,664)
   * - ``InvDone`` of a sync
     - at the next broadcast, or ``2 × (r + 2) × T + R``, as a new sync
     - 12,328
     - the sync completes within ``Q × D + B + 2 × (r + 2) × T + R``
       (993,904)
   * - ``InvRelease`` (release or count)
     - not repeated, the hold ends ``L_h`` after its done left the sequencer
     - none
     - ``Q × D + B + L_h - H`` (988,959)
   * - ``InvQuery`` or its reply
     - ``T + R``, as the next query
     - 1,064
     - recovery flush within ``(r + 1) × T`` of the query
   * - ``InvCancel``
     - not repeated
     - none
     - at most one broadcast of the cancelled request after its answer,
       whose done is dropped

With the shipped values ``D`` is 61,281 cycles, so a fence that loses one
request completes within 983,664 cycles, and within 20,448 when no broadcast
is followed by a hold. A hold starts after the done of the broadcast that
asked for it, so it never lengthens that shootdown, and the shootdown time
of a single invalidate is not affected.

AXI4 master
-----------

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
     - Type
   * - AW
     - ``axi_aw_valid_o``, ``axi_aw_ready_i``, ``axi_aw_o``
     - ``wren_axi_ax_t``
   * - W
     - ``axi_w_valid_o``, ``axi_w_ready_i``, ``axi_w_o``
     - ``wren_axi_w_t``
   * - B
     - ``axi_b_valid_i``, ``axi_b_ready_o``, ``axi_b_i``
     - ``wren_axi_b_t``
   * - AR
     - ``axi_ar_valid_o``, ``axi_ar_ready_i``, ``axi_ar_o``
     - ``wren_axi_ax_t``
   * - R
     - ``axi_r_valid_i``, ``axi_r_ready_o``, ``axi_r_i``
     - ``wren_axi_r_t``

The port reads page table entries and writes them only to set A and D bits.

* Every access is one 8-byte beat at an 8-byte aligned address: ``len`` 0,
  ``size`` 3, ``burst`` INCR, ``cache`` 4'b0011 (normal non-cacheable
  bufferable), ``prot`` 3'b011 (data, non-secure, privileged), ``qos`` 0,
  and on writes ``strb`` all ones and ``last`` 1.
* IDs 0 to 7 are used. An ID is used by one access at a time, except that an
  exclusive read and the exclusive write that follows it use the same ID.
* An A/D update is an exclusive read (``lock`` 1) of the entry, followed by an
  exclusive write (``lock`` 1) of the updated entry on the same ID.
  ``RespExOkay`` on the write completes the update. ``RespOkay`` on the write
  means that another agent wrote the entry, and the read is repeated.
  ``RespOkay`` on an exclusive read means that the target has no exclusive
  monitor, which is an access fault.
* ``RespSlvErr`` and ``RespDecErr`` on any access are access faults to the
  requester and uncorrected error records.
* A read is outstanding from the cycle after its AR handshake until its R
  arrives, and a write from the cycle after the later of its AW and W
  handshakes until its B arrives. An R whose ID has no read outstanding in the
  cycle it arrives, or a B whose ID has no write outstanding, is dropped and
  recorded in the ``AXI`` record as uncorrected.
* B and R are accepted in the cycle they arrive, except while the walker
  that owns the ID has not taken an earlier response, which lasts at most one
  cycle.
* The memory system must answer every access within ``mem_latency_bound``
  cycles of its address handshake.

AXI4 defines one reset for both ends of an interface, so the interconnect's
slave port for a tile is reset with the tile. You must meet these rules at
that port:

* The slave port's reset is the tile's ``rst_ni``. It asserts when ``rst_ni``
  falls and ends before the tile raises its first valid after the reset,
  which is at least ``axi_drain`` cycles after the tile leaves reset.
* When ``rst_ni`` falls, the tile drops ``axi_ar_valid_o``,
  ``axi_aw_valid_o`` and ``axi_w_valid_o`` at once, with or without a
  handshake, and the slave port drops its R and B valids the same way. No
  valid rises at either end while ``rst_ni`` is low.
* Both ends forget every access that is outstanding at the reset, including
  a write of which only the address or only the data was accepted. The slave
  port finishes such accesses toward the memory itself (a write that lacks
  its data beat gets one with every strobe low) and discards their
  responses, so no response to an access from before the reset reaches the
  tile.

For ``axi_drain`` cycles after a tile leaves reset, the port issues nothing,
and it accepts and drops every R and B response without an error record.
Under the rules above no response arrives in that interval, so the drain is
not needed by a conforming slave port. It is kept because the tile cannot
tell a late response from a new one on a reused ID, and a slave port that
let one through would fill a new walk with data from before the reset.

APB4 registers and interrupt
----------------------------

The APB4 slave (``apb_*``) gives access to the tile's 32-bit registers,
listed in the register map below. ``irq_o`` is a level interrupt, high while
any error record whose severity is enabled in the interrupt enable register
is valid.

.. include:: registers.rst

Reset of one tile alone
-----------------------

A tile can be reset while the rest of the cluster runs.

.. list-table::
   :header-rows: 1

   * - Port
     - During and after the reset
   * - Lookup ports
     - Requests in flight are dropped without a response. After reset the
       ports accept nothing until the tile's epoch is valid and its sync
       request has completed, and responses to requests from before the
       reset are dropped (see below).
   * - Fence and command ports
     - A fence or command in progress is dropped without a response. After
       reset the command port takes no command until the tile's epoch is
       valid.
   * - Cluster port
     - The fabric's end of the port is reset with the tile. An outbound
       invalidate in progress is not repeated, and the wait for its ack is
       dropped. An ack that arrives after the reset for an invalidate handed
       over before it is stray. An inbound invalidate in progress is not
       acknowledged, and the fabric must send it again.
   * - Ring
     - ``link_ready_o`` is low, so the neighbours neither send to the tile
       nor count its credits, and the ring stalls behind it. Other tiles
       recover lost requests through the miss timeout and lost invalidation
       messages through retransmission. A shootdown in progress completes
       once the tile is back and acknowledges. Once out of reset the tile
       takes requests off the ring at once, also while its epoch is not yet
       valid, and looks them up when it is. Other tiles keep their tokens
       for the reset home and reissue to it. The reset tile's own tokens
       start again, and its requests still inside other slices can make it
       go over its cap there (see Admission).
   * - AXI
     - The slave port is reset with the tile, and both ends forget every
       outstanding access (see AXI4 master). For ``axi_drain`` cycles after
       reset nothing is issued and every response is dropped.
   * - APB
     - No access is answered while the tile is in reset. Registers return to
       their reset values, ``SDN_CTRL`` included, and the tile's slots use its
       reset value only until the tile takes its first broadcast.

A reset of tile 0 also resets the sequencer. It then broadcasts an epoch
query and a recovery flush (see Shootdown), and requests that were lost in
its reset are repeated by their originators.

Longest reset
~~~~~~~~~~~~~

Because the ring stalls behind a tile in reset, a long reset ends the
shootdowns and misses that wait on it. The figures are for the shipped
values and legal load.

.. list-table::
   :header-rows: 1

   * - What waits
     - Completes as usual if the reset is at most
     - Past that
   * - A broadcast under way
     - ``sdn_retries × T`` (4,096) cycles after the broadcast started, less
       about 100 cycles for the repeat's travel and the reset tile's full
       flush. The reset tile acknowledges the first repeat that reaches it.
       The sequencer's timer stands still while its flit cannot leave tile 0,
       which only lengthens this.
     - The broadcast ends with ``StatusFailed`` and a fatal record naming the
       reset tile, and a catch-up follows. Requests queued behind it are
       then broadcast and may fail the same way while the tile is in reset.
   * - A fence, command or inbound invalidate
     - ``(sdn_retries + 1) × 2 × (sdn_retries + 2) × T`` cycles and then
       ``sdn_hold_limit + 34 × num_tiles + 72`` cycles (129,368 in all) in
       which its tile takes no broadcast. It then completes with its done,
       ok or failed.
     - The slot gives up with ``StatusFailed`` and a fatal record naming
       tile 0, and cancels its request. No broadcast of it starts after the
       sequencer takes the cancel, and one under way ends with no done, its
       copies still in tile 0 leaving as catch-ups (see Shootdown).
   * - A miss of another tile (every remote miss crosses every link)
     - ``miss_retries × miss_timeout - L`` (624,625) cycles after the miss
       took its token, where ``L`` is the service time under legal load
       (358,400, see Longest answer under legal load). The miss is reissued
       at its next expiry and answered with its translation.
     - The miss is answered with an access fault and a fatal record at its
       retry limit, ``(miss_retries + 1) × miss_timeout`` (1,048,560) cycles
       after it took its token.
   * - The reset tile's own sync, when the reset ends during a hold under a
       fence stream (Lost messages)
     - The sync is broadcast after the hold, and after the queue entries
       ahead of it with their holds, so it completes within ``L_h + (Q - 1)
       × D + B`` (987,864) cycles of the done that started the hold, and the
       tile's lookup ports wait for it. After a hold with no other request
       queued the wait is at most ``L_h + B`` (68,664).
     - The sync is never given up. It is sent again with a new number, as
       after any reset.

The reset tile's own lookups, fences, commands and inbound invalidates are
dropped without a response.

After a reset the L1 miss entries restart at generation 0, so a late
response to a request from before the reset can carry a matching entry and
generation. The L1 takes a response only if its ``issue_epoch`` equals the
entry's, and every miss after the reset is issued with an epoch at least the
epoch of the tile's sync broadcast, because the lookup ports accept nothing
until the sync has completed. That broadcast started after the sync request
reached tile 0, so after every broadcast that the tile took before its reset,
and its epoch is newer than every epoch the tile used before. A response from
before the reset therefore never matches, provided it arrives within 32,767
broadcasts of the sync, the window of the serial-number comparison.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two lookups to one page, on one or two ports
     - Both are answered. If both miss under the same context and walk
       enables, they may share one walk, and their responses may come in
       either order. Each is checked against its own access.
   * - A lookup and a fence to the same page
     - A lookup accepted before the fence's response may return the old or
       the new translation. A lookup accepted after it returns no
       translation that the fence invalidated.
   * - A fill and an invalidation of the same page
     - A fill whose data was read before the invalidation's cleaning
       completed is dropped by the L1 and the miss is reissued.
   * - Two walkers reading one PTE
     - The order is free. Both may set A or D, and each exclusive write
       succeeds only if the PTE is unchanged since its own exclusive read,
       otherwise the walker reads the PTE again.
   * - An A/D update and a store to the same PTE by another agent
     - The exclusive write fails, the walker reads the new PTE and walks with
       it.
   * - Two originators fencing at once
     - Both complete. The sequencer serializes them in the order their
       requests reach it, and each gets its own epoch.
   * - Crossing global invalidates between clusters
     - Both complete. Inbound invalidates never wait on outbound ones.
   * - A reissue of a miss whose earlier generation is still inside its
       home
     - The reissue is discarded at the home without a record, and the
       earlier generation's response answers the miss. When that response
       was read before a matching invalidation that the requester has
       since started cleaning, the L1 drops it and reissues the miss at
       once, without counting a retry, and the new generation's response
       answers it.
   * - The L1I and the L1D of one tile both waiting for the last free token
       of one home
     - One of them takes it, in the order of a per-home turn that passes to
       the other after each take. Neither counts the wait toward its retry
       limit.
   * - A fence while a walk for a matching context is in flight
     - The walk fills nothing from before the fence. It is restarted from the
       root once the fence's cleaning has completed on its tile.
   * - A write of ``ENABLE``, ``MISS_CTRL`` or ``WALK_CTRL`` during traffic
     - The new value drives the units from the cycle after the write's
       access phase, also for lookups, misses and walks in flight. While
       ``ENABLE.L2`` or ``ENABLE.PWC`` is clear, the array neither hits nor
       fills, and invalidations still clean it, so its entries are legal when
       the bit is set again. A miss compares its timer with the new
       ``MISS_CTRL.TIMEOUT``, so a smaller value can expire waiting misses at
       once, each expiry counting a retry. A walk that has already restarted
       as often as the new ``RESTART_LIMIT`` asks for a hold.
