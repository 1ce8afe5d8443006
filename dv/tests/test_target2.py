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
from test_top_estimator import BUILD_NAME, TOP_FILELIST, cocotb_tests, run  # noqa: E402

import runner  # noqa: E402

TARGET_PERCENT = 0.25
RESULTS_DIR = REPO_ROOT / "build" / "top_estimator"
LINE = re.compile(r"target2: worst relative error ([0-9.]+) % over (\d+) samples")


# =============================================================================
# Model against model
# =============================================================================


def random_trace(generator: random.Random, length: int, vsq: int) -> tuple[int, int, int]:
    """Sums of one domain over an interval: settled, unknown, or with one or more rail moves."""
    kind = generator.randrange(4)
    if kind == 0:
        point = fixed.OperatingPoint.settled(vsq, generator.randrange(151), generator.randrange(13_653, 36_410))
        return tuple(length * value for value in point.charged())
    if kind == 1:
        return tuple(length * value for value in fixed.OperatingPoint().charged())
    cuts = sorted(generator.sample(range(1, length), 2 * generator.randint(1, 3) if kind == 3 else 2))
    cycles = [b - a for a, b in zip([0] + cuts, cuts + [length])]
    ends = [(generator.randrange(151), generator.randrange(6_636, 47_187), generator.randrange(13_653, 36_410))
            for _ in range(len(cycles))]
    # a move charges the midpoint of the range between the ends before and after it
    totals = [0, 0, 0]
    for index, count in enumerate(cycles):
        low, high = ends[index - (index % 2)], ends[min(index + (index % 2), len(ends) - 1)]
        point = fixed.OperatingPoint(True, low[0], low[1], low[2], high[0], high[1], high[2])
        for i, value in enumerate(point.charged()):
            totals[i] += count * value
    return tuple(totals)


def random_pass(generator: random.Random, vsq: int, length: int) -> fixed.PassInputs:
    sums = [list(random_trace(generator, length, vsq)) for _ in range(9)]
    slot = fixed.IntervalSlot.from_sums(length, fixed.reciprocal(length), fixed.quotient(length), sums)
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
        inputs.results.append(fixed.domain_result(total, slot.vsq[domain], length, slot.recip, leak))
    return inputs


def test_model_settled_point_exact():
    """A rail settled for the whole interval gives its own V squared, VID and 1/V at every N."""
    generator = random.Random(3)
    lengths = [256, 257, 400, 999, 4096, 65_535, 65_536] + [generator.randrange(256, 65_537) for _ in range(200)]
    checked = 0
    for length in lengths:
        factor = fixed.quotient(length)
        for value in (0, 1, 150, 6636, 13_653, 36_409, 47_186, 0xFFFF, generator.randrange(1 << 16)):
            assert fixed.interval_mean(2 * value * length, factor) == value, (length, value)
            checked += 1
    assert checked == 9 * len(lengths)


def test_model_accuracy_sweep():
    """The bit-exact model stays inside the target over V squared, N, rail moves and the leakage axes."""
    generator = random.Random(5)
    worst = 0.0
    worst_code = 0.0
    samples = 0
    for vsq in (6636, 9000, 15000, 25000, 36000, 47186):
        for length in (256, 400, 999, 4096, 65536):
            for _ in range(20):
                inputs = random_pass(generator, vsq, length)
                worst_code = max(worst_code, float(estimator_float.code_errors(inputs).max()))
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
    print(f"model: worst relative error {100 * worst:.4f} % over {samples} samples, "
          f"codes within {worst_code:.6f} LSB of their mean")
    assert samples > 0 and worst * 100 < TARGET_PERCENT
    assert worst_code <= 0.5 + 1e-9


def regulating_pass(generator: random.Random, vsq: int, length: int, share: float) -> fixed.PassInputs:
    """A random pass in which each core regulates with the given probability, at a VID anywhere in range."""
    inputs = random_pass(generator, vsq, length)
    slot = inputs.slot
    slot.cores = [fixed.CoreSample(generator.random() < share, generator.randrange(fixed.VID_TOP + 1))
                  for _ in range(64)]
    temperatures = [generator.randrange(-2048, 2048) for _ in range(9)]
    scales = [generator.randrange(1 << 16) for _ in range(9)]
    slot.core_leak = [fixed.core_leak_total(inputs.table, temperatures[c], inputs.axis, scales[c],
                                            slot.cores[8 * c:8 * c + 8]) for c in range(8)]
    slot.core_leak_inputs = (temperatures, inputs.axis, scales, inputs.table)
    inputs.results = []
    for domain in range(9):
        rail_leak = fixed.leakage_power(inputs.table, inputs.temperature[domain], slot.vid[domain], inputs.axis,
                                        inputs.scale[domain])
        if domain == 8:
            inputs.results.append(fixed.domain_result(inputs.uncore_dyn * length, slot.vsq[domain], length,
                                                      slot.recip, rail_leak))
            continue
        energies, cores = inputs.core_energy[8 * domain:8 * domain + 8], slot.cores[8 * domain:8 * domain + 8]
        scaled = fixed.cluster_dynamic(energies, cores, slot.vsq[domain], slot.vinv[domain])
        leak = fixed.cluster_leakage(rail_leak, cores, slot.core_leak[domain], slot.vid[domain])
        inputs.results.append(fixed.domain_result(sum(energies), slot.vsq[domain], length, slot.recip, leak, scaled))
    return inputs


def test_model_bypassed_cores_unchanged():
    """With every regulating flag low each result equals the estimator's without LDO control."""
    generator = random.Random(11)
    for vsq in (6636, 20000, 47186):
        for length in (256, 4096, 65536):
            plain = random_pass(random.Random(generator.randrange(1 << 30)), vsq, length)
            slot = plain.slot
            for domain in range(8):
                energies = plain.core_energy[8 * domain:8 * domain + 8]
                cores = slot.cores[8 * domain:8 * domain + 8]
                assert not any(core.regulating for core in cores)
                rail_leak = plain.results[domain].leak_power
                scaled = fixed.cluster_dynamic(energies, cores, slot.vsq[domain], slot.vinv[domain])
                leak = fixed.cluster_leakage(rail_leak, cores, 0, slot.vid[domain])
                again = fixed.domain_result(sum(energies), slot.vsq[domain], length, slot.recip, leak, scaled)
                assert again == plain.results[domain]


def test_model_regulating_cores_sweep():
    """Regulating cores over the whole VID range, for the core and the rail, stay inside the target."""
    generator = random.Random(13)
    worst = 0.0
    samples = 0
    regulating = 0
    core_vids = set()
    for share in (0.25, 0.75, 1.0):
        for vsq in (6636, 9000, 15000, 25000, 36000, 47186):
            for length in (256, 999, 4096, 65536):
                for _ in range(8):
                    inputs = regulating_pass(generator, vsq, length, share)
                    regulating += sum(core.regulating for core in inputs.slot.cores)
                    core_vids.update(core.vid for core in inputs.slot.cores if core.regulating)
                    reference = estimator_float.domain_power(inputs)
                    errors = estimator_float.relative_errors([r.power for r in inputs.results], reference)
                    power = np.array([r.power for r in inputs.results])
                    keep = (reference >= 1236 * estimator_float.ENERGY_LSB) & (power < fixed.POWER_MAX)
                    if keep.any():
                        worst = max(worst, float(np.nanmax(errors[keep])))
                        samples += int(keep.sum())
    # the ends of the VID range meet the table ends of VV and VT
    assert fixed.volt_code(0) == round(0.45 * 2 ** 15) and fixed.volt_code(150) == round(1.2 * 2 ** 15)
    assert fixed.volt_code(200) == fixed.volt_code(150) and fixed.vinv_code(0) == 0x8E39
    print(f"model: regulating cores, worst relative error {100 * worst:.4f} % over {samples} samples, "
          f"{regulating} regulating cores at {len(core_vids)} VIDs")
    assert samples > 0 and regulating > 0
    assert min(core_vids) <= 5 and max(core_vids) >= 145
    assert worst * 100 < TARGET_PERCENT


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


LDO_MODULE = Path(__file__).with_name("top_estimator_ldo_tests.py")


@pytest.mark.parametrize("testcase", ["target2_regulating_sweep", "target2_regulating_low_middle_high"])
def test_target2_regulating(testcase):
    """The block with regulating cores over the whole voltage range, against the model."""
    result = RESULTS_DIR / f"{testcase}.txt"
    result.unlink(missing_ok=True)
    ran = runner.run_cocotb(toplevel="pmc_top", filelist=TOP_FILELIST, test_module=LDO_MODULE, testcase=testcase,
                            build_name=BUILD_NAME)
    assert ran == 1
    text = result.read_text()
    match = LINE.search(text)
    assert match, f"no target2 line in {result}"
    print(match.group(0))
    assert int(match.group(2)) > 0
    assert float(match.group(1)) < TARGET_PERCENT
