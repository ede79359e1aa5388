#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
DRC_DETAIL = ("srcs:", "bbox", "congestion information", "comment:")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    patterns = (
        (re.compile(r"^nets (\d+)$"), lambda m: {"nets": int(m[1])}),
        (re.compile(r"^unrouted (\d+)$"), lambda m: {"unrouted": int(m[1])}),
        (re.compile(r"^cells (\d+)$"), lambda m: {"cells": int(m[1])}),
        (re.compile(r"^area ([\d.]+)$"), lambda m: {"area": float(m[1])}),
        (re.compile(r"^core ([\d.]+)$"), lambda m: {"core": float(m[1])}),
        (
            re.compile(r"^corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+)$"),
            lambda m: {f"setup {m[1]}": float(m[2]), f"hold {m[1]}": float(m[3])},
        ),
        (re.compile(r"^clock (\S+) period ([\d.]+)$"), lambda m: {f"clock {m[1]}": float(m[2])}),
        (re.compile(r"^constraints complete ([01])$"), lambda m: {"constraints": m[1] == "1"}),
        (re.compile(r"^reset pins (\d+)$"), lambda m: {"reset pins": int(m[1])}),
        (
            re.compile(r"^corner (\w+) (recovery|removal) (-?[\d.]+) pins (\d+) tree (-?[\d.]+)$"),
            lambda m: {f"{m[2]} {m[1]}": float(m[3]), f"{m[2]} pins {m[1]}": int(m[4]),
                       f"{m[2]} tree {m[1]}": float(m[5])},
        ),
        # a corner where the reset pins had no check at all
        (re.compile(r"^corner (\w+) (recovery|removal) none$"), lambda m: {f"{m[2]} {m[1]}": None}),
    )
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for pattern, take in patterns:
            match = pattern.match(line.strip())
            if match:
                figures.update(take(match))
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    needed = ["nets", "unrouted", "cells", "area", "core", "constraints", "reset pins"]
    needed += [f"{kind} {corner}" for corner in CORNERS for kind in CHECKS]
    missing = [key for key in needed if key not in figures]
    if not any(key.startswith("clock ") for key in figures):
        missing.append("clock")
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_drc(path, metrics_path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif not text.startswith(DRC_DETAIL):
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    if not metrics_path.is_file():
        raise ReportError(f"missing report {metrics_path}")
    metrics = json.loads(metrics_path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{metrics_path}: no {key}")
    if int(metrics[key]) != count:
        raise ReportError(f"{path}: {count} violations listed, {metrics[key]} counted by the router")
    return count


def read_paths(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    pattern = re.compile(r"^path (\w+) (-?[\d.]+) (\S+) (\S+)$")
    paths = {corner: [] for corner in CORNERS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = pattern.match(line.strip())
        if not match or match[1] not in paths:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        paths[match[1]].append((float(match[2]), match[3], match[4]))
    empty = [corner for corner, found in paths.items() if not found]
    if empty:
        raise ReportError(f"{path}: no paths for {', '.join(empty)}")
    return paths


def unit_of(name):
    # The first instance of a pin's name is the unit; a name without one is a port.
    if "/" not in name:
        return "port"
    return re.split(r"[./]", name.lstrip("\\"), maxsplit=1)[0]


def read_seconds(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text().strip()
    if not text.isdigit():
        raise ReportError(f"{path}: unparsed line: {text!r}")
    return int(text)


def block_row(build, block, period, paths=False):
    layout = build / block / "layout"
    reports = layout / "reports" / "asap7" / block / "base"
    logs = layout / "logs" / "asap7" / block / "base"
    figures = read_signoff(reports / "6_signoff.rpt")
    figures["drc"] = read_drc(reports / "5_route_drc.rpt", logs / "5_2_route.json")
    figures["seconds"] = read_seconds(layout / "run_seconds")
    if paths:
        figures["paths"] = read_paths(reports / "6_paths.rpt")
    faults = []
    for key, value in figures.items():
        if key.startswith("clock ") and value != period:
            faults.append(f"{key} period {value:.1f} ps, not {period:.1f}")
    if not figures["constraints"]:
        faults.append("constraints incomplete (see the final report's log)")
    if figures["unrouted"]:
        faults.append(f"{figures['unrouted']} unrouted")
    if figures["drc"]:
        faults.append(f"{figures['drc']} DRC")
    if not figures["reset pins"]:
        faults.append("no reset pins found")
    for corner in CORNERS:
        for kind in CHECKS:
            slack = figures[f"{kind} {corner}"]
            if slack is None:
                faults.append(f"{kind} {corner} not timed")
            elif slack < 0:
                faults.append(f"{kind} {corner} {slack:.1f} ps")
        for kind in ("recovery", "removal"):
            timed = figures.get(f"{kind} pins {corner}")
            if timed is not None and timed != figures["reset pins"]:
                faults.append(f"{kind} {corner} on {timed} of {figures['reset pins']} reset pins")
    return figures, faults


def slack_text(slack):
    return "none" if slack is None else f"{slack:.1f}"


def main():
    parser = argparse.ArgumentParser(
        description="One row per laid-out block from the flow's reports; fails on any gap or violation.")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--period", type=float, required=True,
                        help="the clock period in ps that every clock of the block must have")
    parser.add_argument("--paths", action="store_true",
                        help="also list the worst setup paths of each corner with their units")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    header = ["block", "cells", "area um2", "utilization"]
    header += [f"{kind} {corner} ps" for corner in CORNERS for kind in CHECKS]
    header += ["nets", "unrouted", "DRC", "run s", "result"]
    print(" | ".join(header))
    failed = 0
    for block in args.blocks:
        try:
            figures, faults = block_row(args.build, block, args.period, args.paths)
        except (ReportError, ValueError) as error:
            print(f"{block} | report error: {error}")
            failed += 1
            continue
        utilization = 100 * figures["area"] / figures["core"]
        row = [block, str(figures["cells"]), f"{figures['area']:.1f}", f"{utilization:.1f}%"]
        row += [slack_text(figures[f"{kind} {corner}"]) for corner in CORNERS for kind in CHECKS]
        row += [str(figures[key]) for key in ("nets", "unrouted", "drc", "seconds")]
        row.append("miss: " + ", ".join(faults) if faults else "pass")
        print(" | ".join(row))
        failed += bool(faults)
        trees = [f"{corner} {figures[f'recovery tree {corner}']:.1f} latest, "
                 f"{figures[f'removal tree {corner}']:.1f} earliest"
                 for corner in CORNERS if f"recovery tree {corner}" in figures
                 and f"removal tree {corner}" in figures]
        print(f"{block} reset tree from the port, ps, over {figures['reset pins']} reset pins: "
              + ("; ".join(trees) if trees else "not timed"))
        for corner, paths in figures.get("paths", {}).items():
            print(f"{block} worst setup paths at {corner}: slack ps | start (unit) | end (unit)")
            for slack, start, end in paths:
                print(f"  {slack:.1f} | {start} ({unit_of(start)}) | {end} ({unit_of(end)})")
    if failed:
        print(f"{failed} of {len(args.blocks)} blocks fail")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
