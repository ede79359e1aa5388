"""Judges a cocotb results file: every test must have run and passed, unless it is a known failure."""
import argparse
import csv
import xml.etree.ElementTree as ET


def read_known(path):
    known = {}
    with open(path, newline="") as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and not row[0].startswith("#"):
                if len(row) != 2 or not row[1].strip():
                    raise ValueError(f"{path}: expected a test name and a reason: {row}")
                known[row[0]] = row[1]
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results")
    parser.add_argument("log")
    parser.add_argument("--known", help="tab-separated test names and reasons of known failures")
    args = parser.parse_args()
    try:
        known = read_known(args.known) if args.known else {}
        root = ET.parse(args.results).getroot()
    except (OSError, ValueError, ET.ParseError) as err:
        print(f"no readable results ({err}); see {args.log}")
        return 1
    passed = failed = skipped = known_failed = 0
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            if name in known:
                known_failed += 1
                print(f"KNOWN FAIL {name}: {known[name]}")
            else:
                failed += 1
                print(f"FAIL {name}")
        elif case.find("skipped") is not None:
            skipped += 1
            print(f"SKIP {name}")
        else:
            passed += 1
            if name in known:
                print(f"PASS {name}, listed as a known failure")
    print(f"{passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else "")
          + (f", {known_failed} known failures" if known_failed else ""))
    if failed or passed == 0:
        if failed:
            print(f"see {args.log}")
        return 1
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
