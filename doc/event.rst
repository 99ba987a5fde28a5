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
     - Record banks of one tier, read-ahead buffer, reservation count.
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

Each tier has a queue of ``RECORD_QUEUE_DEPTH`` (128) records, so the three
records of one slot are written in the same cycle. The queue is held in two
single-port banks of 64 x 256 bits, with even records in one bank and odd
records in the other. A write takes its bank before the read-ahead, and the
queue reads the next record into a two-record buffer whenever that record's
bank is free.

The banks matter when one tier emits. Every record then costs a write and a
read, and the W channel takes a record every two cycles, so a single shared
port would have no cycle to spare. With two banks, a read can run beside a
write to the other bank.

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
still in a RAM is never overtaken. Each queue also keeps the sequence numbers
of its read-ahead buffer in flops, so the comparison does not wait for the
buffer's read mux. The reserved field leaves the unit as zero.

The head record is dropped when the engine is disabled, stopped by an error or
draining, or when the ring is full. Otherwise it is issued into the burst
being filled, or it opens a new burst when a buffer half is free and fewer
than 32 bursts are outstanding. The ring is full when the records issued
minus ``CONS_INDEX`` (32-bit) are ``RING_SIZE`` or more. At most one record is
issued or dropped per cycle.

The register block keeps the free room of the ring as a signed count, so that
full is a sign and zero test, and it keeps the page address of the next record
as a carry-split sum, so that no wide add sits in front of the DMA. Reset, the
end of a soft reset and a write of ``CONS_INDEX``, ``RING_SIZE`` or
``RING_BASE`` recompute both from the indices over three cycles. Nothing is
issued or dropped in the cycle in which a register write takes effect, nor
while this recomputation runs.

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
the engine stops, or when the W channel is about to run dry. The channel runs
dry when the other half hands its last beat to the W register, and, if the
other half has nothing left to send, when the head register will be empty in
the next cycle. A burst therefore grows while the W channel is busy, at no
cost in latency, and a lone record's burst closes in the cycle in which the
record is issued.

A closed burst is offered on AW in the next cycle. W is driven from a
register that is loaded one beat ahead, so the first beat follows a cycle
later, and the two channels run independently, so W may lead AW. Beat ``2k``
carries bits 127:0 of the burst's record ``k``. The W register takes the
halves in turn without a gap, so the channel carries one beat per cycle while
``wready`` is high and records are queued. A half is freed when its AW has
been taken and its last beat has moved to the W register.
``bready`` comes from a register, and ``bid`` is not used. With the edges
counted as in the interface specification (section Reset and
initialization), ``bready`` is low at edge 2 and high from edge 3 on.

Every closed burst pushes its record count into a 32-entry completion FIFO,
which the B responses pop in order. The oldest count is held in a register,
and an OKAY or EXOKAY response adds it to ``PROD_INDEX`` in the next cycle. A response of SLVERR or DECERR sets the sticky error, and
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
records ``STAGE_DECISION`` (27) cycles later. Every burst is checked for its fields, its length
against AWLEN and its 4 KB boundary, and it is split into records. Each record
must sit at its ring address and be the next record expected in request and
tier order, skipping only records that were dropped. The host model adds the
records of every burst answered OKAY before the first error, and
``PROD_INDEX`` is compared with that sum. Most phases hold ``wready`` low
while records queue, so that the length of the next burst is known. The test
runs these phases, and you can run one alone with ``+TEST=NAME``.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it checks
   * - ``random``
     - 5,000 slots, a 256-record ring that wraps across bit 47, AWREADY 60 %,
       WREADY 70 %, B latency 1 to 40 cycles, a slow consumer that makes the
       ring fill, written plus dropped equal to emitted.
   * - ``prod``
     - A lone record and a 5-record burst with B held. ``PROD_INDEX`` stays 0,
       then follows each released response by the burst's record count.
   * - ``lengths``
     - Bursts of every length from 1 to 8 records, then a lone record on an
       idle bus as a two-beat burst.
   * - ``page_cut``
     - Records 124 to 131 queued behind a held W channel. The burst ends at
       record 127, the last of the 4 KB page.
   * - ``wrap_cut``
     - A 4-record ring. A burst that starts in the ring's last slot holds one
       record, the next burst starts at the base, and the record that finds
       the ring full is dropped.
   * - ``ring_space``
     - A 16-record ring with 4 slots free after the wrap. The burst of records
       16 to 18 ends where the ring fills, and 3 records are dropped.
   * - ``ring_full``
     - An 8-record ring with no consumer takes 8 of 20 records and drops 12.
       After ``CONS_INDEX`` moves, the next records reuse the ring.
   * - ``disabled``
     - Every record is dropped and counted, and no burst is issued.
   * - ``slverr``, ``decerr``
     - Bursts of 1, 8 and 6 records with B held, the second answers with the
       error. ``PROD_INDEX`` stays at 1, every response is still taken,
       ``EVT_STATUS`` shows the error alone, ten later records are dropped,
       and a soft reset recovers.
   * - ``soft_reset``
     - Soft reset with two 8-record bursts outstanding and B held. At most two
       bursts start after it, owed W beats finish, the acknowledge waits for
       every response, a read in the first cycle after it sees
       ``soft_reset_done``, and the ring restarts at its base.
   * - ``reset``
     - Reset with a long burst half sent and others outstanding, manager
       outputs idle during reset, a register read in the first cycle after
       it, then normal traffic.
   * - ``burst``
     - Denial storm of 600 slots of three records each at full offer rate,
       with the host ready on every cycle. Hold must rise, all 1,800 records
       are written in order with no drop, and W carries a beat in every cycle
       from its first beat to its last.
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
     - ``awlen`` odd and at most 15, the burst fields above, full strobes,
       32-byte alignment, no burst across a 4 KB boundary.
   * - WLAST
     - Every W burst has exactly the beats its AW announced, paired in order.
   * - Responses
     - A B response only for a burst whose AW and last W were taken, with
       ID 0.
   * - Completion
     - ``PROD_INDEX`` equals the records of the bursts answered OKAY before
       the first error since reset or soft reset, and it moves only in the
       cycle after a B response or at the end of a soft reset.
   * - Order
     - Each merged record is no older than the one before, and a record is
       either issued or dropped.
   * - Drain
     - A soft reset ends only with no burst outstanding.
   * - Queues
     - Free, stored and reserved records add up to 128 in every tier, a
       release or write always has a reservation, nothing is read from an
       empty RAM or buffer, and no bank is written and read in one cycle.

The formal harness ``ldn_event_formal`` (``make formal-ldn_event``) drives the
unit with one tier, a free register window and a host that answers only after
a burst's AW and last W. It checks by bounded model checking, 24 cycles deep
from reset, that ``PROD_INDEX`` equals the records of the bursts answered OKAY
before the first error, so a record completes only with the B response of its
burst. It also checks the burst shape and the 4 KB rule, and its cover task
reaches a completed two-record burst (cycle 16), an error response and a
finished soft reset within 40 cycles. The check is bounded, so it says nothing
about states deeper than 24 cycles, such as a full ring or 32 bursts
outstanding, which only the testbench reaches.

Results
-------

The unit test passes in the simulator and under Verilator on seeds 1 to 3
(``make test-sim-ldn_event test-verilator-ldn_event``), and its figures below
come from seed 1 in the simulator. The top-level figures come from the test
``burst_storm`` (``make test``), which gives the same figures in the simulator
and under Verilator.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - Denial storm (``burst`` phase)
     - 600 slots in 2,871 cycles, 0.63 records per cycle offered. W carries
       3,600 beats in 3,600 cycles, in 225 bursts of 8 records.
   * - Random traffic (``random`` phase)
     - 3,035 records written in 838 bursts, 625 dropped on a full ring.
   * - Top-level denial storm, default build
     - 1.0000 W beats per cycle (9,000 beats in 9,000 cycles).
   * - Top-level denial storm, 1tier build
     - 1.0000 W beats per cycle (3,000 beats in 3,000 cycles). 159 of the
       243 bursts hold 8 records.
   * - Timing of the unit alone at 575 MHz
     - 118 ps of slack in the layout estimate and 103 ps in the netlist
       (``make synth-unit UNIT=ldn_event``).
