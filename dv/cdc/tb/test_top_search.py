# =============================================================================
# test_top_search.py : monitor results of dispersion sweep points, RTL against model
# =============================================================================

import os
import time

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import cdc_math as cm
import study_search as ss

CLOCK_PS = 2000

REG = {
    "STATUS":     0x00C,
    "BETA":       0x010,
    "CMD":        0x008,
    "MON_CTRL":   0x030,
    "MON_STATUS": 0x034,
    "MON_X_LO":   0x038,
    "MON_X_HI":   0x03C,
    "MON_Y_LO":   0x040,
    "MON_Y_HI":   0x044,
    "IRQ_STATUS": 0x050,
    "MON_SEL":    0x080,
}
CMD_COMMIT = 1
STATUS_BUSY = 1
STATUS_PENDING = 2
IRQ_MONITOR = 4
TIMEOUT = 200


class TbError(Exception):
    pass


# -----------------------------------------------------------------------------
# Port access, one cycle at a time
# -----------------------------------------------------------------------------

def read_uint(handle):
    value = handle.value
    if not value.is_resolvable:
        raise TbError(f"{handle._name} is unknown")
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def pack_lane(samples):
    return int.from_bytes(np.asarray(samples, dtype=np.int64).astype(np.int8).tobytes(), "little")


def unpack_lane(word, samples):
    return np.frombuffer(word.to_bytes(samples, "little"), dtype=np.int8).astype(np.int64)


class Top:

    def __init__(self, dut):
        self.dut = dut
        self.samples = len(dut.adc_xi_i) // 8
        self.n_fft = 8 * self.samples // 3
        self.cycle = 0
        self.outputs = []

    async def tick(self, valid=0, lanes=None, rst_n=1, **apb):
        """Drive one cycle, then sample the outputs of that cycle."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = rst_n
        dut.adc_valid_i.value = valid
        if lanes is not None:
            for handle, lane in zip((dut.adc_xi_i, dut.adc_xq_i, dut.adc_yi_i, dut.adc_yq_i), lanes):
                handle.value = pack_lane(lane)
        dut.psel_i.value = apb.get("psel", 0)
        dut.penable_i.value = apb.get("penable", 0)
        dut.pwrite_i.value = apb.get("pwrite", 0)
        dut.paddr_i.value = apb.get("paddr", 0)
        dut.pwdata_i.value = apb.get("pwdata", 0)
        dut.pstrb_i.value = 0xF
        await ReadOnly()
        if read_uint(dut.out_valid_o):
            self.outputs.append([unpack_lane(read_uint(h), self.samples)
                                 for h in (dut.out_xi_o, dut.out_xq_o, dut.out_yi_o, dut.out_yq_o)])
        self.cycle += 1
        return read_uint(dut.pready_o), read_uint(dut.pslverr_o), read_uint(dut.prdata_o)

    async def start(self):
        # A falling edge on rst_n before the first clock edge
        dut = self.dut
        dut.rst_n.value = 1
        dut.pprot_i.value = 0
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.adc_valid_i.value = 0
        await Timer(CLOCK_PS // 8, unit="ps")
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        for _ in range(6):
            await self.tick(rst_n=0)
        for _ in range(4):
            await self.tick()

    async def access(self, addr, write, data=0):
        fields = dict(psel=1, pwrite=int(write), paddr=addr, pwdata=data)
        await self.tick(**fields)
        for _ in range(TIMEOUT):
            ready, error, rdata = await self.tick(penable=1, **fields)
            if ready:
                if error:
                    raise TbError(f"{'write' if write else 'read'} of 0x{addr:03x} gave pslverr_o")
                return rdata
        raise TbError(f"access to 0x{addr:03x} never completed")

    async def write(self, addr, data):
        await self.access(addr, True, data)

    async def read(self, addr):
        return await self.access(addr, False)


# -----------------------------------------------------------------------------
# One sweep point
# -----------------------------------------------------------------------------

def beats_of(lanes, samples):
    count = lanes.shape[1] // samples
    return [lanes[:, b * samples:(b + 1) * samples] for b in range(count)]


def expected_outputs(lanes, beta, n_fft):
    """Output beats of every block, in the order the block sends them."""
    beats = []
    overlap, samples, _ = cm.sizes(n_fft)
    coefs = cm.coefficients(beta, cm.GAIN_ONE, n_fft)
    per_pol = []
    for pol in range(2):
        stream = lanes[2 * pol].astype(np.int64) + 1j * lanes[2 * pol + 1].astype(np.int64)
        _, _, y = cm.compensate_blocks(cm.frame(stream, n_fft), coefs)
        out, _ = cm.output_values(y[..., overlap:, :])
        per_pol.append(out.reshape(-1, samples, 2))
    for index in range(per_pol[0].shape[0]):
        beats.append(np.stack([per_pol[0][index, :, 0], per_pol[0][index, :, 1],
                               per_pol[1][index, :, 0], per_pol[1][index, :, 1]]))
    return beats


def point_from_environment():
    text = os.environ.get("CDC_SEARCH_POINT")
    if not text:
        raise TbError("no sweep point selected (CDC_SEARCH_POINT=channel,setting)")
    channel_ps_nm, setting_ps_nm = (float(v) for v in text.split(","))
    log2_blocks = int(os.environ.get("CDC_SEARCH_LOG2_BLOCKS", ss.LOG2_BLOCKS))
    # Seed of this setting in the model sweep of the same channel list
    channel_index = ss.CHANNELS_PS_NM.index(channel_ps_nm) if channel_ps_nm in ss.CHANNELS_PS_NM else 9
    number = ss.sweep_settings().index(setting_ps_nm)
    return ss.Point(channel_ps_nm, setting_ps_nm, 100_000 + 1000 * channel_index + number,
                    log2_blocks=log2_blocks)


@cocotb.test()
async def test_search_point(dut):
    """Commit, one lead block, a monitor window, then MON_X and MON_Y and every output beat."""
    started = time.time()
    top = Top(dut)
    point = point_from_environment()
    if top.n_fft != point.n_fft:
        point = ss.Point(point.channel_ps_nm, point.setting_ps_nm, point.seed, log2_blocks=point.log2_blocks,
                         n_fft=top.n_fft)
    beta = cm.beta_from_ps_nm(point.setting_ps_nm, point.n_fft)
    lanes = ss.point_record(point)
    beats = beats_of(lanes, top.samples)
    window = 1 << point.log2_blocks
    beats = beats[:2 * (window + 1)]
    want_x, want_y = ss.window_results(lanes, beta, point.n_fft, point.log2_blocks)
    want_beats = expected_outputs(lanes[:, :len(beats) * top.samples], beta, point.n_fft)
    dut._log.info("point %s, BETA %d, expected MON_X %d MON_Y %d (model %.0f s)",
                  point, beta, want_x, want_y, time.time() - started)

    await top.start()
    await top.write(REG["BETA"], beta & ((1 << cm.BETA_W) - 1))
    await top.write(REG["CMD"], CMD_COMMIT)
    for _ in range(TIMEOUT + point.n_fft):
        status = await top.read(REG["STATUS"])
        if status & STATUS_PENDING and not status & STATUS_BUSY:
            break
    else:
        raise TbError("the engine run never ended in a pending swap")

    # The lead block takes the swap, so the window starts with the next one
    for beat in beats[:2]:
        await top.tick(valid=1, lanes=beat)
    for _ in range(40):
        await top.tick()
    for select, (enable, pair) in enumerate(cm.search_selects(point.n_fft)):
        await top.write(REG["MON_SEL"] + 4 * select, (enable << 8) | pair)
    await top.write(REG["MON_CTRL"], (point.log2_blocks << 8) | 1)

    for beat in beats[2:]:
        await top.tick(valid=1, lanes=beat)
    for _ in range(80):
        await top.tick()

    irq = await top.read(REG["IRQ_STATUS"])
    status = await top.read(REG["MON_STATUS"])
    mon_x = await top.read(REG["MON_X_LO"]) | (await top.read(REG["MON_X_HI"]) << 32)
    mon_y = await top.read(REG["MON_Y_LO"]) | (await top.read(REG["MON_Y_HI"]) << 32)
    dut._log.info("MON_STATUS 0x%08x, MON_X %d, MON_Y %d, %d cycles, %.0f s",
                  status, mon_x, mon_y, top.cycle, time.time() - started)

    errors = []
    if not irq & IRQ_MONITOR:
        errors.append("no MONITOR interrupt")
    if status & 0xFFFF != 1 or (status >> 16) & 0xFF != 1:
        errors.append(f"MON_STATUS 0x{status:08x}, expected count 1 and stamp 1")
    if (mon_x, mon_y) != (want_x, want_y):
        errors.append(f"MON_X {mon_x} MON_Y {mon_y}, expected {want_x} {want_y}")
    if len(top.outputs) != len(want_beats):
        errors.append(f"{len(top.outputs)} output beats, expected {len(want_beats)}")
    bad = [i for i, (seen, want) in enumerate(zip(top.outputs, want_beats)) if not np.array_equal(seen, want)]
    if bad:
        errors.append(f"{len(bad)} output beats differ from the model, first {bad[0]}")
    for line in errors:
        dut._log.error(line)
    assert not errors
