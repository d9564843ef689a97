import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bench, rate_raw
from tb.counters import CounterModel
from tb.desc import FbType, Mode, Policy, pack_fb, pack_req, seq_add
from tb.env import figure
from tb.readback import quiesce
from tb.timeouts import transferred

RCC_BUILDS = "layout full narrow"

MTU = 4096
# A run outlasts the 256 cycles in which the command must complete, so the
# command lands inside it even at one beat per cycle
RUN = 300
NEW_CLASS = 1
# Cycles in which a run's beats must all be taken
BEATS_LIMIT = 4000


class FlowLog:
    """Transfer times of one flow's events."""

    def __init__(self, env):
        self.env = env
        self.flow = None
        self.events = []
        env.fb_listeners.append(self._add)
        env.req_listeners.append(self._add)

    def _add(self, desc, reason, cycle):
        if desc.flow == self.flow:
            self.events.append(self.env.model.time.now(cycle))

    def start(self, flow):
        self.flow = flow
        self.events = []


def run_words(env, state, kind):
    """Beats of one kind for the flow, each accepted while the flow is valid."""
    flow, gen = state.flow, state.gen
    if kind == "ack":
        span = (state.snd_max - state.snd_una) & 0xFFFFFFFF
        return [("fb", pack_fb(FbType.ACK, flow, gen=gen,
                               offset=seq_add(state.snd_una, span * (k + 1) // RUN),
                               ts_echo=env.now() - 300))
                for k in range(RUN)]
    if kind == "grant":
        return [("fb", pack_fb(FbType.GRANT, flow, gen=gen,
                               offset=seq_add(state.grant_end, (k + 1) * 97)))
                for k in range(RUN)]
    return [("req", pack_req(flow, gen, seq_add(state.post_end, (k + 1) * 61)))
            for k in range(RUN)]


def offer(env, words):
    for port, word in words:
        if port == "fb":
            env.send_fb(word)
        else:
            env.send_req(word)


def inside(env, log, result, kind):
    """The run began before the CMD_OP write and ended after the completion."""
    if not (log.events[0] < result.issue_now - 8 and log.events[-1] > result.done_now):
        env.scoreboard.error(f"{kind} run: the command was not written inside its run "
                             f"(beats {log.events[0]} to {log.events[-1]}, command "
                             f"{result.issue_now} to {result.done_now})")


def places(model, flow, fb):
    """Free beats of the flow's last command, the model's place, and the places whose FB
    matches the READ."""
    window = model.last_window.get(flow)
    if window is None:
        return None
    fields = ("valid", "grant_end", "snd_una", "post_end", "cls")
    matching = [index for index, state in enumerate(window.states)
                if all(getattr(fb, name) == int(getattr(state, name)) for name in fields)]
    return len(window.outcomes) - 1, window.place, matching


async def teardown_in_run(env, host, log, flow, kind):
    """TEARDOWN written while a run of the flow's events is on the port, then READ."""
    regs = env.regs
    model = env.model
    await regs.setup(flow, mode=Mode.PULL, cls=0, dest=flow & 0xFF, policy=Policy.FIXED,
                     path=flow & 0xF, rate=rate_raw(150))
    state = model.flow(flow)
    if kind == "ack":
        host.post(flow, 16 * MTU)
        start = env.cycle
        while state.decisions < 12 and env.cycle - start < 20000:
            await ClockCycles(env.dut.clk, 4)
        if state.decisions < 12:
            env.scoreboard.error(f"flow {flow}: {state.decisions} of 12 decisions")
    log.start(flow)
    offer(env, run_words(env, state, kind))
    await transferred(env, log, 24, BEATS_LIMIT)
    result = await regs.teardown(flow)
    await transferred(env, log, RUN, BEATS_LIMIT)
    inside(env, log, result, kind)
    await quiesce(env, limit=20000)
    read = await regs.check_flow(flow)
    if result.error or read.fb is None:
        return None
    return places(env.model, flow, read.fb)


async def setup_in_run(env, log, flow):
    """SETUP in another class written while a run of the old generation's grants is on the
    port. Each grant is Invalid in the old class or Gen in the new one."""
    regs = env.regs
    state = env.model.flow(flow)
    log.start(flow)
    offer(env, [("fb", pack_fb(FbType.GRANT, flow, gen=state.gen,
                               offset=seq_add(state.grant_end, (k + 1) * 97)))
                for k in range(RUN)])
    await transferred(env, log, 24, BEATS_LIMIT)
    result = await regs.setup(flow, mode=Mode.PULL, cls=NEW_CLASS, dest=flow & 0xFF,
                              policy=Policy.FIXED, path=flow & 0xF, rate=rate_raw(150))
    await transferred(env, log, RUN, BEATS_LIMIT)
    inside(env, log, result, "setup")
    await quiesce(env, limit=20000)
    read = await regs.check_flow(flow)
    if result.error or read.fb is None:
        return None
    return places(env.model, flow, read.fb)


@cocotb.test()
async def test_teardown_meets_events(dut):
    """TEARDOWN and SETUP written while the flow's events arrive one per cycle.

    An event transferred from 16 cycles before the CMD_OP write to the
    completion may apply on either side of the command, so the counters and the
    torn-down FB must match one of those orders, and the beat transferred in the
    cycle of the CMD_OP write is among them."""
    env, _, _, host = await bench(dut, seed=931, budget=200000, tx_stall=0.05, receiver=False,
                                  ack=False)
    counts = CounterModel(env)
    log = FlowLog(env)
    found = []
    for index, kind in enumerate(("grant", "ack", "post", "setup")):
        if kind == "setup":
            flow = 0x0210
            place = await setup_in_run(env, log, flow)
        else:
            flow = 0x0210 + 0x23 * index
            place = await teardown_in_run(env, host, log, flow, kind)
        if place is None:
            env.scoreboard.error(f"{kind} run on flow {flow}: the command met none of its "
                                 f"beats or failed")
            continue
        free, model_place, matching = place
        read_places = f"{matching[0]}-{matching[-1]}" if matching else "none"
        found.append(f"{kind}:{free}/{model_place}/{read_places}")
    figure("teardown_order_places", " ".join(found),
           "run:free beats/model's place/places matching the READ")
    figure("teardown_order_windows", len(env.model.order_windows), ">= 4")
    if len(env.model.order_windows) < 4:
        env.scoreboard.error(f"{len(env.model.order_windows)} commands met beats whose outcome "
                             f"depends on the order, expected 4")
    await env.regs.check_counters(classes=[0, NEW_CLASS])
    await counts.check(env.regs, classes=[0, NEW_CLASS])
    env.finish()
