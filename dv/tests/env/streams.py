# =============================================================================
# streams.py : telemetry and thermal AXI-Stream sources
# =============================================================================

from __future__ import annotations

import logging
import random

from cocotb_bus.bus import Bus
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

TELEMETRY_SIGNALS = {"tdata": "tlm_tdata_i"}
TELEMETRY_OPTIONAL = {
    "tvalid": "tlm_tvalid_i",
    "tready": "tlm_tready_o",
    "tlast":  "tlm_tlast_i",
    "tid":    "tlm_tid_i",
    "tuser":  "tlm_tuser_i",
}
THERMAL_SIGNALS = {"tdata": "ths_tdata_i"}
THERMAL_OPTIONAL = {"tvalid": "ths_tvalid_i", "tready": "ths_tready_o"}

DELTA_BITS = 12
EVENTS = 16
RECORD_BYTES = 24
SENSOR_INDEX_LSB = 16


class _MappedBus(AxiStreamBus):
    """AXI-Stream bus whose signals carry the block's _i/_o port names."""

    def __init__(self, entity, signals, optional) -> None:
        Bus.__init__(self, entity, None, signals, optional_signals=optional)


def gap_generator(probability: float, longest: int, seed: int):
    """Pause pattern for tvalid: random gaps between beats."""
    generator = random.Random(seed)
    while True:
        if generator.random() < probability:
            for _ in range(generator.randint(1, longest)):
                yield True
        yield False


def quiet_logger(source: AxiStreamSource, name: str) -> None:
    """Give a source a logger of its own and keep it at WARNING.

    cocotbext-axi names the logger of a nameless bus after the entity alone,
    which makes it the logger of dut._log, so its level is never changed.
    """
    source.log = logging.getLogger(f"cocotb.{name}")
    source.log.setLevel(logging.WARNING)


def set_gaps(source: AxiStreamSource, probability: float, longest: int, seed: int) -> None:
    if probability > 0:
        source.set_pause_generator(gap_generator(probability, longest, seed))
        return

    # Clearing the generator in the middle of a gap leaves pause set and the
    # source stalls, so the pause is released here as well
    source.clear_pause_generator()
    source.pause = False


def pack_record(deltas: list[int]) -> bytes:
    """Sixteen 12-bit deltas into the 192-bit record, delta e at bits [12e+11:12e]."""
    if len(deltas) != EVENTS:
        raise ValueError("a record carries sixteen deltas")
    value = 0
    for index, delta in enumerate(deltas):
        if not 0 <= delta < 1 << DELTA_BITS:
            raise ValueError(f"delta {delta} does not fit in 12 bits")
        value |= delta << (DELTA_BITS * index)
    return value.to_bytes(RECORD_BYTES, "little")


class TelemetrySource:
    """Per-core records of three 64-bit beats with TID, TUSER and TLAST."""

    def __init__(self, dut, seed: int = 1, gap_probability: float = 0.0, longest_gap: int = 4) -> None:
        bus = _MappedBus(dut, TELEMETRY_SIGNALS, TELEMETRY_OPTIONAL)
        self.source = AxiStreamSource(bus, dut.clk_i)
        quiet_logger(self.source, f"{dut._name}.telemetry")
        self.set_gaps(gap_probability, longest_gap, seed)

    def set_gaps(self, probability: float, longest: int = 4, seed: int = 1) -> None:
        set_gaps(self.source, probability, longest, seed)

    async def send(self, core: int, interval: int, deltas: list[int]) -> None:
        await self.source.send(self.frame(core, interval, deltas))

    def send_nowait(self, core: int, interval: int, deltas: list[int]) -> None:
        self.source.send_nowait(self.frame(core, interval, deltas))

    def send_raw(self, payload: bytes, core: int, interval: int) -> None:
        """Any whole number of beats, for malformed records."""
        self.source.send_nowait(AxiStreamFrame(payload, tid=core, tuser=interval))

    @staticmethod
    def frame(core: int, interval: int, deltas: list[int]) -> AxiStreamFrame:
        return AxiStreamFrame(pack_record(deltas), tid=core, tuser=interval & 0xFF)

    async def idle(self) -> None:
        await self.source.wait()

    def clear(self) -> None:
        self.source.clear()


class ThermalSource:
    """One 32-bit sensor record per transfer: index [23:16], raw code [11:0]."""

    def __init__(self, dut, seed: int = 1, gap_probability: float = 0.0, longest_gap: int = 4) -> None:
        bus = _MappedBus(dut, THERMAL_SIGNALS, THERMAL_OPTIONAL)
        self.source = AxiStreamSource(bus, dut.clk_i)
        quiet_logger(self.source, f"{dut._name}.thermal")
        self.set_gaps(gap_probability, longest_gap, seed)

    def set_gaps(self, probability: float, longest: int = 4, seed: int = 1) -> None:
        set_gaps(self.source, probability, longest, seed)

    @staticmethod
    def word(sensor: int, code: int, upper: int = 0) -> int:
        """upper fills the ignored bits [31:24] and [15:12]."""
        return ((upper & 0xFF) << 24) | ((sensor & 0xFF) << SENSOR_INDEX_LSB) | ((upper & 0xF) << 12) | (code & 0xFFF)

    def send_nowait(self, sensor: int, code: int, upper: int = 0) -> None:
        self.source.send_nowait(AxiStreamFrame(self.word(sensor, code, upper).to_bytes(4, "little")))

    async def send(self, sensor: int, code: int, upper: int = 0) -> None:
        await self.source.send(AxiStreamFrame(self.word(sensor, code, upper).to_bytes(4, "little")))

    async def idle(self) -> None:
        await self.source.wait()

    def clear(self) -> None:
        self.source.clear()
