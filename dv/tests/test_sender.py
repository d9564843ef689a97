import copy

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from tb.bench import adopt_intervals, bench, calibrate_time, rate_raw
from tb.desc import CmdOp, FbType, Mode, Policy, cmd_args_word, pack_fb, seq_add, seq_gt
from tb.env import CLOCK_PERIOD_NS, figure
from tb.model import COMMAND_FREE_BEFORE, FB_LATENCY, TX_PIPE_DEPTH, interval_in_bound
from tb.regs import Regs
from tb.readback import read_clear_of_passes

MTU = 4096
SCRATCH_FLOW = 0x03FF

# Sender class used by every test here: small windows so that credit binds
SENDER_CLASS = dict(bdp=8 * MTU, target_delay=500, md_shift=3, ai_rate=rate_raw(0.25),
                    ai_window=512, rate_max=rate_raw(150), rate_min=rate_raw(2),
                    window_max=12 * MTU, rto_max=200000, rto_min=1000)
ARITH_RTO_MIN = 8000


async def sender_bench(dut, seed, budget, **kwargs):
    env, datapath, rx, host = await bench(dut, seed=seed, budget=budget, **kwargs)
    await env.regs.set_class(2, **SENDER_CLASS)
    await env.regs.set_class(3, **dict(SENDER_CLASS, md_shift=1, target_delay=2000))
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=2)
    # The event time is the transfer cycle, so with the time base aligned the
    # model takes it exactly and decides every decrease gate.
    env.model.exact_event_time = True
    return env, datapath, rx, host


async def settle(env, limit, quiet_cycles=1200):
    """Drain, counting the next eligible time of every credited flow as activity.

    A flow paced at RATE_MIN waits 2,048 cycles per packet, longer than the
    quiet window, so the streams can fall quiet while it still has credited
    backlog. The drain is repeated until the quiet window also follows the
    latest eligible time that the model allows for those flows.
    """
    model = env.model
    start = env.cycle
    while env.cycle - start < limit:
        if not await env.drain(limit=limit - (env.cycle - start), quiet_cycles=quiet_cycles):
            return False
        due = {}
        for state in model.flows.values():
            if model.sendable(state):
                _, latest = model.next_elig_bounds(state)
                due[state.flow] = latest
        known = [time for time in due.values() if time is not None]
        wait = max(known, default=0) + quiet_cycles - env.now()
        if wait <= 0:
            return True
        env.log.info("credited flows %s are due by %s, drained again", sorted(due), max(known))
        await ClockCycles(env.dut.clk, wait)
    return False


async def settled_check(env, flow, limit, tries=8):
    """READ one flow and compare it exactly, once no decision of the flow meets the READ.

    A flow that is paced slowly may still send after the streams have been
    quiet for a while, so a READ that met one of its decisions is repeated
    after the traffic drains again.
    """
    async def drain():
        if not await settle(env, limit):
            env.scoreboard.error("traffic did not drain")

    await read_clear_of_passes(env, flow, lambda: env.regs.check_flow(flow), drain, tries)


async def quiet_checks(env, flows, limit=100000):
    """Wait until nothing moves, then READ every flow and compare it exactly."""
    if not await settle(env, limit):
        env.scoreboard.error("traffic did not drain")
    env.scoreboard.check_quiet()
    for flow in flows:
        await settled_check(env, flow, limit)


def arithmetic_counts(env, flows):
    states = [env.model.flow(flow) for flow in flows]
    return (sum(s.decreases for s in states), sum(s.increases for s in states),
            sum(s.rtt_samples for s in states))


@cocotb.test()
async def test_sender_arithmetic(dut):
    """Sender and hybrid flows under marks, NACKs and late ACKs: R, W and the RTT state exact."""
    env, datapath, rx, host = await sender_bench(dut, seed=601, budget=200000,
                                                 ack_delay=(60, 900), loss=0.03, cnp=0.03,
                                                 ecn=0.05, tx_stall=0.05)
    # An ACK gap after a NACK at a low rate can pass an RTO_MIN of 1,000 cycles, and a
    # check that may have acted leaves R and W undecided.
    for cls in (2, 3):
        await env.regs.set_class(cls, rto_min=ARITH_RTO_MIN)
    flows = [0x0100 + 37 * k for k in range(6)]
    for index, flow in enumerate(flows):
        mode = Mode.HYBRID if index == 5 else Mode.SENDER
        await env.regs.setup(flow, mode=mode, cls=2 + index % 2, dest=index, path=index,
                             rate=rate_raw(20 + 15 * index))
    for phase in range(3):
        for flow in flows:
            host.post(flow, env.rng.randint(20, 40) * MTU)
        await quiet_checks(env, flows)
    decreases, increases, samples = arithmetic_counts(env, flows)
    figure("sender_decreases", decreases)
    figure("sender_increases", increases)
    figure("sender_rtt_samples", samples)
    unknown = [flow for flow in flows if not env.model.flow(flow).arith_known]
    figure("sender_flows_with_undecided_gate", len(unknown), "0")
    if decreases == 0 or increases == 0 or samples == 0:
        env.scoreboard.error(f"stimulus reached {decreases} decreases, {increases} increases, "
                             f"{samples} samples")
    if unknown:
        env.scoreboard.error(f"flows {unknown}: decrease gate undecided, R and W not compared")
    if not env.model.time.exact:
        env.scoreboard.error("time base not calibrated, RTT state not compared")
    env.finish()


@cocotb.test()
async def test_rtt_edges(dut):
    """First sample, clamp at 2^24 - 1, echo from the future, duplicate ACK, rto clamps."""
    env, datapath, rx, host = await sender_bench(dut, seed=602, budget=60000, ack=False,
                                                 tx_stall=0.0)
    flow = 0x0222
    await env.regs.setup(flow, mode=Mode.SENDER, cls=2, dest=3, path=1, rate=rate_raw(50))
    state = env.model.flow(flow)
    host.post(flow, 8 * MTU)
    start = env.cycle
    while state.decisions < 8 and env.cycle - start < 4000:
        await ClockCycles(dut.clk, 10)
    if state.decisions < 8:
        env.scoreboard.error(f"sender flow sent {state.decisions} of 8 packets")
    echoes = [
        (1 * MTU, -300),            # first sample, below target: increase
        (2 * MTU, -(1 << 30)),      # clamped to 2^24 - 1, above target: decrease
        (3 * MTU, 5000),            # from the future: no sample, increase
        (3 * MTU, -100),            # duplicate: nothing
        (4 * MTU, -900),            # congestion within one srtt of the decrease: nothing
        (6 * MTU, -10),             # later sample below target: increase
    ]
    for offset, delta in echoes:
        env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=offset,
                            ts_echo=env.now() + delta))
        await ClockCycles(dut.clk, 40)
        env.log.info("after ACK to %#x (echo %+d): samples %d srtt %#x [%#x, %#x]", offset, delta,
                     state.rtt_samples, state.srtt, state.srtt_lo, state.srtt_hi)
        await env.regs.check_flow(flow)
    # A CNP and a NACK back to back, still within one srtt of the decrease
    env.send_fb(pack_fb(FbType.CNP, flow, gen=state.gen))
    env.send_fb(pack_fb(FbType.NACK, flow, gen=state.gen, offset=7 * MTU))
    await ClockCycles(dut.clk, 40)
    await env.regs.check_flow(flow)
    env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                        ts_echo=env.now()))
    await quiet_checks(env, [flow])
    figure("rtt_edge_decreases", state.decreases)
    env.finish()


async def wait_decisions(env, state, count, limit=20000):
    start = env.cycle
    while state.decisions < count:
        if env.cycle - start > limit:
            return False
        await ClockCycles(env.dut.clk, 1)
    return True


async def resync(env, flow):
    """Adopt the interval and eligible time read back, where the model's bracket allows them."""
    model = env.model
    state = model.flow(flow)
    result = await env.regs.read_flow(flow)
    if result.fb is None:
        return
    if interval_in_bound(result.fb.interval, state.rate):
        state.interval_raw = result.fb.interval
    else:
        env.scoreboard.error(f"flow {flow}: interval {result.fb.interval:#x} outside 2^-16 "
                             f"of 2^48/{state.rate}")
    if state.elig_lo is None or state.last_ts is None:
        return
    period = 1 << model.build.stamp_w
    mask = period - 1
    whole = state.last_ts - ((state.last_ts - result.tx.elig) & mask)
    value = (whole << 24) | result.tx.elig_frac
    if state.elig_lo <= value <= state.elig_hi:
        state.elig_lo = state.elig_hi = value
    else:
        env.scoreboard.error(f"flow {flow}: eligible time {value / (1 << 24):.3f} outside "
                             f"[{state.elig_lo / (1 << 24):.3f}, {state.elig_hi / (1 << 24):.3f}]")


@cocotb.test()
async def test_mark_to_interval(dut):
    """A CNP reaches FB within 16 cycles and every pass 16 + TxPipeDepth cycles after it."""
    env, datapath, rx, host = await sender_bench(dut, seed=603, budget=150000, ack=False,
                                                 tx_stall=0.0)
    await env.regs.set_class(4, bdp=1 << 30, md_shift=2, rate_min=rate_raw(0.5))
    flows = [0x0300 + 17 * k for k in range(4)]
    for flow in flows:
        await env.regs.setup(flow, mode=Mode.SENDER, cls=4, dest=1, path=2, rate=rate_raw(10))
    await adopt_intervals(env, flows)
    reach = FB_LATENCY + TX_PIPE_DEPTH
    transfers = {}

    def on_fb(desc, reason, cycle):
        if desc.kind == FbType.CNP:
            transfers[desc.flow] = env.model.time.now(cycle)

    env.fb_listeners.append(on_fb)
    for flow in flows:
        host.post(flow, 200 * MTU)
    checked = read_checked = skipped = read_delay = 0
    worst_margin = None
    for round_index in range(5):
        for position, flow in enumerate(flows):
            state = env.model.flow(flow)
            if not await wait_decisions(env, state, state.decisions + 1):
                env.scoreboard.error(f"flow {flow}: no decision in 20,000 cycles")
                continue
            if state.elig_lo != state.elig_hi or state.interval_raw is None:
                skipped += 1
                continue
            count = state.decisions
            elig, length = state.elig_lo, state.last_len
            due_old, _ = env.model.next_elig_bounds(state)
            await env.regs._stage(env.regs.CMD_FLOW, flow)
            lead = reach + 1 + (round_index * 5 + position * 3) % 12
            wait = due_old - lead - env.now() - 2
            if wait < 0:
                skipped += 1
                continue
            await ClockCycles(dut.clk, wait)
            transfers.pop(flow, None)
            env.send_fb(pack_fb(FbType.CNP, flow, gen=state.gen))
            while flow not in transfers:
                await ClockCycles(dut.clk, 1)
            mark = transfers[flow]
            # FB carries the new rate for a READ written 17 cycles after the transfer
            await ClockCycles(dut.clk, max(0, mark + FB_LATENCY + 1 - env.now()))
            result = await env.regs.read_flow(flow)
            read_delay = max(read_delay, result.issue_now - mark)
            if result.fb is not None:
                read_checked += 1
                if result.fb.rate != state.rate or \
                        not interval_in_bound(result.fb.interval, state.rate):
                    env.scoreboard.error(f"flow {flow}: READ {FB_LATENCY + 1} cycles after a "
                                         f"CNP shows rate {result.fb.rate:#x} interval "
                                         f"{result.fb.interval:#x}, expected rate "
                                         f"{state.rate:#x}")
            if not await wait_decisions(env, state, count + 1):
                env.scoreboard.error(f"flow {flow}: no decision after the mark")
                continue
            ts = state.last_ts
            if ts >= mark + reach:
                low_interval = int((1 << 48) / state.rate * (1 - 2 ** -16))
                due_new = -(-(elig + length * low_interval) // (1 << 24))
                checked += 1
                margin = ts - due_new
                worst_margin = margin if worst_margin is None else min(worst_margin, margin)
                if ts < due_new:
                    env.scoreboard.error(
                        f"flow {flow}: pass at {ts}, {ts - mark} cycles after a CNP, is spaced "
                        f"by the old rate (due {due_old} old, {due_new} new)")
            await resync(env, flow)
    figure("mark_checks", checked)
    figure("mark_read_checks", read_checked)
    figure("mark_checks_skipped", skipped)
    figure("mark_read_cmd_op_after_transfer_max_cycles", read_delay, f">={FB_LATENCY + 1}")
    figure("mark_to_pass_worst_margin_cycles", worst_margin, ">=0")
    if checked < 10:
        env.scoreboard.error(f"only {checked} mark-to-pass checks ran")
    for flow in flows:
        await env.regs.teardown(flow)
    env.finish()


@cocotb.test()
async def test_feedback_latency(dut):
    """Marks at light load: FB_LAT_MAX shows each written within 16 cycles of its transfer."""
    env, datapath, rx, host = await sender_bench(dut, seed=606, budget=60000, ack=False,
                                                 tx_stall=0.0)
    regs = env.regs
    flows = [0x0600 + 23 * k for k in range(4)]
    for index, flow in enumerate(flows):
        await regs.setup(flow, mode=Mode.HYBRID if index == 3 else Mode.SENDER, cls=2,
                         dest=index, path=index, rate=rate_raw(60))
        host.post(flow, 64 * MTU)
    for flow in flows:
        await wait_decisions(env, env.model.flow(flow), 8)
    latencies = []
    for step in range(24):
        flow = flows[step % len(flows)]
        state = env.model.flow(flow)
        await regs.clear_fb_latency()
        offset = seq_add(state.snd_una, 256)
        if step % 3 == 0:
            word = pack_fb(FbType.CNP, flow, gen=state.gen)
        else:
            word = pack_fb(FbType.ACK, flow, gen=state.gen, offset=offset,
                           ts_echo=env.now() - 200, ecn=int(step % 3 == 1),
                           cnp=int(step % 3 == 2))
        env.send_fb(word)
        await ClockCycles(dut.clk, 40)
        latencies.append(await regs.fb_latency())
    worst = max(latencies)
    figure("feedback_latency_light_load_cycles", f"{min(latencies)} to {worst}",
           f"<={FB_LATENCY}")
    if worst > FB_LATENCY:
        env.scoreboard.error(f"a mark took {worst} cycles from its transfer to its FB write "
                             f"(FB_LAT_MAX), bound {FB_LATENCY}")
    unmeasured = latencies.count(0)
    if unmeasured:
        env.scoreboard.error(f"FB_LAT_MAX read 0 after {unmeasured} of {len(latencies)} "
                             f"marks, so no latency was measured")
    for flow in flows:
        await regs.check_flow(flow)
    env.finish()


class CommandWrites:
    """Time of every CMD_OP write, taken in the cycle both its address and data are taken."""

    def __init__(self, env):
        self.env = env
        self.times = []
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        addresses = []  # taken, each waiting for its data
        data = 0  # data beats taken ahead of their address
        while True:
            await RisingEdge(dut.clk)
            if str(dut.rst_n.value) != "1":
                addresses, data = [], 0
                continue
            if str(dut.s_axil_awvalid.value) == "1" and str(dut.s_axil_awready.value) == "1":
                addresses.append((int(dut.s_axil_awaddr.value) & ~3) == Regs.CMD_OP)
            if str(dut.s_axil_wvalid.value) == "1" and str(dut.s_axil_wready.value) == "1":
                data += 1
            while addresses and data:
                data -= 1
                if addresses.pop(0):
                    cycle = int(get_sim_time(unit="ns")) // CLOCK_PERIOD_NS
                    self.times.append(self.env.model.time.now(cycle))


def command_orders(snapshot, flow, args, write_time, done_time, events):
    """FB of the flow for every place of a MODIFY among its events that the specification allows.

    An event transferred more than 16 cycles before the CMD_OP write applies
    before the command, and one transferred after its completion applies after
    it. The completion is known only as the poll that saw it, so events up to
    that poll may fall on either side. Each order is applied in full, so the
    rate and window it gives are exact.
    """
    outcomes = []
    for place in range(len(events) + 1):
        before, after = events[:place], events[place:]
        if any(time < write_time - COMMAND_FREE_BEFORE for _, time in after):
            continue
        if any(time > done_time for _, time in before):
            continue
        model = copy.deepcopy(snapshot)
        for desc, time in before:
            model.apply_fb(desc, time)
        state = model.flows[flow]
        known = state.arith_known
        model.command(CmdOp.MODIFY, flow, args, write_time)
        state.modify_open = False
        state.arith_known = known
        for desc, time in after:
            model.apply_fb(desc, time)
        outcomes.append((place, state))
    return outcomes


def order_matches(fb, alt, mask):
    """FB agrees with one order in every field that later events and passes read."""
    if not fb_matches(fb, alt):
        return False
    if fb.post_end != alt.post_end or fb.rewind_off != alt.rewind_off:
        return False
    if alt.arith_known and fb.last_dec != alt.last_dec & mask:
        return False
    return any((fb.last_prog - time) & mask == 0
               for time in range(alt.last_prog_lo, alt.last_prog_hi + 1))


def adopt_setup_times(env, flow, fb):
    """Take last_dec and last_prog of a SETUP from FB where they lie in the command's window.

    A command stores its event time anywhere from the CMD_OP write to the
    completion. The first decrease gate of the flow reads last_dec, so the
    model takes the stored value once it has checked it against that window.
    """
    state = env.model.flow(flow)
    mask = (1 << env.model.build.stamp_w) - 1
    for name in ("last_dec", "last_prog"):
        seen = getattr(fb, name)
        low, high = getattr(state, name + "_lo"), getattr(state, name + "_hi")
        found = [time for time in range(low, high + 1) if (time - seen) & mask == 0]
        if not found:
            env.scoreboard.error(f"flow {flow}: SETUP stored {name} {seen:#x} outside "
                                 f"[{low & mask:#x}, {high & mask:#x}]")
            continue
        setattr(state, name + "_lo", found[0])
        setattr(state, name + "_hi", found[0])
        if name == "last_dec":
            state.last_dec = found[0]


FB_FIELDS = ("mode", "rate", "window", "snd_una", "grant_end", "unsched_end", "rewind_cnt",
             "srtt", "rttvar", "rto")
COPY_FIELDS = FB_FIELDS + ("srtt_lo", "srtt_hi", "rttvar_lo", "rttvar_hi", "rto_lo", "rto_hi",
                           "last_dec", "last_dec_lo", "last_dec_hi", "last_prog_lo", "last_prog_hi",
                           "arith_known", "rewind_off", "post_end", "policy", "path")


def same_state(env, where, outcomes, matches):
    """State of the first matching order, once every other matching order leaves the same."""
    found = dict(outcomes)
    chosen = found[matches[0]]
    for place in matches[1:]:
        differ = [name for name in COPY_FIELDS
                  if getattr(found[place], name) != getattr(chosen, name)]
        if differ:
            env.scoreboard.error(f"{where}: places {matches[0]} and {place} both match FB but "
                                 f"differ in {differ}")
    return chosen


def fb_matches(fb, alt):
    for name in ("mode", "snd_una", "grant_end", "unsched_end", "rewind_cnt"):
        if getattr(fb, name) != getattr(alt, name):
            return False
    if alt.arith_known and (fb.rate != alt.rate or fb.window != alt.window):
        return False
    for name in ("srtt", "rttvar", "rto"):
        if not getattr(alt, name + "_lo") <= getattr(fb, name) <= getattr(alt, name + "_hi"):
            return False
    return True


@cocotb.test()
async def test_mode_change_back_to_back(dut):
    """Back-to-back ACK, CNP, NACK and ACK of one flow racing a MODIFY of its mode."""
    env, datapath, rx, host = await sender_bench(dut, seed=604, budget=150000, ack=False,
                                                 tx_stall=0.0)
    model = env.model
    flows = [0x0500 + 19 * k for k in range(3)]
    modes = [Mode.HYBRID, Mode.PULL, Mode.SENDER, Mode.HYBRID, Mode.SENDER, Mode.PULL,
             Mode.SENDER]
    writes = CommandWrites(env)
    mask = (1 << model.build.stamp_w) - 1
    for flow in flows:
        await env.regs.setup(flow, mode=Mode.SENDER, cls=2, dest=2, path=5, rate=rate_raw(60))
        setup = await env.regs.read_flow(flow)
        if setup.fb is not None:
            adopt_setup_times(env, flow, setup.fb)
    listed = {}

    def on_fb(desc, reason, cycle):
        if desc.flow in listed:
            listed[desc.flow].append((desc, model.time.now(cycle)))

    env.fb_listeners.append(on_fb)
    accepted = {}
    for step, mode in enumerate(modes):
        for index, flow in enumerate(flows):
            state = model.flow(flow)
            if seq_gt(state.snd_max, state.snd_una):
                env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                                    ts_echo=env.now() - 150))
            host.post(flow, 12 * MTU)
            if not await wait_decisions(env, state, state.decisions + 2, limit=8000):
                env.scoreboard.error(f"flow {flow}: fewer than 2 decisions before step {step}")
            await ClockCycles(dut.clk, 60)
            una, top = state.snd_una, state.snd_max
            quarter = ((top - una) & 0xFFFFFFFF) // 4
            now = env.now()
            words = [
                pack_fb(FbType.ACK, flow, gen=state.gen, offset=seq_add(una, quarter),
                        ts_echo=now - 200 - 300 * (step % 3)),
                pack_fb(FbType.CNP, flow, gen=state.gen),
                pack_fb(FbType.NACK, flow, gen=state.gen, offset=seq_add(una, 2 * quarter)),
                pack_fb(FbType.ACK, flow, gen=state.gen, offset=seq_add(una, 3 * quarter),
                        ts_echo=now - 100, ecn=step % 2),
                pack_fb(FbType.GRANT, flow, gen=state.gen, offset=seq_add(una, 40 * MTU)),
            ]
            snapshot = copy.deepcopy(model)
            listed[flow] = []
            rate = rate_raw(30 + 10 * step + 5 * index)
            args = (mode, state.cls, Policy.FIXED, state.path, state.dest, rate)
            # Stage all but CMD_OP, then let the burst and the command race
            await env.regs._stage(env.regs.CMD_FLOW, flow)
            await env.regs._stage(env.regs.CMD_ARGS,
                                  cmd_args_word(mode, state.cls, Policy.FIXED, state.path))
            await env.regs._stage(env.regs.CMD_DEST, state.dest)
            await env.regs._stage(env.regs.CMD_RATE, rate)
            writes.times.clear()
            for word in words:
                env.send_fb(word)
            await ClockCycles(dut.clk, 1 + (step + index) % 4)
            result = await env.regs.modify(flow, mode=mode, path=state.path, rate=rate,
                                           dest=state.dest, cls=state.cls)
            await ClockCycles(dut.clk, 30)
            events = listed.pop(flow)
            read = await env.regs.read_flow(flow)
            if read.fb is None:
                continue
            if len(writes.times) != 2:
                env.scoreboard.error(f"flow {flow} step {step}: saw {len(writes.times)} CMD_OP "
                                     f"writes, not the MODIFY and the READ")
                continue
            outcomes = command_orders(snapshot, flow, args, writes.times[0], result.done_now,
                                      events)
            matches = [place for place, alt in outcomes if order_matches(read.fb, alt, mask)]
            if not matches:
                seen = {name: getattr(read.fb, name) for name in FB_FIELDS}
                wants = [{name: getattr(alt, name) for name in FB_FIELDS} for _, alt in outcomes]
                env.scoreboard.error(f"flow {flow} step {step}: FB {seen} matches no order of "
                                     f"the MODIFY among {len(events)} events: {wants}")
                continue
            seen_places = "".join(str(place) for place in matches)
            accepted[seen_places] = accepted.get(seen_places, 0) + 1
            # Continue from the order the engine took
            chosen = same_state(env, f"flow {flow} step {step}", outcomes, matches)
            live = model.flows[flow]
            for name in COPY_FIELDS:
                setattr(live, name, getattr(chosen, name))
            live.interval_raw = None
            live.intervals = sorted(set(live.intervals) | set(chosen.intervals))
            live.modes = set(live.modes) | {model.flow_mode(live)}
            live.settle_time = env.now()
    for flow in flows:
        state = model.flow(flow)
        if not await env.drain(limit=20000, quiet_cycles=1200):
            env.scoreboard.error("traffic did not drain")
        env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                            ts_echo=env.now() - 50))
        await ClockCycles(dut.clk, 40)
    for flow in flows:
        await settled_check(env, flow, limit=20000)
    figure("mode_change_orders_seen", "/".join(f"{k}:{v}" for k, v in sorted(accepted.items())))
    env.finish()


@cocotb.test()
async def test_event_time_exact(dut):
    """The stored event time is the transfer cycle, for a lone event and for held ones."""
    env, datapath, rx, host = await sender_bench(dut, seed=605, budget=40000, ack=False,
                                                 tx_stall=0.0)
    model = env.model
    flow = 0x0444
    await env.regs.setup(flow, mode=Mode.SENDER, cls=2, dest=1, path=1, rate=rate_raw(100))
    state = model.flow(flow)
    host.post(flow, 8 * MTU)
    await wait_decisions(env, state, 8, limit=3000)
    transfers = []
    env.fb_listeners.append(lambda desc, reason, cycle: transfers.append(
        model.time.now(cycle)) if desc.flow == flow else None)
    mask = (1 << model.build.stamp_w) - 1
    offsets = []
    for burst in (1, 3, 1, 4):
        transfers.clear()
        base = state.snd_una
        for k in range(burst):
            env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen,
                                offset=seq_add(base, 256 * (k + 1)), ts_echo=env.now() - 100))
        await ClockCycles(dut.clk, 40)
        result = await env.regs.read_flow(flow)
        if result.fb is None or len(transfers) != burst:
            env.scoreboard.error(f"burst of {burst}: {len(transfers)} transfers seen")
            continue
        offsets.append((result.fb.last_prog - transfers[-1]) & mask)
    figure("event_time_minus_transfer_cycles", "/".join(str(o if o < mask // 2 else o - mask - 1)
                                                        for o in offsets), "all equal")
    if len(set(offsets)) != 1:
        env.scoreboard.error(f"last_prog minus the transfer cycle of the last ACK differs "
                             f"between a lone ACK and back-to-back ACKs: {offsets}")
    env.finish()
