Loden-RL microarchitecture
==========================

This page describes how the units of Loden-RL are built and how they meet.
What is visible at the ports is specified in the interface specification,
and every rule given there holds here too.

Pipeline
--------

A slot is a cycle in which the ingress accepts a request beat, a control
request or a scrub operation. Stage ``k`` of a slot accepted in cycle ``t``
is cycle ``t + k``, and a value "at stage ``k``" is held in a register read
in that cycle. Every slot advances one stage per cycle and nothing behind
the handshake stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - 0
     - ``ldn_ingress``
     - Handshake, reservations, slot kind.
   * - 1 to 11
     - ``ldn_ingress``, ``ldn_classify``, ``ldn_policy``
     - ``ts_eff``, classification, key templates, tier hashes, policy
       lookup, labels and elapsed time.
   * - 12 (``STAGE_TIER``)
     - front end to counter path
     - ``ldn_fe_if``: the slot and one ``tier_req_t`` per tier.
   * - 12 to 15
     - ``ldn_ctr_bank``
     - Row read, write-back merge.
   * - 15 to 19
     - ``ldn_hazard``, ``ldn_interp``
     - Tag compare and overlay, weight and products, bucket drain.
   * - 20 (``STAGE_COMMIT``)
     - ``ldn_commit``
     - Commit loop.
   * - 21 to 26
     - ``ldn_commit``
     - Way write, marking, remaining quota, bucket refill time, ranking of
       the tiers, verdict. The lane fields go to ``ldn_retry`` at 21
       (``STAGE_LANE``, ``ldn_rt_if``).
   * - 27 (``STAGE_DECISION``)
     - ``ldn_commit``
     - Records, statistics updates and counter responses. The verdict beat,
       with ``retry`` zero, goes to ``ldn_retry`` (``ldn_dec_if``).
   * - 21 to 38
     - ``ldn_retry``
     - One lane per tier, join of the tiers, late time, encoding of
       ``retry``. The verdict beat waits in registers from 28 to 38.
   * - 39 (``STAGE_BEAT``)
     - ``ldn_retry``
     - Decision beat with ``retry`` into the egress queue (``ldn_dec_if``).
   * - 40 (``DECISION_LATENCY``)
     - egress queue
     - ``m_dec_tvalid`` when the queue was empty.

Slot kinds
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Kind
     - Source
     - Effect
   * - ``OP_REQUEST``
     - Request beat
     - Decided, counted, decision on ``m_dec``.
   * - ``OP_CTR_READ``, ``OP_CTR_CLEAR``
     - Counter window
     - Classified and keyed like a request; no count; the result goes to
       ``ldn_ctl_rsp_if``; a clear invalidates the matching way.
   * - ``OP_STAT_READ``, ``OP_STAT_CLEAR``
     - Statistics window
     - Passes through to ``ldn_stats`` in order, which answers on
       ``ldn_ctl_rsp_if``.
   * - ``OP_SCRUB``
     - Ingress
     - Each tier's counter path checks the way named by its scrubber and
       clears it when it is expired.

Every slot of every kind reserves one write-back pool entry in every tier,
one merge-buffer entry per tier in the statistics, and one record per tier
in the event queue, at stage 0. Each tier's counter path presents exactly
one ``wr_valid`` for every slot, with ``wr_en`` when it writes a way. The
statistics and event units release what a slot does not use when the slot
reaches them.

Holds
~~~~~

``ldn_ingress`` owns ``s_req_tready``. Each owner of reserved space exports
a registered ``hold`` through ``ldn_resv_if`` and sees every accepted slot
on ``accept``. Because ``s_req_tready`` is registered, ``hold`` must rise
while at least two entries are still free. Stolen slots come through
``ldn_steal_if``: the requester raises ``req``, the ingress answers with one
``gnt`` cycle in which no beat is accepted, and ``s_req_tready`` stays low
while ``req`` is high. A table access keeps ``req`` high until its register
response is presented, which gives the ordering rule of the interface
specification. A requester may withdraw ``req`` before its grant when a
gate beat's pass is pending, because the pass needs the sweeper that a policy
command pauses. The policy unit writes its static fields five cycles after
the grant, the first cycle in which no earlier slot still reads them. Control requests come through ``ldn_ctl_if`` and take one
slot each.

A scrub slot is taken in a cycle with no beat and no other slot, at most
once every ``SCRUB_IDLE_INTERVAL`` cycles. When no scrub slot has been taken
for ``SCRUB_FORCE_INTERVAL`` cycles, the ingress steals one.

Counter path
------------

Each tier has one ``ldn_ctr_bank``, one ``ldn_hazard`` and one
``ldn_interp``. ``ldn_commit`` joins the tiers, and ``ldn_retry`` follows it
inside ``ldn_ctr_path`` and fills the ``retry`` field of the decision.

Banks and write-back
~~~~~~~~~~~~~~~~~~~~

A tier has eight single-port banks, each of four way-wide ``ldn_sram``
instances sharing one address. A row read reads all four ways. A write
updates one way. The read of a slot is issued on ``ldn_ctr_rd_if`` and its
row returns ``CTR_RD_LATENCY`` (3) cycles later, merged with the write-back
pool: the row returned for a read issued in cycle ``r`` reflects every way
write presented on ``ldn_ctr_wr_if`` in cycles up to ``r + 2``.

Way writes go into a pool of write-back entries per tier (bank, row, way,
contents). A write to a way that already has an entry merges into it. An
entry is written to its bank in a cycle in which that bank is not read, and
stays visible for forwarding until every read issued before its write has
returned. A write that merges, and a ``wr_valid`` without ``wr_en``,
release the slot's reservation at once.

After reset the initialization pass writes an invalid way to every way of
every row, all banks in parallel.

The scrubber of each tier walks every way of every row. ``ldn_ctr_bank``
exports the way it will check next and advances when a scrub slot takes it.

Hazards and the commit loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row that a slot reads is older than the slots ahead of it that have not
yet written. ``ldn_hazard`` keeps the key, row, way and allocation of every
slot between the read return and the way write, overlays their tags and
policies on the returned row before the tag compare, and lets a slot that
misses skip ways that a slot ahead of it has taken. A slot whose key matches
a slot ahead of it takes that slot's way, and its counts are forwarded from
that slot's commit.

``ldn_interp`` computes the weight from ``elapsed``, the reciprocal and the
normalising shift, and forms each tier's headroom
``limit - cost - ceil(prev * w)`` before the commit. A slot whose previous
count depends on slots of the same key in the previous window that have not
yet committed keeps every such term at full product width and rounds once,
so the headroom equals the one computed for the slots handled one at a
time.

At the commit stage each tier compares its forwarded current count with its
headroom, the results are ANDed over the enabled tiers, and each tier's new
count and event-sent bit are forwarded to the next slot. A bucket tier
compares its forwarded level instead, against values that ``ldn_interp``
has prepared for both label bits of the level's source. The loop is a
select, a compare and an AND for either type, followed by the select of the
new value.

The commit's outputs leave seven stages after the commit for every policy
type. The bucket refill time needs five of them, for a 35 x 33 product, a
shift with round-up and the subtraction of ``elapsed``. A sliding-window tier
takes the same stages, and its results wait for the ranking in two
registers.

Retry
~~~~~

``ldn_retry`` takes the lane fields that the commit registers at stage 21
and runs one lane per tier for 14 stages, mostly the reciprocal of the
sliding-window divisor and the products of the wait. The join, the late time
and the encoder take one stage each, and the commit's verdict beat waits in
registers alongside until the field is ready at stage 39. Nothing feeds back
into the commit, so the retry stages add latency and no hazard. The 64
credits of the egress queue are taken at acceptance and cover the 40 stages
in flight, so a stream whose decisions are taken is not held for credits.
The document "Retry unit" gives the stage plan.

Reset distribution
------------------

``rst_n`` drives only the first register of ``ldn_reset``, the open registers
of the port groups and the AND gates on the taken side of the ports. ``ldn_reset``
copies its second stage into one register per unit instance (the register
port, the ingress, classification, policy, counter path, decision queue, each
counter bank, statistics and events), and each unit is reset from its own
copy. The copies are kept apart in synthesis, so each drives the reset tree of
one unit only and no port sits at the end of a tree that reaches every
register of the block.

Each port group (request, decision, register port, host memory port and
``irq``) has its own open register in ``ldn_reset``, which loads ``rst_n``
ANDed with the last stage, so the group can be placed by its pins. A group
closes at the first edge that samples ``rst_n`` low and opens at the edge at
which the units leave reset. The top level ANDs the group's ``port_open`` bit
into every valid and ready output of the group, so every output port comes
from registers and no input, ``rst_n`` included, reaches an output through
logic alone. On the taken side, every valid and ready input is ANDed with
``port_take``, which is ``port_open`` ANDed with ``rst_n``. At the edge that
first samples ``rst_n`` low the outputs still show the state before it, but
the block takes nothing, so the transfer at that edge is made on neither side.
That ``rst_n`` term ends in unit registers and never at an output.

A unit does not gate its own port-facing valid and ready outputs with its
reset. It relies on the top level to keep its ports closed while it is in
reset. The open registers fall one edge before the unit's reset and rise at
the same edge as it. While ``rst_n`` is low the units run on for two cycles
with their ports closed before their own reset arrives, and everything they
do then is cleared by it. The unit testbenches close the ports in the same
way, through a model of these registers (``dv/common/ldn_tb_port_reset.sv``).

The reset registers have no reset of their own. Two edges with ``rst_n`` low
fill them with zeros from any power-up state, which is why the interface
specification asks for ``rst_n`` low for at least two edges.
