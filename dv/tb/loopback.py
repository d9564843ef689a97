from collections import deque

from .desc import GRANT_DESC, DecKind, Drop, FbType, Mode, pack_fb, seq_add, seq_gt, seq_max
from .rx_model import FRAC, OFFSET_MASK, SLOTS_PER_CLASS, RxModel, ceil_div

# A grant is chosen this many cycles or fewer before it leaves the port when
# the port is not stalled. Used only to bound the races below.
GRANT_CHOICE_WINDOW = 64


def _bit(handle):
    return str(handle.value) == "1"


class LoopbackRxModel(RxModel):
    """Receive side for an engine whose own decisions come back as RX_PROG.

    Two effects that the receive-only tests avoid are allowed for here.
    Unscheduled bytes keep arriving while a sender holds a slot, so an RX_PROG
    can raise granted_end between a grant's choice and its exit, and the
    grant then starts below the model's granted_end. And m_axis_grant is
    stalled on some cycles, so grants chosen apart can leave closer together.
    A grant may start at any granted_end that the model held within
    GRANT_CHOICE_WINDOW cycles, and the spacing and token-bucket checks
    allow for the stall cycles of that window.
    """

    def __init__(self, env, mtu=4096):
        super().__init__(env, mtu)
        self.stall_cycles = deque()
        self.past_granted = {}  # flow -> deque of (cycle, granted_end before an RX_PROG raise)
        self.past_demand = {}  # flow -> deque of (cycle, demand_end before an RTS raise)
        self.late_base = 0
        self.late_grants_after_teardown = 0
        # Register writes under load, each (B cycle, old, new): a grant within
        # GRANT_CHOICE_WINDOW cycles and the stalls after B may follow either value.
        self.mtu_changes = []
        self._bucket_limit = None
        self.rate_changes = []
        self.burst_changes = []
        self.interval_changes = []
        env.cycle_hooks.insert(0, self.watch_port)

    # REGISTER WRITES UNDER LOAD
    # A write with BVALID first high in cycle B reaches the grant pacer in B + 1.
    # The model sees grants at the port, a choice latency and the stalls after
    # their choice, so where the rule names a choice or commit cycle a grant in
    # the window after it may follow either value.
    def note_write(self, changes, b_cycle, old, new):
        changes.append((b_cycle, old, new))

    def _window(self):
        return GRANT_CHOICE_WINDOW + self.recent_stalls()

    def _values(self, changes, cycle, current, first_new):
        """Values at cycle: the old one up to B + first_new - 1, either in the window
        after that, and the new one later."""
        if not changes:
            return {current}
        values = {changes[0][1]}
        for b_cycle, _, new in changes:
            start = b_cycle + first_new
            if cycle >= start + self._window():
                values = {new}
            elif cycle >= start:
                values = values | {new}
            else:
                break
        return values

    def mtus(self, cycle):
        """MTU of the pick cycle of a grant at the port in cycle."""
        return self._values(self.mtu_changes, cycle, self.mtu, 1)

    def interval_for(self, start, cycle):
        """GRANT_INTERVAL of the spacing after a grant that left the port at start: the
        value of its commit cycle, 3 cycles before its first offer."""
        return min(self._values(self.interval_changes, start, self.grant_interval, 4))

    def burst_at(self, cycle):
        """Most tokens the bucket can hold for a choice behind a grant at the port in cycle."""
        return max(self._values(self.burst_changes, cycle, self.downlink_burst, 2))

    def burst_floor(self, cycle):
        """Least depth that the token test of a grant at the port in cycle can take."""
        return min(self._values(self.burst_changes, cycle, self.downlink_burst, 2))

    def refill(self, cycle):
        """DOWNLINK_RATE summed over cycles 0 to cycle, the new value from B + 1, and the
        larger of the two in the window after it."""
        if not self.rate_changes:
            return self.downlink_rate * cycle
        total = 0
        rate = self.rate_changes[0][1]
        position = 0
        for b_cycle, old, new in self.rate_changes:
            window_end = b_cycle + 1 + GRANT_CHOICE_WINDOW
            for until, value in ((b_cycle + 1, rate), (window_end, max(old, new))):
                span = min(cycle, until) - position
                if span > 0:
                    total += span * value
                    position += span
            rate = new
        if cycle > position:
            total += (cycle - position) * rate
        return total

    def watch_port(self, cycle):
        dut = self.env.dut
        if _bit(dut.m_axis_grant_tvalid) and not _bit(dut.m_axis_grant_tready):
            self.stall_cycles.append(cycle)
        while self.stall_cycles and self.stall_cycles[0] < cycle - GRANT_CHOICE_WINDOW:
            self.stall_cycles.popleft()

    def recent_stalls(self):
        return len(self.stall_cycles)

    @staticmethod
    def _remember(history, flow, cycle, value):
        values = history.setdefault(flow, deque())
        values.append((cycle, value))
        while values and values[0][0] < cycle - 4 * GRANT_CHOICE_WINDOW:
            values.popleft()

    def on_fb(self, desc, reason, cycle):
        if desc.kind in (FbType.RTS, FbType.RX_PROG) and desc.rsvd == 0 and \
                desc.flow < self.env.model.build.num_flows:
            state = self.entry(desc.flow)
            self._remember(self.past_granted, desc.flow, cycle, state.granted_end)
            self._remember(self.past_demand, desc.flow, cycle, state.demand_end)
        super().on_fb(desc, reason, cycle)

    def _recent(self, history, flow, cycle, current):
        values = {current}
        for when, value in history.get(flow, ()):
            if when >= cycle - GRANT_CHOICE_WINDOW - self.recent_stalls():
                values.add(value)
        return values

    def expect_teardown(self, flow):
        error = super().expect_teardown(flow)
        state = self.entry(flow)
        if not error:
            dut = self.env.dut
            if _bit(dut.m_axis_grant_tvalid):
                grant = GRANT_DESC.unpack(int(dut.m_axis_grant_tdata.value))
                if grant.flow == flow:
                    self.allowed_after_teardown[flow] = (grant.grant_end, grant.gen, grant.cls)
            state.teardown_cycle = self.env.cycle
        return error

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
            # The command's completion and the port are sampled on one edge
            if state.teardown_cycle is not None and cycle <= state.teardown_cycle + 1:
                self.late_grants_after_teardown += 1
                return
            self.error(f"grant for flow {flow} (gen {desc.gen}, end "
                       f"{desc.grant_end:#x}) after its RX_TEARDOWN or before RX_SETUP")
            return
        if state.gen is None or desc.gen != state.gen:
            self.error(f"grant for flow {flow}: gen {desc.gen}, learned {state.gen}")
        if desc.cls != state.cls:
            self.error(f"grant for flow {flow}: class {desc.cls}, set up in {state.cls}")

        # Start of the grant: granted_end at its choice
        bases = self._recent(self.past_granted, flow, cycle, state.granted_end)
        mtus = self.mtus(cycle)
        fits = [base for base in bases
                if 0 < (desc.grant_end - base) & OFFSET_MASK <= max(mtus)]
        if not fits:
            self.error(f"grant for flow {flow} to {desc.grant_end:#x}: no granted_end of the "
                       f"last {GRANT_CHOICE_WINDOW} cycles lies within one MTU below it "
                       f"(granted_end {state.granted_end:#x})")
            return
        base = max(fits, key=lambda value: (value - state.received_end) & OFFSET_MASK)
        if base != state.granted_end:
            self.late_base += 1
        length = (desc.grant_end - base) & OFFSET_MASK
        demands = self._recent(self.past_demand, flow, cycle, state.demand_end)
        if seq_gt(desc.grant_end, state.demand_end):
            self.error(f"grant for flow {flow}: end {desc.grant_end:#x} beyond demand "
                       f"{state.demand_end:#x}")
        elif length not in mtus and desc.grant_end not in demands:
            self.error(f"grant for flow {flow} of {length} bytes ends at {desc.grant_end:#x}, "
                       f"neither one MTU nor a demand end")
        outstanding = (base - state.received_end) & OFFSET_MASK
        if seq_gt(base, state.received_end) and outstanding >= self.grant_limit[state.cls]:
            self.error(f"grant for flow {flow} with {outstanding} bytes outstanding, limit "
                       f"{self.grant_limit[state.cls]}")

        # Spacing, less the cycles the port held the earlier grant back
        stalls = self.recent_stalls()
        if state.last_grant_cycle is not None:
            interval = self.interval_for(state.last_grant_cycle, cycle)
            spacing = ceil_div(state.last_grant_len * interval, FRAC)
            gap = cycle - state.last_grant_cycle
            held = getattr(state, "last_grant_stalls", 0)
            if gap + held < spacing:
                self.error(f"grants of flow {flow} {gap} cycles apart, last length "
                           f"{state.last_grant_len} needs {spacing} "
                           f"({held} stall cycles before it)")
        self._bucket_check(cycle, length)
        state.last_grant_cycle = cycle
        state.last_grant_len = length
        state.last_grant_stalls = stalls
        if state.first_grant is None:
            state.first_grant = cycle
        state.grants.append((cycle, desc.grant_end, length))
        self.grant_bytes += length
        self.grant_log.append((cycle, flow, length))
        state.granted_end = seq_max(state.granted_end, desc.grant_end)
        busy = sum(1 for entry in self.entries.values()
                   if entry.valid and entry.cls == state.cls and entry.outstanding() != 0)
        self.max_outstanding_senders[state.cls] = max(self.max_outstanding_senders[state.cls],
                                                      busy)
        if busy > SLOTS_PER_CLASS:
            self.error(f"{busy} senders of class {state.cls} hold granted, unreceived bytes")
        for listener in self.grant_listeners:
            listener(cycle, state, length)

    def _bucket_check(self, cycle, length):
        """Bytes over any span stay within DOWNLINK_BURST + rate x (span + stalls), with
        the burst in force at the start of the span, and a last grant above the depth of
        its test may exceed that by its excess."""
        # A span that starts at a grant the port held back is longer by its stalls
        before = self._bytes_sum * FRAC - self.refill(cycle - self.recent_stalls())
        if self._bucket_min is None or before < self._bucket_min:
            self._bucket_min = before
        limit = before + self.burst_at(cycle) * FRAC
        if self._bucket_limit is None or limit < self._bucket_limit:
            self._bucket_limit = limit
        self._bytes_sum += length
        after = self._bytes_sum * FRAC - self.refill(cycle)
        self.bucket_worst = max(self.bucket_worst, after - self._bucket_min)
        limit = self._bucket_limit + max(0, length - self.burst_floor(cycle)) * FRAC
        if after > limit:
            self.error(f"grants exceed the token bucket by {(after - limit) / FRAC:.1f} bytes")


class CreditLedger:
    """Credit granted to each sender generation against what it used.

    The credit granted is the unscheduled window, as the model opens it, and
    the grants that left m_axis_grant for the sender's receive entry with its
    generation. Every data decision of pull or hybrid mode must end within
    it, and so must FB.grant_end whenever a READ shows it. A decision that
    sender mode may have made is limited by the window instead and is only
    counted.
    """

    def __init__(self, env):
        self.env = env
        self.credit = {}  # (flow, gen) -> highest credited end
        self.sent = {}  # (flow, gen) -> highest end sent
        self.worst_margin = None
        self.checked = 0
        self.sender_mode = 0

    def raise_credit(self, flow, gen, end):
        key = (flow, gen)
        self.credit[key] = end if key not in self.credit else seq_max(self.credit[key], end)

    def note_window(self, flow):
        state = self.env.model.flow(flow)
        if state.valid:
            self.raise_credit(flow, state.gen, state.unsched_end)

    def on_data(self, flow, gen, end):
        key = (flow, gen)
        self.note_window(flow)
        credit = self.credit.get(key, 0)
        self.sent[key] = end if key not in self.sent else seq_max(self.sent[key], end)
        if Mode.SENDER in self.env.model.flow(flow).modes:
            self.sender_mode += 1
            return
        self.checked += 1
        margin = (credit - end) & OFFSET_MASK
        if seq_gt(end, credit):
            self.env.scoreboard.error(f"flow {flow} gen {gen}: sent to {end:#x}, beyond the "
                                      f"credit granted {credit:#x}")
            return
        self.worst_margin = margin if self.worst_margin is None else min(self.worst_margin,
                                                                         margin)

    def check_limit(self, flow, gen, grant_end, received):
        """Unused credit plus bytes in flight against the credit granted, from a READ."""
        key = (flow, gen)
        self.note_window(flow)
        credit = self.credit.get(key, 0)
        sent = self.sent.get(key, 0)
        unused = (grant_end - sent) & OFFSET_MASK if seq_gt(grant_end, sent) else 0
        in_flight = (sent - received) & OFFSET_MASK if seq_gt(sent, received) else 0
        granted = (credit - received) & OFFSET_MASK if seq_gt(credit, received) else 0
        if unused + in_flight > granted:
            self.env.scoreboard.error(
                f"flow {flow} gen {gen}: unused credit {unused} plus {in_flight} bytes in "
                f"flight exceed the {granted} bytes granted beyond the received end "
                f"(FB.grant_end {grant_end:#x}, credit {credit:#x})")
        return unused, in_flight, granted


class Loopback:
    """Datapath and network between the engine's sender and receiver sides.

    Sender flow s is received as flow peer[s]. A data decision arrives as an
    RX_PROG to its end, preceded by an RTS when the demand that the packet
    carries is new to the receiver. An RTS decision arrives as an RTS. A grant
    returns to the sender as a GRANT. Each direction keeps the order of its
    flow and takes a random delay.
    """

    def __init__(self, env, rx, ledger, peer, delay=(40, 120)):
        self.env = env
        self.rx = rx
        self.ledger = ledger
        self.peer = dict(peer)
        self.sender_of = {receiver: sender for sender, receiver in self.peer.items()}
        self.delay = delay
        self.rng = env.rng
        self.last_arrival = {}
        self.announced = {}  # (receiver flow, gen) -> demand already sent as an RTS
        self.captured = {}  # sender flow -> GRANT words held back by a test
        self.rts_decisions = 0
        self.rts_events = 0
        self.grant_events = 0
        self.grant_index = 0
        env.scoreboard.listeners.append(self.on_decision)
        env.cycle_hooks.append(self.on_cycle)

    def _deliver(self, key, word, delay=None):
        env = self.env
        when = env.cycle + (self.rng.randint(*self.delay) if delay is None else delay)
        when = max(when, self.last_arrival.get(key, 0) + 1)
        self.last_arrival[key] = when
        env.at(when, lambda: env.send_fb(word))

    def on_decision(self, dec, ts, state):
        receiver = self.peer.get(dec.flow)
        if receiver is None:
            return
        key = ("rx", receiver)
        if dec.kind == DecKind.RTS:
            self.rts_decisions += 1
            self._announce(receiver, dec.gen, dec.demand, key)
            return
        if dec.kind != DecKind.DATA:
            return
        end = seq_add(dec.seq, dec.len)
        self.ledger.on_data(dec.flow, dec.gen, end)
        self._announce(receiver, dec.gen, dec.demand, key)
        self._deliver(key, pack_fb(FbType.RX_PROG, receiver, gen=dec.gen, offset=end))

    def _announce(self, receiver, gen, demand, key):
        known = self.announced.get((receiver, gen))
        if known is not None and not seq_gt(demand, known):
            return
        self.announced[(receiver, gen)] = demand
        self.rts_events += 1
        self._deliver(key, pack_fb(FbType.RTS, receiver, gen=gen, offset=demand))

    def on_cycle(self, cycle):
        grants = self.env.grants
        while self.grant_index < len(grants):
            _, desc = grants[self.grant_index]
            self.grant_index += 1
            sender = self.sender_of.get(desc.flow)
            if sender is None:
                continue
            self.ledger.raise_credit(sender, desc.gen, desc.grant_end)
            word = pack_fb(FbType.GRANT, sender, gen=desc.gen, offset=desc.grant_end)
            if sender in self.captured and not self.captured[sender]:
                self.captured[sender].append(word)
                continue
            self.grant_events += 1
            self._deliver(("tx", sender), word)

    def capture(self, sender):
        """Hold back the next grant for a sender until release()."""
        self.captured[sender] = []

    def release(self, sender, delay=None):
        words = self.captured.pop(sender, [])
        for word in words:
            self.grant_events += 1
            self._deliver(("tx", sender), word, delay)
        return len(words)


def drop_log(env, flow, kind):
    """Model verdicts for s_axis_fb events of one flow and kind: (cycle, reason, gen)."""
    log = []
    env.fb_listeners.append(lambda desc, reason, cycle: log.append(
        (cycle, Drop(reason), desc.gen)) if desc.flow == flow and desc.kind == kind else None)
    return log
