# =============================================================================
# top_reg_tests.py : cocotb register block tests on pmc_top
# =============================================================================

from __future__ import annotations

import logging
import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

DV = Path(__file__).resolve().parents[1]
for folder in (DV / "common", DV / "model", DV / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import pmc_model as model  # noqa: E402
import regmap  # noqa: E402
from pmc_model import apb_timing  # noqa: E402
from env import TopConfig, TopEnv, as_int  # noqa: E402
from env.clock_reset import RELEASE_EDGES  # noqa: E402

FIRST_INTERVAL = regmap.PMC_PWE_INTERVAL_RESET
PWE_STATUS_N_LSB = 8
COMMIT_INT_MASK = sum(1 << model.INT[name] for name in
                      ("PST_DONE", "PST_REFUSED", "PST_FAILED", "COEF_DONE", "TBL_DONE", "TBL_REFUSED"))
ALERT_BIT = 1 << model.INT["ALERT"]
MASK32 = 0xFFFF_FFFF

LOG = logging.getLogger("cocotb.top_reg")
LOG.setLevel(logging.INFO)

# registers whose value moves at interval boundaries or with traffic
BOUNDARY_PREFIXES = (
    "INT_STATUS", "PST_", "COEF_", "TBL_", "TABLE_VALID", "EVT_", "PWE_STATUS", "PWE_POWER",
    "PWE_PACKAGE", "TSN_STATUS", "TSN_BAD_INDEX", "TSN_DOMAIN_TEMP", "LIM_STATUS", "LIM_BUDGET",
    "LIM_PL1_AVERAGE", "LIM_PL2_AVERAGE", "LIM_CURRENT_NOW", "BUD_STATUS", "BUD_FLOOR_SUM",
    "BUD_BUDGET", "BUD_GRANT", "SEQ_BAD_ACK", "SEQ_STATE", "SEQ_ERROR",
)

# unmapped words named by the specification's map: its examples of gaps, the
# words after residency reason 8 and around the predictor group, the words
# around VTR_CLEAR and the LDO groups, the end of the register space and a
# P-state word of domain 9
SPEC_HOLES = (0x03C, 0x124, 0x218, 0x50C, 0x7C8, 0x7FC, 0xBA8, 0xBBC, 0xBE0, 0xD04, 0xD3C, 0xFA4, 0xFBC,
              0xFE0, 0xFFC, 0x4900)

OUTPUTS_LOW_IN_RESET = (
    "tlm_tready_o", "ths_tready_o", "pready_o", "vr_req_valid_o", "div_req_o",
    "interval_strobe_o", "irq_o", "skip_ratio_o", "throttle_o", "crit_trip_o",
)


# =============================================================================
# Checking helpers
# =============================================================================


class Checker:
    """Compares APB results with the register model and collects every mismatch."""

    def __init__(self, env: TopEnv, registers: model.RegisterModel) -> None:
        self.env = env
        self.registers = registers
        self.failures: list[str] = []
        self.unpredicted: set[str] = set()

    def fail(self, text: str) -> None:
        self.failures.append(f"cycle {self.env.cycle}: {text}")
        LOG.error(text)

    @staticmethod
    def offset_of(target) -> int:
        return target if isinstance(target, int) else model.BY_NAME[target].offset

    @staticmethod
    def label(offset: int) -> str:
        reg = model.BY_OFFSET.get(offset & ~0x3)
        return reg.name if reg else f"0x{offset:04X}"

    async def read(self, target, mask: int = MASK32, expect=None):
        offset = self.offset_of(target)
        predicted = self.registers.read(offset)
        seen = await self.env.apb.read(offset)
        name = self.label(offset)
        if seen.error != predicted.error:
            self.fail(f"read {name}: PSLVERR {int(seen.error)}, expected {int(predicted.error)}")
        self.check_waits(f"read {name}", seen, offset, False, predicted.error)
        expected = predicted.data if expect is None else expect
        if expected is None:
            self.unpredicted.add(name)
        elif seen.rdata == -1 or (seen.rdata & mask) != (expected & mask):
            self.fail(f"read {name}: 0x{seen.rdata & MASK32:08X}, expected 0x{expected & mask:08X} (mask 0x{mask:08X})")
        return seen

    async def write(self, target, data: int, strobe: int = 0xF, why: str = ""):
        offset = self.offset_of(target)
        reason = why or self.registers.write_error(offset, strobe, data) or ""
        predicted = self.registers.write(offset, data, strobe)
        seen = await self.env.apb.write(offset, data, strobe)
        if seen.error != predicted.error:
            self.fail(f"write {self.label(offset)} = 0x{data & MASK32:08X} strobe {strobe:X}: "
                      f"PSLVERR {int(seen.error)}, expected {int(predicted.error)} {reason}")
        self.check_waits(f"write {self.label(offset)}", seen, offset, True, predicted.error)
        return seen

    def check_waits(self, text: str, seen, offset: int, write: bool, error: bool) -> None:
        """Wait states of a completed transfer against the rules for the predicted outcome."""
        expected = apb_timing.wait_states(offset, write, error, seen.leftover)
        if not expected.allows(seen.waits):
            self.fail(f"{text}: {seen.waits} wait states, expected {expected}")

    async def write_expect(self, target, data: int, error: bool, strobe: int = 0xF):
        """Write whose error outcome the test states, then apply it to the model."""
        offset = self.offset_of(target)
        reason = self.registers.write_error(offset, strobe, data)
        if (reason is not None) != error:
            raise AssertionError(f"test expects error={error} for {self.label(offset)} but the model says {reason}")
        return await self.write(offset, data, strobe, why=reason or "")

    def finish(self) -> None:
        self.env.finish()
        if self.unpredicted:
            LOG.info("not compared (no reset value in the specification): %d words", len(self.unpredicted))
        assert not self.failures, f"{len(self.failures)} mismatches:\n" + "\n".join(self.failures[:60])


async def bring_up(dut, config: TopConfig | None = None) -> tuple[TopEnv, Checker, int]:
    env = TopEnv(dut, config)
    registers = model.RegisterModel()
    cycle0 = await env.start()
    return env, Checker(env, registers), cycle0


async def wait_strobe(env: TopEnv, limit: int) -> int:
    """Cycle of the next interval strobe."""
    for _ in range(limit):
        await FallingEdge(env.dut.clk_i)
        if as_int(env.dut.interval_strobe_o) == 1:
            return env.cycle
    raise AssertionError(f"no interval strobe within {limit} cycles")


async def set_interval(env: TopEnv, check: Checker, length: int) -> None:
    """Program N and wait until PWE_STATUS shows it in force after a boundary."""
    await check.write("PWE_INTERVAL", length)
    start = env.cycle
    while env.cycle - start < 4 * FIRST_INTERVAL:
        seen = await env.apb.read(regmap.PMC_PWE_STATUS)
        if not seen.error and (seen.rdata >> PWE_STATUS_N_LSB) & 0x1FFFF == length:
            return
    raise AssertionError(f"PWE_STATUS never showed N = {length} in force")


def random_value(generator: random.Random, reg: model.Register) -> int:
    if reg.clamp is not None:
        return generator.randint(reg.clamp[0], reg.clamp[1])
    return generator.getrandbits(32)


def sample_tables(generator: random.Random, per_table: int = 6) -> list[model.Register]:
    chosen = []
    for table in ("leak", "monitor", "sensor", "coef", "pstate"):
        words = [reg for reg in model.REGISTERS if reg.table == table]
        chosen += [words[0], words[-1]] + generator.sample(words[1:-1], per_table)
    return chosen


def holes(generator: random.Random, count: int) -> list[int]:
    """Unmapped word addresses: the first word after every mapped run, plus a random sample."""
    mapped = sorted(model.BY_OFFSET)
    edges = {offset + 4 for offset in mapped if offset + 4 not in model.BY_OFFSET and offset + 4 <= 0xFFFC}
    edges |= {offset - 4 for offset in mapped if offset - 4 not in model.BY_OFFSET and offset >= 4}
    spare = [a for a in range(0, 0x10000, 4) if a not in model.BY_OFFSET]
    return sorted(edges | set(generator.sample(spare, count)))


# =============================================================================
# Reset values
# =============================================================================


@cocotb.test()
async def reset_values(dut):
    env, check, cycle0 = await bring_up(dut)
    ordered = [reg for reg in model.REGISTERS if reg.table is None and reg.name.startswith(BOUNDARY_PREFIXES)]
    ordered += [reg for reg in model.REGISTERS if reg.table is None and reg not in ordered]
    tables = [reg for reg in model.REGISTERS if reg.table in ("monitor", "sensor")]

    # boundary-sensitive registers before the first boundary
    boundary_count = sum(1 for reg in ordered if reg.name.startswith(BOUNDARY_PREFIXES))
    for index, reg in enumerate(ordered):
        await check.read(reg.offset)
        if index == boundary_count - 1 and env.cycle >= cycle0 + FIRST_INTERVAL - 1:
            check.fail("test too slow: boundary-sensitive registers not read before the first boundary")

    for reg in tables:
        await check.read(reg.offset)
    check.finish()


# =============================================================================
# Register classes
# =============================================================================


@cocotb.test()
async def read_write_classes(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(11)
    await set_interval(env, check, 65536)

    # RW: random, all ones, zero
    for reg in model.REGISTERS:
        if reg.table is not None or reg.access != model.RW or reg.name == "CTRL":
            continue
        for value in (random_value(generator, reg), MASK32, 0, random_value(generator, reg)):
            await check.write(reg.offset, value)
            await check.read(reg.offset)

    # clamps of N, T and H
    for name, values in (("PWE_INTERVAL", (0, 1, 255, 256, 65536, 65537, 0x1FFFF)),
                         ("PWE_TICK", (0, 1, 256, 257, 0x1FF)),
                         ("PWE_THERMAL", (0, 1, 256, 257, 0x1FF))):
        for value in values:
            await check.write(name, value)
            await check.read(name)
    await check.write("PWE_INTERVAL", 65536)

    # CTRL.ENABLE is RW, LOCK stays clear here
    for value in (1, 0):
        await check.write("CTRL", value)
        await check.read("CTRL")

    # W1C and W1S with nothing set, WO
    for reg in model.REGISTERS:
        if reg.access == model.W1C:
            await check.write(reg.offset, 0)
            await check.read(reg.offset, mask=reg.mask & ~_hardware_bits(reg.name))
        elif reg.access == model.W1S:
            await check.write(reg.offset, 0)
            await check.read(reg.offset)
        elif reg.access == model.WO:
            for value in (0, 1, MASK32):
                await check.write(reg.offset, value)
                await check.read(reg.offset)

    # table words
    for reg in sample_tables(generator):
        for value in (generator.getrandbits(32), MASK32):
            await check.write(reg.offset, value)
            await check.read(reg.offset)

    # address bits [1:0] are ignored
    for low in (1, 2, 3):
        await check.read(regmap.PMC_GLB_ID + low)
        await check.write(regmap.PMC_GLB_INT_ENABLE + low, 0x15A5A + low)
        await check.read(regmap.PMC_GLB_INT_ENABLE)
    check.finish()


def _hardware_bits(name: str) -> int:
    """Status bits that units may set without the test asking, masked from compares."""
    if name == "INT_STATUS":
        return model.INT_MASK & ~COMMIT_INT_MASK & ~ALERT_BIT
    return 0


# =============================================================================
# Access errors
# =============================================================================


@cocotb.test()
async def access_errors(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(12)
    await set_interval(env, check, 65536)

    # unmapped holes, read and write
    mapped = [address for address in SPEC_HOLES if model.is_mapped(address)]
    if mapped:
        check.fail(f"the model maps words the specification leaves unmapped: {[hex(a) for a in mapped]}")
    sample = sorted(set(holes(generator, 48)) | set(SPEC_HOLES))
    for address in sample:
        seen = await check.read(address)
        if seen.rdata not in (0,):
            check.fail(f"read of hole 0x{address:04X} returned 0x{seen.rdata:08X}, expected zero with the error")
        await check.write(address, generator.getrandbits(32))

    # read-only registers refuse writes and keep their value
    for reg in model.REGISTERS:
        if reg.access != model.RO:
            continue
        before = await env.apb.read(reg.offset)
        await check.write(reg.offset, generator.getrandbits(32))
        after = await env.apb.read(reg.offset)
        if reg.name.startswith(BOUNDARY_PREFIXES) or reg.name.startswith("CPM_"):
            if after.rdata != before.rdata:
                check.fail(f"{reg.name} moved from 0x{before.rdata:08X} to 0x{after.rdata:08X} across a refused write")
        else:
            await check.read(reg.offset)

    # bad strobes on every writable class
    targets = ["INT_ENABLE", "PWE_UNCORE_DYN", "LIM_PL1", "SEQ_REQUEST[3]", "DRP_HOLD", "DDT_RESPONSE[5]",
               "DDT_TIMING[2]", "TBL_COMMIT", "CTRL", "MON_OFFSET[7]", "SENSOR_CAL[9]", "LEAK[3]", "BUD_CAP[2]"]
    for name in targets:
        for strobe in range(0xF):
            await check.write(name, generator.getrandbits(32), strobe)
            await check.read(name)
    for strobe in (0x0, 0x1, 0x7):
        await check.write("INT_STATUS", MASK32, strobe)
        await check.write("SNAPSHOT", 1, strobe)
        await check.write("DDT_CLEAR", 0xFF, strobe)

    # the hole writes left every register alone
    for reg in model.REGISTERS:
        if reg.table is None and reg.access == model.RW:
            await check.read(reg.offset)
    check.finish()


# =============================================================================
# Lock
# =============================================================================


@cocotb.test()
async def lock_refuses_configuration(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(13)
    await set_interval(env, check, 65536)

    await check.write("CTRL", 1)
    await check.write("CTRL", regmap.PMC_CTRL_LOCK)
    await check.read("CTRL")

    # every locked register and a sample of every table refuses
    table_sample = sample_tables(random.Random(3), 4)
    for reg in model.REGISTERS:
        if not reg.lock or (reg.table is not None and reg not in table_sample):
            continue
        value = generator.getrandbits(32)
        await check.write_expect(reg.offset, value, error=True)
        await check.read(reg.offset)

    # CTRL can change neither bit
    for value in (0, 1, 3):
        await check.write_expect("CTRL", value, error=True)
        await check.read("CTRL")

    # every register without the lock mark stays writable
    for reg in model.REGISTERS:
        if reg.lock or reg.access == model.RO:
            continue
        value = generator.getrandbits(32) & reg.mask
        if reg.access == model.W1C:
            value = MASK32
        elif reg.access == model.WO:
            value = 1
        await check.write_expect(reg.offset, value, error=False)
        if reg.access in (model.RW, model.W1C):
            await check.read(reg.offset, mask=reg.mask & ~_hardware_bits(reg.name))

    # a reset clears the lock
    await env.clock_reset.reset()
    check.registers.reset()
    await check.read("CTRL")
    await check.write_expect("LIM_PL1", 0x1234, error=False)
    await check.read("LIM_PL1")
    check.finish()


# =============================================================================
# Commits
# =============================================================================


async def poll_until(env: TopEnv, check: Checker, name: str, mask: int, value: int, limit: int) -> int:
    """Read a register until (read & mask) == value; return the cycle whose value that read returned."""
    start = env.cycle
    while env.cycle - start < limit:
        seen = await env.apb.read(model.BY_NAME[name].offset)
        if not seen.error and (seen.rdata & mask) == value:
            return seen.sample
    raise AssertionError(f"{name} & 0x{mask:X} never read 0x{value:X} within {limit} cycles")


async def check_commit_state(check: Checker) -> None:
    for name in ("PST_COMMIT", "PST_DONE", "PST_REFUSED", "PST_FAILED", "COEF_COMMIT", "COEF_DONE",
                 "TBL_COMMIT", "TBL_DONE", "TBL_REFUSED", "TABLE_VALID"):
        await check.read(name)
    await check.read("INT_STATUS", mask=COMMIT_INT_MASK)


def pstate_rows(base_vid: int, base_divider: int) -> list[tuple[int, int]]:
    return [(min(base_vid + entry * 2, 150), base_divider + entry * 4) for entry in range(regmap.NUM_PSTATES)]


async def write_pstate_table(check: Checker, domain: int, rows: list[tuple[int, int]]) -> None:
    for entry, (vid, divider) in enumerate(rows):
        power = 0x0200 + entry * 0x40
        await check.write(regmap.PMC_PSTATE_W0(domain, entry), (power << 16) | (divider << 8) | vid)
        await check.write(regmap.PMC_PSTATE_W1(domain, entry), (0x4000 << 16) | 0x4000)


@cocotb.test()
async def commit_flows(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(14)
    length = 2048
    await set_interval(env, check, length)
    await check.write("INT_ENABLE", COMMIT_INT_MASK)
    irq = env.trace("irq_o")

    # leakage table: pending shadow refuses writes, done at a boundary
    for point in range(regmap.NUM_LEAK_POINTS):
        await check.write(f"LEAK[{point}]", generator.getrandbits(16))
    await wait_strobe(env, length + 10)
    await check.write("TBL_COMMIT", regmap.PMC_TBL_LEAK)
    await check.read("TBL_COMMIT")
    await check.write_expect("LEAK[5]", 0xBEEF, error=True)
    await check.read("LEAK[5]")
    await check.write_expect("BUD_CAP[0]", 0x0100, error=False)
    strobe = await wait_strobe(env, length + 10)
    done = await poll_until(env, check, "TBL_COMMIT", regmap.PMC_TBL_LEAK, 0, 400)
    if done <= strobe:
        check.fail(f"leakage commit answered in cycle {done}, before the boundary in cycle {strobe}")
    check.registers.answer("TBL", 0, "done")
    await check_commit_state(check)
    await check.write_expect("LEAK[5]", 0x1234, error=False)
    await check.read("LEAK[5]")

    # budget table with a floor above its cap is refused, then done once fixed
    for domain in range(regmap.NUM_DOMAINS):
        await check.write(f"BUD_WEIGHT[{domain}]", 0x1C71)
        await check.write(f"BUD_CAP[{domain}]", 0x1000)
        await check.write(f"BUD_FLOOR[{domain}]", 0x0200)
    await check.write("BUD_FLOOR[6]", 0x1001)
    assert check.registers.budget_outcome() == "refused"
    await check.write("TBL_COMMIT", regmap.PMC_TBL_BUDGET)
    await check.write_expect("BUD_FLOOR[6]", 0x0100, error=True)
    await poll_until(env, check, "TBL_COMMIT", regmap.PMC_TBL_BUDGET, 0, 2 * length + 400)
    check.registers.answer("TBL", 1, "refused")
    await check_commit_state(check)
    await check_budget_table(env, check)

    await check.write("BUD_FLOOR[6]", 0x1000)
    assert check.registers.budget_outcome() == "done"
    await check.write("TBL_COMMIT", regmap.PMC_TBL_BUDGET)
    await poll_until(env, check, "TBL_COMMIT", regmap.PMC_TBL_BUDGET, 0, 2 * length + 400)
    check.registers.answer("TBL", 1, "done")
    await check_commit_state(check)
    await check_budget_table(env, check)

    # coefficients of cluster 2, other clusters stay writable
    cluster = 2
    for core in range(cluster * 8, cluster * 8 + 8):
        for event in range(regmap.NUM_EVENTS):
            await check.write(regmap.PMC_COEF(core, event), generator.getrandbits(16))
    await wait_strobe(env, length + 10)
    await check.write("COEF_COMMIT", 1 << cluster)
    await check.write_expect(regmap.PMC_COEF(cluster * 8 + 3, 5), 0x55, error=True)
    await check.write_expect(regmap.PMC_COEF((cluster + 1) * 8, 0), 0x55, error=False)
    strobe = await wait_strobe(env, length + 10)
    done = await poll_until(env, check, "COEF_COMMIT", 1 << cluster, 0, 400)
    if done <= strobe:
        check.fail(f"coefficient commit answered in cycle {done}, before the boundary in cycle {strobe}")
    check.registers.answer("COEF", cluster, "done")
    await check_commit_state(check)

    # P-state tables with ENABLE low: the point is unknown, so a checked commit flips at once
    await write_pstate_table(check, 4, pstate_rows(20, 8))
    await check.write("PST_COMMIT", 1 << 4)
    await poll_until(env, check, "PST_COMMIT", 1 << 4, 0, 2000)
    check.registers.answer("PST", 4, "done")
    await check_commit_state(check)

    refused_tables = {
        5: [(40, 8)] + pstate_rows(20, 8)[1:],                       # VID falls after entry 0
        6: pstate_rows(20, 8)[:31] + [(151, 200)],                    # VID above 150
        7: [(20, 0)] + pstate_rows(20, 8)[1:],                       # divider 0
    }
    for domain, rows in refused_tables.items():
        await write_pstate_table(check, domain, rows)
        await check.write("PST_COMMIT", 1 << domain)
        await poll_until(env, check, "PST_COMMIT", 1 << domain, 0, 2000)
        check.registers.answer("PST", domain, "refused")
        await check_commit_state(check)

    if env.regulator.acks or env.clock_generator.requests or any(r.requests for r in env.regulator.rails):
        check.fail("a regulator or divider request was raised while ENABLE was low")

    # irq follows the enabled commit bits, then W1C clears every answer
    await env.cycles(2)
    if irq.values.get(env.cycle - 1) != 1:
        check.fail("irq_o low with enabled commit status bits set")
    for name in ("PST_DONE", "PST_REFUSED", "COEF_DONE", "TBL_DONE", "TBL_REFUSED"):
        await check.write(name, MASK32)
    cleared = (await check.write("INT_STATUS", COMMIT_INT_MASK)).cycle
    await check_commit_state(check)
    await env.cycles(4)
    if irq.values.get(cleared + 2) != 0:
        check.fail(f"irq_o still high two cycles after the last status clear in cycle {cleared}")

    # shadows read back what was written, committed or refused
    for domain in (4, 5):
        for entry in (0, 1, 31):
            await check.read(regmap.PMC_PSTATE_W0(domain, entry))
            await check.read(regmap.PMC_PSTATE_W1(domain, entry))

    # only reset clears TABLE_VALID
    await check.write("TBL_DONE", MASK32)
    await check_commit_state(check)
    await env.clock_reset.reset()
    check.registers.reset()
    await check_commit_state(check)
    check.finish()


async def check_budget_table(env: TopEnv, check: Checker) -> None:
    """Shadow words read back as written, and BUD_FLOOR_SUM shows the committed floors."""
    for domain in range(regmap.NUM_DOMAINS):
        for name in ("BUD_WEIGHT", "BUD_CAP", "BUD_FLOOR"):
            await check.read(f"{name}[{domain}]")
    await env.cycles(8)
    await check.read("BUD_FLOOR_SUM", expect=check.registers.committed_floor_sum())


@cocotb.test()
async def pstate_commit_with_models(dut):
    env, check, _ = await bring_up(dut)
    domain = 0
    await set_interval(env, check, 1024)
    await check.write("SEQ_ACK_TIMEOUT", 400)
    await check.write("SEQ_DIV_TIMEOUT", 400)
    await check.write("SEQ_READY_TIMEOUT", 400)

    # first commit with ENABLE low, then enable and let the domain find its point
    await write_pstate_table(check, domain, pstate_rows(30, 8))
    await check.write("PST_COMMIT", 1 << domain)
    await poll_until(env, check, "PST_COMMIT", 1 << domain, 0, 2000)
    check.registers.answer("PST", domain, "done")
    await check_commit_state(check)
    await check.write("SEQ_REQUEST[0]", 31)
    await check.write("CTRL", regmap.PMC_CTRL_ENABLE)

    # Assumption: with no valid budget table the domain still settles at some entry and its point becomes known
    await poll_until(env, check, "SEQ_STATE[0]", regmap.PMC_SEQ_STATE_KNOWN | regmap.PMC_SEQ_STATE_BUSY,
                     regmap.PMC_SEQ_STATE_KNOWN, 20_000)

    # a table raising entry 0's VID needs the rail first; a withheld acknowledge fails the commit
    env.regulator.withhold_ack.add(domain)
    await write_pstate_table(check, domain, pstate_rows(50, 8))
    await check.write("PST_COMMIT", 1 << domain)
    await env.cycles(20)
    await check.read("PST_COMMIT")
    await check.write_expect(regmap.PMC_PSTATE_W0(domain, 3), 0x12345678, error=True)
    await poll_until(env, check, "PST_COMMIT", 1 << domain, 0, 5000)
    check.registers.answer("PST", domain, "failed")
    await check_commit_state(check)
    seen = await env.apb.read(regmap.PMC_SEQ_ERROR)
    if not seen.rdata & (1 << (regmap.PMC_SEQ_ERR_ACK_LSB + domain)):
        check.fail(f"SEQ_ERROR 0x{seen.rdata:08X} lacks the acknowledge timeout of domain {domain}")
    status = await env.apb.read(regmap.PMC_GLB_INT_STATUS)
    if not status.rdata & (1 << model.INT["VR_TIMEOUT"]):
        check.fail("INT_STATUS.VR_TIMEOUT not set by the acknowledge timeout")

    # the same commit succeeds once the regulator answers and the error is cleared
    env.regulator.withhold_ack.discard(domain)
    await check.write("SEQ_ERROR", MASK32)
    await check.write("PST_FAILED", MASK32)
    await check.write("PST_COMMIT", 1 << domain)
    await poll_until(env, check, "PST_COMMIT", 1 << domain, 0, 5000)
    check.registers.answer("PST", domain, "done")
    await check_commit_state(check)
    check.finish()


# =============================================================================
# Hardware set against W1C, and irq timing
# =============================================================================


async def alert_rise(env: TopEnv, cycle: int) -> None:
    """Raise vr_alert_i inside the given cycle so the first sync flop takes it at its end."""
    await env.clock_reset.to_cycle(cycle)
    await Timer(1000, unit="ps")
    env.dut.vr_alert_i.value = 1


async def alert_drop(env: TopEnv) -> None:
    await RisingEdge(env.dut.clk_i)
    await Timer(1000, unit="ps")
    env.dut.vr_alert_i.value = 0
    await env.cycles(6)


async def w1c_completing_in(env: TopEnv, cycle: int, address: int, data: int):
    """Queue a write so that its access phase, with no wait state, is the given cycle."""
    await env.clock_reset.to_cycle(cycle - 2)
    await FallingEdge(env.dut.clk_i)
    env.apb.completions.clear()
    env.apb.write_nowait(address, data)
    while not env.apb.completions:
        await FallingEdge(env.dut.clk_i)
    return env.apb.completions.popleft()


async def sensor_record(env: TopEnv, cycle: int, sensor: int = 200) -> None:
    """Drive one thermal record by hand so that it is accepted in the given cycle."""
    dut = env.dut
    await env.clock_reset.to_cycle(cycle)
    dut.ths_tdata_i.value = (sensor << 16) | 0x123
    dut.ths_tvalid_i.value = 1
    await FallingEdge(dut.clk_i)
    accepted = as_int(dut.ths_tready_o) == 1
    await RisingEdge(dut.clk_i)
    dut.ths_tvalid_i.value = 0
    if not accepted:
        raise AssertionError(f"thermal record not accepted in cycle {cycle}: ths_tready_o low")


class AlertEvent:
    """INT_STATUS.ALERT from a rising edge of vr_alert_i."""

    bit = ALERT_BIT

    def __init__(self, env: TopEnv) -> None:
        self.env = env

    def align(self, cycle: int) -> int:
        return cycle

    async def fire(self, cycle: int) -> None:
        await alert_rise(self.env, cycle)

    async def settle(self) -> None:
        await alert_drop(self.env)


class SensorErrorEvent:
    """INT_STATUS.SENSOR_ERROR from a record with sensor index 200."""

    bit = 1 << model.INT["SENSOR_ERROR"]

    def __init__(self, env: TopEnv) -> None:
        self.env = env

    def align(self, cycle: int) -> int:
        # ths_tready_o is high in the even cycles after reset
        return cycle + ((cycle - self.env.clock_reset.release_cycle) & 1)

    async def fire(self, cycle: int) -> None:
        await sensor_record(self.env, cycle)

    async def settle(self) -> None:
        await self.env.cycles(6)


async def w1c_meets_hardware_set(dut, event_type) -> None:
    env, check, _ = await bring_up(dut)
    event = event_type(env)
    await set_interval(env, check, 65536)
    await check.write("INT_ENABLE", event.bit)
    irq = env.trace("irq_o")

    # measure the set cycle from irq_o, which follows the status by exactly one cycle
    start = event.align(env.cycle + 4)
    await event.fire(start)
    await env.cycles(12)
    rise = irq.first(1, start)
    if rise is None:
        check.fail(f"{event_type.__name__} never set its INT_STATUS bit")
        check.finish()
    latency = rise - 1 - start
    LOG.info("%s in cycle %d, status set from cycle %d", event_type.__name__, start, start + latency)
    await event.settle()

    for previous in (0, 1):
        for offset in range(-3, 4):
            await check.write("INT_STATUS", event.bit)
            if previous:
                # an earlier event leaves the bit set before the collision
                await event.fire(event.align(env.cycle + 3))
                await event.settle()
            begin = event.align(env.cycle + 6)
            set_cycle = begin + latency
            fire_task = cocotb.start_soon(event.fire(begin))
            completion = await w1c_completing_in(env, set_cycle - 1 + offset, regmap.PMC_GLB_INT_STATUS, event.bit)
            await fire_task

            # the clear takes effect in the cycle after its access phase, and a set in the same cycle wins
            clear_cycle = completion.cycle + 1
            expected = 1 if clear_cycle <= set_cycle else 0
            await env.clock_reset.to_cycle(max(set_cycle, clear_cycle) + 2)
            seen = await env.apb.read(regmap.PMC_GLB_INT_STATUS)
            if bool(seen.rdata & event.bit) != bool(expected):
                check.fail(f"{event_type.__name__}, bit before {previous}, clear effective in cycle {clear_cycle}, "
                           f"set in cycle {set_cycle}: bit reads {int(bool(seen.rdata & event.bit))}, expected {expected}")
            await event.settle()
    check.finish()


@cocotb.test()
async def w1c_meets_alert_set(dut):
    await w1c_meets_hardware_set(dut, AlertEvent)


@cocotb.test()
async def w1c_meets_sensor_error_set(dut):
    await w1c_meets_hardware_set(dut, SensorErrorEvent)


@cocotb.test()
async def commit_write_meets_answer(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(16)
    length = 512
    done_bit = 1 << model.INT["TBL_DONE"]
    await set_interval(env, check, length)
    for point in range(regmap.NUM_LEAK_POINTS):
        await check.write(f"LEAK[{point}]", generator.getrandbits(16))
    await check.write("INT_ENABLE", done_bit)
    irq = env.trace("irq_o")

    # measure the answer cycle against the boundary; the pending bit clears one cycle after it
    start = await wait_strobe(env, length + 10)
    await check.write("TBL_COMMIT", regmap.PMC_TBL_LEAK)
    boundary = await wait_strobe(env, length + 10)
    await env.cycles(300)
    rise = irq.first(1, boundary)
    if rise is None or start is None:
        check.fail("leakage commit never answered")
        check.finish()
    delay = rise - 2 - boundary
    LOG.info("leakage commit answered %d cycles after the boundary", delay)
    check.registers.answer("TBL", 0, "done")

    for offset in range(-2, 3):
        await check.write("TBL_DONE", MASK32)
        await check.write("INT_STATUS", done_bit)
        base = await wait_strobe(env, length + 10)
        await check.write("TBL_COMMIT", regmap.PMC_TBL_LEAK)
        answer = base + length + delay
        completion = await w1c_completing_in(env, answer + offset, regmap.PMC_GLB_TBL_COMMIT, regmap.PMC_TBL_LEAK)
        check.registers.answer("TBL", 0, "done")

        # a write in the answer cycle or before it has no effect, a later one starts a new commit
        pending = 1 if completion.cycle > answer else 0
        if pending:
            check.registers.write(regmap.PMC_GLB_TBL_COMMIT, regmap.PMC_TBL_LEAK)
        await env.clock_reset.to_cycle(answer + 4)
        await check.read("TBL_COMMIT")
        await check.read("TBL_DONE")
        if pending:
            await poll_until(env, check, "TBL_COMMIT", regmap.PMC_TBL_LEAK, 0, length + 400)
            check.registers.answer("TBL", 0, "done")
    check.finish()


@cocotb.test()
async def w1c_meets_commit_answer(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(17)
    length = 512
    done_bit = 1 << model.INT["TBL_DONE"]
    await set_interval(env, check, length)
    for point in range(regmap.NUM_LEAK_POINTS):
        await check.write(f"LEAK[{point}]", generator.getrandbits(16))
    await check.write("INT_ENABLE", done_bit)
    irq = env.trace("irq_o")

    # measure the answer cycle as in commit_write_meets_answer
    await wait_strobe(env, length + 10)
    await check.write("TBL_COMMIT", regmap.PMC_TBL_LEAK)
    boundary = await wait_strobe(env, length + 10)
    await env.cycles(300)
    rise = irq.first(1, boundary)
    if rise is None:
        check.fail("leakage commit never answered")
        check.finish()
    delay = rise - 2 - boundary
    check.registers.answer("TBL", 0, "done")
    await check.write("INT_ENABLE", 0)

    # TBL_DONE[0] is already set; clear it around the next answer
    for offset in range(-2, 3):
        base = await wait_strobe(env, length + 10)
        await check.write("TBL_COMMIT", regmap.PMC_TBL_LEAK)
        answer = base + length + delay
        completion = await w1c_completing_in(env, answer + offset, regmap.PMC_GLB_TBL_DONE, regmap.PMC_TBL_LEAK)
        check.registers.answer("TBL", 0, "done")
        if completion.cycle > answer:
            check.registers.write(regmap.PMC_GLB_TBL_DONE, regmap.PMC_TBL_LEAK)
        await env.clock_reset.to_cycle(answer + 4)
        await check.read("TBL_DONE")
        await check.read("TBL_COMMIT")

        # restore the set bit for the next collision
        if not check.registers.get("TBL_DONE"):
            await check.write("TBL_COMMIT", regmap.PMC_TBL_LEAK)
            await poll_until(env, check, "TBL_COMMIT", regmap.PMC_TBL_LEAK, 0, length + 400)
            check.registers.answer("TBL", 0, "done")
    check.finish()


@cocotb.test()
async def irq_timing(dut):
    env, check, _ = await bring_up(dut)
    await set_interval(env, check, 65536)
    irq = env.trace("irq_o")

    # status set with the enable clear keeps irq_o low
    await alert_rise(env, env.cycle + 2)
    await env.cycles(10)
    if any(irq.values.get(c) for c in range(env.cycle - 8, env.cycle)):
        check.fail("irq_o high with INT_ENABLE clear")

    # enable written: irq_o rises two cycles after the access phase
    seen = await check.write("INT_ENABLE", ALERT_BIT)
    await env.cycles(4)
    if (irq.values.get(seen.cycle + 1), irq.values.get(seen.cycle + 2)) != (0, 1):
        check.fail(f"enable in cycle {seen.cycle}: irq_o {irq.values.get(seen.cycle + 1)}, {irq.values.get(seen.cycle + 2)}, expected 0, 1")

    # clear with the alert level still high: no new rising edge, so the bit clears
    seen = await check.write("INT_STATUS", ALERT_BIT)
    await env.cycles(4)
    if (irq.values.get(seen.cycle + 1), irq.values.get(seen.cycle + 2)) != (1, 0):
        check.fail(f"clear in cycle {seen.cycle}: irq_o {irq.values.get(seen.cycle + 1)}, {irq.values.get(seen.cycle + 2)}, expected 1, 0")

    # a new alert edge with the enable set, then the enable cleared
    await alert_drop(env)
    await alert_rise(env, env.cycle + 2)
    await env.cycles(10)
    seen = await check.write("INT_ENABLE", 0)
    await env.cycles(4)
    if (irq.values.get(seen.cycle + 1), irq.values.get(seen.cycle + 2)) != (1, 0):
        check.fail(f"disable in cycle {seen.cycle}: irq_o {irq.values.get(seen.cycle + 1)}, {irq.values.get(seen.cycle + 2)}, expected 1, 0")
    await alert_drop(env)
    check.finish()


# =============================================================================
# Reset in mid-traffic and the first cycle after it
# =============================================================================


async def telemetry_traffic(env: TopEnv, generator: random.Random, stop: list[bool]) -> None:
    interval = 0
    while not stop[0]:
        for core in generator.sample(range(regmap.NUM_CORES), 8):
            env.telemetry.send_nowait(core, interval, [generator.getrandbits(12) for _ in range(16)])
        interval = (interval + 1) & 0xFF
        await env.cycles(generator.randint(10, 40))


async def thermal_traffic(env: TopEnv, generator: random.Random, stop: list[bool]) -> None:
    while not stop[0]:
        sensor = generator.randrange(160)
        env.thermal.send_nowait(sensor, generator.randint(0x200, 0x300))
        await env.cycles(generator.randint(1, 6))


async def apb_traffic(env: TopEnv, generator: random.Random, stop: list[bool]) -> None:
    while not stop[0]:
        if generator.random() < 0.5:
            await env.apb.host.write(regmap.PMC_LIM_PL2, generator.getrandbits(16))
        else:
            await env.apb.host.read(regmap.PMC_GLB_ID)


@cocotb.test()
async def reset_in_mid_traffic(dut):
    env, check, _ = await bring_up(dut, TopConfig(telemetry_gap_probability=0.3, thermal_gap_probability=0.3))
    generator = random.Random(15)
    names = OUTPUTS_LOW_IN_RESET + ("tlm_tvalid_i", "ths_tvalid_i", "ths_tdata_i", "interval_number_o")
    traces = {name: env.trace(name) for name in names}

    for round_index in range(3):
        await check.write("CTRL", regmap.PMC_CTRL_LOCK)
        await check.write("INT_ENABLE", 0x3FFFF)
        stop = [False]
        tasks = [cocotb.start_soon(telemetry_traffic(env, generator, stop)),
                 cocotb.start_soon(thermal_traffic(env, generator, stop)),
                 cocotb.start_soon(apb_traffic(env, generator, stop))]
        await env.cycles(generator.randint(150, 600))

        # pull reset at a random phase while every port is busy
        await env.clock_reset.assert_reset()
        asserted = env.cycle
        stop[0] = True
        await env.cycles(generator.randint(3, 10))
        cycle0 = await env.clock_reset.release_reset()
        check.registers.reset()
        await env.cycles(3)

        for cycle in range(asserted + 1, cycle0):
            for name in OUTPUTS_LOW_IN_RESET:
                value = traces[name].values.get(cycle)
                if value != 0:
                    check.fail(f"round {round_index}: {name} = {value} in cycle {cycle - cycle0} during reset")

        # the sources kept valid through reset, so cycle 0 carries a transfer when one was waiting
        for valid, ready in (("tlm_tvalid_i", "tlm_tready_o"), ("ths_tvalid_i", "ths_tready_o")):
            if traces[valid].values.get(cycle0) == 1 and traces[ready].values.get(cycle0) != 1:
                check.fail(f"round {round_index}: {ready} low in cycle 0 with {valid} high")

        for task in tasks:
            await task
        await env.apb.idle()
        await env.thermal.idle()
        await env.cycles(8)

        # registers are back at reset values and the lock is gone; LIM_PL2 is left out
        # because a write held across the release may legally land in cycle 0
        for name in ("CTRL", "INT_ENABLE", "PWE_INTERVAL", "TABLE_VALID"):
            await check.read(name)

        # the bad index count restarts at reset and counts the records taken since, two cycles late
        seen = await env.apb.read(regmap.PMC_TSN_BAD_INDEX)
        bad = 0
        for cycle in range(cycle0, seen.cycle):
            if traces["ths_tvalid_i"].values.get(cycle) == 1 and traces["ths_tready_o"].values.get(cycle) == 1:
                bad += (traces["ths_tdata_i"].values.get(cycle, 0) >> 16 & 0xFF) >= regmap.NUM_SENSORS
        if seen.error or seen.rdata != bad:
            check.fail(f"round {round_index}: TSN_BAD_INDEX reads {seen.rdata} after reset, expected {bad}")

        # first boundary after the release ends in cycle N-1 with number 0
        await env.clock_reset.to_cycle(cycle0 + FIRST_INTERVAL + 2)
        strobes = [c for c in sorted(traces["interval_strobe_o"].values) if c >= cycle0 and traces["interval_strobe_o"].values[c] == 1]
        first = strobes[0] if strobes else None
        if first != cycle0 + FIRST_INTERVAL - 1 or traces["interval_number_o"].values.get(first) != 0:
            relative = None if first is None else first - cycle0
            check.fail(f"round {round_index}: first strobe in cycle {relative} number "
                       f"{traces['interval_number_o'].values.get(first)}, expected cycle {FIRST_INTERVAL - 1} number 0")
        await env.telemetry.idle()
    check.finish()


async def raw_apb(env: TopEnv, setup_cycle: int, address: int, write: bool, data: int = 0) -> tuple[int, int, int]:
    """Drive one APB transfer by hand with its setup phase in the given cycle.

    Returns the completion cycle, PSLVERR and PRDATA.
    """
    dut = env.dut
    await env.clock_reset.to_cycle(setup_cycle)
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = int(write)
    dut.paddr_i.value = address
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF if write else 0
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        if as_int(dut.pready_o) == 1:
            result = (env.cycle, as_int(dut.pslverr_o), as_int(dut.prdata_o))
            await RisingEdge(dut.clk_i)
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            dut.pwrite_i.value = 0
            return result
    raise AssertionError("raw APB transfer never completed")


async def first_cycle_access(dut, phase: int) -> None:
    env, check, _ = await bring_up(dut)
    traces = {name: env.trace(name) for name in ("tlm_tready_o", "ths_tready_o", "pready_o")}

    for _ in range(2):
        await env.clock_reset.assert_reset()
        await env.cycles(5)
        await RisingEdge(dut.clk_i)
        await Timer(200, unit="ps")
        cycle0 = env.clock_reset.begin_release()

        # a telemetry beat and a sensor record waiting from cycle -1, taken in cycle 0
        env.telemetry.send_nowait(1, 0, [1] * 16)
        env.thermal.send_nowait(3, 0x280)

        # a setup phase inside reset is not seen, so cycle 0 is the capture cycle
        capture = max(phase, 0)
        completion = apb_timing.completion(capture, regmap.PMC_GLB_ID, write=False, error=False)
        done, error, data = await raw_apb(env, cycle0 + phase, regmap.PMC_GLB_ID, write=False)
        if not completion.allows(done - cycle0) or error != 0 or data != regmap.PMC_GLB_ID_VALUE:
            check.fail(f"APB read with setup in cycle {phase}: completed in cycle {done - cycle0}, "
                       f"PSLVERR {error}, data 0x{data & MASK32:08X}, expected cycle {completion}, "
                       f"no error, 0x{regmap.PMC_GLB_ID_VALUE:08X}")
        if traces["pready_o"].values.get(cycle0 - 1) != 0:
            check.fail(f"pready_o {traces['pready_o'].values.get(cycle0 - 1)} in the last reset cycle")
        for name in ("tlm_tready_o", "ths_tready_o"):
            if traces[name].values.get(cycle0 - 1) != 0 or traces[name].values.get(cycle0) != 1:
                check.fail(f"{name}: {traces[name].values.get(cycle0 - 1)} in cycle -1 and "
                           f"{traces[name].values.get(cycle0)} in cycle 0, expected 0 then 1")
        await env.telemetry.idle()
        await env.thermal.idle()
        await env.cycles(20)
    check.finish()


@cocotb.test()
async def first_cycle_after_reset(dut):
    # setup phase in cycle 0, access phase in cycle 1
    await first_cycle_access(dut, 0)


@cocotb.test()
async def access_phase_in_cycle_zero(dut):
    # setup phase in the last reset cycle, access phase from cycle 0
    await first_cycle_access(dut, -1)


# =============================================================================
# LDO registers
# =============================================================================

LDO_IN_BAND = 0b0011
LDO_NOT_THERMOMETER = 0b0101
LDO_LEG_BITS = 8
LDO_LEGS_ALL_ON = 255
LDO_FAULT_INT = 1 << model.INT["LDO_FAULT"]
CORES_PER_CLUSTER = regmap.NUM_CORES // regmap.NUM_CLUSTERS


def ldo_ctrl(enable: int, mask: int) -> int:
    return (regmap.PMC_LDO_CTRL_ENABLE if enable else 0) | (mask & 0xFF) << regmap.PMC_LDO_MASK_LSB


def ldo_target(lower: int, upper: int) -> int:
    return lower << regmap.PMC_LDO_LOWER_LSB | upper << regmap.PMC_LDO_UPPER_LSB


def ldo_loop(coarse: int, ramp: int, floor: int, holdoff: int) -> int:
    return (coarse << regmap.PMC_LDO_COARSE_LSB | ramp << regmap.PMC_LDO_RAMP_LSB
            | floor << regmap.PMC_LDO_FLOOR_LSB | holdoff << regmap.PMC_LDO_HOLDOFF_LSB)


def ldo_core_word(trim: int, count: int, mode: int, fault: int) -> int:
    return (trim << regmap.PMC_LDO_CORE_U_LSB | count << regmap.PMC_LDO_CORE_COUNT_LSB
            | mode << regmap.PMC_LDO_CORE_MODE_LSB | (regmap.PMC_LDO_CORE_FAULT if fault else 0))


def ldo_field(vector: int, index: int, bits: int) -> int:
    return vector >> (bits * index) & ((1 << bits) - 1)


@cocotb.test()
async def ldo_settings_access(dut):
    env, check, _ = await bring_up(dut)
    cluster, other = 3, 6
    if env.ldo is None:
        check.fail("pmc_top has no ldo_cmp_i port")
        check.finish()

    # reset values of every LDO register, then the words around the groups
    for reg in model.REGISTERS:
        if reg.name.startswith("LDO_"):
            await check.read(reg.offset)
    for address in (0xD04, 0xD3C, 0xFA4, 0xFBC, 0xFE0, 0xFFC):
        await check.read(address)
        await check.write_expect(address, MASK32, error=True)
    await check.read("VTR_CLEAR")

    # LDO_TARGET: LOWER above UPPER is refused and leaves the register alone
    for lower, upper, error in ((0x81, 0x80, True), (0x80, 0x80, False), (0xFF, 0x00, True),
                                (0x00, 0xFF, False), (0x11, 0x10, True), (0x10, 0x11, False)):
        await check.write_expect(f"LDO_TARGET[{cluster}]", 0xA5A5_0000 | ldo_target(lower, upper), error=error)
        await check.read(f"LDO_TARGET[{cluster}]")
    await check.read(f"LDO_TARGET[{other}]")

    # LDO_LOOP: COARSE or RAMP of zero is refused, bits [7:4] are not stored
    for coarse, ramp, floor, holdoff, error in ((0, 8, 32, 4, True), (4, 0, 32, 4, True), (0, 0, 0, 0, True),
                                                (1, 1, 0, 0, False), (15, 255, 255, 255, False),
                                                (0, 255, 255, 255, True), (15, 0, 255, 255, True),
                                                (4, 8, 32, 4, False)):
        await check.write_expect(f"LDO_LOOP[{cluster}]", 0xF0 | ldo_loop(coarse, ramp, floor, holdoff), error=error)
        await check.read(f"LDO_LOOP[{cluster}]")

    # LDO_LIMIT with the control off and every core in bypass
    for value in (5, 15, 0xFFFF_FFF7, 0):
        await check.write_expect(f"LDO_LIMIT[{cluster}]", value, error=False)
        await check.read(f"LDO_LIMIT[{cluster}]")

    # ENABLE set: LDO_LIMIT of the cluster is refused, the other cluster's is not.
    # Trimming is off, so no window ends and every core stays in bypass.
    await check.write_expect(f"LDO_CTRL[{cluster}]", ldo_ctrl(1, 0xFF), error=False)
    await check.read(f"LDO_CTRL[{cluster}]")
    await check.write_expect(f"LDO_LIMIT[{cluster}]", 9, error=True)
    await check.read(f"LDO_LIMIT[{cluster}]")
    await check.write_expect(f"LDO_LIMIT[{other}]", 9, error=False)
    await check.read(f"LDO_LIMIT[{other}]")

    # ENABLE alone refuses, even with every core masked
    await check.write_expect(f"LDO_CTRL[{cluster}]", ldo_ctrl(1, 0x00), error=False)
    await check.write_expect(f"LDO_LIMIT[{cluster}]", 3, error=True)
    await check.write_expect(f"LDO_CTRL[{cluster}]", 0xFFFF_0000 | ldo_ctrl(0, 0x5A), error=False)
    await check.read(f"LDO_CTRL[{cluster}]")
    await check.write_expect(f"LDO_LIMIT[{cluster}]", 3, error=False)
    await check.read(f"LDO_LIMIT[{cluster}]")

    # the core state, counts and faults are read-only or W1C, LDO_CLEAR reads zero
    for name in (f"LDO_CORE[{cluster * CORES_PER_CLUSTER}]", f"LDO_CORE[{regmap.NUM_CORES - 1}]",
                 f"LDO_LOWERED[{cluster}]", f"LDO_RAISED[{cluster}]", f"LDO_BACKOFFS[{cluster}]",
                 f"LDO_TRANSFERS[{cluster}]", f"LDO_DROPOUT[{cluster}]"):
        await check.write_expect(name, MASK32, error=True)
        await check.read(name)
    for value in (0, 1, MASK32):
        await check.write_expect(f"LDO_FAULT[{cluster}]", value, error=False)
        await check.read(f"LDO_FAULT[{cluster}]")
        await check.write_expect("LDO_CLEAR", value, error=False)
        await check.read("LDO_CLEAR")
    for strobe in (0x0, 0x7, 0xE):
        await check.write(f"LDO_LOOP[{cluster}]", ldo_loop(2, 2, 2, 2), strobe)
        await check.write(f"LDO_FAULT[{cluster}]", MASK32, strobe)
    await check.read(f"LDO_LOOP[{cluster}]")

    # the lock covers the settings, not LDO_FAULT and LDO_CLEAR
    await check.write("CTRL", regmap.PMC_CTRL_LOCK)
    await check.write_expect(f"LDO_CTRL[{cluster}]", ldo_ctrl(1, 0xFF), error=True)
    await check.write_expect(f"LDO_LIMIT[{cluster}]", 1, error=True)
    await check.write_expect(f"LDO_TARGET[{cluster}]", ldo_target(1, 2), error=True)
    await check.write_expect(f"LDO_LOOP[{cluster}]", ldo_loop(1, 1, 1, 1), error=True)
    await check.write_expect(f"LDO_FAULT[{cluster}]", MASK32, error=False)
    await check.write_expect("LDO_CLEAR", 0xFF, error=False)
    for reg in model.REGISTERS:
        if reg.name.startswith("LDO_"):
            await check.read(reg.offset)
    check.finish()


@cocotb.test()
async def ldo_fault_clear(dut):
    env, check, _ = await bring_up(dut)
    if env.ldo is None:
        check.fail("pmc_top has no ldo_cmp_i port")
        check.finish()
    comparators = env.ldo
    irq = env.trace("irq_o")
    cluster, other = 2, 5
    first, second = cluster * CORES_PER_CLUSTER + 1, cluster * CORES_PER_CLUSTER + 6
    elsewhere = other * CORES_PER_CLUSTER + 1
    faulted = {cluster: (1 << 1) | (1 << 6), other: 1 << 1}
    fault_word = ldo_core_word(0, LDO_LEGS_ALL_ON, regmap.PMC_LDO_MODE_BYPASS, 1)
    clear_word = ldo_core_word(0, LDO_LEGS_ALL_ON, regmap.PMC_LDO_MODE_BYPASS, 0)
    await check.write("INT_ENABLE", LDO_FAULT_INT)

    async def faults_read(expected: dict[int, int]) -> None:
        for c, bits in expected.items():
            await check.read(f"LDO_FAULT[{c}]", expect=bits)
            for j in range(CORES_PER_CLUSTER):
                word = fault_word if bits >> j & 1 else clear_word
                await check.read(f"LDO_CORE[{c * CORES_PER_CLUSTER + j}]", expect=word)

    # a code that is no thermometer code sets nothing while the control is off
    for core in (first, second, elsewhere):
        comparators.set(core, LDO_NOT_THERMOMETER)
    await env.cycles(8)
    await faults_read({cluster: 0, other: 0})
    await check.read("INT_STATUS", mask=LDO_FAULT_INT, expect=0)

    # nor on a masked core
    await check.write(f"LDO_CTRL[{cluster}]", ldo_ctrl(1, 0xFF & ~faulted[cluster]))
    await check.write(f"LDO_CTRL[{other}]", ldo_ctrl(1, 0xFF & ~faulted[other]))
    await env.cycles(8)
    await faults_read({cluster: 0, other: 0})
    await check.read("INT_STATUS", mask=LDO_FAULT_INT, expect=0)

    # unmasked: the faults are set and raise INT_STATUS.LDO_FAULT and irq_o
    await check.write(f"LDO_CTRL[{cluster}]", ldo_ctrl(1, 0xFF))
    await check.write(f"LDO_CTRL[{other}]", ldo_ctrl(1, 0xFF))
    await poll_until(env, check, f"LDO_FAULT[{cluster}]", 0xFF, faulted[cluster], 32)
    await poll_until(env, check, f"LDO_FAULT[{other}]", 0xFF, faulted[other], 32)
    for c, bits in faulted.items():
        check.registers.hardware_set({f"LDO_FAULT[{c}]": bits})
    check.registers.interrupt("LDO_FAULT")
    await faults_read(faulted)
    await check.read("INT_STATUS", mask=LDO_FAULT_INT)
    await env.cycles(2)
    if irq.values.get(env.cycle - 1) != 1:
        check.fail("irq_o low with INT_STATUS.LDO_FAULT and its enable set")

    # a clear while the code is still bad leaves the fault set
    await check.write(f"LDO_FAULT[{cluster}]", 1 << 1)
    check.registers.hardware_set({f"LDO_FAULT[{cluster}]": faulted[cluster]})
    await env.cycles(4)
    await faults_read(faulted)

    # codes back in band: a 1 in bit j of LDO_FAULT[c] clears core 8c + j only,
    # and a 0 clears nothing
    for core in (first, second, elsewhere):
        comparators.set(core, LDO_IN_BAND)
    await env.cycles(4)
    await check.write(f"LDO_FAULT[{cluster}]", 0xFFFF_FF00 | 1 << 1)
    await faults_read({cluster: 1 << 6, other: faulted[other]})
    await check.write(f"LDO_FAULT[{cluster}]", 0)
    await check.write(f"LDO_FAULT[{other}]", 1 << 6)
    await faults_read({cluster: 1 << 6, other: faulted[other]})

    # INT_STATUS.LDO_FAULT stays set until it is cleared itself
    await check.read("INT_STATUS", mask=LDO_FAULT_INT)
    await check.write("INT_STATUS", LDO_FAULT_INT)
    await check.read("INT_STATUS", mask=LDO_FAULT_INT)

    # LDO_FAULT stays writable under the lock
    await check.write("CTRL", regmap.PMC_CTRL_LOCK)
    await check.write_expect(f"LDO_FAULT[{cluster}]", MASK32, error=False)
    await check.write_expect(f"LDO_FAULT[{other}]", 1 << 1, error=False)
    await faults_read({cluster: 0, other: 0})
    await env.cycles(4)
    if irq.values.get(env.cycle - 1) != 0:
        check.fail("irq_o high after every LDO fault and INT_STATUS.LDO_FAULT were cleared")
    await check.read("INT_STATUS", mask=LDO_FAULT_INT, expect=0)
    check.finish()


@cocotb.test()
async def ldo_counts_clear(dut):
    env, check, _ = await bring_up(dut)
    if env.ldo is None:
        check.fail("pmc_top has no ldo_cmp_i port")
        check.finish()
    warning_code, low_code = 100, 50
    enabled = {1: (8, 10), 4: (33,)}
    masked = 9
    rounds = 3

    # A warning edge of an enabled core adds one to LDO_BACKOFFS of its
    # cluster. The emergency threshold stays 0, below every code used.
    for c in enabled:
        await check.write(f"CPM_THRESHOLD[{c}]", warning_code)
    await check.write("LDO_CTRL[1]", ldo_ctrl(1, 1 << 0 | 1 << 2))
    await check.write("LDO_CTRL[4]", ldo_ctrl(1, 0xFF))
    await env.cycles(4)
    cores = [core for group in enabled.values() for core in group] + [masked]
    for index in range(rounds):
        for core in cores:
            env.monitors.set(2 * core + index % 2, low_code)
        await env.cycles(8)
        for core in cores:
            env.monitors.set(2 * core + index % 2, 0xFF)
        await env.cycles(8)

    backoffs = {c: rounds * len(group) for c, group in enabled.items()}
    for c in range(regmap.NUM_CLUSTERS):
        await check.read(f"LDO_BACKOFFS[{c}]", expect=backoffs.get(c, 0))
        for name in ("LDO_LOWERED", "LDO_RAISED", "LDO_TRANSFERS", "LDO_DROPOUT"):
            await check.read(f"{name}[{c}]")

    # LDO_CLEAR restarts the counts of the clusters whose bit is 1
    await check.write("LDO_CLEAR", 0)
    await check.read("LDO_BACKOFFS[1]", expect=backoffs[1])
    await check.write("LDO_CLEAR", 1 << 1)
    await check.read("LDO_BACKOFFS[1]", expect=0)
    await check.read("LDO_BACKOFFS[4]", expect=backoffs[4])
    await check.write("LDO_CLEAR", 0xFFFF_FF00 | 1 << 4)
    await check.read("LDO_BACKOFFS[4]", expect=0)

    # counting goes on after a clear
    env.monitors.set(2 * 33, low_code)
    await env.cycles(8)
    env.monitors.set(2 * 33, 0xFF)
    await env.cycles(4)
    await check.read("LDO_BACKOFFS[4]", expect=1)
    await check.read("LDO_BACKOFFS[1]", expect=0)
    check.finish()


@cocotb.test()
async def ldo_outputs_in_reset(dut):
    env, check, _ = await bring_up(dut)
    if not hasattr(dut, "ldo_legs_o"):
        check.fail("pmc_top has no ldo_legs_o port")
        check.finish()
    legs = env.trace("ldo_legs_o")
    vref = env.trace("ldo_vref_o")
    all_on = sum(LDO_LEGS_ALL_ON << (LDO_LEG_BITS * core) for core in range(regmap.NUM_CORES))

    # control on for every core with codes in band; no core leaves bypass
    # while trimming is off, so every leg stays on
    for c in range(regmap.NUM_CLUSTERS):
        await check.write(f"LDO_CTRL[{c}]", ldo_ctrl(1, 0xFF))
    await env.cycles(16)

    await env.clock_reset.assert_reset()
    asserted = env.cycle
    await env.cycles(6)
    cycle0 = await env.clock_reset.release_reset()
    check.registers.reset()
    await env.cycles(32)

    for cycle in range(cycle0 - 32 - 8, cycle0 + 32):
        if cycle not in legs.values:
            continue
        if legs.values[cycle] != all_on:
            seen = [ldo_field(legs.values[cycle], core, LDO_LEG_BITS) for core in range(regmap.NUM_CORES)]
            check.fail(f"cycle {cycle - cycle0}: ldo_legs_o {seen}, expected 255 for every core")
            break
    for cycle in range(asserted + 1, cycle0):
        if vref.values.get(cycle) != 0:
            check.fail(f"cycle {cycle - cycle0}: ldo_vref_o 0x{vref.values.get(cycle, -1):X} in reset, expected zero")
            break
    for reg in model.REGISTERS:
        if reg.name.startswith(("LDO_CTRL", "LDO_CORE", "LDO_FAULT")):
            await check.read(reg.offset)
    check.finish()



async def wait_seq_idle(env: TopEnv, check: Checker, domain: int, limit: int) -> None:
    """Wait until the domain's point is known and no transition runs."""
    await poll_until(env, check, f"SEQ_STATE[{domain}]", regmap.PMC_SEQ_STATE_KNOWN | regmap.PMC_SEQ_STATE_BUSY,
                     regmap.PMC_SEQ_STATE_KNOWN, limit)


@cocotb.test()
async def ldo_limit_refused_out_of_bypass(dut):
    env, check, _ = await bring_up(dut)
    if env.ldo is None:
        check.fail("pmc_top has no ldo_cmp_i port")
        check.finish()
    comparators = env.ldo
    cluster = 2
    core = cluster * CORES_PER_CLUSTER + 3
    floor, ramp = 32, 1
    mode_mask = 0x3 << regmap.PMC_LDO_CORE_MODE_LSB
    count_mask = 0xFF << regmap.PMC_LDO_CORE_COUNT_LSB

    # the cluster's domain idle on a known point with trimming on at limit 0,
    # so its windows run and the rail is never lowered
    await set_interval(env, check, 256)
    await write_pstate_table(check, cluster, pstate_rows(30, 8))
    await check.write("PST_COMMIT", 1 << cluster)
    await poll_until(env, check, "PST_COMMIT", 1 << cluster, 0, 2000)
    check.registers.answer("PST", cluster, "done")
    await check.write(f"SEQ_REQUEST[{cluster}]", 31)
    await check.write("CTRL", regmap.PMC_CTRL_ENABLE)
    await wait_seq_idle(env, check, cluster, 40_000)
    await check.write(f"VTR_WINDOW[{cluster}]", 1 << regmap.PMC_VTR_WINDOW_LSB | 1 << regmap.PMC_VTR_BACKOFF_LSB)
    await check.write(f"VTR_CTRL[{cluster}]", regmap.PMC_VTR_CTRL_ENABLE)

    # One core with a trim limit of 2 and an upper target below the monitor
    # codes (255), so its trim rises at the next window end. Its comparator
    # reads above, so the count walks down to the floor, and RAMP of 1 makes
    # the way back to bypass last 255 - FLOOR cycles.
    await check.write_expect(f"LDO_LIMIT[{cluster}]", 2, error=False)
    await check.write(f"LDO_TARGET[{cluster}]", ldo_target(0, 254))
    await check.write(f"LDO_LOOP[{cluster}]", ldo_loop(4, ramp, floor, 0))
    comparators.set(core, 0b0111)
    await check.write(f"LDO_CTRL[{cluster}]", ldo_ctrl(1, 1 << (core % CORES_PER_CLUSTER)))
    await poll_until(env, check, f"LDO_CORE[{core}]", mode_mask | count_mask,
                     regmap.PMC_LDO_MODE_REGULATE << regmap.PMC_LDO_CORE_MODE_LSB
                     | floor << regmap.PMC_LDO_CORE_COUNT_LSB, 8 * 256 + 4 * LDO_LEGS_ALL_ON)
    check.registers.ldo_bypass[cluster] = False
    await check.write_expect(f"LDO_LIMIT[{cluster}]", 1, error=True)

    # control off: the core ramps back to bypass, and until it gets there
    # LDO_LIMIT stays refused with ENABLE at 0
    await check.write(f"LDO_CTRL[{cluster}]", ldo_ctrl(0, 0xFF))
    await env.cycles(2)
    seen = await env.apb.read(regmap.PMC_LDO_CORE(core))
    if (seen.rdata & mode_mask) >> regmap.PMC_LDO_CORE_MODE_LSB != regmap.PMC_LDO_MODE_RAMP:
        check.fail(f"LDO_CORE[{core}] 0x{seen.rdata:08X} after the control went off, expected mode ramp")
    await check.write_expect(f"LDO_LIMIT[{cluster}]", 1, error=True)
    await check.write_expect(f"LDO_LIMIT[{(cluster + 1) % regmap.NUM_CLUSTERS}]", 1, error=False)
    await poll_until(env, check, f"LDO_CORE[{core}]", MASK32,
                     ldo_core_word(0, LDO_LEGS_ALL_ON, regmap.PMC_LDO_MODE_BYPASS, 0), 2 * LDO_LEGS_ALL_ON)
    check.registers.ldo_bypass[cluster] = True
    await check.write_expect(f"LDO_LIMIT[{cluster}]", 1, error=False)
    await check.read(f"LDO_LIMIT[{cluster}]")
    check.finish()


# =============================================================================
# APB timing
# =============================================================================

READ_TIMING_SEEDS = (31, 32, 33)
RANDOM_TRANSFERS = 300
IDLE_GAP_MAX = 6
ENABLE_BITS = ("LDO_CTRL[", "VTR_CTRL[", "DDT_CTRL[")


class Transfer:
    """One APB transfer driven by hand, after gap idle cycles with PSEL low."""

    def __init__(self, write: bool, address: int, data: int = 0, strobe: int = 0xF, gap: int = 0) -> None:
        self.write = write
        self.address = address
        self.data = data & MASK32
        self.strobe = strobe
        self.gap = gap
        self.setup = -1
        self.done = -1
        self.error = -1
        self.rdata = -1

    def __str__(self) -> str:
        if self.write:
            return f"write {Checker.label(self.address)} = 0x{self.data:08X} strobe {self.strobe:X}"
        return f"read {Checker.label(self.address)}"


async def drive_transfers(env: TopEnv, transfers: list[Transfer]) -> None:
    """Drive the transfers in order; a zero gap keeps PSEL high into the next setup cycle."""
    dut = env.dut
    async with env.apb.reserved():
        await env.apb.idle()
        await Timer(1, unit="ps")
        setup = env.cycle + 1 + transfers[0].gap
        for index, transfer in enumerate(transfers):
            await env.clock_reset.to_cycle(setup)
            dut.psel_i.value = 1
            dut.penable_i.value = 0
            dut.pwrite_i.value = int(transfer.write)
            dut.paddr_i.value = transfer.address
            dut.pwdata_i.value = transfer.data if transfer.write else 0
            dut.pstrb_i.value = transfer.strobe if transfer.write else 0
            await env.clock_reset.to_cycle(setup + 1)
            dut.penable_i.value = 1
            while True:
                await FallingEdge(dut.clk_i)
                if as_int(dut.pready_o) == 1:
                    break
                if env.cycle - setup > apb_timing.TABLE_WAIT_MAX + 8:
                    raise AssertionError(f"{transfer} set up in cycle {setup} never completed")
            transfer.setup, transfer.done = setup, env.cycle
            transfer.error, transfer.rdata = as_int(dut.pslverr_o), as_int(dut.prdata_o)

            following = transfers[index + 1] if index + 1 < len(transfers) else None
            await env.clock_reset.to_cycle(transfer.done + 1)
            if following is None or following.gap:
                dut.psel_i.value = 0
                dut.penable_i.value = 0
                dut.pwrite_i.value = 0
            if following is not None:
                setup = transfer.done + 1 + following.gap
        await env.clock_reset.to_cycle(env.cycle + 1)


def expect_transfer(check: Checker, transfer: Transfer, label: str) -> None:
    """Error, read data and completion cycle of a driven transfer against the model, in order."""
    registers = check.registers
    if transfer.write:
        predicted = registers.write(transfer.address, transfer.data, transfer.strobe)
        expected_data = 0
    else:
        predicted = registers.read(transfer.address)
        expected_data = predicted.data
    completion = apb_timing.completion(transfer.setup, transfer.address, transfer.write, predicted.error)
    where = f"{label}: {transfer} set up in cycle {transfer.setup}"
    if transfer.error != int(predicted.error):
        check.fail(f"{where}: PSLVERR {transfer.error}, expected {int(predicted.error)}")
    if not completion.allows(transfer.done):
        check.fail(f"{where}: completed in cycle {transfer.done}, expected {completion} "
                   f"({transfer.done - transfer.setup - 1} wait states)")
    if expected_data is None:
        check.unpredicted.add(Checker.label(transfer.address))
    elif transfer.rdata != expected_data:
        check.fail(f"{where}: PRDATA 0x{transfer.rdata & MASK32:08X}, expected 0x{expected_data:08X}")


async def run_transfers(env: TopEnv, check: Checker, transfers: list[Transfer], label: str) -> None:
    await drive_transfers(env, transfers)
    for transfer in transfers:
        expect_transfer(check, transfer, label)
    if check.unpredicted:
        check.fail(f"{label}: read data not predicted for {sorted(check.unpredicted)[:8]}")
        check.unpredicted.clear()
    held = sum(1 for before, after in zip(transfers, transfers[1:]) if after.setup == before.done + 1)
    wanted = sum(1 for transfer in transfers[1:] if transfer.gap == 0)
    if held != wanted:
        check.fail(f"{label}: {held} setups right after a completion, {wanted} asked for")


def quiet_value(generator: random.Random, reg: model.Register) -> int:
    """Random data that leaves every unit idle: the enable bits stay low."""
    value = random_value(generator, reg)
    if reg.name.startswith(ENABLE_BITS):
        value &= ~1
    return value


def quiet_registers() -> list[model.Register]:
    """RW words whose value only an APB write moves, with the controller off and no traffic."""
    chosen = []
    for reg in model.REGISTERS:
        if reg.access != model.RW or reg.live or reg.name == "CTRL" or reg.name.startswith("CPM_THRESHOLD"):
            continue
        if reg.table in ("coef", "pstate") or reg.name.startswith(BOUNDARY_PREFIXES):
            continue
        chosen.append(reg)
    return chosen


def still_registers() -> list[model.Register]:
    """Read-only and write-only words that hold their reset value while every unit is idle."""
    return [reg for reg in model.REGISTERS
            if reg.name == "ID" or reg.name.startswith("LDO_") and reg.access in (model.RO, model.WO)]


async def fill_table_words(check: Checker, generator: random.Random) -> list[model.Register]:
    """Write a sample of coefficient and P-state words, so their reads are predicted."""
    words = [reg for reg in model.REGISTERS if reg.table in ("coef", "pstate")]
    sample = [words[0], words[-1]] + generator.sample(words, 40)
    for reg in sample:
        await check.write(reg.offset, generator.getrandbits(32))
    return sample


@cocotb.test()
async def back_to_back_reads(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(READ_TIMING_SEEDS[0])
    await set_interval(env, check, 65536)

    # distinct values, so a read that returned its neighbour's data is seen
    quiet = quiet_registers()
    for reg in quiet:
        await check.write(reg.offset, quiet_value(generator, reg))
    tables = await fill_table_words(check, generator)

    # every quiet word and every LDO word in map order, PSEL held throughout
    ordered = sorted(quiet + still_registers(), key=lambda reg: reg.offset)
    await run_transfers(env, check, [Transfer(False, reg.offset) for reg in ordered], "reads in map order")
    ldo_pages = [reg for reg in ordered if 0x0D00 <= reg.offset <= 0x0FFC]
    if len(ldo_pages) < 100:
        check.fail(f"only {len(ldo_pages)} LDO words in the sequence")

    # shuffled across blocks, with table-bus words mixed in
    mixed = ordered + tables + [reg for reg in model.REGISTERS if reg.table in ("monitor", "sensor")][::17]
    for _ in range(3):
        generator.shuffle(mixed)
        await run_transfers(env, check, [Transfer(False, reg.offset) for reg in mixed], "shuffled reads")

    # the same word over and over, and pairs that alternate
    for name in ("LIM_PL1", "LEAK[7]", "BUD_FLOOR[8]", "LDO_LOOP[6]", "LDO_CORE[63]", "ID"):
        await run_transfers(env, check, [Transfer(False, model.BY_NAME[name].offset) for _ in range(6)],
                            f"repeated reads of {name}")
    pairs = [("LIM_PL1", "LIM_PL2"), ("LEAK[0]", "BUD_CAP[0]"), ("LDO_TARGET[1]", "TSN_SLOPE")]
    for first, second in pairs:
        offsets = [model.BY_NAME[first].offset, model.BY_NAME[second].offset] * 4
        await run_transfers(env, check, [Transfer(False, offset) for offset in offsets], f"{first} and {second}")
    check.finish()


@cocotb.test()
async def write_read_same_register(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(READ_TIMING_SEEDS[1])
    await set_interval(env, check, 65536)
    names = ["INT_ENABLE", "PWE_LEAK_AXIS", "TSN_HOT_SET", "LIM_PL1", "LIM_THERMAL_KI", "SEQ_REQUEST[4]",
             "SEQ_ACK_TIMEOUT", "DRP_HOLD", "DDT_TIMING[3]", "DDT_DETECT[2]", "VTR_TARGET[5]", "VTR_WINDOW[0]",
             "LDO_CTRL[2]", "LDO_LIMIT[7]", "LDO_TARGET[0]", "LDO_LOOP[4]", "LEAK[0]", "LEAK[63]",
             "BUD_WEIGHT[3]", "BUD_CAP[8]", "BUD_FLOOR[0]", "PWE_INTERVAL", "PWE_TICK"]
    names = [name for name in names if name in model.BY_NAME]
    if len(names) < 20:
        check.fail(f"only {len(names)} of the chosen registers are in the map")

    for name in names:
        reg = model.BY_NAME[name]
        first, second = quiet_value(generator, reg), quiet_value(generator, reg)
        await check.write(reg.offset, quiet_value(generator, reg))

        # write then read, read then write, read after a refused write
        transfers = [
            Transfer(True, reg.offset, first),
            Transfer(False, reg.offset),
            Transfer(False, reg.offset),
            Transfer(True, reg.offset, second),
            Transfer(False, reg.offset),
            Transfer(True, reg.offset, first, strobe=0x7),
            Transfer(False, reg.offset),
            Transfer(True, reg.offset, MASK32 ^ second, strobe=0x0),
            Transfer(False, reg.offset),
        ]
        await run_transfers(env, check, transfers, f"{name} back to back")

    # range checks refuse a write on its data, and the read after it returns the old value
    refused = [("DDT_DETECT[1]", 0x0000_0009), ("VTR_TARGET[3]", 0x0000_10FF), ("VTR_WINDOW[6]", 0x0000_0000),
               ("LDO_TARGET[5]", ldo_target(0x81, 0x80)), ("LDO_LOOP[2]", ldo_loop(0, 8, 32, 4))]
    for name, value in refused:
        if name not in model.BY_NAME:
            continue
        reg = model.BY_NAME[name]
        if check.registers.write_error(reg.offset, 0xF, value) is None:
            check.fail(f"the model accepts 0x{value:08X} in {name}, so the refused case is lost")
        await run_transfers(env, check, [Transfer(False, reg.offset), Transfer(True, reg.offset, value),
                                         Transfer(False, reg.offset)], f"{name} refused on range")

    # a refused write to a read-only word between two reads
    for name in ("ID", "LDO_CORE[9]", "LDO_BACKOFFS[3]"):
        reg = model.BY_NAME[name]
        await run_transfers(env, check, [Transfer(False, reg.offset), Transfer(True, reg.offset, MASK32),
                                         Transfer(False, reg.offset)], f"{name} refused as read-only")

    # the same pairs with an idle cycle between them
    for name in names[::3]:
        reg = model.BY_NAME[name]
        transfers = [Transfer(True, reg.offset, quiet_value(generator, reg), gap=1), Transfer(False, reg.offset, gap=1),
                     Transfer(True, reg.offset, quiet_value(generator, reg), gap=2), Transfer(False, reg.offset, gap=1)]
        await run_transfers(env, check, transfers, f"{name} with idle cycles")
    check.finish()


@cocotb.test()
async def refused_reads(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(READ_TIMING_SEEDS[2])
    await set_interval(env, check, 65536)
    await check.write("LIM_PL1", 0x4321)
    await check.write("LDO_LOOP[3]", 0x1020_3045)

    spares = sorted(set(SPEC_HOLES) | set(holes(generator, 24)))
    mapped = [address for address in spares if model.is_mapped(address)]
    if mapped:
        check.fail(f"holes mapped by the model: {[hex(address) for address in mapped]}")

    # through the port driver
    for address in spares:
        seen = await check.read(address)
        if not seen.error or seen.rdata != 0 or seen.waits != 0:
            check.fail(f"read of hole 0x{address:04X}: PSLVERR {int(seen.error)}, 0x{seen.rdata & MASK32:08X}, "
                       f"{seen.waits} wait states; expected an error, zero and no wait state")

    # back to back between register reads, and with unaligned addresses
    transfers = []
    for address in spares:
        transfers += [Transfer(False, regmap.PMC_LIM_PL1), Transfer(False, address | generator.randrange(4)),
                      Transfer(False, model.BY_NAME["LDO_LOOP[3]"].offset)]
    transfers += [Transfer(False, address) for address in spares]
    await run_transfers(env, check, transfers, "refused reads back to back")
    for transfer in transfers:
        if transfer.error == 1 and transfer.done != transfer.setup + 1:
            check.fail(f"refused {transfer} set up in cycle {transfer.setup} completed in {transfer.done}")
    check.finish()


@cocotb.test()
async def table_bus_reads(dut):
    env, check, _ = await bring_up(dut)
    generator = random.Random(READ_TIMING_SEEDS[0] + 10)
    await set_interval(env, check, 65536)

    # P-state table of one domain and the coefficients of one cluster, no commit
    domain, cluster = 3, 5
    for entry in range(regmap.NUM_PSTATES):
        await check.write(regmap.PMC_PSTATE_W0(domain, entry), generator.getrandbits(32))
        await check.write(regmap.PMC_PSTATE_W1(domain, entry), generator.getrandbits(32))
    coefficients = [regmap.PMC_COEF(core, event) for core in range(8 * cluster, 8 * cluster + 8)
                    for event in range(0, regmap.NUM_EVENTS, 3)]
    for address in coefficients:
        await check.write(address, generator.getrandbits(32))
    monitors = [regmap.PMC_MON_OFFSET(m) for m in range(0, regmap.NUM_MONITORS, 9)]
    sensors = [regmap.PMC_SENSOR_CAL(s) for s in range(0, regmap.NUM_SENSORS, 11)]
    for address in monitors + sensors:
        await check.write(address, generator.getrandbits(32))
    for point in range(regmap.NUM_LEAK_POINTS):
        await check.write(f"LEAK[{point}]", generator.getrandbits(16))

    # through the port driver, one at a time
    pstate = [regmap.PMC_PSTATE_W0(domain, entry) + 4 * word
              for entry in range(regmap.NUM_PSTATES) for word in (0, 1)]
    for address in pstate + coefficients + monitors + sensors:
        await check.read(address)

    # back to back, alone and between register reads
    table_words = pstate[:16] + coefficients[:16] + monitors + sensors
    generator.shuffle(table_words)
    await run_transfers(env, check, [Transfer(False, address) for address in table_words], "table words back to back")
    transfers = []
    for address in table_words:
        transfers += [Transfer(False, address), Transfer(False, regmap.PMC_LEAK(address >> 2 & 0x3F)),
                      Transfer(False, regmap.PMC_GLB_ID)]
    await run_transfers(env, check, transfers, "table words between registers")

    # the wait states of every table read, against the window of the specification
    waits = [transfer.done - transfer.setup - 1 for transfer in transfers if apb_timing.over_table_bus(transfer.address)]
    LOG.info("table-bus reads: %d, wait states %d to %d", len(waits), min(waits), max(waits))

    # a refused table write never reaches the bus and ends in its first access cycle
    refused = [Transfer(True, pstate[5], 0x1234, strobe=0x3), Transfer(False, pstate[5]),
               Transfer(True, coefficients[2], 0x55, strobe=0xE), Transfer(False, coefficients[2]),
               Transfer(True, regmap.PMC_PSTATE_W0(9, 0), 0x77), Transfer(False, regmap.PMC_PSTATE_W0(9, 0))]
    await run_transfers(env, check, refused, "refused table accesses")
    check.finish()


async def reset_kind(env: TopEnv, kind: str, in_reset=None) -> int:
    """Run one of the testbench's resets; in_reset() is called once rst_ni is low. Returns cycle 0."""
    clock_reset = env.clock_reset
    if kind == "reset":
        fired = [False]

        def listener(asserted: bool) -> None:
            if asserted and not fired[0] and in_reset is not None:
                fired[0] = True
                in_reset()
        clock_reset.on_reset(listener)
        cycle0 = await clock_reset.reset()
        fired[0] = True
        return cycle0

    phase = {"release_reset": None, "begin_release": 2200, "begin_release_early": 150}.get(kind)
    await clock_reset.assert_reset(phase)
    if in_reset is not None:
        in_reset()
    await env.cycles(5)
    if kind == "release_reset":
        return await clock_reset.release_reset()
    await RisingEdge(env.dut.clk_i)
    await Timer(200 if kind == "begin_release_early" else 2000, unit="ps")
    cycle0 = clock_reset.begin_release()
    await clock_reset.to_cycle(cycle0)
    return cycle0


def hold_access(dut, address: int, write: bool, data: int = 0) -> None:
    """PSEL and PENABLE high, so the access is still there when reset ends."""
    dut.psel_i.value = 1
    dut.penable_i.value = 1
    dut.pwrite_i.value = int(write)
    dut.paddr_i.value = address
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF if write else 0


async def finish_held(env: TopEnv, limit: int = 16) -> tuple[int, int, int]:
    """Wait for PREADY on the access held through reset; returns completion cycle, PSLVERR and PRDATA."""
    dut = env.dut
    for _ in range(limit):
        await FallingEdge(dut.clk_i)
        if not env.clock_reset.in_reset and as_int(dut.pready_o) == 1:
            result = (env.cycle, as_int(dut.pslverr_o), as_int(dut.prdata_o))
            await RisingEdge(dut.clk_i)
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            dut.pwrite_i.value = 0
            return result
    raise AssertionError("access held through reset never completed")


def expect_first_access(check: Checker, label: str, transfer: Transfer, result: tuple[int, int, int],
                        cycle0: int) -> None:
    """An access captured in cycle 0 after reset against the model."""
    transfer.done, transfer.error, transfer.rdata = result
    transfer.setup = cycle0
    expect_transfer(check, transfer, label)


WRITE_IN_CYCLE0 = 0x0000_2468
RESET_KINDS = ("reset", "release_reset", "begin_release", "begin_release_early")
FIRST_CASES = ("setup in cycle 0", "read held", "write held")


def first_transfer(case: str) -> Transfer:
    if case == "write held":
        return Transfer(True, regmap.PMC_LIM_PL2, WRITE_IN_CYCLE0)
    return Transfer(False, regmap.PMC_LIM_PL1)


async def first_access_after_bring_up(dut, case: str) -> None:
    env = TopEnv(dut)
    check = Checker(env, model.RegisterModel())
    transfer = first_transfer(case)
    if case == "setup in cycle 0":
        cycle0 = await env.start()
        result = await raw_apb(env, cycle0, transfer.address, transfer.write, transfer.data)
    else:
        # held from time zero, so cycle 0 is the capture cycle
        hold_access(dut, transfer.address, transfer.write, transfer.data)
        cycle0 = await env.start()
        result = await finish_held(env)
    expect_first_access(check, f"bring-up reset, {case}", transfer, result, cycle0)
    await env.cycles(4)
    await check.read("LIM_PL1")
    await check.read("LIM_PL2")
    check.finish()


@cocotb.test()
async def bring_up_read_in_cycle_zero(dut):
    await first_access_after_bring_up(dut, "setup in cycle 0")


@cocotb.test()
async def bring_up_read_held(dut):
    await first_access_after_bring_up(dut, "read held")


@cocotb.test()
async def bring_up_write_held(dut):
    await first_access_after_bring_up(dut, "write held")


@cocotb.test()
async def first_access_after_every_reset(dut):
    env, check, _ = await bring_up(dut)
    for kind in RESET_KINDS:
        for case in FIRST_CASES:
            # move both words off their reset values first
            await check.write("LIM_PL1", 0x1357)
            await check.write("LIM_PL2", 0x0ACE)
            await check.read("LIM_PL1")
            transfer = first_transfer(case)
            async with env.apb.reserved():
                await env.apb.idle()
                if case == "setup in cycle 0":
                    cycle0 = await reset_kind(env, kind)
                    result = await raw_apb(env, cycle0, transfer.address, transfer.write, transfer.data)
                else:
                    cycle0 = await reset_kind(env, kind, lambda: hold_access(dut, transfer.address, transfer.write,
                                                                             transfer.data))
                    result = await finish_held(env)
                check.registers.reset()
                expect_first_access(check, f"{kind}, {case}", transfer, result, cycle0)
            await env.cycles(4)
            await check.read("LIM_PL1")
            await check.read("LIM_PL2")
    check.finish()


# =============================================================================
# Input handshakes in reset
# =============================================================================

HANDSHAKE_SEED = 62
RESET_LOW_MAX = 6
CYCLES_AFTER_RELEASE = 4
RECORDS_IN_RESET = 3

# rst_ni falls this long after an edge, so the sample of that cycle already sees the reset
RESET_PHASE_PS = 200

# offered input and the ready that must stay low while the internal reset is asserted
HANDSHAKES_IN_RESET = (
    ("sbx_rx_tvalid_i", "sbx_rx_tready_o"),
    ("tlm_tvalid_i",    "tlm_tready_o"),
    ("ths_tvalid_i",    "ths_tready_o"),
    ("psel_i",          "pready_o"),
)
SBX_STATUS_SOCKET_MASK = 0x3
SBX_STATUS_COUNT_MASK = 0x7


async def offer_exchange_beats(env: TopEnv, generator: random.Random, first: int, last: list) -> None:
    """A beat with random data on the exchange input in every cycle from first to last[0]."""
    dut = env.dut
    await env.clock_reset.to_cycle(first)
    while last[0] is None or env.cycle <= last[0]:
        dut.sbx_rx_tvalid_i.value = 1
        dut.sbx_rx_tdata_i.value = generator.getrandbits(64)
        await env.clock_reset.to_cycle(env.cycle + 1)
    dut.sbx_rx_tvalid_i.value = 0
    dut.sbx_rx_tdata_i.value = 0


def offered(traces: dict, valid: str, cycle: int) -> bool:
    if valid == "psel_i":
        return traces["psel_i"].values.get(cycle) == 1 and traces["penable_i"].values.get(cycle) == 1
    return traces[valid].values.get(cycle) == 1


def check_handshakes(check: Checker, traces: dict, label: str, asserted: int, cycle0: int) -> None:
    """Every offered transfer refused while the internal reset is asserted, the exchange input ready from cycle 0."""
    for cycle in range(asserted, cycle0):
        phase = "rst_ni low" if cycle < cycle0 - RELEASE_EDGES else "rst_ni high, release still in the synchronizer"
        where = f"cycle {cycle - cycle0} ({phase})"
        for valid, ready in HANDSHAKES_IN_RESET:
            seen = traces[ready].values.get(cycle)
            if not offered(traces, valid, cycle):
                check.fail(f"{label}: testbench offered nothing on {valid} in {where}")
            elif seen != 0:
                check.fail(f"{label}: {ready} = {seen} in {where} with {valid} high, expected 0 while the "
                           f"internal reset is asserted")
        seen = traces["sbx_tx_tvalid_o"].values.get(cycle)
        if seen != 0:
            check.fail(f"{label}: sbx_tx_tvalid_o = {seen} in {where}, expected 0 while the internal reset is asserted")

    for cycle in range(cycle0, cycle0 + CYCLES_AFTER_RELEASE + 1):
        seen = traces["sbx_rx_tready_o"].values.get(cycle)
        if not offered(traces, "sbx_rx_tvalid_i", cycle):
            check.fail(f"{label}: testbench offered no exchange beat in cycle {cycle - cycle0}")
        elif seen != 1:
            check.fail(f"{label}: sbx_rx_tready_o = {seen} in cycle {cycle - cycle0} with sbx_rx_tvalid_i high, "
                       f"expected 1 from cycle 0")

    # the stream sources waited through reset, so each takes its first transfer in cycle 0
    for valid, ready in (("tlm_tvalid_i", "tlm_tready_o"), ("ths_tvalid_i", "ths_tready_o")):
        seen = traces[ready].values.get(cycle0)
        if not offered(traces, valid, cycle0):
            check.fail(f"{label}: testbench offered nothing on {valid} in cycle 0")
        elif seen != 1:
            check.fail(f"{label}: {ready} = {seen} in cycle 0 with {valid} high, expected 1")


async def handshakes_in_reset(dut, count: int) -> None:
    generator = random.Random(HANDSHAKE_SEED + count)
    socket = generator.randrange(count)
    beats = random.Random(generator.getrandbits(32))
    env = TopEnv(dut)

    # straps from before the first reset
    dut.sbx_count_i.value = count
    dut.sbx_socket_i.value = socket
    await env.start()
    check = Checker(env, model.RegisterModel())
    names = [name for pair in HANDSHAKES_IN_RESET for name in pair] + ["penable_i", "sbx_tx_tvalid_o"]
    traces = {name: env.trace(name) for name in names}

    status = await env.apb.read(regmap.PMC_SBX_STATUS)
    straps = (status.rdata >> regmap.PMC_SBX_STATUS_SOCKET_LSB & SBX_STATUS_SOCKET_MASK,
              status.rdata >> regmap.PMC_SBX_STATUS_COUNT_LSB & SBX_STATUS_COUNT_MASK)
    if status.error or straps != (socket, count):
        check.fail(f"SBX_STATUS 0x{status.rdata & MASK32:08X} shows socket and count {straps}, "
                   f"straps are {(socket, count)}")

    # every reset length once, in a drawn order
    transfer = first_transfer("read held")
    for round_index, low in enumerate(generator.sample(range(1, RESET_LOW_MAX + 1), RESET_LOW_MAX)):
        label = f"count {count} socket {socket}, rst_ni low for {low} cycle{'s' if low > 1 else ''}"
        LOG.info("round %d: %s", round_index, label)
        await check.write("LIM_PL1", 0x1357)
        await check.write("SBX_CTRL", regmap.PMC_SBX_CTRL_ENABLE)

        # a member's JOIN waits on the output when reset comes
        if count > 1:
            dut.sbx_tx_tready_i.value = 0
        await env.cycles(32)

        async with env.apb.reserved():
            await env.apb.idle()
            start = env.cycle + 1
            await env.clock_reset.to_cycle(start)

            # records waiting from the first reset cycle
            for _ in range(RECORDS_IN_RESET):
                env.telemetry.send_nowait(generator.randrange(regmap.NUM_CORES), 0,
                                          [generator.getrandbits(12) for _ in range(16)])
                env.thermal.send_nowait(generator.randrange(regmap.NUM_SENSORS), generator.randint(0x200, 0x300))
            last = [None]
            offer = cocotb.start_soon(offer_exchange_beats(env, beats, start + 1, last))

            await env.clock_reset.assert_reset(RESET_PHASE_PS)
            asserted = env.cycle
            hold_access(dut, transfer.address, transfer.write, transfer.data)
            await env.cycles(low - 1)
            cycle0 = await env.clock_reset.release_reset()
            last[0] = cycle0 + CYCLES_AFTER_RELEASE
            result = await finish_held(env)
            check.registers.reset()
            expect_first_access(check, label, transfer, result, cycle0)

        await offer
        await env.telemetry.idle()
        await env.thermal.idle()
        dut.sbx_tx_tready_i.value = 1
        await env.cycles(8)

        if cycle0 - asserted != low + RELEASE_EDGES:
            check.fail(f"{label}: {cycle0 - asserted} reset cycles, expected {low + RELEASE_EDGES}")
        if count > 1 and socket != 0 and traces["sbx_tx_tvalid_o"].values.get(asserted - 1) != 1:
            check.fail(f"{label}: no JOIN waiting on sbx_tx_tvalid_o before reset after SBX_CTRL.ENABLE was set")
        check_handshakes(check, traces, label, asserted, cycle0)
        await check.read("LIM_PL1")
        await check.read("SBX_CTRL")
    check.finish()


@cocotb.test()
async def handshakes_in_reset_one_socket(dut):
    await handshakes_in_reset(dut, 1)


@cocotb.test()
async def handshakes_in_reset_two_sockets(dut):
    await handshakes_in_reset(dut, 2)


@cocotb.test()
async def handshakes_in_reset_four_sockets(dut):
    await handshakes_in_reset(dut, 4)


def random_transfer(generator: random.Random, pool: list[model.Register], spares: list[int]) -> Transfer:
    gap = 0 if generator.random() < 0.4 else generator.randint(1, IDLE_GAP_MAX)
    choice = generator.random()
    if choice < 0.08:
        return Transfer(generator.random() < 0.5, generator.choice(spares) | generator.randrange(4),
                        generator.getrandbits(32), gap=gap)
    reg = generator.choice(pool)
    if choice < 0.5:
        return Transfer(False, reg.offset | generator.randrange(4), gap=gap)
    strobe = 0xF if generator.random() < 0.85 else generator.randrange(0xF)
    return Transfer(True, reg.offset, quiet_value(generator, reg), strobe=strobe, gap=gap)


@cocotb.test()
async def random_spacing(dut):
    env, check, _ = await bring_up(dut)
    await set_interval(env, check, 65536)
    filler = random.Random(READ_TIMING_SEEDS[1] + 10)
    tables = await fill_table_words(check, filler)
    for point in range(regmap.NUM_LEAK_POINTS):
        await check.write(f"LEAK[{point}]", filler.getrandbits(16))
    pool = quiet_registers() + still_registers() + tables
    spares = sorted(set(SPEC_HOLES) | set(holes(filler, 32)))

    total = 0
    for seed in READ_TIMING_SEEDS:
        generator = random.Random(seed)
        for block in range(4):
            transfers = [random_transfer(generator, pool, spares) for _ in range(RANDOM_TRANSFERS // 4)]
            await run_transfers(env, check, transfers, f"seed {seed} block {block}")
            total += len(transfers)
        kinds = {"reads": 0, "writes": 0, "refused": 0, "held": 0}
        for transfer in transfers:
            kinds["writes" if transfer.write else "reads"] += 1
            kinds["refused"] += transfer.error == 1
            kinds["held"] += transfer.gap == 0
        LOG.info("seed %d, last block: %s", seed, kinds)
    if total < 600:
        check.fail(f"only {total} random transfers")

    # every quiet word once more after the traffic
    for reg in quiet_registers():
        await check.read(reg.offset)
    check.finish()
