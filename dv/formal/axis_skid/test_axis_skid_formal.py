import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

TOPLEVEL = "rcc_axis_skid_formal"
CYCLES = 20000
RESET_EVERY = 4999
PHASE = 200  # cycles of one phase of valid and ready rates
VALID_RATE = (0.9, 0.3, 0.6)
READY_RATE = (0.3, 0.9, 0.6)


async def reset(dut):
    dut.rst_n.value = 0
    dut.s_valid_i.value = 0
    dut.s_data_i.value = 0
    dut.m_ready_i.value = 0
    dut.mark_i.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_skid_properties(dut):
    """Random valid and ready with resets in mid-traffic; the harness assertions judge.

    The source keeps valid and data until its transfer, as the stream protocol asks,
    except in a tenth of the cycles, where it may withdraw them, so the buffer is also
    run with a source that breaks the rule.
    """
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await reset(dut)
    transfers = 0
    tracked = 0
    valid = 0
    fired = False
    data = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle % RESET_EVERY == RESET_EVERY - 1:
            await reset(dut)
            valid = 0
            fired = False
            continue
        phase = (cycle // PHASE) % 3
        if fired:
            valid = 0
        if not valid or random.random() < 0.1:
            valid = int(random.random() < VALID_RATE[phase])
            data = random.getrandbits(len(dut.s_data_i))
        dut.s_valid_i.value = valid
        dut.s_data_i.value = data
        ready = int(random.random() < READY_RATE[phase])
        dut.m_ready_i.value = ready
        dut.mark_i.value = int(random.random() < 0.3)
        fired = bool(valid and dut.s_ready_o.value)
        transfers += int(bool(dut.m_valid_o.value) and ready)
        await ReadOnly()
        tracked += int(dut.track_out.value)
    assert transfers > CYCLES // 4, f"only {transfers} output transfers"
    assert tracked > CYCLES // 20, f"only {tracked} tracked transfers left the buffer"
