import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.desc import Drop, Mode, Policy
from tb.env import Env
from tb.regs import OKAY, SLVERR, Regs

RESET_VALUES = {
    Regs.ID: Regs.ID_VALUE,
    Regs.VERSION: Regs.VERSION_VALUE,
    Regs.IRQ_STATUS: 0,
    Regs.IRQ_ENABLE: 0,
    Regs.MTU: 4096,
    Regs.UNREACH: 4096,
    Regs.FLOWLET_GAP: 2048,
    Regs.CMD_FLOW: 0,
    Regs.CMD_ARGS: 0,
    Regs.CMD_DEST: 0,
    Regs.CMD_RATE: 0,
    Regs.CMD_OP: 0,
    Regs.CMD_STATUS: 0,
    Regs.CTRL: 0,
    Regs.FB_LAT_MAX: 0,
}
# Registers of units built later exist now with their resets and ranges.
LATER = {0x002C: 3, 0x0030: 16, 0x0034: 3, 0x0038: 4500, 0x003C: 0xDE000000, 0x0058: 8192,
         0x005C: 0x00012735}
CLASS_LATER = {0x10: 6750, 0x14: 2, 0x18: 0x00010000, 0x1C: 64, 0x20: 0x00010000,
               0x24: 0xDE000000, 0x28: 2097152, 0x2C: 45000, 0x30: 4500000, 0x34: 1048576,
               0x38: 90000}
CLASS_RESET = {
    Regs.CLS_MODE: int(Mode.PULL) | (int(Policy.FIXED) << 2),
    Regs.CLS_QUANTUM: 4096,
    Regs.CLS_BDP: 1048576,
    Regs.CLS_MAX_LAG: 65536,
}
UNMAPPED = (0x0064, 0x007C, 0x0400, 0x0FFC, 0x11F8, 0x4000, 0xFFFC)


@cocotb.test()
async def test_reset_values(dut):
    """ID, VERSION and every register's reset value, counters zero, unmapped reads."""
    env = Env(dut, seed=1, cycle_budget=40000)
    await env.reset()
    regs = env.regs
    status = await regs.rd(Regs.STATUS)
    assert status & 1, f"STATUS {status:#x}: init done not set"
    assert not status & 2, f"STATUS {status:#x}: command busy after init"
    for address, want in RESET_VALUES.items():
        seen = await regs.rd(address)
        if seen != want:
            env.scoreboard.error(f"register {address:#06x} resets to {seen:#x}, expected {want:#x}")
    for class_index in range(8):
        for offset, want in CLASS_RESET.items():
            seen = await regs.rd(Regs.cls_reg(class_index, offset))
            if seen != want:
                env.scoreboard.error(f"class {class_index} register {offset:#x} resets to "
                                     f"{seen:#x}, expected {want:#x}")
    for address, want in LATER.items():
        seen = await regs.rd(address)
        if seen != want:
            env.scoreboard.error(f"register {address:#06x} resets to {seen:#x}, expected {want:#x}")
    for offset, want in CLASS_LATER.items():
        seen = await regs.rd(Regs.cls_reg(3, offset))
        if seen != want:
            env.scoreboard.error(f"class register {offset:#x} resets to {seen:#x}, "
                                 f"expected {want:#x}")
    for word in range(32):
        seen = await regs.rd(Regs.CMD_DATA + 4 * word)
        if seen != 0:
            env.scoreboard.error(f"CMD_DATA{word} reads {seen:#x} after reset")
    await regs.check_counters(reasons=list(Drop)[1:])
    for address in UNMAPPED:
        value, resp = await regs.read(address)
        if value != 0 or resp != OKAY:
            env.scoreboard.error(f"unmapped {address:#06x} reads {value:#x} resp {resp}")
    if str(dut.irq.value) != "0":
        env.scoreboard.error("irq asserted after reset")
    env.finish()


@cocotb.test()
async def test_register_access(dut):
    """Read-write registers, refused out-of-range writes, the time base and IRQ_STATUS."""
    env = Env(dut, seed=2, cycle_budget=40000)
    await env.reset()
    regs = env.regs
    error = env.scoreboard.error

    # Read-write values
    for address, value in ((Regs.IRQ_ENABLE, 0x3), (Regs.MTU, 9216), (Regs.MTU, 64),
                           (Regs.MTU, 1500), (Regs.CMD_DEST, 0xBEEF), (Regs.CMD_RATE, 0x1234567),
                           (Regs.CMD_ARGS, 0x7FF), (Regs.UNREACH, 12345),
                           (Regs.FLOWLET_GAP, 1 << 30), (Regs.FLOWLET_GAP, 1)):
        await regs.wr(address, value)
        seen = await regs.rd(address)
        if seen != value:
            error(f"register {address:#06x} wrote {value:#x}, read {seen:#x}")

    # Read-only and later registers ignore writes and answer OKAY
    for address, want in ((Regs.ID, Regs.ID_VALUE), (Regs.VERSION, Regs.VERSION_VALUE),
                          (Regs.CTRL, 0)):
        resp = await regs.write(address, 0x5A5A5A5A)
        seen = await regs.rd(address)
        if resp != OKAY or seen != want:
            error(f"write to read-only {address:#06x}: resp {resp}, reads {seen:#x}")

    # A register of a later unit: legal value taken, out of range refused
    await regs.wr(0x002C, 5)
    resp = await regs.write(0x002C, 9)
    seen = await regs.rd(0x002C)
    if resp != SLVERR or seen != 5:
        error(f"EWMA_SHIFT write 9: resp {resp}, reads {seen} (expected SLVERR, 5)")

    # A 0 written to a class MODE field keeps that field's reset value
    mode_address = Regs.cls_reg(1, Regs.CLS_MODE)
    await regs.wr(mode_address, 0)
    seen = await regs.rd(mode_address)
    if seen != 0xD:
        error(f"class MODE written 0 reads {seen:#x}, expected 0xd")
    for class_index in (0, 5, 7):
        for offset, value in ((Regs.CLS_QUANTUM, 9216), (Regs.CLS_BDP, 65536),
                              (Regs.CLS_MAX_LAG, 1000),
                              (Regs.CLS_MODE, int(Mode.HYBRID) | (int(Policy.SPRAY) << 2))):
            address = Regs.cls_reg(class_index, offset)
            await regs.wr(address, value)
            seen = await regs.rd(address)
            if seen != value:
                error(f"class {class_index} register {offset:#x} wrote {value:#x}, read {seen:#x}")

    # Out-of-range writes are refused and keep the value
    await regs.wr(Regs.MTU, 4096)
    for bad in (0, 63, 9217, 0xFFFFFFFF):
        resp = await regs.write(Regs.MTU, bad)
        seen = await regs.rd(Regs.MTU)
        if resp != SLVERR or seen != 4096:
            error(f"MTU write {bad}: resp {resp}, reads {seen} (expected SLVERR, 4096)")
    quantum = Regs.cls_reg(2, Regs.CLS_QUANTUM)
    await regs.wr(quantum, 8000)
    for bad in (4095, 65536, 0):
        resp = await regs.write(quantum, bad)
        seen = await regs.rd(quantum)
        if resp != SLVERR or seen != 8000:
            error(f"QUANTUM write {bad}: resp {resp}, reads {seen} (expected SLVERR, 8000)")
    resp = await regs.write(quantum, 65535)
    if resp != OKAY:
        error("QUANTUM 65535 refused")

    # Time base: LO stages, HI loads both, reading LO latches HI
    value = 0x0000_0123_FFFF_FF00
    await regs.wr(Regs.TIME_LO, value & 0xFFFFFFFF)
    await regs.wr(Regs.TIME_HI, value >> 32)
    loaded_cycle = env.cycle
    await ClockCycles(dut.clk, 300)
    low = await regs.rd(Regs.TIME_LO)
    low_cycle = env.cycle
    high = await regs.rd(Regs.TIME_HI)
    seen = (high << 32) | low
    elapsed = low_cycle - loaded_cycle
    if not value + elapsed - 8 <= seen <= value + elapsed + 2:
        error(f"TIME reads {seen:#x}, expected about {value + elapsed:#x}")
    # HI read without a LO read returns the latched high word
    await ClockCycles(dut.clk, 10)
    again = await regs.rd(Regs.TIME_HI)
    if again != high:
        error(f"TIME_HI changed without a TIME_LO read: {again:#x} vs {high:#x}")

    # Time-valued global registers: 1 to 2^(stamp_w-2)
    for address in (Regs.UNREACH, Regs.FLOWLET_GAP):
        await regs.wr(address, 500)
        for bad in (0, (1 << (env.model.build.stamp_w - 2)) + 1):
            resp = await regs.write(address, bad)
            seen = await regs.rd(address)
            if resp != SLVERR or seen != 500:
                error(f"register {address:#06x} write {bad}: resp {resp}, reads {seen}")

    # BDP and MAX_LAG ranges
    bdp = Regs.cls_reg(4, Regs.CLS_BDP)
    for good in (0, 1 << 30):
        if await regs.write(bdp, good) != OKAY or await regs.rd(bdp) != good:
            error(f"BDP {good} not taken")
    resp = await regs.write(bdp, (1 << 30) + 1)
    seen = await regs.rd(bdp)
    if resp != SLVERR or seen != 1 << 30:
        error(f"BDP 2^30 + 1: resp {resp}, reads {seen:#x} (expected SLVERR, 2^30)")
    max_lag = Regs.cls_reg(4, Regs.CLS_MAX_LAG)
    limit = 1 << (env.model.build.stamp_w - 2)
    if await regs.write(max_lag, limit) != OKAY or await regs.rd(max_lag) != limit:
        error("MAX_LAG 2^(stamp_w-2) not taken")
    resp = await regs.write(max_lag, limit + 1)
    seen = await regs.rd(max_lag)
    if resp != SLVERR or seen != limit:
        error(f"MAX_LAG 2^(stamp_w-2) + 1: resp {resp}, reads {seen:#x} (expected SLVERR)")

    # IRQ_STATUS is write-one-to-clear; a command error sets bit 1
    await regs.wr(Regs.CMD_FLOW, env.model.build.num_flows)
    await regs.wr(Regs.CMD_OP, 1)
    for _ in range(100):
        status = await regs.rd(Regs.CMD_STATUS)
        if not status & 1:
            break
    if not status & 2:
        error(f"SETUP of an out-of-range flow: CMD_STATUS {status:#x} without error")
    irq_status = await regs.rd(Regs.IRQ_STATUS)
    if not irq_status & 2:
        error(f"IRQ_STATUS {irq_status:#x} after a command error")
    await RisingEdge(dut.clk)
    if str(dut.irq.value) != "1":
        error("irq not asserted with IRQ_ENABLE 3 and a command error pending")
    await regs.wr(Regs.IRQ_STATUS, 0x1)
    if not (await regs.rd(Regs.IRQ_STATUS)) & 2:
        error("IRQ_STATUS bit 1 cleared by writing bit 0")
    await regs.wr(Regs.IRQ_STATUS, 0x2)
    if (await regs.rd(Regs.IRQ_STATUS)) & 2:
        error("IRQ_STATUS bit 1 not cleared by writing one")
    await ClockCycles(dut.clk, 2)
    if str(dut.irq.value) != "0":
        error("irq still asserted after IRQ_STATUS cleared")
    env.finish()


@cocotb.test()
async def test_first_cycle_access(dut):
    """A read and a write offered in the first cycle after reset ends complete correctly."""
    env = Env(dut, seed=3, cycle_budget=40000, raw_axil=True)
    access = env.regs.access
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    access.offer_read(Regs.ID)
    dut.rst_n.value = 1
    env.in_reset = False
    value, resp = await access.read(Regs.ID, offered=True)
    if value != Regs.ID_VALUE or resp != OKAY:
        env.scoreboard.error(f"ID read in the first cycle: {value:#x} resp {resp}")

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    access.offer_write(Regs.IRQ_ENABLE, 0x2)
    dut.rst_n.value = 1
    resp = await access.write(Regs.IRQ_ENABLE, 0x2, offered=True)
    value, _ = await access.read(Regs.IRQ_ENABLE)
    if resp != OKAY or value != 0x2:
        env.scoreboard.error(f"IRQ_ENABLE write in the first cycle: resp {resp}, reads {value:#x}")
    value, _ = await access.read(Regs.VERSION)
    if value != Regs.VERSION_VALUE:
        env.scoreboard.error(f"VERSION reads {value:#x}")
    await env.wait_init()
    env.finish()
