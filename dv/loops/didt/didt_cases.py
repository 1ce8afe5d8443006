# =============================================================================
# didt_cases.py : di/dt step cases, expected events and figure lines
# =============================================================================

from __future__ import annotations

import sys
from dataclasses import asdict, dataclass
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parents[1] / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap  # noqa: E402

CLUSTERS = 8
CORES_PER_CLUSTER = 8
HINT_MAX = 15

# ---- Plant and monitor settings ---------------------------------------------------
# The plant maps 0.80 V to code 160 at one code per mV, with a spread of -3 to
# +3 codes per monitor. An idle cluster sits at -9 mV and a cluster at full
# issue at -35 mV, or -46 mV when all eight are at full issue, so the warning
# (-60 mV) and emergency (-70 mV) thresholds are met only in a transient.

RESONANCE_CYCLES = 20
EMERGENCY_CODE   = 90
WARNING_CODE     = 100
HINT_LEAD        = 4

SETTLE_CYCLES    = 300
WINDOW_CYCLES    = 1024

# ---- Limit cycle of the droop response -----------------------------------------------
# All eight clusters at full issue with prediction off, held long enough to see
# whether the release lets the rail cross emergency again. Crossings are
# counted from LIMIT_SETTLE cycles after the first one. A crossing every few
# hundred cycles is a limit cycle, and the bound allows at most one crossing
# per cluster in 10,000 cycles.

LIMIT_WINDOW       = 12_500
LIMIT_SETTLE       = 2_000
LIMIT_PER_10K      = 1.0
LIMIT_SHORT_WINDOW = 6_000
LIMIT_SHORT_SETTLE = 1_000

# ---- Predictor registers ------------------------------------------------------------


@dataclass
class Predictor:
    """Fields of DDT_DETECT, DDT_RESPONSE and DDT_TIMING."""

    window: int
    rise: int
    level: int
    throttle: int
    skip: int
    hold: int
    dwell: int

    @classmethod
    def from_words(cls, detect: int, response: int, timing: int) -> "Predictor":
        return cls(window=detect & 0xF, rise=(detect >> 8) & 0x7F, level=(detect >> 16) & 0x7F,
                   throttle=response & 0x7, skip=(response >> 4) & 0xF,
                   hold=timing & 0xFFFF, dwell=(timing >> 16) & 0xFFFF)

    @classmethod
    def recommended(cls) -> "Predictor":
        """The reset values of the register header."""
        return cls.from_words(regmap.PMC_DDT_DETECT_RESET, regmap.PMC_DDT_RESPONSE_RESET,
                              regmap.PMC_DDT_TIMING_RESET)

    def words(self) -> tuple[int, int, int]:
        detect = self.window | self.rise << 8 | self.level << 16
        response = self.throttle | self.skip << 4
        timing = self.hold | self.dwell << 16
        return detect, response, timing

    def text(self) -> str:
        return (f"WINDOW {self.window}, RISE {self.rise}, LEVEL {self.level}, THROTTLE {self.throttle}, "
                f"SKIP {self.skip}, HOLD {self.hold}, DWELL {self.dwell}")


# ---- Cases --------------------------------------------------------------------------


@dataclass
class Case:
    name: str
    label: str
    clusters: list[int]
    hint_idle: int = 0
    hint_full: int = HINT_MAX
    resonance: int = RESONANCE_CYCLES
    prediction: bool = False
    predictor: dict | None = None
    emergency_code: int = EMERGENCY_CODE
    warning_code: int = WARNING_CODE
    settle: int = SETTLE_CYCLES
    window: int = WINDOW_CYCLES
    throttle_step: int | None = None
    limit_settle: int = LIMIT_SETTLE

    def as_dict(self) -> dict:
        return asdict(self)


ONE = [0]
ALL = list(range(CLUSTERS))


def pair(name: str, label: str, clusters: list[int], predictor: Predictor | None = None, **kwargs) -> list[Case]:
    """The same step with prediction off and on."""
    settings = asdict(predictor) if predictor else None
    return [Case(f"{name}_off", f"{label}, prediction off", clusters, prediction=False, predictor=settings, **kwargs),
            Case(f"{name}_on", f"{label}, prediction on", clusters, prediction=True, predictor=settings, **kwargs)]


def scenarios() -> list[Case]:
    return pair("one", "one cluster", ONE) + pair("all", "all eight clusters", ALL)


def limit_cycle(window: int = LIMIT_WINDOW, settle: int = LIMIT_SETTLE) -> list[Case]:
    """All eight clusters held at full issue, prediction off, with the old release and at the reset value."""
    return [Case("limit_step0", "all eight clusters held at full issue, prediction off, DRP_THROTTLE_STEP 0", ALL,
                 window=window, throttle_step=0, limit_settle=settle),
            Case("limit_reset", "all eight clusters held at full issue, prediction off, DRP_THROTTLE_STEP at reset",
                 ALL, window=window, limit_settle=settle)]


def sweeps() -> list[Case]:
    cases = []
    for size in (3, 4, 8, 12):
        cases += pair(f"hint{size}", f"one cluster, hint step 0 to {size}", ONE, hint_full=size)
    for resonance in (10, 40):
        cases += pair(f"res{resonance}_one", f"one cluster, resonance {resonance} cycles", ONE, resonance=resonance)
        cases += pair(f"res{resonance}_all", f"all eight clusters, resonance {resonance} cycles", ALL,
                      resonance=resonance)
    return cases


# ---- Expected events ----------------------------------------------------------------


def expected_events(idle: int, full: int, cycles: int, predictor: Predictor, enable: bool) -> int:
    """Events in force of one cluster under the predictor rules of the
    specification, for a pin sum of idle that steps to full in cycle 0 and
    stays there for the given number of cycles."""
    pins = [idle] * 16 + [full] * cycles
    sums = [pins[max(t - 2, 0)] for t in range(len(pins))]
    count = 0
    for t in range(len(pins) - 1):
        past = sums[t - predictor.window] if t >= predictor.window else idle
        # E_{t+1}
        if enable and sums[t] - past >= predictor.rise and sums[t] >= predictor.level:
            count += 1
    return count


# ---- Figures ------------------------------------------------------------------------


def figures(case: Case, raw: dict) -> dict:
    """Figures of one run over the stepped clusters. The emergency figure
    counts the cycles in which any cluster has a monitor at or below the
    threshold, and the slots are summed over the clusters."""
    clusters = case.clusters
    lowest_uv = min(raw["lowest_uv"][c] for c in clusters)
    record = {
        "droop_mv": -lowest_uv / 1000.0,
        "code": min(raw["lowest_code"][c] for c in clusters),
        "emergency_cycles": raw["emergency_any"],
        "emergency_cluster_cycles": sum(raw["emergency_cycles"][c] for c in clusters),
        "withheld": sum(raw["withheld"][c] for c in clusters) / 128.0,
        "wanted": sum(raw["wanted"][c] for c in clusters) / 128.0,
    }
    record["line"] = (f"didt: {case.label}: deepest droop {record['droop_mv']:.1f} mV (code {record['code']}), "
                      f"{record['emergency_cycles']} cycles at or below emergency, "
                      f"{record['withheld']:.0f} slots withheld (make didt)")
    record.update(crossing_figures(case, raw))
    return record


def crossing_figures(case: Case, raw: dict) -> dict:
    """Emergency crossings per 10,000 cycles and the largest one-cycle rise of the issue.

    A crossing is a cycle in which a cluster's lowest code reaches the
    emergency code after a cycle above it. The rates are per cluster, the
    worst of the stepped clusters, counted after a cluster's first crossing
    and from limit_settle cycles after it. The rise is in issue slots.
    """
    after, late = [], []
    for c in case.clusters:
        first = raw["first_crossing"][c]
        if raw["crossings"][c] == 0:
            continue
        after.append((raw["crossings"][c] - 1) * 10_000 / max(1, case.window - first - 1))
        span = case.window - first - case.limit_settle
        late.append(raw["late_crossings"][c] * 10_000 / span if span > 0 else None)
    record = {
        "crossings": sum(raw["crossings"][c] for c in case.clusters),
        "after_per_10k": max(after) if after else 0.0,
        "late_per_10k": max((value for value in late if value is not None), default=None) if late else 0.0,
        "issue_rise": max(raw["issue_rise"][c] for c in case.clusters) / 128.0,
    }
    late_text = "n/a" if record["late_per_10k"] is None else f"{record['late_per_10k']:.1f}"
    record["crossing_line"] = (f"didt: {case.label}: {record['after_per_10k']:.1f} emergency crossings per 10,000 "
                               f"cycles after the first droop, {late_text} from {case.limit_settle} cycles after it, "
                               f"largest one-cycle rise {record['issue_rise']:.2f} issue slots per cluster "
                               f"(make didt)")
    return record


def limit_verdict(old: dict, new: dict, bound: float = LIMIT_PER_10K) -> str | None:
    """None when the bench sees the old release cycle and the reset release settle, else why not."""
    if old["late_per_10k"] is None or new["late_per_10k"] is None:
        return "the run is too short to count crossings after settling"
    if old["late_per_10k"] <= bound:
        return (f"the old release stays within {bound} crossings per 10,000 cycles "
                f"({old['late_per_10k']:.1f}), so the bench does not see its limit cycle")
    if new["late_per_10k"] > bound:
        return (f"the release at reset keeps a limit cycle: {new['late_per_10k']:.1f} crossings per 10,000 cycles "
                f"after settling, bound {bound} (old release {old['late_per_10k']:.1f})")
    return None


def compare(off: dict, on: dict) -> str | None:
    """None when prediction reduced the deepest droop, else why not."""
    if on["droop_mv"] < off["droop_mv"]:
        return None
    return f"prediction did not reduce the deepest droop ({off['droop_mv']:.1f} mV off, {on['droop_mv']:.1f} mV on)"
