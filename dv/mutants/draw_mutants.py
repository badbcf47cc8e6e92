#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to mutants.tsv.

draw_mutants.py UNIT [SEED]               first draw of a unit, its share of rows
draw_mutants.py --add UNIT KIND [SEED]    one more row of KIND for a unit with rows
draw_mutants.py --checker FILE [SEED]     one row in a bound checker module
draw_mutants.py --file FILE KIND [SEED]   one more row of KIND in one RTL file of a unit with rows
"""

import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\tnote\n"

# Share of the 30 faults per unit folder, by planned size
SHARE = {
    "common": 2, "slice_port": 3, "pio_voter": 4, "read_cmp": 2, "buf": 2, "replicator": 3,
    "rdv_irq": 1, "membership": 1, "fabric_tx": 5, "fabric_rx": 2, "rx_accept": 2,
    "access_table": 1, "selfcheck": 1, "csr": 1,
}

# Fixed operator lists, tried in order on the drawn line
CONTROL_OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"), (r"(?<![<>=!])<(?![<=])", "<="),
    (r"if \(", "if (!("), (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
]
DATA_OPERATORS = [
    (r"(?<![+])\+(?![+:])", "-"), (r"(?<![-])-(?![-:>])", "+"), (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|=-])", "&"), (r"\^", "&"), (r"~", ""), (r"\[0\]", "[1]"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
]
CONTROL_LINE = re.compile(r"\b(if|case|unique|priority)\b|\?|==|!=|&&|\|\||valid|ready|state")
CODE_LINE = re.compile(r"(<=|=|\bif\b)")
SKIP_LINE = re.compile(r"^\s*(//|import|module|localparam|parameter|typedef|logic|input|output|"
                       r"end|begin|assert|assume|cover|default|\)|\(|`)")


def candidates(unit, kind, only=None):
    folder = os.path.join(ROOT, "rtl", unit)
    found = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv") or name.endswith(("_checker.sv", "_bind.sv")):
            continue
        if only is not None and name != only:
            continue
        path = os.path.join("rtl", unit, name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if SKIP_LINE.match(text) or not CODE_LINE.search(text) or "$" in text:
                    continue
                is_control = bool(CONTROL_LINE.search(text))
                if is_control == (kind == "control"):
                    found.append(f"{path}:{number}")
    return found


CHECKER_SKIP = re.compile(r"^\s*(//|import|module|endmodule|function|endfunction|input|output|`|"
                          r"localparam|parameter|typedef|logic|int|genvar|"
                          r"\)\s*;?\s*$|\(\s*$|[a-z_0-9]+ :\s*$)")
STRING = re.compile(r'"(?:[^"\\]|\\.)*"')


def checker_candidates(path, kind):
    """Lines of a checker that hold part of a property or its helpers."""
    found = []
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or CHECKER_SKIP.match(text):
                continue
            is_control = bool(CONTROL_LINE.search(text.partition("//")[0]))
            if is_control == (kind == "control"):
                found.append(f"{path}:{number}")
    return found


def mutate(text, kind):
    operators = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    code, _, comment = text.partition("//")
    # Match operators outside string literals, so a message is never the fault
    masked = STRING.sub(lambda found: '"' + " " * (len(found.group()) - 2) + '"', code)
    for pattern, replacement in operators:
        match = re.search(pattern, masked)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            if pattern == r"if \(":
                close = new.rfind(")")
                new = new[:close] + ")" + new[close:]
            return new.rstrip() + ((" //" + comment.rstrip()) if comment else "")
    return None


def default_test(unit, path):
    """Pick the unit's first passing test whose testbench names the mutated module."""
    module = os.path.splitext(os.path.basename(path))[0]
    first = None
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) < 6 or words[4] != "pass":
                continue
            lists = [w for w in words[5:] if f"dv/unit/{unit}/" in w and w.endswith(".f")]
            if not lists:
                continue
            first = first or words[0]
            bench = os.path.join(ROOT, lists[0][:-2] + ".sv")
            if os.path.exists(bench) and module in open(bench).read():
                return words[0]
    if first is None:
        sys.exit(f"no passing unit test registered for {unit}")
    return first


def load_rows():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [line.rstrip("\n").split("\t") for line in handle][1:]


def shuffled(pool, tag):
    """Order the pool by shuf, seeded from a file of the repeated tag."""
    random_file = os.path.join(ROOT, "build", f"shuf-{tag.replace('/', '_')}")
    os.makedirs(os.path.dirname(random_file), exist_ok=True)
    with open(random_file, "wb") as handle:
        handle.write(tag.encode() * 4096)
    return subprocess.run(["shuf", f"--random-source={random_file}"], input="\n".join(pool),
                          capture_output=True, text=True, check=True).stdout.split()


def pick(pool, tag, kind, taken):
    """First line in shuf order that is not taken and takes an operator of its kind."""
    for place in shuffled(pool, tag):
        path, number = place.rsplit(":", 1)
        if (path, number) in taken:
            continue
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        new = mutate(text, kind)
        if new is not None and new != text:
            return (path, number, kind, text, new)
    return None


def append(drawn, unit, next_id, test_for):
    fresh = not os.path.exists(TABLE) or os.path.getsize(TABLE) == 0
    with open(TABLE, "a") as handle:
        if fresh:
            handle.write(HEADER)
        for path, number, kind, text, new in drawn:
            test = test_for(path)
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{text}\t{new}\t{test}\t\n")
            print(f"M{next_id:02d} {kind:7} {path}:{number} by {test}")
            next_id += 1


def draw_unit(unit, seed, rows, next_id):
    if any(row[1] == unit for row in rows):
        sys.exit(f"{unit} already has rows; use --add for more")
    drawn = []
    first_control = next_id % 2
    for index in range(SHARE[unit]):
        kind = "control" if (index + first_control) % 2 else "data"
        taken = {(d[0], d[1]) for d in drawn}
        row = pick(candidates(unit, kind), f"{seed}-{unit}-{index}", kind, taken)
        if row is None:
            sys.exit(f"no {kind} line in {unit} takes an operator")
        drawn.append(row)
    append(drawn, unit, next_id, lambda path: default_test(unit, path))


def draw_more(unit, kind, seed, rows, next_id):
    """One more row for a unit; the tag counts the unit's rows, so each draw is new."""
    if kind not in ("control", "data"):
        sys.exit("kind is control or data")
    own = [row for row in rows if row[1] == unit and not row[2].endswith("_checker.sv")]
    taken = {(row[2], row[3]) for row in rows}
    row = pick(candidates(unit, kind), f"{seed}-{unit}-{len(own)}", kind, taken)
    if row is None:
        sys.exit(f"no {kind} line in {unit} takes an operator")
    append([row], unit, next_id, lambda path: default_test(unit, path))


def draw_in_file(path, kind, seed, rows, next_id):
    """One more row in one RTL file; the tag counts the file's rows, so each draw is new."""
    if kind not in ("control", "data"):
        sys.exit("kind is control or data")
    path = os.path.relpath(os.path.join(ROOT, path), ROOT)
    unit = path.split(os.sep)[1]
    if path.endswith(("_checker.sv", "_bind.sv")) or not os.path.exists(os.path.join(ROOT, path)):
        sys.exit(f"{path} is not an RTL file of a unit")
    if not any(row[1] == unit for row in rows):
        sys.exit(f"{unit} has no rows yet; draw the unit first")
    own = [row for row in rows if row[2] == path]
    taken = {(row[2], row[3]) for row in rows}
    row = pick(candidates(unit, kind, os.path.basename(path)), f"{seed}-{path}-{len(own)}", kind,
               taken)
    if row is None:
        sys.exit(f"no {kind} line in {path} takes an operator")
    append([row], unit, next_id, lambda _: default_test(unit, path))


def draw_checker(path, seed, rows, next_id):
    """One row in a checker; its kind alternates with the row number, as in a unit draw."""
    path = os.path.relpath(os.path.join(ROOT, path), ROOT)
    unit = path.split(os.sep)[1]
    if not path.endswith("_checker.sv") or not os.path.exists(os.path.join(ROOT, path)):
        sys.exit(f"{path} is not a checker module")
    if any(row[2] == path for row in rows):
        sys.exit(f"{path} already has a row")
    taken = {(row[2], row[3]) for row in rows}
    first = "control" if next_id % 2 else "data"
    for kind in (first, "data" if first == "control" else "control"):
        row = pick(checker_candidates(path, kind), f"{seed}-{path}", kind, taken)
        if row is not None:
            break
    else:
        sys.exit(f"no line in {path} takes an operator")
    checked = re.sub(r"(_proof)?_checker", "", path)
    append([row], unit, next_id, lambda _: default_test(unit, checked))


def main():
    args = sys.argv[1:]
    rows = load_rows()
    next_id = max([int(row[0][1:]) for row in rows] or [0]) + 1
    if args and args[0] == "--add":
        draw_more(args[1], args[2], args[3] if len(args) > 3 else "qtm", rows, next_id)
    elif args and args[0] == "--file":
        draw_in_file(args[1], args[2], args[3] if len(args) > 3 else "qtm", rows, next_id)
    elif args and args[0] == "--checker":
        draw_checker(args[1], args[2] if len(args) > 2 else "qtm", rows, next_id)
    else:
        draw_unit(args[0], args[1] if len(args) > 1 else "qtm", rows, next_id)


if __name__ == "__main__":
    main()
