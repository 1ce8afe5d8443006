# =============================================================================
# sequencer.py : P-state tables, selection and voltage safety
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

ENTRIES = 32
VID_MAX = 150
VOLT_BASE = 0.45
VOLT_STEP = 0.005

# SEQ_HYSTERESIS after reset, the raise margin shift S
HYSTERESIS_RESET = 5

# reset ends of every rail range (1.2 V squared and 1/V of 0.45 V)
VSQ_UNKNOWN = 47_186
VINV_UNKNOWN = 36_409


@dataclass(frozen=True)
class Row:
    vid: int
    divider: int
    nominal: int
    vsq: int
    vinv: int

    def words(self) -> tuple[int, int]:
        word0 = self.vid | self.divider << 8 | self.nominal << 16
        word1 = self.vsq | self.vinv << 16
        return word0, word1


def volts(vid: int) -> float:
    return VOLT_BASE + VOLT_STEP * vid


def make_row(vid: int, divider: int, nominal: int) -> Row:
    voltage = volts(vid)
    vsq = min(round(voltage * voltage * 2 ** 15), 0xFFFF)
    vinv = min(round(2 ** 14 / voltage), 0xFFFF)
    return Row(vid=vid, divider=divider, nominal=nominal, vsq=vsq, vinv=vinv)


def make_table(vid_base: int = 20, vid_step: int = 4, divider_base: int = 8, divider_step: int = 7,
               nominal_base: int = 0x100, nominal_step: int = 0x100) -> list[Row]:
    """A monotonic 32-entry table."""
    return [
        make_row(min(vid_base + vid_step * e, VID_MAX), min(divider_base + divider_step * e, 255),
                 min(nominal_base + nominal_step * e, 0xFFFF))
        for e in range(ENTRIES)
    ]


def check_table(rows: list[Row]) -> str:
    """done or refused, as the commit check reads the shadow."""
    for e, row in enumerate(rows):
        if row.vid > VID_MAX or row.divider == 0:
            return "refused"
        if e and (row.vid < rows[e - 1].vid or row.divider < rows[e - 1].divider):
            return "refused"
    return "done"


def raise_threshold(grant: int, shift: int) -> int:
    """Grant less grant >> S, the power an entry above the previous selection must fit."""
    return grant - (grant >> shift) if shift else grant


def select(rows: list[Row], request: int, grant: int, previous: int = ENTRIES - 1, shift: int = 0) -> int:
    """Highest entry at or below the request whose nominal power fits the grant.

    An entry above the previous selection, other than the requested one, must
    also fit the raise threshold. The defaults, no hysteresis, give the plain
    rule.
    """
    threshold = raise_threshold(grant, shift)
    for e in range(min(request, ENTRIES - 1), -1, -1):
        if rows[e].nominal <= grant and (e <= previous or e == request or rows[e].nominal <= threshold):
            return e
    return 0


class Selector:
    """Selections of every domain in pulse order, each remembering the one before it."""

    def __init__(self, tables: dict[int, list[Row]], shift: int = HYSTERESIS_RESET) -> None:
        self.tables = tables
        self.shift = shift
        self.previous = {domain: 0 for domain in tables}

    def pulse(self, requests: dict[int, int], grants: list[int]) -> dict[int, int]:
        """Entries chosen by one grant_valid or grant_drop pulse."""
        for domain, rows in self.tables.items():
            self.previous[domain] = select(rows, requests[domain], grants[domain], self.previous[domain], self.shift)
        return dict(self.previous)


def move_requests(rows: list[Row], old: int, new: int) -> tuple[list[int], list[int]]:
    """Divider and VID requests of a settled domain whose goal moves from old to new.

    The step rules go straight from the old goal row to the new one, so a
    move asks for at most one divider value and one VID, both of the new row.
    """
    dividers = [rows[new].divider] if rows[new].divider != rows[old].divider else []
    vids = [rows[new].vid] if rows[new].vid != rows[old].vid else []
    return dividers, vids


def below_both(rows: list[Row], old: int, new: int, divider: int | None = None, vid: int | None = None) -> bool:
    """True when a requested divider or VID lies below the rows of both selections."""
    if divider is not None and divider < min(rows[old].divider, rows[new].divider):
        return True
    return vid is not None and vid < min(rows[old].vid, rows[new].vid)


def minimum_vid(rows: list[Row], divider: int) -> int | None:
    """VID of the lowest entry whose divider reaches the given one, None if none does."""
    for row in rows:
        if row.divider >= divider:
            return row.vid
    return None


def safe(rows: list[Row], vid: int, divider: int) -> bool:
    """Voltage-safety rule for one rail and its applied divider.

    A divider above every entry has no table minimum, so nothing holds it.
    """
    needed = minimum_vid(rows, divider)
    return needed is None or vid >= needed


# =============================================================================
# Rail range
# =============================================================================


@dataclass(frozen=True)
class RangeEnd:
    """VID of one end of a rail range with the V squared and 1/V of the row that set it."""

    vid: int
    vsq: int
    vinv: int

    @classmethod
    def of(cls, row: Row) -> "RangeEnd":
        return cls(row.vid, row.vsq, row.vinv)


@dataclass
class RailRange:
    """Range of VIDs a rail may be at, as oppoint_o carries it.

    Widening moves only the end that the requested VID passes, and that end
    takes the row's values. An acknowledge collapses both ends to the row of
    the acknowledged request.
    """

    known: bool = False
    low: RangeEnd = field(default_factory=lambda: RangeEnd(0, VSQ_UNKNOWN, VINV_UNKNOWN))
    high: RangeEnd = field(default_factory=lambda: RangeEnd(VID_MAX, VSQ_UNKNOWN, VINV_UNKNOWN))

    def widen(self, row: Row) -> None:
        if row.vid < self.low.vid:
            self.low = RangeEnd.of(row)
        if row.vid > self.high.vid:
            self.high = RangeEnd.of(row)

    def collapse(self, row: Row) -> None:
        self.low = self.high = RangeEnd.of(row)


# =============================================================================
# LDO hold and divider gate
# =============================================================================


def ldo_hold(known: bool, commit: bool, commit_waiting: bool, timeout: bool, wanted_divider: int, div_high: int,
             goal: int, applied: int) -> bool:
    """ldo_hold_o of a domain in the cycle after these values; it resets high."""
    return not known or commit or commit_waiting or timeout or wanted_divider > div_high or goal > applied


def divider_raise_allowed(bypass: bool) -> bool:
    """A divider raise of a cluster domain further needs every core of the cluster in bypass."""
    return bypass
