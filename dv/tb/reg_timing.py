def _bit(handle):
    return str(handle.value) == "1"


class History:
    """Values of one register over time.

    Each write has a boundary, the first time at which a use sees the new
    value, taken from the write's response cycle and the rule of its use. A
    use within slack cycles of a boundary may see either value, and each use
    sees one value whole.
    """

    def __init__(self, value, slack=0):
        self.initial = value
        self.slack = slack
        self.changes = []  # (boundary, value), in write order

    @property
    def value(self):
        return self.changes[-1][1] if self.changes else self.initial

    def write(self, boundary, value):
        self.changes.append((boundary, value))

    def values(self, time):
        seen = {self.initial}
        for boundary, value in self.changes:
            if time >= boundary + self.slack:
                seen = {value}
            elif time >= boundary - self.slack:
                seen = seen | {value}
            else:
                break
        return seen

    def values_between(self, start, end):
        """Every value that some use from start to end may see."""
        seen = set(self.values(start))
        for boundary, value in self.changes:
            if start - self.slack <= boundary <= end + self.slack:
                seen.add(value)
        return seen


class WriteTimes:
    """The first cycle with s_axil_bvalid high for each register write."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        self.before = False
        env.cycle_hooks.insert(0, self.on_cycle)

    def on_cycle(self, cycle):
        valid = _bit(self.env.dut.s_axil_bvalid)
        if valid and not self.before:
            self.cycles.append(cycle)
        self.before = valid

    async def write(self, address, value):
        """Write one register; returns the response and the time of its B cycle."""
        count = len(self.cycles)
        resp = await self.env.regs.write(address, value)
        if len(self.cycles) <= count:
            self.env.scoreboard.error(f"write to {address:#06x}: no BVALID seen")
            return resp, None
        return resp, self.env.model.time.now(self.cycles[count])
