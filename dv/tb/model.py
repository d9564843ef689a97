from dataclasses import dataclass, field
from fractions import Fraction

from .desc import (CmdOp, Drop, FbType, Mode, Policy, REQ_POST, seq_add, seq_ge, seq_gt,
                   seq_max)

# SPECIFICATION CONSTANTS
RECIP_REL_ERROR = Fraction(1, 1 << 16)
INTERVAL_ONES = (1 << 40) - 1
RATE_MIN_RAW = 256  # 2^-16 bytes per cycle in Q8.24
GRANT_RANGE = 1 << 30
REWIND_MOD = 16
GEN_MOD = 256

# Most transmit passes in flight at once
TX_PIPE_DEPTH = 8
FRAC = 1 << 24


@dataclass
class ClassConfig:
    mode: int = Mode.PULL
    policy: int = Policy.FIXED
    quantum: int = 4096
    bdp: int = 1048576
    max_lag: int = 65536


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

    def set(self, value, cycle):
        self.base_value = value
        self.base_cycle = cycle
        self.epoch += 1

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
    rate: int = 0
    window: int = 0
    snd_una: int = 0
    grant_end: int = 0
    post_end: int = 0
    unsched_end: int = 0
    rewind_off: int = 0
    rewind_cnt: int = 0
    # TX side, as the decisions show it
    snd_nxt: int = 0
    snd_max: int = 0
    demand_sent: int = 0
    last_len: int = 0
    last_ts: int = None
    elig_lo: int = None  # 2^-24 cycle units
    elig_hi: int = None
    interval_raw: int = None
    # bookkeeping
    post_hist: set = field(default_factory=set)
    intervals: list = field(default_factory=list)  # Fractions, cycles per byte
    modes: set = field(default_factory=set)
    settle_time: int = None
    rewind_pending: bool = False
    last_nack_time: int = 0
    una_at_nack: int = 0
    unsched_known: bool = True
    unsched_before: int = None  # unsched_end before a MODIFY still settling
    setup_time: int = None
    teardown_time: int = None
    old_gen: int = None
    sendable_since: int = None
    decisions: int = 0
    bytes: int = 0
    record: list = None  # (ts, len) of every data decision when recording


@dataclass
class ClassCounters:
    decisions: int = 0
    bytes: int = 0
    drops: int = 0
    duplicates: int = 0


class Model:
    def __init__(self, build=None):
        self.build = build or BuildConfig()
        self.time = TimeBase()
        self.reset_state()

    def reset_state(self):
        self.mtu = 4096
        self.classes = [ClassConfig() for _ in range(8)]
        self.flows = {}
        self.counters = [ClassCounters() for _ in range(8)]
        self.ingress_drops = {reason: 0 for reason in Drop}
        self.irq_status = 0
        self.irq_enable = 0
        self.unsupported_fb = {FbType.RTS, FbType.RX_PROG, FbType.PROBE_ACK}
        self.time = TimeBase()
        self.events = 0
        self.discarded = 0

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

    def credit_ok(self, state, end, mode):
        if mode in (Mode.PULL, Mode.HYBRID) and seq_gt(end, state.grant_end):
            return False
        if mode in (Mode.SENDER, Mode.HYBRID) and seq_gt(end, seq_add(state.snd_una, state.window)):
            return False
        return True

    def backlog(self, state):
        if seq_gt(state.post_end, state.snd_nxt):
            return (state.post_end - state.snd_nxt) & 0xFFFFFFFF
        return 0

    def sendable(self, state):
        """True when the flow has backlog and credit for its next packet."""
        if not state.valid:
            return False
        backlog = self.backlog(state)
        if backlog == 0:
            return False
        length = min(self.mtu, backlog)
        return self.credit_ok(state, seq_add(state.snd_nxt, length), self.flow_mode(state))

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
        if not state.valid:
            return self._pipeline_drop(state, Drop.INVALID)
        if desc.gen != state.gen:
            return self._pipeline_drop(state, Drop.GEN)
        kind = desc.kind
        offset = desc.offset
        if kind == FbType.GRANT:
            if seq_gt(offset, seq_add(state.snd_una, GRANT_RANGE)):
                return self._pipeline_drop(state, Drop.RANGE)
            if not seq_gt(offset, state.grant_end):
                return self._pipeline_drop(state, Drop.DUPLICATE)
            state.grant_end = offset
        elif kind == FbType.ACK:
            if seq_gt(offset, state.snd_max):
                return self._pipeline_drop(state, Drop.RANGE)
            if not seq_gt(offset, state.snd_una):
                return self._pipeline_drop(state, Drop.DUPLICATE)
            self._raise_una(state, offset)
        elif kind == FbType.NACK:
            if seq_gt(offset, state.snd_max) or seq_gt(state.snd_una, offset):
                return self._pipeline_drop(state, Drop.RANGE)
            if not state.rewind_pending:
                state.una_at_nack = state.snd_una
            state.last_nack_time = now
            self._raise_una(state, offset)
            state.rewind_off = offset
            state.rewind_cnt = (state.rewind_cnt + 1) % REWIND_MOD
            state.rewind_pending = True
        elif kind == FbType.CNP:
            return self._pipeline_drop(state, Drop.UNSUPPORTED)
        self._touch(state, now)
        return Drop.NONE

    def _raise_una(self, state, offset):
        state.snd_una = seq_max(state.snd_una, offset)
        state.grant_end = seq_max(state.grant_end, offset)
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
            state.unsched_end = window_end
        self._touch(state, now)
        return Drop.NONE

    def _touch(self, state, now):
        if state.sendable_since is None and self.sendable(state):
            state.sendable_since = now

    # FLOW COMMANDS
    def command(self, op, flow, args, now):
        """Apply a flow command at its issue. Returns (error, gen)."""
        mode, cls, policy, path, dest, rate = args
        if op not in (CmdOp.SETUP, CmdOp.TEARDOWN, CmdOp.MODIFY, CmdOp.READ):
            # op 7, and the receive commands that this build lacks
            self.irq_status |= 2
            return True, None
        if flow >= self.build.num_flows:
            self.irq_status |= 2
            return True, None
        if op == CmdOp.SETUP and dest >= self.build.num_dests:
            self.irq_status |= 2
            return True, None
        if op in (CmdOp.SETUP, CmdOp.MODIFY) and not rate_legal(rate):
            self.irq_status |= 2
            return True, None
        state = self.flow(flow)
        if op == CmdOp.SETUP:
            if state.valid:
                self.irq_status |= 2
                return True, state.gen
            gen = (state.gen + 1) % GEN_MOD
            record = state.record
            old_gen = state.gen
            teardown_time = state.teardown_time
            fresh = FlowState(flow)
            fresh.valid = True
            fresh.gen = gen
            fresh.old_gen = old_gen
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
            fresh.record = [] if record is not None else None
            self.flows[flow] = fresh
            return False, gen
        if op == CmdOp.TEARDOWN:
            if not state.valid:
                self.irq_status |= 2
                return True, state.gen
            state.valid = False
            state.teardown_time = None
            state.sendable_since = None
            return False, state.gen
        if op == CmdOp.MODIFY:
            if not state.valid:
                self.irq_status |= 2
                return True, state.gen
            old_mode = self.flow_mode(state)
            state.mode = mode
            state.policy = policy
            state.path = path
            state.rate = rate
            state.interval_raw = None
            state.intervals = sorted(set(state.intervals + [interval_exact(rate)]))
            new_mode = self.flow_mode(state)
            state.modes = set(state.modes) | {new_mode}
            state.settle_time = now
            state.unsched_before = state.unsched_end
            if old_mode == Mode.SENDER and new_mode in (Mode.PULL, Mode.HYBRID):
                window_end = seq_add(state.snd_una, self.classes[state.cls].bdp)
                state.grant_end = seq_max(state.grant_end, window_end)
                state.unsched_end = window_end
            self._touch(state, now)
            return False, state.gen
        return False, state.gen

    def command_done(self, op, flow, done_now):
        """First CMD_STATUS read that shows a command complete."""
        if op == CmdOp.TEARDOWN:
            self.flow(flow).teardown_time = done_now

    # TIME
    def time_written(self):
        """TIME may only be written while no flow is set up."""
        for state in self.flows.values():
            if state.valid:
                raise AssertionError("TIME written while a flow is set up")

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

    def advance_elig(self, state, ts):
        max_lag = self.classes[state.cls].max_lag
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
        if min(lags) > max_lag:
            state.elig_lo = state.elig_hi = ts * FRAC
            return
        if max(lags) <= max_lag:
            state.elig_lo, state.elig_hi = next_lo, next_hi
        else:
            state.elig_lo = min(next_lo, ts * FRAC)
            state.elig_hi = max(next_hi, ts * FRAC)
        # Keep the stored time within one stored-time period behind the pass time
        behind = ts - (state.elig_hi >> 24)
        if behind >= period:
            shift = (behind // period) * period * FRAC
            state.elig_lo += shift
            state.elig_hi += shift
