import copy
import math
import random
import time
from dataclasses import dataclass
from fractions import Fraction

import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bench, calibrate_time, rate_raw
from tb.desc import CmdOp, DecKind, FbType, Mode, Policy, pack_fb, seq_add
from tb.env import figure, stimulus_seed
from tb.model import FB_LATENCY, FRAC, RECIP_REL_ERROR, TX_PIPE_DEPTH

RCC_BUILDS = "layout full narrow"

MTU = 4096
SCRATCH_FLOW = 0x03FF
# The time calibration sends a short packet, which would count as the
# smallest len of its class in the service bound, so it runs in a class that
# the flows of the plan leave empty.
SCRATCH_CLASS = 7
PLAN_SEED = 4104
PLAN_FLOWS = 1024  # flow IDs of the layout and narrow builds
WARM_CYCLES = 3000
RUN_CYCLES = 60000
STALL = 0.03
LOSS = 0.005
ECN = 0.03
# Service bound: a flow made due by an event or a command is due from 16
# cycles after it. A pass stamped 16 + TxPipeDepth cycles after an event has
# read its write (Feedback latency), and one stamped TxPipeDepth after a
# command's completion has read the command's.
DUE_AFTER = 16
READ_AFTER = FB_LATENCY + TX_PIPE_DEPTH
# Pacing figure of the specification
RATE_ERROR = 0.005
RATE_PACKETS = 1000
# The first packets place the chain, and packet 2 may leave late
FIRST_MEASURED = 3


@dataclass
class ClassPlan:
    mode: int
    flows: int
    spacing: tuple  # cycles per MTU packet at SETUP, log-uniform
    modify: tuple = None  # cycles per MTU packet of a MODIFY, log-uniform
    quantum: int = MTU


# Classes 0 and 5 hold few flows with a large quantum, so that their service
# bound stays below a level-0 spacing. The MODIFYs of class 0 swap a level-0
# spacing for a short one and back. Those of class 5 set a level-0 spacing,
# and its ACKs raise the rate again. Class 4 keeps its rates.
CLASSES = {
    0: ClassPlan(Mode.PULL, 4, (300, 950), (40, 150), quantum=4 * MTU),
    1: ClassPlan(Mode.PULL, 56, (150, 20000), (100, 20000)),
    2: ClassPlan(Mode.SENDER, 48, (500, 20000), (500, 20000)),
    3: ClassPlan(Mode.HYBRID, 28, (500, 20000), (500, 20000)),
    4: ClassPlan(Mode.PULL, 24, (100, 20000)),
    5: ClassPlan(Mode.SENDER, 4, (300, 950), (300, 950), quantum=4 * MTU),
}
LEVEL0_CLASSES = (0, 5)
FAST_SPACINGS = (30, 35, 40, 45)  # the first flows of class 4, which send 1,000 packets
LONE_SPACINGS = (20, 25)
# Pass cost: two classes kept due on every turn by flows paced faster than
# they are served, and slow sender flows in the second whose every ACK raises R
PASS_COST_CYCLES = 20000
FILLER_FLOWS = 40
FILLER_SPACING = 20
SLOW_SENDERS = 32
SLOW_SPACING = (1500, 3000)
SATURATED = 0.45  # decisions per cycle of each class while both are kept due
SENDER_CLASSES = {
    2: dict(rate_max=rate_raw(MTU / 500), rate_min=rate_raw(MTU / 20000),
            ai_rate=rate_raw(MTU / 3000), md_shift=2),
    3: dict(rate_max=rate_raw(MTU / 500), rate_min=rate_raw(MTU / 20000),
            ai_rate=rate_raw(MTU / 4000), md_shift=3),
    5: dict(rate_max=rate_raw(MTU / 60), rate_min=rate_raw(MTU / 950),
            ai_rate=rate_raw(MTU / 400), md_shift=2),
}


@dataclass
class FlowPlan:
    flow: int
    cls: int
    mode: int
    policy: int
    path: int
    dest: int
    spacing: float


@dataclass
class RaiseCheck:
    raised: int  # time of the event or CMD_OP write that raised the rate
    due: int
    kind: str
    old_due: int  # next eligible time at the rate before the raise
    read_from: int = None  # pass time from which a pass has read the raise


def ceil_div(a, b):
    return -(-a // b)


def fastest_spacing(plan):
    """Fewest cycles per MTU packet that a flow of the plan can reach."""
    cls = CLASSES[plan.cls]
    spacings = [plan.spacing] + list(cls.modify or ())
    if plan.cls in SENDER_CLASSES:
        spacings.append(MTU * FRAC / SENDER_CLASSES[plan.cls]["rate_max"])
    return min(spacings)


def log_uniform(rng, low, high):
    return math.exp(rng.uniform(math.log(low), math.log(high)))


def flow_plans():
    """The same flows on every build and in both cases."""
    rng = random.Random(stimulus_seed(PLAN_SEED))
    total = sum(plan.flows for plan in CLASSES.values())
    ids = rng.sample([flow for flow in range(PLAN_FLOWS) if flow != SCRATCH_FLOW], total)
    plans = []
    for cls, plan in CLASSES.items():
        for index in range(plan.flows):
            if cls == 4 and index < len(FAST_SPACINGS):
                spacing = FAST_SPACINGS[index]
            else:
                spacing = log_uniform(rng, *plan.spacing)
            policy = Policy.SPRAY if rng.random() < 0.25 else Policy.FIXED
            plans.append(FlowPlan(ids.pop(), cls, plan.mode, policy, rng.randrange(16),
                                  rng.randrange(256), spacing))
    return plans


class RateWatch:
    """Rate changes of every flow, and the checks of the packets that follow them.

    After a raise the next data decision must come within the service bound
    of the eligible time at the new rate, or of 16 cycles after the raise when
    that is later. Every data decision of a pass that has read the rate in
    force must leave no earlier than the eligible time at that rate.
    """

    def __init__(self, env):
        self.env = env
        self.model = model = env.model
        self.changes = {}  # flow -> rate changes
        self.pending = {}  # flow -> RaiseCheck
        self.last = {}  # flow -> (elig_lo, elig_hi, last_len, ts) after its last data decision
        self.read_from = {}  # flow -> pass time from which a pass reads the rate in force
        self.checks = {"MODIFY": 0, "ACK": 0}
        self.worst = {"MODIFY": None, "ACK": None}  # (wait, bound, flow, old entry ahead)
        self.brought_forward = {"MODIFY": 0, "ACK": 0}
        self.eligible_checks = 0
        self.undecided = 0
        self.modifies = 0
        self.restarts_ahead = {"MODIFY": 0, "ACK": 0}
        self.ack_raises = 0
        self.decreases = 0
        command, command_done, new_rate = model.command, model.command_done, model._new_rate

        def noted_command(op, flow, args, now):
            state = model.flow(flow)
            old = state.rate if state.valid else None
            result = command(op, flow, args, now)
            if op == CmdOp.MODIFY and not result[0]:
                self.modifies += 1
                self.read_from[flow] = math.inf
                self._changed(model.flow(flow), old, now, "MODIFY")
            return result

        def noted_done(op, flow, done_now):
            if op == CmdOp.MODIFY:
                self.read_from[flow] = done_now + TX_PIPE_DEPTH
                check = self.pending.get(flow)
                if check is not None and check.read_from is None:
                    check.read_from = done_now + TX_PIPE_DEPTH
            return command_done(op, flow, done_now)

        def noted_rate(state, rate, now):
            old = state.rate
            new_rate(state, rate, now)
            if state.rate != old:
                self.read_from[state.flow] = now + READ_AFTER
                if state.rate > old:
                    self.ack_raises += 1
                else:
                    self.decreases += 1
                self._changed(state, old, now, "ACK", now + READ_AFTER)

        model.command, model.command_done, model._new_rate = noted_command, noted_done, noted_rate
        env.scoreboard.listeners.append(self.on_decision)

    def spacing(self, length, rate, upper):
        exact = Fraction(1 << 48, rate)
        interval = exact * (1 + RECIP_REL_ERROR) if upper else exact * (1 - RECIP_REL_ERROR)
        interval = math.ceil(interval) if upper else math.floor(interval)
        return min(length * interval, 1 << (self.model.build.stamp_w + 22))

    def next_time(self, state, rate, upper=True):
        """The latest (or earliest) next eligible time at a rate, from the last packet."""
        elig = state.elig_hi if upper else state.elig_lo
        if elig is None or not state.last_len:
            return None
        return ceil_div(elig + self.spacing(state.last_len, rate, upper), FRAC)

    def _changed(self, state, old, now, kind, read_from=None):
        flow = state.flow
        self.changes[flow] = self.changes.get(flow, 0) + 1
        sendable = self.model.sendable(state)
        # A restart lists the flow at once, and a pass that finds it not yet
        # eligible makes no decision
        if sendable and (kind == "MODIFY" or state.rate > old):
            earliest = self.next_time(state, state.rate, upper=False)
            if earliest is not None and earliest > now + DUE_AFTER:
                self.restarts_ahead[kind] += 1
        if old is None or state.rate <= old or not sendable:
            self.pending.pop(flow, None)
            return
        due = self.next_time(state, state.rate)
        due = now + DUE_AFTER if due is None else max(due, now + DUE_AFTER)
        old_due = self.next_time(state, old)
        check = self.pending.get(flow)
        if check is not None:
            check.due = min(check.due, due)
            return
        self.pending[flow] = RaiseCheck(now, due, kind, old_due, read_from)

    def on_decision(self, dec, ts, state):
        if dec.kind != DecKind.DATA:
            return
        flow = dec.flow
        model = self.model
        known = state.arith_known or model.flow_mode(state) == Mode.PULL
        last = self.last.get(flow)
        self.last[flow] = (state.elig_lo, state.elig_hi, state.last_len, ts)
        if last is None or last[0] is None:
            self.pending.pop(flow, None)
            return

        # No packet before its eligible time at the rate that its pass read
        elig_lo, _, length, _ = last
        if known and length and ts >= self.read_from.get(flow, 0):
            self.eligible_checks += 1
            earliest = ceil_div(elig_lo + self.spacing(length, state.rate, False), FRAC)
            if ts < earliest:
                self.env.scoreboard.error(
                    f"flow {flow}: sent at {ts} before its eligible time {earliest} at rate "
                    f"{state.rate:#x}")

        check = self.pending.get(flow)
        if check is None:
            return
        if not known:
            self.undecided += 1
            del self.pending[flow]
            return
        if check.read_from is None or ts < check.read_from:
            # This pass may have read the old rate, so the raise moves to the next packet
            due = self.next_time(state, state.rate)
            check.due = max(due, check.raised + DUE_AFTER) if due is not None else check.due
            return
        del self.pending[flow]
        before = copy.copy(state)
        before.elig_lo, before.elig_hi, before.last_len, before.last_ts = last
        bound = self.env.scoreboard.service_bound(before, check.due, ts)
        if bound is None:
            return
        wait = ts - check.due
        kind = check.kind
        ahead = None if check.old_due is None else check.old_due - check.due
        self.checks[kind] += 1
        if ahead is not None and ahead > bound:
            self.brought_forward[kind] += 1
        worst = self.worst[kind]
        if worst is None or wait / bound > worst[0] / worst[1]:
            self.worst[kind] = (wait, bound, flow, ahead)
        if wait > bound:
            self.env.scoreboard.error(
                f"flow {flow} of class {state.cls}: rate raised by {kind} at {check.raised}, "
                f"due from {check.due}, decided at {ts}, {wait} cycles, service bound {bound} "
                f"(the old rate gave {check.old_due})")


async def churn_bench(dut, seed, churn):
    """The flows of the plan set up and posted, with the class registers of the case."""
    wall = time.time()
    feedback = dict(loss=LOSS, ecn=ECN) if churn else {}
    env, datapath, rx, host = await bench(dut, seed=seed, budget=4 * RUN_CYCLES + 200000,
                                          tx_stall=STALL, receiver=False, **feedback)
    largest = 1 << (env.model.build.stamp_w - 2)
    for cls, plan in CLASSES.items():
        sender = dict(SENDER_CLASSES.get(cls, {}))
        if not churn and sender:
            sender["ai_rate"] = 0
        await env.regs.set_class(cls, quantum=plan.quantum, bdp=1 << 30, rto_max=largest,
                                 rto_min=largest, **sender)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=SCRATCH_CLASS)
    env.model.exact_event_time = True
    watch = RateWatch(env)

    plans = flow_plans()
    for plan in plans:
        await env.regs.setup(plan.flow, mode=plan.mode, cls=plan.cls, policy=plan.policy,
                             path=plan.path, dest=plan.dest, rate=rate_raw(MTU / plan.spacing))
        env.model.flow(plan.flow).record = []
    for plan in plans:
        packets = int((WARM_CYCLES + RUN_CYCLES) / fastest_spacing(plan)) + 64
        host.post(plan.flow, packets * MTU)
    await ClockCycles(dut.clk, WARM_CYCLES)
    return env, datapath, host, watch, plans, wall


async def churn_rates(env, datapath, plans, until):
    """MODIFYs at random times, each of one flow's rate alone.

    The ACKs of a sender or hybrid flow are held around its MODIFY, so that
    no ACK meets the command and the model keeps R exact.
    """
    rng = env.rng
    clk = env.dut.clk
    level0 = [plan for plan in plans if plan.cls in LEVEL0_CLASSES]
    others = [plan for plan in plans
              if CLASSES[plan.cls].modify and plan.cls not in LEVEL0_CLASSES]
    while env.now() < until:
        await ClockCycles(clk, rng.randint(150, 600))
        plan = rng.choice(level0) if rng.random() < 0.35 else rng.choice(others)
        state = env.model.flow(plan.flow)
        if plan.cls == 0 and state.rate < rate_raw(MTU / 200):
            spacing = log_uniform(rng, *CLASSES[0].modify)
        elif plan.cls in LEVEL0_CLASSES:
            spacing = rng.uniform(*CLASSES[plan.cls].spacing)
        else:
            spacing = log_uniform(rng, *CLASSES[plan.cls].modify)
        held = plan.mode != Mode.PULL
        if held:
            datapath.hold(plan.flow)
            datapath.lost.pop(plan.flow, None)
            quiet = max(datapath.last_ack_time.get((plan.flow, state.gen), 0),
                        env.cycle + max(datapath.delay)) + READ_AFTER
            await ClockCycles(clk, max(1, quiet - env.cycle))
        await env.regs.modify(plan.flow, mode=plan.mode, cls=plan.cls, policy=plan.policy,
                              path=plan.path, dest=plan.dest, rate=rate_raw(MTU / spacing))
        if held:
            await ClockCycles(clk, READ_AFTER)
            datapath.release(plan.flow)


def class_figures(env, plans, start, end, name):
    """Bytes per cycle and decisions of each class over the run."""
    for cls in CLASSES:
        records = [record for plan in plans if plan.cls == cls
                   for record in env.model.flow(plan.flow).record if start <= record[0] < end]
        programmed = sum(env.model.flow(plan.flow).rate for plan in plans if plan.cls == cls)
        figure(f"{name}_class{cls}_bytes_per_cycle",
               f"{sum(length for _, length, _ in records) / (end - start):.3f}",
               f"rates now {programmed / FRAC:.3f}")
        figure(f"{name}_class{cls}_decisions", len(records))


def rate_figures(env, watch, plans, name):
    """Rate over 1,000 packets of every flow whose rate never changed."""
    worst = 0.0
    measured = 0
    short = []
    for plan in plans:
        state = env.model.flow(plan.flow)
        if watch.changes.get(plan.flow):
            continue
        record = state.record
        window = record[FIRST_MEASURED:FIRST_MEASURED + RATE_PACKETS + 1]
        if len(window) < 100:
            continue
        span = window[-1][0] - window[0][0]
        seen = sum(length for _, length, _ in window[:-1]) / span
        error = abs(seen - state.rate / FRAC) / (state.rate / FRAC)
        if len(window) <= RATE_PACKETS:
            short.append(error)
            continue
        measured += 1
        worst = max(worst, error)
        if error > RATE_ERROR:
            env.scoreboard.error(f"flow {plan.flow}: {seen:.4f} bytes per cycle over "
                                 f"{RATE_PACKETS} packets, programmed {state.rate / FRAC:.4f}")
    figure(f"{name}_flows_rate_checked", measured, f">={len(FAST_SPACINGS)}")
    figure(f"{name}_worst_rate_error", f"{worst:.5f}", f"{RATE_ERROR}")
    figure(f"{name}_worst_rate_error_under_1000_packets", f"{max(short, default=0):.5f}",
           f"{len(short)} flows, not checked")
    if measured < len(FAST_SPACINGS):
        env.scoreboard.error(f"only {measured} flows sent {RATE_PACKETS} packets at an "
                             f"unchanged rate")


def pass_figures(env, watch, name):
    scoreboard = env.scoreboard
    figure(f"{name}_data_decisions", scoreboard.data_decisions)
    figure(f"{name}_rts_decisions", scoreboard.rts_decisions)
    figure(f"{name}_modifies", watch.modifies)
    for kind, count in watch.restarts_ahead.items():
        figure(f"{name}_restarts_not_yet_eligible_{kind}", count,
               "passes without a decision if each restarts its flow")
    figure(f"{name}_ack_raises", watch.ack_raises)
    figure(f"{name}_rate_decreases", watch.decreases)
    figure(f"{name}_events_that_can_cost_a_silent_pass", len(env.model.silent_pass_times))


@cocotb.test()
async def test_rate_churn(dut):
    """Pull, sender and hybrid flows with MODIFYs that raise and lower their rates, ACKs
    with and without marks, NACKs and backpressure: the next packet after every raise
    within the service bound, and none before its eligible time."""
    env, datapath, host, watch, plans, wall = await churn_bench(dut, seed=4101, churn=True)
    start = env.now()
    await churn_rates(env, datapath, plans, start + RUN_CYCLES)
    end = env.now()

    for kind in ("MODIFY", "ACK"):
        worst = watch.worst[kind]
        figure(f"churn_raise_checks_{kind}", watch.checks[kind])
        figure(f"churn_raises_brought_forward_{kind}", watch.brought_forward[kind],
               "old entry more than the service bound behind")
        if worst is not None:
            figure(f"churn_worst_raise_wait_{kind}", f"{worst[0]} of {worst[1]}",
                   f"flow {worst[2]}, old entry {worst[3]} ahead")
        if watch.brought_forward[kind] == 0:
            env.scoreboard.error(f"no raise by {kind} came more than a service bound before "
                                 f"the old rate's time")
    figure("churn_eligible_checks", watch.eligible_checks)
    figure("churn_raise_checks_undecided", watch.undecided)
    figure("churn_early_decisions", env.scoreboard.early, "0")
    pass_figures(env, watch, "churn")
    rate_figures(env, watch, plans, "churn")
    class_figures(env, plans, start, end, "churn")
    figure("churn_wall_seconds", f"{time.time() - wall:.0f}")
    env.finish()


@cocotb.test()
async def test_steady_rates(dut):
    """The same flows at their SETUP rates with no change: every flow's rate and the
    throughput of each class, to set beside the churn case."""
    env, datapath, host, watch, plans, wall = await churn_bench(dut, seed=4102, churn=False)
    start = env.now()
    await ClockCycles(dut.clk, RUN_CYCLES)
    end = env.now()
    if watch.changes:
        env.scoreboard.error(f"rates changed on flows {sorted(watch.changes)[:8]}")
    figure("steady_early_decisions", env.scoreboard.early, "0")
    figure("steady_eligible_checks", watch.eligible_checks)
    pass_figures(env, watch, "steady")
    rate_figures(env, watch, plans, "steady")
    class_figures(env, plans, start, end, "steady")
    figure("steady_wall_seconds", f"{time.time() - wall:.0f}")
    env.finish()


@cocotb.test()
async def test_lone_fast_flows(dut):
    """Two pull flows alone, at one 4,096-byte packet per 20 and per 25 cycles (below the
    line rate), each within 0.5% of its rate over 1,000 packets."""
    env, datapath, rx, host = await bench(dut, seed=4103, budget=120000, tx_stall=0.0,
                                          receiver=False)
    packets = FIRST_MEASURED + RATE_PACKETS + 1
    flows = {0x0101 + index: spacing for index, spacing in enumerate(LONE_SPACINGS)}
    for cls, (flow, spacing) in enumerate(flows.items()):
        await env.regs.set_class(cls, bdp=1 << 30)
        await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=cls, path=cls,
                             rate=rate_raw(MTU / spacing))
        env.model.flow(flow).record = []
    for flow in flows:
        host.post(flow, packets * MTU)
    limit = env.cycle + packets * max(LONE_SPACINGS) * 2
    while env.cycle < limit and any(len(env.model.flow(flow).record) < packets
                                    for flow in flows):
        await ClockCycles(dut.clk, 500)
    for flow, spacing in flows.items():
        record = env.model.flow(flow).record[FIRST_MEASURED:packets]
        if len(record) < packets - FIRST_MEASURED:
            env.scoreboard.error(f"flow {flow}: {len(record)} packets measured")
            continue
        span = record[-1][0] - record[0][0]
        figure(f"lone_cycles_per_packet_{spacing}", f"{span / RATE_PACKETS:.2f}", f"{spacing}")
        error = abs(span / RATE_PACKETS - spacing) / (span / RATE_PACKETS)
        if error > RATE_ERROR:
            env.scoreboard.error(f"flow {flow}: one packet per {span / RATE_PACKETS:.2f} cycles "
                                 f"over {RATE_PACKETS} packets, programmed one per {spacing}")
    env.finish()


class SenderAcks:
    """ACKs of a set of flows alone, in order, each a random delay after its decision."""

    def __init__(self, env, flows, delay=(60, 160)):
        self.env = env
        self.flows = set(flows)
        self.delay = delay
        self.last = {}
        env.scoreboard.listeners.append(self.on_decision)

    def on_decision(self, dec, ts, state):
        if dec.kind != DecKind.DATA or dec.flow not in self.flows:
            return
        env = self.env
        when = max(env.cycle + env.rng.randint(*self.delay), self.last.get(dec.flow, 0))
        self.last[dec.flow] = when
        word = pack_fb(FbType.ACK, dec.flow, gen=dec.gen, offset=seq_add(dec.seq, dec.len),
                       ts_echo=dec.ts, dest=dec.dest, path=dec.path)
        env.at(when, lambda: env.send_fb(word))


@cocotb.test()
async def test_raise_pass_cost(dut):
    """Passes without a decision that raises by ACK cost a class, from the decisions of two
    classes that the arbiter serves in turn, first with AI_RATE 0 and then with AI_RATE 1
    (every ACK raises R by one unit)."""
    env, datapath, rx, host = await bench(dut, seed=4105, budget=3 * PASS_COST_CYCLES + 100000,
                                          tx_stall=0.0, receiver=False, ack=False)
    for cls in (0, 1):
        await env.regs.set_class(cls, bdp=1 << 30, ai_rate=0)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=SCRATCH_CLASS)
    env.model.exact_event_time = True
    watch = RateWatch(env)
    rng = env.rng
    fillers = {cls: [0x0100 * (cls + 1) + index for index in range(FILLER_FLOWS)]
               for cls in (0, 1)}
    senders = [0x0300 + index for index in range(SLOW_SENDERS)]
    SenderAcks(env, senders)
    flows = []
    for cls, group in fillers.items():
        for flow in group:
            await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=flow % 256,
                                 path=flow % 16, rate=rate_raw(MTU / FILLER_SPACING))
            flows.append(flow)
    for flow in senders:
        await env.regs.setup(flow, mode=Mode.SENDER, cls=1, dest=flow % 256, path=flow % 16,
                             rate=rate_raw(MTU / rng.uniform(*SLOW_SPACING)))
        flows.append(flow)
    for flow in flows:
        env.model.flow(flow).record = []
        host.post(flow, (3 * PASS_COST_CYCLES // FILLER_SPACING + 64) * MTU)
    await ClockCycles(dut.clk, WARM_CYCLES)

    def class_decisions(start, end):
        counts = [0, 0]
        for flow in flows:
            state = env.model.flow(flow)
            counts[state.cls] += sum(1 for ts, _, _ in state.record if start <= ts < end)
        return counts

    for phase, ai_rate in (("steady", 0), ("raising", 1)):
        await env.regs.set_class(1, ai_rate=ai_rate)
        await ClockCycles(dut.clk, READ_AFTER)
        raises, ahead = watch.ack_raises, watch.restarts_ahead["ACK"]
        start = env.now()
        await ClockCycles(dut.clk, PASS_COST_CYCLES)
        end = env.now()
        counts = class_decisions(start, end)
        figure(f"pass_cost_{phase}_class0_decisions", counts[0])
        figure(f"pass_cost_{phase}_class1_decisions", counts[1])
        figure(f"pass_cost_{phase}_class1_passes_without_decision", counts[0] - counts[1],
               "class 0 decisions less class 1 decisions")
        figure(f"pass_cost_{phase}_ack_raises", watch.ack_raises - raises,
               f"{watch.restarts_ahead['ACK'] - ahead} before the flow's eligible time")
        for cls, count in enumerate(counts):
            if count < SATURATED * (end - start):
                env.scoreboard.error(f"{phase}: class {cls} made {count} decisions in "
                                     f"{end - start} cycles, so it was not kept due")
    env.finish()
