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
from concurrent.futures import ThreadPoolExecutor


def apply(row, rtl_copy):
    path = rtl_copy / pathlib.Path(row["file"]).name
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"]:
        raise RuntimeError(f"{row['id']}: line {row['line']} of {path.name} no longer reads as drawn")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def run_one(row, build):
    """Returns (verdict, message) for one mutant."""
    work = pathlib.Path(build) / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree("rtl", rtl_copy)
    try:
        apply(row, rtl_copy)
    except RuntimeError as err:
        return "ERROR", str(err)
    log = work / "run.log"
    with log.open("w") as out:
        result = subprocess.run(
            ["make", "--no-print-directory", row["test"], f"RTL_DIR={rtl_copy.resolve()}",
             f"BUILD={(work / 'build').resolve()}"],
            stdout=out, stderr=subprocess.STDOUT, check=False,
        )
    text = log.read_text()
    # a build error or a crash leaves no results file; that is never a kill
    if "no readable results" in text:
        return "ERROR", f"{row['id']} did not build or start, see {log}"
    if result.returncode != 0:
        return "KILLED", f"{row['id']} by {row['test']}"
    return "SURVIVED", f"{row['id']} {row['file']}:{row['line']} {row['operator']}"


def run_proof(row, build):
    """Returns (verdict, message) for a row proved equivalent: its proof must pass."""
    work = pathlib.Path(build) / "equiv"
    result = subprocess.run(
        [sys.executable, str(pathlib.Path(__file__).parent / "equiv" / "equiv.py"),
         "--build", str(work), row["id"]],
        capture_output=True, text=True, check=False,
    )
    if result.returncode == 0:
        return "PROVED", f"{row['id']} equal to the original at every output"
    return "UNPROVED", f"{row['id']}: {(result.stdout + result.stderr).strip()}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--rows", nargs="*", help="ids to run; default all rows with a test")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    chosen = [r for r in rows if r["test"] and (not args.rows or r["id"] in args.rows)]
    if not chosen:
        print("no mutant rows to run")
        return 1

    def judge(row):
        if row.get("status") == "equivalent":
            return run_proof(row, args.build)
        if row.get("status") == "waived":
            return "WAIVED", f"{row['id']}: {waivers.get(row['id'], 'no reason given')}"
        return run_one(row, args.build)

    waivers = {}
    waiver_file = pathlib.Path(__file__).parent / "waivers.tsv"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line and not line.startswith("#"):
                mutant, reason = line.split("\t", 1)
                waivers[mutant] = reason

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(judge, chosen))
    # A row whose status is "open" is a known survivor, listed in the README's known
    # issues, and a "killed" row must stay killed. Either one changing fails the run so
    # that the table is kept true; a "new" row fails unless it is killed. An
    # "equivalent" row must keep its proof, and a "waived" row needs a written reason.
    counts = {"KILLED": 0, "SURVIVED": 0, "ERROR": 0, "PROVED": 0, "UNPROVED": 0, "WAIVED": 0}
    expected_verdict = {"open": "SURVIVED", "equivalent": "PROVED", "waived": "WAIVED"}
    stale = []
    for row, (verdict, message) in zip(chosen, results):
        counts[verdict] += 1
        print(f"{verdict} {message}")
        expected = expected_verdict.get(row.get("status"), "KILLED")
        if verdict == "WAIVED" and row["id"] not in waivers:
            verdict = "ERROR"
        if verdict != expected:
            stale.append(f"{row['id']} is {verdict.lower()}, the table expects {expected.lower()}")
    print(f"mutants: {counts['KILLED']} killed, {counts['PROVED']} proved equivalent, "
          f"{counts['WAIVED']} waived, {counts['SURVIVED']} survived, "
          f"{counts['UNPROVED'] + counts['ERROR']} errors")
    if len(waivers) > 2:
        stale.append(f"{len(waivers)} rows waived, at most two may be")
    for line in stale:
        print(f"MISMATCH {line}")
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
