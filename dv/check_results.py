#!/usr/bin/env python3

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def read_known(path):
    known = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            name, _, reason = line.partition("#")
            if name.strip():
                known[name.strip()] = reason.strip()
    return known


def is_known(known, module, name):
    return name in known or f"{module}.{name}" in known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", type=Path)
    parser.add_argument("runs", nargs="*", type=Path)
    args = parser.parse_args()
    known = read_known(args.known)

    passed = failed = 0
    errors = []
    if not args.runs:
        errors.append("no test module was run")

    for run in args.runs:
        results = run / "results.xml"
        rc_file = run / "sim.rc"
        log = run / "sim.log"
        rc = rc_file.read_text().strip() if rc_file.exists() else "missing"
        try:
            cases = list(ElementTree.parse(results).getroot().iter("testcase"))
        except (OSError, ElementTree.ParseError) as error:
            errors.append(f"{run}: no readable results.xml ({error}); exit status {rc}, see {log}")
            continue
        if not cases:
            errors.append(f"{run}: no test case ran; see {log}")
        run_failed = 0
        for case in cases:
            module = case.get("classname", "")
            name = case.get("name", "")
            if case.find("skipped") is not None:
                print(f"skipped {module}.{name}")
                continue
            if case.find("failure") is None and case.find("error") is None:
                passed += 1
                if is_known(known, module, name):
                    print(f"known issue now passes {module}.{name}")
                continue
            failed += 1
            run_failed += 1
            if is_known(known, module, name):
                print(f"known failure {module}.{name}")
            else:
                errors.append(f"{module}.{name} failed; see {log}")
        # An assertion stops the simulation with a non-zero status, and cocotb
        # fails the test case that was running, so only an exit that no failed
        # case explains is reported on its own.
        if rc != "0" and run_failed == 0:
            errors.append(f"{run}: simulator exit status {rc} with no failed test case; see {log}")

    for message in errors:
        print(f"FAIL {message}")
    print(f"{passed} passed, {failed} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
