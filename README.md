# Loden-RL

Loden-RL is a three-tier rate limiter for an API-gateway SmartNIC, written
in SystemVerilog. It takes one API call per clock from the
L7 engines, checks it against per-key, per-tenant and per-route quotas held in
hashed SRAM, and returns an allow, mark or deny decision a fixed number of
cycles later, in request order. Quota exhaustion is written to a ring in host
memory.

This revision is release 1.0 with three features added after it: token-bucket
and GCRA policy types, with one later change to them (the exact bucket
drain), the retry-after field of the decision, and wildcard classification
in a TCAM of 256 entries. A change between the last two made the request
handshake a register, with the time gate decided after it. The
features of the release are listed under *Features* and the checks it passed
under *Release 1.0*. The additions and the changes, each with the checks it
passed, are described under *Added after release 1.0*. The measured results are those of
this revision unless a row says otherwise.

```
             +-------------------------------------------------------------+
 s_req  ---> | ldn_ingress -> ldn_classify -> key templates, tier hashes   |
 (320 b)     |      |                 ldn_policy (labels, sweeper, gate)   |
             |      v                                                      |
             |  per tier: ldn_ctr_bank <-> ldn_hazard -> ldn_interp --+    |
             |                                                        v    |
             |                       ldn_commit (tiers joined, 1-cycle loop)|
             |                          |            |            |        |
             |                  ldn_retry (lanes)    |            |        |
             |                          |            |            |        |
             |                    egress queue   ldn_event    ldn_stats    |
             +--------------------------|------------|------------|--------+
                                        v            v            |
                                  m_dec (128 b)   m_axi (AXI4)    |
 s_axil (AXI4-Lite) ---> ldn_csr: ordered decoder, one child per window
```

## Features

These are the features of release 1.0.

- One decision per clock, fixed latency from acceptance to decision (26
  cycles in release 1.0, 40 cycles in this revision), in request order. The
  only stall is `s_req_tready`.
- The request port has no skid stage, so that latency counts from the
  handshake itself and stays fixed. In release 1.0 `s_req_tready` came from a
  register and the time gate of the presented timestamp. Since the registered
  handshake (see below) it is a register alone.
- Pipelined for 575 MHz in ASAP7 (see the results for what meets it).
- Up to three tiers (key, tenant, route), each a four-way set-associative
  counter table of 65,536 entries in eight single-port banks with a
  write-back pool that forwards.
- Sliding windows from 1 ms to 3,600 s estimated by two-bucket
  interpolation, rounded up so that the estimate is never below the exact
  formula and within 1/64 of a request.
- Atomic admission across tiers, closed in one cycle at the commit stage, so
  a single hot key runs at full rate.
- 4,096 policies with limit, window, soft-mark threshold, overflow action and
  an option to count denied calls; an 8K-entry cuckoo classification table
  with a stash and a default entry; 16 key templates and keyed hashes.
- Exhaustion records (one per key, tier and window) written to a host ring
  by an AXI4 write DMA in store-and-forward bursts of up to eight records,
  never across a 4 KB page or the ring's end. Per-policy 64-bit statistics
  with read-and-clear.
- AXI4-Lite register port with ordered responses and indirect access to
  every table. The C register header is `include/ldn_regs.h`.
- One synchronous reset, taken through a two-register pipeline with one copy
  per unit. Every port is closed from the cycle in which `rst_n` falls until
  the second edge after it rises.

`doc/interface.rst` specifies the ports and registers. The other documents in
`doc/` describe the units, the verification and the implementation.

## Running

| Command | What it does |
|---|---|
| `bash .ci/run` | The CI run: installs what it needs, then `make lint test elab coverage formal mutants`. |
| `make regress` | The full regression: the targets of `.ci/run` with every top-level row in the simulator as well (outside CI). |
| `make lint` | Verilator and slang on every shipped build, and a check that every top-level test and build keeps a row marked `sim`. |
| `make test` | Every unit test in the simulator and under Verilator, every row of `dv/tests/tests.list` under Verilator and the rows marked `sim` in the simulator, every checker bound. |
| `make elab` | Synthesis lint of every shipped build, and a check that no input but `rst_n` reaches an output through logic alone. |
| `make coverage` | Line and branch coverage and the cover points, from the Verilator runs of `make test`. |
| `make formal` | The SymbiYosys proofs. |
| `make mutants` | The mutant table, each row against its test. |
| `make model` | The Murphi models (outside CI, needs the Debian package `rumur`). |
| `make accuracy` | Over-admission against an exact sliding log, of the bucket policies against an exact token bucket and GCRA, and the retry field against the real-valued earliest time (outside CI). |
| `make synth` | Synthesis of the default build at 65,536 entries (outside CI). |
| `make pnr` | Sign-off layout unit by unit at 8,192 entries, with equivalence of each routed netlist (outside CI). |
| `make pnr-full` | Layout of the whole design at 8,192 entries (outside CI). |
| `make gate` | The `smoke` test on the synthesized netlist, from zero and from X (outside CI). |

The tool commands, their versions and which tool runs each step are in
`tools/README.rst`.

## Release 1.0

| Check | Make target | Result |
|---|---|---|
| Lint of the four shipped builds | `make lint` (CI) | 8 passed |
| Unit and top-level tests, both simulators | `make test` (CI) | 220 passed, 0 failed (unit tests and 68 top-level runs, each in both simulators) |
| Synthesis lint | `make elab` (CI) | 4 passed |
| Line, branch and cover point coverage | `make coverage` (CI) | 99.6% of lines, 99.4% of branches, 104 of 106 cover points hit and 2 waived with their reasons |
| SymbiYosys proofs | `make formal` (CI) | 5 proofs pass |
| Mutants | `make mutants` (CI) | 25 of 30 killed, M003 and M030 proved equivalent, M005 waived with its reason; M013 and M027 survived and were listed as known issues at the release, and both have since been proved equivalent (see the exact drain below) |
| Full design at 65,536 entries | `make synth` | meets 575 MHz in the layout estimate, 17 ps to spare |
| Sign-off layout and equivalence, unit by unit | `make pnr` | all nine units pass |
| Synthesized netlist, test `smoke` | `make gate` | passes from zero and from X |
| Murphi models | `make model` | both pass, no error found |
| Over-admission against an exact sliding log | `make accuracy` | runs and reports (it does not gate) |

`.ci/run` on a fresh clone with an empty home folder passed in 44 minutes 45
seconds on six cores beside a layout run. Held to two cores (`taskset -c
0,1`) it passed in 69 minutes 44 seconds, on the revision before the last
two design changes, against the two hours at which CI is stopped.

## Added after release 1.0

### Token-bucket and GCRA policies

A policy can now be a token bucket or a GCRA besides a sliding window. Both
admit a burst of `B` calls (1 to `limit`, written in `POL_BURST`) and refill
at `limit` per `W`, with the type in `POL_FLAGS` [9:8]. The token bucket
refills whole tokens on a tick shared by every key of the policy, and GCRA
drains each key continuously. The three types can be mixed across the tiers
of one request, a single hot key of any type still runs at one decision per
clock, and the decision reports a bucket tier's remaining burst and the time
until its bucket is full. A reserved type, or `B` of zero or above `limit`,
answers SLVERR. A write that changes the type, or a bucket policy's `W`,
`limit` or `B`, restarts the policy's windows. The register header and
`doc/interface.rst` (section *Bucket policies*) give the rules bit by bit.

To give the reset-time product of a bucket tier its stages, the decision
latency became 28 cycles for every policy type (26 in release 1.0). The
register `VERSION` reads `0x00010001`. Since the `retry` field of the
decision was added, the latency is 40 cycles (see `doc/interface.rst`,
section *Flow control and latency*).

This first form rounded the drain up where it entered the bucket and down
where it was subtracted, which left two specified limits: an idle GCRA key
took only `B - 1` calls at one instant, and a call made exactly when a
bucket's reset time ended could still be denied. The exact drain below
removes both. The table gives the checks of this first form.

| Check | Make target | Result |
|---|---|---|
| Directed bucket tests (B1 to B7 of the design review, each type alone and mixed, edge values of `B` and `W`, count-denied, full set, refused writes, write time) | `make test` (CI) | 15 tests in 20 rows across the four builds, every row passes in both simulators |
| Random traffic with a third of the policies buckets, in every build, every bucket call judged against an exact token bucket and GCRA | `make test` (CI) | the 7 `random` rows pass in both simulators, no call admitted that the exact form denies |
| Unit benches of the drain values, the commit loop and the policy fields | `make test` (CI) | `ldn_interp`, `ldn_commit_bucket`, `ldn_ref_selftest` and the bucket phase of `ldn_policy` pass in both simulators |
| Bucket tiers in records, statistics, the time gate, full sets, soft marks, type changes and edge costs | `make test` (CI) | 8 tests in 21 rows across the four builds, every row passes in both simulators |
| Policy registers of bucket policies: every field, type code and refused write, restart labels, answer times | `make test` (CI) | 5 tests in 13 rows, every row passes in both simulators |
| Register header and testbench map against the register tables of `doc/interface.rst` | `make lint` (CI) | passes, and fails on planted differences |
| Random stress: policies rewritten in traffic, hot keys with high costs, time jumps, back-pressure, the level bound | `make test` (CI) | 4 tests in 19 rows, every row passes in both simulators |
| Bounded proof that a bucket tier loses no update (`ldn_ctr_path_bucket`, depth 25) | `make formal` (CI) | passes in five tasks, and fails on two planted faults applied to copies |
| Five mutant rows drawn on the new lines (M031 to M035) | `make mutants` (CI) | four killed, M034 survives as an equivalent mutant and is waived with its reason |
| Bucket cover points (each type in each tier, drained, previous-window forward, count-denied cap, mixed types) | `make coverage` (CI) | all 16 hit |
| Over-admission against an exact token bucket and GCRA, Poisson, on-off and ramp traffic | `make accuracy` | token bucket never above the exact form, GCRA at most 3 calls in 537,871 (0.0013%), level at most 0.0098 of a call above exact |
| Full design at 65,536 entries | `make synth` | meets 575 MHz in the layout estimate, 12 ps to spare |
| Full design at 8,192 entries, synthesis step of the whole-design layout | `make gate` (the synthesis of `make pnr-full`) | meets 575 MHz in the layout estimate, 17 ps to spare; the netlist passes `smoke` from zero and from X |
| Sign-off layout and equivalence of the changed units | `make pnr UNIT=...` | `ldn_ingress`, `ldn_policy`, `ldn_ctr_path` and `ldn_csr` pass, each routed netlist proved equivalent, worst setup 69.5 ps (WC, `ldn_policy`), worst hold 8.3 ps (BC, `ldn_policy`) |

`.ci/run` on a fresh clone with an empty home folder passed on the revision
with the system, register and stress tests in 77 minutes on eight cores,
beside the whole-design layout on four threads: 446 checks passed and none
failed, with M013 and M027 reported as known issues (both proved equivalent since). `make test` recorded
388 passing results (the unit tests and 146 top-level runs, each in both
simulators), and coverage is 99.7% of lines and 99.6% of branches with 121
of 122 cover points hit and the other one waived. The Murphi models were not run again for this
addition. The whole-design layout (`make pnr-full`) first stopped with 45
router violations. With further router calls after the detailed route it
routes every net with no violation and meets setup and hold at WC and BC
(see *Measured results*).

### Exact bucket drain

The drain of a bucket is now the exact floor of the real drain on its grid:
`floor(elapsed x limit / W)` whole tokens for a token bucket and
`floor(elapsed x limit x 2^10 / W)` steps of 2^-10 of a call for GCRA. The
same value enters the bucket and is subtracted from it. A token bucket is
therefore an exact token bucket, with each token credited at the first
nanosecond at which it is due. An idle key of either type takes exactly `B`
calls at one instant, a call of cost 0 on a full bucket conforms, and the
GCRA level is within 2^-10 of a call of a GCRA in real arithmetic on both
sides. The reset time of a bucket tier is now a time at which the block
itself finds the bucket drained, so a call of cost up to `B` made then, with
no other call of the key between, conforms. The two limits of the first form
are gone from `dv/known_issues.txt`.

The policy write computes a 35-bit drain rate beside the reciprocal of `W`,
within the same response time (96 or 97 cycles). Per request, a product of
the elapsed time and the drain rate gives the floor or one below it, and an
exact compare of `elapsed x limit` with the candidate times `W` picks the
floor. The compare fits in the stages that the drain had, so the latency
stayed at 28 cycles for every policy type (40 since the retry field). The static policy table is 35 bits
wider. Three paths that the closure runs found too slow after this change
were mended in the RTL, as `doc/implementation.rst` describes.

| Check | Make target | Result |
|---|---|---|
| Directed tests of the exact drain: bursts of `B` at one instant, calls at the reset time, design review cases A2 and A3, token buckets at exact refill instants | `make test` (CI) | 5 tests in 10 rows (default and one-tier builds), every row passes in both simulators, and each test fails on a planted off-by-one expected value |
| Earlier bucket tests with the stricter expectations (exactly `B` at one instant, cost 0 on a full bucket, tokens at their exact instants, calls at the reset time) | `make test` (CI) | every one of the 73 bucket rows passes in both simulators, and the changed tests fail on the RTL and model of the first form |
| Reference model: one exact drain, every token-bucket decision equal to an exact token bucket, GCRA level within 2^-10 of real arithmetic, and a replay of a call of cost `B` at the reset time after every decision with a bucket tier | `make test` (CI, every top-level test) | no failed check; the model self-test fails on each of 25 planted faults applied to a copy |
| Unit benches of the drain and the drain rate | `make test` (CI) | `ldn_interp` (D against exact arithmetic at edges, grid points and random values), `ldn_policy` (the drain rate at edge windows and limits) and `ldn_commit_bucket` pass in both simulators |
| Bounded proof that a bucket tier loses no update (`ldn_ctr_path_bucket`, depth 25), with one drain and its carry inside the proof | `make formal` (CI) | passes, and fails on two planted faults applied to copies |
| Four mutant rows drawn on the new lines (M036 to M039), and M013 and M027 proved equivalent with their out-of-range reads resolved as zero, as both simulators resolve them | `make mutants` (CI) | all four killed; every row of the table killed, proved equivalent or waived |
| Over-admission against an exact token bucket and GCRA, Poisson, on-off and ramp traffic | `make accuracy` | token bucket equal to the exact form on every call; GCRA admits at most 11 more calls than the exact form in 1,309,675 (Poisson), and its level stays within 0.00098 of a call of exact |
| Full design at 65,536 entries | `make synth` | meets 575 MHz in the layout estimate, 24 ps to spare |
| Full design at 8,192 entries, synthesis step of the whole-design layout | `make gate` | meets 575 MHz in the layout estimate, 39 ps to spare; the netlist passes `smoke` from zero and from X |
| Sign-off layout and equivalence of the changed units | `make pnr UNIT=...` | `ldn_policy` and `ldn_ctr_path` pass, each routed netlist proved equivalent, worst setup 65.6 ps (WC, `ldn_policy`), worst hold 9.8 ps (BC, `ldn_ctr_path`); the first layout of `ldn_policy` missed and was mended in the RTL |

`.ci/run` on a fresh clone of this revision with an empty home folder passed
in 55 minutes on six cores, widened to eight after 30 minutes:
472 checks passed and 0 failed. Coverage is 99.7% of lines and 99.6% of
branches, with 122 of 123 cover points hit and the other one waived. Held to two cores
(`taskset -c 0,1`), on the revision before the last timing fix, the run was stopped after 64 minutes inside `make test`
with nothing failed. From the two-core times of the other targets measured
earlier it comes to about 105 minutes, above the 90 minutes aimed at and
inside the two hours at which CI is stopped, and `dv/known_issues.txt` listed
it until the registered handshake's revision. The Murphi models and the whole-design layout were not run again for
this change.

### Retry-after

A denied decision now carries `retry` in bits 127:112, which release 1.0
reserved as zero: the wait after the request's own timestamp after which the
same request would be allowed by every enabled tier, if no other request
reached the rows of its keys in between and no table or policy changed. A
late request's wait includes `now - timestamp`, so a client adds it to the
timestamp it sent. The field is `{exp[5:0], frac[9:0]}`, worth `frac`
nanoseconds when `exp` is 0 and `(1024 + frac) x 2^(exp - 1)` nanoseconds
otherwise, rounded up, so it is exact below 2,048 ns and at most 2^-10 of the
value above. All ones means that no wait can allow the request, which is the
case when its cost is above the limit (or `B`) of any enabled tier. Allowed
and marked decisions carry 0. `VERSION` reads `0x00010002` and `CONFIG` bit
10 shows the field; the register header has both.

Every enabled tier gives a wait from its state after the request, also a
tier that allowed and counted the denied call, and the largest is reported:
a sliding window waits for its estimate to fall to `limit - c` in this window
or the next, a bucket for its drain to reach `B - c`, and a full set under
action deny for the first way of its row that frees with time alone. The wait
is never early: the request presented at its timestamp plus the decoded
field, with nothing between, is allowed. It is also close: before rounding,
it is no later than the first whole nanosecond at which the real-valued
estimate is at most `limit - c - 1/32` (a bucket's real-valued level at most
`B - c - 1/32`). `doc/interface.rst`, section *Retry-after*, gives every case
as an exact integer formula and derives both bounds.

The new unit `ldn_retry` runs one lane per tier behind the commit. A sliding
window divides by its previous count or, into the next window, by its count
after the request, through a reciprocal from a 256-entry seed table and two
Newton steps, which is never above the exact reciprocal and within 2^-32 of
it for every one of the 2^23 normalized divisors. The lanes have no feedback,
so the decision latency grew from 28 to 40 cycles, the same for every request
and type, and the throughput is unchanged.

| Check | Make target | Result |
|---|---|---|
| Directed tests of the field: each case of each policy type, design review cases A1, A4 and A5, late requests, cost 0, costs above the limit and `B`, `prev` 0, `curr'` at 2^24 - 1, `W` of 1 ms and 3,600 s, `e` of 0 and `W - 1`, mixed types, the join choosing each tier, the largest value, and the field's rounding at 1,023, 1,024, 2,047 and 2,048 ns | `make test` (CI) | 5 tests in 19 rows across the four builds (the tier test in the three builds with more than one tier), every row passes in both simulators; each test fails on a planted off-by-one expected value |
| Directed tests of the field's corners, written from the specification alone: waits made of lateness up to 2047 x 2^53 ns, `W` of 2^41 with whole lanes, `W` of 3,600 s with the widest lane product, limit 0, the tier that allowed giving the largest wait, cost `B` against the reset time, the extreme bucket rates, rolled buckets, full rows of a token policy, coarse expiries that wrap, and disabled tiers | `make test` (CI) | 6 tests in 9 rows; 8 rows passed in both simulators on that revision. `retry_late_overflow` failed in both and was a known issue until the end-of-range rule of the registered handshake's revision: a call of timestamp 0 whose wait is one nanosecond above 2047 x 2^53 gets `0xDC00`, as the encoding gives, which decodes to 2^64, so it cannot be presented again and the never-early promise cannot hold; the specification does not yet say what the field holds when the timestamp plus the decoded wait passes 2^64 - 1 |
| Replay at the top level: every denied request of random traffic on sliding-window and bucket policies presented again alone at its timestamp plus the decoded field | `make test` (CI, `retry_replay`, default and one-tier builds) | every replay allowed (198 of 2,000 requests replayed in the default build) |
| Reference model: the field bit for bit, and on every denied decision with a time the rounding, each tier's never-early and closeness bounds, and a replay of the request at its timestamp plus the decoded field on a copy of the model's state | `make test` (CI, every top-level test) | no failed check; under Verilator the top-level runs checked 346,718 denied decisions, each with its replay; the model self-test fails on each of 4 planted faults of the field |
| Unit benches: the reciprocal over every one of the 2^23 normalized divisors and the divisor edges against exact division, and `ldn_retry` against a reference built on the model's lane, drain and encoder, with its promises | `make test` (CI) | `ldn_retry_recip` (42,943,421 checks) and `ldn_retry` (about 235,000 checks a seed, three seeds) pass in both simulators |
| Proof that the reciprocal is never above the exact one, on the first and last seed intervals (2^15 divisors each) | `make formal` (CI) | passes, and fails when the last Newton shift is cut by one; the whole range does not finish in the solver and rests on the exhaustive bench |
| Proof that the retry unit passes the commit's verdict to the decision beat exactly 12 cycles later, unchanged but for the field, which is zero unless denied (`ldn_retry_beat`, lanes with free outputs); the counter path's order proof checks the verdict at stage 27 | `make formal` (CI) | passes by k-induction, and fails on three planted faults applied to copies |
| Six mutant rows drawn on the new lines (M041 to M046) | `make mutants` (CI) | five killed, M042 proved equivalent with its out-of-range read resolved as zero |
| Retry against the real-valued earliest time, Poisson, on-off and ramp traffic, sliding windows and buckets | `make accuracy` | no broken promise in 1,424,850 fields; largest excess of the decoded field 0.0046 of a call's time for buckets, and for sliding windows up to 1.2 calls' time at 3,600 s and 20.5 at 1 ms with `limit` 20,000, where a call's time is 50 ns and the field's rounding dominates |
| Full design at 65,536 entries | `make synth` | meets 575 MHz in the layout estimate, 22 ps to spare |
| Full design at 8,192 entries, synthesis step of the whole-design layout | `make gate` (the synthesis of `make pnr-full`) | meets 575 MHz in the layout estimate, 3 ps to spare, at the full synthesis effort that this build now takes (the default effort missed by 10 ps in a statistics path); the netlist passes `smoke` from zero and from X |
| Sign-off layout and equivalence of the retry unit and of the unit that holds it | `make pnr UNIT=...` | `ldn_retry` alone and `ldn_ctr_path` pass, each routed netlist proved equivalent, worst setup 102.9 ps (WC, `ldn_ctr_path`), worst hold 5.5 ps (BC, `ldn_ctr_path`); `ldn_ctr_path` now synthesizes at the full effort, because at the default effort it missed by under 1 ps; `ldn_ingress` and `ldn_csr`, which changed with the field, pass again |
| Layout of the whole design, 8,192 entries, run twice in the background | `make pnr-full` | missed: the first run left 47 router violations, most where more nets met than tracks in one area of M6, and gave no timing figure; the second, with half of M6 held back in the global route, routed every net with no violation and missed setup by 769.2 ps at WC and 211.4 ps at BC (worst hold 28.3 ps WC, 3.5 ps BC), worst from the request's timestamp pins through the write-time compare to `s_req_tready`, with register paths of the counter banks' write-back pools at WC up to -382 ps |

`.ci/run` on a fresh clone of the revision before the last document changes,
with an empty home folder and held to six cores (`taskset -c 2-7`), passed in
42 minutes 40 seconds: 549 checks passed and 0 failed, with the two runs of
`retry_late_overflow` counted as known issues. Coverage is 99.7% of lines
and 99.8% of branches, with 122 of 123 cover points hit and the other one
waived. The eight proofs passed and the 46 mutant rows gave 39 killed, 5
proved equivalent and 2 waived. Held to two cores (`taskset -c 0,1`) beside
it, on the revision before the known issue was named as the results name it,
the same run took 102 minutes 57 seconds (lint 21 s, test 3,983 s, elab 1 s,
coverage 174 s, formal 1,415 s, mutants 583 s) with every check passed but the
two runs of that test and the coverage report that counted them. That is
inside the two hours at which CI is stopped and above the 90 minutes aimed
at, and `dv/known_issues.txt` listed it. The unit builds now split their large
functions and compile the testbench initial blocks without optimization, and
each simulation runs on one thread with the job counts fitted to the cores,
which took `make test` on two cores from 6,599 s to 3,983 s.

### Registered request handshake

`s_req_tready` is now a register, ANDed only with the open-port term of
reset, and no path runs from any input but `rst_n` to an output port. A beat
whose timestamp is at or above `T_done + 1 ms` (a gate beat) is accepted like
any other. The compare is made on the accepted beat, and from the next cycle
`s_req_tready` and every stolen slot are held for exactly 4,120 cycles, in
which the sweeper runs one pass with the gate beat's time. The gate beat is
decided with the windows that its pass will write (one to three whole windows
ahead of the window of `now`, or the restart four or more windows ahead), so
its decision is the reference model's and its latency is the usual 40 cycles.
The pass always runs to its end, also when `CTRL.enable` falls. The gate fires
without a pause only when the timestamps run about 70 times faster than real
time. `doc/interface.rst` (sections *Flow control and latency* and *Time
gate*) gives the rules, and `VERSION` is unchanged.

Three smaller changes landed with it. The scrubber's rule is now stated: it
clears a way only when its coarse expiry has passed and never reads a label,
so the ways of a gate beat, up to four labels ahead of their policy's stored
label, stay live. The retry field holds no time when the request's timestamp
plus the decoded wait passes 2^64 - 1, decided in the code domain, so
`retry_late_overflow` passes and has left the known issues. The retry unit's
seed table is a generated file of its own, its delay lines carry only what is
read (16,709 registers in `make synth-unit UNIT=ldn_retry`, 18,743 before),
and its long lane and encoder paths are split. The write-back pool and the
statistics sum were given timing margin, so the whole design at 8,192 entries
synthesizes at the default effort.

| Check | Make target | Result |
|---|---|---|
| Directed gate tests: gate beats of each kind and type, tiers that advance and restart in one beat, `T_done + 1 ms` exactly and 1 ns below, late beats, commands pending at the gate beat, two gate beats one pass apart, the first beat after enable and initialization, a disable after a gate beat, `s_req_tready` against changing TDATA, and the hold and latency of every beat; the earlier gate tests rewritten from the new specification | `make test` (CI) | 6 new tests in 7 rows and 8 rewritten tests in 10 rows, every row passes in both simulators |
| Gate beats with the scrubbers moved onto their rows during the pass (G1) | `make test` (CI, `scrub_gate`) | 2 rows (default and one-tier builds), both pass in both simulators |
| Retry field at the end of the timestamp range: sums of exactly 2^64 - 1 and one more, waits of 2^64 and above | `make test` (CI, `retry_late_overflow`, `retry_late_sum`, `retry_late_beyond`) | 3 tests in 5 rows (default and one-tier builds), every row passes in both simulators; the model self-test and the `ldn_retry` bench fail on planted faults of the rule applied to copies |
| Unit benches of the changed units | `make test` (CI) | `ldn_ingress` (both builds), `ldn_policy` (each gate beat's lookup against a division model), `ldn_ctr_path` (ways ahead of their label kept), `ldn_retry` (2,000 slots at the end of the range), `ldn_ctr_bank` and `ldn_stats` pass in both simulators |
| No input-to-output path but from `rst_n`, every build | `make elab` (CI) | passes, and fails on the revision before with `s_req_tdata` to `s_req_tready` |
| Mutant rows drawn on the gate lines (M047 to M050) | `make mutants` (CI) | four killed; M001 and M002 left the table with their lines |
| Full design at 65,536 entries | `make synth` | meets 575 MHz in the layout estimate, 5 ps to spare |
| Full design at 8,192 entries, synthesis step of the whole-design layout | `make gate` | meets 575 MHz in the layout estimate at the default effort, 18 ps to spare; the netlist passes `smoke` from zero and from X |
| Sign-off layout and equivalence of the changed units | `make pnr UNIT=...` | `ldn_ingress`, `ldn_policy`, `ldn_ctr_bank`, `ldn_stats`, `ldn_ctr_path` and `ldn_retry` alone pass, each routed netlist proved equivalent, worst setup 73.5 ps (WC, `ldn_policy`), worst hold 8.7 ps (BC, `ldn_policy`) |
| Layout of the whole design, 8,192 entries | `make pnr-full` | missed after one run on this revision: every net routed with no router violation, worst setup -331.4 ps at WC (465 ends) and 125.9 ps at BC, worst hold 23.9 ps at WC and -10.9 ps at BC (42 ends); worst from the request's timestamp pins through the gate compare into the grant registers of the stolen slots, and among register paths from the tier 1 write-back pool to a counter bank macro (-290.7 ps); an earlier run on the same logic was stopped by a full disk, and the routed netlist is not checked for equivalence |

`.ci/run` on a fresh clone of this revision's logic, with an empty home
folder and held to two cores (`taskset -c 6,7`) while a whole-design layout
and the full regression ran on the other six cores, took 70 minutes 50
seconds (lint 12 s, test 2,721 s, elab 47 s, coverage 158 s, formal 916 s,
mutants 396 s), within the 75 minutes aimed at, so `ci-two-cores` has left
the known issues. It closed with 574 passed and 1 failed: the coverage
report found a cover point of the ingress checker (`c_beat_disabled`) never
hit, which the registered handshake made unreachable and an assertion now
forbids. The point was dropped after the run, and `make coverage` on the
revision without it passed with 99.8% of lines, 100.0% of branches and 124
of 125 cover points hit, the other one waived. `make regress` on the same
revision (every one of the 199 top-level rows in both simulators, then
coverage, formal and mutants) closed with 582 passed and 1 failed, the same
cover point, in 47 minutes 28 seconds with three jobs on six shared cores.
Its two-core time was not measured. CI now runs in the simulator only the
top-level rows marked `sim` in `dv/tests/tests.list` (one row for every test,
build and option set, 190 of 199), and `make regress` runs them all. The 48
mutant rows gave 41 killed, 5 proved equivalent and 2 waived. The Murphi
models and `make accuracy` were not run again for this change.

### Wildcard classification

The classification unit now holds a TCAM of 256 entries beside the exact-match
table. An entry is a 40-bit value and care mask over `{tenant, route,
method}`, a valid bit and a profile. A lookup takes an exact entry of way 0,
way 1 or the stash first, then the valid TCAM entry of lowest index whose
masked compare matches, then the default entry. The match of all 256
entries and the priority encoder run at stage 2 and the profile select at
stage 3, beside the cuckoo lookup, so the latency (40 cycles) and the rate
(one decision per cycle) are unchanged. Software stages value, mask
(`CLS_MASK_TENANT`, `CLS_MASK_ROUTE_METHOD`), profile and valid bit and
writes the entry with one `CLS_CMD` command of target 4 in a stolen slot,
also under traffic. Value, mask and valid land as the slot passes the match
stage and the profile as it passes the select stage, so a request sees the
whole old entry or the whole new one (design review G3). An index of 256 or
more, or a target of 5 to 7, answers SLVERR. Reset clears the valid bits and
the initialization pass zeroes every entry. `CONFIG` shows the TCAM in bit 11
and log2 of its size in bits 27:24, and `VERSION` reads `0x00010003`.
`doc/interface.rst` (section *Classification*) gives the rules and
`doc/front_end.rst` the stages.

| Check | Make target | Result |
|---|---|---|
| Top-level TCAM tests: lookup order, overlapping entries, exact over TCAM over default, invalid entries, catch-all and one-bit masks, every index, traffic over the three kinds of profile, writes around requests of the old and new key (G3), writes under full traffic, refused commands, read-back, a write during initialization, reset in traffic | `make test` (CI) | 7 tests in 16 rows (default and one-tier builds), every row passes in both simulators (15 of them in `make regress`, the `+hot_key` row run alone) |
| Decisions per cycle with wildcard profiles: a third each of exact, wildcard and default keys, and one hot key on a wildcard entry | `make test` (`tcam_traffic`, seeds 404 and 415) | 0.9998 in both (5,501 requests in 5,502 cycles of the measured stream), no TREADY hold, latency 40 on every decision |
| Classification unit bench with the TCAM, and a bench of the match and encoder at 256, 8 and 2 entries against a loop over the entries | `make test` (CI) | `ldn_classify` and `ldn_cls_match` pass in both simulators |
| Proofs of the encoder (lowest matching index, 0 without a hit) and of the match at 256 entries | `make formal` (CI) | both pass, unbounded, and fail on wrong copies of their harnesses |
| Mutant rows drawn on the new lines (M051 to M053) | `make mutants` (CI) | two killed, M052 proved equivalent |
| Full design at 65,536 entries | `make synth` | meets 575 MHz in the layout estimate, 11 ps to spare (846,482 cells, 188,569 registers) |
| Full design at 8,192 entries, synthesis step of the whole-design layout | `make pnr-full`, `make gate` | meets 575 MHz in the layout estimate at the default effort, 3 ps to spare; the netlist passes `smoke` from zero and from X |
| Sign-off layout and equivalence of the classification unit | `make pnr UNIT=ldn_classify` | passes: 142,276 cells, worst setup 447.1 ps (WC), worst hold 19.6 ps (BC), routed netlist proved equivalent |
| Layout of the whole design, 8,192 entries, with the TCAM and the gate compare limited to the registers by the port | `make pnr-full` | missed: every net routed with no router violation, worst setup -405.0 ps at WC (121 ends, total -8,046 ps, against 465 ends and -31,666 ps before) and 45.7 ps at BC, worst hold 19.6 ps at WC and -0.8 ps at BC (one end); worst from the timestamp pins through the gate compare into `tready_q`, which is placed 677 um from the pins; the routed netlist is not checked for equivalence |

With the TCAM, the grants, control requests and scrubs of the ingress are
chosen without the gate compare and withdrawn by a registered flag in the
cycle after a gate beat, which a formal comparison showed invisible at the
ports, and the whole design repairs hold to 15 ps. `make pnr UNIT=ldn_ingress`
passes with it (worst setup 95.4 ps, WC).

`.ci/run` on a fresh clone of this revision's logic, with an empty home
folder and held to two cores (`taskset -c 6,7`), passed in 74 minutes 2
seconds (lint 34 s, test 3,059 s, elab 43 s, coverage 146 s, formal 798 s,
mutants 361 s), within the 75 minutes aimed at but with one minute to spare:
617 checks passed and none failed. Coverage is 99.8% of lines (3,597 of
3,605) and 100.0% of branches (918 of 918), with 127 of 128 cover points hit
and the other one waived, and the 51 mutant rows gave 43 killed, 6 proved
equivalent and 2 waived. `make regress` ran on the revision before the last
fixes of the test benches, with every one of the 214 top-level rows of that
revision in both simulators, and closed with 607 passed and 16 failed in 35
minutes on five cores. Every failure came from two register benches
(`ldn_csr`, `ldn_csr_reduced`) and one top-level test (`bucket_reg_fields`)
that still expected `VERSION` 1.2 and the old `CONFIG`, and from the coverage
report and mutant row (M017) that run those benches. They were corrected, the
failed rows pass again in both simulators, and so does the row
`tcam_traffic` with `+hot_key` added after that run. The Murphi models and
`make accuracy` were not run again for this change.

### Time gate beside the pins

The time gate compare is now a four-way tree of greater and equal flags,
kept through synthesis, from the timestamp pins into two registers only: the
gate flag and a copy of TREADY that drives nothing but `s_req_tready`. The
internal TREADY is the compare-free register ANDed with the gate flag, and a
grant, control request or scrub chosen in a gate beat's cycle is withdrawn by
the gate flag in the next cycle. The whole-design layout fixes both registers
beside the timestamp pins before global placement
(`syn/ldn_top_gate_place.tcl`). Nothing changes at the ports: a formal
comparison of the old and new slot logic showed every output equal, and the
checker asserts in every cycle that each copy equals what it mirrors. The
policy lookup adds the low 16 bits of each sum in stage 8 and the rest in
stage 9, and the policy and statistics units share one carry-select adder.
`doc/implementation.rst` (section *Layout*) gives the analysis of the path.

| Check | Make target | Result |
|---|---|---|
| TDATA moving in every cycle with TVALID low, including times far past the gate limit, with TREADY compared cycle by cycle with a round of still TDATA | `make test` (`tready_idle_tdata`, default and one-tier builds) | both rows pass in both simulators, and fail on five forced faults of TREADY in a copy |
| The tree compare against the plain compare | `make formal` (`ldn_gate_compare`) | passes, and fails on a wrong copy |
| Coded values of the register header (command targets, the TCAM target among them, policy types, overflow actions) against the specification | `make lint` | passes, and fails on wrong copies of the header or the specification |
| Statistics bench with counts past 2^16 in every tier | `make test` (`ldn_stats`) | passes in both simulators |
| Mutant rows drawn on the changed lines (M054 to M057) | `make mutants` | M054, M056 and M057 killed, M055 proved equivalent |
| Full design at 65,536 entries | `make synth` | meets 575 MHz in the layout estimate at the high effort, 37 ps to spare (829,452 cells, 188,503 registers); the default effort missed by 5 ps |
| Full design at 8,192 entries, synthesis step of the whole-design layout | `make pnr-full`, `make gate` | meets in the layout estimate at the default effort, 15 ps to spare; the netlist passes `smoke` from zero and from X |
| Sign-off layout and equivalence of the changed units | `make pnr UNIT=<unit>` | all pass and are proved equivalent: `ldn_ingress` 117.8 ps, `ldn_policy` 64.0 ps, `ldn_stats` 166.0 ps, `ldn_classify` 447.1 ps of setup at WC |
| Worst path of the previous whole-design layout, split into cell and wire delay | `make pnr-full` (its corner report) | -600.4 ps after global route: 1,421 ps in cells (about 470 ps of repeaters and a 17-gate carry chain) and 256 ps of wire |
| Layout of the whole design, 8,192 entries, with the compare tree and its registers fixed by the pins | `make pnr-full` | missed, not finished in two runs: both reached the clock tree at -253.1 ps of setup at WC (total -6,197 ps), worst on the port-to-port path `rst_n` to `s_axil_wready` and, among register paths, -79.8 ps in the stage-9 add of the policy lookup; the gate compare was not among the worst paths. The first run, with hold repaired to 25 ps, overflowed its global route with 34,902 hold buffers and was stopped; the second, at 15 ps, met hold at the clock tree and was stopped there for lack of time. Best figures of a finished run stay -331.4 ps (setup, WC) and -0.8 ps (hold, BC) |

`.ci/run` on a fresh clone of this revision's logic with an empty home folder
was started once with six jobs and had passed lint and 391 runs of the test
step, with none failed, when the time of the change ran out; its coverage,
formal and mutant steps and its two-core time were not measured. A two-core
run started earlier was spoiled when the machine's disk filled. `make
regress` ran on the revision before the two testbench fixes above and failed
only the two rows those fixes mend (`policy_write_time` and
`bucket_stress_time` in the one-tier build, both from a shifted random
stream), which now pass in the simulator. Coverage and the mutant table were
not measured again, so the coverage rows below keep the figures of the last
`make coverage`.

## Measured results

Each figure below was measured by the make target named beside it, on the
default build unless the row says otherwise. The customer's targets are
given for comparison.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Decisions per cycle, 100,000 requests, random keys | 1 | 1.0000, no hold after warm-up, with sliding windows and with the three types mixed | `make test` (`throughput_random`, seeds 51 and 84) |
| Decisions per cycle, 100,000 requests, one hot key | 1 | 1.0000, no hold after warm-up, with sliding windows and with the three types mixed | `make test` (`throughput_hot`, seeds 52 and 85) |
| Decisions per cycle, distinct keys aimed at one bank | at least 0.5 | 0.7438 with sliding windows, 0.7437 with the three types mixed | `make test` (`one_bank`, seeds 53 and 86) |
| Latency from acceptance to decision | fixed, at most 40 cycles | 40 cycles on every decision with an empty decision queue, for every policy type | `make test` (every top-level test) |
| Decisions equal to the reference model | every request | every request of every top-level test | `make test` |
| Retry field of a denied request | allowed when presented again at its timestamp plus the field with nothing between; before rounding no later than the first whole nanosecond at which the real-valued estimate is at most `limit - c - 1/32` | as specified on every denied decision of every top-level test (346,718 under Verilator, each replayed), and on 1,424,850 fields of Poisson, on-off and ramp traffic | `make test`, `make accuracy` |
| Bucket calls against an exact token bucket and GCRA | token bucket equal to the exact form on every call, GCRA level within 2^-10 of a call of real arithmetic on both sides, a call of cost `B` at the reset time conforms | as specified on every bucket call; GCRA level within 0.00098 of a call of exact | `make test` (every bucket call of every top-level test), `make accuracy` |
| Estimate above the exact formula | never below, under 1/64 | never below, at most 0.0039 (top level) and 0.0141 (counter path, 20,000 samples) | `make test` (`random`, `ldn_ctr_path`) |
| Time gate hold after a gate beat | one sweeper pass | 4,120 cycles from the cycle after the gate beat, on every gate beat | `make test` (`time_gate` and the gate tests) |
| Decisions per cycle, timestamps 1 us apart (faster than real time) | none, reported | 0.1953, one hold of 4,120 cycles every 1,000 or 1,001 beats | `make test` (`gate_replay`) |
| Record throughput in a denial storm, host accepting every beat | one W beat per cycle | 1.0000 in the default and one-tier builds | `make test` (`burst_storm`) |
| Clock, full design, 65,536 entries | 575 MHz | met in the layout estimate at the high synthesis effort, 37 ps to spare (missed by 5 ps at the default effort) | `make synth` |
| Clock, full design, 8,192 entries | 575 MHz | met in the layout estimate at the default synthesis effort, 15 ps to spare | `make pnr-full` (its synthesis step, which `make gate` shares) |
| Layout sign-off, unit by unit (counter bank at 8,192 entries) | no open net, no router violation, setup and hold met at WC and BC | all nine units pass, worst setup 64.0 ps (WC, `ldn_policy`), worst hold 5.0 ps (BC, `ldn_policy`); the units that the registered handshake, the timing fixes, the TCAM and the time gate by the pins changed (`ldn_ingress`, `ldn_classify`, `ldn_policy`, `ldn_ctr_bank`, `ldn_stats`, `ldn_ctr_path` with the retry unit) were laid out again, and `ldn_retry` alone passes as well | `make pnr` |
| Routed netlists equal to the RTL | every sign-off unit | all nine proved equivalent | `make pnr` |
| Synthesized netlist, test `smoke` | passes, control outputs known from X | passes from zero and from X | `make gate` |
| Layout of the whole design, 8,192 entries | every net routed, setup and hold met at WC and BC | missed: with the time gate by the pins, two runs reached the clock tree at -253.1 ps of setup (WC, a port-to-port path) and did not finish (see *Time gate beside the pins*); before it, after two runs of the registered handshake, the second with the TCAM: every net routed with no router violation; best figures -331.4 ps of setup at WC (first run, 465 ends) and -0.8 ps of hold at BC (second run, one end); the second run gave -405.0 ps (WC, 121 ends) and 45.7 ps (BC) of setup and 19.6 ps (WC) of hold, worst from the timestamp pins through the gate compare into `tready_q`. The revision with the retry field missed by -769.2 ps (WC) with the compare in front of `s_req_tready`. Met on the revision before the exact drain: every net routed with no router violation, worst setup 28.4 ps (WC), worst hold 6.6 ps (BC); the routed netlist is not checked for equivalence. Release 1.0 missed hold at BC by 2.3 ps on one macro data pin of `ldn_event` | `make pnr-full` |
| Line and branch coverage of `rtl/` | 90% | 99.8% of lines (3,597 of 3,605), 100.0% of branches (918 of 918), on the revision with the TCAM | `make coverage` |
| Cover points of the test plan | every point hit or waived with its reason | 127 of 128 hit, the other one waived with its reason, on the revision with the TCAM | `make coverage` |

The design signs off unit by unit, as the requirements allow past 40,000
cells, because only the units' routed netlists are proved equal to the RTL.
The whole-design layout met timing at both corners on the revision before the
exact drain, but its routed netlist was not checked for equivalence, and it
misses on this revision after two runs. Synthesis and layout figures are in
`doc/implementation.rst`, coverage and cover points in `doc/verification.rst`
and the formal proofs in `doc/formal.rst`. The known
issues are listed in `dv/known_issues.txt`.
