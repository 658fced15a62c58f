#!/usr/bin/env python3
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main() -> int:
    if len(sys.argv) != 3:
        sys.exit("usage: results_pass.py RESULTS_XML TEST_NAME")
    results = Path(sys.argv[1])
    name = sys.argv[2]
    if not results.exists():
        print(f"FAIL {name}: no results file {results}")
        return 1
    cases = [case for case in ElementTree.parse(results).iter("testcase") if case.get("name") == name]
    if len(cases) != 1:
        print(f"FAIL {name}: {len(cases)} results for the test in {results}")
        return 1
    failed = [child.tag for child in cases[0] if child.tag in ("failure", "error", "skipped")]
    if failed:
        print(f"FAIL {name}: {', '.join(failed)} in {results}")
        return 1
    print(f"PASS {name} ({cases[0].get('sim_time_ns', '?')} ns simulated)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
