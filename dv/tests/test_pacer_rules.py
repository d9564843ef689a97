from dataclasses import dataclass
from fractions import Fraction

import cocotb
from cocotb.triggers import ClockCycles, Timer

from tb import cover
from tb.bench import adopt_intervals, bench, rate_raw
from tb.desc import FbType, Mode, pack_fb
from tb.env import CLOCK_PERIOD_NS, figure
from tb.model import FRAC

# The layout build keeps the 32-bit stored times and the pacer of the full
# build, and simulates the long idle stretches here several times faster.
RCC_BUILD = "layout"

MTU = 4096
STAMP_W = 32
LEVEL0_SPAN = 1020
LEVEL1_SPAN = 1 << 20
LEVEL1_FIRST_PASS = 1 << 21
# A due flow alone in its class decides within 64 cycles of its event
DUE_BOUND = 64
# Stream events of one flow land up to this many cycles after their offer
EVENT_LEAD = 16


@dataclass
class Step:
    ts: int
    length: int
    due: int
    lag: int
    restart: bool


def replay(record, interval, max_lag):
    """The eligible-time chain over one flow's data decisions.

    Returns the steps and the final {elig, elig_frac}. The first decision of a
    generation restarts the chain, as does a pass whose lag exceeds max_lag.
    """
    period = 1 << STAMP_W
    clamp = 1 << (STAMP_W + 22)
    elig = frac = 0
    last_len = 0
    steps = []
    for ts, length, _ in record:
        if last_len == 0:
            steps.append(Step(ts, length, ts, 0, True))
            elig, frac = ts, 0
        else:
            total = frac + min(last_len * interval, clamp)
            need = -(-total // FRAC)
            lag = (ts - elig) % period - need
            restart = lag > max_lag
            steps.append(Step(ts, length, elig + need, lag, restart))
            if restart:
                elig, frac = ts, 0
            else:
                elig, frac = elig + total // FRAC, total % FRAC
        last_len = length
    return steps, elig, frac


def burst_excess(steps, interval, max_lag):
    """Largest excess of packets over what the lag rule allows between two decisions.

    Decision j may follow decision i by no less than the sum of the spacings
    in between, less max_lag and one cycle of rounding.
    """
    worst = None
    for i in range(len(steps)):
        spacing = Fraction(0)
        for j in range(i + 1, len(steps)):
            spacing += Fraction(steps[j - 1].length * interval, FRAC)
            excess = spacing - (steps[j].ts - steps[i].ts + max_lag + 1)
            if worst is None or excess > worst:
                worst = excess
    return worst


def check_chain(env, flow, max_lag, label):
    """Replay the lag rule over the flow's decisions and hold the model to it."""
    state = env.model.flow(flow)
    steps, elig, frac = replay(state.record, state.interval_raw, max_lag)
    error = env.scoreboard.error
    for step in steps:
        if step.lag < 0:
            error(f"{label} flow {flow}: decision at {step.ts} before its eligible time "
                  f"{step.due}")
    if state.elig_lo != state.elig_hi or state.elig_lo != elig * FRAC + frac:
        error(f"{label} flow {flow}: model eligible time {state.elig_lo}..{state.elig_hi}, "
              f"replay {elig * FRAC + frac}")
    excess = burst_excess(steps, state.interval_raw, max_lag)
    if excess is not None and excess > 0:
        error(f"{label} flow {flow}: burst {float(excess):.1f} cycles beyond MAX_LAG {max_lag}")
    return steps


async def watched_quiet(env, cycles, chunk=1500, window=40):
    """Run long quiet stretches with the port monitor asleep.

    tready is held low while the monitor sleeps, so every decision is still
    seen, at most one chunk after its pass, with the stamp of its pass. The
    monitor applies stream events to the model, so it sleeps only while no
    event is queued or on its way.
    """
    end = env.cycle + cycles
    while env.cycle < end:
        while not (env.fb_source.empty() and env.req_source.empty()) or \
                env.fb_source.active or env.req_source.active:
            await ClockCycles(env.dut.clk, 1)
        await ClockCycles(env.dut.clk, 2)
        step = min(chunk, max(1, end - env.cycle))
        # tready drops one edge after the pause is set, and that edge may still
        # carry a beat, so the monitor watches a few more cycles
        env.tx_sink.pause = True
        await ClockCycles(env.dut.clk, 3)
        env.sleeping = True
        await Timer(step * CLOCK_PERIOD_NS, unit="ns")
        env.sleeping = False
        env.wake_event.set()
        await ClockCycles(env.dut.clk, 1)
        env.tx_sink.pause = False
        await ClockCycles(env.dut.clk, window)


async def wait_decisions(env, flow, count, limit):
    state = env.model.flow(flow)
    start = env.cycle
    while len(state.record) < count and env.cycle - start < limit:
        await ClockCycles(env.dut.clk, 10)
    return len(state.record) >= count


# MAXIMUM LAG

async def lag_run(dut, seed, hold_credit):
    """Paced flows in a class of small MAX_LAG and in one of large MAX_LAG are held
    back by tready or by credit, then released."""
    # A decision waits at most 1,800 cycles for tready, inside the scoreboard's age check
    spacing = 400 if hold_credit else 200
    packets = 16
    hold = 4000 if hold_credit else 1800
    small_lag, large_lag = 300, 20000
    env, datapath, rx, host = await bench(dut, seed=seed, budget=80000, tx_stall=0.0,
                                          receiver=False)
    classes = {2: small_lag, 3: large_lag}
    flows = {2: [0x021, 0x042, 0x063, 0x084], 3: [0x0A5, 0x0C6, 0x0E7, 0x108]}
    unsched = 4 if hold_credit else packets
    for cls, max_lag in classes.items():
        await env.regs.set_class(cls, max_lag=max_lag, bdp=unsched * MTU)
    for cls, members in flows.items():
        for flow in members:
            await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=cls, path=cls,
                                 rate=rate_raw(MTU / spacing))
            env.model.flow(flow).record = []
    every = [flow for members in flows.values() for flow in members]
    await adopt_intervals(env, every)
    for flow in every:
        host.post(flow, packets * MTU)

    if hold_credit:
        # Each flow sends its unscheduled window, asks by RTS and waits
        for flow in every:
            if not await wait_decisions(env, flow, unsched, unsched * spacing + 4000):
                env.scoreboard.error(f"flow {flow} sent {len(env.model.flow(flow).record)} "
                                     f"of its {unsched} unscheduled packets")
        await ClockCycles(dut.clk, hold)
        release = env.now()
        for flow in every:
            state = env.model.flow(flow)
            env.send_fb(pack_fb(FbType.GRANT, flow, gen=state.gen, offset=packets * MTU,
                                dest=state.dest))
    else:
        await ClockCycles(dut.clk, 4 * spacing)
        env.tx_sink.pause = True
        await ClockCycles(dut.clk, hold)
        env.tx_sink.pause = False
        release = env.now()

    await env.drain(limit=packets * spacing + 20000, quiet_cycles=1500)
    label = "credit hold" if hold_credit else "tready hold"
    for cls, members in flows.items():
        max_lag = classes[cls]
        for flow in members:
            state = env.model.flow(flow)
            if len(state.record) != packets:
                env.scoreboard.error(f"{label} flow {flow}: {len(state.record)} packets, "
                                     f"expected {packets}")
                continue
            steps = check_chain(env, flow, max_lag, label)
            after = [step for step in steps if step.ts >= release - 2 * DUE_BOUND]
            held = [step for step in after if step.lag > small_lag]
            restarts = sum(step.restart for step in steps[1:])
            burst = sum(1 for before, step in zip(steps, steps[1:])
                        if step.ts >= release and step.ts - before.ts < spacing // 2)
            figure(f"lag_{'credit' if hold_credit else 'tready'}_flow{flow}",
                   f"first lag {after[0].lag if after else 'none'}, restarts {restarts}, "
                   f"packets closer than half the spacing {burst}")
            if not held:
                env.scoreboard.error(f"{label} flow {flow}: no pass after the release lagged "
                                     f"more than {small_lag} cycles, the hold did not act")
            if cls == 2 and restarts == 0:
                env.scoreboard.error(f"{label} flow {flow}: no restart under MAX_LAG {max_lag}")
            elif cls == 2 and held and not env.scoreboard.errors:
                cover.hit("restart_after_lag_above_max_lag")
            if cls == 3:
                if restarts:
                    env.scoreboard.error(f"{label} flow {flow}: {restarts} restarts under "
                                         f"MAX_LAG {max_lag}")
                if burst < 2:
                    env.scoreboard.error(f"{label} flow {flow}: caught up with {burst} packets")
            await env.regs.check_flow(flow)
    return env


@cocotb.test()
async def test_lag_restart_tready(dut):
    """MAX_LAG 300 and 20,000: tready low for 1,800 cycles, then the lag rule at release."""
    env = await lag_run(dut, seed=701, hold_credit=False)
    env.finish()


@cocotb.test()
async def test_lag_restart_credit(dut):
    """MAX_LAG 300 and 20,000: flows wait 4,000 cycles for a grant, then the lag rule."""
    env = await lag_run(dut, seed=702, hold_credit=True)
    env.finish()


@cocotb.test()
async def test_lag_boundary(dut):
    """A lag of exactly MAX_LAG keeps the chain and one cycle more restarts it, at
    spacings of about 1,000 and 1,024 cycles."""
    # Class: (rate in bytes per cycle, MAX_LAG). Neighbouring classes take
    # neighbouring limits, so that some pass meets its class's limit exactly.
    plans = {1: (MTU / 1000, 440), 2: (MTU / 1000, 441), 3: (MTU / 1000, 442),
             4: (MTU / 1000, 443), 5: (4.0, 440), 6: (4.0, 441), 7: (4.0, 442)}
    lead = 405
    members = {cls: [0x280 + 16 * cls + k for k in range(16)] for cls in plans}
    env, datapath, rx, host = await bench(dut, seed=706, budget=200000, tx_stall=0.0,
                                          receiver=False)
    for cls, (rate, max_lag) in plans.items():
        await env.regs.set_class(cls, max_lag=max_lag, bdp=4 * MTU)
        for flow in members[cls]:
            await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=cls, path=cls,
                                 rate=rate_raw(rate))
            env.model.flow(flow).record = []
    flows = [flow for cls in plans for flow in members[cls]]
    await adopt_intervals(env, flows)
    for flow in flows:
        host.post(flow, 6 * MTU)
    for flow in flows:
        if not await wait_decisions(env, flow, 4, 4 * 1024 + 4000):
            env.scoreboard.error(f"flow {flow} sent {len(env.model.flow(flow).record)} "
                                 f"of its 4 unscheduled packets")

    # Flows 2k and 2k + 1 of a class get their grants lead + k cycles after their
    # next eligible times, so the lags of the passes that follow spread over
    # about 8 values from lead plus the latency of grant to pass
    model = env.model
    for cls in plans:
        for index, flow in enumerate(members[cls]):
            state = model.flow(flow)
            _, due = model.next_elig_bounds(state)
            word = pack_fb(FbType.GRANT, flow, gen=state.gen, offset=6 * MTU, dest=state.dest)
            cycle = due + lead + index // 2 - model.time.base_value + model.time.base_cycle
            env.at(max(cycle, env.cycle + 1), lambda word=word: env.send_fb(word))
    await env.drain(limit=6 * 1024 + 20000, quiet_cycles=2000)

    met = {1000: [0, 0], 1024: [0, 0]}  # flows at MAX_LAG, one above
    for cls, (rate, max_lag) in plans.items():
        kind = 1024 if rate == 4.0 else 1000
        lags = []
        for flow in members[cls]:
            state = model.flow(flow)
            if len(state.record) != 6:
                env.scoreboard.error(f"flow {flow}: {len(state.record)} packets, expected 6")
                continue
            steps = check_chain(env, flow, max_lag, f"lag boundary class {cls}")
            lag = steps[4].lag
            lags.append(lag)
            if lag in (max_lag, max_lag + 1):
                met[kind][lag - max_lag] += 1
            errors = len(env.scoreboard.errors)
            await env.regs.check_flow(flow)
            if abs(lag - max_lag) <= 1 or len(env.scoreboard.errors) != errors:
                seen = "differs" if len(env.scoreboard.errors) != errors else "matches"
                figure(f"lag_boundary_flow{flow}", f"class {cls}, lag {lag}, restart "
                       f"{int(steps[4].restart)}, READ {seen}")
        figure(f"lag_boundary_class{cls}_lags", " ".join(str(lag) for lag in sorted(lags)),
               f"MAX_LAG {max_lag}")
    for kind, (equal, above) in met.items():
        figure(f"lag_boundary_spacing{kind}", f"{equal} flows at MAX_LAG, {above} one above")
        if not equal or not above:
            env.scoreboard.error(f"spacing {kind}: no pass with a lag of exactly MAX_LAG and "
                                 f"one of MAX_LAG + 1, so the stimulus missed the boundary")
    env.finish()


# SETUP OVER A LISTED ENTRY

@cocotb.test()
async def test_setup_again_level0(dut):
    """A flow set up again while its old entry waits in level 0 passes within one span."""
    env, datapath, rx, host = await bench(dut, seed=703, budget=30000, tx_stall=0.0,
                                          receiver=False)
    flows = [0x111, 0x222, 0x333]
    spacings = [300, 700, 950]
    for flow, spacing in zip(flows, spacings):
        await env.regs.setup(flow, mode=Mode.PULL, cls=1, dest=1, path=1,
                             rate=rate_raw(MTU / spacing))
        env.model.flow(flow).record = []
    for flow in flows:
        host.post(flow, 3 * MTU)
    for flow in flows:
        if not await wait_decisions(env, flow, 1, 2000):
            env.scoreboard.error(f"flow {flow} sent nothing")
    old_times = {}
    for flow, spacing in zip(flows, spacings):
        old_times[flow] = env.model.flow(flow).record[0][0] + spacing
        await env.regs.teardown(flow)
    issued = {}
    posted = {}

    def note_post(desc, reason, cycle):
        if desc.flow in issued and desc.flow not in posted:
            posted[desc.flow] = env.model.time.now(cycle)

    env.req_listeners.append(note_post)
    for flow in flows:
        result = await env.regs.setup(flow, mode=Mode.PULL, cls=2, dest=2, path=2,
                                      rate=rate_raw(20))
        issued[flow] = result.issue_now
        host.post(flow, 2 * MTU)
    # The first pass comes within one level-0 span of the SETUP. A POST that
    # it missed wakes the flow, which then decides within DUE_BOUND of it.
    for flow in flows:
        state = env.model.flow(flow)
        if not await wait_decisions(env, flow, 1, LEVEL0_SPAN + DUE_BOUND + EVENT_LEAD + 200):
            env.scoreboard.error(f"flow {flow}: nothing sent by "
                                 f"{LEVEL0_SPAN + DUE_BOUND + EVENT_LEAD + 200} cycles after "
                                 f"its SETUP")
            continue
        if flow not in posted:
            env.scoreboard.error(f"flow {flow}: POST transfer not seen")
            continue
        limit = max(LEVEL0_SPAN, posted[flow] - issued[flow] + DUE_BOUND)
        wait = state.record[0][0] - issued[flow]
        figure(f"setup_level0_wait_flow{flow}", wait,
               f"<={limit}, old entry {old_times[flow] - issued[flow]} ahead")
        if wait > limit:
            env.scoreboard.error(f"flow {flow}: first pass {wait} cycles after SETUP, "
                                 f"bound {limit}")
    await env.drain(limit=10000, quiet_cycles=1000)
    for flow in flows:
        await env.regs.check_flow(flow)
    env.finish()


# LEVEL 1, OVERFLOW LIST AND FAR ENTRIES

@cocotb.test()
async def test_far_times(dut):
    """Spacings beyond the level-1 span, and flows set up again over far level-1 and
    overflow entries."""
    # Flow: (class, rate, first post, second post or None for a restart)
    lowest = 256  # interval saturates at 2^40 - 1
    plans = {
        0x101: (1, lowest, 17, 34),
        0x102: (2, rate_raw(MTU / (LEVEL1_SPAN - 1500)), 2 * MTU, None),
        0x103: (3, rate_raw(MTU / (LEVEL1_SPAN + 30000)), 2 * MTU, None),
        0x104: (4, rate_raw(MTU / 400000), 2 * MTU, None),
        0x105: (6, lowest, 2 * MTU, None),
    }
    again = {0x104: 5, 0x105: 7}
    budget = LEVEL1_FIRST_PASS + 2 * LEVEL1_SPAN
    env, datapath, rx, host = await bench(dut, seed=704, budget=budget, tx_stall=0.0,
                                          receiver=False)
    for flow, (cls, rate, _, _) in plans.items():
        await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=cls, path=cls, rate=rate)
        env.model.flow(flow).record = []
    await adopt_intervals(env, list(plans))
    for flow, (_, _, first, _) in plans.items():
        host.post_to(flow, first)
    for flow in plans:
        if not await wait_decisions(env, flow, 1, 2000):
            env.scoreboard.error(f"flow {flow} sent nothing")
    await ClockCycles(dut.clk, 100)
    for flow, (_, _, _, second) in plans.items():
        if second is not None:
            host.post_to(flow, second)

    # Set up again while the old entries wait far ahead
    await ClockCycles(dut.clk, 300)
    setups = {}
    old_times = {}
    for flow, cls in again.items():
        state = env.model.flow(flow)
        spacing = -(-state.record[0][1] * state.interval_raw // FRAC)
        old_times[flow] = state.record[0][0] + spacing
        await env.regs.teardown(flow)
        result = await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=cls, path=cls,
                                      rate=rate_raw(10))
        setups[flow] = result.issue_now
        host.post(flow, 2 * MTU)

    # Expected times of the far second packets
    due = {}
    for flow in plans:
        if flow in again:
            continue
        state = env.model.flow(flow)
        _, hi = env.model.next_elig_bounds(state)
        due[flow] = hi
    horizon = max(max(due.values()) + 4000,
                  max(setups.values()) + LEVEL1_FIRST_PASS + 4000)

    def finished():
        if any(len(env.model.flow(flow).record) < 2 for flow in due):
            return False
        return all(len(env.model.flow(flow).record) >= 2 for flow in again)

    while not finished() and env.now() < horizon:
        await watched_quiet(env, 20000)

    for flow, when in due.items():
        state = env.model.flow(flow)
        if len(state.record) < 2:
            env.scoreboard.error(f"flow {flow}: second packet, due at {when}, not sent by "
                                 f"{env.now()}")
            continue
        ts = state.record[1][0]
        late = ts - when
        bound = env.scoreboard.service_bound(state, when, ts)
        figure(f"far_spacing_flow{flow}", f"{ts - state.record[0][0]} cycles, {late} late",
               f"0 to {bound}")
        if late < 0 or late > bound:
            env.scoreboard.error(f"flow {flow}: second packet at {ts}, due {when}, bound {bound}")
        elif ts - state.record[0][0] > LEVEL1_SPAN:
            cover.hit("spacing_beyond_level1_span_at_top")
    for flow, setup_now in setups.items():
        state = env.model.flow(flow)
        first = next((ts for ts, _, _ in state.record if ts >= setup_now), None)
        if first is None:
            env.scoreboard.error(f"flow {flow}: new generation sent nothing within "
                                 f"{LEVEL1_FIRST_PASS} cycles of its SETUP")
            continue
        wait = first - setup_now
        figure(f"far_setup_wait_flow{flow}", wait,
               f"<={LEVEL1_FIRST_PASS}, old entry {old_times[flow] - setup_now} ahead")
        if wait > LEVEL1_FIRST_PASS:
            env.scoreboard.error(f"flow {flow}: first pass {wait} cycles after SETUP")
    await env.drain(limit=10000, quiet_cycles=1000)
    for flow in plans:
        await env.regs.check_flow(flow)
    env.finish()


# TIME BASE WRITE OVER LISTED ENTRIES

@cocotb.test()
async def test_time_write_listed(dut):
    """TIME written forward and back while torn-down flows are listed in level 0 and
    level 1; the flows set up again pass within their bounds."""
    shift = 300 * 512
    env, datapath, rx, host = await bench(dut, seed=705, budget=800000, tx_stall=0.0,
                                          receiver=False)
    await env.regs.set_class(2, bdp=1 << 30)
    for round_index, direction in enumerate((1, -1)):
        base = 0x200 + 0x10 * round_index
        spacings = {base + 1: 700, base + 2: 5000, base + 3: 40000}
        for flow, spacing in spacings.items():
            await env.regs.setup(flow, mode=Mode.PULL, cls=1, dest=1, path=1,
                                 rate=rate_raw(MTU / spacing))
            env.model.flow(flow).record = []
        for flow in spacings:
            host.post(flow, 2 * MTU)
        for flow in spacings:
            if not await wait_decisions(env, flow, 1, 2000):
                env.scoreboard.error(f"flow {flow} sent nothing")
        await ClockCycles(dut.clk, 100)
        for flow in spacings:
            await env.regs.teardown(flow)
        await env.drain(limit=2000, quiet_cycles=200)
        written = env.now() + direction * shift
        await env.regs.set_time(written)

        # After the write back, the new generations keep sending past the old
        # entries' times in the new base, where a walk drops those entries.
        busy = direction < 0
        new_spacing = 300 if busy else 205
        packets = (2 * shift) // new_spacing if busy else 2
        issued = {}
        posted = {}

        def note_post(desc, reason, cycle, issued=issued, posted=posted):
            if desc.flow in issued and desc.flow not in posted:
                posted[desc.flow] = env.model.time.now(cycle)

        env.req_listeners.append(note_post)
        # The model takes each busy flow's interval before its first packet,
        # which comes soon after the SETUP where the old entry waits in level 1.
        for flow in spacings:
            result = await env.regs.setup(flow, mode=Mode.PULL, cls=2, dest=2, path=2,
                                          rate=rate_raw(MTU / new_spacing))
            issued[flow] = result.issue_now
            if busy:
                await adopt_intervals(env, [flow])
            host.post(flow, packets * MTU)
        limit = max(issued.values()) + LEVEL1_FIRST_PASS
        while any(not env.model.flow(flow).record for flow in spacings) and env.now() < limit:
            await watched_quiet(env, 5000)
        for flow, spacing in spacings.items():
            record = env.model.flow(flow).record
            # Within one level-0 span of the SETUP, or DUE_BOUND after a POST
            # that the first pass missed
            bound = LEVEL1_FIRST_PASS
            if spacing < LEVEL0_SPAN and flow in posted:
                bound = max(LEVEL0_SPAN, posted[flow] - issued[flow] + DUE_BOUND)
            elif spacing < LEVEL0_SPAN:
                env.scoreboard.error(f"flow {flow}: POST transfer not seen")
            if not record:
                env.scoreboard.error(f"flow {flow}: nothing sent within {LEVEL1_FIRST_PASS} "
                                     f"cycles of its SETUP after a TIME write")
                continue
            wait = record[0][0] - issued[flow]
            figure(f"time_write_{'forward' if direction > 0 else 'back'}_flow{flow}", wait,
                   f"<={bound}")
            if wait > bound:
                env.scoreboard.error(f"flow {flow}: first pass {wait} cycles after SETUP, "
                                     f"bound {bound}")
        if busy:
            old_due = {flow: issued[flow] + spacing + shift for flow, spacing in spacings.items()}
            # Short sleeps keep the output queue below the level that holds passes
            while env.now() < max(old_due.values()) + 4000:
                await watched_quiet(env, 5000, chunk=500)
            for flow in spacings:
                steps = check_chain(env, flow, env.model.classes[2].max_lag, "after write back")
                past = sum(1 for step in steps if step.ts > old_due[flow])
                figure(f"time_write_back_flow{flow}_packets", len(steps),
                       f"{past} after the old entry's time")
                if not past:
                    env.scoreboard.error(f"flow {flow}: no decision after its old entry's time")
            for flow in spacings:
                await env.regs.teardown(flow)
        await env.drain(limit=10000, quiet_cycles=1000)
        for flow in spacings:
            await env.regs.check_flow(flow)
            if not busy:
                await env.regs.teardown(flow)
    env.finish()


# SETUP DURING THE CASCADE OF THE OLD ENTRY

L1_SLOT = 512
CASCADE_LEAD = 64
# A cascade reads each list of a slot from its newest entry, one entry per
# LIST_STEP cycles or slower.
LIST_STEP = 4
LISTS = 8


def time_bank(flow):
    """Time RAM bank of a flow in the pacer."""
    fold = 0
    while flow:
        fold ^= flow & 3
        flow >>= 2
    return fold


@cocotb.test()
async def test_setup_during_cascade(dut):
    """A flow set up again while the cascade of its old entry's level-1 slot walks the
    other flows of its time RAM bank, before the walk can reach the entry, passes at
    that cascade instead of at the entry's old time."""
    spacing = 3000
    companions_count = 120
    offsets = (-4, 8)
    env, datapath, rx, host = await bench(dut, seed=706, budget=200000, tx_stall=0.0,
                                          receiver=False)
    pool = [flow for flow in range(32, 1024) if time_bank(flow) == 2]
    rate = rate_raw(MTU / spacing)
    # The probe's entry is the oldest of its slot and so the last of its list.
    # Every list holds at least list_floor entries, the probe's list included.
    list_floor = companions_count // LISTS - 1
    read_earliest = CASCADE_LEAD + LIST_STEP * (list_floor - 1)

    for round_index, offset in enumerate(offsets):
        members = pool[round_index * (companions_count + 1):
                       (round_index + 1) * (companions_count + 1)]
        probe = members[0]
        companions = members[1:]
        # The companions spread over the classes, so that level 0 takes the
        # cascade as fast as the walk reads the bank.
        for index, flow in enumerate(members):
            cls = 1 if index == 0 else index % 8
            await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=1, path=1, rate=rate)
            env.model.flow(flow).record = []
        await adopt_intervals(env, members)

        # The probe's next time early in a slot
        latency = 40
        while (env.now() + latency + spacing) % L1_SLOT != 16:
            await ClockCycles(dut.clk, 1)
        state = env.model.flow(probe)
        host.post(probe, 2 * MTU)
        if not await wait_decisions(env, probe, 1, 2000):
            env.scoreboard.error(f"round {round_index}: probe {probe} sent nothing")
            break
        for flow in companions:
            host.post(flow, 2 * MTU)
        for flow in companions:
            if not await wait_decisions(env, flow, 1, 4000):
                env.scoreboard.error(f"round {round_index}: flow {flow} sent nothing")
        _, old_time = env.model.next_elig_bounds(state)
        slot = old_time // L1_SLOT
        same_slot = 0
        for flow in companions:
            _, due = env.model.next_elig_bounds(env.model.flow(flow))
            same_slot += due // L1_SLOT == slot
        if same_slot < companions_count - LISTS:
            env.scoreboard.error(f"round {round_index}: only {same_slot} companions share "
                                 f"the probe's slot")
        cascade = (slot - 1) * L1_SLOT + CASCADE_LEAD

        # Set the probe up again around the cascade start
        await env.regs.teardown(probe)
        await ClockCycles(dut.clk, max(1, cascade + offset - env.now()))
        result = await env.regs.setup(probe, mode=Mode.PULL, cls=1, dest=1, path=1, rate=rate)
        state = env.model.flow(probe)
        host.post(probe, MTU)
        while not state.record and env.now() < old_time + 4000:
            await ClockCycles(dut.clk, 10)
        if not state.record:
            env.scoreboard.error(f"round {round_index}: new generation of {probe} sent nothing")
            break
        first = state.record[0][0]
        figure(f"setup_during_cascade_round{round_index}",
               f"SETUP done {result.done_now - cascade:+d}, first pass {first - cascade:+d}",
               f"cycles from the cascade start, old entry at {old_time - cascade:+d}, "
               f"{same_slot} companions in its slot")
        # The wake has reached the pacer when the command completes, before
        # the walk can have read the probe's entry, so the walk takes it.
        if result.done_now - (slot - 1) * L1_SLOT <= read_earliest and first >= old_time:
            env.scoreboard.error(f"round {round_index}: SETUP done {result.done_now - cascade} "
                                 f"cycles after the cascade start, before the walk reaches "
                                 f"the entry, and the first pass waited for the old time "
                                 f"({first - cascade} and {old_time - cascade} cycles)")
        while any(len(env.model.flow(flow).record) < 2 for flow in companions):
            await ClockCycles(dut.clk, 100)
        await env.drain(limit=10000, quiet_cycles=500)
        for flow in members:
            await env.regs.teardown(flow)
    await env.drain(limit=10000, quiet_cycles=1000)
    env.finish()
