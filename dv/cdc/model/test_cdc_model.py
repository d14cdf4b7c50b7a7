# =============================================================================
# test_cdc_model.py : self-tests of the compensator's cycle model
# =============================================================================

import numpy as np
import pytest

import cdc_math
import cdc_model as cm

BUILDS = (32, 256)


# -----------------------------------------------------------------------------
# A pin-level bench around the model
# -----------------------------------------------------------------------------

class Bench:
    def __init__(self, n_fft):
        self.model = cm.CdcModel(n_fft)
        self.build = self.model.build
        self.inputs = []
        self.log = []

    @property
    def cycle(self):
        return self.model.cycle

    def step(self, pins=cm.IDLE_PINS):
        lanes = self.inputs.pop(0) if self.inputs else None
        out = self.model.step(lanes, pins)
        self.log.append(out)
        return out

    def idle(self, cycles):
        for _ in range(cycles):
            self.step()

    def transfer(self, addr, write, data=0, strb=0xF):
        """Setup and access phases; returns the completing cycle's output and cycle."""
        name = cm.ADDR.get(addr, addr) if isinstance(addr, str) else addr
        self.step(cm.ApbPins(1, 0, int(write), name, data, strb))
        waits = 0
        while True:
            cycle = self.cycle
            out = self.step(cm.ApbPins(1, 1, int(write), name, data, strb))
            if out.pready:
                return out, cycle
            waits += 1
            assert waits < 4

    def write(self, addr, data, strb=0xF):
        return self.transfer(addr, True, data, strb)

    def read(self, addr):
        out, cycle = self.transfer(addr, False)
        return out.rdata, out.slverr, cycle


def random_beats(rng, count, S, amp=127):
    return [rng.integers(-amp, amp + 1, size=(4, S)).astype(np.int64) for _ in range(count)]


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("n_fft", BUILDS)
def test_reset_set_delays_the_stream(n_fft):
    """With the reset set the output is the valid input delayed by M/2
    samples, each block D clocks after its B beat, across gaps."""
    rng = np.random.default_rng(1)
    bench = Bench(n_fft)
    b = bench.build
    beats = random_beats(rng, 12, b.S, amp=100)
    entries, b_cycles, parity = [], [], 0
    for beat in beats:
        entries.append(beat)
        if parity:
            b_cycles.append(len(entries) - 1)
        parity ^= 1
        entries.extend([None] * int(rng.integers(0, 4)))
    bench.inputs = list(entries)
    bench.idle(len(entries) + b.latency + 4)
    valid = [c for c, out in enumerate(bench.log) if out.valid]
    assert valid == sorted([c + b.latency for c in b_cycles] + [c + b.latency + 1 for c in b_cycles])
    seen = np.concatenate([bench.log[c].lanes for c in valid], axis=1)
    stream = np.concatenate(beats, axis=1)
    delayed = np.concatenate((np.zeros((4, b.M // 2), dtype=np.int64), stream), axis=1)
    assert np.array_equal(seen, delayed[:, :seen.shape[1]])
    assert b.latency == {32: 24, 256: 36}[n_fft]


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

def test_apb_access_timing_and_errors():
    bench = Bench(32)
    bench.step()
    out, cycle = bench.write("BETA", 0xFFFFFFFF)
    assert out.slverr == 0 and bench.log[-1].pready == 1
    data, err, _ = bench.read("BETA")
    assert (data, err) == (0xFFFFF, 0)
    assert [out.pready for out in bench.log[-3:]] == [1, 0, 1]
    assert bench.read("ID")[:2] == (cm.BLOCK_ID, 0)
    assert bench.read("BUILD")[:2] == (5 | (12 << 8), 0)
    assert bench.read(0x018)[:2] == (0, 1)
    assert bench.read(cm.ADDR["GAIN"] + 2)[:2] == (0, 1)
    assert bench.write(cm.ADDR["CMD"] + 1, cm.CMD_COMMIT)[0].slverr == 1
    assert bench.write("CMD", 3)[0].slverr == 1
    assert bench.write("CMD", 3, strb=0xE)[0].slverr == 0
    assert bench.read("STATUS")[0] == 0
    bench.write("GAIN", 0xABCD, strb=0x2)
    assert bench.read("GAIN")[0] == (1024 & 0xFF) | 0x300
    assert bench.read(cm.mon_sel_addr(15))[0] == 0
    bench.write(cm.mon_sel_addr(15), 0x1FF)
    assert bench.read(cm.mon_sel_addr(15))[0] == 0x107


def test_read_returns_the_first_access_cycle():
    """A read takes its data in its first access cycle: an engine commit's
    BUSY shows in a read whose first access cycle follows the commit."""
    bench = Bench(32)
    _, commit = bench.write("CMD", cm.CMD_COMMIT)
    data, _, done = bench.read("STATUS")
    assert done == commit + 2 + 1
    assert data & 1


# -----------------------------------------------------------------------------
# Engine and swap
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("n_fft", BUILDS)
def test_engine_schedule_and_swap(n_fft):
    rng = np.random.default_rng(2)
    bench = Bench(n_fft)
    N = n_fft
    bench.write("BETA", 5000)
    bench.write("GAIN", 1500)
    _, x = bench.write("CMD", cm.CMD_COMMIT)
    bench.write("BETA", 7)
    while bench.cycle <= x + N + 7:
        assert bench.model.busy == (bench.cycle >= x + 1)
        bench.step()
    assert not bench.model.busy and bench.model.pending
    assert bench.model.irq_status == cm.IRQ_ENGINE
    assert bench.model.last_done == x + N + 7
    expected = cdc_math.coefficients(5000, 1500, N)
    assert np.array_equal(bench.model.staging, expected)
    assert np.array_equal(bench.model.active, cdc_math.reset_coefficients(N))

    # the swap waits in the gap, then takes the first block
    bench.idle(50)
    assert bench.model.pending
    assert bench.write("STG_DATA", 1)[0].slverr == 1
    assert bench.write("CMD", cm.CMD_SWAP)[0].slverr == 1
    assert bench.model.stg_addr == 0
    bench.inputs = random_beats(rng, 4, bench.build.S)
    b_cycle = bench.cycle + 1
    bench.idle(4)
    m = b_cycle + bench.build.multiply_lag
    bench.idle(m - bench.cycle)
    assert bench.model.pending
    bench.step()
    assert not bench.model.pending and bench.model.last_swap == m
    assert np.array_equal(bench.model.active, expected)
    assert bench.model.status_word() == (cm.SOURCE_ENGINE << 2) | (1 << 8)


def test_commit_meets_done_and_pending():
    bench = Bench(32)
    N = 32
    _, x = bench.write("CMD", cm.CMD_COMMIT)
    bench.idle(x + N + 7 - 1 - bench.cycle)
    _, second = bench.write("CMD", cm.CMD_COMMIT)
    assert second == x + N + 7
    assert not bench.model.pending and bench.model.irq_status & cm.IRQ_ENGINE
    bench.idle(second + N + 10 - bench.cycle)
    assert bench.model.pending
    bench.write("CMD", cm.CMD_COMMIT)
    assert not bench.model.pending and bench.model.busy
    assert bench.model.cover["swap_cancelled"] == 1


def test_software_table_and_readback():
    rng = np.random.default_rng(3)
    bench = Bench(32)
    words = [int(w) for w in rng.integers(0, 1 << 32, size=32)]
    bench.write("STG_ADDR", 30)
    for word in words:
        assert bench.write("STG_DATA", word)[0].slverr == 0
    assert bench.model.stg_addr == 30
    bench.write("STG_ADDR", 4)
    bench.write("STG_DATA", 0xFFFFFFFF, strb=0x5)
    bench.write("CMD", cm.CMD_SWAP)
    bench.inputs = random_beats(rng, 2, 12)
    bench.idle(20)
    assert bench.model.source == cm.SOURCE_SOFTWARE
    bench.write("ACT_ADDR", 30)
    seen = [bench.read("ACT_DATA")[0] for _ in range(32)]
    want = [words[(k - 30) % 32] & 0x0FFF0FFF for k in range(30, 62)]
    k4 = (4 - 30) % 32
    want[k4] = (words[(4 - 30) % 32] & 0x0F000F00 | 0x00FF00FF)
    assert seen == want
    assert bench.model.act_addr == 30


# -----------------------------------------------------------------------------
# Monitor, counters and interrupts
# -----------------------------------------------------------------------------

def test_monitor_result_timing_and_value():
    rng = np.random.default_rng(4)
    bench = Bench(32)
    sels = [(1, 3)] + [(0, 0)] * 7 + [(1, 5)] + [(0, 0)] * 7
    bench.write(cm.mon_sel_addr(0), 0x103)
    bench.write(cm.mon_sel_addr(8), 0x105)
    bench.write("MON_CTRL", 1 | (1 << 8))
    beats = random_beats(rng, 4, 12)
    bench.inputs = list(beats)
    start = bench.cycle
    counted = None
    for _ in range(60):
        cycle = bench.cycle
        bench.step()
        if counted is None and bench.model.mon_count:
            counted = cycle
    last_multiply = start + 3 + bench.build.multiply_lag
    assert counted == last_multiply + cm.MON_RESULT_LAG
    assert bench.model.mon_count == 1
    energy = [0, 0]
    stream = np.concatenate([np.zeros((4, 8), dtype=np.int64)] + beats, axis=1)
    coefs = cdc_math.reset_coefficients(32)
    for block in range(2):
        points = stream[:, 24 * block: 24 * block + 32]
        for pol in range(2):
            even, odd = cdc_math.forward(np.stack((points[2 * pol], points[2 * pol + 1]), axis=-1))
            energy[pol] += cdc_math.monitor_energy(cdc_math.multiply(even, coefs, 0),
                                                   cdc_math.multiply(odd, coefs, 1), sels)
    assert (bench.model.mon_x, bench.model.mon_y) == tuple(energy)


def test_sat_counter_clear_meets_addition():
    bench = Bench(32)
    bench.inputs = [np.full((4, 12), 127, dtype=np.int64)] * 2
    bench.write("GAIN", 2047)
    bench.write("CMD", cm.CMD_COMMIT)
    bench.idle(60)
    assert bench.model.sat_x == 0
    bench.inputs = [np.full((4, 12), 127, dtype=np.int64)] * 2
    bench.idle(40)
    assert bench.model.sat_x > 0 and bench.model.irq_status & cm.IRQ_SAT
    count = bench.model.sat_x
    bench.inputs = [np.full((4, 12), 127, dtype=np.int64)] * 2
    due = None
    while due is None:
        bench.step()
        due = min((c for c, add in bench.model.sat_adds.items() if add[0]), default=None)
    bench.idle(due - 1 - bench.cycle)
    _, cycle = bench.write("SAT_X", 0)
    assert cycle == due and count > 0
    assert bench.model.sat_x == 0
    assert bench.model.cover["sat_clear_meets_add_x"] == 1


def test_irq_is_registered():
    bench = Bench(32)
    bench.write("IRQ_ENABLE", cm.IRQ_ENGINE)
    _, x = bench.write("CMD", cm.CMD_COMMIT)
    bench.idle(x + 32 + 12 - bench.cycle)
    irq = [out.irq for out in bench.log]
    rise = irq.index(1)
    assert rise == x + 32 + 7 + 2
    _, clear = bench.write("IRQ_STATUS", cm.IRQ_ENGINE)
    bench.idle(3)
    irq = [out.irq for out in bench.log]
    assert irq[clear + 1] == 1 and irq[clear + 2] == 0
