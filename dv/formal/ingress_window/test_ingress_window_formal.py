import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TOPLEVEL = "rcc_ingress_window_formal"
CYCLES = 20000
RESET_EVERY = 4999
PHASE = 200  # cycles of one fill, drain or balanced phase
PUSH_RATE = (0.9, 0.3, 0.6)
BLOCK_RATE = (0.5, 0.1, 0.3)  # per bank and cycle


async def reset(dut):
    dut.rst_n.value = 0
    for port in (dut.push_i, dut.push_flow_i, dut.push_tag_i, dut.push_bank_i, dut.mark_i,
                 dut.bank_block_i):
        port.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_window_properties(dut):
    """Random events over four flows with random bank blocks and resets; the harness assertions judge.

    Each flow goes to the bank that the flow fold gives, which for a two-bit
    flow is the flow itself, as the window's own assertion requires.
    """
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    await reset(dut)
    flows = 1 << len(dut.push_flow_i)
    banks = len(dut.bank_block_i)
    issues = 0
    tracked = 0
    full = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle % RESET_EVERY == RESET_EVERY - 1:
            await reset(dut)
            continue
        phase = (cycle // PHASE) % 3
        room = str(dut.room_o.value) == "1"
        full += int(not room)
        push = room and random.random() < PUSH_RATE[phase]
        # A few flows at a time, so that one flow often has several events queued
        flow = random.randrange(flows) if random.random() < 0.5 else cycle // 37 % flows
        block = 0
        for bank in range(banks):
            if random.random() < BLOCK_RATE[phase]:
                block |= 1 << bank
        dut.push_i.value = int(push)
        dut.push_flow_i.value = flow
        dut.push_tag_i.value = random.getrandbits(len(dut.push_tag_i))
        dut.push_bank_i.value = flow
        dut.mark_i.value = int(random.random() < 0.3)
        dut.bank_block_i.value = block
        await ReadOnly()
        issues += int(dut.issue_valid_o.value)
        tracked += int(dut.track_issue.value)
    assert issues > CYCLES // 3, f"only {issues} issues"
    assert tracked > CYCLES // 40, f"only {tracked} tracked events issued"
    assert full > CYCLES // 50, f"only {full} cycles with the window full"
