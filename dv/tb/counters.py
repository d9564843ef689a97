from .desc import DecKind, Drop, FbType

# PATH AND COUNTER REGISTERS
EWMA_SHIFT = 0x002C
HYSTERESIS = 0x0030
FAIL_THRESHOLD = 0x0034
PROBE_INTERVAL = 0x0038
UNREACH_RETRY = 0x0024
FLOWLET_GAP = 0x0028
IRQ_STATUS = 0x0018
IRQ_ENABLE = 0x001C

IRQ_INGRESS_DROP = 1 << 0
IRQ_COMMAND_ERROR = 1 << 1
IRQ_UNREACHABLE = 1 << 2

CLASS_COUNTERS = 0x1000
CLASS_STRIDE = 0x20
CLASS_FIELDS = ("decisions", "bytes", "drops", "duplicates")
DROP_COUNTERS = 0x1100
RTO_EVENTS = 0x1180
RTS_RESENT = 0x1188
GRANTS = 0x1190
GRANT_WRITE_OFF = 0x1198
UNREACHABLE = 0x11A0
PROBES = 0x11A8
RX_DROPS = 0x11B0
PATH_COUNTERS = 0x1200
PATH_STRIDE = 0x20
PATH_FIELDS = ("decisions", "bytes", "timeouts", "failures")
EVENT_COUNTERS = 0x1400
EVENT_STRIDE = 0x80
EVENT_FIELDS = ("ack", "nack", "grant", "cnp", "post", "marks", "rto", "grants", "grant_bytes",
                "invalid", "gen", "range", "unsupported")
# Offsets of a class event block that hold no counter
EVENT_EMPTY = range(0x68, 0x80, 8)


def class_counter(cls, field):
    return CLASS_COUNTERS + CLASS_STRIDE * cls + 8 * CLASS_FIELDS.index(field)


def path_counter(path, field):
    return PATH_COUNTERS + PATH_STRIDE * path + 8 * PATH_FIELDS.index(field)


def event_counter(cls, field):
    return EVENT_COUNTERS + EVENT_STRIDE * cls + 8 * EVENT_FIELDS.index(field)


def drop_counter(reason):
    return DROP_COUNTERS + 8 * int(reason)


async def read_counter(regs, address):
    """Low word first, which latches the high word for the second read."""
    low = await regs.rd(address)
    high = await regs.rd(address + 4)
    return (high << 32) | low


class CounterModel:
    """Counts that the port traffic implies, kept apart from the flow model.

    Decisions, bytes, probes and grants come from the output ports. Drops come
    from the feedback model's verdict on each beat. RTO events, failures and
    unreachable retries have no port event, so a test adds what it expects.
    """

    def __init__(self, env):
        self.env = env
        self.cls = {c: dict.fromkeys(CLASS_FIELDS, 0) for c in range(8)}
        self.drops = {reason: 0 for reason in Drop if reason != Drop.NONE}
        self.path = {p: dict.fromkeys(PATH_FIELDS, 0) for p in range(16)}
        self.probes = 0
        self.grants = 0
        self.rto_events = 0
        self.unreachable = 0
        env.fb_listeners.append(self.on_event)
        env.req_listeners.append(self.on_event)
        env.scoreboard.listeners.append(self.on_decision)
        self.grant_seen = len(env.grants)

    def on_event(self, desc, reason, cycle):
        if reason == Drop.NONE:
            return
        self.drops[Drop(reason)] += 1
        if reason >= Drop.INVALID:
            state = self.env.model.flow(desc.flow)
            field = "duplicates" if reason == Drop.DUPLICATE else "drops"
            self.cls[state.cls][field] += 1

    def on_decision(self, dec, ts, state):
        cls = self.cls[dec.cls]
        cls["decisions"] += 1
        cls["bytes"] += dec.len
        if dec.kind == DecKind.DATA:
            self.path[dec.path]["decisions"] += 1

    def on_probe(self, dec, ts):
        self.probes += 1

    def sync_grants(self):
        self.grants += len(self.env.grants) - self.grant_seen
        self.grant_seen = len(self.env.grants)

    async def check(self, regs, classes=range(8), paths=range(16), extra=True):
        """Every counter against the model; returns the number of mismatches."""
        self.sync_grants()
        error = self.env.scoreboard.error
        misses = 0

        async def compare(name, address, want):
            nonlocal misses
            seen = await read_counter(regs, address)
            if seen != want:
                misses += 1
                error(f"counter {name} at {address:#06x} reads {seen}, expected {want}")

        for c in classes:
            for field in CLASS_FIELDS:
                await compare(f"class {c} {field}", class_counter(c, field), self.cls[c][field])
        for reason, count in self.drops.items():
            await compare(f"drops {reason.name}", drop_counter(reason), count)
        for p in paths:
            for field in PATH_FIELDS:
                await compare(f"path {p} {field}", path_counter(p, field), self.path[p][field])
        if extra:
            await compare("probes", PROBES, self.probes)
            await compare("grants", GRANTS, self.grants)
            await compare("RTO events", RTO_EVENTS, self.rto_events)
            await compare("unreachable", UNREACHABLE, self.unreachable)
        return misses


# Feedback types that take part in the flow checks of the pipeline
PIPELINE_TYPES = (FbType.ACK, FbType.NACK, FbType.GRANT, FbType.CNP)
