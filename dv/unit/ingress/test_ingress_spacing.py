"""Unit tests of the transmit share of event ingress when several sources feed one bank."""

import cocotb

from test_ingress import BANKS, CMD, EXT_FLOWS, INTERNAL_OPS, NUM_FLOWS, Bench, bank_of, hold_runs

BANK = 5
assert 0 <= BANK < BANKS
WINDOW = 3000
# Spacing leaves the pops one cycle in three of the bank. The cycles that start
# each spell of spacing, and those in which four FB writes of the bank wait,
# take a little of that. Two events joined in one cycle left about a fifth.
FREE_SHARE = 0.28


class OneBankBench(Bench):
    """Commands and RTO checks name flows of the bank that the ports feed."""

    def internal_flow(self):
        while True:
            flow = self.rng.randrange(EXT_FLOWS, NUM_FLOWS)
            if bank_of(flow) == self.one_bank:
                return flow

    def new_cmd(self):
        flow = self.internal_flow()
        key = self.next_seq()
        op = self.rng.choice(sorted(INTERNAL_OPS))
        return (flow, ("cmd", key), CMD.pack(rate=key, flow=flow, op=op))

    def new_rto(self):
        return (self.internal_flow(), ("rto", self.next_seq()))


async def measure_share(bench, name):
    """Bank free cycles and port rates over WINDOW cycles with pops waiting."""
    dut = bench.dut
    bench.pop_wait = 1
    await bench.cycles_wait(200)
    start, fb0, req0, issued0 = len(bench.holds), bench.fb_taken, bench.req_taken, \
        bench.model.issued
    await bench.cycles_wait(WINDOW)
    window = bench.holds[start:start + WINDOW]
    longest, free = hold_runs(window, BANK)
    fb = bench.fb_taken - fb0
    req = bench.req_taken - req0
    dut._log.info(f"FIGURE ingress_spacing_{name} bank free {free} of {len(window)} cycles, "
                  f"longest hold {longest}, feedback {fb}, requests {req}, "
                  f"issued {bench.model.issued - issued0}")
    if free < FREE_SHARE * len(window):
        bench.model.errors.append(f"{name}: bank {BANK} free in {free} of {len(window)} cycles")
    return fb, req


@cocotb.test()
async def test_share_both_ports(dut):
    """Distinct flows of one bank on both stream ports in every cycle, pops waiting: the bank is
    still free for the pops in one cycle of three, and both ports are served."""
    bench = Bench(dut, seed=21)
    bench.one_bank = BANK
    await bench.start()
    bench.fb_on = bench.req_on = True
    fb, req = await measure_share(bench, "both_ports")
    if min(fb, req) < 0.3 * max(fb, req):
        bench.model.errors.append(f"ports served unevenly: feedback {fb}, requests {req}")
    bench.pop_wait = 0
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_share_port_and_internal(dut):
    """Feedback of one bank in every cycle while commands and RTO checks of that bank always
    wait, pops waiting: the bank keeps one free cycle in three, and the internal events still
    join."""
    bench = OneBankBench(dut, seed=22)
    bench.one_bank = BANK
    await bench.start()
    bench.fb_on = bench.cmd_on = bench.rto_on = True
    issued0 = len(bench.issues)
    await measure_share(bench, "port_and_internal")
    internal = sum(1 for _, is_internal, _ in bench.issues[issued0:] if is_internal)
    if not internal:
        bench.model.errors.append("no command or check issued while spacing")
    bench.pop_wait = 0
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_share_all_sources(dut):
    """Both ports and both internal sources on one bank in every cycle, pops waiting."""
    bench = OneBankBench(dut, seed=23)
    bench.one_bank = BANK
    await bench.start()
    bench.fb_on = bench.req_on = bench.cmd_on = bench.rto_on = True
    await measure_share(bench, "all_sources")
    bench.pop_wait = 0
    await bench.drain()
    bench.check()

