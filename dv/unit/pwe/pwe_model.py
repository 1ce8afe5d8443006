# =============================================================================
# pwe_model.py : cycle model and float64 reference of the power estimator
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

NUM_DOMAINS = 9
NUM_CLUSTERS = 8
NUM_CORES = 64
NUM_EVENTS = 16

RECIP_NUMERATOR = 819_200_000_000
FACTOR_SHIFT = 47
PERIOD_CONST = 11_258_999
VSQ_UNKNOWN = 47_186
VID_UNKNOWN = 150
VINV_UNKNOWN = 36_409
POWER_MAX = (1 << 52) - 1
N_RESET = 400
N_MIN = 256
N_MAX = 65_536
PASS_START = 9
PUBLISH = 39
DIVIDER_BUSY = 40
COEF_FLIP = 2
RECORD_WRITE = 7


def recip(n: int) -> int:
    return RECIP_NUMERATOR // n


def factor(n: int) -> int:
    return (1 << FACTOR_SHIFT) // n


def clamp(value: int, low: int, high: int) -> int:
    return max(low, min(high, value))


def signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def rounded(value: int, shift: int) -> int:
    return (value + (1 << (shift - 1))) >> shift


# ---- Voltage tables --------------------------------------------------------------

VID_MAX = 150


def exact_volts(vid: int) -> Fraction:
    return Fraction(450 + 5 * min(vid, VID_MAX), 1000)


def half_up(value: Fraction) -> int:
    return (value.numerator * 2 + value.denominator) // (value.denominator * 2)


def volt(vid: int) -> int:
    """VV: V of a VID in U1.15, VIDs above 150 read as 150."""
    return half_up(exact_volts(vid) * 2**15)


def vid_vinv(vid: int) -> int:
    """VT: 1/V of a VID in U2.14, as the P-state table holds it."""
    return min(0xFFFF, half_up(2**14 / exact_volts(vid)))


# ---- Inputs ------------------------------------------------------------------


@dataclass
class LeakAxis:
    temp_base: int = 0  # S9.3 as its 12-bit field
    temp_shift: int = 0
    vid_base: int = 0
    vid_shift: int = 0


@dataclass
class PweConfig:
    interval_len: int = N_RESET
    tick_len: int = 1
    thermal_len: int = 1
    uncore_dyn: int = 0
    axis: LeakAxis = field(default_factory=LeakAxis)
    leak_scale: list[int] = field(default_factory=lambda: [0x1000] * NUM_DOMAINS)


@dataclass
class OpPoint:
    known: int = 0
    vid_low: int = 0
    vsq_low: int = 0
    vinv_low: int = 0
    vid_high: int = 0
    vsq_high: int = 0
    vinv_high: int = 0

    @classmethod
    def settled(cls, known: int, vid: int, vsq: int, vinv: int) -> OpPoint:
        return cls(known, vid, vsq, vinv, vid, vsq, vinv)

    @classmethod
    def moving(cls, low: tuple[int, int, int], high: tuple[int, int, int]) -> OpPoint:
        return cls(1, *low, *high)

    def charged(self) -> tuple[int, int, int]:
        """Sums of the two ends charged for one cycle: V squared, VID, 1/V."""
        if not self.known:
            return 2 * VSQ_UNKNOWN, 2 * VID_UNKNOWN, 2 * VINV_UNKNOWN
        return self.vsq_low + self.vsq_high, self.vid_low + self.vid_high, self.vinv_low + self.vinv_high


def interval_mean(total: int, q: int) -> int:
    """Mean of one range end over an interval from the sum of both ends."""
    return (total * q + (1 << FACTOR_SHIFT)) >> (FACTOR_SHIFT + 1)


def charge_mean(total: int, q: int) -> int:
    """Mean charged VID of a core from the sum of its N charges."""
    return (total * q + (1 << (FACTOR_SHIFT - 1))) >> FACTOR_SHIFT


# ---- Domain pass arithmetic ---------------------------------------------------


def axis_point(position: int, shift: int) -> tuple[int, int, int]:
    point = position >> shift
    frac = position & ((1 << shift) - 1)
    if point >= 7:
        return 7, 7, 0
    return point, point + 1, (frac << (16 - shift)) & 0xFFFF


def leak_power(temp: int, vid: int, axis: LeakAxis, table: list[int], scale: int) -> int:
    pt = max(temp - signed(axis.temp_base, 12), 0)
    i0, i1, wt = axis_point(pt, axis.temp_shift)
    pv = max(vid - axis.vid_base, 0)
    j0, j1, wv = axis_point(pv, axis.vid_shift)

    def row(i: int) -> int:
        low, high = table[8 * i + j0], table[8 * i + j1]
        return (low << 16) - low * wv + high * wv

    a0, a1 = row(i0), row(i1)
    blend = (a0 << 16) - a0 * wt + a1 * wt
    return rounded(blend * scale, 14)


@dataclass
class RunInputs:
    """Flags, mean codes and leakage inputs of one core leakage run."""

    cores: list[tuple[int, int]]  # (regulating, mean code) per core
    temps: list[int]
    axis: LeakAxis
    scales: list[int]
    table: list[int]
    table_valid: bool


def core_leakage(run: RunInputs) -> list[int]:
    """LR per cluster: the regulating cores' leakage times their own 1/V."""
    totals = [0] * NUM_CLUSTERS
    for k, (regulating, vid) in enumerate(run.cores):
        c = k >> 3
        if regulating and run.table_valid:
            leak = leak_power(run.temps[c], vid, run.axis, run.table, run.scales[c])
            totals[c] += leak * vid_vinv(vid)
    return totals


BYPASSED = [(0, 0)] * NUM_CORES


@dataclass
class PassInputs:
    number: int
    tick: int
    energies: list[int]  # 64 core energies after the fill
    n: int
    r: int
    points: list[tuple[int, int, int]]  # (vsq, vid, vinv) per domain
    temps: list[int]
    uncore_dyn: int
    axis: LeakAxis
    scales: list[int]
    table: list[int]
    table_valid: bool
    cores: list[tuple[int, int]] = field(default_factory=lambda: list(BYPASSED))
    run: RunInputs | None = None


@dataclass
class Estimate:
    number: int
    tick: int
    power: list[int]
    energy: list[int]
    vinv: list[int]
    package: int


def released_pass(inputs: PassInputs) -> Estimate:
    """The estimator without LDO control, every core charged at the rail."""
    period = rounded(inputs.n * PERIOD_CONST, 12)
    power, energy = [], []
    for d in range(NUM_DOMAINS):
        vsq, vid, _ = inputs.points[d]
        if d < NUM_CLUSTERS:
            total = sum(inputs.energies[8 * d : 8 * d + 8])
        else:
            total = inputs.uncore_dyn * inputs.n
        scaled = total * vsq
        dyn_power = rounded(scaled * inputs.r, 26)
        dyn_energy = rounded(scaled, 23)
        leak = 0
        if inputs.table_valid:
            leak = leak_power(inputs.temps[d], vid, inputs.axis, inputs.table, inputs.scales[d])
        leak_energy = rounded((leak >> 16) * period, 32)
        power.append(min(dyn_power + leak, POWER_MAX))
        energy.append(dyn_energy + leak_energy)
    return Estimate(
        number=inputs.number,
        tick=inputs.tick,
        power=power,
        energy=energy,
        vinv=[p[2] for p in inputs.points],
        package=sum(power),
    )


def domain_pass(inputs: PassInputs) -> Estimate:
    period = rounded(inputs.n * PERIOD_CONST, 12)
    core_leak = core_leakage(inputs.run) if inputs.run is not None else [0] * NUM_CLUSTERS
    power, energy = [], []
    for d in range(NUM_DOMAINS):
        vsq, vid, vinv = inputs.points[d]
        leak = 0
        if inputs.table_valid:
            leak = leak_power(inputs.temps[d], vid, inputs.axis, inputs.table, inputs.scales[d])
        if d < NUM_CLUSTERS:
            cores = range(8 * d, 8 * d + 8)
            bypassed = [k for k in cores if not inputs.cores[k][0]]
            regulating = [k for k in cores if inputs.cores[k][0]]
            total = sum(inputs.energies[k] for k in bypassed)
            core_volts = sum(inputs.energies[k] * volt(inputs.cores[k][1]) for k in regulating)
            scaled = total * vsq + rounded(core_volts * (vsq * vinv), 29)
            leak = rounded(leak * len(bypassed), 3) + rounded(core_leak[d] * volt(vid), 32)
        else:
            scaled = inputs.uncore_dyn * inputs.n * vsq
        dyn_power = rounded(scaled * inputs.r, 26)
        dyn_energy = rounded(scaled, 23)
        leak_energy = rounded((leak >> 16) * period, 32)
        power.append(min(dyn_power + leak, POWER_MAX))
        energy.append(dyn_energy + leak_energy)
    return Estimate(
        number=inputs.number,
        tick=inputs.tick,
        power=power,
        energy=energy,
        vinv=[p[2] for p in inputs.points],
        package=sum(power),
    )


def float_bilinear(temp: int, vid: int, axis: LeakAxis, table: list[int], scale: int) -> float:
    """Leakage in watts at one temperature and VID, interpolated in float64."""
    entries = np.asarray(table, dtype=np.float64) / 2.0**10
    t = max(np.float64(temp - signed(axis.temp_base, 12)), 0.0) / 2.0**axis.temp_shift
    v = max(np.float64(vid - axis.vid_base), 0.0) / 2.0**axis.vid_shift
    i0 = min(int(np.floor(t)), 7)
    j0 = min(int(np.floor(v)), 7)
    ft = 0.0 if i0 >= 7 else t - i0
    fv = 0.0 if j0 >= 7 else v - j0
    i1, j1 = min(i0 + 1, 7), min(j0 + 1, 7)
    bilinear = (
        (1 - ft) * (1 - fv) * entries[8 * i0 + j0]
        + (1 - ft) * fv * entries[8 * i0 + j1]
        + ft * (1 - fv) * entries[8 * i1 + j0]
        + ft * fv * entries[8 * i1 + j1]
    )
    return bilinear * np.float64(scale) / 2.0**12


def float_volts(vid: int) -> float:
    return 0.45 + 0.005 * min(vid, VID_MAX)


def float_power(inputs: PassInputs) -> np.ndarray:
    """float64 reference of the nine domain powers in watts, with regulating
    cores at their exact reference voltage."""
    result = np.zeros(NUM_DOMAINS, dtype=np.float64)
    rate = 400e6 / np.float64(inputs.n)
    for d in range(NUM_DOMAINS):
        vsq, vid, vinv = inputs.points[d]
        rail_vsq = np.float64(vsq) / 2.0**15
        rail_vinv = np.float64(vinv) / 2.0**14
        rail_leak = 0.0
        if inputs.table_valid:
            rail_leak = float_bilinear(inputs.temps[d], vid, inputs.axis, inputs.table, inputs.scales[d])
        if d >= NUM_CLUSTERS:
            joules = np.float64(inputs.uncore_dyn) * np.float64(inputs.n) * 2.0**-40
            result[d] = joules * rail_vsq * rate + rail_leak
            continue
        dynamic = 0.0
        leak = 0.0
        for k in range(8 * d, 8 * d + 8):
            joules = np.float64(inputs.energies[k]) * 2.0**-40
            regulating, core_vid = inputs.cores[k]
            if not regulating:
                dynamic += joules * rail_vsq * rate
                leak += rail_leak / 8
                continue
            core_volts = float_volts(core_vid)
            dynamic += joules * rail_vsq * core_volts * rail_vinv * rate
            run = inputs.run
            if run is not None and run.table_valid:
                core_leak = float_bilinear(run.temps[d], core_vid, run.axis, run.table, run.scales[d])
                leak += core_leak / 8 * float_volts(vid) / core_volts
        result[d] = dynamic + leak
    return result


# ---- Cycle model ---------------------------------------------------------------


@dataclass
class Outputs:
    boundary: int = 0
    tick: int = 0
    thermal: int = 0
    number: int = 0
    interval_len: int = N_RESET
    domain_valid: int = 0
    leak_done: int = 0
    valid: int = 0
    estimate: Estimate | None = None


class PweModel:
    """Steps once per clock cycle, as the specification describes the unit."""

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.cycle = 0
        # timer
        self.remaining = N_RESET - 1
        self.n = N_RESET
        self.r = recip(N_RESET)
        self.q = factor(N_RESET)
        self.current = 0
        self.number = 0
        self.tick_out = 0
        self.thermal_out = 0
        self.tick_len = 1
        self.tick_count = 0
        self.thermal_len = 1
        self.thermal_count = 0
        self.adopt = None
        # divider
        self.calc_n = N_RESET
        self.calc_r = recip(N_RESET)
        self.calc_q = factor(N_RESET)
        self.busy_last = -1
        self.pending = None
        # operating point per interval
        self.sums = [(0, 0, 0)] * NUM_DOMAINS
        self.points = [[(0, 0, 0)] * NUM_DOMAINS, [(0, 0, 0)] * NUM_DOMAINS]
        self.interval_sums: list[tuple[int, int, list[tuple[int, int, int]]]] = []
        self.rates = [(0, 0), (0, 0)]
        # coefficients
        self.shadow = [[None] * 128 for _ in range(NUM_CLUSTERS)]
        self.active = [[0] * 128 for _ in range(NUM_CLUSTERS)]
        self.coef_valid = [False] * NUM_CLUSTERS
        self.copy_running = [False] * NUM_CLUSTERS
        self.flips: list[tuple[int, int]] = []
        # leakage
        self.leak_table = [0] * 64
        self.leak_valid = False
        self.leak_done_at = None
        # core energies
        self.slots = [[0] * NUM_CORES, [0] * NUM_CORES]
        self.fresh = [[False] * NUM_CORES, [False] * NUM_CORES]
        self.writes: list[tuple[int, int, int, int]] = []
        # charged supply: flags of cycles f..b, charges seen in f+1..b+1
        self.flags = [[False] * NUM_CORES, [False] * NUM_CORES]
        self.charge_sums = [[0] * NUM_CORES, [0] * NUM_CORES]
        self.flag_parity = 0
        self.sum_parity = 0
        self.flag_first = False
        self.sum_first = False
        self.sum_last = False
        self.charge_q = self.q
        self.results = [list(BYPASSED), list(BYPASSED)]
        self.run_parity = 0
        self.run_at = None
        self.run: RunInputs | None = None
        # pass
        self.started = False
        self.pass_at = None
        self.pass_number = 0
        self.pass_tick = 0
        self.publish: list[dict] = []
        self.estimate = Estimate(0, 0, [0] * 9, [0] * 9, [0] * 9, 0)
        self.valid_out = 0
        self.passes: list[tuple[Estimate, PassInputs]] = []

    # ---- table bus, seen as the shadow and active copies --------------------

    def table_write(self, address: int, value: int) -> None:
        cluster, index = address >> 7, address & 127
        self.shadow[cluster][index] = value & 0xFFFF

    def table_read(self, address: int) -> int | None:
        return self.shadow[address >> 7][address & 127]

    def copy_done(self, cluster: int) -> None:
        self.copy_running[cluster] = False

    # ---- one cycle ---------------------------------------------------------

    def step(
        self,
        cfg: PweConfig,
        enable: int,
        oppoints: list[OpPoint],
        temps: list[int],
        coef_commit: list[int],
        coef_done: list[int],
        leak_commit: int,
        leak_table: list[int],
        record: tuple[int, int, list[int]] | None,
        cores: list[tuple[int, int, int]] | None = None,
    ) -> Outputs:
        """Apply cycle t and return the outputs expected in cycle t."""
        t = self.cycle

        # energy writes visible from this cycle
        for entry in [w for w in self.writes if w[0] <= t]:
            _, parity, core, energy = entry
            self.slots[parity][core] = energy
            self.fresh[parity][core] = True
        self.writes = [w for w in self.writes if w[0] > t]

        # coefficient flips visible from this cycle
        for entry in [f for f in self.flips if f[0] <= t]:
            cluster = entry[1]
            self.active[cluster] = list(self.shadow[cluster])
            self.coef_valid[cluster] = True
            self.copy_running[cluster] = True
        self.flips = [f for f in self.flips if f[0] > t]

        # pass start, then the run that starts in the same cycle
        if self.pass_at == t:
            self._start_pass(cfg, temps)
        if self.run_at == t:
            self.run = RunInputs(
                cores=list(self.results[self.run_parity]),
                temps=list(temps),
                axis=LeakAxis(**vars(cfg.axis)),
                scales=list(cfg.leak_scale),
                table=list(self.leak_table),
                table_valid=self.leak_valid,
            )

        # record taken in this cycle
        if record is not None:
            core, number, deltas = record
            cluster = core >> 3
            energy = 0
            if self.coef_valid[cluster]:
                coefs = self.active[cluster]
                base = (core & 7) * 16
                energy = sum(coefs[base + e] * deltas[e] for e in range(NUM_EVENTS))
            self.writes.append((t + RECORD_WRITE + 1, number & 1, core, energy))

        # outputs of this cycle
        boundary = int(self.remaining == 0)
        out = Outputs(
            boundary=boundary,
            tick=self.tick_out,
            thermal=self.thermal_out,
            number=self.number,
            interval_len=self.n,
            domain_valid=sum(1 << c for c in range(NUM_CLUSTERS) if self.coef_valid[c])
            | (int(self.leak_valid) << 8),
            leak_done=int(self.leak_done_at == t),
        )

        # publication, valid when enable was high in the cycle before
        self.valid_out = 0
        for entry in [p for p in self.publish if p["cycle"] == t]:
            self.estimate = entry["estimate"]
            self.valid_out = entry["enable"]
            self.passes.append((entry["estimate"], entry["inputs"]))
        self.publish = [p for p in self.publish if p["cycle"] != t]
        out.valid = self.valid_out
        out.estimate = self.estimate
        for entry in self.publish:
            if entry["cycle"] == t + 1:
                entry["enable"] = int(bool(enable))

        # flags of this cycle's mode, the charge of the cycle before
        driven = cores if cores is not None else [(0, 0, 0)] * NUM_CORES
        flags = self.flags[self.flag_parity]
        for k in range(NUM_CORES):
            flags[k] = (False if self.flag_first else flags[k]) or bool(driven[k][0])
        self.flag_first = False
        if t > 0:
            sums_k = self.charge_sums[self.sum_parity]
            for k in range(NUM_CORES):
                sums_k[k] = (0 if self.sum_first else sums_k[k]) + driven[k][2]
        self.sum_first = False
        if self.sum_last:
            parity = self.sum_parity
            self.results[parity] = [
                (int(self.flags[parity][k]), charge_mean(self.charge_sums[parity][k], self.charge_q))
                for k in range(NUM_CORES)
            ]
            self.sum_parity ^= 1
            self.sum_first = True
            self.sum_last = False

        # operating point sums, boundary cycle included
        sums = []
        for d in range(NUM_DOMAINS):
            charged = oppoints[d].charged()
            sums.append(tuple(total + value for total, value in zip(self.sums[d], charged)))

        # divider, with the values held in this cycle
        idle = t > self.busy_last
        held = (self.calc_n, self.calc_r, self.calc_q)
        request = clamp(cfg.interval_len, N_MIN, N_MAX)

        # decision cycle
        if self.remaining == 1:
            self.adopt = held if idle and held[0] != self.n else None
            self.number = self.current
            t_req = clamp(cfg.tick_len, 1, 256)
            if t_req != self.tick_len or self.tick_count == self.tick_len - 1:
                self.tick_len, self.tick_count, self.tick_out = t_req, 0, 1
            else:
                self.tick_count += 1
                self.tick_out = 0
            h_req = clamp(cfg.thermal_len, 1, 256)
            if h_req != self.thermal_len or self.thermal_count == self.thermal_len - 1:
                self.thermal_len, self.thermal_count, self.thermal_out = h_req, 0, 1
            else:
                self.thermal_count += 1
                self.thermal_out = 0
        else:
            self.tick_out = 0
            self.thermal_out = 0

        if idle and request != held[0]:
            self.calc_n = request
            self.busy_last = t + DIVIDER_BUSY
            self.pending = (recip(request), factor(request))
        if self.pending is not None and t == self.busy_last:
            self.calc_r, self.calc_q = self.pending
            self.pending = None

        # boundary cycle
        if boundary:
            parity = out.number & 1
            self.points[parity] = [
                tuple(interval_mean(total, self.q) for total in sum_d) for sum_d in sums
            ]
            self.rates[parity] = (self.n, self.r)
            self.interval_sums.append((out.number, self.n, sums))
            self.sums = [(0, 0, 0)] * NUM_DOMAINS
            for c in range(NUM_CLUSTERS):
                if coef_commit[c] and not self.copy_running[c] and not coef_done[c]:
                    self.flips.append((t + COEF_FLIP, c))
            if leak_commit:
                self.leak_table = list(leak_table)
                self.leak_valid = True
                self.leak_done_at = t + 1
            self.flag_parity ^= 1
            self.flag_first = True
            self.sum_last = True
            self.charge_q = self.q
            self.run_parity = out.number & 1
            self.run_at = t + PASS_START
            if self.started:
                self.pass_at = t + PASS_START
                self.pass_number = (out.number - 1) & 0xFF
                self.pass_tick = out.tick
            self.started = True
            self.current = (self.current + 1) & 0xFF
            if self.adopt is not None:
                self.n, self.r, self.q = self.adopt
            self.remaining = self.n - 1
        else:
            self.sums = sums
            self.remaining -= 1

        self.cycle += 1
        return out

    def _start_pass(self, cfg: PweConfig, temps: list[int]) -> None:
        m = self.pass_number
        parity = m & 1
        for k in range(NUM_CORES):
            if not self.fresh[parity][k]:
                self.slots[parity][k] = self.slots[1 - parity][k]
        self.fresh[parity] = [False] * NUM_CORES
        n, r = self.rates[parity]
        inputs = PassInputs(
            number=m,
            tick=self.pass_tick,
            energies=list(self.slots[parity]),
            n=n,
            r=r,
            points=list(self.points[parity]),
            temps=list(temps),
            uncore_dyn=cfg.uncore_dyn,
            axis=LeakAxis(**vars(cfg.axis)),
            scales=list(cfg.leak_scale),
            table=list(self.leak_table),
            table_valid=self.leak_valid,
            cores=list(self.results[parity]),
            run=self.run,
        )
        self.publish.append(
            {"cycle": self.cycle + PUBLISH - PASS_START, "estimate": domain_pass(inputs),
             "inputs": inputs, "enable": 0}
        )
