from fractions import Fraction

import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import adopt_intervals, bench, rate_raw
from tb.counters import FAIL_THRESHOLD, PROBE_INTERVAL, UNREACH_RETRY
from tb.datapath import Host
from tb.desc import DecKind, FbType, Mode, Policy, pack_fb, seq_add, seq_gt
from tb.env import Env, figure
from tb.flow_setup import setup_flows
from tb.model import FRAC, TX_PIPE_DEPTH
from tb.path_model import PathChecker
from tb.regs import Regs

from test_pull import wait_for

RCC_BUILDS = "layout full narrow"

MTU = 4096


def flow_log(env, flow):
    """Decisions of one flow as (ts, decision)."""
    log = []

    def listen(dec, ts, state):
        if dec.flow == flow:
            log.append((ts, dec))

    env.scoreboard.listeners.append(listen)
    return log


# WINDOW BELOW ONE MTU
def window_floor(env):
    """Credit of sender and hybrid flows as if the window were never below one MTU.

    A sender or hybrid flow with backlog can always send one packet, so its
    limit is snd_una + max(window, MTU). The model's own limit stays the
    tighter one wherever the window reaches an MTU.
    """
    model = env.model
    plain = model.credit_ok

    def credit_ok(state, end, mode, ts=None):
        if plain(state, end, mode, ts):
            return True
        if mode not in (Mode.SENDER, Mode.HYBRID):
            return False
        if mode == Mode.HYBRID and seq_gt(end, state.grant_end):
            return False
        mtu = max(model.mtus(ts)) if ts is not None else model.mtu
        return not seq_gt(end, seq_add(state.snd_una, mtu))

    model.credit_ok = credit_ok


def in_flight_log(env, flow):
    """Largest end - snd_una of the flow's data decisions, with snd_una as the model has it."""
    worst = [0]

    def listen(dec, ts, state):
        if dec.flow == flow and dec.kind == DecKind.DATA:
            worst[0] = max(worst[0], (dec.seq + dec.len - state.snd_una) & 0xFFFFFFFF)

    env.scoreboard.listeners.append(listen)
    return worst


async def send_all(env, flow, posted, limit, name):
    """Every posted byte sent and acknowledged within limit cycles."""
    state = env.model.flow(flow)
    done = await wait_for(env, lambda: state.snd_una == posted, limit)
    figure(f"{name}_bytes_sent", state.snd_max, f"{posted}")
    figure(f"{name}_bytes_acknowledged", state.snd_una, f"{posted}")
    if not done:
        env.scoreboard.error(f"flow {flow}: {state.snd_max} of {posted} bytes sent and "
                             f"{state.snd_una} acknowledged after {limit} cycles (window "
                             f"{state.window}, MTU {env.model.mtu})")
    return done


async def end_checks(env, flows):
    if not await env.drain(limit=20000, quiet_cycles=1500):
        env.scoreboard.error("traffic did not drain")
    env.scoreboard.check_quiet()
    for flow in flows:
        await env.regs.check_flow(flow)


@cocotb.test()
async def test_window_below_mtu(dut):
    """A sender flow whose window (class BDP 1,000) is below the MTU sends its whole backlog,
    never more than max(window, MTU) in flight."""
    env, datapath, rx, host = await bench(dut, seed=1301, budget=40000, tx_stall=0.0)
    window_floor(env)
    await env.regs.set_class(0, bdp=1000)
    flow = 0x0123
    await env.regs.setup(flow, mode=Mode.SENDER, cls=0, dest=4, path=2, rate=rate_raw(64))
    await adopt_intervals(env, [flow])
    worst = in_flight_log(env, flow)
    posted = host.post(flow, 20000)
    await send_all(env, flow, posted, 8000, "sender_window_below_mtu")
    figure("sender_window_below_mtu_in_flight_max", worst[0], f"<={max(1000, MTU)}")
    await end_checks(env, [flow])
    env.finish()


@cocotb.test()
async def test_hybrid_window_below_mtu(dut):
    """A hybrid flow whose window (class BDP 1,000) is below the MTU sends its unscheduled
    1,000 bytes and then the rest on the grants of the demand that packet announced."""
    env, datapath, rx, host = await bench(dut, seed=1302, budget=40000, tx_stall=0.0)
    window_floor(env)
    await env.regs.set_class(0, bdp=1000)
    flow = 0x0234
    await env.regs.setup(flow, mode=Mode.HYBRID, cls=0, dest=5, path=3, rate=rate_raw(64))
    await adopt_intervals(env, [flow])
    worst = in_flight_log(env, flow)
    log = flow_log(env, flow)
    posted = host.post(flow, 20000)
    await send_all(env, flow, posted, 8000, "hybrid_window_below_mtu")
    figure("hybrid_window_below_mtu_decisions",
           " ".join(f"{DecKind(dec.kind).name}:{dec.seq}+{dec.len}" for _, dec in log[:8]))
    figure("hybrid_window_below_mtu_in_flight_max", worst[0], f"<={max(1000, MTU)}")
    await end_checks(env, [flow])
    env.finish()


@cocotb.test()
async def test_mtu_write_above_window(dut):
    """An MTU write from 4,096 to 8,192 above a live sender flow's window of 6,000 bytes:
    the flow still sends its whole backlog, never more than max(window, MTU) in flight."""
    env, datapath, rx, host = await bench(dut, seed=1303, budget=40000, tx_stall=0.0)
    window_floor(env)
    window = 6000
    new_mtu = 2 * MTU
    # AI_WINDOW 0 keeps the window at the BDP, and QUANTUM covers the new MTU
    await env.regs.set_class(0, bdp=window, quantum=new_mtu, ai_window=0)
    flow = 0x0345
    await env.regs.setup(flow, mode=Mode.SENDER, cls=0, dest=6, path=4, rate=rate_raw(64))
    await adopt_intervals(env, [flow])
    state = env.model.flow(flow)
    worst = in_flight_log(env, flow)

    # The first packet fills the window, and the flow sleeps until its ACK
    datapath.hold(flow)
    posted = host.post(flow, 40000)
    if not await wait_for(env, lambda: state.decisions >= 1, 2000):
        env.scoreboard.error("the first packet was not sent")
    await ClockCycles(dut.clk, 300)
    if state.decisions != 1:
        env.scoreboard.error(f"{state.decisions} packets sent in a window of {window} bytes, "
                             f"expected 1")
    await env.regs.set_mtu(new_mtu)
    await ClockCycles(dut.clk, 20)
    datapath.release(flow)
    await send_all(env, flow, posted, 8000, "mtu_write_above_window")
    figure("mtu_write_above_window_in_flight_max", worst[0], f"<={max(window, new_mtu)}")
    await end_checks(env, [flow])
    env.finish()


# PACING FROM THE FIRST DATA PACKET
@cocotb.test()
async def test_first_packet_after_rts(dut):
    """With BDP 0 a POST makes a pull flow send an RTS first. Its GRANT comes 200 to 2,000
    cycles later, and the second data packet still leaves one spacing after the first."""
    env, datapath, rx, host = await bench(dut, seed=1304, budget=40000, tx_stall=0.0,
                                          receiver=False)
    await env.regs.set_class(0, bdp=0)
    spacing = 150  # cycles per 4,096-byte packet
    delays = {0x0111: 200, 0x0222: 900, 0x0333: 2000}
    flows = list(delays)
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=0, dest=7 + index, path=index,
                             rate=rate_raw(MTU / spacing))
    await adopt_intervals(env, flows)
    logs = {flow: flow_log(env, flow) for flow in flows}
    for flow in flows:
        host.post(flow, 2 * MTU)
    if not await wait_for(env, lambda: all(logs[f] for f in flows), 1000):
        env.scoreboard.error("not every flow announced its demand")
        env.finish()
        return

    # The first pass found no credit and sent the RTS, which initialised TX
    for flow in flows:
        rts_ts, rts = logs[flow][0]
        if rts.kind != DecKind.RTS or rts.demand != 2 * MTU:
            env.scoreboard.error(f"flow {flow}: first decision {rts}, expected an RTS of "
                                 f"{2 * MTU}")
        word = pack_fb(FbType.GRANT, flow, gen=env.model.flow(flow).gen, offset=2 * MTU)
        env.after(max(1, rts_ts + delays[flow] - env.now()),
                  lambda word=word: env.send_fb(word))
    if not await wait_for(env, lambda: all(len(logs[f]) >= 3 for f in flows),
                          max(delays.values()) + 1000):
        env.scoreboard.error("not every flow sent both packets after its GRANT")

    for flow in flows:
        data = [(ts, dec) for ts, dec in logs[flow] if dec.kind == DecKind.DATA]
        if len(data) < 2:
            continue
        interval = env.model.flow(flow).interval_raw
        # The first data packet restarts the eligible time, so the second waits one spacing
        least = -(-MTU * interval // FRAC) if interval is not None else spacing
        gap = data[1][0] - data[0][0]
        figure(f"first_packet_after_rts_gap_{delays[flow]}", gap, f">={least}")
        if gap < least:
            env.scoreboard.error(f"flow {flow}: GRANT {delays[flow]} cycles after the RTS, "
                                 f"data packets {gap} cycles apart, spacing {least} (RTS at "
                                 f"{logs[flow][0][0]}, data at {data[0][0]} and {data[1][0]})")
    await end_checks(env, flows)
    env.finish()


# GENERATION WRAP
@cocotb.test()
async def test_setup_generation_wrap(dut):
    """A flow set up 256 more times, with a transmit pass after every SETUP, gets its first
    generation back and still sends a new POST from offset 0 in an unscheduled window."""
    env, datapath, rx, host = await bench(dut, seed=1305, budget=400000, tx_stall=0.0,
                                          receiver=False)
    flow = 0x0155
    args = dict(mode=Mode.PULL, cls=0, dest=9, path=5, rate=rate_raw(200))
    await env.regs.setup(flow, **args)
    state = env.model.flow(flow)
    first_gen = state.gen
    host.post(flow, 30000)
    if not await wait_for(env, lambda: env.model.flow(flow).snd_una == 30000, 4000):
        env.scoreboard.error(f"first generation sent {state.snd_max} and had "
                             f"{state.snd_una} of 30000 bytes acknowledged")
    await ClockCycles(dut.clk, 200)

    # Each SETUP's pass comes within one level-0 span of its CMD_OP write, finds
    # nothing posted and makes no decision
    for _ in range(256):
        await env.regs.teardown(flow, **args)
        await env.regs.setup(flow, **args)
        await env.idle(1100)
    state = env.model.flow(flow)
    figure("generation_after_256_setups", state.gen, f"{first_gen}")
    if state.gen != first_gen:
        env.scoreboard.error(f"generation {state.gen} after 256 more setups, expected "
                             f"{first_gen}")

    log = flow_log(env, flow)
    post_cycle = env.cycle
    host.post_to(flow, 20000)
    await wait_for(env, lambda: state.snd_una == 20000, 5000)
    data = [dec for _, dec in log if dec.kind == DecKind.DATA]
    figure("generation_wrap_bytes_sent", sum(dec.len for dec in data), "20000")
    figure("generation_wrap_first_seq", data[0].seq if data else "none", "0")
    if not data or data[0].seq != 0 or state.snd_una != 20000:
        result = await env.regs.read_flow(flow)
        env.scoreboard.error(
            f"after the POST of 20,000 bytes {len(data)} data decisions in "
            f"{env.cycle - post_cycle} cycles, first seq "
            f"{data[0].seq if data else None}, snd_una {state.snd_una} (READ: TX gen "
            f"{result.tx.gen} snd_nxt {result.tx.snd_nxt}, FB gen {result.fb.gen} grant_end "
            f"{result.fb.grant_end})")
    await end_checks(env, [flow])
    await env.regs.check_counters(classes=[0])
    env.finish()


# RATE CHANGE BY MODIFY
# Service bound W of a lone pull flow of a lone class: L = 64 + 16 (the flow
# was listed through level 1, far ahead at the old rate) and K = 4 x 1 - 1.
# No other class has flows and no bank is held, so the other terms are 0.
LONE_FLOW_BOUND = 64 + 16 + 3


def spacing_cycles(env, flow, length=MTU):
    """Whole cycles of one packet's spacing, at most, by the flow's rate or read-back interval."""
    _, high = env.model.interval_bounds(env.model.flow(flow))
    return -(-length * high // FRAC)


async def rate_change(env, host, flow, old_spacing, new_spacing, packets):
    """Post, MODIFY 300 cycles after the first packet, and return (first ts, MODIFY time, log)."""
    args = dict(mode=Mode.PULL, cls=0, dest=10, path=6)
    await env.regs.setup(flow, rate=rate_raw(MTU / old_spacing), **args)
    await adopt_intervals(env, [flow])
    log = flow_log(env, flow)
    host.post(flow, packets * MTU)
    if not await wait_for(env, lambda: log, 1000, step=1):
        env.scoreboard.error(f"flow {flow}: first packet not sent")
        return None, None, log
    first = log[0][0]
    await ClockCycles(env.dut.clk, max(1, first + 300 - env.now()))
    result = await env.regs.modify(flow, rate=rate_raw(MTU / new_spacing), **args)
    await adopt_intervals(env, [flow])
    return first, result.issue_now, log


@cocotb.test()
async def test_modify_raises_rate(dut):
    """A MODIFY from one packet per 12,000 cycles to one per 100, 300 cycles after the first
    packet, reaches the very next packet: it leaves within W of the later of its new eligible
    time and 16 cycles after the MODIFY. A MODIFY that lowers the rate from one packet per
    2,000 cycles to one per 8,000 holds the next packet to the new eligible time."""
    env, datapath, rx, host = await bench(dut, seed=1306, budget=60000, tx_stall=0.0)
    raised, lowered = 0x0166, 0x0277

    first, modified, log = await rate_change(env, host, raised, 12000, 100, 3)
    if first is not None:
        due = max(first + spacing_cycles(env, raised), modified + 16)
        await wait_for(env, lambda: len(log) >= 3, 14000)
        if len(log) < 2:
            env.scoreboard.error(f"flow {raised}: no packet after the MODIFY")
        else:
            second = log[1][0]
            figure("modify_raise_second_packet_after_due", second - due,
                   f"<={LONE_FLOW_BOUND}")
            if second - due > LONE_FLOW_BOUND:
                env.scoreboard.error(
                    f"flow {raised}: rate raised by a MODIFY at {modified}, 300 cycles after "
                    f"the first packet at {first}; the second left at {second}, "
                    f"{second - due} cycles after it was due at {due} (W {LONE_FLOW_BOUND})")
    await end_checks(env, [raised])

    first, modified, log = await rate_change(env, host, lowered, 2000, 8000, 2)
    if first is not None:
        state = env.model.flow(lowered)
        least, _ = env.model.next_elig_bounds(state)
        await wait_for(env, lambda: len(log) >= 2, 10000)
        if len(log) < 2:
            env.scoreboard.error(f"flow {lowered}: no packet after the MODIFY")
        else:
            second = log[1][0]
            figure("modify_lower_second_packet_after_eligible", second - least,
                   f">=0 and <={LONE_FLOW_BOUND}")
            if not 0 <= second - least <= LONE_FLOW_BOUND:
                env.scoreboard.error(
                    f"flow {lowered}: rate lowered by a MODIFY at {modified}; the second "
                    f"packet left at {second}, eligible at {least} by the new rate")
    await end_checks(env, [lowered])
    env.finish()


# RATE RAISED BY AN ACK
@cocotb.test()
async def test_ack_raises_rate(dut):
    """A sender flow paced at one packet per 3,992 cycles, whose first packet is acknowledged
    316 cycles later without congestion: the additive increase (AI_RATE 0x28F5C28F) takes it
    to about one packet per 98 cycles, and the second packet leaves within W of the later of
    its new eligible time and 16 cycles after the ACK."""
    env, datapath, rx, host = await bench(dut, seed=1311, budget=40000, tx_stall=0.0,
                                          receiver=False, ack_delay=(316, 316))
    ai_rate = 0x28F5C28F
    await env.regs.set_class(0, bdp=1 << 30, ai_rate=ai_rate, target_delay=5000,
                             rto_max=200000, rto_min=100000)
    flow = 0x0345
    rate = rate_raw(MTU / 3992)
    await env.regs.setup(flow, mode=Mode.SENDER, cls=0, dest=7, path=4, rate=rate)
    await adopt_intervals(env, [flow])
    acks = []

    def on_fb(desc, reason, cycle):
        if desc.flow == flow and desc.kind == FbType.ACK:
            acks.append(env.model.time.now(cycle))

    env.fb_listeners.append(on_fb)
    log = flow_log(env, flow)
    posted = host.post(flow, 3 * MTU)
    await wait_for(env, lambda: len(log) >= 2, 12000)
    if len(log) < 2 or not acks:
        env.scoreboard.error(f"flow {flow}: {len(log)} packets and {len(acks)} ACKs")
    else:
        first, second, ack = log[0][0], log[1][0], acks[0]
        raised = min(rate + ai_rate, env.model.classes[0].rate_max)
        state = env.model.flow(flow)
        if state.rate != raised:
            env.scoreboard.error(f"flow {flow}: rate {state.rate:#x} after the ACK, "
                                 f"expected {raised:#x}")
        high = Fraction(1 << 48, raised) * (1 + Fraction(1, 1 << 16))
        due = max(first + -(-MTU * high // FRAC), ack + 16)
        figure("ack_raise_first_ack_second", f"{first} {ack} {second}")
        figure("ack_raise_second_packet_after_due", second - due, f"<={LONE_FLOW_BOUND}")
        if second - due > LONE_FLOW_BOUND:
            env.scoreboard.error(
                f"flow {flow}: rate raised by the ACK at {ack}, {ack - first} cycles after the "
                f"first packet at {first}; the second left at {second}, {second - due} cycles "
                f"after it was due at {due} (W {LONE_FLOW_BOUND})")
    await send_all(env, flow, posted, 8000, "ack_raise")
    await end_checks(env, [flow])
    env.finish()


# PROBES AND UNREACHABLE PASSES UNDER LOAD
LINE_RATE = 0xDE000000
RTO_MIN = 2000
RTO_MAX = 4000
# A check acts within 8,192 cycles of its time, with room for the checks of the
# other failing flows (Timer unit and RTO)
RTO_LATE = 8192 + 1024
FAR = 1 << 62
# Probe spacing: the walk may miss an interval by about 8 cycles where it
# changes destination (Path choice), and a probe enters the output queue only
# in a cycle in which no pass pushes a decision, up to one pass length
# (TxPipeDepth + 1 cycles) after it is offered (Output queue)
PROBE_WALK_SLACK = 8
PROBE_ENTRY_SLACK = TX_PIPE_DEPTH + 1
DECISION_TARGET = 0.98


async def path_bench(dut, seed, budget):
    """Environment with the path selector model and no datapath, so that nothing is
    acknowledged unless the test does it."""
    env = Env(dut, seed=seed, tx_stall=0.0, grant_stall=0.0, cycle_budget=budget)
    await env.start()
    checker = PathChecker(env)
    probes = []
    checker.probe_listeners.append(lambda dec, ts: probes.append((ts, dec.dest, dec.path)))
    return env, checker, Host(env), probes


async def take_paths_down(env, checker, host, probes, dest, paths, cls, first_flow):
    """RTO checks fail the paths of dest at FAIL_THRESHOLD 1.

    One fixed pull flow of cls per path sends a packet that is never
    acknowledged. Returns when every path has been probed, or None.
    """
    regs = env.regs
    await regs.wr(FAIL_THRESHOLD, 1)
    checker.threshold = 1
    # RTO_MIN first, so that each write stays within the other's bound
    await regs.wr(Regs.cls_reg(cls, Regs.CLS_SENDER["rto_min"]), RTO_MIN)
    await regs.wr(Regs.cls_reg(cls, Regs.CLS_SENDER["rto_max"]), RTO_MAX)
    env.model.classes[cls].rto_min = RTO_MIN
    env.model.classes[cls].rto_max = RTO_MAX
    flows = [first_flow + index for index in range(len(paths))]
    for flow, path in zip(flows, paths):
        await regs.setup(flow, mode=Mode.PULL, cls=cls, policy=Policy.FIXED, path=path,
                         dest=dest, rate=rate_raw(32))
    for flow in flows:
        host.post(flow, env.model.mtu)
    await ClockCycles(env.dut.clk, 50)
    first_send = env.now()
    for path in paths:
        checker.mark_down(dest, path, first_send + RTO_MIN, FAR)

    def probed():
        return {path for _, probe_dest, path in probes if probe_dest == dest}

    limit = env.cycle + 2 * (RTO_MAX + RTO_LATE)
    while probed() != set(paths) and env.cycle < limit:
        await ClockCycles(env.dut.clk, 100)
    if probed() != set(paths):
        env.scoreboard.error(f"probes reached only paths {sorted(probed())} of {paths}")
        return None
    for path in paths:
        first = min(ts for ts, probe_dest, probe_path in probes
                    if (probe_dest, probe_path) == (dest, path))
        checker.up_changes[(dest, path)][-1] = (first_send + RTO_MIN, first, False)
    return flows


async def load_classes(env, classes, count, first_flow):
    """count line-rate pull flows spread over classes, set up with nothing posted, in classes
    whose unscheduled window is 2^30 bytes."""
    for cls in classes:
        await env.regs.set_class(cls, bdp=1 << 30)
    flows = [first_flow + index for index in range(count)]
    by_class = {}
    for index, flow in enumerate(flows):
        by_class.setdefault(classes[index % len(classes)], []).append(flow)
    await setup_flows(env, by_class, LINE_RATE)
    return flows


def decision_log(env):
    """Pass times of every data and RTS decision, with their classes."""
    log = []
    env.scoreboard.listeners.append(lambda dec, ts, state: log.append((ts, dec.cls)))
    return log


@cocotb.test()
async def test_probe_under_load(dut):
    """Four failed paths of one destination are probed once per PROBE_INTERVAL while 64
    line-rate pull flows in classes 0 to 6 keep a decision leaving in every cycle."""
    env, checker, host, probes = await path_bench(dut, seed=1307, budget=90000)
    interval = 400
    dest, paths = 30, [0, 1, 2, 3]
    await env.regs.wr(PROBE_INTERVAL, interval)
    # The load flows are set up while the port is quiet, and posted later
    load = await load_classes(env, list(range(7)), 64, 128)
    if await take_paths_down(env, checker, host, probes, dest, paths, 7, 900) is None:
        env.finish()
        return
    await ClockCycles(dut.clk, 3 * interval)
    idle_probes = [ts for ts, _, _ in probes]
    idle_gap = max(b - a for a, b in zip(idle_probes[-4:], idle_probes[-3:]))
    figure("probe_spacing_unloaded", idle_gap, f"{interval}")

    log = decision_log(env)
    for flow in load:
        host.post(flow, 1 << 29)
    await ClockCycles(dut.clk, 500)
    start = env.now()
    await ClockCycles(dut.clk, 12000)
    end = env.now()

    taken = len([ts for ts, _ in log if start <= ts < end])
    shown = [(ts, d, p) for ts, d, p in probes if start <= ts < end]
    rate = (taken + len(shown)) / (end - start)
    figure("probe_load_decisions_per_cycle", f"{rate:.3f}", f">={DECISION_TARGET}")
    if rate < DECISION_TARGET:
        env.scoreboard.error(f"{rate:.3f} decisions per cycle over {end - start} cycles of "
                             f"load, target {DECISION_TARGET}")

    # Every stretch of the window holds a probe, in destination then path order
    before = [ts for ts, _, _ in probes if ts < start]
    times = [before[-1] if before else start] + [ts for ts, _, _ in shown] + [end]
    gaps = [b - a for a, b in zip(times, times[1:])]
    longest = interval + PROBE_WALK_SLACK + PROBE_ENTRY_SLACK
    shortest = interval - PROBE_ENTRY_SLACK
    figure("probes_under_load", len(shown), f"about {(end - start) // interval}")
    figure("probe_gap_under_load_max", max(gaps), f"<={longest}")
    if max(gaps) > longest:
        env.scoreboard.error(f"{len(shown)} probes in {end - start} cycles of load, longest "
                             f"gap {max(gaps)} cycles, PROBE_INTERVAL {interval} (bound "
                             f"{longest})")
    inner = gaps[1:-1]
    if inner and min(inner) < shortest:
        env.scoreboard.error(f"probes {min(inner)} cycles apart under load, PROBE_INTERVAL "
                             f"{interval} (bound {shortest})")
    order = sorted((dest, path) for path in paths)
    for (_, d, p), (_, next_d, next_p) in zip(shown, shown[1:]):
        want = order[(order.index((d, p)) + 1) % len(order)]
        if (next_d, next_p) != want:
            env.scoreboard.error(f"probe of {next_d}/{next_p} after {d}/{p}, expected "
                                 f"{want[0]}/{want[1]}")
    env.finish()


# CLASS SHARE WHILE ONE CLASS MAKES NO DECISION
# With equal QUANTUM every class with due flows gets one pop per round. If each
# pass of class 0 without a decision still took a whole turn, classes 1 to 3
# would keep 3 of every 4 pops, so 0.75 of the rate they had alone is the least
# that the class scheduling rules allow them. Passes refunded in full should
# leave them more.
SHARE_FLOOR = 0.75
SMALL_MTU = 256


def class_rate(log, classes, start, end):
    """Data and RTS decisions of the classes per cycle, by pass time, in [start, end)."""
    return len([ts for ts, cls in log if cls in classes and start <= ts < end]) / (end - start)


async def small_packet_classes(env):
    """MTU and every QUANTUM at 256 bytes."""
    await env.regs.set_mtu(SMALL_MTU)
    for cls in range(8):
        await env.regs.set_class(cls, quantum=SMALL_MTU)


@cocotb.test()
async def test_class_share_without_decisions(dut):
    """One ACK per cycle for 4,000 cycles wakes 64 class-0 pull flows that have nothing left
    to send, while 24 line-rate pull flows of classes 1 to 3 keep m_axis_tx busy: classes 1
    to 3 keep their share by QUANTUM."""
    env, checker, host, probes = await path_bench(dut, seed=1308, budget=80000)
    await small_packet_classes(env)
    packets = 160
    idle_class = list(range(256, 256 + 64))
    others = [1, 2, 3]
    await env.regs.set_class(0, bdp=packets * SMALL_MTU)
    busy = await load_classes(env, others, 24, 512)
    await setup_flows(env, {0: idle_class}, LINE_RATE)

    # Class 0 sends everything it has, and none of it is acknowledged
    sent = {}
    env.scoreboard.listeners.append(
        lambda dec, ts, state: sent.__setitem__((dec.flow, dec.seq + dec.len), ts)
        if dec.cls == 0 and dec.kind == DecKind.DATA else None)
    for flow in idle_class:
        host.post(flow, packets * SMALL_MTU)
    total = len(idle_class) * packets
    if not await wait_for(env, lambda: len(sent) >= total, 3 * total, step=50):
        env.scoreboard.error(f"class 0 sent {len(sent)} of {total} packets")
        env.finish()
        return

    log = decision_log(env)
    for flow in busy:
        host.post(flow, 1 << 22)
    await ClockCycles(dut.clk, 500)
    start = env.now()
    await ClockCycles(dut.clk, 2000)
    before = class_rate(log, others, start, env.now())
    figure("share_classes_1_to_3_before_acks", f"{before:.3f}")

    # One ACK per cycle, each acknowledging one more packet of a class-0 flow
    acks = []
    env.fb_listeners.append(lambda desc, reason, cycle: acks.append(env.model.time.now(cycle))
                            if desc.kind == FbType.ACK else None)
    count = 4000
    for index in range(count):
        flow = idle_class[index % len(idle_class)]
        end = SMALL_MTU * (index // len(idle_class) + 1)
        env.send_fb(pack_fb(FbType.ACK, flow, gen=env.model.flow(flow).gen, offset=end,
                            ts_echo=sent[(flow, end)], dest=0, path=0))
    await wait_for(env, lambda: len(acks) >= count, 3 * count, step=20)
    first, last = acks[0], acks[-1]
    during = class_rate(log, others, first, last)
    zero = class_rate(log, [0], first, last)
    figure("share_ack_cycles", last - first, f"{count} ACKs")
    figure("share_classes_1_to_3_during_acks", f"{during:.3f}",
           f">={SHARE_FLOOR * before:.3f}")
    figure("share_class_0_decisions_during_acks", f"{zero:.3f}", "0")
    if during < SHARE_FLOOR * before:
        env.scoreboard.error(f"classes 1 to 3 made {during:.3f} decisions per cycle while the "
                             f"ACKs woke class 0, {before:.3f} before, floor "
                             f"{SHARE_FLOOR} of it")
    env.finish()


@cocotb.test()
async def test_class_share_while_unreachable(dut):
    """Every path of a destination is down, and spray flows of class 0 to it pass without a
    decision (16 flows at UNREACH_RETRY 1, then 64 at UNREACH_RETRY 64), while 24 line-rate
    pull flows of classes 1 to 3 keep m_axis_tx busy: classes 1 to 3 keep their share by
    QUANTUM."""
    env, checker, host, probes = await path_bench(dut, seed=1309, budget=90000)
    await small_packet_classes(env)
    await env.regs.wr(PROBE_INTERVAL, 300)
    dest = 40
    others = [1, 2, 3]
    await env.regs.set_class(0, bdp=1 << 30)
    busy = await load_classes(env, others, 24, 512)
    phases = {1: list(range(700, 716)), 64: list(range(600, 664))}
    for flows in phases.values():
        for index, flow in enumerate(flows):
            await env.regs.setup(flow, mode=Mode.PULL, cls=0, policy=Policy.SPRAY,
                                 path=index % 16, dest=dest, rate=LINE_RATE)
    if await take_paths_down(env, checker, host, probes, dest, list(range(16)), 4,
                             900) is None:
        env.finish()
        return
    checker.allow_unseen_steps()

    # Passes that find no path up make no decision, so the flows of the destination
    # are never due
    unreachable = [flow for flows in phases.values() for flow in flows]

    def never_due(cycle):
        for flow in unreachable:
            env.model.flow(flow).sendable_since = None

    env.cycle_hooks.append(never_due)
    log = decision_log(env)
    for flow in busy:
        host.post(flow, 1 << 22)
    await ClockCycles(dut.clk, 500)

    for retry, flows in phases.items():
        start = env.now()
        await ClockCycles(dut.clk, 2000)
        before = class_rate(log, others, start, env.now())
        await env.regs.wr(UNREACH_RETRY, retry)
        for flow in flows:
            host.post(flow, 1 << 20)
        await ClockCycles(dut.clk, 200)
        start = env.now()
        await ClockCycles(dut.clk, 4000)
        during = class_rate(log, others, start, env.now())
        figure(f"share_classes_1_to_3_before_unreachable_{len(flows)}_flows", f"{before:.3f}")
        figure(f"share_classes_1_to_3_unreachable_{len(flows)}_flows_retry_{retry}",
               f"{during:.3f}", f">={SHARE_FLOOR * before:.3f}")
        if during < SHARE_FLOOR * before:
            env.scoreboard.error(f"classes 1 to 3 made {during:.3f} decisions per cycle while "
                                 f"{len(flows)} class-0 flows found no path (UNREACH_RETRY "
                                 f"{retry}), {before:.3f} before, floor {SHARE_FLOOR} of it")
        sent = [flow for flow in flows if env.model.flow(flow).decisions]
        if sent:
            env.scoreboard.error(f"flows {sent} of the unreachable destination sent data")
        for flow in flows:
            await env.regs.teardown(flow)
    env.finish()
