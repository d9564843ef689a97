import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from tb.env import stimulus_seed

TOPLEVEL = "rcc_fb_timer"

DEPTH = 8
STAMP_MASK = (1 << 32) - 1
REFRESH, DISARM, REARM = 0, 1, 2

# rcc_fb_timer_t, high field first
TIMER_FIELDS = [("request", 1), ("answer", 1), ("kind", 2), ("from_prog", 1), ("from_idle", 1),
                ("deadline", 32), ("span", 32),
                ("check", 32), ("backoff", 1), ("rto_event", 1), ("rts_resend", 1),
                ("fail_path", 4)]


def pack_timer(**values):
    word = 0
    for name, width in TIMER_FIELDS:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


class QueueModel:
    """Request queue of the feedback pipeline as the specification gives it."""

    def __init__(self):
        self.queue = []
        self.flight = 0
        self.skipped = 0
        self.folded = 0

    def room(self):
        return len(self.queue) + self.flight < DEPTH

    def step(self, take, incoming, popped):
        """One cycle: the incoming outcome sees the queue as the cycle starts."""
        count = len(self.queue)
        if incoming is not None:
            answer, entry = incoming
            if answer:
                assert count < DEPTH, "model: answer without room"
                self.queue.append(entry)
                self.flight -= 1
            elif count >= 2 and self.queue[-1][0] == REFRESH and self.queue[-1][1] == entry[1]:
                self.queue[-1] = (REFRESH, entry[1], entry[2], self.queue[-1][3])
                self.folded += 1
            elif count + self.flight + 2 <= DEPTH:
                self.queue.append(entry)
            else:
                self.skipped += 1
        if popped:
            self.queue.pop(0)
        if take:
            self.flight += 1


async def run(dut, seed, cycles, p_take, p_answer, p_refresh, p_ready, flows, max_flight=DEPTH):
    rng = random.Random(stimulus_seed(seed))
    model = QueueModel()
    dut.rst_n.value = 0
    dut.check_take_i.value = 0
    dut.valid_i.value = 0
    dut.flow_i.value = 0
    dut.timer_i.value = 0
    dut.req_ready_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    taken = answers = 0
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        # Offer and room as the cycle starts
        valid = int(dut.req_valid_o.value)
        assert valid == (len(model.queue) > 0), f"cycle {cycle}: valid {valid}, model {model.queue}"
        if valid:
            got = (int(dut.req_kind_o.value), int(dut.req_flow_o.value),
                   int(dut.req_deadline_o.value), int(dut.req_check_o.value))
            assert got == model.queue[0], f"cycle {cycle}: offer {got}, model {model.queue[0]}"
        room = int(dut.check_room_o.value)
        assert room == model.room(), f"cycle {cycle}: room {room}, model {model.room()}"

        take = room and rng.random() < p_take and model.flight < max_flight
        ready = rng.random() < p_ready
        flow = rng.choice(flows)
        deadline = rng.getrandbits(32)
        check = rng.getrandbits(32)
        incoming = None
        word = pack_timer(deadline=deadline, check=check)  # an event with no request
        if model.flight > 0 and rng.random() < p_answer:
            kind = rng.choice([REARM, DISARM])
            incoming = (True, (kind, flow, deadline, check))
            word = pack_timer(request=1, answer=1, kind=kind, deadline=deadline, check=check,
                              span=rng.getrandbits(32))
            answers += 1
        elif rng.random() < p_refresh:
            incoming = (False, (REFRESH, flow, deadline, check))
            word = pack_timer(request=1, kind=REFRESH, deadline=deadline, check=check)
        dut.valid_i.value = int(incoming is not None or rng.random() < 0.5)
        dut.flow_i.value = flow
        dut.timer_i.value = word
        dut.check_take_i.value = int(take)
        dut.req_ready_i.value = int(ready)
        popped = valid and ready
        taken += popped
        model.step(take, incoming, popped)
    await FallingEdge(dut.clk)
    dut.valid_i.value = 0
    dut.check_take_i.value = 0
    return model, taken, answers


@cocotb.test()
async def test_answers_kept_refreshes_give_way(dut):
    """Checks, their answers and refreshes against a timer that takes one request in three:
    every answer leaves in order, refreshes fold or are skipped, and room for checks holds."""
    model, taken, answers = await run(dut, 1, 20000, p_take=0.3, p_answer=0.3, p_refresh=0.7,
                                      p_ready=0.35, flows=list(range(6)))
    dut._log.info("taken %d answers %d folded %d skipped %d", taken, answers, model.folded,
                  model.skipped)
    assert answers > 1000 and model.folded > 100 and model.skipped > 100, \
        (answers, model.folded, model.skipped)


@cocotb.test()
async def test_free_running(dut):
    """A timer that takes every request: nothing folds or is skipped."""
    # The queue holds at most one entry here, so a refresh is skipped only
    # where checks in flight hold the rest. The room rule lets them fill the
    # whole depth, so takes stop at five and every refresh finds its entries.
    model, taken, answers = await run(dut, 2, 5000, p_take=0.2, p_answer=0.5, p_refresh=0.8,
                                      p_ready=1.0, flows=list(range(200)), max_flight=DEPTH - 3)
    assert model.skipped == 0 and answers > 500, (model.skipped, answers)
