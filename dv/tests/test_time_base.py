import math
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Timer

from tb.bench import bench, rate_raw
from tb.desc import Mode
from tb.env import CLOCK_PERIOD_NS, figure
from tb.model import FRAC

# The layout build has the 32-bit stored times and the pacer of the full
# build, and runs the long quiet stretches several times faster.
RCC_BUILD = "layout"

MTU = 4096
LEVEL0_REACH = 960
LEVEL0_SPAN = 1020
LEVEL1_SPAN = 1 << 20
LEVEL1_FIRST_PASS = 1 << 21
# Release lateness through level 1, wake path and pass
DUE_BOUND = 64 + 16
EVENT_LEAD = 16
# A level-1 time this far past the last write is taken to be placed by the
# sweep before it comes due, so it must leave at its time
SWEEP_CLEAR = 1 << 14
# Pops of the other listed flows of a class ahead of a released flow
CROWD = 4 * 16 * 12
# Old generations' decisions still in the output queue after a TEARDOWN
TEARDOWN_TAIL = 14 + 18

SLOT = 512
LEVEL0_FLOWS = 10
LEVEL1_FLOWS = 12
OVERFLOW_FLOWS = 3
RIDERS = 16
# The sweep starts about one empty level-1 slot per two cycles, and a first
# pass stores its far time about this long after the SETUP starts
SWEEP_CYCLES_PER_SLOT = 2
RIDER_LEAD = 60
RIDER_CLASS = 6


@dataclass
class Plan:
    cls: int
    spacing: int
    packets: int


@dataclass
class OldEntry:
    level: int  # 0, 1, or 2 for the overflow list
    time: int  # design time of the listed entry, in the base it was stored in
    release_cycle: int  # testbench cycle of a level-0 release


def draw_plans(rng, flows, far=True):
    """Spacings over level 0, level 1 and the overflow list, a class per group.

    Without far, every spacing stays below 20,000 cycles, so the last
    generation drains soon.
    """
    plans = {}
    order = list(flows)
    rng.shuffle(order)
    for index, flow in enumerate(order):
        if index < LEVEL0_FLOWS:
            spacing = rng.randint(100, 940)
            plans[flow] = Plan(1 + index % 2, spacing, max(12, 7000 // spacing))
        elif index < LEVEL0_FLOWS + LEVEL1_FLOWS:
            longest = 250000 if far else 20000
            spacing = int(math.exp(rng.uniform(math.log(1200), math.log(longest))))
            plans[flow] = Plan(3 + index % 2, spacing, 2)
        else:
            spacing = LEVEL1_SPAN + rng.randint(5000, 60000) if far else \
                rng.randint(2000, 20000)
            plans[flow] = Plan(5, spacing, 2)
    return plans


def old_entry(env, flow):
    """Where the pacer holds the flow's entry after its last decision, or None.

    A flow with backlog left is listed at its next eligible time. So is one
    that sent its last packet, because the ACK of that packet wakes it and a
    wake lists it no earlier than that time.
    """
    model = env.model
    state = model.flow(flow)
    if not state.record:
        return None
    _, due = model.next_elig_bounds(state)
    if due is None or due <= env.now():
        return None
    last_ts = state.record[-1][0]
    ahead = due - last_ts
    level = 0 if ahead < LEVEL0_REACH else 1 if ahead <= LEVEL1_SPAN else 2
    release = env.cycle + (due - env.now())
    return OldEntry(level, due, release)


async def wait_first(env, flows, limit_now):
    """Run until every flow has a decision of its generation or limit_now passes."""
    model = env.model

    def missing():
        return [flow for flow in flows if not model.flow(flow).record]

    def traffic():
        return any(len(model.flow(flow).record) < plans_of[flow].packets and
                   plans_of[flow].packets > 2 for flow in flows)

    plans_of = env.time_base_plans
    while missing() and env.now() < limit_now:
        if traffic() or any(env.now() - env.time_base_setup.get(flow, 0) < 4000
                            for flow in flows):
            await ClockCycles(env.dut.clk, 200)
        else:
            await quiet(env, 20000)
    return missing()


async def quiet(env, cycles, chunk=1500, window=40):
    """Long quiet stretch with the port monitor asleep and tready low.

    Every decision is still seen with its own stamp, at most one chunk after
    its pass. The monitor applies stream events to the model, so it sleeps
    only while no event is queued or scheduled within the stretch.
    """
    end = env.cycle + cycles
    while env.cycle < end:
        while not (env.fb_source.empty() and env.req_source.empty()) or \
                env.fb_source.active or env.req_source.active or \
                (env.scheduled and env.scheduled[0][0] <= env.cycle + chunk):
            await ClockCycles(env.dut.clk, 1)
            if env.cycle >= end:
                return
        await ClockCycles(env.dut.clk, 2)
        step = min(chunk, max(1, end - env.cycle))
        # tready drops one edge after the pause is set, and that edge may
        # still carry a beat, so the monitor watches a few more cycles
        env.tx_sink.pause = True
        await ClockCycles(env.dut.clk, 3)
        env.sleeping = True
        await Timer(step * CLOCK_PERIOD_NS, unit="ns")
        env.sleeping = False
        env.wake_event.set()
        await ClockCycles(env.dut.clk, 1)
        env.tx_sink.pause = False
        await ClockCycles(env.dut.clk, window)


async def start_flows(env, host, plans, order):
    """SETUP and POST each flow in order, returning the SETUP times."""
    issued = {}
    for flow in order:
        plan = plans[flow]
        result = await env.regs.setup(flow, mode=Mode.PULL, cls=plan.cls, dest=plan.cls,
                                      path=plan.cls, rate=rate_raw(MTU / plan.spacing))
        issued[flow] = result.issue_now
        env.time_base_setup[flow] = result.issue_now
        env.model.flow(flow).record = []
        host.post(flow, plan.packets * MTU)
    return issued


async def start_riders(env, host, riders, plans, last_write, bias):
    """Fresh flows set up during the sweep, each with a spacing that stores its
    far time near the slot that the sweep starts as the store lands.

    The riders aim one slot apart around bias slots beyond the estimate, so
    that one of them meets the start within a cycle or two.
    """
    rng = env.rng
    for index, flow in enumerate(riders):
        start = env.now() - last_write + RIDER_LEAD
        slots = start // SWEEP_CYCLES_PER_SLOT + bias + index - len(riders) // 2
        spacing = max(1200, slots * SLOT - start + rng.randrange(SLOT))
        plans[flow] = Plan(RIDER_CLASS, spacing, 2)
        result = await env.regs.setup(flow, mode=Mode.PULL, cls=RIDER_CLASS, dest=RIDER_CLASS,
                                      path=RIDER_CLASS, rate=rate_raw(MTU / spacing))
        env.time_base_setup[flow] = result.issue_now
        env.model.flow(flow).record = []
        host.post(flow, 2 * MTU)


async def wait_done(env, flows, plans, limit_now):
    """Run until every flow has sent its plan or limit_now passes."""
    model = env.model

    def short():
        return [flow for flow in flows if len(model.flow(flow).record) < plans[flow].packets]

    while short() and env.now() < limit_now:
        if any(plans[flow].packets > 2 for flow in short()):
            await ClockCycles(env.dut.clk, 200)
        else:
            await quiet(env, 20000)
    return short()


async def time_round(env, host, flows, old_riders, riders, plans, steps, gap, label, far,
                     bias):
    """Tear every flow down with its entry listed, write the time base once per
    step, set the flows up again and judge their first passes.

    The riders of the last round are torn down and stay listed. New riders
    are set up during the sweep.
    """
    rng = env.rng
    dut = env.dut

    # Level-0 flows go last, so their passes in flight reinsert as the writes land
    paced = [flow for flow in flows if plans[flow].spacing < LEVEL0_REACH]
    slow = [flow for flow in flows if flow not in paced]
    for flow in old_riders + slow + paced:
        await env.regs.teardown(flow)
    await ClockCycles(dut.clk, TEARDOWN_TAIL)
    while str(dut.m_axis_tx_tvalid.value) == "1":
        await ClockCycles(dut.clk, 1)
    entries = {flow: old_entry(env, flow) for flow in flows}
    entries.update({flow: None for flow in riders})

    # Writes a few cycles apart
    written = []
    for step in steps:
        value = env.now() + step
        await env.regs.set_time(value)
        written.append(value)
        await ClockCycles(dut.clk, gap)
    last_write = written[-1]

    # Riders, then far entries, so that most restarts meet the sweep
    await start_riders(env, host, riders, plans, last_write, bias)
    new_plans = draw_plans(rng, flows, far)
    order = sorted(flows, key=lambda flow: (entries[flow] is None,
                                            entries[flow].level == 0 if entries[flow] else 0))
    issued = await start_flows(env, host, new_plans, order)
    plans.update(new_plans)

    # Bounds of each first pass
    limits = {}
    tight = {}
    issued.update({flow: env.time_base_setup[flow] for flow in riders})
    flows = flows + riders
    for flow in flows:
        entry = entries[flow]
        setup = issued[flow]
        limits[flow] = setup + EVENT_LEAD + LEVEL0_SPAN + DUE_BOUND + CROWD
        if entry is None:
            continue
        if entry.level == 0:
            release = env.now() + (entry.release_cycle - env.cycle)
            limits[flow] = max(setup + EVENT_LEAD, release) + DUE_BOUND + CROWD
            continue
        limits[flow] = setup + LEVEL1_FIRST_PASS
        if entry.time - last_write >= SWEEP_CLEAR:
            tight[flow] = max(setup + EVENT_LEAD, entry.time) + DUE_BOUND + CROWD

    horizon = max(min(limits[flow], tight.get(flow, limits[flow])) for flow in flows)
    missing = await wait_first(env, flows, horizon + 2000)
    for flow in missing:
        env.scoreboard.error(f"{label} flow {flow}: nothing sent by {env.now()}, entry "
                             f"{entries[flow]}, SETUP at {issued[flow]}")

    # The riders' second packets, whose far times met the sweep
    due = max(env.model.next_elig_bounds(env.model.flow(flow))[1] or 0 for flow in riders)
    late = await wait_done(env, riders, plans, due + DUE_BOUND + CROWD)
    for flow in late:
        env.scoreboard.error(f"{label} rider flow {flow}: second packet, spacing "
                             f"{plans[flow].spacing}, not sent by {env.now()}")

    worst = {0: None, 1: None, 2: None}
    for flow in flows:
        record = env.model.flow(flow).record
        if not record:
            continue
        first = record[0][0]
        entry = entries[flow]
        bound = min(limits[flow], tight.get(flow, limits[flow]))
        if first > bound:
            env.scoreboard.error(f"{label} flow {flow}: first pass at {first}, bound {bound}, "
                                 f"SETUP at {issued[flow]}, entry {entry}, last write "
                                 f"{last_write}")
        if entry is not None:
            wait = first - issued[flow]
            if worst[entry.level] is None or wait > worst[entry.level]:
                worst[entry.level] = wait
    for level, wait in worst.items():
        if wait is not None:
            figure(f"{label}_first_pass_level{level}", wait, "cycles after SETUP")
    return len(tight)


async def time_base_run(dut, seed, rounds, biases, gap=4):
    budget = 40000 + LEVEL1_FIRST_PASS * len(rounds)
    start = (1 << 32) - 300000
    env, datapath, rx, host = await bench(dut, seed=seed, budget=budget, tx_stall=0.0,
                                          receiver=False, time_value=start)
    env.time_base_setup = {}
    flows = [0x011 + 0x29 * k for k in range(LEVEL0_FLOWS + LEVEL1_FLOWS + OVERFLOW_FLOWS)]
    spare = [flow for flow in range(1, 1024) if flow not in flows]
    env.rng.shuffle(spare)
    plans = draw_plans(env.rng, flows)
    env.time_base_plans = plans
    await start_flows(env, host, plans, flows)
    missing = await wait_first(env, flows, env.now() + 4000)
    for flow in missing:
        env.scoreboard.error(f"flow {flow} sent nothing after its first SETUP")

    judged = 0
    old_riders = []
    used = list(flows)
    for index, steps in enumerate(rounds):
        riders = spare[RIDERS * index:RIDERS * (index + 1)]
        used += riders
        await ClockCycles(dut.clk, env.rng.randint(50, 600))
        judged += await time_round(env, host, flows, old_riders, riders, plans, steps, gap,
                                   f"round{index}", index + 1 < len(rounds), biases[index])
        old_riders = riders
    figure("time_base_entries_judged_at_their_time", judged)

    short = await wait_done(env, flows + old_riders, plans, env.now() + 400000)
    for flow in short:
        env.scoreboard.error(f"flow {flow}: plan of {plans[flow].packets} packets not sent "
                             f"by {env.now()}")
    drained = await env.drain(limit=40000, quiet_cycles=1500)
    if not drained:
        env.scoreboard.error("traffic did not drain")
    env.scoreboard.check_quiet()
    for flow in used:
        await env.regs.check_flow(flow)
    await env.regs.check_counters()
    env.finish()



@cocotb.test()
async def test_small_steps(dut):
    """Time base stepped by less than a level-1 slot, forward and back, once and in
    runs of writes a few cycles apart, over entries listed at every level."""
    await time_base_run(dut, 801, [[40], [-300], [7, -5, 12], [-1, -200, 3]],
                        [0, 16, -16, 32])


@cocotb.test()
async def test_large_steps(dut):
    """Time base stepped by hundreds of level-1 slots, forward and back, and past
    1,024 slots, over entries listed at every level."""
    await time_base_run(dut, 802, [[300 * SLOT], [-300 * SLOT - 100],
                                   [1500 * SLOT, 9, -700 * SLOT], [-37 * SLOT, 40 * SLOT + 3]],
                        [8, -8, 24, 48])
