from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import adopt_intervals, bench, calibrate_time, rate_raw
from tb.desc import DecKind, FbType, Mode, pack_fb
from tb.env import figure
from tb.model import FRAC
from tb.scoreboard import LEVEL0_TAKE, LEVEL1_LATENESS, SINGLE_CLASS_LATENCY

RCC_BUILDS = "layout full narrow"

MTU = 4096
SCRATCH_FLOW = 0x03FF
# A flow made due by an event is due from 16 cycles after its transfer (Service bound)
EVENT_LEAD = 16
# Echo of every ACK here, below TARGET_DELAY
RTT_SAMPLE = 50
# AI_RATE of the raise cases, about 41 bytes per cycle per ACK
AI_RATE = 0x28F5C28F
LEVEL1_SPAN = 1 << 20
# A second packet that has not come this long after its latest allowed time is missing
MISSING_AFTER = 2000
LATE_WAIT_MAX = 20000


@dataclass
class Feedback:
    kind: int = FbType.ACK
    offset: int = MTU
    ecn: int = 0
    cnp: int = 0


@dataclass
class Case:
    flow: int
    cls: int
    spacing: int  # cycles per packet at SETUP
    after: tuple  # cycles from the first packet to each feedback event
    events: tuple = (Feedback(),)
    mode: int = Mode.SENDER


def spacing_of(env, length, interval):
    """Whole cycles of S, which is clamped to a quarter of the stored-time range."""
    return min(-(-length * interval // FRAC), 1 << (env.model.build.stamp_w - 2))


async def wait_records(env, state, count, limit):
    start = env.cycle
    while len(state.record) < count and env.cycle - start < limit:
        await ClockCycles(env.dut.clk, 4)
    return len(state.record) >= count


async def class_setup(env, cls, **rates):
    """Window of 2^30 bytes and RTO limits at their largest, so no RTO check acts."""
    largest = 1 << (env.model.build.stamp_w - 2)
    await env.regs.set_class(cls, bdp=1 << 30, rto_max=largest, rto_min=largest, **rates)


class Transfers:
    """Transfer times of the hand-made feedback events, taken from the port."""

    def __init__(self, env):
        self.env = env
        self.times = {}
        env.fb_listeners.append(self._seen)

    def _seen(self, desc, reason, cycle):
        if desc.kind in (FbType.ACK, FbType.NACK, FbType.CNP):
            self.times.setdefault(desc.flow, []).append(self.env.model.time.now(cycle))


def send_feedback(env, state, event):
    """One ACK, NACK or CNP of the flow, echoing a decision RTT_SAMPLE cycles old."""
    echo = env.now() - RTT_SAMPLE
    env.send_fb(pack_fb(event.kind, state.flow, gen=state.gen, offset=event.offset,
                        ts_echo=echo, dest=state.dest, path=state.path, ecn=event.ecn,
                        cnp=event.cnp))


async def finish_flow(env, state):
    """Acknowledge everything sent and tear the flow down."""
    if state.snd_max != state.snd_una:
        env.send_fb(pack_fb(FbType.ACK, state.flow, gen=state.gen, offset=state.snd_max,
                            ts_echo=env.now() - RTT_SAMPLE, dest=state.dest, path=state.path))
        await ClockCycles(env.dut.clk, 40)
    await env.regs.teardown(state.flow)


def upper_interval(rate):
    """Largest interval that the reciprocal may give for a rate."""
    return -(-(1 << 48) * ((1 << 16) + 1) // (rate << 16))


async def run_case(env, host, transfers, case):
    """SETUP, first packet, feedback events, and the second packet judged against
    the rate that the events left."""
    await env.regs.setup(case.flow, mode=case.mode, cls=case.cls, dest=case.cls, path=case.cls,
                         rate=rate_raw(MTU / case.spacing))
    state = env.model.flow(case.flow)
    state.record = []
    await adopt_intervals(env, [case.flow])
    old_interval = state.interval_raw
    old_rate = state.rate
    host.post(case.flow, 3 * MTU)
    if not await wait_records(env, state, 1, 4000):
        env.scoreboard.error(f"flow {case.flow}: no first packet")
    else:
        await judge_second(env, transfers, case, state, old_interval, old_rate)
    await finish_flow(env, state)


async def judge_second(env, transfers, case, state, old_interval, old_rate):
    error = env.scoreboard.error
    first_ts, first_len, _ = state.record[0]
    old_time = first_ts + spacing_of(env, first_len, old_interval)

    # Feedback at the given cycles after the first packet. A READ after the
    # last event takes its interval. Events closer together than a READ
    # takes are judged by the largest interval their rate allows.
    transfers.times[case.flow] = []
    rates = []
    for index, (after, event) in enumerate(zip(case.after, case.events)):
        while env.now() < first_ts + after:
            await ClockCycles(env.dut.clk, 1)
        if len(state.record) > 1:
            break
        send_feedback(env, state, event)
        while len(transfers.times[case.flow]) <= index:
            await ClockCycles(env.dut.clk, 1)
        rates.append([transfers.times[case.flow][-1], state.rate, upper_interval(state.rate)])
    if not rates:
        error(f"flow {case.flow}: second packet at {state.record[1][0]} before the feedback")
        return
    # An event transferred more than 16 cycles before a command applies before it
    await ClockCycles(env.dut.clk, EVENT_LEAD + 2)
    await adopt_intervals(env, [case.flow])
    rates[-1][2] = state.interval_raw

    # Each event leaves the flow due from the later of its eligible time at
    # the new rate and 16 cycles after its transfer. A raise never delays the
    # flow, so after several raises the earliest of those is the due time. A
    # cut or a rate held at its bound leaves the flow due at its eligible time.
    dues = [max(first_ts + spacing_of(env, first_len, interval), transfer + EVENT_LEAD)
            for transfer, _, interval in rates]
    earliest = first_ts + spacing_of(env, first_len, rates[-1][2])
    raised = any(rate > old_rate for _, rate, _ in rates)
    due = min(dues) if raised else max(dues[-1], earliest)
    level1 = old_time - first_ts > LEVEL0_TAKE or earliest - first_ts > LEVEL0_TAKE

    # A late packet is waited for up to the time listed before the feedback,
    # so that the failure shows how late it came, but not beyond level 1.
    latest = due + SINGLE_CLASS_LATENCY + LEVEL1_LATENESS + MISSING_AFTER
    latest = max(latest, min(old_time, due + LATE_WAIT_MAX) + SINGLE_CLASS_LATENCY)
    if not await wait_records(env, state, 2, max(latest - env.now(), 0)):
        error(f"flow {case.flow}: second packet due from {due} not sent by {env.now()} "
              f"(listed for {old_time} before the feedback, {old_time - due} cycles later)")
        return
    ts = state.record[1][0]
    bound = env.scoreboard.service_bound(state, due, ts)
    if level1:
        bound += LEVEL1_LATENESS
    figure(f"rate_raise_wait_flow{case.flow}", ts - due,
           f"<={bound}, old time {old_time - due} after due")
    if ts < earliest:
        error(f"flow {case.flow}: second packet at {ts} before its eligible time {earliest} "
              f"at the rate after the feedback")
    if ts > due + bound:
        error(f"flow {case.flow}: second packet at {ts}, due from {due} with service bound "
              f"{bound}, {ts - due - bound} cycles late (listed for {old_time} before the "
              f"feedback, spacing {old_time - first_ts} before and {earliest - first_ts} "
              f"after)")


async def sender_setup(dut, seed, budget):
    env, datapath, rx, host = await bench(dut, seed=seed, budget=budget, tx_stall=0.0,
                                          receiver=False, ack=False)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=7)
    env.model.exact_event_time = True
    return env, host, Transfers(env)


async def case_run(dut, seed, budget, classes, cases):
    env, host, transfers = await sender_setup(dut, seed, budget)
    for cls, rates in classes.items():
        await class_setup(env, cls, **rates)
    for case in cases:
        await run_case(env, host, transfers, case)
    await env.drain(limit=20000, quiet_cycles=1000)
    env.finish()


RAISE = {"ai_rate": AI_RATE}


@cocotb.test()
async def test_ack_raise_level1(dut):
    """A sender flow at one packet per 3,992 cycles, listed in level 1, whose ACK 316
    cycles after the first packet raises R by AI_RATE to about one packet per 98
    cycles, sends its second packet within the service bound of the ACK."""
    await case_run(dut, 1301, 60000, {1: RAISE}, [Case(0x41, 1, 3992, (316,))])


@cocotb.test()
async def test_ack_raise_spacing_sweep(dut):
    """The same raise from old spacings of 2,000 to 8,000 cycles (level 1), beyond the
    level-1 span (overflow list, or level 1 at the narrow build's clamp), and 300 to
    900 cycles (level 0), with the ACK a third of the way to the old time."""
    level1 = [Case(0x50 + index, 1, spacing, (316,))
              for index, spacing in enumerate((2000, 5000, 8000))]
    overflow = [Case(0x58, 2, LEVEL1_SPAN + 100000, (316,))]
    level0 = [Case(0x60 + index, 3, spacing, (max(100, spacing // 3),))
              for index, spacing in enumerate((300, 500, 700, 900))]
    await case_run(dut, 1302, 150000, {1: RAISE, 2: RAISE, 3: RAISE},
                   level1 + overflow + level0)


@cocotb.test()
async def test_two_raises(dut):
    """Two ACKs 20 to 200 cycles apart that each raise R. From one packet per 4,000
    cycles to about 1,000 and then 571, the first raise moves the flow from level 1
    to a level-0 time that the second brings forward again. From one packet per 900
    cycles to 450 and then 300, both raises find the flow in level 0, the second
    while the entry listed with the first rate still waits."""
    raise_far = {"ai_rate": rate_raw(3 * MTU / 4000)}
    raise_near = {"ai_rate": rate_raw(MTU / 900)}
    acks = (Feedback(offset=2048), Feedback(offset=MTU))
    cases = [Case(0x70 + index, 4, 4000, (300, 300 + gap), acks)
             for index, gap in enumerate((20, 80, 200))]
    cases += [Case(0x78 + index, 3, 900, (100, 100 + gap), acks)
              for index, gap in enumerate((20, 80, 200))]
    await case_run(dut, 1303, 60000, {4: raise_far, 3: raise_near}, cases)


@cocotb.test()
async def test_cut_keeps_time(dut):
    """An ACK with an ecn or cnp mark, a NACK or a CNP cuts R, and ACKs at a rate held
    at RATE_MIN or RATE_MAX leave it: each flow sends its second packet at its eligible
    time by the rate after the event, no earlier, within the service bound."""
    held = rate_raw(MTU / 700)
    classes = {5: {}, 6: {"rate_max": held}, 1: {"rate_min": held}}
    cases = [
        Case(0x80, 5, 3000, (316,), (Feedback(ecn=1),)),
        Case(0x81, 5, 600, (200,), (Feedback(cnp=1),)),
        Case(0x82, 5, 600, (200,), (Feedback(kind=FbType.NACK),)),
        Case(0x83, 6, 700, (200,)),
        Case(0x84, 1, 700, (200,), (Feedback(ecn=1),)),
        Case(0x85, 5, 3000, (316,), (Feedback(kind=FbType.CNP),)),
    ]
    await case_run(dut, 1304, 60000, classes, cases)


@cocotb.test()
async def test_hybrid_raise(dut):
    """A hybrid flow, credited by its unscheduled window, raised by an ACK from level 1
    and from level 0, and cut by a marked ACK."""
    cases = [
        Case(0x90, 1, 3992, (316,), mode=Mode.HYBRID),
        Case(0x91, 1, 600, (200,), mode=Mode.HYBRID),
        Case(0x92, 5, 600, (200,), (Feedback(ecn=1),), mode=Mode.HYBRID),
    ]
    await case_run(dut, 1305, 60000, {1: RAISE, 5: {}}, cases)


# HIGH RATE UNDER RAISES
# Sixteen sender flows in class 1 at one packet per 48 cycles share the
# arbiter with sixteen pull flows in class 2 at about 200 bytes per cycle, so
# the two classes take turns and class 1 is served at its pacing rate. Every
# ACK of class 1 raises R in the measured run. A flow relisted on a raise
# while it is due within a few cycles costs its class a pass and a whole MTU
# with no decision, which would show as fewer decisions in the same window.
FAST_SPACING = 48
FAST_RAISE = 0x4000  # changes the interval on every ACK, about 0.7% of R over the window
FAST_FLOWS = range(0x100, 0x110)
BULK_FLOWS = range(0x120, 0x130)
WARMUP = 2000
WINDOW = 12000
# Decisions in the window vary this much with the ACK timing alone
COUNT_TOLERANCE = 0.005
# Class 1 is paced, and its window count may miss one packet per flow at each edge
PACED_TOLERANCE = 0.01


async def fast_run(env, host, ai_rate):
    """Both classes for WARMUP + WINDOW cycles; decisions of each class in the window."""
    await env.regs.set_class(1, ai_rate=ai_rate)
    for flow in FAST_FLOWS:
        await env.regs.setup(flow, mode=Mode.SENDER, cls=1, dest=1, path=flow & 0xF,
                             rate=rate_raw(MTU / FAST_SPACING))
    for flow in BULK_FLOWS:
        await env.regs.setup(flow, mode=Mode.PULL, cls=2, dest=2, path=flow & 0xF,
                             rate=rate_raw(200))
    counts = {1: 0, 2: 0}
    start = env.now() + WARMUP
    increases = sum(env.model.flow(flow).increases for flow in FAST_FLOWS)

    def count(dec, ts, state):
        if dec.kind == DecKind.DATA and start <= ts < start + WINDOW and state.cls in counts:
            counts[state.cls] += 1

    env.scoreboard.listeners.append(count)
    for flow in list(FAST_FLOWS) + list(BULK_FLOWS):
        host.post(flow, 1024 * MTU)
    while env.now() < start + WINDOW:
        await ClockCycles(env.dut.clk, 100)
    env.scoreboard.listeners.remove(count)
    increases = sum(env.model.flow(flow).increases for flow in FAST_FLOWS) - increases
    for flow in list(FAST_FLOWS) + list(BULK_FLOWS):
        await env.regs.teardown(flow)
    if not await env.drain(limit=20000, quiet_cycles=500):
        env.scoreboard.error("traffic did not drain after the run")
    return counts, increases


@cocotb.test()
async def test_high_rate_raises(dut):
    """Class throughput and decision rate of flows at one packet per 48 cycles whose
    every ACK raises R, against the same run with AI_RATE 0."""
    env, datapath, rx, host = await bench(dut, seed=1306, budget=80000, tx_stall=0.0,
                                          receiver=False, ack_delay=(60, 160))
    for cls in (1, 2):
        await class_setup(env, cls)
    base, _ = await fast_run(env, host, 0)
    raised, increases = await fast_run(env, host, FAST_RAISE)
    figure("high_rate_class1_decisions", raised[1], f">={base[1]} less 0.5% (without raises)")
    figure("high_rate_class2_decisions", raised[2], f"{base[2]} without raises")
    figure("high_rate_all_decisions", raised[1] + raised[2],
           f">={base[1] + base[2]} less 0.5% (without raises)")
    figure("high_rate_raises", increases)
    if increases < len(FAST_FLOWS) * WINDOW // FAST_SPACING // 2:
        env.scoreboard.error(f"only {increases} ACKs raised R in the measured run")
    expected_class1 = len(FAST_FLOWS) * WINDOW // FAST_SPACING
    if base[1] < expected_class1 * (1 - PACED_TOLERANCE):
        env.scoreboard.error(f"class 1 made {base[1]} decisions without raises, its flows' "
                             f"rates give {expected_class1}")
    if raised[1] < base[1] * (1 - COUNT_TOLERANCE):
        env.scoreboard.error(f"class 1 made {raised[1]} decisions in {WINDOW} cycles with every "
                             f"ACK raising R, {base[1]} without raises")
    if raised[1] + raised[2] < (base[1] + base[2]) * (1 - COUNT_TOLERANCE):
        env.scoreboard.error(f"{raised[1] + raised[2]} decisions in {WINDOW} cycles with every "
                             f"ACK raising R ({raised[2]} of class 2), {base[1] + base[2]} "
                             f"without raises ({base[2]} of class 2)")
    env.finish()
