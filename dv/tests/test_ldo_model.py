# =============================================================================
# test_ldo_model.py : directed checks of the LDO control model
# =============================================================================

from __future__ import annotations

import random
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
from pmc_model import ldo, sequencer, vtr  # noqa: E402
from pmc_model.ldo import BYPASS, CORES, LEGS_MAX, RAMP, REGULATE, Window  # noqa: E402

END = Window(restart=True, take=False, last=True)
RUN = Window(restart=False, take=True)
IDLE = Window()


class Unit:
    """The LDO model with cluster 0 enabled and every other input held by the test."""

    def __init__(self, limit: int = 4, lower: int = 100, upper: int = 120, rail: int = 60,
                 loop: int = ldo.LOOP_RESET, enable: bool = True, mask: int = 0xFF) -> None:
        self.model = ldo.LdoModel()
        self.model.set_register("LDO_LIMIT[0]", limit)
        self.model.set_register("LDO_TARGET[0]", ldo.target_word(lower, upper))
        self.model.set_register("LDO_LOOP[0]", loop)
        self.model.set_register("LDO_CTRL[0]", ldo.ctrl_word(enable, mask))
        self.inputs = ldo.LdoInputs(hold=[False] * ldo.CLUSTERS, vid_low=[rail] * ldo.CLUSTERS)
        self.inputs.core_min = [200] * CORES
        # a restart copies the targets and loop settings, and rlow takes R
        self.cycle(IDLE)

    def cycle(self, window: Window = RUN, **changes) -> list[ldo.CoreStep]:
        inputs = self.inputs
        inputs.windows = [window] + [IDLE] * (ldo.CLUSTERS - 1)
        for name, value in changes.items():
            setattr(inputs, name, value)
        steps = self.model.evaluate(inputs)
        self.model.step(inputs)
        inputs.fault_clear = 0
        inputs.clear = 0
        return steps

    def core(self, k: int = 0) -> ldo.CoreState:
        return self.model.cores[k]

    def regulate(self, steps: int = 1) -> None:
        """Window ends above UPPER until u reaches the given number of steps."""
        for _ in range(steps):
            self.cycle(RUN)
            self.cycle(END)
        self.cycle(RUN)


def test_reset_values():
    unit = ldo.LdoModel()
    assert unit.legs() == [LEGS_MAX] * CORES
    assert unit.modes() == [BYPASS] * CORES
    assert unit.vrefs() == [0] * CORES
    assert unit.bypass() == [True] * ldo.CLUSTERS
    assert unit.transfer_ok() == [False] * ldo.CLUSTERS
    assert unit.read("LDO_CORE[5]") == ldo.CORE_RESET
    assert all(unit.read(f"{name}[3]") == 0 for name in ldo.COUNT_REGISTERS)


def test_disabled_stays_in_bypass_whatever_the_inputs():
    unit = Unit(enable=False)
    generator = random.Random(3)
    for _ in range(400):
        unit.cycle(generator.choice([RUN, END, IDLE]),
                   cmp=[generator.randrange(16) for _ in range(CORES)],
                   core_min=[generator.randrange(256) for _ in range(CORES)],
                   emergency_now=[generator.random() < 0.1 for _ in range(CORES)],
                   warning=[generator.random() < 0.1 for _ in range(2 * CORES)],
                   vid_low=[generator.randrange(151) for _ in range(ldo.CLUSTERS)])
        assert unit.model.legs() == [LEGS_MAX] * CORES
        assert not any(state.trim or state.fault for state in unit.model.cores)
        assert unit.model.transfer_ok() == [False] * ldo.CLUSTERS
    assert unit.model.read("LDO_BACKOFFS[0]") == 0 and unit.model.read("LDO_LOWERED[0]") == 0


def test_window_end_above_upper_raises_u_and_enters_regulation():
    unit = Unit()
    unit.cycle(RUN)
    steps = unit.cycle(END)
    assert steps[0].rise and unit.core().trim == 1
    assert unit.core().vref == 59 and unit.core().mode == REGULATE and unit.core().count == LEGS_MAX
    assert unit.model.read("LDO_LOWERED[0]") == 0
    unit.cycle(RUN)
    assert unit.model.read("LDO_LOWERED[0]") == 8
    # cores of other clusters are disabled and stay in bypass
    assert unit.core(8).mode == BYPASS and unit.core(8).trim == 0


def test_fast_loop_steps_and_floor():
    unit = Unit(loop=ldo.loop_word(coarse=5, ramp=8, floor=240, holdoff=0))
    unit.regulate()
    assert unit.core().mode == REGULATE
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    unit.cycle(RUN)
    counts = []
    for _ in range(6):
        unit.cycle(RUN)
        counts.append(unit.core().count)
    assert counts == [250, 245, 240, 240, 240, 240]
    unit.inputs.cmp = [ldo.BELOW] * CORES
    unit.cycle(RUN)
    counts = []
    for _ in range(17):
        unit.cycle(RUN)
        counts.append(unit.core().count)
    assert counts == list(range(241, 256)) + [255, 255]
    assert unit.core().mode == REGULATE


def test_count_follows_the_code_two_edges_later():
    unit = Unit(loop=ldo.loop_word(coarse=3, ramp=8, floor=0, holdoff=0))
    unit.regulate()
    generator = random.Random(5)
    history = []
    for _ in range(300):
        code = generator.choice(ldo.THERMOMETER)
        before = unit.core().count
        flop = unit.core().cmp
        unit.cycle(RUN, cmp=[code] * CORES)
        history.append(code)
        assert unit.core().count == min(LEGS_MAX, max(0, before + ldo.count_step(flop, 3)))


def test_emergency_sets_255_and_counts_a_backoff():
    unit = Unit(loop=ldo.loop_word(coarse=4, ramp=8, floor=32, holdoff=3))
    unit.regulate()
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    for _ in range(10):
        unit.cycle(RUN)
    assert unit.core().count < LEGS_MAX
    backoffs = unit.model.read("LDO_BACKOFFS[0]")
    emergency = [False] * CORES
    emergency[0] = True
    unit.cycle(RUN, emergency_now=emergency)
    assert unit.core().count == LEGS_MAX and unit.core().mode == BYPASS
    assert unit.core().trim == 0 and unit.core().holdoff == 3
    assert unit.model.read("LDO_BACKOFFS[0]") == backoffs
    # the other cores keep regulating
    assert unit.core(1).mode == REGULATE and unit.core(1).count < LEGS_MAX
    # an emergency in bypass is no back-off
    unit.cycle(RUN, emergency_now=emergency)
    assert unit.model.read("LDO_BACKOFFS[0]") == backoffs + 1
    unit.cycle(RUN, emergency_now=[False] * CORES)
    assert unit.model.read("LDO_BACKOFFS[0]") == backoffs + 1
    # the hold-off counts window ends and blocks the rise
    for left in (2, 1, 0):
        unit.cycle(END)
        assert unit.core().trim == 0 and unit.core().holdoff == left
    unit.cycle(END)
    assert unit.core().trim == 1


def test_warning_edge_only_once():
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.regulate()
    warning = [False] * 2 * CORES
    warning[1] = True
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    for _ in range(4):
        unit.cycle(RUN)
    assert unit.core().count == 243
    steps = unit.cycle(RUN, warning=warning)
    assert steps[0].edge and unit.core().trim == 0
    assert unit.core().mode == RAMP and unit.core().count == 251
    unit.cycle(RUN)
    assert unit.core().mode == BYPASS and unit.core().count == LEGS_MAX
    assert unit.core(1).mode == REGULATE
    unit.inputs.cmp = [ldo.IN_BAND] * CORES
    unit.regulate()
    assert unit.core().trim == 1, "a warning that stays high gives no second edge"


def test_non_thermometer_code_sets_fault_and_ramps_out():
    unit = Unit(loop=ldo.loop_word(coarse=4, ramp=100, floor=32, holdoff=0))
    unit.regulate()
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    for _ in range(60):
        unit.cycle(RUN)
    assert unit.core().count == 32
    codes = [ldo.FAR_ABOVE] * CORES
    codes[0] = 0b0101
    unit.cycle(RUN, cmp=codes)
    steps = unit.cycle(RUN, cmp=[ldo.FAR_ABOVE] * CORES)
    assert steps[0].bad and unit.core().fault and unit.model.fault_event
    # the fault takes the core out from the next cycle
    assert unit.core().count == 36 and unit.core().trim == 1 and unit.core().mode == REGULATE
    unit.cycle(RUN)
    assert not unit.model.fault_event
    assert unit.core().mode == RAMP and unit.core().count == 136 and unit.core().trim == 0
    unit.cycle(RUN)
    assert unit.core().mode == RAMP and unit.core().count == 236
    unit.cycle(RUN)
    assert unit.core().mode == BYPASS and unit.core().count == LEGS_MAX
    assert unit.model.read("LDO_FAULT[0]") == 1
    # a faulted core is not enabled, so it neither rises nor blocks nothing else
    unit.cycle(END)
    assert unit.core().trim == 0 and unit.core(1).trim == 2
    unit.cycle(RUN, fault_clear=1)
    assert not unit.core().fault


def test_fault_set_wins_over_clear():
    unit = Unit()
    codes = [ldo.IN_BAND] * CORES
    codes[2] = 0b1000
    unit.cycle(RUN, cmp=codes)
    unit.cycle(RUN, fault_clear=1 << 2)
    assert unit.core(2).fault
    unit.cycle(RUN, cmp=[ldo.IN_BAND] * CORES)
    unit.cycle(RUN, fault_clear=1 << 2)
    assert not unit.core(2).fault
    # a masked core takes no fault
    unit = Unit(mask=0xFE)
    unit.cycle(RUN, cmp=[0b1010] * CORES)
    unit.cycle(RUN)
    assert not unit.core(0).fault and unit.core(1).fault


def test_rise_rules():
    # limit
    unit = Unit(limit=2)
    unit.regulate(4)
    assert unit.core().trim == 2
    # the reference stays at or above VID 0
    unit = Unit(limit=15, rail=3)
    unit.regulate(6)
    assert unit.core().trim == 3 and unit.core().vref == 0
    # TrimLower at the same window end
    unit = Unit()
    unit.cycle(RUN)
    unit.cycle(Window(restart=True, last=True, lower=True))
    assert unit.core().trim == 0
    # inside the band and exactly at the targets
    for minimum in (100, 110, 120):
        unit = Unit()
        unit.inputs.core_min = [minimum] * CORES
        unit.regulate()
        assert unit.core().trim == 0


def test_fall_and_hold():
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.regulate(3)
    assert unit.core().trim == 3
    unit.inputs.core_min = [90] * CORES
    unit.cycle(RUN)
    unit.cycle(RUN)
    steps = unit.cycle(END)
    assert steps[0].fall and unit.core().trim == 2
    assert unit.model.read("LDO_RAISED[0]") == 0
    unit.cycle(RUN, hold=[True] + [False] * 7)
    assert unit.core().trim == 0
    assert unit.model.read("LDO_RAISED[0]") == 8


def test_rail_fall_keeps_the_reference():
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.regulate(3)
    assert unit.core().vref == 57
    unit.cycle(RUN, vid_low=[58] + [60] * 7)
    assert unit.core().trim == 1 and unit.core().vref == 57
    unit.cycle(RUN, vid_low=[56] + [60] * 7)
    assert unit.core().trim == 0 and unit.core().vref == 56
    # a raise of R leaves u, so the reference rises with it
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.regulate(2)
    unit.cycle(RUN, vid_low=[64] + [60] * 7)
    assert unit.core().trim == 2 and unit.core().vref == 62


def test_ramp_blocks_rise_and_takes_ceiling_cycles():
    unit = Unit(loop=ldo.loop_word(coarse=4, ramp=7, floor=0, holdoff=0))
    unit.regulate()
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    for _ in range(80):
        unit.cycle(RUN)
    assert unit.core().count == 0
    unit.cycle(RUN, hold=[True] + [False] * 7)
    cycles = 1
    unit.inputs.hold = [False] * 8
    while unit.core().mode == RAMP:
        steps = unit.cycle(END if cycles == 3 else RUN)
        if cycles == 3:
            assert not steps[0].rise
        cycles += 1
    assert cycles == -(-255 // 7)
    assert unit.core().count == LEGS_MAX


def test_transfer_ok_and_counts():
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    assert unit.model.transfer_ok()[0] is False
    unit.regulate()
    assert unit.model.transfer_ok()[0]
    # one core below LOWER blocks it
    minimum = [200] * CORES
    minimum[3] = 99
    unit.cycle(RUN, core_min=minimum)
    unit.cycle(RUN)
    assert not unit.model.transfer_ok()[0]
    unit.cycle(IDLE, core_min=[200] * CORES)
    unit.cycle(RUN)
    assert unit.model.transfer_ok()[0]
    # mask 0 and a masked core block it
    unit.model.set_register("LDO_CTRL[0]", ldo.ctrl_word(True, 0x7F))
    unit.cycle(RUN)
    assert not unit.model.transfer_ok()[0]
    unit.model.set_register("LDO_CTRL[0]", ldo.ctrl_word(True, 0))
    unit.cycle(RUN)
    assert not unit.model.transfer_ok()[0]
    # transfers and the clear, each in the count two edges later
    unit.cycle(Window(restart=True, last=True, lower=True, transfer=True))
    assert unit.model.read("LDO_TRANSFERS[0]") == 0
    unit.cycle(Window(restart=True, last=True, lower=True, transfer=True), clear=1)
    assert unit.model.read("LDO_TRANSFERS[0]") == 1
    unit.cycle(RUN, clear=1)
    assert unit.model.read("LDO_TRANSFERS[0]") == 1
    unit.cycle(RUN)
    assert unit.model.read("LDO_TRANSFERS[0]") == 0


def test_dropout_counts_cycles():
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.regulate()
    before = unit.model.read("LDO_DROPOUT[0]")
    unit.cycle(RUN, cmp=[ldo.BELOW] * CORES)
    for _ in range(5):
        unit.cycle(RUN)
    assert unit.core().count == LEGS_MAX
    assert unit.model.read("LDO_DROPOUT[0]") - before == 4
    unit.cycle(RUN)
    assert unit.model.read("LDO_DROPOUT[0]") - before == 5


def test_counts_two_edges_after_their_cycle_and_saturate():
    unit = Unit()
    unit.model.clusters[0].lowered = ldo.COUNT_MAX - 3
    unit.cycle(RUN)
    steps = unit.cycle(END)
    assert all(step.rise for step in steps[:8]) and unit.core().trim == 1
    assert unit.model.read("LDO_LOWERED[0]") == ldo.COUNT_MAX - 3 and unit.model.added[0]["lowered"] == 0
    unit.cycle(RUN)
    assert unit.model.read("LDO_LOWERED[0]") == ldo.COUNT_MAX and unit.model.added[0]["lowered"] == 8
    # a clear restarts the six counts two edges after its cycle
    unit.cycle(RUN, clear=1)
    assert unit.model.read("LDO_LOWERED[0]") == ldo.COUNT_MAX and unit.model.cleared == 0
    unit.cycle(RUN)
    assert unit.model.cleared == 1
    assert all(unit.model.read(f"{name}[0]") == 0 for name in ldo.COUNT_REGISTERS)


def test_window_minimum_follows_restart_and_take():
    unit = Unit()
    unit.cycle(IDLE, core_min=[50] * CORES)
    unit.cycle(IDLE, core_min=[200] * CORES)
    # code 50 sits in the flop of the restart cycle and is not taken
    unit.cycle(RUN)
    assert unit.model.window_minimum(0) == 200
    unit.cycle(Window(restart=False, take=False), core_min=[10] * CORES)
    unit.cycle(Window(restart=False, take=False), core_min=[200] * CORES)
    assert unit.core().minimum == 200


def test_transfer_rule_of_the_trim_decisions():
    unit = vtr.TrimDecisionModel()
    unit.set_register("VTR_LIMIT[0]", 4)
    unit.set_register("VTR_TARGET[0]", vtr.target_word(100, 120))
    unit.set_register("VTR_WINDOW[0]", vtr.window_word(1, 2, 0))
    seq = [vtr.SeqTrim(True, False, 1, 0, False, False)] * vtr.CLUSTERS
    inputs = (False, [110] * vtr.CLUSTERS, [False] * 128, [False] * 128, [False] * vtr.CLUSTERS, seq)
    unit.step(*inputs)
    unit.set_register("VTR_CTRL[0]", 1)
    for _ in range(2):
        unit.evaluate(*inputs)
        unit.step(*inputs)
    unit.transfer_ok = [True] + [False] * 7
    strobe = (True,) + inputs[1:]
    decision = unit.evaluate(*strobe)[0]
    assert decision.command == vtr.LOWER and decision.transfer and decision.reason == "transfer"
    assert unit.windows[0] == (True, False, True, True, True)
    unit.transfer_ok = [False] * 8
    unit.pending = None
    assert unit.evaluate(*strobe)[0].command == vtr.KEEP
    assert unit.windows[0] == (True, False, True, False, False)
    # below LOWER raises the rail and is no transfer
    unit.transfer_ok = [True] * 8
    low = (True, [90] * vtr.CLUSTERS) + inputs[2:]
    assert unit.evaluate(*low)[0].command == vtr.RAISE
    # at L no transfer
    at_limit = [vtr.SeqTrim(True, False, 4, 0, False, False)] * vtr.CLUSTERS
    assert unit.evaluate(*(strobe[:5] + (at_limit,)))[0].command == vtr.KEEP
    unit.step(*strobe)
    assert unit.read("VTR_LOWERED[0]") == 0


def test_sequencer_hold_and_gate():
    assert sequencer.ldo_hold(False, False, False, False, 8, 8, 3, 3)
    assert not sequencer.ldo_hold(True, False, False, False, 8, 8, 3, 3)
    assert sequencer.ldo_hold(True, False, False, False, 9, 8, 3, 3)
    assert sequencer.ldo_hold(True, False, False, False, 8, 8, 4, 3)
    assert not sequencer.ldo_hold(True, False, False, False, 8, 8, 2, 3)
    assert sequencer.ldo_hold(True, True, False, False, 8, 8, 3, 3)
    assert sequencer.ldo_hold(True, False, False, True, 8, 8, 3, 3)
    assert sequencer.divider_raise_allowed(True) and not sequencer.divider_raise_allowed(False)


@pytest.mark.parametrize("data, refused", [(ldo.loop_word(0, 8), True), (ldo.loop_word(4, 0), True),
                                           (ldo.loop_word(1, 1, 0, 0), False)])
def test_register_rules(data, refused):
    registers = model.RegisterModel()
    offset = model.BY_NAME["LDO_LOOP[2]"].offset
    assert (registers.write_error(offset, data=data) is not None) == refused
    offset = model.BY_NAME["LDO_TARGET[2]"].offset
    assert registers.write_error(offset, data=ldo.target_word(5, 4)) == "range"
    assert registers.write_error(offset, data=ldo.target_word(4, 4)) is None
    limit = model.BY_NAME["LDO_LIMIT[2]"].offset
    assert registers.write_error(limit, data=3) is None
    registers.ldo_bypass[2] = False
    assert registers.write_error(limit, data=3) == "ldo_regulating"
    registers.ldo_bypass[2] = True
    registers.write(model.BY_NAME["LDO_CTRL[2]"].offset, ldo.ctrl_word(True))
    assert registers.write_error(limit, data=3) == "ldo_enabled"
    registers.write(model.BY_NAME["CTRL"].offset, 0x2)
    assert registers.write_error(model.BY_NAME["LDO_CTRL[2]"].offset, data=0) == "locked"
    assert registers.write_error(model.BY_NAME["LDO_FAULT[2]"].offset, data=1) is None
    assert registers.write(model.BY_NAME["LDO_CLEAR"].offset, 0x5).pulses == ["LDO_CLEAR[0]", "LDO_CLEAR[2]"]


def test_thermometer_codes():
    assert ldo.thermometer(50.0, 50.0) == ldo.IN_BAND
    assert ldo.thermometer(51.5, 50.0) == ldo.ABOVE
    assert ldo.thermometer(55.0, 50.0) == ldo.FAR_ABOVE
    assert ldo.thermometer(48.5, 50.0) == ldo.BELOW
    assert ldo.thermometer(45.0, 50.0) == ldo.FAR_BELOW
    for code in range(16):
        assert (code in ldo.THERMOMETER) == (code not in ldo.NON_THERMOMETER)
    assert ldo.Window.decode(Window(restart=True, transfer=True).encode()) == Window(restart=True, transfer=True)


HEADER_NAMES = {
    "PMC_LDO_LOWERED": ("LDO_LOWERED", ldo.CLUSTERS), "PMC_LDO_RAISED": ("LDO_RAISED", ldo.CLUSTERS),
    "PMC_LDO_BACKOFFS": ("LDO_BACKOFFS", ldo.CLUSTERS), "PMC_LDO_TRANSFERS": ("LDO_TRANSFERS", ldo.CLUSTERS),
    "PMC_LDO_DROPOUT": ("LDO_DROPOUT", ldo.CLUSTERS), "PMC_LDO_CORE": ("LDO_CORE", CORES),
    "PMC_LDO_CTRL": ("LDO_CTRL", ldo.CLUSTERS), "PMC_LDO_LIMIT": ("LDO_LIMIT", ldo.CLUSTERS),
    "PMC_LDO_TARGET": ("LDO_TARGET", ldo.CLUSTERS), "PMC_LDO_LOOP": ("LDO_LOOP", ldo.CLUSTERS),
    "PMC_LDO_FAULT": ("LDO_FAULT", ldo.CLUSTERS),
}


@pytest.mark.parametrize("c_name", sorted(HEADER_NAMES))
def test_header_offsets_match_the_model(c_name):
    import regmap

    name, count = HEADER_NAMES[c_name]
    macro = getattr(regmap, c_name, None)
    assert macro is not None, f"pmc_regs.h has no {c_name}"
    for index in range(count):
        assert macro(index) == model.BY_NAME[f"{name}[{index}]"].offset, f"{c_name}({index})"


def test_header_constants_match_the_model():
    import regmap

    assert getattr(regmap, "PMC_LDO_CLEAR", None) == model.BY_NAME["LDO_CLEAR"].offset
    assert getattr(regmap, "PMC_INT_LDO_FAULT", None) == 1 << 18
    resets = {"PMC_LDO_CTRL_RESET": ldo.CTRL_RESET, "PMC_LDO_LIMIT_RESET": ldo.LIMIT_RESET,
              "PMC_LDO_TARGET_RESET": ldo.TARGET_RESET, "PMC_LDO_LOOP_RESET": ldo.LOOP_RESET}
    for c_name, value in resets.items():
        assert getattr(regmap, c_name, None) == value, c_name


def test_fault_event_once_per_set_and_again_on_a_clear():
    unit = Unit()
    codes = [ldo.IN_BAND] * CORES
    codes[1] = 0b0100
    unit.cycle(RUN, cmp=codes)
    steps = unit.cycle(RUN)
    assert steps[1].bad and unit.model.fault_event
    unit.cycle(RUN)
    assert not unit.model.fault_event, "a fault already set raises no second event"
    unit.cycle(RUN, fault_clear=1 << 1)
    assert unit.model.fault_event and unit.core(1).fault, "a set that meets a clear raises the event again"
    unit.cycle(RUN, cmp=[ldo.IN_BAND] * CORES)
    unit.cycle(RUN, fault_clear=1 << 1)
    assert not unit.core(1).fault and not unit.model.fault_event


# =============================================================================
# Boost from the hint history
# =============================================================================


def hints(value: int, core: int | None = None) -> list[int]:
    """Every core at value, or only the given core."""
    if core is None:
        return [value] * CORES
    result = [0] * CORES
    result[core] = value
    return result


def boosted_unit(boost: int = ldo.BOOST_RECOMMENDED, coarse: int = 4, floor: int = 32, ramp: int = 8,
                 **extra) -> Unit:
    """Cluster 0 regulating at u = 1 with the count walked down to the floor."""
    unit = Unit(loop=ldo.loop_word(coarse=coarse, ramp=ramp, floor=floor, holdoff=0), **extra)
    unit.model.set_register("LDO_BOOST[0]", boost)
    unit.regulate()
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    for _ in range(80):
        unit.cycle(RUN)
    unit.inputs.cmp = [ldo.IN_BAND] * CORES
    unit.cycle(RUN)
    unit.cycle(RUN)
    assert unit.core().mode == REGULATE and unit.core().count == floor
    return unit


def test_boost_reset_and_fields():
    assert ldo.boost_fields(ldo.BOOST_RESET) == (False, 2, 4, 32)
    assert ldo.BOOST_RECOMMENDED == 0x2004_0201
    assert ldo.boost_word(True, 3, 15, 200) == 0xC80F_0301
    settings = ldo.LdoSettings()
    assert (settings.boost_enable, settings.boost_window, settings.boost_threshold, settings.boost_hold) == \
        ldo.boost_fields(ldo.BOOST_RESET)
    assert ldo.LdoModel().read("LDO_BOOSTS[4]") == 0


def test_boost_in_regulation_holds_255_for_hold_cycles():
    unit = boosted_unit()
    steps = unit.cycle(RUN, hint=hints(15))
    assert steps[0].boost and steps[0].hint_rise == 15
    assert unit.core().count == LEGS_MAX and unit.core().mode == REGULATE and unit.core().hold == 32
    assert unit.core().trim == 1 and unit.core().vref == 59
    # Wb 2: the same step boosts again in the next cycle and restarts the hold
    steps = unit.cycle(RUN)
    assert steps[0].boost and unit.core().hold == 32
    counts, holds = [], []
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    for _ in range(34):
        steps = unit.cycle(RUN)
        assert not steps[0].boost
        counts.append(unit.core().count)
        holds.append(unit.core().hold)
    # 255 through the 32 cycles of the hold, then the loop resumes from 255 on the far-above code
    assert counts[:32] == [LEGS_MAX] * 32 and counts[32:] == [251, 247]
    assert holds[:32] == list(range(31, -1, -1))
    # two cores' boosts per cycle for two cycles in every core of cluster 0
    assert unit.model.read("LDO_BOOSTS[0]") == 2 * ldo.CORES_PER_CLUSTER
    assert unit.model.events["hold_expire"] >= 1 and unit.model.events["hold_restart"] >= 1


@pytest.mark.parametrize("window", [1, 2, 3, 4])
def test_a_held_step_boosts_in_window_consecutive_cycles(window):
    unit = boosted_unit(boost=ldo.boost_word(True, window, 4, 10))
    flags = [unit.cycle(RUN, hint=hints(9, 0))[0].boost for _ in range(8)]
    assert flags == [True] * window + [False] * (8 - window)
    assert unit.model.read("LDO_BOOSTS[0]") == window
    # a falling hint never boosts
    flags = [unit.cycle(RUN, hint=hints(0, 0))[0].boost for _ in range(6)]
    assert not any(flags)
    assert unit.core(0).hold == max(0, 10 - (8 - window) - 6)


@pytest.mark.parametrize("threshold", [1, 4, 14, 15])
def test_threshold_edges(threshold):
    unit = boosted_unit(boost=ldo.boost_word(True, 1, threshold, 5))
    base = 15 - threshold
    unit.cycle(RUN, hint=hints(base))
    for _ in range(8):
        unit.cycle(RUN)
    # one below the threshold gives nothing
    steps = unit.cycle(RUN, hint=hints(14))
    assert not steps[0].boost and steps[0].hint_rise == 14 - base
    for _ in range(8):
        unit.cycle(RUN, hint=hints(base))
    steps = unit.cycle(RUN, hint=hints(15))
    assert steps[0].boost and steps[0].hint_rise == threshold


def test_past_shifts_while_the_boost_is_off():
    unit = boosted_unit(boost=ldo.boost_word(False, 4, 4, 8))
    steps = unit.cycle(RUN, hint=hints(15))
    assert not steps[0].boost and steps[0].hint_rise == 15 and unit.core().count == 32
    assert unit.core().past == [15, 0, 0, 0]
    # enabled in the next cycle, the step of the cycle before is seen over the four-cycle window
    unit.model.set_register("LDO_BOOST[0]", ldo.boost_word(True, 4, 4, 8))
    flags = [unit.cycle(RUN)[0].boost for _ in range(5)]
    assert flags == [True, True, True, False, False]


def test_emergency_wins_and_the_boost_still_counts():
    unit = boosted_unit()
    emergency = [False] * CORES
    emergency[0] = True
    before = unit.model.read("LDO_BOOSTS[0]")
    steps = unit.cycle(RUN, hint=hints(15), emergency_now=emergency)
    assert steps[0].boost and steps[0].emergency
    assert unit.core().mode == BYPASS and unit.core().count == LEGS_MAX and unit.core().hold == 0
    assert unit.core().trim == 0
    assert unit.core(1).mode == REGULATE and unit.core(1).hold == 32
    assert unit.model.events["boost_emergency"] == 1
    assert unit.model.read("LDO_BOOSTS[0]") == before
    unit.cycle(RUN)
    assert unit.model.read("LDO_BOOSTS[0]") == before + ldo.CORES_PER_CLUSTER


def test_warning_edge_with_a_boost_goes_to_bypass_not_ramp():
    unit = boosted_unit()
    unit.model.set_register("LDO_LOOP[0]", ldo.loop_word(holdoff=3))
    unit.cycle(IDLE)
    unit.cycle(RUN)
    warning = [False] * 2 * CORES
    warning[0] = True
    backoffs = unit.model.read("LDO_BACKOFFS[0]")
    steps = unit.cycle(RUN, hint=hints(15), warning=warning)
    assert steps[0].boost and steps[0].edge
    assert unit.core().mode == BYPASS and unit.core().count == LEGS_MAX and unit.core().trim == 0
    assert unit.core().holdoff == 3 and unit.core().hold == 0
    assert unit.model.read("LDO_BACKOFFS[0]") == backoffs
    unit.cycle(RUN)
    assert unit.model.read("LDO_BACKOFFS[0]") == backoffs + 1, "the edge is a back-off, the boost is not"


def test_sequencer_hold_with_a_boost_goes_to_bypass():
    unit = boosted_unit()
    steps = unit.cycle(RUN, hint=hints(15), hold=[True] + [False] * 7)
    assert steps[0].boost and steps[0].trim == 0
    assert unit.core().mode == BYPASS and unit.core().count == LEGS_MAX and unit.core().hold == 0
    # without the boost the same hold starts a ramp
    unit = boosted_unit()
    unit.cycle(RUN, hold=[True] + [False] * 7)
    assert unit.core().mode == RAMP and unit.core().count == 40


def test_boost_ends_a_ramp():
    unit = boosted_unit(ramp=1)
    unit.cycle(RUN, hold=[True] + [False] * 7)
    unit.inputs.hold = [False] * 8
    for _ in range(5):
        unit.cycle(RUN)
    assert unit.core().mode == RAMP and unit.core().count == 38
    steps = unit.cycle(RUN, hint=hints(15))
    assert steps[0].boost
    assert unit.core().mode == BYPASS and unit.core().count == LEGS_MAX and unit.core().hold == 0
    assert unit.model.events["boost_ramp"] == ldo.CORES_PER_CLUSTER


def test_bypass_entry_with_a_boost_loads_the_hold():
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.model.set_register("LDO_BOOST[0]", ldo.boost_word(True, 1, 4, 6))
    unit.cycle(RUN)
    steps = unit.cycle(END, hint=hints(15))
    assert steps[0].rise and steps[0].boost
    assert unit.core().mode == REGULATE and unit.core().hold == 6 and unit.core().count == LEGS_MAX
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    counts = []
    for _ in range(9):
        unit.cycle(RUN)
        counts.append(unit.core().count)
    assert counts == [LEGS_MAX] * 6 + [251, 247, 243]
    # a boost in bypass without a rise keeps the core in bypass and loads no hold
    unit = Unit()
    unit.model.set_register("LDO_BOOST[0]", ldo.BOOST_RECOMMENDED)
    steps = unit.cycle(RUN, hint=hints(15))
    assert steps[0].boost and unit.core().mode == BYPASS and unit.core().hold == 0


def test_hold_zero_gives_one_cycle_at_255():
    unit = boosted_unit(boost=ldo.boost_word(True, 1, 4, 0))
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    unit.cycle(RUN, hint=hints(15))
    assert unit.core().count == LEGS_MAX and unit.core().hold == 0
    unit.cycle(RUN)
    assert unit.core().count == 251


def test_hold_restart_by_a_further_boost():
    unit = boosted_unit(boost=ldo.boost_word(True, 1, 4, 10))
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    unit.cycle(RUN, hint=hints(5))
    for _ in range(4):
        unit.cycle(RUN)
    assert unit.core().hold == 6
    unit.cycle(RUN, hint=hints(10))
    assert unit.core().hold == 10
    counts = []
    for _ in range(12):
        unit.cycle(RUN)
        counts.append(unit.core().count)
    assert counts == [LEGS_MAX] * 10 + [251, 247]


def test_rail_fall_and_rise_with_a_boost():
    # u 3, a fall of 2 keeps u 1 and the boost acts as in regulation with the reference kept
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.model.set_register("LDO_BOOST[0]", ldo.BOOST_RECOMMENDED)
    unit.regulate(3)
    assert unit.core().vref == 57
    steps = unit.cycle(RUN, vid_low=[58] + [60] * 7, hint=hints(15))
    assert steps[0].boost and unit.core().trim == 1 and unit.core().vref == 57
    assert unit.core().mode == REGULATE and unit.core().hold == 32
    # a further fall to u 0 ends the regulation in bypass instead of a ramp, clearing the hold
    steps = unit.cycle(RUN, vid_low=[56] + [60] * 7)
    assert steps[0].boost and unit.core().trim == 0
    assert unit.core().mode == BYPASS and unit.core().hold == 0
    # a rise of R_low moves the reference with the rail, and the boost acts in regulation
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.model.set_register("LDO_BOOST[0]", ldo.BOOST_RECOMMENDED)
    unit.regulate(2)
    steps = unit.cycle(RUN, vid_low=[63] + [60] * 7, hint=hints(15))
    assert steps[0].boost and unit.core().vref == 61 and unit.core().hold == 32
    assert unit.model.events["boost_rail_rise"] >= 1


def test_window_end_fall_with_a_boost():
    unit = Unit(loop=ldo.loop_word(holdoff=0))
    unit.model.set_register("LDO_BOOST[0]", ldo.BOOST_RECOMMENDED)
    unit.regulate(2)
    unit.inputs.core_min = [90] * CORES
    unit.cycle(RUN)
    unit.cycle(RUN)
    steps = unit.cycle(END, hint=hints(15))
    assert steps[0].fall and steps[0].boost
    assert unit.core().trim == 1 and unit.core().mode == REGULATE and unit.core().hold == 32
    steps = unit.cycle(RUN)
    unit.cycle(RUN)
    steps = unit.cycle(END)
    assert steps[0].fall and unit.core().trim == 0
    # the held count is 255, so the ramp ends at once and clears the hold
    assert unit.core().mode == BYPASS and unit.core().count == LEGS_MAX and unit.core().hold == 0


def test_disabling_the_boost_lets_the_hold_run_out():
    unit = boosted_unit(boost=ldo.boost_word(True, 1, 4, 5))
    unit.cycle(RUN, hint=hints(15))
    unit.model.set_register("LDO_BOOST[0]", ldo.boost_word(False, 1, 4, 5))
    unit.inputs.cmp = [ldo.FAR_ABOVE] * CORES
    counts = []
    for step in range(8):
        unit.cycle(RUN, hint=hints(0 if step % 2 else 15))
        counts.append(unit.core().count)
    assert counts == [LEGS_MAX] * 5 + [251, 247, 243]
    assert unit.model.events["hold_after_disable"] == 5 * ldo.CORES_PER_CLUSTER


def test_no_boost_without_the_core_enabled():
    unit = boosted_unit(mask=0xFD)
    steps = unit.cycle(RUN, hint=hints(15))
    assert steps[0].boost and not steps[1].boost
    # a faulted core is not enabled
    unit = boosted_unit()
    codes = [ldo.IN_BAND] * CORES
    codes[2] = 0b0110
    unit.cycle(RUN, cmp=codes)
    unit.cycle(RUN, cmp=[ldo.IN_BAND] * CORES)
    assert unit.core(2).fault
    steps = unit.cycle(RUN, hint=hints(15))
    assert not steps[2].boost and steps[3].boost
    # cluster disabled
    unit = Unit(enable=False)
    unit.model.set_register("LDO_BOOST[0]", ldo.BOOST_RECOMMENDED)
    steps = unit.cycle(RUN, hint=hints(15))
    assert not any(step.boost for step in steps)


def test_clear_restarts_the_boost_count():
    unit = boosted_unit()
    unit.cycle(RUN, hint=hints(15, 3))
    unit.cycle(RUN)
    assert unit.model.read("LDO_BOOSTS[0]") == 1
    unit.cycle(RUN, hint=hints(0, 3), clear=1)
    assert unit.model.read("LDO_BOOSTS[0]") == 2
    unit.cycle(RUN)
    assert unit.model.read("LDO_BOOSTS[0]") == 0
    # the additions of the clear cycle count after it
    unit.cycle(RUN)
    unit.cycle(RUN, hint=hints(15, 3), clear=1)
    assert unit.model.read("LDO_BOOSTS[0]") == 0
    unit.cycle(RUN)
    assert unit.model.read("LDO_BOOSTS[0]") == 1
    # the other counts restart with it
    assert all(unit.model.read(f"{name}[0]") == 0 for name in ldo.COUNT_REGISTERS if name != "LDO_BOOSTS")


def test_dropout_during_the_hold():
    unit = boosted_unit()
    unit.cycle(RUN, hint=hints(15), cmp=[ldo.BELOW] * CORES)
    before = unit.model.read("LDO_DROPOUT[0]")
    for _ in range(3):
        unit.cycle(RUN)
    assert unit.model.read("LDO_DROPOUT[0]") == before + 2
    unit.cycle(RUN)
    assert unit.model.read("LDO_DROPOUT[0]") == before + 3
    assert unit.model.events["hold_dropout"] >= 3


def test_charge_view_of_a_held_core():
    unit = boosted_unit()
    views = unit.model.charge_inputs(unit.inputs)
    assert views[0].mode == REGULATE and views[0].count == 32 and views[0].floor == 32
    assert views[0].vref == 59 and views[0].rail == 60 and views[0].rlow == 60 and not views[0].held
    unit.cycle(RUN, hint=hints(15))
    unit.inputs.hint = hints(15)
    unit.cycle(RUN)
    unit.model.evaluate(unit.inputs)
    view = unit.model.charge_views[0]
    assert view.held and not view.boost and view.hold == 32 and view.count == LEGS_MAX
    assert view.cmp == ldo.IN_BAND and view.thermo and not view.dropout


@pytest.mark.parametrize("window, threshold, refused", [
    (0, 4, True), (5, 4, True), (6, 4, True), (7, 4, True), (2, 0, True),
    (1, 1, False), (4, 15, False), (2, 4, False)])
def test_boost_register_rules(window, threshold, refused):
    registers = model.RegisterModel()
    offset = model.BY_NAME["LDO_BOOST[5]"].offset
    assert offset == 0xFC0 + 4 * 5
    data = ldo.boost_word(True, window, threshold, 255)
    assert (registers.write_error(offset, data=data) == "range") == refused
    access = registers.write(offset, data)
    assert access.error == refused
    assert registers.get("LDO_BOOST[5]") == (ldo.BOOST_RESET if refused else data)
    registers.write(model.BY_NAME["CTRL"].offset, 0x2)
    assert registers.write_error(offset, data=ldo.BOOST_RECOMMENDED) == "locked"
    assert model.BY_NAME["LDO_BOOSTS[5]"].offset == 0xDE0 + 4 * 5
    assert model.BY_NAME["LDO_BOOSTS[5]"].access == model.RO
    assert registers.write_error(model.BY_NAME["LDO_BOOSTS[5]"].offset, data=0) == "read-only"
    assert registers.write_error(model.BY_NAME["LDO_CLEAR"].offset, data=1) is None


def test_boost_header_constants():
    import regmap

    assert regmap.PMC_LDO_BOOST_RESET == ldo.BOOST_RESET
    for c in range(ldo.CLUSTERS):
        assert regmap.PMC_LDO_BOOST(c) == model.BY_NAME[f"LDO_BOOST[{c}]"].offset
        assert regmap.PMC_LDO_BOOSTS(c) == model.BY_NAME[f"LDO_BOOSTS[{c}]"].offset
    assert ldo.boost_word(True, 3, 7, 9) == (regmap.PMC_LDO_BOOST_ENABLE | 3 << regmap.PMC_LDO_BOOST_WINDOW_LSB
                                             | 7 << regmap.PMC_LDO_BOOST_THRESHOLD_LSB
                                             | 9 << regmap.PMC_LDO_BOOST_HOLD_LSB)
    assert (regmap.PMC_LDO_BOOST_WINDOW_MIN, regmap.PMC_LDO_BOOST_WINDOW_MAX) == (ldo.WINDOW_MIN, ldo.WINDOW_MAX)
    assert regmap.PMC_LDO_BOOST_THRESHOLD_MIN == ldo.THRESHOLD_MIN
