"""Unit tests of the register block: settings with their ranges, counters and interrupts."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.constants import AxiResp

OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)
WORD = (1 << 32) - 1
TIME_BOUND = 1 << 30  # 2^(stamp_w - 2) in the full build
NUM_CLASSES = 8
NUM_PATHS = 16

# Specification, Registers: name, address or class offset, reset, low, high. A
# bound given as a name is that register's value at the time of the write.
GLOBAL_REGS = [
    ("MTU", 0x0020, 4096, 64, 9216),
    ("UNREACH_RETRY", 0x0024, 4096, 1, TIME_BOUND),
    ("FLOWLET_GAP", 0x0028, 2048, 1, TIME_BOUND),
    ("EWMA_SHIFT", 0x002C, 3, 1, 8),
    ("HYSTERESIS", 0x0030, 16, 0, (1 << 20) - 1),
    ("FAIL_THRESHOLD", 0x0034, 3, 1, 15),
    ("PROBE_INTERVAL", 0x0038, 4500, 1, TIME_BOUND),
    ("DOWNLINK_RATE", 0x003C, 0xDE000000, 256, WORD),
    ("DOWNLINK_BURST", 0x0058, 8192, "MTU", 1 << 20),
    ("GRANT_INTERVAL", 0x005C, 0x00012735, 0, WORD),
]

CLASS_REGS = [
    ("QUANTUM", 0x04, 4096, "MTU", 65535),
    ("BDP", 0x08, 1048576, 0, 1 << 30),
    ("MAX_LAG", 0x0C, 65536, 0, TIME_BOUND),
    ("TARGET_DELAY", 0x10, 6750, 1, (1 << 24) - 1),
    ("MD_SHIFT", 0x14, 2, 1, 8),
    ("AI_RATE", 0x18, 0x00010000, 0, WORD),
    ("AI_WINDOW", 0x1C, 64, 0, 65535),
    ("RATE_MIN", 0x20, 0x00010000, 256, "RATE_MAX"),
    ("RATE_MAX", 0x24, 0xDE000000, "RATE_MIN", WORD),
    ("WINDOW_MAX", 0x28, 2097152, "MTU", 1 << 30),
    ("RTO_MIN", 0x2C, 45000, 1, "RTO_MAX"),
    ("RTO_MAX", 0x30, 4500000, "RTO_MIN", TIME_BOUND),
    ("GRANT_LIMIT", 0x34, 1048576, "MTU", 1 << 30),
    ("GRANT_TIMEOUT", 0x38, 90000, 1, TIME_BOUND),
]
CLASS_BASE = 0x0100
CLASS_STRIDE = 0x40
CLS_MODE = 0x00
CLS_MODE_RESET = 0xD

IRQ_STATUS = 0x0018
IRQ_ENABLE = 0x001C
CMD_OP = 0x0050
CMD_STATUS = 0x0054

# Specification, Counters
ACK, NACK, GRANT, CNP, POST = 1, 2, 3, 4, 5
DEC_DATA, DEC_RTS, DEC_PROBE = 0, 1, 2
DUPLICATE = 8
PIPE_REASONS = (5, 6, 7, 8, 9)
INGRESS_REASONS = (1, 2, 3, 4)
CLASS_EV_DROPS = {5: 0x48, 6: 0x50, 7: 0x58, 9: 0x60}


def class_reg(cls, offset):
    return CLASS_BASE + CLASS_STRIDE * cls + offset


class CounterModel:
    """Expected 64-bit counters by address, from the counter tables."""

    def __init__(self):
        self.value = {}

    def add(self, address, amount=1):
        self.value[address] = (self.value.get(address, 0) + amount) & ((1 << 64) - 1)

    def addresses(self):
        every = []
        for cls in range(NUM_CLASSES):
            every += [0x1000 + 0x20 * cls + 8 * k for k in range(4)]
        every += [0x1100 + 8 * r for r in range(1, 10)]
        every += [0x1180 + 8 * k for k in range(7)]
        for path in range(NUM_PATHS):
            every += [0x1200 + 0x20 * path + 8 * k for k in range(4)]
        for cls in range(NUM_CLASSES):
            every += [0x1400 + 0x80 * cls + 8 * k for k in range(16)]
        return every


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 31)
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                    reset_active_level=False)
        self.errors = []
        self.pulses = [name for name in ("ev_valid_i", "dec_valid_i", "grant_valid_i",
                                         "writeoff_valid_i", "rx_drop_valid_i",
                                         "ingress_drop_valid_i", "pipe_drop_valid_i",
                                         "unreach_i", "rto_event_i", "rts_resend_i",
                                         "timeout_valid_i", "path_fail_i")]

    async def start(self):
        dut = self.dut
        # Reset is asserted before the clock's first rising edge, which comes
        # half a period in, whatever the initial values
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
        for name in self.pulses + ["cmd_error_i"]:
            getattr(dut, name).value = 0
        for name in ("ev_cls_i", "ev_kind_i", "ev_mark_i", "dec_cls_i", "dec_path_i",
                     "dec_len_i", "dec_kind_i", "grant_cls_i", "grant_len_i",
                     "writeoff_bytes_i", "ingress_drop_reason_i", "pipe_drop_reason_i",
                     "pipe_drop_cls_i", "rto_cls_i", "timeout_path_i", "path_fail_path_i"):
            getattr(dut, name).value = 0
        dut.ingress_drop_reason_i.value = 1
        dut.pipe_drop_reason_i.value = 5
        dut.ev_kind_i.value = ACK
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 5)

    def error(self, text):
        self.errors.append(text)
        self.dut._log.error(text)

    def finish(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value):
        response = await self.master.write(address, (value & WORD).to_bytes(4, "little"))
        return int(response.resp)

    async def rd(self, address):
        value, resp = await self.read(address)
        if resp != OKAY:
            self.error(f"read of {address:#06x} answered {resp}")
        return value

    async def expect_write(self, name, address, value, taken, keep):
        resp = await self.write(address, value)
        seen = await self.rd(address)
        want_resp = OKAY if taken else SLVERR
        want = value if taken else keep
        if resp != want_resp or seen != want:
            self.error(f"{name} write {value:#x}: resp {resp}, reads {seen:#x} "
                       f"(expected resp {want_resp}, value {want:#x})")
        return seen


async def check_range(bench, name, address, reset, low, high, bound):
    seen = await bench.rd(address)
    if seen != reset:
        bench.error(f"{name} resets to {seen:#x}, expected {reset:#x}")
        return
    low = bound(low)
    high = bound(high)
    value = reset
    if low > 0:
        value = await bench.expect_write(name, address, low - 1, False, value)
    value = await bench.expect_write(name, address, low, True, value)
    value = await bench.expect_write(name, address, high, True, value)
    if high < WORD:
        value = await bench.expect_write(name, address, high + 1, False, value)
        value = await bench.expect_write(name, address, WORD, False, value)
    if low > 0:
        value = await bench.expect_write(name, address, 0, False, value)
    await bench.expect_write(name, address, reset, True, value)


@cocotb.test()
async def test_setting_ranges(dut):
    """Every global and class setting: reset value, both bounds taken, just outside refused."""
    bench = Bench(dut)
    await bench.start()

    def global_bound(value):
        return 4096 if value == "MTU" else value

    for name, address, reset, low, high in GLOBAL_REGS:
        await check_range(bench, name, address, reset, low, high, global_bound)

    offsets = {name: offset for name, offset, _, _, _ in CLASS_REGS}
    resets = {name: reset for name, _, reset, _, _ in CLASS_REGS}
    for cls in (0, 3, 7):
        def class_bound(value, cls=cls):
            if value == "MTU":
                return 4096
            if isinstance(value, str):
                return resets[value]
            return value

        for name, offset, reset, low, high in CLASS_REGS:
            await check_range(bench, f"class {cls} {name}", class_reg(cls, offset), reset, low,
                              high, class_bound)

        # MODE: a 0 in a field keeps that field's reset value, reserved bits refused
        address = class_reg(cls, CLS_MODE)
        if await bench.rd(address) != CLS_MODE_RESET:
            bench.error(f"class {cls} MODE does not reset to {CLS_MODE_RESET:#x}")
        await bench.expect_write(f"class {cls} MODE", address, 0x6, True, CLS_MODE_RESET)
        resp = await bench.write(address, 0x0)
        seen = await bench.rd(address)
        if resp != OKAY or seen != CLS_MODE_RESET:
            bench.error(f"class {cls} MODE written 0: resp {resp}, reads {seen:#x}")
        await bench.expect_write(f"class {cls} MODE", address, 0x1D, False, CLS_MODE_RESET)

    # A bound set by another register follows its new value
    await bench.expect_write("MTU", 0x0020, 9000, True, 4096)
    await bench.expect_write("class 2 QUANTUM", class_reg(2, 0x04), 8999, False, 4096)
    await bench.expect_write("class 2 QUANTUM", class_reg(2, 0x04), 9000, True, 4096)
    await bench.expect_write("DOWNLINK_BURST", 0x0058, 8999, False, 8192)
    rate_max = class_reg(5, 0x24)
    rate_min = class_reg(5, 0x20)
    await bench.expect_write("class 5 RATE_MAX", rate_max, 0x00100000, True, 0xDE000000)
    await bench.expect_write("class 5 RATE_MIN", rate_min, 0x00100001, False, 0x00010000)
    await bench.expect_write("class 5 RATE_MIN", rate_min, 0x00100000, True, 0x00010000)
    await bench.expect_write("class 5 RATE_MAX", rate_max, 0x000FFFFF, False, 0x00100000)
    bench.finish()


@cocotb.test()
async def test_counters(dut):
    """Random event pulses on every statistics input, then every counter read as 64 bits."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    model = CounterModel()

    for _ in range(4000):
        await FallingEdge(dut.clk)
        for name in bench.pulses:
            getattr(dut, name).value = 0

        if rng.random() < 0.7:
            cls, kind, mark = rng.randrange(NUM_CLASSES), rng.choice((ACK, NACK, GRANT, CNP,
                                                                       POST)), rng.randrange(2)
            dut.ev_valid_i.value, dut.ev_cls_i.value = 1, cls
            dut.ev_kind_i.value, dut.ev_mark_i.value = kind, mark
            model.add(0x1400 + 0x80 * cls + 8 * (kind - 1))
            if mark:
                model.add(0x1400 + 0x80 * cls + 0x28)
        if rng.random() < 0.8:
            cls, path, kind = rng.randrange(NUM_CLASSES), rng.randrange(NUM_PATHS), \
                rng.choice((DEC_DATA, DEC_DATA, DEC_RTS, DEC_PROBE))
            length = 0 if kind == DEC_RTS else rng.randrange(1, 9217)
            dut.dec_valid_i.value, dut.dec_cls_i.value, dut.dec_path_i.value = 1, cls, path
            dut.dec_kind_i.value, dut.dec_len_i.value = kind, length
            if kind == DEC_PROBE:
                model.add(0x11A8)
            else:
                model.add(0x1000 + 0x20 * cls)
                model.add(0x1000 + 0x20 * cls + 0x08, length)
            if kind == DEC_DATA:
                model.add(0x1200 + 0x20 * path)
                model.add(0x1200 + 0x20 * path + 0x08, length)
        if rng.random() < 0.3:
            cls, length = rng.randrange(NUM_CLASSES), rng.randrange(1, 9217)
            dut.grant_valid_i.value, dut.grant_cls_i.value, dut.grant_len_i.value = 1, cls, length
            model.add(0x1190)
            model.add(0x1400 + 0x80 * cls + 0x38)
            model.add(0x1400 + 0x80 * cls + 0x40, length)
        if rng.random() < 0.1:
            amount = rng.randrange(1 << 32)
            dut.writeoff_valid_i.value, dut.writeoff_bytes_i.value = 1, amount
            model.add(0x1198, amount)
        if rng.random() < 0.1:
            dut.rx_drop_valid_i.value = 1
            model.add(0x11B0)
        if rng.random() < 0.2:
            reason = rng.choice(INGRESS_REASONS)
            dut.ingress_drop_valid_i.value, dut.ingress_drop_reason_i.value = 1, reason
            model.add(0x1100 + 8 * reason)
        if rng.random() < 0.3:
            cls, reason = rng.randrange(NUM_CLASSES), rng.choice(PIPE_REASONS)
            dut.pipe_drop_valid_i.value, dut.pipe_drop_cls_i.value = 1, cls
            dut.pipe_drop_reason_i.value = reason
            model.add(0x1100 + 8 * reason)
            model.add(0x1000 + 0x20 * cls + (0x18 if reason == DUPLICATE else 0x10))
            if reason in CLASS_EV_DROPS:
                model.add(0x1400 + 0x80 * cls + CLASS_EV_DROPS[reason])
        if rng.random() < 0.1:
            dut.unreach_i.value = 1
            model.add(0x11A0)
        if rng.random() < 0.1:
            cls = rng.randrange(NUM_CLASSES)
            dut.rto_event_i.value, dut.rto_cls_i.value = 1, cls
            model.add(0x1180)
            model.add(0x1400 + 0x80 * cls + 0x30)
        if rng.random() < 0.1:
            dut.rts_resend_i.value = 1
            model.add(0x1188)
        if rng.random() < 0.1:
            path = rng.randrange(NUM_PATHS)
            dut.timeout_valid_i.value, dut.timeout_path_i.value = 1, path
            model.add(0x1200 + 0x20 * path + 0x10)
        if rng.random() < 0.1:
            path = rng.randrange(NUM_PATHS)
            dut.path_fail_i.value, dut.path_fail_path_i.value = 1, path
            model.add(0x1200 + 0x20 * path + 0x18)

    await FallingEdge(dut.clk)
    for name in bench.pulses:
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, 8)

    for address in model.addresses():
        low = await bench.rd(address)
        high = await bench.rd(address + 4)
        seen = (high << 32) | low
        want = model.value.get(address, 0)
        if seen != want:
            bench.error(f"counter {address:#06x} reads {seen}, expected {want}")
    if model.value.get(0x1198, 0) >> 32 == 0:
        bench.error("written-off bytes never reached the high word")

    # The high word comes from the holding register, loaded by the last low read
    await bench.rd(0x1198)
    other = await bench.rd(0x1000 + 4)
    if other != model.value[0x1198] >> 32:
        bench.error(f"high word after a low read of 0x1198 reads {other:#x}, expected "
                    f"{model.value[0x1198] >> 32:#x}")
    bench.finish()


async def find_counter(bench, address):
    """Index of the counter behind a low-word address, found by depositing a marker into every
    counter and reading the address back. The counters hold 0 when this runs."""
    count = bench.dut.u_csr.u_count
    slots = len(count.low_q)
    await FallingEdge(bench.dut.clk)
    for index in range(slots):
        count.low_q[index].value = 0xC0DE0000 + index
    seen = await bench.rd(address)
    await FallingEdge(bench.dut.clk)
    for index in range(slots):
        count.low_q[index].value = 0
    index = seen - 0xC0DE0000
    if not 0 <= index < slots:
        bench.error(f"no counter found behind {address:#06x} (read {seen:#x})")
        return None
    return index


async def deposit(bench, index, value):
    await FallingEdge(bench.dut.clk)
    count = bench.dut.u_csr.u_count
    count.low_q[index].value = value & WORD
    count.high_q[index].value = (value >> 32) & WORD


async def read64(bench, address):
    """Low word, then the latched high word, as the counter read rule asks."""
    low = await bench.rd(address)
    high = await bench.rd(address + 4)
    return (high << 32) | low


@cocotb.test()
async def test_counter_wrap(dut):
    """Counters deposited near a word boundary and moved past it by real increments: the RTS
    resend counter past 2^32 and past 2^64, read low word first, then the class 2 byte counter
    read low word first while it crosses 2^32, with one low read taken while the carry is still
    owed to the high half."""
    bench = Bench(dut)
    await bench.start()
    mask = (1 << 64) - 1
    resend = 0x1188
    resend_index = await find_counter(bench, resend)
    if resend_index is None:
        bench.finish()

    # One count a cycle past 2^32, then past 2^64
    for start, pulses in ((0xFFFFFFFF - 40, 100), (mask - 20, 50)):
        await deposit(bench, resend_index, start)
        for _ in range(pulses):
            await FallingEdge(dut.clk)
            dut.rts_resend_i.value = 1
        await FallingEdge(dut.clk)
        dut.rts_resend_i.value = 0
        await ClockCycles(dut.clk, 8)
        want = (start + pulses) & mask
        seen = await read64(bench, resend)
        dut._log.info(f"counter {resend:#06x} from {start:#x} after {pulses} counts reads "
                      f"{seen:#x}")
        if seen != want:
            bench.error(f"counter {resend:#06x} from {start:#x} after {pulses} counts reads "
                        f"{seen:#x}, expected {want:#x}")

    # Class 2 bytes, one decision of 1,000 bytes a cycle, read while the low word wraps
    bytes_address = 0x1000 + 0x20 * 2 + 0x08
    bytes_index = await find_counter(bench, bytes_address)
    if bytes_index is None:
        bench.finish()
    count = dut.u_csr.u_count
    length = 1000
    state = {"driven": 0, "run": False, "carry_reads": 0}

    async def drive():
        while True:
            await FallingEdge(dut.clk)
            dut.dec_valid_i.value = int(state["run"])
            if state["run"]:
                dut.dec_cls_i.value, dut.dec_path_i.value = 2, 0
                dut.dec_kind_i.value, dut.dec_len_i.value = DEC_DATA, length
                state["driven"] += 1

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if (int(count.rd_valid_i.value) and int(count.rd_addr_i.value) == bytes_address
                    and (int(count.carry_q.value) >> bytes_index) & 1):
                state["carry_reads"] += 1

    drive_task = cocotb.start_soon(drive())
    watch_task = cocotb.start_soon(watch())
    high = 0x89ABCDEF
    snapshots = 0
    for attempt in range(24):
        start = (high << 32) | (WORD - length * 30 - 97 * attempt)
        await deposit(bench, bytes_index, start)
        state["driven"] = 0
        state["run"] = True
        while state["driven"] < 60:
            before = state["driven"]
            seen = await read64(bench, bytes_address)
            after = state["driven"]
            snapshots += 1
            # The read samples a value that the counter held while it ran
            allowed = {(start + length * k) & mask for k in range(max(0, before - 4), after + 1)}
            if seen not in allowed:
                bench.error(f"attempt {attempt}: counter {bytes_address:#06x} read {seen:#x} "
                            f"between counts {before} and {after} from {start:#x}")
        state["run"] = False
        await ClockCycles(dut.clk, 8)
        want = (start + length * state["driven"]) & mask
        seen = await read64(bench, bytes_address)
        if seen != want or seen >> 32 != high + 1:
            bench.error(f"attempt {attempt}: counter {bytes_address:#06x} reads {seen:#x} after "
                        f"{state['driven']} decisions, expected {want:#x}")
        if state["carry_reads"]:
            break
    drive_task.cancel()
    watch_task.cancel()
    dut._log.info(f"FIGURE csr_counter_wrap {snapshots} reads across the carry, "
                  f"{state['carry_reads']} low reads with the carry owed, {attempt + 1} crossings")
    if not state["carry_reads"]:
        bench.error("no low read was taken while the carry was owed to the high half")
    bench.finish()


@cocotb.test()
async def test_interrupts(dut):
    """Each IRQ_STATUS source sets its bit, irq follows the enable, and a W1C clears it."""
    bench = Bench(dut)
    await bench.start()

    async def pulse(name, **fields):
        await FallingEdge(dut.clk)
        for field, value in fields.items():
            getattr(dut, field).value = value
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    async def irq_within(cycles, want):
        for _ in range(cycles + 1):
            await RisingEdge(dut.clk)
            if int(dut.irq_o.value) == want:
                return True
        return False

    if await bench.rd(IRQ_STATUS) != 0 or int(dut.irq_o.value) != 0:
        bench.error("IRQ_STATUS or irq not 0 after reset")

    # Disabled sources set their bits but not irq
    await pulse("ingress_drop_valid_i", ingress_drop_reason_i=2)
    await ClockCycles(dut.clk, 4)
    if await bench.rd(IRQ_STATUS) != 0x1 or int(dut.irq_o.value) != 0:
        bench.error("ingress drop with IRQ_ENABLE 0")

    # Bit 0 enabled raises irq, a W1C of another bit keeps it, of bit 0 clears it
    await bench.write(IRQ_ENABLE, 0x7)
    if not await irq_within(2, 1):
        bench.error("irq not raised when bit 0 was enabled")
    await bench.write(IRQ_STATUS, 0x6)
    if await bench.rd(IRQ_STATUS) != 0x1:
        bench.error("W1C of bits 1 and 2 changed bit 0")
    await bench.write(IRQ_STATUS, 0x1)
    if not await irq_within(2, 0):
        bench.error("irq not lowered after W1C")

    # Unreachable retry sets bit 2
    await pulse("unreach_i")
    if not await irq_within(2, 1):
        bench.error("irq not raised by an unreachable retry")
    if await bench.rd(IRQ_STATUS) != 0x4:
        bench.error("unreachable retry did not set IRQ_STATUS bit 2 alone")
    await bench.write(IRQ_STATUS, 0x4)

    # Op 7 completes with error and sets bit 1
    await bench.write(CMD_OP, 7)
    for _ in range(50):
        status = await bench.rd(CMD_STATUS)
        if not status & 1:
            break
    if not status & 2:
        bench.error(f"op 7 completed with CMD_STATUS {status:#x}")
    if await bench.rd(IRQ_STATUS) != 0x2:
        bench.error("command error did not set IRQ_STATUS bit 1 alone")

    # Disabling drops irq
    await bench.write(IRQ_ENABLE, 0x5)
    if not await irq_within(2, 0):
        bench.error("irq not lowered when the pending bit was disabled")
    if await bench.write(IRQ_ENABLE, 0x8) != SLVERR:
        bench.error("IRQ_ENABLE reserved bit accepted")

    # A W1C with reserved bits set clears the status and answers OKAY
    if await bench.write(IRQ_STATUS, WORD) != OKAY or await bench.rd(IRQ_STATUS) != 0:
        bench.error("IRQ_STATUS write of all ones not taken as a clear")
    bench.finish()
