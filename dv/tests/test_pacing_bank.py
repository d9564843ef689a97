import cocotb

from tb.pacing_crowd import crowded_slot

RCC_BUILD = "layout"

# Every pop of the crowded slot and every ACK that follows it meet on the
# TX and FB tables of this one context bank.
BANK = 9


@cocotb.test()
async def test_crowded_slot_one_bank(dut):
    """64 flows of one context bank at 16 bytes per cycle meet in one slot every 256 cycles."""
    await crowded_slot(dut, seed=452, bank=BANK, rates=(16,), name="pacing_bank")
