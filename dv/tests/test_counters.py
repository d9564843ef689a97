import cocotb
from cocotb.triggers import ClockCycles

from tb.bench import bench, rate_raw
from tb.counters import (EVENT_COUNTERS, EVENT_EMPTY, EVENT_STRIDE, GRANT_WRITE_OFF, RX_DROPS,
                         CounterModel, read_counter)
from tb.desc import CmdOp, FbType, Mode, Policy, pack_fb, pack_req
from tb.env import figure
from tb.path_model import PathChecker
from tb.regs import OKAY, Regs

RCC_BUILD = "layout"

MTU = 4096
GRANT_TIMEOUT = 0x38


async def wait_for(env, condition, limit):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            return False
        await ClockCycles(env.dut.clk, 20)
    return True


@cocotb.test()
async def test_counters_mixed(dut):
    """Traffic in every class and mode, drops of every reason and receive-side grants: every
    counter against the models."""
    env, datapath, rx, host = await bench(dut, seed=51, budget=120000, tx_stall=0.05,
                                          duplicate=0.05, loss=0.02, cnp=0.05, ecn=0.1)
    regs = env.regs
    checker = PathChecker(env)
    counts = CounterModel(env)
    checker.probe_listeners.append(counts.on_probe)
    rng = env.rng
    num_flows = env.model.build.num_flows
    num_dests = env.model.build.num_dests

    # Two flows per class; classes 2 and 3 in sender mode so that CNPs are taken
    flows = []
    for cls in range(8):
        mode = Mode.SENDER if cls in (2, 3) else Mode.PULL
        for index in range(2):
            flow = 16 * cls + index + 1
            policy = (Policy.SPRAY, Policy.FIXED, Policy.FLOWLET)[(cls + index) % 3]
            await regs.setup(flow, mode=mode, cls=cls, policy=policy, dest=rng.randrange(num_dests),
                             path=rng.randrange(16), rate=rate_raw(rng.choice((20, 60, 120))))
            flows.append(flow)
    for flow in flows:
        env.after(rng.randint(10, 400), lambda flow=flow: host.post(flow, rng.randint(4, 24) * MTU))

    # Receive side: one entry per class, announced by RTS only, then completed by RX_PROG
    receivers = {900 + cls: cls for cls in range(8)}
    for flow, cls in receivers.items():
        await regs.command(CmdOp.RX_SETUP, flow, cls=cls)
    demand = {flow: rng.randint(2, 6) * MTU for flow in receivers}
    for flow in receivers:
        env.send_fb(pack_fb(FbType.RTS, flow, gen=3, offset=demand[flow]))
    # Receive-side drops: an entry never set up, and another generation
    env.send_fb(pack_fb(FbType.RTS, 950, gen=1, offset=MTU))
    env.send_fb(pack_fb(FbType.RX_PROG, 951, gen=1, offset=MTU))
    await ClockCycles(dut.clk, 50)
    env.send_fb(pack_fb(FbType.RTS, 900, gen=4, offset=demand[900] + MTU))
    rx_drops = 3
    # One more entry whose grants are never answered: a grant timeout writes them off
    stale, stale_demand = 908, 3 * MTU
    await regs.wr(Regs.cls_reg(6, GRANT_TIMEOUT), 3000)
    await regs.command(CmdOp.RX_SETUP, stale, cls=6)
    env.send_fb(pack_fb(FbType.RTS, stale, gen=9, offset=stale_demand))

    # Ingress drops of every reason, and pipeline drops
    words = [
        pack_fb(0, 1, 0), pack_fb(9, 1, 0),
        pack_fb(FbType.ACK, 1, 1, offset=MTU, rsvd=2),
        pack_fb(FbType.ACK, num_flows, 0, offset=MTU),
        pack_fb(FbType.PROBE_ACK, 0, dest=num_dests),
        pack_fb(FbType.ACK, 700, 0, offset=MTU),             # Invalid, class 0
        pack_fb(FbType.GRANT, 17, 77, offset=MTU),           # Gen, class 1
        pack_fb(FbType.GRANT, 33, env.model.flow(33).gen, offset=(1 << 30) + (1 << 20)),  # Range
        pack_fb(FbType.CNP, 65, env.model.flow(65).gen),     # Unsupported, class 4
    ]
    for word in words:
        env.send_fb(word)
        await ClockCycles(dut.clk, 20)
    # Marks count on every accepted event with ecn or cnp set, GRANTs included
    await regs.setup(500, mode=Mode.PULL, cls=7, policy=Policy.FIXED, dest=1, path=1,
                     rate=rate_raw(10))
    env.send_fb(pack_fb(FbType.GRANT, 500, env.model.flow(500).gen, offset=MTU, ecn=1))
    await ClockCycles(dut.clk, 20)
    env.send_fb(pack_fb(FbType.GRANT, 500, env.model.flow(500).gen, offset=2 * MTU, cnp=1))
    await ClockCycles(dut.clk, 20)
    env.send_req(pack_req(1, 0, MTU, kind=3))
    env.send_req(pack_req(num_flows + 5, 0, MTU))
    await ClockCycles(dut.clk, 40)

    # Grants of every receive entry leave before the RX_PROG that completes it
    def granted():
        counts.sync_grants()
        return all(counts.granted.get((flow, 3)) == demand[flow] for flow in receivers)

    if not await wait_for(env, granted, 20000):
        env.scoreboard.error(f"grants of the receive entries {counts.granted}, demand {demand}")
    for flow in receivers:
        env.send_fb(pack_fb(FbType.RX_PROG, flow, gen=3, offset=demand[flow]))

    if not await env.drain(limit=60000, quiet_cycles=1500):
        env.scoreboard.error("traffic did not drain")
    if not await wait_for(env, lambda: counts.sync_grants() or
                          counts.granted.get((stale, 9)) == stale_demand, 5000):
        env.scoreboard.error(f"entry {stale} granted {counts.granted.get((stale, 9))} of "
                             f"{stale_demand}")
    await ClockCycles(dut.clk, 3000 + 67 + 100)
    counts.globals[RX_DROPS] = rx_drops
    counts.globals[GRANT_WRITE_OFF] = stale_demand
    misses = await counts.check(regs)
    totals = {field: sum(counts.events[c][field] for c in range(8))
              for field in ("ack", "nack", "grant", "cnp", "post", "marks", "grants",
                            "grant_bytes", "invalid", "gen", "range", "unsupported")}
    figure("counter_events", " ".join(f"{k}={v}" for k, v in totals.items()))
    figure("counter_drops", " ".join(f"{r.name}={n}" for r, n in counts.drops.items()))
    figure("counter_mismatches", misses, "expected 0")
    env.finish()


@cocotb.test()
async def test_empty_event_offsets(dut):
    """Offsets 0x68 to 0x7F of a class event block read 0."""
    env, datapath, rx, host = await bench(dut, seed=52, budget=60000, tx_stall=0.0)
    regs = env.regs
    for cls in (0, 7):
        for offset in EVENT_EMPTY:
            address = EVENT_COUNTERS + EVENT_STRIDE * cls + offset
            value = await read_counter(regs, address)
            if value != 0:
                env.scoreboard.error(f"empty event offset {address:#06x} reads {value:#x}")
    env.finish()


class IrqWatch:
    """Cycles at which the irq output changes."""

    def __init__(self, env):
        self.env = env
        self.level = 0
        self.changes = []
        env.cycle_hooks.append(self.on_cycle)

    def on_cycle(self, cycle):
        level = int(str(self.env.dut.irq.value) == "1")
        if level != self.level:
            self.changes.append((cycle, level))
            self.level = level

    def check(self, level, since, within, what):
        """irq at level no later than within cycles after since, and held there."""
        late = [c for c, v in self.changes if c > since + within]
        if self.level != level or late:
            self.env.scoreboard.error(f"{what}: irq {self.level}, changes after cycle "
                                      f"{since + within}: {late[:4]}")


@cocotb.test()
async def test_interrupts(dut):
    """Each interrupt source, IRQ_ENABLE masking, write-one-to-clear and irq timing."""
    env, datapath, rx, host = await bench(dut, seed=54, budget=40000, tx_stall=0.0)
    regs = env.regs
    watch = IrqWatch(env)
    irq_status, irq_enable = 0x0018, 0x001C

    # An ingress drop sets bit 0, which stays masked until enabled
    env.send_fb(pack_fb(0, 1, 0))
    await ClockCycles(dut.clk, 40)
    status = await regs.rd(irq_status)
    if status != 0x1:
        env.scoreboard.error(f"IRQ_STATUS {status:#x} after an ingress drop, expected 0x1")
    watch.check(0, env.cycle, 0, "ingress drop with IRQ_ENABLE 0")
    await regs.wr(irq_enable, 0x1)
    done = env.cycle
    await ClockCycles(dut.clk, 10)
    watch.check(1, done, 2, "IRQ_ENABLE[0] set with IRQ_STATUS[0] pending")
    await regs.wr(irq_enable, 0x6)
    done = env.cycle
    await ClockCycles(dut.clk, 10)
    watch.check(0, done, 2, "IRQ_ENABLE[0] cleared")

    # A command error sets bit 1, and writing 1 to bit 0 leaves it
    await regs.command(CmdOp.TEARDOWN, 999)
    await ClockCycles(dut.clk, 10)
    status = await regs.rd(irq_status)
    if status != 0x3:
        env.scoreboard.error(f"IRQ_STATUS {status:#x} after a command error, expected 0x3")
    watch.check(1, env.cycle, 2, "command error with IRQ_ENABLE[1]")
    await regs.wr(irq_status, 0x1)
    await ClockCycles(dut.clk, 10)
    watch.check(1, env.cycle, 2, "bit 0 cleared, bit 1 still set")
    # Reserved bits of a clear are ignored
    resp = await regs.write(irq_status, 0xFFFFFFF8 | 0x2)
    if resp != OKAY:
        env.scoreboard.error(f"IRQ_STATUS clear with reserved bits answered {int(resp)}")
    done = env.cycle
    await ClockCycles(dut.clk, 10)
    status = await regs.rd(irq_status)
    if status != 0:
        env.scoreboard.error(f"IRQ_STATUS {status:#x} after both bits were cleared")
    watch.check(0, done, 2, "IRQ_STATUS cleared")

    # A drop in every cycle around a clear keeps bit 0 set
    await regs.wr(irq_enable, 0x1)
    for _ in range(60):
        env.send_fb(pack_fb(12, 1, 0))
    await ClockCycles(dut.clk, 10)
    await regs.wr(irq_status, 0x1)
    await ClockCycles(dut.clk, 60)
    status = await regs.rd(irq_status)
    if not status & 1:
        env.scoreboard.error("IRQ_STATUS[0] lost to a clear while drops kept arriving")
    watch.check(1, env.cycle, 0, "drops after a clear")
    figure("irq_changes", len(watch.changes))
    env.finish()
