import math
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.bench import adopt_intervals, bench, rate_raw
from tb.desc import Mode, Policy, cmd_args_word
from tb.env import figure
from tb.model import FRAC, INTERVAL_ONES, RECIP_REL_ERROR, interval_exact

RCC_BUILDS = "layout full narrow"

MTU = 4096
# A flow made due by a flow command is due from 16 cycles after its CMD_OP
# write (Service bound).
COMMAND_LEAD = 16
# The MODIFY comes this long after the flow's first packet.
MODIFY_AFTER = 300
LEVEL1_SPAN = 1 << 20


@dataclass
class Case:
    flow: int
    cls: int
    spacing: int  # cycles per MTU packet before the MODIFYs
    rates: tuple  # cycles per packet of each MODIFY
    posted: int = 3  # packets posted at the start
    later: int = 0  # packets posted after the MODIFYs


def spacing_of(env, length, interval):
    """Whole cycles of S, which is clamped to a quarter of the stored-time range."""
    return min(-(-length * interval // FRAC), 1 << (env.model.build.stamp_w - 2))


async def wait_records(env, state, count, limit):
    start = env.cycle
    while len(state.record) < count and env.cycle - start < limit:
        await ClockCycles(env.dut.clk, 10)
    return len(state.record) >= count


async def run_case(env, host, case):
    """One flow: its first packet, then each MODIFY in turn, and the packets after."""
    error = env.scoreboard.error
    await env.regs.setup(case.flow, mode=Mode.PULL, cls=case.cls, dest=case.cls, path=case.cls,
                         rate=rate_raw(MTU / case.spacing))
    state = env.model.flow(case.flow)
    state.record = []
    await adopt_intervals(env, [case.flow])
    old_interval = state.interval_raw
    host.post(case.flow, case.posted * MTU)
    if not await wait_records(env, state, 1, 4000):
        error(f"flow {case.flow}: no first packet")
        return
    first_ts, first_len, _ = state.record[0]
    old_time = first_ts + spacing_of(env, first_len, old_interval)

    # MODIFY the rate 300 cycles after the first packet, then once more for
    # each further rate, each as soon as the one before completes.
    while env.now() < first_ts + MODIFY_AFTER:
        await ClockCycles(env.dut.clk, 1)
    issued = None
    for cycles in case.rates:
        result = await env.regs.modify(case.flow, mode=Mode.PULL, cls=case.cls,
                                       path=case.cls, rate=rate_raw(MTU / cycles))
        issued = result.issue_now
    await adopt_intervals(env, [case.flow])
    interval = state.interval_raw
    if case.later:
        await ClockCycles(env.dut.clk, 40)
        post_now = env.now()
        host.post(case.flow, case.later * MTU)
        issued = max(issued, post_now)

    # The second packet is due at the new eligible time, or 16 cycles after
    # the MODIFY (or the later POST) if that is later
    eligible = first_ts + spacing_of(env, first_len, interval)
    due = max(eligible, issued + COMMAND_LEAD)
    wait = max(due, old_time) - env.now() + 4000
    if not await wait_records(env, state, 2, wait):
        error(f"flow {case.flow}: second packet, due at {due}, not sent by {env.now()} "
              f"(old time {old_time})")
        return
    ts, length, _ = state.record[1]
    bound = env.scoreboard.service_bound(state, due, ts)
    figure(f"modify_wait_flow{case.flow}", ts - due,
           f"<={bound}, old entry {old_time - issued} ahead")
    if ts < eligible:
        error(f"flow {case.flow}: second packet at {ts} before its eligible time {eligible}")
    if ts > due + bound:
        error(f"flow {case.flow}: second packet at {ts}, due at {due} with service bound "
              f"{bound}, old time {old_time}")

    # The third packet follows the new spacing from the chain of eligible times
    if not await wait_records(env, state, 3, spacing_of(env, length, interval) + 4000):
        error(f"flow {case.flow}: no third packet")
        return
    next_due = max(ts, eligible) + spacing_of(env, length, interval)
    third = state.record[2][0]
    bound = env.scoreboard.service_bound(state, next_due, third)
    if third < eligible + spacing_of(env, length, interval):
        error(f"flow {case.flow}: third packet at {third} before its eligible time")
    if third > next_due + bound:
        error(f"flow {case.flow}: third packet at {third}, due by {next_due}, bound {bound}")


async def modify_run(dut, seed, cases):
    env, datapath, rx, host = await bench(dut, seed=seed, budget=400000, tx_stall=0.0,
                                          receiver=False)
    for case in cases:
        await run_case(env, host, case)
    await env.drain(limit=20000, quiet_cycles=1000)
    for case in cases:
        await env.regs.check_flow(case.flow, exact=False)
    env.finish()


@cocotb.test()
async def test_modify_level1(dut):
    """A pull flow at one packet per 6,000 to 20,000 cycles, listed in level 1, sends
    its next packet within the service bound of a MODIFY to one per 100 cycles."""
    cases = [Case(0x40 + index, 1 + index, spacing, (100,))
             for index, spacing in enumerate((6000, 12000, 20000))]
    await modify_run(dut, 901, cases)


@cocotb.test()
async def test_modify_far_again(dut):
    """MODIFYs to spacings still beyond level 0, shorter and longer, and two MODIFYs
    in a row, while the old level-1 entries wait."""
    cases = [
        Case(0x50, 1, 20000, (5000,)),
        Case(0x51, 2, 6000, (30000,)),
        Case(0x52, 3, 20000, (10000, 100)),
    ]
    await modify_run(dut, 902, cases)


@cocotb.test()
async def test_modify_other_levels(dut):
    """A flow in the overflow list, and a flow asleep with a far stored time that a POST
    wakes after the MODIFY."""
    cases = [
        Case(0x61, 5, 20000, (100,), posted=1, later=2),
        # The narrow build clamps this spacing to 2^18 cycles, inside the level-1 span, so
        # there the flow waits in level 1 at the clamp instead of in the overflow list.
        Case(0x62, 6, LEVEL1_SPAN + 100000, (100,)),
    ]
    await modify_run(dut, 903, cases)


# LEVEL 0
# The cases below send to an otherwise quiet engine: no ACKs, no grants, a BDP
# of 2^30 in every class, so that three posted packets are credited at once,
# and RTO_MIN and RTO_MAX at their largest, so that no RTO check moves a flow.
BDP_MAX = 1 << 30
POSTED = 3 * MTU
# L of the service bound with its level-1 term, since the ports do not show
# the level of a listing
LISTING_LATENCY = 64 + 16


def service_wait(listed):
    """W of the service bound for a class alone with `listed` flows, m_axis_tx ready."""
    return LISTING_LATENCY + 4 * listed - 1


def interval_range(rate):
    """Lowest and highest interval raw value that the reciprocal may give for a rate."""
    exact = interval_exact(rate)
    low = math.ceil(exact * (1 - RECIP_REL_ERROR))
    high = math.floor(exact * (1 + RECIP_REL_ERROR))
    return low, min(high, INTERVAL_ONES)


def spacing_range(env, rate, length=MTU):
    """S = length x interval in 2^-24 cycles, lowest and highest, clamped."""
    clamp = 1 << (env.model.build.stamp_w + 22)
    low, high = interval_range(rate)
    return min(length * low, clamp), min(length * high, clamp)


def whole(raw):
    return -(-raw // FRAC)


@dataclass
class Written:
    """A MODIFY as the registers saw it: CMD_OP written by `write`, complete by `done`."""
    rate: int
    write: int
    done: int


class Chain:
    """Eligible time {elig, elig_frac} of one flow as a range in 2^-24 cycles."""

    def __init__(self, env, ts):
        self.env = env
        self.low = self.high = ts * FRAC

    def due(self, rates, length=MTU):
        """Earliest and latest next eligible time if the next pass reads one of `rates`."""
        spans = [spacing_range(self.env, rate, length) for rate in rates]
        return (whole(self.low + min(low for low, _ in spans)),
                whole(self.high + max(high for _, high in spans)))

    def advance(self, rates, length=MTU):
        spans = [spacing_range(self.env, rate, length) for rate in rates]
        self.low += min(low for low, _ in spans)
        self.high += max(high for _, high in spans)


def rates_read(initial, modifies, ts):
    """Rates that a pass stamped ts may have read: the last MODIFY complete before it
    and any written by then and not yet complete (Command order against events)."""
    rates = {initial}
    for modify in modifies:
        if modify.done < ts:
            rates = {modify.rate}
        elif modify.write <= ts:
            rates.add(modify.rate)
    return rates


async def quiet_bench(dut, seed, budget=200000):
    env, _, _, host = await bench(dut, seed=seed, budget=budget, tx_stall=0.0,
                                  receiver=False, ack=False)
    longest = 1 << (env.model.build.stamp_w - 2)
    for cls in range(8):
        await env.regs.set_class(cls, bdp=BDP_MAX, rto_max=longest, rto_min=longest)
    return env, host


async def start_flow(env, host, flow, cls, spacing, posted=POSTED):
    """SETUP a fixed pull flow and POST; returns the stamp of its first packet."""
    await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=cls, path=cls,
                         rate=rate_raw(MTU / spacing))
    state = env.model.flow(flow)
    state.record = []
    host.post(flow, posted)
    if not await wait_records(env, state, 1, 4000):
        env.scoreboard.error(f"flow {flow}: no first packet")
        return None
    return state.record[0][0]


async def cmd_op_written(env, limit=100):
    """Wait for the response of the next write to CMD_OP on the bus."""
    dut = env.dut
    addressed = False
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if str(dut.s_axil_awvalid.value) == "1" and str(dut.s_axil_awready.value) == "1":
            addressed = int(dut.s_axil_awaddr.value) == env.regs.CMD_OP
        if addressed and str(dut.s_axil_bvalid.value) == "1" and \
                str(dut.s_axil_bready.value) == "1":
            return True
    return False


class Commands:
    """Flow commands whose CMD_OP write is placed at a chosen value of now."""

    def __init__(self, env):
        self.env = env
        self.lead = 4  # cycles from the CMD_OP write call to its response

    async def modify(self, flow, cls, spacing, when=None, delay=0, following=None):
        """`following` is the spacing of the next MODIFY of the flow, whose rate is staged
        while this one runs, so that the next needs only its CMD_OP write."""
        env = self.env
        regs = env.regs
        rate = rate_raw(MTU / spacing)
        args = dict(mode=Mode.PULL, cls=cls, path=cls, rate=rate)
        # Staged ahead, so that only CMD_OP is written at the chosen time
        await regs._stage(regs.CMD_FLOW, flow)
        await regs._stage(regs.CMD_ARGS, cmd_args_word(Mode.PULL, cls, Policy.FIXED, cls))
        await regs._stage(regs.CMD_DEST, 0)
        await regs._stage(regs.CMD_RATE, rate)
        if when is not None:
            if env.now() > when - self.lead:
                env.scoreboard.error(f"flow {flow}: MODIFY for {when} staged too late "
                                     f"({env.now()})")
            while env.now() < when - self.lead:
                await ClockCycles(env.dut.clk, 1)
        elif delay:
            await ClockCycles(env.dut.clk, delay)
        start = env.now()
        if following is None:
            result = await regs.modify(flow, **args)
        else:
            command = cocotb.start_soon(regs.modify(flow, **args))
            if not await cmd_op_written(env):
                env.scoreboard.error(f"flow {flow}: no CMD_OP write seen on the bus")
            next_rate = rate_raw(MTU / following)
            await regs.wr(regs.CMD_RATE, next_rate)
            regs.staged[regs.CMD_RATE] = next_rate
            result = await command
        self.lead = result.issue_now - start
        if result.error:
            env.scoreboard.error(f"flow {flow}: MODIFY failed")
        return Written(rate, result.issue_now, result.done_now)


async def next_packet(env, state, index, low, due, wait, label):
    """Packet `index` of the flow: not before `low`, and by due + wait (Service bound)."""
    error = env.scoreboard.error
    if not await wait_records(env, state, index + 1, max(due - env.now(), 0) + wait + 4000):
        error(f"{label}: packet {index + 1} of flow {state.flow} not sent by {env.now()}, "
              f"due from {due} with service bound {wait}")
        return None
    ts = state.record[index][0]
    figure(f"{label}_packet{index + 1}", ts - due, f"<={wait}")
    if ts < low:
        error(f"{label}: packet {index + 1} of flow {state.flow} at {ts}, before its eligible "
              f"time {low}")
    if ts > due + wait:
        error(f"{label}: packet {index + 1} of flow {state.flow} at {ts}, {ts - due} cycles "
              f"after it was due at {due}, service bound {wait}")
    return ts


async def finish_flow(env, flow):
    await env.regs.check_flow(flow)
    await env.regs.teardown(flow)


async def raise_case(env, host, commands, flow, cls, old, steps, label):
    """A flow at one packet per `old` cycles, listed in level 0 after its first packet,
    gets each MODIFY of `steps` (spacing, cycles after the first packet or None for
    as soon as the one before completes, extra delay). Every MODIFY raises the rate,
    so each bounds the second packet by itself: it is due from the later of its
    eligible time by the new interval and 16 cycles after the CMD_OP write."""
    first = await start_flow(env, host, flow, cls, old)
    if first is None:
        return
    state = env.model.flow(flow)
    initial = rate_raw(MTU / old)
    modifies = []
    for index, (spacing, after, delay) in enumerate(steps):
        when = first + after if after is not None else None
        following = None
        if index + 1 < len(steps) and steps[index + 1][1] is None:
            following = steps[index + 1][0]
        modifies.append(await commands.modify(flow, cls, spacing, when, delay, following))
    wait = service_wait(1)
    chain = Chain(env, first)
    # The old listing stays a bound, since no MODIFY lowers the rate
    dues = [chain.due({initial})[1]]
    for modify in modifies:
        dues.append(max(chain.due({modify.rate})[1], modify.write + COMMAND_LEAD))
    due = min(dues)
    if not await wait_records(env, state, 2, max(due - env.now(), 0) + wait + 4000):
        env.scoreboard.error(f"{label}: no second packet of flow {flow}")
        return
    ts = state.record[1][0]
    read = rates_read(initial, modifies, ts)
    low = chain.due(read)[0]
    await next_packet(env, state, 1, low, due, wait, label)
    figure(f"{label}_writes", " ".join(str(m.write - first) for m in modifies),
           f"after the first packet, old time {chain.due({initial})[1] - first}")

    # The third packet follows the chain of eligible times at the last rate
    chain.advance(read)
    final = modifies[-1]
    low, latest = chain.due(rates_read(initial, modifies, env.now()))
    due = max(latest, ts + 1, final.write + COMMAND_LEAD)
    await next_packet(env, state, 2, low, due, wait, label)
    await finish_flow(env, flow)


@cocotb.test()
async def test_modify_level0_issue(dut):
    """One pull flow at one packet per 666 cycles, listed in level 0 for its second packet,
    gets a MODIFY to one packet per 100 cycles 83 cycles after its first packet. The
    second packet is due 16 cycles after the CMD_OP write, and leaves within the
    service bound of 83 cycles, not at the time listed with the old rate."""
    env, host = await quiet_bench(dut, 911)
    commands = Commands(env)
    await raise_case(env, host, commands, 0x21, 1, 666, [(100, 83, 0)], "issue")
    await env.drain(limit=20000, quiet_cycles=500)
    env.finish()


@cocotb.test()
async def test_modify_level0_sweep(dut):
    """Raising MODIFYs of a flow listed in level 0: old spacings of 500 to 900 cycles with
    the MODIFY 83 cycles after the first packet, one spacing with the MODIFY from 300
    to 30 cycles before the old time, and flows of 1,500 and 2,000 cycles whose level-1
    entry a cascade has moved to level 0 when the MODIFY comes."""
    env, host = await quiet_bench(dut, 912)
    commands = Commands(env)
    flow = 0x100
    cases = [(old, 83) for old in (500, 550, 600, 666, 700, 750, 800, 850, 900)]
    cases += [(800, 800 - ahead) for ahead in (300, 150, 110, 90, 70, 50, 30)]
    cases += [(1500, 1200), (2000, 1700)]
    for index, (old, after) in enumerate(cases):
        cls = index % 8
        await raise_case(env, host, commands, flow + index, cls, old, [(100, after, 0)],
                         f"sweep_{old}_at{after}")
    await env.drain(limit=20000, quiet_cycles=500)
    env.finish()


@cocotb.test()
async def test_modify_level0_twice(dut):
    """Two raising MODIFYs of a flow listed in level 0, the second 100 to 200 cycles
    after the first, or as soon as the first completes and up to 24 cycles later,
    around the pass that the first one's relisting makes, which finds the flow not yet
    eligible. The second must reach the flow as well."""
    env, host = await quiet_bench(dut, 913)
    commands = Commands(env)
    flow = 0x140
    index = 0
    for gap in (100, 150, 200):
        await raise_case(env, host, commands, flow + index, index % 8, 900,
                         [(500, 83, 0), (100, 83 + gap, 0)], f"twice_gap{gap}")
        index += 1
    for delay in range(0, 26, 2):
        await raise_case(env, host, commands, flow + index, index % 8, 900,
                         [(500, 83, 0), (100, None, delay)], f"twice_next{delay}")
        index += 1
    await env.drain(limit=20000, quiet_cycles=500)
    env.finish()


@cocotb.test()
async def test_modify_level0_in_pass(dut):
    """A flow at one packet per 900 cycles gets a MODIFY to one per 600 cycles shortly
    before its new eligible time, so that its second packet comes from the relisted
    flow. A second MODIFY, to one per 100 cycles, is written from 30 cycles before
    that eligible time to 12 after it, so that it meets the pass of the second packet
    in flight. The third packet is then due by the new interval."""
    env, host = await quiet_bench(dut, 914)
    commands = Commands(env)
    error = env.scoreboard.error
    wait = service_wait(1)
    for index, offset in enumerate(range(-30, 13, 3)):
        flow, cls = 0x180 + index, index % 8
        label = f"in_pass{offset}"
        first = await start_flow(env, host, flow, cls, 900)
        if first is None:
            continue
        state = env.model.flow(flow)
        modifies = [await commands.modify(flow, cls, 600, first + 500)]
        chain = Chain(env, first)
        eligible = chain.due({modifies[0].rate})[1]
        modifies.append(await commands.modify(flow, cls, 100, eligible + offset))

        # Second packet: due by the first MODIFY, and the second can only bring it forward
        due = max(eligible, modifies[0].write + COMMAND_LEAD)
        if not await wait_records(env, state, 2, max(due - env.now(), 0) + wait + 4000):
            error(f"{label}: no second packet of flow {flow}")
            continue
        ts = state.record[1][0]
        read = rates_read(modifies[0].rate, modifies[1:], ts)
        await next_packet(env, state, 1, chain.due(read)[0], due, wait, label)
        figure(f"{label}_write", modifies[1].write - ts, "cycles after the second packet")

        # Third packet: by the later of the chain at the new interval and the write + 16
        chain.advance(read)
        low, latest = chain.due({modifies[1].rate})
        due = max(latest, ts + 1, modifies[1].write + COMMAND_LEAD)
        await next_packet(env, state, 2, low, due, wait, label)
        await finish_flow(env, flow)
    await env.drain(limit=20000, quiet_cycles=500)
    env.finish()


@cocotb.test()
async def test_modify_level0_lower(dut):
    """A flow at one packet per 300 cycles, listed in level 0, gets a MODIFY to one per
    900 or 2,000 cycles 83 cycles after its first packet, or to one per 900 cycles
    10 cycles before its old time, where the pass may read either interval. No packet
    leaves before the eligible time by the interval its pass read, and the next one
    leaves within the service bound of it."""
    env, host = await quiet_bench(dut, 915)
    commands = Commands(env)
    wait = service_wait(1)
    cases = [(900, 83), (2000, 83), (900, 290)]
    for index, (spacing, after) in enumerate(cases):
        flow, cls = 0x1C0 + index, index % 8
        label = f"lower_{spacing}_at{after}"
        first = await start_flow(env, host, flow, cls, 300)
        if first is None:
            continue
        state = env.model.flow(flow)
        initial = rate_raw(MTU / 300)
        modify = await commands.modify(flow, cls, spacing, first + after)
        chain = Chain(env, first)
        old_low, old_high = chain.due({initial})
        new_low, new_high = chain.due({modify.rate})
        latest = max(new_high, modify.write + COMMAND_LEAD)
        if not await wait_records(env, state, 2, latest - env.now() + wait + 4000):
            env.scoreboard.error(f"{label}: no second packet of flow {flow}")
            continue
        ts = state.record[1][0]
        read = rates_read(initial, [modify], ts)
        if initial in read and ts <= old_high + wait:
            # The pass read FB before the MODIFY applied
            await next_packet(env, state, 1, old_low, old_high, wait, label)
        else:
            await next_packet(env, state, 1, new_low, latest, wait, label)
            read = {modify.rate}
        chain.advance(read)
        low, high = chain.due({modify.rate})
        await next_packet(env, state, 2, low, max(high, ts + 1), wait, label)
        await finish_flow(env, flow)
    await env.drain(limit=20000, quiet_cycles=500)
    env.finish()


# SHARED SLOTS
# Five flows of one class, posted 24 cycles apart, with spacings that list the
# first three in one level-0 slot and the others in the slots either side of it
SCENE_CLASS = 2
SCENE_FLOWS = (0x210, 0x211, 0x212, 0x213, 0x214)
SCENE_SLOTS = (0, 0, 0, -1, 1)
SCENE_GAP = 24
SCENE_AHEAD = 700
SCENE_WARMUP_FLOW = 0x215
WHEEL_SLOTS = 1024


async def at_now(env, when):
    while env.now() < when:
        await ClockCycles(env.dut.clk, 1)


def aligned(env, lead):
    """The first level-0 revolution that starts at least `lead` cycles from now."""
    return ((env.now() + lead) // WHEEL_SLOTS + 1) * WHEEL_SLOTS


async def post_delay(env, host):
    """Cycles from a POST at a revolution's start to the first packet of an idle flow."""
    flow = SCENE_WARMUP_FLOW
    await env.regs.setup(flow, mode=Mode.PULL, cls=SCENE_CLASS, dest=SCENE_CLASS,
                         path=SCENE_CLASS, rate=rate_raw(MTU / 500))
    state = env.model.flow(flow)
    state.record = []
    base = aligned(env, 300)
    await at_now(env, base)
    host.post(flow, MTU)
    if not await wait_records(env, state, 1, 4000):
        env.scoreboard.error("no packet of the warm-up flow")
        return None
    await finish_flow(env, flow)
    return state.record[0][0] - base


async def scene(env, host, commands, delay, modified):
    """Stamps of the second and third packets of every flow, from the revolution's start,
    with the flow of index `modified` raised to one packet per 100 cycles 500 cycles
    before the shared slot's time (None for no MODIFY)."""
    error = env.scoreboard.error
    cls = SCENE_CLASS
    base = aligned(env, 600)
    target = base + delay + SCENE_GAP * (len(SCENE_FLOWS) - 1) + SCENE_AHEAD
    rates = []
    for index, flow in enumerate(SCENE_FLOWS):
        # Half a cycle over a whole number, so that the reciprocal's error cannot
        # move the listed time
        spacing = target + SCENE_SLOTS[index] - (base + SCENE_GAP * index + delay) - 0.5
        rates.append(rate_raw(MTU / spacing))
        await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=cls, path=cls,
                             rate=rates[-1])
        env.model.flow(flow).record = []
    states = [env.model.flow(flow) for flow in SCENE_FLOWS]
    for index, flow in enumerate(SCENE_FLOWS):
        await at_now(env, base + SCENE_GAP * index)
        host.post(flow, POSTED)
    start = env.cycle
    while any(len(state.record) < 1 for state in states) and env.cycle - start < 4000:
        await ClockCycles(env.dut.clk, 10)
    if any(len(state.record) < 1 for state in states):
        error(f"scene at {base}: a first packet is missing")
        return None

    # The scene must be as planned, or the slots are not shared
    chains = [Chain(env, state.record[0][0]) for state in states]
    listed = []
    for index, chain in enumerate(chains):
        low, high = chain.due({rates[index]})
        listed.append(high)
        if low != high or high != target + SCENE_SLOTS[index]:
            error(f"scene at {base}: flow {SCENE_FLOWS[index]} listed for {low} to {high}, "
                  f"planned {target + SCENE_SLOTS[index]} (first packet "
                  f"{states[index].record[0][0] - base} after the start)")

    wait = service_wait(len(SCENE_FLOWS))
    modify = None
    if modified is not None:
        modify = await commands.modify(SCENE_FLOWS[modified], cls, 100, target - 500)
        rates[modified] = modify.rate
    start = env.cycle
    while any(len(state.record) < 3 for state in states) and env.cycle - start < 6000:
        await ClockCycles(env.dut.clk, 10)

    stamps = []
    for index, state in enumerate(states):
        label = f"scene{modified}_flow{SCENE_FLOWS[index]}"
        if len(state.record) < 3:
            error(f"{label}: {len(state.record)} packets sent of 3")
            stamps.append(None)
            continue
        chain = chains[index]
        if index == modified:
            low = chain.due({modify.rate})[0]
            due = max(chain.due({modify.rate})[1], modify.write + COMMAND_LEAD)
        else:
            low = due = listed[index]
        ts = await next_packet(env, state, 1, low, due, wait, label)
        chain.advance({rates[index]})
        low, high = chain.due({rates[index]})
        await next_packet(env, state, 2, low, max(high, ts + 1), wait, label)
        stamps.append(tuple(record[0] - base for record in state.record[1:3]))
    for flow in SCENE_FLOWS:
        await finish_flow(env, flow)
    return stamps


@cocotb.test()
async def test_modify_level0_shared_slot(dut):
    """Five flows of one class listed in level 0, three in one slot and one in each slot
    beside it. One of them at a time, the head, middle or tail of the shared slot's list
    or a neighbour, is raised 500 cycles before the slot's time. It leaves within the
    service bound of the MODIFY, and no packet of the other four moves later than in
    the same scene without the MODIFY, or before its eligible time."""
    env, host = await quiet_bench(dut, 916)
    commands = Commands(env)
    error = env.scoreboard.error
    delay = await post_delay(env, host)
    if delay is None:
        env.finish()
        return
    figure("scene_post_delay", delay, "cycles from the POST to the first packet")
    reference = await scene(env, host, commands, delay, None)
    for modified in (0, 1, 2, 3):
        stamps = await scene(env, host, commands, delay, modified)
        if reference is None or stamps is None:
            continue
        for index, flow in enumerate(SCENE_FLOWS):
            if index == modified or reference[index] is None or stamps[index] is None:
                continue
            moves = [seen - before for seen, before in zip(stamps[index], reference[index])]
            figure(f"scene{modified}_flow{flow}_moved", " ".join(map(str, moves)),
                   "cycles against the scene without the MODIFY, <=0")
            if max(moves) > 0:
                error(f"scene {modified}: flow {flow} sent its second and third packets at "
                      f"{stamps[index]} from the start, {reference[index]} without the MODIFY")
    await env.drain(limit=20000, quiet_cycles=500)
    env.finish()
