import copy

import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bench, calibrate_time, rate_raw
from tb.counters import HYSTERESIS
from tb.datapath import Datapath, Host
from tb.desc import CmdOp, DecKind, FbType, Mode, Policy, pack_req
from tb.env import Env, figure
from tb.loopback import LoopbackRxModel
from tb.path_bench import DepthEcho, PathFlows
from tb.path_model import NUM_PATHS, PathChecker
from tb.ports import ReadyWatch
from tb.readback import quiesce
from tb.reg_timing import History, WriteTimes
from tb.regs import Regs
from tb.rx_model import (FRAC, REG_DOWNLINK_BURST, REG_DOWNLINK_RATE, REG_GRANT_INTERVAL,
                         RxDatapath, rts_word)

RCC_BUILD = "layout"

MTU = 4096
SCRATCH_FLOW = 0x03FF
SCRATCH_CLASS = 7
READY_BOUND = 32

# WRITE TIMING
# B is the first cycle with BVALID high for a write. A pass with pass time t
# uses the new MTU from t = B + 4, the new MODE and MAX_LAG from t = B - 1 and
# the new HYSTERESIS from t = B - 8. A DRR refill in cycle c uses the new
# QUANTUM from c = B + 1. The feedback pipeline's rate rule takes the class
# word of cycle i + 2, where i is the issue cycle of the event, 2 to 6 cycles
# after its transfer T, so an event uses the new value when T >= B - 4 and
# the old one when T < B - 8. TARGET_DELAY is read in cycle i + 1. A POST or
# MODIFY opens its window with snd_una + BDP of the read data, of cycle i + 1,
# so on an idle flow with ingress quiet (i = T + 2) it takes the new BDP when
# T >= B - 3 and the old one when T < B - 7.
MTU_FROM_B = 4
HYSTERESIS_FROM_B = -8
MODE_FROM_B = -1
QUANTUM_FROM_B = 1
RATE_RULE_NEW_FROM_B = -4
RATE_RULE_OLD_BEFORE_B = -8
# TARGET_DELAY is read a stage earlier, in cycle i + 1
RATE_RULE_TIMES = {None: (RATE_RULE_NEW_FROM_B, RATE_RULE_OLD_BEFORE_B), "target_delay": (-3, -7)}
POST_WINDOW_NEW_FROM_B = -3
POST_WINDOW_OLD_BEFORE_B = -7

def keep_posting(env, host, flows, running, size=(1, 6 * MTU), gap=(150, 700)):
    rng = env.rng

    def post(flow):
        if not running[0]:
            return
        if env.model.flow(flow).valid:
            host.post(flow, rng.randint(*size))
        env.after(rng.randint(*gap), lambda: post(flow))

    for flow in flows:
        env.after(rng.randint(1, 300), lambda flow=flow: post(flow))


async def pull_flows(env, count, classes=4, first=40, step=37, rate=150):
    flows = [first + step * index for index in range(count)]
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=index % classes, dest=index,
                             path=index % 16, policy=Policy.FIXED, rate=rate_raw(rate))
    return flows


async def finish_flows(env, flows, watch=None, limit=80000):
    await quiesce(env, limit=limit)
    env.scoreboard.check_quiet()
    for flow in flows:
        await env.regs.check_flow(flow)
    await env.regs.check_counters()
    if watch is not None:
        for port in ("s_axis_fb", "s_axis_req"):
            figure(f"{port}_tready_low_max", watch.worst(port), f"<={READY_BOUND}")


@cocotb.test()
async def test_mtu_under_load(dut):
    """MTU written while pull flows send with m_axis_tx stalled on 10% of cycles: each data
    decision has the length of the MTU in force at its pass, by the rule of the write."""
    env, datapath, receiver, host = await bench(dut, seed=1201, budget=200000, tx_stall=0.1,
                                                grant_stall=0.05, ack_delay=(60, 200),
                                                duplicate=0.02)
    model = env.model
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=SCRATCH_CLASS)
    writes = WriteTimes(env)
    model.mtu_history = History(model.mtu)
    flows = await pull_flows(env, 24)
    watch = ReadyWatch(env, {"s_axis_fb": READY_BOUND, "s_axis_req": READY_BOUND})
    running = [True]
    keep_posting(env, host, flows, running)

    lengths = {}
    env.scoreboard.listeners.append(lambda dec, ts, state: lengths.__setitem__(
        dec.len, lengths.get(dec.len, 0) + 1) if dec.kind == DecKind.DATA else None)
    for value in (1500, 9216, 512, 4096, 64, 2048, 9000, 4096):
        await ClockCycles(dut.clk, env.rng.randint(1200, 2500))
        resp, b_time = await writes.write(Regs.MTU, value)
        if b_time is not None:
            model.mtu_history.write(b_time + MTU_FROM_B, value)
        model.mtu = value
    await ClockCycles(dut.clk, 2000)
    running[0] = False
    await finish_flows(env, flows, watch)
    figure("mtu_under_load_decisions", env.scoreboard.data_decisions)
    figure("mtu_under_load_full_lengths",
           sum(count for length, count in lengths.items()
               if length in (1500, 9216, 512, 4096, 64, 2048, 9000)))
    env.finish()


@cocotb.test()
async def test_mtu_under_grants(dut):
    """MTU lowered and raised while a hundred senders of two classes are granted, with
    m_axis_grant stalled on 5% of cycles: each grant is min(MTU, remaining) with the MTU
    before or after the write, never an assertion."""
    env = Env(dut, seed=1202, tx_stall=0.0, grant_stall=0.05, cycle_budget=200000)
    await env.start()
    writes = WriteTimes(env)
    rx = LoopbackRxModel(env)
    # The bucket must hold a grant of the largest MTU
    await rx.configure(downlink_burst=1 << 20)
    senders = list(range(300, 400))
    for index, flow in enumerate(senders):
        want = rx.expect_setup(flow, index % 2)
        result = await env.regs.command(CmdOp.RX_SETUP, flow, cls=index % 2, check=False)
        if result.error != want:
            env.scoreboard.error(f"RX_SETUP of flow {flow}: error {result.error}")
    delivery = RxDatapath(env, rx, delay=(40, 120))
    delivery.enabled = set(senders)
    for flow in senders:
        env.send_fb(rts_word(flow, 5, env.rng.randint(1, 6) * 9216 + env.rng.randint(0, 999)))

    # Many lowering writes, so that some land while a grant sits between pick and exit
    await rx.configure(downlink_rate=0xFFFFFFFF, grant_interval=0x00012735 // 8)
    for step in range(48):
        await ClockCycles(dut.clk, env.rng.randint(60, 240))
        value = (2048, 256, 4096, 700, 9216, 1500)[step % 6]
        await write_rx(env, writes, rx, rx.mtu_changes, Regs.MTU, value, rx.mtu)
        rx.mtu = value
        env.model.mtu = value
    ok = await wait_drained(env, rx, senders, 120000)
    if not ok:
        env.scoreboard.error("receive demand not granted and received")
    rx.check_drained(senders)
    figure("mtu_under_grants_grants", rx.grants_seen)
    figure("mtu_under_grants_late_base", rx.late_base)
    env.finish()


async def wait_drained(env, rx, flows, limit):
    start = env.cycle
    while env.cycle - start < limit:
        await ClockCycles(env.dut.clk, 200)
        if all(rx.entry(flow).received_end == rx.entry(flow).demand_end for flow in flows):
            return True
    return False


@cocotb.test()
async def test_quantum_under_load(dut):
    """QUANTUM of three busy classes written while they compete: between two data decisions
    of a class each other class sends at most its QUANTUM, before or after a write, plus
    MTU x (TxPipeDepth + 1)."""
    env, datapath, receiver, host = await bench(dut, seed=1203, budget=200000, tx_stall=0.05,
                                                grant_stall=0.05, ack_delay=(60, 200),
                                                rx_window=256 * 1024)
    model = env.model
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=SCRATCH_CLASS)
    writes = WriteTimes(env)
    classes = (0, 1, 2)
    for cls in classes:
        await env.regs.set_class(cls, bdp=256 * 1024)
        model.quantum_history[cls] = History(model.classes[cls].quantum)
    # Sixteen fast flows per class keep every class due throughout
    flows = await pull_flows(env, 48, classes=3, step=19, rate=200)
    watch = ReadyWatch(env, {"s_axis_fb": READY_BOUND, "s_axis_req": READY_BOUND})
    for flow in flows:
        host.post(flow, 96 * 1024)
    await ClockCycles(dut.clk, 400)
    env.scoreboard.enable_drr(list(classes))

    rng = env.rng
    for _ in range(12):
        await ClockCycles(dut.clk, rng.randint(600, 1500))
        cls = rng.choice(classes)
        value = rng.choice((4096, 6000, 16384, 40000, 65535))
        resp, b_time = await writes.write(Regs.cls_reg(cls, Regs.CLS_QUANTUM), value)
        if b_time is not None:
            model.quantum_history[cls].write(b_time + QUANTUM_FROM_B, value)
        model.classes[cls].quantum = value
    await ClockCycles(dut.clk, 1000)
    env.scoreboard.drr_enabled = False
    figure("quantum_under_load_worst_bytes",
           {cls: max(worst.values()) for cls, worst in env.scoreboard.drr_worst.items()})
    await finish_flows(env, flows, watch)
    env.finish()


@cocotb.test()
async def test_hysteresis_under_load(dut):
    """HYSTERESIS written while spray and flowlet flows choose paths on depths that differ by
    about the written values: every choice follows the value in force at its pass."""
    env = Env(dut, seed=1204, tx_stall=0.05, grant_stall=0.0, cycle_budget=200000)
    await env.start()
    checker = PathChecker(env)
    checker.hysteresis_history = History(checker.hysteresis)
    paths = PathFlows(env, checker)
    writes = WriteTimes(env)
    rng = env.rng
    dest = 12

    def depth(dest, path):
        return 40 + 6 * path + rng.randint(0, 3)

    echo = DepthEcho(env, depth)
    echo.held.add(SCRATCH_FLOW)
    datapath = Datapath(env, ack=False)
    await calibrate_time(env, datapath, Host(env), SCRATCH_FLOW, cls=SCRATCH_CLASS)
    flows = []
    for index in range(24):
        flow = 100 + 11 * index
        policy = Policy.SPRAY if index % 3 else Policy.FLOWLET
        await paths.setup(flow, policy, 0, dest, index % NUM_PATHS,
                          rate=rng.choice((32, 64, 128)) << 24)
        flows.append(flow)
    await env.regs.wr(Regs.FLOWLET_GAP, 200)
    checker.set_flowlet_gap(200)
    watch = ReadyWatch(env, {"s_axis_fb": READY_BOUND, "s_axis_req": READY_BOUND})
    for flow in flows:
        paths.post(flow, rng.randint(30, 60) * MTU)

    for value in (0, 160, 48, 2000, 96, 0, 16):
        await ClockCycles(dut.clk, rng.randint(800, 1600))
        resp, b_time = await writes.write(HYSTERESIS, value)
        if b_time is not None:
            checker.hysteresis_history.write(b_time + HYSTERESIS_FROM_B, value)
        checker.set_hysteresis(value)
    await paths.drain(flows, limit=80000)
    await paths.check_read(rng.sample(flows, 8))
    figure("hysteresis_decisions_checked", len(checker.decisions), f"choices {checker.chosen}")
    figure("hysteresis_path_mismatches", checker.mismatches, "expected 0")
    figure("hysteresis_decisions_without_lfsr", checker.loose, "expected 0")
    if checker.loose:
        env.scoreboard.error(f"{checker.loose} choices checked without a known LFSR")
    for port in ("s_axis_fb", "s_axis_req"):
        figure(f"{port}_tready_low_max", watch.worst(port), f"<={READY_BOUND}")
    env.finish()


ARITH_FIELDS = ("rate", "window", "last_dec", "last_dec_lo", "last_dec_hi", "decreases",
                "increases", "interval_raw", "intervals", "settle_time")


class RateRuleTimes:
    """Class registers of the rate rule, each event taking the values of its transfer time.

    An event transferred at T uses a write's new value from T = B + new_from on and
    the old one before T = B + old_before. The events of a written class that are
    transferred while the write is on its way are applied with both values, and
    once B is known the one that the rule gives is kept. Where the rule allows
    either and the results differ, the flow's rate and window are left undecided,
    which the model then no longer compares.
    """

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.history = {}  # (cls, field) -> History with boundary B + new_from
        self.writes = []  # (cls, field, first time of either, first time of new)
        self.pending = None  # (cls, field, value) of the write on its way
        self.held = []  # (flow, transfer time, state, new-value copy) while it is
        self.undecided = 0
        self.either = 0
        self.taken_new = 0
        self.near = []  # (flow, field, transfer less the first time of the new value)
        self.apply_fb = self.model.apply_fb
        self.model.apply_fb = self.apply

    def start(self, cls, field, value):
        self.pending = (cls, field, value)
        self.held = []

    def note(self, cls, field, b_time, value):
        new_from, old_before = RATE_RULE_TIMES.get(field, RATE_RULE_TIMES[None])
        key = (cls, field)
        if key not in self.history:
            self.history[key] = History(getattr(self.model.classes[cls], field))
        self.history[key].write(b_time + new_from, value)
        self.writes.append((cls, field, b_time + old_before, b_time + new_from))
        self.pending = None
        for flow, now, state, trial in self.held:
            self.near.append((flow, field, now - b_time - new_from))
            differ = any(getattr(state, name) != getattr(trial, name)
                         for name in ("rate", "window"))
            if now < b_time + old_before or not differ:
                continue
            if now < b_time + new_from or self.model.flows.get(flow) is not state or \
                    state.last_arith_event != now:
                self.either += 1
                if state.arith_known:
                    state.arith_known = False
                    self.undecided += 1
                continue
            self.taken_new += 1
            for name in ARITH_FIELDS:
                setattr(state, name, copy.deepcopy(getattr(trial, name)))
            state.arith_known = state.arith_known and trial.arith_known
        self.held = []

    def _config(self, cls, now):
        config = self.model.classes[cls]
        for (klass, field), history in self.history.items():
            if klass == cls:
                setattr(config, field, next(iter(history.values(now))))

    def _either(self, cls, now):
        for klass, field, either_from, new_from in self.writes:
            if klass == cls and either_from <= now < new_from:
                return field, new_from
        return None

    def _apply_both(self, desc, now, state, field, old, new):
        """Apply the event with the old value, and with the new one to a copy."""
        config = self.model.classes[state.cls]
        before = copy.deepcopy(state)
        setattr(config, field, old)
        reason = self.apply_fb(desc, now)
        state.last_arith_event = now
        trial = copy.deepcopy(before)
        self.model.flows[desc.flow] = trial
        setattr(config, field, new)
        # The copy must leave no trace in the counters or the timer model
        counters = copy.deepcopy(self.model.counters)
        timer_enabled = self.model.timer.enabled
        self.model.timer.enabled = False
        self.apply_fb(desc, now)
        self.model.timer.enabled = timer_enabled
        self.model.counters = counters
        self.model.flows[desc.flow] = state
        setattr(config, field, old)
        return reason, trial

    def apply(self, desc, now):
        state = self.model.flows.get(desc.flow)
        if state is None or desc.kind not in (FbType.ACK, FbType.NACK, FbType.CNP):
            return self.apply_fb(desc, now)
        cls = state.cls
        self._config(cls, now)
        if self.pending is not None and self.pending[0] == cls:
            _, field, value = self.pending
            reason, trial = self._apply_both(desc, now, state, field,
                                             getattr(self.model.classes[cls], field), value)
            self.held.append((desc.flow, now, state, trial))
            return reason
        window = self._either(cls, now)
        if window is None:
            reason = self.apply_fb(desc, now)
            state.last_arith_event = now
            return reason
        field, new_from = window
        history = self.history[(cls, field)]
        old = next(iter(history.values(new_from - 1)))
        new = next(iter(history.values(new_from)))
        reason, trial = self._apply_both(desc, now, state, field, old, new)
        self.near.append((desc.flow, field, now - new_from))
        if (state.rate, state.window) != (trial.rate, trial.window):
            self.either += 1
            if state.arith_known:
                state.arith_known = False
                self.undecided += 1
        return reason


@cocotb.test()
async def test_sender_class_under_load(dut):
    """Rate-rule class registers written while sender and hybrid flows take ACKs, marks and
    NACKs: rate and window of each flow follow the values that the rule gives its events."""
    env, datapath, receiver, host = await bench(dut, seed=1205, budget=240000, tx_stall=0.05,
                                                grant_stall=0.05, ack_delay=(60, 300),
                                                loss=0.01, cnp=0.02, ecn=0.05)
    model = env.model
    config = dict(bdp=16 * MTU, target_delay=900, md_shift=3, ai_rate=rate_raw(0.5),
                  ai_window=512, rate_max=rate_raw(150), rate_min=rate_raw(8),
                  window_max=24 * MTU)
    # Short packets, so that ACKs arrive often enough to meet the writes
    await env.regs.set_mtu(512)
    await env.regs.set_class(2, mode=Mode.SENDER, **config)
    await env.regs.set_class(3, mode=Mode.HYBRID, **config)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=SCRATCH_CLASS)
    model.exact_event_time = True
    writes = WriteTimes(env)
    times = RateRuleTimes(env)
    flows = [60 + 29 * index for index in range(16)]
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.CLASS, cls=2 + index % 2, dest=index,
                             path=index % 16, policy=Policy.FIXED, rate=rate_raw(40))
    watch = ReadyWatch(env, {"s_axis_fb": READY_BOUND, "s_axis_req": READY_BOUND})
    running = [True]
    keep_posting(env, host, flows, running, size=(MTU, 4 * MTU), gap=(200, 800))

    rng = env.rng
    choices = dict(target_delay=(300, 900, 4000), md_shift=(1, 2, 3, 5),
                   ai_rate=(rate_raw(0.1), rate_raw(0.5), rate_raw(2)),
                   ai_window=(0, 128, 512, 4096), window_max=(8 * MTU, 24 * MTU, 64 * MTU))
    for _ in range(24):
        await ClockCycles(dut.clk, rng.randint(300, 900))
        cls = rng.choice((2, 3))
        field = rng.choice(list(choices) + ["rate_min", "rate_max"])
        current = model.classes[cls]
        if field == "rate_min":
            value = rng.choice((rate_raw(4), rate_raw(8), rate_raw(20)))
            value = min(value, current.rate_max)
        elif field == "rate_max":
            value = rng.choice((rate_raw(60), rate_raw(150), rate_raw(200)))
            value = max(value, current.rate_min)
        else:
            value = rng.choice(choices[field])
        address = Regs.cls_reg(cls, Regs.CLS_SENDER[field])
        # Events from 8 cycles before B may already take the new value
        times.start(cls, field, value)
        await ClockCycles(dut.clk, 12)
        resp, b_time = await writes.write(address, value)
        if b_time is not None:
            times.note(cls, field, b_time, value)
        setattr(current, field, value)
    running[0] = False
    await finish_flows(env, flows, watch)
    figure("sender_class_decisions", env.scoreboard.data_decisions)
    figure("sender_class_events_in_either_window", times.either)
    figure("sender_class_events_taken_with_new_value", times.taken_new)
    figure("sender_class_events_near_writes", times.near)
    figure("sender_class_flows_left_undecided", times.undecided)
    env.finish()


@cocotb.test()
async def test_bdp_write_against_posts(dut):
    """BDP written as POSTs open the unscheduled window of idle pull flows, with the POST
    swept across the write: grant_end and unsched_end both take the old BDP or both the
    new one, the new one from a transfer 3 cycles before B on."""
    env = Env(dut, seed=1206, tx_stall=0.0, grant_stall=0.0, cycle_budget=200000)
    await env.start()
    model = env.model
    writes = WriteTimes(env)
    cls = 1
    values = (64 * MTU, 8 * MTU)
    await env.regs.set_class(cls, bdp=values[0])
    flows = [500 + index for index in range(24)]
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=index, path=0,
                             policy=Policy.FIXED, rate=rate_raw(1))
    seen = []
    for index, flow in enumerate(flows):
        offset = index - 14  # transfer relative to the write's address cycle
        old, new = values[index % 2], values[(index + 1) % 2]
        post = pack_req(flow, model.flow(flow).gen, 64)
        transfer = []
        env.req_listeners.append(lambda desc, reason, cycle, flow=flow:
                                 transfer.append(cycle) if desc.flow == flow else None)
        start = env.cycle
        write_task = None
        if offset <= 0:
            env.send_req(post)
            await ClockCycles(dut.clk, -offset)
            write_task = cocotb.start_soon(writes.write(Regs.cls_reg(cls, Regs.CLS_BDP), new))
        else:
            write_task = cocotb.start_soon(writes.write(Regs.cls_reg(cls, Regs.CLS_BDP), new))
            await ClockCycles(dut.clk, offset)
            env.send_req(post)
        resp, b_time = await write_task
        model.classes[cls].bdp = new
        await ClockCycles(dut.clk, 40)
        env.req_listeners.pop()
        result = await env.regs.read_flow(flow)
        if result.fb is None or not transfer or b_time is None:
            env.scoreboard.error(f"flow {flow}: no READ, transfer or write time")
            continue
        relative = model.time.now(transfer[0]) - b_time
        pair = (result.fb.grant_end, result.fb.unsched_end)
        names = {old: "old", new: "new"}
        seen.append((relative, "/".join(names.get(value, hex(value)) for value in pair)))
        if relative >= POST_WINDOW_NEW_FROM_B:
            allowed = {(new, new)}
        elif relative < POST_WINDOW_OLD_BEFORE_B:
            allowed = {(old, old)}
        else:
            allowed = {(old, old), (new, new)}
        if pair not in allowed:
            env.scoreboard.error(f"POST transferred {relative} cycles from B of a BDP write "
                                 f"{old:#x} -> {new:#x}: grant_end {pair[0]:#x}, unsched_end "
                                 f"{pair[1]:#x}, expected one of {sorted(allowed)}")
        # The flow is torn down, so that its decisions do not load the next case
        await env.regs.teardown(flow)
        await ClockCycles(dut.clk, 100)
    figure("bdp_write_sweep", " ".join(f"{rel}:{pair}" for rel, pair in seen),
           "transfer less B: grant_end/unsched_end")
    env.finish()


async def write_rx(env, writes, rx, changes, address, value, current):
    """Write a register that the grant scheduler reads and note its B cycle in the model."""
    count = len(writes.cycles)
    await env.regs.write(address, value)
    if len(writes.cycles) > count:
        rx.note_write(changes, writes.cycles[count], current, value)
    else:
        env.scoreboard.error(f"write to {address:#06x}: no BVALID seen")


@cocotb.test()
async def test_grant_registers_under_load(dut):
    """GRANT_INTERVAL, DOWNLINK_RATE and DOWNLINK_BURST written while many senders of three
    classes are granted with m_axis_grant stalled on 5% of cycles: spacing, token bucket and
    counters against the values before or after each write."""
    env = Env(dut, seed=1207, tx_stall=0.0, grant_stall=0.05, cycle_budget=200000)
    await env.start()
    writes = WriteTimes(env)
    rx = LoopbackRxModel(env)
    senders = list(range(200, 296))
    for index, flow in enumerate(senders):
        want = rx.expect_setup(flow, index % 3)
        result = await env.regs.command(CmdOp.RX_SETUP, flow, cls=index % 3, check=False)
        if result.error != want:
            env.scoreboard.error(f"RX_SETUP of flow {flow}: error {result.error}")
    delivery = RxDatapath(env, rx, delay=(40, 120))
    delivery.enabled = set(senders)
    for flow in senders:
        env.send_fb(rts_word(flow, 9, env.rng.randint(1, 12) * MTU + env.rng.randint(0, 999)))

    # Until the rule is stated, a grant within the pick window after a write may follow
    # either value, and the loosest of them is checked
    rng = env.rng
    plan = [("interval", 0x00012735 // 4), ("rate", 0x40000000), ("burst", 4 * MTU),
            ("interval", 0x00012735 * 3), ("rate", 0xDE000000), ("burst", 64 * MTU),
            ("interval", 0x00012735), ("rate", 0x80000000), ("burst", 8192)]
    for name, value in plan:
        await ClockCycles(dut.clk, rng.randint(800, 1600))
        if name == "interval":
            await write_rx(env, writes, rx, rx.interval_changes, REG_GRANT_INTERVAL, value,
                           rx.grant_interval)
            rx.grant_interval = value
        elif name == "rate":
            await write_rx(env, writes, rx, rx.rate_changes, REG_DOWNLINK_RATE, value,
                           rx.downlink_rate)
            rx.downlink_rate = value
        else:
            await write_rx(env, writes, rx, rx.burst_changes, REG_DOWNLINK_BURST, value,
                           rx.downlink_burst)
            rx.downlink_burst = value
    ok = await wait_drained(env, rx, senders, 150000)
    if not ok:
        env.scoreboard.error("receive demand not granted and received")
    rx.check_drained(senders)
    figure("grant_registers_grants", rx.grants_seen)
    figure("grant_registers_bucket_worst_excess", f"{rx.bucket_worst / FRAC:.1f}")
    env.finish()


@cocotb.test()
async def test_max_lag_under_load(dut):
    """MAX_LAG written while paced flows run late behind a stalled m_axis_tx: each pass
    restarts its eligible time or keeps the chain by the value in force at its pass."""
    env, datapath, receiver, host = await bench(dut, seed=1208, budget=200000, tx_stall=0.3,
                                                grant_stall=0.05, ack_delay=(60, 200))
    model = env.model
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=SCRATCH_CLASS)
    writes = WriteTimes(env)
    classes = (0, 1)
    for cls in classes:
        model.max_lag_history[cls] = History(model.classes[cls].max_lag)
    flows = await pull_flows(env, 24, classes=2, rate=120)
    watch = ReadyWatch(env, {"s_axis_fb": READY_BOUND, "s_axis_req": READY_BOUND})
    running = [True]
    keep_posting(env, host, flows, running, size=(MTU, 4 * MTU), gap=(400, 1200))
    rng = env.rng
    for _ in range(10):
        await ClockCycles(dut.clk, rng.randint(800, 1600))
        cls = rng.choice(classes)
        value = rng.choice((0, 8, 40, 300, 65536))
        resp, b_time = await writes.write(Regs.cls_reg(cls, Regs.CLS_MAX_LAG), value)
        if b_time is not None:
            model.max_lag_history[cls].write(b_time + MODE_FROM_B, value)
        model.classes[cls].max_lag = value
    running[0] = False
    env.set_stall(0.05, 0.05)
    await finish_flows(env, flows, watch)
    figure("max_lag_under_load_decisions", env.scoreboard.data_decisions)
    env.finish()
