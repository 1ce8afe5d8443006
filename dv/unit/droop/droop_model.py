# =============================================================================
# droop_model.py : cycle model of the monitors, droop response and predictor
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

NUM_MONITORS = 128
NUM_CORES = 64
NUM_CLUSTERS = 8
MONITORS_PER_CLUSTER = 16
CORES_PER_CLUSTER = 8
CODE_MAX = 255
SKIP_MAX = 15
STEP_MAX = 15
EASED_MAX = 7
DELAY_DEPTH = 8
COUNT_MAX = (1 << 32) - 1

IDLE = 0
HOLD = 1
RELEASE = 2


def signed8(value: int) -> int:
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def calibrate(code: int, offset: int) -> int:
    return min(CODE_MAX, max(0, code + offset))


@dataclass
class DrpConfig:
    emergency_level: int = 8
    hold: int = 64
    release_step: int = 1
    dwell: int = 16
    escalate_step: int = 2
    emergency_throttle: int = 4
    warning_throttle: int = 2
    fallback: int = 4
    throttle_step: int = 1


@dataclass
class DdtConfig:
    enable: int = 0
    window: int = 4
    rise: int = 24
    level: int = 32
    throttle: int = 4
    skip: int = 0
    hold: int = 32
    dwell: int = 8


@dataclass
class Inputs:
    """Everything presented to the pair during one cycle."""

    codes: list[int]
    warning: list[int]
    emergency: list[int]
    drp: DrpConfig
    table_valid: int = 0
    table_write: int = 0
    table_address: int = 0
    table_data: int = 0
    min_clear: int = 0
    div_failed: list[int] = field(default_factory=lambda: [0] * NUM_CLUSTERS)
    hints: list[int] = field(default_factory=lambda: [0] * NUM_CORES)
    ddt: list[DdtConfig] = field(default_factory=lambda: [DdtConfig() for _ in range(NUM_CLUSTERS)])
    ddt_clear: list[int] = field(default_factory=lambda: [0] * NUM_CLUSTERS)


@dataclass
class Cluster:
    state: int = IDLE
    level: int = 0
    peak: int = 0
    timer: int = 0
    skip: int = 0
    eased: int = 0


@dataclass
class Predictor:
    hint: list[int] = field(default_factory=lambda: [0] * CORES_PER_CLUSTER)
    total: int = 0
    delay: list[int] = field(default_factory=lambda: [0] * DELAY_DEPTH)
    event: int = 0
    state: int = IDLE
    timer: int = 0
    step: int = 0
    pre_skip: int = 0
    pre_throttle: int = 0
    events: int = 0


def predictor_step(old: Predictor, pins: list[int], cfg: DdtConfig, em: int, clear: int) -> Predictor:
    """Next registers of one cluster's predictor, as the predictor section states them."""
    new = Predictor(list(pins), sum(old.hint), [old.total] + old.delay[:-1], 0,
                    old.state, old.timer, old.step, old.pre_skip, old.pre_throttle, old.events)
    older = old.delay[cfg.window - 1]
    new.event = int(bool(cfg.enable) and old.total - older >= cfg.rise and old.total >= cfg.level)
    in_force = bool(old.event and cfg.enable)

    ps = pt = 0
    if not cfg.enable:
        new.state, new.timer, new.step = IDLE, 0, 0
    elif in_force:
        new.state, new.timer, new.step = HOLD, cfg.hold, 0
        ps, pt = cfg.skip, cfg.throttle
    elif old.state == HOLD:
        ps, pt = cfg.skip, cfg.throttle
        if old.timer <= 1:
            new.state, new.timer = RELEASE, cfg.dwell
        else:
            new.timer = old.timer - 1
    elif old.state == RELEASE:
        if old.timer > 1:
            new.timer = old.timer - 1
        elif not em:
            new.step = min(STEP_MAX, old.step + 1)
            if cfg.skip <= new.step and cfg.throttle <= new.step:
                new.state, new.timer, new.step = IDLE, 0, 0
            else:
                new.timer = cfg.dwell
        if new.state == RELEASE:
            ps, pt = max(0, cfg.skip - new.step), max(0, cfg.throttle - new.step)

    new.pre_skip = old.pre_skip if (em and ps < old.pre_skip) else ps
    new.pre_throttle = old.pre_throttle if (em and pt < old.pre_throttle) else pt

    if clear:
        new.events = int(in_force)
    elif in_force:
        new.events = min(COUNT_MAX, old.events + 1)
    return new


class DroopModel:
    """Register state of pmc_cpm and pmc_drp, one call to step() per cycle."""

    def __init__(self) -> None:
        self.reset()

    # ---- Reset --------------------------------------------------------------

    def reset(self) -> None:
        self.code = [CODE_MAX] * NUM_MONITORS
        self.thr_warning = [0] * NUM_CLUSTERS
        self.thr_emergency = [0] * NUM_CLUSTERS
        self.offset = [0] * NUM_MONITORS
        self.ready = 0
        self.read_data = 0
        self.emergency_flag = [0] * NUM_MONITORS
        self.warning_flag = [0] * NUM_MONITORS
        self.calibrated = [CODE_MAX] * NUM_MONITORS
        self.core_live = [CODE_MAX] * NUM_CORES
        self.core_lowest = [CODE_MAX] * NUM_CORES
        self.cluster_live = [CODE_MAX] * NUM_CLUSTERS
        self.cluster_lowest = [CODE_MAX] * NUM_CLUSTERS
        self.clusters = [Cluster() for _ in range(NUM_CLUSTERS)]
        self.throttle = [0] * NUM_CORES
        self.droop_event = 0
        self.predictors = [Predictor() for _ in range(NUM_CLUSTERS)]

    # ---- Combinational values of the current cycle ----------------------------

    def crossing(self) -> tuple[list[int], list[int]]:
        """Emergency and warning compare of the input flops in this cycle."""
        emergency, warning = [], []
        for m in range(NUM_MONITORS):
            c = m // MONITORS_PER_CLUSTER
            cal = calibrate(self.code[m], self.offset[m])
            emergency.append(int(cal <= self.thr_emergency[c]))
            warning.append(int(cal <= self.thr_warning[c]))
        return emergency, warning

    def emergency_now(self) -> list[int]:
        emergency, _ = self.crossing()
        return [
            int(any(emergency[c * MONITORS_PER_CLUSTER:(c + 1) * MONITORS_PER_CLUSTER]))
            for c in range(NUM_CLUSTERS)
        ]

    def skip(self) -> list[int]:
        return [cl.skip for cl in self.clusters]

    def state(self) -> list[int]:
        return [cl.state for cl in self.clusters]

    # ---- One clock edge ------------------------------------------------------------

    def step(self, inp: Inputs) -> None:
        emergency, warning = self.crossing()
        now = [
            int(any(emergency[c * MONITORS_PER_CLUSTER:(c + 1) * MONITORS_PER_CLUSTER]))
            for c in range(NUM_CLUSTERS)
        ]

        # offset table
        take = inp.table_valid and not self.ready
        offset = list(self.offset)
        ready, read_data = 0, self.read_data
        if take:
            ready = 1
            hit = inp.table_address < NUM_MONITORS
            read_data = (self.offset[inp.table_address] & 0xFF) if hit else 0
            if inp.table_write and hit:
                offset[inp.table_address] = signed8(inp.table_data)

        # minima
        calibrated = [calibrate(self.code[m], self.offset[m]) for m in range(NUM_MONITORS)]
        core_live = [min(self.calibrated[2 * k], self.calibrated[2 * k + 1]) for k in range(NUM_CORES)]
        cluster_live = [
            min(self.core_live[c * CORES_PER_CLUSTER:(c + 1) * CORES_PER_CLUSTER])
            for c in range(NUM_CLUSTERS)
        ]
        if inp.min_clear:
            core_lowest = list(core_live)
            cluster_lowest = list(cluster_live)
        else:
            core_lowest = [min(a, b) for a, b in zip(self.core_lowest, core_live)]
            cluster_lowest = [min(a, b) for a, b in zip(self.cluster_lowest, cluster_live)]

        # predictor
        predictors = [
            predictor_step(
                old,
                inp.hints[c * CORES_PER_CLUSTER:(c + 1) * CORES_PER_CLUSTER],
                inp.ddt[c],
                now[c],
                inp.ddt_clear[c],
            )
            for c, old in enumerate(self.predictors)
        ]

        # droop response, merged with the predictor levels
        cfg = inp.drp
        clusters = []
        throttle = [0] * NUM_CORES
        leave_idle = False
        for c, old in enumerate(self.clusters):
            flags = self.emergency_flag[c * MONITORS_PER_CLUSTER:(c + 1) * MONITORS_PER_CLUSTER]
            new = self._cluster_step(old, any(flags), now[c], inp.div_failed[c], cfg,
                                     self.predictors[c].pre_skip, predictors[c].pre_skip)
            leave_idle |= old.state == IDLE and new.state != IDLE
            clusters.append(new)
            droop = max(0, cfg.emergency_throttle - new.eased) if new.state != IDLE else 0
            for j in range(CORES_PER_CLUSTER):
                k = c * CORES_PER_CLUSTER + j
                warned = self.warning_flag[2 * k] or self.warning_flag[2 * k + 1]
                own = max(droop, cfg.warning_throttle if warned else 0)
                merged = max(own, predictors[c].pre_throttle)
                throttle[k] = self.throttle[k] if (now[c] and merged < self.throttle[k]) else merged

        # register update
        self.code = list(inp.codes)
        self.thr_warning = list(inp.warning)
        self.thr_emergency = list(inp.emergency)
        self.offset = offset
        self.ready = ready
        self.read_data = read_data
        self.emergency_flag = emergency
        self.warning_flag = warning
        self.calibrated = calibrated
        self.core_live = core_live
        self.core_lowest = core_lowest
        self.cluster_live = cluster_live
        self.cluster_lowest = cluster_lowest
        self.clusters = clusters
        self.throttle = throttle
        self.droop_event = int(leave_idle)
        self.predictors = predictors

    @staticmethod
    def _cluster_step(old: Cluster, flag: bool, now: int, failed: int, cfg: DrpConfig,
                      in_force: int, pre_skip: int) -> Cluster:
        """in_force is the pre-skip PS of this cycle and pre_skip the next one, PS'."""
        new = Cluster(old.state, old.level, old.peak, old.timer, old.skip, old.eased)
        expired = old.timer <= 1
        if flag:
            base = min(SKIP_MAX, old.peak + cfg.escalate_step) if old.state == RELEASE else old.level
            new.level = max(base, cfg.emergency_level, in_force)
            new.peak = new.level
            new.eased = 0
            new.timer = cfg.hold
            new.state = HOLD
        elif old.state == HOLD:
            if expired:
                new.state = RELEASE
                new.timer = cfg.dwell
            else:
                new.timer = old.timer - 1
        elif old.state == RELEASE:
            if not expired:
                new.timer = old.timer - 1
            elif not now:
                new.level = max(0, old.level - cfg.release_step)
                new.eased = min(EASED_MAX, old.eased + cfg.throttle_step)
                if new.level == 0 and (cfg.throttle_step == 0 or new.eased >= cfg.emergency_throttle):
                    new.state = IDLE
                    new.peak = 0
                    new.eased = 0
                    new.timer = 0
                else:
                    new.timer = cfg.dwell

        candidate = max(new.level, cfg.fallback if failed else 0)
        merged = max(candidate, pre_skip)
        new.skip = old.skip if (now and merged < old.skip) else merged
        return new
