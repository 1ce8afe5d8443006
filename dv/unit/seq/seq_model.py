# =============================================================================
# seq_model.py : reference rules of the sequencer and accounting units
# =============================================================================

from dataclasses import dataclass, field
import random

ENTRIES = 32
VID_MAX = 150
DIV_UNKNOWN = 255


@dataclass
class Row:
    vid: int
    divider: int
    nominal: int
    vsq: int
    vinv: int

    def word0(self) -> int:
        return (self.nominal << 16) | (self.divider << 8) | self.vid

    def word1(self) -> int:
        return (self.vinv << 16) | self.vsq


def volts(vid: int) -> float:
    return 0.45 + 0.005 * vid


def make_row(vid: int, divider: int, nominal: int) -> Row:
    v = volts(vid)
    return Row(vid, divider, nominal, min(0xFFFF, round(v * v * 2**15)), min(0xFFFF, round(2**14 / v)))


def random_table(rng: random.Random, vid_low: int = 10, vid_high: int = 150) -> list[Row]:
    vids = sorted(rng.randint(vid_low, vid_high) for _ in range(ENTRIES))
    divs = sorted(rng.randint(1, 255) for _ in range(ENTRIES))
    nominal = sorted(rng.randint(0x0100, 0x8000) for _ in range(ENTRIES))
    return [make_row(vids[e], divs[e], nominal[e]) for e in range(ENTRIES)]


# ---- Commit check -------------------------------------------------------------


def check_table(rows: list[Row]) -> bool:
    """True when a commit of these rows is accepted (section Commits)."""
    for e, row in enumerate(rows):
        if row.vid > VID_MAX or row.divider == 0:
            return False
        if e and (row.vid < rows[e - 1].vid or row.divider < rows[e - 1].divider):
            return False
    return True


# ---- Selection ------------------------------------------------------------------


def raise_threshold(grant: int, shift: int) -> int:
    return grant - (grant >> shift) if shift else grant


def select(rows: list[Row], request: int, grant: int, previous: int = 0, shift: int = 0) -> int:
    """Highest entry at or below the request whose nominal power fits the grant,
    and, unless it is the requested one, above the previous selection only if
    it also fits the raise threshold."""
    threshold = raise_threshold(grant, shift)
    best = 0
    for e in range(1, request + 1):
        if rows[e].nominal <= grant and (e <= previous or e == request or rows[e].nominal <= threshold):
            best = e
    return best


def move_requests(rows: list[Row], old: int, new: int) -> tuple[list[int], list[int]]:
    """Divider and VID requests of a settled, known domain whose goal moves from old to new."""
    dividers = [rows[new].divider] if rows[new].divider != rows[old].divider else []
    vids = [rows[new].vid] if rows[new].vid != rows[old].vid else []
    return dividers, vids


def minimum_vid(rows: list[Row], divider: int) -> int:
    """Table minimum VID for a divider value, 256 when no entry reaches it."""
    for row in rows:
        if row.divider >= divider:
            return row.vid
    return 256


# ---- Trim ---------------------------------------------------------------------------


def trimmed_vid(vid: int, trim: int) -> int:
    """Wanted VID of a row at trim t."""
    return max(0, vid - trim)


def trim_after_move(trim: int, vid_old: int, vid_new: int, faster: bool) -> int:
    """t after a goal change: a faster entry is untrimmed, a slower one keeps the rail."""
    return 0 if faster else max(0, trim - (vid_old - vid_new))


def trim_after_backoff(trim: int, vid: int, high: int, step: int) -> int:
    """t after TrimBackoff: B steps above the high end of the range, at least one step."""
    if trim == 0:
        return 0
    return min(trim - 1, max(0, vid - high - step))


def request_trim(trim: int, force: int, div_high: int, wanted_divider: int) -> int:
    """Trim a rail request carries: t, or the trim in force while a higher divider may still apply."""
    return trim if div_high <= wanted_divider else max(trim, force)


def force_after_ack(acked: int, queued: int | None) -> int:
    """Trim in force after a matching acknowledge, with the trim of a request still queued."""
    return acked if queued is None else max(acked, queued)


def floor_entry(rows: list[Row], vid_low: int) -> int:
    """Highest entry whose untrimmed VID the low end of the range meets, else 0."""
    best = 0
    for e, row in enumerate(rows):
        if row.vid <= vid_low:
            best = e
    return best


def vid_point(vid: int) -> tuple[int, int]:
    """V squared and 1/V of a trimmed request, as a row with that VID holds them."""
    row = make_row(vid, 1, 0)
    return row.vsq, row.vinv


# ---- Trim memory ------------------------------------------------------------------


def memory_forget(trim_enable: bool, clears: bool, known: bool, checked: bool, errors: bool) -> bool:
    """The causes that clear the whole memory of a domain in a cycle. clears is a
    TrimClear or TrimBackoff command, errors a timeout bit set or firing."""
    return not trim_enable or clears or not known or checked or errors


@dataclass
class TrimMemory:
    """Trim memory of one domain, one value per table entry."""

    entries: int = ENTRIES
    values: list = field(default_factory=lambda: [0] * ENTRIES)

    def deeper(self, entry: int, trim: int) -> bool:
        return self.values[entry] > trim

    def clear(self) -> None:
        self.values = [0] * self.entries

    def step(self, entry: int, trim: int, after: int, settled: bool, forget: bool) -> None:
        """End of a cycle at the goal entry with t, the new t and the settled flag."""
        if forget:
            self.clear()
        elif settled and (not self.deeper(entry, trim) or after < trim):
            self.values[entry] = after


# ---- Accounting -----------------------------------------------------------------


@dataclass
class AccModel:
    domains: int = 9
    energy: list = field(default_factory=lambda: [0] * 9)
    residency: list = field(default_factory=lambda: [0] * 9)
    snap_energy: list = field(default_factory=lambda: [0] * 9)
    snap_residency: list = field(default_factory=lambda: [0] * 9)

    def step(self, enable, valid, energies, reason, floor_bind, droop, hot, predict, snapshot):
        """One cycle. The snapshot copies the values before this cycle's increment."""
        if snapshot:
            self.snap_energy = list(self.energy)
            self.snap_residency = list(self.residency)
        if not enable:
            return
        mask = (1 << 64) - 1
        if valid:
            self.energy = [(a + e) & mask for a, e in zip(self.energy, energies)]
        hits = [reason == 1, reason == 2, reason == 3, reason == 4, reason == 5,
                droop != 0, hot != 0, bool(floor_bind), predict != 0]
        self.residency = [(r + int(h)) & mask for r, h in zip(self.residency, hits)]


# ---- LDO hold ---------------------------------------------------------------------


@dataclass
class DividerBound:
    """div_high of one domain, kept from the divider requests and acknowledges at
    the ports by the rules of sections Rail range and divider bound and Regulator
    channel."""

    value: int = 0
    open: bool = False
    previous: int = 0
    previous_open: bool = False
    open_after: bool = False
    bound: int = DIV_UNKNOWN
    high: int = DIV_UNKNOWN

    def cycle(self, request: bool, value: int, ack: bool, ack_value: int, flipped_unknown: bool) -> int:
        """One cycle seen at the ports. flipped_unknown is a bank flip in the cycle
        before while the point was not known. Returns the bound that the cycle
        before left, against which a request shown in this cycle was decided."""
        before = self.bound
        if request:
            self.previous, self.previous_open = self.value, self.open_after
            self.value, self.open = value, True
        else:
            self.open = self.open_after
        base = DIV_UNKNOWN if flipped_unknown else self.bound
        self.high = max(base, value) if request else base
        if request:
            match = ack and self.previous_open and ack_value == self.previous
        else:
            match = ack and self.open and ack_value == self.value
        if match:
            self.bound = value if request and value > ack_value else ack_value
        else:
            self.bound = self.high
        self.open_after = self.open and not (match and not request)
        return before


LDO_CAUSES = ("unknown", "commit", "ack", "ready", "div", "raise", "goal")


def ldo_causes(known: bool, commit: bool, ack: bool, ready: bool, div: bool, wanted_divider: int,
                    div_high: int, goal: int, applied: int) -> dict:
    """Causes of ldo_hold_o in the cycle after, by name. The divider term is
    formed only while the point is known, where the goal row gives the wanted
    divider. Without a known point the hold is high all the same."""
    return {"unknown": not known, "commit": commit, "ack": ack, "ready": ready, "div": div,
            "raise": known and wanted_divider > div_high, "goal": goal > applied}
