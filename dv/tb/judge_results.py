"""Judges a cocotb results file: every test must have run and passed, or be a listed known failure."""
import os
import pathlib
import sys
import xml.etree.ElementTree as ET

# a block with its own list names it in KNOWN_FAILURES
KNOWN_FAILURES = pathlib.Path(os.environ.get("KNOWN_FAILURES")
                              or pathlib.Path(__file__).resolve().parents[1] / "tests" / "known_failures.txt")


def known_failures():
    """Test names (module.test, parameters included) with their reasons."""
    known = {}
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            raise ValueError(f"{KNOWN_FAILURES.name}: {name} has no reason")
        known[name] = reason.strip()
    return known


def main():
    results, log = sys.argv[1], sys.argv[2]
    known = known_failures()
    try:
        root = ET.parse(results).getroot()
    except (OSError, ET.ParseError) as err:
        print(f"no readable results ({err}); see {log}")
        return 1
    passed = failed = skipped = listed = 0
    stale = []
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        if bad and name in known:
            listed += 1
            print(f"KNOWN FAIL {name}: {known[name]}")
        elif bad:
            failed += 1
            print(f"FAIL {name}")
        elif case.find("skipped") is not None:
            skipped += 1
            print(f"SKIP {name}")
        else:
            passed += 1
            if name in known:
                stale.append(name)
    print(f"{passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else "")
          + (f", {listed} known failures" if listed else ""))
    for name in stale:
        print(f"{name} passed but is listed in {KNOWN_FAILURES.name}: take it off the list")
    if failed or stale or passed + listed == 0:
        if failed:
            print(f"see {log}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
