import cocotb
from cocotb.triggers import Event, FallingEdge, First, RisingEdge


class ReadySink:
    """tready of an output stream, low on paused cycles and in reset.

    The port monitor decodes the beats, so no frame is kept. The cocotbext-axi
    sink also reads every byte lane of each beat, which took most of the
    Python time of a full-rate run on the 512-bit m_axis_tx.
    """

    def __init__(self, ready, clock, reset_n):
        self.ready = ready
        self.clock = clock
        self.reset_n = reset_n
        self._pause = False
        self.pause_task = None
        self.wake = Event()
        self.ready.setimmediatevalue(0)
        cocotb.start_soon(self._run())

    @property
    def pause(self):
        return self._pause

    @pause.setter
    def pause(self, value):
        value = bool(value)
        if value != self._pause:
            self._pause = value
            self.wake.set()

    def set_pause_generator(self, generator=None):
        if self.pause_task is not None:
            self.pause_task.cancel()
            self.pause_task = None
        if generator is not None:
            self.pause_task = cocotb.start_soon(self._run_pause(generator))

    def clear_pause_generator(self):
        self.set_pause_generator(None)

    async def _run_pause(self, generator):
        edge = RisingEdge(self.clock)
        for value in generator:
            self.pause = value
            await edge

    async def _run(self):
        edge = RisingEdge(self.clock)
        reset_fall = FallingEdge(self.reset_n)
        ready, reset_n = self.ready, self.reset_n
        driven = 0
        while True:
            # As in the cocotbext-axi sink, the pause of the cycle before the edge decides
            paused = self._pause
            await edge
            in_reset = str(reset_n.value) != "1"
            level = 0 if paused or in_reset else 1
            if level != driven:
                ready.value = level
                driven = level

            # Nothing changes tready until the pause or the reset does
            if not in_reset and paused == self._pause:
                self.wake.clear()
                await First(self.wake.wait(), reset_fall)
                if str(reset_n.value) != "1":
                    ready.value = 0
                    driven = 0


class ReadyWatch:
    """Longest run of cycles in which an input port offers a beat and tready stays low.

    Each watched port has a bound in cycles. A run past it is reported once, when
    it passes the bound, and again as a figure at the end of the test.
    """

    def __init__(self, env, bounds):
        self.env = env
        dut = env.dut
        self.ports = {}
        for name, bound in bounds.items():
            valid = getattr(dut, f"{name}_tvalid")
            ready = getattr(dut, f"{name}_tready")
            self.ports[name] = dict(valid=valid, ready=ready, bound=bound, run=0, worst=0,
                                    runs_over=0)
        env.cycle_hooks.append(self.on_cycle)

    def on_cycle(self, cycle):
        if str(self.env.dut.rst_n.value) != "1":
            return
        for name, port in self.ports.items():
            if str(port["valid"].value) == "1" and str(port["ready"].value) != "1":
                port["run"] += 1
                port["worst"] = max(port["worst"], port["run"])
                if port["run"] == port["bound"] + 1:
                    port["runs_over"] += 1
                    self.env.scoreboard.error(f"{name}_tready low for more than "
                                              f"{port['bound']} cycles with a beat offered")
            else:
                port["run"] = 0

    def worst(self, name):
        return self.ports[name]["worst"]
