import math
import os

import cocotb

from pacer_bench import (DISCARD, L1_SPAN, REACH, REINSERT, SLEEP, TIME_WRITE_BOUND, Bench,
                         all_flows_level1, check_far_lateness, list_at, random_bank_ok,
                         run_until_empty)

L1_SLOT = L1_SPAN // 2048


@cocotb.test()
async def test_random_traffic(dut):
    """Random wakes, pops, dones and bank holds over many flows; nothing lost or doubled."""
    bench = Bench(dut, seed=int(os.environ.get("PACER_SEED", "3")), budget=400000)
    await bench.reset()
    rng = bench.rng
    flows = list(range(0, bench.cfg["flows"], max(1, bench.cfg["flows"] // 3000)))

    def chooser(flow, cls):
        pick = rng.random()
        if pick < 0.55:
            return REINSERT, bench.now + rng.choice([rng.randint(-50, 40), rng.randint(0, 800),
                                                     rng.randint(800, 3000)])
        if pick < 0.9:
            return SLEEP, bench.now + rng.randint(-100, 1500)
        return DISCARD, rng.randint(0, 1 << 20)

    for _ in range(15000):
        wake = None
        if rng.random() < 0.5:
            flow = rng.choice(flows)
            restart = rng.random() < 0.05
            cls = rng.randint(0, 7) if restart else bench.model.stored.get(flow, (0, 0))[1]
            wake = (flow, cls, restart)
        done = bench.next_done(chooser) if rng.random() < 0.9 else None
        bank_ok = random_bank_ok(rng, 0.2) if rng.random() < 0.5 else 0xFFFF
        await bench.step(wake=wake, done=done, bank_ok=bank_ok, pop_prob=0.85)
    await bench.drain(20000)
    lateness = bench.model.lateness
    cocotb.log.info(f"random traffic: {bench.model.pops} pops, {bench.model.inserts} inserts, "
                    f"lateness mean {sum(lateness) / max(1, len(lateness)):.1f} max {max(lateness, default=0)}")
    bench.finish()


@cocotb.test()
async def test_level1_span(dut):
    """Times across the level-1 span leave at their time, none early and at most a few cycles late."""
    bench = Bench(dut, seed=19, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [(37 * n + 5) % bench.cfg["flows"] for n in range(200)]
    edges = [REACH + 1, REACH + 2, 1023, 1024, 1025, 1535, 1536, 2047, 2048, 4096,
             L1_SPAN - 1024, L1_SPAN - 600, L1_SPAN - 513, L1_SPAN - 100]
    plan = {}
    for index, flow in enumerate(flows):
        if index < len(edges):
            plan[flow] = edges[index]
        else:
            plan[flow] = int(math.exp(rng.uniform(math.log(REACH + 1), math.log(L1_SPAN - 200))))
    chooser = await list_at(bench, plan, lambda flow: flow % 8)
    await run_until_empty(bench, chooser, L1_SPAN + 20000)
    check_far_lateness(bench, 8, "level-1 span")
    if len(bench.model.far_lateness) != len(flows):
        bench.model.error(f"{len(bench.model.far_lateness)} of {len(flows)} far flows measured")
    bench.finish()


@cocotb.test()
async def test_overflow(dut):
    """Times beyond the level-1 span pass through the overflow list and leave on time."""
    bench = Bench(dut, seed=23, budget=200000)
    await bench.reset()
    offsets = [L1_SPAN + 1, L1_SPAN + 300, L1_SPAN + 512, L1_SPAN + 1000, L1_SPAN + 77777,
               int(1.5 * L1_SPAN) + 3, 2 * L1_SPAN - 1, 2 * L1_SPAN + 4321]
    plan = {1000 + 13 * n: offset for n, offset in enumerate(offsets)}
    # The interval clamp: this flow stays listed far past the end of the test
    clamped = 999
    plan[clamped] = 1 << 30
    chooser = await list_at(bench, plan, lambda flow: 3)
    stop = bench.now + 2 * L1_SPAN + 10000
    while bench.now < stop and (len(bench.model.listed) > 1 or bench.in_flight):
        if not bench.in_flight and not bench.last_ready:
            await bench.skip(min(200000, max(1, stop - bench.now)))
        await bench.step(done=bench.next_done(chooser))
    if clamped not in bench.model.listed:
        bench.model.error("flow at the interval clamp left the pacer")
    if len(bench.model.listed) != 1:
        bench.model.error(f"{len(bench.model.listed) - 1} overflow flows never left")
    check_far_lateness(bench, 8, "overflow")
    bench.finish()


@cocotb.test()
async def test_restart_level1(dut):
    """SETUP of a flow listed in level 1 or the overflow list brings it out within a revolution."""
    bench = Bench(dut, seed=29, budget=200000)
    await bench.reset()
    in_level1, in_overflow, untouched = 4242, 4243, 4244
    plan = {in_level1: 500000, in_overflow: int(1.6 * L1_SPAN), untouched: 300000}
    chooser = await list_at(bench, plan, lambda flow: 1)
    for _ in range(2000):
        await bench.step()
    restart_at = bench.now
    await bench.step(wake=(in_level1, 5, True))
    await bench.step(wake=(in_overflow, 6, True))
    popped = {}
    original = bench.model.pop

    def watch(now, flow, cls, bank_ok):
        popped[flow] = (now, cls)
        original(now, flow, cls, bank_ok)

    bench.model.pop = watch
    await run_until_empty(bench, chooser, 2 * L1_SPAN)
    for flow, cls in ((in_level1, 5), (in_overflow, 6)):
        if flow not in popped:
            bench.model.error(f"restarted flow {flow} never left")
            continue
        when, got = popped[flow]
        cocotb.log.info(f"restarted flow {flow} left {when - restart_at} cycles after its SETUP")
        if got != cls:
            bench.model.error(f"restarted flow {flow} left in class {got}, expected {cls}")
        if when - restart_at > L1_SPAN + 4096:
            bench.model.error(f"restarted flow {flow} left {when - restart_at} cycles after SETUP")
    if in_level1 in popped and popped[in_level1][0] > restart_at + plan[in_level1]:
        bench.model.error("restarted level-1 flow left after its old time")
    bench.finish()


@cocotb.test()
async def test_setup_burst(dut):
    """All 16,384 flows set up one per cycle, then every 16,700 cycles through level 1, each on time."""
    bench = Bench(dut, seed=31, budget=200000)
    await bench.reset()
    await all_flows_level1(bench, setup_gap=1)



def watch_pops(bench):
    """First pop cycle of every flow from now on."""
    popped = {}
    original = bench.model.pop

    def watch(now, flow, cls, bank_ok):
        popped.setdefault(flow, now)
        original(now, flow, cls, bank_ok)

    bench.model.pop = watch
    return popped


def last_far_lateness(bench, flows):
    last = {}
    for entry in bench.model.far_lateness:
        if entry[1] in flows:
            last[entry[1]] = entry
    return last


@cocotb.test()
async def test_time_base_forward(dut):
    """A forward write of the time base by more than half the wheel: every listed flow is read in the new base."""
    bench = Bench(dut, seed=41, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [(53 * n + 11) % bench.cfg["flows"] for n in range(300)]
    plan = {flow: rng.randint(REACH + 100, 300000) for flow in flows[:280]}
    plan.update({flow: rng.randint(L1_SPAN + 1000, L1_SPAN + 100000) for flow in flows[280:]})
    chooser = await list_at(bench, plan, lambda flow: flow % 8)
    for _ in range(500):
        await bench.step(done=bench.next_done(chooser))

    # 1,500 level-1 slots ahead: the times in level 1 are past, the overflow
    # times still ahead. Each flow that leaves is listed again while the
    # sweep runs.
    jump = 1500 * 512
    await bench.write_time(jump)
    jumped_at = bench.now
    popped = watch_pops(bench)
    again = set()

    def after_jump(flow, cls):
        if flow in again:
            return SLEEP, bench.now + 50
        again.add(flow)
        return REINSERT, bench.now + rng.randint(REACH + 100, 200000)

    await run_until_empty(bench, after_jump, 2 * L1_SPAN)
    past = [flow for flow in flows if plan[flow] < jump]
    waits = [popped.get(flow, bench.now) - jumped_at for flow in past]
    late = [entry for entry in last_far_lateness(bench, again).values() if entry[0] > 16]
    cocotb.log.info(f"time base forward: {len(past)} past flows out {max(waits)} cycles after the write, "
                    f"{len(again)} flows listed again, "
                    f"{len(late)} of them later than 16 cycles")
    if len(again) != len(flows):
        bench.model.error(f"{len(flows) - len(again)} flows never left after the write")
    if max(waits) > TIME_WRITE_BOUND:
        bench.model.error(f"a past flow left {max(waits)} cycles after the write")
    if late:
        bench.model.error(f"{len(late)} releases late by more than 16, first {late[0]}")
    bench.finish()


@cocotb.test()
async def test_time_base_backward(dut):
    """A backward write of the time base: flows in level 1 leave at their stored time in the new base."""
    bench = Bench(dut, seed=43, now_start=1 << 24, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [(61 * n + 7) % bench.cfg["flows"] for n in range(200)]
    # Far enough that none has reached level 0 at the write, where a flow
    # keeps the delay it has left.
    plan = {flow: rng.randint(20000, 100000) for flow in flows}
    chooser = await list_at(bench, plan, lambda flow: flow % 8)
    for _ in range(500):
        await bench.step(done=bench.next_done(chooser))

    await bench.write_time(-300 * 512)
    bench.model.far_lateness.clear()
    await run_until_empty(bench, chooser, 2 * L1_SPAN)
    last = last_far_lateness(bench, set(flows))
    worst = max((entry[0] for entry in last.values()), default=0)
    cocotb.log.info(f"time base backward: {len(last)} flows left, lateness max {worst}")
    if len(last) != len(flows):
        bench.model.error(f"{len(flows) - len(last)} flows never left after the write")
    if worst > 16:
        bench.model.error(f"a flow left {worst} cycles after its stored time")
    bench.finish()


async def sweep_rounds(bench, probe, others, offsets):
    """A reinsert into the slot some offset ahead of the sweep after each time-base write.

    The offsets run that slot along the sweep, so that in one round the
    probe's level-1 insert issues in the cycle before the sweep starts its
    slot. The other flows are listed in that slot before the write, so its
    lists hold flows when the probe is inserted. Their times lie before the
    write, so they leave once the sweep reaches them.
    """
    rounds = 0
    for ahead in offsets:
        flows = others + [probe]
        for flow in flows:
            await bench.step(wake=(flow, flow % 8, True))
        while len(bench.in_flight) < len(flows):
            await bench.step()
        held = {flow: cls for _, flow, cls in bench.in_flight}
        bench.in_flight.clear()

        # Eight cycles into a slot, so no slot comes due in the first 56
        # cycles of the sweep
        base = (bench.now // L1_SLOT + 3000) * L1_SLOT + 8
        target = base // L1_SLOT + ahead
        early = (target - 2048) * L1_SLOT + L1_SLOT // 2
        for flow in others:
            await bench.step(done=(flow, REINSERT, held[flow], early))
        for _ in range(40):
            await bench.step()

        await bench.write_time(base - bench.now)
        for _ in range(4):
            await bench.step()
        await bench.step(done=(probe, REINSERT, held[probe], target * L1_SLOT + L1_SLOT // 2))
        await run_until_empty(bench, lambda f, c: (SLEEP, bench.now + 50), 30 * L1_SLOT,
                              skip_limit=4 * L1_SLOT)
        rounds += 1
        if bench.model.errors:
            break

    released = [entry for entry in bench.model.far_lateness if entry[1] == probe]
    late = [entry for entry in released if entry[0] > 16]
    cocotb.log.info(f"sweep inserts: {len(released)} of {rounds} probe reinserts left, "
                    f"lateness max {max((entry[0] for entry in released), default=0)}")
    if len(released) != rounds:
        bench.model.error(f"{rounds - len(released)} probe reinserts never left")
    if late:
        bench.model.error(f"{len(late)} probe releases late by more than 16, first {late[0]}")


@cocotb.test()
async def test_time_base_sweep_insert(dut):
    """A level-1 insert into an empty list in the cycle before the sweep starts its slot."""
    bench = Bench(dut, seed=47, budget=200000)
    await bench.reset()
    await sweep_rounds(bench, 777, [], range(2, 26))
    bench.finish()


@cocotb.test()
async def test_time_base_sweep_insert_listed(dut):
    """The same insert onto lists that hold flows, where it must not be lost."""
    bench = Bench(dut, seed=53, budget=200000)
    await bench.reset()
    await sweep_rounds(bench, 777, [300 + 41 * n for n in range(8)], range(2, 26))
    bench.finish()
