#!/usr/bin/env python3
"""Draw mutant lines once with shuf and append them to the mutant table."""
import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n"

# Fault operators, tried in this order starting at a row-dependent offset
OPERATORS = [
    ("add-to-sub", r"(?<=\S) \+ (?=\S)", " - "),
    ("sub-to-add", r"(?<=[\w)\]]) - (?=\S)", " + "),
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("arith-to-logic-shift", r">>>", ">>"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("negate-if", r"\bif \((.*)\)", r"if (!(\1))"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|count|enable|freeze|mode|ready|select|slip|restart|force|snap)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|input|output|logic|typedef|assert|for \(|\)|\(|end|begin|`)")


def candidates(files, control_unit):
    lines = {"control": [], "datapath": []}
    for path in files:
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            body = text.split("//")[0].rstrip()
            if not body.strip() or SKIP.match(body):
                continue
            if not any(re.search(pattern, body) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if control_unit or CONTROL.search(body) else "datapath"
            lines[kind].append(f"{path}:{number}")
    return lines


def shuf(items, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutants" / "seed.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def line_text(entry):
    path, number = entry.rsplit(":", 1)
    return (ROOT / path).read_text().splitlines()[int(number) - 1].strip()


def mutate(text, offset):
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(offset + step) % len(OPERATORS)]
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", required=True, help="unit=test:file,file;unit=test:file")
    parser.add_argument("--control-units", default="", help="units that hold control logic only")
    args = parser.parse_args()

    units = {}
    for spec in args.units.split(";"):
        unit, rest = spec.split("=")
        test, files = rest.split(":")
        units[unit] = (test, files.split(","))

    pool = {"control": [], "datapath": []}
    owner = {}
    for unit, (_, files) in units.items():
        for kind, found in candidates(files, unit in args.control_units.split(",")).items():
            pool[kind] += found
            owner.update({entry: unit for entry in found})

    # Ids are never reused, and a line already in the table is not drawn again
    rows = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    next_id = max((int(row.split("\t")[0][1:]) for row in rows), default=0) + 1
    taken = {(row.split("\t")[2], row.split("\t")[6]) for row in rows}
    for kind in pool:
        pool[kind] = [entry for entry in pool[kind] if (entry.rsplit(":", 1)[0], line_text(entry)) not in taken]
    drawn = shuf(pool["control"], args.count // 2, args.seed + "-control")
    drawn += shuf(pool["datapath"], args.count - args.count // 2, args.seed + "-datapath")
    with TABLE.open("a") as table:
        if not rows:
            table.write(HEADER)
        for entry in drawn:
            path, number = entry.rsplit(":", 1)
            text = (ROOT / path).read_text().splitlines()[int(number) - 1]
            name, new_text = mutate(text, next_id)
            kind = "control" if entry in pool["control"] else "datapath"
            unit = owner[entry]
            table.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{name}\t"
                        f"{text.strip()}\t{new_text.strip()}\t{units[unit][0]}\n")
            next_id += 1


if __name__ == "__main__":
    main()
