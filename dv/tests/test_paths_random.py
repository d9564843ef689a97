import cocotb
from cocotb.triggers import ClockCycles

from tb.counters import EWMA_SHIFT, HYSTERESIS
from tb.desc import DecKind, FbType, Mode, Policy, pack_fb, seq_add
from tb.env import Env, figure
from tb.path_bench import PathFlows
from tb.path_model import NUM_PATHS, PathChecker
from tb.regs import Regs

RCC_BUILD = "layout"

DESTS = (3, 4, 200, 255)


class RandomEcho:
    """ACKs and NACKs with random depth over the whole qdepth range, some repeated."""

    def __init__(self, env, duplicate=0.05, nack=0.03):
        self.env = env
        self.rng = env.rng
        self.duplicate = duplicate
        self.nack = nack
        self.bias = {(d, p): self.rng.choice((0, 10, 500, 30000, 65535))
                     for d in DESTS for p in range(NUM_PATHS)}
        self.recent = {}  # flow -> last decisions and the feedback sent for them
        env.scoreboard.listeners.append(self.on_decision)

    def depth(self, dest, path):
        base = self.bias[(dest, path)]
        if self.rng.random() < 0.1:
            return self.rng.choice((0, 65535))
        return min(65535, max(0, base + self.rng.randint(-200, 200)))

    def on_decision(self, dec, ts, state):
        if dec.kind != DecKind.DATA:
            return
        # A NACK asks for the packet again, and its depth is a sample too
        if self.rng.random() < self.nack:
            kind, offset = FbType.NACK, dec.seq
        else:
            kind, offset = FbType.ACK, seq_add(dec.seq, dec.len)
        word = pack_fb(kind, dec.flow, gen=dec.gen, offset=offset, ts_echo=dec.ts,
                       qdepth=self.depth(dec.dest, dec.path), dest=dec.dest, path=dec.path)
        delay = self.rng.randint(20, 200)
        self.env.after(delay, lambda: self.env.send_fb(word))
        twice = self.rng.random() < self.duplicate
        if twice:
            self.env.after(delay + self.rng.randint(1, 30), lambda: self.env.send_fb(word))
        entry = (ts, dec.seq, dec.len, kind.name, offset, ts + delay, twice)
        self.recent[dec.flow] = (self.recent.get(dec.flow, []) + [entry])[-8:]


async def random_run(dut, seed, shift, hysteresis, gap):
    env = Env(dut, seed=seed, tx_stall=0.05, grant_stall=0.0, cycle_budget=80000)
    await env.start()
    checker = PathChecker(env, hysteresis=hysteresis, flowlet_gap=gap, shift=shift)
    bench = PathFlows(env, checker)
    rng = env.rng
    await env.regs.wr(EWMA_SHIFT, shift)
    await env.regs.wr(HYSTERESIS, hysteresis)
    await env.regs.wr(Regs.FLOWLET_GAP, gap)
    await env.regs.set_class(2, policy=Policy.FLOWLET)
    echo = RandomEcho(env)
    flows = []
    for index in range(48):
        flow = 100 + 7 * index
        policy = rng.choice((Policy.SPRAY, Policy.SPRAY, Policy.FLOWLET, Policy.FIXED,
                             Policy.CLASS))
        cls = rng.choice((0, 1, 2))
        await bench.setup(flow, policy, cls, rng.choice(DESTS), rng.randrange(NUM_PATHS),
                          mode=Mode.PULL, rate=rng.choice((16, 32, 64, 128)) << 24)
        flows.append(flow)
    for flow in flows:
        size = rng.randint(4, 40) * 4096
        env.after(rng.randint(1, 300), lambda flow=flow, size=size: bench.post(flow, size))
    await ClockCycles(dut.clk, 400)
    await bench.drain(flows, limit=40000)
    behind = [flow for flow in flows
              if env.model.flow(flow).snd_nxt != bench.flows[flow]["posted"]]
    figure("random_flows_done_by_ack", len(behind), f"flows {behind}")
    for flow in flows:
        if bench.sent(flow) != bench.flows[flow]["posted"]:
            env.log.info(f"flow {flow} last decisions (ts, seq, len, answer, offset, at, "
                         f"twice): {echo.recent.get(flow)}")
    await bench.check_read(rng.sample(flows, 8))
    figure("random_decisions_checked", len(checker.decisions), f"choices {checker.chosen}")
    figure("random_path_mismatches", checker.mismatches, "expected 0")
    figure("random_decisions_without_lfsr", checker.loose, "expected 0")
    if checker.loose:
        env.scoreboard.error(f"{checker.loose} choices checked without a known LFSR")
    figure("random_samples", sum(len(v) for v in checker.samples.values()))
    env.finish()


@cocotb.test()
async def test_random_fast_ewma(dut):
    """Random policies, depths and duplicates with EWMA_SHIFT 1 and no hysteresis."""
    await random_run(dut, seed=61, shift=1, hysteresis=0, gap=100)


@cocotb.test()
async def test_random_slow_ewma(dut):
    """Random policies, depths and duplicates with EWMA_SHIFT 8 and a wide hysteresis."""
    await random_run(dut, seed=62, shift=8, hysteresis=16 * 400, gap=3000)
