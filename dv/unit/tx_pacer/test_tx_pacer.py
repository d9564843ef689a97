"""Unit tests of the transmit pacer against a reference queue model."""

import cocotb

from pacer_bench import (CONFIGS, DISCARD, REINSERT, SLEEP, Bench, all_flows_level1, link_bank,
                         random_bank_ok, run_until_empty, steady_state)


@cocotb.test()
async def test_directed_rules(dut):
    """Wake, sleep, discard and their same-cycle meetings, one flow at a time."""
    bench = Bench(dut, seed=11)
    await bench.reset()
    model = bench.model

    async def wait_pop(flow, limit=3000):
        for _ in range(limit):
            if flow in model.pipe:
                return
            await bench.step()
        model.error(f"flow {flow} did not pop within {limit} cycles")

    async def idle(cycles):
        for _ in range(cycles):
            await bench.step(pop_prob=0.0)

    def take(flow):
        for index, entry in enumerate(bench.in_flight):
            if entry[1] == flow:
                del bench.in_flight[index]
                return entry[2]
        model.error(f"flow {flow} not in flight")
        return 0

    # Restart wake lists an idle flow at once, in the wake's class
    wake_cycle = bench.now
    await bench.step(wake=(5, 2, True))
    await wait_pop(5)
    cocotb.log.info(f"restart wake to first pop: {bench.now - 1 - wake_cycle} cycles")
    cls = take(5)

    # Sleep, then a plain wake: listed at the stored time
    await bench.step(done=(5, SLEEP, cls, bench.now + 200))
    await bench.step(wake=(5, 2, False))
    await wait_pop(5)
    cls = take(5)

    # Sleep and wake of the flow in one cycle: the wake turns it into a reinsert
    await bench.step(done=(5, SLEEP, cls, bench.now + 120), wake=(5, 2, False))
    await wait_pop(5)
    cls = take(5)

    # Wake while in the pipeline, then sleep
    await bench.step(wake=(5, 2, False))
    await idle(3)
    await bench.step(done=(5, SLEEP, cls, bench.now + 60))
    await wait_pop(5)
    cls = take(5)

    # Discard forgets an unwoken flow
    await bench.step(done=(5, DISCARD, cls, 0))
    await idle(400)
    if 5 in model.listed or 5 in model.pipe:
        model.error("discarded flow still scheduled in the model")

    # Set up again with another class while in the pipeline: discard relists it
    await bench.step(wake=(7, 1, True))
    await wait_pop(7)
    cls = take(7)
    await bench.step(wake=(7, 4, True))
    await bench.step(done=(7, DISCARD, cls, 0))
    await wait_pop(7)
    cls = take(7)

    # Wake and restart on a listed flow change nothing that pops
    await bench.step(done=(7, REINSERT, cls, bench.now + 300))
    await bench.step(wake=(7, 4, False))
    await bench.step(wake=(7, 4, True))
    await wait_pop(7)
    cls = take(7)

    # Back-to-back: sleep, then a wake in the very next cycle reads that sleep's time
    await bench.step(done=(7, SLEEP, cls, bench.now + 500))
    await bench.step(wake=(7, 4, False))
    await wait_pop(7)
    take(7)

    # Times in the past are due now
    await bench.step(wake=(9, 3, True))
    await wait_pop(9)
    cls = take(9)
    await bench.step(done=(9, REINSERT, cls, bench.now - 5000))
    await wait_pop(9)
    bench.in_flight = [[0, 9, take(9)]]
    await bench.drain(5000)
    bench.finish()


@cocotb.test()
async def test_crowded_slot(dut):
    """64 flows due in one slot all leave, none early, at the pop rate the stripes allow."""
    bench = Bench(dut, seed=5)
    await bench.reset()
    model = bench.model
    flows = [(17 * n + 3) % bench.cfg["flows"] for n in range(64)]
    for flow in flows:
        await bench.step(wake=(flow, 6, True), pop_prob=0.0)
    for _ in range(20):
        await bench.step(pop_prob=0.0)
    # Take all 64 through the pipeline and reinsert them at one time
    target = bench.now + 600
    taken = set()
    while len(taken) < len(flows) or bench.in_flight:
        done = None
        if bench.in_flight and bench.in_flight[0][0] <= bench.cycle:
            _, flow, cls = bench.in_flight.pop(0)
            done = (flow, REINSERT, cls, target)
        pops = model.pops
        await bench.step(done=done, pop_prob=1.0 if len(taken) < len(flows) else 0.0)
        if model.pops > pops:
            taken.add(bench.in_flight[-1][1])
    assert bench.now < target - 100, f"setup ran {bench.now - target} cycles past the target time"
    pops_before = model.pops
    first = last = None
    while any(flow in model.listed for flow in flows):
        await bench.step(pop_prob=1.0, done=bench.next_done(lambda f, c: (SLEEP, bench.now + 50)))
        if model.pops > pops_before and first is None:
            first = bench.now - 1
        if bench.now > target + 2000:
            break
    last = bench.now - 1
    missing = [flow for flow in flows if flow in model.listed]
    if missing:
        model.error(f"{len(missing)} flows of the crowded slot never left")
    cocotb.log.info(f"crowded slot: first pop {first - target} cycles after the slot time, "
                    f"64th pop {last - target} cycles after it")
    await bench.drain(5000)
    bench.finish()


@cocotb.test()
async def test_throughput(dut):
    """Every flow listed: one pop and one reinsert per cycle, sustained."""
    bench = Bench(dut, seed=7, budget=400000)
    await bench.reset()
    flows = bench.cfg["flows"]
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + 8, flow, cls])
    pop_rate, insert_rate = await steady_state(bench, flows, list(range(8)), 10000, 0.0, (100, 1000))
    cocotb.log.info(f"throughput, {flows} flows over 8 classes: {pop_rate:.4f} pops and "
                    f"{insert_rate:.4f} inserts per cycle")
    one_rate, one_insert = await steady_state(bench, 0, [0], 5000, 0.05, (100, 1000))
    cocotb.log.info(f"throughput with 5% of banks held: {one_rate:.4f} pops and "
                    f"{one_insert:.4f} inserts per cycle")
    if pop_rate < 0.98:
        bench.model.error(f"pop rate {pop_rate:.4f} below 0.98")
    if insert_rate < 0.98:
        bench.model.error(f"insert rate {insert_rate:.4f} below 0.98")
    bench.finish()


@cocotb.test()
async def test_one_class_paced(dut):
    """All flows of one class at short intervals: releases keep up and stay on time."""
    bench = Bench(dut, seed=9, budget=400000)
    await bench.reset()
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + 6, flow, cls])
    pop_rate, insert_rate = await steady_state(bench, 700, [3], 8000, 0.0, (700, 800))
    lateness = bench.model.lateness[-5000:]
    cocotb.log.info(f"one class, 700 flows every 700-800 cycles: {pop_rate:.4f} pops and "
                    f"{insert_rate:.4f} inserts per cycle, lateness mean "
                    f"{sum(lateness) / max(1, len(lateness)):.1f} max {max(lateness, default=0)}")
    bench.finish()


@cocotb.test()
async def test_stamp_alias(dut):
    """Stored times across the stamp wrap and past the alias point stay safe."""
    stamp_w = CONFIGS[int(dut.CfgSel.value)]["stamp_w"]
    bench = Bench(dut, seed=13, now_start=(1 << stamp_w) - 3000, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = list(range(0, 400))
    for flow in flows:
        await bench.step(wake=(flow, flow % 8, True),
                         done=bench.next_done(lambda f, c: (SLEEP, bench.now + rng.randint(0, 600))))
    for _ in range(6000):
        wake = None
        if rng.random() < 0.3:
            flow = rng.choice(flows)
            wake = (flow, bench.model.stored.get(flow, (0, 0))[1], False)
        done = bench.next_done(lambda f, c: (rng.choice([SLEEP, REINSERT]), bench.now + rng.randint(0, 600)))
        await bench.step(wake=wake, done=done)
    await bench.drain(5000)
    # The counter jumps by more than half the stamp range, so every stored
    # time reads as far ahead and is taken as due; wakes must still list each
    # flow exactly once.
    bench.now += (1 << (stamp_w - 1)) + 1000
    for flow in flows:
        await bench.step(wake=(flow, bench.model.stored.get(flow, (0, 0))[1], False))
    await bench.drain(20000)
    bench.finish()


@cocotb.test()
async def test_one_link_bank(dut):
    """Every flow in one link bank: pops read that bank while its writes wait in the buffer."""
    bench = Bench(dut, seed=17, budget=200000)
    await bench.reset()
    rng = bench.rng
    flow_bits = bench.cfg["flows"].bit_length() - 1
    flows = [flow for flow in range(bench.cfg["flows"]) if link_bank(flow, flow_bits) == 0][:100]
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + 4, flow, cls])

    def again(flow, cls):
        return REINSERT, bench.now + (rng.randint(1, 4) if rng.random() < 0.5 else rng.randint(40, 120))

    for flow in flows:
        await bench.step(wake=(flow, 1, True), pop_prob=1.0, done=bench.next_done(again))
    for _ in range(6000):
        await bench.step(done=bench.next_done(again), pop_prob=1.0)
    await bench.drain(5000)
    bench.finish()


@cocotb.test()
async def test_all_flows_level1(dut):
    """All 16,384 flows every 16,700 cycles through level 1 at one pop per cycle, each on time."""
    bench = Bench(dut, seed=31, budget=200000)
    await bench.reset()
    # Setup wakes come one per two cycles, so that the setup holds no pops
    # (test_tx_pacer_long.test_setup_burst covers one per cycle).
    await all_flows_level1(bench, setup_gap=2)


@cocotb.test()
async def test_one_time_bank(dut):
    """Wakes of sleeping far flows at one per cycle and far reinserts, all in one time RAM bank."""
    bench = Bench(dut, seed=37, budget=200000)
    await bench.reset()
    rng = bench.rng
    flow_bits = bench.cfg["flows"].bit_length() - 1
    same_bank = [flow for flow in range(bench.cfg["flows"]) if link_bank(flow, flow_bits, 2) == 0]
    sleepers = same_bank[:1500]
    cyclers = same_bank[1500:1900]
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + 6, flow, cls])
    phase = {"sleep": True}

    def chooser(flow, cls):
        if flow in sleeper_set and phase["sleep"]:
            return SLEEP, bench.now + rng.randint(4000, 9000)
        if flow in sleeper_set:
            return SLEEP, bench.now + 50
        return REINSERT, bench.now + rng.randint(1000, 3000)

    sleeper_set = set(sleepers)

    # Sleepers go to sleep with far times, cyclers keep reinserting far
    for flow in sleepers + cyclers:
        await bench.step(wake=(flow, rng.randint(0, 7), True), done=bench.next_done(chooser))
    while any(flow in bench.model.listed or flow in bench.model.pipe for flow in sleepers):
        await bench.step(done=bench.next_done(chooser))

    # Every sleeper is woken at one per cycle, each wake a time RAM read in
    # the same bank as the far stores of the cyclers
    phase["sleep"] = False
    for flow in sleepers:
        await bench.step(wake=(flow, bench.model.stored.get(flow, (0, 0))[1], False),
                         done=bench.next_done(chooser))
    for flow in cyclers:
        sleeper_set.add(flow)
    await run_until_empty(bench, chooser, 200000)
    cocotb.log.info(f"one time RAM bank: {bench.model.pops} pops, {bench.model.inserts} inserts")
    bench.finish()



# A pass ends TxPipeDepth = 14 cycles after its pop and its done follows a
# cycle later. A flow whose next time has come is popped again LONE_LOOP
# cycles after its last pop (Timing bounds).
LONE_LOOP = 18
LONE_DONE = 15


@cocotb.test()
async def test_lone_loop(dut):
    """One flow alone, its done 15 cycles after each pop and its next time spaced from its
    eligible times: popped again 18 cycles after a pop whose next time has come, and at its
    spacing within 0.5% over 200 pops from one per 18.4 cycles to one per 40."""
    bench = Bench(dut, seed=41)
    await bench.reset()
    model = bench.model
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + LONE_DONE - 1, flow, cls])
    pops = []
    model_pop = model.pop

    def pop(now, flow, cls, bank_ok):
        pops.append(now)
        model_pop(now, flow, cls, bank_ok)

    model.pop = pop
    # Spacings in tenths of a cycle, 0 for a next time that has always come
    for tenths in (0, 184, 190, 200, 210, 240, 250, 260, 400):
        pops.clear()
        chain = {"count": 0}

        def chooser(flow, cls):
            chain["count"] += 1
            return REINSERT, pops[0] + -(-tenths * chain["count"] // 10)

        await bench.step(wake=(3, 1, True))
        while len(pops) < 202:
            await bench.step(done=bench.next_done(chooser))
        gaps = [later - earlier for earlier, later in zip(pops[1:], pops[2:])]
        mean = (pops[-1] - pops[1]) / (len(pops) - 2)
        cocotb.log.info(f"spacing {tenths / 10}: pops {min(gaps)} to {max(gaps)} cycles apart, "
                        f"mean {mean:.3f}")
        if tenths == 0 and set(gaps) != {LONE_LOOP}:
            model.error(f"flow due at once popped {min(gaps)} to {max(gaps)} cycles apart, "
                        f"not {LONE_LOOP}")
        if tenths and abs(mean / (tenths / 10) - 1) > 0.005:
            model.error(f"spacing {tenths / 10}: one pop per {mean:.3f} cycles")
        await bench.drain(5000, lambda f, c: (DISCARD, 0))
    bench.finish()


@cocotb.test()
async def test_near_crowd(dut):
    """Flows of two classes whose next times lie 0 to 20 cycles after their dones, with pops
    thinned and banks held, so that near flows meet full stripes, splices in flight and one
    another: none leaves early, none is lost."""
    bench = Bench(dut, seed=43, budget=60000)
    await bench.reset()
    rng = bench.rng
    flows = [(29 * n + 5) % bench.cfg["flows"] for n in range(120)]
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + rng.randint(6, 14),
                                                             flow, cls])

    def again(flow, cls):
        return REINSERT, bench.now + rng.choice([rng.randint(-5, 20), rng.randint(0, 3)])

    for flow in flows:
        await bench.step(wake=(flow, flow % 2, True), done=bench.next_done(again))
    for cycle in range(8000):
        thin = 0.3 if (cycle // 500) % 2 else 1.0
        await bench.step(done=bench.next_done(again), pop_prob=thin,
                         bank_ok=random_bank_ok(rng, 0.1))
    await bench.drain(5000)
    cocotb.log.info(f"near crowd: {bench.model.pops} pops, lateness max "
                    f"{max(bench.model.lateness, default=0)}")
    bench.finish()
