# =============================================================================
# estimator_float.py : float64 reference of the power estimator
# =============================================================================

from __future__ import annotations

import numpy as np

from .estimator import CORES_PER_CLUSTER, NUM_DOMAINS, UNCORE, VID_TOP, LeakAxis, PassInputs, leak_points

CLOCK_HZ = 400e6
ENERGY_LSB = 2.0 ** -40
VSQ_ONE = 2.0 ** 15
LEAK_ONE = 2.0 ** 10
SCALE_ONE = 2.0 ** 12
WEIGHT_ONE = 2.0 ** 16


def leakage_watts(table, temperature: int, vid: int, axis: LeakAxis, scale: int) -> float:
    """Bilinear leakage on the same points and weights as the hardware."""
    if table is None:
        return 0.0
    temp_point, vid_point = leak_points(temperature, vid, axis)
    points = np.asarray(table, dtype=np.float64) / LEAK_ONE
    wv = vid_point.weight / WEIGHT_ONE
    wt = temp_point.weight / WEIGHT_ONE

    def row(i: int) -> float:
        return points[8 * i + vid_point.low] * (1.0 - wv) + points[8 * i + vid_point.high] * wv

    value = row(temp_point.low) * (1.0 - wt) + row(temp_point.high) * wt
    return float(value * (scale / SCALE_ONE))


def interval_means(inputs: PassInputs) -> tuple[np.ndarray, np.ndarray, np.ndarray]:
    """Mean over the interval's cycles of the charged V squared, VID and 1/V, in their own LSBs.

    Every cycle charges the midpoint of the rail range, half the sum of its
    two ends, so the mean is the interval's sum over 2N.
    """
    slot = inputs.slot
    cycles = 2.0 * float(slot.length)
    return (np.asarray(slot.vsq_sum, dtype=np.float64) / cycles,
            np.asarray(slot.vid_sum, dtype=np.float64) / cycles,
            np.asarray(slot.vinv_sum, dtype=np.float64) / cycles)


def dynamic_sums(inputs: PassInputs) -> np.ndarray:
    energy = np.asarray(inputs.core_energy, dtype=np.float64)
    sums = energy.reshape(UNCORE, CORES_PER_CLUSTER).sum(axis=1)
    return np.append(sums, float(inputs.uncore_dyn) * float(inputs.slot.length))


def vid_volts(vid: float) -> float:
    return 0.45 + 0.005 * min(vid, VID_TOP)


def domain_terms(inputs: PassInputs) -> tuple[np.ndarray, np.ndarray]:
    """Dynamic energy in joules and leakage in watts per domain over the interval.

    A bypassed core is charged at the rail's mean V squared. A regulating
    core is charged at V_rail x V_core, the mean V squared times its exact
    V_core times the mean 1/V, and leaks one eighth of the domain's table at
    its own VID, drawn from the rail at V_rail / V_core with V_rail at the
    rail VID of the interval. The regulating cores' leakage uses the inputs
    that the core leakage run took.
    """
    slot = inputs.slot
    vsq_mean, _, vinv_mean = interval_means(inputs)
    energy = np.asarray(inputs.core_energy, dtype=np.float64) * ENERGY_LSB
    dynamic = np.zeros(NUM_DOMAINS)
    leak = np.zeros(NUM_DOMAINS)
    for d in range(NUM_DOMAINS):
        vsq = vsq_mean[d] / VSQ_ONE
        rail = leakage_watts(inputs.table, inputs.temperature[d], slot.vid[d], inputs.axis, inputs.scale[d])
        if d == UNCORE:
            dynamic[d] = float(inputs.uncore_dyn) * float(slot.length) * ENERGY_LSB * vsq
            leak[d] = rail
            continue
        for j in range(CORES_PER_CLUSTER):
            k = CORES_PER_CLUSTER * d + j
            core = slot.cores[k]
            if not core.regulating:
                dynamic[d] += energy[k] * vsq
                leak[d] += rail / CORES_PER_CLUSTER
                continue
            v_core = vid_volts(core.vid)
            dynamic[d] += energy[k] * vsq * v_core * vinv_mean[d] / 2.0 ** 14
            if slot.core_leak_inputs is not None:
                temperatures, axis, scales, table = slot.core_leak_inputs
                own = leakage_watts(table, temperatures[d], core.vid, axis, scales[d])
                leak[d] += own / CORES_PER_CLUSTER * vid_volts(slot.vid[d]) / v_core
    return dynamic, leak


def domain_power(inputs: PassInputs) -> np.ndarray:
    """Watts per domain: energy at the charged voltages over N / 400 MHz, plus leakage.

    Leakage is taken at whole VID codes on the hardware's points and
    weights, because the table is indexed by a whole code.
    """
    dynamic, leak = domain_terms(inputs)
    seconds = inputs.slot.length / CLOCK_HZ
    return dynamic / seconds + leak


def domain_energy(inputs: PassInputs) -> np.ndarray:
    """Joules per domain over the interval."""
    dynamic, leak = domain_terms(inputs)
    return dynamic + leak * inputs.slot.length / CLOCK_HZ


def relative_errors(fixed_power: list[int], reference: np.ndarray) -> np.ndarray:
    """|fixed - float| / float per domain, NaN where the reference is zero."""
    fixed = np.asarray(fixed_power, dtype=np.float64) * ENERGY_LSB
    with np.errstate(divide="ignore", invalid="ignore"):
        error = np.abs(fixed - reference) / reference
    return np.where(reference > 0, error, np.nan)


def code_errors(inputs: PassInputs) -> np.ndarray:
    """Distance of each stored VSQ, VID and 1/V code from its float mean, in LSBs, shape (3, 9)."""
    slot = inputs.slot
    codes = np.array([slot.vsq, slot.vid, slot.vinv], dtype=np.float64)
    return np.abs(codes - np.array(interval_means(inputs)))
