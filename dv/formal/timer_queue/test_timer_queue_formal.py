import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TOPLEVEL = "rcc_timer_queue_formal"
WORDS = 2  # harness default, one word bit
FRAME_SLOTS = 2  # FrameCycles of 4, one read slot in two
CYCLES = 20000
RESET_EVERY = 4999
PHASE = 200  # cycles of one busy, quiet or balanced phase
REQUEST_RATE = (0.9, 0.2, 0.5)
COARSE_W = 2


def op_word(write, armed, cond, clear, value):
    return (write << (COARSE_W + 3)) | (armed << (COARSE_W + 2)) | (cond << (COARSE_W + 1)) | \
        (clear << COARSE_W) | value


def timer_op(rng):
    """One of the timer unit's request kinds: refresh, disarm, rearm or clear."""
    value = rng.randrange(1 << COARSE_W)
    kind = rng.randrange(4)
    if kind == 0:
        return op_word(1, 1, 0, 0, value)
    if kind == 1:
        return op_word(0, 0, 1, 1, value)
    if kind == 2:
        return op_word(1, 1, 0, 1, value)
    return op_word(0, 0, 0, 1, 0)


class Slots:
    """Read slots in even cycles, one in FRAME_SLOTS reserved for the scanner, as the timer unit makes them."""

    def __init__(self, dut):
        self.dut = dut
        self.restart()

    def restart(self):
        self.odd = False
        self.frame = 0
        self.init_word = 0
        self.init_active = True

    def drive(self):
        dut = self.dut
        dut.init_active_i.value = int(self.init_active)
        dut.init_word_i.value = self.init_word
        slot = not self.odd
        dut.slot_i.value = int(slot)
        dut.reserved_i.value = int(self.frame == 0)
        if self.init_active:
            self.init_word += 1
            if self.init_word == WORDS:
                self.init_active = False
                self.init_word = 0
        if slot:
            self.frame = (self.frame + 1) % FRAME_SLOTS
        self.odd = not self.odd


async def reset(dut, slots, rng):
    dut.rst_n.value = 0
    for port in (dut.a_req_i, dut.a_row_i, dut.a_op_i, dut.b_req_i, dut.b_row_i, dut.b_op_i,
                 dut.found_pop_i, dut.slot_i, dut.reserved_i, dut.init_active_i, dut.init_word_i,
                 dut.now_coarse_i):
        port.value = 0
    dut.watch_row_i.value = rng.randrange(1 << len(dut.watch_row_i))
    dut.start_entry_i.value = rng.getrandbits(len(dut.start_entry_i))
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    slots.restart()


@cocotb.test()
async def test_timer_queue_properties(dut):
    """Random timer requests on two ports with scans, checks and resets; the harness assertions judge.

    Requests on a watched row are frequent, so that the queue often holds
    several ops of it and merges into them.
    """
    rng = random.Random(7)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    slots = Slots(dut)
    await reset(dut, slots, rng)
    rows = 1 << len(dut.a_row_i)
    now = 0
    sent = 0
    full = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle % RESET_EVERY == RESET_EVERY - 1:
            await reset(dut, slots, rng)
            continue
        phase = (cycle // PHASE) % 3
        slots.drive()
        if rng.random() < 0.1:
            now = (now + 1) % (1 << COARSE_W)
        dut.now_coarse_i.value = now
        watch = int(dut.watch_row_q.value)
        a_row = watch if rng.random() < 0.4 else rng.randrange(rows)
        b_row = rng.randrange(rows)
        a_req = rng.random() < REQUEST_RATE[phase]
        b_req = rng.random() < REQUEST_RATE[phase] and b_row != a_row
        dut.a_req_i.value = int(a_req)
        dut.a_row_i.value = a_row
        dut.a_op_i.value = timer_op(rng)
        dut.b_req_i.value = int(b_req)
        dut.b_row_i.value = b_row
        dut.b_op_i.value = timer_op(rng)
        dut.found_pop_i.value = int(rng.random() < 0.5)
        full += int(str(dut.room_o.value) != "1")
        await ReadOnly()
        sent += int(dut.head_leaves.value)
    assert sent > CYCLES // 50, f"only {sent} ops of the watched row sent"
    assert full > CYCLES // 20, f"only {full} cycles without room"
