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
