import cocotb
from cocotb.triggers import ClockCycles

from tb import cover
from tb.bench import bench, calibrate_time, rate_raw
from tb.desc import DecKind, Drop, FbType, Mode, pack_fb
from tb.env import figure
from tb.model import FRAC, TX_PIPE_DEPTH
from test_rate_raise import AI_RATE, MTU, class_setup, upper_interval

RCC_BUILDS = "layout full narrow"

SCRATCH_FLOW = 0x03FF
# The calibration packet is short, so it is sent in a class that no case
# lists, where its length does not enter m[k] of a listed class.
SCRATCH_CLASS = 6
POSTED = 3 * MTU
RTT_SAMPLES = (50, 360)  # below TARGET_DELAY at reset
OLD_SPACINGS = (850, 930)  # cycles per packet at SETUP, listed in level 0
UNLINK_QUEUE = 16  # restarts the unlink engine queues (Pacer levels)
RELIST_AHEAD = 32  # a level-0 entry further ahead than this is relisted on a restart
SMALL_QUANTUM = MTU
LARGE_QUANTUM = 15 * MTU
RATE_MAX = 0xDE000000  # reset value
MAX_LAG = 65536  # reset value
EVENT_LEAD = 16  # T0 lies at least this long after the event's transfer

# SERVICE BOUND TERMS
LATENCY = 64
LEVEL1_EXTRA = 16
LEVEL0_AHEAD = 960
STRIPES = 4
TURN_HOLD = 8
REFUNDS = 12
DECISION_QUEUE = 32
INTERVAL_MAX = (1 << 40) - 1


def ceil_div(a, b):
    return -(-a // b)


def lower_interval(rate):
    """Smallest interval that the reciprocal may give for a rate."""
    return min(((1 << 48) * ((1 << 16) - 1)) // (rate << 16), INTERVAL_MAX)


def highest_interval(rate):
    return min(upper_interval(rate), INTERVAL_MAX)


class Tracked:
    def __init__(self, flow, cls, rate):
        self.flow = flow
        self.cls = cls
        self.rates = [(None, rate, "SETUP")]  # (time in force from, rate, cause)
        self.decisions = []  # (ts, len)
        self.acked = 0
        self.board_due = {}  # raise time -> T0 that the scoreboard took at the raise

    def rate_after(self, limit):
        """Rate after every raise transferred at or before limit."""
        rate = self.rates[0][1]
        for time, value, _ in self.rates[1:]:
            if time <= limit:
                rate = value
        return rate


class Ledger:
    """Raises and data decisions of the listed flows, and each decision judged
    against its Service bound, computed here from the specification's terms
    rather than taken from the scoreboard."""

    def __init__(self, env, quanta):
        self.env = env
        self.quanta = dict(quanta)
        self.flows = {}
        self.len_min = {}
        self.class_flows = {}
        self.results = []
        env.scoreboard.listeners.append(self._decision)
        env.fb_listeners.append(self._feedback)

    def add(self, flow, cls, rate):
        self.flows[flow] = Tracked(flow, cls, rate)
        self.class_flows[cls] = self.class_flows.get(cls, 0) + 1

    def modified(self, flow, time, rate):
        """A MODIFY that set the rate, applied no later than time."""
        self.flows[flow].rates.append((time, rate, "MODIFY"))

    def _decision(self, dec, ts, state):
        if dec.kind != DecKind.DATA:
            return
        self.len_min[state.cls] = min(self.len_min.get(state.cls, MTU), dec.len)
        tracked = self.flows.get(dec.flow)
        if tracked is not None:
            tracked.decisions.append((ts, dec.len))

    def _feedback(self, desc, reason, cycle):
        tracked = self.flows.get(desc.flow)
        if tracked is None or desc.kind != FbType.ACK:
            return
        if reason != Drop.NONE:
            self.env.scoreboard.error(f"flow {desc.flow}: ACK to {desc.offset} dropped ({reason!r}), "
                                      f"the stimulus expected it to raise R")
            return
        now = self.env.model.time.now(cycle)
        old = tracked.rates[-1][1]
        new = max(old, min(old + AI_RATE, RATE_MAX))
        if new == old:
            return
        tracked.rates.append((now, new, "ACK"))
        state = self.env.model.flow(desc.flow)
        if state.rate != new:
            self.env.scoreboard.error(f"flow {desc.flow}: the model holds R {state.rate:#x} after "
                                      f"the ACK, additive increase gives {new:#x}")
        tracked.board_due[now] = self.env.scoreboard._due_from(state)

    # BOUND
    def window(self, cls, start, end, level1):
        """W of the Service bound for a flow of class cls due from start and decided at end."""
        model = self.env.model
        own = self.class_flows[cls]
        ahead = STRIPES * own - 1
        quantum = self.quanta[cls]
        turns = ceil_div(ahead, max(1, quantum // MTU)) * ceil_div(MTU, quantum)
        rounds = 0
        for other, count in self.class_flows.items():
            if other == cls or count == 0:
                continue
            shortest = self.len_min.get(other, MTU)
            rounds += ceil_div(self.quanta[other] + REFUNDS * (MTU - shortest), shortest) + TURN_HOLD
        probes = sum(1 for time in model.probe_times if start <= time <= end)
        stalls = sum(1 for time in model.stall_times if start <= time <= end)
        if stalls:
            stalls += DECISION_QUEUE
        latency = LATENCY + (LEVEL1_EXTRA if level1 else 0)
        return latency + ahead + turns * rounds + probes + stalls

    def judge(self):
        """Every decision after a flow's first against T0 + W and its eligible time."""
        error = self.env.scoreboard.error
        for tracked in self.flows.values():
            decisions = tracked.decisions
            if not decisions:
                continue
            low = high = decisions[0][0] * FRAC
            for index in range(1, len(decisions)):
                last_ts, last_len = decisions[index - 1]
                ts, length = decisions[index]
                # T0: the eligible time by the rate in force at the last
                # decision, or by a later raise from 16 cycles after it. A flow
                # that is behind its chain is due once the last pass has ended.
                base = tracked.rate_after(last_ts - EVENT_LEAD)
                listed = ceil_div(high + last_len * highest_interval(base), FRAC)
                passed = last_ts + TX_PIPE_DEPTH
                due, cause, raised_at = max(listed, passed), "eligible", None
                for time, rate, kind in tracked.rates[1:]:
                    if time + EVENT_LEAD <= last_ts or time >= ts:
                        continue
                    eligible = ceil_div(high + last_len * highest_interval(rate), FRAC)
                    candidate = max(eligible, time + EVENT_LEAD, passed)
                    if candidate < due:
                        due, cause, raised_at = candidate, kind, time
                level1 = listed - last_ts > LEVEL0_AHEAD
                bound = self.window(tracked.cls, due, ts, level1)
                earliest = ceil_div(low + last_len * lower_interval(tracked.rate_after(ts)), FRAC)
                self.results.append(dict(flow=tracked.flow, cls=tracked.cls, index=index, ts=ts,
                                         due=due, bound=bound, cause=cause, raised_at=raised_at,
                                         listed=listed))
                if ts > due + bound:
                    error(f"flow {tracked.flow} of class {tracked.cls}: packet {index + 1} at {ts}, "
                          f"due from {due} ({cause}{'' if raised_at is None else f' at {raised_at}'})"
                          f" with W {bound}, {ts - due - bound} cycles late (listed for {listed} "
                          f"by the rate before)")
                if ts < earliest:
                    error(f"flow {tracked.flow}: packet {index + 1} at {ts} before its eligible "
                          f"time {earliest}")
                # The chain of eligible times, with the interval each pass may have read
                low += last_len * lower_interval(tracked.rate_after(ts))
                high += last_len * highest_interval(tracked.rate_after(ts - EVENT_LEAD))
                lag_most = ts - ceil_div(low, FRAC)
                lag_least = ts - ceil_div(high, FRAC)
                if lag_least > MAX_LAG:
                    low = high = ts * FRAC
                elif lag_most > MAX_LAG:
                    low, high = min(low, ts * FRAC), max(high, ts * FRAC)
                high = min(high, ts * FRAC)
                low = min(low, high)

    def second_packets(self):
        """Results of each flow's second packet."""
        return [result for result in self.results if result["index"] == 1]


async def flood_bench(dut, seed, budget, quanta):
    env, datapath, rx, host = await bench(dut, seed=seed, budget=budget, tx_stall=0.0,
                                          receiver=False, ack=False)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=SCRATCH_CLASS)
    env.model.exact_event_time = True
    await env.regs.set_mtu(MTU)
    for cls in range(8):
        rates = {"quantum": quanta[cls], "ai_rate": AI_RATE} if cls in quanta else {}
        await class_setup(env, cls, **rates)
    return env, host, Ledger(env, quanta)


async def setup_flows(env, ledger, flows, spacings):
    """SETUP of sender-mode flows on fixed paths, each at one MTU packet per its spacing."""
    for flow, cls in flows:
        rate = rate_raw(MTU / spacings[flow])
        await env.regs.setup(flow, mode=Mode.SENDER, cls=cls, dest=cls, path=flow & 0xF, rate=rate)
        ledger.add(flow, cls, rate)
        env.model.flow(flow).record = []


async def wait_decisions(env, ledger, flows, count, limit):
    start = env.cycle
    while env.cycle - start < limit:
        if all(len(ledger.flows[flow].decisions) >= count for flow in flows):
            return True
        await ClockCycles(env.dut.clk, 8)
    return False


def send_ack(env, ledger, flow, offset):
    state = env.model.flow(flow)
    echo = env.now() - env.rng.randint(*RTT_SAMPLES)
    env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=offset, ts_echo=echo,
                        dest=state.dest, path=state.path))
    ledger.flows[flow].acked = offset


async def ack_sweep(env, ledger, order, offset):
    """One ACK per cycle, in the given order."""
    for flow in order:
        send_ack(env, ledger, flow, offset)
        await ClockCycles(env.dut.clk, 1)
    while not env.fb_source.empty():
        await ClockCycles(env.dut.clk, 1)


def issue_plan(env, class0, class7):
    """Flow IDs and classes in POST order, the class-7 flows spread through the second half."""
    total = class0 + class7
    ids = env.rng.sample(range(SCRATCH_FLOW), total)
    places = {total // 2 + (index * 2 + 1) * (total - total // 2) // (2 * class7)
              for index in range(class7)}
    flows = [(flow, 7 if place in places else 0) for place, flow in enumerate(ids)]
    spacings = {flow: env.rng.randint(*OLD_SPACINGS) for flow in ids}
    return flows, spacings


def report(env, ledger, flows, name):
    """Figures of each flow's second packet, and the checks on the scoreboard's own bound."""
    error = env.scoreboard.error
    seconds = {result["flow"]: result for result in ledger.second_packets()}
    old_time = {}
    late = {0: 0, 7: 0}
    at_old = {0: 0, 7: 0}
    worst = {}
    for flow, cls in flows:
        tracked = ledger.flows[flow]
        if len(tracked.decisions) < 2:
            error(f"flow {flow}: no second packet")
            continue
        first_ts = tracked.decisions[0][0]
        old_time[flow] = ceil_div(first_ts * FRAC + MTU * lower_interval(tracked.rates[0][1]), FRAC)
        result = seconds[flow]
        if result["ts"] >= old_time[flow]:
            at_old[cls] = at_old.get(cls, 0) + 1
        over = result["ts"] - result["due"] - result["bound"]
        if over > 0:
            late[cls] = late.get(cls, 0) + 1
        if cls not in worst or over > worst[cls][0]:
            worst[cls] = (over, flow, result)
        # The scoreboard's own T0 at the raise, and its bound for the same wait
        if result["cause"] == "ACK":
            board = tracked.board_due.get(result["raised_at"])
            if board is None or abs(board - result["due"]) > 1:
                error(f"flow {flow}: the scoreboard took T0 {board} at the ACK of "
                      f"{result['raised_at']}, the Service bound gives {result['due']}")
            state = env.model.flow(flow)
            board_bound = env.scoreboard.service_bound(state, result["due"], result["ts"])
            if board_bound is None or board_bound > result["bound"]:
                error(f"flow {flow}: the scoreboard's bound {board_bound} exceeds W "
                      f"{result['bound']}")
            # A wait past the bound shows in the scoreboard's check of the
            # decision or, while it lasts, in its periodic check of due flows
            flagged = any(text.split(": ", 1)[-1].startswith(f"flow {flow} of class {cls}: due")
                          for text in env.scoreboard.errors)
            if over > 0 and not flagged:
                error(f"flow {flow}: the scoreboard did not flag its second packet at "
                      f"{result['ts']}, {over} cycles past T0 + W")
    counts = {cls: sum(1 for _, c in flows if c == cls) for cls in (0, 7)}
    for cls in (0, 7):
        figure(f"{name}_class{cls}_at_old_time", at_old.get(cls, 0), f"of {counts[cls]}")
        figure(f"{name}_class{cls}_past_bound", late.get(cls, 0), "0")
        if cls in worst:
            over, flow, result = worst[cls]
            figure(f"{name}_class{cls}_worst", result["ts"] - result["due"],
                   f"<={result['bound']} (flow {flow}, due from {result['due']})")


async def issue_run(dut, seed, second_sweep=False, modify=0):
    """The flows of the case, their first packets, and the ACK sweeps."""
    env, host, ledger = await flood_bench(dut, seed, 80000,
                                          {0: SMALL_QUANTUM, 7: LARGE_QUANTUM})
    flows, spacings = issue_plan(env, 300 + modify, 6 + (2 if modify else 0))
    # The MODIFY targets are taken from the second half, so that they are
    # still listed far ahead while the commands run.
    targets = []
    if modify:
        half = flows[len(flows) // 2:]
        targets = [flow for flow, cls in half if cls == 7][:2]
        targets += [flow for flow, cls in half if cls == 0][::len(half) // modify][:modify - 2]
    await setup_flows(env, ledger, flows, spacings)
    for flow, _ in flows:
        host.post(flow, POSTED)
    ids = [flow for flow, _ in flows]
    if not await wait_decisions(env, ledger, ids, 1, 6000):
        env.scoreboard.error("not every flow made its first decision")
    order = sorted((flow for flow in ids if flow not in targets),
                   key=lambda flow: ledger.flows[flow].decisions[0][0]
                   if ledger.flows[flow].decisions else 0)
    commands = None
    if targets:
        commands = cocotb.start_soon(modify_targets(env, ledger, targets))
    await ack_sweep(env, ledger, order, MTU // 2 if second_sweep else MTU)
    if second_sweep:
        await ClockCycles(env.dut.clk, 100)
        await ack_sweep(env, ledger, order, MTU)
    if commands is not None:
        await commands
    if not await wait_decisions(env, ledger, ids, 3, 40000):
        env.scoreboard.error("not every flow sent its three packets")
    ledger.judge()
    if longest_restart_run(ledger) > UNLINK_QUEUE:
        cover.hit("level0_restarts_beyond_unlink_queue")
    return env, ledger, flows


def longest_restart_run(ledger):
    """Most raises on consecutive cycles of flows listed more than 32 cycles ahead in level 0."""
    raises = []
    for tracked in ledger.flows.values():
        if not tracked.decisions:
            continue
        first_ts = tracked.decisions[0][0]
        listed = ceil_div(first_ts * FRAC + MTU * highest_interval(tracked.rates[0][1]), FRAC)
        for time, _, _ in tracked.rates[1:]:
            if len(tracked.decisions) > 1 and tracked.decisions[1][0] <= time:
                break
            if RELIST_AHEAD < listed - time <= LEVEL0_AHEAD:
                raises.append(time)
            break
    longest = run = 0
    last = None
    for time in sorted(raises):
        run = run + 1 if last is not None and time == last + 1 else 1
        longest = max(longest, run)
        last = time
    figure("level0_restarts_in_a_row", longest)
    return longest


async def modify_targets(env, ledger, targets):
    """MODIFY of each target to the rate that one ACK would give, in turn."""
    for flow in targets:
        state = env.model.flow(flow)
        rate = min(state.rate + AI_RATE, RATE_MAX)
        result = await env.regs.modify(flow, mode=Mode.SENDER, cls=state.cls, dest=state.dest,
                                       path=state.path, rate=rate)
        ledger.modified(flow, result.issue_now, rate)


@cocotb.test()
async def test_ack_flood(dut):
    """300 flows of class 0 and 6 of class 7, each listed in level 0 about 900 cycles
    ahead, raised by one ACK per cycle in the order of their first packets."""
    env, ledger, flows = await issue_run(dut, 2101)
    report(env, ledger, flows, "ack_flood")
    await env.drain(limit=20000, quiet_cycles=1000)
    env.finish()


@cocotb.test()
async def test_ack_flood_with_modify(dut):
    """The same flood with MODIFY commands between the ACKs, each raising the rate of
    another listed flow (ten of class 0 and two of class 7) to what one ACK gives."""
    env, ledger, flows = await issue_run(dut, 2102, modify=12)
    report(env, ledger, flows, "ack_modify_flood")
    figure("ack_modify_flood_commands", sum(1 for tracked in ledger.flows.values()
                                            for _, _, kind in tracked.rates if kind == "MODIFY"))
    await env.drain(limit=20000, quiet_cycles=1000)
    env.finish()


@cocotb.test()
async def test_ack_flood_twice(dut):
    """The flood with every ACK covering half a packet, and a second sweep of ACKs
    to the packet's end 100 cycles after the first, so that each flow is raised twice."""
    env, ledger, flows = await issue_run(dut, 2103, second_sweep=True)
    report(env, ledger, flows, "ack_flood_twice")
    await env.drain(limit=20000, quiet_cycles=1000)
    env.finish()


# LONG FLOOD
# Flows of four classes raised by one ACK per cycle in random order. Class 0
# holds most of them, POSTed one per cycle before the ACKs in another
# order, each with an old spacing that puts its second packet 100 to 900
# cycles after its first planned ACK, so that its first raise finds it
# listed in level 0 or still in level 1. Classes 1, 2 and 7 hold 16 flows
# each and a quantum of 15 packets, so that their bound is a few hundred
# cycles. Each of their flows is POSTed in a cycle of the ACK stream, listed
# in level 0 by its first pass, and raised 250 to 450 cycles after the POST,
# 400 to 700 cycles ahead of its listed time.
LONG_CLASSES = {0: SMALL_QUANTUM, 1: LARGE_QUANTUM, 2: LARGE_QUANTUM, 7: LARGE_QUANTUM}
LONG_FEW_FLOWS = 16
LONG_ACK_CYCLES = 3000
LONG_REPEAT = 0.10
LONG_IDLE = 0.03  # cycles without an ACK, the POSTs of the small classes included
LONG_ACK_STEP = MTU // 4
LONG_LEAD = 200  # cycles from the last POST of class 0 to the first ACK
LONG_AHEAD = (250, 350)  # cascaded into level 0 by the raise
LONG_RAISE_AFTER = (250, 450)


def long_plan(env, count):
    """Flows with their classes, the POST order of class 0, the action of each
    cycle of the ACK stream, and the old spacings."""
    rng = env.rng
    ids = rng.sample([flow for flow in range(env.model.build.num_flows) if flow != SCRATCH_FLOW],
                     count)
    few = [1, 2, 7]
    classes = {flow: few[index // LONG_FEW_FLOWS] if index < len(few) * LONG_FEW_FLOWS else 0
               for index, flow in enumerate(ids)}
    bulk = [flow for flow in ids if classes[flow] == 0]
    posts = list(bulk)
    rng.shuffle(posts)
    actions = [None] * LONG_ACK_CYCLES
    spacings = {}
    # The first round of ACKs over class 0, in which every ACK finds its
    # flow listed ahead, takes about this many cycles
    first_round = int(len(bulk) / (1 - LONG_IDLE - LONG_REPEAT))
    for flow in ids:
        if classes[flow] == 0:
            continue
        while True:
            post = rng.randrange(min(first_round, LONG_ACK_CYCLES) - LONG_RAISE_AFTER[1])
            ack = post + rng.randint(*LONG_RAISE_AFTER)
            if actions[post] is None and actions[ack] is None:
                break
        actions[post] = ("post", flow)
        actions[ack] = ("ack", flow)
        spacings[flow] = rng.randint(*OLD_SPACINGS)
    idle = max(0.0, LONG_IDLE - len(few) * LONG_FEW_FLOWS / LONG_ACK_CYCLES)
    queue = []
    rounds = 0
    previous = None
    for slot in range(LONG_ACK_CYCLES):
        if actions[slot] is not None:
            previous = actions[slot][1] if actions[slot][0] == "ack" else previous
            continue
        draw = rng.random()
        if draw < idle:
            actions[slot] = ("idle", None)
            continue
        if previous is not None and draw < idle + LONG_REPEAT:
            actions[slot] = ("ack", previous)
            continue
        if not queue:
            queue = [flow for flow in (bulk if rounds == 0 else ids) if flow != previous]
            rng.shuffle(queue)
            rounds += 1
        previous = queue.pop()
        actions[slot] = ("ack", previous)
    first_slot = {}
    for slot, (kind, flow) in enumerate(actions):
        if kind == "ack":
            first_slot.setdefault(flow, slot)
    for place, flow in enumerate(posts):
        ahead = rng.randint(*LONG_AHEAD)
        slot = first_slot.get(flow, LONG_ACK_CYCLES)
        spacings[flow] = len(posts) + LONG_LEAD + slot - place + ahead
    return [(flow, classes[flow]) for flow in ids], posts, actions, spacings


def ackable(env, ledger, flow):
    return env.model.flow(flow).snd_max - ledger.flows[flow].acked >= LONG_ACK_STEP


@cocotb.test()
async def test_long_flood(dut):
    """2,000 listed flows over four classes (1,000 in the 1,024-flow builds), raised by
    ACKs at one per cycle for 3,000 cycles in random order, 10% of them repeating the
    flow before and 3% of the cycles without one. Every decision of these flows is
    judged against its Service bound and its eligible time."""
    env, host, ledger = await flood_bench(dut, 2104, 400000, LONG_CLASSES)
    count = 2000 if env.model.build.num_flows >= 2048 else 1000
    flows, posts, actions, spacings = long_plan(env, count)
    posted = 2 if count >= 2000 else 3
    await setup_flows(env, ledger, flows, spacings)
    for flow in posts:
        host.post(flow, posted * MTU)
    await ClockCycles(env.dut.clk, len(posts) + LONG_LEAD)

    # One ACK a cycle. A flow that has not sent the bytes of its next step
    # yet is replaced by one that has.
    replaced = 0
    missing = 0
    ids = [flow for flow, _ in flows]
    for kind, flow in actions:
        if kind == "post":
            host.post(flow, posted * MTU)
            flow = None
        if flow is not None and not ackable(env, ledger, flow):
            ready = [other for other in ids if ackable(env, ledger, other)]
            replaced += 1
            flow = env.rng.choice(ready) if ready else None
            missing += not ready
        if flow is not None:
            send_ack(env, ledger, flow, ledger.flows[flow].acked + LONG_ACK_STEP)
        await ClockCycles(env.dut.clk, 1)
    while not env.fb_source.empty():
        await ClockCycles(env.dut.clk, 1)
    if not await wait_decisions(env, ledger, ids, posted, 150000):
        env.scoreboard.error(f"not every flow sent its {posted} packets")
    ledger.judge()

    raises = sum(len(tracked.rates) - 1 for tracked in ledger.flows.values())
    judged = [result for result in ledger.results if result["cause"] == "ACK"]
    # A lost restart leaves its flow at the time listed before, as level 0
    # releases it, while a raised flow kept waiting by its class leaves later
    lost = [result for result in judged
            if result["listed"] <= result["ts"] <= result["listed"] + LATENCY]
    ahead = [result["listed"] - result["raised_at"] for result in judged]
    late = [result for result in ledger.results if result["ts"] > result["due"] + result["bound"]]
    figure("long_flood_raises", raises, f"ACKs {sum(1 for kind, _ in actions if kind == 'ack')}, "
           f"{replaced} replaced, {missing} not sent")
    figure("long_flood_decisions", len(ledger.results), "judged")
    figure("long_flood_raised_packets", len(judged),
           f"listed {min(ahead, default=0)} to {max(ahead, default=0)} cycles past the raise")
    figure("long_flood_at_old_time", len(lost), "raised packets that left within L of the time "
           "listed before")
    figure("long_flood_past_bound", len(late), "0")
    for cls in LONG_CLASSES:
        figure(f"long_flood_class{cls}_at_old_time", sum(1 for result in lost if result["cls"] == cls),
               f"of {sum(1 for result in judged if result['cls'] == cls)} raised packets")
    for cls in LONG_CLASSES:
        waits = [result for result in ledger.results if result["cls"] == cls]
        if waits:
            worst = max(waits, key=lambda result: result["ts"] - result["due"] - result["bound"])
            figure(f"long_flood_class{cls}_worst", worst["ts"] - worst["due"],
                   f"<={worst['bound']} (flow {worst['flow']})")
    await env.drain(limit=40000, quiet_cycles=1000)
    env.finish()
