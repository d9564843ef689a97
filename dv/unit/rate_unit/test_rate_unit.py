import math
import random
from collections import deque
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

RECIP_LATENCY = 5
INTERVAL_ONES = (1 << 40) - 1
BOUND = Fraction(1, 1 << 16)
SEED_INDEX_W = 10  # mantissa bits that pick a seed


def rates():
    """Every seed interval at every exponent, at its ends and middle, plus random rates."""
    rng = random.Random(7)
    out = [256, 257, 511, 512, (1 << 32) - 1, (1 << 31), (1 << 31) + 1, (1 << 24), (1 << 24) - 1]
    for lead in range(8, 32):
        step = max(1, (1 << lead) >> SEED_INDEX_W)
        for index in range(1 << SEED_INDEX_W):
            low = (1 << lead) + index * step
            for rate in (low, low + 1, low + step // 2, low + step - 1):
                if 256 <= rate < (1 << 32):
                    out.append(rate)
    out += [rng.randrange(256, 1 << 32) for _ in range(20000)]
    out += [rng.randrange(256, 1 << rng.randrange(9, 33)) for _ in range(10000)]
    return out


@cocotb.test()
async def test_reciprocal_error(dut):
    """Every legal rate sampled gives 1/rate within 2^-16, one result per cycle."""
    dut.recip_valid_i.value = 0
    dut.recip_rate_i.value = 0
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    stimulus = rates() + [0, 1, 255]  # illegal rates saturate
    sent = []
    worst = Fraction(0)
    worst_rate = None
    cycle = 0
    results = 0
    rng = random.Random(11)
    queue = deque(stimulus)
    while queue or len(sent) > results:
        await FallingEdge(dut.clk)
        if int(dut.recip_valid_o.value):
            send_cycle, rate = sent[results]
            assert cycle - send_cycle == RECIP_LATENCY, f"latency {cycle - send_cycle}"
            interval = int(dut.recip_interval_o.value)
            if rate < 256:
                assert interval == INTERVAL_ONES, f"rate {rate:#x}: interval {interval:#x} not saturated"
            else:
                exact = Fraction(1 << 48, rate)
                error = abs(Fraction(interval) - exact) / exact
                assert error <= BOUND, f"rate {rate:#x}: interval {interval:#x}, error {float(error):.3g}"
                if error > worst:
                    worst, worst_rate = error, rate
            results += 1
        else:
            assert results == len(sent) or cycle - sent[results][0] < RECIP_LATENCY, "result missing"
        # Gaps now and then, back to back otherwise
        if queue and rng.random() < 0.95:
            rate = queue.popleft()
            dut.recip_valid_i.value = 1
            dut.recip_rate_i.value = rate
            sent.append((cycle, rate))
        else:
            dut.recip_valid_i.value = 0
        cycle += 1
    assert results == len(stimulus), f"{results} results for {len(stimulus)} rates"
    dut._log.info("%d rates, worst relative error %.4g (2^%.2f) at rate %#x", results,
                  float(worst), math.log2(float(worst)), worst_rate)
