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

No input reaches an output through logic alone, ``rst_n`` included, so the
two port budgets never meet on one path. ``make elab`` checks this in every
build. ``rst_n`` reaches only the first register of the reset pipeline, the
open registers of the port groups and the gates on the taken side of the
ports, so its net is small. The time gate compare runs from ``s_req_tdata``
into the hold registers of the ingress, within the input budget.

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

At 8,192 counter entries per tier the design holds about 600,000 cells,
far more than a layout of a few minutes can take, so it signs off unit by
unit. Every unit is synthesized and laid out alone with the same
constraints and the same settings.

On the revision with the registered time gate and the timing fixes of the
write-back pool and the statistics sum, ``make pnr-full`` ran once to its end
(704,055 cells before layout, 239 macros). A first run on the same logic was
stopped in its global route when the machine's disk filled, and the run
below resumed from its clock tree. Its synthesis met the clock in the
estimate by 18 ps at the default effort. Every net is routed with no router
violation, and timing missed at both corners:

.. list-table::
   :header-rows: 1

   * - Corner
     - Worst setup (ps)
     - Worst hold (ps)
   * - WC
     - -331.4 (total -31,666)
     - 23.9
   * - BC
     - 125.9
     - -10.9

The worst setup path runs from the timestamp pins of the request port
(``s_req_tdata[195]``) through the 64-bit gate compare of
``ldn_ingress_slot`` into the grant registers of the stolen slots
(``cls_gnt_q``). It was -395 ps after the clock tree and -348 ps after the
repairs of the global route, with 533 ends missing there. The compare is now
an input-to-register path, as planned, but it feeds every grant and hold
register of the slot, and these are placed near the units they serve, far
from the pins. The fix planned for it is in the RTL: the compare drives
only the TREADY register and one gate register placed beside the port, and a
stolen slot is granted only in a cycle that takes no beat, so the grants
read the registered gate flag. The worst hold path at BC runs from
``static_wdata_c6`` to a data pin of a static macro of ``ldn_policy``, the
pin that the unit's own layout repairs with a hold margin of 15 ps, which
the whole-design layout does not set. The worst register path at WC, -290.7 ps, runs from
an entry of the tier 1 write-back pool (``wb_entry``) through the write-back
select to a counter bank macro across the die, mostly in buffers along the
wire. In all, 465 ends miss setup at WC and 42 miss hold at BC. Such a path
needs a register stage beside the macros or a floorplan that keeps a tier's
banks near its pool. The routed netlist was not checked for equivalence.

Two changes followed. Grants, control requests and scrubs are now chosen
without the gate compare, and a choice made in a gate beat's cycle is
withdrawn in the next cycle by ``gate_wait``, so the compare drives only
``tready_q``, ``gate_wait`` and the stage-1 gate flag. A formal comparison of
the old and new slot logic on every output showed the change invisible at the
ports. The whole design also repairs hold to a margin of 15 ps, like
``ldn_policy``. A register stage between each write-back pool and its bank
macros was built and passed the bank's proof and unit tests, but the layout
of ``ldn_ctr_bank`` then failed its global route on congestion beside the
macro pins in both forms tried, so it was not kept.

The second run of ``make pnr-full`` on this logic, with the TCAM of the
classification unit added (836,710 cells before layout, 187,777 registers,
239 macros, estimate slack 3 ps at the default effort), took 35 minutes on
four threads. Every net is routed with no router violation, and timing missed
at WC:

.. list-table::
   :header-rows: 1

   * - Corner
     - Worst setup (ps)
     - Worst hold (ps)
   * - WC
     - -405.0 (total -8,046, 121 ends)
     - 19.6
   * - BC
     - 45.7
     - -0.8 (1 end)

The failing ends fell from 465 to 121 and the total from -31,666 ps to
-8,046 ps, and hold at BC misses on one end by 0.8 ps instead of 42 ends.
The worst setup path is now the gate compare into ``tready_q`` itself: the
timestamp pins sit on the left edge (x = 0, y = 577 um on a die of 1,139 um),
while the placer put ``tready_q`` and ``gate_wait`` at about (677, 742) um,
near the loads of ``tready_q`` inside the ingress, so about 25 buffers and
inverters carry the compare across the die. The worst register path, -103.0
ps, is the window start add of ``ldn_policy_lookup`` (``anchor_c8`` to
``low_q``), which meets by a wide margin when the unit is laid out alone. The
write-back pool path is no longer the worst register path. The one hold miss
is ``static_wdata_c6`` to a static macro data pin of ``ldn_policy``. The
routed netlist was not checked for equivalence. After these two runs the
whole-design layout is listed as missed, with its best figures, -331.4 ps of
setup at WC (first run) and -0.8 ps of hold at BC (second run). Holding the
TREADY register and the gate flags beside the pins would take a placement
constraint or a register duplicated for the port alone, and was not tried.

The last revision was laid out again to its global route, and its worst path
was split into cell and wire delay, which the corner report now gives for
every layout (``worst_path`` in ``corners.txt``). After the global route it
missed by -600.4 ps at WC (total -11,258 ps). Of the 1,677 ps from the pin
(``s_req_tdata[188]``) to ``tready_q``, 1,421 ps were cells and 256 ps wire.
Twenty of the 41 cells were buffers and inverters that carried the timestamp
bit across the die (about 470 ps), and the compare itself was a chain of 17
AND-OR gates (about 850 ps), the carry chain of a subtractor that synthesis
had built for ``>=``. Placing the registers by the pins alone would therefore
not have met the clock, because the budget from the pin to a register is
about 1,080 ps. Three changes followed:

- The compare (``ldn_gate_compare``) is a four-way tree of greater and equal
  flags whose levels are kept through synthesis. In the whole-design netlist
  it takes 490 ps from the pin to the register, against 646 ps of slack in
  the estimate.
- It feeds only the gate flag (``gate_beat_q``) and a copy of TREADY that
  drives only ``s_req_tready`` (``tready_port_q``). The internal TREADY is
  the compare-free register ANDed with the gate flag, and the grants and
  scrubs of a gate beat's cycle are withdrawn by the gate flag. A formal
  comparison of the old and new slot logic showed every output equal.
- ``syn/ldn_top_gate_place.tcl`` fixes both registers beside the timestamp
  pins before global placement.

In the layout of ``ldn_ingress`` the compare now meets by 336.1 ps into
``tready_port_q`` and 607.8 ps into ``gate_beat_q`` at WC. The lookup adds of
``ldn_policy`` add their low 16 bits in stage 8 and the rest in stage 9.

The first whole-design run of these changes placed both registers at x = 2.2
um beside the pins and repaired hold to 25 ps, to cover the one end of the
run before. That took 34,902 hold buffers at the clock tree, after which the
global route overflowed (144,899) and had not finished after 55 minutes, so
the run was stopped. At the clock tree it stood at -253.1 ps at WC, worst
from ``rst_n`` to ``s_axil_wready`` (a port-to-port path) and, among
register paths, in the stage-9 add of the policy lookup. The gate compare
was no longer among the worst paths. The hold margin went back to 15 ps for
the second run, which reached the same -253.1 ps (total -6,197 ps) at the
clock tree with hold met to its margin, and the register path into
``compare_c10`` at -79.8 ps. It was stopped there because the time of the
change ran out, so neither run was routed. The
whole-design layout is therefore listed as missed after these two runs, with
the best figures of a finished run, -331.4 ps of setup at WC and -0.8 ps of
hold at BC. The routed netlist was not checked for equivalence. The path from
``rst_n`` to ``s_axil_wready`` no longer exists, because every valid and
ready output now comes from the open register of its port group.

The stage 9 part of each lookup sum, which synthesis had built as one ripple
chain of 48 bits, is now added in four kept 12-bit blocks for both carries
in (see *Policy unit*, section *Verification*). In the layout of
``ldn_policy`` alone (``make pnr UNIT=ldn_policy``) the ``t - S`` sum into
``compare_c10`` now meets with 302.4 ps to spare at WC, against 64.0 ps
before, and every lookup sum meets with at least 253.5 ps.

Registered ports
^^^^^^^^^^^^^^^^

Every output port is now driven from registers, and ``make elab`` checks in
every build that no input reaches an output through logic alone. Each port
group (request, decision, register port, host memory port, ``irq``) has its
own open register in ``ldn_reset``, which synthesis keeps apart from the
others. The taken side of every port is the open register ANDed with
``rst_n``, so ``rst_n`` still reaches registers inside the block within the
input budget, but no output. The layout of ``ldn_ingress`` (``make pnr
UNIT=ldn_ingress``) meets with 204.7 ps of setup at WC and that of
``ldn_csr`` (``make pnr UNIT=ldn_csr``) with 536.4 ps, worst from the read
queue of the decoder to ``s_axil.rvalid``.

The first whole-design run on this revision (``make pnr-full``, 838,784
cells, 239 macros, the synthesis at the default effort meeting the estimate
by 30 ps) ran to its end in 62.5 minutes on three threads of the shared
machine, beside the test runs. It is the registered ports with the stage-9
lookup add of the revision before, and the gate flag and port TREADY fixed by
the timestamp pins. Every net is routed with no router violation, and hold
is met at both corners:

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

The one miss is setup at WC, from the timestamp pins through the gate compare
into ``tready_port_q`` (990.7 ps in cells, 148.6 ps in wires). After the
clock tree that path stood at -348.6 ps, with the register port outputs next
(``s_axil_rvalid`` -132.6 ps, ``s_axil_bvalid`` -130.0 ps, ``s_axil_wready``
-117.3 ps), which are now register-to-port paths from the decoder and were
repaired in the global route. The path from the compare into the register
took 15 repeaters between the pins and the compare, because the placer had
pulled the compare cone towards ``gate_limit``.

The routed netlist of that run was given to the equivalence check (``tools/``
gives the command) with a synthesis of the same revision run again with
equivalence data, which produced a netlist identical to the one laid out. The
check gave no answer after 2,133 s: it found no partner for 26,666 registers
and stopped on its time and memory share, so the routed netlist of the whole
design is not proved equal to the RTL. Only the routed netlists of the
sign-off units are.

The second run adds the split stage-9 add and also fixes the 64 registers
of ``gate_limit`` beside the timestamp pins, so that the compare cone is
placed there. Its synthesis at the default effort missed the estimate by 7
ps in the sweeper (``now_diff_lo_a`` of ``ldn_policy_advance``), which stops
``make pnr-full`` before the layout, so it was run at the high effort
(``make pnr-full SYNTH_EFFORT=high``), which met. Its clock tree stood at
-345.3 ps at WC (total -32,517 ps), again worst into ``tready_port_q``, with
two repeaters instead of 15 between the pins and the compare and the 66 fixed
registers spread over 43 um of rows below the pins. Its global route then failed with congestion (743,934
tracks of overflow on 399,988 gcell edges), worst at (142.5, 774.1) um, and
reported 11,714 nets crossing the left strip of the die (x below 321 um),
where 70 statistics macros had been placed. The run stopped there, after 21
minutes of global route, so it gives no routed figure.

After these two runs the whole-design layout is listed as missed, with the
figures of the first run, -31.3 ps of setup at WC with every other check met.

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
the reset pipeline ``ldn_reset`` with its copies and open registers, the port
gates that AND ``port_open`` into every valid and ready output and
``port_take`` into every valid and ready input, and the wires between units.
These gates and the paths between units are timed by the port budgets of
each unit and by the synthesis estimate of the whole design, and only ``make
pnr-full`` lays them out.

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
     - ``make synth`` (65,536 entries, high effort)
     - ``make pnr-full SYNTH_EFFORT=high``, synthesis (8,192 entries), which ``make gate`` runs
   * - Cells
     - 833,917
     - 828,413
   * - Registers
     - 188,722
     - 187,887
   * - Macros
     - 527
     - 239
   * - Area, all cells (um²)
     - 1,852,192
     - 827,795
   * - Area, macros (um²)
     - 1,727,569
     - 703,869
   * - Setup slack, layout estimate
     - 2 ps
     - 8 ps
   * - Latest path of the estimate
     - ``ldn_retry``, ``window_q`` to ``wk_part_q``
     - ``ldn_interp``, ``cost_q`` to ``cost_prod_q``
   * - Setup slack, netlist
     - -409 ps
     - -340 ps

These figures are of the revision with the registered ports and the split
stage-9 lookup add. At the default effort the build at 8,192 entries missed
the estimate by 7 ps in the sweeper (``now_diff_lo_a``), and with the
registered ports alone it met by 30 ps (838,784 cells).

With the gate compare tree, the kept levels and the split lookup adds, the
build at 65,536 entries missed the clock by 5 ps in the layout estimate at
the default effort (843,275 cells, in ``ldn_interp``, ``prod_q`` to
``sum16_q``), so ``make synth`` now runs at the high effort
(``FULL_SYNTH_EFFORT`` of the tool settings). The build at 8,192 entries meets
at the default effort.

With the TCAM of the classification unit (about 34,000 registers and 140,000
cells more), both builds meet the clock in the layout estimate at the default
effort, measured by ``make synth`` and by the synthesis step of ``make
pnr-full``.

On the revision before the TCAM, with the registered time gate, the
end-of-range rule of the retry field and the timing fixes of the counter
bank and the statistics sum, both builds met the clock at the default effort,
by 5 ps (65,536 entries) and 18 ps (8,192 entries). With the registered time gate merged, the build at 8,192 entries
first missed by 0.3 ps in the sweeper (``gate_now`` to ``now_diff_b`` of
``ldn_policy_advance``), a three-operand subtract of the high halves of
``now - S`` after the borrow of the low halves. The high halves are now
subtracted a stage earlier, beside the low halves, so the later stage takes
only the borrow. The policy unit bench and mutant row M008 pass on the
change. The synthesis that ``make gate`` runs is the synthesis step
of ``make pnr-full``, with the same netlist. Both builds meet the clock in the
layout estimate. Synthesis sizes every path to just meet the clock, so the
latest paths of both builds lie within a few tens of picoseconds of it,
whatever their depth.

With the retry unit, the build at 8,192 entries first missed by 10 ps at the
default effort, from ``tier_totals`` to ``low_half`` of ``ldn_stats``, where
the three 32-bit low halves of the tier values were added in one cycle. It
was then synthesized at the full effort (``FULL_SYNTH_EFFORT`` of the tool
settings), which searches about five times as long, and met by 3 ps.
``ldn_stats`` now registers, in every cycle, a sum word and a carry word of
the values that ``tier_totals`` will hold in the next cycle. The two words
always equal the compressed ``tier_totals``, so each half of the sum adds
two words, and each of these adds takes its upper quarter for both carries
and picks one by the lower quarter. The result leaves in the same cycle as
before, and a Yosys equivalence run shows the new sum equal to the three-way
add for all inputs. ``make pnr-full`` and ``make gate`` therefore synthesize
at the default effort again.

``ldn_ctr_path``, which holds the retry unit, keeps the full effort for its
sign-off synthesis, because at the default effort it misses by 14 ps from
``prod_q`` to ``sum16_q`` in ``ldn_interp`` (``make pnr UNIT=ldn_ctr_path
SYNTH_EFFORT=``, which then stops before the layout). At the full effort it
meets the clock with 1 ps to spare. The interpolation unit was
not changed. In a whole-design synthesis at 8,192 entries with the first form
of the statistics fix (the two-word sum without the split at the quarter),
the latest path was the add of the two byte products of a pending cost in
``ldn_interp`` (``cost_prod_q`` to ``term_q``), which missed by 2 ps. Split
the same way, that add missed by 7 ps, so the split was left out. With the
split in ``ldn_stats`` the build meets by 7 ps. Such differences are within
what any change of the text moves a synthesis run, so at the default effort
the build at 8,192 entries meets the clock with little to spare, and a later
change in any unit can take it back below.

Before the retry unit, three fixes in the RTL took the design to the clock
after the exact drain. On its
first revision the build at 65,536 entries missed by 55 ps from ``limit_q``
to ``tier_q`` in ``ldn_commit_tier``, because synthesis had joined the commit
tier's ``limit_q`` and ``elapsed_q`` with the copies in ``ldn_interp`` that
the exact check reads, so ``limit_q[0]`` drove 30 pins. The check now keeps
its own copies. With that fix the build at 8,192 entries missed by 28 ps on
the low half of the window start subtract in the policy lookup
(``u_prev_start``), a ripple chain of 23 full adders from ``anchor_c8`` into
``low_q``, which two runs of the synthesis gave alike. The split adder of the
lookup now adds the upper half of its low part for both carries and picks one
by the carry of the lower half, which a Yosys equivalence run shows equal to
the adder before at both widths the lookup uses. The third fix, in
``ldn_policy_regs``, is described under *Sign-off units*.

In both builds the netlist slack is most negative from the store select of
``ldn_stats`` to the data pins of a statistics macro (``store_select`` to
``wd_in``), a wide net that layout buffers, as described under *Reading the
results*.

Whole-design layout
~~~~~~~~~~~~~~~~~~~

``make pnr-full`` ran to the end once, on the revision that first reset every
unit from its own registered copy of ``rst_n`` (before the policy split adder,
the landing register of the counter path, the kept hazard registers and the
held beat after a disable). It took 104 minutes on four threads of a shared
eight-core machine. Every net is routed with no router violation, and the
figures at the corners are:

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup
     - Hold
   * - WC
     - -227.0 ps
     - 34.3 ps
   * - BC
     - 104.5 ps
     - -2.5 ps

The layout therefore does not sign off. The worst setup path is the port
gate from ``rst_n`` to ``m_dec_tvalid``. It has only the 40% of the period
left between the two port budgets, and with the pins placed freely it crosses
the die (-620 ps after clock tree synthesis, -307 ps after global routing).
The worst register path is -105.2 ps, in the window start add of
``ldn_policy_lookup`` (``pol_c8`` into the low half at stage 9), which meets
the clock by 117 ps when the unit is laid out alone. The hold miss is on a
data pin of an ``ldn_event`` record queue macro. The path from the commit to
the hazard unit, which missed by 143 ps in the layout of the revision
before, is not among the failing paths. The port gate from ``rst_n`` to
``m_dec_tvalid`` no longer exists, because every valid and ready output now
comes from the open register of its port group.

To shorten the port gates, the whole-design layout now places every valid and
ready, ``irq``, ``rst_n`` and the request timestamp together on one edge
(``syn/ldn_top_io.tcl``, read through ``IO_CONSTRAINTS`` for ``ldn_top``
only). A second run of ``make pnr-full`` with this placement on the present
revision follows.

The second run (``make pnr-full`` on this revision, 527,719 cells) finished
in 78.5 minutes on three threads of the same shared machine. Every net is
routed with no router violation, and setup is met at both corners:

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup
     - Hold
   * - WC
     - 29.9 ps
     - 14.2 ps
   * - BC
     - 324.9 ps
     - -2.3 ps

The worst setup path is ``ldn_commit_tier`` ``tier_q`` to ``tier_q`` in the
commit loop. With the pins placed together the port gate path went from -620
ps to -230 ps after clock tree synthesis and was repaired in global routing,
after which the worst setup slack was 12.5 ps, from the request timestamp to
``s_req_tready``. The one failing check is hold at BC by 2.3 ps, from
``record_q`` to a data pin of an ``ldn_event`` record queue macro, the same
pin that missed in the first run. ``ldn_event`` laid out alone meets hold
there by 10.8 ps. The layout therefore does not sign off the whole design,
and its routed netlist was not checked for equivalence. The next step is a
hold margin on the macro data pins in the layout settings.

With the bucket policies (581,609 cells, 233 macros) the detailed route
leaves 45 violations, 44 of them on M6 over a counter bank macro of tier 1,
and stops there because the count no longer falls. The first run on this RTL
also stopped its final report with an extraction error while the disk was
full. The second added ``finish_route`` after the detailed route (hook
``tools/route_mend.tcl``), which mended one marker, and extraction refused the
44 shorts left, so neither run gave a timing figure. The router reports that a
further call goes on from the wires left, so the hook now makes up to three
such calls while markers remain. The third run is the second one resumed at
its detailed route with that hook, and the first further call closed the
route. Every net is routed with no router violation, and setup and hold are
met at both corners:

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup
     - Hold
   * - WC
     - 28.4 ps
     - 21.4 ps
   * - BC
     - 335.5 ps
     - 6.6 ps

The worst setup path runs from the forward match of the write-back pool to
the read data register of the tier 2 counter bank, and the worst hold path is
the label register of the policy sweeper. The stages of the layout took 158
minutes on four threads of the shared machine beside test and CI runs, 30 of
them in the detailed route with its further call. The routed netlist of the
whole design was not checked for equivalence, because the equivalence check
takes a design this large only unit by unit.

``make pnr-full`` was not run on the revision with the exact drain. It was
run once on the present revision, with the retry unit, on four threads beside
test and CI runs, and it failed after 2 hours 12 minutes. Its synthesis met
the clock in the estimate by 3 ps at the full effort, and the layout reached
the end of the detailed route, but 47 router violations were left after the
three further router calls (20 shorts, 20 end-of-line faults and one
spacing fault on M6, and 6 faults on M4 and M5), most of them where the
router reported more nets than tracks near (221, 598) um. The final report
then refused to extract parasitics, so this run gives no timing figure.

A second run on the same logic holds back half of M6 in the global route of
the whole design (``syn/ldn_top_route.tcl``, which keeps the platform's other
layer settings), because over the RAM macros M6 is the only horizontal layer
and the platform holds back only a quarter. It took about 1 hour 50 minutes
on three threads. The detailed route ended with no violation by its eighth
pass, so the further router calls were not needed, and every net was routed.
Timing missed at both corners:

.. list-table::
   :header-rows: 1

   * - Corner
     - Worst setup (ps)
     - Worst hold (ps)
   * - WC
     - -769.2 (total -47,566)
     - 28.3
   * - BC
     - -211.4
     - 3.5

The worst path at both corners runs from the timestamp pins of the request
port (``s_req_tdata[184..247]``) through the write-time compare of
``ldn_ingress_slot`` to ``s_req_tready``. The pins are on the left edge and
the compare was placed about 580 um from them. At BC it is the only failing
path. At WC register paths fail by up to 382 ps as well, in the write-back
pool of the tier 1 and tier 2 counter banks (``avail``), into the read data
of a counter bank from its forward match (-328 ps) and into the first
ingress stage (-297 ps). These failures were already present after the clock
tree, before the global route that the setting acts on. Every unit meets
timing in its own layout, so the misses come from the distances of the whole
floorplan, which has grown with the retry unit, and need placement
constraints or a registered compare at the port, not a route setting. The
figures above stand from the revisions named there. After two runs on this
revision the whole-design layout is listed as missed, with the figures of
the second run.

The two register misses in the counter banks are now shortened in the RTL.
In the write-back pool, ``avail`` added the free count of the cycle, which
comes from the compare of the read bank (``look_bank``, a register that also
drives the addresses of all 32 macros and every forward compare) with the
staged write-back bank. The pool now holds ``avail`` as the count before the
last cycle's frees (``avail_base``) and those frees (``freed_last``), so the
free count ends at a register of its own, and ``hold`` is the same in every
cycle. In the merge of the read data, the select of a pool entry waited for
the OR of the 64 forward match registers of its way. The pool now registers
that OR (``fwd_hit``) beside the match. The table gives the netlist slack of
these paths in a unit synthesis of ``ldn_ctr_bank`` at 8,192 entries (``make
synth-unit UNIT=ldn_ctr_bank UNIT_PARAMS='CTR_ENTRIES=8192'``), timed from
register to register on the written netlist, before and after the change.

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - After
   * - Into ``avail`` (after: ``avail_base``)
     - 6 ps, from ``look_bank``
     - 891 ps, from ``commit_en``
   * - Into ``freed_last``
     - Not present
     - 390 ps, from ``look_bank``
   * - Into ``hold``
     - 1,077 ps
     - 821 ps
   * - ``fwd_match`` to ``rd_data``
     - 382 ps
     - 807 ps
   * - ``fwd_hit`` to ``rd_data``
     - Not present
     - 727 ps

In the layout estimate of the same unit synthesis, the latest register path
was ``fwd_match`` to ``rd_data`` with 2 ps before the change. After it, the
latest register paths are the enable of ``rd_data`` (``merge_valid``, 50 ps)
and the allocation into the entry data of the pool (52 ps), and no forward
or ``avail`` path is among them. The unit estimate cannot show more margin
than that, because synthesis sizes each path to just meet the clock.

In the routed layout of the unit (``make pnr UNIT=ldn_ctr_bank``, see
*Sign-off units*), timed at the slow corner with its extracted parasitics,
the paths have this setup slack:

.. list-table::
   :header-rows: 1

   * - Path
     - Setup slack, WC
   * - ``fwd_match`` to ``rd_data``
     - 297.7 ps
   * - ``fwd_hit`` to ``rd_data``
     - 623.8 ps
   * - Into ``avail_base``
     - 743.6 ps
   * - Into ``freed_last``
     - 654.1 ps
   * - Into ``hold``
     - 679.3 ps

The worst setup path of that layout (259.1 ps) is the write-back pick of the
pool, from the bank bits of an entry address to ``wb_row``. The whole-design
layout has not been run on these fixes, so the margin that they leave against
the distances of the whole floorplan is not measured.

Sign-off units
~~~~~~~~~~~~~~

Measured with ``make pnr`` (or ``make pnr UNIT=<unit>``). Cells and the
estimate slack are those of the unit's synthesis, slacks are in ps, and the
times are each step's wall time on a shared eight-core machine. The rows of
``ldn_ingress`` and ``ldn_stats`` were measured on the present revision with
``make pnr UNIT=<unit>`` and ``PNR_THREADS=2`` on a machine loaded about
twelve deep, so their times are long. ``ldn_ingress`` holds the gate compare
as a four-way tree into the two registers by the port, and ``ldn_policy``
and ``ldn_stats`` share the carry-select adder of ``rtl/common``. The row of
``ldn_policy`` was measured on the present revision, where the lookup adds
the low 16 bits of each sum in stage 8 and the other 48 in stage 9 in four
kept 12-bit blocks, with ``make pnr UNIT=ldn_policy PNR_THREADS=3``. The
shared adder left the logic of ``ldn_stats`` unchanged, and its setup slack
at WC still fell from 225.9 ps to 166.0 ps, on the high-half add. The row
of ``ldn_ctr_bank`` was measured with the timing fixes of *Full design* and
*Whole-design layout*, with ``make pnr UNIT=<unit>`` and
``PNR_THREADS=3``. The rows of ``ldn_ctr_path``, which
holds the retry unit, and of ``ldn_retry`` alone were measured on the present
revision with ``make pnr UNIT=<unit>`` and ``PNR_THREADS=2``,
``ldn_ctr_path`` with its synthesis at the full effort. ``ldn_retry`` is not
in the list of ``make pnr``, because ``ldn_ctr_path`` lays it out with the
rest of the counter path. The row of ``ldn_classify`` is the layout with the TCAM, with
``PNR_THREADS=2``. The first run of ``ldn_policy`` at the flow's
hold margin of zero met setup at both corners and missed hold at BC by 3.0
ps, from ``static_wdata_c6`` to a data pin of a tier 1 static macro, so the
layout settings repair hold in ``ldn_policy`` to a margin of 15 ps.
``ldn_csr`` (``VERSION`` and ``CONFIG``) changed with the retry field and was
laid out again on that revision in the same way. The other three units have
the same logic as in release 1.0, and their rows are the figures of ``make
pnr`` on that revision. Every unit routes every net
with no router violation, meets setup and hold at both corners, and its
routed netlist is proved equivalent to its RTL.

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
   * - ``ldn_ingress``
     - 39,306
     - 0
     - 2
     - 117.8
     - 40.5
     - 420.3
     - 11.3
     - 28 s
     - 231 s
   * - ``ldn_classify``
     - 142,276
     - 12
     - 13
     - 447.1
     - 55.4
     - 815.8
     - 19.6
     - 109 s
     - 324 s
   * - ``ldn_policy``
     - 49,560
     - 77
     - 23
     - 78.3
     - 38.6
     - 658.2
     - 4.3
     - 32 s
     - 210 s
   * - ``ldn_ctr_bank`` (8,192 entries)
     - 74,850
     - 32
     - 6
     - 259.1
     - 66.8
     - 709.7
     - 24.8
     - 38 s
     - 318 s
   * - ``ldn_ctr_path``
     - 232,988
     - 0
     - 1
     - 105.5
     - 33.1
     - 412.4
     - 11.1
     - 144 s
     - 488 s
   * - ``ldn_retry`` (alone)
     - 79,265
     - 0
     - 13
     - 109.2
     - 38.4
     - 676.7
     - 11.4
     - 68 s
     - 288 s
   * - ``ldn_event``
     - 27,190
     - 6
     - 118
     - 263.8
     - 58.8
     - 735.5
     - 10.8
     - 18 s
     - 164 s
   * - ``ldn_stats``
     - 84,120
     - 48
     - 30
     - 166.0
     - 44.1
     - 804.9
     - 13.4
     - 56 s
     - 546 s
   * - ``ldn_csr``
     - 6,073
     - 0
     - 6
     - 512.7
     - 59.9
     - 584.9
     - 22.3
     - 13 s
     - 222 s
   * - ``ldn_fifo`` (egress queue)
     - 28,893
     - 0
     - 32
     - 404.1
     - 80.2
     - 798.6
     - 31.5
     - 10 s
     - 161 s

A unit synthesized alone lands within a few tens of picoseconds of the clock
whatever its RTL, because synthesis sizes every path to just meet its aim,
so only the whole-design estimate and the layouts tell the margin.

The first layout of ``ldn_policy`` with the drain rate missed setup at WC
by 192.9 ps, from the input ``time_base.now`` through a 32-bit compare into
``now_hi_greater`` of ``ldn_policy_regs``, with four more paths missing at WC
and hold at BC missed by 4.3 ps on a tier 1 anchor macro. The unit now samples
``now`` into a register and compares the sample with the end of the old
window a cycle later, which gives the same restart label. A second layout,
before the adder fix of *Full design*, met setup at both corners and missed
hold at BC by 1.6 ps on five address and data pins of the lookup's macros.
The row above is the layout of the present revision, which meets both.

Gate-level results
~~~~~~~~~~~~~~~~~~

Measured with ``make gate`` on the synthesized netlist of ``make pnr-full
SYNTH_EFFORT=high`` (default build, 8,192 entries, 828,413 cells, 239 macros)
of the revision with the registered ports and the split stage-9 lookup add.
Time is the wall time of each run on a shared eight-core machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Cycles checked after reset
     - Time
   * - ``smoke-zero``
     - Passed, 10,148 checks, no failure
     - 9,476
     - 25 s
   * - ``smoke-x``
     - Passed, no unknown control output
     - 9,476
     - 31 s

Not run
-------

* The routed netlist of the whole design (``make pnr-full``) has not been
  proved equal to the RTL. The equivalence check gave no answer on it (see
  *Registered ports*). Only the routed netlists of the sign-off units have
  been proved.
* The logic of ``ldn_top`` itself (the reset pipeline, the port gates, the
  ORs into the initialization and hold terms) and the paths between units
  are timed only by the synthesis estimate of the whole design and by the
  whole-design layout, which meets setup on them.
* The gate-level runs cover the test ``smoke`` with seed 1 on the default
  build only, with zero delays and no annotated timing.
* The second ``make pnr-full`` run on the present revision stopped at its
  global route (see *Registered ports*), so the present RTL has no routed
  whole-design figure. The first run, on the registered ports without the
  split stage-9 add, was routed to its end.
* ``ldn_commit`` alone was not laid out. It is laid out as part of
  ``ldn_ctr_path``.
* Synthesis does not time hold. Hold is checked only in layout.
