import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import adopt_intervals, bench, calibrate_time, rate_raw
from tb.desc import CmdOp, Mode, Policy
from tb.env import figure
from tb.readback import QUIET_CYCLES, ReadbackStats, check_readback, quiesce
from tb.loopback import LoopbackRxModel
from tb.rx_model import RxDatapath, rts_word

MTU = 4096
SCRATCH_FLOW = 0x3FFF
SAMPLE = 64

# Classes 0 and 1 default to pull, 2 to sender and 3 to hybrid. The lowest
# sender rate keeps one packet's spacing under half the quiet window.
RATE_MIN = rate_raw(8)
SENDER_CLASS = dict(target_delay=600, md_shift=3, ai_rate=rate_raw(0.5), ai_window=512,
                    rate_max=rate_raw(180), rate_min=RATE_MIN, window_max=24 * MTU,
                    rto_min=1000, rto_max=200000)
CLASSES = {
    0: dict(bdp=16 * MTU, quantum=4096),
    1: dict(bdp=5 * MTU + 300, quantum=12000, **SENDER_CLASS),
    2: dict(mode=Mode.SENDER, bdp=12 * MTU, quantum=8192, **SENDER_CLASS),
    3: dict(mode=Mode.HYBRID, bdp=20 * MTU, quantum=6000, **dict(SENDER_CLASS, md_shift=2)),
    4: dict(bdp=1 << 20, quantum=20000, **SENDER_CLASS),
}
RX_FLOWS = 16


@cocotb.test()
async def test_readback_after_quiescence(dut):
    """Random traffic in every mode with both outputs stalled, then READ and compare at rest."""
    env, datapath, receiver, host = await bench(dut, seed=701, budget=400000, tx_stall=0.2,
                                                grant_stall=0.25, ack_delay=(60, 500),
                                                duplicate=0.03, loss=0.02, cnp=0.03, ecn=0.04)
    model = env.model
    rng = env.rng
    for cls, config in CLASSES.items():
        await env.regs.set_class(cls, **config)
    await calibrate_time(env, datapath, host, SCRATCH_FLOW, cls=2)

    # Sender flows
    candidates = [flow for flow in range(model.build.num_flows) if flow != SCRATCH_FLOW]
    flows = rng.sample(candidates, 128)
    modes = {}
    for flow in flows:
        cls = rng.choice(list(CLASSES))
        mode = rng.choice([Mode.PULL, Mode.SENDER, Mode.HYBRID, Mode.CLASS])
        await env.regs.setup(flow, mode=mode, cls=cls, dest=rng.randrange(model.build.num_dests),
                             policy=rng.choice(list(Policy)), path=rng.randrange(16),
                             rate=rate_raw(rng.uniform(12, 200)))
        modes[model.flow_mode(model.flow(flow))] = modes.get(model.flow_mode(model.flow(flow)),
                                                            0) + 1
    await adopt_intervals(env, flows)
    figure("readback_flows_by_mode", "/".join(f"{Mode(m).name}:{n}"
                                              for m, n in sorted(modes.items())))

    # Receive side, so that m_axis_grant carries traffic under its own stalls.
    # Unscheduled bytes keep arriving while a sender holds a slot, so a grant
    # may start at a granted_end that an RX_PROG raised after its choice.
    rx = LoopbackRxModel(env)
    rx_datapath = RxDatapath(env, rx)
    rx_flows = rng.sample([flow for flow in candidates if flow not in flows], RX_FLOWS)
    for index, flow in enumerate(rx_flows):
        rx.expect_setup(flow, index % 8)
        result = await env.regs.command(CmdOp.RX_SETUP, flow, cls=index % 8, check=False)
        if result.error:
            env.scoreboard.error(f"RX_SETUP of flow {flow} failed")
        rx_datapath.enabled.add(flow)
    rx_demand = {flow: 0 for flow in rx_flows}

    stats = ReadbackStats()
    for round_index in range(2):
        for flow in flows:
            for _ in range(rng.randint(1, 3)):
                size = rng.randint(1, 60000)
                env.after(rng.randint(10, 8000), lambda flow=flow, size=size: host.post(flow, size))
        for flow in rx_flows:
            for _ in range(rng.randint(1, 3)):
                rx_demand[flow] += rng.randint(1, 40000)
                word = rts_word(flow, 1, rx_demand[flow])
                env.after(rng.randint(10, 8000), lambda word=word: env.send_fb(word))
        await ClockCycles(dut.clk, 8100)
        await quiesce(env, limit=150000)
        env.scoreboard.check_quiet()
        rx.check_drained(rx_flows)
        sample = rng.sample(flows, SAMPLE)
        for flow in sample:
            await check_readback(env, flow, stats)
    figure("readback_flows_read", stats.flows, f">={2 * SAMPLE}")
    figure("readback_fields_compared", stats.fields)
    figure("readback_brackets_adopted", stats.bracketed)
    figure("readback_fields_not_compared",
           "/".join(f"{name}:{count}" for name, count in sorted(stats.not_compared.items()))
           or "0", "0")
    figure("readback_decisions", env.scoreboard.decisions)
    figure("readback_grants", rx.grants_seen)
    figure("readback_quiet_cycles", QUIET_CYCLES)
    if sum(stats.not_compared.values()) > SAMPLE // 8:
        env.scoreboard.error(f"fields left uncompared: {stats.not_compared}")
    if rx.grants_seen == 0:
        env.scoreboard.error("no grant left m_axis_grant, so its backpressure was not exercised")
    env.finish()
