import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bench, rate_raw
from tb.desc import Drop, Mode, pack_req
from tb.regs import OKAY, Regs

MTU = 4096
OUTPUTS_LOW_IN_RESET = ("m_axis_tx_tvalid", "m_axis_grant_tvalid", "irq", "s_axil_awready",
                        "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                        "s_axis_fb_tready", "s_axis_req_tready")


def watch_outputs(env, names, label, record=None):
    """Report any of these outputs high from now until the returned stop() is called.

    With a record list, the cycles are collected instead, for a check made later.
    """
    active = [True]

    def hook(cycle):
        if not active[0]:
            return
        for name in names:
            if str(getattr(env.dut, name).value) != "0":
                if record is None:
                    env.scoreboard.error(f"{name} = {getattr(env.dut, name).value} {label}")
                else:
                    record.append((cycle, name))

    env.cycle_hooks.append(hook)

    def stop():
        active[0] = False
    return stop


def forget_traffic(env, datapath, rx, host):
    env.scheduled.clear()
    env.fb_source.clear()
    env.req_source.clear()
    rx.flows.clear()
    datapath.last_ack_time.clear()
    datapath.held.clear()
    host.posted.clear()
    env.regs.forget()


async def traffic(env, host, flows, rng, size=(20000, 90000)):
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=index % 4, dest=index, path=index % 16,
                             rate=rate_raw(rng.uniform(40, 200)))
    for flow in flows:
        host.post(flow, rng.randint(*size))


async def run_reset(env, datapath, rx, host, cycles):
    """Assert reset now, with traffic in flight, and release it; returns the release cycle."""
    dut = env.dut
    dut.rst_n.value = 0
    env.in_reset = True
    await ClockCycles(dut.clk, 1)
    stop = watch_outputs(env, OUTPUTS_LOW_IN_RESET, "while rst_n is low")
    await ClockCycles(dut.clk, cycles)
    stop()
    forget_traffic(env, datapath, rx, host)
    env.model.reset_state()
    return stop


async def check_after_init(env, flows):
    """Every flow invalid with generation 0 and all-zero words; counters cleared."""
    for flow in flows:
        result = await env.regs.read_flow(flow)
        if result.fb is None:
            continue
        nonzero = [name for name, value in vars(result.fb).items() if value] + \
            [f"tx.{name}" for name, value in vars(result.tx).items() if value]
        if nonzero:
            env.scoreboard.error(f"flow {flow} after reset has non-zero fields {nonzero}")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with every port busy, a read offered in the first cycle after it, traffic again."""
    env, datapath, rx, host = await bench(dut, seed=201, budget=90000, raw_axil=True)
    rng = env.rng
    flows = rng.sample(range(env.model.build.num_flows), 12)
    await traffic(env, host, flows, rng)
    await ClockCycles(dut.clk, 1500)
    if env.scoreboard.decisions == 0 or env.fb_accepted == 0:
        env.scoreboard.error("no traffic before the reset")
    for flow in flows:
        host.post(flow, 50000)

    # Reset in mid-traffic
    await run_reset(env, datapath, rx, host, 17)

    # Offered during init: a POST and a read in the first cycle after reset
    env.send_req(pack_req(flows[0], 0, 1000))
    access = env.regs.access
    access.offer_read(Regs.TIME_LO)
    first_transfer = []
    env.req_listeners.append(lambda desc, reason, cycle: first_transfer.append(cycle))
    seen_high = []
    stop = watch_outputs(env, ("m_axis_tx_tvalid", "m_axis_grant_tvalid", "s_axis_fb_tready",
                               "s_axis_req_tready"), "during init", seen_high)
    release = env.cycle
    dut.rst_n.value = 1
    env.in_reset = False
    value, resp = await access.read(Regs.TIME_LO, offered=True)
    if resp != OKAY or value > env.cycle - release + 2:
        env.scoreboard.error(f"TIME_LO in the first cycle after reset reads {value} resp {resp}, "
                             f"{env.cycle - release} cycles after the release")

    # Init: STATUS and CMD_STATUS busy, streams closed
    status = await env.regs.rd(Regs.STATUS)
    cmd_status = await env.regs.rd(Regs.CMD_STATUS)
    if status & 1 or not status & 2 or not cmd_status & 1:
        env.scoreboard.error(f"during init STATUS {status:#x}, CMD_STATUS {cmd_status:#x}")
    last_busy = env.cycle
    while True:
        status = await env.regs.rd(Regs.STATUS)
        if status & 1:
            break
        last_busy = env.cycle
        if env.cycle - release > 4 * env.model.build.num_flows + 100:
            env.scoreboard.error("init not done within 4 x num_flows cycles")
            break
    stop()
    for cycle, name in seen_high:
        if cycle < last_busy - 2:
            env.scoreboard.error(f"{name} high at cycle {cycle}, while STATUS still showed init "
                                 f"(read at {last_busy})")
            break
    if first_transfer and first_transfer[0] < last_busy - 2:
        env.scoreboard.error(f"request taken at cycle {first_transfer[0]}, before init done "
                             f"(STATUS busy at {last_busy})")
    await ClockCycles(dut.clk, 20)
    if not first_transfer:
        env.scoreboard.error("the POST offered during init was not taken after init")

    await env.regs.set_time(1 << 24)
    await check_after_init(env, flows)
    await env.regs.check_counters(reasons=[Drop.BAD_TYPE, Drop.RESERVED, Drop.FLOW_RANGE,
                                           Drop.DEST_RANGE])

    # Traffic again, generations start over
    await traffic(env, host, flows, rng)
    for flow in flows:
        if env.model.flow(flow).gen != 1:
            env.scoreboard.error(f"flow {flow} gen {env.model.flow(flow).gen} after reset")
    drained = await env.drain(limit=50000, quiet_cycles=1500)
    if not drained:
        env.scoreboard.error("traffic after reset did not drain")
    env.scoreboard.check_quiet()
    for flow in flows:
        await env.regs.check_flow(flow)
    await env.regs.check_counters()
    env.finish()


@cocotb.test()
async def test_reset_during_init(dut):
    """A reset in the middle of init restarts it; commands written during init start nothing."""
    env, datapath, rx, host = await bench(dut, seed=202, budget=60000)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    env.model.reset_state()
    env.regs.forget()
    await ClockCycles(dut.clk, 300)
    await env.regs.wr(Regs.CMD_FLOW, 5)
    await env.regs.wr(Regs.CMD_DEST, 1)
    await env.regs.wr(Regs.CMD_RATE, rate_raw(10))
    await env.regs.wr(Regs.CMD_OP, 1)
    status = await env.regs.rd(Regs.STATUS)
    if status & 1:
        env.scoreboard.error("init done 300 cycles after reset")
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    start = env.cycle
    await env.wait_init()
    cycles = env.cycle - start
    if cycles > 4 * env.model.build.num_flows + 200:
        env.scoreboard.error(f"init took {cycles} cycles")
    env.log.info("init took %d cycles", cycles)
    await env.regs.set_time(1 << 22)
    result = await env.regs.read_flow(5)
    if result.fb is not None and result.fb.valid:
        env.scoreboard.error("SETUP written during init took effect")
    env.finish()
