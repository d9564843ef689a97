import cocotb
from cocotb.triggers import FallingEdge

from pacer_bench import REINSERT, SLEEP, Bench, random_bank_ok, run_until_empty

L1_SLOT = 512
CASCADE_LEAD = 64


def time_bank(flow):
    fold = 0
    for shift in range(0, 14, 2):
        fold ^= (flow >> shift) & 3
    return fold


@cocotb.test()
async def test_level0_slot_races(dut):
    """Reinserts a few cycles ahead of the cursor, many into one slot, while pops stall on banks."""
    bench = Bench(dut, seed=61, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = [(97 * n + 11) % bench.cfg["flows"] for n in range(160)]
    spread = [1, 2, 3, 4, 5, 6]

    def chooser(flow, cls):
        # Most times meet on one slot, the rest land beside it
        if rng.random() < 0.6:
            return REINSERT, bench.now + 4
        return REINSERT, bench.now + rng.choice(spread)

    for flow in flows:
        await bench.step(wake=(flow, flow % 2, True), done=bench.next_done(chooser))
    for _ in range(12000):
        bank_ok = random_bank_ok(rng, 0.3) if rng.random() < 0.3 else 0xFFFF
        await bench.step(done=bench.next_done(chooser), bank_ok=bank_ok, pop_prob=0.9)
    await bench.drain(20000)
    lateness = bench.model.lateness
    cocotb.log.info(f"level-0 slot races: {bench.model.pops} pops, lateness max {max(lateness, default=0)}")
    bench.finish()


async def restart_and_watch(bench, chooser, probe, cls, target, delta, log):
    """Restart probe delta cycles after the cascade of the level-1 slot of
    target starts, and run until the wheel is empty. Returns the restart cycle
    and the first pop cycle of every flow, or None if probe never left."""
    cascade = ((target >> 9) - 1) * L1_SLOT + CASCADE_LEAD
    restart_at = cascade + delta
    if restart_at - bench.now > 40:
        await bench.skip(restart_at - bench.now - 30)
    while bench.now < restart_at:
        await bench.step(done=bench.next_done(chooser))
    restart_now = bench.now
    await bench.step(wake=(probe, cls, True), done=bench.next_done(chooser))

    popped = {}
    original = bench.model.pop

    def watch(now, flow, pop_cls, bank_ok):
        popped.setdefault(flow, now)
        original(now, flow, pop_cls, bank_ok)

    bench.model.pop = watch
    await run_until_empty(bench, chooser, 8 * L1_SLOT)
    bench.model.pop = original
    if probe not in popped:
        bench.model.error(f"restarted flow {probe} never left (delta {delta})")
        return None
    log.append((delta, popped[probe] - restart_now, target - restart_now))
    return restart_now, popped


def check_companions(bench, companions, popped, delta):
    for flow in companions:
        if flow not in popped:
            bench.model.error(f"companion flow {flow} never left (delta {delta})")


async def restart_round(bench, probe, companions, cls, delta, log):
    """List probe and companions at one level-1 time, then restart probe delta
    cycles after the cascade of their slot starts."""
    rng = bench.rng
    target = bench.now + 4 * L1_SLOT + rng.randint(0, L1_SLOT - 1)
    started = set()
    members = [probe] + companions

    def chooser(flow, cls_now):
        if flow in started:
            return SLEEP, bench.now + 50
        started.add(flow)
        return REINSERT, target

    for flow in members:
        await bench.step(wake=(flow, cls, True), done=bench.next_done(chooser))
    while len(started) < len(members) or bench.in_flight:
        await bench.step(done=bench.next_done(chooser))

    watched = await restart_and_watch(bench, chooser, probe, cls, target, delta, log)
    if watched is None:
        return
    restart_now, popped = watched
    left = popped[probe]
    # The restart may be read by the cascade or come after it, so the probe
    # leaves soon after the restart or with its list at its old time. That
    # list drains from one ready-list stripe at one flow per 3 cycles.
    if left > target + 3 * len(members) + 16:
        bench.model.error(f"restarted flow {probe} left at {left}, after its old time {target} "
                          f"(delta {delta})")
    check_companions(bench, companions, popped, delta)


@cocotb.test()
async def test_restart_at_cascade(dut):
    """A restart of a level-1 flow in the cycles around the cascade of its slot,
    with its time bank read by the walkers for the other flows of the slot."""
    bench = Bench(dut, seed=67, budget=200000)
    await bench.reset()
    bank_flows = [flow for flow in range(2000, 6000) if time_bank(flow) == 1]
    log = []
    for index, delta in enumerate(range(-4, 9)):
        group = bank_flows[index * 24:(index + 1) * 24]
        await restart_round(bench, group[0], group[1:], index % 8, delta, log)
    for delta, left, old in log:
        cocotb.log.info(f"restart {delta:+d} cycles from the cascade start: left after {left} "
                        f"cycles, old time {old} cycles ahead")
    bench.finish()


async def restart_in_walk_round(bench, probe, companions, delta, log):
    """List probe first and then companions at one level-1 time, all in one
    time RAM bank, and restart probe delta cycles after the cascade of their
    slot starts, while the walkers read that bank for the companions."""
    rng = bench.rng
    target = bench.now + 4 * L1_SLOT + rng.randint(L1_SLOT // 2, L1_SLOT - 1)
    started = set()

    def chooser(flow, cls_now):
        if flow in started:
            return SLEEP, bench.now + 50
        started.add(flow)
        return REINSERT, target

    # The probe goes in first, so it ends its list and is read late in the walk.
    await bench.step(wake=(probe, 0, True), done=bench.next_done(chooser))
    while probe not in started or bench.in_flight:
        await bench.step(done=bench.next_done(chooser))
    for flow in companions:
        await bench.step(wake=(flow, 0, True), done=bench.next_done(chooser))
    while len(started) < len(companions) + 1 or bench.in_flight:
        await bench.step(done=bench.next_done(chooser))

    watched = await restart_and_watch(bench, chooser, probe, 3, target, delta, log)
    if watched is None:
        return
    restart_now, popped = watched
    left = popped[probe]
    # The walk reads one flow of the bank per cycle and the probe last of its
    # list, so every restart here comes before the read of the probe, which
    # must take it. The flow is then due within the walk and leaves with the
    # companions that are cascaded before it, far ahead of its old time.
    if left > restart_now + RESTART_WALK_BOUND:
        bench.model.error(f"restarted flow {probe} left at {left}, {left - restart_now} cycles after "
                          f"its restart (old time {target}, delta {delta})")
    check_companions(bench, companions, popped, delta)


# A restart read by the walk leaves within this many cycles of the restart.
RESTART_WALK_BOUND = 160


@cocotb.test()
async def test_restart_in_walk(dut):
    """A restart of a level-1 flow while the cascade of its slot walks its time
    RAM bank, before the walk reads the flow, takes effect at that read."""
    bench = Bench(dut, seed=71, budget=200000)
    await bench.reset()
    bank_flows = [flow for flow in range(2000, 9000) if time_bank(flow) == 2]
    log = []
    for index, delta in enumerate(range(2, 26, 2)):
        group = bank_flows[index * 48:(index + 1) * 48]
        await restart_in_walk_round(bench, group[0], group[1:], delta, log)
    for delta, left, old in log:
        cocotb.log.info(f"restart {delta:+d} cycles from the cascade start: left after {left} "
                        f"cycles, old time {old} cycles ahead")
    bench.finish()


def watch_cascade(dut, flow_bits, slot, flow):
    """Cycles in which the cascade of a level-1 slot starts and in which its
    walk reads the stored time of flow, appended as they happen. A read is
    known from the cycle before, in which the walk chooses it."""
    starts = []
    reads = []
    walk = dut.u_dut.u_wheel_l1.u_walk
    mask = (1 << flow_bits) - 1

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            now = int(dut.now_o.value)
            if int(dut.u_dut.u_wheel_l1.due_start.value) \
                    and int(dut.u_dut.u_wheel_l1.next_slot_q.value) == slot % 2048:
                starts.append(now)
            valid = int(walk.issue_valid.value)
            flows = int(walk.issue_flow.value)
            for lane in range(2):
                if (valid >> lane) & 1 and (flows >> (lane * flow_bits)) & mask == flow:
                    reads.append(now + 1)

    return starts, reads, cocotb.start_soon(watch())


async def restart_after_read_round(bench, members, slot_offset, restart_from_read, read_from_start):
    """List members at one level-1 time, members[0] first, and restart it
    restart_from_read cycles after the walk reads its entry. A restart ahead
    of the read is placed read_from_start cycles after the cascade of the
    slot starts, where an earlier round's walk read it. Returns the
    restart's offset from the actual read, the cycles from the restart to the
    pop of members[0], the read's offset from the cascade start and how far
    ahead the old time lay at the restart."""
    probe = members[0]
    slot = (bench.now >> 9) + 4
    target = slot * L1_SLOT + slot_offset
    started = set()

    def chooser(flow, cls_now):
        if flow in started:
            return SLEEP, bench.now + 50
        started.add(flow)
        return REINSERT, target

    for flow in members:
        await bench.step(wake=(flow, 0, True), done=bench.next_done(chooser))
    while len(started) < len(members) or bench.in_flight:
        await bench.step(done=bench.next_done(chooser))

    cascade = (slot - 1) * L1_SLOT + CASCADE_LEAD
    starts, reads, watcher = watch_cascade(bench.dut, bench.cfg["flows"].bit_length() - 1, slot, probe)
    if cascade - bench.now > 40:
        await bench.skip(cascade - bench.now - 30)
    while not (reads and bench.now >= reads[0] + restart_from_read) \
            and not (restart_from_read < 0 and starts
                     and bench.now >= starts[0] + read_from_start + restart_from_read):
        if bench.now > cascade + L1_SLOT:
            bench.model.error(f"the cascade of slot {slot} never started")
            watcher.cancel()
            return None, None, None, None
        await bench.step(done=bench.next_done(chooser))
    restart_now = bench.now
    await bench.step(wake=(probe, 0, True), done=bench.next_done(chooser))

    popped = {}
    original = bench.model.pop

    def watch(now, flow, pop_cls, bank_ok):
        popped.setdefault(flow, now)
        original(now, flow, pop_cls, bank_ok)

    bench.model.pop = watch
    await run_until_empty(bench, chooser, 8 * L1_SLOT)
    bench.model.pop = original
    watcher.cancel()
    check_companions(bench, members[1:], popped, restart_from_read)
    read = reads[0] if reads else None
    left = popped.get(probe)
    return (None if read is None else restart_now - read,
            None if left is None else left - restart_now,
            None if read is None else read - starts[0],
            target - restart_now)


# A restart that a walk meets on its way from level 1 to level 0 leaves
# within this many cycles: it is due 16 cycles after the restart, and the
# release and the pass take up to L = 80 through level 1 (Service bound).
RESTART_CASCADE_BOUND = 96


@cocotb.test()
async def test_restart_after_walk_read(dut):
    """A restart of a level-1 flow in each cycle from the one in which the
    walk of its slot's cascade reads its entry to 12 cycles after, while the
    flows read before it wait for level 0, reaches the flow's next pass at
    once. Restarts aimed at 1 to 12 cycles before the read, from the read of
    a first round, run as well, and the log gives where each one came."""
    bench = Bench(dut, seed=73, budget=400000)
    await bench.reset()
    flows = bench.cfg["flows"]
    # The same flows in every round, listed in the same order at the same
    # point of a slot, so that the walk reads the probe at about the same
    # cycle of each cascade.
    members = [(flows // 3 + 37 * n) % flows for n in range(41)]
    slot_offset = 300
    _, _, read_from_start, _ = await restart_after_read_round(bench, members, slot_offset, 200, 0)
    if read_from_start is None:
        bench.model.error("the walk never read the probe in the calibration round")
        bench.finish()
        return
    cocotb.log.info(f"the walk reads the probe {read_from_start} cycles after the cascade start")
    offsets = set()
    for delta in range(-12, 13):
        offset, left, read_now, old = await restart_after_read_round(
            bench, members, slot_offset, delta, read_from_start)
        cocotb.log.info(f"restart {offset} cycles after the read ({read_now} after the cascade "
                        f"start): left after {left} cycles, old time {old} cycles ahead")
        if left is None:
            bench.model.error(f"restarted flow {members[0]} never left (delta {delta})")
        elif left > RESTART_CASCADE_BOUND:
            bench.model.error(f"restarted flow {members[0]} left {left} cycles after its restart, "
                              f"{offset} cycles after the walk read it (old time {old} cycles ahead)")
        if offset is not None:
            offsets.add(offset)
    missing = [delta for delta in range(0, 13) if delta not in offsets]
    if missing:
        bench.model.error(f"no restart came {missing} cycles after the walk's read")
    bench.finish()
