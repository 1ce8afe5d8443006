# =============================================================================
# estimator.py : bit-exact model of telemetry and estimator
# =============================================================================

from __future__ import annotations

import bisect
from dataclasses import dataclass, field
from fractions import Fraction

from .charge import ChargeSums, ClosedCharges
from .evt import NUM_CORES, NUM_EVENTS, Beat, TelemetryModel

# =============================================================================
# Constants
# =============================================================================

NUM_DOMAINS       = 9
NUM_CLUSTERS      = 8
CORES_PER_CLUSTER = 8
NUM_COEFFICIENTS  = NUM_CORES * NUM_EVENTS
NUM_LEAK_POINTS   = 64
UNCORE            = 8

RECIP_NUMERATOR   = 819_200_000_000
QUOTIENT_SHIFT    = 47
PERIOD_CONST      = 11_258_999
VSQ_UNKNOWN       = 47_186
VID_UNKNOWN       = 150
VINV_UNKNOWN      = 36_409

INTERVAL_RESET    = 400
INTERVAL_MIN      = 256
INTERVAL_MAX      = 65_536
DIVIDER_CYCLES    = 40
ENERGY_DELAY      = 7
FILL_DELAY        = 9
PUBLISH_DELAY     = 39
LEAK_SCALE_UNITY  = 0x1000
LATE_POINT_CYCLES = 2

# every coefficient commit answers by b + 211 + 209 * 7, whatever commits
# overlap it, and a reset this soon after a bank flip may cut its copy
COPY_FIRST_FREE   = 51
COPY_NEXT_FREE    = 49
COPY_FIRST_BOUND  = 211
COPY_NEXT_BOUND   = 209
COPY_WINDOW       = COPY_FIRST_BOUND + COPY_NEXT_BOUND * (NUM_CLUSTERS - 1)

POWER_MAX         = (1 << 52) - 1
VID_TOP           = 150
ENERGY_BITS       = 64
NUMBER_MODULO     = 256

def copy_done_window(boundary: int, rank: int) -> tuple[int, int]:
    """Earliest and latest done answer of the rank-th cluster committed at a boundary.

    The earliest is the answer with the RAM port free, the latest the stated
    bound under any records and back-to-back table accesses.
    """
    earliest = boundary + COPY_FIRST_FREE + COPY_NEXT_FREE * rank
    latest = boundary + COPY_FIRST_BOUND + COPY_NEXT_BOUND * rank
    return earliest, latest


def reciprocal(length: int) -> int:
    return RECIP_NUMERATOR // length


def quotient(length: int) -> int:
    """Q(N) = floor(2^47 / N), the per-cycle averaging factor."""
    return (1 << QUOTIENT_SHIFT) // length


def interval_mean(total: int, factor: int) -> int:
    """(S * Q + 2^47) >> 48, the mean of a sum of two range ends over the interval."""
    return (total * factor + (1 << QUOTIENT_SHIFT)) >> (QUOTIENT_SHIFT + 1)


def round_shift(value: int, shift: int) -> int:
    """round(x / 2^s), round half up, for a non-negative integer."""
    assert value >= 0
    return (value + (1 << (shift - 1))) >> shift


def signed12(value: int) -> int:
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


def clamp(value: int, low: int, high: int) -> int:
    return min(max(value, low), high)


# =============================================================================
# Domain pass arithmetic
# =============================================================================


@dataclass(frozen=True)
class LeakAxis:
    temp_base: int
    temp_shift: int
    vid_base: int
    vid_shift: int

    @classmethod
    def decode(cls, word: int) -> "LeakAxis":
        return cls(signed12(word), (word >> 12) & 0xF, (word >> 16) & 0xFF, (word >> 24) & 0x7)


@dataclass(frozen=True)
class AxisPoint:
    low: int
    high: int
    weight: int


def axis_point(position: int, shift: int) -> AxisPoint:
    index = position >> shift
    fraction = position & ((1 << shift) - 1)
    if index >= 7:
        return AxisPoint(7, 7, 0)
    return AxisPoint(index, index + 1, fraction << (16 - shift))


def leak_points(temperature: int, vid: int, axis: LeakAxis) -> tuple[AxisPoint, AxisPoint]:
    temp_position = max(temperature - axis.temp_base, 0)
    vid_position = max(vid - axis.vid_base, 0)
    return axis_point(temp_position, axis.temp_shift), axis_point(vid_position, axis.vid_shift)


def leakage_power(table: list[int] | None, temperature: int, vid: int, axis: LeakAxis, scale: int) -> int:
    """Pleak in 2^-40 W; table None means never committed."""
    if table is None:
        return 0
    temp_point, vid_point = leak_points(temperature, vid, axis)
    wv, wt = vid_point.weight, temp_point.weight

    def row(i: int) -> int:
        low, high = table[8 * i + vid_point.low], table[8 * i + vid_point.high]
        return (low << 16) - low * wv + high * wv

    a_low, a_high = row(temp_point.low), row(temp_point.high)
    b = (a_low << 16) - a_low * wt + a_high * wt
    return round_shift(b * scale, 14)


# ---- Regulating cores -------------------------------------------------------------


def _volts(vid: int) -> Fraction:
    return Fraction(450 + 5 * min(vid, VID_TOP), 1000)


# VV, volts in U1.15, and VT, the sequencer's 1/V in U2.14, over every VID
VOLT_TABLE = [round(_volts(vid) * 2 ** 15) for vid in range(VID_TOP + 1)]
VINV_TABLE = [round(Fraction(2 ** 14) / _volts(vid)) for vid in range(VID_TOP + 1)]


def volt_code(vid: int) -> int:
    return VOLT_TABLE[min(vid, VID_TOP)]


def vinv_code(vid: int) -> int:
    return VINV_TABLE[min(vid, VID_TOP)]


@dataclass(frozen=True)
class CoreSample:
    """Regulating flag G and mean charged code vk of one core over an interval."""

    regulating: bool = False
    vid: int = 0


def core_leak_total(table: list[int] | None, temperature: int, axis: "LeakAxis", scale: int,
                    cores: list[CoreSample]) -> int:
    """LR of one cluster, the sum of PK x VT(vk) over its regulating cores, in 2^-54 W/V."""
    return sum(leakage_power(table, temperature, core.vid, axis, scale) * vinv_code(core.vid)
               for core in cores if core.regulating)


def cluster_dynamic(energies: list[int], cores: list[CoreSample], vsq: int, vinv: int) -> int:
    """D of a cluster domain: bypassed energy at the rail's V squared, regulating energy at V_rail x V_core."""
    bypassed = sum(e for e, core in zip(energies, cores) if not core.regulating)
    regulating = sum(e * volt_code(core.vid) for e, core in zip(energies, cores) if core.regulating)
    return bypassed * vsq + round_shift(regulating * vsq * vinv, 29)


def cluster_leakage(rail_leak: int, cores: list[CoreSample], core_total: int, vid: int) -> int:
    """PL of a cluster domain: the rail leakage of the bypassed cores plus the regulating cores' total."""
    bypassed = sum(1 for core in cores if not core.regulating)
    return round_shift(rail_leak * bypassed, 3) + round_shift(core_total * volt_code(vid), 32)


def interval_time(length: int) -> int:
    """TN, the interval length in 2^-40 s."""
    return round_shift(length * PERIOD_CONST, 12)


@dataclass(frozen=True)
class DomainResult:
    dynamic_sum: int
    dynamic_power: int
    dynamic_energy: int
    leak_power: int
    leak_energy: int
    power: int
    energy: int


def domain_result(dynamic_sum: int, vsq: int, length: int, recip: int, leak: int,
                  scaled: int | None = None) -> DomainResult:
    """Results of one domain; scaled, when given, is D in place of the sum times V squared."""
    if scaled is None:
        scaled = dynamic_sum * vsq
    dynamic_power = round_shift(scaled * recip, 26)
    dynamic_energy = round_shift(scaled, 23)
    leak_energy = round_shift((leak >> 16) * interval_time(length), 32)
    power = min(dynamic_power + leak, POWER_MAX)
    energy = dynamic_energy + leak_energy
    assert energy < 1 << 40, "interval energy out of U8.32"
    return DomainResult(dynamic_sum, dynamic_power, dynamic_energy, leak, leak_energy, power, energy)


def core_energy(coefficients: list[int], deltas: list[int]) -> int:
    return sum(c * d for c, d in zip(coefficients, deltas))


# =============================================================================
# Cycle model of pmc_pwe
# =============================================================================


@dataclass(frozen=True)
class OperatingPoint:
    """oppoint_i of one domain: the known flag and both ends of the rail range."""

    known: bool = False
    vid_low: int = 0
    vsq_low: int = VSQ_UNKNOWN
    vinv_low: int = VINV_UNKNOWN
    vid_high: int = VID_UNKNOWN
    vsq_high: int = VSQ_UNKNOWN
    vinv_high: int = VINV_UNKNOWN

    @classmethod
    def settled(cls, vsq: int, vid: int, vinv: int) -> "OperatingPoint":
        return cls(True, vid, vsq, vinv, vid, vsq, vinv)

    def charged(self) -> tuple[int, int, int]:
        """V squared, VID and 1/V charged for one cycle, each the sum of the two ends."""
        if not self.known:
            return 2 * VSQ_UNKNOWN, 2 * VID_UNKNOWN, 2 * VINV_UNKNOWN
        return self.vsq_low + self.vsq_high, self.vid_low + self.vid_high, self.vinv_low + self.vinv_high


@dataclass
class IntervalSlot:
    """Length, reciprocals and per-domain voltage values stored for one interval.

    The sums are kept for the float model, which takes their plain mean.
    """

    length: int
    recip: int
    vsq: list[int]
    vid: list[int]
    vinv: list[int]
    factor: int = 0
    vsq_sum: list[int] = field(default_factory=list)
    vid_sum: list[int] = field(default_factory=list)
    vinv_sum: list[int] = field(default_factory=list)
    end: int = -1
    # flags and mean codes of the interval, and the regulating cores' leakage with what it was taken at
    cores: list[CoreSample] = field(default_factory=lambda: [CoreSample()] * NUM_CORES)
    charges: ClosedCharges | None = None
    core_leak: list[int] = field(default_factory=lambda: [0] * NUM_CLUSTERS)
    core_leak_inputs: tuple | None = None

    @classmethod
    def from_sums(cls, length: int, recip: int, factor: int, sums: list[list[int]], end: int = -1) -> "IntervalSlot":
        vsq_sum, vid_sum, vinv_sum = ([domain[i] for domain in sums] for i in range(3))
        return cls(length, recip,
                   [interval_mean(v, factor) for v in vsq_sum],
                   [interval_mean(v, factor) for v in vid_sum],
                   [interval_mean(v, factor) for v in vinv_sum],
                   factor, vsq_sum, vid_sum, vinv_sum, end)


@dataclass
class PassInputs:
    """Everything one domain pass read, kept for the float model."""

    interval: int
    boundary: int
    slot: IntervalSlot
    core_energy: list[int]
    temperature: list[int]
    uncore_dyn: int
    axis: LeakAxis
    scale: list[int]
    table: list[int] | None
    results: list[DomainResult] = field(default_factory=list)
    package: int = 0


@dataclass
class EstimatorConfig:
    interval_len: int = INTERVAL_RESET
    tick_len: int = 1
    thermal_len: int = 1
    uncore_dyn: int = 0
    leak_axis: int = 0
    leak_scale: list[int] = field(default_factory=lambda: [LEAK_SCALE_UNITY] * NUM_DOMAINS)
    enable: bool = False


@dataclass
class View:
    """Values that the registers and ports show in one cycle."""

    power: tuple[int, ...]
    package: int
    summed: int
    length: int
    valid_bits: int


class EstimatorModel:
    """pmc_pwe: interval timer, divider, MAC, slots, domain pass and commits.

    The coefficient banks survive reset, as the RAM does.
    """

    unit = "pmc_pwe"
    modelled = True

    def __init__(self) -> None:
        self.banks = [[[None] * 128, [None] * 128] for _ in range(NUM_CLUSTERS)]
        self.reset()

    # ---- reset --------------------------------------------------------------

    def reset(self) -> None:
        # a reset during a background copy leaves its target bank partly written
        for cluster, flipped in getattr(self, "last_flip", {}).items():
            if self.cycle - flipped < COPY_WINDOW:
                self.banks[cluster][1 - self.bank_select[cluster]] = [None] * 128
        self.last_flip: dict[int, int] = {}
        self.cycle = 0
        self.config = EstimatorConfig()

        # timer and divider
        self.next_boundary = INTERVAL_RESET - 1
        self.interval = 0
        self.length = INTERVAL_RESET
        self.recip = reciprocal(INTERVAL_RESET)
        self.factor = quotient(INTERVAL_RESET)
        self.next_length, self.next_recip, self.next_factor = self.length, self.recip, self.factor
        self.number = 0
        self.boundaries = 0
        self.divider_length = INTERVAL_RESET
        self.divider_recip = reciprocal(INTERVAL_RESET)
        self.divider_factor = quotient(INTERVAL_RESET)
        self.divider_busy_until = -1
        self.tick_count = self.thermal_count = 0
        self.tick_len = self.thermal_len = 1
        self.next_tick = self.next_thermal = True
        self.tick = self.thermal = False

        # operating point per interval
        self.oppoint = [OperatingPoint() for _ in range(NUM_DOMAINS)]
        self.sums = [[0, 0, 0] for _ in range(NUM_DOMAINS)]
        self.summed_to = [0] * NUM_DOMAINS
        self.point_since = [0] * NUM_DOMAINS
        self.interval_start = 0
        self.slots: list[IntervalSlot | None] = [None, None]
        self.closed_slot: IntervalSlot | None = None

        # coefficients and leakage
        self.bank_select = [0] * NUM_CLUSTERS
        self.coef_valid = [False] * NUM_CLUSTERS
        self.flips: dict[int, list[int]] = {}
        self.leak_table: list[int] | None = None
        self.leak_shadow = [0] * NUM_LEAK_POINTS
        self.coef_pending = [False] * NUM_CLUSTERS
        self.leak_pending = False
        self.leak_done_cycles: list[int] = []
        self.coef_applied: list[tuple[int, int]] = []

        # core energy slots
        self.energy = [[0, 0] for _ in range(NUM_CORES)]
        self.fresh = [[False, False] for _ in range(NUM_CORES)]
        self.writes: dict[int, list[tuple[int, int, int]]] = {}
        self.ready = True

        # ldo_core_i seen in the current cycle, its sums per interval and the core leakage runs
        self.ldo_regulating = [False] * NUM_CORES
        self.ldo_charge = [0] * NUM_CORES
        self.charge_sums = ChargeSums()
        self.core_leak_runs: dict[int, IntervalSlot] = {}

        # passes and published values
        self.passes: dict[int, tuple[int, int]] = {}
        self.publishes: dict[int, PassInputs] = {}
        self.power = [0] * NUM_DOMAINS
        self.energy_out = [0] * NUM_DOMAINS
        self.package = 0
        self.summed = 0
        self.estimate_number = 0
        self.estimate_valid = False
        self.history: list[PassInputs] = []
        self.enable_history: dict[int, bool] = {}

    # ---- inputs between cycles ----------------------------------------------

    def set_oppoint(self, domain: int, point: OperatingPoint, cycle: int | None = None) -> None:
        """Operating point from the given cycle on, by default the current one.

        A cycle already stepped is charged again, also across the boundary
        just passed, because a request is seen at the ports only after the
        cycle from which it counts.
        """
        if cycle is None or cycle >= self.cycle:
            self._charge(domain, self.cycle)
            self.oppoint[domain] = point
            self.point_since[domain] = self.cycle
            return
        if self.cycle - cycle > LATE_POINT_CYCLES or self.point_since[domain] > cycle:
            raise AssertionError(f"cycle {self.cycle}: domain {domain} point for cycle {cycle} comes too late")
        old = self.oppoint[domain].charged()
        start = max(cycle, self.interval_start)
        self._charge(domain, start)
        self.oppoint[domain] = point
        self.point_since[domain] = cycle
        if cycle < self.interval_start:
            slot = self.closed_slot
            new = point.charged()
            count = self.interval_start - cycle
            sums = [slot.vsq_sum, slot.vid_sum, slot.vinv_sum]
            for index in range(3):
                sums[index][domain] += count * (new[index] - old[index])
            slot.vsq[domain] = interval_mean(slot.vsq_sum[domain], slot.factor)
            slot.vid[domain] = interval_mean(slot.vid_sum[domain], slot.factor)
            slot.vinv[domain] = interval_mean(slot.vinv_sum[domain], slot.factor)

    def _charge(self, domain: int, until: int) -> None:
        """Add the point in force to the interval's sums for the cycles before until."""
        cycles = until - self.summed_to[domain]
        if cycles > 0:
            charged = self.oppoint[domain].charged()
            total = self.sums[domain]
            for index in range(3):
                total[index] += cycles * charged[index]
            self.summed_to[domain] = until

    def write_coefficient(self, address: int, value: int) -> None:
        core, event = divmod(address, NUM_EVENTS)
        cluster = core // CORES_PER_CLUSTER
        shadow = 1 - self.bank_select[cluster]
        self.banks[cluster][shadow][(core % CORES_PER_CLUSTER) * NUM_EVENTS + event] = value & 0xFFFF

    def read_coefficient(self, address: int) -> int | None:
        core, event = divmod(address, NUM_EVENTS)
        cluster = core // CORES_PER_CLUSTER
        shadow = 1 - self.bank_select[cluster]
        return self.banks[cluster][shadow][(core % CORES_PER_CLUSTER) * NUM_EVENTS + event]

    # ---- one cycle -----------------------------------------------------------

    def begin_cycle(self) -> tuple[bool, int, bool, bool]:
        """Apply what becomes visible in this cycle; return the time base."""
        t = self.cycle
        boundary = t == self.next_boundary
        if boundary:
            self.number = self.interval
            self.tick, self.thermal = self.next_tick, self.next_thermal
        else:
            self.tick = self.thermal = False

        # flip of committed coefficient banks
        for cluster in self.flips.pop(t, []):
            self.bank_select[cluster] ^= 1
            self.coef_valid[cluster] = True
            self.last_flip[cluster] = t
            active = self.banks[cluster][self.bank_select[cluster]]
            self.banks[cluster][1 - self.bank_select[cluster]] = list(active)

        # publish
        self.estimate_valid = False
        published = self.publishes.pop(t, None)
        if published is not None:
            self.power = [r.power for r in published.results]
            self.energy_out = [r.energy for r in published.results]
            self.package = published.package
            self.summed = self.estimate_number = published.interval
            self.estimate_valid = self.enable_history.get(t - 1, False)
            self.history.append(published)
        return boundary, self.number, self.tick, self.thermal

    def end_cycle(self, boundary: bool, record, temperatures: list[int]) -> None:
        """record is the accepted record offered to the estimator in this cycle."""
        t = self.cycle
        self.enable_history[t] = self.config.enable
        self.enable_history.pop(t - 64, None)
        decision = t == self.next_boundary - 1

        # record take and MAC
        took = False
        if record is not None:
            if not self.ready:
                raise AssertionError(f"cycle {t}: record offered while the estimator is not ready")
            cluster = record.core // CORES_PER_CLUSTER
            if self.coef_valid[cluster]:
                bank = self.banks[cluster][self.bank_select[cluster]]
                base = (record.core % CORES_PER_CLUSTER) * NUM_EVENTS
                coefficients = bank[base:base + NUM_EVENTS]
                if None in coefficients:
                    raise AssertionError(f"core {record.core} uses a coefficient never written")
                value = core_energy(coefficients, record.deltas)
            else:
                value = 0
            assert value < 1 << 32
            self.writes.setdefault(t + ENERGY_DELAY, []).append((record.core, record.number % 2, value))
            took = True

        # decision cycle: tick, thermal and the next interval length
        if decision:
            self.next_tick, self.tick_count, self.tick_len = self._count(
                self.config.tick_len, self.tick_len, self.tick_count)
            self.next_thermal, self.thermal_count, self.thermal_len = self._count(
                self.config.thermal_len, self.thermal_len, self.thermal_count)
            divider_idle = t > self.divider_busy_until
            if divider_idle and self.divider_length != self.length:
                self.next_length, self.next_recip = self.divider_length, self.divider_recip
                self.next_factor = self.divider_factor
            else:
                self.next_length, self.next_recip, self.next_factor = self.length, self.recip, self.factor

        # reciprocal divider
        wanted = clamp(self.config.interval_len, INTERVAL_MIN, INTERVAL_MAX)
        if t > self.divider_busy_until and wanted != self.divider_length:
            self.divider_length = wanted
            self.divider_recip = reciprocal(wanted)
            self.divider_factor = quotient(wanted)
            self.divider_busy_until = t + DIVIDER_CYCLES

        # charged supply, closed one cycle after the boundary
        closed = self.charge_sums.step(self.ldo_regulating, self.ldo_charge, boundary, self.interval, self.factor)
        if closed is not None:
            slot = self.slots[closed.interval % 2]
            assert slot is not None and slot.end == closed.boundary
            slot.charges = closed
            slot.cores = [CoreSample(flag, code) for flag, code in zip(closed.flags, closed.codes)]

        # boundary
        if boundary:
            self._boundary(t)

        # leakage of the regulating cores of the interval that ended at t - FILL_DELAY
        run = self.core_leak_runs.pop(t, None)
        if run is not None:
            axis = LeakAxis.decode(self.config.leak_axis)
            table = None if self.leak_table is None else list(self.leak_table)
            run.core_leak = [core_leak_total(table, temperatures[c], axis, self.config.leak_scale[c],
                                             run.cores[CORES_PER_CLUSTER * c:CORES_PER_CLUSTER * (c + 1)])
                             for c in range(NUM_CLUSTERS)]
            run.core_leak_inputs = (list(temperatures), axis, list(self.config.leak_scale), table)

        # domain pass
        start = self.passes.pop(t, None)
        if start is not None:
            self._domain_pass(t, start[0], start[1], temperatures)

        # energy writes at the end of the cycle
        for core, parity, value in self.writes.pop(t, []):
            self.energy[core][parity] = value
            self.fresh[core][parity] = True

        self.ready = not took
        self.cycle = t + 1

    @staticmethod
    def _count(wanted: int, length: int, count: int) -> tuple[bool, int, int]:
        wanted = clamp(wanted, 1, 256)
        if wanted != length:
            return True, 0, wanted
        if count == length - 1:
            return True, 0, length
        return False, count + 1, length

    def _boundary(self, t: int) -> None:
        n = self.interval
        for domain in range(NUM_DOMAINS):
            self._charge(domain, t + 1)
        slot = IntervalSlot.from_sums(self.length, self.recip, self.factor, self.sums, t)
        self.slots[n % 2] = self.closed_slot = slot
        self.core_leak_runs[t + FILL_DELAY] = slot
        self.sums = [[0, 0, 0] for _ in range(NUM_DOMAINS)]
        self.interval_start = t + 1

        # commits seen in the boundary cycle
        if self.leak_pending:
            self.leak_table = list(self.leak_shadow)
            self.leak_pending = False
            self.leak_done_cycles.append(t + 1)
        for cluster in range(NUM_CLUSTERS):
            if self.coef_pending[cluster]:
                self.coef_pending[cluster] = False
                self.flips.setdefault(t + 2, []).append(cluster)
                self.coef_applied.append((t, cluster))

        if self.boundaries > 0:
            self.passes[t + FILL_DELAY] = ((n - 1) % NUMBER_MODULO, t)
        self.boundaries += 1

        self.interval = (n + 1) % NUMBER_MODULO
        self.length, self.recip, self.factor = self.next_length, self.next_recip, self.next_factor
        self.next_boundary = t + self.length

    def _domain_pass(self, t: int, interval: int, boundary: int, temperatures: list[int]) -> None:
        parity = interval % 2
        for core in range(NUM_CORES):
            if not self.fresh[core][parity]:
                self.energy[core][parity] = self.energy[core][1 - parity]
            self.fresh[core][parity] = False

        slot = self.slots[parity]
        inputs = PassInputs(
            interval=interval, boundary=boundary, slot=slot,
            core_energy=[self.energy[core][parity] for core in range(NUM_CORES)],
            temperature=list(temperatures), uncore_dyn=self.config.uncore_dyn,
            axis=LeakAxis.decode(self.config.leak_axis), scale=list(self.config.leak_scale),
            table=None if self.leak_table is None else list(self.leak_table))

        for domain in range(NUM_DOMAINS):
            if domain == UNCORE:
                dynamic_sum = inputs.uncore_dyn * slot.length
                leak = leakage_power(inputs.table, inputs.temperature[domain], slot.vid[domain],
                                     inputs.axis, inputs.scale[domain])
                inputs.results.append(domain_result(dynamic_sum, slot.vsq[domain], slot.length, slot.recip, leak))
                continue
            members = slice(CORES_PER_CLUSTER * domain, CORES_PER_CLUSTER * (domain + 1))
            energies, cores = inputs.core_energy[members], slot.cores[members]
            rail_leak = leakage_power(inputs.table, inputs.temperature[domain], slot.vid[domain],
                                      inputs.axis, inputs.scale[domain])
            scaled = cluster_dynamic(energies, cores, slot.vsq[domain], slot.vinv[domain])
            leak = cluster_leakage(rail_leak, cores, slot.core_leak[domain], slot.vid[domain])
            inputs.results.append(domain_result(sum(energies), slot.vsq[domain], slot.length, slot.recip, leak,
                                                scaled))
        inputs.package = sum(r.power for r in inputs.results)
        self.publishes[boundary + PUBLISH_DELAY] = inputs

    # ---- views ----------------------------------------------------------------

    @property
    def valid_bits(self) -> int:
        bits = sum(1 << c for c, valid in enumerate(self.coef_valid) if valid)
        return bits | (int(self.leak_table is not None) << 8)

    def view(self) -> View:
        return View(tuple(self.power), self.package, self.summed, self.length, self.valid_bits)


# =============================================================================
# Ingest, estimator and accounting in one cycle loop
# =============================================================================


class CappingInputModel:
    """pmc_evt, the record FIFO, pmc_pwe and the energy counters of pmc_acc.

    thermal is any object with step(cycle, boundary, thermal) returning the
    nine published domain temperatures held in that cycle.
    """

    def __init__(self, thermal) -> None:
        self.telemetry = TelemetryModel()
        self.estimator = EstimatorModel()
        self.thermal = thermal
        self.reset()

    def reset(self) -> None:
        self.telemetry.reset()
        self.estimator.reset()
        self.fifo: list = []
        self.actions: dict[int, list] = {}
        self.clear_cycles: set[int] = set()
        self.accumulated = [0] * NUM_DOMAINS
        self.accumulated_at: list[tuple[int, tuple[int, ...]]] = [(0, tuple(self.accumulated))]
        self.interrupts: list[tuple[int, int]] = []
        self.boundaries: list[tuple[int, int]] = []
        self.outcomes: list[tuple[int, str, object]] = []
        self.malformed: list[int] = []
        self.gaps: list[int] = []
        self.stale_boundaries: list[int] = []
        self.views: list[tuple[int, tuple]] = []
        self.view_cycles: list[int] = []
        self._last_view = None

    @property
    def cycle(self) -> int:
        return self.estimator.cycle

    def schedule(self, cycle: int, action) -> None:
        """Run action(model) at the start of a cycle not yet processed."""
        if cycle < self.cycle:
            raise AssertionError(f"action for cycle {cycle} after the model reached cycle {self.cycle}")
        self.actions.setdefault(cycle, []).append(action)

    def step(self, beat: Beat | None) -> None:
        estimator = self.estimator
        t = estimator.cycle
        for action in self.actions.pop(t, []):
            action(self)
        boundary, number, tick, thermal = estimator.begin_cycle()
        if boundary:
            self.boundaries.append((t, number))
        self._record_view(t)
        temperatures = self.thermal.step(t, boundary, thermal)

        # event pulses of the previous cycle set interrupt bits in this one
        pulses = (int(self.telemetry.error_event) << 6 | int(self.telemetry.gap_event) << 7
                  | int(self.telemetry.stale_event) << 8)
        if pulses:
            self.interrupts.append((t + 1, pulses))

        result = self.telemetry.step(beat, boundary, number, t in self.clear_cycles)
        if result.outcome is not None:
            self.outcomes.append((t, result.outcome, result.record or result.dropped))
        if result.malformed:
            self.malformed.append(t)
        if result.gap:
            self.gaps.append(t)
        if self.telemetry.stale_event:
            self.stale_boundaries.append(t)

        # FIFO: a record is offered from the cycle after it enters
        offered = self.fifo.pop(0) if self.fifo and estimator.ready else None
        estimator.end_cycle(boundary, offered, temperatures)
        if result.record is not None:
            self.fifo.append(result.record)
        if len(self.fifo) > 2:
            raise AssertionError(f"cycle {t}: record FIFO overflow")

        # energy counters advance in a cycle with ENABLE high
        if estimator.estimate_valid and estimator.config.enable:
            self.accumulated = [(a + e) % (1 << ENERGY_BITS) for a, e in zip(self.accumulated, estimator.energy_out)]
            self.accumulated_at.append((t + 1, tuple(self.accumulated)))

    def _record_view(self, t: int) -> None:
        telemetry = self.telemetry
        counters = tuple(telemetry.state.counters[name] for name in
                         ("accepted", "duplicate", "late", "gap", "malformed"))
        estimator_view = self.estimator.view()
        view = (counters, telemetry.stale_words(), telemetry.collecting, estimator_view)
        if view != self._last_view:
            self.views.append((t, view))
            self.view_cycles.append(t)
            self._last_view = view

    # ---- lookups by cycle ------------------------------------------------------

    def view_at(self, cycle: int):
        """Register-visible state held in the given cycle."""
        index = bisect.bisect_right(self.view_cycles, cycle) - 1
        if index < 0:
            raise KeyError(f"no model state for cycle {cycle}")
        return self.views[index][1]

    def accumulated_before(self, cycle: int) -> tuple[int, ...]:
        """Energy counters at the start of a cycle (the SNAPSHOT copy)."""
        value = self.accumulated_at[0][1]
        for start, counts in self.accumulated_at:
            if start <= cycle:
                value = counts
            else:
                break
        return value

    def interrupt_bits(self, since: int, until: int) -> int:
        """Telemetry interrupt bits set in cycles since..until."""
        bits = 0
        for cycle, value in self.interrupts:
            if since <= cycle <= until:
                bits |= value
        return bits
