import cocotb
from cocotb.triggers import ClockCycles

from tb.desc import CmdOp, Mode
from tb.env import Env
from tb.regs import COMMAND_CYCLES, Regs


@cocotb.test()
async def test_cmd_op_none(dut):
    """A write of op 0 to CMD_OP starts nothing: CMD_STATUS and IRQ_STATUS keep their values."""
    env = Env(dut, seed=2101, cycle_budget=20000)
    await env.start()
    regs = env.regs
    error = env.scoreboard.error
    flow = 0x0123

    result = await regs.setup(flow, mode=Mode.PULL, cls=0, dest=1, path=1, rate=1 << 24)
    # SETUP of a fresh flow completes with no error and generation 1
    expected_status = 1 << 8
    if result.status != expected_status:
        error(f"SETUP of flow {flow}: CMD_STATUS {result.status:#x}, expected "
              f"{expected_status:#x}")
    irq_before = await regs.rd(Regs.IRQ_STATUS)
    if irq_before != 0:
        error(f"IRQ_STATUS {irq_before:#x} before op 0, expected 0")

    # Op 0 is never handed to the model, which has no command to apply
    await regs.wr(Regs.CMD_OP, int(CmdOp.NOP))
    seen = [await regs.rd(Regs.CMD_STATUS)]
    # Any command would complete within the command bound
    await ClockCycles(dut.clk, COMMAND_CYCLES + 16)
    seen.append(await regs.rd(Regs.CMD_STATUS))
    irq_after = await regs.rd(Regs.IRQ_STATUS)
    env.log.info("CMD_STATUS after op 0: %s, IRQ_STATUS %#x", [f"{v:#x}" for v in seen],
                 irq_after)
    for when, status in zip(("at once", f"{COMMAND_CYCLES + 16} cycles"), seen):
        if status != result.status:
            error(f"CMD_STATUS {status:#x} {when} after op 0, expected {result.status:#x} "
                  f"as the SETUP left it")
    if irq_after != irq_before:
        error(f"IRQ_STATUS {irq_after:#x} after op 0, expected {irq_before:#x}")

    # The flow is untouched
    await regs.check_flow(flow)
    env.finish()
