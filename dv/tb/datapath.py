from .desc import DecKind, FbType, Mode, pack_fb, pack_req, seq_add, seq_gt, seq_max


class Datapath:
    """Sender-side datapath and network: turns decisions into ACKs after a delay."""

    def __init__(self, env, delay=(60, 160), ack=True, duplicate=0.0, receiver=None, loss=0.0,
                 cnp=0.0, ecn=0.0):
        self.env = env
        self.rng = env.rng
        self.delay = delay
        self.ack = ack
        self.duplicate = duplicate
        self.receiver = receiver
        self.loss = loss
        self.cnp = cnp
        self.ecn = ecn
        self.lost = {}  # flow -> (gen, seq) of a lost packet awaiting its resend
        self.last_ack_time = {}
        self.acks = 0
        self.held = {}  # flows whose ACKs are withheld by a test
        env.scoreboard.listeners.append(self.on_decision)

    def on_decision(self, dec, ts, state):
        if self.receiver is not None:
            self.receiver.on_decision(dec, state)
        if dec.kind != DecKind.DATA or not self.ack:
            return
        if dec.flow in self.held:
            self.held[dec.flow].append(dec)
            return
        lost = self.lost.get(dec.flow)
        if lost is not None and lost[0] == dec.gen:
            if dec.seq != lost[1]:
                return  # go-back-N: the receiver discards what follows a loss
            del self.lost[dec.flow]
        elif self.loss and self.rng.random() < self.loss:
            self.lost[dec.flow] = (dec.gen, dec.seq)
            word = pack_fb(FbType.NACK, dec.flow, gen=dec.gen, offset=dec.seq, ts_echo=dec.ts,
                           dest=dec.dest, path=dec.path)
            self.env.after(self.rng.randint(*self.delay), lambda: self._send(word))
            return
        if self.cnp and self.rng.random() < self.cnp:
            word = pack_fb(FbType.CNP, dec.flow, gen=dec.gen)
            self.env.after(self.rng.randint(*self.delay), lambda: self._send(word))
        self._schedule_ack(dec)

    def _schedule_ack(self, dec):
        env = self.env
        when = env.cycle + self.rng.randint(*self.delay)
        key = (dec.flow, dec.gen)
        when = max(when, self.last_ack_time.get(key, 0))
        self.last_ack_time[key] = when
        end = seq_add(dec.seq, dec.len)
        mark = 1 if self.ecn and self.rng.random() < self.ecn else 0
        word = pack_fb(FbType.ACK, dec.flow, gen=dec.gen, offset=end, ts_echo=dec.ts,
                       qdepth=self.rng.randint(0, 200), dest=dec.dest, path=dec.path,
                       ecn=mark)
        env.at(when, lambda: self._send(word))
        if self.duplicate and self.rng.random() < self.duplicate:
            env.at(when + self.rng.randint(1, 40), lambda: self._send(word))

    def _send(self, word):
        self.acks += 1
        self.env.send_fb(word)

    def hold(self, flow):
        self.held.setdefault(flow, [])

    def release(self, flow):
        for dec in self.held.pop(flow, []):
            self._schedule_ack(dec)


class Receiver:
    """Receiver of pull-mode flows: grants the demand it learns, a window ahead of arrival."""

    def __init__(self, env, delay=(40, 120), window=65536, enabled=True):
        self.env = env
        self.rng = env.rng
        self.delay = delay
        self.window = window
        self.enabled = enabled
        self.flows = {}
        self.grants = 0

    def _entry(self, flow, gen):
        entry = self.flows.get(flow)
        if entry is None or entry["gen"] != gen:
            entry = {"gen": gen, "demand": 0, "granted": 0, "received": 0}
            self.flows[flow] = entry
        return entry

    def on_decision(self, dec, state):
        if not self.enabled:
            return
        entry = self._entry(dec.flow, dec.gen)
        entry["demand"] = seq_max(entry["demand"], dec.demand)
        end = seq_add(dec.seq, dec.len)
        arrival = self.rng.randint(*self.delay)

        def arrive():
            if entry is not self.flows.get(dec.flow):
                return
            entry["received"] = seq_max(entry["received"], end)
            self._grant(dec.flow, entry, dec.dest)

        self.env.after(arrival, arrive)

    def _grant(self, flow, entry, dest):
        target = seq_add(entry["received"], self.window)
        if seq_gt(target, entry["demand"]):
            target = entry["demand"]
        if not seq_gt(target, entry["granted"]):
            return
        entry["granted"] = target
        word = pack_fb(FbType.GRANT, flow, gen=entry["gen"], offset=target, dest=dest)
        self.grants += 1
        self.env.after(self.rng.randint(*self.delay), lambda: self.env.send_fb(word))


class Host:
    """Host side of the request port: posts new bytes on flows."""

    def __init__(self, env):
        self.env = env
        self.posted = {}

    def post(self, flow, nbytes, gen=None):
        state = self.env.model.flow(flow)
        gen = state.gen if gen is None else gen
        key = (flow, gen)
        end = seq_add(self.posted.get(key, 0), nbytes)
        self.posted[key] = end
        self.env.send_req(pack_req(flow, gen, end))
        return end

    def post_to(self, flow, end, gen=None):
        state = self.env.model.flow(flow)
        gen = state.gen if gen is None else gen
        self.posted[(flow, gen)] = end
        self.env.send_req(pack_req(flow, gen, end))
