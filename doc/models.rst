Protocol models
===============

Two Murphi models check the parts of Loden-RL whose ordering rules are easy
to get wrong: the counter pipeline, where a slot reads a row and writes it
back several cycles later, and the register decoder's ordered responses.
``make model`` runs both with rumur. They are not part of CI. Each model
checks on as many threads as make was given jobs (``make -j2 model``), or on
one thread without ``-j``.

Counter pipeline
----------------

``dv/model/ldn_ctr_pipeline.m`` models the counter path of one tier cycle by
cycle, at the smallest size at which slots collide: two banks of one row of
two ways, three keys (two share the row of bank 0), a write-back pool of two
entries, a read latency of two cycles and a commit two stages after the read
returns. Every cycle a new slot (a request of any key, a scrub of either way
of the shared row, or nothing) enters the pipeline, and the window label can
advance at any time. It contains every table of the plan and only the stalls
and bypasses that it states:

- the bank row is sampled when a slot issues its read, and the pool is merged
  when the read returns;
- the tags and policies of older slots in flight are overlaid on the row
  before the tag compare, and a slot that misses takes the lowest free way
  (invalid, or two windows stale);
- a commit writes its way into the pool, merging with a live entry of that
  way, and forwards the new way to every younger slot that has already
  looked at the same way;
- each bank that is not read in a cycle writes back one pending entry, which
  stays visible for the read latency before it is freed;
- a slot is held at issue while the pool could not take one entry for every
  slot in flight;
- a scrub is a slot like any other and clears its way at commit when the way
  is stale.

The model checks that every commit's count equals the number of admitted
slots of that key in its window (no update lost or duplicated, and every
read gets the youngest value), that no key owns two ways of a row, that no
way has two pool entries, and that a hold never lasts eight cycles (no
deadlock). Order needs no check here, because the model's pipeline is a
shift register.

The full state space has 1,737,033 states, and ``make model`` explores it in
about 160 seconds on two cores. No error is found. Removing the overlay, the
forwarding or the drain time of a written-back entry from a copy of the model
each gives a counterexample, which shows that the checks can fail.

To keep the run under five minutes the model leaves out the count
arithmetic beyond a saturating count of two, the previous-window count and
the estimate, three of the four ways, more than one policy, expiry by time
(staleness is by label only), and the other tiers, which do not share state
with this one.

Writing the model settled three points that the plan left open, and the
microarchitecture follows them:

- Within a cycle the returning read looks before the commit writes, so the
  slot that commits in the same cycle is part of the hazard window and
  reaches the looking slot by forwarding.
- A commit to a way whose entry has been written back but is still draining
  takes that entry again, so a way never has two live entries.
- A scrub travels through the pipeline as a slot, so its clear is ordered
  with the commits around it and needs no compare of its own.
