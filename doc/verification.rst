Loden-RL verification
=====================

The top-level testbench ``ldn_tb`` drives ``ldn_top`` through its own ports
only and checks every port against a transaction-level reference model. The
model is written from the interface specification, and where the two differ
the specification decides. One testbench serves every test. The test is chosen
with ``+test=NAME`` and the random seed with the simulator's seed option, and
the same sources build and run in the simulator and under Verilator 5
(``--binary --timing --assert``).

Testbench
---------

Every component is a plain class with a virtual interface. Drivers change
inputs on the falling clock edge, and the scoreboard samples every port on the
rising edge, so the two never race.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Behaviour
   * - Register constants
     - ``dv/tb/ldn_regs_pkg.sv``
     - Windows, offsets and fields of the register map.
   * - Reference model
     - ``dv/model/ldn_ref_pkg.sv``
     - Hashes, classification, policies and windows, counter tables,
       decisions, records, statistics and counter requests.
   * - Request driver
     - ``dv/tb/ldn_req_driver.svh``
     - Presents beats after random gaps and holds TDATA stable until taken.
   * - Decision sink
     - ``dv/tb/ldn_req_driver.svh``
     - Random ``m_dec_tready`` back-pressure.
   * - Register driver
     - ``dv/tb/ldn_axil_driver.svh``
     - AW and W presented independently with random delays, random
       ``bready`` and ``rready``, up to any number of accesses in flight.
       A reset abandons every access in flight. A test can hold back new
       accesses and release them in a chosen cycle.
   * - Host memory
     - ``dv/tb/ldn_host_mem.svh``
     - AXI4 write subordinate. AW and W ready fall for random stretches and
       each B response waits 0 to 40 cycles, in order, from a generator
       seeded by the run's seed or ``+host_seed``. It can answer an error on
       a chosen burst, and a fast host accepts every beat.
   * - Register model
     - ``dv/tb/ldn_csr_model.svh``
     - Predicts the response and data of every register access.
   * - Scoreboard
     - ``dv/tb/ldn_scoreboard.svh``
     - Monitors every port and holds the checks below.
   * - Environment
     - ``dv/tb/ldn_env.svh``
     - Software helpers: bring-up, policies, profiles, ring set-up, counter
       and statistics requests, drain and the closing report.
   * - Scrubber placement
     - ``dv/tb/ldn_tb.sv``
     - Moves each tier's scrubber to a chosen way when a test raises
       ``scrub_move`` on the testbench interface, by forcing the position
       register for one clock, and counts the scrubs taken since in
       ``scrub_takes``. No other test uses it.
   * - Tests
     - ``dv/tests/``
     - Test programs, the test list and the runner.

Checks on every run
~~~~~~~~~~~~~~~~~~~

The scoreboard applies these checks in every test, whatever the test does.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Decision value
     - Every decision beat equals the model's beat, all 128 bits, the
       ``retry`` field and the reserved bits included.
   * - Decision order
     - Decisions leave in acceptance order. A decision with no request
       outstanding, or a request never decided, fails.
   * - Latency
     - No decision is presented before 40 cycles (``DECISION_LATENCY``).
       When every earlier decision was taken within 39 cycles of the
       request's acceptance, the decision must be presented exactly 40 cycles
       after acceptance, whatever the policy types.
   * - Stream stability
     - ``m_dec_tdata`` and ``m_dec_tvalid`` hold until the handshake.
   * - Register responses
     - Every B and R response is compared in order with the register model,
       so a DECERR or SLVERR must keep its place. Registers whose value
       depends on timing (``STATUS.1``, ``NOW``, ``TDONE``, ``IRQ_STATUS``,
       ``EVT_STATUS``, ``PROD_INDEX``, ``DROP_COUNT``, ``POL_LABEL``,
       ``POL_START``, the counter and statistics results) are masked here and
       checked by the test helpers when the block is quiet.
   * - Register port depth
     - At most four writes and four reads are outstanding.
   * - Reset
     - At every edge with ``rst_n`` low after the first one, and at the
       first two edges that sample it high, the ready outputs of the request
       stream and the register port, every valid output, ``m_axi_bready``
       and ``irq`` are low. At the first edge with ``rst_n`` low they may
       still show the state before it, and the testbench counts no transfer
       at that edge. In a build with events ``m_axi_bready`` is also low at
       the third of those edges and high from the fourth on. A test that
       asks for a reset shorter than two edges fails.
   * - Table writes
     - Every policy or classification write lands at one place among the
       requests accepted between its W beat and its response, and the
       decisions agree with that place.
   * - Records
     - Every burst on ``m_axi`` has an odd ``awlen`` up to 15, ``awsize`` 4,
       INCR, ``awcache`` 0011, ``awprot`` 0, ``awid`` 0, full strobes,
       ``wlast`` on its last beat only, no gap inside its W beats, no 4 KB
       crossing and an address inside the ring. Its records equal the
       model's next records, and no burst joins records across a dropped
       record, a page end or the ring's last slot. At most 32 bursts are
       outstanding. ``PROD_INDEX`` moves only on OKAY responses before the
       first error, and every read of it falls on a burst boundary.
   * - Event port
     - In a build without events, ``awvalid`` and ``wvalid`` stay low and
       ``bready`` stays high.
   * - Estimate bound
     - The fixed-point estimate of every request with a way is at least the
       real-valued formula and less than 1/64 above it, checked exactly in
       integers.
   * - Bucket calls
     - Every bucket tier of every decision is judged by the ideal forms of
       the reference model, and no bucket value may leave the 35 bits of
       the count fields (see `Reference model`_).
   * - Retry field
     - Every denied decision with a time is checked for its rounding, for
       the bounds of each tier and by a replay (see `Retry-after field`_).
   * - Watchdog
     - A run that passes ``+max_cycles`` (2,000,000 by default) ends with
       ``$fatal``.

A run ends with ``N passed, M failed``, counting individual checks, and exits
through ``$fatal`` when any check failed.

Bound checkers
~~~~~~~~~~~~~~

Every checker module of ``dv/checkers/`` is also bound into every top-level
build. Each checker file holds its own ``bind`` statement, and
``dv/checkers/ldn_checkers.f`` lists them all together with the cover modules
described below. The four testbench file lists (``dv/tb/ldn_tb_default.f``,
``ldn_tb_1tier.f``, ``ldn_tb_no_event.f`` and ``ldn_tb_no_stats.f``) read it
after the design, so the design's own file lists stay free of verification
code. ``ldn_top_checker`` watches the ports of ``ldn_top`` and the valid and
ready terms that the units see behind them. It counts the edges since
``rst_n`` rose, with ``RESET_STAGES`` taken from ``ldn_pkg``. A closed edge is
any edge from the one after the first that samples ``rst_n`` low up to the
edge where the ports open. The checker asserts that no handshake completes
at a closed edge on the request or decision stream, on any channel of the
register port or on the AW, W and B channels of the host port. It also
asserts that ``irq`` and every valid and ready output are low at those
edges, that ``m_axi_bready`` stays low also at the edge where the ports open
in a build with events, that no valid or ready input reaches a unit at any
edge that samples ``rst_n`` low, the first one included, and that ``rst_n``
is never held low for fewer than two edges. The assertions are
single-cycle implications, so Verilator checks them as fully as the simulator
does. The manager rule of the request stream (``s_req_tvalid`` held with
stable data until taken) is checked here at the port, because the ingress
unit enters reset two edges after the port closes and sees the valid fall in
between.

The counter path checkers also hold the bucket rules. ``ldn_hazard_checker``
asserts that a new way starts from zero in the slot's own window, that a
bucket slot carries no previous-window chain, and that, with no slot pending
ahead, a bucket value of the slot's own window carries the slot's label bit
and any other value that carries it is zero. ``ldn_commit_tier_checker``
asserts that a forwarded bucket level equals the youngest committed way in
both fields, that a new level stays below ``(limit + B) x 2^10`` and
carries the slot's label bit, that a bucket tier allows only when
``c <= B``, that the level follows the add, restart and keep rules of the
interface specification, that a level of the previous window brings no event
bit, and that the way write holds both fields of the level.

Inside the top level each unit is reset from a register, so a unit checker
disables its assertions by the reset as sampled at the edge
(``$sampled(rst_n)``), not by its value after the edge, which the simulator
reads in a disable condition. A unit checker also stays off until it has seen
its reset low on three edges in a row. The two reset registers of the top
level start unknown, so a unit can see a short low pulse and then run from
its power-up state for an edge before the reset at the port reaches it. A
checker that never saw such a reset fails the run at its end, so no run
passes with its checks off.

Assertions are on in every run, under Verilator through ``--assert``
and in the simulator by default. A run in which an assertion fails counts as
failed whatever the scoreboard counted. The simulator exits with an error,
and the runner reads the Verilator log for the failure, because the error
limit given to the Verilator runs lets such a run finish with exit 0.

Reference model
---------------

The model decides each request in the order of acceptance, at the cycle of
its handshake, and updates every table as the interface specification
describes it: ``now`` and ``ts_eff``, the restart rule, the window label and
elapsed time, the classification lookup (way 0, way 1, stash, default), the
tier hash and its bank, row and key tag, the roll-forward of a matching way,
allocation of the lowest free way, full sets, the fixed-point estimate and
decision rules, saturation, marking, remaining quota, reset time, the reported
tier, the flags, exhaustion records with their ring placement and drops, the
statistics summed over tiers, and the ``retry`` field of every denied
decision (see `Retry-after field`_).

Register writes take effect in the cycle in which their B response is first
presented, in order with the accepted requests. A policy or classification
write may land anywhere among the requests accepted between its W beat and
its response, so the scoreboard holds those requests and every later event
until their decisions have left the block. It then tries the write at each
place, latest first, and keeps the first place at which every held decision
equals the model's. When no place fits, the write is placed after the held
requests and the mismatches are reported. Everything that queued up behind
the write is then replayed in order.

A counter or statistics request is placed in its stolen slot, which lies
between the cycle in which its write is accepted and the cycle in which its
response is first presented. The model computes the result for every slot
position that traffic allows in that interval, and the test helper accepts
the read-back result when it equals one of them. A gate beat needs no rule of
its own here, because it is accepted before its hold begins and the hold keeps
every stolen slot.

A statistics read-and-clear is checked in the same way. The model keeps the
sums of the policy at every allowed place and clears nothing until the
result has been read back. The result must equal the sums at one of those
places, and the model then subtracts the sums at that place, so the
increments of the requests after it stay in the model and every later read
or clear of the policy is again compared exactly. Beside these sums the model
keeps a total of every increment since reset that no clear touches. When the
block is quiet, ``stats_balance`` reads a policy, requires that no request
overtook the read, and requires that this result plus every result of a
read-and-clear of the policy equals that total. An increment that a clear
loses or counts twice therefore fails the run.

A counter clear changes a way that later decisions read, so tests issue
counter clears only while the request stream is paused, and the scoreboard
fails a run in which a request overtakes one.

Beside the fixed-point estimate the model computes
``curr + prev * (1 - elapsed / W)`` in real arithmetic, and every test
reports the largest excess it saw.

Bucket policies
~~~~~~~~~~~~~~~

For a token-bucket or GCRA tier the model keeps ``U`` in the way's two count
fields and applies the fixed-point rules of the interface specification
(section "Bucket policies"): the exact drain ``D`` in 128-bit integer
arithmetic, the previous-window frame, the conformance test, the update
table, and the remaining quota, mark and reset time of the reported values.
A run fails when a bucket value is negative or reaches ``limit + B``.

Beside these rules the model runs an ideal form of every bucket key. The
ideal token bucket gives token ``k`` at the first nanosecond with
``t x limit >= k x W``, counting ``t`` from the policy's anchor. The ideal
GCRA keeps its theoretical arrival time in exact rational arithmetic (held
as ``TAT x limit`` in integers), with emission interval ``W / limit`` and
tolerance ``(B - 1) x W / limit``. The scoreboard judges every bucket tier of
every decision, in decision order, and the run fails when any of these
occurs:

- A token-bucket level or tier decision differs from the ideal one, or the
  block admits a call that the ideal token bucket denies.
- A GCRA level is 2^-10 of a call or more from the ideal level, on either
  side.
- A GCRA tier denies a call that the ideal GCRA admits, or the tier or the
  block admits a call whose ideal level plus cost is 2^-10 of a call or more
  above ``B``.
- A call of cost ``B`` at the request's effective time plus the tier's reset
  time does not conform. The model decides this call on a copy of the way
  that the request left, with no call between, and its tables stay as they
  were.

The fixed-point level and tier decision that are judged are the model's own,
not values read from the block. The decision comparison already ties the block
to the model, so the ideal forms check the rules themselves. The ideal forms
move by the block's verdict, with denied calls of a ``count_denied`` policy
capped at ``B``, so they follow the same history as the block. A counter clear
returns the ideal level of its key to zero, and a restart of the policy
returns every ideal level of the policy to zero. Every test reports the bucket
calls judged, the calls admitted, the calls denied where the ideal form
conforms, and the largest excess over the ideal level for each type.

Tolerances
~~~~~~~~~~

The model does not follow the scrubber, because an expired way never
matches, whether or not the scrubber has cleared it. Every counter read is
therefore compared exactly, the hit bit and the way number included.

After an error response the engine drops the records that it had not issued.
Records written after the error must still be the model's next records in
order, and ``DROP_COUNT`` must equal the model's drops plus the records that
were never written.

Running the tests
-----------------

``dv/tests/tests.list`` lists every run as a test name, a build and a seed,
and an option where needed. The builds are ``default`` (three tiers, events
and statistics), ``1tier``, ``no_event`` and ``no_stats``. The option
``random_state`` starts the design from a random register state, and an
option that begins with ``+`` (for example ``+requests=6000``) is passed to
the test as a plusarg in either simulator.

The option word ``sim`` marks a row that CI also runs in the simulator. It
selects the row and is never passed to the test. Every row runs under
Verilator, which measures the coverage, except a row marked ``regress``. One
row of every test is marked ``sim``, and the marked rows also hold every build
and every option set. A row that repeats another row of its test on a new seed
is also marked ``regress`` when ``make coverage`` gave the same lines,
branches and cover points without it, and then only ``make regress`` runs
it. The rows of ``random``, ``bucket_stress_hot``
and ``bucket_reg_labels`` that CI runs take half their test's length as a
plusarg (4,000 and 2,500 requests, 6 rounds), and their rows marked
``regress`` keep the full length, so a row of make regress may differ from the
row it repeats in its plusargs. ``bucket_stress_time`` keeps its 60 episodes,
because at 30 its one-tier row saw no bucket tier deny on its own in the
simulator, which the test requires. ``make lint`` fails when a test, a build
or an option set has no marked row, when a row is marked both
``sim`` and ``regress``, and when a row marked ``regress`` repeats no build
and option set that CI runs (``lint sim-rows``). ``make regress`` runs every
row in both simulators.

``make lint`` also compares the C register header and the testbench register
package with the register tables of the interface specification (``lint
regs``, ``dv/scripts/check_regs.py``). Besides every address and field, it
checks each coded value that the header names against the values that the
specification lists for that field, for example the ``CLS_CMD`` targets (4 is
the TCAM), the policy types and the overflow actions. Every listed value must
have a name in the header, except a reserved value or an alias. For a one-bit
command field the header's name must be what a set bit means (``CTR_CMD``
clear, ``POL_CMD`` read). A value that differs, that does not fit its field,
or that the script cannot read from either file fails the check.

You run the list under Verilator with::

   python3 dv/tests/run_tests.py --jobs 2

The runner compiles the builds into ``build/dv``, the build with the most
runs first, and starts the runs of a build as soon as it is built. It prints
one line per run and closes with ``N passed, M failed``. A run passes only
when it exits 0 and its log closes with ``N passed, 0 failed``. The runs
start longest first, using the times of the previous run kept in
``timings.json`` of the output folder. Use ``--only REGEX`` to select runs,
``--tagged sim`` to take only the marked rows and ``--coverage`` to collect
line, branch and cover point counts. For the team simulator the runner takes
a run template (``--simulator command --run-cmd ...``), which ``tools/``
supplies.
The simulator keeps each compiled build in ``build/sim-cache``, so every build
and option set is compiled once for all its runs, and the unit tests once for
all their seeds. The runner lets one run of each build and option set compile
it before the other runs of that image start, because runs that start
together on an empty cache would each compile it.

``make test`` runs every unit test of ``dv/tests.mk`` in both simulators,
every row of ``dv/tests/tests.list`` under Verilator and the rows marked
``sim`` in the simulator. One row of each test is marked ``sim``, and the
marked rows also hold every build and every option set (``make lint`` checks
this). The other rows of a test, its further builds and seeds, run in the
simulator only in ``make regress``, because with every row in both simulators
CI held to two cores ran far past its budget. Verilator still runs every row
that CI runs, so every test and every build of it runs in CI. Its Verilator runs are built with coverage on and
leave one coverage database for each run that passes, so ``make coverage``
reads them and builds no testbench of its own.

Under ``make test`` every job that make was given (``make -j2``) holds one
core. The two top-level runners start together in one job of make each and
take further jobs from make's jobserver whenever one is free, so a runner
with many runs left gets the cores that the other runner and the unit tests
have finished with. Each unit build and each top-level build compiles with
one job. A make older than 4.4 does not pass its jobserver to the runners,
and each runner then keeps to one job. A unit or top-level target that you
call on its own takes all of make's jobs, or one job without ``-j``. You can set the count of a single run with
``BUILD_JOBS`` when you call ``dv/scripts/run_test.sh`` directly. Each
simulator run takes one thread.

The unit builds split every generated function at 3,000 statements
(``--output-split-cfuncs``), because g++ took minutes on each counter bank
of the counter path bench as one function. The initial blocks of a testbench
are compiled without optimization where Verilator writes them to files of
their own (``dv/scripts/verilator_initial.mk``). Verilator inlines every
task that such a block calls, and the largest block came to about 100,000
lines of C++ that cannot be split, which took minutes at the usual level.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+test=NAME``
     - Test to run, ``smoke`` by default.
   * - ``+max_cycles=N``
     - Watchdog limit in cycles.
   * - ``+requests=N``
     - Requests of the random, throughput, ``burst_storm``,
       ``stats_clear_race``, ``bucket_stress_rewrite``,
       ``bucket_stress_hot`` and ``retry_replay`` tests.
   * - ``+bucket_percent=N``
     - Share of bucket policies among the random policies of ``random``, 33
       by default. With 0 the test draws sliding windows only.
   * - ``+bucket_policies``
     - Token-bucket and GCRA policies in the throughput tests.
   * - ``+episodes=N``
     - Jumps of time in ``bucket_stress_time``, 60 by default.
   * - ``+rounds=N``
     - Rounds of writes and calls in ``bucket_reg_labels``, 12 by default.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` installs any missing base package, checks that every tool is on
the path, and then runs these targets in order with ``make -j`` and the
machine's core count. It runs every target even after a failure, prints the
time of each, and closes with ``N passed, M failed`` over all of them. CI
must pass within 75 minutes on a machine of two cores, and the job is
stopped after two hours. ``make regress`` runs the same targets with every
top-level row in the simulator as well, and counts the verdicts in the same
way.

.. list-table::
   :header-rows: 1
   :widths: 14 50 18 18

   * - Target
     - What it runs
     - CI, two cores
     - ``make regress``, six shared cores
   * - ``make lint``
     - Verilator and slang lint of the four shipped builds, a check of the
       C register header and the testbench register package against the
       register tables of the interface specification, coded values
       included, and the check of the rows marked ``sim``.
     - 10 s
     - 6 s
   * - ``make test``
     - Every unit test of ``dv/tests.mk`` on its seeds in both simulators,
       every row of ``dv/tests/tests.list`` under Verilator and the rows
       marked ``sim`` in the simulator, with assertions and coverage on.
       Under ``make regress`` every row runs in the simulator as well. Every
       checker is bound in every run.
     - 2,249 s
     - 922 s
   * - ``make elab``
     - Synthesis lint of the four shipped builds, and a check that no input
       of ``ldn_top``, ``rst_n`` included, reaches an output through logic
       alone. The check flattens each build, cuts it at registers and memory
       writes, and lists every input-output pair it finds
       (``dv/scripts/check_io_paths.py``). It allows no input. The row
       ``io-paths-planted`` runs it on a copy of the default build with two
       paths planted in ``ldn_top``, from ``s_req_tvalid`` to
       ``m_dec_tvalid`` and from ``rst_n`` to ``s_axil_awready``, and passes
       only when the check fails on exactly those two pairs
       (``dv/scripts/check_io_paths_planted.py``).
     - 44 s
     - 19 s
   * - ``make coverage``
     - The merged report of the databases of ``make test``, with each build's
       inventory taken from its first top-level database.
     - 11 s
     - 11 s
   * - ``make formal``
     - Every task of every ``.sby`` file in ``dv/formal/``.
     - 577 s
     - 283 s
   * - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv``.
     - 159 s
     - 92 s
   * - Whole run
     - ``.ci/run``, or ``make regress`` after the installs.
     - 50 min 50 s
     - 22 min 13 s

The two-core time was measured by one run of ``.ci/run`` on a fresh clone
of ``f7b86ff``, with an empty home folder, held to cores 0 and 1
(``taskset -c 0,1``) while ``make regress`` of the same revision ran on the
other six cores for its first 22 minutes. It took 3,050 s (50 minutes 50
seconds) in its six steps and closed with 552 passed and 0 failed. A killed
mutant ends its test at the first error, and the test of a top-level mutant
row takes its verdict without a mutant from ``make test`` (see *Mutants*).

The tables below were printed from that run by ``dv/scripts/ci_times.py``
(``python3 dv/scripts/ci_times.py LOG BUILD_FOLDER``). Each row's time is
the wall time of one core. The Verilator rows and builds collect coverage.

.. rubric:: Steps

.. list-table::
   :header-rows: 1

   * - Step
     - Seconds
   * - lint
     - 10
   * - test
     - 2249
   * - elab
     - 44
   * - coverage
     - 11
   * - formal
     - 577
   * - mutants
     - 159

.. rubric:: Longest top-level rows, Verilator (223 rows, 1523 s in all)

.. list-table::
   :header-rows: 1

   * - Row
     - Seconds
   * - retry_replay_default_219
     - 55.1
   * - gate_pending_default_303
     - 46.9
   * - gate_kinds_default_300
     - 44.4
   * - bucket_stress_time_default_160
     - 29.7
   * - bucket_stress_time_default_162
     - 26.9
   * - bucket_stress_rewrite_default_142
     - 25.9
   * - bucket_stress_time_no_event_164
     - 25.1
   * - bucket_stress_rewrite_no_event_144
     - 24.0
   * - bucket_stress_rewrite_default_140
     - 22.9
   * - retry_replay_1tier_220
     - 22.2
   * - bucket_statistics_default_113
     - 21.7
   * - bucket_stress_rewrite_no_stats_145
     - 20.9
   * - throughput_random_default_84
     - 20.7
   * - reset_register_write_default_450
     - 20.2
   * - throughput_random_default_51
     - 19.8
   * - bucket_late_gate_default_116
     - 19.2
   * - throughput_hot_default_52
     - 18.8
   * - throughput_hot_default_85
     - 18.8
   * - window_boundary_default_11
     - 18.4
   * - bucket_records_default_110
     - 17.7

.. rubric:: Longest top-level rows, simulator (124 rows, 1163 s in all)

.. list-table::
   :header-rows: 1

   * - Row
     - Seconds
   * - retry_replay_default_219
     - 30.8
   * - gate_pending_default_303
     - 28.6
   * - gate_kinds_default_300
     - 24.3
   * - bucket_stress_rewrite_default_140
     - 22.7
   * - bucket_records_default_110
     - 22.3
   * - throughput_random_default_51
     - 22.3
   * - gate_replay_default_306
     - 20.5
   * - bucket_stress_time_default_160
     - 19.9
   * - reset_decision_held_default_457
     - 19.6
   * - throughput_hot_default_52
     - 19.5
   * - bucket_statistics_default_113
     - 19.1
   * - reset_register_write_default_450
     - 17.3
   * - bucket_overflow_default_118
     - 15.8
   * - bucket_reg_labels_default_177
     - 15.4
   * - reset_host_burst_default_456
     - 15.4
   * - reset_register_read_default_452
     - 15.3
   * - bucket_late_gate_default_116
     - 15.2
   * - bucket_stress_hot_default_150
     - 14.9
   * - one_bank_default_87
     - 14.6
   * - random_default_41
     - 14.6

.. rubric:: Top-level builds, Verilator

.. list-table::
   :header-rows: 1

   * - Build
     - Seconds
   * - default
     - 290
   * - 1tier
     - 163
   * - no_event
     - 270
   * - no_stats
     - 237

.. rubric:: Unit benches

.. list-table::
   :header-rows: 1

   * - Bench
     - Verilator runs, seconds
     - Verilator build, seconds
     - Simulator runs with compile, seconds
   * - ldn_classify
     - 0 (3 seeds)
     - 37
     - 2 (3 seeds)
   * - ldn_cls_match
     - 1 (3 seeds)
     - 33
     - 0 (3 seeds)
   * - ldn_commit_bucket
     - 0 (1 seeds)
     - 13
     - 0 (1 seeds)
   * - ldn_csr
     - 1 (3 seeds)
     - 17
     - 1 (3 seeds)
   * - ldn_csr_decoder
     - 0 (3 seeds)
     - 15
     - 0 (3 seeds)
   * - ldn_csr_reduced
     - 0 (2 seeds)
     - 15
     - 1 (2 seeds)
   * - ldn_ctr_bank
     - 8 (3 seeds)
     - 43
     - 5 (3 seeds)
   * - ldn_ctr_bank_8k
     - 2 (2 seeds)
     - 46
     - 2 (2 seeds)
   * - ldn_ctr_path
     - 7 (3 seeds)
     - 45
     - 12 (3 seeds)
   * - ldn_ctr_path_1tier
     - 3 (2 seeds)
     - 33
     - 4 (2 seeds)
   * - ldn_ctr_path_bank
     - 5 (2 seeds)
     - 57
     - 11 (2 seeds)
   * - ldn_event
     - 0 (3 seeds)
     - 24
     - 1 (3 seeds)
   * - ldn_fifo
     - 0 (3 seeds)
     - 3
     - 0 (3 seeds)
   * - ldn_ingress
     - 14 (3 seeds)
     - 25
     - 7 (3 seeds)
   * - ldn_ingress_1tier
     - 7 (2 seeds)
     - 27
     - 5 (2 seeds)
   * - ldn_interp
     - 3 (3 seeds)
     - 16
     - 1 (3 seeds)
   * - ldn_policy
     - 25 (3 seeds)
     - 37
     - 12 (3 seeds)
   * - ldn_ref_retry_full_allow
     - 0 (1 seeds)
     - 27
     - 0 (1 seeds)
   * - ldn_ref_selftest
     - 22 (2 seeds)
     - 34
     - 12 (2 seeds)
   * - ldn_retry
     - 1 (3 seeds)
     - 60
     - 1 (3 seeds)
   * - ldn_retry_recip
     - 10 (1 seeds)
     - 17
     - 2 (1 seeds)
   * - ldn_stats
     - 5 (2 seeds)
     - 22
     - 7 (2 seeds)

.. rubric:: Compiles

.. list-table::
   :header-rows: 1

   * - Kind
     - Count
   * - Top-level builds, Verilator
     - 4
   * - Unit bench builds, Verilator
     - 22
   * - Simulator images in the cache (top level and unit benches)
     - 26

.. rubric:: Proofs

.. list-table::
   :header-rows: 1

   * - Proof
     - Seconds
   * - ldn_ctr_path_bucket
     - 387
   * - ldn_csr_decoder
     - 199
   * - ldn_retry_recip
     - 148
   * - ldn_ctr_path_count
     - 139
   * - ldn_event
     - 62
   * - ldn_ctr_bank
     - 43
   * - ldn_ctr_path_order
     - 21
   * - ldn_cls_prio
     - 7
   * - ldn_retry_beat
     - 2
   * - ldn_gate_compare
     - 1

.. rubric:: Mutant rows

.. list-table::
   :header-rows: 1

   * - Row
     - Seconds
   * - M030
     - 70
   * - M003
     - 57
   * - M013
     - 57
   * - M027
     - 31
   * - M042
     - 16
   * - M064
     - 12
   * - M065
     - 12
   * - M055
     - 6
   * - M052
     - 6
   * - M059
     - 4
   * - M049
     - 3
   * - M057
     - 3
   * - M035
     - 2
   * - M038
     - 2
   * - M039
     - 2
   * - M050
     - 2
   * - M058
     - 2
   * - M047
     - 2
   * - M060
     - 2
   * - M007
     - 1
   * - M008
     - 1
   * - M019
     - 1
   * - M021
     - 1
   * - M022
     - 1
   * - M024
     - 1
   * - M025
     - 1
   * - M026
     - 1
   * - M033
     - 1
   * - M045
     - 1
   * - M046
     - 1
   * - M066
     - 1
   * - M015
     - 1
   * - M048
     - 1
   * - M029
     - 1
   * - M005
     - 1
   * - M006
     - 1
   * - M051
     - 1
   * - M012
     - 1
   * - M041
     - 1
   * - M018
     - 1
   * - M009
     - 0
   * - M020
     - 0
   * - M023
     - 0
   * - M032
     - 0
   * - M040
     - 0
   * - M056
     - 0
   * - M014
     - 0
   * - M054
     - 0
   * - M063
     - 0
   * - M028
     - 0
   * - M004
     - 0
   * - M053
     - 0
   * - M010
     - 0
   * - M011
     - 0
   * - M017
     - 0
   * - M031
     - 0
   * - M036
     - 0
   * - M037
     - 0
   * - M043
     - 0
   * - M044
     - 0
   * - M016
     - 0
   * - M034
     - 0
   * - M061
     - 0
   * - M062
     - 0

Most of the two-core time is ``make test``. The four top-level Verilator
builds took 960 s, the 223 Verilator rows 1,523 s, the 124 simulator rows
1,163 s and the unit benches 846 s, 4,492 s of one core in all, against
4,498 s of two cores in the 2,249 s of the step. Both cores were therefore
busy to its end, and only less work can shorten it. ``make formal`` keeps
both cores busy in the same way, because SymbiYosys takes a job from make
for every task, so the order of the proofs changes its time little. The
longest mutant rows are those with an equivalence proof.

The column of ``make regress`` was measured on the same revision, on the
other six cores while the CI run held cores 0 and 1, so its times are not
two-core times.

Tests
-----

Each directed test also checks that its scenario happened, through the model's
cover points listed in the last column. A test whose scenario did not occur
fails.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - What it checks
     - Cover points
   * - ``smoke``
     - Bring-up, one profile and policy, eight calls of one key through
       allow, mark and deny, one call on the default entry, counter and
       statistics reads, one record.
     - MARK, DENY, NO_TIER, RECORD
   * - ``window_boundary``
     - Timestamps one below, on and one above the boundaries of three
       policies of different W (one not a power of two), back to back, with
       two keys.
     - BOUNDARY, ROLL_ONE, STRADDLE
   * - ``window_gap``
     - Gaps of 0.5, 2, 2+, 3, 4 and 5 windows, and two hours on a one-hour
       policy. Policy reads check that labels and starts stay on the
       window grid, and every gate beat must hold TREADY for exactly 4,120
       cycles.
     - ROLL_STALE, RESTART, GATE_RESTART
   * - ``time_gate``
     - A beat 1 ms ahead of full-rate traffic is taken at once, ``STATUS``
       shows its pass, the beat behind it waits and ``TDONE`` then reaches
       the gate beat's timestamp. After two idle passes the beat behind one
       at ``T_done + 1 ms - 1`` is not held, and the beat behind one at
       ``T_done + 1 ms`` is held for exactly 4,120 cycles.
     -
   * - ``restart_label``
     - A step into the next window followed at once by a jump of five
       windows, then a counter read and a policy read issued in the hold of
       a gate beat that restarts the policy. The read must see the
       windows as they were before that beat.
     - RESTART
   * - ``scrub_gate``
     - Gate beats one, two and three windows on and one that restarts, each
       taking its policy's whole limit in all three tiers. The scrubbers are
       moved to the gate beat's rows during its pass, take no scrub until the
       hold ends and then pass the rows. Beats of the same key behind the
       pass and after the scrubs must be denied, and a counter read checks
       the counts.
     - RESTART
   * - ``expired_scrub``
     - Keys F and A of a 1 ms policy that allows on a full set, and Q1, Q2
       and D of a 3,600 s policy that denies, share one key-tier row. C takes
       F's stale way in a gate beat, Q1 and Q2 fill the row, and a request
       on another row moves ``now`` on until A's way has expired. A counter
       read of A must miss. After 30,000 idle cycles A returns in a gate
       beat and takes way 0, and D takes A's old way 1. The stream runs
       twice, once with the scrubber moved four rows ahead of the row, so
       that it clears way 1 in the idle spell, and once with it moved one
       row past. Every decision must be the same in both runs, and D must be
       allowed without a full set.
     - EXPIRED_OWN
   * - ``late_timestamp``
     - Timestamps below ``now``, by less and by more than a window, and a
       timestamp of zero.
     - LATE
   * - ``policy_rewrite``
     - Limit, W, ``count_denied`` and action rewritten, and a profile gaining
       a tier, while 4,000 requests stream with gaps. At least one table
       write must land with decisions in flight.
     -
   * - ``set_full``
     - Four live keys fill a set and a fifth overflows under allow, mark,
       deny and action 3, back to back and with gaps. A second policy in the
       same set, and a stale way retaken by another key while its old key
       follows at once.
     - FULL_ALLOW, FULL_MARK, FULL_DENY, ALLOCATE_STALE
   * - ``cost_above_limit``
     - Cost 101 against limit 100 alternating with a second key of the row
       (one record only), cost equal to the limit, cost 0 and cost 65,535.
     - COST_ABOVE_LIMIT, SHARED_ROW
   * - ``hot_key_straddle``
     - One key at full rate over many boundaries of three policies, counting
       cost, back to back and with gaps.
     - STRADDLE, KEY_HAZARD
   * - ``shared_row``
     - Three keys of one row interleaved over window boundaries.
     - ROW_HAZARD, SHARED_ROW
   * - ``count_denied``
     - Denied calls counted by one tier and not by another, over three
       windows, with counter reads.
     - COUNT_DENIED
   * - ``saturation``
     - Cost 65,535 drives counts to 16,777,215 with and without
       ``count_denied``, and the saturated count becomes ``prev``.
     - SATURATE
   * - ``soft_mark``
     - Marking below the limit in one or two tiers, soft mark 0 with cost 0.
     - SOFT_MARK
   * - ``exhaustion_records``
     - A hot key crossing its limit sends exactly one record, and records of
       several keys and tiers leave in order.
     - RECORD
   * - ``ring_full``
     - Seven records into a ring of four, consumption, ring wrap,
       ``DROP_COUNT`` clear, the drop interrupt, and a disabled engine.
     - RECORD_DROP
   * - ``event_error``
     - SLVERR on the third record: sticky error, interrupt, drops, then a
       soft reset and records again from the ring base.
     -
   * - ``reset_dma``
     - Reset with record bursts outstanding, then a full bring-up.
     -
   * - ``reset_traffic``
     - Reset of ten edges in mid-traffic with register reads outstanding, a
       read and a write held through edges 0 and 1 and accepted at edge 2,
       and a policy write issued before initialization that completes after
       it. Then a reset of exactly two edges in mid-traffic, a read and a
       write presented in the cycle after edge 1 and accepted at edge 2, and
       traffic again.
     -
   * - ``reset_register_write``
     - A write with AW two or three cycles ahead of W, and one with W ahead
       of AW, reset at every edge from the first handshake to three edges
       after the second, at 8, 16 and 30 edges after the second, and at the
       write response. The written register (``CTRL``, ``IRQ_ENABLE`` or
       ``POL_LIMIT``) reads its reset value afterwards, and the write
       completes at the manager only when its response came before the reset
       edge. In every third round a read and a write presented from the rise
       of ``rst_n`` must be accepted at edge 2, also in the read test.
     -
   * - ``reset_register_read``
     - Two reads, reset at every edge from the first AR to six edges after it
       and at the first read response, with ``rready`` high 30 % of cycles
       and always high.
     -
   * - ``reset_request_stream``
     - A stream at full rate, reset at its first beat and 1, 2, 20, 39 to 42,
       100, 300 and two random counts of edges after it, so that the reset
       edge meets a beat while no decision has left and a beat together with
       a decision.
     -
   * - ``reset_host_burst``
     - Records on a host that answers after 100 to 400 cycles, reset at an
       AW, a W beat or a B handshake on the host port, or 1 to 60 edges after
       an AW. Some rounds use a ring of 8 records, so the drop interrupt is
       high at the reset edge.
     -
   * - ``reset_decision_held``
     - The sink stopped, reset 0 to 120 edges after the first decision is
       shown, with the decision held or taken at the reset edge, and with the
       decision queue not yet full or full. After power-up and after every
       reset, exactly 64 requests are accepted while the sink is stopped.
     -
   * - ``counter_access``
     - Counter read by key in every tier, absent keys, a key on the default
       entry, clear and read again, and reads ordered with traffic.
     -
   * - ``statistics``
     - Statistics of one policy used by two tiers, read, read-and-clear, and
       reads ordered with traffic.
     -
   * - ``disabled_control``
     - Beats wait while disabled, counter and statistics requests still
       complete, seeds and templates refuse writes while enabled, and a
       disable lands in mid-traffic.
     -
   * - ``csr_map``
     - ID, version and configuration, DECERR at unmapped addresses of every
       window, write-only registers, every SLVERR case, W at both ends of
       its range, and twelve accesses in flight with errors among them.
     -
   * - ``classification``
     - Entries in way 0, way 1, the stash and the default, invalid entries,
       read-back with ``CLS_BUCKETS``, and an out-of-range stash slot.
     - WAY1_HIT, STASH_HIT, DEFAULT_ENTRY
   * - ``random``
     - Sixteen random policies, twelve random profiles and a random default,
       8,000 requests with random gaps, costs, steps, late timestamps and
       1 to 5 ms jumps, back-pressure on every port, and policy rewrites and
       control requests alongside. Each random policy is a token bucket or
       a GCRA with the probability that ``+bucket_percent`` gives (33% by
       default), with ``B`` of 1, of the limit or between. Policies 15 and 16
       are always one of each, on tier 0 of two busy profiles. One policy
       write in ten among the software actions is a bucket write that must
       answer SLVERR and change nothing.
     - DENY, MARK, ROLL_ONE, and with bucket policies TOKEN_CALL,
       GCRA_CALL, BUCKET_DRAINED, and MIXED_TYPES in builds with more than
       one tier
   * - ``stall``
     - Beats presented during initialization, then 300 requests while the
       decision sink takes nothing, so that credits run out and the egress
       queue fills, and a drain at half and full rate.
     -
   * - ``host_errors``
     - A soft reset with record bursts still owed a response, a DECERR on the
       third record of the next ten, a soft reset that clears it, and 200
       records queued behind a host that takes no address.
     -
   * - ``gate_commands``
     - A policy write and a counter read issued in the hold of a gate beat,
       which must be taken and decided at once. The write must answer at most
       27 cycles after the hold's last cycle. Then counter reads of a hot key
       while its requests are in flight, and a DECERR write between two
       writes that succeed.
     -
   * - ``disable_in_pass``
     - A gate beat 2 ms ahead is accepted and ``CTRL.enable`` is cleared in
       the next cycle, or 1,500 cycles later, then a policy write, a
       classification write and a counter read are issued in the hold, one
       per gate beat. ``STATUS`` must show the pass after the disable. Each
       command must answer after the hold and within the bound of the
       interface specification (section Policies), without an enable, and
       the beat behind the gate beat must wait until the block is enabled
       again.
     -
   * - ``gate_kinds``
     - Nine policies, one of each type for W of 1 ms, 2.5 ms and 10 ms, on
       three profiles that put each type on each tier. Gate beats step the
       1 ms tier one, two and three windows ahead, to one nanosecond before
       the restart, exactly onto it and past it, so that the longer tiers
       advance while the 1 ms tier restarts. Each gate beat is followed by a
       beat of the same key, held and then decided on the new anchors, a
       beat of another profile and a late beat. A policy read, and a counter
       read after a further 4,120 idle cycles in which the scrubber can visit
       the gate beat's row, must find the anchor and the count. The policies
       sit near the
       end of the table, so the pass reaches them last and the scrubber has
       the idle bank cycles of the hold to reach the gate beat's row first.
     - GATE_ADVANCE_1, GATE_ADVANCE_2, GATE_ADVANCE_3, GATE_RESTART,
       GATE_BUCKET, LATE, and GATE_MIXED with three tiers
   * - ``gate_edge``
     - After two idle passes, when ``TDONE`` equals ``NOW``, a beat at
       ``T_done + 1 ms - 1`` holds nothing and one at ``T_done + 1 ms`` holds
       the beat behind it, after which ``TDONE`` equals its timestamp and
       ``STATUS`` shows no pass. Late beats right behind a gate beat. Two gate beats
       one pass apart, the second exactly at the first one's timestamp plus
       1 ms, and a beat 1 ns below the next ``T_done + 1 ms`` after each pass.
     - LATE
   * - ``gate_pending``
     - A policy write, a classification write and a counter read whose write
       is accepted 0 to 120 cycles before a gate beat. A command whose slot
       came ahead of the gate beat must answer within its bound of the gate
       beat's handshake, and any other within its bound of the hold's last
       cycle. The scoreboard finds the place of
       each table write from the decisions of the gate beat and the beat
       behind it.
     -
   * - ``gate_enable``
     - Beats queued before the first enable, beats queued through a reset
       and the initialization pass, and a beat 5 ms ahead after a disable.
       The first beat after each enable is a gate beat and holds the second.
     -
   * - ``tready_registered``
     - Gate timestamps on ``s_req_tdata`` with TVALID low for two passes
       must leave TREADY high and take no beat. Then 40 beats around a gate
       beat are driven by the test, which changes TDATA and TVALID four
       times within every cycle and samples TREADY after each change. TREADY
       must not change within a cycle.
     -
   * - ``tready_idle_tdata``
     - Two rounds from reset that differ only in what ``s_req_tdata`` shows
       while TVALID is low. In the first it holds one beat, and in the second
       it shows a new beat in every cycle with random keys, costs and tags and
       timestamps at, just past and far past ``now + 1 ms``, which would be
       gate beats if taken. Each round sends 48 beats (the first a gate beat),
       stays idle for two passes, issues a counter read, a statistics read, a
       policy read and write, a classification write and a TCAM write, and
       then sends 64 beats that stay below the gate limit. In the idle stretch
       TREADY must be high except in the one stolen slot of each control
       request and from the slot to the response of each table command. After
       it ``NOW`` and ``TDONE`` must equal the model's ``now``, ``STATUS`` must
       show no pass, no beat may have been taken, and the first beat must be
       taken in the cycle in which it is presented and the rest back to back.
       The TREADY traces of the two rounds must then be equal in every cycle
       from the rise of ``rst_n``.
     - LATE
   * - ``burst_lengths``
     - Bursts of exactly one to eight records, and a lone record that
       leaves at once as a two-beat burst.
     -
   * - ``burst_page_cut``
     - Bursts cut at the end of a 4 KB page.
     -
   * - ``burst_ring_wrap``
     - A ring of four records: a burst cut at the wrap, then a drop.
     -
   * - ``burst_ring_fill``
     - The ring fills in the middle of a burst.
     -
   * - ``burst_error``
     - SLVERR, then after a soft reset DECERR, on a multi-record burst with
       every outstanding burst slot in use.
     -
   * - ``burst_soft_reset``
     - A soft reset with W beats half sent, and a read and a write accepted
       in the first cycle after the drain.
     -
   * - ``burst_reset``
     - ``rst_n`` with W beats half sent, and a read and a write presented in
       the cycle after edge 1 and accepted at edge 2.
     -
   * - ``burst_storm``
     - A denial storm of 1,500 fresh keys with a host that accepts every
       beat, and 6,000 keys on the 1tier build, whose seed gives one key a
       full set in both simulators. A key whose set already holds four keys
       takes the overflow action (allow) and emits no record, so the W
       beats, ``PROD_INDEX`` and the drop count are compared with the
       records that the model placed in the ring. Measured target, below.
     -
   * - ``stats_hold``
     - Ninety-six policies of statistics bank 0, one profile each with all
       three tiers, and 3,000 requests at one per cycle with a new policy
       every request, so that the statistics merge pools fill. The request
       stream must be held at least once. Every policy is then read, half of
       them are cleared, and the run is repeated with statistics reads
       alongside. Every statistics result is compared with the model.
     -
   * - ``stats_clear_race``
     - Three hot policies share the tiers of six tenants with four
       background policies, and 12,000 requests run with gaps, costs of 1
       to 4 and a full set of tier 0. Statistics reads and read-and-clears of
       the hot policies are issued back to back or spaced by 1 to 300 cycles
       while the requests run, and every result is checked as above.
       Policies 0 to 7 are then balanced with ``stats_balance``. The run
       reports how many clears were overtaken by requests of their own
       policy and how many landed strictly inside that window (the result
       differs from the sums at both ends), and it fails if none did.
     -
   * - ``expired_key``
     - A key uses up its quota, then returns in the coarse time unit of its
       way's expiry, which is after the way expired and before the policy
       would restart. The expired way does not match, so the return takes
       the lowest free way and must be allowed with the full quota less one
       remaining, and a counter read must show the fresh window.
     - EXPIRED_OWN
   * - ``policy_write_time``
     - Policy write commands timed from the later of their AW and W
       handshakes to ``BVALID``: eight on an idle block, eight while
       requests stream, and one issued in a gate beat's hold. Each is checked
       against the response time given in the interface specification
       (section Policies), and the times are reported.
     -
   * - ``bucket_token``
     - A token bucket of 10 per 10 ms with ``B`` 5 and soft mark 3: a burst
       with marks and a denial, calls one below, on and one above a refill
       instant, costs of 6 and 2, the window boundary and a gap of 2.5
       windows. Verdict, tier, remaining quota and reset time of every call
       are compared with values worked by hand, and so are the stored
       ``U``, the records, a policy read and the statistics.
     -
   * - ``bucket_gcra``
     - The same for a GCRA of 100 per 10 ms with ``B`` 4, including calls
       one emission interval apart. Calls of cost one that meet an idle key
       at one drain are admitted exactly ``B`` times.
     -
   * - ``bucket_mixed``
     - A sliding window, a token bucket and a GCRA on the three tiers of one
       request, with two keys: atomic admission, the reported tier,
       remaining quota and reset time across types, the records of each
       tier, counter reads and policy reads.
     -
   * - ``bucket_boundary``
     - A hot key on each bucket type (100 per 100 ms, ``B`` 100) restarts
       10 us before a window ends and then sends 2,000 calls 10 ns apart
       across the boundary, with costs of 100 and of 1. The calls admitted
       must equal the count worked out for each case, and their cost must
       not exceed ``B`` plus one refill.
     - STRADDLE
   * - ``bucket_large``
     - Limit 2^24 - 1 and ``B`` 1,000,000 on each type: calls of cost 65,535
       from 10 us before a window end, a stored ``U`` above 2^24 that must
       not saturate, then 5,001 calls 200 ns apart through the next window.
     -
   * - ``bucket_rewrite``
     - A drained key, then rewrites of the soft mark, ``W``, the limit,
       ``B``, the type to GCRA and the type to sliding window, each while
       600 calls of another key are in flight. Every rewrite but the first
       must restart the policy at ``now`` with the label moved on by three,
       and refill the drained key.
     -
   * - ``bucket_gcra_fraction``
     - A GCRA that restarts where the drain is 10 + 1/128 calls. A call at
       a drain of 11 is denied, and a call at the reset time, where the
       drain is 11 + 1/128, conforms.
     -
   * - ``bucket_reset_time``
     - Reset times just before a refill tick of a token bucket, and one call
       an hour on a token bucket and a GCRA of 1 per hour, just before a
       window boundary. The last call of each key has cost ``B``, comes
       exactly at the time plus ``reset_ns`` of the key's call before it,
       and must conform, on a refill instant inside a window and at a GCRA
       drain equal to ``U``.
     -
   * - ``bucket_cost_above_burst``
     - Costs of 11 and 20 against ``B`` 10 on an idle and on a drained
       bucket of each type are denied and change nothing. Costs of 10, 0
       and 1 follow, and a call of cost 0 on a bucket filled to exactly
       ``B`` conforms.
     -
   * - ``bucket_count_denied``
     - Denied calls counted by each bucket type move the level, capped at
       ``B``.
     - COUNT_DENIED
   * - ``bucket_grid``
     - A token bucket of 1 per us with ``B`` 1 and four keys that call at,
       1 ns after, 1 ns before, and both 1 ns before and at each of 1,000
       refill instants. Every token must be credited exactly at its instant
       and not 1 ns before, so the key at the instants conforms at each of
       them and the fourth key is denied 1 ns before each instant and
       conforms at it.
     -
   * - ``bucket_shapes``
     - ``B`` of 1 and of the limit, ``W`` of 1 ms and of one hour, and gaps
       of two windows. The last call of each key has cost ``B`` and comes
       exactly at the time plus ``reset_ns`` of the key's call before it,
       and must conform.
     -
   * - ``bucket_set_full``
     - Four live keys of a token bucket fill a set, and a fifth overflows
       under deny, mark and allow while a key of the set keeps calling. A
       GCRA key then meets the same full set. No record may be written.
     - FULL_DENY
   * - ``bucket_bad_write``
     - The reserved type, and ``B`` of 0 or of the limit plus one on each
       bucket type, answer SLVERR and leave the fields, the label and the
       start unchanged, and a drained key stays drained. ``B`` of 1 and of
       the limit are accepted, and a sliding window keeps any ``B``.
     -
   * - ``bucket_write_time``
     - Eight bucket policy writes on an idle block and eight while requests
       stream at up to one a cycle, each checked against the response time
       of the interface specification (section Policies).
     -
   * - ``bucket_reg_fields``
     - Policies after reset, every bit of each policy staging register, the
       read-only registers, the addresses past ``POL_BURST`` and every type
       code. ``B`` of 0, 1, the limit and the limit plus one (also 2^24) on
       each bucket type, limit 0, ``W`` at and beyond its range, and every
       field at its widest on policy 4,095. After each command every field
       and ``POL_RECIP`` are read back and compared with the written values
       and the reciprocal formula.
     -
   * - ``bucket_reg_refused``
     - Nine refused writes on a token bucket, a GCRA and a sliding window,
       each staged from a policy read and changed in one register (the limit
       alone below ``B``, for example). Fields, label, start and the stored
       ``U`` of two keys must stay, and calls then go on from the same
       buckets. An accepted soft mark write keeps the buckets and a limit
       write refills them.
     -
   * - ``bucket_reg_restart``
     - The label and start of ``POL_LABEL`` and ``POL_START`` after every
       kind of policy write, checked against the restart rule: writes that
       keep the windows, five restarting writes that each refill a drained
       key, a restart from the middle of a later window, six restarts in a
       row, and a write in the hold of a gate beat that restarts.
     -
   * - ``bucket_reg_labels``
     - Six policies of all types on the three tiers of two profiles, with
       traffic that steps, jumps four windows or more and arrives late.
       After each round the label of every policy and ``CTR_LABEL`` of each
       tier are compared with the restart rule, kept by the test apart from
       the model, and one or two policies are rewritten.
     -
   * - ``bucket_reg_write_time``
     - Every kind of policy write command (fields kept, limit, ``B``,
       ``W``, each type change, the same fields, and four refused writes)
       timed on an idle block and in traffic with ``AW`` and ``W`` apart,
       and a bucket command issued during initialization. Accepted writes
       are checked against the response time of the interface
       specification (section Policy command timing), refused writes
       against their 7 cycles, and read commands against their 15 cycles
       on the idle block and as a lower bound in traffic.
     -
   * - ``bucket_records``
     - Four token-bucket and four GCRA keys on one tier call every 100 us
       over 2.5 windows, and every record must be the first denial of its
       key in its window, compared field by field (24 records). A token
       bucket and a GCRA on two tiers of one call then give records of both
       tiers, of one tier across a boundary, and none where the event-sent
       bit is already set. In the build without events no burst may leave
       and the event window must answer DECERR.
     - RECORD, BUCKET_DENY
   * - ``bucket_statistics``
     - 2,500 calls on three profiles, one of which has a policy on two
       tiers, with marks and counted denials. The statistics of every policy
       must equal the verdicts of the decisions seen, tallied per enabled
       tier, before and after a read-and-clear and with reads in traffic.
     - BUCKET_MARK, COUNT_DENIED
   * - ``bucket_late_gate``
     - Late calls on each bucket type, within a window and across a
       boundary, with their late flags and records at ``now``. A gate beat
       2.5 ms ahead advances both policies without a restart, and one 50.5 ms
       ahead restarts them, where ``B`` calls of either
       type conform because the drains are exact. Then 800 random calls with
       late timestamps, gates and restarts.
     - LATE, RESTART, BUCKET_PREV_FRAME
   * - ``bucket_overflow``
     - A set full of token-bucket ways under actions 0 to 3 for a token
       bucket and a GCRA key, with the reported tier, remaining quota and
       reset time, no record, and the table-full statistics. A full tier 0
       then sits beside a GCRA tier with a way, whose own denial alone
       writes a record. Last, 400 calls of the five keys on both policies
       while the actions are rewritten, with the table-full statistics
       tallied from the decisions.
     - FULL_ALLOW, FULL_MARK, FULL_DENY
   * - ``bucket_soft_mark``
     - Token buckets of ``B`` 6 with soft marks 0, 1, 5 and 6 and GCRA of
       ``B`` 4 with 0, 1, 3 and 4, called at the window start and 100 ns
       later. A GCRA with soft mark 1 marks its first call 100 ns into a
       window, because the level is then a fraction above 1. A bucket mark
       beside a sliding tier that denies, 600 random calls, and four hot keys
       10 ns apart across a window boundary.
     - BUCKET_MARK
   * - ``bucket_type_change``
     - One policy on two tiers goes from sliding window to token bucket to
       GCRA and back, and the other way round, each write made while 600
       calls of another key are in flight. Every type change restarts the
       policy with the label moved on by three, refills the drained key and
       lets it write one record per tier again. Writes that change only
       ``B`` of a sliding window, or nothing, or only the soft mark, action
       and ``count_denied`` of a bucket, must not restart it. Three more
       type changes land while 600 calls of the drained key itself are in
       flight, and exactly the new burst or limit of them is admitted.
     - BUCKET_RESTART
   * - ``bucket_costs``
     - Costs of 0, ``B`` and the limit on each bucket type with ``B`` equal
       to and below the limit, at the window start and across a boundary,
       with the stored ``U``, then 800 calls of edge costs.
     - BUCKET_COST_ABOVE_BURST, BUCKET_DRAINED
   * - ``bucket_system_random``
     - Random bucket and sliding policies on up to three tiers of six
       profiles, with late timestamps, gates, back-pressure on every port,
       policy rewrites, counter reads and statistics reads and clears
       alongside, then the statistics balance and the event registers.
     - TOKEN_CALL, GCRA_CALL, BUCKET_DENY, BUCKET_MARK
   * - ``bucket_stress_rewrite``
     - Eight random policies, most of them buckets, on random profiles and
       6,000 requests with random costs, steps and late timestamps. While
       they run, software rewrites one policy every 60 to 700 cycles: its
       type, ``W`` (often from 1 ms to one hour or back), the limit, ``B``,
       the fields that keep the windows, nothing, or every field. Writes
       with ``B`` of zero or above the limit and with the reserved type
       must answer SLVERR. At least ten writes must restart a policy. In
       this test and the two below, the share of cycles with
       ``m_dec_tready`` high changes every 40 to 600 cycles among 0, 10,
       40, 70 and 100%, and each test fails when fewer decisions than
       requests, or fewer bucket calls than a quarter of the requests,
       were compared.
     - BUCKET_RESTART, BUCKET_DENY
   * - ``bucket_stress_hot``
     - Two hot keys and six keys of one set, with a bucket policy on each
       of the three tiers, costs up to twice ``B`` and denied calls counted
       on the key tier, where the two tenants have a token bucket and a
       GCRA of the same fields. The set overflows, and software flips
       ``count_denied``, the action and the soft mark, and now and then
       ``B``, while 5,000 requests run.
     - COUNT_DENIED, BUCKET_CAP, BUCKET_COST_ABOVE_BURST, TABLE_FULL,
       KEY_HAZARD
   * - ``bucket_stress_time``
     - Token buckets and GCRAs of 1 ms and of one hour beside random
       policies. Time jumps 60 times to the next or a later boundary of a
       policy, to 1 ns before one, by a fraction of a window, by a window
       and a fraction, or by two to six windows, and a burst of calls
       follows each jump. ``W`` is rewritten between 1 ms and one hour now
       and then. The run stays within eight hours of timestamps.
     - RESTART, BOUNDARY, ROLL_STALE
   * - ``bucket_stress_level_bound``
     - A GCRA of limit 2^24 - 1 per 2,143,592,804,556 ns with ``B`` 65,535
       and one call of cost ``B`` on an idle key 1 ns before the window
       ends. The stored ``U`` must equal the exact drain plus ``B``, with
       the drain worked out by the test from its definition in the
       interface specification (section Bucket policies), and must stay
       below ``limit + B``.
     -
   * - ``bucket_burst``
     - Token buckets and GCRAs of 1000 per 3 ms with ``B`` of 1, 2, 10 and
       1000. An idle key of each takes ``B + 1`` calls of cost one and one
       of cost 0 at one instant, at elapsed 0 and at two times where the
       drain is not whole. Exactly ``B`` calls must be allowed, the next
       denied and the call of cost 0 allowed on the full bucket. The
       remaining quota of every call, the reset times, the records and the
       stored ``U`` are compared with values worked out from the drain
       formulas.
     - TOKEN_CALL, GCRA_CALL, BOUNDARY, BUCKET_DENY, BUCKET_FILLED,
       BUCKET_ZERO_COST_FULL
   * - ``bucket_reset_replay``
     - Keys of both types at 7 per 1 ms, 1,000,003 per hour and 2^24 - 1
       per hour leave their buckets partly or fully used, early in a window
       or late enough that the reset time crosses the boundary. A call of
       cost ``B`` in the last nanosecond before the real-valued time at
       which the bucket is full must be denied, and one at the request's
       time plus the reported reset time must be allowed.
     - BUCKET_DRAINED, BUCKET_PREV_FRAME, BUCKET_DENY,
       BUCKET_RESET_NEXT_WINDOW
   * - ``bucket_gcra_a2``
     - Design review case A2 on GCRAs of 3600 per hour, 3600 per 1 ms and
       2^24 - 1 per hour with ``B`` 10. Ten calls at the window start are
       allowed and the eleventh denied. A call of cost 10 at the reported
       reset time, and a call at the first nanosecond at which the real
       GCRA frees one call, are allowed, and a call in the nanosecond
       before that is denied.
     - GCRA_CALL, BUCKET_DENY, BUCKET_DRAINED, BUCKET_FILLED
   * - ``bucket_gcra_a3``
     - Design review case A3: one GCRA call 2,080 ns before the end of a
       one-hour window at limit 2^24 - 1 (``B`` 1 and 2), and calls 2 ns
       and 1 ns before the end of a 1 ms window (limits 3600 and
       2^24 - 1). The stored ``U`` is read after the call, at the boundary
       and after the first call that conforms in the next window, and must
       equal the exact value and lie below the real-valued ``U`` by less
       than 2^-10 of a call. Calls in the nanosecond before the first
       conforming time are denied.
     - BUCKET_PREV_FRAME, BOUNDARY, BUCKET_DRAINED,
       BUCKET_RESET_NEXT_WINDOW
   * - ``bucket_token_grid``
     - Token buckets with ``B`` 1 of 1000 and 48 per 1 ms and of 3600 and
       7,000,000 per hour, so that the limit divides ``W`` or not. Keys
       take the first nine tokens of a window and the last nine up to the
       next window start, each call at the first nanosecond with
       ``e x limit >= k x W`` (exact or not) allowed and the call in the
       nanosecond before it denied.
     - TOKEN_CALL, BOUNDARY, BUCKET_PREV_FRAME, BUCKET_TOKEN_INSTANT
   * - ``retry_sliding``
     - Design review case A4 (a wait of 100,001 ns, field ``0x1E1B``) and its
       replay.
       Waits within the window and into the next at ``W`` of 1 ms and
       3,600 s, at ``e = 0`` and ``e = W - 1``, a lane longer than ``W``
       capped at exactly ``W``, cost 0, a cost above the limit (``0xFFFF``),
       ``prev`` 0, and ``curr'`` saturated at 2^24 - 1 (``0x2BA9``).
     -
   * - ``retry_bucket``
     - Token buckets and GCRAs whose level reaches ``B - c`` within the
       window and across its end, a cost above ``B`` (no time), cost 0, and
       ``W`` of 1 ms and 3,600 s, with replays at the decoded waits.
     -
   * - ``retry_full_set``
     - Design review case A5. A row full of the request's own policy gives
       ``2W - e``, and ``W - e`` one window later. A call 1 ns before window
       A + 2 waits exactly 1 ns and is allowed at the window start. A row of
       other policies frees first in its second way, followed by a replay.
       Allow and mark report 0, and in builds with two or more tiers a full
       tier 0 under allow or mark beside a denying tier 1 reports tier 1's
       wait. A cost above the limit of a full tier under allow gives
       ``0xFFFF``.
     - FULL_DENY
   * - ``retry_field``
     - Waits of exactly 4,095, 2,049, 2,048, 2,047, 1,024, 1,023 and 1 ns,
       requests late by 500 and 5,000 ns, 0 on allowed and marked calls of a
       sliding window and a GCRA, and the largest value: a timestamp of 0
       after a jump to 9e18 ns gives ``0xD7CF``.
     -
   * - ``retry_tiers``
     - Design review case A1 with sliding windows, token buckets and GCRAs:
       the tier that counts the denied call and allows gives the longer
       wait, which the field takes, with replays. Three joins of mixed types
       that take tier 0, 1 and 2 in turn, and a join with no time. The test
       fails on a build with fewer than two tiers.
     -
   * - ``retry_replay``
     - 2,000 requests of random costs, some late, on 19 key and profile
       pairs, five of whose keys share one row. Each denied call is
       presented again alone at its timestamp plus the decoded field and
       must be allowed or marked, and a denied call with a field of 0 fails.
       The test prints its counts and fails below 150 replays.
     -
   * - ``retry_late_limits``
     - Late calls whose lateness makes the whole wait: carries of the field
       at 2^21 - 1 and 2^32 - 1, the rounding of 2^48 + 2^38 + 1, 2^63, and
       2047 x 2^53 (``0xDBFF``), the largest value whose decoded wait a
       timestamp can still reach. The call of timestamp 0 is denied 1 ns
       before that wait and allowed at it.
     -
   * - ``retry_late_overflow``
     - A call of timestamp 0 whose wait is 2047 x 2^53 + 1. The wait rounds
       up to 2^64 (``0xDC00``), which passes 2^64 - 1, so the field is no
       time.
     -
   * - ``retry_late_sum``
     - Calls whose timestamp plus decoded field is exactly 2^64 - 1, which
       keep their time, and calls 1 ns later with the same code, which
       reach 2^64 and get no time. This is done at ``0xD801`` (a late call
       with a wait of 2^63 + 2) and at ``0x2FA2`` (a wait of 2 ms after a
       jump to 2^64 - 2,000,897), where ``2^64 - 1 - ts`` falls exactly on a
       code and 1 ns below it.
     -
   * - ``retry_late_beyond``
     - A jump to 2^64 - 1,500,000, after which every wait ends past 2^64 - 1:
       a wait of 2 ms on time, a late call from timestamp 0 whose wait of
       2^64 + 500,000 rounds up to ``0xDC01``, and one from 2^53 that rounds
       up to 2^64. Every field is no time.
     -
   * - ``retry_sliding_edges``
     - ``W = 2^41`` with ``d = 4``, where each lane is a whole multiple of
       2^34 - 1 with nothing to round, ``W`` of 3,600 s with ``d = 2^23`` and
       ``a = 2^23 - 1``, limit 0 with cost 0, and three tiers in which the
       tier that allowed and counted the call has ``h = prev`` (no wait) and
       then ``h = prev - 1`` (the largest wait). The test fails on a build
       with fewer than three tiers.
     -
   * - ``retry_bucket_edges``
     - Cost ``B``, whose wait equals the reset time of the same decision,
       cost between ``B`` and the limit (no time), and the extreme rates:
       1 per 3,600 s - 1 ns (``z + 10 = 0``) and 2^24 - 1 per 1 ms
       (``z + 10 = 45``) with waits of 1 and 2 ns. Buckets filled at the end
       of a window and denied at the start of the next, on the rolled value
       ``U_old - limit``, with and without ``count_denied``.
     -
   * - ``retry_full_edges``
     - A full row of a token policy under deny with ways of its own and of
       another policy, where the other policy frees first, cost between
       ``B`` and the limit (no time), a full tier under mark with a cost
       above its limit beside a denying tier (no time), and a row whose
       coarse expiry wraps past 2^26, with a late call and a replay.
     - FULL_DENY, FULL_MARK
   * - ``retry_tier_enables``
     - A tier disabled in the profile, and in the one-tier build tiers 1
       and 2 enabled in the profile, each with a policy of limit 0 that
       would otherwise give no time.
     -
   * - ``throughput_random``, ``throughput_hot``, ``one_bank``
     - Measured targets, below. With ``+bucket_policies``, token-bucket and
       GCRA policies run beside the sliding windows. Each tier of each
       profile of ``throughput_random`` picks one of the three types, the hot
       key of ``throughput_hot`` has a GCRA, a token bucket and a sliding
       window on its three tiers, and the keys of ``one_bank`` are spread
       over three routes, one for each type.
     - With ``+bucket_policies``: TOKEN_CALL and GCRA_CALL in all three,
       BUCKET_DRAINED and MIXED_TYPES in ``throughput_random``,
       BUCKET_PREV_FRAME in ``throughput_hot``
   * - ``gate_replay``
     - 20,000 beats 1 us apart, about 575 times faster than real time, after
       one gate beat. Every hold must be one gate hold of 4,120 cycles, one
       for every 1,000 or 1,001 beats, and the throughput is reported.
     -

Wildcard classification tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TCAM tests live in ``dv/tests/ldn_test_tcam.svh`` and run in the default
and one-tier builds. The reference model classifies in the order of the
specification (exact entry, lowest valid TCAM entry, default entry) and
counts TCAM_HIT, TCAM_OVERLAP (more than one entry matched), TCAM_HIDDEN (an
exact entry hid a matching TCAM entry), TCAM_MISS (valid entries, none
matched) and TCAM_INVALID_SKIPPED (an invalid entry would have matched), and
the hits of every index.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - What it checks
     - Cover points
   * - ``tcam_lookup``
     - Overlapping entries where the index decides, an exact entry that
       hides a TCAM match, a TCAM match that hides the default entry, an
       invalid entry that would match, a catch-all mask and a mask with one
       care bit.
     - TCAM_HIT, TCAM_OVERLAP, TCAM_HIDDEN, TCAM_MISS,
       TCAM_INVALID_SKIPPED
   * - ``tcam_every_index``
     - Each of the 256 entries answers at least once, each with its own
       policy limit, so that a wrong index shows in the decision.
     - Every index of TCAM_HIT
   * - ``tcam_traffic``
     - One request a cycle spread over exact, wildcard and default profiles:
       no TREADY hold in the measured stream and at least 0.999 decisions
       per cycle, with the latency of every decision checked. With
       ``+hot_key`` every request is one key on a wildcard profile.
     - TCAM_HIT, DEFAULT_ENTRY
   * - ``tcam_write_order``
     - Entry 7 rewritten between tenant 5 and tenant 9 while requests of
       both keys stream back to back, the command a cycle later each round,
       so that the stolen slot falls just before and just after a request of
       the old and of the new key in both orders. A request between the W
       handshake and the response must see the whole old or the whole new
       entry.
     - TCAM_HIT
   * - ``tcam_write_traffic``
     - Random rewrites of sixteen entries under one beat a cycle, every
       decision against the model.
     - TCAM_HIT
   * - ``tcam_registers``
     - SLVERR for indices 256 and above and for targets 5 to 7 with nothing
       written, read-back of every field, the mask registers left alone by
       other targets, ``CONFIG`` and ``VERSION``, and a command issued during
       the initialization pass that completes after it.
     -
   * - ``tcam_reset``
     - Reset in the middle of traffic with entries written, then every entry
       reads zero and misses (also from random register state).
     - TCAM_MISS

The classification unit testbench (``ldn_classify``) checks the same order
against its own expectation, the slots just ahead of and just behind each
TCAM rewrite for every pair of old and new key, SLVERR without a slot, and
a reset with a write in flight. ``ldn_cls_match`` drives the match and the
encoder at 256, 8 and 2 entries against a loop over the entries, with edge
cases (no valid entry, only entry 0, only the last entry, one care bit,
every index as the lowest hit, adjacent pairs) and random vectors, about
29,700 checks a seed. The checker ``ldn_classify_checker`` asserts that the
encoder's hit is the OR of the match bits and its index the lowest match,
that value, mask and valid are written only in the command's slot at stage 2
and the profile only at stage 3, and that the answer moves only at stage 5.
Its cover points ``c_tcam_overlap``, ``c_tcam_beside_key_write`` and
``c_tcam_entry`` count overlapping matches, a key write beside a hit and a
lookup answered by the TCAM.

Seed sweep of the random tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Outside CI, the random tests were run once on new seeds with the test runner
(``dv/tests/run_tests.py`` on a copy of the test list): ``random`` on seeds
1000 to 1130 in the four builds, some with ``+bucket_percent=100`` or ``66``
and some with a random start state, and ``throughput_hot``,
``throughput_random`` and ``one_bank`` with ``+bucket_policies`` on seeds
1200 to 1207. Under Verilator 45 runs judged 794,000 decisions and 1,163,491
bucket calls, and in the simulator 8 runs of ``random`` were made. Every
decision and bucket call equalled the model. Three runs from a random start
state failed in bound checkers before any traffic, because a checker could
start on a short reset pulse from the reset registers' power-up state. The
checkers now start only on a reset held for three edges, and two of those
seeds stay in the test list (``random`` 1040 and 1041). One shortened
``throughput_hot`` run of 30,000 requests failed only on its cover point of a
previous-window forward, which that length cannot reach.

Two rows were seen to depend on their random stream when the request driver
briefly created an object of its own, which moves every later draw of the
test by one. In the simulator, ``policy_write_time`` (seeds 3 and 74) then
lost the watched policy write, because its watcher took the write's W only
after its AW, while the block may accept W first. The watcher now pairs AW
and W by their order, and both seeds pass. ``bucket_stress_time`` in the
one-tier build (seed 163) then missed its cover point of a GCRA tier with a
way. The driver no longer creates the object, so every row keeps its stream,
but that row reaches the cover point only through its seed.

Unit tests of the bucket arithmetic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three unit tests of ``dv/tests.mk`` check the bucket arithmetic apart from
the top level. Each runs in both simulators on the seeds given.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Seeds
     - What it checks
   * - ``ldn_interp``
     - 1 to 3
     - Every bucket output of the interpolation unit (bound, drain and cap
       for both label bits, restart, full and floor levels, and the cost
       test) against the exact drain in 128-bit arithmetic, with the drain
       rate driven from its definition, on 960 corner slots and 20,000
       random slots.
   * - ``ldn_commit_bucket``
     - 1
     - ``ldn_commit`` with one token-bucket tier and hazard and
       interpolation values worked out by hand: every row of the update
       table, the previous-window floor and forward, the record, the
       refill time and a counter read (document "Counter path", section
       Verification).
   * - ``ldn_ref_selftest``
     - 1 and 2
     - The bucket functions of the reference model: drains and update table
       rows worked by hand, 20,000 random drains and the grid marks at the
       ends of the ranges (``W`` of 1 ms, 3,333,333 ns, 2^41 - 1 ns and
       3,600 s, ``limit`` of 1 to 2^24 - 1), each checked as an exact floor,
       in real arithmetic and by a second integer method, 20,000 rates and
       reset times against the real-valued time with a call of cost ``B``
       replayed at the reset time and 1 ns before the drained instant, the
       ideal forms made to fail on purpose, streams of 20,000 calls of one
       hot key on each type judged by the ideal forms, bursts of ``B`` calls
       at one instant, and token grids on which every token is taken at its
       first nanosecond and none 1 ns before.

The ``bucket`` phase of ``ldn_policy`` checks the type and ``B`` fields, the
refused writes, the rate ``T`` and its shift, and the restart rule (document
"Policy unit", section Verification).

Reset tests
~~~~~~~~~~~

The block has two resets: ``rst_n``, which resets everything, and the soft
reset of the event engine (``EVT_CTRL.soft_reset``). Each is tested alone, in
mid-traffic, and with an access in the first cycle in which the
specification allows one. Edge 0 is the first rising edge that samples
``rst_n`` high, so after ``rst_n`` the first allowed handshake is at edge 2.
Beside these tests, the scoreboard and ``ldn_top_checker`` check the closed
ports at every reset of every run. The first edge that samples ``rst_n`` low
still shows the outputs from before it, so both check from the edge after it.

The tests ``reset_register_write``, ``reset_register_read``,
``reset_request_stream``, ``reset_host_burst`` and ``reset_decision_held``
pull ``rst_n`` so that its first low edge falls a chosen number of edges
after a handshake, at the handshake itself included, and hold it for two to
six edges. A port monitor in these tests checks the following:

- every valid and ready output is low from the edge after the first low edge
  through edge 1;
- until a read of ``STATUS`` shows ``init_done``, a write or read response
  comes only for an access made after the ports opened, and
  ``s_req_tready``, ``m_dec_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``
  and ``irq`` stay low;
- no decision of a request sent before the reset is shown afterwards.

After each reset the block is set up as after power-up and the same 300
requests are sent at full rate. Their decisions, tag aside, and the cycles
with ``s_req_tready`` low must equal those after power-up, besides the
scoreboard's comparison with the restarted model.

Whether the block ignores a transfer at the first low edge cannot be seen at
the ports, because every unit enters reset two edges later and the
initialization pass clears every table. The tests therefore check that
nothing of such a transfer shows afterwards, and that the testbench counts
it as not made (a register access completes at the manager only when its
response came before the reset edge). Each test names the phase that every
reset edge met (for example "W before AW, only the first taken" or "decision
taken, queue full") and fails if a phase in its list was never met.

.. list-table::
   :header-rows: 1
   :widths: 16 24 30 30

   * - Reset
     - Alone
     - In mid-traffic
     - Access at the first allowed edge
   * - ``rst_n``
     - The power-up reset of every test, at least five edges long.
     - ``reset_traffic`` (ten edges, with requests, decisions and register
       reads in flight), ``reset_dma`` (six edges, with record bursts owed a
       response) and ``burst_reset`` (six edges, with W beats half sent).
       The five phase tests above (two to six edges, at and around every
       handshake).
     - ``reset_traffic``: a read and a write presented as ``rst_n`` rises
       must wait through edges 0 and 1 and be accepted at edge 2.
       ``burst_reset``: a read and a write presented in the cycle after edge
       1 must be accepted at edge 2.
   * - ``rst_n`` held for exactly two edges
     -
     - ``reset_traffic``, second reset, with requests, decisions and a
       register read in flight.
     - ``reset_traffic``: a read and a write presented in the cycle after
       edge 1 must be accepted at edge 2.
   * - Event engine soft reset
     - ``event_error``, after every record has been answered.
     - ``burst_soft_reset`` (W beats half sent) and ``host_errors`` (bursts
       owed a response).
     - ``burst_soft_reset``: a read and a write presented in the cycle after
       the last B response must be accepted in the first cycle after the
       drain ends.

Measured targets
----------------

Each target is printed by its test as a ``measured`` line and repeated in the
closing report.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Measurement
     - Pass rule
   * - One decision per cycle, random keys
     - ``throughput_random``
     - 100,000 requests over 20,000 keys, 64 profiles, three tiers, TVALID
       always high, ``m_dec_tready`` always high. Cycles with TVALID high and
       TREADY low are counted after the first 2,000 acceptances.
     - Zero holds
   * - One decision per cycle, single hot key
     - ``throughput_hot``
     - The same with one key.
     - Zero holds
   * - Distinct keys in one bank
     - ``one_bank``
     - 20,000 new keys whose tier-0 hash gives bank 0 (found with the
       model's hash), on the key tier alone. With ``+returning_keys=3000``,
       3,000 such keys cycled over 20,000 requests on all three tiers, each
       keyed by the digest, and with ``+aim_all_tiers`` as well, keys whose
       hash gives bank 0 in every tier. Acceptances per cycle after the
       warm-up.
     - At least 0.5
   * - Fixed latency of at most 40 cycles
     - Every test
     - Latency of every decision, exact when the queue is empty.
     - 40 cycles for every policy type
   * - Decisions equal the model
     - Every test
     - Every decision beat compared.
     - No mismatch
   * - Accuracy bound
     - Every test
     - Exact integer comparison of each estimate with the real formula, and
       the largest excess in real arithmetic.
     - Never below, always under 1/64
   * - Record throughput in a denial storm
     - ``burst_storm``
     - Every request over the limit of every tier, so every tier with a way
       emits a record, with a host that accepts every beat. W beats per
       cycle from the first beat to the last.
     - At least 1.0

The throughput tests send one beat at ``ts`` 100 ms, which is a gate beat
and starts every policy's windows, then stream from 50 us before the next
1 ms boundary. Each step is 0 to 3 ns, and the stream never runs ahead of one
clock period (1.739 ns) a beat since its start, so the timestamps advance no
faster than real time and the gate fires only at the first beat.

``gate_replay`` measures the other side of that rule. Its row of
``dv/tests/tests.list`` (seed 306) sends 20,000 beats 1 us apart. Run by the
top-level runner of ``make test`` in either simulator, it saw 19 gate holds of
4,120 cycles in all. The 18,003 beats after the warm-up met 18 of them and
ran at 0.1953 requests per cycle, as the interface specification (section
Time gate) predicts.

The three throughput targets are also measured with bucket policies, under
the same pass rules. These runs of ``dv/tests/tests.list`` print the figures
below under ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Option
     - Seed
     - Result
   * - ``throughput_random``
     - ``+bucket_policies``
     - 84
     - 1.0000 decisions per cycle, no hold after warm-up
   * - ``throughput_hot``
     - ``+bucket_policies``
     - 85
     - 1.0000 decisions per cycle, no hold after warm-up
   * - ``one_bank``
     - ``+bucket_policies``
     - 86
     - 0.7438 decisions per cycle under Verilator and 0.7443 in the
       simulator, new keys on the key tier alone

Cover points
------------

The cover points of the test plan are SVA ``cover property`` statements in
modules bound to the design, so every Verilator run counts them and ``make
coverage`` reads their counts from the coverage database. They watch the
block's ports and the interfaces between units, apart from a few that need a
unit's own state (the classification way, the restart of a policy, the ring
slot). ``ldn_ctr_cover`` keeps a copy of every way written to its bank and
compares each write with the way it replaces. Its hazard points count writes
less than 28 cycles apart, which is the counter path's depth up to the
commit's outputs (``STAGE_DECISION + 1``, ``COMMIT_LATENCY`` in the model).
The retry stages after the commit write no way, so they are not counted.
``ldn_top_cover`` follows the tier-0 key of every request for the 15 cycles
between the counter path's entry and the commit's outputs, which is the time
a request is in flight there.

The reference model counts the same events under the upper-case names. Every
test prints the model's counts that are not zero, and a directed test fails
when the model never saw its scenario (the last column of the test table).

The hit counts below are the totals of the ``make coverage`` run of ``.ci/run`` over every
unit test and every top-level run, all instances and builds together. The
three TCAM points were added with the TCAM, and their counts are those of the
``.ci/run`` of that revision.

.. list-table::
   :header-rows: 1
   :widths: 24 22 42 12

   * - Point
     - Written in
     - Event
     - Hits
   * - ``c_allow``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``ALLOW``: a decision with verdict allow leaves the block.
     - 169,058
   * - ``c_mark``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``MARK``: a decision with verdict mark leaves.
     - 16,134
   * - ``c_deny``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``DENY``: a decision with verdict deny leaves.
     - 126,907
   * - ``c_late``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``LATE``: a decision carries the ``late_ts`` flag.
     - 36,001
   * - ``c_full_allow``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``TABLE_FULL`` and ``FULL_ALLOW``: a decision with ``table_full`` and verdict allow.
     - 12,488
   * - ``c_full_mark``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``FULL_MARK``: ``table_full`` with verdict mark.
     - 10
   * - ``c_full_deny``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``FULL_DENY``: ``table_full`` with verdict deny.
     - 98
   * - ``c_soft_mark``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``SOFT_MARK``: a mark without ``table_full`` and with quota remaining.
     - 13,122
   * - ``c_count_denied``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``COUNT_DENIED``: a denied request of which a ``count_denied`` tier took part.
     - 12,183
   * - ``c_no_tier``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``NO_TIER``: a request enters the counter path with no tier enabled.
     - 4,170
   * - ``c_boundary``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``BOUNDARY``: an enabled tier has ``elapsed`` 0.
     - 186
   * - ``c_cost_above_limit``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``COST_ABOVE_LIMIT``: the cost is above the limit of an enabled tier.
     - 6,246
   * - ``c_way0_hit``
     - ``dv/checkers/ldn_classify_checker.sv``
     - The classification finds the key in way 0.
     - 1,393,979
   * - ``c_way1_hit``
     - ``dv/checkers/ldn_classify_checker.sv``
     - ``WAY1_HIT``: the key is found in way 1 only.
     - 25,285
   * - ``c_stash_hit``
     - ``dv/checkers/ldn_classify_checker.sv``
     - ``STASH_HIT``: the key is found in the stash only.
     - 229
   * - ``c_default_entry``
     - ``dv/checkers/ldn_classify_checker.sv``
     - ``DEFAULT_ENTRY``: no exact or TCAM entry matches.
     - 293,799
   * - ``c_tcam_entry``
     - ``dv/checkers/ldn_classify_checker.sv``
     - ``TCAM_HIT``: a TCAM entry answers, no exact entry matches.
     - 27,271
   * - ``c_tcam_overlap``
     - ``dv/checkers/ldn_classify_checker.sv``
     - ``TCAM_OVERLAP``: more than one TCAM entry matches.
     - 30,158
   * - ``c_tcam_beside_key_write``
     - ``dv/checkers/ldn_classify_checker.sv``
     - A TCAM value, mask and valid write lands in the cycle after a lookup
       hit the TCAM.
     - 343
   * - ``c_allocate``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``ALLOCATE``: a way is written for a key that did not hold it.
     - 72,977
   * - ``c_allocate_expired``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``ALLOCATE_EXPIRED``: the way taken was live and could only be expired.
     - 2,962
   * - ``c_allocate_stale``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``ALLOCATE_STALE``: the way taken was a stale way of the same policy.
     - 168
   * - ``c_shared_row``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``SHARED_ROW``: the allocation lands in a row with another valid way.
     - 21,225
   * - ``c_roll_one``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``ROLL_ONE``: a key's way moves on one window, ``curr`` becoming ``prev``.
     - 19,762
   * - ``c_roll_stale``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``ROLL_STALE``: a key's way moves on two or more windows.
     - 9,693
   * - ``c_expired_match``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``EXPIRED_MATCH``: a key takes its own way again one window on, with its count dropped, because the way had expired and was the lowest free way.
     - 13,936
   * - ``c_straddle``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``STRADDLE``: a one-window roll of a way written less than 28 cycles before.
     - 146
   * - ``c_key_hazard``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``KEY_HAZARD``: a key's way is written twice less than 28 cycles apart.
     - 538,399
   * - ``c_row_hazard``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``ROW_HAZARD``: another way of the row was written less than 28 cycles before.
     - 2,608
   * - ``c_saturate``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``SATURATE``: a way is written with ``curr`` at 16,777,215.
     - 132
   * - ``c_prev_nonzero``
     - ``dv/checkers/ldn_ctr_cover.sv``
     - ``PREV_NONZERO``: a way is written with a non-zero ``prev``.
     - 250,202
   * - ``c_restart``
     - ``dv/checkers/ldn_policy_cover.sv``
     - ``RESTART``: the time gate restarts a policy.
     - 497,912
   * - ``c_record``
     - ``dv/checkers/ldn_event_cover.sv``
     - ``RECORD``: a record is issued to the ring.
     - 8,356
   * - ``c_record_drop``
     - ``dv/checkers/ldn_event_cover.sv``
     - ``RECORD_DROP``: a record is dropped.
     - 359
   * - ``c_ring_wrap``
     - ``dv/checkers/ldn_event_cover.sv``
     - A record is issued to slot 0 after earlier records, so the ring wraps.
     - 3
   * - ``c_soft_reset_owed``
     - ``dv/checkers/ldn_event_cover.sv``
     - A soft reset starts with host bursts owed a response.
     - 2
   * - ``c_hold_credits``
     - ``dv/checkers/ldn_top_cover.sv``
     - TVALID waits with no decision credit left.
     - 14,596
   * - ``c_hold_pool``
     - ``dv/checkers/ldn_top_cover.sv``
     - TVALID waits on a hold of a counter bank's write-back pool.
     - 8,126
   * - ``c_hold_stats``
     - ``dv/checkers/ldn_top_cover.sv``
     - TVALID waits on a hold of the statistics.
     - 5,906
   * - ``c_hold_events``
     - ``dv/checkers/ldn_top_cover.sv``
     - TVALID waits on a hold of the event queue.
     - 9,792
   * - ``c_hold_stolen``
     - ``dv/checkers/ldn_top_cover.sv``
     - TVALID waits on a slot taken by a control request, the scrubber or a table command.
     - 712
   * - ``c_hold_init``
     - ``dv/checkers/ldn_top_cover.sv``
     - TVALID waits during initialization.
     - 8,192
   * - ``c_hold_disable``
     - ``dv/checkers/ldn_top_cover.sv``
     - TVALID waits while the block is disabled.
     - 2,634
   * - ``c_hold_gate``
     - ``dv/checkers/ldn_top_cover.sv``
     - TVALID waits during a time-gate pass.
     - 1,241,773
   * - ``c_egress_full_stall``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``m_dec_tready`` is low with the egress queue full.
     - 623
   * - ``c_aw_before_w``
     - ``dv/checkers/ldn_top_cover.sv``
     - The register port has accepted more AW than W beats.
     - 5,132
   * - ``c_w_before_aw``
     - ``dv/checkers/ldn_top_cover.sv``
     - The register port has accepted more W than AW beats.
     - 5,168
   * - ``c_b_decerr_between_okay``
     - ``dv/checkers/ldn_top_cover.sv``
     - Three B responses in a row read OKAY, DECERR, OKAY.
     - 1
   * - ``c_r_decerr_between_okay``
     - ``dv/checkers/ldn_top_cover.sv``
     - Three R responses in a row read OKAY, DECERR, OKAY.
     - 9
   * - ``c_host_okay``
     - ``dv/checkers/ldn_top_cover.sv``
     - A host B response of OKAY.
     - 2,221
   * - ``c_host_exokay``
     - ``dv/checkers/ldn_top_cover.sv``
     - A host B response of EXOKAY (waived).
     - 0
   * - ``c_host_slverr``
     - ``dv/checkers/ldn_top_cover.sv``
     - A host B response of SLVERR.
     - 2
   * - ``c_host_decerr``
     - ``dv/checkers/ldn_top_cover.sv``
     - A host B response of DECERR.
     - 2
   * - ``c_reset_host_owed``
     - ``dv/checkers/ldn_top_cover.sv``
     - ``rst_n`` falls with host bursts owed a response.
     - 2
   * - ``c_counter_key_in_flight``
     - ``dv/checkers/ldn_top_cover.sv``
     - A counter read or clear enters the counter path less than 15 cycles behind a request of the same tier-0 key.
     - 7
   * - ``c_policy_write_in_gate``
     - ``dv/checkers/ldn_top_cover.sv``
     - A policy table write reaches the policy unit during a time-gate pass.
     - 57
   * - ``c_hot_key_crosses_window``
     - ``dv/checkers/ldn_top_cover.sv``
     - A request enters the counter path less than 15 cycles behind a request of the same tier-0 key in another window.
     - 250
   * - ``c_mixed_sliding_bucket``
     - ``dv/checkers/ldn_commit_cover.sv``
     - ``MIXED_TYPES``: a request has a sliding-window tier and a bucket tier enabled.
     - 179,716
   * - ``c_mixed_token_gcra``
     - ``dv/checkers/ldn_commit_cover.sv``
     - A request has a token-bucket tier and a GCRA tier enabled.
     - 143,176
   * - ``c_tier0_sliding``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - Tier 0 decides with a way of a sliding-window policy.
     - 644,559
   * - ``c_tier0_token``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - Tier 0 decides with a way of a token-bucket policy.
     - 51,652
   * - ``c_tier0_gcra``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - Tier 0 decides with a way of a GCRA policy.
     - 163,419
   * - ``c_tier1_sliding``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - The same for tier 1, sliding window.
     - 424,120
   * - ``c_tier1_token``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - The same for tier 1, token bucket.
     - 139,879
   * - ``c_tier1_gcra``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - The same for tier 1, GCRA.
     - 41,506
   * - ``c_tier2_sliding``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - The same for tier 2, sliding window.
     - 532,367
   * - ``c_tier2_token``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - The same for tier 2, token bucket.
     - 33,735
   * - ``c_tier2_gcra``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - The same for tier 2, GCRA.
     - 39,101
   * - ``c_bucket_drained``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - ``BUCKET_DRAINED``: a bucket tier with a way finds its bucket drained.
     - 263,701
   * - ``c_bucket_prev_forward``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - ``BUCKET_PREV_FRAME``: a bucket level of the previous window comes from a slot still in flight.
     - 18
   * - ``c_bucket_prev_row``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - ``BUCKET_PREV_FRAME``: a bucket level of the previous window comes from the row.
     - 10,521
   * - ``c_bucket_denied_cap``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - A denied call of a ``count_denied`` bucket, not drained, raises the level past the cap ``D + B``.
     - 27,036
   * - ``c_bucket_denied_floor``
     - ``dv/checkers/ldn_commit_tier_cover.sv``
     - A denied call without ``count_denied`` finds a drained level of the previous window, which is set to ``D``.
     - 1,315

The tier points of tiers 1 and 2 exist only in builds with those tiers. The
model counts the token-bucket and GCRA tiers of every tier together
(``TOKEN_CALL`` and ``GCRA_CALL``). It also counts bucket events that no
cover module watches: a drained
bucket of the previous window (``BUCKET_PREV_DRAINED``), the count-denied cap
(``BUCKET_CAP``), a cost above ``B`` (``BUCKET_COST_ABOVE_BURST``), a bucket
tier's own denial (``BUCKET_DENY``) and mark (``BUCKET_MARK``), a bucket tier
reported (``BUCKET_REPORTED``) and a policy write that restarts a bucket
policy (``BUCKET_RESTART``).

The model counts the tiers of certain gate beats, those at or beyond ``now``
plus 1 ms, by what the beat does to the tier's policy. It counts an advance of
one, two or three windows from the window of ``now`` (``GATE_ADVANCE_1`` to
``GATE_ADVANCE_3``), a restart (``GATE_RESTART``), a bucket tier that
advances or restarts (``GATE_BUCKET``), and a beat with one tier advancing
and another restarting (``GATE_MIXED``).

The checkers hold 51 further cover points on the units' own
handshakes, pools and queues. ``make coverage`` lists them in
``build/coverage/report.txt`` with their counts, and every one of them was hit
in the same run.

``c_expired_match`` counts a key that takes its own expired way again as the
lowest free way, with a label difference of exactly one. A way expires two
windows after the start of its own window, and a restart moves the label on by
three, so at the top level the point needs the 20-bit label to wrap, after
2^20 + 1 windows. The counter path bench drives labels and times directly and
reaches it in its expired-way cases, and ``expired_key`` checks the same
decision at the top level with a label difference of two, which
``c_roll_stale`` counts.

Accuracy against a sliding log
------------------------------

``dv/accuracy/sliding_accuracy.py`` applies the fixed-point admission rule of
one key to Poisson, on-off and ramp traffic and compares it with an exact
sliding log of admitted calls. Every call costs 1 and each case runs for 40
windows. For each case the script prints the calls admitted by each rule, the
largest admitted count in any true sliding window, the over-admission above
the limit and the largest excess of the estimate over the real formula. It
reports and does not gate, and it exits non-zero only when it cannot run. You
run it outside CI with::

   make accuracy

These figures were printed by ``make accuracy`` (seed 1).

.. list-table::
   :header-rows: 1

   * - Traffic
     - W
     - Limit
     - Largest window count
     - Over-admission
   * - Poisson
     - 1 ms
     - 100
     - 109
     - 9.0%
   * - On-off
     - 1 ms
     - 100
     - 171
     - 71.0%
   * - Ramp
     - 1 ms
     - 100
     - 106
     - 6.0%
   * - Poisson
     - 1 s
     - 1,000
     - 1,010
     - 1.0%
   * - On-off
     - 1 s
     - 1,000
     - 1,794
     - 79.4%
   * - Ramp
     - 1 s
     - 1,000
     - 1,031
     - 3.1%
   * - Poisson
     - 3,600 s
     - 2,000
     - 2,008
     - 0.4%
   * - On-off
     - 3,600 s
     - 2,000
     - 3,179
     - 58.9%
   * - Ramp
     - 3,600 s
     - 2,000
     - 2,048
     - 2.4%

The largest excess of the estimate over the real formula was 0.0039 in every
case. On-off traffic over-admits most, because a burst that starts late in one
window and continues into the next is weighed against a previous count that
the rule assumes to be spread evenly.

Accuracy of the bucket policies
-------------------------------

``dv/accuracy/bucket_accuracy.py`` runs the fixed-point token bucket and GCRA
of one key with the integer arithmetic of the interface specification (section
"Bucket policies"), including the roll of the entry into a new window and the
restart rule, and compares each with an exact form. The exact token bucket
gives token ``k`` at the first nanosecond with ``t x limit >= k x W``,
counting ``t`` from the policy's window start. The exact GCRA keeps its
theoretical arrival time in rational arithmetic (held as ``TAT x limit`` in
integers), with emission interval ``W / limit`` and tolerance
``(B - 1) x W / limit``.

Each exact form runs twice. Run alone on the traffic, it gives the admitted
count that over-admission and under-admission are measured against. Run
again on the decisions of the fixed-point rule, it is compared with that
rule before and after every call, and the script fails when any of these
occurs:

- A token-bucket decision or level differs from the exact one.
- A GCRA level is 2^-10 of a call or more from the exact level, on either
  side.
- The fixed-point GCRA denies a call that the exact form admits, or admits
  one whose exact level plus cost is 2^-10 of a call or more above ``B``.
- ``U`` is negative or reaches ``limit + B``.

Over-admission is the sum over all runs of the calls that the fixed-point
rule admitted beyond the exact count of the same run, and under-admission
is the sum of the shortfalls. Both are reported and do not gate. ``make
accuracy`` runs the script after the sliding-log comparison and fails when
a check fails or the script cannot run.

Traffic and parameters
~~~~~~~~~~~~~~~~~~~~~~

Each of the three traffic shapes of the sliding-log comparison runs against
72 parameter sets with seed 1. Poisson traffic runs at 1.5 times the refill
rate, on-off traffic sends bursts at 6 times the rate separated by gaps of
0.2 to 5 time units, and the ramp climbs from 0.05 to 3 times the rate.
Twelve sets are corners, with ``W`` of 1 ms, 2^20 ns, 2^21 - 1 ns, 1 s,
2^41 - 1 ns, 2^41 ns and 3,600 s, ``limit`` of 1 to 2^24 - 1 and ``B`` of 1
and of ``limit``. The other 60 are drawn log-uniform, with ``W`` from 1 ms
to 3,600 s, ``limit`` from 1 to 2^24 - 1 and ``B`` from 1 to ``limit``. Half
the runs use calls of cost 1. The other half draw costs from 1 to the
smallest of ``B``, 65,535 and ``limit / 50``, and 1% of their calls cost
``B + 1``.

The time unit of the traffic is ``W`` while a window refills at most 300
calls. For a faster refill the unit shrinks until it refills 300 calls. A
run lasts 40 units when the unit is shorter than ``W``, and otherwise as
many windows as refill 12,000 calls, at most 400. A run with a large ``limit`` and calls of cost 1 therefore covers a
small fraction of a window, and it is placed across a window boundary. The
runs lasted from 0.0007 to 497 windows. Over the three shapes, 19,988 GCRA
calls found the entry one window old, 2,978 found it two or more windows
old, and the policy restarted 1,098 times after a gap of four windows,
mostly in on-off traffic. ``count_denied`` is clear in every run, and the
reported values (remaining quota, reset time and soft mark) are not
checked by this script.

Results
~~~~~~~

These figures were printed by ``make accuracy`` (seed 1). Every check
passed.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Type
     - Calls
     - Exact admitted
     - Over-admission
     - Under-admission
     - Admitted early, same history
     - Level from exact (calls)
   * - Poisson
     - Token bucket
     - 1,309,675
     - 925,466
     - 0
     - 0
     - 0
     - 0
   * - Poisson
     - GCRA
     - 1,309,675
     - 913,324
     - 11 (0.0012%)
     - 1 (0.0001%)
     - 177
     - -0.000973 to 0.000975
   * - On-off
     - Token bucket
     - 537,871
     - 234,840
     - 0
     - 0
     - 0
     - 0
   * - On-off
     - GCRA
     - 537,871
     - 233,487
     - 3 (0.0013%)
     - 1 (0.0004%)
     - 60
     - -0.000975 to 0.000977
   * - Ramp
     - Token bucket
     - 1,091,098
     - 706,647
     - 0
     - 0
     - 0
     - 0
   * - Ramp
     - GCRA
     - 1,091,098
     - 699,048
     - 11 (0.0016%)
     - 2 (0.0003%)
     - 177
     - -0.000976 to 0.000976

The token bucket admitted exactly what its exact form admitted, and its level
never differed. The GCRA level stayed within 2^-10 of a call (0.000977) of
the exact level on both sides. On the same history the GCRA never denied a
call that the exact form admitted, and admitted 414 calls that it denied,
each with the exact level plus cost less than 2^-10 of a call above ``B``.
The over-admission and under-admission of the GCRA follow from these calls,
after which the two forms have different histories.

Each check was seen to fail on a copy of the script that was not kept. With
the token-bucket drain rounded up, 135 runs failed, with tokens given early,
levels one token off and ``U`` reaching ``limit + B``. With the GCRA drain
2^-10 low, 67 runs failed, with levels up to 0.0020 of a call off on both
sides and 33 calls denied that the exact form admitted. With the GCRA bound
raised by 2^-10, 103 runs failed on calls admitted more than 2^-10 above
``B``. With a restart that adds ``limit`` to ``U``, all 432 runs failed on
``U`` at or above ``limit + B``.

Retry-after field
-----------------

The model computes the ``retry`` field of every denied decision bit for bit
from the interface specification (section "Retry-after"), in 128-bit integer
arithmetic, from the state that each tier holds after the request. The
scoreboard compares the field with the rest of the beat. Because the block
and the model could share a mistake in the definition, the model also checks
what the field promises a client.

The run of ``.ci/run`` whose times, coverage and mutant counts this document
gives elsewhere was made before the field was added. The results of the
field are given in this section.

Checks on every denied decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every denied decision on which no tier gives no time, in every
top-level test, the model applies the checks below. ``v`` is the wait before the
encoding, and ``a``, ``d``, ``e``, ``Nq`` are the lane values of the
interface specification. A broken check reaches the scoreboard as a failed
check once the placement of table writes (see `Reference model`_) can no
longer change the decision.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Rounding
     - The field decodes to at least ``v`` and to less than
       ``v x (1 + 2^-10) + 1``.
   * - Never early, per tier
     - A sliding-window wait other than 0 does not end before the
       real-valued estimate reaches ``limit - c - 1/64``, unless it ends at
       a window start. A bucket wait other than 0 does not end before the
       real drain reaches ``Nq / 2^10`` calls.
   * - Close, per tier
     - A sliding-window wait is at most ``ceil(W (a + 1/32) / d) - e``
       within the window and ``(W - e) + ceil(W (a + 1/32) / d)`` into the
       next. A bucket wait is at most ``ceil((Nq / 2^10 + 1/32) W / limit) -
       e``. A full-set wait ends exactly when the first way of the row
       frees, and a way is not free 1 ns before.
   * - Reach
     - The field is a time exactly when ``ts`` plus the decoded wait is at
       most 2^64 - 1. The model sets the field by comparing codes and checks
       it by adding in 128 bits. When the sum passes 2^64 - 1, the rounding
       and per-tier checks still apply to the wait's own code.
   * - Replay
     - The same request at ``ts`` plus the decoded field, decided by the
       model on its own tables under its journal and with nothing between,
       must be allowed or marked. The journal restores the tables afterwards.
       No replay is made when the field is no time.

A replay is decided like any other request and costs about as much as one
decision, 15 to 35 us. The replay restarts only the policies of the request,
because no other restart can change its verdict. On 60,000 decisions with
24,569 replays the model took 4.8 to 5.1 s, and 4.5 s with the replays left
out.

The model counts the cases below. Every test prints the counts that are not
zero, and ``ldn_ref_selftest`` fails when a case is hit in no tier or a join
or field count is not hit. No cover module watches them, so ``make coverage`` does not count
them. The case counts are taken per tier (``RETRY_WITHIN_TIER0`` to
``RETRY_WITHIN_TIER2`` and so on) for every tier of the build on every denied
decision, and the other counts on the denied decisions with a time.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Count
     - Event
   * - ``RETRY_TIER_OFF``
     - A tier of the build is not enabled.
   * - ``RETRY_FULL_PASS``
     - A full set under allow or mark adds no wait.
   * - ``RETRY_NO_TIME``
     - A cost above the tier's limit or ``B`` gives no time.
   * - ``RETRY_FULL_WAIT``
     - A full set under deny waits for a way to free.
   * - ``RETRY_CLEAR``
     - A sliding-window tier with ``h >= prev`` adds no wait.
   * - ``RETRY_WITHIN``
     - A sliding-window wait ends within the request's window.
   * - ``RETRY_NEXT_WINDOW``
     - A sliding-window wait runs into the next window.
   * - ``RETRY_BUCKET``
     - A bucket tier with a way.
   * - ``RETRY_LATE``
     - A late request has a time.
   * - ``RETRY_JOIN_TIER0``, ``_TIER1``, ``_TIER2``
     - The longest wait comes from tier 0, 1 or 2.
   * - ``RETRY_1023``, ``RETRY_1024``, ``RETRY_2047``, ``RETRY_2048``
     - ``v`` is exactly that many nanoseconds.

Top-level tests
~~~~~~~~~~~~~~~

The fourteen retry tests are described in `Tests`_. Their expected fields were
worked out apart from the model, with ``dv/tests/cases/retry_expected.py``,
``retry_scenarios.py`` and ``retry_corners.py``, and every directed test compares them with the
block's decisions beside the model's comparison.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Seeds
   * - ``retry_sliding``
     - ``default``, ``1tier``, ``no_event``, ``no_stats``
     - 200 to 203
   * - ``retry_bucket``
     - ``default``, ``1tier``, ``no_event``, ``no_stats``
     - 204 to 207
   * - ``retry_full_set``
     - ``default``, ``1tier``, ``no_event``, ``no_stats``
     - 208 to 211
   * - ``retry_field``
     - ``default``, ``1tier``, ``no_event``, ``no_stats``
     - 212 to 215
   * - ``retry_tiers``
     - ``default``, ``no_event``, ``no_stats``
     - 216 to 218
   * - ``retry_replay``
     - ``default``, ``1tier``
     - 219 and 220
   * - ``retry_late_limits``
     - ``default``, ``1tier``
     - 221 and 222
   * - ``retry_late_overflow``
     - ``default``
     - 223
   * - ``retry_late_sum``
     - ``default``, ``1tier``
     - 246 and 247
   * - ``retry_late_beyond``
     - ``default``, ``1tier``
     - 248 and 249
   * - ``retry_sliding_edges``
     - ``default``
     - 224
   * - ``retry_bucket_edges``
     - ``default``, ``1tier``
     - 225 and 226
   * - ``retry_full_edges``
     - ``default``
     - 227
   * - ``retry_tier_enables``
     - ``default``, ``1tier``
     - 228 and 229

Each directed test was seen to fail when one expected value was off by one.
Changing the expected 0 of an allowed call to 1 added exactly one failed
check. This was done on the RTL before the field was added, where allowed
calls read 0 as well.

Unit tests
~~~~~~~~~~

These unit tests of ``dv/tests.mk`` cover the field apart from the top
level. Each runs in both simulators on the seeds given, under ``make test``
or alone with ``make test-verilator-NAME`` and ``make test-sim-NAME``. The
document "Retry unit" gives the checks of the two retry benches in full.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Seeds
     - What it checks
   * - ``ldn_retry_recip``
     - 1
     - The reciprocal on every divisor from 2^23 to 2^24 - 1, on 1 to 3,
       ``2^k - 1``, ``2^k``, ``2^k + 1`` and 2^24 - 1, and on 200,000 random
       divisors. ``Y`` equals the definition bit for bit, both Newton factors
       are positive, ``2^57 - 2^25 < Y x dn <= 2^57`` and ``Y <= 2^34``.
   * - ``ldn_retry``
     - 1 to 3
     - The beat and each lane's wait against a reference
       (``dv/retry/ldn_retry_ref_pkg.sv``) that builds each wait from the
       lane's inputs with the model's lane, drain and encoder, each wait
       against its promise (the counter path's own compare allows at ``e``
       plus the wait, the bucket drain reaches ``Nq``, and both closeness
       bounds), and a reset in mid-traffic. The room after ``ts`` is checked
       on the codes, with the model's rounded-down encoding, and again on
       the decoded values: ``ts`` plus the decoded field ends exactly at
       2^64 - 1 and one past it, with late times alone and with 2,000 slots
       whose lanes give the wait, and waits decode to 2^64 and above.
   * - ``ldn_ctr_path``
     - 1 to 3
     - The lanes against the bench model and the beat at stage 39. Every
       field of the beat but ``retry`` is compared exactly. The bench model
       does not compute ``retry``, so it holds the field to a rule: 0 for
       allow or mark, all ones for a denial with a cost above a tier's
       limit, and otherwise a value that decodes to at least 1 ns and at
       least ``late_ns``.
   * - ``ldn_commit_bucket``
     - 1
     - The lanes of a token-bucket tier, and ``retry`` zero at the commit.
   * - ``ldn_ref_selftest``
     - 1 and 2
     - The model's field: the worked values of the encoding, lane values
       worked by hand, A4 (``0x1E1B``, denied at 1,600,000 ns and allowed at
       1,600,001 ns), A4 10,000 ns late, ``h = 0``, A1, A5 and two other
       full sets, a GCRA, a token bucket at exactly 1,023, 1,024, 2,047 and
       2,048 ns, and no time. The rounding down of ``2^64 - 1 - ts`` at
       code values and 1 ns below them, and three jumps near 2^64 with sums
       of exactly 2^64 - 1 and 2^64 and waits worth 2^64 and above. Then the
       reciprocal on 100,000 divisors and six random streams in which the
       model checks every denied call, and the planted faults below.
   * - ``ldn_ref_retry_full_allow``
     - 1
     - A cost of 11 on a full tier 0 under allow (limit 10) beside a denying
       tier 1 gives no time (``0xFFFF``).

The self-test plants four faults in the model's own retry arithmetic, one at
a time, and fails unless each breaks at least one check.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - Failed checks
   * - Reciprocal one too high
     - About 2,200
   * - Late time left out
     - 64 to 86
   * - Next-window offset ``W - e`` left out
     - 189 to 1,707
   * - ``min`` with ``W`` left out
     - 1

The rule for ``ts`` plus the field was checked apart, by faults planted in
copies of the model that were not kept. Each copy failed ``ldn_ref_selftest``
(seed 1) at its first broken check.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - First failed check
   * - No compare with ``2^64 - 1 - ts``
     - Reach, for the sum of 2^64 with ``0xD801``
   * - ``>=`` in place of ``>``
     - Reach, for the sum of exactly 2^64 - 1 with ``0xD801``
   * - The compare made with ``enc(2^64 - 1 - ts)``, which rounds up
     - Reach, for the sum of 2^64 with ``0xD801``
   * - No compare, and the Reach check left out
     - The worked field of the sum of 2^64
   * - The rounding down made to round up
     - The worked code of 2,049 ns

``ldn_ref_retry_full_allow`` records why the rule for a cost above a tier's
cap was widened. Under the first definition a full set under allow or mark
added no wait whatever the cost, and the field of this call was ``0x28F9``.
The model's replay at ``ts + 651,776`` ns was denied by tier 0, because by
then a way of its row had freed, the request took it, and a cost of 11 is
above the limit of 10. A cost above the cap of any enabled tier now gives no
time, whether the tier has a way or a full set, under any action.

Checkers and proofs
~~~~~~~~~~~~~~~~~~~

The bound checkers cover the counter path's side of the field.
``ldn_hazard_checker`` compares the early way selection and checks the
nearest expiry of a full set (``free_dc``). ``ldn_commit_checker`` checks
that every request hands its lanes on one stage after the commit and that
the commit's beat leaves ``retry`` zero. The order
proof of the counter path (``ldn_ctr_path_order``) checks the commit's
verdict at stage 27, as it checked the decision before the field, with its
depth and time limit unchanged; nothing in it observes the beat at stage 39,
so the retry logic drops out of it. A proof with the whole retry unit inside
it and the beat checked at stage 39 ran past its 900 s limit, and with the
lanes as black boxes it was still in its induction after three minutes.
``dv/formal/ldn_retry_beat.sby`` proves the rest on ``ldn_retry`` alone, by
k-induction at depth 16: a verdict leaves as the decision exactly 12 cycles
later and no other decision leaves, its beat is unchanged but for ``retry``,
and ``retry`` is zero unless the verdict is a denial. Its lanes are
stand-ins with free outputs (``dv/formal/ldn_retry_lane_free.sv``), so it
holds for any wait they give, and it covers a denial with a time and one
with no time. It failed on three planted faults applied to copies of
``ldn_retry`` (the decision valid taken one stage early, the field filled
on every verdict, the beat taken one stage early), each caught by the
assertion named for it. Together the two proofs give the order and the
fixed delay from stage 12 to the beat at stage 39. The count and bucket
proofs read the commit's beat at stage 27, and their depths are
unchanged.

``dv/formal/ldn_retry_recip.sby`` proves ``Y x dn <= 2^57`` and ``lz = 0``
for every normalized divisor of the first (``i = 0``) and the last
(``i = 255``) seed interval, 2^15 divisors each, by a bounded check of
depth 10 over the nine stages of the reciprocal. ``make formal`` runs both
tasks with the other proofs, and ``make formal-ldn_retry_recip`` runs them
alone. Over the whole range of divisors the solver does not finish, so the
range as a whole rests on the exhaustive ``ldn_retry_recip`` testbench and
the proof covers the two ends of the seed table.

Accuracy
~~~~~~~~

``dv/accuracy/retry_accuracy.py`` runs one key on one tier with the integer
rules of the interface specification and checks the field of every denied
call that has a time. It takes the three traffic shapes of the sliding-log
comparison with costs of 1 to 3, and sends 5% of the calls late by up to
three calls' worth of time (``W / limit``). Four kinds of tier run on each
traffic: a sliding window, a sliding window with ``count_denied``, a token
bucket and a GCRA with ``count_denied``, both buckets with ``B`` of a tenth
of the limit. Each runs at four pairs of ``W`` and limit for 12 windows, or
3 windows at the limit of 20,000. A call fails when its wait is above its
closeness bound, when the field rounds outside ``[v, v (1 + 2^-10) + 1)``,
or when the same call on a copy of the tier at ``ts`` plus the field is
denied. ``make accuracy`` runs it after the bucket comparison, and it fails
on any such call.

The script compares each field with the real-valued earliest time, at which
the real-valued level first reaches ``limit - c`` (``B - c`` for a bucket).
The table gives the largest excess of the decoded field over that time, in
calls' worth of time, over the three traffic shapes. These figures were
printed by ``dv/accuracy/retry_accuracy.py --seed 1``, the step of
``make accuracy`` that runs it, in about 30 s. It checked 1,424,850 fields and
found 0 broken promises.

.. list-table::
   :header-rows: 1

   * - Tier
     - 1 ms, 100
     - 1 ms, 20,000
     - 1 s, 1,000
     - 3,600 s, 2,000
   * - Sliding window
     - 0.546
     - 10.26
     - 0.555
     - 1.224
   * - Sliding window, ``count_denied``
     - 0.126
     - 20.50
     - 1.069
     - 3.800
   * - Token bucket
     - 0.0031
     - 0
     - 0.0040
     - 0.0046
   * - GCRA
     - 0.0032
     - 0.00094
     - 0.0041
     - 0.0047

The bucket excess is the field's rounding alone, because the wait before
rounding was at most 1 ns above the real-valued time. A sliding
window adds the 1/32 of a call that the lane allows, which is ``W / (32 d)``
in time and grows when the decaying count ``d`` is small. At 1 ms and a
limit of 20,000 a call's worth is only 50 ns. There the field's rounding of
a wait of half a window or more, 0.5 to 1 us, is 10 to 20 calls' worth, while
the wait before rounding stays within 9.6 ns of the real-valued time.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Check
     - Run
     - Result
   * - The 21 retry rows of ``dv/tests/tests.list`` under Verilator, on the
       integrated RTL
     - ``dv/tests/run_tests.py``
     - 21 passed, 0 failed
   * - The 34 retry rows and ``smoke`` (``default``, seed 1) after the
       end-of-range rule, both simulators
     - ``dv/tests/run_tests.py``
     - 35 passed, 0 failed in each simulator
   * - ``ldn_retry_recip``, seed 1, both simulators
     - ``make test``
     - 8,588,684 divisors, 42,943,421 checks passed. ``Y x dn`` comes within
       8 of 2^57. About 34 s under Verilator and 4 s in the simulator.
   * - ``ldn_retry``, seeds 1 to 3, both simulators
     - ``make test-verilator-ldn_retry`` and ``make test-sim-ldn_retry``
     - 33,160 slots and about 263,500 checks a seed, all passed, with about
       7,000 fields a seed past 2^64 - 1. Copies of the reference with no
       end-of-range rule, or with ``>=`` in place of ``>``, failed on seed 1.
   * - ``ldn_ref_selftest``, seeds 1 and 2, and
       ``ldn_ref_retry_full_allow``, seed 1, both simulators
     - ``make test``
     - Pass, with each planted fault caught
   * - Reciprocal proof, first and last seed intervals
     - ``make formal``
     - Pass, in about 7.5 minutes and 33 s. The same check
       fails when the last Newton shift is cut by one.
   * - Field against the real-valued earliest time
     - ``make accuracy``
     - 0 broken promises in 1,424,850 fields
   * - Latency and throughput with the retry stages
     - ``throughput_random``, ``throughput_hot`` and ``one_bank``, seeds 51
       to 53, and 84 to 86 with ``+bucket_policies``
     - 40 cycles on every decision with an empty queue. 1.0000 decisions
       per cycle in ``throughput_random`` and ``throughput_hot``, 0.7438 in
       ``one_bank`` and 0.7437 with bucket policies (target 0.5)
   * - Mutant rows M041 to M046
     - ``make mutants``
     - See `Retry rows`_

The 21 top-level rows passed under Verilator and in the simulator, in
runs of ``dv/tests/run_tests.py`` on the integrated RTL, together with every
other top-level row under Verilator and the stress and smoke rows in the
simulator.

Interpretations
---------------

The testbench reads the specification as follows where the text leaves room.

- The statistics count a request once in every enabled tier under exactly
  one of allowed, marked and denied, so a marked request is not also counted
  as allowed.
- The default entry is used whatever its valid bit.
- Counter results of a tier that missed are compared for bank, row and label
  only.
- A seed write to a tier that the build leaves out is answered OKAY while
  the block is disabled, and its response is not compared while the block is
  enabled.
- The reset check covers every output that the reset section of the
  interface specification lists, at every edge with ``rst_n`` low, the first
  one included, and at edges 0 and 1. In a build without events
  ``m_axi_bready`` is low at those edges and high from edge 2 on.

Coverage
--------

Line and branch coverage and the cover points are measured under Verilator on
every unit test registered in ``dv/tests.mk`` and every top-level run of
``dv/tests/tests.list``. You run it with::

   make -j8 coverage

The Verilator runs of ``make test`` are already built with ``--coverage-line
--coverage-user`` and ``--assert``, so the target takes their databases
(``build/coverage/NAME/seedN.dat`` for the unit tests and
``build/coverage/top/coverage/`` for the top-level runs) and compiles no
testbench again. It runs the Verilator tests itself only when a test has no
verdict or a source file changed after the last run started
(``dv/scripts/coverage_fresh.sh``). A run that fails leaves no database and
fails the target, unless ``dv/known_issues.txt`` lists it. Verilator writes
every point of a model to its database, hit or not, so the top-level runner
keeps the first database of each shipped build (``ldn``, ``ldn_1tier``,
``ldn_no_event``, ``ldn_no_stats``), whether its run passed or not, as the
build's inventory in ``build/coverage/top/inventory/``. Its counts are
discarded, so it adds every line and branch of the build to the total, and
code that no run reached counts as missed even where the runs of that build
failed. ``make coverage`` fails when a build has no inventory.

The inventories were once compiled on their own, as ``ldn_top`` at 8,192
entries without a testbench, in four more Verilator builds. The test builds
hold the same design with the testbench around it, and on the databases of
one ``make test`` the report came out the same line for line with either set
of inventories.

``dv/scripts/coverage.py`` merges the databases with ``verilator_coverage`` and
counts the files under ``rtl/`` only. The instances and parameter sets of one
source point are folded together, so a point is covered when any instance hit
it in any run.

.. list-table::
   :header-rows: 1

   * - Measure
     - Counted as
   * - Line
     - A source line within the span of a Verilator line or branch point,
       covered when one of those points was hit. Verilator counts ``case``
       items and ``else if`` arms as lines.
   * - Branch
     - A Verilator branch point: one arm of an ``if``, implicit ``else``
       included, or of a conditional operator.
   * - Cover point
     - A ``cover property`` of a checker or testbench. Cover points are read
       from the database, because ``get_coverage()`` returns 0 under
       Verilator.

The target fails when the total of lines or of branches is below 90%, when a
cover point was never hit and ``dv/cover_waivers.txt`` gives no reason for it,
when a waiver names no cover point, or when a run fails. The report lists
every cover point with its hit count, instances and builds folded together.

.. list-table::
   :header-rows: 1

   * - Output
     - Contents
   * - ``build/coverage/report.txt``
     - Lines and branches per file, per unit and in total, the lines and
       branch arms not covered, and the cover points never hit.
   * - ``build/coverage/merged.dat``
     - The merged database.
   * - ``build/coverage/annotated/``
     - Every source annotated with its counts.

Waivers
~~~~~~~

Every line and branch exclusion is in ``dv/coverage_waivers.vlt``, a Verilator
configuration file, and each carries its reason in the comment above it. The
unit builds read it, and the report applies it again to every database,
because the top-level runner builds without it. The only waiver
removes the simulation models of the PDK RAM macros (``rtl/sim/``), which
synthesis keeps as black boxes. The ``default`` items of fully decoded state
machines cannot be reached and are not waived, so they count as missed lines.

A cover point that no test can reach is listed in ``dv/cover_waivers.txt``,
one a line, as its name in the report followed by the reason.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reason
   * - ``ldn_top_cover.c_host_exokay``
     - The block never issues an exclusive write (the host port has no
       ``awlock``), so EXOKAY is not a legal response and the host memory
       model never sends it.

Measured coverage
~~~~~~~~~~~~~~~~~

These figures were measured by ``make coverage`` in the two-core run of
``.ci/run`` on ``f7b86ff``, on the databases of its ``make test``: the unit
tests under Verilator, the 223 top-level Verilator runs and the four build
inventories. Every Verilator run passed. 125 of the 126 cover points were
hit, and the one left (``c_host_exokay``) is waived (see `Cover points`_).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rtl/classify``
     - 243/244 (99.6%)
     - 68/68 (100.0%)
   * - ``rtl/commit``
     - 374/374 (100.0%)
     - 74/74 (100.0%)
   * - ``rtl/common``
     - 33/34 (97.1%)
     - 16/16 (100.0%)
   * - ``rtl/csr``
     - 304/308 (98.7%)
     - 146/146 (100.0%)
   * - ``rtl/ctr``
     - 650/650 (100.0%)
     - 134/134 (100.0%)
   * - ``rtl/event``
     - 322/322 (100.0%)
     - 130/130 (100.0%)
   * - ``rtl/ingress``
     - 216/216 (100.0%)
     - 56/56 (100.0%)
   * - ``rtl/policy``
     - 675/677 (99.7%)
     - 190/190 (100.0%)
   * - ``rtl/retry``
     - 536/536 (100.0%)
     - 30/30 (100.0%)
   * - ``rtl/stats``
     - 240/240 (100.0%)
     - 82/82 (100.0%)
   * - Total
     - 3593/3601 (99.8%)
     - 926/926 (100.0%)

``ldn_top`` holds only instances and connections, which carry no line or
branch points, so the report has no row for it. The simulator counts no
coverage, so its runs are not part of the figures. Toggle, expression and FSM
coverage are not collected.

With the databases of ``make test`` current, the target only checks the four
inventories and merges.

Mutants
-------

``dv/mutants/mutants.tsv`` lists faults that are planted one at a time in
copies of the RTL. Each row gives the file, the line, the old and the new
text, and the test that must catch the fault. The test is a unit test of
``dv/tests.mk``, the same unit test under Verilator written as
``verilator:TEST``, or a row of the top-level list written as
``top:TEST:BUILD:SEED`` (for example ``top:reset_traffic:default:27``), which
runs in the simulator with the options of its row. A row on a line that no
unit test holds, such as a line of ``ldn_top`` or ``ldn_reset``, names a
top-level row. ``dv/mutants/draw.sh`` draws the rows of a unit from a fixed
seed, and a later draw only adds rows.
You run the whole table with::

   make mutants

or chosen rows with ``dv/mutants/run.sh M003 M027``. Each row is applied to
its own copy of the tree under ``build/mutants``, where its test runs on
every registered seed, under Verilator for a ``verilator:`` test and in the
simulator otherwise. A row passes in one of three ways:

- its test fails, so the mutant is killed,
- its test passes and its proof ``dv/mutants/equiv/ID.eqy`` shows the mutant
  equivalent to the design,
- its test passes and ``dv/mutants/waivers.tsv`` gives the reason that no
  test can catch it.

Any other survivor fails, and so does a row that no longer applies, does not
build, names no test, or whose test fails without the mutant. A row that
leaves no recorded verdict, for example because the disk filled, fails the
run as well.

Each seed of a mutant run is limited to 300 s, and the run stops at the first
failing seed. A seed also ends at its first error, because the mutant is then
killed, and a mutant that breaks a handshake would otherwise run on to the
watchdog. Before the rows start, the test of each row is run once in a copy
without a mutant. That run is left out for a unit test that ``make test`` has
already passed in the simulator on every seed, and for a top-level row that
``make test`` has passed in the simulator, each run within 300 s and with no
source changed since, and the verdict of ``make test`` is taken instead. The
rows start longest first: the rows with a proof, then the others by the time
of their test without a mutant.

A proof runs eqy in the mutant's copy, with the design as gold and the copy
as gate. Every partition is an induction of depth 4 in SymbiYosys with the
limit that the proof file gives (600 s), and ``run.sh``
stops eqy after 1,800 s. A proof that fails, times
out or stays undecided fails the row. A proof can read the submodules that do
not hold the mutant line as black boxes, and it then holds whatever they
contain.

Some faults make a loop read a bit past the end of a vector. The simulator
reads such a bit as X, and an ``if`` on X takes its else branch, so the pass
is skipped there. Verilator builds every test with ``--x-assign unique``, so
each such bit takes a value drawn from the seed, and a pass can run. An
equivalence proof reads the bit as the synthesis front end resolves it, which
need not agree with either simulator. Every proof reads the mutant's line as
drawn.

The table holds 64 rows. 55 are killed, 7 are proved equivalent (M003, M013,
M030, M052, M055, M064 and M065) and 2 are waived (M005 and M034), the most
that the requirements allow. These are the verdicts of ``make mutants`` in the
two-core ``.ci/run`` of ``f7b86ff``, and ``make regress`` of the same revision
gave the same.

.. list-table:: Rows that survive their test in the simulator
   :header-rows: 1

   * - Row
     - Fault
     - Status
   * - M003
     - The tier loop of ``ldn_ingress`` writes one index past the last tier
     - Proved equivalent (``ldn_ingress`` with its register block, slot
       sequencer and tier keys as black boxes, in one partition)
   * - M005
     - The error flag of ``ldn_cls_regs`` resets to 1
     - Waived. Every response loads the flag, so its reset value is never
       seen, but ``rsp_error`` is the flag itself, so the module ports differ
       until the first response and no proof is possible there
   * - M013
     - The bank selection loop of ``ldn_stats_tier`` runs one bank past the
       last
     - Proved equivalent at eight pool entries with the banks as black
       boxes, in one partition
   * - M027
     - The reporting loop of ``ldn_commit`` starts two tiers past the last
     - Killed by ``verilator:ldn_ctr_path``
   * - M030
     - The pick loop of ``ldn_ctr_wb_pool`` runs one entry past the last
     - Proved equivalent at eight pool entries

The selection of ``ldn_stats_tier`` reads a pre-decoded select per count, so
the extra pass of M013 reads one bit past the end of ``store_select``. The
proof takes the pool at eight entries, where the mutant line runs the same
way because none of its loops depends on the pool size.

M027 reads two bits past the end of ``reported``, and ``reset_left`` past its
end where such a bit is set. A decision in which no tier is ranked or denied
then reports a tier and a reset time that no tier result gave, so the row
runs the counter path bench under Verilator. There seed 1 draws such a bit
as one, and ``a_reset_time_bound`` of the commit checker fails. The kill
rests on the draws of the registered seeds, and a seed that draws both bits
as zero runs exactly as the design.

Bucket rows
~~~~~~~~~~~

Rows M031 to M035 were drawn later, on the lines that the bucket policies
added or changed. Four are killed, and M034 is waived.

.. list-table::
   :header-rows: 1
   :widths: 8 52 18 22

   * - Row
     - Fault
     - Test
     - Result
   * - M031
     - The interpolation unit swaps the drain rounding of the two bucket
       types, so a GCRA drain is cut to whole tokens and a token-bucket
       drain keeps its fraction
     - ``ldn_interp``
     - Killed
   * - M032
     - The hazard unit takes no current-window count from an entry of the
       row or from a slot ahead, except for a control operation
     - ``ldn_ctr_path``
     - Killed
   * - M033
     - A tier with a full set marks under every overflow action but mark
     - ``ldn_ctr_path``
     - Killed
   * - M034
     - The count-denied cap of ``ldn_commit_tier`` also applies when the
       raised level equals the cap
     - ``ldn_commit_bucket``
     - Survives, waived as equivalent
   * - M035
     - The policy unit enables its restart fields table only in a cycle
       with both a static write and a restart read, so the table is never
       written or read
     - ``ldn_policy``
     - Killed

M034 is equivalent in the design, because a level equal to the cap is
``D + B`` whether it is capped or raised, so no test can catch it. That
holds only through the relation between the interpolation values
``bkt_cap`` and ``bkt_full``. An eqy run on ``ldn_commit_tier`` alone, in one
partition, leaves them free and finds a counterexample, and
a partition of the counter path that cuts at their registers loses the
relation in the same way, so the row is waived with that reason in
``dv/mutants/waivers.tsv``.

Drain rows
~~~~~~~~~~

Rows M036 to M039 were drawn on the lines that the exact drain added or
changed, with the revision before the drain as the base of ``draw.sh``. Two
rows come from ``ldn_interp`` and two from the divider and register block of
the policy unit (pattern ``ldn_policy_[dr]*``).

.. list-table::
   :header-rows: 1
   :widths: 8 52 18 22

   * - Row
     - Fault
     - Test
     - Result
   * - M036
     - The interpolation unit takes the drain carry off ``bkt_drain`` instead
       of adding it, so a drain picked one step up ends two calls low
     - ``ldn_interp``
     - Killed
   * - M037
     - The exact check adds the low row of ``Dc x W`` instead of taking it
       off, so the pick between ``Dc`` and ``Dc + 1`` goes wrong
     - ``ldn_interp``
     - Killed
   * - M038
     - The drain rate division shifts a one into the remainder at every
       step, so the rate can come out one too high
     - ``ldn_policy``
     - Killed
   * - M039
     - The divider swaps the dividend shifts of the two bucket types, so a
       token bucket gets the GCRA drain rate and a GCRA policy the token one
     - ``ldn_policy``
     - Killed

Retry rows
~~~~~~~~~~

Rows M041 to M046 were drawn on the lines that the retry field added. Four
come from ``rtl/retry`` and are caught by the retry unit benches, and two
from the counter path lines that feed the lanes, caught by
``ldn_ctr_path``.

.. list-table::
   :header-rows: 1
   :widths: 8 52 18 22

   * - Row
     - Fault
     - Test
     - Result
   * - M041
     - The loop of ``ldn_retry_lane`` that carries ``e``, ``W - e`` and
       ``2W - e`` down the stages starts two stages early and overwrites
       the head stage
     - ``ldn_retry``
     - Killed
   * - M042
     - The leading-zero loop of ``ldn_retry_recip`` runs one bit past the
       top of each divisor
     - ``verilator:ldn_retry_recip``
     - Killed
   * - M043
     - ``ldn_retry`` subtracts the late time from the longest wait instead
       of adding it
     - ``ldn_retry``
     - Killed
   * - M044
     - A lane sets its sliding-window flag for a bucket tier with a way
       instead of a sliding-window tier
     - ``ldn_retry``
     - Killed
   * - M045
     - The hazard unit's search for the youngest writer of each way among
       the slots two to six ahead ORs its not-yet-found term instead of
       ANDing it, so the slot two ahead counts as a writer of every way
     - ``ldn_ctr_path``
     - Killed
   * - M046
     - The commit marks a lane active when the lane is active or the slot
       is valid, instead of both
     - ``ldn_ctr_path``
     - Killed

M042 reads the bit of each divisor at index ``COUNT_W``, one past its end,
which the simulator skips. Under Verilator a seed that draws the bit as one
sets the count of leading zeros to all ones in the last pass, and the bench
fails, so the row runs ``ldn_retry_recip`` under Verilator. An equivalence
proof of the mutant passes, so it holds for one reading of the bit only.

Time gate rows
~~~~~~~~~~~~~~

Rows M047 to M050 were drawn on the lines that the registered time gate
added or changed, with the revision before it as the base of ``draw.sh``. Two
come from ``ldn_ingress_slot`` and two from ``ldn_policy_lookup``. M047 and
M048 stand on the lines that form ``gate_wait``.

.. list-table::
   :header-rows: 1
   :widths: 8 52 18 22

   * - Row
     - Fault
     - Test
     - Result
   * - M047
     - ``gate_wait`` needs both its carried value and the gate flag, so it
       never rises and beats and stolen slots go in during the first cycles
       of the hold
     - ``ldn_ingress``
     - Killed
   * - M048
     - ``gate_wait`` is kept only while ``gate_busy`` is high, so it never
       bridges the cycles before the pass shows as busy
     - ``ldn_ingress``
     - Killed
   * - M049
     - The carry of ``now - S - W`` ANDs two of its majority terms, so a gate
       beat can count from the wrong window of ``now``
     - ``ldn_policy``
     - Killed
   * - M050
     - The carry function of the gate beat's ``t - S - jW`` sums and of
       ``S + 3W`` ANDs two of its majority terms, so the windows ahead come
       out wrong
     - ``ldn_policy``
     - Killed

TCAM rows
~~~~~~~~~

Rows M051 to M053 were drawn on the lines of the classification unit that
the TCAM added or changed, with the revision before it as the base of
``draw.sh``, and committed before they were run.

.. list-table::
   :header-rows: 1
   :widths: 8 52 18 22

   * - Row
     - Fault
     - Test
     - Result
   * - M051
     - A TCAM command with index 256 is taken instead of refused
     - ``ldn_classify``
     - Killed
   * - M052
     - The entry loop makes one block more, for an entry 256 that does not
       exist
     - ``ldn_classify``
     - Survives, proved equivalent (``dv/mutants/equiv/M052.eqy``): the extra
       block writes only past the end of each entry array, which changes
       nothing. The proof runs at 4 entries, where the loop bound acts the
       same way, because at 256 it had not decided after 15 minutes.
   * - M053
     - The initialization pass writes the staged profile and a command
       writes zero
     - ``ldn_classify``
     - Killed

Gate register and lookup rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M054 to M056 were drawn by ``dv/mutants/draw.sh`` on the lines that the
time gate by the pins and the split lookup adds changed, and committed before
they ran.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - M054
     - The scrub slot taken with ``withdrawn`` instead of its negation
     - Killed by ``ldn_ingress``
   * - M055
     - One more group in every level of the gate compare tree
     - Survives, proved equivalent (``dv/mutants/equiv/M055.eqy``): the extra
       group reads and writes only flags that the next level never joins
   * - M056
     - The odd-multiple term of a window start taken for even steps
     - Killed by ``ldn_policy``

Shared adder row
~~~~~~~~~~~~~~~~

Row M057 sets the top bit of the second operand in the upper sum of
``ldn_split_adder`` that assumes a carry in, so ``carry_out`` is inverted
whenever the lower part carries. Its test is the statistics unit bench, where
the adder sums the tier values of a read. The bench's ``large`` phase (see
the document "Statistics unit", section "Verification") takes three policies
past 2^16 in all three tiers and checks reads and clears whose low 16 bits
carry, and kills the row there.

Port register rows
~~~~~~~~~~~~~~~~~~

Rows M058 to M063 were drawn by ``dv/mutants/draw.sh`` on the lines that
moved the port gating from the units' resets to the open registers of the
port groups. The base revision was the one before that change, because the
script draws only lines changed since its base. The rows were committed
before they ran.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - Result
   * - M058
     - The open registers load ``rst_n`` ORed with the last reset stage, so
       the ports open one edge early and close one edge late
     - ``top:reset_traffic:default:27``
     - Killed by ``ldn_top_checker`` (outputs high at closed edges)
   * - M059
     - The register port's AWVALID reaches the decoder whenever the port
       takes, whatever the manager drives
     - ``top:reset_traffic:default:27``
     - Killed by the scoreboard (a DECERR and a write response with no
       write outstanding)
   * - M060
     - ``m_axi_bready`` is the open register ORed with the event engine's
       ``bready``, so it is high whenever the port is open and, while the
       port is closed, whenever the engine's own ``bready`` is
     - ``top:reset_dma:default:26``
     - Killed by the scoreboard and ``ldn_top_checker`` (``bready`` high
       while closed)
   * - M061
     - The decoder's ``s_rvalid`` is its issued term ORed with its answer
       term, so a read is answered before its child answers, and an answer
       is shown with no read issued
     - ``ldn_csr_decoder``
     - Killed, among others by ``a_flushed_in_reset``
   * - M062
     - The decoder takes a fifth read into a full queue
     - ``ldn_csr_decoder``
     - Killed
   * - M063
     - The beat slot taken on TVALID or TREADY
     - ``ldn_ingress``
     - Killed

Two-stage adder rows
~~~~~~~~~~~~~~~~~~~~

Rows M064 to M066 were drawn by ``dv/mutants/draw.sh`` on the lines that the
two-stage adder of the policy lookup (``ldn_staged_adder``) added, with the
revision before it as the base, and committed before they ran. The changed
lines of ``ldn_policy_lookup`` hold no fault of the operator list, so no row
was drawn there.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Result
   * - M064
     - One more pass of the block loop
     - Survives, proved equivalent (``dv/mutants/equiv/M064.eqy``): the extra
       pass writes only past the end of the block sums, the carries and the
       high part
   * - M065
     - The carry in of each block cast to ``BLOCK_W - 1`` bits instead of
       ``BLOCK_W + 1``
     - Survives, proved equivalent (``dv/mutants/equiv/M065.eqy``): the cast
       holds one bit either way, and the add widens it with zeros
   * - M066
     - The top bit of the first operand of every block sum set
     - Killed by ``ldn_policy``

The proof of M065 fails on a copy that carries the fault of M066, on the
block sums.

Dropped and moved rows
~~~~~~~~~~~~~~~~~~~~~~

Rows M001 and M002 left the table when the held beat of the time gate
removed their lines (the time gate term of ``s_req_tready`` and the stolen
slot term of the gate request's quiet wait). No other row has been dropped or redrawn, and no row's old or
new text has changed since it was drawn. When a change to the RTL moved a line, the row
was pointed at the moved line with the same text, and the audit of every
such move in the table's history found the same statement on the new line
with three exceptions:

- M023 was drawn on ``left_base_q <= left_q[3] - LEFT_W'(hz.prev_base)``,
  which subtracts the previous count before its weighted part is added
  back. When the interpolation folded the previous count into a product with
  minus its weight, that subtraction moved into ``minus_weight = frac -
  WHOLE``, and the row followed it. On either line the fault adds the whole
  previous count where it should be taken off, so the previous count is
  weighted by ``frac + 1`` instead of ``frac - 1``.
- M032 followed its statement into the shared chain choice of
  ``ldn_hazard`` (``choice.take_curr``), unchanged.
- M020 was drawn on the row compare of the same-row test in ``ldn_hazard``.
  When the hazard unit took the shared chain choice, the row was pointed at
  the bank compare of the same statement one line above instead. Row M040
  puts the drawn fault back on the row compare, and M020 stays as it is.

``make mutants`` runs every row and ends with a line that counts the rows
run, killed, proved equivalent, waived and failed.
