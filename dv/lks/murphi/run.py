import argparse
import pathlib
import re
import shutil
import subprocess
import sys
import time

MODELS = ["messages", "pipeline"]
TIME_LIMIT = 300
THREADS = 2
RUMUR_OPTIONS = ["--deadlock-detection", "stuck", "--threads", str(THREADS), "--colour", "off"]
CC_OPTIONS = ["-std=c11", "-O2", "-mcx16"]


def check(model, source, build):
    """Returns (passed, message) for one model: translate, compile, run, read the summary."""
    c_file = build / f"{model}.c"
    binary = build / model
    log = build / f"{model}.log"

    step = subprocess.run(["rumur", *RUMUR_OPTIONS, "--output", str(c_file), str(source)],
                          capture_output=True, text=True)
    if step.returncode != 0:
        return False, f"rumur failed:\n{step.stderr.strip()}"

    step = subprocess.run(["cc", *CC_OPTIONS, "-o", str(binary), str(c_file), "-lpthread"],
                          capture_output=True, text=True)
    if step.returncode != 0:
        return False, f"compile failed:\n{step.stderr.strip()}"

    started = time.monotonic()
    try:
        step = subprocess.run([str(binary)], capture_output=True, text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired as expired:
        log.write_text(expired.stdout.decode() if expired.stdout else "")
        return False, f"ran past {TIME_LIMIT} s"
    seconds = time.monotonic() - started
    log.write_text(step.stdout + step.stderr)

    explored = re.search(r"(\d+) states, (\d+) rules fired", step.stdout)
    clean = re.search(r"^\s*No error found\.", step.stdout, re.MULTILINE)
    if step.returncode != 0 or not clean or not explored:
        failure = re.search(r"error trace for the error:\s*\n\s*\n\s*(.+)", step.stdout) or re.search(
            r"(liveness property .* violated)", step.stdout)
        reason = failure.group(1).strip() if failure else f"exit code {step.returncode}, no summary"
        return False, f"{reason} (trace in {log})"
    return True, f"{explored.group(1)} states, {explored.group(2)} rules fired, {seconds:.1f} s"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("models", nargs="*", default=MODELS)
    args = parser.parse_args()

    for tool in ("rumur", "cc"):
        if shutil.which(tool) is None:
            print(f"FAIL {tool} is not installed")
            return 1

    here = pathlib.Path(__file__).resolve().parent
    args.build.mkdir(parents=True, exist_ok=True)
    failed = 0
    for model in args.models:
        source = here / f"{model}.m"
        if not source.is_file():
            print(f"FAIL {model}: no model {source.name}")
            failed += 1
            continue
        passed, message = check(model, source, args.build.resolve())
        print(f"{'PASS' if passed else 'FAIL'} {model}: {message}", flush=True)
        failed += not passed
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
