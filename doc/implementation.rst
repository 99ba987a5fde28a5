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

At 8,192 counter entries per tier the design holds about 840,000 cells, more
than a layout of a few minutes can take, so it signs off unit by unit. Every
unit is synthesized and laid out alone with the same constraints and the
same settings.

Running the flow
----------------

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
     - Output
   * - ``make synth``
     - Synthesizes the default build (three tiers, events and statistics)
       with 65,536 counter entries per tier, at the high effort.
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
   * - ``make gate``
     - Synthesizes the default build with 8,192 counter entries per tier
       and runs the top-level test ``smoke`` twice on the netlist.
     - ``build/gate/``
   * - ``make pnr-full``
     - Synthesizes the default build with 8,192 counter entries per tier
       and lays it out whole.
     - ``build/pnr/ldn_top/``

None of these targets runs in CI. Every unit of ``make pnr`` runs its steps
in order on ``PNR_THREADS`` threads (3 by default), and make runs units side
by side, so ``make -j2 pnr`` uses up to six threads. A unit's layout leaves
up to 4 GB in its folder. ``make pnr-full`` takes an hour or more, so
start it in the background, for example with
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
   * - Input delay, minimum
     - 0 ps
   * - Output delay, minimum
     - -30 ps
   * - Input drive, every input but ``clk``
     - ``BUFx2_ASAP7_75t_R``, pin ``Y``
   * - Output load, every output
     - 3 fF

The two minimum budgets are complementary. An input may change from the
clock edge on, and an output must hold its value for 30 ps after the edge,
so a path from one unit to the next meets hold when the clocks of the two
units differ by up to 30 ps, with the 10 ps hold uncertainty at each side on
top.

Port delays count from the clock at one of the block's own registers
(``-reference_pin``), not from the ``clk`` port. Before clock tree synthesis
the two are the same. After it, the ports see the insertion delay as the
registers of a neighbouring block on the same tree would. Synthesis takes
the reference pin as the clock itself, because its clock is ideal.

No input of ``ldn_top`` reaches an output through logic alone, ``rst_n``
included, so the two port budgets never meet on one path of the whole
design. ``make elab`` checks this in every build. A unit can pass an input
to an output as a wire (``ldn_ingress`` passes the policy results to its
front-end outputs), and such a path must then be delayed by the 40 ps that
the minimum budgets and the hold uncertainty ask for.

Reading the results
-------------------

A synthesis run reports three setup slacks, and they differ in what they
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

Only the routed layout signs off. The estimate is the figure that predicts
layout. A negative netlist slack on a path through a wide net is a warning,
and a negative estimate is a failure. Synthesis sizes every path to just
meet the clock, so a unit synthesized alone lands within a few tens of
picoseconds of it whatever its RTL, and only the layouts tell the margin.

Layout
------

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
     - ``u_path``, with the commit and retry units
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

The three counter banks are alike, so one is laid out. ``ldn_ctr_path`` is
synthesized at the high effort, because at the default effort it misses the
clock in the layout estimate in ``ldn_interp``. The logic of ``ldn_top``
itself is not laid out alone. It contains the OR of the initialization flags
into ``init_done``, the OR of the reservation holds, the reset pipeline
``ldn_reset`` with its copies and open registers, the port gates, and the
wires between units. Only ``make pnr-full`` lays them out. A path between
two units is checked at the ports of each, and the complementary minimum
budgets let the two checks stand for the whole path.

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
       wires, and no router violation. It also splits the worst setup path
       at WC into cell and wire delay.
   * - ``equiv``
     - The routed netlist is proved equal to the RTL (see *Equivalence*).

Layout settings
~~~~~~~~~~~~~~~

The floorplan is square with a core utilization of 65%, a placement density
of 0.72 and a 2 um halo around every macro. Macros take most of the area of
every large module, and a loose core stretches the clock tree. At 40%,
``ldn_policy`` had an insertion delay of 962 ps and 414 ps of skew between
its registers and the macro clock pins. The fakeram macros have no GDS, so
the merge step accepts them empty.

The hold repair works to a margin of 15 ps in ``ldn_ingress``,
``ldn_policy`` and the whole design, and to zero elsewhere. At zero margin
``ldn_ingress`` missed hold at BC by 14 ps on the wires that it passes from
its inputs to its outputs, because the detailed route took back what the
repair had bought there. ``ldn_policy`` missed by 3 ps, and the whole design
by 10.9 ps, on the static macro data pins of the policy lookup, which are fed
from registers beside them.

The whole design has settings of its own. Its handshake pins, ``rst_n``
and the request timestamp are placed together on one edge
(``syn/ldn_top_io.tcl``). The registers of the time gate compare are fixed
beside the timestamp pins before global placement
(``syn/ldn_top_gate_place.tcl``). Half of M6 is held back in its global
route (``syn/ldn_top_route.tcl``), because over the RAM macros M6 is the
only horizontal layer. After its detailed route, the router is called again
on the markers that it left (see *Tools*, section *Files*).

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
every RTL file, and synthesizes it at the default effort otherwise. A missed
clock does not stop it, because timing does not matter to a zero-delay run.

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
ended. The arrays of the macro models start unknown in both runs.

Results
-------

Each figure below names the command that measured it and the revision it
was measured on. Times are wall times on a shared eight-core machine.

Full design
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - ``make synth`` (65,536 entries, high effort)
     - ``make gate``, synthesis (8,192 entries, default effort)
   * - Revision
     - ``075be4d``
     - ``075be4d``
   * - Cells
     - 834,654
     - 843,616
   * - Registers
     - 188,722
     - 187,946
   * - Macros
     - 527
     - 239
   * - Area, all cells (um²)
     - 1,852,198
     - 828,442
   * - Area, macros (um²)
     - 1,727,569
     - 703,869
   * - Setup slack, layout estimate
     - 9 ps
     - 44 ps
   * - Latest path of the estimate
     - ``ldn_retry``, ``in_q`` to ``within_q``
     - ``ldn_interp``, ``cost1_q`` to ``cost_prod_q``
   * - Setup slack, netlist
     - -457 ps
     - -218 ps

Both builds meet the clock in the layout estimate. The netlist slack of the
full-size build is most negative in ``ldn_interp`` (``recip_q`` to
``prod_q``), and that of the build at 8,192 entries in ``ldn_retry``
(``wk_q`` to ``lane_part_q``), on wide nets that layout buffers.

Sign-off units
~~~~~~~~~~~~~~

Measured with ``make -j2 pnr PNR_THREADS=2`` on revision ``942ba1a``, with
the nine units named in ``UNIT`` and ``ldn_ctr_path`` last,
``ldn_ingress`` again with ``make pnr UNIT=ldn_ingress PNR_THREADS=2`` on
``12253cd``, which sets its hold margin, and ``ldn_stats`` and
``ldn_policy`` with ``make -j2 pnr UNIT="ldn_stats ldn_policy"
PNR_THREADS=3`` on ``075be4d``, which keeps the part sums of the shared
carry-select adder. The RTL of the other units is the same on ``075be4d``.
Cells and the estimate slack are those of the unit's synthesis, and slacks
are in ps. The layout time is that of the layout step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Estimate
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Equivalence
     - Layout time
     - Revision
   * - ``ldn_ingress``
     - 40,419
     - 0
     - 10
     - 296.6
     - 35.7
     - 475.7
     - 4.6
     - Proved, 32 s
     - 177 s
     - ``12253cd``
   * - ``ldn_classify``
     - 142,279
     - 12
     - 11
     - 428.2
     - 56.4
     - 809.9
     - 21.4
     - Proved, 82 s
     - 222 s
     - ``942ba1a``
   * - ``ldn_policy``
     - 50,677
     - 77
     - 36
     - 147.5
     - 26.2
     - 731.4
     - 2.1
     - Proved, 14 s
     - 148 s
     - ``075be4d``
   * - ``ldn_ctr_bank`` (8,192 entries)
     - 74,447
     - 32
     - 27
     - 141.2
     - 63.8
     - 677.0
     - 20.5
     - Proved, 28 s
     - 898 s
     - ``942ba1a``
   * - ``ldn_ctr_path``
     - 232,823
     - 0
     - 1
     - 104.3
     - 12.8
     - 384.0
     - 3.7
     - Proved, 138 s
     - 492 s
     - ``942ba1a``
   * - ``ldn_event``
     - 27,181
     - 6
     - 134
     - 264.6
     - 23.0
     - 732.6
     - 2.1
     - Proved, 15 s
     - 121 s
     - ``942ba1a``
   * - ``ldn_stats``
     - 84,336
     - 48
     - 31
     - 234.9
     - 35.1
     - 776.0
     - 9.0
     - Proved, 17 s
     - 212 s
     - ``075be4d``
   * - ``ldn_csr``
     - 6,044
     - 0
     - 21
     - 546.8
     - 28.9
     - 864.2
     - 2.9
     - Proved, 2 s
     - 60 s
     - ``942ba1a``
   * - ``ldn_fifo`` (egress queue)
     - 28,891
     - 0
     - 22
     - 329.9
     - 30.5
     - 757.5
     - 6.1
     - Proved, 6 s
     - 77 s
     - ``942ba1a``

Every unit routes every net with no router violation, meets setup and hold
at both corners, and its routed netlist is proved equal to its RTL. The
worst setup slack is 104.3 ps at WC in ``ldn_ctr_path``, from the row read
data of the tier 2 bank into the hazard unit's ``row_q``, an input path that
carries the maximum input budget. The worst hold slack is 2.1 ps at BC, in
``ldn_policy`` and in ``ldn_event``. In ``ldn_ctr_bank`` the worst setup path
runs from the forward match of the write-back pool to the read data register
(``fwd_match`` to ``rd_data``).

The carry-select adder shared by ``ldn_stats`` and ``ldn_policy`` keeps its
part sums through synthesis. Without that, once the inputs had a real
driver, synthesis built each 16-bit part of the statistics sum as one ripple
chain and missed the clock in the layout estimate of ``ldn_stats`` by 9 ps.

Gate-level results
~~~~~~~~~~~~~~~~~~

Measured with ``make gate PNR_THREADS=2`` on revision ``075be4d``, on the
netlist of the synthesis in *Full design*.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Cycles checked after reset
     - Time
   * - ``smoke-zero``
     - Passed, 10,148 checks, no failure
     - 9,476
     - 20 s
   * - ``smoke-x``
     - Passed, 10,148 checks, no unknown control output
     - 9,476
     - 21 s

Whole-design layout
~~~~~~~~~~~~~~~~~~~

The whole-design layout is listed as missed. Its last routed run
(``make pnr-full`` on revision ``6ce936e``, 838,784 cells, 239 macros) has
every net routed with no router violation and misses setup at WC by
31.3 ps, from the timestamp pins of the request port through the gate
compare into ``tready_port_q``. It was run with the constraints before the
present ones, which gave both minimum port budgets as 173.9 ps (10% of the
period) and set no input drive or output load.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup
     - Hold
   * - WC
     - -31.3 ps
     - 34.9 ps
   * - BC
     - 485.7 ps
     - 7.1 ps

A later run on revision ``98f56cc``, which also fixes the gate limit
registers beside the timestamp pins, stopped in its global route on
congestion beside the statistics macros, so it gave no routed figure. The
equivalence check gave no answer on the routed netlist of ``6ce936e`` within
its time and memory share.

Not run
-------

* ``make pnr-full`` on the present revision and constraints, and a proof
  of the routed netlist of the whole design.
* A layout of the logic of ``ldn_top`` itself and of the wires between
  units, other than in ``make pnr-full``.
* A layout of ``ldn_commit`` or ``ldn_retry`` alone. Both are laid out as
  part of ``ldn_ctr_path``.
* Gate-level runs other than the test ``smoke`` with seed 1 on the default
  build, and any run with annotated timing.
* A hold check in synthesis. Hold is checked only in layout.
