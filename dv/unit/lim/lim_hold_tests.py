# =============================================================================
# lim_hold_tests.py : current loop hold around an alert in the issue cycle
# =============================================================================

from __future__ import annotations

import copy
import sys
from pathlib import Path

import cocotb

from lim_model import DOMAINS, REASON_CURRENT, REASON_NONE, Config, Gain
from lim_tests import RUN_GAP, Bench

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from pmc_model.limiter import LimiterConfig, LimiterModel  # noqa: E402

CURRENT_CUT = 100 << 6            # 100 A, below the 135 A drawn
CURRENT_OPEN = 0xFFFF
ALERT_HIGH_CYCLES = 6


def register(gain: Gain) -> int:
    return gain.shift << 16 | gain.frac


def reference_config(cfg: Config) -> LimiterConfig:
    names = ("pl1", "pl2", "current", "thermal")
    gains = {f"{name}_kp": register(cfg.kp[k]) for k, name in enumerate(names)}
    gains.update({f"{name}_ki": register(cfg.ki[k]) for k, name in enumerate(names)})
    return LimiterConfig(pl1=cfg.pl1, pl2=cfg.pl2, current=cfg.current, temp=cfg.temp,
                         alert_level=cfg.alert_level, min_budget=cfg.min_budget, max_budget=cfg.max_budget,
                         pl1_alpha=register(cfg.pl1_alpha), pl2_alpha=cfg.pl2_lead << 21 | register(cfg.pl2_alpha),
                         gains=gains)


class HoldBench(Bench):
    """The unit bench, with every pass also compared with the limiter reference model."""

    def __init__(self, dut) -> None:
        super().__init__(dut)
        self.reference = LimiterModel()

    async def find_issue_offset(self) -> int:
        """Cycles from an estimate to the alert pin change whose edge falls in the tick issue cycle."""
        for offset in range(12, 24):
            first = len(self.passes)
            await self.cycle_with(self.make(valid=True, tick=True))
            await self.idle(offset)
            self.inputs.alert = True
            await self.idle(RUN_GAP)
            self.inputs.alert = False
            await self.idle(4)
            passes = [p for _, p in self.passes[first:]]
            if len(passes) == 1 and passes[0].alert:
                return offset
        raise AssertionError("no alert pin change gave its edge in the tick issue cycle")

    async def tick(self, vid_falling: int = 0, alert_offset: int | None = None, label: str = ""):
        """One tick estimate, with the alert edge in its issue cycle when alert_offset is given.

        Returns the pass seen on the ports, the reference pass and the pass
        the reference gives under the opposite hold condition.
        """
        i = self.inputs
        self.reference.config = reference_config(i.cfg)
        alternative = copy.deepcopy(self.reference)
        alternative.current_bound = not self.reference.current_bound
        arguments = (i.package_power, list(i.power), list(i.vinv), True, i.hottest, i.floor_sum)
        edge = alert_offset is not None
        expected = self.reference.estimate(*arguments, vid_falling=vid_falling, alert_edge=edge)
        other = alternative.estimate(*arguments, vid_falling=vid_falling, alert_edge=edge)

        first = len(self.passes)
        await self.cycle_with(self.make(valid=True, tick=True, vid_falling=vid_falling))
        if edge:
            await self.idle(alert_offset)
            self.inputs.alert = True
            await self.idle(ALERT_HIGH_CYCLES)
            self.inputs.alert = False
            self.reference.alert_release()
            await self.idle(RUN_GAP - 1 - alert_offset - ALERT_HIGH_CYCLES)
        else:
            await self.idle(RUN_GAP - 1)
        passes = [p for _, p in self.passes[first:]]
        assert len(passes) == 1, f"{label}: {len(passes)} passes, {passes}"
        seen = passes[0]
        got = (seen.budget, seen.reason, seen.alert, seen.floor_bind)
        want = (expected.budget, expected.reason, expected.alert, expected.floor_bind)
        assert got == want, f"{label}: pass {got}, reference model {want}"
        self.dut._log.info("%s: budget 0x%04X reason %d alert %d, 0x%04X under the opposite hold condition",
                           label, seen.budget, seen.reason, seen.alert, other.budget)
        return seen, expected, other


@cocotb.test()
async def hold_with_alert_in_issue_cycle(dut):
    """A tick whose issue meets an alert edge sets the hold condition, in both directions."""
    bench = HoldBench(dut)
    await bench.start()
    cfg = Config()
    cfg.min_budget = 0x0280
    cfg.alert_level = 0xF000
    cfg.current = CURRENT_OPEN
    cfg.kp[2] = Gain(0x1000, 0)
    cfg.ki[2] = Gain(0x4000, 0)
    bench.inputs.cfg = cfg
    bench.inputs.package_power = 200 << 40
    bench.inputs.vinv = [0x4000] * DOMAINS
    bench.inputs.power = [15 << 40] * DOMAINS

    bench.inputs.enable = True
    await bench.idle(4)
    offset = await bench.find_issue_offset()
    dut._log.info("alert pin raised %d cycles after the estimate gives its edge in the issue cycle", offset)
    bench.inputs.enable = False
    await bench.idle(4)
    bench.reference.config = reference_config(cfg)
    bench.reference.disabled()
    bench.inputs.enable = True
    await bench.idle(4)

    # no loop binds, then the cut reaches the current loop in a tick that meets an alert edge
    for _ in range(2):
        seen, _, _ = await bench.tick(label="open")
        assert seen.reason == REASON_NONE, seen
    cfg.current = CURRENT_CUT
    cut, _, _ = await bench.tick(alert_offset=offset, label="cut with alert")
    assert cut.alert and cut.reason == REASON_CURRENT, cut
    held, _, other = await bench.tick(vid_falling=0x001, label="decrease after the alert pass")
    assert held.budget == cut.budget and other.budget < held.budget, (hex(cut.budget), hex(held.budget),
                                                                      hex(other.budget))
    moved, _, _ = await bench.tick(label="no decrease")
    assert moved.budget < held.budget, (hex(held.budget), hex(moved.budget))

    # the current loop bound, then a tick with the limit open meets an alert edge
    for _ in range(2):
        seen, _, _ = await bench.tick(label="bound")
        assert seen.reason == REASON_CURRENT, seen
    cfg.current = CURRENT_OPEN
    opened, _, _ = await bench.tick(alert_offset=offset, label="open with alert")
    assert opened.alert and opened.reason != REASON_CURRENT, opened
    cfg.current = CURRENT_CUT
    free, _, other = await bench.tick(vid_falling=0x100, label="decrease after the open alert pass")
    assert other.budget > free.budget, (hex(free.budget), hex(other.budget))
