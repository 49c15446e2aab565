#!/usr/bin/env python3
# ============================================================================
# gate_box.py : clock gate cell as a Liberty black box
# ============================================================================
"""Words: cell, output folder, then the Liberty files. Copies the library
that holds the cell into the folder, with the cell reduced to its pins and
their directions, and prints the gated clock pin, the library and its copy."""

import gzip
import re
import sys
from pathlib import Path

CELL = re.compile(r'\bcell\s*\(\s*"?([^")\s]+)"?\s*\)\s*\{')
PIN = re.compile(r'\bpin\s*\(\s*"?([^")\s]+)"?\s*\)\s*\{')
DIRECTION = re.compile(r'\bdirection\s*:\s*"?(\w+)"?\s*;')
GATED_OUTPUT = re.compile(r'\bclock_gate_out_pin\s*:\s*true\s*;')


def read(path: str) -> str:
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def group_end(text: str, start: int) -> int:
    """Index of the brace that closes the group opened just before start."""
    depth = 1
    for index in range(start, len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return index
    raise ValueError("unclosed group")


def box_view(name: str, body: str):
    """The cell as pins alone, and its gated clock output."""
    pins = []
    gated = []
    for pin in PIN.finditer(body):
        pin_body = body[pin.end():group_end(body, pin.end())]
        direction = DIRECTION.search(pin_body)
        if direction is None:
            raise ValueError(f"pin {pin.group(1)} of {name} has no direction")
        # The internal latch node is no pin of the box
        if direction.group(1) == "internal":
            continue
        pins.append(f"    pin ({pin.group(1)}) {{ direction : {direction.group(1)}; }}")
        if direction.group(1) == "output" and GATED_OUTPUT.search(pin_body):
            gated.append(pin.group(1))
    if len(gated) != 1:
        raise ValueError(f"{name} has {len(gated)} gated clock outputs")
    return "\n".join([f"cell ({name}) {{"] + pins + ["  }"]), gated[0]


def main() -> int:
    if len(sys.argv) < 4:
        print("usage: gate_box.py CELL FOLDER LIBERTY..", file=sys.stderr)
        return 1
    cell, folder = sys.argv[1:3]
    for library in sys.argv[3:]:
        text = read(library)
        found = [match for match in CELL.finditer(text) if match.group(1) == cell]
        if found:
            break
    else:
        print(f"gate_box.py: no cell {cell} in the libraries", file=sys.stderr)
        return 1

    start = found[0].start()
    end = group_end(text, found[0].end())
    try:
        view, gated = box_view(cell, text[found[0].end():end])
    except ValueError as error:
        print(f"gate_box.py: {error}", file=sys.stderr)
        return 1

    copy = Path(folder) / Path(library).name.removesuffix(".gz")
    copy.write_text(text[:start] + view + text[end + 1:])
    print(gated, library, copy)
    return 0


if __name__ == "__main__":
    sys.exit(main())
