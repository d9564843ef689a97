import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import adopt_intervals, bench, calibrate_time, rate_raw
from tb.desc import FB_DESC, REQ_DESC, CmdOp, FbType, Mode, Policy, cmd_args_word, pack_fb
from tb.env import figure
from tb.readback import quiesce
from tb.regs import Regs

RCC_BUILD = "layout"

MTU = 4096
SCRATCH_FLOW = 0x03FF
FB_LATENCY_BOUND = 16

SENDER_CLASS = dict(target_delay=900, md_shift=3, ai_rate=rate_raw(0.5), ai_window=512,
                    rate_max=rate_raw(150), rate_min=rate_raw(8), window_max=24 * MTU,
                    rto_min=20000, rto_max=200000)
CLASSES = {
    0: dict(bdp=8 * MTU, quantum=4096),
    1: dict(bdp=32 * MTU, quantum=8192),
    2: dict(mode=Mode.SENDER, bdp=12 * MTU, quantum=8192, **SENDER_CLASS),
    3: dict(mode=Mode.HYBRID, bdp=16 * MTU, quantum=6000, **SENDER_CLASS),
}


def receive_bank(flow):
    """Bank of a receive entry: the XOR of the eight 2-bit fields of the flow ID."""
    bank = 0
    for shift in range(0, 16, 2):
        bank ^= (flow >> shift) & 3
    return bank


def tx_snapshot(state):
    """TX fields as the decisions seen so far leave them."""
    return dict(written=state.tx_written, gen=state.gen, snd_nxt=state.snd_nxt,
                snd_max=state.snd_max, demand_sent=state.demand_sent, last_len=state.last_len,
                path=state.tx_path, last_send=state.tx_last_send,
                rewind_cnt=set(state.tx_rewind_cnt), idle_since=set(state.tx_idle_since),
                elig_lo=state.elig_lo, elig_hi=state.elig_hi, init_ts=state.tx_init_ts,
                valid=state.valid, cls=state.cls, dest=state.dest, mode=state.mode,
                policy=state.policy, fb_path=state.path)


class ReadWindow:
    """Decisions of one flow and the cycles with m_axis_tx_tvalid low around a READ."""

    def __init__(self, env):
        self.env = env
        self.flow = None
        self.decisions = []
        self.quiet = []
        env.scoreboard.listeners.append(self.on_decision)
        env.cycle_hooks.append(self.on_cycle)

    def open(self, flow):
        self.flow = flow
        self.decisions = []
        self.quiet = []

    def close(self):
        self.flow = None

    def on_decision(self, dec, ts, state):
        if self.flow is not None and dec.flow == self.flow:
            self.decisions.append(self.env.cycle)

    def on_cycle(self, cycle):
        if self.flow is not None and str(self.env.dut.m_axis_tx_tvalid.value) == "0":
            self.quiet.append(cycle)


def compare_tx(env, flow, result, before):
    """TX of a READ that met no decision of its flow, against the decisions before it."""
    model = env.model
    mask = (1 << model.build.stamp_w) - 1
    fb, tx = result.fb, result.tx
    errors = []

    def compare(name, seen, want):
        if seen != want:
            errors.append(f"{name} {seen:#x} expected {want:#x}")

    for name, field in (("valid", "valid"), ("cls", "cls"), ("dest", "dest"), ("mode", "mode"),
                        ("policy", "policy"), ("path", "fb_path")):
        compare(name, getattr(fb, name), int(before[field]))
    compare("gen", fb.gen, before["gen"])
    if before["written"]:
        compare("tx.gen", tx.gen, before["gen"])
        compare("tx.busy", tx.busy, 1)
        compare("tx.snd_nxt", tx.snd_nxt, before["snd_nxt"])
        compare("tx.snd_max", tx.snd_max, before["snd_max"])
        compare("tx.demand_sent", tx.demand_sent, before["demand_sent"])
        compare("tx.last_len", tx.last_len, before["last_len"])
        compare("tx.path", tx.path, before["path"])
        compare("tx.last_send", tx.last_send & mask, before["last_send"] & mask)
        if tx.rewind_cnt not in before["rewind_cnt"]:
            errors.append(f"tx.rewind_cnt {tx.rewind_cnt} not in {sorted(before['rewind_cnt'])}")
        if tx.idle_since & mask not in {time & mask for time in before["idle_since"]}:
            errors.append(f"tx.idle_since {tx.idle_since:#x} not one of the passes that left "
                          f"idle")
        if before["elig_lo"] is None:
            compare("tx.elig", tx.elig & mask, before["init_ts"] & mask)
            compare("tx.elig_frac", tx.elig_frac, 0)
        else:
            whole = before["last_send"] - ((before["last_send"] - tx.elig) & mask)
            value = (whole << 24) + tx.elig_frac
            if not before["elig_lo"] <= value <= before["elig_hi"]:
                errors.append(f"tx.elig {value / (1 << 24):.4f} outside "
                              f"[{before['elig_lo'] / (1 << 24):.4f}, "
                              f"{before['elig_hi'] / (1 << 24):.4f}]")
    for text in errors:
        env.scoreboard.error(f"READ flow {flow} under traffic: {text}")
    return not errors


async def read_under_traffic(env, window, flow, counts):
    """One READ judged by the rule of READ against transmit passes."""
    regs = env.regs
    model = env.model
    # Staging first, so that the window below starts at the CMD_OP write
    await regs._stage(Regs.CMD_FLOW, flow)
    await regs._stage(Regs.CMD_ARGS, cmd_args_word(Mode.PULL, 0, Policy.FIXED, 0))
    await regs._stage(Regs.CMD_DEST, 0)
    await regs._stage(Regs.CMD_RATE, 1 << 24)
    before = tx_snapshot(model.flow(flow))
    window.open(flow)
    start = env.cycle - 1
    result = await regs.read_flow(flow)
    if result.fb is None:
        window.close()
        env.scoreboard.error(f"READ of flow {flow} failed")
        return
    done = result.done_now - model.time.now(0)
    limit = env.cycle + 4000
    while not any(cycle > done for cycle in window.quiet) and env.cycle < limit:
        await ClockCycles(env.dut.clk, 8)
    window.close()
    ends = [cycle for cycle in window.quiet if cycle > done]
    if not ends:
        env.scoreboard.error(f"READ of flow {flow}: m_axis_tx_tvalid never low after it")
        return
    met = [cycle for cycle in window.decisions if start <= cycle <= ends[0]]
    if met:
        counts["met"] += 1
        return
    counts["judged"] += 1
    if before["written"] and model.sendable(model.flow(flow)):
        counts["judged_backlogged"] += 1
    compare_tx(env, flow, result, before)


@cocotb.test()
async def test_read_under_traffic(dut):
    """READs of flows that keep sending, in every mode, judged where no decision of the flow
    meets them: TX as the decisions before the CMD_OP write leave it."""
    env, datapath, receiver, host = await bench(dut, seed=801, budget=300000, tx_stall=0.1,
                                                grant_stall=0.05, ack_delay=(60, 400),
                                                duplicate=0.02, loss=0.02, cnp=0.02, ecn=0.03)
    model = env.model
    rng = env.rng
    for cls, config in CLASSES.items():
        await env.regs.set_class(cls, **config)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=2)

    candidates = [flow for flow in range(model.build.num_flows) if flow != SCRATCH_FLOW]
    flows = rng.sample(candidates, 24)
    for flow in flows:
        await random_setup(env, rng, flow)
    await adopt_intervals(env, flows)

    window = ReadWindow(env)
    counts = {"judged": 0, "met": 0, "judged_backlogged": 0}
    for flow in flows:
        for _ in range(rng.randint(2, 4)):
            size = rng.randint(MTU, 24 * MTU)
            env.after(rng.randint(10, 20000), lambda flow=flow, size=size: host.post(flow, size))

    # Half the READs follow a decision of their flow at once, the others fall anywhere
    last_seen = []
    env.scoreboard.listeners.append(lambda dec, ts, state: last_seen.append(dec.flow))
    for _ in range(160):
        if rng.random() < 0.5:
            last_seen.clear()
            for _ in range(200):
                if last_seen:
                    break
                await ClockCycles(dut.clk, 1)
            flow = last_seen[-1] if last_seen and last_seen[-1] in flows else rng.choice(flows)
        else:
            await ClockCycles(dut.clk, rng.randint(1, 200))
            flow = rng.choice(flows)
        await read_under_traffic(env, window, flow, counts)

    await quiesce(env, limit=150000)
    env.scoreboard.check_quiet()
    for flow in flows:
        await env.regs.check_flow(flow)
    figure("read_under_traffic_judged", counts["judged"])
    figure("read_under_traffic_judged_backlogged", counts["judged_backlogged"])
    figure("read_under_traffic_met", counts["met"])
    figure("read_under_traffic_decisions", env.scoreboard.decisions)
    if counts["judged"] < 40 or counts["judged_backlogged"] < 10:
        env.scoreboard.error(f"READs judged {counts}, too few for the rule")
    env.finish()


class FlowGate:
    """Holds back the stream words of flows that a command is about to meet.

    A command and an event of one flow transferred within 16 cycles of each
    other may apply in either order, which the model does not follow, so the
    words of such a flow wait until its command has completed.
    """

    def __init__(self, env):
        self.env = env
        self.closed = set()
        self.waiting = []
        self.pending = {}
        self.send_fb = env.send_fb
        self.send_req = env.send_req
        env.send_fb = lambda word: self._send(word, FB_DESC, self.send_fb)
        env.send_req = lambda word: self._send(word, REQ_DESC, self.send_req)
        env.fb_listeners.append(self._taken)
        env.req_listeners.append(self._taken)

    def _send(self, word, struct, send):
        flow = struct.unpack(word).flow
        if flow in self.closed:
            self.waiting.append((flow, word, struct, send))
            return
        self.pending[flow] = self.pending.get(flow, 0) + 1
        send(word)

    def _taken(self, desc, reason, cycle):
        if self.pending.get(desc.flow):
            self.pending[desc.flow] -= 1

    async def close(self, flow, limit=5000):
        """Hold the flow's words and wait until none is queued and 20 cycles have passed."""
        self.closed.add(flow)
        start = self.env.cycle
        while self.pending.get(flow) and self.env.cycle - start < limit:
            await ClockCycles(self.env.dut.clk, 4)
        if self.pending.get(flow):
            self.env.scoreboard.error(f"words of flow {flow} still queued after {limit} cycles")
        await ClockCycles(self.env.dut.clk, 20)

    def open(self, flow):
        self.closed.discard(flow)
        held = [item for item in self.waiting if item[0] == flow]
        self.waiting = [item for item in self.waiting if item[0] != flow]
        for _, word, struct, send in held:
            self._send(word, struct, send)


async def random_setup(env, rng, flow):
    model = env.model
    return await env.regs.setup(flow, mode=rng.choice([Mode.PULL, Mode.SENDER, Mode.HYBRID,
                                                       Mode.CLASS]),
                                cls=rng.choice(list(CLASSES)),
                                dest=rng.randrange(model.build.num_dests),
                                policy=rng.choice(list(Policy)), path=rng.randrange(16),
                                rate=rate_raw(rng.uniform(12, 120)))


@cocotb.test()
async def test_commands_under_traffic(dut):
    """MODIFY, TEARDOWN with SETUP again (in another class too) and READ on flows with
    passes, decisions, grants and ACKs in flight: decisions, counters and final state
    against the model."""
    env, datapath, receiver, host = await bench(dut, seed=803, budget=400000, tx_stall=0.05,
                                                grant_stall=0.05, ack_delay=(60, 400),
                                                duplicate=0.02, loss=0.02, cnp=0.02, ecn=0.03)
    model = env.model
    rng = env.rng
    for cls, config in CLASSES.items():
        await env.regs.set_class(cls, **config)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=2)

    candidates = [flow for flow in range(model.build.num_flows) if flow != SCRATCH_FLOW]
    flows = rng.sample(candidates, 16)
    for flow in flows:
        await random_setup(env, rng, flow)
    gate = FlowGate(env)
    running = [True]

    def post_later(flow):
        if not running[0]:
            return
        if model.flow(flow).valid and flow not in gate.closed:
            host.post(flow, rng.randint(1, 6 * MTU))
        env.after(rng.randint(200, 3000), lambda: post_later(flow))

    for flow in flows:
        env.after(rng.randint(10, 2000), lambda flow=flow: post_later(flow))

    counts = {"modify": 0, "setup_again": 0, "class_change": 0, "read": 0}
    for _ in range(60):
        await ClockCycles(dut.clk, rng.randint(50, 1500))
        flow = rng.choice(flows)
        state = model.flow(flow)
        choice = rng.random()
        await gate.close(flow)
        if choice < 0.4:
            await env.regs.modify(flow, mode=rng.choice([Mode.PULL, Mode.SENDER, Mode.HYBRID,
                                                         Mode.CLASS]),
                                  policy=rng.choice(list(Policy)), path=rng.randrange(16),
                                  rate=rate_raw(rng.uniform(12, 120)))
            counts["modify"] += 1
        elif choice < 0.7:
            old_cls = state.cls
            await env.regs.teardown(flow)
            # Words of the old generation in flight meet the invalid flow, and later the
            # new generation
            await ClockCycles(dut.clk, 1)
            gate.open(flow)
            await ClockCycles(dut.clk, rng.choice([1, 30, 300, 2000]))
            await gate.close(flow)
            await random_setup(env, rng, flow)
            counts["setup_again"] += 1
            counts["class_change"] += model.flow(flow).cls != old_cls
        else:
            result = await env.regs.read_flow(flow)
            if result.fb is not None and (result.fb.valid != int(state.valid) or
                                          result.fb.gen != state.gen):
                env.scoreboard.error(f"READ flow {flow}: valid {result.fb.valid} gen "
                                     f"{result.fb.gen}, expected {int(state.valid)} {state.gen}")
            counts["read"] += 1
        await ClockCycles(dut.clk, 1)
        gate.open(flow)

    running[0] = False
    await quiesce(env, limit=200000)
    env.scoreboard.check_quiet()
    for flow in flows:
        await env.regs.check_flow(flow)
    await env.regs.check_counters()
    for name, value in counts.items():
        figure(f"commands_under_traffic_{name}", value)
    figure("commands_under_traffic_decisions", env.scoreboard.decisions)
    figure("commands_under_traffic_pipeline_drops",
           sum(model.counters[cls].drops for cls in range(8)))
    env.finish()


@cocotb.test()
async def test_post_behind_receive_burst(dut):
    """RTS beats of eight receive entries, one per class and spread over the receive banks,
    then a ninth receive beat, all on consecutive cycles, with POSTs behind them: every POST
    reaches FB within 16 cycles of its transfer."""
    env, datapath, receiver, host = await bench(dut, seed=802, budget=40000, tx_stall=0.0,
                                                grant_stall=0.0)
    regs = env.regs
    post_flows = [33 + 32 * index for index in range(12)]
    for index, flow in enumerate(post_flows):
        await regs.setup(flow, mode=Mode.PULL, cls=1, dest=index, path=index % 16,
                         rate=rate_raw(100))
    rx_flows = []
    flow = 600
    while len(rx_flows) < 8:
        if receive_bank(flow) == len(rx_flows) % 4:
            rx_flows.append(flow)
        flow += 1
    for cls, flow in enumerate(rx_flows):
        await regs.command(CmdOp.RX_SETUP, flow, cls=cls)
    await regs.clear_fb_latency()

    for index, flow in enumerate(rx_flows):
        env.send_fb(pack_fb(FbType.RTS, flow, gen=3, offset=(2 + index % 3) * MTU))
    env.send_fb(pack_fb(FbType.RTS, 950, gen=1, offset=MTU))
    for delay, flow in enumerate(post_flows):
        env.after(6 + delay, lambda flow=flow: host.post(flow, MTU))
    await ClockCycles(dut.clk, 300)

    latency = await regs.fb_latency()
    figure("receive_burst_fb_latency", latency, f"<={FB_LATENCY_BOUND}")
    if latency > FB_LATENCY_BOUND:
        env.scoreboard.error(f"FB_LAT_MAX {latency} after POSTs behind a receive burst")
    if not await env.drain(limit=20000, quiet_cycles=1500):
        env.scoreboard.error("traffic did not drain")
    env.scoreboard.check_quiet()
    for flow in post_flows:
        state = env.model.flow(flow)
        if state.snd_una != state.post_end:
            env.scoreboard.error(f"flow {flow}: snd_una {state.snd_una:#x} short of post_end "
                                 f"{state.post_end:#x}")
        await regs.check_flow(flow)
    env.finish()
