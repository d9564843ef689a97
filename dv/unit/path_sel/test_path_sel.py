"""Unit tests of the path selector against a reference model of the path rules."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from tb import cover

SPRAY, FLOWLET = 1, 2
NUM_PATHS = 16
CHOOSE_LATENCY = 5
EWMA_MASK = (1 << 20) - 1

CONFIGS = {
    0: {"dests": 4096},
    1: {"dests": 256},
}


def lfsr_next(value):
    feedback = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1
    return ((value << 1) & 0xFFFF) | feedback


class PathModel:
    """Path table, choice rules and update order of the path selector."""

    def __init__(self, shift, hysteresis, threshold):
        self.shift = shift
        self.hysteresis = hysteresis
        self.threshold = threshold
        self.rows = {}
        self.lfsr = 1
        self.fail_queue = deque()
        self.probe_queue = deque()
        self.went_down = []

    def row(self, dest):
        if dest not in self.rows:
            self.rows[dest] = [{"ewma": 0, "up": True, "count": 0} for _ in range(NUM_PATHS)]
        return self.rows[dest]

    def failed(self):
        return sorted(
            (dest, path)
            for dest, row in self.rows.items()
            for path in range(NUM_PATHS)
            if not row[path]["up"]
        )

    # Table rules
    def sample(self, dest, path, qdepth, ack):
        entry = self.row(dest)[path]
        diff = 16 * qdepth - entry["ewma"]
        magnitude = abs(diff) >> self.shift
        entry["ewma"] = (entry["ewma"] + (magnitude if diff >= 0 else -magnitude)) & EWMA_MASK
        if ack:
            entry["count"] = 0

    def fail(self, dest, path):
        entry = self.row(dest)[path]
        entry["count"] = min(entry["count"] + 1, 15)
        if entry["count"] >= self.threshold:
            if entry["up"]:
                self.went_down.append((dest, path))
            entry["up"] = False

    def probe_ack(self, dest, path):
        entry = self.row(dest)[path]
        entry["up"] = True
        entry["count"] = 0

    # Choice rules
    def choose(self, dest, cur, policy, gap):
        row = self.row(dest)
        if policy == FLOWLET and not gap and row[cur]["up"]:
            return (cur, False)
        r = self.lfsr
        self.lfsr = lfsr_next(self.lfsr)
        ups = [p for p in range(NUM_PATHS) if row[p]["up"]]
        n = len(ups)
        if n == 0:
            return (None, True)
        if n == 1:
            return (ups[0], False)
        ewma = [entry["ewma"] for entry in row]
        if row[cur]["up"]:
            k = ((r & 0xFF) * (n - 1)) >> 8
            other = [p for p in ups if p != cur][k]
            return (other if ewma[other] + self.hysteresis < ewma[cur] else cur, False)
        i = ((r & 0xFF) * n) >> 8
        j = (i + 1 + (((r >> 8) * (n - 1)) >> 8)) % n
        return (ups[j] if ewma[ups[j]] < ewma[ups[i]] else ups[i], False)

    def cycle(self, number, choose, sample, fail, probe):
        """One cycle: the choice sees updates of earlier cycles, then the update slot."""
        result = self.choose(*choose) if choose is not None else None
        if sample is not None:
            self.sample(*sample)
        elif self.fail_queue:
            self.fail(*self.fail_queue.popleft())
        elif fail is not None:
            self.fail(*fail)
            fail = None
        elif self.probe_queue and self.probe_queue[0][0] < number:
            self.probe_ack(*self.probe_queue.popleft()[1:])
        if fail is not None:
            self.fail_queue.append(fail)
        if probe is not None:
            self.probe_queue.append((number, *probe))
        return result


def next_failed(failed, previous):
    """Probe order: destination then path, wrapping after the last."""
    if not failed:
        return None
    if previous is not None:
        for item in failed:
            if item > previous:
                return item
    return failed[0]


class Bench:
    def __init__(self, dut, shift=3, hysteresis=16, threshold=3, interval=40):
        self.dut = dut
        self.dests = CONFIGS[int(os.environ.get("PATH_SEL_CFG", "0"))]["dests"]
        self.model = PathModel(shift, hysteresis, threshold)
        self.shift = shift
        self.hysteresis = hysteresis
        self.threshold = threshold
        self.interval = interval
        self.cycle = 0
        self.expected = deque()
        self.errors = []
        self.probes = []
        self.fail_pulses = []
        self.responses = []
        self.checked = 0

    def error(self, text):
        if len(self.errors) < 20:
            cocotb.log.error(text)
        self.errors.append(text)

    def set_config(self, shift=None, hysteresis=None, threshold=None, interval=None):
        if shift is not None:
            self.shift = self.model.shift = shift
        if hysteresis is not None:
            self.hysteresis = self.model.hysteresis = hysteresis
        if threshold is not None:
            self.threshold = self.model.threshold = threshold
        if interval is not None:
            self.interval = interval
        self.dut.ewma_shift_i.value = self.shift
        self.dut.hysteresis_i.value = self.hysteresis
        self.dut.fail_threshold_i.value = self.threshold
        self.dut.probe_interval_i.value = self.interval

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.set_config()
        self.idle_inputs()
        dut.probe_dec_ready_i.value = 1
        dut.now_i.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        waited = 0
        while not int(dut.init_done_o.value):
            await self.step()
            waited += 1
            assert waited <= self.dests + 16, "init did not finish"
        cocotb.log.info(f"init done after {waited} cycles")

    def idle_inputs(self):
        dut = self.dut
        for name in ("choose_valid_i", "sample_valid_i", "fail_valid_i", "probe_valid_i"):
            getattr(dut, name).value = 0
        for name in ("choose_dest_i", "choose_cur_i", "choose_gap_i", "sample_dest_i",
                     "sample_path_i", "sample_qdepth_i", "sample_ack_i", "fail_dest_i",
                     "fail_path_i", "probe_dest_i", "probe_path_i"):
            getattr(dut, name).value = 0
        dut.choose_policy_i.value = SPRAY

    async def step(self, choose=None, sample=None, fail=None, probe=None, dec_ready=1):
        """Drive one cycle. Returns the choice responses seen and whether the probe ack moved."""
        dut = self.dut
        cycle = self.cycle
        responses = []

        # Outputs of this cycle
        if int(dut.choose_valid_o.value):
            none = int(dut.choose_none_o.value) == 1
            path = None if none else int(dut.choose_path_o.value)
            if not self.expected:
                self.error(f"cycle {cycle}: choice response without a request")
            else:
                request_cycle, want = self.expected.popleft()
                if request_cycle + CHOOSE_LATENCY != cycle:
                    self.error(f"cycle {cycle}: response of the request at {request_cycle}")
                if (path, none) != want:
                    self.error(f"cycle {cycle}: request at {request_cycle} chose "
                               f"{'none' if none else path}, model "
                               f"{'none' if want[1] else want[0]}")
                self.checked += 1
                responses.append((request_cycle, path, none))
                self.responses.append((request_cycle, path, none))
        elif self.expected and self.expected[0][0] + CHOOSE_LATENCY <= cycle:
            self.error(f"cycle {cycle}: no response to the request at {self.expected[0][0]}")
            self.expected.popleft()
        if int(dut.path_fail_o.value):
            self.fail_pulses.append(int(dut.path_fail_path_o.value))
        if int(dut.probe_dec_valid_o.value) and dec_ready:
            self.probes.append((cycle, int(dut.probe_dec_dest_o.value),
                                int(dut.probe_dec_path_o.value)))
        probe_moved = probe is not None and int(dut.probe_ready_o.value) == 1

        # Inputs of this cycle
        self.idle_inputs()
        dut.now_i.value = cycle
        dut.probe_dec_ready_i.value = dec_ready
        if choose is not None:
            dut.choose_valid_i.value = 1
            dut.choose_dest_i.value = choose[0]
            dut.choose_cur_i.value = choose[1]
            dut.choose_policy_i.value = choose[2]
            dut.choose_gap_i.value = choose[3]
        if sample is not None:
            dut.sample_valid_i.value = 1
            dut.sample_dest_i.value = sample[0]
            dut.sample_path_i.value = sample[1]
            dut.sample_qdepth_i.value = sample[2]
            dut.sample_ack_i.value = sample[3]
        if fail is not None:
            dut.fail_valid_i.value = 1
            dut.fail_dest_i.value = fail[0]
            dut.fail_path_i.value = fail[1]
        if probe is not None:
            dut.probe_valid_i.value = 1
            dut.probe_dest_i.value = probe[0]
            dut.probe_path_i.value = probe[1]

        result = self.model.cycle(cycle, choose, sample, fail, probe if probe_moved else None)
        if choose is not None:
            self.expected.append((cycle, result))

        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1
        return responses, probe_moved

    async def idle(self, cycles, dec_ready=1):
        for _ in range(cycles):
            await self.step(dec_ready=dec_ready)

    async def probe_ack(self, dest, path):
        while True:
            _, moved = await self.step(probe=(dest, path))
            if moved:
                return

    async def fail_path(self, dest, path, times):
        for _ in range(times):
            await self.step(fail=(dest, path))

    async def settle(self):
        await self.idle(CHOOSE_LATENCY + 4)

    def finish(self):
        pulses = [path for _, path in self.model.went_down]
        if self.fail_pulses != pulses:
            self.error(f"path failure pulses {self.fail_pulses}, model {pulses}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"
        cocotb.log.info(f"{self.checked} choices matched the model")


def check_probe_order(bench, probes, failed, previous=None):
    """Each probe is the next failed path after the previous one."""
    for cycle, dest, path in probes:
        want = next_failed(failed, previous)
        if (dest, path) != want:
            bench.error(f"cycle {cycle}: probe of {(dest, path)}, expected {want}")
        previous = (dest, path)


@cocotb.test()
async def test_path_balance(dut):
    """One path echoes three times the depth of the others: its share of spray choices falls."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    dest, bad = 7, 5
    round_trip = 40
    # A quarter of the flows start on the deep path, the rest spread over the others
    flows = [bad if f < 16 else f % NUM_PATHS for f in range(64)]
    waiting = {}
    acks = deque()
    chosen = []
    samples = 0
    while samples < 2000:
        idle_flows = [f for f in range(len(flows)) if f not in waiting.values()]
        flow = rng.choice(idle_flows)
        sample = None
        if acks and acks[0][0] <= bench.cycle:
            _, path = acks.popleft()
            base = 300 if path == bad else 100
            depth = base + rng.randrange(base // 5)
            sample = (dest, path, depth, 1)
            samples += 1
        waiting[bench.cycle] = flow
        responses, _ = await bench.step(choose=(dest, flows[flow], SPRAY, 0), sample=sample)
        for request_cycle, path, _ in responses:
            owner = waiting.pop(request_cycle)
            flows[owner] = path
            acks.append((bench.cycle + round_trip, path))
            chosen.append((samples, path))
    await bench.settle()
    bench.finish()

    def share(choices):
        return sum(1 for _, path in choices if path == bad) / max(1, len(choices))

    first = share(chosen[:200])
    last = share([c for c in chosen if 1500 <= c[0] <= 2000])
    below = None
    for end in range(100, len(chosen) + 1):
        if share(chosen[end - 100:end]) < 0.05:
            below = chosen[end - 1][0]
            break
    cocotb.log.info(f"path balance: deep path share {first:.2%} over the first 200 choices, "
                    f"{last:.2%} over samples 1500 to 2000, a 100-choice window first "
                    f"below 5% after {below} samples")
    assert last < 0.05, f"bad path share {last:.2%} after 1,500 samples"


@cocotb.test()
async def test_hysteresis(dut):
    """A candidate must beat the current path by more than HYSTERESIS."""
    bench = Bench(dut, shift=1, hysteresis=16 * 50)
    await bench.start()
    dest = 11
    for _ in range(12):
        for path in range(NUM_PATHS):
            depth = 100 if path == 0 else 60
            await bench.step(sample=(dest, path, depth, 1))
    await bench.settle()
    ewma = [e["ewma"] for e in bench.model.row(dest)]
    assert all(ewma[b] + bench.hysteresis >= ewma[0] for b in range(1, NUM_PATHS))
    for _ in range(200):
        await bench.step(choose=(dest, 0, SPRAY, 0))
    await bench.settle()
    kept = sum(1 for _, path, _ in bench.responses if path == 0)
    assert len(bench.responses) == 200 and kept == 200, f"kept the current path {kept} of 200"

    bench.set_config(hysteresis=16 * 30)
    await bench.step()
    assert all(ewma[b] + bench.hysteresis < ewma[0] for b in range(1, NUM_PATHS))
    for _ in range(200):
        await bench.step(choose=(dest, 0, SPRAY, 0))
    await bench.settle()
    moved = sum(1 for _, path, _ in bench.responses[200:] if path != 0)
    cocotb.log.info(f"hysteresis: kept 200 of 200 at 800, moved {moved} of 200 at 480")
    assert moved == 200
    bench.finish()


@cocotb.test()
async def test_flowlet(dut):
    """Flowlet keeps its path without the gap flag unless the path is down."""
    bench = Bench(dut, hysteresis=0)
    await bench.start()
    dest = 20
    for path in range(NUM_PATHS):
        for _ in range(8):
            await bench.step(sample=(dest, path, 10 + 40 * (path % 4), 1))
    await bench.settle()
    kept = moved = 0
    for n in range(300):
        gap = n % 3 == 0
        responses, _ = await bench.step(choose=(dest, 2, FLOWLET, int(gap)))
        for request_cycle, path, _ in responses:
            if path == 2:
                kept += 1
            else:
                moved += 1
    await bench.settle()
    await bench.fail_path(dest, 2, bench.threshold)
    await bench.settle()
    for _ in range(100):
        responses, _ = await bench.step(choose=(dest, 2, FLOWLET, 0))
        for _, path, none in responses:
            assert not none and path != 2, "flowlet kept a down path"
    await bench.settle()
    cocotb.log.info(f"flowlet: kept {kept}, moved {moved} of 300 with one request in three gapped")
    assert moved > 0 and kept >= 200
    bench.finish()


@cocotb.test()
async def test_failure_and_probe(dut):
    """A path goes down at FAIL_THRESHOLD, is probed and comes back on a probe ack."""
    bench = Bench(dut, threshold=3, interval=40)
    await bench.start()
    dest, path = 33, 6
    await bench.fail_path(dest, path, 2)
    await bench.step(sample=(dest, path, 50, 1))
    await bench.fail_path(dest, path, 2)
    await bench.settle()
    assert bench.model.row(dest)[path]["up"] and not bench.fail_pulses
    await bench.step(sample=(dest, path, 50, 0))
    await bench.fail_path(dest, path, 1)
    await bench.settle()
    assert bench.fail_pulses == [path], f"failure pulses {bench.fail_pulses}"
    for n in range(200):
        await bench.step(choose=(dest, n % NUM_PATHS, SPRAY, 0))
    await bench.idle(200)
    probes = list(bench.probes)
    check_probe_order(bench, probes, [(dest, path)])
    gaps = [b[0] - a[0] for a, b in zip(probes, probes[1:])]
    assert len(probes) >= 9 and all(g == bench.interval for g in gaps), f"probe gaps {gaps}"
    await bench.probe_ack(dest, path)
    await bench.settle()
    count = len(bench.probes)
    await bench.idle(200)
    assert len(bench.probes) == count, "probes went on after the probe ack"
    await bench.fail_path(dest, path, 2)
    await bench.settle()
    assert bench.model.row(dest)[path]["up"]
    for n in range(100):
        await bench.step(choose=(dest, n % NUM_PATHS, SPRAY, 1))
    await bench.settle()
    cocotb.log.info(f"failure: {len(probes)} probes at gaps of {set(gaps)} cycles while down")
    bench.finish()


@cocotb.test()
async def test_all_paths_down(dut):
    """Every path of a destination down: no path, probes go on at the interval in order."""
    bench = Bench(dut, threshold=2, interval=24)
    await bench.start()
    dest = 9
    for path in range(NUM_PATHS):
        await bench.fail_path(dest, path, 2)
    others = [(2, 3), (2, 15), (bench.dests - 1, 0), (bench.dests - 1, 9)]
    for other in others:
        await bench.fail_path(*other, 2)
    await bench.settle()
    failed = bench.model.failed()
    assert len(failed) == NUM_PATHS + len(others)
    start = len(bench.probes)
    for n in range(400):
        policy = SPRAY if n % 2 else FLOWLET
        responses, _ = await bench.step(choose=(dest, n % NUM_PATHS, policy, n % 4 == 0))
        for _, _, none in responses:
            assert none, "a choice found a path"
            cover.hit("choice_with_all_paths_down")
    await bench.idle(600)
    probes = bench.probes[start:]
    previous = bench.probes[start - 1][1:] if start else None
    check_probe_order(bench, probes, failed, previous)
    gaps = [b[0] - a[0] for a, b in zip(probes, probes[1:])]
    cocotb.log.info(f"all paths down: {len(probes)} probes, gaps {sorted(set(gaps))}")
    assert len(probes) >= 35 and all(g == bench.interval for g in gaps), f"probe gaps {gaps}"
    for path in (0, 7):
        await bench.probe_ack(dest, path)
    await bench.settle()
    for n in range(100):
        await bench.step(choose=(dest, 3, SPRAY, 0))
    await bench.settle()
    bench.finish()


@cocotb.test()
async def test_back_to_back(dut):
    """Samples every cycle to one destination with a choice every cycle on it."""
    bench = Bench(dut, shift=2, hysteresis=8)
    await bench.start()
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 7)
    dest = 5
    for n in range(3000):
        phase = n // 500
        if phase == 0:
            path = 4
        elif phase == 1:
            path = n % 2
        else:
            path = rng.randrange(NUM_PATHS)
        sample = (dest, path, rng.randrange(1 << 16), rng.randrange(2))
        choose = (dest, rng.randrange(NUM_PATHS), rng.choice((SPRAY, FLOWLET)), rng.randrange(2))
        await bench.step(choose=choose, sample=sample)
    await bench.settle()
    bench.finish()


@cocotb.test()
async def test_random_mix(dut):
    """Random samples, failures, probe acks and choices on a few destinations."""
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 13)
    bench = Bench(dut, shift=rng.randrange(1, 9), hysteresis=rng.randrange(64),
                  threshold=rng.randrange(1, 4), interval=rng.randrange(1, 30))
    await bench.start()
    dests = [0, 1, 64, bench.dests - 1]
    probe = None
    for n in range(6000):
        choose = sample = fail = None
        if rng.random() < 0.8:
            choose = (rng.choice(dests), rng.randrange(NUM_PATHS), rng.choice((SPRAY, FLOWLET)),
                      rng.randrange(2))
        roll = rng.random()
        if roll < 0.6:
            sample = (rng.choice(dests), rng.randrange(NUM_PATHS), rng.randrange(1 << 16),
                      rng.randrange(2))
        elif roll < 0.7:
            fail = (rng.choice(dests), rng.randrange(NUM_PATHS))
        if probe is None and rng.random() < 0.05:
            probe = (rng.choice(dests), rng.randrange(NUM_PATHS))
        _, moved = await bench.step(choose=choose, sample=sample, fail=fail, probe=probe,
                                    dec_ready=int(rng.random() < 0.7))
        if moved:
            probe = None
        if n % 1000 == 999:
            # Choices in flight read HYSTERESIS late, so change it between them
            await bench.settle()
            bench.set_config(hysteresis=rng.randrange(64))
    await bench.settle()
    cocotb.log.info(f"random mix: {len(bench.probes)} probes, {len(bench.fail_pulses)} failures")
    bench.finish()


@cocotb.test()
async def test_probe_interval_under_samples(dut):
    """Depth samples every cycle while two paths are down: probes keep the interval and order."""
    bench = Bench(dut, threshold=2, interval=16)
    await bench.start()
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 17)
    down = [(33, 6), (40, 2)]
    for dest, path in down:
        await bench.fail_path(dest, path, 2)
    await bench.settle()
    failed = bench.model.failed()
    assert failed == sorted(down), f"failed paths {failed}"
    assert bench.fail_pulses == [path for _, path in down], f"failure pulses {bench.fail_pulses}"

    # Samples to the down paths, to other paths of their destinations and elsewhere
    start = bench.cycle
    targets = down + [(33, 0), (40, 15), (7, 3)]
    for _ in range(800):
        dest, path = rng.choice(targets)
        await bench.step(sample=(dest, path, rng.randrange(1 << 16), rng.randrange(2)))
    end = bench.cycle
    await bench.settle()
    assert bench.model.failed() == failed, "a sample brought a path up"

    earlier = [probe for probe in bench.probes if probe[0] < start]
    probes = [probe for probe in bench.probes if start <= probe[0] < end]
    if earlier:
        probes = earlier[-1:] + probes
    check_probe_order(bench, probes, failed, None if len(earlier) < 2 else earlier[-2][1:])
    gaps = [b[0] - a[0] for a, b in zip(probes, probes[1:])]
    cocotb.log.info(f"probes under samples: {len(probes)} in {end - start} cycles, "
                    f"gaps {sorted(set(gaps))}")
    least = (end - start) // bench.interval - 1
    assert len(probes) >= least, f"{len(probes)} probes in {end - start} cycles, expected {least}"
    assert all(gap == bench.interval for gap in gaps), f"probe gaps {gaps}"
    bench.finish()


@cocotb.test()
async def test_failures_behind_samples(dut):
    """Six failures arrive while a sample takes the update slot in every cycle, as after a run
    of RTO checks followed by ACKs, and wait until the samples stop."""
    bench = Bench(dut, threshold=2, interval=40)
    await bench.start()
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")) + 23)
    failures = [(9, 1), (9, 1), (12, 4), (12, 5), (12, 4), (200, 15)]
    for _ in range(6):
        await bench.idle(1)
    for fail in failures:
        await bench.step(sample=(9, rng.randrange(NUM_PATHS), rng.randrange(1 << 16), 0),
                         fail=fail)
    for n in range(100):
        await bench.step(sample=(rng.choice((9, 12, 200)), rng.randrange(NUM_PATHS),
                                 rng.randrange(1 << 16), 0),
                         choose=(rng.choice((9, 12, 200)), n % NUM_PATHS, SPRAY, 0))
    await bench.settle()
    assert bench.model.failed() == [(9, 1), (12, 4)], f"failed paths {bench.model.failed()}"
    bench.finish()
