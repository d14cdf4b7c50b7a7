# =============================================================================
# prbs_ref.py : self-synchronizing PRBS checker, from the specification
# =============================================================================

POLS = 2
QPSK = 0
QAM16 = 1
TAPS = {0: (6, 7), 1: (14, 15), 2: (18, 23), 3: (28, 31)}
HISTORY = 31
SYNC_RUN = 8
LOSS_RUN = 4
COUNT_MAX = (1 << 32) - 1


def stream_bits(symbols, fmt):
    """Bits of one polarization's beat in stream order."""
    out = []
    order = (3, 2, 1, 0) if fmt == QAM16 else (1, 0)
    for value in symbols:
        out.extend((value >> j) & 1 for j in order)
    return out


def symbols_from_stream(bits, fmt):
    width = 4 if fmt == QAM16 else 2
    out = []
    for n in range(len(bits) // width):
        value = 0
        for bit in bits[n * width:(n + 1) * width]:
            value = (value << 1) | bit
        out.append(value)
    return out


class PrbsSource:
    def __init__(self, poly, seed=1, invert=0):
        self.a, self.b = TAPS[poly]
        self.state = [(seed >> i) & 1 for i in range(self.b)]
        if not any(self.state):
            self.state[0] = 1
        self.invert = invert

    def bits(self, count):
        out = []
        for _ in range(count):
            bit = self.state[-self.a] ^ self.state[-self.b]
            self.state = self.state[1:] + [bit]
            out.append(bit ^ self.invert)
        return out


class PrbsModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.history = [[0] * HISTORY for _ in range(POLS)]
        self.sync = [False] * POLS
        self.run = [0] * POLS
        self.count = [0] * POLS

    def beat(self, symbols, fmt, poly, invert):
        """Check one valid beat; returns the amounts added to the counters."""
        a, b = TAPS[poly]
        added = []
        for pol in range(POLS):
            new = stream_bits(symbols[pol], fmt)
            ext = self.history[pol] + new
            flags = sum(ext[HISTORY + k] ^ ext[HISTORY + k - a] ^ ext[HISTORY + k - b] ^ invert
                        for k in range(len(new)))
            self.history[pol] = ext[-HISTORY:]
            added.append(flags if self.sync[pol] else 0)
            if not self.sync[pol]:
                self.run[pol] = self.run[pol] + 1 if flags == 0 else 0
                if self.run[pol] == SYNC_RUN:
                    self.run[pol] = 0
                    self.sync[pol] = True
            else:
                self.run[pol] = self.run[pol] + 1 if 4 * flags > len(new) else 0
                if self.run[pol] == LOSS_RUN:
                    self.run[pol] = 0
                    self.sync[pol] = False
        return added
