"""Applies each mutant of the table to a copy of the RTL and runs its test.

A row's test is a make target, or a target and one test case of it
(test-unit-lsu:test_faults). A mutant is killed when that test fails on a run
that built and started, with a failed case, the named one when there is one.
A failed assertion of a bound checker kills it too when the row names no case.
A build error, a run past the time limit and a failed run without either are
errors, never kills.
"""
import argparse
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

MAX_WAIVED = 2


def find_line(row, lines):
    """Index of the row's line: its recorded number, or else the one line that reads as drawn."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]
    where = "is gone" if not matches else f"is found {len(matches)} times"
    raise RuntimeError(f"{row['id']}: the drawn line of {pathlib.Path(row['file']).name} {where}")


def apply(row, rtl_copy):
    """Changes the row's line in a copy of rtl/, in which its file keeps its folder (lks/ and the like)."""
    path = rtl_copy / pathlib.Path(row["file"]).relative_to("rtl")
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(row, lines)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def run_one(row, build, test, timeout):
    """Returns (verdict, message) for one mutant against one test target, and prints it."""
    started = time.monotonic()
    verdict, message = run_target(row, build, test, timeout)
    print(f"{verdict} {message} [{time.monotonic() - started:.0f} s]", flush=True)
    return verdict, message


def run_target(row, build, test, timeout):
    # a test may name one case of its module (target:case), which is then the only one run
    target, _, case = test.partition(":")
    env = dict(os.environ)
    env.pop("COCOTB_TEST_FILTER", None)
    if case:
        env["COCOTB_TEST_FILTER"] = rf"(^|\.){re.escape(case)}$"
    work = pathlib.Path(build) / row["id"] / target
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree("rtl", rtl_copy)
    try:
        line = apply(row, rtl_copy)
    except RuntimeError as err:
        return "ERROR", str(err)
    moved = "" if str(line) == row["line"] else f" (its line is now {line})"
    log = work / "run.log"
    with log.open("w") as out:
        process = subprocess.Popen(
            # BUILD stays relative, since make files put $(CURDIR) in front of it
            ["make", "--no-print-directory", target, f"RTL_DIR={rtl_copy.resolve()}",
             f"BUILD={os.path.relpath(work / 'build')}"],
            stdout=out, stderr=subprocess.STDOUT, start_new_session=True, env=env,
        )
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # the whole group, so that no simulator outlives its row
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "ERROR", f"{row['id']} ran past {timeout} s under {test}, see {log}"
    text = log.read_text()
    # a build error or a crash leaves no results file; that is never a kill
    if "no readable results" in text:
        return "ERROR", f"{row['id']} did not build or start under {test}, see {log}"
    # a kill needs a failed test, and the named case when there is one
    failed = re.findall(r"^FAIL (\S+)", text, re.M)
    if returncode != 0 and case and not any(name.split(".")[-1] == case for name in failed):
        return "ERROR", f"{row['id']}: {case} did not fail under {target}, see {log}"
    # a concurrent assertion of a bound checker fails the run after every case passed
    checker = re.search(r"\bdv/\S*checkers/(\w+\.sv:\d+):", text)
    if returncode != 0 and not failed and not case and checker:
        return "KILLED", f"{row['id']} by {test}, assertion at {checker.group(1)}{moved}"
    if returncode != 0 and not failed:
        return "ERROR", f"{row['id']} failed under {test} with no failed test, see {log}"
    if returncode != 0:
        return "KILLED", f"{row['id']} by {test}{moved}"
    return "SURVIVED", f"{row['id']} {row['file']}:{line} {row['operator']} under {test}"


# seconds per step of an equivalence proof; the larger units take several minutes when
# the machine runs the other checks beside them
PROOF_TIMEOUT = 1500


def run_proof(row, build, table):
    """Returns (verdict, message) for a row proved equivalent: its proof must pass."""
    work = pathlib.Path(build) / "equiv"
    result = subprocess.run(
        [sys.executable, str(pathlib.Path(__file__).parent / "equiv" / "equiv.py"),
         "--table", table, "--proofs", str(proofs_of(table)),
         "--build", str(work), "--timeout", str(PROOF_TIMEOUT), row["id"]],
        capture_output=True, text=True, check=False,
    )
    if result.returncode == 0:
        return "PROVED", f"{row['id']} equal to the original at every output"
    return "UNPROVED", f"{row['id']}: {(result.stdout + result.stderr).strip()}"


def proofs_of(table):
    """The equivalence proofs of a table: equiv/proofs.tsv beside it."""
    return pathlib.Path(table).parent / "equiv" / "proofs.tsv"


def select(rows, wanted):
    """Rows named by id or by a range such as M31-M90; all rows when none is named."""
    if not wanted:
        return list(rows)
    names = set()
    for item in wanted:
        first, _, last = item.partition("-")
        low, high = int(first[1:]), int((last or first)[1:])
        names.update(f"M{number:02d}" for number in range(low, high + 1))
    return [row for row in rows if row["id"] in names]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", "-j", type=int, default=4)
    parser.add_argument("--rows", nargs="*", help="ids or ranges (M31-M90) to run; default every row")
    parser.add_argument("--test", help="run this target instead of each row's test, and only report")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per row; running past it is an error")
    args = parser.parse_args()

    with open(args.table) as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    chosen = [r for r in select(rows, args.rows) if r["test"]]
    if not chosen:
        print("no mutant rows to run")
        return 1

    if args.test:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(lambda row: run_one(row, args.build, args.test, args.timeout), chosen))
        return 1 if any(verdict == "ERROR" for verdict, _ in results) else 0

    def judge(row):
        if row.get("status") == "waived":
            verdict, message = "WAIVED", f"{row['id']}: {waivers.get(row['id'], 'no reason given')}"
        elif row.get("status") == "equivalent":
            verdict, message = run_proof(row, args.build, args.table)
        else:
            return run_one(row, args.build, row["test"], args.timeout)
        print(f"{verdict} {message}", flush=True)
        return verdict, message

    waivers = {}
    waiver_file = pathlib.Path(args.table).parent / "waivers.tsv"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line and not line.startswith("#"):
                mutant, reason = line.split("\t", 1)
                waivers[mutant] = reason

    started = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(judge, chosen))
    elapsed = time.monotonic() - started
    # A row whose status is "open" is a known survivor, listed in the README's known
    # issues, and a "killed" row must stay killed. Either one changing fails the run so
    # that the table is kept true; a "new" row fails unless it is killed. An
    # "equivalent" row must keep its proof, and a "waived" row needs a written reason.
    counts = {"KILLED": 0, "SURVIVED": 0, "ERROR": 0, "PROVED": 0, "UNPROVED": 0, "WAIVED": 0}
    expected_verdict = {"open": "SURVIVED", "equivalent": "PROVED", "waived": "WAIVED"}
    stale = []
    for row, (verdict, message) in zip(chosen, results):
        counts[verdict] += 1
        expected = expected_verdict.get(row.get("status"), "KILLED")
        if verdict == "WAIVED" and row["id"] not in waivers:
            verdict = "ERROR"
        if verdict != expected:
            stale.append(f"{row['id']} is {verdict.lower()}, the table expects {expected.lower()}")
    print(f"mutants: {counts['KILLED']} killed, {counts['PROVED']} proved equivalent, "
          f"{counts['WAIVED']} waived, {counts['SURVIVED']} survived, "
          f"{counts['UNPROVED'] + counts['ERROR']} errors, {len(chosen)} rows in {elapsed:.0f} s "
          f"on {args.jobs} jobs")
    if len(waivers) > MAX_WAIVED:
        stale.append(f"{len(waivers)} rows waived, at most {MAX_WAIVED} may be")
    for line in stale:
        print(f"MISMATCH {line}")
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
