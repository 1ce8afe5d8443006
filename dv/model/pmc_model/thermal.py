# =============================================================================
# thermal.py : thermal sensing model at the ports
# =============================================================================

from __future__ import annotations

from collections import deque
from dataclasses import dataclass

SENSORS = 144
DOMAINS = 9
SENSORS_PER_DOMAIN = 16
HISTORY = 8

TEMP_MIN = -2048
TEMP_MAX = 2047
UNITY_GAIN = 0x1000
COUNT_MAX = 0xFFFF_FFFF

# cycles from acceptance, and from a period boundary
FILTER_LATENCY = 7
DOMAIN_LATENCY = 2
BAD_INDEX_LATENCY = 2
PUBLISH_LATENCY = 6


def signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp_temperature(value: int) -> int:
    return min(max(value, TEMP_MIN), TEMP_MAX)


def calibrate(raw: int, gain: int, offset: int) -> int:
    product = (raw & 0xFFF) * (gain & 0xFFFF)
    rounded = (product + 2048) >> 12
    return clamp_temperature(rounded + offset)


def filtered(samples: list[int]) -> int:
    return (sum(samples) + 4) >> 3


@dataclass
class ThermalSettings:
    hot_set: int = 0x320
    hot_clear: int = 0x2F8
    critical: int = 0x3C0
    slope_gain: int = 0
    slope_shift: int = 0


@dataclass
class Published:
    temp: list[int]
    predicted: list[int]
    hot: list[bool]
    hottest: int

    @classmethod
    def at_reset(cls) -> "Published":
        return cls([TEMP_MIN] * DOMAINS, [TEMP_MIN] * DOMAINS, [False] * DOMAINS, TEMP_MIN)

    @property
    def hot_set(self) -> int:
        return sum(1 << d for d, hot in enumerate(self.hot) if hot)


class ThermalModel:
    """pmc_tsn: calibration, filter, domain maxima, period results and the trip."""

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.settings = ThermalSettings()
        self.gain = [UNITY_GAIN] * SENSORS
        self.offset = [0] * SENSORS
        self.history: list[list[int] | None] = [None] * SENSORS
        self.filtered = [TEMP_MIN] * SENSORS
        self.reported = [False] * SENSORS
        self.pending_filter: deque[tuple[int, int, int]] = deque()
        # domain maxima of the last cycles, newest last
        self.domain_history: deque[tuple[list[int], list[bool]]] = deque(maxlen=DOMAIN_LATENCY + 1)
        self.bad_index = 0
        self.bad_pending: deque[int] = deque()
        self.bad_index_event = False
        self.critical = False
        self.critical_event = False
        self.previous = [TEMP_MIN] * DOMAINS
        self.previous_reported = [False] * DOMAINS
        self.published = Published.at_reset()
        self.pending_publish: deque[tuple[int, Published]] = deque()
        self.period = False
        self.hot_event = False
        self.cycle = 0
        self._record_domains()

    # ---- register block side ------------------------------------------------

    def set_register(self, name: str, data: int) -> None:
        settings = self.settings
        if name == "TSN_HOT_SET":
            settings.hot_set = signed(data, 12)
        elif name == "TSN_HOT_CLEAR":
            settings.hot_clear = signed(data, 12)
        elif name == "TSN_CRITICAL":
            settings.critical = signed(data, 12)
        elif name == "TSN_SLOPE":
            settings.slope_gain = data & 0xFFFF
            settings.slope_shift = (data >> 16) & 0xF

    def write_calibration(self, sensor: int, data: int) -> None:
        """Table write seen in the current cycle; records from this cycle on use it."""
        if 0 <= sensor < SENSORS:
            self.gain[sensor] = data & 0xFFFF
            self.offset[sensor] = signed(data >> 16, 12)

    def read_calibration(self, sensor: int) -> int:
        if not 0 <= sensor < SENSORS:
            return 0
        return ((self.offset[sensor] & 0xFFF) << 16) | self.gain[sensor]

    # ---- domain maxima ------------------------------------------------------

    def _record_domains(self) -> None:
        maxima = []
        reported = []
        for d in range(DOMAINS):
            sensors = range(SENSORS_PER_DOMAIN * d, SENSORS_PER_DOMAIN * (d + 1))
            maxima.append(max(self.filtered[s] for s in sensors))
            reported.append(any(self.reported[s] for s in sensors))
        self.domain_history.append((maxima, reported))

    def domain_values(self) -> tuple[list[int], list[bool]]:
        """D[d] and A[d] of the current cycle, from the filtered values two cycles earlier."""
        if len(self.domain_history) <= DOMAIN_LATENCY:
            return [TEMP_MIN] * DOMAINS, [False] * DOMAINS
        return self.domain_history[-1 - DOMAIN_LATENCY]

    # ---- one cycle ----------------------------------------------------------

    def step(self, record: int | None, boundary: bool, clear: bool) -> None:
        """Advance one cycle; record is ths_tdata_i of a transfer accepted in this cycle."""
        t = self.cycle
        maxima, reported = self.domain_values()

        # critical trip
        tripped = self.critical or any(
            reported[d] and maxima[d] >= self.settings.critical for d in range(DOMAINS))

        # period boundary
        if boundary:
            self.pending_publish.append((t + PUBLISH_LATENCY, self._period(maxima, reported)))

        # record intake
        if record is not None:
            sensor = (record >> 16) & 0xFF
            if sensor >= SENSORS:
                self.bad_pending.append(t + 1)
            else:
                self._apply(sensor, calibrate(record & 0xFFF, self.gain[sensor], self.offset[sensor]), t)

        # bad index count, the clear goes first
        count = 0 if clear else self.bad_index
        increment = bool(self.bad_pending) and self.bad_pending[0] == t
        if increment:
            self.bad_pending.popleft()
            count = min(COUNT_MAX, count + 1)

        # next cycle
        self.cycle = t + 1
        self.bad_index = count
        self.bad_index_event = increment
        self.critical_event = tripped and not self.critical
        self.critical = tripped
        while self.pending_filter and self.pending_filter[0][0] == self.cycle:
            _, sensor, value = self.pending_filter.popleft()
            self.filtered[sensor] = value
            self.reported[sensor] = True
        self.period = False
        self.hot_event = False
        if self.pending_publish and self.pending_publish[0][0] == self.cycle:
            _, results = self.pending_publish.popleft()
            self.hot_event = results.hot != self.published.hot
            self.published = results
            self.period = True
        self._record_domains()

    def _apply(self, sensor: int, sample: int, accepted: int) -> None:
        row = self.history[sensor]
        row = [sample] * HISTORY if row is None else [sample] + row[:-1]
        self.history[sensor] = row
        self.pending_filter.append((accepted + FILTER_LATENCY, sensor, filtered(row)))

    def _period(self, maxima: list[int], reported: list[bool]) -> Published:
        settings = self.settings
        shift = 16 + settings.slope_shift
        temp = list(maxima)
        predicted = []
        hot = []
        for d in range(DOMAINS):
            slope = temp[d] - self.previous[d] if (self.previous_reported[d] and reported[d]) else 0
            product = slope * settings.slope_gain
            term = (product + (1 << (shift - 1))) >> shift
            predicted.append(clamp_temperature(temp[d] + term))
            before = self.published.hot[d]
            if not before and temp[d] >= settings.hot_set:
                hot.append(True)
            elif before and temp[d] < settings.hot_clear:
                hot.append(False)
            else:
                hot.append(before)
        self.previous = temp
        self.previous_reported = list(reported)
        return Published(temp, predicted, hot, max(predicted))

    # ---- register reads of the current cycle --------------------------------

    def read(self, name: str) -> int | None:
        if name == "TSN_STATUS":
            return self.published.hot_set | (int(self.critical) << 16)
        if name == "TSN_BAD_INDEX":
            return self.bad_index
        if name.startswith("TSN_DOMAIN_TEMP["):
            d = int(name[len("TSN_DOMAIN_TEMP["):-1])
            return ((self.published.predicted[d] & 0xFFF) << 16) | (self.published.temp[d] & 0xFFF)
        return None
