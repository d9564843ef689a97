from cocotb.triggers import ClockCycles

from .desc import DecKind, FbType, Mode, pack_fb, pack_req, seq_add, seq_max

RATE = 32 << 24  # 32 bytes per cycle, a 4,096-byte packet every 128 cycles


class PathFlows:
    """Flows of the path tests, with posts, drains and READ checks of the path fields."""

    def __init__(self, env, checker):
        self.env = env
        self.checker = checker
        self.flows = {}

    async def setup(self, flow, policy, cls, dest, path, mode=Mode.PULL, rate=RATE):
        await self.env.regs.setup(flow, mode=mode, cls=cls, policy=policy, path=path,
                                  dest=dest, rate=rate)
        self.flows[flow] = dict(policy=policy, cls=cls, dest=dest, path=path, mode=mode,
                                rate=rate, gen=self.env.model.flow(flow).gen, posted=0)

    async def modify(self, flow, path):
        info = self.flows[flow]
        await self.env.regs.modify(flow, mode=info["mode"], cls=info["cls"],
                                   policy=info["policy"], path=path, dest=info["dest"],
                                   rate=info["rate"])
        info["path"] = path

    async def teardown(self, flow):
        await self.env.regs.teardown(flow)
        del self.flows[flow]

    def post(self, flow, nbytes):
        info = self.flows[flow]
        info["posted"] = seq_add(info["posted"], nbytes)
        self.env.send_req(pack_req(flow, info["gen"], info["posted"]))

    def state_text(self, flow):
        state = self.env.model.flow(flow)
        fields = ("snd_una", "snd_nxt", "snd_max", "post_end", "grant_end", "rewind_off",
                  "rewind_cnt", "rewind_pending", "last_dec")
        text = ", ".join(f"{name} {getattr(state, name, None)!r}" for name in fields)
        last = self.checker.tx.get(flow)
        return f"{text}, posted {self.flows[flow]['posted']}, last data path {last}"

    def sent(self, flow):
        """Where the flow's next pass would start, so the posted end once nothing is left.

        A cumulative ACK past a NACKed packet can leave snd_nxt behind snd_una
        for good, because no pass follows when no backlog is left.
        """
        state = self.env.model.flow(flow)
        if state.rewind_pending:
            return seq_max(state.rewind_off, state.snd_una)
        return seq_max(state.snd_nxt, state.snd_una)

    async def drain(self, flows, limit=8000):
        start = self.env.cycle
        while any(self.sent(f) != self.flows[f]["posted"] for f in flows):
            if self.env.cycle - start > limit:
                stuck = [f for f in flows if self.sent(f) != self.flows[f]["posted"]]
                self.env.scoreboard.error(
                    f"flows {stuck} did not send their posted bytes within {limit} cycles")
                for flow in stuck[:4]:
                    self.env.log.info(f"flow {flow} in the model: {self.state_text(flow)}")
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
            if result.fb.path != info["path"]:
                self.env.scoreboard.error(f"READ flow {flow}: FB.path {result.fb.path}, "
                                          f"programmed {info['path']}")
            known = self.checker.tx.get(flow)
            if known is not None and known[0] == info["gen"] and result.tx.path != known[1]:
                self.env.scoreboard.error(f"READ flow {flow}: TX.path {result.tx.path}, last "
                                          f"data decision on {known[1]}")


class DepthEcho:
    """Datapath that acknowledges every data decision with a depth chosen per path."""

    def __init__(self, env, depth, delay=(60, 160)):
        self.env = env
        self.depth = depth  # (dest, path) -> qdepth
        self.delay = delay
        self.held = set()
        self.acks = 0
        env.scoreboard.listeners.append(self.on_decision)

    def on_decision(self, dec, ts, state):
        if dec.kind != DecKind.DATA or dec.flow in self.held:
            return
        word = pack_fb(FbType.ACK, dec.flow, gen=dec.gen, offset=seq_add(dec.seq, dec.len),
                       ts_echo=dec.ts, qdepth=self.depth(dec.dest, dec.path),
                       dest=dec.dest, path=dec.path)
        self.env.after(self.env.rng.randint(*self.delay), lambda: self._send(word))

    def _send(self, word):
        self.acks += 1
        self.env.send_fb(word)
