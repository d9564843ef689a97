"""Unit tests of the timer unit against a reference model of the deadline table."""

import heapq
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

REFRESH, DISARM, REARM, CLEAR = 0, 1, 2, 3
GRAIN = 1024  # deadline unit of the table, cycles
FRAME_CYCLES = 16  # one reserved scanner read per bank in this many cycles
APPLY_SLACK = 64  # request queueing and table pipeline, cycles
OUT_SLACK = 32  # found register, arbiter and check FIFO, cycles

CONFIGS = {
    0: {"flows": 16384, "stamp_w": 32},
    1: {"flows": 1024, "stamp_w": 20},
}


def bank_of(flow):
    return (flow ^ (flow >> 4) ^ (flow >> 8) ^ (flow >> 12)) & 0xF


def flow_of(bank, row):
    """Flow whose table bank is bank and whose row inside the bank is row."""
    return (row << 4) | (bank ^ (row & 0xF) ^ ((row >> 4) & 0xF) ^ ((row >> 8) & 0xF))


def ceil_div(value, divisor):
    return -(-value // divisor)


class Entry:
    """Model of one table entry, with the history of its armed state."""

    def __init__(self):
        self.armed = False
        self.pending = False
        self.deadline = 0  # absolute, in GRAIN units
        self.history = [(0, False, 0)]  # (start, armed, deadline)
        self.first = 0  # first history state a check may come from
        self.since = 0  # last request of this flow
        self.checks = 0

    def push(self, now, clear):
        self.history.append((now, self.armed, self.deadline))
        if clear:
            self.first = len(self.history) - 1
        if self.first > 0:
            self.history = self.history[self.first:]
            self.first = 0
        if len(self.history) > 256:
            self.history = self.history[-256:]


class TimerModel:
    """Deadline table rules: requests apply in port order, feedback first."""

    def __init__(self, stamp_w):
        self.stamp_w = stamp_w
        self.stamp_mask = (1 << stamp_w) - 1
        self.coarse_mask = (1 << (stamp_w - 10)) - 1
        self.entries = {}
        self.watch = set()

    def entry(self, flow):
        if flow not in self.entries:
            self.entries[flow] = Entry()
        return self.entries[flow]

    def request(self, now, flow, kind, deadline=0, check=0):
        """deadline is absolute; check is the stamp the check carried."""
        entry = self.entry(flow)
        entry.since = now
        if kind in (REFRESH, REARM):
            entry.armed = True
            entry.deadline = ceil_div(deadline, GRAIN)
        elif kind == DISARM:
            check_coarse = ceil_div(check & self.stamp_mask, GRAIN) & self.coarse_mask
            if (entry.deadline & self.coarse_mask) == check_coarse:
                entry.armed = False
        if kind != REFRESH:
            entry.pending = False
        entry.push(now, kind != REFRESH)
        self.watch.add(flow)

    def check(self, now, flow, stamp):
        """A check left the unit at now. Returns an error text or None."""
        entry = self.entries.get(flow)
        if entry is None:
            return f"check for flow {flow}, never armed"
        if entry.pending:
            return f"second check for flow {flow} before the first was answered"
        if stamp & ~self.stamp_mask:
            return f"check stamp {stamp:#x} has bits above the stored-time width"
        history = entry.history
        for index in range(entry.first, len(history)):
            start, armed, deadline = history[index]
            end = history[index + 1][0] if index + 1 < len(history) else None
            due = deadline * GRAIN
            if not armed or ((due & self.stamp_mask) != stamp):
                continue
            if end is not None and end <= due - APPLY_SLACK:
                continue
            if now < due:
                return f"check for flow {flow} at {now}, before its deadline {due}"
            entry.pending = True
            entry.checks += 1
            return None
        return (f"check for flow {flow} at {now} carries {stamp:#x}, which no armed state "
                f"since the last answer held (state: armed {entry.armed}, "
                f"deadline {entry.deadline * GRAIN})")


class Bench:
    def __init__(self, dut, seed, now_start=0):
        self.dut = dut
        self.cfg = CONFIGS[int(dut.CfgSel.value)]
        self.flows = self.cfg["flows"]
        self.stamp_w = self.cfg["stamp_w"]
        self.words = self.flows // 64
        self.scan_bound = self.words * FRAME_CYCLES
        self.rng = random.Random(seed + int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.model = TimerModel(self.stamp_w)
        self.now = now_start
        self.errors = []
        self.fb_due = []  # heap of (time, order, request)
        self.order = 0
        self.ready_prob = 1.0
        self.policy = None  # check -> (kind, delay, rto) or None
        self.live_bound = self.scan_bound + APPLY_SLACK + OUT_SLACK
        self.live_floor = 0
        self.live = True
        self.checks = []  # (time, flow, stamp)
        self.delays = []  # check time minus the stored deadline
        self.answered = 0
        # Requests wait here, in port order, until the unit takes them. A
        # held request keeps the deadline of its first offer.
        self.waiting = {"fb": deque(), "tx": deque()}
        self.held = {"fb": None, "tx": None}
        self.offered = {"fb": 0, "tx": 0}
        self.taken = {"fb": 0, "tx": 0}

    def error(self, text):
        if len(self.errors) < 20:
            cocotb.log.error(text)
        self.errors.append(text)

    def stamp(self, value):
        return value & 0xFFFFFFFF

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.now_i.value = self.now
        self.idle_inputs()
        dut.rto_ready_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        waited = 0
        while not int(dut.init_done_o.value):
            await self.step()
            waited += 1
            assert waited <= self.words + 8, "init did not finish"
        cocotb.log.info(f"init done after {waited} cycles")

    def idle_inputs(self):
        dut = self.dut
        dut.tx_req_valid_i.value = 0
        dut.tx_req_flow_i.value = 0
        dut.tx_req_deadline_i.value = 0
        dut.fb_req_valid_i.value = 0
        dut.fb_req_kind_i.value = 0
        dut.fb_req_flow_i.value = 0
        dut.fb_req_deadline_i.value = 0
        dut.fb_req_check_i.value = 0

    # Requests
    def answer(self, time, flow, kind, stamp, rto=0):
        """Queue a feedback answer to a check, sent at time or later."""
        heapq.heappush(self.fb_due, (time, self.order, (kind, flow, rto, stamp)))
        self.order += 1

    def on_check(self, flow, stamp):
        if self.policy is None:
            return
        choice = self.policy(flow, stamp)
        if choice is not None:
            kind, delay, rto = choice
            self.answer(self.now + delay, flow, kind, stamp, rto)

    def port_free(self, port):
        return self.held[port] is None and not self.waiting[port]

    def busy(self):
        return not (self.port_free("fb") and self.port_free("tx"))

    async def step(self, fb=None, tx=None, ready=None):
        """One cycle. fb is (kind, flow, rto, check) and tx is (flow, rto), rto in cycles from
        the first offer. A request the unit refuses is offered again in later cycles."""
        dut = self.dut
        now = self.now

        # Check output of this cycle
        if ready is None:
            ready = 1 if self.rng.random() < self.ready_prob else 0
        dut.rto_ready_i.value = ready
        if int(dut.rto_valid_o.value) and ready:
            flow = int(dut.rto_flow_o.value)
            stamp = int(dut.rto_deadline_o.value)
            problem = self.model.check(now, flow, stamp)
            if problem:
                self.error(problem)
            else:
                entry = self.model.entries[flow]
                self.delays.append(now - entry.deadline * GRAIN)
            self.checks.append((now, flow, stamp))
            self.on_check(flow, stamp)

        # Requests of this cycle, feedback first
        if fb is not None:
            self.waiting["fb"].append(fb)
        if tx is not None:
            self.waiting["tx"].append(tx)
        if self.held["fb"] is None:
            if self.waiting["fb"]:
                kind, flow, rto, check = self.waiting["fb"].popleft()
                self.held["fb"] = (kind, flow, now + rto, check)
            elif self.fb_due and self.fb_due[0][0] <= now:
                kind, flow, rto, check = heapq.heappop(self.fb_due)[2]
                self.held["fb"] = (kind, flow, now + rto, check)
                self.answered += 1
        if self.held["tx"] is None and self.waiting["tx"]:
            flow, rto = self.waiting["tx"].popleft()
            self.held["tx"] = (flow, now + rto)
        self.idle_inputs()
        if self.held["fb"] is not None:
            kind, flow, deadline, check = self.held["fb"]
            dut.fb_req_valid_i.value = 1
            dut.fb_req_kind_i.value = kind
            dut.fb_req_flow_i.value = flow
            dut.fb_req_deadline_i.value = self.stamp(deadline)
            dut.fb_req_check_i.value = check
        if self.held["tx"] is not None:
            flow, deadline = self.held["tx"]
            dut.tx_req_valid_i.value = 1
            dut.tx_req_flow_i.value = flow
            dut.tx_req_deadline_i.value = self.stamp(deadline)
        dut.now_i.value = now & ((1 << 64) - 1)

        await ReadOnly()
        fb_taken = self.held["fb"] is not None and int(dut.fb_req_ready_o.value)
        tx_taken = self.held["tx"] is not None and int(dut.tx_req_ready_o.value)
        for port in ("fb", "tx"):
            if self.held[port] is not None:
                self.offered[port] += 1
        if fb_taken:
            kind, flow, deadline, check = self.held["fb"]
            self.model.request(now, flow, kind, deadline, check)
            self.held["fb"] = None
            self.taken["fb"] += 1
        if tx_taken:
            flow, deadline = self.held["tx"]
            self.model.request(now, flow, REFRESH, deadline)
            self.held["tx"] = None
            self.taken["tx"] += 1

        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.now += 1
        if self.live and (self.now & 63) == 0:
            self.check_live()

    def take_rate(self, port):
        """Requests taken per cycle offered on one port."""
        return self.taken[port] / max(1, self.offered[port])

    def check_live(self):
        """Every armed entry without a check out gets one within the bound."""
        model = self.model
        for flow in list(model.watch):
            entry = model.entries[flow]
            if not entry.armed or entry.pending:
                model.watch.discard(flow)
                continue
            due = max(entry.deadline * GRAIN, entry.since + APPLY_SLACK, self.live_floor)
            if self.now > due + self.live_bound:
                self.error(f"cycle {self.now}: flow {flow} expired at {entry.deadline * GRAIN} "
                           f"and got no check")
                model.watch.discard(flow)

    def pause_live(self):
        self.live = False

    def resume_live(self):
        self.live = True
        self.live_floor = self.now

    async def idle(self, cycles, ready=None):
        for _ in range(cycles):
            await self.step(ready=ready)

    async def drain(self, sweeps=2):
        """Answer what is out, take every check, and let the scanner pass twice more."""
        self.ready_prob = 1.0
        self.resume_live()
        await self.idle(sweeps * self.scan_bound + 4 * APPLY_SLACK)
        while self.fb_due or self.busy():
            await self.step()
        await self.idle(sweeps * self.scan_bound + 4 * APPLY_SLACK)

    def finish(self):
        if self.delays:
            cocotb.log.info(f"{len(self.checks)} checks, delay after the stored deadline "
                            f"{min(self.delays)} to {max(self.delays)} cycles")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def disarm_policy(bench, delay=(4, 40)):
    return lambda flow, stamp: (DISARM, bench.rng.randint(*delay), 0)


# SCENARIOS (shared with the narrow build)

async def arm_and_expire(bench):
    """Arms on both ports, each check within the bound and carrying the deadline."""
    rng = bench.rng
    bench.policy = disarm_policy(bench)
    flows = rng.sample(range(bench.flows), 64)
    for index, flow in enumerate(flows):
        rto = rng.randint(500, 3 * bench.scan_bound)
        if index % 2:
            await bench.step(tx=(flow, rto))
        else:
            await bench.step(fb=(REFRESH, flow, rto, 0))
    await bench.idle(4 * bench.scan_bound + 3 * GRAIN)
    await bench.drain()
    for flow in flows:
        checks = bench.model.entries[flow].checks
        if checks != 1:
            bench.error(f"flow {flow} got {checks} checks, expected 1")
    bench.finish()


async def refresh_pushes(bench):
    """A refresh before expiry moves the deadline, and only the last one fires."""
    rng = bench.rng
    bench.policy = disarm_policy(bench)
    flows = [flow_of(bank, row) for bank in range(16) for row in (0, 1, 5)]
    rto = 2 * GRAIN + bench.scan_bound
    for flow in flows:
        await bench.step(tx=(flow, rto))
    for _ in range(6):
        await bench.idle(GRAIN)
        for flow in flows:
            await bench.step(fb=(REFRESH, flow, rto, 0))
    # A refresh on a disarmed entry arms it again.
    await bench.idle(rto + bench.scan_bound + 2 * GRAIN)
    for flow in flows[:8]:
        await bench.step(fb=(REFRESH, flow, rng.randint(GRAIN, 3 * GRAIN), 0))
    await bench.idle(3 * GRAIN + bench.scan_bound + 2 * GRAIN)
    await bench.drain()
    for index, flow in enumerate(flows):
        want = 2 if index < 8 else 1
        checks = bench.model.entries[flow].checks
        if checks != want:
            bench.error(f"flow {flow} got {checks} checks, expected {want}")
    bench.finish()


async def disarm_race(bench):
    """A disarm carrying an old deadline leaves a newer arm in place."""
    rng = bench.rng
    bench.policy = None
    # Flows share banks and RAM words, so the race also meets forwarding.
    flows = [flow_of(bank, row) for bank in (3, 9) for row in range(8)]
    variants = ["before", "same", "after", "pending", "none", "rearm", "clear"]
    plan = {flow: variants[index % len(variants)] for index, flow in enumerate(flows)}
    for flow in flows:
        await bench.step(tx=(flow, GRAIN + rng.randint(0, 200)))

    first = {}
    deadline_cycle = bench.now + 3 * GRAIN + bench.scan_bound + 200
    hold = {flow for flow in flows if plan[flow] == "pending"}
    seen = len(bench.checks)
    while len(first) < len(flows) and bench.now < deadline_cycle:
        if seen == len(bench.checks):
            await bench.step()
            continue
        _, flow, stamp = bench.checks[seen]
        seen += 1
        if flow not in first:
            first[flow] = stamp
            if flow in hold:
                # Arm again while the check is out, and answer later.
                await bench.step(tx=(flow, 2 * GRAIN))
    if len(first) != len(flows):
        bench.error(f"only {len(first)} of {len(flows)} first checks arrived")

    # Answer every first check with its variant. Second checks get a plain
    # disarm.
    bench.policy = disarm_policy(bench)
    new_rto = 2 * GRAIN
    for flow, stamp in first.items():
        variant = plan[flow]
        if variant == "before":
            await bench.step(tx=(flow, new_rto))
            await bench.step(fb=(DISARM, flow, 0, stamp))
        elif variant == "same":
            await bench.step(fb=(DISARM, flow, 0, stamp), tx=(flow, new_rto))
        elif variant == "after":
            await bench.step(fb=(DISARM, flow, 0, stamp))
            await bench.step(tx=(flow, new_rto))
        elif variant in ("pending", "none"):
            await bench.step(fb=(DISARM, flow, 0, stamp))
        elif variant == "rearm":
            await bench.step(fb=(REARM, flow, new_rto, stamp))
        else:
            await bench.step(fb=(CLEAR, flow, 0, stamp))

    await bench.idle(3 * GRAIN + bench.scan_bound + 200)
    await bench.drain()
    for flow in flows:
        want = 1 if plan[flow] == "none" else 2
        checks = bench.model.entries[flow].checks
        if checks != want:
            bench.error(f"flow {flow} ({plan[flow]}) got {checks} checks, expected {want}")
    bench.finish()


async def incast(bench, count):
    """Hundreds of flows expire together while the check output is mostly stalled."""
    rng = bench.rng
    # Flows fill the first rows of every bank. Arms go out bank by bank in
    # turn, as a bank takes at most 7 requests in 16 cycles.
    per_bank = ceil_div(count, 16)
    flows = [flow_of(bank, row) for row in range(per_bank) for bank in range(16)][:count]
    clear_first = set(rng.sample(flows, count // 5))
    answers = {}

    def policy(flow, stamp):
        answers[flow] = answers.get(flow, 0) + 1
        if flow in clear_first and answers[flow] == 1:
            return (CLEAR, rng.randint(20, 300), 0)
        return (DISARM, rng.randint(20, 300), 0)

    bench.policy = policy
    start = bench.now
    expiry = start + count + GRAIN
    for flow in flows:
        await bench.step(tx=(flow, expiry - bench.now))
    # Far arms on other flows keep both ports busy.
    others = [flow for flow in rng.sample(range(bench.flows), 200) if flow not in answers
              and flow not in set(flows)]
    bench.pause_live()
    bench.ready_prob = 0.1
    limit = bench.now + 40 * count + 4 * bench.scan_bound
    while bench.now < limit and (sum(answers.values()) < count + len(clear_first)
                                 or bench.fb_due):
        tx = None
        if rng.random() < 0.3:
            tx = (rng.choice(others), 1 << (bench.stamp_w - 3))
        await bench.step(tx=tx)
    await bench.drain()
    for flow in flows:
        want = 2 if flow in clear_first else 1
        checks = bench.model.entries[flow].checks
        if checks != want:
            bench.error(f"flow {flow} got {checks} checks, expected {want}")
    cocotb.log.info(f"incast: {count} flows, {len(bench.checks)} checks in "
                    f"{bench.now - start} cycles")
    bench.finish()


def answer_policy(bench, rto_range, delay=(3, 120)):
    rng = bench.rng

    def policy(flow, stamp):
        pick = rng.random()
        if pick < 0.5:
            return (DISARM, rng.randint(*delay), 0)
        if pick < 0.8:
            return (REARM, rng.randint(*delay), rng.randint(*rto_range))
        return (CLEAR, rng.randint(*delay), 0)

    return policy


async def both_ports_random(bench, cycles, pool_size, rto_range):
    """Both ports busy every cycle on random flows, answers mixed in."""
    rng = bench.rng
    bench.policy = answer_policy(bench, rto_range)
    pool = rng.sample(range(bench.flows), pool_size)
    for _ in range(cycles):
        tx = None
        if bench.port_free("tx"):
            tx = (rng.choice(pool), rng.randint(*rto_range))
        fb = None
        if bench.port_free("fb") and not (bench.fb_due and bench.fb_due[0][0] <= bench.now):
            fb = (REFRESH, rng.choice(pool), rng.randint(*rto_range), 0)
        await bench.step(fb=fb, tx=tx)
    await bench.drain()
    cocotb.log.info(f"{cycles} cycles, {len(bench.checks)} checks, {bench.answered} answers")
    bench.finish()


async def both_ports_same(bench, cycles):
    """Both ports every cycle on one flow, then on a few flows of one bank."""
    rng = bench.rng
    bench.policy = disarm_policy(bench)
    flow = flow_of(6, 9)
    for _ in range(cycles // 4):
        await bench.step(fb=(REFRESH, flow, 2 * GRAIN, 0), tx=(flow, 2 * GRAIN + 7))
    if bench.model.entries[flow].checks:
        bench.error("a flow refreshed every cycle got a check")
    await bench.idle(2 * GRAIN + bench.scan_bound + APPLY_SLACK)
    if bench.model.entries[flow].checks != 1:
        bench.error(f"flow {flow} got {bench.model.entries[flow].checks} checks, expected 1")

    # Answers land in the same cycle as arms of the same flow. Half the group
    # rests in each window, so its entries expire while the rest are busy.
    bench.policy = answer_policy(bench, (200, 900))
    group = [flow_of(11, row) for row in (0, 1, 2, 3, 17, 40)]
    window = max(256, bench.scan_bound)
    active = group
    for cycle in range(cycles):
        if cycle % window == 0:
            active = rng.sample(group, 3)
        tx_flow = rng.choice(active)
        fb = None
        if bench.fb_due and bench.fb_due[0][0] <= bench.now:
            if rng.random() < 0.5:
                tx_flow = bench.fb_due[0][2][1]
        elif bench.port_free("fb"):
            fb_flow = tx_flow if rng.random() < 0.5 else rng.choice(active)
            fb = (REFRESH, fb_flow, rng.randint(100, 700), 0)
        tx = (tx_flow, rng.randint(100, 700)) if bench.port_free("tx") else None
        await bench.step(fb=fb, tx=tx)
    await bench.drain()
    cocotb.log.info(f"same-flow traffic: {len(bench.checks)} checks, {bench.answered} answers")
    bench.finish()


async def full_rate(bench, cycles, flows, repeat, rto_range):
    """Each port offers a request every cycle it is free. A request names the flow of
    the one before it, on either port, with probability repeat, else a flow drawn from
    flows. Feedback answers to checks take the feedback port when they are due."""
    rng = bench.rng
    bench.policy = answer_policy(bench, rto_range)
    last = rng.choice(flows)

    def pick():
        nonlocal last
        if rng.random() >= repeat:
            last = rng.choice(flows)
        return last

    start = bench.now
    for _ in range(cycles):
        fb = None
        if bench.port_free("fb") and not (bench.fb_due and bench.fb_due[0][0] <= bench.now):
            fb = (REFRESH, pick(), rng.randint(*rto_range), 0)
        tx = (pick(), rng.randint(*rto_range)) if bench.port_free("tx") else None
        await bench.step(fb=fb, tx=tx)
    elapsed = bench.now - start
    rates = {port: bench.take_rate(port) for port in ("fb", "tx")}
    taken = (bench.taken["fb"] + bench.taken["tx"]) / elapsed
    await bench.drain()
    cocotb.log.info(f"{elapsed} cycles over {len(flows)} flows: taken per offered cycle "
                    f"feedback {rates['fb']:.4f}, transmit {rates['tx']:.4f}, "
                    f"{taken:.4f} requests per cycle, {len(bench.checks)} checks, "
                    f"{bench.answered} answers")
    bench.finish()
    return rates, taken


# TESTS

@cocotb.test()
async def test_arm_expire(dut):
    """Arm then expire: one check per arm, within the bound, carrying the deadline."""
    bench = Bench(dut, seed=1)
    await bench.reset()
    await arm_and_expire(bench)


@cocotb.test()
async def test_refresh(dut):
    """Refreshes push the deadline, and a refresh arms a disarmed entry."""
    bench = Bench(dut, seed=2)
    await bench.reset()
    await refresh_pushes(bench)


@cocotb.test()
async def test_disarm_race(dut):
    """DR1: an arm that races a check survives the check's disarm."""
    bench = Bench(dut, seed=3)
    await bench.reset()
    await disarm_race(bench)


@cocotb.test()
async def test_incast(dut):
    """DR8: 400 expiries in one scan under output backpressure, one check each."""
    bench = Bench(dut, seed=4)
    await bench.reset()
    await incast(bench, 400)


@cocotb.test()
async def test_both_ports_random(dut):
    """Both request ports every cycle on random flows."""
    bench = Bench(dut, seed=5)
    await bench.reset()
    await both_ports_random(bench, 20000, 600, (300, 6000))


@cocotb.test()
async def test_both_ports_same_flow(dut):
    """Both request ports every cycle on one flow and on a few flows of one bank."""
    bench = Bench(dut, seed=6)
    await bench.reset()
    await both_ports_same(bench, 20000)


@cocotb.test()
async def test_full_rate_repeats(dut):
    """Both ports every cycle on uniform random flows with 25% back-to-back repeats."""
    bench = Bench(dut, seed=7)
    await bench.reset()
    # A flow sees a request about every 8,000 cycles, so these deadlines keep the
    # expiries below the one check per cycle that the output can carry.
    rates, _ = await full_rate(bench, 30000, range(bench.flows), 0.25, (2000, 40000))
    for port, rate in rates.items():
        assert rate >= 0.98, f"{port} port took {rate:.4f} of the cycles it offered, below 0.98"


async def one_bank(bench, cycles):
    """Both ports every cycle on the flows of one bank, which must refuse, never drop."""
    flows = [flow_of(5, row) for row in range(bench.flows // 16)]
    _, taken = await full_rate(bench, cycles, flows, 0.0, (300, 3000))
    # Distinct rows of one bank leave the queue at 7 in 16 cycles.
    assert taken >= 0.42, f"one bank took {taken:.4f} requests per cycle, below 7 in 16"


@cocotb.test()
async def test_full_rate_one_bank(dut):
    """Both ports every cycle on flows that all share one table bank."""
    bench = Bench(dut, seed=8)
    await bench.reset()
    await one_bank(bench, 20000)
