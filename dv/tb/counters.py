from collections import Counter

from .desc import DecKind, Drop, FbType, REQ_POST, seq_diff
from .model import order_sums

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

EVENT_KINDS = {FbType.ACK: "ack", FbType.NACK: "nack", FbType.GRANT: "grant",
               FbType.CNP: "cnp"}
DROP_FIELDS = {Drop.INVALID: "invalid", Drop.GEN: "gen", Drop.RANGE: "range",
               Drop.UNSUPPORTED: "unsupported"}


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
    """Counts that the port traffic implies, beside the flow model's class counters.

    Decisions, probes and grants come from the output ports, and events and
    drops from the flow model's verdict on each beat. RTO events, timeouts,
    failures and unreachable retries have no port event, so a test adds what
    it expects to those. The class block at 0x1000 is the flow model's own.
    """

    def __init__(self, env):
        self.env = env
        self.events = {c: dict.fromkeys(EVENT_FIELDS, 0) for c in range(8)}
        self.drops = {reason: 0 for reason in Drop if reason != Drop.NONE}
        self.path = {p: dict.fromkeys(PATH_FIELDS, 0) for p in range(16)}
        self.globals = {RTO_EVENTS: 0, RTS_RESENT: 0, GRANTS: 0, GRANT_WRITE_OFF: 0,
                        UNREACHABLE: 0, PROBES: 0, RX_DROPS: 0}
        self.granted = {}  # receive flow -> last grant_end
        self.grant_seen = len(env.grants)
        env.fb_listeners.append(self.on_fb)
        env.req_listeners.append(self.on_req)
        env.scoreboard.listeners.append(self.on_decision)

    @staticmethod
    def counts(desc, request, reason, cls):
        """Keys of the counters that one event's outcome adds to.

        cls gives the flow's class as stored, and is called only where a
        counter of the class is kept.
        """
        if reason != Drop.NONE:
            yield ("drop", Drop(reason))
            field = DROP_FIELDS.get(Drop(reason))
            if field is not None:
                yield ("event", cls(), field)
        elif request:
            if desc.kind == REQ_POST:
                yield ("event", cls(), "post")
        elif desc.kind in EVENT_KINDS:
            yield ("event", cls(), EVENT_KINDS[desc.kind])
            if desc.kind == FbType.CNP or desc.ecn or desc.cnp:
                yield ("event", cls(), "marks")

    def _add(self, desc, request, reason):
        def cls():
            return self.env.model.flow(desc.flow).cls

        for key in self.counts(desc, request, reason, cls):
            if key[0] == "drop":
                self.drops[key[1]] += 1
            else:
                self.events[key[1]][key[2]] += 1

    def on_fb(self, desc, reason, cycle):
        self._add(desc, False, reason)

    def on_req(self, desc, reason, cycle):
        self._add(desc, True, reason)

    def order_changes(self):
        """Counter changes that other allowed orders of commands and events give."""
        def count(outcome):
            total = Counter()
            for desc, request, reason, cls in outcome:
                total.update(self.counts(desc, request, reason, lambda cls=cls: cls))
                if reason == Drop.DUPLICATE:
                    total[("class", cls, "duplicates")] += 1
                elif reason != Drop.NONE:
                    total[("class", cls, "drops")] += 1
            return total

        return order_sums(self.env.model.order_windows, count)

    def on_decision(self, dec, ts, state):
        if dec.kind == DecKind.DATA:
            self.path[dec.path]["decisions"] += 1
            self.path[dec.path]["bytes"] += dec.len

    def on_probe(self, dec, ts):
        self.globals[PROBES] += 1

    def sync_grants(self):
        """Grants that left on m_axis_grant since the last call."""
        for _, grant in self.env.grants[self.grant_seen:]:
            previous = self.granted.get((grant.flow, grant.gen), 0)
            length = seq_diff(grant.grant_end, previous)
            self.granted[(grant.flow, grant.gen)] = grant.grant_end
            self.globals[GRANTS] += 1
            self.events[grant.cls]["grants"] += 1
            self.events[grant.cls]["grant_bytes"] += length
        self.grant_seen = len(self.env.grants)

    async def check(self, regs, classes=range(8), paths=range(16)):
        """Every counter against the models; returns the number of mismatches."""
        self.sync_grants()
        error = self.env.scoreboard.error
        model = self.env.model
        counters = []  # (key, name, address, expected count)
        for c in classes:
            for field in CLASS_FIELDS:
                counters.append((("class", c, field), f"class {c} {field}",
                                 class_counter(c, field),
                                 lambda c=c, field=field: getattr(model.counters[c], field)))
            for field in EVENT_FIELDS:
                counters.append((("event", c, field), f"class {c} event {field}",
                                 event_counter(c, field),
                                 lambda c=c, field=field: self.events[c][field]))
        for reason in self.drops:
            counters.append((("drop", reason), f"drops {reason.name}", drop_counter(reason),
                             lambda reason=reason: self.drops[reason]))
        for p in paths:
            for field in PATH_FIELDS:
                counters.append((("path", p, field), f"path {p} {field}", path_counter(p, field),
                                 lambda p=p, field=field: self.path[p][field]))
        for address in self.globals:
            counters.append((("global", address), f"global {address:#06x}", address,
                             lambda address=address: self.globals[address]))
        seen = {}
        expected = {}
        for key, _, address, want in counters:
            expected[key] = want()
            seen[key] = await read_counter(regs, address)

        # An event that may apply on either side of a command of its flow moves
        # the counters by what the other order gives.
        for change in self.order_changes():
            if all(seen[key] == expected[key] + change.get(key, 0) for key in seen):
                return 0
        misses = 0
        for key, name, address, _ in counters:
            if seen[key] != expected[key]:
                misses += 1
                error(f"counter {name} at {address:#06x} reads {seen[key]}, "
                      f"expected {expected[key]}")
        return misses
