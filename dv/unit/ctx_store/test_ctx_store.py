import os
import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

# BUILD AND TIMING
NUM_FLOWS = 1024  # test build
BANKS = 16
ROWS = NUM_FLOWS // BANKS
STAMP_W = 20
HAZARD = 1  # cycles between two events of one flow: results are forwarded
READ_LATENCY = 2  # transmit read request to data, and event issue to data
WRITE_DELAY = 10  # event issue to its FB write
EFFECT_DELAY = WRITE_DELAY + 1  # event issue to wake, response, drop and latency
INGRESS_WAIT = 6  # most cycles from transfer to issue
LATENCY_BOUND = 16  # transfer to FB write
FB_RESERVATIONS = 16  # FB write reservations of a bank
FB_DRAIN_LEVEL = 4  # buffered FB writes of a bank that keep transmit reads off it
TX_PLACES = 6  # TX writes of a bank in the buffer at most
ROOM_W = 5  # bits of a bank's room count
RECIP_BOUND = Fraction(1, 1 << 16)
STAMP_MASK = (1 << STAMP_W) - 1
SAMPLE_MAX = (1 << 24) - 1

MODE_CLASS, MODE_PULL, MODE_SENDER, MODE_HYBRID = 0, 1, 2, 3
EV_ACK, EV_NACK, EV_GRANT, EV_CNP, EV_POST = 1, 2, 3, 4, 5
EV_SETUP, EV_TEARDOWN, EV_MODIFY, EV_READ, EV_RTO = 6, 7, 8, 9, 10
COMMANDS = (EV_SETUP, EV_TEARDOWN, EV_MODIFY, EV_READ)
EXTERNAL = (EV_ACK, EV_NACK, EV_GRANT, EV_CNP, EV_POST)
DROP_INVALID, DROP_GEN, DROP_RANGE, DROP_DUP, DROP_UNSUP = 5, 6, 7, 8, 9
TIMER_REFRESH, TIMER_DISARM, TIMER_REARM = 0, 1, 2
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1


# PACKED STRUCTS
class Struct:
    def __init__(self, fields):
        self.width = sum(width for _, width in fields)
        self.pos = {}
        low = self.width
        for name, width in fields:
            low -= width
            self.pos[name] = (low, width)

    def pack(self, values):
        word = 0
        for name, value in values.items():
            low, width = self.pos[name]
            assert 0 <= value < (1 << width), f"{name}={value:#x} exceeds {width} bits"
            word |= value << low
        return word

    def unpack(self, word):
        return {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in self.pos.items()}


FB = Struct([("rts_cnt", 4), ("interval", 40), ("last_prog", 32), ("rto", 32), ("rttvar", 32), ("srtt", 32),
             ("last_dec", 32), ("window", 32), ("rate", 32), ("rewind_cnt", 4),
             ("rewind_off", 32), ("unsched_end", 32), ("post_end", 32), ("grant_end", 32),
             ("snd_una", 32), ("path", 4), ("policy", 2), ("dest", 16), ("cls", 3), ("mode", 2),
             ("gen", 8), ("valid", 1)])
TX = Struct([("rts_cnt", 4), ("idle_since", 32), ("rewind_cnt", 4), ("last_send", 32), ("path", 4),
             ("last_len", 14), ("elig_frac", 24), ("elig", 32), ("demand_sent", 32),
             ("snd_max", 32), ("snd_nxt", 32), ("busy", 1), ("gen", 8)])
EVT = Struct([("t_in", 64), ("rate", 32), ("dest", 16), ("apath", 4), ("policy", 2), ("acls", 3),
              ("mode", 2), ("qdepth", 16), ("ts_echo", 64), ("offset", 32), ("flow", 16),
              ("gen", 8), ("path", 4), ("ecn", 1), ("cnp", 1), ("kind", 4)])
RSP = Struct([("tx", TX.width), ("fb", FB.width), ("gen", 8), ("error", 1)])
WAKE = Struct([("flow", 16), ("cls", 3), ("restart", 1)])
CLS = Struct([("rto_max", 32), ("rto_min", 32), ("window_max", 32), ("rate_max", 32),
              ("rate_min", 32), ("ai_window", 16), ("ai_rate", 32), ("md_shift", 4),
              ("target_delay", 32), ("max_lag", 32), ("bdp", 32), ("quantum", 16), ("policy", 2),
              ("mode", 2)])
assert CLS.width == 328
assert FB.width == 468 and TX.width == 251 and EVT.width == 269


def bank_of(flow):
    return (flow ^ (flow >> 4) ^ (flow >> 8) ^ (flow >> 12)) & 0xF


def seq_gt(a, b):
    diff = (a - b) & MASK32
    return diff != 0 and not diff >> 31


def setup_gen(gen, tx_gen):
    """Generation of a SETUP: plus one, or plus two where plus one is TX.gen."""
    ahead = (gen + 1) & 0xFF
    return (gen + 2) & 0xFF if ahead == tx_gen else ahead


def seq_max(a, b):
    return a if seq_gt(a, b) else b


def exact_interval(rate):
    return Fraction(1 << 48, rate)


# REFERENCE MODEL
class Model:
    """FB and TX tables with the event rules of the feedback pipeline.

    FB holds every event applied so far in issue order, which is what the
    next event of the flow must see. The testbench keeps the FB that the
    transmit reads see, which lags by the write delay.
    """

    def __init__(self, cls_cfg, mtu):
        self.cls_cfg = cls_cfg
        self.mtu = mtu
        self.fb = {}
        self.tx = {}
        self.timer_stats = {"rto_rewind": 0, "rto_resend": 0, "rto_early": 0, "rto_idle": 0,
                            "rto_disarm": 0, "refresh": 0}
        self.stats = {"decrease": 0, "held": 0, "increase": 0, "samples": 0, "first": 0,
                      "no_sample": 0, "rate_floor": 0, "rate_ceiling": 0, "window_floor": 0,
                      "window_ceiling": 0}
        self.setup_skips = 0  # SETUPs that skipped the generation of the TX word
        self.restarts = {"raised": 0, "kept": 0}  # wakes of increasing ACKs

    def get_fb(self, flow):
        return dict(self.fb.get(flow, {name: 0 for name in FB.pos}))

    def get_tx(self, flow):
        return self.tx.get(flow, 0)

    def effective_mode(self, mode, cls):
        if mode != MODE_CLASS:
            return mode
        class_mode = self.cls_cfg[cls]["mode"]
        return MODE_PULL if class_mode == MODE_CLASS else class_mode

    @staticmethod
    def rtt_sample(time, ts_echo):
        diff = (time - ts_echo) & MASK64
        return None if diff >> 63 else min(diff, SAMPLE_MAX)

    def delay_estimate(self, new, sample):
        cfg = self.cls_cfg[new["cls"]]
        srtt, rttvar = new["srtt"], new["rttvar"]
        if srtt == 0:
            srtt, rttvar = 8 * sample, 2 * sample
            self.stats["first"] += 1
        else:
            srtt = (srtt - (srtt >> 3) + sample) & MASK32
            rttvar = (rttvar - (rttvar >> 2) + abs(sample - (srtt >> 3))) & MASK32
        new["srtt"], new["rttvar"] = srtt, rttvar
        new["rto"] = min(max((srtt >> 3) + rttvar, cfg["rto_min"]), cfg["rto_max"])
        self.stats["samples"] += 1

    def effective_rto(self, fb):
        cfg = self.cls_cfg[fb["cls"]]
        return min(max(fb["rto"], cfg["rto_min"]), cfg["rto_max"])

    def rto_check(self, ev, fb, tx, new, out, stamp):
        """RTO check: rewind or RTS resend when the flow waits long enough, and the answer."""
        cfg = self.cls_cfg[fb["cls"]]
        una = fb["snd_una"]
        eff = self.effective_rto(fb)
        stale = tx["gen"] != fb["gen"]
        in_flight = not stale and seq_gt(tx["snd_max"], una)
        mode = self.effective_mode(fb["mode"], fb["cls"])
        backlog = (fb["post_end"] - una) & MASK32 if seq_gt(fb["post_end"], una) else 0
        length = min(self.mtu, backlog)
        # A pass cuts the packet at grant_end, and holds a hybrid one to max(window, MTU)
        if seq_gt((una + length) & MASK32, fb["grant_end"]) and seq_gt(fb["grant_end"], una):
            length = (fb["grant_end"] - una) & MASK32
        credited = not seq_gt((una + length) & MASK32, fb["grant_end"]) and \
            (mode != MODE_HYBRID or length <= max(fb["window"], self.mtu))
        starved = mode in (MODE_PULL, MODE_HYBRID) and seq_gt(fb["post_end"], una) and \
            not credited
        waiting = fb["valid"] and (in_flight or starved)
        prog = (stamp - fb["last_prog"]) & STAMP_MASK
        idle = (stamp - tx["idle_since"]) & STAMP_MASK
        reached = prog >= eff and (stale or idle >= eff)
        check = ev["ts_echo"] & MASK32
        act = waiting and reached
        if act:
            new["last_prog"] = stamp
            if in_flight:
                new["rewind_off"] = una
                new["rewind_cnt"] = (fb["rewind_cnt"] + 1) & 0xF
                if mode in (MODE_SENDER, MODE_HYBRID):
                    new["rate"] = min(fb["rate"], cfg["rate_min"])
                    new["window"] = self.mtu
                    new["last_dec"] = stamp
                out["rto"] = ("rewind", fb["dest"], tx["path"])
                self.timer_stats["rto_rewind"] += 1
            else:
                new["rts_cnt"] = (fb["rts_cnt"] + 1) & 0xF
                out["rto"] = ("resend",)
                self.timer_stats["rto_resend"] += 1
            new["rto"] = min(2 * eff, cfg["rto_max"])
            out["wake"] = (ev["flow"], fb["cls"], 0)
            deadline = stamp + new["rto"]
            out["timer"] = (TIMER_REARM, ev["flow"], deadline & STAMP_MASK, check)
        elif not fb["valid"] or (not waiting and una == fb["post_end"]):
            out["timer"] = (TIMER_DISARM, ev["flow"], None, check)
            self.timer_stats["rto_disarm"] += 1
        elif waiting:
            base = tx["idle_since"] if not stale and idle < prog else fb["last_prog"]
            out["timer"] = (TIMER_REARM, ev["flow"], (base + eff) & STAMP_MASK, check)
            self.timer_stats["rto_early"] += 1
        else:
            out["timer"] = (TIMER_REARM, ev["flow"], (stamp + eff) & STAMP_MASK, check)
            self.timer_stats["rto_idle"] += 1
        return act

    def sender_step(self, fb, new, congestion, advance, stamp):
        """Rate and window change of an accepted event in sender or hybrid mode."""
        cfg = self.cls_cfg[fb["cls"]]
        shift = cfg["md_shift"]
        rate, window = fb["rate"], fb["window"]
        if congestion:
            elapsed = (stamp - fb["last_dec"]) & STAMP_MASK
            if fb["srtt"] == 0 or elapsed >= fb["srtt"] >> 3:
                new["rate"] = min(rate, max(rate - (rate >> shift), cfg["rate_min"]))
                new["window"] = min(window, max(window - (window >> shift), self.mtu))
                new["last_dec"] = stamp
                self.stats["decrease"] += 1
                if rate - (rate >> shift) < cfg["rate_min"]:
                    self.stats["rate_floor"] += 1
                if window - (window >> shift) < self.mtu:
                    self.stats["window_floor"] += 1
                return True
            self.stats["held"] += 1
            return False
        if advance:
            new["rate"] = max(rate, min(rate + cfg["ai_rate"], cfg["rate_max"]))
            new["window"] = max(window, min(window + cfg["ai_window"], cfg["window_max"]))
            self.stats["increase"] += 1
            if rate + cfg["ai_rate"] > cfg["rate_max"]:
                self.stats["rate_ceiling"] += 1
            if window + cfg["ai_window"] > cfg["window_max"]:
                self.stats["window_ceiling"] += 1
        return False

    def apply(self, ev, stamp, time):
        """Returns the new FB word (or None) and the side effects."""
        fb = self.get_fb(ev["flow"])
        tx_raw = self.get_tx(ev["flow"])
        tx = TX.unpack(tx_raw)
        kind = ev["kind"]
        out = {"wake": None, "rsp": None, "drop": None, "timer": None, "rto": None}
        new = dict(fb)
        write = False
        raised = False

        if tx["gen"] != fb["gen"]:
            snd_nxt = snd_max = fb["snd_una"]
        else:
            snd_nxt, snd_max = tx["snd_nxt"], tx["snd_max"]
        una, off = fb["snd_una"], ev["offset"]
        bdp = self.cls_cfg[fb["cls"]]["bdp"]
        window_end = (una + bdp) & MASK32
        checked = fb["valid"] and ev["gen"] == fb["gen"]
        check_reason = DROP_GEN if fb["valid"] else DROP_INVALID
        sender = self.effective_mode(fb["mode"], fb["cls"]) in (MODE_SENDER, MODE_HYBRID)
        target = self.cls_cfg[fb["cls"]]["target_delay"]

        def drop(reason):
            out["drop"] = (reason, fb["cls"])

        if kind in (EV_ACK, EV_NACK, EV_GRANT, EV_POST, EV_CNP) and not checked:
            drop(check_reason)
        elif kind == EV_ACK:
            if seq_gt(off, snd_max):
                drop(DROP_RANGE)
            elif not seq_gt(off, una):
                drop(DROP_DUP)
            else:
                new["snd_una"] = off
                new["grant_end"] = seq_max(fb["grant_end"], off)
                new["unsched_end"] = seq_max(fb["unsched_end"], off)
                new["last_prog"] = stamp
                write = True
                sample = self.rtt_sample(time, ev["ts_echo"])
                if sender:
                    high = sample is not None and sample > target
                    congestion = bool(ev["ecn"] or ev["cnp"] or high)
                    self.sender_step(fb, new, congestion, True, stamp)
                    # An ACK that raised R restarts its flow in the pacer
                    raised = new["rate"] > fb["rate"]
                    if not congestion:
                        self.restarts["raised" if raised else "kept"] += 1
                if sample is not None:
                    self.delay_estimate(new, sample)
                else:
                    self.stats["no_sample"] += 1
        elif kind == EV_NACK:
            if seq_gt(una, off) or seq_gt(off, snd_max):
                drop(DROP_RANGE)
            else:
                new["snd_una"] = seq_max(una, off)
                new["grant_end"] = seq_max(fb["grant_end"], new["snd_una"])
                new["unsched_end"] = seq_max(fb["unsched_end"], new["snd_una"])
                if seq_gt(off, una):
                    new["last_prog"] = stamp
                new["rewind_off"] = off
                new["rewind_cnt"] = (fb["rewind_cnt"] + 1) & 0xF
                write = True
                if sender:
                    self.sender_step(fb, new, True, False, stamp)
        elif kind == EV_GRANT:
            if seq_gt(off, (una + (1 << 30)) & MASK32):
                drop(DROP_RANGE)
            elif not seq_gt(off, fb["grant_end"]):
                drop(DROP_DUP)
            else:
                new["grant_end"] = off
                write = True
        elif kind == EV_POST:
            if not seq_gt(off, fb["post_end"]):
                drop(DROP_DUP)
            else:
                new["post_end"] = off
                idle = not seq_gt(snd_nxt, una) and una == fb["post_end"]
                if idle and self.effective_mode(fb["mode"], fb["cls"]) in (MODE_PULL, MODE_HYBRID):
                    new["grant_end"] = seq_max(fb["grant_end"], window_end)
                    new["unsched_end"] = window_end
                write = True
        elif kind == EV_CNP:
            if not sender:
                drop(DROP_UNSUP)
            else:
                write = self.sender_step(fb, new, True, False, stamp)
        elif kind == EV_SETUP:
            if fb["valid"]:
                out["rsp"] = (1, fb["gen"], None, None)
            else:
                new = {name: 0 for name in FB.pos}
                if setup_gen(fb["gen"], tx["gen"]) != (fb["gen"] + 1) & 0xFF:
                    self.setup_skips += 1
                new.update(valid=1, gen=setup_gen(fb["gen"], tx["gen"]), mode=ev["mode"],
                           cls=ev["acls"],
                           dest=ev["dest"], policy=ev["policy"], path=ev["apath"],
                           rate=ev["rate"], window=self.cls_cfg[ev["acls"]]["bdp"],
                           last_prog=stamp, last_dec=stamp)
                write = True
                out["wake"] = (ev["flow"], ev["acls"], 1)
                out["rsp"] = (0, new["gen"], new, tx_raw)
        elif kind == EV_TEARDOWN:
            if not fb["valid"]:
                out["rsp"] = (1, fb["gen"], None, None)
            else:
                new["valid"] = 0
                write = True
                out["rsp"] = (0, fb["gen"], new, tx_raw)
        elif kind == EV_MODIFY:
            if not fb["valid"]:
                out["rsp"] = (1, fb["gen"], None, None)
            else:
                old_mode = self.effective_mode(fb["mode"], fb["cls"])
                new_mode = self.effective_mode(ev["mode"], fb["cls"])
                new.update(mode=ev["mode"], policy=ev["policy"], path=ev["apath"], rate=ev["rate"])
                if old_mode == MODE_SENDER and new_mode in (MODE_PULL, MODE_HYBRID):
                    new["grant_end"] = seq_max(fb["grant_end"], window_end)
                    new["unsched_end"] = window_end
                write = True
                out["rsp"] = (0, fb["gen"], new, tx_raw)
        elif kind == EV_READ:
            out["rsp"] = (0, fb["gen"], fb, tx_raw)
        elif kind == EV_RTO:
            write = self.rto_check(ev, fb, tx, new, out, stamp)
        else:
            drop(DROP_UNSUP)
        if kind in (EV_ACK, EV_NACK) and write and new["last_prog"] == stamp and \
                seq_gt(new["snd_una"], una):
            out["timer"] = (TIMER_REFRESH, ev["flow"], (stamp + self.effective_rto(new)) & STAMP_MASK,
                            None)
            self.timer_stats["refresh"] += 1

        if write and kind in (EV_ACK, EV_NACK, EV_GRANT, EV_POST, EV_MODIFY):
            out["wake"] = (ev["flow"], fb["cls"], int(raised))
        # Every write takes a fresh reciprocal of the rate it carries
        if write and new["rate"] != 0:
            new["interval"] = ("recip", new["rate"])
        if write:
            self.fb[ev["flow"]] = new
        return (new if write else None), out


def check_fb(actual_word, want, what):
    actual = FB.unpack(actual_word)
    for name in FB.pos:
        if name == "interval":
            continue
        assert actual[name] == want[name], f"{what}: FB.{name} = {actual[name]:#x}, model {want[name]:#x}"
    interval = want["interval"]
    if isinstance(interval, tuple):
        rate = interval[1]
        exact = exact_interval(rate)
        error = abs(Fraction(actual["interval"]) - exact) / exact
        assert error <= RECIP_BOUND, f"{what}: interval {actual['interval']:#x} for rate {rate:#x}, error {float(error):.3g}"
    else:
        assert actual["interval"] == interval, f"{what}: FB.interval {actual['interval']:#x}, model {interval:#x}"


# TESTBENCH
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        # Each test has its own stream, moved by the run's seed
        self.rng = random.Random(f"{seed}-{os.environ.get('COCOTB_RANDOM_SEED', '1')}")
        self.cycle = 0
        self.now = (1 << STAMP_W) - 300  # stored stamps wrap early in the run
        rng = self.rng
        self.mtu = rng.choice([64, 1500, 4096, 9216, rng.randrange(64, 9217)])
        self.cls_cfg = []
        for _ in range(8):
            rate_min = rng.choice([256, 0x10000, rng.randrange(256, 1 << 28)])
            # A check within a few cycles of an RTT sample or a SETUP of its flow
            # can test time against the RTO before it, which the specification
            # allows to matter only below an RTO_MIN of 32 cycles.
            rto_min = rng.randrange(32, 1 << 16)
            self.cls_cfg.append({
                "bdp": rng.choice([4096, 65536, 1 << 20, 0]),
                "mode": rng.randrange(4),
                "target_delay": rng.choice([1, rng.randrange(1, 64), rng.randrange(1, 1 << 12)]),
                "md_shift": rng.randrange(1, 9),
                "ai_rate": rng.choice([0x10000, rng.randrange(1 << 24), rng.getrandbits(32)]),
                "ai_window": rng.randrange(1 << 16),
                "rate_min": rate_min,
                "rate_max": rng.choice([MASK32, rng.randrange(rate_min, 1 << 32)]),
                "window_max": rng.randrange(self.mtu, (1 << 30) + 1),
                "rto_min": rto_min,
                "rto_max": rng.randrange(rto_min, (1 << (STAMP_W - 2)) + 1),
                "max_lag": 0, "quantum": 0, "policy": 0})
        self.model = Model(self.cls_cfg, self.mtu)
        self.visible = {}  # FB as the transmit reads see it
        self.pending_reads = {}  # data cycle -> flow
        self.pending_events = {}  # evaluation cycle -> (event, stamp, issue cycle)
        self.pending_writes = {}  # write cycle -> (flow, FB word)
        self.expect = {}  # effect cycle -> side effects
        self.last_issue = {}
        self.cmd_busy = False
        self.counts = {"timer": 0, "reads": 0, "writes": 0, "events": 0, "wakes": 0, "rsps": 0, "drops": 0,
                       "blocked": 0, "back_to_back": 0, "fb_writes": 0, "worst_latency": 0,
                       "held": 0, "fb_buffered_peak": 0, "tx_buffered_peak": 0}
        # Transmit reads follow the pops a cycle later, and a pop avoids a
        # bank with drain_hold_o set, so a read looks at the previous cycle's
        self.hold_now = 0
        self.hold_prev = 0
        self.last_t_in = {}
        self.last_flow = None
        self.drop_reasons = {}
        self.p_rto = 0.01
        self.wakes = []  # (flow, restart) of every wake seen

    def drive_idle(self):
        dut = self.dut
        dut.issue_valid_i.value = 0
        dut.issue_evt_i.value = 0
        dut.tx_rd_valid_i.value = 0
        dut.tx_rd_flow_i.value = 0
        dut.tx_wr_valid_i.value = 0
        dut.tx_wr_flow_i.value = 0
        dut.tx_wr_data_i.value = 0

    def tick(self):
        self.dut.now_i.value = self.now
        self.now = (self.now + 1) & ((1 << 64) - 1)
        self.cycle += 1

    async def reset(self):
        dut = self.dut
        self.drive_idle()
        packed = 0
        for index, cfg in enumerate(self.cls_cfg):
            packed |= CLS.pack(cfg) << (CLS.width * index)
        dut.cls_cfg_i.value = packed
        dut.mtu_i.value = self.mtu
        # The time base keeps counting through reset and init, one step a
        # cycle, as events in flight before the reset still see it
        await FallingEdge(dut.clk)
        self.tick()
        dut.rst_n.value = 0
        await FallingEdge(dut.clk)
        self.tick()
        await FallingEdge(dut.clk)
        self.tick()
        dut.rst_n.value = 1
        self.model = Model(self.cls_cfg, self.mtu)
        self.visible = {}
        self.pending_reads.clear()
        self.pending_events.clear()
        self.pending_writes.clear()
        self.expect.clear()
        self.last_issue.clear()
        self.last_t_in.clear()
        self.cmd_busy = False
        # One write per row, all banks at once
        edges = 0
        while True:
            await FallingEdge(dut.clk)
            edges += 1
            if int(dut.init_done_o.value):
                break
            self.tick()
            assert edges <= ROWS + 2, "init did not end"
        assert edges == ROWS, f"init took {edges} cycles"
        self.cycle = 0

    # CHECKS AT THE START OF A CYCLE
    def check_outputs(self):
        dut = self.dut
        now_cycle = self.cycle
        self.hold_prev = self.hold_now
        self.hold_now = int(dut.drain_hold_o.value)
        counts = self.counts
        counts["fb_buffered_peak"] = max(counts["fb_buffered_peak"], int(dut.fb_wbuf_used_o.value))
        counts["tx_buffered_peak"] = max(counts["tx_buffered_peak"], int(dut.tx_wbuf_used_o.value))
        flow = self.pending_reads.pop(now_cycle, None)
        data_valid = int(dut.tx_rd_data_valid_o.value)
        assert data_valid == (flow is not None), f"cycle {now_cycle}: read data valid {data_valid}"
        if flow is not None:
            want = self.visible.get(flow, {name: 0 for name in FB.pos})
            check_fb(int(dut.tx_rd_fb_o.value), want, f"read of flow {flow:#x}")
            tx_word = int(dut.tx_rd_tx_o.value)
            assert tx_word == self.model.get_tx(flow), \
                f"read of flow {flow:#x}: TX {tx_word:#x}, model {self.model.get_tx(flow):#x}"

        # The event sees every older event of its flow, and every TX write
        # issued up to the cycle before this one
        pending = self.pending_events.pop(now_cycle, None)
        if pending is not None:
            event, stamp, time, issued, latency = pending
            new_fb, effects = self.model.apply(event, stamp, time)
            if new_fb is not None:
                self.pending_writes[issued + WRITE_DELAY] = (event["flow"], new_fb)
            effects["lat"] = latency if event["kind"] in EXTERNAL else None
            self.expect[issued + EFFECT_DELAY] = effects

        effects = self.expect.pop(now_cycle, {"wake": None, "rsp": None, "drop": None, "lat": None,
                                              "timer": None, "rto": None})
        wake_valid = int(dut.wake_valid_o.value)
        assert wake_valid == (effects["wake"] is not None), \
            f"cycle {now_cycle}: wake {wake_valid}, model {effects['wake']}"
        if wake_valid:
            wake = WAKE.unpack(int(dut.wake_o.value))
            assert (wake["flow"], wake["cls"], wake["restart"]) == effects["wake"], \
                f"wake {wake} model {effects['wake']}"
            self.counts["wakes"] += 1
            self.wakes.append((wake["flow"], wake["restart"]))
        rsp_valid = int(dut.cmd_rsp_valid_o.value)
        assert rsp_valid == (effects["rsp"] is not None), f"cycle {now_cycle}: response {rsp_valid}"
        if rsp_valid:
            rsp = RSP.unpack(int(dut.cmd_rsp_o.value))
            error, gen, fb, tx_raw = effects["rsp"]
            assert rsp["error"] == error and rsp["gen"] == gen, \
                f"response {rsp['error']},{rsp['gen']} model {error},{gen}"
            if fb is not None:
                check_fb(rsp["fb"], fb, "response FB")
                assert rsp["tx"] == tx_raw, "response TX"
            self.cmd_busy = False
            self.counts["rsps"] += 1
        drop_valid = int(dut.drop_valid_o.value)
        assert drop_valid == (effects["drop"] is not None), \
            f"cycle {now_cycle}: drop {drop_valid}, model {effects['drop']}"
        if drop_valid:
            got = (int(dut.drop_reason_o.value), int(dut.drop_cls_o.value))
            assert got == effects["drop"], f"drop {got}, model {effects['drop']}"
            self.counts["drops"] += 1
            self.drop_reasons[got[0]] = self.drop_reasons.get(got[0], 0) + 1

        # The timer takes every request here, so each leaves the cycle after its write
        timer_valid = int(dut.timer_req_valid_o.value)
        assert timer_valid == (effects["timer"] is not None), \
            f"cycle {now_cycle}: timer request {timer_valid}, model {effects['timer']}"
        if timer_valid:
            kind, flow, deadline, check = effects["timer"]
            got_kind = int(dut.timer_req_kind_o.value)
            got_flow = int(dut.timer_req_flow_o.value)
            assert (got_kind, got_flow) == (kind, flow), \
                f"cycle {now_cycle}: timer request {got_kind} of {got_flow:#x}, model {effects['timer']}"
            if deadline is not None:
                got = int(dut.timer_req_deadline_o.value) & STAMP_MASK
                assert got == deadline, f"cycle {now_cycle}: deadline {got:#x}, model {deadline:#x}"
            if check is not None:
                got = int(dut.timer_req_check_o.value)
                assert got == check, f"cycle {now_cycle}: checked deadline {got:#x}, model {check:#x}"
            self.counts["timer"] += 1
        rto = effects["rto"]
        got = (int(dut.rto_event_o.value), int(dut.rts_resend_o.value), int(dut.fail_valid_o.value))
        want = (int(rto is not None and rto[0] == "rewind"), int(rto is not None and rto[0] == "resend"),
                int(rto is not None and rto[0] == "rewind"))
        assert got == want, f"cycle {now_cycle}: RTO outputs {got}, model {rto}"
        if want[2]:
            got = (int(dut.fail_dest_o.value), int(dut.fail_path_o.value))
            assert got == rto[1:], f"cycle {now_cycle}: failure of {got}, model {rto[1:]}"

        lat_valid = int(dut.fb_lat_valid_o.value)
        assert lat_valid == (effects["lat"] is not None), \
            f"cycle {now_cycle}: latency report {lat_valid}, model {effects['lat']}"
        if lat_valid:
            latency = int(dut.fb_lat_o.value)
            assert latency == effects["lat"], f"latency {latency}, model {effects['lat']}"
            self.counts["worst_latency"] = max(self.counts["worst_latency"], latency)

        # Every FB write, field by field, in the cycle it enters the write buffer
        write = self.pending_writes.pop(now_cycle, None)
        write_valid = int(dut.fb_wr_valid_o.value)
        assert write_valid == (write is not None), \
            f"cycle {now_cycle}: FB write {write_valid}, model {write and hex(write[0])}"
        if write is not None:
            flow = int(dut.fb_wr_flow_o.value)
            assert flow == write[0], f"cycle {now_cycle}: FB write of flow {flow:#x}, model {write[0]:#x}"
            check_fb(int(dut.fb_wr_data_o.value), write[1], f"FB write of flow {flow:#x}")
            self.visible[write[0]] = write[1]
            self.counts["fb_writes"] += 1

    # STIMULUS
    def random_tx(self, flow):
        rng = self.rng
        fb = self.model.get_fb(flow)
        gen = fb["gen"] if rng.random() < 0.8 else rng.randrange(256)
        base = fb["snd_una"]
        snd_max = (base + rng.choice([0, rng.randrange(1 << 20)])) & MASK32
        snd_nxt = (base + rng.randrange(((snd_max - base) & MASK32) + 1)) & MASK32
        return TX.pack({"rts_cnt": rng.randrange(16), "idle_since": rng.getrandbits(32), "rewind_cnt": rng.randrange(16),
                        "last_send": rng.getrandbits(32), "path": rng.randrange(16),
                        "last_len": rng.randrange(1 << 14), "elig_frac": rng.getrandbits(24),
                        "elig": rng.getrandbits(32), "demand_sent": rng.getrandbits(32),
                        "snd_max": snd_max, "snd_nxt": snd_nxt, "busy": rng.randrange(2),
                        "gen": gen})

    def random_rate(self):
        rng = self.rng
        pick = rng.random()
        if pick < 0.1:
            return 256
        if pick < 0.2:
            return MASK32
        return rng.randrange(256, 1 << rng.randrange(9, 33))

    def command(self, kind, flow):
        rng = self.rng
        ev = {name: 0 for name in EVT.pos}
        ev.update(kind=kind, flow=flow, rate=self.random_rate(), dest=rng.randrange(256),
                  apath=rng.randrange(16), policy=rng.randrange(4), acls=rng.randrange(8),
                  mode=rng.randrange(4))
        return ev

    def random_event(self, flow, allow_cmd):
        rng = self.rng
        fb = self.model.get_fb(flow)
        tx = TX.unpack(self.model.get_tx(flow))
        una = fb["snd_una"]
        choices = [EV_ACK] * 3 + [EV_NACK] + [EV_GRANT] * 3 + [EV_POST] * 3 + [EV_CNP]
        if allow_cmd:
            choices += [EV_SETUP] * 2 + [EV_TEARDOWN, EV_MODIFY, EV_MODIFY, EV_READ]
        if rng.random() < self.p_rto:
            choices = [EV_RTO]
        kind = rng.choice(choices)
        if kind in COMMANDS:
            return self.command(kind, flow)
        ev = {name: 0 for name in EVT.pos}
        ev["kind"] = kind
        ev["flow"] = flow
        ev["gen"] = fb["gen"] if rng.random() < 0.9 else rng.randrange(256)
        ev["qdepth"] = rng.getrandbits(16)
        ev["ecn"] = int(rng.random() < 0.15)
        ev["cnp"] = int(rng.random() < 0.1)
        pick = rng.random()
        if pick < 0.5:
            age = rng.randrange(0, 48)
        elif pick < 0.8:
            age = rng.randrange(0, 1 << 13)
        elif pick < 0.9:
            age = rng.randrange(1 << 24, 1 << 40)
        elif pick < 0.95:
            age = -rng.randrange(1, 1 << 20)  # echo from the future
        else:
            age = rng.getrandbits(64)
        ev["ts_echo"] = (self.now - age) & MASK64
        span = max(1, (tx["snd_max"] - una) & MASK32)
        if kind in (EV_ACK, EV_NACK):
            delta = rng.choice([rng.randrange(1, span + 1)] * 3 + [
                rng.randrange(span + 4096), -rng.randrange(4096), 0])
        elif kind == EV_GRANT:
            delta = rng.choice([rng.randrange(1 << 20), (1 << 30) + rng.randrange(-2, 3),
                                -rng.randrange(4096),
                                ((fb["grant_end"] - una) & MASK32) + rng.randrange(-100, 100)])
        elif kind == EV_POST:
            delta = ((fb["post_end"] - una) & MASK32) + rng.choice(
                [rng.randrange(1 << 16), 0, -rng.randrange(100)])
        else:
            delta = rng.getrandbits(32)
        ev["offset"] = (una + delta) & MASK32
        return ev

    def issue(self, ev):
        dut = self.dut
        # The transfer cycle lies up to the ingress wait back, in arrival
        # order for each flow
        flow = ev["flow"]
        t_in = max(self.now - self.rng.randrange(INGRESS_WAIT + 1), self.last_t_in.get(flow, 0))
        self.last_t_in[flow] = t_in
        ev["t_in"] = t_in & MASK64
        dut.issue_valid_i.value = 1
        dut.issue_evt_i.value = EVT.pack(ev)
        if self.last_issue.get(flow) == self.cycle - 1:
            self.counts["back_to_back"] += 1
        self.last_issue[flow] = self.cycle
        latency = min(self.now + WRITE_DELAY - t_in, 255)
        self.pending_events[self.cycle + READ_LATENCY] = (ev, t_in & STAMP_MASK, t_in, self.cycle,
                                                          latency)
        if ev["kind"] in COMMANDS:
            self.cmd_busy = True
        self.counts["events"] += 1

    async def run(self, cycles, flows, p_read=0.5, p_write=0.4, p_event=0.8, p_cmd=0.1,
                  read_flows=None, p_repeat=0.0):
        dut = self.dut
        rng = self.rng
        read_flows = read_flows or flows
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.check_outputs()

            # Transmit read first: it blocks its bank for the event
            read_flow = None
            dut.tx_rd_valid_i.value = 0
            if rng.random() < p_read:
                read_flow = rng.choice(read_flows)
                if self.hold_prev >> bank_of(read_flow) & 1:
                    self.counts["held"] += 1
                    read_flow = None
            if read_flow is not None:
                dut.tx_rd_valid_i.value = 1
                dut.tx_rd_flow_i.value = read_flow
                self.pending_reads[self.cycle + READ_LATENCY] = read_flow
                self.counts["reads"] += 1
            await Timer(1, unit="ns")
            block = int(dut.bank_block_o.value)
            free = int(dut.tx_wbuf_free_o.value)
            if read_flow is not None:
                assert block >> bank_of(read_flow) & 1, "bank of the transmit read not blocked"

            # Event
            dut.issue_valid_i.value = 0
            if rng.random() < p_event:
                candidates = [f for f in flows
                              if self.cycle - self.last_issue.get(f, -HAZARD) >= HAZARD]
                if candidates:
                    flow = rng.choice(candidates)
                    last = self.last_flow
                    if last in candidates and rng.random() < p_repeat:
                        flow = last
                    if block >> bank_of(flow) & 1:
                        self.counts["blocked"] += 1
                    else:
                        allow_cmd = not self.cmd_busy and rng.random() < p_cmd
                        self.issue(self.random_event(flow, allow_cmd))
                        self.last_flow = flow

            # Transmit write
            dut.tx_wr_valid_i.value = 0
            if rng.random() < p_write:
                flow = rng.choice(read_flows)
                if (free >> (3 * bank_of(flow))) & 7:
                    data = self.random_tx(flow)
                    dut.tx_wr_valid_i.value = 1
                    dut.tx_wr_flow_i.value = flow
                    dut.tx_wr_data_i.value = data
                    self.model.tx[flow] = data
                    self.counts["writes"] += 1
            self.tick()

    async def idle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.check_outputs()
            self.drive_idle()
            self.tick()

    async def drain(self):
        await self.idle(EFFECT_DELAY + READ_LATENCY + 2)
        assert not self.expect and not self.pending_reads and not self.pending_events
        # Idle banks write every buffered word to the RAM and give back every
        # reservation
        dut = self.dut
        rooms = int(dut.fb_room_o.value)
        for bank in range(BANKS):
            room = (rooms >> (ROOM_W * bank)) & ((1 << ROOM_W) - 1)
            assert room == FB_RESERVATIONS, f"bank {bank} idle with FB room {room}"
        assert int(dut.fb_wbuf_used_o.value) == 0, "FB writes still buffered when idle"
        assert int(dut.tx_wbuf_used_o.value) == 0, "TX writes still buffered when idle"

    async def setup_flows(self, flows, mode=None):
        for flow in flows:
            await FallingEdge(self.dut.clk)
            self.check_outputs()
            self.drive_idle()
            ev = self.command(EV_SETUP, flow)
            if mode is not None:
                ev["mode"] = mode
            self.issue(ev)
            self.tick()
            await self.idle(EFFECT_DELAY)

    async def write_tx(self, flow, data):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.check_outputs()
            self.drive_idle()
            await Timer(1, unit="ns")
            if (int(dut.tx_wbuf_free_o.value) >> (3 * bank_of(flow))) & 7:
                break
            self.tick()
        dut.tx_wr_valid_i.value = 1
        dut.tx_wr_flow_i.value = flow
        dut.tx_wr_data_i.value = data
        self.model.tx[flow] = data
        self.counts["writes"] += 1
        self.tick()

    def run_event(self, kind, flow, gen, start, index):
        """Event number index of a run on one flow, from the FB word before the run."""
        rng = self.rng
        if kind in COMMANDS:
            ev = self.command(kind, flow)
            if kind == EV_MODIFY:
                ev["mode"] = rng.choice([mode for mode in (MODE_PULL, MODE_SENDER, MODE_HYBRID)
                                         if mode != start["mode"]])
            elif kind == EV_SETUP:
                ev.update(mode=start["mode"], acls=start["cls"])
            return ev
        ev = {name: 0 for name in EVT.pos}
        ev.update(kind=kind, flow=flow, gen=gen, ecn=int(rng.random() < 0.2),
                  cnp=int(rng.random() < 0.1), qdepth=rng.getrandbits(16),
                  ts_echo=(self.now - rng.randrange(1, 64)) & MASK64)
        step = index + 1
        if kind == EV_ACK:
            offset = start["snd_una"] + step * 1000
        elif kind == EV_NACK:
            offset = start["snd_una"] + (step // 2) * 1000
        elif kind == EV_GRANT:
            offset = start["grant_end"] + step * 4096
        elif kind == EV_POST:
            offset = start["post_end"] + step * 4096
        else:
            offset = rng.getrandbits(32)
        ev["offset"] = offset & MASK32
        return ev

    async def flow_run(self, flow, kinds):
        """Events of one flow on every cycle that its bank takes one, nothing else.

        Returns the cycles lost to a blocked bank.
        """
        dut = self.dut
        await self.drain()
        start = self.model.get_fb(flow)
        gen = start["gen"]
        # TX far ahead of snd_una, so the ACKs and NACKs of the run are in range
        snd_max = (start["snd_una"] + (1 << 20)) & MASK32
        await self.write_tx(flow, TX.pack({"snd_max": snd_max, "snd_nxt": snd_max, "gen": gen,
                                           "busy": 1}))
        lost = 0
        for index, kind in enumerate(kinds):
            while True:
                await FallingEdge(dut.clk)
                self.check_outputs()
                self.drive_idle()
                await Timer(1, unit="ns")
                if not (int(dut.bank_block_o.value) >> bank_of(flow)) & 1:
                    break
                lost += 1
                self.counts["blocked"] += 1
                self.tick()
            self.issue(self.run_event(kind, flow, gen, start, index))
            if kind == EV_SETUP and not start["valid"]:
                gen = setup_gen(gen, start["gen"])
            self.tick()
        return lost


async def start(dut, seed, tune=None):
    # The layouts above follow the package, so a changed word fails here first
    widths = {"tx_rd_fb_o": FB.width, "tx_rd_tx_o": TX.width, "issue_evt_i": EVT.width,
              "cmd_rsp_o": RSP.width, "wake_o": WAKE.width}
    for name, width in widths.items():
        assert len(getattr(dut, name)) == width, f"{name} is {len(getattr(dut, name))} bits, layout {width}"
    # Reset is held before the first clock edge, so no assertion samples it unset
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    bench = Bench(dut, seed)
    dut.now_i.value = bench.now
    if tune is not None:
        tune(bench)
    await bench.reset()
    return bench


@cocotb.test()
async def test_init_reads_zero(dut):
    """After init every word reads zero, and init takes one cycle per row."""
    bench = await start(dut, 1)
    flows = bench.rng.sample(range(NUM_FLOWS), 200)
    await bench.run(300, flows, p_read=1.0, p_write=0.0, p_event=0.0)
    await bench.drain()


@cocotb.test()
async def test_commands(dut):
    """SETUP, MODIFY, READ and TEARDOWN with their errors, one at a time."""
    bench = await start(dut, 2)
    flows = [3, 17, 0x3FF, 0x110]
    await bench.setup_flows(flows)
    await bench.setup_flows(flows)  # SETUP of a valid flow is an error
    await bench.run(400, flows, p_read=0.5, p_write=0.3, p_event=0.3, p_cmd=1.0)
    await bench.drain()
    assert bench.counts["rsps"] >= 8 + 10, bench.counts


@cocotb.test()
async def test_random_traffic(dut):
    """Events, transmit reads and writes on a set of flows, every cycle."""
    bench = await start(dut, 3)
    flows = bench.rng.sample(range(NUM_FLOWS), 64)
    await bench.setup_flows(flows[:48])
    await bench.run(6000, flows, p_read=0.6, p_write=0.5, p_event=0.9, p_cmd=0.05)
    await bench.drain()
    dut._log.info("counts %s drops %s", bench.counts, bench.drop_reasons)
    assert bench.counts["wakes"] > 500 and bench.counts["drops"] > 200, bench.counts
    for reason in (DROP_INVALID, DROP_GEN, DROP_RANGE, DROP_DUP, DROP_UNSUP):
        assert bench.drop_reasons.get(reason, 0) > 0, f"drop reason {reason} never seen"


@cocotb.test()
async def test_one_bank(dut):
    """Every flow in one bank: reads and events contend, write buffers fill."""
    bench = await start(dut, 4)
    flows = [f for f in range(NUM_FLOWS) if bank_of(f) == 5][:40]
    await bench.setup_flows(flows[:20])
    await bench.run(3000, flows, p_read=0.3, p_write=0.6, p_event=1.0, p_cmd=0.05)
    await bench.drain()
    dut._log.info("counts %s", bench.counts)
    assert bench.counts["events"] > 3000 // 6, bench.counts
    assert bench.counts["blocked"] > 0, bench.counts


@cocotb.test()
async def test_two_banks_loaded(dut):
    """Events of one bank on every cycle that it takes one, while transmit reads take a second
    bank on every cycle, so writes of both banks wait in the shared buffers at once."""
    bench = await start(dut, 12)
    event_flows = [f for f in range(NUM_FLOWS) if bank_of(f) == 2][:24]
    read_flows = [f for f in range(NUM_FLOWS) if bank_of(f) == 9][:16]
    await bench.setup_flows(event_flows + read_flows)
    await bench.run(4000, event_flows * 3 + read_flows, p_read=1.0, p_write=0.9, p_event=1.0,
                    p_cmd=0.02, read_flows=read_flows, p_repeat=0.5)
    await bench.drain()
    counts = bench.counts
    dut._log.info("counts %s", counts)
    assert counts["blocked"] > 100, counts
    assert counts["fb_buffered_peak"] >= 2 * FB_DRAIN_LEVEL, counts
    assert counts["tx_buffered_peak"] >= TX_PLACES, counts


@cocotb.test()
async def test_pinned_drain_release(dut):
    """An event that writes nothing follows a write of its flow by ten cycles, so the buffered
    write drains in an idle bank while that event has it pinned. The flow must give back its
    reservation when the event ends, for a dropped GRANT, a READ and an RTO check."""
    bench = await start(dut, 13)
    flow = 0x1B6
    await bench.setup_flows([flow], MODE_SENDER)
    for second in (EV_GRANT, EV_READ, EV_RTO):
        await bench.drain()
        start_fb = bench.model.get_fb(flow)
        grant = bench.run_event(EV_GRANT, flow, start_fb["gen"], start_fb, 0)
        if second == EV_GRANT:
            follow = dict(grant)  # not beyond the new grant_end: Duplicate
        elif second == EV_READ:
            follow = bench.command(EV_READ, flow)
        else:
            follow = bench.run_event(EV_RTO, flow, start_fb["gen"], start_fb, 0)
        for event in (grant, follow):
            await FallingEdge(dut.clk)
            bench.check_outputs()
            bench.drive_idle()
            bench.issue(dict(event))
            bench.tick()
            await bench.idle(WRITE_DELAY - 1)
    await bench.drain()
    dut._log.info("counts %s drops %s", bench.counts, bench.drop_reasons)
    assert bench.drop_reasons.get(DROP_DUP, 0) == 1, bench.drop_reasons


@cocotb.test()
async def test_setup_skips_tx_generation(dut):
    """A SETUP over a TX word that holds the generation after the flow's own takes the one
    after that, also across the wrap, and a SETUP over any other TX word takes the next."""
    bench = await start(dut, 19)
    flow = 0x2C5
    seen = []
    for step in range(300):
        ahead = 1 if step % 4 else 2 * ((step // 4) % 2)
        await bench.drain()
        fb = bench.model.get_fb(flow)
        tx_gen = (fb["gen"] + ahead) & 0xFF
        await bench.write_tx(flow, TX.pack({"gen": tx_gen}))
        await bench.drain()
        for kind in (EV_SETUP, EV_TEARDOWN):
            await FallingEdge(dut.clk)
            bench.check_outputs()
            bench.drive_idle()
            bench.issue(bench.command(kind, flow))
            bench.tick()
            await bench.idle(EFFECT_DELAY)
        seen.append((fb["gen"], tx_gen, bench.model.get_fb(flow)["gen"]))
    await bench.drain()
    wrong = [entry for entry in seen if entry[2] == entry[1]]
    assert not wrong, f"SETUP took the TX generation (old, TX, new): {wrong[:4]}"
    assert bench.model.setup_skips >= 200, bench.model.setup_skips
    assert (0xFF, 0x00, 0x01) in seen, [entry for entry in seen if entry[0] >= 0xFE]


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic clears every table, and the first cycle after init works."""
    bench = await start(dut, 5)
    flows = bench.rng.sample(range(NUM_FLOWS), 32)
    await bench.setup_flows(flows[:16])
    await bench.run(500, flows)
    await bench.reset()
    await bench.run(600, flows, p_read=0.8, p_write=0.5, p_event=0.9)
    await bench.drain()


@cocotb.test()
async def test_same_flow_back_to_back(dut):
    """One flow, then three, hit every cycle with random kinds, commands included."""
    bench = await start(dut, 6)
    flows = [0x155, 0x2A3, 0x0F0]
    others = bench.rng.sample(range(NUM_FLOWS), 16)
    await bench.setup_flows(flows)
    await bench.run(2000, flows[:1], p_read=0.2, p_write=0.4, p_event=1.0, p_cmd=0.05,
                    read_flows=flows[:1] + others)
    await bench.run(4000, flows, p_read=0.3, p_write=0.5, p_event=1.0, p_cmd=0.05,
                    read_flows=flows + others)
    await bench.drain()
    dut._log.info("counts %s drops %s", bench.counts, bench.drop_reasons)
    # Each event reads and most write its bank, so one bank takes about one
    # event in two cycles once its write buffer is full.
    assert bench.counts["back_to_back"] > 600, bench.counts
    assert bench.counts["wakes"] > 150 and bench.counts["rsps"] > 20, bench.counts


RUN_LENGTH = 16
RUN_KINDS = (EV_ACK, EV_NACK, EV_GRANT, EV_CNP, EV_POST, EV_RTO)


async def same_flow_runs(bench, flows, commands):
    """Runs of RUN_LENGTH events of one kind on each flow, then mixed runs with a command in the middle."""
    lost = 0
    for flow in flows:
        for kind in RUN_KINDS:
            lost += await bench.flow_run(flow, [kind] * RUN_LENGTH)
        for command in commands:
            kinds = [bench.rng.choice(RUN_KINDS) for _ in range(RUN_LENGTH)]
            kinds[RUN_LENGTH // 2] = command
            lost += await bench.flow_run(flow, kinds)
    await bench.drain()
    return lost


@cocotb.test()
async def test_same_flow_runs(dut):
    """Runs of 16 events of one flow of every kind, and runs with a MODIFY, READ, TEARDOWN or SETUP in
    the middle, each event as soon as its bank takes it and every FB write checked field by field."""
    bench = await start(dut, 9)
    flows = [0x0A5, 0x1C3, 0x2F0]
    for flow, mode in zip(flows, (MODE_SENDER, MODE_HYBRID, MODE_PULL)):
        await bench.setup_flows([flow], mode)
    lost = await same_flow_runs(bench, flows, (EV_MODIFY, EV_READ, EV_MODIFY, EV_TEARDOWN, EV_SETUP))
    stats = bench.model.stats
    dut._log.info("counts %s drops %s model %s, %d cycles lost to a blocked bank", bench.counts,
                  bench.drop_reasons, stats, lost)
    assert bench.counts["back_to_back"] > 3 * 11 * RUN_LENGTH // 4, bench.counts
    assert bench.counts["fb_writes"] > 200 and stats["decrease"] > 0 and stats["increase"] > 0, \
        (bench.counts, stats)
    assert bench.counts["worst_latency"] <= LATENCY_BOUND, bench.counts


@cocotb.test()
async def test_same_flow_every_cycle(dut):
    """Runs of 16 events of one flow issue on 16 consecutive cycles, which needs the bank to take
    one event of the flow every cycle."""
    bench = await start(dut, 10)
    flow = 0x0A5
    await bench.setup_flows([flow], MODE_SENDER)
    lost = await same_flow_runs(bench, [flow], (EV_MODIFY,))
    dut._log.info("counts %s, %d cycles lost to a blocked bank", bench.counts, lost)
    assert lost == 0, f"{lost} cycles of the runs were lost to a blocked bank"


@cocotb.test()
async def test_runs_in_busy_bank(dut):
    """Runs of one flow among other flows of the same bank, with transmit reads and writes, so
    buffered writes are replaced, pinned and drained while the bank's room runs out."""
    bench = await start(dut, 11)
    flows = [f for f in range(NUM_FLOWS) if bank_of(f) == 7][:12]
    others = bench.rng.sample(range(NUM_FLOWS), 16)
    await bench.setup_flows(flows)
    await bench.run(5000, flows, p_read=0.25, p_write=0.5, p_event=0.95, p_cmd=0.01,
                    read_flows=flows + others, p_repeat=0.7)
    await bench.drain()
    dut._log.info("counts %s drops %s", bench.counts, bench.drop_reasons)
    assert bench.counts["back_to_back"] > 800 and bench.counts["blocked"] > 0, bench.counts
    assert bench.counts["fb_writes"] > 400, bench.counts


@cocotb.test()
async def test_sender_arithmetic(dut):
    """Sender and hybrid flows: decreases, increases and RTT samples, bit for bit."""

    # Half the classes have near limits and steep steps, so rates reach them.
    # The window steps follow an MTU below 4,096, so that a few halvings from
    # the BDP reach the MTU floor whatever MTU the seed draws.
    def tune(bench):
        unit = min(bench.mtu, 0x1000)
        for cls in range(0, 8, 2):
            bench.cls_cfg[cls].update(mode=MODE_SENDER if cls < 4 else MODE_HYBRID, md_shift=1,
                                      rate_min=0x10000, rate_max=0x400000, ai_rate=0x100000,
                                      bdp=4 * unit, window_max=0x30 * unit, ai_window=0xF * unit)

    bench = await start(dut, 7, tune)
    flows = bench.rng.sample(range(NUM_FLOWS), 24)
    await bench.setup_flows(flows)
    await bench.run(3000, flows, p_read=0.4, p_write=0.5, p_event=1.0, p_cmd=0.02)
    await bench.run(3000, flows[:3], p_read=0.3, p_write=0.5, p_event=1.0, p_cmd=0.02,
                    read_flows=flows)
    await bench.drain()
    stats = bench.model.stats
    dut._log.info("counts %s drops %s model %s restarts %s", bench.counts, bench.drop_reasons,
                  stats, bench.model.restarts)
    for name, value in stats.items():
        assert value > 0, f"{name} never seen: {stats}"
    for name, value in bench.model.restarts.items():
        assert value > 0, f"increasing ACK that {name} the rate never seen: {bench.model.restarts}"


@cocotb.test()
async def test_rate_change_then_marks(dut):
    """A MODIFY, then CNPs and ACKs on the next cycles: every write has the interval of its rate."""

    def tune(bench):
        for cfg in bench.cls_cfg:
            cfg.update(mode=MODE_SENDER, rate_min=256, md_shift=bench.rng.randrange(1, 4))

    bench = await start(dut, 8, tune)
    dut = bench.dut
    flow = 0x123
    await bench.setup_flows([flow])

    # An event waits while its bank is blocked (write buffer full)
    async def step(ev=None, read=False):
        while True:
            await FallingEdge(dut.clk)
            bench.check_outputs()
            bench.drive_idle()
            if read:
                dut.tx_rd_valid_i.value = 1
                dut.tx_rd_flow_i.value = flow
                bench.pending_reads[bench.cycle + READ_LATENCY] = flow
            await Timer(1, unit="ns")
            issued = ev is None or not (int(dut.bank_block_o.value) >> bank_of(flow)) & 1
            if ev is not None and issued:
                bench.issue(ev)
            if not issued:
                bench.counts["blocked"] += 1
            bench.tick()
            if issued:
                return

    for _ in range(60):
        modify = bench.command(EV_MODIFY, flow)
        modify["mode"] = bench.rng.choice([MODE_CLASS, MODE_SENDER, MODE_HYBRID])
        await step(modify)
        for _ in range(bench.rng.randrange(1, 6)):
            mark = {name: 0 for name in EVT.pos}
            mark.update(kind=bench.rng.choice([EV_CNP, EV_CNP, EV_ACK]), flow=flow,
                        gen=bench.model.get_fb(flow)["gen"], ecn=bench.rng.randrange(2),
                        ts_echo=(bench.now - bench.rng.randrange(64)) & MASK64,
                        offset=bench.model.get_fb(flow)["snd_una"])
            await step(mark)
        for _ in range(EFFECT_DELAY + 2):
            await step(read=True)
        await step(bench.command(EV_READ, flow))
        for _ in range(EFFECT_DELAY + 1):
            await step()
    await bench.drain()
    stats = bench.model.stats
    dut._log.info("counts %s model %s", bench.counts, stats)
    assert stats["decrease"] > 60 and bench.counts["rsps"] >= 120, (bench.counts, stats)


@cocotb.test()
async def test_raise_restarts(dut):
    """The wake of an ACK that raised the rate restarts its flow: an additive increase, one
    clamped to RATE_MAX, in sender and hybrid mode. An ACK at RATE_MAX or with AI_RATE 0, a
    NACK, an ACK with a mark and an ACK in pull mode wake without a restart."""
    rate = 0x10624DD  # one 4,096-byte packet per 3,992 cycles, Q8.24

    def tune(bench):
        for cfg in bench.cls_cfg:
            cfg.update(mode=MODE_SENDER, target_delay=1 << 12, rate_min=256, rate_max=MASK32,
                       ai_rate=0x28F5C28F, md_shift=1, bdp=1 << 20)
        bench.cls_cfg[1].update(ai_rate=0x1000000, rate_max=rate + 0x800000)
        bench.cls_cfg[2].update(mode=MODE_HYBRID)
        bench.cls_cfg[3].update(mode=MODE_PULL)
        bench.cls_cfg[4].update(ai_rate=0)

    bench = await start(dut, 9, tune)
    dut = bench.dut
    flows = {cls: 0x40 + 0x21 * cls for cls in range(5)}
    for cls, flow in flows.items():
        await bench.drain()
        ev = bench.command(EV_SETUP, flow)
        ev.update(mode=MODE_CLASS, acls=cls, rate=rate)
        await FallingEdge(dut.clk)
        bench.check_outputs()
        bench.drive_idle()
        bench.issue(ev)
        bench.tick()
        await bench.idle(EFFECT_DELAY + 2)
        fb = bench.model.get_fb(flow)
        snd_max = (fb["snd_una"] + (1 << 20)) & MASK32
        await bench.write_tx(flow, TX.pack({"snd_max": snd_max, "snd_nxt": snd_max,
                                            "gen": fb["gen"], "busy": 1}))

    # One event at a time: its wake and restart flag
    async def restart_of(flow, kind, ecn=0):
        await bench.drain()
        fb = bench.model.get_fb(flow)
        ev = {name: 0 for name in EVT.pos}
        ev.update(kind=kind, flow=flow, gen=fb["gen"], ecn=ecn,
                  offset=(fb["snd_una"] + 1000) & MASK32, ts_echo=(bench.now - 20) & MASK64)
        while True:
            await FallingEdge(dut.clk)
            bench.check_outputs()
            bench.drive_idle()
            await Timer(1, unit="ns")
            if not (int(dut.bank_block_o.value) >> bank_of(flow)) & 1:
                break
            bench.tick()
        bench.wakes.clear()
        bench.issue(ev)
        bench.tick()
        await bench.idle(EFFECT_DELAY + 2)
        assert len(bench.wakes) == 1 and bench.wakes[0][0] == flow, \
            f"flow {flow:#x}: wakes {bench.wakes}, want one"
        return bench.wakes[0][1]

    cases = [
        ("sender ACK, additive increase", flows[0], EV_ACK, 0, 1),
        ("sender ACK with ECN", flows[0], EV_ACK, 1, 0),
        ("sender NACK", flows[0], EV_NACK, 0, 0),
        ("sender ACK after the cut", flows[0], EV_ACK, 0, 1),
        ("sender ACK clamped to RATE_MAX", flows[1], EV_ACK, 0, 1),
        ("sender ACK at RATE_MAX", flows[1], EV_ACK, 0, 0),
        ("hybrid ACK, additive increase", flows[2], EV_ACK, 0, 1),
        ("pull ACK", flows[3], EV_ACK, 0, 0),
        ("sender ACK with AI_RATE 0", flows[4], EV_ACK, 0, 0),
    ]
    for name, flow, kind, ecn, want in cases:
        before = bench.model.get_fb(flow)["rate"]
        got = await restart_of(flow, kind, ecn)
        after = bench.model.get_fb(flow)["rate"]
        dut._log.info("%s: rate %#x -> %#x, restart %d", name, before, after, got)
        assert got == want, f"{name}: restart {got}, want {want} (rate {before:#x} -> {after:#x})"
    assert bench.model.get_fb(flows[1])["rate"] == rate + 0x800000
    await bench.drain()


@cocotb.test()
async def test_rto_checks(dut):
    """RTO checks among the other events, with RTOs short enough that many act: rewinds, RTS
    resends, rate cuts and backoff, and the answer of every check to the timer."""

    def tune(bench):
        rng = bench.rng
        for cfg in bench.cls_cfg:
            cfg["rto_min"] = rng.randrange(32, 200)
            cfg["rto_max"] = rng.randrange(cfg["rto_min"], 3000)
        bench.p_rto = 0.3

    bench = await start(dut, 12, tune)
    flows = bench.rng.sample(range(NUM_FLOWS), 40)
    await bench.setup_flows(flows[:32])
    await bench.run(3000, flows, p_read=0.4, p_write=0.3, p_event=0.6, p_cmd=0.02)
    await bench.run(2000, flows[:2], p_read=0.3, p_write=0.2, p_event=1.0, p_cmd=0.02,
                    read_flows=flows)
    await bench.drain()
    stats = bench.model.timer_stats
    dut._log.info("counts %s model %s", bench.counts, stats)
    for name in ("rto_rewind", "rto_resend", "rto_early", "rto_idle", "rto_disarm", "refresh"):
        assert stats[name] > 0, f"{name} never seen: {stats}"
