# =============================================================================
# regulator.py : regulator controller model with interface checks
# =============================================================================

from __future__ import annotations

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from .apb import as_int

RAILS = 9
VID_MAX = 150
TAG_MODULO = 16


@dataclass
class Rail:
    """One rail of the regulator.

    level is the VID the rail last settled at. The model moves it to the
    target in one step when the ramp ends, so while a ramp runs the true
    voltage lies anywhere between level and target. vid therefore reports the
    lowest VID the rail can be at, which is what a voltage-safety check needs.
    """

    level: int
    target: int | None = None
    tag: int | None = None
    countdown: int = 0
    ack_wait: int | None = None
    last_tag: int | None = None
    floor: int | None = None
    next_floor: int | None = None
    requests: list[tuple[int, int, int]] = field(default_factory=list)

    @property
    def ramping(self) -> bool:
        return self.target is not None and self.countdown > 0

    @property
    def vid(self) -> int:
        if self.ramping and self.floor is not None:
            return self.floor
        return self.level


@dataclass
class RegulatorConfig:
    capacity: int = 2
    cycles_per_step: int = 1
    settle_cycles: int = 4
    ack_delay: int = 0
    ready_drop_probability: float = 0.0
    initial_vid: int = 60
    seed: int = 1
    # also acknowledge a superseded request, which the controller must drop and count
    ack_superseded: bool = False


class RegulatorModel:
    """Serves at most two rails at a time and acknowledges the newest request of a rail.

    Rails keep their voltage across a reset of the controller, because the
    regulator is not reset with it.
    """

    def __init__(self, dut, clock_reset, config: RegulatorConfig | None = None) -> None:
        self.dut = dut
        self.clock_reset = clock_reset
        self.config = config or RegulatorConfig()
        self.random = random.Random(self.config.seed)
        self.rails = [Rail(level=self.config.initial_vid) for _ in range(RAILS)]
        self.withhold_ack: set[int] = set()
        self.hold_ready = False
        self.injected: list[tuple[int, int]] = []
        self.acks: list[tuple[int, int, int]] = []
        self.violations: list[str] = []
        self._ready = 0
        self._previous = None
        self._drive_cycle = 0
        dut.vr_req_ready_i.value = 0
        dut.vr_ack_valid_i.value = 0
        dut.vr_ack_rail_i.value = 0
        dut.vr_ack_tag_i.value = 0
        clock_reset.on_reset(self._on_reset)
        self.task = cocotb.start_soon(self._run())

    # ---- controls ----------------------------------------------------------

    def inject_ack(self, rail: int, tag: int) -> None:
        """Send an acknowledge that matches no request, on the next free cycle."""
        self.injected.append((rail, tag))

    def active_rails(self) -> list[int]:
        return [index for index, rail in enumerate(self.rails) if rail.target is not None]

    def check(self) -> None:
        assert not self.violations, "regulator: " + "; ".join(self.violations[:8])

    # ---- model -------------------------------------------------------------

    def _on_reset(self, asserted: bool) -> None:
        # tags restart after a reset of the controller, so the count check restarts too
        self._previous = None
        for rail in self.rails:
            rail.last_tag = None

    def _violation(self, text: str) -> None:
        self.violations.append(f"cycle {self.clock_reset.cycle}: {text}")

    # The counter and this task both wake on the rising edge, so the counter is
    # read at the falling edge instead. An acknowledge driven at the edge is
    # stamped with the cycle that edge starts, which is the count to_cycle sees.
    async def _run(self) -> None:
        while True:
            await FallingEdge(self.dut.clk_i)
            self._sample()
            self._drive_cycle = self.clock_reset.cycle + 1
            await RisingEdge(self.dut.clk_i)
            self._drive()

    def _sample(self) -> None:
        valid = as_int(self.dut.vr_req_valid_o)
        request = (as_int(self.dut.vr_req_rail_o), as_int(self.dut.vr_req_vid_o), as_int(self.dut.vr_req_tag_o))

        if valid == -1:
            self._violation("vr_req_valid_o unknown")
            valid = 0
        if self.clock_reset.in_reset:
            if valid:
                self._violation("vr_req_valid_o high during reset")
            self._previous = None
            valid = 0

        if self._previous is not None and not valid:
            self._violation(f"request {self._previous} withdrawn before acceptance")
        if self._previous is not None and valid and request != self._previous:
            self._violation(f"request changed from {self._previous} to {request} before acceptance")

        self._previous = None
        if valid:
            rail_index, vid, tag = request
            if -1 in request:
                self._violation(f"request fields unknown {request}")
            elif rail_index >= RAILS:
                self._violation(f"rail {rail_index} out of range")
            elif vid > VID_MAX:
                self._violation(f"VID {vid} above {VID_MAX}")
            elif self._ready:
                self._accept(rail_index, vid, tag)
            else:
                self._previous = request

        self._advance()

    def _accept(self, rail_index: int, vid: int, tag: int) -> None:
        rail = self.rails[rail_index]
        if rail.last_tag is not None and tag != (rail.last_tag + 1) % TAG_MODULO:
            self._violation(f"rail {rail_index} tag {tag} after {rail.last_tag}")
        if rail.target is not None and self.config.ack_superseded:
            self.injected.append((rail_index, rail.tag))
        # The ramp starts at the edge that ends this cycle, so the low point is
        # applied in _drive. A request that replaces a running ramp keeps the
        # low point of that ramp.
        rail.next_floor = min(rail.vid, vid)
        rail.last_tag = tag
        rail.target = vid
        rail.tag = tag
        rail.ack_wait = None
        rail.countdown = self.config.settle_cycles + self.config.cycles_per_step * abs(vid - rail.level)
        rail.requests.append((self.clock_reset.cycle, vid, tag))

    def _advance(self) -> None:
        for rail in self.rails:
            if rail.target is None:
                continue
            if rail.countdown > 0:
                rail.countdown -= 1
                if rail.countdown == 0:
                    rail.level = rail.target
                    rail.floor = None
                    rail.next_floor = None
                    rail.ack_wait = self.config.ack_delay
            elif rail.ack_wait is not None and rail.ack_wait > 0:
                rail.ack_wait -= 1

    def _drive(self) -> None:
        for rail in self.rails:
            if rail.next_floor is not None:
                rail.floor = rail.next_floor
                rail.next_floor = None

        self.dut.vr_ack_valid_i.value = 0
        ack = None
        if self.injected:
            ack = self.injected.pop(0)
        else:
            for index, rail in enumerate(self.rails):
                if rail.target is not None and rail.ack_wait == 0 and index not in self.withhold_ack:
                    ack = (index, rail.tag)
                    rail.target = None
                    rail.tag = None
                    rail.ack_wait = None
                    break
        if ack is not None:
            self.dut.vr_ack_valid_i.value = 1
            self.dut.vr_ack_rail_i.value = ack[0]
            self.dut.vr_ack_tag_i.value = ack[1]
            self.acks.append((self._drive_cycle, ack[0], ack[1]))

        busy = len(self.active_rails())
        ready = busy < self.config.capacity and not self.hold_ready
        if ready and self.config.ready_drop_probability > 0:
            ready = self.random.random() >= self.config.ready_drop_probability
        self._ready = int(ready)
        self.dut.vr_req_ready_i.value = self._ready
