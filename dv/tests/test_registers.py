import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bench, rate_raw
from tb.desc import Mode
from tb.env import Env
from tb.regs import OKAY, SLVERR, Regs

# Strobe patterns one AXI4-Lite write can carry, as (first byte, bytes)
PARTIAL_STROBES = [(0, 1), (1, 1), (2, 1), (3, 1), (0, 2), (1, 2), (2, 2), (0, 3), (1, 3)]


@cocotb.test()
async def test_partial_strobe(dut):
    """A write without all four byte strobes answers SLVERR and changes nothing."""
    env = Env(dut, seed=3, cycle_budget=40000)
    await env.reset()
    regs = env.regs
    error = env.scoreboard.error

    # Legal values that differ in every byte, so any lane taken would show
    cases = [
        (Regs.MTU, 1500, 9000),
        (Regs.UNREACH, 0x01020304, 0x3A6B5C4D),
        (Regs.FLOWLET_GAP, 0x00112233, 0x3FFEEDDC),
        (Regs.CMD_RATE, 0x11223344, 0x55667788),
        (Regs.cls_reg(2, Regs.CLS_QUANTUM), 4096, 0x9A5B),
        (Regs.cls_reg(5, Regs.CLS_BDP), 0x00A0B0C0, 0x0D0E0F10),
        (Regs.cls_reg(7, Regs.CLS_MAX_LAG), 0x00010203, 0x2C3D4E5F),
    ]
    for address, kept, offered in cases:
        await regs.wr(address, kept)
        for first, count in PARTIAL_STROBES:
            data = offered.to_bytes(4, "little")[first:first + count]
            response = await env.axil.write(address + first, data)
            strobe = ((1 << count) - 1) << first
            if int(response.resp) != SLVERR:
                error(f"write of {address:#06x} with strobe {strobe:#06b} answered "
                      f"{int(response.resp)}, expected SLVERR")
            seen = await regs.rd(address)
            if seen != kept:
                error(f"write of {address:#06x} with strobe {strobe:#06b} changed it to "
                      f"{seen:#x} from {kept:#x}")

    # The full strobe still writes every one of them
    for address, _, offered in cases:
        if await regs.write(address, offered) != OKAY:
            error(f"full write of {offered:#x} to {address:#06x} refused")
        seen = await regs.rd(address)
        if seen != offered:
            error(f"full write of {offered:#x} to {address:#06x} read back {seen:#x}")
    env.finish()


# Feedback latency bound, stream transfer to the FB write, queueing included
FB_LATENCY_BOUND = 16


@cocotb.test()
async def test_fb_lat_max_access(dut):
    """FB_LAT_MAX resets to 0, any whole write clears it with OKAY, partial strobes SLVERR."""
    env = Env(dut, seed=5, cycle_budget=20000)
    await env.reset()
    regs = env.regs
    error = env.scoreboard.error
    seen = await regs.rd(Regs.FB_LAT_MAX)
    if seen != 0:
        error(f"FB_LAT_MAX resets to {seen:#x}")
    for value in (0, 0xFF, 0xFFFFFFFF, 0x12345600):
        if await regs.write(Regs.FB_LAT_MAX, value) != OKAY:
            error(f"write of {value:#x} to FB_LAT_MAX refused")
        seen = await regs.rd(Regs.FB_LAT_MAX)
        if seen != 0:
            error(f"FB_LAT_MAX reads {seen:#x} after a write of {value:#x}")
    for first, count in PARTIAL_STROBES:
        response = await env.axil.write(Regs.FB_LAT_MAX + first, bytes(count))
        if int(response.resp) != SLVERR:
            error(f"partial write of FB_LAT_MAX at byte {first} answered {int(response.resp)}")
    env.finish()


@cocotb.test()
async def test_fb_lat_max_traffic(dut):
    """After pull-mode traffic FB_LAT_MAX holds a latency within the bound, and a write clears it."""
    env, datapath, rx, host = await bench(dut, seed=7, budget=60000)
    regs = env.regs
    error = env.scoreboard.error
    rng = env.rng
    flows = rng.sample(range(env.model.build.num_flows), 8)
    for flow in flows:
        await regs.setup(flow, mode=Mode.PULL, cls=0, dest=rng.randrange(env.model.build.num_dests),
                         path=rng.randrange(16), rate=rate_raw(100))
    for flow in flows:
        env.after(rng.randint(10, 500), lambda flow=flow: host.post(flow, 3 * 4096))
    await ClockCycles(dut.clk, 600)
    if not await env.drain(limit=30000, quiet_cycles=1000):
        error("traffic did not drain")
    worst = await regs.rd(Regs.FB_LAT_MAX)
    if not 1 <= worst <= FB_LATENCY_BOUND:
        error(f"FB_LAT_MAX reads {worst} after traffic, expected 1 to {FB_LATENCY_BOUND}")
    await regs.wr(Regs.FB_LAT_MAX, 0)
    seen = await regs.rd(Regs.FB_LAT_MAX)
    if seen != 0:
        error(f"FB_LAT_MAX reads {seen} after a clear on an idle engine")
    env.finish()
