# =============================================================================
# bits.py : payload, differential quadrant coding and bit checker
# =============================================================================
"""Bits and symbols on both sides of the link.

Symbol n of a polarization carries BITS_PER_SYMBOL[fmt] payload bits, taken
from the payload stream most significant first, so a QPSK symbol holds bits
1 and 0 and a 16QAM symbol bits 3 to 0. Bits 1 and 0 select the quadrant
difference q through the Gray code 00, 01, 11, 10 for q = 0 to 3. Bits 3 and
2 of a 16QAM symbol select the point inside its quadrant, labelled in the
frame of quadrant 0, so a rotation by a multiple of 90 degrees leaves every
label unchanged.
"""

import dataclasses

import numpy as np

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

QPSK = "qpsk"
QAM16 = "16qam"
BITS_PER_SYMBOL = {QPSK: 2, QAM16: 4}

QUAD_TO_BITS = np.array([0b00, 0b01, 0b11, 0b10])
BITS_TO_QUAD = np.argsort(QUAD_TO_BITS)

# Bits 3 and 2 of a 16QAM symbol, which the differential code leaves alone
INNER_BITS = 0b1100

# Fibonacci taps (x^a + x^b + 1), the usual test patterns
PRBS_TAPS = {7: (7, 6), 9: (9, 5), 11: (11, 9), 15: (15, 14), 23: (23, 18), 31: (31, 28)}

QPSK_SCALE = 1.0 / np.sqrt(2.0)
QAM16_SCALE = 1.0 / np.sqrt(10.0)


# -----------------------------------------------------------------------------
# Payload
# -----------------------------------------------------------------------------

def prbs(order, count, state=None):
    """PRBS bits for x^order + x^b + 1, started from a nonzero state."""
    a, b = PRBS_TAPS[order]
    if state is None:
        state = (1 << order) - 1
    state &= (1 << order) - 1
    if state == 0:
        raise ValueError("PRBS state must be nonzero")

    out = np.zeros(count + order, dtype=np.uint8)
    out[:order] = [(state >> (order - 1 - i)) & 1 for i in range(order)]

    # The recurrence looks back at least b bits, so fill b at a time
    chunk = b
    for start in range(order, count + order, chunk):
        stop = min(start + chunk, count + order)
        out[start:stop] = out[start - a:stop - a] ^ out[start - b:stop - b]
    return out[order:]


def payload_bits(count, rng, kind="prbs15"):
    """count payload bits of the given kind (prbsN or random)."""
    if kind == "random":
        return rng.integers(0, 2, count, dtype=np.uint8)
    if kind.startswith("prbs"):
        order = int(kind[4:])
        state = int(rng.integers(1, 1 << order))
        return prbs(order, count, state)
    raise ValueError(f"unknown payload {kind}")


def pack_symbols(bits, fmt):
    """Group a bit stream into per-symbol integers, first bit most significant."""
    width = BITS_PER_SYMBOL[fmt]
    bits = np.asarray(bits, dtype=np.int64)
    count = bits.size // width
    groups = bits[:count * width].reshape(count, width)
    weights = 1 << np.arange(width - 1, -1, -1)
    return groups @ weights


def unpack_symbols(values, fmt):
    """Inverse of pack_symbols."""
    width = BITS_PER_SYMBOL[fmt]
    values = np.asarray(values, dtype=np.int64)
    shifts = np.arange(width - 1, -1, -1)
    return ((values[..., None] >> shifts) & 1).astype(np.uint8).reshape(*values.shape[:-1], -1)


# -----------------------------------------------------------------------------
# Quadrants
# -----------------------------------------------------------------------------

def quadrant(re, im):
    """Quadrant 0 to 3, counter-clockwise, with zero counted as positive."""
    re = np.asarray(re)
    im = np.asarray(im)
    pos_re = re >= 0
    pos_im = im >= 0
    return np.where(pos_im, np.where(pos_re, 0, 1), np.where(pos_re, 3, 2))


def rotate_quadrants(z, turns):
    """Rotate z by -turns quarter turns, exactly for integer components."""
    z = np.asarray(z)
    out = z.copy()
    for k in range(1, 4):
        sel = (turns % 4) == k
        out = np.where(sel, z * (-1j) ** k, out)
    return out


# -----------------------------------------------------------------------------
# Transmit mapping
# -----------------------------------------------------------------------------

def encode(values, fmt, quad_prev=0):
    """Differentially encode per-symbol bit values of one polarization.

    Returns the complex symbols (unit mean energy) and the absolute quadrants.
    """
    values = np.asarray(values, dtype=np.int64)
    q = BITS_TO_QUAD[values & 3]
    quads = (quad_prev + np.cumsum(q)) % 4

    if fmt == QPSK:
        base = np.full(values.shape, 1.0 + 1.0j) * QPSK_SCALE
    else:
        inner_re = np.where((values >> 3) & 1, 3.0, 1.0)
        inner_im = np.where((values >> 2) & 1, 3.0, 1.0)
        base = (inner_re + 1j * inner_im) * QAM16_SCALE

    return base * (1j ** quads), quads


# -----------------------------------------------------------------------------
# Receive decision
# -----------------------------------------------------------------------------

def inner_label(z, quads, threshold):
    """Bits 3 and 2 of 16QAM points, read in the frame of quadrant 0."""
    base = rotate_quadrants(z, quads)
    bit3 = (np.abs(base.real) >= threshold).astype(np.int64)
    bit2 = (np.abs(base.imag) >= threshold).astype(np.int64)
    return (bit3 << 3) | (bit2 << 2)


def decide(soft, fmt, quad_prev=0, threshold=None):
    """Hard bits of one polarization from its soft symbols.

    Bits 1 and 0 follow the decision rule of the block. The 16QAM inner
    threshold defaults to 2/sqrt(10) of the rms amplitude of soft.
    Returns the bit values and the last quadrant.
    """
    soft = np.asarray(soft)
    quads = quadrant(soft.real, soft.imag)
    prev = np.concatenate(([quad_prev], quads[:-1]))
    values = QUAD_TO_BITS[(quads - prev) % 4]
    if fmt == QAM16:
        if threshold is None:
            threshold = 2.0 * QAM16_SCALE * np.sqrt(np.mean(np.abs(soft) ** 2))
        values = values | inner_label(soft, quads, threshold)
    last = int(quads[-1]) if quads.size else quad_prev
    return values, last


# -----------------------------------------------------------------------------
# Checker
# -----------------------------------------------------------------------------

@dataclasses.dataclass
class Alignment:
    """Match of one receive polarization to the transmitted streams."""

    rx_pol: int
    tx_pol: int
    delay: int
    rotation: int
    errors: int
    bits: int
    first: int
    error_symbols: np.ndarray

    @property
    def ber(self):
        return self.errors / self.bits if self.bits else float("nan")


def _popcount(values):
    values = np.asarray(values, dtype=np.int64)
    count = np.zeros_like(values)
    for k in range(4):
        count += (values >> k) & 1
    return count


def _compare(rx, tx, delay, start):
    """rx[n] against tx[n - delay] for n >= start where both exist."""
    first = max(start, delay)
    last = min(rx.size, tx.size + delay)
    if last <= first:
        return first, np.zeros(0, dtype=np.int64)
    return first, _popcount(rx[first:last] ^ tx[first - delay:last - delay])


def align(rx_pol, tx_pol, delays, start, window):
    """Delay with the fewest bit errors over a window after start."""
    best = None
    for delay in delays:
        first, diff = _compare(rx_pol[:start + window], tx_pol, delay, start)
        if diff.size == 0:
            continue
        score = diff.sum() / diff.size
        if best is None or score < best[0]:
            best = (score, delay)
    return best


def check_bits(rx, tx, fmt, start=0, delays=range(-64, 65), window=2048):
    """Align received hard bits to transmitted ones and count errors.

    rx and tx are (2, N) arrays of per-symbol bit values, rx[p][n] being
    expected to equal tx[p'][n - delay]. Each receive polarization is aligned
    alone over both transmit polarizations and the given delays, using the
    window after start. The differential code makes bits 1 and 0 independent
    of the four quadrant rotations and the 16QAM inner labels are rotation
    invariant, so the rotation of a bit alignment is reported as 0.
    Errors are counted on the used bits from start to the end.
    """
    mask = (1 << BITS_PER_SYMBOL[fmt]) - 1
    rx = np.asarray(rx, dtype=np.int64) & mask
    tx = np.asarray(tx, dtype=np.int64) & mask
    result = []
    for rx_pol in range(2):
        best = None
        for tx_pol in range(2):
            found = align(rx[rx_pol], tx[tx_pol], delays, start, window)
            if found is not None and (best is None or found[0] < best[0]):
                best = (found[0], tx_pol, found[1])
        if best is None:
            raise ValueError("no overlap between received and transmitted bits")
        _, tx_pol, delay = best
        first, diff = _compare(rx[rx_pol], tx[tx_pol], delay, start)
        result.append(Alignment(rx_pol, tx_pol, delay, 0, int(diff.sum()),
                                int(diff.size * BITS_PER_SYMBOL[fmt]), first,
                                first + np.flatnonzero(diff)))
    return result


def check_quadrants(rx_soft, tx_quads, start=0, delays=range(-64, 65), window=2048):
    """Align absolute quadrants over delay, polarization and the four rotations.

    Returns one Alignment per receive polarization in which errors counts
    symbols whose quadrant differs after the best constant rotation.
    """
    rx_quads = quadrant(np.real(rx_soft), np.imag(rx_soft)).astype(np.int64)
    tx_quads = np.asarray(tx_quads, dtype=np.int64)
    result = []
    for rx_pol in range(2):
        best = None
        for tx_pol in range(2):
            for delay in delays:
                first = max(start, delay)
                last = min(start + window, rx_quads.shape[1], tx_quads.shape[1] + delay)
                if last <= first:
                    continue
                diff = (rx_quads[rx_pol, first:last] - tx_quads[tx_pol, first - delay:last - delay]) % 4
                counts = np.bincount(diff, minlength=4)
                rotation = int(np.argmax(counts))
                score = 1.0 - counts[rotation] / diff.size
                if best is None or score < best[0]:
                    best = (score, tx_pol, delay, rotation)
        _, tx_pol, delay, rotation = best
        first = max(start, delay)
        last = min(rx_quads.shape[1], tx_quads.shape[1] + delay)
        diff = (rx_quads[rx_pol, first:last] - tx_quads[tx_pol, first - delay:last - delay]) % 4
        wrong = diff != rotation
        result.append(Alignment(rx_pol, tx_pol, delay, rotation, int(wrong.sum()),
                                int(wrong.size), first, first + np.flatnonzero(wrong)))
    return result


@dataclasses.dataclass
class GapErrors:
    """Symbols in error after an input gap, by where they fall."""

    fill: np.ndarray
    tail: np.ndarray
    other: np.ndarray
    before: int
    after: int


def dominant_turn(turns):
    return int(np.argmax(np.bincount(np.asarray(turns, dtype=np.int64), minlength=4)))


def split_gap_errors(wrong, turns, first, fill, span):
    """Split the symbols in error of one output around an input gap.

    wrong holds the wrong bits of every output symbol and turns its quadrant
    less that of its transmitted symbol. The fill is the `fill` symbols from
    `first`. The symbol after it counts as its tail when only bits 1 and 0 are
    wrong and its own quadrant matches the rotation of the `span` symbols after
    it, so that its wrong bits come from the last symbol of the fill. before
    and after are the rotations over `span` symbols on each side.
    """
    wrong = np.asarray(wrong, dtype=np.int64)
    turns = np.asarray(turns, dtype=np.int64)
    last = first + fill
    before = dominant_turn(turns[first - span:first])
    after = dominant_turn(turns[last + 1:last + 1 + span])
    errors = np.flatnonzero(wrong)
    in_fill = (errors >= first) & (errors < last)
    is_tail = (errors == last) & ((wrong[errors] & INNER_BITS) == 0) & (turns[last] == after)
    return GapErrors(errors[in_fill], errors[is_tail], errors[~in_fill & ~is_tail], before, after)


def distinct(alignments):
    """True if the two receive polarizations carry different transmit ones."""
    return alignments[0].tx_pol != alignments[1].tx_pol


def differential_ber(snr_db, fmt=QPSK):
    """Expected bit error rate of Gray-coded differential QPSK on AWGN.

    A symbol error of the coherent detector corrupts two differences, so the
    rate is close to twice the coherent rate Q(sqrt(Es/N0)).
    """
    from scipy.special import erfc
    if fmt != QPSK:
        raise ValueError("only QPSK is tabulated")
    es_n0 = 10.0 ** (snr_db / 10.0)
    p = 0.5 * erfc(np.sqrt(es_n0) / np.sqrt(2.0))
    return 2.0 * p * (1.0 - p)
