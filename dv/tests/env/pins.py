# =============================================================================
# pins.py : monitor-code, issue-hint, LDO comparator and alert drivers
# =============================================================================

from __future__ import annotations

import random

from cocotb.triggers import RisingEdge, Timer

from .clock_reset import CLOCK_PERIOD_PS

MONITORS = 128
CODE_BITS = 8
CORES = 64
HINT_BITS = 4
LDO_CMP_BITS = 4
# comparator code of a core whose supply sits inside the band
LDO_CMP_IN_BAND = 0b0011


class MonitorCodes:
    """Drives the 128 packed 8-bit monitor codes, monitor m at [8m+7:8m]."""

    def __init__(self, dut, initial: int = 0xFF) -> None:
        self.dut = dut
        self.codes = [initial] * MONITORS
        self.apply()

    def apply(self) -> None:
        value = 0
        for index, code in enumerate(self.codes):
            value |= (code & 0xFF) << (CODE_BITS * index)
        self.dut.mon_code_i.value = value

    def set(self, monitor: int, code: int) -> None:
        self.codes[monitor] = code
        self.apply()

    def set_all(self, code: int) -> None:
        self.codes = [code] * MONITORS
        self.apply()


class IssueHints:
    """Drives the 64 packed 4-bit issue-rate hints, core k at [4k+3:4k]."""

    def __init__(self, dut, initial: int = 0) -> None:
        self.dut = dut
        self.hints = [initial] * CORES
        self.apply()

    def apply(self) -> None:
        value = 0
        for index, hint in enumerate(self.hints):
            value |= (hint & 0xF) << (HINT_BITS * index)
        self.dut.issue_hint_i.value = value

    def set(self, core: int, hint: int) -> None:
        self.hints[core] = hint
        self.apply()

    def set_all(self, hint: int) -> None:
        self.hints = [hint] * CORES
        self.apply()


class LdoComparators:
    """Drives the 64 packed 4-bit LDO comparator codes, core k at [4k+3:4k]."""

    def __init__(self, dut, initial: int = LDO_CMP_IN_BAND) -> None:
        self.dut = dut
        self.codes = [initial] * CORES
        self.apply()

    def apply(self) -> None:
        value = 0
        for index, code in enumerate(self.codes):
            value |= (code & 0xF) << (LDO_CMP_BITS * index)
        self.dut.ldo_cmp_i.value = value

    def set(self, core: int, code: int) -> None:
        self.codes[core] = code
        self.apply()

    def set_all(self, code: int) -> None:
        self.codes = [code] * CORES
        self.apply()


class AlertDriver:
    """Drives vr_alert_i at any offset inside a cycle, as an asynchronous pin."""

    def __init__(self, dut) -> None:
        self.dut = dut
        self.dut.vr_alert_i.value = 0
        self.level = 0

    async def drive(self, level: int, phase_ps: int | None = None) -> None:
        """Change the level after the next rising edge, at phase_ps into the cycle."""
        if phase_ps is None:
            phase_ps = random.randrange(50, CLOCK_PERIOD_PS - 50)
        await RisingEdge(self.dut.clk_i)
        await Timer(phase_ps, unit="ps")
        self.dut.vr_alert_i.value = level
        self.level = level

    async def pulse(self, cycles: int, phase_ps: int | None = None) -> None:
        await self.drive(1, phase_ps)
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
        await self.drive(0, phase_ps)
