# Loden-RL

Loden-RL is a three-tier rate limiter for an API-gateway SmartNIC, written
in SystemVerilog. It takes one API call per clock from the L7 engines, checks
it against per-key, per-tenant and per-route quotas held in hashed SRAM, and
returns an allow, mark or deny decision 40 cycles later, in request order.
Quota exhaustion is written to a ring in host memory, and software configures
the block through an AXI4-Lite port.

This revision is release 1.0 with the features and changes listed under
*Added after release 1.0*. The changelog (`doc/changelog.rst`) describes each
change with the checks it passed and the figures measured on it.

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

### Release 1.0

- One decision per clock at a fixed latency from acceptance, in request
  order. The only stall is `s_req_tready`. The request port has no skid
  buffer, so the latency counts from the handshake itself.
- Pipelined for 575 MHz in ASAP7 on one clock (see *Measured results* for
  what meets it).
- Up to three tiers (key, tenant, route), each a four-way set-associative
  counter table in eight single-port banks with a write-back pool that
  forwards. A tier holds 65,536 entries by default (`CTR_ENTRIES`, 8,192 to
  262,144).
- Sliding windows from 1 ms to 3,600 s estimated by two-bucket
  interpolation, rounded up so that the estimate is never below the exact
  formula and within 1/64 of a request.
- Atomic admission across tiers, closed in one cycle at the commit stage, so
  a single hot key runs at full rate.
- 4,096 policies with limit, window, soft-mark threshold, overflow action and
  an option to count denied calls. Classification by an 8K-entry two-way
  cuckoo table with an eight-entry stash and a default entry, and 16 key
  templates with keyed hashes.
- Exhaustion records (one per key, tier and window) written to a host ring
  by an AXI4 write DMA in store-and-forward bursts of up to eight records,
  never across a 4 KB page or the ring's end. Per-policy 64-bit statistics
  with read-and-clear.
- AXI4-Lite register port with ordered responses and indirect access to
  every table. The C register header is `include/ldn_regs.h`.
- One synchronous reset, taken through a two-register pipeline with one copy
  per unit. The ports are closed while the units are in reset.
- Build options for one to three tiers (`NUM_TIERS`) and for leaving out the
  event engine (`LDN_NO_EVENT`) or the statistics (`LDN_NO_STATS`).

### Added after release 1.0

These landed one at a time, in this order, and the changelog has a section
for each.

- Token-bucket and GCRA policy types beside the sliding window, mixed freely
  across the tiers of one request. The drain is exact, so a token bucket
  equals an exact token bucket and a GCRA level is within 2^-10 of a call of
  real arithmetic. `VERSION` 1.1.
- The retry-after field (`retry`, decision bits 127:112). A denied decision
  carries the wait after its own timestamp at which the same request would
  be allowed, never early and within the bounds of the specification. The
  field reads all ones (no time) when no wait can allow the request, or when
  the request's timestamp plus the wait would pass 2^64 - 1. The decision
  latency became 40 cycles (26 in release 1.0). `VERSION` 1.2, `CONFIG`
  bit 10.
- A registered request handshake. `s_req_tready` is a register. A beat 1 ms or more
  beyond the last sweeper pass (a gate beat) is accepted like any other and
  is followed by a hold of 4,120 cycles, in which the sweeper runs one pass.
- Wildcard classification in a TCAM of 256 entries, looked up after the
  exact-match table and before the default entry, and written in traffic.
  `VERSION` 1.3, `CONFIG` bit 11.
- The time gate compare built as a kept tree into two registers that the
  layout places beside the timestamp pins. Nothing changes at the ports.
- Every output port driven from registers, with no combinational path from
  any input, `rst_n` included. Each port group has its own open register,
  which closes its ports at the first edge that samples `rst_n` low. A
  transfer at that edge is made on neither side, and the ports open at the
  second rising edge after the first edge that samples `rst_n` high. The
  policy lookup adds the upper part of each sum in four kept blocks. Nothing
  else changes at the ports or in the registers.
- A counter way whose expiry has passed is free and never matches, for every
  policy type and for counter requests, so the scrubber's walk changes no
  decision and a counter read of an expired way returns hit clear. The
  constraints give every port a minimum budget that composes across a unit
  boundary, an input driver and an output load. Nothing else changes at the
  ports or in the registers.

## Ports

| Port | Direction | Width | Description |
|---|---|---|---|
| `clk` | in | 1 | Clock, 575 MHz |
| `rst_n` | in | 1 | Synchronous reset, active low |
| `s_req_tvalid`, `s_req_tready`, `s_req_tdata` | in, out, in | 320 | Request stream (AXI4-Stream) |
| `m_dec_tvalid`, `m_dec_tready`, `m_dec_tdata` | out, in, out | 128 | Decision stream (AXI4-Stream) |
| `s_axil_*` | subordinate | 16-bit address, 32-bit data | Register port (AXI4-Lite) |
| `m_axi_aw*`, `m_axi_w*`, `m_axi_b*` | manager | 48-bit address, 128-bit data | Record writes (AXI4, no read channels) |
| `irq` | out | 1 | Level interrupt |

The interface specification (`doc/interface.rst`) gives the fields of every
beat, the registers, the timing and the rules that the testbench checks. The
other documents in `doc/` describe the units, the verification, the formal
proofs, the design review and the implementation.

## Building and testing

The file lists are in `rtl/`. `rtl/ldn.f` is the default build (three tiers,
events and statistics) with the top module `ldn_top`, and `rtl/ldn_1tier.f`,
`rtl/ldn_no_event.f` and `rtl/ldn_no_stats.f` are the other shipped builds.
For simulation you add `rtl/ldn_sim.f`, which holds the models of the SRAM
macros.

CI runs `bash .ci/run`. It installs any missing base package, checks that
every tool is on the path, and then runs `make -s -jN TARGET` for each of
`lint`, `test`, `elab`, `coverage`, `formal` and `mutants`, with `N` the
machine's core count, going on after a failure. The test step is therefore

```
make -s -j"$(nproc)" test
```

On a shared machine you can give it fewer jobs (`make -j2 test`). Every
target prints its verdicts and closes with a count of passed and failed
checks.

| Command | What it does |
|---|---|
| `make lint` | Verilator and slang on every shipped build, the register header and testbench map against the specification, and a check that every top-level test and build keeps a row marked `sim`. |
| `make test` | Every unit test in the simulator and under Verilator, every row of `dv/tests/tests.list` under Verilator and the rows marked `sim` in the simulator, with every checker bound. |
| `make elab` | Synthesis lint of every shipped build, a check that no input reaches an output through logic alone, and a check that this check finds paths planted in a copy. |
| `make coverage` | Line and branch coverage and the cover points, from the Verilator runs of `make test`. |
| `make formal` | The SymbiYosys proofs. |
| `make mutants` | The mutant table, each row against its test. |
| `make regress` | The targets of `.ci/run` with every top-level row in the simulator as well (outside CI). |
| `make model` | The Murphi models (outside CI, needs the Debian package `rumur`). |
| `make accuracy` | Over-admission against an exact sliding log, the bucket policies against an exact token bucket and GCRA, and the retry field against the real-valued earliest time (outside CI). |
| `make synth` | Synthesis of the default build at 65,536 entries (outside CI). |
| `make pnr` | Sign-off layout unit by unit, the counter bank at 8,192 entries, with equivalence of each routed netlist (outside CI). |
| `make pnr-full` | Layout of the whole default build at 8,192 entries (outside CI). |
| `make gate` | The `smoke` test on the synthesized netlist, from zero and from X (outside CI). |

The design signs off unit by unit, as the requirements allow past 40,000
cells, because only the routed netlists of the units are proved equal to
the RTL. No unit layout needs the route settings that only `make pnr-full`
reads, the half of M6 held back in its global route
(`syn/ldn_top_route.tcl`) and the further router calls after its detailed
route (`tools/route_mend.tcl`). Both last ran in the whole-design layout of
`6ce936e`. The tool commands, their versions and which tool runs each step are
in `tools/` (see `tools/README.rst`).

CI runs every top-level row under Verilator, with coverage, and one row of
each test, each build and each option set in the simulator. `make regress`
runs every row in both simulators, and the rows that CI leaves to it or runs
shorter are marked in `dv/tests/tests.list`. Held to two cores, `.ci/run` of
`f7b86ff` on a fresh clone with an empty home folder took 50 minutes 50
seconds (lint 10 s, test 2,249 s, elab 44 s, coverage 11 s, formal 577 s,
mutants 159 s) against its budget of 75 minutes, and closed with 552 passed
and 0 failed. `make regress` of the same revision passed all 666 of its
checks, every top-level row in both simulators among them.

## Measured results

Each figure was measured by the make target beside it, on the default build
unless the row says otherwise, on the revision in the last column. The rows
of `f7b86ff` were read from the logs of the two-core CI run of that
revision, whose RTL is the present RTL (`075be4d`). The changelog names
every revision and gives its other figures. The customer's targets are
given for comparison.

| Figure | Target | Measured | Make target | Revision |
|---|---|---|---|---|
| Decisions per cycle, 100,000 requests, random keys | 1 | 1.0000, no hold after warm-up, with sliding windows and with the three policy types mixed | `make test` (`throughput_random`, seeds 51 and 84) | `f7b86ff` |
| Decisions per cycle, 100,000 requests, one hot key | 1 | 1.0000, no hold after warm-up, with sliding windows and with the three policy types mixed | `make test` (`throughput_hot`, seeds 52 and 85) | `f7b86ff` |
| Decisions per cycle, distinct keys aimed at one bank, keys that return | at least 0.5 | 0.5044 and 0.5035 with 3,000 keys cycled over 20,000 requests on all three tiers, sliding windows, with the key tier's keys alone or every tier's keys in bank 0 (0.5037 and 0.5027 in the simulator, which draws other keys) | `make test` (`one_bank` with `+returning_keys=3000`, seeds 87 and 88, the latter with `+aim_all_tiers`) | `f7b86ff`, `8fd327f` (simulator) |
| Decisions per cycle, distinct keys aimed at one bank, new keys | at least 0.5 | 0.7438 with 20,000 new keys on the key tier alone, with sliding windows and with the three policy types mixed | `make test` (`one_bank`, seeds 53 and 86) | `f7b86ff` |
| Decisions per cycle, a third each of exact, wildcard and default keys, and one hot key on a wildcard entry | none, reported | 0.9998 in both, no hold | `make test` (`tcam_traffic`, seeds 404 and 415) | `f7b86ff` |
| Latency from acceptance to decision | fixed, at most 40 cycles | 40 cycles on every decision with an empty decision queue, for every policy type | `make test` (every top-level test) | `f7b86ff` |
| Decisions equal to the reference model | every request | every request of every top-level test, in both simulators | `make test`, `make regress` | `f7b86ff` |
| Estimate above the exact formula | never below, under 1/64 | never below, at most 0.0039 (top level, 4,416 estimates) and 0.0141 (counter path, 20,000 samples) | `make test` (`random` seed 41, `ldn_ctr_path`) | `f7b86ff` (top level), `7a4b8e4` (counter path) |
| Bucket calls against an exact token bucket and GCRA | token bucket equal to the exact form on every call, GCRA level within 2^-10 of a call of real arithmetic on both sides, a call of cost `B` at the reset time conforms | as specified on every bucket call, GCRA level within 0.00098 of a call of exact | `make test` (every bucket call of every top-level test), `make accuracy` | `f7b86ff` (`make test`), `0657f2f` (`make accuracy`) |
| Retry field of a denied request | allowed when presented again at its timestamp plus the field with nothing between, and before rounding no later than the first whole nanosecond at which the real-valued estimate is at most `limit - c - 1/32` | as specified on every denied decision of every top-level test (387,797 under Verilator, each replayed), and on 1,424,850 fields of Poisson, on-off and ramp traffic | `make test`, `make accuracy` | `f7b86ff` (`make test`), `ae698d1` (`make accuracy`) |
| Time gate hold after a gate beat | one sweeper pass | 4,120 cycles from the cycle after the gate beat, on every gate beat, and longer only where another hold follows it (the block disabled during the pass, a command waiting on it) | `make test` (`time_gate` and every `gate_*` test) | `f7b86ff` |
| Decisions per cycle, timestamps 1 us apart (faster than real time) | none, reported | 0.1953 over the 18,003 beats after the warm-up, which met 18 holds of 4,120 cycles (19 in all 20,000 beats) | `make test` (`gate_replay`) | `f7b86ff` |
| Record throughput in a denial storm, host accepting every beat | one W beat per cycle | 1.0000 in the default and one-tier builds | `make test` (`burst_storm`) | `f7b86ff` |
| Clock, full design, 65,536 entries | 575 MHz | met in the layout estimate at the high synthesis effort, 9 ps to spare | `make synth` | `075be4d` |
| Clock, full design, 8,192 entries | 575 MHz | met in the layout estimate at the default synthesis effort, 44 ps to spare | `make gate` (its synthesis step, which `make pnr-full` shares) | `075be4d` |
| Layout sign-off, unit by unit (counter bank at 8,192 entries), input driver, output load and composed minimum port budgets | no open net, no router violation, setup and hold met at WC and BC | all nine units pass, worst setup 104.3 ps (WC, `ldn_ctr_path`), worst hold 2.1 ps (BC, `ldn_policy` and `ldn_event`) | `make pnr` | `942ba1a` (six units), `12253cd` (`ldn_ingress`), `075be4d` (`ldn_stats`, `ldn_policy`) |
| Routed netlists equal to the RTL | every sign-off unit | all nine proved equivalent, each in the layout of the row above | `make pnr` | as above |
| Synthesized netlist, test `smoke` | passes, control outputs known from X | passes from zero and from X | `make gate` | `075be4d` |
| Layout of the whole design, 8,192 entries | every net routed, setup and hold met at WC and BC | missed. The last routed run, with the constraints before the present ones, missed setup at WC by 31.3 ps from the timestamp pins through the gate compare, with every net routed, no router violation, hold met at both corners (34.9 ps WC, 7.1 ps BC) and setup at BC (485.7 ps). A later run stopped at its global route with congestion, and none ran on the present RTL or constraints. The routed netlist is not proved equal to the RTL (the equivalence check gave no answer). | `make pnr-full` | `6ce936e` (routed), `98f56cc` (stopped) |
| Line and branch coverage of `rtl/` | 90% | 99.8% of lines (3,593 of 3,601), 100.0% of branches (926 of 926) | `make coverage` | `f7b86ff` |
| Cover points of the test plan | every point hit or waived with its reason | 125 of 126 hit, the other one waived with its reason | `make coverage` | `f7b86ff` |
| Formal proofs | every proof passes | all ten pass | `make formal` | `f7b86ff` |
| Mutant rows | each row killed or proved equivalent, at most two waived | 55 killed, 7 proved equivalent and 2 waived of 64 rows | `make mutants` | `f7b86ff` |
| Murphi models | no error | both pass | `make model` | `df3097b` |

Every sign-off unit has the same logic now as in its layout. The synthesis
and layout figures are detailed in `doc/implementation.rst`, and the tests,
coverage and mutants in `doc/verification.rst`.

## Known issues

`dv/known_issues.txt` holds the known failing tests and missed targets, one
a line with its reason. It lists one miss, the whole-design layout (`make
pnr-full`, 8,192 entries). Its last routed run met every check but setup at
WC, which it missed by 31.3 ps from the timestamp pins through the time gate
compare, and it has not been run on the present RTL or constraints. Every
sign-off unit meets timing in its own layout.
