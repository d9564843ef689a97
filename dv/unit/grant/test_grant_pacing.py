import cocotb

from test_grant_unit import MASK32, MTU, RX_RTS, Bench, setup_flows


async def set_up(bench, flows, cls):
    await setup_flows(bench, flows, cls=cls, gen=0)
    await bench.run_until(lambda: all(flow in bench.model.flows for flow in flows), 100,
                          "the last RX_SETUP")


# TESTS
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
