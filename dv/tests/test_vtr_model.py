# =============================================================================
# test_vtr_model.py : directed checks of the voltage trimming model
# =============================================================================

from __future__ import annotations

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
from pmc_model import vtr  # noqa: E402

CLUSTERS = vtr.CLUSTERS
MONITORS = CLUSTERS * vtr.MONITORS_PER_CLUSTER


class Unit:
    """The decision model with every cluster fed the same inputs."""

    def __init__(self, window: int = 2, backoff: int = 2, holdoff: int = 1, lower: int = 100, upper: int = 120,
                 limit: int = 31, enable: bool = True) -> None:
        self.model = vtr.TrimDecisionModel()
        for c in range(CLUSTERS):
            self.model.set_register(f"VTR_LIMIT[{c}]", limit)
            self.model.set_register(f"VTR_TARGET[{c}]", vtr.target_word(lower, upper))
            self.model.set_register(f"VTR_WINDOW[{c}]", vtr.window_word(window, backoff, holdoff))
        self.trim = 0
        self.settled = True
        self.warning = False
        self.emergency = False
        self.ack = False
        self.minimum = 200
        self.busy = False
        self.deeper = False
        # the window registers take the settings in the last cycle with ENABLE at 0
        self.cycle()
        for c in range(CLUSTERS):
            self.model.set_register(f"VTR_CTRL[{c}]", int(enable))

    def cycle(self, strobe: bool = False, clears: int = 0) -> vtr.Decision:
        seq = [vtr.SeqTrim(self.settled, self.ack, self.trim, 0, self.trim == 0, self.deeper)] * CLUSTERS
        inputs = (strobe, [self.minimum] * CLUSTERS, [self.warning] * MONITORS, [self.emergency] * MONITORS,
                  [self.busy] * CLUSTERS, seq)
        decision = self.model.evaluate(*inputs)[0]
        self.model.step(*inputs, clears)
        return decision

    def lag(self) -> None:
        """The cycles after a restart in which the window takes no minimum."""
        for _ in range(vtr.LAG_CYCLES):
            assert self.cycle().command == vtr.KEEP


def test_disabled_clears_every_cycle():
    unit = Unit(enable=False)
    for strobe in (False, True, True):
        assert unit.cycle(strobe).command == vtr.CLEAR
    assert unit.model.clusters[0].holdoff == 0
    assert unit.model.read("VTR_BACKOFFS[0]") == 0


def test_window_end_lowers_and_counts():
    unit = Unit(window=2, holdoff=0)
    unit.lag()
    assert unit.cycle(strobe=True).command == vtr.KEEP
    decision = unit.cycle(strobe=True)
    assert decision.command == vtr.LOWER and decision.window_end
    assert unit.model.read("VTR_LOWERED[0]") == 1
    assert unit.model.clusters[0].strobes == 0


def test_minimum_at_target_keeps():
    unit = Unit(window=1, holdoff=0)
    unit.minimum = 120
    unit.lag()
    decision = unit.cycle(strobe=True)
    assert decision.window_end and decision.command == vtr.KEEP
    unit.minimum = 100
    unit.trim = 3
    unit.lag()
    decision = unit.cycle(strobe=True)
    assert decision.window_end and decision.command == vtr.KEEP
    unit.minimum = 99
    unit.lag()
    assert unit.cycle(strobe=True).command == vtr.RAISE


def test_holdoff_blocks_lower_but_not_raise():
    unit = Unit(window=1, holdoff=2)
    unit.warning = True
    assert unit.cycle().command == vtr.BACKOFF
    unit.warning = False
    unit.cycle()
    unit.lag()
    assert unit.cycle(strobe=True).reason == "held_off"
    unit.lag()
    assert unit.cycle(strobe=True).reason == "held_off"
    unit.lag()
    assert unit.cycle(strobe=True).command == vtr.LOWER
    unit2 = Unit(window=1, holdoff=5)
    unit2.trim = 4
    unit2.warning = True
    unit2.cycle()
    unit2.warning = False
    unit2.minimum = 50
    unit2.cycle()
    unit2.lag()
    assert unit2.cycle(strobe=True).command == vtr.RAISE


def test_persisting_warning_backs_off_on_each_ack():
    unit = Unit()
    unit.trim = 10
    unit.warning = True
    assert unit.cycle().command == vtr.BACKOFF
    assert unit.cycle().command == vtr.KEEP
    unit.ack = True
    assert unit.cycle().command == vtr.BACKOFF
    unit.ack = False
    unit.warning = False
    unit.ack = True
    assert unit.cycle().command == vtr.KEEP
    assert unit.model.read("VTR_BACKOFFS[0]") == 2


def test_emergency_and_warning_edge_clear_without_count():
    unit = Unit(holdoff=7)
    unit.warning = unit.emergency = True
    assert unit.cycle().command == vtr.CLEAR
    assert unit.model.clusters[0].holdoff == 7
    unit.emergency = False
    assert unit.cycle().command == vtr.KEEP
    assert unit.model.read("VTR_BACKOFFS[0]") == 0


def test_clear_meets_count():
    unit = Unit()
    unit.warning = True
    decision = unit.cycle(clears=1)
    assert decision.command == vtr.BACKOFF
    assert unit.model.read("VTR_BACKOFFS[0]") == 1
    unit.cycle(clears=1)
    assert unit.model.read("VTR_BACKOFFS[0]") == 0


def test_counts_saturate():
    unit = Unit()
    unit.model.clusters[0].backoffs = vtr.COUNT_MAX
    unit.warning = True
    unit.cycle()
    assert unit.model.read("VTR_BACKOFFS[0]") == vtr.COUNT_MAX


def test_targets_and_window_from_the_restart():
    unit = Unit(window=3, holdoff=0, upper=120)
    unit.lag()
    unit.cycle(strobe=True)
    unit.model.set_register("VTR_WINDOW[0]", vtr.window_word(1, 2, 0))
    unit.model.set_register("VTR_TARGET[0]", vtr.target_word(100, 250))
    assert unit.cycle(strobe=True).command == vtr.KEEP
    decision = unit.cycle(strobe=True)
    assert decision.window_end and decision.command == vtr.LOWER
    unit.settled = False
    unit.cycle()
    unit.settled = True
    unit.lag()
    decision = unit.cycle(strobe=True)
    assert decision.window_end and decision.command == vtr.KEEP


def test_strobe_in_restart_or_lag_not_counted():
    unit = Unit(window=1, holdoff=0)
    unit.busy = True
    assert unit.cycle(strobe=True).command == vtr.KEEP
    unit.busy = False
    for _ in range(vtr.LAG_CYCLES):
        assert unit.cycle(strobe=True).command == vtr.KEEP
    assert unit.cycle(strobe=True).command == vtr.LOWER


def test_memory_step_outside_window_end():
    unit = Unit(window=4, holdoff=0)
    unit.lag()
    unit.deeper = True
    decision = unit.cycle()
    assert decision.command == vtr.LOWER and decision.reason == "memory_step" and not decision.window_end
    assert decision.restart and unit.model.read("VTR_LOWERED[0]") == 1
    # the step restarts the window, and the unsettled domain waits
    unit.settled = False
    assert unit.cycle().command == vtr.KEEP
    assert unit.model.clusters[0].strobes == 0 and unit.model.clusters[0].lag == vtr.LAG_CYCLES
    unit.settled = True
    unit.trim = 1
    assert unit.cycle().command == vtr.LOWER
    assert unit.model.read("VTR_LOWERED[0]") == 2


def test_memory_step_conditions():
    # hold-off, t at L, a warning, a busy droop response and an unsettled domain each block it
    unit = Unit(window=4, holdoff=1, limit=5)
    unit.warning = True
    assert unit.cycle().command == vtr.BACKOFF
    unit.warning = False
    unit.deeper = True
    assert unit.cycle().command == vtr.KEEP
    assert unit.model.clusters[0].holdoff == 1
    unit2 = Unit(window=4, holdoff=0, limit=5)
    unit2.deeper = True
    unit2.trim = 5
    assert unit2.cycle().command == vtr.KEEP
    unit2.trim = 4
    unit2.busy = True
    assert unit2.cycle().command == vtr.KEEP
    unit2.busy = False
    unit2.settled = False
    assert unit2.cycle().command == vtr.KEEP
    unit2.settled = True
    unit2.warning = True
    assert unit2.cycle().command == vtr.BACKOFF
    # the back-off has cleared the memory, so pmc_seq no longer reports it deeper
    unit2.warning = False
    unit2.deeper = False
    assert unit2.cycle().command == vtr.KEEP
    assert unit2.model.read("VTR_LOWERED[0]") == 0


def test_memory_step_at_window_end_and_raise_first():
    unit = Unit(window=1, holdoff=0, lower=100, upper=120)
    unit.minimum = 110
    unit.lag()
    unit.deeper = True
    decision = unit.cycle(strobe=True)
    assert decision.window_end and decision.command == vtr.LOWER and decision.reason == "memory_step"
    assert unit.model.read("VTR_LOWERED[0]") == 1
    unit.deeper = False
    unit.lag()
    unit.minimum = 90
    unit.trim = 3
    unit.deeper = True
    decision = unit.cycle(strobe=True)
    assert decision.window_end and decision.command == vtr.RAISE
    # at t = 0 a minimum below LOWER gives no raise, so the memory step applies
    unit.trim = 0
    unit.deeper = False
    unit.lag()
    unit.deeper = True
    decision = unit.cycle(strobe=True)
    assert decision.window_end and decision.command == vtr.LOWER and decision.reason == "memory_step"


def test_memory_write_rule():
    memory = vtr.TrimMemory()
    # settled and not deeper, m[e] follows t
    assert memory.step(0, 20, True, 3, 4, False) == "written"
    assert memory.memory(0, 20) == 4
    # not settled, frozen
    assert memory.step(0, 20, False, 4, 0, False) == "frozen"
    assert memory.memory(0, 20) == 4
    # deeper: a rise of t leaves m[e], a fall writes it
    assert memory.deeper(0, 20, 0)
    assert memory.step(0, 20, True, 0, 1, False) == "climbing"
    assert memory.memory(0, 20) == 4
    assert memory.step(0, 20, True, 2, 1, False) == "raise_ends_climb"
    assert memory.memory(0, 20) == 1 and not memory.deeper(0, 20, 1)
    # other entries and clusters are untouched, and a forget clears every entry of the cluster
    memory.step(0, 16, True, 7, 7, False)
    memory.step(1, 16, True, 5, 5, False)
    assert memory.step(0, 16, True, 7, 7, True) == "forgot"
    assert memory.values[0] == [0] * vtr.ENTRIES and memory.memory(1, 16) == 5


@pytest.mark.parametrize("enable, command, known, checked, timeout, expected", [
    (True, vtr.KEEP, True, False, False, False), (True, vtr.LOWER, True, False, False, False),
    (True, vtr.RAISE, True, False, False, False), (False, vtr.KEEP, True, False, False, True),
    (True, vtr.CLEAR, True, False, False, True), (True, vtr.BACKOFF, True, False, False, True),
    (True, vtr.KEEP, False, False, False, True), (True, vtr.KEEP, True, True, False, True),
    (True, vtr.KEEP, True, False, True, True),
])
def test_forget_causes(enable, command, known, checked, timeout, expected):
    assert vtr.forgets(enable, command, known, checked, timeout) == expected


def test_seq_trim_fields_round_trip():
    fields = vtr.package_fields()
    assert {name for name, _ in fields} <= {name for name, _ in vtr.SeqTrim.FIELDS}
    state = vtr.SeqTrim(True, False, 17, 200, False, True, 23)
    present = {name for name, _ in fields}
    decoded = vtr.SeqTrim.decode(state.encode(fields), fields)
    for name, _ in vtr.SeqTrim.FIELDS:
        assert getattr(decoded, name) == (getattr(state, name) if name in present else getattr(vtr.SeqTrim(), name))
    assert vtr.SeqTrim.decode(state.encode()) == state


def test_status_word_fields():
    assert vtr.status_word(31, 0xAB, 17) == 31 | 0xAB << 8 | 17 << 16


@pytest.mark.parametrize("command, trim, settled, expected", [
    (vtr.LOWER, 4, True, 5), (vtr.LOWER, 4, False, 4), (vtr.LOWER, 8, True, 8),
    (vtr.RAISE, 4, True, 3), (vtr.RAISE, 0, True, 0),
    (vtr.BACKOFF, 6, True, 4), (vtr.BACKOFF, 1, True, 0), (vtr.BACKOFF, 0, True, 0),
    (vtr.CLEAR, 6, True, 0), (vtr.KEEP, 6, False, 6),
])
def test_sequencer_commands(command, trim, settled, expected):
    # domain settled at VID_e - t, L = 8, B = 2
    assert vtr.sequencer_trim(command, trim, settled, 8, 90, 90 - trim, 2) == expected


def test_backoff_lowers_t_by_at_least_one():
    # a range already above the back-off point still gives one step
    assert vtr.sequencer_trim(vtr.BACKOFF, 5, True, 31, 90, 89, 2) == 0
    assert vtr.sequencer_trim(vtr.BACKOFF, 5, True, 31, 90, 80, 2) == 4


def test_transitions():
    # review case: entry 12 at VID 90 with t = 31, cut to entry 11 at VID 80
    assert vtr.sequencer_trim(vtr.KEEP, 31, False, 31, 80, 59, 2, old_entry=12, new_entry=11, old_vid=90) == 21
    assert vtr.sequencer_trim(vtr.KEEP, 5, False, 31, 80, 85, 2, old_entry=12, new_entry=11, old_vid=90) == 0
    assert vtr.sequencer_trim(vtr.KEEP, 5, False, 31, 95, 85, 2, old_entry=12, new_entry=13, old_vid=90) == 0
    assert vtr.sequencer_trim(vtr.RAISE, 31, False, 31, 80, 59, 2, old_entry=12, new_entry=11, old_vid=90) == 20
    assert vtr.sequencer_trim(vtr.LOWER, 31, True, 31, 80, 59, 2, old_entry=12, new_entry=11, old_vid=90) == 21
    assert vtr.sequencer_trim(vtr.LOWER, 3, True, 31, 90, 87, 2, forced_zero=True) == 0


def test_trimmed_table_matches_rows():
    assert vtr.VSQ_TABLE[0] == 0x19EC and vtr.VSQ_TABLE[150] == 0xB852
    assert vtr.VINV_TABLE[0] == 0x8E39 and vtr.VINV_TABLE[150] == 0x3555
    for vid in range(151):
        row = model.sequencer.make_row(vid, 1, 0)
        assert (row.vsq, row.vinv) == (vtr.VSQ_TABLE[vid], vtr.VINV_TABLE[vid])


def test_register_refusals():
    registers = model.RegisterModel()
    limit = model.BY_NAME["VTR_LIMIT[3]"].offset
    assert not registers.write(limit, 7).error
    registers.untrimmed[3] = False
    assert registers.write(limit, 8).error
    registers.untrimmed[3] = True
    registers.write(model.BY_NAME["VTR_CTRL[3]"].offset, 1)
    assert registers.write(limit, 8).error
    assert registers.get("VTR_LIMIT[3]") == 7
    assert registers.write(model.BY_NAME["VTR_TARGET[0]"].offset, vtr.target_word(121, 120)).error
    assert not registers.write(model.BY_NAME["VTR_TARGET[0]"].offset, vtr.target_word(120, 120)).error
    window = model.BY_NAME["VTR_WINDOW[0]"].offset
    assert registers.write(window, vtr.window_word(0, 2, 4)).error
    assert registers.write(window, vtr.window_word(257, 2, 4)).error
    assert registers.write(window, vtr.window_word(4, 0, 4)).error
    assert not registers.write(window, vtr.window_word(256, 31, 255)).error
    registers.write(model.BY_NAME["CTRL"].offset, 0x2)
    assert registers.write(model.BY_NAME["VTR_TARGET[1]"].offset, 0).error
    clear = registers.write(model.BY_NAME["VTR_CLEAR"].offset, 0x81)
    assert not clear.error and clear.pulses == ["VTR_CLEAR[0]", "VTR_CLEAR[7]"]
