# =============================================================================
# test_prbs_limit.py : PRBS error counters at their 32-bit limit
# =============================================================================

import copy

import cocotb

from prbs_ref import COUNT_MAX, POLS, QAM16, QPSK, symbols_from_stream
from test_prbs import make_bench

COUNT_W = 32
PRBS7 = 0
PRBS31 = 3

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def counter_register(dut):
    """The stored counts of both polarizations, X in the low word."""
    return dut.u_prbs.g_checker.count_q


def idle(bench):
    return not bench.updates and all(entry is None for entry in bench.queue)


async def preset(bench, values):
    """Clears both counters, then writes their stored counts while no beat is
    in flight, so the next update starts from them. The clear comes first
    because the counter assertion allows a count to fall only by a clear."""
    assert bench.enabled, "the counters exist only in a build with the checker"
    assert idle(bench), "a beat is still in flight"
    await bench.tick(None, clear=(1, 1))
    await bench.tick(None)

    packed = values[0] | (values[1] << COUNT_W)
    counter_register(bench.dut).value = packed
    bench.count = list(values)
    await bench.tick(None)
    assert int(counter_register(bench.dut).value) == packed


def error_beat(bench, fmt, errors):
    """The next PRBS beat of each polarization with errors[pol] bits flipped
    at distinct random positions."""
    width = 4 if fmt == QAM16 else 2
    beat = []
    for pol in range(POLS):
        bits = bench.sources[pol].bits(width * bench.p)
        for k in bench.rng.sample(range(len(bits)), errors[pol]):
            bits[k] ^= 1
        beat.append(symbols_from_stream(bits, fmt))
    return beat


def additions(bench, beat, fmt):
    """What the beat adds to each counter by the rules of the checker. A copy
    of the model first takes the beats still queued ahead of it."""
    model = copy.deepcopy(bench.model)
    for entry in bench.queue:
        if entry is not None:
            model.beat(entry[0], entry[1], bench.poly, bench.invert)
    return model.beat(beat, fmt, bench.poly, bench.invert)


async def lock(bench, poly, fmt):
    bench.poly = poly
    bench.invert = 0
    bench.new_sources(poly)
    for _ in range(40):
        await bench.tick(error_beat(bench, fmt, (0, 0)), fmt=fmt)
    await bench.drain()
    assert bench.model.sync == [True, True]
    assert bench.sync == [1, 1]


async def settle(bench, fmt):
    """Clean beats until no earlier error can flag, then an empty pipe."""
    for _ in range(31 // (2 * bench.p) + 2):
        await bench.tick(error_beat(bench, fmt, (0, 0)), fmt=fmt)
    await bench.drain()


def ports(bench):
    return [int(bench.dut.count_x.value), int(bench.dut.count_y.value)]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_counter_stops_at_limit(dut):
    """Isolated bit errors carry both counters up to 2^32 - 1, where they stay
    through further errors and random data without wrapping."""
    bench = await make_bench(dut, 61)
    await lock(bench, PRBS31, QPSK)

    start = [COUNT_MAX - 7, COUNT_MAX - 4]
    await preset(bench, start)

    # Errors five beats apart, so that no two share a flagged position
    running = list(start)
    flagged = [0, 0]
    held = [0, 0]
    for b in range(40):
        beat = error_beat(bench, QPSK, (1, 1) if b % 5 == 0 and b < 30 else (0, 0))
        added = additions(bench, beat, QPSK)
        for pol in range(POLS):
            if added[pol] and running[pol] == COUNT_MAX:
                held[pol] += 1
            running[pol] = min(COUNT_MAX, running[pol] + added[pol])
            flagged[pol] += added[pol]
        await bench.tick(beat)
    await bench.drain()

    # Six errors flagged three times each, far past the headroom
    assert flagged == [18, 18], flagged
    assert min(held) > 0, f"no addition met a full counter {held}"
    assert ports(bench) == [COUNT_MAX, COUNT_MAX]

    # Random data, counted until the sync is lost and ignored in HUNT
    for _ in range(40):
        await bench.tick(bench.random_beat())
    await bench.drain()
    assert bench.sync == [0, 0]
    assert ports(bench) == [COUNT_MAX, COUNT_MAX]
    dut._log.info(f"additions that met a full counter {held}")


HEADROOM = {
    "1": lambda flags: 1,
    "F - 1": lambda flags: flags - 1,
    "F": lambda flags: flags,
    "F + 1": lambda flags: flags + 1,
}


@cocotb.test()
async def test_limit_crossed_in_one_beat(dut):
    """One beat of several flags meets a counter a few below the limit. With
    F the flag count of the beat, the headroom is 1 and F - 1 (crossing), F
    (landing on the limit) and F + 1 (stopping one below it)."""
    bench = await make_bench(dut, 62)
    for poly, fmt in ((PRBS31, QPSK), (PRBS7, QAM16)):
        await lock(bench, poly, fmt)
        width = 4 if fmt == QAM16 else 2
        errors = max(2, width * bench.p // 8)
        for names in (("1", "F"), ("F - 1", "F + 1"), ("F", "1"), ("F + 1", "F - 1")):
            await settle(bench, fmt)
            beat = error_beat(bench, fmt, (errors, errors))
            added = additions(bench, beat, fmt)
            assert min(added) >= 2, added

            start = [COUNT_MAX - HEADROOM[names[pol]](added[pol]) for pol in range(POLS)]
            await preset(bench, start)
            await bench.tick(beat, fmt=fmt)
            await bench.drain()

            expected = [min(COUNT_MAX, start[pol] + added[pol]) for pol in range(POLS)]
            assert ports(bench) == expected, (poly, fmt, start, added, ports(bench))
            dut._log.info(f"PRBS_POLY {poly}, format {fmt}, headroom {names}: "
                          f"{start} + {added} -> {ports(bench)}")


@cocotb.test()
async def test_clear_restarts_from_limit(dut):
    """A clear of one counter at the limit restarts it from 0 and leaves the
    other at the limit, a clear that meets an addition keeps the addition
    alone, and a reset returns both to 0."""
    bench = await make_bench(dut, 63)
    await lock(bench, PRBS31, QPSK)

    await preset(bench, [COUNT_MAX - 1, COUNT_MAX - 2])
    for b in range(10):
        await bench.tick(error_beat(bench, QPSK, (1, 1) if b == 0 else (0, 0)))
    await bench.drain()
    assert ports(bench) == [COUNT_MAX, COUNT_MAX]

    # Clear of X alone
    await bench.tick(None, clear=(1, 0))
    await bench.tick(None)
    assert ports(bench) == [0, COUNT_MAX]

    # X counts again from 0, three flags for every isolated error
    for b in range(30):
        await bench.tick(error_beat(bench, QPSK, (1, 1) if b % 5 == 0 and b < 20 else (0, 0)))
    await bench.drain()
    assert ports(bench) == [12, COUNT_MAX]

    # Clear of Y in the clock of its addition
    beat = error_beat(bench, QPSK, (1, 1))
    added = additions(bench, beat, QPSK)
    assert min(added) > 0, added
    await bench.tick(beat)
    while not bench.updates:
        await bench.tick(None)
    (due,) = bench.updates
    while bench.cycle < due:
        await bench.tick(None)
    await bench.tick(None, clear=(0, 1))
    await bench.drain()
    assert ports(bench) == [12 + added[0], added[1]]

    # Reset from the limit
    await settle(bench, QPSK)
    await preset(bench, [COUNT_MAX, COUNT_MAX])
    await bench.tick(None, rst_n=0)
    await bench.tick(None)
    assert ports(bench) == [0, 0]
