"""Draws one-line RTL faults and appends them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control
files and half from datapath files, and each line gets the first operator of
a fixed list that applies to it. Rows already in the table are kept, so a
later draw only adds rows.
"""
import argparse
import csv
import pathlib
import re
import subprocess
import sys

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("lt-to-ge", r"(?<![<=])<(?![<=])", ">="),
    ("ge-to-lt", r">=", "<"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-xnor", r"\^(?!~)", "~^"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?!\^)", ""),
]

HEADER = ("# Deliberate test bugs. Each row is one fault that dv/mutants/run.py applies to a copy "
          "of the RTL, never to the product, and runs against its test.\n")

# unit test that each file's mutants run against first
TESTS = [
    ("rgv_secded_", "test-unit-secded"),
    ("rgv_vrf", "test-unit-vrf"),
    ("rgv_sb", "test-unit-sb"),
    ("rgv_cmt", "test-unit-cmt"),
    ("rgv_undo", "test-unit-cmt"),
    ("rgv_alu", "test-unit-alu"),
    ("rgv_stop", "test-unit-alu"),
    ("rgv_mul", "test-unit-mul"),
    ("rgv_rdp", "test-unit-rdp"),
    ("rgv_lsu", "test-unit-lsu"),
    ("rgv_i", "test-unit-issue"),
]


def test_for(path):
    name = pathlib.Path(path).name
    for prefix, target in TESTS:
        if name.startswith(prefix):
            return target
    raise ValueError(f"no unit test for {path}")


SKIP = re.compile(r"^\s*(//|localparam|parameter|input|output|wire\s|reg\s|module|endmodule|`|\)|\(|genvar|end\b|begin\b|else\s*$|default|$)")


def candidate_lines(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        if SKIP.match(code) or not code.strip():
            continue
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            rows.append(f"{path}:{number}")
    return rows


def shuffled(items, seed):
    proc = subprocess.run(
        ["bash", "-c", 'shuf --random-source=<(yes "$0") -', seed],
        input="\n".join(items).encode(),
        capture_output=True,
        check=True,
    )
    return proc.stdout.decode().split()


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return name, new + sep + comment
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--control", nargs="+", required=True)
    parser.add_argument("--datapath", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True, help="rows to add per pool")
    parser.add_argument("--seed", required=True)
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = []
    if table.exists():
        with table.open() as handle:
            rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    for pool_name, files in (("control", args.control), ("datapath", args.datapath)):
        pool = [c for f in files for c in candidate_lines(pathlib.Path(f))]
        added = 0
        for place in shuffled(pool, f"{args.seed}-{pool_name}"):
            if added == args.count:
                break
            file_name, line = place.rsplit(":", 1)
            if (file_name, line) in taken:
                continue
            old = pathlib.Path(file_name).read_text().splitlines()[int(line) - 1]
            operator, new = mutate(old)
            if operator is None:
                continue
            rows.append({
                "id": f"M{next_id:02d}", "kind": pool_name, "file": file_name, "line": line,
                "operator": operator, "old": old.strip(), "new": new.strip(), "test": test_for(file_name),
                "status": "new",
            })
            taken.add((file_name, line))
            next_id += 1
            added += 1
        if added < args.count:
            print(f"only {added} lines in the {pool_name} pool", file=sys.stderr)
            return 1

    with table.open("w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=list(rows[0].keys()), delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
