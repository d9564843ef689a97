from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import adopt_intervals, bench, rate_raw
from tb.desc import Mode
from tb.env import figure
from tb.model import FRAC

RCC_BUILDS = "layout full narrow"

MTU = 4096
# A flow made due by a flow command is due from 16 cycles after its CMD_OP
# write (Service bound).
COMMAND_LEAD = 16
# The MODIFY comes this long after the flow's first packet.
MODIFY_AFTER = 300
LEVEL1_SPAN = 1 << 20


@dataclass
class Case:
    flow: int
    cls: int
    spacing: int  # cycles per MTU packet before the MODIFYs
    rates: tuple  # cycles per packet of each MODIFY
    posted: int = 3  # packets posted at the start
    later: int = 0  # packets posted after the MODIFYs
    after: int = MODIFY_AFTER  # cycles from the first packet to the MODIFY


def spacing_of(env, length, interval):
    """Whole cycles of S, which is clamped to a quarter of the stored-time range."""
    return min(-(-length * interval // FRAC), 1 << (env.model.build.stamp_w - 2))


async def wait_records(env, state, count, limit):
    start = env.cycle
    while len(state.record) < count and env.cycle - start < limit:
        await ClockCycles(env.dut.clk, 10)
    return len(state.record) >= count


async def run_case(env, host, case):
    """One flow: its first packet, then each MODIFY in turn, and the packets after."""
    error = env.scoreboard.error
    await env.regs.setup(case.flow, mode=Mode.PULL, cls=case.cls, dest=case.cls, path=case.cls,
                         rate=rate_raw(MTU / case.spacing))
    state = env.model.flow(case.flow)
    state.record = []
    await adopt_intervals(env, [case.flow])
    old_interval = state.interval_raw
    host.post(case.flow, case.posted * MTU)
    if not await wait_records(env, state, 1, 4000):
        error(f"flow {case.flow}: no first packet")
        return
    first_ts, first_len, _ = state.record[0]
    old_time = first_ts + spacing_of(env, first_len, old_interval)

    # MODIFY the rate after the first packet, then once more for each
    # further rate, each as soon as the one before completes.
    while env.now() < first_ts + case.after:
        await ClockCycles(env.dut.clk, 1)
    issued = None
    for cycles in case.rates:
        result = await env.regs.modify(case.flow, mode=Mode.PULL, cls=case.cls,
                                       path=case.cls, rate=rate_raw(MTU / cycles))
        issued = result.issue_now
    await adopt_intervals(env, [case.flow])
    interval = state.interval_raw
    if case.later:
        await ClockCycles(env.dut.clk, 40)
        post_now = env.now()
        host.post(case.flow, case.later * MTU)
        issued = max(issued, post_now)

    # The second packet is due at the new eligible time, or 16 cycles after
    # the MODIFY (or the later POST) if that is later, in whichever level the
    # flow waits.
    eligible = first_ts + spacing_of(env, first_len, interval)
    due = max(eligible, issued + COMMAND_LEAD)
    wait = max(due, old_time) - env.now() + 4000
    if not await wait_records(env, state, 2, wait):
        error(f"flow {case.flow}: second packet, due at {due}, not sent by {env.now()} "
              f"(old time {old_time})")
        return
    ts, length, _ = state.record[1]
    bound = env.scoreboard.service_bound(state, due, ts)
    figure(f"modify_wait_flow{case.flow}", ts - due,
           f"<={bound}, old entry {old_time - issued} ahead")
    if ts < eligible:
        error(f"flow {case.flow}: second packet at {ts} before its eligible time {eligible}")
    if ts > due + bound:
        error(f"flow {case.flow}: second packet at {ts}, due at {due} with service bound "
              f"{bound}, old time {old_time}")

    # The third packet follows the new spacing from the chain of eligible times
    if not await wait_records(env, state, 3, spacing_of(env, length, interval) + 4000):
        error(f"flow {case.flow}: no third packet")
        return
    next_due = max(ts, eligible) + spacing_of(env, length, interval)
    third = state.record[2][0]
    bound = env.scoreboard.service_bound(state, next_due, third)
    if third < eligible + spacing_of(env, length, interval):
        error(f"flow {case.flow}: third packet at {third} before its eligible time")
    if third > next_due + bound:
        error(f"flow {case.flow}: third packet at {third}, due by {next_due}, bound {bound}")


async def modify_run(dut, seed, cases):
    env, datapath, rx, host = await bench(dut, seed=seed, budget=400000, tx_stall=0.0,
                                          receiver=False)
    for case in cases:
        await run_case(env, host, case)
    await env.drain(limit=20000, quiet_cycles=1000)
    for case in cases:
        await env.regs.check_flow(case.flow, exact=False)
    env.finish()


@cocotb.test()
async def test_modify_level1(dut):
    """A pull flow at one packet per 6,000 to 20,000 cycles, listed in level 1, sends
    its next packet within the service bound of a MODIFY to one per 100 cycles."""
    cases = [Case(0x40 + index, 1 + index, spacing, (100,))
             for index, spacing in enumerate((6000, 12000, 20000))]
    await modify_run(dut, 901, cases)


@cocotb.test()
async def test_modify_far_again(dut):
    """MODIFYs to spacings still beyond level 0, shorter and longer, and two MODIFYs
    in a row, while the old level-1 entries wait."""
    cases = [
        Case(0x50, 1, 20000, (5000,)),
        Case(0x51, 2, 6000, (30000,)),
        Case(0x52, 3, 20000, (10000, 100)),
    ]
    await modify_run(dut, 902, cases)


@cocotb.test()
async def test_modify_other_levels(dut):
    """A flow in the overflow list, a flow listed in level 0, and a flow asleep with a
    far stored time that a POST wakes after the MODIFY."""
    cases = [
        Case(0x60, 4, 800, (100,)),
        Case(0x61, 5, 20000, (100,), posted=1, later=2),
        # The narrow build clamps this spacing to 2^18 cycles, inside the level-1 span, so
        # there the flow waits in level 1 at the clamp instead of in the overflow list.
        Case(0x62, 6, LEVEL1_SPAN + 100000, (100,)),
    ]
    await modify_run(dut, 903, cases)


@cocotb.test()
async def test_modify_level0(dut):
    """A pull flow at one packet per 500 to 900 cycles, listed in level 0 for its
    second packet, sends it within the service bound of a MODIFY 83 cycles after
    its first packet to one per 100 cycles, and a flow raised twice in a row
    within one level-0 span does so after the second raise."""
    cases = [Case(0x70 + index, 1 + index, spacing, (100,), after=83)
             for index, spacing in enumerate((666, 500, 700, 900))]
    cases.append(Case(0x78, 6, 900, (400, 100), after=83))
    await modify_run(dut, 904, cases)
