Counter path
============

The counter path decides every request against its tiers and keeps the
counter ways current. Each tier has one ``ldn_hazard`` and one
``ldn_interp``, and one ``ldn_commit`` joins the tiers. ``ldn_ctr_path``
instantiates them for ``NUM_TIERS`` tiers, so the top level places one path
beside one ``ldn_ctr_bank`` per tier. Every slot enters at ``STAGE_TIER``
(12), commits at ``STAGE_COMMIT`` (20), writes its way and hands its retry
lanes on at stage 21 and leaves at ``STAGE_DECISION`` (27). Nothing in the
path stalls.

The hazard unit reads the slot's row, overlays the ways that slots still in
flight will write, and picks the way. The interpolation unit turns
``elapsed`` into the weight and forms the headroom
``limit - cost - ceil(prev * w)`` before the commit, or for a bucket tier the
drain and the compare values of the level. The commit stage compares each
tier's current count with its headroom, or a bucket tier's level with its
bound, ANDs the tiers, and forwards the new count or level and the event-sent
bit to the next slot in the same cycle.

Modules and ports
-----------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldn_ctr_path``
     - The tiers' hazard and interpolation units and the commit.
   * - ``ldn_hazard``
     - Row read, overlay of slots in flight, way choice, count expressions.
   * - ``ldn_interp``
     - Weight, products, pending terms, headroom candidates, bucket drain.
   * - ``ldn_commit_tier``
     - One tier's commit loop, way write, remaining quota and flags.
   * - ``ldn_commit``
     - AND of the tiers, verdict, reported tier, outputs.

.. list-table:: ``ldn_ctr_path`` ports
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset.
   * - ``fe``
     - ``ldn_fe_if.sink``
     - The slot and one ``tier_req_t`` per tier at stage 12.
   * - ``rd[t]``
     - ``ldn_ctr_rd_if.requester``
     - Row read at stage 12, row back at stage 15.
   * - ``wr[t]``
     - ``ldn_ctr_wr_if.committer``
     - One ``wr_valid`` per slot at stage 21, ``wr_en`` with the way.
   * - ``scrub[t]``
     - ``ldn_scrub_if.path_side``
     - Scrubber position, ``take`` at stage 12 of a scrub slot.
   * - ``dec``
     - ``ldn_dec_if.source``
     - One decision per ``OP_REQUEST`` slot at stage 39 (``STAGE_BEAT``), with
       its ``retry`` field. Inside the unit, ``ldn_commit`` hands its decision
       to ``ldn_retry`` at stage 27 with ``retry`` zero, and the tiers' lanes
       on ``ldn_rt_if`` at stage 21 (``STAGE_LANE``).
   * - ``records``
     - ``ldn_evt_if.source``
     - ``slot`` for every slot at stage 27, with the tiers' records.
   * - ``stats``
     - ``ldn_stat_if.source``
     - ``valid`` for every slot at stage 27, with the tiers' updates.
   * - ``ctl_rsp``
     - ``ldn_ctl_rsp_if.ctr_source``
     - Counter read and clear results at stage 27.

A read is issued for a slot of kind ``OP_REQUEST``, ``OP_CTR_READ``,
``OP_CTR_CLEAR`` or ``OP_SCRUB`` in every tier whose ``en`` is set. A
scrub slot reads the row that the tier's ``ldn_scrub_if`` names and pulses
``take``. Statistics slots read nothing. ``wr_valid`` comes for every slot in
every tier, also for disabled tiers and for slots that write nothing.

Stage map
---------

.. list-table::
   :header-rows: 1

   * - Stage
     - ``ldn_hazard``
     - ``ldn_interp``
     - ``ldn_commit``
   * - 12
     - Read issued, scrub ``take``
     - ``elapsed << s``
     -
   * - 13
     -
     - Twelve 16 x 8 partial products of ``(elapsed << s) * R``; drain
       products
     - Limit and elapsed taken off
   * - 14
     -
     - Byte pairs joined, sums of equal weight; drain rows
     -
   * - 15
     - Row back: per-way match, label and expiry flags; compares with the
       six slots ahead
     - Fraction ``q``; drain candidate ``Dc``
     -
   * - 16
     - Way choice over the overlaid row, count expressions
     - Products ``-c_k * w`` by bytes of ``c_k``, four slots ahead;
       products of ``Dc * W``
     -
   * - 17
     - ``ldn_hz_if`` valid, base taken from the slot five ahead
     - Products ``-base * w`` by bytes of ``base``, terms ``-c_k * w``, slot
       four ahead applied; rows of ``Dc * W``
     -
   * - 18
     -
     - Sum, slot three ahead folded; pick of ``Dc`` or ``Dc + 1``
     -
   * - 19
     -
     - Four candidates, slot two ahead folded; bucket values
     - Committed count of a slot two to four ahead selected
   * - 20
     -
     - ``ldn_ip_if`` valid
     - Commit loop
   * - 21
     -
     -
     - Way write, low 15 bits of ``h + c - curr'`` and ``h + soft_mark -
       limit - curr``, bucket level less drain, burst and soft mark,
       twelve-by-eleven-bit partial products of ``Uq' * T``
   * - 22
     -
     -
     - High bits of both sums, remaining quota, mark and deny per tier;
       product rows, round-up mask
   * - 23
     -
     -
     - Product and mask summed; tier results held
   * - 24
     -
     -
     - Product shifted by ``z + 10``; tier results held
   * - 25
     -
     -
     - Ranking of the tiers, records and results per tier, refill time less
       ``elapsed``
   * - 26
     -
     -
     - Verdict, reported tier, reset time
   * - 27
     -
     -
     - Decision, records, statistics, counter result

Fixed-point rules
-----------------

The path computes the estimate of the interface specification (section "The
estimate"). With ``W`` in ``[2^p, 2^(p+1))``, ``s = 41 - p`` (the policy's
``norm_shift``) and ``R = floor((2^(p+32) - 1) / W)``:

.. code-block:: text

   q      = floor(((elapsed << s) * R) / 2^41)
   w      = 2^32 - q
   pw_int = ceil(prev * w / 2^32) = prev - floor(prev * q / 2^32)

Because ``elapsed < W``, ``elapsed << s`` fits in 42 bits and ``q`` in 32. The
product is cut into 16 x 8 partial products. The products with the weight
use ``q - 2^32``, which is ``-w`` as a 34-bit signed number, and are taken one
byte of ``base`` or ``c_k`` at a time. The subtraction of ``base`` and of each
cost is then part of the products and needs no operand in the sum. The
pending costs are multiplied a stage before ``prev``, so that their terms
reach the sum of stage 18 as single operands.

The tier allows when ``curr + c + pw_int <= limit``, that is when
``curr <= h`` with the headroom

.. code-block:: text

   h = limit - c - pw_int = floor(X / 2^32)
   X = (limit - c - P) * 2^32 + P * q

in which ``P`` is the rolled ``prev``. ``X`` is a 60-bit signed number and
``h`` its upper 28 bits, so ``pw_int`` is rounded up exactly once. When ``P``
is made of a final base and the costs of slots still in flight (see
`Pending previous-window slots`_), ``X`` is summed from ``(limit - c) *
2^32``, the three byte products of ``-base * w`` and one term ``-c_k * w`` for
each slot that counts.
When that sum of counts exceeds ``2^24 - 1``, ``prev`` saturates and ``h``
becomes ``limit - c - (2^24 - 1) + floor((2^24 - 1) * q / 2^32)``, which the
unit computes beside the others.

After the commit, with ``curr'`` the new count:

.. list-table::
   :header-rows: 1

   * - Result
     - Computed as
   * - Mark
     - ``curr > h + soft_mark - limit``
   * - Remaining quota
     - ``max(0, h + c - curr')``
   * - Reset time
     - ``W - elapsed`` of the reported tier

A bucket tier with a way uses its new level ``Uq'`` (``U'`` in units of
2^-10) and ``D`` instead:

.. list-table::
   :header-rows: 1

   * - Result
     - Computed as
   * - Mark
     - ``Uq' > D + soft_mark * 2^10``
   * - Remaining quota
     - ``B`` when ``Uq' <= D``, and otherwise
       ``max(0, floor((B * 2^10 + D - Uq') / 2^10))``
   * - Reset time
     - ``max(0, floor((Uq' * T + 2^(z + 10) - 1) / 2^(z + 10)) - elapsed)``

The product ``Uq' * T`` is 35 by 33 bits. It is split into nine 12 x 11-bit
partial products at stage 21, summed by rows at stage 22, and summed with the
round-up mask ``2^(z + 10) - 1`` at stage 23, so that the shift of stage 24
rounds up. Stage 25 takes ``elapsed`` off and stops at zero. A bucket tier
without a way, and every sliding-window tier, reports ``W - elapsed``. The
results of the rank (remaining quota, mark, deny, full) are ready at stage 23
for either type and wait two stages for the ranking.

Error budget
~~~~~~~~~~~~

The estimate ``est = curr + ceil(prev * w / 2^24) / 256`` is never below the
real value ``curr + prev * (1 - elapsed / W)`` and exceeds it by less than
1/64, for ``W`` from 1 ms to 3,600 s and counts up to ``2^24 - 1``.

Let ``e = elapsed`` and ``d = w - 2^32 * (1 - e / W)``, the error of the
weight in units of ``2^-32``.

Lower bound. ``R <= 2^(p+32) / W``, so ``q <= e * 2^(s+p+32) / (W * 2^41)
= 2^32 * e / W`` and ``d >= 0``. Rounding up only adds, so ``est`` is never
below the real value.

Upper bound. ``R > (2^(p+32) - 1) / W - 1``, so before the floor

.. code-block:: text

   e * 2^s * R / 2^41 > 2^32 * e / W - e * 2^s * (1 + W) / (W * 2^41)

Since ``e < W`` and ``1 + W <= 2^(p+1)``, the last term is below
``2^(s+p+1) / 2^41 = 2``. The floor takes off less than one more, so
``d < 3``. The weight error then adds less than ``(2^24 - 1) * 3 / 2^32 <
3/256`` to the estimate, and rounding up to 1/256 adds less than ``1/256``.
The total stays below ``4/256 = 1/64``.

The decision rounds ``pw_int`` up to a whole request, which is at or above the
estimate's fraction, so a request is allowed only when the real-valued
estimate plus its cost is within the limit.

The unit testbench measures the bound on 20,000 draws per seed: ``W``
log-uniform over the whole range and at both ends, ``prev`` up to
``2^24 - 1``, ``elapsed`` anywhere in the window and on both window edges. The
estimate is formed from the fraction that the unit computes and compared with
exact integer arithmetic. The worst error seen over three seeds was 0.0141 of a
request.

Bucket drain
~~~~~~~~~~~~

For a tier of a bucket policy, the unit also forms the drain ``D`` of the
interface specification (section "Bucket policies") and from it the compare
and update values that the commit uses. ``D`` is in units of 2^-10 of a call
and exact. With ``e = elapsed``:

.. code-block:: text

   token bucket   D = floor(e * limit / W) * 2^10
   GCRA           D = floor(e * limit * 2^10 / W)

Let ``G`` be 0 for a token bucket and 10 for GCRA, so that ``D / 2^(10 - G)``
counts steps of the type's grid. The policy write holds the drain rate
``lambda = floor(limit * 2^(p + 1 + G) / W)`` in the static field
``drain_rate`` (35 bits). The unit multiplies it with the same ``elapsed <<
s`` as the estimate, in a product of its own, so the path of ``q`` is not
changed. The product gives a candidate that is exact or one step low, and a
second product decides which:

.. code-block:: text

   Dc = floor(((elapsed << s) * lambda) / 2^42)
   D  = (Dc + 1) * 2^(10 - G)   when e * limit * 2^G >= (Dc + 1) * W
   D  = Dc * 2^(10 - G)         otherwise

The compare is made as the sign of ``e * limit * 2^G - W - Dc * W``, and all
three terms are taken modulo 2^44. Only the low 44 bits of ``e * limit`` and
of ``Dc * W`` are formed, and the partial products that lie wholly above
2^44 are left out. `Drain error budget`_ shows why the candidate and the sign
are enough.

.. list-table::
   :header-rows: 1

   * - Stage
     - Drain work
   * - 12
     - ``elapsed``, ``W`` and ``lambda`` registered, ``elapsed << s`` shared
       with the estimate
   * - 13
     - Fifteen 16 x 8 partial products of ``(elapsed << s) * lambda`` (the
       top three bits of ``lambda`` as a fifth byte), eight of ``elapsed *
       limit``
   * - 14
     - Byte products joined into rows, four rows of the first product and
       three of the second
   * - 15
     - ``Dc`` from the sum of four rows, ``elapsed * limit * 2^G`` modulo
       2^44
   * - 16
     - Eleven 16 x 8 partial products of ``Dc * W`` (halves of ``W``, bytes
       of ``Dc``), ``W`` taken off ``elapsed * limit * 2^G``
   * - 17
     - Three rows of ``Dc * W``
   * - 18
     - Pick from the sign of the four-operand sum, split into a step and a
       carry, ``Dc`` placed at bit 10 for a token bucket, constants placed by
       label bit
   * - 19
     - One add per output, with the carry
   * - 20
     - ``ldn_ip_if`` valid

No stage adds more than the four-operand sum of stage 15 of the estimate.
The sum of stage 15 here is 77 bits wide, against 73 bits for ``q``.

The constants ``B - c``, ``B - c + limit``, ``min(c, B)`` and ``B`` have
zero fraction bits, so each output adds them to the integer part of ``D``
alone. The pick enters that add as its carry. A GCRA pick steps the 10
fraction bits of ``Dc`` and carries only when they are all ones. A token
bucket has no fraction bits in ``Dc``, so its pick is the carry itself. Stage
18 registers the step and the carry, so nothing stands between the carry
register and the adds of stage 19. All values are in units of 2^-10:

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - ``bkt_bound[b]``
     - ``(B - c) * 2^10 + D + off_b``
   * - ``bkt_drain[b]``
     - ``D + off_b``
   * - ``bkt_cap[b]``
     - ``(B - c) * 2^10 + D + off_b``, the same register as ``bkt_bound``
   * - ``bkt_restart``
     - ``D + min(c, B) * 2^10``
   * - ``bkt_full``
     - ``D + B * 2^10``
   * - ``bkt_floor``
     - ``D``
   * - ``bkt_cost_fits``
     - ``c <= B``

Index ``b`` is bit 0 of the label of the slot or entry that gave ``U``.
``off_b`` is 0 when ``b`` equals bit 0 of the slot's own label, and
``limit * 2^10`` otherwise, because a ``U`` of the previous window counts
from that window's start. The three indexed values are signed and 38 bits
wide. For a sliding-window tier the values are formed all the same and not
used.

Drain error budget
~~~~~~~~~~~~~~~~~~

Let ``x = e * limit * 2^G / W``, the real drain in steps of the grid, and
``x' = e * lambda / 2^(p + 1)``, which is the candidate before its floor,
because ``(e << s) / 2^42 = e / 2^(p + 1)``.

Upper bound. ``lambda <= limit * 2^(p + 1 + G) / W``, so ``x' <= x`` and
``Dc <= floor(x)``.

Lower bound. ``lambda > limit * 2^(p + 1 + G) / W - 1`` and ``e < 2^(p +
1)``, so ``x' > x - e / 2^(p + 1) > x - 1`` and ``Dc >= floor(x) - 1``.

``floor(x)`` is therefore ``Dc`` or ``Dc + 1``, and it is ``Dc + 1`` exactly
when ``x >= Dc + 1``, which is the compare above. Because ``Dc <= x < Dc +
2``, the difference ``e * limit * 2^G - (Dc + 1) * W`` lies in ``[-W, W)``.
``W`` is below 2^42, so the difference fits 44 bits as a signed number, and
bit 43 of the sum modulo 2^44 is its sign. The products need no bits above
2^44, and for GCRA ``e * limit`` needs only its low 34 bits.

The drain has no error. On the 2^-10 grid of GCRA, ``D <= e * limit * 2^10 /
W < D + 1``. Because ``e < W``, ``D`` stays below ``limit * 2^10`` for either
type. Every update sets the level to at most ``D + B * 2^10``, keeps it or
lowers it, so ``U`` stays below ``(limit + B) * 2^10``.

The unit testbench of ``ldn_interp`` compares every bucket output with ``D``
computed from its definition in 128-bit arithmetic, with ``drain_rate``
driven from its own definition, on 960 corner slots and 20,000 random slots
per seed. The corners and draws take ``W`` at 1 ms, 3,600 s, powers of two
and one below, ``limit`` from 1 to 2^24 - 1, ``elapsed`` at both window
edges, on and just before a token instant and on and just before a point
where ``e * limit * 2^G`` is a multiple of ``W``, costs around ``B`` and both
label bits. It also checks that ``D`` is ``Dc`` or ``Dc + 1`` by its own
``Dc``. Over seeds 1 to 3, about 17% of the bucket slots took the pick (2,925
of 16,971 on seed 1 under Verilator), and every output matched.

Hazard window
-------------

The row that a slot reads at stage 12 comes back at stage 15 and holds every
way write presented up to its stage 14. Way writes are presented at stage 21,
so the writes of the six slots just ahead are missing from the row. At stage
16 those slots are at stages 17 to 22. The hazard unit keeps, for each of
them, its bank, row, way, key, label, expiry and what it writes (a whole way,
an invalid way, or nothing).

At stage 15 the slot is compared with each of the six (same row, same key,
same policy, label difference 0 or 1, and whether that slot's expiry has
passed at this slot's coarse time). At stage 16 each way of the row takes the
state of its youngest writer among the six, or else the row's own. The way is
then chosen by the rules of the interface specification (section "Counter
tables"): the matching way, or else the lowest free way, or none. A way that
a slot in flight has given to another key is therefore never matched, and a
way that such a slot has taken is free only if its new state is free. The
choice of one slot is ready for the next slot one cycle later, which closes
the allocation loop in one cycle.

A way matches when its youngest state is valid, holds the slot's key tag and
policy, and has not expired at the slot's coarse time. An expired way is free
and never matches, also when it holds the slot's own key, whether its state
comes from the row or from a slot ahead. A key whose way has expired
therefore takes the lowest free way, which can lie below its old one, and
leaves the old way as it is. Because a scrubbed way and an expired way are
both free and neither matches, a scrub changes no way choice, count or
full set of a later slot. This holds while the expiry of an uncleared way lies
less than 2^25 coarse units behind the slot's time, which the scrubber's
passes keep true as long as timestamps follow the PTP clock.

Forwarding cases
~~~~~~~~~~~~~~~~

The counts of the chosen way depend on where its youngest state comes from.
``k`` is the distance to the writer, in slots ahead.

.. list-table::
   :header-rows: 1

   * - Youngest writer
     - Label difference 0
     - Label difference 1
     - Label difference 2 or more
   * - The row
     - ``curr``, ``prev`` and event bit of the row
     - ``curr = 0``, ``prev`` = row's ``curr``, event clear
     - All zero
   * - Slot ``k`` = 6 (committed)
     - Its committed ``curr``, ``prev`` and event bit
     - ``curr = 0``, ``prev`` = its committed ``curr``, event clear
     - All zero
   * - Slot ``k`` = 1 to 5 (pending)
     - ``curr`` and event bit of slot ``k`` once it has committed, ``prev``
       as slot ``k``'s
     - ``curr = 0``, ``prev`` = slot ``k``'s new ``curr``, event clear
     - All zero
   * - None (allocated)
     - All zero
     - All zero
     - All zero

Counter read and clear slots match as a request does, at their
``now_coarse``, and take the matching way as stored, without roll-forward.
An expired way therefore reads with ``hit`` clear, and a clear of it writes
nothing. A scrub slot clears its way when the youngest state is valid and
expired at its ``now_coarse``, and otherwise writes nothing.

Each count is carried as a final base and a set of up to five slots ahead
whose increments are still to come. A slot's new ``curr`` is its base plus
the costs of the slots in its set that count, plus its own cost when it
counts. The set is shifted by the writer's distance and cut at five, and the
youngest slot whose count has reached the hazard unit gives the base. The
commit takes the current count of the nearest slot in the set: slot one ahead
through the loop register, slots two to four ahead from the committed values
at stage 19.

Landing register
~~~~~~~~~~~~~~~~

The commit returns the count, event bit and ``prev`` of the slot just past it
(``done_curr``, ``done_event``, ``done_prev``, stage 21), and the hazard unit
registers them on arrival. It therefore sees a committed count one cycle
later than the commit made it, and the slot five ahead, which committed in
the cycle before, still counts as pending when the way is chosen at stage 16.
At stage 17 that slot's count has landed, so the hazard unit takes it as the
base of both expressions on their way out and cuts the set to four. Neither
the commit nor the interpolation sees a difference. The loop allows this
because the hazard unit only carries counts at stage 16. The way choice uses
flags alone, and the first stage that needs a count is 17, for the products
``-base * w``. The commit loop itself still forwards the new count to the
next slot in the same cycle, and latency, decisions and throughput are
unchanged.

The commit keeps its own copies of the committed counts for the select of
stage 19, and synthesis would join them with the hazard unit's registers,
which hold the same values. The hazard unit's landing register carries the
``keep`` attribute to stop this, so that only a wire crosses between the two
units.

Pending previous-window slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slot's ``prev`` stays open when slots of the same key in the previous window
are still ahead of it (a pair that straddles a boundary). Their increments
become known at these stages of the slot:

.. list-table::
   :header-rows: 1

   * - Slot ahead
     - Increment known
     - Folded in
   * - 4
     - Stage 17
     - Stage 17, term cleared before its register when the slot does not count
   * - 3
     - Stage 18
     - Stage 18, late select between the sums with and without the term
   * - 2
     - Stage 19
     - Stage 19, late select between candidate pairs
   * - 1
     - Stage 20
     - Commit, select between candidates ``a`` (without) and ``b`` (with)

Every term is kept at full width until the candidates are formed, so the
headroom equals the one of the slots handled alone, whatever their spacing.
The same selects give the ``prev`` that the slot writes.

Bucket chain
~~~~~~~~~~~~

A slot of a token-bucket or GCRA tier keeps a single value, ``Uq``, in its
current chain, and its previous chain is always empty (``prev_base`` and
``prev_pend`` are zero). The hazard unit reads a bucket way as
``Uq = {prev[10:0], curr}``. Every value in the current chain (a stored way,
a committed value on landing, or a zero) carries bit 0 of the label of the
slot or way that produced it above its 35 bits, so ``curr_base``,
``done_curr`` and the landing register are 36 bits wide. The commit compares
that bit with the slot's own label bit to tell which window's frame the
selected value is in. A sliding-window slot carries the bit as well, with
bits 34:24 zero, and the commit reads only the low 24 bits.

.. list-table::
   :header-rows: 1

   * - Youngest state
     - Sliding window
     - Bucket
   * - Label difference 0
     - ``curr``, ``prev`` and event bit, stored or pending
     - ``Uq`` and event bit, stored or pending
   * - Label difference 1
     - ``curr = 0``, ``prev`` = its ``curr``, event clear
     - ``Uq`` with its own label bit, stored or pending, event clear
   * - Label difference 2 or more, or a new way
     - All zero
     - ``Uq = 0`` with the slot's label bit, event clear

A bucket slot of the next window therefore takes the pending slots of the
previous window into ``curr_pend``, the same as slots of its own window, and
the commit picks up their committed values together with their label bits.
Counter read and clear slots of a bucket policy take ``Uq`` as stored, with
the way's label bit.

The choice between the chains is made at stage 15 for each of the six slots
ahead, from the label compares and the slot's type, and registered with the
pair flags. At stage 16 the type only decides which registered flag gates
each writer's expression, so the select after the youngest writer and the
way has the same depth as for a sliding window.

Commit loop
-----------

At stage 20 each tier of a request slot:

#. takes ``curr`` and the event bit from the loop register when the slot one
   ahead holds its count, and otherwise from the value selected at stage 19;
#. takes headroom ``b`` when the slot one ahead is in its ``prev`` set and
   counted, and otherwise headroom ``a``;
#. allows when ``curr <= h``, or for a full set when the action is allow or
   mark.

The request is allowed when every enabled tier allows. A tier with a way then
adds the cost, saturating at ``2^24 - 1``, when the request is allowed or the
policy has ``count_denied`` set. A tier that denies on its own compare sets
the event bit and sends a record when the bit was clear. The new count,
event bit and increment go into the loop register for the next slot.

Bucket tiers
~~~~~~~~~~~~

A bucket tier carries its level ``U`` (35 bits, in units of 2^-10) in place
of ``curr``, with bit 35 set to bit 0 of the label of the slot or way that
wrote it. The hazard unit gives the level of a way one window behind in the
current chain, so the commit selects a bucket level exactly as it selects a
count. A label bit that differs from the slot's own marks a level in the
previous window's frame. ``ldn_interp`` therefore supplies the bound, the
drain and the cap for both label bits, the other one offset by
``limit * 2^10``, and the commit compares the level with all six in
parallel and picks the three of its label bit:

.. code-block:: text

   fits    = (c <= B) and U <= bound[b]
   drained = U <= drain[b]
   over    = U > cap[b]

With ``k = limit * 2^10`` when ``b`` differs from the slot's own label bit
and 0 otherwise, and ``restart``, ``full`` and ``floor`` the values
``D + min(c, B) * 2^10``, ``D + B * 2^10`` and ``D`` of the slot's own
window, the new level is:

.. list-table::
   :header-rows: 1

   * - Case
     - ``U'``
   * - Allowed, drained
     - ``restart``
   * - Allowed, not drained
     - ``U + c * 2^10 - k``
   * - Denied, ``count_denied``, drained
     - ``restart``
   * - Denied, ``count_denied``, not drained
     - ``full`` when over, and otherwise ``U + c * 2^10 - k``
   * - Denied, no ``count_denied``, drained, previous frame
     - ``floor``
   * - Denied, otherwise
     - ``U - k``

The two adds are made for both label bits beside the compares, from steps
``c - k / 2^10`` and ``-k / 2^10`` formed two stages earlier, so they touch
only the 25 integer bits. Both outcomes, allowed and denied, are selected
before the AND across the tiers arrives, and the AND picks one, as for a
sliding-window count. The event bit of a level from the previous frame is
cleared. The tier forwards ``U'`` with its own label bit and writes
``curr = U'[23:0]``, ``prev = U'[34:24]`` and ``epoch = label``. A counter
read of a bucket entry returns the two fields as stored.

Outputs
-------

.. list-table::
   :header-rows: 1

   * - Output
     - Stage
     - Content
   * - Way write
     - 21
     - Request with a way: key tag, policy, epoch = label, new ``curr``,
       rolled ``prev`` (for a bucket tier, the two parts of ``U'``), event
       bit, valid, the slot's expiry. Counter clear with a hit, scrub of an
       expired way: all zero.
   * - Retry lanes
     - 21
     - One ``rt_lane_t`` per tier, and ``late_ns`` and ``ts_eff`` of the
       slot.
   * - Decision
     - 27
     - As the interface specification gives it (section "Decision rules").
   * - Records
     - 27
     - ``slot`` for every slot. ``valid[t]`` when tier ``t`` denied on its own
       compare with its event bit clear.
   * - Statistics
     - 27
     - ``valid`` and ``op`` for every slot. For a request, ``update_en[t]``
       for each enabled tier with the request's verdict and the tier's full
       set. For a statistics slot, ``read_policy``.
   * - Counter result
     - 27
     - For a counter read or clear, per enabled tier: hit, way, bank, row,
       policy, the slot's label, and event bit, counts and epoch as stored
       before the clear. A tier that is not enabled returns all zero.

Retry lanes
~~~~~~~~~~~

At stage 21 the commit registers, for every tier, the fields from which the
retry unit computes the tier's wait (see *Retry unit*). They are the tier's
type, action, cost, limit, burst, window, elapsed time, rate and rate shift,
the new ``curr`` and the rolled ``prev`` or the new bucket level, and the
three full-set fields of the hazard unit. ``valid``, ``late_ns`` and
``ts_eff`` are common to the slot. The decision of
stage 27 leaves with ``retry`` zero, and the retry unit fills the field and
presents the beat at stage 39.

The full-set fields come from the hazard unit, which forms them beside the
way choice and presents them on ``ldn_hz_if`` at stage 17 with ``has_way``.
For each way it takes the expiry, policy and epoch from the way's youngest
writer among the six slots ahead, or else from the row, as the tag compare
does. ``free_dc`` is the smallest coarse distance to expiry,
``(expiry - now_coarse) mod 2^26``, over the four ways. ``own_same`` is set
when a live way holds the slot's policy with label difference 0, and
``own_next`` when one holds it with label difference 1. The fields matter
only when the set is full.

Interfaces inside the path
--------------------------

.. list-table:: ``ldn_hz_if`` (one per tier, stage 17)
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``has_way``, ``hit``, ``way``, ``bank``, ``row``
     - hazard to commit
     - Chosen way. ``bank`` and ``row`` are the scrubber's for a scrub slot.
   * - ``wr_en``, ``wr_clear``
     - hazard to commit
     - The slot writes a way, and whether it writes zero.
   * - ``fresh``, ``epoch``
     - hazard to commit
     - State taken as stored, and its epoch.
   * - ``curr_base``, ``curr_pend``, ``event_base``
     - hazard to commit
     - ``curr`` as a base and the slots ahead (bit ``i`` is slot ``i + 1``).
   * - ``prev_base``, ``prev_pend``
     - hazard to interp and commit
     - ``prev`` likewise.
   * - ``done_curr``, ``done_event``, ``done_prev``
     - commit to hazard
     - Committed values of the slot at stage 21. ``done_curr`` is a count or
       a bucket level, with the slot's label bit 0 as bit 35.
   * - ``free_dc``, ``own_same``, ``own_next``
     - hazard to commit
     - For a full set, the nearest expiry in coarse units and the live ways
       of the slot's policy (see `Retry lanes`_).

.. list-table:: ``ldn_ip_if`` (one per tier, stage 20)
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``head_a``, ``head_b``
     - interp to commit
     - Headroom without and with the slot one ahead.
   * - ``prev_a``, ``prev_b``
     - interp to commit
     - Saturated ``prev`` likewise.
   * - ``bkt_bound``, ``bkt_drain``, ``bkt_cap``
     - interp to commit
     - Bucket compare values for each label bit of the level's source,
       38-bit signed.
   * - ``bkt_restart``, ``bkt_full``, ``bkt_floor``, ``bkt_cost_fits``
     - interp to commit
     - Bucket levels in the slot's own window, and ``c <= B``.
   * - ``done_inc``
     - commit to interp
     - Increment of the slot at stage 21.

Timing
------

The estimate of the whole design, with its longer wires and less repair than
a unit synthesis, is what the stages are shaped for. Deep adder trees and
selects with a high fanout fail there first. The sum of stage 18 therefore
has five operands: ``(limit - c) * 2^32``, the three byte products of ``-base
* w`` and the term of the slot four ahead, which is cleared at stage 17 when
that slot does not count. Only the select of the slot three ahead remains at
the end of the stage.

With this structure the whole design meets the clock in the synthesis
estimate at both sizes. The figures are in *Loden-RL implementation*,
section *Results*.

Across the whole die the hazard units and the commit can be placed far
apart. Synthesis joins registers that hold equal values, and in the whole
design it joined the key registers of two hazard units with the commit's
copies of the same fields, which moved the start of the row compare of stage
15 to a register that the commit shares. It joined the pending bits of the
count chain with the commit's ``hz_q`` as well. The hazard unit's key and
chain registers carry the ``keep`` attribute to prevent this, so that only
the landing register reads the commit. For the same reason the exact drain
check of ``ldn_interp`` keeps its own copies of elapsed time and limit. When
synthesis joined them with the commit's ``limit_q``, that register drove 30
pins and the whole design at 65,536 entries missed the clock by 55 ps.

With the bucket policies, a synthesis of the unit alone (``make synth-unit
UNIT=ldn_ctr_path``) gives 117,306 cells, 34,596 of them registers, and meets
the clock in the layout estimate with 25 ps to spare. Its latest path is in
``ldn_interp`` (``ahead_cost_q`` to ``cost_prod_q``), and no path of the
commit is among the latest. Synthesized alone (``make synth-unit
UNIT=ldn_commit``, 59,826 cells), the commit meets the clock with 6 ps to
spare, and its latest path is the bucket loop, from ``forward_q`` through the
select of the level, the integer add of the cost and the final select to the
way write. Synthesis reports that a build for speed would leave about 570 ps
on that unit, so the loop is sized for area rather than limited by its
depth. The bucket policies and the two added stages cost the unit 28,097
cells and 9,195 registers, mostly in the fields carried to the refill
product and the record.

The exact drain was synthesized both ways. On the revision just before it,
the unit gave 136,157 cells and met the clock in the layout estimate with 8
ps to spare. With the exact drain it gives 150,197 cells, 40,830 of them
registers, and meets it with 17 ps to spare. Its latest path then runs from
the window register of ``ldn_interp``, which synthesis joined with the
commit's copy, into the commit's tier fields. ``ldn_interp`` synthesized
alone (``make synth-unit UNIT=ldn_interp``) grew from 19,152 to 24,184 cells
and from 3,115 to 3,929 registers, and its estimate went from 25 ps to 31
ps. A first form of stage 19, which formed the carry from the pick and the
fraction bits of ``Dc`` in front of the adds, missed the clock of the unit by
20 ps, so the carry is registered at stage 18.

A layout of the unit alone with the exact drain (``make pnr
UNIT=ldn_ctr_path``, 150,653 cells, estimate 18 ps) routes without
violations, and the routed netlist is proved equal to the RTL. Its worst
slacks at the two corners are:

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup
     - Hold
   * - WC
     - +119.6 ps
     - +32.7 ps
   * - BC
     - +430.1 ps
     - +9.8 ps

The landing register and the key and chain registers that are kept apart
add 2,938 registers and 6,714 cells to the unit. The worst setup path at WC
is the rounding of the headroom candidates in ``ldn_interp`` (``acc_q`` to
``head_b_q``).

Verification
------------

The unit testbench in ``dv/ctr_path`` drives ``ldn_fe_if`` directly, models
each tier's banks with the read and write timing of ``ldn_ctr_bank``, and
checks every way write, decision, record, statistics update and counter
result against a sequential model written from the interface specification.
The test runs with three tiers (``ldn_ctr_path``), with one tier
(``ldn_ctr_path_1tier``), and with three ``ldn_ctr_bank`` instances of 8,192
entries in place of the bank model (``ldn_ctr_path_bank``). The last one leaves
out the cases that load the table directly or place the scrubber, replaces
scrub slots by statistics slots, and holds the slot stream while a bank
raises its hold.

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
   * - Hot key
     - One key at full rate across many window boundaries, three tiers.
   * - Straddle
     - One to six previous-window slots in flight, gaps of 0 to 7 cycles,
       weights near 0.37 with the limit at the exact bound, so that rounding
       each term up would deny; and a saturated previous count.
   * - One row
     - Six keys in one row, three overflow actions (R1).
   * - Stale way taken
     - A key's stale way taken by another key of the same policy, and an
       expired way taken by another policy (R2).
   * - Set full
     - Four live keys and each overflow action, one tier full while another
       allows.
   * - Limits
     - Cost above the limit with and without ``count_denied``, current and
       previous counts at saturation.
   * - ``count_denied``
     - Tiers that count denied calls next to tiers that do not.
   * - Records
     - A hot key crossing its limit sends one record per tier; a cost above
       the limit alternating with a second key in its row sends one (R4).
   * - Scrub
     - Expired, live and invalid ways, and scrubs next to requests in flight
       on the same way.
   * - Scrub ahead
     - Ways 1 to 5 labels ahead of their policy's label in the window of
       ``now`` and a way of the current label are kept. Ways 2, 3, 4, 5 and
       2^19 labels behind are cleared, and a way 3 behind whose expiry is
       still to come is kept. The scrub slots carry the policy's label. A
       request then finds the way four ahead with its count, once the
       policy's label has moved on by four.
   * - Counter
     - Reads and clears between requests of the same key.
   * - Own way expired ahead
     - A key's way written one to seven slots ahead expires under the key's
       next slot after a step of five windows, as does the way below it. The
       key takes the lower way, and a counter read and clear between them
       find no way. This case also runs on the real banks.
   * - Own way expired
     - A key's expired way above a way that is empty, free to the key's
       policy only (three labels back, expiry still to come) or expired
       under another policy. The key takes the lower way, its old way is
       left as it was, and a key of another policy then takes the old way.
   * - Bucket way expired
     - The same with token-bucket and GCRA tiers, a burst spent in the new
       way, the next window from the row and from a slot ahead, and a step
       of five windows behind a write of the same key.
   * - Counter on an expired way
     - Reads and clears of an expired way return ``hit`` clear and write
       nothing, and the way is left as it was.
   * - Scrub between runs
     - One stream run twice from the same table, once with scrubs of the
       expired way ahead of it and between its slots. Every way write,
       decision and counter result of the two runs is equal, and each
       matches the model.
   * - Reset
     - Reset in mid-traffic, a slot in the first cycle after it.
   * - Accuracy
     - The error budget above.
   * - Random
     - 50,000 slots of every kind on a few crowded rows, random table image,
       window jumps and restarts.

Bound checkers assert, in both simulators, that every slot writes exactly
once per tier at stage 21, that decisions leave in slot order and every slot
leaves after 15 cycles, that at most one way of a row matches a key, that an
expired way never matches and is free, that a hit takes its way and a miss
the lowest free one, that a scrub clears only a way whose expiry has passed,
that every pending slot writes a way, and that the forwarded count equals the
youngest committed value of the way. For a bucket tier they assert that the new level is below
``(limit + B) * 2^10`` and carries the slot's label bit, that a tier allows
only when ``c <= B``, that the level follows the add, restart and keep rules
above with the offset formed from the label bits in the checker, that a level
from the previous frame brings no event bit, and that the way write holds
both parts of the level.

The counter path model holds the bucket rules of the interface
specification, and the bucket case above runs token-bucket and GCRA tiers
through the whole path. The other cases of the counter path tests use
sliding-window policies. The bucket commit test (``ldn_commit_bucket``)
drives ``ldn_commit`` with one token-bucket tier and with hazard and
interpolation values worked out by hand, and checks the way written and the
decision of each case:

.. list-table::
   :header-rows: 1

   * - Case
     - What it covers
   * - Allowed
     - Level raised by the cost, level above the soft mark, refill time.
   * - Drained
     - Restart at ``D + c``.
   * - Denied cap
     - ``count_denied`` with the level over the cap, set to ``D + B``,
       and a record.
   * - Cost above burst
     - ``c > B`` on a drained bucket with ``count_denied``, restart at
       ``D + B``.
   * - Denied kept
     - Level kept, event bit already set, refill time rounded up.
   * - Previous floor
     - Drained level from the previous window's row, denied, set to ``D``;
       the old event bit is dropped, a record goes out and the refill time
       stops at zero.
   * - Previous forward
     - A slot at the end of its window and the same key in the next window
       one cycle behind, forwarded through the loop register:
       ``101 + 1 - 100``.
   * - Counter read
     - Both fields of a stored level returned as stored.
