"""Unit tests of the grant scheduler: a waiting sender whose demand is received before its
promotion."""

import cocotb

from test_grant_unit import MTU, RX_PROG, RX_RTS, SLOTS_PER_CLASS, Bench, setup_flows


@cocotb.test()
async def test_received_while_waiting(dut):
    """A sender whose waiting demand is all received (its unscheduled bytes arrived) is popped
    without a grant when a slot frees, the sender behind it takes the slot, and a later RTS of
    the first lists it again."""
    bench = Bench(dut)
    await bench.start(grant_limit=MTU)
    cls = 3
    blockers = list(range(70, 70 + SLOTS_PER_CLASS))
    covered, behind = 90, 91
    await setup_flows(bench, blockers + [covered, behind], cls=cls, gen=0)
    for flow in blockers:
        bench.send(RX_RTS, flow, gen=1, offset=MTU)
    await bench.run_until(lambda: all(bench.model.flows[f].granted == MTU for f in blockers), 2000,
                          "one grant to each blocker")

    # Both wait in one bucket, the covered sender at the head
    bench.sender_delay[behind] = 40
    bench.send(RX_RTS, covered, gen=2, offset=5000)
    await bench.run(20)
    bench.send(RX_RTS, behind, gen=2, offset=5000)
    await bench.run(100)
    assert not bench.grants_of(covered) and not bench.grants_of(behind), "a waiting sender granted"

    # Its bytes arrive unscheduled, so nothing remains when it reaches the head
    bench.send(RX_PROG, covered, gen=2, offset=5000)
    await bench.run(50)

    bench.send(RX_PROG, blockers[0], gen=1, offset=MTU)
    await bench.run_until(lambda: bench.model.flows[behind].granted == 5000, 20000,
                          "the sender behind granted")
    assert not bench.grants_of(covered), "a sender with nothing remaining was granted"

    # New demand lists it again
    bench.sender_delay[covered] = 40
    bench.send(RX_RTS, covered, gen=2, offset=9000)
    await bench.run_until(lambda: bench.model.flows[covered].granted == 9000, 20000,
                          "the covered sender's new demand granted")
    assert bench.model.peak_unreceived[cls] <= SLOTS_PER_CLASS
