#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

usage: draw_mutants.py TABLE COUNT UNIT=FILE[+FILE..]:TEST ...

Lines are drawn with shuf (fixed random source) from the named units' files,
half from control logic and half from data logic, and each line gets the first
operator of the fixed list, in a seeded order, that applies to it. Rows are
appended to TABLE; rows already in it are kept and their lines are not drawn
again.
"""
import os
import random
import re
import subprocess
import sys

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL = re.compile(r"valid|ready|state|count|_cnt|enable|_en\b|last|first|full|empty|done|busy|ptr|head|tail|pending|halt|idle|stop|wait|fire|cancel|rel_|alloc|free")
SKIP = re.compile(r"^\s*(//|for\s*\(|input|output|wire|reg|parameter|localparam|module|endmodule|`|end\b|begin\b|\)|\(|case|endcase|default|always|assign\s*$|else\s*$|else begin)")


def candidate(line):
    body = line.split("//")[0]
    if not body.strip() or SKIP.match(body):
        return False
    return any(old in body for old, _ in OPERATORS)


def shuffled(items, seed_file):
    data = "\n".join(items) + "\n"
    out = subprocess.run(["shuf", "--random-source=" + seed_file],
                         input=data, capture_output=True, text=True, check=True).stdout
    return [x for x in out.split("\n") if x]


def main():
    table, count = sys.argv[1], int(sys.argv[2])
    units = []
    for spec in sys.argv[3:]:
        name, rest = spec.split("=", 1)
        files, test = rest.rsplit(":", 1)
        units.append((name, files.split("+"), test))

    rows = []
    if os.path.exists(table):
        with open(table) as handle:
            rows = [l.rstrip("\n").split("\t") for l in handle if l.strip() and not l.startswith("#")]
    taken = {(r[2], r[3]) for r in rows}
    next_id = len(rows) + 1

    pools = {"control": [], "data": []}
    for name, files, test in units:
        for path in files:
            with open(path) as handle:
                for number, line in enumerate(handle, 1):
                    if (path, str(number)) in taken or not candidate(line):
                        continue
                    kind = "control" if CONTROL.search(line) else "data"
                    pools[kind].append(f"{name}\t{path}\t{number}\t{test}")

    rng = random.Random(20261220)
    added = []
    for kind in ("control", "data"):
        want = count // 2 if kind == "control" else count - count // 2
        for entry in shuffled(pools[kind], os.path.join(os.path.dirname(os.path.abspath(__file__)), "draw_mutants.py")):
            if want == 0:
                break
            name, path, number, test = entry.split("\t")
            with open(path) as handle:
                text = handle.readlines()[int(number) - 1].rstrip("\n")
            order = OPERATORS[:]
            rng.shuffle(order)
            for old, new in order:
                if old in text.split("//")[0]:
                    mutated = text.replace(old, new, 1)
                    added.append([f"M{next_id:02d}", name, path, number, kind, text.strip(), mutated.strip(), test])
                    next_id += 1
                    want -= 1
                    break

    with open(table, "a") as handle:
        if not rows:
            handle.write("# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n")
            handle.write("# id\tunit\tfile\tline\tkind\told\tnew\ttest\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"added {len(added)} rows to {table}")


if __name__ == "__main__":
    main()
