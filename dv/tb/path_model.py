from .desc import Policy

# PATH SELECTOR REFERENCE
# Depth samples do not reach the selector in this build, so every EWMA is 0
# and every path is up unless a test marks it down in the model.
NUM_PATHS = 16
HYSTERESIS_RESET = 16


def lfsr_step(value):
    """16-bit Fibonacci register, taps 16, 14, 13 and 11."""
    bit = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1
    return ((value << 1) | bit) & 0xFFFF


def choose(up, current, ewma, r, hysteresis):
    """Path chosen from the ascending list of up paths, or None."""
    n = len(up)
    if n == 0:
        return None
    if n == 1:
        return up[0]
    if current in up:
        k = ((r & 0xFF) * (n - 1)) >> 8
        others = [p for p in up if p != current]
        candidate = others[k]
        return candidate if ewma[candidate] + hysteresis < ewma[current] else current
    i = ((r & 0xFF) * n) >> 8
    j = (i + 1 + ((((r >> 8) & 0xFF) * (n - 1)) >> 8)) % n
    return up[j] if ewma[up[j]] < ewma[up[i]] else up[i]


class PathModel:
    def __init__(self, hysteresis=HYSTERESIS_RESET, flowlet_gap=2048, stamp_w=32):
        self.lfsr = 1
        self.hysteresis = hysteresis
        self.flowlet_gap = flowlet_gap
        self.stamp_w = stamp_w
        self.ewma = {}
        self.down = set()
        self.choices = 0

    def _choose(self, dest, current):
        up = [p for p in range(NUM_PATHS) if (dest, p) not in self.down]
        ewma = [self.ewma.get((dest, p), 0) for p in range(NUM_PATHS)]
        path = choose(up, current, ewma, self.lfsr, self.hysteresis)
        self.lfsr = lfsr_step(self.lfsr)
        self.choices += 1
        return path

    def data_path(self, policy, fb_path, dest, tx_path, elapsed_since_send):
        """Path of a data decision under an effective policy."""
        if policy == Policy.FIXED:
            return fb_path
        if policy == Policy.FLOWLET:
            gap = elapsed_since_send % (1 << self.stamp_w)
            if gap > self.flowlet_gap or (dest, tx_path) in self.down:
                return self._choose(dest, tx_path)
            return tx_path
        return self._choose(dest, tx_path)
