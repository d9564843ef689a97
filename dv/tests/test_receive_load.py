from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from tb.bench import bench, calibrate_time, rate_raw
from tb.counters import FAIL_THRESHOLD, PROBE_INTERVAL, PROBES, read_counter
from tb.desc import CmdOp, FbType, Mode, Policy, pack_fb, seq_add, seq_gt
from tb.env import figure
from tb.loopback import LoopbackRxModel
from tb.ports import ReadyWatch
from tb.readback import quiesce
from tb.regs import COMMAND_CYCLES
from tb.rx_model import CNT_GRANTS, CNT_RX_DROPS, CNT_WRITEOFF, rts_word, rx_prog_word
from tb.timeouts import Loss, wait_for

RCC_BUILD = "layout"

MTU = 4096
FB_LATENCY_BOUND = 16
LOAD_CYCLES = 20000
PHASE_CYCLES = 500
SCRATCH_FLOW = 0x03FF
RECEIVE_CLASSES = 8
RECEIVE_PER_CLASS = 16
SENDER_FLOWS = 24

# READY BOUND
# An input port refuses a beat only while a beat taken there would have more
# than three (fb) or two (req) events ahead of it, while a context bank has
# fewer than 7 free FB write-buffer entries, or while the ports space their
# events. The queue issues in every cycle in which it holds an event, so the
# first frees within 6 cycles. With the ports closed, the events already in
# ingress issue within 6 cycles and a bank with four or more writes waiting
# is kept from the pops, so its buffer writes one entry per cycle and falls
# from 16 used entries to 9 within 7 more. Spacing lets an event join every
# third cycle, and a command or check takes one slot in 8. That gives
# 6 + 7 + 2 + 1 = 16 cycles, which we double for s_axis_req.
READY_BOUND = 32
# s_axis_fb also closes while every receive place (17) or every probe place
# (4) is held. With the port closed, no new ACK joins, so the path selector
# is free of samples 11 cycles after the last one issues and takes a waiting
# PROBE_ACK then. The grant scheduler takes receive beats at one per two
# cycles in one bank, 34 cycles for 17 places, after its promotions,
# releases and relists, one per class of each (24 operations at one per
# cycle). With the 16 of the admission rules that is 74 cycles, and we allow
# 128 because the specification gives no cycle count for those operations.
FB_READY_BOUND = 128

# Receive demand raises: share of RTS beats that raise, and their sizes
RAISE_SHARE = 0.02
COUNTER_LAG = 4


def receive_bank(flow):
    """Bank of a receive entry: the XOR of the eight 2-bit fields of the flow ID."""
    bank = 0
    for shift in range(0, 16, 2):
        bank ^= (flow >> shift) & 3
    return bank


class ReceiveLoad:
    """One receive beat per cycle on s_axis_fb, beside the datapath's own feedback beats.

    RX_PROGs for the grants that left m_axis_grant go first, in two steps per
    grant, and RTS beats fill the other cycles. Most RTS beats repeat the
    demand already announced, which keeps the receive side busy with no new
    demand, and a few raise it, so that senders finish, free their slots and
    come back with new demand. In alternate phases every RTS goes to one
    receive bank.
    """

    def __init__(self, env, rx, flows):
        self.env = env
        self.rx = rx
        self.rng = env.rng
        self.flows = list(flows)
        self.by_bank = {bank: [f for f in self.flows if receive_bank(f) == bank]
                        for bank in range(4)}
        self.gen = {flow: 1 + (flow * 7) % 250 for flow in self.flows}
        self.incarnation = {flow: 0 for flow in self.flows}
        self.announced = {flow: 0 for flow in self.flows}
        self.deliveries = deque()  # (due cycle, flow, incarnation, offset)
        self.last_due = {}
        self.closed = set()
        self.queued = {}  # flow -> beats handed to the source and not yet transferred
        self.running = False
        self.bank = None
        self.counts = dict(rts=0, raises=0, rx_prog=0, teardowns=0)
        rx.grant_listeners.append(self.on_grant)
        env.fb_listeners.append(self.on_transfer)

    def on_grant(self, cycle, state, length):
        flow = state.flow
        if flow not in self.incarnation or flow in self.closed:
            return
        end = state.granted_end
        half = (end - length // 2) & 0xFFFFFFFF
        for offset in (half, end):
            due = max(cycle + self.rng.randint(20, 120), self.last_due.get(flow, 0) + 1)
            self.last_due[flow] = due
            self.deliveries.append((due, flow, self.incarnation[flow], offset))

    def on_transfer(self, desc, reason, cycle):
        if desc.kind in (FbType.RTS, FbType.RX_PROG) and self.queued.get(desc.flow):
            self.queued[desc.flow] -= 1

    def _send(self, flow, word):
        self.queued[flow] = self.queued.get(flow, 0) + 1
        self.env.send_fb(word)

    def _delivery(self, cycle):
        # Deliveries are due in order per flow, so the first due one of the queue goes
        for index, (due, flow, incarnation, offset) in enumerate(self.deliveries):
            if due > cycle:
                continue
            del self.deliveries[index]
            if incarnation != self.incarnation[flow] or flow in self.closed:
                return True
            self.counts["rx_prog"] += 1
            self._send(flow, rx_prog_word(flow, self.gen[flow], offset))
            return True
        return False

    def _raise(self):
        draw = self.rng.random()
        if draw < 0.8:
            return self.rng.randint(256, 2 * MTU)
        if draw < 0.98:
            return self.rng.randint(4, 8) * MTU
        return 32 * MTU

    def _rts(self):
        pool = self.by_bank[self.bank] if self.bank is not None else self.flows
        flow = self.rng.choice(pool)
        if flow in self.closed:
            return
        if self.rng.random() < RAISE_SHARE:
            self.announced[flow] = seq_add(self.announced[flow], self._raise())
            self.counts["raises"] += 1
        self.counts["rts"] += 1
        self._send(flow, rts_word(flow, self.gen[flow], self.announced[flow]))

    async def run(self, cycles):
        env = self.env
        edge = RisingEdge(env.dut.clk)
        self.running = True
        start = env.cycle
        while env.cycle - start < cycles:
            await edge
            phase = (env.cycle - start) // PHASE_CYCLES
            self.bank = (phase // 2) % 4 if phase % 2 else None
            if env.fb_source.count() >= 2:
                continue
            if not self._delivery(env.cycle):
                self._rts()
        self.running = False
        self.bank = None

    async def deliver_rest(self, limit):
        """After the load: the RX_PROGs still due, and those of later grants."""
        env = self.env
        start = env.cycle
        while env.cycle - start < limit:
            await RisingEdge(env.dut.clk)
            if env.fb_source.count() < 2:
                self._delivery(env.cycle)
            if not self.deliveries and all(self.rx.entry(f).received_end ==
                                           self.rx.entry(f).demand_end for f in self.flows
                                           if self.rx.entry(f).valid):
                return True
        return False

    async def cycle_entry(self, flow, cls):
        """RX_TEARDOWN and RX_SETUP of one entry, with none of its beats left in flight."""
        env = self.env
        self.closed.add(flow)
        start = env.cycle
        while self.queued.get(flow) and env.cycle - start < 5000:
            await ClockCycles(env.dut.clk, 4)
        if self.queued.get(flow):
            env.scoreboard.error(f"receive beats of flow {flow} still queued after 5000 cycles")
        # A receive command may overtake beats that wait for the grant scheduler
        await ClockCycles(env.dut.clk, 64)
        await receive_command(env, self.rx, CmdOp.RX_TEARDOWN, flow, cls)
        await receive_command(env, self.rx, CmdOp.RX_SETUP, flow, cls)
        self.incarnation[flow] += 1
        self.gen[flow] = (self.gen[flow] % 255) + 1
        self.announced[flow] = 0
        self.last_due.pop(flow, None)
        self.counts["teardowns"] += 1
        self.closed.discard(flow)


async def receive_command(env, rx, op, flow, cls):
    want = rx.expect_setup(flow, cls) if op == CmdOp.RX_SETUP else rx.expect_teardown(flow)
    result = await env.regs.command(op, flow, cls=cls, check=False)
    if result.error != want:
        env.scoreboard.error(f"{op.name} of flow {flow}: error {result.error}, expected {want}")
    return result


async def check_receive_counters(env, rx, teardowns):
    regs = env.regs
    recent = sum(1 for cycle, _ in env.grants if cycle > env.cycle - COUNTER_LAG)
    grants = await regs.read64(CNT_GRANTS)
    if not rx.grants_seen - recent <= grants <= rx.grants_seen:
        env.scoreboard.error(f"grants counter {grants}, {rx.grants_seen} grants left the port")
    written = await regs.read64(CNT_WRITEOFF)
    if written != rx.writeoff_bytes:
        env.scoreboard.error(f"write-off counter {written}, expected {rx.writeoff_bytes}")
    # A teardown cancels the grants of its entry that are still inside the engine
    drops = await regs.read64(CNT_RX_DROPS)
    if not rx.rx_drops <= drops <= rx.rx_drops + 2 * teardowns:
        env.scoreboard.error(f"receive-side drops {drops}, expected {rx.rx_drops} plus up to "
                             f"two cancelled grants per teardown ({teardowns})")
    return grants, written, drops


async def watch_latency(env, worst, period=2000):
    """FB_LAT_MAX read every period cycles while the load runs; it is cleared only at the start."""
    while worst["running"]:
        await ClockCycles(env.dut.clk, period)
        worst["value"] = max(worst["value"], await env.regs.fb_latency())


def judge_latency(env, name, latency):
    figure(name, latency, f"<={FB_LATENCY_BOUND}")
    if latency > FB_LATENCY_BOUND:
        env.scoreboard.error(f"FB_LAT_MAX {latency}, bound {FB_LATENCY_BOUND}")


def judge_ready(env, watch, prefix):
    for port in ("s_axis_fb", "s_axis_req"):
        figure(f"{prefix}_{port}_tready_low_max", watch.worst(port),
               f"<={watch.ports[port]['bound']}")


async def sender_flows(env, count, first_dest=0, cls_count=4):
    flows = []
    flow = 40
    while len(flows) < count:
        flows.append(flow)
        flow += 37
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=index % cls_count,
                             dest=first_dest + index, path=index % 16, policy=Policy.FIXED,
                             rate=rate_raw(100))
    return flows


def keep_posting(env, host, flows, running, size=(MTU, 3 * MTU), gap=(200, 900)):
    rng = env.rng

    def post(flow):
        if not running[0]:
            return
        host.post(flow, rng.randint(*size))
        env.after(rng.randint(*gap), lambda: post(flow))

    for flow in flows:
        env.after(rng.randint(1, 400), lambda flow=flow: post(flow))


@cocotb.test()
async def test_receive_load_latency(dut):
    """RTS and RX_PROG at one per cycle for 20,000 cycles, with slots turning over, receive
    commands, and the datapath's ACKs and GRANTs on s_axis_fb and POSTs on s_axis_req: every
    event within 16 cycles, no port held past its bound, and the model's state at the end."""
    env, datapath, receiver, host = await bench(dut, seed=1101, budget=260000, tx_stall=0.05,
                                                grant_stall=0.05, ack_delay=(60, 200),
                                                duplicate=0.02, cnp=0.01)
    regs = env.regs
    model = env.model
    rx = LoopbackRxModel(env)

    senders = await sender_flows(env, SENDER_FLOWS)
    receive_flows = []
    flow = 600
    while len(receive_flows) < RECEIVE_CLASSES * RECEIVE_PER_CLASS:
        if flow not in senders:
            receive_flows.append(flow)
        flow += 3
    classes = {flow: index % RECEIVE_CLASSES for index, flow in enumerate(receive_flows)}
    for flow in receive_flows:
        await receive_command(env, rx, CmdOp.RX_SETUP, flow, classes[flow])
    load = ReceiveLoad(env, rx, receive_flows)
    watch = ReadyWatch(env, {"s_axis_fb": FB_READY_BOUND, "s_axis_req": READY_BOUND})

    await regs.clear_fb_latency()
    running = [True]
    keep_posting(env, host, senders, running)
    worst = dict(value=0, running=True)
    cocotb.start_soon(watch_latency(env, worst))
    load_task = cocotb.start_soon(load.run(LOAD_CYCLES))
    env.log.info("receive load starts at cycle %d", env.cycle)

    # Receive entries cycled and sender flows read while the load runs
    rng = env.rng
    commands = 0
    while not load_task.done():
        await ClockCycles(dut.clk, rng.randint(600, 1400))
        if load_task.done():
            break
        if rng.random() < 0.5:
            target = rng.choice(receive_flows)
            await load.cycle_entry(target, classes[target])
        else:
            result = await regs.read_flow(rng.choice(senders))
            if result.cycles > COMMAND_CYCLES:
                env.scoreboard.error(f"READ took {result.cycles} cycles under load")
        commands += 1
    running[0] = False
    worst["running"] = False

    if not await load.deliver_rest(40000):
        env.scoreboard.error("receive demand not granted and received after the load")
    await quiesce(env, limit=60000)
    worst["value"] = max(worst["value"], await regs.fb_latency())
    judge_latency(env, "receive_load_fb_latency", worst["value"])
    judge_ready(env, watch, "receive_load")

    rx.check_drained(receive_flows)
    env.scoreboard.check_quiet()
    for flow in senders:
        await regs.check_flow(flow)
    await regs.check_counters()
    grants, written, drops = await check_receive_counters(env, rx, load.counts["teardowns"])
    for name, value in load.counts.items():
        figure(f"receive_load_{name}", value)
    figure("receive_load_grants", grants)
    figure("receive_load_commands", commands)
    figure("receive_load_fb_beats", env.fb_accepted)
    figure("receive_load_decisions", env.scoreboard.decisions)
    env.finish()


class FineAcks:
    """ACKs that advance a flow's snd_una by a small step each, so that accepted ACKs
    can issue back to back for as long as the flows have data in flight."""

    def __init__(self, env, flows, step=256):
        self.env = env
        self.flows = list(flows)
        self.step = step
        self.acked = {}
        self.turn = 0

    def next_word(self):
        model = self.env.model
        for _ in range(len(self.flows)):
            flow = self.flows[self.turn % len(self.flows)]
            self.turn += 1
            state = model.flow(flow)
            base = self.acked.get(flow, state.snd_una)
            if seq_gt(state.snd_una, base):
                base = state.snd_una
            offset = seq_add(base, self.step)
            if seq_gt(offset, state.snd_max):
                continue
            self.acked[flow] = offset
            return pack_fb(FbType.ACK, flow, gen=state.gen, offset=offset,
                           ts_echo=state.last_ts, qdepth=self.env.rng.randint(0, 200),
                           dest=state.dest, path=state.path)
        return None


@cocotb.test()
async def test_probe_ack_burst_latency(dut):
    """Paths taken down by RTO checks are probed, then PROBE_ACKs arrive between runs of
    accepted ACKs, whose path samples hold them: every event within 16 cycles, no port held
    past its bound, probes counted, and the model's state at the end."""
    env, datapath, receiver, host = await bench(dut, seed=1102, budget=260000, tx_stall=0.05,
                                                grant_stall=0.05, ack_delay=(60, 200))
    regs = env.regs
    model = env.model
    model.timer.enabled = True
    await regs.wr(FAIL_THRESHOLD, 1)
    model.timer.fail_threshold = 1
    await regs.wr(PROBE_INTERVAL, 40)
    await regs.set_class(0, rto_min=2000)
    await regs.set_class(0, rto_max=8000)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=7)
    model.exact_event_time = True
    loss = Loss(env, datapath)

    # Eight flows of one destination lose their ACKs until released
    dest = 9
    held = [0x0100 + 5 * index for index in range(8)]
    for path, flow in enumerate(held):
        await regs.setup(flow, mode=Mode.PULL, cls=0, dest=dest, path=path,
                         policy=Policy.FIXED, rate=rate_raw(60))
        loss.lose(flow, "hold")
        host.post(flow, 2 * MTU)
    senders = await sender_flows(env, 16, first_dest=32, cls_count=3)
    watch = ReadyWatch(env, {"s_axis_fb": FB_READY_BOUND, "s_axis_req": READY_BOUND})
    if not await wait_for(env, lambda: env.scoreboard.probes >= 16, 40000):
        env.scoreboard.error(f"{env.scoreboard.probes} probes after the held flows timed out")
    probes_before = env.scoreboard.probes

    # The busy flows fill their windows with their ACKs held back
    for flow in senders:
        datapath.hold(flow)
        host.post(flow, 24 * MTU)
    await ClockCycles(dut.clk, 1500)
    await regs.clear_fb_latency()

    # Runs of 1 to 8 fine ACKs, then runs of 1 to 5 PROBE_ACKs, of a failed path or of
    # any other path
    fine = FineAcks(env, senders)
    edge = RisingEdge(dut.clk)
    rng = env.rng
    counts = dict(probe_acks=0, acks=0)
    start = env.cycle
    acks_left, probes_left = 0, 0
    while env.cycle - start < 4000:
        await edge
        if env.fb_source.count() >= 2:
            continue
        if acks_left == 0 and probes_left == 0:
            acks_left, probes_left = rng.randint(1, 8), rng.randint(1, 5)
        word = None
        if acks_left:
            acks_left -= 1
            word = fine.next_word()
        if word is not None:
            counts["acks"] += 1
        else:
            probes_left = max(0, probes_left - 1)
            if rng.random() < 0.5:
                word = pack_fb(FbType.PROBE_ACK, 0, dest=dest, path=counts["probe_acks"] % 8)
            else:
                word = pack_fb(FbType.PROBE_ACK, 0, dest=rng.randrange(model.build.num_dests),
                               path=rng.randrange(16))
            counts["probe_acks"] += 1
        env.send_fb(word)
    latency = await regs.fb_latency()
    judge_latency(env, "probe_ack_burst_fb_latency", latency)
    for flow in senders:
        datapath.release(flow)

    # The held flows are acknowledged, which ends their timeouts, and their paths are
    # brought up until no probe follows
    for flow in held:
        state = model.flow(flow)
        loss.after.pop(flow, None)
        datapath.held.pop(flow, None)
        env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                            ts_echo=state.last_ts, dest=dest, path=state.path))
    for _ in range(20):
        seen = env.scoreboard.probes
        await ClockCycles(dut.clk, 3000)
        if env.scoreboard.probes == seen:
            break
        for path in range(8):
            env.send_fb(pack_fb(FbType.PROBE_ACK, 0, dest=dest, path=path))
    else:
        env.scoreboard.error("probes went on after every held flow was acknowledged")
    await quiesce(env, limit=60000)
    judge_ready(env, watch, "probe_ack_burst")
    env.scoreboard.check_quiet()
    for flow in held + senders:
        await regs.check_flow(flow)
    await regs.check_counters()
    await model.timer.check_counters(env)
    probes = await read_counter(regs, PROBES)
    if probes != env.scoreboard.probes:
        env.scoreboard.error(f"probe counter {probes}, {env.scoreboard.probes} probe "
                             f"decisions left m_axis_tx")
    for name, value in counts.items():
        figure(f"probe_ack_burst_{name}", value)
    figure("probe_ack_burst_probes", f"{probes_before} before, {env.scoreboard.probes} in all")
    env.finish()
