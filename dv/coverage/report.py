"""Line, branch and cover-point report of merged Verilator coverage data, judged against the floors."""
import argparse
import csv
import pathlib
import subprocess
import sys
from collections import defaultdict

KEY_SEP, VALUE_SEP = "\x01", "\x02"
HEADER = "# SystemC::Coverage-3"


class DataError(Exception):
    pass


def parse_points(path):
    """Every point of a coverage data file as (fields, count)."""
    lines = path.read_text().splitlines()
    if not lines or lines[0].strip() != HEADER:
        raise DataError(f"{path}: no coverage header")
    points = []
    for number, line in enumerate(lines[1:], 2):
        if not line.strip() or line.startswith("#"):
            continue
        try:
            tag, rest = line.split(" ", 1)
            text, count = rest.rsplit(" ", 1)
            if tag != "C" or text[0] != "'" or text[-1] != "'":
                raise ValueError
            fields = {}
            for item in text[1:-1].split(KEY_SEP):
                if item:
                    key, value = item.split(VALUE_SEP, 1)
                    fields[key] = value
            points.append((fields, int(count)))
        except ValueError:
            raise DataError(f"{path}:{number}: line not understood") from None
    if not points:
        raise DataError(f"{path}: no coverage points")
    return points


def read_table(path, columns):
    rows = []
    with open(path, newline="") as handle:
        for number, row in enumerate(csv.reader(handle, delimiter="\t"), 1):
            if not row or row[0].startswith("#"):
                continue
            if len(row) != len(columns) or not row[-1].strip():
                raise DataError(f"{path}:{number}: expected {len(columns)} columns ending in a reason")
            rows.append(dict(zip(columns, row), number=number))
    return rows


def code_coverage(points, rtl, exclusions_path):
    """Line and branch points of the RTL, summed over instances and tests."""
    code = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        path = pathlib.Path(fields["f"]).resolve()
        if rtl not in path.parents:
            continue
        where = (path.relative_to(rtl.parent).as_posix(), int(fields["l"]), int(fields["n"]), kind, fields.get("o", ""))
        code[where] += count

    exclusions = read_table(exclusions_path, ("file", "line", "kind", "reason"))
    excluded = set()
    for entry in exclusions:
        matched = [where for where in code
                   if where[0] == entry["file"] and str(where[1]) == entry["line"] and where[3] == entry["kind"]]
        if not matched:
            raise DataError(f"{exclusions_path}:{entry['number']}: no {entry['kind']} point at "
                            f"{entry['file']}:{entry['line']}")
        hit = [where for where in matched if code[where]]
        if hit:
            raise DataError(f"{exclusions_path}:{entry['number']}: {entry['file']}:{entry['line']} is excluded "
                            f"as unreachable but was hit {sum(code[w] for w in hit)} times")
        excluded.update(matched)
    return code, excluded, len(exclusions)


def cover_points(points):
    """Bins of the cover groups; a group with a cross counts only its cross bins."""
    bins = defaultdict(int)
    crossed = set()
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        name = fields["h"]
        bins[name] += count
        if fields.get("cross"):
            crossed.add(name.split(".")[0])
    return {name: count for name, count in bins.items()
            if name.split(".")[0] not in crossed or name.count("_x_")}


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True, help="cover points known to stay unhit, with reasons")
    parser.add_argument("--floor", type=float, default=90.0)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--annotate", help="folder for annotated sources")
    parser.add_argument("--uncovered", help="file listing every point of the RTL not hit")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()
    rtl = pathlib.Path(args.rtl).resolve()

    try:
        for name in args.data:
            parse_points(pathlib.Path(name))
        subprocess.run(["verilator_coverage", "--write", args.merged, *args.data], check=True)
        if args.annotate:
            subprocess.run(["verilator_coverage", "--annotate", args.annotate, args.merged],
                           check=True, stdout=subprocess.DEVNULL)
        points = parse_points(pathlib.Path(args.merged))
        code, excluded, entries = code_coverage(points, rtl, args.exclusions)
        known = {row["point"]: row["reason"] for row in read_table(args.known, ("point", "reason"))}
    except (OSError, DataError, subprocess.CalledProcessError) as err:
        print(f"coverage: {err}")
        return 1

    failed = False
    print(f"Coverage of {rtl.name}/ from {len(args.data)} data files")
    for kind in ("line", "branch"):
        counted = [w for w in code if w[3] == kind and w not in excluded]
        hit = sum(1 for w in counted if code[w])
        value = percent(hit, len(counted))
        verdict = "ok" if value >= args.floor else "BELOW FLOOR"
        failed |= value < args.floor
        print(f"  {kind:6} {hit}/{len(counted)} = {value:.1f}% (floor {args.floor:.0f}%) {verdict}")
    print(f"  excluded: {len(excluded)} points from {entries} entries of {args.exclusions}")

    by_file = defaultdict(lambda: [0, 0])
    for where, count in code.items():
        if where not in excluded:
            by_file[where[0]][0] += bool(count)
            by_file[where[0]][1] += 1
    print("  by file (line and branch points):")
    for name in sorted(by_file):
        hit, total = by_file[name]
        print(f"    {name:28} {hit:5}/{total:<5} {percent(hit, total):5.1f}%")
    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            for where in sorted(w for w in code if not code[w] and w not in excluded):
                handle.write(f"{where[0]}:{where[1]} {where[3]} {where[4]}\n")

    bins = cover_points(points)
    if not bins:
        print("coverage: no cover points in the data")
        return 1
    print(f"Cover points ({len(bins)})")
    unhit_known = []
    for name in sorted(bins):
        count = bins[name]
        if count:
            note = "  (listed as known unhit: remove it from the list)" if name in known else ""
            print(f"  {name:58} {count}{note}")
        elif name in known:
            unhit_known.append(name)
            print(f"  {name:58} 0 known issue")
        else:
            failed = True
            print(f"  {name:58} 0 UNHIT")
    for name in known:
        if name not in bins:
            print(f"coverage: {args.known} names {name}, which is no cover point")
            failed = True
    if unhit_known:
        print("Known unhit cover points:")
        for name in unhit_known:
            print(f"  {name}: {known[name]}")
    print("coverage " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
