import copy

import cocotb
from cocotb.triggers import ClockCycles

from tb import cover
from tb.bench import rate_raw
from tb.desc import CmdOp, FbType, Mode, Policy, cmd_args_word, pack_fb, seq_add, seq_gt
from tb.env import figure
from tb.model import COMMAND_FREE_BEFORE
from test_sender import (COPY_FIELDS, FB_FIELDS, SENDER_CLASS, CommandWrites,
                         adopt_setup_times, order_matches, sender_bench, settled_check,
                         wait_decisions)

MTU = 4096
# A command takes a slot that the ports leave free, or one in 8 while they
# have events waiting, so the burst must be longer than 8 events for the
# command to fall inside it.
ACKS = 9
# Every third step holds its burst past the flow's RTO time, each by another
# part of the scan and rounding delay, so that RTO checks act before, inside
# and after the race of the command and the burst
RTO_STEP = 3
RTO_HOLD_STEP = 2609
RTO_HOLD_SPAN = 5120
# Order and check times match the ingress order only to within a few cycles
ORDER_SLACK = 8
WINDOW_FIELDS = ("last_dec", "last_dec_lo", "last_dec_hi", "last_prog_lo", "last_prog_hi")


def act(model, state, low, high):
    """The flow's RTO check acts between low and high, if its window allows it."""
    timer = model.timer
    window = state.timer.window if state.timer is not None else None
    if window is None or window.low > high:
        return None
    low = max(low, window.low)
    high = max(low, min(high, timer.closes(window, high)))
    timer.apply(state, window.kind, low, high, "read")
    timer.rearm(state)
    return window.kind, low, high


def replay(snapshot, flow, args, items, gap, bounds, read_done):
    """One order of the items, with the RTO check before item gap (None for no check).

    Without bounds the check may act from its window's start, or from the
    item before it, up to the item after it or the READ.
    """
    model = copy.deepcopy(snapshot)
    model.timer.placed = True
    state = model.flows[flow]
    acted = None
    previous = 0
    for index, (desc, early, late) in enumerate(items):
        if gap == index:
            acted = act(model, state, *(bounds or (previous - ORDER_SLACK, late + ORDER_SLACK)))
            if acted is None:
                return None
        if desc is None:
            # Each order decides its own R and W
            known = state.arith_known
            model.command(CmdOp.MODIFY, flow, args, early)
            state.modify_open = False
            state.arith_known = known
        else:
            model.apply_fb(desc, early)
        previous = early
    if gap == len(items):
        acted = act(model, state, *(bounds or (previous - ORDER_SLACK, read_done)))
        if acted is None:
            return None
    return state, acted


def timed_orders(snapshot, flow, args, write_time, done_time, events, read_done):
    """FB of the flow for every order of the MODIFY, its events and its RTO check.

    The command takes each place that the command order rules allow. The
    check, when its window opens before the READ, takes each gap of that
    sequence or none, and acts on the state that the order has reached there.
    Where the check's time decides a later decrease gate, its window is split
    until each part decides every gate, so that R and W stay exact.
    """
    known = snapshot.flows[flow].arith_known
    outcomes = []
    for place in range(len(events) + 1):
        before, after = events[:place], events[place:]
        if any(time < write_time - COMMAND_FREE_BEFORE for _, time in after):
            continue
        if any(time > done_time for _, time in before):
            continue
        items = [(desc, time, time) for desc, time in before] + \
            [(None, write_time, done_time)] + [(desc, time, time) for desc, time in after]
        for gap in [None] + list(range(len(items) + 1)):
            pending = [None]
            while pending:
                result = replay(snapshot, flow, args, items, gap, pending.pop(), read_done)
                if result is None:
                    continue
                state, acted = result
                if acted is not None and known and not state.arith_known and acted[2] > acted[1]:
                    middle = (acted[1] + acted[2]) // 2
                    pending += [(acted[1], middle), (middle + 1, acted[2])]
                    continue
                outcomes.append(((place, gap), state, acted))
    return outcomes


def timed_matches(fb, alt, mask):
    """order_matches, with last_dec known as a window where an RTO check set it."""
    loose = copy.copy(alt)
    loose.arith_known = False
    if not order_matches(fb, loose, mask):
        return False
    if not alt.arith_known:
        return True
    if fb.rate != alt.rate or fb.window != alt.window:
        return False
    return any((fb.last_dec - time) & mask == 0
               for time in range(alt.last_dec_lo, alt.last_dec_hi + 1))


def merged_state(env, where, matches):
    """State of the matching orders, which must agree but for their time windows."""
    (place, chosen, acted), rest = matches[0], matches[1:]
    chosen = copy.deepcopy(chosen)
    for other_place, other, other_acted in rest:
        differ = [name for name in COPY_FIELDS if name not in WINDOW_FIELDS and
                  getattr(other, name) != getattr(chosen, name)]
        if differ or (acted is None) != (other_acted is None):
            env.scoreboard.error(f"{where}: orders {place} and {other_place} both match FB but "
                                 f"differ in {differ or 'the RTO check'}")
            continue
        for name in ("last_dec_lo", "last_prog_lo"):
            setattr(chosen, name, min(getattr(chosen, name), getattr(other, name)))
        for name in ("last_dec_hi", "last_prog_hi"):
            setattr(chosen, name, max(getattr(chosen, name), getattr(other, name)))
        if acted is not None:
            acted = (acted[0], min(acted[1], other_acted[1]), max(acted[2], other_acted[2]))
    return chosen, acted


async def hold_for_rto(env, state, step, checks_before):
    """Let the flow, waiting on its window or grant, pass its RTO time before the burst.

    The hold ends at a different point of the check's window in each step. A
    check that the model has already seen act is known only as a window,
    which can leave the decrease gates of the burst undecided, so a READ of
    the flow then shows its time (last_prog and last_dec) and settles them.
    """
    rto = min(max(state.rto_hi, SENDER_CLASS["rto_min"]), SENDER_CLASS["rto_max"])
    await ClockCycles(env.dut.clk, rto + (step * RTO_HOLD_STEP) % RTO_HOLD_SPAN)
    timer = env.model.timer.flow_timer(state)
    if timer.rewinds + timer.resends != checks_before:
        await settled_check(env, state.flow, limit=20000)


@cocotb.test()
async def test_modify_inside_burst(dut):
    """A MODIFY of the mode whose CMD_OP write starts around a burst of twelve events of its flow.

    The write leads or trails the burst by -4 to 10 cycles, so that the command
    falls before, inside and after the burst, and FB must match one order that
    the command order rules allow. RTO checks act while the flow waits on its
    window (RTO_MIN 1,000), and each may take any place in that order that its
    window allows.
    """
    env, datapath, rx, host = await sender_bench(dut, seed=607, budget=200000, ack=False,
                                                 tx_stall=0.0)
    model = env.model
    flow = 0x0521
    modes = [Mode.HYBRID, Mode.PULL, Mode.SENDER]
    writes = CommandWrites(env)
    mask = (1 << model.build.stamp_w) - 1
    await env.regs.setup(flow, mode=Mode.SENDER, cls=2, dest=2, path=5, rate=rate_raw(60))
    state = model.flow(flow)
    setup = await env.regs.read_flow(flow)
    if setup.fb is not None:
        adopt_setup_times(env, flow, setup.fb)
    listed = []

    def on_fb(desc, reason, cycle):
        if desc.flow == flow:
            listed.append((desc, model.time.now(cycle)))

    env.fb_listeners.append(on_fb)
    inside = 0
    places = {}
    checks = []
    for step, lead in enumerate(range(-4, 11)):
        mode = modes[step % len(modes)]
        if seq_gt(state.snd_max, state.snd_una):
            env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                                ts_echo=env.now() - 150))
        host.post(flow, 8 * MTU)
        if not await wait_decisions(env, state, state.decisions + 2, limit=8000):
            env.scoreboard.error(f"fewer than 2 decisions before step {step}")
        await ClockCycles(dut.clk, 60)
        timer = model.timer.flow_timer(state)
        if step % RTO_STEP == RTO_STEP - 1:
            await hold_for_rto(env, state, step, timer.rewinds + timer.resends)
        una, top = state.snd_una, state.snd_max
        step_bytes = ((top - una) & 0xFFFFFFFF) // (ACKS + 2)
        now = env.now()
        burst = [
            (FbType.ACK, seq_add(una, step_bytes), dict(ts_echo=now - 200)),
            (FbType.CNP, 0, {}),
            (FbType.NACK, seq_add(una, 2 * step_bytes), {}),
            (FbType.ACK, seq_add(una, 3 * step_bytes), dict(ts_echo=now - 100, ecn=step % 2)),
            (FbType.GRANT, seq_add(una, 40 * MTU), {}),
        ]
        for index in range(4, ACKS + 2):
            burst.append((FbType.ACK, seq_add(una, index * step_bytes), dict(ts_echo=now - 100)))
        words = [pack_fb(kind, flow, gen=state.gen, offset=offset, **extra)
                 for kind, offset, extra in burst]
        burst = [(kind, offset) for kind, offset, _ in burst]
        snapshot = copy.deepcopy(model)
        timer = model.timer.flow_timer(state)
        checks_before = timer.rewinds + timer.resends
        listed.clear()
        rate = rate_raw(30 + 5 * step)
        args = (mode, state.cls, Policy.FIXED, state.path, state.dest, rate)
        await env.regs._stage(env.regs.CMD_FLOW, flow)
        await env.regs._stage(env.regs.CMD_ARGS,
                              cmd_args_word(mode, state.cls, Policy.FIXED, state.path))
        await env.regs._stage(env.regs.CMD_DEST, state.dest)
        await env.regs._stage(env.regs.CMD_RATE, rate)

        # The command and the burst race
        writes.times.clear()
        if lead < 0:
            for word in words:
                env.send_fb(word)
            await ClockCycles(dut.clk, -lead)
        command = cocotb.start_soon(env.regs.modify(flow, mode=mode, path=state.path, rate=rate,
                                                    dest=state.dest, cls=state.cls))
        if lead >= 0:
            await ClockCycles(dut.clk, lead)
            for word in words:
                env.send_fb(word)
        result = await command
        await ClockCycles(dut.clk, 30)
        events = list(listed)
        read = await env.regs.read_flow(flow)
        if read.fb is None:
            continue
        if len(writes.times) != 2:
            env.scoreboard.error(f"step {step}: saw {len(writes.times)} CMD_OP writes, not the "
                                 f"MODIFY and the READ")
            continue
        outcomes = timed_orders(snapshot, flow, args, writes.times[0], result.done_now, events,
                                read.done_now)
        found = [(place, alt, acted) for place, alt, acted in outcomes
                 if timed_matches(read.fb, alt, mask)]
        if not found:
            seen = {name: getattr(read.fb, name) for name in FB_FIELDS}
            env.scoreboard.error(f"step {step}: FB {seen} matches no order of the MODIFY and the "
                                 f"RTO check among {len(events)} events that the order rules "
                                 f"allow (orders {[place for place, _, _ in outcomes]})")
            continue
        chosen, acted = merged_state(env, f"step {step}", found)
        matches = sorted({place for (place, _), _, _ in found})
        places[lead] = "".join(str(place) for place in matches)
        if acted is not None:
            checks.append(f"{step}:{''.join(str(gap) for (_, gap), _, _ in found)}")
        # The command fell inside the burst when every matching order puts it
        # after the burst's first event and before its last
        keys = [(desc.kind, desc.offset if desc.kind != FbType.CNP else 0) for desc, _ in events]
        marks = [index for index, key in enumerate(keys) if key in burst]
        if len(marks) == len(burst) and all(marks[0] < place <= marks[-1] for place in matches):
            inside += 1
            cover.hit("modify_between_events_of_one_flow")
        live = model.flows[flow]
        # The live timer learns a check that only the READ shows
        timer = model.timer.flow_timer(live)
        known = timer.rewinds + timer.resends
        if acted is not None and known == checks_before:
            model.timer.apply(live, acted[0], acted[1], acted[2], "read")
        for name in COPY_FIELDS:
            setattr(live, name, getattr(chosen, name))
        live.interval_raw = None
        live.intervals = sorted(set(live.intervals) | set(chosen.intervals))
        live.modes = set(live.modes) | {model.flow_mode(live)}
        live.settle_time = env.now()
        model.timer.reconcile(live, read.fb, read.done_now, read.tx)
    figure("modify_places_by_lead", " ".join(f"{lead}:{text}" for lead, text in places.items()))
    figure("modify_inside_burst", inside, ">=1")
    figure("modify_steps_with_rto_check", " ".join(checks) or 0)
    figure("modify_rto_rewinds", model.timer.flow_timer(state).rewinds)
    if not inside:
        env.scoreboard.error("no step showed the MODIFY inside the burst")
    if not await env.drain(limit=20000, quiet_cycles=1200):
        env.scoreboard.error("traffic did not drain")
    env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                        ts_echo=env.now() - 50))
    await settled_check(env, flow, limit=20000)
    env.finish()
