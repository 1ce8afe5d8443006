# =============================================================================
# sbx_tests.py : cocotb tests of four pmc_sbx on a lossy link
# =============================================================================

from __future__ import annotations

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from sbx_bench import CFG_W, SOCKETS, STATUS_W, Observed, decode_status, pack_array, unpack_array
from sbx_scenarios import SETUPS, make_board


class CocotbDut:
    """Drives the four-socket wrapper once per cycle and hands its outputs to the board."""

    def __init__(self, dut) -> None:
        self.dut = dut

    async def start(self, board) -> None:
        dut = self.dut
        assert len(dut.cfg_i) == SOCKETS * CFG_W, f"cfg_i is {len(dut.cfg_i)} bits, the bench packs {CFG_W}"
        assert len(dut.status_o) == SOCKETS * STATUS_W, f"status_o is {len(dut.status_o)} bits, not {STATUS_W}"
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            self.drive_quiet(board)

    def drive_quiet(self, board) -> None:
        dut = self.dut
        dut.count_i.value = board.count & 7
        dut.cfg_i.value = pack_array([item.pack() for item in board.settings], CFG_W)
        dut.rx_tvalid_i.value = 0
        dut.rx_tdata_i.value = 0
        dut.tx_tready_i.value = 0xF
        dut.average_i.value = 0
        dut.demand_i.value = 0

    async def tick(self, board) -> None:
        dut = self.dut
        await FallingEdge(dut.clk_i)
        inputs = board.inputs()
        present = [item is not None for item in inputs]
        dut.rst_ni.value = pack_array([int(flag) for flag in present], 1)
        dut.count_i.value = board.count & 7
        dut.cfg_i.value = pack_array([item.pack() for item in board.settings], CFG_W)
        # a socket in reset is offered the beat that the link holds for it
        offered = [(item.rx_valid, item.rx_data) if item is not None else
                   (int(board.waiting[index] is not None), board.waiting[index] or 0)
                   for index, item in enumerate(inputs)]
        dut.rx_tvalid_i.value = pack_array([int(valid) for valid, _ in offered], 1)
        dut.rx_tdata_i.value = pack_array([data for _, data in offered], 64)
        dut.tx_tready_i.value = pack_array([int(item is None or item.tx_ready) for item in inputs], 1)
        dut.average_i.value = pack_array([item.average if item is not None else 0 for item in inputs], 16)
        dut.demand_i.value = pack_array([item.demand if item is not None else 0 for item in inputs], 16)
        await ReadOnly()
        tx_valid = unpack_array(int(dut.tx_tvalid_o.value), 1, SOCKETS)
        tx_data = unpack_array(int(dut.tx_tdata_o.value), 64, SOCKETS)
        rx_ready = unpack_array(int(dut.rx_tready_o.value), 1, SOCKETS)
        ceiling = unpack_array(int(dut.ceiling_o.value), 16, SOCKETS)
        active = unpack_array(int(dut.active_o.value), 1, SOCKETS)
        status = unpack_array(int(dut.status_o.value), STATUS_W, SOCKETS)
        observed = [Observed(tx_valid[index], tx_data[index], ceiling[index], active[index],
                             decode_status(status[index])) if present[index] else None
                    for index in range(SOCKETS)]
        board.cycle(inputs, observed, rx_ready)


def make_test(name: str):
    async def test(dut) -> None:
        adapter = CocotbDut(dut)
        board, scenario = make_board(name, adapter)
        await adapter.start(board)
        await scenario(board)
        await board.finish()
        dut._log.info(f"{name}: {board.now} cycles checked, link lost {board.channel.lost} "
                      f"corrupted {board.channel.corrupted}")
    test.__name__ = name
    test.__qualname__ = name
    return cocotb.test()(test)


for _name in SETUPS:
    globals()[_name] = make_test(_name)
