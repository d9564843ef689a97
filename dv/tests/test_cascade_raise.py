import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Lock

from tb import cover
from tb.bench import adopt_intervals, rate_raw
from tb.desc import Mode
from tb.env import build_config, figure, stimulus_seed
from test_pacer_modify import Commands
from test_rate_raise import (AI_RATE, EVENT_LEAD, MTU, Feedback, class_setup, finish_flow,
                             send_feedback, sender_setup, spacing_of, upper_interval,
                             wait_records)

RCC_BUILDS = "layout full narrow"

CLS = 0
FLOWS = 24
WAVE = 8  # flows posted together, one wave per level-1 slot
SPACING = (1300, 1900)  # cycles per MTU packet at SETUP
POSTED = 3 * MTU
# A MODIFY sets about the rate that one ACK leaves, one packet per 94 cycles
MODIFY_SPACING = 94
MODIFY_FLOWS = 12

# Pacer levels: level-1 slot k+1 is cascaded into level 0 from 64 cycles
# into slot k
L1_SLOT = 512
CASCADE_LEAD = 64
L1_SPAN = 1 << 20
# Raises land this many cycles either side of the start of the walk that
# takes the flow's entry, at least ACK_GAP cycles apart on the feedback port
OFFSETS = range(-16, 17)
ACK_GAP = 3
# Offsets are taken in this stride through OFFSETS, so that neighbours in a
# round fall apart and every offset comes up as often over the rounds
OFFSET_STRIDE = 10

# Service bound terms with one class listed, no probe and m_axis_tx ready:
# W = L + K, with L = 64 + 16 through level 1 or the overflow list and
# K = 4 x n - 1
BOUND_L = 64 + 16
STRIPES = 4

# OVERFLOW LIST
# Spacings that list a flow posted OVERFLOW_POST_LEAD cycles before a
# revolution beyond the level-1 span, and within it from the revolution on
OVERFLOW_SPACING = (L1_SPAN + 600, L1_SPAN + 1400)
OVERFLOW_POST_LEAD = 2000
OVERFLOW_FLOWS = 4
# The specification does not say when in a revolution the overflow list is
# walked. The walk is taken to start with the cascade of slot 0, where raises
# of such flows were seen lost.
OVERFLOW_WALK = CASCADE_LEAD - L1_SLOT
# TIME is written this long before the revolution, and the sweep after the
# write takes about two cycles per empty level-1 slot (Pacer levels)
TIME_LEAD = 12000
SWEEP_WAIT = 5000
BENCH_TIME = 1 << 20  # TIME written by the bench at its start

# About the cycles from a POST to the first packet, and the distance kept from
# the slot edges where a test places a listed time
FIRST_LATENCY = 20
SLOT_MARGIN = 96

# A second packet that has not come by then is missing. A lost raise shows
# as a packet at the time listed before it.
MISSING_AFTER = 3000
LATE_WAIT_MAX = 4000
# Cycles of a round beside its spacings
ROUND_CYCLES = 30000
# Flow IDs of the layout and narrow builds, less the time calibration's flow
FLOW_IDS = 1023


def service_bound(listed):
    return BOUND_L + STRIPES * listed - 1


@dataclass
class Plan:
    flow: int
    spacing: int
    post_at: int = 0  # value of now at which the POST goes out
    offset: int = 0  # wanted cycles from the walk start to the raise
    old_interval: int = 0
    old_rate: int = 0
    first: tuple = None  # (ts, len)
    old_time: int = None
    walk: int = None  # start of the walk that takes the listed entry
    raised_at: int = None  # transfer of the ACK, or CMD_OP write of the MODIFY
    second: int = None


@dataclass
class Judged:
    offset: int  # cycles from the walk start to the raise
    wait: int  # cycles from due to the second packet, None when it never came
    bound: int

    @property
    def lost(self):
        return self.wait is None or self.wait > self.bound


class RaiseSlots:
    """Raise times kept ACK_GAP cycles apart, each as near its wanted offset as it can be."""

    def __init__(self, offsets):
        self.offsets = offsets
        self.taken = []

    def place(self, walk, offset):
        order = sorted(self.offsets, key=lambda value: (abs(value - offset), value))
        for value in order:
            when = walk + value
            if all(abs(when - other) >= ACK_GAP for other in self.taken):
                self.taken.append(when)
                return when
        return None


class AckSender:
    """ACKs whose transfer lands on a chosen value of now."""

    def __init__(self, env, transfers):
        self.env = env
        self.transfers = transfers
        self.lead = 1  # cycles from the send to the transfer, followed as seen

    async def raise_at(self, plan, state, when):
        env = self.env
        if env.now() > when - self.lead:
            return None
        seen = len(self.transfers.times.setdefault(plan.flow, []))
        env.after(when - self.lead - env.now(), lambda: send_feedback(env, state, Feedback()))
        sent = when - self.lead
        while len(self.transfers.times[plan.flow]) <= seen:
            await ClockCycles(env.dut.clk, 1)
        transfer = self.transfers.times[plan.flow][-1]
        self.lead = transfer - sent
        return transfer


class ModifySender:
    """MODIFYs whose CMD_OP write lands on a chosen value of now, one at a time. The flows
    of a round reach their first packets in the order of their raises."""

    def __init__(self, env):
        self.env = env
        self.commands = Commands(env)
        self.lock = Lock()

    async def raise_at(self, plan, state, when):
        async with self.lock:
            if self.env.now() > when - self.commands.lead:
                return None
            written = await self.commands.modify(plan.flow, CLS, MODIFY_SPACING, when=when)
        return written.write


@dataclass
class Scheme:
    label: str
    rounds: int
    flows: int  # per round
    mode: int
    sender: str  # "ack" or "modify"
    spacing: tuple  # cycles per MTU packet at SETUP
    post_times: object  # sets post_at of each plan of a round
    prepare: object = None  # coroutine run before each round
    offsets: range = OFFSETS


def offset_of(offsets, round_index, index, count):
    return offsets[(round_index * count + index) * OFFSET_STRIDE % len(offsets)]


async def flow_run(env, host, plan, slots, sender):
    state = env.model.flow(plan.flow)
    while env.now() < plan.post_at:
        await ClockCycles(env.dut.clk, 1)
    host.post(plan.flow, POSTED)
    if not await wait_records(env, state, 1, 4000):
        env.scoreboard.error(f"flow {plan.flow}: no first packet")
        return
    ts, length, _ = state.record[0]
    plan.first = (ts, length)
    plan.old_time = ts + spacing_of(env, length, plan.old_interval)
    plan.walk = walk_start(ts, plan.old_time)
    when = slots.place(plan.walk, plan.offset)
    if when is None:
        env.scoreboard.error(f"flow {plan.flow}: no raise time free within {slots.offsets[0]} "
                             f"to {slots.offsets[-1]} cycles of {plan.walk}")
        return
    plan.raised_at = await sender.raise_at(plan, state, when)
    if plan.raised_at is None:
        env.scoreboard.error(f"flow {plan.flow}: raise for {when} could not be sent in time "
                             f"(now {env.now()})")
        return
    if abs(plan.raised_at - plan.walk) <= OFFSETS[-1] and plan.old_time > env.now():
        overflow = beyond_level1(ts, plan.old_time)
        cover.hit("raise_at_overflow_walk" if overflow else "raise_at_level1_cascade")
    if state.rate <= plan.old_rate:
        env.scoreboard.error(f"flow {plan.flow}: the raise left R at {state.rate:#x}")
    # A lost raise leaves the packet at its old time, which is waited for
    # unless it lies far ahead
    limit = min(max(plan.old_time, plan.raised_at), plan.raised_at + LATE_WAIT_MAX)
    if await wait_records(env, state, 2, limit + MISSING_AFTER - env.now()):
        plan.second = state.record[1][0]
        await wait_records(env, state, 3, 4000)


def walk_start(ts, old_time):
    """Start of the walk that takes the flow's entry toward level 0: the cascade of its
    level-1 slot, or for an entry beyond the level-1 span when it was listed, the walk
    of the overflow list in the revolution that holds its time."""
    if not beyond_level1(ts, old_time):
        return (old_time // L1_SLOT - 1) * L1_SLOT + CASCADE_LEAD
    return old_time // L1_SPAN * L1_SPAN + OVERFLOW_WALK


def beyond_level1(ts, old_time):
    """A time listed at pass time ts lies beyond the level-1 span, in the overflow list."""
    return old_time // L1_SLOT - ts // L1_SLOT >= L1_SPAN // L1_SLOT


def judge(env, plan, state, listed):
    """The second packet against the service bound from the raise (Service bound)."""
    ts, length = plan.first
    interval = state.interval_raw if state.interval_raw is not None \
        else upper_interval(state.rate)
    eligible = ts + spacing_of(env, length, interval)
    due = max(eligible, plan.raised_at + EVENT_LEAD)
    bound = service_bound(listed)
    offset = plan.raised_at - plan.walk
    if plan.second is None:
        env.scoreboard.error(f"flow {plan.flow}: second packet, due from {due}, not sent by "
                             f"{env.now()} (raise {offset:+d} cycles from the walk start, "
                             f"first packet at {ts}, listed for {plan.old_time})")
        return Judged(offset, None, bound)
    if plan.second < eligible:
        env.scoreboard.error(f"flow {plan.flow}: second packet at {plan.second} before its "
                             f"eligible time {eligible}")
    late = plan.second - due - bound
    if late > 0:
        env.scoreboard.error(f"flow {plan.flow}: second packet at {plan.second}, due from {due} "
                             f"(the later of {eligible} and the raise at {plan.raised_at} + "
                             f"{EVENT_LEAD}), bound {bound}, {late} cycles late; raise "
                             f"{offset:+d} cycles from the walk start at {plan.walk}, "
                             f"first packet at {ts}, listed for {plan.old_time}")
    return Judged(offset, plan.second - due, bound)


async def round_run(env, host, rng, round_index, flows, scheme, sender):
    """One round: SETUP, POSTs at the planned times, a raise per flow, and the judgement."""
    if scheme.prepare is not None:
        await scheme.prepare(env)
    # Spacings spread evenly over the range, so that each slot lists about as
    # many flows of a wave as the next
    low, high = scheme.spacing
    step = (high - low) // WAVE
    plans = [Plan(flow, low + step * (index % WAVE) + rng.randrange(step))
             for index, flow in enumerate(flows)]
    for index, plan in enumerate(plans):
        plan.offset = offset_of(scheme.offsets, round_index, index, len(plans))
        await env.regs.setup(plan.flow, mode=scheme.mode, cls=CLS, dest=CLS, path=CLS,
                             rate=rate_raw(MTU / plan.spacing))
        state = env.model.flow(plan.flow)
        state.record = []
        plan.old_rate = state.rate
    await adopt_intervals(env, flows)
    for plan in plans:
        plan.old_interval = env.model.flow(plan.flow).interval_raw
    scheme.post_times(env, plans)

    slots = RaiseSlots(scheme.offsets)
    runs = [cocotb.start_soon(flow_run(env, host, plan, slots, sender)) for plan in plans]
    for run in runs:
        await run
    await adopt_intervals(env, flows)
    results = []
    for plan in plans:
        if plan.raised_at is not None:
            results.append(judge(env, plan, env.model.flow(plan.flow), len(plans)))
    for plan in plans:
        await finish_flow(env, env.model.flow(plan.flow))
    return results


def waves(count, gap):
    """POSTs in waves of `count` flows, `gap` cycles apart, from a slot boundary."""
    def place(env, plans):
        start = (env.now() // L1_SLOT + 2) * L1_SLOT
        for index, plan in enumerate(plans):
            plan.post_at = start + (index // count) * gap
    return place


def slot_apart(slots):
    """POSTs that list each flow `slots` level-1 slots after the one before, away from
    the slot edges, in the order of their POSTs."""
    def place(env, plans):
        longest = max(plan.spacing for plan in plans)
        first = env.now() // L1_SLOT + (longest + FIRST_LATENCY) // L1_SLOT + 2
        for index, plan in enumerate(plans):
            phase = SLOT_MARGIN + index * 149 % (L1_SLOT - 2 * SLOT_MARGIN)
            listed = (first + slots * index) * L1_SLOT + phase
            plan.post_at = listed - plan.spacing - FIRST_LATENCY
    return place


def next_revolution():
    """Before each round, TIME written some way before the start of a level-1 revolution,
    once no flow is set up, and the sweep that follows the write left to end."""
    calibration = {}

    async def prepare(env):
        time = env.model.time
        # The engine's offset from the written value, as the time calibration found it
        calibration.setdefault("delta", time.base_value - BENCH_TIME)
        start = (env.now() // L1_SPAN + 2) * L1_SPAN
        await env.regs.set_time(start - TIME_LEAD)
        time.adjust(calibration["delta"])
        await ClockCycles(env.dut.clk, SWEEP_WAIT)
    return prepare


def before_revolution(env, plans):
    """Every POST some way before the next revolution starts."""
    start = (env.now() // L1_SPAN + 1) * L1_SPAN
    for plan in plans:
        plan.post_at = start - OVERFLOW_POST_LEAD


async def cascade_run(dut, seed, scheme):
    spacing = min(scheme.spacing[1], 1 << (build_config().stamp_w - 2))
    env, host, transfers = await sender_setup(dut, seed,
                                              budget=scheme.rounds * (ROUND_CYCLES + spacing))
    await class_setup(env, CLS, quantum=MTU, ai_rate=AI_RATE)
    rng = random.Random(stimulus_seed(seed))
    pool = list(range(FLOW_IDS))
    rng.shuffle(pool)
    sender = AckSender(env, transfers) if scheme.sender == "ack" else ModifySender(env)
    results = []
    for round_index in range(scheme.rounds):
        flows = pool[round_index * scheme.flows:(round_index + 1) * scheme.flows]
        results += await round_run(env, host, rng, round_index, flows, scheme, sender)
    label = scheme.label
    lost = [result for result in results if result.lost]
    figure(f"{label}_raises", len(results), f"{scheme.rounds} rounds")
    figure(f"{label}_lost", len(lost), "0")
    offsets = sorted(result.offset for result in lost)
    figure(f"{label}_lost_offsets", " ".join(f"{value:+d}" for value in offsets) or "none")
    worst = max((result.wait for result in results if result.wait is not None), default=None)
    figure(f"{label}_worst_wait", worst, f"<={results[0].bound if results else None}")
    await env.drain(limit=20000, quiet_cycles=1000)
    env.finish()


@cocotb.test()
async def test_ack_at_cascade(dut):
    """24 sender flows listed in level 1, each raised by an ACK 16 cycles before to 16
    after the start of the cascade of its slot, over 16 rounds: every second packet
    within the service bound from the ACK."""
    await cascade_run(dut, 2201, Scheme("ack_at_cascade", 16, FLOWS, Mode.SENDER, "ack",
                                        SPACING, waves(WAVE, L1_SLOT)))


@cocotb.test()
async def test_ack_at_overflow_walk(dut):
    """Four sender flows per round whose next time lies beyond the level-1 span when
    listed, so that they wait in the overflow list, each raised by an ACK 16 cycles
    before to 16 after the start of the walk that moves that list into level 1, over
    16 rounds. On the narrow build the spacing clamp lists them in level 1, 2^18 cycles
    ahead, and one round raises eight flows, each listed in a slot of its own, around
    the cascade of that slot."""
    if build_config().stamp_w < 32:
        scheme = Scheme("ack_at_overflow_walk", 1, 2 * OVERFLOW_FLOWS, Mode.SENDER, "ack",
                        OVERFLOW_SPACING, waves(1, L1_SLOT))
    else:
        scheme = Scheme("ack_at_overflow_walk", 16, OVERFLOW_FLOWS, Mode.SENDER, "ack",
                        OVERFLOW_SPACING, before_revolution, next_revolution())
    await cascade_run(dut, 2203, scheme)


@cocotb.test()
async def test_modify_at_cascade(dut):
    """The same with MODIFYs of 12 pull flows per round, listed two level-1 slots apart
    so that one MODIFY completes before the next, over 12 rounds."""
    await cascade_run(dut, 2202, Scheme("modify_at_cascade", 12, MODIFY_FLOWS, Mode.PULL,
                                        "modify", SPACING, slot_apart(2)))
