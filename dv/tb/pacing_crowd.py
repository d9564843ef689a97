import time
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

from .bench import adopt_intervals, bank_flows, bench, rate_raw
from .desc import DecKind, Mode
from .env import figure

MTU = 4096
FLOWS = 64
PACKETS = 1000
STALL = 0.05
RATE_ERROR = 0.005
FRAC = 1 << 24
# Half the flows run at 16 bytes per cycle (one MTU per 256 cycles) and half
# at 32 (one per 128 cycles), so every 256 cycles all 64 flows meet in one
# cycle and every 128 cycles between them the faster half meets alone.
# Powers of two keep the interval close to a power of two, and a short
# packet then moves a chain by whole 1/16 or 1/32 cycles.
RATES = (16, 32)
# The first two packets place the chains. Packet 2 may leave late, so the rate
# is measured from packet 3 over the next 1,000 packets.
FIRST_MEASURED = 3


class SlotAligner:
    """Puts every flow's eligible times on one common cycle per packet period.

    Each flow sends one MTU, which starts its chain at its own pass time t0.
    Its second packet is short, L bytes, chosen so that the chain then runs
    through one common reference point. From the third packet on, every flow
    sends MTU packets, so its eligible times fall on the reference point plus
    whole periods of its own rate.
    """

    def __init__(self, env, host, packets):
        self.env = env
        self.host = host
        self.flows = set(packets)
        self.packets = packets
        self.reference = None
        self.short = {}
        env.scoreboard.listeners.append(self.on_decision)

    def start(self):
        for flow in sorted(self.flows):
            self.host.post(flow, MTU)

    def on_decision(self, dec, ts, state):
        if dec.flow not in self.flows or dec.kind != DecKind.DATA:
            return
        sent = len(state.record)
        if sent == 1:
            self.host.post(dec.flow, self._short_length(state, ts))
        elif sent == 2:
            self.host.post(dec.flow, (self.packets[dec.flow] - 2) * MTU)

    def _short_length(self, state, ts):
        interval = state.interval_raw
        period = MTU * interval
        if self.reference is None:
            # Aim at the middle of a cycle, so that an interval a little off
            # a power of two still keeps the flows of one period in one cycle.
            self.reference = ts * FRAC - FRAC // 2
        second = ts * FRAC + MTU * interval
        length = round(((self.reference - second) % period) / interval)
        length = min(max(length, 1), MTU) if length else MTU
        self.short[state.flow] = length
        return length


async def crowded_slot(dut, seed, bank=None, rates=RATES, name="pacing_slot", feedback=None):
    """64 flows of one class whose eligible times meet in one cycle.

    The flows are drawn at random, or all from one context bank, and take the
    given rates in turn. Every packet is acknowledged. feedback, if given, is
    started with the environment, the flows and a test of whether every flow
    has sent its packets, and adds feedback of its own.
    """
    wall = time.time()
    period = MTU // min(rates)
    measured = PACKETS + FIRST_MEASURED + 1
    env, datapath, rx, host = await bench(dut, seed=seed, budget=period * measured + 80000,
                                          tx_stall=STALL, receiver=False, ack=True)
    await env.regs.set_class(0, bdp=1 << 30)
    num_flows = env.model.build.num_flows
    if bank is None:
        flows = sorted(env.rng.sample(range(num_flows), FLOWS))
    else:
        flows = bank_flows(bank, FLOWS, limit=num_flows)
    # The faster flows keep sending while the slower ones finish their 1,000
    rate_of = {flow: rates[index % len(rates)] for index, flow in enumerate(flows)}
    packets = {flow: measured * rate_of[flow] // min(rates) for flow in flows}
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=0, dest=index % 16, path=index % 16,
                             rate=rate_raw(rate_of[flow]))
        env.model.flow(flow).record = []
    await adopt_intervals(env, flows)
    intervals = {env.model.flow(flow).interval_raw for flow in flows}
    figure(f"{name}_intervals_read", " ".join(f"{value:#x}" for value in sorted(
        value for value in intervals if value is not None)),
        " ".join(f"{(1 << 24) // rate:#x}" for rate in rates))
    if None in intervals:
        env.finish()
        return

    aligner = SlotAligner(env, host, packets)
    aligner.start()
    done = lambda: all(len(env.model.flow(flow).record) >= packets[flow] for flow in flows)
    if feedback is not None:
        cocotb.start_soon(feedback(env, flows, done))
    while not done() and env.cycle - env.start_cycle < env.cycle_budget - 2000:
        await ClockCycles(dut.clk, 1000)
    await ClockCycles(dut.clk, 200)

    # Eligible times are the model's, from the interval read back
    per_cycle = {}
    worst = {rate: 0.0 for rate in rates}
    late = {rate: 0 for rate in rates}
    for flow in flows:
        state = env.model.flow(flow)
        record = state.record
        if len(record) < packets[flow]:
            env.scoreboard.error(f"flow {flow} sent {len(record)} packets, expected "
                                 f"{packets[flow]}")
            continue
        for ts, length, elig in record[2:packets[flow]]:
            if elig is None:
                env.scoreboard.error(f"flow {flow}: no model eligible time at {ts}")
                continue
            late[rate_of[flow]] = max(late[rate_of[flow]], ts - elig)
            per_cycle[elig] = per_cycle.get(elig, 0) + 1
        window = record[FIRST_MEASURED:FIRST_MEASURED + PACKETS + 1]
        span = window[-1][0] - window[0][0]
        rate_seen = sum(length for _, length, _ in window[:-1]) / span
        programmed = state.rate / FRAC
        worst[rate_of[flow]] = max(worst[rate_of[flow]],
                                   abs(rate_seen - programmed) / programmed)
    crowd = max(per_cycle.values()) if per_cycle else 0
    sizes = Counter(per_cycle.values())
    figure(f"{name}_max_flows_per_cycle", crowd, f"{FLOWS}")
    figure(f"{name}_cycles_by_flows_eligible", " ".join(
        f"{size}:{count}" for size, count in sorted(sizes.items(), reverse=True)[:4]))
    figure(f"{name}_early_decisions", env.scoreboard.early, "0")
    for rate in rates:
        figure(f"{name}_worst_rate_error_{rate}", f"{worst[rate]:.5f}", f"{RATE_ERROR}")
        figure(f"{name}_max_lateness_cycles_{rate}", late[rate])
    figure(f"{name}_short_lengths", f"{min(aligner.short.values(), default=0)} to "
           f"{max(aligner.short.values(), default=0)}")
    figure(f"{name}_wall_seconds", f"{time.time() - wall:.0f}")
    if crowd < FLOWS:
        env.scoreboard.error(f"at most {crowd} flows were eligible in one cycle, "
                             f"expected {FLOWS}")
    if max(worst.values()) > RATE_ERROR:
        env.scoreboard.error(f"rate error {max(worst.values()):.5f} above {RATE_ERROR} with "
                             f"{crowd} flows in one slot")
    # Every packet is acknowledged, and the counters agree with the model
    if not await env.drain(limit=20000, quiet_cycles=500):
        env.scoreboard.error("ACKs did not drain")
    unacked = [flow for flow in flows
               if env.model.flow(flow).snd_una != env.model.flow(flow).post_end]
    if unacked:
        env.scoreboard.error(f"flows {unacked[:8]} not acknowledged to post_end")
    await env.regs.check_counters(classes=[0])
    for flow in flows:
        await env.regs.teardown(flow)
    env.finish()
