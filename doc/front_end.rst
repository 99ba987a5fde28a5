Front end
=========

The front end takes one slot per cycle, classifies it and builds its three
tier keys. ``ldn_ingress`` owns ``s_req_tready``, chooses what each cycle
carries (a request beat, a control request, a scrub or a stolen slot for a
table write), keeps ``now`` and hands every slot to the counter path at
``STAGE_TIER`` (12). ``ldn_classify`` holds the cuckoo table and the
wildcard TCAM that map ``{tenant, route, method}`` to a profile, and answers
at stage 5.

The units are built from these modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldn_ingress``
     - Input register, ``now`` and the time clamp, stage 2 to 12 pipeline,
       policy lookup, assembly of ``ldn_fe_if``.
   * - ``ldn_ingress_slot``
     - Slot choice, ``s_req_tready`` and its holds, decision credits, scrub
       cadence, the time gate compare.
   * - ``ldn_ingress_regs``
     - Ingress register window: seeds, templates, ``NOW`` and ``TDONE``.
   * - ``ldn_tier_key``
     - Template mask and keyed hash of one tier.
   * - ``ldn_hash_pkg``
     - Round function of the keyed hash, shared with the classification.
   * - ``ldn_classify``
     - Lookup pipeline, the two ways, stash, default entry, initialization.
   * - ``ldn_cls_tcam``
     - TCAM entries, their write port, match, encoder and profile select.
   * - ``ldn_cls_match``
     - Masked compare of a key with every TCAM entry.
   * - ``ldn_cls_prio``
     - Tree priority encoder, lowest matching index.
   * - ``ldn_cls_regs``
     - Classification register window, commands, ``CLS_BUCKETS``.

Pipeline
--------

A slot accepted in cycle ``t`` is at stage ``k`` in cycle ``t + k``. No
stage ever waits.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - 0
     - ``ldn_ingress``
     - Handshake, ``resv.accept``, decision credit.
   * - 1
     - ``ldn_ingress``, ``ldn_classify``
     - Input register. ``ts_eff``, ``late`` and ``now``. Classification
       request on ``ldn_cls_if``. First two rounds of the bucket hash.
   * - 2
     - ``ldn_classify``
     - Last two rounds, the two buckets. TCAM match of every entry and the
       lowest matching index.
   * - 3
     - ``ldn_classify``
     - Way reads, stash compare, TCAM profile select. Stash, TCAM or default
       chosen as the fallback.
   * - 4
     - ``ldn_classify``
     - Key compare of both ways, profile selected.
   * - 5 (``STAGE_POLICY_LOOKUP``)
     - ``ldn_ingress``
     - Profile register. Effective cost, tier enables, policy lookup on
       ``ldn_pol_if``, template mask of each tier.
   * - 6 to 11
     - ``ldn_ingress``
     - Tier hashes, two rounds a stage.
   * - 12 (``STAGE_TIER``)
     - ``ldn_ingress``
     - ``ldn_fe_if`` with the policy results that ``ldn_pol_if`` presents in
       the same cycle.

Ports
-----

``ldn_ingress`` has parameters ``NUM_TIERS`` (1 to 3) and ``CTR_ENTRIES``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset.
   * - ``s_req_tvalid``, ``s_req_tready``, ``s_req_tdata``
     - in, out, in
     - Request stream.
   * - ``regs``
     - ``ldn_reg_if.target``
     - Ingress window at ``0x1000``.
   * - ``ctl``
     - ``ldn_ctl_if.ingress``
     - Control requests. ``ready`` is high in the cycle that takes the
       request.
   * - ``cls_steal``, ``pol_steal``
     - ``ldn_steal_if.ingress``
     - Stolen slots for classification and policy commands.
   * - ``resv``
     - ``ldn_resv_if.ingress``
     - ``accept`` pulses for every slot, ``hold`` is the OR of every owner.
   * - ``dec_pop``
     - in
     - A decision left ``m_dec``.
   * - ``enable``, ``init_done``
     - in
     - ``CTRL.enable``, and every table's initialization is over.
   * - ``time_base``
     - ``ldn_time_if.ingress``
     - ``now`` and the gate request with ``gate_ts`` and ``gate_now`` out,
       ``t_done`` and ``gate_busy`` in.
   * - ``pol``
     - ``ldn_pol_if.front``
     - Lookup at stage 5, results at stage 12.
   * - ``cls``
     - ``ldn_cls_if.ingress``
     - Classification request at stage 1 and the seed, profile at stage 5.
   * - ``fe``
     - ``ldn_fe_if.source``
     - The slot and one ``tier_req_t`` per tier at stage 12.

``ldn_classify`` has the ports ``clk``, ``rst_n``, ``cls``
(``ldn_cls_if.classify``), ``regs`` (``ldn_reg_if.target``, window
``0x2000``), ``steal`` (``ldn_steal_if.requester``) and ``init_busy``.

.. list-table:: ``ldn_cls_if``
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``req_valid``, ``req_tenant``, ``req_route``, ``req_method``
     - ingress to classify
     - Key of the slot at stage 1.
   * - ``seed``
     - ingress to classify
     - ``CLS_SEED``, 128 bits.
   * - ``profile``
     - classify to ingress
     - ``profile_t`` of the slot at stage 5.

Slots and flow control
----------------------

Every cycle carries at most one of these, chosen a cycle ahead in this order
of priority: a classification grant, a policy grant, a control request, a
forced scrub, request beats. A scrub may also take a cycle in which no beat is
accepted, as described below. A classification or policy grant takes the
cycle without a slot: nothing enters the pipeline and ``resv.accept`` stays
low. Every other kind is a slot and pulses ``resv.accept``.

``s_req_tready`` is one register (``tready_port_q``),
which is decided in the cycle before from the holds below and drives nothing
but the port. Inside the unit the same value is formed as
``tready_base_q && !gate_beat_q``, and this internal TREADY gives the beat
slot and every other use. ``ctl.ready``, the two grants and the scrub slot
also come from registers decided in the cycle before. The time gate compares
the timestamp of the beat taken at the port with ``T_done + 1 ms``, which is
kept in a register loaded from ``t_done`` every cycle, so a change of
``t_done`` reaches the compare one cycle later.

The compare (``gate_beat``) feeds only ``gate_beat_q`` and ``tready_port_q``.
These two registers are fixed beside the timestamp pins in the whole-design
layout, so the compare stays short, and every other register is decided
without it. The grants, control request and scrub chosen in the cycle of a
gate beat are withdrawn in the next cycle, where ``gate_beat_q`` is high, so
the hold of stolen slots still starts in the cycle after the gate beat.

.. list-table::
   :header-rows: 1

   * - Register
     - Next value
     - Used for
   * - ``tready_port_q``
     - The TREADY decision, low after a gate beat
     - ``s_req_tready`` only
   * - ``tready_base_q``
     - The TREADY decision without the gate compare
     - Internal TREADY
   * - ``gate_beat_q``
     - ``gate_beat``
     - Internal TREADY, withdrawal of stolen slots, ``gate_wait``, the gate
       flag of stage 1
   * - ``gate_wait_q``
     - ``gate_wait`` while ``gate_busy`` is low
     - ``gate_wait``
   * - ``gate_busy_q``
     - ``gate_busy``
     - ``gate_wait``

``gate_wait`` is ``gate_wait_q``, or ``gate_beat_q`` while ``gate_busy_q`` is
low (see `Time gate`_).

.. list-table::
   :header-rows: 1

   * - Hold
     - Decided from
     - Kind
   * - Reset
     - ``rst_n`` low
     - registered
   * - Initialization
     - ``init_done`` low
     - registered
   * - Disabled
     - ``enable`` low
     - registered
   * - Decision credits
     - No credit left after this cycle's beat and ``dec_pop``
     - registered
   * - Reservations
     - ``resv.hold``
     - registered
   * - Table write
     - ``cls_steal.req`` or ``pol_steal.req`` high
     - registered
   * - Stolen slot
     - A grant, control request or forced scrub chosen for the cycle, or
       ``ctl.valid`` waiting
     - registered
   * - Forced scrub due
     - ``SCRUB_FORCE_INTERVAL`` cycles without a scrub
     - registered
   * - Time gate
     - A gate beat taken in this cycle (``tready_port_q`` and ``gate_beat_q``
       only, the other decisions are withdrawn in the next cycle),
       ``gate_wait`` or ``gate_busy`` high
     - registered

The decision credit counter starts at ``EGRESS_DEPTH`` (64), loses one for
every accepted beat and gains one for every ``dec_pop``. Control and scrub
slots produce no decision and take no credit. A held beat is taken in the
cycle after the ``dec_pop`` that frees a credit.

Note that the unit's ``rst_n`` reaches ``s_req_tready`` only through the
register, so in the first cycle of a reset the port still shows the TREADY
decided before it. The unit relies on the surrounding logic to present no
TVALID while it is in reset. In ``ldn_top`` the request port's open register
closes the port from one edge before the unit's reset falls until the edge at
which it rises (see the microarchitecture, section Reset distribution), and
the unit testbench closes the port in the same way.

The request port has no skid stage. A taken beat enters the pipeline in the
same cycle, because every stage and the decision latency count from the
handshake, and the registered holds above carry margins that cover the slots
in flight.

No input of the unit reaches an output of ``ldn_top`` in the same cycle, and
neither does the block's ``rst_n``. ``s_req_tvalid`` reaches ``resv.accept``, the slot's stage 1
registers and the hold registers, and ``s_req_tdata`` reaches the gate
compare and through it ``gate_beat_q`` and ``tready_port_q``, all inside the
block.

Stolen slots
~~~~~~~~~~~~

A requester raises ``req`` and the ingress answers with one ``gnt`` cycle.
``s_req_tready`` is low in every cycle after one with ``req`` high, so a table
command that keeps ``req`` high until its response orders itself with the
request stream. Once granted, a request is not granted again until ``req``
has been low for a cycle. A control request is taken in the cycle in which
``ctl.ready`` is high, and ``ctl.valid`` must stay high until then. The
ingress takes at most one control request every second cycle.

Grants, control requests and forced scrubs wait from the cycle after a gate
beat until its pass ends, whatever ``enable`` does in that time. Grants and
control requests run while the block is disabled, once ``init_done`` is high
(design review R5).

Time gate
~~~~~~~~~

A gate beat is a beat taken at or above the limit. It enters the pipeline like
any other beat, with its gate flag (``gate_beat_q``) at stage 1. In stage 1 the
ingress loads ``gate_ts`` with the beat's ``ts_eff`` and ``gate_now`` with
``now`` as it was before the beat, and it pulses ``gate_req`` in the next
cycle, two cycles after the handshake. Both values stay until the next gate
beat. The gate flag travels with the slot to the lookup at stage 5
(``lookup_gate``), and ``lookup_now`` is ``gate_now``.

The hold starts in the cycle after the gate beat. ``gate_wait`` covers the
cycles until the policy unit raises ``gate_busy``, and the hold ends in the
first cycle in which ``gate_busy`` is low again, so beats and stolen slots
can resume in the cycle after. The policy unit must raise ``gate_busy``
within two cycles of ``gate_req`` and must present the new ``t_done`` no
later than the cycle in which ``gate_busy`` falls. With the policy unit of
this design the hold lasts 4,120 cycles.

A disable after the gate beat changes nothing for it. The pass runs to its
end, stolen slots resume after it whether or not the block is enabled, and
beats wait for the next enable. Because no beat is ever held at the gate, a
seed or template write waits only for the slots in flight (see `Ingress
registers`_).

Scrub slots
~~~~~~~~~~~

A scrub slot is taken in a cycle in which no beat is accepted and nothing else
was chosen, at most once every ``SCRUB_IDLE_INTERVAL`` (64) cycles. With no
traffic the spacing is exactly 64 cycles. When ``SCRUB_FORCE_INTERVAL``
(131,072) cycles pass without a scrub, the next one is chosen a cycle ahead
like a stolen slot, with ``s_req_tready`` low. Scrub slots need
``init_done`` and no reservation hold, and they also run while the block is
disabled. A scrub carries zero key fields, ``ts_eff = now`` and every present
tier enabled. Its policy indices and key fields mean nothing.

Time
----

``now`` is zero after reset. At stage 1 a beat gets
``ts_eff = max(ts, now)`` and ``late = (ts < now)``, and ``now`` becomes
``ts_eff``. Control and scrub slots get ``ts_eff = now`` and ``late`` clear.
``lookup_ts`` is the slot's ``ts_eff``.

Keys
----

A tier key is the request's ``k = {method, route, tenant, digest}`` masked by
the template that the profile names for that tier. The hash is the one of the
interface specification (section Keys and hashing):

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

The tier hash takes ``w[0] = k'[63:0]``, ``w[1] = k'[127:64]`` and
``w[2] = k'[167:128]`` with the tier's seed, two rounds per stage from stage
6. Bits 2:0 of ``h`` are the bank, the next ``log2(CTR_ENTRIES / 32)`` bits
the row, and bits 63:16 the key tag. The classification hash takes the 40-bit
``{method, route, tenant}`` as one word with ``CLS_SEED``, and its buckets are
``h[11:0]`` for way 0 and ``h[43:32]`` for way 1.

Front-end output
----------------

.. list-table:: ``ldn_fe_if`` by slot kind
   :header-rows: 1

   * - Field
     - ``OP_REQUEST``
     - ``OP_CTR_READ``, ``OP_CTR_CLEAR``
     - ``OP_STAT_READ``, ``OP_STAT_CLEAR``
     - ``OP_SCRUB``
   * - ``tag``
     - beat
     - 0
     - 0
     - 0
   * - ``cost``
     - 1 when ``cost_per_call``, else the beat's
     - 1 or 0
     - 1 or 0
     - any
   * - ``stat_policy``
     - 0
     - ``ctl.policy``
     - ``ctl.policy``
     - 0
   * - ``tier[t].en``
     - ``tier_en[t]``
     - ``tier_en[t]``
     - 0
     - 1
   * - ``tier[t].policy``, key tag, bank, row
     - profile and key
     - profile and key of ``ctl``
     - profile and key of ``ctl``
     - any

The policy fields of each tier (``pol``, ``label``, ``elapsed``,
``win_start``, ``expiry``) and ``now_coarse`` pass from ``ldn_pol_if``
unchanged.

Ingress registers
-----------------

The window follows the register map of the interface specification. Seeds and
templates are written only while ``enable`` is low, and a write while enabled
answers with ``rsp_error`` and changes nothing. A write while disabled is not
taken (``req_ready`` low) while ``seed_hold`` is high, which covers every slot
that could still read the old value:

- the internal TREADY or ``ctl_ready_q``, so a beat or control request can
  be taken in this cycle;
- a slot at stages 1 to 5.

The classification hash reads its seed at stage 1, the template mask is
applied at stage 5 and the tier hash reads its seed at stage 6. A write taken
in cycle ``a`` is seen from cycle ``a + 1``, so it changes nothing for a slot
taken in cycle ``a - 6`` or earlier. Scrub slots are left out of the first
item because their key fields mean nothing. Tier seeds of absent tiers
read as zero. Template word 5 keeps bits 7:0. ``NOW`` and ``TDONE`` are read
live, so the two halves of a value are read in two accesses. A write to them
is ignored. Byte strobes apply to every writable register, and address bits
1:0 are ignored. Offsets that the map does not name answer with
``rsp_error``. The response comes in the cycle
after the request is taken.

Classification
--------------

The two ways are ``ldn_sram`` instances of 4,096 x 93 bits (valid, profile,
key). The stash of eight entries and the default profile are registers. A
lookup takes the first valid match among way 0 at bucket 0, way 1 at bucket
1 and stash slots 0 to 7, then the valid TCAM entry of lowest index whose
masked value matches, and the default profile otherwise.

TCAM
~~~~

``ldn_cls_tcam`` holds ``CLS_TCAM_ENTRIES`` (256) entries in flops, each a
40-bit value, a 40-bit care mask, a valid bit and a 52-bit profile. The
lookup runs beside the cuckoo lookup:

.. list-table::
   :header-rows: 1

   * - Stage
     - TCAM work
   * - 2
     - ``ldn_cls_match`` compares the stage 2 key register with every entry
       (value, mask and valid are read here). ``ldn_cls_prio`` reduces the
       256 match bits in a tree of eight levels to a hit and an 8-bit index,
       which are registered.
   * - 3
     - The index selects the entry's profile (a 256:1 select). The fallback
       register takes the stash profile on a stash hit, else the TCAM profile
       on a TCAM hit, else the default profile.
   * - 4
     - A way hit still overrides the fallback, so an exact match hides every
       TCAM entry.

The match reads the registered key rather than the stage 1 inputs. With the
match at stage 1, the fan-out of the key inputs to 10,240 compare bits left
the bucket hash of stage 1 only 9 ps in the synthesis estimate.

A TCAM write lands in two parts, each as the command's stolen slot passes the
stage that reads it. Value, mask and valid are written in the cycle in which
the slot is at stage 2 (``run_stage[2]``, two cycles after the grant), and
the profile when it is at stage 3 (``run_stage[3]``). The slot just ahead of the write
therefore matches and selects the whole old entry, and the slot just behind
it the whole new entry. The staging registers hold still from the command's
acceptance to its response, so both parts carry the same command. Because
the grant cycle is an empty slot, either part could land one cycle earlier
with no visible difference, and ``ldn_classify_checker`` holds each part to
its own cycle.

The entries cost 34,048 flops (256 x 133 bits), about 95 percent of the
unit's registers. Synthesis of the unit (``make synth-unit
UNIT=ldn_classify``) gives 142,276 cells, of which 35,723 are registers,
against 7,506 cells before the TCAM. The unit's layout (``make pnr
UNIT=ldn_classify`` with ``PNR_THREADS=2``) routes every net with no router
violation, and its routed netlist is proved equivalent to the RTL.

.. list-table:: Worst slack of the ``ldn_classify`` layout (ps)
   :header-rows: 1

   * - Corner
     - Setup
     - Hold
   * - WC
     - 447.1
     - 55.4
   * - BC
     - 815.8
     - 19.6

Commands
~~~~~~~~

A write of ``CLS_CMD`` with a stash index of 8 or more, a TCAM index of 256
or more, or a target of 5 to 7 answers with ``rsp_error`` at once and takes
no slot. Every other command raises ``steal.req`` once the initialization
pass is over. Counting its grant cycle as ``g``:

#. At ``g + 2`` a TCAM write lands its value, mask and valid bit.
#. At ``g + 3`` a write lands in the way, stash slot or default entry, a TCAM
   write lands its profile, and a read reads the entry. No lookup uses the
   way port or the TCAM select in that cycle, because the grant cycle
   carries no slot.
#. At ``g + 4`` a read loads the staging registers. A read of the default
   entry loads the profile fields and keeps the staged key, mask and valid
   bit. Only a TCAM read loads the mask registers.
#. At ``g + 5`` the response is presented. ``steal.req`` falls in the next
   cycle.

Slots accepted before ``g`` classify with the old entry and slots accepted
after it with the new one.

``CLS_BUCKETS`` hashes the staged key with a separate two-stage copy of the
bucket hash and answers four cycles after the request. ``CLS_CMD`` reads as
zero, writes to ``CLS_BUCKETS`` are ignored, byte strobes apply to the
staging registers and ``CLS_CMD``, and address bits 1:0 are ignored. Offsets that the map does not name answer
with ``rsp_error``.

Initialization
~~~~~~~~~~~~~~

After reset ``init_busy`` is high for 4,096 cycles while both ways are
written invalid, one row a cycle. The same pass writes every field of TCAM
entry ``init_row[7:0]`` to zero through the TCAM write port, so each entry is
cleared 16 times. Stash, default entry and the TCAM valid bits are cleared by
the reset. Register accesses are taken from the first cycle after reset, and a
command waits for the end of the pass.

Register access
---------------

Both windows take one access at a time on ``ldn_reg_if``: ``req_ready`` is
low until the response of the access before has been presented, and
``rsp_valid`` is a one-cycle pulse. ``rsp_error`` means SLVERR for a refused
write and an unmapped offset alike.

Verification
------------

The tests are registered in the test registry and run in the simulator and
under Verilator. Expected values come from the model package
``ldn_fe_model_pkg``, written from the interface specification: the hash,
buckets, templates and a software view of the classification table that
places keys in way 0, way 1 and then the stash. The known-answer vectors in
``dv/tests/cases/hash_vectors.txt`` check the model and the hardware. The
first vector carries its round-by-round trace for checking by hand.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ldn_classify``
     - Initialization length and a register access in the first cycle after
       reset. Hash vectors through ``CLS_BUCKETS``. 300 random keys placed by
       software, keys that collide into way 1, eight that overflow to the
       stash and a ninth that stays on the default entry. Duplicate keys in
       way 0, way 1 and two stash slots, invalid entries. Read-back of ways,
       stash and default. SLVERR for stash slots 8 to 4,095 with no slot
       taken, unmapped offsets, byte strobes. Every lookup at stage 5 against
       the model, with lookups before and after each command's slot. TCAM:
       exact match over TCAM over default, overlapping entries, an invalid
       entry, catch-all entries at 0 and 255, and 60 random entries written
       under traffic. Each of the four pairs of old and new key placed in the
       slots just ahead of and just behind a TCAM rewrite, both ways round,
       which must see the whole old and the whole new entry. Read-back of
       every written entry with the mask registers, kept by other reads.
       SLVERR for TCAM indices 256 to 4,095 and targets 5 to 7 with no slot
       taken. Reset with a TCAM write in flight, after which every written
       entry reads back as zero and no key matches.
   * - ``ldn_ingress``
     - The ingress with the real classification table and stand-ins for the
       policy unit, reservation owners, decision queue and register file.
       Every slot's lookup at stage 5 and output at stage 12 against the
       model. Holds: nothing before ``init_done``, control requests while
       disabled (R5) with beats held, full rate with no hold for 3,000
       cycles, exactly 64 decisions without pops and one more a cycle after
       each pop, a reservation hold that blocks exactly the next cycle,
       classification and policy writes in traffic. Beats one below
       ``T_done + 1 ms`` taken back to back, a gate beat exactly on it taken
       at once with the next beat taken in the first cycle after the hold,
       the gate request two cycles after the gate beat with its ``ts_eff``
       and the ``now`` before it, and the gate flag and ``now`` at the
       lookup. Stolen slots and control requests asked for during the hold
       and served after it, a gate beat right after a classification or
       policy grant, a beat on the limit while disabled that is not taken,
       a full 4,096-cycle pass after enable. A policy write and a control
       request raised in the cycle of a gate beat, which must be served in
       the first cycle after the hold, and gate beats in each of the ten
       cycles around the choice of an idle scrub. A disable right after a gate
       beat, after which the pass still ends, a control request and a seed
       write go through while disabled and the next beat waits for enable.
       Every cycle of a hold is checked for slots and grants. Late
       timestamps and ``NOW``, ``TDONE``. Scrub slots exactly 64 cycles apart
       when idle and 131,072 apart under full-rate traffic. SLVERR for seed
       and template writes while enabled. Reset in mid-traffic and a register
       access in the first cycle after it. The request port is closed around
       the unit by a model of the top level's open register, and the unit's
       reset follows the testbench's ``rst_n`` by two edges, as in
       ``ldn_top``.
   * - ``ldn_ingress_1tier``
     - The same test with one tier and 8,192 counter entries.

The bound checkers assert in every run:

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``ldn_ingress_checker``
     - TVALID low while the unit is in reset, and ``s_req_tready`` low from
       the second edge of reset. TVALID and TDATA held until taken. At
       most one slot or grant a cycle. ``s_req_tready`` low in grant and
       control cycles and after a cycle with a steal request. No slot after a
       reservation hold or before ``init_done``. ``s_req_tready`` equal to its
       register, the port copy of TREADY equal to the internal TREADY, and
       the beat slot equal to the handshake. ``gate_beat_q`` and the gate
       flag of stage 1 equal to the gate compare of the cycle before, and
       ``gate_wait`` following its rule. No beat after a cycle with
       ``enable`` low. No seed or template write in the six cycles from a
       beat or control slot. Credits
       within 0 to 64 and never taken at 0. The gate limit follows ``t_done``
       by one cycle, ``gate_req`` is a pulse two cycles after every gate beat
       and never otherwise, ``gate_busy`` follows it, and no beat, slot or
       grant comes from the cycle after a gate beat until its pass ends.
       Classification request at stage 1, lookup at stage 5, output at stage
       12 for every slot and never without one.
   * - ``ldn_classify_checker``
     - One register access at a time, one response each. ``steal.req`` held
       until the grant and through the response, never during
       initialization. No lookup in the cycle after a grant, no lookup or
       command during initialization, and no command in a lookup's way
       cycle. Profile known at stage 5, and changed only by a slot at stage
       5. TCAM value, mask and valid written only in the cycle two after a
       grant with no slot at stage 2, the profile only three after a grant
       with no slot at stage 3, or during initialization. The encoder's hit
       equal to the OR of the match bits, and its index the lowest match.

Both tests pass in the simulator and under Verilator, and lint is clean under
Verilator ``-Wall`` and slang for one and three tiers. Synthesis of
``ldn_ingress`` alone at the slow corner, as the first step of ``make pnr
UNIT=ldn_ingress`` on ``12253cd``, meets 1,739 ps by the layout estimate with
10 ps to spare, on the ``now`` register of the time base. Its report of the
request timestamp (``request_path.txt``), with an ideal clock and wires by
fan-out, gives the gate compare 736.7 ps of slack into ``tready_port_q`` and
735.4 ps into ``gate_beat_q``, with the input driver of the constraints. The
layout (``make pnr UNIT=ldn_ingress``) meets setup and hold at both corners,
and its figures are given in the implementation notes (section *Sign-off
units*).
