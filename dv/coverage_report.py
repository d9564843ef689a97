#!/usr/bin/env python3

import argparse
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from check_results import is_known, read_known  # noqa: E402


def check_run(run, known, errors):
    """Judge one coverage run; return its coverage data file when it ran."""
    data = run / "coverage.dat"
    try:
        cases = list(ElementTree.parse(run / "results.xml").getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError) as error:
        errors.append(f"{run}: did not run ({error}); see {run / 'sim.log'}")
        return None
    if not cases:
        errors.append(f"{run}: no test case ran; see {run / 'sim.log'}")
    for case in cases:
        module, name = case.get("classname", ""), case.get("name", "")
        if case.find("failure") is not None or case.find("error") is not None:
            if is_known(known, module, name):
                print(f"known failure {module}.{name}")
            else:
                errors.append(f"{module}.{name} failed under coverage; see {run / 'sim.log'}")
    if not data.exists():
        errors.append(f"{run}: wrote no coverage data")
        return None
    return data


def read_info(path):
    """Lines and branches per source file of an lcov file, as [hit, total] pairs."""
    figures = {}
    source = None
    for line in path.read_text().splitlines():
        key, _, value = line.partition(":")
        if key == "SF":
            source = value
            figures[source] = {"lines": {}, "branches": [0, 0]}
        elif key == "DA":
            number, count = value.split(",")[:2]
            lines = figures[source]["lines"]
            lines[number] = lines.get(number, 0) + int(count)
        elif key == "BRDA":
            count = value.split(",")[3]
            branches = figures[source]["branches"]
            branches[0] += count not in ("-", "0")
            branches[1] += 1
    result = {}
    for source, figure in figures.items():
        lines = figure["lines"]
        result[source] = {"lines": [sum(1 for count in lines.values() if count), len(lines)],
                          "branches": figure["branches"],
                          "missed": sorted((int(number) for number, count in lines.items()
                                            if not count))}
    return result


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--known", type=Path)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("runs", nargs="*", type=Path)
    args = parser.parse_args()
    known = read_known(args.known)

    errors = []
    if not args.runs:
        errors.append("no test module was run")
    data = [path for path in (check_run(run, known, errors) for run in args.runs) if path]
    if not data:
        errors.append("no coverage data to merge")
        for message in errors:
            print(f"FAIL {message}")
        return 1

    merged = args.out / "coverage.dat"
    info = args.out / "coverage.info"
    annotated = args.out / "annotated"
    for command in (["verilator_coverage", "--write", str(merged)] + [str(path) for path in data],
                    ["verilator_coverage", "--write-info", str(info), str(merged)],
                    ["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                     str(merged)]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            print(f"FAIL {' '.join(command[:2])} exited with {result.returncode}")
            return 1

    figures = {source: figure for source, figure in read_info(info).items()
               if source.startswith("rtl/")}
    if not figures:
        errors.append(f"{info} holds no file under rtl/")
    total_lines, total_branches = [0, 0], [0, 0]
    missed_lines = []
    print(f"{'file':<28} {'lines':>15} {'branches':>15}")
    for source, figure in sorted(figures.items()):
        lines, branches = figure["lines"], figure["branches"]
        for total, pair in ((total_lines, lines), (total_branches, branches)):
            total[0] += pair[0]
            total[1] += pair[1]
        print(f"{Path(source).name:<28} {lines[0]:>5}/{lines[1]:<5} {percent(lines):5.1f}% "
              f"{branches[0]:>5}/{branches[1]:<5} {percent(branches):5.1f}%")
        for kind, pair in (("lines", lines), ("branches", branches)):
            if percent(pair) < args.min:
                errors.append(f"{source}: {percent(pair):.1f}% of {kind}, below {args.min:g}%")
        if figure["missed"]:
            missed_lines.append(f"{source}: {' '.join(map(str, figure['missed']))}")
    print(f"{'total':<28} {total_lines[0]:>5}/{total_lines[1]:<5} {percent(total_lines):5.1f}% "
          f"{total_branches[0]:>5}/{total_branches[1]:<5} {percent(total_branches):5.1f}%")
    for kind, pair in (("lines", total_lines), ("branches", total_branches)):
        if percent(pair) < args.min:
            errors.append(f"total: {percent(pair):.1f}% of {kind}, below {args.min:g}%")
    (args.out / "missed_lines.txt").write_text("\n".join(missed_lines) + "\n")
    print(f"lines never reached: {args.out / 'missed_lines.txt'}; annotated sources: {annotated}")

    for message in errors:
        print(f"FAIL {message}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
