# =============================================================================
# seq_tests.py : sequencer tests with regulator and clock models
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from seq_model import (ENTRIES, LDO_CAUSES, DividerBound, Row, TrimMemory, check_table, floor_entry,
                       force_after_ack, ldo_causes, make_row, memory_forget, minimum_vid, move_requests,
                       random_table, raise_threshold, request_trim, select, trim_after_backoff, trim_after_move,
                       trimmed_vid, vid_point)

N = 9
# domains with a trim and a trim memory
CLUSTERS = 8

# table bus bound of the specification, 2J + 4 with J = ENTRIES + 3
TABLE_WAIT_MAX = 2 * (ENTRIES + 3) + 4

# drop pulse to the first divider request, when the first fetch needs a lower divider
DROP_TO_DIVIDER = 6

# cycles after a goal change in which the goal row may still be on its way,
# longer than a fetch that waits for the copy after a commit
FETCH_WINDOW = 64

# range ends after reset and while the point is not known: VID, V squared, 1/V
VSQ_UNKNOWN = 0xB852
VINV_UNKNOWN = 0x8E39
UNKNOWN_LOW = (0, VSQ_UNKNOWN, VINV_UNKNOWN)
UNKNOWN_HIGH = (150, VSQ_UNKNOWN, VINV_UNKNOWN)


def field(value: int, index: int, width: int) -> int:
    return (value >> (index * width)) & ((1 << width) - 1)


def pack(values, width: int) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


# fields of seq_trim_t, most significant first
TRIM_FIELDS = (("settled", 1), ("backoff_ack", 1), ("trim", 5), ("implied", 8), ("untrimmed", 1),
               ("deeper", 1), ("memory", 5))
TRIM_STATE_W = sum(width for _, width in TRIM_FIELDS)


def unpack_trim(value: int) -> dict:
    state = {}
    for name, width in reversed(TRIM_FIELDS):
        state[name] = value & ((1 << width) - 1)
        value >>= width
    return state


# ---- Regulator model -------------------------------------------------------------


class Regulator:
    """Serves two rails at a time, moves a rail one VID per cycle, acknowledges
    the newest request after the ramp delay. Checks the request rules."""

    def __init__(self, dut, ramp=20):
        self.dut = dut
        self.ramp = ramp
        self.service = {}
        self.vid = [0] * N
        self.withhold = set()
        self.extra_delay = {}
        self.stall = False
        self.expected_tag = [0] * N
        self.held = None
        self.accepted = []
        self.rogue = []
        self.acks = 0

    def reset_seen(self):
        self.expected_tag = [0] * N
        self.held = None

    def cycle(self):
        dut = self.dut
        valid = int(dut.vr_req_valid_o.value)
        rail = int(dut.vr_req_rail_o.value)
        vid = int(dut.vr_req_vid_o.value)
        tag = int(dut.vr_req_tag_o.value)
        ready = int(len(self.service) < 2 and not self.stall)

        # request channel rules
        if self.held is not None:
            assert valid and (rail, vid, tag) == self.held, "regulator request changed before acceptance"
        if valid:
            assert rail < N and vid <= 150, f"bad request rail {rail} vid {vid}"
        self.held = (rail, vid, tag) if valid and not ready else None

        if valid and ready:
            assert tag == self.expected_tag[rail], f"rail {rail} tag {tag} expected {self.expected_tag[rail]}"
            self.expected_tag[rail] = (tag + 1) % 16
            self.service[rail] = {"tag": tag, "vid": vid, "left": self.ramp + self.extra_delay.get(rail, 0)}
            self.accepted.append((rail, vid, tag))

        # ramps and acknowledges
        ack = None
        for r in list(self.service):
            job = self.service[r]
            if self.vid[r] < job["vid"]:
                self.vid[r] += 1
            elif self.vid[r] > job["vid"]:
                self.vid[r] -= 1
            job["left"] -= 1
            if job["left"] <= 0 and self.vid[r] == job["vid"] and ack is None:
                del self.service[r]
                if r not in self.withhold:
                    ack = (r, job["tag"])
        if ack is None and self.rogue:
            ack = self.rogue.pop(0)
        dut.vr_req_ready_i.value = ready
        if ack:
            self.acks += 1
            dut.vr_ack_valid_i.value = 1
            dut.vr_ack_rail_i.value = ack[0]
            dut.vr_ack_tag_i.value = ack[1]
        else:
            dut.vr_ack_valid_i.value = 0


# ---- Clock generator model --------------------------------------------------------


class ClockGen:
    """Applies a requested divider after a delay and echoes it. A newer request
    supersedes an older one. Checks that the value only changes with a request."""

    def __init__(self, dut, delay=3):
        self.dut = dut
        self.delay = delay
        self.div = [0] * N
        self.pending = [None] * N
        self.withhold = set()
        self.last_value = None
        self.requests = [[] for _ in range(N)]

    def reset_seen(self):
        self.last_value = None

    def cycle(self, cycle_number):
        dut = self.dut
        req = int(dut.div_req_o.value)
        values = int(dut.div_value_o.value)
        acks = 0
        ack_values = [0] * N
        for d in range(N):
            value = field(values, d, 8)
            if self.last_value is not None and not (req >> d) & 1:
                assert value == self.last_value[d], f"divider {d} value changed without a request"
            if (req >> d) & 1:
                self.pending[d] = [value, self.delay]
                self.requests[d].append((cycle_number, value))
            if self.pending[d] is not None:
                self.pending[d][1] -= 1
                if self.pending[d][1] <= 0:
                    self.div[d] = self.pending[d][0]
                    if d not in self.withhold:
                        acks |= 1 << d
                        ack_values[d] = self.pending[d][0]
                    self.pending[d] = None
        self.last_value = [field(values, d, 8) for d in range(N)]
        dut.div_ack_i.value = acks
        dut.div_ack_value_i.value = pack(ack_values, 8)


# ---- Bench ------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.reg = Regulator(dut)
        self.clk = ClockGen(dut)
        self.tables = [None] * N
        self.shadow = [None] * N
        self.cycle_number = 0
        self.in_reset = False
        self.answers = [[] for _ in range(N)]
        self.violations = []
        self.timeout_events = 0
        self.bad_events = 0
        self.shift = 0
        self.previous = [0] * N
        # trim the safety check allows per domain, the limit L of a trim test
        self.trim_allow = [0] * N
        self.trim_cmd = [0] * N
        self.trim_enable = [0] * N
        self.trim_limit = [0] * N
        self.trim_backoff = [1] * N
        # trim memory model, and what its monitor has seen
        self.memory = [TrimMemory() for _ in range(N)]
        self.memory_before = [None] * N
        self.memory_checked = [False] * N
        self.memory_faults = []
        self.memory_seen = {"cycles": 0, "deeper": 0, "held": 0, "forgets": 0, "commits": 0}
        # LDO bypass per domain, and the hold monitor
        self.ldo_bypass = [1] * N
        self.ldo_bounds = [DividerBound() for _ in range(N)]
        self.ldo_expect = [None] * N
        self.ldo_before = [None] * N
        self.ldo_in_hand = [None] * N
        self.ldo_faults = []
        self.ldo_sole = dict.fromkeys(LDO_CAUSES, 0)
        self.ldo_seen = {"strict": 0, "loose": 0, "raises": 0, "bypass_waits": 0}

    async def start(self):
        dut = self.dut
        width = len(dut.trim_o)
        assert width == TRIM_STATE_W * N, f"trim_o is {width} bits, the bench reads {TRIM_STATE_W} per domain"
        cocotb.start_soon(Clock(dut.clk_i, 2500, unit="ps").start())
        for name in ("enable_i", "grant_valid_i", "grant_drop_i", "grant_i", "droop_busy_i",
                     "table_i", "commit_i", "error_clear_i", "clear_i", "div_ack_i",
                     "div_ack_value_i", "vr_req_ready_i", "vr_ack_valid_i", "vr_ack_rail_i",
                     "vr_ack_tag_i"):
            getattr(dut, name).value = 0
        dut.request_i.value = pack([31] * N, 5)
        for name in ("trim_cmd_i", "trim_enable_i", "trim_limit_i"):
            getattr(dut, name).value = 0
        dut.trim_backoff_i.value = pack([1] * N, 5)
        dut.ldo_bypass_i.value = pack(self.ldo_bypass, 1)
        self.set_timeouts(4000, 4000, 4000)
        # the tests of the step rules select without hysteresis
        self.set_hysteresis(0)
        await self.reset()
        cocotb.start_soon(self.models())
        cocotb.start_soon(self.watch_memory())
        cocotb.start_soon(self.watch_ldo())

    def set_hysteresis(self, shift):
        self.shift = shift
        self.dut.hysteresis_i.value = shift

    def set_timeouts(self, ack, ready, div):
        self.dut.ack_timeout_i.value = ack
        self.dut.ready_timeout_i.value = ready
        self.dut.div_timeout_i.value = div

    async def reset(self, cycles=3):
        self.in_reset = True
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.reg.reset_seen()
        self.clk.reset_seen()
        self.tables = [None] * N
        self.shadow = [None] * N
        self.previous = [0] * N
        self.in_reset = False

    async def models(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle_number += 1
            if self.in_reset:
                dut.vr_ack_valid_i.value = 0
                dut.div_ack_i.value = 0
                continue
            self.reg.cycle()
            self.clk.cycle(self.cycle_number)
            self.check_safety()
            self.check_ends()
            commit = int(dut.commit_o.value)
            for d in range(N):
                done, refused, failed = (commit >> (3 * d + 2)) & 1, (commit >> (3 * d + 1)) & 1, (commit >> (3 * d)) & 1
                assert done + refused + failed <= 1, "commit answer not one-hot"
                if done:
                    self.tables[d] = self.shadow[d]
                    self.answers[d].append("done")
                if refused:
                    self.answers[d].append("refused")
                if failed:
                    self.answers[d].append("failed")
            self.timeout_events += int(dut.timeout_event_o.value)
            self.bad_events += int(dut.bad_ack_event_o.value)

    # ---- trim memory ----

    async def watch_memory(self):
        """Trim memory of every domain against the model. Each sample is taken
        once the inputs of the cycle are in, so it holds the whole cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                for d in range(N):
                    self.memory[d].clear()
                    self.memory_before[d] = None
                    self.memory_checked[d] = False
                continue
            for d, now in enumerate(self.memory_samples()):
                self.follow_memory(d, self.memory_before[d], now)
                self.memory_before[d] = now
            assert not self.memory_faults, f"trim memory: {self.memory_faults[:3]}"

    def memory_samples(self):
        dut = self.dut
        trim = int(dut.trim_o.value)
        status = int(dut.domain_status_o.value)
        oppoint = int(dut.oppoint_o.value)
        errors = int(dut.ack_timeout_o.value) | int(dut.ready_timeout_o.value) | int(dut.div_timeout_o.value)
        enable = int(dut.trim_enable_i.value)
        commands = int(dut.trim_cmd_i.value)
        limits = int(dut.trim_limit_i.value)
        commits = int(dut.commit_i.value)
        answers = int(dut.commit_o.value)
        samples = []
        for d in range(N):
            answer = field(answers, d, 3)
            sample = unpack_trim(field(trim, d, TRIM_STATE_W))
            sample.update({
                "target": (field(status, d, 28) >> 18) & 31,
                "known": field(oppoint, d, 81) >> 80,
                "errors": (errors >> d) & 1,
                # the uncore is never trimmed, whatever its enable input carries
                "enable": (enable >> d) & 1 if d < CLUSTERS else 0,
                "command": field(commands, d, TRIM_CMD_W),
                "limit": field(limits, d, 5),
                "commit": (commits >> d) & 1,
                "answer": {4: "done", 2: "refused", 1: "failed"}.get(answer),
            })
            samples.append(sample)
        return samples

    def follow_memory(self, d, before, now):
        memory = self.memory[d]
        where = f"cycle {self.cycle_number} domain {d}"
        if before is not None:
            # a timeout bit seen in the next cycle has fired in this one
            errors = before["errors"] or now["errors"]
            checked = self.memory_checked[d] or now["answer"] in ("done", "failed")
            clears = before["command"] in (TRIM_CLEAR, TRIM_BACKOFF)
            forget = memory_forget(before["enable"], clears, before["known"], checked, errors)
            self.memory_seen["forgets"] += int(forget and any(memory.values))
            memory.step(before["target"], before["trim"], now["trim"], before["settled"], forget)

            # The cycle in which a commit check passes is not seen at the
            # ports. A pending commit that clears a nonzero memory marks it.
            if before["commit"] and not forget and memory.values[now["target"]] and now["memory"] == 0:
                memory.clear()
                self.memory_checked[d] = True
                self.memory_seen["commits"] += 1

            if now["trim"] > before["trim"] and not (
                    before["command"] == TRIM_LOWER and before["settled"] and before["trim"] < before["limit"]
                    and now["trim"] == before["trim"] + 1):
                self.memory_faults.append(f"{where}: t rose from {before['trim']} to {now['trim']}")

        if now["answer"] is not None or not now["commit"]:
            if now["answer"] == "refused" and self.memory_checked[d]:
                self.memory_faults.append(f"{where}: memory cleared by a refused commit")
            self.memory_checked[d] = False

        expected = memory.values[now["target"]]
        deeper = int(expected > now["trim"])
        if (now["memory"], now["deeper"]) != (expected, deeper):
            self.memory_faults.append(f"{where} entry {now['target']} t {now['trim']}: memory {now['memory']} "
                                      f"deeper {now['deeper']}, model {expected} and {deeper}")
        if now["memory"] > now["limit"]:
            self.memory_faults.append(f"{where}: memory {now['memory']} above L = {now['limit']}")
        self.memory_seen["cycles"] += 1
        self.memory_seen["deeper"] += deeper
        self.memory_seen["held"] += int(expected > 0)

    # ---- LDO hold and bypass ----

    def set_bypass(self, d, value):
        self.ldo_bypass[d] = value
        self.dut.ldo_bypass_i.value = pack(self.ldo_bypass, 1)

    def ldo_hold(self, d):
        return (int(self.dut.ldo_hold_o.value) >> d) & 1

    async def watch_ldo(self):
        """ldo_hold_o of every domain against the model in every cycle, and
        ldo_bypass_i high in the cycle in which each divider raise was decided."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            hold = int(dut.ldo_hold_o.value)
            if not int(dut.rst_ni.value):
                for d in range(N):
                    if not (hold >> d) & 1:
                        self.ldo_faults.append(f"cycle {self.cycle_number} domain {d}: hold low in reset")
                    self.ldo_bounds[d] = DividerBound()
                    self.ldo_expect[d] = {1}
                    self.ldo_before[d] = None
                    self.ldo_in_hand[d] = None
                assert not self.ldo_faults, f"LDO hold: {self.ldo_faults[:3]}"
                continue
            status = int(dut.domain_status_o.value)
            oppoint = int(dut.oppoint_o.value)
            ack = int(dut.ack_timeout_o.value)
            ready = int(dut.ready_timeout_o.value)
            div = int(dut.div_timeout_o.value)
            commits = int(dut.commit_i.value)
            answers = int(dut.commit_o.value)
            requests = int(dut.div_req_o.value)
            values = int(dut.div_value_o.value)
            acks = int(dut.div_ack_i.value)
            ack_values = int(dut.div_ack_value_i.value)
            bypass = int(dut.ldo_bypass_i.value)
            for d in range(N):
                self.follow_ldo(d, {
                    "hold": (hold >> d) & 1,
                    "known": field(oppoint, d, 81) >> 80,
                    "target": (field(status, d, 28) >> 18) & 31,
                    "applied": field(status, d, 28) >> 23,
                    "commit": (commits >> d) & 1,
                    "done": field(answers, d, 3) >> 2,
                    "ack": (ack >> d) & 1,
                    "ready": (ready >> d) & 1,
                    "div": (div >> d) & 1,
                    "request": (requests >> d) & 1,
                    "value": field(values, d, 8),
                    "div_ack": (acks >> d) & 1,
                    "ack_value": field(ack_values, d, 8),
                    "bypass": (bypass >> d) & 1,
                })
            assert not self.ldo_faults, f"LDO hold: {self.ldo_faults[:3]}"

    def follow_ldo(self, d, now):
        where = f"cycle {self.cycle_number} domain {d}"
        before = self.ldo_before[d]
        expect = self.ldo_expect[d]
        if expect is not None and now["hold"] not in expect:
            self.ldo_faults.append(f"{where}: hold {now['hold']}, model {sorted(expect)}")

        # divider raises against the bypass of the deciding cycle
        flipped = bool(now["done"] and before is not None and not before["known"])
        bound = self.ldo_bounds[d].cycle(now["request"], now["value"], now["div_ack"], now["ack_value"], flipped)
        if now["request"] and now["value"] > bound:
            self.ldo_seen["raises"] += 1
            if before is None or not before["bypass"]:
                self.ldo_faults.append(f"{where}: divider raise to {now['value']} decided with bypass low")
        if before is not None and not before["bypass"] and before["known"]:
            self.ldo_seen["bypass_waits"] += 1

        # The goal row in hand follows the goal entry once its fetch returns,
        # so every goal entry of the last FETCH_WINDOW cycles is allowed.
        rows = self.tables[d]
        target = now["target"]
        recent = self.ldo_in_hand[d] if now["known"] and self.ldo_in_hand[d] is not None else {}
        recent[target] = self.cycle_number
        recent = {entry: seen for entry, seen in recent.items() if self.cycle_number - seen <= FETCH_WINDOW}
        self.ldo_in_hand[d] = recent

        high = self.ldo_bounds[d].high
        outcomes = set()
        actives = set()
        for entry in recent:
            wanted = rows[entry].divider if rows is not None else 0
            causes = ldo_causes(now["known"], now["commit"], now["ack"], now["ready"], now["div"], wanted, high,
                                target, now["applied"])
            outcomes.add(int(any(causes.values())))
            actives.add(tuple(name for name, value in causes.items() if value))
        if len(outcomes) == 1:
            self.ldo_seen["strict"] += 1
        else:
            self.ldo_seen["loose"] += 1
        if len(actives) == 1:
            active = actives.pop()
            if len(active) == 1:
                self.ldo_sole[active[0]] += 1
        self.ldo_expect[d] = outcomes
        self.ldo_before[d] = now

    def oppoint(self, d):
        value = field(int(self.dut.oppoint_o.value), d, 81)
        return {"known": value >> 80,
                "low": ((value >> 72) & 0xFF, (value >> 56) & 0xFFFF, (value >> 40) & 0xFFFF),
                "high": ((value >> 32) & 0xFF, (value >> 16) & 0xFFFF, value & 0xFFFF)}

    def check_ends(self):
        """Every table here derives V squared and 1/V from the VID, so each range
        end must hold its own row's values, or the reset values at VID 0 and 150."""
        for d in range(N):
            op = self.oppoint(d)
            for end, unknown in (("low", UNKNOWN_LOW), ("high", UNKNOWN_HIGH)):
                vid, vsq, vinv = op[end]
                row = make_row(vid, 1, 0)
                if (vid, vsq, vinv) not in ((vid, row.vsq, row.vinv), unknown):
                    self.violations.append((self.cycle_number, d, end, op[end]))
            if op["low"][0] == op["high"][0] and op["low"] != op["high"]:
                self.violations.append((self.cycle_number, d, "collapsed", op))
        assert not self.violations, f"range ends: {self.violations[:3]}"

    def check_ends_at(self, d, low, high):
        op = self.oppoint(d)
        for end, vid in (("low", low), ("high", high)):
            row = make_row(vid, 1, 0)
            assert op[end] == (vid, row.vsq, row.vinv), f"domain {d} {end} end {op[end]}, expected VID {vid}"

    def status(self, d):
        value = field(int(self.dut.domain_status_o.value), d, 28)
        return {"applied": value >> 23, "target": (value >> 18) & 31, "busy": (value >> 17) & 1,
                "known": (value >> 16) & 1, "vid_low": (value >> 8) & 0xFF, "vid_high": value & 0xFF}

    def check_safety(self):
        """Rail VID of the regulator model against the table minimum for the
        divider applied by the clock model, for every domain with a known point."""
        for d in range(N):
            rows = self.tables[d]
            if rows is None or not self.oppoint(d)["known"]:
                continue
            need = minimum_vid(rows, self.clk.div[d]) - self.trim_allow[d]
            if self.reg.vid[d] < need:
                self.violations.append((self.cycle_number, d, self.reg.vid[d], self.clk.div[d]))
        assert not self.violations, f"voltage below table minimum: {self.violations[:3]}"

    # table bus
    async def table_access(self, address, write, data=0):
        dut = self.dut
        dut.table_i.value = (1 << 45) | (write << 44) | (address << 32) | data
        waited = 0
        while True:
            await FallingEdge(dut.clk_i)
            waited += 1
            response = int(dut.table_o.value)
            if response >> 32:
                break
            assert waited <= TABLE_WAIT_MAX, "table bus wait over the limit"
        # valid stays high up to the edge that ends the ready cycle
        await FallingEdge(dut.clk_i)
        dut.table_i.value = 0
        return response & 0xFFFFFFFF, waited

    async def write_table(self, d, rows):
        for e, row in enumerate(rows):
            base = (d << 6) | (e << 1)
            await self.table_access(base, 1, row.word0())
            await self.table_access(base | 1, 1, row.word1())
        self.shadow[d] = list(rows)

    async def commit(self, mask, timeout=20000):
        dut = self.dut
        start = [len(a) for a in self.answers]
        pending = mask
        dut.commit_i.value = pending
        for _ in range(timeout):
            await FallingEdge(dut.clk_i)
            for d in range(N):
                if (pending >> d) & 1 and len(self.answers[d]) > start[d]:
                    pending &= ~(1 << d)
            dut.commit_i.value = pending
            if not pending:
                break
        assert not pending, f"commits {pending:#x} not answered"
        return {d: self.answers[d][-1] for d in range(N) if (mask >> d) & 1}

    def model_selection(self, grants):
        """Entries the selection of these grants chooses, from the previous ones."""
        requests = int(self.dut.request_i.value)
        chosen = []
        for d in range(N):
            rows = self.tables[d] or [Row(0, 0, 0, 0, 0)] * ENTRIES
            chosen.append(select(rows, field(requests, d, 5), grants[d], self.previous[d], self.shift))
        self.previous = chosen
        return chosen

    async def grant(self, grants, drop=False):
        dut = self.dut
        self.model_selection(grants)
        dut.grant_i.value = pack(grants, 16)
        if drop:
            dut.grant_drop_i.value = 1
        else:
            dut.grant_valid_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.grant_valid_i.value = 0
        dut.grant_drop_i.value = 0

    async def settle(self, domains, limit=20000):
        for _ in range(6):
            await FallingEdge(self.dut.clk_i)
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if all(not self.status(d)["busy"] for d in domains):
                return
        raise AssertionError(f"domains {domains} did not settle")

    def check_point(self, d, entry):
        row = self.tables[d][entry]
        status = self.status(d)
        op = self.oppoint(d)
        assert status["applied"] == entry, f"domain {d} applied {status['applied']} expected {entry}"
        assert self.clk.div[d] == row.divider, f"domain {d} divider {self.clk.div[d]} expected {row.divider}"
        assert self.reg.vid[d] == row.vid, f"domain {d} rail {self.reg.vid[d]} expected {row.vid}"
        assert status["vid_low"] == status["vid_high"] == row.vid
        assert op["known"] and op["low"] == op["high"] == (row.vid, row.vsq, row.vinv)

    async def bring_up(self, domains=range(N)):
        for d in domains:
            await self.write_table(d, random_table(self.rng))
        mask = sum(1 << d for d in domains)
        answers = await self.commit(mask)
        assert all(a == "done" for a in answers.values()), answers
        self.dut.enable_i.value = 1
        await FallingEdge(self.dut.clk_i)


    # ---- trim ----

    def drive_trim(self):
        dut = self.dut
        dut.trim_cmd_i.value = pack(self.trim_cmd, TRIM_CMD_W)
        dut.trim_enable_i.value = pack(self.trim_enable, 1)
        dut.trim_limit_i.value = pack(self.trim_limit, 5)
        dut.trim_backoff_i.value = pack(self.trim_backoff, 5)

    def set_trim(self, d, enable, limit=None, backoff=None):
        self.trim_enable[d] = enable
        if limit is not None:
            self.trim_limit[d] = limit
            self.trim_allow[d] = max(self.trim_allow[d], limit)
        if backoff is not None:
            self.trim_backoff[d] = backoff
        self.drive_trim()

    async def trim_command(self, commands):
        """Presents the commands {domain: code} for exactly one cycle."""
        for d, code in commands.items():
            self.trim_cmd[d] = code
        self.drive_trim()
        await FallingEdge(self.dut.clk_i)
        for d in commands:
            self.trim_cmd[d] = TRIM_KEEP
        self.drive_trim()

    def trim_state(self, d):
        return unpack_trim(field(int(self.dut.trim_o.value), d, TRIM_STATE_W))

    async def wait_trim_settled(self, d, limit=4000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if self.trim_state(d)["settled"]:
                return
        raise AssertionError(f"domain {d} not settled for trimming")

    async def trim_to(self, d, target):
        """Steps t of a settled domain to the target by TrimLower and TrimRaise."""
        await self.wait_trim_settled(d)
        while self.trim_state(d)["trim"] != target:
            code = TRIM_LOWER if self.trim_state(d)["trim"] < target else TRIM_RAISE
            await self.trim_command({d: code})
            await self.wait_trim_settled(d)

    def check_trimmed(self, d, entry, trim):
        """Domain settled at the entry's divider with the rail at the trimmed VID."""
        row = self.tables[d][entry]
        vid = trimmed_vid(row.vid, trim)
        state = self.trim_state(d)
        status = self.status(d)
        op = self.oppoint(d)
        assert state["trim"] == trim and state["implied"] == trim, state
        assert state["untrimmed"] == int(trim == 0), state
        assert self.clk.div[d] == row.divider, f"divider {self.clk.div[d]} expected {row.divider}"
        assert self.reg.vid[d] == vid, f"rail {self.reg.vid[d]} expected {vid}"
        assert status["vid_low"] == status["vid_high"] == vid
        vsq, vinv = vid_point(vid) if trim else (row.vsq, row.vinv)
        assert op["known"] and op["low"] == op["high"] == (vid, vsq, vinv), op

    async def bring_up_rows(self, rows_by_domain):
        for d, rows in rows_by_domain.items():
            await self.write_table(d, rows)
        answers = await self.commit(sum(1 << d for d in rows_by_domain))
        assert all(a == "done" for a in answers.values()), answers
        self.dut.enable_i.value = 1
        await FallingEdge(self.dut.clk_i)

    async def go_to(self, entries):
        """Grants that select the given entries {domain: entry}, others at entry 0."""
        grants = [0] * N
        for d, entry in entries.items():
            grants[d] = self.tables[d][entry].nominal
        await self.grant(grants)
        await self.settle(list(entries))


# P-state table with two VID steps and five divider steps between entries
LINEAR_ROWS = [make_row(60 + 2 * e, 10 + 5 * e, 0x100 * (e + 1)) for e in range(ENTRIES)]

# one-hot codes of trim_cmd_e, TrimKeep with no bit set
TRIM_CMD_W = 4
TRIM_KEEP, TRIM_LOWER, TRIM_RAISE, TRIM_BACKOFF, TRIM_CLEAR = 0b0000, 0b0001, 0b0010, 0b0100, 0b1000


async def new_bench(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


# ---- Tests ------------------------------------------------------------------------


@cocotb.test()
async def selection_and_demand(dut):
    """Random grants and requests. Every domain settles at the model's entry."""
    bench = await new_bench(dut, 11)
    await bench.bring_up()
    requests = [31] * N
    for step in range(6):
        requests = [bench.rng.randint(0, 31) for _ in range(N)]
        dut.request_i.value = pack(requests, 5)
        await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        demand = int(dut.demand_o.value)
        for d in range(N):
            assert field(demand, d, 16) == bench.tables[d][requests[d]].nominal
        grants = [bench.rng.randint(0, 0x9000) for _ in range(N)]
        await bench.grant(grants, drop=(step == 3))
        await bench.settle(range(N))
        for d in range(N):
            bench.check_point(d, select(bench.tables[d], requests[d], grants[d]))


@cocotb.test()
async def first_transition_order(dut):
    """After reset the divider goes to entry 0 first, then the rail, then the target."""
    bench = await new_bench(dut, 12)
    bench.clk.div = [200] * N
    bench.reg.vid = [60] * N
    await bench.bring_up([0])
    await bench.grant([0xFFFF] * N)
    await bench.settle([0])
    requests = bench.clk.requests[0]
    assert requests[0][1] == bench.tables[0][0].divider, requests
    bench.check_point(0, 31)


@cocotb.test()
async def ack_never_arrives(dut):
    """A withheld acknowledge times out, blocks the rail, and divider decreases still run."""
    bench = await new_bench(dut, 13)
    bench.set_timeouts(200, 4000, 4000)
    await bench.bring_up([0])
    await bench.grant([bench.tables[0][5].nominal] + [0] * (N - 1))
    await bench.settle([0])
    bench.check_point(0, 5)
    bench.reg.withhold.add(0)
    await bench.grant([0xFFFF] * N)
    for _ in range(400):
        await FallingEdge(dut.clk_i)
    assert int(dut.ack_timeout_o.value) & 1, "acknowledge timeout not set"
    assert bench.timeout_events >= 1
    status = bench.status(0)
    assert status["vid_low"] == bench.tables[0][5].vid and status["vid_high"] == bench.tables[0][31].vid
    bench.check_ends_at(0, bench.tables[0][5].vid, bench.tables[0][31].vid)
    assert bench.clk.div[0] == bench.tables[0][5].divider, "divider raised without an acknowledge"
    accepted = len(bench.reg.accepted)
    # a lower grant still lowers the divider while the rail is blocked
    await bench.grant([0] * N)
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    assert bench.clk.div[0] == bench.tables[0][0].divider
    assert len(bench.reg.accepted) == accepted, "rail request while blocked"
    # clear the error and let the regulator answer
    bench.reg.withhold.clear()
    dut.error_clear_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    await bench.settle([0])
    bench.check_point(0, 0)
    assert not int(dut.ack_timeout_o.value) & 1


@cocotb.test()
async def late_ack_after_timeout(dut):
    """An acknowledge after the timeout still collapses the range; stale tags are dropped."""
    bench = await new_bench(dut, 14)
    bench.set_timeouts(30, 4000, 4000)
    await bench.bring_up([1])
    bench.reg.extra_delay[1] = 200
    await bench.grant([0xFFFF] * N)
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    assert (int(dut.ack_timeout_o.value) >> 1) & 1
    status = bench.status(1)
    assert status["vid_low"] != status["vid_high"]
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    status = bench.status(1)
    assert status["vid_low"] == status["vid_high"] == bench.tables[1][31].vid, status
    # a stale acknowledge with an old tag is dropped and counted
    before = int(dut.bad_ack_o.value)
    bench.reg.rogue.append((1, (bench.reg.expected_tag[1] + 7) % 16))
    bench.reg.rogue.append((12, 0))
    for _ in range(5):
        await FallingEdge(dut.clk_i)
    assert int(dut.bad_ack_o.value) == before + 2
    # newer request after the clear supersedes and completes
    bench.reg.extra_delay.clear()
    dut.error_clear_i.value = 1 << 1
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    await bench.settle([1])
    bench.check_point(1, 31)
    dut.clear_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.clear_i.value = 0
    await FallingEdge(dut.clk_i)
    assert int(dut.bad_ack_o.value) == 0


@cocotb.test()
async def ready_timeout(dut):
    """Ready held low: queued requests time out with the ready error and are accepted later."""
    bench = await new_bench(dut, 15)
    bench.set_timeouts(4000, 50, 4000)
    await bench.bring_up([2, 3])
    bench.reg.stall = True
    await bench.grant([0xFFFF] * N)
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    assert (int(dut.ready_timeout_o.value) >> 2) & 3 == 3
    bench.reg.stall = False
    for _ in range(200):
        await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = (0b1100 << N)
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    await bench.settle([2, 3])
    bench.check_point(2, 31)
    bench.check_point(3, 31)


@cocotb.test()
async def lower_grant_during_raise(dut):
    """A lower grant during a rail ramp lowers the divider at once."""
    bench = await new_bench(dut, 16)
    await bench.bring_up([4])
    await bench.grant([bench.tables[4][12].nominal] + [0] * 3 + [bench.tables[4][12].nominal] + [0] * 4)
    await bench.settle([4])
    bench.check_point(4, 12)
    bench.reg.extra_delay[4] = 400
    grants = [0] * N
    grants[4] = 0xFFFF
    await bench.grant(grants)
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    grants[4] = bench.tables[4][2].nominal
    await bench.grant(grants)
    start = bench.cycle_number
    for _ in range(40):
        await FallingEdge(dut.clk_i)
        if bench.clk.div[4] == bench.tables[4][2].divider:
            break
    assert bench.clk.div[4] == bench.tables[4][2].divider, "divider not lowered at once"
    assert bench.cycle_number - start < 40
    bench.reg.extra_delay.clear()
    await bench.settle([4])
    bench.check_point(4, 2)


@cocotb.test()
async def commit_during_transition(dut):
    """A commit requested while a transition is in flight completes after it, safely."""
    bench = await new_bench(dut, 17)
    await bench.bring_up([5])
    bench.reg.extra_delay[5] = 150
    grants = [0] * N
    grants[5] = 0xFFFF
    await bench.grant(grants)
    for _ in range(10):
        await FallingEdge(dut.clk_i)
    assert bench.status(5)["busy"]
    new_rows = random_table(bench.rng)
    await bench.write_table(5, new_rows)
    answers = await bench.commit(1 << 5)
    assert answers[5] == "done"
    bench.reg.extra_delay.clear()
    await bench.settle([5])
    bench.check_point(5, 31)


@cocotb.test()
async def commit_changes_entry(dut):
    """A commit that changes the entry in force runs divider down, rail up, flip, divider up, rail down."""
    bench = await new_bench(dut, 18)
    await bench.bring_up([6])
    grants = [0] * N
    grants[6] = bench.tables[6][10].nominal
    await bench.grant(grants)
    await bench.settle([6])
    bench.check_point(6, 10)
    old = bench.tables[6][10]
    new_rows = list(bench.tables[6])
    new_rows[10] = make_row(min(150, old.vid + 10), max(1, new_rows[9].divider), old.nominal)
    for e in range(11, ENTRIES):
        if new_rows[e].vid < new_rows[10].vid:
            new_rows[e] = make_row(new_rows[10].vid, new_rows[e].divider, new_rows[e].nominal)
    assert check_table(new_rows)
    await bench.write_table(6, new_rows)
    answers = await bench.commit(1 << 6)
    assert answers[6] == "done"
    await bench.settle([6])
    bench.check_point(6, 10)
    # a non-monotonic table is refused and changes nothing
    bad = list(new_rows)
    bad[3], bad[4] = bad[4], bad[3]
    bad[3] = make_row(bad[4].vid + 1, bad[3].divider, bad[3].nominal)
    await bench.write_table(6, bad)
    bench.shadow[6] = new_rows
    answers = await bench.commit(1 << 6)
    assert answers[6] == "refused"
    bench.check_point(6, 10)


@cocotb.test()
async def commit_fails_on_timeout(dut):
    """A commit whose rail request times out before the flip fails and keeps the old table."""
    bench = await new_bench(dut, 19)
    bench.set_timeouts(100, 4000, 4000)
    await bench.bring_up([7])
    grants = [0] * N
    grants[7] = bench.tables[7][8].nominal
    await bench.grant(grants)
    await bench.settle([7])
    old_tables = list(bench.tables[7])
    new_rows = [make_row(150, r.divider, r.nominal) for r in old_tables]
    await bench.write_table(7, new_rows)
    bench.shadow[7] = old_tables
    bench.reg.withhold.add(7)
    answers = await bench.commit(1 << 7)
    assert answers[7] == "failed", answers
    assert (int(dut.ack_timeout_o.value) >> 7) & 1
    # the shadow can be written again and reads back
    data, _ = await bench.table_access((7 << 6) | (8 << 1), 0)
    assert data == new_rows[8].word0()
    bench.reg.withhold.clear()
    dut.error_clear_i.value = 1 << 7
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    await bench.settle([7])
    bench.check_point(7, 8)


@cocotb.test()
async def reset_mid_transition(dut):
    """A reset in mid-transition with the models keeping their state."""
    bench = await new_bench(dut, 20)
    await bench.bring_up([0, 8])
    await bench.grant([0xFFFF] * N)
    for _ in range(15):
        await FallingEdge(dut.clk_i)
    rows = [bench.tables[0], bench.tables[8]]
    await bench.reset()
    # the first table access starts in the first cycle after reset
    assert int(dut.vr_req_valid_o.value) == 0
    for index, d in enumerate([0, 8]):
        await bench.write_table(d, rows[index])
    assert bench.status(0)["known"] == 0
    answers = await bench.commit((1 << 0) | (1 << 8))
    assert answers[0] == answers[8] == "done"
    dut.enable_i.value = 1
    first = [len(bench.clk.requests[d]) for d in (0, 8)]
    grants = [bench.tables[0][3].nominal] + [0] * 7 + [bench.tables[8][3].nominal]
    await bench.grant(grants)
    await bench.settle([0, 8])
    for index, d in enumerate((0, 8)):
        assert bench.clk.requests[d][first[index]][1] == bench.tables[d][0].divider
        bench.check_point(d, 3)


@cocotb.test()
async def divider_timeout(dut):
    """A withheld divider acknowledge sets the divider error and stops raises."""
    bench = await new_bench(dut, 21)
    bench.set_timeouts(4000, 4000, 50)
    await bench.bring_up([3])
    grants = [0] * N
    grants[3] = bench.tables[3][4].nominal
    await bench.grant(grants)
    await bench.settle([3])
    bench.clk.withhold.add(3)
    grants[3] = 0xFFFF
    await bench.grant(grants)
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    assert (int(dut.div_timeout_o.value) >> 3) & 1
    assert (int(dut.div_failed_o.value) >> 3) & 1
    raised = bench.tables[3][31].divider
    assert bench.clk.requests[3][-1][1] == raised
    assert bench.status(3)["busy"], "domain idle on a raise that was never acknowledged"
    count = len(bench.clk.requests[3])
    bench.clk.withhold.clear()

    # the unacknowledged raise is requested again two cycles after the clear
    dut.error_clear_i.value = 1 << (2 * N + 3)
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    assert not (int(dut.div_req_o.value) >> 3) & 1
    await FallingEdge(dut.clk_i)
    assert (int(dut.div_req_o.value) >> 3) & 1, "no divider retry two cycles after the clear"
    assert field(int(dut.div_value_o.value), 3, 8) == raised
    await bench.settle([3])
    assert [value for _, value in bench.clk.requests[3][count:]] == [raised]
    bench.check_point(3, 31)


@cocotb.test()
async def table_readback_under_load(dut):
    """Shadow reads return what was written, within the wait limit, during copies and checks."""
    bench = await new_bench(dut, 22)
    await bench.bring_up([0, 1, 2])
    rows = random_table(bench.rng)
    await bench.write_table(1, rows)
    dut.commit_i.value = 0b001
    worst = 0
    for e in range(ENTRIES):
        data, waited = await bench.table_access((1 << 6) | (e << 1) | 1, 0)
        worst = max(worst, waited)
        assert data == rows[e].word1()
    dut.commit_i.value = 0
    assert worst <= TABLE_WAIT_MAX


def falling(bench, d):
    return (int(bench.dut.vid_falling_o.value) >> d) & 1


@cocotb.test()
async def ordinary_decrease_direct(dut):
    """A lower published grant moves every domain straight to its new entry."""
    bench = await new_bench(dut, 23)
    await bench.bring_up()
    await bench.grant([0xFFFF] * N)
    await bench.settle(range(N))
    for d in range(N):
        bench.check_point(d, 31)
        assert not falling(bench, d)

    entries = [bench.rng.randint(3, 28) for _ in range(N)]
    grants = [bench.tables[d][entries[d]].nominal for d in range(N)]
    targets = [select(bench.tables[d], 31, grants[d]) for d in range(N)]
    divider_mark = [len(bench.clk.requests[d]) for d in range(N)]
    accepted_mark = len(bench.reg.accepted)
    await bench.grant(grants)

    seen_falling = [False] * N
    for cycle in range(6000):
        await FallingEdge(dut.clk_i)
        for d in range(N):
            status = bench.status(d)
            assert status["target"] in (31, targets[d]), f"domain {d} passed entry {status['target']}"
            if falling(bench, d):
                seen_falling[d] = True
                assert status["vid_low"] < status["vid_high"], f"domain {d} falling with a collapsed range"
        if cycle > 6 and all(not bench.status(d)["busy"] for d in range(N)):
            break

    for d in range(N):
        bench.check_point(d, targets[d])
        dividers, vids = move_requests(bench.tables[d], 31, targets[d])
        got_dividers = [value for _, value in bench.clk.requests[d][divider_mark[d]:]]
        got_vids = [vid for rail, vid, _ in bench.reg.accepted[accepted_mark:] if rail == d]
        assert got_dividers == dividers, f"domain {d} dividers {got_dividers}, expected {dividers}"
        assert got_vids == vids, f"domain {d} VIDs {got_vids}, expected {vids}"
        assert seen_falling[d] == bool(vids), f"domain {d} vid_falling_o seen {seen_falling[d]}"
        assert not falling(bench, d)


@cocotb.test()
async def alert_drop_latency(dut):
    """A drop pulse gives the first divider request six cycles later."""
    bench = await new_bench(dut, 24)
    await bench.bring_up()
    await bench.grant([0xFFFF] * N)
    await bench.settle(range(N))
    for d in range(N):
        assert bench.tables[d][0].divider < bench.tables[d][31].divider

    floors = [bench.tables[d][0].nominal for d in range(N)]
    dut.grant_i.value = pack(floors, 16)
    dut.grant_drop_i.value = 1
    first = None
    for cycle in range(1, 20):
        await FallingEdge(dut.clk_i)
        dut.grant_drop_i.value = 0
        if first is None and int(dut.div_req_o.value):
            first = cycle
    assert first == DROP_TO_DIVIDER, f"first divider request {first} cycles after the drop"
    await bench.settle(range(N))
    for d in range(N):
        bench.check_point(d, select(bench.tables[d], 31, floors[d]))


def ladder_table():
    """Rows with strictly rising VIDs, so that every move changes the range ends."""
    return [make_row(10 + 4 * e, 5 + 7 * e, 0x0100 + 0x0200 * e) for e in range(ENTRIES)]


async def wait_for(bench, condition, limit, message):
    for _ in range(limit):
        if condition():
            return
        await FallingEdge(bench.dut.clk_i)
    raise AssertionError(message)


@cocotb.test()
async def range_ends_during_moves(dut):
    """Each end of the range carries the VID, V squared and 1/V of the row that set it."""
    bench = await new_bench(dut, 25)
    d = 4
    for other in range(N):
        assert bench.oppoint(other)["low"] == UNKNOWN_LOW and bench.oppoint(other)["high"] == UNKNOWN_HIGH
    rows = ladder_table()
    await bench.write_table(d, rows)
    assert (await bench.commit(1 << d))[d] == "done"
    dut.enable_i.value = 1
    grants = [0] * N
    grants[d] = rows[8].nominal
    await bench.grant(grants)
    await bench.settle([d])
    bench.check_point(d, 8)

    # one raise: the high end takes the new row as soon as the request is queued
    bench.reg.extra_delay[d] = 300
    grants[d] = rows[31].nominal
    await bench.grant(grants)
    await wait_for(bench, lambda: bench.status(d)["vid_high"] == rows[31].vid, 40, "raise not queued")
    bench.check_ends_at(d, rows[8].vid, rows[31].vid)
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    bench.check_ends_at(d, rows[8].vid, rows[31].vid)

    # a lower grant during the ramp moves the low end to the lower row
    grants[d] = rows[2].nominal
    await bench.grant(grants)
    await wait_for(bench, lambda: bench.status(d)["vid_low"] == rows[2].vid, 400, "decrease not queued")
    bench.check_ends_at(d, rows[2].vid, rows[31].vid)
    bench.reg.extra_delay.clear()
    await bench.settle([d])
    bench.check_point(d, 2)

    # a plain decrease after a raise: low end first, then collapse on the acknowledge
    grants[d] = rows[20].nominal
    await bench.grant(grants)
    await bench.settle([d])
    bench.check_point(d, 20)
    bench.reg.extra_delay[d] = 100
    grants[d] = rows[12].nominal
    await bench.grant(grants)
    await wait_for(bench, lambda: bench.status(d)["vid_low"] == rows[12].vid, 100, "decrease not queued")
    bench.check_ends_at(d, rows[12].vid, rows[20].vid)
    bench.reg.extra_delay.clear()
    await bench.settle([d])
    bench.check_point(d, 12)


@cocotb.test()
async def range_ends_after_timeout(dut):
    """After an acknowledge timeout both ends keep their rows until the range collapses."""
    bench = await new_bench(dut, 26)
    d = 6
    rows = ladder_table()
    await bench.write_table(d, rows)
    assert (await bench.commit(1 << d))[d] == "done"
    dut.enable_i.value = 1
    grants = [0] * N
    grants[d] = rows[25].nominal
    await bench.grant(grants)
    await bench.settle([d])
    bench.check_point(d, 25)
    assert not int(dut.ack_timeout_o.value)

    # a withheld decrease times out and leaves the range open
    bench.set_timeouts(60, 4000, 4000)
    bench.reg.withhold.add(d)
    grants[d] = rows[5].nominal
    await bench.grant(grants)
    await wait_for(bench, lambda: (int(dut.ack_timeout_o.value) >> d) & 1, 400, "no acknowledge timeout")
    for _ in range(300):
        await FallingEdge(dut.clk_i)
        bench.check_ends_at(d, rows[5].vid, rows[25].vid)
    assert not bench.oppoint(d)["low"] == bench.oppoint(d)["high"]

    # the retry after the clear is acknowledged and collapses the range at the low row
    bench.reg.withhold.clear()
    dut.error_clear_i.value = 1 << d
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    await bench.settle([d])
    bench.check_point(d, 5)


# ---- Selection hysteresis -----------------------------------------------------------


def example_table():
    """Entries 28 to 31 at 40, 44, 48 and 52 W, every lower entry below 40 W."""
    rows = []
    for e in range(ENTRIES):
        nominal = {28: 40 * 128, 29: 44 * 128, 30: 48 * 128, 31: 52 * 128}.get(e, 0x100 + 0x80 * e)
        rows.append(make_row(4 * e, 4 + 4 * e, nominal))
    return rows


@cocotb.test()
async def hysteresis_example(dut):
    """The selection example of the specification, then the same grants without hysteresis."""
    bench = await new_bench(dut, 25)
    rows = example_table()
    await bench.write_table(0, rows)
    assert (await bench.commit(1))[0] == "done"
    dut.enable_i.value = 1
    await FallingEdge(dut.clk_i)

    watts = [49.0, 51.5, 47.0, 43.0, 46.0]
    for shift, start, expected in ((4, 29, [29, 30, 29, 28, 28]), (0, 29, [30, 30, 29, 28, 29])):
        bench.set_hysteresis(0)
        await bench.grant([rows[start].nominal] + [0] * (N - 1))
        await bench.settle([0])
        bench.check_point(0, start)
        bench.set_hysteresis(shift)
        for grant_w, entry in zip(watts, expected):
            grant = round(grant_w * 128)
            await bench.grant([grant] + [0] * (N - 1))
            assert bench.previous[0] == entry, f"model selects {bench.previous[0]}, example {entry}"
            for _ in range(3):
                await FallingEdge(dut.clk_i)
            target = bench.status(0)["target"]
            assert target == entry, (f"S = {shift}, grant {grant_w} W: target {target}, expected {entry} "
                                     f"(threshold 0x{raise_threshold(grant, shift):04X})")
            await bench.settle([0])
            bench.check_point(0, entry)

        # the requested entry needs no margin, so a grant capped at its nominal power reaches it
        if shift:
            dut.request_i.value = pack([30] * N, 5)
            await FallingEdge(dut.clk_i)
            await bench.grant([rows[30].nominal] + [0] * (N - 1))
            assert bench.previous[0] == 30
            await bench.settle([0])
            bench.check_point(0, 30)
            dut.request_i.value = pack([31] * N, 5)
            await FallingEdge(dut.clk_i)


@cocotb.test()
async def hysteresis_random(dut):
    """Grants near the nominal powers at random spacing, every shift, back-to-back pulses and drops."""
    bench = await new_bench(dut, 26)
    await bench.bring_up()
    checked = 0
    raises_held = 0
    pulses = []
    for step in range(240):
        if step % 40 == 0:
            bench.set_hysteresis(bench.rng.choice([0, 1, 2, 3, 4, 5, 8, 15]))
        if step % 17 == 0:
            dut.request_i.value = pack([bench.rng.randint(0, 31) for _ in range(N)], 5)
            await FallingEdge(dut.clk_i)
        grants = []
        for d in range(N):
            nominal = bench.tables[d][bench.rng.randint(0, 31)].nominal
            grants.append(max(0, min(0xFFFF, nominal + bench.rng.randint(-nominal // 8, nominal // 8))))
        before = list(bench.previous)
        plain = [select(bench.tables[d], field(int(dut.request_i.value), d, 5), grants[d]) for d in range(N)]
        await bench.grant(grants, drop=bench.rng.random() < 0.1)
        raises_held += sum(1 for d in range(N) if before[d] < plain[d] and bench.previous[d] < plain[d])
        pulses.append(list(bench.previous))
        gap = bench.rng.choice([0, 0, 1, 2, 3, 6, 20, 60])
        if gap >= 2:
            # the goal of the last selection shows from the third cycle after its pulse
            for _ in range(2):
                await FallingEdge(dut.clk_i)
            targets = [bench.status(d)["target"] for d in range(N)]
            assert targets == bench.previous, f"step {step}: targets {targets}, model {bench.previous}"
            checked += 1
            for _ in range(gap - 2):
                await FallingEdge(dut.clk_i)
    await bench.settle(range(N))
    for d in range(N):
        bench.check_point(d, bench.previous[d])
    assert checked >= 100 and raises_held >= 50, f"{checked} checks, {raises_held} raises held back"
    dut._log.info("%d selections, %d checked, %d raises held back by the margin", len(pulses), checked, raises_held)


# ---- Trim tests -------------------------------------------------------------------


async def trimmed_bench(dut, seed, domains, entry=20, trim=0, limit=8, backoff=2):
    """Domains settled at the entry of LINEAR_ROWS with trimming enabled at t."""
    bench = await new_bench(dut, seed)
    await bench.bring_up_rows({d: LINEAR_ROWS for d in domains})
    await bench.go_to({d: entry for d in domains})
    for d in domains:
        bench.check_point(d, entry)
        bench.set_trim(d, 1, limit, backoff)
    for d in domains:
        await bench.trim_to(d, trim)
        bench.check_trimmed(d, entry, trim)
    return bench


async def count_backoff_acks(bench, d, cycles):
    """backoff_ack follows the acknowledge input, so it is read once the cycle's inputs are in."""
    acks = 0
    for _ in range(cycles):
        await FallingEdge(bench.dut.clk_i)
        await ReadOnly()
        acks += bench.trim_state(d)["backoff_ack"]
    await FallingEdge(bench.dut.clk_i)
    return acks


def accepted_on(bench, rail, start=0):
    return [vid for r, vid, _ in bench.reg.accepted[start:] if r == rail]


@cocotb.test()
async def trim_settled_down_up(dut):
    """Settled trim steps down to L and back, a decrease waits for droop, V squared from the table."""
    bench = await trimmed_bench(dut, 31, [0], limit=4)
    # the uncore is never trimmed, whatever its inputs carry
    await bench.write_table(8, LINEAR_ROWS)
    assert (await bench.commit(1 << 8))[8] == "done"
    await bench.go_to({0: 20, 8: 20})
    bench.set_trim(8, 1, 4, 2)
    for _ in range(3):
        await bench.trim_command({8: TRIM_LOWER})
        for _ in range(40):
            await FallingEdge(dut.clk_i)
        state = bench.trim_state(8)
        assert state["trim"] == 0 and not state["settled"], state
    bench.check_point(8, 20)
    for trim in range(1, 5):
        await bench.trim_to(0, trim)
        bench.check_trimmed(0, 20, trim)
    # at L a lower command is ignored
    start = len(bench.reg.accepted)
    await bench.trim_command({0: TRIM_LOWER})
    for _ in range(60):
        await FallingEdge(dut.clk_i)
    assert bench.trim_state(0)["trim"] == 4 and len(bench.reg.accepted) == start
    # back up by one, then a rise of t waits while the droop machine is busy
    await bench.trim_to(0, 3)
    bench.check_trimmed(0, 20, 3)
    dut.droop_busy_i.value = 1
    await bench.trim_command({0: TRIM_LOWER})
    for _ in range(80):
        await FallingEdge(dut.clk_i)
    assert bench.trim_state(0)["trim"] == 4
    assert len(bench.reg.accepted) == start + 1, "rail decrease while droop busy"
    dut.droop_busy_i.value = 0
    await bench.wait_trim_settled(0)
    bench.check_trimmed(0, 20, 4)
    for trim in (3, 2, 1, 0):
        await bench.trim_to(0, trim)
        bench.check_trimmed(0, 20, trim)
    bench.check_point(0, 20)


@cocotb.test()
async def trim_slower_transition(dut):
    """A slower entry carries the trim and never raises the rail."""
    bench = await trimmed_bench(dut, 32, [0], trim=4)
    rows = LINEAR_ROWS
    rail = bench.reg.vid[0]
    start = len(bench.reg.accepted)
    trim = 4
    for entry, previous in ((19, 20), (16, 19)):
        await bench.go_to({0: entry})
        trim = trim_after_move(trim, rows[previous].vid, rows[entry].vid, False)
        await bench.wait_trim_settled(0)
        bench.check_trimmed(0, entry, trim)
        for vid in accepted_on(bench, 0, start):
            assert vid <= rail, f"rail raised to {vid} from {rail} by a slower entry"
        rail = bench.reg.vid[0]
        start = len(bench.reg.accepted)
    # entry 19 kept the rail at 96, entry 16 lowered it to its untrimmed 92
    assert accepted_on(bench, 0) [-1] == rows[16].vid


@cocotb.test()
async def trim_faster_transition(dut):
    """A faster entry is untrimmed, and its divider rises only once the rail has arrived."""
    bench = await trimmed_bench(dut, 33, [0], entry=16, trim=4)
    rows = LINEAR_ROWS
    grants = [0] * N
    grants[0] = rows[20].nominal
    await bench.grant(grants)
    raised = False
    for _ in range(400):
        await FallingEdge(dut.clk_i)
        if int(dut.div_req_o.value) & 1 and field(int(dut.div_value_o.value), 0, 8) == rows[20].divider:
            status = bench.status(0)
            assert status["vid_low"] >= rows[20].vid, f"divider raised with the range at {status}"
            assert bench.reg.vid[0] == rows[20].vid
            raised = True
            break
        state = bench.trim_state(0)
        assert state["trim"] == 0 or bench.status(0)["target"] == 16
    assert raised, "divider never raised"
    await bench.settle([0])
    bench.check_trimmed(0, 20, 0)
    assert accepted_on(bench, 0)[-1] == rows[20].vid


@cocotb.test()
async def trim_backoff_drops_decrease(dut):
    """A back-off from the high end drops a queued trim decrease and is acknowledged."""
    bench = await trimmed_bench(dut, 34, [0, 1], trim=5)
    rows = LINEAR_ROWS
    # channel free: the back-off raise is on the channel three cycles after the command
    await bench.trim_command({0: TRIM_BACKOFF})
    expected = trim_after_backoff(5, rows[20].vid, rows[20].vid - 5, 2)
    assert bench.trim_state(0)["trim"] == expected
    await FallingEdge(dut.clk_i)
    assert not int(dut.vr_req_valid_o.value)
    await FallingEdge(dut.clk_i)
    assert int(dut.vr_req_valid_o.value) and int(dut.vr_req_rail_o.value) == 0
    assert int(dut.vr_req_vid_o.value) == rows[20].vid - expected
    acks = await count_backoff_acks(bench, 0, 200)
    assert acks == 1, f"{acks} back-off acknowledges"
    bench.check_trimmed(0, 20, expected)
    await bench.trim_to(0, 5)
    await bench.trim_to(1, 5)
    # domain 1 holds the stalled channel, domain 0 queues a trim decrease behind it
    bench.reg.stall = True
    start = len(bench.reg.accepted)
    await bench.trim_command({1: TRIM_LOWER})
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    assert int(dut.vr_req_valid_o.value) and int(dut.vr_req_rail_o.value) == 1
    await bench.trim_command({0: TRIM_LOWER})
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    assert bench.status(0)["vid_low"] == rows[20].vid - 6
    high = bench.status(0)["vid_high"]
    await bench.trim_command({0: TRIM_BACKOFF})
    expected = trim_after_backoff(6, rows[20].vid, high, 2)
    assert bench.trim_state(0)["trim"] == expected
    bench.reg.stall = False
    acks = await count_backoff_acks(bench, 0, 300)
    assert acks == 1, f"{acks} back-off acknowledges"
    assert accepted_on(bench, 0, start) == [rows[20].vid - expected], bench.reg.accepted[start:]
    bench.check_trimmed(0, 20, expected)


@cocotb.test()
async def trim_backoff_priority(dut):
    """A back-off raise goes ahead of a trim decrease that the round robin would take first."""
    bench = await trimmed_bench(dut, 35, [0, 1, 2], trim=3)
    rows = LINEAR_ROWS
    bench.reg.stall = True
    start = len(bench.reg.accepted)
    await bench.trim_command({0: TRIM_LOWER})
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    assert int(dut.vr_req_valid_o.value) and int(dut.vr_req_rail_o.value) == 0
    await bench.trim_command({1: TRIM_LOWER})
    await bench.trim_command({2: TRIM_BACKOFF})
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    bench.reg.stall = False
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    order = [rail for rail, _, _ in bench.reg.accepted[start:]]
    assert order[:3] == [0, 2, 1], order
    backoff = trim_after_backoff(3, rows[20].vid, rows[20].vid - 3, 2)
    assert accepted_on(bench, 2, start) == [rows[20].vid - backoff]
    assert accepted_on(bench, 1, start) == [rows[20].vid - 4]


@cocotb.test()
async def trim_rail_timeout_floor(dut):
    """A timed-out trim move lowers the divider to the entry the rail supports, then clears t."""
    bench = await trimmed_bench(dut, 36, [0], trim=5)
    rows = LINEAR_ROWS
    bench.set_timeouts(60, 4000, 4000)
    bench.reg.withhold.add(0)
    await bench.trim_command({0: TRIM_RAISE})
    fired = None
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        if fired is None and int(dut.timeout_event_o.value):
            fired = bench.cycle_number
        if int(dut.div_req_o.value) & 1:
            break
    assert fired is not None, "acknowledge timeout not reported"
    status = bench.status(0)
    floor = floor_entry(rows, status["vid_low"])
    assert floor == 17 and status["vid_low"] == rows[20].vid - 5
    assert field(int(dut.div_value_o.value), 0, 8) == rows[floor].divider
    # the event pulses in s+1 and the divider request follows in s+5
    assert bench.cycle_number - fired == 4, bench.cycle_number - fired
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    assert bench.clk.div[0] == rows[floor].divider
    state = bench.trim_state(0)
    assert state["trim"] == 0 and state["implied"] == 5 and not state["untrimmed"], state
    accepted = len(bench.reg.accepted)
    for _ in range(50):
        await FallingEdge(dut.clk_i)
    assert len(bench.reg.accepted) == accepted, "rail request while blocked"
    # after the clear the rail rises to the untrimmed VID before the divider
    bench.reg.withhold.clear()
    dut.error_clear_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    for _ in range(400):
        await FallingEdge(dut.clk_i)
        if int(dut.div_req_o.value) & 1:
            assert bench.status(0)["vid_low"] >= rows[20].vid
    await bench.settle([0])
    bench.check_trimmed(0, 20, 0)


@cocotb.test()
async def trim_divider_timeout(dut):
    """A divider timeout clears t, so the rail goes back to the untrimmed VID."""
    bench = await trimmed_bench(dut, 37, [0], trim=3)
    rows = LINEAR_ROWS
    bench.set_timeouts(4000, 4000, 40)
    bench.clk.withhold.add(0)
    grants = [0] * N
    grants[0] = rows[19].nominal
    await bench.grant(grants)
    for _ in range(12):
        await FallingEdge(dut.clk_i)
    assert bench.trim_state(0)["trim"] == trim_after_move(3, rows[20].vid, rows[19].vid, False)
    for _ in range(200):
        await FallingEdge(dut.clk_i)
    assert int(dut.div_timeout_o.value) & 1
    assert bench.trim_state(0)["trim"] == 0
    assert bench.reg.vid[0] == rows[19].vid, f"rail {bench.reg.vid[0]}"
    # the divider of entry 20 may still be applied, so the range stays trimmed
    assert not bench.trim_state(0)["untrimmed"]
    bench.clk.withhold.clear()
    dut.error_clear_i.value = 1 << (2 * N)
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    await bench.settle([0])
    bench.check_trimmed(0, 19, 0)


@cocotb.test()
async def trim_disable_mid_move(dut):
    """Disabling trimming during a trim decrease lets it finish, then raises to the table VID."""
    bench = await trimmed_bench(dut, 38, [0], trim=3)
    rows = LINEAR_ROWS
    start = len(bench.reg.accepted)
    await bench.trim_command({0: TRIM_LOWER})
    for _ in range(40):
        await FallingEdge(dut.clk_i)
        if accepted_on(bench, 0, start):
            break
    assert accepted_on(bench, 0, start) == [rows[20].vid - 4]
    bench.set_trim(0, 0)
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    state = bench.trim_state(0)
    assert state["trim"] == 0 and not state["settled"] and not state["untrimmed"], state
    await bench.settle([0])
    assert accepted_on(bench, 0, start) == [rows[20].vid - 4, rows[20].vid]
    bench.check_trimmed(0, 20, 0)
    assert bench.trim_state(0)["untrimmed"]


@cocotb.test()
async def trim_commit_untrimmed(dut):
    """A commit on a trimmed domain clears t and moves through the untrimmed VIDs."""
    bench = await trimmed_bench(dut, 39, [0], trim=3)
    new_rows = [make_row(64 + 2 * e, 10 + 5 * e, 0x100 * (e + 1)) for e in range(ENTRIES)]
    assert check_table(new_rows)
    await bench.write_table(0, new_rows)
    start = len(bench.reg.accepted)
    answers = len(bench.answers[0])
    dut.commit_i.value = 1
    for _ in range(20000):
        await FallingEdge(dut.clk_i)
        if len(bench.answers[0]) > answers:
            break
        if bench.status(0)["vid_low"] < LINEAR_ROWS[20].vid - 3:
            raise AssertionError("rail below the trimmed point during the commit")
    dut.commit_i.value = 0
    assert bench.answers[0][-1] == "done"
    assert bench.trim_state(0)["trim"] == 0
    assert accepted_on(bench, 0, start) == [new_rows[20].vid], bench.reg.accepted[start:]
    await bench.settle([0])
    bench.check_trimmed(0, 20, 0)


@cocotb.test()
async def trim_force_from_queued(dut):
    """An acknowledge that finds a trimmed request still queued keeps that request's trim in force."""
    bench = await trimmed_bench(dut, 41, [0], trim=3)
    rows = LINEAR_ROWS
    force = 3

    # raise to the untrimmed VID, acknowledged late
    bench.reg.extra_delay[0] = 200
    start = len(bench.reg.accepted)
    bench.set_trim(0, 0)
    raise_trim = request_trim(0, force, rows[20].divider, rows[20].divider)
    force = max(force, raise_trim)
    await wait_for(bench, lambda: accepted_on(bench, 0, start), 40, "raise to the untrimmed VID not accepted")
    assert accepted_on(bench, 0, start) == [rows[20].vid], bench.reg.accepted[start:]

    # A slower entry while the raise waits. Its divider acknowledge is held
    # back, so the rail request is raised while the divider of entry 20 may
    # still apply and carries the trim in force. The stalled channel keeps it
    # queued.
    bench.clk.delay = 400
    bench.reg.stall = True
    grants = [0] * N
    grants[0] = rows[19].nominal
    await bench.grant(grants)
    queued_trim = request_trim(0, force, rows[20].divider, rows[19].divider)
    await wait_for(bench, lambda: int(dut.vr_req_valid_o.value) and int(dut.vr_req_rail_o.value) == 0, 40,
                   "request of entry 19 not on the channel")
    assert int(dut.vr_req_vid_o.value) == rows[19].vid
    acks = bench.reg.acks
    await wait_for(bench, lambda: bench.reg.acks > acks, 400, "raise to the untrimmed VID not acknowledged")
    assert not bench.reg.service, "acknowledge of another request"
    force = force_after_ack(raise_trim, queued_trim)

    # the trim in force shows as untrimmed low until the queued request is served
    for _ in range(20):
        await FallingEdge(dut.clk_i)
        state = bench.trim_state(0)
        assert state["trim"] == 0 and state["untrimmed"] == int(force == 0), (force, state)
        assert int(dut.vr_req_valid_o.value) and int(dut.vr_req_vid_o.value) == rows[19].vid

    bench.reg.stall = False
    bench.clk.delay = 3
    await bench.settle([0])
    # the trim in force clears at the end of the first idle cycle
    await FallingEdge(dut.clk_i)
    bench.check_trimmed(0, 19, 0)
    assert accepted_on(bench, 0, start) == [rows[20].vid, rows[19].vid], bench.reg.accepted[start:]


@cocotb.test()
async def trim_random(dut):
    """Random commands, grants and droop on trimmed clusters, against the trimmed safety rule."""
    bench = await new_bench(dut, 40)
    domains = [0, 1, 2, 3]
    tables = {d: random_table(bench.rng, 40, 150) for d in domains}
    await bench.bring_up_rows(tables)
    await bench.go_to({d: 31 for d in domains})
    for d in domains:
        bench.set_trim(d, 1, bench.rng.randint(1, 12), bench.rng.randint(1, 4))
    settled_checks = 0
    for cycle in range(6000):
        if cycle % 400 == 399:
            grants = [0] * N
            for d in domains:
                grants[d] = bench.tables[d][bench.rng.randint(0, 31)].nominal
            await bench.grant(grants)
            continue
        dut.droop_busy_i.value = sum(1 << d for d in domains if bench.rng.random() < 0.05)
        commands = {}
        for d in domains:
            if bench.rng.random() < 0.02:
                commands[d] = bench.rng.choice([TRIM_LOWER] * 4 + [TRIM_RAISE, TRIM_BACKOFF, TRIM_CLEAR])
        if commands:
            await bench.trim_command(commands)
        else:
            await FallingEdge(dut.clk_i)
        for d in domains:
            state = bench.trim_state(d)
            assert state["trim"] <= bench.trim_limit[d], state
            if state["settled"]:
                status = bench.status(d)
                vid = trimmed_vid(bench.tables[d][status["target"]].vid, state["trim"])
                assert status["vid_low"] == status["vid_high"] == vid, (d, status, state)
                settled_checks += 1
    assert settled_checks > 1000, settled_checks
    dut.droop_busy_i.value = 0
    for d in domains:
        bench.set_trim(d, 0)
    await bench.settle(domains)
    for d in domains:
        state = bench.trim_state(d)
        assert state["trim"] == 0 and state["implied"] == 0 and state["untrimmed"], (d, state)
        bench.check_point(d, bench.status(d)["applied"])


# ---- Trim memory tests ------------------------------------------------------------------


def memory_of(bench, d):
    state = bench.trim_state(d)
    return state["memory"], state["deeper"]


async def memory_steps(bench, d, limit=40):
    """TrimLower in every settled cycle while the domain is deeper, as pmc_vtr
    issues its memory steps. Returns t before each step."""
    trims = []
    for _ in range(limit):
        await bench.wait_trim_settled(d)
        state = bench.trim_state(d)
        if not state["deeper"]:
            return trims
        assert state["trim"] < bench.trim_limit[d], f"deeper at L: {state}"
        trims.append(state["trim"])
        await bench.trim_command({d: TRIM_LOWER})
    raise AssertionError(f"domain {d} still deeper after {limit} steps")


async def expect_memory_at(bench, d, entry, memory, deeper):
    """Moves the domain to the entry and checks what it shows from the goal change on."""
    grants = [0] * N
    grants[d] = bench.tables[d][entry].nominal
    await bench.grant(grants)
    await wait_for(bench, lambda: bench.status(d)["target"] == entry, 10, f"goal entry {entry} not taken")
    while not bench.trim_state(d)["settled"]:
        state = bench.trim_state(d)
        assert (state["memory"], state["deeper"]) == (memory, deeper), f"entry {entry}: {state}"
        await FallingEdge(bench.dut.clk_i)
    await bench.settle([d])
    await bench.wait_trim_settled(d)


async def seed_memory(bench, d):
    """Memory 2 at entry 18 and 3 at entry 20, settled at 20 with t = 3."""
    await bench.go_to({d: 18})
    await bench.trim_to(d, 2)
    await bench.go_to({d: 20})
    await bench.wait_trim_settled(d)
    assert memory_of(bench, d) == (0, 0), bench.trim_state(d)
    await bench.trim_to(d, 3)
    await FallingEdge(bench.dut.clk_i)
    assert memory_of(bench, d) == (3, 0), bench.trim_state(d)


async def expect_forgotten(bench, d):
    """Both seeded entries read 0 once the domain is back."""
    await bench.settle([d])
    await bench.wait_trim_settled(d)
    await expect_memory_at(bench, d, 18, 0, 0)
    await expect_memory_at(bench, d, 20, 0, 0)


async def expect_forgotten_blocked(bench, d, clear):
    """Entry 18 reads 0 from a goal change while the rail is still blocked, and
    entry 20 reads 0 on the return. A retry that settles at 20 first would write
    t there again, as the memory follows t while settled."""
    grants = [0] * N
    grants[d] = bench.tables[d][18].nominal
    await bench.grant(grants)
    await wait_for(bench, lambda: bench.status(d)["target"] == 18, 10, "goal entry 18 not taken")
    for _ in range(20):
        assert memory_of(bench, d) == (0, 0), bench.trim_state(d)
        await FallingEdge(bench.dut.clk_i)
    await clear()
    await bench.settle([d])
    await bench.wait_trim_settled(d)
    await expect_memory_at(bench, d, 20, 0, 0)


@cocotb.test()
async def memory_settled_writes(dut):
    """The memory follows t only while settled and is frozen during a move."""
    bench = await trimmed_bench(dut, 51, [0], trim=3)
    await FallingEdge(dut.clk_i)
    assert memory_of(bench, 0) == (3, 0), bench.trim_state(0)

    # TrimLower writes in its settled cycle, a TrimRaise before the move leaves it
    dut.droop_busy_i.value = 1
    await bench.trim_command({0: TRIM_LOWER})
    state = bench.trim_state(0)
    assert state["trim"] == 4 and state["memory"] == 4 and not state["settled"], state
    await bench.trim_command({0: TRIM_RAISE})
    assert bench.trim_state(0)["trim"] == 3 and memory_of(bench, 0) == (4, 1), bench.trim_state(0)
    dut.droop_busy_i.value = 0
    await bench.wait_trim_settled(0)
    for _ in range(30):
        await FallingEdge(dut.clk_i)
        state = bench.trim_state(0)
        assert state["settled"] and state["trim"] == 3 and memory_of(bench, 0) == (4, 1), state
    bench.check_trimmed(0, 20, 3)
    assert await memory_steps(bench, 0) == [3]
    bench.check_trimmed(0, 20, 4)
    assert memory_of(bench, 0) == (4, 0)

    # a slow move to entry 19 writes neither entry, whatever t does meanwhile
    bench.clk.delay = 30
    grants = [0] * N
    grants[0] = LINEAR_ROWS[19].nominal
    await bench.grant(grants)
    await wait_for(bench, lambda: bench.status(0)["target"] == 19, 10, "goal entry 19 not taken")
    trim = trim_after_move(4, LINEAR_ROWS[20].vid, LINEAR_ROWS[19].vid, False)
    assert bench.trim_state(0)["trim"] == trim and memory_of(bench, 0) == (0, 0), bench.trim_state(0)
    assert not bench.trim_state(0)["settled"]
    await bench.trim_command({0: TRIM_LOWER})
    assert bench.trim_state(0)["trim"] == trim, "TrimLower applied during a move"
    await bench.trim_command({0: TRIM_RAISE})
    trim -= 1
    while not bench.trim_state(0)["settled"]:
        state = bench.trim_state(0)
        assert state["trim"] == trim and memory_of(bench, 0) == (0, 0), state
        await FallingEdge(dut.clk_i)
    bench.clk.delay = 3
    await FallingEdge(dut.clk_i)
    assert memory_of(bench, 0) == (trim, 0), bench.trim_state(0)
    bench.check_trimmed(0, 19, trim)

    # entry 20 kept the 4 it had when the move began
    await expect_memory_at(bench, 0, 20, 4, 1)
    bench.check_trimmed(0, 20, 0)


@cocotb.test()
async def memory_review_r29(dut):
    """Entry 11 at t = 14, a rise to 12 and a cut back to 11 climb back to 14."""
    bench = await trimmed_bench(dut, 52, [0], entry=11, trim=14, limit=16)
    rows = LINEAR_ROWS
    await FallingEdge(dut.clk_i)
    assert memory_of(bench, 0) == (14, 0), bench.trim_state(0)

    # the untrimmed raise of the faster entry shows and writes entry 12 alone
    await expect_memory_at(bench, 0, 12, 0, 0)
    bench.check_trimmed(0, 12, 0)

    # back at 11 the domain is deeper with memory 14 from the goal change on
    await expect_memory_at(bench, 0, 11, 14, 1)
    bench.check_trimmed(0, 11, 0)
    assert memory_of(bench, 0) == (14, 1)

    # one acknowledged trim decrease per step
    start = len(bench.reg.accepted)
    assert await memory_steps(bench, 0) == list(range(14))
    bench.check_trimmed(0, 11, 14)
    assert memory_of(bench, 0) == (14, 0)
    assert accepted_on(bench, 0, start) == [rows[11].vid - step for step in range(1, 15)], bench.reg.accepted[start:]


@cocotb.test()
async def memory_forget_causes(dut):
    """Every cause of forget clears the memory of every entry."""
    bench = await trimmed_bench(dut, 53, [0], trim=0)
    rows = LINEAR_ROWS

    # trimming disabled for one cycle
    await seed_memory(bench, 0)
    bench.set_trim(0, 0)
    await FallingEdge(dut.clk_i)
    bench.set_trim(0, 1)
    state = bench.trim_state(0)
    assert state["trim"] == 0 and memory_of(bench, 0) == (0, 0), state
    await expect_forgotten(bench, 0)

    # TrimClear
    await seed_memory(bench, 0)
    await bench.trim_command({0: TRIM_CLEAR})
    state = bench.trim_state(0)
    assert state["trim"] == 0 and memory_of(bench, 0) == (0, 0), state
    await expect_forgotten(bench, 0)

    # TrimBackoff, after which the memory follows the new t once settled
    await seed_memory(bench, 0)
    await bench.trim_command({0: TRIM_BACKOFF})
    trim = trim_after_backoff(3, rows[20].vid, rows[20].vid - 3, 2)
    state = bench.trim_state(0)
    assert trim > 0 and state["trim"] == trim and memory_of(bench, 0) == (0, 0), state
    await bench.wait_trim_settled(0)
    await FallingEdge(dut.clk_i)
    assert memory_of(bench, 0) == (trim, 0), bench.trim_state(0)
    await expect_memory_at(bench, 0, 18, 0, 0)
    await expect_memory_at(bench, 0, 20, trim, 1)
    await bench.trim_command({0: TRIM_CLEAR})

    # a checked commit clears t and the memory in the same cycle
    await seed_memory(bench, 0)
    await bench.write_table(0, rows)
    answers = len(bench.answers[0])
    cleared = False
    dut.commit_i.value = 1
    for _ in range(2000):
        await FallingEdge(dut.clk_i)
        state = bench.trim_state(0)
        assert (state["trim"] == 0) == (state["memory"] == 0), f"commit: {state}"
        cleared |= state["memory"] == 0
        if len(bench.answers[0]) > answers:
            break
    dut.commit_i.value = 0
    assert bench.answers[0][-1] == "done" and cleared
    assert memory_of(bench, 0) == (0, 0)
    await expect_forgotten(bench, 0)

    # a rail acknowledge timeout clears it in the cycle in which it fires
    await seed_memory(bench, 0)
    bench.set_timeouts(60, 4000, 4000)
    bench.reg.withhold.add(0)
    await bench.trim_command({0: TRIM_LOWER})
    assert memory_of(bench, 0) == (4, 0), bench.trim_state(0)
    await wait_for(bench, lambda: int(dut.ack_timeout_o.value) & 1 or memory_of(bench, 0) != (4, 0), 200,
                   "no acknowledge timeout")
    assert int(dut.ack_timeout_o.value) & 1 and memory_of(bench, 0) == (0, 0), bench.trim_state(0)

    async def clear_ack():
        bench.reg.withhold.clear()
        dut.error_clear_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.error_clear_i.value = 0
        bench.set_timeouts(4000, 4000, 4000)

    await expect_forgotten_blocked(bench, 0, clear_ack)

    # a ready timeout
    await seed_memory(bench, 0)
    bench.set_timeouts(4000, 50, 4000)
    bench.reg.stall = True
    await bench.trim_command({0: TRIM_LOWER})
    assert memory_of(bench, 0) == (4, 0), bench.trim_state(0)
    await wait_for(bench, lambda: int(dut.ready_timeout_o.value) & 1 or memory_of(bench, 0) != (4, 0), 200,
                   "no ready timeout")
    assert int(dut.ready_timeout_o.value) & 1 and memory_of(bench, 0) == (0, 0), bench.trim_state(0)

    async def clear_ready():
        bench.reg.stall = False
        for _ in range(100):
            await FallingEdge(dut.clk_i)
        dut.error_clear_i.value = 1 << N
        await FallingEdge(dut.clk_i)
        dut.error_clear_i.value = 0
        bench.set_timeouts(4000, 4000, 4000)

    await expect_forgotten_blocked(bench, 0, clear_ready)

    # a divider timeout on a move to entry 19, which shows its own empty memory
    await seed_memory(bench, 0)
    bench.set_timeouts(4000, 4000, 40)
    bench.clk.withhold.add(0)
    grants = [0] * N
    grants[0] = rows[19].nominal
    await bench.grant(grants)
    await wait_for(bench, lambda: (int(dut.div_timeout_o.value) & 1), 200, "no divider timeout")
    state = bench.trim_state(0)
    assert state["trim"] == 0 and memory_of(bench, 0) == (0, 0), state
    bench.clk.withhold.clear()
    dut.error_clear_i.value = 1 << (2 * N)
    await FallingEdge(dut.clk_i)
    dut.error_clear_i.value = 0
    bench.set_timeouts(4000, 4000, 4000)
    await expect_forgotten(bench, 0)

    # A reset, with trimming left enabled. The point is not known until the
    # first transition, so no memory can be written before it.
    await seed_memory(bench, 0)
    await bench.reset()
    assert memory_of(bench, 0) == (0, 0) and not bench.oppoint(0)["known"]
    await bench.bring_up_rows({0: rows})
    await bench.go_to({0: 20})
    await bench.wait_trim_settled(0)
    assert bench.trim_state(0)["trim"] == 0
    await expect_memory_at(bench, 0, 18, 0, 0)
    await expect_memory_at(bench, 0, 20, 0, 0)
    # six forgets of a nonzero memory, and the commit check seen by its clear
    assert bench.memory_seen["forgets"] >= 6 and bench.memory_seen["commits"] >= 1, bench.memory_seen


@cocotb.test()
async def memory_raise_while_deeper(dut):
    """TrimRaise while deeper writes the lower t and ends the climb."""
    bench = await trimmed_bench(dut, 54, [0], trim=0)
    await seed_memory(bench, 0)
    await expect_memory_at(bench, 0, 18, 2, 1)
    assert bench.trim_state(0)["trim"] == 0

    # a TrimRaise at t = 0 does not lower t, so the memory stays
    await bench.trim_command({0: TRIM_RAISE})
    assert bench.trim_state(0)["trim"] == 0 and memory_of(bench, 0) == (2, 1), bench.trim_state(0)

    # one memory step, then TrimRaise in a settled cycle
    await bench.wait_trim_settled(0)
    await bench.trim_command({0: TRIM_LOWER})
    assert bench.trim_state(0)["trim"] == 1 and memory_of(bench, 0) == (2, 1), bench.trim_state(0)
    await bench.wait_trim_settled(0)
    bench.check_trimmed(0, 18, 1)
    await bench.trim_command({0: TRIM_RAISE})
    assert bench.trim_state(0)["trim"] == 0 and memory_of(bench, 0) == (0, 0), bench.trim_state(0)
    await bench.wait_trim_settled(0)
    bench.check_trimmed(0, 18, 0)
    assert await memory_steps(bench, 0) == []

    # entry 20 keeps its 3
    await expect_memory_at(bench, 0, 20, 3, 1)


@cocotb.test()
async def memory_write_forget_same_cycle(dut):
    """A TrimBackoff in a settled cycle that would write a nonzero t leaves every value at 0."""
    bench = await trimmed_bench(dut, 55, [0], trim=0, backoff=1)
    rows = LINEAR_ROWS
    await seed_memory(bench, 0)
    await bench.wait_trim_settled(0)
    state = bench.trim_state(0)
    assert state["settled"] and memory_of(bench, 0) == (3, 0), state
    await bench.trim_command({0: TRIM_BACKOFF})
    trim = trim_after_backoff(3, rows[20].vid, rows[20].vid - 3, 1)
    state = bench.trim_state(0)
    assert trim == 2 and state["trim"] == trim and memory_of(bench, 0) == (0, 0), state
    await bench.wait_trim_settled(0)
    await FallingEdge(dut.clk_i)
    assert memory_of(bench, 0) == (trim, 0), bench.trim_state(0)
    await expect_memory_at(bench, 0, 18, 0, 0)

    # the same while deeper, where t does not move
    assert bench.trim_state(0)["trim"] == 0
    await bench.go_to({0: 20})
    await bench.wait_trim_settled(0)
    await bench.trim_to(0, 2)
    await expect_memory_at(bench, 0, 18, 0, 0)
    await bench.trim_to(0, 1)
    await expect_memory_at(bench, 0, 20, 2, 1)
    await bench.trim_command({0: TRIM_BACKOFF})
    assert bench.trim_state(0)["trim"] == 0 and memory_of(bench, 0) == (0, 0), bench.trim_state(0)


@cocotb.test()
async def memory_within_limit(dut):
    """The memory stops at L, and a new L comes only with the memory cleared."""
    bench = await trimmed_bench(dut, 56, [0], trim=4, limit=4)
    await FallingEdge(dut.clk_i)
    assert memory_of(bench, 0) == (4, 0)
    await bench.trim_command({0: TRIM_LOWER})
    for _ in range(30):
        await FallingEdge(dut.clk_i)
        assert bench.trim_state(0)["trim"] == 4 and memory_of(bench, 0) == (4, 0), bench.trim_state(0)

    await expect_memory_at(bench, 0, 18, 0, 0)
    await expect_memory_at(bench, 0, 20, 4, 1)
    assert await memory_steps(bench, 0) == [0, 1, 2, 3]
    bench.check_trimmed(0, 20, 4)
    assert memory_of(bench, 0) == (4, 0)

    # L falls to 2 while trimming is disabled and the rail is back at the table VID
    bench.set_trim(0, 0)
    await FallingEdge(dut.clk_i)
    assert memory_of(bench, 0) == (0, 0)
    await wait_for(bench, lambda: bench.trim_state(0)["untrimmed"] and not bench.status(0)["busy"], 400,
                   "rail not back at the table VID")
    bench.set_trim(0, 0, limit=2)
    await FallingEdge(dut.clk_i)
    bench.set_trim(0, 1)
    await bench.trim_to(0, 2)
    await bench.trim_command({0: TRIM_LOWER})
    for _ in range(30):
        await FallingEdge(dut.clk_i)
        assert bench.trim_state(0)["trim"] == 2 and memory_of(bench, 0) == (2, 0), bench.trim_state(0)
    await expect_memory_at(bench, 0, 18, 0, 0)
    await expect_memory_at(bench, 0, 20, 2, 1)


@cocotb.test()
async def memory_random(dut):
    """Random moves between a few entries, window commands and memory steps, against the memory model."""
    bench = await new_bench(dut, 57)
    rng = bench.rng
    domains = [0, 1, 2, 3]
    tables = {d: random_table(rng, 40, 150) for d in domains}
    await bench.bring_up_rows(tables)
    await bench.go_to({d: 31 for d in domains})
    choices = {d: rng.sample(range(8, 32), rng.choice([2, 3])) for d in domains}
    for d in domains:
        bench.set_trim(d, 1, rng.randint(2, 12), rng.randint(1, 4))
    steps = climbs = 0
    for cycle in range(16000):
        if cycle % 300 == 299:
            await bench.grant([tables[d][rng.choice(choices[d])].nominal if d in domains else 0 for d in range(N)])
            continue
        if cycle % 3000 == 2999:
            d = rng.choice(domains)
            bench.set_trim(d, 0)
            await FallingEdge(dut.clk_i)
            bench.set_trim(d, 1)
            continue
        dut.droop_busy_i.value = sum(1 << d for d in domains if rng.random() < 0.03)
        commands = {}
        for d in domains:
            state = bench.trim_state(d)
            if state["settled"] and state["deeper"] and state["trim"] < bench.trim_limit[d] and rng.random() < 0.7:
                commands[d] = TRIM_LOWER
                steps += 1
            elif rng.random() < 0.02:
                commands[d] = rng.choice([TRIM_LOWER] * 3 + [TRIM_RAISE])
            elif rng.random() < 0.001:
                commands[d] = rng.choice([TRIM_BACKOFF, TRIM_CLEAR])
        before = {d: bench.trim_state(d) for d in domains}
        if commands:
            await bench.trim_command(commands)
        else:
            await FallingEdge(dut.clk_i)
        for d in domains:
            state = bench.trim_state(d)
            climbs += int(before[d]["deeper"] and not state["deeper"] and state["trim"] == state["memory"] > 0)
    dut.droop_busy_i.value = 0
    seen = bench.memory_seen
    dut._log.info("memory steps %d, climbs to the memory %d, monitor %s", steps, climbs, seen)
    assert steps >= 150 and climbs >= 50, (steps, climbs)
    assert seen["deeper"] >= 4000 and seen["forgets"] >= 25, seen

    for d in domains:
        bench.set_trim(d, 0)
    await bench.settle(domains)
    for d in domains:
        state = bench.trim_state(d)
        assert state["trim"] == 0 and memory_of(bench, d) == (0, 0) and state["untrimmed"], (d, state)


# ---- LDO hold and bypass ---------------------------------------------------------


# four entries share each divider, so a move within a group changes the VID alone
HOLD_ROWS = [make_row(60 + 2 * e, 10 + 5 * (e // 4), 0x100 * (e + 1)) for e in range(ENTRIES)]


async def cycles(bench, count):
    for _ in range(count):
        await FallingEdge(bench.dut.clk_i)


def divider_requests_above(bench, d, since, value):
    return [request for request in bench.clk.requests[d][since:] if request[1] > value]


@cocotb.test()
async def ldo_raise_waits_bypass(dut):
    """A divider raise waits while ldo_bypass_i is low and is requested in the
    cycle after it rises. Divider decreases do not wait."""
    bench = await new_bench(dut, 40)
    d = 3
    await bench.bring_up_rows({d: LINEAR_ROWS})
    await bench.go_to({d: 4})
    bench.check_point(d, 4)
    await cycles(bench, 2)
    assert not bench.ldo_hold(d), "hold high on an idle domain"

    # the rail rises at once, the divider waits
    bench.set_bypass(d, 0)
    since = len(bench.clk.requests[d])
    grants = [0] * N
    grants[d] = LINEAR_ROWS[20].nominal
    await bench.grant(grants)
    for _ in range(400):
        await FallingEdge(dut.clk_i)
        assert bench.clk.div[d] == LINEAR_ROWS[4].divider, "divider raised with bypass low"
    assert not divider_requests_above(bench, d, since, LINEAR_ROWS[4].divider)
    assert bench.reg.vid[d] == LINEAR_ROWS[20].vid, f"rail {bench.reg.vid[d]} has not risen first"
    assert bench.ldo_hold(d) and bench.status(d)["busy"]

    # released in this cycle, the request follows in the next
    bench.set_bypass(d, 1)
    await FallingEdge(dut.clk_i)
    assert (int(dut.div_req_o.value) >> d) & 1, "no divider request in the cycle after the release"
    assert field(int(dut.div_value_o.value), d, 8) == LINEAR_ROWS[20].divider
    await bench.settle([d])
    bench.check_point(d, 20)
    await cycles(bench, 2)
    assert not bench.ldo_hold(d)

    # a move to a slower entry runs with bypass low
    bench.set_bypass(d, 0)
    await bench.go_to({d: 7})
    bench.check_point(d, 7)

    # a short release in the middle of a wait is enough for the request
    grants[d] = LINEAR_ROWS[9].nominal
    await bench.grant(grants)
    await cycles(bench, 200)
    assert bench.clk.div[d] == LINEAR_ROWS[7].divider
    bench.set_bypass(d, 1)
    await FallingEdge(dut.clk_i)
    bench.set_bypass(d, 0)
    await bench.settle([d])
    bench.check_point(d, 9)
    bench.set_bypass(d, 1)
    assert bench.ldo_seen["raises"] >= 3 and bench.ldo_seen["bypass_waits"] >= 600, bench.ldo_seen


@cocotb.test()
async def ldo_hold_causes(dut):
    """ldo_hold_o against the model with each cause alone: point unknown, commit
    pending, each timeout bit, a divider raise wanted and the goal above the
    applied entry."""
    bench = await new_bench(dut, 41)
    d = 2
    await bench.bring_up_rows({d: HOLD_ROWS})
    await bench.go_to({d: 4})
    bench.check_point(d, 4)
    assert bench.ldo_sole["unknown"] > 0, bench.ldo_sole
    await cycles(bench, 2)
    assert not bench.ldo_hold(d)
    grants = [0] * N

    # goal above applied, the divider unchanged
    start = dict(bench.ldo_sole)
    await bench.go_to({d: 7})
    bench.check_point(d, 7)
    assert bench.ldo_sole["goal"] > start["goal"], bench.ldo_sole

    # commit pending on an idle domain
    await bench.write_table(d, HOLD_ROWS)
    await bench.commit(1 << d)
    assert bench.ldo_sole["commit"] > start["commit"], bench.ldo_sole

    # A checked commit that needs a higher VID at entry 7 waits for its flip
    # while the regulator ramps slowly
    higher = list(HOLD_ROWS)
    higher[7] = make_row(HOLD_ROWS[7].vid + 6, HOLD_ROWS[7].divider, HOLD_ROWS[7].nominal)
    for e in range(8, ENTRIES):
        higher[e] = make_row(max(higher[e].vid, higher[7].vid), higher[e].divider, higher[e].nominal)
    assert check_table(higher)
    await bench.write_table(d, higher)
    bench.reg.extra_delay[d] = 150
    dut.commit_i.value = 1 << d
    waited = 0
    for _ in range(400):
        await FallingEdge(dut.clk_i)
        if bench.answers[d] and bench.answers[d][-1] == "done" and bench.tables[d] is higher:
            break
        if bench.status(d)["vid_high"] > HOLD_ROWS[7].vid:
            waited += 1
            assert bench.ldo_hold(d), "hold low while a checked commit waits for its flip"
    dut.commit_i.value = 0
    bench.reg.extra_delay.clear()
    assert waited >= 100, f"the checked commit waited {waited} cycles"
    await bench.settle([d])
    bench.check_point(d, 7)
    await bench.write_table(d, HOLD_ROWS)
    assert (await bench.commit(1 << d))[d] == "done"
    await bench.settle([d])
    bench.check_point(d, 7)

    # A new table gives entry 7 a faster divider. After the flip the raise is
    # wanted at the applied entry and waits for the bypass.
    faster = [make_row(row.vid, min(255, row.divider + 3), row.nominal) for row in HOLD_ROWS]
    await bench.write_table(d, faster)
    bench.set_bypass(d, 0)
    answers = await bench.commit(1 << d)
    assert answers[d] == "done"
    await cycles(bench, 100)
    status = bench.status(d)
    assert status["applied"] == status["target"] == 7 and bench.ldo_hold(d), status
    assert bench.clk.div[d] == HOLD_ROWS[7].divider
    assert bench.ldo_sole["raise"] >= 90, bench.ldo_sole
    bench.set_bypass(d, 1)
    await bench.settle([d])
    bench.check_point(d, 7)

    # each timeout bit alone, on a move to a slower entry
    bench.set_timeouts(60, 60, 60)
    for cause, entry in (("div", 3), ("ack", 1), ("ready", 0)):
        before = bench.ldo_sole[cause]
        if cause == "ack":
            bench.reg.withhold.add(d)
        elif cause == "ready":
            bench.reg.stall = True
        else:
            bench.clk.withhold.add(d)
        grants[d] = bench.tables[d][entry].nominal
        await bench.grant(grants)
        await cycles(bench, 200)
        bits = {"ack": int(dut.ack_timeout_o.value), "ready": int(dut.ready_timeout_o.value),
                "div": int(dut.div_timeout_o.value)}
        assert (bits[cause] >> d) & 1, f"{cause} timeout not set: {bits}"
        assert bench.ldo_hold(d)
        assert bench.ldo_sole[cause] > before, (cause, bench.ldo_sole)
        bench.reg.withhold.clear()
        bench.reg.stall = False
        bench.clk.withhold.clear()
        await cycles(bench, 40)
        dut.error_clear_i.value = ((1 << d) | (1 << (N + d)) | (1 << (2 * N + d)))
        await FallingEdge(dut.clk_i)
        dut.error_clear_i.value = 0
        await bench.settle([d])
        bench.check_point(d, entry)
        await cycles(bench, 2)
        assert not bench.ldo_hold(d)

    dut._log.info("hold alone per cause %s, monitor %s", bench.ldo_sole, bench.ldo_seen)
    assert all(bench.ldo_sole[cause] > 0 for cause in LDO_CAUSES), bench.ldo_sole


@cocotb.test()
async def ldo_bypass_random(dut):
    """Random grants with ldo_bypass_i of each domain low for random stretches.
    The monitor checks the hold and every divider raise, and every domain
    reaches its entry once the bypass is back."""
    bench = await new_bench(dut, 42)
    rng = bench.rng
    domains = [0, 1, 5, 8]
    await bench.bring_up(domains)
    for cycle in range(12000):
        if cycle % 250 == 0:
            await bench.grant([rng.randint(0, 0x9000) for _ in range(N)])
            continue
        for d in domains:
            if rng.random() < (0.01 if bench.ldo_bypass[d] else 0.004):
                bench.set_bypass(d, 1 - bench.ldo_bypass[d])
        await FallingEdge(dut.clk_i)
    for d in domains:
        bench.set_bypass(d, 1)
    await bench.settle(domains)
    for d in domains:
        bench.check_point(d, bench.previous[d])
    dut._log.info("hold alone per cause %s, monitor %s", bench.ldo_sole, bench.ldo_seen)
    assert bench.ldo_seen["raises"] >= 40 and bench.ldo_seen["bypass_waits"] >= 2000, bench.ldo_seen
    assert bench.ldo_sole["goal"] > 0, bench.ldo_sole
