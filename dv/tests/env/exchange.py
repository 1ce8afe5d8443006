# =============================================================================
# exchange.py : socket exchange ports joined to model sockets
# =============================================================================

from __future__ import annotations

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from .apb import as_int

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

from pmc_model import sbx  # noqa: E402


class ExchangeBoard:
    """pmc_top as one socket of a board, the others from the reference model, on one lossy link.

    Every cycle, at the falling edge, the beat that pmc_top offers is handed to
    the link, the beat due for pmc_top is driven on its input until
    sbx_rx_tready_o takes it, and every model socket takes one step. A shadow
    socket of the reference model takes the same beats as pmc_top, so its
    ceiling and beats are the expected ones.
    """

    def __init__(self, dut, clock_reset, socket: int, count: int, seed: int = 1, drop: float = 0.0,
                 corrupt: float = 0.0, delay: tuple[int, int] = (4, 200), smoothing: int = 8) -> None:
        self.dut = dut
        self.clock_reset = clock_reset
        self.socket = socket
        self.count = count
        self.generator = random.Random(seed)
        self.channel = sbx.Channel(count, self.generator, drop, corrupt, delay)
        self.models = {index: sbx.SbxSocket(index, count) for index in range(count) if index != socket}
        self.running = {index: False for index in self.models}
        self.demands = {index: 20 << 7 for index in self.models}
        self.averages = {index: sbx.F_MIN << 16 for index in self.models}
        self.smoothing = smoothing
        self.shadow = sbx.SbxSocket(socket, count)
        self.shadow_on = False

        # logs, by cycle
        self.rows: list[tuple] = []
        self.top_tx: list[tuple[int, int]] = []
        self.top_rx: list[tuple[int, int]] = []
        self.shadow_tx: list[tuple[int, int]] = []
        self.events: list[tuple[int, int, tuple]] = []
        self.shadow_events: list[tuple[int, tuple]] = []
        self.offered: int | None = None
        self.held_in_reset = 0
        self.ready_errors: list[str] = []
        self.reset_cycle: int | None = None
        self.hooks: list = []
        self.shadow_writes: list[tuple[int, tuple, bool]] = []
        self.direct: deque[int] = deque()
        self.write_mismatches: list[str] = []

        dut.sbx_socket_i.value = socket
        dut.sbx_count_i.value = count
        dut.sbx_rx_tvalid_i.value = 0
        dut.sbx_rx_tdata_i.value = 0
        dut.sbx_tx_tready_i.value = 1
        self.task = None
        clock_reset.on_reset(self._on_reset)

    def _on_reset(self, asserted: bool) -> None:
        if asserted:
            self.reset_cycle = self.clock_reset.cycle

    def start(self) -> None:
        self.task = cocotb.start_soon(self._run())

    def stop(self) -> None:
        if self.task is not None:
            self.task.cancel()

    # ---- Model sockets --------------------------------------------------------

    def configure(self, sock: sbx.SbxSocket, settings: list[tuple], enable: bool = True) -> None:
        for write in settings:
            if not sock.write(*write):
                raise ValueError(f"socket {sock.socket} refused {write}")
        if enable:
            sock.write("SBX_CTRL", 1)

    def start_model(self, index: int, settings: list[tuple], enable: bool = True) -> None:
        self.models[index].reset()
        self.configure(self.models[index], settings, enable)
        self.running[index] = True

    def inject(self, beat: int) -> None:
        """A beat offered to pmc_top ahead of the link, in the next free cycle."""
        self.direct.append(beat)

    def start_shadow(self, settings: list[tuple], enable: bool = True) -> None:
        """Shadow of pmc_top from its cycle 0, programmed as pmc_top is."""
        self.shadow.reset()
        self.configure(self.shadow, settings, enable)
        self.shadow_on = True

    def mirror(self, completion_cycle: int, write: tuple, refused: bool) -> None:
        """A setting written to pmc_top, which reaches the shadow in the cycle after completion."""
        self.shadow_writes.append((completion_cycle + 1, write, refused))

    def _apply_writes(self, now: int) -> None:
        waiting = []
        for cycle, write, refused in self.shadow_writes:
            if cycle > now:
                waiting.append((cycle, write, refused))
                continue
            accepted = self.shadow.write(*write)
            if accepted == refused:
                self.write_mismatches.append(f"cycle {cycle}: {write} refused {refused}, model accepts {accepted}")
        self.shadow_writes = waiting

    # ---- One cycle ------------------------------------------------------------

    async def _run(self) -> None:
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            now = self.clock_reset.cycle
            in_reset = self.clock_reset.in_reset

            # pmc_top's output, then its input for this cycle
            if not in_reset and as_int(dut.sbx_tx_tvalid_o) == 1:
                beat = as_int(dut.sbx_tx_tdata_o)
                self.top_tx.append((now, beat))
                self.channel.send(self.socket, beat, now)
            # the beat for pmc_top stays on its input until sbx_rx_tready_o takes it
            if self.offered is None:
                self.offered = self.direct.popleft() if self.direct else self.channel.deliver(self.socket, now)
            beat = self.offered
            dut.sbx_rx_tvalid_i.value = int(beat is not None)
            dut.sbx_rx_tdata_i.value = beat or 0
            ready = as_int(dut.sbx_rx_tready_o)
            if now != self.reset_cycle and ready != int(not in_reset):
                self.ready_errors.append(f"sbx_rx_tready_o {ready} in cycle {now}, {'in' if in_reset else 'after'} reset")
            if beat is not None and ready == 1:
                self.top_rx.append((now, beat))
                self.offered = None
            elif beat is not None:
                self.held_in_reset += 1
                beat = None

            # the shadow takes what pmc_top takes
            if self.shadow_on and not in_reset:
                self._apply_writes(now)
                outputs = self.shadow.step(sbx.SbxInputs(rx_valid=beat is not None, rx_data=beat or 0))
                if outputs.tx_valid:
                    self.shadow_tx.append((now, outputs.tx_data))
                for event in outputs.events:
                    self.shadow_events.append((now, event))

            # model sockets
            for index, sock in self.models.items():
                if not self.running[index]:
                    continue
                beat = self.channel.deliver(index, now)
                ceiling = min(sock.c_in, self.demands[index])
                outputs = sock.step(sbx.SbxInputs(rx_valid=beat is not None, rx_data=beat or 0,
                                                  average=self.averages[index] >> 16, demand=self.demands[index]))
                if outputs.tx_valid:
                    self.channel.send(index, outputs.tx_data, now)
                self.averages[index] += ((ceiling << 16) - self.averages[index]) >> self.smoothing
                for event in outputs.events:
                    self.events.append((now, index, event))

            coordinator = self.models.get(0)
            self.rows.append((now, in_reset, {index: sock.c_in for index, sock in self.models.items()},
                              {index: self.averages[index] >> 16 for index in self.models},
                              coordinator.p_in if coordinator is not None else None,
                              self.shadow.c_in if self.shadow_on else None,
                              self.shadow.p_in if self.shadow_on else None))
            for hook in self.hooks:
                hook(now)
