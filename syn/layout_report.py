#!/usr/bin/env python3
"""Table of the layout runs, one row per unit, and the verdict of make pnr."""

import argparse
import pathlib
import sys

SLACKS = ["setup_WC", "hold_WC", "recovery_WC", "removal_WC",
          "setup_BC", "hold_BC", "recovery_BC", "removal_BC"]
RESET = ["reset_pins", "reset_untimed", "reset_other", "reset_fanout", "reset_depth"]
FIGURES = ["cells", "macros", "area", *SLACKS, *RESET, "unrouted", "wiring_faults", "drc"]
# A slack this large means that no path was timed
UNTIMED = 1e6


def read_figures(path):
    figures = {}
    problems = []
    if not path.is_file():
        return figures, [f"no sign-off figures ({path.name} missing)"]
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2:
            problems.append(f"{path.name}:{number}: unparsed line '{line}'")
            continue
        try:
            figures[words[0]] = float(words[1])
        except ValueError:
            problems.append(f"{path.name}:{number}: unparsed value '{line}'")
    for name in FIGURES:
        if name not in figures:
            problems.append(f"{name} missing")
    return figures, problems


def read_seconds(folder, start, end):
    try:
        return int((folder / end).read_text()) - int((folder / start).read_text())
    except (OSError, ValueError):
        return None


def judge(out, unit):
    folder = out / unit
    figures, problems = read_figures(out / "reports" / "asap7" / unit / "base" / "signoff.txt")
    if figures.get("unrouted", 0) > 0:
        problems.append(f"{figures['unrouted']:.0f} nets unrouted")
    if figures.get("wiring_faults", 0) > 0:
        problems.append(f"{figures['wiring_faults']:.0f} wiring faults")
    if figures.get("drc", 0) > 0:
        problems.append(f"{figures['drc']:.0f} DRC violations")
    for name in SLACKS:
        if figures.get(name, 0) < 0:
            problems.append(f"{name} slack {figures[name]:.1f} ps")
        elif figures.get(name, 0) > UNTIMED:
            problems.append(f"{name} has no timed path")
    if figures.get("reset_pins", 1) < 1:
        problems.append("no reset pin reached from rst_n")
    if figures.get("reset_untimed", 0) > 0:
        problems.append(f"{figures['reset_untimed']:.0f} reset pins without recovery or removal check")
    if figures.get("reset_other", 0) > 0:
        problems.append(f"{figures['reset_other']:.0f} set or clear pins neither on rst_n nor tied")

    # The line is "UNIT PASS|FAIL exit=N seconds=S".
    result_file = folder / "equivalence" / "result.txt"
    words = result_file.read_text().split() if result_file.is_file() else []
    proof_seconds = None
    if len(words) >= 3 and words[0] == unit and words[1] in ("PASS", "FAIL"):
        equivalence = "proved" if words[1] == "PASS" else f"failed ({words[2]})"
        for word in words[2:]:
            if word.startswith("seconds="):
                proof_seconds = int(word.split("=")[1])
    else:
        equivalence = "not run"
    if equivalence != "proved":
        problems.append(f"equivalence {equivalence}")

    layout_seconds = read_seconds(folder, "start", "routed")
    return figures, equivalence, layout_seconds, proof_seconds, problems


def cell(value, form):
    return "-" if value is None else form.format(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path, help="layout build folder")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "cells", "macros", "area um2",
              "setup WC", "hold WC", "recovery WC", "removal WC",
              "setup BC", "hold BC", "recovery BC", "removal BC",
              "reset pins", "reset fanout", "reset depth",
              "unrouted", "wiring", "DRC", "equivalence", "synthesis and layout s", "proof s", "result"]
    rows = []
    failed = 0
    for unit in args.units:
        figures, equivalence, layout_seconds, proof_seconds, problems = judge(args.out, unit)
        failed += bool(problems)
        rows.append([unit,
                     cell(figures.get("cells"), "{:.0f}"),
                     cell(figures.get("macros"), "{:.0f}"),
                     cell(figures.get("area"), "{:.1f}"),
                     *[cell(figures.get(name), "{:.1f}") for name in SLACKS],
                     *[cell(figures.get(name), "{:.0f}") for name in ("reset_pins", "reset_fanout", "reset_depth")],
                     cell(figures.get("unrouted"), "{:.0f}"),
                     cell(figures.get("wiring_faults"), "{:.0f}"),
                     cell(figures.get("drc"), "{:.0f}"),
                     equivalence,
                     cell(layout_seconds, "{}"),
                     cell(proof_seconds, "{}"),
                     "pass" if not problems else "FAIL: " + "; ".join(problems)])

    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    lines = ["  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    summary = "\n".join(lines) + "\n"
    (args.out / "summary.txt").write_text(summary)
    print(summary, end="")
    if failed:
        print(f"pnr: {failed} of {len(args.units)} units fail", file=sys.stderr)
        return 1
    print(f"pnr: all {len(args.units)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
