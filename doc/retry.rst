Retry unit
==========

``ldn_retry`` fills the 16-bit ``retry`` field of the decision beat. It takes
the lane fields that the commit registers for every slot at ``STAGE_LANE``
(21) on ``ldn_rt_if``, runs one lane per tier, joins the tiers by the longest
wait, adds the slot's late time and encodes the sum. It also encodes the room
left after the request's timestamp and gives no time when the code of the sum
is above it. Beside that it delays the
commit's beat, which arrives at ``STAGE_DECISION`` (27) with a zero field, and
registers it with the field at ``STAGE_BEAT`` (39), so ``DECISION_LATENCY`` is
40 for every request and type. Nothing feeds back, and nothing stalls.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldn_retry``
     - One lane per tier, join, late time, verdict delay, beat register.
   * - ``ldn_retry_lane``
     - One tier's wait and no-time flag.
   * - ``ldn_retry_recip``
     - Reciprocal of the sliding window divisor.
   * - ``ldn_retry_seed_table``
     - The reciprocal's seed table, generated.
   * - ``ldn_retry_encode``
     - The field's code of a wait, rounded up, or of the room, rounded down.
   * - ``ldn_retry_pkg``
     - Widths shared by the modules (``WAIT_W``, ``RECIPROCAL_W``).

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
   * - ``rt``
     - ``ldn_rt_if.retry``
     - ``valid``, ``late_ns``, ``ts_eff`` and ``lane[t]`` of each slot at
       stage 21. A lane takes part when ``valid`` and its ``active`` are set.
   * - ``verdict``
     - ``ldn_dec_if.sink``
     - The commit's beat at stage 27, ``retry`` zero.
   * - ``dec``
     - ``ldn_dec_if.source``
     - The same beat at stage 39 with ``retry`` filled.

The parameter is ``NUM_TIERS`` (1 to 3). Lanes above ``NUM_TIERS`` are not
read. The valid flags of the lanes and of the beat are reset. The data
registers are not, so a slot in flight at a reset is lost and the first slot
after the reset leaves complete.

The field
---------

``retry`` is 0 when the verdict is allow or mark. On a deny it is
``16'hFFFF`` when any enabled tier has no time or when the code passes the
end of time (below), and otherwise the code of ``late_ns`` plus the longest
tier wait. A tier has no time when its cost is above its limit (sliding
window) or above its burst (token bucket and GCRA), whether it has a way or a
full set and under every action.

A wait ``v`` below 2,048 ns is its own code. Above it, with ``L`` the index of
the leading one of ``v``, the exponent is ``L - 9`` and the mantissa is ``v``
shifted right by ``L - 10`` and rounded up. A mantissa that rounds up to 2,048
moves the exponent up by one and leaves a zero fraction. The code is the
exponent over the ten fraction bits, so ``exp = 0`` decodes to ``frac`` ns and
every other exponent to ``(1024 + frac) x 2^(exp - 1)`` ns. The decoded time is
never below ``v`` and stays below ``v (1 + 2^-10)``.

.. list-table::
   :header-rows: 1

   * - Wait (ns)
     - Code
     - Decodes to (ns)
   * - 1,023
     - ``0x03FF``
     - 1,023
   * - 2,047
     - ``0x07FF``
     - 2,047
   * - 2,049
     - ``0x0801``
     - 2,050
   * - 4,095
     - ``0x0C00``
     - 4,096
   * - 1,000,000
     - ``0x2BA2``
     - 1,000,448

The sum fits 65 bits, so the exponent reaches 56 at most and the all-ones code
is left to no time. ``ldn_retry_encode`` stops elaboration if it is given a
width at which that would no longer hold.

A request whose ``ts`` plus the decoded field would pass 2^64 - 1 could never
be presented, so it gets no time as well. The decoded field can reach 2^64,
which 64 bits cannot hold, so the unit compares codes instead. At stage 22 it
forms the room ``2^64 - 1 - ts`` as ``~ts_eff + late_ns``, which never wraps
because ``late_ns`` is at most ``ts_eff``. A second ``ldn_retry_encode``
encodes the room rounded down, which gives the largest code that decodes to
at most the room. The code of the sum, rounded up, gives no time when it is
above the room's code. Decoding is monotonic, so this holds exactly when
``ts`` plus the decoded field passes 2^64 - 1. The room's code is carried to
the beat stage, where the 16-bit compare sits beside the round-up and away
from the critical paths.

The encoder counts leading zeros in groups of eight bits, takes the highest
group that holds a one, and registers the count with the value. The shift,
the rounding and the compare with the room follow in the beat stage, which
has the most slack of the unit.

Tier lanes
----------

Each lane reports 0 for a tier that is not active, and for a full set whose
action is allow or mark. The other cases are given below, with ``W`` the
window, ``e`` the elapsed time, ``c`` the cost and ``h = limit - c - curr'``.

.. list-table::
   :header-rows: 1

   * - Case
     - Wait
   * - Sliding window, ``h >= prev``
     - 0
   * - Sliding window, ``0 <= h < prev``
     - ``max(0, min(W, lane(W, prev, prev - h)) - e)``
   * - Sliding window, ``h < 0``
     - ``W - e + min(W, lane(W, curr', curr' - (limit - c)))``
   * - Bucket
     - ``max(0, min(e_b, 2W) - e)``
   * - Full set, action deny
     - ``min(dc x 2^20 - ts_fine, W - e, 2W - e)``, with ``ts_fine`` the
       low 20 bits of ``ts_eff``

``lane(W, d, a)`` is ``ceil(W x (32a + 1) x Y / 2^(62 - lz))``, with ``Y`` and
``lz`` from the reciprocal of ``d``. For a bucket, ``Nq = Uq' + (c - B) x 2^10``,
and ``e_b`` is 0 when ``Nq <= 0`` and ``ceil(Nq x T / 2^rate_shift)`` otherwise.
The policy stores ``rate_shift`` as ``z + 10``, the shift of a level in
2^-10 units, so the lane shifts by the stored value as the reset time does. In
a full set ``W - e`` counts only when ``own_next`` is set and ``2W - e`` only
when ``own_same`` is set. The lane takes ``free_dc`` without a clamp, because
every live way gives at least 1, which ``ldn_hazard_checker`` asserts
(``a_full_expiry_live``).

The two divisors of a sliding window, ``prev`` and ``curr'``, both enter the
reciprocal at stage 22, because the sign of ``h`` that chooses between them
takes a stage of its own. ``W x (32a + 1)`` is formed in the two stages
before ``Y`` is out, so only the numerator ``a`` waits for the reciprocal. The products are taken in registered parts: 14 x 15 for
``W x (32a + 1)``, 12 x 12 for the product with ``Y``, and 12 x 11 for the
bucket's ``Nq x T``. The sum of each product carries the round-up mask of its
shift, so the shift rounds up. Bits of a shifted result above the range of
``W`` or ``2W`` are kept as one flag, so the minimum with ``W`` or ``2W``
holds for every input.

The last two stages of a sliding lane keep the compare apart from the add.
At stage 34 the lane is compared with ``W`` and with ``e``, and the unit
registers ``min(W, lane)``, whether it is above ``e``, and the addend, which
is ``W - e`` into the next window and ``~e`` within this one. ``W - e`` is
taken a stage earlier, so that stage 34 holds no subtraction. At stage 35 one
43-bit add of the two, with a carry in of 1 within the window, gives the
wait, or 0 when the lane is not above ``e``. The delay lines carry ``W`` and
``e`` alone. The full set takes ``W - e`` and ``2W - e`` at stage 23, and the
bucket forms ``2W - e`` where it needs it.

The bucket lane forms ``Nq x T`` with its own multiplier rather than from the
commit's ``Uq' x T``, which gives the reset time. The reuse would still need
``(B - c) x T``, whose first operand is only the 10 fraction bits narrower than
``Uq'``, and the commit's product would have to travel to the lane at its full
width, so it would save less than a third of one multiplier per tier.

Reciprocal
----------

``ldn_retry_recip`` normalizes the divisor, ``dn = d x 2^lz`` with ``lz`` its
leading-zero count in 24 bits, and looks up the seed
``y0 = floor(2^19 / (2i + 513))``, where ``i`` is the eight bits of ``dn``
below its leading one. Two Newton steps follow:

* ``y1 = floor(y0 x (2^34 - dn x y0) / 2^23)``
* ``Y = floor(y1 x (2^44 - dn x y1) / 2^29)``

The steps are computed in the form ``y0 x 2^33 + y0 x (2^33 - dn x y0)`` and
``y1 x 2^43 + y1 x (2^43 - dn x y1)``, which gives the same integers with
smaller products. The errors ``2^33 - dn x y0`` and ``2^43 - dn x y1`` are
held in 26 signed and 27 unsigned bits. Both widths hold over every
normalized divisor, which the reciprocal testbench checks with the result.

The seed table is the module ``ldn_retry_seed_table``, which holds only the
256 constants as a ``unique case``. ``dv/scripts/reciprocal_seeds.py`` writes
it, and with ``--check`` the script reports whether the file in the
repository still matches. Do not edit the table by hand.

The module takes two divisors and a ``pick`` input two cycles after them.
Both are normalized and looked up, and the picked one goes on through the
Newton steps. ``Y`` and ``lz`` come out nine cycles after the divisors.

Over every ``dn`` from 2^23 to 2^24 - 1, ``Y x dn`` is at most 2^57 and above
``2^57 - 2^25``, and ``Y`` stays below 2^34. The closest ``Y x dn`` comes to
2^57 is 8 below it.

Stage plan
----------

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
   * - 21
     - Lane fields, ``late_ns`` and ``ts_eff`` (in the commit).
   * - 22
     - Lane fields again, both divisors normalized, the room.
   * - 23
     - ``h`` and both numerators, ``Nq``, ``W``, ``e``, ``W - e``, ``2W - e``,
       ``dc x 2^20 - ts_fine``, kind of wait, no time. Both seeds. Leading
       zeros of the room.
   * - 24
     - Numerator ``a``, full set wait, parts of ``Nq x T``. The picked
       divisor's parts of ``dn x y0``. The room's code.
   * - 25
     - Rows of ``Nq x T``, the first error.
   * - 26
     - Sum of ``Nq x T``, ``y1``.
   * - 27
     - ``e_b`` and its overflow flag, parts of ``dn x y1``.
   * - 28
     - Bucket or full set wait, the second error.
   * - 29
     - Parts of ``W x (32a + 1)``, parts of ``y1`` times the second error.
   * - 30
     - ``W x (32a + 1)``, ``Y``.
   * - 31
     - Parts of ``W x (32a + 1) x Y``.
   * - 32
     - Rows of the product, round-up mask.
   * - 33
     - Sum of the product, shift ``62 - lz``, ``W - e``.
   * - 34
     - ``min(W, lane)``, whether it is above ``e``, the addend.
   * - 35
     - Tier wait and no-time flag.
   * - 36
     - Longest wait, any no time.
   * - 37
     - ``late_ns`` plus the longest wait.
   * - 38
     - Leading zeros of the sum, and the sum.
   * - 39
     - Beat with ``retry``.

The verdict beat goes through eleven registers from stage 28 to 38, without
its ``retry`` bits, which the commit leaves zero, and is registered with the
field at 39. ``ldn_retry`` stops elaboration unless the
lanes (14 stages), the join, the sum and the encoder (one stage each) end at
``STAGE_BEAT``. Each submodule checks its own depth against the latency that
``ldn_retry`` gives it.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``ldn_retry_recip``
     - Every ``dn`` from 2^23 to 2^24 - 1, every ``2^k - 1``, ``2^k`` and
       ``2^k + 1``, 1 to 3, and 200,000 random divisors of every size, each
       on a random side of the pick. ``Y`` and ``lz`` equal the definition,
       both Newton factors are positive, ``2^57 - 2^25 < Y x dn <= 2^57`` and
       ``Y <= 2^34``.
   * - ``ldn_retry``
     - Random and edge lanes on three tiers and random verdict beats, one
       slot a cycle, with a reset in mid-traffic. The beat must equal the
       verdict with the field of the reference, and each lane's wait and flag
       must equal the reference. The reference builds each wait from the
       lane's inputs with the model's lane, drain and encoder functions.
       Each sliding wait must let the counter path's own compare allow and
       stay within ``ceil(W (a + 1/32) / d)``. Each bucket wait must let the
       exact drain reach ``Nq`` and stay within the real-valued time for
       ``Nq + 1/32``. The decoded field must lie in ``[v, v (1 + 2^-10))``.
       The timestamps reach the top of their range, and directed slots put
       ``ts`` plus the decoded field exactly at 2^64 - 1 and one past it,
       some with a late time alone and 2,000 with lanes that give the wait.
       The bench compares the codes with the model's rounded-down encoding
       of the room, and checks on the decoded values that a field with a
       time fits and that every other field would not.

You run them with ``make test-verilator-ldn_retry_recip``,
``make test-sim-ldn_retry_recip``, ``make test-verilator-ldn_retry`` and
``make test-sim-ldn_retry``. The reciprocal test takes about 30 s under
Verilator, and the unit test builds in about 90 s with two jobs.

``dv/formal/ldn_retry_recip.sby`` proves ``Y x dn <= 2^57`` and ``lz = 0`` for
every normalized divisor of the first seed interval (``i = 0``) and of the
last (``i = 255``), each 2^15 divisors, by a check of depth 10 that covers the
nine stages. Over the whole range the solver does not finish, so the full
range rests on the testbench. ``make formal`` runs it with the other proofs,
and ``make formal-ldn_retry_recip`` runs it alone.

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``ldn_retry_recip``, seed 1, both simulators
     - 8,588,684 divisors, 42,943,421 checks passed. ``Y x dn`` comes
       within 8 of 2^57.
   * - ``ldn_retry``, seeds 1 to 3, both simulators
     - 33,160 slots and about 263,000 checks a seed passed, with about
       60,000 promise checks. About 6,900 denials a seed pass the end of
       the timestamp range.
   * - Proof, first and last seed intervals
     - Pass, in 166 s for both on the present revision. The same check fails
       at once when the last Newton shift is cut by one.
   * - ``make formal-ldn_retry_beat``
     - Pass at depth 16, both covers reached at step 14.
   * - Mutants M041 to M046 (``dv/mutants/run.sh``)
     - Five killed, M042 proved equivalent.
   * - ``make pnr UNIT=ldn_retry UNIT_PARAMS='NUM_TIERS=3'``
     - 79,265 cells, 16,709 registers, 12,009 um2. The synthesis estimate
       meets 575 MHz with 13 ps to spare. The layout routes every net with no
       router violation, with worst setup 109.2 ps (WC) and worst hold
       11.4 ps (BC), and the routed netlist is proved equivalent to the RTL.
   * - ``make pnr UNIT=ldn_ctr_path``
     - 232,988 cells at the full synthesis effort, estimate 1 ps. Worst setup
       105.5 ps (WC), worst hold 11.1 ps (BC), no router violation, and the
       routed netlist is proved equivalent to the RTL.
