"""Runs proofs and fails unless every task of every one of them passes.

Each proof file names its RTL sources as ../../rtl/NAME. With --rtl they are
taken from another folder instead, so the same proof can be run against a
copy of the RTL that carries a planted fault.
"""
import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

RTL_PREFIX = "../../rtl/"


def stage(proof, rtl, work):
    """Writes the proof with absolute source paths into the work folder."""
    lines = []
    section = None
    for line in proof.read_text().splitlines():
        header = re.match(r"^\[(\w+)", line)
        if header:
            section = header.group(1)
        elif section == "files" and line.strip():
            name = line.strip()
            if name.startswith(RTL_PREFIX):
                line = str((rtl / name[len(RTL_PREFIX):]).resolve())
            else:
                line = str((proof.parent / name).resolve())
        lines.append(line)
    work.mkdir(parents=True, exist_ok=True)
    staged = work / proof.name
    staged.write_text("\n".join(lines) + "\n")
    return staged


def tasks_of(proof):
    text = proof.read_text()
    match = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", text, re.M | re.S)
    if not match:
        return [None]
    return [line.split()[0] for line in match.group(1).splitlines() if line.strip()]


def run(proof, task, rtl, build, timeout):
    name = proof.stem if task is None else f"{proof.stem}_{task}"
    staged = stage(proof, rtl, pathlib.Path(build) / name)
    command = ["sby", "-f", staged.name] + ([task] if task else [])
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=staged.parent, capture_output=True, text=True,
                                timeout=timeout, check=False)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        output, code = "", None
    seconds = time.monotonic() - start
    (pathlib.Path(build) / f"{name}.log").write_text(output)
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    if code is None:
        verdict = "TIMEOUT"
    elif code == 0 and done and all(status == "PASS" for status, _ in done):
        verdict = "PASS"
    elif done:
        verdict = done[-1][0]
    else:
        verdict = "ERROR"
    kind = ", ".join(sorted(set(re.findall(r"summary: (successful proof by [\w-]+|engine_\d+ \([^)]*\) returned \w+)", output))))
    return name, verdict, seconds, kind


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("proofs", nargs="*", type=pathlib.Path)
    parser.add_argument("--rtl", type=pathlib.Path, default=pathlib.Path("rtl"))
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=240, help="seconds per task")
    parser.add_argument("--faults", type=pathlib.Path,
                        help="table of planted faults: each proof must fail on its own")
    args = parser.parse_args()

    if args.faults:
        return run_faults(args)

    jobs = [(proof, task) for proof in args.proofs for task in tasks_of(proof)]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(
            lambda job: run(job[0], job[1], args.rtl, args.build, args.timeout), jobs))

    bad = 0
    for name, verdict, seconds, kind in results:
        print(f"{verdict:8} {name:28} {seconds:6.1f} s  {kind}")
        bad += verdict != "PASS"
    return 1 if bad else 0


def run_faults(args):
    """Applies each planted fault to its own copy of the RTL and runs its proof there."""
    rows = [line.split("\t") for line in args.faults.read_text().splitlines()
            if line and not line.startswith("#")][1:]
    bad = 0
    for number, (proof, source, old, new) in enumerate(rows, 1):
        work = pathlib.Path(args.build) / f"fault{number}"
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(args.rtl, work / "rtl")
        path = work / "rtl" / pathlib.Path(source).name
        text = path.read_text()
        if text.count(old + "\n") != 1:
            print(f"ERROR    fault {number}: {source} has no single line reading as planted")
            bad += 1
            continue
        path.write_text(text.replace(old + "\n", new + "\n"))
        proof_path = args.faults.parent / proof
        results = [run(proof_path, task, work / "rtl", work, args.timeout) for task in tasks_of(proof_path)]
        failed = [name for name, verdict, _, _ in results if verdict == "FAIL"]
        for name, verdict, seconds, _ in results:
            print(f"{verdict:8} fault {number} {name:24} {seconds:6.1f} s  {source}: {new.strip()}")
        if not failed:
            bad += 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
