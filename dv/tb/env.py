import heapq
import itertools
import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSource)

from .desc import FB_DESC, GRANT_DESC, REQ_DESC, unpack_beat
from .model import TX_PIPE_DEPTH, BuildConfig, Model
from .ports import ReadySink
from .regs import MasterAccess, RawAccess, Regs
from .scoreboard import Scoreboard
from .timer_model import WATCH_PERIOD

CLOCK_PERIOD_NS = 2


def _bit(handle):
    return str(handle.value) == "1"


def pause_generator(rng, probability):
    """Stall on a random share of cycles."""
    while True:
        yield rng.random() < probability


def build_config():
    """Table sizes of the simulated build; the default build is full size."""
    size = os.environ.get("RCC_BUILD", "full")
    if size in ("layout", "narrow"):
        return BuildConfig(num_flows=1024, num_dests=256,
                           stamp_w=20 if size == "narrow" else 32)
    return BuildConfig()


def stimulus_seed(seed):
    """The test's own seed, moved by the run's SEED so that SEED 1 keeps the suite's stimulus."""
    run_seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    return seed + 1_000_000 * (run_seed - 1)


class CycleBudgetExceeded(Exception):
    pass


class Env:
    def __init__(self, dut, seed=1, tx_stall=0.0, grant_stall=0.0, cycle_budget=100000,
                 raw_axil=False):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        for port in ("s_axis_fb", "s_axis_req", "m_axis_tx", "m_axis_grant", "s_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{port}").setLevel(logging.WARNING)
        self.seed = stimulus_seed(seed)
        self.rng = random.Random(self.seed)
        self.cycle = 0
        self.cycle_budget = cycle_budget
        self.in_reset = True
        self.model = Model(build_config())
        self.scoreboard = Scoreboard(self)
        # Looked up at each report, so that a test holding READ errors holds these too
        self.model.timer.report = lambda text: self.scoreboard.error(text)
        self.model.timer.streams_watched = True
        self.model.timer.service_wait = self.scoreboard.service_bound

        self.fb_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_fb"), dut.clk,
                                         dut.rst_n, reset_active_level=False)
        self.req_source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_req"), dut.clk,
                                          dut.rst_n, reset_active_level=False)
        # Idle input data is driven to 0 rather than left unknown
        dut.s_axis_fb_tdata.setimmediatevalue(0)
        dut.s_axis_req_tdata.setimmediatevalue(0)
        self.tx_sink = ReadySink(dut.m_axis_tx_tready, dut.clk, dut.rst_n)
        self.grant_sink = ReadySink(dut.m_axis_grant_tready, dut.clk, dut.rst_n)
        if raw_axil:
            self.axil = None
            self.regs = Regs(self, RawAccess(dut))
        else:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
            self.regs = Regs(self, MasterAccess(self.axil))
        self.set_stall(tx_stall, grant_stall)

        self.scheduled = []
        self.sequence = itertools.count()
        self.fb_listeners = []
        self.req_listeners = []
        self.cycle_hooks = []
        self.grants = []
        self.fb_accepted = 0
        self.req_accepted = 0
        self.fb_offered_cycles = 0
        self.tx_beats = 0
        self.reset_violations = 0
        self.fb_drops_seen = {}
        self.check_period = 1000
        # Every decision of a pass stamped before this cycle has been seen
        self.seen_cycle = 0
        self.sleeping = False
        self.wake_event = Event()
        self.start_cycle = None

        # The clock starts low and first rises half a period after reset is
        # asserted. From random initial values clock and reset could both
        # start at 0, and a rising edge at time 0 would race the reset.
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self._monitor())

    def set_stall(self, tx_stall, grant_stall=0.0):
        self.stall = (tx_stall, grant_stall)
        if tx_stall > 0:
            self.tx_sink.set_pause_generator(pause_generator(random.Random(self.seed + 11),
                                                             tx_stall))
        else:
            self.tx_sink.clear_pause_generator()
            self.tx_sink.pause = False
        if grant_stall > 0:
            self.grant_sink.set_pause_generator(pause_generator(random.Random(self.seed + 13),
                                                                grant_stall))
        else:
            self.grant_sink.clear_pause_generator()
            self.grant_sink.pause = False

    # RESET AND INIT
    async def reset(self, cycles=10, wait_init=True):
        self.dut.rst_n.value = 0
        self.in_reset = True
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.in_reset = False
        self.model.reset_state()
        self.regs.forget()
        if wait_init:
            await self.wait_init()

    async def wait_init(self, limit=20000):
        start = self.cycle
        while True:
            status = await self.regs.rd(self.regs.STATUS)
            if status & 1:
                return self.cycle - start
            if self.cycle - start > limit:
                raise AssertionError(f"init not done after {limit} cycles")
            await ClockCycles(self.dut.clk, 50)

    async def start(self, time_value=1 << 20):
        """Reset, wait for init and load a known time base."""
        await self.reset()
        await self.regs.set_time(time_value)

    # STIMULUS
    def send_fb(self, word):
        self.fb_source.send_nowait(AxiStreamFrame(word.to_bytes(FB_DESC.width // 8, "little")))

    def send_req(self, word):
        self.req_source.send_nowait(AxiStreamFrame(word.to_bytes(REQ_DESC.width // 8, "little")))

    def at(self, cycle, action):
        heapq.heappush(self.scheduled, (cycle, next(self.sequence), action))

    def after(self, delay, action):
        self.at(self.cycle + delay, action)

    def now(self):
        return self.model.time.now(self.cycle)

    # PORT MONITOR
    async def _monitor(self):
        dut = self.dut
        clk_edge = RisingEdge(dut.clk)
        fb_valid, fb_ready, fb_data = dut.s_axis_fb_tvalid, dut.s_axis_fb_tready, dut.s_axis_fb_tdata
        rq_valid, rq_ready, rq_data = (dut.s_axis_req_tvalid, dut.s_axis_req_tready,
                                       dut.s_axis_req_tdata)
        tx_valid, tx_ready, tx_data = dut.m_axis_tx_tvalid, dut.m_axis_tx_tready, dut.m_axis_tx_tdata
        gr_valid, gr_ready, gr_data = (dut.m_axis_grant_tvalid, dut.m_axis_grant_tready,
                                       dut.m_axis_grant_tdata)
        model = self.model
        scoreboard = self.scoreboard
        while True:
            if self.sleeping:
                await self.wake_event.wait()
                self.wake_event.clear()
            await clk_edge
            self.cycle = int(get_sim_time(unit="ns")) // CLOCK_PERIOD_NS
            cycle = self.cycle
            if self.start_cycle is None:
                self.start_cycle = cycle
            if self.cycle_budget is not None and cycle - self.start_cycle > self.cycle_budget:
                scoreboard.error(f"cycle budget {self.cycle_budget} exceeded")
                raise CycleBudgetExceeded(f"cycle budget {self.cycle_budget} exceeded")
            if str(dut.rst_n.value) != "1":
                if _bit(fb_ready) or _bit(rq_ready):
                    self.reset_violations += 1
                    scoreboard.error("a stream port is ready during reset")
                continue
            now = model.time.now(cycle) if model.time.known() else 0

            if _bit(fb_valid):
                self.fb_offered_cycles += 1
                if _bit(fb_ready):
                    self.fb_accepted += 1
                    desc = FB_DESC.unpack(int(fb_data.value))
                    reason = model.apply_fb(desc, now)
                    for listener in self.fb_listeners:
                        listener(desc, reason, cycle)
            if (_bit(fb_valid) or _bit(rq_valid)) and model.time.known():
                model.timer.stream_busy(now)
            if _bit(rq_valid) and _bit(rq_ready):
                self.req_accepted += 1
                desc = REQ_DESC.unpack(int(rq_data.value))
                reason = model.apply_req(desc, now)
                for listener in self.req_listeners:
                    listener(desc, reason, cycle)
            if _bit(tx_valid) and not _bit(tx_ready):
                model.stall_times.append(now)
            # Decisions leave in the order they were made, so a beat shows every
            # pass stamped before its own, and an empty output queue every pass
            # that ended before it. The margin of TX_PIPE_DEPTH covers the pass
            # length and a probe, which is stamped as it enters the queue.
            seen = cycle - TX_PIPE_DEPTH - 1
            if _bit(tx_valid) and _bit(tx_ready):
                self.tx_beats += 1
                slots = unpack_beat(int(tx_data.value))
                if not slots[0].valid:
                    scoreboard.error("m_axis_tx beat with slot 0 empty")
                for slot in slots:
                    if slot.valid:
                        scoreboard.on_decision(slot, cycle)
                        if model.time.known():
                            stamp = model.time.unwrap(slot.ts, cycle)
                            self.seen_cycle = max(self.seen_cycle, min(
                                seen, cycle - (now - stamp) - TX_PIPE_DEPTH))
            elif not _bit(tx_valid):
                self.seen_cycle = seen
            if _bit(gr_valid) and _bit(gr_ready):
                self.grants.append((cycle, GRANT_DESC.unpack(int(gr_data.value))))

            while self.scheduled and self.scheduled[0][0] <= cycle:
                _, _, action = heapq.heappop(self.scheduled)
                action()
            for hook in self.cycle_hooks:
                hook(cycle)
            # A decision still queued behind a low tready is not yet seen, so a
            # due flow is judged at the last cycle up to which every pass shows.
            if cycle % self.check_period == 0:
                scoreboard.check_starvation(min(cycle, self.seen_cycle))
            if cycle % WATCH_PERIOD == 0 and (model.timer.watch or model.timer.armed) and \
                    model.time.known():
                model.timer.watchdog(now)

    async def idle(self, cycles):
        """Let the design run alone for a long quiet stretch, without per-cycle checks."""
        if self.scheduled or not self.fb_source.empty() or not self.req_source.empty():
            raise AssertionError("idle() with stimulus pending")
        self.tx_sink.clear_pause_generator()
        self.tx_sink.pause = False
        self.grant_sink.clear_pause_generator()
        self.grant_sink.pause = False
        self.sleeping = True
        await Timer(cycles * CLOCK_PERIOD_NS, unit="ns")
        self.sleeping = False
        self.wake_event.set()
        await RisingEdge(self.dut.clk)
        # The monitor may not have run yet on this edge, so the caller would
        # see the cycle at which the idle stretch began.
        self.cycle = int(get_sim_time(unit="ns")) // CLOCK_PERIOD_NS
        # Decisions made while the monitor slept were not seen
        if self.model.time.known():
            self.model.blind_until = self.model.time.now(self.cycle)

    # END OF TEST
    async def drain(self, limit, quiet_cycles=400):
        """Run until nothing is scheduled or queued and no decision arrived for a while."""
        start = self.cycle
        last_activity = self.cycle
        last_decisions = self.scoreboard.decisions
        while self.cycle - start < limit:
            await ClockCycles(self.dut.clk, 50)
            busy = (self.scheduled or not self.fb_source.empty() or not self.req_source.empty()
                    or self.fb_source.active or self.req_source.active)
            if busy or self.scoreboard.decisions != last_decisions:
                last_activity = self.cycle
                last_decisions = self.scoreboard.decisions
            elif self.cycle - last_activity >= quiet_cycles:
                return True
        return False

    def finish(self):
        errors = self.scoreboard.errors
        if errors:
            summary = "\n".join(errors[:30])
            raise AssertionError(f"{len(errors)} check failures, first ones:\n{summary}")


def figure(name, value, target=""):
    """Measured figure in the fixed format that the reports quote."""
    text = f"FIGURE {name} {value} {target}".rstrip()
    print(text, flush=True)
    logging.getLogger("cocotb.tb").info(text)
    return text
