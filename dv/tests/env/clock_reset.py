# =============================================================================
# clock_reset.py : clock, cycle count and reset sequencing
# =============================================================================

from __future__ import annotations

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CLOCK_PERIOD_PS = 2500

# edges from rst_ni rising to the internal release
RELEASE_EDGES = 2


class ClockReset:
    """400 MHz clock, a cycle counter and the asynchronous reset.

    Cycle n is the time between rising edge n and rising edge n+1 since the
    clock started. Values sampled at the falling edge belong to that cycle.
    """

    def __init__(self, dut) -> None:
        self.dut = dut
        self.cycle = 0
        self.release_cycle: int | None = None
        self.in_reset = True
        self._listeners: list = []

    def start(self) -> None:
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._count())

    async def _count(self) -> None:
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    def on_reset(self, callback) -> None:
        """callback(asserted) runs when rst_ni falls and at the internal release."""
        self._listeners.append(callback)

    async def edges(self, count: int = 1) -> None:
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def to_cycle(self, cycle: int) -> None:
        """Return just after the rising edge that starts the given cycle.

        The return is 1 ps after the edge, so the counter has already moved
        whatever order the simulator wakes tasks in.
        """
        while self.cycle < cycle:
            await RisingEdge(self.dut.clk_i)
            await Timer(1, unit="ps")

    async def mid_cycle(self) -> None:
        await FallingEdge(self.dut.clk_i)

    async def assert_reset(self, phase_ps: int | None = None) -> None:
        """Pull rst_ni low at a random or given offset inside the cycle."""
        if phase_ps is None:
            phase_ps = random.randrange(100, CLOCK_PERIOD_PS - 100)
        await RisingEdge(self.dut.clk_i)
        await Timer(phase_ps, unit="ps")
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.release_cycle = None
        for callback in self._listeners:
            callback(True)

    def begin_release(self) -> int:
        """Raise rst_ni now, inside the current cycle; return cycle 0."""
        self.dut.rst_ni.value = 1
        self.release_cycle = self.cycle + RELEASE_EDGES
        cocotb.start_soon(self._finish_release(self.release_cycle))
        return self.release_cycle

    async def _finish_release(self, cycle0: int) -> None:
        await self.to_cycle(cycle0)
        self.in_reset = False
        for callback in self._listeners:
            callback(False)

    async def release_reset(self) -> int:
        """Raise rst_ni just after an edge; return at cycle 0 of the released logic."""
        await RisingEdge(self.dut.clk_i)
        await Timer(200, unit="ps")
        cycle0 = self.begin_release()
        await self.to_cycle(cycle0)
        await Timer(1, unit="ps")
        return cycle0

    async def reset(self, cycles: int = 8) -> int:
        """Full reset: rst_ni low for the given cycles, then the release."""
        await self.assert_reset()
        await self.edges(cycles)
        return await self.release_reset()
