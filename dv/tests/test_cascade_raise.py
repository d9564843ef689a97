import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Lock

from tb import cover
from tb.bench import adopt_intervals, rate_raw
from tb.desc import Mode
from tb.env import figure, stimulus_seed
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
# Raises land this many cycles either side of the cascade start, at least
# ACK_GAP cycles apart on the feedback port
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

# About the cycles from a POST to the first packet, and the distance kept from
# the slot edges where a test places a listed time
FIRST_LATENCY = 20
SLOT_MARGIN = 96

# A second packet that has not come by then is missing. A lost raise shows
# as a packet at the time listed before it.
MISSING_AFTER = 3000


def service_bound(listed):
    return BOUND_L + STRIPES * listed - 1


@dataclass
class Plan:
    flow: int
    spacing: int
    post_at: int = 0  # value of now at which the POST goes out
    offset: int = 0  # wanted cycles from the cascade start to the raise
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

    def __init__(self):
        self.taken = []

    def place(self, walk, offset):
        order = sorted(OFFSETS, key=lambda value: (abs(value - offset), value))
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


def offset_of(round_index, index, count):
    return OFFSETS[(round_index * count + index) * OFFSET_STRIDE % len(OFFSETS)]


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
    plan.walk = walk_start(env, ts, plan.old_time)
    when = slots.place(plan.walk, plan.offset)
    if when is None:
        env.scoreboard.error(f"flow {plan.flow}: no raise time free within {OFFSETS[0]} to "
                             f"{OFFSETS[-1]} cycles of {plan.walk}")
        return
    plan.raised_at = await sender.raise_at(plan, state, when)
    if plan.raised_at is None:
        env.scoreboard.error(f"flow {plan.flow}: raise for {when} could not be sent in time "
                             f"(now {env.now()})")
        return
    if abs(plan.raised_at - plan.walk) <= OFFSETS[-1] and plan.old_time > env.now():
        cover.hit("raise_at_level1_cascade")
    if state.rate <= plan.old_rate:
        env.scoreboard.error(f"flow {plan.flow}: the raise left R at {state.rate:#x}")
    # A lost raise leaves the packet at its old time
    limit = max(plan.old_time, plan.raised_at) + MISSING_AFTER - env.now()
    if await wait_records(env, state, 2, limit):
        plan.second = state.record[1][0]
    await wait_records(env, state, 3, 4000)


def walk_start(env, ts, old_time):
    """Start of the cascade of the level-1 slot that the flow is listed in."""
    slot = old_time // L1_SLOT
    return (slot - 1) * L1_SLOT + CASCADE_LEAD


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
                             f"{env.now()} (raise {offset:+d} cycles from the cascade start, "
                             f"listed for {plan.old_time})")
        return Judged(offset, None, bound)
    if plan.second < eligible:
        env.scoreboard.error(f"flow {plan.flow}: second packet at {plan.second} before its "
                             f"eligible time {eligible}")
    late = plan.second - due - bound
    if late > 0:
        env.scoreboard.error(f"flow {plan.flow}: second packet at {plan.second}, due from {due} "
                             f"(the later of {eligible} and the raise at {plan.raised_at} + "
                             f"{EVENT_LEAD}), bound {bound}, {late} cycles late; raise "
                             f"{offset:+d} cycles from the cascade start at {plan.walk}, "
                             f"listed for {plan.old_time}")
    return Judged(offset, plan.second - due, bound)


async def round_run(env, host, rng, round_index, flows, mode, sender, post_times):
    """One round: SETUP, POSTs at the planned times, a raise per flow, and the judgement."""
    # Spacings spread evenly over the range, so that each slot lists about as
    # many flows of a wave as the next
    step = (SPACING[1] - SPACING[0]) // WAVE
    plans = [Plan(flow, SPACING[0] + step * (index % WAVE) + rng.randrange(step))
             for index, flow in enumerate(flows)]
    for index, plan in enumerate(plans):
        plan.offset = offset_of(round_index, index, len(plans))
        await env.regs.setup(plan.flow, mode=mode, cls=CLS, dest=CLS, path=CLS,
                             rate=rate_raw(MTU / plan.spacing))
        state = env.model.flow(plan.flow)
        state.record = []
        plan.old_rate = state.rate
    await adopt_intervals(env, flows)
    for plan in plans:
        plan.old_interval = env.model.flow(plan.flow).interval_raw
    post_times(env, plans)

    slots = RaiseSlots()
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
        first = env.now() // L1_SLOT + (SPACING[1] + FIRST_LATENCY) // L1_SLOT + 2
        for index, plan in enumerate(plans):
            phase = SLOT_MARGIN + index * 149 % (L1_SLOT - 2 * SLOT_MARGIN)
            listed = (first + slots * index) * L1_SLOT + phase
            plan.post_at = listed - plan.spacing - FIRST_LATENCY
    return place


async def cascade_run(dut, seed, rounds, flows_per_round, mode, sender_kind, post_times, label):
    env, host, transfers = await sender_setup(dut, seed, budget=rounds * 30000 + 20000)
    await class_setup(env, CLS, quantum=MTU, ai_rate=AI_RATE)
    rng = random.Random(stimulus_seed(seed))
    pool = [flow for flow in range(1023)]
    rng.shuffle(pool)
    sender = AckSender(env, transfers) if sender_kind == "ack" else ModifySender(env)
    results = []
    for round_index in range(rounds):
        flows = pool[round_index * flows_per_round:(round_index + 1) * flows_per_round]
        results += await round_run(env, host, rng, round_index, flows, mode, sender, post_times)
    lost = [result for result in results if result.lost]
    figure(f"{label}_raises", len(results), f"{rounds} rounds")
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
    await cascade_run(dut, 2201, 16, FLOWS, Mode.SENDER, "ack", waves(WAVE, L1_SLOT),
                      "ack_at_cascade")


@cocotb.test()
async def test_modify_at_cascade(dut):
    """The same with MODIFYs of 12 pull flows per round, listed two level-1 slots apart
    so that one MODIFY completes before the next, over 12 rounds."""
    await cascade_run(dut, 2202, 12, MODIFY_FLOWS, Mode.PULL, "modify", slot_apart(2),
                      "modify_at_cascade")
