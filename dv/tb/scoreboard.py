from bisect import bisect_left, bisect_right
from fractions import Fraction

from .desc import DecKind, Mode, Policy, bank_of, seq_add, seq_ge, seq_gt, seq_max
from .model import FB_LATENCY, FRAC, TX_PIPE_DEPTH, TimeBase

# A decision leaves the port at most this many cycles after its stamp when
# the sink is not stalled for long. Only a loose sanity bound.
OUTPUT_LATENCY_MAX = 2000
# A pass stamped this long after a MODIFY or a rate change has read it
SETTLE_CYCLES = 256 + 4 * TX_PIPE_DEPTH

# SERVICE BOUND
# L of the service bound, and its level-1 term for a flow listed more than
# LEVEL0_TAKE cycles before its time
SINGLE_CLASS_LATENCY = 64
LEVEL1_LATENESS = 16
LEVEL0_TAKE = 960
READY_STRIPES = 4  # K = 4 x n[c] - 1, Service bound
TURN_PATIENCE = 8  # the 8 per turn, Service bound
REFUND_DELAY = TX_PIPE_DEPTH - 2  # passes refunded in X[k], Service bound
# The service bound holds with m_axis_tx ready. A wait with stalled cycles
# adds them and the decisions the output queue holds.
DECISION_QUEUE = 32
LEVEL0_SPAN = 1020  # idle past half the stamp range, Timing bounds
LEVEL1_FIRST_PASS = 1 << 21  # first pass after a SETUP where level 0 has no room, Timing bounds
# Events this long before the due time can still cost a pass inside the wait
SILENT_PASS_LEAD = 64

# HELD BANK
# Last cycle after an event's transfer in which it can keep its bank from the
# pops: issue by 6, FB write 10 later, one more before its flow's write may
# leave, then 13 RAM writes, one after a pop read, to bring 16 below four.
BANK_KEPT_AFTER = 30
# An event's wake reaches the pacer this long after its transfer
WAKE_AFTER = 6 + 11
# Pacer hold: time RAM ops queued at most, and passes between pop and done
PACER_QUEUE_MAX = 42
PACER_PASSES_OPEN = 20


def ceil_div(a, b):
    return -(-a // b)


def count_between(times, low, high):
    return bisect_right(times, high) - bisect_left(times, low)


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.errors = []
        self.decisions = 0
        self.probes = 0
        self.data_decisions = 0
        self.rts_decisions = 0
        self.bytes = 0
        self.first_ts = None
        self.last_ts = None
        self.listeners = []
        # Classes whose level-0 cursor a test may run so far behind that level 0
        # has no room for a restart. The ports do not show the room.
        self.roomless_classes = set()
        self.drr_enabled = False
        self.drr_since = {}
        self.drr_worst = {}
        self.drr_last = {}
        self.starve_worst = 0
        self.class_bytes = [0] * 8
        self.class_decisions = [0] * 8
        self.early = 0
        self.old_generation = 0
        self.service_checks = 0
        self.service_worst = None  # (wait, bound, flow)
        self.flooded_banks = {}  # bank -> time from which its events are recorded
        self.bank_transfers = [[] for _ in range(16)]
        self.transfers = []
        self.commands = []  # [bank, CMD_OP time, done time or None]
        self.held = 0
        self.held_least = 0
        # A path selector model that checks paths and takes probe decisions
        self.path_checker = None

    def error(self, text):
        cycle = self.env.cycle
        if len(self.errors) < 200:
            self.env.log.error("cycle %d: %s", cycle, text)
        self.errors.append(f"cycle {cycle}: {text}")

    # DECISION LEGALITY
    def on_decision(self, dec, cycle):
        model = self.model
        self.decisions += 1
        if dec.kind == DecKind.PROBE:
            self.probes += 1
            if model.time.known():
                model.probe_times.append(model.time.unwrap(dec.ts, cycle))
        if dec.kind == DecKind.PROBE and self.path_checker is not None:
            ts = model.time.unwrap(dec.ts, cycle) if model.time.known() else dec.ts
            self.path_checker.on_probe(dec, ts)
            return
        if dec.kind not in (DecKind.DATA, DecKind.RTS):
            probe_ts = model.time.unwrap(dec.ts, cycle) if model.time.known() else dec.ts
            if not (dec.kind == DecKind.PROBE and model.timer.probe_allowed(dec, probe_ts)):
                self.error(f"decision of kind {dec.kind} not expected in this build: {dec}")
            return
        if dec.flow >= model.build.num_flows:
            self.error(f"decision for flow {dec.flow} out of range")
            return
        state = model.flow(dec.flow)
        ts = model.time.unwrap(dec.ts, cycle) if model.time.known() else dec.ts
        model.decision_times.append(ts)
        now = model.time.now(cycle) if model.time.known() else None
        if now is not None:
            if ts > now + TimeBase.TOLERANCE:
                self.error(f"flow {dec.flow}: stamp {ts} later than now {now}")
            if ts < now - OUTPUT_LATENCY_MAX:
                self.error(f"flow {dec.flow}: stamp {ts} too old at now {now}")

        # Generation and teardown
        if dec.gen != state.gen:
            late = state.old_gen is not None and dec.gen == state.old_gen and \
                state.teardown_time is not None and ts <= state.teardown_time + TX_PIPE_DEPTH
            if not late:
                self.error(f"flow {dec.flow}: decision gen {dec.gen}, flow gen {state.gen} "
                           f"(valid {state.valid})")
            self.old_generation += 1
            model.counters[dec.cls].decisions += 1
            model.counters[dec.cls].bytes += dec.len
            return
        if not state.valid:
            if state.teardown_time is not None and ts > state.teardown_time + TX_PIPE_DEPTH:
                self.error(f"flow {dec.flow}: decision after teardown (ts {ts}, "
                           f"teardown {state.teardown_time})")
        if dec.cls != state.cls or dec.dest != state.dest:
            self.error(f"flow {dec.flow}: class/dest {dec.cls}/{dec.dest}, "
                       f"expected {state.cls}/{state.dest}")
        self._check_path(dec, state, ts)
        if state.last_ts is not None and ts < state.last_ts:
            self.error(f"flow {dec.flow}: stamps out of order {ts} < {state.last_ts}")

        settled = False
        if state.settle_time is not None and ts > state.settle_time + SETTLE_CYCLES:
            state.modes = {model.flow_mode(state)}
            state.routes = None
            state.settle_time = None
            settled = True
        if state.rate_time is not None and ts > state.rate_time + SETTLE_CYCLES:
            state.rate_time = None
            settled = True
        if settled and state.settle_time is None and state.rate_time is None:
            state.intervals = [Fraction(1 << 48, state.rate)]

        if dec.kind == DecKind.DATA:
            model.timer.on_data(state, dec, ts)
        # Sequence, with a pending rewind or a raised snd_una as the alternatives
        seq = dec.seq
        expected = state.snd_nxt
        ok_seq = seq == expected
        if not ok_seq:
            lo = state.una_at_nack if state.rewind_pending else expected
            if seq_ge(seq, lo) and seq_ge(state.snd_una, seq) and \
                    (state.rewind_pending or seq_gt(state.snd_una, expected)):
                ok_seq = True
        if not ok_seq:
            self.error(f"flow {dec.flow}: seq {seq:#x}, expected {expected:#x} "
                       f"(snd_una {state.snd_una:#x}, rewind pending {state.rewind_pending})")
        # A pass stamped this late has read the last NACK's write
        if state.rewind_pending and ts > state.last_nack_time + 16 + TX_PIPE_DEPTH:
            state.rewind_pending = False

        if seq_gt(dec.demand, state.post_end) or (dec.demand not in state.post_hist):
            self.error(f"flow {dec.flow}: demand {dec.demand:#x} was never posted "
                       f"(post_end {state.post_end:#x})")

        self._check_service(state, ts)
        self._tx_shadow(state, dec, ts)
        if dec.kind == DecKind.RTS:
            self.rts_decisions += 1
            if dec.len != 0:
                self.error(f"flow {dec.flow}: RTS with length {dec.len}")
            if not (state.modes & {Mode.PULL, Mode.HYBRID}):
                self.error(f"flow {dec.flow}: RTS in mode {state.modes}")
            resent = model.timer.on_rts(state, dec, ts)
            if not seq_gt(dec.demand, state.demand_sent) and not resent:
                self.error(f"flow {dec.flow}: RTS demand {dec.demand:#x} not beyond "
                           f"announced {state.demand_sent:#x}")
            state.demand_sent = seq_max(state.demand_sent, dec.demand)
            state.snd_nxt = seq
            state.last_ts = ts
            model.rts_times.append(ts)
            model.class_rts_times[state.cls].append(ts)
            # The pass found no credit. A grant that came after its read wakes it again.
            state.sendable_since = now if now is not None and model.sendable(state) else None
            self.class_decisions[state.cls] += 1
            model.counters[state.cls].decisions += 1
            model.timer.after_decision(state, dec, ts, False)
            for listener in self.listeners:
                listener(dec, ts, state)
            return

        # Data decision
        self.data_decisions += 1
        length = dec.len
        end = seq_add(seq, length)
        mtus = model.mtus(ts)
        if length == 0 or length > max(mtus):
            self.error(f"flow {dec.flow}: length {length} outside 1..MTU {sorted(mtus)}")
        if seq_gt(end, state.post_end):
            self.error(f"flow {dec.flow}: sends to {end:#x} beyond post_end {state.post_end:#x}")
        elif length not in mtus and end not in state.post_hist and \
                not (state.modes & {Mode.PULL, Mode.HYBRID} and end in state.grant_hist):
            self.error(f"flow {dec.flow}: short packet {length} ends at {end:#x}, "
                       f"not at a posted end or a grant end")
        if seq_gt(end, dec.demand):
            self.error(f"flow {dec.flow}: demand {dec.demand:#x} below packet end {end:#x}")
        if not any(model.credit_ok(state, end, mode, ts) for mode in state.modes):
            self.error(f"flow {dec.flow}: uncredited send to {end:#x} (grant_end "
                       f"{state.grant_end:#x}, snd_una {state.snd_una:#x}, window "
                       f"{state.window:#x}, modes {sorted(state.modes)})")
        if state.unsched_known:
            expected_unsched = not seq_gt(end, state.unsched_end)
            if state.settle_time is not None and state.unsched_before is not None and \
                    bool(dec.unsched) == (not seq_gt(end, state.unsched_before)):
                expected_unsched = bool(dec.unsched)
            if bool(dec.unsched) != expected_unsched:
                self.error(f"flow {dec.flow}: unsched {dec.unsched}, expected "
                           f"{int(expected_unsched)} (end {end:#x}, unsched_end "
                           f"{state.unsched_end:#x})")

        # Eligible time
        lo = None
        if model.time.known():
            lo, _ = model.next_elig_bounds(state)
            if lo is not None and ts < lo:
                self.early += 1
                self.error(f"flow {dec.flow}: sent at {ts} before eligible time {lo} "
                           f"(last_len {state.last_len})")
            model.advance_elig(state, ts)

        left_idle = not seq_gt(state.snd_max, state.snd_una)
        state.snd_nxt = end
        state.snd_max = seq_max(state.snd_max, end)
        state.demand_sent = seq_max(state.demand_sent, dec.demand)
        state.last_len = length
        state.last_ts = ts
        state.last_data_ts = ts
        state.decisions += 1
        state.bytes += length
        if state.record is not None:
            state.record.append((ts, length, lo))
        self.bytes += length
        self.class_bytes[state.cls] += length
        self.class_decisions[state.cls] += 1
        model.counters[state.cls].decisions += 1
        model.counters[state.cls].bytes += length
        if self.first_ts is None:
            self.first_ts = ts
        self.last_ts = ts

        self._drr(state.cls, length)
        if model.len_min[state.cls] is None or length < model.len_min[state.cls]:
            model.len_min[state.cls] = length
        # The pass lists the flow by the interval it read. The next pass reads
        # the interval in force once a rate change is FB_LATENCY cycles old.
        state.listed_hi = model.next_elig_bounds(state)[1]
        if model.sendable(state):
            due = model.due_bound(state)
            now_value = now if now is not None else 0
            state.sendable_since = max(now_value, due) if due is not None else now_value
            if state.rate_time is not None and ts < state.rate_time + FB_LATENCY:
                state.sendable_since = max(state.sendable_since, state.rate_time + FB_LATENCY)
        else:
            state.sendable_since = None
        model.timer.after_decision(state, dec, ts, left_idle)
        for listener in self.listeners:
            listener(dec, ts, state)

    # HELD BANK
    def flood_bank(self, bank):
        """The test keeps this context bank busy with events, so H of its flows is counted."""
        if not self.flooded_banks:
            env = self.env
            env.fb_listeners.append(self._on_transfer)
            env.req_listeners.append(self._on_transfer)
            self._watch_commands()
        self.flooded_banks.setdefault(bank, self.model.time.now(self.env.cycle))

    def _on_transfer(self, desc, reason, cycle):
        now = self.model.time.now(cycle)
        self.transfers.append(now)
        self.bank_transfers[bank_of(desc.flow)].append(now)

    def _watch_commands(self):
        # Commands reach the scoreboard only through the model, so its two
        # command calls are wrapped to note the CMD_OP write and the done read.
        model = self.model
        command, command_done = model.command, model.command_done

        def noted(op, flow, args, now):
            self.commands.append([bank_of(flow), now, None])
            return command(op, flow, args, now)

        def noted_done(op, flow, done_now):
            for entry in reversed(self.commands):
                if entry[0] == bank_of(flow) and entry[2] is None:
                    entry[2] = done_now
                    break
            return command_done(op, flow, done_now)

        model.command, model.command_done = noted, noted_done

    def held_bound(self, bank, start, end):
        """Most cycles from start to end in which the bank is not ok or the pacer holds pops.

        Every event keeps its bank for at most BANK_KEPT_AFTER cycles after its
        transfer, a command from its CMD_OP write to the same time after its
        done, and an RTO check, which the ports do not show, the same after
        it joins. Checks join any cycle in which no beat waits, and at most
        one per 256 cycles while one does. The pacer holds pops only while
        its time RAM queues hold 21 ops or more, and then issues at least one
        op a cycle, so it holds for at most its 42 queued ops plus one op for
        every wake and every done in the window.
        """
        timer = self.model.timer
        length = end - start + 1
        lead = BANK_KEPT_AFTER
        spans = []
        since = self.flooded_banks[bank]
        if start <= since + lead:
            spans.append((start, since + lead))
        # A transfer is sampled at the clock edge, one cycle either way
        times = self.bank_transfers[bank]
        for index in range(bisect_left(times, start - lead - 1), bisect_left(times, end + 1)):
            spans.append((times[index], times[index] + lead + 1))
        # For the log only: an event issues 2 cycles after its transfer at the earliest
        least = set()
        for index in range(bisect_left(times, start - 2), bisect_left(times, end)):
            least.update(cycle for cycle in (times[index] + 1, times[index] + 2)
                         if start <= cycle <= end)
        self.held_least = len(least)
        commands = 0
        for entry_bank, issued, done in self.commands:
            if done is not None and done + lead < start or issued > end:
                continue
            commands += 1
            if entry_bank == bank:
                spans.append((issued + 1, end if done is None else done + lead))
        # Cycles without a waiting beat, taken one cycle wider for the sampling
        idle_from = start - lead
        idle = 0
        first = bisect_left(timer.stream_ends, idle_from)
        for index in range(first, len(timer.stream_starts)):
            busy_from, busy_to = timer.stream_starts[index], timer.stream_ends[index]
            if busy_from >= end:
                break
            if busy_from >= idle_from:
                spans.append((idle_from + 1, busy_from + lead))
                idle += busy_from - idle_from + 1
            idle_from = max(idle_from, busy_to)
        if idle_from < end:
            spans.append((idle_from + 1, end - 1 + lead))
            idle += end - idle_from
        checks = timer.stream_checks(start - lead, end)
        if checks is None:
            return length

        spans.sort()
        kept = 0
        reach = start - 1
        for low, high in spans:
            low, high = max(low, reach + 1), min(high, end)
            if high >= low:
                kept += high - low + 1
                reach = high
        kept += checks * lead

        wakes = count_between(self.transfers, start - WAKE_AFTER - 1, end + 1)
        wakes += commands + checks + idle
        dones = count_between(self.model.decision_times, start, end) + \
            count_between(self.model.silent_pass_times, start - SILENT_PASS_LEAD, end)
        pacer = PACER_QUEUE_MAX + PACER_PASSES_OPEN + wakes + dones
        return min(length, kept + pacer)

    # SERVICE OF A DUE FLOW
    def service_bound(self, state, start, end):
        """Longest wait of a due flow from start to its decision at end.

        The terms follow the class scheduling rules: pops of its own class
        ahead of it over four FIFO stripes, the turns its class needs for
        them, and in every round each other class with flows its quantum
        (with refunds in flight) and a turn hold, which is never more than the
        cycles of the wait without a decision. Pops without a data decision
        keep their charge, so they count among the pops of a turn. Stalled
        output cycles and probe decisions add one cycle each. Cycles in which
        the flow's bank is held are not visible at the ports and count 0,
        unless the test floods that bank (held_bound).
        """
        model = self.model
        mtu = max(model.mtus_between(start, end))
        counts = model.valid_count
        cls = state.cls
        own = max(1, counts[cls])
        ahead = READY_STRIPES * own - 1
        quantum = min(model.quanta_between(cls, start, end))
        if quantum == 0:
            return None
        per_turn = max(1, quantum // mtu)
        turns = ceil_div(ahead, per_turn) * ceil_div(mtu, quantum)
        round_pops = 0
        holders = 0
        for other in range(8):
            if other == cls or counts[other] <= 0:
                continue
            shortest = model.len_min[other] or mtu
            round_pops += ceil_div(max(model.quanta_between(other, start, end)) +
                                   REFUND_DELAY * (mtu - shortest), shortest)
            holders += 1
        # A turn held with no poppable head is a cycle with no pass, so no decision
        quiet = (end - start + 1) - count_between(model.decision_times, start, end)
        holds = min(turns * holders * TURN_PATIENCE, max(0, quiet))
        stalls = count_between(model.stall_times, start, end)
        if stalls:
            stalls += DECISION_QUEUE
        # A probe that left ahead of the decision may have taken a pop cycle
        probes = len(model.probe_times) - bisect_left(model.probe_times, start)
        bound = SINGLE_CLASS_LATENCY + ahead
        bound += turns * round_pops + holds + probes + stalls
        # The ports do not show when the flow was listed. Its listing for this
        # wait follows its last pass, so the lead is taken from that pass, with
        # the interval it read or a later one.
        _, listed_for = model.next_elig_bounds(state)
        if state.listed_hi is not None:
            listed_for = max(listed_for or 0, state.listed_hi)
        if listed_for is not None and state.last_ts is not None and \
                listed_for - state.last_ts > LEVEL0_TAKE:
            bound += LEVEL1_LATENESS
        period = 1 << model.build.stamp_w
        if state.last_ts is None or end - state.last_ts > period // 2:
            # An aliased eligible time can read as recent and hold the flow one spacing
            bound += LEVEL0_SPAN + ceil_div(model.spacing_bounds(state)[1], FRAC)
        if not state.tx_written and state.old_gen is not None and \
                state.cls in self.roomless_classes:
            bound += LEVEL1_FIRST_PASS
        self.held = 0
        if bank_of(state.flow) in self.flooded_banks:
            self.held = self.held_bound(bank_of(state.flow), start, end)
            bound += self.held
        return bound

    def _due_from(self, state):
        """T0 of the service bound, never before the eligible time by the interval in force."""
        start = state.sendable_since
        due = self.model.due_bound(state)
        if start is not None and due is not None and due > start:
            return due
        return start

    def _check_service(self, state, ts):
        start = self._due_from(state)
        if start is None or ts <= start + SINGLE_CLASS_LATENCY:
            return
        if self.model.blind_until is not None and start <= self.model.blind_until:
            return
        if state.settle_time is not None or \
                (not state.arith_known and self.model.flow_mode(state) != Mode.PULL):
            return
        bound = self.service_bound(state, start, ts)
        if bound is None:
            return
        wait = ts - start
        self.service_checks += 1
        if self.service_worst is None or wait / bound > self.service_worst[0] / \
                self.service_worst[1]:
            self.service_worst = (wait, bound, state.flow)
        if self.held and wait > bound - self.held:
            self.env.log.info("flow %d: due from %d, decided at %d, %d cycles, service bound %d "
                              "with %d held cycles (at least %d by the bank hold)", state.flow,
                              start, ts, wait, bound, self.held, self.held_least)
        if wait > bound:
            self.error(f"flow {state.flow} of class {state.cls}: due from {start}, decided at "
                       f"{ts}, {wait} cycles, service bound {bound}{self._listing(state, start)}")

    @staticmethod
    def _listing(state, start):
        """The later time that the last pass can have listed the flow at, for a failure."""
        if state.listed_hi is None or state.listed_hi <= start:
            return ""
        return f", listed by its last pass at {state.listed_hi} or earlier (rate {state.rate:#x})"

    # PATHS
    def _check_path(self, dec, state, ts):
        """Fixed flows send data on FB.path, or while a MODIFY settles on the path in force
        before it, since a pass that read FB before the MODIFY's write follows the old
        route. A spray or flowlet data decision takes the path selector's choice, which
        this scoreboard does not model. An RTS decision of any policy repeats TX.path."""
        if dec.kind == DecKind.RTS:
            tx_path = state.tx_path if state.tx_written else state.path
            if dec.path != tx_path:
                self.error(f"flow {dec.flow}: RTS on path {dec.path}, expected TX.path {tx_path}")
            return
        policy = state.policy
        if policy == Policy.CLASS:
            policy = self.model.classes[state.cls].policy
        routes = {(policy, state.path)}
        if state.routes and state.settle_time is not None and \
                ts <= state.settle_time + 256 + 4 * TX_PIPE_DEPTH:
            routes |= state.routes
        if any(route_policy != Policy.FIXED or dec.path == path for route_policy, path in routes):
            return
        self.error(f"flow {dec.flow}: path {dec.path}, expected fixed path {state.path}")

    # TX WORD SHADOW
    def _tx_shadow(self, state, dec, ts):
        """TX fields that READ can show, written by this decision."""
        first = not state.tx_written
        state.tx_written = True
        state.tx_gens = {state.gen}
        if first:
            state.tx_path = state.path
        if dec.kind == DecKind.DATA:
            state.tx_path = dec.path
        state.tx_rewind_cnt = state.rewind_hist.candidates(ts)
        if first:
            state.tx_init_ts = ts
            state.tx_last_send = ts
            state.tx_idle_since = {ts}
        if dec.kind != DecKind.DATA:
            return
        state.tx_last_send = ts
        if first:
            return
        unas = state.una_hist.candidates(ts)
        idle = {not seq_gt(state.snd_max, una) for una in unas}
        if True in idle:
            state.tx_idle_log = (state.tx_idle_log + [(ts, state.snd_max, sorted(unas))])[-4:]
        if idle == {True}:
            state.tx_idle_since = {ts}
        elif idle == {True, False}:
            state.tx_idle_since = set(state.tx_idle_since) | {ts}

    # CLASS SERVICE BOUND
    def enable_drr(self, classes):
        self.drr_enabled = True
        self.drr_since = {c: {k: 0 for k in classes if k != c} for c in classes}
        self.drr_worst = {c: {k: 0 for k in classes if k != c} for c in classes}

    def _drr(self, cls, length):
        if not self.drr_enabled or cls not in self.drr_since:
            return
        model = self.model
        # A write in the span may reach the turns of the other class or not
        end = self.last_ts
        last = self.drr_last.get(cls, end)
        start = last - 4 * TX_PIPE_DEPTH
        self.drr_last[cls] = end
        mtu = max(model.mtus_between(start, end))
        # Passes of this class between its two data decisions that make none
        # (z), each of which can take a turn of it. The ports show the RTS
        # decisions, and the events that can cost a pass with none stand for
        # the rest.
        passes = count_between(model.class_rts_times[cls], last + 1, end - 1) + \
            count_between(model.class_silent_times[cls], last - SILENT_PASS_LEAD, end)
        for other, counts in self.drr_since.items():
            if other != cls:
                counts[cls] += length
        for other, sent in self.drr_since[cls].items():
            bound = (passes + 1) * max(model.quanta_between(other, start, end)) + \
                mtu * (TX_PIPE_DEPTH + 1)
            self.drr_worst[cls][other] = max(self.drr_worst[cls][other], sent)
            if sent > bound:
                self.error(f"class {cls} waited while class {other} sent {sent} bytes, "
                           f"bound {bound}")
            self.drr_since[cls][other] = 0

    # SERVICE OF ELIGIBLE FLOWS
    def check_starvation(self, cycle):
        """A due flow that has made no decision for longer than its service bound."""
        model = self.model
        if not model.time.known():
            return
        now = model.time.now(cycle)
        for state in model.flows.values():
            start = self._due_from(state)
            if start is None or now - start <= SINGLE_CLASS_LATENCY:
                continue
            if not model.sendable(state):
                state.sendable_since = None
                continue
            # the model cannot tell when these flows are due
            if state.settle_time is not None or \
                    (not state.arith_known and model.flow_mode(state) != Mode.PULL):
                continue
            if model.blind_until is not None and start <= model.blind_until:
                continue
            bound = self.service_bound(state, start, now)
            if bound is None:
                continue
            wait = now - start
            self.starve_worst = max(self.starve_worst, wait)
            if self.service_worst is None or wait / bound > self.service_worst[0] / \
                    self.service_worst[1]:
                self.service_worst = (wait, bound, state.flow)
            if wait > bound:
                self.error(f"flow {state.flow} of class {state.cls}: due and credited for "
                           f"{wait} cycles without a decision (service bound {bound})"
                           f"{self._listing(state, start)}")
                state.sendable_since = now

    def check_quiet(self):
        """After traffic drains: nothing left that the model says could be sent."""
        for state in self.model.flows.values():
            if not state.arith_known and self.model.flow_mode(state) != Mode.PULL:
                # the window is not known exactly after an undecided decrease gate
                continue
            if self.model.sendable(state):
                self.error(f"flow {state.flow}: still has credited backlog at the end "
                           f"(snd_nxt {state.snd_nxt:#x}, post_end {state.post_end:#x}, "
                           f"grant_end {state.grant_end:#x})")
