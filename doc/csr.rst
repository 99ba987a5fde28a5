Register file
=============

``ldn_csr`` is the AXI4-Lite subordinate of Loden-RL. It decodes every
access once, sends it to the child that owns its register window, and returns
the responses of each direction in acceptance order, whichever child answers
first. The decoder follows the *AXI4-Lite Ordered Response Design* (sections
"Ordering contract", "Microarchitecture" and "Operational constraints"):
separate circular read and write order queues with tail, issue and
response-head positions, independent AW and W holding registers paired in
acceptance order, one child per window, response READY for the head child
only, and a local DECERR that keeps its place in the order. The global,
counter and statistics windows live inside the register file. The ingress,
classification, policy and event windows belong to their units and are
reached through ``ldn_reg_if``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldn_csr``
     - Decoder, one bridge per built window, the windows held here, and the
       control request port.
   * - ``ldn_csr_decoder``
     - Holding registers, order queues, issue, response multiplexers.
   * - ``ldn_csr_map``
     - Address decode of the register map, used once per access.
   * - ``ldn_csr_bridge``
     - AXI4-Lite child to ``ldn_reg_if`` host, one access at a time.
   * - ``ldn_csr_global``
     - ``ID`` to ``IRQ_ENABLE``, ``enable`` and ``irq``.
   * - ``ldn_csr_counter``
     - Key registers, ``CTR_CMD`` and the counter results.
   * - ``ldn_csr_stats``
     - ``STAT_POLICY``, ``STAT_CMD`` and the statistics sums.
   * - ``ldn_csr_ctl``
     - One control request in flight on ``ldn_ctl_if``.
   * - ``ldn_csr_pkg``
     - Window numbers, register offsets and the byte strobe mask.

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
   * - ``s_axil``
     - ``ldn_axil_if.subordinate``
     - AXI4-Lite port, wired to the flat ``s_axil_*`` ports at the top.
   * - ``ingress_reg``, ``cls_reg``, ``pol_reg``, ``evt_reg``
     - ``ldn_reg_if.host``
     - Windows at ``0x1000``, ``0x2000``, ``0x3000`` and ``0x5000``.
       ``evt_reg`` stays idle when events are left out.
   * - ``ctl``
     - ``ldn_ctl_if.requester``
     - Counter read or clear by key, statistics read or read-and-clear.
   * - ``ctl_rsp``
     - ``ldn_ctl_rsp_if.sink``
     - ``ctr_valid`` with the counter result of every tier, ``stat_valid``
       with the statistics sums.
   * - ``enable``
     - out
     - ``CTRL.enable``.
   * - ``init_done``, ``gate_busy``
     - in
     - ``STATUS`` bits 0 and 1.
   * - ``event_error``
     - in
     - Sticky error level of the event engine.
   * - ``event_drop``
     - in
     - One-cycle pulse for every dropped record.
   * - ``irq``
     - out
     - Registered OR of the enabled ``IRQ_STATUS`` bits.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Effect
   * - ``NUM_TIERS``
     - 3
     - ``CONFIG.tiers``, and the number of counter results held.
   * - ``CTR_ENTRIES``
     - 65,536
     - ``CONFIG`` bits 20:16 hold its base-2 logarithm.
   * - ``HAS_EVENT``, ``HAS_STATS``
     - 1
     - A window left out has no bridge and answers DECERR.

Order queues
------------

Each direction has a circular queue of ``ORDER_DEPTH`` (4) entries with three
positions. The tail is where an accepted access is stored. The issue position
holds the access that is being offered to its child. The head is the oldest
access, and it alone drives the upstream response and the response READY of
its child. Entries between head and issue have been issued, and entries
between issue and tail wait.

A read enters its queue at its AR handshake. AW and W are accepted into
one-entry holding registers of their own, in any order and with any skew,
and a write enters its queue when both holding registers are full. Each held
AW or W counts against the queue, so ``awready`` is high only while the
queue and the held AW together use fewer than four entries, and likewise for
``wready``. At most four accesses of each direction are accepted before the
port stops accepting, and the fifth waits until a response has been taken.
With no back-pressure a write can be accepted in every cycle.

The address is decoded when the access enters its queue, and the entry keeps
the window and a mapped flag. An address outside every window, or an offset
that no register of its window uses, gets the unmapped flag. Address bits 1:0
are ignored, and a child sees the word-aligned offset within its window. The
targets of the other units therefore never see an unmapped offset.

Issue is in order and one access at a time in each direction. A write's AW
and W are offered to the child together, the child may take them in
different cycles, and the issue position moves on when both have been taken.
An unmapped entry passes the issue position in one cycle without a child
request.

The upstream response is taken from the head. When the head is unmapped it
answers DECERR (``rdata`` zero). Otherwise the child of the head sees
``bready`` or ``rready`` equal to the upstream one, and its registered
response is passed upstream through a multiplexer. A child that is ready to
answer a later access waits with its response held, so a DECERR can neither
pass an older child response nor be passed by a younger one. Reads and
writes are not ordered against each other.

.. list-table:: Timing with no other traffic
   :header-rows: 1

   * - Access
     - Cycles
   * - Read of a global register, AR handshake to R handshake
     - 4

Windows
-------

Every built window has an ``ldn_csr_bridge`` between its decoder child port
and its ``ldn_reg_if``. The bridges of the ingress, classification, policy and
event windows drive the ``ldn_reg_if`` ports of ``ldn_csr``, and those of the
global, counter and statistics windows drive the interfaces ``global_reg``,
``counter_reg`` and ``stats_reg`` inside it. The bridge holds
one access at a time in both directions together. It takes a write only when
AW and W are both offered, which the protocol allows because a manager must
not wait for READY before it raises VALID. When a read and a write are offered
at once it alternates, so a stream of writes to one window cannot hold back a
read of it. The bridge raises ``req_valid`` until ``req_ready``, and accepts
``rsp_valid`` in the cycle of the request handshake or any later cycle.
``rsp_error`` gives SLVERR, and the response is held until the decoder takes
it.

A window target sees at most one access at a time and must answer every
request with exactly one ``rsp_valid`` pulse.

Registers held here
-------------------

Writes honour the byte strobes. A write to a read-only register is answered
OKAY and changes nothing, and a read of a write-only register returns zero.

``IRQ_STATUS`` bit 0 is set by the rising edge of ``event_error``, so
clearing it while the engine still reports the error leaves it clear until
the error has gone and come back. Bit 1 is set by every ``event_drop``
pulse. A bit that is set and written with 1 in the same cycle stays set.
``irq`` follows a change of ``IRQ_STATUS`` or ``IRQ_ENABLE`` one cycle later.

A write of ``CTR_CMD`` or ``STAT_CMD`` starts a control request and is
answered when the result is in the result registers. The counter command
carries ``KEY_DIGEST``, ``KEY_TENANT`` and ``KEY_ROUTE_METHOD``, and the
statistics command carries ``STAT_POLICY``. Only one control request is in
flight on ``ldn_ctl_if``, and the next waits for ``ctr_valid`` or
``stat_valid``. When both windows wait, the counter goes first. The
statistics window cannot be starved, because a new counter command can only
follow the write response of the one before. A command written before
``STATUS.init_done`` waits, because the ingress grants no control slot
before it, and the write response waits with it. Counter results of tiers
that are not built read as zero.

Reset
-----

Reset flushes both holding registers and both queues, and every bridge and
window target is reset in the same cycle, so no response from before the
reset can be taken after it. The unit's ``rst_n`` does not gate the port.
From the first edge of the reset ``bvalid`` and ``rvalid`` are low and
``awready``, ``wready`` and ``arready`` are high, because the queues are
empty, so an access is accepted in the first cycle after the reset rises. In
the first cycle of the reset the port still shows the state before it. The
unit therefore relies on the surrounding logic to close the port for the
whole reset. In ``ldn_top`` the register port's open register does so from
one edge before the unit's reset falls (see the microarchitecture, section
Reset distribution), and the unit testbenches close the port in the same
way.

Verification
------------

The decoder was model-checked before its RTL was written. The model
``dv/model/ldn_csr_decoder.m`` works at the message level, with two children,
queues of depth 2 and up to three accesses of each direction outstanding. Its
messages are AW, W and AR from the manager, the child requests, the child
responses, the upstream responses with DECERR, and reset. A message that a
state does not expect is an error. It checks that AW and W pair in order,
that each child answers the access it was given, that upstream responses
follow acceptance order with DECERR in its place, that the holding registers
and queues never hold more than the depth, that no state is stuck, and that
every access can still complete from every state. ``make model`` runs it
(about 3 million states, in about 155 seconds on two cores).

The model leaves out data, byte strobes, the address map and cycle timing.
Its children take one access at a time, like the bridge, and a child with
several accesses outstanding is covered by the decoder testbench only. Reset
is allowed once, and returns every component to its start state.

The model found no counterexample on the design as written. To confirm that
its checks can fail, three faults were seeded in copies of it, and each
counterexample became a directed test of the decoder testbench:

.. list-table::
   :header-rows: 1

   * - Seeded fault
     - Counterexample
     - Directed test
   * - Response READY to any child with a response
     - A child behind a DECERR answers first
     - DECERR ahead of a fast child
   * - Holding registers do not count against the queue
     - Five writes accepted
     - Full queues
   * - Issue moves on after AW alone
     - The next write reaches its child before the W of the one ahead
     - W long after AW

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ldn_csr_decoder``
     - The decoder alone with seven AXI4-Lite children that take up to
       three accesses each, answer after random delays with random
       errors, and can be held back. The directed tests above, 4,000 random
       accesses with random AW and W skew, bursts to one child, unmapped
       addresses and upstream back-pressure, then reset with a partial write
       and full queues, and an access in the first cycle after reset.
   * - ``ldn_csr``
     - The whole register file with random-latency window targets and a
       control responder. Global registers, byte strobes, interrupts and
       ``irq``, counter and statistics commands with their results, a
       command before initialization, both commands at once, full queues, a
       read between back-to-back writes, 3,000 random accesses, and reset in
       mid-traffic with a command waiting.
   * - ``ldn_csr_reduced``
     - The same at one tier without events or statistics, whose windows
       answer DECERR.

The testbenches keep their own model of the expected order. Each access is
numbered when it is accepted and decoded by an address map written from the
register map tables. A child or target checks that it receives the oldest
access of its window, and the decoder testbench also checks that issue
follows acceptance order across children. Every upstream response is
compared with the oldest open access: the answer its child gave, DECERR for
an unmapped address, or the value of a register held here. Responses that
change before their handshake, and any port activity in reset after its
first edge, are errors. The testbenches reach the unit through a model of
the top level's open register (``ldn_csr_tb_port``), so the unit's reset
follows the testbench's ``rst_n`` by two edges and the port is closed around
it as in ``ldn_top``. The bound checker ``ldn_csr_checker`` asserts
handshake stability on both sides of the decoder, the queue depth, one child
request and one response READY at a time, that a child response is taken
only from the oldest child issued, that no valid or ready reaches the
decoder while it is in reset, and that ``bvalid`` and ``rvalid`` are low
from the second edge of reset.
