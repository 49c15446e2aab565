# ============================================================================
# rtl_tables.py : reads constant tables out of SystemVerilog packages
# ============================================================================
import re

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
