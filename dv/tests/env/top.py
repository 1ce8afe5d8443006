# =============================================================================
# top.py : pmc_top environment for every top-level test
# =============================================================================

from __future__ import annotations

import os
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from .apb import ApbPort, as_int
from .clock_generator import ClockGeneratorModel
from .clock_reset import ClockReset
from .coverage import CoverageMonitor
from .pins import AlertDriver, IssueHints, LdoComparators, MonitorCodes
from .regulator import RegulatorConfig, RegulatorModel
from .streams import TelemetrySource, ThermalSource
from .watchdog import Watchdog


@dataclass
class TopConfig:
    seed: int = field(default_factory=lambda: int(os.environ.get("PMC_SEED", "1")))
    reset_cycles: int = 8
    watchdog_cycles: int = 200_000
    telemetry_gap_probability: float = 0.0
    thermal_gap_probability: float = 0.0
    regulator: RegulatorConfig = field(default_factory=RegulatorConfig)
    divider_delay: int = 4
    monitor_code: int = 0xFF


class Trace:
    """Value of one signal in every cycle, sampled at the falling edge."""

    def __init__(self, dut, clock_reset, name: str) -> None:
        self.handle = getattr(dut, name)
        self.clock_reset = clock_reset
        self.values: dict[int, int] = {}
        self.task = cocotb.start_soon(self._run(dut))

    async def _run(self, dut) -> None:
        while True:
            await FallingEdge(dut.clk_i)
            self.values[self.clock_reset.cycle] = as_int(self.handle)

    def stop(self) -> None:
        self.task.cancel()

    def first(self, value: int, start: int = 0) -> int | None:
        for cycle in sorted(self.values):
            if cycle >= start and self.values[cycle] == value:
                return cycle
        return None


class TopEnv:
    """Clock, reset, every port driver and the testbench models around pmc_top."""

    def __init__(self, dut, config: TopConfig | None = None) -> None:
        self.dut = dut
        self.config = config or TopConfig()
        self.regulator_config = self.config.regulator
        self.regulator_config.seed = self.config.seed

        dut.rst_ni.value = 0
        dut.pprot_i.value = 0
        dut.pstrb_i.value = 0
        dut.tlm_tvalid_i.value = 0
        dut.ths_tvalid_i.value = 0

        # a single socket: the exchange stays idle and its ceiling unused
        if hasattr(dut, "sbx_count_i"):
            dut.sbx_count_i.value = 1
            dut.sbx_socket_i.value = 0
            dut.sbx_rx_tvalid_i.value = 0
            dut.sbx_rx_tdata_i.value = 0
            dut.sbx_tx_tready_i.value = 1

        self.clock_reset = ClockReset(dut)
        self.clock_reset.start()
        self.watchdog = Watchdog(dut.clk_i, self.config.watchdog_cycles)
        self.watchdog.start()

        self.apb = ApbPort(dut, self.clock_reset)
        self.telemetry = TelemetrySource(dut, self.config.seed, self.config.telemetry_gap_probability)
        self.thermal = ThermalSource(dut, self.config.seed + 1, self.config.thermal_gap_probability)
        self.monitors = MonitorCodes(dut, self.config.monitor_code)
        # a netlist or build without the predictor has no hint port
        self.hints = IssueHints(dut) if hasattr(dut, "issue_hint_i") else None
        # a build without LDO control has no comparator port
        self.ldo = LdoComparators(dut) if hasattr(dut, "ldo_cmp_i") else None
        self.alert = AlertDriver(dut)
        self.regulator = RegulatorModel(dut, self.clock_reset, self.regulator_config)
        self.clock_generator = ClockGeneratorModel(dut, self.clock_reset, self.config.divider_delay)
        self.coverage = CoverageMonitor.start(self)

    @property
    def cycle(self) -> int:
        return self.clock_reset.cycle

    async def start(self) -> int:
        """Hold reset for the configured cycles and return cycle 0 after release."""
        self.clock_reset.in_reset = True
        await self.clock_reset.edges(self.config.reset_cycles)
        return await self.clock_reset.release_reset()

    async def cycles(self, count: int) -> None:
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    def trace(self, name: str) -> Trace:
        return Trace(self.dut, self.clock_reset, name)

    def check(self) -> None:
        """Interface rules of every model seen so far."""
        self.apb.check()
        self.regulator.check()
        self.clock_generator.check()

    def finish(self) -> None:
        self.watchdog.stop()
        self.check()
