Counter banks
=============

``ldn_ctr_bank`` holds the counter ways of one tier. It has eight
single-port banks, each built from four way-wide ``ldn_sram`` instances that
share one address, so a row read returns four ways and a write updates one.
Way writes from the commit stage do not go to the SRAM directly. They land in
a write-back pool of ``POOL_ENTRIES`` entries, which merges later writes to
the same way, forwards its contents to every read of the row, and writes each
entry to its bank in a cycle in which that bank is not read. Reads therefore
always get their bank in the cycle they need it, and every read returns after
exactly ``CTR_RD_LATENCY`` (3) cycles.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldn_ctr_bank``
     - Read pipeline, commit bypass, the 32 RAM instances, row merge,
       initialization pass, scrubber position.
   * - ``ldn_ctr_wb_pool``
     - Pool entries, merge and allocation, write-back pick, forwarding match,
       reservation counts and ``hold``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CTR_ENTRIES``
     - 65,536
     - Ways per tier. Rows per bank are ``CTR_ENTRIES / 32``, which must be a
       power of two from 2 to 8,192. Row fields use their low
       ``log2(CTR_ENTRIES / 32)`` bits and ignore the rest.
   * - ``POOL_ENTRIES``
     - 64 (``WB_POOL_ENTRIES``)
     - Write-back entries per tier, a multiple of 8 from 16 up.
   * - ``WB_PORTS``
     - 2
     - SRAM write-back ports. Bank ``b`` is served by port
       ``b mod WB_PORTS``. Allowed values are 2, 4 and 8.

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
   * - ``rd``
     - ``ldn_ctr_rd_if.bank``
     - Row read: bank and row in cycle ``r``, the merged row in cycle
       ``r + 3`` with way ``i`` in element ``i``.
   * - ``wr``
     - ``ldn_ctr_wr_if.bank``
     - One ``wr_valid`` per reserved slot. With ``wr_en`` the way is written.
   * - ``resv``
     - ``ldn_resv_if.owner``
     - ``accept`` for every slot taken by the ingress, registered ``hold``.
   * - ``scrub``
     - ``ldn_scrub_if.bank_side``
     - The way the scrubber checks next, advanced by ``take``.
   * - ``init_busy``
     - out
     - High from reset until every way has been cleared.

Reads
-----

A read presented in cycle ``r`` returns in cycle ``r + 3``. The returned row
holds every way write presented on ``wr`` (``wr_valid`` and ``wr_en``) in
cycles up to and including ``r + 2``, and none presented later.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - ``r``
     - Bank and row registered.
   * - ``r + 1``
     - SRAM read of the four ways. Pool entries compared with the row, one
       match vector per way, registered with its OR (``fwd_hit``). The
       commits presented in ``r`` and ``r + 1`` compared with the row.
   * - ``r + 2``
     - Merge, one way at a time, newest source first: the write presented in
       this cycle, the write presented in ``r + 1``, the write presented in
       ``r``, the pool entry, the SRAM.
   * - ``r + 3``
     - ``rd_data_valid`` and ``rd_data``.

The write presented in ``r + 2`` is compared with the row in the merge cycle
itself. This is the one path from the ``wr`` port to ``rd_data``, and it is
one compare of bank, row and way followed by a 2:1 multiplexer. The two earlier writes are
compared in ``r + 1`` and their results registered. A write presented in
``r`` that takes a new entry is not in the pool match of ``r + 1``, so it is
taken from its own bypass register.

Write-back pool
---------------

Each entry holds a bank, row and way, the way's contents, a live bit and a
pending bit (contents not yet written to the SRAM). Only live entries take
part in any compare, and no two live entries ever hold the same way.

Commit
~~~~~~

A ``wr_valid`` is registered and applied in the next cycle. The pool
compares the presented address with every entry as it will stand in that
cycle, so the match is registered and the allocation does not wait for the
compare.

.. list-table::
   :header-rows: 1

   * - Commit
     - Effect
   * - ``wr_en``, the way has a live entry
     - The entry takes the new contents and becomes pending. The slot's
       reservation is released.
   * - ``wr_en``, no live entry for the way
     - The lowest free entry is allocated with the contents, pending. The
       slot's reservation becomes that entry.
   * - No ``wr_en``
     - The slot's reservation is released.

A write to an entry that is being written back, or that was written back in
the same cycle, merges into it like any other, and the entry stays live and
pending.

Write-back
~~~~~~~~~~

Every cycle each port picks one pending entry of its banks, round robin over
the entry index, and stages it. In the next cycle the staged entry is written
to its bank unless that bank is read in that cycle. A blocked entry becomes
pending again and waits for another pick. The contents are selected in the
write cycle, so a merge in the pick cycle is included.

An entry is freed at the end of the cycle in which its SRAM write happens,
unless a merge reached it in the pick cycle or in the write cycle. Such an
entry stays pending and is written again. Freeing in the write cycle is safe
for forwarding. A read whose SRAM cycle is before the write matched the entry
in its SRAM cycle and reads the entry's contents in the next cycle, which is
at the latest the write cycle. A read whose SRAM cycle is after the write
reads the new contents from the SRAM. No read of the bank has its SRAM cycle
in the write cycle.

A bank that is read in every cycle is never written back. Its entries stay
live, and reads keep receiving them by forwarding, until a cycle without a
read of that bank.

Reservations and hold
~~~~~~~~~~~~~~~~~~~~~

``reserved`` counts slots accepted and not yet committed, ``used`` counts
live entries, and ``avail = POOL_ENTRIES - used - reserved``. ``accept``
lowers ``avail`` by one, and a released reservation or a freed entry raises
it. An allocation turns a reservation into an entry and leaves ``avail``
unchanged.

``hold`` is a register. It is high during reset and the initialization pass,
and otherwise high exactly when ``avail`` after this cycle's accept and
releases, but before this cycle's frees, is below ``RESV_HOLD_MARGIN`` (2).
Frees are seen one cycle later. This keeps the bank compare of the write-back
off the ``hold`` path. For the same reason ``avail`` is held as two
registers, the count before the last cycle's frees (``avail_base``) and those
frees (``freed_last``), and is their sum. The free count of a cycle therefore
ends at ``freed_last`` and no adder follows the bank compare.

The margin of 2 is exact for the ingress, which registers ``s_req_tready``
from ``hold``. A slot accepted in cycle ``x`` needs ``hold`` low in cycle
``x - 1``, so ``avail`` was at least 2 at the start of cycle ``x - 1``. At
most the slots of cycles ``x - 1`` and ``x`` are counted after that, so
``avail`` never falls below 0. The checker asserts that
``used + reserved <= POOL_ENTRIES`` in every cycle and that no slot is
accepted with the pool full.

Initialization and scrubber position
------------------------------------

After reset the banks clear one row per cycle, all 32 instances at once, with
an all-zero (invalid) way. ``init_busy`` is high from reset for
``CTR_ENTRIES / 32`` cycles after ``rst_n`` rises (2,048 at the default size,
256 at 8,192 entries). No read, write or accept may arrive while it is high.

The clear writes the pool's write data without a gate. The pool stages
nothing during the pass, so that data is zero. ``init_active`` drives the
addresses and write enables of the macros. ``init_busy`` is driven by a copy
register (``init_busy_q``) with no logic after it, because the output crosses
the die. The copy is marked ``keep`` to avoid synthesis merging it with
``init_active``.

``scrub.way``, ``scrub.bank`` and ``scrub.row`` name the next way the
scrubber checks. Each ``take`` advances the way, then the bank, then the row,
and the walk wraps after the last row. The position is zero after reset. The
check and the clear run through the counter path like any other slot. The
bank only names the way. The counter path clears it when it is valid and
expired at the scrub's ``now``, whatever its label, so a gate beat's way that
runs up to four labels ahead of its policy's label is kept (interface
specification, section "Counter tables").

Throughput
----------

The figures below were measured by the unit testbench with slots that read at
stage 12 and write at stage 21, as the counter path does.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Slots per cycle
     - Hold cycles
     - Peak ``used + reserved``
   * - Random keys, 20,000 slots, 90 % writes
     - 1.0
     - 0
     - 29 of 64
   * - One hot key, 4,000 slots
     - 1.0
     - 0
     - 23 of 64
   * - Distinct keys in one bank, 12,000 slots
     - 0.5010 (0.5000 over the second half)
     - 11,951
     - 64 of 64

Distinct keys in one bank need one read and one write-back of that bank per
slot, so half a slot per cycle is the bound. Every cycle without a read of
the bank writes one entry back, and the measured rate reaches the bound.

Timing
------

A unit synthesis of ``ldn_ctr_bank`` at the slow corner (``make synth-unit
UNIT=ldn_ctr_bank``, with ``UNIT_PARAMS='CTR_ENTRIES=8192'`` for the smaller
table), with the input and output budgets of the block constraints (30 % of
the period on every port), gave these worst slacks at 1,739 ps. The netlist
figures are before buffer repair. The layout estimate of the synthesis tool
includes that repair.

.. list-table::
   :header-rows: 1

   * - Entries
     - Cells
     - Registers
     - Netlist, all paths
     - Netlist, register to register
     - Layout estimate
   * - 8,192
     - 74,850
     - 12,569
     - -271 ps (``wr`` to ``rd_data``)
     - +17 ps (``look_bank`` to the commit hit of the pool)
     - +6 ps (``wr`` to ``rd_data``)
   * - 65,536
     - 75,686
     - 12,782
     - -122 ps (``wr`` to ``rd_data``)
     - -7 ps (``look_bank`` to the commit hit of the pool)
     - +1 ps (``wr`` to ``rd_data``)

The ``wr`` to ``rd_data`` path assumes 522 ps of input delay. The commit
stage drives ``wr`` from registers, so the margin on that path in the full
design is larger. The ``init_busy`` output is not among the four latest
register-to-port paths of the estimate, the fourth of which has 777 ps of
slack at 8,192 entries and 747 ps at 65,536. In the estimate of the whole
design (``make synth`` and the synthesis of ``make gate``), the four latest
register-to-register paths lie outside the bank at both sizes.

The pool holds the OR of each way's forward match in a register
(``fwd_hit``), and ``avail`` as two registers (``avail_base`` and
``freed_last``), so that neither the merge select of the read data nor the
count behind ``hold`` waits for a wide OR or an adder. *Loden-RL
implementation*, section *Sign-off units*, gives the layout of the unit at
8,192 entries.

Verification
------------

The unit testbench ``ldn_ctr_bank_tb`` (``dv/ctr_bank``) plays the ingress
and the counter path. It accepts slots only when its registered copy of
``!hold`` allows, gives every accepted slot exactly one ``wr_valid``, and
checks every returned row against a model: an associative array of ways,
updated when a write is presented, from which the expected row of a read
issued in cycle ``r`` is taken after the writes of cycle ``r + 2``. The test
runs at 65,536 entries (``ldn_ctr_bank``) and at 8,192 entries
(``ldn_ctr_bank_8k``), in the simulator and under Verilator, with the seeds
of the test registry.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - Initialization
     - ``init_busy`` and ``hold`` high for exactly the row count, then every
       way of every bank reads zero (SRAM contents start random under
       Verilator and unknown in the simulator).
   * - Write window
     - One write at each offset from ``r - 6`` to ``r + 4`` around a read at
       ``r``. Writes up to ``r + 2`` are seen, later ones are not.
   * - Back-to-back writes
     - Six writes to one way in six cycles, reads before, during and after.
   * - Two keys in one row
     - Ways 0 and 1 of one row written alternately at spacings of 1 to 4
       cycles, with reads between them so that write-backs fall between the
       writes. The final row holds both last values.
   * - Random keys
     - 20,000 full-rate slots over the whole table. Every slot is accepted
       and ``hold`` never rises.
   * - Hot key
     - 4,000 full-rate slots to one way. Every slot is accepted and ``hold``
       never rises.
   * - Random narrow traffic
     - 20,000 cycles on two rows of two banks at 70 % load, 80 % writes.
   * - One bank
     - 12,000 slots with distinct keys in one bank. At least 0.5 slots per
       cycle, and ``hold`` seen.
   * - Full pool
     - 64 reservations with no commit (exactly 64 accepted before the hold),
       then 56 new entries and 8 merges while the bank is read every cycle,
       then 64 entries pinned by reads: ``hold`` stays high until the reads
       stop and falls within 5 cycles after.
   * - Scrubber walk
     - Random ``take`` over every way of the table and past the wrap.
   * - Reset in traffic
     - Reset with slots in flight, then a read in the first cycle after
       ``init_busy`` falls. Rows written before the reset read zero.
   * - Final sweep
     - Every way of every bank against the model.

The bound checkers ``ldn_ctr_bank_checker`` and ``ldn_ctr_wb_pool_checker``
hold these assertions.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_read_latency``, ``a_read_origin``
     - A read returns exactly 3 cycles after it is presented, and nothing
       else returns.
   * - ``a_single_port``, ``a_wb_idle_bank``
     - No bank is read and written in one cycle, and no write-back goes to
       the bank being read.
   * - ``a_init_quiet``, ``a_init_hold``, ``a_init_zero``
     - No read, write or accept during initialization, ``hold`` high, and
       zero write data from the pool.
   * - ``a_no_overflow``, ``a_accept_room``, ``a_alloc_room``
     - ``used + reserved`` never exceeds the pool, and an allocation always
       finds a free entry.
   * - ``a_resv_held``
     - No commit without a reservation, so the count never goes negative.
   * - ``a_hold_margin``
     - ``hold`` is high whenever ``avail`` is below the margin.
   * - ``a_one_entry_per_way``
     - At most one live entry per way.
   * - ``a_commit_match``
     - The registered commit match equals a direct compare.
   * - ``a_fair_pick``
     - A pending entry is passed over by fewer than ``POOL_ENTRIES``
       consecutive picks of its port.
   * - ``a_used_count``, ``a_avail_count``, ``a_pending_live``,
       ``a_staged_live``, ``a_write_staged``
     - Counters and entry states agree.
   * - ``a_fwd_hit``
     - The registered forward hit of each way equals the OR of its match.
