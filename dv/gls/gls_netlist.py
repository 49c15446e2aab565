#!/usr/bin/env python3
# ============================================================================
# gls_netlist.py : joins the netlists of the synthesis parts
# ============================================================================
"""Joins the top netlist, with its lanes as black boxes, to the lane netlists.

params: prints the parameters that every black box of one module is given in
the top netlist, as NAME=VALUE words for the synthesis of that module.

join: copies the top netlist with its top module renamed and the parameters
taken off the black boxes, after checking that each lane netlist defines its
module once, was synthesized with exactly those parameters, and shares no
module name with the top netlist.
"""
import argparse
import re
import sys

MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)


def box_re(module):
    return re.compile(r"^(\s*" + re.escape(module) + r")\s+#\((.*?)\)(\s+\S+\s+\()$", re.M)


def box_params(text, module):
    """Parameter words of every instance of module, which must all agree."""
    sets = {" ".join(f"{name}={value}" for name, value in
                     re.findall(r"\.(\w+)\(([^()]*)\)", match.group(2)))
            for match in box_re(module).finditer(text)}
    count = len(box_re(module).findall(text))
    if count == 0:
        sys.exit(f"gls_netlist: no black box {module} with parameters in the top netlist")
    if len(sets) != 1:
        sys.exit(f"gls_netlist: the {count} boxes of {module} differ in parameters: {sorted(sets)}")
    return sets.pop(), count


def cmd_params(args):
    with open(args.netlist) as handle:
        words, _ = box_params(handle.read(), args.module)
    print(words)


def cmd_join(args):
    with open(args.top) as handle:
        text = handle.read()
    top_modules = MODULE_RE.findall(text)
    if top_modules.count(args.top_module) != 1:
        sys.exit(f"gls_netlist: {args.top} does not define {args.top_module} once")

    for part in args.part:
        module, netlist, param_file = part.split(":")
        with open(param_file) as handle:
            built = handle.read().split()
        words, count = box_params(text, module)
        if words.split() != built:
            sys.exit(f"gls_netlist: the boxes of {module} take {words}, "
                     f"the lane netlist was built with {' '.join(built)}")
        with open(netlist) as handle:
            lane_modules = MODULE_RE.findall(handle.read())
        if lane_modules.count(module) != 1:
            sys.exit(f"gls_netlist: {netlist} does not define {module} once")
        shared = sorted(set(lane_modules) & set(top_modules))
        if shared:
            sys.exit(f"gls_netlist: {netlist} and {args.top} both define {', '.join(shared)}")
        text = box_re(module).sub(r"\1\3", text)
        print(f"{module}: {count} boxes joined to {netlist}, parameters {words}")

    text = re.sub(r"^module\s+" + re.escape(args.top_module) + r"(\s*\()",
                  r"module " + args.name + r"\1", text, flags=re.M)
    with open(args.out, "w") as handle:
        handle.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    params = sub.add_parser("params")
    params.add_argument("netlist")
    params.add_argument("module")
    params.set_defaults(run=cmd_params)
    join = sub.add_parser("join")
    join.add_argument("--top", required=True, help="top netlist")
    join.add_argument("--top-module", required=True)
    join.add_argument("--name", required=True, help="name of the top module in the copy")
    join.add_argument("--part", action="append", default=[], help="MODULE:NETLIST:PARAMETER_FILE")
    join.add_argument("--out", required=True)
    join.set_defaults(run=cmd_join)
    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
