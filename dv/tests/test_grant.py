import random

import cocotb
from cocotb.triggers import ClockCycles

from tb import cover
from tb.desc import GRANT_DESC, CmdOp
from tb.env import Env, figure
from tb.regs import Regs
from tb.rx_model import (CNT_GRANTS, CNT_RX_DROPS, CNT_WRITEOFF, DOWNLINK_RATE_RESET,
                         FRAC, GRANT_INTERVAL_RESET, SLOTS_PER_CLASS, RxDatapath, RxModel,
                         bucket_of, rts_word, rx_prog_word)

RCC_BUILD = "layout"

# Every sender may take half the downlink, so eight active senders oversubscribe it.
GRANT_INTERVAL = 2 * GRANT_INTERVAL_RESET
DOWNLINK_RATE = DOWNLINK_RATE_RESET / FRAC
RATE_TOLERANCE = 0.02
# Cycles from an RTS transfer until the scheduler has acted on it
RTS_LATENCY = 64
COUNTER_LAG = 4


async def start(dut, seed, budget):
    env = Env(dut, seed=seed, tx_stall=0.0, grant_stall=0.0, cycle_budget=budget)
    await env.start()
    rx = RxModel(env)
    return env, rx


async def rx_command(env, rx, op, flow, cls=0, expect=None):
    if op == CmdOp.RX_SETUP:
        want = rx.expect_setup(flow, cls)
    else:
        want = rx.expect_teardown(flow)
    if expect is not None and expect != want:
        env.scoreboard.error(f"test plan expects error {expect} for {op.name} of flow {flow}, "
                             f"model says {want}")
    result = await env.regs.command(op, flow, cls=cls, check=False)
    if result.error != want:
        env.scoreboard.error(f"{op.name} of flow {flow}: error {result.error}, expected {want}")
    return result


async def wait_until(env, predicate, limit, step=100, what="condition", required=True):
    start = env.cycle
    while not predicate():
        if env.cycle - start > limit:
            if required:
                env.scoreboard.error(f"{what} not reached within {limit} cycles")
            return False
        await ClockCycles(env.dut.clk, step)
    return True


async def check_counters(env, rx, writeoff=None):
    regs = env.regs
    # Grants may still be leaving, so the counter is compared with the port's
    # count before and after the read. A counter moves two cycles after its
    # event, so grants that left in the last COUNTER_LAG cycles may not count yet.
    recent = sum(1 for cycle, _ in env.grants if cycle > env.cycle - COUNTER_LAG)
    before = rx.grants_seen - recent
    grants = await regs.read64(CNT_GRANTS)
    if not before <= grants <= rx.grants_seen:
        env.scoreboard.error(f"grants counter {grants}, {before} to {rx.grants_seen} grants "
                             f"left the port during the read")
    written = await regs.read64(CNT_WRITEOFF)
    want = rx.writeoff_bytes if writeoff is None else writeoff
    if written != want:
        env.scoreboard.error(f"write-off counter {written}, expected {want}")
    drops = await regs.read64(CNT_RX_DROPS)
    return grants, written, drops


def finish(env, rx):
    env.log.info("grants %d, bytes %d, worst token-bucket excess %.1f bytes, most senders "
                 "with outstanding bytes per class %s", rx.grants_seen, rx.grant_bytes,
                 rx.bucket_worst / FRAC, rx.max_outstanding_senders)
    env.finish()


@cocotb.test()
async def test_incast_many_senders(dut):
    """Three hundred senders of one class: slots, pacing, downlink rate, FIFO promotion."""
    env, rx = await start(dut, seed=101, budget=100000)
    rng = random.Random(env.seed)
    await rx.configure(grant_interval=GRANT_INTERVAL)
    cls = 0
    demand = 16384
    senders = list(range(16, 316))
    gens = {flow: rng.randint(1, 255) for flow in senders}
    setup_start = env.cycle
    for flow in senders:
        await rx_command(env, rx, CmdOp.RX_SETUP, flow, cls)
    figure("rx_setup_cycles_per_command", f"{(env.cycle - setup_start) / len(senders):.1f}")
    datapath = RxDatapath(env, rx, delay=(40, 120))
    datapath.enabled = set(senders)

    # FIFO promotion: senders of one bucket are promoted in RTS order, and at most
    # eight promoted senders can still be waiting for their first grant.
    def fifo_check(cycle, state, length):
        if state.first_grant != cycle or len(state.grants) != 1:
            return
        behind = sum(1 for flow in senders
                     if rx.entry(flow).rts_order is not None
                     and rx.entry(flow).rts_order < state.rts_order
                     and rx.entry(flow).first_grant is None)
        if behind >= SLOTS_PER_CLASS:
            env.scoreboard.error(f"flow {state.flow} granted first while {behind} senders "
                                 f"with earlier RTS of the same bucket wait")
    rx.grant_listeners.append(fifo_check)

    for flow in senders:
        env.send_fb(rts_word(flow, gens[flow], demand))
    total = demand * len(senders)
    await wait_until(env, lambda: all(rx.entry(f).received_end == demand for f in senders),
                     60000, what="delivery of every sender's demand")
    await ClockCycles(dut.clk, 200)
    rx.check_drained(senders)

    # Rate over the middle 80% of the bytes, where demand exceeds the downlink
    cumulative = 0
    marks = {}
    for cycle, _, length in rx.grant_log:
        cumulative += length
        for share in (0.1, 0.9):
            if share not in marks and cumulative >= share * total:
                marks[share] = cycle
    if len(marks) == 2 and marks[0.9] > marks[0.1]:
        rate = 0.8 * total / (marks[0.9] - marks[0.1])
        figure("incast_grant_rate_bytes_per_cycle", f"{rate:.2f}",
               f"target {DOWNLINK_RATE:.2f} -{RATE_TOLERANCE:.0%}")
        if rate < DOWNLINK_RATE * (1 - RATE_TOLERANCE):
            env.scoreboard.error(f"aggregate grant rate {rate:.2f} bytes per cycle, downlink "
                                 f"{DOWNLINK_RATE:.2f}")
    else:
        env.scoreboard.error("too few grants to measure the rate")
    figure("incast_max_senders_outstanding", rx.max_outstanding_senders[cls], "limit 8")
    figure("incast_token_bucket_worst_excess_bytes", f"{rx.bucket_worst / FRAC:.1f}",
           "limit DOWNLINK_BURST 8192")
    _, _, drops = await check_counters(env, rx)
    if drops != rx.rx_drops:
        env.scoreboard.error(f"receive-side drops {drops}, expected {rx.rx_drops}")
    finish(env, rx)


@cocotb.test()
async def test_srpt_promotion(dut):
    """Freed slots go to the best bucket first, FIFO within a bucket."""
    env, rx = await start(dut, seed=202, budget=40000)
    await rx.configure(grant_interval=GRANT_INTERVAL)
    # An MTU that does not divide the demands gives short last grants
    await env.regs.set_mtu(1500)
    rx.mtu = 1500
    cls = 1
    hogs = list(range(100, 108))
    waiting = list(range(200, 210))
    gone = 210
    for flow in hogs + waiting + [gone]:
        await rx_command(env, rx, CmdOp.RX_SETUP, flow, cls)
    datapath = RxDatapath(env, rx, delay=(40, 120))
    datapath.enabled = set(hogs + waiting)
    for flow in hogs + waiting:
        datapath.hold(flow)

    for flow in hogs:
        env.send_fb(rts_word(flow, 7, 8192))
    await wait_until(env, lambda: all(rx.entry(f).granted_end == 8192 for f in hogs), 3000,
                     what="full grant of the eight first senders")

    # Buckets 14, 11, 13, 9, 12, 11, 9, 14, 13, 10 in RTS order
    demands = [20000, 3000, 9000, 700, 5000, 3500, 600, 30000, 10000, 1500]
    for flow, demand in zip(waiting, demands):
        env.send_fb(rts_word(flow, 9, demand))
        await ClockCycles(dut.clk, 20)
    # The best waiting sender leaves before a slot frees, so its node is skipped
    env.send_fb(rts_word(gone, 9, 100))
    await ClockCycles(dut.clk, 20)
    await rx_command(env, rx, CmdOp.RX_TEARDOWN, gone, cls)
    await ClockCycles(dut.clk, 300)
    early = [f for f in waiting if rx.entry(f).first_grant is not None]
    if early:
        env.scoreboard.error(f"senders {early} granted while every slot was held")
    ranked = sorted(waiting, key=lambda f: (bucket_of(rx.entry(f).demand_end),
                                            rx.entry(f).rts_order))

    order = []
    for hog in hogs:
        datapath.release(hog)
        await ClockCycles(dut.clk, 400)
        new = sorted((rx.entry(f).first_grant, f) for f in waiting
                     if rx.entry(f).first_grant is not None and f not in order)
        if len(new) != 1:
            env.scoreboard.error(f"release of sender {hog}: {len(new)} senders promoted "
                                 f"({[f for _, f in new]}), expected one")
        order.extend(f for _, f in new)
    env.log.info("promotion order %s, expected %s", order, ranked[:len(hogs)])
    figure("srpt_promotions_in_order",
           sum(1 for a, b in zip(order, ranked) if a == b), f"of {len(hogs)}")
    if order != ranked[:len(hogs)]:
        env.scoreboard.error(f"promotion order {order}, expected {ranked[:len(hogs)]} "
                             f"(buckets {[bucket_of(rx.entry(f).demand_end) for f in order]})")

    for flow in waiting:
        datapath.release(flow)
    await wait_until(env, lambda: all(rx.entry(f).received_end == rx.entry(f).demand_end
                                      for f in hogs + waiting), 8000,
                     what="delivery of every demand")
    rx.check_drained(hogs + waiting)
    await check_counters(env, rx)
    finish(env, rx)


@cocotb.test()
async def test_demotion_keeps_slot(dut):
    """A shorter newcomer demotes the worst active sender, which keeps its slot until received."""
    env, rx = await start(dut, seed=303, budget=40000)
    await rx.configure(grant_interval=GRANT_INTERVAL)
    cls = 2
    # Each active sender holds two grants and then waits on GRANT_LIMIT, so all
    # eight hold outstanding bytes, in buckets 14 to 21 after those grants.
    await rx.configure_class(cls, grant_limit=8192)
    actives = list(range(300, 308))
    newcomer = 320
    demands = {flow: 8192 + (1 << (14 + index)) for index, flow in enumerate(actives)}
    worst = actives[-1]
    for flow in actives + [newcomer]:
        await rx_command(env, rx, CmdOp.RX_SETUP, flow, cls)
    datapath = RxDatapath(env, rx, delay=(40, 120))
    datapath.enabled = set(actives + [newcomer])
    for flow in actives:
        datapath.hold(flow)
    for flow in actives:
        env.send_fb(rts_word(flow, 3, demands[flow]))
    await wait_until(env, lambda: all(rx.entry(f).granted_end == 8192 for f in actives), 3000,
                     step=20, what="two grants for each active sender")

    env.send_fb(rts_word(newcomer, 5, 8192))
    await ClockCycles(dut.clk, 300)
    if rx.entry(newcomer).first_grant is not None:
        env.scoreboard.error("newcomer granted while every active sender held outstanding "
                             "bytes")

    # A sender that was not demoted gets its bytes received and goes on granting
    kept = actives[0]
    kept_release = env.cycle
    datapath.release(kept)
    datapath.hold(kept)
    await ClockCycles(dut.clk, 400)
    for flow in (kept, worst, newcomer):
        env.log.info("release of %d at %d: flow %d rts %s grants %s received %d", kept,
                     kept_release, flow, rx.entry(flow).rts_cycle, rx.entry(flow).grants,
                     rx.entry(flow).received_end)
    if rx.entry(newcomer).first_grant is not None:
        env.scoreboard.error(f"newcomer promoted when sender {kept} (bucket 14), not the "
                             f"worst sender {worst} (bucket 21), had its bytes received")
    if rx.entry(kept).granted_end == 8192:
        env.scoreboard.error(f"sender {kept} got no grant after its bytes were received")

    # The demoted sender gets no grant after its bytes are received, and its slot
    # goes to the newcomer
    victim_grants = len(rx.entry(worst).grants)
    datapath.release(worst)
    release_cycle = env.cycle
    ok = await wait_until(env, lambda: rx.entry(newcomer).first_grant is not None, 1000,
                          step=10, what="newcomer grant after the demoted sender drained")
    if ok:
        figure("demotion_promotion_cycles_after_release",
               rx.entry(newcomer).first_grant - release_cycle)
    await wait_until(env, lambda: rx.entry(newcomer).received_end == 8192, 1000,
                     what="newcomer delivery")
    if len(rx.entry(worst).grants) != victim_grants and \
            rx.entry(worst).grants[victim_grants][0] < rx.entry(newcomer).first_grant:
        env.scoreboard.error(f"demoted sender {worst} granted before the newcomer took its "
                             f"slot")

    # With the newcomer done the demoted sender gets a slot back
    before = len(rx.entry(worst).grants)
    resumed = await wait_until(env, lambda: len(rx.entry(worst).grants) > before, 1500,
                               step=20, required=False)
    figure("demotion_needed_rts_resend", int(not resumed))
    if not resumed:
        env.log.warning("demoted sender %d was not listed again; resending its RTS", worst)
        env.send_fb(rts_word(worst, 3, demands[worst]))
        await wait_until(env, lambda: len(rx.entry(worst).grants) > before, 1500,
                         what="grants to the demoted sender after its RTS resend")
    for flow in actives:
        datapath.release(flow)
    await wait_until(env, lambda: all(rx.entry(f).received_end == demands[f]
                                      for f in actives[:4]), 20000,
                     what="delivery of the four shortest active demands")
    figure("demotion_max_senders_outstanding", rx.max_outstanding_senders[cls], "limit 8")
    await check_counters(env, rx)
    finish(env, rx)


@cocotb.test()
async def test_grant_timeout(dut):
    """Unreceived grant bytes are written off after GRANT_TIMEOUT and counted."""
    env, rx = await start(dut, seed=404, budget=40000)
    await rx.configure(grant_interval=GRANT_INTERVAL)
    cls = 3
    timeout = 3000
    await rx.configure_class(cls, grant_limit=4096, grant_timeout=timeout)
    silent, steady = 400, 401
    for flow in (silent, steady):
        await rx_command(env, rx, CmdOp.RX_SETUP, flow, cls)
    datapath = RxDatapath(env, rx, delay=(40, 120))
    datapath.enabled = {steady}
    env.send_fb(rts_word(steady, 11, 40960))
    env.send_fb(rts_word(silent, 12, 40960))

    await wait_until(env, lambda: rx.entry(silent).granted_end == 4096, 1000, step=5,
                     what="first grant to the silent sender")
    await ClockCycles(dut.clk, 100)
    env.send_fb(rx_prog_word(silent, 12, 2048))
    await wait_until(env, lambda: rx.entry(silent).granted_end == 8192, 1000, step=5,
                     what="second grant to the silent sender")
    await ClockCycles(dut.clk, 300)
    state = rx.entry(silent)
    if state.granted_end != 8192:
        env.scoreboard.error(f"silent sender granted to {state.granted_end}, limit holds it "
                             f"at 8192")
    last_event = state.last_grant_cycle
    await ClockCycles(dut.clk, max(0, last_event + timeout - 400 - env.cycle))

    seen_cycle = None
    while env.cycle < last_event + timeout + 4096 + 1000:
        value = await env.regs.read64(CNT_WRITEOFF)
        if value:
            seen_cycle = env.cycle
            if value != 6144:
                env.scoreboard.error(f"write-off counter {value}, expected 6144 bytes")
            break
        await ClockCycles(dut.clk, 50)
    if seen_cycle is None:
        env.scoreboard.error(f"no write-off within {timeout + 4096} cycles of the last grant")
    else:
        figure("writeoff_after_cycles", seen_cycle - last_event, f"timeout {timeout}")
        if seen_cycle < last_event + timeout:
            env.scoreboard.error(f"write-off seen {seen_cycle - last_event} cycles after the "
                                 f"last grant, timeout {timeout}")
        rx.write_off(silent)
        if state.granted_end != 2048:
            env.scoreboard.error("model write-off did not return granted_end to 2048")
        before = len(state.grants)
        await ClockCycles(dut.clk, 200)
        early = len(state.grants) - before
        env.send_fb(rts_word(silent, 12, 40960))
        if await wait_until(env, lambda: len(state.grants) > before, 1000, step=10,
                            what="grant after the RTS resend"):
            _, end, _ = state.grants[before]
            if end != 2048 + 4096:
                env.scoreboard.error(f"first grant after write-off ends at {end}, expected "
                                     f"{2048 + 4096}")
            figure("grants_before_rts_resend", early)
        datapath.enabled.add(silent)
        env.send_fb(rx_prog_word(silent, 12, state.granted_end))
    await wait_until(env, lambda: all(rx.entry(f).received_end == 40960
                                      for f in (silent, steady)), 8000,
                     what="delivery of both demands")
    rx.check_drained([silent, steady])
    _, written, drops = await check_counters(env, rx, writeoff=6144)
    figure("writeoff_bytes", written, "expected 6144")
    if drops != 0:
        env.scoreboard.error(f"receive-side drops {drops}, expected 0")
    finish(env, rx)


@cocotb.test()
async def test_teardown_drops_grants(dut):
    """RX_TEARDOWN drops the grants still inside, and later RTS and RX_PROG are dropped."""
    env, rx = await start(dut, seed=505, budget=30000)
    cls = 4
    flow = 500
    await rx_command(env, rx, CmdOp.RX_SETUP, flow, cls)
    env.grant_sink.pause = True
    env.send_fb(rts_word(flow, 21, 65536))
    await ClockCycles(dut.clk, 400)
    if rx.grants_seen:
        env.scoreboard.error("grant left a paused port")
    await rx_command(env, rx, CmdOp.RX_TEARDOWN, flow, cls)
    if str(dut.m_axis_grant_tvalid.value) == "1":
        offered = GRANT_DESC.unpack(int(dut.m_axis_grant_tdata.value))
        rx.allowed_after_teardown[flow] = (offered.grant_end, offered.gen, offered.cls)
        env.log.info("grant on the port at teardown: end %d", offered.grant_end)
        cover.hit("grant_on_port_at_rx_teardown")
    drops_before = await env.regs.read64(CNT_RX_DROPS)
    env.send_fb(rx_prog_word(flow, 21, 4096))
    env.send_fb(rts_word(flow, 21, 131072))
    await ClockCycles(dut.clk, 50)
    env.grant_sink.pause = False
    await ClockCycles(dut.clk, 500)
    drops = await env.regs.read64(CNT_RX_DROPS)
    figure("rx_drops_after_teardown", drops, "RTS and RX_PROG: 2, plus grants dropped inside")
    if drops - drops_before < 2:
        env.scoreboard.error(f"receive-side drops rose by {drops - drops_before} for an RTS "
                             f"and an RX_PROG of a torn-down entry, expected 2")

    # A new setup starts from offset 0 with the next generation learned
    await rx_command(env, rx, CmdOp.RX_SETUP, flow, cls)
    env.send_fb(rts_word(flow, 22, 8192))
    env.send_fb(rx_prog_word(flow, 23, 100))  # another generation: dropped
    datapath = RxDatapath(env, rx, delay=(40, 120))
    datapath.enabled = {flow}
    await wait_until(env, lambda: rx.entry(flow).received_end == 8192, 2000,
                     what="delivery after the new setup")
    grants = [end for _, end, _ in rx.entry(flow).grants]
    if grants != [4096, 8192]:
        env.scoreboard.error(f"grants after the new setup end at {grants}, expected "
                             f"[4096, 8192]")
    final = await env.regs.read64(CNT_RX_DROPS)
    if final - drops != 1:
        env.scoreboard.error(f"RX_PROG of another generation counted {final - drops} drops, "
                             f"expected 1")
    await check_counters(env, rx)
    finish(env, rx)


@cocotb.test()
async def test_rx_command_errors(dut):
    """RX_SETUP of a valid entry, RX_TEARDOWN of an invalid one, flow out of range."""
    env, rx = await start(dut, seed=606, budget=20000)
    regs = env.regs
    num_flows = env.model.build.num_flows
    cases = [
        (CmdOp.RX_TEARDOWN, 600, True),
        (CmdOp.RX_SETUP, 600, False),
        (CmdOp.RX_SETUP, 600, True),
        (CmdOp.RX_SETUP, num_flows, True),
        (CmdOp.RX_TEARDOWN, num_flows + 5, True),
        (CmdOp.RX_TEARDOWN, 600, False),
        (CmdOp.RX_TEARDOWN, 600, True),
    ]
    for op, flow, expect in cases:
        await regs.wr(Regs.IRQ_STATUS, 0x7)
        await rx_command(env, rx, op, flow, cls=5, expect=expect)
        irq = await regs.rd(Regs.IRQ_STATUS)
        if bool(irq & 2) != expect:
            env.scoreboard.error(f"{op.name} of flow {flow}: IRQ_STATUS {irq:#x}, command "
                                 f"error bit expected {int(expect)}")
    # RTS for an entry that was never set up, and for the torn-down one
    env.send_fb(rts_word(601, 1, 4096))
    env.send_fb(rts_word(600, 1, 4096))
    await ClockCycles(env.dut.clk, 200)
    drops = await regs.read64(CNT_RX_DROPS)
    if drops != rx.rx_drops:
        env.scoreboard.error(f"receive-side drops {drops}, expected {rx.rx_drops}")
    if rx.grants_seen:
        env.scoreboard.error(f"{rx.grants_seen} grants with no valid entry")
    finish(env, rx)


@cocotb.test()
async def test_bucket_below_mtu(dut):
    """MTU written above the reset DOWNLINK_BURST: senders of two classes are all granted."""
    env, rx = await start(dut, seed=707, budget=40000)
    mtu = 9216
    await env.regs.set_mtu(mtu)
    rx.mtu = mtu
    burst = rx.downlink_burst
    first = list(range(700, 703))
    later = list(range(710, 713))
    demand = 8 * mtu
    for flow in first:
        await rx_command(env, rx, CmdOp.RX_SETUP, flow, cls=0)
    for flow in later:
        await rx_command(env, rx, CmdOp.RX_SETUP, flow, cls=1)
    datapath = RxDatapath(env, rx, delay=(40, 120))
    datapath.enabled = set(first + later)
    for flow in first:
        env.send_fb(rts_word(flow, 4, demand))
    await ClockCycles(dut.clk, 500)
    for flow in later:
        env.send_fb(rts_word(flow, 5, demand))
    senders = first + later
    total = demand * len(senders)
    await wait_until(env, lambda: all(rx.entry(f).received_end == demand for f in senders),
                     int(2 * total / DOWNLINK_RATE) + 3000, what="delivery of every demand")
    rx.check_drained(senders)
    starved = [flow for flow in senders if rx.entry(flow).first_grant is None]
    if starved:
        env.scoreboard.error(f"senders {starved} never granted")

    # Rate from the first grant of the later class to the last grant
    start_cycle = min((rx.entry(f).first_grant for f in later
                       if rx.entry(f).first_grant is not None), default=None)
    log = [(cycle, length) for cycle, _, length in rx.grant_log
           if start_cycle is not None and cycle >= start_cycle]
    if len(log) > 1:
        rate = sum(length for _, length in log[1:]) / (log[-1][0] - log[0][0])
        floor = DOWNLINK_RATE * mtu / (mtu + 4 * DOWNLINK_RATE)
        figure("bucket_below_mtu_grant_rate_bytes_per_cycle", f"{rate:.2f}",
               f"from {floor:.2f} to {DOWNLINK_RATE:.2f}")
        if not floor <= rate <= DOWNLINK_RATE:
            env.scoreboard.error(f"grant rate {rate:.2f} bytes per cycle, expected {floor:.2f} "
                                 f"to {DOWNLINK_RATE:.2f}")
    else:
        env.scoreboard.error("too few grants to measure the rate")
    figure("bucket_below_mtu_worst_excess_bytes", f"{rx.bucket_worst / FRAC:.1f}",
           f"limit max(DOWNLINK_BURST {burst}, MTU {mtu})")
    await check_counters(env, rx)
    finish(env, rx)
