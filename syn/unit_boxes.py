#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\b.*?\b([A-Za-z_][A-Za-z0-9_]*)\s*,?\s*(//.*)?$")

# Every unit stands in as one box with its inputs and outputs in two buses.
# The box has plain width parameters, which a netlist can carry where the
# unit's type parameters cannot.
BOX = """module rcc_unit_box #(
    parameter int InW  = 1,
    parameter int OutW = 1
) (
    input  logic [ InW-1:0] in_bits,
    output logic [OutW-1:0] out_bits
);
endmodule
"""


def fail(text):
    sys.exit(f"unit_boxes: {text}")


def read_list(path):
    files = []
    words = re.sub(r"(//|#).*$", "", Path(path).read_text(), flags=re.M).split()
    index = 0
    while index < len(words):
        if words[index] == "-f":
            index += 1
            files += read_list(words[index])
        elif words[index][0] in "-+":
            fail(f"{path}: option {words[index]} is not handled")
        else:
            files.append(words[index])
        index += 1
    return files


def header(path, unit):
    text = Path(path).read_text().splitlines()
    start = next((i for i, line in enumerate(text) if re.match(rf"^module\s+{unit}\b", line)), None)
    if start is None:
        fail(f"no module {unit} in {path}")
    end = next((i for i in range(start, len(text)) if re.match(r"^\);", text[i])), None)
    if end is None:
        fail(f"no end of the ports of {unit} in {path}")
    return text[start:end + 1]


def stand_in(path, unit):
    lines = header(path, unit)
    ports = {"input": [], "output": []}
    for line in lines:
        match = PORT.match(line)
        if match:
            ports[match.group(1)].append(match.group(2))
        elif re.match(r"^\s*(input|output|inout|interface|ref)\b", line):
            fail(f"{unit}: port not handled: {line.strip()}")
    if not ports["input"] or not ports["output"]:
        fail(f"{unit}: no ports read")
    inputs = ports["input"]
    outputs = ports["output"]
    body = [
        "",
        "  localparam int InW = " + " + ".join(f"$bits({name})" for name in inputs) + ";",
        "  localparam int OutW = " + " + ".join(f"$bits({name})" for name in outputs) + ";",
        "",
        "  rcc_unit_box #(",
        "      .InW (InW),",
        "      .OutW(OutW)",
        "  ) u_box (",
        "      .in_bits ({" + ", ".join(inputs) + "}),",
        "      .out_bits({" + ", ".join(outputs) + "})",
        "  );",
        "",
        "endmodule",
    ]
    return "\n".join(lines + body) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Writes a file list in which each unit is a black box.")
    parser.add_argument("--files", required=True, help="file list of the build")
    parser.add_argument("--out", required=True, help="folder for the stand-ins and the new file list")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    files = read_list(args.files)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    boxes = out / "unit_boxes.sv"
    parts = [BOX]
    for unit in args.units:
        path = next((name for name in files if Path(name).stem == unit), None)
        if path is None:
            fail(f"no file {unit}.sv in {args.files}")
        parts.append(stand_in(path, unit))
        files.remove(path)
    boxes.write_text("\n".join(parts))

    # The stand-ins go after the packages, where the first unit stood.
    first = next(i for i, name in enumerate(files) if not Path(name).stem.endswith("_pkg"))
    files.insert(first, str(boxes))
    (out / "boxes.f").write_text("\n".join(files) + "\n")


if __name__ == "__main__":
    main()
