import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# BUILD AND SETTINGS
NUM_FLOWS = 1024  # test build
CLASSES = 8
SLOTS_PER_CLASS = 8
INIT_BOUND = 4 * NUM_FLOWS
MASK32 = (1 << 32) - 1
RX_RTS, RX_PROG, RX_SETUP, RX_TEARDOWN = 0, 1, 2, 3
MTU = 1024
QUANTUM = 4096
DOWNLINK_RATE = 64 << 24  # 64 bytes per cycle
DOWNLINK_BURST = 8192
GRANT_INTERVAL = (1 << 24) // 64  # one sender may take the whole link
GRANT_LIMIT = 65536
GRANT_TIMEOUT = 1 << 16


# PACKED STRUCTS
class Struct:
    def __init__(self, fields):
        self.width = sum(width for _, width in fields)
        self.pos = {}
        low = self.width
        for name, width in fields:
            low -= width
            self.pos[name] = (low, width)

    def pack(self, values):
        word = 0
        for name, value in values.items():
            low, width = self.pos[name]
            assert 0 <= value < (1 << width), f"{name}={value:#x} exceeds {width} bits"
            word |= value << low
        return word

    def unpack(self, word):
        return {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in self.pos.items()}

    def resolve(self, value, what, qualifiers=None):
        """Unpack a simulator value. qualifiers maps a data field to its valid field.

        Every field must hold 0 or 1 except a data field whose valid is low,
        which comes back as None.
        """
        bits = str(value)
        assert len(bits) == self.width, f"{what}: {len(bits)} bits, expected {self.width}"
        fields = {}
        for name, (low, width) in self.pos.items():
            text = bits[self.width - low - width:self.width - low]
            fields[name] = int(text, 2) if set(text) <= {"0", "1"} else None
        qualifiers = qualifiers or {}
        for name, field in fields.items():
            valid = qualifiers.get(name)
            if valid is None or fields[valid] == 1:
                assert field is not None, f"{what}.{name} holds X or Z: {bits}"
            else:
                fields[name] = None
        return fields


def flag(handle):
    """A one-bit control output, which must never hold X or Z."""
    value = handle.value
    assert value.is_resolvable, f"{handle._name} holds {value}"
    return int(value)


RX_EVT = Struct([("cls", 3), ("offset", 32), ("flow", 16), ("gen", 8), ("kind", 2)])
GLB = Struct([("probe_interval", 32), ("hysteresis", 20), ("fail_threshold", 4), ("ewma_shift", 4),
              ("flowlet_gap", 32), ("unreach_retry", 32), ("mtu", 14)])
CLS = Struct([("rto_max", 32), ("rto_min", 32), ("window_max", 32), ("rate_max", 32),
              ("rate_min", 32), ("ai_window", 16), ("ai_rate", 32), ("md_shift", 4),
              ("target_delay", 32), ("max_lag", 32), ("bdp", 32), ("quantum", 16), ("policy", 2),
              ("mode", 2)])
RX_CFG = Struct([("grant_interval", 32), ("downlink_burst", 32), ("downlink_rate", 32)])
RX_CLS = Struct([("grant_timeout", 32), ("grant_limit", 32)])
GRANT = Struct([("grant_end", 32), ("flow", 16), ("gen", 8), ("rsvd", 5), ("cls", 3)])
STAT = Struct([("grant_valid", 1), ("cls", 3), ("len", 14), ("writeoff_valid", 1),
               ("writeoff_bytes", 32), ("drop_valid", 1)])
STAT_QUALIFIERS = {"cls": "grant_valid", "len": "grant_valid", "writeoff_bytes": "writeoff_valid"}


def seq_gt(a, b):
    diff = (a - b) & MASK32
    return diff != 0 and not diff >> 31


def seq_max(a, b):
    return a if seq_gt(a, b) else b


def pack_array(struct, items):
    word = 0
    for index, item in enumerate(items):
        word |= struct.pack(item) << (index * struct.width)
    return word


def bucket_of(remaining):
    return remaining.bit_length() - 1


# REFERENCE MODEL
class RxFlow:
    def __init__(self, cls):
        self.valid = True
        self.gen = None
        self.cls = cls
        self.demand = 0
        self.granted = 0
        self.received = 0

    @property
    def remaining(self):
        return (self.demand - self.granted) & MASK32 if seq_gt(self.demand, self.granted) else 0

    @property
    def outstanding(self):
        return (self.granted - self.received) & MASK32


class RxModel:
    """Receive-side rules of the specification, applied in event order."""

    def __init__(self, log):
        self.log = log
        self.flows = {}
        self.drops = 0
        self.grants = []  # (cycle, flow, grant_end, len)
        self.writeoff_bytes = 0
        self.peak_unreceived = collections.Counter()

    def setup(self, flow, cls):
        entry = self.flows.get(flow)
        if entry is not None and entry.valid:
            return True
        self.flows[flow] = RxFlow(cls)
        return False

    def teardown(self, flow):
        entry = self.flows.get(flow)
        if entry is None or not entry.valid:
            return True
        entry.valid = False
        return False

    def _accept(self, flow, gen):
        entry = self.flows.get(flow)
        if entry is None or not entry.valid or (entry.gen is not None and entry.gen != gen):
            self.drops += 1
            return None
        entry.gen = gen
        return entry

    def rts(self, flow, gen, offset):
        entry = self._accept(flow, gen)
        if entry is not None:
            entry.demand = seq_max(entry.demand, offset)

    def prog(self, flow, gen, offset):
        entry = self._accept(flow, gen)
        if entry is not None:
            entry.received = seq_max(entry.received, offset)
            entry.granted = seq_max(entry.granted, entry.received)

    def writeoff(self, flow):
        entry = self.flows[flow]
        written = entry.outstanding
        entry.granted = entry.received
        return written

    def unreceived(self, cls):
        return sum(1 for entry in self.flows.values()
                   if entry.valid and entry.cls == cls and entry.outstanding != 0)

    def grant(self, cycle, desc):
        flow = desc["flow"]
        entry = self.flows.get(flow)
        assert entry is not None and entry.valid, f"grant for flow {flow} not set up"
        assert desc["gen"] == entry.gen, f"grant gen {desc['gen']} for flow {flow}, expected {entry.gen}"
        assert desc["cls"] == entry.cls, f"grant class {desc['cls']} for flow {flow}"
        assert desc["rsvd"] == 0
        end = desc["grant_end"]
        length = (end - entry.granted) & MASK32
        assert seq_gt(end, entry.granted), f"flow {flow}: grant {end} not beyond {entry.granted}"
        assert length <= MTU, f"flow {flow}: grant of {length} bytes above MTU"
        assert not seq_gt(end, entry.demand), f"flow {flow}: grant {end} beyond demand {entry.demand}"
        entry.granted = end
        self.grants.append((cycle, flow, end, length))
        count = self.unreceived(entry.cls)
        self.peak_unreceived[entry.cls] = max(self.peak_unreceived[entry.cls], count)
        assert count <= SLOTS_PER_CLASS, f"class {entry.cls}: {count} senders hold unreceived grants"
        return length


# BENCH
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.model = RxModel(self.log)
        self.cycle = 0
        self.events = collections.deque()
        self.delayed = []  # (cycle, event)
        self.tready = 1
        self.offered = None
        self.cmd_results = collections.deque()
        self.stat_grants = 0
        self.stat_bytes = 0
        self.stat_writeoffs = []
        self.stat_drops = 0
        self.sender_delay = {}  # flow -> cycles from grant to its RX_PROG
        self.withhold = set()

    async def start(self, grant_limit=GRANT_LIMIT, grant_timeout=GRANT_TIMEOUT, rate=DOWNLINK_RATE,
                    interval=GRANT_INTERVAL, burst=DOWNLINK_BURST):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.now_i.value = 0
        dut.rx_valid_i.value = 0
        dut.rx_evt_i.value = 0
        dut.m_axis_grant_tready.value = 1
        dut.glb_cfg_i.value = GLB.pack({"flowlet_gap": 2048, "unreach_retry": 4096, "mtu": MTU})
        assert len(dut.glb_cfg_i) == GLB.width and len(dut.cls_cfg_i) == CLASSES * CLS.width
        dut.cls_cfg_i.value = pack_array(CLS, [{"max_lag": 65536, "bdp": 1 << 20,
                                                "quantum": QUANTUM, "policy": 3, "mode": 1}] * CLASSES)
        dut.rx_cfg_i.value = RX_CFG.pack({"grant_interval": interval, "downlink_burst": burst,
                                          "downlink_rate": rate})
        self.set_class_limits(grant_limit, grant_timeout)
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(INIT_BOUND):
            await FallingEdge(dut.clk)
            if flag(dut.rx_ready_o) == 1 or flag(dut.init_done_o) == 1:
                break
        assert flag(dut.init_done_o) == 1, "init not done within 4 x num_flows cycles"
        assert flag(dut.m_axis_grant_tvalid) == 0
        cocotb.start_soon(self._cycle_loop())

    def set_class_limits(self, grant_limit, grant_timeout, per_class=None):
        items = []
        for cls in range(CLASSES):
            limit, timeout = (per_class or {}).get(cls, (grant_limit, grant_timeout))
            items.append({"grant_timeout": timeout, "grant_limit": limit})
        self.dut.rx_cls_cfg_i.value = pack_array(RX_CLS, items)

    # Event sources
    def send(self, kind, flow, gen=0, offset=0, cls=0):
        self.events.append({"kind": kind, "flow": flow, "gen": gen, "offset": offset & MASK32,
                            "cls": cls})

    def send_at(self, cycle, kind, flow, gen=0, offset=0, cls=0):
        self.delayed.append((cycle, {"kind": kind, "flow": flow, "gen": gen,
                                     "offset": offset & MASK32, "cls": cls}))

    def _apply(self, evt):
        model = self.model
        if evt["kind"] == RX_RTS:
            model.rts(evt["flow"], evt["gen"], evt["offset"])
        elif evt["kind"] == RX_PROG:
            model.prog(evt["flow"], evt["gen"], evt["offset"])
        elif evt["kind"] == RX_SETUP:
            self.cmd_results.append(("setup", evt["flow"], model.setup(evt["flow"], evt["cls"])))
        else:
            self.cmd_results.append(("teardown", evt["flow"], model.teardown(evt["flow"])))

    async def _cycle_loop(self):
        dut = self.dut
        current = None
        rx_transfer = False
        grant_transfer = None
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.now_i.value = self.cycle

            # Transfers at the edge just passed
            if rx_transfer:
                self._apply(current)
                current = None
            if grant_transfer is not None:
                desc = grant_transfer
                self.model.grant(self.cycle, desc)
                delay = self.sender_delay.get(desc["flow"])
                if delay is not None and desc["flow"] not in self.withhold:
                    self.send_at(self.cycle + delay, RX_PROG, desc["flow"], desc["gen"],
                                 desc["grant_end"])

            # Inputs for the coming edge
            due = [item for item in self.delayed if item[0] <= self.cycle]
            if due:
                self.delayed = [item for item in self.delayed if item[0] > self.cycle]
                for _, evt in sorted(due, key=lambda item: item[0]):
                    self.events.append(evt)
            if current is None and self.events:
                current = self.events.popleft()
            dut.rx_valid_i.value = int(current is not None)
            if current is not None:
                dut.rx_evt_i.value = RX_EVT.pack(current)
            dut.m_axis_grant_tready.value = self.tready

            # Outputs of this cycle, settled
            await ReadOnly()
            # Data fields of the statistics are undefined while their valid is low.
            stat = STAT.resolve(dut.grant_stat_o.value, "grant_stat_o", STAT_QUALIFIERS)
            if stat["grant_valid"]:
                self.stat_grants += 1
                self.stat_bytes += stat["len"]
            if stat["writeoff_valid"]:
                self.stat_writeoffs.append((self.cycle, stat["writeoff_bytes"]))
            if stat["drop_valid"]:
                self.stat_drops += 1
            if flag(dut.rx_cmd_done_o) == 1:
                assert self.cmd_results, "command completion with no command"
                op, flow, error = self.cmd_results.popleft()
                got = flag(dut.rx_cmd_error_o)
                assert got == int(error), f"{op} of flow {flow}: error {got}, expected {int(error)}"
            rx_transfer = current is not None and flag(dut.rx_ready_o) == 1
            grant_transfer = None
            self.offered = None
            if flag(dut.m_axis_grant_tvalid) == 1:
                desc = GRANT.resolve(dut.m_axis_grant_tdata.value, "m_axis_grant_tdata")
                self.offered = desc
                if self.tready:
                    grant_transfer = desc

    async def run(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    async def run_until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await FallingEdge(self.dut.clk)
        assert predicate(), f"timed out waiting for {what}"

    def idle(self):
        return not self.events and not self.delayed and self.dut.rx_valid_i.value == 0

    def grants_of(self, flow):
        return [grant for grant in self.model.grants if grant[1] == flow]


async def setup_flows(bench, flows, cls, gen):
    for flow in flows:
        bench.send(RX_SETUP, flow, cls=cls)
    await bench.run_until(lambda: not bench.events and not bench.cmd_results, 20 * len(flows) + 100,
                          "setup commands")


# TESTS
@cocotb.test()
async def test_incast(dut):
    """Hundreds of senders in one class: at most 8 hold grants, the link rate is met."""
    bench = Bench(dut)
    await bench.start()
    senders = list(range(100, 300))
    demand = 2048
    rtt = 150
    await setup_flows(bench, senders, cls=2, gen=0)
    for flow in senders:
        bench.sender_delay[flow] = rtt
        bench.send(RX_RTS, flow, gen=7, offset=demand)
    total = demand * len(senders)
    start = bench.cycle
    await bench.run_until(lambda: sum(bench.model.flows[f].granted for f in senders) == total,
                          total // 32 + 5000, "every demand granted")
    finish = bench.cycle
    await bench.run_until(bench.idle, 1000, "last RX_PROG")
    await bench.run(200)

    model = bench.model
    assert model.peak_unreceived[2] == SLOTS_PER_CLASS, \
        f"peak {model.peak_unreceived[2]} senders with unreceived grants"
    for flow in senders:
        assert model.flows[flow].granted == demand
    # Aggregate rate over the steady part, between the 20th and the last grant
    times = [cycle for cycle, *_ in model.grants]
    window_start = times[20]
    window_bytes = sum(length for cycle, _, _, length in model.grants if cycle > window_start)
    window = times[-1] - window_start
    rate = window_bytes / window
    link = DOWNLINK_RATE / (1 << 24)
    dut._log.info(f"incast: {len(senders)} senders, {total} bytes in {finish - start} cycles, "
                  f"{rate:.2f} bytes per cycle against {link:.2f}")
    assert rate <= link * 1.01 + DOWNLINK_BURST / window, f"grant rate {rate:.2f} above the link"
    assert rate >= link * 0.95, f"grant rate {rate:.2f} below 95% of the link"
    assert bench.stat_grants == len(model.grants)
    assert bench.stat_bytes == total
    assert bench.stat_drops == 0 and not bench.stat_writeoffs


@cocotb.test()
async def test_srpt_order(dut):
    """Waiting senders are promoted by bucket of remaining, first come first within a bucket."""
    bench = Bench(dut)
    await bench.start(grant_limit=MTU)
    cls = 1
    blockers = list(range(10, 18))
    waiting = list(range(40, 52))
    await setup_flows(bench, blockers + waiting, cls=cls, gen=0)
    for flow in blockers:
        bench.send(RX_RTS, flow, gen=1, offset=MTU)
    await bench.run_until(lambda: all(bench.model.flows[f].granted == MTU for f in blockers), 2000,
                          "one grant to each blocker")

    rng = random.Random(11)
    demands = {}
    for flow in waiting:
        demands[flow] = rng.choice([100, 700, 900, 3000, 5000, 20000, 70000, 150])
        bench.sender_delay[flow] = 40
        bench.send(RX_RTS, flow, gen=2, offset=demands[flow])
    await bench.run(100)
    assert all(not bench.grants_of(flow) for flow in waiting), "a waiting sender got a grant early"

    # Free one slot: the waiting senders pass through it one by one.
    bench.send(RX_PROG, blockers[0], gen=1, offset=MTU)
    await bench.run_until(lambda: all(bench.model.flows[f].granted == demands[f] for f in waiting),
                          60000, "every waiting sender granted")
    first = {flow: bench.grants_of(flow)[0][0] for flow in waiting}
    order = sorted(waiting, key=lambda flow: first[flow])
    expected = sorted(waiting, key=lambda flow: (bucket_of(demands[flow]), waiting.index(flow)))
    dut._log.info(f"promotion order {order}, expected {expected}")
    assert order == expected, f"promotion order {order}, expected {expected}"
    assert bench.model.peak_unreceived[cls] <= SLOTS_PER_CLASS


@cocotb.test()
async def test_demotion(dut):
    """A shorter ninth sender demotes the worst; never more than 8 hold unreceived grants."""
    bench = Bench(dut)
    # Each sender may take an eighth of the link, so all eight active share
    # it instead of the smallest taking everything.
    await bench.start(interval=8 * GRANT_INTERVAL)
    cls = 3
    rtt = 300
    big = list(range(60, 68))
    newcomer = 90
    await setup_flows(bench, big + [newcomer], cls=cls, gen=0)
    for flow in big:
        bench.sender_delay[flow] = rtt
        bench.send(RX_RTS, flow, gen=3, offset=48 * 1024)
    await bench.run_until(lambda: all(len(bench.grants_of(f)) >= 2 for f in big), 5000,
                          "the eight active")
    promoted = sorted(big, key=lambda flow: bench.grants_of(flow)[0][0])
    expected_demoted = promoted[-1]  # equal buckets: highest slot index

    bench.sender_delay[newcomer] = rtt
    rts_cycle = bench.cycle
    bench.send(RX_RTS, newcomer, gen=4, offset=2048)
    await bench.run_until(lambda: bench.grants_of(newcomer), 5000, "the newcomer's first grant")
    start = bench.grants_of(newcomer)[0][0]

    # The demoted sender had no grant after the RTS settled, and all its
    # granted bytes were received before the newcomer's first grant.
    quiet = [flow for flow in big
             if not [g for g in bench.grants_of(flow) if rts_cycle + 30 < g[0] <= start]]
    dut._log.info(f"demoted {quiet}, expected {expected_demoted}")
    assert quiet == [expected_demoted], f"demoted {quiet}, expected [{expected_demoted}]"
    assert bench.model.peak_unreceived[cls] <= SLOTS_PER_CLASS

    await bench.run_until(lambda: all(bench.model.flows[f].granted == 48 * 1024 for f in big) and
                          bench.model.flows[newcomer].granted == 2048, 80000, "every demand granted")
    resumed = [g for g in bench.grants_of(expected_demoted) if g[0] > start]
    assert resumed, "the demoted sender never resumed"
    assert bench.stat_drops == 0


@cocotb.test()
async def test_timeout_writeoff(dut):
    """Unreceived grants are written off after GRANT_TIMEOUT, then a repeated RTS regrants."""
    bench = Bench(dut)
    timeout = 600
    await bench.start(grant_limit=2 * MTU, grant_timeout=timeout)
    cls = 4
    flow = 33
    await setup_flows(bench, [flow], cls=cls, gen=0)
    bench.withhold.add(flow)
    bench.sender_delay[flow] = 50
    bench.send(RX_RTS, flow, gen=9, offset=4 * MTU)
    await bench.run_until(lambda: len(bench.grants_of(flow)) == 2, 500, "two grants")
    last_grant = bench.grants_of(flow)[-1][0]
    await bench.run_until(lambda: bench.stat_writeoffs, timeout + 400, "the write-off")
    cycle, written = bench.stat_writeoffs[0]
    expected = bench.model.writeoff(flow)
    assert written == expected, f"wrote off {written} bytes, expected {expected}"
    assert cycle - last_grant >= timeout, f"write-off {cycle - last_grant} cycles after the grant"
    assert cycle - last_grant <= timeout + 2 * SLOTS_PER_CLASS * CLASSES + 16

    # No grant until the sender repeats its RTS
    await bench.run(1500)
    assert len(bench.grants_of(flow)) == 2, "grant after write-off without a new RTS"
    bench.withhold.discard(flow)
    bench.send(RX_RTS, flow, gen=9, offset=4 * MTU)
    await bench.run_until(lambda: bench.model.flows[flow].granted == 4 * MTU, 3000, "regrant")
    regrants = bench.grants_of(flow)[2:]
    assert regrants[0][2] == MTU, f"first grant after write-off ends at {regrants[0][2]}"
    await bench.run(400)
    assert len(bench.stat_writeoffs) == 1


@cocotb.test()
async def test_timeout_refresh(dut):
    """RX_PROG advances refresh the slot's timer, and the write-off follows the last one."""
    bench = Bench(dut)
    timeout = 600
    await bench.start(grant_limit=2 * MTU, grant_timeout=timeout)
    flow = 45
    await setup_flows(bench, [flow], cls=6, gen=0)
    bench.withhold.add(flow)
    bench.send(RX_RTS, flow, gen=3, offset=4 * MTU)
    await bench.run_until(lambda: len(bench.grants_of(flow)) == 2, 500, "two grants")

    # Advances of 100 bytes, each within the timeout of the one before
    received = 0
    for _ in range(5):
        await bench.run(timeout - 100)
        received += 100
        bench.send(RX_PROG, flow, gen=3, offset=received)
        await bench.run_until(lambda: bench.model.flows[flow].received == received, 50,
                              "the RX_PROG transfer")
        assert not bench.stat_writeoffs, "write-off while RX_PROG advanced within the timeout"
    last_prog = bench.cycle
    last_grant = bench.grants_of(flow)[-1][0]

    await bench.run_until(lambda: bench.stat_writeoffs, timeout + 200, "the write-off")
    cycle, written = bench.stat_writeoffs[0]
    expected = bench.model.writeoff(flow)
    assert written == expected, f"wrote off {written} bytes, expected {expected}"
    delay = cycle - max(last_prog, last_grant)
    bench.log.info("FIGURE grant_timeout_writeoff_after_last_activity %d timeout %d", delay, timeout)
    # The scheduler takes a timeout within 69 cycles of its expiry, and the
    # RX_PROG reaches the slot and the write-off the statistics a few cycles
    # after their own events.
    assert timeout <= delay <= timeout + 69 + 16, f"write-off {delay} cycles after the last activity"


@cocotb.test()
async def test_teardown_in_flight(dut):
    """RX_TEARDOWN drops the grants still inside the engine; commands report errors."""
    bench = Bench(dut)
    await bench.start()
    cls = 5
    flow = 77
    queued = 76
    await setup_flows(bench, [queued, flow], cls=cls, gen=0)

    # Command errors and a drop for an unknown flow
    bench.send(RX_SETUP, flow, cls=cls)
    bench.send(RX_TEARDOWN, 78)
    bench.send(RX_RTS, 79, gen=1, offset=100)
    await bench.run_until(lambda: not bench.cmd_results and not bench.events, 200, "commands")
    await bench.run(10)
    assert bench.stat_drops == 1

    bench.tready = 0
    bench.send(RX_RTS, flow, gen=5, offset=64 * MTU)
    await bench.run(300)
    assert flag(dut.m_axis_grant_tvalid) == 1
    offered = GRANT.resolve(dut.m_axis_grant_tdata.value, "m_axis_grant_tdata")
    assert offered["flow"] == flow
    # A sender has one grant inside at most, so another sender's grant waits behind the beat.
    bench.send(RX_RTS, queued, gen=5, offset=MTU)
    await bench.run(100)
    bench.send(RX_TEARDOWN, queued)
    bench.send(RX_TEARDOWN, flow)
    await bench.run_until(lambda: not bench.cmd_results and not bench.events, 200, "teardown")
    await bench.run(20)
    drops_before = bench.stat_drops
    assert drops_before >= 2, "no grant dropped at teardown"

    # The offered beat cannot be taken back; nothing else of the flow leaves.
    bench.model.flows[flow].valid = True
    bench.tready = 1
    await bench.run(300)
    after = bench.grants_of(flow)
    assert len(after) == 1 and after[0][2] == offered["grant_end"], f"grants after teardown {after}"
    assert not bench.grants_of(queued), "queued grant left after its teardown"
    bench.model.flows[flow].valid = False
    assert bench.stat_drops == drops_before

    # A new setup starts from zero with a new generation learned from the RTS
    await setup_flows(bench, [flow], cls=cls, gen=0)
    bench.sender_delay[flow] = 30
    bench.send(RX_RTS, flow, gen=6, offset=3 * MTU)
    await bench.run_until(lambda: bench.model.flows[flow].granted == 3 * MTU, 2000, "new setup grants")
    assert bench.grants_of(flow)[1][2] == MTU


@cocotb.test()
async def test_setup_in_other_class_while_listed(dut):
    """A waiting sender torn down and set up in another class is listed and granted there."""
    bench = Bench(dut)
    await bench.start(interval=8 * GRANT_INTERVAL)
    old_cls = 2
    new_cls = 6
    big = list(range(100, 100 + SLOTS_PER_CLASS))
    mover = 120
    await setup_flows(bench, big + [mover], cls=old_cls, gen=0)
    for flow in big:
        bench.sender_delay[flow] = 300
        bench.send(RX_RTS, flow, gen=3, offset=16 * 1024)
    await bench.run_until(lambda: all(bench.grants_of(f) for f in big), 5000, "the eight active")

    # A longer sender waits in its bucket behind the eight active ones
    bench.send(RX_RTS, mover, gen=4, offset=256 * 1024)
    await bench.run(200)
    assert not bench.grants_of(mover), "the longer sender was granted while eight were active"

    # Torn down and set up in another class while its node stays listed in the old one
    bench.send(RX_TEARDOWN, mover)
    await bench.run_until(lambda: not bench.cmd_results and not bench.events, 200, "teardown")
    await setup_flows(bench, [mover], cls=new_cls, gen=0)
    bench.sender_delay[mover] = 300
    bench.send(RX_RTS, mover, gen=5, offset=8 * 1024)
    await bench.run_until(lambda: bench.model.flows[mover].granted == 8 * 1024, 60000,
                          "the moved sender's demand granted")
    await bench.run_until(lambda: all(bench.model.flows[f].granted == 16 * 1024 for f in big),
                          60000, "the old class's demand granted")
    assert bench.model.peak_unreceived[old_cls] <= SLOTS_PER_CLASS
    assert bench.model.peak_unreceived[new_cls] <= SLOTS_PER_CLASS


def bucket_excess(grants, rate, burst):
    """Worst excess over the bucket rule: grants i to j at the port total at most
    max(DOWNLINK_BURST, len of grant j) + DOWNLINK_RATE x (cycle j - cycle i)."""
    worst = None
    lowest = None  # min over i of bytes before grant i less the gain up to its cycle
    total = 0
    for cycle, _, _, length in grants:
        before = total * (1 << 24) - rate * cycle
        lowest = before if lowest is None else min(lowest, before)
        total += length
        after = total * (1 << 24) - rate * cycle
        excess = after - lowest - max(burst, length) * (1 << 24)
        worst = excess if worst is None else max(worst, excess)
    return worst / (1 << 24)


@cocotb.test()
async def test_bucket_below_mtu(dut):
    """DOWNLINK_BURST below MTU: every sender of two classes is granted within the bucket rule."""
    bench = Bench(dut)
    burst = MTU // 2
    await bench.start(burst=burst)
    first = list(range(200, 203))
    later = list(range(210, 213))
    demand = 8 * MTU
    await setup_flows(bench, first, cls=0, gen=0)
    await setup_flows(bench, later, cls=1, gen=0)
    for flow in first + later:
        bench.sender_delay[flow] = 100
    for flow in first:
        bench.send(RX_RTS, flow, gen=2, offset=demand)
    await bench.run(500)
    for flow in later:
        bench.send(RX_RTS, flow, gen=3, offset=demand)

    total = demand * len(first + later)
    link = DOWNLINK_RATE / (1 << 24)
    limit = int(2 * total / link) + 2000
    start = bench.cycle
    await bench.run_until(lambda: all(bench.model.flows[f].granted == demand
                                      for f in first + later), limit, "every demand granted")
    finish = bench.cycle
    starved = [flow for flow in first + later if not bench.grants_of(flow)]
    assert not starved, f"senders {starved} never granted"

    grants = bench.model.grants
    excess = bucket_excess(grants, DOWNLINK_RATE, burst)
    times = [cycle for cycle, *_ in grants]
    rate = sum(length for *_, length in grants[1:]) / (times[-1] - times[0])
    dut._log.info(f"bucket {burst} below MTU {MTU}: {len(grants)} grants in {finish - start} "
                  f"cycles, {rate:.2f} bytes per cycle against {link:.2f}, worst excess over "
                  f"the bucket rule {excess:.1f} bytes")
    assert excess <= 0, f"grants exceed max(DOWNLINK_BURST, len) + rate x span by {excess:.1f}"
    assert rate <= link, f"grant rate {rate:.2f} above the link"
    # A full bucket loses the gain of up to 4 cycles per grant while it waits for a choice.
    floor = link * MTU / (MTU + 4 * link)
    assert rate >= floor, f"grant rate {rate:.2f} below {floor:.2f}"
