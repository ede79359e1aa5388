import sys
from pathlib import Path

from dv.model.build_cases import BuildError, CaseSet  # noqa: F401

REPOSITORY = Path(__file__).resolve().parents[3]
CASES = REPOSITORY / "dv" / "lks" / "tests" / "cases"
DEFAULT_BUILD = REPOSITORY / "build" / "lks-cases"
FLAGS = ["-march=rv32im_zicsr_zifencei", "-mabi=ilp32", "-nostdlib", "-static", "-O2"]

PROGRAMS = CaseSet(CASES, FLAGS, "lockstep")
case_sources = PROGRAMS.sources
build_case = PROGRAMS.build
build_all = PROGRAMS.build_all


def main():
    return PROGRAMS.main(DEFAULT_BUILD)


if __name__ == "__main__":
    sys.exit(main())
