import cocotb
from cocotb.triggers import ClockCycles

from tb.counters import (EWMA_SHIFT, FAIL_THRESHOLD, HYSTERESIS, PROBE_INTERVAL, PROBES,
                         UNREACHABLE, class_counter, path_counter)
from tb.env import Env
from tb.regs import OKAY, SLVERR, Regs

# The narrow build, so that the time-valued limits follow stamp_w = 20
RCC_BUILD = "narrow"

STAMP_W = 20
TIME_LIMIT = 1 << (STAMP_W - 2)
WORD = (1 << 32) - 1
MTU_RESET = 4096

# GLOBAL PARAMETERS
# address, name, reset, lowest legal, highest legal, illegal values
GLOBAL = [
    (0x001C, "IRQ_ENABLE", 0, 0, 7, [8, 0x80000000, WORD]),
    (0x0020, "MTU", 4096, 64, 9216, [0, 63, 9217, WORD]),
    (0x0024, "UNREACH_RETRY", 4096, 1, TIME_LIMIT, [0, TIME_LIMIT + 1, WORD]),
    (0x0028, "FLOWLET_GAP", 2048, 1, TIME_LIMIT, [0, TIME_LIMIT + 1, WORD]),
    (EWMA_SHIFT, "EWMA_SHIFT", 3, 1, 8, [0, 9, 15, 0x13, WORD]),
    (HYSTERESIS, "HYSTERESIS", 16, 0, (1 << 20) - 1, [1 << 20, WORD]),
    (FAIL_THRESHOLD, "FAIL_THRESHOLD", 3, 1, 15, [0, 16, 0x21, WORD]),
    (PROBE_INTERVAL, "PROBE_INTERVAL", 4500, 1, TIME_LIMIT, [0, TIME_LIMIT + 1, WORD]),
    (0x003C, "DOWNLINK_RATE", 0xDE000000, 256, WORD, [0, 255]),
    (0x0040, "CMD_FLOW", 0, 0, 0xFFFF, [0x10000, WORD]),
    (0x0044, "CMD_ARGS", 0, 0, 0x7FF, [0x800, WORD]),
    (0x0048, "CMD_DEST", 0, 0, 0xFFFF, [0x10000, WORD]),
    (0x004C, "CMD_RATE", 0, 0, WORD, []),
    (0x0058, "DOWNLINK_BURST", 8192, MTU_RESET, 1 << 20, [0, MTU_RESET - 1, (1 << 20) + 1]),
    (0x005C, "GRANT_INTERVAL", 0x00012735, 0, WORD, []),
]

# CLASS PARAMETERS
# offset, name, reset, lowest legal, highest legal, illegal values; RATE_MIN,
# RATE_MAX, RTO_MIN and RTO_MAX are checked against each other below
CLASS = [
    (0x04, "QUANTUM", 4096, MTU_RESET, 65535, [0, MTU_RESET - 1, 65536, WORD]),
    (0x08, "BDP", 1048576, 0, 1 << 30, [(1 << 30) + 1, WORD]),
    (0x0C, "MAX_LAG", 65536 if 65536 <= TIME_LIMIT else TIME_LIMIT, 0, TIME_LIMIT,
     [TIME_LIMIT + 1, WORD]),
    (0x10, "TARGET_DELAY", 6750, 1, (1 << 24) - 1, [0, 1 << 24, WORD]),
    (0x14, "MD_SHIFT", 2, 1, 8, [0, 9, 0x12, WORD]),
    (0x18, "AI_RATE", 0x00010000, 0, WORD, []),
    (0x1C, "AI_WINDOW", 64, 0, 65535, [65536, WORD]),
    (0x28, "WINDOW_MAX", 2097152, MTU_RESET, 1 << 30, [0, MTU_RESET - 1, (1 << 30) + 1]),
    (0x34, "GRANT_LIMIT", 1048576, MTU_RESET, 1 << 30, [0, MTU_RESET - 1, (1 << 30) + 1]),
    (0x38, "GRANT_TIMEOUT", 90000, 1, TIME_LIMIT, [0, TIME_LIMIT + 1, WORD]),
]
RATE_MIN, RATE_MAX, RTO_MIN, RTO_MAX = 0x20, 0x24, 0x2C, 0x30
MODE = 0x00


async def expect_write(env, address, name, value, want_resp, want_value):
    resp = await env.regs.write(address, value)
    seen = await env.regs.rd(address)
    if resp != want_resp or seen != want_value:
        env.scoreboard.error(f"{name} ({address:#06x}) write {value:#x}: resp {int(resp)}, "
                             f"reads {seen:#x}; expected resp {int(want_resp)}, reads "
                             f"{want_value:#x}")


async def check_range(env, address, name, reset, low, high, illegal):
    seen = await env.regs.rd(address)
    if seen != reset:
        env.scoreboard.error(f"{name} ({address:#06x}) resets to {seen:#x}, expected {reset:#x}")
    for value in (low, high):
        await expect_write(env, address, name, value, OKAY, value)
    for value in illegal:
        await expect_write(env, address, name, value, SLVERR, high)
    await expect_write(env, address, name, reset, OKAY, reset)


@cocotb.test()
async def test_parameter_ranges(dut):
    """Every parameter register: both ends of its range taken, every value outside refused."""
    env = Env(dut, seed=41, cycle_budget=80000)
    await env.reset(wait_init=False)
    for row in GLOBAL:
        await check_range(env, *row)
    for cls in (0, 3, 7):
        for offset, name, reset, low, high, illegal in CLASS:
            await check_range(env, Regs.cls_reg(cls, offset), f"class {cls} {name}", reset, low,
                              high, illegal)

        # MODE: reserved bits refused, a 0 field keeps its reset value
        mode = Regs.cls_reg(cls, MODE)
        await expect_write(env, mode, f"class {cls} MODE", 0x6, OKAY, 0x6)
        await expect_write(env, mode, f"class {cls} MODE", 0x10, SLVERR, 0x6)
        await expect_write(env, mode, f"class {cls} MODE", 0x2, OKAY, 0xE)
        await expect_write(env, mode, f"class {cls} MODE", 0x4, OKAY, 0x5)
        await expect_write(env, mode, f"class {cls} MODE", 0xD, OKAY, 0xD)

        # RATE_MIN and RATE_MAX bound each other
        rate_min, rate_max = Regs.cls_reg(cls, RATE_MIN), Regs.cls_reg(cls, RATE_MAX)
        await expect_write(env, rate_min, "RATE_MIN", 255, SLVERR, 0x00010000)
        await expect_write(env, rate_min, "RATE_MIN", 256, OKAY, 256)
        await expect_write(env, rate_max, "RATE_MAX", 255, SLVERR, 0xDE000000)
        await expect_write(env, rate_max, "RATE_MAX", 256, OKAY, 256)
        await expect_write(env, rate_min, "RATE_MIN", 257, SLVERR, 256)
        await expect_write(env, rate_max, "RATE_MAX", WORD, OKAY, WORD)
        await expect_write(env, rate_min, "RATE_MIN", WORD, OKAY, WORD)
        await expect_write(env, rate_max, "RATE_MAX", WORD - 1, SLVERR, WORD)
        await expect_write(env, rate_min, "RATE_MIN", 0x00010000, OKAY, 0x00010000)
        await expect_write(env, rate_max, "RATE_MAX", 0xDE000000, OKAY, 0xDE000000)

        # RTO_MIN and RTO_MAX bound each other; RTO_MAX resets clamped to the time limit
        rto_min, rto_max = Regs.cls_reg(cls, RTO_MIN), Regs.cls_reg(cls, RTO_MAX)
        max_reset = min(4500000, TIME_LIMIT)
        seen = await env.regs.rd(rto_max)
        if seen != max_reset:
            env.scoreboard.error(f"class {cls} RTO_MAX resets to {seen}, expected {max_reset}")
        await expect_write(env, rto_min, "RTO_MIN", 0, SLVERR, 45000)
        await expect_write(env, rto_min, "RTO_MIN", max_reset + 1, SLVERR, 45000)
        await expect_write(env, rto_max, "RTO_MAX", 44999, SLVERR, max_reset)
        await expect_write(env, rto_max, "RTO_MAX", TIME_LIMIT + 1, SLVERR, max_reset)
        await expect_write(env, rto_max, "RTO_MAX", 45000, OKAY, 45000)
        await expect_write(env, rto_min, "RTO_MIN", 45001, SLVERR, 45000)
        await expect_write(env, rto_min, "RTO_MIN", 1, OKAY, 1)
        await expect_write(env, rto_max, "RTO_MAX", 1, OKAY, 1)
        await expect_write(env, rto_max, "RTO_MAX", TIME_LIMIT, OKAY, TIME_LIMIT)
        await expect_write(env, rto_min, "RTO_MIN", TIME_LIMIT, OKAY, TIME_LIMIT)
        await expect_write(env, rto_min, "RTO_MIN", 45000, OKAY, 45000)
        await expect_write(env, rto_max, "RTO_MAX", max_reset, OKAY, max_reset)
    env.finish()


@cocotb.test()
async def test_mtu_bounds(dut):
    """Ranges that start at MTU follow the MTU in force at the write."""
    env = Env(dut, seed=42, cycle_budget=40000)
    await env.reset(wait_init=False)
    await expect_write(env, Regs.MTU, "MTU", 1500, OKAY, 1500)
    checks = [(Regs.cls_reg(2, 0x04), "QUANTUM", 4096), (0x0058, "DOWNLINK_BURST", 8192),
              (Regs.cls_reg(2, 0x28), "WINDOW_MAX", 2097152),
              (Regs.cls_reg(2, 0x34), "GRANT_LIMIT", 1048576)]
    for address, name, reset in checks:
        await expect_write(env, address, name, 1500, OKAY, 1500)
        await expect_write(env, address, name, 1499, SLVERR, 1500)
        await expect_write(env, address, name, reset, OKAY, reset)
    await expect_write(env, Regs.MTU, "MTU", 4096, OKAY, 4096)
    env.finish()


@cocotb.test()
async def test_first_cycle_path_registers(dut):
    """Path registers and counters answer an access offered in the first cycle after reset."""
    env = Env(dut, seed=43, cycle_budget=40000, raw_axil=True)
    access = env.regs.access
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    access.offer_write(FAIL_THRESHOLD, 7)
    dut.rst_n.value = 1
    env.in_reset = False
    resp = await access.write(FAIL_THRESHOLD, 7, offered=True)
    value, _ = await access.read(FAIL_THRESHOLD)
    if resp != OKAY or value != 7:
        env.scoreboard.error(f"FAIL_THRESHOLD write in the first cycle: resp {resp}, "
                             f"reads {value}")

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    access.offer_read(UNREACHABLE)
    dut.rst_n.value = 1
    value, resp = await access.read(UNREACHABLE, offered=True)
    if resp != OKAY or value != 0:
        env.scoreboard.error(f"unreachable counter read in the first cycle: {value:#x} "
                             f"resp {resp}")
    # The write before the second reset is gone
    value, _ = await access.read(FAIL_THRESHOLD)
    if value != 3:
        env.scoreboard.error(f"FAIL_THRESHOLD reads {value} after reset, expected 3")
    for address in (PROBES, path_counter(9, "decisions"), path_counter(15, "failures"),
                    class_counter(4, "bytes")):
        for word in (address, address + 4):
            value, resp = await access.read(word)
            if value != 0 or resp != OKAY:
                env.scoreboard.error(f"counter word {word:#06x} reads {value:#x} after reset")
    await env.wait_init()
    env.finish()
