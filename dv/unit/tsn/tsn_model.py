# =============================================================================
# tsn_model.py : cycle model of the thermal sensing unit
# =============================================================================

from __future__ import annotations

import os
from collections import deque
from dataclasses import dataclass, field

# The bench can run the unit at a reduced size. The ports keep the width of
# the full size, and the domains past the count hold their reset values.
NUM_SENSORS = int(os.environ.get("PMC_TSN_SENSORS", "144"))
NUM_DOMAINS = int(os.environ.get("PMC_TSN_DOMAINS", "9"))
PORT_DOMAINS = 9
SENSORS_PER_DOMAIN = 16
SAMPLES = 8
TEMP_MIN = -2048
TEMP_MAX = 2047
GAIN_UNITY = 0x1000
COUNT_MAX = 0xFFFF_FFFF

FILTER_LATENCY = 7
PUBLISH_LATENCY = 6


def signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp_temp(value: int) -> int:
    return min(TEMP_MAX, max(TEMP_MIN, value))


def calibrate(raw: int, gain: int, offset: int) -> int:
    scaled = (raw * gain + 2048) >> 12
    return clamp_temp(scaled + offset)


def mean8(history: list[int]) -> int:
    return (sum(history) + 4) >> 3


@dataclass
class TsnConfig:
    hot_set: int = 0x320
    hot_clear: int = 0x2F8
    critical: int = 0x3C0
    slope_gain: int = 0
    slope_shift: int = 0


@dataclass
class TsnInputs:
    tvalid: int = 0
    tdata: int = 0
    boundary: int = 0
    thermal: int = 0
    table_valid: int = 0
    table_write: int = 0
    table_address: int = 0
    table_data: int = 0
    clear: int = 0
    cfg: TsnConfig = field(default_factory=TsnConfig)


@dataclass
class TsnOutputs:
    tready: int
    table_ready: int
    table_data: int
    crit_trip: int
    bad_index: int
    bad_index_event: int
    critical_event: int
    hot_event: int
    period: int
    hot: list[int]
    temp: list[int]
    predicted: list[int]
    hottest: int


class TsnModel:
    """Cycle model written from the unit's section of the specification."""

    def __init__(self) -> None:
        self.reset()

    # ---- Reset ---------------------------------------------------------------

    def reset(self) -> None:
        self.cycle = 0
        self.gain = [GAIN_UNITY] * NUM_SENSORS
        self.offset = [0] * NUM_SENSORS
        self.history: list[list[int] | None] = [None] * NUM_SENSORS
        self.latest = [TEMP_MIN] * NUM_SENSORS
        self.reported = [False] * NUM_SENSORS
        self.pending: list[tuple[int, int, int]] = []
        reset_view = self._domain_view()
        self.views = deque([reset_view] * 3, maxlen=3)
        self.trip = 0
        self.critical_event = 0
        self.bad_index = 0
        self.bad_index_event = 0
        self.bad_drop_last = False
        self.table_ready = 0
        self.table_data = 0
        self.period = 0
        self.hot = [0] * PORT_DOMAINS
        self.temp = [TEMP_MIN] * PORT_DOMAINS
        self.predicted = [TEMP_MIN] * PORT_DOMAINS
        self.hottest = TEMP_MIN
        self.hot_event = 0
        self.previous = [TEMP_MIN] * NUM_DOMAINS
        self.previous_reported = [False] * NUM_DOMAINS
        self.publish: tuple[int, dict] | None = None
        # observation counters for the tests
        self.forwarded = 0
        self.filled = 0

    def _domain_view(self) -> tuple[list[int], list[bool]]:
        maxima = []
        reported = []
        for d in range(NUM_DOMAINS):
            sensors = range(SENSORS_PER_DOMAIN * d, min(SENSORS_PER_DOMAIN * (d + 1), NUM_SENSORS))
            maxima.append(max((self.latest[s] for s in sensors), default=TEMP_MIN))
            reported.append(any(self.reported[s] for s in sensors))
        return maxima, reported

    # ---- Outputs of the present cycle -----------------------------------------

    def outputs(self, rst_n: int = 1) -> TsnOutputs:
        if not rst_n:
            self.reset()
        return TsnOutputs(
            tready=int(bool(rst_n) and self.cycle % 2 == 0),
            table_ready=self.table_ready,
            table_data=self.table_data,
            crit_trip=self.trip,
            bad_index=self.bad_index,
            bad_index_event=self.bad_index_event,
            critical_event=self.critical_event,
            hot_event=self.hot_event,
            period=self.period,
            hot=list(self.hot),
            temp=list(self.temp),
            predicted=list(self.predicted),
            hottest=self.hottest,
        )

    # ---- One clock edge -------------------------------------------------------

    def step(self, inputs: TsnInputs, rst_n: int = 1) -> None:
        """Advance from the present cycle to the next one."""
        if not rst_n:
            self.reset()
        else:
            self._step(inputs)

    def _step(self, inputs: TsnInputs) -> None:
        t = self.cycle
        cfg = inputs.cfg
        maxima, reported = self.views[0]

        # table bus: answer one cycle after the request, write at its end
        request = inputs.table_valid and not self.table_ready
        if request:
            address = inputs.table_address
            if address < NUM_SENSORS:
                self.table_data = ((self.offset[address] & 0xFFF) << 16) | self.gain[address]
                if inputs.table_write:
                    self.gain[address] = inputs.table_data & 0xFFFF
                    self.offset[address] = signed(inputs.table_data >> 16, 12)
            else:
                self.table_data = 0
        self.table_ready = int(bool(request))

        # record intake
        bad_drop = False
        accept = inputs.tvalid and t % 2 == 0
        if accept:
            sensor = (inputs.tdata >> 16) & 0xFF
            raw = inputs.tdata & 0xFFF
            if sensor >= NUM_SENSORS:
                bad_drop = True
            else:
                sample = calibrate(raw, self.gain[sensor], self.offset[sensor])
                old = self.history[sensor]
                if old is None:
                    new = [sample] * SAMPLES
                    self.filled += 1
                else:
                    new = [sample] + old[: SAMPLES - 1]
                if any(p[1] == sensor and p[0] == t + FILTER_LATENCY - 2 for p in self.pending):
                    self.forwarded += 1
                self.history[sensor] = new
                self.pending.append((t + FILTER_LATENCY, sensor, mean8(new)))

        # bad index count, drop of the previous cycle
        base = 0 if inputs.clear else self.bad_index
        if self.bad_drop_last:
            base = min(base + 1, COUNT_MAX)
        self.bad_index = base
        self.bad_index_event = int(self.bad_drop_last)
        self.bad_drop_last = bad_drop

        # critical trip from the domain view of this cycle
        hit = any(reported[d] and maxima[d] >= cfg.critical for d in range(NUM_DOMAINS))
        self.critical_event = int(hit and not self.trip)
        self.trip = int(self.trip or hit)

        # thermal period boundary
        if inputs.boundary and inputs.thermal:
            self._boundary(t, maxima, reported, cfg)

        # publish
        self.period = 0
        self.hot_event = 0
        if self.publish is not None and self.publish[0] == t + 1:
            result = self.publish[1]
            self.hot_event = int(result["hot"] != self.hot)
            self.hot = result["hot"]
            self.temp = result["temp"]
            self.predicted = result["predicted"]
            self.hottest = result["hottest"]
            self.period = 1
            self.publish = None

        # latest filtered values visible next cycle
        for item in [p for p in self.pending if p[0] == t + 1]:
            self.latest[item[1]] = item[2]
            self.reported[item[1]] = True
            self.pending.remove(item)
        self.views.append(self._domain_view())
        self.cycle = t + 1

    def _boundary(self, t: int, maxima, reported, cfg: TsnConfig) -> None:
        assert self.publish is None, "boundary while a publish is pending"
        shift = 16 + cfg.slope_shift
        predicted = []
        hot = []
        for d in range(NUM_DOMAINS):
            sample = maxima[d]
            if self.previous_reported[d] and reported[d]:
                slope = sample - self.previous[d]
            else:
                slope = 0
            term = (slope * cfg.slope_gain + (1 << (shift - 1))) >> shift
            predicted.append(clamp_temp(sample + term))
            if self.hot[d]:
                hot.append(int(sample >= cfg.hot_clear))
            else:
                hot.append(int(sample >= cfg.hot_set))
        self.previous = list(maxima)
        self.previous_reported = list(reported)
        idle = PORT_DOMAINS - NUM_DOMAINS
        self.publish = (
            t + PUBLISH_LATENCY,
            {
                "hot": hot + [0] * idle,
                "temp": list(maxima) + [TEMP_MIN] * idle,
                "predicted": predicted + [TEMP_MIN] * idle,
                "hottest": max(predicted),
            },
        )
