import random

import cocotb

from test_grant_unit import MASK32, MTU, RX_PROG, RX_RTS, SLOTS_PER_CLASS, Bench, setup_flows

# S = 512 cycles after a grant of one MTU
LONG_INTERVAL = (512 << 24) // MTU


def spacing(length, interval):
    return (length * interval + (1 << 24) - 1) >> 24


def closest_gap(grants, interval):
    """Smallest margin of a grant's transfer over the spacing of the one before."""
    worst = None
    for (before, _, _, length), (after, *_) in zip(grants, grants[1:]):
        margin = after - before - spacing(length, interval)
        worst = margin if worst is None else min(worst, margin)
    return worst


async def set_up(bench, flows, cls):
    await setup_flows(bench, flows, cls=cls, gen=0)
    await bench.run_until(lambda: all(flow in bench.model.flows for flow in flows), 100,
                          "the last RX_SETUP")


async def answer_each_grant(bench, flow, gen, step, total, delays):
    """After each grant of flow, an RTS for step more bytes, up to total, the delays in turn."""
    seen = 0
    demand = step
    while demand < total:
        await bench.run(1)
        grants = bench.grants_of(flow)
        if len(grants) > seen:
            seen = len(grants)
            demand += step
            bench.send_at(bench.cycle + delays[seen % len(delays)], RX_RTS, flow, gen=gen,
                          offset=demand)


# TESTS
@cocotb.test()
async def test_spacing_across_slot_regain(dut):
    """A sender freed on completion and promoted again keeps the spacing of its last grant."""
    bench = Bench(dut)
    await bench.start(interval=LONG_INTERVAL)
    flow = 140
    await set_up(bench, [flow], 3)
    bench.sender_delay[flow] = 1
    bench.send(RX_RTS, flow, gen=6, offset=MTU)
    total = 12 * MTU
    # The RX_PROG frees the slot and the RTS that follows it lists the sender again.
    cocotb.start_soon(answer_each_grant(bench, flow, 6, MTU, total, [2, 10, 30, 80, 200]))
    await bench.run_until(lambda: bench.model.flows[flow].granted == total, 20 * 600,
                          "every grant of the sender")
    grants = bench.grants_of(flow)
    gaps = [after[0] - before[0] for before, after in zip(grants, grants[1:])]
    bench.log.info("FIGURE spacing_across_slot_regain_gaps %s", gaps)
    margin = closest_gap(grants, LONG_INTERVAL)
    assert margin >= 0, f"grants {gaps} cycles apart, spacing {spacing(MTU, LONG_INTERVAL)}"


@cocotb.test()
async def test_spacing_across_writeoff(dut):
    """A sender whose grant is written off before its spacing ends, and who repeats its RTS at
    once, keeps the spacing."""
    bench = Bench(dut)
    await bench.start(grant_limit=MTU, grant_timeout=100, interval=LONG_INTERVAL)
    flow = 160
    await set_up(bench, [flow], 6)
    bench.withhold.add(flow)
    bench.send(RX_RTS, flow, gen=4, offset=4 * MTU)
    for count in range(1, 4):
        await bench.run_until(lambda: len(bench.grants_of(flow)) == count, 2000, "a grant")
        await bench.run_until(lambda: len(bench.stat_writeoffs) == count, 2000, "its write-off")
        written = bench.stat_writeoffs[-1][1]
        expected = bench.model.writeoff(flow)
        assert written == expected, f"wrote off {written} bytes, expected {expected}"
        bench.send(RX_RTS, flow, gen=4, offset=4 * MTU)
    await bench.run_until(lambda: len(bench.grants_of(flow)) == 4, 2000, "a grant")
    grants = bench.grants_of(flow)
    gaps = [after[0] - before[0] for before, after in zip(grants, grants[1:])]
    bench.log.info("FIGURE spacing_across_writeoff_gaps %s", gaps)
    margin = closest_gap(grants, LONG_INTERVAL)
    assert margin >= 0, f"grants {gaps} cycles apart, spacing {spacing(MTU, LONG_INTERVAL)}"


@cocotb.test()
async def test_spacing_after_stall(dut):
    """Grants of one sender transfer at least S apart while m_axis_grant_tready drops for long spells."""
    bench = Bench(dut)
    await bench.start(interval=LONG_INTERVAL)
    flow = 150
    await set_up(bench, [flow], 5)
    bench.sender_delay[flow] = 20
    total = 40 * MTU
    bench.send(RX_RTS, flow, gen=2, offset=total)
    rng = random.Random(5)
    while bench.model.flows[flow].granted != total:
        assert bench.cycle < 60000, "sender not granted in time"
        await bench.run(rng.randint(100, 900))
        bench.tready = 0
        await bench.run(rng.randint(50, 450))
        bench.tready = 1
    grants = bench.grants_of(flow)
    margin = closest_gap(grants, LONG_INTERVAL)
    gaps = sorted(after[0] - before[0] for before, after in zip(grants, grants[1:]))
    bench.log.info("FIGURE spacing_after_stall_closest_gaps %s", gaps[:5])
    assert margin >= 0, f"two grants {gaps[0]} cycles apart, spacing {spacing(MTU, LONG_INTERVAL)}"


@cocotb.test()
async def test_demotion_beside_choice(dut):
    """A short sender demotes the worst long one around the cycle of its choice: at most 8 hold
    unreceived grants."""
    bench = Bench(dut)
    # One grant outstanding per sender keeps every long sender in turn.
    await bench.start(grant_limit=MTU)
    cls = 2
    big = list(range(300, 300 + SLOTS_PER_CLASS))
    worst = big[-1]  # last promoted, highest slot index
    small = list(range(400, 420))
    await set_up(bench, big + small, cls)
    rng = random.Random(17)
    for flow in big + small:
        bench.sender_delay[flow] = rng.randint(200, 300)
    bench.withhold.add(worst)
    for flow in big:
        bench.send(RX_RTS, flow, gen=1, offset=4 << 20)
        await bench.run(10)

    # The worst sender's RX_PROG frees its limit a few cycles before the demotion.
    for offset, flow in enumerate(small):
        await bench.run_until(lambda: bench.model.flows[worst].outstanding, 2000,
                              "a grant to the worst sender")
        await bench.run(50)
        bench.send(RX_PROG, worst, gen=1, offset=bench.model.flows[worst].granted)
        await bench.run(offset)
        bench.send(RX_RTS, flow, gen=3, offset=1000)
        for _ in range(4):
            await bench.run(100)
            bench.send(RX_PROG, worst, gen=1, offset=bench.model.flows[worst].granted)
        await bench.run_until(lambda: bench.model.flows[flow].granted == 1000, 3000,
                              "the short sender's grant")
    peak = bench.model.peak_unreceived[cls]
    bench.log.info("FIGURE demotion_beside_choice_peak_unreceived %d", peak)
    assert peak <= SLOTS_PER_CLASS, f"{peak} senders held unreceived grants"


async def shortest_first(dut, rate, senders):
    """One class, no spacing, a bucket of one MTU: each grant goes to the least remaining."""
    bench = Bench(dut)
    await bench.start(grant_limit=1 << 30, interval=0, rate=rate << 24, burst=MTU)
    flows = sorted(senders)
    await set_up(bench, flows, 4)
    for flow in flows:
        bench.sender_delay[flow] = 1
    first = True
    for flow, demand in senders.items():
        if not first:
            await bench.run(200)
        first = False
        bench.send(RX_RTS, flow, gen=8, offset=demand)
    await bench.run(100)
    start = bench.cycle
    smallest = min(senders, key=senders.get)
    await bench.run_until(lambda: bench.model.flows[smallest].granted == senders[smallest],
                          20 * sum(senders.values()) // rate, "the shortest sender done")

    # Remaining of each sender before each grant, replayed from the grant log
    granted = {flow: 0 for flow in flows}
    wrong = []
    for cycle, flow, end, length in bench.model.grants:
        if cycle > start:
            best = min((senders[f] - granted[f], f) for f in flows if senders[f] != granted[f])
            if senders[flow] - granted[flow] != best[0]:
                wrong.append((cycle, flow, best[1]))
        granted[flow] = end & MASK32
    later = [grant for grant in bench.model.grants if grant[0] > start]
    bench.log.info("FIGURE shortest_first_rate_%d %d of %d grants out of order", rate,
                   len(wrong), len(later))
    assert not wrong, f"{len(wrong)} of {len(later)} grants to a longer sender, first {wrong[:4]}"


@cocotb.test()
async def test_shortest_first_slow_bucket(dut):
    """A long and a short sender with the bucket refusing: the short one takes every grant."""
    await shortest_first(dut, 12, {520: 50000, 521: 10000})


@cocotb.test()
async def test_shortest_first_five(dut):
    """Five senders at 64 bytes per cycle: every grant to the least remaining."""
    await shortest_first(dut, 64, {530: 60000, 531: 50000, 532: 40000, 533: 30000, 534: 20000})
