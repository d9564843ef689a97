import time

import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bench, rate_raw
from tb.desc import CmdOp, DecKind, Drop, FbType, Mode, Policy, pack_fb, seq_add, seq_gt
from tb.env import figure
from tb.loopback import CreditLedger, Loopback, LoopbackRxModel, drop_log
from tb.rx_model import CNT_GRANTS, CNT_RX_DROPS, FRAC, SLOTS_PER_CLASS

RCC_BUILD = "layout"

MTU = 4096
BDP = 4 * MTU
STALL = 0.05
# The receiver's link is slower than the senders together, so its token
# bucket sets the pace of the grants. A grant limit of two packets per sender
# against a round trip of several hundred cycles keeps more than eight
# senders of a class wanting grants at once.
DOWNLINK_RATE = rate_raw(160)
GRANT_LIMIT = 2 * MTU
SENDER_RATE = rate_raw(64)
NETWORK_DELAY = (60, 240)
CLASS_SENDERS = {0: 20, 1: 12}
RECEIVER_OFFSET = 512
VICTIM_GRANT_WATCHDOG = 40000


async def rx_command(env, rx, op, flow, cls=0):
    result = await env.regs.command(op, flow, cls=cls, check=False)
    want = rx.expect_setup(flow, cls) if op == CmdOp.RX_SETUP else rx.expect_teardown(flow)
    if result.error != want:
        env.scoreboard.error(f"{op.name} of flow {flow}: error {result.error}, expected {want}")
    return result


async def wait_until(env, predicate, limit, what, step=20):
    start = env.cycle
    while not predicate():
        if env.cycle - start > limit:
            env.scoreboard.error(f"{what} not reached within {limit} cycles")
            return False
        await ClockCycles(env.dut.clk, step)
    return True


async def check_credit(env, ledger, rx, flow, peer):
    """READ the sender and hold FB.grant_end against the credit granted."""
    result = await env.regs.read_flow(flow)
    if result.fb is None:
        env.scoreboard.error(f"READ of flow {flow} failed")
        return None
    received = rx.entry(peer).received_end
    return ledger.check_limit(flow, result.fb.gen, result.fb.grant_end, received)


def cut_log(env, hybrid):
    """Data decisions cut at grant_end: shorter than the MTU and ending before the
    post_end that the decision carries, counted by the mode the sender was set up in."""
    counts = {"pull": 0, "hybrid": 0}

    def listen(dec, ts, state):
        end = seq_add(dec.seq, dec.len)
        if dec.kind == DecKind.DATA and dec.len < MTU and seq_gt(dec.demand, end):
            counts["hybrid" if dec.flow in hybrid else "pull"] += 1

    env.scoreboard.listeners.append(listen)
    return counts


async def loopback(dut, seed):
    """Pull and hybrid senders granted by the same engine's receive side."""
    wall = time.time()
    env, datapath, _, host = await bench(dut, seed=seed, budget=200000, tx_stall=STALL,
                                         grant_stall=STALL, receiver=False, ack=True,
                                         ack_delay=NETWORK_DELAY)
    rng = env.rng
    model = env.model
    rx = LoopbackRxModel(env)
    await rx.configure(downlink_rate=DOWNLINK_RATE)
    for cls in CLASS_SENDERS:
        await env.regs.set_class(cls, bdp=BDP)
        await rx.configure_class(cls, grant_limit=GRANT_LIMIT)

    senders = []
    peer = {}
    classes = {}
    for cls, count in CLASS_SENDERS.items():
        for _ in range(count):
            flow = 16 * len(senders) + cls + 1
            senders.append(flow)
            peer[flow] = flow + RECEIVER_OFFSET
            classes[flow] = cls
    hybrid = set(senders[3::4])
    ledger = CreditLedger(env)
    loop = Loopback(env, rx, ledger, peer, delay=NETWORK_DELAY)
    cuts = cut_log(env, hybrid)
    for flow in senders:
        await rx_command(env, rx, CmdOp.RX_SETUP, peer[flow], classes[flow])
        await env.regs.setup(flow, mode=Mode.HYBRID if flow in hybrid else Mode.PULL,
                             cls=classes[flow], dest=classes[flow], path=flow % 16,
                             policy=Policy.FIXED, rate=SENDER_RATE)

    # Posts in chunks, so that later chunks find the flow out of credit and
    # announce their demand with an RTS decision
    start = env.cycle
    for flow in senders:
        chunks = rng.randint(1, 3)
        for chunk in range(chunks):
            size = rng.randint(4 * MTU, 24 * MTU)
            when = 1 if chunk == 0 else rng.randint(500, 8000)
            env.after(when, lambda flow=flow, size=size: host.post(flow, size))

    # TEARDOWN WITH A GRANT IN FLIGHT
    victim = senders[0]
    victim_peer = peer[victim]
    host.post(victim, 24 * MTU)
    victim_grants = drop_log(env, victim, FbType.GRANT)
    await wait_until(env, lambda: seq_gt(model.flow(victim).grant_end, BDP + MTU),
                     VICTIM_GRANT_WATCHDOG,
                     "grants to the teardown victim")
    # The next grant for the victim is held back whenever it leaves. Shortest
    # remaining first can keep a sender with a large demand waiting for a slot
    # behind shorter ones for thousands of cycles, and no rule bounds that
    # wait, so the limit here is only a watchdog.
    loop.capture(victim)
    await wait_until(env, lambda: loop.captured.get(victim), VICTIM_GRANT_WATCHDOG,
                     "a grant for the teardown victim", step=1)
    old_gen = model.flow(victim).gen
    old_credit = ledger.credit.get((victim, old_gen), 0)
    await env.regs.teardown(victim)
    teardown_cycle = env.cycle
    loop.release(victim)

    # MODE CHANGES
    for flow in senders[1:9]:
        mode = Mode.PULL if flow in hybrid else Mode.HYBRID
        await env.regs.modify(flow, mode=mode, cls=classes[flow], path=flow % 16,
                              policy=Policy.FIXED, rate=SENDER_RATE)
        await check_credit(env, ledger, rx, flow, peer[flow])

    # A pull flow goes to sender mode and back, which opens a new unscheduled
    # window at snd_una
    rider = senders[9]
    await env.regs.modify(rider, mode=Mode.SENDER, cls=classes[rider], path=rider % 16,
                          policy=Policy.FIXED, rate=SENDER_RATE)
    host.post(rider, 8 * MTU)

    # The victim's receive entry goes, and comes back for a new generation
    await ClockCycles(dut.clk, 1500)
    await rx_command(env, rx, CmdOp.RX_TEARDOWN, victim_peer, classes[victim])
    await ClockCycles(dut.clk, 600)
    stale = [reason for cycle, reason, gen in victim_grants
             if cycle > teardown_cycle and gen == old_gen]
    await rx_command(env, rx, CmdOp.RX_SETUP, victim_peer, classes[victim])
    await env.regs.setup(victim, mode=Mode.PULL, cls=classes[victim], dest=classes[victim],
                         path=victim % 16, policy=Policy.FIXED, rate=SENDER_RATE)
    resetup_cycle = env.cycle
    env.send_fb(pack_fb(FbType.GRANT, victim, gen=old_gen, offset=seq_add(old_credit, MTU)))
    host.post(victim, 10 * MTU)
    await env.regs.modify(rider, mode=Mode.PULL, cls=classes[rider], path=rider % 16,
                          policy=Policy.FIXED, rate=SENDER_RATE)
    await check_credit(env, ledger, rx, rider, peer[rider])
    host.post(rider, 8 * MTU)

    drained = await env.drain(limit=150000, quiet_cycles=2000)
    if not drained:
        env.scoreboard.error("traffic did not drain")
    run_cycles = env.cycle - start

    # Completion and credit of every sender
    incomplete = 0
    margins = []
    for flow in senders:
        state = model.flow(flow)
        entry = rx.entry(peer[flow])
        posted = host.posted.get((flow, state.gen), 0)
        if entry.received_end != posted or state.snd_una != posted:
            incomplete += 1
            env.scoreboard.error(f"flow {flow}: posted {posted:#x}, received "
                                 f"{entry.received_end:#x}, acknowledged {state.snd_una:#x}")
        limits = await check_credit(env, ledger, rx, flow, peer[flow])
        if limits is not None:
            margins.append(limits[2] - limits[0] - limits[1])
    rx.check_drained([peer[flow] for flow in senders])
    for flow in senders:
        await env.regs.check_flow(flow)
    await env.regs.check_counters(classes=list(CLASS_SENDERS))
    # Cancelled grants add to the receive-side drops by a number the ports do not show
    grants = await env.regs.read64(CNT_GRANTS)
    drops = await env.regs.read64(CNT_RX_DROPS)
    if grants != rx.grants_seen:
        env.scoreboard.error(f"grants counter {grants}, {rx.grants_seen} left the port")
    if drops < rx.rx_drops:
        env.scoreboard.error(f"receive-side drops {drops}, at least {rx.rx_drops} expected")

    grant_bytes = sum(length for _, _, length in rx.grant_log)
    grant_cycles = [cycle for cycle, _, length in rx.grant_log if length]
    span = grant_cycles[-1] - grant_cycles[0] if len(grant_cycles) > 1 else 0
    link = DOWNLINK_RATE / FRAC
    rate = grant_bytes / span if span else 0.0
    figure("loopback_flows_completed", len(senders) - incomplete, f"{len(senders)}")
    figure("loopback_grant_rate_bytes_per_cycle", f"{rate:.2f}", f"at most {link:.2f}")
    figure("loopback_token_bucket_worst_excess_bytes", f"{rx.bucket_worst / FRAC:.1f}",
           f"limit DOWNLINK_BURST {rx.downlink_burst}")
    figure("loopback_max_senders_outstanding",
           " ".join(str(rx.max_outstanding_senders[cls]) for cls in CLASS_SENDERS),
           f"limit {SLOTS_PER_CLASS}")
    figure("loopback_credit_checks", ledger.checked,
           f"and {ledger.sender_mode} decisions in sender mode")
    figure("loopback_worst_credit_margin_bytes", ledger.worst_margin, ">= 0")
    late = [reason for cycle, reason, gen in victim_grants
            if gen == old_gen and cycle > resetup_cycle]
    figure("loopback_stale_grants_to_victim", " ".join(reason.name for reason in stale),
           "INVALID")
    figure("loopback_old_grants_after_new_setup", " ".join(reason.name for reason in late),
           "GEN")
    figure("loopback_rx_drops", drops, f"at least {rx.rx_drops}")
    figure("loopback_packets_cut_at_grant_end", f"{cuts['pull']} {cuts['hybrid']}",
           "senders set up in pull mode, in hybrid mode")
    figure("loopback_rts_decisions", loop.rts_decisions)
    figure("loopback_grants", rx.grants_seen)
    figure("loopback_grants_below_granted_end", rx.late_base)
    figure("loopback_run_cycles", run_cycles)
    figure("loopback_wall_seconds", f"{time.time() - wall:.0f}")
    if span and grant_bytes > rx.downlink_burst + link * span:
        env.scoreboard.error(f"{grant_bytes} grant bytes over {span} cycles exceed the "
                             f"downlink rate {link:.2f} plus DOWNLINK_BURST")
    if not stale or any(reason != Drop.INVALID for reason in stale):
        env.scoreboard.error(f"grants to the torn-down victim were taken as {stale}, "
                             f"expected Invalid")
    if not late or any(reason != Drop.GEN for reason in late):
        env.scoreboard.error(f"the old generation's grants after the new SETUP were taken "
                             f"as {late}, expected Gen")
    if loop.rts_decisions == 0:
        env.scoreboard.error("no RTS decision was made")
    env.finish()


@cocotb.test()
async def test_grant_loopback(dut):
    """Pull and hybrid senders granted by the same engine's receive side."""
    await loopback(dut, seed=611)


@cocotb.test()
async def test_grant_loopback_partial_grant(dut):
    """The same run on a seed where a sender's grants end part-way into a packet."""
    await loopback(dut, seed=617)


@cocotb.test()
@cocotb.parametrize(seed=[seed for seed in range(612, 627) if seed != 617])
async def test_grant_loopback_seeds(dut, seed):
    """The same run on the other seeds of 611 to 626."""
    await loopback(dut, seed=seed)
