# =============================================================================
# loop_top_tests.py : target 3 runs through the whole top level
# =============================================================================

from __future__ import annotations

import json
import math
import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, Timer

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parents[1] / "common", HERE.parents[1] / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import loop_top_plant as lp  # noqa: E402
import regmap  # noqa: E402
from loop_top_plant import BUDGET_LSB_W, DOMAINS, Span  # noqa: E402
from pmc_model.limiter import ewma_step, sat16  # noqa: E402

RUN = os.environ.get("LOOP_TOP_RUN", "held_25")
LDO = RUN.startswith("ldo_")
TRIMMED = RUN.startswith("trim_") or LDO
RESULTS = Path(os.environ.get("LOOP_TOP_RESULTS", "loop_top_results.json"))
SEED = int(os.environ.get("PMC_SEED", "1"))
PERIOD_PS = 2500
COMMIT_LIMIT = 200_000
POWER_LSB_W = 2.0 ** -32
PACKAGE_LSB_W = 2.0 ** -40

SAMPLES = (regmap.PMC_PWE_PACKAGE_LO, regmap.PMC_PWE_PACKAGE_HI, regmap.PMC_PWE_STATUS,
           regmap.PMC_LIM_PL1_AVERAGE, regmap.PMC_LIM_PL2_AVERAGE, regmap.PMC_LIM_BUDGET,
           regmap.PMC_LIM_STATUS, regmap.PMC_BUD_BUDGET,
           *(regmap.PMC_BUD_GRANT(d) for d in range(DOMAINS)),
           *(regmap.PMC_SEQ_STATE(d) for d in range(DOMAINS)))
GRANT_WORD = 8
STATE_WORD = GRANT_WORD + DOMAINS
ENTRY_MASK = 0x1F


# LDO registers at the offsets of the register specification
LDO_BASES = {"LOWERED": 0xD40, "RAISED": 0xD60, "BACKOFFS": 0xD80, "TRANSFERS": 0xDA0, "DROPOUT": 0xDC0,
             "BOOSTS": 0xDE0, "CORE": 0xE00, "CTRL": 0xF00, "LIMIT": 0xF20, "TARGET": 0xF40, "LOOP": 0xF60,
             "FAULT": 0xF80, "BOOST": 0xFC0}
LDO_COUNTS = ("LOWERED", "RAISED", "BACKOFFS", "TRANSFERS", "DROPOUT", "BOOSTS")

# boost at the reset values with ENABLE set
BOOST_WINDOW = 2
BOOST_THRESHOLD = 4
BOOST_HOLD = 32
BOOST_RESET = BOOST_WINDOW << 8 | BOOST_THRESHOLD << 16 | BOOST_HOLD << 24
BOOST_RECOMMENDED = BOOST_RESET | 1


def ldo_address(name: str, index: int) -> int:
    address = LDO_BASES[name] + 4 * index
    header = getattr(regmap, f"PMC_LDO_{name}", None)
    if header is not None and header(index) != address:
        raise AssertionError(f"pmc_regs.h gives LDO_{name}[{index}] at 0x{header(index):03X}, the "
                             f"specification at 0x{address:03X}")
    return address


def pack(values, bits: int) -> int:
    return sum((int(v) & ((1 << bits) - 1)) << (bits * i) for i, v in enumerate(values))


def unpack(word: int, bits: int, count: int) -> list[int]:
    return [(word >> (bits * i)) & ((1 << bits) - 1) for i in range(count)]


# ---- Bench -------------------------------------------------------------------------------


@dataclass
class Record:
    """One interval's sample, taken after its estimate's tick pass started."""

    estimate_w: float
    number: int
    pl1_average: int
    pl2_average: int
    budget: int
    reason: int
    true_w: float
    hottest_c: float
    grants: list[int] = field(default_factory=list)
    target: list[int] = field(default_factory=list)
    applied: list[int] = field(default_factory=list)
    rail_requests: int = 0
    divider_requests: int = 0
    rails: list[int] = field(default_factory=list)


@dataclass
class Log:
    records: list[Record] = field(default_factory=list)
    marks: dict[str, int] = field(default_factory=dict)


class Bench:
    def __init__(self, dut) -> None:
        self.dut = dut
        self.log = Log()
        self.true_by_number: dict[int, float] = {}
        self.enabled = False
        self.pl1_accumulator = 0
        self.pl2_accumulator = 0
        self.failures: list[str] = []
        self.trim: dict = {}

    # ---- register access ---------------------------------------------------------------

    async def access(self, write: bool, address: int, data: int = 0) -> tuple[int, bool]:
        dut = self.dut
        dut.host_write_i.value = int(write)
        dut.host_addr_i.value = address
        dut.host_wdata_i.value = data & 0xFFFF_FFFF
        dut.host_req_i.value = 1 - int(dut.host_req_i.value)
        await RisingEdge(dut.host_done_o)
        return int(dut.host_rdata_o.value), bool(int(dut.host_error_o.value))

    async def write(self, address: int, data: int) -> None:
        _, error = await self.access(True, address, data)
        assert not error, f"write 0x{address:04X} = 0x{data:X} ended with PSLVERR"

    async def read(self, address: int) -> int:
        data, error = await self.access(False, address)
        assert not error, f"read 0x{address:04X} ended with PSLVERR"
        return data

    async def wait_clear(self, address: int, mask: int) -> None:
        for _ in range(COMMIT_LIMIT // 64):
            if not await self.read(address) & mask:
                return
            await Timer(64 * PERIOD_PS, unit="ps")
        raise AssertionError(f"commit 0x{mask:X} at 0x{address:04X} still pending")

    # ---- set-up ------------------------------------------------------------------------

    def drive_plant(self, level: float) -> None:
        dut = self.dut
        dut.level_i.value = pack([round(level * 16384)] * lp.CLUSTERS, 16)
        dut.cluster_noise_i.value = round(lp.CLUSTER_NOISE * 65536)
        dut.core_noise_i.value = round(lp.CORE_NOISE * 65536)
        dut.seed_i.value = 0x9E37_79B9_7F4A_7C15 ^ SEED
        dut.rate_i.value = pack(lp.RATE_CODES, 16)
        dut.coef_i.value = pack(lp.COEFS, 16)
        dut.uncore_dyn_i.value = lp.UNCORE_DYN
        dut.leak_i.value = pack(lp.leak_table(), 16)
        dut.leak_scale_i.value = pack(lp.LEAK_SCALE, 16)
        dut.leak_axis_i.value = lp.LEAK_AXIS
        dut.ambient_i.value = round(lp.AMBIENT_C * 65536)
        dut.resistance_i.value = pack([round(r * 4096) for r in lp.RESISTANCE_C_PER_W], 16)
        dut.thermal_gain_i.value = lp.THERMAL_GAIN
        dut.step_cycles_i.value = lp.STEP_CYCLES
        dut.settle_cycles_i.value = lp.SETTLE_CYCLES
        dut.initial_vid_i.value = lp.INITIAL_VID
        dut.divider_delay_i.value = lp.DIVIDER_DELAY
        dut.initial_divider_i.value = lp.INITIAL_DIVIDER
        dut.sample_addr_i.value = pack(SAMPLES, 16)
        tables = lp.pstate_tables()[:lp.CLUSTERS]
        dut.table_vid_i.value = pack([row.vid for rows in tables for row in rows], 8)
        dut.table_divider_i.value = pack([row.divider for rows in tables for row in rows], 8)
        dut.margin_i.value = pack(lp.MARGIN_STEPS, 8)
        dut.margin_base_i.value = lp.MARGIN_BASE
        dut.margin_slope_i.value = lp.MARGIN_SLOPE
        dut.margin_noise_i.value = lp.MARGIN_NOISE
        dut.ldo_plant_i.value = int(LDO)
        dut.ldo_leg_i.value = lp.ldo_leg_code()
        dut.core_spread_i.value = pack(lp.CORE_SPREAD_QUARTERS if LDO else [0] * lp.CORES_PER_CLUSTER, 8)
        dut.hint_full_i.value = round(lp.FULL * 16384)
        dut.emergency_code_i.value = lp.EMERGENCY_CODE
        dut.boost_count_i.value = 0
        dut.boost_window_i.value = BOOST_WINDOW
        dut.boost_threshold_i.value = BOOST_THRESHOLD

    def set_level(self, level: float) -> None:
        self.dut.level_i.value = pack([round(level * 16384)] * lp.CLUSTERS, 16)

    async def start(self, pl1_w: float, pl2_w: float) -> None:
        dut = self.dut
        dut.rst_ni.value = 0
        dut.plant_rst_ni.value = 0
        dut.host_req_i.value = 0
        dut.host_write_i.value = 0
        dut.host_addr_i.value = 0
        dut.host_wdata_i.value = 0
        self.drive_plant(lp.FULL)
        await Timer(10 * PERIOD_PS, unit="ps")
        dut.plant_rst_ni.value = 1
        await Timer(10 * PERIOD_PS, unit="ps")
        dut.rst_ni.value = 1
        await Timer(10 * PERIOD_PS, unit="ps")
        await self.program(pl1_w, pl2_w)

    async def program(self, pl1_w: float, pl2_w: float) -> None:
        await self.write(regmap.PMC_PWE_INTERVAL, lp.INTERVAL)
        await self.write(regmap.PMC_PWE_TICK, lp.TICK)
        await self.write(regmap.PMC_PWE_THERMAL, lp.THERMAL_PERIOD)

        # estimator tables
        for core in range(lp.CLUSTERS * lp.CORES_PER_CLUSTER):
            for event, coef in enumerate(lp.COEFS):
                await self.write(regmap.PMC_COEF(core, event), coef)
        await self.write(regmap.PMC_PWE_UNCORE_DYN, lp.UNCORE_DYN)
        await self.write(regmap.PMC_PWE_LEAK_AXIS, lp.LEAK_AXIS)
        for domain, scale in enumerate(lp.LEAK_SCALE):
            await self.write(regmap.PMC_PWE_LEAK_SCALE(domain), scale)
        for index, entry in enumerate(lp.leak_table()):
            await self.write(regmap.PMC_LEAK(index), entry)

        # P-state and budget tables
        for domain, rows in enumerate(lp.pstate_tables()):
            for entry, row in enumerate(rows):
                word0, word1 = row.words()
                await self.write(regmap.PMC_PSTATE_W0(domain, entry), word0)
                await self.write(regmap.PMC_PSTATE_W1(domain, entry), word1)
        for domain in range(DOMAINS):
            await self.write(regmap.PMC_BUD_WEIGHT(domain), lp.WEIGHTS[domain])
            await self.write(regmap.PMC_BUD_CAP(domain), lp.CAP)
            await self.write(regmap.PMC_BUD_FLOOR(domain), lp.FLOOR)
            await self.write(regmap.PMC_SEQ_REQUEST(domain), lp.REQUEST)

        await self.write(regmap.PMC_GLB_COEF_COMMIT, 0xFF)
        await self.write(regmap.PMC_GLB_PST_COMMIT, 0x1FF)
        await self.write(regmap.PMC_GLB_TBL_COMMIT, regmap.PMC_TBL_LEAK | regmap.PMC_TBL_BUDGET)
        await self.wait_clear(regmap.PMC_GLB_COEF_COMMIT, 0xFF)
        await self.wait_clear(regmap.PMC_GLB_PST_COMMIT, 0x1FF)
        await self.wait_clear(regmap.PMC_GLB_TBL_COMMIT, 0x3)
        valid = await self.read(regmap.PMC_GLB_TABLE_VALID)
        assert valid == (1 << 19) - 1, f"TABLE_VALID 0x{valid:05X}: a table commit was not done"

        # monitor thresholds in both modes, trimming on every cluster in the trimmed one
        for cluster in range(lp.CLUSTERS):
            await self.write(regmap.PMC_CPM_THRESHOLD(cluster), lp.WARNING_CODE | lp.EMERGENCY_CODE << 8)
        if TRIMMED:
            await self.program_trim()
        if LDO:
            await self.program_ldo()

        # limiter
        await self.set_limits(pl1_w, pl2_w)
        await self.write(regmap.PMC_LIM_CURRENT, 0xFFFF)
        await self.write(regmap.PMC_LIM_TEMP, round(lp.TEMP_LIMIT_C * 8))
        await self.write(regmap.PMC_LIM_MIN_BUDGET, lp.limit_code(lp.MIN_BUDGET_W))
        await self.write(regmap.PMC_LIM_ALERT_LEVEL, lp.limit_code(lp.MIN_BUDGET_W))
        await self.write(regmap.PMC_LIM_MAX_BUDGET, lp.limit_code(lp.MAX_BUDGET_W))
        await self.write(regmap.PMC_LIM_PL2_ALPHA, lp.code_register(lp.PL2_ALPHA, lp.PL2_LEAD))
        for address, code in ((regmap.PMC_LIM_PL1_ALPHA, lp.PL1_ALPHA),
                              (regmap.PMC_LIM_PL1_KP, lp.PL1_KP), (regmap.PMC_LIM_PL1_KI, lp.PL1_KI),
                              (regmap.PMC_LIM_PL2_KP, lp.PL2_KP), (regmap.PMC_LIM_PL2_KI, lp.PL2_KI),
                              (regmap.PMC_LIM_THERMAL_KP, lp.THERMAL_KP),
                              (regmap.PMC_LIM_THERMAL_KI, lp.THERMAL_KI)):
            await self.write(address, lp.code_register(code))

    async def program_trim(self) -> None:
        for cluster in range(lp.CLUSTERS):
            # the limit is refused until the sequencer reports the cluster untrimmed
            for _ in range(COMMIT_LIMIT // 64):
                _, error = await self.access(True, regmap.PMC_VTR_LIMIT(cluster), lp.TRIM_LIMIT)
                if not error:
                    break
                await Timer(64 * PERIOD_PS, unit="ps")
            else:
                raise AssertionError(f"VTR_LIMIT[{cluster}] write still refused")
            await self.write(regmap.PMC_VTR_TARGET(cluster),
                             lp.TRIM_LOWER << regmap.PMC_VTR_LOWER_LSB | lp.TRIM_UPPER << regmap.PMC_VTR_UPPER_LSB)
            await self.write(regmap.PMC_VTR_WINDOW(cluster),
                             lp.TRIM_WINDOW << regmap.PMC_VTR_WINDOW_LSB | lp.TRIM_BACKOFF << regmap.PMC_VTR_BACKOFF_LSB
                             | lp.TRIM_HOLDOFF << regmap.PMC_VTR_HOLDOFF_LSB)
            await self.write(regmap.PMC_VTR_CTRL(cluster), regmap.PMC_VTR_CTRL_ENABLE)
            limit = await self.read(regmap.PMC_VTR_LIMIT(cluster))
            assert limit == lp.TRIM_LIMIT, f"VTR_LIMIT[{cluster}] reads {limit}"

    async def program_ldo(self) -> None:
        loop = lp.LDO_COARSE | lp.LDO_RAMP << 8 | lp.LDO_FLOOR << 16 | lp.LDO_HOLDOFF << 24
        for cluster in range(lp.CLUSTERS):
            await self.write(ldo_address("LIMIT", cluster), lp.LDO_LIMIT)
            await self.write(ldo_address("TARGET", cluster), lp.LDO_LOWER | lp.LDO_UPPER << 8)
            await self.write(ldo_address("LOOP", cluster), loop)
            await self.write(ldo_address("CTRL", cluster), 1 | 0xFF << 8)
            limit = await self.read(ldo_address("LIMIT", cluster))
            assert limit == lp.LDO_LIMIT, f"LDO_LIMIT[{cluster}] reads {limit}"

        # boost on every cluster, from its reset value
        for cluster in range(lp.CLUSTERS):
            boost = await self.read(ldo_address("BOOST", cluster))
            assert boost == BOOST_RESET, f"LDO_BOOST[{cluster}] resets to 0x{boost:08X}"
            await self.write(ldo_address("BOOST", cluster), BOOST_RECOMMENDED)
            boost = await self.read(ldo_address("BOOST", cluster))
            assert boost == BOOST_RECOMMENDED, f"LDO_BOOST[{cluster}] reads 0x{boost:08X}"
        self.dut.boost_count_i.value = 1

    async def set_limits(self, pl1_w: float, pl2_w: float) -> None:
        """Both limits between two samples, so the same estimate sees both."""
        await self.write(regmap.PMC_LIM_PL1, lp.limit_code(pl1_w))
        await self.write(regmap.PMC_LIM_PL2, lp.limit_code(pl2_w))

    async def enable(self) -> None:
        await self.interval(record=False)
        await self.write(regmap.PMC_GLB_CTRL, regmap.PMC_CTRL_ENABLE)
        self.enabled = True

    # ---- intervals ------------------------------------------------------------------------

    async def interval(self, record: bool = True) -> None:
        """Wait for the next sample and log it against the plant's true power."""
        dut = self.dut
        await RisingEdge(dut.sample_done_o)
        words = unpack(int(dut.sample_o.value), 32, len(SAMPLES))
        package = words[0] | (words[1] & 0xFF_FFFF) << 32
        number = words[2] & 0xFF
        powers = unpack(int(dut.power_o.value), 64, DOMAINS)
        true_number = int(dut.power_number_o.value)
        self.true_by_number[true_number] = sum(powers) * POWER_LSB_W
        temps = [t - (1 << 32) if t >> 31 else t for t in unpack(int(dut.temp_o.value), 32, DOMAINS)]
        if number != (true_number - 1) % 256:
            self.failures.append(f"sample holds interval {number}, plant last closed {true_number}")
        if not (record and self.enabled):
            return

        # the published averages against the reference model's accumulators
        sample = package << 8
        self.pl1_accumulator = ewma_step(self.pl1_accumulator, sample, lp.code_register(lp.PL1_ALPHA))
        self.pl2_accumulator = ewma_step(self.pl2_accumulator, sample, lp.code_register(lp.PL2_ALPHA))
        want = (sat16(self.pl1_accumulator >> 41), sat16(self.pl2_accumulator >> 41))
        got = (words[3] & 0xFFFF, words[4] & 0xFFFF)
        if got != want and len(self.failures) < 20:
            self.failures.append(f"interval {len(self.log.records)}: averages {got}, model {want}")

        self.log.records.append(Record(
            estimate_w=package * PACKAGE_LSB_W, number=number, pl1_average=got[0], pl2_average=got[1],
            budget=words[5] & 0xFFFF, reason=words[6] & 0x7,
            true_w=self.true_by_number.get(number, math.nan), hottest_c=max(temps) / 65536.0,
            grants=[words[GRANT_WORD + d] & 0xFFFF for d in range(DOMAINS)],
            target=[words[STATE_WORD + d] >> regmap.PMC_SEQ_STATE_TARGET_LSB & ENTRY_MASK for d in range(DOMAINS)],
            applied=[words[STATE_WORD + d] >> regmap.PMC_SEQ_STATE_APPLIED_LSB & ENTRY_MASK for d in range(DOMAINS)],
            rail_requests=int(dut.rail_requests_o.value), divider_requests=int(dut.divider_requests_o.value),
            rails=unpack(int(dut.vid_o.value), 8, DOMAINS)))
        if len(self.log.records) % 512 == 0:
            last = self.log.records[-1]
            dut._log.info("interval %d: estimate %.2f W, true %.2f W, PL1 %.2f W, PL2 %.2f W, budget %.2f W, "
                          "reason %d, hottest %.1f C", len(self.log.records), last.estimate_w, last.true_w,
                          last.pl1_average * BUDGET_LSB_W, last.pl2_average * BUDGET_LSB_W,
                          last.budget * BUDGET_LSB_W, last.reason, last.hottest_c)
            if TRIMMED:
                tables = lp.pstate_tables()
                dut._log.info("steps below table %s", [tables[c][last.applied[c]].vid - last.rails[c]
                                                       for c in range(lp.CLUSTERS)])

    async def intervals(self, count: int) -> None:
        for _ in range(count):
            await self.interval()

    def mark(self, name: str) -> int:
        self.log.marks[name] = len(self.log.records)
        return self.log.marks[name]

    async def finish(self) -> None:
        """Interface and plant checks at the end of a run."""
        dut = self.dut
        for name, address in (("EVT_LATE", regmap.PMC_EVT_LATE), ("EVT_DUPLICATE", regmap.PMC_EVT_DUPLICATE),
                              ("EVT_MALFORMED", regmap.PMC_EVT_MALFORMED), ("EVT_GAP", regmap.PMC_EVT_GAP),
                              ("SEQ_ERROR", regmap.PMC_SEQ_ERROR), ("SEQ_BAD_ACK", regmap.PMC_SEQ_BAD_ACK),
                              ("TSN_BAD_INDEX", regmap.PMC_TSN_BAD_INDEX)):
            value = await self.read(address)
            if value:
                self.failures.append(f"{name} = {value}")
        for name in ("sample_misses_o", "overruns_o", "regulator_violations_o", "crit_trip_o"):
            value = int(getattr(dut, name).value)
            if value:
                self.failures.append(f"{name} = {value}")
        await self.finish_trim()

    async def finish_trim(self) -> None:
        """Trim state and counts, and the droop response's rest when untrimmed."""
        trim = {"trim": [], "implied": [], "lowered": [], "raised": [], "backoffs": [], "lowest_code": []}
        for cluster in range(lp.CLUSTERS):
            status = await self.read(regmap.PMC_VTR_STATUS(cluster))
            trim["trim"].append(status >> regmap.PMC_VTR_TRIM_LSB & 0x1F)
            trim["implied"].append(status >> regmap.PMC_VTR_IMPLIED_LSB & 0xFF)
            trim["lowered"].append(await self.read(regmap.PMC_VTR_LOWERED(cluster)))
            trim["raised"].append(await self.read(regmap.PMC_VTR_RAISED(cluster)))
            trim["backoffs"].append(await self.read(regmap.PMC_VTR_BACKOFFS(cluster)))
            trim["lowest_code"].append(await self.read(regmap.PMC_CPM_CLUSTER_MIN(cluster)) >> 8 & 0xFF)
        # the accounting registers read the snapshot copies
        await self.write(regmap.PMC_GLB_SNAPSHOT, 1)
        droop = await self.read(regmap.PMC_ACC_RESIDENCY_LO(regmap.PMC_RESIDENCY_DROOP))
        droop |= await self.read(regmap.PMC_ACC_RESIDENCY_HI(regmap.PMC_RESIDENCY_DROOP)) << 32
        trim["droop_cycles"] = droop
        trim["emergencies"] = unpack(int(self.dut.emergencies_o.value), 32, lp.CLUSTERS)
        trim["emergency_cycles"] = unpack(int(self.dut.emergency_cycles_o.value), 32, lp.CLUSTERS)
        if LDO:
            await self.finish_ldo(trim)
        self.trim = trim
        if TRIMMED:
            if not all(trim["lowered"]):
                self.failures.append(f"VTR lowered {trim['lowered']}: a cluster was never trimmed")
            return

        # without trimming the monitors never reach the warning
        if droop:
            self.failures.append(f"droop residency {droop} cycles with trimming disabled")
        for key in ("trim", "implied", "lowered", "raised", "backoffs"):
            if any(trim[key]):
                self.failures.append(f"VTR {key} {trim[key]} with trimming disabled")
        if min(trim["lowest_code"]) <= lp.WARNING_CODE:
            self.failures.append(f"lowest monitor codes {trim['lowest_code']} reach the warning {lp.WARNING_CODE}")


    async def finish_ldo(self, trim: dict) -> None:
        """Core trims, modes, faults and the five counts of every cluster."""
        cores = [await self.read(ldo_address("CORE", k)) for k in range(lp.CLUSTERS * lp.CORES_PER_CLUSTER)]
        trim["ldo_u"] = [word & 0xF for word in cores]
        trim["ldo_mode"] = [(word >> 16) & 0x3 for word in cores]
        for name in LDO_COUNTS:
            trim[f"ldo_{name.lower()}"] = [await self.read(ldo_address(name, c)) for c in range(lp.CLUSTERS)]
        faults = [await self.read(ldo_address("FAULT", c)) for c in range(lp.CLUSTERS)]
        if any(faults) or any(word >> 24 & 1 for word in cores):
            self.failures.append(f"LDO faults {faults}")
        if not all(trim["ldo_lowered"]):
            self.failures.append(f"LDO lowered {trim['ldo_lowered']}: a cluster never lowered a core")
        trim["boosts_expected"] = unpack(int(self.dut.boosts_expected_o.value), 32, lp.CLUSTERS)
        if trim["ldo_boosts"] != trim["boosts_expected"]:
            self.failures.append(f"LDO_BOOSTS {trim['ldo_boosts']}, hints give {trim['boosts_expected']}")
        excess = unpack(int(self.dut.charge_excess_o.value), 64, 6)
        cycles = unpack(int(self.dut.charge_cycles_o.value), 64, 6)
        excess = [x - (1 << 64) if x >> 63 else x for x in excess]
        trim["charge_excess"] = [x / n / 16 if n else 0.0 for x, n in zip(excess, cycles)]
        trim["charge_share"] = [n / max(sum(cycles), 1) for n in cycles]
        trim["charge_mean"] = sum(excess) / max(sum(cycles), 1) / 16


# ---- Figures ---------------------------------------------------------------------------------


def entries_line(log: Log, spans: list[Span]) -> dict:
    """Goal entries of every domain and regulator requests per tick over each settled stretch."""
    result = {"met": True, "visited": {}, "requests_per_tick": {}, "divider_requests_per_tick": {}}
    for span in spans:
        if span.settled_from is None:
            continue
        stretch = log.records[span.settled_from:span.end]
        if len(stretch) < 2:
            result["met"] = False
            result["visited"][span.name] = "no settled intervals"
            continue
        visited = [sorted({r.target[d] for r in stretch}) for d in range(DOMAINS)]
        adjacent = all(len(v) <= 2 and v[-1] - v[0] <= 1 for v in visited)
        result["met"] = result["met"] and adjacent
        result["visited"][span.name] = visited
        ticks = len(stretch) - 1
        result["requests_per_tick"][span.name] = (stretch[-1].rail_requests - stretch[0].rail_requests) / ticks
        result["divider_requests_per_tick"][span.name] = \
            (stretch[-1].divider_requests - stretch[0].divider_requests) / ticks
    return result


def trim_line(log: Log, spans: list[Span], trim: dict) -> tuple[str, dict]:
    """Mean rail depth below the applied entry's table VID over the first settled stretch, and the trim state."""
    tables = lp.pstate_tables()
    span = next((s for s in spans if s.settled_from is not None), None)
    stretch = log.records[span.settled_from:span.end] if span else []
    depth = [float(np.mean([tables[c][r.applied[c]].vid - r.rails[c] for r in stretch])) if stretch else math.nan
             for c in range(DOMAINS)]
    mode = "LDO control and trimmed" if LDO else "trimmed" if TRIMMED else "untrimmed"
    text = (f"; {mode}: steps below table when settled [{' '.join(f'{d:.1f}' for d in depth)}] (uncore last)")
    if trim:
        text += (f", VTR_STATUS trim [{' '.join(map(str, trim['trim']))}] implied "
                 f"[{' '.join(map(str, trim['implied']))}], lowered [{' '.join(map(str, trim['lowered']))}], "
                 f"raised [{' '.join(map(str, trim['raised']))}], back-offs [{' '.join(map(str, trim['backoffs']))}], "
                 f"lowest codes [{' '.join(map(str, trim['lowest_code']))}], droop cycles {trim['droop_cycles']}")
    if trim:
        text += (f", emergencies {sum(trim['emergencies'])} [{' '.join(map(str, trim['emergencies']))}] "
                 f"over [{' '.join(map(str, trim['emergency_cycles']))}] cycles")
    if trim and LDO:
        u = trim["ldo_u"]
        text += (f"; LDO u by cluster [{' '.join(''.join(str(x) for x in u[8 * c:8 * c + 8]) for c in range(lp.CLUSTERS))}]"
                 + "".join(f", {name.lower()} [{' '.join(map(str, trim[f'ldo_{name.lower()}']))}]"
                           for name in LDO_COUNTS)
                 + f", boosts from the hints [{' '.join(map(str, trim['boosts_expected']))}]"
                 + f"; charge less supply {trim['charge_mean']:+.3f} steps, by zone far below, below, in band, "
                 f"above, far above and at the rail [{' '.join(f'{x:+.2f}' for x in trim['charge_excess'])}] "
                 f"steps over [{' '.join(f'{100 * x:.1f}' for x in trim['charge_share'])}] % of the cycles")
    return text, {"mode": mode, "depth": depth, **trim}


def figures_line(name: str, log: Log, spans: list[Span]) -> dict:
    estimate = np.array([r.estimate_w for r in log.records])
    true = np.array([r.true_w for r in log.records])
    by_estimate = lp.judge(estimate, spans)
    by_true = lp.judge(true, spans)

    def worst(values: dict[str, float], signed: bool) -> float:
        if not values or any(math.isnan(v) for v in values.values()):
            return math.nan
        items = list(values.values())
        return max(items, key=abs) if signed else max(items)

    pl1 = {"estimate": worst(by_estimate.pl1_error, True), "true": worst(by_true.pl1_error, True)}
    pl2 = {"estimate": worst(by_estimate.pl2_overshoot, False), "true": worst(by_true.pl2_overshoot, False)}
    spans_text = ", ".join(f"{k} {v:.2f}" for k, v in by_estimate.pl2_overshoot.items())
    pl1_text = ", ".join(f"{k} {v:+.2f}" for k, v in by_estimate.pl1_error.items())
    settled = ~np.isnan(true)
    agreement = 100.0 * float(np.mean((estimate[settled] - true[settled]) / true[settled]))
    line = (f"loop_top {name}: PL1 settled error {pl1['estimate']:+.2f} % (true {pl1['true']:+.2f} %), "
            f"PL2 overshoot {pl2['estimate']:.2f} % (true {pl2['true']:.2f} %); PL1 window {lp.WINDOW_PL1}, "
            f"PL2 window {lp.WINDOW_PL2} intervals of N = {lp.INTERVAL}, T = {lp.TICK}, D = {lp.PL2_LEAD}; "
            f"PL2 by span [{spans_text}], PL1 by span [{pl1_text}], estimate - true {agreement:+.3f} %, "
            f"hottest {max(r.hottest_c for r in log.records):.1f} C (make target3)")
    entries = entries_line(log, spans)
    visited_text = "; ".join(f"{k} " + " ".join("-".join(str(e) for e in v) for v in domains)
                             if isinstance(domains, list) else f"{k} {domains}"
                             for k, domains in entries["visited"].items())
    requests_text = ", ".join(f"{k} {v:.3f}" for k, v in entries["requests_per_tick"].items())
    line += (f"; settled entries by domain [{visited_text}] ({'adjacent' if entries['met'] else 'NOT adjacent'}), "
             f"regulator requests per tick [{requests_text}]")
    met = (all(abs(v) <= lp.TARGET_PL1_PERCENT for v in pl1.values())
           and all(v <= lp.TARGET_PL2_PERCENT for v in pl2.values()) and entries["met"])
    return dict(line=line, met=bool(met), pl1=pl1, pl2=pl2, entries=entries, pl2_by_span=by_estimate.pl2_overshoot,
                pl2_true_by_span=by_true.pl2_overshoot, pl1_by_span=by_estimate.pl1_error,
                pl1_true_by_span=by_true.pl1_error, agreement_percent=agreement)


def save(name: str, record: dict) -> None:
    data = json.loads(RESULTS.read_text()) if RESULTS.is_file() else {}
    data[name] = record
    RESULTS.write_text(json.dumps(data, indent=1))


def conclude(dut, bench: Bench, name: str, spans: list[Span]) -> None:
    records = bench.log.records
    np.savez(RESULTS.with_name("trace.npz"), estimate_w=[r.estimate_w for r in records],
             true_w=[r.true_w for r in records], budget=[r.budget for r in records],
             reason=[r.reason for r in records], hottest_c=[r.hottest_c for r in records],
             grants=[r.grants for r in records], target=[r.target for r in records],
             applied=[r.applied for r in records], rail_requests=[r.rail_requests for r in records],
             divider_requests=[r.divider_requests for r in records], rails=[r.rails for r in records])
    record = figures_line(name, bench.log, spans)
    text, record["trim"] = trim_line(bench.log, spans, bench.trim)
    record["line"] += text
    if LDO:
        trim = record["trim"]
        by_span = ", ".join(f"{span} {true:.2f}/{record['pl2_by_span'][span]:.2f}"
                            for span, true in record["pl2_true_by_span"].items())
        record["line"] += (f"; LDO summary: lowest codes [{' '.join(map(str, trim['lowest_code']))}], "
                           f"emergencies {sum(trim['emergencies'])}, droop cycles {trim['droop_cycles']}, "
                           f"PL2 true {record['pl2']['true']:.2f} % against estimate {record['pl2']['estimate']:.2f} % "
                           f"(true/estimate by span [{by_span}])")
    record["checks"] = bench.failures[:20]
    record["reasons"] = sorted({r.reason for r in bench.log.records})
    save(name, record)
    dut._log.info(record["line"])
    assert not bench.failures, "; ".join(bench.failures[:6])
    assert record["met"], "target 3 missed: " + record["line"]


# ---- Runs ----------------------------------------------------------------------------------------


async def held_point(dut, percent: float, full: bool) -> None:
    """Rise after enable, settling, then a burst from idle and activity steps."""
    limit_w = lp.point_watts(percent)
    bench = Bench(dut)
    await bench.start(limit_w, limit_w)
    await bench.enable()

    length = lp.SETTLE + (lp.MEASURE if full else lp.SHORT_MEASURE)
    await bench.intervals(length)
    spans = [Span("rise", 0, length, limit_w, settled_from=lp.SETTLE)]
    if full:
        bench.set_level(lp.IDLE)
        await bench.intervals(lp.IDLE_SPAN)
        burst = bench.mark("burst")
        bench.set_level(lp.FULL)
        await bench.intervals(lp.BURST_SPAN)
        half = bench.mark("half")
        bench.set_level(lp.HALF)
        await bench.intervals(lp.STEP_SPAN)
        step_up = bench.mark("step_up")
        bench.set_level(lp.FULL)
        await bench.intervals(lp.STEP_SPAN)
        step_down = bench.mark("step_down")
        bench.set_level(lp.HALF)
        await bench.intervals(lp.STEP_SPAN // 2)
        spans += [Span("burst", burst, half, limit_w), Span("half", half, step_up, limit_w),
                  Span("step_up", step_up, step_down, limit_w),
                  Span("step_down", step_down, len(bench.log.records), limit_w)]
    await bench.finish()
    conclude(dut, bench, f"held {percent:g} % ({limit_w:g} W)", spans)


async def tenfold(dut) -> None:
    """Both limits cut tenfold and raised back, written between two estimates."""
    high_w, low_w = lp.STEP_WATTS
    bench = Bench(dut)
    await bench.start(high_w, high_w)
    await bench.enable()
    await bench.intervals(lp.LEAD)
    spans = [Span("lead", 0, lp.LEAD, high_w)]
    for name, limit_w, from_below in (("down", low_w, True), ("up", high_w, False)):
        start = bench.mark(name)
        await bench.set_limits(limit_w, limit_w)
        await bench.intervals(lp.SETTLE + lp.MEASURE)
        spans.append(Span(name, start, start + lp.SETTLE + lp.MEASURE, limit_w,
                          settled_from=start + lp.SETTLE, overshoot_from_below=from_below))
    await bench.finish()
    conclude(dut, bench, f"tenfold {high_w:g} W to {low_w:g} W and back", spans)


@cocotb.test()
async def loop_top_run(dut):
    """One run, chosen by LOOP_TOP_RUN: held_<percent>, short_<percent> or tenfold, trim_ before any for
    trimming and ldo_ for trimming with LDO control."""
    kind, _, value = RUN.removeprefix("ldo_").removeprefix("trim_").partition("_")
    if kind == "held":
        await held_point(dut, float(value), full=True)
    elif kind == "short":
        await held_point(dut, float(value), full=False)
    elif kind == "tenfold":
        await tenfold(dut)
    else:
        raise ValueError(f"unknown run {RUN}")
