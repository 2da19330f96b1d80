Registers
~~~~~~~~~

Each tile has its own register block behind a 4 KiB APB4 slave port with
32-bit data. Offsets below are byte offsets from the tile's base address, and
every register is one aligned 32-bit word. The C header ``wren_regs.h`` gives
every offset, field shift and field mask named here, with the prefix
``WREN_``.

Register port
^^^^^^^^^^^^^

You can issue a transfer to any register without wait states. PREADY is high
in the first access-phase cycle of every transfer, so a read or a write takes
two cycles and back-to-back transfers are allowed. The port captures a
transfer in its setup phase:

* A read returns the register's value as it was in the setup phase.
* A write takes effect at the clock edge that ends its access phase, so a
  transfer that follows it sees the new value.
* PSTRB selects the byte lanes that a write updates. Lanes whose strobe is low
  are left unchanged, and this also applies to write-one-to-clear and
  write-one-to-set bits. A write to an event counter clears it if any strobe
  is high.
* PPROT is not checked.

An address that matches no register answers with PSLVERR. This includes
unaligned addresses and gaps in the map. A read that errors returns zero, and
a write that errors changes nothing. A write to a read-only register is
ignored and does not error. Reserved bits read as zero and ignore writes.

While the tile's reset is asserted the port answers nothing. PREADY stays low,
no register changes and the outputs hold their reset values. You must not
access the port while the tile is in reset. A transfer in progress when reset
asserts is lost. If the master keeps PSEL and PENABLE high through the reset,
the port treats the access phase as a new transfer once reset is released and
answers it with one wait state. You can start a transfer in the first cycle
after reset. If the master drops PSEL before PREADY, for example because the
master alone was reset, the port forgets the transfer, although a write can
already have taken effect.

Access types used in the tables:

.. list-table::
   :header-rows: 1

   * - Type
     - Meaning
   * - RO
     - read-only, writes are ignored
   * - RW
     - read and write
   * - W1C
     - write one to clear, a zero has no effect
   * - W1S
     - write one to set, a zero has no effect
   * - WC
     - any write clears

Register map
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset (shipped build)
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x57520100
     - identification and version
   * - 0x004
     - ``CONFIG0``
     - RO
     - 0x10302080 plus the tile ID
     - tile ID strap, tile count, L1 and MTQ entry counts
   * - 0x008
     - ``CONFIG1``
     - RO
     - 0x04040100
     - L2 sets and ways, walkers
   * - 0x00C
     - ``CONFIG2``
     - RO
     - 0x10044040
     - walk cache and miss-buffer entry counts
   * - 0x040
     - ``MISS_CTRL``
     - RW
     - 0x000FFFFF
     - L1 miss timeout and retry limit
   * - 0x044
     - ``SDN_CTRL``
     - RW
     - 0x00040400
     - shootdown timeout and retry limit
   * - 0x048
     - ``WALK_CTRL``
     - RW
     - 0x00000004
     - walk restart limit
   * - 0x04C
     - ``ENABLE``
     - RW
     - 0x00000003
     - walk cache and L2 enables
   * - 0x050
     - ``FABRIC_CTRL``
     - RW
     - 0x00120000
     - cluster port acknowledgement timeout
   * - 0x080
     - ``RAS_STATUS``
     - RO
     - 0x00000000
     - valid bit of every error record and the interrupt
   * - 0x084
     - ``RAS_IRQ_ENABLE``
     - RW
     - 0x00000000
     - interrupt enable per severity
   * - 0x088
     - ``RAS_INJECT``
     - W1S
     - 0x00000000
     - fault injection arm bits
   * - 0x100 + 8 x n
     - ``REC_STATUS[n]``
     - W1C
     - 0x00000000
     - error record n, n from 0 to 13
   * - 0x104 + 8 x n
     - ``REC_INFO[n]``
     - RO
     - 0x00000000
     - information of record n
   * - 0x200 + 8 x n
     - ``CNT_LO[n]``
     - WC
     - 0x00000000
     - low half of event counter n, n from 0 to 16
   * - 0x204 + 8 x n
     - ``CNT_HI[n]``
     - WC
     - 0x00000000
     - high half of the last event counter whose low half was read

Every other offset answers with PSLVERR. The reset values of ``CONFIG0`` to
``CONFIG2`` and of the control registers come from the build's configuration.
The table gives them for the shipped build.

Identification
^^^^^^^^^^^^^^

.. list-table:: ``ID`` (0x000)
   :header-rows: 1

   * - Bits
     - Field
     - Value
     - Meaning
   * - 31:16
     - ``IDENT``
     - 0x5752
     - block identifier
   * - 15:8
     - ``MAJOR``
     - 1
     - major version
   * - 7:0
     - ``MINOR``
     - 0
     - minor version

.. list-table:: ``CONFIG0`` (0x004)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:24
     - ``MTQ_ENTRIES``
     - miss tracker entries per slice
   * - 23:16
     - ``L1D_ENTRIES``
     - L1 data TLB entries
   * - 15:8
     - ``L1I_ENTRIES``
     - L1 instruction TLB entries
   * - 7:4
     - ``NUM_TILES``
     - tiles on the ring
   * - 2:0
     - ``TILE_ID``
     - this tile's ring position, from the strap

.. list-table:: ``CONFIG1`` (0x008)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:24
     - ``WALKERS``
     - page walkers per tile
   * - 23:16
     - ``L2_WAYS``
     - L2 slice ways
   * - 15:0
     - ``L2_SETS``
     - L2 slice sets

.. list-table:: ``CONFIG2`` (0x00C)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:24
     - ``L1D_MISS_ENTRIES``
     - L1 data TLB miss-buffer entries
   * - 23:16
     - ``L1I_MISS_ENTRIES``
     - L1 instruction TLB miss-buffer entries
   * - 15:8
     - ``PWC_G_ENTRIES``
     - G-stage walk cache entries
   * - 7:0
     - ``PWC_S_ENTRIES``
     - VS/S-stage walk cache entries

Control
^^^^^^^

The control registers drive the tile's units directly. Their reset values are
the configuration's ``miss_timeout``, ``miss_retries``, ``sdn_timeout``,
``sdn_retries``, ``walk_restart_limit`` and ``fabric_timeout``, with both
enables set.

.. list-table:: Control fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``MISS_CTRL``
     - 15:0
     - ``TIMEOUT``
     - cycles an L1 miss waits for its response before it is reissued
   * - ``MISS_CTRL``
     - 19:16
     - ``RETRIES``
     - reissues of an L1 miss before it is answered with an access fault
   * - ``SDN_CTRL``
     - 15:0
     - ``TIMEOUT``
     - on tile 0, the shootdown timeout in cycles, which every broadcast
       carries to the slots of every tile. On another tile it times only the
       tile's sync after reset, until the tile takes its first broadcast
       (see Shootdown in the interface specification).
   * - ``SDN_CTRL``
     - 19:16
     - ``RETRIES``
     - on tile 0, the repeats of a broadcast or an epoch query before it
       fails, carried like ``TIMEOUT``
   * - ``WALK_CTRL``
     - 3:0
     - ``RESTART_LIMIT``
     - restarts of one walk after which the walker asks the sequencer to hold
       the next broadcast. A larger value lengthens the walk bound under a
       fence stream (interface specification, Longest answer under legal
       load). The reserve walker of each slice gives a marked walk back
       instead and never asks
   * - ``ENABLE``
     - 0
     - ``PWC``
     - the walk caches are used
   * - ``ENABLE``
     - 1
     - ``L2``
     - the L2 slice is used
   * - ``FABRIC_CTRL``
     - 23:0
     - ``TIMEOUT``
     - cycles after its handshake within which the fabric's ack of an
       outbound invalidate is taken, after which the command times out. 0
       turns the timer off (see Cluster port in the interface specification)

Error records
^^^^^^^^^^^^^

The tile keeps one error record for each error source. The first event of a
source makes its record valid and stores the event's severity, a count of one
and the event's 32-bit information word. Each later event while the record is
valid sets ``OVERFLOW``, adds one to ``COUNT`` and raises ``SEVERITY`` if the
new event is more severe. ``COUNT`` stops at 65,535. ``INFO`` keeps the first
event's information. A record, fatal or not, stays until you clear it.

To clear a record, write one to its ``VALID`` bit. This clears every field of
the record. If an event of the same source arrives in the cycle that the
clear takes effect, the record restarts from that event. A record is updated
at the clock edge that samples the event, so a read whose setup phase starts
in the next cycle returns it.

.. list-table:: ``REC_STATUS[n]`` (0x100 + 8 x n)
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 31:16
     - ``COUNT``
     - RO
     - events since the record became valid, saturating
   * - 3
     - ``OVERFLOW``
     - RO
     - more than one event since the record became valid
   * - 2:1
     - ``SEVERITY``
     - RO
     - highest severity seen
   * - 0
     - ``VALID``
     - W1C
     - the record holds an event, write one to clear the record

.. list-table:: Severity codes
   :header-rows: 1

   * - Code
     - Severity
   * - 0
     - corrected
   * - 1
     - recovered
   * - 2
     - uncorrected
   * - 3
     - fatal

.. list-table:: Error sources
   :header-rows: 1

   * - Record
     - Source
     - Event
     - Severity
   * - 0
     - ``L1I_PARITY``
     - L1 instruction TLB parity error
     - corrected
   * - 1
     - ``L1D_PARITY``
     - L1 data TLB parity error
     - corrected
   * - 2
     - ``PWC_PARITY``
     - walk cache parity error
     - corrected
   * - 3
     - ``L2_SINGLE``
     - L2 single-bit error, corrected
     - corrected
   * - 4
     - ``L2_DOUBLE``
     - L2 double-bit error
     - recovered
   * - 5
     - ``AXI``
     - SLVERR, DECERR or unexpected response on the AXI port
     - uncorrected
   * - 6
     - ``RING_REQ``
     - request flit dropped for bad parity
     - corrected
   * - 7
     - ``RING_RSP``
     - response flit dropped for bad parity
     - corrected
   * - 8
     - ``RING_INV``
     - invalidation flit dropped for bad parity
     - corrected
   * - 9
     - ``INV_RETRY``
     - invalidation retransmitted
     - corrected
   * - 10
     - ``SDN_FATAL``
     - shootdown retry limit reached
     - fatal
   * - 11
     - ``MISS_RETRY_I``
     - L1 instruction miss retry limit reached
     - fatal
   * - 12
     - ``MISS_RETRY_D``
     - L1 data miss retry limit reached
     - fatal
   * - 13
     - ``UNEXPECTED``
     - unexpected message
     - uncorrected

``REC_INFO[n]`` holds the information word that the source attached to the
first event.

``SDN_FATAL`` is raised by the sequencer when a broadcast fails, with the
missing tiles in bits 7:0 and the broadcast's epoch in bits 31:16, by a slot
that gives up, with bit 0 set and the tile's epoch in bits 31:16, and by a
command whose fabric ack timed out, with bit 8 set and the epoch field of the
command's tag in bits 31:16. A slot's event that meets the sequencer's in the
same cycle is recorded as one event, with the sequencer's epoch. A fabric
timeout is recorded on its own, in the first cycle without another fatal
event, and one that finds an earlier one still waiting for such a cycle is
recorded with it as one event.

``MISS_RETRY_I`` and ``MISS_RETRY_D`` take one event for each request that
is answered at its retry limit, with the miss-buffer entry in bits 3:0 and
the low 24 bits of the 4 KiB page number in bits 31:8. Requests that reach their
limit in one cycle, a miss and the requests that wait behind it, are
recorded one a cycle from the next cycle on, each with the information of
the miss. Up to 65,535 such events can wait, and a further one that meets a
full wait is not recorded.

``INV_RETRY`` is a corrected event of a slot or the sequencer that sends an
invalidation message again after a sign of loss. The repeat of a request on
an epoch query, which follows every sequencer reset and power-on, is not
recorded, and neither is a repeat of the query while its copy waits at a tile
in reset (see Shootdown in the interface specification), so a fault-free
power-on leaves ``RAS_STATUS`` at zero, whatever the order in which the tiles
leave reset. A repeat of the query is recorded once a loss shows, which can
be after the repeat was sent. A reset of tile 0 while copies of its earlier
query wait on the ring can record up to ``SDN_CTRL.RETRIES`` query repeats
that follow no loss.

``RAS_STATUS`` collects the records. Bit n of ``VALID`` (bits 13:0) is the
``VALID`` bit of record n, and ``IRQ`` (bit 16) is the level of the interrupt.

Interrupt
^^^^^^^^^

The tile's interrupt is a level. It is high while any valid record has a
severity whose bit is set in ``RAS_IRQ_ENABLE.SEVERITY`` (bits 3:0, bit n for
severity code n). The interrupt follows the records and the enables one cycle
later. To acknowledge it, clear the records that raised it, or clear their
severity's enable bit.

Fault injection
^^^^^^^^^^^^^^^

Writing one to a bit of ``RAS_INJECT`` arms a one-shot fault in one target.
The target flips one stored or transmitted bit at its next opportunity and
reports it, and the arm bit then clears. Reading ``RAS_INJECT`` shows the bits
still armed. Writing zero leaves an armed bit armed. Arming a bit in the cycle
that its fault is reported arms it again. Injection changes only the stored
or transmitted bit, never the checking logic, so the fault is detected and
recorded like a real one.

.. list-table:: ``RAS_INJECT`` (0x088)
   :header-rows: 1

   * - Bit
     - Field
     - Target
   * - 7
     - ``L1I``
     - L1 instruction TLB entry parity
   * - 6
     - ``L1D``
     - L1 data TLB entry parity
   * - 5
     - ``L2_SINGLE``
     - single-bit error in an L2 word
   * - 4
     - ``L2_DOUBLE``
     - double-bit error in an L2 word
   * - 3
     - ``PWC``
     - walk cache entry parity
   * - 2
     - ``RING_REQ``
     - parity of an outgoing request flit
   * - 1
     - ``RING_RSP``
     - parity of an outgoing response flit
   * - 0
     - ``RING_INV``
     - parity of an outgoing invalidation flit

Event counters
^^^^^^^^^^^^^^

The tile has 17 event counters of 64 bits each. Every counter is read as two
words. Reading ``CNT_LO[n]`` returns the low half and copies the high half of
the same counter, at the same instant, into one shared snapshot, which every
``CNT_HI`` offset returns. To read a counter, read ``CNT_LO[n]`` and then
``CNT_HI[n]`` with no other ``CNT_LO`` read between them. The two halves then
belong to the same count.

An event pulsed in cycle c is included in a read whose setup phase is in cycle
c + 2 or later. A lookup is counted in the cycle after its request handshake.
A write with any strobe high to either half clears the whole counter. An
event counted in the cycle that the clear takes effect is kept. The snapshot
is not changed by a clear. Counters wrap to zero after 2^64 - 1.

.. list-table:: Event counters
   :header-rows: 1

   * - Counter
     - Name
     - Adds, each cycle
   * - 0
     - ``LOOKUP_I``
     - one per lookup accepted on the instruction port
   * - 1
     - ``LOOKUP_D0``
     - one per lookup accepted on data port 0
   * - 2
     - ``LOOKUP_D1``
     - one per lookup accepted on data port 1
   * - 3
     - ``MISS_I``
     - one per instruction L1 miss
   * - 4
     - ``MISS_D0``
     - one per L1 miss on data port 0
   * - 5
     - ``MISS_D1``
     - one per L1 miss on data port 1
   * - 6
     - ``L2_HIT``
     - one per L2 slice hit
   * - 7
     - ``L2_MISS``
     - one per L2 slice miss, merged ones included
   * - 8
     - ``WALK``
     - one per walk started
   * - 9
     - ``WALK_CYCLES``
     - the number of busy walkers
   * - 10
     - ``PWC_HIT_S``
     - one per VS/S-stage walk cache hit
   * - 11
     - ``PWC_HIT_G``
     - one per G-stage walk cache hit
   * - 12
     - ``MERGE``
     - one per miss merged into an MTQ entry
   * - 13
     - ``AD_UPDATE``
     - one per A/D update completed (an exclusive write answered EXOKAY)
   * - 14
     - ``EXCL_FAIL``
     - one per exclusive write answered OKAY
   * - 15
     - ``SHOOTDOWN``
     - one per fence, command or inbound invalidate that the tile takes
   * - 16
     - ``RETRANSMIT``
     - one per invalidation retransmission, as recorded in ``INV_RETRY``

``WALK_CYCLES`` divided by ``WALK`` gives the mean time a walk holds a
walker.
