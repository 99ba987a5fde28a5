Policy unit
===========

``ldn_policy`` holds the 4,096 policies and keeps each policy's window anchor
current. For every slot it returns, per tier, the policy's static fields, the
label and start of the window that holds the slot's time, the elapsed time in
that window and the expiry of a counter way written in it. A sweeper walks the
anchors once every 4,096 cycles, and a time gate pass moves them across a jump
in time. The gate beat that starts such a pass finds its own windows by the
rule of the pass, so it never waits for it. Policy commands from the register window compute the reciprocal of
``W``, and for a bucket policy the rate ``W / limit`` and the drain rate
``limit / W``, with sequential dividers and take effect in one stolen slot.

The unit is built from these modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldn_policy``
     - Initialization pass, write port merge, restart fields table,
       submodules.
   * - ``ldn_policy_lookup``
     - Static and anchor tables of every tier, the label and elapsed pipeline.
   * - ``ldn_policy_sweeper``
     - Sweeper table, pass and gate control, the two-cycle row cadence.
   * - ``ldn_policy_advance``
     - Per-policy arithmetic of a sweeper or gate pass.
   * - ``ldn_policy_regs``
     - Register window, command sequence, stolen slot.
   * - ``ldn_policy_divider``
     - Restoring dividers for the reciprocal, the bucket rate and the drain
       rate.
   * - ``ldn_staged_adder``
     - Adder of every sum of stages 8 and 9, the low part in the first stage
       and the rest in the second.
   * - ``ldn_split_adder``
     - Carry-select adder, shared with the statistics unit, that adds the
       stage 8 part of every sum.
   * - ``ldn_policy_pkg``
     - Table row types, reset values, register offsets.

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
   * - ``lookup``
     - ``ldn_pol_if.policy``
     - Slot and policy indices at ``STAGE_POLICY_LOOKUP`` (5), results at
       ``STAGE_TIER`` (12).
   * - ``time_base``
     - ``ldn_time_if.policy``
     - ``now`` and the gate request with ``gate_ts`` and ``gate_now`` in,
       ``t_done`` and ``gate_busy`` out.
   * - ``regs``
     - ``ldn_reg_if.target``
     - The policy register window at ``0x3000``.
   * - ``steal``
     - ``ldn_steal_if.requester``
     - Stolen slot for policy commands.
   * - ``init_busy``
     - out
     - High from reset until every table is initialized.

Tables
------

Every table sits behind the single-port RAM wrapper. Anchors and sweeper
entries hold two policies per row (even index in the low half), so one row
write covers two policies. With the bucket and drain fields a static table
takes twelve 2048 x 39 macros (two deep, six wide) instead of eight, and the
restart fields table takes four.

.. list-table::
   :header-rows: 1

   * - Table
     - Rows x bits
     - Instances
     - Contents
   * - Static fields
     - 4,096 x 230
     - one per tier
     - ``policy_t``: limit, soft mark, ``W``, action, ``count_denied``,
       type, ``B``, reciprocal ``R``, shift ``s``, rate ``T``,
       ``rate_shift`` and ``drain_rate``.
   * - Anchors
     - 2,048 x 168
     - two copies per tier
     - Label ``A`` (20 bits) and start ``S`` (64 bits) of two policies.
   * - Sweeper table
     - 2,048 x 252
     - one
     - ``W``, ``A`` and ``S`` of two policies.
   * - Restart fields
     - 4,096 x 50
     - one
     - Type, limit and ``B`` as last written, for the restart rule.

An anchor row write goes to copy 0 of every tier in one cycle and to copy 1
in the next, and two row writes never overlap. A lookup reads copy 1 while
copy 0 is being written and copy 0 otherwise. When the copy 0 write of that
cycle hits the row the lookup reads, its data is forwarded, so a lookup always
sees the newest anchor and no anchor write waits for a lookup. The static
tables are written only in the cycle in which a stolen slot reaches the lookup
stage, which carries no lookup. The restart fields table is written with
every static write and read only by a write command, which reads it together
with the sweeper row, so its single port is never contended.

The lookup tables are placed as nine macro groups: the static table and the two
anchor copies of each tier. Every group has its own register stage for enable,
write enable, address and write data, which is placed beside its macros. The
writers' selects (``init_busy`` and the command state) therefore drive only
register inputs, and every macro pin is driven from a register of its own
group. Reads and writes both pass this stage, so every access reaches the
macros one cycle after the unit decides it and the order between reads and
writes is unchanged. The sweeper table has no such stage.

Lookup
------

The ingress presents ``lookup_valid``, the slot kind, the slot's ``ts_eff``,
the gate flag and one policy index per tier at stage 5, and ``lookup_now``
(the ``now`` before the last gate beat) from two cycles after that beat. Slots of kind ``OP_REQUEST``,
``OP_CTR_READ`` and ``OP_CTR_CLEAR`` read the tables. The other kinds read
nothing and their results are undefined, apart from ``result_now_coarse``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 5
     - Macro ports registered per group, forward check.
   * - 6
     - Static and anchor reads.
   * - 7
     - Copy, half and forward select on the read data, registered.
   * - 8
     - Low 16 bits of ``t - S``, ``t - S - W``, ``t - S + W``, ``S - W`` and
       ``S + W``. For the gate rule also ``now - S - W``, ``t - S - jW``
       (``j`` from 2 to 5, 46 bits) and ``S + jW`` (``j`` from 2 to 4). Each
       sum comes from carry-save form, with ``3W`` and ``5W`` as two
       operands.
   * - 9
     - The other 48 bits of every sum, in four 12-bit blocks added for both
       carries in. The window starts form their addends again from the
       stage 9 copies of ``S`` and ``W``.
   * - 10
     - Window select from the signs, then the low 20 bits of the expiry
       sum.
   * - 11
     - High 26 bits of the expiry sum.
   * - 12
     - Results.

A register read on the tier 0 port takes its fields from the read data in
stage 7.

With ``t`` the slot time, the window is chosen by two compares.

.. list-table::
   :header-rows: 1

   * - Condition
     - ``result_label``
     - ``result_win_start``
     - ``result_elapsed``
   * - ``t < S``
     - ``A - 1``
     - ``S - W``
     - ``t - S + W``
   * - ``S <= t < S + W``
     - ``A``
     - ``S``
     - ``t - S``
   * - ``t >= S + W``
     - ``A + 1``
     - ``S + W``
     - ``t - S - W``

``result_expiry`` is ``ceil((win_start + 2W) / 2^20) mod 2^26`` and
``result_now_coarse`` is ``floor(t / 2^20) mod 2^26``. ``result_pol`` is the
static entry as read. The choice is exact while ``S - W <= t < S + 2W``, which
the sweeper and the time gate keep true for every slot other than a gate
beat.

A gate beat applies the rule of its gate pass (see `Time gate pass`_) to the
anchor it reads, so that its results equal the anchor that the pass will
write. The window ``n`` of ``now`` is the anchor's, or the next one when
``now - S - W`` is not negative. ``k`` is the largest ``j`` from 0 to 4 with
``t - S >= jW``. A difference ``t - S`` of 2^45 or more is past every
multiple, and below that the 46-bit ``t - S - jW`` holds the sign.

.. list-table::
   :header-rows: 1

   * - Gate beat
     - ``result_label``
     - ``result_win_start``
     - ``result_elapsed``
   * - ``t < S_n + 4W``
     - ``A + k``
     - ``S + kW``
     - ``t - S - kW``
   * - ``t >= S_n + 4W``
     - ``A_n + 3``
     - ``t``
     - 0

The anchor a gate beat reads lies at or below the ``now`` before it, because
every pass before the gate pass used a reference time no later than that
``now``. The count from the window of ``now`` therefore gives the same
result whether or not the pass that was running had moved the anchor. Control
requests and counter reads keep the two-compare choice above.

Sweeper
-------

The sweeper reads one row every second cycle and writes it back when either
policy moved, so a pass takes 4,096 cycles. A pass has a reference time
``T``, the larger of ``now`` and the reference time of the previous pass,
taken when its first row is read. Each policy with ``S + W <= T`` advances by
one window (``A + 1``, ``S + W``). The next pass starts right after the last
row read of a pass. ``t_done`` becomes ``T`` in the cycle after the last row
has been written to copy 1, about ten cycles after that row's read. It
therefore never runs ahead of the anchors, and it never decreases.

A policy command pauses the sweeper for about 25 cycles. A paused pass
resumes where it stopped.

Time gate pass
--------------

The ingress pulses ``gate_req`` two cycles after a gate beat, with the beat's
``ts_eff`` on ``gate_ts`` and the ``now`` before it on ``gate_now``. The unit
registers the request, raises ``gate_busy`` in the next cycle and abandons a
normal pass at its next row. Every row of that pass is written by 12 cycles
after the request, and the gate beat has read its policies by then. The gate
pass reads its first row exactly 13 cycles after the request, with
``T = gate_ts``. For each policy:

#. The window ``n`` of ``gate_now`` is the anchor's, or the next one when
   ``gate_now >= S + W``.
#. ``k`` counts the boundaries ``S_n + jW`` (``j`` from 1 to 4) at or below
   ``T``.
#. When ``k`` is 4 the policy restarts (``S = T``, ``A = A_n + 3``).
   Otherwise it moves to window ``n + k``.

When the last row has landed, ``t_done`` becomes ``gate_ts`` and
``gate_busy`` falls in the same cycle. A normal pass starts right after the
last row read of the gate pass. The pass takes 4,096 cycles, and
``gate_busy`` falls 4,118 cycles after ``gate_req``, which is 4,120 cycles
after the gate beat's handshake.

The ingress grants no slot and takes no beat from the cycle after the gate
beat until ``gate_busy`` falls. The normal pass that is abandoned used a
reference time no later than ``gate_now``, because its time was taken before
``now`` moved to the gate beat.

Policy commands
---------------

A write of ``POL_CMD`` with bit 31 clear writes the staged policy. Table
commands issued while ``init_busy`` is high wait for the end of the
initialization pass.

#. The staged fields are checked. ``W`` outside 1 ms to 3,600 s, type 3, and
   a bucket type with ``B`` of zero or above ``limit`` give an error
   response, and nothing is written.
#. The divider computes ``R`` and ``s`` in 65 cycles, and ``T``,
   ``rate_shift`` and ``drain_rate`` alongside (see `Rate`_ and
   `Drain rate`_).
#. Once ``gate_busy`` is low, the sweeper is paused and drained and the
   policy's sweeper row and restart fields are read. The old ``S + W`` is
   formed and the restart rule below is evaluated.
#. ``steal.req`` rises. Counting the grant cycle as ``g``, ``now`` is sampled
   at ``g + 3`` and compared with the old ``S + W``.
#. At ``g + 5``, when the stolen slot reaches the lookup stage, the static
   entry of every tier and the restart fields are written. When the write
   restarts the policy, the anchor restarts at ``now`` with ``A_n + 3`` in
   copy 0 and in the sweeper table, and in copy 1 at ``g + 6``.
#. The response is presented at ``g + 7``, ``steal.req`` falls in the next
   cycle and the sweeper resumes.

A write restarts the policy when ``W`` changes, when the type changes, or
when the written type is token bucket or GCRA and ``limit`` or ``B``
changes. Other fields never restart it, and neither does ``B`` of a sliding
window, which is stored and read back but not used. Because the rule
compares against the fields last written, a refused write changes nothing
that a later write is compared with.

The divider still takes 65 cycles and the rest of the command is unchanged,
so the bucket and drain fields leave the write's response time as the Loden-RL
interface specification gives it in "Policies", for every policy type.

The ingress grants no slot from a gate beat until its pass ends, and the gate
pass needs the sweeper. A write that sees ``gate_busy`` before its grant
therefore drops ``steal.req`` and the pause and starts again from step 3 once
``gate_busy`` is low. This is the only case in which ``steal.req`` falls
before the response.

A write of ``POL_CMD`` with bit 31 set reads a policy. It waits while
``gate_busy`` is high, takes a stolen slot in the same way, reads tier 0 at
``g + 5`` and answers at ``g + 8``. The
staging registers receive the static fields, and ``POL_RECIP``, ``POL_LABEL``
and ``POL_START`` the reciprocal and the anchor. The anchor is the one that
the sweeper last set, so its window holds ``t_done`` or a later time up to
``now``.

The unit relies on two properties of the ingress. The grant cycle is a bubble
at the lookup stage, and ``now`` includes every slot accepted before the
grant by ``g + 3``.

Any offset that the register map does not name answers with
``rsp_error``. A write to a read-only register is ignored.

Reciprocal
----------

The dividend ``2^(p+32) - 1`` consists of ones, and its top ``p`` bits form
``2^p - 1``, which is below ``W``. The divider therefore starts from that
remainder and produces the 32 quotient bits in 64 cycles, one every two
cycles. The 44-bit subtraction of a step is split into 22-bit halves. The first cycle
registers the low half and its borrow, and the second finishes the high half
and takes the quotient bit. ``s`` is the leading-zero count of the 42-bit
``W``.

Rate
----

A bucket policy also needs ``T = ceil(W x 2^z / limit)`` with
``z = 31 + floor(log2(limit)) - floor(log2(W))`` and ``rate_shift = z + 10``.
The divider normalizes both operands, ``W`` to its top bit 41 (by ``s``) and
``limit`` to its top bit 23 (by its own leading-zero count ``m``). With those
values ``T = ceil(W' x 2^13 / limit')`` exactly, and ``rate_shift`` is
``23 - m + s``. Because ``limit'`` is at least 2^23, the top 23 bits of
``W'`` are below it and form the first remainder. The remaining 19 bits of
``W'`` and 13 zeros give the 32 quotient bits, one a cycle with a 25-bit
subtraction, and a remainder other than zero adds one. The quotient lies in
``(2^30, 2^32]``, so ``T`` has 33 bits and is 2^32 exactly when ``limit`` is
a power of two and ``W`` has enough ones below its top bit (for example
``W`` = 2^33 - 1 and ``limit`` = 1).

The rate division starts with the reciprocal, uses the shift ``s`` of the
same setup cycle and holds its result 36 cycles after the start, 30 cycles
before the reciprocal is done. The command stores ``T`` and ``rate_shift``
for a bucket type and zero for a sliding window. A limit of zero, which only
a sliding window may have, gives a meaningless quotient that is never stored.

Drain rate
----------

A bucket policy also needs the drain rate of the counter path,
``drain_rate = floor(limit x 2^(p+1+G) / W)``, where ``G`` is 10 for GCRA
and 0 for a token bucket. Because ``limit`` is below 2^24 and ``W`` is at
least ``2^p``, the result is below 2^35 and fills the 35-bit field. With the
normalized ``W'`` of the reciprocal, ``drain_rate`` equals
``floor(limit x 2^(42+G) / W')``. The dividend without its 35 low bits is
``limit x 2^(7+G)``, which is below 2^41 and therefore below ``W'``, so it
forms the first remainder. The 35 zero bits below it give the 35 quotient
bits, and the remainder stays below ``W'``.

A step subtracts ``W'`` from twice the remainder, which takes 43 bits. To
keep that carry chain out of one cycle without spending two cycles a step,
the subtraction is split at bit 21. The low half and its borrow are
registered in the cycle before the step, and the step finishes the 22-bit
high half and takes the quotient bit. In the same cycle the low half of the
next step is subtracted twice, once for each outcome of the current step, and
the quotient bit picks one. A step therefore takes one cycle, and the longest
path runs from the registered borrow through the 22-bit subtraction to the
select of the 42-bit remainder.

The drain division starts with the reciprocal, loads ``W'`` once ``s`` is
registered, forms the first low half in one setup cycle and holds its result
39 cycles after the start, 27 cycles before the reciprocal is done, for both
bucket types. The command stores ``drain_rate`` for a bucket type and zero
for a sliding window.

Synthesized alone at the slow corner (``make synth-unit
UNIT=ldn_policy_divider``), the divider gives 2,294 cells and meets the
1,739 ps clock by the layout estimate with 41 ps to spare on the rate step
and 61 ps on the drain step.

Initialization
--------------

After reset the unit writes every static entry, both anchor copies and the
sweeper table in parallel, one row a cycle, for 4,096 cycles. Every policy gets
limit 0, soft mark 0, ``W`` of 1,000,000 (``R`` = 2,251,799,813, ``s`` = 22),
action allow, ``count_denied`` 0, type sliding window, ``B`` 0, rate,
``rate_shift`` and ``drain_rate`` 0, ``A = 0`` and ``S = 0``. The restart
fields table gets the same type, limit and ``B``. The first pass starts in the next cycle. ``t_done`` and ``gate_busy`` are zero from reset.

Verification
------------

The unit testbench ``ldn_policy_tb`` plays the ingress and software. It
checks every result of every slot, and every register read, against a model
written from the interface specification. The model keeps each policy's
``A``, ``S`` and ``W`` and applies the restart rule and the write rule to the
request stream. It computes ``R``, ``T`` and ``drain_rate`` with 128-bit
integers from their definitions and cross-checks them with real arithmetic.
The test runs these phases in order, and you can run one alone with
``+TEST=NAME``.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it checks
   * - ``init``
     - Pass length, reset values of policies 0, 1, 2, 2047, 2048, 4094, 4095
       and random ones, first lookups.
   * - ``due``
     - Every policy on one grid crosses three boundaries under full-rate
       lookups. One pass must advance all 2,048 rows.
   * - ``range``
     - ``W`` of 0, 1, 999,999, 3,600 s + 1 and values that exceed 42 bits or
       3,600 s answer an error and write nothing. Unmapped offsets, a
       read-only write, byte strobes.
   * - ``recip``
     - ``R`` and ``s`` for 1 ms, 3,600 s, every power of two from 2^20 to
       2^41 with its neighbours and random values, by register and lookup.
   * - ``bucket``
     - Type and ``B`` read back, byte strobes on ``POL_FLAGS`` and
       ``POL_BURST``. Twelve refused writes (type 3, ``B`` of zero or
       ``limit + 1``, limit 0, ``W`` out of range with a bucket type) leave
       the policy unchanged, and edges such as ``B = limit`` are accepted.
       ``T`` and ``rate_shift`` for limit 1 and 2^24 - 1 at 1 ms and
       3,600 s, powers of two, five cases with ``T`` = 2^32 and random
       values, by lookup. ``drain_rate`` of both bucket types for limit 1,
       2^24 - 1 and a random limit, at 1 ms, 3,600 s and their neighbours,
       ``W`` = 2^k and 2^k - 1 (k = 20, 23, ..., 41), 2^41 + 1 and random
       ``W``, each followed by the same policy as a sliding window, which
       must give 0. Fourteen single-field writes against the restart rule
       with the exact label and start read back, then 40 bucket rewrites
       under full-rate lookups and control slots.
   * - ``boundary``
     - Timestamps one below, on and one above three boundaries of six
       policies, with late timestamps in between.
   * - ``steady``
     - 100,000 cycles of full-rate lookups across ten boundaries, with late
       timestamps and 48 policies of six window lengths.
   * - ``gate``
     - Gate beats 1, 2, 3 and 4 windows ahead and just below and above, up to
       ten hours, taken one window past most anchors, so that the count starts
       from the window of ``now``. The three tiers of each gate beat read
       policies of different ``W``. Every gate beat's lookup is compared with
       the model, which applies the restart rule and counts whole windows by
       division. A beat 1 ns below ``T_done + 1 ms`` and one on it, and every
       hold exactly 4,120 cycles long with ``t_done`` at the gate beat's time.
   * - ``rewrite``
     - 40 writes of a policy under full-rate lookups and control slots, ``W``
       changes one window past the anchor, read and write commands with a gate
       beat taken zero to two cycles before their slot request, and the exact
       restart at ``now``.
   * - ``reset``
     - Reset in mid-pass and during a gate pass, a register write in the
       first cycle after reset, a command that waits for initialization.

The bound checker ``ldn_policy_checker`` asserts these properties in every
run.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - Copies
     - Outside initialization no cycle writes both copies, copy 1 repeats the
       copy 0 write of the cycle before, and no lookup reads a copy that is
       being written.
   * - Newest anchor
     - Every tier 0 read returns the newest anchor written to copy 0.
   * - Visits
     - Rows are read in order, and every row is read again within 4,096
       cycles, not counting pauses and the wait before a gate pass.
   * - Time base
     - ``t_done`` never decreases, and ``gate_busy`` falls with ``t_done``
       equal to the gate time.
   * - Gate beat
     - The gate pass starts 13 cycles after ``gate_req`` and 10 cycles after
       the gate beat's lookup, no slot is granted while ``gate_busy`` is high,
       and when ``gate_busy`` falls every anchor that the gate beat read
       equals the label and start of its lookup.
   * - Stolen slot
     - ``steal.req`` stays high until the response, unless a gate pass comes
       first. Static writes come exactly 5 cycles after a grant.
   * - Environment
     - No lookup during initialization, a gate pass or the stolen slot's
       lookup stage.

The bound checker ``ldn_policy_divider_checker`` asserts that the rate and
drain divisions are idle whenever the reciprocal is done, so the command takes
every result at that time. It also asserts that the drain division divides by
a normalized ``W'`` and that its partial remainder stays below ``W'``.

The test passes in the simulator and under Verilator on seeds 1 to 3. Run
alone at the slow corner with its RAM macros, as ``make pnr UNIT=ldn_policy``
synthesizes it, the unit gives 49,560 cells and 77 macros and meets the
1,739 ps clock by its own layout estimate with 23 ps to spare, on the window
select of the gate beat into ``label_c11``. The gate rule's sums and select
added about 9,500 cells. The kept blocks of stage 9 took the lookup alone
from 30,355 to 35,559 cells (``make synth-unit UNIT=ldn_policy_lookup``).
The layout of the unit alone (``make pnr UNIT=ldn_policy``) routes with no
open net and no router violation, the routed netlist is proved equal to the
RTL, and timing is met at both corners with hold repaired to a margin of 15
ps.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup slack
     - Hold slack
   * - WC
     - 78.3 ps
     - 38.6 ps
   * - BC
     - 658.2 ps
     - 4.3 ps

Two paths of the unit needed changes once the drain rate made the static
tables wider. In the layout the input ``now`` reached the compare with the
end of the old window too late, so a write command samples ``now`` into a
register and compares the sample a cycle later. In the whole design at 8,192
entries the low half of the window start subtract (``u_prev_start``) was
built as one ripple chain that missed the clock, so each part of every sum of
the lookup adds its upper half for both carries and picks one with the carry
of its lower half. The whole-design layout then still missed by 103 ps on a
window start add, from ``anchor_c8`` into the stage 9 register of the low
part, while the unit alone met it. The anchor registers load every adder of
a tier, so stage 8 now adds only the low 16 bits of each sum and stage 9 the
other 48, with the latency unchanged. In the layout of the unit alone every
stage 8 part then met with more than 220 ps to spare (about 100 ps before),
and the worst setup path of the unit was the stage 9 part of ``t - S`` into
``compare_c10`` (64.0 ps at WC).

After its clock tree the whole-design layout then missed by 79.8 ps at WC on
that stage 9 part, from ``start_c9`` into ``compare_c10``, where synthesis
had built the 48-bit add as one ripple chain. ``ldn_staged_adder`` now adds
the stage 9 part in four 12-bit blocks, each for a carry in of 0 and of 1,
and passes the carry up from block to block to pick the sums. The block sums
are kept through synthesis, so the longest chain of the stage is one block.
The latency and every output are unchanged. In the layout of the unit alone
(``make pnr UNIT=ldn_policy``) the lookup paths now have this setup slack at
WC:

.. list-table::
   :header-rows: 1

   * - Path
     - Setup slack, WC
   * - Into the ``t - S`` sum (``compare_c10``)
     - 302.4 ps
   * - Into any compare sum
     - 265.0 ps
   * - From ``start_c9`` into a window start sum
     - 381.6 ps
   * - Into any window start sum
     - 262.8 ps
   * - Into any stage 8 part
     - 253.5 ps
   * - Into the stage 11 registers of the window select
     - 196.9 ps

The worst setup path of the unit is now in the sweeper's gate pass
(``gate_now`` into ``now_diff_lo_a``). A formal comparison of the lookup
before and after the change, at one and three tiers, with the RAM read data
free in every cycle and both sides started from cleared registers, proved
every output and every RAM port equal in every cycle. The figures of the
whole design are in *Loden-RL implementation*, section *Results*.
