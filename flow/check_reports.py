#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_LINE = re.compile(r"^(setup|hold)_slack_ps (\w+) (-?\d+(?:\.\d+)?)$")
COUNT_LINE = re.compile(r"^(cells|macros|unrouted_nets) (\d+)$")
FIGURE_LINE = re.compile(
    r"^(cell_area_um2|macro_area_um2|die_area_um2|utilisation_percent) (\d+(?:\.\d+)?)$")
COUNTS = ("cells", "macros", "unrouted_nets")
FIGURES = ("cell_area_um2", "macro_area_um2", "die_area_um2", "utilisation_percent")


def find_one(work: Path, name: str) -> Path:
    found = sorted(work.glob(f"reports/asap7/*/base/{name}"))
    if len(found) != 1:
        sys.exit(f"FAIL {work}: expected one {name}, found {len(found)}")
    return found[0]


def read_signoff(path: Path) -> tuple[dict, dict]:
    slack = {}
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if match := SLACK_LINE.match(line):
            slack[(match[1], match[2])] = float(match[3])
        elif match := COUNT_LINE.match(line):
            figures[match[1]] = int(match[2])
        elif match := FIGURE_LINE.match(line):
            figures[match[1]] = float(match[2])
        else:
            sys.exit(f"FAIL {path}:{number}: unparsed line: {line!r}")
    missing = [f"{side} {corner}" for side in ("setup", "hold") for corner in CORNERS
               if (side, corner) not in slack]
    missing += [name for name in COUNTS + FIGURES if name not in figures]
    if missing:
        sys.exit(f"FAIL {path}: missing {', '.join(missing)}")
    return slack, figures


def count_drc(path: Path) -> int:
    # Every violation of the router's report opens with its type; an empty report is a clean layout.
    text = path.read_text()
    violations = len(re.findall(r"^violation type:", text, flags=re.MULTILINE))
    if text.strip() and violations == 0:
        sys.exit(f"FAIL {path}: not empty, but no violation could be read")
    return violations


def main() -> int:
    if len(sys.argv) != 2:
        sys.exit("usage: check_reports.py WORK_FOLDER")
    work = Path(sys.argv[1])
    slack, figures = read_signoff(find_one(work, "6_signoff.rpt"))
    drc = count_drc(find_one(work, "5_route_drc.rpt"))

    print(f"{work.name}: {figures['cells']} cells, {figures['macros']} macros, "
          f"cells {figures['cell_area_um2']:.1f} um2, macros {figures['macro_area_um2']:.1f} um2, "
          f"die {figures['die_area_um2']:.1f} um2, utilisation {figures['utilisation_percent']:.1f}%")
    for corner in CORNERS:
        print(f"{work.name}: {corner} setup {slack[('setup', corner)]:+.1f} ps, "
              f"hold {slack[('hold', corner)]:+.1f} ps")
    print(f"{work.name}: {drc} DRC violations, {figures['unrouted_nets']} unrouted nets")

    failures = [f"{side} slack {value:+.1f} ps at {corner}"
                for (side, corner), value in slack.items() if value < 0]
    if drc:
        failures.append(f"{drc} DRC violations")
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']} unrouted nets")
    for failure in failures:
        print(f"FAIL {work.name}: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
