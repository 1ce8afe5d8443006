# =============================================================================
# didt_tests.py : load steps through pmc_top on the rail plant
# =============================================================================

from __future__ import annotations

import json
import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parents[1] / "common"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import didt_cases as dc  # noqa: E402
import regmap  # noqa: E402

CASES = Path(os.environ.get("DIDT_CASES", "didt_cases.json"))
RESULTS = Path(os.environ.get("DIDT_RESULTS", "didt_results.json"))
PERIOD_PS = 2500

SETTINGS = ("PMC_DDT_DETECT", "PMC_DDT_RESPONSE", "PMC_DDT_TIMING")
DROOP_RESETS = ("DRP_LEVEL", "DRP_HOLD", "DRP_RELEASE", "DRP_DWELL", "DRP_ESCALATE", "DRP_THROTTLE", "DRP_FALLBACK",
                "DRP_THROTTLE_STEP")


def pack(values, bits: int) -> int:
    return sum((int(v) & ((1 << bits) - 1)) << (bits * i) for i, v in enumerate(values))


def unpack(word: int, bits: int, count: int) -> list[int]:
    return [(word >> (bits * i)) & ((1 << bits) - 1) for i in range(count)]


def signed32(value: int) -> int:
    return value - (1 << 32) if value >> 31 else value


class Bench:
    def __init__(self, dut) -> None:
        self.dut = dut

    # ---- register access -----------------------------------------------------------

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

    # ---- one step ------------------------------------------------------------------

    def hints(self, case: dc.Case, stepped: bool) -> int:
        values = []
        for core in range(dc.CLUSTERS * dc.CORES_PER_CLUSTER):
            cluster = core // dc.CORES_PER_CLUSTER
            values.append(case.hint_full if stepped and cluster in case.clusters else case.hint_idle)
        return pack(values, 4)

    async def reset(self, case: dc.Case) -> None:
        dut = self.dut
        dut.rst_ni.value = 0
        dut.plant_rst_ni.value = 0
        dut.measure_i.value = 0
        dut.host_req_i.value = 0
        dut.host_write_i.value = 0
        dut.host_addr_i.value = 0
        dut.host_wdata_i.value = 0
        dut.hint_i.value = self.hints(case, stepped=False)
        dut.resonance_cycles_i.value = case.resonance
        dut.emergency_code_i.value = case.emergency_code
        dut.settle_cycles_i.value = case.limit_settle
        await Timer(10 * PERIOD_PS, unit="ps")
        dut.plant_rst_ni.value = 1
        await Timer(10 * PERIOD_PS, unit="ps")
        dut.rst_ni.value = 1
        await Timer(10 * PERIOD_PS, unit="ps")

    async def program(self, case: dc.Case) -> dc.Predictor:
        for cluster in range(dc.CLUSTERS):
            await self.write(regmap.PMC_CPM_THRESHOLD(cluster), case.warning_code | case.emergency_code << 8)

        # the droop response stays at its reset values
        for name in DROOP_RESETS:
            value = await self.read(getattr(regmap, f"PMC_{name}"))
            reset = getattr(regmap, f"PMC_{name}_RESET")
            assert value == reset, f"{name} reads 0x{value:X}, header reset 0x{reset:X}"
        if case.throttle_step is not None:
            await self.write(regmap.PMC_DRP_THROTTLE_STEP, case.throttle_step)
            value = await self.read(regmap.PMC_DRP_THROTTLE_STEP)
            assert value == case.throttle_step, f"DRP_THROTTLE_STEP reads 0x{value:X}, written {case.throttle_step}"

        if case.predictor is not None:
            predictor = dc.Predictor(**case.predictor)
            for cluster in range(dc.CLUSTERS):
                for name, word in zip(SETTINGS, predictor.words()):
                    await self.write(getattr(regmap, name)(cluster), word)
        else:
            predictor = dc.Predictor.recommended()

        # every cluster holds the settings that the expected events assume
        for cluster in range(dc.CLUSTERS):
            for name, word in zip(SETTINGS, predictor.words()):
                value = await self.read(getattr(regmap, name)(cluster))
                assert value == word, f"{name[4:]}[{cluster}] reads 0x{value:X}, expected 0x{word:X}"
        if case.prediction:
            for cluster in range(dc.CLUSTERS):
                await self.write(regmap.PMC_DDT_CTRL(cluster), regmap.PMC_DDT_CTRL_ENABLE)
        return predictor

    async def step(self, case: dc.Case) -> dict:
        dut = self.dut
        checks: list[str] = []
        await self.reset(case)
        predictor = await self.program(case)
        await ClockCycles(dut.clk_o, case.settle)

        # at rest before the step
        if int(dut.skip_ratio_o.value) or int(dut.throttle_o.value):
            checks.append("skip ratio or throttle set at the idle point, before the step")

        await RisingEdge(dut.clk_o)
        dut.hint_i.value = self.hints(case, stepped=True)
        dut.measure_i.value = 1
        await ClockCycles(dut.clk_o, case.window)
        dut.measure_i.value = 0
        await RisingEdge(dut.clk_o)

        clusters = dc.CLUSTERS
        raw = {
            "lowest_uv": [signed32(v) for v in unpack(int(dut.lowest_uv_o.value), 32, clusters)],
            "lowest_code": unpack(int(dut.lowest_code_o.value), 8, clusters),
            "emergency_cycles": unpack(int(dut.emergency_cycles_o.value), 32, clusters),
            "emergency_any": int(dut.emergency_any_o.value),
            "wanted": unpack(int(dut.wanted_o.value), 32, clusters),
            "withheld": unpack(int(dut.withheld_o.value), 32, clusters),
            "rise_throttle": unpack(int(dut.rise_throttle_o.value), 3, clusters),
            "rise_skip": unpack(int(dut.rise_skip_o.value), 4, clusters),
            "rise_seen": unpack(int(dut.rise_seen_o.value), 1, clusters),
            "rise_cycle": unpack(int(dut.rise_cycle_o.value), 32, clusters),
            "crossings": unpack(int(dut.crossings_o.value), 32, clusters),
            "first_crossing": unpack(int(dut.first_crossing_o.value), 32, clusters),
            "late_crossings": unpack(int(dut.late_crossings_o.value), 32, clusters),
            "issue_rise": unpack(int(dut.issue_rise_o.value), 32, clusters),
        }

        # the monitor unit saw the same lowest code as the plant drove
        for cluster in case.clusters:
            lowest = (await self.read(regmap.PMC_CPM_CLUSTER_MIN(cluster)) >> 8) & 0xFF
            if lowest != raw["lowest_code"][cluster]:
                checks.append(f"CPM_CLUSTER_MIN[{cluster}] lowest {lowest}, plant drove {raw['lowest_code'][cluster]}")
        raw["drp_status"] = await self.read(regmap.PMC_DRP_STATUS)

        # predictor events and the response in force at the first cycle of the rise
        raw["predictor"] = predictor.text()
        expected = dc.expected_events(dc.CORES_PER_CLUSTER * case.hint_idle,
                                      dc.CORES_PER_CLUSTER * case.hint_full, case.window, predictor,
                                      case.prediction)
        raw["events"] = []
        for cluster in range(dc.CLUSTERS):
            count = await self.read(regmap.PMC_DDT_EVENTS(cluster))
            raw["events"].append(count)
            want = expected if cluster in case.clusters else 0
            if count != want:
                checks.append(f"DDT_EVENTS[{cluster}] = {count}, expected {want}")
        raw["ddt_status"] = await self.read(regmap.PMC_DDT_STATUS)
        if expected and case.prediction:
            for cluster in case.clusters:
                throttle, skip = raw["rise_throttle"][cluster], raw["rise_skip"][cluster]
                if not raw["rise_seen"][cluster]:
                    checks.append(f"cluster {cluster}: no rise of the wanted issue in the window")
                elif throttle < predictor.throttle or skip < predictor.skip:
                    checks.append(f"cluster {cluster}: throttle {throttle}, skip {skip} in the first cycle of "
                                  f"the rise, below the pre-throttle {predictor.throttle} and pre-skip "
                                  f"{predictor.skip}")
        return {"raw": raw, "checks": checks}


def save(data: dict) -> None:
    RESULTS.write_text(json.dumps(data, indent=1))


@cocotb.test()
async def didt_run(dut):
    """Every case of the list in DIDT_CASES, each from its own reset."""
    cases = [dc.Case(**item) for item in json.loads(CASES.read_text())]
    bench = Bench(dut)
    dut.host_req_i.value = 0
    data: dict[str, dict] = {}
    for case in cases:
        try:
            outcome = await bench.step(case)
        except AssertionError as error:
            outcome = {"raw": None, "checks": [str(error)]}
        if outcome["raw"] is not None:
            outcome["figures"] = dc.figures(case, outcome["raw"])
            dut._log.info(outcome["figures"]["line"])
            dut._log.info(outcome["figures"]["crossing_line"])
        for check in outcome["checks"]:
            dut._log.error("%s: %s", case.name, check)
        data[case.name] = outcome
        save(data)
    failed = [name for name, outcome in data.items() if outcome["checks"]]
    save({**data, "complete": True})
    assert not failed, f"checks failed in {', '.join(failed)}"
