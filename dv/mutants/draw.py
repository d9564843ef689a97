#!/usr/bin/env python3
"""Draw mutant lines from the committed RTL and append rows to the mutant table.

Each unit gets a share of the draw in proportion to its lines of logic, and
the shares alternate between control and data lines so that half of the draw
is control. Lines are drawn with shuf from a fixed random source, and each
drawn line gets the first operator of OPERATORS that applies to it. Rows
already in the table are kept and their lines are never drawn again.
"""
import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import tempfile

# Unit, its file and the tests that judge its mutants (test modules under dv/)
UNITS = {
    "ctx_store": ("rtl/rcc_ctx_store.sv", "unit/ctx_store/test_ctx_store"),
    "fb_modify": ("rtl/rcc_fb_modify.sv", "unit/ctx_store/test_ctx_store"),
    "rate_unit": ("rtl/rcc_rate_unit.sv", "unit/rate_unit/test_rate_unit"),
    "tx_pacer": ("rtl/rcc_tx_pacer.sv", "unit/tx_pacer/test_tx_pacer"),
    "wheel_l0": ("rtl/rcc_wheel_l0.sv", "unit/tx_pacer/test_tx_pacer"),
    "ready_list": ("rtl/rcc_ready_list.sv", "unit/tx_pacer/test_tx_pacer"),
    "path_sel": ("rtl/rcc_path_sel.sv", "unit/path_sel/test_path_sel"),
    "grant_sched": ("rtl/rcc_grant_sched.sv", "unit/grant/test_grant_unit"),
    "grant_pacer": ("rtl/rcc_grant_pacer.sv", "unit/grant/test_grant_unit"),
    "ingress": ("rtl/rcc_ingress.sv", "tests/test_pull"),
    "csr": ("rtl/rcc_csr.sv", "tests/test_smoke tests/test_pull"),
    "tx_pipe": ("rtl/rcc_tx_pipe.sv", "tests/test_pull"),
    "timer": ("rtl/rcc_timer_bank.sv", "unit/timer/test_timer"),
    "ingress_window": ("rtl/rcc_ingress_window.sv", "unit/ingress/test_ingress"),
    "tx_elig": ("rtl/rcc_tx_elig.sv", "tests/test_pull"),
}

# Fixed operator list, tried in order on the expression part of a line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=", "<"),
    (r">=", ">"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" \+ 1\b(?!')", " + 2"),
    (r" - 1\b(?!')", " + 1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL_WORDS = {
    "valid", "ready", "state", "busy", "full", "empty", "hold", "block", "pop", "push",
    "wake", "done", "init", "en", "enable", "sel", "ok", "hit", "match", "stall", "fire",
    "drop", "error", "restart", "pend", "pending", "found", "idle", "listed", "woken", "req",
    "load", "write", "held", "rsp", "we", "waiting", "upd",
}
SKIP = re.compile(r"\s*(logic|wire|input|output|inout|localparam|parameter|typedef|module|"
                  r"import|function|endfunction|for|genvar|end|begin|always|assign\s+unused)\b"
                  r"|\s*if \(!rst_n\)")
ASSIGN = re.compile(r"\s*(assign\s+)?[\w.\[\]()\s,'+\-*:]*?(?<![<>!=])(<=|=)(?!=)")
KEYWORD = re.compile(r"\s*(end\s+)?(else|if|unique|priority|case|return)\b")
FIELDS = ["id", "unit", "file", "line", "old", "new", "test", "kind", "waived"]
HEADER = "# Deliberate test bugs, applied only to copies of rtl/ by dv/mutants/run.py\n"


def mutate(raw):
    """The line with the first operator that applies to its expression part."""
    code = raw.split("//")[0]
    assign = None if KEYWORD.match(code) else ASSIGN.match(code)
    start = assign.end() if assign else 0
    for pattern, new in OPERATORS:
        found = re.compile(pattern).search(code, start)
        if found:
            return raw[:found.start()] + new + raw[found.end():]
    return None


def is_control(code):
    """Conditions, selects, compares and the logic of control signals."""
    if re.match(r"\s*(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case)\b", code):
        return True
    assign = None if KEYWORD.match(code) else ASSIGN.match(code)
    target = assign.group(0) if assign else code
    expression = code[assign.end():] if assign else code
    words = {word.lower() for word in re.findall(r"[A-Z]?[a-z0-9]+|[A-Z]+(?![a-z])", target)}
    flag = re.match(r"\s*1'b[01]\s*;", expression)
    compare = re.search(r"\?|==|!=|&&|\|\||!|(?<![<>])[<>](?![<>])", expression)
    return bool(words & CONTROL_WORDS or flag or compare)


def candidates(text):
    """Logic lines above the assertions, as (number, text, kind, mutated)."""
    out = []
    for number, raw in enumerate(text.splitlines(), start=1):
        code = raw.split("//")[0]
        if "// ASSERTIONS" in raw or raw.startswith("`ifndef SYNTHESIS"):
            break
        if not code.strip() or code.lstrip().startswith("`") or SKIP.match(code):
            continue
        new = mutate(raw)
        if new is not None:
            out.append((number, raw, "control" if is_control(code) else "data", new))
    return out


def shuf(count, total, seed):
    """count distinct indices below total, drawn by shuf from a seeded byte stream."""
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        source.flush()
        listing = "".join(f"{index}\n" for index in range(total))
        result = subprocess.run(["shuf", "-n", str(count), "--random-source", source.name],
                                input=listing, capture_output=True, text=True, check=True)
    return [int(index) for index in result.stdout.split()]


def shares(sizes, count):
    """Largest-remainder split of count in proportion to sizes."""
    total = sum(sizes.values())
    exact = {unit: count * size / total for unit, size in sizes.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    left = count - sum(share.values())
    for unit in sorted(exact, key=lambda unit: share[unit] - exact[unit])[:left]:
        share[unit] += 1
    return share


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--rev", default="HEAD", help="commit the lines are drawn from")
    parser.add_argument("--seed", default="resia-cc mutants")
    parser.add_argument("units", nargs="*", help="units to draw from (default: units without rows)")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = []
    if table.exists():
        rows = list(csv.DictReader(line for line in table.open() if not line.startswith("#")))
    taken = {(row["file"], int(row["line"])) for row in rows}
    first_id = 1 + max((int(row["id"]) for row in rows), default=0)
    units = args.units or [unit for unit in UNITS if unit not in {row["unit"] for row in rows}]
    if not units:
        raise SystemExit("every unit has rows already: name the units to draw from")

    pools = {}
    sizes = {}
    for unit in units:
        file_name = UNITS[unit][0]
        text = subprocess.run(["git", "show", f"{args.rev}:{file_name}"], capture_output=True,
                              text=True, check=True).stdout
        pools[unit] = [item for item in candidates(text) if (file_name, item[0]) not in taken]
        sizes[unit] = sum(1 for line in text.split("// ASSERTIONS")[0].splitlines()
                          if line.split("//")[0].strip())

    # Kinds alternate over the whole draw, so each unit gets about half of each
    share = shares(sizes, args.count)
    kinds = {unit: [] for unit in units}
    turn = 0
    for unit in units:
        for _ in range(share[unit]):
            kinds[unit].append("control" if turn % 2 == 0 else "data")
            turn += 1

    next_id = first_id
    for unit in units:
        for kind in ("control", "data"):
            pool = [item for item in pools[unit] if item[2] == kind]
            wanted = kinds[unit].count(kind)
            if wanted > len(pool):
                raise SystemExit(f"{unit}: {wanted} {kind} lines wanted, {len(pool)} available")
            for index in sorted(shuf(wanted, len(pool), f"{args.seed}:{unit}:{kind}:{first_id}")):
                number, raw, _, new = pool[index]
                rows.append({"id": next_id, "unit": unit, "file": UNITS[unit][0], "line": number,
                             "old": raw.strip(), "new": new.strip(), "test": UNITS[unit][1],
                             "kind": kind, "waived": ""})
                next_id += 1

    with table.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
