# =============================================================================
# test_system.py : compensator and equalizer RTL against the chained models
# =============================================================================

import os
import time

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import cdc_math as cm
import nnq_channel_stim as cs
import nnq_model_monitor as mon
import study_chain as sc
from nnq_model import NnqModel

CLOCK_PS = 2000
TIMEOUT = 400
DRAIN = 200

CDC_BETA = 0x010
CDC_CMD = 0x008
CDC_STATUS = 0x00C
CDC_COMMIT = 1
CDC_PENDING = 2
EQ_STATUS = cs.REG["STATUS"]
EQ_SNR_X = 0x104
EQ_SNR_Y = 0x108


class TbError(Exception):
    pass


def read_uint(handle):
    value = handle.value
    if not value.is_resolvable:
        raise TbError(f"{handle._name} is unknown")
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def pack_lane(samples):
    return int.from_bytes(np.asarray(samples, dtype=np.int64).astype(np.int8).tobytes(), "little")


def unpack_bytes(value, count):
    return np.frombuffer(value.to_bytes(count, "little"), dtype=np.int8).astype(np.int64)


def unpack_nibbles(value, count):
    raw = np.frombuffer(value.to_bytes((count + 1) // 2, "little"), dtype=np.uint8).astype(np.int64)
    out = np.empty(2 * raw.size, dtype=np.int64)
    out[0::2] = raw & 0xF
    out[1::2] = raw >> 4
    return out[:count]


# -----------------------------------------------------------------------------
# Driver
# -----------------------------------------------------------------------------

class Chain:

    def __init__(self, dut):
        self.dut = dut
        self.samples = len(dut.adc_xi_i) // 8
        self.syms = self.samples // 2
        self.cycle = 0
        self.soft = []
        self.bits = []

    async def tick(self, valid=0, lanes=None, rst_n=1, port="", **apb):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = rst_n
        dut.adc_valid_i.value = valid
        if lanes is not None:
            for handle, lane in zip((dut.adc_xi_i, dut.adc_xq_i, dut.adc_yi_i, dut.adc_yq_i), lanes):
                handle.value = pack_lane(lane)
        for prefix in ("", "cdc_"):
            fields = apb if prefix == port else {}
            getattr(dut, f"{prefix}psel_i").value = fields.get("psel", 0)
            getattr(dut, f"{prefix}penable_i").value = fields.get("penable", 0)
            getattr(dut, f"{prefix}pwrite_i").value = fields.get("pwrite", 0)
            getattr(dut, f"{prefix}paddr_i").value = fields.get("paddr", 0)
            getattr(dut, f"{prefix}pwdata_i").value = fields.get("pwdata", 0)
        await ReadOnly()
        if read_uint(dut.out_valid_o):
            soft = np.empty((2, self.syms, 2), dtype=np.int64)
            soft[0, :, 0] = unpack_bytes(read_uint(dut.out_x_soft_i_o), self.syms)
            soft[0, :, 1] = unpack_bytes(read_uint(dut.out_x_soft_q_o), self.syms)
            soft[1, :, 0] = unpack_bytes(read_uint(dut.out_y_soft_i_o), self.syms)
            soft[1, :, 1] = unpack_bytes(read_uint(dut.out_y_soft_q_o), self.syms)
            self.soft.append(soft[..., 0] + 1j * soft[..., 1])
            self.bits.append(np.stack([unpack_nibbles(read_uint(dut.out_x_bits_o), self.syms),
                                       unpack_nibbles(read_uint(dut.out_y_bits_o), self.syms)]))
        self.cycle += 1
        return (read_uint(getattr(dut, f"{port}pready_o")), read_uint(getattr(dut, f"{port}pslverr_o")),
                read_uint(getattr(dut, f"{port}prdata_o")))

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(CLOCK_PS // 8, unit="ps")
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        for _ in range(6):
            await self.tick(rst_n=0)
        for _ in range(4):
            await self.tick()

    async def access(self, port, addr, write, data=0):
        fields = dict(psel=1, pwrite=int(write), paddr=addr, pwdata=data)
        await self.tick(port=port, **fields)
        for _ in range(TIMEOUT):
            ready, error, rdata = await self.tick(port=port, penable=1, **fields)
            if ready:
                if error:
                    raise TbError(f"{port}access to 0x{addr:03x} gave pslverr_o")
                return rdata
        raise TbError(f"{port}access to 0x{addr:03x} never completed")


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_chain(dut):
    """Channel with dispersion into the compensator, its output into the equalizer."""
    started = time.time()
    d_ps_nm = float(os.environ.get("CDC_SYSTEM_PS_NM", "2000"))
    seed = int(os.environ.get("CDC_SYSTEM_SEED", "1"))
    limit = int(os.environ.get("CDC_SYSTEM_BEATS", "0"))
    chain = Chain(dut)

    # Model chain on the same channel
    link = sc.channel_link(d_ps_nm, seed)
    raw = sc.chain_scenario(d_ps_nm, seed, exact=True, link=link)
    if limit:
        raw.entries, raw.source = raw.entries[:limit], raw.source[:limit]
    model = NnqModel(P=chain.syms, G=8, B=8)
    model.log_enabled = False
    capture = cs.run_model(raw, model)
    inputs = cs.beats_of(link, chain.syms)[:len(raw.entries)]
    dut._log.info("%+.0f ps/nm, seed %d: %d beats, model chain %.0f s", d_ps_nm, seed, len(inputs),
                  time.time() - started)

    await chain.start()
    beta = cm.beta_from_ps_nm(d_ps_nm, sc.N_FFT)
    await chain.access("cdc_", CDC_BETA, True, beta & ((1 << cm.BETA_W) - 1))
    await chain.access("cdc_", CDC_CMD, True, CDC_COMMIT)
    for _ in range(TIMEOUT):
        if await chain.access("cdc_", CDC_STATUS, False) & CDC_PENDING:
            break
    else:
        raise TbError("the compensator never had a swap pending")
    for addr, data in raw.setup:
        await chain.access("", addr, True, data)
    for beat in inputs:
        await chain.tick(valid=1, lanes=beat)
    for _ in range(DRAIN):
        await chain.tick()
    snr = [await chain.access("", EQ_SNR_X, False), await chain.access("", EQ_SNR_Y, False)]

    errors = []
    if len(chain.soft) != len(capture.soft):
        errors.append(f"{len(chain.soft)} output beats, model chain {len(capture.soft)}")
    for index, (seen, want) in enumerate(zip(chain.soft, capture.soft)):
        if not np.array_equal(seen, want) or not np.array_equal(chain.bits[index], capture.bits[index]):
            errors.append(f"output beat {index} differs from the model chain")
            break
    # The model's registers lag its last window by the update delay, so the
    # reading is checked against the last window itself
    last = model.snr_windows[-1]["snr"] if model.snr_windows else (0, 0)
    want_snr = [mon.snr_register(code, True) for code in last]
    if snr != want_snr:
        errors.append(f"SNR_X, SNR_Y 0x{snr[0]:05x} 0x{snr[1]:05x}, model chain 0x{want_snr[0]:05x} 0x{want_snr[1]:05x}")

    verdict = cs.evaluate(raw, capture) if not limit else None
    if verdict is not None:
        # SNR estimate against the chain with the twin in place of the block
        _, twin, worst, failures = sc.compare(d_ps_nm, seed)
        verdict.note(f"largest SNR difference from the twin chain {worst} dB, twin lock after "
                     f"{twin.lock_symbols} symbols")
        verdict.failures += failures
    dut._log.info("%d output beats compared, %d cycles, %.0f s", min(len(chain.soft), len(capture.soft)),
                  chain.cycle, time.time() - started)
    if verdict is not None:
        for note in verdict.notes:
            dut._log.info("  %s", note)
        errors += verdict.failures
    for line in errors:
        dut._log.error(line)
    assert not errors
