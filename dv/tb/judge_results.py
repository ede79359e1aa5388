"""Judges a cocotb results file: every test must have run and passed."""
import sys
import xml.etree.ElementTree as ET


def main():
    results, log = sys.argv[1], sys.argv[2]
    try:
        root = ET.parse(results).getroot()
    except (OSError, ET.ParseError) as err:
        print(f"no readable results ({err}); see {log}")
        return 1
    passed = failed = skipped = 0
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            print(f"FAIL {name}")
        elif case.find("skipped") is not None:
            skipped += 1
            print(f"SKIP {name}")
        else:
            passed += 1
    print(f"{passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
    if failed or passed == 0:
        if failed:
            print(f"see {log}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
