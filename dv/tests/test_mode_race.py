import copy

import cocotb
from cocotb.triggers import ClockCycles

from tb import cover
from tb.bench import rate_raw
from tb.desc import FbType, Mode, Policy, cmd_args_word, pack_fb, seq_add, seq_gt
from tb.env import figure
from test_sender import (COPY_FIELDS, FB_FIELDS, CommandWrites, adopt_setup_times,
                         command_orders, order_matches, same_state, sender_bench, settled_check,
                         wait_decisions)

MTU = 4096
# A command takes a slot that the ports leave free, or one in 8 while they
# have events waiting, so the burst must be longer than 8 events for the
# command to fall inside it.
ACKS = 9


@cocotb.test()
async def test_modify_inside_burst(dut):
    """A MODIFY of the mode whose CMD_OP write starts around a burst of twelve events of its flow.

    The write leads or trails the burst by -4 to 10 cycles, so that the command
    falls before, inside and after the burst, and FB must match one order that
    the command order rules allow.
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
    for step, lead in enumerate(range(-4, 11)):
        mode = modes[step % len(modes)]
        if seq_gt(state.snd_max, state.snd_una):
            env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                                ts_echo=env.now() - 150))
        host.post(flow, 8 * MTU)
        if not await wait_decisions(env, state, state.decisions + 2, limit=8000):
            env.scoreboard.error(f"fewer than 2 decisions before step {step}")
        await ClockCycles(dut.clk, 60)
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
        outcomes = command_orders(snapshot, flow, args, writes.times[0], result.done_now, events)
        matches = [place for place, alt in outcomes if order_matches(read.fb, alt, mask)]
        if not matches:
            seen = {name: getattr(read.fb, name) for name in FB_FIELDS}
            env.scoreboard.error(f"step {step}: FB {seen} matches no order of the MODIFY among "
                                 f"{len(events)} events that the command order rules allow "
                                 f"(places {[place for place, _ in outcomes]})")
            continue
        chosen = same_state(env, f"step {step}", outcomes, matches)
        places[lead] = "".join(str(place) for place in matches)
        # The command fell inside the burst when every matching order puts it
        # after the burst's first event and before its last
        keys = [(desc.kind, desc.offset if desc.kind != FbType.CNP else 0) for desc, _ in events]
        marks = [index for index, key in enumerate(keys) if key in burst]
        if len(marks) == len(burst) and all(marks[0] < place <= marks[-1] for place in matches):
            inside += 1
            cover.hit("modify_between_events_of_one_flow")
        live = model.flows[flow]
        for name in COPY_FIELDS:
            setattr(live, name, getattr(chosen, name))
        live.interval_raw = None
        live.intervals = sorted(set(live.intervals) | set(chosen.intervals))
        live.modes = set(live.modes) | {model.flow_mode(live)}
        live.settle_time = env.now()
    figure("modify_places_by_lead", " ".join(f"{lead}:{text}" for lead, text in places.items()))
    figure("modify_inside_burst", inside, ">=1")
    if not inside:
        env.scoreboard.error("no step showed the MODIFY inside the burst")
    if not await env.drain(limit=20000, quiet_cycles=1200):
        env.scoreboard.error("traffic did not drain")
    env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                        ts_echo=env.now() - 50))
    await settled_check(env, flow, limit=20000)
    env.finish()
