"""Builds the design with Verilator and runs cocotb test modules on it."""
import argparse
import pathlib
import sys

from cocotb_tools.runner import get_runner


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--list", action="append", required=True, help="file list, read like -F")
    parser.add_argument("--pythonpath", required=True)
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    sources, includes = [], []
    for name in args.list:
        read_list(pathlib.Path(name).resolve(), sources, includes)
    build = pathlib.Path(args.build).resolve()
    runner = get_runner("verilator")
    runner.build(sources=sources, includes=includes, hdl_toplevel=args.top, build_dir=build,
                 build_args=["--assert", "--public-flat-rw", "-Wno-fatal", "-O1"], always=True)
    runner.test(hdl_toplevel=args.top, test_module=args.modules, build_dir=build, test_dir=build,
                extra_env={"PYTHONPATH": args.pythonpath}, results_xml=str(build / "results.xml"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
