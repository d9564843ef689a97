from .datapath import Datapath, Host, Receiver
from .env import Env
from .model import interval_in_bound


def rate_raw(bytes_per_cycle):
    """Q8.24 raw value of a rate in bytes per cycle."""
    return min(int(round(bytes_per_cycle * (1 << 24))), (1 << 32) - 1)


async def bench(dut, seed, budget, tx_stall=0.05, grant_stall=0.05, receiver=True,
                rx_window=65536, ack_delay=(60, 160), duplicate=0.0, time_value=1 << 20,
                ack=True, raw_axil=False, loss=0.0, cnp=0.0, ecn=0.0):
    """Environment after reset and init, with the datapath, receiver and host models."""
    env = Env(dut, seed=seed, tx_stall=tx_stall, grant_stall=grant_stall, cycle_budget=budget,
              raw_axil=raw_axil)
    await env.start(time_value)
    rx = Receiver(env, window=rx_window, enabled=receiver)
    datapath = Datapath(env, delay=ack_delay, duplicate=duplicate, receiver=rx, ack=ack,
                        loss=loss, cnp=cnp, ecn=ecn)
    host = Host(env)
    return env, datapath, rx, host


async def adopt_intervals(env, flows):
    """Check each flow's interval against the bound, then pace the model on it."""
    for flow in flows:
        result = await env.regs.read_flow(flow)
        state = env.model.flow(flow)
        if result.fb is None:
            continue
        if interval_in_bound(result.fb.interval, state.rate):
            state.interval_raw = result.fb.interval
        else:
            env.scoreboard.error(f"flow {flow}: interval {result.fb.interval:#x} outside "
                                 f"2^-16 of 2^48/{state.rate}")


def bank_flows(bank, count, start=0, limit=16384):
    """Flow IDs whose nibbles XOR to one bank."""
    flows = []
    flow = start
    while len(flows) < count and flow < limit:
        if (flow ^ (flow >> 4) ^ (flow >> 8) ^ (flow >> 12)) & 0xF == bank:
            flows.append(flow)
        flow += 1
    return flows


async def calibrate_time(env, datapath, host, flow, cls=0):
    """Align the model's time base with the engine's event time.

    One packet of a scratch flow is acknowledged by hand; the feedback
    pipeline stores the transfer time of the ACK in last_prog, exactly in a
    build with sender-mode arithmetic. The flow is torn down afterwards.
    """
    from cocotb.triggers import ClockCycles
    from .desc import FbType, Mode, pack_fb
    model = env.model
    await env.regs.setup(flow, mode=Mode.SENDER, cls=cls, dest=0, path=0, rate=rate_raw(100))
    state = model.flow(flow)
    datapath.hold(flow)
    host.post(flow, 256)
    start = env.cycle
    while not state.decisions and env.cycle - start < 2000:
        await ClockCycles(env.dut.clk, 5)
    if not state.decisions:
        env.scoreboard.error("time calibration: the scratch flow sent nothing")
        return None
    datapath.held.pop(flow, None)
    mask = (1 << model.build.stamp_w) - 1
    deltas = []
    # Lone ACKs; the smallest offset is the one closest to the transfer
    for step in range(4):
        env.send_fb(pack_fb(FbType.ACK, flow, gen=state.gen, offset=64 * (step + 1),
                            ts_echo=state.last_ts))
        await ClockCycles(env.dut.clk, 40)
        transfer = state.last_prog_lo + model.early()
        result = await env.regs.read_flow(flow)
        delta = (result.fb.last_prog - transfer) & mask
        if delta >= 1 << (model.build.stamp_w - 1):
            delta -= 1 << model.build.stamp_w
        deltas.append(delta)
    env.log.info("time calibration offsets %s", deltas)
    delta = min(deltas)
    if abs(delta) > 8:
        env.scoreboard.error(f"time calibration: last_prog differs from the transfer time "
                             f"by {delta} cycles")
    model.time.adjust(delta)
    await env.regs.teardown(flow)
    return delta
