# =============================================================================
# droop.py : droop path model at the ports
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass

from .ddt import PredictorModel

MONITORS = 128
CLUSTERS = 8
CORES = 64
MONITORS_PER_CLUSTER = 16
CORES_PER_CLUSTER = 8

CODE_RESET = 255
MINIMUM_RESET = 255
SKIP_MAX = 15
EASED_MAX = 7
TIMER_MASK = 0xFFFF

IDLE = 0
HOLD = 1
RELEASE = 2


PREDICTOR_SETTINGS = ("DDT_CTRL[", "DDT_DETECT[", "DDT_RESPONSE[", "DDT_TIMING[")


def signed8(value: int) -> int:
    value &= 0xFF
    return value - 0x100 if value & 0x80 else value


# =============================================================================
# Settings as the register block presents them
# =============================================================================


@dataclass
class DroopSettings:
    level: int = 8
    hold: int = 64
    release_step: int = 1
    dwell: int = 16
    escalate: int = 2
    emergency_throttle: int = 4
    warning_throttle: int = 2
    fallback: int = 4
    throttle_step: int = 1

    def copy(self) -> "DroopSettings":
        return DroopSettings(**self.__dict__)


# register name, settings field, mask, shift
DROOP_FIELDS = {
    "DRP_LEVEL":    (("level", 0xF, 0),),
    "DRP_HOLD":     (("hold", 0xFFFF, 0),),
    "DRP_RELEASE":  (("release_step", 0xF, 0),),
    "DRP_DWELL":    (("dwell", 0xFFFF, 0),),
    "DRP_ESCALATE": (("escalate", 0xF, 0),),
    "DRP_THROTTLE": (("emergency_throttle", 0x7, 0), ("warning_throttle", 0x7, 4)),
    "DRP_FALLBACK": (("fallback", 0xF, 0),),
    "DRP_THROTTLE_STEP": (("throttle_step", 0x7, 0),),
}


# =============================================================================
# Monitor unit (pmc_cpm)
# =============================================================================


class MonitorModel:
    """Input flops, calibration, threshold compare and minima of pmc_cpm."""

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        # configuration as presented by the register block
        self.warning_config = [0] * CLUSTERS
        self.emergency_config = [0] * CLUSTERS
        # registered state
        self.code = [CODE_RESET] * MONITORS
        self.offset = [0] * MONITORS
        self.warning_threshold = [0] * CLUSTERS
        self.emergency_threshold = [0] * CLUSTERS
        self.emergency_flags = [False] * MONITORS
        self.warning_flags = [False] * MONITORS
        # Assumption: the calibrated-code register resets to 255, so no minimum below 255 shows after reset
        self.calibrated_q = [CODE_RESET] * MONITORS
        self.core_live = [MINIMUM_RESET] * CORES
        self.core_lowest = [MINIMUM_RESET] * CORES
        self.cluster_live = [MINIMUM_RESET] * CLUSTERS
        self.cluster_lowest = [MINIMUM_RESET] * CLUSTERS
        self._evaluate()

    # ---- register block side ------------------------------------------------

    def set_threshold(self, cluster: int, data: int) -> None:
        self.warning_config[cluster] = data & 0xFF
        self.emergency_config[cluster] = (data >> 8) & 0xFF

    def write_offset(self, monitor: int, data: int) -> None:
        """Offset write taking effect in the cycle after the table request."""
        if 0 <= monitor < MONITORS:
            self.offset[monitor] = signed8(data)
            self._evaluate()

    # ---- combinational values of the current cycle --------------------------

    def _evaluate(self) -> None:
        calibrated = [min(255, max(0, code + offset)) for code, offset in zip(self.code, self.offset)]
        emergency = []
        warning = []
        now = [False] * CLUSTERS
        for monitor, value in enumerate(calibrated):
            cluster = monitor // MONITORS_PER_CLUSTER
            crossing = value <= self.emergency_threshold[cluster]
            emergency.append(crossing)
            warning.append(value <= self.warning_threshold[cluster])
            now[cluster] = now[cluster] or crossing
        self.calibrated = calibrated
        self.emergency_now_flags = emergency
        self.warning_now_flags = warning
        self.emergency_now = now

    # ---- clock edge ---------------------------------------------------------

    def step(self, codes_in: list[int], min_clear: bool) -> None:
        """Edge at the end of the current cycle; codes_in is mon_code_i at that edge."""
        core_live = [min(self.calibrated_q[2 * k], self.calibrated_q[2 * k + 1]) for k in range(CORES)]
        cluster_live = [min(self.core_live[CORES_PER_CLUSTER * c:CORES_PER_CLUSTER * (c + 1)]) for c in range(CLUSTERS)]
        if min_clear:
            self.core_lowest = list(core_live)
            self.cluster_lowest = list(cluster_live)
        else:
            self.core_lowest = [min(a, b) for a, b in zip(self.core_lowest, core_live)]
            self.cluster_lowest = [min(a, b) for a, b in zip(self.cluster_lowest, cluster_live)]
        self.core_live = core_live
        self.cluster_live = cluster_live
        self.calibrated_q = list(self.calibrated)

        self.emergency_flags = list(self.emergency_now_flags)
        self.warning_flags = list(self.warning_now_flags)
        self.warning_threshold = list(self.warning_config)
        self.emergency_threshold = list(self.emergency_config)
        self.code = [code & 0xFF for code in codes_in]
        self._evaluate()

    # ---- register reads -----------------------------------------------------

    def core_minimum(self, core: int) -> int:
        return (self.core_lowest[core] << 8) | self.core_live[core]

    def cluster_minimum(self, cluster: int) -> int:
        return (self.cluster_lowest[cluster] << 8) | self.cluster_live[cluster]


# =============================================================================
# Droop response unit (pmc_drp)
# =============================================================================


class ClusterState:
    __slots__ = ("state", "level", "peak", "timer", "eased", "skip")

    def __init__(self) -> None:
        self.state = IDLE
        self.level = 0
        self.peak = 0
        self.timer = 0
        self.eased = 0
        self.skip = 0


class ResponseModel:
    """Per-cluster state machine, skip ratio and throttles of pmc_drp.

    With released set, the emergency load leaves out the pre-skip in force,
    as the unit behaved before the predictor was merged in.
    """

    def __init__(self, released: bool = False) -> None:
        self.released = released
        self.reset()

    def reset(self) -> None:
        self.settings = DroopSettings()
        self.clusters = [ClusterState() for _ in range(CLUSTERS)]
        self.throttle = [0] * CORES
        self.droop_event = False
        # event counts survive a reset, so a test can report them over its whole run
        if not hasattr(self, "counts"):
            self.counts = {name: 0 for name in ("entry", "escalation", "rehold", "expiry", "step", "blocked", "fallback",
                                                "merge_skip", "load_from_pre_skip", "throttle_step",
                                                "throttle_blocked", "warning_in_release", "idle_from_throttle",
                                                "throttle_held")}
        # cases of the last edge per cluster, named as the counts
        self.events: list[set[str]] = [set() for _ in range(CLUSTERS)]

    def set_register(self, name: str, data: int) -> None:
        for field, mask, shift in DROOP_FIELDS[name]:
            setattr(self.settings, field, (data >> shift) & mask)

    def step(self, emergency: list[bool], warning: list[bool], emergency_now: list[bool], div_failed: list[bool],
             pre_skip: list[int] | None = None, pre_throttle: list[int] | None = None,
             pre_skip_now: list[int] | None = None) -> None:
        """Edge at the end of the current cycle, from the flags of this cycle.

        pre_skip and pre_throttle are the predictor levels PS' and PT' that
        pmc_ddt registers at the same edge. pre_skip_now is PS, the pre-skip
        registered in this cycle, which an emergency loads into the level.
        """
        settings = self.settings
        pre_skip = pre_skip or [0] * CLUSTERS
        pre_throttle = pre_throttle or [0] * CLUSTERS
        pre_skip_now = pre_skip_now or [0] * CLUSTERS
        left_idle = False
        throttle = [0] * CORES
        events: list[set[str]] = []
        for c, cluster in enumerate(self.clusters):
            flag = any(emergency[MONITORS_PER_CLUSTER * c:MONITORS_PER_CLUSTER * (c + 1)])
            now = emergency_now[c]
            state, level, peak, timer, eased = cluster.state, cluster.level, cluster.peak, cluster.timer, cluster.eased
            seen: set[str] = set()

            # emergency and hold
            if flag:
                base = min(SKIP_MAX, peak + settings.escalate) if state == RELEASE else level
                level = max(base, settings.level)
                # the pre-skip in force, not the merged output, which also carries FALLBACK
                if not self.released and pre_skip_now[c] > level:
                    self.counts["load_from_pre_skip"] += 1
                    level = pre_skip_now[c]
                peak = level
                eased = 0
                timer = settings.hold
                if state == IDLE:
                    left_idle = True
                self.counts[{IDLE: "entry", HOLD: "rehold", RELEASE: "escalation"}[state]] += 1
                state = HOLD
            elif state == HOLD:
                if timer <= 1:
                    self.counts["expiry"] += 1
                    state = RELEASE
                    timer = settings.dwell
                else:
                    timer -= 1
            elif state == RELEASE:
                easing = eased < settings.emergency_throttle
                if timer > 1:
                    timer -= 1
                elif now:
                    self.counts["blocked"] += 1
                    if easing and settings.throttle_step:
                        seen.add("throttle_blocked")
                else:
                    self.counts["step"] += 1
                    if easing and settings.throttle_step:
                        seen.add("throttle_step")
                    was_zero = level == 0
                    level = max(0, level - settings.release_step)
                    eased = min(EASED_MAX, eased + settings.throttle_step)
                    if level == 0 and (settings.throttle_step == 0 or eased >= settings.emergency_throttle):
                        if was_zero and easing and settings.throttle_step:
                            seen.add("idle_from_throttle")
                        state, peak, eased, timer = IDLE, 0, 0, 0
                    else:
                        timer = settings.dwell

            # skip ratio, fallback and the predictor merge
            candidate = max(level, settings.fallback if div_failed[c] else 0)
            merged = max(candidate, pre_skip[c])
            skip = cluster.skip if (now and merged < cluster.skip) else merged
            if div_failed[c] and settings.fallback > level:
                self.counts["fallback"] += 1
            if pre_skip[c] > candidate:
                self.counts["merge_skip"] += 1

            # throttle of the cluster's cores, held like the skip ratio while N is set
            droop = max(0, settings.emergency_throttle - eased) if state != IDLE else 0
            for core in range(CORES_PER_CLUSTER * c, CORES_PER_CLUSTER * (c + 1)):
                warned = warning[2 * core] or warning[2 * core + 1]
                level_core = max(droop, settings.warning_throttle if warned else 0)
                if warned and state == RELEASE and eased > 0 and settings.warning_throttle > droop:
                    seen.add("warning_in_release")
                merged_core = max(level_core, pre_throttle[c])
                if now and merged_core < self.throttle[core]:
                    seen.add("throttle_held")
                    merged_core = self.throttle[core]
                throttle[core] = merged_core

            for name in seen:
                self.counts[name] += 1
            events.append(seen)
            cluster.state, cluster.level, cluster.peak, cluster.timer, cluster.eased, cluster.skip = \
                state, level, peak, timer & TIMER_MASK, eased, skip
        self.throttle = throttle
        self.events = events
        self.droop_event = left_idle

    # ---- outputs ------------------------------------------------------------

    @property
    def skip_ratio(self) -> int:
        return sum(cluster.skip << (4 * c) for c, cluster in enumerate(self.clusters))

    @property
    def throttle_vector(self) -> int:
        return sum(level << (3 * k) for k, level in enumerate(self.throttle))

    @property
    def busy(self) -> list[bool]:
        return [cluster.state != IDLE for cluster in self.clusters]

    @property
    def status_word(self) -> int:
        return sum(cluster.state << (2 * c) for c, cluster in enumerate(self.clusters))


# =============================================================================
# Droop path at the ports (pmc_cpm, pmc_ddt and pmc_drp)
# =============================================================================


class DroopPathModel:
    """pmc_cpm, pmc_ddt and pmc_drp, one call of step per clock cycle."""

    def __init__(self, released: bool = False) -> None:
        self.monitor = MonitorModel()
        self.response = ResponseModel(released)
        self.predictor = PredictorModel()
        self.droop_event = False

    def reset(self) -> None:
        self.monitor.reset()
        self.response.reset()
        self.predictor.reset()
        self.droop_event = False

    # ---- configuration, applied in the cycle the unit sees it ---------------

    def set_register(self, name: str, data: int) -> None:
        if name.startswith("CPM_THRESHOLD["):
            self.monitor.set_threshold(int(name[len("CPM_THRESHOLD["):-1]), data)
        elif name in DROOP_FIELDS:
            self.response.set_register(name, data)
        elif name.startswith(PREDICTOR_SETTINGS):
            self.predictor.set_register(name, data)

    def write_offset(self, monitor: int, data: int) -> None:
        self.monitor.write_offset(monitor, data)

    # ---- one cycle ----------------------------------------------------------

    def step(self, codes_in: list[int], div_failed: list[bool] | None = None, min_clear: bool = False,
             hints_in: list[int] | None = None, ddt_clears: int = 0) -> None:
        """Advance from the current cycle to the next one.

        hints_in is issue_hint_i at the edge (zero when not given) and
        ddt_clears the DDT_CLEAR bits completing in this cycle.
        """
        monitor = self.monitor
        emergency_now = monitor.emergency_now
        pre_skip_now = self.predictor.pre_skip
        levels = self.predictor.evaluate(emergency_now)
        self.response.step(monitor.emergency_flags, monitor.warning_flags, emergency_now,
                           div_failed or [False] * CLUSTERS,
                           [level.pre_skip for level in levels], [level.pre_throttle for level in levels],
                           pre_skip_now)
        self.predictor.step(hints_in or [0] * CORES, emergency_now, ddt_clears)
        # the pulse shows in the first cycle a cluster is in hold
        self.droop_event = self.response.droop_event
        monitor.step(codes_in, min_clear)

    # ---- values of the current cycle ----------------------------------------

    @property
    def skip_ratio(self) -> int:
        return self.response.skip_ratio

    @property
    def throttle(self) -> int:
        return self.response.throttle_vector

    @property
    def emergency_now(self) -> list[bool]:
        return self.monitor.emergency_now

    def crossing(self, monitor: int) -> bool:
        """The monitor's input-flop code crosses the emergency threshold in this cycle."""
        return self.monitor.emergency_now_flags[monitor]

    def read(self, name: str) -> int | None:
        """Register value held in the current cycle, or None if not from this path."""
        if name == "DRP_STATUS":
            return self.response.status_word
        if name.startswith("DRP_SKIP["):
            return self.response.clusters[int(name[len("DRP_SKIP["):-1])].skip
        if name.startswith("CPM_CORE_MIN["):
            return self.monitor.core_minimum(int(name[len("CPM_CORE_MIN["):-1]))
        if name.startswith("CPM_CLUSTER_MIN["):
            return self.monitor.cluster_minimum(int(name[len("CPM_CLUSTER_MIN["):-1]))
        return self.predictor.read(name)
