import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.bench import bank_flows, bench, rate_raw
from tb.desc import FbType, Mode, pack_fb, seq_add
from tb.env import figure
from tb.readback import quiesce

MTU = 4096
FB_LATENCY_BOUND = 16
BANK = 5
SHORT_RUN = 16
LONG_RUN = 48


class LatencyMonitor:
    """Worst transfer-to-write latency that the context store reports for feedback events."""

    def __init__(self, dut):
        self.store = dut.u_ctx_store
        self.worst = 0
        self.count = 0
        cocotb.start_soon(self._watch(dut))

    async def _watch(self, dut):
        while True:
            await RisingEdge(dut.clk)
            if self.store.fb_lat_valid_o.value == 1:
                self.count += 1
                self.worst = max(self.worst, int(self.store.fb_lat_o.value))


async def grant_runs(dut, seed, run, rounds):
    """GRANTs of distinct pull flows of one bank offered on consecutive cycles."""
    env, _, _, _ = await bench(dut, seed=seed, budget=100000, receiver=False, ack=False)
    flows = bank_flows(BANK, run, start=0x0400)
    for flow in flows:
        await env.regs.setup(flow, mode=Mode.PULL, cls=0, dest=flow & 0xFF, path=flow & 0xF,
                             rate=rate_raw(100))
    monitor = LatencyMonitor(dut)
    for step in range(rounds):
        for flow in flows:
            state = env.model.flow(flow)
            env.send_fb(pack_fb(FbType.GRANT, flow, gen=state.gen,
                                offset=seq_add(state.grant_end, MTU * (step + 1))))
        await quiesce(env, limit=20000)
    figure(f"bank_run_{run}_fb_latency_max_cycles", monitor.worst, f"<={FB_LATENCY_BOUND}")
    if monitor.count < run * rounds:
        env.scoreboard.error(f"{monitor.count} feedback events measured, {run * rounds} sent")
    if monitor.worst > FB_LATENCY_BOUND:
        env.scoreboard.error(f"feedback latency up to {monitor.worst} cycles in runs of {run} "
                             f"flows of one bank, bound {FB_LATENCY_BOUND}")
    await env.regs.check_counters(classes=[0])
    env.finish()


@cocotb.test()
async def test_bank_hot_flow(dut):
    """One flow of a bank every 6 cycles while 30 other flows of that bank get one event each
    every 4 cycles, so the hot flow's buffered write is pinned throughout."""
    env, _, _, _ = await bench(dut, seed=1103, budget=100000, receiver=False, ack=False)
    flows = bank_flows(BANK, 31, start=0x0800)
    hot, others = flows[0], flows[1:]
    for flow in flows:
        await env.regs.setup(flow, mode=Mode.PULL, cls=0, dest=flow & 0xFF, path=flow & 0xF,
                             rate=rate_raw(100))
    monitor = LatencyMonitor(dut)
    sent = 0
    hot_grant = env.model.flow(hot).grant_end
    for cycle in range(4 * len(others)):
        if cycle % 6 == 0:
            hot_grant = seq_add(hot_grant, MTU)
            env.send_fb(pack_fb(FbType.GRANT, hot, gen=env.model.flow(hot).gen,
                                offset=hot_grant))
            sent += 1
        if cycle % 4 == 0:
            state = env.model.flow(others[cycle // 4])
            env.send_fb(pack_fb(FbType.GRANT, state.flow, gen=state.gen,
                                offset=seq_add(state.grant_end, MTU)))
            sent += 1
        await ClockCycles(dut.clk, 1)
    await quiesce(env, limit=20000)
    figure("bank_hot_flow_fb_latency_max_cycles", monitor.worst, f"<={FB_LATENCY_BOUND}")
    if monitor.count < sent:
        env.scoreboard.error(f"{monitor.count} feedback events measured, {sent} sent")
    if monitor.worst > FB_LATENCY_BOUND:
        env.scoreboard.error(f"feedback latency up to {monitor.worst} cycles beside a hot flow "
                             f"of the bank, bound {FB_LATENCY_BOUND}")
    await env.regs.check_counters(classes=[0])
    env.finish()


@cocotb.test()
async def test_bank_run_short(dut):
    """Runs of 16 distinct flows of one bank, one event each on consecutive cycles."""
    await grant_runs(dut, seed=1101, run=SHORT_RUN, rounds=6)


@cocotb.test()
async def test_bank_run_long(dut):
    """Runs of 48 distinct flows of one bank on consecutive cycles, above the bank's rate."""
    await grant_runs(dut, seed=1102, run=LONG_RUN, rounds=2)
