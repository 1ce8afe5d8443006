# =============================================================================
# top_ldo_boost_tests.py : LDO boost from the issue-rate hints on pmc_top
# =============================================================================

from __future__ import annotations

import random
import sys
from collections import defaultdict, deque
from pathlib import Path

import cocotb

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402
from env import TopConfig, TopEnv, as_int  # noqa: E402
from env import ldo_plant as plant_ldo  # noqa: E402
from env.coverage import hit  # noqa: E402
from env.ldo_plant import LEGS, LdoPlant, step_undershoot_bound, vid_volts  # noqa: E402
from env.margin import (EMERGENCY_CODE, HINT_LEAD, LOWER_TARGET, UPPER_TARGET, WARNING_CODE,  # noqa: E402
                        MarginModel, MarginSettings, RailPlant, core_spread_steps, let_through)
from env.regulator import RegulatorConfig  # noqa: E402
from pmc_model import ldo  # noqa: E402
from pmc_model.ldo import BYPASS, CORES, CORES_PER_CLUSTER, LEGS_MAX, RAMP, REGULATE  # noqa: E402
from top_droop_tests import read, write  # noqa: E402
from top_ldo_loop_tests import IDLE_GUARD, IDLE_LIMIT, RANK_STEP, STEP_SLOTS, WINDOW, Recorder, reference_points  # noqa: E402
from top_ldo_tests import (ENTRY, LDO_LOWER, LDO_UPPER, WINDOW_K, LdoBench, enable_ldo, field_of,  # noqa: E402
                           figure_line, finish, members, prepare, run, wait_regulating, wait_until)
from top_vtr_tests import CLUSTERS, TABLES, enable_trim, run_windows  # noqa: E402

MASK32 = 0xFFFF_FFFF

# recommended boost of the bench: ENABLE 1, WINDOW 2, THRESHOLD 4, HOLD 32
RECOMMENDED = ldo.BOOST_RECOMMENDED
RECOMMENDED_HOLD = 32
RECOMMENDED_WINDOW = 2
STEP_WATCH = 600
RESETTLE = 800


def packed(values: list[int], width: int) -> int:
    return sum((value & ((1 << width) - 1)) << (width * index) for index, value in enumerate(values))


# =============================================================================
# Checker: the LDO bench with the hints, the released model and the plant
# =============================================================================


class BoostBench(LdoBench):
    """The LDO bench with the captured hints fed to the model and every boost classified.

    In every cycle the LDO model takes hint_o of pmc_ddt as the predictor
    model holds it, and pmc_ldo's hint_i must equal it. Each boost of the
    model is sorted by the state it meets. With compare_released set, a
    second model that never boosts and sees no hint takes the same inputs,
    and ldo_legs_o and ldo_vref_o must equal it too. With a plant given,
    the comparators and the monitors follow the LDO plant on the rail plant,
    and the core load follows the hints four cycles later.
    """

    def __init__(self, env: TopEnv, margin: MarginModel, plant: LdoPlant | None = None,
                 rails: RailPlant | None = None, released: bool = False) -> None:
        self.plant_ldo = plant
        self.rails = rails
        self.rail_droop_mv = [0.0] * CLUSTERS
        self.plant_started = False
        self.pins: deque[list[int]] = deque([[0] * CORES] * HINT_LEAD, maxlen=HINT_LEAD)
        self.recorder: Recorder | None = None
        self.released_ldo = ldo.LdoModel() if released else None
        self.compare_released = released
        self.released_checks = 0
        self.hint_checks = 0
        self.boosts: list[tuple[int, int]] = []
        self.contexts: dict[str, int] = defaultdict(int)
        self.emergencies: list[tuple[int, int]] = []
        self.modes: dict[int, list[int]] = {}
        super().__init__(env, margin)
        self.ldo_probe.handles["hint_i"] = self.ldo_probe.unit.hint_i

    # ---- stimulus -----------------------------------------------------------

    def _drive_codes(self, t: int, codes: list[int]) -> bool:
        if self.plant_ldo is None:
            return super()._drive_codes(t, codes)
        env = self.env
        dut = env.dut
        legs_word, vref_word = as_int(dut.ldo_legs_o), as_int(dut.ldo_vref_o)
        legs = [field_of(legs_word, k, 8) for k in range(CORES)] if legs_word >= 0 else [LEGS] * CORES
        vrefs = [field_of(vref_word, k, 8) for k in range(CORES)]
        rails = env.regulator.rails
        dividers = [env.clock_generator.applied[c] for c in range(CLUSTERS)]
        skip = max(as_int(dut.skip_ratio_o), 0)
        throttle = max(as_int(dut.throttle_o), 0)

        # the pins of cycle t - 1 are on the port now, so the oldest of four is the issue of this cycle
        if env.hints is not None:
            self.pins.append([hint & 0xF for hint in env.hints.hints])
        wanted = self.pins[0]
        slots = [let_through(wanted[k], (throttle >> (3 * k)) & 7, (skip >> (4 * (k // CORES_PER_CLUSTER))) & 0xF)
                 for k in range(CORES)]
        rail_v = [vid_volts(rails[c].vid) - self.rail_droop_mv[c] / 1000.0 for c in range(CLUSTERS)]
        if not self.plant_started:
            self.plant_ldo.start(rail_v, slots, dividers)
            self.plant_started = True
        driven = list(self.plant_ldo.step(rail_v, legs, vrefs, slots, dividers))
        for k, code in self.forced_cmp.items():
            driven[k] = code
        env.ldo.codes = driven
        env.ldo.apply()
        for c in range(CLUSTERS):
            self.rail_droop_mv[c] = self.rails.step(c, self.plant_ldo.cluster_amps[c])

        self.margin.drive_cores(t, codes, [self.plant_ldo.supply_vid(k) for k in range(CORES)], dividers)
        for monitor, code in self.forced.items():
            codes[monitor] = code
        self.cmp_driven[t] = driven
        if self.recorder is not None:
            self.recorder.add(t, driven, self.plant_ldo.supply_v, self.plant_ldo.lowest_v, rail_v, legs, vrefs,
                              slots)
        return True

    # ---- model side ---------------------------------------------------------

    def reset_hook(self, u: int) -> None:
        super().reset_hook(u)
        if self.released_ldo is not None:
            self.released_ldo.reset()

    def cycle_hook(self, u: int, skip: int, throttle: int, hints: list[int]) -> None:
        for name, data in self.ldo_changes.get(u, []):
            if self.released_ldo is not None and not name.startswith("LDO_BOOST["):
                self.released_ldo.set_register(name, data)
        super().cycle_hook(u, skip, throttle, hints)

    def _record_steps(self, u: int, inputs: ldo.LdoInputs, steps: list[ldo.CoreStep], trim_sample) -> None:
        super()._record_steps(u, inputs, steps, trim_sample)
        sample = self.ldo_samples.get(u)
        if sample is not None:
            self.hint_checks += 1
            seen = sample.unit["hint_i"]
            if seen != packed(inputs.hint, 4):
                self._mismatch(f"cycle {u}: pmc_ldo hint_i 0x{max(seen, 0):016X}, hint_o of the predictor model "
                               f"0x{packed(inputs.hint, 4):016X}")

        # released model: never a boost, no hint
        if self.released_ldo is not None:
            if self.compare_released and sample is not None:
                self.released_checks += 1
                legs, vrefs = self.released_ldo.legs(), self.released_ldo.vrefs()
                if sample.legs != legs or sample.vref != vrefs:
                    cores = [k for k in range(CORES) if sample.legs[k] != legs[k] or sample.vref[k] != vrefs[k]]
                    self._mismatch(f"cycle {u}: cores {cores[:8]} differ from the released model, legs "
                                   f"{[sample.legs[k] for k in cores[:4]]} expected {[legs[k] for k in cores[:4]]}")
            quiet = ldo.LdoInputs(cmp=inputs.cmp, core_min=inputs.core_min, warning=inputs.warning,
                                  emergency_now=inputs.emergency_now, windows=inputs.windows,
                                  vid_low=inputs.vid_low, hold=inputs.hold, fault_clear=inputs.fault_clear,
                                  clear=inputs.clear)
            self.released_ldo.evaluate(quiet)
            self.released_ldo.step(quiet)

        # cases that each boost meets
        self.modes[u] = [state.mode for state in self.ldo.cores]
        self.modes.pop(u - 4096, None)
        for k, (state, s) in enumerate(zip(self.ldo.cores, steps)):
            c = k // CORES_PER_CLUSTER
            if inputs.emergency_now[k]:
                self.emergencies.append((u, k))
            if not s.boost:
                continue
            self.boosts.append((u, k))
            transfers = [cycle for cycle, cluster in self.history["transfers"][-4:] if cluster == c]
            if s.emergency:
                self.contexts["emergency_wins"] += 1
                continue
            if s.edge:
                self.contexts["warning_edge"] += 1
            if inputs.hold[c] and state.mode != BYPASS:
                self.contexts["seq_hold"] += 1
            if state.mode == RAMP:
                self.contexts["during_ramp"] += 1
            if state.mode == REGULATE and s.fall_seen and transfers and u - transfers[-1] <= 16:
                self.contexts["transfer"] += 1
            elif state.mode != BYPASS and trim_sample.ramping[c] and not (transfers and u - transfers[-1] <= 64):
                self.contexts["rail_move"] += 1
            if state.mode == BYPASS and s.mode == REGULATE:
                self.contexts["bypass_entry"] += 1
            if state.mode == REGULATE and s.mode == REGULATE and state.hold:
                self.contexts["hold_restart"] += 1
            if state.mode == REGULATE and state.count < LEGS_MAX and s.mode == REGULATE:
                self.contexts["from_below_255"] += 1

    def boosts_of(self, core: int, first: int, last: int) -> list[int]:
        return [u for u, k in self.boosts if k == core and first <= u <= last]

    def finish(self) -> None:
        figure_line(f"ldo boost checks: {self.hint_checks} hint cycles, {self.released_checks} released cycles, "
                    f"{len(self.boosts)} core boosts, contexts {dict(self.contexts)}")
        super().finish()


# =============================================================================
# Set-up helpers
# =============================================================================


async def boost_bench(dut, seed: int, plant: bool = False, regulator: RegulatorConfig | None = None,
                      settings: MarginSettings | None = None, released: bool = False) -> tuple[TopEnv, BoostBench]:
    config = TopConfig(regulator=regulator or RegulatorConfig(cycles_per_step=1, settle_cycles=4),
                       watchdog_cycles=400_000)
    config.seed = seed
    env = TopEnv(dut, config)
    if plant:
        settings = MarginSettings(guard=IDLE_GUARD, core_spread=core_spread_steps(RANK_STEP))
    margin = MarginModel(TABLES, settings, config.seed)
    if plant:
        volts, dividers = reference_points()
        bench = BoostBench(env, margin, LdoPlant(volts, dividers), RailPlant())
    else:
        bench = BoostBench(env, margin, released=released)
    await env.start()
    return env, bench


async def boost_start(dut, clusters, seed: int, vtr_limit: int = 0, regulator: RegulatorConfig | None = None,
                      released: bool = False, **ldo_settings) -> tuple[TopEnv, BoostBench]:
    """Tables, settled entries, trimming with one-interval windows and LDO control enabled."""
    env, bench = await boost_bench(dut, seed, regulator=regulator, released=released)
    await prepare(env, bench, clusters)
    await enable_trim(env, clusters, limit=vtr_limit, lower=0, upper=255, window=WINDOW_K, holdoff=0)
    await enable_ldo(env, clusters, **ldo_settings)
    return env, bench


def step_hints(bench: BoostBench, env: TopEnv, core: int, values: list[int], lead: int = 2) -> int:
    """Drive values on the core's hint pin in consecutive cycles; returns the cycle p of the first."""
    first = env.cycle + lead
    for index, value in enumerate(values):
        bench.schedule_hints(first + index, {core: value})
    return first


async def regulate_below_255(env: TopEnv, bench: BoostBench, core: int, limit: int = 4000) -> None:
    await wait_until(env, lambda: bench.ldo.cores[core].mode == REGULATE and bench.ldo.cores[core].count < 200,
                     limit, f"core {core} regulating below 200 legs", step=4)


# =============================================================================
# 1. Idle-to-full load step with and without the boost
# =============================================================================

STEP_CLUSTER = 0


async def load_step(env: TopEnv, bench: BoostBench, core: int, boost: bool, problems: list[str]) -> None:
    """One idle-to-full step on the core, its figures and its checks."""
    cluster = core // CORES_PER_CLUSTER
    await bench.settle()
    state = bench.ldo.cores[core]
    idle_count, vref, trim = state.count, state.vref, state.trim
    if state.mode != REGULATE:
        problems.append(f"core {core} is not regulating before the step ({ldo.MODE_NAMES[state.mode]})")
        return
    boosts_before = await read(env, f"LDO_BOOSTS[{cluster}]")
    backoffs_before = await read(env, f"LDO_BACKOFFS[{cluster}]")
    emergencies_before = len(bench.emergencies)
    bench.recorder = Recorder([core], trace=True)
    p = step_hints(bench, env, core, [STEP_SLOTS])
    await env.cycles(STEP_WATCH)
    record, bench.recorder = bench.recorder, None
    await bench.settle()
    boosts_after = await read(env, f"LDO_BOOSTS[{cluster}]")
    backoffs_after = await read(env, f"LDO_BACKOFFS[{cluster}]")
    step_hints(bench, env, core, [0])
    own_emergencies = [u for u, k in bench.emergencies[emergencies_before:] if k == core]

    rows = {row[0]: row for row in record.rows if row[0] >= p}
    if p + STEP_WATCH // 2 not in rows:
        problems.append(f"core {core}: the recorder missed the step")
        return
    reference = vid_volts(vref)
    after = [rows[t] for t in sorted(rows)]
    undershoot = max(reference - row[3] for row in after)
    volts, dividers = reference_points()
    regulator = plant_ldo.CoreRegulator(volts[cluster], dividers[cluster])
    full_load = regulator.load_siemens(STEP_SLOTS, dividers[cluster])
    label = "on" if boost else "off"

    if boost:
        hold_rows = [rows[t] for t in range(p + 2, p + 4 + RECOMMENDED_HOLD) if t in rows]
        not_full = [row[0] - p for row in hold_rows if row[4] != LEGS]
        rail_low = min(row[8] for row in hold_rows)
        bound = reference - regulator.static_supply(rail_low, LEGS, full_load)
        # The first cycle of the hold starts from the regulated supply of the cycle before, which the legs
        # cannot raise before they switch, so its end value is taken and every later cycle's lowest point.
        entry = rows[p + 1][2] if p + 1 in rows else float("nan")
        in_hold = max(reference - (row[2] if row[0] == p + 2 else row[3]) for row in hold_rows)
        first_lowest = reference - hold_rows[0][3]
        # after the hold, the band check of the step without the boost
        _, recovery = step_undershoot_bound(regulator, rail_low, reference, idle_count, STEP_SLOTS,
                                            dividers[cluster])
        end = p + 4 + RECOMMENDED_HOLD
        back = next((row[0] - end for row in after if row[0] >= end and
                     (row[6] == plant_ldo.IN_BAND or row[4] == LEGS)), None)
        boosted = bench.boosts_of(core, p, p + STEP_WATCH)
        figure_line(f"ldo boost step: {label} cluster {cluster} core {core} u {trim} idle count {idle_count} "
                    f"undershoot {1e3 * in_hold:.1f} mV of bound {1e3 * bound:.1f} mV in the hold (rail low "
                    f"{rail_low:.4f} V, supply {1e3 * (entry - reference):+.1f} mV from the reference at the end "
                    f"of p+1, {1e3 * first_lowest:.1f} mV below it at the start of p+2), {1e3 * undershoot:.1f} mV "
                    f"over {STEP_WATCH} cycles, boosts in cycles "
                    f"{[u - p for u in boosted]} after the pin, legs below 255 at {not_full[:4]} of p+2 to "
                    f"p+{3 + RECOMMENDED_HOLD}, band or bypass {back} cycles after the hold of bound {recovery}, "
                    f"monitor emergencies {len(own_emergencies)}, LDO_BOOSTS {boosts_before} to {boosts_after}, "
                    f"LDO_BACKOFFS {backoffs_before} to {backoffs_after}")
        if in_hold > bound + 1e-6:
            problems.append(f"boost step: {1e3 * in_hold:.1f} mV below the reference in the hold, bound "
                            f"{1e3 * bound:.1f} mV")
        if not_full or len(hold_rows) != 2 + RECOMMENDED_HOLD:
            problems.append(f"boost step: ldo_legs_o below 255 at cycles {not_full} after the pin")
        if [u - p for u in boosted] != [1, 2]:
            problems.append(f"boost step: boosts in cycles {[u - p for u in boosted]} after the pin, expected 1 and 2")
        if back is None or back > recovery:
            problems.append(f"boost step: not back in the band or at 255 legs within {recovery} cycles ({back})")
        if own_emergencies or backoffs_after != backoffs_before:
            problems.append(f"boost step: {len(own_emergencies)} emergency cycles of core {core}, LDO_BACKOFFS "
                            f"{backoffs_before} to {backoffs_after}")
        if boosts_after - boosts_before != RECOMMENDED_WINDOW:
            problems.append(f"boost step: LDO_BOOSTS rose by {boosts_after - boosts_before}, expected "
                            f"{RECOMMENDED_WINDOW}")
        if not problems:
            hit("top.ldo.boost", "load_step")
    else:
        loaded = next((row[0] for row in after if row[7] > 0), None)
        if loaded is None:
            problems.append(f"core {core} never took the load step")
            return
        after = [row for row in after if row[0] >= loaded]
        moved = next((row[0] for row in after if row[4] != idle_count), after[-1][0])
        rail_low = min(row[8] for row in after if row[0] <= moved + 1)
        bound, recovery = step_undershoot_bound(regulator, rail_low, reference, idle_count, STEP_SLOTS,
                                                dividers[cluster])
        back = next((row[0] - loaded for row in after[1:] if row[6] == plant_ldo.IN_BAND or row[4] == LEGS), None)
        figure_line(f"ldo boost step: {label} cluster {cluster} core {core} u {trim} idle count {idle_count} "
                    f"undershoot {1e3 * undershoot:.1f} mV of bound {1e3 * bound:.1f} mV (rail low {rail_low:.4f} "
                    f"V), load {loaded - p} cycles after the pin, band or bypass {back} cycles after it of bound "
                    f"{recovery}, monitor "
                    f"emergencies {len(own_emergencies)}, LDO_BOOSTS {boosts_before} to {boosts_after}, "
                    f"LDO_BACKOFFS {backoffs_before} to {backoffs_after}")
        if undershoot > bound + 1e-6:
            problems.append(f"step without the boost: undershoot {1e3 * undershoot:.1f} mV above the bound "
                            f"{1e3 * bound:.1f} mV")
        if loaded - p != HINT_LEAD:
            problems.append(f"step without the boost: the load arrived {loaded - p} cycles after the pin")
        if back is None or back > recovery:
            problems.append(f"step without the boost: not back in the band or at 255 legs within {recovery} "
                            f"cycles of the load ({back})")
        if boosts_after != boosts_before:
            problems.append(f"step without the boost: LDO_BOOSTS rose from {boosts_before} to {boosts_after}")


@cocotb.test()
async def boost_load_step(dut):
    """Idle-to-full step of a regulating core with the boost at the recommended settings, then without it.

    Cluster 0 converges at idle on the LDO plant as in the band test of the
    loop tests (VTR_LIMIT 0, LDO LIMIT 7), and the targets are then opened so
    that no u moves. The deepest regulating core steps its hint from 0 to 15
    with LDO_BOOST at 0x20040201. Its legs must read 255 from two cycles
    after the pin to the end of the hold, its supply must stay above the
    reference less B_hold in every cycle of the hold, it must be back in the
    band or at 255 legs within the bench's recovery after the hold, and
    neither of its monitors may see an emergency. After it settles back at
    idle the boost is switched off and the same step must meet the bound of
    the step without the boost. Every cycle is checked against the model.
    """
    cluster = STEP_CLUSTER
    env, bench = await boost_bench(dut, 61, plant=True)
    await prepare(env, bench, [cluster])
    await enable_trim(env, [cluster], limit=0, lower=LOWER_TARGET, upper=UPPER_TARGET, window=WINDOW)
    await write(env, f"LDO_LIMIT[{cluster}]", IDLE_LIMIT)
    await write(env, f"LDO_TARGET[{cluster}]", ldo.target_word(LOWER_TARGET, UPPER_TARGET))
    await write(env, f"LDO_LOOP[{cluster}]", ldo.LOOP_RESET)
    await write(env, f"LDO_CTRL[{cluster}]", ldo.ctrl_word(True))
    await run_windows(env, IDLE_LIMIT + 4, WINDOW)
    await write(env, f"LDO_TARGET[{cluster}]", ldo.target_word(0, 255))
    await run_windows(env, 2, WINDOW)
    await bench.settle()
    problems: list[str] = []
    regulating = [k for k in members(cluster) if bench.ldo.cores[k].mode == REGULATE]
    if not regulating:
        problems.append("no core regulates at idle")
        await finish(env, bench, problems, [cluster])
        return
    core = max(regulating, key=lambda k: (bench.ldo.cores[k].trim, k))
    figure_line(f"ldo boost convergence: cluster {cluster} u {[bench.ldo.cores[k].trim for k in members(cluster)]} "
                f"counts {[bench.ldo.cores[k].count for k in members(cluster)]}, stepping core {core}")

    await write(env, f"LDO_BOOST[{cluster}]", RECOMMENDED)
    await env.cycles(64)
    await load_step(env, bench, core, True, problems)
    await run(env, RESETTLE)
    await write(env, f"LDO_BOOST[{cluster}]", ldo.BOOST_RESET)
    await env.cycles(64)
    await load_step(env, bench, core, False, problems)
    await finish(env, bench, problems, [cluster])


# =============================================================================
# 2. Boosts that meet a ramp, a back-off, a transfer, a rail move, a hold and an emergency
# =============================================================================

MOTION_CLUSTER = 1
MOTION_CASES = ("during_ramp", "warning_edge", "transfer", "rail_move", "seq_hold", "emergency_wins",
                "bypass_entry", "hold_restart", "from_below_255")


@cocotb.test()
async def boost_in_motion(dut):
    """Bursts of rising hints on a cluster that transfers, moves its rail and backs off.

    Cluster 1 regulates with transfers into the rail on a regulator that
    takes 40 cycles per VID step, with RAMP 1 so that every ramp is long, and
    the boost at WINDOW 4, THRESHOLD 4 and HOLD 16. Bursts of sawtooth hints
    (0 to 15, one step per cycle, so three cycles in four boost) alternate
    with quiet spells, while warning and emergency pulses and entry changes
    (a slower one that moves the rail, a faster one that holds the cluster)
    are put on the cluster. The bench sorts every boost of the model by the
    case it meets, and every cycle is checked against the model.
    """
    c = MOTION_CLUSTER
    env, bench = await boost_start(dut, [c], seed=62, vtr_limit=31, lower=LDO_LOWER, upper=LDO_UPPER,
                                   regulator=RegulatorConfig(cycles_per_step=40, settle_cycles=4),
                                   loop=ldo.loop_word(coarse=4, ramp=1, floor=32, holdoff=1))
    problems: list[str] = []
    generator = random.Random(62)
    await write(env, f"LDO_BOOST[{c}]", ldo.boost_word(True, 4, 4, 16))
    await wait_regulating(env, bench, members(c))
    phases = {k: generator.randrange(16) for k in members(c)}
    burst = [False]

    def sawtooth(t: int, hints: list[int]) -> bool:
        for k in members(c):
            hints[k] = (t + phases[k]) % 16 if burst[0] else 0
        return True

    bench.hint_stimulus = sawtooth
    entries = [ENTRY - 2, ENTRY]
    start_cycle = env.cycle
    rounds = 0
    while (min(bench.contexts[name] for name in MOTION_CASES) < 2 and env.cycle - start_cycle < 200_000) \
            or rounds < 20:
        rounds += 1
        burst[0] = generator.random() < 0.7
        action = generator.random()
        k = generator.choice(members(c))
        if action < 0.3:
            bench.forced[2 * k + generator.randrange(2)] = WARNING_CODE - 3
            await env.cycles(generator.randint(1, 3))
            bench.forced.clear()
        elif action < 0.45:
            bench.forced[2 * k + generator.randrange(2)] = EMERGENCY_CODE - 5
            await env.cycles(generator.randint(1, 3))
            bench.forced.clear()
        elif action < 0.6:
            entries.reverse()
            await write(env, f"SEQ_REQUEST[{c}]", entries[0])
        await run(env, generator.randint(100, 600))
    burst[0] = False
    await env.cycles(4)
    bench.hint_stimulus = None
    await bench.settle()
    await run(env, 200)
    figure_line(f"ldo boost motion: {rounds} rounds, cases met {dict(bench.contexts)}, model events "
                f"{ {name: bench.ldo.events[name] for name in ldo.BOOST_EVENTS} }, "
                f"{len(bench.history['transfers'])} transfers")
    for name in MOTION_CASES:
        if bench.contexts[name] == 0:
            problems.append(f"no boost met the case {name}")
        else:
            hit("top.ldo.boost", name)
    await finish(env, bench, problems, [c])


# =============================================================================
# 3. Window, threshold and hold settings
# =============================================================================

SETTINGS_CLUSTER = 2


@cocotb.test()
async def boost_settings(dut):
    """Hint steps on regulating cores under every WINDOW, the THRESHOLD edges, HOLD 0 and a hold restart.

    Cluster 2 regulates below 255 legs. Each case writes LDO_BOOST, steps the
    hint of one core and returns it to 0, and the boosts of the model must
    fall in exactly the cycles that the rule gives (a held step of at least
    THRESHOLD boosts in the WINDOW cycles after the pin; a falling hint and a
    rise one short of THRESHOLD never boost). The count, the hold and
    LDO_BOOSTS are checked against the model in every cycle and every read.
    """
    c = SETTINGS_CLUSTER
    env, bench = await boost_start(dut, [c], seed=63, loop=ldo.loop_word(coarse=4, ramp=8, floor=32, holdoff=0))
    problems: list[str] = []
    cores = list(members(c))
    await wait_regulating(env, bench, cores)
    results = []

    async def case(label: str, word: int, core: int, values: list[int], expected: list[int]) -> None:
        await write(env, f"LDO_BOOST[{c}]", word)
        await regulate_below_255(env, bench, core)
        before = await read(env, f"LDO_BOOSTS[{c}]")
        p = step_hints(bench, env, core, values)
        await env.cycles(len(values) + 8)
        await bench.settle()
        seen = [u - p for u in bench.boosts_of(core, p, p + len(values) + 8)]
        after = await read(env, f"LDO_BOOSTS[{c}]")
        results.append(f"{label} {seen}")
        if seen != expected:
            problems.append(f"{label}: boosts in cycles {seen} after the pin, expected {expected}")
        if after - before != len(expected):
            problems.append(f"{label}: LDO_BOOSTS rose by {after - before}, expected {len(expected)}")
        step_hints(bench, env, core, [0])
        await run(env, 200)

    for window in (1, 2, 3, 4):
        await case(f"window {window}", ldo.boost_word(True, window, 4, 8), cores[window - 1], [9],
                   list(range(1, window + 1)))
        if not problems:
            hit("top.ldo.boost_setting", f"window_{window}")
    await case("threshold 1", ldo.boost_word(True, 1, 1, 8), cores[4], [1], [1])
    hit("top.ldo.boost_setting", "threshold_1")
    await case("threshold 15", ldo.boost_word(True, 1, 15, 8), cores[5], [15], [1])
    hit("top.ldo.boost_setting", "threshold_15")
    # one short of THRESHOLD: 1 to 15 is a rise of 14, and 0 to 3 a rise of 3
    await case("threshold 15 short", ldo.boost_word(True, 1, 15, 8), cores[5], [1, 15], [])
    await case("threshold 4 short", ldo.boost_word(True, 2, 4, 8), cores[6], [3], [])
    await case("threshold 4 exact", ldo.boost_word(True, 2, 4, 8), cores[6], [4], [1, 2])
    hit("top.ldo.boost_setting", "below_threshold")
    # a falling hint never boosts
    await case("falling", ldo.boost_word(True, 4, 1, 8), cores[7], [15, 15, 15, 15, 15, 15, 0, 0, 0, 0, 0],
               [1, 2, 3, 4])
    hit("top.ldo.boost", "falling_hint")
    # HOLD 0: one cycle at 255, then the loop again
    await case("hold 0", ldo.boost_word(True, 1, 4, 0), cores[0], [8], [1])
    hit("top.ldo.boost", "hold_zero")
    # a second rise inside the hold restarts it
    await case("restart", ldo.boost_word(True, 1, 4, 20), cores[1], [5] * 10 + [10], [1, 11])
    hit("top.ldo.boost", "hold_restart")

    # boost disabled while its hold runs: the hold runs out, and no further rise boosts
    await write(env, f"LDO_BOOST[{c}]", ldo.boost_word(True, 1, 4, 60))
    await regulate_below_255(env, bench, cores[2])
    p = step_hints(bench, env, cores[2], [6, 6, 6, 6, 6, 6, 6, 6, 6, 6, 6, 0, 0, 0, 12])
    await env.cycles(4)
    await write(env, f"LDO_BOOST[{c}]", ldo.boost_word(False, 1, 4, 60))
    await env.cycles(100)
    await bench.settle()
    core = cores[2]
    seen = [u - p for u in bench.boosts_of(core, p, p + 100)]
    results.append(f"disable in hold {seen}, hold cycles after disable {bench.ldo.events['hold_after_disable']}")
    if seen != [1]:
        problems.append(f"disable in the hold: boosts in cycles {seen} after the pin, expected [1]")
    if bench.ldo.events["hold_after_disable"] == 0:
        problems.append("no hold ran on after the boost was disabled")
    elif not problems:
        hit("top.ldo.boost", "disable_in_hold")
    figure_line(f"ldo boost settings: {'; '.join(results)}, core {core} count {bench.ldo.cores[core].count}")
    await finish(env, bench, problems, [c])


# =============================================================================
# 4. LDO_BOOST in every mode, refusals, the lock and the count
# =============================================================================

REGISTER_CLUSTER = 3


@cocotb.test()
async def boost_registers(dut):
    """LDO_BOOST written in bypass, regulation and ramp, refused out of range and under the lock.

    Cluster 3 starts in bypass, regulates, and ramps out after its ENABLE is
    cleared with RAMP 1. LDO_BOOST is written in each mode and must act from
    the cycle after the write. Writes with WINDOW 0, 5, 6 or 7 or THRESHOLD
    0 must end with PSLVERR and leave the register, and the unit, unchanged.
    LDO_BOOSTS must count the boosts and restart on LDO_CLEAR, which stays
    writable under the lock, while LDO_BOOST is refused under it. Every
    PSLVERR and every read is checked against the register model and the LDO
    model.
    """
    c = REGISTER_CLUSTER
    env, bench = await boost_bench(dut, 64)
    await prepare(env, bench, [c])
    await enable_trim(env, [c], limit=0, lower=0, upper=255, window=1, holdoff=0)
    problems: list[str] = []
    outcomes: dict[str, tuple] = {}
    cores = list(members(c))

    async def boost_write(label: str, word: int) -> bool:
        done = await env.apb.write(regmap.PMC_LDO_BOOST(c), word)
        await bench.settle()
        modes = bench.modes.get(done.cycle, [])
        mode_names = sorted({ldo.MODE_NAMES[modes[k]] for k in cores}) if modes else []
        value = await read(env, f"LDO_BOOST[{c}]")
        outcomes[label] = (int(done.error), f"0x{value:08X}", mode_names)
        return done.error

    reset_value = await read(env, f"LDO_BOOST[{c}]")
    if reset_value != ldo.BOOST_RESET:
        problems.append(f"LDO_BOOST[{c}] reads 0x{reset_value:08X} after reset, expected 0x{ldo.BOOST_RESET:08X}")

    # bypass: the cluster is off
    if await boost_write("bypass", ldo.boost_word(True, 1, 4, 12)) or outcomes["bypass"][2] != ["bypass"]:
        problems.append(f"write in bypass: {outcomes['bypass']}")
    else:
        hit("top.ldo.boost_register", "write_bypass")
    p = step_hints(bench, env, cores[0], [15])
    await env.cycles(8)
    step_hints(bench, env, cores[0], [0])

    # regulation
    await write(env, f"LDO_LIMIT[{c}]", 6)
    await write(env, f"LDO_TARGET[{c}]", ldo.target_word(LDO_LOWER, LDO_UPPER))
    await write(env, f"LDO_LOOP[{c}]", ldo.loop_word(coarse=4, ramp=1, floor=32, holdoff=0))
    await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(True))
    await wait_regulating(env, bench, cores)
    await run(env, 300)
    if await boost_write("regulate", ldo.boost_word(True, 2, 3, 40)) or "regulate" not in outcomes["regulate"][2]:
        problems.append(f"write in regulation: {outcomes['regulate']}")
    else:
        hit("top.ldo.boost_register", "write_regulate")
    p = step_hints(bench, env, cores[1], [3])
    await env.cycles(60)
    step_hints(bench, env, cores[1], [0])
    await env.cycles(8)

    # refused writes leave the register and the unit unchanged
    kept = await read(env, f"LDO_BOOST[{c}]")
    for window in (0, 5, 6, 7):
        refused = await boost_write(f"window {window}", ldo.boost_word(True, window, 4, 40))
        if not refused or outcomes[f"window {window}"][1] != f"0x{kept:08X}":
            problems.append(f"WINDOW {window}: {outcomes[f'window {window}']}, kept 0x{kept:08X}")
    if all(outcomes[f"window {w}"][0] for w in (0, 5, 6, 7)):
        hit("top.ldo.boost_register", "refused_window")
    refused = await boost_write("threshold 0", ldo.boost_word(True, 2, 0, 40))
    if not refused or outcomes["threshold 0"][1] != f"0x{kept:08X}":
        problems.append(f"THRESHOLD 0: {outcomes['threshold 0']}, kept 0x{kept:08X}")
    else:
        hit("top.ldo.boost_register", "refused_threshold")
    # a rise of 3 still boosts under the kept THRESHOLD 3
    p = step_hints(bench, env, cores[2], [3])
    await env.cycles(12)
    await bench.settle()
    if [u - p for u in bench.boosts_of(cores[2], p, p + 12)] != [1, 2]:
        problems.append(f"after the refusals a rise of 3 boosted in {bench.boosts_of(cores[2], p, p + 12)}")
    step_hints(bench, env, cores[2], [0])

    # ramp: ENABLE cleared with RAMP 1
    await regulate_below_255(env, bench, cores[3])
    await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(False))
    await env.cycles(6)
    if await boost_write("ramp", ldo.boost_word(True, 1, 4, 32)) or "ramp" not in outcomes["ramp"][2]:
        problems.append(f"write in ramp: {outcomes['ramp']}")
    else:
        hit("top.ldo.boost_register", "write_ramp")
    # the cores are not enabled, so the hint gives no boost
    first = len(bench.boosts)
    p = step_hints(bench, env, cores[3], [15])
    await env.cycles(8)
    await bench.settle()
    if bench.boosts[first:]:
        problems.append(f"boosts on a cluster with ENABLE 0: {bench.boosts[first:]}")
    step_hints(bench, env, cores[3], [0])
    await wait_until(env, lambda: all(bench.ldo.cores[k].mode == BYPASS for k in cores), 4000, "bypass")

    # count and clear, then the lock
    counted = await read(env, f"LDO_BOOSTS[{c}]")
    await write(env, f"LDO_CTRL[{c}]", ldo.ctrl_word(True))
    await wait_regulating(env, bench, cores)
    await write(env, "CTRL", regmap.PMC_CTRL_ENABLE | regmap.PMC_CTRL_LOCK)
    locked = await boost_write("locked", ldo.boost_word(True, 4, 8, 8))
    if not locked or outcomes["locked"][1] != f"0x{ldo.boost_word(True, 1, 4, 32):08X}":
        problems.append(f"write under the lock: {outcomes['locked']}")
    else:
        hit("top.ldo.boost_register", "locked")
    p = step_hints(bench, env, cores[4], [15])
    await env.cycles(8)
    step_hints(bench, env, cores[4], [0])
    await bench.settle()
    before_clear = await read(env, f"LDO_BOOSTS[{c}]")
    await write(env, "LDO_CLEAR", 1 << c)
    after_clear = await read(env, f"LDO_BOOSTS[{c}]")
    if before_clear <= counted or after_clear != 0:
        problems.append(f"LDO_BOOSTS {counted} before the lock, {before_clear} before the clear, {after_clear} after")
    else:
        hit("top.ldo.boost_register", "clear")
    figure_line(f"ldo boost registers: reset 0x{reset_value:08X}, writes {outcomes}, LDO_BOOSTS {counted} then "
                f"{before_clear} then {after_clear} after LDO_CLEAR")
    await finish(env, bench, problems, [c])


# =============================================================================
# 5. Every boost disabled
# =============================================================================


@cocotb.test()
async def boost_disabled_released(dut):
    """With every LDO_BOOST at reset and random hints, the unit behaves as the released LDO control.

    Clusters 4 and 5 regulate under warnings, emergencies and entry changes
    while every core drives random hints. A second model that sees no hint
    and has no boost must give ldo_legs_o and ldo_vref_o in every cycle, and
    every LDO_BOOSTS must read 0.
    """
    clusters = [4, 5]
    env, bench = await boost_start(dut, clusters, seed=65, vtr_limit=31, released=True,
                                   loop=ldo.loop_word(coarse=4, ramp=4, floor=32, holdoff=1))
    problems: list[str] = []
    generator = random.Random(65)
    hint_random = random.Random(650)

    def noise(t: int, hints: list[int]) -> bool:
        for k in range(CORES):
            hints[k] = hint_random.randrange(16)
        return True

    bench.hint_stimulus = noise
    await wait_regulating(env, bench, [k for c in clusters for k in members(c)])
    for _ in range(30):
        c = generator.choice(clusters)
        k = generator.choice(members(c))
        action = generator.random()
        if action < 0.4:
            bench.forced[2 * k] = EMERGENCY_CODE - 5 if generator.random() < 0.5 else WARNING_CODE - 2
            await env.cycles(generator.randint(1, 3))
            bench.forced.clear()
        elif action < 0.6:
            await write(env, f"SEQ_REQUEST[{c}]", generator.choice((ENTRY - 2, ENTRY)))
        await run(env, generator.randint(200, 800))
    await bench.settle()
    counts = {c: await read(env, f"LDO_BOOSTS[{c}]") for c in range(CLUSTERS)}
    figure_line(f"ldo boost disabled: {bench.released_checks} cycles against the released model, LDO_BOOSTS "
                f"{counts}, {bench.hint_checks} hint cycles, model boosts {len(bench.boosts)}")
    if any(counts.values()) or bench.boosts:
        problems.append(f"boosts with every LDO_BOOST at reset: {counts}, {bench.boosts[:4]}")
    if bench.released_checks == 0:
        problems.append("no cycle was compared with the released model")
    elif not problems:
        hit("top.ldo.disabled", "boost_off")
    bench.hint_stimulus = None
    await finish(env, bench, problems, clusters)
