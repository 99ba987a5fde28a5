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
   * - ``make pnr``
     - Synthesizes the default build with 8,192 counter entries per tier and
       lays it out.
     - ``build/pnr/ldn_top/``
   * - ``make pnr UNIT=ldn_ctr_path``
     - Synthesizes and lays out one module alone, with the same settings.
     - ``build/pnr/<module>/``

``SYNTH_DIR`` and ``PNR_DIR`` move the output folders. None of these targets
runs in CI. A module layout leaves up to 4 GB in its folder. A synthesis run
prints its progress and ends by printing ``summary.txt``. Its folder also
holds the netlist (``<top>.v``), the log, the cell and area report
(``cells.txt``), the layout estimate with its latest paths and largest
operators (``estimate.txt``), and the timed netlist's worst paths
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

``make pnr`` runs the stock flow from floorplan to the final report on the
synthesized netlist and then checks the figures in
``reports/asap7/<top>/base/corners.txt``, which ``syn/corner_report.tcl``
writes at the end of the flow. It fails unless every one of these holds:

* setup and hold slack are zero or more at both corners;
* no net with two or more pins is left without wires;
* the router reports no violation.

The floorplan is square with a core utilization of 65%, a placement density
of 0.72 and a 2 um halo around every macro. Macros take most of the area of
every large module, and a loose core stretches the clock tree: at 40%,
``ldn_policy`` had an insertion delay of 962 ps and 414 ps of skew between
its registers and the macro clock pins, and missed setup by 179 ps between
registers. The fakeram macros have no GDS, so the merge step accepts them
empty. When synthesis misses the clock in its estimate, ``make pnr`` stops
before layout, because a layout is not expected to meet a clock that
synthesis missed.

Results
-------

Each figure below names the command that measured it.

Full design
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - ``make synth`` (65,536 entries)
     - ``make pnr``, synthesis step (8,192 entries)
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

Both builds miss the clock, so ``make pnr`` stops before layout. Over the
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
     - ``make synth``, ``make pnr``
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

Not run
-------

* The full design has not been laid out. ``make pnr`` stops after synthesis,
  which misses the clock at both sizes, so layout has run module by module
  only.
* ``ldn_commit`` alone was not laid out on its latest revision.
* No synthesized or routed netlist has been proved equal to the RTL, and no
  top-level test has run on a synthesized netlist.
* Synthesis does not time hold. Hold is checked only in layout.
