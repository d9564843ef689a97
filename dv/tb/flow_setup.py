import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from .desc import CmdOp, Mode, Policy, cmd_args_word
from .env import CLOCK_PERIOD_NS
from .regs import Regs

# After this many commands whose first CMD_STATUS read found them done, the
# first read moves a cycle earlier, so that a faster command path is followed.
PROBE_PERIOD = 64


def sim_cycle():
    return int(get_sim_time(unit="ns")) // CLOCK_PERIOD_NS


async def setup_flows(env, flows_by_class, rate, mode=Mode.PULL, policy=Policy.FIXED):
    """SETUP many flows, with the port monitor paused; returns the slowest command in cycles.

    Path and destination are the class index. Nothing may be posted to these
    flows yet, so no decision can appear. The staging registers are written
    once per class, and only CMD_FLOW and CMD_OP per flow. The next flow is
    staged while the command runs, since the command has copied CMD_FLOW, and
    CMD_STATUS is first read about when the commands before it completed.
    """
    regs, model, clk = env.regs, env.model, env.dut.clk
    lead = 0
    since_probe = 0
    slowest = 0

    async def poll(delay):
        if delay:
            await ClockCycles(clk, delay)
        for _ in range(Regs.POLL_LIMIT):
            issued = sim_cycle()
            status = await regs.rd(Regs.CMD_STATUS)
            if not status & 1:
                return status, issued
        return None, None

    # Nothing is posted, so m_axis_tx_tvalid must stay low
    offered = [sim_cycle()] if str(env.dut.m_axis_tx_tvalid.value) == "1" else []

    async def watch():
        await RisingEdge(env.dut.m_axis_tx_tvalid)
        offered.append(sim_cycle())

    watcher = cocotb.start_soon(watch())
    # The stall patterns pause to save their per-cycle work, and restart from their seeds after
    stall = env.stall
    env.set_stall(0.0, 0.0)
    env.sleeping = True
    try:
        for cls, flows in flows_by_class.items():
            args = (mode, cls, policy, cls, cls, rate)
            await regs._stage(Regs.CMD_ARGS, cmd_args_word(mode, cls, policy, cls))
            await regs._stage(Regs.CMD_DEST, cls)
            await regs._stage(Regs.CMD_RATE, rate)
            await regs._stage(Regs.CMD_FLOW, flows[0])
            for index, flow in enumerate(flows):
                await regs.wr(Regs.CMD_OP, int(CmdOp.SETUP))
                start = sim_cycle()
                _, gen = model.command(CmdOp.SETUP, flow, args, model.time.now(start))
                # One read and one write in flight, as the register port allows
                reader = cocotb.start_soon(poll(lead))
                if index + 1 < len(flows):
                    await regs._stage(Regs.CMD_FLOW, flows[index + 1])
                status, issued = await reader
                done = sim_cycle()
                if status is None:
                    env.scoreboard.error(f"SETUP of flow {flow} still busy after "
                                         f"{Regs.POLL_LIMIT} polls")
                    return slowest
                seen_gen = (status >> 8) & 0xFF
                if gen is None and not status & 2 and model.setup_seen(flow, seen_gen):
                    gen = seen_gen
                if status & 2 or (status >> 8) & 0xFF != gen:
                    env.scoreboard.error(f"SETUP of flow {flow}: status {status:#x}, "
                                         f"expected gen {gen}")
                model.command_done(CmdOp.SETUP, flow, model.time.now(done))
                slowest = max(slowest, done - start)

                # Follow the command time with the first read
                if issued - start > lead:
                    lead += 1
                    since_probe = 0
                else:
                    since_probe += 1
                    if since_probe >= PROBE_PERIOD and lead:
                        lead -= 1
                        since_probe = 0
    finally:
        watcher.cancel()
        env.set_stall(*stall)
        env.sleeping = False
        env.wake_event.set()
        await RisingEdge(clk)
    if offered:
        env.scoreboard.error(f"a decision was offered in cycle {offered[0]} while flows were "
                             f"set up with nothing posted")
    return slowest

