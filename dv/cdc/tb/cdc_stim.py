# =============================================================================
# cdc_stim.py : input beats and valid patterns for the compensator tests
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Valid patterns
# -----------------------------------------------------------------------------

def continuous(beats):
    return [True] * beats


def one_clock_gaps(beats):
    """A one-cycle gap after every valid beat."""
    flags = []
    for _ in range(beats):
        flags.extend((True, False))
    return flags


def gaps_between_halves(rng, beats, longest=6):
    """Gaps only between the A and the B beat of a block."""
    flags = []
    for index in range(beats):
        flags.append(True)
        if index % 2 == 0:
            flags.extend([False] * int(rng.integers(1, longest + 1)))
    return flags


def random_gaps(rng, beats, gap_prob=0.15, long_prob=0.02, long_max=300):
    """Single-cycle gaps with gap_prob and long runs of up to long_max cycles."""
    flags = []
    while beats:
        draw = rng.random()
        if draw < long_prob:
            flags.extend([False] * int(rng.integers(2, long_max + 1)))
        elif draw < long_prob + gap_prob:
            flags.append(False)
        else:
            flags.append(True)
            beats -= 1
    return flags


def long_gaps(rng, beats, every=6, shortest=40, longest=400):
    flags = []
    for index in range(beats):
        flags.append(True)
        if index % every == every - 1:
            flags.extend([False] * int(rng.integers(shortest, longest + 1)))
    return flags


def interleave(beats, flags):
    """Driver entries: a beat for every valid flag and None for a gap."""
    out = []
    source = iter(beats)
    for flag in flags:
        out.append(next(source) if flag else None)
    return out


def gap(cycles):
    return [None] * cycles


# -----------------------------------------------------------------------------
# Sample streams
# -----------------------------------------------------------------------------

def random_beats(rng, count, S, amp=127):
    """Uniform samples; amp may be a list, one amplitude drawn per beat."""
    amps = np.atleast_1d(amp)
    out = []
    for _ in range(count):
        a = int(rng.choice(amps))
        out.append(rng.integers(-a, a + 1, size=(4, S)).astype(np.int64))
    return out
