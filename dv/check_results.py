"""Fail unless a cocotb results file exists, holds tests and none failed."""
import sys
import xml.etree.ElementTree as ET


def main(paths):
    total = failed = skipped = 0
    for path in paths:
        try:
            root = ET.parse(path).getroot()
        except (OSError, ET.ParseError) as err:
            print(f"results: cannot read {path}: {err}")
            return 1
        for case in root.iter("testcase"):
            total += 1
            if case.find("failure") is not None or case.find("error") is not None:
                failed += 1
                print(f"results: FAIL {case.get('classname')}.{case.get('name')}")
            elif case.find("skipped") is not None:
                skipped += 1
                print(f"results: SKIP {case.get('classname')}.{case.get('name')}")
    print(f"results: {total - failed - skipped} passed, {failed} failed, {skipped} skipped")
    if total == 0:
        print("results: no test ran")
        return 1
    return 1 if failed or skipped else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
