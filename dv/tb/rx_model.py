from dataclasses import dataclass, field

from .desc import FbType, pack_fb, seq_gt, seq_max

# RECEIVE-SIDE CONSTANTS
SLOTS_PER_CLASS = 8
FRAC = 1 << 24
OFFSET_MASK = 0xFFFFFFFF
GRANT_INTERVAL_RESET = 0x00012735
DOWNLINK_RATE_RESET = 0xDE000000
DOWNLINK_BURST_RESET = 8192
GRANT_LIMIT_RESET = 1048576
GRANT_TIMEOUT_RESET = 90000

# REGISTERS
REG_DOWNLINK_RATE = 0x003C
REG_DOWNLINK_BURST = 0x0058
REG_GRANT_INTERVAL = 0x005C
CLS_GRANT_LIMIT = 0x34
CLS_GRANT_TIMEOUT = 0x38
CNT_GRANTS = 0x1190
CNT_WRITEOFF = 0x1198
CNT_RX_DROPS = 0x11B0


def bucket_of(remaining):
    """SRPT bucket, floor(log2(remaining)); remaining must be non-zero."""
    return remaining.bit_length() - 1


def ceil_div(a, b):
    return -(-a // b)


@dataclass
class RxEntry:
    flow: int
    valid: bool = False
    gen: int = None  # learned from the first RTS or RX_PROG
    cls: int = 0
    demand_end: int = 0
    granted_end: int = 0
    received_end: int = 0
    setup_cycle: int = None
    teardown_cycle: int = None
    rts_cycle: int = None  # last RTS that raised demand
    rts_order: int = None
    first_grant: int = None
    last_grant_cycle: int = None
    last_grant_len: int = 0
    grants: list = field(default_factory=list)  # (cycle, grant_end, len)
    written_off: int = 0

    def remaining(self):
        if seq_gt(self.demand_end, self.granted_end):
            return (self.demand_end - self.granted_end) & OFFSET_MASK
        return 0

    def outstanding(self):
        return (self.granted_end - self.received_end) & OFFSET_MASK


class RxModel:
    """Receive side as the specification gives it, driven from the port monitor.

    Grants are checked when they leave m_axis_grant. With the grant sink never
    stalled, a grant leaves a fixed number of cycles after its choice, so the
    spacing and token-bucket rules hold on output cycles too.
    """

    def __init__(self, env, mtu=4096, port_timing=True):
        self.env = env
        self.mtu = mtu
        # Spacing and the token bucket are checked on output cycles only while
        # the grant sink never stalls, since a stalled grant leaves late.
        self.port_timing = port_timing
        self.grant_interval = GRANT_INTERVAL_RESET
        self.downlink_rate = DOWNLINK_RATE_RESET
        self.downlink_burst = DOWNLINK_BURST_RESET
        self.grant_limit = [GRANT_LIMIT_RESET] * 8
        self.grant_timeout = [GRANT_TIMEOUT_RESET] * 8
        self.entries = {}
        self.rx_drops = 0
        self.grants_seen = 0
        self.grant_bytes = 0
        self.writeoff_bytes = 0
        self.rts_count = 0
        self.errors = []
        self.grant_log = []  # (cycle, flow, len)
        self.max_outstanding_senders = [0] * 8
        self.allowed_after_teardown = {}  # flow -> grant word allowed once
        self.grant_listeners = []
        self._grant_index = 0
        # token bucket prefix check, in 2^-24 byte units
        self._bytes_sum = 0
        self._bucket_min = None
        self.bucket_worst = 0
        env.fb_listeners.append(self.on_fb)
        env.cycle_hooks.append(self.on_cycle)

    def error(self, text):
        self.errors.append(text)
        self.env.scoreboard.error(text)

    def entry(self, flow):
        state = self.entries.get(flow)
        if state is None:
            state = RxEntry(flow)
            self.entries[flow] = state
        return state

    # CONFIGURATION
    async def configure(self, grant_interval=None, downlink_rate=None, downlink_burst=None):
        regs = self.env.regs
        if grant_interval is not None:
            await regs.wr(REG_GRANT_INTERVAL, grant_interval)
            self.grant_interval = grant_interval
        if downlink_rate is not None:
            await regs.wr(REG_DOWNLINK_RATE, downlink_rate)
            self.downlink_rate = downlink_rate
        if downlink_burst is not None:
            await regs.wr(REG_DOWNLINK_BURST, downlink_burst)
            self.downlink_burst = downlink_burst

    async def configure_class(self, cls, grant_limit=None, grant_timeout=None):
        regs = self.env.regs
        if grant_limit is not None:
            await regs.wr(regs.cls_reg(cls, CLS_GRANT_LIMIT), grant_limit)
            self.grant_limit[cls] = grant_limit
        if grant_timeout is not None:
            await regs.wr(regs.cls_reg(cls, CLS_GRANT_TIMEOUT), grant_timeout)
            self.grant_timeout[cls] = grant_timeout

    # COMMANDS
    def expect_setup(self, flow, cls):
        """Expected error of RX_SETUP, applied to the model."""
        if flow >= self.env.model.build.num_flows:
            return True
        state = self.entry(flow)
        if state.valid:
            return True
        fresh = RxEntry(flow, valid=True, cls=cls, setup_cycle=self.env.cycle)
        self.entries[flow] = fresh
        return False

    def expect_teardown(self, flow):
        if flow >= self.env.model.build.num_flows:
            return True
        state = self.entry(flow)
        if not state.valid:
            return True
        state.valid = False
        state.teardown_cycle = self.env.cycle
        return False

    # FEEDBACK AT TRANSFER
    def on_fb(self, desc, reason, cycle):
        if desc.kind not in (FbType.RTS, FbType.RX_PROG) or desc.rsvd != 0:
            return
        if desc.flow >= self.env.model.build.num_flows:
            return
        state = self.entry(desc.flow)
        if not state.valid or (state.gen is not None and desc.gen != state.gen):
            self.rx_drops += 1
            return
        if state.gen is None:
            state.gen = desc.gen
        if desc.kind == FbType.RTS:
            self.rts_count += 1
            if seq_gt(desc.offset, state.demand_end):
                state.demand_end = desc.offset
                state.rts_cycle = cycle
                state.rts_order = self.rts_count
        else:
            state.received_end = seq_max(state.received_end, desc.offset)
            state.granted_end = seq_max(state.granted_end, state.received_end)

    def write_off(self, flow):
        """A grant timeout seen through the write-off counter."""
        state = self.entry(flow)
        lost = state.outstanding()
        state.written_off += lost
        self.writeoff_bytes += lost
        state.granted_end = state.received_end
        return lost

    # GRANTS AT TRANSFER
    def on_cycle(self, cycle):
        grants = self.env.grants
        while self._grant_index < len(grants):
            when, desc = grants[self._grant_index]
            self._grant_index += 1
            self.on_grant(when, desc)

    def on_grant(self, cycle, desc):
        self.grants_seen += 1
        flow = desc.flow
        if desc.rsvd != 0:
            self.error(f"grant for flow {flow}: reserved bits {desc.rsvd:#x}")
        if flow >= self.env.model.build.num_flows:
            self.error(f"grant for flow {flow} out of range")
            return
        state = self.entry(flow)
        if not state.valid:
            allowed = self.allowed_after_teardown.pop(flow, None)
            if allowed is not None and allowed == (desc.grant_end, desc.gen, desc.cls):
                self.grant_log.append((cycle, flow, 0))
                return
            self.error(f"grant for flow {flow} (gen {desc.gen}, end "
                       f"{desc.grant_end:#x}) after its RX_TEARDOWN or before RX_SETUP")
            return
        if state.gen is None or desc.gen != state.gen:
            self.error(f"grant for flow {flow}: gen {desc.gen}, learned {state.gen}")
        if desc.cls != state.cls:
            self.error(f"grant for flow {flow}: class {desc.cls}, set up in {state.cls}")
        length = (desc.grant_end - state.granted_end) & OFFSET_MASK
        remaining = state.remaining()
        outstanding = state.outstanding()
        if remaining == 0:
            self.error(f"grant for flow {flow} to {desc.grant_end:#x} with no "
                       f"remaining demand (demand_end {state.demand_end:#x}, granted_end "
                       f"{state.granted_end:#x})")
        elif length != min(self.mtu, remaining):
            self.error(f"grant for flow {flow} of {length} bytes "
                       f"(end {desc.grant_end:#x}, granted_end {state.granted_end:#x}), expected "
                       f"min(MTU {self.mtu}, remaining {remaining})")
        if seq_gt(desc.grant_end, state.demand_end):
            self.error(f"grant for flow {flow}: end {desc.grant_end:#x} beyond demand "
                       f"{state.demand_end:#x}")
        if outstanding >= self.grant_limit[state.cls]:
            self.error(f"grant for flow {flow} with {outstanding} bytes outstanding, limit "
                       f"{self.grant_limit[state.cls]}")
        if self.port_timing and state.last_grant_cycle is not None:
            spacing = ceil_div(state.last_grant_len * self.grant_interval, FRAC)
            gap = cycle - state.last_grant_cycle
            if gap < spacing:
                self.error(f"grants of flow {flow} {gap} cycles apart, "
                           f"last length {state.last_grant_len} needs {spacing}")
        if length == 0 or length > self.mtu or seq_gt(state.granted_end, desc.grant_end):
            # Unusable length: keep the model's offsets so later checks stay meaningful.
            return
        if self.port_timing:
            self._bucket_check(cycle, length)
        state.granted_end = desc.grant_end
        state.last_grant_cycle = cycle
        state.last_grant_len = length
        if state.first_grant is None:
            state.first_grant = cycle
        state.grants.append((cycle, desc.grant_end, length))
        self.grant_bytes += length
        self.grant_log.append((cycle, flow, length))
        busy = sum(1 for e in self.entries.values()
                   if e.valid and e.cls == state.cls and e.outstanding() != 0)
        self.max_outstanding_senders[state.cls] = max(self.max_outstanding_senders[state.cls],
                                                      busy)
        if busy > SLOTS_PER_CLASS:
            self.error(f"{busy} senders of class {state.cls} hold granted, "
                       f"unreceived bytes")
        for listener in self.grant_listeners:
            listener(cycle, state, length)

    def _bucket_check(self, cycle, length):
        """Grants i to j never exceed max(DOWNLINK_BURST, len of grant j) + rate x
        (cycle j - cycle i)."""
        rate = self.downlink_rate
        before = self._bytes_sum * FRAC - rate * cycle
        if self._bucket_min is None or before < self._bucket_min:
            self._bucket_min = before
        self._bytes_sum += length
        after = self._bytes_sum * FRAC - rate * cycle
        excess = after - self._bucket_min
        self.bucket_worst = max(self.bucket_worst, excess)
        limit = max(self.downlink_burst, length) * FRAC
        if excess > limit:
            self.error(f"grants exceed the token bucket by {(excess - limit) / FRAC:.1f} bytes")

    def restart_bucket_check(self):
        """Judge the token bucket from the next grant on, as after a DOWNLINK_RATE write whose
        new value the model holds. The grants before then are not compared with later ones."""
        self._bytes_sum = 0
        self._bucket_min = None

    def rate_between(self, start_cycle, end_cycle):
        """Granted bytes per cycle over a span of output cycles."""
        total = sum(length for when, _, length in self.grant_log
                    if start_cycle <= when < end_cycle)
        return total / max(1, end_cycle - start_cycle)

    # DELIVERY
    def check_drained(self, flows):
        for flow in flows:
            state = self.entry(flow)
            if state.valid and state.remaining() != 0:
                self.error(f"flow {flow}: {state.remaining()} bytes of demand never granted")


class RxDatapath:
    """Delivers granted bytes: an RX_PROG to the grant end after a delay, in order."""

    def __init__(self, env, model, delay=(40, 120)):
        self.env = env
        self.model = model
        self.delay = delay
        self.rng = env.rng
        self.last = {}
        self.held = {}
        self.enabled = set()
        self.delivered = {}
        model.grant_listeners.append(self.on_grant)

    def on_grant(self, cycle, state, length):
        flow = state.flow
        if flow not in self.enabled:
            return
        end = state.granted_end
        if flow in self.held:
            self.held[flow].append(end)
            return
        self._schedule(flow, state.gen, end)

    def _schedule(self, flow, gen, end, delay=None):
        env = self.env
        when = env.cycle + (self.rng.randint(*self.delay) if delay is None else delay)
        when = max(when, self.last.get(flow, 0) + 1)
        self.last[flow] = when
        word = pack_fb(FbType.RX_PROG, flow, gen=gen, offset=end)

        def send():
            self.delivered[flow] = end
            env.send_fb(word)
        env.at(when, send)

    def hold(self, flow):
        self.held.setdefault(flow, [])

    def release(self, flow, delay=1):
        ends = self.held.pop(flow, [])
        if ends:
            self._schedule(flow, self.model.entry(flow).gen, ends[-1], delay=delay)
        return bool(ends)


def rts_word(flow, gen, demand):
    return pack_fb(FbType.RTS, flow, gen=gen, offset=demand & OFFSET_MASK)


def rx_prog_word(flow, gen, end):
    return pack_fb(FbType.RX_PROG, flow, gen=gen, offset=end & OFFSET_MASK)
