#!/usr/bin/env python3
import argparse
import re
import subprocess

from run import COLUMNS, ROOT, TABLE, read_rows

# a row's fault is the first of these that fits its line, from its id on
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(
    r"\b(if|case|else)\b|valid|ready|state|enable|pending|armed|busy|_en\b|flag|"
    r"last|error|ack|drop|full|empty|hold|start|stop")
SKIP = re.compile(
    r"^\s*(//|`|input\b|output\b|inout\b|wire\b|reg\b|localparam\b|parameter\b|"
    r"module\b|endmodule|end\b|begin\b|default\b|genvar\b|integer\b|\)|\(|assert|"
    r"property|endproperty|bind\b)")


def candidates(files):
    rows = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if not text.strip() or SKIP.match(text):
                continue
            if not any(old in text for old, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            rows.append((path, number, text, kind))
    return rows


def shuffled(rows, seed):
    listing = "\n".join(f"{i}" for i in range(len(rows))) + "\n"
    source = subprocess.run(
        ["bash", "-c", "shuf --random-source=<(openssl enc -aes-256-ctr -pbkdf2 -nosalt "
         f"-pass pass:{seed} </dev/zero 2>/dev/null)"],
        input=listing, capture_output=True, text=True, check=True).stdout
    return [rows[int(i)] for i in source.split()]


def mutate(text, start):
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        if old in text:
            return text.replace(old, new, 1)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("share", type=int)
    parser.add_argument("test")
    parser.add_argument("files", nargs="+")
    parser.add_argument("--seed", default="2026")
    parser.add_argument("--replace", action="store_true",
                        help="add rows for a unit whose drawn lines are gone")
    parser.add_argument("--kind", choices=("both", "control", "data"), default="both",
                        help="kind of the replacement rows, to keep the table half control")
    args = parser.parse_args()

    table = read_rows() if TABLE.exists() else []
    if any(row["unit"] == args.unit for row in table) and not args.replace:
        raise SystemExit(f"{args.unit} already has rows; draws only add units")

    taken = {(row["file"], row["old"]) for row in table}
    pool = [r for r in candidates([ROOT / f for f in args.files])
            if (str(r[0].relative_to(ROOT)), r[2].strip()) not in taken]
    control = shuffled([r for r in pool if r[3] == "control"], args.seed)
    data = shuffled([r for r in pool if r[3] == "data"], args.seed)
    wanted_control = {"both": (args.share + 1) // 2, "control": args.share,
                      "data": 0}[args.kind]
    picked = control[:wanted_control] + data[:args.share - wanted_control]
    if len(picked) < args.share:
        raise SystemExit(f"{args.unit}: only {len(picked)} candidate lines")

    next_id = 1 + max([int(r["id"]) for r in table] or [0])
    for path, number, text, kind in picked:
        new = mutate(text, next_id)
        table.append({
            "id": str(next_id), "unit": args.unit,
            "file": str(path.relative_to(ROOT)), "line": str(number), "kind": kind,
            "old": text.strip(), "new": new.strip(), "test": args.test, "waiver": "-"})
        next_id += 1

    with TABLE.open("w") as out:
        out.write("\t".join(COLUMNS) + "\n")
        for row in table:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")


if __name__ == "__main__":
    main()
