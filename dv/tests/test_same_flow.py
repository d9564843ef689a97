import copy

import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import adopt_intervals, bench, calibrate_time, rate_raw
from tb.desc import CmdOp, Drop, FbType, Mode, Policy, cmd_args_word, pack_fb, pack_req, seq_add
from tb.env import figure
from tb.readback import ReadbackStats, check_readback, quiesce, read_clear_of_passes
from tb.regs import COMMAND_CYCLES
from tb.timeouts import transferred

MTU = 4096
STAMP_MASK = 0xFFFFFFFF
RUN = 20
# A MODIFY run outlasts the 256 cycles in which the command must complete,
# so the command lands inside it even at one beat per cycle
MODIFY_RUN = 300
# Cycles in which a run's beats must all be taken
BEATS_LIMIT = 2000
SCRATCH_FLOW = 0x3FFF
SENDER_CLASS = dict(target_delay=600, md_shift=3, ai_rate=rate_raw(0.5), ai_window=512,
                    rate_max=rate_raw(200), rate_min=rate_raw(6), window_max=96 * MTU,
                    rto_min=1000, rto_max=200000)
CLASSES = {
    0: dict(bdp=16 * MTU),
    2: dict(mode=Mode.SENDER, bdp=64 * MTU, **SENDER_CLASS),
    3: dict(mode=Mode.HYBRID, bdp=20 * MTU, **dict(SENDER_CLASS, md_shift=2)),
}
# Effective mode of each class's flows, and the mode a MODIFY moves them to
MODE_CLASS = {Mode.PULL: 0, Mode.SENDER: 2, Mode.HYBRID: 3}
FB_FIELDS = ("mode", "policy", "path", "rate", "window", "snd_una", "grant_end", "post_end",
             "unsched_end", "rewind_off", "rewind_cnt", "srtt", "rttvar", "rto")
COPY_FIELDS = FB_FIELDS + ("last_dec", "last_dec_lo", "last_dec_hi", "last_prog_lo",
                           "last_prog_hi", "srtt_lo", "srtt_hi", "rttvar_lo", "rttvar_hi",
                           "rto_lo", "rto_hi", "arith_known", "decreases", "increases",
                           "rtt_samples")


async def same_flow_bench(dut, seed, budget):
    env, datapath, rx, host = await bench(dut, seed=seed, budget=budget, tx_stall=0.05,
                                          receiver=False, ack=False)
    for cls, config in CLASSES.items():
        await env.regs.set_class(cls, **config)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=2)
    return env, host


async def wait_decisions(env, state, count, limit=20000):
    start = env.cycle
    while state.decisions < count:
        if env.cycle - start > limit:
            env.scoreboard.error(f"flow {state.flow}: {state.decisions} of {count} decisions "
                                 f"in {limit} cycles")
            return False
        await ClockCycles(env.dut.clk, 4)
    return True


class RunLog:
    """Transfers of one flow's events on both stream ports, in transfer order."""

    def __init__(self, env):
        self.env = env
        self.flow = None
        self.events = []
        env.fb_listeners.append(lambda desc, reason, cycle: self._add("fb", desc, reason, cycle))
        env.req_listeners.append(lambda desc, reason, cycle: self._add("req", desc, reason,
                                                                       cycle))

    def _add(self, port, desc, reason, cycle):
        if desc.flow == self.flow:
            self.events.append((port, desc, self.env.model.time.now(cycle), reason))

    def start(self, flow):
        self.flow = flow
        self.events = []


async def prepare(env, host, flow, mode, kind, rate=150):
    """Set the flow up and bring it to a state where every event of the run is accepted."""
    model = env.model
    await env.regs.setup(flow, mode=mode, cls=MODE_CLASS[mode], dest=flow & 0xFF,
                         policy=Policy.FIXED, path=flow & 0xF, rate=rate_raw(rate))
    await adopt_intervals(env, [flow])
    state = model.flow(flow)
    if kind == "post":
        return state
    host.post(flow, 48 * MTU)
    await wait_decisions(env, state, 12)
    if kind == "grant":
        # Wait for the unscheduled window to run out
        await quiesce(env, limit=40000, quiet=400)
    return state


def run_words(env, state, kind, step_index, count=RUN):
    """Events of one kind for one flow, each accepted in order."""
    rng = env.rng
    flow, gen = state.flow, state.gen
    words = []
    if kind == "ack":
        span = (state.snd_max - state.snd_una) & 0xFFFFFFFF
        for k in range(count):
            offset = seq_add(state.snd_una, max(1, span * (k + 1) // count))
            echo = env.now() - rng.choice([150, 300, 900, 1400])
            words.append(("fb", pack_fb(FbType.ACK, flow, gen=gen, offset=offset, ts_echo=echo,
                                        ecn=int(rng.random() < 0.2), path=state.path,
                                        dest=state.dest)))
    elif kind == "nack":
        span = (state.snd_max - state.snd_una) & 0xFFFFFFFF
        for k in range(count):
            offset = seq_add(state.snd_una, span * (k // 2) // count)
            words.append(("fb", pack_fb(FbType.NACK, flow, gen=gen, offset=offset,
                                        path=state.path, dest=state.dest)))
    elif kind == "grant":
        for k in range(count):
            offset = seq_add(state.grant_end, (k + 1) * (MTU // 2 + 17 * step_index))
            words.append(("fb", pack_fb(FbType.GRANT, flow, gen=gen, offset=offset)))
    elif kind == "cnp":
        words = [("fb", pack_fb(FbType.CNP, flow, gen=gen)) for _ in range(count)]
    elif kind == "post":
        end = state.post_end
        for _ in range(count):
            end = seq_add(end, rng.randint(100, MTU))
            words.append(("req", pack_req(flow, gen, end)))
    return words


def offer(env, words):
    """Queue every beat at once, so each port offers them on consecutive cycles."""
    for port, word in words:
        if port == "fb":
            env.send_fb(word)
        else:
            env.send_req(word)


def replay(snapshot, flow, events, command, place):
    """The model with the command applied after the first place events."""
    model = copy.deepcopy(snapshot)
    for index, (port, desc, time, _) in enumerate(events):
        if index == place:
            model.command(*command)
        if port == "fb":
            model.apply_fb(desc, time)
        else:
            model.apply_req(desc, time)
    if place == len(events):
        model.command(*command)
    return model.flows[flow]


def fb_mismatches(fb, alt):
    """FB fields that differ from one order, with the RTT state as bounds over event times."""
    names = [name for name in FB_FIELDS if name not in ("srtt", "rttvar", "rto")]
    if not alt.arith_known:
        names = [name for name in names if name not in ("rate", "window")]
    wrong = [name for name in names if getattr(fb, name) != getattr(alt, name)]
    for name in ("srtt", "rttvar", "rto"):
        if not getattr(alt, name + "_lo") <= getattr(fb, name) <= getattr(alt, name + "_hi"):
            wrong.append(name)
    times = ["last_prog"] + (["last_dec"] if alt.arith_known else [])
    for name in times:
        low, high = getattr(alt, name + "_lo"), getattr(alt, name + "_hi")
        if not any((getattr(fb, name) - time) & STAMP_MASK == 0 for time in range(low, high + 1)):
            wrong.append(name)
    return wrong


RUNS = [
    ("ack", Mode.SENDER, Mode.HYBRID),
    ("nack", Mode.HYBRID, Mode.SENDER),
    ("grant", Mode.PULL, Mode.HYBRID),
    ("cnp", Mode.SENDER, Mode.PULL),
    ("post", Mode.PULL, Mode.SENDER),
    ("post", Mode.SENDER, Mode.PULL),
]


@cocotb.test()
async def test_same_flow_runs(dut):
    """Runs of 20 events of one flow offered on consecutive cycles, each type, then READ."""
    env, host = await same_flow_bench(dut, seed=801, budget=200000)
    log = RunLog(env)
    stats = ReadbackStats()
    spans = []
    for index, (kind, mode, _) in enumerate(RUNS + [("cnp", Mode.HYBRID, None)]):
        flow = 0x0800 + 0x31 * index
        state = await prepare(env, host, flow, mode, kind)
        if kind == "cnp" and mode == Mode.HYBRID:
            # An RTT sample first, so that the once-per-srtt gate holds later marks off
            env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=seq_add(state.snd_una,
                                                                               MTU),
                                ts_echo=env.now() - 2000))
            await ClockCycles(dut.clk, 40)
        log.start(flow)
        words = run_words(env, state, kind, index)
        offer(env, words)
        if await transferred(env, log, len(words), BEATS_LIMIT):
            spans.append(log.events[-1][2] - log.events[0][2] + 1)
        drops = [reason for _, _, _, reason in log.events if reason != Drop.NONE]
        if drops:
            env.scoreboard.error(f"{kind} run on flow {flow}: the model drops {drops}; the "
                                 f"stimulus should be accepted")
        await quiesce(env, limit=60000)
        await check_readback(env, flow, stats)
        env.log.info("%s run on flow %d in %s mode: rate %#x window %#x decreases %d", kind,
                     flow, Mode(mode).name, state.rate, state.window, state.decreases)
    figure("same_flow_runs", len(spans), f"{len(RUNS) + 1}")
    figure("same_flow_run_transfer_cycles", "/".join(str(span) for span in spans),
           f">={RUN}")
    figure("same_flow_fields_compared", stats.fields)
    if stats.not_compared:
        env.scoreboard.error(f"fields left uncompared: {stats.not_compared}")
    await env.regs.check_counters(classes=sorted(CLASSES))
    env.finish()


@cocotb.test()
async def test_same_flow_runs_with_modify(dut):
    """Runs of 64 events with a MODIFY of the mode landing in the middle of each."""
    await runs_with_modify(dut, seed=802)


@cocotb.test()
async def test_same_flow_runs_with_modify_seed5(dut):
    """The same on the stimulus of SEED 5, where the RTO check and resend of the ack run's
    flow meet the first READ after it."""
    await runs_with_modify(dut, seed=802 + 4_000_000)


async def runs_with_modify(dut, seed):
    env, host = await same_flow_bench(dut, seed=seed, budget=200000)
    model = env.model
    regs = env.regs
    log = RunLog(env)
    stats = ReadbackStats()
    places = []
    inside = 0
    for index, (kind, mode, new_mode) in enumerate(RUNS):
        flow = 0x0900 + 0x31 * index
        state = await prepare(env, host, flow, mode, kind)
        log.start(flow)
        words = run_words(env, state, kind, index, MODIFY_RUN)
        rate = rate_raw(40 + 20 * index)
        await regs._stage(regs.CMD_FLOW, flow)
        await regs._stage(regs.CMD_ARGS, cmd_args_word(new_mode, state.cls, Policy.FIXED,
                                                       state.path))
        await regs._stage(regs.CMD_DEST, state.dest)
        await regs._stage(regs.CMD_RATE, rate)
        snapshot = copy.deepcopy(model)
        # The live model cannot know where the MODIFY falls until the READ, so its
        # checks that need an exact mode and rate wait for the order to be chosen
        state.settle_time = env.now() + (1 << 20)
        state.modes = set(state.modes) | {model.effective_mode(new_mode, state.cls)}
        offer(env, words)
        while len(log.events) < 8:
            await ClockCycles(dut.clk, 1)
        result = await regs.modify(flow, mode=new_mode, cls=state.cls, policy=Policy.FIXED,
                                   path=state.path, dest=state.dest, rate=rate)
        state.settle_time = env.now() + (1 << 20)
        await transferred(env, log, len(words), 2 * BEATS_LIMIT)
        await ClockCycles(dut.clk, 40)
        read = await regs.read_flow(flow)
        if read.fb is None:
            continue
        # An event more than 16 cycles before the CMD_OP write applies first, and one
        # after the completion applies later. The write precedes its response.
        events = list(log.events)
        inside += int(events[0][2] < result.issue_now < events[-1][2])
        command = (CmdOp.MODIFY, flow, (new_mode, state.cls, Policy.FIXED, state.path,
                                        state.dest, rate), result.issue_now)
        allowed = [place for place in range(len(events) + 1)
                   if all(time >= result.issue_now - 16 - 4 for _, _, time, _ in events[place:])
                   and all(time <= result.done_now for _, _, time, _ in events[:place])]
        outcomes = [(place, replay(snapshot, flow, events, command, place)) for place in allowed]
        matches = [(place, alt) for place, alt in outcomes if not fb_mismatches(read.fb, alt)]
        env.log.info("%s run on flow %d: MODIFY %d cycles, places allowed %d to %d", kind, flow,
                     result.cycles, allowed[0], allowed[-1])
        if not matches:
            closest = min(outcomes, key=lambda outcome: len(fb_mismatches(read.fb, outcome[1])))
            wrong = {name: (getattr(read.fb, name), getattr(closest[1], name))
                     for name in fb_mismatches(read.fb, closest[1])}
            env.scoreboard.error(f"{kind} run on flow {flow}: FB matches no place of the MODIFY "
                                 f"among {len(events)} events (places {allowed[0]} to "
                                 f"{allowed[-1]}); closest is place {closest[0]}, where "
                                 f"(seen, expected) are {wrong}")
            continue
        if result.cycles > COMMAND_CYCLES:
            env.scoreboard.error(f"{kind} run on flow {flow}: MODIFY took {result.cycles} "
                                 f"cycles under the run, bound {COMMAND_CYCLES}")
        place, chosen = matches[-1]
        places.append(f"{matches[0][0]}-{place}/{len(events)}")
        live = model.flows[flow]
        for name in COPY_FIELDS:
            setattr(live, name, getattr(chosen, name))
        live.interval_raw = None
        live.intervals = sorted(set(live.intervals) | set(chosen.intervals))
        live.modes = set(live.modes) | {model.flow_mode(live)}
        live.settle_time = env.now()
        await quiesce(env, limit=60000)
        await readback_clear_of_passes(env, flow, stats)
    figure("same_flow_modify_places", " ".join(places), "inside each run")
    figure("same_flow_modify_fields_compared", stats.fields)
    figure("same_flow_modify_fields_not_compared",
           "/".join(f"{name}:{count}" for name, count in sorted(stats.not_compared.items()))
           or "0", "0")
    if len(places) != len(RUNS):
        env.scoreboard.error(f"{len(places)} of {len(RUNS)} runs matched an order")
    figure("same_flow_modify_issued_inside_run", inside, f"{len(RUNS)}")
    if inside != len(RUNS):
        env.scoreboard.error(f"{len(RUNS) - inside} MODIFY commands were not written while "
                             f"their run was still being transferred")
    # The decrease gate of a run of marks can straddle the event-time window
    if sum(stats.not_compared.values()) > len(RUNS) // 3:
        env.scoreboard.error(f"fields left uncompared: {stats.not_compared}")
    env.finish()


async def readback_clear_of_passes(env, flow, stats, tries=4):
    """check_readback, judged only when no decision of the flow meets the READ.

    A run can leave data in flight that is never acknowledged, so the flow's RTO
    check and resend can come while the streams are quiet and meet the READ. A
    READ that met a pass leaves the model's brackets as they are.
    """
    async def drain():
        await quiesce(env, limit=60000)

    await read_clear_of_passes(env, flow, lambda: check_readback(env, flow, stats, adopt=False),
                               drain, tries)


@cocotb.test()
async def test_event_time_in_run(dut):
    """The event time stored by the last ACK of a run is its transfer cycle."""
    env, host = await same_flow_bench(dut, seed=803, budget=60000)
    model = env.model
    mask = (1 << model.build.stamp_w) - 1
    log = RunLog(env)
    offsets = []
    for index, count in enumerate((1, 4, RUN, 1, RUN)):
        flow = 0x0A00 + 0x31 * index
        state = await prepare(env, host, flow, Mode.SENDER, "ack")
        log.start(flow)
        offer(env, run_words(env, state, "ack", index, count))
        await transferred(env, log, count, BEATS_LIMIT)
        await ClockCycles(dut.clk, 40)
        result = await env.regs.read_flow(flow)
        if result.fb is None or not log.events:
            continue
        offset = (result.fb.last_prog - log.events[-1][2]) & mask
        offsets.append(f"{count}:{offset if offset < mask // 2 else offset - mask - 1}")
        if offset != 0:
            env.scoreboard.error(f"run of {count} ACKs on flow {flow}: last_prog is "
                                 f"{offsets[-1].split(':')[1]} cycles from the transfer of "
                                 f"the last ACK")
    figure("event_time_minus_transfer_by_run_length", " ".join(offsets), "all 0")
    env.finish()
