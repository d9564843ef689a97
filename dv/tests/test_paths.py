import cocotb
from cocotb.triggers import ClockCycles

from tb.desc import DecKind, Mode, Policy, pack_req
from tb.env import Env, figure
from tb.path_model import NUM_PATHS, PathModel
from tb.regs import Regs

RCC_BUILD = "layout"

RATE = 32 << 24  # 32 bytes per cycle, a 4,096-byte packet every 128 cycles
PATH_COUNTER_BASE = 0x1200
HYSTERESIS = 0x0030


class PathBench:
    """Sender flows with their programmed and last used paths, checked per decision."""

    def __init__(self, env):
        self.env = env
        self.model = PathModel(stamp_w=env.model.build.stamp_w)
        self.flows = {}
        self.decisions = []  # (flow, kind, path, expected)
        self.mismatches = 0
        self.per_path = [0] * NUM_PATHS
        env.scoreboard.listeners.append(self.on_decision)
        # The shared scoreboard knows only the fixed policy, so its path check is
        # replaced here by the selector model.
        shared_error = env.scoreboard.error

        def error(text):
            if "expected fixed path" not in text:
                shared_error(text)
        env.scoreboard.error = error

    def policy(self, flow):
        info = self.flows[flow]
        if info["policy"] == Policy.CLASS:
            return self.env.model.classes[info["cls"]].policy
        return info["policy"]

    async def setup(self, flow, policy, cls, dest, path):
        await self.env.regs.setup(flow, mode=Mode.CLASS, cls=cls, policy=policy, path=path,
                                  dest=dest, rate=RATE)
        self.flows[flow] = dict(policy=policy, cls=cls, dest=dest, fb_path=path,
                                tx_path=None, last_send=None, gen=self.env.model.flow(flow).gen,
                                posted=0, sent=0, paths=set(), rts_paths=[])

    async def modify(self, flow, path):
        info = self.flows[flow]
        await self.env.regs.modify(flow, mode=Mode.CLASS, cls=info["cls"],
                                   policy=info["policy"], path=path, dest=info["dest"],
                                   rate=RATE)
        info["fb_path"] = path

    async def teardown(self, flow):
        await self.env.regs.teardown(flow)
        del self.flows[flow]

    def post(self, flow, nbytes):
        info = self.flows[flow]
        info["posted"] += nbytes
        self.env.send_req(pack_req(flow, info["gen"], info["posted"]))

    def on_decision(self, dec, ts, state):
        info = self.flows.get(dec.flow)
        if info is None or dec.gen != info["gen"]:
            return
        if info["tx_path"] is None:
            info["tx_path"] = info["fb_path"]
            info["last_send"] = ts
        if dec.kind == DecKind.RTS:
            expected = info["tx_path"]
            info["rts_paths"].append((dec.path, expected, info["fb_path"]))
        else:
            expected = self.model.data_path(self.policy(dec.flow), info["fb_path"],
                                            info["dest"], info["tx_path"],
                                            ts - info["last_send"])
            info["tx_path"] = dec.path
            info["last_send"] = ts
            info["sent"] = dec.seq + dec.len
            info["paths"].add(dec.path)
            self.per_path[dec.path] += 1
        self.decisions.append((dec.flow, dec.kind, dec.path, expected))
        if dec.path != expected:
            self.mismatches += 1
            self.env.scoreboard.error(
                f"flow {dec.flow} ({Policy(self.policy(dec.flow)).name}) "
                f"{DecKind(dec.kind).name} on path {dec.path}, expected {expected} "
                f"(FB.path {info['fb_path']})")

    async def drain(self, flows, limit=6000):
        start = self.env.cycle
        while any(self.flows[f]["sent"] != self.flows[f]["posted"] for f in flows):
            if self.env.cycle - start > limit:
                self.env.scoreboard.error(
                    f"flows {[f for f in flows if self.flows[f]['sent'] != self.flows[f]['posted']]}"
                    f" did not send their posted bytes within {limit} cycles")
                return
            await ClockCycles(self.env.dut.clk, 50)
        await ClockCycles(self.env.dut.clk, 100)

    async def check_read(self, flows):
        for flow in flows:
            info = self.flows[flow]
            result = await self.env.regs.read_flow(flow)
            if result.fb is None:
                self.env.scoreboard.error(f"READ of flow {flow} failed")
                continue
            if result.fb.path != info["fb_path"]:
                self.env.scoreboard.error(f"READ flow {flow}: FB.path {result.fb.path}, "
                                          f"programmed {info['fb_path']}")
            if info["tx_path"] is not None and result.tx.path != info["tx_path"]:
                self.env.scoreboard.error(f"READ flow {flow}: TX.path {result.tx.path}, last "
                                          f"data decision on {info['tx_path']}")


async def start(dut, seed, budget):
    env = Env(dut, seed=seed, tx_stall=0.0, grant_stall=0.0, cycle_budget=budget)
    await env.start()
    return env, PathBench(env)


@cocotb.test()
async def test_policies(dut):
    """Fixed follows FB.path; spray and flowlet keep TX.path while every EWMA is equal."""
    env, bench = await start(dut, seed=11, budget=40000)
    await env.regs.set_class(1, policy=Policy.SPRAY)
    plan = [  # flow, policy, class, dest, path
        (40, Policy.FIXED, 0, 10, 3),
        (41, Policy.FIXED, 0, 11, 9),
        (42, Policy.SPRAY, 0, 12, 5),
        (43, Policy.SPRAY, 0, 13, 14),
        (44, Policy.FLOWLET, 0, 14, 0),
        (45, Policy.FLOWLET, 0, 15, 7),
        (46, Policy.CLASS, 1, 16, 11),
    ]
    flows = [row[0] for row in plan]
    for flow, policy, cls, dest, path in plan:
        await bench.setup(flow, policy, cls, dest, path)

    # Packets closer than FLOWLET_GAP, on the programmed path
    for flow in flows:
        bench.post(flow, 32768)
    await bench.drain(flows)
    await bench.check_read(flows)

    # A new FB.path reaches fixed flows only
    for flow, _, _, _, path in plan:
        await bench.modify(flow, (path + 8) % NUM_PATHS)
    for flow in flows:
        bench.post(flow, 32768)
    await bench.drain(flows)
    await bench.check_read(flows)

    # After a gap longer than FLOWLET_GAP the flowlet chooses again and keeps its path
    # With HYSTERESIS 0 an equal EWMA is still no reason to move
    await env.regs.wr(Regs.FLOWLET_GAP, 300)
    bench.model.flowlet_gap = 300
    await env.regs.wr(HYSTERESIS, 0)
    bench.model.hysteresis = 0
    await ClockCycles(dut.clk, 800)
    for flow in flows:
        bench.post(flow, 16384)
    await bench.drain(flows)
    await bench.check_read(flows)

    # A new generation starts on its programmed path
    for flow, policy, cls, dest, path in plan:
        await bench.teardown(flow)
        await bench.setup(flow, policy, cls, dest, (path + 3) % NUM_PATHS)
    for flow in flows:
        bench.post(flow, 8192)
    await bench.drain(flows)
    await bench.check_read(flows)

    spray = [f for f, policy, cls, _, _ in plan
             if policy == Policy.SPRAY or (policy == Policy.CLASS and cls == 1)]
    figure("spray_distinct_paths_per_generation",
           max(len(bench.flows[f]["paths"]) for f in spray), "expected 1 (every EWMA 0)")
    figure("path_decisions_checked", len(bench.decisions))
    figure("path_mismatches", bench.mismatches, "expected 0")

    # Per-path decision counters are listed for the path selector's later build, so
    # they are logged here and not checked.
    counts = [await env.regs.read64(PATH_COUNTER_BASE + 0x10 * p) for p in range(NUM_PATHS)]
    env.log.info("path counters %s, decisions per path seen %s", counts, bench.per_path)
    env.finish()


@cocotb.test()
async def test_rts_path(dut):
    """An RTS carries TX.path, so a spray flow announces on the path it last used."""
    env, bench = await start(dut, seed=12, budget=30000)
    await env.regs.set_class(2, bdp=8192)
    plan = [(50, Policy.SPRAY, 2, 20, 2), (51, Policy.FIXED, 2, 21, 4),
            (52, Policy.FLOWLET, 2, 22, 13)]
    flows = [row[0] for row in plan]
    for flow, policy, cls, dest, path in plan:
        await bench.setup(flow, policy, cls, dest, path)
    for flow in flows:
        bench.post(flow, 4096)
    await bench.drain(flows)
    for flow, _, _, _, path in plan:
        await bench.modify(flow, (path + 4) % NUM_PATHS)
    for flow in flows:
        bench.post(flow, 4096)
    await bench.drain(flows)
    # The window is used up and a data decision already announced post_end, so
    # only new posts raise an RTS.
    for flow in flows:
        bench.post(flow, 8192)
    await ClockCycles(dut.clk, 1000)
    await bench.check_read(flows)
    for flow in flows:
        info = bench.flows[flow]
        env.log.info("flow %d: sent %d posted %d paths %s", flow, info["sent"], info["posted"],
                     info["paths"])
        if not info["rts_paths"]:
            env.scoreboard.error(f"flow {flow}: no RTS after its window of 8192 bytes")
        for seen, expected, fb_path in info["rts_paths"]:
            env.log.info("flow %d RTS on path %d, TX.path %d, FB.path %d", flow, seen,
                         expected, fb_path)
    env.finish()
