# =============================================================================
# clock_generator.py : per-domain divider handshake model
# =============================================================================

from __future__ import annotations

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from .apb import as_int

DOMAINS = 9
DIVIDER_BITS = 8


class ClockGeneratorModel:
    """Applies the newest divider request of a domain and echoes the value applied."""

    def __init__(self, dut, clock_reset, delay: int = 4, initial_divider: int = 1) -> None:
        self.dut = dut
        self.clock_reset = clock_reset
        self.delay = [delay] * DOMAINS
        self.applied = [initial_divider] * DOMAINS
        self.pending: list[tuple[int, int] | None] = [None] * DOMAINS
        self.withhold: set[int] = set()
        self.injected: list[tuple[int, int]] = []
        self.requests: list[tuple[int, int, int]] = []
        self.acks: list[tuple[int, int, int]] = []
        self.violations: list[str] = []
        self._held: list[int | None] = [None] * DOMAINS
        self._pulse = [0] * DOMAINS
        self._drive_cycle = 0
        dut.div_ack_i.value = 0
        dut.div_ack_value_i.value = 0
        clock_reset.on_reset(self._on_reset)
        self.task = cocotb.start_soon(self._run())

    def inject_ack(self, domain: int, value: int) -> None:
        """Acknowledge a value that was never requested."""
        self.injected.append((domain, value))

    def check(self) -> None:
        assert not self.violations, "clock generator: " + "; ".join(self.violations[:8])

    def _on_reset(self, asserted: bool) -> None:
        self._held = [None] * DOMAINS

    def _violation(self, text: str) -> None:
        self.violations.append(f"cycle {self.clock_reset.cycle}: {text}")

    # Acknowledges are stamped as in the regulator model, with the cycle the
    # driving edge starts, counted at the falling edge before it
    async def _run(self) -> None:
        while True:
            await FallingEdge(self.dut.clk_i)
            self._sample()
            self._drive_cycle = self.clock_reset.cycle + 1
            await RisingEdge(self.dut.clk_i)
            self._drive()

    def _sample(self) -> None:
        requests = as_int(self.dut.div_req_o)
        values = as_int(self.dut.div_value_o)
        if requests == -1:
            self._violation("div_req_o unknown")
            return
        if self.clock_reset.in_reset:
            if requests:
                self._violation(f"div_req_o 0x{requests:03X} during reset")
            return
        for domain in range(DOMAINS):
            value = -1 if values == -1 else (values >> (DIVIDER_BITS * domain)) & 0xFF
            if requests >> domain & 1:
                if value == -1:
                    self._violation(f"div_value_o[{domain}] unknown with its request")
                    continue
                self._held[domain] = value
                self.pending[domain] = (value, self.delay[domain])
                self.requests.append((self.clock_reset.cycle, domain, value))
            elif self._held[domain] is not None and value != self._held[domain]:
                self._violation(f"div_value_o[{domain}] changed without a request")
                self._held[domain] = value
        for domain, entry in enumerate(self.pending):
            if entry is not None and entry[1] > 0:
                self.pending[domain] = (entry[0], entry[1] - 1)

    def _drive(self) -> None:
        acks = 0
        values = 0
        for domain in range(DOMAINS):
            entry = self.pending[domain]
            if entry is not None and entry[1] == 0 and domain not in self.withhold:
                self.applied[domain] = entry[0]
                self.pending[domain] = None
                acks |= 1 << domain
                values |= entry[0] << (DIVIDER_BITS * domain)
                self.acks.append((self._drive_cycle, domain, entry[0]))
        for domain, value in self.injected:
            acks |= 1 << domain
            values |= (value & 0xFF) << (DIVIDER_BITS * domain)
            self.acks.append((self._drive_cycle, domain, value))
        self.injected.clear()
        self.dut.div_ack_i.value = acks
        self.dut.div_ack_value_i.value = values
