from cocotb.triggers import ClockCycles

from .desc import DecKind, FbType, pack_fb, seq_add, seq_gt
from .timer_model import CHECK_LATE, TimerModel

# A check acts within CHECK_LATE of its time, and its rewound decision follows
# within a pass and the ready bound.
RESEND_LATE = CHECK_LATE + 200
FAIL_THRESHOLD = 0x0034


class Loss:
    """ACKs of chosen flows are lost until the flow resends after a timeout.

    After the first resend a flow is acknowledged normally ("ack"), by one
    late cumulative ACK for everything sent before the loss ("cumulative"),
    held until the test releases it ("hold"), or never ("never").
    """

    def __init__(self, env, datapath):
        self.env = env
        self.datapath = datapath
        self.after = {}
        self.top = {}
        self.last = {}
        self.resends = {}
        env.scoreboard.listeners.append(self.on_decision)

    def lose(self, flow, after="ack"):
        self.datapath.hold(flow)
        self.after[flow] = after
        self.top[flow] = None
        self.last[flow] = None
        self.resends.setdefault(flow, [])

    def on_decision(self, dec, ts, state):
        flow = dec.flow
        if flow not in self.after or dec.kind != DecKind.DATA:
            return
        last = self.last[flow]
        self.last[flow] = dec.seq
        end = seq_add(dec.seq, dec.len)
        if self.top[flow] is None or seq_gt(end, self.top[flow]):
            self.top[flow] = end
        if last is None or seq_gt(dec.seq, last):
            return

        # A decision not beyond the one before starts a resend
        self.resends[flow].append((ts, dec.seq))
        after = self.after[flow]
        if after == "never":
            self.datapath.held[flow] = []
            return
        if after == "hold":
            return
        del self.after[flow]
        self.datapath.held.pop(flow, None)
        if after == "ack":
            self.datapath._schedule_ack(dec)
        else:
            word = pack_fb(FbType.ACK, flow, gen=dec.gen, offset=self.top[flow], ts_echo=dec.ts,
                           dest=dec.dest, path=dec.path)
            self.env.after(self.env.rng.randint(100, 300), lambda: self.env.send_fb(word))


async def wait_for(env, predicate, limit, step=16):
    start = env.cycle
    while not predicate():
        if env.cycle - start > limit:
            return False
        await ClockCycles(env.dut.clk, step)
    return True


async def transferred(env, log, count, limit):
    """Wait cycle by cycle until log.events holds count beats; a shortfall is an error."""
    if await wait_for(env, lambda: len(log.events) >= count, limit, step=1):
        return True
    env.scoreboard.error(f"{len(log.events)} of {count} beats taken in {limit} cycles")
    return False


def checks_of(env, flow):
    state = env.model.flow(flow)
    timer = TimerModel.flow_timer(state)
    return timer.rewinds, timer.resends


def lateness(env, flows):
    """Latest cycle by which a seen check acted, after its time was reached."""
    worst = 0
    for flow, gen, check in env.model.timer.history:
        if flow in flows and check.seen:
            worst = max(worst, check.high - check.reach)
    return worst


async def end_checks(env, flows, drain_limit=60000):
    if not await env.drain(limit=drain_limit, quiet_cycles=1500):
        env.scoreboard.error("traffic did not drain")
    env.scoreboard.check_quiet()
    for flow in flows:
        state = env.model.flow(flow)
        if state.valid and state.snd_una != state.post_end:
            env.scoreboard.error(f"flow {flow}: snd_una {state.snd_una:#x} short of post_end "
                                 f"{state.post_end:#x} at the end")
        await env.regs.check_flow(flow)
    await env.regs.check_counters()
    await env.model.timer.check_counters(env)


def expect_checks(env, flows, rewinds=None, resends=None):
    for flow in flows:
        seen_rewinds, seen_resends = checks_of(env, flow)
        if rewinds is not None and seen_rewinds != rewinds:
            env.scoreboard.error(f"flow {flow}: {seen_rewinds} RTO rewinds, expected {rewinds}")
        if resends is not None and seen_resends != resends:
            env.scoreboard.error(f"flow {flow}: {seen_resends} RTS resends, expected {resends}")
