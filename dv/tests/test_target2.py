# =============================================================================
# test_target2.py : estimator accuracy against the float64 model
# =============================================================================

from __future__ import annotations

import random
import re
import sys
from pathlib import Path

import numpy as np
import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
for folder in ("dv/common", "dv/model", "dv/tests"):
    sys.path.insert(0, str(REPO_ROOT / folder))

from pmc_model import estimator as fixed  # noqa: E402
from pmc_model import estimator_float  # noqa: E402
from test_top_estimator import cocotb_tests, run  # noqa: E402

TARGET_PERCENT = 0.25
RESULTS_DIR = REPO_ROOT / "build" / "top_estimator"
LINE = re.compile(r"target2: worst relative error ([0-9.]+) % over (\d+) samples")


# =============================================================================
# Model against model
# =============================================================================


def random_pass(generator: random.Random, vsq: int, length: int) -> fixed.PassInputs:
    slot = fixed.IntervalSlot(length, fixed.reciprocal(length), [vsq] * 9,
                              [generator.randrange(151) for _ in range(9)], [0] * 9)
    energy = [sum(generator.randrange(1 << generator.randint(1, 16)) * generator.randrange(1 << generator.randint(1, 12))
                  for _ in range(16)) for _ in range(64)]
    inputs = fixed.PassInputs(
        interval=0, boundary=0, slot=slot, core_energy=energy,
        temperature=[generator.randrange(-2048, 2048) for _ in range(9)],
        uncore_dyn=generator.randrange(1 << generator.randint(1, 24)),
        axis=fixed.LeakAxis.decode(generator.randrange(1 << 27)),
        scale=[generator.randrange(1 << 16) for _ in range(9)],
        table=[generator.randrange(1 << 16) for _ in range(64)])
    for domain in range(9):
        total = inputs.uncore_dyn * length if domain == 8 else sum(energy[8 * domain:8 * domain + 8])
        leak = fixed.leakage_power(inputs.table, inputs.temperature[domain], slot.vid[domain], inputs.axis,
                                   inputs.scale[domain])
        inputs.results.append(fixed.domain_result(total, vsq, length, slot.recip, leak))
    return inputs


def test_model_accuracy_sweep():
    """The bit-exact model stays inside the target over V squared, N and the leakage axes."""
    generator = random.Random(5)
    worst = 0.0
    samples = 0
    for vsq in (6636, 9000, 15000, 25000, 36000, 47186):
        for length in (256, 400, 999, 4096, 65536):
            for _ in range(20):
                inputs = random_pass(generator, vsq, length)
                reference = estimator_float.domain_power(inputs)
                errors = estimator_float.relative_errors([r.power for r in inputs.results], reference)
                # the target holds from the smallest dynamic estimate up to saturation
                power = np.array([r.power for r in inputs.results])
                keep = (reference >= 1236 * estimator_float.ENERGY_LSB) & (power < fixed.POWER_MAX)
                if keep.any():
                    worst = max(worst, float(np.nanmax(errors[keep])))
                    samples += int(keep.sum())
    smallest = fixed.domain_result(1, 6636, 65536, fixed.reciprocal(65536), 0)
    assert smallest.power == 1236
    for total in range(1, 64):
        for length in (256, 4096, 65536):
            result = fixed.domain_result(total, 6636, length, fixed.reciprocal(length), 0)
            ideal = total * 2.0 ** -40 * 6636 / 2 ** 15 * 400e6 / length
            worst = max(worst, abs(result.power * 2.0 ** -40 - ideal) / ideal)
            samples += 1
    print(f"model: worst relative error {100 * worst:.4f} % over {samples} samples")
    assert samples > 0 and worst * 100 < TARGET_PERCENT


# =============================================================================
# Block against model
# =============================================================================


@pytest.mark.parametrize("testcase", cocotb_tests("target2_"))
def test_target2(testcase):
    result = RESULTS_DIR / f"{testcase}.txt"
    result.unlink(missing_ok=True)
    run(testcase)
    text = result.read_text()
    match = LINE.search(text)
    assert match, f"no target2 line in {result}"
    print(match.group(0))
    assert int(match.group(2)) > 0
    assert float(match.group(1)) < TARGET_PERCENT
