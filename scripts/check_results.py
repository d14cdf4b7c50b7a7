#!/usr/bin/env python3
# =============================================================================
# check_results.py : fail unless a cocotb results file shows only passes
# =============================================================================
import sys
import xml.etree.ElementTree as ET

path = sys.argv[1]
try:
    root = ET.parse(path).getroot()
except (OSError, ET.ParseError) as err:
    print(f"results: cannot read {path}: {err}")
    sys.exit(1)

passed = failed = 0
for case in root.iter("testcase"):
    if case.find("failure") is not None or case.find("error") is not None:
        failed += 1
        print(f"FAILED {case.get('classname')}.{case.get('name')}")
    elif case.find("skipped") is not None:
        failed += 1
        print(f"SKIPPED {case.get('classname')}.{case.get('name')} (counted as a failure)")
    else:
        passed += 1

print(f"{passed} passed, {failed} failed")
sys.exit(0 if failed == 0 and passed > 0 else 1)
