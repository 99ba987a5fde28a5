Formal proofs
=============

SymbiYosys proves the ordering, ownership and progress rules of Loden-RL that
random simulation reaches least easily. Each proof has a small harness in
``dv/formal/`` that drives one unit from free inputs, constrains those inputs
with ``assume`` to what the neighbouring units can do, and states each
property as a clocked ``assert property`` of one expression, which is the form
that Yosys accepts. Every property proved here, apart from the helper
invariants, is also written as concurrent SVA in the unit's bound checker in
``dv/checkers/``, so the unit tests check it in both simulators.

You run every proof with::

   make formal

The target runs each ``.sby`` file in ``dv/formal/`` with all its tasks,
keeps the work folders in ``build/formal/``, and ends with ``N passed, M
failed``. A proof that fails, times out or stays undecided counts as failed.
Each ``.sby`` file sets the time limit of its tasks, and CI runs the target.

Method
------

Most harnesses follow one symbolic object instead of all of them. An input
held constant after reset (a way of the counter banks, a key), or a free
choice when an access is accepted (a register access), names the object, and
the harness keeps a small model of what that object must see. Because the
proof holds for every value of that input, it holds for every object.

Unbounded proofs use k-induction (``smtbmc`` with yices or bitwuzla) or property-directed
reachability (``abc pdr``). Where k-induction needs them, the harness states
helper invariants over the unit's internal state. They are proved with the
property and are listed with it below. A bounded proof gives its depth in
cycles after reset, and says nothing about longer runs.

Each proof also has a ``cover`` task that reaches the interesting cases (a
completion after an error response, a read forwarded from the write-back pool,
a DECERR behind a mapped access), which shows that the assumptions leave them
reachable.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 24 30 18 14 7 7

   * - Proof and task
     - Property
     - Engine
     - Depth
     - Status
     - Time
   * - ``ldn_event`` bmc
     - An exhaustion record completes only after the B response of its
       burst
     - abc bmc3
     - 24 cycles
     - pass
     - 45 s
   * - ``ldn_ctr_bank`` prove
     - Forwarding returns the youngest value
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 8)
     - pass
     - 54 s
   * - ``ldn_ctr_path_order`` prove
     - Verdicts leave the commit in acceptance order, and every slot commits
       within a fixed bound
     - smtbmc yices, k-induction
     - unbounded (k = 18)
     - pass
     - 21 s
   * - ``ldn_retry_beat`` prove
     - The retry unit passes the verdict to the decision beat 12 cycles
       later, unchanged but for ``retry``, which is zero unless denied
     - smtbmc yices, k-induction
     - unbounded (k = 16)
     - pass
     - 6 s
   * - ``ldn_retry_recip`` first, last
     - The reciprocal is never above the exact one, on the first and last
       seed intervals
     - smtbmc bitwuzla, BMC
     - 10 cycles
     - pass
     - 268 s
   * - ``ldn_ctr_path_count`` bmc
     - No update is lost or duplicated
     - smtbmc bitwuzla, BMC
     - 26 cycles
     - pass
     - 138 s
   * - ``ldn_ctr_path_bucket`` bmc, step_22, step_23, step_24
     - A bucket level holds exactly the admitted costs since its restart or
       window step
     - smtbmc bitwuzla, BMC split by step
     - 25 cycles
     - pass
     - 405 s
   * - ``ldn_cls_prio`` encoder
     - The TCAM's priority encoder at 256 entries hits exactly when a match
       bit is set, returns the lowest set bit, and returns 0 without a hit
     - smtbmc bitwuzla, k-induction
     - unbounded (combinational)
     - pass
     - 2 s
   * - ``ldn_cls_prio`` lookup
     - At 256 entries, each match bit is the masked compare of the key with a
       valid entry, and the encoder after it returns the lowest match
     - smtbmc bitwuzla, k-induction
     - unbounded (combinational)
     - pass
     - 9 s
   * - ``ldn_csr_decoder`` reads
     - The decoder's ordering contract holds for reads
     - abc pdr
     - unbounded
     - pass
     - 33 s
   * - ``ldn_csr_decoder`` writes
     - The decoder's ordering contract holds for writes
     - abc pdr
     - unbounded
     - pass
     - 315 s

Every cover task passes as well (``ldn_event`` 26 s to 40 cycles,
``ldn_ctr_bank`` 38 s to 20, ``ldn_ctr_path_order`` 27 s to 22,
``ldn_ctr_path_count`` 152 s to 26, ``ldn_ctr_path_bucket`` 337 s to 20,
``ldn_csr_decoder`` 36 s to 24). The two retry rows are the whole times of
``make formal-ldn_retry_beat`` and ``make formal-ldn_retry_recip`` (all
their tasks) in the CI run of the present revision on six cores. The
times are the wall-clock times of each task in one run of ``make -j5
formal`` on an eight-core machine, where the whole run took 5 minutes 16
seconds. The ``ldn_event`` times come from a later run of ``make
formal-ldn_event`` alone, after the change to coalesced bursts. The two
counter path proofs were run again alone (``make formal-ldn_ctr_path_order``
and ``make formal-ldn_ctr_path_count``) after the decision moved to stage
27, with their depths raised by the two added stages, on a shared machine.
They were run alone once more on the design with bucket policies, where the
times above come from. The bucket proof reaches 25 cycles, which decides the
slots that enter in the first nine cycles after reset, enough for every slot
ahead that the hazard window compares. Cycle 26 was still undecided after
five more minutes, so the depth was set to 25. Its time in the table is that
of its longest BMC task, from the run of ``make -j2
formal-ldn_ctr_path_bucket`` on the exact drain, given under `Counter path
bucket level`_, and so does its cover time.

A depth of 24 cycles decides every slot that enters the counter path in the
first 11 cycles after reset, more than the six slots ahead that the hazard
window compares.

Solvers
-------

The counter bank proof runs on bitwuzla, because it passed at the same k in
46 s of solver time against 129 s on yices, the two run side by side on one
core each (``taskset -c 6`` and ``taskset -c 7``). Boolector had not
finished it after 325 s. The slowest other tasks were tried on another
solver and keep their own. The times below are solver times. Those marked
CI come from the two-core run of ``.ci/run`` given in the verification
document, those marked alone from side-by-side runs as above, and a solver
that was much slower was tried once beside other proofs and stopped.

.. list-table::
   :header-rows: 1

   * - Task
     - Solver kept
     - Tried instead
   * - ``ldn_ctr_path_bucket`` cover
     - bitwuzla, 218 s (alone)
     - boolector, 201 s (alone), the same cover points at the same steps
   * - ``ldn_ctr_path_bucket`` step_24
     - bitwuzla, 176 s (CI)
     - boolector, stopped undecided after 446 s
   * - ``ldn_ctr_path_count`` bmc
     - bitwuzla, 88 s (CI)
     - boolector, stopped at step 18 after 4 minutes
   * - ``ldn_ctr_path_count`` cover
     - bitwuzla, 100 s (CI)
     - boolector, stopped at step 19 after 6 minutes
   * - ``ldn_ctr_path_order`` cover
     - yices, 9 s (CI)
     - boolector, 59 s
   * - ``ldn_event`` cover
     - yices, 11 s (alone)
     - boolector, 5 s (alone)
   * - ``ldn_ctr_bank`` cover
     - yices, 1 s (alone)
     - boolector, 1 s (alone)

A gain of a few seconds, or of less than a tenth, was not worth a change of
solver.

Event completion
----------------

The harness drives ``ldn_event`` with one tier, a free register window (soft
reset and error responses included), free AWREADY and WREADY, and a host that
answers a burst only after its AW and last W beat and holds each B response
until it is taken. ``rst_n`` is free after the first cycle, and the host is
reset with the block. The harness counts the records of every burst from its
AW length and adds them to its own completion count when an OKAY response
returns, until the first error response.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_prod_counts_answered``
     - ``PROD_INDEX`` equals the records of the bursts answered OKAY before
       the first error response, so it never passes a B response and moves
       by a whole burst.
   * - ``a_prod_behind_issued``
     - ``PROD_INDEX`` trails the records issued by at most 32 bursts of
       eight records.
   * - ``a_burst_shape``
     - Every burst is whole records, at most 16 beats, and stays inside its
       4 KB page.

The proof is bounded at 24 cycles, which is long enough for two bursts of
two records to be issued, sent and answered (the cover task reaches a
completed burst of two records at cycle 17). A full ring, 32 outstanding
bursts and bursts of eight records are reached only by the testbenches.

Counter bank forwarding
-----------------------

The harness drives one ``ldn_ctr_bank`` through its read, commit and
reservation ports and follows one symbolic way. A read issued in cycle ``r``
must return, for that way, the data of the last write presented on the commit
port in any cycle up to ``r + 2``, or zero when the way has not been written
since reset. The pipeline side is constrained as the ingress and the commit
stage behave: nothing during the initialization pass, an accepted slot only
after a cycle without ``hold``, and one commit per reservation. Reads, writes
and their spacing are otherwise free, so every pool and write-back timing is
covered.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_youngest``
     - The tracked way of every tracked read is the youngest write.
   * - ``a_one_entry``
     - Helper. At most one live pool entry holds the tracked way.
   * - ``a_commit_youngest``, ``a_commit_match``
     - Helpers. A tracked commit holds the youngest data, and its registered
       match equals the live entries of that way.
   * - ``a_settled_value``
     - Helper. Outside the initialization pass, the pool entry of the tracked
       way, or else its RAM word, holds the youngest data, or the one before
       it while a tracked commit is still in the commit register.
   * - ``a_pool_accounts``, ``a_pool_room``
     - Helpers. Reservations, entries in use and free entries add up to the
       pool size, and ``hold`` leaves room for the slots it lets in.
   * - ``a_init_clears``
     - Helper. The initialization pass leaves the pool empty and the rows it
       has passed at zero.

The RAM words are read through a bind (``ldn_sram_words``) and the pool
entries through another (``ldn_ctr_wb_pool_entries``), because the Yosys
front end refuses hierarchical references to memories.

Counter path order and latency
------------------------------

The harness drives ``ldn_ctr_path`` with three tiers, free front-end slots of
every kind and free bank data. A request that reaches the counter path
(stage 12) leaves as a decision exactly 15 cycles later (stage 27) with its
own tag, so decisions leave in acceptance order. Every slot presents one
commit on every tier's write port exactly 9 cycles after it arrives
(stage 21), and one slot to the records, the statistics and, for counter
requests, the control results at stage 27.

Counter path update count
-------------------------

This proof uses a reduced configuration. The harness drives ``ldn_ctr_path``
with one tier and closes the loop through a bank model that behaves as the
bank forwarding proof shows ``ldn_ctr_bank`` does. Each slot is a request, a
counter read, a counter clear, a statistics slot or a scrub. It names one of
eight keys of one policy, six of them sharing a row (so the set can fill) and
two sharing another, with a cost of 0 to 3 and a window label that stays or
moves by up to three. The policy's ``count_denied`` and overflow action are
free constants. From the decisions alone, the harness sums the counted costs
of one symbolic key in its newest window. A request counts when its decision
reports no full set and it is allowed, or denied while ``count_denied`` is
set, and a clear that finds the key starts the sum again. ``a_count`` checks
that the count written by each of the key's requests equals that sum, and
``a_full_without_write`` that a request writes a way exactly when its
decision reports no full set.

The headroom candidates of ``ldn_interp`` are cut and left free, so admission
is arbitrary but consistent between the commit and the decision. The count
does not depend on how admission is decided, and leaving out the multipliers
keeps the problem small.

Counter path bucket level
-------------------------

This proof uses the reduced configuration of the update count proof (one
tier, eight keys, the same bank model, costs of 0 to 3, free slot kinds) with
one token-bucket or GCRA policy, chosen freely and held constant, with a
``limit`` of 1 to 7 and a burst ``B`` of 1 to ``limit``. The window label
stays or moves by up to three between slots. The products of elapsed time,
drain rate and ``W`` in ``ldn_interp`` are cut: the harness chooses the drain
``D`` of every slot and forces the candidate ``Dc`` of stage 18
(``drain_cand_q``) and the sign of the check (``difference``) to it, with a
free pick and a candidate one step of the type's grid below ``D`` when the
pick is set. ``D`` is free with ``D < limit x 2^10`` (whole calls for a token
bucket), so every elapsed time within a window is covered, and the rest of
the bucket arithmetic of the interpolation (``Dc`` placed on the grid, the
pick split into a step and a carry, burst less cost, the previous-window
offset, the restart, full and floor values) stays in the proof. The admit signal of ``ldn_commit`` is cut as well and may only be
lower than the tier's own result, which stands for the verdicts of other
tiers. With one tier the cut frees ``tier_ok`` together with the admit
signal, because the two are one net, so the harness bounds the admit signal
by the tier's own compare (``fits``) for a request that has a way.

From the decisions alone, the harness keeps the level ``U`` of one symbolic
key, as the section "Bucket policies" of the interface specification gives
it. A request of the key's window starts from ``U``, a request of the next
window from ``U - limit``, and any later window, a new way or a key cleared
by a counter clear from zero. The request then conforms, restarts from
``D`` when drained, adds its cost, is capped at ``D + B``, or keeps its
level, by the table of that section, with the harness's own drain.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_level_written``
     - A request of the key that finds a way writes the model level across
       ``prev`` and ``curr``, with its own label.
   * - ``a_level_forwarded``
     - The level that the commit forwards to the slots behind equals the
       model level, with the label bit of the request.
   * - ``a_level_bound``
     - The model level after a request of the key stays below
       ``(limit + B) x 2^10``. With ``a_level_written`` this holds for the
       level written.
   * - ``a_conforms``
     - The tier denies the request exactly when it does not conform.
   * - ``a_level_read``
     - A counter read of the key returns the model level and label as
       stored.
   * - ``a_full_without_write``
     - A request writes a way exactly when its decision reports no full set.

The cover task reaches requests of the key back to back in one window and
across a window step, a restart of a level that was not zero, a level
capped at ``D + B``, the floor of a denied request of the next window, a
request denied by another tier alone, a read of a level with a fraction,
and a GCRA drain whose pick carries out of the fraction bits of ``Dc``.

One incremental BMC run to depth 25 took 619 s alone and 867 s in the
``make formal`` run of ``.ci/run`` beside layouts, too close to the limit of
1,800 s at which an undecided task fails. The proof is therefore split by
step into four BMC tasks, each with that limit. Step ``N`` is cycle ``N`` of
the trace, with reset in step 0, so a depth of 25 ends at step 24.

.. list-table::
   :header-rows: 1

   * - Task
     - Steps checked
     - Steps assumed
   * - ``bmc``
     - 0 to 21, incrementally
     - none
   * - ``step_22``
     - 22
     - 0 to 21
   * - ``step_23``
     - 23
     - 0 to 22
   * - ``step_24``
     - 24
     - 0 to 23

A step task unrolls to its step, takes every assertion of the steps before it
as an assumption (the ``skip`` option with the smtbmc option
``--assume-skipped 0``) and checks that step alone. The ``bmc`` task proves
steps 0 to 21 on every trace, and each step task proves its step on every
trace that passes the steps before it, so the four tasks together prove every
assertion at every step up to 24, as one run to depth 25 does. A step task
first checks that its assumptions leave a trace (smtbmc ``--presat``), and it
fails if they do not. Solving the last step alone, without the clauses that an
incremental run keeps from the steps before, turned out faster than the
incremental run to that step.

You can compare the two forms with these wall-clock times of the solver,
from one shared machine of six cores at a load average of about 15. The four
BMC tasks and the ``cover`` task come from one run of ``make -j2
formal-ldn_ctr_path_bucket``, which ran the five tasks two at a time and took
1,029 s in all. The previous single task was run with sby by itself on the
same machine at the same load.

.. list-table::
   :header-rows: 1

   * - Task
     - Wall clock
   * - Previous single ``bmc`` task, steps 0 to 24
     - 1,373 s
   * - ``bmc``, steps 0 to 21
     - 248 s
   * - ``step_22``
     - 126 s
   * - ``step_23``
     - 389 s
   * - ``step_24``
     - 497 s
   * - ``cover``, unchanged
     - 625 s

Times at this load vary from run to run. In an earlier run by itself,
``step_24`` took 362 s (246 s of CPU time, against 422 s in the run above),
so the figures are a guide only. These other forms were tried on the same
machine, each stopped before step 24, and gained less than the split by step:

- smtbmc with yices, more than five times slower at step 18, and btormc,
  also slower from step 18.
- ``abc bmc3``, about 1.4 times faster per step up to step 22, with the same
  growth from step to step. After ``scorr`` (9,094 latches cut to 7,946) it
  was no faster.
- Tasks split by policy type and ``count_denied``, with the setting tied so
  that synthesis folds it. The AIG stayed almost the same size, and
  ``abc bmc3`` was no faster.

An unbounded proof was not tried, because it would need invariants that tie
the levels in the bank to the harness's model, which the harness does not
state.

Two planted faults were each applied to a copy of the design with the split
proof, and the ``bmc`` task failed on both at step 18: a commit that leaves
the cost out of the raised level of a previous-window level
(``a_level_written`` and ``a_level_forwarded``), and a denied level that is
forwarded with the label bit of the level it came from in place of the
request's own (``a_level_forwarded``). The ``step_24`` task, run alone on
each copy, also failed on the same assertions, with a trace that passes
every step before 24. Before the split, the single ``bmc`` task failed on
``a_level_written`` for two other faults: the previous-window offset left
out of the commit's raised level (at cycle 18), and the restart value formed
from the drain rounded down in place of the one rounded up, in the
interpolation of that time (at cycle 17).

After the drain became exact, one run of ``make -j2
formal-ldn_ctr_path_bucket`` on a machine shared with other runs took 703 s
in all, every task passed, and the cover task reached all eight cover points.
The solver took 405 s for ``bmc``, 104 s for ``step_22``, 157 s for
``step_23``, 284 s for ``step_24`` and 337 s for ``cover``. Two planted
faults in the interpolation were each applied to a copy of the design, and
the ``bmc`` task, cut to depth 19 for the purpose, failed on
``a_level_written`` and ``a_level_forwarded``: a GCRA pick that never
carries out of the fraction bits of ``Dc`` (step 17), and a full value that
leaves out the carry (step 18). ``a_level_bound`` failed at step 18 under
the earlier bound on the admit signal, which the cut had left without effect,
on a request that was admitted although its own tier denied it.

Register decoder ordering
-------------------------

The harness drives ``ldn_csr_decoder`` with queues of two entries, a free
AXI4-Lite manager and seven children modelled as in-order AXI4-Lite targets
with free ready and latency that hold a response until it is taken. One read
and one write are tracked, picked at acceptance by a free input. The tracked
access carries a marked address (and, for a write, marked data) that no other
access carries while it is outstanding. A child answers the marked access with
SLVERR and read data 1, and every other access with OKAY or EXOKAY and read
data 0. Reads and writes are proved as separate tasks.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_read_ahead_unmarked``, ``a_write_ahead_unmarked``
     - No response ahead of the tracked one carries its mark.
   * - ``a_read_in_place``, ``a_write_in_place``
     - The response in the tracked access's place carries its mark when it is
       mapped, and is DECERR (with zero read data) when it is not. A write's
       response never comes before both its AW and its W are taken.
   * - ``a_read_owed``, ``a_write_owed``
     - A response is presented only while an access is owed one.
   * - ``a_read_stable``, ``a_write_stable``
     - A presented response holds until its handshake.
   * - ``a_read_depth``, ``a_write_depth``
     - The accesses accepted and not answered never exceed the queue depth.

Because the tracked access and the cycle of its pick are free, the rules hold
for every access, so responses of one direction leave in acceptance order
with each DECERR in its place, and AW and W pair in order.

Simulation forms
----------------

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker and assertion
   * - ``ldn_event``
     - ``ldn_event_checker``: ``a_prod_counts_answered``,
       ``a_prod_moves_on_b``
   * - ``ldn_ctr_bank``
     - ``ldn_ctr_bank_checker``: ``a_youngest``, against a shadow of every
       way written
   * - ``ldn_ctr_path_order``
     - ``ldn_commit_checker``: ``a_decision_latency``, ``a_decision_order``,
       ``a_slot_latency``, ``a_counter_latency``, and
       ``ldn_commit_tier_checker``: ``a_one_write_per_slot``
   * - ``ldn_ctr_path_count``
     - ``ldn_commit_tier_checker``: ``a_count_sums_costs``, which takes the
       increment from the commit stage and starts a key's sum from the count
       the commit forwards when it first sees the key, because a testbench may
       plant ways
   * - ``ldn_ctr_path_bucket``
     - ``ldn_commit_tier_checker``: ``a_forward_youngest_bucket``,
       ``a_bucket_allowed_adds_cost``, ``a_bucket_restart``,
       ``a_bucket_denied_kept``, ``a_bucket_write``, and
       ``ldn_interp_tb`` for the drains. These check each step of the level
       and its forwarding, not the sum over a key's requests.
   * - ``ldn_csr_decoder``
     - ``ldn_csr_checker``: ``a_b_in_place``, ``a_r_in_place``,
       ``a_b_stable``, ``a_r_stable``, ``a_b_outstanding``,
       ``a_r_outstanding``, ``a_write_depth``, ``a_read_depth``

What is not proved
------------------

- The counter bank has eight banks by the shared package, so the proof drives
  four of them, two on each write-back port, and leaves four idle. The
  write-back pool accepts no fewer than 16 entries, so the proof runs with 16.
  The rows are four (``CTR_ENTRIES`` = 128). The proof follows one bit of each
  way, since every bit moves through the same multiplexers and OR trees.
- The update count is proved to a bound only, with one tier, one policy,
  costs up to 3 and window labels that do not wrap. Ways never expire, so a
  scrub never clears one. It leaves out the real bank (it relies on the
  forwarding proof instead) and the interpolation arithmetic, whose accuracy
  the simulation tests check. The count proof uses sliding-window policies
  only. The order proof leaves the policy type free, so slots of every type
  pass through it, and its properties do not depend on the type.
- The bucket level is proved to a bound only, with the same reduction. It
  leaves out the drain products of the interpolation (the unit testbench of
  ``ldn_interp`` checks them against the exact forms), the reset time and
  remaining quota after the commit, the mark, the records and the event-sent
  bit of a bucket tier. Tiers of different types side by side are in no
  proof, apart from the free admit signal.
- The front end (stages 0 to 12) and the egress queue are not in any proof,
  so the fixed latency from acceptance to ``m_dec`` rests on the order proof
  for stages 12 to 27, on the retry unit's proof ``ldn_retry_beat`` for
  stages 27 to 39 (its results are in the verification plan, with the retry
  field), and on simulation for the rest.
- The decoder proof uses queues of two entries, three low word bits and the
  window select of the address, and one bit of write data. The decoder looks
  at an address only through its window and map, and moves data without
  looking at it. At the shipped depth of four, PDR had not finished after
  50 minutes and BMC reached only 11 cycles in two minutes, so that depth is
  checked in simulation only.
- The event proof uses one tier and is bounded at 24 cycles. The merge of
  several tiers' queues into request order, long bursts and the ring limits
  are checked in simulation only.
- The TCAM proofs cover the match and the encoder alone, which are
  combinational, at the shipped 256 entries. The entry registers, the write
  landing of each part and the profile select are checked by the assertions
  of ``ldn_classify_checker`` and the classification unit testbench in
  simulation. Each proof failed on a copy of its harness with a wrong
  property or a wrongly wired index bit.
