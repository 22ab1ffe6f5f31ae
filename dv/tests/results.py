# =============================================================================
# results.py : pass or fail from a cocotb results file
# =============================================================================

import sys
from xml.etree import ElementTree


def main(path):
    try:
        root = ElementTree.parse(path).getroot()
    except (OSError, ElementTree.ParseError) as exc:
        print(f"{path}: no readable results ({exc})")
        return 1
    cases = list(root.iter("testcase"))
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None
              or case.find("skipped") is not None]
    print(f"{path}: {len(cases) - len(failed)} passed, {len(failed)} failed")
    for name in failed:
        print(f"  failed: {name}")
    return 1 if failed or not cases else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
