import cocotb

from tb.pacing_crowd import crowded_slot

RCC_BUILD = "layout"


@cocotb.test()
async def test_crowded_slot(dut):
    """64 flows at 16 and 32 bytes per cycle meet in one level-0 slot every 256 cycles."""
    await crowded_slot(dut, seed=451)
