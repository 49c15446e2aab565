# ============================================================================
# rtl_tables.py : reads constant tables out of SystemVerilog packages
# ============================================================================
import os
import re

OFFSET_PACKAGE = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "..",
                                              "rtl", "bxb_offset_table_pkg.sv"))
FIELDS = (16, 64, 256)

_PARAM = re.compile(r"localparam\s+logic\s*\[[^\]]*\]\s*(\w+)\s*(\[[^=]*\])\s*=\s*'\{(.*?)\};",
                    re.S)
_VALUE = re.compile(r"(?:\d+)?'([hdb])([0-9a-fA-F_]+)|\b(\d+)\b")


def _number(match):
    base, digits, plain = match.groups()
    if plain is not None:
        return int(plain)
    return int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2}[base])


def _parse_body(body):
    """Nested '{...} lists into nested Python lists of integers."""
    body = re.sub(r"//[^\n]*", "", body)
    stack = [[]]
    pos = 0
    while pos < len(body):
        if body.startswith("'{", pos):
            stack.append([])
            pos += 2
        elif body[pos] == "}":
            inner = stack.pop()
            stack[-1].append(inner)
            pos += 1
        else:
            match = _VALUE.match(body, pos)
            if match:
                stack[-1].append(_number(match))
                pos = match.end()
            else:
                pos += 1
    return stack[0]


def read_tables(path):
    text = open(path).read()
    return {name: _parse_body(body) for name, _, body in _PARAM.findall(text)}


def reset_offsets(min_max=False, path=OFFSET_PACKAGE):
    """Reset offsets of one bank as {q: values by nm}; min_max picks OFFSET_MM_RESET."""
    name = "OFFSET_MM_RESET" if min_max else "OFFSET_RESET"
    tables = read_tables(path)
    if name not in tables:
        raise KeyError(f"{path} holds no {name}")
    return dict(zip(FIELDS, tables[name]))
