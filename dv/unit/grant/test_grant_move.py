"""Unit tests of the grant scheduler: receive entries torn down while they wait in a bucket list."""

import cocotb

from test_grant_unit import (MTU, RX_PROG, RX_RTS, RX_SETUP, RX_TEARDOWN, SLOTS_PER_CLASS, Bench,
                             setup_flows)

# A sender listed in an empty class is promoted and granted within this many
# cycles of its RTS, which covers the demand table, the promotion and the
# grant pacer with room to spare
PROMPT_CYCLES = 200
BIG = 1 << 30  # demand of the senders that keep the old class full
# A downlink well above what the old class takes, so that the new class finds
# tokens in the bucket when its turn comes
FAST_RATE = 200 << 24


async def command(bench, kind, flow, cls=0):
    bench.send(kind, flow, cls=cls)
    await bench.run_until(lambda: not bench.events and not bench.cmd_results, 200,
                          f"command {kind} of flow {flow}")


async def first_grant_within(bench, flow, cycles, what):
    start = bench.cycle
    for _ in range(cycles):
        if bench.grants_of(flow):
            return bench.grants_of(flow)[0][0] - start
        await bench.run(1)
    assert bench.grants_of(flow), f"{what}: no grant to flow {flow} in {cycles} cycles"
    return bench.grants_of(flow)[0][0] - start


@cocotb.test()
async def test_move_while_listed(dut):
    """A sender waiting in a full class, torn down and set up in an empty one, is granted there
    at once, and its old class keeps its eight senders."""
    bench = Bench(dut)
    await bench.start(grant_limit=4 * MTU, rate=FAST_RATE)
    old_cls, new_cls = 2, 6
    big = list(range(200, 200 + SLOTS_PER_CLASS))
    mover = 230
    await setup_flows(bench, big + [mover], cls=old_cls, gen=0)
    for flow in big:
        bench.sender_delay[flow] = 300
        bench.send(RX_RTS, flow, gen=1, offset=BIG)
    await bench.run_until(lambda: all(bench.grants_of(f) for f in big), 5000, "the eight active")

    # Its remaining falls in bucket 30, behind every active sender, so it waits
    bench.send(RX_RTS, mover, gen=2, offset=BIG + 4096)
    await bench.run(500)
    assert not bench.grants_of(mover), "the waiting sender was granted while eight were active"

    await command(bench, RX_TEARDOWN, mover)
    await command(bench, RX_SETUP, mover, cls=new_cls)
    bench.sender_delay[mover] = 300
    bench.send(RX_RTS, mover, gen=3, offset=60000)
    delay = await first_grant_within(bench, mover, PROMPT_CYCLES, "moved sender")
    dut._log.info(f"FIGURE grant_move_first_grant {delay} cycles after the RTS")
    await bench.run_until(lambda: bench.model.flows[mover].granted == 60000, 20000,
                          "the moved sender's demand granted")
    before = {flow: len(bench.grants_of(flow)) for flow in big}
    await bench.run(2000)
    assert all(len(bench.grants_of(flow)) > before[flow] for flow in big), \
        "an active sender of the old class stopped"
    assert bench.model.peak_unreceived[old_cls] <= SLOTS_PER_CLASS
    assert bench.model.peak_unreceived[new_cls] <= SLOTS_PER_CLASS


@cocotb.test()
async def test_remove_from_lists(dut):
    """Waiting senders torn down at the head, inside and at the tail of one bucket list and alone
    in another leave their lists: the others keep their order, the one moved to an empty class is
    granted there at once, and one set up again in its own class joins the tail."""
    bench = Bench(dut)
    await bench.start(grant_limit=MTU)
    cls, new_cls = 1, 5
    blockers = list(range(10, 10 + SLOTS_PER_CLASS))
    waiting = list(range(40, 46))  # one bucket, in this order
    alone = 60  # alone in the best bucket
    await setup_flows(bench, blockers + waiting + [alone], cls=cls, gen=0)
    for flow in blockers:
        bench.send(RX_RTS, flow, gen=1, offset=MTU)
    await bench.run_until(lambda: all(bench.model.flows[f].granted == MTU for f in blockers), 2000,
                          "one grant to each blocker")
    for flow in waiting:
        bench.sender_delay[flow] = 40
        bench.send(RX_RTS, flow, gen=2, offset=5000)
    bench.send(RX_RTS, alone, gen=2, offset=100)
    await bench.run(100)
    assert not any(bench.grants_of(flow) for flow in waiting + [alone]), "a waiting sender granted"

    # Inside the list, its tail, its head, and a list of one
    head, inner, tail = waiting[0], waiting[2], waiting[-1]
    for flow in (inner, tail, head, alone):
        await command(bench, RX_TEARDOWN, flow)

    # Moved to an empty class: granted there while its old class stays full
    await command(bench, RX_SETUP, inner, cls=new_cls)
    bench.sender_delay[inner] = 40
    bench.send(RX_RTS, inner, gen=3, offset=5000)
    delay = await first_grant_within(bench, inner, PROMPT_CYCLES, "moved sender")
    dut._log.info(f"FIGURE grant_move_inner_first_grant {delay} cycles after the RTS")

    # Set up again in its own class: listed behind the senders still waiting
    await command(bench, RX_SETUP, tail, cls=cls)
    bench.sender_delay[tail] = 40
    bench.send(RX_RTS, tail, gen=4, offset=5000)
    await bench.run(100)

    # One slot freed: the rest pass through it in order, the torn-down ones never
    bench.send(RX_PROG, blockers[0], gen=1, offset=MTU)
    expected = [waiting[1], waiting[3], waiting[4], tail]
    await bench.run_until(lambda: all(bench.model.flows[f].granted == 5000 for f in expected),
                          60000, "every waiting sender granted")
    first = {flow: bench.grants_of(flow)[0][0] for flow in expected}
    order = sorted(expected, key=lambda flow: first[flow])
    dut._log.info(f"promotion order {order}, expected {expected}")
    assert order == expected, f"promotion order {order}, expected {expected}"
    assert not bench.grants_of(head) and not bench.grants_of(alone)
    assert bench.model.flows[inner].granted == 5000
    assert bench.model.peak_unreceived[cls] <= SLOTS_PER_CLASS
