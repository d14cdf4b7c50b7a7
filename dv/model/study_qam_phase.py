#!/usr/bin/env python3
# =============================================================================
# study_qam_phase.py : noiseless 16QAM phase cases on the model
# =============================================================================
"""Runs the 16QAM part of the top-level phase case (four fixed carrier phases
and a 1 GHz offset, no noise) on the bit-exact model for one seed, and lists
every bit error after the settling time with the carrier stages around it.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [HERE, os.path.join(HERE, "..", "tb")]

import bits  # noqa: E402
import channel  # noqa: E402
import nnq_channel_stim as cs  # noqa: E402
import nnq_model  # noqa: E402

# Same case as the offset scenario of the top-level 16QAM test
OFFSET_PHASE_RAD = 0.10
OFFSET_HZ = 1e9

def offset_scenario(P, seed):
    fmt = bits.QAM16
    cfg = channel.ChannelConfig(symbols=cs.PHASE_SYMBOLS[fmt], seed=seed, fmt=fmt, sections=2,
                                dgd=0.03, carrier_phase_rad=OFFSET_PHASE_RAD,
                                freq_offset_hz=OFFSET_HZ)
    return cs.scenario_from(f"phase_{fmt}_{OFFSET_PHASE_RAD:g}_offset", P, cfg,
                            cs.setup_writes(P, fmt=fmt), fmt=fmt, phase=OFFSET_PHASE_RAD)


def scenarios(P, seed):
    for phase in cs.PHASES_RAD:
        yield f"{phase:g} rad", cs.phase_scenario(P, seed, bits.QAM16, phase)
    yield f"{OFFSET_PHASE_RAD:g} rad, 1 GHz", offset_scenario(P, seed)


def stages(model, capture, P, B, pol, symbol):
    """Carrier stages of the beat that holds an output symbol."""
    beat_index = symbol // P
    t = capture.cycles[beat_index] - nnq_model.LATENCY
    entry = model.log.get(t)
    if entry is None or "theta" not in entry:
        return "no log"
    before = model.log.get(capture.cycles[beat_index - 1] - nnq_model.LATENCY) if beat_index else None
    last = int(before["psi"][pol][-1]) if before is not None and "psi" in before else None
    return (f"beat cycle {t}, sub-block {(symbol % P) // B}, dphi {entry['dphi']}, phi0 {entry['phi0']}, "
            f"theta {entry['theta'][pol].tolist()}, psi {entry['psi'][pol].tolist()} "
            f"(psi of the last sub-block before: {last})")


def run(seed, P, G, B, detail):
    total = 0
    for label, scenario in scenarios(P, seed):
        model = nnq_model.NnqModel(P, G, B)
        model.log_enabled = detail
        capture = cs.run_model(scenario, model)
        settle = cs.PHASE_SETTLE[bits.QAM16]
        found = cs.bit_errors(scenario, capture, bits.QAM16, settle)
        errors = sum(a.errors for a in found)
        count = sum(a.bits for a in found)
        total += errors
        lock, lock_at = cs.lock_symbol(scenario, capture)
        print(f"seed {seed} {label}: {errors} bit errors in {count} bits from symbol {settle}, "
              f"lock at symbol {lock_at}, distinct {bits.distinct(found)}", flush=True)
        if not errors:
            continue
        rx = capture.bit_stream()
        tx = cs.tx_for_outputs(scenario, capture, "tx_values")
        soft = capture.soft_stream()
        for a in found:
            for n in a.error_symbols[:24]:
                wrong = int((rx[a.rx_pol, n] ^ tx[a.tx_pol, n - a.delay]) & 0xF)
                line = (f"  output {'XY'[a.rx_pol]} (tx {'XY'[a.tx_pol]}, delay {a.delay}) symbol {n}: "
                        f"bits {int(rx[a.rx_pol, n]):04b} sent {int(tx[a.tx_pol, n - a.delay]):04b} "
                        f"wrong {wrong:04b}, soft {soft[a.rx_pol, n]}")
                if detail:
                    line += "\n    " + stages(model, capture, P, B, a.rx_pol, int(n))
                print(line, flush=True)
    print(f"seed {seed}: {total} bit errors in all", flush=True)
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, nargs="+", default=[1])
    parser.add_argument("--P", type=int, default=48)
    parser.add_argument("--detail", action="store_true", help="list the carrier stages at each error")
    args = parser.parse_args()
    G = B = min(8, args.P)
    for seed in args.seed:
        run(seed, args.P, G, B, args.detail)


if __name__ == "__main__":
    main()
