Statistics unit
===============

``ldn_stats`` keeps, for every tier and every one of the 4,096 policies, four
64-bit counters: allowed, marked, denied and table-full. Each tier stores its
counters in 16 single-port banks of 256 rows x 256 bits, the bank chosen by
the low four policy bits and the row by the upper eight. Updates do not touch
the banks directly. They merge into a pool of pending entries, and each entry
is written back by a read-modify-write when its bank is free, so a hot policy
costs almost no bank bandwidth and random policies spread over the banks. A
statistics read or read-and-clear arrives in slot order with the updates and
returns the sum over the tiers.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldn_stats``
     - Input stage, initialization pass, hold, sum over the tiers.
   * - ``ldn_stats_tier``
     - Merge pool, write-back selection, the two bank lanes, reads.
   * - ``ldn_stats_bank``
     - One bank's RAM and its read and write sequence.
   * - ``ldn_split_adder``
     - Carry-select adder, shared with the policy unit, for each half of
       the sum over the tiers.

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
   * - ``updates``
     - ``ldn_stat_if.sink``
     - ``valid`` once for every accepted slot with its ``op``. For
       ``OP_REQUEST``, ``update_en[t]`` and ``update[t]``. For
       ``OP_STAT_READ`` and ``OP_STAT_CLEAR``, ``read_policy``.
   * - ``resv``
     - ``ldn_resv_if.owner``
     - ``accept`` for every slot at stage 0, registered ``hold`` back.
   * - ``result``
     - ``ldn_ctl_rsp_if.stat_source``
     - One ``stat_valid`` cycle per read with the four sums.
   * - ``init_busy``
     - out
     - High from reset until every row is zero.

The parameters are ``NUM_TIERS`` (1 to 3) and ``POOL_ENTRIES`` (48).

Merge pool
----------

Each tier has ``POOL_ENTRIES`` entries. An entry holds a policy and four
10-bit increments counted since the entry was last written back, and the
policies of valid entries are distinct. In the cycle after an update arrives,
the tier looks its policy up in every entry. A hit adds the update to that
entry. A miss takes the lowest free entry.

Every accepted slot reserves one entry in every tier. A slot that merges, or
that carries no update for the tier, releases its reservation at once, and an
allocation holds it until the entry is freed. The unit registers ``accept``
before counting it, and the count of valid entries can miss the allocation of
the cycle before, so ``hold`` rises when fewer than ``RESV_HOLD_MARGIN + 1``
(3) entries would be free after one more allocation. The 48 entries cover
the slots in flight between acceptance and the unit, about 25, with room for
the entries waiting for their banks.

Write-back
----------

Pending entries are written back by two lanes, one for even banks and one for
odd banks. Each lane takes its entries in round-robin order, at most one per
cycle, and waits when the bank of the entry in turn is still reading. A lane
picks its next entry in one cycle and holds it in a register. The held entry
is started in a later cycle, when its bank is ready and no read claims it, and
the start is decided from registers only (the held entry, a registered copy of
each bank's readiness and the read's bank). The pick never takes the entry
that is held, and a held entry that a read-and-clear has emptied is dropped
without a start.

Starting an entry copies its increments into the lane and clears them in the
entry, which keeps merging later updates. The bank reads the row in the next
cycle and writes the row plus the copied increments in the cycle after. The
RAM holds its read data, so the lane adds to the read data on the way back to
the RAM and a bank starts a new operation every second cycle. An entry is
freed when its write is done and no update has merged since it was taken.

A pending entry waits for at most one turn of the other entries of its lane,
about 2 x ``POOL_ENTRIES`` cycles, which bounds its increments well below
2^10. Distinct policies that all fall in one bank are carried at about 0.3
slots per cycle, and ``hold`` paces them. The top-level test ``stats_hold``
(``make test``) took 3,000 such requests in 10,059 cycles.

Reads
-----

A read of policy ``P`` takes, in every tier, the increments pending in the
pool for ``P`` in the cycle after it arrives, and claims ``P``'s bank. No new
write-back starts in that bank until the read has started. A write-back that
was already running finishes first, so the row that the read gets holds every
update taken from the pool before the read, and the pool part holds the rest
of the updates ahead of it. The row plus the pool part is the tier's value,
and the three tier values are added in two more cycles, low halves first.
Every cycle the unit registers a sum word and a carry word of the values that
``tier_totals`` will hold next, so each of the two cycles adds two words.
Updates that arrive after the read merge into the pool and are not seen.

A read-and-clear also zeroes the pool increments of ``P`` and writes the row
back as zero. The unit takes one statistics request at a time, which the
register window guarantees by answering ``STAT_CMD`` only after the result.
The result is presented 8 cycles after the request arrives. A write-back
already running in the claimed bank is in its write cycle by then, so the read
never waits. The counters wrap at
2^64.

Initialization
--------------

After reset every bank of every tier writes zero to one row per cycle, which
takes 256 cycles. ``init_busy`` is high meanwhile, and the ingress accepts no
slot.

Verification
------------

The unit testbench ``ldn_stats_tb`` plays the pipeline and the register
window. Its pipeline model accepts a slot only when ``hold`` was low in the
cycle before and delivers the slot ``STAGE_DECISION`` (27) cycles later. Most slots are requests
with random verdicts and random tier enables, and some are other slot kinds.
Reads and clears take one slot each and wait for their result. A model keeps
every tier's counters, applies every slot in order and sums the tiers for
each read. The test runs these phases, and you can run one alone with
``+TEST=NAME``.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it checks
   * - ``random``
     - 25,000 slots of random policies at one slot per cycle with about 700
       reads and clears in between. ``hold`` must stay low.
   * - ``hot``
     - 25,000 slots at one per cycle on three policies of one bank per tier,
       two of the tiers sharing their policies. ``hold`` must stay low.
   * - ``ordered``
     - Short runs on eight policies with a read or clear right after them, so
       that reads meet updates of the same policy in the neighbouring slots.
   * - ``one_bank``
     - 4,000 distinct policies on one bank. ``hold`` must rise, and every
       count is kept.
   * - ``reset``
     - Reset in mid-traffic, then reads after initialization return zero.
   * - ``large``
     - 150,000 slots at one per cycle on three policies, nearly every slot
       in all three tiers. Each policy leads with its own count (allowed,
       marked, or denied with table-full), so the sums pass 2^16 and the
       allowed sum passes 2^17. Reads go round the three policies. The
       marked and the denied policy are cleared once past 81,920, at a read
       whose low 16 bits the model expects to carry, and all three are read,
       cleared and read again at the end. Every count must see at least 50
       reads whose sum and carry words carry out of bit 15 when added, one
       clear must carry as well, and ``hold`` must stay low.

The bound checkers ``ldn_stats_checker`` and ``ldn_stats_tier_checker``
assert these properties in every run.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - Pool
     - A hit agrees with an independent lookup, at most one entry matches,
       an allocation finds a free entry, reserved plus valid entries never
       exceed the pool, and no increment wraps.
   * - Progress
     - No pending entry waits more than 8 x ``POOL_ENTRIES`` cycles for its
       write-back.
   * - Entry life
     - Only idle pending entries are taken, every start finds its bank
       ready, and only busy entries finish.
   * - Requests
     - One request at a time, its result exactly 8 cycles later, each tier
       answers once, every slot was accepted, and none arrives during
       initialization.
   * - Initialization
     - 256 cycles long, restarted by every reset.
   * - Sum
     - When the sum starts, the sum and carry words add up to the sum of the
       tier values.

The test passes in the simulator and under Verilator on seeds 1 to 4, and
from a random initial state of the unit in the simulator.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - ``random`` and ``hot``
     - No hold cycle. A pool of 36 entries still holds none, 34 does.
   * - ``one_bank``
     - 4,000 slots in 7,611 cycles.
   * - ``large``
     - 150,000 slots in 154,091 cycles with 4,055 reads and no hold cycle.
       The largest sum read is about 150,000, each count sees 165 to 473
       reads that carry out of bit 15, and three clears carry.

Run alone at the slow corner with its RAM macros (``make synth-unit
UNIT=ldn_stats``), synthesis of the unit meets the 1,739 ps clock by its own
layout estimate with 30 ps to spare, on the add of the high halves. The layout
of the unit alone (``make pnr UNIT=ldn_stats``) routes with no open net and
no router violation, meets timing at both corners, and its routed netlist is
proved equal to the RTL. The worst setup path at WC is the add of the high
halves (``low_carry`` to ``final_totals``). The revision before the shared
adder met by 225.9 ps, on a path from ``partial_carry``. The logic of the two
is equal, so the difference comes from the synthesis runs.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup slack
     - Hold slack
   * - WC
     - 166.0 ps
     - 44.1 ps
   * - BC
     - 804.9 ps
     - 13.4 ps
