import argparse
import subprocess
import sys
from pathlib import Path

REPOSITORY = Path(__file__).resolve().parents[2]
CASES = REPOSITORY / "dv" / "tests" / "cases"
DEFAULT_BUILD = REPOSITORY / "build" / "model"
COMPILER = "riscv64-unknown-elf-gcc"
FLAGS = ["-march=rv32im_zve32x", "-mabi=ilp32", "-nostdlib", "-static", "-O2"]
STARTUP = "crt0.S"


class BuildError(Exception):
    pass


class CaseSet:
    """The test programs of one folder, each linked with the folder's startup code and script."""

    def __init__(self, cases, flags, name):
        self.cases = Path(cases)
        self.flags = list(flags)
        self.name = name

    def sources(self):
        return sorted(path for path in self.cases.iterdir()
                      if path.suffix in (".S", ".c") and path.name != STARTUP)

    def build(self, source, build_dir):
        build_dir = Path(build_dir)
        build_dir.mkdir(parents=True, exist_ok=True)
        output = build_dir / (Path(source).stem + ".elf")
        command = [COMPILER, *self.flags, "-T", str(self.cases / "link.ld"), "-I", str(self.cases),
                   str(self.cases / STARTUP), str(source), "-o", str(output)]
        try:
            result = subprocess.run(command, check=False, capture_output=True, text=True, timeout=120)
        except (OSError, subprocess.TimeoutExpired) as error:
            raise BuildError(f"{Path(source).name}: {error}") from error
        if result.returncode != 0:
            raise BuildError(f"{Path(source).name}:\n{result.stderr}")
        return output

    def build_all(self, build_dir):
        built, failures = {}, {}
        for source in self.sources():
            try:
                built[source.stem] = self.build(source, build_dir)
            except BuildError as error:
                failures[source.stem] = str(error)
        return built, failures

    def main(self, default_build):
        parser = argparse.ArgumentParser(description=f"Build the {self.name} test programs.")
        parser.add_argument("--build", default=str(default_build))
        args = parser.parse_args()
        built, failures = self.build_all(args.build)
        for name, path in built.items():
            print(f"built {name}: {path}")
        for name, message in failures.items():
            print(f"FAILED {name}: {message}")
        return 1 if failures or not built else 0


PROGRAMS = CaseSet(CASES, FLAGS, "vector")
case_sources = PROGRAMS.sources
build_case = PROGRAMS.build
build_all = PROGRAMS.build_all


def main():
    return PROGRAMS.main(DEFAULT_BUILD)


if __name__ == "__main__":
    sys.exit(main())
