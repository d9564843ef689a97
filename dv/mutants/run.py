#!/usr/bin/env python3
"""Run rows of the mutant table, each on its own copy of rtl/.

A row is applied to build/mutants/ID/rtl, and its tests run there through the
make test rules. Every test also runs once on an unmutated copy, and a row is
killed only when a test case that passed on that copy fails. A wall-clock
time-out, a build error or a crash is never a kill.
"""
import argparse
import concurrent.futures
import csv
import pathlib
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = pathlib.Path(__file__).resolve().parents[2]
GOOD = {"killed", "waived"}


def read_table(path):
    with path.open() as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def make_copy(folder, row=None):
    """Copy rtl/ into folder, apply the row, point the file lists at the copy."""
    shutil.rmtree(folder, ignore_errors=True)
    copy = folder / "rtl"
    shutil.copytree(ROOT / "rtl", copy)
    if row is not None:
        target = copy / pathlib.Path(row["file"]).relative_to("rtl")
        lines = target.read_text().splitlines(keepends=True)
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            return [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        line = lines[number - 1]
        lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"] + "\n"
        target.write_text("".join(lines))
    for file_list in copy.glob("*.f"):
        text = file_list.read_text().splitlines(keepends=True)
        file_list.write_text("".join(f"{copy}/{line[4:]}" if line.startswith("rtl/") else line
                                     for line in text))
    return True


def run_test(folder, test, timeout):
    """Run one test on the copy in folder; return the cases and the outcome of the run."""
    build = folder / "build"
    log = folder / f"{test.replace('/', '_')}.make.log"
    command = ["make", "--no-print-directory", "test-run", f"TESTS={test}",
               f"RTL_DIR={folder / 'rtl'}", f"BUILD={build}", f"TEST_TIMEOUT={timeout}"]
    with log.open("w") as handle:
        subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                       timeout=timeout + 600)
    run = build / "test" / test
    if not run.is_dir():
        return {}, f"error: no run folder for {test}, see {log}"
    sim_log = run / "sim.log"
    rc = (run / "sim.rc").read_text().strip() if (run / "sim.rc").exists() else "missing"
    if rc == "124":
        return {}, f"timeout after {timeout} s, see {sim_log}"
    try:
        cases = {case.get("name"): case.find("failure") is None and case.find("error") is None
                 for case in ElementTree.parse(run / "results.xml").getroot().iter("testcase")}
    except (OSError, ElementTree.ParseError):
        started = sim_log.exists() and "Running on" in sim_log.read_text(errors="replace")
        return {}, f"{'error' if started else 'build-error'}: no results, see {sim_log}"
    if not cases:
        return {}, f"error: no test case ran, see {sim_log}"
    return cases, "ran"


def run_row(row, folder, timeout, baselines):
    start = time.time()
    for test in row["test"].split():
        cases, status = run_test(folder, test, timeout)
        base_cases, base_status = baselines[test].result()
        if base_status != "ran" or not any(base_cases.values()):
            return "no-baseline", f"{test} on the unmutated copy: {base_status}", start
        if status != "ran":
            return status.split(":")[0].split(" ")[0], f"{test}: {status}", start
        caught = sorted(name for name, passed in base_cases.items()
                        if passed and not cases.get(name, False))
        if caught:
            return "killed", f"{test}: {' '.join(caught)}", start
    return "survived", "every test case that passes unmutated passes", start


def report(results, row, outcome, detail, seconds):
    results.append({"id": row["id"], "unit": row["unit"], "kind": row["kind"], "test": row["test"],
                    "outcome": outcome, "seconds": seconds, "detail": detail})
    print(f"{row['id']:>3} {row['unit']:<12} {row['kind']:<8} {outcome:<12} {seconds:>5} s  {detail}",
          flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=pathlib.Path, default=ROOT / "dv/mutants/mutants.csv")
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build/mutants")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test")
    parser.add_argument("--tests", default="", help="run only rows judged by these tests")
    parser.add_argument("--ids", default="", help="run only these row ids")
    args = parser.parse_args()

    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    rows = read_table(args.table)
    if not rows:
        sys.exit(f"no row in {args.table}")
    tests, ids = set(args.tests.split()), set(args.ids.replace(",", " ").split())
    chosen = [row for row in rows if (not tests or set(row["test"].split()) <= tests)
              and (not ids or row["id"] in ids)]
    skipped = [row for row in rows if row not in chosen]
    if not chosen:
        sys.exit("no row selected")

    # Rows whose line is gone are judged before anything runs
    results = []
    live = []
    for row in chosen:
        moved = make_copy(out / row["id"], row)
        if moved is True:
            live.append(row)
            continue
        where = f", the old text is now on line {' '.join(map(str, moved))}" if moved else ""
        report(results, row, "line-gone",
               f"line {row['line']} of {row['file']} no longer holds the old text{where}", 0)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {}
        for test in sorted({test for row in live for test in row["test"].split()}):
            folder = out / f"base_{test.replace('/', '_')}"
            make_copy(folder)
            baselines[test] = pool.submit(run_test, folder, test, args.timeout)
        futures = {pool.submit(run_row, row, out / row["id"], args.timeout, baselines): row
                   for row in live}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, detail, start = future.result()
            if outcome == "survived" and row.get("waived", "").strip():
                outcome, detail = "waived", row["waived"].strip()
            report(results, row, outcome, detail, round(time.time() - start))

    for test, future in sorted(baselines.items()):
        cases, status = future.result()
        print(f"unmutated {test}: {sum(cases.values())} of {len(cases)} cases pass ({status})")
    results.sort(key=lambda result: int(result["id"]))
    with (out / "results.csv").open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=list(results[0]))
        writer.writeheader()
        writer.writerows(results)
    for row in skipped:
        print(f"{row['id']:>3} {row['unit']:<12} not run ({row['test']} not selected)")
    counts = {}
    for result in results:
        counts[result["outcome"]] = counts.get(result["outcome"], 0) + 1
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())),
          f"of {len(results)} rows run, {len(skipped)} not selected; results in {out / 'results.csv'}")
    bad = [result for result in results if result["outcome"] not in GOOD]
    for result in bad:
        print(f"FAIL row {result['id']}: {result['outcome']}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
