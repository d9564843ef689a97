"""Ready-list sequences where a pop or a link read meets the write it depends on."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from pacer_bench import REINSERT, SLEEP, Bench, PacerModel, bank_of, link_bank, run_until_empty


async def list_in_slots(bench, flows, cls, per_slot, lead):
    """List flows per_slot to a slot in consecutive slots from lead cycles ahead, with pops held after."""
    base = bench.now + lead
    slot = {flow: index // per_slot for index, flow in enumerate(flows)}
    started = set()

    def chooser(flow, flow_cls):
        if flow not in started:
            started.add(flow)
            return REINSERT, base + slot[flow]
        return SLEEP, bench.now + 50

    for flow in flows:
        await bench.step(wake=(flow, cls, True), done=bench.next_done(chooser))
    while len(started) < len(flows) or bench.in_flight:
        await bench.step(done=bench.next_done(chooser))
    return base + slot[flows[-1]]


async def hold_pops_until(bench, time):
    while bench.now < time:
        await bench.step(pop_prob=0.0)


@cocotb.test()
async def test_joined_lists_with_pushes(dut):
    """Every stripe full and later lists joined, then pops that relist each flow a few cycles ahead."""
    bench = Bench(dut, seed=61, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [(29 * n + 13) % bench.cfg["flows"] for n in range(192)]
    last = await list_in_slots(bench, flows, 5, 4, 700)
    await hold_pops_until(bench, last + 40)

    # Near reinserts land in the stripes while their front lists are read
    # ahead, and fill them again, so that some of the new lists are joined.
    relisted = {flow: 0 for flow in flows}

    def again(flow, cls):
        relisted[flow] += 1
        if relisted[flow] > 3:
            return SLEEP, bench.now + 50
        return REINSERT, bench.now + rng.randint(3, 40)

    for _ in range(3000):
        bank_ok = 0xFFFF
        if rng.random() < 0.3:
            bank_ok &= ~(1 << rng.randrange(16))
        await bench.step(done=bench.next_done(again), bank_ok=bank_ok, pop_prob=0.6)
    await run_until_empty(bench, again, 20000)
    bench.finish()


@cocotb.test()
async def test_pop_phases(dut):
    """Pops every 1 to 5 cycles, so each meets the link read of its stripe in every phase."""
    bench = Bench(dut, seed=67, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [(41 * n + 3) % bench.cfg["flows"] for n in range(96)]
    for period in range(1, 6):
        last = await list_in_slots(bench, flows, 2, 8, 600)
        await hold_pops_until(bench, last + 30)
        count = 0
        while any(flow in bench.model.listed for flow in flows) and count < 5000:
            count += 1
            pop = 1.0 if count % period == 0 else 0.0
            await bench.step(done=bench.next_done(lambda f, c: (SLEEP, bench.now + 50)), pop_prob=pop)
        await run_until_empty(bench, lambda f, c: (SLEEP, bench.now + 50), 20000)
        if bench.model.errors:
            break
    cocotb.log.info(f"pop phases: {bench.model.pops} pops")
    bench.finish()


@cocotb.test()
async def test_bank_held_mid_chase(dut):
    """Heads of two context banks held and let go in short patterns while their stripes read ahead."""
    bench = Bench(dut, seed=71, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [flow for flow in range(bench.cfg["flows"]) if bank_of(flow) in (3, 9)][:128]
    rng.shuffle(flows)
    last = await list_in_slots(bench, flows, 1, 16, 700)
    await hold_pops_until(bench, last + 30)
    patterns = [(1, 1), (1, 2), (2, 1), (3, 2), (1, 4), (5, 1)]
    count = 0
    while any(flow in bench.model.listed for flow in flows) and count < 20000:
        on, off = patterns[(count // 200) % len(patterns)]
        phase = count % (on + off)
        bank_ok = 0xFFFF
        if phase >= on:
            bank_ok &= ~((1 << 3) if (count // (on + off)) % 2 else (1 << 9))
            if (count // 100) % 3 == 0:
                bank_ok &= ~((1 << 3) | (1 << 9))
        count += 1
        await bench.step(done=bench.next_done(lambda f, c: (REINSERT, bench.now + rng.randint(2, 30))
                                              if rng.random() < 0.5 else (SLEEP, bench.now + 50)),
                         bank_ok=bank_ok)
    await run_until_empty(bench, lambda f, c: (SLEEP, bench.now + 50), 20000)
    bench.finish()


@cocotb.test()
async def test_one_link_bank_lists(dut):
    """Long lists whose flows share a link bank, read ahead while that bank drains appends."""
    bench = Bench(dut, seed=73, budget=200000)
    await bench.reset()
    rng = bench.rng
    flow_bits = bench.cfg["flows"].bit_length() - 1
    flows = [flow for flow in range(bench.cfg["flows"]) if link_bank(flow, flow_bits) == 6][:160]
    last = await list_in_slots(bench, flows, 3, 10, 700)
    await hold_pops_until(bench, last + 30)

    def again(flow, cls):
        return (REINSERT, bench.now + rng.randint(2, 12)) if rng.random() < 0.7 else (SLEEP, bench.now + 50)

    for _ in range(4000):
        await bench.step(done=bench.next_done(again), pop_prob=0.8)
    await run_until_empty(bench, lambda f, c: (SLEEP, bench.now + 50), 20000)
    bench.finish()


@cocotb.test()
async def test_reset_mid_chase(dut):
    """A reset while lists are read ahead, then the same flows listed again over the stale links."""
    bench = Bench(dut, seed=79, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [(23 * n + 5) % bench.cfg["flows"] for n in range(120)]
    last = await list_in_slots(bench, flows, 3, 6, 700)
    await hold_pops_until(bench, last + 30)
    for _ in range(25):
        await bench.step(done=bench.next_done(lambda f, c: (REINSERT, bench.now + rng.randint(2, 20))))

    # Reset in mid-traffic: every list, link write and read in flight is
    # dropped, so the model starts again.
    dut.pop_valid_i.value = 0
    dut.wake_valid_i.value = 0
    dut.done_valid_i.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.model = PacerModel(bench.cfg["stamp_w"])
    bench.in_flight = []
    for _ in range(10000):
        await RisingEdge(dut.clk)
        bench.now += 1
        dut.now_i.value = bench.now
        await ReadOnly()
        if int(dut.init_done_o.value):
            break
    await RisingEdge(dut.clk)
    bench.now += 1
    dut.now_i.value = bench.now

    # Another order, so that the new lists link the flows differently
    rng.shuffle(flows)
    last = await list_in_slots(bench, flows, 3, 6, 700)
    await hold_pops_until(bench, last + 30)
    await run_until_empty(bench, lambda f, c: (SLEEP, bench.now + 50), 20000)
    bench.finish()


@cocotb.test()
async def test_join_as_front_ends(dut):
    """Lists of one flow at one per cycle into one class, popped a little slower, so joins meet ending lists."""
    bench = Bench(dut, seed=83, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [(7 * n + 1) % bench.cfg["flows"] for n in range(900)]
    last = await list_in_slots(bench, flows, 4, 1, 950)
    await hold_pops_until(bench, last - len(flows) + 20)

    def again(flow, cls):
        return REINSERT, bench.now + rng.randint(850, 950)

    for _ in range(8000):
        bank_ok = 0xFFFF
        if rng.random() < 0.2:
            bank_ok &= ~(1 << rng.randrange(16))
        await bench.step(done=bench.next_done(again), bank_ok=bank_ok, pop_prob=0.9)
    await run_until_empty(bench, lambda f, c: (SLEEP, bench.now + 50), 20000)
    bench.finish()


async def step_when(bench, decide, bank_ok):
    """One cycle as Bench.step, with no done, where decide() at the falling edge says whether to pop."""
    dut = bench.dut
    bench.cycle += 1
    dut.wake_valid_i.value = 0
    dut.done_valid_i.value = 0
    dut.bank_ok_i.value = bank_ok
    dut.pop_valid_i.value = 0
    bench.model.events(bench.now, None, None)
    await FallingEdge(dut.clk)
    ready = int(dut.cls_ready_o.value)
    popping = None
    if decide() and ready:
        popping = [c for c in range(8) if (ready >> c) & 1][0]
        dut.pop_valid_i.value = 1
        dut.pop_cls_i.value = popping
    await ReadOnly()
    if popping is not None:
        flow = int(dut.pop_flow_o.value)
        bench.model.pop(bench.now, flow, popping, bank_ok)
        bench.popped(flow, popping)
    await RisingEdge(dut.clk)
    bench.now += 1
    dut.now_i.value = bench.now


@cocotb.test()
async def test_join_onto_next_as_front_ends(dut):
    """A list joined onto the second list of its stripe in the cycle in which the first one ends."""
    bench = Bench(dut, seed=89, budget=200000)
    await bench.reset()
    cls = 4
    held_bank = 11
    free = [flow for flow in range(bench.cfg["flows"]) if bank_of(flow) == 2]
    held = [flow for flow in range(bench.cfg["flows"]) if bank_of(flow) == held_bank]
    merge = dut.u_dut.u_wheel_l0.merge_grant
    joins = 0
    for round_index in range(6):
        # One flow per slot from a slot of stripe 0: the free bank in the
        # slots of stripe 0, the held bank in the others
        base = (bench.now + 600 + 3) // 4 * 4
        plan = {}
        for k in range(24):
            pool = free if k % 4 == 0 else held
            plan[pool[round_index * 24 + k]] = k
        started = set()

        def chooser(flow, flow_cls):
            if flow not in started:
                started.add(flow)
                return REINSERT, base + plan[flow]
            return SLEEP, bench.now + 50

        for flow in plan:
            await bench.step(wake=(flow, cls, True), done=bench.next_done(chooser))
        while len(started) < len(plan) or bench.in_flight:
            await bench.step(done=bench.next_done(chooser))

        # Pops wait until the first join is granted, and stripe 0 alone can
        # pop then, so its count is 2 when the join lands on its second list.
        bank_ok = 0xFFFF & ~(1 << held_bank)
        pops = {"left": 0}

        def decide():
            if pops["left"] == 0 and (int(merge.value) >> cls) & 1:
                pops["left"] = 3
            if pops["left"]:
                pops["left"] -= 1
                return True
            return False

        while bench.now < base + 60:
            fired = pops["left"]
            await step_when(bench, decide, bank_ok)
            if fired == 0 and pops["left"] == 2:
                joins += 1
        await run_until_empty(bench, lambda f, c: (SLEEP, bench.now + 50), 20000)
        if bench.model.errors:
            break
    cocotb.log.info(f"join onto the next list: {joins} joins granted while stripe 0 alone could pop")
    if joins == 0:
        bench.model.error("no join was granted")
    bench.finish()
