#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run the cocotb test list, one process per test
# =============================================================================
"""Each line of the test list is

    name  tier  expect  toplevel  module  pythonpath  filelist  [simulator args...]

tier is ci or long, expect is pass or known (a known failure, listed in the
README, that is reported but does not fail the run). A simulator argument
of the form +env+NAME=VALUE is set in the environment of that test instead,
for example +env+COCOTB_TEST_FILTER=name to run one test of a module."""

import argparse
import concurrent.futures
import hashlib
import os
import subprocess
import sys
import time

TIERS = {"ci": ("ci",), "long": ("ci", "long")}
# Folders a test reads, as the mutant runner copies them
SOURCES = ("rtl", "dv", "scripts", "tools", "sw")
# What a run leaves in those folders, as .gitignore lists it
LEFT_BY_RUNS = ("__pycache__", "sim_build", "results.xml")
SUMMARY = "summary.tsv"


def parse(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 7 or words[1] not in ("ci", "long") or words[2] not in ("pass", "known"):
                sys.exit(f"{path}:{number}: cannot parse '{line}'")
            name, tier, expect, top, module, pypath, filelist = words[:7]
            tests.append(dict(name=name, tier=tier, expect=expect, top=top, module=module,
                              pypath=pypath, filelist=filelist, args=words[7:]))
    return tests


def source_digest(root="."):
    """Digest of every file the tests read, so a result is reused only on the
    same sources."""
    digest = hashlib.sha256()
    for folder in SOURCES:
        for path, folders, names in sorted(os.walk(os.path.join(root, folder))):
            folders[:] = sorted(f for f in folders if not left_by_run(f))
            for name in sorted(n for n in names if not left_by_run(n)):
                full = os.path.join(path, name)
                digest.update(os.path.relpath(full, root).encode() + b"\0")
                with open(full, "rb") as handle:
                    digest.update(hashlib.sha256(handle.read()).digest())
    return digest.hexdigest()[:16]


def left_by_run(name):
    return name.startswith(".") or name in LEFT_BY_RUNS or name.endswith(".pyc")


def test_key(test, sim, sources):
    """Simulator, sources and every word of the row but its tier and expect"""
    words = [os.path.basename(sim), sources, test["top"], test["module"], test["pypath"],
             test["filelist"], *test["args"]]
    return hashlib.sha256("\0".join(words).encode()).hexdigest()[:16]


def read_summary(build):
    """Status and key of each test of an earlier run, by name"""
    results = {}
    path = os.path.join(build, SUMMARY)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                name, status, key = line.split()[:3]
                results[name] = (status, key)
    return results


def run(test, sim, build, timeout):
    folder = os.path.join(build, test["name"])
    os.makedirs(folder, exist_ok=True)
    env = dict(os.environ)
    args = []
    for word in test["args"]:
        if word.startswith("+env+") and "=" in word:
            name, value = word[len("+env+"):].split("=", 1)
            env[name] = value
        else:
            args.append(word)
    command = [sim, folder, test["top"], test["module"], test["pypath"], test["filelist"], *args]
    start = time.time()
    try:
        with open(os.path.join(folder, "run.log"), "w") as log:
            rc = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout,
                                env=env).returncode
        status = "PASS" if rc == 0 else "FAIL"
    except subprocess.TimeoutExpired:
        status = "TIMEOUT"
    return test, status, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("testlist")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--tier", default="ci", choices=sorted(TIERS))
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--timeout", type=int, default=3600)
    options = parser.parse_args()

    tests = [t for t in parse(options.testlist) if t["tier"] in TIERS[options.tier]]
    if options.only:
        wanted = set(options.only.split(","))
        tests = [t for t in tests if t["name"] in wanted]
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    # Top-level tests of the full-size builds run longest, then those of the
    # small builds (the equalizer's layout build, the compensator's reduced
    # one), then unit tests, and they start in that order so that no long test
    # starts last. Within each group the list's order holds.
    def weight(test):
        if test["top"] not in ("nnq_top", "nnq_cdc_top"):
            return 2
        small = ("NNQ_CFG_LAYOUT", "NNQ_CDC_CFG_REDUCED")
        return 1 if any(build in " ".join(test["args"]) for build in small) else 0

    tests.sort(key=weight)

    passed = failed = known = 0
    os.makedirs(options.build, exist_ok=True)
    sources = source_digest()
    summary = open(os.path.join(options.build, SUMMARY), "w")
    with summary, concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run, t, options.sim, options.build, options.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, status, seconds = future.result()
            note = ""
            if status == "PASS":
                passed += 1
            elif test["expect"] == "known":
                known += 1
                note = " (known issue, see README)"
            else:
                failed += 1
            print(f"{status:8s} {test['name']:40s} {seconds:8.1f} s{note}", flush=True)
            summary.write(f"{test['name']}\t{status}\t{test_key(test, options.sim, sources)}\t{seconds:.1f}\n")
            summary.flush()
            if status != "PASS" and test["expect"] != "known":
                log = os.path.join(options.build, test["name"], "run.log")
                with open(log) as handle:
                    print("".join(handle.readlines()[-30:]))

    print(f"known issues failing: {known}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
