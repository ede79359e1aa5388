import argparse
import subprocess
import sys
from pathlib import Path

REPOSITORY = Path(__file__).resolve().parents[3]
CASES = REPOSITORY / "dv" / "lks" / "tests" / "cases"
DEFAULT_BUILD = REPOSITORY / "build" / "lks-cases"
COMPILER = "riscv64-unknown-elf-gcc"
FLAGS = ["-march=rv32im_zicsr_zifencei", "-mabi=ilp32", "-nostdlib", "-static", "-O2"]
STARTUP = "crt0.S"


class BuildError(Exception):
    pass


def case_sources():
    return sorted(path for path in CASES.iterdir()
                  if path.suffix in (".S", ".c") and path.name != STARTUP)


def build_case(source, build_dir):
    build_dir = Path(build_dir)
    build_dir.mkdir(parents=True, exist_ok=True)
    output = build_dir / (Path(source).stem + ".elf")
    command = [COMPILER, *FLAGS, "-T", str(CASES / "link.ld"), "-I", str(CASES),
               str(CASES / STARTUP), str(source), "-o", str(output)]
    try:
        result = subprocess.run(command, check=False, capture_output=True, text=True, timeout=120)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise BuildError(f"{Path(source).name}: {error}") from error
    if result.returncode != 0:
        raise BuildError(f"{Path(source).name}:\n{result.stderr}")
    return output


def build_all(build_dir):
    built, failures = {}, {}
    for source in case_sources():
        try:
            built[source.stem] = build_case(source, build_dir)
        except BuildError as error:
            failures[source.stem] = str(error)
    return built, failures


def main():
    parser = argparse.ArgumentParser(description="Build the lockstep test programs.")
    parser.add_argument("--build", default=str(DEFAULT_BUILD))
    args = parser.parse_args()
    built, failures = build_all(args.build)
    for name, path in built.items():
        print(f"built {name}: {path}")
    for name, message in failures.items():
        print(f"FAILED {name}: {message}")
    return 1 if failures or not built else 0


if __name__ == "__main__":
    sys.exit(main())
