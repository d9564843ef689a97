import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

TOPLEVEL = "rcc_ctx_wbuf_formal"
DEPTH = 3  # harness default
PORTS = 2
CYCLES = 20000
RESET_EVERY = 4999
PHASE = 200  # cycles of one fill, drain or balanced phase
PUSH_RATE = (0.9, 0.3, 0.6)
READ_RATE = (0.6, 0.1, 0.3)  # per read port and cycle
DRAIN_RATE = (0.3, 1.0, 0.8)  # cycles with drains enabled
PIN_RATE = 0.2


async def reset(dut):
    dut.rst_n.value = 0
    for port in (dut.push_i, dut.push_flow_i, dut.push_bank_i, dut.push_data_i, dut.push_pin_i,
                 dut.search_flow_i, dut.search_pin_i, dut.search_pin_cycles_i, dut.drain_enable_i,
                 dut.read_i):
        port.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def test_wbuf_properties(dut):
    """Random writes, two searches and up to two bank reads a cycle over eight flows, with resets.

    The harness assertions judge. A flow keeps its bank (the low bits of the
    flow, as a fold would give), and a new flow is written only with a free
    entry. The buffer drains by itself, so the count and the push hit are
    read back before the write is driven.
    """
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start(start_high=False))
    await reset(dut)
    flow_w = len(dut.push_flow_i)
    flows = 1 << flow_w
    banks = len(dut.read_i)
    pin_max = (1 << len(dut.push_pin_i)) - 1
    drains = 0
    replaces = 0
    full = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk)
        if cycle % RESET_EVERY == RESET_EVERY - 1:
            await reset(dut)
            continue
        phase = (cycle // PHASE) % 3
        count = int(dut.count_o.value)
        full += int(count == DEPTH)
        # A few flows at a time, so that writes often find their flow buffered
        flow = random.randrange(flows) if random.random() < 0.4 else (cycle // 23) % flows
        dut.push_flow_i.value = flow
        dut.push_bank_i.value = flow % banks
        await ReadOnly()
        hit = str(dut.push_hit_o.value) == "1"
        push = random.random() < PUSH_RATE[phase] and (hit or count < DEPTH)
        replaces += int(push and hit)
        reads = 0
        for _ in range(2):
            if random.random() < READ_RATE[phase]:
                reads |= 1 << random.randrange(banks)
        search = 0
        for port in range(PORTS):
            search |= random.randrange(flows) << (port * flow_w)
        # Out of the read-only phase before the rest is driven
        await Timer(1, unit="ps")
        dut.push_i.value = int(push)
        dut.push_data_i.value = random.getrandbits(len(dut.push_data_i))
        dut.push_pin_i.value = random.randint(0, pin_max) if random.random() < PIN_RATE else 0
        dut.search_flow_i.value = search
        dut.search_pin_i.value = sum(1 << port for port in range(PORTS) if random.random() < PIN_RATE)
        dut.search_pin_cycles_i.value = random.randint(0, pin_max)
        dut.drain_enable_i.value = int(random.random() < DRAIN_RATE[phase])
        dut.read_i.value = reads
        await ReadOnly()
        drains += bin(int(dut.drain_o.value)).count("1")
    assert drains > CYCLES // 4, f"only {drains} drains"
    assert replaces > CYCLES // 20, f"only {replaces} writes replaced a buffered flow"
    assert full > CYCLES // 100, f"only {full} cycles with the buffer full"
