#!/usr/bin/env python3
# =============================================================================
# make_qam_gap_s4.py : writes qam_gap_s4.json from the bit-exact model
# =============================================================================
"""Runs the 16QAM gap scenario of seed 4 on the bit-exact model and keeps,
for each output, the wrong bits and quadrant turns of the symbols around the
gap. Usage: python3 dv/tests/cases/make_qam_gap_s4.py"""

import json
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path[:0] = [str(ROOT / "dv" / "tb"), str(ROOT / "dv" / "model")]

import numpy as np  # noqa: E402

import bits  # noqa: E402
import nnq_channel_stim as cs  # noqa: E402
import test_top_qam as qam  # noqa: E402
from nnq_model import NnqModel  # noqa: E402

SEED = 4
P = 48
SPAN = 64


def main():
    scenario = qam.gap_scenario(P, SEED)
    model = NnqModel(P=P, G=8, B=8)
    model.log_enabled = False
    capture = cs.run_model(scenario, model)
    found = cs.bit_errors(scenario, capture, bits.QAM16, cs.PHASE_SETTLE[bits.QAM16])
    rx = capture.bit_stream()
    tx = cs.tx_for_outputs(scenario, capture, "tx_values")
    first = scenario.info["gap_beat"] * P

    outputs = []
    for a in found:
        fill = qam.gap_fill(model.B, a.delay)
        wrong = np.zeros(rx.shape[1], dtype=np.int64)
        n = a.error_symbols
        wrong[n] = (rx[a.rx_pol, n] ^ tx[a.tx_pol, n - a.delay]) & 0xF
        turns = qam.quadrant_turns(scenario, capture, a)
        low, high = first - SPAN, first + fill + 1 + SPAN
        outputs.append(dict(output=a.rx_pol, delay=a.delay, fill=fill,
                            wrong=wrong[low:high].tolist(), turns=turns[low:high].tolist()))

    # one line per output keeps the file readable and its diffs small
    head = dict(generator="dv/tests/cases/make_qam_gap_s4.py", seed=SEED, P=P,
                first=SPAN, span=SPAN)
    lines = [f" {json.dumps(key)}: {json.dumps(value)}," for key, value in head.items()]
    rows = ",\n".join(f"  {json.dumps(entry)}" for entry in outputs)
    text = "{\n" + "\n".join(lines) + '\n "outputs": [\n' + rows + "\n ]\n}\n"
    (HERE / "qam_gap_s4.json").write_text(text)


if __name__ == "__main__":
    main()
