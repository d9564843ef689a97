import cocotb

from pacer_bench import L1_SPAN, REACH, REINSERT, SLEEP, Bench, list_at, run_until_empty

# A restart of a flow listed in level 1 or the overflow list lists it again in
# level 0, due at once. Through the wake register, the time RAM queue and its
# read latency, the level-0 insert and the ready list, it leaves within this
# many cycles while the queues are empty.
EXPRESS_BOUND = 32

# A restart of a flow listed in level 0 lists it again due now. Through the
# wake register, the time RAM queue, the unlink engine with its fence and
# reads, the removal in the slot's executor and the new insert, it leaves
# within this many cycles while the queues are empty and the engine is free.
UNLINK_BOUND = 48

# A flow released from level 0 leaves within this many cycles of its time.
RELEASE_BOUND = 16


def watch_pops(bench):
    """Every pop cycle of every flow from now on."""
    popped = {}
    original = bench.model.pop

    def watch(now, flow, cls, bank_ok):
        popped.setdefault(flow, []).append((now, cls))
        original(now, flow, cls, bank_ok)

    bench.model.pop = watch
    return popped


async def run_for(bench, chooser, cycles):
    end = bench.now + cycles
    while bench.now < end:
        if not bench.in_flight and not bench.last_ready:
            await bench.skip(end - bench.now)
            if bench.now >= end:
                return
        await bench.step(done=bench.next_done(chooser))


@cocotb.test()
async def test_restart_far_entries(dut):
    """Flows listed 2,000 to 300,000 cycles ahead in level 1 and one in the overflow
    list, each restarted as a MODIFY would, leave at once and then follow a spacing
    of 100 cycles, with no second pop from their old entries."""
    bench = Bench(dut, seed=83, budget=400000)
    await bench.reset()
    ahead = [2100, 6000, 20000, 90000, 300000, L1_SPAN + 70000]
    flows = [300 + 37 * index for index in range(len(ahead))]
    plan = dict(zip(flows, ahead))
    chooser = await list_at(bench, plan, lambda flow: flow % 8)
    listed_at = bench.now
    popped = watch_pops(bench)
    packets = {flow: 0 for flow in flows}
    targets = {}

    def modified(flow, cls):
        # After the restart each flow sends four packets 100 cycles apart
        packets[flow] += 1
        if packets[flow] >= 5:
            return SLEEP, bench.now + 100
        targets.setdefault(flow, []).append(bench.now + 100)
        return REINSERT, bench.now + 100

    for _ in range(300):
        await bench.step(done=bench.next_done(chooser))
    restarts = {}
    for flow in flows:
        restarts[flow] = bench.now
        await bench.step(wake=(flow, flow % 8, True), done=bench.next_done(modified))
        for _ in range(40):
            await bench.step(done=bench.next_done(modified))
    await run_for(bench, modified, 2000)

    for flow in flows:
        pops = popped.get(flow, [])
        if not pops:
            bench.model.error(f"flow {flow} listed {plan[flow]} ahead never left after its restart")
            continue
        first = pops[0][0] - restarts[flow]
        cocotb.log.info(f"flow {flow}, old entry {plan[flow] - (restarts[flow] - listed_at)} cycles "
                        f"ahead: left {first} cycles after its restart, {len(pops)} pops")
        if first > EXPRESS_BOUND:
            bench.model.error(f"flow {flow}: left {first} cycles after its restart")
        for (when, _), target in zip(pops[1:], targets.get(flow, [])):
            if when > target + RELEASE_BOUND:
                bench.model.error(f"flow {flow}: pop at {when}, listed for {target}")
        if len(pops) != 5:
            bench.model.error(f"flow {flow}: {len(pops)} pops after its restart, expected 5")

    # The old entries come due with nothing to release
    await run_for(bench, modified, L1_SPAN + 80000)
    for flow in flows:
        if len(popped.get(flow, [])) != 5:
            bench.model.error(f"flow {flow}: {len(popped.get(flow, []))} pops in all, expected 5")
    bench.finish()


@cocotb.test()
async def test_restart_then_far_spacing(dut):
    """After the restart the flow keeps a spacing beyond level 0, shorter and longer
    than its old one, while its old entry still waits in level 1. Each packet
    leaves on time, and passes ahead of time only list the flow again."""
    bench = Bench(dut, seed=89, budget=400000)
    await bench.reset()
    flows = [1200, 1201, 1202]
    old = 40000
    spacing = {1200: 3000, 1201: 12000, 1202: 70000}
    plan = {flow: old for flow in flows}
    chooser = await list_at(bench, plan, lambda flow: 2)
    popped = watch_pops(bench)
    due = {}
    sent = {flow: [] for flow in flows}

    def spaced(flow, cls):
        # A pass before the flow's time makes no decision and lists it again
        # at that time, as a pass whose interval grew does. The pass time is
        # that of its pop.
        passed = popped[flow][-1][0]
        if flow in due and passed < due[flow]:
            return REINSERT, due[flow]
        sent[flow].append(passed)
        if len(sent[flow]) >= 4:
            return SLEEP, bench.now + 50
        due[flow] = passed + spacing[flow]
        return REINSERT, due[flow]

    for _ in range(200):
        await bench.step(done=bench.next_done(chooser))
    restarts = {}
    for flow in flows:
        restarts[flow] = bench.now
        await bench.step(wake=(flow, 2, True), done=bench.next_done(spaced))
    await run_for(bench, spaced, 3 * 70000 + 8000)

    for flow in flows:
        cocotb.log.info(f"flow {flow}, spacing {spacing[flow]}: restarted at {restarts[flow]}, "
                        f"sent at {sent[flow]}, {len(popped.get(flow, []))} pops")
        if not sent[flow] or sent[flow][0] > restarts[flow] + EXPRESS_BOUND:
            bench.model.error(f"flow {flow}: first packet after its restart at {sent[flow][:1]}")
        if len(sent[flow]) != 4:
            bench.model.error(f"flow {flow}: {len(sent[flow])} packets, expected 4")
        for earlier, later in zip(sent[flow], sent[flow][1:]):
            if not spacing[flow] <= later - earlier <= spacing[flow] + RELEASE_BOUND:
                bench.model.error(f"flow {flow}: packets {later - earlier} cycles apart, "
                                  f"spacing {spacing[flow]}")
    bench.finish()


@cocotb.test()
async def test_restart_level0_entry(dut):
    """A restart of a flow listed in level 0 well ahead takes the flow out of its
    slot and lists it due now, so the flow leaves once, soon after the restart."""
    bench = Bench(dut, seed=97, budget=100000)
    await bench.reset()
    flows = [2400, 2401]
    plan = {flow: REACH - 100 for flow in flows}
    chooser = await list_at(bench, plan, lambda flow: 4)
    popped = watch_pops(bench)
    for _ in range(100):
        await bench.step(done=bench.next_done(chooser))
    restarts = {}
    for flow in flows:
        restarts[flow] = bench.now
        await bench.step(wake=(flow, 4, True), done=bench.next_done(chooser))
    await run_until_empty(bench, chooser, 4 * REACH)
    for flow in flows:
        pops = popped.get(flow, [])
        if len(pops) != 1:
            bench.model.error(f"flow {flow}: {len(pops)} pops, expected 1")
            continue
        if pops[0][0] > restarts[flow] + UNLINK_BOUND:
            bench.model.error(f"flow {flow}: left at {pops[0][0]}, restarted at {restarts[flow]}")
    bench.finish()
