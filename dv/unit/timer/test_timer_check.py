"""RTO check rules of the feedback pipeline against the rules of Timer unit and RTO."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

TOPLEVEL = "tb_timer_check"

MASK = 0xFFFFFFFF
CLASS, PULL, SENDER, HYBRID = 0, 1, 2, 3
REFRESH, DISARM, REARM, CLEAR = 0, 1, 2, 3


def later(a, b):
    """a is beyond b in the serial order of 32-bit offsets."""
    diff = (a - b) & MASK
    return diff != 0 and diff < (1 << 31)


def effective_mode(mode, class_mode):
    if mode != CLASS:
        return mode
    return PULL if class_mode == CLASS else class_mode


def expected(case):
    """What a check does, from the specification's rules."""
    mode = effective_mode(case["mode"], case["class_mode"])
    una, grant_end, post_end = case["snd_una"], case["grant_end"], case["post_end"]
    in_flight = not case["tx_stale"] and later(case["snd_max"], una)

    # Backlog from snd_una, cut at grant_end as the pass cuts it, and in
    # hybrid mode held to max(window, MTU) as the pass holds it
    starved = False
    if mode in (PULL, HYBRID) and later(post_end, una):
        length = min(case["mtu"], (post_end - una) & MASK)
        if later((una + length) & MASK, grant_end) and later(grant_end, una):
            length = (grant_end - una) & MASK
        credited = not later((una + length) & MASK, grant_end) and \
            (mode != HYBRID or length <= max(case["window"], case["mtu"]))
        starved = not credited
    waiting = case["valid"] and (in_flight or starved)

    rto = min(max(case["rto"], case["rto_min"]), case["rto_max"])
    prog_elapsed = (case["stamp"] - case["last_prog"]) & MASK
    reached = prog_elapsed >= rto and (case["tx_stale"] or case["idle_elapsed"] >= rto)
    acted = waiting and reached

    result = {"request": 1, "answer": 1, "kind": REARM, "from_prog": 0, "from_idle": 0,
              "backoff": int(acted), "rto_event": int(acted and in_flight),
              "rts_resend": int(acted and not in_flight)}
    if not case["valid"] or (not waiting and post_end == una):
        result["kind"] = DISARM
    elif waiting and not reached:
        idle_later = not case["tx_stale"] and case["idle_elapsed"] < prog_elapsed
        result["from_idle"] = int(idle_later)
        result["from_prog"] = int(not idle_later)
    if acted:
        result["write"] = 1
        result["wake"] = 1
        result["last_prog"] = case["stamp"]
        if in_flight:
            result["rewind_off"] = una
            result["rewind_cnt"] = (case["rewind_cnt"] + 1) % 16
        else:
            result["rts_cnt"] = (case["rts_cnt"] + 1) % 16
    else:
        result["write"] = 0
        result["wake"] = 0
    return result


def base_case():
    return {"valid": 1, "mode": PULL, "class_mode": PULL, "snd_una": 0x1000,
            "grant_end": 0x1000, "post_end": 0x1000, "window": 1 << 20, "rto": 2000,
            "last_prog": 0, "rewind_cnt": 3, "rts_cnt": 7, "tx_stale": 0, "snd_max": 0x1000,
            "idle_elapsed": 5000, "stamp": 5000, "check": 4096, "mtu": 4096,
            "rto_min": 2000, "rto_max": 16000}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.errors = []
        self.count = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        self.drive(base_case())
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive(self, case):
        dut = self.dut
        # The check's outcome does not depend on the MTU, so the harness has no port for it
        for name in ("mode", "class_mode", "snd_una", "grant_end", "post_end", "window", "rto",
                     "last_prog", "rewind_cnt", "rts_cnt", "snd_max", "idle_elapsed", "stamp",
                     "rto_min", "rto_max"):
            getattr(dut, f"{name}_i").value = case[name]
        dut.valid_i.value = case["valid"]
        dut.tx_stale_i.value = case["tx_stale"]
        dut.check_i.value = case["check"]

    async def run(self, case, label):
        self.drive(case)
        await ReadOnly()
        want = expected(case)
        seen = {name: int(getattr(self.dut, f"{name}_o").value) for name in want}
        wrong = {name: (seen[name], want[name]) for name in want if seen[name] != want[name]}
        self.count += 1
        if wrong:
            text = f"{label}: {wrong} (seen, expected) for {case}"
            if len(self.errors) < 10:
                cocotb.log.error(text)
            self.errors.append(text)
        await FallingEdge(self.dut.clk)

    def finish(self):
        cocotb.log.info(f"{self.count} checks applied, {len(self.errors)} wrong")
        assert not self.errors, f"{len(self.errors)} wrong outcomes, first: {self.errors[0]}"


def cut_case(mode, grant_gap, post_gap, window=1 << 20):
    """Nothing in flight, grant_end grant_gap bytes past snd_una, time reached."""
    case = base_case()
    case.update(mode=mode, snd_una=0xFFFFF000, snd_max=0xFFFFF000, window=window)
    case["grant_end"] = (case["snd_una"] + grant_gap) & MASK
    case["post_end"] = (case["snd_una"] + post_gap) & MASK
    return case


@cocotb.test()
async def test_check_cut_credit(dut):
    """A backlog that a packet cut at grant_end can send is credited, so no RTS resend."""
    bench = Bench(dut)
    await bench.start()
    for mode in (PULL, HYBRID):
        # cut packets of 1 and 1,904 bytes, with more or less backlog than an MTU
        for grant_gap, post_gap in ((1, 16384), (1904, 16384), (1904, 3000), (4095, 8192)):
            await bench.run(cut_case(mode, grant_gap, post_gap), f"cut mode {mode}")
        # nothing granted beyond snd_una: the RTS is resent
        await bench.run(cut_case(mode, 0, 16384), f"ungranted mode {mode}")
    bench.finish()


@cocotb.test()
async def test_check_hybrid_window_below_mtu(dut):
    """A hybrid flow with a grant beyond snd_una and a window below its packet is credited,
    as its pass is, so a check finds it not waiting and resends no RTS."""
    bench = Bench(dut)
    await bench.start()
    for window in (0, 1, 1903, 2999, 4095):
        # cut packet of 1,904 bytes, backlog of 3,000 bytes, and a whole MTU
        await bench.run(cut_case(HYBRID, 1904, 16384, window=window), f"cut, window {window}")
        await bench.run(cut_case(HYBRID, 8192, 3000, window=window), f"backlog, window {window}")
        await bench.run(cut_case(HYBRID, 8192, 16384, window=window), f"MTU, window {window}")
    # nothing granted: the window does not matter, and the RTS is resent
    await bench.run(cut_case(HYBRID, 0, 16384, window=100), "ungranted, window 100")
    bench.finish()


def random_case(rng):
    case = base_case()
    una = rng.choice([rng.getrandbits(32), MASK - rng.randrange(8192), rng.randrange(8192)])

    def near():
        return (una + rng.choice([0, 0, rng.randrange(-4096, 20000), rng.randrange(1, 4097),
                                  rng.randrange(-8, 8)])) & MASK

    rto_min = rng.choice([16, 2000, rng.randrange(1, 5000)])
    stamp = rng.getrandbits(32)
    case.update(
        valid=int(rng.random() < 0.9),
        mode=rng.randrange(4),
        class_mode=rng.randrange(4),
        snd_una=una,
        grant_end=near(),
        post_end=near(),
        window=rng.choice([0, 1904, 4096, rng.randrange(1 << 16), rng.randrange(1 << 24)]),
        rto=rng.choice([0, rng.randrange(1, 40000)]),
        stamp=stamp,
        last_prog=(stamp - rng.choice([rng.randrange(0, 40000), rng.getrandbits(32)])) & MASK,
        rewind_cnt=rng.randrange(16),
        rts_cnt=rng.randrange(16),
        tx_stale=int(rng.random() < 0.2),
        snd_max=near(),
        idle_elapsed=rng.choice([rng.randrange(0, 40000), rng.getrandbits(31)]),
        check=rng.getrandbits(32),
        mtu=rng.choice([4096, 1500, rng.randrange(64, 9001)]),
        rto_min=rto_min,
        rto_max=rto_min + rng.choice([0, rng.randrange(0, 30000)]),
    )
    return case


@cocotb.test()
async def test_check_random(dut):
    """Random words against the check rules: act, re-arm base, disarm, credit with the cut."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(71)
    for index in range(6000):
        await bench.run(random_case(rng), f"random {index}")
    bench.finish()
