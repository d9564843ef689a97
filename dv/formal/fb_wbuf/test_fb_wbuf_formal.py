import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TOPLEVEL = "rcc_fb_wbuf_formal"
DEPTH = 3  # harness default
CYCLES = 20000
RESET_EVERY = 4999
PHASE = 200  # cycles of one fill, drain or balanced phase
PUSH_RATE = (0.8, 0.3, 0.6)
POP_RATE = (0.3, 0.8, 0.6)
PIN_RATE = 0.2


async def reset(dut):
    dut.rst_n.value = 0
    for port in (dut.push_i, dut.push_row_i, dut.push_data_i, dut.push_pin_i, dut.pop_i,
                 dut.search_row_i, dut.search_pin_i, dut.search_pin_cycles_i):
        port.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_fb_wbuf_properties(dut):
    """Random writes, drains, searches and pins over four rows, with resets; the harness assertions judge.

    A write to a held row replaces it, a new row is written only with a free
    entry, a drain takes only an unpinned entry, and the entry being drained
    is neither written nor pinned in that cycle.
    """
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    await reset(dut)
    rows = 1 << len(dut.push_row_i)
    pin_max = (1 << len(dut.push_pin_i)) - 1
    held = set()
    drains = 0
    replaces = 0
    hits = 0
    pinned_heads = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle % RESET_EVERY == RESET_EVERY - 1:
            await reset(dut)
            held = set()
            continue
        phase = (cycle // PHASE) % 3
        head_pinned = str(dut.head_pinned_o.value) == "1"
        # The head row is unknown while the buffer is empty
        head_row = int(dut.head_row_o.value) if held else None
        pinned_heads += int(head_pinned)
        pop = bool(held) and not head_pinned and random.random() < POP_RATE[phase]
        row = random.randrange(rows)
        hit = row in held
        push = random.random() < PUSH_RATE[phase]
        if not hit and len(held) == DEPTH:
            push = False
        if pop and hit and row == head_row:
            push = False
        search_row = random.randrange(rows)
        search_pin = random.random() < PIN_RATE and not (pop and search_row == head_row)
        dut.push_i.value = int(push)
        dut.push_row_i.value = row
        dut.push_data_i.value = random.getrandbits(len(dut.push_data_i))
        dut.push_pin_i.value = random.randint(0, pin_max) if random.random() < PIN_RATE else 0
        dut.pop_i.value = int(pop)
        dut.search_row_i.value = search_row
        dut.search_pin_i.value = int(search_pin)
        dut.search_pin_cycles_i.value = random.randint(0, pin_max)
        if pop:
            held.discard(head_row)
            drains += 1
        if push:
            replaces += int(hit)
            held.add(row)
        await ReadOnly()
        hits += int(dut.search_hit_o.value)
    assert drains > CYCLES // 5, f"only {drains} drains"
    assert replaces > CYCLES // 20, f"only {replaces} writes replaced a held row"
    assert hits > CYCLES // 10, f"only {hits} search hits"
    assert pinned_heads > CYCLES // 200, f"only {pinned_heads} cycles with every entry pinned"
