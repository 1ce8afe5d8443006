# =============================================================================
# lim_model.py : cycle model of the limiter, from its specification
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field, replace

MASK16 = 0xFFFF
FINE = 16
REASON_NONE, REASON_PL1, REASON_PL2, REASON_CURRENT, REASON_THERMAL, REASON_ALERT, REASON_FLOOR = range(7)
LOOP_REASONS = (REASON_PL1, REASON_PL2, REASON_CURRENT, REASON_THERMAL)
DOMAINS = 9

STAGE_AVG = 6        # accumulator value in e+6
STAGE_CURRENT = 12   # status current in e+12
STAGE_ERROR = 12
STAGE_ISSUE = 19
STAGE_TRACK = 20

FINE_POWER = 10      # power loop errors in 2^-17 W, limits in 2^-7 W
MASK26 = (1 << 26) - 1


def sat16(value: int) -> int:
    return min(value, MASK16)


def sat26(value: int) -> int:
    return min(value, MASK26)


@dataclass
class Gain:
    frac: int = 0
    shift: int = 0

    def apply(self, error: int) -> int:
        return (self.frac * error) >> self.shift


@dataclass
class Config:
    pl1: int = 0xFA00
    pl2: int = 0xFA00
    current: int = 0xFA00
    temp: int = 0x348
    alert_level: int = 0x280
    min_budget: int = 0x280
    max_budget: int = 0xFA00
    pl1_alpha: Gain = field(default_factory=lambda: Gain(0x8000, 0))
    pl2_alpha: Gain = field(default_factory=lambda: Gain(0x8000, 0))
    pl2_lead: int = 0         # forecast dead time D in intervals, LIM_PL2_ALPHA[24:21]
    kp: list[Gain] = field(default_factory=lambda: [Gain() for _ in range(4)])
    ki: list[Gain] = field(default_factory=lambda: [Gain() for _ in range(4)])


@dataclass
class Inputs:
    enable: bool = False
    cfg: Config = field(default_factory=Config)
    valid: bool = False
    tick: bool = False
    package_power: int = 0
    power: list[int] = field(default_factory=lambda: [0] * DOMAINS)
    vinv: list[int] = field(default_factory=lambda: [0] * DOMAINS)
    hottest: int = 0          # signed S9.3
    alert: bool = False
    floor_sum: int = 0
    vid_falling: int = 0      # one bit per domain


@dataclass
class Outputs:
    start: bool = False
    alert: bool = False
    budget: int = 0
    reason: int = 0
    floor_bind: bool = False
    alert_active: bool = False
    pl1_average: int = 0
    pl2_average: int = 0
    current: int = 0
    alert_event: bool = False
    floor_event: bool = False


def ewma_step(acc: int, power: int, alpha: Gain) -> int:
    x = power << 8
    d = abs(x - acc)
    prod = d * alpha.frac
    shift = 16 + alpha.shift
    step = (prod >> shift) + (1 if prod & ((1 << shift) - 1) else 0)
    return acc + step if x >= acc else acc - step


def current_of(power: list[int], vinv: list[int]) -> int:
    total = sum((p >> 24) * v for p, v in zip(power, vinv))
    return sat16(total >> 24)


def forecast(fine_average: int, fine_power: int, alpha: Gain, lead: int) -> int:
    """PL2 average after D more intervals at the latest power, U9.17."""
    weight = lead * alpha.frac
    shift = 16 + alpha.shift
    if weight >= 1 << shift:
        return fine_power
    return fine_average + ((weight * (fine_power - fine_average)) >> shift)


def temp_signed(value: int) -> int:
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


class LimModel:
    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.acc = [0, 0]
        self.integ = [0xFFFFFFFF] * 4
        self.out = Outputs()
        self.meta = self.sync = self.prev = False
        self.run_age = None       # cycles since the estimate, None when idle
        self.snap: Inputs | None = None
        self.power_hold: tuple[list[int], list[int]] | None = None
        self.tick_state: dict | None = None
        self.issued_fine = 0
        self.hold = False
        self.current_bound = False    # the current loop gave the result of the last tick pass
        self.passed = False           # a pass has started since reset or since enable was low
        self.bounds = (0, 0, False, 0)  # minimum, alert clamp, floors above minimum, maximum, of cycle t-1

    def emin(self, min_budget: int, floor_sum: int) -> int:
        return max(min_budget, sat16(floor_sum))

    def step(self, i: Inputs) -> Outputs:
        """Take the inputs of cycle t and return the outputs of cycle t+1."""
        o = self.out
        nxt = replace(o, start=False, alert_event=False, floor_event=False)
        edge = self.sync and not self.prev
        nxt.alert_event = edge

        if not i.enable:
            self.acc = [0, 0]
            self.integ = [i.cfg.max_budget << FINE] * 4
            self.run_age = None
            self.passed = False
            self.current_bound = False
            nxt.pl1_average = nxt.pl2_average = 0
        else:
            # averages are published one cycle after the accumulator
            nxt.pl1_average = sat16(self.acc[0] >> 41)
            nxt.pl2_average = sat16(self.acc[1] >> 41)

            age = self.run_age
            snap = self.snap
            issuing_tick = False
            if age is not None:
                if age == 1:
                    self.power_hold = (list(i.power), list(i.vinv))
                if age == STAGE_AVG - 1:
                    self.acc = [ewma_step(self.acc[0], snap.package_power, snap.cfg.pl1_alpha),
                                ewma_step(self.acc[1], snap.package_power, snap.cfg.pl2_alpha)]
                if age == STAGE_CURRENT - 1:
                    nxt.current = current_of(*self.power_hold)
                if age == STAGE_ERROR and snap.tick:
                    self.tick_state = self.tick_compute(snap, i.floor_sum)
                if age == STAGE_ISSUE and snap.tick:
                    issuing_tick = True
                    self.issue_tick(i, nxt, alert=edge)
                if age == STAGE_TRACK and snap.tick:
                    self.track()
                self.run_age = age + 1 if age < STAGE_TRACK else None

            if edge and not issuing_tick:
                self.issue_alert(i, nxt)

            if i.valid:
                self.snap = replace(i)
                self.run_age = 1
                self.hold = bool(i.vid_falling) and self.current_bound

        emin_now = self.emin(i.cfg.min_budget, i.floor_sum)
        self.bounds = (emin_now, max(i.cfg.alert_level, emin_now), sat16(i.floor_sum) > i.cfg.min_budget,
                       i.cfg.max_budget)
        nxt.alert_active = self.meta
        self.prev = self.sync
        self.sync = self.meta
        self.meta = i.alert
        self.out = nxt
        return nxt

    # ---- tick ---------------------------------------------------------------

    def tick_compute(self, snap: Inputs, floor_sum: int) -> dict:
        cfg = snap.cfg
        emin = self.emin(cfg.min_budget, floor_sum)
        high = max(cfg.max_budget, emin)
        low_f, high_f = emin << FINE, high << FINE

        def clamp(value: int) -> int:
            return max(low_f, min(value, high_f))

        # loop measurements in U9.17
        average1 = sat26(self.acc[0] >> 31)
        average2 = sat26(self.acc[1] >> 31)
        latest = sat26(snap.package_power >> 23)
        ahead = forecast(average2, latest, cfg.pl2_alpha, cfg.pl2_lead)

        errors = [
            (cfg.pl1 << FINE_POWER) - average1,
            (cfg.pl2 << FINE_POWER) - ahead,
            (cfg.current - self.out.current) << 4,
            (temp_signed(cfg.temp) - temp_signed(snap.hottest)) << 7,
        ]
        # the PL2 proportional term acts on the average, not on the forecast
        prop_errors = list(errors)
        prop_errors[1] = (cfg.pl2 << FINE_POWER) - average2
        if errors[1] < 0 and prop_errors[1] > 0:
            prop_errors[1] = 0
        limits = (cfg.pl1, cfg.pl2)
        props, integ1, us = [], [], []
        for k in range(4):
            p = cfg.kp[k].apply(prop_errors[k])
            if k < 2 and errors[k] < 0 and self.integ[k] >= high_f:
                p = cfg.kp[k].apply(errors[k])
                i1 = clamp(limits[k] << FINE)
            elif LOOP_REASONS[k] == REASON_CURRENT and errors[k] < 0 and self.hold:
                i1 = clamp(self.integ[k])
            else:
                i1 = clamp(self.integ[k] + cfg.ki[k].apply(errors[k]))
            props.append(p)
            integ1.append(i1)
            us.append(clamp(p + i1))
        smallest, selected = us[0], LOOP_REASONS[0]
        for k in range(1, 4):
            if us[k] <= smallest:
                smallest, selected = us[k], LOOP_REASONS[k]
        return dict(errors=errors, props=props, integ1=integ1, smallest=smallest, selected=selected,
                    max_budget=cfg.max_budget, forecast=ahead)

    def issue_tick(self, i: Inputs, nxt: Outputs, alert: bool = False) -> None:
        """Tick pass; an alert edge in the same cycle makes it an alert pass."""
        t = self.tick_state
        emin_now, aeff, floors_above, _ = self.bounds
        tick_alert = self.sync and (aeff << FINE) <= t["smallest"]
        b = (aeff << FINE) if tick_alert else t["smallest"]
        b = max(b, emin_now << FINE)
        floor_bind = b == (emin_now << FINE) and floors_above
        if floor_bind:
            reason = REASON_FLOOR
        elif tick_alert:
            reason = REASON_ALERT
        elif t["smallest"] < (t["max_budget"] << FINE):
            reason = t["selected"]
        else:
            reason = REASON_NONE
        self.issued_fine = b
        self.current_bound = t["selected"] == REASON_CURRENT and t["smallest"] < (t["max_budget"] << FINE)
        self.publish(nxt, b >> FINE, reason, floor_bind, alert=alert)

    def issue_alert(self, i: Inputs, nxt: Outputs) -> None:
        emin_now, aeff, floors_above, max_budget = self.bounds
        last = self.out.budget if self.passed else max_budget
        budget = max(min(last, aeff), emin_now)
        floor_bind = budget == emin_now and floors_above
        if floor_bind:
            reason = REASON_FLOOR
        elif aeff <= last:
            reason = REASON_ALERT
        else:
            reason = self.out.reason
        self.publish(nxt, budget, reason, floor_bind, alert=True)

    def publish(self, nxt: Outputs, budget: int, reason: int, floor_bind: bool, alert: bool) -> None:
        self.passed = True
        nxt.start = True
        nxt.alert = alert
        nxt.budget = budget
        nxt.reason = reason
        nxt.floor_event = floor_bind and not self.out.floor_bind
        nxt.floor_bind = floor_bind

    def track(self) -> None:
        t = self.tick_state
        for k in range(4):
            value = t["integ1"][k]
            if t["errors"][k] < 0:
                value = min(value, self.issued_fine - t["props"][k])
            self.integ[k] = value
