import time

import cocotb
from cocotb.triggers import ClockCycles

from tb.desc import CmdOp
from tb.env import Env, figure
from tb.rx_model import FRAC, SLOTS_PER_CLASS, RxDatapath, RxModel, rts_word

RCC_BUILD = "layout"

MTU = 4096
SENDER_GEN = 1


async def start(dut, seed, budget):
    env = Env(dut, seed=seed, tx_stall=0.0, grant_stall=0.0, cycle_budget=budget)
    await env.start()
    rx = RxModel(env)
    return env, rx


async def rx_setup(env, rx, flow, cls):
    want = rx.expect_setup(flow, cls)
    result = await env.regs.command(CmdOp.RX_SETUP, flow, cls=cls, check=False)
    if result.error != want:
        env.scoreboard.error(f"RX_SETUP of flow {flow}: error {result.error}, expected {want}")


async def wait_until(env, predicate, limit, step=10):
    start = env.cycle
    while not predicate():
        if env.cycle - start > limit:
            return False
        await ClockCycles(env.dut.clk, step)
    return True


def finish(env, rx, wall):
    figure("grant_rules_wall_seconds", f"{time.time() - wall:.0f}")
    env.log.info("grants %d, bytes %d, worst token-bucket excess %.1f bytes, most senders "
                 "with outstanding bytes per class %s", rx.grants_seen, rx.grant_bytes,
                 rx.bucket_worst / FRAC, rx.max_outstanding_senders)
    env.finish()


# SLOT HELD UNTIL THE GRANT IS RECEIVED
# One grant per sender is outstanding at a time, and its RX_PROG follows 200
# to 300 cycles later, so every active sender holds granted bytes nearly all
# the time. The sender with the most demand is always the one that a small
# sender's RTS demotes.
HELD_LIMIT = 4096
BIG_DEMAND = 4 << 20
WORST_DEMAND = 64 << 20
RX_PROG_DELAY = (200, 300)
SMALL_DEMAND = (1000, 16000)
# The RTS of a small sender follows the RX_PROG that leaves the worst sender
# with nothing outstanding by this many cycles in turn, so that the demotion
# meets a grant chosen from that RX_PROG at every offset the pipeline allows.
RTS_OFFSETS = range(0, 10)
ROUNDS = 2
# A small sender takes at most four grants, each received within 300 cycles
ATTEMPT_LIMIT = 6000


@cocotb.test()
async def test_slot_held_until_grant_received(dut):
    """A demoted sender keeps its slot until a grant chosen just before the demotion is received,
    so no more than 8 senders of a class ever hold granted bytes."""
    wall = time.time()
    attempts = len(RTS_OFFSETS) * ROUNDS
    env, rx = await start(dut, seed=2201, budget=20000 + attempts * ATTEMPT_LIMIT)
    rng = env.rng
    cls = 2
    await rx.configure_class(cls, grant_limit=HELD_LIMIT)
    big = list(range(64, 64 + SLOTS_PER_CLASS))
    worst = big[-1]
    small = list(range(128, 128 + attempts))
    for flow in big + small:
        await rx_setup(env, rx, flow, cls)
    datapath = RxDatapath(env, rx, delay=RX_PROG_DELAY)
    datapath.enabled = set(big + small)
    for flow in big:
        demand = WORST_DEMAND if flow == worst else BIG_DEMAND
        env.send_fb(rts_word(flow, SENDER_GEN, demand))

    # A grant of the worst sender arms the next small sender's RTS, timed from the
    # RX_PROG that the datapath has just scheduled for that grant.
    attempt = dict(armed=False, index=0, sent=None, flow=None)

    def on_grant(cycle, state, length):
        if state.flow == worst and attempt["armed"]:
            attempt["armed"] = False
            index = attempt["index"]
            flow = small[index]
            offset = RTS_OFFSETS[index % len(RTS_OFFSETS)]
            demand = rng.randint(*SMALL_DEMAND)

            def send():
                attempt["sent"] = env.cycle
                env.send_fb(rts_word(flow, SENDER_GEN, demand))
            env.at(datapath.last[worst] + offset, send)
            attempt["flow"] = flow
        # The demoted sender gets no grant while the small sender holds its slot
        flow = attempt["flow"]
        if state.flow == worst and flow is not None and rx.entry(flow).first_grant is not None \
                and rx.entry(flow).remaining() + rx.entry(flow).outstanding() != 0:
            env.scoreboard.error(f"demoted sender {worst} granted at {cycle} while small "
                                 f"sender {flow} holds the slot")
    rx.grant_listeners.append(on_grant)

    if not await wait_until(env, lambda: all(rx.entry(f).grants for f in big), 2000):
        env.scoreboard.error("the eight first senders were not all granted")
    for index, flow in enumerate(small):
        attempt["index"] = index
        attempt["armed"] = True
        entry = rx.entry(flow)
        done = await wait_until(env, lambda: entry.demand_end and
                                entry.received_end == entry.demand_end, ATTEMPT_LIMIT)
        if not done:
            env.scoreboard.error(f"small sender {flow} not served within {ATTEMPT_LIMIT} "
                                 f"cycles of attempt {index}")
            break
        near = [cycle for cycle, _, _ in rx.entry(worst).grants
                if attempt["sent"] - RX_PROG_DELAY[1] <= cycle <= entry.first_grant]
        env.log.info("RTS of sender %d at %d, %d cycles after the RX_PROG of sender %d, "
                     "whose grants from %d on left at %s; first grant of %d at %d", flow,
                     attempt["sent"], RTS_OFFSETS[index % len(RTS_OFFSETS)], worst,
                     attempt["sent"] - RX_PROG_DELAY[1], near, flow, entry.first_grant)
    figure("slot_held_most_senders_outstanding", rx.max_outstanding_senders[cls],
           f"limit {SLOTS_PER_CLASS}")
    finish(env, rx, wall)
