#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : table of layout and equivalence results
# =============================================================================
"""Reads the sign-off figures and the equivalence report of each laid-out
unit and prints the README's results table. A missing report or figure
fails the run, and so does any figure that misses its limit."""

import argparse
import json
import math
import os
import re
import sys
import xml.etree.ElementTree as ET

CORNERS = ("WC", "BC")
SLACKS = tuple(f"{kind}_slack_{corner}" for corner in CORNERS for kind in ("setup", "hold"))
FIGURES = ("design", "cells", "unrouted_nets", "drc_violations", "port_delay_warnings") + SLACKS
CELL_LIMIT = 40000
PERIOD_PS = 1875.0

# Job keys that would let a proof claim less than the others
EASED_KEYS = ("control_rule", "reset", "reset_cycles", "constants", "settle_ticks")


def read_signoff(path):
    figures = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                figures[words[0]] = words[1]
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return figures


def read_period(path):
    """Clock period of the constraints that the sign-off ran under"""
    with open(path) as handle:
        periods = re.findall(r"^create_clock\s.*-period\s+(\S+)", handle.read(), re.M)
    if len(periods) != 1:
        raise ValueError(f"{path}: {len(periods)} clocks")
    return float(periods[0])


def read_equivalence(path):
    """Report of a proof, and the cells of its glue (None for a whole unit)"""
    with open(path) as handle:
        report = json.load(handle)
    for key in ("verdict", "exit_code"):
        if key not in report:
            raise ValueError(f"{path}: no {key}")

    # Every proof runs the same job, with nothing let off
    job_path = os.path.join(os.path.dirname(path), "job.yaml")
    with open(job_path) as handle:
        keys = [line.split(":", 1)[0].strip() for line in handle]
    eased = [key for key in keys if key in EASED_KEYS]
    if eased:
        raise ValueError(f"{job_path}: eased by {', '.join(eased)}")

    # A glue layout is proved inside the wrapper of its map, and the proof
    # must have compared every box of the map at its pins. Modules kept in
    # the wrapper as synthesized are proved with the glue, and the boxes
    # inside them count.
    map_path = os.path.join(os.path.dirname(path), "map.json")
    cells = None
    if os.path.exists(map_path):
        with open(map_path) as handle:
            mapping = json.load(handle)
        cells = mapping.get("cells")
        boxes = sum(1 for box in mapping["boxes"] if not box.get("kept")) + mapping.get("kept_boxes", 0)
        compared = [text for text in report.get("assumes", []) if text.startswith("boxes, compared")]
        if not compared:
            raise ValueError(f"{path}: no count of boxes for the {boxes} of the map")
        count = int(compared[0].rsplit(":", 1)[1])
        if count != boxes:
            raise ValueError(f"{path}: {count} boxes compared, {boxes} in the map")
    return report, cells


def read_results(path):
    """Passed and failed cases of a cocotb results file."""
    root = ET.parse(path).getroot()
    passed = failed = 0
    for case in root.iter("testcase"):
        if any(case.find(kind) is not None for kind in ("failure", "error", "skipped")):
            failed += 1
        else:
            passed += 1
    if passed + failed == 0:
        raise ValueError(f"{path}: no test case")
    return passed, failed


def check_proof(unit, report):
    if report["exit_code"] != 0 or report["verdict"] != "EQUIVALENT":
        return [f"{unit}: equivalence {report['verdict']}"]
    return []


def check(unit, figures, report, period):
    faults = []
    if period != PERIOD_PS:
        faults.append(f"clock of {period} ps")
    if int(figures["cells"]) >= CELL_LIMIT:
        faults.append(f"{figures['cells']} cells")
    for name in ("unrouted_nets", "drc_violations", "port_delay_warnings"):
        if int(figures[name]) != 0:
            faults.append(f"{name} {figures[name]}")
    # A slack rounded to -0.0 is negative, and one that is not finite or
    # exceeds the period comes from a register without a clock
    for name in SLACKS:
        slack = float(figures[name])
        if figures[name].startswith("-") or not math.isfinite(slack) or slack > period:
            faults.append(f"{name} {figures[name]} ps")
    return [f"{unit}: {fault}" for fault in faults] + check_proof(unit, report)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="layout folder, one subfolder per unit")
    parser.add_argument("--out", help="also write the table to this file")
    parser.add_argument("--gate", help="folder of the netlist tests, one subfolder per test")
    parser.add_argument("--gate-tests", default="gate_reset_x,gate_model_p4")
    parser.add_argument("units", nargs="+")
    options = parser.parse_args()

    rows = ["| Unit or slice | Cells | Setup WC (ps) | Hold BC (ps) | Setup BC (ps) | Hold WC (ps) "
            "| Unrouted nets | Router DRC | Equivalence |",
            "|---|---|---|---|---|---|---|---|---|"]
    faults = []
    for unit in options.units:
        top = unit if unit.startswith("nnq_") else f"nnq_{unit}"
        work = os.path.join(options.dir, top)
        signoff = os.path.join(work, "reports", "asap7", top, "base", "6_signoff.rpt")
        equivalence = os.path.join(work, "eq", "report.json")
        try:
            report, glue_cells = read_equivalence(equivalence)
            if glue_cells == 0:
                faults += check_proof(unit, report)
                rows.append(f"| {top} | no cells, not laid out | | | | | | | {report['verdict'].lower()} |")
                continue
            figures = read_signoff(signoff)
            period = read_period(os.path.join(os.path.dirname(signoff), "6_signoff.sdc"))
        except (OSError, ValueError) as error:
            faults.append(f"{unit}: {error}")
            rows.append(f"| {top} | missing | | | | | | | |")
            continue
        faults += check(unit, figures, report, period)
        rows.append(f"| {top} | {int(figures['cells']):,} | {figures['setup_slack_WC']} "
                    f"| {figures['hold_slack_BC']} | {figures['setup_slack_BC']} | {figures['hold_slack_WC']} "
                    f"| {figures['unrouted_nets']} | {figures['drc_violations']} | {report['verdict'].lower()} |")

    if options.gate:
        rows += ["", "| Netlist test | Result |", "|---|---|"]
        for test in options.gate_tests.split(","):
            path = os.path.join(options.gate, test, "results.xml")
            try:
                passed, failed = read_results(path)
            except (OSError, ET.ParseError, ValueError) as error:
                faults.append(f"{test}: {error}")
                rows.append(f"| {test} | missing |")
                continue
            if failed:
                faults.append(f"{test}: {failed} failed")
            rows.append(f"| {test} | {passed} passed, {failed} failed |")

    table = "\n".join(rows)
    print(table)
    if options.out:
        with open(options.out, "w") as handle:
            handle.write(table + "\n")
    for fault in faults:
        print(f"FAIL {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
