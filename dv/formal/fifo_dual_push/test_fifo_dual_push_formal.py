import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TOPLEVEL = "rcc_fifo_dual_push_formal"
DEPTH = 3  # harness default
CYCLES = 20000
RESET_EVERY = 4999
PHASE = 200  # cycles of one fill, drain or balanced phase
PUSH_RATE = (0.7, 0.2, 0.4)
POP_RATE = (0.3, 0.9, 0.7)


async def reset(dut):
    dut.rst_n.value = 0
    for port in (dut.push_first_i, dut.push_second_i, dut.pop_i, dut.mark_first_i,
                 dut.mark_second_i, dut.data_first_i, dut.data_second_i):
        port.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_dual_push_properties(dut):
    """Random pushes of zero, one or two entries, either port alone, with resets; the harness assertions judge."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    held = 0
    pops = 0
    tracked = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle % RESET_EVERY == RESET_EVERY - 1:
            await reset(dut)
            held = 0
            continue
        phase = (cycle // PHASE) % 3
        pop = held > 0 and random.random() < POP_RATE[phase]
        room = DEPTH - held + int(pop)
        first = room > 0 and random.random() < PUSH_RATE[phase]
        second = room > int(first) and random.random() < PUSH_RATE[phase]
        held += int(first) + int(second) - int(pop)
        dut.push_first_i.value = int(first)
        dut.push_second_i.value = int(second)
        dut.pop_i.value = int(pop)
        dut.data_first_i.value = random.getrandbits(len(dut.data_first_i))
        dut.data_second_i.value = random.getrandbits(len(dut.data_second_i))
        dut.mark_first_i.value = int(random.random() < 0.2)
        dut.mark_second_i.value = int(random.random() < 0.3)
        pops += int(pop)
        await ReadOnly()
        tracked += int(dut.track_pop.value)
    assert pops > CYCLES // 4, f"only {pops} pops"
    assert tracked > CYCLES // 20, f"only {tracked} tracked entries left the FIFO"
