"""Unit tests of the transmit pacer against a reference queue model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

SLEEP, REINSERT, DISCARD = 0, 1, 2

CONFIGS = {
    0: {"flows": 16384, "stamp_w": 32},
    1: {"flows": 1024, "stamp_w": 20},
}

# A time further ahead than this may be clamped to the end of the level-0
# span and released early for the arbiter to re-check, so only the event
# cycle bounds its release.
SPAN_CHECK = 900

# The arbiter keeps at most this many flows between pop and done.
MAX_IN_FLIGHT = 16


def bank_of(flow):
    return (flow ^ (flow >> 4) ^ (flow >> 8) ^ (flow >> 12)) & 0xF


class PacerModel:
    """Scheduled state of every flow, from the port events alone."""

    def __init__(self, stamp_w):
        self.mask = (1 << stamp_w) - 1
        self.half = 1 << (stamp_w - 1)
        self.stored = {}
        self.listed = {}
        self.pipe = {}
        self.errors = []
        self.lateness = []
        self.inserts = 0
        self.pops = 0

    def error(self, text):
        if len(self.errors) < 20:
            cocotb.log.error(text)
        self.errors.append(text)

    def earliest(self, stamp, now):
        ahead = (stamp - now) & self.mask
        if ahead == 0 or ahead >= self.half:
            return now
        if ahead > SPAN_CHECK:
            return None
        return now + ahead

    def put(self, flow, cls, earliest, now):
        if flow in self.listed or flow in self.pipe:
            self.error(f"cycle {now}: flow {flow} listed while already listed or in the pipeline")
            return
        self.listed[flow] = (cls, earliest, now)
        self.inserts += 1

    def state(self, flow):
        if flow in self.pipe:
            return "pipe"
        if flow in self.listed:
            return "listed"
        return "idle"

    def events(self, now, wake, done):
        same = wake is not None and done is not None and wake[0] == done[0]
        if done is not None:
            flow, action, cls, stamp = done
            entry = self.pipe.pop(flow, None)
            if entry is None:
                self.error(f"cycle {now}: done for flow {flow} that is not in the pipeline")
                return
            woken = entry["woken"] or same
            woken_cls = wake[1] if same else entry["wcls"]
            restart = entry["restart"] or (same and wake[2])
            if action == REINSERT or woken:
                list_cls = woken_cls if woken else cls
                list_time = now if restart else self.earliest(stamp, now)
                self.put(flow, list_cls, list_time, now)
            if action == SLEEP and not woken:
                self.stored[flow] = (stamp & self.mask, cls)
        if wake is not None and not same:
            flow, cls, restart = wake
            state = self.state(flow)
            if state == "pipe":
                entry = self.pipe[flow]
                entry["woken"] = True
                entry["wcls"] = cls
                entry["restart"] = entry["restart"] or restart
            elif state == "listed":
                if restart:
                    self.stored[flow] = (now & self.mask, cls)
            elif restart:
                self.stored[flow] = (now & self.mask, cls)
                self.put(flow, cls, now, now)
            else:
                stamp, stored_cls = self.stored.get(flow, (0, 0))
                self.put(flow, stored_cls, self.earliest(stamp, now), now)

    def pop(self, now, flow, cls, bank_ok):
        entry = self.listed.pop(flow, None)
        if entry is None:
            self.error(f"cycle {now}: popped flow {flow} ({self.state(flow)}) was not listed")
            return
        list_cls, earliest, since = entry
        if list_cls != cls:
            self.error(f"cycle {now}: flow {flow} listed in class {list_cls} popped from {cls}")
        if earliest is not None:
            if now < earliest:
                self.error(f"cycle {now}: flow {flow} released before its time {earliest}")
            self.lateness.append(now - earliest)
        if not (bank_ok >> bank_of(flow)) & 1:
            self.error(f"cycle {now}: flow {flow} popped from a bank that is not ok")
        self.pipe[flow] = {"cls": cls, "woken": False, "wcls": cls, "restart": False}
        self.pops += 1


class Bench:
    def __init__(self, dut, seed, now_start=0, budget=200000):
        self.dut = dut
        self.cfg = CONFIGS[int(dut.CfgSel.value)]
        self.rng = random.Random(seed)
        self.model = PacerModel(self.cfg["stamp_w"])
        self.now = now_start
        self.cycle = 0
        self.budget = budget
        self.in_flight = []  # [due cycle, flow, cls]
        self.pop_cycles = 0
        self.ready_cycles = 0
        self.max_in_flight = MAX_IN_FLIGHT

    def stamp(self, value):
        return value & self.model.mask

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 1, unit="ns").start())
        for name in ("wake_valid_i", "wake_flow_i", "wake_cls_i", "wake_restart_i", "pop_valid_i",
                     "pop_cls_i", "done_valid_i", "done_action_i", "done_flow_i", "done_cls_i",
                     "done_time_i"):
            getattr(dut, name).value = 0
        dut.bank_ok_i.value = 0xFFFF
        dut.now_i.value = self.now
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        waited = 0
        while True:
            await RisingEdge(dut.clk)
            self.now += 1
            dut.now_i.value = self.now
            await ReadOnly()
            if int(dut.init_done_o.value):
                break
            waited += 1
            assert waited < 10000, "init_done never rose"
        await RisingEdge(dut.clk)
        self.now += 1
        dut.now_i.value = self.now

    async def step(self, wake=None, done=None, bank_ok=0xFFFF, pop_prob=1.0, cls_pick=None):
        """One cycle. The bench is at a rising edge on entry and on return."""
        dut = self.dut
        self.cycle += 1
        assert self.cycle < self.budget, f"cycle budget of {self.budget} exhausted"
        dut.wake_valid_i.value = int(wake is not None)
        if wake is not None:
            dut.wake_flow_i.value = wake[0]
            dut.wake_cls_i.value = wake[1]
            dut.wake_restart_i.value = int(wake[2])
        dut.done_valid_i.value = int(done is not None)
        if done is not None:
            dut.done_flow_i.value = done[0]
            dut.done_action_i.value = done[1]
            dut.done_cls_i.value = done[2]
            dut.done_time_i.value = self.stamp(done[3])
        dut.bank_ok_i.value = bank_ok
        dut.pop_valid_i.value = 0
        self.model.events(self.now, wake, done)

        await FallingEdge(dut.clk)
        ready = int(dut.cls_ready_o.value)
        popping = None
        if ready:
            self.ready_cycles += 1
        if ready and len(self.in_flight) < self.max_in_flight and self.rng.random() < pop_prob:
            classes = [c for c in range(8) if (ready >> c) & 1]
            popping = cls_pick(classes) if cls_pick else self.rng.choice(classes)
            dut.pop_valid_i.value = 1
            dut.pop_cls_i.value = popping
        await ReadOnly()
        if popping is not None:
            flow = int(dut.pop_flow_o.value)
            self.model.pop(self.now, flow, popping, bank_ok)
            self.pop_cycles += 1
            self.popped(flow, popping)
        await RisingEdge(dut.clk)
        self.now += 1
        dut.now_i.value = self.now

    def popped(self, flow, cls):
        self.in_flight.append([self.cycle + self.rng.randint(3, 12), flow, cls])

    def next_done(self, chooser):
        """The oldest due in-flight flow, finished by chooser(flow, cls)."""
        for index, (due, flow, cls) in enumerate(self.in_flight):
            if due <= self.cycle:
                del self.in_flight[index]
                action, stamp = chooser(flow, cls)
                return (flow, action, cls, stamp)
        return None

    async def drain(self, limit, chooser=None):
        """Finish every flow with Sleep and pop until nothing is listed."""
        chooser = chooser or (lambda flow, cls: (SLEEP, self.now + 50))
        for _ in range(limit):
            if not self.model.listed and not self.in_flight:
                return
            await self.step(done=self.next_done(chooser))
        waiting = sorted(self.model.listed.items())[:8]
        self.model.error(f"{len(self.model.listed)} flows still listed after {limit} cycles: {waiting}")

    def finish(self):
        assert not self.model.errors, f"{len(self.model.errors)} model mismatches, first: {self.model.errors[0]}"


def random_bank_ok(rng, off_prob):
    value = 0
    for bank in range(16):
        if rng.random() >= off_prob:
            value |= 1 << bank
    return value


@cocotb.test()
async def test_directed_rules(dut):
    """Wake, sleep, discard and their same-cycle meetings, one flow at a time."""
    bench = Bench(dut, seed=11)
    await bench.reset()
    model = bench.model

    async def wait_pop(flow, limit=3000):
        for _ in range(limit):
            if flow in model.pipe:
                return
            await bench.step()
        model.error(f"flow {flow} did not pop within {limit} cycles")

    async def idle(cycles):
        for _ in range(cycles):
            await bench.step(pop_prob=0.0)

    def take(flow):
        for index, entry in enumerate(bench.in_flight):
            if entry[1] == flow:
                del bench.in_flight[index]
                return entry[2]
        model.error(f"flow {flow} not in flight")
        return 0

    # Restart wake lists an idle flow at once, in the wake's class
    wake_cycle = bench.now
    await bench.step(wake=(5, 2, True))
    await wait_pop(5)
    cocotb.log.info(f"restart wake to first pop: {bench.now - 1 - wake_cycle} cycles")
    cls = take(5)

    # Sleep, then a plain wake: listed at the stored time
    await bench.step(done=(5, SLEEP, cls, bench.now + 200))
    await bench.step(wake=(5, 2, False))
    await wait_pop(5)
    cls = take(5)

    # Sleep and wake of the flow in one cycle: the wake turns it into a reinsert
    await bench.step(done=(5, SLEEP, cls, bench.now + 120), wake=(5, 2, False))
    await wait_pop(5)
    cls = take(5)

    # Wake while in the pipeline, then sleep
    await bench.step(wake=(5, 2, False))
    await idle(3)
    await bench.step(done=(5, SLEEP, cls, bench.now + 60))
    await wait_pop(5)
    cls = take(5)

    # Discard forgets an unwoken flow
    await bench.step(done=(5, DISCARD, cls, 0))
    await idle(400)
    if 5 in model.listed or 5 in model.pipe:
        model.error("discarded flow still scheduled in the model")

    # Set up again with another class while in the pipeline: discard relists it
    await bench.step(wake=(7, 1, True))
    await wait_pop(7)
    cls = take(7)
    await bench.step(wake=(7, 4, True))
    await bench.step(done=(7, DISCARD, cls, 0))
    await wait_pop(7)
    cls = take(7)

    # Wake and restart on a listed flow change nothing that pops
    await bench.step(done=(7, REINSERT, cls, bench.now + 300))
    await bench.step(wake=(7, 4, False))
    await bench.step(wake=(7, 4, True))
    await wait_pop(7)
    cls = take(7)

    # Back-to-back: sleep, then a wake in the very next cycle reads that sleep's time
    await bench.step(done=(7, SLEEP, cls, bench.now + 500))
    await bench.step(wake=(7, 4, False))
    await wait_pop(7)
    take(7)

    # Times in the past are due now
    await bench.step(wake=(9, 3, True))
    await wait_pop(9)
    cls = take(9)
    await bench.step(done=(9, REINSERT, cls, bench.now - 5000))
    await wait_pop(9)
    bench.in_flight = [[0, 9, take(9)]]
    await bench.drain(5000)
    bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random wakes, pops, dones and bank holds over many flows; nothing lost or doubled."""
    bench = Bench(dut, seed=int(os.environ.get("PACER_SEED", "3")), budget=400000)
    await bench.reset()
    rng = bench.rng
    flows = list(range(0, bench.cfg["flows"], max(1, bench.cfg["flows"] // 3000)))

    def chooser(flow, cls):
        pick = rng.random()
        if pick < 0.55:
            return REINSERT, bench.now + rng.choice([rng.randint(-50, 40), rng.randint(0, 800),
                                                     rng.randint(800, 3000)])
        if pick < 0.9:
            return SLEEP, bench.now + rng.randint(-100, 1500)
        return DISCARD, rng.randint(0, 1 << 20)

    for _ in range(15000):
        wake = None
        if rng.random() < 0.5:
            flow = rng.choice(flows)
            restart = rng.random() < 0.05
            cls = rng.randint(0, 7) if restart else bench.model.stored.get(flow, (0, 0))[1]
            wake = (flow, cls, restart)
        done = bench.next_done(chooser) if rng.random() < 0.9 else None
        bank_ok = random_bank_ok(rng, 0.2) if rng.random() < 0.5 else 0xFFFF
        await bench.step(wake=wake, done=done, bank_ok=bank_ok, pop_prob=0.85)
    await bench.drain(20000)
    lateness = bench.model.lateness
    cocotb.log.info(f"random traffic: {bench.model.pops} pops, {bench.model.inserts} inserts, "
                    f"lateness mean {sum(lateness) / max(1, len(lateness)):.1f} max {max(lateness, default=0)}")
    bench.finish()


@cocotb.test()
async def test_crowded_slot(dut):
    """64 flows due in one slot all leave, none early, at the pop rate the stripes allow."""
    bench = Bench(dut, seed=5)
    await bench.reset()
    model = bench.model
    flows = [(17 * n + 3) % bench.cfg["flows"] for n in range(64)]
    for flow in flows:
        await bench.step(wake=(flow, 6, True), pop_prob=0.0)
    for _ in range(20):
        await bench.step(pop_prob=0.0)
    # Take all 64 through the pipeline and reinsert them at one time
    target = bench.now + 600
    taken = set()
    while len(taken) < len(flows) or bench.in_flight:
        done = None
        if bench.in_flight and bench.in_flight[0][0] <= bench.cycle:
            _, flow, cls = bench.in_flight.pop(0)
            done = (flow, REINSERT, cls, target)
        pops = model.pops
        await bench.step(done=done, pop_prob=1.0 if len(taken) < len(flows) else 0.0)
        if model.pops > pops:
            taken.add(bench.in_flight[-1][1])
    assert bench.now < target - 100, f"setup ran {bench.now - target} cycles past the target time"
    pops_before = model.pops
    first = last = None
    while any(flow in model.listed for flow in flows):
        await bench.step(pop_prob=1.0, done=bench.next_done(lambda f, c: (SLEEP, bench.now + 50)))
        if model.pops > pops_before and first is None:
            first = bench.now - 1
        if bench.now > target + 2000:
            break
    last = bench.now - 1
    missing = [flow for flow in flows if flow in model.listed]
    if missing:
        model.error(f"{len(missing)} flows of the crowded slot never left")
    cocotb.log.info(f"crowded slot: first pop {first - target} cycles after the slot time, "
                    f"64th pop {last - target} cycles after it")
    await bench.drain(5000)
    bench.finish()


async def steady_state(bench, num_flows, classes, window, bank_off, interval):
    rng = bench.rng
    flows = list(range(num_flows))
    rng.shuffle(flows)
    for flow in flows:
        await bench.step(wake=(flow, rng.choice(classes), True), pop_prob=1.0,
                         done=bench.next_done(lambda f, c: (REINSERT, bench.now + rng.randint(*interval))))
    start_pops = bench.model.pops
    start_inserts = bench.model.inserts
    for _ in range(window):
        bank_ok = random_bank_ok(rng, bank_off) if bank_off else 0xFFFF
        await bench.step(done=bench.next_done(lambda f, c: (REINSERT, bench.now + rng.randint(*interval))),
                         bank_ok=bank_ok, pop_prob=1.0)
    pops = bench.model.pops - start_pops
    inserts = bench.model.inserts - start_inserts
    return pops / window, inserts / window


@cocotb.test()
async def test_throughput(dut):
    """Every flow listed: one pop and one reinsert per cycle, sustained."""
    bench = Bench(dut, seed=7, budget=400000)
    await bench.reset()
    flows = bench.cfg["flows"]
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + 8, flow, cls])
    pop_rate, insert_rate = await steady_state(bench, flows, list(range(8)), 10000, 0.0, (100, 1000))
    cocotb.log.info(f"throughput, {flows} flows over 8 classes: {pop_rate:.4f} pops and "
                    f"{insert_rate:.4f} inserts per cycle")
    one_rate, one_insert = await steady_state(bench, 0, [0], 5000, 0.05, (100, 1000))
    cocotb.log.info(f"throughput with 5% of banks held: {one_rate:.4f} pops and "
                    f"{one_insert:.4f} inserts per cycle")
    if pop_rate < 0.98:
        bench.model.error(f"pop rate {pop_rate:.4f} below 0.98")
    if insert_rate < 0.98:
        bench.model.error(f"insert rate {insert_rate:.4f} below 0.98")
    bench.finish()


@cocotb.test()
async def test_one_class_paced(dut):
    """All flows of one class at short intervals: releases keep up and stay on time."""
    bench = Bench(dut, seed=9, budget=400000)
    await bench.reset()
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + 6, flow, cls])
    pop_rate, insert_rate = await steady_state(bench, 700, [3], 8000, 0.0, (700, 800))
    lateness = bench.model.lateness[-5000:]
    cocotb.log.info(f"one class, 700 flows every 700-800 cycles: {pop_rate:.4f} pops and "
                    f"{insert_rate:.4f} inserts per cycle, lateness mean "
                    f"{sum(lateness) / max(1, len(lateness)):.1f} max {max(lateness, default=0)}")
    bench.finish()


@cocotb.test()
async def test_stamp_alias(dut):
    """Stored times across the stamp wrap and past the alias point stay safe."""
    stamp_w = CONFIGS[int(dut.CfgSel.value)]["stamp_w"]
    bench = Bench(dut, seed=13, now_start=(1 << stamp_w) - 3000, budget=200000)
    await bench.reset()
    rng = bench.rng
    flows = list(range(0, 400))
    for flow in flows:
        await bench.step(wake=(flow, flow % 8, True),
                         done=bench.next_done(lambda f, c: (SLEEP, bench.now + rng.randint(0, 600))))
    for _ in range(6000):
        wake = None
        if rng.random() < 0.3:
            flow = rng.choice(flows)
            wake = (flow, bench.model.stored.get(flow, (0, 0))[1], False)
        done = bench.next_done(lambda f, c: (rng.choice([SLEEP, REINSERT]), bench.now + rng.randint(0, 600)))
        await bench.step(wake=wake, done=done)
    await bench.drain(5000)
    # The counter jumps by more than half the stamp range, so every stored
    # time reads as ahead; wakes must still list each flow exactly once.
    bench.now += (1 << (stamp_w - 1)) + 1000
    for flow in flows:
        await bench.step(wake=(flow, bench.model.stored.get(flow, (0, 0))[1], False))
    await bench.drain(20000)
    bench.finish()


def link_bank(flow, flow_bits, bank_bits=3):
    fold = 0
    for shift in range(0, flow_bits, bank_bits):
        fold ^= (flow >> shift) & ((1 << bank_bits) - 1)
    return fold


@cocotb.test()
async def test_one_link_bank(dut):
    """Every flow in one link bank: pops read that bank while its writes wait in the buffer."""
    bench = Bench(dut, seed=17, budget=200000)
    await bench.reset()
    rng = bench.rng
    flow_bits = bench.cfg["flows"].bit_length() - 1
    flows = [flow for flow in range(bench.cfg["flows"]) if link_bank(flow, flow_bits) == 0][:100]
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + 4, flow, cls])

    def again(flow, cls):
        return REINSERT, bench.now + (rng.randint(1, 4) if rng.random() < 0.5 else rng.randint(40, 120))

    for flow in flows:
        await bench.step(wake=(flow, 1, True), pop_prob=1.0, done=bench.next_done(again))
    for _ in range(6000):
        await bench.step(done=bench.next_done(again), pop_prob=1.0)
    await bench.drain(5000)
    bench.finish()
