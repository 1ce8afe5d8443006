# =============================================================================
# apb.py : APB4 master with PSTRB and PSLVERR capture
# =============================================================================

from __future__ import annotations

import logging
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge
from cocotbext.apb import ApbHost
from cocotbext.apb.apb_bus import Apb4Bus

TABLE_WAIT_MAX = 96


def as_int(handle) -> int:
    """Value of a signal, or -1 while any bit is X or Z."""
    try:
        return int(handle.value)
    except ValueError:
        return -1

APB_SIGNALS = {
    "psel":    "psel_i",
    "pwrite":  "pwrite_i",
    "paddr":   "paddr_i",
    "pwdata":  "pwdata_i",
    "prdata":  "prdata_o",
    "pready":  "pready_o",
}
APB_OPTIONAL = {
    "penable": "penable_i",
    "pstrb":   "pstrb_i",
    "pprot":   "pprot_i",
    "pslverr": "pslverr_o",
}


@dataclass
class Completion:
    cycle: int
    write: bool
    address: int
    wdata: int
    strobe: int
    error: bool
    rdata: int
    waits: int


class ApbPort:
    """cocotbext-apb host plus a sampler that reports every completed transfer.

    The host's own PSLVERR check is turned off, so an error reaches the test
    as data and never kills the host's task. Blocking reads and writes from
    several coroutines are served one at a time, in the order they were called.
    """

    def __init__(self, dut, clock_reset, wait_limit: int = TABLE_WAIT_MAX) -> None:
        self.dut = dut
        self.clock_reset = clock_reset
        self.wait_limit = wait_limit
        bus = Apb4Bus(dut, None, signals=APB_SIGNALS, optional_signals=APB_OPTIONAL)
        self.host = ApbHost(bus, dut.clk_i, timeout_max=wait_limit + 64)
        self.host.pslverr_present = False
        self.host.log.setLevel(logging.WARNING)
        self.completions: deque[Completion] = deque()
        self.history: list[Completion] = []
        self.violations: list[str] = []
        self._done = Event()
        self._lock = Lock()
        self._sampler = cocotb.start_soon(self._sample())

    def _value(self, name: str) -> int:
        return as_int(getattr(self.dut, name))

    async def _sample(self) -> None:
        access_start = None
        while True:
            await FallingEdge(self.dut.clk_i)
            if self._value("psel_i") != 1:
                access_start = None
                continue
            if self._value("penable_i") != 1:
                access_start = None
                continue
            cycle = self.clock_reset.cycle
            if access_start is None:
                access_start = cycle
            ready = self._value("pready_o")
            if ready == -1:
                self.violations.append(f"cycle {cycle}: pready_o unknown in an access phase")
                continue
            if not ready:
                continue
            error = self._value("pslverr_o")
            rdata = self._value("prdata_o")
            if error == -1:
                self.violations.append(f"cycle {cycle}: pslverr_o unknown with pready_o")
            write = bool(self._value("pwrite_i"))
            if not write and rdata == -1:
                self.violations.append(f"cycle {cycle}: prdata_o unknown with pready_o")
            completion = Completion(
                cycle=cycle,
                write=write,
                address=self._value("paddr_i"),
                wdata=self._value("pwdata_i"),
                strobe=self._value("pstrb_i"),
                error=error == 1,
                rdata=rdata,
                waits=cycle - access_start,
            )
            if completion.waits > self.wait_limit:
                self.violations.append(f"cycle {cycle}: {completion.waits} wait states at 0x{completion.address:04X}")
            access_start = None
            self.completions.append(completion)
            self.history.append(completion)
            self._done.set()

    async def _next(self) -> Completion:
        while not self.completions:
            self._done.clear()
            await self._done.wait()
        return self.completions.popleft()

    # The lock keeps one caller's clear from dropping another caller's completion
    async def write(self, address: int, data: int, strobe: int = 0xF) -> Completion:
        async with self._lock:
            self.completions.clear()
            await self.host.write(address, data & 0xFFFF_FFFF, strb=strobe)
            return await self._next()

    async def read(self, address: int) -> Completion:
        async with self._lock:
            self.completions.clear()
            await self.host.read(address)
            return await self._next()

    def reserved(self) -> Lock:
        """The bus lock, for a caller that drives the pins itself."""
        return self._lock

    def write_nowait(self, address: int, data: int, strobe: int = 0xF) -> None:
        self.host.write_nowait(address, data & 0xFFFF_FFFF, strb=strobe)

    async def idle(self) -> None:
        """Wait until the host has drained its queue and the bus is idle."""
        while not self.host.empty_tx:
            await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)

    def check(self) -> None:
        assert not self.violations, "APB: " + "; ".join(self.violations[:8])
