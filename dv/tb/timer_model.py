import bisect
import copy
import heapq
import os

from .desc import DecKind, Mode, seq_ge, seq_gt

# TIMER RULES
# A check acts no earlier than its condition and at most this many cycles after it
CHECK_LATE = 8192
# A pass reads a check's FB write this long after the check is taken
CHECK_WRITE = 16
# A check's wake reaches the pacer this long after the check is taken
CHECK_WAKE = CHECK_WRITE + 1
# Each check issued ahead of a flow's own while the streams are busy may hold
# it this much longer (checks are taken one per 256 cycles under stream load)
CHECK_SPACING = 256
# A woken flow shows the effect of a check within this many cycles, once eligible
EVIDENCE_GRACE = 4096
REWIND_MOD = 16
RTS_CNT_MOD = 16
WATCH_PERIOD = 256
# Decisions still in the output queue can change what the model expects of a
# flow, so the watchdog settles checks this far behind the present
WATCH_LAG = 512

COUNTER_RTO = 0x1180
COUNTER_RTS_RESENT = 0x1188
COUNTER_CLASS_RTO = 0x1430  # + 0x80 per class
COUNTER_PATH_TIMEOUTS = 0x1210  # + 0x20 per path index
CLASS_STRIDE = 0x80
PATH_STRIDE = 0x20

# Checks of a flow that does not wait but has unsent bytes come again every E;
# this many of them are counted ahead of a check
QUIET_REPEATS = 64

# A pass that a wake starts arms the timer this long after the wake, at most
WAKE_SLACK = 1024

# The specification's build table decides whether checks are raised and
# counted. The timer is connected, and RCC_TIMER=0 runs the model without it.
TIMER_CONNECTED = os.environ.get("RCC_TIMER", "1") != "0"
COUNTERS_WIRED = True

DATA = "data"
RTS = "rts"


class Window:
    """Cycles in which the next check of a flow may act."""

    def __init__(self, kind, low, high, flow=None):
        self.kind = kind
        self.flow = flow
        self.low = low
        self.high = high
        self.closes = None  # high with the room for checks ahead, once counted

    def __repr__(self):
        return f"{self.kind} check in [{self.low}, {self.high}]"


class Check:
    """A check the model has applied, with the cycles in which it may have acted."""

    def __init__(self, kind, low, high, how):
        self.kind = kind
        self.low = low
        self.high = high
        self.how = how
        self.seen = False
        self.latest = high  # latest end of the checks applied up to this one
        self.reach = low  # earliest cycle of its window, before any narrowing

    def __repr__(self):
        return f"{self.kind} check in [{self.low}, {self.high}] ({self.how})"


class FlowTimer:
    def __init__(self):
        self.window = None
        self.checks = []
        self.rewinds = 0
        self.resends = 0
        self.rts_cnt = 0
        self.tx_rts_cnt = {0}  # values TX.rts_cnt may hold after the last decision
        # checks that may or may not have acted before an event ended their condition
        self.maybe_rewinds = 0
        self.maybe_resends = 0
        self.maybe_offsets = set()
        self.snapshot = None
        self.unsure = False  # a check may have cut R and W before an event
        self.arm_high = None  # latest deadline an arm may have asked for since the last check
        self.rewind_due = None  # a data decision after this pass time shows the rewind
        self.resend_due = None  # an RTS or data decision follows after this time
        self.prog_check = None  # the check that set last_prog, while no progress followed
        self.check_rewind_time = None  # last_nack_time as a check, not a NACK, left it


class TimerModel:
    """RTO checks of the timer unit, learned from their effects at the ports."""

    def __init__(self, model):
        self.model = model
        self.enabled = TIMER_CONNECTED
        self.report = None
        self.service_wait = None  # longest wait of a woken flow, from the scoreboard
        self.fail_threshold = 3
        # A replay that places each check itself in the order of events
        self.placed = False
        # The testbench reports every cycle with a beat waiting on a stream port
        self.streams_watched = False
        self.reset()

    def __deepcopy__(self, memo):
        """A copy for what-if replays, which reports nothing."""
        clone = TimerModel.__new__(TimerModel)
        memo[id(self)] = clone
        for key, value in self.__dict__.items():
            if key in ("report", "service_wait"):
                setattr(clone, key, None)
            elif key.startswith("stream_"):
                # A replay adds no cycles, so it reads the same record
                setattr(clone, key, value)
            else:
                setattr(clone, key, copy.deepcopy(value, memo))
        return clone

    def reset(self):
        self.forget_streams()
        self.rto_low = self.rto_high = 0
        self.resent_low = self.resent_high = 0
        # RTO events by class and by the path index of the last data decision
        self.class_low = [0] * 8
        self.class_high = [0] * 8
        self.path_low = [0] * 16
        self.path_high = [0] * 16
        self.path_failures = {}  # (dest, path) -> most failures the RTO checks may have added
        self.armed = set()
        self.quiet = {}  # flow -> earliest cycle of a check that finds it not waiting
        self.closing = []  # (window end, flow, window) heap; stale entries are skipped
        self.watch = set()
        self.history = []  # (flow, gen, check) of every applied check
        self.latest_end = 0  # latest end of an applied check, so far in the history
        self.failures = []

    def error(self, text):
        self.failures.append(text)
        if self.report is not None:
            self.report(text)

    # FLOW STATE
    @staticmethod
    def flow_timer(state):
        if state.timer is None:
            state.timer = FlowTimer()
        return state.timer

    def effective_rto(self, state, rto):
        config = self.model.classes[state.cls]
        return min(max(rto, config.rto_min), config.rto_max)

    def backoff(self, state, rto):
        config = self.model.classes[state.cls]
        return min(2 * self.effective_rto(state, rto), config.rto_max)

    def uncredited(self, state):
        """Backlog waiting for credit, tested from snd_una as a check tests it."""
        model = self.model
        mode = model.flow_mode(state)
        if mode not in (Mode.PULL, Mode.HYBRID):
            return False
        backlog = (state.post_end - state.snd_una) & 0xFFFFFFFF
        if not seq_gt(state.post_end, state.snd_una):
            return False
        length = min(model.mtu, backlog)
        # A pass cuts the packet at grant_end
        if seq_gt((state.snd_una + length) & 0xFFFFFFFF, state.grant_end) and \
                seq_gt(state.grant_end, state.snd_una):
            length = (state.grant_end - state.snd_una) & 0xFFFFFFFF
        # A hybrid packet is held to max(window, MTU), which it never exceeds
        return seq_gt((state.snd_una + length) & 0xFFFFFFFF, state.grant_end)

    def sleeps_uncredited(self, state):
        """A pass would find backlog beyond snd_nxt without credit."""
        model = self.model
        mode = model.flow_mode(state)
        backlog = model.backlog(state)
        if mode not in (Mode.PULL, Mode.HYBRID) or not backlog:
            return False
        end = (state.snd_nxt + min(model.mtu, backlog)) & 0xFFFFFFFF
        return not model.credit_ok(state, end, mode)

    @staticmethod
    def in_flight(state):
        return state.tx_written and seq_gt(state.snd_max, state.snd_una)

    def waiting(self, state):
        """What a check would do now: rewind, resend the RTS, or nothing."""
        if not state.valid:
            return None
        # A TX word of an older generation reads as initialised, with nothing in flight
        if self.in_flight(state):
            return DATA
        if self.uncredited(state):
            return RTS
        return None

    def reached(self, last_prog, idle_since, rto):
        """First cycle at which both stored times read as at least rto old.

        A last_prog more than a stored-time period old can read as recent,
        which holds the check until it reads old enough again.
        """
        period = 1 << self.model.build.stamp_w
        time = last_prog + rto if idle_since is None else max(last_prog, idle_since) + rto
        age = (time - last_prog) % period
        if age < rto:
            time += rto - age
        return time

    def condition(self, state):
        """Earliest and latest cycle at which the time of a check is reached."""
        idles = [None]
        if state.tx_written and state.tx_idle_since:
            idles = [min(state.tx_idle_since), max(state.tx_idle_since)]
        rtos = (self.effective_rto(state, state.rto_lo), self.effective_rto(state, state.rto_hi))
        times = [self.reached(last_prog, idle, rto)
                 for last_prog in (state.last_prog_lo, state.last_prog_hi)
                 for idle in idles for rto in rtos]
        return min(times), max(times)

    def note_arm(self, state, time):
        """An arm asks for the deadline time + the effective RTO."""
        timer = self.flow_timer(state)
        deadline = time + self.effective_rto(state, state.rto_hi)
        timer.arm_high = deadline if timer.arm_high is None else max(timer.arm_high, deadline)

    def rearm(self, state):
        timer = self.flow_timer(state)
        kind = self.waiting(state)
        if kind is None:
            # A timer armed before stays armed and brings a check that does not act.
            # While post_end differs from snd_una that check re-arms t + E, so such
            # checks come again every E or more.
            if timer.window is not None or timer.arm_high is not None or \
                    state.flow in self.quiet:
                rto = self.effective_rto(state, state.rto_lo)
                period = rto if state.valid and state.post_end != state.snd_una else None
                self.quiet[state.flow] = (state.last_prog_lo + rto, period)
            timer.window = None
            self.armed.discard(state.flow)
            return
        self.quiet.pop(state.flow, None)
        low, high = self.condition(state)
        # A check comes at the latest deadline asked since the last one
        if timer.arm_high is not None:
            high = max(high, timer.arm_high)
        timer.window = Window(kind, low, high + CHECK_LATE, state.flow)
        self.armed.add(state.flow)
        heapq.heappush(self.closing, (timer.window.high, state.flow, id(timer.window)))

    def ahead_times(self, window):
        """Earliest cycles at which checks of other flows may be taken ahead of this one.

        Every check counts: the next window of each armed flow, each applied
        check still open once this window opens, and the check that a timer
        left armed by a refresh brings even when it finds nothing to do. Which
        of them ingress takes while a beat waits is not seen, so closes() bounds
        their count by the stream load instead.
        """
        times = []
        for flow in self.armed:
            timer = self.model.flows[flow].timer
            other = timer.window if timer is not None else None
            if other is not None and other is not window and flow != window.flow:
                times.append(other.low)
        # A check whose reach came long ago can be applied late, so the walk
        # stops on the running latest end rather than on the reach
        for flow, _, check in reversed(self.history):
            if check.latest < window.low:
                break
            if check.high >= window.low and flow != window.flow:
                times.append(check.low)
        start = window.low - CHECK_LATE
        for flow, (low, period) in self.quiet.items():
            if flow == window.flow:
                continue
            if period is None:
                if low >= start:
                    times.append(low)
                continue
            if low < start:
                low += (start - low + period - 1) // period * period
            times.extend(low + index * period for index in range(QUIET_REPEATS))
        return sorted(times)

    # STREAM LOAD
    def forget_streams(self):
        self.stream_starts = []  # first cycle of each run of cycles with a beat waiting
        self.stream_ends = []
        self.stream_before = []  # waiting cycles in the runs before each one

    def stream_busy(self, now):
        """A beat waits on s_axis_fb or s_axis_req in this cycle."""
        if self.stream_ends and self.stream_ends[-1] == now - 1:
            self.stream_ends[-1] = now
            return
        before = 0
        if self.stream_starts:
            before = self.stream_before[-1] + self.stream_ends[-1] - self.stream_starts[-1] + 1
        self.stream_starts.append(now)
        self.stream_ends.append(now)
        self.stream_before.append(before)

    def stream_checks(self, start, end):
        """Most checks that ingress can take while a beat waits, from start to end.

        Within a run of waiting cycles checks are taken at least 256 cycles
        apart, but a check offered before the run can be taken in its first
        cycle, so each run counts one more. None when the ports are not watched.
        """
        if not self.streams_watched:
            return None
        # The monitor samples the ports at the clock edge, one cycle either way
        start, end = start - 1, end + 1
        first = bisect.bisect_left(self.stream_ends, start)
        last = bisect.bisect_right(self.stream_starts, end)
        if first >= last:
            return 0
        busy = self.stream_before[last - 1] + self.stream_ends[last - 1] - \
            self.stream_starts[last - 1] + 1 - self.stream_before[first]
        busy -= max(0, start - self.stream_starts[first])
        busy -= max(0, self.stream_ends[last - 1] - end)
        return last - first + busy // CHECK_SPACING

    def closes(self, window, now):
        """Latest cycle at which the check may act, with 256 cycles per check ahead.

        The checks ahead are counted up to the end they give, until that end
        stops growing. Only checks that ingress can have taken while a beat
        waited count, which the watched stream load bounds. A kept end is
        counted again before it is used, because a later arm can open a window
        before it and later load can hold it longer.
        """
        if window.closes is not None and window.closes >= now:
            return window.closes
        times = self.ahead_times(window)
        start = window.high - CHECK_LATE
        end = window.high
        while True:
            count = bisect.bisect_right(times, end)
            limit = self.stream_checks(start, end)
            if limit is not None:
                count = min(count, limit)
            grown = window.high + CHECK_SPACING * count
            if grown == end:
                break
            end = grown
        window.closes = end
        return end

    def acted_by(self, window, now):
        """Latest cycle of a check that a pass or a READ at now shows.

        Checks ahead can hold the check past the window's own end, so the
        cycle is bounded by now and by the end with their room, not by high.
        """
        return max(window.low, min(now, self.closes(window, now)))

    def settle(self, state, now):
        """Apply every check that must have acted before now."""
        timer = self.flow_timer(state)
        for _ in range(64):
            window = timer.window
            if window is None or window.high >= now:
                return
            end = self.closes(window, now)
            if end >= now:
                return
            self.apply(state, window.kind, window.low, end, "due")
            self.rearm(state)

    def count_rewind(self, state, low, high):
        """Move the bounds of the RTO counters by one flow's rewinds."""
        self.rto_low += low
        self.rto_high += high
        self.class_low[state.cls] += low
        self.class_high[state.cls] += high
        self.path_low[state.path] += low
        self.path_high[state.path] += high
        if high > 0:
            key = (state.dest, state.path)
            self.path_failures[key] = self.path_failures.get(key, 0) + high

    def probe_allowed(self, dec, ts):
        """A probe of a path that the RTO checks may have taken down.

        A check's failure takes the path down at once, so its probe can leave
        before the rewound decision that shows the check.
        """
        if not self.enabled:
            return False
        key = (dec.dest, dec.path)
        failures = self.path_failures.get(key, 0)
        for flow in self.armed:
            state = self.model.flows[flow]
            window = state.timer.window if state.timer is not None else None
            if window is not None and window.kind == DATA and window.low <= ts and \
                    (state.dest, state.path) == key:
                failures += 1
        return failures >= self.fail_threshold

    # CHECK EFFECTS
    def apply(self, state, kind, low, high, how):
        model = self.model
        timer = self.flow_timer(state)
        config = model.classes[state.cls]
        check = Check(kind, low, high, how)
        if kind == DATA:
            timer.rewinds += 1
            self.count_rewind(state, 1, 1)
            state.rewind_off = state.snd_una
            state.rewind_cnt = (state.rewind_cnt + 1) % REWIND_MOD
            state.rewind_hist.add(high, state.rewind_cnt)
            if not state.rewind_pending:
                state.una_at_nack = state.snd_una
            state.rewind_pending = True
            state.last_nack_time = max(state.last_nack_time, high)
            timer.check_rewind_time = state.last_nack_time
            if model.flow_mode(state) in (Mode.SENDER, Mode.HYBRID):
                model._note_limit(state, low)
                state.window = model.mtu
                state.last_dec_lo, state.last_dec_hi = low, high
                state.last_dec = high
                model._new_rate(state, min(state.rate, config.rate_min), low)
            timer.rewind_due = high + CHECK_WRITE
        else:
            timer.resends += 1
            timer.rts_cnt = (timer.rts_cnt + 1) % RTS_CNT_MOD
            self.resent_low += 1
            self.resent_high += 1
            timer.resend_due = high + CHECK_WRITE
        state.rto = self.backoff(state, state.rto)
        state.rto_lo = self.backoff(state, state.rto_lo)
        state.rto_hi = self.backoff(state, state.rto_hi)
        state.last_prog_lo, state.last_prog_hi = low, high
        timer.arm_high = None
        timer.prog_check = check
        timer.checks = (timer.checks + [check])[-8:]
        self.latest_end = max(self.latest_end, high)
        check.latest = self.latest_end
        self.history.append((state.flow, state.gen, check))
        self.watch.add(state.flow)
        return check

    def _narrow(self, state, check, ts):
        """A pass at ts showed the check, so it acted no later than ts.

        A check wakes its flow. When the flow was eligible all along, the pass
        also came within the service bound of the wake, which bounds the
        check from below.
        """
        timer = self.flow_timer(state)
        check.seen = True
        low, high = check.low, min(check.high, ts)
        if self.service_wait is not None:
            _, eligible = self.model.next_elig_bounds(state)
            if eligible is None or eligible <= low:
                wait = self.service_wait(state, low, ts)
                if wait is not None:
                    low = max(low, ts - CHECK_WAKE - wait)
        low = min(low, high)
        if (low, high) == (check.low, check.high):
            return
        old_low, old_high = check.low, check.high
        check.low, check.high = low, high
        if timer.prog_check is check:
            state.last_prog_lo, state.last_prog_hi = low, high
        if check.kind == DATA:
            if (state.last_dec_lo, state.last_dec_hi) == (old_low, old_high):
                state.last_dec_lo, state.last_dec_hi = low, high
                state.last_dec = high
            entries = state.rewind_hist.entries
            for index, (time, value) in enumerate(entries):
                if time == old_high:
                    entries[index] = (high, value)

    def _late(self, state, check, ts):
        """A check the model took as due must show within the service bound of its wake."""
        if check.how != "due" or ts <= check.high or self.service_wait is None:
            return
        _, eligible = self.model.next_elig_bounds(state)
        start = max(check.high + CHECK_WAKE, eligible or 0)
        wait = self.service_wait(state, start, ts)
        if wait is not None and ts > start + wait:
            self.error(f"flow {state.flow}: RTO check shown by a decision at {ts}, but its "
                       f"window ended at {check.high} (eligible from {start}, service bound "
                       f"{wait}), so the check acted late")

    # EVENTS
    def before(self, state, now):
        if not self.enabled:
            return
        self.settle(state, now)
        self.flow_timer(state).snapshot = self._snapshot(state)

    def _snapshot(self, state):
        return (self.waiting(state), state.last_prog_lo, state.last_prog_hi, state.valid,
                state.gen, self.model.flow_mode(state), state.snd_una, state.rtt_samples,
                state.rto_lo, state.rto_hi)

    def after(self, state, now):
        """An event applied: a check whose window was open may have acted before it."""
        if not self.enabled:
            return
        timer = self.flow_timer(state)
        before = timer.snapshot
        timer.snapshot = None
        window = timer.window
        if not self.placed and before is not None and window is not None and window.low <= now:
            after = self._snapshot(state)
            if after[:6] != before[:6]:
                self._maybe(state, window, before, after, now)
        # A wake of an uncredited flow with nothing in flight leads to a pass
        # that sleeps and arms
        if state.valid and not self.in_flight(state) and \
                (self.uncredited(state) or self.sleeps_uncredited(state)):
            self.note_arm(state, now + WAKE_SLACK)
        self.rearm(state)

    def _maybe(self, state, window, before, after, now):
        model = self.model
        timer = self.flow_timer(state)
        kind, _, _, _, _, mode, una_before, samples, rto_lo, rto_hi = before
        # Checks that no pass has shown can have acted one after another
        count = max(1, self.chain(state, window, kind, now, rto_lo))
        if kind == DATA:
            timer.maybe_rewinds += count
            timer.maybe_offsets.add(una_before)
            self.count_rewind(state, 0, count)
            if not state.rewind_pending:
                state.una_at_nack = una_before
            state.rewind_pending = True
            state.last_nack_time = max(state.last_nack_time, now)
            timer.check_rewind_time = state.last_nack_time
            if mode in (Mode.SENDER, Mode.HYBRID):
                state.arith_known = False
                timer.unsure = True
        else:
            timer.maybe_resends += count
            self.resent_high += count
        if state.rtt_samples == samples:
            for _ in range(count):
                rto_hi = self.backoff(state, rto_hi)
            state.rto_hi = max(state.rto_hi, rto_hi)
        if state.last_prog_hi < now and after[1] == before[1]:
            state.last_prog_hi = now
        self.watch.add(state.flow)

    # DECISIONS
    def on_data(self, state, dec, ts):
        """Before the sequence check of a data decision."""
        if not self.enabled:
            return
        timer = self.flow_timer(state)
        self.settle(state, ts)
        expected = state.snd_nxt
        behind = seq_gt(expected, dec.seq) and seq_ge(state.snd_una, dec.seq)
        unseen = [check for check in timer.checks if check.kind == DATA and not check.seen]
        if behind:
            if unseen:
                for check in unseen:
                    self._late(state, check, ts)
                    self._narrow(state, check, ts)
            else:
                window = timer.window
                nack = state.rewind_pending and seq_ge(dec.seq, state.una_at_nack) and \
                    state.last_nack_time != timer.check_rewind_time
                if window is not None and window.kind == DATA and window.low <= ts and not nack:
                    check = self.apply(state, DATA, window.low, self.acted_by(window, ts), "seen")
                    self._narrow(state, check, ts)
                    self.rearm(state)
                elif window is not None and window.kind == DATA and window.low <= ts:
                    # a NACK explains it too, so the check may or may not have acted
                    timer.maybe_rewinds += 1
                    timer.maybe_offsets.add(dec.seq)
                    self.count_rewind(state, 0, 1)
            timer.rewind_due = None
        elif timer.rewind_due is not None and ts > timer.rewind_due:
            unas = state.una_hist.candidates(ts) | {state.snd_una}
            if all(seq_gt(dec.seq, una) for una in unas):
                self.error(f"flow {state.flow}: data decision at {ts} with seq {dec.seq:#x} "
                           f"after an RTO check ({unseen[-1] if unseen else 'applied'}) "
                           f"should resend from snd_una {state.snd_una:#x}")
            timer.rewind_due = None
        # A data pass after an RTS resend shows it too: the cut packet or the
        # newly credited backlog leaves instead of the RTS
        for check in timer.checks:
            if check.kind == RTS and not check.seen and check.low <= ts:
                self._late(state, check, ts)
                self._narrow(state, check, ts)
        timer.resend_due = None

    def on_rts(self, state, dec, ts):
        """An RTS decision. True when a repeated demand is a resend after a check."""
        if not self.enabled:
            return False
        timer = self.flow_timer(state)
        self.settle(state, ts)
        timer.resend_due = None
        unseen = [check for check in timer.checks if check.kind == RTS and not check.seen]
        repeat = not seq_gt(dec.demand, state.demand_sent)
        if unseen:
            for check in unseen:
                self._late(state, check, ts)
                self._narrow(state, check, ts)
            return repeat
        if not repeat:
            # The RTS announces new demand whether or not a check resent it
            self._maybe_resends(state, ts)
            return False
        window = timer.window
        if window is not None and window.kind == RTS and window.low <= ts:
            check = self.apply(state, RTS, window.low, self.acted_by(window, ts), "seen")
            self._narrow(state, check, ts)
            timer.resend_due = None
            return True
        if timer.maybe_resends:
            return True
        return False

    def _maybe_resends(self, state, ts):
        """RTS checks of an open window may have acted before a pass that cannot show them."""
        timer = self.flow_timer(state)
        window = timer.window
        if window is None or window.kind != RTS or window.low > ts:
            return
        count = self.chain(state, window, RTS, ts)
        timer.maybe_resends += count
        self.resent_high += count
        rto = state.rto_hi
        for _ in range(count):
            rto = self.backoff(state, rto)
        state.rto_hi = max(state.rto_hi, rto)
        state.last_prog_hi = max(state.last_prog_hi, ts)
        self.watch.add(state.flow)

    def after_decision(self, state, dec, ts, left_idle):
        """Arms of a pass: a data decision that left idle, and with nothing in flight
        an RTS or an uncredited sleep."""
        if not self.enabled:
            return
        timer = self.flow_timer(state)
        # A data decision ends the wait for credit. RTS checks whose window was
        # open may have acted before it, and only their count shows them.
        if self.waiting(state) != RTS:
            self._maybe_resends(state, ts)
        # The pass copied FB.rts_cnt as it read it, which may miss a check just before
        timer.tx_rts_cnt = {(timer.rts_cnt + extra) % RTS_CNT_MOD
                            for extra in range(timer.maybe_resends + 1)}
        recent = [check for check in timer.checks
                  if check.kind == RTS and check.high > ts - CHECK_WRITE]
        if recent:
            timer.tx_rts_cnt.add((timer.rts_cnt - len(recent)) % RTS_CNT_MOD)
        if left_idle or (not self.in_flight(state) and
                         (dec.kind == DecKind.RTS or self.sleeps_uncredited(state))):
            self.note_arm(state, ts)
        self.rearm(state)

    # EVIDENCE
    def watchdog(self, now):
        """A check that acted must show itself once the flow can send."""
        model = self.model
        horizon = now - WATCH_LAG
        while self.closing and self.closing[0][0] < horizon:
            _, flow, window = heapq.heappop(self.closing)
            state = model.flows.get(flow)
            if state is not None and state.timer is not None and \
                    id(state.timer.window) == window:
                self.settle(state, horizon)
                # A window held open by checks ahead of it comes back at its new end
                if state.timer.window is not None and id(state.timer.window) == window:
                    heapq.heappush(self.closing,
                                   (self.closes(state.timer.window, horizon) + 1, flow, window))
        for flow in list(self.watch):
            state = model.flows.get(flow)
            if state is None or not state.valid:
                self.watch.discard(flow)
                continue
            timer = self.flow_timer(state)
            late = None
            if timer.rewind_due is not None:
                _, elig = model.next_elig_bounds(state)
                start = max(timer.rewind_due, elig or 0)
                wait = self.service_wait(state, start, now) if self.service_wait else None
                due = start + max(EVIDENCE_GRACE, wait or 0)
                if now > due:
                    late = f"no resend from snd_una {state.snd_una:#x}"
                    timer.rewind_due = None
            if timer.resend_due is not None:
                # The pass that the resend wakes waits for the flow's eligible time
                _, elig = model.next_elig_bounds(state)
                start = max(timer.resend_due, elig or 0)
                wait = self.service_wait(state, start, now) if self.service_wait else None
                if now > start + max(EVIDENCE_GRACE, wait or 0):
                    late = "no RTS resent"
                    timer.resend_due = None
            if late:
                check = timer.checks[-1] if timer.checks else None
                self.error(f"flow {flow}: {late} by {now} after its RTO check ({check})")
            if timer.rewind_due is None and timer.resend_due is None:
                self.watch.discard(flow)

    def settle_all(self, now):
        for flow in list(self.armed):
            state = self.model.flows.get(flow)
            if state is not None:
                self.settle(state, now)

    def open_windows(self, now, kind):
        count = 0
        for flow in self.armed:
            timer = self.model.flows[flow].timer
            window = timer.window if timer is not None else None
            if window is not None and window.kind == kind and window.low <= now:
                count += 1
        return count

    def counter_bounds(self, now):
        """RTO and RTS-resent counts that a read at now may return."""
        self.settle_all(now)
        return ((self.rto_low, self.rto_high + self.open_windows(now, DATA)),
                (self.resent_low, self.resent_high + self.open_windows(now, RTS)))

    def open_by(self, now, key):
        """Open data windows by class or path index."""
        counts = {}
        for flow in self.armed:
            state = self.model.flows[flow]
            window = state.timer.window if state.timer is not None else None
            if window is not None and window.kind == DATA and window.low <= now:
                index = key(state)
                counts[index] = counts.get(index, 0) + 1
        return counts

    # READ
    def chain(self, state, window, kind, now, rto=None):
        """Checks of one kind that may have acted by now, one after another.

        Each check that acts doubles the RTO and sets last_prog, so the next
        can act no earlier than that RTO after the earliest cycle of the one
        before. Without a pass to show them, several can act between READs.
        """
        if window is None or window.kind != kind:
            return 0
        count = 0
        low = window.low
        rto = state.rto_lo if rto is None else rto
        while low <= now and count < REWIND_MOD:
            count += 1
            rto = self.backoff(state, rto)
            low += self.effective_rto(state, rto)
        return count

    def apply_chain(self, state, kind, count, now):
        """Apply checks that a READ shows and no pass did, each in its own window."""
        timer = self.flow_timer(state)
        for _ in range(count):
            window = timer.window
            if window is None or window.kind != kind or window.low > now:
                self.error(f"READ flow {state.flow}: a {kind} check the READ shows has no "
                           f"window by {now} ({window})")
                return
            self.apply(state, kind, window.low, self.acted_by(window, now), "read")
            self.rearm(state)

    def reconcile(self, state, fb, now, tx=None):
        """Take the checks that a READ shows, after checking they were possible."""
        if not self.enabled or state.setup_time is None:
            return
        timer = self.flow_timer(state)
        tx_rts_cnt = getattr(tx, "rts_cnt", None)
        if tx_rts_cnt is not None and state.tx_written and tx.gen == fb.gen and \
                tx_rts_cnt not in timer.tx_rts_cnt:
            self.error(f"READ flow {state.flow}: tx.rts_cnt {tx_rts_cnt}, expected one of "
                       f"{sorted(timer.tx_rts_cnt)}")
        self.settle(state, now)
        window = timer.window
        extra = (fb.rewind_cnt - state.rewind_cnt) % REWIND_MOD
        allowed = timer.maybe_rewinds + self.chain(state, window, DATA, now)
        if extra > allowed:
            self.error(f"READ flow {state.flow}: rewind_cnt {fb.rewind_cnt} where the model "
                       f"has {state.rewind_cnt} after {timer.rewinds} RTO rewinds, with "
                       f"{allowed} more possible (next {window})")
        elif extra:
            taken = min(extra, timer.maybe_rewinds)
            self.count_rewind(state, taken, taken - timer.maybe_rewinds)
            if extra > taken:
                self.apply_chain(state, DATA, extra - taken, now)
            else:
                offsets = timer.maybe_offsets | {state.rewind_off}
                if fb.rewind_off not in offsets:
                    self.error(f"READ flow {state.flow}: rewind_off {fb.rewind_off:#x} after an "
                               f"RTO check, expected one of "
                               f"{', '.join(f'{o:#x}' for o in sorted(offsets))}")
                state.rewind_off = fb.rewind_off
                state.rewind_cnt = fb.rewind_cnt
        else:
            self.count_rewind(state, 0, -timer.maybe_rewinds)
        timer.maybe_rewinds = 0
        timer.maybe_offsets = set()
        rts_cnt = getattr(fb, "rts_cnt", None)
        if rts_cnt is not None:
            extra = (rts_cnt - timer.rts_cnt) % RTS_CNT_MOD
            allowed = timer.maybe_resends + self.chain(state, window, RTS, now)
            if extra > allowed:
                self.error(f"READ flow {state.flow}: rts_cnt {rts_cnt}, model {timer.rts_cnt} "
                           f"with at most {allowed} resends unaccounted ({window})")
            else:
                taken = min(extra, timer.maybe_resends)
                self.resent_low += taken
                self.resent_high -= timer.maybe_resends - taken
                if extra > taken:
                    self.apply_chain(state, RTS, extra - taken, now)
                timer.rts_cnt = rts_cnt
            timer.maybe_resends = 0
        # A stored time inside the model's window is taken as the model's value
        mask = (1 << self.model.build.stamp_w) - 1
        low, high = state.last_prog_lo, state.last_prog_hi
        value = low + ((fb.last_prog - low) & mask)
        if high - low <= mask and value <= high:
            state.last_prog_lo = state.last_prog_hi = value
        if state.rto_lo <= fb.rto <= state.rto_hi:
            state.rto = state.rto_lo = state.rto_hi = fb.rto
        if timer.checks or timer.unsure:
            # A check's time is known only as a window, which leaves later
            # decrease gates undecided. The values read settle it when they are
            # the model's own.
            low, high = state.last_dec_lo, state.last_dec_hi
            value = low + ((fb.last_dec - low) & mask)
            if high - low <= mask and value <= high:
                state.last_dec_lo = state.last_dec_hi = state.last_dec = value
                if not state.arith_known and fb.rate == state.rate and \
                        fb.window == state.window:
                    state.arith_known = True
                    timer.unsure = False
        self.rearm(state)

    # REGISTERS
    async def check_counters(self, env, wired=COUNTERS_WIRED):
        """Read the RTO and RTS-resent counters and compare them with the model's bounds."""
        regs = env.regs
        rto = await regs.read64(COUNTER_RTO)
        resent = await regs.read64(COUNTER_RTS_RESENT)
        (rto_low, rto_high), (resent_low, resent_high) = self.counter_bounds(env.now())
        if not self.enabled or not wired:
            rto_low = rto_high = resent_low = resent_high = 0
        if not rto_low <= rto <= rto_high:
            env.scoreboard.error(f"RTO counter {rto}, model {rto_low} to {rto_high}")
        if not resent_low <= resent <= resent_high:
            env.scoreboard.error(f"RTS-resent counter {resent}, model {resent_low} to "
                                 f"{resent_high}")
        return rto, resent

    async def check_split_counters(self, env, wired=COUNTERS_WIRED):
        """RTO events by class and timeouts by path index against the model's bounds."""
        now = env.now()
        self.settle_all(now)
        blocks = (("class", COUNTER_CLASS_RTO, CLASS_STRIDE, self.class_low, self.class_high,
                   self.open_by(now, lambda state: state.cls)),
                  ("path", COUNTER_PATH_TIMEOUTS, PATH_STRIDE, self.path_low, self.path_high,
                   self.open_by(now, lambda state: state.path)))
        seen = {}
        for name, base, stride, lows, highs, open_counts in blocks:
            for index in range(len(lows)):
                value = await env.regs.read64(base + stride * index)
                low, high = lows[index], highs[index] + open_counts.get(index, 0)
                if not self.enabled or not wired:
                    low = high = 0
                if not low <= value <= high:
                    env.scoreboard.error(f"RTO counter of {name} {index} = {value}, model "
                                         f"{low} to {high}")
                seen[(name, index)] = value
        return seen
