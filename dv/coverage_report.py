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


def read_lines(path):
    """Lines of each source file of an lcov file, reached or not."""
    lines = {}
    source = None
    for line in path.read_text().splitlines():
        key, _, value = line.partition(":")
        if key == "SF":
            source = value
            lines.setdefault(source, {})
        elif key == "DA":
            number, count = value.split(",")[:2]
            lines[source][int(number)] = lines[source].get(int(number), 0) + int(count)
    return lines


def read_branches(path):
    """Branch points of each source file of a coverage data file, as [hit, total].

    Every arm of an if, else if, case or conditional operator is a branch.
    A parameterized module and every instance in every build have points of
    their own, and the points of one source location are merged, so a branch
    counts as taken when any instance took it.
    """
    taken = {}
    for line in path.read_text(encoding="latin-1").splitlines():
        if not line.startswith("C '"):
            continue
        body, _, count = line[3:].rpartition("' ")
        point = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        if point.get("o") == "block":
            continue
        key = (point.get("l"), point.get("n"), point.get("t"), point.get("o"))
        arms = taken.setdefault(point.get("f"), {})
        arms[key] = arms.get(key, False) or int(count) > 0
    return {source: [sum(arms.values()), len(arms)] for source, arms in taken.items()}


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

    branches = read_branches(merged)
    figures = {}
    for source, lines in read_lines(info).items():
        if source.startswith("rtl/"):
            figures[source] = {"lines": [sum(1 for count in lines.values() if count), len(lines)],
                               "branches": branches.get(source, [0, 0]),
                               "missed": sorted(number for number, count in lines.items()
                                                if not count)}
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
