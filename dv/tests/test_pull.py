import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import adopt_intervals, bench, rate_raw
from tb.desc import (CmdOp, DecKind, Drop, FbType, Mode, Policy, cmd_args_word, pack_fb,
                     pack_req, seq_add)
from tb.env import figure
from tb.model import TX_PIPE_DEPTH
from tb.regs import COMMAND_CYCLES, Regs

MTU = 4096

# A flow made ready by an event decides within 64 cycles of its transfer
# (Timing bounds)
DUE_BOUND = 64
LEVEL0_SPAN = 1020  # Timing bounds


async def wait_for(env, predicate, limit, step=5):
    start = env.cycle
    while not predicate():
        if env.cycle - start > limit:
            return False
        await ClockCycles(env.dut.clk, step)
    return True


def flow_log(env, flow):
    """Decisions of one flow as (cycle, ts, decision)."""
    log = []

    def listen(dec, ts, state):
        if dec.flow == flow:
            log.append((env.cycle, ts, dec))

    env.scoreboard.listeners.append(listen)
    return log


def transfer_log(env, flow, kind):
    """Transfer cycles of s_axis_fb events of one flow and kind."""
    log = []

    def listen(desc, reason, cycle):
        if desc.flow == flow and desc.kind == kind:
            log.append((cycle, reason))

    env.fb_listeners.append(listen)
    return log


async def end_checks(env, flows, drain_limit=40000, acked=True):
    drained = await env.drain(limit=drain_limit, quiet_cycles=1500)
    if not drained:
        env.scoreboard.error("traffic did not drain")
    env.scoreboard.check_quiet()
    for flow in flows:
        state = env.model.flow(flow)
        if acked and state.valid and state.snd_una != state.post_end:
            env.scoreboard.error(f"flow {flow}: snd_una {state.snd_una:#x} short of post_end "
                                 f"{state.post_end:#x} at the end")
        await env.regs.check_flow(flow)
    await env.regs.check_counters(reasons=[Drop.BAD_TYPE, Drop.RESERVED, Drop.FLOW_RANGE,
                                           Drop.DEST_RANGE])


@cocotb.test()
async def test_pull_transfers(dut):
    """Random pull-mode transfers on 24 flows: posts, grants, ACKs, losses, marks, stalls."""
    env, datapath, rx, host = await bench(dut, seed=101, budget=90000, duplicate=0.05,
                                          loss=0.02, cnp=0.02)
    rng = env.rng
    for cls, (bdp, quantum) in enumerate(((16384, 4096), (32768, 8192), (1 << 20, 4096),
                                          (65536, 16384))):
        await env.regs.set_class(cls, bdp=bdp, quantum=quantum)
    flows = rng.sample(range(env.model.build.num_flows), 24)
    for flow in flows:
        await env.regs.setup(flow, mode=rng.choice([Mode.PULL, Mode.CLASS]), cls=rng.randrange(4),
                             dest=rng.randrange(env.model.build.num_dests),
                             path=rng.randrange(16), rate=rate_raw(rng.uniform(16, 220)))
    for flow in flows:
        for _ in range(3):
            size = rng.randint(1, 40000)
            env.after(rng.randint(10, 6000), lambda flow=flow, size=size: host.post(flow, size))
    await ClockCycles(dut.clk, 6100)
    await end_checks(env, flows)
    figure("pull_transfers_decisions", env.scoreboard.decisions)
    env.finish()


@cocotb.test()
async def test_unscheduled_window(dut):
    """POST on an idle flow sends one BDP unscheduled, then data on grants only."""
    env, datapath, rx, host = await bench(dut, seed=102, budget=40000, tx_stall=0.0,
                                          receiver=False)
    bdp = 3 * MTU + 100
    await env.regs.set_class(2, bdp=bdp)
    flow = 0x1234
    await env.regs.setup(flow, mode=Mode.PULL, cls=2, dest=77, path=5, rate=rate_raw(200))
    gen = env.model.flow(flow).gen
    log = flow_log(env, flow)
    posts = []
    env.req_listeners.append(lambda desc, reason, cycle: posts.append(cycle))
    grants = transfer_log(env, flow, FbType.GRANT)
    await ClockCycles(dut.clk, 1100)

    # The data decisions announce the whole demand, so no RTS follows them.
    # The window ends 100 bytes into the fourth packet, which is cut there.
    host.post(flow, 10 * MTU)
    if not await wait_for(env, lambda: len(log) >= 4, 3000):
        env.scoreboard.error(f"expected 4 unscheduled packets, saw {len(log)} decisions")
    else:
        kinds = [(d.kind, d.seq, d.len, d.unsched, d.demand) for _, _, d in log[:4]]
        want = [(DecKind.DATA, k * MTU, MTU, 1, 10 * MTU) for k in range(3)]
        want.append((DecKind.DATA, 3 * MTU, 100, 1, 10 * MTU))
        if kinds != want:
            env.scoreboard.error(f"unscheduled window decisions {kinds}, expected {want}")
        latency = log[0][1] - env.model.time.now(posts[-1])
        figure("post_to_decision_cycles", latency, f"<={DUE_BOUND}")
        if latency > DUE_BOUND:
            env.scoreboard.error(f"first decision {latency} cycles after the POST transfer")
    await ClockCycles(dut.clk, 300)
    if len(log) != 4:
        env.scoreboard.error(f"uncredited flow made {len(log)} decisions, expected 4")

    env.send_fb(pack_fb(FbType.GRANT, flow, gen=gen, offset=10 * MTU))
    if not await wait_for(env, lambda: len(log) >= 11, 4000):
        env.scoreboard.error(f"granted flow made {len(log)} decisions, expected 11")
    else:
        for _, _, dec in log[4:]:
            if dec.kind != DecKind.DATA or dec.unsched:
                env.scoreboard.error(f"scheduled packet {dec} not plain data")
        latency = log[4][1] - env.model.time.now(grants[-1][0])
        figure("grant_to_decision_cycles", latency, f"<={DUE_BOUND}")
        if latency > DUE_BOUND:
            env.scoreboard.error(f"first granted decision {latency} cycles after the GRANT")
    await end_checks(env, [flow])
    env.finish()


@cocotb.test()
async def test_grant_cut(dut):
    """Grants that end part-way into a packet: the packet is cut at grant_end."""
    env, datapath, rx, host = await bench(dut, seed=110, budget=40000, tx_stall=0.0,
                                          receiver=False)
    await env.regs.set_class(3, bdp=MTU)
    flow = 0x0321
    await env.regs.setup(flow, mode=Mode.PULL, cls=3, dest=12, path=1, rate=rate_raw(200))
    gen = env.model.flow(flow).gen
    log = flow_log(env, flow)
    await ClockCycles(dut.clk, 1100)

    host.post(flow, 6 * MTU)
    if not await wait_for(env, lambda: len(log) >= 1, 3000):
        env.scoreboard.error("the unscheduled packet was not sent")
    await ClockCycles(dut.clk, 300)

    # One grant covers a whole packet and 500 bytes of the next. Both leave
    # without another wake, and the flow then waits.
    env.send_fb(pack_fb(FbType.GRANT, flow, gen=gen, offset=2 * MTU + 500))
    await wait_for(env, lambda: len(log) >= 3, 3000)
    await ClockCycles(dut.clk, 300)
    seen = [(d.kind, d.seq, d.len) for _, _, d in log]
    want = [(DecKind.DATA, 0, MTU), (DecKind.DATA, MTU, MTU), (DecKind.DATA, 2 * MTU, 500)]
    if seen != want:
        env.scoreboard.error(f"decisions {seen}, expected {want}")

    # Later packets start at the cut, and the last one ends at post_end
    env.send_fb(pack_fb(FbType.GRANT, flow, gen=gen, offset=6 * MTU))
    await wait_for(env, lambda: len(log) >= 7, 3000)
    await ClockCycles(dut.clk, 300)
    seen = [(d.kind, d.seq, d.len) for _, _, d in log[3:]]
    want = [(DecKind.DATA, k * MTU + 500, MTU) for k in range(2, 5)]
    want.append((DecKind.DATA, 5 * MTU + 500, MTU - 500))
    if seen != want:
        env.scoreboard.error(f"decisions after the second grant {seen}, expected {want}")
    await end_checks(env, [flow])
    env.finish()


@cocotb.test()
async def test_rts_on_post_mid_transfer(dut):
    """DR9: a POST while data is in flight opens no window; the flow announces it by RTS."""
    env, datapath, rx, host = await bench(dut, seed=103, budget=40000, tx_stall=0.0)
    await env.regs.set_class(1, bdp=2 * MTU)
    flow = 0x0ABC
    await env.regs.setup(flow, mode=Mode.PULL, cls=1, dest=9, path=2, rate=rate_raw(150))
    log = flow_log(env, flow)
    datapath.hold(flow)
    await ClockCycles(dut.clk, 200)
    host.post(flow, 2 * MTU)
    if not await wait_for(env, lambda: len(log) >= 2, 2000):
        env.scoreboard.error("window packets not sent")
    await ClockCycles(dut.clk, 100)
    host.post_to(flow, 20000)
    if not await wait_for(env, lambda: len(log) >= 3, 2000):
        env.scoreboard.error("no decision after the POST mid-transfer")
    else:
        dec = log[2][2]
        if dec.kind != DecKind.RTS or dec.seq != 2 * MTU or dec.demand != 20000:
            env.scoreboard.error(f"expected RTS seq {2 * MTU} demand 20000, saw {dec}")
    if not await wait_for(env, lambda: env.model.flow(flow).snd_max == 20000, 5000):
        env.scoreboard.error("transfer did not complete on grants after the RTS")
    datapath.release(flow)
    await end_checks(env, [flow])
    env.finish()


@cocotb.test()
async def test_drr_shares(dut):
    """DRR across three backlogged classes: byte shares follow QUANTUM and the service bound."""
    env, datapath, rx, host = await bench(dut, seed=104, budget=60000)
    quanta = {0: 4096, 1: 8192, 2: 16384}
    per_flow = 128 * 1024
    members_per_class = 24
    for cls, quantum in quanta.items():
        await env.regs.set_class(cls, quantum=quantum)
    # Each class alone could fill the port, so every class stays due throughout.
    flows = {cls: [0x100 * (cls + 1) + 17 * k for k in range(members_per_class)]
             for cls in quanta}
    for cls, members in flows.items():
        for flow in members:
            await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=cls, path=cls,
                                 rate=rate_raw(250))
    order = []
    env.scoreboard.listeners.append(
        lambda dec, ts, state: order.append((dec.cls, dec.len)) if dec.kind == DecKind.DATA
        else None)
    for members in flows.values():
        for flow in members:
            host.post(flow, per_flow)
    total = 3 * members_per_class * per_flow // MTU
    if not await wait_for(env, lambda: len(order) >= 0.7 * total, 3 * total + 5000, step=100):
        env.scoreboard.error(f"only {len(order)} of {total} packets sent")

    # Window: from decision 100 until a class has sent 85% of its bytes
    totals = {cls: 0 for cls in quanta}
    window = []
    for index, (cls, length) in enumerate(order):
        totals[cls] += length
        if any(total >= 0.85 * per_flow * members_per_class for total in totals.values()):
            break
        if index >= 100:
            window.append((cls, length))
    share_total = sum(length for _, length in window)
    quantum_total = sum(quanta.values())
    for cls, quantum in quanta.items():
        share = sum(length for c, length in window if c == cls) / max(share_total, 1)
        expected = quantum / quantum_total
        figure(f"drr_share_class{cls}", f"{share:.4f}", f"{expected:.4f}")
        if abs(share - expected) > 0.05 * expected:
            env.scoreboard.error(f"class {cls} share {share:.4f}, expected {expected:.4f} "
                                 f"within 5%")
    since = {c: {k: 0 for k in quanta if k != c} for c in quanta}
    worst = 0
    for cls, length in window:
        for other in quanta:
            if other != cls:
                since[other][cls] += length
        for other, sent in since[cls].items():
            bound = quanta[other] + MTU * (TX_PIPE_DEPTH + 1)
            worst = max(worst, sent - quanta[other])
            if sent > bound:
                env.scoreboard.error(f"class {cls} waited while class {other} sent {sent} "
                                     f"bytes, bound {bound}")
            since[cls][other] = 0
    figure("drr_window_decisions", len(window))
    figure("drr_worst_overshoot_bytes", worst, f"<={MTU * (TX_PIPE_DEPTH + 1)}")
    if len(window) < 500:
        env.scoreboard.error(f"DRR window holds only {len(window)} decisions")
    await end_checks(env, [f for members in flows.values() for f in members], drain_limit=50000)
    env.finish()


@cocotb.test()
async def test_teardown_and_setup_again(dut):
    """DR3 and a grant in flight at teardown: the new generation sends unscheduled data."""
    env, datapath, rx, host = await bench(dut, seed=105, budget=40000, tx_stall=0.0,
                                          receiver=False)
    flow = 0x2468
    drops_before = env.model.counters[0].drops
    await env.regs.setup(flow, mode=Mode.PULL, cls=0, dest=5, path=1,
                         rate=rate_raw(MTU / 5000))
    old_gen = env.model.flow(flow).gen
    log = flow_log(env, flow)
    datapath.hold(flow)
    host.post(flow, 3 * MTU)
    if not await wait_for(env, lambda: len(log) >= 1, 2000):
        env.scoreboard.error("first packet of the slow flow not sent")
    # The flow is now listed about 5,000 cycles ahead, beyond the level-0 span.
    await ClockCycles(dut.clk, 400)
    await env.regs.teardown(flow)
    await ClockCycles(dut.clk, 20)
    env.send_fb(pack_fb(FbType.GRANT, flow, gen=old_gen, offset=8 * MTU))
    await ClockCycles(dut.clk, 40)
    await env.regs.setup(flow, mode=Mode.PULL, cls=3, dest=6, path=4, rate=rate_raw(200))
    new_gen = env.model.flow(flow).gen
    if new_gen != (old_gen + 1) % 256:
        env.scoreboard.error(f"generation {new_gen} after {old_gen}")
    await ClockCycles(dut.clk, 20)
    env.send_fb(pack_fb(FbType.GRANT, flow, gen=old_gen, offset=9 * MTU))
    datapath.release(flow)
    await ClockCycles(dut.clk, 20)
    start = len(log)
    host.post(flow, 2 * MTU)
    # The old entry sits in level 1, about 5,000 cycles ahead. The SETUP makes
    # it due when its level-1 slot is cascaded (Timing bounds, Pacer levels),
    # so the first pass comes no later than the old entry's time plus one
    # level-0 span, then the two packets.
    late_bound = log[0][1] + 5000 + LEVEL0_SPAN + 2 * DUE_BOUND - env.now()
    if not await wait_for(env, lambda: len(log) >= start + 2, max(late_bound, 0)):
        env.scoreboard.error("new generation sent nothing by the old entry's time plus one "
                             "level-0 span")
    if len(log) >= start + 2:
        for _, _, dec in log[start:start + 2]:
            if dec.gen != new_gen or dec.kind != DecKind.DATA or not dec.unsched or dec.cls != 3:
                env.scoreboard.error(f"new generation decision {dec}")
        if log[start][2].seq != 0:
            env.scoreboard.error(f"new generation starts at seq {log[start][2].seq}")
    await end_checks(env, [flow])
    # The old-generation grant drops as Invalid and then as Gen, the held ACK as Gen.
    seen = env.model.counters[0].drops + env.model.counters[3].drops - drops_before
    if seen < 3:
        env.scoreboard.error(f"model counted {seen} old-generation drops, expected 3 or more")
    env.finish()


@cocotb.test()
async def test_drops_and_duplicates(dut):
    """Every ingress and pipeline drop reason of this build, duplicates and interrupts."""
    env, datapath, rx, host = await bench(dut, seed=106, budget=40000, tx_stall=0.0,
                                          receiver=False)
    regs = env.regs
    num_flows = env.model.build.num_flows
    num_dests = env.model.build.num_dests
    await regs.wr(Regs.IRQ_ENABLE, 0x1)
    env.model.irq_enable = 1
    flow = 0x0F0F
    await regs.setup(flow, mode=Mode.PULL, cls=5, dest=3, path=3, rate=rate_raw(100))
    gen = env.model.flow(flow).gen
    datapath.hold(flow)
    log = flow_log(env, flow)
    host.post(flow, 3 * MTU)
    await wait_for(env, lambda: len(log) >= 3, 2000)
    await ClockCycles(dut.clk, 50)

    # Ingress drops
    bad = [
        pack_fb(0, flow, gen), pack_fb(8, flow, gen), pack_fb(15, flow, gen),
        pack_fb(FbType.ACK, flow, gen, offset=MTU, rsvd=1),
        pack_fb(FbType.GRANT, flow, gen, offset=MTU, rsvd=1 << 29),
        pack_fb(FbType.ACK, num_flows, 0, offset=MTU), pack_fb(FbType.GRANT, 0xFFFF, 0),
        pack_fb(FbType.RTS, num_flows, 0),
        pack_fb(FbType.PROBE_ACK, 0xFFFF, 0, dest=num_dests),
        # taken and discarded without a count
        pack_fb(FbType.PROBE_ACK, 0xFFFF, 0, dest=1), pack_fb(FbType.RTS, flow, gen, offset=1),
        pack_fb(FbType.RX_PROG, flow, gen, offset=1),
    ]
    for word in bad:
        env.send_fb(word)
    for word in (pack_req(flow, gen, 5 * MTU, kind=0), pack_req(flow, gen, 5 * MTU, kind=2),
                 pack_req(flow, gen, 5 * MTU, rsvd=4), pack_req(num_flows, 0, 5)):
        env.send_req(word)
    await ClockCycles(dut.clk, 100)
    if str(dut.irq.value) != "1":
        env.scoreboard.error("irq low after ingress drops with IRQ_ENABLE[0]")

    # Pipeline drops and duplicates, spaced so each applies alone
    other = 0x0F10
    events = [
        pack_fb(FbType.ACK, other, 0, offset=MTU),                      # Invalid
        pack_fb(FbType.ACK, flow, (gen + 1) % 256, offset=MTU),         # Gen
        pack_fb(FbType.GRANT, flow, gen, offset=(1 << 30) + 1),         # Range
        pack_fb(FbType.GRANT, flow, gen, offset=0xFFFFF000),            # Duplicate (earlier)
        pack_fb(FbType.GRANT, flow, gen, offset=MTU),                   # Duplicate
        pack_fb(FbType.ACK, flow, gen, offset=4 * MTU),                 # Range (beyond snd_max)
        pack_fb(FbType.ACK, flow, gen, offset=MTU),                     # applied
        pack_fb(FbType.ACK, flow, gen, offset=MTU),                     # Duplicate
        pack_fb(FbType.ACK, flow, gen, offset=0x80000000),              # Range
        pack_fb(FbType.NACK, flow, gen, offset=0),                      # Range (below snd_una)
        pack_fb(FbType.NACK, flow, gen, offset=3 * MTU + 1),            # Range (beyond snd_max)
        pack_fb(FbType.CNP, flow, gen),                                 # Unsupported
        pack_fb(FbType.ACK, flow, gen, offset=3 * MTU),                 # applied
    ]
    for word in events:
        env.send_fb(word)
        await ClockCycles(dut.clk, 20)
    for post_end in (3 * MTU, 2 * MTU, 0x90000000):
        env.send_req(pack_req(flow, gen, post_end))                     # Duplicate
        await ClockCycles(dut.clk, 20)
    await ClockCycles(dut.clk, 100)
    irq_status = await regs.rd(Regs.IRQ_STATUS)
    if irq_status & 1 != 1:
        env.scoreboard.error(f"IRQ_STATUS {irq_status:#x} without the ingress-drop bit")
    await regs.wr(Regs.IRQ_STATUS, 1)
    await ClockCycles(dut.clk, 3)
    if str(dut.irq.value) != "0":
        env.scoreboard.error("irq still high after IRQ_STATUS cleared")
    datapath.release(flow)
    await end_checks(env, [flow, other])
    figure("drops_model_ingress", sum(env.model.ingress_drops.values()))
    env.finish()


@cocotb.test()
async def test_command_errors(dut):
    """Every command error of this build; busy writes start nothing; gen after each command."""
    env, datapath, rx, host = await bench(dut, seed=107, budget=40000, tx_stall=0.0)
    regs = env.regs
    build = env.model.build
    flow = 0x0077
    rate = rate_raw(50)
    result = await regs.setup(flow, cls=2, dest=1, rate=rate)
    setup_cycles = result.cycles
    await regs.setup(flow, cls=2, dest=1, rate=rate)                 # valid flow
    await regs.modify(flow, mode=Mode.HYBRID, rate=0)               # illegal rate
    await regs.modify(flow, mode=Mode.HYBRID, rate=255)
    await regs.setup(build.num_flows, dest=1, rate=rate)            # flow range
    await regs.command(CmdOp.READ, 0xFFFF)
    await regs.teardown(build.num_flows + 5)
    await regs.setup(flow + 1, dest=build.num_dests, rate=rate)      # dest range
    await regs.setup(flow + 1, dest=1, rate=0)                       # rate 0
    await regs.setup(flow + 1, dest=1, rate=255)                     # below 2^-16
    await regs.teardown(flow + 1)                                    # invalid flow
    await regs.modify(flow + 1, rate=rate)
    await regs.command(7, flow)                                      # unknown op
    await regs.command(CmdOp.RX_SETUP, flow, cls=2)                  # receive side
    await regs.command(CmdOp.RX_SETUP, flow, cls=2)                  # entry valid
    await regs.command(CmdOp.RX_TEARDOWN, flow)
    await regs.command(CmdOp.RX_TEARDOWN, flow)                      # entry invalid
    await regs.command(CmdOp.RX_SETUP, build.num_flows, cls=1)       # flow range
    await regs.command(CmdOp.RX_TEARDOWN, build.num_flows + 3)
    await regs.check_flow(flow)

    # A CMD_OP write while busy starts nothing
    await regs._stage(Regs.CMD_FLOW, flow + 2)
    await regs._stage(Regs.CMD_ARGS, cmd_args_word(Mode.PULL, 2, Policy.FIXED, 0))
    await regs._stage(Regs.CMD_DEST, 1)
    await regs._stage(Regs.CMD_RATE, rate)
    await regs.wr(Regs.CMD_OP, int(CmdOp.SETUP))
    await regs.wr(Regs.CMD_OP, int(CmdOp.TEARDOWN))
    env.model.command(CmdOp.SETUP, flow + 2, (Mode.PULL, 2, Policy.FIXED, 0, 1, rate),
                      env.model.time.now(env.cycle))
    for _ in range(100):
        status = await regs.rd(Regs.CMD_STATUS)
        if not status & 1:
            break
    if status & 2:
        env.scoreboard.error(f"SETUP error {status:#x}")
    second = await regs.rd(Regs.CMD_STATUS)
    if second & 1:
        env.scoreboard.error("the CMD_OP written while busy started a command")
    await regs.check_flow(flow + 2)
    if not env.model.flow(flow + 2).valid:
        env.scoreboard.error("model lost the flow")

    # Op 0 starts nothing; CMD_DATA only changes on READ
    before = [await regs.rd(Regs.CMD_DATA + 4 * k) for k in range(4)]
    await regs.wr(Regs.CMD_OP, 0)
    status = await regs.rd(Regs.CMD_STATUS)
    if status & 1:
        env.scoreboard.error("op 0 set busy")
    await regs.setup(flow + 3, dest=2, rate=rate)
    after = [await regs.rd(Regs.CMD_DATA + 4 * k) for k in range(4)]
    if before != after:
        env.scoreboard.error("CMD_DATA changed by a command other than READ")
    irq_status = await regs.rd(Regs.IRQ_STATUS)
    if not irq_status & 2:
        env.scoreboard.error(f"IRQ_STATUS {irq_status:#x} after command errors")
    # Counted from the CMD_OP write's response to the read that found it done,
    # so longer than the command itself
    figure("setup_command_cycles", setup_cycles, f"<={COMMAND_CYCLES}")
    if setup_cycles > COMMAND_CYCLES:
        env.scoreboard.error(f"SETUP took {setup_cycles} cycles")
    env.finish()


@cocotb.test()
async def test_mode_changes(dut):
    """Mode changes on live flows with events around them: credit never exceeded."""
    env, datapath, rx, host = await bench(dut, seed=108, budget=70000)
    rng = env.rng
    await env.regs.set_class(4, bdp=8 * MTU)
    await env.regs.set_class(5, bdp=4 * MTU, mode=Mode.HYBRID)
    flows = [0x3000 + 33 * k for k in range(6)]
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL if index % 2 else Mode.CLASS,
                             cls=4 + index % 2, dest=index, path=index, rate=rate_raw(120))
    for flow in flows:
        host.post(flow, rng.randint(20000, 60000))
    modes = [Mode.HYBRID, Mode.PULL, Mode.SENDER, Mode.PULL, Mode.HYBRID, Mode.SENDER,
             Mode.HYBRID, Mode.CLASS]
    for step, mode in enumerate(modes):
        await ClockCycles(dut.clk, rng.randint(300, 900))
        for flow in flows:
            state = env.model.flow(flow)
            # Back-to-back events of the flow around the change
            host.post(flow, rng.randint(1000, 9000))
            env.send_fb(pack_fb(FbType.GRANT, flow, gen=state.gen,
                                offset=seq_add(state.snd_una, 12 * MTU + step)))
            await ClockCycles(dut.clk, 20)
            # ACKs wait while the command is in flight, so that the window a switch
            # out of sender mode opens rests on a known snd_una.
            datapath.hold(flow)
            await ClockCycles(dut.clk, 20)
            await env.regs.modify(flow, mode=mode, path=state.path,
                                  rate=rate_raw(rng.uniform(60, 200)))
            datapath.release(flow)
    await env.regs.set_class(4, mode=Mode.PULL)
    for flow in flows:
        await env.regs.modify(flow, mode=Mode.PULL, path=env.model.flow(flow).path,
                              rate=rate_raw(150))
    await end_checks(env, flows, drain_limit=50000)
    env.finish()


@cocotb.test()
async def test_nack_rewind(dut):
    """NACK rewinds to its offset; an ACK for data sent before the rewind is accepted (DR2)."""
    env, datapath, rx, host = await bench(dut, seed=109, budget=40000, tx_stall=0.0)
    flow = 0x1111
    await env.regs.setup(flow, mode=Mode.PULL, cls=6, dest=8, path=7, rate=rate_raw(180))
    gen = env.model.flow(flow).gen
    log = flow_log(env, flow)
    datapath.hold(flow)
    host.post(flow, 10 * MTU)
    await wait_for(env, lambda: len(log) >= 10, 3000)
    await ClockCycles(dut.clk, 50)
    env.send_fb(pack_fb(FbType.NACK, flow, gen=gen, offset=2 * MTU))
    if not await wait_for(env, lambda: len(log) >= 11, 500):
        env.scoreboard.error("no resend after NACK")
    else:
        if log[10][2].seq != 2 * MTU:
            env.scoreboard.error(f"resend starts at {log[10][2].seq:#x}, expected {2 * MTU:#x}")
    await ClockCycles(dut.clk, 30)
    # Two NACKs before a pass: the later offset applies
    env.send_fb(pack_fb(FbType.NACK, flow, gen=gen, offset=3 * MTU))
    env.send_fb(pack_fb(FbType.NACK, flow, gen=gen, offset=4 * MTU))
    await ClockCycles(dut.clk, 200)
    # Cumulative ACK up to snd_max, beyond the rewound snd_nxt
    env.send_fb(pack_fb(FbType.ACK, flow, gen=gen, offset=10 * MTU))
    await ClockCycles(dut.clk, 200)
    datapath.held.pop(flow, None)
    await end_checks(env, [flow])
    env.finish()


@cocotb.test()
async def test_slow_flows(dut):
    """Intervals beyond the level-0 span: no packet early or much late; the lowest legal rate."""
    env, datapath, rx, host = await bench(dut, seed=110, budget=60000, tx_stall=0.0)
    spacing = 3000
    slow = [0x0500 + k for k in range(4)]
    for flow in slow:
        await env.regs.setup(flow, mode=Mode.PULL, cls=1, dest=2, path=3,
                             rate=rate_raw(MTU / spacing))
        env.model.flow(flow).record = []
    slowest = 0x0600
    await env.regs.setup(slowest, mode=Mode.PULL, cls=1, dest=2, path=3, rate=256)
    await adopt_intervals(env, slow + [slowest])
    interval = env.model.flow(slowest).interval_raw
    figure("lowest_rate_interval_raw", f"{interval:#x}" if interval is not None else "none",
           f"{(1 << 40) - 1:#x}")
    log = flow_log(env, slowest)
    for flow in slow:
        host.post(flow, 5 * MTU)
    host.post(slowest, 2 * MTU)
    await ClockCycles(dut.clk, 5 * spacing + 2000)
    late = 0
    for flow in slow:
        record = env.model.flow(flow).record
        if len(record) != 5:
            env.scoreboard.error(f"slow flow {flow} sent {len(record)} packets, expected 5")
        for ts, _, elig in record:
            if elig is not None:
                late = max(late, ts - elig)
    figure("slow_flow_max_lateness_cycles", late, f"<={DUE_BOUND}")
    if late > DUE_BOUND:
        env.scoreboard.error(f"slow flow passed {late} cycles after its eligible time")
    if len(log) != 1:
        env.scoreboard.error(f"flow at the lowest rate sent {len(log)} packets, expected 1")
    for flow in slow + [slowest]:
        await env.regs.teardown(flow)
    env.finish()
