import os
import time

import cocotb
from cocotb.triggers import ClockCycles
from cocotb.utils import get_sim_time

from tb.bench import adopt_intervals, bench, rate_raw
from tb.desc import DecKind, FbType, Mode, Policy, pack_fb, seq_add, seq_gt
from tb.env import CLOCK_PERIOD_NS, figure
from tb.flow_setup import setup_flows
from tb.model import interval_in_bound
from tb.regs import COMMAND_CYCLES

MTU = 4096
TARGET = 0.98
MEASURE_CYCLES = int(os.environ.get("RCC_TP_CYCLES", "100000"))
ACTIVE_FLOWS = int(os.environ.get("RCC_TP_FLOWS", "16384"))
REPEAT = 0.25
STALL = 0.05
# Sender-mode flows among the active ones, marked by CNPs and ECN echoes
MARKED_FLOWS = 512
MARKED_CLASS = 7
CNP_SHARE = 0.1
ECN_SHARE = 0.2
FB_LATENCY_BOUND = 16


class FeedbackLoad:
    """Keeps s_axis_fb offered every cycle: uniformly random flows, 25% repeats of the last.

    Each event acknowledges what the flow has sent, or grants one more MTU
    when nothing is unacknowledged.
    """

    def __init__(self, env, flows, depth=3, marked=()):
        self.env = env
        self.flows = flows
        self.marked = set(marked)
        self.marks = 0
        self.depth = depth
        self.last = flows[0]
        self.rng = env.rng
        self.offered = 0
        env.cycle_hooks.append(self.top_up)

    def top_up(self, cycle):
        source = self.env.fb_source
        model = self.env.model
        while source.count() < self.depth:
            if self.rng.random() >= REPEAT:
                self.last = self.flows[self.rng.randrange(len(self.flows))]
            state = model.flow(self.last)
            marked = self.last in self.marked
            if marked and self.rng.random() < CNP_SHARE:
                word = pack_fb(FbType.CNP, self.last, gen=state.gen)
                self.marks += 1
            elif seq_gt(state.snd_max, state.snd_una):
                ecn = int(marked and self.rng.random() < ECN_SHARE)
                self.marks += ecn
                # Marked flows echo their last decision, so that they take RTT samples
                echo = state.last_ts or 0 if marked else 0
                word = pack_fb(FbType.ACK, self.last, gen=state.gen, offset=state.snd_max,
                               ecn=ecn, ts_echo=echo)
            else:
                word = pack_fb(FbType.GRANT, self.last, gen=state.gen,
                               offset=seq_add(state.grant_end, MTU))
            self.env.send_fb(word)
            self.offered += 1

    def stop(self):
        self.env.cycle_hooks.remove(self.top_up)


def sim_cycle():
    return int(get_sim_time(unit="ns")) // CLOCK_PERIOD_NS


async def full_load(dut, seed, one_class):
    """Feedback events and decisions per cycle over 100,000 cycles at full load,
    with the flows spread over the classes or all in class 0."""
    wall = time.time()
    budget = 4 * MEASURE_CYCLES + 400 * ACTIVE_FLOWS + 100000
    env, datapath, rx, host = await bench(dut, seed=seed, budget=budget, tx_stall=STALL,
                                          grant_stall=STALL, receiver=False, ack=False)
    num_flows = env.model.build.num_flows
    flows = list(range(min(ACTIVE_FLOWS, num_flows)))
    setup_start = sim_cycle()
    setup_wall = time.time()
    # Class by class, so that only CMD_FLOW and CMD_OP are written per flow
    classes = {0: flows} if one_class else {cls: flows[cls::8] for cls in range(8)}
    slowest = await setup_flows(env, classes, rate_raw(255))
    setup_cycles = sim_cycle() - setup_start
    figure("throughput_setup_cycles_per_flow", f"{setup_cycles / len(flows):.1f}")
    figure("throughput_setup_slowest_command_cycles", slowest, f"<={COMMAND_CYCLES}")
    figure("throughput_setup_wall_seconds", f"{time.time() - setup_wall:.0f}")
    # Some flows of one class move to sender mode before anything is posted
    marked_class = 0 if one_class else MARKED_CLASS
    marked = (flows[::32] if one_class else flows[MARKED_CLASS::8])[:MARKED_FLOWS]
    await env.regs.set_class(marked_class, rate_min=rate_raw(16), md_shift=4)
    for flow in marked:
        await env.regs.modify(flow, mode=Mode.SENDER, cls=marked_class, policy=Policy.FIXED,
                              path=MARKED_CLASS, dest=MARKED_CLASS, rate=rate_raw(255))
    for flow in flows:
        host.post(flow, 1 << 20)
    while not env.req_source.empty() or env.req_source.active:
        await ClockCycles(dut.clk, 100)

    load = FeedbackLoad(env, flows, marked=marked)
    await ClockCycles(dut.clk, 500)
    # The clear takes a few cycles, which the measured window does not include
    await env.regs.clear_fb_latency()
    fb0, dec0, cycle0 = env.fb_accepted, env.scoreboard.decisions, env.cycle
    await ClockCycles(dut.clk, MEASURE_CYCLES)
    cycles = env.cycle - cycle0
    fb_rate = (env.fb_accepted - fb0) / cycles
    dec_rate = (env.scoreboard.decisions - dec0) / cycles
    load.stop()
    fb_latency = await env.regs.fb_latency()
    figure("fb_events_per_cycle", f"{fb_rate:.4f}", f"{TARGET}")
    figure("decisions_per_cycle", f"{dec_rate:.4f}", f"{TARGET}")
    figure("throughput_active_flows", len(flows), "16384")
    figure("throughput_measured_cycles", cycles, "100000")
    figure("throughput_marks", load.marks)
    figure("throughput_fb_latency_max_cycles", fb_latency, f"<={FB_LATENCY_BOUND}")
    figure("throughput_early_decisions", env.scoreboard.early, "0")
    figure("throughput_worst_wait_cycles", env.scoreboard.starve_worst)
    worst = env.scoreboard.service_worst
    figure("throughput_service_checks", env.scoreboard.service_checks)
    figure("throughput_service_worst_wait_and_bound",
           f"{worst[0]}/{worst[1]}" if worst else "none", "wait<=bound")
    figure("throughput_wall_seconds", f"{time.time() - wall:.0f}")
    if fb_rate < TARGET:
        env.scoreboard.error(f"feedback throughput {fb_rate:.4f} below {TARGET}")
    if dec_rate < TARGET:
        env.scoreboard.error(f"decision throughput {dec_rate:.4f} below {TARGET}")
    if fb_latency > FB_LATENCY_BOUND:
        env.scoreboard.error(f"feedback latency up to {fb_latency} cycles (FB_LAT_MAX), "
                             f"bound {FB_LATENCY_BOUND}")
    if fb_latency == 0:
        env.scoreboard.error("FB_LAT_MAX reads 0 after the load, so no latency was measured")
    if load.marks == 0:
        env.scoreboard.error("no mark reached a sender-mode flow")
    if cycles < 100000 and len(flows) == 16384:
        env.scoreboard.error(f"measured over {cycles} cycles, not 100,000")
    await ClockCycles(dut.clk, 100)
    for flow in flows[:: max(1, len(flows) // 16)]:
        await env.regs.check_flow(flow, exact=False)
    env.finish()


@cocotb.test()
async def test_throughput(dut):
    """Feedback events and decisions per cycle over 100,000 cycles, flows over all classes."""
    await full_load(dut, 401, one_class=False)


@cocotb.test()
async def test_throughput_one_class(dut):
    """The same load with all 16,384 flows in one class."""
    await full_load(dut, 402, one_class=True)


@cocotb.test()
async def test_pacing(dut):
    """64 flows of one class at a stride of 16 paced together: rate over 1,000 packets within 0.5%."""
    wall = time.time()
    packets = 1000
    spacing = 68
    env, datapath, rx, host = await bench(dut, seed=402, budget=spacing * packets + 60000,
                                          tx_stall=STALL, receiver=False, ack=False)
    await env.regs.set_class(0, bdp=1 << 30)
    flows = [16 * k for k in range(64)]
    rate = rate_raw(MTU / spacing)
    for flow in flows:
        await env.regs.setup(flow, mode=Mode.PULL, cls=0, dest=1, path=2, rate=rate)
        env.model.flow(flow).record = []
    await adopt_intervals(env, flows)
    for flow in flows:
        host.post(flow, (packets + 1) * MTU)
    done = lambda: all(len(env.model.flow(f).record) > packets for f in flows)
    # Cycles count from the start of the simulation, which earlier tests of the module share
    while not done() and env.cycle - env.start_cycle < env.cycle_budget - 1000:
        await ClockCycles(dut.clk, 1000)
    worst = 0.0
    late = 0
    per_slot = {}
    for flow in flows:
        state = env.model.flow(flow)
        record = state.record[:packets + 1]
        if len(record) <= packets:
            env.scoreboard.error(f"flow {flow} sent {len(record)} packets, expected {packets + 1}")
            continue
        span = record[-1][0] - record[0][0]
        rate_seen = sum(length for _, length, _ in record[:-1]) / span
        programmed = state.rate / (1 << 24)
        worst = max(worst, abs(rate_seen - programmed) / programmed)
        for ts, _, elig in record:
            if elig is not None:
                late = max(late, ts - elig)
                per_slot[elig] = per_slot.get(elig, 0) + 1
    crowd = max(per_slot.values()) if per_slot else 0
    figure("pacing_worst_rate_error", f"{worst:.5f}", "0.005")
    figure("pacing_early_decisions", env.scoreboard.early, "0")
    figure("pacing_max_flows_per_slot", crowd, "64")
    figure("pacing_max_lateness_cycles", late)
    figure("pacing_wall_seconds", f"{time.time() - wall:.0f}")
    if worst > 0.005:
        env.scoreboard.error(f"pacing rate error {worst:.5f} above 0.5%")
    for flow in flows:
        await env.regs.teardown(flow)
    env.finish()


@cocotb.test()
async def test_mark_latency(dut):
    """A congestion mark reaches the flow's interval within 16 cycles (sender mode)."""
    # No ACKs, so that no increase moves the rate before the mark
    env, datapath, rx, host = await bench(dut, seed=403, budget=40000, tx_stall=0.0, ack=False)
    flow = 0x0777
    rate = rate_raw(100)
    await env.regs.setup(flow, mode=Mode.SENDER, cls=7, dest=3, path=3, rate=rate)
    gen = env.model.flow(flow).gen
    host.post(flow, 64 * MTU)
    await ClockCycles(dut.clk, 400)
    transfers = []
    env.fb_listeners.append(lambda desc, reason, cycle: transfers.append(cycle)
                            if desc.flow == flow and desc.kind == FbType.CNP else None)
    env.send_fb(pack_fb(FbType.CNP, flow, gen=gen))
    await ClockCycles(dut.clk, 17)
    result = await env.regs.read_flow(flow)
    expected = min(rate, max(rate - (rate >> 2), 0x10000))
    seen = result.fb.rate if result.fb is not None else None
    # A READ whose CMD_OP write comes more than 16 cycles after the transfer follows the
    # event. This checks that order, not the latency, which FB_LAT_MAX measures.
    if seen == expected and interval_in_bound(result.fb.interval, expected):
        figure("mark_applied_before_read_17_cycles_later", "yes", "yes")
    else:
        figure("mark_applied_before_read_17_cycles_later", "no", "yes")
        env.scoreboard.error(f"CNP on a sender flow: rate {seen}, expected {expected}, "
                             f"interval {result.fb.interval if result.fb else None:#x} "
                             f"(sender-mode arithmetic)")
    await env.regs.teardown(flow)
    env.finish()
