"""Builds a design with Verilator once and runs cocotb test modules on the build."""
import argparse
import pathlib
import sys

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

BUILD_ARGS = ["--assert", "--public-flat-rw", "-Wno-fatal", "-O1"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def read_list(path, sources, includes):
    base = path.parent
    words = iter(path.read_text().split())
    for word in words:
        if word == "-F":
            read_list(base / next(words), sources, includes)
        elif word.startswith("+incdir+"):
            includes.extend(str((base / d).resolve()) for d in word[len("+incdir+"):].split("+") if d)
        else:
            sources.append(str((base / word).resolve()))


def build(args):
    sources, includes = [], []
    for name in args.list:
        path = pathlib.Path(name)
        if path.suffix == ".f":
            read_list(path.resolve(), sources, includes)
        else:
            sources.append(str(path.resolve()))
    includes.extend(str(pathlib.Path(d).resolve()) for d in args.include)
    # the runner's C++ build takes this many jobs
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.jobs
    build_args = BUILD_ARGS + (COVERAGE_ARGS if args.coverage else []) + [f"-G{p}" for p in args.param]
    runner = get_runner("verilator")
    runner.build(sources=sources, includes=includes, hdl_toplevel=args.top,
                 build_dir=pathlib.Path(args.build).resolve(), build_args=build_args, always=True)


def run(args):
    build_dir = pathlib.Path(args.build).resolve()
    work = pathlib.Path(args.work).resolve() if args.work else build_dir
    work.mkdir(parents=True, exist_ok=True)
    results = pathlib.Path(args.results).resolve()
    results.unlink(missing_ok=True)
    plusargs = list(args.plusarg)
    if args.coverage_file:
        data = pathlib.Path(args.coverage_file).resolve()
        data.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data}")
    # the runner hands its own sys.path to the simulator as PYTHONPATH
    sys.path[:0] = args.pythonpath.split(":")
    runner = get_runner("verilator")
    runner.test(hdl_toplevel=args.top, hdl_toplevel_lang="verilog", test_module=args.modules,
                build_dir=build_dir, test_dir=work, results_xml=str(results), plusargs=plusargs)


def main():
    parser = argparse.ArgumentParser()
    steps = parser.add_subparsers(dest="step", required=True)

    step = steps.add_parser("build")
    step.add_argument("--top", required=True)
    step.add_argument("--build", required=True)
    step.add_argument("--list", action="append", required=True, help="file list read like -F, or a source")
    step.add_argument("--include", action="append", default=[])
    step.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    step.add_argument("--coverage", action="store_true")
    step.add_argument("--jobs", type=int, default=3)

    step = steps.add_parser("run")
    step.add_argument("--top", required=True)
    step.add_argument("--build", required=True)
    step.add_argument("--work", help="folder the simulation runs in, the build folder by default")
    step.add_argument("--pythonpath", required=True)
    step.add_argument("--results", required=True)
    step.add_argument("--coverage-file")
    step.add_argument("--plusarg", action="append", default=[])
    step.add_argument("modules", nargs="+")

    args = parser.parse_args()
    if args.step == "build":
        build(args)
    else:
        run(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
