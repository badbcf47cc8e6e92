#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to mutants.tsv."""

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
    (r"(?<![|])\|(?![|])", "&"), (r"\^", "&"), (r"~", ""), (r"\[0\]", "[1]"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
]
CONTROL_LINE = re.compile(r"\b(if|case|unique|priority)\b|\?|==|!=|&&|\|\||valid|ready|state")
CODE_LINE = re.compile(r"(<=|=|\bif\b)")
SKIP_LINE = re.compile(r"^\s*(//|import|module|localparam|parameter|typedef|logic|input|output|"
                       r"end|begin|assert|assume|cover|default|\)|\(|`)")


def candidates(unit, kind):
    folder = os.path.join(ROOT, "rtl", unit)
    found = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv") or name.endswith(("_checker.sv", "_bind.sv")):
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


def mutate(text, kind):
    operators = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
    code, _, comment = text.partition("//")
    for pattern, replacement in operators:
        match = re.search(pattern, code)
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


def main():
    unit = sys.argv[1]
    seed = sys.argv[2] if len(sys.argv) > 2 else "qtm"
    share = SHARE[unit]
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle][1:]
    if any(row[1] == unit for row in rows):
        sys.exit(f"{unit} already has rows; later draws only add rows by hand")
    next_id = max([int(row[0][1:]) for row in rows] or [0]) + 1
    drawn = []
    first_control = next_id % 2
    for index in range(share):
        kind = "control" if (index + first_control) % 2 else "data"
        pool = candidates(unit, kind)
        random_file = os.path.join(ROOT, "build", f"shuf-{unit}-{index}")
        os.makedirs(os.path.dirname(random_file), exist_ok=True)
        with open(random_file, "wb") as handle:
            handle.write((f"{seed}-{unit}-{index}" * 4096).encode())
        order = subprocess.run(["shuf", f"--random-source={random_file}"], input="\n".join(pool),
                               capture_output=True, text=True, check=True).stdout.split()
        for place in order:
            path, number = place.rsplit(":", 1)
            if any(d[0] == path and d[1] == number for d in drawn):
                continue
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.readlines()[int(number) - 1].rstrip("\n")
            new = mutate(text, kind)
            if new is not None and new != text:
                drawn.append((path, number, kind, text, new))
                break
        else:
            sys.exit(f"no {kind} line in {unit} takes an operator")
    fresh = not os.path.exists(TABLE) or os.path.getsize(TABLE) == 0
    with open(TABLE, "a") as handle:
        if fresh:
            handle.write(HEADER)
        for path, number, kind, text, new in drawn:
            test = default_test(unit, path)
            handle.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{text}\t{new}\t{test}\t\n")
            print(f"M{next_id:02d} {kind:7} {path}:{number}")
            next_id += 1


if __name__ == "__main__":
    main()
