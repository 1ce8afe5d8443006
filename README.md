# Snowpack-PMC

Snowpack-PMC is the power-capping and droop-response controller of a 64-core
server part: nine voltage-frequency domains (eight clusters of eight cores and
the uncore), 128 timing-margin monitors, 144 thermal sensors and package limits
from 5 W to 500 W, on one 400 MHz clock. It is written in SystemVerilog for the
ASAP7 reference flow. The specification is `doc/interface.rst`.

## Block diagram

```
                 APB4                        irq
                  |                           ^
            +-----v---------------------------+---------------------------+
            |               pmc_reg (registers, tables, commits)          |
            +--+---------+---------+---------+---------+---------+--------+
               |         |         |         |         |         |
telemetry  +---v---+ +---v---+ +---v---+ +---v---+ +---v---+
AXI-S ---->|pmc_evt|>|pmc_pwe|>|pmc_lim|>|pmc_bud|>|pmc_seq|---> regulator, dividers
           +-------+ +-+---^-+ +-^---^-+ +---^---+ +---+---+
          interval <---+   |     |   +- alert  |       v
          broadcast        |     |             |   +-------+
thermal    +-------+       |     |   hot set   |   |pmc_acc|
AXI-S ---->|pmc_tsn|-------+-----+-------------+   +-------+
           +---+---+ temperatures
               +--> critical trip
monitor    +-------+ flags +-------+
codes ---->|pmc_cpm|------>|pmc_drp|---> skip ratios, throttles
           +-------+       +-------+
```

## Features

- Droop path: 128 monitor codes captured every cycle, a signed calibration
  offset per monitor, warning and emergency thresholds per cluster, and the
  skip command two edges after a code crosses at its input flop. Hold timer,
  staircase release with a same-cycle block from the input flops, escalation
  saturating at 15, warning throttles per core and a fallback skip ratio for a
  cluster whose divider handshake failed. Minima per core and per cluster.
- Telemetry ingest: 64-bit AXI4-Stream, three-beat records tagged with the
  interval number, one beat per cycle, duplicate, late, gap, malformed and
  stale handling with counters.
- Power estimator: interval timer (N from 256 to 65,536) with broadcast,
  1,024 coefficients in one RAM macro with per-cluster banks, eight MAC lanes,
  per-interval V squared, VID and 1/V, bilinear leakage, uncore, 52-bit domain
  power and package power.
- Thermal sensing: 32-bit AXI4-Stream from 144 sensors, calibration to
  0.125 degC, eight-sample filter in a RAM macro with forwarding, domain
  maxima, slope prediction, hot set with hysteresis at the thermal period
  boundary, latched critical trip.
- Limiter: PL1 and PL2 averages with 64-bit accumulators that round toward
  the input, a forecast of the short-window average over the estimate's dead
  time, current and thermal limits, four PI loops with clamping, one-sided
  tracking and a bind rule for an open loop that reaches its limit, a hold of
  the current loop while a VID decrease it caused ramps, min-select with a
  reason code, synchronized regulator alert, effective minimum from the
  committed floors.
- Allocator: water-fill by bisection within 128 cycles, hot domains held to
  their weighted share, floors always granted. A tick pass publishes its
  budget and grants together, and only an alert pass drops every grant to its
  floor at once.
- Sequencer: 32-entry P-state tables per domain in three RAM macros, selection
  after every pass, voltage before frequency on raises and frequency before
  voltage on decreases, round-robin regulator arbiter with tags, tracked rail
  range, acknowledge, ready and divider timeouts, safe first transition after
  reset, commits as sequenced transitions with a failed state.
- Accounting: 64-bit energy per domain and eight residency counters with a
  one-cycle snapshot.
- Register block: APB4 with table wait states, lock covering configuration
  only, shadows and commits with pending, done, refused and failed status,
  write-one-to-clear interrupts, C header in `include/pmc_regs.h`.

## Use

| Command | What it does |
| --- | --- |
| `bash .ci/run` | installs the Python packages, checks the tools, then runs `make ci` |
| `make ci` | `lint`, `test` with coverage, `elab`, `formal`, `mutants` and the coverage report, the test command of this repository |
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | unit and top-level cocotb tests on Verilator (`COVERAGE=1` builds them with coverage) |
| `make coverage` | `make test` with coverage, then the report: line, branch and cover-point figures against 90 % |
| `make elab` | Yosys elaboration of the whole design with latch, loop and driver checks |
| `make formal` | SymbiYosys proofs in `dv/formal/`, each task must report PASS |
| `make mutants` | the 30 mutants of `dv/mutants/mutants.tsv`, each on a copy of the design |
| `make target3` | the full target 3 set, unit level and through `pmc_top` (`make test` runs a short set of each) |
| `make synth` | full-size synthesis of `pmc_top` on ASAP7 and timing at the slow and fast corners |
| `make pnr` | layout of each unit with the stock flow (`PNR_UNITS` picks units) and a report of its figures |
| `make gatesim` | the netlist tests in Icarus, on the netlist that `make synth` wrote |

The tools (Verilator 5.052, Yosys with read_slang, slang, SymbiYosys, Icarus
Verilog and the OpenROAD flow) must be on PATH. The Python packages are pinned
in `requirements.txt`. The test command is `make ci`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | one folder per unit with its `.f` list, `rtl/common` (packages, wrappers, assertion macros), `rtl/top`, `rtl/pmc_top.f` |
| `include/` | C register header |
| `dv/` | reference model (`dv/model`), shared test environment (`dv/tests/env`), top-level tests (`dv/tests`), unit benches (`dv/unit`), loop plants and the closed loop through `pmc_top` (`dv/loops`), netlist tests (`dv/gate`), proofs (`dv/formal`), mutant table (`dv/mutants`), coverage exclusions (`dv/coverage`) |
| `doc/` | specification (`interface.rst` and `spec/`, with the test plan), design review table |
| `syn/` | flow configuration, constraints, repair settings and report scripts |
| `scripts/` | lint, elaboration, proof, mutant, coverage, synthesis and layout drivers |

## Measured results

Every figure below names the make target that measured it. The targets are
the customer's, and a figure that misses one is in the known-issues list.

The following table gives the figures of the targets, the sign-off checks and
the CI run.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Target 1, droop latency | within 3 cycles | 2 cycles worst over 2,785 droops in random storms at the top level, and over 57,347 crossings at unit level | `make test` |
| Target 2, estimator accuracy | within 0.25 % of float64 | 0.0042 % worst over 117 published domain powers from 0.45 V to 1.2 V, including the smallest nonzero estimate (1,236 LSB at N = 65,536); 0.0002 % over 162 at the reset operating point over the whole temperature range | `make test` |
| Target 3 through `pmc_top`, PL1 settling | within 1 % | true power -0.55 % to -0.72 % at 5, 10, 25, 50 and 75 % of 500 W and over the tenfold steps; **-1.62 % at 100 %** (-0.59 % on the block's own estimate) | `make target3` |
| Target 3 through `pmc_top`, PL2 overshoot | at most 2 % | worst 1.96 % on the estimate (1.66 % true) at 5 %, from enable, bursts from idle and half-to-full steps included | `make target3` |
| Target 3 at unit level, PL1 settling | within 1 % | -0.17 % to -0.21 % at the six points | `make target3` |
| Target 3 at unit level, PL2 overshoot | at most 2 % | worst 1.74 % (burst from idle at 10 %), from enable, bursts and activity steps included | `make target3` |
| Tenfold limit step | settles, correct arithmetic | through `pmc_top`, 250 W to 25 W and back: PL1 -0.49 % (true -0.55 %), PL2 0.11 %; unit level: -0.02 % and 0.01 % down, -0.18 % and 0.01 % up | `make target3` |
| Line coverage | 90 % | 99.96 % (2,524 of 2,525 lines of RTL, 12 exclusions with reasons in `dv/coverage/exclusions.txt`) | `make coverage` |
| Branch coverage | 90 % | 99.60 % (755 of 758 branch arms) | `make coverage` |
| Cover points of the test plan | every bin hit or listed | 74 of 74 bins hit, none listed as unreachable | `make coverage` |
| Mutants | 30, every one killed or waived (at most two) | 28 killed, 2 waived as equivalent | `make mutants` |
| Synthesis of `pmc_top`, cells and area | | 495,494 cells, 71,035.7 um2 including the five RAM macros | `make synth` |
| Worst setup slack, slow corner | 0 or more at 2.5 ns | **-80.4 ps** (telemetry FIFO read pointer through the coefficient RAM arbiter to the macro's write enable) | `make synth` |
| Worst setup slack, fast corner | 0 or more at 2.5 ns | +1,303.2 ps | `make synth` |
| Layout of `pmc_drp` (full size) | every net routed, no DRC, no negative slack | 4,951 cells, 577.0 um2, 50.5 % utilization, 0 DRC, 0 unrouted; setup +1,071.8 ps and hold +21.9 ps (WC), setup +1,534.3 ps and hold +1.0 ps (BC) | `make pnr` |
| Layout of `pmc_cpm` (two clusters) | every net routed, no DRC, no negative slack | 15,750 cells, 1,957.8 um2, 47.6 % utilization, 0 DRC, 0 unrouted; setup +988.9 ps and hold +53.8 ps (WC), setup +1,490.4 ps and **hold -1.2 ps** (BC) | `make pnr` |
| Netlist from unknown state | every control output known after reset | every control output known, and at its reset value, in each of 8 reset cycles and in each of the 600 cycles after release, with the reset test run first from the unknown state (488 s of simulation) | `make gatesim` |
| Netlist functional tests | pass | not completed: Icarus runs the netlist at about 1.2 cycles per second, and the telemetry, budget and P-state tests need several thousand cycles each | `make gatesim` |
| CI time, eight cores | about 30 minutes | 28 min 1 s for `.ci/run` on a clean clone (394 tests), while layouts and a netlist simulation shared the machine | `bash .ci/run` |
| CI time, two cores | well inside 120 minutes | not measured (see known issues) | `bash .ci/run` |

The target 3 runs through `pmc_top` close the loop around every unit: an
activity plant in SystemVerilog turns each core's activity, applied divider,
skip ratio and throttle into the event counts of each interval's telemetry
record, a first-order thermal plant turns domain power into sensor records,
and regulator and clock generator models answer the sequencer. The estimator
is programmed with the plant's own coefficients, so the estimate differs from
the plant's true power only where an interval with a rail move is charged at
its highest VID and where the filtered sensor temperature used for leakage
lags the plant's. They run at N = 256 and T = 1 with a PL2 window of 1,024
intervals, a PL1 window of 4,096 and the limiter's reset loop settings, with
interval-to-interval activity noise, the rise after enable, a burst from idle,
and half-to-full and full-to-half steps at every point. PL1 is judged over
4,096 intervals after five PL1 windows, and PL2 over the whole run from
enable. The register settings and plant parameters are in
`dv/loops/top/loop_top_plant.py`. `make test` runs one short point of this set
and a short unit-level set.

The target 3 figures above were measured at commit 37b6ffc, the synthesis
figures at commit 054096b (before the last limiter change; the limiter alone
at commit a230f43 synthesizes to 75,789 cells with +488.3 ps at the slow
corner and +1,350.1 ps at the fast corner), the layout of `pmc_drp` at commit
005f454 and of `pmc_cpm` at commit 415af5a (the droop units gained size
parameters in between, with the same logic at the chip's size), and the
netlist tests on the netlist of commit 054096b. Synthesis figures are before
placement, with data pins timed only and no wire load.

The proofs run by `make formal` are listed below. Each property also runs as a
concurrent assertion in every simulation.

| Proof | Property | Kind |
| --- | --- | --- |
| `dv/formal/tsn_trip` | the critical trip, once set, holds until reset | unbounded (k-induction) |
| `dv/formal/bud_grants` | published grants never sum above the published budget, every grant is at or above its floor, only an alert pass drops the grants, and an alert pass starts from the lower of the budget in force and the alert budget (two domains) | unbounded (k-induction, depth 8) |
| `dv/formal/droop` `path` | one cluster with two monitors through `pmc_cpm` and `pmc_drp`: the skip ratio is at least the emergency level two edges after a crossing at the input flop, and never decreases while a monitor is at or below emergency | unbounded (abc pdr) |
| `dv/formal/droop` `compare`, `monitors`, `response` | at full size: the raw-threshold compare equals the saturating compare, the registered raw thresholds track the offsets, and the droop response | exhaustive, unbounded, bounded to depth 40 |
| `dv/formal/seq_vsafe` | a rail's voltage never falls below the table minimum for the applied frequency, and the P-state table bus answers within 2(Entries + 3) + 4 cycles (two domains, four entries) | unbounded (k-induction, depth 8) |

The layout runs the stock flow unit by unit from `syn/config.mk` and
`syn/constraint.sdc`. Units above about 40,000 cells are laid out at reduced
size: `pmc_cpm` with two clusters and `pmc_seq` with two domains. The register
block's die is sized by its 7,317 pins. Hold repair may buffer up to all
cells (`syn/pnr_repair.tcl`), because a unit's inputs reach its flops through
little logic. Only `pmc_drp` and `pmc_cpm` completed here, as the known
issues say.

## Known issues

Each line is a missed figure, an untested or unbuilt part, or a weakness,
with its reason.

1. Target 3 through `pmc_top` misses at 100 % of 500 W: the true long-window
   power settles 1.62 % below the limit, while the block's own estimate is
   0.59 % below. The estimate runs 0.79 % above the true power there, because
   the loops move the budget on most ticks and an interval with a rail move is
   charged at its highest VID, as the estimator section specifies. The other
   five points and the tenfold steps meet the target. Two attempts were made.
2. A burst from idle one PL1 window after enable at the 5 % point overshoots
   PL2 by 2.38 % at unit level (1.72 % for the bursts of the measured set).
   The PL2 proportional term acts on the average, not the forecast, to avoid a
   limit cycle, which slows the response of a loop that already regulates.
3. With the reset PL1 gain (256 W/W), a held PL1 limit of 30 W moves the
   cluster P-states between entry 0 and entry 17 every few ticks, and with
   uniform random +-20 % interval noise the budget swings 86 to 115 W at a
   dead time of one interval and 68 to 132 W at four on a 100 W limit (float
   model only). The allocation test that counts regulator requests runs with
   the PL1 proportional gain at zero.
4. The current loop's hold covers VID decreases only. During a raise the
   estimated current is high, because power is charged at the new VID and
   1/V at the old one.
5. The full-size synthesis misses timing at the slow corner by 80.4 ps on
   the path from the telemetry FIFO's read pointer through the coefficient
   RAM arbiter to the macro's write enable. It is not fixed in the RTL yet.
   The last limiter change was synthesized alone, not in the full design.
6. The layout (`make pnr`) completed for `pmc_drp` and for `pmc_cpm` at two
   clusters, and `pmc_cpm` misses hold at the fast corner by 1.2 ps (the
   `pmc_drp` margin there is +1.0 ps). Hold is repaired with no margin, so a
   hold margin in the repair settings is the likely fix, not yet run.
   `pmc_acc` and `pmc_reg` were stopped in detailed routing, before they
   finished, to leave time and memory for the final checks, the route of `pmc_bud` was killed for lack of
   memory at 7.8 GB while other jobs shared the machine, and `pmc_evt` and
   `pmc_seq` (two domains) did not finish. `pmc_lim` (60,666 cells), `pmc_tsn`
   (70,419) and `pmc_pwe` (133,454) are above the size the flow routes here
   and have no size parameters yet. Release 1.0 waits for these runs.
7. The netlist tests of `make gatesim` other than the reset test did not
   complete. Icarus simulates the 495,494-cell netlist at about 1.2 cycles
   per second, so the telemetry, budget, P-state and droop tests would take
   hours. They pass on the RTL. The reset test ran on the netlist of commit
   054096b.
8. CI was not timed on two cores. A run pinned to two cores was stopped after
   40 minutes with 11 of 384 tests done while other jobs loaded the machine.
   From the CPU time of the eight-core runs, a dedicated two-core machine
   needs an estimated 60 to 80 minutes.
9. The droop proof of the whole path runs at one cluster with two monitors.
   The step from that size to eight clusters relies on the logic being
   replicated per cluster and is not proved. The full-size jobs are kept.
10. Mutants pwe-01 and cpm-03 are waived as equivalent (the reasons are in the
    table). Neither has an equivalence proof. Mutant rows lim-03 and bud-01
    fall on assertion code and are killed by the assertion firing.
11. Coverage misses `rtl/seq/pmc_seq_domain.sv` lines 234 (the timeout timer
    at 0xFFFF) and 371, and one branch each in `pmc_lim_pi.sv` and
    `pmc_reg_cfg.sv`. The coverage exclusions are keyed by line number, so an
    RTL edit must move them, and the report fails only on an exclusion that
    matches nothing.
12. The saturating counters are tested by preloading their flops to just
    below the maximum through the simulator, because 2^32 events cannot be
    simulated. A clear in the exact cycle an event crosses the maximum is not
    tested.
13. The estimator section gives no bound for coefficient copies when commits
    at different boundaries overlap. The estimator test uses a looser bound
    for that case.
14. The limiter section says both that the current loop's hold condition
    comes from the last tick pass and that alert passes leave it unchanged,
    so it is open whether a tick pass turned into an alert pass by a
    coinciding alert updates it. The model updates it.
15. The estimator section and the P-state table bus state read bounds that the
    unit benches do not reach (a coefficient read waited at most 5 of its 8
    cycles).
