#!/usr/bin/env python3
# ============================================================================
# draw.py : draws the mutant lines and their faults
# ============================================================================
import argparse
import csv
import fnmatch
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
REMOVED = ROOT / "dv/mutants/removed.tsv"
RTL = ROOT / "rtl"

SEED = "bixbyite-mutants-1"
TOTAL = 30
MINIMUM = 2

COLUMNS = ["id", "unit", "class", "operator", "file", "old", "new", "test", "outcome", "note"]
REMOVED_COLUMNS = COLUMNS + ["reason"]

# ============================================================================
# Units, their files and their own tests
# ============================================================================
UNITS = {
    "regs": (["bxb_regs.sv", "bxb_regs_*.sv"], "regs"),
    "codetab": (["bxb_codetab*.sv"], "codetab"),
    "dma": (["bxb_dma*.sv"], "dma"),
    "ratemat": (["bxb_ratemat*.sv"], "ratemat"),
    "intrinsic": (["bxb_intrinsic*.sv"], "intrinsic"),
    "perm": (["bxb_perm*.sv"], "perm"),
    "cnp": (["bxb_cnp*.sv", "bxb_ecn*.sv"], "cnp"),
    "vnu": (["bxb_vnu*.sv"], "vnu"),
    "msgmem": (["bxb_msgmem*.sv"], "msgmem"),
    "sched": (["bxb_sched*.sv"], "sched"),
    "dec": (["bxb_dec.sv", "bxb_dec_*.sv"], "dec"),
    "top": (["bxb_top.sv", "bxb_load*.sv"], "top_ref_ebn0"),
    "prims": (["bxb_fifo.sv", "bxb_skid.sv", "bxb_ram_*.sv", "bxb_rst_sync.sv"], None),
    "enc": (["bxb_enc*.sv"], "enc"),
}

# Files whose own test differs from the unit's
FILE_TESTS = {
    "bxb_ecn.sv": "ecn",
    "bxb_fifo.sv": "prim_fifo",
    "bxb_skid.sv": "prim_skid",
    "bxb_ram_1r1w.sv": "prim_ram_1r1w",
    "bxb_ram_sp.sv": "prim_ram_sp",
    "bxb_rst_sync.sv": "prim_rst_sync",
}

# The macro tiling of the RAM wrappers is only built by their macro tests
MACRO_TESTS = {"prim_ram_1r1w": "prim_ram_1r1w_macro", "prim_ram_sp": "prim_ram_sp_macro"}

# Name parts that mark a line as control logic
CONTROL_PARTS = {
    "state", "valid", "ready", "vld", "rdy", "count", "cnt", "ptr", "idx", "index", "busy",
    "done", "start", "stall", "last", "first", "enable", "en", "req", "ack", "grant", "full",
    "empty", "head", "tail", "iter", "credit", "pending", "pend", "live", "abort", "aborted",
    "hold", "sel", "phase", "beat", "seq", "armed", "active", "hazard", "retire", "alloc",
    "commit", "clear", "flush", "stop", "ok", "err", "error", "fetch", "issue", "lock", "wait",
    "push", "pop", "fire", "go", "run", "kick", "irq", "timer", "dispatched",
}


# ============================================================================
# Lexer
# ============================================================================
TOKEN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+
              | '[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+
              | '[01xXzZ](?![\w'])
              | \d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$][\w$]*|`\w+)
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|==\?|!=\?|<<=|>>=|\|->|\|=>|->|<->|::|\+:|-:
           |==|!=|<=|>=|&&|\|\||<<|>>|\*\*|\+\+|--|\+=|-=|~&|~\||~\^|\^~
           |[-+*/%&|^~!<>=?:;,.()\[\]{}\#@'])
    """,
    re.VERBOSE,
)

OPERAND_END = {"ident", "number", ")", "]", "}"}
DECLARATION = re.compile(
    r"^(input|output|inout|parameter|localparam|typedef|import|module|endmodule|package|"
    r"endpackage|function|endfunction|task|endtask|genvar|for|always_ff|always_comb|"
    r"always_latch|initial|final|default\s+disable)\b"
)
# A variable of a named type, where an unpacked size such as [N+1] would
# otherwise take a fault
VARIABLE = re.compile(
    r"^(?!(return|assign|force|release|disable|wait|break|continue)\b)[A-Za-z_][\w:]*"
    r"(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;$"
)
SKIP_WORDS = re.compile(r"\b(assert|assume|cover|property|sequence|\$error|\$fatal|\$display|"
                        r"\$warning|\$info|\$isunknown|\$stable|\$past|\$rose|\$fell)\b")
# A generate condition whose only body is an elaboration error stops a
# misconfigured build and holds no logic
ELAB_CHECK = re.compile(r"^if\s*\(.*\)\s*begin\s*:\s*g_\w+$")
ELAB_STOP = re.compile(r"^\$(error|fatal)\b")


def tokenize(text):
    tokens = []
    pos = 0
    while pos < len(text):
        match = TOKEN.match(text, pos)
        if not match:
            return None
        kind = match.lastgroup
        value = match.group()
        if kind == "op":
            kind = value
        if kind != "space":
            tokens.append((kind, value, match.start(), match.end()))
        pos = match.end()
    return tokens


def closing(tokens, index):
    """Index of the bracket that closes the one at index, or None."""
    level = 0
    for later in range(index, len(tokens)):
        if tokens[later][0] in ("(", "[", "{"):
            level += 1
        elif tokens[later][0] in (")", "]", "}"):
            level -= 1
            if level == 0:
                return later
    return None


def annotate(tokens):
    """Paren depth, width-context flag and binary flag for every token.

    Ranges, part selects and the width of a cast count as width context,
    where no fault is placed.
    """
    notes = []
    stack = []
    previous = None
    for index, (kind, _, _, _) in enumerate(tokens):
        if kind in ("(", "[", "{"):
            close = closing(tokens, index)
            is_width = False
            if close is not None and kind == "[":
                level = 0
                for later in tokens[index + 1:close]:
                    if later[0] in ("(", "[", "{"):
                        level += 1
                    elif later[0] in (")", "]", "}"):
                        level -= 1
                    elif level == 0 and later[0] in (":", "+:", "-:"):
                        is_width = True
            if close is not None and kind == "(" and close + 1 < len(tokens):
                is_width = tokens[close + 1][0] == "'"
            stack.append(is_width)
        binary = previous in OPERAND_END
        notes.append({"depth": len(stack), "range": any(stack), "binary": binary})
        if kind in (")", "]", "}") and stack:
            stack.pop()
        previous = kind
    return notes


def assignment_index(tokens, notes):
    """Index of the first assignment operator at depth 0, or None."""
    for index, (kind, _, _, _) in enumerate(tokens):
        if notes[index]["depth"] == 0 and kind in ("=", "<=", "+=", "-="):
            return index
    return None


# ============================================================================
# Fault operators, in the order they are offered
# ============================================================================
def sites_invert(text, tokens, notes):
    sites = []
    for index, (kind, value, _, _) in enumerate(tokens):
        if kind != "ident" or value != "if" or index + 1 >= len(tokens) or tokens[index + 1][0] != "(":
            continue
        close = closing(tokens, index + 1)
        if close is None:
            continue
        inner = text[tokens[index + 1][3]:tokens[close][2]]
        if "rst_n" not in inner:
            sites.append((tokens[index + 1][2], tokens[close][3], f"(!({inner}))"))
    return sites


def sites_swap_arms(text, tokens, notes):
    sites = []
    for index, (kind, _, _, _) in enumerate(tokens):
        if kind != "?":
            continue
        colon = None
        finish = None
        level = 0
        for later in range(index + 1, len(tokens)):
            token_kind = tokens[later][0]
            if token_kind in ("(", "[", "{"):
                level += 1
            elif token_kind in (")", "]", "}"):
                if level == 0:
                    finish = later
                    break
                level -= 1
            elif level == 0 and token_kind == "?":
                break
            elif level == 0 and token_kind == ":" and colon is None:
                colon = later
            elif level == 0 and token_kind in (";", ","):
                finish = later
                break
        if colon is None or finish is None or notes[index]["range"]:
            continue
        first = text[tokens[index + 1][2]:tokens[colon - 1][3]]
        second = text[tokens[colon + 1][2]:tokens[finish - 1][3]]
        if first.strip() == second.strip():
            continue
        begin, end = tokens[index + 1][2], tokens[finish - 1][3]
        sites.append((begin, end, f"{second} : {first}"))
    return sites


def swap_token(pairs, need_binary=False):
    def finder(text, tokens, notes):
        sites = []
        assign = assignment_index(tokens, notes)
        for index, (kind, value, start, end) in enumerate(tokens):
            if kind not in pairs or notes[index]["range"]:
                continue
            if need_binary and not notes[index]["binary"]:
                continue
            # A depth-0 '<=' ahead of any assignment is the nonblocking assignment
            if kind == "<=" and notes[index]["depth"] == 0 and (assign is None or assign == index):
                continue
            sites.append((start, end, pairs[kind]))
        return sites
    return finder


def sites_drop_term(text, tokens, notes):
    sites = []
    for index, (kind, _, start, _) in enumerate(tokens):
        if kind not in ("&&", "||") or notes[index]["range"]:
            continue
        stops = {"||", "?", ":", ";", ",", "|->", "|=>"}
        if kind == "&&":
            stops.add("&&")
        level = 0
        last = None
        for later in range(index + 1, len(tokens)):
            token_kind = tokens[later][0]
            if token_kind in ("(", "[", "{"):
                level += 1
            elif token_kind in (")", "]", "}"):
                if level == 0:
                    last = later - 1
                    break
                level -= 1
            elif level == 0 and token_kind in stops:
                last = later - 1
                break
            elif level == 0 and token_kind in ("=", "<=") and later > index:
                break
        if last is None or last <= index or index == 0:
            continue
        sites.append((tokens[index - 1][3], tokens[last][3], ""))
    return sites


def sites_const(text, tokens, notes):
    sites = []
    for index, (kind, value, start, end) in enumerate(tokens):
        if kind != "number" or notes[index]["range"]:
            continue
        following = tokens[index + 1][0] if index + 1 < len(tokens) else None
        if following in ("'", "{") or re.search(r"[xXzZ?]", value) or value.startswith("'"):
            continue
        if "." in value:
            continue
        match = re.fullmatch(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", value)
        if match:
            width_text, signed, base, digits = match.groups()
            radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
            number = int(digits.replace("_", ""), radix) + 1
            if width_text:
                width = int(width_text.replace("_", ""))
                if width == 1:
                    continue
                number %= 1 << width
            formatted = {2: f"{number:b}", 8: f"{number:o}", 10: f"{number}", 16: f"{number:x}"}[radix]
            if radix == 2 and width_text:
                formatted = formatted.zfill(len(digits.replace("_", "")))
            sites.append((start, end, f"{width_text or ''}'{signed}{base}{formatted}"))
        else:
            sites.append((start, end, str(int(value.replace("_", "")) + 1)))
    return sites


def sites_flip_bit(text, tokens, notes):
    flips = {"1'b1": "1'b0", "1'b0": "1'b1", "'1": "'0", "'0": "'1"}
    return [(start, end, flips[value]) for index, (kind, value, start, end) in enumerate(tokens)
            if kind == "number" and value in flips and not notes[index]["range"]]


OPERATORS = [
    ("invert-condition", sites_invert),
    ("eq-ne", swap_token({"==": "!=", "!=": "=="})),
    ("lt-le", swap_token({"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("add-sub", swap_token({"+": "-", "-": "+"}, need_binary=True)),
    ("and-or", swap_token({"&&": "||", "||": "&&", "&": "|", "|": "&"}, need_binary=True)),
    ("drop-term", sites_drop_term),
    ("const-plus-one", sites_const),
    ("flip-bit", sites_flip_bit),
    ("swap-operands", sites_swap_arms),
]


def line_faults(text):
    tokens = tokenize(text)
    if not tokens:
        return {}
    notes = annotate(tokens)
    faults = {}
    for name, finder in OPERATORS:
        sites = []
        for begin, end, replacement in finder(text, tokens, notes):
            new = text[:begin] + replacement + text[end:]
            if new != text:
                sites.append(new)
        if sites:
            faults[name] = sites
    return faults


# ============================================================================
# Lines of logic
# ============================================================================
def logic_lines(path):
    """Yield (line number, stripped text, skip reason or None) for one file."""
    in_comment = False
    conditional = []
    in_assertion = False
    depth = 0
    reset_depth = None
    lines = path.read_text().splitlines()
    for number, raw in enumerate(lines, 1):
        text = raw
        if in_comment:
            if "*/" not in text:
                yield number, "", "comment"
                continue
            text = text.split("*/", 1)[1]
            in_comment = False
        text = re.sub(r"/\*.*?\*/", "", text)
        if "/*" in text:
            text, in_comment = text.split("/*", 1)[0], True
        text = text.split("//", 1)[0].strip()
        if not text:
            yield number, text, "blank or comment"
            continue
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                conditional.append(word == "ifndef" and name == "SYNTHESIS")
            elif word == "endif" and conditional:
                conditional.pop()
            elif word == "else" and conditional:
                conditional[-1] = False
            yield number, text, "directive"
            continue
        if any(conditional):
            yield number, text, "assertion section"
            continue
        if re.search(r"\b(property|sequence)\b", text) and not re.search(r"\bend(property|sequence)\b", text):
            in_assertion = True
        if in_assertion:
            if re.search(r"\bend(property|sequence)\b", text):
                in_assertion = False
            yield number, text, "assertion"
            continue
        if SKIP_WORDS.search(text):
            yield number, text, "assertion"
            continue
        if ELAB_CHECK.match(text) and number < len(lines) and ELAB_STOP.match(lines[number].strip()):
            yield number, text, "elaboration check"
            continue
        in_reset = reset_depth is not None
        if re.search(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b", text):
            reset_depth = depth
        for word in re.findall(r"\b(begin|end)\b", text):
            depth += 1 if word == "begin" else -1
            if reset_depth is not None and word == "end" and depth == reset_depth:
                reset_depth = None
        if "rst_n" in text:
            yield number, text, "reset"
        elif in_reset and reset_depth is not None:
            yield number, text, "reset branch"
        elif DECLARATION.match(text) or VARIABLE.match(text):
            yield number, text, "declaration or structure"
        else:
            yield number, text, None


def is_control_name(name):
    return any(part.rstrip("s") in CONTROL_PARTS or part in CONTROL_PARTS
               for part in name.lower().split("_"))


def classify(text):
    """Control when the line holds an if or case, or writes a control name."""
    tokens = tokenize(text) or []
    words = [value for kind, value, _, _ in tokens if kind == "ident"]
    if {"if", "case", "unique", "priority"} & set(words):
        return "control"
    assign = assignment_index(tokens, annotate(tokens)) if tokens else None
    if assign is not None:
        words = [value for kind, value, _, _ in tokens[:assign] if kind == "ident"] or words
    elif any(token[0] == "?" for token in tokens):
        return "control"
    return "control" if any(is_control_name(word) for word in words) else "datapath"


def unit_files(unit):
    patterns = UNITS[unit][0]
    files = sorted(p for p in RTL.glob("bxb_*.sv") if any(fnmatch.fnmatch(p.name, pat) for pat in patterns))
    return files


def file_test(unit, path, number):
    test = FILE_TESTS.get(path.name, UNITS[unit][1])
    if test in MACRO_TESTS:
        lines = path.read_text().splitlines()
        flops = next(i for i, line in enumerate(lines, 1) if ": g_flops" in line)
        macros = next(i for i, line in enumerate(lines, 1) if ": g_macros" in line)
        if not flops < number < macros:
            test = MACRO_TESTS[test]
    return test


def candidates(unit):
    """Candidate lines of a unit with their class, faults and count of logic lines."""
    found = []
    logic = 0
    for path in unit_files(unit):
        content = path.read_text()
        for number, text, reason in logic_lines(path):
            if reason in ("blank or comment", "assertion section", "assertion", "directive"):
                continue
            logic += 1
            if reason:
                continue
            if content.count(text) != 1 or "\t" in text or "\\" in text:
                continue
            faults = line_faults(text)
            if faults:
                found.append({"file": path, "line": number, "text": text, "class": classify(text),
                              "faults": faults})
    return found, logic


# ============================================================================
# Reproducible choices through shuf
# ============================================================================
def random_source(label):
    """A fixed byte stream for one label, so every draw is repeatable."""
    stream = bytearray()
    counter = 0
    while len(stream) < 1 << 16:
        stream += hashlib.sha256(f"{SEED}/{label}/{counter}".encode()).digest()
        counter += 1
    handle = tempfile.NamedTemporaryFile(prefix="mutants-", delete=False)
    handle.write(stream)
    handle.close()
    return handle.name


def shuf(items, count, label):
    if count <= 0 or not items:
        return []
    source = random_source(label)
    try:
        lines = "\n".join(items) + "\n"
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input=lines, capture_output=True, text=True, check=True)
    finally:
        Path(source).unlink()
    return result.stdout.splitlines()


# ============================================================================
# Table
# ============================================================================
def read_rows(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE, quotechar=None))


def write_rows(path, rows, columns):
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, columns, delimiter="\t", quoting=csv.QUOTE_NONE,
                                quotechar=None, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({column: row.get(column, "") for column in columns})


def next_id(rows):
    used = [int(row["id"][1:]) for row in rows]
    return max(used, default=0) + 1


def shares(units):
    """Seats per unit, in proportion to lines of logic, at least MINIMUM each."""
    logic = {unit: candidates(unit)[1] for unit in units}
    fixed = {}
    while True:
        free = [unit for unit in units if unit not in fixed]
        seats = TOTAL - sum(fixed.values())
        lines = sum(logic[unit] for unit in free)
        ideal = {unit: seats * logic[unit] / lines for unit in free}
        small = [unit for unit in free if ideal[unit] < MINIMUM]
        if not small:
            break
        for unit in small:
            fixed[unit] = MINIMUM
    counts = {unit: int(ideal[unit]) for unit in ideal}
    left = seats - sum(counts.values())
    for unit in sorted(ideal, key=lambda u: (counts[u] - ideal[u], u))[:left]:
        counts[unit] += 1
    counts.update(fixed)
    return counts, logic


def draw_unit(unit, control, datapath, taken, start_id, label):
    pool, _ = candidates(unit)
    return draw_pool(unit, pool, control, datapath, taken, start_id, label, f"{label}/{unit}")


def draw_pool(unit, pool, control, datapath, taken, start_id, label, pool_label):
    pool = [c for c in pool if (c["file"].name, c["text"]) not in taken]
    rows = []
    chosen = []
    for kind, count in (("control", control), ("datapath", datapath)):
        keys = [f"{c['file'].name}:{c['line']}" for c in pool if c["class"] == kind]
        picked = shuf(keys, count, f"{pool_label}/{kind}")
        if len(picked) < count:
            print(f"{unit}: only {len(picked)} {kind} lines for {count}", file=sys.stderr)
        chosen += [(kind, key) for key in picked]
    by_key = {f"{c['file'].name}:{c['line']}": c for c in pool}
    for offset, (kind, key) in enumerate(chosen):
        line = by_key[key]
        ident = f"M{start_id + offset:02d}"
        operator = shuf(list(line["faults"]), 1, f"{label}/{ident}/operator")[0]
        sites = line["faults"][operator]
        choice = shuf([str(i) for i in range(len(sites))], 1, f"{label}/{ident}/site")[0]
        rows.append({
            "id": ident, "unit": unit, "class": kind, "operator": operator,
            "file": str(line["file"].relative_to(ROOT)), "old": line["text"],
            "new": sites[int(choice)], "test": file_test(unit, line["file"], line["line"]),
            "outcome": "not run", "note": "",
        })
    return rows


def split(count, odd_to_control):
    control = count // 2 + (count % 2 if odd_to_control else 0)
    return control, count - control


def balance(counts, capacity):
    """Control and datapath rows per unit, half each overall where the lines allow."""
    plan = {}
    odd = 0
    for unit in sorted(counts):
        control, datapath = split(counts[unit], odd % 2 == 0)
        odd += counts[unit] % 2
        room_control, room_datapath = capacity[unit]
        if datapath > room_datapath:
            control, datapath = control + datapath - room_datapath, room_datapath
        if control > room_control:
            control, datapath = room_control, datapath + control - room_control
        plan[unit] = [control, datapath]
    target = sum(counts.values()) // 2
    for unit in sorted(plan):
        control, datapath = plan[unit]
        excess = sum(entry[0] for entry in plan.values()) - target
        if excess > 0 and control > datapath and datapath < capacity[unit][1]:
            plan[unit] = [control - 1, datapath + 1]
        elif excess < 0 and datapath > control and control < capacity[unit][0]:
            plan[unit] = [control + 1, datapath - 1]
    return plan


def command_draw(_args):
    rows = read_rows(TABLE)
    if rows:
        sys.exit("draw: the table has rows already; use add or refresh")
    units = [unit for unit in UNITS if unit_files(unit)]
    counts, logic = shares(units)
    capacity = {}
    for unit in units:
        pool = candidates(unit)[0]
        capacity[unit] = tuple(sum(c["class"] == kind for c in pool) for kind in ("control", "datapath"))
    plan = balance(counts, capacity)
    for unit in sorted(units):
        rows += draw_unit(unit, *plan[unit], set(), next_id(rows), "draw")
        print(f"{unit:10} {logic[unit]:5} lines of logic {counts[unit]:2} rows "
              f"({plan[unit][0]} control, {plan[unit][1]} datapath)")
    write_rows(TABLE, rows, COLUMNS)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def add_rows(unit, control, datapath):
    rows = read_rows(TABLE)
    taken = {(Path(row["file"]).name, row["old"]) for row in rows + read_rows(REMOVED)}
    start = next_id(rows + read_rows(REMOVED))
    added = draw_unit(unit, control, datapath, taken, start, f"add{start}")
    write_rows(TABLE, rows + added, COLUMNS)
    for row in added:
        print(f"added {row['id']} {row['unit']} {row['class']} {row['file']}")
    return added


def command_add(args):
    if args.unit not in UNITS or not unit_files(args.unit):
        sys.exit(f"add: no RTL files for unit {args.unit}")
    count = args.count
    if count is None:
        units = [unit for unit in UNITS if unit_files(unit)]
        count = shares(units)[0][args.unit]
    add_rows(args.unit, *split(count, True))


# ============================================================================
# Lines changed since a commit
# ============================================================================
HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(commit):
    """Line numbers of rtl/ added or changed since commit, by path."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", "-w", "--no-color", "--no-ext-diff",
                           "--src-prefix=a/", "--dst-prefix=b/", commit, "--", "rtl/"],
                          capture_output=True, text=True, check=True).stdout
    lines = {}
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif path and (match := HUNK.match(text)):
            first, count = int(match[1]), int(match[2] or 1)
            lines.setdefault(path, set()).update(range(first, first + count))
    return lines


def changed_pools(commit, taken):
    """Candidate lines changed since commit, by path, each path with its unit."""
    changed = changed_lines(commit)
    pools = {}
    for unit in UNITS:
        for line in candidates(unit)[0] if unit_files(unit) else []:
            path = str(line["file"].relative_to(ROOT))
            if line["line"] in changed.get(path, ()) and (line["file"].name, line["text"]) not in taken:
                pools.setdefault(path, (unit, []))[1].append(line)
    return pools


def plan_changed(pools, count):
    """Control and datapath rows per path: seats in turn, most lines first, then halved."""
    capacity = {path: tuple(sum(c["class"] == kind for c in lines) for kind in ("control", "datapath"))
                for path, (_, lines) in pools.items()}
    order = sorted(capacity, key=lambda path: (-sum(capacity[path]), path))
    seats = {path: 0 for path in order}
    left = count
    while left and any(seats[path] < sum(capacity[path]) for path in order):
        for path in order:
            if left and seats[path] < sum(capacity[path]):
                seats[path] += 1
                left -= 1
    if left:
        print(f"add-changed: only {count - left} lines for {count} rows", file=sys.stderr)
    plan = balance(seats, capacity)

    # A file of few control lines can leave the halves unequal, so move rows
    # between the classes inside the files that have room
    drawn = count - left
    for path in order:
        control, datapath = plan[path]
        owed = drawn - drawn // 2 - sum(entry[0] for entry in plan.values())
        if owed > 0:
            shift = min(owed, datapath, capacity[path][0] - control)
        else:
            shift = -min(-owed, control, capacity[path][1] - datapath)
        plan[path] = [control + shift, datapath - shift]
    return {path: plan[path] for path in order}


def command_add_changed(args):
    commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--verify", f"{args.commit}^{{commit}}"],
                            capture_output=True, text=True, check=True).stdout.strip()
    rows = read_rows(TABLE)
    removed = read_rows(REMOVED)
    taken = {(Path(row["file"]).name, row["old"]) for row in rows + removed}
    pools = changed_pools(commit, taken)
    count = len(pools) if args.count is None else args.count
    plan = plan_changed(pools, count)
    start = next_id(rows + removed)
    label = f"changed{start}"
    added = []
    for path, (control, datapath) in plan.items():
        unit, lines = pools[path]
        print(f"{path:28} {len(lines):3} changed lines {control + datapath} rows "
              f"({control} control, {datapath} datapath)")
        if control + datapath:
            added += draw_pool(unit, lines, control, datapath, taken, start + len(added), label,
                               f"{label}/{commit}/{path}")
    write_rows(TABLE, rows + added, COLUMNS)
    for row in added:
        print(f"added {row['id']} {row['unit']} {row['class']} {row['file']}")


def locate(row):
    """File that holds the row's old text exactly once within its unit, or None."""
    path = ROOT / row["file"]
    if path.exists() and path.read_text().count(row["old"]) == 1:
        return path
    hits = [p for p in unit_files(row["unit"]) if p.read_text().count(row["old"]) == 1]
    return hits[0] if len(hits) == 1 else None


def command_refresh(_args):
    rows = read_rows(TABLE)
    removed = read_rows(REMOVED)
    kept = []
    leaving = []
    for row in rows:
        path = locate(row)
        if row["outcome"] == "not built":
            leaving.append((row, "does not build"))
        elif path is None:
            leaving.append((row, "line gone"))
        else:
            row["file"] = str(path.relative_to(ROOT))
            kept.append(row)
    for row, reason in leaving:
        removed.append(dict(row, reason=reason))
        print(f"removed {row['id']} ({reason})")
    write_rows(TABLE, kept, COLUMNS)
    write_rows(REMOVED, removed, REMOVED_COLUMNS)
    for row, _ in leaving:
        control = 1 if row["class"] == "control" else 0
        add_rows(row["unit"], control, 1 - control)


def command_check(_args):
    bad = 0
    for row in read_rows(TABLE):
        if locate(row) != ROOT / row["file"]:
            print(f"{row['id']}: old text not found exactly once in {row['file']}")
            bad = 1
    sys.exit(bad)


def main():
    parser = argparse.ArgumentParser(description="Draw mutant rows of the RTL units.")
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("draw", help="first draw of the whole table")
    add = commands.add_parser("add", help="add rows for one unit, its share by default")
    add.add_argument("unit")
    add.add_argument("count", nargs="?", type=int)
    changed = commands.add_parser("add-changed", help="add rows over the RTL lines changed since a commit")
    changed.add_argument("commit")
    changed.add_argument("count", nargs="?", type=int, help="rows to add, one per changed file by default")
    commands.add_parser("refresh", help="move rows that are gone or did not build, draw their replacements")
    commands.add_parser("check", help="list rows whose old text is not found exactly once")
    args = parser.parse_args()
    {"draw": command_draw, "add": command_add, "add-changed": command_add_changed,
     "refresh": command_refresh, "check": command_check}[args.command](args)


if __name__ == "__main__":
    main()
