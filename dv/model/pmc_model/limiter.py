# =============================================================================
# limiter.py : limiter model per estimate and alert
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

INTEGRATOR_RESET = (1 << 32) - 1
FINE_SHIFT = 16
POWER_SHIFT = 10            # power loop errors in 2^-17 W, limits in 2^-7 W
MASK26 = (1 << 26) - 1

REASON_NONE = 0
REASON_PL1 = 1
REASON_PL2 = 2
REASON_CURRENT = 3
REASON_THERMAL = 4
REASON_ALERT = 5
REASON_FLOOR = 6

# loop order in the integrator list, with its reason code
LOOPS = (REASON_PL1, REASON_PL2, REASON_CURRENT, REASON_THERMAL)

# reset values of the alpha and gain registers (the recommended loop settings)
RESET_PL1_ALPHA = 0x000B8000
RESET_PL2_ALPHA = 0x00698000
RESET_GAINS = {
    "pl1_kp": 0x00004000, "pl1_ki": 0x00098000, "pl2_kp": 0x00004000, "pl2_ki": 0x00058000,
    "current_kp": 0x00058000, "current_ki": 0x00068000, "thermal_kp": 0x00028000, "thermal_ki": 0x00068000,
}


def sat16(value: int) -> int:
    return min(value, 0xFFFF)


def sat26(value: int) -> int:
    return min(value, MASK26)


def split_alpha(register: int) -> tuple[int, int]:
    """Fraction and shift of an alpha or gain register."""
    return register & 0xFFFF, (register >> 16) & 0x1F


def lead_of(register: int) -> int:
    """Forecast dead time D in intervals, LIM_PL2_ALPHA[24:21]."""
    return (register >> 21) & 0xF


def to_signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class LimiterConfig:
    pl1: int = 0xFA00
    pl2: int = 0xFA00
    current: int = 0xFA00
    temp: int = 0x348
    alert_level: int = 0x280
    min_budget: int = 0x280
    max_budget: int = 0xFA00
    pl1_alpha: int = RESET_PL1_ALPHA
    pl2_alpha: int = RESET_PL2_ALPHA
    gains: dict[str, int] = field(default_factory=lambda: dict(RESET_GAINS))


@dataclass
class Pass:
    budget: int
    reason: int
    alert: bool
    floor_bind: bool


def ewma_step(average: int, sample: int, alpha_register: int) -> int:
    """One update of a U16.48 accumulator towards sample, rounding away from it."""
    frac, shift = split_alpha(alpha_register)
    difference = abs(sample - average)
    product = difference * frac
    step = (product >> (16 + shift)) + (1 if product % (1 << (16 + shift)) else 0)
    return average + step if sample >= average else average - step


def interval_current(powers: list[int], reciprocals: list[int]) -> int:
    """U10.6 A from U12.40 domain powers and U2.14 reciprocal volts."""
    total = sum((power >> 24) * vinv for power, vinv in zip(powers, reciprocals))
    return sat16(total >> 24)


def forecast(fine_average: int, fine_power: int, alpha_register: int) -> int:
    """PL2 average after D more intervals at the latest power, U9.17 W."""
    frac, shift = split_alpha(alpha_register)
    weight = lead_of(alpha_register) * frac
    if weight >= 1 << (16 + shift):
        return fine_power
    return fine_average + ((weight * (fine_power - fine_average)) >> (16 + shift))


def gain(register: int, error: int) -> int:
    frac, shift = split_alpha(register)
    return (frac * error) >> shift


class LimiterModel:
    """pmc_lim at the level of its budget requests and status."""

    def __init__(self, config: LimiterConfig | None = None) -> None:
        self.config = config or LimiterConfig()
        self.reset()

    def reset(self) -> None:
        self.pl1_accumulator = 0
        self.pl2_accumulator = 0
        self.current = 0
        self.forecast = 0
        self.integrators = [INTEGRATOR_RESET] * len(LOOPS)
        self.last_budget = 0
        self.passed = False
        self.reason = REASON_NONE
        self.floor_bind = False
        self.alert_level = False
        self.current_bound = False

    # ---- enable --------------------------------------------------------------

    def disabled(self) -> None:
        """State held while CTRL.ENABLE is low."""
        self.pl1_accumulator = 0
        self.pl2_accumulator = 0
        self.integrators = [self.config.max_budget << FINE_SHIFT] * len(LOOPS)
        self.passed = False
        self.current_bound = False

    # ---- published values -----------------------------------------------------

    @property
    def pl1_average(self) -> int:
        return sat16(self.pl1_accumulator >> 41)

    @property
    def pl2_average(self) -> int:
        return sat16(self.pl2_accumulator >> 41)

    def effective_minimum(self, floor_sum: int) -> int:
        return max(self.config.min_budget, sat16(floor_sum))

    # ---- one estimate --------------------------------------------------------

    def estimate(self, package_power: int, powers: list[int], reciprocals: list[int], tick: bool,
                 hottest: int, floor_sum: int, issue_floor_sum: int | None = None,
                 vid_falling: int = 0, alert_edge: bool = False) -> Pass | None:
        """Averages, current and, on a tick, the loops and the issued pass.

        package_power is U16.40 W, hottest S9.3 as 12 bits. floor_sum is the
        allocator's floor sum at the loop step, issue_floor_sum at the issue
        step (the same unless a commit falls between them). vid_falling is
        the sequencer's decrease mask in the cycle of the estimate.
        alert_edge marks a synchronized alert edge in the issue cycle, which
        makes the tick pass an alert pass, clamped to the alert level.
        """
        config = self.config
        hold = bool(vid_falling) and self.current_bound
        sample = package_power << 8
        self.pl1_accumulator = ewma_step(self.pl1_accumulator, sample, config.pl1_alpha)
        self.pl2_accumulator = ewma_step(self.pl2_accumulator, sample, config.pl2_alpha)
        self.current = interval_current(powers, reciprocals)
        if not tick:
            return None

        # loop measurements in U9.17 W
        average1 = sat26(self.pl1_accumulator >> 31)
        average2 = sat26(self.pl2_accumulator >> 31)
        ahead = forecast(average2, sat26(package_power >> 23), config.pl2_alpha)
        self.forecast = ahead

        # loop errors
        errors = [
            (config.pl1 << POWER_SHIFT) - average1,
            (config.pl2 << POWER_SHIFT) - ahead,
            (config.current - self.current) << 4,
            (to_signed(config.temp, 12) - to_signed(hottest, 12)) << 7,
        ]
        prop_errors = list(errors)
        prop_errors[1] = (config.pl2 << POWER_SHIFT) - average2
        if errors[1] < 0 and prop_errors[1] > 0:
            prop_errors[1] = 0
        names = ("pl1", "pl2", "current", "thermal")
        limits = (config.pl1, config.pl2)

        # clamp bounds
        emin = self.effective_minimum(floor_sum)
        high = max(config.max_budget, emin)
        low_fine, high_fine = emin << FINE_SHIFT, high << FINE_SHIFT

        def clamp(value: int) -> int:
            return max(low_fine, min(value, high_fine))

        proportional, integrated, proposals = [], [], []
        for index, name in enumerate(names):
            p = gain(config.gains[f"{name}_kp"], prop_errors[index])
            error = errors[index]
            if index < 2 and error < 0 and self.integrators[index] >= high_fine:
                p = gain(config.gains[f"{name}_kp"], error)
                i1 = clamp(limits[index] << FINE_SHIFT)
            elif LOOPS[index] == REASON_CURRENT and error < 0 and hold:
                i1 = clamp(self.integrators[index])
            else:
                i1 = clamp(self.integrators[index] + gain(config.gains[f"{name}_ki"], error))
            proportional.append(p)
            integrated.append(i1)
            proposals.append(clamp(p + i1))

        # min-select, ties to the higher reason code
        smallest = min(proposals)
        selected = max(index for index, u in enumerate(proposals) if u == smallest)

        # issue
        if issue_floor_sum is None:
            issue_floor_sum = floor_sum
        emin_now = self.effective_minimum(issue_floor_sum)
        alert_effective = max(config.alert_level, emin_now)
        if alert_edge:
            self.alert_level = True
        budget_fine = smallest
        if self.alert_level:
            budget_fine = min(smallest, alert_effective << FINE_SHIFT)
        budget_fine = max(budget_fine, emin_now << FINE_SHIFT)
        budget = budget_fine >> FINE_SHIFT

        floor_bind = budget_fine == emin_now << FINE_SHIFT and sat16(issue_floor_sum) > config.min_budget
        if floor_bind:
            reason = REASON_FLOOR
        elif self.alert_level and alert_effective << FINE_SHIFT <= smallest:
            reason = REASON_ALERT
        elif smallest < config.max_budget << FINE_SHIFT:
            reason = LOOPS[selected]
        else:
            reason = REASON_NONE

        # tracking
        for index in range(len(LOOPS)):
            if errors[index] < 0:
                self.integrators[index] = min(integrated[index], budget_fine - proportional[index])
            else:
                self.integrators[index] = integrated[index]

        # every tick issue sets the hold condition, also one turned into an alert pass
        self.current_bound = LOOPS[selected] == REASON_CURRENT and smallest < config.max_budget << FINE_SHIFT
        self.last_budget = budget
        self.passed = True
        self.reason = reason
        self.floor_bind = floor_bind
        return Pass(budget=budget, reason=reason, alert=alert_edge, floor_bind=floor_bind)

    # ---- alert ---------------------------------------------------------------

    def alert_edge(self, floor_sum: int) -> Pass:
        """Alert pass started by a rising edge of the synchronized level.

        Before the first pass since reset or since enable was low, the pass
        starts from the maximum budget.
        """
        self.alert_level = True
        emin_now = self.effective_minimum(floor_sum)
        alert_effective = max(self.config.alert_level, emin_now)
        last = self.last_budget if self.passed else self.config.max_budget
        budget = max(min(last, alert_effective), emin_now)
        floor_bind = budget == emin_now and sat16(floor_sum) > self.config.min_budget
        if floor_bind:
            reason = REASON_FLOOR
        elif alert_effective <= last:
            reason = REASON_ALERT
        else:
            reason = self.reason
        self.last_budget = budget
        self.passed = True
        self.reason = reason
        self.floor_bind = floor_bind
        return Pass(budget=budget, reason=reason, alert=True, floor_bind=floor_bind)

    def alert_release(self) -> None:
        self.alert_level = False
