Design review
=============

The plan of Loden-RL was reviewed before design work by reviewers who had
only the requirements and the plan, and again later from the plan alone. Each
row below is a case that failed on the plan, with its severity, the fix that
the design now has, and the test or run that covers it. Test names are those
of ``dv/tests.mk`` and of the top-level list ``dv/tests/tests.list``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A write-back entry is freed before a read issued earlier has merged, so
       a commit is lost. A commit that writes a whole row overwrites another
       key's newer way.
     - high
     - Banks are four way-wide RAMs and a write updates one way. Pool entries
       are per way, merge later commits, and stay visible until every earlier
       read has returned.
     - ``ldn_ctr_bank`` (two keys in one row around a write-back),
       ``ldn_ctr_path`` (distinct keys in one row), top-level ``shared_row``,
       and the counter pipeline model, where removing the drain time gives a
       counterexample.
   * - R2
     - A stale way is reused by a new key while the old key, reading the
       same row image a cycle later, still hits it.
     - high
     - The hazard unit overlays the youngest tag and policy of every way in
       flight before the tag compare.
     - ``ldn_ctr_path`` (stale way taken by another key) and the counter
       pipeline model, where removing the overlay gives a counterexample.
   * - R3
     - The scrubber's read-modify-write races a commit and clears a live
       way.
     - high
     - A scrub travels through the pipeline as a slot, so it sees the
       youngest way and its clear is ordered with commits.
     - ``ldn_ctr_path`` (scrub of an expired and a live way next to requests
       in flight) and the counter pipeline model.
   * - R4
     - A denied key leaves zero counts, another key takes its way, and the
       first key sends a second record in one window. A hot key crossing
       its limit sends one record per request in flight.
     - high
     - A valid bit per way, allocation kept whatever the verdict, and the
       event-sent bit forwarded in the commit loop like the count.
     - ``ldn_ctr_path`` (exactly one record, two cases) and top-level
       ``exhaustion_records``.
   * - R5
     - A control request while the block is disabled never gets a slot and
       hangs the register port.
     - high
     - The disable hold applies to beats only.
     - ``ldn_ingress`` (control requests while disabled) and top-level
       ``disabled_control``.
   * - R6
     - Anchor writes queue behind lookups, a copy falls two windows behind,
       and register policy writes land at an unpredictable request.
     - high
     - Two anchor copies per tier written alternately, a stolen slot for
       every policy command, ``T_done`` only after the pass's writes land.
     - ``ldn_policy`` (steady run across ten boundaries at full rate, and
       rewrites under traffic) and top-level ``policy_rewrite``.
   * - R7
     - Holds after acceptance break the fixed latency.
     - high
     - Every hold is ``s_req_tready`` low, decided before acceptance, with
       space reserved at acceptance.
     - Every top-level test checks the latency of every decision;
       ``ldn_ingress`` checks the stage of every output.
   * - R8
     - Prev-window terms rounded one at a time make a straddling request's
       decision depend on spacing.
     - high
     - Terms kept at full width and rounded once, with two headroom
       candidates selected at commit.
     - ``ldn_ctr_path`` (straddle with one to six slots ahead and gaps of
       zero to seven cycles, limit at the exact bound) and top-level
       ``hot_key_straddle``.
   * - R9
     - The initialization pass wipes table writes made just after reset.
     - medium
     - Table commands wait until initialization is done.
     - ``ldn_policy`` (command waiting for initialization), ``ldn_csr``
       (command before ``init_done``) and top-level ``reset_traffic``.
   * - R10
     - A read-modify-write of statistics on one RAM caps random policies at
       half rate.
     - high
     - Sixteen banks per tier with merge pools reserved at acceptance.
     - ``ldn_stats`` (random and hot policies at one slot per cycle with no
       hold).
   * - R11
     - Denials produce up to three records per cycle, more than the DMA
       carries.
     - medium
     - A record queue reserved at acceptance slows intake.
     - ``ldn_event`` (three records in every slot, none lost).
   * - R12
     - Write-back space per bank is too small for random keys.
     - medium
     - One pool per tier reserved at acceptance.
     - ``ldn_ctr_bank`` (random traffic) and top-level ``throughput_random``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Stale ways of another policy block a set, and whether the scrubber
       has passed decides the verdict.
     - high
     - Each way holds a coarse expiry time, the start of its window plus two
       windows. An expired way of any policy is free and rolls to zero, so the
       scrubber's timing cannot change a decision.
     - ``ldn_ctr_path`` (expired ways of another policy are free).
   * - S2
     - The scrubber skips a row that always has a request in flight, so its
       idle ways are never cleared and epochs can wrap.
     - high
     - Scrubs are slots, never skipped, stolen when none was taken for
       131,072 cycles. Expiry makes an idle way free even before it is
       cleared.
     - ``ldn_ingress`` (scrub cadence when idle and under full traffic) and
       ``ldn_ctr_path`` (scrub).
   * - S3
     - The anchor RAMs cannot take 8,192 writes and 4,096 lookups in one
       pass when every policy falls due at once.
     - high
     - Two policies per anchor row, a row written to one copy and then the
       other.
     - ``ldn_policy`` (all 4,096 policies due in one pass under full-rate
       lookups).
   * - S4
     - A gate pass moves anchors under requests already in flight, and a
       policy write during the pass restarts windows at a stale time.
     - high
     - The pass waits for lookups in flight, and beats and stolen slots wait
       from the gate beat to the end of its pass, also when the block has
       been disabled since. Since the registered time gate, the gate beat is
       accepted at once and decided by the rule of its own pass.
     - ``ldn_policy`` (commands meeting a gate pass), ``ldn_ingress`` (gate
       pass with stolen slots pending) and top-level ``disable_in_pass`` and
       ``gate_pending``.
   * - S5
     - Whether a policy advances or restarts after a time jump depends on
       the sweeper's position.
     - high
     - Windows behind are counted from the window that contains ``now``.
     - ``ldn_policy`` (jumps of two to four windows, one nanosecond either
       side of four, counted from ``now``'s window) and top-level
       ``window_gap``.
   * - S6
     - The event queue reserves three records per request but takes one
       write per cycle, so a burst of triple denials loses records.
     - medium
     - One record queue per tier with its own reservation, writes ahead of
       the DMA's reads, merged in request order at the DMA.
     - ``ldn_event`` (three records in every slot).

Third review: coalesced event bursts
------------------------------------

The change from one burst per record to bursts of up to eight records was
reviewed in the same way. Each case below was worked through a plain plan
of one burst buffer that fills to eight records and is then sent, and each
fix is part of the specification of the host port.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A lone record under light traffic waits in a burst that fills to
       eight, so the host never sees it while no other key is denied.
     - high
     - A burst closes when no further record is ready and the W channel has
       no beat of an earlier burst left, so a lone record leaves at once as a
       two-beat burst.
     - ``ldn_event`` (bursts of every length) and top-level
       ``burst_lengths``.
   * - E2
     - With a ring of four records at a 4 KB base, a burst of eight writes
       four records past the ring's end, over host memory that the driver
       never gave the block.
     - high
     - A burst is cut at the ring's last slot and at the last byte of every
       4 KB page.
     - ``ldn_event`` (wrap cut, page cut), top-level ``burst_ring_wrap`` and
       ``burst_page_cut``, and the host memory model's burst checks.
   * - E3
     - An error response on one burst while two later bursts are answered
       OKAY: if the later bursts complete, ``PROD_INDEX`` passes records the
       host never received, and the driver reads stale slots as new.
     - high
     - The failed burst and every burst after it leave their records
       incomplete. ``PROD_INDEX`` stops before the failed burst, and later
       responses only drain the bus.
     - ``ldn_event`` (SLVERR and DECERR on an eight-record burst with
       others outstanding), top-level ``burst_error`` and the event proof.
   * - E4
     - A soft reset acknowledged once no AW is owed leaves a burst still
       filling in the buffer. It is sent after the indices are cleared, over
       ring slot 0 of the new ring.
     - high
     - The drain closes the burst being filled, sends every buffered burst
       in full and acknowledges only when every B response has returned.
     - ``ldn_event`` (soft reset with long bursts outstanding) and
       top-level ``burst_soft_reset``.
   * - E5
     - With one burst buffer, store and forward stops filling while a burst
       is sent, so a denial storm gets at most half the W channel, and the
       record reservations hold ``s_req_tready`` low.
     - medium
     - The buffer holds two bursts of eight records, one filling while the
       other is sent.
     - ``ldn_event`` (denial storm) and top-level ``burst_storm``.
   * - E6
     - In a one-tier denial storm each record needs one write and one read
       of its tier's single-port queue RAM, the whole port. Intake writes
       block the read-ahead, the burst buffer runs dry and bursts close at
       one or two records (0.846 W beats per cycle, found by the top-level
       storm test on the first burst RTL).
     - medium
     - Each record queue is two single-port banks, even and odd records, so
       a read of one bank runs beside a write to the other.
     - ``ldn_event`` (denial storm) and top-level ``burst_storm`` on the
       one-tier build.

Bucket policies
---------------

The plan for token-bucket and GCRA policies was reviewed in the same way,
from the requirements and the whole plan, before they were built. Each fix is
part of the specification of bucket policies. The ideal forms of the
reference model (an exact token bucket and a GCRA in real arithmetic) judge
every decision of every top-level test that uses a bucket policy, including
the mixed-type ``random`` runs of every build.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Token bucket, limit 100, W 100 ms, B 100, cost 100, idle key. A call
       at 99.99 ms restarts U to 199. The same key in the next cycle, in the
       next window, takes base plus pending costs (0 + 100), rolls to 0 and is
       admitted, so 200 are admitted where 101 are due.
     - high
     - A bucket pair across a boundary forwards U with the label bit of the
       slot that wrote it and compares it in the earlier window's frame
       (bound and drain plus ``limit``). Buckets never use the pending-cost
       path.
     - Top-level ``bucket_boundary`` (default and one-tier builds),
       ``ldn_commit_bucket`` (previous-window forward), the bucket task of
       the counter path proof, and the ideal forms in ``random``.
   * - B2
     - U saturating at 2^24 - 1 with limit 2^24 - 1 and B 1,000,000: after
       about 168,000 admits U sticks, and every call to the boundary is
       admitted.
     - high
     - U is held unsaturated in 25 integer and 10 fraction bits across the
       entry's two count fields.
     - Top-level ``bucket_large``.
   * - B3
     - Rewriting ``limit`` with W kept admits a drained bucket's whole burst
       at once, or locks a calling key out for several windows.
     - high
     - A write that changes the type, or a bucket policy's W, ``limit`` or
       B, restarts the policy's windows with the label advanced by 3.
     - ``ldn_policy`` (restart cases) and top-level ``bucket_rewrite``
       (default and no-statistics builds).
   * - B4
     - GCRA with D rounded down where it enters U admits a call that the
       real GCRA denies by 1/128 of a call.
     - high
     - D is rounded up where it enters U and down where it is subtracted,
       from a product bound above and below.
     - ``ldn_interp`` (both roundings against exact arithmetic), top-level
       ``bucket_gcra_fraction``, and the ideal GCRA check on every request.
   * - B5
     - The reset time as ``level x W / limit`` reports 3,600 s where the
       bucket refills 1 s later.
     - high
     - The reset time is ``ceil(U x W / limit) - elapsed`` with ``W /
       limit`` from the policy write, in two more post-commit stages for
       every type.
     - Top-level ``bucket_reset_time`` and ``ldn_commit_bucket``.
   * - B6
     - A cost above B on a drained bucket passes the bound and leaves the
       level above B.
     - medium
     - The bit ``c <= B`` is ANDed into each bucket tier's result.
     - Top-level ``bucket_cost_above_burst`` and ``ldn_commit_bucket``.
   * - B7
     - A token-bucket drain from the rounded-down product lands below the
       integer grid at grid instants, so an integer-grid model disagrees.
     - medium
     - The token bucket is defined by its fixed-point rule, which never gives
       a token before its instant. The exact grid checks only that nothing
       is admitted early.
     - Top-level ``bucket_grid`` and the ideal token-bucket check.

Accepted without change: tokens of a token-bucket policy arrive on a tick
shared by every key of the policy, B is at most ``limit``, any rewrite of a
bucket policy's fields refills its buckets, and the reset time is the time
until the bucket is full rather than a retry-after.

Bucket amendment and retry-after
--------------------------------

The first release of the bucket policies had to list three limits: an idle
GCRA key took only B - 1 calls at one instant, a call of cost 0 on a full
bucket was denied, and a call made when ``reset_ns`` ended could meet a
bucket that had not quite drained. The amendment that removes them and the
plan for the ``retry`` field of the decision were reviewed together, from
the requirements and the whole plan, and the rows below are the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Two sliding-window tiers with W 1 s and a call of cost 5 at elapsed
       0.9 s. Tier 0 (limit 10, ``count_denied``, ``curr`` 5) allows and
       counts the call, and tier 1 (limit 10, ``curr`` 8) denies with
       ``h = -3``. From tier 1 alone the retry is 0.475 s. At that time tier 0
       holds ``prev`` 10, its estimate plus the cost is 12, and the retry is
       denied. Tier 0 needed 0.5 s into the next window.
     - high
     - On a denied request every enabled tier with a way computes its wait
       from its own state after the request, also a tier that allowed, and
       the largest wait is reported.
     - Top-level ``retry_tiers`` (default, no-event and no-statistics
       builds), with a ``count_denied`` tier that allows beside a denying
       tier for both policy types, top-level ``retry_replay``, and the
       model's replay of every denied decision.
   * - A2
     - GCRA, W 3,600 s, limit 3,600, B 10, idle key, ten calls at elapsed 0
       and an eleventh denied. One second later the drain subtracted from U
       is 1,023 steps of 2^-10 where 1,024 are due, so the call that the
       real GCRA allows is denied and the first allow is 2 ns later. The
       reported reset time of 10 s is early by the same cause.
     - high
     - The drain of both types is the exact floor of the real drain on its
       grid, and the same value enters U and is subtracted, so every time at
       or after the real-valued time conforms.
     - Top-level ``bucket_gcra_a2``, ``bucket_reset_replay`` and
       ``bucket_burst``, and the model's replay at ``reset_ns`` after every
       decision with a bucket tier.
   * - A3
     - GCRA, W 3,600 s, limit 2^24 - 1, one call at elapsed W - 2,080 ns. At
       the next window start the level is 0.98340 where the real GCRA has
       0.99031, below it by more than 2^-9, because the drain carried the
       error of the window's reciprocal (up to about 2^-7 of a call).
     - high
     - The policy write computes a drain rate wide enough that the estimate
       of the drain is below the exact value by less than one step, and an
       exact compare of ``elapsed x limit x 2^10`` with the upper candidate
       times W picks the floor. The GCRA level is then within 2^-10 of a
       call of the real value on both sides.
     - Top-level ``bucket_gcra_a3`` and ``bucket_token_grid``,
       ``ldn_interp`` (the drain against exact arithmetic), and the model's
       GCRA check on every call.
   * - A4
     - W 1 ms, limit 10^6, ``prev`` 999,999, ``curr`` 600,000, cost 1, denied
       at elapsed 500,000 ns. The real-valued estimate reaches the threshold
       at 600,000.6 ns and the design first allows at 600,001 ns, where the
       real-valued estimate is 0.4 below the threshold. No whole nanosecond
       could meet a closeness of 1/32 stated on the value of the estimate.
     - high
     - The bound is stated on the nanosecond grid. The reported time is no
       later than the first whole nanosecond at which the real-valued
       estimate is at most ``limit - c - 1/32``.
     - Top-level ``retry_sliding``, which contains this case, and the
       model's closeness check on every denied decision.
   * - A5
     - Key tier, W 1 ms, action deny, a row full of four keys of one policy
       written in window A. A fifth key of that policy at elapsed 0.9 ms is
       given no time, yet at the start of window A + 2 the ways are free and
       it is allowed.
     - high
     - A full set under action deny reports the earliest time at which a way
       of its row frees, from the ways' coarse expiry times and, for ways of
       the request's policy, the start of the window two after the way's
       epoch. No time is reported only for ``c > limit`` or ``c > B``.
     - Top-level ``retry_full_set`` (full sets of the request's policy and of
       other policies), replayed at the reported time.

With this amendment the fix of B4 (the drain rounded up where it enters U)
and the rule of B7 (a token never before its instant, within ``W / 2^31``
after it) give way to the exact drain. B4's case is still covered by the
ideal GCRA check, and B7's by ``bucket_grid`` and ``bucket_token_grid``,
which now require each token exactly at its instant.

The same review found two more faults in the plan of the field. In its first
format, values below 16,384 ns were coarser than 2^-10 of the value, so the
field became ``{exp[5:0], frac[9:0]}``, which is exact below 1,024 ns. The
wait of a late request is counted from the request's timestamp, because the
client does not see ``now``. Besides the tests in the rows, the model checks
every denied decision of every top-level test in two ways. It replays the
request at its timestamp plus the decoded ``retry`` on a copy of its state
and requires an allow, and it checks the closeness bound against the
real-valued earliest time.

One more fault came up while the field was built. As first planned, a tier
with a full set under action allow or mark added no wait, even when the cost
was above its limit or ``B``. Such a tier lets the cost through only until a
way of its row frees with time, and then denies it at every later time, so a
replay after that time was denied (cost 11, tier 0 at limit 10 under allow
on a row that frees 100,000 ns later, tier 1 denying with a wait of
651,563 ns). A cost above the cap of any enabled tier now gives no time. The
model test ``ldn_ref_retry_full_allow`` and the top-level ``retry_full_set``
cover the case.

Registered time gate, retry overflow and wildcard classification
----------------------------------------------------------------

The time gate decided after the handshake, the overflow case of the retry
field and the TCAM of wildcard classification were reviewed together, from
the requirements and the whole plan. Every row is built and tested. G3
belongs to the TCAM, which was added after the other four.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - W 1 ms, anchor label 10. A gate beat at 15.3 ms, four windows past
       the window of ``now``, takes label 14 and its way is written back
       while TREADY is low. A scrubber that compared the way's epoch with
       the stored label 10 would read it as 2^20 - 4 behind and clear it
       before the pass advances the policy, and the count would be lost.
     - high
     - A scrub clears a way only when it is valid and its coarse expiry,
       set from the start of its window plus 2W, has passed. The label is
       never read, so a way up to four labels ahead of its policy's stored
       label is live. No RTL change was needed, and the specification now
       states the rule.
     - ``ldn_ctr_path`` (ways one to five labels ahead kept, two and more
       behind cleared, on a copy with a label rule it fails),
       ``a_scrub_only_expired`` in the hazard checker, and top-level
       ``scrub_gate`` (the scrubbers moved onto the gate beats' rows).
   * - G2
     - The gate compare must run from TDATA through a 64-bit compare into
       the TREADY and grant registers in one cycle.
     - not a fault
     - TREADY is a register. The compare runs from the beat taken at the
       port into two registers only, the gate flag and the port's own copy
       of TREADY, which the whole-design layout fixes beside the timestamp
       pins. The internal TREADY, the grants and the scrubs are decided
       without it, and a choice made in a gate beat's cycle is withdrawn by
       the gate flag in the next cycle. No input reaches an output,
       ``rst_n`` included.
     - ``make elab`` (no input-to-output path in any build, and the row
       ``io-paths-planted``, which must find two planted ones),
       ``make pnr UNIT=ldn_ingress`` (the compare into ``tready_port_q``
       with 66.4 ps to spare at WC), and top-level ``tready_registered``.
   * - G3
     - A TCAM entry rewritten from tenant 5 to tenant 9 in the slot after a
       tenant-5 request. Written whole at the match stage, the request
       matches the old entry and selects the new profile.
     - medium
     - Each part lands when the write's slot passes the stage that reads
       it: value, mask and valid at the match stage (stage 2, two cycles
       after the grant), the profile at the select stage (stage 3).
     - ``ldn_classify`` (every pair of old and new key looked up in the slots
       just ahead of and just behind a rewrite, both ways round, and a
       rewrite that narrows the mask), ``a_tcam_key_slot`` and
       ``a_tcam_profile_slot`` in the classification checker, and top-level
       ``tcam_write_order`` (requests of the old and the new key around
       each write, whole old or whole new entry accepted and a mix
       rejected) and ``tcam_write_traffic`` (writes under full traffic).
   * - G4
     - ts 2^64 - 2^50 accepted, then a late beat at ts 0 denied on a 1 ms
       tier. The wait rounds up to exp 55, frac 0, worth 2^64, which a
       64-bit decode wraps to 0, so a carry test passes it and the field
       shows a time that can never be used.
     - low
     - The check is made in the code domain. ``2^64 - 1 - ts`` is encoded
       rounded down in an early stage, and the field holds no time when the
       wait's code is above it.
     - Top-level ``retry_late_overflow``, ``retry_late_sum`` (sums of
       exactly 2^64 - 1 and one more) and ``retry_late_beyond`` (waits of
       2^64 and above), ``ldn_ref_selftest`` and ``ldn_retry``.
   * - G5
     - 100,000 beats back to back with timestamps 1 us apart, a replay
       faster than real time. ``T_done`` trails ``now`` by 4 to 8 ms, so a
       gate beat comes about every 1,000 beats and the throughput falls to
       about 0.2.
     - low
     - The specification states that the gate fires without a pause only
       when the timestamps advance by more than 1 ms in about 8,200 cycles,
       and the throughput targets are stated for timestamps that advance no
       faster than real time.
     - Top-level ``throughput_random``, ``throughput_hot`` and ``one_bank``
       (timestamps at real time or slower) and ``gate_replay`` (1 us apart,
       0.1953 requests per cycle).

The same review found the gate's outcome sound, because a restart needs a
jump of more than three windows, which is always a gate beat, and whole
window advances keep the grid. Policy writes and control requests just before
a gate beat were also found sound.

Counter table match rule
------------------------

This fault was found in the released design rather than in a plan, and is
kept here with the same columns.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Key A's way 1 has expired, and way 0 below it holds key C of A's
       policy two windows old, so it is free to A alone. If the scrubber has
       cleared way 1 when A returns, A takes way 0 and evicts C, and a later
       key D of another policy finds way 1 free and is allowed. If the walk
       has not reached the row, A matches its expired way 1, C keeps way 0,
       and D finds a full set and is denied. The outcome depends on where
       the walk stands.
     - medium
     - An expired way is free and never matches, at the row read and from
       the writers in flight, for bucket tiers and counter requests alike,
       so a scrub does nothing that the next request would not do itself.
     - Top-level ``expired_scrub`` (the stream with the walk just ahead of
       the row and with the walk past it), ``ldn_ctr_path`` (expired own
       ways with and without scrubs, from the row and from writers ahead,
       on every policy type, and counter requests), ``ldn_ref_selftest``,
       and the assertion of ``ldn_hazard_checker`` that an expired way never
       matches.
