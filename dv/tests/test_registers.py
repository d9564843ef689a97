import cocotb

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
