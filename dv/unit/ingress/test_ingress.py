"""Unit tests of event ingress: issue order, event time, issue bound, the internal share and the
receive and probe places."""

import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from tb.desc import FbType, Struct, pack_fb, pack_req

CLOCK_NS = 10
NUM_FLOWS = 16384
EXT_FLOWS = NUM_FLOWS // 2  # feedback and requests name flows below, internal events above
ISSUE_BOUND = 6  # cycles from transfer (or acceptance) to issue
SHARE = 8  # internal events keep one issue slot in this many under load
REPEAT = 0.25
BANKS = 16
FB_ROOM = 16  # FB write-buffer entries per bank
ROOM_W = 5
WRITE_AFTER = 11  # issue to the earliest RAM write of the event's result
DRAIN_LEVEL = 4  # buffered FB writes that keep the transmit pops from a bank
DENY_LIMIT = 32  # cycles a bank is kept from the pops before the ports space their events
WAIT_WEIGHT = 4  # a cycle in which pops wait counts this many
SPACING = 3  # cycles between events taken while spacing

RX_PLACES = 17  # receive beats and commands held from transfer to the grant scheduler
PROBE_PLACES = 4  # PROBE_ACK beats held from transfer to the path selector

EV_ACK, EV_POST, EV_RTO = 1, 5, 10
INTERNAL_OPS = {1: 6, 3: 8, 4: 9}  # command op to event kind
RX_OPS = {5: 2, 6: 3}  # receive command op to receive event kind
RX_RTS = 0

CMD_ARGS = [("rate", 32), ("dest", 16), ("path", 4), ("policy", 2), ("cls", 3), ("mode", 2)]
CMD = Struct("rcc_cmd_t", CMD_ARGS + [("flow", 16), ("op", 3)])
EVT = Struct("rcc_fb_evt_t", [("t_in", 64)] + CMD_ARGS + [
    ("qdepth", 16), ("ts_echo", 64), ("offset", 32), ("flow", 16), ("gen", 8),
    ("path_evt", 4), ("ecn", 1), ("cnp", 1), ("kind", 4)])
RX_EVT = Struct("rcc_rx_evt_t", [("cls", 3), ("offset", 32), ("flow", 16), ("gen", 8), ("kind", 2)])
PROBE = Struct("rcc_probe_ack_t", [("dest", 16), ("path", 4)])


def bank_of(flow):
    return (flow ^ (flow >> 4) ^ (flow >> 8) ^ (flow >> 12)) & 0xF


class IngressModel:
    """Expected issue order: per flow, external events in transfer order (the
    feedback port first within a cycle) and internal events in acceptance
    order. Each event carries the cycle it was taken."""

    def __init__(self):
        self.pending = defaultdict(deque)  # (flow, internal) -> deque of (key, t_in)
        self.rx = deque()
        self.rx_cmd = deque()  # receive commands, in order among themselves
        self.probe = deque()
        self.errors = []
        self.issued = 0
        self.worst = 0
        self.bound = True

    def take(self, flow, internal, key, t_in):
        self.pending[(flow, internal)].append((key, t_in))

    def issue(self, evt, now):
        internal = evt.kind not in (EV_ACK, EV_POST)
        if evt.kind == EV_RTO:
            key = ("rto", evt.ts_echo & 0xFFFFFFFF)
        elif internal:
            key = ("cmd", evt.rate)
        else:
            key = ("ext", evt.offset)
        queue = self.pending[(evt.flow, internal)]
        if not queue:
            self.errors.append(f"cycle {now}: flow {evt.flow} issued {key} that was never taken")
            return internal
        want, t_in = queue[0]
        if want != key:
            self.errors.append(f"cycle {now}: flow {evt.flow} issued {key}, expected {want}")
            return internal
        queue.popleft()
        if evt.t_in != t_in:
            self.errors.append(f"cycle {now}: {key} of flow {evt.flow} has t_in {evt.t_in}, "
                               f"taken at {t_in}")
        latency = now - t_in
        self.worst = max(self.worst, latency)
        if latency > ISSUE_BOUND and self.bound:
            self.errors.append(f"cycle {now}: {key} of flow {evt.flow} issued {latency} cycles "
                               "after it was taken")
        self.issued += 1
        return internal

    def left(self):
        return sum(len(queue) for queue in self.pending.values())


class Bench:
    """Drives every source of ingress and a transmit side that reads one bank a cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = IngressModel()
        self.seq = 0
        self.last_flow = 0
        self.fb_on = False
        self.req_on = False
        self.cmd_on = False
        self.rto_on = False
        self.rts_share = 0.0
        self.probe_share = 0.0
        self.rx_cmd_share = 0.0  # commands that go to the receive side
        self.rx_ready = 1.0
        self.probe_ready = 1.0
        self.rx_places = 0  # places held at the start of the cycle, counted at the unit's ports
        self.probe_places = 0
        self.rx_cmd_waited = False
        self.rule_errors = 0
        self.fb_ready_cycles = 0
        self.req_taken = 0
        self.fb_beat = None
        self.req_beat = None
        self.cmd = None
        self.rto = None
        self.tx_read = None
        self.one_bank = None  # feedback flows all of this bank, none repeated
        self.held = [[] for _ in range(BANKS)]  # issue cycles of the room each bank has given
        self.last_now = 0
        self.force_drain = 0  # banks whose FB write buffer the bench keeps filling
        self.pop_wait = 0  # pops wait in every cycle
        self.holds = []  # transmit hold of each cycle
        self.issues = []  # (cycle, internal, flow)
        self.fb_taken = 0
        self.cycles = 0

    def next_seq(self):
        self.seq = (self.seq + 1) & 0xFFFFFFFF
        return self.seq

    def ext_flow(self):
        if self.one_bank is not None:
            while True:
                self.last_flow = (self.last_flow + 1) % EXT_FLOWS
                if bank_of(self.last_flow) == self.one_bank:
                    return self.last_flow
        if self.rng.random() >= REPEAT:
            self.last_flow = self.rng.randrange(EXT_FLOWS)
        return self.last_flow

    def new_fb(self):
        flow = self.ext_flow()
        key = self.next_seq()
        draw = self.rng.random()
        if draw < self.rts_share:
            return (flow, None, key, pack_fb(FbType.RTS, flow, offset=key))
        if draw < self.rts_share + self.probe_share:
            dest, path = self.rng.randrange(4096), self.rng.randrange(16)
            return (flow, "probe", (dest, path), pack_fb(FbType.PROBE_ACK, 0, dest=dest, path=path))
        return (flow, ("ext", key), key, pack_fb(FbType.ACK, flow, offset=key))

    def new_req(self):
        flow = self.ext_flow()
        key = self.next_seq()
        return (flow, ("ext", key), key, pack_req(flow, 0, key))

    def new_cmd(self):
        flow = self.rng.randrange(EXT_FLOWS, NUM_FLOWS)
        key = self.next_seq()
        if self.rng.random() < self.rx_cmd_share:
            op = self.rng.choice(sorted(RX_OPS))
            cls = self.rng.randrange(8)
            return (flow, ("rx", RX_OPS[op], cls), CMD.pack(rate=key, flow=flow, op=op, cls=cls))
        op = self.rng.choice(sorted(INTERNAL_OPS))
        return (flow, ("cmd", key), CMD.pack(rate=key, flow=flow, op=op))

    def new_rto(self):
        flow = self.rng.randrange(EXT_FLOWS, NUM_FLOWS)
        return (flow, ("rto", self.next_seq()))

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.port_enable_i.value = 1
        for name in ("s_axis_fb_tvalid", "s_axis_req_tvalid", "cmd_valid_i", "rto_valid_i"):
            getattr(dut, name).value = 0
        dut.s_axis_fb_tdata.value = 0
        dut.s_axis_req_tdata.value = 0
        dut.cmd_i.value = 0
        dut.rto_flow_i.value = 0
        dut.rto_deadline_i.value = 0
        dut.bank_block_i.value = 0
        dut.fb_room_i.value = self.room_word()
        dut.drain_hold_i.value = 0
        dut.pop_wait_i.value = 0
        dut.rx_ready_i.value = 1
        dut.probe_ready_i.value = 1
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            # Inputs for this cycle
            full = sum(1 << bank for bank in range(BANKS) if len(self.held[bank]) >= FB_ROOM)
            dut.bank_block_i.value = full | (0 if self.tx_read is None else 1 << self.tx_read)
            dut.fb_room_i.value = self.room_word()
            dut.drain_hold_i.value = self.drain_word()
            dut.pop_wait_i.value = self.pop_wait
            if self.fb_beat is None and self.fb_on:
                self.fb_beat = self.new_fb()
            if self.req_beat is None and self.req_on:
                self.req_beat = self.new_req()
            if self.cmd is None and self.cmd_on:
                self.cmd = self.new_cmd()
            if self.rto is None and self.rto_on:
                self.rto = self.new_rto()
            dut.s_axis_fb_tvalid.value = int(self.fb_beat is not None)
            if self.fb_beat is not None:
                dut.s_axis_fb_tdata.value = self.fb_beat[3]
            dut.s_axis_req_tvalid.value = int(self.req_beat is not None)
            if self.req_beat is not None:
                dut.s_axis_req_tdata.value = self.req_beat[3]
            dut.cmd_valid_i.value = int(self.cmd is not None)
            if self.cmd is not None:
                dut.cmd_i.value = self.cmd[2]
            dut.rto_valid_i.value = int(self.rto is not None)
            if self.rto is not None:
                dut.rto_flow_i.value = self.rto[0]
                dut.rto_deadline_i.value = self.rto[1][1]
            rx_ready = int(self.rng.random() < self.rx_ready)
            dut.rx_ready_i.value = rx_ready
            probe_ready = int(self.rng.random() < self.probe_ready)
            dut.probe_ready_i.value = probe_ready
            await Timer(1, unit="ns")

            # What the next edge takes
            now = int(dut.now_o.value)
            self.cycles += 1
            fb_ready = int(dut.s_axis_fb_tready.value)
            self.check_rule(now, fb_ready)
            if fb_ready:
                self.fb_ready_cycles += 1
            if self.fb_beat is not None and fb_ready:
                flow, key, offset, _ = self.fb_beat
                if key is None:
                    self.model.rx.append((flow, offset))
                    self.rx_places += 1
                elif key == "probe":
                    self.model.probe.append(offset)
                    self.probe_places += 1
                else:
                    self.model.take(flow, False, key, now)
                self.fb_taken += 1
                self.fb_beat = None
            if self.req_beat is not None and int(dut.s_axis_req_tready.value):
                flow, key, _, _ = self.req_beat
                self.model.take(flow, False, key, now)
                self.req_taken += 1
                self.req_beat = None
            self.rx_cmd_waited = False
            if self.cmd is not None and self.cmd[1][0] == "rx":
                if int(dut.cmd_ready_o.value):
                    self.model.rx_cmd.append((self.cmd[0], self.cmd[1][1], self.cmd[1][2]))
                    self.rx_places += 1
                    self.cmd = None
                else:
                    self.rx_cmd_waited = True
            if self.cmd is not None and int(dut.cmd_ready_o.value):
                self.model.take(self.cmd[0], True, self.cmd[1], now)
                self.cmd = None
            if self.rto is not None and int(dut.rto_ready_o.value):
                self.model.take(self.rto[0], True, self.rto[1], now)
                self.rto = None
            issue_bank = None
            if int(dut.issue_valid_o.value):
                evt = EVT.unpack(dut.issue_evt_o.value)
                internal = self.model.issue(evt, now)
                self.issues.append((now, internal, evt.flow))
                issue_bank = bank_of(evt.flow)
            self.update_room(now, issue_bank)
            if int(dut.rx_valid_o.value) and rx_ready:
                self.rx_places -= 1
                rx = RX_EVT.unpack(dut.rx_evt_o.value)
                if rx.kind in RX_OPS.values():
                    if not self.model.rx_cmd:
                        self.model.errors.append(f"cycle {now}: receive command {rx} never sent")
                    elif (rx.flow, rx.kind, rx.cls) != self.model.rx_cmd[0]:
                        self.model.errors.append(f"cycle {now}: receive command {rx}, expected "
                                                 f"{self.model.rx_cmd[0]}")
                    else:
                        self.model.rx_cmd.popleft()
                elif not self.model.rx:
                    self.model.errors.append(f"cycle {now}: receive event of flow {rx.flow} "
                                             "never sent")
                else:
                    flow, offset = self.model.rx.popleft()
                    if (rx.kind, rx.flow, rx.offset) != (RX_RTS, flow, offset):
                        self.model.errors.append(f"cycle {now}: receive event {rx}, expected "
                                                 f"RTS of flow {flow} at {offset}")
            if int(dut.probe_valid_o.value) and probe_ready:
                self.probe_places -= 1
                probe = PROBE.unpack(dut.probe_o.value)
                if not self.model.probe:
                    self.model.errors.append(f"cycle {now}: PROBE_ACK {probe} never sent")
                elif (probe.dest, probe.path) != self.model.probe.popleft():
                    self.model.errors.append(f"cycle {now}: PROBE_ACK {probe} out of order")

            # The transmit side pops outside the held banks and reads next cycle
            hold = int(dut.tx_bank_hold_o.value)
            self.holds.append((now, hold, int(dut.s_axis_fb_tready.value)))
            free = [bank for bank in range(BANKS) if not (hold >> bank) & 1]
            self.tx_read = self.rng.choice(free) if free else None

    def check_rule(self, now, fb_ready):
        """s_axis_fb takes a beat only in a cycle that starts with a free receive place and a free
        probe place, and never in the cycle after one in which a receive command waited."""
        broken = None
        if fb_ready and self.rx_places >= RX_PLACES:
            broken = f"{self.rx_places} receive places held"
        elif fb_ready and self.probe_places >= PROBE_PLACES:
            broken = f"{self.probe_places} probe places held"
        elif fb_ready and self.rx_cmd_waited:
            broken = "a receive command waited in the cycle before"
        if broken:
            self.rule_errors += 1
            if self.rule_errors <= 5:
                self.model.errors.append(f"cycle {now}: s_axis_fb_tready high with {broken}")

    def room_word(self):
        return sum((FB_ROOM - len(held)) << (ROOM_W * bank) for bank, held in enumerate(self.held))

    def drain_word(self):
        word = self.force_drain
        for bank, held in enumerate(self.held):
            if sum(1 for cycle in held if self.last_now - cycle >= WRITE_AFTER) >= DRAIN_LEVEL:
                word |= 1 << bank
        return word

    def update_room(self, now, issue_bank):
        """Every issue takes FB write room in its bank, given back by a RAM
        write in a later cycle without a read of that bank."""
        self.last_now = now
        for bank, held in enumerate(self.held):
            read = bank in (issue_bank, self.tx_read)
            if held and not read and now - held[0] >= WRITE_AFTER:
                held.pop(0)
        if issue_bank is not None:
            self.held[issue_bank].append(now)

    async def cycles_wait(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def drain(self):
        self.fb_on = self.req_on = self.cmd_on = self.rto_on = False
        self.rx_ready = self.probe_ready = 1.0
        await self.cycles_wait(100)

    def check(self):
        errors = self.model.errors
        if self.model.left():
            errors.append(f"{self.model.left()} events taken but never issued")
        if self.model.rx or self.model.rx_cmd:
            errors.append(f"{len(self.model.rx) + len(self.model.rx_cmd)} receive events never "
                          "delivered")
        if self.model.probe:
            errors.append(f"{len(self.model.probe)} PROBE_ACKs never delivered")
        if self.rule_errors:
            errors.append(f"{self.rule_errors} cycles broke the receive and probe place rule")
        for line in errors[:20]:
            self.dut._log.error(line)
        assert not errors, f"{len(errors)} errors"


def share_counts(issues, start, end):
    """External and internal issues in cycles [start, end), and the number of
    external issues between two internal ones."""
    window = [internal for cycle, internal, _ in issues if start <= cycle < end]
    internal = sum(window)
    external = len(window) - internal
    gaps = []
    run = None
    for is_internal in window:
        if is_internal:
            if run is not None:
                gaps.append(run)
            run = 0
        elif run is not None:
            run += 1
    return external, internal, gaps


@cocotb.test()
async def test_internal_share(dut):
    """Feedback every cycle while commands and RTO checks always wait: feedback keeps 7 of 8 slots."""
    bench = Bench(dut, seed=11)
    await bench.start()
    bench.fb_on = True
    await bench.cycles_wait(200)
    bench.cmd_on = bench.rto_on = True
    await bench.cycles_wait(64)
    start = int(dut.now_o.value)
    measure = 64 * 100
    await bench.cycles_wait(measure)
    end = int(dut.now_o.value)
    external, internal, gaps = share_counts(bench.issues, start, end)
    issued = external + internal
    dut._log.info(f"FIGURE ingress_share external {external} internal {internal} in {end - start} "
                  f"cycles, external issues between internal ones {min(gaps, default=0)} to "
                  f"{max(gaps, default=0)}")
    # An internal event can meet a transmit read in the cycle after it joins
    # and move by a slot, and one can take a slot that the ports leave free
    # while tready is low, which shortens the gap before it.
    if any(gap < SHARE - 4 or gap > SHARE - 1 + 2 for gap in gaps):
        bench.model.errors.append(f"{min(gaps)} to {max(gaps)} external issues between internal "
                                  f"ones, expected {SHARE - 1}")
    if internal < issued // SHARE - 1 or internal > issued // SHARE + 1:
        bench.model.errors.append(f"internal events took {internal} of {issued} issues, "
                                  f"expected one in {SHARE}")
    if issued < 0.95 * (end - start):
        bench.model.errors.append(f"{issued} issues in {end - start} cycles")

    # With the ports idle, internal events take every slot
    bench.fb_on = False
    await bench.cycles_wait(20)
    start = int(dut.now_o.value)
    await bench.cycles_wait(500)
    end = int(dut.now_o.value)
    external, internal, _ = share_counts(bench.issues, start, end)
    dut._log.info(f"FIGURE ingress_idle_ports internal {internal} in {end - start} cycles")
    if external or internal < 0.9 * (end - start):
        bench.model.errors.append(f"idle ports: internal events took {internal} of "
                                  f"{end - start} slots, feedback {external}")
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_both_ports_and_commands(dut):
    """Both ports and both internal sources busy, transmit reads every cycle: order, time and bound."""
    bench = Bench(dut, seed=12)
    await bench.start()
    bench.fb_on = bench.req_on = bench.cmd_on = bench.rto_on = True
    bench.rts_share = 0.1
    await bench.cycles_wait(20000)
    await bench.drain()
    dut._log.info(f"FIGURE ingress_both_ports issued {bench.model.issued}, "
                  f"worst wait {bench.model.worst} cycles")
    bench.check()


@cocotb.test()
async def test_feedback_rate(dut):
    """Feedback alone every cycle, 25% repeats, transmit reads every cycle: rate and bound."""
    bench = Bench(dut, seed=13)
    await bench.start()
    bench.fb_on = True
    await bench.cycles_wait(100)
    taken0, cycles0 = bench.fb_taken, bench.cycles
    await bench.cycles_wait(20000)
    rate = (bench.fb_taken - taken0) / (bench.cycles - cycles0)
    back_to_back = sum(1 for (c0, _, f0), (c1, _, f1) in zip(bench.issues, bench.issues[1:])
                       if c1 == c0 + 1 and f1 == f0)
    dut._log.info(f"FIGURE ingress_fb_rate {rate:.4f}, worst wait {bench.model.worst} cycles, "
                  f"{back_to_back} issues right after one of the same flow")
    if not back_to_back:
        bench.model.errors.append("no event issued in the cycle after one of its own flow")
    if rate < 0.98:
        bench.model.errors.append(f"feedback taken at {rate:.4f} per cycle, below 0.98")
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_receive_backpressure(dut):
    """RTS, PROBE_ACK and receive commands while the receive side and the path selector take
    their events at random: order, event time and the issue bound of every event behind them."""
    bench = Bench(dut, seed=14)
    await bench.start()
    bench.fb_on = bench.req_on = bench.cmd_on = True
    bench.rts_share = 0.2
    bench.probe_share = 0.1
    bench.rx_cmd_share = 0.3
    bench.rx_ready = 0.3
    bench.probe_ready = 0.3
    await bench.cycles_wait(5000)
    await bench.drain()
    dut._log.info(f"FIGURE ingress_receive_backpressure issued {bench.model.issued}, "
                  f"worst wait {bench.model.worst} cycles")
    bench.check()


@cocotb.test()
async def test_one_bank_run(dut):
    """Feedback of distinct flows of one bank every cycle, transmit reads every cycle: the bank
    takes one such event every two cycles, and tready keeps every taken event in its bound."""
    bench = Bench(dut, seed=15)
    bench.one_bank = 5
    await bench.start()
    bench.fb_on = True
    await bench.cycles_wait(100)
    taken0, cycles0 = bench.fb_taken, bench.cycles
    await bench.cycles_wait(4000)
    rate = (bench.fb_taken - taken0) / (bench.cycles - cycles0)
    dut._log.info(f"FIGURE ingress_one_bank_rate {rate:.4f}, worst wait {bench.model.worst} cycles")
    if rate < 0.3:
        bench.model.errors.append(f"feedback of one bank taken at {rate:.4f} per cycle")
    await bench.drain()
    bench.check()


def hold_runs(holds, bank):
    """Longest run of cycles with the bank held, and the cycles it was free."""
    longest, held, free = 0, 0, 0
    for _, hold, _ in holds:
        if (hold >> bank) & 1:
            held += 1
            longest = max(longest, held)
        else:
            free += 1
            held = 0
    return longest, free


@cocotb.test()
async def test_transmit_share(dut):
    """Feedback of distinct flows of one bank every cycle: the bank is held for at most 32
    cycles in a row, or 8 while pops wait, before the ports take one beat every three cycles
    for 64 cycles, so that waiting pops get at least a quarter of the bank's cycles."""
    bench = Bench(dut, seed=16)
    bench.one_bank = 5
    await bench.start()
    bench.fb_on = True
    for wait in (0, 1):
        bench.pop_wait = wait
        await bench.cycles_wait(100)
        start, taken0 = len(bench.holds), bench.fb_taken
        await bench.cycles_wait(2000)
        window = bench.holds[start:start + 2000]
        longest, free = hold_runs(window, 5)
        rate = (bench.fb_taken - taken0) / len(window)
        taken = [cycle for cycle, (_, _, ready) in enumerate(window) if ready]
        dut._log.info(f"FIGURE ingress_share_pops_waiting_{wait} bank free {free} of "
                      f"{len(window)} cycles, longest hold {longest}, feedback {rate:.4f} "
                      f"per cycle")
        limit = DENY_LIMIT // (WAIT_WEIGHT if wait else 1) + SPACING + 1
        if longest > limit or (wait and free < len(window) // 4):
            bench.model.errors.append(f"pops waiting {wait}: bank 5 free in {free} of "
                                      f"{len(window)} cycles, held up to {longest} in a row")
    bench.pop_wait = 0
    await bench.drain()
    dut._log.info(f"FIGURE ingress_share_worst_wait {bench.model.worst} cycles")
    bench.check()


@cocotb.test()
async def test_receive_places(dut):
    """With the receive side stopped, s_axis_fb takes exactly 17 RTS beats and then nothing,
    while requests go on within their bound. A receive command waits until the receive side
    takes an event, and the port stays closed meanwhile. The same for 4 PROBE_ACKs."""
    bench = Bench(dut, seed=17)
    await bench.start()
    bench.rx_ready = 0.0
    bench.rts_share = 1.0
    bench.fb_on = bench.req_on = True
    await bench.cycles_wait(300)
    taken, req0 = bench.fb_taken, bench.req_taken
    await bench.cycles_wait(200)
    req_rate = (bench.req_taken - req0) / 200
    dut._log.info(f"FIGURE ingress_receive_places {taken} RTS taken with the receive side "
                  f"stopped, requests {req_rate:.3f} per cycle meanwhile")
    if taken != RX_PLACES or bench.fb_taken != taken:
        bench.model.errors.append(f"{bench.fb_taken} RTS taken with the receive side stopped, "
                                  f"expected {RX_PLACES}")
    if req_rate < 0.95:
        bench.model.errors.append(f"requests taken at {req_rate:.3f} per cycle beside a stopped "
                                  "receive side")

    # A receive command behind full places goes once the receive side takes one event
    bench.rx_cmd_share = 1.0
    bench.cmd_on = True
    await bench.cycles_wait(100)
    if bench.model.rx_cmd:
        bench.model.errors.append("receive command taken with every place held")
    bench.cmd_on = False
    bench.rx_ready = 1.0
    await bench.cycles_wait(100)
    bench.rx_ready = 0.0
    await bench.cycles_wait(100)
    if bench.cmd is not None:
        bench.model.errors.append("receive command still waiting after the places were freed")

    # PROBE_ACK beats alone
    bench.fb_on = False
    bench.rx_ready = 1.0
    await bench.cycles_wait(50)
    bench.rts_share, bench.probe_share = 0.0, 1.0
    bench.probe_ready = 0.0
    start = bench.fb_taken
    bench.fb_on = True
    await bench.cycles_wait(200)
    taken = bench.fb_taken - start
    dut._log.info(f"FIGURE ingress_probe_places {taken} PROBE_ACKs taken with the path selector "
                  "stopped")
    if taken != PROBE_PLACES:
        bench.model.errors.append(f"{taken} PROBE_ACKs taken with the path selector stopped, "
                                  f"expected {PROBE_PLACES}")

    # Both kinds at one per cycle with their outputs free
    bench.probe_ready = 1.0
    bench.rts_share, bench.probe_share = 0.5, 0.5
    await bench.cycles_wait(100)
    start, cycles0 = bench.fb_taken, bench.cycles
    await bench.cycles_wait(1000)
    rate = (bench.fb_taken - start) / (bench.cycles - cycles0)
    dut._log.info(f"FIGURE ingress_receive_probe_rate {rate:.4f}")
    if rate < 0.98:
        bench.model.errors.append(f"RTS and PROBE_ACK taken at {rate:.4f} per cycle with their "
                                  "outputs free")
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_receive_stall_bound(dut):
    """Every source busy, a fifth of the feedback RTS and a tenth PROBE_ACK, while the receive
    side and the path selector stop for up to 400 cycles at a time: every event keeps its issue
    bound and the request port keeps taking beats during each stop."""
    bench = Bench(dut, seed=18)
    await bench.start()
    bench.fb_on = bench.req_on = bench.cmd_on = bench.rto_on = True
    bench.rts_share = 0.2
    bench.probe_share = 0.1
    bench.rx_cmd_share = 0.2
    worst_req = 1.0
    for round_index in range(12):
        stop = bench.rng.randrange(100, 401)
        bench.rx_ready = 0.0 if round_index % 3 != 2 else 1.0
        bench.probe_ready = 0.0 if round_index % 3 != 1 else 1.0
        req0, cycles0 = bench.req_taken, bench.cycles
        await bench.cycles_wait(stop)
        worst_req = min(worst_req, (bench.req_taken - req0) / (bench.cycles - cycles0))
        bench.rx_ready = bench.probe_ready = 0.5
        await bench.cycles_wait(bench.rng.randrange(20, 200))
    await bench.drain()
    dut._log.info(f"FIGURE ingress_receive_stall issued {bench.model.issued}, worst wait "
                  f"{bench.model.worst} cycles, requests at least {worst_req:.3f} per cycle "
                  "during a stop")
    if worst_req < 0.3:
        bench.model.errors.append(f"requests taken at {worst_req:.3f} per cycle during a stop")
    bench.check()


@cocotb.test()
async def test_probe_stall_bound(dut):
    """ACKs, POSTs and a tenth PROBE_ACK while the path selector stops for 100 to 400 cycles at
    a time, as a run of samples makes it: every event keeps its issue bound."""
    bench = Bench(dut, seed=19)
    await bench.start()
    bench.fb_on = bench.req_on = True
    bench.probe_share = 0.1
    for _ in range(8):
        bench.probe_ready = 0.0
        await bench.cycles_wait(bench.rng.randrange(100, 401))
        bench.probe_ready = 0.5
        await bench.cycles_wait(bench.rng.randrange(20, 200))
    await bench.drain()
    dut._log.info(f"FIGURE ingress_probe_stall issued {bench.model.issued}, worst wait "
                  f"{bench.model.worst} cycles")
    bench.check()
