import cocotb
from cocotb.triggers import ClockCycles

from tb import cover
from tb.bench import adopt_intervals, bench, rate_raw
from tb.desc import DecKind, Drop, FbType, Mode, pack_fb, pack_req
from tb.env import figure
from tb.regs import Regs

MTU = 4096


async def paced_run(env, host, flows, rng, cycles, per_flow):
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=index % 3, dest=index, path=index,
                             rate=rate_raw(rng.uniform(30, 120)))
        env.model.flow(flow).record = []
    await adopt_intervals(env, flows)
    for flow in flows:
        host.post(flow, per_flow)
    await ClockCycles(env.dut.clk, cycles)


def rate_errors(env, flows):
    worst = 0.0
    for flow in flows:
        state = env.model.flow(flow)
        record = state.record
        if len(record) < 10:
            env.scoreboard.error(f"flow {flow} sent only {len(record)} packets")
            continue
        span = record[-1][0] - record[0][0]
        sent = sum(length for _, length, _ in record[:-1])
        rate = sent / span
        programmed = state.rate / (1 << 24)
        worst = max(worst, abs(rate - programmed) / programmed)
    return worst


async def end_checks(env, flows):
    drained = await env.drain(limit=60000, quiet_cycles=1500)
    if not drained:
        env.scoreboard.error("traffic did not drain")
    env.scoreboard.check_quiet()
    for flow in flows:
        await env.regs.check_flow(flow)
    await env.regs.check_counters()


@cocotb.test()
async def test_time_base_wrap_64(dut):
    """Traffic across the 64-bit wrap of the time base: stamps, pacing and stored times."""
    start = (1 << 64) - 6000
    env, datapath, rx, host = await bench(dut, seed=301, budget=80000, time_value=start)
    flows = [0x0101 * k + 3 for k in range(8)]
    await paced_run(env, host, flows, env.rng, 14000, 512 * 1024)
    low = await env.regs.rd(Regs.TIME_LO)
    high = await env.regs.rd(Regs.TIME_HI)
    now = (high << 32) | low
    if now > 20000:
        env.scoreboard.error(f"TIME reads {now:#x} after the wrap")
    wrapped = sum(1 for f in flows for ts, _, _ in env.model.flow(f).record if ts >= 1 << 64)
    figure("wrap64_decisions_after_wrap", wrapped)
    if wrapped:
        cover.hit("decisions_across_time_base_wrap")
    if wrapped == 0:
        env.scoreboard.error("no decision after the 64-bit wrap")
    figure("wrap64_worst_rate_error", f"{rate_errors(env, flows):.5f}", "0.005")
    await end_checks(env, flows)
    env.finish()


@cocotb.test()
async def test_stored_time_wrap_32(dut):
    """Stored 32-bit times wrap while flows are paced: no early packet, rates hold."""
    start = (5 << 32) - 5000
    env, datapath, rx, host = await bench(dut, seed=302, budget=60000, time_value=start)
    flows = [0x0222 + 7 * k for k in range(8)]
    await paced_run(env, host, flows, env.rng, 12000, 384 * 1024)
    error = rate_errors(env, flows)
    figure("wrap32_worst_rate_error", f"{error:.5f}", "0.005")
    if error > 0.005:
        env.scoreboard.error(f"rate error {error:.5f} across the stored-time wrap")
    figure("wrap32_early_decisions", env.scoreboard.early, "0")
    if any(ts >= 5 << 32 for f in flows for ts, _, _ in env.model.flow(f).record):
        cover.hit("decisions_across_stored_time_wrap")
    await end_checks(env, flows)
    env.finish()


@cocotb.test()
async def test_offsets_far_half(dut):
    """Serial arithmetic with offsets in the far half of the 32-bit space.

    Every flow starts at offset 0 and only sending moves snd_una, so offsets
    near 2^32 are out of reach at the top level in a simulation. This test
    covers the comparisons against values 2^30 to 2^32 away instead.
    """
    env, datapath, rx, host = await bench(dut, seed=303, budget=40000, tx_stall=0.0,
                                          receiver=False)
    await env.regs.set_class(1, bdp=MTU)
    flow = 0x0F00
    await env.regs.setup(flow, mode=Mode.PULL, cls=1, dest=1, path=1, rate=rate_raw(2))
    gen = env.model.flow(flow).gen
    datapath.hold(flow)
    host.post(flow, MTU)
    await ClockCycles(dut.clk, 300)
    offsets = [(1 << 30) + 1, 0x80000000, 0x80000001, 0xFFFFFFFF, 0xC0000000, 1 << 30,
               (1 << 30) - 1]
    for offset in offsets:
        env.send_fb(pack_fb(FbType.GRANT, flow, gen=gen, offset=offset))
        await ClockCycles(dut.clk, 16)
    for offset in (0xFFFFF000, 0x80001000, 0x7FFFFFFF, MTU + 1):
        env.send_fb(pack_fb(FbType.ACK, flow, gen=gen, offset=offset))
        await ClockCycles(dut.clk, 16)
    for offset in (0xFFFFFFFF, 0x80000000):
        env.send_fb(pack_fb(FbType.NACK, flow, gen=gen, offset=offset))
        await ClockCycles(dut.clk, 16)
    for post_end in (0xFFFFF000, 0x90000000, (1 << 30) + MTU):
        env.send_req(pack_req(flow, gen, post_end))
        await ClockCycles(dut.clk, 16)
    await ClockCycles(dut.clk, 300)
    result = await env.regs.check_flow(flow)
    await env.regs.check_counters()
    await env.regs.teardown(flow)
    env.finish()
