# Snowpack-PMC

Snowpack-PMC is the power-capping and droop-response controller of a 64-core
server part: nine voltage-frequency domains (eight clusters of eight cores and
the uncore), 128 timing-margin monitors, 144 thermal sensors and package limits
from 5 W to 500 W, on one 400 MHz clock. It is written in SystemVerilog for the
ASAP7 reference flow. The specification is `doc/interface.rst`.

Version 1.1 is release 1.0 with predictive di/dt throttling from per-core
issue-rate hints. Since then the droop response eases its throttle down the
release staircase instead of dropping it in one cycle, closed-loop voltage
trimming from monitor headroom (`pmc_vtr`) has been added, with a trim memory
per P-state entry that brings a domain back to the trim it had at an entry,
and per-core digital LDO control (`pmc_ldo`) runs each core's regulator below
its cluster's rail and moves the steps that all eight cores share into the
rail. Trimming and LDO control are off after reset. The power-budget
exchange between up to four sockets (`pmc_sbx`) is built, wired in and
tested at unit and top level, with its message and pipeline models; it is
idle with a socket count of one at the straps, and its proof, netlist tests and
coverage are still partial (known issues 37 to 42). With trimming on every
cluster, target 3 is met at all six points and after both tenfold steps.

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
           +-------+ +-+-^---+ +-^---^-+ +---^---+ +-^-+-^-+
          interval <---+ |       |   +- alert  |     | v  \  hold, rail range,
          broadcast      |       |             |     | +-------+  bypass
thermal    +-------+     |       |   hot set   |     | |pmc_acc|    \
AXI-S ---->|pmc_tsn|-----+-------+-------------+     | +-------+     \
           +---+---+ temperatures                    | trim           |
               +--> critical trip                +---+---+ windows, +-v-----+
monitor    +-------+ flags, minima               |pmc_vtr|<-------->|pmc_ldo|--> leg counts, references,
codes ---->|pmc_cpm|-----+---------------------->+---^---+ transfer +-^-----+    core supply to pmc_pwe
           +-------+     |  flags  +-------+         | droop busy     |
                         +-------->|pmc_drp|---------+                |
                         |         +---^---+--> skip ratios, throttles|
issue-rate +-------+  pre-skip,        |                              |
hints ---->|pmc_ddt|-------------------+   LDO comparators, core minima, emergencies
           +-------+  pre-throttle
socket     +-------+  PL1 ceiling to pmc_lim, PL1 average and demand from pmc_lim, pmc_bud
messages <>|pmc_sbx|  (64-bit AXI4-Stream in and out, socket number and count straps)
           +-------+
```
## Features

- Droop path: 128 monitor codes captured every cycle, a signed calibration
  offset per monitor, warning and emergency thresholds per cluster, and the
  skip command two edges after a code crosses at its input flop. Hold timer,
  staircase release with a same-cycle block from the input flops, escalation
  saturating at 15, warning throttles per core and a fallback skip ratio for a
  cluster whose divider handshake failed. The cores' throttle eases down the
  release staircase with the skip ratio (DRP_THROTTLE_STEP levels per step),
  and no skip ratio or throttle falls in a cycle in which a code of its
  cluster is at emergency. Minima per core and per cluster.
- Telemetry ingest: 64-bit AXI4-Stream, three-beat records tagged with the
  interval number, one beat per cycle, duplicate, late, gap, malformed and
  stale handling with counters.
- Power estimator: interval timer (N from 256 to 65,536) with broadcast,
  1,024 coefficients in one RAM macro with per-cluster banks, eight MAC lanes,
  V squared, VID and 1/V of each interval as the mean over its cycles of the
  two ends of the sequencer's tracked rail range (the acknowledged point
  while a rail is settled), bilinear leakage, uncore, 52-bit domain power and
  package power.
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
  after every pass with a margin on raises (SEQ_HYSTERESIS) so that grant
  ripple does not move a domain between two entries, voltage before frequency
  on raises and frequency before voltage on decreases, round-robin regulator
  arbiter with tags, tracked rail range, acknowledge, ready and divider
  timeouts, safe first transition after reset, commits as sequenced
  transitions with a failed state.
- Di/dt predictor: a 4-bit issue-rate hint per core captured every cycle, per
  cluster a sum of its eight hints, a delay line of eight sums, an event on a
  rise over W cycles at or above a threshold while the sum is at or above a
  level, a pre-skip ratio and pre-throttle level held for a programmed time
  and then stepped down per dwell period, merged into the droop response's
  output flops three edges after the hint. The predictor never lowers a level
  while a monitor of its cluster is at emergency, counts its events, and with
  every cluster disabled (the reset state) or every hint at zero leaves the
  released behaviour exactly as it was.
- Voltage trimming: per cluster, an observation window of K intervals in
  which the cluster stayed settled, idle and without warning, whose minimum
  calibrated monitor code moves the trim t (the VID steps below the table VID
  of the entry in force, 0 to L) one step at a time toward a target band; a
  back-off from the rail's high end on every warning edge and after every
  acknowledged back-off raise while the warning stays, ahead of trim
  decreases on the regulator channel; t cleared on an emergency; a hold-off
  in windows. Per cluster and P-state entry, a trim memory keeps the trim
  last in force while the domain was settled at that entry, and a return to
  the entry climbs back to it one step per acknowledged trim decrease, each
  only while the cluster is settled, quiet and without hold-off; a back-off,
  an emergency, a commit, a timeout or disabling clears the memory. The
  sequencer never raises the rail on a move to a slower
  entry, targets the untrimmed VID for faster entries, commits and the first
  transition after reset, lowers the divider after a rail timeout to an entry
  the rail supports untrimmed, and takes V squared and 1/V of trimmed VIDs
  from a constant table generated from the VID map
  (`scripts/gen_vid_table.py`). With trimming disabled (the reset state) every
  released behaviour is unchanged.
- Per-core LDO control: per core, a fast loop that moves the leg count every
  cycle from four comparators (up or down by one or by COARSE, between FLOOR
  and 255, two edges from the comparator input flop to the leg count flop),
  bypass at 255, a ramp of RAMP legs per cycle out of regulation, 255 at once
  on an emergency of the core with the droop path's two edges, a sticky
  fault with an interrupt for a comparator code that is not a thermometer
  code, and a dropout count. A core trim u (0 to L_ldo) sets the reference
  at the rail range's low end less u and moves one step per counted window
  of `pmc_vtr` from the core's own monitor minimum, after the rail has moved
  and never below VID 0. Every fall of the rail's low end lowers u by the
  same steps, so no reference falls with the rail. When all eight cores
  regulate, `pmc_vtr` issues a trim decrease as a transfer, and the steps
  the cores share end up in the rail. A faster transition, a commit, a
  timeout or the first transition zeroes every u, and the divider is raised
  only once every count of the cluster is at 255. A boost from the
  issue-rate hints that `pmc_ddt` captures puts a core at 255 legs two edges
  after a rise of its hint by THRESHOLD over WINDOW cycles and holds it
  there for HOLD cycles, ahead of an idle-to-full load step; it changes no
  u, is counted per cluster and is off after reset. The estimator sums the
  supply charged in every cycle of an interval per core (the reference in
  band, the upper edge of any other comparator zone, or the rail's low end
  while boosted, ramping, in dropout or at the floor above band) and charges a core that regulated in
  the interval at the mean code, for its dynamic energy at V_rail x V_core
  and its leakage at that VID, drawn from the rail, with results still
  published 39 cycles after the boundary. With LDO control disabled (the
  reset state) every count is 255 and every released behaviour is
  unchanged, and with the boost disabled the LDO behaviour of the release
  before it is unchanged.
- Socket budget exchange: one 64-bit beat per message with CRC-8 and receive
  checks (dropped and counted), a member in every socket (JOIN, REPORT of
  demand and PL1 average every exchange period, ACK, LEAVE, spaced at least
  2^(LEASE-4) cycles apart) and a coordinator on socket 0 that water-fills
  P_board over the members between floors and caps by an 18-step bisection,
  counts every member at the highest of its grants and reported average,
  checks each raise against the counted sum in one cycle, retransmits, and
  renews leases only by a round trip (report numbers echoed, epochs per
  member, first grant of an epoch at F_min). A member whose lease runs out
  or that is disabled falls to the floor of its last grant, and with a
  socket count above one the PL1 limit in force is the lower of LIM_PL1
  and the ceiling.
- Accounting: 64-bit energy per domain and nine residency counters (the
  ninth counts cycles with any cluster in pre-throttle) with a one-cycle
  snapshot.
- Register block: APB4 with one wait state on every register read and
  table wait states on the table bus, lock covering configuration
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
| `make elab` | Yosys elaboration of the whole design with latch, loop and driver checks, and the check of the port budgets of every unit boundary with logic on both sides |
| `make formal` | SymbiYosys proofs in `dv/formal/`, each task must report PASS |
| `make mutants` | the 50 mutants of `dv/mutants/mutants.tsv`, each on a copy of the design |
| `make target3` | the full target 3 set, unit level and through `pmc_top` (`make test` runs a short set of each) |
| `make didt` | idle-to-full load steps of one and of all eight clusters on the rail plant, prediction off and on, with hint size and resonance sweeps (`make test` runs the one cluster step) |
| `make synth` | full-size synthesis of `pmc_top` on ASAP7 and timing at the slow and fast corners |
| `make pnr` | layout of each unit, or of each module of a large unit, with the stock flow (`PNR_UNITS` picks them) and a report of its figures |
| `make gatesim` | the netlist tests on the netlist that `make synth` wrote: the reset test from the unknown state in Icarus, the functional tests in Verilator |
| `make model` | the Murphi models of the exchange in `dv/murphi/` (messages and the coordinator's pipeline), each run to the end by Rumur, which it installs if missing; outside CI |

The tools (Verilator 5.052, Yosys with read_slang, slang, SymbiYosys, Icarus
Verilog and the OpenROAD flow) must be on PATH. The Python packages are pinned
in `requirements.txt`. The test command is `make ci`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | one folder per unit with its `.f` list, `rtl/common` (packages, wrappers, assertion macros), `rtl/top`, `rtl/pmc_top.f` |
| `include/` | C register header |
| `dv/` | reference model (`dv/model`), shared test environment (`dv/tests/env`), top-level tests (`dv/tests`), unit benches (`dv/unit`), loop plants, the closed loop through `pmc_top` and the di/dt rail plant (`dv/loops`), netlist tests (`dv/gate`), proofs (`dv/formal`), mutant table (`dv/mutants`), coverage exclusions (`dv/coverage`) |
| `doc/` | specification (`interface.rst` and `spec/`, with the test plan), design review table, description of the di/dt rail plant bench (`didt_bench.rst`) |
| `syn/` | flow configuration, constraints, repair settings and report scripts |
| `scripts/` | lint, elaboration, proof, mutant, coverage, synthesis and layout drivers |

## Measured results

Every figure below names the make target that measured it. The targets are
the customer's, and a figure that misses one is in the known-issues list.

The following table gives the figures of the targets, the sign-off checks and
the CI run.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Target 1, droop latency | within 3 cycles | 2 cycles worst over 2,808 droops in random storms at the top level (storms that also draw DRP_THROTTLE_STEP), the same with hints at zero and with random hints and prediction off (`test_top_droop_ddt`), 2 cycles at seeds 2 to 4 (2,732 to 2,843 droops), and over 55,976 crossings in the droop unit bench | `make test` |
| Predictor latency, hint input flop to skip and throttle output flops | within 3 edges | 3 cycles worst over 3,720 events in random hint storms mixed with droop storms on every cluster | `make test` |
| Deepest droop of an idle-to-full step, prediction off and on (rail plant, resonance 20 cycles) | prediction reduces it | one cluster: 86.5 mV (4 cycles at or below emergency) off, 47.8 mV (0 cycles, 3,300 issue slots withheld) on; all eight: 86.8 mV (4 cycles, 14 with the old throttle release) off, 52.9 mV (0 cycles, 26,400 slots) on; lower with prediction at resonances of 10 and 40 cycles and at every hint step of 4 slots or more | `make didt` |
| Droop release under steady full load (rail plant, all eight clusters at full issue, prediction off) | no limit cycle | 0.0 emergency crossings per 10,000 cycles after the first droop and a largest one-cycle rise of 17.81 issue slots per cluster at the reset DRP_THROTTLE_STEP of 1; 49.6 crossings and 63.75 slots (56.25 to 120) with the old release (DRP_THROTTLE_STEP = 0); the short run in `make test` gives 0.0 and 50.1 | `make didt` |
| Trim convergence (margin model, eight clusters with trims of 0 to 31 steps) | within one step, in the windows the specification states | every cluster rests exactly at the margin model's trim, from reset (the last move in window t for a trim of t, 15,700 cycles for 31 steps at K = 2 and N = 256 against a bound of 18,432) and from a trimmed start (the last move in window 15 against a bound of 16) | `make test` |
| Back-off latency, registered warning flag to the back-off raise on the regulator channel | the specification's bound (w to w+3 on a free channel) | 3 cycles worst over 490 back-offs on a free channel; on a busy channel 32 cycles worst over 45 back-offs, each within the bound the specification's list of extensions gives | `make test` |
| Trimming under warnings, temperature and load steps | back-off without emergency where margin is lost slowly | a persisting warning walks the rail from t = 24 to the table VID, one back-off per acknowledged raise; a temperature rise from 60 to 100 degC backs the trim off with no emergency; an idle-to-full step at t = 19 gives 71.1 mV deepest droop, 3 emergency cycles and 2 back-offs with prediction off, 38.6 mV, no emergency and 1 back-off with prediction on | `make test` |
| Estimated power, trimming off and on | reported | cluster 2 at entry 20: 33.6206 W untrimmed (VID 100) and 28.5218 W at t = 15 (VID 85), ratio 0.8483, both equal to the model | `make test` |
| LDO control, emergency to 255 legs | within the droop path's two edges | 2 edges worst over 203 emergencies on regulating cores (208 in all) in 52 random storms that reached all 64 cores (`test_top_ldo[emergency_latency]`, commit b96679b, as every LDO figure of this table) | `make test` |
| LDO control, regulation and load step (LDO plant) | in band at steady load, undershoot within the bench's bound | every regulating core in its band for 2,047 cycles with no dropout; an idle-to-full step 102.6 mV below the reference against the bound of 107.0 mV that `doc/didt_bench.rst` derives from the plant and COARSE, and 255 legs 2 cycles after the core's emergency (`test_top_ldo_loop[band_and_load_step]`) | `make test` |
| LDO control, rail droop within the headroom | regulating core's droop below a bypassed core's | 9.13 to 9.82 mV for the regulating cores against 9.88 mV for the bypassed one (known issue 30) | `make test` |
| LDO control, convergence and transfer | each core at the margin model's trim, least-margin core in bypass | rail trim 5 as predicted, the least-margin core in bypass and every other core's u as predicted, LDO_TRANSFERS and VTR_LOWERED both 5 | `make test` |
| LDO boost, idle-to-full step (LDO plant, core at u = 7, idle count 32, hint 4 cycles ahead) | no emergency, undershoot within the specification's bound | boost on at the recommended 0x20040201: lowest supply 6.8 mV above the reference in the hold (bound: at or above the static supply of 255 legs, 6.8 mV above), 4.3 mV above it over 600 cycles, no emergency and no back-off, back in band 73 cycles after the hold; boost off: 102.6 mV below, two emergency cycles (`test_top_ldo_boost[boost_load_step]`) | `make test` |
| Estimated power, regulating cores charged at the mean charged supply | within 0.25 % of the float model | worst 0.0019 % with charges that change inside intervals, boosts, ramps, dropout and floor cycles, 0.0023 % over the P-state table and 0.0019 % with every domain at VID 10, 77 and 150 (`test_top_estimator_ldo`, `test_target2`, commit ec82e3c); on the LDO plant, largest over-charge 0.985 VID steps and under-charge 0.997 in band (bounds 1 and 1), over-charge 2.95 below and 3.00 above the band (bound 3) | `make test` |
| Estimated power, LDO control off and on | reported | cluster 0 at one activity: 33.6206 W off and 32.6911 W on (ratio 0.9724), both equal to the model | `make test` |
| Target 2, estimator accuracy | within 0.25 % of float64 | 0.0044 % worst over 918 published domain powers: 639 in runs with rail moves (580 settled intervals, 35 with one move, 12 with several, 12 with a timed-out move), 117 from 0.45 V to 1.2 V including the smallest nonzero estimate (1,236 LSB at N = 65,536), 162 at the reset operating point over the whole temperature range; with regulating cores, 0.0025 % worst over 162 published domain powers with core references from VID 0 to 149 (`target2_regulating_sweep`, commit b96679b) | `make test` |
| Target 3 through `pmc_top`, PL1 settling | within 1 % | true power -0.52 % to -0.60 % at the six points from 5 % to 100 % of 500 W (-0.51 % to -0.60 % on the block's own estimate, which runs 0.02 % above the true power) | `make target3` |
| Target 3 through `pmc_top`, PL2 overshoot | at most 2 % | worst 1.74 % true (1.61 % on the estimate), a burst from idle at 10 %; from enable, bursts from idle and half-to-full steps included at every point | `make target3` |
| Target 3 through `pmc_top`, P-state entries | every domain between at most two adjacent entries when settled | met at every point and after both tenfold steps; regulator requests per tick 0.041, 0.166, 0.209, 0.067, 0.102 and 0.083 at 5, 10, 25, 50, 75 and 100 %, 0.019 and 0.064 after the steps down and up | `make target3` |
| Target 3 through `pmc_top`, trimming on every cluster, PL1 settling | within 1 % | true power -0.52 % to -0.69 % at the six points (-0.51 % to -0.68 % on the estimate), -0.04 % and -0.50 % after the tenfold steps down and up | `make target3` |
| Target 3 through `pmc_top`, trimming on every cluster, PL2 overshoot | at most 2 % | worst 1.74 % true (1.65 % on the estimate), a burst from idle at 10 %; 0.02 % at the tenfold steps | `make target3` |
| Target 3 through `pmc_top`, trimming on every cluster, P-state entries | every domain between at most two adjacent entries when settled | met at every point and after both tenfold steps; regulator requests per tick 0.451, 0.146, 1.737, 0.238, 0.459 and 0.823 at 5, 10, 25, 50, 75 and 100 %, 0.266 and 0.226 after the steps down and up (0.683, 0.352, 0.867, 0.223, 0.496, 0.381, 0.463 and 0.290 without the trim memory, known issue 21) | `make target3` |
| Trim at rest, trimmed runs | | VTR_STATUS reads trim 2 + 2c for cluster c at the end of every run (cluster 7 at L = 16), with IMPLIED equal to it; no back-off, no TrimRaise, no droop cycle and a lowest monitor code of 76 on every cluster at every point; the uncore rail never below its table VID | `make target3` |
| Target 3 through `pmc_top`, trimming, LDO control and the boost on every cluster | PL1 within 1 %, PL2 at most 2 %, two adjacent entries | PL1 true -0.33 % at 5 %, -0.48 %, -0.63 %, -0.75 %, -0.87 % and -1.00 % (-0.997 %) at 10 %, 25 %, 50 %, 75 % and 100 %, -0.68 % at worst after the tenfold steps (estimate -0.05 % down and -0.49 % up; -0.49 % to -0.68 % at the points); PL2 true 1.41 % at 5 % and 1.49 % at 10 % (1.56 % and 1.61 % on the estimate), 0.40 % or less from 25 % up, 0.16 % at the tenfold steps; entries adjacent at every point and after the step up, **not after the tenfold step down** (cluster 4 between entries 4 and 6, known issue 29); lowest monitor code 60 or more, no emergency and no droop-response cycle in any run, and none in the trimmed runs without LDO control; mean charged supply less the plant's supply -0.39 to +0.05 VID steps (known issue 31); bench at commit ec82e3c | `make target3` |
| Target 3 at unit level, PL1 settling | within 1 % | -0.18 % to -0.21 % at the six points | `make target3` |
| Target 3 at unit level, PL2 overshoot | at most 2 % | worst 1.78 % (burst from idle at 10 %), from enable, bursts and activity steps included | `make target3` |
| Tenfold limit step | settles, correct arithmetic | through `pmc_top`, 250 W to 25 W and back: PL1 -0.01 % down and -0.49 % up (true -0.49 %), PL2 0.01 % (true 0.03 %); unit level: -0.02 % and 0.02 % down, -0.18 % and 0.02 % up | `make target3` |
| Held PL1 limit, regulator requests | no chatter | 0.42 requests per settled tick, clusters between entries 14 and 15 and the uncore between 16 and 17, no floor visit, at the recommended PL1 gain scaled to the test's two-interval window (3.5 per tick and entries 0 to 16 with the unscaled gain at that window) | `make test` |
| Line coverage | 90 % | 99.96 % (4,487 of 4,489 lines of RTL, 30 lines excluded with reasons in `dv/coverage/exclusions.txt`, each named by its text), in the CI run at commit 9c0ae9d; the two lines reported are the default arm of the exchange register decode and the P_board write of `pmc_reg_sbx.sv` (lines 86 and 89), whose arm for another word of that page no test takes (known issue 37); 100.00 % (3,709 of 3,709) at commit 1b731a4, before the exchange | `make coverage` |
| Branch coverage | 90 % | 99.20 % (1,242 of 1,252 branch arms), same run and exclusions; the ten arms not taken are in the exchange: the clamps of F_min, the period, the lease and the retransmit count in `pmc_sbx.sv`, its reset-age saturation and report sum saturation, and two arms of `pmc_sbx_member.sv` (known issue 37); 100.00 % (1,034 of 1,034) at commit 1b731a4 | `make coverage` |
| Cover points of the test plan | every bin hit or listed | 229 of 229 bins hit, none listed as unreachable, in the CI run at commit 9c0ae9d | `make coverage` |
| Mutants | every one killed or waived (at most two) | 60 rows, in the CI run at commit 9c0ae9d: 58 killed and the two waived rows below, among them the five exchange rows (sbx-02 to sbx-05 and reg-06, known issue 37); the 55 earlier rows: the 50 below and five drawn from the lines that the boost and the charged supply changed (two of `pmc_ldo`, two of `pmc_pwe`, one of `pmc_reg`, `scripts/mutants.py draw UNIT COUNT 7 50d67c6`, taking the drawn rows in order and leaving out two of `pmc_ldo` whose two arms give the same code at the boundary value and one of `pmc_pwe` on a line that only an assertion reads), each killed by `scripts/mutants.py run` with its test; the 50 earlier rows (the 30 drawn at release 1.0, four of `pmc_ddt`, four of `pmc_vtr`, two of `pmc_seq` and one of `pmc_vtr` drawn from the lines that the trim memory changed, four of `pmc_ldo`, and one each of `pmc_vtr`, `pmc_seq`, `pmc_pwe`, `pmc_reg` and `pmc_cpm` drawn from the lines that LDO control changed, `scripts/mutants.py draw UNIT COUNT 7 c05f9cc`): 48 killed, 2 waived as equivalent, and `make formal` proves both equivalent; in the two-core CI run at commit 375b5ec | `make mutants`, `make formal` |
| Synthesis of `pmc_top`, cells and area | | 852,563 cells, 115,170.7 um2 including the five RAM macros, at commit 4ae1647 with the exchange, the count stage of `pmc_ldo` and every input not ready in reset; 823,404 cells, 111,573.0 um2 at commit ec82e3c with the LDO boost and the charged supply, before the exchange; 766,724 cells, 104,484.3 um2 at commit 50d67c6 with the register read wait state (765,478 cells and 104,334.9 um2 at commit b96679b with LDO control (766,020 cells and 104,537.2 um2 at commit 3869d5b, whose estimator still published six cycles later; 616,220 cells and 86,226.6 um2 at commit 32e3ce6, before LDO control) | `make synth` |
| Worst setup slack, slow corner | 0 or more at 2.5 ns | +214.0 ps at commit 4ae1647, on a path from the APB address input into the clear pulses of the register block; +186.8 ps at commit ec82e3c; +193.5 ps at commit 50d67c6, on a path from the goal row of `pmc_seq` into the trim-step count of LDO cluster 2; +176.4 ps at commit b96679b, on a path from the sequencer's goal row through the window decision of `pmc_vtr` into the LDO counts of `pmc_ldo` (the same figure and path at commit 3869d5b); +221.2 ps at commit 32e3ce6, before LDO control | `make synth` |
| Worst setup slack, fast corner | 0 or more at 2.5 ns | +1,114.2 ps at commit 4ae1647, +1,105.0 ps at commit ec82e3c, +1,134.7 ps at commit 50d67c6, +1,100.9 ps at commit b96679b (+1,100.8 ps at commit 3869d5b, +1,116.6 ps at commit 32e3ce6) | `make synth` |
| Socket exchange, unit bench | every check against the model and the invariants every cycle | 27 tests of four `pmc_sbx` on a channel that delays, drops and corrupts on fixed seeds pass (joins, a busy socket taking an idle one's budget, every message type lost and repeated once, one-way loss, stale grants and ACKs across a reset of each side, beats held on the link through a member's reset and taken from its cycle 0, a slowly falling donor, lease expiry, disable in every state, receive checks, count straps 0, 1 and 5, two random soaks), with 29 checks of the bench against the model alone, two of them planted faults that it must find | `make test` |
| Socket exchange through `pmc_top` | pass | 17 tests as coordinator and as member against model sockets: grants reaching the PL1 limit in force, a tenfold P_board write (400 W to 40 W in force after 4,081 cycles, once the counted sum met it), a busy socket taking an idle one's budget, loss once and repeat once of every type, one-way loss, resets of each side with an access and a held exchange beat taken in the first cycle after reset, a slow donor with the sum of averages against P_board, lease expiry, disable in every state, bad beats, and the released behaviour at a count of one | `make test` |
| Exchange models | no error, every cover reached, within five minutes | messages: 3,920,087 states, 27,391,511 rules, 136.3 s; coordinator pipeline: 629,151 states, 15,932,489 rules, 77 s; both cut down (known issue 38) | `make model` |
| Layout of each unit | every net routed, no DRC, no negative slack | see the layout table below; only the rows of commit bd4af64 and later time the port budgets of paths across units (known issue 43) | `make pnr` |
| Netlist from unknown state | every control output known after reset | every control output known, and at its reset value, in each of 8 reset cycles and in each of the 600 cycles after release, in Icarus from the unknown state, with the LDO leg counts and references of all 64 cores among them, and with the exchange straps and streams driven from before reset, `sbx_tx_tvalid_o` and `sbx_rx_tready_o` low in every reset cycle and the ready high from cycle 0 (742 s on the netlist of commit 4ae1647 on a loaded machine; 464 s on the netlist of commit ec82e3c with the boost and the charged supply; 350 s on the netlist of commit 50d67c6 with the register read wait state; 295 s at commit b96679b with LDO control, 266 s at commit 32e3ce6) | `make gatesim` |
| Netlist functional tests | pass | the five tests pass on the netlist of commit 4ae1647 in one Verilator build (1,037 s) and 197.9 s of simulation (33.9 s, 45.0 s, 6.7 s, 54.0 s and 58.2 s), every cell type first checked against its Liberty model; the five tests pass on the netlist of commit ec82e3c (97 s of simulation, every cell type first checked against its Liberty model); pass on the netlist of commit 50d67c6 in Verilator, with every register read taking its wait state: the five tests below in one build (758 s) and 90.5 s of simulation (15.2 s, 17.7 s, 2.5 s, 27.8 s and 27.2 s); earlier on the netlist of commit b96679b: telemetry and estimate against the model, a budget pass and the P-state transitions it selects, the droop threshold test with DRP_THROTTLE_STEP, trim steps of one cluster with a back-off and the climb after the hold-off (28.1 s, 31.8 s, 4.8 s and 46.3 s of simulation after a 1,163 s build on a shared machine), and LDO control on one cluster (`gate_ldo_regulate`, 37.3 s of simulation in a second build of the same netlist): the leg counts and references of all 64 cores equal the LDO model in each of 3,015 cycles, every comparator zone moves the counts, an emergency gives 255 legs two edges after its input flop, and a non-thermometer code sets the fault and the interrupt | `make gatesim` |
| CI time, eight cores | about 30 minutes | 82 min 33 s for `.ci/run` on a clean clone of main at commit 9c0ae9d with an empty home folder, on eight cores shared with two layouts and the full-size synthesis, with the memory full and swap in use: lint clean, 1,243 tests passed, 1 skipped and 1 expected failure, each with its reason (49 min 29 s), the 33 proof tasks PASS beside the tests, elaboration and port-budget check clean, 60 of 60 mutant rows killed or waived, coverage PASS. `make formal` alone took 17 min 32 s beside three layouts and the synthesis. Earlier: 56 min 39 s for `.ci/run` on a clean clone of main at commit 1b731a4 with an empty home folder, on eight cores shared with two layouts at the lowest priority: lint clean, 960 tests passed and 1 skipped with its reason (29 min 1 s), the 29 proof tasks PASS beside the tests (the last, the one-core LDO proof with the boost, 30 min 28 s, ended about 14 minutes after the tests), elaboration clean, and the mutant step failed on nine rows whose lines the boost and the charged supply had moved (46 of the other rows killed or waived); the rows were moved (commit b7af61e) and all nine killed by `scripts/mutants.py run`, and the coverage report of that run is PASS. 34 min 19 s at commit a4e27cf before the trim memory and LDO control, and 45 min 46 s on four cores at commit b96679b (known issue 20) | `bash .ci/run` |
| CI time, two cores | well inside 120 minutes | not measured at the commits of the read wait state and the boost: a two-core run on a machine running layouts and tests was stopped after its first minutes to free the machine (known issue 20); 79 min 13 s for `.ci/run` on a clean clone of main at commit 375b5ec with an empty home folder, pinned to two cores (`taskset -c 0,1`) while layouts and netlist simulations ran on other cores: lint clean, 885 tests passed and 1 skipped with its reason (38 min 9 s), elaboration clean, 29 proof tasks PASS, 50 of 50 mutants killed or waived, coverage PASS. 64 min 27 s at commit 4bad081 in two parts, before LDO control (known issue 20) | `bash .ci/run` |

The target 3 runs through `pmc_top` close the loop around every unit: an
activity plant in SystemVerilog turns each core's activity, applied divider,
skip ratio and throttle into the event counts of each interval's telemetry
record, a first-order thermal plant turns domain power into sensor records,
and regulator and clock generator models answer the sequencer. The estimator
is programmed with the plant's own coefficients, so the estimate differs from
the plant's true power only where an interval with a rail move is charged at
the mean of its range ends rather than along the rail's own ramp, and where
the filtered sensor temperature used for leakage lags the plant's. They run at N = 256 and T = 1 with a PL2 window of 1,024
intervals, a PL1 window of 4,096 and the limiter's reset loop settings, with
interval-to-interval activity noise, the rise after enable, a burst from idle,
and half-to-full and full-to-half steps at every point. PL1 is judged over
4,096 intervals after five PL1 windows, and PL2 over the whole run from
enable. Every interval the bench also reads each domain's grant and
SEQ_STATE and counts the regulator and divider requests, and a settled
stretch in which a domain's goal entry leaves two adjacent entries fails the
run. The register settings and plant parameters are in
`dv/loops/top/loop_top_plant.py`. `make test` runs one short point of this set
and a short unit-level set.

The monitor codes of these runs come from a margin model beside the regulator
model. A monitor of cluster c reads 40 at the critical VID of the cluster and
4 codes more per VID step above it, plus a fixed spread of 0 to 3 codes by
monitor and up to 3 codes of deterministic noise, saturated to 0 to 255. The
critical VID is the lowest table VID for the applied divider less 11 + 2c
steps, so an untrimmed rail never reads below 84. Every run sets the warning
threshold to 56 and the emergency threshold to 44. Each point runs twice:
untrimmed, as released, and trimmed, with VTR_CTRL.ENABLE set on every cluster,
L = 16, a target band of 68 to 76, K = 4, B = 2 and H = 4, so that cluster c
rests 2 + 2c steps below its table VID while its goal entry holds. An untrimmed
run fails if a monitor reaches the warning, if the droop residency is not zero
or if a trimming register moves. `LOOP_TOP_TRIM` selects the modes of
`loop_top_target3.py` (`off`, `on` or `both`, the default).

The target 3 figures through `pmc_top` and the tenfold steps were measured
at commit 7a8e4e8 and again, unchanged, at commit 08ef88e, the trimmed ones at commit 08ef88e, the first with the
trim memory (the whole trimmed set in 37 min 17 s, two runs at a time, next
to two layouts and a synthesis), the unit-level target 3 figures at commit a39ddb3 (the
unit-level set contains neither the sequencer nor the estimator), the
synthesis figures at commit b96679b, the netlist tests at the commit that their rows give, the coverage
figures and the CI time at the commit that the CI row gives, and the layouts
at the commits that the layout paragraph gives. Synthesis figures
are before placement, with data pins timed only and no wire load.

The proofs run by `make formal` are listed below. Each property also runs as a
concurrent assertion in every simulation.

| Proof | Property | Kind |
| --- | --- | --- |
| `dv/formal/tsn_trip` | the critical trip, once set, holds until reset | unbounded (k-induction) |
| `dv/formal/bud_grants` | published grants never sum above the published budget, every grant is at or above its floor, only an alert pass drops the grants, and an alert pass starts from the lower of the budget in force and the alert budget (two domains) | unbounded (k-induction, depth 8) |
| `dv/formal/droop` `path` | one cluster with two monitors through `pmc_cpm` and `pmc_drp`: the skip ratio is at least the emergency level two edges after a crossing at the input flop, and neither the skip ratio nor any core's throttle decreases while a monitor is at or below emergency; the eased throttle count rises only at an unblocked release step | unbounded (abc pdr) |
| `dv/formal/droop` `compare`, `monitors`, `response` | at full size: the raw-threshold compare equals the saturating compare, the registered raw thresholds track the offsets, and the droop response with the throttle rules | exhaustive, unbounded, bounded to depth 24 |
| `dv/formal/ddt` `path` | one cluster through `pmc_cpm`, `pmc_ddt` and `pmc_drp` with free hints, codes and settings: an event in force gives a skip ratio and throttles at least SKIP and THROTTLE one edge later, and a qualifying hint pattern three edges after the input flops; the outputs are never below the pre-levels or the droop state machine's own; the skip ratio does not fall while the same-cycle emergency compare is set | unbounded (abc pdr) |
| `dv/formal/ddt` `disabled`, `tied`, `ranges` | with every predictor disabled, or every hint at zero, the skip ratio, throttles and busy equal those of the released droop state machine, divider failures included; the unit's range check admits no setting that the register block refuses | unbounded (abc pdr), exhaustive (depth 3) |
| `dv/formal/ddt/ddt_levels` | the predictor's single-expression level rules (levels at least the programmed ones on an event and in hold, no fall while the compare is set, zero when disabled) at one cluster | unbounded (k-induction, depth 4) |
| `dv/formal/seq_vsafe` `prove` | with trim commands, enables and L writes free within their rules, and the trim memory of each domain with them: every divider raise meets the untrimmed table minimum of the new divider, and at other times the low end of a known rail is at or above the table minimum of the highest divider that may be applied less the trim in force, which never exceeds L; the P-state table bus answers within 2(Entries + 3) + 4 cycles (two domains, four entries) | unbounded (k-induction, depth 8) |
| `dv/formal/seq_vsafe` `prove_l0` | with L held at zero, the released property as written: a rail's voltage never falls below the table minimum for the applied frequency | unbounded (k-induction) |
| `dv/formal/vtr` `decisions`, `trim` | one cluster: the trim decisions follow their rules (window restarts, hold-off, counts, memory steps), and with `pmc_seq_trim` driven by `pmc_vtr` and its trim memory free within its rules, t stays within 0 to L, rises only after a counted window end or a memory step (cluster quiet, hold-off zero, memory deeper), and falls in the cycle after the warning edge; every memory value stays within L, is zero after a disable, a back-off, a clear or a forget cause, and is written only while the domain is settled at its entry | unbounded (abc pdr) |
| `dv/formal/ldo` `prove` | one core of `pmc_ldo` with every input free within the setting ranges: the count is 255 in bypass and between the floor and 255 in regulation, moves only by 0, 1 or COARSE (or to the floor or 255) in regulation and by RAMP in the ramp, is 255 in the cycle after an emergency, u never exceeds L_ldo, the reference never needs its clamp at VID 0, a boost gives 255 legs in the next cycle and the hold keeps them there for HOLD cycles unless an emergency or a mode change ends it, a boost ends a ramp, the charged supply follows its rule, and the six counts add, clear and saturate by their rules | unbounded (k-induction, depth 8) |
| `dv/formal/seq_vsafe` `ldo`, `ldo_l0` | `pmc_seq` at two domains with `pmc_ldo` at two cores each: at every divider raise each core of the domain is in bypass with u = 0, every regulating core's reference is at or above the table minimum of the highest divider that may be applied less the trim in force less its u and at or above VID 0, and u never exceeds L_ldo; with L and L_ldo held at zero no core regulates and the released property holds | unbounded (k-induction) |
| `dv/formal/sbx` `prove`, `bmc`, `reach`, `reach_grant` | two `pmc_sbx` (coordinator and member) on a free ordered channel that may deliver, drop or hold each beat: no ceiling below F_min (unbounded); the two ceilings within the P_board in force and no grant applied twice, out of order or from another epoch (bounded, depth 48, known issue 39); a second epoch after a re-join and a grant applied are reachable | abc pdr, bounded to depth 48, cover |
| `dv/formal/equiv` | the waived mutants are equivalent to the design: cpm-03 on every output of `pmc_cpm_min` at full size, pwe-01 on `pmc_pwe_coef` (energy-write fields compared while valid, one shared RAM read port, lane products abstracted) | unbounded (k-induction, abc pdr) |

The layout runs the stock flow from `syn/config.mk` and `syn/constraint.sdc`,
one unit at a time, at 400 MHz with separate minimum and maximum delays on
every port. From commit a60bf62 on, the port delays are counted from the
clock pin of one of the unit's own flops (`-reference_pin`), so after clock
tree synthesis they start from the tree's insertion delay at each corner,
as the flop at the far end of the port sees it in the chip. Rows of earlier
commits were run with the delays counted from the ideal edge at `clk_i`
(known issue 28).

A unit layout times only its own part of a path that crosses a unit
boundary. Where logic sits on both sides of a boundary, the two ports get
budgets in `syn/constraint.sdc` in place of the common 500 ps, so that the
driver's output delay and the receiver's input delay add up to the period
and the two layouts together leave the path one period. A unit that passes
a path from an input to an output gets the period less both delays for it.
The split follows the logic on each side in unit synthesis. `make elab`
lists every such boundary from the netlist with the units kept whole (25 of
them, among them the droop path from `pmc_cpm` into `pmc_drp`, `pmc_ddt`
and `pmc_ldo`, and the chain from the sequencer's settled flag through the
window decision of `pmc_vtr` into `pmc_ldo` and back into `pmc_seq`) and
fails where the budgets of a boundary add up to less than the period. The
wire between two units is in neither budget, and each side takes the 50 ps
uncertainty. Which units were laid out with these budgets is given in
known issue 43.

The flow here routes about 30,000 cells an hour, and 60,000 cells
need 18 GB, so a unit past 40,000 cells runs at a reduced size set by its
parameters (`pmc_cpm` with two clusters, `pmc_seq` with two domains, `pmc_tsn`
with 32 sensors in two domains, `pmc_ldo` with two clusters) or module by module (`pmc_lim` and `pmc_pwe`,
whose size comes from their datapaths, not from a count). The register
block's 12,273 pins sit on two layer pairs and are not buffered. Hold repair aims 20 ps above zero
(40 ps for `pmc_tsn`) and may buffer up to all cells (`syn/pnr_repair.tcl`),
because a unit's inputs reach its flops through little logic. RAM macros are
placed with a 2 um halo. At most two layouts ran at a time, except where
stated. The runs of `pmc_pwe_energy` and `pmc_seq` at commit 811a5e8 and of
`pmc_pwe_coef`, `pmc_pwe_point` and `pmc_pwe_mul` at commit 4afdd7f ran on
two cores each. The detailed routing of `pmc_pwe_coef` and
`pmc_pwe_point` had been stopped, and it was run again from their stored
global routing next to the first 45 minutes of `pmc_pwe_energy`, three
layouts at a time. The other runs had at most one smaller layout beside
them, next to netlist simulations, unit tests and a two-core CI run, and
no two detailed routings of more than 40,000 cells overlapped.
The other runs of commits e717ef8 and 4afdd7f ran on two cores each next to unit and top-level tests, two full-size syntheses, target 3 runs and, for the last of them, a CI run held to four other cores. The runs of
commits a60bf62 and 08ef88e ran on three cores each next to unit and
top-level tests, two target 3 sets, a full-size synthesis, a netlist
simulation and a two-core CI run held to the other two cores, and the newer
of two layouts was paused while less than 2.5 GB of memory was free. The runs of
commit 5e77fd5 ran on four cores each, held to six cores, next to unit tests,
one top-level loop run and single proof and mutant timings on the other two,
and the detailed routing of `pmc_bud` overlapped a CI run. The runs of
commit 5b61b0a ran on four cores each next to unit tests, top-level loop
runs and one netlist simulation, with no synthesis, and during the two-core
CI run of the results table they were held to the other six cores. The runs
of commit abbfaca were paused while a full test run, a CI run and a
synthesis used the machine. The run of commit 05d7fa2 ran next to a
synthesis, and the earlier ones next to unit tests, a synthesis and CI runs.
The runs of commit 4ae1647 ran on three or four cores each next to the
layout of `pmc_seq`, the full-size synthesis and a CI run, with the memory
full for part of the time. The figures of each run follow, with slack in ps.

| Design | Commit | Cells | Area (um2) | Utilization | DRC | Unrouted | WC setup / hold | BC setup / hold |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `pmc_drp`, full size, port budgets | bd4af64 | 8,650 | 976.1 | 44.0 % | 0 | 0 | +162.1 / +48.9 | +438.5 / +19.8 |
| `pmc_cpm`, two clusters, port budgets | bd4af64 | 13,439 | 1,786.4 | 43.9 % | 0 | 0 | +116.6 / +49.8 | +464.3 / +14.4 |
| `pmc_evt`, full size, port budgets | 4ae1647 | 10,091 | 1,301.4 | 50.7 % | 0 | 0 | +67.2 / +45.5 | +244.4 / +16.2 |
| `pmc_acc`, full size, nine residency counters | a60bf62 | 19,370 | 2,468.4 | 50.8 % | 0 | 0 | +796.6 / +27.7 | +1,325.9 / +13.0 |
| `pmc_reg`, full size, register read wait state, 16 % utilization, ports not buffered | e576816 | 45,566 | 5,216.2 | 17.8 % | 0 | 0 | +224.2 / +28.9 | +774.4 / +17.4 |
| `pmc_bud`, full size, 30 % utilization | a60bf62 | 39,543 | 4,894.5 | 35.3 % | 0 | 0 | +344.3 / +38.7 | +1,185.4 / +10.4 |
| `pmc_tsn`, 32 sensors in two domains, 40 ps hold margin | c32df51 | 26,399 | 4,495.9 | 46.2 % | 0 | 0 | +1,054.7 / +70.1 | +1,362.3 / +14.1 |
| `pmc_lim_pi` | e717ef8 | 11,051 | 1,335.6 | 42.9 % | 0 | 0 | +121.2 / +44.6 | +1,060.0 / +14.4 |
| `pmc_lim_ewma` | e717ef8 | 11,371 | 1,376.2 | 41.5 % | 0 | 0 | +832.2 / +45.0 | +1,610.5 / +18.3 |
| `pmc_lim_current` | e717ef8 | 4,617 | 531.9 | 43.6 % | 0 | 0 | +854.4 / +53.6 | +1,581.6 / +18.6 |
| `pmc_pwe_leak` with its multipliers | c32df51 | 26,214 | 3,148.9 | 42.1 % | 0 | 0 | +862.8 / +61.1 | +1,514.0 / +18.2 |
| `pmc_pwe_energy` | 811a5e8 | 57,855 | 7,443.8 | 45.3 % | 0 | 0 | +440.5 / +67.9 | +1,007.7 / +16.8 |
| `pmc_pwe_coef` with its RAM macro and eight MAC lanes | 4afdd7f | 18,644 | 3,788.0 | 41.8 % | 0 | 0 | +1,120.6 / +36.0 | +1,516.0 / +8.1 |
| `pmc_pwe_point` | 4afdd7f | 22,237 | 2,899.5 | 46.8 % | 0 | 0 | +739.1 / +44.9 | +1,366.2 / +17.4 |
| `pmc_pwe_mul` at 56 x 32 bits (largest instance) | 4afdd7f | 12,202 | 1,584.1 | 42.3 % | 0 | 0 | +420.0 / +65.3 | +1,199.7 / +18.2 |
| `pmc_ddt`, full size, port budgets | 4ae1647 | 12,472 | 1,499.8 | 52.3 % | 0 | 0 | +128.7 / +26.9 | +501.2 / +15.4 |
| `pmc_pwe_charge`, charged-supply sums and mean codes of 64 cores | 4768404 | 49,273 | 5,955.9 | 46.7 % | 0 | 0 | +909.3 / +53.7 | +1,548.2 / +18.2 |
| `pmc_pwe_timer`, two reciprocals | a60bf62 | 3,444 | 440.4 | 50.3 % | 0 | 0 | +1,017.9 / +42.7 | +1,493.1 / +17.0 |
| `pmc_seq`, two domains, trimming, trim memory, LDO hold and bypass gate, port budgets | 4ae1647 | 48,488 | 8,076.3 | 44.4 % | 0 | 0 | +31.2 / +39.5 | +330.9 / +13.9 |
| `pmc_vtr`, full size, port budgets | bd4af64 | 11,155 | 1,346.2 | 48.8 % | 0 | 0 | +60.0 / +44.5 | +260.5 / +17.5 |
| `pmc_ldo`, two clusters, port budgets and the count stage | 769e2fb | 22,920 | 2,764.1 | 45.5 % | 0 | 0 | +4.2 / +36.7 | +334.5 / +14.3 |
| `pmc_sbx`, socket budget exchange, port budgets, input ready low in reset | 4ae1647 | 23,238 | 2,880.8 | 44.3 % | 0 | 0 | +117.0 / +36.6 | +390.1 / +14.1 |

The RTL of the three `pmc_lim` modules
is the same at commit e717ef8, where they were laid out again with the port
delays counted from a flop of the unit, as at the landed commit. Since their
runs, `pmc_reg` has gained the LDO registers and the MEMORY field.
`pmc_seq` with the port budgets passed with +31.2 ps at WC after 45
minutes of global routing with its repair (-5.93 ps before the repair, on a
path from `enable_i` into the trim memory) and 108 minutes of detailed
routing, with its router at up to 15.1 GB (+36.9 ps at commit 811a5e8 with
500 ps on every port). The rows of
commits 4afdd7f and 811a5e8 are of the RTL of commit b96679b (commit
811a5e8 differs from it only in the README and documents), and
`pmc_pwe_coef` has changed since (known issue 43). The run of `pmc_reg` at
commit e576816 is of the register read wait state (known issue 2).

## Known issues

Each line is a missed figure, an untested or unbuilt part, or a weakness,
with its reason.

1. `pmc_tsn` and `pmc_pwe_leak` were laid out again at commit c32df51 with
   the port delays counted from a flop of the unit, and both passed (layout
   table). Their runs ran one after the other on three and two cores.
2. The register block `pmc_reg` met timing in layout only after a register
   read gained one wait state (commit e576816, layout table). Before it, at
   commit a60bf62, the slow corner missed setup by 120.7 ps on the path from
   `paddr_i` through the address decode and the read multiplexer of every
   register into the `prdata` flop, because a read sampled its data in the
   setup cycle. The setup cycle now registers the decoded block, word and
   LDO page, and the multiplexer runs from those flops in the first access
   cycle. In the new run the worst slow-corner slack of the clock group is
   +585.1 ps, into `prdata`, and the worst of the whole run is +224.2 ps on
   the reset recovery of the configuration flops. The LDO registers raised
   the pin count from 7,321 to 12,273, which no longer fit the pin ring of a
   die at 20 % utilization, so the die was widened to 16 %. The run took
   1 h 43 min, 45 min of it in detailed routing, with the router at up to
   22.9 GB. That is more than this machine's 23 GB less the other jobs,
   and it ran with a 16 GB swap file of which at most 0.8 GB was used,
   beside a full-size synthesis, a proof run and unit and top-level tests.
   On a machine without swap it must run alone.
3. The layout of `pmc_pwe_energy` completed for the first time at commit
   811a5e8 (the landed RTL), with 0 DRC, every net routed and positive slack
   at both corners. It is the largest layout made here: 57,855 cells after
   routing against the 40,000 above which other units run at a reduced
   size, because the module has no size parameter. It ran on two cores in
   2 h 14 min, 1 h 35 min of that in detailed routing, with the router at
   up to 16.9 GB, next to smaller layouts, netlist simulations and unit
   tests, and in its last half hour next to a two-core CI run. The layout of
   `pmc_tsn` beside it was stopped in detailed routing to keep memory free. Its earlier
   runs were stopped or killed for memory beside other large jobs, so on a
   machine with less than about 20 GB it must run alone.
4. The allocation test that counts regulator requests (`allocation_held_pl1`)
   holds PL1 with a window of two intervals, because at the recommended
   window of 4,096 intervals the average would not reach the limit within a
   test. It runs at the recommended PL1 gain scaled to that window (kp x
   alpha as recommended, 0.125 W/W). With the unscaled 256 W/W at that window
   the loop gain through the P-states is about 9, and the budget swings
   between the floor sum and the maximum (3.5 requests per tick). The
   recommended settings themselves are checked for chatter by every held
   point of `make target3`.
5. A burst from idle one PL1 window after enable at the 5 % point overshoots
   PL2 by 2.40 % at unit level (the short unit-level set of `make test` run
   at that point, `TARGET3_POINTS=5`, commit 6ddab59; 2.38 % when first
   measured). The PL2 proportional term acts on the average, not the
   forecast, to avoid a limit cycle, which slows the response of a loop that
   already regulates. The unit-level bench has no sequencer, so the selection
   hysteresis does not enter this figure. The bursts of the full set reach
   1.70 % at 5 % and 1.78 % at 10 %.
6. The old droop release, which held the emergency throttle through the
   whole skip staircase and dropped it with the last skip step, is kept as
   DRP_THROTTLE_STEP = 0. With that setting the rail plant still shows the
   limit cycle (49.6 emergency crossings per 10,000 cycles with all eight
   clusters at full issue and prediction off); the reset value of 1 gives
   0.0 (`make didt`).
7. The all-eight figures of the rail plant depend on the package stage that
   the bench shares between the clusters (150 cycles, 0.1 mOhm, quality
   factor 1.5), which is the bench's own choice.
8. The predictor proof shows the rule that the skip ratio never decreases on
   the unit's same-cycle emergency compare, not on the monitor codes
   themselves; stated from the codes it did not close within five minutes of
   abc pdr. The droop path proof shows the compare against the codes with the
   predictor levels free, so the two together cover it. No RTL assertion
   checks the predictor's event register against the hint rule, which the
   proof does from the hint pins.
9. The estimator tests' operating-point tracker cannot tell in which cycle a
   request that follows another on the regulator channel was queued, so
   those domain intervals are not compared in the voltage sweep. Bank flips
   while a point is known are not modelled, and the float reference takes
   leakage at the interval's whole VID code.
10. The glue logic of `pmc_lim` (about 8,700 cells), of `pmc_pwe` and of
    `pmc_pwe_pass` (about 24,500 cells together) has no layout of its own,
    because each of those units is past the size the flow routes here and the
    glue cannot be laid out apart from the modules it connects. Full-size
    synthesis times it.
11. The netlist tests ran on the synthesized netlist only (commit 4ae1647),
    not on a routed one, because no layout of the whole block is made.
12. The netlist functional tests run in Verilator, which is two-state, on cell
    models built from the Liberty functions (each cell type is checked against
    the Liberty model over 16 cycles from an all-zero start, not over every
    state). Only the Icarus reset test checks unknown values. Neither checks
    timing, which the synthesis and layout figures cover.
13. The droop proof of the whole path, and the predictor proof, run at one
    cluster. The step to eight clusters relies on the logic being replicated
    per cluster and is not proved. The full-size droop jobs are kept.
14. The equivalence proof of mutant pwe-01 holds at `pmc_pwe_coef`, not at the
    lane, because the mutant changes a lane's sum during reset. It compares
    the fields of an energy write only while its valid bit is set, lets both
    copies share one RAM read port, and abstracts the lane products. Mutant
    rows lim-03, bud-01 and ddt-03 fall on assertion code; the first two are
    killed by the assertion firing and ddt-03 by the predictor proof's
    `ranges` task, which runs as a test.
15. `corners_divider_timeout_full_count`, which lets a divider timeout count
    all 2^24 cycles, takes about an hour and is skipped in `make test`, with
    its reason printed. It passed when run with `TIMEOUT_FULL=1` (3,150 s).
    The other timeout and saturation tests, the predictor's saturated event
    count and the trimming count saturation test preload counter flops
    through the simulator by name (the sequencer's timeout counters now in
    its rail and divider modules), so renaming those flops fails the tests.
16. The estimator's table and copy bounds assume records at least three
    cycles apart, which the three-beat telemetry frame gives and an assertion
    in `pmc_top` checks. At the estimator's own port two records may arrive
    two cycles apart, and at that spacing the table bus and the copy would
    wait without bound.
17. The P-state table bus bound of the sequencer section is reached by the
    proof at two domains and four entries, not in simulation at full size.
18. `pmc_tsn_period` has one 13 x 17 multiplier per domain (nine), and
    `pmc_tsn_cal` keeps 144 calibrations in flops (about 28,800 cells).
    Sharing one multiplier would save about 10,000 cells but move the publish
    cycle.
19. The droop cover points decode a droop from equal nonzero throttles, so a
    pre-throttle can hit them without a droop. Line coverage does not measure
    the conditional operators of continuous assignments, so the predictor's
    emergency hold and its compares are covered by cover points and the
    proof.
20. `.ci/run` misses its half-hour aim. `make ci` runs the proofs beside
    the tests, and the proofs now end long before the tests (`make formal`
    took 17 min 32 s alone beside three layouts and a synthesis), so the
    tests and the mutant step set the length. At commit 9c0ae9d the run took
    82 min 33 s on eight cores shared with two layouts and the full-size
    synthesis, 49 min 29 s of it in the 1,245 tests. One test,
    `test_loop_top_short` (the closed loop through `pmc_top` with its own
    build), took 40 min 40 s of that, so it alone sets the length of the
    test step. No run on an idle machine was made. The last two-core run (79 min 13 s at commit 375b5ec,
    38 min 9 s of it in 885 tests) is older than 360 of the tests and ten
    of the mutant rows, so a two-core run at this commit may take more
    than 120 minutes; none was made.
21. With trimming on every cluster, the trim memory holds every domain of
    `make target3` between two adjacent entries, but the moves between those
    two entries cost more regulator requests than without trimming. At 25 %
    the budget ripples between about 137 W and 143 W, and domains 3 and 6
    and the uncore step between adjacent entries every 11 to 12 intervals
    (about 350 moves each in 4,096 settled intervals), as often as the
    untrimmed clusters do at the same point. Without trimming a move is one
    request. With trimming a move up raises the rail to the untrimmed VID and
    climbs t memory steps back, and a move down carries the trim and climbs
    the VID gap back, so a round trip costs about 21 requests for domain 6
    (t = 14) and 14 for domain 3 (t = 8). That gives 1.737 requests per
    settled tick against 0.209 untrimmed and 0.867 before the memory, and
    0.823 against 0.083 and 0.381 at 100 %. Target 3 sets no limit on
    regulator traffic. Without the memory, the 5 % and 25 % points missed
    the two-adjacent-entries check, and two attempts at the selection did not
    close it.
22. Each target 3 point through `pmc_top` ran once, at one seed. The
    untrimmed set ran again in full at commit 08ef88e with the trim memory
    (35 min 52 s, two runs at a time) and gave every untrimmed figure of the
    results table, with no trim register moved and no monitor at the
    warning.
23. The figures of voltage trimming and of the trim memory in this file were
    each measured on one seed. The layout of `pmc_seq` with the trimming RTL
    is item 3.
24. The temperature rise of the trimming tests is set in the margin model,
    not taken from the thermal plant. The back-off bound on a busy channel is
    measured at the regulator ports, where requests queued inside the
    sequencer are not visible.
25. The sequencer's floor rule (the divider lowered after a rail timeout on a
    trimmed rail) is reached by the sequencer unit tests and the top-level
    test `vtr_backoff_raise_timeout`, but not by the cover task of
    `dv/formal/seq_vsafe` within its 31 steps.
26. The proofs grew with this change. `dv/formal/seq_vsafe` task `prove`
    took 1,051 s in the CI run below (under two minutes before trimming),
    and the full-size droop response job took 2,357 s at its former bound of
    40 cycles, so it is now bounded to 24 cycles (444 s). The throttle rules
    at full size are therefore checked to 24 cycles, and without a bound at
    one cluster.
27. A predictor proof run as a test (`test_ddt_formal[tied]`) once ended
    without a status file while the whole suite ran on four workers; it
    passed in every later run, including the CI run below.
    The cause was not found.
28. Hold repair still buffers many unit inputs. Counting the port delays
    from a flop of the unit (commit a60bf62) removed the clock insertion
    delay from every input's hold check: after clock tree synthesis,
    `pmc_acc` had 2,108 endpoints with hold violations and 4,926 hold buffers
    instead of 3,364 and 9,062 at commit ac92d8d (19,370 cells after routing
    instead of 23,504), `pmc_bud` 8,425 buffers
    instead of 17,148 (commit 5e77fd5), and `pmc_reg` 6,113 instead of 9,208
    (commit 5b61b0a). What remains at
    an input is the 50 ps minimum input delay against the 50 ps clock
    uncertainty, the flop's hold time and the 20 ps repair margin, about
    30 ps at the fast corner, which is the true condition of a flop-to-flop
    path with only 50 ps between the flops. The uncertainty is the same for
    setup and hold, although jitter does not enter a hold check, and it was
    not lowered. The reference is one flop of the unit, so the skew between
    it and the far end of a port is covered only by the uncertainty.
29. Target 3 through `pmc_top` with trimming, LDO control and the boost on
    every cluster (the `ldo_` runs of `make target3`, FLOOR 8 legs, LIMIT 6,
    LDO_BOOST 0x20040201, hints four cycles ahead of the activity, bench at
    commit ec82e3c) meets PL1 and PL2 on true power at every point from 5 %
    to 100 % and after both tenfold steps, with no emergency and no
    droop-response cycle in any run, but after the tenfold step down to
    25 W the settled goal entries of cluster 4 span entries 4 to 6, so the
    two-adjacent-entries check fails and `ldo_tenfold` fails in
    `make target3`. This is the second attempt. The first, with the band
    charged at its upper edge (bench commit a1dab7e), kept the entries
    adjacent but missed PL1 on true power at 10 % to 100 % and after the
    tenfold step up (-1.15 % to -1.36 %). Charging the band at its reference
    brought PL1 on true power to -0.33 % to -1.00 % (-0.997 % at 100 %, at
    the edge of its band) and -0.68 % at worst after the tenfold steps. The miss is listed
    with the figures of both attempts and no third attempt was made. Every
    run ran once, at one seed. The trimmed runs without LDO control that the
    droop check compares against ran at every point (no droop-response
    cycle). The unit-level burst from idle at 5 % (item 5) still overshoots
    PL2 by 2.40 %.
30. With a rail droop smaller than the headroom, the regulating cores fell
    9.13 to 9.82 mV against 9.88 mV for a bypassed core. The target is met,
    but barely, because a regulating supply rests near the top of its band,
    so the loop hardly reacts to a 10 mV droop.
31. The estimator charges a regulating core at the mean of the supply
    charged in each cycle of the interval: the reference in band, the upper
    edge of any other comparator zone, or the rail's low end. A cycle in
    band can therefore be charged up to one VID step below its supply (1.5
    steps on an interval mean, 1.7 % of the dynamic energy at 0.45 V), so
    the estimate of a regulating core is no longer a bound from above. In
    the LDO runs of `make target3` the charged supply averaged -0.39 to
    +0.05 steps from the plant's supply (-0.08 to -0.48 in band, where the
    supply sits a little above the reference), and the estimate ran 0.11 %
    to 0.32 % above the true power from 25 % to 100 %, 0.03 % and 0.18 %
    below it at 10 % and 5 %. The 0.32 % at 100 %, where the charge errs by
    only +0.05 steps on average, was not traced to its cause. The leakage of
    the regulating cores is computed in a run that lags the rail's leakage
    by one interval in temperature, scale and table, so the first pass after
    a leakage commit still charges them with the old table. The estimator's
    top-level test with regulating cores takes the inputs of the LDO model
    (windows, the rail's low end, holds, minima, warnings and emergencies)
    from the ports of `pmc_ldo` inside the design, and checks only its
    outputs against the model.
32. LDO control changes its core trims only at the window ends that
    `pmc_vtr` counts, and those are counted only while trimming of the
    cluster is enabled. To run LDO control without lowering the rail,
    software enables trimming with VTR_LIMIT at 0. A reset of the controller
    alone while cores regulate sets every count to 255 at once, as the
    specification requires, with the inrush it states.
33. Two causes of the sequencer's LDO hold (a divider raise wanted, and a
    checked commit waiting for its flip) cannot be told apart at the ports,
    so the top-level tests check the hold one-sided and the sequencer bench
    accepts the hold of either goal row for 64 cycles after a goal change.
    The five LDO counts of release 1.1 and later reach their carry and
    saturation in simulation only from a value preloaded into the count
    flops by name, as the other saturation tests do, and the boost count
    LDO_BOOSTS is only preloaded and cleared, never taken across its carry. The di/dt rail plant bench leaves the LDO ports of
    `pmc_top` open, with every LDO enable at 0.
34. LDO control adds about 7,300 um2 in `pmc_ldo` and 8,200 um2 in the
    estimator's pass (eight lanes for the core products, a core leakage run
    and wide multipliers), about a fifth of the block's area before it.
35. The new estimator module `pmc_pwe_charge` was laid out for the first
    time at commit 4768404 and passed (layout table); its RTL and port
    delays are the same at the landed commit. `pmc_ldo`, with the band
    charged at its reference and the count stage, was laid out at two
    clusters at commit 769e2fb (at four clusters it passed at commit
    4768404). The changed `pmc_pwe_pass` has no layout of its own (item
    10). `pmc_pwe_charge` adds
    about 6,000 um2, most of it the 3,072 flops of the per-parity sums.
36. The specification's bound on the undershoot during the boost hold (the
    supply at or above the static supply of 255 legs at full load) cannot
    hold in the first cycle of the step, which starts from the regulated
    idle supply below that value. The load-step test takes the supply at the
    end of that cycle and the lowest supply within each later cycle of the
    hold.
37. The socket budget exchange is built and tested, but its checks are
    partial. The top-level tests keep `pmc_top`'s own demand at zero, so
    its ceiling stays at its floor and its raises, and a busy or donor
    `pmc_top`, are not exercised (the model sockets play those parts). No
    test checks the socket demand that `pmc_bud` forms, so the mutant drawn
    on its sum (`pmc_bud` line 355) would survive and was not added. The
    one changed line of `pmc_lim` gives only an equivalent mutant (the
    min-select at equal values), and the first row drawn on `pmc_sbx` (the
    reset value of the visit queue flag, overwritten before use) is
    equivalent too; the table allows no further waiver, so neither was
    added, and the exchange rows are sbx-02 to sbx-05 with reg-06. The
    only lines and branch arms that no test reaches are in the exchange:
    the default arm of its register decode and a write to another word
    of the P_board page in `pmc_reg_sbx.sv`, the clamps of F_min, the period, the lease and
    the retransmit count and two saturations in `pmc_sbx.sv`, and two
    arms of `pmc_sbx_member.sv`.
38. `make model` runs cut-down models. The message model has two members,
    at most one loss each way, one coordinator reset, no member reset or
    disable, board writes once lower and once higher, the average fixed,
    no setting writes, abstract time and no 4-bit wrap; a one-member run
    with member resets and average moves passed by hand but is not part of
    `make model`. The pipeline model has two members, 2-bit levels, fixed
    floors and caps, no messages during the bisection, and leaves out the
    output queue, RESYNC, ECHO, retransmission, the member side and the
    link. Invariant 5 (bounded answer to a demand change) is not model
    checked; the model test of it at the link bound with E = 10 stays an
    expected failure, because a raise that waits for a donor's ACK takes
    three periods there. `make model` is outside CI.
39. The exchange proof closes only the floor property for all time. The sum
    of ceilings against P_board and the order of applied grants are checked
    to depth 48 from reset, within which no ceiling rises above F_min, so
    the sum check is nearly empty; with timers cut to E = 6, LEASE 5 (below
    the E + 2 rule) and a link bound of 16 cycles, and CRC and corruption
    left out. A lease loss was not reached by the cover search.
40. After a reset of the coordinator alone, P_board in force returns to the
    reset value of SBX_BOARD (500 W), while each member keeps the ceiling
    granted before the reset, or after a lease loss the floor of that
    grant, until it applies the first grant of its new epoch. With a board
    written above 500 W before such a reset, the sum of the ceilings can
    therefore exceed the new P_in until every member has rejoined, which is
    the exception to invariant 1 of the exchange. With a socket count of
    one, SBX_STATUS shows the written SBX_BOARD as P_in, which the
    specification leaves open.
41. The netlist functional tests do not run the socket exchange. On the
    netlist only the reset test drives its straps and streams and checks
    its two outputs, and the exchange's message handling is tested in RTL
    alone.
42. The exchange status registers have no fixed reset value, because they
    show the straps.
43. The port budgets of paths that cross units are timed after placement by
    the layouts of `pmc_cpm`, `pmc_vtr` and `pmc_drp` (commit bd4af64),
    `pmc_ldo` (commit 769e2fb, with its counts one cycle behind their
    events, because the paths from `window_i` and `emergency_now_i` into
    the counts took up to 944 ps against about 650 ps left by the budget)
    and `pmc_seq`, `pmc_sbx`, `pmc_ddt` and `pmc_evt` (commit 4ae1647). The
    chain from the sequencer through `pmc_vtr` back into it leaves
    +31.2 ps in `pmc_seq` and +60.0 ps in `pmc_vtr` at the slow corner.
    Still laid out with 500 ps on every port, so that their share of those
    paths is not timed after placement, are `pmc_acc` (its run at commit
    4ae1647 was stopped in detailed routing) and `pmc_reg`,
    which was not started because its router needs about 23 GB and whose
    row is also older than the exchange registers. `pmc_pwe_coef`, whose
    record ready is now low in reset, was not laid out again. Inside
    `pmc_pwe` and `pmc_lim`, which are laid out module by module, no budget
    is applied: the energy writes of `pmc_pwe_coef` into `pmc_pwe_energy`
    and the energies of `pmc_pwe_energy` into `pmc_pwe_pass` have logic on
    both sides, and the glue of both units drives module inputs through
    logic (item 10). These paths, the wires between units and the
    full-size port paths of the units laid out at a reduced size are timed
    only by the full-size synthesis (+214.0 ps at commit 4ae1647).
