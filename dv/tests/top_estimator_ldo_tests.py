# =============================================================================
# top_estimator_ldo_tests.py : estimator accuracy with regulating cores
# =============================================================================

from __future__ import annotations

import logging
import sys
from collections import Counter
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import regmap as R  # noqa: E402
from env import as_int  # noqa: E402
from pmc_model.estimator import NUM_CLUSTERS, NUM_DOMAINS, CoreSample  # noqa: E402
from pmc_model.evt import NUM_CORES  # noqa: E402
from top_estimator_tests import (TARGET_PERCENT, AccuracyMeter, Harness, OperatingPointTracker,  # noqa: E402
                                 accuracy_round, directed_traffic, program_pstates, pstate_rows, random_plan,
                                 settle)
from top_ldo_loop_tests import find_unit, ldo_offset  # noqa: E402

LOG = logging.getLogger("cocotb.estimator_ldo")

CORE_FIELD = 9
CORES_PER_CLUSTER = 8
LDO_TARGET_RISE = 0 | 254 << 8     # a code of 255 is above UPPER, so u climbs to LIMIT
VTR_WINDOW_ONE = 1 | 2 << 16 | 4 << 24
IN_BAND = 0b0011


def decode_cores(word: int) -> list[CoreSample]:
    return [CoreSample(bool(word >> (CORE_FIELD * k + 8) & 1), (word >> (CORE_FIELD * k)) & 0xFF)
            for k in range(NUM_CORES)]


class LdoHarness(Harness):
    """The estimator harness with pmc_pwe's core sample input fed to the model in every cycle."""

    def __init__(self, dut, seed: int) -> None:
        super().__init__(dut, seed, 0.0)
        self.pwe = find_unit(dut, "pwe", ("ldo_core_i", "estimate_o"), "PMC_PWE_UNIT")
        self.core_words: dict[int, int] = {}
        self.sampler = None
        self.regulating = Counter()
        self.vids: set[int] = set()
        if getattr(self.env, "ldo", None) is None:
            dut.ldo_cmp_i.value = sum(IN_BAND << (4 * k) for k in range(NUM_CORES))

    async def start(self) -> None:
        await super().start()
        self.sampler = cocotb.start_soon(self._sample_cores())

    async def _sample_cores(self) -> None:
        while True:
            await FallingEdge(self.dut.clk_i)
            if self.cycle0 is None or self.env.clock_reset.in_reset:
                continue
            word = as_int(self.pwe.ldo_core_i)
            t = self.env.cycle - self.cycle0
            if word < 0:
                self.fail(f"cycle {t}: ldo_core_i of pmc_pwe unknown")
                word = 0
            self.core_words[t] = word

    def advance(self) -> None:
        if self.cycle0 is None:
            return
        last = self.now - 1
        model = self.model
        while model.cycle <= last:
            t = model.cycle
            word = self.core_words.pop(t, None)
            if word is None:
                self.fail(f"cycle {t}: no sample of ldo_core_i")
            else:
                cores = decode_cores(word)
                model.estimator.ldo_cores = cores
                for k, core in enumerate(cores):
                    if core.regulating:
                        self.regulating[k // CORES_PER_CLUSTER] += 1
                        self.vids.add(core.vid)
            count = len(model.boundaries)
            model.step(self.beats.pop(t, None))
            expected = model.boundaries[-1][1] if len(model.boundaries) > count else None
            seen = self.strobes.pop(t, None)
            if expected != seen:
                self.fail(f"cycle {t}: interval strobe number {seen}, expected {expected}")


async def enable_regulation(harness: LdoHarness) -> None:
    """Trimming at VTR_LIMIT 0 on every cluster, so that windows are counted, and LDO control that climbs.

    Cluster c regulates its cores of MASK with LIMIT 1 + 2c (1 to 15), so
    the references spread below every rail point of the sweep.
    """
    for c in range(NUM_CLUSTERS):
        await harness.write(R.PMC_VTR_LIMIT(c), 0)
        await harness.write(R.PMC_VTR_WINDOW(c), VTR_WINDOW_ONE)
        await harness.write(R.PMC_VTR_CTRL(c), 1)
        await harness.write(ldo_offset("LIMIT", c), 1 + 2 * c)
        await harness.write(ldo_offset("TARGET", c), LDO_TARGET_RISE)
    for c in range(NUM_CLUSTERS):
        mask = (0xFF, 0x0F, 0xA5, 0xFE, 0x01, 0x7E, 0xF0, 0x5A)[c]
        await harness.write(ldo_offset("CTRL", c), 1 | mask << 8)


async def ldo_accuracy_setup(dut, seed: int) -> LdoHarness:
    harness = LdoHarness(dut, seed)
    await harness.start()
    await harness.calibrate_sensors()
    await harness.program_coefficients(list(range(NUM_CLUSTERS)))
    await harness.write_coefficient(0, 1)
    await harness.program_leakage()
    await harness.configure(R.PMC_GLB_CTRL, R.PMC_CTRL_ENABLE)
    await harness.commit_coefficients(list(range(NUM_CLUSTERS)))
    await harness.commit_leakage()
    return harness


@cocotb.test()
async def target2_regulating_sweep(dut):
    """Accuracy with regulating cores over the P-state table from 0.45 V to 1.2 V.

    Every cluster enables LDO control with its own LIMIT and MASK, and a
    code of 255 on every monitor lifts each enabled core's u by one per
    counted window up to its LIMIT. The cores then regulate at R_low - u,
    and at every rail point the estimator charges them at the rail times
    their own voltage. The model takes pmc_pwe's ldo_core_i of every
    boundary cycle as its core sample, and every published power must match
    it bit-exactly and stay inside the 0.25 % target of the float64 model.
    """
    harness = await ldo_accuracy_setup(dut, seed=41)
    meter = AccuracyMeter(harness, "target2_regulating_sweep")
    meter.tracker = OperatingPointTracker(harness, {domain: pstate_rows() for domain in range(NUM_DOMAINS)})
    await program_pstates(harness)
    traffic = cocotb.start_soon(directed_traffic(harness, random_plan(harness.random)))

    rounds = [[(r * NUM_DOMAINS + d) % 32 for d in range(NUM_DOMAINS)] for r in range(4)]
    rounds.append([31] * NUM_DOMAINS)
    rounds.append([2] * NUM_DOMAINS)
    for index, entries in enumerate(rounds):
        confirmed = await settle(harness, entries)
        # a VTR_LIMIT write needs a known point on the untrimmed table
        if index == 0:
            await enable_regulation(harness)
        # LIMIT windows of one interval each bring u to its limit before the rounds measure
        await harness.env.cycles(18 * 400)
        length = (256, 1000, 400, 4096, 300, 2000)[index % 6]
        await accuracy_round(harness, meter, length, 3)
        LOG.info("round %d entries %s settled at cycle %d, regulating core cycles per cluster %s", index, entries,
                 confirmed, dict(harness.regulating))
    traffic.cancel()
    meter.report()
    LOG.info("regulating core VIDs seen: %d, from %s to %s", len(harness.vids), min(harness.vids, default=None),
             max(harness.vids, default=None))
    if not harness.regulating or len(harness.regulating) < NUM_CLUSTERS:
        harness.fail(f"clusters without a regulating core: {dict(harness.regulating)}")
    if not harness.vids or min(harness.vids) > 10 or max(harness.vids) < 130:
        harness.fail(f"regulating core VIDs cover {sorted(harness.vids)[:3]}..{sorted(harness.vids)[-3:]}, "
                     f"not the voltage range")
    if meter.samples == 0:
        harness.fail("target 2: no sample measured")
    if meter.worst * 100 >= TARGET_PERCENT:
        harness.fail(f"target 2: worst relative error {100 * meter.worst:.4f} % at {meter.worst_case}")
    harness.finish()
