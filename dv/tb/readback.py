from cocotb.triggers import ClockCycles, RisingEdge

from .desc import FB_CTX, TX_CTX
from .model import FRAC, interval_in_bound

# A flow that can still send makes its next decision within the ready bound
# (64 cycles, plus the 3-cycle spacing of this build) after the spacing of one
# packet. Tests that wait for quiescence keep MTU / RATE_MIN below 1,024
# cycles, so 2,048 quiet cycles leave no decision in flight.
QUIET_CYCLES = 2048


class ReadbackStats:
    def __init__(self):
        self.flows = 0
        self.fields = 0
        self.bracketed = 0
        self.not_compared = {}

    def skip(self, name):
        self.not_compared[name] = self.not_compared.get(name, 0) + 1


async def quiesce(env, limit, quiet=QUIET_CYCLES):
    """Run until no stimulus is pending and no decision or grant left for quiet cycles."""
    start = env.cycle
    last = env.cycle
    seen = (env.scoreboard.decisions, len(env.grants))
    while env.cycle - start < limit:
        await ClockCycles(env.dut.clk, 64)
        busy = (env.scheduled or not env.fb_source.empty() or not env.req_source.empty()
                or env.fb_source.active or env.req_source.active)
        now = (env.scoreboard.decisions, len(env.grants))
        if busy or now != seen:
            last = env.cycle
            seen = now
        elif env.cycle - last >= quiet:
            return True
    env.scoreboard.error(f"no quiescence within {limit} cycles")
    return False


async def tx_queue_empty(env, limit=4000):
    """Wait for a cycle in which m_axis_tx_tvalid is low."""
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if str(env.dut.m_axis_tx_tvalid.value) == "0":
            return True
    return False


async def read_clear_of_passes(env, flow, check, drain, tries):
    """Run check, a READ of flow that the scoreboard judges, until no decision of the flow meets it.

    A READ fixes TX only when no decision of its flow is transferred from its
    CMD_OP write until m_axis_tx_tvalid is low after it completes. A READ that
    met one is not judged: drain lets the traffic fall quiet again and the
    READ is repeated.
    """
    scoreboard = env.scoreboard
    met = []
    held = []
    prefixes = (f"READ flow {flow}:", f"READ of flow {flow} ")

    def on_decision(dec, ts, state):
        if dec.flow == flow:
            met.append(ts)

    def hold(text):
        if text.startswith(prefixes):
            held.append(text)
        else:
            type(scoreboard).error(scoreboard, text)

    scoreboard.listeners.append(on_decision)
    try:
        for attempt in range(tries):
            met.clear()
            held.clear()
            scoreboard.error = hold
            try:
                await check()
            finally:
                del scoreboard.error
            if await tx_queue_empty(env) and not met:
                for text in held:
                    scoreboard.error(text)
                return
            env.log.info("READ %d of flow %d met decisions stamped %s and is repeated, not "
                         "judged: %s", attempt + 1, flow, met, held)
            await drain()
        scoreboard.error(f"flow {flow}: each of {tries} READs met a decision of the flow")
    finally:
        scoreboard.listeners.remove(on_decision)


def check_initialised(model, env, state, tx, compare, compare_time, stats):
    """TX as the first pass of the generation initialised it without a decision.

    Its pass time t, which no port shows, lies between the SETUP and the READ,
    and elig, last_send and idle_since all hold it. Its path, rewind_cnt and
    rts_cnt are FB's at t, which a MODIFY or an RTO check since may have changed.
    """
    for name in ("snd_nxt", "snd_max", "demand_sent"):
        compare("tx." + name, getattr(tx, name), state.snd_una)
    compare("tx.last_len", tx.last_len, 0)
    compare("tx.elig_frac", tx.elig_frac, 0)
    compare("tx.last_send", tx.last_send, tx.elig)
    compare("tx.idle_since", tx.idle_since, tx.elig)
    mask = (1 << model.build.stamp_w) - 1
    if model.time.known() and model.time.now(env.cycle) - state.setup_time <= mask:
        compare_time("tx.elig", tx.elig, state.setup_time, model.time.now(env.cycle))
    else:
        stats.skip("tx.elig of a pass without a decision")
    stats.skip("tx.path, rewind_cnt and rts_cnt of a pass without a decision")


async def check_readback(env, flow, stats=None, adopt=True):
    """READ one flow and compare every FB and TX field with the model.

    Stored times are compared in stamp_w bits. The interval is checked against
    the reciprocal bound and, with adopt, taken as the model's interval, and
    an eligible time inside the model's bracket is taken the same way.
    """
    model = env.model
    state = model.flow(flow)
    stats = stats or ReadbackStats()
    result = await env.regs.read_flow(flow)
    if result.fb is None:
        env.scoreboard.error(f"READ of flow {flow} failed")
        return result
    fb, tx = result.fb, result.tx
    mask = (1 << model.build.stamp_w) - 1
    errors = []
    if model.time.known():
        model.timer.reconcile(state, fb, model.time.now(env.cycle), tx)

    def compare(name, seen, want):
        stats.fields += 1
        if seen != want:
            errors.append(f"{name} {seen:#x} expected {want:#x}")

    def compare_set(name, seen, wants):
        stats.fields += 1
        if seen not in wants:
            errors.append(f"{name} {seen:#x} expected one of "
                          f"{', '.join(f'{w:#x}' for w in sorted(wants))}")

    def compare_time(name, seen, low, high):
        stats.fields += 1
        if high - low > mask or not any((seen - t) & mask == 0 for t in range(low, high + 1)):
            errors.append(f"{name} {seen:#x} not in [{low & mask:#x}, {high & mask:#x}]")

    # FB WORD
    compare("valid", fb.valid, int(state.valid))
    compare("gen", fb.gen, state.gen)
    if state.setup_time is None:
        for name, _ in FB_CTX.fields:
            if name not in ("valid", "gen"):
                compare(name, getattr(fb, name), 0)
    else:
        for name in ("mode", "cls", "dest", "policy", "path", "snd_una", "grant_end",
                     "post_end", "rewind_off", "rewind_cnt"):
            compare(name, getattr(fb, name), getattr(state, name))
        if state.unsched_known:
            compare("unsched_end", fb.unsched_end, state.unsched_end)
        else:
            stats.skip("unsched_end")
        if state.arith_known:
            compare("rate", fb.rate, state.rate)
            compare("window", fb.window, state.window)
            compare_time("last_dec", fb.last_dec, state.last_dec_lo, state.last_dec_hi)
        else:
            stats.skip("rate, window, last_dec")
            env.log.info("READ flow %d: decrease gate undecided over the event-time window, "
                         "rate %#x window %#x last_dec %#x not compared", flow, fb.rate,
                         fb.window, fb.last_dec)
        if model.exact_event_time:
            compare("srtt", fb.srtt, state.srtt)
            compare("rttvar", fb.rttvar, state.rttvar)
            compare("rto", fb.rto, state.rto)
        else:
            stats.bracketed += 1
            for name in ("srtt", "rttvar", "rto"):
                low, high = getattr(state, name + "_lo"), getattr(state, name + "_hi")
                stats.fields += 1
                if not low <= getattr(fb, name) <= high:
                    errors.append(f"{name} {getattr(fb, name):#x} not in [{low:#x}, {high:#x}]")
        if model.time.exact:
            compare_time("last_prog", fb.last_prog, state.last_prog_lo, state.last_prog_hi)
        else:
            stats.skip("last_prog")
        stats.fields += 1
        if not interval_in_bound(fb.interval, fb.rate):
            errors.append(f"interval {fb.interval:#x} not within 2^-16 of 2^48/{fb.rate:#x}")
        elif adopt and fb.rate == state.rate:
            state.interval_raw = fb.interval

    # TX WORD
    if not state.tx_written and tx.gen == state.gen and not tx.busy and \
            state.setup_time is not None:
        check_initialised(model, env, state, tx, compare, compare_time, stats)
    elif not state.tx_written:
        if state.gen <= 1:
            # Never passed since reset: the word still holds its reset value
            for name, _ in TX_CTX.fields:
                compare("tx." + name, getattr(tx, name), 0)
        elif tx.gen == state.gen:
            # A word of this generation with busy 1 comes only from a decision
            errors.append(f"tx.gen {tx.gen} with busy {tx.busy} before any decision of "
                          f"the generation")
        else:
            stats.skip("tx of an earlier generation")
    else:
        compare("tx.gen", tx.gen, state.gen)
        compare("tx.busy", tx.busy, 1)
        compare("tx.snd_nxt", tx.snd_nxt, state.snd_nxt)
        compare("tx.snd_max", tx.snd_max, state.snd_max)
        compare("tx.demand_sent", tx.demand_sent, state.demand_sent)
        compare("tx.last_len", tx.last_len, state.last_len)
        compare("tx.path", tx.path, state.tx_path)
        compare("tx.last_send", tx.last_send & mask, state.tx_last_send & mask)
        compare_set("tx.rewind_cnt", tx.rewind_cnt, state.tx_rewind_cnt)
        compare_set("tx.idle_since", tx.idle_since & mask,
                    {time & mask for time in state.tx_idle_since})
        if errors and errors[-1].startswith("tx.idle_since"):
            near = [(f"{t & mask:#x}", f"{v:#x}") for t, v in state.una_hist.entries
                    if any(abs(t - ts) < 64 for ts, _, _ in state.tx_idle_log)]
            recent = [(f"{ts & mask:#x}", f"{top:#x}", [f"{una:#x}" for una in unas])
                      for ts, top, unas in state.tx_idle_log]
            errors[-1] += f" (passes that found it idle, as pass time, snd_max, snd_una read: {recent}; " \
                          f"snd_una history {near})"
        if state.elig_lo is None:
            compare("tx.elig", tx.elig & mask, state.tx_init_ts & mask)
            compare("tx.elig_frac", tx.elig_frac, 0)
        else:
            # The eligible time never passes the last send, which places it in full time
            whole = state.tx_last_send - ((state.tx_last_send - tx.elig) & mask)
            value = whole * FRAC + tx.elig_frac
            stats.fields += 2
            if not state.elig_lo <= value <= state.elig_hi:
                errors.append(f"tx.elig {value / FRAC:.4f} outside [{state.elig_lo / FRAC:.4f}, "
                              f"{state.elig_hi / FRAC:.4f}]")
            elif adopt:
                if state.elig_lo != state.elig_hi:
                    stats.bracketed += 1
                state.elig_lo = state.elig_hi = value
    stats.flows += 1
    for text in errors:
        env.scoreboard.error(f"READ flow {flow}: {text}")
    return result
