import copy

import cocotb
from cocotb.triggers import ClockCycles

from tb import cover
from tb.bench import rate_raw
from tb.desc import CmdOp, FbType, Mode, Policy, cmd_args_word, pack_fb, seq_add, seq_gt
from tb.env import figure
from test_sender import (COPY_FIELDS, FB_FIELDS, command_alternatives, fb_matches, sender_bench,
                         wait_decisions)

MTU = 4096


@cocotb.test()
async def test_modify_inside_burst(dut):
    """A MODIFY of the mode whose CMD_OP write starts around a burst of five events of its flow.

    The write leads or trails the burst by -4 to 10 cycles, so that the command
    falls before, inside and after the burst, and FB must match one order.
    """
    env, datapath, rx, host = await sender_bench(dut, seed=607, budget=200000, ack=False,
                                                 tx_stall=0.0)
    model = env.model
    flow = 0x0521
    modes = [Mode.HYBRID, Mode.PULL, Mode.SENDER]
    await env.regs.setup(flow, mode=Mode.SENDER, cls=2, dest=2, path=5, rate=rate_raw(60))
    state = model.flow(flow)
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
        quarter = ((top - una) & 0xFFFFFFFF) // 4
        now = env.now()
        words = [
            pack_fb(FbType.ACK, flow, gen=state.gen, offset=seq_add(una, quarter),
                    ts_echo=now - 200),
            pack_fb(FbType.CNP, flow, gen=state.gen),
            pack_fb(FbType.NACK, flow, gen=state.gen, offset=seq_add(una, 2 * quarter)),
            pack_fb(FbType.ACK, flow, gen=state.gen, offset=seq_add(una, 3 * quarter),
                    ts_echo=now - 100, ecn=step % 2),
            pack_fb(FbType.GRANT, flow, gen=state.gen, offset=seq_add(una, 40 * MTU)),
        ]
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
        outcomes = command_alternatives(snapshot, CmdOp.MODIFY, flow, args, result.issue_now,
                                        events)
        matches = [place for place, alt in outcomes if fb_matches(read.fb, alt)]
        if not matches:
            seen = {name: getattr(read.fb, name) for name in FB_FIELDS}
            env.scoreboard.error(f"step {step}: FB {seen} matches no order of the MODIFY among "
                                 f"{len(events)} events")
            continue
        places[lead] = "".join(str(place) for place in matches)
        # Only an order that no place at either end matches proves the command fell inside
        if all(0 < place < len(events) for place in matches):
            inside += 1
            cover.hit("modify_between_events_of_one_flow")
        chosen = dict(outcomes)[matches[-1]]
        live = model.flows[flow]
        for name in COPY_FIELDS:
            setattr(live, name, getattr(chosen, name))
        live.interval_raw = None
        live.intervals = sorted(set(live.intervals) | set(chosen.intervals))
        live.modes = set(live.modes) | {model.flow_mode(live)}
        live.settle_time = env.now()
    figure("modify_places_by_lead", " ".join(f"{lead}:{text}" for lead, text in places.items()))
    figure("modify_inside_burst", inside, ">=1")
    if not await env.drain(limit=20000, quiet_cycles=1200):
        env.scoreboard.error("traffic did not drain")
    env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=state.snd_max,
                        ts_echo=env.now() - 50))
    await ClockCycles(dut.clk, 40)
    await env.regs.check_flow(flow)
    env.finish()
