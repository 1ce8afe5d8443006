# =============================================================================
# watchdog.py : fails a test that stops making progress
# =============================================================================

from __future__ import annotations

import cocotb
from cocotb.triggers import RisingEdge


class WatchdogExpired(AssertionError):
    pass


class Watchdog:
    """Fails the test when no kick arrives within the limit in cycles."""

    def __init__(self, clock, limit: int = 200_000) -> None:
        self.clock = clock
        self.limit = limit
        self.remaining = limit
        self.task = None

    def start(self) -> None:
        self.task = cocotb.start_soon(self._run())

    def kick(self, limit: int | None = None) -> None:
        self.remaining = self.limit if limit is None else limit

    def stop(self) -> None:
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self) -> None:
        while True:
            await RisingEdge(self.clock)
            self.remaining -= 1
            if self.remaining <= 0:
                raise WatchdogExpired(f"test made no progress for {self.limit} cycles")
