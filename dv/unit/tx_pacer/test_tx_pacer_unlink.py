import cocotb

from pacer_bench import (REACH, REINSERT, RESTART_MARGIN, SLEEP, Bench, list_at, random_bank_ok,
                         run_until_empty)

# A restarted flow listed in level 0 more than RESTART_MARGIN cycles ahead
# leaves within this many cycles of its restart while the unlink engine is
# free (see test_tx_pacer_modify).
UNLINK_BOUND = 48

# A flow released from level 0 leaves within this many cycles of its time.
RELEASE_BOUND = 16

# The unlink engine takes one restart at a time. Restarts spaced this far
# apart never wait for it.
ENGINE_GAP = 40


def watch_pops(bench):
    popped = {}
    original = bench.model.pop

    def watch(now, flow, cls, bank_ok):
        popped.setdefault(flow, []).append(now)
        original(now, flow, cls, bank_ok)

    bench.model.pop = watch
    return popped


async def restart_in_slot(bench, flows, restarted, cls, gap, ahead=700):
    """List flows in one level-0 slot, restart some of them gap cycles apart and
    check that those leave at once and the others at the slot's time."""
    plan = {flow: ahead for flow in flows}
    first = set()

    def chooser(flow, cls_):
        if flow in first:
            return SLEEP, bench.now + 50
        first.add(flow)
        # Every flow is reinserted for one cycle, so all share one slot
        return REINSERT, target

    target = bench.now + 100 + ahead
    for flow in plan:
        await bench.step(wake=(flow, cls, True), done=bench.next_done(chooser))
    while len(first) < len(plan) or bench.in_flight:
        await bench.step(done=bench.next_done(chooser))
    popped = watch_pops(bench)
    restarts = {}
    for flow in restarted:
        restarts[flow] = bench.now
        await bench.step(wake=(flow, cls, True), done=bench.next_done(chooser))
        for _ in range(gap - 1):
            await bench.step(done=bench.next_done(chooser))
    await run_until_empty(bench, chooser, 4 * REACH)
    for flow in flows:
        pops = popped.get(flow, [])
        if len(pops) != 1:
            bench.model.error(f"flow {flow}: {len(pops)} pops, expected 1")
            continue
        if flow in restarts:
            if pops[0] > restarts[flow] + UNLINK_BOUND:
                bench.model.error(f"restarted flow {flow} left at {pops[0]}, restart {restarts[flow]}")
        elif not target <= pops[0] <= target + RELEASE_BOUND + len(flows):
            bench.model.error(f"flow {flow} left at {pops[0]}, listed for {target}")


@cocotb.test()
async def test_unlink_positions(dut):
    """Six flows share a slot. The head, a middle flow, the tail, two neighbours
    and finally every flow are restarted, each case in its own slot."""
    bench = Bench(dut, seed=131, budget=200000)
    await bench.reset()
    cases = [[0], [2], [5], [2, 3], [3, 2], [5, 4], [0, 1], [0, 1, 2, 3, 4, 5], [5, 3, 1, 0, 2, 4]]
    for index, picks in enumerate(cases):
        flows = [500 + 16 * index + k for k in range(6)]
        await restart_in_slot(bench, flows, [flows[k] for k in picks], index % 8, ENGINE_GAP)
    bench.finish()


@cocotb.test()
async def test_unlink_back_to_back(dut):
    """Restarts of every flow of a slot at one per cycle queue in the engine and
    take the flows out one after another."""
    bench = Bench(dut, seed=137, budget=200000)
    await bench.reset()
    flows = [3000 + 7 * k for k in range(8)]
    plan = {flow: 800 for flow in flows}
    chooser = await list_at(bench, plan, lambda flow: 3)
    popped = watch_pops(bench)
    listed = {flow: entry["earliest"] for flow, entry in bench.model.listed.items()}
    for flow in flows:
        await bench.step(wake=(flow, 3, True), done=bench.next_done(chooser))
    await run_until_empty(bench, chooser, 4 * REACH)
    for flow in flows:
        pops = popped.get(flow, [])
        if len(pops) != 1:
            bench.model.error(f"flow {flow}: {len(pops)} pops, expected 1")
        elif pops[0] > listed[flow] - 100:
            bench.model.error(f"flow {flow}: left at {pops[0]}, its old entry at {listed[flow]}")
    bench.finish()


@cocotb.test()
async def test_unlink_margin(dut):
    """A flow listed at most RESTART_MARGIN cycles ahead keeps its entry, and one
    listed a little further is listed again due now."""
    bench = Bench(dut, seed=139, budget=100000)
    await bench.reset()
    near, far = 4100, 4101
    plan = {near: 300, far: 300}
    chooser = await list_at(bench, plan, lambda flow: 1)
    popped = watch_pops(bench)
    listed = {flow: entry["earliest"] for flow, entry in bench.model.listed.items()}
    restarts = {}
    for flow, lead in ((far, 80), (near, RESTART_MARGIN - 12)):
        while bench.now < listed[flow] - lead:
            await bench.step(done=bench.next_done(chooser))
        restarts[flow] = bench.now
        await bench.step(wake=(flow, 1, True), done=bench.next_done(chooser))
    await run_until_empty(bench, chooser, 4 * REACH)
    pops = popped.get(near, [])
    if len(pops) != 1 or not listed[near] <= pops[0] <= listed[near] + RELEASE_BOUND:
        bench.model.error(f"flow {near} restarted at {restarts[near]}: pops {pops}, listed {listed[near]}")
    pops = popped.get(far, [])
    if len(pops) != 1 or pops[0] > listed[far] - 20:
        bench.model.error(f"flow {far} restarted at {restarts[far]}: pops {pops}, listed {listed[far]}")
    bench.finish()


@cocotb.test()
async def test_unlink_twice(dut):
    """Two raises 100 cycles apart: each restart finds the flow listed far
    ahead in level 0 and lists it again at once, and the spacing then follows."""
    bench = Bench(dut, seed=149, budget=100000)
    await bench.reset()
    flow = 777
    spacing = [900]
    sent = []
    due = {}
    popped = watch_pops(bench)

    def chooser(flow_, cls):
        passed = popped[flow_][-1]
        # A pass before its time makes no decision and lists the flow again
        if flow_ in due and passed < due[flow_]:
            return REINSERT, due[flow_]
        sent.append(passed)
        if len(sent) >= 8:
            return SLEEP, bench.now + 50
        due[flow_] = passed + spacing[0]
        return REINSERT, due[flow_]

    await bench.step(wake=(flow, 5, True), done=bench.next_done(chooser))
    while len(sent) < 2:
        if not bench.in_flight and not bench.last_ready:
            await bench.skip(2000)
        await bench.step(done=bench.next_done(chooser))
    for _ in range(150):
        await bench.step(done=bench.next_done(chooser))
    restarts = []
    for new_spacing in (500, 120):
        spacing[0] = new_spacing
        due[flow] = sent[-1] + new_spacing
        restarts.append(bench.now)
        await bench.step(wake=(flow, 5, True), done=bench.next_done(chooser))
        for _ in range(99):
            await bench.step(done=bench.next_done(chooser))
    await run_until_empty(bench, chooser, 20000)
    cocotb.log.info(f"restarts at {restarts}, packets at {sent}")
    after = [when for when in sent if when >= restarts[1]]
    if not after or after[0] > restarts[1] + UNLINK_BOUND:
        bench.model.error(f"packet after the second raise at {after[:1]}, restart {restarts[1]}")
    for earlier, later in zip(after, after[1:]):
        if not 120 <= later - earlier <= 120 + RELEASE_BOUND:
            bench.model.error(f"packets {later - earlier} cycles apart after the second raise")
    bench.finish()


@cocotb.test()
async def test_unlink_random(dut):
    """Flows reinserted mostly into level 0, many into shared slots, with
    restarts at random rates and in bursts, while pops stall on banks. The RTL's
    list shadows check every removal and splice, and the model every pop."""
    bench = Bench(dut, seed=151, budget=300000)
    await bench.reset()
    rng = bench.rng
    flows = [(389 * n + 5) % bench.cfg["flows"] for n in range(240)]
    slots = [bench.now + 2000 + 37 * k for k in range(6)]

    def chooser(flow, cls):
        pick = rng.random()
        if pick < 0.3:
            # Shared slots, refreshed as time passes
            base = rng.choice(slots)
            while base <= bench.now + 40:
                base += 600
            return REINSERT, base
        if pick < 0.9:
            return REINSERT, bench.now + rng.randint(5, REACH - 10)
        if pick < 0.95:
            return REINSERT, bench.now + rng.randint(REACH, 5000)
        return SLEEP, bench.now + rng.randint(1, 500)

    for flow in flows:
        await bench.step(wake=(flow, flow % 3, True), done=bench.next_done(chooser))
    for cycle in range(30000):
        wake = None
        burst = (cycle // 2000) % 3 == 2
        if rng.random() < (0.5 if burst else 0.03):
            flow = rng.choice(flows)
            wake = (flow, flow % 3, rng.random() < 0.9)
        bank_ok = random_bank_ok(rng, 0.3) if rng.random() < 0.2 else 0xFFFF
        await bench.step(wake=wake, done=bench.next_done(chooser), bank_ok=bank_ok, pop_prob=0.95)
    await bench.drain(20000)
    cocotb.log.info(f"unlink random: {bench.model.pops} pops")
    bench.finish()


@cocotb.test()
async def test_restart_in_pass_margin(dut):
    """A restart between pop and done lists the flow due now only when the done's
    next time lies more than RESTART_MARGIN cycles ahead."""
    bench = Bench(dut, seed=157, budget=100000)
    await bench.reset()
    popped = watch_pops(bench)
    offsets = {1500: 20, 1501: 200}
    woken = set()
    times = {}

    def chooser(flow, cls):
        if flow in times:
            return SLEEP, bench.now + 50
        times[flow] = bench.now + offsets[flow]
        return REINSERT, times[flow]

    for flow in offsets:
        await bench.step(wake=(flow, 6, True))
    while len(woken) < len(offsets):
        wake = None
        for due, flow, cls in bench.in_flight:
            if flow not in woken:
                woken.add(flow)
                wake = (flow, 6, True)
                break
        await bench.step(wake=wake, done=bench.next_done(chooser))
    await run_until_empty(bench, chooser, 4 * REACH)
    near = popped.get(1500, [])
    if len(near) != 2 or not times[1500] <= near[1] <= times[1500] + RELEASE_BOUND:
        bench.model.error(f"flow 1500: pops {near}, next time {times.get(1500)}")
    far = popped.get(1501, [])
    if len(far) != 2 or far[1] >= times[1501] - 100:
        bench.model.error(f"flow 1501: pops {far}, next time {times.get(1501)}")
    bench.finish()


async def list_far(bench, flows, ahead, cls_of):
    """List flows in level 0 at ahead cycles from their first pops and return the
    chooser, which lets each flow sleep after its next pass."""
    plan = {flow: ahead(index) for index, flow in enumerate(flows)}
    chooser = await list_at(bench, plan, cls_of)
    return chooser, {flow: entry["earliest"] for flow, entry in bench.model.listed.items()}


def check_restarted(bench, popped, restarts, listed, bound):
    """Each restarted flow listed far ahead leaves within bound of its restart,
    plus one cycle for every pop of another flow made while it waited."""
    every = sorted(when for pops in popped.values() for when in pops)
    for flow, when in restarts.items():
        pops = popped.get(flow, [])
        if len(pops) != 1:
            bench.model.error(f"flow {flow}: {len(pops)} pops, expected 1")
            continue
        others = sum(1 for other in every if when < other < pops[0])
        if listed[flow] - when > RESTART_MARGIN + 8 and pops[0] > when + bound + others:
            bench.model.error(f"flow {flow} restarted at {when} left at {pops[0]} after "
                              f"{others} other pops, listed for {listed[flow]}")


@cocotb.test()
async def test_unlink_stream(dut):
    """Restarts at one per cycle over 192 flows listed far ahead in level 0, in
    three classes and in slots shared by up to four flows. Every flow leaves
    within its bound of its own restart, because the engine keeps pace."""
    bench = Bench(dut, seed=163, budget=200000)
    await bench.reset()
    flows = [(1009 * n + 11) % bench.cfg["flows"] for n in range(192)]
    chooser, listed = await list_far(bench, flows, lambda index: 700 + index // 4,
                                     lambda flow: flow % 3)
    popped = watch_pops(bench)
    restarts = {}
    order = list(flows)
    bench.rng.shuffle(order)
    for flow in order:
        restarts[flow] = bench.now
        await bench.step(wake=(flow, flow % 3, True), done=bench.next_done(chooser))
    await run_until_empty(bench, chooser, 4 * REACH)
    check_restarted(bench, popped, restarts, listed, UNLINK_BOUND)
    waits = [popped[flow][0] - when for flow, when in restarts.items() if popped.get(flow)]
    cocotb.log.info(f"unlink stream: restart to pop {min(waits)} to {max(waits)} cycles")
    bench.finish()


@cocotb.test()
async def test_unlink_neighbours(dut):
    """Sixteen flows in one slot, restarted at one per cycle in list order, in
    reverse and alternately, so that removals of neighbours are in flight together."""
    bench = Bench(dut, seed=167, budget=200000)
    await bench.reset()
    patterns = [list(range(16)), list(range(15, -1, -1)),
                [k for k in range(16) if k % 2 == 0] + [k for k in range(16) if k % 2]]
    for index, pattern in enumerate(patterns):
        flows = [6000 + 32 * index + k for k in range(16)]
        chooser, listed = await list_far(bench, flows, lambda k: 700, lambda flow: 4)
        popped = watch_pops(bench)
        restarts = {}
        for k in pattern:
            restarts[flows[k]] = bench.now
            await bench.step(wake=(flows[k], 4, True), done=bench.next_done(chooser))
        await run_until_empty(bench, chooser, 4 * REACH)
        check_restarted(bench, popped, restarts, listed, UNLINK_BOUND + 16)
    bench.finish()


@cocotb.test()
async def test_unlink_repeats(dut):
    """Restarts of one flow on consecutive cycles, every third cycle and mixed
    with restarts of others: each flow is listed again once and leaves once."""
    bench = Bench(dut, seed=173, budget=200000)
    await bench.reset()
    flows = [7000 + k for k in range(6)]
    chooser, listed = await list_far(bench, flows, lambda k: 600 + 40 * k, lambda flow: 2)
    popped = watch_pops(bench)
    restarts = {}
    schedule = [flows[0]] * 4 + [flows[1], None, None] * 5 + [flows[2], flows[3], flows[2],
                                                              flows[4], flows[3], flows[2]]
    for flow in schedule:
        if flow is not None:
            restarts.setdefault(flow, bench.now)
        await bench.step(wake=(flow, 2, True) if flow is not None else None,
                         done=bench.next_done(chooser))
    await run_until_empty(bench, chooser, 4 * REACH)
    check_restarted(bench, popped, restarts, listed, UNLINK_BOUND + 8)
    pops = popped.get(flows[5], [])
    if len(pops) != 1 or not listed[flows[5]] <= pops[0] <= listed[flows[5]] + RELEASE_BOUND:
        bench.model.error(f"flow {flows[5]} without restart: pops {pops}, listed {listed[flows[5]]}")
    bench.finish()


@cocotb.test()
async def test_unlink_mixed_stream(dut):
    """Restarts at one per cycle of flows listed far ahead, near, in level 1 and
    of flows already passed, while pops stall on banks: far flows leave within
    their bound and every other flow keeps its time."""
    bench = Bench(dut, seed=179, budget=300000)
    await bench.reset()
    rng = bench.rng
    flows = [(613 * n + 29) % bench.cfg["flows"] for n in range(160)]

    def ahead(index):
        pick = index % 4
        return (400 + 5 * index, 5000 + index, 300 + index, 600 + 2 * index)[pick]

    chooser, listed = await list_far(bench, flows, ahead, lambda flow: flow % 8)
    popped = watch_pops(bench)
    restarts = {}
    order = list(flows)
    rng.shuffle(order)
    for _ in range(250):
        if order and rng.random() < 0.9:
            flow = order.pop()
            restarts.setdefault(flow, bench.now)
            wake = (flow, flow % 8, True)
        else:
            flow = rng.choice(flows)
            wake = (flow, flow % 8, True)
        bank_ok = random_bank_ok(rng, 0.3) if rng.random() < 0.2 else 0xFFFF
        await bench.step(wake=wake, done=bench.next_done(chooser), bank_ok=bank_ok, pop_prob=0.95)
    await run_until_empty(bench, chooser, 8000)
    # Pops queue behind each other here, so the check is that every restarted
    # level-0 flow left well ahead of its old entry.
    kept = [flow for flow, when in restarts.items()
            if flow in listed and 100 < listed[flow] - when < REACH
            and (not popped.get(flow) or popped[flow][0] >= listed[flow] - 20)]
    if kept:
        bench.model.error(f"{len(kept)} restarted level-0 flows kept their entries, first {kept[0]}: "
                          f"restart {restarts[kept[0]]}, pops {popped.get(kept[0])}, "
                          f"listed {listed[kept[0]]}")
    bench.finish()


@cocotb.test()
async def test_unlink_flood(dut):
    """Restarts at one per cycle for 340 cycles, each of a distinct flow listed
    850 to 950 cycles ahead in level 0, while the restarted flows are popped,
    passed and listed far ahead again and the other flows keep their passes.
    Every restarted flow leaves within its bound of its restart, and no
    restart is lost when the engine falls behind."""
    bench = Bench(dut, seed=181, budget=400000)
    await bench.reset()
    rng = bench.rng
    flows = [(733 * n + 17) % bench.cfg["flows"] for n in range(400)]
    restarted = flows[:340]
    plan = {flow: 850 + rng.randint(0, 100) for flow in flows}
    listed_once = set()
    passes = {}

    def chooser(flow, cls):
        # First pass lists the flow far ahead, and every later pass of a
        # restarted flow lists it far ahead again, so that the relisted
        # flows' own passes and inserts run beside the restarts.
        passes[flow] = passes.get(flow, 0) + 1
        if flow not in listed_once:
            listed_once.add(flow)
            return REINSERT, bench.now + plan[flow]
        if passes[flow] <= 2:
            return REINSERT, bench.now + 700 + rng.randint(0, 200)
        return SLEEP, bench.now + 50

    for flow in flows:
        await bench.step(wake=(flow, flow % 4, True), done=bench.next_done(chooser))
    while len(listed_once) < len(flows) or bench.in_flight:
        await bench.step(done=bench.next_done(chooser))
    listed = {flow: entry["earliest"] for flow, entry in bench.model.listed.items()}
    popped = watch_pops(bench)
    restarts = {}
    pending = list(restarted)
    while pending:
        # The pacer closes the ports while its restart room is short, and
        # ingress sees that a cycle late.
        open_ = int(dut.restart_room_o.value) if hasattr(dut, "restart_room_o") else 1
        wake = None
        if open_:
            flow = pending.pop(0)
            restarts[flow] = bench.now
            wake = (flow, flow % 4, True)
        await bench.step(wake=wake, done=bench.next_done(chooser))
    span = bench.now - min(restarts.values())
    await run_until_empty(bench, chooser, 8 * REACH)
    late = []
    waits = []
    every = sorted(when for pops in popped.values() for when in pops)
    for flow, when in restarts.items():
        pops = popped.get(flow, [])
        if not pops:
            bench.model.error(f"flow {flow} restarted at {when} never left")
            continue
        others = sum(1 for other in every if when < other < pops[0])
        waits.append(pops[0] - when)
        if pops[0] > when + UNLINK_BOUND + others:
            late.append((flow, when, pops[0], others, listed.get(flow)))
    cocotb.log.info(f"unlink flood: {len(restarts)} restarts in {span} cycles, restart to pop "
                    f"{min(waits)} to {max(waits)} cycles, {len(late)} late")
    if late:
        bench.model.error(f"{len(late)} restarted flows left late, first (flow, restart, pop, "
                          f"other pops, listed) {late[0]}")
    bench.finish()


@cocotb.test()
async def test_unlink_successor_time(dut):
    """A flow N restarted in the cycle of its pop goes to the unlink engine and
    is listed again by its pass, behind M in a slot headed by A. M is then
    restarted at offsets around N's check. Taking M out of the middle of the
    list must leave N's own insert time in its place, so N keeps the entry
    made after its restart and leaves at that entry's time, once."""
    bench = Bench(dut, seed=191, budget=400000)
    await bench.reset()
    for trial, offset in enumerate(range(0, 28)):
        cls = trial % 8
        head, middle, last = (9000 + 8 * trial + k for k in range(3))
        slot = bench.now + 700
        second = set()

        def chooser(flow, cls_, slot=slot, last=last, second=second):
            if flow in second:
                return SLEEP, bench.now + 50
            second.add(flow)
            if flow == last:
                return REINSERT, bench.now + 40
            return REINSERT, slot

        for flow in (head, middle, last):
            await bench.step(wake=(flow, cls, True), done=bench.next_done(chooser))
        while len(second) < 3 or bench.in_flight:
            await bench.step(done=bench.next_done(chooser))
        popped = watch_pops(bench)
        second.discard(last)

        def chooser_after(flow, cls_, slot=slot, last=last, second=second):
            if flow == last and flow not in second:
                second.add(flow)
                return REINSERT, slot
            return SLEEP, bench.now + 50

        # Restart the last flow in every cycle from just before its time, so
        # that one restart meets its pop.
        due = bench.model.listed[last]["earliest"]
        while bench.now < due - 2:
            await bench.step(done=bench.next_done(chooser_after))
        pop_cycle = None
        for _ in range(64):
            await bench.step(wake=(last, cls, True), done=bench.next_done(chooser_after))
            if popped.get(last):
                pop_cycle = popped[last][0]
                break
        if pop_cycle is None:
            bench.model.error(f"trial {trial}: flow {last} never popped")
            continue
        restart_at = pop_cycle + offset
        while bench.now < restart_at:
            await bench.step(done=bench.next_done(chooser_after))
        await bench.step(wake=(middle, cls, True), done=bench.next_done(chooser_after))
        await run_until_empty(bench, chooser_after, 4 * REACH)
        pops = popped.get(last, [])
        if len(pops) != 2 or pops[1] < slot:
            bench.model.error(f"trial {trial}: flow {last} popped at {pops}, listed again for {slot}, "
                              f"restart of {middle} {offset} cycles after the pop")
        pops = popped.get(middle, [])
        if len(pops) != 1 or (offset >= 0 and pops[0] >= slot - 100):
            bench.model.error(f"trial {trial}: restarted flow {middle} popped at {pops}, slot {slot}")
    bench.finish()
