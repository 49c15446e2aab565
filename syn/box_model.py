#!/usr/bin/env python3
# ============================================================================
# box_model.py : Liberty timing model of a black box
# ============================================================================
"""Usage: box_model.py SDC PORTS_JSON MODULE OUTPUT"""

import json
import re
import subprocess
import sys
from pathlib import Path

# ============================================================================
# Constraint file
# ============================================================================
# The SDC is run by Tcl with its timing commands stubbed out, and the border
# table of the module is read back, so the model takes exactly the times
# that the module's own run gets.
SDC_READER = r"""
set box_module [lindex $argv 0]
foreach command {create_clock set_clock_uncertainty set_input_delay
                 set_output_delay set_false_path} {
  proc $command args {}
}
foreach command {get_clocks get_cells all_inputs all_outputs} {
  proc $command args {return {}}
}
proc get_ports args {return [lindex $args end]}
proc get_name object {return $object}
proc current_design {} {return $::box_module}
source [lindex $argv 1]
puts "period $clock_period"
puts "clock $clock_port"
dict for {border fraction} $border_fraction {
  puts "fraction $border $fraction"
}
if {[dict exists $border_ports $table_name]} {
  dict for {border patterns} [dict get $border_ports $table_name] {
    foreach pattern $patterns {
      puts "port $border $pattern"
    }
  }
}
"""

# The pins of a box end in the buffers that the layout places at the ports of
# its own run, so an input loads the outer side like one small buffer and an
# output drives with the slew of one.
INPUT_CAPACITANCE = 0.5  # fF
OUTPUT_TRANSITION = 20  # ps


class ModelError(Exception):
    pass


def read_sdc(path, module):
    run = subprocess.run(["tclsh", "/dev/stdin", module, str(path)], input=SDC_READER,
                         capture_output=True, text=True, check=False)
    if run.returncode != 0:
        raise ModelError(f"Tcl could not run {path}: {run.stderr.strip()}")
    sdc = {"fractions": {}, "ports": []}
    for line in run.stdout.splitlines():
        words = line.split() or [""]
        if words[0] == "period" and len(words) == 2:
            sdc["period"] = float(words[1])
        elif words[0] == "clock" and len(words) == 2:
            sdc["clock"] = words[1]
        elif words[0] == "fraction" and len(words) == 3:
            sdc["fractions"][words[1]] = float(words[2])
        elif words[0] == "port" and len(words) == 3:
            sdc["ports"].append((words[1], words[2]))
        else:
            raise ModelError(f"cannot read '{line}' from {path}")
    if "period" not in sdc or "clock" not in sdc or "early" not in sdc["fractions"]:
        raise ModelError(f"{path} gives no period, clock or early border")
    for border, fraction in sdc["fractions"].items():
        if not 0 < fraction < 1:
            raise ModelError(f"border {border} at {fraction} lies outside 0 to 1")
    for border, _ in sdc["ports"]:
        if border not in sdc["fractions"]:
            raise ModelError(f"port border {border} has no time")
    sdc["times"] = {border: fraction * sdc["period"] for border, fraction in sdc["fractions"].items()}
    return sdc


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
    patterns = [(border, pattern, glob_regex(pattern)) for border, pattern in sdc["ports"]]
    used = set()
    for port in ports:
        if port["name"] == clock:
            continue
        times = []
        for bit in port["bits"]:
            border = "early"
            for name, pattern, regex in patterns:
                if regex.match(bit) or regex.match(port["name"]):
                    border = name
                    used.add(pattern)
            times.append(sdc["times"][border])
        port["times"] = times
    unused = [pattern for _, pattern, _ in patterns if pattern not in used]
    if unused:
        raise ModelError(f"border patterns of {module} match no port: {' '.join(unused)}")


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
        sdc = read_sdc(sdc_path, module)
        ports = read_ports(ports_path, module)
        border_times(ports, sdc, module, sdc["clock"])
        text = liberty(module, ports, sdc)
    except (ModelError, OSError, ValueError, KeyError) as error:
        sys.exit(f"box_model.py: {module}: {error}")
    output.write_text(text)

    times = [time for port in ports for time in port.get("times", [])]
    other = sum(time != sdc["times"]["early"] for time in times)
    print(f"{module}: {len(times)} pin bits, {other} not early, model {output}")


if __name__ == "__main__":
    main(sys.argv)
