Loden-RL implementation
=======================

Loden-RL is synthesized for the ASAP7 PDK at 575 MHz (1,739 ps) on its one
clock ``clk``, and laid out with the stock OpenROAD flow scripts. Synthesis
reads the slow corner (SS, 0.63 V, 100 C) of the regular-threshold cells and
the Liberty models of the fakeram macros that the RAM wrapper instantiates.
Layout signs off setup and hold at the slow corner (WC) and the fast corner
(BC). Every step reads the one constraint file ``syn/ldn_top.sdc``, and the
layout reads the one settings file ``syn/config.mk``. Which tool runs each
step, and its version, is listed in *Tools*, section *Steps*.

Running the flow
----------------

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
     - Output
   * - ``make synth``
     - Synthesizes the default build (three tiers, events and statistics)
       with 65,536 counter entries per tier.
     - ``build/synth/ldn_top/``
   * - ``make synth-unit UNIT=ldn_commit``
     - Synthesizes one module alone from ``rtl/ldn_core.f``. Parameters are
       given as ``UNIT_PARAMS='NAME=VALUE ...'``.
     - ``build/synth/<module>/``
   * - ``make -j2 pnr``
     - Signs off every unit of the design (see *Sign-off units*):
       synthesis, layout, the corner check and equivalence of the routed
       netlist.
     - ``build/pnr/<unit>/``
   * - ``make pnr UNIT=ldn_csr``
     - Signs off one module with the same steps. ``UNIT`` can also hold
       several names in quotes.
     - ``build/pnr/<module>/``
   * - ``make pnr-full``
     - Synthesizes the default build with 8,192 counter entries per tier
       and lays it out whole.
     - ``build/pnr/ldn_top/``
   * - ``make gate``
     - Runs the top-level test ``smoke`` twice on the synthesized default
       build with 8,192 counter entries per tier.
     - ``build/gate/``

None of these targets runs in CI. Every unit of ``make pnr`` runs its steps
in order on ``PNR_THREADS`` threads (3 by default), and make runs units
side by side, so ``make -j2 pnr`` uses up to six threads. A unit's layout
leaves up to 4 GB in its folder. ``make pnr-full`` takes far longer than a
unit, so start it in the background, for example with
``nohup nice -n 10 make pnr-full > build/pnr-full.log 2>&1 &``.
``SYNTH_DIR`` and ``PNR_DIR`` move the output folders.

A synthesis run prints its progress and ends by printing ``summary.txt``.
Its folder also holds the netlist (``<top>.v``), the log, the cell and area
report (``cells.txt``), the layout estimate with its latest paths and
largest operators (``estimate.txt``), and the timed netlist's worst paths
(``worst_path.txt``, ``internal_path.txt``, ``endpoints.txt``).

Constraints
-----------

The same constraints serve the whole design and any module synthesized
alone. Every port but ``clk`` carries a minimum and a maximum delay,
``rst_n`` included, because it is a synchronous reset sampled like data.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock period
     - 1,739 ps
   * - Clock uncertainty, setup
     - 50 ps
   * - Clock uncertainty, hold
     - 10 ps
   * - Input and output delay, maximum
     - 521.7 ps (30% of the period)
   * - Input and output delay, minimum
     - 173.9 ps (10% of the period)

Port delays count from the clock at one of the block's own registers
(``-reference_pin``), not from the ``clk`` port. Before clock tree synthesis
the two are the same. After it, the ports see the insertion delay as the
registers of a neighbouring block on the same tree would. Counted from the
port, the input hold checks of a module laid out alone ask for hundreds of
picoseconds of delay: ``ldn_csr`` missed hold by 114 ps after the flow had
added all the hold buffers it is allowed, and in ``ldn_policy``, at 40%
utilization, 16,960 hold buffers cost 698 ps of setup on ``time_base.now``.
Synthesis takes the reference pin as the clock itself, because its clock is
ideal.

The time gate (``s_req_tdata`` to ``s_req_tready``) and ``rst_n`` on the
AXI4-Lite ready and valid outputs are the only paths from an input to an
output. They have no exception and get the 40% of the period left between
the two port budgets.

Reading the results
-------------------

A synthesis run reports two setup slacks, and they differ in what they
assume.

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - ``estimate_slack_ps``
     - Slack of the synthesis layout estimate: wires by a rough placement, a
       clock tree, and the buffers that layout will add at ports and on wide
       nets. The run fails when it is negative.
   * - ``netlist_slack_ps``
     - Worst slack of the written netlist under an ideal clock, with wires
       by fan-out alone. Wide nets that layout will buffer are timed as they
       stand, so this figure is lower.
   * - ``internal_slack_ps``
     - The same timing, only between registers and macros, with the port
       budgets left out.

Only the routed layout signs off. On ``ldn_ctr_path`` the estimate gave 45
ps, the netlist -166 ps, and the routed layout 98.0 ps at the slow corner,
so the estimate is the figure that predicts layout. A negative netlist slack
on a path through a wide net is a warning, and a negative estimate is a
failure.

Layout
------

At 8,192 counter entries per tier the design holds about 505,000 cells,
far more than a layout of a few minutes can take, so it signs off unit by
unit. Every unit is synthesized and laid out alone with the same
constraints and the same settings.

Sign-off units
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance in ``ldn_top``
     - Parameters
   * - ``ldn_ingress``
     - ``u_ingress``
     - Defaults (65,536 entries)
   * - ``ldn_classify``
     - ``u_classify``
     - Defaults
   * - ``ldn_policy``
     - ``u_policy``
     - Defaults (three tiers)
   * - ``ldn_ctr_bank``
     - ``g_tier[0..2].u_bank``
     - ``CTR_ENTRIES=8192``
   * - ``ldn_ctr_path``
     - ``u_path``
     - Defaults (three tiers)
   * - ``ldn_event``
     - ``g_event.u_event``
     - Defaults (three tiers)
   * - ``ldn_stats``
     - ``g_stats.u_stats``
     - Defaults (three tiers)
   * - ``ldn_csr``
     - ``u_csr``
     - Defaults (65,536 entries)
   * - ``ldn_fifo``
     - ``u_egress``, the egress queue
     - ``WIDTH=128 DEPTH=64``

The three counter banks are alike, so one is laid out. The logic of
``ldn_top`` itself is not laid out alone. It contains the OR of the
initialization flags into ``init_done``, the OR of the reservation holds,
the gating of ``m_dec_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid`` and
``m_axi_bready`` with ``rst_n``, and the wires between units. These gates
and the paths between units are timed by the port budgets of each unit and
by the synthesis estimate of the whole design, and only ``make pnr-full``
lays them out.

Sign-off steps
~~~~~~~~~~~~~~

Each unit runs four steps, and each step records a verdict in
``build/results/pnr/<unit>/<step>.res`` and its log in
``build/pnr/<unit>/<step>.log``. A step whose input was not made fails
with "not run". A unit passes only when all four steps pass, and
``make pnr`` passes only when every unit passes. At the end it prints
each unit's cells, estimate slack, equivalence verdict and corner figures.

.. list-table::
   :header-rows: 1

   * - Step
     - Passes when
   * - ``synth``
     - Synthesis finishes and its layout estimate meets the clock.
   * - ``layout``
     - The stock flow runs from floorplan to the final report.
   * - ``corners``
     - ``reports/asap7/<unit>/base/corners.txt``, written by
       ``syn/corner_report.tcl``, shows setup and hold slack of zero or
       more at both corners, no net with two or more pins left without
       wires, and no router violation.
   * - ``equiv``
     - The routed netlist is proved equal to the RTL (see *Equivalence*).

The floorplan is square with a core utilization of 65%, a placement density
of 0.72 and a 2 um halo around every macro. Macros take most of the area of
every large module, and a loose core stretches the clock tree: at 40%,
``ldn_policy`` had an insertion delay of 962 ps and 414 ps of skew between
its registers and the macro clock pins, and missed setup by 179 ps between
registers. The fakeram macros have no GDS, so the merge step accepts them
empty.

``make pnr-full`` runs the same synthesis, layout and corner check on
``ldn_top`` whole at 8,192 entries. It stops before layout when synthesis
misses the clock in its estimate, because a layout is not expected to meet
a clock that synthesis missed. It has no equivalence step, because the
design is far too large for one proof.

Equivalence
~~~~~~~~~~~

Synthesis of a sign-off unit also writes a reference of the RTL and the
inner stages of the synthesis run. After layout, the final netlist
(``results/asap7/<unit>/base/6_final.v``) is copied without tap, filler and
decap cells and proved equal to that reference. Registers may be merged or
moved, every power-up state of the netlist must act as a power-up state of
the RTL, and the PDK macros are compared at their pins. The proof has a
budget of 3,600 s of wall time (``EQUIV_BUDGET_S``). Only a proof passes,
and a run that ends without an answer fails.

Where the RTL leaves a value unknown, the netlist must agree with it
whatever that value is. The references of ``ldn_classify``, ``ldn_policy``,
``ldn_event`` and ``ldn_fifo`` hold such unknown constants, and the step's
log lists them. One example is ``rsp_rdata_q`` in ``ldn_cls_regs``, an
update written as an if and else-if chain with no final else, where the
register's hold masks the unknown default. A unit whose RTL needs an unknown
value as a free choice can be proved with that value left open, as *Tools*,
section *Equivalence*, describes, but its pass then says less.

Gate-level runs
~~~~~~~~~~~~~~~

``make gate`` runs the top-level test ``smoke`` (default build, seed 1) on
the synthesized netlist of the default build at 8,192 entries, with zero
delays. The netlist runs with the ASAP7 cell models of regular threshold
and with the simulation models of the fakeram macros in ``rtl/sim/``. It
reuses ``build/pnr/ldn_top/synth/ldn_top.v`` while that file is newer than
every RTL file, and synthesizes it otherwise. A missed clock does not stop
it, because timing does not matter to a zero-delay run.

The netlist's module is renamed ``ldn_top_netlist`` and wrapped by
``dv/gate/ldn_gate_top.sv``, which takes the testbench's parameters and
stops the run when they differ from the netlist's build. The file list is
``dv/gate/ldn_gate.f``, and ``make gate`` writes the rest of it (the cell
models, the netlist and ``CTR_ENTRIES``) to ``build/gate/gate.f``.

.. list-table::
   :header-rows: 1

   * - Run
     - Flip-flops at time zero
     - Passes when
   * - ``smoke-zero``
     - 0
     - The test passes.
   * - ``smoke-x``
     - Unknown
     - The test passes, and no control output is unknown after reset.

The checker ``dv/gate/ldn_gate_xcheck.sv`` is bound to the wrapper in both
runs. From the first clock edge that samples ``rst_n`` high after it was
low, it asserts in every cycle that these outputs are known:
``s_req_tready``, ``m_dec_tvalid``, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready`` and ``irq``. It
prints the number of cycles checked and fails a run in which reset never
ended. The arrays of the macro models start unknown in both runs. On a
copy of the netlist in which ``irq`` was driven by a flip-flop without
reset, ``smoke-x`` failed at ``a_irq``.

Results
-------

Each figure below names the command that measured it.

Full design
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - ``make synth`` (65,536 entries)
     - ``make pnr-full``, synthesis step (8,192 entries)
   * - Cells
     - 507,230
     - 504,582
   * - Registers
     - 103,345
     - 102,595
   * - Macros
     - 517
     - 229
   * - Area, all cells (um²)
     - 1,742,974
     - 718,735
   * - Area, macros (um²)
     - 1,668,931
     - 645,231
   * - Setup slack, layout estimate
     - -163 ps
     - -238 ps
   * - Setup slack, netlist
     - -1,121 ps
     - -994 ps

Both builds miss the clock, so ``make pnr-full`` stops before layout. Over the
full die the estimate times the design as a whole, with longer wires than a
module sees alone. The paths below miss the clock in the estimate. The
netlist's worst path runs from ``u_policy.init_busy`` and
``u_policy.u_regs.state`` to the address pins of the policy macros, a wide
net that layout buffers.

.. list-table::
   :header-rows: 1

   * - Module
     - Path
     - Estimate slack
     - Measured by
   * - ``ldn_interp``
     - The 16 x 16 partial product ``scaled_q[15:0] * recip_q[15:0]`` into
       ``part00_q``, in one stage
     - -163 ps, -238 ps
     - ``make synth``, ``make pnr-full``
   * - ``ldn_stats_tier``
     - ``last_pick`` through the round-robin pick over the 48 pool entries,
       the bank check and ``started`` to the load of ``entry_counts``
     - -183 ps to -315 ps
     - ``make synth`` on earlier revisions of the statistics unit
   * - ``ldn_commit_tier``
     - ``post_q`` to ``remaining_q`` after the commit
     - -53 ps
     - ``make synth``, in the estimate of ``ldn_top``
   * - ``ldn_commit_tier``
     - ``post_q[0].head`` plus ``soft_margin`` into ``head_mark_q``
     - -5 ps
     - ``make synth-unit UNIT=ldn_commit``
   * - ``ldn_ctr_bank``
     - ``init_active`` to the ``init_busy`` output
     - -37 ps
     - ``make synth``, in the estimate of ``ldn_ctr_bank``

Each of these paths meets the clock in the layout of its module alone
(``ldn_ctr_path`` holds ``ldn_interp`` and ``ldn_commit``).

Modules
~~~~~~~

Measured with ``make synth-unit UNIT=<module>`` at default parameters, which
give ``ldn_ctr_bank`` its 65,536 entries. Slacks are in ps.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Registers
     - Macros
     - Estimate slack
     - Latest path of the estimate
     - Netlist slack
   * - ``ldn_ingress``
     - 37,098
     - 9,602
     - 0
     - 1
     - ``s_req_tdata`` to ``resv.accept``
     - -238
   * - ``ldn_classify``
     - 7,506
     - 1,585
     - 12
     - 140
     - ``cls.seed`` to ``u_regs.bucket_hash_q``
     - 291
   * - ``ldn_policy``
     - 28,121
     - 9,820
     - 61
     - 9
     - ``u_sweeper.u_advance.start_d`` to ``start_lo_e``
     - -1,186
   * - ``ldn_ctr_bank``
     - 75,292
     - 12,775
     - 128
     - 1
     - ``wr.wr`` to ``rd.rd_data``
     - 24
   * - ``ldn_hazard``
     - 6,033
     - 1,831
     - 0
     - 5
     - ``rd.rd_data`` to ``row_q``
     - -135
   * - ``ldn_interp``
     - 12,587
     - 1,506
     - 0
     - 14
     - ``frac_q`` to ``cost_hi_q``
     - -118
   * - ``ldn_commit``
     - 30,414
     - 14,118
     - 0
     - -5
     - ``post_q`` to ``head_mark_q``
     - -125
   * - ``ldn_ctr_path``
     - 79,990
     - 21,423
     - 0
     - 45
     - ``u_interp.cost2_q`` to ``u_interp.cost_hi_q``
     - -166
   * - ``ldn_event``
     - 12,273
     - 3,532
     - 12
     - 3
     - ``u_regs.pending_addr`` to ``u_regs.ring_used``
     - -67
   * - ``ldn_stats``
     - 84,110
     - 11,251
     - 48
     - 38
     - ``tier_totals`` to ``low_carry``
     - -378
   * - ``ldn_csr``
     - 6,070
     - 1,563
     - 0
     - 23
     - ``rst_n`` to ``s_axil.wready``
     - 248

``ldn_ctr_path`` holds ``ldn_hazard``, ``ldn_interp`` and ``ldn_commit`` of
every tier, so its figure covers the one-cycle commit loop together with the
headroom stage that feeds it.

Module layouts
~~~~~~~~~~~~~~

Measured with ``make pnr UNIT=<module>``, and for ``ldn_ctr_bank`` with
``UNIT_PARAMS=CTR_ENTRIES=8192``. Every module listed routes every net with
no router violation and meets setup and hold at both corners.

.. list-table::
   :header-rows: 1

   * - Module
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Layout time
   * - ``ldn_ingress``
     - 180.0 ps
     - 39.5 ps
     - 420.4 ps
     - 11.5 ps
     - 99 s
   * - ``ldn_classify``
     - 492.4 ps
     - 58.6 ps
     - 837.1 ps
     - 21.5 ps
     - 54 s
   * - ``ldn_policy``
     - 84.8 ps
     - 29.6 ps
     - 586.6 ps
     - 11.5 ps
     - 271 s
   * - ``ldn_ctr_bank`` (8,192 entries)
     - 254.5 ps
     - 63.1 ps
     - 699.3 ps
     - 24.5 ps
     - 662 s
   * - ``ldn_ctr_path``
     - 98.0 ps
     - 39.9 ps
     - 423.2 ps
     - 10.3 ps
     - 222 s
   * - ``ldn_event``
     - 241.6 ps
     - 64.5 ps
     - 846.2 ps
     - 7.0 ps
     - 31 s
   * - ``ldn_stats``
     - 137.4 ps
     - 43.0 ps
     - 730.9 ps
     - 12.3 ps
     - 551 s
   * - ``ldn_csr``
     - 514.8 ps
     - 59.9 ps
     - 583.4 ps
     - 21.2 ps
     - 30 s

``ldn_commit`` alone was not laid out, because its
synthesis estimate missed the clock by 5 ps (see below). It is laid out as
part of ``ldn_ctr_path``.

Layout time is the flow's own total from floorplan to the final report, on
four threads of a machine that other jobs shared.

Equivalence of routed units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each routed netlist was proved equal to its RTL by the equivalence step of
``make -j2 pnr``, run again on the same layouts after the last change to
its settings. Cells are those of synthesis, before layout adds buffers.
Time is the proof's own wall time on three threads of a shared machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Result
     - Time
   * - ``ldn_ingress``
     - 37,098
     - 0
     - Equivalent
     - 34 s
   * - ``ldn_classify``
     - 7,506
     - 12
     - Equivalent
     - 8 s
   * - ``ldn_policy``
     - 28,121
     - 61
     - Equivalent
     - 23 s
   * - ``ldn_ctr_bank`` (8,192 entries)
     - 74,741
     - 32
     - Equivalent
     - 75 s
   * - ``ldn_ctr_path``
     - 79,990
     - 0
     - Equivalent
     - 76 s
   * - ``ldn_event``
     - 12,273
     - 12
     - Equivalent
     - 9 s
   * - ``ldn_stats``
     - 84,110
     - 48
     - Equivalent
     - 82 s
   * - ``ldn_csr``
     - 6,070
     - 0
     - Equivalent
     - 5 s
   * - ``ldn_fifo`` (egress queue)
     - 28,893
     - 0
     - Equivalent
     - 15 s

Gate-level results
~~~~~~~~~~~~~~~~~~

Measured with ``make gate`` on the synthesized netlist of the default build
at 8,192 entries (504,582 cells, 229 macros), which misses the clock by 238
ps in the synthesis estimate. Time is the wall time of each run on three
threads of a shared machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Cycles checked after reset
     - Time
   * - ``smoke-zero``
     - Passed, 9 decisions checked exactly
     - 9,412
     - 105 s
   * - ``smoke-x``
     - Passed, no unknown control output
     - 9,412
     - 96 s

Not run
-------

* The full design has not been laid out. ``make pnr-full`` stops after
  synthesis, which misses the clock in its estimate.
* No netlist of the whole design has been proved equal to the RTL. Only the
  routed netlists of the sign-off units have.
* The logic of ``ldn_top`` itself and the paths between units have not been
  laid out or timed outside the synthesis estimate of the whole design.
* The gate-level runs cover the test ``smoke`` with seed 1 on the default
  build only, with zero delays and no annotated timing.
* ``ldn_commit`` alone was not laid out on its latest revision.
* Synthesis does not time hold. Hold is checked only in layout.
