import cocotb
from cocotb.triggers import ClockCycles

from tb.counters import (FAIL_THRESHOLD, IRQ_ENABLE, IRQ_STATUS, IRQ_UNREACHABLE,
                         PROBE_INTERVAL, PROBES, RTO_EVENTS, UNREACH_RETRY, UNREACHABLE,
                         event_counter, path_counter, read_counter)
from tb.desc import DecKind, FbType, Policy, pack_fb
from tb.env import Env, figure
from tb.path_bench import DepthEcho, PathFlows
from tb.path_model import NUM_PATHS, UP_LATE, PathChecker
from tb.regs import Regs
from tb.timeouts import lateness

RCC_BUILD = "layout"

RTO_MIN = 2000
RTO_MAX = 4000
# Waits past a deadline for its check: the 8,192 cycles of the check bound,
# which take in the rounding and the scan, and room for four checks ahead.
# The timer model judges each check itself.
RTO_LATE = 8192 + 1024
FAR = 1 << 62


class Outcome:
    """Decisions and probes of the test, with their pass times."""

    def __init__(self, env, checker):
        self.data = {}  # flow -> [(ts, seq, path)]
        self.probes = []  # (ts, dest, path)
        env.scoreboard.listeners.append(self.on_decision)
        checker.probe_listeners.append(self.on_probe)

    def on_decision(self, dec, ts, state):
        if dec.kind == DecKind.DATA:
            self.data.setdefault(dec.flow, []).append((ts, dec.seq, dec.path))

    def on_probe(self, dec, ts):
        self.probes.append((ts, dec.dest, dec.path))


async def start(dut, seed, budget):
    env = Env(dut, seed=seed, tx_stall=0.0, grant_stall=0.0, cycle_budget=budget)
    await env.start()
    checker = PathChecker(env)
    # RTO_MIN first, so that each write stays within the other's bound
    await env.regs.wr(Regs.cls_reg(0, Regs.CLS_SENDER["rto_min"]), RTO_MIN)
    await env.regs.wr(Regs.cls_reg(0, Regs.CLS_SENDER["rto_max"]), RTO_MAX)
    env.model.classes[0].rto_min = RTO_MIN
    env.model.classes[0].rto_max = RTO_MAX
    return env, checker, PathFlows(env, checker), Outcome(env, checker)


def check_probe_order(env, probes, failed, interval, slack=8):
    """Probes walk the failed paths in destination then path order, one per interval."""
    order = sorted(failed)
    if not probes:
        env.scoreboard.error("no probe decision")
        return
    for (ts, dest, path), (next_ts, next_dest, next_path) in zip(probes, probes[1:]):
        if (dest, path) not in failed or (next_dest, next_path) not in failed:
            continue
        spacing = next_ts - ts
        if not interval <= spacing <= interval + slack:
            env.scoreboard.error(f"probes of {dest}/{path} and {next_dest}/{next_path} "
                                 f"{spacing} cycles apart, PROBE_INTERVAL {interval}")
        want = order[(order.index((dest, path)) + 1) % len(order)]
        if (next_dest, next_path) != want:
            env.scoreboard.error(f"probe of {next_dest}/{next_path} after {dest}/{path}, "
                                 f"expected {want[0]}/{want[1]}")


@cocotb.test()
async def test_timeout_failure_and_probe(dut):
    """RTOs with data in flight fail the path at FAIL_THRESHOLD; probes; PROBE_ACK restores it."""
    env, checker, bench, outcome = await start(dut, seed=31, budget=80000)
    dest, path = 17, 3
    interval = 600
    await env.regs.wr(FAIL_THRESHOLD, 2)
    checker.threshold = 2
    await env.regs.wr(PROBE_INTERVAL, interval)
    echo = DepthEcho(env, lambda d, p: 0)
    held, spray = 700, 701
    echo.held.add(held)
    await bench.setup(held, Policy.FIXED, 0, dest, path)
    await bench.setup(spray, Policy.SPRAY, 0, dest, path, rate=8 << 24)
    bench.post(held, 4096)
    await ClockCycles(dut.clk, 50)
    first_send = env.now()
    checker.mark_down(dest, path, first_send + RTO_MIN, FAR)

    # Two RTOs: the first leaves the path up, the second takes it down
    limit = env.cycle + 3 * (RTO_MAX + RTO_LATE)
    while not outcome.probes and env.cycle < limit:
        await ClockCycles(dut.clk, 100)
    resends = [d for d in outcome.data.get(held, [])[1:]]
    figure("resends_before_first_probe", len(resends), "expected 2 at FAIL_THRESHOLD 2")
    if not outcome.probes:
        env.scoreboard.error("no probe after the RTOs of a flow with data in flight")
        env.finish()
        return
    first_probe = outcome.probes[0][0]
    checker.up_changes[(dest, path)][-1] = (first_send + RTO_MIN, first_probe, False)
    if len(resends) < 1 or resends[0][0] > first_probe:
        env.scoreboard.error(f"path failed before the second RTO (resends {resends}, first "
                             f"probe {first_probe})")
    if any(seq != 0 for _, seq, _ in resends):
        env.scoreboard.error(f"RTO resends {resends} not from snd_una 0")
    if outcome.probes[0][1:] != (dest, path):
        env.scoreboard.error(f"first probe for {outcome.probes[0][1:]}, expected {(dest, path)}")

    # A spray flow programmed on the failed path starts now. Before, its ACKs on the path
    # would have cleared the failure count.
    bench.post(spray, 40 * 4096)

    # Probes repeat at PROBE_INTERVAL while the path is down
    await ClockCycles(dut.clk, 4 * interval + 100)
    check_probe_order(env, outcome.probes, {(dest, path)}, interval)
    figure("probes_while_down", len(outcome.probes))
    probe_count = await read_counter(env.regs, PROBES)
    if probe_count != len(outcome.probes):
        env.scoreboard.error(f"probe counter {probe_count}, probes seen {len(outcome.probes)}")

    # While down, the spray flow of the destination avoids the path
    sent = outcome.data.get(spray, [])
    on_path = [d for d in sent if d[0] > first_probe + UP_LATE and d[2] == path]
    if on_path or not sent:
        env.scoreboard.error(f"{len(on_path)} of {len(sent)} spray decisions on the failed path")

    # The held data is acknowledged, which ends the RTOs, and PROBE_ACK brings the path
    # up and ends the probes
    echo.held.discard(held)
    env.send_fb(pack_fb(FbType.ACK, held, gen=env.model.flow(held).gen, offset=4096,
                        dest=dest, path=path))
    await ClockCycles(dut.clk, 40)
    timeouts = len(outcome.data.get(held, [])) - 1
    env.send_fb(pack_fb(FbType.PROBE_ACK, 0, dest=dest, path=path))
    await ClockCycles(dut.clk, 40)
    ack_time = env.now()
    count = len(outcome.probes)
    await ClockCycles(dut.clk, 3 * interval)
    late = [p for p in outcome.probes[count:] if p[0] > ack_time]
    if late:
        env.scoreboard.error(f"probes after PROBE_ACK: {late}")
    await bench.drain([spray], limit=60000)

    # Every RTO resent the held packet; one of them took the path down
    seen = {name: await read_counter(env.regs, address) for name, address in (
        ("timeouts", path_counter(path, "timeouts")), ("failures", path_counter(path, "failures")),
        ("RTO events", RTO_EVENTS), ("class 0 RTO events", event_counter(0, "rto")))}
    # An RTO that acted just before the ACK may have had no pass to resend
    want = {"timeouts": timeouts, "failures": 1, "RTO events": timeouts,
            "class 0 RTO events": timeouts}
    figure("rto_counters", " ".join(f"{k}={v}" for k, v in seen.items()),
           f"expected {want}, RTO counts up to one more")
    for name, value in seen.items():
        if not want[name] <= value <= want[name] + (name != "failures"):
            env.scoreboard.error(f"{name} counter {value}, expected {want[name]}")
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()


@cocotb.test()
async def test_all_paths_fail(dut):
    """Every path of one destination fails: no decisions, unreachable retries, probes, resume."""
    env, checker, bench, outcome = await start(dut, seed=32, budget=120000)
    dest = 23
    interval = 300
    retry = 1000
    await env.regs.wr(FAIL_THRESHOLD, 1)
    checker.threshold = 1
    await env.regs.wr(PROBE_INTERVAL, interval)
    await env.regs.wr(UNREACH_RETRY, retry)
    await env.regs.wr(IRQ_ENABLE, IRQ_UNREACHABLE)
    echo = DepthEcho(env, lambda d, p: 0)
    checker.allow_unseen_steps()

    # One fixed flow per path with its ACKs held, and two slow spray flows
    fixed = list(range(800, 800 + NUM_PATHS))
    spray = [830, 831]
    for path, flow in enumerate(fixed):
        echo.held.add(flow)
        await bench.setup(flow, Policy.FIXED, 0, dest, path)
    for index, flow in enumerate(spray):
        await bench.setup(flow, Policy.SPRAY, 0, dest, 4 + 5 * index, rate=4 << 24)
    # A flow of another destination is not held up
    bystander = 840
    await bench.setup(bystander, Policy.SPRAY, 0, dest + 1, 0, rate=8 << 24)
    unreach_before = await read_counter(env.regs, UNREACHABLE)
    for flow in fixed:
        bench.post(flow, 4096)
    for flow in spray:
        bench.post(flow, 48 * 4096)
    bench.post(bystander, 96 * 4096)
    await ClockCycles(dut.clk, 50)
    first_send = env.now()
    for path in range(NUM_PATHS):
        checker.mark_down(dest, path, first_send + RTO_MIN, FAR)

    # Passes that find no path up make no decision, so the service bound does not hold
    # for the flows of the destination while any of its paths may be down
    outage = {"on": True}

    def unbound(cycle):
        if outage["on"]:
            for flow in spray:
                env.model.flow(flow).sendable_since = None

    env.cycle_hooks.append(unbound)

    # Every path down: the probe walk covers all 16
    limit = env.cycle + 2 * (RTO_MAX + RTO_LATE)
    while len({p[2] for p in outcome.probes}) < NUM_PATHS and env.cycle < limit:
        await ClockCycles(dut.clk, 100)
    seen_paths = {p[2] for p in outcome.probes}
    if len(seen_paths) < NUM_PATHS:
        env.scoreboard.error(f"probes reached only paths {sorted(seen_paths)}")
        env.finish()
        return
    all_down = max(min(p[0] for p in outcome.probes if p[2] == path) for path in range(NUM_PATHS))
    for path in range(NUM_PATHS):
        first = min(p[0] for p in outcome.probes if p[2] == path)
        checker.up_changes[(dest, path)][-1] = (first_send + RTO_MIN, first, False)

    # Outage: no decision for the spray flows, retries counted, interrupt raised
    unreach_start = await read_counter(env.regs, UNREACHABLE)
    outage_start = env.now()
    await ClockCycles(dut.clk, 8 * retry)
    unreach_end = await read_counter(env.regs, UNREACHABLE)
    outage_end = env.now()
    during = [d for flow in spray for d in outcome.data.get(flow, [])
              if all_down + 32 < d[0] <= outage_end]
    if during:
        env.scoreboard.error(f"{len(during)} spray decisions while every path was down")
    retries = unreach_end - unreach_start
    span = outage_end - outage_start
    low = len(spray) * (span // (retry + 64) - 1)
    high = len(spray) * (span // retry + 2)
    figure("unreachable_retries_in_outage", retries, f"expected {low} to {high} over {span} cycles")
    if not low <= retries <= high:
        env.scoreboard.error(f"{retries} unreachable retries in {span} cycles, expected {low} "
                             f"to {high}")
    status = await env.regs.rd(IRQ_STATUS)
    if not status & IRQ_UNREACHABLE:
        env.scoreboard.error(f"IRQ_STATUS {status:#x} without the unreachable bit")
    if str(dut.irq.value) != "1":
        env.scoreboard.error("irq low with IRQ_ENABLE[2] set and a destination unreachable")
    check_probe_order(env, [p for p in outcome.probes if p[0] >= all_down],
                      {(dest, p) for p in range(NUM_PATHS)}, interval)
    probes_in_outage = [p for p in outcome.probes if outage_start <= p[0] <= outage_end]
    figure("probes_in_outage", len(probes_in_outage), f"over {span} cycles")

    # One path recovers: traffic resumes on it alone, with no credit lost. Its fixed
    # flow is acknowledged first, or its next RTO would take the path down again.
    recovered = 6
    echo.held.discard(fixed[recovered])
    env.send_fb(pack_fb(FbType.ACK, fixed[recovered], gen=env.model.flow(fixed[recovered]).gen,
                        offset=4096, dest=dest, path=recovered))
    await ClockCycles(dut.clk, 40)
    env.send_fb(pack_fb(FbType.PROBE_ACK, 0, dest=dest, path=recovered))
    await ClockCycles(dut.clk, 20 + UP_LATE)
    outage["on"] = False
    await env.regs.wr(IRQ_STATUS, IRQ_UNREACHABLE)
    await bench.drain(spray, limit=48 * 1024 + 20000)
    after = [d for flow in spray for d in outcome.data.get(flow, []) if d[0] > outage_end + 32]
    off = [d for d in after if d[2] != recovered]
    if not after or off:
        env.scoreboard.error(f"after recovery {len(after)} spray decisions, {len(off)} off "
                             f"path {recovered}")
    for flow in spray:
        state = env.model.flow(flow)
        result = await env.regs.read_flow(flow)
        if result.fb is not None and (result.fb.grant_end != state.grant_end or
                                      result.tx.snd_nxt != bench.flows[flow]["posted"]):
            env.scoreboard.error(f"flow {flow}: grant_end {result.fb.grant_end:#x} "
                                 f"(model {state.grant_end:#x}), snd_nxt "
                                 f"{result.tx.snd_nxt:#x} of {bench.flows[flow]['posted']:#x}")
    bystander_sends = [d[0] for d in outcome.data.get(bystander, [])]
    in_outage = [t for t in bystander_sends if outage_start <= t <= outage_end]
    figure("bystander_decisions_in_outage", len(in_outage), f"over {span} cycles")
    if len(in_outage) < span // 512 - 2:
        env.scoreboard.error(f"flow of another destination made {len(in_outage)} decisions "
                             f"in the outage of {span} cycles, expected one per 512")
    total = await read_counter(env.regs, UNREACHABLE) - unreach_before
    figure("unreachable_retries_total", total)
    for path in range(NUM_PATHS):
        failures = await read_counter(env.regs, path_counter(path, "failures"))
        timeouts = await read_counter(env.regs, path_counter(path, "timeouts"))
        resends = len(outcome.data.get(fixed[path], [])) - 1
        if failures != 1 or not resends <= timeouts <= resends + 1:
            env.scoreboard.error(f"path {path}: failures {failures} (expected 1), timeouts "
                                 f"{timeouts} (expected {resends}, one per resend)")
    figure("rto_latest_check", lateness(env, fixed), "8,192 plus 256 per check ahead")
    figure("path_mismatches", checker.mismatches, "expected 0")
    for flow in fixed:
        echo.held.discard(flow)
    env.finish()


@cocotb.test()
async def test_reset_clears_failures(dut):
    """A reset while a path is down brings every path up, ends the probes and restarts counts."""
    env, checker, bench, outcome = await start(dut, seed=33, budget=80000)
    dest, path = 40, 2
    await env.regs.wr(FAIL_THRESHOLD, 1)
    checker.threshold = 1
    await env.regs.wr(PROBE_INTERVAL, 500)
    echo = DepthEcho(env, lambda d, p: 0)
    held = 720
    echo.held.add(held)
    await bench.setup(held, Policy.FIXED, 0, dest, path)
    bench.post(held, 4096)
    await ClockCycles(dut.clk, 50)
    checker.mark_down(dest, path, env.now(), FAR)
    limit = env.cycle + 2 * (RTO_MAX + RTO_LATE)
    while len(outcome.probes) < 3 and env.cycle < limit:
        await ClockCycles(dut.clk, 100)
    if len(outcome.probes) < 3:
        env.scoreboard.error(f"{len(outcome.probes)} probes before the reset, expected 3")

    # Reset while the probes go on
    dut.rst_n.value = 0
    env.in_reset = True
    await ClockCycles(dut.clk, 10)
    env.scheduled.clear()
    env.fb_source.clear()
    env.req_source.clear()
    bench.flows.clear()
    echo.held.clear()
    checker.reset()
    await env.reset()
    await env.regs.set_time(1 << 21)
    count = len(outcome.probes)
    for name, address in (("failures", path_counter(path, "failures")),
                          ("timeouts", path_counter(path, "timeouts")), ("probes", PROBES)):
        value = await read_counter(env.regs, address)
        if value != 0:
            env.scoreboard.error(f"{name} counter {value} after reset")

    # The path is up again: a spray flow programmed on it stays, and no probe follows
    spray = 721
    await bench.setup(spray, Policy.SPRAY, 0, dest, path, rate=32 << 24)
    bench.post(spray, 16 * 4096)
    await bench.drain([spray], limit=8000)
    await ClockCycles(dut.clk, 5000)
    after = outcome.probes[count:]
    if after:
        env.scoreboard.error(f"probes after reset: {after[:4]}")
    off = [d for d in outcome.data.get(spray, []) if d[2] != path]
    if off or not outcome.data.get(spray):
        env.scoreboard.error(f"spray flow on path {path} after reset: {len(off)} decisions off it")
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()


@cocotb.test()
async def test_ack_clears_count(dut):
    """An ACK on a path clears its failure count, a NACK does not: the path fails later."""
    env, checker, bench, outcome = await start(dut, seed=34, budget=120000)
    await env.regs.wr(FAIL_THRESHOLD, 3)
    await env.regs.wr(PROBE_INTERVAL, 400)
    echo = DepthEcho(env, lambda d, p: 0)
    cases = {  # name: (dest, path, held flow, helper flow)
        "ack": (60, 4, 740, 741),
        "nack": (61, 7, 742, 743),
    }
    for name, (dest, path, held, helper) in cases.items():
        echo.held.add(held)
        await bench.setup(held, Policy.FIXED, 0, dest, path)
        await bench.setup(helper, Policy.FIXED, 0, dest, path)
        checker.mark_down(dest, path, env.now(), FAR)
    echo.held.add(cases["nack"][3])
    for _, _, held, _ in cases.values():
        bench.post(held, 4096)

    # After the second RTO of each held flow, its helper sends one packet on the same path:
    # acknowledged on the ack case, answered by a NACK of its whole range on the other
    helped = set()
    limit = env.cycle + 8 * (RTO_MAX + RTO_LATE)
    while env.cycle < limit and len({p[1] for p in outcome.probes}) < 2:
        await ClockCycles(dut.clk, 50)
        for name, (dest, path, held, helper) in cases.items():
            if name not in helped and len(outcome.data.get(held, [])) >= 3:
                helped.add(name)
                bench.post(helper, 4096)
        nack_helper = cases["nack"][3]
        if "nack" in helped and outcome.data.get(nack_helper) and \
                env.model.flow(nack_helper).snd_una == 0:
            env.send_fb(pack_fb(FbType.NACK, nack_helper, gen=env.model.flow(nack_helper).gen,
                                offset=4096, dest=cases["nack"][0], path=cases["nack"][1]))
            await ClockCycles(dut.clk, 30)

    for name, (dest, path, held, helper) in cases.items():
        probes = [p[0] for p in outcome.probes if p[1:] == (dest, path)]
        if not probes:
            env.scoreboard.error(f"{name}: no probe of {dest}/{path}")
            continue
        resends = [d[0] for d in outcome.data.get(held, [])[1:] if d[0] < probes[0]]
        # The RTO that takes the path down may resend just after its first probe
        want = (4, 5) if name == "ack" else (2, 3)
        figure(f"{name}_rtos_before_first_probe", len(resends), f"expected {want[0]} or {want[1]}")
        if not want[0] <= len(resends) <= want[1]:
            env.scoreboard.error(f"{name}: {len(resends)} RTO resends before the first probe of "
                                 f"{dest}/{path}, expected {want[0]} or {want[1]}")
        failures = await read_counter(env.regs, path_counter(path, "failures"))
        if failures != 1:
            env.scoreboard.error(f"{name}: failures counter of path {path} {failures}, expected 1")
    figure("path_mismatches", checker.mismatches, "expected 0")
    env.finish()


@cocotb.test()
async def test_probe_walk(dut):
    """Failed paths of several destinations are probed in destination then path order, and a
    path brought up leaves the walk."""
    env, checker, bench, outcome = await start(dut, seed=35, budget=120000)
    interval = 300
    await env.regs.wr(FAIL_THRESHOLD, 1)
    await env.regs.wr(PROBE_INTERVAL, interval)
    echo = DepthEcho(env, lambda d, p: 0)
    failed = [(50, 1), (50, 3), (51, 0), (52, 15)]
    held = {}
    for index, (dest, path) in enumerate(failed):
        flow = 760 + index
        held[(dest, path)] = flow
        echo.held.add(flow)
        await bench.setup(flow, Policy.FIXED, 0, dest, path)
        checker.mark_down(dest, path, env.now(), FAR)
    for flow in held.values():
        bench.post(flow, 4096)

    limit = env.cycle + 2 * (RTO_MAX + RTO_LATE)
    while len({p[1:] for p in outcome.probes}) < len(failed) and env.cycle < limit:
        await ClockCycles(dut.clk, 100)
    all_down = max((min((p[0] for p in outcome.probes if p[1:] == key), default=FAR)
                    for key in failed))
    if all_down == FAR:
        env.scoreboard.error(f"probes reached only {sorted({p[1:] for p in outcome.probes})}")
        env.finish()
        return
    await ClockCycles(dut.clk, 3 * len(failed) * interval)
    walk = [p for p in outcome.probes if p[0] >= all_down]
    check_probe_order(env, walk, set(failed), interval)
    figure("probes_in_full_walk", len(walk))

    # A PROBE_ACK of a path that is up changes nothing
    env.send_fb(pack_fb(FbType.PROBE_ACK, 0, dest=50, path=2))

    # (51, 0) comes up: its flow is acknowledged first so that no RTO takes it down again
    key = (51, 0)
    echo.held.discard(held[key])
    env.send_fb(pack_fb(FbType.ACK, held[key], gen=env.model.flow(held[key]).gen, offset=4096,
                        dest=key[0], path=key[1]))
    await ClockCycles(dut.clk, 40)
    env.send_fb(pack_fb(FbType.PROBE_ACK, 0, dest=key[0], path=key[1]))
    await ClockCycles(dut.clk, 40)
    acked = env.now()
    await ClockCycles(dut.clk, 3 * len(failed) * interval)
    later = [p for p in outcome.probes if p[0] > acked + interval]
    if any(p[1:] == key for p in later):
        env.scoreboard.error(f"{key} still probed after its PROBE_ACK")
    check_probe_order(env, later, set(failed) - {key}, interval)
    figure("probes_after_probe_ack", len(later))
    env.finish()
