from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi.constants import AxiResp

from .desc import CmdOp, Drop, Mode, Policy, READ_WORDS, cmd_args_word, unpack_read
from .model import TimeBase, interval_in_bound, order_sums

# The command bound of Flow commands. A test measures it from the CMD_OP
# write's response to the read that finds the command done.
COMMAND_CYCLES = 256
OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR


@dataclass
class CmdResult:
    error: bool
    gen: int
    status: int
    fb: object = None
    tx: object = None
    issue_now: int = None
    done_now: int = None
    cycles: int = 0


class MasterAccess:
    """Register access through the AXI4-Lite master model."""

    def __init__(self, master):
        self.master = master

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def write(self, address, value):
        response = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(response.resp)


class RawAccess:
    """Cycle-exact AXI4-Lite access, for a transfer offered while reset ends."""

    def __init__(self, dut):
        self.dut = dut
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready", "awaddr", "araddr",
                     "wdata", "awprot", "arprot"):
            getattr(dut, f"s_axil_{name}").value = 0
        dut.s_axil_wstrb.value = 0xF

    def offer_read(self, address):
        self.dut.s_axil_araddr.value = address
        self.dut.s_axil_arvalid.value = 1
        self.dut.s_axil_rready.value = 1

    def offer_write(self, address, value):
        dut = self.dut
        dut.s_axil_awaddr.value = address
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value & 0xFFFFFFFF
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1

    async def read(self, address, offered=False, limit=1000):
        dut = self.dut
        if not offered:
            self.offer_read(address)
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if str(dut.s_axil_arvalid.value) == "1" and str(dut.s_axil_arready.value) == "1":
                dut.s_axil_arvalid.value = 0
            if str(dut.s_axil_rvalid.value) == "1" and str(dut.s_axil_rready.value) == "1":
                dut.s_axil_rready.value = 0
                return int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
        raise AssertionError(f"no read response from {address:#06x} in {limit} cycles")

    async def write(self, address, value, offered=False, limit=1000):
        dut = self.dut
        if not offered:
            self.offer_write(address, value)
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if str(dut.s_axil_awvalid.value) == "1" and str(dut.s_axil_awready.value) == "1":
                dut.s_axil_awvalid.value = 0
            if str(dut.s_axil_wvalid.value) == "1" and str(dut.s_axil_wready.value) == "1":
                dut.s_axil_wvalid.value = 0
            if str(dut.s_axil_bvalid.value) == "1" and str(dut.s_axil_bready.value) == "1":
                dut.s_axil_bready.value = 0
                return int(dut.s_axil_bresp.value)
        raise AssertionError(f"no write response from {address:#06x} in {limit} cycles")


class _OpWrite:
    """Cycle of the next CMD_OP write, taken when both its address and data are."""

    def __init__(self, dut, address):
        self.dut = dut
        self.address = address
        self.cycle = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        from .env import CLOCK_PERIOD_NS

        dut = self.dut
        address = data = False
        while True:
            await RisingEdge(dut.clk)
            if str(dut.s_axil_awvalid.value) == "1" and str(dut.s_axil_awready.value) == "1" \
                    and (int(dut.s_axil_awaddr.value) & ~3) == self.address:
                address = True
            if str(dut.s_axil_wvalid.value) == "1" and str(dut.s_axil_wready.value) == "1":
                data = True
            if address and data:
                self.cycle = int(get_sim_time(unit="ns")) // CLOCK_PERIOD_NS
                return


def class_drops(outcome):
    """Class counter changes of one order's event outcomes."""
    counts = Counter()
    for _, _, reason, cls in outcome:
        if reason == Drop.DUPLICATE:
            counts[(cls, "duplicates")] += 1
        elif reason != Drop.NONE:
            counts[(cls, "drops")] += 1
    return counts


class Regs:
    # REGISTER MAP
    ID = 0x0000
    VERSION = 0x0004
    CTRL = 0x0008
    STATUS = 0x000C
    TIME_LO = 0x0010
    TIME_HI = 0x0014
    IRQ_STATUS = 0x0018
    IRQ_ENABLE = 0x001C
    MTU = 0x0020
    UNREACH = 0x0024
    FLOWLET_GAP = 0x0028
    FB_LAT_MAX = 0x0060
    CMD_FLOW = 0x0040
    CMD_ARGS = 0x0044
    CMD_DEST = 0x0048
    CMD_RATE = 0x004C
    CMD_OP = 0x0050
    CMD_STATUS = 0x0054
    FB_LAT_MAX = 0x0060
    CMD_DATA = 0x0080
    CLASS_BASE = 0x0100
    CLASS_STRIDE = 0x0040
    CLS_MODE = 0x0000
    CLS_QUANTUM = 0x0004
    CLS_BDP = 0x0008
    CLS_MAX_LAG = 0x000C
    CLS_SENDER = {"target_delay": 0x0010, "md_shift": 0x0014, "ai_rate": 0x0018,
                  "ai_window": 0x001C, "rate_min": 0x0020, "rate_max": 0x0024,
                  "window_max": 0x0028, "rto_min": 0x002C, "rto_max": 0x0030}
    COUNT_BASE = 0x1000
    COUNT_CLASS_STRIDE = 0x20
    COUNT_DROP_BASE = 0x1100

    ID_VALUE = 0x52434301
    VERSION_VALUE = 0x00010000

    POLL_LIMIT = 400

    def __init__(self, env, access):
        self.env = env
        self.access = access
        self.staged = {}

    def forget(self):
        self.staged = {}

    @classmethod
    def cls_reg(cls, class_index, offset):
        return cls.CLASS_BASE + cls.CLASS_STRIDE * class_index + offset

    @classmethod
    def counter(cls, class_index, index):
        return cls.COUNT_BASE + cls.COUNT_CLASS_STRIDE * class_index + 8 * index

    @classmethod
    def drop_counter(cls, reason):
        return cls.COUNT_DROP_BASE + 8 * int(reason)

    # ACCESS
    async def read(self, address):
        return await self.access.read(address)

    async def write(self, address, value):
        return await self.access.write(address, value)

    async def rd(self, address):
        value, resp = await self.read(address)
        if resp != OKAY:
            self.env.scoreboard.error(f"read of {address:#06x} answered {resp}")
        return value

    async def wr(self, address, value):
        resp = await self.write(address, value)
        if resp != OKAY:
            self.env.scoreboard.error(f"write of {value:#x} to {address:#06x} answered {resp}")
        return resp

    async def read64(self, address):
        low = await self.rd(address)
        high = await self.rd(address + 4)
        return (high << 32) | low

    # CONFIGURATION, MIRRORED INTO THE MODEL
    async def set_time(self, value):
        await self.wr(self.TIME_LO, value & 0xFFFFFFFF)
        await self.wr(self.TIME_HI, (value >> 32) & 0xFFFFFFFF)
        # The write response follows the load by a cycle or two.
        self.env.model.time.set(value, self.env.cycle - 1)
        self.env.model.time_written()

    async def set_mtu(self, mtu):
        resp = await self.write(self.MTU, mtu)
        if 64 <= mtu <= 9216:
            if resp != OKAY:
                self.env.scoreboard.error(f"MTU {mtu} refused")
            self.env.model.mtu = mtu
        return resp

    async def set_class(self, class_index, mode=None, policy=None, quantum=None, bdp=None,
                        max_lag=None, **sender):
        config = self.env.model.classes[class_index]
        # Sender-mode registers, in an order that keeps every write legal
        order = ("rate_max", "rate_min", "window_max", "rto_max", "rto_min", "target_delay",
                 "md_shift", "ai_rate", "ai_window")
        for name in order:
            if name in sender and sender[name] is not None:
                await self.wr(self.cls_reg(class_index, self.CLS_SENDER[name]), sender[name])
                setattr(config, name, sender[name])
        unknown = set(sender) - set(order)
        if unknown:
            raise ValueError(f"unknown class fields {unknown}")
        if mode is not None or policy is not None:
            new_mode = config.mode if mode is None else mode
            new_policy = config.policy if policy is None else policy
            await self.wr(self.cls_reg(class_index, self.CLS_MODE), new_mode | (new_policy << 2))
            config.mode, config.policy = new_mode, new_policy
            model = self.env.model
            now = model.time.now(self.env.cycle) if model.time.known() else 0
            for state in model.flows.values():
                if state.valid and state.cls == class_index and state.mode == Mode.CLASS:
                    state.modes = set(state.modes) | {model.flow_mode(state)}
                    state.settle_time = now
        if quantum is not None:
            await self.wr(self.cls_reg(class_index, self.CLS_QUANTUM), quantum)
            config.quantum = quantum
        if bdp is not None:
            await self.wr(self.cls_reg(class_index, self.CLS_BDP), bdp)
            config.bdp = bdp
        if max_lag is not None:
            await self.wr(self.cls_reg(class_index, self.CLS_MAX_LAG), max_lag)
            config.max_lag = max_lag

    # FLOW COMMANDS
    async def _stage(self, address, value):
        if self.staged.get(address) != value:
            await self.wr(address, value)
            self.staged[address] = value

    async def command(self, op, flow, mode=Mode.PULL, cls=0, policy=Policy.FIXED, path=0,
                      dest=0, rate=1 << 24, check=True, expect_error=None):
        env = self.env
        model = env.model
        await self._stage(self.CMD_FLOW, flow)
        await self._stage(self.CMD_ARGS, cmd_args_word(mode, cls, policy, path))
        await self._stage(self.CMD_DEST, dest)
        await self._stage(self.CMD_RATE, rate)
        args = (mode, cls, policy, path, dest, rate)
        model.hold_journal(flow & 0xFFFF)
        write = _OpWrite(env.dut, self.CMD_OP)
        await self.wr(self.CMD_OP, int(op))
        start = env.cycle
        write_cycle = write.cycle
        if write_cycle is None:
            write.task.cancel()
            write_cycle = start
        issue_now = model.time.now(env.cycle) if model.time.known() else 0
        expected_error, expected_gen = model.command(op, flow & 0xFFFF, args, issue_now)
        for _ in range(self.POLL_LIMIT):
            status = await self.rd(self.CMD_STATUS)
            if not status & 1:
                break
        else:
            env.scoreboard.error(f"command {op!r} on flow {flow} still busy after "
                                 f"{self.POLL_LIMIT} polls")
            return CmdResult(True, None, status)
        error = bool(status & 2)
        gen = (status >> 8) & 0xFF
        if model.time.known():
            model.command_done(op, flow, model.time.now(env.cycle))
        result = CmdResult(error, gen, status, issue_now=issue_now,
                           done_now=model.time.now(env.cycle) if model.time.known() else 0,
                           cycles=env.cycle - start)
        if check:
            want = expected_error if expect_error is None else expect_error
            if error != want:
                env.scoreboard.error(f"command {CmdOp(op).name if op in CmdOp._value2member_map_ else op} "
                                     f"on flow {flow}: error {error}, expected {want}")
            if expected_gen is not None and gen != expected_gen:
                env.scoreboard.error(f"command {op} on flow {flow}: gen {gen}, "
                                     f"expected {expected_gen}")
        if op == CmdOp.SETUP and not error and expected_gen is None:
            if not model.setup_seen(flow & 0xFFFF, gen) and check:
                env.scoreboard.error(f"SETUP of flow {flow}: gen {gen} is neither generation "
                                     f"that the SETUP can give")
        write_time = model.time.now(write_cycle) if model.time.known() else None
        model.close_order(op, flow & 0xFFFF, args, write_time, result.done_now, expected_error)
        if op == CmdOp.READ and not error:
            words = [await self.rd(self.CMD_DATA + 4 * k) for k in range(READ_WORDS)]
            result.fb, result.tx = unpack_read(words)
        return result

    async def setup(self, flow, **kwargs):
        return await self.command(CmdOp.SETUP, flow, **kwargs)

    async def teardown(self, flow, **kwargs):
        return await self.command(CmdOp.TEARDOWN, flow, **kwargs)

    async def modify(self, flow, **kwargs):
        return await self.command(CmdOp.MODIFY, flow, **kwargs)

    async def read_flow(self, flow):
        return await self.command(CmdOp.READ, flow)

    # CHECKS AGAINST THE MODEL
    async def check_flow(self, flow, exact=True):
        """READ one flow and compare FB and TX with the model."""
        env = self.env
        model = env.model
        result = await self.read_flow(flow)
        if result.fb is None:
            env.scoreboard.error(f"READ of flow {flow} failed")
            return result
        fb, tx = result.fb, result.tx
        state = model.flow(flow)
        if model.time.known():
            model.timer.reconcile(state, fb, model.time.now(env.cycle), tx)
        mask = (1 << model.build.stamp_w) - 1

        def mismatches(state):
            errors = []

            def compare(name, seen, want):
                if seen != want:
                    errors.append(f"{name} {seen:#x} expected {want:#x}")

            compare("valid", fb.valid, int(state.valid))
            compare("gen", fb.gen, state.gen)
            if state.valid or state.setup_time is not None:
                compare("cls", fb.cls, state.cls)
                compare("mode", fb.mode, state.mode)
                compare("dest", fb.dest, state.dest)
                compare("path", fb.path, state.path)
                compare("policy", fb.policy, state.policy)
                if state.arith_known:
                    compare("rate", fb.rate, state.rate)
                if exact:
                    compare("snd_una", fb.snd_una, state.snd_una)
                    compare("grant_end", fb.grant_end, state.grant_end)
                    compare("post_end", fb.post_end, state.post_end)
                    if state.unsched_known:
                        compare("unsched_end", fb.unsched_end, state.unsched_end)
                    compare("rewind_cnt", fb.rewind_cnt, state.rewind_cnt)
                    if state.rewind_cnt:
                        compare("rewind_off", fb.rewind_off, state.rewind_off)
                # With the rate undecided, hold the interval to the rate read back
                rate = state.rate if state.arith_known else fb.rate
                if state.rate and not (rate and interval_in_bound(fb.interval, rate)):
                    errors.append(f"interval {fb.interval:#x} not within 2^-16 of 2^48/{rate}")
                if state.arith_known:
                    compare("window", fb.window, state.window)
                elif state.valid:
                    env.log.info("READ flow %d: gate undecided, rate %#x window %#x (model %#x %#x)",
                                 flow, fb.rate, fb.window, state.rate, state.window)
                if exact and model.time.exact and state.valid:
                    def compare_range(name, seen, low, high):
                        if not low <= seen <= high:
                            errors.append(f"{name} {seen:#x} not in [{low:#x}, {high:#x}]")

                    if model.exact_event_time:
                        compare("srtt", fb.srtt, state.srtt)
                        compare("rttvar", fb.rttvar, state.rttvar)
                        compare("rto", fb.rto, state.rto)
                    else:
                        compare_range("srtt", fb.srtt, state.srtt_lo, state.srtt_hi)
                        compare_range("rttvar", fb.rttvar, state.rttvar_lo, state.rttvar_hi)
                        compare_range("rto", fb.rto, state.rto_lo, state.rto_hi)

                    def compare_time(name, seen, low, high):
                        if not any((seen - t) & mask == 0 for t in range(low, high + 1)):
                            errors.append(f"{name} {seen:#x} not in [{low & mask:#x}, "
                                          f"{high & mask:#x}]")

                    compare_time("last_prog", fb.last_prog, state.last_prog_lo, state.last_prog_hi)
                    if state.arith_known:
                        compare_time("last_dec", fb.last_dec, state.last_dec_lo, state.last_dec_hi)
                # A word that the first pass initialised without a decision
                # (busy 0) holds FB.path and times of that pass, which no port shows
                if exact and tx.gen == fb.gen and state.valid and not tx.busy:
                    for name in ("snd_nxt", "snd_max", "demand_sent"):
                        compare("tx." + name, getattr(tx, name), state.snd_una)
                    compare("tx.last_len", tx.last_len, 0)
                    compare("tx.elig_frac", tx.elig_frac, 0)
                    if state.tx_written:
                        errors.append("tx.busy 0 after a decision of this generation")
                elif exact and tx.gen == fb.gen and state.valid:
                    compare("tx.snd_nxt", tx.snd_nxt, state.snd_nxt)
                    compare("tx.snd_max", tx.snd_max, state.snd_max)
                    compare("tx.demand_sent", tx.demand_sent, state.demand_sent)
                    compare("tx.path", tx.path, state.tx_path if state.tx_written else state.path)
                    if state.last_len:
                        compare("tx.last_len", tx.last_len, state.last_len)
                    if state.tx_last_send is not None and state.decisions:
                        compare("tx.last_send", tx.last_send & mask, state.tx_last_send & mask)
                    if state.elig_lo is not None and state.elig_lo == state.elig_hi:
                        compare("tx.elig", tx.elig & mask, (state.elig_lo >> 24) & mask)
                        compare("tx.elig_frac", tx.elig_frac, state.elig_lo & 0xFFFFFF)
            return errors

        errors = mismatches(state)
        # A torn-down flow keeps the FB that its free events left, in any order the
        # TEARDOWN took among them
        if errors and any(not mismatches(other) for other in model.teardown_orders(flow)):
            errors = []
        for text in errors:
            env.scoreboard.error(f"READ flow {flow}: {text}")
        return result

    async def check_counters(self, classes=range(8), reasons=None):
        env = self.env
        model = env.model
        seen = {}
        expected = {}
        for class_index in classes:
            for index, name in enumerate(("decisions", "bytes", "drops", "duplicates")):
                key = (class_index, name)
                seen[key] = await self.read64(self.counter(class_index, index))
                expected[key] = getattr(model.counters[class_index], name)
        # An event that may apply on either side of a command of its flow moves
        # drops and duplicates by what the other order gives.
        allowed = [{key: expected[key] + change.get(key, 0) for key in seen}
                   for change in order_sums(model.order_windows, class_drops)]
        if seen not in allowed:
            for key, value in seen.items():
                if value != expected[key]:
                    others = sorted({want[key] for want in allowed} - {expected[key]})
                    also = f" (or {others} in another allowed order of a command and " \
                           f"its events)" if others else ""
                    env.scoreboard.error(f"class {key[0]} counter {key[1]} = {value}, "
                                         f"expected {expected[key]}{also}")
        for reason in (reasons or []):
            seen = await self.read64(self.drop_counter(reason))
            expected = model.ingress_drops[reason]
            if seen != expected:
                env.scoreboard.error(f"ingress drop counter {reason.name} = {seen}, "
                                     f"expected {expected}")

    async def clear_fb_latency(self):
        """Clear FB_LAT_MAX; returns the write response."""
        resp = await self.write(self.FB_LAT_MAX, 0)
        if resp != OKAY:
            self.env.scoreboard.error(f"FB_LAT_MAX clear answered {resp}")
        return resp

    async def fb_latency(self):
        """Worst transfer-to-write latency since the last clear, in cycles."""
        value, resp = await self.read(self.FB_LAT_MAX)
        if resp != OKAY:
            self.env.scoreboard.error(f"FB_LAT_MAX read answered {resp}")
        if value >> 8:
            self.env.scoreboard.error(f"FB_LAT_MAX reads {value:#x}, bits [31:8] set")
        return value & 0xFF

    async def wait_cycles(self, cycles):
        await ClockCycles(self.env.dut.clk, cycles)
