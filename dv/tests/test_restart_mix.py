from bisect import bisect_left
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles

from tb import cover
from tb.bench import bench, calibrate_time, rate_raw
from tb.desc import CmdOp, DecKind, FbType, Mode, Policy, bank_of
from tb.env import figure
from tb.flow_setup import setup_flows
from tb.scoreboard import (LEVEL0_TAKE, PACER_PASSES_OPEN, PACER_QUEUE_MAX, WAKE_AFTER,
                           count_between)

from test_rate_raise import AI_RATE, LEVEL1_SPAN, MTU, Feedback, class_setup, send_feedback

RCC_BUILDS = "layout full narrow"

SCRATCH_FLOW = 0x03FF
CROWD_CLASS = 0
PROBE_FIRST = 0x300
# The crowd's flows lie in context banks 0 to 11 and the probes' in 12 to 15,
# so that no crowd event holds the bank of a probe (H of the service bound)
CROWD_BANKS = 12
# Few flows and a large quantum per probe class keep its service bound tight
PROBE_QUANTUM = 15 * MTU
# Level-1 slots of 512 cycles, slot k+1 cascaded from 64 cycles into slot k
LEVEL1_SLOT = 512
CASCADE_START = 64
# Raise transfers this close to a cascade start meet the walk of the flow's slot
CASCADE_NEAR = (-12, 8)
# Aim of the raises timed at cascades, a little wider than CASCADE_NEAR
CASCADE_AIM = (-14, 10)
# A MODIFY or ACK raise takes R to about 45 bytes per cycle, one packet per 90 cycles
RAISED_RATE = rate_raw(MTU / 90)
# Cuts follow their raise after this many cycles
CUT_AFTER = (60, 150)
# A decision this close to the time listed before the raise kept that time
OLD_TIME_NEAR = 16
# A round waits this long after its last raise for the second packets
ROUND_TAIL = 4000
CROWD_PACKETS = 2
CROWD_RUN = (100, 300)
CROWD_GAP = (2, 20)
PROBE_PACKETS = 3
LEVELS = ("level0", "level1", "overflow")


def level_of(spacing):
    if spacing <= LEVEL0_TAKE:
        return "level0"
    return "level1" if spacing <= LEVEL1_SPAN else "overflow"


def cascade_start(listed):
    """Design time at which the level-1 slot holding a listed time starts its cascade."""
    return (listed // LEVEL1_SLOT - 1) * LEVEL1_SLOT + CASCADE_START


@dataclass
class Raise:
    flow: int
    kind: str
    time: int
    level: str
    listed: int  # the time the flow was listed at when the raise came
    last: int  # ts of the flow's decision before the raise
    probe: bool


@dataclass
class Probe:
    flow: int
    cls: int
    mode: int
    spacing: int
    raiser: str  # "ack", "modify" or "cut"
    at_cascade: bool = False
    raises: int = 1
    cut: str = None  # a cut after the raise: "ecn", "nack" or "cnp"


@dataclass
class Tally:
    raises: int = 0
    judged: int = 0
    lost: int = 0
    worst: int = None
    worst_held: int = None  # with every pacer hold that the ports allow
    at_old_time: int = 0
    near_cascade: int = 0
    offsets: list = field(default_factory=list)


class RaiseJudge:
    """Follows every raise of R to the flow's next data decision and takes the
    scoreboard's judgement of that decision: due from T0, within the service bound."""

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.rates = {}
        self.probes = set()
        self.pending = {}
        self.due = {}  # T0 as the flow's last event left it
        self.verdict = {}
        self.tally = {level: Tally() for level in LEVELS + ("crowd",)}
        self.cut_checks = 0
        self.beats = []
        env.fb_listeners.append(self._feedback)
        env.scoreboard.listeners.append(self._decision)
        # A MODIFY's raise is noted as the model applies it, before any pass can
        # follow it, and the scoreboard's own wrapper, if any, stays in the chain
        command = self.model.command

        def noted_command(op, flow, args, now):
            result = command(op, flow, args, now)
            if op == CmdOp.MODIFY and flow in self.rates:
                self.noted(flow, "modify", now)
            return result

        self.model.command = noted_command
        scoreboard = env.scoreboard
        check = scoreboard._check_service

        def judged(state, ts):
            if state.flow in self.pending:
                self.verdict[state.flow] = self._judge(state, ts)
            check(state, ts)

        scoreboard._check_service = judged

    def follow(self, flow, probe):
        self.rates[flow] = self.model.flow(flow).rate
        if probe:
            self.probes.add(flow)

    def _feedback(self, desc, reason, cycle):
        self.beats.append(self.model.time.now(cycle))
        if desc.flow in self.rates and desc.kind in (FbType.ACK, FbType.NACK, FbType.CNP):
            self.noted(desc.flow, "ack", self.model.time.now(cycle))

    def noted(self, flow, kind, now):
        state = self.model.flow(flow)
        # A raise on a flow with nothing left to send lists nothing
        if state.rate > self.rates.get(flow, state.rate) and state.last_ts is not None and \
                self.model.sendable(state):
            listed = state.listed_hi
            level = level_of(listed - state.last_ts)
            self.pending.setdefault(flow, []).append(
                Raise(flow, kind, now, level, listed, state.last_ts, flow in self.probes))
            tally = self.tally[level if flow in self.probes else "crowd"]
            tally.raises += 1
            if level == "level1":
                offset = now - cascade_start(listed)
                tally.offsets.append(offset)
                if CASCADE_NEAR[0] <= offset <= CASCADE_NEAR[1]:
                    tally.near_cascade += 1
                    cover.hit("raise_at_level1_cascade_start")
        elif flow in self.probes and state.rate < self.rates.get(flow, state.rate):
            self.cut_checks += 1
        self.rates[flow] = state.rate
        # The scoreboard moves T0 on once it has reported a flow waiting too long
        if flow in self.pending:
            self.due[flow] = self.env.scoreboard._due_from(state)

    def _judge(self, state, ts):
        """Wait and service bound of this decision, or why the scoreboard cannot judge it."""
        scoreboard = self.env.scoreboard
        start = self.due.get(state.flow)
        if start is None:
            return "no T0"
        if state.settle_time is not None:
            return "a MODIFY still settling"
        if not state.arith_known and self.model.flow_mode(state) != Mode.PULL:
            return "R undecided"
        bound = scoreboard.service_bound(state, start, ts)
        if bound is None:
            return "no bound"
        return start, ts - start, bound

    def _decision(self, dec, ts, state):
        raises = self.pending.pop(dec.flow, None)
        self.due.pop(dec.flow, None)
        if raises is None:
            return
        verdict = self.verdict.pop(dec.flow, "not judged")
        if dec.kind != DecKind.DATA:
            self.env.scoreboard.error(f"flow {dec.flow}: RTS after a raise of R")
            return
        if isinstance(verdict, str):
            self.env.scoreboard.error(f"flow {dec.flow}: decision at {ts} after a raise at "
                                      f"{raises[0].time} not judged ({verdict})")
            return
        start, wait, bound = verdict
        held = self.pacer_holds(start, ts)
        if wait > bound:
            for item in raises:
                offset = item.time - cascade_start(item.listed)
                self.env.log.info(
                    "flow %d (class %d, mode %d): raised by %s at %d in %s, listed by its "
                    "decision at %d for %d (cascade of that slot from %d, %+d), due from %d, "
                    "decided at %d, bound %d, %d feedback beats in the wait, at most %d cycles "
                    "of pacer holds", dec.flow, state.cls, self.model.flow_mode(state),
                    item.kind, item.time, item.level, item.last, item.listed,
                    cascade_start(item.listed), offset, start, ts, bound,
                    len(self.beats) - bisect_left(self.beats, start), held)
        lateness = wait - bound
        for item in raises:
            tally = self.tally[item.level if item.probe else "crowd"]
            tally.judged += 1
            if tally.worst is None or lateness > tally.worst:
                tally.worst = lateness
            if tally.worst_held is None or lateness - held > tally.worst_held:
                tally.worst_held = lateness - held
            if lateness > 0 and abs(ts - item.listed) <= OLD_TIME_NEAR:
                tally.at_old_time += 1

    def pacer_holds(self, start, end):
        """Most cycles in which the pacer can hold pops from start to end.

        The service bound is judged with H = 0, which the ports cannot confirm.
        As the scoreboard does for a flooded bank, the holds are bounded by the
        pacer's 42 queued ops, its 20 open passes and one op for every wake
        and every done in the wait, here the feedback beats and data
        decisions.
        """
        wakes = count_between(self.beats, start - WAKE_AFTER - 1, end + 1)
        dones = count_between(self.model.decision_times, start, end)
        return PACER_QUEUE_MAX + PACER_PASSES_OPEN + wakes + dones

    def close_round(self):
        """A raise whose flow made no decision by the end of its round is lost."""
        now = self.env.now()
        for flow, raises in self.pending.items():
            state = self.model.flow(flow)
            first = raises[0]
            for item in raises:
                self.tally[item.level if item.probe else "crowd"].lost += 1
            self.env.scoreboard.error(
                f"flow {flow} of class {state.cls}: raised by {first.kind} at {first.time} in "
                f"{first.level} (listed for {first.listed}), no decision by {now} (mode "
                f"{self.model.flow_mode(state)}, sendable {self.model.sendable(state)}, R known "
                f"{state.arith_known}, due from {self.env.scoreboard._due_from(state)})")
        self.pending.clear()
        self.due.clear()
        self.verdict.clear()

    def report(self, name):
        for level, tally in self.tally.items():
            figure(f"{name}_{level}_raises", tally.raises,
                   f"judged {tally.judged}, {tally.at_old_time} late at the time listed before "
                   f"the raise, lost {tally.lost}")
            if tally.worst is not None:
                figure(f"{name}_{level}_worst_lateness", tally.worst,
                       "<=0 (ts - T0 - service bound)")
                figure(f"{name}_{level}_worst_lateness_with_holds", tally.worst_held,
                       "with H at the pacer holds that the ports allow")
            if tally.offsets:
                span = f"{min(tally.offsets)}..{max(tally.offsets)}"
                figure(f"{name}_{level}_cascade_offsets", span,
                       f"{tally.near_cascade} within {CASCADE_NEAR[0]}..{CASCADE_NEAR[1]} of a "
                       f"cascade start")
        figure(f"{name}_cuts", self.cut_checks)


@dataclass
class Mix:
    seed: int
    rounds: int
    crowd: int  # sender flows of the crowd class, raised in one burst per round
    probe_classes: tuple
    probes_per_class: int
    cascade_share: float  # level-1 probes raised at their slot's cascade
    level_weights: tuple = (4, 4, 2)  # level 0, level 1, overflow


class Round:
    def __init__(self, env, host, judge, mix):
        self.env = env
        self.host = host
        self.judge = judge
        self.mix = mix
        self.rng = env.rng
        self.crowd = [flow for flow in range(4 * mix.crowd) if bank_of(flow) < CROWD_BANKS]
        self.crowd = self.crowd[:mix.crowd]
        self.probes = []
        self.first = {}
        self.commands = []
        self.last_event = 0
        env.scoreboard.listeners.append(self._first)

    def _first(self, dec, ts, state):
        if dec.kind == DecKind.DATA and dec.flow not in self.first:
            self.first[dec.flow] = ts

    def plan_probes(self):
        rng = self.rng
        flows = iter([flow for flow in range(PROBE_FIRST, SCRATCH_FLOW)
                      if bank_of(flow) >= CROWD_BANKS])
        for cls in self.mix.probe_classes:
            for _ in range(self.mix.probes_per_class):
                flow = next(flows)
                mode = rng.choice((Mode.SENDER, Mode.HYBRID, Mode.PULL))
                level = rng.choices(LEVELS, weights=self.mix.level_weights)[0]
                at_cascade = level == "level1" and rng.random() < self.mix.cascade_share
                if level == "level0":
                    spacing = rng.randint(600, 950)
                elif at_cascade:
                    spacing = rng.randint(1300, 3000)
                elif level == "level1":
                    spacing = rng.randint(5000, 500000)
                else:
                    spacing = rng.randint(LEVEL1_SPAN + 50000, 2 * LEVEL1_SPAN)
                probe = Probe(flow, cls, mode, spacing, "modify", at_cascade)
                if mode != Mode.PULL:
                    pick = rng.random()
                    if pick < 0.15 and level == "level0":
                        probe.raiser = "cut"
                        probe.cut = rng.choice(("ecn", "nack", "cnp"))
                    elif pick < 0.85:
                        probe.raiser = "ack"
                        probe.raises = rng.choice((1, 1, 2))
                        if rng.random() < 0.3:
                            probe.cut = rng.choice(("ecn", "nack", "cnp"))
                self.probes.append(probe)

    async def setup(self):
        env = self.env
        rng = self.rng
        # Crowd rates in eight steps of one packet per 850 to 930 cycles
        groups = {}
        for flow in self.crowd:
            groups.setdefault(rng.randrange(8), []).append(flow)
        for step, flows in groups.items():
            await setup_flows(env, {CROWD_CLASS: flows}, rate_raw(MTU / (850 + 10 * step)),
                              mode=Mode.SENDER)
        for probe in self.probes:
            await setup_flows(env, {probe.cls: [probe.flow]}, rate_raw(MTU / probe.spacing),
                              mode=probe.mode)
        for flow in self.crowd:
            self.judge.follow(flow, False)
        for probe in self.probes:
            self.judge.follow(probe.flow, True)
            env.model.flow(probe.flow).record = []

    async def wait_first(self, flows, limit):
        start = self.env.cycle
        while any(flow not in self.first for flow in flows):
            if self.env.cycle - start > limit:
                missing = [flow for flow in flows if flow not in self.first][:8]
                self.env.scoreboard.error(f"no first packet of flows {missing} in {limit} cycles")
                return False
            await ClockCycles(self.env.dut.clk, 4)
        return True

    def at_time(self, time, action):
        """Run an action in the cycle of a design time."""
        env = self.env
        env.at(env.cycle + max(1, time - env.now()), action)
        self.last_event = max(self.last_event, time)

    def feedback(self, time, flow, build):
        """One feedback beat, its word built from the flow as it stands when it is sent."""
        state = self.env.model.flow(flow)
        self.at_time(time, lambda: send_feedback(self.env, state, build(state)))

    def crowd_burst(self, start):
        """ACKs of the crowd in the order of their first packets, one per cycle in runs
        of 100 to 300 with gaps of 2 to 20 cycles between them."""
        time = start
        run = self.rng.randint(*CROWD_RUN)
        for flow in sorted(self.crowd, key=lambda flow: self.first[flow]):
            self.feedback(time, flow, lambda state: Feedback(offset=MTU))
            time += 1
            run -= 1
            if run == 0:
                time += self.rng.randint(*CROWD_GAP)
                run = self.rng.randint(*CROWD_RUN)
        return time

    def schedule_probe(self, probe, burst):
        rng = self.rng
        first = self.first[probe.flow]
        listed = first + probe.spacing
        if probe.at_cascade:
            aim = cascade_start(listed) + rng.randint(*CASCADE_AIM)
            aim = max(aim, first + 50)
        else:
            # Late in the burst, when the restarts before have had time to queue
            latest = min(burst[1], listed - 350)
            low = max((burst[0] + 2 * burst[1]) // 3, first + 50)
            aim = rng.randint(low, latest) if latest > low else first + rng.randint(
                50, max(51, probe.spacing // 3))
        if probe.raiser == "modify":
            self.commands.append((aim, probe))
            self.last_event = max(self.last_event, aim)
            return
        if probe.raiser == "cut":
            self.feedback(aim, probe.flow, lambda state: self.cut_event(state, probe.cut))
            return
        # A marked ACK needs bytes left to acknowledge
        last = MTU // 2 if probe.cut == "ecn" else MTU
        if probe.raises == 2:
            self.feedback(aim, probe.flow, lambda state: Feedback(offset=last // 2))
            aim += rng.randint(20, 200)
        self.feedback(aim, probe.flow, lambda state: Feedback(offset=last))
        if probe.cut:
            self.feedback(aim + rng.randint(*CUT_AFTER), probe.flow,
                          lambda state: self.cut_event(state, probe.cut))

    @staticmethod
    def cut_event(state, kind):
        """A marked ACK, a NACK of everything sent or a CNP; none of them rewinds."""
        if kind == "nack":
            return Feedback(kind=FbType.NACK, offset=state.snd_max)
        if kind == "cnp":
            return Feedback(kind=FbType.CNP)
        return Feedback(offset=state.snd_max, ecn=1)

    async def run_commands(self):
        """MODIFY raises in time order, one command at a time on the register port."""
        env = self.env
        for aim, probe in sorted(self.commands, key=lambda item: item[0]):
            while env.now() < aim:
                await ClockCycles(env.dut.clk, 1)
            await env.regs.modify(probe.flow, mode=probe.mode, cls=probe.cls,
                                  policy=Policy.FIXED, path=probe.cls, dest=probe.cls,
                                  rate=RAISED_RATE)

    async def run(self):
        env = self.env
        for flow in self.crowd:
            self.host.post(flow, CROWD_PACKETS * MTU)
        await self.wait_first(self.crowd, 4 * len(self.crowd) + 2000)
        for probe in self.probes:
            self.host.post(probe.flow, PROBE_PACKETS * MTU)
        await self.wait_first([probe.flow for probe in self.probes], 2000)
        start = env.now() + 20
        end = self.crowd_burst(start)
        for probe in self.probes:
            if probe.flow in self.first:
                self.schedule_probe(probe, (start, end))
        await self.run_commands()

        # Second packets, each within its bound of the last raise or at the eligible time
        deadline = max(env.now(), self.last_event) + ROUND_TAIL
        probe_flows = [probe.flow for probe in self.probes]
        while env.now() < deadline and (
                self.judge.pending or
                any(len(env.model.flow(flow).record) < 2 for flow in probe_flows)):
            await ClockCycles(env.dut.clk, 16)
        self.judge.close_round()
        for flow in probe_flows:
            state = env.model.flow(flow)
            if len(state.record) < 2:
                env.scoreboard.error(f"flow {flow}: no second packet by {env.now()}")
            await env.regs.check_flow(flow)
            await env.regs.teardown(flow)
        if not await env.drain(limit=20000, quiet_cycles=600):
            env.scoreboard.error("the round's traffic did not drain")
        for flow in self.crowd:
            await env.regs.teardown(flow)
        env.scoreboard.listeners.remove(self._first)


async def mix_run(dut, mix, name):
    rounds_cycles = mix.rounds * (40 * mix.crowd + 20000)
    env, datapath, _, host = await bench(dut, seed=mix.seed, budget=rounds_cycles + 40000,
                                         tx_stall=0.03, receiver=False, ack=False)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=7)
    env.model.exact_event_time = True
    await class_setup(env, CROWD_CLASS, ai_rate=AI_RATE)
    for cls in mix.probe_classes:
        await class_setup(env, cls, quantum=PROBE_QUANTUM, ai_rate=AI_RATE)
    judge = RaiseJudge(env)
    for _ in range(mix.rounds):
        round_ = Round(env, host, judge, mix)
        round_.plan_probes()
        await round_.setup()
        await round_.run()
    judge.report(name)
    figure(f"{name}_early_decisions", env.scoreboard.early, "0")
    env.finish()


@cocotb.test()
async def test_raise_mix_under_load(dut):
    """Probe flows of three modes in four classes, listed in level 0, level 1 and the
    overflow list, raised by ACKs and MODIFYs while a crowd of 300 level-0 flows takes
    raising ACKs at one per cycle in long runs, with cuts among them and m_axis_tx
    stalled on 3% of cycles. Every raise reaches its flow's next packet within the
    service bound."""
    await mix_run(dut, Mix(seed=4401, rounds=5, crowd=300, probe_classes=(1, 2, 3, 4),
                           probes_per_class=6, cascade_share=0.3), "restart_mix_load")


@cocotb.test()
async def test_raise_mix_at_cascades(dut):
    """Level-1 probe flows in two classes, most raised by an ACK or MODIFY that comes
    from 14 cycles before to 10 cycles after the cascade of their slot starts, beside
    a smaller crowd and level-0 and overflow probes."""
    await mix_run(dut, Mix(seed=4402, rounds=6, crowd=48, probe_classes=(1, 2),
                           probes_per_class=10, cascade_share=0.85,
                           level_weights=(1, 8, 1)), "restart_mix_cascade")
