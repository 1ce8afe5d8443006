# =============================================================================
# test_sbx_bench.py : exchange bench checked against the model alone
# =============================================================================

from __future__ import annotations

import asyncio
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import sbx_bench  # noqa: E402
from sbx_bench import BenchError, TwinDut  # noqa: E402
from sbx_scenarios import SETUPS, make_board  # noqa: E402

# the twin stands in for the unit without its settings register, so its enable acts at once
sbx_bench.ENABLE_LAG = 0


def run_scenario(name: str, mutate: str | None = None):
    board, scenario = make_board(name, TwinDut(mutate))

    async def whole() -> None:
        await scenario(board)
        await board.finish()
    asyncio.run(whole())
    return board


@pytest.mark.parametrize("name", sorted(SETUPS))
def test_scenario_on_model(name: str) -> None:
    board = run_scenario(name)
    assert board.checks == board.now > 0


@pytest.mark.parametrize("mutate, text", [
    ("ceiling_late", "ceiling_o"),
    ("no_ack", "model ack"),
])
def test_bench_finds_a_fault(mutate: str, text: str) -> None:
    with pytest.raises(BenchError, match=text):
        run_scenario("joins_and_first_grants", mutate)
