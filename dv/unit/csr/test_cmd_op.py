"""Unit tests of the command registers: op 0 of CMD_OP starts nothing."""

import cocotb
from cocotb.triggers import ClockCycles

from test_csr import CMD_OP, CMD_STATUS, IRQ_STATUS, Bench

CMD_FLOW = 0x0040
OP_NONE = 0
OP_READ = 4
OP_UNKNOWN = 7
BUSY = 0x1
ERROR = 0x2
IRQ_COMMAND = 0x2
# A command in this bench completes a few cycles after CMD_OP, far inside this
SETTLE_CYCLES = 64


async def run_command(bench, op):
    await bench.write(CMD_OP, op)
    await ClockCycles(bench.dut.clk, SETTLE_CYCLES)
    return await bench.rd(CMD_STATUS)


async def expect_unchanged(bench, before, irq_before, after_what):
    """Write op 0 and check that CMD_STATUS and IRQ_STATUS keep their values."""
    resp = await bench.write(CMD_OP, OP_NONE)
    first = await bench.rd(CMD_STATUS)
    await ClockCycles(bench.dut.clk, SETTLE_CYCLES)
    later = await bench.rd(CMD_STATUS)
    irq = await bench.rd(IRQ_STATUS)
    if resp != 0:
        bench.error(f"op 0 after {after_what}: write answered {resp}")
    for when, status in (("at once", first), (f"{SETTLE_CYCLES} cycles on", later)):
        if status != before:
            bench.error(f"op 0 after {after_what}: CMD_STATUS {status:#x} {when}, "
                        f"expected {before:#x}")
    if irq != irq_before:
        bench.error(f"op 0 after {after_what}: IRQ_STATUS {irq:#x}, expected {irq_before:#x}")


@cocotb.test()
async def test_op_none(dut):
    """Op 0 after reset, after a command that passed and after one that failed changes nothing."""
    bench = Bench(dut)
    await bench.start()

    # After reset: idle, no error
    await expect_unchanged(bench, await bench.rd(CMD_STATUS), 0, "reset")

    # After a READ that completed without error
    await bench.write(CMD_FLOW, 5)
    status = await run_command(bench, OP_READ)
    if status & (BUSY | ERROR):
        bench.error(f"READ of flow 5 ended with CMD_STATUS {status:#x}")
    await expect_unchanged(bench, status, 0, "a READ")

    # After op 7, which completes with error and sets IRQ_STATUS bit 1
    status = await run_command(bench, OP_UNKNOWN)
    irq = await bench.rd(IRQ_STATUS)
    if status & (BUSY | ERROR) != ERROR or irq != IRQ_COMMAND:
        bench.error(f"op 7 ended with CMD_STATUS {status:#x} and IRQ_STATUS {irq:#x}")
    await expect_unchanged(bench, status, irq, "op 7")

    # With the interrupt cleared, op 0 does not raise it again
    await bench.write(IRQ_STATUS, IRQ_COMMAND)
    await expect_unchanged(bench, status, 0, "op 7 and a clear of IRQ_STATUS")
    bench.finish()
