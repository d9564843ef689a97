import os
import sys

import cocotb
from cocotb.triggers import FallingEdge

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests"))

import test_pull  # noqa: E402
import test_smoke  # noqa: E402

RCC_BUILD = "layout"

# Outputs that steer a handshake or an interrupt. The data buses are judged by
# the scoreboard, which reads them only under their valid.
CONTROL_OUTPUTS = (
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "s_axis_fb_tready",
    "s_axis_req_tready",
    "m_axis_tx_tvalid",
    "m_axis_grant_tvalid",
    "irq",
)
REPORT_LIMIT = 20


class KnownOutputs:
    """Every control output must be 0 or 1 in every cycle after reset.

    The netlist starts from X. Outputs are sampled at the falling clock edge,
    once rst_n has been seen low and then high, in every cycle in which rst_n
    is high.
    """

    def __init__(self, dut):
        self.dut = dut
        self.handles = [(name, getattr(dut, name)) for name in CONTROL_OUTPUTS]
        self.cycles = 0
        self.unknown = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._watch())

    def stop(self):
        if self.task is not None:
            self.task.cancel()

    async def _watch(self):
        dut = self.dut
        edge = FallingEdge(dut.clk)
        seen_reset = False
        while True:
            await edge
            reset = str(dut.rst_n.value)
            if reset == "0":
                seen_reset = True
                continue
            if reset != "1" or not seen_reset:
                continue
            self.cycles += 1
            for name, handle in self.handles:
                value = str(handle.value)
                if value not in ("0", "1"):
                    self.unknown.append((self.cycles, name, value))
                    if len(self.unknown) <= REPORT_LIMIT:
                        dut._log.error(f"{name} is {value} in cycle {self.cycles} after reset")

    def check(self):
        if not self.cycles:
            raise AssertionError("no cycle after reset was watched")
        if self.unknown:
            first = ", ".join(f"{name}={value} in cycle {cycle}"
                              for cycle, name, value in self.unknown[:5])
            raise AssertionError(f"{len(self.unknown)} unknown control outputs after reset: "
                                 f"{first}")
        cocotb.log.info(f"control outputs known in all {self.cycles} cycles after reset")


async def run_watched(dut, test):
    watch = KnownOutputs(dut)
    watch.start()
    try:
        await test.func(dut)
    finally:
        watch.stop()
    watch.check()


@cocotb.test()
async def test_reset_values(dut):
    """The smoke test of reset values, with control outputs watched."""
    await run_watched(dut, test_smoke.test_reset_values)


# A short pull-mode case, because the netlist simulates slowly
@cocotb.test()
async def test_grant_cut(dut):
    """Grants that end inside a packet (test_pull), with control outputs watched."""
    await run_watched(dut, test_pull.test_grant_cut)
