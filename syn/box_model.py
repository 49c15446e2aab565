#!/usr/bin/env python3
# ============================================================================
# box_model.py : Liberty timing model of a black box
# ============================================================================
"""Usage: box_model.py SDC PORTS_JSON MODULE OUTPUT"""

import json
import re
import sys
from pathlib import Path

# ============================================================================
# Constraint file
# ============================================================================
PERIOD = re.compile(r"^\s*set\s+clock_period\s+([0-9.]+)\s*$", re.M)
CLOCK_PORT = re.compile(r"^\s*set\s+clock_port\s+\[get_ports\s+(\w+)\]\s*$", re.M)
BORDER = r"^\s*set\s+{}\s+\[expr\s*\{{\s*([0-9.]+)\s*\*\s*\$clock_period\s*\}}\]\s*$"
LATE_TABLE = re.compile(r"^\s*set\s+late_ports\s+\{", re.M)
WRAPPER = re.compile(r"^bxb_lay_")

# The pins of a box end in the buffers that the layout places at the ports of
# its own run, so an input loads the outer side like one small buffer and an
# output drives with the slew of one.
INPUT_CAPACITANCE = 0.5  # fF
OUTPUT_TRANSITION = 20  # ps


class ModelError(Exception):
    pass


def find_one(pattern, text, what):
    matches = pattern.findall(text)
    if len(matches) != 1:
        raise ModelError(f"expected one {what}, found {len(matches)}")
    return matches[0]


def braced_block(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return text[start + 1 : index]
    raise ModelError("the late_ports table has no closing brace")


def tcl_words(text):
    words = []
    index = 0
    while index < len(text):
        if text[index].isspace():
            index += 1
        elif text[index] == "{":
            body = braced_block(text, index)
            words.append(body)
            index += len(body) + 2
        elif text[index] in "}\"\\$;":
            raise ModelError(f"cannot read '{text[index]}' in the late_ports table")
        else:
            end = index
            while end < len(text) and not text[end].isspace() and text[end] not in "{}":
                end += 1
            words.append(text[index:end])
            index = end
    return words


def read_sdc(path):
    text = re.sub(r"^\s*#.*$", "", path.read_text(), flags=re.M)
    period = float(find_one(PERIOD, text, "clock_period"))
    clock = find_one(CLOCK_PORT, text, "clock_port")
    early = float(find_one(re.compile(BORDER.format("early_time"), re.M), text, "early_time"))
    late = float(find_one(re.compile(BORDER.format("late_time"), re.M), text, "late_time"))
    if not 0 < early < 1 or not 0 < late < 1:
        raise ModelError(f"border fractions {early} and {late} lie outside 0 to 1")

    tables = list(LATE_TABLE.finditer(text))
    if len(tables) != 1:
        raise ModelError(f"expected one late_ports table, found {len(tables)}")
    entries = tcl_words(braced_block(text, tables[0].end() - 1))
    if len(entries) % 2:
        raise ModelError("the late_ports table has a design without patterns")
    late_ports = {}
    for name, patterns in zip(entries[::2], entries[1::2]):
        if name in late_ports:
            raise ModelError(f"the late_ports table names {name} twice")
        late_ports[name] = tcl_words(patterns)

    return {
        "period": period,
        "clock": clock,
        "early": early * period,
        "late": late * period,
        "late_ports": late_ports,
    }


# ============================================================================
# Ports
# ============================================================================
def glob_regex(pattern):
    parts = [".*" if char == "*" else "." if char == "?" else re.escape(char) for char in pattern]
    return re.compile("".join(parts) + r"\Z")


def read_ports(path, module):
    modules = json.loads(path.read_text()).get("modules", {})
    if module not in modules:
        raise ModelError(f"{path} holds no module {module}")
    ports = []
    for name, port in modules[module]["ports"].items():
        width = len(port["bits"])
        offset = port.get("offset", 0)
        upto = bool(port.get("upto", 0))
        if port["direction"] not in ("input", "output") or width == 0:
            raise ModelError(f"port {name} of {module} is {port['direction']}, {width} bits")
        if width == 1:
            bits = [name]
        else:
            bits = [f"{name}[{offset + (width - 1 - bit if upto else bit)}]" for bit in range(width)]
        ports.append(
            {
                "name": name,
                "direction": port["direction"],
                "width": width,
                "offset": offset,
                "upto": upto,
                "bits": bits,
            }
        )
    return ports


def border_times(ports, sdc, module, clock):
    patterns = sdc["late_ports"].get(WRAPPER.sub("bxb_", module), [])
    regexes = {pattern: glob_regex(pattern) for pattern in patterns}
    used = set()
    for port in ports:
        if port["name"] == clock:
            continue
        times = []
        for bit in port["bits"]:
            late = [p for p, r in regexes.items() if r.match(bit) or r.match(port["name"])]
            used.update(late)
            times.append(sdc["late"] if late else sdc["early"])
        port["times"] = times
    unused = [pattern for pattern in patterns if pattern not in used]
    if unused:
        raise ModelError(f"late_ports patterns of {module} match no port: {' '.join(unused)}")


# ============================================================================
# Liberty
# ============================================================================
def number(value):
    return f"{value:g}"


def timing_group(port, time, sdc, indent):
    pad = " " * indent
    if port["direction"] == "input":
        setup = number(sdc["period"] - time)
        body = [
            "timing_type : setup_rising;",
            f'rise_constraint (scalar) {{ values ("{setup}"); }}',
            f'fall_constraint (scalar) {{ values ("{setup}"); }}',
        ]
    else:
        delay = number(time)
        slew = number(OUTPUT_TRANSITION)
        body = [
            "timing_type : rising_edge;",
            "timing_sense : non_unate;",
            f'cell_rise (scalar) {{ values ("{delay}"); }}',
            f'cell_fall (scalar) {{ values ("{delay}"); }}',
            f'rise_transition (scalar) {{ values ("{slew}"); }}',
            f'fall_transition (scalar) {{ values ("{slew}"); }}',
        ]
    lines = [f"{pad}timing () {{", f'{pad}  related_pin : "{sdc["clock"]}";']
    lines += [f"{pad}  {line}" for line in body]
    return lines + [f"{pad}}}"]


def bus_type(port):
    low, high = port["offset"], port["offset"] + port["width"] - 1
    first, last = (low, high) if port["upto"] else (high, low)
    return f"bus_{port['width']}_{first}_{last}", first, last


def liberty(module, ports, sdc):
    clock = sdc["clock"]
    lines = [
        f"library ({module}_model) {{",
        "  delay_model               : table_lookup;",
        '  time_unit                 : "1ps";',
        '  voltage_unit              : "1V";',
        '  current_unit              : "1mA";',
        '  pulling_resistance_unit   : "1kohm";',
        '  leakage_power_unit        : "1nW";',
        "  capacitive_load_unit (1, ff);",
        "  input_threshold_pct_rise  : 50;",
        "  input_threshold_pct_fall  : 50;",
        "  output_threshold_pct_rise : 50;",
        "  output_threshold_pct_fall : 50;",
        "  slew_lower_threshold_pct_rise : 10;",
        "  slew_upper_threshold_pct_rise : 90;",
        "  slew_lower_threshold_pct_fall : 10;",
        "  slew_upper_threshold_pct_fall : 90;",
    ]

    types = {}
    for port in ports:
        if port["width"] > 1:
            name, first, last = bus_type(port)
            types[name] = (port["width"], first, last)
    for name, (width, first, last) in sorted(types.items()):
        lines += [
            f"  type ({name}) {{",
            "    base_type : array;",
            "    data_type : bit;",
            f"    bit_width : {width};",
            f"    bit_from  : {first};",
            f"    bit_to    : {last};",
            f"    downto    : {'true' if first > last else 'false'};",
            "  }",
        ]

    lines += [f"  cell ({module}) {{", "    area : 0;"]
    clock_found = False
    for port in ports:
        if port["name"] == clock:
            if port["direction"] != "input" or port["width"] != 1:
                raise ModelError(f"clock port {clock} of {module} is no single input")
            clock_found = True
            lines += [
                f"    pin ({clock}) {{",
                "      direction   : input;",
                "      clock       : true;",
                f"      capacitance : {number(INPUT_CAPACITANCE)};",
                "    }",
            ]
            continue

        group = "pin" if port["width"] == 1 else "bus"
        lines.append(f"    {group} ({port['name']}) {{")
        if port["width"] > 1:
            lines.append(f"      bus_type    : {bus_type(port)[0]};")
        lines.append(f"      direction   : {port['direction']};")
        if port["direction"] == "input":
            lines.append(f"      capacitance : {number(INPUT_CAPACITANCE)};")

        # A bus whose bits differ in class gets one pin group per bit
        if len(set(port["times"])) == 1:
            lines += timing_group(port, port["times"][0], sdc, 6)
        else:
            for bit, time in zip(port["bits"], port["times"]):
                lines.append(f"      pin ({bit}) {{")
                lines += timing_group(port, time, sdc, 8)
                lines.append("      }")
        lines.append("    }")
    if not clock_found:
        raise ModelError(f"{module} has no clock port {clock}")

    lines += ["  }", "}"]
    return "\n".join(lines) + "\n"


def main(argv):
    if len(argv) != 5:
        sys.exit(__doc__)
    sdc_path, ports_path, module, output = Path(argv[1]), Path(argv[2]), argv[3], Path(argv[4])
    try:
        sdc = read_sdc(sdc_path)
        ports = read_ports(ports_path, module)
        border_times(ports, sdc, module, sdc["clock"])
        text = liberty(module, ports, sdc)
    except (ModelError, OSError, ValueError, KeyError) as error:
        sys.exit(f"box_model.py: {module}: {error}")
    output.write_text(text)

    late = sum(time == sdc["late"] for port in ports for time in port.get("times", []))
    bits = sum(len(port.get("times", [])) for port in ports)
    print(f"{module}: {bits} pin bits, {late} late, model {output}")


if __name__ == "__main__":
    main(sys.argv)
