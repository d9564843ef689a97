import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TOPLEVEL = "rcc_ctx_wbuf_formal"
DEPTH = 3  # harness default
CYCLES = 20000
RESET_EVERY = 4999
PHASE = 200  # cycles of one fill, drain or balanced phase
PUSH_RATE = (0.8, 0.3, 0.6)
POP_RATE = (0.3, 0.8, 0.6)


async def reset(dut):
    dut.rst_n.value = 0
    for port in (dut.push_i, dut.push_row_i, dut.push_data_i, dut.mark_i, dut.pop_i,
                 dut.search_row_i):
        port.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_wbuf_properties(dut):
    """Random writes, drains and searches over four rows, with resets; the harness assertions judge.

    A full buffer takes a write in the cycle of a drain, as the buffer allows.
    """
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    rows = 1 << len(dut.push_row_i)
    held = 0
    drains = 0
    hits = 0
    tracked = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle % RESET_EVERY == RESET_EVERY - 1:
            await reset(dut)
            held = 0
            continue
        phase = (cycle // PHASE) % 3
        pop = held > 0 and random.random() < POP_RATE[phase]
        push = (held < DEPTH or pop) and random.random() < PUSH_RATE[phase]
        held += int(push) - int(pop)
        dut.push_i.value = int(push)
        dut.push_row_i.value = random.randrange(rows)
        dut.push_data_i.value = random.getrandbits(len(dut.push_data_i))
        dut.mark_i.value = int(random.random() < 0.3)
        dut.pop_i.value = int(pop)
        dut.search_row_i.value = random.randrange(rows)
        drains += int(pop)
        await ReadOnly()
        hits += int(dut.search_hit_o.value)
        tracked += int(dut.track_pop.value)
    assert drains > CYCLES // 4, f"only {drains} drains"
    assert hits > CYCLES // 10, f"only {hits} search hits"
    assert tracked > CYCLES // 40, f"only {tracked} tracked writes drained"
