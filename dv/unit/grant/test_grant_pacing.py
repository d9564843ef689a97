import random

import cocotb

from test_grant_unit import MASK32, MTU, RX_PROG, RX_RTS, SLOTS_PER_CLASS, Bench, setup_flows


async def set_up(bench, flows, cls):
    await setup_flows(bench, flows, cls=cls, gen=0)
    await bench.run_until(lambda: all(flow in bench.model.flows for flow in flows), 100,
                          "the last RX_SETUP")


# TESTS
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
