# =============================================================================
# cdc_pack.py : packing of the compensator's internal buses
# =============================================================================
"""Integer images of the packed structs that pass between the units.

A half or a block holds points[pol][i] with element (0, 0) in the lowest bits
and the real part above the imaginary part. The tag sits above the points.
"""

import numpy as np

POLS = 2
STAMP_W = 8
TAG_W = STAMP_W + 2
SAMPLE_BYTES = 1
SPEC_BYTES = 2


def pack_tag(valid=0, odd=0, stamp=0):
    return (int(valid) << (STAMP_W + 1)) | (int(odd) << STAMP_W) | (int(stamp) & ((1 << STAMP_W) - 1))


def unpack_tag(word):
    return {"valid": (word >> (STAMP_W + 1)) & 1, "odd": (word >> STAMP_W) & 1,
            "stamp": word & ((1 << STAMP_W) - 1)}


def pack_points(points, component_bytes):
    """points (pols, count, 2) of (re, im) to an integer."""
    points = np.asarray(points, dtype=np.int64)
    dtype = "<i1" if component_bytes == 1 else "<i2"
    pairs = np.stack((points[..., 1], points[..., 0]), axis=-1).astype(dtype)
    return int.from_bytes(pairs.tobytes(), "little")


def unpack_points(word, count, component_bytes):
    dtype = "<i1" if component_bytes == 1 else "<i2"
    raw = (word & ((1 << (POLS * count * 2 * 8 * component_bytes)) - 1)).to_bytes(
        POLS * count * 2 * component_bytes, "little")
    pairs = np.frombuffer(raw, dtype=dtype).astype(np.int64).reshape(POLS, count, 2)
    return pairs[..., ::-1].copy()


def pack_bus(tag, points, component_bytes):
    points = np.asarray(points)
    bits = POLS * points.shape[-2] * 2 * 8 * component_bytes
    return (tag << bits) | pack_points(points, component_bytes)


def unpack_bus(word, count, component_bytes):
    bits = POLS * count * 2 * 8 * component_bytes
    return unpack_tag(word >> bits), unpack_points(word, count, component_bytes)


def bus_points(width, component_bytes):
    """Points per polarization of a bus of the given width."""
    return (width - TAG_W) // (POLS * 2 * 8 * component_bytes)
