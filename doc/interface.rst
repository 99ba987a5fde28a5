Loden-RL interface specification
================================

Loden-RL takes one API call per clock on a 320-bit AXI4-Stream, decides it
against up to three sliding-window quotas (key, tenant and route tiers), and
returns one 128-bit decision per call in request order after a fixed number of
cycles. Software configures it through a 32-bit AXI4-Lite port, and the block
writes exhaustion records to a ring in host memory through a 128-bit AXI4
manager. This page gives everything that is visible at the ports and in the
registers, and is the reference that the testbench model is written from.

Ports
-----

Every port is synchronous to ``clk``. ``rst_n`` is an active-low synchronous
reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 575 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_req_tvalid``, ``s_req_tready``
     - in, out
     - 1
     - Request stream handshake.
   * - ``s_req_tdata``
     - in
     - 320
     - Request beat.
   * - ``m_dec_tvalid``, ``m_dec_tready``
     - out, in
     - 1
     - Decision stream handshake.
   * - ``m_dec_tdata``
     - out
     - 128
     - Decision beat.
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 16-bit address, 32-bit data
     - AXI4-Lite subordinate. ``awprot`` and ``arprot`` are ignored.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 48-bit address, 128-bit data
     - AXI4 write manager (``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awcache``, ``awprot``, ``awid``, ``wdata``, ``wstrb``, ``wlast``,
       ``bresp``, ``bid``). There are no read channels.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits.

The streams carry TVALID, TREADY and TDATA only.

Build options
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Effect
   * - ``NUM_TIERS`` parameter
     - 3
     - Number of tiers, 1 to 3. Tier fields of absent tiers read as zero and
       their enables are ignored.
   * - ``CTR_ENTRIES`` parameter
     - 65,536
     - Counter entries of each tier, a power of two from 8,192 to 262,144.
   * - ``LDN_NO_EVENT`` define
     - absent
     - Leaves out the event engine. The ``m_axi`` outputs are held idle
       (``awvalid`` and ``wvalid`` low, ``bready`` high) and the event
       register window answers DECERR.
   * - ``LDN_NO_STATS`` define
     - absent
     - Leaves out the statistics. The statistics window answers DECERR.

Request beat
------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 127:0
     - ``digest``
     - API-key digest.
   * - 147:128
     - ``tenant``
     - Tenant.
   * - 163:148
     - ``route``
     - Route.
   * - 167:164
     - ``method``
     - Method.
   * - 183:168
     - ``cost``
     - Cost of the call, used when the profile counts cost.
   * - 247:184
     - ``ts``
     - Timestamp in nanoseconds from the NIC's PTP clock.
   * - 279:248
     - ``tag``
     - Request tag, returned in the decision.
   * - 319:280
     - reserved
     - Ignored.

Decision beat
-------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``tag``
     - Request tag.
   * - 33:32
     - ``verdict``
     - 0 allow, 1 mark, 2 deny.
   * - 35:34
     - ``tier``
     - Reported tier (see `Remaining quota and reset time`_), 3 when no tier
       is reported.
   * - 36
     - ``table_full``
     - At least one enabled tier found its set full.
   * - 37
     - ``late``
     - The timestamp was below ``now`` and was counted at ``now``.
   * - 39:38
     - reserved
     - Zero.
   * - 63:40
     - ``remaining``
     - Smallest remaining quota over the enabled tiers that hold an entry.
   * - 111:64
     - ``reset_ns``
     - Nanoseconds until the reported tier's window ends, or for a bucket
       policy with an entry until its bucket is full.
   * - 127:112
     - ``retry``
     - Wait after ``ts`` until a denied request would be allowed (see
       `Retry-after`_), 0 when allowed or marked.

Flow control and latency
------------------------

A request is accepted in a cycle in which ``s_req_tvalid`` and
``s_req_tready`` are both high. Its decision is presented on ``m_dec`` exactly
``DECISION_LATENCY`` cycles later (40 cycles) when the decision queue is
empty, which holds whenever ``m_dec_tready`` has been high. A queued decision
is presented in the cycle after the decision before it is taken. The latency
is the same for every request and every policy type. Decisions leave in
acceptance order. Nothing behind the handshake waits, so every stall is a
cycle with ``s_req_tready`` low. The decision queue holds 64 decisions, and
the block holds ``s_req_tready`` low while the decisions in flight and queued
would not fit.

Stage ``k`` of a request accepted in cycle ``a`` is cycle ``a + k``:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0 to 12
     - Handshake, ``ts_eff``, classification, tier keys, policy lookup,
       labels and elapsed time.
   * - 12 to 19
     - Counter row read, tag compare, weight and products of the estimate.
   * - 13 to 20
     - Exact drain compare of bucket tiers.
   * - 20
     - Commit of every tier (``STAGE_COMMIT``).
   * - 21 to 27
     - Way write, remaining quota, reset time and verdict. Exhaustion
       records, statistics updates and counter results leave the counter
       path at stage 27 (``STAGE_DECISION``).
   * - 21 to 38
     - Retry lanes of every tier, their join and the encoding of ``retry``.
   * - 39
     - Decision beat with ``retry`` into the decision queue (``STAGE_BEAT``).

Exhaustion records, statistics updates and counter results keep their
timing relative to acceptance, so they leave the counter path 12 cycles
ahead of the decision beat of the same slot.

``s_req_tready`` is a register ANDed only with the request port's open
register (see `Reset and initialization`_). The register is decided one cycle
ahead from the holds below. No path runs from any input port to an output
port.

The request port has no skid buffer, because a taken beat would wait in it
behind the handshake while the decision latency counts from the handshake.
The registered term is decided a cycle ahead with margins that cover the slots
in flight, so no beat needs one.

.. list-table::
   :header-rows: 1

   * - Hold
     - When
   * - Reset and initialization
     - From reset until the initialization pass has cleared every table
       (``STATUS.init_done`` high).
   * - Disabled
     - ``CTRL.enable`` is low.
   * - Decision credits
     - The decision queue could not take one more decision.
   * - Write-back space
     - A tier's write-back pool has no entry left to reserve.
   * - Statistics space
     - A statistics merge buffer has no entry left to reserve.
   * - Record space
     - A tier's record queue has no record left to reserve.
   * - Stolen slot
     - A control request, a classification write, a policy read or write,
       or a forced scrub takes the cycle.
   * - Table access
     - From a classification write's or a policy read's or write's stolen
       slot until its register response is presented.
   * - Time gate
     - From the cycle after a gate beat until its sweeper pass has ended,
       4,120 cycles (see `Time gate`_).

With random keys, with a single hot key, and with random policies none of
these holds occurs in steady traffic with timestamps that advance no faster
than real time, apart from the stolen slot of a forced scrub, one cycle in
131,072. Distinct keys aimed at one bank of a tier are held to about one
request every second cycle once they return to their own ways, whether or not
the keys of the other tiers share a bank. New keys on the key tier alone run
at about 0.74 requests per cycle.

Time gate
~~~~~~~~~

A beat whose timestamp is at or above ``T_done + 1,000,000`` (1 ms) is a
gate beat. ``T_done`` is the reference time of the last sweeper pass that has
ended (see `Time`_), and it is zero after reset. The compare is made on the
accepted beat after the handshake, so a gate beat is accepted like any other
beat and its decision comes after the usual latency.

When a gate beat is accepted in cycle ``a``, ``s_req_tready`` is low and no
stolen slot is taken in cycles ``a + 1`` to ``a + 4,120``. In that time the
sweeper runs one pass with ``T`` equal to the gate beat's ``ts_eff``, and
``T_done`` becomes that time when the pass ends. The 4,120 cycles are a quiet
wait of 14 cycles, in which the gate beat reads its policies, the pass of
4,096 cycles, and 10 cycles in which the last row is written and ``T_done``
is published. From cycle ``a + 4,121`` on, the other holds alone decide
``s_req_tready`` and the stolen slots. ``STATUS`` bit 1 is high from a few
cycles after the gate beat until its pass ends.

A gate beat is decided with the windows that its pass will write (see
`Restart rule`_), so its decision does not depend on the pass.

The gate fires at the first beat that comes 1 ms or more after the last pass,
so after every pause in the timestamps of 1 ms or more, also one that spans a
disable. In steady traffic ``T_done`` trails ``now`` by at most two passes,
about 8,200 cycles (14.3 us). The gate therefore also fires without a pause
when the timestamps advance by more than 1 ms in about 8,200 cycles, which is
about 70 times faster than real time. A replay at that rate or faster is held
for 4,120 cycles once every ``1 ms / d`` beats, with ``d`` the step between
timestamps. With a beat in every cycle and ``d`` of 1 us, one beat in about
1,000 is a gate beat and the throughput falls to about 0.2 requests per
cycle. The throughput targets are stated for timestamps that advance no
faster than real time, where the gate never fires in steady traffic.

A gate beat is accepted only while the block is enabled, as every beat is.
Once it is accepted, its pass always runs to its end and its decision is
presented as usual, also when ``CTRL.enable`` falls in the same cycle or
during the hold. Control requests and table commands that wait on the hold
are served after it whether or not the block is enabled. Beats wait for the
block to be enabled again.

Time
----

``now`` is the largest timestamp accepted since reset, and is zero after
reset. A request's effective time is ``ts_eff = max(ts, now)`` with ``now``
taken before the request, so a late timestamp is counted at ``now`` and
flagged ``late``. Control requests use ``now`` as their time.

A policy's windows run back to back. A policy holds a label ``A``, the start
``S`` of window ``A`` and its length ``W``, and window ``A + k`` starts at
``S + kW``. After reset every policy has ``A = 0`` and ``S = 0``. Labels are
20-bit sequence numbers that wrap.

Restart rule
~~~~~~~~~~~~

Before a request with effective time ``t`` is decided, let ``n`` be the
window of each policy that contains ``now`` (taken before the request), with
start ``S_n`` and label ``A_n``. If ``t >= S_n + 4W``, the policy restarts:
``S`` becomes ``t`` and ``A`` becomes ``A_n + 3``. Otherwise the windows
continue. The rule depends on the request stream alone. A request's label is
the window that contains ``t``, ``elapsed = t - start`` of that window, and
``0 <= elapsed < W``.

A restart or an advance of more than one window can happen only on a gate
beat, because ``now`` stays below ``T_done + 1 ms`` and every policy's
``S + W`` is above ``T_done``. The gate beat is decided with the windows that
this rule gives, and its sweeper pass writes the same windows for every
policy, so the requests after it see them.

A policy write that changes ``W`` restarts that policy at ``now``: ``S``
becomes ``now`` and ``A`` becomes ``A_n + 3``. So does a write that changes
the type, or that writes a bucket type and changes ``limit`` or ``B``. Any
other write keeps the windows and the counts.

Keys and hashing
----------------

The hash ``H`` works on 64-bit words with a 128-bit seed. With ``rotl`` a
left rotation of a 64-bit word:

.. code-block:: text

   f(x)      = (rotl(x, 1) & rotl(x, 8)) ^ rotl(x, 2) ^ rotl(x, 19) ^ rotl(x, 41)
   C[0..3]   = 9E3779B97F4A7C15, BF58476D1CE4E5B9,
               94D049BB133111EB, D6E8FEB86659FD93   (hexadecimal)

   H(seed, w[0..n-1]):
     L = seed[63:0]
     R = seed[127:64]
     for i in 0 .. n-1:
       L = L ^ w[i]
       for j in 0 .. 3:
         (L, R) = (R ^ f(L) ^ C[j], L)
     return L ^ R

A tier key is built from the request fields and one of 16 templates. A
template is a 168-bit mask over ``k = {method, route, tenant, digest}``
(``digest`` in bits 127:0, ``tenant`` 147:128, ``route`` 163:148, ``method``
167:164). With ``m`` the template chosen by the profile for that tier,
``k' = k & m`` and the words are ``w[0] = k'[63:0]``, ``w[1] = k'[127:64]``
and ``w[2] = k'[167:128]`` zero-extended. The tier hash is
``h = H(tier seed, w[0], w[1], w[2])``, and it gives:

.. list-table::
   :header-rows: 1

   * - Bits of ``h``
     - Use
   * - 2:0
     - Bank.
   * - ``3 + log2(CTR_ENTRIES / 32) - 1`` : 3
     - Row within the bank.
   * - 63:16
     - 48-bit key tag.

The classification key is ``{method, route, tenant}`` (40 bits) as one
zero-extended word, ``h = H(classification seed, key)``, bucket 0 is
``h[11:0]`` and bucket 1 is ``h[43:32]``. After reset every seed and template
is zero.

Classification
--------------

The classification table maps ``{tenant, route, method}`` to a profile. It
has two ways of 4,096 entries, bucket 0 indexing way 0 and bucket 1 way 1,
an eight-entry stash, a wildcard table (TCAM) of 256 entries and a default
entry. Software places exact-match entries (it knows the hash and the seeds),
so a key must not be placed twice in the ways and the stash.

A TCAM entry holds a 40-bit value and a 40-bit care mask, both laid out as
the key ``{method, route, tenant}`` (tenant in bits 19:0, route in 35:20,
method in 39:36), a valid bit and a profile. A key matches a valid entry when
``(key XOR value) AND mask`` is zero: a mask bit of zero makes that key bit a
don't-care, and a mask of all zeros matches every key. Value bits under a
zero mask bit are stored and read back as written and take no part in the
match.

A lookup returns the profile of the first of these that exists:

#. a valid entry of way 0, way 1 or stash slots 0 to 7 (in that order) whose
   key equals the request's key;
#. the valid TCAM entry of lowest index that matches the key;
#. the default entry.

So an exact match hides every TCAM entry, a TCAM entry hides the default
entry, the lowest matching index wins among overlapping TCAM entries, and an
invalid TCAM entry is ignored whatever its value and mask.

.. list-table:: Profile
   :header-rows: 1

   * - Field
     - Description
   * - ``tier_en[t]``
     - Tier ``t`` takes part in the decision.
   * - ``policy[t]``
     - Policy index of tier ``t``, 0 to 4,095.
   * - ``template[t]``
     - Key template of tier ``t``, 0 to 15.
   * - ``cost_per_call``
     - 1 counts one per call, 0 counts the request's ``cost``.

After reset every entry is invalid and the default entry is all zero, so
every request is allowed by no tier (verdict allow, tier 3, remaining
16,777,215). Reset clears the valid bit of every TCAM entry, and the
initialization pass writes every field of every TCAM entry to zero, so after
``STATUS.init_done`` an entry reads back all zero.

Policies
--------

.. list-table:: Policy fields
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``limit``
     - 24
     - Quota per window.
   * - ``soft_mark``
     - 24
     - Estimate above which an allowed call is marked.
   * - ``window``
     - 42
     - ``W`` in nanoseconds, 1,000,000 to 3,600,000,000,000.
   * - ``action``
     - 2
     - Overflow action on a full set: 0 allow, 1 mark, 2 deny (3 acts as
       deny).
   * - ``count_denied``
     - 1
     - Denied calls are counted too.
   * - ``type``
     - 2
     - 0 sliding window, 1 token bucket, 2 GCRA, 3 reserved.
   * - ``burst``
     - 24
     - ``B`` of a bucket policy, 1 to ``limit``. A sliding window keeps any
       value and does not use it.

After reset every policy has limit 0, soft mark 0, ``W`` = 1,000,000, action
allow, ``count_denied`` 0, type sliding window, ``burst`` 0, ``A = 0`` and ``S = 0``.

The estimate
------------

For a policy of window ``W``, let ``p = floor(log2(W))``,
``s = 41 - p`` and the reciprocal ``R = floor((2^(p+32) - 1) / W)``, so
``2^31 <= R < 2^32``. For a request with ``elapsed``:

.. code-block:: text

   q      = floor(((elapsed << s) * R) / 2^41)     (32-bit fraction of elapsed/W)
   w      = 2^32 - q                               (weight in units of 2^-32)
   pw     = prev * w                               (exact, units of 2^-32)
   pw_int = ceil(pw / 2^32)
   est    = curr + ceil(pw / 2^24) / 256           (the estimate, 8 fraction bits)

``est`` is never below ``curr + prev * (1 - elapsed / W)`` and exceeds it by
less than 1/64 for every ``W`` from 1 ms to 3,600 s and counts up to
2^24 - 1.

Bucket policies
---------------

A policy of type token bucket or GCRA limits a key to a burst of ``B`` calls
that refills at ``limit`` per ``W``. The policy keeps its windows, labels and
anchor as a sliding window does, and its counter entry holds one value ``U``
instead of the two counts. ``U`` is the amount admitted since the start of
the entry's window, held in units of 2^-10 (25 integer and 10 fraction bits)
across the entry's two count fields: ``curr`` holds bits 23:0 and ``prev``
bits 34:24 of the 35-bit value ``Uq = U x 2^10``, and ``prev`` bits 23:11 are
zero. A counter read returns the two fields as stored.

At time ``elapsed = e`` in a window, the bucket has drained ``D`` since the
window start, and the level is ``U - D``. A call of cost ``c`` conforms when
``c <= B`` and ``max(0, level) + c <= B``. The level is never negative in use,
because a call on a drained bucket restarts ``U`` at the drain.

Drain
~~~~~

The drain is ``e x limit / W`` rounded down to the grid of the type, in units
of 2^-10 of a call:

.. code-block:: text

   Token bucket:  D = floor(e x limit / W) x 2^10       (whole tokens)
   GCRA:          D = floor(e x limit x 2^10 / W)       (steps of 2^-10)

The same ``D`` is subtracted from ``U`` (the conformance bound, the drained
test and the level) and enters ``U`` (a restart and the count-denied cap).

A token-bucket policy is an exact token bucket of capacity ``B``. Token ``k``
of a window is credited at the first nanosecond with ``e x limit >= k x W``,
and every level and decision is that of the exact token bucket.

A GCRA policy follows a GCRA in real arithmetic with emission interval
``W / limit`` and tolerance ``(B - 1) x W / limit`` that takes the same
calls. With ``TAT`` its theoretical arrival time, the real level is
``max(0, TAT - t) x limit / W`` calls, and the level of the block differs
from it by less than 2^-10 of a call in either direction. To see this, let
``x = e x limit / W``, so that ``x - 2^-10 < D <= x``, and let
``V = TAT x limit / W``, counted from the window start. The block updates
from ``max(U, D)`` and the real GCRA from ``max(V, x)``, each adding the
cost, capping at its drain plus ``B`` or keeping the value. When
``max(U, D)`` is at most ``max(V, x)`` and less than 2^-10 below it, as for
an idle key, the same holds after the update and, because ``D`` and ``x``
keep their relation, at every later time. The level ``max(U, D) - D`` therefore differs from
``max(V, x) - x`` by a term in (-2^-10, 0] plus a term in [0, 2^-10).
Because the level of the block is a multiple of 2^-10, as ``B - c`` is, the
block never denies a call that the real GCRA admits. It admits a call that
the real GCRA denies only where the real level plus ``c`` is above ``B`` by
less than 2^-10.

Decision and update
~~~~~~~~~~~~~~~~~~~

The way is found and rolled forward as for a sliding window, except that a
bucket entry with ``d = 1`` keeps its value as ``U_old`` in the frame of the
previous window, and its event-sent bit is clear. With ``d >= 2`` or a new
way, ``U = 0``. In the previous frame the tests and updates
below use ``U_old - limit`` for ``U``, which is exact, because a whole window
drains exactly ``limit``. A bucket tier with a way allows when

.. code-block:: text

   c <= B  and  U + c <= B + D

and the tier is drained when ``U <= D``. The request is allowed when every
enabled tier allows, whatever the mix of types. Then each enabled bucket
tier with a way sets

.. list-table::
   :header-rows: 1

   * - Case
     - New ``U``
   * - Allowed, drained
     - ``D + c``
   * - Allowed, not drained
     - ``U + c``
   * - Denied, ``count_denied`` set, drained
     - ``D + min(c, B)``
   * - Denied, ``count_denied`` set, not drained
     - ``min(U + c, D + B)``
   * - Denied, ``count_denied`` clear, drained, previous frame
     - ``D``
   * - Denied, ``count_denied`` clear, otherwise
     - ``U`` unchanged

An idle key of either type admits exactly ``B`` calls of cost one at one
instant. The first restarts ``U`` at ``D + 1``, and call ``k`` finds
``U = D + k - 1``, which conforms while ``k <= B``. A call of cost 0 on a
bucket filled to ``B`` conforms.

``U`` stays below ``limit + B``, because ``D`` is below ``limit`` for every
``e`` below ``W`` and no update takes ``U`` above ``D + B``. It therefore fits
its 35 bits and never saturates. With ``count_denied`` set, a denied call
still moves the level, capped at ``B``. For GCRA this moves the theoretical
arrival time on calls that do not conform, which a plain GCRA never does. A
request whose tier finds a full set takes the policy's overflow action and
writes nothing, as for a sliding window.

Reported values
~~~~~~~~~~~~~~~

After the decision, with ``U'`` the new value and ``level = U' - D``:

- ``remaining_t = max(0, floor(B - max(0, level)))``, the calls of cost one
  that would still conform.
- The request is marked when it is allowed and an enabled bucket tier with a
  way has ``level > soft_mark``.
- The tier's reset time is ``max(0, ceil(Uq x T / 2^(z + 10)) - e)``, the
  time until the bucket is full again, with ``Uq = U' x 2^10`` and ``T`` and
  ``z`` from the policy write below.

The real-valued time at which the bucket has drained ``U'`` is
``t_f = U' x W / limit`` from the window start. ``Uq`` is a whole number (a
multiple of 2^10 for a token bucket) and ``D`` is the floor of the real drain
on that grid, so ``U' <= D`` holds exactly when the real drain has reached
``U'``. The block therefore finds the tier drained at every time from ``t_f``
on. This also holds in the next window, where ``U' - limit`` meets the drain
from the new start, and from two windows on, where ``U = 0``. Because ``T`` is not
below ``W x 2^z / limit``, the reset time is never below ``t_f - e``. A call
of cost up to ``B`` at ``ts_eff`` plus the reset time of its tier therefore
conforms when no other call of the key comes between. ``W x 2^z / limit`` is
at least 2^30 and ``T`` exceeds it by less than 1, so ``T`` is high by a
relative 2^-30 at most, and the final rounding adds less than 1 ns. The reset
time thus exceeds ``t_f - e`` by at most ``U' x W / limit / 2^30 + 1`` ns.

A bucket tier without a way reports ``W - elapsed`` as a sliding window does.
The tier ranking, the verdict, the records (one per key per window of the
policy), the statistics and the time gate are those of the sliding window.

Policy fields of a bucket
~~~~~~~~~~~~~~~~~~~~~~~~~

A policy write of a bucket type checks ``1 <= B <= limit`` and answers
SLVERR, writing nothing, otherwise. Type 3 is reserved and answers SLVERR.
The write computes, besides ``R``, the rate ``T = ceil(W x 2^z / limit)``
with ``z = 31 + floor(log2(limit)) - floor(log2(W))``, so ``2^30 < T <= 2^32``
and ``0 <= z + 10 <= 45``. A write that changes the type, or that writes a
bucket type and changes ``W``, ``limit`` or ``B``, restarts the policy's
windows at ``now`` (``S`` becomes ``now`` and ``A`` becomes ``A_n + 3``), so
every bucket of the policy is full again and no entry written under the old
fields is read under the new ones. A sliding-window policy keeps ``B`` as
written and does not use it.

Counter tables
--------------

Each tier has ``CTR_ENTRIES`` entries in 8 banks of rows of 4 ways. A way
holds a valid bit, a 48-bit key tag, a 12-bit policy, a 20-bit epoch, 24-bit
current and previous counts, an event-sent bit and a 26-bit expiry. A
request's tier key addresses one row (bank and row from its hash).

Time in coarse units is ``c(t) = floor(t / 2^20) mod 2^26``. A way written by
a request whose window starts at ``start`` gets the expiry
``ceil((start + 2W) / 2^20) mod 2^26``. A way is expired for a request at
``t`` when ``(c(t) - expiry) mod 2^26 < 2^25``. The label difference of a
way is ``d = (label - epoch) mod 2^20``.

A way matches a request when it is valid, not expired for the request, and
holds the request's key tag and policy. An expired way never matches, also
when it holds the request's own key. A request reads its row and rolls the
matching way forward:

.. list-table::
   :header-rows: 1

   * - Matching way
     - ``curr``, ``prev`` and event-sent used by the request
   * - ``d = 0``
     - The way's ``curr``, ``prev`` and event-sent bit.
   * - ``d = 1``
     - ``curr = 0``, ``prev`` = the way's ``curr``, event-sent clear.
   * - ``d >= 2``
     - ``curr = 0``, ``prev = 0``, event-sent clear.

A request with no matching way allocates the lowest free way, starting at
``curr = prev = 0`` with the event-sent bit clear. A way is free when it is
invalid, when it is expired, or when it holds the request's policy with
``d >= 2``. A key whose own way has expired therefore allocates the lowest
free way, which can be a lower way than its old one. A way is kept by the key
that allocated it whatever the verdict. A request that finds no matching and
no free way has a full set: the tier takes its policy's overflow action and
nothing is written.

After the decision, the matching or allocated way holds the key tag, the
policy, ``epoch = label``, the new ``curr``, the rolled ``prev``, the
event-sent bit and the new expiry.

A scrubber clears expired ways in the background. Its clearing changes no
decision and no way that a request or a counter request takes, because an
expired way is free and never matches whether or not it has been cleared.

A scrub clears the way it visits exactly when the way is valid and expired at
``now``. It reads no label, so the label of the way's policy does not decide.
Note that a gate beat's way can run up to four labels ahead of the label that
the policy table holds (one for the window that contains ``now`` and three for
an advance or a restart), from the gate beat's commit until its sweeper pass
has advanced the anchor. Such a way is live, because its window contains
``now`` and its expiry is ``start + 2W`` or later, so the scrubber keeps it.
The same holds for a way of any other label, ahead or behind, whose expiry is
still to come. No scrub is taken during a gate beat's hold, so the scrubber
meets a gate beat's way only after its pass, but the rule does not rely on
that. A way whose window started ``2W`` or more before ``now`` is cleared at
the scrubber's next visit once ``c(now)`` has reached its expiry, which is at
most 2^20 ns after ``start + 2W``.

The label difference ``d`` is used only for a way that is not expired, so a
label that has moved on by 2^20 or more since the way was written never
revives it. The forced scrub keeps the walk going under a request in every
cycle, so the scrubber visits every way of a tier within about
``CTR_ENTRIES x 131,072`` cycles (15 s at 575 MHz and the default size).
Timestamps are taken to follow the PTP clock: a timestamp step of more than 2^45 ns (about 9.8
hours) ahead of an idle way, with too few cycles for the scrubber to pass,
makes that way look unexpired, to its own key as to any other policy, until
the scrubber clears it. A key that has since taken another way of the row can
then match two ways, and the lower one is used.

Decision rules
--------------

All tiers decide together. For each enabled sliding-window tier ``t`` with
cost ``c`` (the request's ``cost``, or 1 when the profile counts per call),
the tier allows when

.. code-block:: text

   curr_t + c + pw_int_t <= limit_t

A tier with a full set allows under action allow or mark, and denies under
action deny. A bucket tier decides as `Bucket policies`_ gives. The request
is allowed when every enabled tier allows. Then:

- every enabled sliding-window tier with a way adds ``c`` to its ``curr``, saturating at
  16,777,215;
- when the request is denied, only the tiers whose policy has
  ``count_denied`` set add ``c``.

An allowed request is marked when an enabled sliding-window tier with a way
has ``curr_t + c + pw_int_t > soft_mark_t``, a bucket tier marks it, or a
full tier's action is mark.
The verdict is deny, mark or allow, in that order of precedence. A request
with no enabled tier is allowed. A tier with a way denies a cost above its
limit, and a tier with a full set takes its overflow action whatever the cost.

Remaining quota and reset time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For an enabled sliding-window tier with a way, ``remaining_t = max(0,
limit_t - (curr'_t + pw_int_t))``, with ``curr'`` the count after this
request, and a bucket tier with a way gives its own ``remaining_t``. ``remaining`` is
the smallest of these, or 16,777,215 when no enabled tier has a way. The
reported tier is the lowest-numbered tier that denied when the request is
denied, and otherwise the lowest-numbered tier with the smallest
``remaining_t``. ``reset_ns`` is ``W - elapsed`` of the reported tier, or its
reset time when it is a bucket tier with a way, and 0 when no tier is
reported.

Retry-after
~~~~~~~~~~~

``retry`` tells the client of a denied request when to try again. It is the
wait after the request's timestamp ``ts`` at which the same request, with the
same cost on the same keys and policies, would be allowed by every enabled
tier, if no other request reached the rows of its keys in between and no
table or policy changed. The wait counts from ``ts`` and not from ``ts_eff``,
so for a late request it includes ``now - ts``, and you can add it to the
timestamp you sent. Allowed and marked decisions carry 0.

Each enabled tier gives a wait, and the largest is reported. On a denied
request every enabled tier takes part, also a tier that allowed, because with
``count_denied`` set it has counted the denied call and may no longer allow
the same call. A tier works on its state after the request has been decided
and committed, with these values:

.. list-table::
   :header-rows: 1

   * - Symbol
     - Value
   * - ``c``
     - Cost the tier used (the request's ``cost``, or 1 when the profile
       counts per call).
   * - ``W``, ``limit``, ``B``, ``action``
     - From the tier's policy.
   * - ``e``
     - ``elapsed`` of the request in its window, ``0 <= e < W``.
   * - ``t``, ``late``
     - ``t = ts_eff`` and ``late = ts_eff - ts``, which is 0 unless the
       request is late.
   * - ``curr'``, ``prev``
     - Sliding window: the count after the request as written (saturated),
       and the previous count that the request used after the roll.
   * - ``h``
     - Sliding window: ``limit - c - curr'``, signed.
   * - ``Uq'``
     - Bucket: ``U'`` in units of 2^-10 as written, in the frame of the
       request's window (the value that the reset time uses).
   * - ``T``, ``z``
     - Bucket: rate and rate shift of the policy (see `Policy fields of a
       bucket`_).

Every division below is an exact division of integers, and ``ceil`` and
``floor`` are exact. A tier gives no wait, a wait ``wait_t`` in nanoseconds
after ``t``, or no time, from the first row below that applies to it:

.. list-table::
   :header-rows: 1

   * - Tier
     - Result
   * - Not enabled
     - No wait.
   * - Sliding window with ``c > limit``, or bucket with ``c > B``
     - No time, with a way, with a full set or under any action.
   * - Full set, action allow or mark
     - No wait.
   * - Full set, action deny
     - ``wait_f`` of `Full set`_.
   * - Sliding window with a way
     - The wait of `Sliding window`_.
   * - Bucket with a way
     - The wait of `Bucket`_.

Sliding window
^^^^^^^^^^^^^^

The tier allows once its estimate has fallen far enough. With ``d`` and
``a`` as below, while ``0 <= h < prev`` the real-valued estimate
``curr' + prev x (1 - x / W)`` reaches ``limit - c`` at ``x = W x a / d`` in
the request's own window. When ``h < 0``, only the next window can allow the
call, once ``curr'``, then its previous count, has decayed to ``limit - c``.
Both cases use the lane ``lane(W, d, a)``, which exceeds ``W x a / d`` by a
small margin:

.. code-block:: text

   h >= prev:        wait = 0

   0 <= h < prev:    d = prev,   a = prev - h
                     e_r  = min(W, lane(W, d, a))
                     wait = max(0, e_r - e)

   h < 0:            d = curr',  a = curr' - (limit - c)
                     e_r  = min(W, lane(W, d, a))
                     wait = (W - e) + e_r

   lane(W, d, a) = ceil(W x (32a + 1) x Y / 2^(62 - lz))

In both lane cases ``1 <= a <= d``, in the second because ``c <= limit``.
``e_r = W`` stands for the start of the next window, or of the window after
it.

``Y`` is the reciprocal of the normalized divisor ``z = dn / 2^23`` with 34
fraction bits, defined exactly as:

.. code-block:: text

   lz = number of leading zeros of d as a 24-bit value      (0 to 23)
   dn = d x 2^lz                                            (2^23 <= dn < 2^24)
   i  = floor(dn / 2^15) - 256                              (0 to 255)
   y0 = floor(2^19 / (2i + 513))
   y1 = floor(y0 x (2^34 - dn x y0) / 2^23)
   Y  = floor(y1 x (2^44 - dn x y1) / 2^29)

``y0`` is ``1 / z`` at the midpoint of its table interval with 10 fraction
bits, and ``y1`` and ``Y`` are Newton steps with 20 and 34 fraction bits. For
every one of the 2^23 values of ``dn``, both bracketed differences are
positive, ``Y < 2^34``, and

.. code-block:: text

   Y x dn <= 2^57        and        Y x dn > 2^57 x (1 - 2^-32)

The unit testbench of the reciprocal checks these bounds for every ``dn``
(``make test-verilator-ldn_retry_recip``). With ``K = 32a + 1 < 2^29`` the product
``W x K x Y`` stays below 2^106.

Bucket
^^^^^^

A bucket tier waits until its drain has taken the level down to ``B - c``.
``Nq`` is the drain that the call still needs, in units of 2^-10:

.. code-block:: text

   Nq   = Uq' + (c - B) x 2^10                          (signed)
   e_b  = 0                                 when Nq <= 0
        = ceil(Nq x T / 2^(z + 10))         otherwise
   wait = max(0, min(e_b, 2W) - e)

``e_b`` counts from the start of the request's window and holds across the
boundary. In the next window the level becomes ``U' - limit`` and the frame
moves by ``W``, and from two windows on ``U = 0``, where ``c <= B`` conforms.

Full set
^^^^^^^^

A tier with a full set under action deny waits until a way of its row frees
with time alone. The request then allocates that way at zero, and the tier
allows it because ``c <= limit`` (or ``c <= B``). With ``c(t)`` the coarse
time of
`Counter tables`_:

.. code-block:: text

   dc     = min over the four ways of ((expiry_w - c(t)) mod 2^26)
   wait_f = min( dc x 2^20 - (t mod 2^20),
                 W - e     when a live way of the request's policy has label difference 1,
                 2W - e    when a live way of the request's policy has label difference 0 )

Each way's expiry, policy and epoch are those that every earlier request has
left in it. Every way of a full set is live, so
``(expiry_w - c(t)) mod 2^26`` lies in ``[1, 2^25]`` and the way is expired
from ``t + dc x 2^20 - (t mod 2^20)`` on, which makes ``wait_f`` at least 1.
A live way of the request's policy has label difference 0 or 1, and it is
free from the start of window ``epoch + 2``, which is
``(2 - difference) x W - e`` after ``t``.

Join and encoding
^^^^^^^^^^^^^^^^^

.. code-block:: text

   no_time = an enabled tier gives no time
   v       = late + max over the enabled tiers of wait_t            (below 2^65)
   past    = enc(v) > enc_down(2^64 - 1 - ts)                       (16-bit codes)

   retry   = 0x0000       when the verdict is allow or mark
           = 0xFFFF       when the request is denied and no_time or past
           = enc(v)       otherwise

The field is ``{exp[5:0], frac[9:0]}``. It decodes to ``frac`` nanoseconds
when ``exp`` is 0 and to ``(1024 + frac) x 2^(exp - 1)`` nanoseconds
otherwise, and all ones means no time. ``enc(v)`` rounds up:

.. code-block:: text

   v < 2048:     enc(v) = v
   v >= 2048:    L    = floor(log2(v))                        (11 or more)
                 exp  = L - 9
                 m    = ceil(v / 2^(L - 10))                  (1024 to 2048)
                 when m = 2048, exp = exp + 1 and m = 1024
                 frac = m - 1024
                 when exp > 63, or exp = 63 and frac = 1023, enc(v) = 0xFFFF

The decoded value is at least ``v`` and below ``v x (1 + 2^-10)``, and equals
``v`` below 2,048 ns. Because ``v`` is below 2^65, ``exp`` is at most 56, so
``enc(v)`` never reads all ones.

A denied request also gets no time (``past``) when its ``ts`` plus the decoded
field passes 2^64 - 1, because that call could never be presented. The decoded
value can itself reach 2^64 and more, so the test is made on the codes.
``enc_down`` encodes the room left after ``ts`` and rounds down, where ``enc``
rounds up:

.. code-block:: text

   r < 2048:     enc_down(r) = r
   r >= 2048:    L    = floor(log2(r))                        (11 to 63)
                 exp  = L - 9
                 frac = floor(r / 2^(L - 10)) - 1024

``enc_down(r)`` is the largest code that decodes to at most ``r``. Decoding is
monotonic, because a larger code never decodes to a smaller time, so
``enc(v) > enc_down(2^64 - 1 - ts)`` holds exactly when ``ts`` plus the decoded
``enc(v)`` is above 2^64 - 1. Note that the rounding up of ``v`` counts, and a
wait that fits before the rounding can still give no time.

.. list-table::
   :header-rows: 1

   * - ``ts``
     - ``v`` (ns)
     - ``enc(v)``
     - ``enc_down(2^64 - 1 - ts)``
     - ``retry``
   * - 2^64 - 2,048
     - 2,047
     - ``0x07FF``
     - ``0x07FF``
     - ``0x07FF``
   * - 2^64 - 2,048
     - 2,048
     - ``0x0800``
     - ``0x07FF``
     - ``0xFFFF``
   * - 2^64 - 4,097
     - 4,095
     - ``0x0C00``
     - ``0x0C00``
     - ``0x0C00``
   * - 2^64 - 4,096
     - 4,095
     - ``0x0C00``
     - ``0x0BFF``
     - ``0xFFFF``
   * - 0
     - 2^64 - 2^50 + 10^6
     - ``0xDC00``
     - ``0xDBFF``
     - ``0xFFFF``

.. list-table::
   :header-rows: 1

   * - ``v`` (ns)
     - ``retry``
     - Decoded (ns)
   * - 0
     - ``0x0000``
     - 0
   * - 1,023
     - ``0x03FF``
     - 1,023
   * - 1,024
     - ``0x0400``
     - 1,024
   * - 2,047
     - ``0x07FF``
     - 2,047
   * - 2,048
     - ``0x0800``
     - 2,048
   * - 2,049
     - ``0x0801``
     - 2,050
   * - 4,095
     - ``0x0C00``
     - 4,096
   * - 1,000,000
     - ``0x2BA2``
     - 1,000,448
   * - Largest finite value
     - ``0xFFFE``
     - 2046 x 2^62 = 9,435,509,593,702,435,651,584
   * - No time
     - ``0xFFFF``
     - None

``CONFIG`` bit 10 (``RETRY``) is set when the block fills the field, from
version 1.2 (``0x00010002``). Earlier versions leave bits 127:112 zero.

Accuracy
^^^^^^^^

The wait is never early by the design's own decisions. A request presented
at ``ts`` plus the decoded ``retry``, with no other request on the rows of its
keys in between and no table or policy changed, is allowed. Every tier that
allows at a time also allows at every later time, so the rounding up of the
field keeps this.

A tier whose set is full under action allow or mark lets a cost above its
cap through by its action, but only until a way of its row frees with time.
From then on the request allocates that way and the tier denies it on its own
compare at every later time. Such a tier therefore gives no time, like every
tier with a cost above its cap.

For a sliding-window tier, the estimate of `The estimate`_ gives, at every
elapsed ``x``, ``pw / 2^32 <= est - curr < prev x (1 - x / W) + 1/64``. The
tier allows when ``ceil(pw / 2^32) <= h``, so it allows at every ``x`` with
``prev x (1 - x / W) <= h - 1/64``, that is from ``x = W x (a + 1/64) / d``
on. The lane is ``ceil(t_comp)`` with
``t_comp = W x (a + 1/32) x Y x 2^(lz - 57)``, and the bounds on ``Y`` give

.. code-block:: text

   W (a + 1/64) / d  <=  W (a + 1/32) (1 - 2^-32) / d  <  t_comp  <=  W (a + 1/32) / d

The first inequality holds because ``(a + 1/32) x 2^-32 < 1/64`` for
``a < 2^24``. The lane is therefore never below the time at which the tier
allows. Where ``min`` takes ``W``, the next window starts with ``curr = 0``
and ``prev = curr'``, which is at most ``limit - c`` because ``h >= 0``, and
the tier allows. The case ``h < 0`` is
the same in the next window, with ``prev`` replaced by ``curr'``, ``curr`` by
0 and the frame moved by ``W``. There ``e_r = W`` is the start of the window
after, where the way rolls to zero.

For a bucket tier, ``T = ceil(W x 2^z / limit)`` is not below
``W x 2^z / limit``, so ``e_b`` is not below ``Nq x W / (limit x 2^10)``, the
real time at which the real drain ``e x limit / W`` reaches ``Nq / 2^10``.
``Nq`` lies on the grid of the type (a multiple of 2^10 for a token bucket)
and ``D`` is the exact floor of the real drain on that grid, so
``D(e_b) >= Nq``, which is the bound ``U' + c <= B + D``.

For a full set the wait is exact, because the coarse expiry and the window
starts are what the tag compare tests.

The wait is also close. Before the rounding of the field, the time
``t + wait_t`` of each tier is no later than the first whole nanosecond at or
after ``t`` at which:

- for a sliding window, the real-valued estimate (``curr' + prev x
  (1 - x / W)``, or ``curr' x (1 - x / W)`` in the next window) is at most
  ``limit - c - 1/32``;
- for a bucket, the real-valued level ``U' - x x limit / W`` is at most
  ``B - c - 1/32``, with ``x`` counted from the start of the request's
  window;
- for a full set, the first way frees, on the coarse grid of its expiry or
  at the start of a window.

For a sliding window, the real-valued estimate reaches ``limit - c - 1/32`` at
``x = W x (a + 1/32) / d``, and the lane ``ceil(t_comp)`` is at most the
ceiling of that. A ``min`` with ``W`` only makes the time earlier. The 1/32
is 1/64 for the rounding of the estimate and 1/64 for the lane's arithmetic.

For a bucket, ``W x 2^z / limit`` is at least 2^30 and ``T`` exceeds it by
less than 1, so ``T < (W x 2^z / limit) x (1 + 2^-30)``. Because
``U' < limit + B``, ``Nq / 2^10 < limit + c <= 2^25``, and

.. code-block:: text

   Nq x T / 2^(z + 10)  <  Nq x W / (limit x 2^10) + (1/32) x W / limit
                        =  (Nq / 2^10 + 1/32) x W / limit

which is the real time at which the level reaches ``B - c - 1/32``. ``e_b``
is the ceiling of a value below it.

Requests on one key
~~~~~~~~~~~~~~~~~~~

Requests are decided in acceptance order, and each one sees the counts that
every earlier request left, whatever their spacing. Two requests of one key
back to back, a pair that straddles a window boundary, two keys that share a
row, and a request whose way was just taken by another key are all decided
as if each request had been handled alone in order.

Exhaustion records
------------------

When a tier with a way denies a request on its own compare and the way's
event-sent bit (after roll-forward) is clear, the bit is set and the tier
emits one record. A key therefore produces at most one record per tier and
window, unless a counter clear invalidates its way within the window. The
key's next request then takes a new way, so its next denial records again. A tier denied by another tier, or by its overflow action, emits no
record.

.. list-table:: Record (32 bytes, little-endian)
   :header-rows: 1

   * - Bits
     - Field
   * - 63:0
     - ``ts_eff`` of the request.
   * - 127:64
     - Start of the request's window.
   * - 159:128
     - Request tag.
   * - 179:160
     - Window label.
   * - 191:180
     - Policy.
   * - 193:192
     - Tier.
   * - 207:194
     - Zero.
   * - 255:208
     - Key tag.

Records of one request are written in tier order, and records leave in
request order. Record ``i`` goes to ``RING_BASE + 32 * (i mod RING_SIZE)``,
where ``i`` counts the records issued since reset or the last soft reset. A
record is issued when it enters the engine's burst buffer, and it is dropped
and counted in ``DROP_COUNT`` when it finds the ring full, or the engine
disabled, stopped or draining. The ring is full when the records issued
(completed or not) minus ``CONS_INDEX`` (32-bit) is ``RING_SIZE`` or more.

Record bursts
~~~~~~~~~~~~~

Records are written in INCR bursts of 16-byte beats, two beats per record
with record bits 127:0 in the first. Every burst has ``awsize`` 4, ``awburst``
INCR, ``awid`` 0, ``awcache`` 0011, ``awprot`` 000 and ``wstrb`` all ones. A
burst of ``n`` records (1 to 8) has ``awlen = 2n - 1`` and carries ``n``
consecutive records, so its address is that of its first record. Bursts are
written in issue order, on W as on AW, and W beats may be offered before
their AW is accepted.

A burst ends after its record when any of these holds:

- it holds 8 records (16 beats, 256 bytes);
- the record's last byte is the last byte of a 4 KB page;
- the record is in the ring's last slot (``i mod RING_SIZE = RING_SIZE - 1``);
- the next record is dropped, or the engine is disabled, stopped or draining;
- the W beats of the burst before it are about to run out;
- no further record is ready to join it and no earlier burst has a W beat
  left to send.

The last two rules keep a burst from waiting for records that have not
reached the engine, and keep the W channel busy. A lone record leaves as a two-beat burst, and a burst grows past
one record only while records are already queued or while the W channel is
busy with the burst before it. Where a burst ends apart from the first three
rules depends on timing, so a model must accept any split into runs of 1 to
8 consecutive records that keeps these rules. A burst is complete in the
engine's buffer before its AW and its first W beat are offered, and its W
beats then follow one per cycle while ``wready`` is high. At most 32 bursts
are outstanding, counted from their first record to their B response.

Completion and errors
~~~~~~~~~~~~~~~~~~~~~

A record completes when the B response of its burst returns. An OKAY or
EXOKAY response advances ``PROD_INDEX`` by the burst's record count in the
cycle after the response, and responses return in burst order because every
burst has ID 0. ``bready`` is registered and is low while the ports are closed
(see `Reset and initialization`_). It is low at edge 2 and high from edge 3
on.

A B response of SLVERR or DECERR sets ``EVT_STATUS.error`` in the next cycle,
stops the engine and raises the event error interrupt. The failed burst's
records never complete, so ``PROD_INDEX`` stays at the count of records
before that burst. Bursts that are already in the buffer, including one still
being filled, are sent in full and their B responses are accepted, but none
of their records completes, whatever the response. From the cycle after the
error response every record is dropped and counted in ``DROP_COUNT``.
``EVT_STATUS`` bit 2 falls when the last of these bursts has been answered.
The error and the stopped state last until a soft reset, and a later error
response has no further effect.

Soft reset and reset
~~~~~~~~~~~~~~~~~~~~

Writing 1 to ``EVT_CTRL.soft_reset`` starts a drain. From the next cycle every
record is dropped and counted, the burst being filled is closed, and every
burst in the buffer is sent in full whatever its length. The drain ends in the
first cycle in which no record is buffered, no AW or W beat is owed and every
B response has returned. Then the engine clears the error, the issued count,
``PROD_INDEX`` and ``CONS_INDEX``, drops ``EVT_CTRL.soft_reset`` and sets
``EVT_STATUS.soft_reset_done``, all in the same cycle. It keeps
``EVT_CTRL.enable``, the ring settings and ``DROP_COUNT``. B responses that
return during the drain complete their records as above. Starting a soft reset
clears ``soft_reset_done``. The event window answers accesses as usual during
the drain.

``rst_n`` abandons every burst, also one whose W beats are half sent, and
every record held in the engine. While the ports are closed ``awvalid``,
``wvalid`` and ``bready`` are low, so the interconnect must be reset with the
block.

Statistics
----------

Each tier counts, per policy, the requests it took part in: allowed, marked,
denied, and table-full (its set was full). A request counts once in every
enabled tier, against that tier's policy and with the request's verdict. A
request whose set was full in a tier also counts in that tier's table-full
counter, beside its verdict. A statistics read returns the sum over the tiers
for one policy. Counters are 64 bits and wrap.

You read the sums of a policy by writing the policy to ``STAT_POLICY`` and
then writing ``STAT_CMD``. From the write's response on, ``ALLOWED``,
``MARKED``, ``DENIED`` and ``TABLE_FULL`` hold the result. A read-and-clear
returns the sums and restarts them from zero at the same point, so every
increment is either returned by exactly one read-and-clear or still held in
the counters.

The command takes effect at one point in the order of accepted requests.
Requests accepted (``s_req`` handshake) in or before the cycle in which the
later of the ``STAT_CMD`` write's AW and W handshakes takes place are counted
before that point. Requests accepted in or after the cycle in which the
write's response is first presented (``bvalid`` high) are counted after it.
For the requests accepted in between, the point is free and can fall between
any two of them.

Control requests
----------------

A counter read or clear, and a statistics read or read-and-clear, enter the
pipeline in a stolen slot, so they are ordered with traffic: they see every
request accepted before them and none after. They produce no decision. They
run whenever initialization is done, also while the block is disabled.

A counter request carries a whole request's key fields. It is classified and
keyed like a request, and for each enabled tier it returns the way that
matches at ``now`` (hit, bank, row, way, policy, epoch, counts and event-sent
bit as stored) and the label of the policy's window at ``now``. An expired way
does not match, so it reads with hit clear. A clear invalidates the matching
way and returns it as it was.

Register map
------------

Addresses are byte offsets, every register is 32 bits, address bits 1:0
are ignored, and an address outside every window or register answers DECERR.
Registers of a tier index below 3 are always mapped and read zero for a tier
that the build leaves out. Bits outside the fields of the read-write registers
read as zero, and a write to them is ignored. Reading a write-only register
returns zero, and a write to a read-only register is ignored and answered
OKAY.

Table commands issued before ``STATUS.init_done`` wait for the initialization
pass (see `Reset and initialization`_). A write to a staging register of the
classification, policy or counter window that is issued while a command of
the same window runs waits for the command's response, so it never changes
that command. The effects of two table commands or control requests are
ordered only once the earlier one has been answered. For example, a policy
write command that restarts a policy, followed at once by a ``CLS_CMD`` write
and a ``CTR_CMD`` write, can take effect after both, although its response
comes first.

.. list-table:: Windows
   :header-rows: 1

   * - Base
     - Window
   * - ``0x0000``
     - Global
   * - ``0x1000``
     - Ingress: seeds and templates
   * - ``0x2000``
     - Classification
   * - ``0x3000``
     - Policies
   * - ``0x4000``
     - Counters
   * - ``0x5000``
     - Events
   * - ``0x6000``
     - Statistics

Global
~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x4C444E52``.
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010003``, with [31:16] the major and [15:0] the minor version.
   * - ``0x008``
     - ``CONFIG``
     - RO
     - [1:0] tiers, [8] events present, [9] statistics present, [10]
       retry-after field present, [11] classification TCAM present, [20:16]
       log2 of ``CTR_ENTRIES``, [27:24] log2 of the TCAM's entries (8).
   * - ``0x010``
     - ``CTRL``
     - RW
     - [0] ``enable``.
   * - ``0x014``
     - ``STATUS``
     - RO
     - [0] ``init_done``, [1] time gate pass pending or running.
   * - ``0x018``
     - ``IRQ_STATUS``
     - RW1C
     - [0] event engine error (set when the error rises), [1] record
       dropped. A new event wins over a clear in the same cycle, and ``irq``
       follows a change one cycle later.
   * - ``0x01C``
     - ``IRQ_ENABLE``
     - RW
     - Same bits.

Version 1.1 (``0x00010001``) is the first with the bucket policy types and
``POL_BURST``. A driver that finds major version 1 and minor version 0 must
write only sliding-window policies. ``CONFIG`` has no bit for the bucket
types. Version 1.2 (``0x00010002``) adds the ``retry`` field of the decision
beat, which ``CONFIG`` bit 10 also shows, and a decision latency of 40
cycles. Version 1.3 (``0x00010003``) adds the classification TCAM, the
``CLS_MASK_TENANT`` and ``CLS_MASK_ROUTE_METHOD`` registers and ``CLS_CMD``
target 4, which ``CONFIG`` bit 11 and bits 27:24 also show. Before 1.3 bit 2
of ``CLS_CMD`` was ignored.

Ingress
~~~~~~~

Seeds and templates can be written only while ``CTRL.enable`` is low. A
write while enabled answers SLVERR and changes nothing. A request is keyed
with the seeds and templates as they were when it was accepted. A control
request is keyed with those of every write answered before its command write
was accepted, and whether a write issued while the command is unanswered
applies to it is free. To keep this, a write while disabled waits, with its
response, until the requests and control requests taken before it have been
hashed.
You can therefore write seeds as soon as the write that clears
``CTRL.enable`` has been answered.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``-``0x00C``
     - ``CLS_SEED[0..3]``
     - RW
     - Classification seed, word 0 is bits 31:0.
   * - ``0x010 + 0x10*t``-``0x01C + 0x10*t``
     - ``TIER_SEED[t][0..3]``
     - RW
     - Seed of tier ``t``.
   * - ``0x080``, ``0x084``
     - ``NOW_LO``, ``NOW_HI``
     - RO
     - ``now``.
   * - ``0x088``, ``0x08C``
     - ``TDONE_LO``, ``TDONE_HI``
     - RO
     - ``T_done``, the reference time of the last completed sweeper pass.
   * - ``0x100 + 0x20*i + 4*j``
     - ``TEMPLATE[i][j]``
     - RW
     - Template ``i`` (0 to 15), word ``j`` (0 to 5) holds mask bits
       ``32j+31 : 32j``. Word 5 uses bits 7:0.

Classification
~~~~~~~~~~~~~~

Software stages a key and a profile and commits them with one command. A
write command takes one stolen slot. Requests accepted before the write's W
beat is accepted use the old entry, and requests accepted after its write
response is presented use the new entry. For requests accepted in between
the order is free, but each such request sees the whole old entry or the
whole new entry, never the new value or mask with the old profile or the
reverse. A read of the default entry loads its profile and leaves the staged
key, mask and valid bit unchanged.

A TCAM entry is staged like an exact-match entry, with its value in
``CLS_TENANT`` and ``CLS_ROUTE_METHOD``, its care mask in ``CLS_MASK_TENANT``
and ``CLS_MASK_ROUTE_METHOD``, and its profile and valid bit in
``CLS_PROF0`` and ``CLS_PROF1``, and one write command with target 4 writes
all of it. A TCAM read loads value, mask, profile and valid bit into those
registers. Commands of the other targets neither read nor change the mask
registers. TCAM entries may be written while the block is enabled and under
full traffic, with the ordering above. A command with target 5 to 7, or with
target 4 and an index of 256 or more, answers SLVERR and reads or writes
nothing.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``CLS_TENANT``
     - RW
     - [19:0] tenant.
   * - ``0x004``
     - ``CLS_ROUTE_METHOD``
     - RW
     - [15:0] route, [19:16] method.
   * - ``0x008``
     - ``CLS_PROF0``
     - RW
     - [11:0] policy 0, [15:12] template 0, [27:16] policy 1, [31:28]
       template 1.
   * - ``0x00C``
     - ``CLS_PROF1``
     - RW
     - [11:0] policy 2, [15:12] template 2, [18:16] ``tier_en``, [20]
       ``cost_per_call``, [24] valid.
   * - ``0x010``
     - ``CLS_CMD``
     - WO
     - [2:0] target (0 way 0, 1 way 1, 2 stash, 3 default, 4 TCAM), [15:4]
       index (row of the way, stash slot or TCAM entry), [31] 1 read, 0
       write. A read loads the entry into the staging registers. An
       out-of-range stash slot or TCAM index, and targets 5 to 7, answer
       SLVERR.
   * - ``0x014``
     - ``CLS_BUCKETS``
     - RO
     - Buckets of the staged key: [11:0] bucket 0, [27:16] bucket 1.
   * - ``0x018``
     - ``CLS_MASK_TENANT``
     - RW
     - [19:0] care mask of the tenant for a TCAM entry.
   * - ``0x01C``
     - ``CLS_MASK_ROUTE_METHOD``
     - RW
     - [15:0] care mask of the route, [19:16] care mask of the method.

Policies
~~~~~~~~

You stage a policy's fields in the read-write registers and write its index
to ``POL_CMD``. A write command checks ``W``, computes its reciprocal and then
takes one stolen slot that updates every tier. Requests accepted before the
write's W beat is accepted use the old policy, and requests accepted after its
write response is presented use the new policy. For requests accepted in
between the order is free. ``W`` outside 1 ms to 3,600 s, type 3, and a bucket
type with ``B`` of zero or above ``limit`` answer SLVERR and write nothing.
A policy read also takes a stolen slot. Policy commands, classification
commands and control requests wait during a time gate hold, also while the
block is disabled (see `Time gate`_).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``POL_LIMIT``
     - RW
     - [23:0] limit.
   * - ``0x004``
     - ``POL_SOFT``
     - RW
     - [23:0] soft mark.
   * - ``0x008``, ``0x00C``
     - ``POL_WINDOW_LO``, ``POL_WINDOW_HI``
     - RW
     - ``W`` in ns, [41:32] in the high word.
   * - ``0x010``
     - ``POL_FLAGS``
     - RW
     - [1:0] action, [4] ``count_denied``, [9:8] type.
   * - ``0x014``
     - ``POL_CMD``
     - WO
     - [11:0] policy, [31] 1 read, 0 write. Bits 30:12 and the byte strobes
       are ignored, so every write starts a command. A read loads the policy
       into the staging registers and ``POL_RECIP``, ``POL_LABEL`` and
       ``POL_START``.
   * - ``0x018``
     - ``POL_RECIP``
     - RO
     - Reciprocal ``R`` of the policy last read.
   * - ``0x01C``
     - ``POL_LABEL``
     - RO
     - [19:0] label ``A`` of the policy last read, as held by tier 0.
   * - ``0x020``, ``0x024``
     - ``POL_START_LO``, ``POL_START_HI``
     - RO
     - Start ``S`` of window ``A`` in ns, 64 bits with bits 63:32 in the high
       word.
   * - ``0x028``
     - ``POL_BURST``
     - RW
     - [23:0] ``B``.

A write changes only the bytes whose strobe is set, so ``POL_FLAGS`` takes
the action and ``count_denied`` with strobe 0 and the type with strobe 1. The
staging registers keep their values after every write command, accepted or
refused, so after an SLVERR you can correct the field at fault and write
``POL_CMD`` again. Only a read command loads them.

``POL_LABEL`` and ``POL_START`` show the anchor that the sweeper keeps for the
policy, which is the window that contains ``now`` or the window before it,
never a window from before the policy's last restart. Outside a time gate pass
the sweeper moves an anchor by at most one window per visit, once per pass of
about 4,100 cycles, so after ``now`` crosses a window boundary the anchor
keeps the old window until the next visit. Requests are not affected, because
each one chooses between the anchor's window and the next, and a gate beat
applies the rule of its own pass. To get the window at ``now``, read
``NOW_LO`` and ``NOW_HI`` after the read command's response and compute
``k = floor((now - S) / W)``. The window at ``now`` is then ``A + k`` and
starts at ``S + k x W``, unless the policy has restarted in between (see
`Restart rule`_). At the read itself ``k`` is 0 or 1.

Policy command timing
~~~~~~~~~~~~~~~~~~~~~

While no other access to the policy window and no earlier write is
unanswered, an access to the policy window is answered after a fixed number
of cycles, the same on an idle block and in traffic. Each time below counts
rising edges of ``clk`` from the one that completes the later of the AW and W
handshakes (the AR handshake for a read) to the first one at which ``BVALID``
(or ``RVALID``) is sampled high.

.. list-table::
   :header-rows: 1

   * - Access
     - Cycles
   * - Read of any register
     - 4
   * - Write of any register but ``POL_CMD``
     - 5
   * - Write command refused with SLVERR
     - 7
   * - Read command
     - 15
   * - Write command not refused
     - 96 or 97

Only the wait for a stolen slot can make a read command or an accepted write
command later. A classification command granted its slot in the same cycle
adds one cycle. A command that meets a time gate hold is answered at most 11
cycles (read) or 27 cycles (accepted write) after the last cycle of the hold
(``a + 4,120`` for a gate beat accepted in cycle ``a``). A refused write takes
no slot, so neither wait applies to it. While no other command or control
request waits, a classification write command that meets a time gate hold
presents ``BVALID`` at most 9 cycles after the last cycle of the hold, and a
counter read or clear at most 31 cycles after it.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``-``0x00C``
     - ``KEY_DIGEST[0..3]``
     - RW
     - Digest, word 0 is bits 31:0.
   * - ``0x010``
     - ``KEY_TENANT``
     - RW
     - [19:0] tenant.
   * - ``0x014``
     - ``KEY_ROUTE_METHOD``
     - RW
     - [15:0] route, [19:16] method.
   * - ``0x018``
     - ``CTR_CMD``
     - WO
     - [0] 1 clear, 0 read. The write response is sent when the result is
       in the result registers.
   * - ``0x100 + 0x20*t``
     - ``CTR_STATUS[t]``
     - RO
     - [0] tier enabled, [1] hit, [3:2] way, [4] event-sent, [10:8] bank.
   * - ``0x104 + 0x20*t``
     - ``CTR_ROW[t]``
     - RO
     - [12:0] row.
   * - ``0x108 + 0x20*t``
     - ``CTR_EPOCH[t]``
     - RO
     - [19:0] epoch, [31:20] policy.
   * - ``0x10C + 0x20*t``
     - ``CTR_CURR[t]``
     - RO
     - [23:0] current count.
   * - ``0x110 + 0x20*t``
     - ``CTR_PREV[t]``
     - RO
     - [23:0] previous count.
   * - ``0x114 + 0x20*t``
     - ``CTR_LABEL[t]``
     - RO
     - [19:0] label of the policy's window at ``now``.

With hit clear only the enabled bit, bank, row and label are defined. A tier
that the profile leaves out reads all zero.

Events
~~~~~~

``RING_BASE`` and ``RING_SIZE`` can be written only while ``EVT_CTRL.enable``
is low, otherwise SLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``EVT_CTRL``
     - RW
     - [0] ``enable``, [1] ``soft_reset`` (write 1 to start, reads back 1
       until done).
   * - ``0x004``
     - ``EVT_STATUS``
     - RO
     - [0] ``error``, [1] ``soft_reset_done``, [2] busy (records in the
       burst buffer or bursts awaiting B).
   * - ``0x008``, ``0x00C``
     - ``RING_BASE_LO``, ``RING_BASE_HI``
     - RW
     - 48-bit base, [47:32] in the high word, 4 KB aligned (bits 11:0 of a
       non-zero value answer SLVERR).
   * - ``0x010``
     - ``RING_SIZE``
     - RW
     - Records, a power of two from 1 to 2^20, otherwise SLVERR. Reset
       value 1.
   * - ``0x014``
     - ``PROD_INDEX``
     - RO
     - Records completed, free-running. It moves by a whole burst at a
       time.
   * - ``0x018``
     - ``CONS_INDEX``
     - RW
     - Records consumed by software, free-running.
   * - ``0x01C``
     - ``DROP_COUNT``
     - RW
     - Records dropped, saturating. Any write clears it.

Statistics
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000``
     - ``STAT_POLICY``
     - RW
     - [11:0] policy.
   * - ``0x004``
     - ``STAT_CMD``
     - WO
     - [0] 1 read and clear, 0 read. The write response is sent when the
       result is in the result registers.
   * - ``0x010``-``0x02C``
     - ``ALLOWED``, ``MARKED``, ``DENIED``, ``TABLE_FULL``
     - RO
     - Low then high word of each 64-bit sum.

Register accesses follow AXI4-Lite ordering. AW and W are accepted
independently and paired in order. Responses of one direction are returned
in acceptance order, whichever window answers first, and a DECERR keeps its
place. Reads and writes are not ordered against each other. Up to four
accesses of each direction are accepted before the port stops accepting.

Reset and initialization
------------------------

``rst_n`` resets the whole block through a reset pipeline of two registers
(``RESET_STAGES`` in ``ldn_pkg``). Every unit is reset from its own copy of
the pipeline's last stage, so the units enter reset two rising edges after
``rst_n`` is first sampled low and leave it two rising edges after ``rst_n``
is first sampled high. ``rst_n`` must be held low for at least two rising
edges of ``clk``, also at power-up, where the pipeline starts unknown.

Every output port is driven from registers, with no combinational path from
any input, ``rst_n`` included. Each group of ports (request, decision,
register port, host memory port and ``irq``) has its own open register. It
closes at the first rising edge that samples ``rst_n`` low and opens when
every unit has left reset. While a group is closed, its valid and ready outputs
are low (``s_req_tready``, ``m_dec_tvalid``, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and ``irq``) and its
valid and ready inputs are ignored. Accesses outstanding on either AXI port
are abandoned, so the interconnect must be reset with the block.

A handshake at the edge that first samples ``rst_n`` low is not made on
either side. The outputs still show the state before that edge, but the block
ignores its valid and ready inputs at the edge, so it takes no request or
register access and does not count a decision beat, a write response, a read
response or a host memory transfer as delivered. The other side of each port
must treat the transfer at that edge as not made as well, which it does when it
is reset by the same ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Rising edge of ``clk``
     - Ports
   * - The first edge at which ``rst_n`` is low
     - Outputs as before the edge, inputs ignored. No transfer is made.
   * - From the cycle after that edge while ``rst_n`` is low
     - Closed.
   * - Edges 0 and 1, where edge 0 is the first at which ``rst_n`` is high
     - Closed.
   * - Edge 2 and later
     - Open. A handshake can complete at edge 2, so an access presented in
       the cycle after edge 1 is accepted at edge 2 if the unit behind the
       port is ready.

After reset the block is disabled and an initialization pass clears every
table, which takes about 4,100 cycles (about 8,200 when ``CTR_ENTRIES`` is
262,144). ``STATUS.init_done`` rises when the pass ends. The register port
accepts accesses from edge 2, and every access but a table command is
answered in its usual time during the pass.

You need not poll ``STATUS.init_done`` before you issue a table command. A
command issued before the rise is accepted and waits, and a policy read
command or an accepted policy write command is answered at most 15 or 97
cycles after the rise. A refused policy write waits only for the policy table,
which is cleared in 4,096 cycles, so it is answered at most 7 cycles after the
rise, or about 4,100 cycles before it when ``CTR_ENTRIES`` is 262,144. Because
you see the rise only by polling, the response can come before a poll of
``STATUS`` shows it. A command issued at edge 2 stays unanswered for up to
about 4,200 cycles (7.3 us at 575 MHz), or about 8,300 at the largest
``CTR_ENTRIES``, which a bus timeout must allow. Until it is answered, later
accesses to the policy window wait behind it, and so do the responses of
later writes to any window.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Unmapped register address
     - DECERR in its place in the order.
   * - Out-of-range stash slot, ``W`` out of range, reserved policy type,
       bucket ``B`` of zero or above ``limit``, seed or template write while
       enabled, ring write while the engine is enabled, bad ring base or size
     - SLVERR, nothing written.
   * - No classification match
     - Default entry.
   * - Set full
     - Overflow action, ``table_full`` flag and count.
   * - Count above 16,777,215
     - Saturates.
   * - Cost above the limit, or above ``B`` of a bucket tier
     - Denied by a tier with a way. A tier with a full set takes its
       overflow action.
   * - Timestamp below ``now``
     - Counted at ``now``, ``late`` flag.
   * - Timestamp 1 ms or more beyond ``T_done``
     - Accepted, then a time gate hold of 4,120 cycles.
   * - Ring full, engine stopped or disabled
     - Record dropped and counted.
   * - SLVERR or DECERR on a record write
     - Sticky error, engine stopped, interrupt.
   * - Counter request for an absent or expired key
     - Result with hit clear.
