#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Deliberate test bugs. Each row of dv/mutants/table.tsv is one planted fault,
applied to a copy of the repository and run against the test named in the row.
The run on a faulty copy stops at its first failed test case.

    mutants.py draw --unit UNIT --control N --data N --seed S --test TEST [--files F,F]
    mutants.py run --sim SIM [--only ID,ID] [--units U,U | --skip-units U,U] [--testlist F]
                   [--jobs N] [--proof-jobs N] [--baseline BUILD]

draw appends rows and never rewrites existing ones. Lines are drawn with shuf
from the unit's RTL files. The fault on a drawn line is the first operator of
OPERATORS that applies to it.

Every test named by the selected rows also runs once on a copy without a
fault. A row counts as caught only when its test passes there, and a test
that fails without the fault fails the run. With --baseline, that run is
taken from the summary of make test in BUILD instead, and counts only when
the same row of the test list ran there on the same sources and simulator.
A test that failed there, or did not run, fails as it would here.

A survivor listed in dv/mutants/equivalent.tsv is proved against the original
RTL with eqy, on the module that now holds its line, and counts as equivalent
only when the proof passes. A claimed row that its test catches although the
proof passes fails the run. A row whose line is gone or no longer builds
leaves the table. It is listed in the summary and is not a failure."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
import xml.etree.ElementTree as ElementTree

import run_tests

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
MAX_WAIVERS = 2
# A row whose line no longer builds or no longer exists leaves the table
LEAVING = ("LINE-GONE", "NO-BUILD")
COPIED = ("rtl", "dv", "scripts", "tools", "sw")
# A wall-clock time-out is never a kill: the row then counts as a survivor
TEST_TIMEOUT = 1800
PROOF_TIMEOUT = 1800
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne",        r"==",             "!="),
    ("ne-to-eq",        r"!=",             "=="),
    ("and-to-or",       r"&&",             "||"),
    ("or-to-and",       r"\|\|",           "&&"),
    ("lt-to-le",        r"(?<=[\w\)\]]) < (?=[\w\(])", " <= "),
    ("gt-to-ge",        r"(?<=[\w\)\]]) > (?=[\w\(])", " >= "),
    ("ashr-to-lshr",    r">>>",            ">>"),
    ("plus-to-minus",   r" \+ ",           " - "),
    ("minus-to-plus",   r" - ",            " + "),
    ("one-to-zero",     r"1'b1",           "1'b0"),
    ("zero-to-one",     r"1'b0",           "1'b1"),
    ("fill-zero-one",   r"'0\b",           "'1"),
    ("not-dropped",     r"!(?!=)",         ""),
    ("invert-dropped",  r"~",              ""),
    ("bitand-to-bitor", r"(?<![&]) & (?![&])", " | "),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|state|valid|pending|enable|_en\b|count|busy|first|req|start|done|sel|"
    r"freeze|load|discard|activ|commit|swap|phase|pready|pslverr|irq)", re.IGNORECASE)
# Reset branches, loop headers and declarations carry no behaviour worth a fault
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"logic|genvar|assert|assume|cover|a_\w+|\$|end\b|begin\b|\)|\(|else\s*begin\s*$|"
                  r"if \(!rst_n\)|for \(|always_ff)")


def unit_files(unit, root=ROOT):
    listing = os.path.join(root, "rtl", unit, f"{unit}.f")
    with open(listing) as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


def candidates(files):
    lines = []
    for path in files:
        in_assertions = False
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if "ifndef SYNTHESIS" in text:
                    in_assertions = True
                if in_assertions and "endif" in text:
                    in_assertions = False
                    continue
                if in_assertions or not text.strip() or SKIP.match(text):
                    continue
                if operator_for(text) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                lines.append((path, number, kind, text.rstrip("\n")))
    return lines


def operator_for(text):
    code = text.split("//", 1)[0]
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return name, new.rstrip() + (("  //" + text.split("//", 1)[1].rstrip("\n")) if "//" in text else "")
    return None


def shuf(items, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source)
        random_source.flush()
        text = "\n".join(str(index) for index in range(len(items)))
        order = subprocess.run(["shuf", f"--random-source={random_source.name}"], input=text.encode(),
                               capture_output=True, check=True).stdout.decode().split()
    return [items[int(index)] for index in order]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle][1:]
    return [dict(zip(HEADER.strip().split("\t"), row)) for row in rows if row and row[0]]


def draw(options):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    # Text is compared across files, since a split can move a drawn line
    taken_text = {row["old"] for row in rows}
    files = unit_files(options.unit)
    if options.files:
        files = [f for f in files if os.path.basename(f) in options.files.split(",")]
        if not files:
            sys.exit(f"none of {options.files} is in the file list of {options.unit}")
    pool = [c for c in candidates(files)
            if (c[0], str(c[1])) not in taken and c[3].strip() not in taken_text]
    chosen = []
    for kind, wanted in (("control", options.control), ("data", options.data)):
        picked = [c for c in shuf([c for c in pool if c[2] == kind], options.seed)][:wanted]
        if len(picked) < wanted:
            sys.exit(f"only {len(picked)} {kind} lines available in {options.unit}")
        chosen += picked
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write(HEADER)
        for path, number, kind, text in chosen:
            name, new = operator_for(text)
            handle.write(f"M{next_id:02d}\t{options.unit}\t{path}\t{number}\t{kind}\t"
                         f"{text.strip()}\t{new.strip()}\t{options.test}\n")
            next_id += 1


# -----------------------------------------------------------------------------
# Equivalence proofs
# -----------------------------------------------------------------------------

# The proof elaborates the module that holds the line, at the layout build
# (P = 4), the smallest configuration. That covers every build, because a
# mutated line is one statement whose logic is the same in every build, and
# only the number of its copies changes with P. A module proved equal on its
# own is equal wherever it is instanced.
#
# Registers and ports of the two copies are matched by name, so eqy cuts the
# module at every register and each partition is the combinational cone
# between them. Internal nets are left unmatched on purpose: matching every
# net of a wide adder tree splits it into thousands of one-bit partitions.
# For the same reason every bit of a register joins one partition.
#
# Arrays are mapped to registers, since eqy proves no partition that holds a
# memory. The read is prep without its checks, which took more than ten
# minutes on the phase search before its arrays were mapped.
READ_MODULE = """read_slang -DSYNTHESIS {files} --top {top} -G CFG={config} {parameters} --unroll-limit=1000000
hierarchy -check -top {top}
proc
flatten
opt_expr -keepdc
opt_clean
memory -nomap
memory_map
opt -noff -keepdc
wreduce -keepdc
opt_clean
"""

NAMES_SCRIPT = READ_MODULE + """tee -q -o {registers} select -list t:$*dff* %x:+[Q] t:$*dff* %d
tee -q -o {ports} select -list x:*
"""

EQY_SCRIPT = """[gold]
{gold}
[gate]
{gate}
[match *]
nodefault
{match}

[collect *]
join *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""

EQY_ENDS = ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")

# Configuration of a proof and the packages that the unit's file list leaves
# out, by unit. The compensator is proved at its reduced build (N = 32), and
# its one file list names its packages.
PROOF_CONFIG = {"cdc": ("nnq_cdc_pkg::NNQ_CDC_CFG_REDUCED", [])}
EQUALIZER_PROOF = ("nnq_pkg::NNQ_CFG_LAYOUT", ["rtl/nnq_pkg.sv"])


def read_equivalent():
    """Rows of equivalent.tsv: id, module, parameters and reason. The
    parameters are NAME=VALUE words, with sets separated by ';' when the
    module is instanced with more than one, and '-' for its defaults."""
    claims = {}
    if os.path.exists(EQUIVALENT):
        with open(EQUIVALENT) as handle:
            for line in handle:
                if line.strip() and not line.startswith("id\t"):
                    ident, top, parameters, reason = line.rstrip("\n").split("\t", 3)
                    sets = [words.split() for words in parameters.split(";")] if parameters != "-" else [[]]
                    claims[ident] = (top, sets, reason)
    return claims


def module_of(path):
    with open(path) as handle:
        for text in handle:
            found = re.match(r"\s*module\s+(\w+)", text)
            if found:
                return found.group(1)
    return None


def eqy_name(name):
    """eqy reads match names as shell patterns, so every character other
    than a letter, digit or underscore is escaped."""
    return re.sub(r"([^A-Za-z0-9_])", r"\\\1", name)


def matched_names(read, folder):
    script = os.path.join(folder, "names.ys")
    registers = os.path.join(folder, "registers.txt")
    ports = os.path.join(folder, "ports.txt")
    with open(script, "w") as handle:
        handle.write(NAMES_SCRIPT.format(registers=registers, ports=ports, **read))
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(folder, "names.log"), "-s", script],
                            cwd=folder, capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    if result.returncode != 0 or not os.path.exists(registers) or not os.path.exists(ports):
        return None
    names = []
    for listing in (ports, registers):
        with open(listing) as handle:
            for line in handle:
                if "/" in line and line.split("/", 1)[1].strip() not in names:
                    names.append(line.split("/", 1)[1].strip())
    return names


def prove_once(files, work, top, build_config, parameters, folder, jobs):
    gold_files = " ".join(os.path.join(ROOT, path) for path in files)
    gate_files = " ".join(os.path.join(work, path) for path in files)
    words = " ".join(f"-G {word}" for word in parameters)
    gold = READ_MODULE.format(files=gold_files, top=top, config=build_config, parameters=words)
    gate = READ_MODULE.format(files=gate_files, top=top, config=build_config, parameters=words)
    names = matched_names(dict(files=gold_files, top=top, config=build_config, parameters=words),
                          folder)
    if not names:
        return "ERROR"
    config = os.path.join(folder, "proof.eqy")
    with open(config, "w") as handle:
        handle.write(EQY_SCRIPT.format(gold=gold, gate=gate,
                                       match="\n".join(f"gold-match {eqy_name(name)}" for name in names)))
    run_folder = os.path.join(folder, "run")
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", run_folder, config], cwd=folder,
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    # eqy leaves its verdict as an empty file named after it
    ends = [end for end in EQY_ENDS if os.path.exists(os.path.join(run_folder, end))]
    end = ends[0] if ends else "ERROR"
    if end == "PASS" and (result.returncode != 0 or "DONE (PASS, rc=0)" not in result.stdout):
        end = "ERROR"
    return end


def prove(row, claim, path, work, jobs):
    """Runs eqy on the original unit files against the mutated copy, once
    for every parameter set of the claim. Only a PASS of every set counts,
    so a failed, broken or timed-out proof leaves a survivor."""
    named, sets, _ = claim
    top = module_of(os.path.join(work, path))
    moved = f", the line is now in {top}" if top != named else ""
    build_config, packages = PROOF_CONFIG.get(row["unit"], EQUALIZER_PROOF)
    files = packages + unit_files(row["unit"], work)
    folder = tempfile.mkdtemp(prefix=f"eqy_{row['id']}_")
    start = time.time()
    ends = []
    for index, parameters in enumerate(sets):
        part = os.path.join(folder, f"set{index}")
        os.makedirs(part)
        ends.append(prove_once(files, work, top, build_config, parameters, part, jobs) if top else "ERROR")
        if ends[-1] != "PASS":
            break
    minutes = (time.time() - start) / 60
    end = ends[-1]
    label = top + "".join(f" ({' '.join(parameters)})" for parameters in sets if parameters)
    if end == "PASS":
        shutil.rmtree(folder, ignore_errors=True)
        return True, f"{label}, PASS, {minutes:.1f} min{moved}"
    return False, f"{label}, {end}, {minutes:.1f} min{moved}, see {folder}"


def find_line(lines, number, text):
    """Edits above a drawn line move it, so a line that is no longer at its
    number is looked up by its text. It is gone only if that text is missing
    or no longer unique."""
    if number <= len(lines) and lines[number - 1].strip() == text:
        return number
    found = [index + 1 for index, line in enumerate(lines) if line.strip() == text]
    return found[0] if len(found) == 1 else None


def locate(row, work):
    """The file of the row first, then the other files of its unit, since a
    module split can carry the line into a new file. The text must be unique
    across the unit when it has left its file."""
    path = os.path.join(work, row["file"])
    if os.path.exists(path):
        with open(path) as handle:
            lines = handle.readlines()
        number = find_line(lines, int(row["line"]), row["old"])
        if number is not None:
            return row["file"], lines, number
    try:
        files = unit_files(row["unit"], work)
    except OSError:
        return None
    hits = []
    for other in files:
        if other == row["file"] or not os.path.exists(os.path.join(work, other)):
            continue
        with open(os.path.join(work, other)) as handle:
            lines = handle.readlines()
        hits += [(other, lines, index + 1) for index, line in enumerate(lines) if line.strip() == row["old"]]
    return hits[0] if len(hits) == 1 else None


def copy_repository(prefix):
    work = tempfile.mkdtemp(prefix=prefix)
    for folder in COPIED:
        if os.path.isdir(os.path.join(ROOT, folder)):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder),
                            ignore=shutil.ignore_patterns("__pycache__"))
    return work


# The line the test framework writes when one test case of a module fails
CASE_FAILED = re.compile(r"cocotb\.regression\s+(\S+) failed")
ANSI = re.compile(r"\x1b\[[0-9;]*m")


def first_failed_case(log):
    try:
        with open(log, errors="replace") as handle:
            for line in handle:
                found = CASE_FAILED.search(ANSI.sub("", line))
                if found:
                    return found.group(1)
    except OSError:
        pass
    return None


def run_test(row, options, work, folder, stop_at_failure=False):
    """Runs the row's test on the copy in work. With stop_at_failure the run
    ends at its first failed test case, which is then returned, because one
    failed case already catches the fault."""
    build = os.path.join(work, folder)
    command = [sys.executable, os.path.join(work, "scripts", "run_tests.py"),
               "--sim", os.path.join(work, os.path.relpath(options.sim, ROOT)),
               "--build", build, "--jobs", "1", "--tier", "long",
               "--timeout", str(options.test_timeout),
               "--only", row["test"], os.path.join(work, options.testlist)]
    results = os.path.join(build, row["test"], "results.xml")
    if not stop_at_failure:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True)
        return result, results, None
    log = os.path.join(build, row["test"], "sim.log")
    output = os.path.join(work, f"{folder}.out")
    stopped = None
    with open(output, "w") as handle:
        process = subprocess.Popen(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                   text=True, start_new_session=True)
        while process.poll() is None:
            time.sleep(1)
            stopped = first_failed_case(log)
            if stopped:
                os.killpg(process.pid, 9)
                process.wait()
                break
    with open(output) as handle:
        text = handle.read()
    result = subprocess.CompletedProcess(command, 1 if stopped else process.returncode, text, "")
    return result, results, stopped


def failed_cases(results):
    """Names of the failed test cases, or None when the file cannot be read."""
    try:
        root = ElementTree.parse(results).getroot()
    except (OSError, ElementTree.ParseError):
        return None
    return [case.get("name") for case in root.iter("testcase")
            if case.find("failure") is not None or case.find("error") is not None]


def failure_note(result, results):
    cases = failed_cases(results)
    if cases:
        more = f" and {len(cases) - 3} more" if len(cases) > 3 else ""
        return ", ".join(cases[:3]) + more
    return f"exit status {result.returncode} with no failed case"


def run_baseline(test, options):
    """The test on a copy without a fault. A test that already fails there
    would count every row of it as caught, so its rows cannot be judged."""
    work = copy_repository(f"baseline_{test}_")
    try:
        result, results, _ = run_test({"test": test}, options, work, "build")
        if "TIMEOUT" in result.stdout:
            return False, "timed out"
        if not os.path.exists(results):
            return False, "did not run"
        if result.returncode != 0:
            return False, f"failed ({failure_note(result, results)})"
        return True, "passed"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def earlier_baseline(test, options, summary, sources):
    """The result of the same test in make test, which ran the same row of
    the same list on the same sources and simulator."""
    rows = [t for t in run_tests.parse(os.path.join(ROOT, options.testlist)) if t["name"] == test]
    if len(rows) != 1:
        return False, f"not in {options.testlist} exactly once"
    if test not in summary:
        return False, f"did not run in {options.baseline}"
    status, key = summary[test]
    if key != run_tests.test_key(rows[0], options.sim, sources):
        return False, f"ran in {options.baseline} on other sources, arguments or simulator"
    if status != "PASS":
        return False, f"{status.lower()} in {options.baseline}"
    return True, f"passed in {options.baseline}"


def run_one(row, options, claims):
    work = copy_repository(f"mutant_{row['id']}_")
    try:
        found = locate(row, work)
        if found is None:
            return row, "LINE-GONE", ""
        relative, lines, number = found
        row["found"] = f"{relative}:{number}"
        path = os.path.join(work, relative)
        original = list(lines)
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)
        # A claimed row is expected to survive, so its proof starts beside the test
        proof = None
        if row["id"] in claims:
            proof = concurrent.futures.ThreadPoolExecutor(max_workers=1).submit(
                prove, row, claims[row["id"]], relative, work, options.proof_jobs)
        result, results, stopped = run_test(row, options, work, "build", stop_at_failure=True)
        if proof is not None and (result.returncode != 0 or not os.path.exists(results)):
            proof.result()
        if "TIMEOUT" in result.stdout:
            status = "SURVIVED (time-out)"
        elif not stopped and not os.path.exists(results):
            # Only the fault may stop the build, so the clean copy must still run
            with open(path, "w") as handle:
                handle.writelines(original)
            _, clean_results, _ = run_test(row, options, work, "build_clean")
            if not os.path.exists(clean_results):
                return row, "ERROR", "the test does not run without the fault either"
            return row, "NO-BUILD", ""
        elif result.returncode != 0:
            if stopped:
                caught = f"caught by {stopped} (the run stops at its first failed case)"
            else:
                caught = f"caught by {failure_note(result, results)}"
            if proof is None:
                return row, "KILLED", caught
            # A fault proved harmless cannot fail a sound test, so one of the two is wrong
            passed, note = proof.result()
            if passed:
                return row, "CONFLICT", f"{caught}, yet proof: {note}"
            return row, "KILLED", f"{caught}, proof: {note}"
        else:
            status = "SURVIVED"
        if proof is None:
            return row, status, ""
        passed, note = proof.result()
        return row, "EQUIVALENT" if passed else status, f"proof: {note}"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def block_of(unit):
    return "compensator" if unit == "cdc" else "equalizer"


def read_waivers(rows):
    """Each block has its own rows, so each may waive at most MAX_WAIVERS."""
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("id\t"):
                    ident, reason = line.rstrip("\n").split("\t", 1)
                    waivers[ident] = reason
    units = {row["id"]: row["unit"] for row in rows}
    unknown = sorted(ident for ident in waivers if ident not in units)
    if unknown:
        sys.exit(f"waivers name rows that are not in the table: {', '.join(unknown)}")
    for block in sorted({block_of(units[ident]) for ident in waivers}):
        count = sum(1 for ident in waivers if block_of(units[ident]) == block)
        if count > MAX_WAIVERS:
            sys.exit(f"{count} waivers in the {block}, at most {MAX_WAIVERS} are allowed")
    return waivers


def run(options):
    # Digest of the sources, to compare with that of make test
    sources = run_tests.source_digest(ROOT) if options.baseline else None
    rows = read_table()
    waivers = read_waivers(rows)
    claims = read_equivalent()
    if options.only:
        rows = [row for row in rows if row["id"] in options.only.split(",")]
    # Each block runs its own rows against its own test list
    if options.units:
        rows = [row for row in rows if row["unit"] in options.units.split(",")]
    if options.skip_units:
        rows = [row for row in rows if row["unit"] not in options.skip_units.split(",")]
    if not rows:
        print("no mutants in the table")
        print("0 passed, 1 failed")
        return 1
    killed = survived = other = broken = 0
    leaving = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        # Rows with a proof take longest, so they start first, then the baselines.
        # They start in the order of equivalent.tsv, which lists the longest
        # proofs first, so that no long proof starts last.
        order = list(claims)
        rows.sort(key=lambda row: order.index(row["id"]) if row["id"] in claims else len(order))
        claimed = [row for row in rows if row["id"] in claims]
        futures = [pool.submit(run_one, row, options, claims) for row in claimed]
        tests = sorted({row["test"] for row in rows})
        if options.baseline:
            summary = run_tests.read_summary(options.baseline)
            baselines = {test: concurrent.futures.Future() for test in tests}
            for test in tests:
                baselines[test].set_result(earlier_baseline(test, options, summary, sources))
        else:
            baselines = {test: pool.submit(run_baseline, test, options) for test in tests}
        futures += [pool.submit(run_one, row, options, claims) for row in rows if row["id"] not in claims]

        for test, baseline in sorted(baselines.items()):
            passed, note = baseline.result()
            print(f"baseline  {'PASS' if passed else 'FAIL':20s} {test}  {note}", flush=True)
            if not passed:
                broken += 1

        for future in concurrent.futures.as_completed(futures):
            row, status, note = future.result()
            passed, _ = baselines[row["test"]].result()
            if status.startswith("SURVIVED") and row["id"] in waivers:
                status = "WAIVED"
            if not passed and status not in LEAVING and status != "EQUIVALENT":
                status, note = "NO-BASELINE", f"{row['test']} fails without the fault"
            note = f"  {note}" if note else ""
            if status in LEAVING:
                note += "  leaves the table"
            place = row.get("found", f"{row['file']}:{row['line']}")
            print(f"{row['id']}  {status:20s} {place}  {row['test']}{note}", flush=True)
            if status in ("KILLED", "WAIVED", "EQUIVALENT"):
                killed += 1
            elif status.startswith("SURVIVED"):
                survived += 1
            elif status in LEAVING:
                leaving.append(row["id"])
            else:
                other += 1
    leaving.sort()
    gone = f" ({', '.join(leaving)})" if leaving else ""
    print(f"mutants: {killed} killed, proved equivalent or waived, {survived} survived, "
          f"{other} could not run, {len(leaving)} left the table{gone}, "
          f"{broken} of {len(baselines)} tests failed without a fault")
    if killed + survived + other == 0:
        print("every selected mutant left the table, so nothing was checked")
        other = 1
    print(f"{killed} passed, {survived + other + broken} failed, {len(leaving)} left the table{gone}")
    return 0 if survived == 0 and other == 0 and broken == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--control", type=int, required=True)
    draw_parser.add_argument("--data", type=int, required=True)
    draw_parser.add_argument("--seed", default="nnq")
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--files", default="", help="comma-separated file names within the unit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--only", default="")
    run_parser.add_argument("--units", default="", help="comma-separated units whose rows run")
    run_parser.add_argument("--skip-units", default="", help="comma-separated units whose rows do not run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--sim", required=True)
    run_parser.add_argument("--testlist", default="dv/testlist")
    run_parser.add_argument("--test-timeout", type=int, default=TEST_TIMEOUT, help="seconds")
    run_parser.add_argument("--proof-jobs", type=int, default=2)
    run_parser.add_argument("--baseline", default="", help="build folder of make test to take baselines from")
    options = parser.parse_args()
    if options.command == "draw":
        draw(options)
        return 0
    return run(options)


if __name__ == "__main__":
    sys.exit(main())
