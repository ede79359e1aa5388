"""Applies each mutant of the table to a copy of the RTL and runs its test.

A mutant is killed when its test fails on a run that built and started. A
build error counts as an error, never as a kill.
"""
import argparse
import csv
import pathlib
import shutil
import subprocess
import sys


def apply(row, rtl_copy):
    path = rtl_copy / pathlib.Path(row["file"]).name
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"]:
        raise RuntimeError(f"{row['id']}: line {row['line']} of {path.name} no longer reads as drawn")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--rows", nargs="*", help="ids to run; default all rows with a test")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    chosen = [r for r in rows if r["test"] and (not args.rows or r["id"] in args.rows)]
    if not chosen:
        print("no mutant rows to run")
        return 1

    killed = survived = errors = 0
    for row in chosen:
        work = pathlib.Path(args.build) / row["id"]
        shutil.rmtree(work, ignore_errors=True)
        rtl_copy = work / "rtl"
        shutil.copytree("rtl", rtl_copy)
        try:
            apply(row, rtl_copy)
        except RuntimeError as err:
            print(f"ERROR {err}")
            errors += 1
            continue
        log = work / "run.log"
        with log.open("w") as out:
            result = subprocess.run(
                ["make", "--no-print-directory", row["test"], f"RTL_DIR={rtl_copy.resolve()}",
                 f"BUILD={(work / 'build').resolve()}"],
                stdout=out, stderr=subprocess.STDOUT, check=False,
            )
        text = log.read_text()
        if "no readable results" in text or "Error 2" in text and " passed, " not in text:
            print(f"ERROR {row['id']} did not build or start, see {log}")
            errors += 1
        elif result.returncode != 0:
            print(f"KILLED {row['id']} by {row['test']}")
            killed += 1
        else:
            print(f"SURVIVED {row['id']} {row['file']}:{row['line']} {row['operator']}")
            survived += 1
    print(f"mutants: {killed} killed, {survived} survived, {errors} errors")
    return 0 if survived == 0 and errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
