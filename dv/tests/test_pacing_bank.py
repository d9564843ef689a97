import cocotb
from cocotb.triggers import RisingEdge

from tb.desc import FbType, pack_fb
from tb.pacing_crowd import crowded_slot

RCC_BUILD = "layout"

# Every pop of the crowded slot and every ACK that follows it meet on the
# TX and FB tables of this one context bank.
BANK = 9


@cocotb.test()
async def test_crowded_slot_one_bank(dut):
    """64 flows of one context bank at 16 bytes per cycle meet in one slot every 256 cycles."""
    await crowded_slot(dut, seed=452, bank=BANK, rates=(16,), name="pacing_bank")


async def duplicate_grants(env, flows, done):
    """A GRANT of one of the flows in every cycle that s_axis_fb takes one, each at the flow's
    own grant_end, so that it is read and dropped as a duplicate."""
    env.scoreboard.flood_bank(BANK)
    index = 0
    while not done():
        await RisingEdge(env.dut.clk)
        if env.fb_source.count() < 2:
            state = env.model.flow(flows[index % len(flows)])
            env.send_fb(pack_fb(FbType.GRANT, state.flow, gen=state.gen, offset=state.grant_end))
            index += 1


@cocotb.test()
async def test_crowded_slot_one_bank_flood(dut):
    """The same 64 flows while s_axis_fb is never idle: duplicate GRANTs of those flows fill every
    cycle that the ACKs leave, so feedback would take the bank in every cycle."""
    await crowded_slot(dut, seed=453, bank=BANK, rates=(16,), name="pacing_bank_flood",
                       feedback=duplicate_grants)
