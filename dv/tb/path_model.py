from itertools import permutations

from .desc import DecKind, Drop, FbType, Policy

# PATH SELECTOR REFERENCE
NUM_PATHS = 16
HYSTERESIS_RESET = 16
EWMA_SHIFT_RESET = 3
FAIL_THRESHOLD_RESET = 3
FAIL_COUNT_MAX = 15

# Visibility of a depth sample to a choice, against the pass time t of the
# decision: the sample of an event transferred at or before t - SAMPLE_SEEN is
# always seen, and that of an event transferred at or after t - SAMPLE_UNSEEN
# never is. In between either is possible.
SAMPLE_SEEN = 6
SAMPLE_UNSEEN = 1
# A PROBE_ACK transferred at T is unseen by a pass before T - UP_EARLY. It is
# taken in a gap among ACK and NACK events, so it has no upper bound in
# general. The tests send it while those events are sparse and take it as
# seen from T + UP_LATE. A failure is declared by the test with its own window.
UP_EARLY = 2
UP_LATE = 32
# The testbench time base can sit a cycle or two off the engine's
TIME_MARGIN = 2
# In-flight samples of one path up to this count are tried in every order
ORDER_LIMIT = 3
# Paths of one destination whose up bit may be changing, tried in every combination
UNSURE_LIMIT = 4
# Largest set of LFSR values the checker keeps when steps may be unseen
LFSR_SET_LIMIT = 64


def lfsr_step(value):
    """16-bit Fibonacci register, taps 16, 14, 13 and 11."""
    bit = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1
    return ((value << 1) | bit) & 0xFFFF


def ewma_update(ewma, qdepth, shift):
    """One depth sample into a Q16.4 EWMA."""
    delta = 16 * qdepth - ewma
    step = abs(delta) >> shift
    return ewma + step if delta >= 0 else ewma - step


def choose(up, current, ewma, r, hysteresis):
    """Path chosen from the ascending list of up paths, or None."""
    n = len(up)
    if n == 0:
        return None
    if n == 1:
        return up[0]
    if current in up:
        k = ((r & 0xFF) * (n - 1)) >> 8
        others = [p for p in up if p != current]
        candidate = others[k]
        return candidate if ewma[candidate] + hysteresis < ewma[current] else current
    i = ((r & 0xFF) * n) >> 8
    j = (i + 1 + ((((r >> 8) & 0xFF) * (n - 1)) >> 8)) % n
    return up[j] if ewma[up[j]] < ewma[up[i]] else up[i]


def choose_bounds(up, current, low, high, r, hysteresis):
    """Every path a choice can give when each EWMA lies in [low[p], high[p]]."""
    n = len(up)
    if n == 0:
        return {None}
    if n == 1:
        return {up[0]}
    if current in up:
        k = ((r & 0xFF) * (n - 1)) >> 8
        others = [p for p in up if p != current]
        b = others[k]
        result = set()
        if low[b] + hysteresis < high[current]:
            result.add(b)
        if high[b] + hysteresis >= low[current]:
            result.add(current)
        return result
    i = ((r & 0xFF) * n) >> 8
    j = (i + 1 + ((((r >> 8) & 0xFF) * (n - 1)) >> 8)) % n
    result = set()
    if low[up[j]] < high[up[i]]:
        result.add(up[j])
    if high[up[j]] >= low[up[i]]:
        result.add(up[i])
    return result


class PathEntry:
    __slots__ = ("ewma", "up", "fails")

    def __init__(self):
        self.ewma = 0
        self.up = True
        self.fails = 0


class PathTable:
    """Per destination and path: EWMA of the echoed depth, up bit and failure count."""

    def __init__(self, shift=EWMA_SHIFT_RESET, threshold=FAIL_THRESHOLD_RESET):
        self.shift = shift
        self.threshold = threshold
        self.rows = {}

    def entry(self, dest, path):
        key = (dest, path)
        entry = self.rows.get(key)
        if entry is None:
            entry = PathEntry()
            self.rows[key] = entry
        return entry

    def sample(self, dest, path, qdepth, ack):
        entry = self.entry(dest, path)
        entry.ewma = ewma_update(entry.ewma, qdepth, self.shift)
        if ack:
            entry.fails = 0

    def failure(self, dest, path):
        """One RTO failure; True when the path goes down with it."""
        entry = self.entry(dest, path)
        entry.fails = min(FAIL_COUNT_MAX, entry.fails + 1)
        if entry.up and entry.fails >= self.threshold:
            entry.up = False
            return True
        return False

    def probe_ack(self, dest, path):
        entry = self.entry(dest, path)
        entry.up = True
        entry.fails = 0

    def up_paths(self, dest):
        return [p for p in range(NUM_PATHS) if self.entry(dest, p).up]

    def down(self):
        return sorted(key for key, entry in self.rows.items() if not entry.up)


class PathModel:
    """Choices of the selector in decision order, with every EWMA known exactly."""

    def __init__(self, hysteresis=HYSTERESIS_RESET, flowlet_gap=2048, stamp_w=32):
        self.lfsr = 1
        self.hysteresis = hysteresis
        self.flowlet_gap = flowlet_gap
        self.stamp_w = stamp_w
        self.table = PathTable()
        self.choices = 0

    def _choose(self, dest, current):
        up = self.table.up_paths(dest)
        ewma = [self.table.entry(dest, p).ewma for p in range(NUM_PATHS)]
        path = choose(up, current, ewma, self.lfsr, self.hysteresis)
        self.lfsr = lfsr_step(self.lfsr)
        self.choices += 1
        return path

    def data_path(self, policy, fb_path, dest, tx_path, elapsed_since_send):
        """Path of a data decision under an effective policy."""
        if policy == Policy.FIXED:
            return fb_path
        if policy == Policy.FLOWLET:
            gap = elapsed_since_send % (1 << self.stamp_w)
            if gap > self.flowlet_gap or not self.table.entry(dest, tx_path).up:
                return self._choose(dest, tx_path)
            return tx_path
        return self._choose(dest, tx_path)


# TOP-LEVEL CHECKER
class PathChecker:
    """Checks the path of every decision at the top against the selector model.

    Samples come from the ACK and NACK beats that the feedback model accepts,
    with their transfer cycles. A choice may or may not see a sample near its
    pass time, so the EWMA of a path is known as a range and a choice as a set
    of paths. Up bits change at known times only where the test says so
    (mark_down, PROBE_ACK beats); a failure from an RTO check has no port
    event, so the test declares it with a window.
    """

    def __init__(self, env, hysteresis=HYSTERESIS_RESET, flowlet_gap=2048,
                 shift=EWMA_SHIFT_RESET, threshold=FAIL_THRESHOLD_RESET):
        self.env = env
        self.model = env.model
        self.stamp_w = env.model.build.stamp_w
        self.hysteresis = hysteresis
        # Set by a test that writes HYSTERESIS under traffic (reg_timing.History)
        self.hysteresis_history = None
        self.flowlet_gap = flowlet_gap
        self.shift = shift
        self.threshold = threshold
        self.lfsr = {1}
        self.samples = {}  # (dest, path) -> [(time, qdepth, ack)]
        self.settled = {}  # (dest, path) -> (ewma, index of the first unsettled sample)
        self.up_changes = {}  # (dest, path) -> [(time_lo, time_hi, up)]
        self.tx = {}  # flow -> (gen, tx_path, last_send)
        self.decisions = []  # (ts, flow, policy, path, allowed)
        self.per_path = {}
        self.mismatches = 0
        self.chosen = 0
        self.loose = 0  # decisions checked without a known LFSR
        self.feedback_events = 0
        self.probes = []  # (ts, dest, path)
        self.probe_listeners = []
        self.unseen_steps = False
        env.fb_listeners.append(self.on_fb)
        env.scoreboard.listeners.append(self.on_decision)
        env.scoreboard.path_checker = self

    def reset(self):
        """The engine was reset: every EWMA 0, every path up, the LFSR at its seed."""
        self.hysteresis = HYSTERESIS_RESET
        self.flowlet_gap = 2048
        self.shift = EWMA_SHIFT_RESET
        self.threshold = FAIL_THRESHOLD_RESET
        self.lfsr = {1}
        self.unseen_steps = False
        self.samples = {}
        self.settled = {}
        self.up_changes = {}
        self.tx = {}

    # CONFIGURATION
    def set_hysteresis(self, value):
        self.hysteresis = value

    def hysteresis_values(self, ts):
        """HYSTERESIS values that a choice of a pass at ts may use."""
        if self.hysteresis_history is None:
            return {self.hysteresis}
        return self.hysteresis_history.values(ts)

    def set_flowlet_gap(self, value):
        self.flowlet_gap = value

    def allow_unseen_steps(self, allowed=True):
        """Passes without a decision (no path up) step the LFSR out of sight, so it is lost."""
        self.unseen_steps = allowed
        if allowed:
            self.lfsr = None

    # PORT EVENTS
    def on_fb(self, desc, reason, cycle):
        now = self.model.time.now(cycle) if self.model.time.known() else cycle
        self.feedback_events += 1
        if reason != Drop.NONE:
            return
        if desc.kind in (FbType.ACK, FbType.NACK):
            state = self.model.flows.get(desc.flow)
            if state is None:
                return
            key = (state.dest, desc.path)
            self.samples.setdefault(key, []).append((now, desc.qdepth,
                                                     desc.kind == FbType.ACK))
        elif desc.kind == FbType.PROBE_ACK:
            self.up_changes.setdefault((desc.dest, desc.path), []).append((now, now, True))

    def mark_down(self, dest, path, time_lo, time_hi):
        """A failure takes the path down at some time in [time_lo, time_hi]."""
        self.up_changes.setdefault((dest, path), []).append((time_lo, time_hi, False))

    def on_probe(self, dec, ts):
        self.probes.append((ts, dec.dest, dec.path))
        fields = {name: getattr(dec, name) for name in ("demand", "seq", "flow", "len", "gen",
                                                         "cls", "unsched", "rsvd")}
        if any(fields.values()):
            self._error(f"probe of {dec.dest}/{dec.path} with fields {fields}, expected 0")
        for listener in self.probe_listeners:
            listener(dec, ts)

    # EWMA AND UP STATE AT A PASS
    def _ewma_range(self, key, ts):
        samples = self.samples.get(key, [])
        value, start = self.settled.get(key, (0, 0))
        index = start
        while index < len(samples) and samples[index][0] <= ts - SAMPLE_SEEN - TIME_MARGIN:
            value = ewma_update(value, samples[index][1], self.shift)
            index += 1
        # Samples behind the oldest pass still to come are settled for good
        self.settled[key] = (value, index)
        pending = [q for time, q, _ in samples[index:] if time < ts - SAMPLE_UNSEEN + TIME_MARGIN]
        if not pending:
            return value, value
        if len(pending) <= ORDER_LIMIT:
            seen = {value}
            for count in range(1, len(pending) + 1):
                for order in permutations(pending, count):
                    result = value
                    for q in order:
                        result = ewma_update(result, q, self.shift)
                    seen.add(result)
            return min(seen), max(seen)
        depths = [16 * q for q in pending]
        return min([value] + depths), max([value] + depths)

    def _up_options(self, key, ts):
        """Up states the path can have at a pass at ts: {True}, {False} or both."""
        state = {True}
        for time_lo, time_hi, up in self.up_changes.get(key, []):
            if time_hi + UP_LATE <= ts:
                state = {up}
            elif time_lo - UP_EARLY <= ts:
                state = state | {up}
        return state

    def _up_sets(self, dest, ts):
        """Up sets the path table can hold at a pass, or None when too many are open."""
        fixed = []
        unsure = []
        for path in range(NUM_PATHS):
            options = self._up_options((dest, path), ts)
            if options == {True}:
                fixed.append(path)
            elif options == {True, False}:
                unsure.append(path)
        if len(unsure) > UNSURE_LIMIT:
            return None
        sets = []
        for mask in range(1 << len(unsure)):
            chosen = [p for bit, p in enumerate(unsure) if mask >> bit & 1]
            sets.append(sorted(fixed + chosen))
        return sets

    # DECISIONS
    def effective_policy(self, state):
        if state.policy == Policy.CLASS:
            return self.model.classes[state.cls].policy
        return state.policy

    def on_decision(self, dec, ts, state):
        if dec.kind != DecKind.DATA and dec.kind != DecKind.RTS:
            return
        gen, tx_path, last_send = self.tx.get(dec.flow, (None, None, None))
        if gen != dec.gen:
            # TX initialised at this pass: path = FB.path, last_send = t
            tx_path, last_send = state.path, ts
        if dec.kind == DecKind.RTS:
            if dec.path != tx_path:
                self._error(f"flow {dec.flow}: RTS on path {dec.path}, TX.path {tx_path}")
            self.tx[dec.flow] = (dec.gen, tx_path, last_send)
            return
        policy = self.effective_policy(state)
        dest = state.dest
        allowed, choice = self._allowed(policy, state, dest, tx_path, last_send, ts)
        self.decisions.append((ts, dec.flow, policy, dec.path, allowed))
        self.per_path[dec.path] = self.per_path.get(dec.path, 0) + 1
        if dec.path not in allowed:
            self.mismatches += 1
            self._error(f"flow {dec.flow} ({Policy(policy).name}) data on path {dec.path}, "
                        f"allowed {sorted(p for p in allowed if p is not None)} (TX.path "
                        f"{tx_path}, FB.path {state.path}, lfsr {sorted(self.lfsr or [])[:4]})")
        elif choice is not None:
            self._advance(choice, dec.path)
        self.tx[dec.flow] = (dec.gen, dec.path, ts)

    def _allowed(self, policy, state, dest, tx_path, last_send, ts):
        """Paths the decision may carry, and the choice inputs when the LFSR may step."""
        if policy == Policy.FIXED:
            return {state.path}, None
        up_sets = self._up_sets(dest, ts)
        gap = (ts - last_send) % (1 << self.stamp_w)
        if up_sets is None:
            # Any up path can come out, and the LFSR may or may not have stepped
            if self.lfsr is not None:
                self.lfsr = self._spread(self.lfsr | {lfsr_step(v) for v in self.lfsr})
            return set(range(NUM_PATHS)), None
        tx_down = [tx_path not in up for up in up_sets]
        if policy == Policy.FLOWLET and gap <= self.flowlet_gap and not any(tx_down):
            return {tx_path}, None
        keeps = policy == Policy.FLOWLET and gap <= self.flowlet_gap
        if self.lfsr is None:
            # The LFSR is lost: any up path, or the kept one
            self.loose += 1
            allowed = set()
            for up, down in zip(up_sets, tx_down):
                allowed |= set(up) if up else {None}
                if keeps and not down:
                    allowed.add(tx_path)
            return allowed, None
        low = [0] * NUM_PATHS
        high = [0] * NUM_PATHS
        for path in range(NUM_PATHS):
            low[path], high[path] = self._ewma_range((dest, path), ts)
        choice = (up_sets, tx_path, low, high, keeps, tx_down, self.hysteresis_values(ts))
        allowed = set()
        for value in self.lfsr:
            allowed |= self._outcomes(choice, value)
        return allowed, choice

    def _outcomes(self, choice, value):
        up_sets, tx_path, low, high, keeps, tx_down, hysteresis = choice
        result = set()
        for up, down in zip(up_sets, tx_down):
            if keeps and not down:
                result.add(tx_path)
                continue
            for margin in hysteresis:
                result |= choose_bounds(up, tx_path, low, high, value, margin)
        return result

    def _advance(self, choice, path):
        up_sets, tx_path, low, high, keeps, tx_down, _ = choice
        following = set()
        for value in self.lfsr:
            if path not in self._outcomes(choice, value):
                continue
            stepped = any(not (keeps and not down) for down in tx_down)
            kept = any(keeps and not down for down in tx_down)
            if stepped:
                following.add(lfsr_step(value))
            if kept and path == tx_path:
                following.add(value)
        if any(not (keeps and not down) for down in tx_down):
            self.chosen += 1
        if following:
            self.lfsr = self._spread(following)
        else:
            self._error(f"no LFSR value gives path {path}")
            self.lfsr = None

    def _spread(self, values):
        """Allow for unseen steps where the test says they happen, within the set limit."""
        if self.unseen_steps or len(values) > LFSR_SET_LIMIT:
            return None
        return values

    def step_unseen(self, count):
        """Advance the LFSR set by passes that made no decision."""
        if self.lfsr is None:
            return
        values = set()
        for value in self.lfsr:
            for _ in range(count):
                value = lfsr_step(value)
            values.add(value)
        self.lfsr = values

    def _error(self, text):
        self.env.scoreboard.error(text)

    # FIGURES
    def share(self, path, first_ts=None, last_ts=None):
        """Share of data decisions of spray and flowlet flows on one path."""
        picked = [d for d in self.decisions if d[2] != Policy.FIXED and
                  (first_ts is None or d[0] >= first_ts) and (last_ts is None or d[0] <= last_ts)]
        if not picked:
            return None, 0
        return sum(1 for d in picked if d[3] == path) / len(picked), len(picked)
