# =============================================================================
# pwe_chain_tests.py : cocotb test of the ingest unit feeding the estimator
# =============================================================================

from __future__ import annotations

import cocotb

from pwe_model import NUM_CLUSTERS
from pwe_tests import Bench, seed_of


@cocotb.test()
async def chain_traffic(dut):
    """pmc_evt feeding pmc_pwe: records at the boundary, late and duplicate, N changes."""
    bench = Bench(dut, seed_of("chain_traffic"), chain=True)
    await bench.start()
    bench.random_config()
    bench.record_rate = 0.9
    await bench.load_all_coefficients()
    bench.seed_leak_table()
    await bench.commit(list(range(NUM_CLUSTERS)), leak=True)
    for length in (256, 700, 256, 300):
        bench.cfg.interval_len = length
        await bench.run(4 * length + 300)
    for c in (1, 6):
        bench.queue_coefficients(c)
    await bench.run_until(lambda: not bench.table_ops and bench.table_active is None, 30000)
    await bench.commit([1, 6])
    await bench.run(2000)
    accepted = (int(dut.evt_status_o.value) >> 195) & 0xFFFF_FFFF
    late = (int(dut.evt_status_o.value) >> 131) & 0xFFFF_FFFF
    assert accepted > 500 and late > 0, f"accepted {accepted}, late {late}"

    # reset in mid-traffic, the stream goes on
    await bench.reset(2)
    await bench.run(3000)
    assert bench.published >= 10
