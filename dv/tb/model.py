import copy
from collections import Counter, deque
from dataclasses import dataclass, field, fields
from fractions import Fraction
from operator import attrgetter

from .desc import (CmdOp, Drop, FbType, Mode, Policy, REQ_POST, seq_add, seq_ge, seq_gt,
                   seq_max)
from .timer_model import TimerModel

# SPECIFICATION CONSTANTS
RECIP_REL_ERROR = Fraction(1, 1 << 16)
INTERVAL_ONES = (1 << 40) - 1
RATE_MIN_RAW = 256  # 2^-16 bytes per cycle in Q8.24
GRANT_RANGE = 1 << 30
REWIND_MOD = 16
GEN_MOD = 256


def setup_gens(gen, tx_gens):
    """Generations a SETUP can give: plus one, or plus two where plus one is TX.gen."""
    ahead = (gen + 1) % GEN_MOD
    return {(gen + 2) % GEN_MOD if held == ahead else ahead for held in tx_gens}


# Most transmit passes in flight at once
TX_PIPE_DEPTH = 14
FRAC = 1 << 24

# Delay estimator
RTT_SAMPLE_MAX = (1 << 24) - 1
# A pass reads FB no later than this many cycles after an event's transfer
FB_LATENCY = 16
# The event time of a stream event lies in [transfer, transfer + EVENT_SLACK]
# unless the model is told to take the transfer cycle exactly.
EVENT_SLACK = FB_LATENCY
# The model's time base is aligned on one stored event time, which may itself
# lie a cycle or two after its transfer.
EVENT_EARLY = 4
# An event transferred this many cycles or fewer before a command's CMD_OP
# write, or before its completion, may apply on either side of the command.
COMMAND_FREE_BEFORE = 16
# Cycles from the CMD_OP write to the model's command call, at most
COMMAND_CALL_DELAY = 8
# A flow's events are kept this long for the orders of a command that follows
JOURNAL_CYCLES = 64


class History:
    """Values of one FB field with the transfer times of the events that set them."""

    KEEP = 64

    def __init__(self, initial=0):
        self.base = initial
        self.entries = []

    def add(self, time, value):
        self.entries.append((time, value))
        if len(self.entries) > self.KEEP:
            self.base = self.entries.pop(0)[1]

    def candidates(self, ts):
        """Values that a pass at ts may have read.

        An event transferred FB_LATENCY cycles or more before the pass is
        always seen, and one transferred after the pass never is.
        """
        settled = self.base
        maybe = set()
        for time, value in self.entries:
            if time <= ts - FB_LATENCY:
                settled = value
            elif time <= ts:
                maybe.add(value)
        return {settled} | maybe


@dataclass
class ClassConfig:
    mode: int = Mode.PULL
    policy: int = Policy.FIXED
    quantum: int = 4096
    bdp: int = 1048576
    max_lag: int = 65536
    target_delay: int = 6750
    md_shift: int = 2
    ai_rate: int = 0x00010000
    ai_window: int = 64
    rate_min: int = 0x00010000
    rate_max: int = 0xDE000000
    window_max: int = 2097152
    rto_min: int = 45000
    rto_max: int = 4500000


@dataclass
class BuildConfig:
    num_flows: int = 16384
    num_dests: int = 4096
    num_classes: int = 8
    stamp_w: int = 32
    dec_queue_depth: int = 16


def interval_exact(rate_raw):
    """Exact 1/rate in Q16.24 units (cycles per byte times 2^24)."""
    return Fraction(1 << 48, rate_raw)


def interval_in_bound(interval_raw, rate_raw):
    exact = interval_exact(rate_raw)
    if exact >= INTERVAL_ONES:
        return interval_raw == INTERVAL_ONES or abs(interval_raw - exact) <= exact * RECIP_REL_ERROR
    return abs(interval_raw - exact) <= exact * RECIP_REL_ERROR


def rate_legal(rate_raw):
    return rate_raw >= RATE_MIN_RAW


class TimeBase:
    """Design time (the engine's own cycle counter) seen from testbench cycles."""

    TOLERANCE = 4

    def __init__(self):
        self.base_value = None
        self.base_cycle = None
        self.epoch = 0  # counts writes of TIME
        self.exact = False  # offset confirmed against a stored event time

    def adjust(self, delta):
        self.base_value += delta
        self.exact = True

    def set(self, value, cycle):
        self.base_value = value
        self.base_cycle = cycle
        self.epoch += 1
        self.exact = False

    def known(self):
        return self.base_value is not None

    def now(self, cycle):
        """Unwrapped design time at a testbench cycle (Python int, may pass 2^64)."""
        return self.base_value + (cycle - self.base_cycle)

    def unwrap(self, ts, cycle):
        ref = self.now(cycle)
        period = 1 << 64
        k = round((ref - ts) / period)
        return ts + k * period


@dataclass
class FlowState:
    flow: int
    # FB side
    valid: bool = False
    gen: int = 0
    mode: int = Mode.CLASS
    cls: int = 0
    dest: int = 0
    policy: int = Policy.CLASS
    path: int = 0
    tx_path: int = 0  # path of the last data decision, TX.path once TX is written
    rate: int = 0
    window: int = 0
    snd_una: int = 0
    grant_end: int = 0
    post_end: int = 0
    unsched_end: int = 0
    rewind_off: int = 0
    rewind_cnt: int = 0
    srtt: int = 0
    rttvar: int = 0
    rto: int = 0
    # bounds over the allowed event times
    srtt_lo: int = 0
    srtt_hi: int = 0
    rttvar_lo: int = 0
    rttvar_hi: int = 0
    rto_lo: int = 0
    rto_hi: int = 0
    # stored event times as windows [lo, hi] of full times
    last_dec_lo: int = 0
    last_dec_hi: int = 0
    last_dec: int = 0  # at the transfer cycle (the sender-build rule)
    last_prog_lo: int = 0
    last_prog_hi: int = 0
    arith_known: bool = True  # False once a decrease gate or an event order could not be decided
    arith_time: int = None  # event time of the last accepted ACK or NACK
    modify_open: bool = False  # a MODIFY that changes R or W is running
    rtt_samples: int = 0
    decreases: int = 0
    increases: int = 0
    limit_hist: list = field(default_factory=list)  # (time, snd_una + window)
    # TX side, as the decisions show it
    snd_nxt: int = 0
    snd_max: int = 0
    demand_sent: int = 0
    last_len: int = 0
    last_ts: int = None
    last_data_ts: int = None  # last_send: data decisions only
    elig_lo: int = None  # 2^-24 cycle units
    elig_hi: int = None
    interval_raw: int = None
    # bookkeeping
    post_hist: set = field(default_factory=set)
    grant_hist: set = field(default_factory=set)  # every grant_end, where a packet may be cut
    intervals: list = field(default_factory=list)  # Fractions, cycles per byte
    modes: set = field(default_factory=set)
    settle_time: int = None
    rate_time: int = None  # last change of R, while passes may still read the interval before it
    routes: set = None  # (effective policy, path) in force before a MODIFY still settling
    rewind_pending: bool = False
    last_nack_time: int = 0
    una_at_nack: int = 0
    unsched_known: bool = True
    unsched_before: int = None  # unsched_end before a MODIFY still settling
    setup_time: int = None
    teardown_time: int = None
    old_gen: int = None
    gen_choices: tuple = None  # (generations the SETUP could give, tx_gens before it)
    tx_gens: set = field(default_factory=lambda: {0})  # values TX.gen can hold
    sendable_since: int = None
    listed_hi: int = None  # latest time the last data decision's pass can have listed the flow at
    decisions: int = 0
    bytes: int = 0
    record: list = None  # (ts, len) of every data decision when recording
    # TX word as the decisions leave it; sets hold the values a pass may have read
    una_hist: History = field(default_factory=History)
    rewind_hist: History = field(default_factory=History)
    tx_written: bool = False
    tx_init_ts: int = None
    tx_last_send: int = None
    tx_idle_since: set = field(default_factory=set)
    tx_rewind_cnt: set = field(default_factory=set)
    tx_idle_log: list = field(default_factory=list)  # (ts, snd_max, snd_una read) of data passes
    timer: object = None  # RTO checks, kept by TimerModel


@dataclass
class ClassCounters:
    decisions: int = 0
    bytes: int = 0
    drops: int = 0
    duplicates: int = 0


# TX side of a flow, as the decisions leave it
TX_FIELDS = ("snd_nxt", "snd_max", "demand_sent", "last_len", "elig_lo", "elig_hi", "tx_written")
# Containers that only the port checks read, left out of a replayed copy
LOG_FIELDS = ("limit_hist", "una_hist", "rewind_hist", "grant_hist", "post_hist",
              "tx_idle_since", "tx_idle_log", "tx_rewind_cnt", "record", "timer")
FB_FIELDS = tuple(item.name for item in fields(FlowState)
                  if item.name not in TX_FIELDS + LOG_FIELDS + ("flow",))
get_fb = attrgetter(*FB_FIELDS)
get_tx = attrgetter(*TX_FIELDS)


@dataclass
class Journaled:
    """One event of a flow as the pipeline checks it, with the flow as it found it."""
    seq: int
    now: int
    request: bool
    desc: object
    gen: int
    fb: tuple
    tx: tuple


@dataclass
class OrderWindow:
    """The outcomes of a command's free events, for every place of the command among them.

    outcomes[k] lists (desc, request, reason, cls) of each event with the
    command after the first k of them, and states[k] is the flow that order
    leaves. place is the order the model took.
    """
    flow: int
    op: int
    place: int
    outcomes: list
    states: list


class _NoTimer:
    def before(self, state, now):
        pass

    def after(self, state, now):
        pass


def order_sums(windows, count):
    """Counter changes that the other allowed orders give, summed over the windows.

    count maps one outcome list to a Counter of keys. The result holds every
    sum of one change per window, the model's own order (no change) included.
    """
    sums = {()}
    for window in windows:
        base = count(window.outcomes[window.place])
        deltas = set()
        for outcome in window.outcomes:
            delta = count(outcome)
            delta.subtract(base)
            deltas.add(tuple(sorted((key, value) for key, value in delta.items() if value)))
        if deltas == {()}:
            continue
        merged = set()
        for total in sums:
            for delta in deltas:
                counts = Counter(dict(total))
                counts.update(dict(delta))
                merged.add(tuple(sorted((key, value) for key, value in counts.items() if value)))
        sums = merged
    return [dict(total) for total in sums]


class Model:
    def __init__(self, build=None):
        self.build = build or BuildConfig()
        # True: the event time is the transfer cycle (sender builds). False: any
        # cycle up to EVENT_SLACK later, and results are kept as bounds.
        self.exact_event_time = False
        self.time = TimeBase()
        self.timer = TimerModel(self)
        self.reset_state()

    def reset_state(self):
        self.mtu = 4096
        # Set by a test that writes MTU or QUANTUM under traffic (reg_timing.History)
        self.mtu_history = None
        self.quantum_history = {}
        self.max_lag_history = {}
        self.classes = [ClassConfig() for _ in range(8)]
        for config in self.classes:
            config.rto_max = min(config.rto_max, 1 << (self.build.stamp_w - 2))
        self.rx_valid = set()
        self.flows = {}
        self.counters = [ClassCounters() for _ in range(8)]
        self.ingress_drops = {reason: 0 for reason in Drop}
        self.irq_status = 0
        self.irq_enable = 0
        self.unsupported_fb = {FbType.RTS, FbType.RX_PROG, FbType.PROBE_ACK}
        self.time = TimeBase()
        self.valid_count = [0] * 8
        # Smallest len of a data decision of each class since reset, m[k] of the service bound
        self.len_min = [None] * 8
        self.forget_service()
        self.events = 0
        self.discarded = 0
        self.timer.reset()
        # Recent events of each flow, kept for the orders of a command
        self.journal = {}
        self.journal_seq = 0
        self.journal_hold = set()
        self.command_marks = {}
        self.order_windows = []
        self.last_window = {}

    def mtus(self, ts):
        """MTU values that a pass with pass time ts may use."""
        return self.mtu_history.values(ts) if self.mtu_history is not None else {self.mtu}

    def mtus_between(self, start, end):
        if self.mtu_history is None:
            return {self.mtu}
        return self.mtu_history.values_between(start, end)

    def quanta_between(self, cls, start, end):
        history = self.quantum_history.get(cls)
        if history is None:
            return {self.classes[cls].quantum}
        return history.values_between(start, end)

    def flow(self, flow_id):
        state = self.flows.get(flow_id)
        if state is None:
            state = FlowState(flow_id)
            self.flows[flow_id] = state
        return state

    # MODES AND CREDIT
    def effective_mode(self, mode, cls):
        if mode == Mode.CLASS:
            class_mode = self.classes[cls].mode
            return Mode.PULL if class_mode == Mode.CLASS else class_mode
        return mode

    def flow_mode(self, state):
        return self.effective_mode(state.mode, state.cls)

    def credit_ok(self, state, end, mode, ts=None):
        if mode in (Mode.PULL, Mode.HYBRID) and seq_gt(end, state.grant_end):
            return False
        if mode in (Mode.SENDER, Mode.HYBRID):
            limit = seq_add(state.snd_una, max(state.window, self.mtu))
            if ts is not None:
                limit = self.sender_limit_max(state, ts)
            if seq_gt(end, limit):
                return False
        return True

    def sender_limit_max(self, state, ts):
        """Highest snd_una + max(window, MTU) that a pass at ts may have read.

        A pass reads FB with every event transferred FB_LATENCY cycles before it,
        and possibly later ones, so a window cut shortly before ts may be unseen.
        The window is raised to the MTU of the pass, and snd_una only grows, so the
        floor is bounded by the current snd_una."""
        best = seq_add(state.snd_una, max([state.window] + list(self.mtus(ts))))
        earliest = ts - FB_LATENCY - 2
        before = None
        for time, limit in state.limit_hist:
            if time >= earliest:
                best = seq_max(best, limit)
            else:
                before = limit
        if before is not None:
            best = seq_max(best, before)
        return best

    def _note_limit(self, state, now):
        """Record the sender limit in force before a change at now."""
        state.limit_hist.append((now, seq_add(state.snd_una, state.window)))
        horizon = now - 4096
        while len(state.limit_hist) > 1 and state.limit_hist[1][0] < horizon:
            state.limit_hist.pop(0)

    @staticmethod
    def next_offset(state):
        """snd_nxt as the next pass raises it to snd_una."""
        return seq_max(state.snd_nxt, state.snd_una)

    def backlog(self, state):
        start = self.next_offset(state)
        if seq_gt(state.post_end, start):
            return (state.post_end - start) & 0xFFFFFFFF
        return 0

    def packet_length(self, state, mode):
        """min(MTU, backlog), cut to grant_end in pull and hybrid mode when the
        grant ends part-way into the packet."""
        length = min(self.mtu, self.backlog(state))
        start = self.next_offset(state)
        if mode in (Mode.PULL, Mode.HYBRID) and length and \
                seq_gt(seq_add(start, length), state.grant_end) and \
                seq_gt(state.grant_end, start):
            length = (state.grant_end - start) & 0xFFFFFFFF
        return length

    def sendable(self, state):
        """True when the flow has backlog and credit for its next packet."""
        if not state.valid:
            return False
        if self.backlog(state) == 0:
            return False
        mode = self.flow_mode(state)
        length = self.packet_length(state, mode)
        return self.credit_ok(state, seq_add(self.next_offset(state), length), mode)

    # FEEDBACK EVENTS
    def _pipeline_drop(self, state, reason):
        if reason == Drop.DUPLICATE:
            self.counters[state.cls].duplicates += 1
        else:
            self.counters[state.cls].drops += 1
        return reason

    def _ingress_drop(self, reason):
        self.ingress_drops[reason] += 1
        self.irq_status |= 1
        return reason

    def apply_fb(self, desc, now):
        """Apply one s_axis_fb beat at its transfer. Returns the drop reason."""
        self.events += 1
        if desc.kind not in set(int(kind) for kind in FbType):
            return self._ingress_drop(Drop.BAD_TYPE)
        if desc.rsvd != 0:
            return self._ingress_drop(Drop.RESERVED)
        if desc.kind != FbType.PROBE_ACK and desc.flow >= self.build.num_flows:
            return self._ingress_drop(Drop.FLOW_RANGE)
        if desc.kind == FbType.PROBE_ACK and desc.dest >= self.build.num_dests:
            return self._ingress_drop(Drop.DEST_RANGE)
        if desc.kind in self.unsupported_fb:
            self.discarded += 1
            return Drop.NONE
        state = self.flow(desc.flow)
        self._journal(state, desc, now, False)
        self.timer.before(state, now)
        if not state.valid:
            return self._pipeline_drop(state, Drop.INVALID)
        if desc.gen != state.gen:
            return self._pipeline_drop(state, Drop.GEN)
        kind = desc.kind
        offset = desc.offset
        mode = self.flow_mode(state)
        sender = mode in (Mode.SENDER, Mode.HYBRID)
        if kind == FbType.CNP and not sender:
            return self._pipeline_drop(state, Drop.UNSUPPORTED)
        self._note_limit(state, now)
        if kind == FbType.GRANT:
            if seq_gt(offset, seq_add(state.snd_una, GRANT_RANGE)):
                return self._pipeline_drop(state, Drop.RANGE)
            if not seq_gt(offset, state.grant_end):
                return self._pipeline_drop(state, Drop.DUPLICATE)
            state.grant_end = offset
            state.grant_hist.add(offset)
        elif kind == FbType.ACK:
            if seq_gt(offset, state.snd_max):
                return self._pipeline_drop(state, Drop.RANGE)
            if not seq_gt(offset, state.snd_una):
                return self._pipeline_drop(state, Drop.DUPLICATE)
            sample = self.rtt_sample(now, desc.ts_echo)
            late = self.rtt_sample(now + self.slack(), desc.ts_echo)
            early = self.rtt_sample(now - self.early(), desc.ts_echo)
            target = self.classes[state.cls].target_delay
            congestion = bool(desc.ecn or desc.cnp) or \
                (sample is not None and sample > target)
            if not (desc.ecn or desc.cnp) and sender and \
                    (sample is not None and sample > target) != (late is not None and late > target):
                state.arith_known = False
            if (sample is None) != (late is None):
                state.arith_known = False
            srtt_before = (state.srtt, state.srtt_lo, state.srtt_hi)
            self._note_arith(state, now)
            self._raise_una(state, offset)
            state.una_hist.add(now, state.snd_una)
            self._set_prog(state, now)
            if sample is not None:
                # an echo within the early slack of t still gives a sample at t
                self._rtt_update(state, sample, 0 if early is None else early,
                                 RTT_SAMPLE_MAX if late is None else late)
            if sender:
                if congestion:
                    self._decrease(state, now, srtt_before)
                else:
                    self._increase(state, now)
        elif kind == FbType.NACK:
            if seq_gt(offset, state.snd_max) or seq_gt(state.snd_una, offset):
                return self._pipeline_drop(state, Drop.RANGE)
            self._note_arith(state, now)
            if not state.rewind_pending:
                state.una_at_nack = state.snd_una
            state.last_nack_time = now
            if seq_gt(offset, state.snd_una):
                self._set_prog(state, now)
            self._raise_una(state, offset)
            state.una_hist.add(now, state.snd_una)
            state.rewind_off = offset
            state.rewind_cnt = (state.rewind_cnt + 1) % REWIND_MOD
            state.rewind_hist.add(now, state.rewind_cnt)
            state.rewind_pending = True
            if sender:
                self._decrease(state, now, (state.srtt, state.srtt_lo, state.srtt_hi))
        elif kind == FbType.CNP:
            self._decrease(state, now, (state.srtt, state.srtt_lo, state.srtt_hi))
        self._touch(state, now)
        self.timer.after(state, now)
        return Drop.NONE

    @staticmethod
    def _note_arith(state, now):
        """An ACK or NACK that a running MODIFY may precede or follow leaves R
        and W undecided, since the two orders give different values."""
        state.arith_time = now
        if state.modify_open:
            state.arith_known = False

    # SENDER-MODE ARITHMETIC AND DELAY ESTIMATOR
    @staticmethod
    def rtt_sample(now, ts_echo):
        diff = (now - ts_echo) % (1 << 64)
        if diff >= 1 << 63:
            return None
        return min(diff, RTT_SAMPLE_MAX)

    def slack(self):
        return 0 if self.exact_event_time else EVENT_SLACK

    def early(self):
        return 0 if self.exact_event_time else EVENT_EARLY

    def _set_prog(self, state, now):
        state.last_prog_lo, state.last_prog_hi = now - self.early(), now + self.slack()

    @staticmethod
    def _estimate(srtt, rttvar, sample):
        if srtt == 0:
            return 8 * sample, 2 * sample
        srtt = srtt - (srtt >> 3) + sample
        return srtt, rttvar - (rttvar >> 2) + abs(sample - (srtt >> 3))

    def _rtt_update(self, state, sample, early, late):
        config = self.classes[state.cls]
        state.rtt_samples += 1

        def rto(srtt, rttvar):
            return min(max((srtt >> 3) + rttvar, config.rto_min), config.rto_max)

        state.srtt, state.rttvar = self._estimate(state.srtt, state.rttvar, sample)
        state.rto = rto(state.srtt, state.rttvar)
        # Bounds: srtt is monotone in its inputs; rttvar takes the extremes of
        # |M - srtt'/8| over the bounds, which is wider than needed but safe.
        candidates = []
        for srtt in {state.srtt_lo, state.srtt_hi}:
            for rttvar in {state.rttvar_lo, state.rttvar_hi}:
                for value in {early, late}:
                    candidates.append(self._estimate(srtt, rttvar, value))
        srtts = [c[0] for c in candidates]
        state.srtt_lo, state.srtt_hi = min(srtts), max(srtts)
        if state.srtt_lo == state.srtt_hi:
            state.rttvar_lo = min(c[1] for c in candidates)
            state.rttvar_hi = max(c[1] for c in candidates)
        else:
            low_v = min(v - (v >> 2) for v in (state.rttvar_lo, state.rttvar_hi)) \
                if min(state.srtt_lo, state.srtt_hi) else 0
            high_v = max(v - (v >> 2) for v in (state.rttvar_lo, state.rttvar_hi))
            s_lo, s_hi = state.srtt_lo >> 3, state.srtt_hi >> 3
            dev_lo = max(0, early - s_hi, s_lo - late)
            dev_hi = max(late - s_lo, s_hi - early)
            state.rttvar_lo = min(low_v + dev_lo, min(c[1] for c in candidates))
            state.rttvar_hi = max(high_v + dev_hi, max(c[1] for c in candidates))
        state.rto_lo = rto(state.srtt_lo, state.rttvar_lo)
        state.rto_hi = rto(state.srtt_hi, state.rttvar_hi)

    def _elapsed(self, now, past):
        return (now - past) % (1 << self.build.stamp_w)

    def _decrease(self, state, now, srtt_before):
        srtt, srtt_lo, srtt_hi = srtt_before
        gate = srtt >> 3
        opened = self._elapsed(now, state.last_dec) >= gate
        # Over the allowed event times and stored times the gate may differ
        least = max(0, now - self.early() - state.last_dec_hi)
        most = now + self.slack() - state.last_dec_lo
        if not (least >= srtt_hi >> 3 or most < srtt_lo >> 3):
            state.arith_known = False
        if not opened:
            return
        config = self.classes[state.cls]
        shift = config.md_shift
        rate = min(state.rate, max(state.rate - (state.rate >> shift), config.rate_min))
        state.window = min(state.window, max(state.window - (state.window >> shift), self.mtu))
        state.last_dec_lo, state.last_dec_hi = now - self.early(), now + self.slack()
        state.last_dec = now
        state.decreases += 1
        self.note_silent_pass(state.cls, now)
        self._new_rate(state, rate, now)

    def _increase(self, state, now):
        config = self.classes[state.cls]
        rate = max(state.rate, min(state.rate + config.ai_rate, config.rate_max))
        state.window = max(state.window, min(state.window + config.ai_window, config.window_max))
        state.increases += 1
        # A raise can list the flow again, for a pass that finds it not yet eligible
        if rate != state.rate:
            self.note_silent_pass(state.cls, now)
        self._new_rate(state, rate, now)

    def _new_rate(self, state, rate, now):
        if rate == state.rate:
            return
        state.rate = rate
        state.interval_raw = None
        exact = interval_exact(rate)
        # keep only the extremes: the pacing bracket needs no more
        state.intervals = [min(state.intervals + [exact]), max(state.intervals + [exact])]
        state.rate_time = now

    def _raise_una(self, state, offset):
        state.snd_una = seq_max(state.snd_una, offset)
        state.grant_end = seq_max(state.grant_end, offset)
        state.grant_hist.add(state.grant_end)
        state.unsched_end = seq_max(state.unsched_end, offset)

    def apply_req(self, desc, now):
        self.events += 1
        if desc.kind != REQ_POST:
            return self._ingress_drop(Drop.BAD_TYPE)
        if desc.rsvd != 0:
            return self._ingress_drop(Drop.RESERVED)
        if desc.flow >= self.build.num_flows:
            return self._ingress_drop(Drop.FLOW_RANGE)
        state = self.flow(desc.flow)
        self._journal(state, desc, now, True)
        self.timer.before(state, now)
        if not state.valid:
            return self._pipeline_drop(state, Drop.INVALID)
        if desc.gen != state.gen:
            return self._pipeline_drop(state, Drop.GEN)
        if not seq_gt(desc.post_end, state.post_end):
            return self._pipeline_drop(state, Drop.DUPLICATE)
        # A snd_nxt behind snd_una after a rewind counts as idle
        idle = not seq_gt(state.snd_nxt, state.snd_una) and state.snd_una == state.post_end
        state.post_end = desc.post_end
        state.post_hist.add(desc.post_end)
        if idle and self.flow_mode(state) in (Mode.PULL, Mode.HYBRID):
            window_end = seq_add(state.snd_una, self.classes[state.cls].bdp)
            state.grant_end = seq_max(state.grant_end, window_end)
            state.grant_hist.add(state.grant_end)
            state.unsched_end = window_end
        self._touch(state, now)
        self.timer.after(state, now)
        return Drop.NONE

    def _touch(self, state, now):
        """Track when the flow is due: sendable, seen by a pass and past its eligible time."""
        if not self.sendable(state):
            if state.valid:
                self.note_silent_pass(state.cls, now)
            state.sendable_since = None
            return
        eligible = self.due_bound(state)
        if state.sendable_since is None:
            state.sendable_since = max(now + FB_LATENCY, eligible or 0)
        elif eligible is not None:
            # A pass from FB_LATENCY cycles on reads the interval in force, so a
            # raised rate brings the due time forward and a lowered one pushes it back.
            state.sendable_since = max(min(state.sendable_since, now + FB_LATENCY), eligible)

    # SERVICE BOUND INPUTS
    def note_silent_pass(self, cls, now):
        self.silent_pass_times.append(now)
        self.class_silent_times[cls].append(now)

    def forget_service(self):
        """Drop the time-stamped inputs of the service bound (reset or a new time base)."""
        self.silent_pass_times = []  # events that can cost a pass with no decision
        self.class_silent_times = [[] for _ in range(8)]  # the same, by class of the flow
        self.rts_times = []
        self.class_rts_times = [[] for _ in range(8)]
        self.decision_times = []
        self.probe_times = []  # in the order they left, which is the order of their stamps
        self.stall_times = []  # cycles with m_axis_tx offered and not taken
        self.blind_until = None  # the monitor slept until this time

    # FLOW COMMANDS
    def command(self, op, flow, args, now):
        """Apply a flow command at its issue. Returns (error, gen)."""
        mode, cls, policy, path, dest, rate = args
        if op == CmdOp.NOP:
            raise ValueError("op 0 starts no command, so it has no issue to model")
        if op not in (CmdOp.SETUP, CmdOp.TEARDOWN, CmdOp.MODIFY, CmdOp.READ,
                      CmdOp.RX_SETUP, CmdOp.RX_TEARDOWN):
            # op 7
            self.irq_status |= 2
            return True, None
        if flow >= self.build.num_flows:
            self.irq_status |= 2
            return True, None
        if op in (CmdOp.RX_SETUP, CmdOp.RX_TEARDOWN):
            # the receive entry; the generation field is unspecified
            valid = flow in self.rx_valid
            if (op == CmdOp.RX_SETUP) == valid:
                self.irq_status |= 2
                return True, None
            if op == CmdOp.RX_SETUP:
                self.rx_valid.add(flow)
            else:
                self.rx_valid.discard(flow)
            return False, None
        if op == CmdOp.SETUP and dest >= self.build.num_dests:
            self.irq_status |= 2
            return True, None
        if op in (CmdOp.SETUP, CmdOp.MODIFY) and not rate_legal(rate):
            self.irq_status |= 2
            return True, None
        state = self.flow(flow)
        self.command_marks[flow] = (self.journal_seq, get_fb(state), get_tx(state))
        self.timer.before(state, now)
        if op == CmdOp.SETUP:
            if state.valid:
                self.irq_status |= 2
                return True, state.gen
            # The SETUP reads TX.gen, which the model knows only as a set once
            # passes that make no decision may have written it
            choices = setup_gens(state.gen, state.tx_gens)
            gen = min(choices)
            record = state.record
            old_gen = state.gen
            teardown_time = state.teardown_time
            fresh = FlowState(flow)
            fresh.valid = True
            fresh.gen = gen
            fresh.gen_choices = (choices, state.tx_gens) if len(choices) > 1 else None
            fresh.tx_gens = state.tx_gens | choices
            # the old entry of an earlier generation can hold the first pass back
            fresh.old_gen = old_gen if state.setup_time is not None else None
            fresh.teardown_time = teardown_time
            fresh.mode = mode
            fresh.cls = cls
            fresh.dest = dest
            fresh.policy = policy
            fresh.path = path
            fresh.rate = rate
            fresh.window = self.classes[cls].bdp
            fresh.intervals = [interval_exact(rate)]
            fresh.modes = {self.effective_mode(mode, cls)}
            fresh.post_hist = {0}
            fresh.setup_time = now
            # the CMD_OP write takes effect a few cycles before its response
            fresh.last_dec_lo = fresh.last_prog_lo = now - EVENT_EARLY
            fresh.last_dec = now + 8  # inside the command's window; a straddle is flagged
            fresh.last_dec_hi = fresh.last_prog_hi = now + 256
            fresh.record = [] if record is not None else None
            self.flows[flow] = fresh
            self.valid_count[cls] += 1
            self.note_silent_pass(cls, now)
            return False, (gen if fresh.gen_choices is None else None)
        if op == CmdOp.TEARDOWN:
            if not state.valid:
                self.irq_status |= 2
                return True, state.gen
            state.valid = False
            state.teardown_time = None
            state.sendable_since = None
            self.valid_count[state.cls] -= 1
            self.note_silent_pass(state.cls, now)
            self.timer.after(state, now)
            return False, state.gen
        if op == CmdOp.MODIFY:
            if not state.valid:
                self.irq_status |= 2
                return True, state.gen
            old_mode = self.flow_mode(state)
            old_policy = state.policy if state.policy != Policy.CLASS else \
                self.classes[state.cls].policy
            old_route = (old_policy, state.path)
            state.routes = set(state.routes or ()) | {old_route}
            state.mode = mode
            state.policy = policy
            state.path = path
            if rate != state.rate:
                state.rate = rate
                state.interval_raw = None
                state.intervals = [min(state.intervals + [interval_exact(rate)]),
                                   max(state.intervals + [interval_exact(rate)])]
                state.rate_time = now
            new_mode = self.flow_mode(state)
            new_policy = policy if policy != Policy.CLASS else self.classes[state.cls].policy
            if {old_mode, new_mode} & {Mode.SENDER, Mode.HYBRID}:
                state.modify_open = True
                edge = now - COMMAND_CALL_DELAY - COMMAND_FREE_BEFORE
                if state.arith_time is not None and state.arith_time >= edge:
                    state.arith_known = False
            state.modes = set(state.modes) | {new_mode}
            # A change of R alone is followed exactly through rate_time
            if new_mode != old_mode or (new_policy, path) != old_route or \
                    state.settle_time is not None:
                state.settle_time = now
            state.unsched_before = state.unsched_end
            if old_mode == Mode.SENDER and new_mode in (Mode.PULL, Mode.HYBRID):
                window_end = seq_add(state.snd_una, self.classes[state.cls].bdp)
                state.grant_end = seq_max(state.grant_end, window_end)
                state.grant_hist.add(state.grant_end)
                state.unsched_end = window_end
            # Its wake lists the flow at once, for a pass that may find it
            # not yet eligible.
            self.note_silent_pass(state.cls, now)
            self._touch(state, now)
            self.timer.after(state, now)
            return False, state.gen
        return False, state.gen

    # COMMANDS AGAINST EVENTS
    def _journal(self, state, desc, now, request):
        entries = self.journal.get(state.flow)
        if entries is None:
            entries = self.journal[state.flow] = deque()
        if state.flow not in self.journal_hold:
            while entries and entries[0].now < now - JOURNAL_CYCLES:
                entries.popleft()
        self.journal_seq += 1
        entries.append(Journaled(self.journal_seq, now, request, desc, state.gen,
                                 get_fb(state), get_tx(state)))

    def hold_journal(self, flow):
        """Keep every event of the flow until its command is closed."""
        self.journal_hold.add(flow)

    def close_order(self, op, flow, args, write_time, done_time, failed):
        """Record the outcomes of the flow's events that may fall on either side of its command.

        An event transferred from COMMAND_FREE_BEFORE cycles before the CMD_OP
        write up to the completion may apply before or after the command. The
        completion is known only as the read that saw it, so the window ends
        there. The model applied the command at its call, and its state stays
        as that order leaves it. The counter checks, and the READ of a flow
        that stays torn down, take the other places from the window.
        """
        self.journal_hold.discard(flow)
        mark = self.command_marks.pop(flow, None)
        if mark is None or failed or write_time is None or \
                op not in (CmdOp.SETUP, CmdOp.TEARDOWN, CmdOp.MODIFY):
            return
        seq, fb, tx = mark
        self.last_window[flow] = None
        events = [entry for entry in self.journal.get(flow, ())
                  if write_time - COMMAND_FREE_BEFORE <= entry.now <= done_time]
        if not events:
            return
        place = sum(1 for entry in events if entry.seq <= seq)
        if place:
            fb, tx = events[0].fb, events[0].tx
        gen = self.flow(flow).gen
        replays = [self._replay(op, flow, args, write_time, gen, fb, tx, events, index)
                   for index in range(len(events) + 1)]
        outcomes = [outcome for outcome, _ in replays]
        same = all([(reason, cls) for _, _, reason, cls in outcome] ==
                   [(reason, cls) for _, _, reason, cls in outcomes[place]]
                   for outcome in outcomes)
        if not same:
            window = OrderWindow(flow, op, place, outcomes, [state for _, state in replays])
            self.order_windows.append(window)
            self.last_window[flow] = window

    def teardown_orders(self, flow):
        """The flow as each allowed place of its TEARDOWN left it, while it stays torn down."""
        state = self.flows.get(flow)
        window = self.last_window.get(flow)
        if state is None or state.valid or window is None or window.op != CmdOp.TEARDOWN:
            return []
        return window.states

    def _fork(self, state):
        """A scratch model holding one flow, for replaying its events in another order."""
        fork = copy.copy(self)
        # A test or the scoreboard may have wrapped these calls on the model itself
        for name in ("command", "command_done", "apply_fb", "apply_req"):
            fork.__dict__.pop(name, None)
        fork.flows = {state.flow: state}
        fork.counters = [ClassCounters() for _ in range(8)]
        fork.ingress_drops = dict.fromkeys(self.ingress_drops, 0)
        fork.timer = _NoTimer()
        fork.silent_pass_times = []
        fork.class_silent_times = [[] for _ in range(8)]
        fork.valid_count = list(self.valid_count)
        fork.journal = {}
        fork.journal_hold = set()
        fork.command_marks = {}
        fork.order_windows = []
        fork.last_window = {}
        return fork

    def _replay(self, op, flow, args, command_time, gen, fb, tx, events, place):
        state = copy.copy(self.flow(flow))
        for name, value in zip(FB_FIELDS, fb):
            setattr(state, name, value)
        for name, value in zip(TX_FIELDS, tx):
            setattr(state, name, value)
        state.limit_hist, state.tx_idle_log, state.record = [], [], None
        state.una_hist, state.rewind_hist = History(), History()
        state.grant_hist, state.post_hist, state.tx_idle_since, state.tx_rewind_cnt = \
            set(), set(), set(), set()
        fork = self._fork(state)

        def command():
            fork.command(op, flow, args, command_time)
            if op == CmdOp.SETUP:
                fork.flows[flow].gen = gen

        outcome = []
        for index, entry in enumerate(events):
            if index == place:
                command()
            current = fork.flows[flow]
            # Decisions between the events moved the TX side of this generation
            if current.gen == entry.gen:
                for name, value in zip(TX_FIELDS, entry.tx):
                    setattr(current, name, value)
            apply = fork.apply_req if entry.request else fork.apply_fb
            reason = apply(entry.desc, entry.now)
            outcome.append((entry.desc, entry.request, reason, fork.flows[flow].cls))
        if place == len(events):
            command()
        return outcome, fork.flows[flow]

    def setup_seen(self, flow, gen):
        """The generation in a SETUP's response. False when the model cannot give it."""
        state = self.flow(flow)
        if state.gen_choices is None:
            return gen == state.gen
        (choices, before), state.gen_choices = state.gen_choices, None
        if gen not in choices:
            return False
        state.tx_gens = before | {gen}
        state.gen = gen
        return True

    def command_done(self, op, flow, done_now):
        """First CMD_STATUS read that shows a command complete."""
        if op == CmdOp.MODIFY:
            self.flow(flow).modify_open = False
        if op == CmdOp.TEARDOWN:
            self.flow(flow).teardown_time = done_now
        if op == CmdOp.SETUP:
            state = self.flow(flow)
            if state.setup_time is not None and state.last_dec_hi > done_now >= state.last_dec_lo:
                state.last_dec_hi = done_now
            if state.setup_time is not None and state.last_prog_hi > done_now >= state.last_prog_lo:
                state.last_prog_hi = done_now

    # TIME
    def time_written(self):
        """TIME may only be written while no flow is set up."""
        for state in self.flows.values():
            if state.valid:
                raise AssertionError("TIME written while a flow is set up")
        self.forget_service()
        self.timer.forget_streams()

    # TRANSMIT SIDE
    # Eligible times are kept in 2^-24 cycle units as a bracket [lo, hi]
    # around the design's {elig, elig_frac}. With the interval read back over
    # READ the bracket collapses to the exact value.
    def interval_bounds(self, state):
        if state.interval_raw is not None:
            return state.interval_raw, state.interval_raw
        lo = min(state.intervals) * (1 - RECIP_REL_ERROR)
        hi = max(state.intervals) * (1 + RECIP_REL_ERROR)
        return int(lo), -int(-hi // 1)

    def spacing_bounds(self, state):
        clamp = 1 << (self.build.stamp_w + 22)
        ilo, ihi = self.interval_bounds(state)
        return min(state.last_len * ilo, clamp), min(state.last_len * ihi, clamp)

    def next_elig_bounds(self, state):
        """Earliest and latest next eligible time in whole cycles, or None."""
        if state.elig_lo is None or state.last_len == 0:
            return None, None
        slo, shi = self.spacing_bounds(state)
        return -(-(state.elig_lo + slo) // FRAC), -(-(state.elig_hi + shi) // FRAC)

    def due_bound(self, state):
        """Latest next eligible time in whole cycles with the interval in force, or None.

        A pass made FB_LATENCY cycles or more after the last change of R reads
        the interval of the rate in force, so a rate change reaches the very
        next packet (The pass).
        """
        if state.elig_hi is None or state.last_len == 0:
            return None
        if state.interval_raw is not None:
            interval = state.interval_raw
        else:
            interval = -int(-(interval_exact(state.rate) * (1 + RECIP_REL_ERROR)) // 1)
        spacing = min(state.last_len * interval, 1 << (self.build.stamp_w + 22))
        return -(-(state.elig_hi + spacing) // FRAC)

    def advance_elig(self, state, ts):
        history = self.max_lag_history.get(state.cls)
        lag_values = history.values(ts) if history is not None else \
            {self.classes[state.cls].max_lag}
        lag_low, lag_high = min(lag_values), max(lag_values)
        if state.elig_lo is None or state.last_len == 0:
            state.elig_lo = state.elig_hi = ts * FRAC
            return
        slo, shi = self.spacing_bounds(state)
        next_lo, next_hi = state.elig_lo + slo, state.elig_hi + shi
        # lag = D - N with D = elapsed(t, E) in stamp_w bits, as the pass sees it
        period = 1 << self.build.stamp_w
        lags = []
        for elig, spacing in ((state.elig_lo, slo), (state.elig_hi, shi)):
            whole, frac = elig >> 24, elig & (FRAC - 1)
            lags.append(((ts - whole) % period) - (-(-(frac + spacing) // FRAC)))
        if min(lags) > lag_high:
            state.elig_lo = state.elig_hi = ts * FRAC
            return
        if max(lags) <= lag_low:
            state.elig_lo, state.elig_hi = next_lo, next_hi
        else:
            state.elig_lo = min(next_lo, ts * FRAC)
            state.elig_hi = max(next_hi, ts * FRAC)
        # The pass was eligible (E + N <= ts), so the new {elig, elig_frac} is not
        # after ts. Without this cap the bracket of a flow whose rate keeps
        # changing grows past the pass time and later reads as a restart.
        state.elig_hi = min(state.elig_hi, ts * FRAC)
        state.elig_lo = min(state.elig_lo, state.elig_hi)
        # Keep the stored time within one stored-time period behind the pass time
        behind = ts - (state.elig_hi >> 24)
        if behind >= period:
            shift = (behind // period) * period * FRAC
            state.elig_lo += shift
            state.elig_hi += shift
