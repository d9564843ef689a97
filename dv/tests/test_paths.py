import cocotb
from cocotb.triggers import ClockCycles

from tb.desc import DecKind, Policy
from tb.env import Env, figure
from tb.path_bench import DepthEcho, PathFlows
from tb.path_model import NUM_PATHS, PathChecker
from tb.regs import Regs

RCC_BUILD = "layout"

HYSTERESIS = 0x0030


async def start(dut, seed, budget):
    env = Env(dut, seed=seed, tx_stall=0.0, grant_stall=0.0, cycle_budget=budget)
    await env.start()
    checker = PathChecker(env)
    return env, checker, PathFlows(env, checker)


@cocotb.test()
async def test_policies(dut):
    """Fixed follows FB.path; spray and flowlet keep TX.path while every EWMA is equal."""
    env, checker, bench = await start(dut, seed=11, budget=40000)
    await env.regs.set_class(1, policy=Policy.SPRAY)
    plan = [  # flow, policy, class, dest, path
        (40, Policy.FIXED, 0, 10, 3),
        (41, Policy.FIXED, 0, 11, 9),
        (42, Policy.SPRAY, 0, 12, 5),
        (43, Policy.SPRAY, 0, 13, 14),
        (44, Policy.FLOWLET, 0, 14, 0),
        (45, Policy.FLOWLET, 0, 15, 7),
        (46, Policy.CLASS, 1, 16, 11),
    ]
    flows = [row[0] for row in plan]
    for flow, policy, cls, dest, path in plan:
        await bench.setup(flow, policy, cls, dest, path)

    # Packets closer than FLOWLET_GAP, on the programmed path
    for flow in flows:
        bench.post(flow, 32768)
    await bench.drain(flows)
    await bench.check_read(flows)

    # A new FB.path reaches fixed flows only
    for flow, _, _, _, path in plan:
        await bench.modify(flow, (path + 8) % NUM_PATHS)
    for flow in flows:
        bench.post(flow, 32768)
    await bench.drain(flows)
    await bench.check_read(flows)

    # After a gap longer than FLOWLET_GAP the flowlet chooses again and keeps its path
    # With HYSTERESIS 0 an equal EWMA is still no reason to move
    await env.regs.wr(Regs.FLOWLET_GAP, 300)
    checker.set_flowlet_gap(300)
    await env.regs.wr(HYSTERESIS, 0)
    checker.set_hysteresis(0)
    await ClockCycles(dut.clk, 800)
    for flow in flows:
        bench.post(flow, 16384)
    await bench.drain(flows)
    await bench.check_read(flows)

    # A new generation starts on its programmed path
    for flow, policy, cls, dest, path in plan:
        await bench.teardown(flow)
        await bench.setup(flow, policy, cls, dest, (path + 3) % NUM_PATHS)
    for flow in flows:
        bench.post(flow, 8192)
    await bench.drain(flows)
    await bench.check_read(flows)

    figure("path_decisions_checked", len(checker.decisions))
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()


@cocotb.test()
async def test_rts_path(dut):
    """An RTS carries TX.path, so a spray flow announces on the path it last used."""
    env, checker, bench = await start(dut, seed=12, budget=30000)
    await env.regs.set_class(2, bdp=8192)
    plan = [(50, Policy.SPRAY, 2, 20, 2), (51, Policy.FIXED, 2, 21, 4),
            (52, Policy.FLOWLET, 2, 22, 13)]
    flows = [row[0] for row in plan]
    rts = []
    env.scoreboard.listeners.append(
        lambda dec, ts, state: rts.append(dec.flow) if dec.kind == DecKind.RTS else None)
    for flow, policy, cls, dest, path in plan:
        await bench.setup(flow, policy, cls, dest, path)
    for flow in flows:
        bench.post(flow, 4096)
    await bench.drain(flows)
    for flow, _, _, _, path in plan:
        await bench.modify(flow, (path + 4) % NUM_PATHS)
    for flow in flows:
        bench.post(flow, 4096)
    await bench.drain(flows)
    # The window is used up and a data decision already announced post_end, so
    # only new posts raise an RTS.
    for flow in flows:
        bench.post(flow, 8192)
    await ClockCycles(dut.clk, 1000)
    await bench.check_read(flows)
    for flow in flows:
        if flow not in rts:
            env.scoreboard.error(f"flow {flow}: no RTS after its window of 8192 bytes")
    env.finish()


# PATH BALANCE
BALANCE_DEST = 7
DEEP_PATH = 5
BALANCE_EVENTS = 2000
BALANCE_FROM = 1500
SHARE_TARGET = 0.05


@cocotb.test()
async def test_path_balance(dut):
    """One of 16 paths echoes three times the depth of the others: its share falls below 5%."""
    env, checker, bench = await start(dut, seed=21, budget=60000)
    rng = env.rng

    def depth(dest, path):
        base = 300 if path == DEEP_PATH else 100
        return base + rng.randrange(base // 5)

    echo = DepthEcho(env, depth)
    # A quarter of the spray flows start on the deep path, the rest on the others
    spray = list(range(100, 132))
    fixed = list(range(200, 204))
    others = [p for p in range(NUM_PATHS) if p != DEEP_PATH]
    for index, flow in enumerate(spray):
        path = DEEP_PATH if index < 8 else others[index % len(others)]
        await bench.setup(flow, Policy.SPRAY, 0, BALANCE_DEST, path)
    # Fixed flows on the deep path never move
    for flow in fixed:
        await bench.setup(flow, Policy.FIXED, 0, BALANCE_DEST, DEEP_PATH)

    event_times = []
    env.fb_listeners.append(lambda desc, reason, cycle: event_times.append(env.now()))
    for flow in spray + fixed:
        bench.post(flow, 200 * 4096)
    start_cycle = env.cycle
    while len(event_times) < BALANCE_EVENTS:
        if env.cycle - start_cycle > 30000:
            env.scoreboard.error(f"only {len(event_times)} feedback events in 30,000 cycles")
            break
        await ClockCycles(dut.clk, 100)

    if len(event_times) >= BALANCE_EVENTS:
        first_share, first_count = checker.share(DEEP_PATH, last_ts=event_times[199])
        share, count = checker.share(DEEP_PATH, event_times[BALANCE_FROM - 1],
                                     event_times[BALANCE_EVENTS - 1])
        # First 100-decision window of spray choices below the target, in feedback events
        picked = [d for d in checker.decisions if d[2] != Policy.FIXED]
        below = None
        for end in range(100, len(picked) + 1):
            window = picked[end - 100:end]
            if sum(1 for d in window if d[3] == DEEP_PATH) < 100 * SHARE_TARGET:
                below = sum(1 for t in event_times if t <= window[-1][0])
                break
        figure("deep_path_share_first_200_events", f"{first_share:.4f}",
               f"({first_count} decisions)")
        figure("deep_path_share_events_1500_to_2000", f"{share:.4f}",
               f"target below {SHARE_TARGET} ({count} decisions)")
        figure("deep_path_first_window_below_target_event", below)
        if share is None or share >= SHARE_TARGET:
            env.scoreboard.error(f"deep path share {share} over feedback events "
                                 f"{BALANCE_FROM} to {BALANCE_EVENTS}, target below "
                                 f"{SHARE_TARGET}")
    fixed_off = [d for d in checker.decisions if d[1] in fixed and d[3] != DEEP_PATH]
    if fixed_off:
        env.scoreboard.error(f"{len(fixed_off)} decisions of fixed flows off their path")
    figure("path_decisions_checked", len(checker.decisions), f"choices {checker.chosen}")
    figure("path_mismatches", checker.mismatches, "expected 0")
    if checker.loose:
        env.scoreboard.error(f"{checker.loose} choices checked without a known LFSR")
    env.finish()


@cocotb.test()
async def test_flowlet_gap(dut):
    """A flowlet keeps its path, deep or not, until a gap longer than FLOWLET_GAP."""
    env, checker, bench = await start(dut, seed=22, budget=60000)
    rng = env.rng
    gap = 400
    await env.regs.wr(Regs.FLOWLET_GAP, gap)
    checker.set_flowlet_gap(gap)

    def depth(dest, path):
        base = 300 if path == DEEP_PATH else 100
        return base + rng.randrange(base // 5)

    DepthEcho(env, depth)
    dest = 9
    # Spray flows load every path with samples; flowlet flows start on the deep path
    spray = list(range(300, 316))
    flowlet = list(range(400, 408))
    fixed = [500]
    for index, flow in enumerate(spray):
        await bench.setup(flow, Policy.SPRAY, 0, dest, index)
    for flow in flowlet:
        await bench.setup(flow, Policy.FLOWLET, 0, dest, DEEP_PATH)
    for flow in fixed:
        await bench.setup(flow, Policy.FIXED, 0, dest, DEEP_PATH)

    # Back-to-back packets, 128 cycles apart, stay within the gap
    for flow in spray + flowlet + fixed:
        bench.post(flow, 24 * 4096)
    await bench.drain(spray + flowlet + fixed, limit=12000)
    stayed = [d for d in checker.decisions if d[1] in flowlet]
    moved = [d for d in stayed if d[3] != DEEP_PATH]
    if moved:
        env.scoreboard.error(f"{len(moved)} flowlet decisions left the deep path within the gap")
    figure("flowlet_decisions_within_gap", len(stayed), f"off the deep path {len(moved)}")

    # After a longer gap each flowlet chooses again, and the deep path loses
    await ClockCycles(dut.clk, 2 * gap)
    mark = len(checker.decisions)
    for flow in flowlet + fixed:
        bench.post(flow, 8 * 4096)
    await bench.drain(flowlet + fixed, limit=6000)
    after = [d for d in checker.decisions[mark:] if d[1] in flowlet]
    first = {}
    for d in after:
        first.setdefault(d[1], d[3])
    stuck = [flow for flow, path in first.items() if path == DEEP_PATH]
    figure("flowlets_moved_after_gap", len(first) - len(stuck), f"of {len(flowlet)}")
    if stuck or len(first) != len(flowlet):
        env.scoreboard.error(f"flowlets {stuck} stayed on the deep path after the gap "
                             f"({len(first)} of {len(flowlet)} sent)")
    switches = 0
    last = {}
    for d in after:
        if d[1] in last and last[d[1]] != d[3]:
            switches += 1
        last[d[1]] = d[3]
    if switches:
        env.scoreboard.error(f"{switches} flowlet path changes between packets inside the gap")
    await bench.check_read(flowlet + fixed)
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()


SPREAD_SHARE_MIN = 0.02
SPREAD_PATHS_MIN = 12
SPREAD_SHARE_MAX = 0.15


@cocotb.test()
async def test_spray_spread(dut):
    """Paths of equal capacity: spray spreads the packets of one destination over all 16."""
    env, checker, bench = await start(dut, seed=23, budget=60000)
    dest = 11
    window = 512
    recent = {p: [] for p in range(NUM_PATHS)}

    # Every path echoes the same depth for the same load: its packets in the last 512 cycles
    def depth(dest_id, path):
        now = env.cycle
        times = recent[path]
        while times and times[0] < now - window:
            times.pop(0)
        return 20 + 10 * len(times)

    def note(dec, ts, state):
        if dec.kind == DecKind.DATA:
            recent[dec.path].append(env.cycle)

    env.scoreboard.listeners.insert(0, note)
    DepthEcho(env, depth)
    flows = list(range(600, 632))
    for index, flow in enumerate(flows):
        await bench.setup(flow, Policy.SPRAY, 0, dest, index % NUM_PATHS)
    for flow in flows:
        bench.post(flow, 64 * 4096)
    await bench.drain(flows, limit=20000)
    decisions = [d for d in checker.decisions if d[1] in flows]
    late = decisions[len(decisions) // 2:]
    shares = [sum(1 for d in late if d[3] == p) / max(1, len(late)) for p in range(NUM_PATHS)]
    used = len({d[3] for d in decisions})
    spread = sum(1 for share in shares if share >= SPREAD_SHARE_MIN)
    figure("spray_paths_used", used, "of 16")
    figure("spray_paths_at_2_percent", spread, f"second half, at least {SPREAD_PATHS_MIN}")
    figure("spray_share_max", f"{max(shares):.4f}", f"second half, at most {SPREAD_SHARE_MAX}")
    # A path that loses its traffic keeps its last EWMA, so a few can fall out of use
    if used != NUM_PATHS or spread < SPREAD_PATHS_MIN or max(shares) > SPREAD_SHARE_MAX:
        env.scoreboard.error(f"spray shares {[round(s, 3) for s in shares]}: {used} paths used, "
                             f"{spread} at 2% or more")
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()


async def reset_mid_traffic(env, checker, bench):
    """Reset with traffic in flight; the path table and the LFSR start over."""
    env.dut.rst_n.value = 0
    env.in_reset = True
    await ClockCycles(env.dut.clk, 10)
    env.scheduled.clear()
    env.fb_source.clear()
    env.req_source.clear()
    bench.flows.clear()
    checker.reset()
    await env.reset()
    await env.regs.set_time(1 << 21)


@cocotb.test()
async def test_path_reset(dut):
    """A reset in mid-traffic clears every EWMA: spray flows on the old deep path stay there."""
    env, checker, bench = await start(dut, seed=24, budget=80000)
    rng = env.rng
    deep = {"on": True}

    def depth(dest, path):
        base = 300 if path == DEEP_PATH and deep["on"] else 100
        return base + rng.randrange(20)

    echo = DepthEcho(env, depth)
    flows = list(range(700, 716))
    for index, flow in enumerate(flows):
        await bench.setup(flow, Policy.SPRAY, 0, BALANCE_DEST, DEEP_PATH if index < 8 else index)
    for flow in flows:
        bench.post(flow, 40 * 4096)
    await ClockCycles(dut.clk, 3000)
    left = {d[1] for d in checker.decisions if d[3] != DEEP_PATH}
    figure("flows_off_deep_path_before_reset", len(left & set(flows[:8])), "of 8")

    await reset_mid_traffic(env, checker, bench)
    deep["on"] = False
    echo.held.clear()
    mark = len(checker.decisions)
    for index, flow in enumerate(flows):
        await bench.setup(flow, Policy.SPRAY, 0, BALANCE_DEST, DEEP_PATH if index < 8 else index)
    for flow in flows:
        bench.post(flow, 6 * 4096)
    await bench.drain(flows, limit=12000)
    first = {}
    for d in checker.decisions[mark:]:
        first.setdefault(d[1], d[3])
    moved = [flow for flow in flows[:8] if first.get(flow) != DEEP_PATH]
    if moved:
        env.scoreboard.error(f"flows {moved} left the old deep path at their first decision "
                             f"after reset")
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()


@cocotb.test()
async def test_flowlet_boundary(dut):
    """Packet spacing near FLOWLET_GAP: a gap of exactly FLOWLET_GAP keeps the path, one more
    cycle chooses."""
    env, checker, bench = await start(dut, seed=25, budget=60000)
    rng = env.rng
    gap = 128  # the spacing of a 4,096-byte packet at 32 bytes per cycle
    await env.regs.wr(Regs.FLOWLET_GAP, gap)
    checker.set_flowlet_gap(gap)

    def depth(dest, path):
        base = 300 if path == DEEP_PATH else 100
        return base + rng.randrange(base // 5)

    DepthEcho(env, depth)
    dest = 13
    spray = list(range(800, 816))
    flowlet = list(range(820, 836))
    for index, flow in enumerate(spray):
        await bench.setup(flow, Policy.SPRAY, 0, dest, index)
    for flow in flowlet:
        await bench.setup(flow, Policy.FLOWLET, 0, dest, DEEP_PATH)
    for flow in spray + flowlet:
        bench.post(flow, 24 * 4096)
    await bench.drain(spray + flowlet, limit=12000)

    # Gaps between consecutive data decisions of each flowlet, by pass time
    gaps = {}
    last = {}
    for ts, flow, _, path, _ in checker.decisions:
        if flow in flowlet:
            if flow in last:
                key = ts - last[flow][0]
                gaps.setdefault(key, [0, 0])[path != last[flow][1]] += 1
            last[flow] = (ts, path)
    at_gap = gaps.get(gap, [0, 0])
    beyond = sum(v[1] for k, v in gaps.items() if k > gap)
    inside_moves = sum(v[1] for k, v in gaps.items() if k <= gap)
    figure("flowlet_gaps_equal_to_gap", sum(at_gap), f"moved {at_gap[1]}")
    figure("flowlet_gaps_beyond_gap", sum(sum(v) for k, v in gaps.items() if k > gap),
           f"moved {beyond}")
    if inside_moves:
        env.scoreboard.error(f"{inside_moves} flowlet moves after a gap of at most {gap} cycles")
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()


@cocotb.test()
async def test_policy_change(dut):
    """MODIFY between fixed and spray on idle flows: spray chooses from TX.path, fixed jumps."""
    env, checker, bench = await start(dut, seed=26, budget=60000)
    rng = env.rng

    def depth(dest, path):
        base = 300 if path == DEEP_PATH else 100
        return base + rng.randrange(base // 5)

    DepthEcho(env, depth)
    dest = 15
    loaders = list(range(900, 916))
    movers = list(range(920, 928))
    for index, flow in enumerate(loaders):
        await bench.setup(flow, Policy.SPRAY, 0, dest, index)
    for flow in movers:
        await bench.setup(flow, Policy.FIXED, 0, dest, DEEP_PATH)
    for flow in loaders + movers:
        bench.post(flow, 8 * 4096)
    await bench.drain(loaders + movers, limit=8000)

    # Fixed to spray: the next packet chooses with c = the deep path, and leaves it
    for flow in movers:
        info = bench.flows[flow]
        info["policy"] = Policy.SPRAY
        await bench.modify(flow, DEEP_PATH)
    mark = len(checker.decisions)
    for flow in loaders + movers:
        bench.post(flow, 4 * 4096)
    await bench.drain(loaders + movers, limit=8000)
    first = {}
    for d in checker.decisions[mark:]:
        first.setdefault(d[1], d[3])
    stayed = [flow for flow in movers if first.get(flow) == DEEP_PATH]
    if stayed:
        env.scoreboard.error(f"flows {stayed} kept the deep path after becoming spray")

    # Spray to fixed on another path: every packet goes there at once
    for index, flow in enumerate(movers):
        info = bench.flows[flow]
        info["policy"] = Policy.FIXED
        await bench.modify(flow, index)
    mark = len(checker.decisions)
    for flow in movers:
        bench.post(flow, 4 * 4096)
    await bench.drain(movers, limit=8000)
    wrong = [d for d in checker.decisions[mark:] if d[1] in movers and
             d[3] != movers.index(d[1])]
    if wrong:
        env.scoreboard.error(f"{len(wrong)} decisions of fixed flows off their new path")
    await bench.check_read(movers)
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()
