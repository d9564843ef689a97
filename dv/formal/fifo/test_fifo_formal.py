import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TOPLEVEL = "rcc_fifo_formal"
CYCLES = 20000
RESET_EVERY = 4999
PHASE = 200  # cycles of one fill, drain or balanced phase
PUSH_RATE = (0.8, 0.3, 0.6)
POP_RATE = (0.3, 0.8, 0.6)


async def reset(dut):
    dut.rst_n.value = 0
    dut.push_i.value = 0
    dut.pop_i.value = 0
    dut.mark_i.value = 0
    dut.data_i.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_fifo_properties(dut):
    """Random legal traffic with resets in mid-traffic; the harness assertions judge."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    pops = 0
    tracked = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle % RESET_EVERY == RESET_EVERY - 1:
            await reset(dut)
            continue
        phase = (cycle // PHASE) % 3
        push = not dut.full_o.value and random.random() < PUSH_RATE[phase]
        pop = not dut.empty_o.value and random.random() < POP_RATE[phase]
        dut.push_i.value = int(push)
        dut.pop_i.value = int(pop)
        dut.data_i.value = random.getrandbits(len(dut.data_i))
        dut.mark_i.value = int(random.random() < 0.3)
        pops += int(pop)
        await ReadOnly()
        tracked += int(dut.track_pop.value)
    assert pops > CYCLES // 4, f"only {pops} pops"
    assert tracked > CYCLES // 20, f"only {tracked} tracked entries left the FIFO"
