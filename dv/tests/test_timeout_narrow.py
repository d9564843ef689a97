import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bench, rate_raw
from tb.desc import Mode
from tb.env import figure
from tb.timeouts import FAIL_THRESHOLD, RESEND_LATE, Loss, checks_of, end_checks, wait_for

# Runs on the narrow build, whose 20-bit stored times alias after 2^20 cycles.
RCC_BUILD = "narrow"

STAMP_W = 20
MTU = 4096
PULL_CLASS = 1
RTO_MIN = 2000
RTO_MAX = 16000


@cocotb.test()
async def test_rto_after_alias(dut):
    """A flow idle for almost a stored-time period loses its next packet.

    Its last_prog then reads as recent when the send's own deadline comes, so
    the check waits until last_prog reads old again. Another flow, idle as
    long, sends once and is acknowledged, and must not time out.
    """
    budget = (1 << STAMP_W) + 80000
    env, datapath, rx, host = await bench(dut, seed=921, budget=budget, tx_stall=0.0)
    if env.model.build.stamp_w != STAMP_W:
        env.scoreboard.error(f"model stamp_w {env.model.build.stamp_w}, run RCC_BUILD=narrow")
    env.model.timer.enabled = True
    await env.regs.wr(FAIL_THRESHOLD, 15)
    env.model.timer.fail_threshold = 15
    await env.regs.set_class(PULL_CLASS, rto_min=RTO_MIN)
    await env.regs.set_class(PULL_CLASS, bdp=16 * MTU, rto_min=RTO_MIN, rto_max=RTO_MAX)
    loss = Loss(env, datapath)
    near, past = 0x0101, 0x0232
    flows = (near, past)
    for index, flow in enumerate(flows):
        await env.regs.setup(flow, mode=Mode.PULL, cls=PULL_CLASS, dest=index, path=index,
                             rate=rate_raw(100))
    host.post(near, MTU)
    if not await wait_for(env, lambda: env.model.flow(near).snd_una == MTU, 3000):
        env.scoreboard.error("first packet of the near flow not acknowledged")
    await env.drain(limit=4000, quiet_cycles=300)

    # The next send comes 1,000 cycles before last_prog reads as recent again
    acked = env.model.flow(near).last_prog_hi
    await env.idle(acked + (1 << STAMP_W) - RTO_MIN // 2 - 600 - env.now())
    host.post(past, MTU)
    if not await wait_for(env, lambda: env.model.flow(past).snd_una == MTU, 3000):
        env.scoreboard.error("first packet of the past flow not acknowledged")
    while env.now() < acked + (1 << STAMP_W) - RTO_MIN // 2:
        await ClockCycles(dut.clk, 16)
    loss.lose(near, "ack")
    host.post(near, MTU)
    sent = env.now()
    if not await wait_for(env, lambda: loss.resends[near], 2 * RTO_MIN + RESEND_LATE + 2000):
        env.scoreboard.error(f"near flow never resent: check {env.model.flow(near).timer.window}")
    else:
        figure("alias_rto_resend_after_send", loss.resends[near][0][0] - sent,
               f"{RTO_MIN} to {2 * RTO_MIN + RESEND_LATE}")

    await end_checks(env, list(flows))
    for flow, expected in ((near, 1), (past, 0)):
        rewinds, resends = checks_of(env, flow)
        if rewinds != expected or resends:
            env.scoreboard.error(f"flow {flow}: {rewinds} rewinds and {resends} RTS resends, "
                                 f"expected {expected} and 0")
    env.finish()
