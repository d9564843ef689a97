import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import adopt_intervals, bench, rate_raw
from tb.desc import Mode
from tb.env import figure
from tb.model import FRAC

# Runs on the narrow build, whose 20-bit stored times alias after 2^20 cycles.
RCC_BUILD = "narrow"

MTU = 4096
STAMP_W = 20
# Timing bounds: a due flow decides within DUE_BOUND cycles of its event, and
# one idle past half the stored-time range may take one level-0 span and its
# last spacing more.
DUE_BOUND = 64
LEVEL0_SPAN = 1020


@cocotb.test()
async def test_idle_past_alias(dut):
    """DR4: flows idle past half and past all of the stored-time range send again in bound."""
    spacing = 2000
    budget = (1 << STAMP_W) + 80000
    env, datapath, rx, host = await bench(dut, seed=501, budget=budget, tx_stall=0.0)
    if env.model.build.stamp_w != STAMP_W:
        env.scoreboard.error(f"model stamp_w {env.model.build.stamp_w}, run RCC_BUILD=narrow")
    aliased, half = 0x0101, 0x0202
    for flow in (aliased, half):
        await env.regs.setup(flow, mode=Mode.PULL, cls=1, dest=1, path=1,
                             rate=rate_raw(MTU / spacing))
        env.model.flow(flow).record = []
    await adopt_intervals(env, [aliased, half])
    host.post(aliased, 2 * MTU)
    host.post(half, 2 * MTU)
    await ClockCycles(dut.clk, spacing + 1500)
    for flow in (aliased, half):
        if len(env.model.flow(flow).record) != 2:
            env.scoreboard.error(f"flow {flow}: {len(env.model.flow(flow).record)} packets "
                                 f"before the idle stretch, expected 2")
    await env.drain(limit=5000, quiet_cycles=300)

    # Idle until the half flow's stored time is 2^19 + 10 old, then post to it
    last = env.model.flow(half).record[-1][0]
    target = last + (1 << (STAMP_W - 1)) + 10
    await env.idle(target - env.now())
    post_now = env.now()
    count = len(env.model.flow(half).record)
    host.post(half, MTU)
    await ClockCycles(dut.clk, LEVEL0_SPAN + 2 * DUE_BOUND)
    record = env.model.flow(half).record
    if len(record) == count:
        env.scoreboard.error("flow idle for 2^19 cycles did not send within the bound")
    else:
        wait = record[count][0] - post_now
        figure("alias_half_wait_cycles", wait, f"<={LEVEL0_SPAN + DUE_BOUND}")
        if wait > LEVEL0_SPAN + DUE_BOUND:
            env.scoreboard.error(f"flow idle for 2^19 cycles waited {wait} cycles")
    await env.drain(limit=5000, quiet_cycles=300)

    # Idle until the aliased flow's eligible time reads as 100 cycles ago
    state = env.model.flow(aliased)
    elig = state.elig_lo >> 24
    target = elig + (1 << STAMP_W) + 100
    await env.idle(target - env.now())
    post_now = env.now()
    count = len(state.record)
    last_spacing = -(-env.model.spacing_bounds(state)[1] // FRAC)
    host.post(aliased, 3 * MTU)
    bound = last_spacing + LEVEL0_SPAN + DUE_BOUND
    await ClockCycles(dut.clk, bound + 3 * spacing)
    record = env.model.flow(aliased).record
    if len(record) < count + 3:
        env.scoreboard.error(f"aliased flow sent {len(record) - count} of 3 packets")
    else:
        wait = record[count][0] - post_now
        gaps = [record[k + 1][0] - record[k][0] for k in range(count, count + 2)]
        figure("alias_full_wait_cycles", wait, f"<={bound}")
        # Exact eligibility is the scoreboard's check; here only a catch-up burst fails.
        figure("alias_full_gaps_cycles", "/".join(str(g) for g in gaps), f">={spacing // 2}")
        if wait > bound:
            env.scoreboard.error(f"aliased flow waited {wait} cycles, bound {bound}")
        if min(gaps) < spacing // 2:
            env.scoreboard.error(f"aliased flow burst after the idle stretch: gaps {gaps}")
    await env.drain(limit=10000, quiet_cycles=500)
    for flow in (aliased, half):
        await env.regs.check_flow(flow)
    env.finish()


@cocotb.test()
async def test_spacing_clamp(dut):
    """The lowest rate spaces two packets by the clamp of 2^(stamp_w - 2) cycles, not less."""
    clamp = 1 << (STAMP_W - 2)
    env, datapath, rx, host = await bench(dut, seed=502, budget=clamp + 30000, tx_stall=0.0)
    flow = 0x0303
    await env.regs.setup(flow, mode=Mode.PULL, cls=1, dest=1, path=1, rate=256)
    state = env.model.flow(flow)
    state.record = []
    await adopt_intervals(env, [flow])
    if state.interval_raw is not None and MTU * state.interval_raw <= clamp << 24:
        env.scoreboard.error(f"interval {state.interval_raw:#x} spaces an MTU within the clamp")
    host.post(flow, 2 * MTU)
    await ClockCycles(dut.clk, 3000)
    if len(state.record) != 1:
        env.scoreboard.error(f"flow sent {len(state.record)} packets before the clamp, expected 1")
        env.finish()
        return
    await env.drain(limit=5000, quiet_cycles=300)

    # Sleep until shortly before the clamp ends, then watch the second packet
    first = state.record[0][0]
    await env.idle(first + clamp - 2000 - env.now())
    await ClockCycles(dut.clk, 2000 + LEVEL0_SPAN + 2 * DUE_BOUND)
    if len(state.record) != 2:
        env.scoreboard.error(f"flow sent {len(state.record)} packets by the clamp's end, "
                             f"expected 2")
    else:
        gap = state.record[1][0] - first
        figure("clamp_gap_cycles", gap, f"{clamp} to {clamp + DUE_BOUND}")
        if not clamp <= gap <= clamp + DUE_BOUND:
            env.scoreboard.error(f"second packet {gap} cycles after the first, clamp {clamp}")
    await env.drain(limit=5000, quiet_cycles=300)
    await env.regs.check_flow(flow)
    await env.regs.teardown(flow)
    env.finish()


async def post_after_alias(env, host, flow, setup_now, lead):
    """Post one MTU when the flow's SETUP lies lead cycles short of the stored-time range."""
    state = env.model.flow(flow)
    await env.idle(setup_now + (1 << STAMP_W) - lead - env.now())
    post_now = env.now()
    count = len(state.record)
    host.post(flow, MTU)
    # Wait past the bound for a late decision, so the checks after it still hold
    limit = env.cycle + (1 << (STAMP_W - 2))
    while len(state.record) == count and env.cycle < limit:
        await ClockCycles(env.dut.clk, 50)
    if len(state.record) == count:
        env.scoreboard.error(f"flow {flow:#06x} sent nothing after its POST")
        return None
    wait = state.record[count][0] - post_now
    if wait > DUE_BOUND + LEVEL0_SPAN:
        env.scoreboard.error(f"flow {flow:#06x} sent {wait} cycles after its POST, "
                             f"bound {DUE_BOUND + LEVEL0_SPAN}")
    return wait


@cocotb.test()
async def test_wake_after_alias(dut):
    """A flow woken after its stored pass time reads as 1,600 cycles ahead sends in bound."""
    budget = (1 << STAMP_W) + (1 << (STAMP_W - 1)) + 40000
    env, datapath, rx, host = await bench(dut, seed=503, budget=budget, tx_stall=0.0)
    if env.model.build.stamp_w != STAMP_W:
        env.scoreboard.error(f"model stamp_w {env.model.build.stamp_w}, run RCC_BUILD=narrow")
    fresh, renewed = 0x0232, 0x0345

    # Set up and never sent, so its TX word is never written
    await env.regs.setup(fresh, mode=Mode.PULL, cls=1, dest=2, path=1, rate=rate_raw(100))
    fresh_setup = env.now()
    env.model.flow(fresh).record = []

    # Sent in one generation, set up again and left idle with a TX word of the old one
    await env.regs.setup(renewed, mode=Mode.PULL, cls=1, dest=3, path=2, rate=rate_raw(100))
    host.post(renewed, MTU)
    await env.drain(limit=5000, quiet_cycles=300)
    await env.regs.teardown(renewed)
    await ClockCycles(dut.clk, 3000)
    await env.regs.setup(renewed, mode=Mode.PULL, cls=1, dest=3, path=2, rate=rate_raw(100))
    renewed_setup = env.now()
    env.model.flow(renewed).record = []
    await adopt_intervals(env, [fresh, renewed])
    await env.drain(limit=5000, quiet_cycles=300)

    lead = 1600
    for name, flow, setup_now in (("fresh", fresh, fresh_setup),
                                  ("renewed", renewed, renewed_setup)):
        wait = await post_after_alias(env, host, flow, setup_now, lead)
        if wait is not None:
            figure(f"alias_wake_{name}_wait_cycles", wait, f"<={DUE_BOUND + LEVEL0_SPAN}")
        await env.drain(limit=5000, quiet_cycles=300)
    for flow in (fresh, renewed):
        await env.regs.check_flow(flow)
    env.finish()
