import time
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from tb import cover
from tb.bench import adopt_intervals, bench, rate_raw
from tb.desc import Mode
from tb.env import figure
from tb.model import FRAC, interval_exact

RCC_BUILDS = "layout full narrow"

MTU = 4096
RATE_MAX = 0xDE000000  # reset value, 222 bytes per cycle (the line rate)
RATE_ERROR = 0.005
MEASURED = 1000  # spacings measured per flow
# The first decision restarts the eligible-time chain and the measure starts
# at the second, so the POST is 1,002 packets.
FIRST_MEASURED = 1
PACKETS = FIRST_MEASURED + MEASURED + 1
# Passes of one flow are at least TxPipeDepth + 4 cycles apart (Timing
# bounds), so a flow is judged at the later of that and its programmed spacing.
PASS_SPACING_MIN = 18
# Decisions of one flow this close together, as a rate near the line rate needs
LINE_RATE_GAP = 19
# A flow still sending after this many times its programmed time has stalled
WAIT_FACTOR = 3
WAIT_FLOOR = 60000


@dataclass
class Lone:
    flow: int
    cls: int
    rate: int  # CMD_RATE, Q8.24
    length: int = MTU  # bytes per packet, the MTU in force


def per_packet(length, cycles):
    """CMD_RATE for one packet of length bytes per given cycles."""
    return rate_raw(length / cycles)


def programmed_cycles(flow):
    return PACKETS * flow.length * FRAC / flow.rate


def budget(groups):
    """Cycle budget of a run of flow groups, one after another."""
    return sum(max(WAIT_FLOOR, int(WAIT_FACTOR * max(programmed_cycles(flow) for flow in group)))
               for group in groups) + 100000


async def lone_bench(dut, seed, groups):
    """No ACKs, no RTO check, and m_axis_tx always ready, so nothing but the pacer
    spaces the decisions."""
    env, datapath, rx, host = await bench(dut, seed=seed, budget=budget(groups), tx_stall=0.0,
                                          receiver=False, ack=False)
    largest = 1 << (env.model.build.stamp_w - 2)
    classes = sorted({flow.cls for group in groups for flow in group})
    for cls in classes:
        await env.regs.set_class(cls, bdp=1 << 30, rto_max=largest, rto_min=largest)
    return env, host


async def run_group(env, host, group, name):
    """SETUP the flows of a group, POST all their packets at once, wait for them and
    judge each flow's spacing over MEASURED packets; then tear the flows down."""
    dut = env.dut
    for flow in group:
        await env.regs.setup(flow.flow, mode=Mode.PULL, cls=flow.cls, dest=flow.cls,
                             path=flow.cls, rate=flow.rate)
        env.model.flow(flow.flow).record = []
    await adopt_intervals(env, [flow.flow for flow in group])
    for flow in group:
        host.post(flow.flow, PACKETS * flow.length)
    start = env.cycle
    limit = max(WAIT_FLOOR, int(WAIT_FACTOR * max(programmed_cycles(flow) for flow in group)))
    states = [env.model.flow(flow.flow) for flow in group]
    while env.cycle - start < limit and any(len(state.record) < PACKETS for state in states):
        await ClockCycles(dut.clk, 200)
    for flow in group:
        judge(env, flow, name)
    for flow in group:
        await env.regs.teardown(flow.flow)
    if not await env.drain(limit=5000, quiet_cycles=200):
        env.scoreboard.error(f"{name}: decisions still leave after the teardown")


def judge(env, flow, name):
    """Rate over MEASURED packets against the rate that the interval read back gives,
    or the shortest spacing of passes where that is later."""
    error = env.scoreboard.error
    state = env.model.flow(flow.flow)
    record = state.record
    tag = f"{name}_flow{flow.flow}"
    if state.interval_raw is None:
        error(f"flow {flow.flow}: no interval read back")
        return
    if len(record) < PACKETS:
        error(f"flow {flow.flow}: {len(record)} of {PACKETS} packets sent")
        figure(f"{tag}_packets", len(record), f"{PACKETS}")
        return
    window = record[FIRST_MEASURED:PACKETS]
    lengths = {length for _, length, _ in window}
    if lengths != {flow.length}:
        error(f"flow {flow.flow}: packet lengths {sorted(lengths)}, expected {flow.length}")
    span = window[-1][0] - window[0][0]
    sent = sum(length for _, length, _ in window[:-1])
    # Spacing S = len x interval (Rate and interval), chained from eligible times (The pass)
    exact = float(flow.length * interval_exact(flow.rate) / FRAC)
    programmed = flow.length * state.interval_raw / FRAC
    expected = max(programmed, PASS_SPACING_MIN)
    seen = span / MEASURED
    rate_error = (sent / span) / (flow.length / expected) - 1
    spacing_error = seen / expected - 1
    late = max((ts - elig for ts, _, elig in window if elig is not None), default=None)
    closest = min(later[0] - earlier[0] for earlier, later in zip(window, window[1:]))
    if closest <= LINE_RATE_GAP:
        cover.hit("lone_flow_decisions_19_cycles_apart")
    figure(f"{tag}_cycles_per_packet", f"{seen:.3f}",
           f"{expected:.3f} (rate {flow.rate:#010x}, {flow.length} bytes, exact {exact:.3f})")
    figure(f"{tag}_rate_error", f"{rate_error:+.5f}", f"{RATE_ERROR}")
    figure(f"{tag}_most_cycles_after_eligible", late)
    figure(f"{tag}_closest_decisions", closest)
    if abs(rate_error) > RATE_ERROR:
        error(f"flow {flow.flow} of class {flow.cls} ({name}): one {flow.length}-byte packet per "
              f"{seen:.3f} cycles over {MEASURED} packets, {sent / span:.3f} bytes per cycle, "
              f"programmed one per {expected:.3f} ({flow.length / expected:.3f} bytes per cycle), "
              f"rate {rate_error:+.2%}, spacing {spacing_error:+.2%}")


async def lone_run(dut, seed, groups, name):
    wall = time.time()
    env, host = await lone_bench(dut, seed, groups)
    for group in groups:
        await run_group(env, host, group, name)
    figure(f"{name}_wall_seconds", f"{time.time() - wall:.0f}")
    env.finish()


@cocotb.test()
async def test_one_per_19_cycles(dut):
    """One pull flow alone at 0xD79435E5 (215.6 bytes per cycle, one 4,096-byte packet per
    19 cycles), POST 4,104,192 bytes: 1,000 packets at its rate within 0.5%."""
    await lone_run(dut, 5101, [[Lone(0x0101, 0, 0xD79435E5)]], "per19")


@cocotb.test()
async def test_line_rate(dut):
    """One pull flow alone at a time, at RATE_MAX (one 4,096-byte packet per 18.4 cycles) and
    at one per 20, 21 and 22 cycles, each within 0.5% over 1,000 packets."""
    groups = [[Lone(0x0110, 0, RATE_MAX)]]
    for index, cycles in enumerate((20, 21, 22)):
        groups.append([Lone(0x0111 + index, index + 1, per_packet(MTU, cycles))])
    await lone_run(dut, 5102, groups, "line")


@cocotb.test()
async def test_rate_sweep(dut):
    """One pull flow alone at a time, at one 4,096-byte packet per 24, 25, 26, 30 and 40
    cycles, each within 0.5% over 1,000 packets."""
    groups = [[Lone(0x0118 + index, index, per_packet(MTU, cycles))]
              for index, cycles in enumerate((24, 25, 26, 30, 40))]
    await lone_run(dut, 5105, groups, "sweep")


@cocotb.test()
async def test_short_packets(dut):
    """With the MTU at 1,024 and then 256 bytes, one pull flow alone at a time at RATE_MAX
    and at one packet per 19 cycles, each within 0.5% of its rate over 1,000 packets."""
    wall = time.time()
    plan = {
        1024: [Lone(0x0120, 0, RATE_MAX, 1024), Lone(0x0121, 1, per_packet(1024, 19), 1024)],
        256: [Lone(0x0122, 2, RATE_MAX, 256), Lone(0x0123, 3, per_packet(256, 19), 256)],
    }
    groups = [[flow] for flows in plan.values() for flow in flows]
    env, host = await lone_bench(dut, 5103, groups)
    for mtu, flows in plan.items():
        await env.regs.set_mtu(mtu)
        for flow in flows:
            await run_group(env, host, [flow], f"short{mtu}")
    figure("short_wall_seconds", f"{time.time() - wall:.0f}")
    env.finish()


@cocotb.test()
async def test_shared_line_rate(dut):
    """Two and then four pull flows, each in a class of its own, whose rates add up to just
    below the line rate: one packet per 24 and per 80 cycles, then per 70, 74, 76 and 78
    cycles, each within 0.5% of its rate over 1,000 packets."""
    two = [Lone(0x0130, 0, per_packet(MTU, 24)), Lone(0x0131, 1, per_packet(MTU, 80))]
    four = [Lone(0x0140 + cls, cls, per_packet(MTU, cycles))
            for cls, cycles in enumerate((70, 74, 76, 78))]
    await lone_run(dut, 5104, [two, four], "shared")
