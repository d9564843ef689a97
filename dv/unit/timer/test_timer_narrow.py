"""Timer unit tests on the narrow stored-time build, across the stamp wrap."""

import cocotb

import test_timer as base

TOPLEVEL = "tb_timer_narrow"


@cocotb.test()
async def test_arm_expire_narrow(dut):
    """Arm then expire on the narrow build."""
    bench = base.Bench(dut, seed=11)
    await bench.reset()
    await base.arm_and_expire(bench)


@cocotb.test()
async def test_disarm_race_narrow(dut):
    """DR1 race on the narrow build."""
    bench = base.Bench(dut, seed=12)
    await bench.reset()
    await base.disarm_race(bench)


@cocotb.test()
async def test_incast_narrow(dut):
    """DR8 incast of 300 flows on the narrow build."""
    bench = base.Bench(dut, seed=13)
    await bench.reset()
    await base.incast(bench, 300)


@cocotb.test()
async def test_stamp_wrap(dut):
    """Deadlines across the 20-bit stored-time wrap, with bits above it set in now."""
    stamp_w = base.CONFIGS[int(dut.CfgSel.value)]["stamp_w"]
    start = (5 << 40) + (1 << stamp_w) * 7 - 6000
    bench = base.Bench(dut, seed=14, now_start=start)
    await bench.reset()
    await base.both_ports_random(bench, 16000, 300, (200, 9000))


@cocotb.test()
async def test_stamp_wrap_32(dut):
    """Deadlines across the wrap of the 32-bit stamp field, with long deadlines."""
    stamp_w = base.CONFIGS[int(dut.CfgSel.value)]["stamp_w"]
    start = (1 << 32) - 3000
    bench = base.Bench(dut, seed=15, now_start=start)
    await bench.reset()
    horizon = 1 << (stamp_w - 2)
    flows = bench.rng.sample(range(bench.flows), 40)
    bench.policy = base.disarm_policy(bench)
    for index, flow in enumerate(flows):
        await bench.step(tx=(flow, 1000 + 150 * index))
    # Deadlines at the horizon stay armed, never read as expired.
    far = bench.rng.sample([flow for flow in range(bench.flows) if flow not in flows], 40)
    for flow in far:
        await bench.step(fb=(base.REFRESH, flow, horizon, 0))
    await bench.idle(8000 + 3 * bench.scan_bound)
    await bench.drain()
    for flow in flows:
        if bench.model.entries[flow].checks != 1:
            bench.error(f"flow {flow} got {bench.model.entries[flow].checks} checks")
    for flow in far:
        if bench.model.entries[flow].checks:
            bench.error(f"flow {flow} with a deadline {horizon} ahead fired early")
    bench.finish()


@cocotb.test()
async def test_both_ports_same_flow_narrow(dut):
    """Both request ports every cycle on one flow and a few flows of one bank."""
    bench = base.Bench(dut, seed=16)
    await bench.reset()
    await base.both_ports_same(bench, 20000)


@cocotb.test()
async def test_full_rate_one_bank_narrow(dut):
    """Both ports every cycle on the 64 flows of one table bank."""
    bench = base.Bench(dut, seed=17)
    await bench.reset()
    await base.one_bank(bench, 20000)
