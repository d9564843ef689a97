import cocotb

from tb.bench import bank_flows, bench, rate_raw
from tb.desc import DecKind, Mode
from tb.env import figure
from tb.model import TX_PIPE_DEPTH
from tb.scoreboard import REFUND_DELAY
from test_pull import end_checks, wait_for

MTU = 4096
HOLDER = 0
SLOW = 1
SLOW_QUANTUM = 64
# Every flow of the holding class sits in this context bank
BANK = 3
HOLDER_FLOWS = 32
HOLDER_PACKETS = 48
SLOW_FLOWS = 8
SLOW_PACKETS = 16


def slow_class_excess(stamps):
    """Largest excess of the slow class's pops over what its QUANTUM pays for.

    Its deficit grows by at most one QUANTUM per cycle, at its turn or when
    the turn passes over it, and each pop of a full MTU costs all of it.
    Before a pop it holds at most one QUANTUM, plus what it gained while the
    refund of an earlier pass without a decision (a SETUP pass) was in
    flight. Between pops i and j, (j - i) MTU must therefore be covered by
    QUANTUM x (cycles + 1 + REFUND_DELAY). A pass time lies between the pop
    and the end of the pass, so the pops may be up to TX_PIPE_DEPTH cycles
    further apart than the stamps. The stamps must come from passes that all
    make a full data decision, so that nothing is refunded between them.
    """
    worst = None
    for i, first in enumerate(stamps):
        for j in range(i + 1, len(stamps)):
            paid = SLOW_QUANTUM * (stamps[j] - first + TX_PIPE_DEPTH + 1 + REFUND_DELAY)
            excess = (j - i) * MTU - paid
            worst = excess if worst is None else max(worst, excess)
    return worst


@cocotb.test()
async def test_turn_back_to_impatient_holder(dut):
    """A class holds the turn with no poppable head while the only other class can pop but lacks
    deficit; after the patience the turn passes and comes back to the holder."""
    env, datapath, rx, host = await bench(dut, seed=911, budget=60000)
    # QUANTUM is checked against the MTU of its write, so a lower MTU lets the
    # slow class keep a QUANTUM far below the MTU that follows
    await env.regs.set_mtu(SLOW_QUANTUM)
    await env.regs.set_class(SLOW, quantum=SLOW_QUANTUM, bdp=1 << 30)
    await env.regs.set_mtu(MTU)
    await env.regs.set_class(HOLDER, bdp=1 << 30)

    # Holder heads wait on one bank's TX write buffer and on the ACKs it takes
    holders = bank_flows(BANK, HOLDER_FLOWS, start=0x0200)
    slow = [bank_flows(bank, 1, start=0x3000)[0] for bank in range(16) if bank != BANK]
    slow = slow[:SLOW_FLOWS]
    for cls, flows in ((HOLDER, holders), (SLOW, slow)):
        for flow in flows:
            await env.regs.setup(flow, mode=Mode.PULL, cls=cls, dest=flow & 0xFF,
                                 path=flow & 0xF, rate=rate_raw(250))

    data = {HOLDER: [], SLOW: []}
    order = []

    def listen(dec, ts, state):
        if dec.kind == DecKind.DATA and dec.cls in data:
            data[dec.cls].append((ts, dec.len, dec.seq + dec.len))
            order.append((dec.cls, dec.len))

    env.scoreboard.listeners.append(listen)
    for flow in holders:
        host.post(flow, HOLDER_PACKETS * MTU)
    for flow in slow:
        host.post(flow, SLOW_PACKETS * MTU)
    total = HOLDER_FLOWS * HOLDER_PACKETS + SLOW_FLOWS * SLOW_PACKETS
    if not await wait_for(env, lambda: len(order) >= total, 50000, step=100):
        env.scoreboard.error(f"only {len(order)} of {total} packets sent")

    # Byte bound for the holder, whose QUANTUM covers an MTU, while it is backlogged
    holder_bytes = HOLDER_FLOWS * HOLDER_PACKETS * MTU
    bound = SLOW_QUANTUM + MTU * (TX_PIPE_DEPTH + 1)
    sent_holder = 0
    since = 0
    worst = 0
    for cls, length in order:
        if cls == SLOW:
            since += length
            continue
        worst = max(worst, since)
        if since > bound:
            env.scoreboard.error(f"class {HOLDER} waited while class {SLOW} sent {since} bytes, "
                                 f"bound {bound}")
        since = 0
        sent_holder += length
        if sent_holder >= 0.9 * holder_bytes:
            break
    figure("arbiter_holder_wait_bytes", worst, f"<={bound}")

    # The slow class pops no faster than its QUANTUM pays for, checked while
    # every one of its flows is backlogged so that no pass goes without a decision
    slow_bytes = SLOW_PACKETS * MTU
    stamps = []
    for ts, length, end in data[SLOW]:
        if end >= slow_bytes or length != MTU:
            break
        stamps.append(ts)
    figure("arbiter_slow_class_decisions", len(data[SLOW]), SLOW_FLOWS * SLOW_PACKETS)
    figure("arbiter_slow_class_checked", len(stamps))
    if len(stamps) < SLOW_FLOWS * SLOW_PACKETS // 2:
        env.scoreboard.error(f"class {SLOW} made {len(stamps)} data decisions before its first "
                             f"flow ran out")
    else:
        excess = slow_class_excess(stamps)
        figure("arbiter_slow_class_excess_bytes", excess, "<=0")
        if excess > 0:
            env.scoreboard.error(f"class {SLOW} sent {excess} bytes beyond its QUANTUM of "
                                 f"{SLOW_QUANTUM} per cycle")
    await end_checks(env, holders + slow, drain_limit=20000)
    env.finish()
