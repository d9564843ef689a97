import os
import sys
import time

import cocotb
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests"))

import test_pull  # noqa: E402
import test_smoke  # noqa: E402
from tb.env import CLOCK_PERIOD_NS  # noqa: E402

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
# The netlist runs about a cycle a second, so progress is logged
PROGRESS_CYCLES = 500


class KnownOutputs:
    """Every control output must be 0 or 1 in every cycle after reset.

    The netlist starts from X. Outputs are sampled at the falling clock edge,
    once rst_n has been seen low and then high, in every cycle in which rst_n
    is high. The edges seen are counted against the simulated time, so a
    missed sample fails the check as well.
    """

    def __init__(self, dut):
        self.dut = dut
        self.handles = [(name, getattr(dut, name)) for name in CONTROL_OUTPUTS]
        self.cycles = 0
        self.edges = 0
        self.first_time = None
        self.last_time = None
        self.unknown = []
        self.task = None
        self.wall_start = time.monotonic()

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
            if self.first_time is not None:
                self.edges += 1
                self.last_time = get_sim_time(unit="ns")
            if reset == "0":
                seen_reset = True
                continue
            if reset != "1" or not seen_reset:
                continue
            if self.first_time is None:
                self.first_time = get_sim_time(unit="ns")
                self.last_time = self.first_time
                self.edges = 1
            self.cycles += 1
            if self.cycles % PROGRESS_CYCLES == 0:
                seconds = time.monotonic() - self.wall_start
                dut._log.info(f"{self.cycles} cycles after reset watched in {seconds:.0f} s, "
                              f"{len(self.unknown)} unknown outputs")
            for name, handle in self.handles:
                value = str(handle.value)
                if value not in ("0", "1"):
                    self.unknown.append((self.cycles, name, value))
                    if len(self.unknown) <= REPORT_LIMIT:
                        dut._log.error(f"{name} is {value} in cycle {self.cycles} after reset")

    def summary(self):
        first = ", ".join(f"{name}={value} in cycle {cycle}"
                          for cycle, name, value in self.unknown[:5])
        return f"{len(self.unknown)} unknown control outputs after reset: {first}"

    def check(self):
        if not self.cycles:
            raise AssertionError("no cycle after reset was watched")
        span = round((self.last_time - self.first_time) / CLOCK_PERIOD_NS) + 1
        if self.edges != span:
            raise AssertionError(f"{self.edges} falling edges sampled over {span} clock periods")
        if self.unknown:
            raise AssertionError(self.summary())
        cocotb.log.info(f"control outputs known in all {self.cycles} cycles after reset")


async def run_watched(dut, test):
    watch = KnownOutputs(dut)
    watch.start()
    try:
        await test.func(dut)
    finally:
        watch.stop()
        if watch.unknown:
            cocotb.log.error(watch.summary())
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
