Loden-RL changelog
==================

Each section below is one change to Loden-RL, newest first, and the last is
release 1.0. A section says what changed at the ports and in the registers,
which checks the change passed and which figures were measured on it, each
with the make target that measured it. A revision is named by the commits
that recorded its figures, with their date. The README gives the figures of
the present revision.

Expired ways and composed port budgets
--------------------------------------

RTL of ``075be4d`` (2026-12-23).

A way whose expiry has passed is free and never matches, at the row read and
from the writers in flight, for every policy type and for counter requests.
Before, a request matched its own expired way and rolled it to zero, but took
the lowest free way once the scrubber had cleared it, so the scrubber's walk
could decide whether a later request found a full set. A counter read of an
expired way now returns hit clear whether or not it has been scrubbed.
Nothing else changes at the ports or in the registers.

The constraints give every input a minimum delay of 0 ps and every output one
of -30 ps, so what a receiving unit assumes at its inputs is what the sending
unit guarantees at its outputs, with 30 ps of skew between two units. Every
input is driven by ``BUFx2_ASAP7_75t_R`` and every output is loaded with
3 fF. With the real input drive, synthesis built the statistics sum as one
ripple chain, so the carry-select adder shared by the policy and statistics
units now keeps its part sums. The unused credit counter is gone from the
RTL.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - One request stream with the walk clearing an expired way before its
       key returns, and with the walk past the row
     - ``make test`` (``expired_scrub``, default and one-tier builds)
     - Both rows pass in both simulators, and both fail under Verilator with
       the hazard unit of ``4b11698``.
   * - Expired own ways at the row read and from writers ahead, on every
       policy type, counter requests of expired ways, and one stream with and
       without scrubs
     - ``make test`` (``ldn_ctr_path``)
     - Passes in both simulators, and fails with the hazard unit of
       ``4b11698``.
   * - Mutant rows on the hazard unit (M019 to M022, M024, M032, M040, M045)
     - ``dv/mutants/run.sh``
     - All killed.
   * - Sign-off layout and equivalence of every unit with the new
       constraints
     - ``make pnr``
     - All nine units pass and are proved equivalent. Worst setup 104.3 ps
       (WC, ``ldn_ctr_path``), worst hold 2.1 ps (BC, ``ldn_policy`` and
       ``ldn_event``).
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate at the high effort, 9 ps to
       spare (834,654 cells).
   * - Synthesized netlist at 8,192 entries, test ``smoke``
     - ``make gate``
     - Meets in the layout estimate at the default effort by 44 ps, and
       passes from zero and from X.

Registered ports
----------------

RTL of ``98f56cc`` (2026-12-23). The whole-design layout that ran to its end
is of ``6ce936e``, the same ports without the split stage-9 add.

Every output port is driven from registers, and no input reaches an output
through logic alone, ``rst_n`` included. ``ldn_reset`` holds one open register
per port group (request, decision, register port, host memory port and
``irq``). A group closes at the first edge that samples ``rst_n`` low and
opens with the units, at the second rising edge after the first edge that
samples ``rst_n`` high. The taken side of each port is its open register
ANDed with ``rst_n``, so a transfer at the first low edge is made on neither
side. The units no longer gate their port-facing readies and valids with
their own reset. The policy lookup adds the upper 48 bits of each sum in
stage 9 as four kept 12-bit blocks for both carries in, through one two-stage
adder module shared by the window start and compare sums. Nothing else
changes at the ports or in the registers.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - No input reaches an output in any build, with no allowance, and the
       check finds paths planted in a copy (an input and ``rst_n``)
     - ``make elab``
     - Passes in all four builds, and the planted row passes only when both
       planted paths are reported.
   * - Reset at every phase of traffic on every port: a register write with
       AW before W and W before AW, reads in flight, a full-rate request
       stream, a record burst with B outstanding, a decision held by TREADY
       low
     - ``make test`` (``reset_register_write``, ``reset_register_read``,
       ``reset_request_stream``, ``reset_host_burst``,
       ``reset_decision_held``)
     - Pass in both simulators, and each check fails on a forced fault in a
       copy of the testbench.
   * - The split lookup add against the lookup before it
     - A miter of the two lookups in SymbiYosys, 1 and 3 tiers, run from a
       scratch folder and not kept in the repository
     - Proved by k-induction, and fails on two planted faults.
   * - Mutant rows drawn on the changed lines (M058 to M066)
     - ``make mutants``
     - M058 to M063 and M066 killed, M064 and M065 proved equivalent.
   * - Sign-off layouts of the changed units
     - ``make pnr UNIT=ldn_ingress``, ``UNIT=ldn_csr``, ``UNIT=ldn_policy``
     - ``ldn_ingress`` 204.7 and 39.1 ps (setup and hold at WC), 464.1 and
       13.0 ps (BC). ``ldn_csr`` 536.4 and 55.2 ps, 866.2 and 20.4 ps.
       ``ldn_policy`` 78.3 and 38.6 ps, 658.2 and 4.3 ps. Every routed netlist
       proved equivalent.
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate at the high effort, 2 ps to spare
       (833,917 cells).
   * - Synthesized netlist at 8,192 entries, test ``smoke``
     - ``make gate``
     - Passes from zero and from X.
   * - Whole design at 8,192 entries
     - ``make pnr-full``
     - On ``6ce936e``: every net routed, no router violation, -31.3 ps of
       setup at WC into ``tready_port_q``, every other check met. On
       ``98f56cc``: stopped at the global route with congestion.

Time gate beside the pins
-------------------------

Figures recorded in ``317795b`` and ``76c05d9`` (2026-12-22). The RTL is
that of ``d2b2f86``.

The time gate compare is a four-way tree of greater and equal flags, kept
through synthesis, from the timestamp pins into two registers only: the gate
flag and a copy of TREADY that drives nothing but ``s_req_tready``. The
internal TREADY is the compare-free register ANDed with the gate flag, and a
grant, control request or scrub chosen in a gate beat's cycle is withdrawn by
the gate flag in the next cycle. The whole-design layout fixes both registers
beside the timestamp pins before global placement
(``syn/ldn_top_gate_place.tcl``). Nothing changes at the ports. A formal
comparison of the old and new slot logic showed every output equal, and the
checker asserts in every cycle that each copy equals what it mirrors. The
policy lookup adds the low 16 bits of each sum in stage 8 and the rest in
stage 9, and the policy and statistics units share one carry-select adder.
The implementation notes (section *Layout*) give the analysis of the path.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - TDATA moving in every cycle with TVALID low, including times far past
       the gate limit, with TREADY compared cycle by cycle with a round of
       still TDATA
     - ``make test`` (``tready_idle_tdata``, default and one-tier builds)
     - Both rows pass in both simulators, and fail on five forced faults of
       TREADY in a copy.
   * - The tree compare against the plain compare
     - ``make formal`` (``ldn_gate_compare``)
     - Passes, and fails on a wrong copy.
   * - Coded values of the register header (command targets, the TCAM target
       among them, policy types, overflow actions) against the specification
     - ``make lint``
     - Passes, and fails on wrong copies of the header or the specification.
   * - Statistics bench with counts past 2^16 in every tier
     - ``make test`` (``ldn_stats``)
     - Passes in both simulators.
   * - Mutant rows drawn on the changed lines (M054 to M057)
     - ``make mutants``
     - M054, M056 and M057 killed, M055 proved equivalent.
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate at the high effort, 37 ps to
       spare (829,452 cells, 188,503 registers). The default effort missed
       by 5 ps.
   * - Full design at 8,192 entries, synthesis step of the whole-design
       layout
     - ``make pnr-full``, ``make gate``
     - Meets in the layout estimate at the default effort, 15 ps to spare.
       The netlist passes ``smoke`` from zero and from X.
   * - Sign-off layout and equivalence of the changed units
     - ``make pnr UNIT=<unit>``
     - All pass and are proved equivalent, with setup slack at WC of 117.8 ps
       (``ldn_ingress``), 64.0 ps (``ldn_policy``) and 166.0 ps
       (``ldn_stats``). ``ldn_classify`` keeps its layout of the TCAM
       revision (447.1 ps).
   * - Worst path of the previous whole-design layout, split into cell and
       wire delay
     - ``make pnr-full`` (its corner report)
     - -600.4 ps after global route, with 1,421 ps in cells (about 470 ps of
       repeaters and a 17-gate carry chain) and 256 ps of wire.
   * - Layout of the whole design, 8,192 entries, with the compare tree and
       its registers fixed by the pins
     - ``make pnr-full``
     - Missed, not finished in two runs. Both reached the clock tree at
       -253.1 ps of setup at WC (total -6,197 ps), worst on the port-to-port
       path ``rst_n`` to ``s_axil_wready`` and, among register paths,
       -79.8 ps in the stage-9 add of the policy lookup. The gate compare was
       not among the worst paths. The first run, with hold repaired to
       25 ps, overflowed its global route with 34,902 hold buffers and was
       stopped. The second, at 15 ps, met hold at the clock tree and was
       stopped there for lack of time.

``.ci/run`` on a fresh clone of this logic with an empty home folder was
started once with six jobs. It had passed lint and 391 runs of the test step,
with none failed, when it was stopped. Its coverage, formal and mutant steps
and its two-core time were not measured. A two-core run started earlier was
spoiled when the machine's disk filled. ``make regress`` ran on the revision
before two testbench fixes (the watched register write paired with its W by
order, and the request driver kept from creating an idle-data object) and
failed only the two rows that those fixes mend, ``policy_write_time`` and
the one-tier row of ``bucket_stress_time``, both from a shifted random
stream. Both rows then passed in the simulator. Coverage and the mutant table
were not measured again, and neither were the Murphi models and ``make
accuracy``.

Wildcard classification
-----------------------

Figures recorded in ``3f7d239`` to ``c26fe9b`` (2026-12-22). ``VERSION``
reads ``0x00010003``.

The classification unit holds a TCAM of 256 entries beside the exact-match
table. An entry is a 40-bit value and care mask over ``{tenant, route,
method}``, a valid bit and a profile. A lookup takes an exact entry of way 0,
way 1 or the stash first, then the valid TCAM entry of lowest index whose
masked compare matches, then the default entry. The match of all 256 entries
and the priority encoder run at stage 2 and the profile select at stage 3,
beside the cuckoo lookup, so the latency (40 cycles) and the rate (one
decision per cycle) are unchanged. Software stages value, mask
(``CLS_MASK_TENANT``, ``CLS_MASK_ROUTE_METHOD``), profile and valid bit and
writes the entry with one ``CLS_CMD`` command of target 4 in a stolen slot,
also under traffic. Value, mask and valid land as the slot passes the match
stage and the profile as it passes the select stage, so a request sees the
whole old entry or the whole new one (design review G3). An index of 256 or
more, or a target of 5 to 7, answers SLVERR. Reset clears the valid bits and
the initialization pass zeroes every entry. ``CONFIG`` shows the TCAM in bit
11 and log2 of its size in bits 27:24. The interface specification (section
*Classification*) gives the rules and the front-end description the stages.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - Top-level TCAM tests: lookup order, overlapping entries, exact over
       TCAM over default, invalid entries, catch-all and one-bit masks, every
       index, traffic over the three kinds of profile, writes around requests
       of the old and new key (G3), writes under full traffic, refused
       commands, read-back, a write during initialization, reset in traffic
     - ``make test`` (CI)
     - 7 tests in 16 rows (default and one-tier builds). Every row passes in
       both simulators, 15 of them in ``make regress`` and the ``+hot_key``
       row alone.
   * - Decisions per cycle with wildcard profiles, a third each of exact,
       wildcard and default keys, and one hot key on a wildcard entry
     - ``make test`` (``tcam_traffic``, seeds 404 and 415)
     - 0.9998 in both (5,501 requests in 5,502 cycles of the measured
       stream), no TREADY hold, latency 40 on every decision.
   * - Classification unit bench with the TCAM, and a bench of the match and
       encoder at 256, 8 and 2 entries against a loop over the entries
     - ``make test`` (CI)
     - ``ldn_classify`` and ``ldn_cls_match`` pass in both simulators.
   * - Proofs of the encoder (lowest matching index, 0 without a hit) and of
       the match at 256 entries
     - ``make formal`` (CI)
     - Both pass, unbounded, and fail on wrong copies of their harnesses.
   * - Mutant rows drawn on the new lines (M051 to M053)
     - ``make mutants`` (CI)
     - Two killed, M052 proved equivalent.
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate, 11 ps to spare (846,482 cells,
       188,569 registers).
   * - Full design at 8,192 entries, synthesis step of the whole-design
       layout
     - ``make pnr-full``, ``make gate``
     - Meets 575 MHz in the layout estimate at the default effort, 3 ps to
       spare. The netlist passes ``smoke`` from zero and from X.
   * - Sign-off layout and equivalence of the classification unit
     - ``make pnr UNIT=ldn_classify``
     - Passes with 142,276 cells, worst setup 447.1 ps (WC) and worst hold
       19.6 ps (BC). The routed netlist is proved equivalent.
   * - Layout of the whole design, 8,192 entries, with the TCAM and the gate
       compare limited to the registers by the port
     - ``make pnr-full``
     - Missed. Every net is routed with no router violation. Worst setup is
       -405.0 ps at WC (121 ends, total -8,046 ps, against 465 ends and
       -31,666 ps before) and 45.7 ps at BC, worst hold 19.6 ps at WC and
       -0.8 ps at BC (one end). The worst path runs from the timestamp pins
       through the gate compare into ``tready_q``, which is placed 677 um
       from the pins. The routed netlist is not checked for equivalence.

With the TCAM, the grants, control requests and scrubs of the ingress are
chosen without the gate compare and withdrawn by a registered flag in the
cycle after a gate beat, which a formal comparison showed invisible at the
ports, and the whole design repairs hold to 15 ps. ``make pnr
UNIT=ldn_ingress`` passes with it (worst setup 95.4 ps, WC).

``.ci/run`` on a fresh clone of this logic, with an empty home folder and held
to two cores (``taskset -c 6,7``), passed in 74 minutes 2 seconds (lint 34 s,
test 3,059 s, elab 43 s, coverage 146 s, formal 798 s, mutants 361 s), one
minute inside the 75 minutes of the verification plan. 617 checks passed and
none failed. Coverage is 99.8% of lines (3,597 of 3,605) and 100.0% of
branches (918 of 918), with 127 of 128 cover points hit and the other one
waived, and the 51 mutant rows gave 43 killed, 6 proved equivalent and 2
waived. ``make regress`` ran on the revision before the last fixes of the
testbenches, with every one of the 214 top-level rows of that revision in both
simulators, and closed with 607 passed and 16 failed in 35 minutes on five
cores. Every failure came from two register benches (``ldn_csr``,
``ldn_csr_reduced``) and one top-level test (``bucket_reg_fields``) that still
expected ``VERSION`` 1.2 and the old ``CONFIG``, and from the coverage report
and mutant row (M017) that run those benches. They were corrected, and the
failed rows pass again in both simulators, as does the row ``tcam_traffic``
with ``+hot_key`` added after that run. The Murphi models and ``make
accuracy`` were not run again for this change.

Registered request handshake
----------------------------

Figures recorded in ``8be82d5`` (2026-12-22). ``VERSION`` is unchanged.

``s_req_tready`` is a register, ANDed only with the open-port term of reset,
and no path runs from any input but ``rst_n`` to an output port. A beat whose
timestamp is at or above ``T_done + 1 ms`` (a gate beat) is accepted like any
other. The compare is made on the accepted beat, and from the next cycle
``s_req_tready`` and every stolen slot are held for exactly 4,120 cycles, in
which the sweeper runs one pass with the gate beat's time. The gate beat is
decided with the windows that its pass will write (one to three whole windows
ahead of the window of ``now``, or the restart four or more windows ahead), so
its decision is the reference model's and its latency is the usual 40 cycles.
The pass always runs to its end, also when ``CTRL.enable`` falls. The gate
fires without a pause only when the timestamps run about 70 times faster than
real time. The interface specification (sections *Flow control and latency*
and *Time gate*) gives the rules. In release 1.0, ``s_req_tready`` came from
a register and the time gate compare of the presented timestamp.

Three smaller changes landed with it. The scrubber's rule is stated: it
clears a way only when its coarse expiry has passed and never reads a label,
so the ways of a gate beat, up to four labels ahead of their policy's stored
label, stay live. The ``retry`` field holds no time (all ones) when the
request's timestamp plus the decoded wait passes 2^64 - 1, decided on the
codes, so ``retry_late_overflow`` passes and has left the known issues. The
retry unit's seed table is a generated file of its own, its delay lines carry
only what is read (16,709 registers in ``make synth-unit UNIT=ldn_retry``,
18,743 before), and its long lane and encoder paths are split. The write-back
pool and the statistics sum were given timing margin, so the whole design at
8,192 entries synthesizes at the default effort.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - Directed gate tests: gate beats of each kind and type, tiers that
       advance and restart in one beat, ``T_done + 1 ms`` exactly and 1 ns
       below, late beats, commands pending at the gate beat, two gate beats
       one pass apart, the first beat after enable and initialization, a
       disable after a gate beat, ``s_req_tready`` against changing TDATA,
       and the hold and latency of every beat. The earlier gate tests were
       rewritten from the new specification.
     - ``make test`` (CI)
     - 6 new tests in 7 rows and 8 rewritten tests in 10 rows, every row
       passes in both simulators.
   * - Gate beats with the scrubbers moved onto their rows during the pass
       (G1)
     - ``make test`` (CI, ``scrub_gate``)
     - 2 rows (default and one-tier builds), both pass in both simulators.
   * - Retry field at the end of the timestamp range: sums of exactly
       2^64 - 1 and one more, waits of 2^64 and above
     - ``make test`` (CI, ``retry_late_overflow``, ``retry_late_sum``,
       ``retry_late_beyond``)
     - 3 tests in 5 rows (default and one-tier builds), every row passes in
       both simulators. The model self-test and the ``ldn_retry`` bench fail
       on planted faults of the rule applied to copies.
   * - Unit benches of the changed units
     - ``make test`` (CI)
     - ``ldn_ingress`` (both builds), ``ldn_policy`` (each gate beat's lookup
       against a division model), ``ldn_ctr_path`` (ways ahead of their label
       kept), ``ldn_retry`` (2,000 slots at the end of the range),
       ``ldn_ctr_bank`` and ``ldn_stats`` pass in both simulators.
   * - No input-to-output path but from ``rst_n``, every build
     - ``make elab`` (CI)
     - Passes, and fails on the revision before with ``s_req_tdata`` to
       ``s_req_tready``.
   * - Mutant rows drawn on the gate lines (M047 to M050)
     - ``make mutants`` (CI)
     - Four killed. M001 and M002 left the table with their lines.
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate, 5 ps to spare.
   * - Full design at 8,192 entries, synthesis step of the whole-design
       layout
     - ``make gate``
     - Meets 575 MHz in the layout estimate at the default effort, 18 ps to
       spare. The netlist passes ``smoke`` from zero and from X.
   * - Sign-off layout and equivalence of the changed units
     - ``make pnr UNIT=...``
     - ``ldn_ingress``, ``ldn_policy``, ``ldn_ctr_bank``, ``ldn_stats``,
       ``ldn_ctr_path`` and ``ldn_retry`` alone pass, each routed netlist
       proved equivalent, worst setup 73.5 ps (WC, ``ldn_policy``), worst
       hold 8.7 ps (BC, ``ldn_policy``).
   * - Layout of the whole design, 8,192 entries
     - ``make pnr-full``
     - Missed after one run. Every net is routed with no router violation.
       Worst setup is -331.4 ps at WC (465 ends) and 125.9 ps at BC, worst
       hold 23.9 ps at WC and -10.9 ps at BC (42 ends). The worst path runs
       from the request's timestamp pins through the gate compare into the
       grant registers of the stolen slots, and the worst register path from
       the tier 1 write-back pool to a counter bank macro (-290.7 ps). An
       earlier run on the same logic was stopped by a full disk. The routed
       netlist is not checked for equivalence.

``.ci/run`` on a fresh clone of this logic, with an empty home folder and held
to two cores (``taskset -c 6,7``) while a whole-design layout and the full
regression ran on the other six cores, took 70 minutes 50 seconds (lint 12 s,
test 2,721 s, elab 47 s, coverage 158 s, formal 916 s, mutants 396 s), within
the 75 minutes of the verification plan, so the two-core CI time left the
known issues. It closed with 574 passed and 1 failed. The coverage report
found a cover point of the ingress checker (``c_beat_disabled``) never hit,
which the registered handshake made unreachable and an assertion now forbids.
The point was dropped after the run, and ``make coverage`` on the revision
without it passed with 99.8% of lines, 100.0% of branches and 124 of 125
cover points hit, the other one waived. ``make regress`` on the same revision
(every one of the 199 top-level rows in both simulators, then coverage,
formal and mutants) closed with 582 passed and 1 failed, the same cover
point, in 47 minutes 28 seconds with three jobs on six shared cores. Its
two-core time was not measured. From this revision CI runs in the simulator
only the top-level rows marked ``sim`` in ``dv/tests/tests.list`` (one row for
every test, build and option set, 190 of 199), and ``make regress`` runs them
all. The 48 mutant rows gave 41 killed, 5 proved equivalent and 2 waived. The
Murphi models and ``make accuracy`` were not run again for this change.

Retry-after
-----------

Figures recorded in ``14457d2`` to ``ae698d1`` (2026-12-21). ``VERSION``
reads ``0x00010002``.

A denied decision carries ``retry`` in bits 127:112, which release 1.0
reserved as zero. It is the wait after the request's own timestamp after
which the same request would be allowed by every enabled tier, if no other
request reached the rows of its keys in between and no table or policy
changed. A late request's wait includes ``now - timestamp``, so a client adds
it to the timestamp it sent. The field is ``{exp[5:0], frac[9:0]}``, worth
``frac`` nanoseconds when ``exp`` is 0 and ``(1024 + frac) x 2^(exp - 1)``
nanoseconds otherwise, rounded up, so it is exact below 2,048 ns and at most
2^-10 of the value above. All ones means that no wait can allow the request,
which is the case when its cost is above the limit (or ``B``) of any enabled
tier. Allowed and marked decisions carry 0. ``CONFIG`` bit 10 shows the
field, and the register header has both.

Every enabled tier gives a wait from its state after the request, also a
tier that allowed and counted the denied call, and the largest is reported. A
sliding window waits for its estimate to fall to ``limit - c`` in this window
or the next, a bucket for its drain to reach ``B - c``, and a full set under
action deny for the first way of its row that frees with time alone. The wait
is never early, because the request presented at its timestamp plus the
decoded field, with nothing between, is allowed. It is also close: before
rounding, it is no later than the first whole nanosecond at which the
real-valued estimate is at most ``limit - c - 1/32`` (a bucket's real-valued
level at most ``B - c - 1/32``). The interface specification (section
*Retry-after*) gives every case as an exact integer formula and derives both
bounds.

The new unit ``ldn_retry`` runs one lane per tier behind the commit. A sliding
window divides by its previous count or, into the next window, by its count
after the request, through a reciprocal from a 256-entry seed table and two
Newton steps, which is never above the exact reciprocal and within 2^-32 of
it for every one of the 2^23 normalized divisors. The lanes have no feedback,
so the decision latency grew from 28 to 40 cycles, the same for every request
and type, and the throughput is unchanged.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - Directed tests of the field: each case of each policy type, design
       review cases A1, A4 and A5, late requests, cost 0, costs above the
       limit and ``B``, ``prev`` 0, ``curr'`` at 2^24 - 1, ``W`` of 1 ms and
       3,600 s, ``e`` of 0 and ``W - 1``, mixed types, the join choosing each
       tier, the largest value, and the field's rounding at 1,023, 1,024,
       2,047 and 2,048 ns
     - ``make test`` (CI)
     - 5 tests in 19 rows across the four builds (the tier test in the three
       builds with more than one tier), every row passes in both simulators.
       Each test fails on a planted off-by-one expected value.
   * - Directed tests of the field's corners, written from the specification
       alone: waits made of lateness up to 2047 x 2^53 ns, ``W`` of 2^41 with
       whole lanes, ``W`` of 3,600 s with the widest lane product, limit 0,
       the tier that allowed giving the largest wait, cost ``B`` against the
       reset time, the extreme bucket rates, rolled buckets, full rows of a
       token policy, coarse expiries that wrap, and disabled tiers
     - ``make test`` (CI)
     - 6 tests in 9 rows. 8 rows passed in both simulators.
       ``retry_late_overflow`` failed in both and was listed as a known
       issue. A call of timestamp 0 whose wait is one nanosecond above
       2047 x 2^53 got ``0xDC00``, as the encoding gives, which decodes to
       2^64, so the call could not be presented again. The specification did
       not yet say what the field holds when the timestamp plus the decoded
       wait passes 2^64 - 1. The registered handshake's revision added the
       rule (no time) and the test passes since.
   * - Replay at the top level: every denied request of random traffic on
       sliding-window and bucket policies presented again alone at its
       timestamp plus the decoded field
     - ``make test`` (CI, ``retry_replay``, default and one-tier builds)
     - Every replay allowed (198 of 2,000 requests replayed in the default
       build).
   * - Reference model: the field bit for bit, and on every denied decision
       with a time the rounding, each tier's never-early and closeness
       bounds, and a replay of the request at its timestamp plus the decoded
       field on a copy of the model's state
     - ``make test`` (CI, every top-level test)
     - No failed check. Under Verilator the top-level runs checked 346,718
       denied decisions, each with its replay. The model self-test fails on
       each of 4 planted faults of the field.
   * - Unit benches: the reciprocal over every one of the 2^23 normalized
       divisors and the divisor edges against exact division, and
       ``ldn_retry`` against a reference built on the model's lane, drain and
       encoder, with its promises
     - ``make test`` (CI)
     - ``ldn_retry_recip`` (42,943,421 checks) and ``ldn_retry`` (about
       235,000 checks a seed, three seeds) pass in both simulators.
   * - Proof that the reciprocal is never above the exact one, on the first
       and last seed intervals (2^15 divisors each)
     - ``make formal`` (CI)
     - Passes, and fails when the last Newton shift is cut by one. The whole
       range does not finish in the solver and rests on the exhaustive bench.
   * - Proof that the retry unit passes the commit's verdict to the decision
       beat exactly 12 cycles later, unchanged but for the field, which is
       zero unless denied (``ldn_retry_beat``, lanes with free outputs). The
       counter path's order proof checks the verdict at stage 27.
     - ``make formal`` (CI)
     - Passes by k-induction, and fails on three planted faults applied to
       copies.
   * - Latency from acceptance to decision, and distinct keys aimed at one
       bank
     - ``make test`` (every top-level test, and ``one_bank`` seeds 53 and 86)
     - 40 cycles on every decision with an empty decision queue, for every
       policy type. 0.7438 decisions per cycle in one bank with sliding
       windows and 0.7437 with the three types mixed.
   * - Six mutant rows drawn on the new lines (M041 to M046)
     - ``make mutants`` (CI)
     - Five killed, M042 proved equivalent with its out-of-range read
       resolved as zero.
   * - Retry against the real-valued earliest time, Poisson, on-off and ramp
       traffic, sliding windows and buckets
     - ``make accuracy``
     - No broken promise in 1,424,850 fields. The largest excess of the
       decoded field is 0.0046 of a call's time for buckets, and for sliding
       windows up to 1.2 calls' time at 3,600 s and 20.5 at 1 ms with
       ``limit`` 20,000, where a call's time is 50 ns and the field's
       rounding dominates.
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate, 22 ps to spare.
   * - Full design at 8,192 entries, synthesis step of the whole-design
       layout
     - ``make gate`` (the synthesis of ``make pnr-full``)
     - Meets 575 MHz in the layout estimate, 3 ps to spare, at the full
       synthesis effort (the default effort missed by 10 ps in a statistics
       path). The netlist passes ``smoke`` from zero and from X.
   * - Sign-off layout and equivalence of the retry unit and of the unit that
       holds it
     - ``make pnr UNIT=...``
     - ``ldn_retry`` alone and ``ldn_ctr_path`` pass, each routed netlist
       proved equivalent, worst setup 102.9 ps (WC, ``ldn_ctr_path``), worst
       hold 5.5 ps (BC, ``ldn_ctr_path``). ``ldn_ctr_path`` synthesizes at
       the full effort, because at the default effort it missed by under
       1 ps. ``ldn_ingress`` and ``ldn_csr``, which changed with the field,
       pass again.
   * - Layout of the whole design, 8,192 entries, run twice in the background
     - ``make pnr-full``
     - Missed. The first run left 47 router violations, most where more nets
       met than tracks in one area of M6, and gave no timing figure. The
       second, with half of M6 held back in the global route, routed every
       net with no violation and missed setup by 769.2 ps at WC and 211.4 ps
       at BC (worst hold 28.3 ps WC, 3.5 ps BC). The worst path ran from the
       request's timestamp pins through the write-time compare to
       ``s_req_tready``, and register paths of the counter banks' write-back
       pools missed at WC by up to 382 ps.

``.ci/run`` on a fresh clone of the revision before the last document changes,
with an empty home folder and held to six cores (``taskset -c 2-7``), passed
in 42 minutes 40 seconds: 549 checks passed and 0 failed, with the two runs of
``retry_late_overflow`` counted as known issues. Coverage is 99.7% of lines
and 99.8% of branches, with 122 of 123 cover points hit and the other one
waived. The eight proofs passed and the 46 mutant rows gave 39 killed, 5
proved equivalent and 2 waived. Held to two cores (``taskset -c 0,1``) beside
it, on the revision before the known issue was named as the results name it,
the same run took 102 minutes 57 seconds (lint 21 s, test 3,983 s, elab 1 s,
coverage 174 s, formal 1,415 s, mutants 583 s) with every check passed but the
two runs of that test and the coverage report that counted them. That is
inside the two hours at which CI is stopped and above the 90 minutes then
aimed at, and the known issues listed it. The unit builds then began to split
their large functions and to compile the testbench initial blocks without
optimization, and each simulation ran on one thread with the job counts
fitted to the cores, which took ``make test`` on two cores from 6,599 s to
3,983 s.

Exact bucket drain
------------------

Figures recorded in ``0657f2f`` (2026-12-21).

The drain of a bucket is the exact floor of the real drain on its grid:
``floor(elapsed x limit / W)`` whole tokens for a token bucket and
``floor(elapsed x limit x 2^10 / W)`` steps of 2^-10 of a call for GCRA. The
same value enters the bucket and is subtracted from it. A token bucket is
therefore an exact token bucket, with each token credited at the first
nanosecond at which it is due. An idle key of either type takes exactly ``B``
calls at one instant, a call of cost 0 on a full bucket conforms, and the
GCRA level is within 2^-10 of a call of a GCRA in real arithmetic on both
sides. The reset time of a bucket tier is a time at which the block itself
finds the bucket drained, so a call of cost up to ``B`` made then, with no
other call of the key between, conforms. The two limits of the first form left
the known issues.

The policy write computes a 35-bit drain rate beside the reciprocal of ``W``,
within the same response time (96 or 97 cycles). Per request, a product of the
elapsed time and the drain rate gives the floor or one below it, and an exact
compare of ``elapsed x limit`` with the candidate times ``W`` picks the floor.
The compare fits in the stages that the drain had, so the latency stayed at 28
cycles for every policy type. The static policy table is 35 bits wider. Three
paths that the closure runs found too slow after this change were mended in
the RTL, as the implementation notes describe.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - Directed tests of the exact drain: bursts of ``B`` at one instant,
       calls at the reset time, design review cases A2 and A3, token buckets
       at exact refill instants
     - ``make test`` (CI)
     - 5 tests in 10 rows (default and one-tier builds), every row passes in
       both simulators, and each test fails on a planted off-by-one expected
       value.
   * - Earlier bucket tests with the stricter expectations (exactly ``B`` at
       one instant, cost 0 on a full bucket, tokens at their exact instants,
       calls at the reset time)
     - ``make test`` (CI)
     - Every one of the 73 bucket rows passes in both simulators, and the
       changed tests fail on the RTL and model of the first form.
   * - Reference model: one exact drain, every token-bucket decision equal to
       an exact token bucket, GCRA level within 2^-10 of real arithmetic, and
       a replay of a call of cost ``B`` at the reset time after every
       decision with a bucket tier
     - ``make test`` (CI, every top-level test)
     - No failed check. The model self-test fails on each of 25 planted
       faults applied to a copy.
   * - Unit benches of the drain and the drain rate
     - ``make test`` (CI)
     - ``ldn_interp`` (D against exact arithmetic at edges, grid points and
       random values), ``ldn_policy`` (the drain rate at edge windows and
       limits) and ``ldn_commit_bucket`` pass in both simulators.
   * - Bounded proof that a bucket tier loses no update
       (``ldn_ctr_path_bucket``, depth 25), with one drain and its carry
       inside the proof
     - ``make formal`` (CI)
     - Passes, and fails on two planted faults applied to copies.
   * - Four mutant rows drawn on the new lines (M036 to M039), and M013 and
       M027 proved equivalent with their out-of-range reads resolved as zero,
       as both simulators resolve them
     - ``make mutants`` (CI)
     - All four killed. Every row of the table is killed, proved equivalent
       or waived.
   * - Over-admission against an exact token bucket and GCRA, Poisson,
       on-off and ramp traffic
     - ``make accuracy``
     - Token bucket equal to the exact form on every call. GCRA admits at
       most 11 more calls than the exact form in 1,309,675 (Poisson), and
       its level stays within 0.00098 of a call of exact.
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate, 24 ps to spare.
   * - Full design at 8,192 entries, synthesis step of the whole-design
       layout
     - ``make gate``
     - Meets 575 MHz in the layout estimate, 39 ps to spare. The netlist
       passes ``smoke`` from zero and from X.
   * - Sign-off layout and equivalence of the changed units
     - ``make pnr UNIT=...``
     - ``ldn_policy`` and ``ldn_ctr_path`` pass, each routed netlist proved
       equivalent, worst setup 65.6 ps (WC, ``ldn_policy``), worst hold
       9.8 ps (BC, ``ldn_ctr_path``). The first layout of ``ldn_policy``
       missed and was mended in the RTL.

``.ci/run`` on a fresh clone of this revision with an empty home folder passed
in 55 minutes on six cores, widened to eight after 30 minutes: 472 checks
passed and 0 failed. Coverage is 99.7% of lines and 99.6% of branches, with
122 of 123 cover points hit and the other one waived. Held to two cores
(``taskset -c 0,1``), on the revision before the last timing fix, the run was
stopped after 64 minutes inside ``make test`` with nothing failed. From the
two-core times of the other targets measured earlier it comes to about 105
minutes, above the 90 minutes then aimed at and inside the two hours at which
CI is stopped, and the known issues listed it until the registered
handshake's revision. The Murphi models and the whole-design layout were not
run again for this change.

Token-bucket and GCRA policies
------------------------------

Figures recorded in ``db18616`` to ``8c2a3a6`` (2026-12-21). ``VERSION``
reads ``0x00010001``.

A policy can be a token bucket or a GCRA besides a sliding window. Both admit
a burst of ``B`` calls (1 to ``limit``, written in ``POL_BURST``) and refill
at ``limit`` per ``W``, with the type in ``POL_FLAGS`` [9:8]. The token bucket
refills whole tokens on a tick shared by every key of the policy, and GCRA
drains each key continuously. The three types can be mixed across the tiers
of one request, a single hot key of any type still runs at one decision per
clock, and the decision reports a bucket tier's remaining burst and the time
until its bucket is full. A reserved type, or ``B`` of zero or above
``limit``, answers SLVERR. A write that changes the type, or a bucket
policy's ``W``, ``limit`` or ``B``, restarts the policy's windows. The
register header and the interface specification (section *Bucket policies*)
give the rules bit by bit.

To give the reset-time product of a bucket tier its stages, the decision
latency became 28 cycles for every policy type (26 in release 1.0).

This first form rounded the drain up where it entered the bucket and down
where it was subtracted, which left two specified limits: an idle GCRA key
took only ``B - 1`` calls at one instant, and a call made exactly when a
bucket's reset time ended could still be denied. The exact drain removed
both. The table gives the checks of this first form.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - Directed bucket tests (B1 to B7 of the design review, each type alone
       and mixed, edge values of ``B`` and ``W``, count-denied, full set,
       refused writes, write time)
     - ``make test`` (CI)
     - 15 tests in 20 rows across the four builds, every row passes in both
       simulators.
   * - Random traffic with a third of the policies buckets, in every build,
       every bucket call judged against an exact token bucket and GCRA
     - ``make test`` (CI)
     - The 7 ``random`` rows pass in both simulators, and no call is admitted
       that the exact form denies.
   * - Unit benches of the drain values, the commit loop and the policy
       fields
     - ``make test`` (CI)
     - ``ldn_interp``, ``ldn_commit_bucket``, ``ldn_ref_selftest`` and the
       bucket phase of ``ldn_policy`` pass in both simulators.
   * - Bucket tiers in records, statistics, the time gate, full sets, soft
       marks, type changes and edge costs
     - ``make test`` (CI)
     - 8 tests in 21 rows across the four builds, every row passes in both
       simulators.
   * - Policy registers of bucket policies: every field, type code and
       refused write, restart labels, answer times
     - ``make test`` (CI)
     - 5 tests in 13 rows, every row passes in both simulators.
   * - Register header and testbench map against the register tables of the
       interface specification
     - ``make lint`` (CI)
     - Passes, and fails on planted differences.
   * - Random stress: policies rewritten in traffic, hot keys with high
       costs, time jumps, back-pressure, the level bound
     - ``make test`` (CI)
     - 4 tests in 19 rows, every row passes in both simulators.
   * - Bounded proof that a bucket tier loses no update
       (``ldn_ctr_path_bucket``, depth 25)
     - ``make formal`` (CI)
     - Passes in five tasks, and fails on two planted faults applied to
       copies.
   * - Five mutant rows drawn on the new lines (M031 to M035)
     - ``make mutants`` (CI)
     - Four killed. M034 survives as an equivalent mutant and is waived with
       its reason.
   * - Bucket cover points (each type in each tier, drained,
       previous-window forward, count-denied cap, mixed types)
     - ``make coverage`` (CI)
     - All 16 hit.
   * - Decisions per cycle with the three types mixed (``+bucket_policies``),
       100,000 requests with random keys and with one hot key, and distinct
       keys aimed at one bank
     - ``make test`` (``throughput_random``, ``throughput_hot`` and
       ``one_bank``, seeds 84, 85 and 86)
     - 1.0000 with no hold after warm-up for random keys and for the hot
       key, and 0.7443 in one bank (0.7445 with sliding windows alone).
   * - Latency from acceptance to decision
     - ``make test`` (every top-level test)
     - 28 cycles on every decision with an empty decision queue, for every
       policy type.
   * - Over-admission against an exact token bucket and GCRA, Poisson,
       on-off and ramp traffic
     - ``make accuracy``
     - Token bucket never above the exact form. GCRA at most 3 calls in
       537,871 (0.0013%) and its level at most 0.0098 of a call above exact.
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate, 12 ps to spare.
   * - Full design at 8,192 entries, synthesis step of the whole-design
       layout
     - ``make gate`` (the synthesis of ``make pnr-full``)
     - Meets 575 MHz in the layout estimate, 17 ps to spare. The netlist
       passes ``smoke`` from zero and from X.
   * - Sign-off layout and equivalence of the changed units
     - ``make pnr UNIT=...``
     - ``ldn_ingress``, ``ldn_policy``, ``ldn_ctr_path`` and ``ldn_csr``
       pass, each routed netlist proved equivalent, worst setup 69.5 ps (WC,
       ``ldn_policy``), worst hold 8.3 ps (BC, ``ldn_policy``).
   * - Layout of the whole design, 8,192 entries
     - ``make pnr-full``
     - Met. Every net is routed with no router violation, worst setup
       28.4 ps (WC), worst hold 6.6 ps (BC). The routed netlist is not
       checked for equivalence.

``.ci/run`` on a fresh clone with an empty home folder passed on the revision
with the system, register and stress tests in 77 minutes on eight cores,
beside the whole-design layout on four threads: 446 checks passed and none
failed, with M013 and M027 reported as known issues (both later proved
equivalent with the exact drain). ``make test`` recorded 388 passing results
(the unit tests and 146 top-level runs, each in both simulators), and coverage
is 99.7% of lines and 99.6% of branches with 121 of 122 cover points hit and
the other one waived. The Murphi models were not run again for this
addition. The whole-design layout first stopped with 45 router violations.
With further router calls after the detailed route it routed every net with
no violation and met setup and hold at WC and BC, as the table gives.

Release 1.0
-----------

Figures recorded in ``df3097b`` and ``6440e3e`` (2026-12-20).

Release 1.0 holds the features that the README lists under *Release 1.0*.
Its decision latency is 26 cycles. ``s_req_tready`` comes from a register and
the time gate compare of the presented timestamp, and bits 127:112 of the
decision beat are reserved as zero. ``VERSION`` reads ``0x00010000``.

.. list-table::
   :header-rows: 1

   * - Check or figure
     - Make target
     - Result
   * - Lint of the four shipped builds
     - ``make lint`` (CI)
     - 8 passed.
   * - Unit and top-level tests, both simulators
     - ``make test`` (CI)
     - 220 passed, 0 failed (unit tests and 68 top-level runs, each in both
       simulators).
   * - Synthesis lint
     - ``make elab`` (CI)
     - 4 passed.
   * - Line, branch and cover point coverage
     - ``make coverage`` (CI)
     - 99.6% of lines, 99.4% of branches, 104 of 106 cover points hit and 2
       waived with their reasons.
   * - SymbiYosys proofs
     - ``make formal`` (CI)
     - 5 proofs pass.
   * - Mutants
     - ``make mutants`` (CI)
     - 25 of 30 killed, M003 and M030 proved equivalent, M005 waived with its
       reason. M013 and M027 survived and were listed as known issues. Both
       were proved equivalent with the exact drain.
   * - Decisions per cycle, 100,000 requests, random keys and one hot key
     - ``make test`` (``throughput_random``, ``throughput_hot``)
     - 1.0000, no hold after warm-up.
   * - Decisions per cycle, distinct keys aimed at one bank
     - ``make test`` (``one_bank``)
     - 0.744.
   * - Latency from acceptance to decision
     - ``make test`` (every top-level test)
     - 26 cycles on every decision with an empty decision queue.
   * - Estimate above the exact formula
     - ``make test`` (``random``, ``ldn_ctr_path``)
     - Never below, at most 0.0039 (top level) and 0.0141 (counter path,
       20,000 samples).
   * - Time gate hold after a 1 ms step
     - ``make test`` (``time_gate``)
     - 4,134 cycles.
   * - Record throughput in a denial storm, host accepting every beat
     - ``make test`` (``burst_storm``)
     - 1.0000 in the default and one-tier builds.
   * - Full design at 65,536 entries
     - ``make synth``
     - Meets 575 MHz in the layout estimate, 17 ps to spare.
   * - Full design at 8,192 entries
     - ``make pnr-full`` (synthesis step)
     - Meets 575 MHz in the layout estimate, 33 ps to spare.
   * - Sign-off layout and equivalence, unit by unit
     - ``make pnr``
     - All nine units pass, worst setup 117.0 ps (WC, ``ldn_policy``), worst
       hold 7.3 ps (BC, ``ldn_policy``), every routed netlist proved
       equivalent.
   * - Synthesized netlist, test ``smoke``
     - ``make gate``
     - Passes from zero and from X.
   * - Layout of the whole design, 8,192 entries
     - ``make pnr-full``
     - Missed. Every net is routed with no router violation in 78.5 minutes,
       setup is met at WC (29.9 ps) and BC, hold is met at WC and missed at
       BC by 2.3 ps on one macro data pin of ``ldn_event``.
   * - Murphi models
     - ``make model``
     - Both pass, no error found.
   * - Over-admission against an exact sliding log
     - ``make accuracy``
     - Runs and reports (it does not gate).

``.ci/run`` on a fresh clone with an empty home folder passed in 44 minutes 45
seconds on six cores beside a layout run. Held to two cores (``taskset -c
0,1``) it passed in 69 minutes 44 seconds, on the revision before the last two
design changes, against the two hours at which CI is stopped.
