#!/usr/bin/env python3
import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
TABLE = HERE / "mutants.tsv"
OPERATORS = HERE / "operators.tsv"

# Files of each unit. mrc_div_iter is shared by the fit and the allocator and
# is counted with the fit, which used it first.
UNIT_FILES = [
    ("mrc_arb", "rtl/mrc_arb.sv"),
    ("mrc_blk", "rtl/mrc_blk.sv"),
    ("mrc_blk", "rtl/mrc_blk_scale.sv"),
    ("mrc_blk", "rtl/mrc_sqrt.sv"),
    ("mrc_blk", "rtl/mrc_div.sv"),
    ("mrc_ledger", "rtl/mrc_ledger.sv"),
    ("mrc_ledger", "rtl/mrc_ledger_pool.sv"),
    ("mrc_ledger", "rtl/mrc_ledger_stream.sv"),
    ("mrc_ctx", "rtl/mrc_ctx.sv"),
    ("mrc_regs", "rtl/mrc_regs.sv"),
    ("mrc_regs", "rtl/mrc_stream_ctl.sv"),
    ("mrc_fit", "rtl/mrc_fit.sv"),
    ("mrc_fit", "rtl/mrc_fit_queue.sv"),
    ("mrc_fit", "rtl/mrc_fit_buffer.sv"),
    ("mrc_fit", "rtl/mrc_fit_engine.sv"),
    ("mrc_fit", "rtl/mrc_fit_terms.sv"),
    ("mrc_fit", "rtl/mrc_fit_zpass.sv"),
    ("mrc_fit", "rtl/mrc_fit_sigma_pass.sv"),
    ("mrc_fit", "rtl/mrc_fit_average.sv"),
    ("mrc_fit", "rtl/mrc_fit_ratio.sv"),
    ("mrc_fit", "rtl/mrc_fit_predict.sv"),
    ("mrc_fit", "rtl/mrc_div_iter.sv"),
    ("mrc_alloc", "rtl/mrc_alloc.sv"),
    ("mrc_alloc", "rtl/mrc_alloc_commit.sv"),
    ("mrc_alloc", "rtl/mrc_alloc_initqp.sv"),
    ("mrc_alloc", "rtl/mrc_alloc_budget.sv"),
    ("mrc_alloc", "rtl/mrc_alloc_split.sv"),
    ("mrc_alloc", "rtl/mrc_alloc_qp.sv"),
    ("mrc_md_lane", "rtl/mrc_md_fwd.sv"),
    ("mrc_md_lane", "rtl/mrc_md_quant.sv"),
    ("mrc_md_lane", "rtl/mrc_md_rate.sv"),
    ("mrc_md_lane", "rtl/mrc_md_inv.sv"),
    ("mrc_md_lane", "rtl/mrc_md_lane.sv"),
    ("mrc_md_port", "rtl/mrc_md_port.sv"),
    ("mrc_md_cost", "rtl/mrc_md_cost.sv"),
    ("mrc_md_regs", "rtl/mrc_md_regs.sv"),
    ("mrc_md_regs", "rtl/mrc_md_regs_stream.sv"),
    ("mrc_md_regs", "rtl/mrc_md_regs_tables.sv"),
]

# Each draw has its own seed text and units. A later draw adds a line here and
# is run with --draw, and rows already in the table are never drawn again.
DRAWS = {
    1: {"seed": "minnow-rc mutation draw 1", "control": 15, "data": 15,
        "units": ["mrc_arb", "mrc_blk", "mrc_ledger", "mrc_ctx", "mrc_regs"]},
    2: {"seed": "minnow-rc mutation draw 2", "control": 17, "data": 17,
        "units": ["mrc_fit", "mrc_alloc"]},
    3: {"seed": "minnow-rc mutation draw 3", "control": 15, "data": 15,
        "units": ["mrc_md_lane", "mrc_md_port", "mrc_md_cost", "mrc_md_regs"]},
}

COLUMNS = ["id", "draw", "unit", "file", "line", "class", "operator", "test",
           "added_test", "result", "old", "new"]

# LEXER
TOKEN_PATTERN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+ | '[01xXzZ](?![\w']) | \d[\d_]*(?:\.\d+)?)
  | (?P<tick>')
  | (?P<ident>[A-Za-z_$][\w$]*)
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|::|\+:|-:|\+\+|--|\+=|-=|~&|~\||~\^|\^~|[-+*/%<>=!~&|^?:;,.#@(){}\[\]])
""", re.VERBOSE)

KEYWORDS_NOT_LOGIC = {
    "begin", "end", "else", "endcase", "always_ff", "always_comb", "always_latch", "always",
    "generate", "endgenerate", "initial", "final", "for", "foreach", "while", "repeat",
}
KEYWORDS_DECLARATION = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "longint", "shortint", "genvar",
    "localparam", "parameter", "typedef", "input", "output", "inout", "import", "export",
    "module", "endmodule", "function", "endfunction", "task", "endtask", "package",
    "endpackage", "automatic", "struct", "enum", "signed", "unsigned",
}
OPERAND_END = {"ident", "number", "close"}

CONTROL_WORDS = {
    "valid", "ready", "state", "enable", "en", "count", "cnt", "credit", "held", "hold",
    "busy", "done", "full", "empty", "grant", "take", "push", "pop", "phase", "timer",
    "deadline", "ptr", "wait", "asked", "hit", "gate", "accept", "kill", "killed",
    "served", "known", "sel", "candidate", "issuable", "pending", "err", "error", "irq",
    "start", "flush", "gen", "open", "fire", "arrive", "load", "free", "rr", "live",
    "stall", "timeout", "closed", "wr", "rd", "we", "re", "ack", "taken", "ignored",
    "match", "stale", "retire", "armed", "last", "commit", "active", "apb",
}
CONTROL_CONSTANT = re.compile(r"^(STREAM|STATUS|PHASE|SEL|APB|STATE|ST)_[A-Z_]+$")


def lex(text):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN_PATTERN.match(text, position)
        if not match:
            raise ValueError(f"cannot lex {text[position:position + 20]!r}")
        kind = match.lastgroup
        if kind != "space":
            tokens.append((kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comments(lines):
    """Blank out comments and keep every column where it was."""
    stripped = []
    in_block = False
    for line in lines:
        out = []
        index = 0
        in_string = False
        while index < len(line):
            if in_block:
                if line.startswith("*/", index):
                    in_block = False
                    out.append("  ")
                    index += 2
                else:
                    out.append(" ")
                    index += 1
                continue
            char = line[index]
            if in_string:
                out.append(char)
                if char == "\\" and index + 1 < len(line):
                    out.append(line[index + 1])
                    index += 2
                    continue
                if char == '"':
                    in_string = False
                index += 1
                continue
            if char == '"':
                in_string = True
                out.append(char)
                index += 1
            elif line.startswith("//", index):
                out.append(" " * (len(line) - index))
                break
            elif line.startswith("/*", index):
                in_block = True
                out.append("  ")
                index += 2
            else:
                out.append(char)
                index += 1
        stripped.append("".join(out))
    return stripped


# LINE ANALYSIS
class Line:
    def __init__(self, number, text):
        self.number = number
        self.text = text
        self.tokens = []
        self.logic = False
        self.control = False
        self.sites = []


def name_is_control(name):
    words = [word for part in name.lower().split(".") for word in part.split("_")]
    return any(word in CONTROL_WORDS for word in words)


def analyse(path):
    source = path.read_text().splitlines()
    code = strip_comments(source)
    lines = [Line(number, text) for number, text in enumerate(source, start=1)]
    for line, text in zip(lines, code):
        line.tokens = [(kind, value, start, end) for kind, value, start, end in lex(text)]

    # Statement state carried across lines
    depth = 0  # parentheses, brackets and braces
    bracket_depth = 0
    region = []  # open regions: "header", "params", "instance", "typedef", "function_args"
    region_depth = []
    assigned = False
    statement = {"target": None, "condition": False, "ternary": False}
    statement_kind = None  # "logic", "declaration", "structure"
    statement_open = False

    for line in lines:
        tokens = line.tokens
        if not tokens:
            continue
        first_kind, first, _, _ = tokens[0]
        starts_statement = not statement_open and depth == 0

        # Decide what the line is before walking it
        if starts_statement:
            statement = {"target": None, "condition": False, "ternary": False}
            words = [value for kind, value, _, _ in tokens if kind == "ident"]
            if first in KEYWORDS_DECLARATION or first.endswith("_t") or first.endswith("_e"):
                statement_kind = "declaration"
            elif first == "." or first == ")" or first == "#":
                statement_kind = "structure"
            elif (first_kind == "ident" and len(tokens) > 1
                  and (tokens[1][1] == "#" or (tokens[1][0] == "ident" and len(tokens) > 2
                                               and tokens[2][1] == "("))
                  and first not in ("if", "case", "assign", "unique", "priority")):
                statement_kind = "structure"  # module instance
            elif "$error" in words or "$fatal" in words or "$display" in words:
                statement_kind = "structure"
            else:
                statement_kind = "logic"
        kind_here = statement_kind
        if region and region[-1] in ("header", "params", "typedef", "function_args"):
            kind_here = "declaration"
        if region and region[-1] == "instance":
            kind_here = "structure"

        values = [value for _, value, _, _ in tokens]
        if kind_here == "logic":
            if values[0] in ("for", "foreach") or values[0].startswith("always"):
                kind_here = "structure"
            elif "begin" in values and ":" in values and "if" in values and depth == 0 and \
                    values[values.index("begin") + 1:values.index("begin") + 2] == [":"]:
                kind_here = "structure"  # generate branch on a parameter
            elif all(value in KEYWORDS_NOT_LOGIC or value in (":", ";") or value.startswith("g_")
                     for value in values):
                kind_here = "structure"
            elif values in (["default", ":", ";"], ["default", ":"]):
                kind_here = "structure"

        # Walk the tokens
        previous_kind = None
        line_has_condition = False
        for index, (kind, value, start, end) in enumerate(tokens):
            if value in ("module",) and depth == 0:
                region.append("header")
                region_depth.append(depth)
            elif value == "typedef":
                region.append("typedef")
                region_depth.append(depth)
            elif value in ("function", "task"):
                region.append("function_args")
                region_depth.append(depth)
            elif value == "#" and index + 1 < len(tokens) and tokens[index + 1][1] == "(" \
                    and statement_kind == "structure":
                region.append("params")
                region_depth.append(depth)
            elif statement_kind == "structure" and value == "(" and depth == 0 and \
                    not (region and region[-1] in ("instance", "params")):
                region.append("instance")
                region_depth.append(depth)

            if value in ("if", "case"):
                line_has_condition = True

            site_ok = bracket_depth == 0 and kind_here == "logic"
            if value in ("(", "[", "{"):
                depth += 1
                if value == "[":
                    bracket_depth += 1
                previous_kind = "open"
            elif value in (")", "]", "}"):
                depth -= 1
                if value == "]":
                    bracket_depth -= 1
                previous_kind = "close"
                if region and depth == region_depth[-1] and region[-1] in ("params",) \
                        and value == ")":
                    region.pop()
                    region_depth.pop()
            elif kind == "op" or kind == "tick":
                if value in ("<=", "=") and depth == 0 and not assigned:
                    assigned = True
                    if statement["target"] is None:
                        target_tokens = [v for k, v, s, e in tokens[:index] if k == "ident"
                                         and v not in ("assign", "if", "else")]
                        statement["target"] = ".".join(target_tokens[-2:])
                else:
                    if value in ("==", "!=", "<", ">", "<=", ">=", "&&", "||", "!"):
                        statement["condition"] = True
                    elif value == "?":
                        statement["ternary"] = True
                    if site_ok:
                        add_site(line, tokens, index, previous_kind)
                if value == ";" and depth == 0:
                    assigned = False
                    statement_open = False
                    closes_list = index > 0 and tokens[index - 1][1] == ")"
                    if region and region_depth[-1] == 0 and (
                            region[-1] in ("typedef", "instance")
                            or (region[-1] == "header" and closes_list)):
                        region.pop()
                        region_depth.pop()
                    if region and region[-1] == "function_args":
                        region.pop()
                        region_depth.pop()
                previous_kind = "op"
            elif kind == "number":
                if site_ok:
                    add_site(line, tokens, index, previous_kind)
                previous_kind = "number"
            elif kind == "ident":
                if value in ("begin", "end", "else", "endcase", "endfunction", "endmodule"):
                    assigned = False
                    statement_open = False
                previous_kind = "ident" if value not in KEYWORDS_NOT_LOGIC else "keyword"
            else:
                previous_kind = kind
        if depth > 0 or (tokens and tokens[-1][1] not in (";",) and kind_here == "logic"
                         and tokens[-1][1] not in ("begin", "end", "endcase", ":")
                         and not (tokens[-1][1] == ")" and line_has_condition)):
            statement_open = depth > 0 or (kind_here == "logic" and assigned)
        else:
            statement_open = False

        if kind_here == "logic":
            line.logic = True
            if "if" in values:
                add_if_site(line, tokens)
            line.statement = statement
            line.header = line_has_condition
            line.constants = any(CONTROL_CONSTANT.match(value) for value in values)

    # A line is control when it holds a condition, sets a control signal or a
    # state, or belongs to a statement that computes a condition.
    for line in lines:
        if not line.logic:
            continue
        statement = line.statement
        line.control = (line.header or line.constants
                        or name_is_control(statement["target"] or "")
                        or (statement["condition"] and not statement["ternary"]))
    return lines


def add_site(line, tokens, index, previous_kind):
    kind, value, start, end = tokens[index]
    binary = previous_kind in OPERAND_END
    following = tokens[index + 1][1] if index + 1 < len(tokens) else ""
    chosen = None
    if value == "==":
        chosen = ("eq_to_ne", "!=")
    elif value == "!=":
        chosen = ("ne_to_eq", "==")
    elif value == "<" and binary:
        chosen = ("lt_to_le", "<=")
    elif value == "<=" and binary:
        chosen = ("le_to_lt", "<")
    elif value == ">" and binary:
        chosen = ("gt_to_ge", ">=")
    elif value == ">=" and binary:
        chosen = ("ge_to_gt", ">")
    elif value == "&&":
        chosen = ("land_to_lor", "||")
    elif value == "||":
        chosen = ("lor_to_land", "&&")
    elif value == "!" and following != "=":
        chosen = ("lnot_drop", "")
    elif value == "~":
        chosen = ("bnot_drop", "")
    elif value == "&" and binary:
        chosen = ("and_to_or", "|")
    elif value == "|" and binary:
        chosen = ("or_to_and", "&")
    elif value == "^" and binary:
        chosen = ("xor_to_or", "|")
    elif value == "+" and binary:
        chosen = ("add_to_sub", "-")
    elif value == "-" and binary:
        chosen = ("sub_to_add", "+")
    elif value == "<<":
        chosen = ("shl_to_shr", ">>")
    elif value == ">>":
        chosen = ("shr_to_shl", "<<")
    elif value == ">>>":
        chosen = ("ashr_to_shr", ">>")
    elif kind == "number" and value.replace(" ", "") in ("1'b0", "1'b1"):
        chosen = ("bit_flip", "1'b1" if value.endswith("0") else "1'b0")
    elif kind == "number" and value in ("'0", "'1"):
        chosen = ("fill_flip", "'1" if value == "'0" else "'0")
    if chosen:
        operator, replacement = chosen
        new = line.text[:start] + replacement + line.text[end:]
        line.sites.append((operator, start, new))


def add_if_site(line, tokens):
    for index, (kind, value, start, end) in enumerate(tokens[:-1]):
        if value != "if" or tokens[index + 1][1] != "(":
            continue
        depth = 0
        for close in range(index + 1, len(tokens)):
            if tokens[close][1] == "(":
                depth += 1
            elif tokens[close][1] == ")":
                depth -= 1
                if depth == 0:
                    open_end = tokens[index + 1][3]
                    close_start = tokens[close][2]
                    new = (line.text[:open_end] + "!(" + line.text[open_end:close_start] + ")"
                           + line.text[close_start:])
                    line.sites.append(("if_negate", tokens[index + 1][2], new))
                    break


# SEEDED SHUFFLE
def random_stream(seed, path, size=1 << 16):
    """Counter-mode SHA-256 of the seed text, as the random source of shuf."""
    blocks = []
    counter = 0
    while len(blocks) * 32 < size:
        blocks.append(hashlib.sha256(f"{seed}/{counter}".encode()).digest())
        counter += 1
    path.write_bytes(b"".join(blocks)[:size])


def shuffle(items, seed, work):
    if not items:
        return []
    source = work / ("random-" + hashlib.sha256(seed.encode()).hexdigest()[:16])
    random_stream(seed, source)
    listing = work / "items.txt"
    listing.write_text("".join(f"{index}\n" for index in range(len(items))))
    result = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                            check=True, stdout=subprocess.PIPE, text=True)
    return [items[int(word)] for word in result.stdout.split()]


def quotas(counts, total):
    """Largest-remainder split of total in proportion to counts, in a fixed order."""
    grand = sum(counts.values())
    exact = {key: total * count / grand for key, count in counts.items()}
    shares = {key: int(value) for key, value in exact.items()}
    left = total - sum(shares.values())
    order = sorted(counts, key=lambda key: (-(exact[key] - shares[key]), key))
    for key in order[:left]:
        shares[key] += 1
    return shares


# TABLE
def read_table(path):
    rows = []
    if not path.exists():
        return rows
    with path.open() as handle:
        body = [line for line in handle if line.strip() and not line.startswith("#")]
    for row in csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE):
        rows.append(row)
    return rows


def write_table(path, rows, header):
    with path.open("w") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                lineterminator="\n", escapechar=None)
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


TABLE_HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that the mutation run
# applies to a copy of rtl/ under build/mutants/, never to rtl/ itself, and
# none of them is a switch in the product. Written by dv/mutants/draw.py, then
# the test columns are filled in by hand before the first run.
"""


def main():
    parser = argparse.ArgumentParser(description="Draw lines of logic and pick a fault on each.")
    parser.add_argument("--draw", type=int, default=1)
    parser.add_argument("--list", action="store_true",
                        help="print every line of logic with its class and sites, draw nothing")
    args = parser.parse_args()

    analysed = {}
    for unit, name in UNIT_FILES:
        analysed[name] = (unit, analyse(ROOT / name))

    if args.list:
        for name, (unit, lines) in analysed.items():
            for line in lines:
                if line.logic:
                    kind = "control" if line.control else "data"
                    operators = ",".join(sorted({site[0] for site in line.sites}))
                    print(f"{name}:{line.number}\t{kind}\t{operators}\t{line.text.strip()}")
        return 0

    if args.draw not in DRAWS:
        print(f"draw {args.draw} has no seed in DRAWS", file=sys.stderr)
        return 1
    draw = DRAWS[args.draw]
    rows = read_table(TABLE)
    if any(int(row["draw"]) == args.draw for row in rows):
        print(f"draw {args.draw} is already in {TABLE.name}", file=sys.stderr)
        return 1
    taken = {(row["file"], row["old"]) for row in rows}
    files = [name for unit, name in UNIT_FILES if unit in draw["units"]]

    work = ROOT / "build" / "mutants" / "draw"
    work.mkdir(parents=True, exist_ok=True)

    # Strata of (file, class), each with its quota of the draw
    strata = {}
    for name in files:
        for line in analysed[name][1]:
            if line.logic:
                kind = "control" if line.control else "data"
                strata.setdefault((name, kind), []).append(line)
    picked = []
    for kind in ("control", "data"):
        # A file none of whose lines of the class has a fault site could never fill its
        # share, so it takes none.
        counts = {name: len(strata.get((name, kind), [])) for name in files
                  if any(line.sites for line in strata.get((name, kind), []))}
        for name, quota in quotas(counts, draw[kind]).items():
            seed = f"{draw['seed']}/{name}/{kind}"
            order = shuffle(strata[(name, kind)], seed, work)
            chosen = 0
            for line in order:
                if chosen == quota:
                    break
                if not line.sites or (name, line.text.strip()) in taken:
                    continue
                site = shuffle(line.sites, f"{seed}/{line.number}", work)[0]
                picked.append((analysed[name][0], name, line, kind, site))
                chosen += 1
            if chosen < quota:
                print(f"{name} {kind}: only {chosen} of {quota} lines have a fault site",
                      file=sys.stderr)
                return 1

    unit_order = [name for _, name in UNIT_FILES]
    picked.sort(key=lambda item: (unit_order.index(item[1]), item[2].number))
    # Ids of rows that left the table are not used again.
    number = max((int(row["id"][1:]) for row in rows), default=0)
    for unit, name, line, kind, (operator, _, new) in picked:
        number += 1
        rows.append({
            "id": f"M{number:02d}", "draw": str(args.draw), "unit": unit, "file": name,
            "line": str(line.number), "class": kind, "operator": operator, "test": "",
            "added_test": "", "result": "not run", "old": line.text.strip(),
            "new": new.strip(),
        })
    write_table(TABLE, rows, TABLE_HEADER)
    print(f"{len(picked)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
