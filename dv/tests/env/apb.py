# =============================================================================
# apb.py : APB4 master with PSTRB and PSLVERR capture
# =============================================================================

from __future__ import annotations

import logging
import sys
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge
from cocotbext.apb import ApbHost
from cocotbext.apb.apb_bus import Apb4Bus

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from pmc_model import apb_timing  # noqa: E402

TABLE_WAIT_MAX = apb_timing.TABLE_WAIT_MAX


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
    access: int = -1
    leftover: bool = False

    @property
    def capture(self) -> int:
        """Cycle in which the slave captured the access, S or cycle 0 after reset."""
        return self.access if self.leftover else self.access - 1

    @property
    def sample(self) -> int:
        """Cycle whose value a register read returns."""
        return apb_timing.sample_cycle(self.capture)


class ApbPort:
    """cocotbext-apb host plus a sampler that reports every completed transfer.

    The host's own PSLVERR check is turned off, so an error reaches the test
    as data and never kills the host's task. Blocking reads and writes from
    several coroutines are served one at a time, in the order they were called.
    The sampler checks the wait states of every transfer against the rules of
    the register block.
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
        self._access_start: int | None = None
        self._leftover = False
        clock_reset.on_reset(self._on_reset)
        self._sampler = cocotb.start_soon(self._sample())

    def _value(self, name: str) -> int:
        return as_int(getattr(self.dut, name))

    def _on_reset(self, asserted: bool) -> None:
        # an access cut by reset restarts in cycle 0 if the master still holds it
        self._access_start = None

    def expected_waits(self, address: int, write: bool, error: bool, leftover: bool) -> apb_timing.Waits:
        """Wait states the register block must take; a read is refused only on an unmapped word."""
        refused = error if write else apb_timing.read_refused(address)
        return apb_timing.wait_states(address, write, refused, leftover)

    async def _sample(self) -> None:
        while True:
            await FallingEdge(self.dut.clk_i)
            cycle = self.clock_reset.cycle
            if self.clock_reset.in_reset:
                self._access_start = None
                if self._value("pready_o") == 1:
                    self.violations.append(f"cycle {cycle}: pready_o high in reset")
                continue
            if self._value("psel_i") != 1 or self._value("penable_i") != 1:
                self._access_start = None
                continue
            if self._access_start is None:
                self._access_start = cycle
                self._leftover = cycle == self.clock_reset.release_cycle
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
                waits=cycle - self._access_start,
                access=self._access_start,
                leftover=self._leftover,
            )
            expected = self.expected_waits(completion.address, write, completion.error, completion.leftover)
            if not expected.allows(completion.waits):
                kind = "write" if write else "read"
                self.violations.append(f"cycle {cycle}: {kind} of 0x{completion.address:04X} took "
                                       f"{completion.waits} wait states, expected {expected}"
                                       + (" (left over from reset)" if completion.leftover else ""))
            self._access_start = None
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
