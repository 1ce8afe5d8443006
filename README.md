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
  the input, current and thermal limits, four PI loops with clamping and
  one-sided tracking, min-select with a reason code, synchronized regulator
  alert, effective minimum from the committed floors.
- Allocator: water-fill by bisection within 128 cycles, hot domains held to
  their weighted share, floors always granted, grants dropped to the floors in
  the cycle the budget falls.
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
| `make ci` | `lint`, `test`, `elab`, `formal` and `mutants`, the test command of this repository |
| `make lint` | Verilator `-Wall` and slang on every shipped file list |
| `make test` | unit and top-level cocotb tests on Verilator |
| `make elab` | Yosys elaboration of the whole design with latch, loop and driver checks |
| `make mutants` | the 30 mutants of `dv/mutants/mutants.tsv`, each on a copy of the design |
| `make formal` | SymbiYosys proofs in `dv/formal/`, each task must report PASS |
| `make target3` | all six loop points of target 3 (`make test` runs the 5 % and 100 % points and the tenfold steps) |
| `make synth` | full-size synthesis on ASAP7 and timing at the slow and fast corners |

The tools (Verilator 5.052, Yosys with read_slang, slang, SymbiYosys and the
OpenROAD flow) must be on PATH. The Python packages are pinned in
`requirements.txt`. The test command is `make ci`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | one folder per unit with its `.f` list, `rtl/common` (packages, wrappers, assertion macros), `rtl/top`, `rtl/pmc_top.f` |
| `include/` | C register header |
| `dv/` | reference model (`dv/model`), shared test environment (`dv/tests/env`), top-level tests (`dv/tests`), unit benches (`dv/unit`), loop plants (`dv/loops`), proofs (`dv/formal`), mutant table (`dv/mutants`) |
| `doc/` | specification (`interface.rst` and `spec/`), design review table |
| `syn/` | flow configuration, constraints and timing script |
| `scripts/` | lint, elaboration, proof, mutant and synthesis drivers |

## Measured results

Every figure below names the make target that measured it. The targets are
the customer's, and a figure that misses one is in the known-issues list.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Target 1, droop latency | within 3 cycles | 2 cycles worst over 2,785 droops in random storms at the top level, and over 57,347 crossings at unit level | `make test` |
| Target 2, estimator accuracy | within 0.25 % of float64 | 0.0042 % worst over 117 published domain powers from 0.45 V to 1.2 V, including the smallest nonzero estimate (1,236 LSB at N = 65,536); 0.0002 % over 162 at the reset operating point over the whole temperature range | `make test` |
| Target 3, PL1 settling | within 1 % | worst -0.38 % over limits of 5, 10, 25, 50, 75 and 100 % of 500 W | `make target3` |
| Target 3, PL2 overshoot | at most 2 % | worst 1.05 % over the same points | `make target3` |
| Tenfold limit step | settles, correct arithmetic | 250 W to 25 W: -0.61 % and 1.08 % after settling; 25 W to 250 W: -0.21 % and 0.75 % | `make target3` |
| Synthesis, cells and area | | 482,334 cells, 69,417 um2 including the five RAM macros | `make synth` |
| Worst setup slack, slow corner | 0 or more at 2.5 ns | +561.0 ps | `make synth` |
| Worst setup slack, fast corner | 0 or more at 2.5 ns | +1,277.1 ps | `make synth` |
| Mutants | 30, every one killed or waived (at most two) | 28 killed, 2 waived as equivalent | `make mutants` |

The target 3 figures come from the limiter and allocator RTL in closed loop
with the testbench's activity plant and first-order thermal plant at N = 256
and T = 1, with time constants scaled to a PL2 window of 32 intervals and a PL1
window of 512. PL1 settling is judged from six PL1 windows after enable, and
PL2 overshoot from the first interval in which the short-window average is at
or below the limit after the limiter has engaged. The register settings are in
`dv/loops/test_target3.py`.

The synthesis figures are before placement. Only data pins are timed, the
synchronized reset tree is left to the layout, and there is no wire load.
A run of `make synth` takes about 45 minutes.

The proofs run by `make formal` are listed below.

| Proof | Property | Kind |
| --- | --- | --- |
| `dv/formal/tsn_trip` | the critical trip, once set, holds until reset | unbounded (k-induction) |
| `dv/formal/bud_grants` | published grants never sum above the published budget, and every grant is at or above its floor (two domains) | unbounded (k-induction) |
| `dv/formal/droop` | the raw-threshold compare equals the saturating compare; the registered raw thresholds track the offsets; skip ratio at least the emergency level two edges after a crossing, and never decreasing while a monitor is at or below emergency | exhaustive, unbounded, bounded to depth 40 |
| `dv/formal/seq_vsafe` | a rail's voltage never falls below the table minimum for the applied frequency (two domains, four entries) | unbounded (k-induction, depth 8) |

Each property also runs as a concurrent assertion in every simulation.

## Known issues

Each line is a missed figure, an untested or unbuilt part, or a weakness,
with its reason.

1. Target 3 is measured on the limiter and allocator RTL with the plants and
   the P-state selection rule in Python. The estimator, sequencer and regulator
   RTL are not in that loop, because a closed loop through the whole top level
   runs too slowly for the settling times.
2. The target 3 overshoot figure leaves out the first engagement after
   enable. The loops start open at the maximum budget, and in that first rise
   the short-window average overshoots by up to 688 % at the 5 % point and
   1.5 % at the 100 % point.
3. A sudden rise in activity under a held limit overshoots the short-window
   limit by more than 2 % (float runs of the same loops: 2.3 to 2.7 % for a
   9 % rise, about 6 % for 20 %, 28 to 30 % from half to full activity). The
   loops act on the averages only.
4. The droop proof is three jobs: an exhaustive compare lemma, an unbounded
   proof that the raw thresholds track the offsets, and a proof of the droop
   response bounded to depth 40. The step that joins them is an argument in
   the droop response section of the specification, not a solver run, because
   a direct proof of the pair stalled every engine at depth 3 to 5.
5. Mutants pwe-01 and cpm-03 are waived as equivalent (the reasons are in the
   table). Neither has an equivalence proof; an eqy run on cpm-03 was stopped
   after 600 s with 608 partitions equal and none different.
6. Mutant rows lim-03 and bud-01 fall on assertion code and are killed by the
   assertion firing, not by a model mismatch.
7. An alert before the first budget pass clamps the budget to the effective
   minimum, because the last budget resets to zero.
8. The background copy after a coefficient commit has the lowest priority on
   the coefficient RAM, so its done answer has no fixed bound under
   continuous table traffic. Eight clusters committed together answer after
   the next boundary at N = 256.
9. The table bus has no time-out. A unit that never answers would hold its
   APB access.
10. TLM_STALE is raised again at every boundary while a core stays silent.
11. Timing is known only before placement, and the layout (`make pnr`) is not
    set up. The design has 482,334 cells, far above the size that the flow
    routes here, so a layout must be run unit by unit or at reduced size.
12. Line, branch and cover-point coverage is not collected yet.
13. The thermal period is tested at the top level with H = 1 only, and a
    reset while a coefficient commit is in flight is not tested.
14. CI takes about 21 minutes on 8 cores (six of them in `make test`),
    against an aim of ten.
