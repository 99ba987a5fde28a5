Event engine
============

``ldn_event`` writes exhaustion records to the host ring. The commit stage
hands it up to one record per tier in each slot. Each tier's records wait in a
queue of its own, the queues are merged back into request order, and a write
DMA gathers consecutive records into AXI4 bursts of up to 8 records. The DMA
follows the store-and-forward discipline of the *Streaming-to-AXI4 DMA Write
Engine* interview notes (Part B, questions B1, B3 and B4): a burst is offered
only when all of its data is held, no burst crosses a 4 KB boundary, a record
completes only on the B response of its burst, an error response is sticky,
and a soft reset drains the bus before it is acknowledged. The burst rules
that the host sees are given in the interface specification (Exhaustion
records).

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldn_event``
     - Input stage, sequence numbers, merge, dispatch, hold.
   * - ``ldn_event_queue``
     - Record RAM of one tier, read-ahead buffer, reservation count.
   * - ``ldn_event_dma``
     - Burst buffer, burst cuts, AW, W and B channels, completion counts.
   * - ``ldn_event_regs``
     - Register window, ring indices, soft reset, sticky error.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset.
   * - ``records``
     - ``ldn_evt_if.sink``
     - ``slot`` once for every accepted slot, with ``valid[t]`` and
       ``record[t]`` for each tier that emits.
   * - ``resv``
     - ``ldn_resv_if.owner``
     - ``accept`` for every slot at stage 0, registered ``hold`` back.
   * - ``regs``
     - ``ldn_reg_if.target``
     - The event register window at ``0x5000``.
   * - ``axi``
     - ``ldn_axi_wr_if.manager``
     - AXI4 write channels, connected to the ``m_axi_*`` ports at the top.
   * - ``error``
     - out
     - Sticky error level, cleared by a soft reset.
   * - ``drop``
     - out
     - One-cycle pulse for every dropped record.

Record queues
-------------

Each tier has a queue of ``RECORD_QUEUE_DEPTH`` (128) records in one
single-port RAM of 128 x 256 bits, so the three records of one slot are
written in the same cycle. A write takes the port before the read-ahead, and
the queue reads into a two-record buffer whenever the port is free.

Every accepted slot reserves one record in every tier. When the slot reaches
the unit, a tier that emits turns its reservation into a stored record and a
tier that does not releases it. A record is freed when it is read out of the
RAM. The unit registers ``accept`` before counting it, so ``hold`` rises while
fewer than ``RESV_HOLD_MARGIN + 1`` (3) records are free in any tier. A burst
of denials therefore slows intake to what the DMA can carry, and no record is
lost while the ring has room.

Merge and dispatch
------------------

Every slot that emits at least one record gets a sequence number, which the
record carries in its reserved field while it is queued (10 bits for three
tiers, enough for the 391 records that can be held at once). The merge takes
the oldest head over the tiers, the lowest tier first within one slot. It
merges only when every tier shows its oldest record or holds none, so a record
still in a RAM is never overtaken. The reserved field leaves the unit as zero.

The head record is dropped when the engine is disabled, stopped by an error or
draining, or when the ring is full. Otherwise it is issued into the burst
being filled, or it opens a new burst when a buffer half is free and fewer
than 32 bursts are outstanding. The ring is full when the records issued
minus ``CONS_INDEX`` (32-bit) are ``RING_SIZE`` or more. In the cycle in which a register write takes effect nothing is issued or
dropped. At most one record is issued or dropped per cycle.

Record ``i`` goes to ``RING_BASE + 32 * (i mod RING_SIZE)``, where ``i``
counts records issued since reset or the last soft reset. The base is 4 KB
aligned and a record is 32 bytes, so a record never crosses a 4 KB boundary,
and a 4 KB page or the ring ends after a record exactly when the next slot
has ``((i + 1) mod RING_SIZE) mod 128 = 0``. The register block flags that
record to the DMA, which cuts the burst after it. A ring of fewer than 128
records has its wrap inside a page, and the same test cuts there.

Write DMA
---------

The burst buffer has two halves of 8 records (2 x 16 x 128 bits in
registers), each with its address and record count. One half fills while the
other is sent. A burst is closed when it holds 8 records, when its last record
was flagged as the end of a page or of the ring, when the head is dropped or
the engine stops, or when the head register will be empty in the next cycle
and the other half has no W beat left after this cycle. The last condition
lets a burst grow while the W channel is busy, at no cost in latency, and
closes a lone record's burst in the cycle in which the record is issued.

A closed burst is offered on AW and W at once, and the two channels run
independently, so W may lead AW. Beat ``2k`` carries bits 127:0 of the
burst's record ``k``. W sends the halves in turn without a gap, so the
channel carries one beat per cycle while ``wready`` is high and records are
queued. A half is freed when both its AW and its last W beat are taken.
``bready`` comes from a register, so it rises in the second cycle after
reset, and ``bid`` is not used.

Every closed burst pushes its record count into a 32-entry completion FIFO,
which the B responses pop in order. An OKAY or EXOKAY response adds the count
to ``PROD_INDEX``. A response of SLVERR or DECERR sets the sticky error, and
from then on no response adds to ``PROD_INDEX`` until a soft reset. Bursts
already in the buffer are still sent and answered, so the bus drains, and
every later record is dropped. Software can read the records below
``PROD_INDEX`` but must treat the ring as suspect while ``EVT_STATUS.error``
is set.

Soft reset and reset
--------------------

Writing 1 to ``EVT_CTRL.soft_reset`` starts a drain. From the next cycle no
record is issued and every record that reaches the head is dropped. The burst
being filled is closed, every burst in the buffer is sent in full whatever its
length, and the engine waits for every B response. Then it clears the error,
the issued count, ``PROD_INDEX`` and ``CONS_INDEX``, drops
``EVT_CTRL.soft_reset`` and sets ``EVT_STATUS.soft_reset_done``. ``EVT_CTRL.enable``, the ring settings and
``DROP_COUNT`` are kept. A new soft reset clears ``soft_reset_done``.

``rst_n`` clears everything, abandons every burst, also one half sent, and
holds ``awvalid``, ``wvalid`` and ``bready`` low. The interconnect must be reset with the block.
The register window accepts an access in the first cycle after reset.

Registers
---------

Offsets are within the event window. Writes to read-only registers are
ignored, and byte strobes apply to each register. An offset that no register
holds answers an error.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Notes
   * - ``0x000``
     - ``EVT_CTRL``
     - 0
     - [0] ``enable``, [1] ``soft_reset``, high while the drain runs.
   * - ``0x004``
     - ``EVT_STATUS``
     - 0
     - [0] ``error``, [1] ``soft_reset_done``, [2] records buffered or
       bursts awaiting B.
   * - ``0x008``, ``0x00C``
     - ``RING_BASE_LO``, ``_HI``
     - 0
     - A low word with bits 11:0 set, or any write while enabled, answers
       SLVERR. The high word holds bits 47:32 in its bits 15:0.
   * - ``0x010``
     - ``RING_SIZE``
     - 1
     - A power of two from 1 to 2^20. Any other value, or a write while
       enabled, answers SLVERR. A write recomputes the slot of the next
       record.
   * - ``0x014``
     - ``PROD_INDEX``
     - 0
     - Records whose burst was answered OKAY, moved a burst at a time.
   * - ``0x018``
     - ``CONS_INDEX``
     - 0
     - Written by software.
   * - ``0x01C``
     - ``DROP_COUNT``
     - 0
     - Saturates at 2^32 - 1. Any write clears it.

Verification
------------

The unit testbench ``ldn_event_tb`` plays the pipeline, software and a host
memory behind an AXI4 write subordinate with random AWREADY and WREADY and a
random B latency. Its pipeline model accepts a slot only when ``hold`` was low
in the cycle before, as the registered TREADY does, and delivers the slot's
records 25 cycles later. Every burst is checked for its fields, its 4 KB
boundary and its address, and its data must be the next record expected in
request and tier order, skipping only records that were dropped. The test
runs these phases, and you can run one alone with ``+TEST=NAME``.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it checks
   * - ``random``
     - 5,000 slots, a 256-record ring that wraps across bit 47, a slow
       consumer that makes the ring fill, written plus dropped equal to
       emitted, ``PROD_INDEX`` never ahead of the B responses.
   * - ``prod``
     - With B responses held, four records are written but ``PROD_INDEX``
       stays 0. Released one at a time, it follows each response.
   * - ``ring_full``
     - An 8-record ring with no consumer takes 8 of 20 records and drops 12.
       After ``CONS_INDEX`` moves, the next records reuse the ring.
   * - ``disabled``
     - Every record is dropped and counted, and no burst is issued.
   * - ``slverr``, ``decerr``
     - Ten records are issued with their responses held, the sixth answers
       with the error. All ten complete, the error is sticky, ten later
       records are dropped, and a soft reset recovers.
   * - ``soft_reset``
     - Soft reset with bursts buffered and responses held. At most two bursts
       start after it, owed W beats finish, the acknowledge waits for every
       response, and the ring restarts at its base.
   * - ``reset``
     - Reset with bursts outstanding, manager outputs idle during reset, a
       register read in the first cycle after it, then normal traffic.
   * - ``burst``
     - 600 slots of three records each at full offer rate. Hold must rise,
       and all 1,800 records are written in order with no drop.
   * - ``config``
     - Bad base, bad sizes and ring writes while enabled answer SLVERR and
       change nothing, and unmapped offsets answer an error.

The bound checkers ``ldn_event_checker`` and ``ldn_event_queue_checker``
assert these properties in every run.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - Channel stability
     - AW and W hold their valid and payload until taken.
   * - Burst shape
     - WLAST on the second beat only, the burst fields above, 32-byte
       alignment, no burst across a 4 KB boundary.
   * - Responses
     - A B response only for a burst whose AW and last W were taken, with
       ID 0.
   * - Producer index
     - ``PROD_INDEX`` trails the records issued by at most 32.
   * - Order
     - Each merged record is no older than the one before, and a record is
       either issued or dropped.
   * - Drain
     - A soft reset ends only with no burst outstanding.
   * - Queues
     - Free, stored and reserved records add up to 128 in every tier, a
       release or write always has a reservation, and nothing is read from
       an empty RAM or buffer.

The test passes in the simulator and under Verilator on seeds 1 to 3, and
from a random initial state of the unit in the simulator. These figures come
from seed 1.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Intake during the ``burst`` phase
     - 600 slots in 3,014 cycles, 0.60 records per cycle while the queues
       fill. The DMA sustains 0.5 records per cycle, one W beat per cycle.
   * - Hold margin
     - With a hold threshold one record lower, the queue checker fails in the
       ``burst`` phase.
