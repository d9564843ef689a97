import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bank_flows, bench, calibrate_time, rate_raw
from tb.desc import DecKind, FbType, Mode, pack_fb, seq_add
from tb.env import figure
from tb.timeouts import (FAIL_THRESHOLD, RESEND_LATE, Loss, checks_of, end_checks,
                         expect_checks, lateness, wait_for)
from tb.timer_model import CHECK_LATE, CHECK_SPACING

MTU = 4096
SCRATCH_FLOW = 0x3FF0
SCRATCH_CLASS = 7
PULL_CLASS = 1
SENDER_CLASS = 2
HYBRID_CLASS = 3
RTO_MIN = 2000
RTO_MAX = 16000
TIMER_CLASS = dict(rto_min=RTO_MIN, rto_max=RTO_MAX)
SENDER_CONFIG = dict(bdp=16 * MTU, target_delay=20000, md_shift=2, ai_rate=rate_raw(0.25),
                     ai_window=512, rate_max=rate_raw(150), rate_min=rate_raw(20),
                     window_max=32 * MTU, **TIMER_CLASS)


async def timer_bench(dut, seed, budget, **kwargs):
    env, datapath, rx, host = await bench(dut, seed=seed, budget=budget, **kwargs)
    env.model.timer.enabled = True
    # Every RTO with data in flight counts a failure of its path. No test here
    # reaches this many on one path, so no path goes down and no probe is sent.
    await env.regs.wr(FAIL_THRESHOLD, 15)
    env.model.timer.fail_threshold = 15
    # RTO_MIN comes down first, so that every write stays in range
    for cls in (PULL_CLASS, SENDER_CLASS, HYBRID_CLASS):
        await env.regs.set_class(cls, rto_min=RTO_MIN)
    await env.regs.set_class(PULL_CLASS, bdp=64 * MTU, **TIMER_CLASS)
    await env.regs.set_class(SENDER_CLASS, mode=Mode.SENDER, **SENDER_CONFIG)
    await env.regs.set_class(HYBRID_CLASS, mode=Mode.HYBRID, **SENDER_CONFIG)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=SCRATCH_CLASS)
    env.model.exact_event_time = True
    return env, datapath, rx, host, Loss(env, datapath)


@cocotb.test()
async def test_rto_lost_packets_pull(dut):
    """Pull flows lose every ACK until a timeout rewinds them; some get a late cumulative ACK."""
    env, datapath, rx, host, loss = await timer_bench(dut, seed=901, budget=80000)
    flows = [0x0210 + 5 * k for k in range(8)]
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=index, path=index,
                             rate=rate_raw(60))
    for flow in flows[:4]:
        loss.lose(flow, "ack")
    for flow in flows[4:6]:
        loss.lose(flow, "cumulative")
    for flow in flows:
        host.post(flow, 6 * MTU)
    await ClockCycles(dut.clk, 1200)

    # Out-of-range and duplicate ACKs are no progress and keep the deadline
    for flow in flows[:2]:
        state = env.model.flow(flow)
        env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=seq_add(state.snd_una,
                                                                             0x80000000)))
        env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_una))
    lost = flows[:6]
    if not await wait_for(env, lambda: all(loss.resends[f] for f in lost),
                          RTO_MIN + RESEND_LATE + 4000):
        missing = [f for f in lost if not loss.resends[f]]
        env.scoreboard.error(f"flows {missing} never resent after losing their ACKs")
    await end_checks(env, flows)
    expect_checks(env, lost, rewinds=1, resends=0)
    expect_checks(env, flows[6:], rewinds=0, resends=0)
    figure("rto_pull_latest_check", lateness(env, flows), CHECK_LATE)
    env.finish()


@cocotb.test()
async def test_rto_lost_packets_sender(dut):
    """Sender and hybrid flows time out: rewind, rate cut to RATE_MIN, window to one MTU."""
    env, datapath, rx, host, loss = await timer_bench(dut, seed=902, budget=90000)
    flows = [0x0330 + 3 * k for k in range(8)]
    for index, flow in enumerate(flows):
        cls = SENDER_CLASS if index % 2 == 0 else HYBRID_CLASS
        await env.regs.setup(flow, mode=Mode.CLASS, cls=cls, dest=index, path=index,
                             rate=rate_raw(80))
    lost = flows[:6]
    for flow in lost:
        loss.lose(flow, "hold")
    for flow in flows:
        host.post(flow, 6 * MTU)
    if not await wait_for(env, lambda: all(loss.resends[f] for f in lost),
                          RTO_MIN + RESEND_LATE + 6000):
        missing = [f for f in lost if not loss.resends[f]]
        env.scoreboard.error(f"flows {missing} never resent after losing their ACKs")
    # The cut is seen before any ACK of the resend. One late cumulative ACK then
    # ends the wait, with no pass in flight to meet it.
    for flow in lost:
        await env.regs.check_flow(flow)
    for flow in lost:
        state = env.model.flow(flow)
        loss.after.pop(flow, None)
        datapath.held.pop(flow, None)
        env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                            ts_echo=state.last_ts, dest=state.dest, path=state.path))
    await end_checks(env, flows)
    expect_checks(env, lost, rewinds=1, resends=0)
    expect_checks(env, flows[6:], rewinds=0, resends=0)
    figure("rto_sender_latest_check", lateness(env, flows), CHECK_LATE)
    env.finish()


@cocotb.test()
async def test_rto_backoff(dut):
    """A flow that never hears back times out again and again, its RTO doubling to RTO_MAX."""
    env, datapath, rx, host, loss = await timer_bench(dut, seed=903, budget=160000)
    flows = [0x0450, 0x0461]
    await env.regs.setup(flows[0], mode=Mode.PULL, cls=PULL_CLASS, dest=1, path=1,
                         rate=rate_raw(60))
    await env.regs.setup(flows[1], mode=Mode.CLASS, cls=HYBRID_CLASS, dest=2, path=2,
                         rate=rate_raw(60))
    for flow in flows:
        loss.lose(flow, "never")
        host.post(flow, MTU)
    timeouts = 5
    rtos = []
    for count in range(1, timeouts + 1):
        limit = RTO_MAX + RESEND_LATE + 4000
        if not await wait_for(env, lambda: all(len(loss.resends[f]) >= count for f in flows),
                              limit):
            env.scoreboard.error(f"timeout {count} not seen within {limit} cycles")
            break
        await ClockCycles(dut.clk, 100)
        result = await env.regs.check_flow(flows[0])
        rtos.append(result.fb.rto if result.fb is not None else None)
    expected = []
    rto = 0
    for _ in rtos:
        rto = min(2 * min(max(rto, RTO_MIN), RTO_MAX), RTO_MAX)
        expected.append(rto)
    if rtos != expected:
        env.scoreboard.error(f"rto after each timeout {rtos}, expected {expected}")
    figure("rto_backoff_sequence", "/".join(str(value) for value in rtos))
    gaps = [b[0] - a[0] for a, b in zip(loss.resends[flows[0]], loss.resends[flows[0]][1:])]
    figure("rto_backoff_gaps", "/".join(str(gap) for gap in gaps))
    # A late cumulative ACK ends the wait
    for flow in flows:
        state = env.model.flow(flow)
        loss.after.pop(flow, None)
        datapath.held.pop(flow, None)
        env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                            ts_echo=state.last_ts, dest=state.dest, path=state.path))
    await end_checks(env, flows)
    env.finish()


@cocotb.test()
async def test_disarm_race(dut):
    """DR1: idle flows post again around their old deadline, and the new packet is lost.

    The check of the old deadline may find the flow idle and disarm it while
    the new send arms it. The new deadline must survive, so every flow still
    times out and resends.
    """
    env, datapath, rx, host, loss = await timer_bench(dut, seed=904, budget=90000)
    flows = [0x0500 + 17 * k for k in range(48)]
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=index % 16,
                             path=index % 16, rate=rate_raw(100))
    for flow in flows:
        host.post(flow, MTU)
    if not await wait_for(env, lambda: all(env.model.flow(f).snd_una == MTU for f in flows),
                          4000):
        env.scoreboard.error("first packets not acknowledged")
    model = env.model
    span = CHECK_LATE + 2000
    for index, flow in enumerate(flows):
        state = model.flow(flow)
        deadline = state.last_prog_hi + RTO_MIN
        when = deadline - 1500 + index * span // len(flows)
        delay = max(1, when - env.now())

        def post(flow=flow):
            loss.lose(flow, "ack")
            host.post(flow, MTU)

        env.after(delay, post)
    if not await wait_for(env, lambda: all(loss.resends.get(f) for f in flows),
                          span + 2 * RTO_MIN + RESEND_LATE + 4000):
        missing = [f for f in flows if not loss.resends.get(f)]
        env.scoreboard.error(f"flows {missing} lost their timer and never resent")
    await end_checks(env, flows)
    expect_checks(env, flows, rewinds=1, resends=0)
    env.finish()


INCAST_FLOWS = 512
# A flow's first check, and the check that its refreshed timer brings after the
# resend is acknowledged, which disarms it but still takes an issue slot
CHECKS_PER_FLOW = 2


async def incast(dut, seed, loaded):
    # Under load the checks are taken one per 256 cycles, which the budget allows for
    budget = 120000 + (CHECK_SPACING * CHECKS_PER_FLOW * INCAST_FLOWS if loaded else 0)
    env, datapath, rx, host, loss = await timer_bench(dut, seed=seed, budget=budget,
                                                     tx_stall=0.0, grant_stall=0.0)
    flows = list(range(0x1000, 0x1000 + INCAST_FLOWS))
    # One destination per flow, so that the failures spread over the path table
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=index, path=index % 16,
                             rate=rate_raw(150))
    busy = 0x2000
    load = {"on": False, "beats": 0}
    if loaded:
        await env.regs.setup(busy, mode=Mode.PULL, cls=0, dest=600, path=0, rate=rate_raw(10))
        gen = env.model.flow(busy).gen
        word = pack_fb(FbType.GRANT, busy, gen=gen, offset=0)

        # Duplicate GRANTs keep the feedback port busy on every cycle
        def offer(cycle):
            if load["on"] and env.fb_source.count() < 4:
                env.send_fb(word)
                load["beats"] += 1

        env.cycle_hooks.append(offer)
    for flow in flows:
        loss.lose(flow, "ack")
        host.post(flow, MTU)
    if not await wait_for(env, lambda: all(env.model.flow(f).snd_max == MTU for f in flows),
                          4000, step=64):
        env.scoreboard.error("packets not sent")
    # The load runs while the checks come due. Each check may wait for the
    # checks issued ahead of it.
    load["on"] = loaded
    limit = RTO_MIN + RESEND_LATE + CHECK_SPACING * CHECKS_PER_FLOW * len(flows) + 8000
    if not await wait_for(env, lambda: all(loss.resends[f] for f in flows), limit, step=64):
        missing = [f for f in flows if not loss.resends[f]]
        timers = [env.model.flow(f).timer for f in missing[:4]]
        taken = [timer.checks[-1:] if timer else None for timer in timers]
        windows = [timer.window if timer else None for timer in timers]
        env.scoreboard.error(f"{len(missing)} flows never resent by {env.now()}, first "
                             f"{missing[:4]}, with the checks the model took as due {taken} "
                             f"and the next windows {windows}")
    load["on"] = False
    await end_checks(env, flows[:16] + ([busy] if loaded else []))
    expect_checks(env, flows, rewinds=1, resends=0)
    times = sorted(ts for f in flows for ts, _ in loss.resends[f])
    if times:
        figure("incast_resend_spread", times[-1] - times[0])
    bound = CHECK_LATE + (CHECK_SPACING * (CHECKS_PER_FLOW * len(flows) - 1) if loaded else 0)
    figure("incast_latest_check", lateness(env, flows), bound)
    if loaded:
        figure("incast_background_beats", load["beats"])
    return env


@cocotb.test()
async def test_incast_timeouts(dut):
    """DR8: 512 flows lose their packets together; each times out once, inside its window."""
    env = await incast(dut, 905, loaded=False)
    env.finish()


@cocotb.test()
async def test_incast_timeouts_loaded(dut):
    """DR8 with the feedback port busy on every cycle, so that checks get few issue slots."""
    env = await incast(dut, 911, loaded=True)
    env.finish()


@cocotb.test()
async def test_rts_resend(dut):
    """Pull flows whose RTS or final grant is lost send the RTS again after a timeout."""
    env, datapath, rx, host, loss = await timer_bench(dut, seed=906, budget=90000,
                                                     receiver=False)
    await env.regs.set_class(PULL_CLASS, bdp=2 * MTU)
    lost_rts, lost_grant = 0x0610, 0x0623
    flows = [lost_rts, lost_grant]
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=index, path=index,
                             rate=rate_raw(100))
    rts = {flow: [] for flow in flows}

    def listen(dec, ts, state):
        if dec.flow in rts and dec.kind == DecKind.RTS:
            rts[dec.flow].append((ts, dec.demand))

    env.scoreboard.listeners.append(listen)
    # The window's data announces its demand. A POST while that data is in
    # flight opens no window and needs an RTS.
    for flow in flows:
        datapath.hold(flow)
        host.post(flow, 2 * MTU)
    if not await wait_for(env, lambda: all(env.model.flow(f).snd_max == 2 * MTU
                                           for f in flows), 3000):
        env.scoreboard.error("window packets not sent")
    for flow in flows:
        host.post_to(flow, 5 * MTU)
    await ClockCycles(dut.clk, 100)
    for flow in flows:
        datapath.release(flow)
    if not await wait_for(env, lambda: all(rts[f] for f in flows), 3000):
        env.scoreboard.error("no first RTS")
    # The receiver grants all but the last packet of one flow
    state = env.model.flow(lost_grant)
    env.send_fb(pack_fb(FbType.GRANT, lost_grant, gen=state.gen, offset=4 * MTU))
    limit = 2 * RTO_MAX + 2 * RESEND_LATE + 8000
    if not await wait_for(env, lambda: all(len(rts[f]) >= 3 for f in flows), limit):
        env.scoreboard.error(f"RTS not resent twice within {limit} cycles: {rts}")
    for flow in flows:
        demands = {demand for _, demand in rts[flow]}
        if demands != {5 * MTU}:
            env.scoreboard.error(f"flow {flow}: RTS demands {sorted(demands)}, expected 5 MTU")
        await env.regs.check_flow(flow)
    await env.model.timer.check_counters(env)
    figure("rts_resend_times", "/".join(str(ts - rts[lost_rts][0][0])
                                        for ts, _ in rts[lost_rts][1:]))
    for flow in flows:
        state = env.model.flow(flow)
        env.send_fb(pack_fb(FbType.GRANT, flow, gen=state.gen, offset=5 * MTU))
    await end_checks(env, flows)
    rewinds, resends = checks_of(env, lost_rts)
    if resends < 2 or rewinds:
        env.scoreboard.error(f"flow {lost_rts}: {resends} RTS resends and {rewinds} rewinds")
    env.finish()


@cocotb.test()
async def test_rto_mode_change(dut):
    """Flows that lost packets change mode before their timeout, beside flows under traffic."""
    env, datapath, rx, host, loss = await timer_bench(dut, seed=907, budget=90000)
    flows = [0x0700 + 9 * k for k in range(12)]
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.SENDER, cls=SENDER_CLASS, dest=index, path=index,
                             rate=rate_raw(60))
    lost = flows[:6]
    for flow in lost:
        loss.lose(flow, "ack")
    for flow in flows:
        host.post(flow, 8 * MTU)
    await ClockCycles(dut.clk, 600)
    modes = [Mode.PULL, Mode.HYBRID, Mode.CLASS]
    for index, flow in enumerate(flows):
        await env.regs.modify(flow, mode=modes[index % 3], cls=SENDER_CLASS, path=index,
                              rate=rate_raw(40))
    for flow in flows[6:]:
        host.post(flow, 4 * MTU)
    if not await wait_for(env, lambda: all(loss.resends[f] for f in lost),
                          RTO_MIN + RESEND_LATE + 6000):
        missing = [f for f in lost if not loss.resends[f]]
        env.scoreboard.error(f"flows {missing} never resent after the mode change")
    await end_checks(env, flows)
    expect_checks(env, lost, rewinds=1, resends=0)
    env.finish()


async def wrap_run(dut, seed, wrap):
    """Lost packets sent shortly before a wrap, so that their deadlines lie after it."""
    env, datapath, rx, host, loss = await timer_bench(dut, seed=seed, budget=100000,
                                                     time_value=wrap - 40000)
    await env.idle(wrap - 2500 - env.now())
    flows = [0x0800, 0x0813, 0x0826]
    for index, flow in enumerate(flows):
        cls = (PULL_CLASS, SENDER_CLASS, HYBRID_CLASS)[index]
        await env.regs.setup(flow, mode=Mode.CLASS, cls=cls, dest=index, path=index,
                             rate=rate_raw(60))
    for flow in flows:
        loss.lose(flow, "ack")
        host.post(flow, 3 * MTU)
    if not await wait_for(env, lambda: all(loss.resends[f] for f in flows),
                          RTO_MIN + RESEND_LATE + 6000):
        missing = [f for f in flows if not loss.resends[f]]
        env.scoreboard.error(f"flows {missing} never resent across the wrap")
    sent = min(ts for f in flows for ts, _ in loss.resends[f]) if all(
        loss.resends[f] for f in flows) else None
    figure("rto_wrap_first_resend_after_wrap", None if sent is None else sent - wrap)
    await end_checks(env, flows)
    expect_checks(env, flows, rewinds=1, resends=0)
    return env


@cocotb.test()
async def test_rto_stored_time_wrap_32(dut):
    """The deadline lies across the wrap of the 32-bit stored times."""
    env = await wrap_run(dut, 908, 7 << 32)
    env.finish()


@cocotb.test()
async def test_rto_time_base_wrap_64(dut):
    """The deadline lies across the wrap of the 64-bit time base."""
    env = await wrap_run(dut, 909, 1 << 64)
    env.finish()


@cocotb.test()
async def test_timer_counters(dut):
    """RTO and RTS-resent counters, and RTO events by class and path, against the model."""
    env, datapath, rx, host, loss = await timer_bench(dut, seed=910, budget=80000,
                                                     receiver=False)
    for cls in (PULL_CLASS, HYBRID_CLASS):
        await env.regs.set_class(cls, bdp=2 * MTU)
    flows = [0x0900 + 11 * k for k in range(9)]
    classes = (PULL_CLASS, SENDER_CLASS, HYBRID_CLASS)
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.CLASS, cls=classes[index % 3], dest=index,
                             path=(3 * index) % 16, rate=rate_raw(80))
    lost = flows[:6]
    for flow in lost:
        loss.lose(flow, "ack")
    for flow in flows:
        host.post(flow, 2 * MTU)
    if not await wait_for(env, lambda: all(env.model.flow(f).snd_una == 2 * MTU
                                           for f in flows[6:]), 3000):
        env.scoreboard.error("packets of the flows without loss not acknowledged")

    # Demand beyond the window of the pull and hybrid flows, with no receiver
    rts_flows = [flow for flow in flows[6:]
                 if env.model.flow_mode(env.model.flow(flow)) != Mode.SENDER]
    for flow in rts_flows:
        host.post_to(flow, 4 * MTU + 5)
    if not await wait_for(env, lambda: all(loss.resends[f] for f in lost)
                          and all(checks_of(env, f)[1] for f in rts_flows),
                          RTO_MIN + RESEND_LATE + 8000):
        late = [(f, checks_of(env, f), env.model.flow(f).timer.window) for f in lost + rts_flows]
        env.scoreboard.error(f"not every flow timed out by {env.now()}: {late}")
    rto, resent = await env.model.timer.check_counters(env, wired=True)
    await env.model.timer.check_split_counters(env, wired=True)
    figure("timer_counters_rto", rto, len(lost))
    figure("timer_counters_rts_resent", resent, f">={len(rts_flows)}")
    for flow in rts_flows:
        state = env.model.flow(flow)
        env.send_fb(pack_fb(FbType.GRANT, flow, gen=state.gen, offset=state.post_end))
    await end_checks(env, flows)
    await env.model.timer.check_counters(env, wired=True)
    await env.model.timer.check_split_counters(env, wired=True)
    env.finish()


@cocotb.test()
async def test_rto_wakes_with_data_in_flight(dut):
    """A pull flow whose data is lost keeps getting POSTs and small GRANTs.

    Each wake runs an uncredited pass or an RTS. With data in flight these do
    not arm the timer, so the RTO still comes from the last progress.
    """
    env, datapath, rx, host, loss = await timer_bench(dut, seed=912, budget=80000,
                                                     receiver=False)
    await env.regs.set_class(PULL_CLASS, bdp=2 * MTU)
    flow = 0x0A10
    await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=3, path=3,
                         rate=rate_raw(100))
    state = env.model.flow(flow)
    loss.lose(flow, "ack")
    host.post(flow, 2 * MTU)
    if not await wait_for(env, lambda: state.snd_max == 2 * MTU, 2000):
        env.scoreboard.error("window packets not sent")
    sent = env.now()
    wakes = 0
    while not loss.resends[flow] and env.now() - sent < RTO_MIN + RESEND_LATE + 2000:
        if wakes % 2 == 0:
            host.post(flow, 1000)
        elif wakes < 20:
            env.send_fb(pack_fb(FbType.GRANT, flow, gen=state.gen,
                                offset=seq_add(state.grant_end, 100)))
        wakes += 1
        await ClockCycles(dut.clk, 250)
    if not loss.resends[flow]:
        env.scoreboard.error(f"no resend after {wakes} wakes: check {state.timer.window}")
    else:
        figure("rto_wakes_resend_after_send", loss.resends[flow][0][0] - sent,
               f"{RTO_MIN} to {RTO_MIN + RESEND_LATE}")
    figure("rto_wakes_offered", wakes)
    await ClockCycles(dut.clk, 2000)
    env.send_fb(pack_fb(FbType.GRANT, flow, gen=state.gen, offset=state.post_end))
    await end_checks(env, [flow])
    rewinds, _ = checks_of(env, flow)
    if rewinds != 1:
        env.scoreboard.error(f"{rewinds} RTO rewinds, expected 1")
    env.finish()


@cocotb.test()
async def test_refresh_storm_one_bank(dut):
    """ACKs of 48 flows of one timer bank arrive in runs of 16 on consecutive cycles.

    Each flow then loses its last packet. The refreshes exceed what the bank
    takes, so some are skipped and older deadlines fire early. Every flow must
    still time out once, inside the window that its last progress sets.
    """
    env, datapath, rx, host, loss = await timer_bench(dut, seed=913, budget=80000,
                                                     tx_stall=0.0)
    flows = bank_flows(5, 48, start=0x0400)
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=index, path=index % 16,
                             rate=rate_raw(150))
    for flow in flows:
        loss.lose(flow, "ack")
        host.post(flow, 3 * MTU)
    if not await wait_for(env, lambda: all(env.model.flow(f).snd_max == 3 * MTU for f in flows),
                          4000):
        env.scoreboard.error("packets not sent")
    # Runs of 16 ACKs of distinct flows on consecutive cycles, the longest run
    # of one context bank that keeps the feedback latency bound
    for offset in (MTU, 2 * MTU):
        for start in range(0, len(flows), 16):
            for flow in flows[start:start + 16]:
                state = env.model.flow(flow)
                env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=offset,
                                    ts_echo=state.last_ts, dest=state.dest, path=state.path))
            await ClockCycles(dut.clk, 48)
    if not await wait_for(env, lambda: all(loss.resends[f] for f in flows),
                          RTO_MIN + RESEND_LATE + 6000, step=64):
        missing = [f for f in flows if not loss.resends[f]]
        env.scoreboard.error(f"{len(missing)} flows never resent, first {missing[:4]}")
    await end_checks(env, flows)
    expect_checks(env, flows, rewinds=1, resends=0)
    figure("storm_latest_check", lateness(env, flows), CHECK_LATE)
    env.finish()


@cocotb.test()
async def test_rto_teardown(dut):
    """Flows torn down with data in flight never time out, and set up again they time out once.

    A check of a torn-down flow finds it invalid and disarms it. Flows set up
    again before their old deadline either send at once, which moves the
    deadline, or stay idle until the old check has found the new generation
    with nothing sent (TX of the old generation) and disarmed it.
    """
    env, datapath, rx, host, loss = await timer_bench(dut, seed=914, budget=90000)
    flows = [0x0B00 + 13 * k for k in range(8)]
    left, moved, idle = flows[:4], flows[4:6], flows[6:]

    async def setup(group):
        for flow in group:
            index = flows.index(flow)
            await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=index, path=index,
                                 rate=rate_raw(100))

    def send(group):
        for flow in group:
            loss.lose(flow, "ack")
            host.post(flow, MTU)

    await setup(flows)
    send(flows)
    if not await wait_for(env, lambda: all(env.model.flow(f).snd_max == MTU for f in flows),
                          2000):
        env.scoreboard.error("packets not sent")
    await ClockCycles(dut.clk, RTO_MIN // 4)
    for flow in flows:
        await env.regs.teardown(flow)

    # The ACKs of the old generation arrive after the new SETUP and are dropped as Gen
    await setup(moved + idle)
    for flow in moved + idle:
        datapath.release(flow)
    send(moved)
    await ClockCycles(dut.clk, RTO_MIN + RESEND_LATE + 2000)
    stale = [flow for flow in left + idle if loss.resends[flow]]
    if stale:
        env.scoreboard.error(f"flows {stale} resent data of a torn-down generation")
    await env.model.timer.check_counters(env)

    await setup(left)
    for flow in left:
        datapath.release(flow)
    send(left + idle)
    if not await wait_for(env, lambda: all(loss.resends[f] for f in flows),
                          RTO_MIN + RESEND_LATE + 4000):
        missing = [f for f in flows if not loss.resends[f]]
        env.scoreboard.error(f"flows {missing} never resent after their new SETUP")
    await end_checks(env, flows)
    expect_checks(env, flows, rewinds=1, resends=0)
    env.finish()


@cocotb.test()
async def test_check_with_cut_packet(dut):
    """A pull flow paced far beyond its RTO meets its checks with a packet cut at grant_end.

    The first packet of a 6,000-byte unscheduled window is acknowledged, so
    the rest of the window is less than a packet. The flow is credited for
    that cut packet but waits 16,384 cycles for it, so its checks find
    nothing in flight and a backlog whose credit the check's own test
    decides. The model judges whether each check resends the RTS, and every
    decision that follows.
    """
    env, datapath, rx, host, loss = await timer_bench(dut, seed=915, budget=90000,
                                                     receiver=False)
    await env.regs.set_class(PULL_CLASS, bdp=6000)
    flow = 0x0C10
    await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=5, path=5,
                         rate=rate_raw(0.25))
    state = env.model.flow(flow)
    host.post(flow, 4 * MTU)
    if not await wait_for(env, lambda: state.snd_una == MTU, 2000):
        env.scoreboard.error("first packet not acknowledged")
    if not await wait_for(env, lambda: state.snd_una == 6000, 16 * MTU + RESEND_LATE):
        env.scoreboard.error(f"cut packet not sent and acknowledged (snd_max {state.snd_max})")
    await ClockCycles(dut.clk, RTO_MIN + RESEND_LATE)
    await env.regs.check_flow(flow)
    _, resent = await env.model.timer.check_counters(env)
    figure("cut_packet_rts_resent_counter", resent)

    # The rest is granted and sent at a higher rate
    env.send_fb(pack_fb(FbType.GRANT, flow, gen=state.gen, offset=state.post_end))
    await env.regs.modify(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=5, path=5,
                          rate=rate_raw(50))
    await end_checks(env, [flow])
    rewinds, _ = checks_of(env, flow)
    if rewinds:
        env.scoreboard.error(f"{rewinds} RTO rewinds with every packet acknowledged")
    env.finish()
