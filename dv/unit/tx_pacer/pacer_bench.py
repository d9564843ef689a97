import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge

SLEEP, REINSERT, DISCARD = 0, 1, 2

CONFIGS = {
    0: {"flows": 16384, "stamp_w": 32},
    1: {"flows": 1024, "stamp_w": 20},
}

# Level 0 takes times up to REACH cycles ahead, level 1 up to its span, and
# the overflow list the rest. A far insert also rewrites the stored time.
REACH = 960
L1_SPAN = 1 << 20

# A level-1 slot cascades 448 to 960 cycles before its times. A restart wake
# on a flow listed more than EXPRESS_AHEAD cycles ahead finds it in level 1 or
# the overflow list, and one listed more than CASCADED_AHEAD cycles ahead may.
# Such a flow is listed in level 0 at once and leaves within RESTART_BOUND
# cycles. Its old entry stays until a walk drops it, and until then a later
# time of the flow beyond level 0 is listed in level 0 as far ahead as level
# 0 takes it, so the flow can leave before that time. A restarted flow found
# in level 0 more than RESTART_MARGIN cycles ahead is taken out of its slot
# and leaves at once.
EXPRESS_AHEAD = 1040
CASCADED_AHEAD = 400
RESTART_BOUND = 1024
L1_SLOT = 512

# A restart relists a flow whose time lies more than RESTART_MARGIN cycles
# ahead. One found in level 0 is taken out of its slot and listed due now.
RESTART_MARGIN = 32

# After a write of the time base, a flow in level 1 or the overflow list whose
# time is then past leaves within this many cycles.
TIME_WRITE_BOUND = 1 << 14

# The arbiter keeps at most TxPipeDepth + 1 passes in flight (Class scheduling)
MAX_IN_FLIGHT = 15


def bank_of(flow):
    return (flow ^ (flow >> 4) ^ (flow >> 8) ^ (flow >> 12)) & 0xF


def restarts(wake):
    """A wake restarts its flow when it says so or comes from a flow command."""
    return bool(wake[2] or (len(wake) > 3 and wake[3]))


class PacerModel:
    """Scheduled state of every flow, from the port events alone."""

    def __init__(self, stamp_w):
        self.mask = (1 << stamp_w) - 1
        # The arbiter clamps spacings to a quarter of the stamp range, so a
        # time further ahead reads as past and is due now.
        self.future = (1 << (stamp_w - 2)) + 1
        self.stored = {}
        # A near insert stores its time too when level 0 has no room for it,
        # which the model cannot see, so a wake may read either.
        self.stored_alt = {}
        self.listed = {}
        self.pipe = {}
        self.stale_until = {}
        self.errors = []
        self.lateness = []
        self.far_lateness = []
        self.inserts = 0
        self.pops = 0

    def error(self, text):
        if len(self.errors) < 20:
            cocotb.log.error(text)
        self.errors.append(text)

    def earliest(self, stamp, now):
        ahead = (stamp - now) & self.mask
        if ahead == 0 or ahead > self.future:
            return now
        return now + ahead

    def far(self, stamp, now):
        """The pacer resolves events a cycle after the port sees them."""
        ahead = (stamp - now - 1) & self.mask
        return REACH < ahead <= self.future

    def put(self, flow, cls, earliest, now, alt=None):
        if flow in self.listed or flow in self.pipe:
            self.error(f"cycle {now}: flow {flow} listed while already listed or in the pipeline")
            return
        entry = {"classes": {cls}, "earliest": earliest, "since": now, "restart": None,
                 "parked": (earliest - now > REACH and now < self.stale_until.get(flow, now))}
        if alt is not None:
            entry["classes"].add(alt[0])
            entry["earliest"] = min(earliest, alt[1])
            entry["restart"] = None
        self.listed[flow] = entry
        self.inserts += 1

    def store(self, flow, stamp, cls, maybe=False):
        if maybe:
            self.stored_alt[flow] = (stamp & self.mask, cls)
        else:
            self.stored[flow] = (stamp & self.mask, cls)
            self.stored_alt.pop(flow, None)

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
            restart = entry["restart"] or (same and restarts(wake))
            # A restart during the pass lists the flow due now only when its
            # next time lies more than RESTART_MARGIN cycles ahead.
            restart = restart and RESTART_MARGIN < ((stamp - now - 1) & self.mask) <= self.future
            if action == REINSERT or woken:
                list_cls = woken_cls if woken else cls
                list_time = now if restart else self.earliest(stamp, now)
                self.put(flow, list_cls, list_time, now)
                if not restart:
                    self.store(flow, stamp, list_cls, maybe=not self.far(stamp, now))
            if action == SLEEP and not woken:
                self.store(flow, stamp, cls)
        if wake is not None and not same:
            flow, cls, restart = wake[0], wake[1], restarts(wake)
            state = self.state(flow)
            if state == "pipe":
                entry = self.pipe[flow]
                entry["woken"] = True
                entry["wcls"] = cls
                entry["restart"] = entry["restart"] or restart
            elif state == "listed":
                if restart:
                    # The entry keeps its place and class, or, still in level 1
                    # or the overflow list, leaves at once in the new class.
                    self.store(flow, now, cls)
                    entry = self.listed[flow]
                    entry["classes"].add(cls)
                    if entry["restart"] is None:
                        entry["restart"] = now
                    ahead = entry["earliest"] - now
                    if ahead > EXPRESS_AHEAD and not entry["parked"]:
                        entry["express"] = True
                    if ahead > CASCADED_AHEAD:
                        dropped = min(entry["earliest"], now + L1_SPAN + 2 * L1_SLOT)
                        self.stale_until[flow] = max(self.stale_until.get(flow, 0),
                                                     dropped + 2 * L1_SLOT)
            elif restart:
                self.store(flow, now, cls)
                self.put(flow, cls, now, now)
            else:
                stamp, stored_cls = self.stored.get(flow, (0, 0))
                alt = None
                if flow in self.stored_alt:
                    alt_stamp, alt_cls = self.stored_alt[flow]
                    alt = (alt_cls, self.earliest(alt_stamp, now))
                self.put(flow, stored_cls, self.earliest(stamp, now), now, alt)

    def pop(self, now, flow, cls, bank_ok):
        entry = self.listed.pop(flow, None)
        if entry is None:
            self.error(f"cycle {now}: popped flow {flow} ({self.state(flow)}) was not listed")
            return
        earliest = entry["earliest"]
        if cls not in entry["classes"]:
            self.error(f"cycle {now}: flow {flow} listed in class {entry['classes']} popped from {cls}")
        if entry["restart"] is not None:
            late = now - (entry["restart"] if entry.get("express") else max(earliest, entry["since"]))
            earliest = min(earliest, entry["restart"])
            if late > RESTART_BOUND:
                self.error(f"cycle {now}: flow {flow} restarted at {entry['restart']} left too late")
        if entry["parked"]:
            earliest = entry["since"]
        if now < earliest:
            self.error(f"cycle {now}: flow {flow} released before its time {earliest}")
        if entry["restart"] is None and not entry["parked"]:
            self.lateness.append(now - earliest)
            if earliest - entry["since"] > REACH:
                self.far_lateness.append((now - earliest, flow, earliest - entry["since"]))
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
        self.last_ready = 0

    def stamp(self, value):
        return value & self.model.mask

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 1, unit="ns").start())
        for name in ("wake_valid_i", "wake_flow_i", "wake_cls_i", "wake_restart_i", "wake_cmd_i",
                     "pop_valid_i",
                     "pop_cls_i", "done_valid_i", "done_action_i", "done_flow_i", "done_cls_i",
                     "done_time_i", "now_free_i"):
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
            dut.wake_cmd_i.value = int(len(wake) > 3 and wake[3])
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
        self.last_ready = ready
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

    async def write_time(self, delta):
        """Move the time base by delta cycles, as a write of TIME_LO and TIME_HI does.

        One cycle passes with no input, so that the free-running time of
        skip() starts from the new value.
        """
        dut = self.dut
        dut.wake_valid_i.value = 0
        dut.done_valid_i.value = 0
        dut.pop_valid_i.value = 0
        self.now += delta
        dut.now_i.value = self.now
        await RisingEdge(dut.clk)
        self.now += 1
        dut.now_i.value = self.now
        self.last_ready = 0

    async def skip(self, limit):
        """Let time run freely until a class turns ready or limit cycles pass.

        The pacer's own next cycle may pass unpopped, so a flow woken this way
        can read one cycle late.
        """
        dut = self.dut
        dut.wake_valid_i.value = 0
        dut.done_valid_i.value = 0
        dut.pop_valid_i.value = 0
        dut.now_free_i.value = 1
        await First(ClockCycles(dut.clk, limit), dut.cls_ready_o.value_change)
        await ReadOnly()
        now = int(dut.now_o.value)
        await FallingEdge(dut.clk)
        dut.now_i.value = now
        dut.now_free_i.value = 0
        await RisingEdge(dut.clk)
        self.now = now + 1
        dut.now_i.value = self.now
        self.last_ready = 0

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
        """Finish every flow with Sleep and pop until nothing is listed.

        The limit counts every cycle, skipped ones included, from the latest
        earliest time listed when the drain starts, so that a pacer that never
        turns ready fails here instead of skipping time without end.
        """
        chooser = chooser or (lambda flow, cls: (SLEEP, self.now + 50))
        latest = max((entry["earliest"] for entry in self.model.listed.values()), default=self.now)
        end = max(self.now, latest) + limit
        while self.now < end:
            if not self.model.listed and not self.in_flight:
                return
            if not self.in_flight and not self.last_ready:
                await self.skip(end - self.now)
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


def link_bank(flow, flow_bits, bank_bits=3):
    fold = 0
    for shift in range(0, flow_bits, bank_bits):
        fold ^= (flow >> shift) & ((1 << bank_bits) - 1)
    return fold


async def run_until_empty(bench, chooser, limit, skip_limit=200000):
    """Step while flows are due or in flight, and let time run in between."""
    start = bench.now
    while bench.model.listed or bench.in_flight:
        if bench.now - start > limit:
            bench.model.error(f"{len(bench.model.listed)} flows still listed after {limit} cycles")
            return
        if not bench.in_flight and not bench.last_ready:
            await bench.skip(skip_limit)
        await bench.step(done=bench.next_done(chooser))


async def list_at(bench, plan, cls_of):
    """Set up each flow of plan and reinsert it once at its offset from the pop."""
    first = set()

    def chooser(flow, cls):
        if flow in first:
            return SLEEP, bench.now + 50
        first.add(flow)
        return REINSERT, bench.now + plan[flow]

    for flow in plan:
        await bench.step(wake=(flow, cls_of(flow), True), done=bench.next_done(chooser))
    while len(first) < len(plan) or bench.in_flight:
        await bench.step(done=bench.next_done(chooser))
    return chooser


def check_far_lateness(bench, bound, label):
    far = bench.model.far_lateness
    worst = max(far, default=(0, None, 0))
    cocotb.log.info(f"{label}: {len(far)} far releases, lateness max {worst[0]} "
                    f"(flow {worst[1]}, {worst[2]} cycles ahead)")
    late = [entry for entry in far if entry[0] > bound]
    if late:
        bench.model.error(f"{label}: {len(late)} far releases late by more than {bound}, first {late[0]}")


async def all_flows_level1(bench, setup_gap):
    """Every flow every 16,700 cycles through level 1, set up one per setup_gap cycles."""
    flows = bench.cfg["flows"]
    interval = 16700
    bench.popped = lambda flow, cls: bench.in_flight.append([bench.cycle + 8, flow, cls])
    # First times are spread evenly after the setup, so at most one flow is
    # due per cycle and any lateness is the pacer's own.
    base = bench.now + setup_gap * flows + 4000
    order = {}
    started = set()

    def chooser(flow, cls):
        if flow not in started:
            started.add(flow)
            return REINSERT, base + (order[flow] * interval) // flows
        return REINSERT, bench.now + interval

    for index, flow in enumerate(bench.rng.sample(range(flows), flows)):
        order[flow] = index
        await bench.step(wake=(flow, index % 8, True), done=bench.next_done(chooser))
        for _ in range(setup_gap - 1):
            await bench.step(done=bench.next_done(chooser))
    while bench.now < base:
        await bench.step(done=bench.next_done(chooser))
    bench.model.far_lateness.clear()
    start_pops = bench.model.pops
    window = 2 * interval + 2000
    for _ in range(window):
        await bench.step(done=bench.next_done(chooser))
    pop_rate = (bench.model.pops - start_pops) / window
    far = bench.model.far_lateness
    cocotb.log.info(f"{flows} flows every {interval} cycles, set up one per {setup_gap} cycles: "
                    f"{pop_rate:.4f} pops per cycle (demand {flows / interval:.4f}), {len(far)} "
                    f"releases, lateness max {max(far, default=(0,))[0]}")
    if pop_rate < flows / interval - 0.005:
        bench.model.error(f"pop rate {pop_rate:.4f} below the demand {flows / interval:.4f}")
    if len(far) < flows:
        bench.model.error(f"only {len(far)} flows came due in the window")
    check_far_lateness(bench, 16, "all flows in level 1")
    bench.finish()
