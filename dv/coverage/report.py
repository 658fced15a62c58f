#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
HERE = Path(__file__).resolve().parent

# Verilator names each arm of an if, case or conditional by its kind; whole blocks are lines only
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else", "default"}


def read_list(path):
    entries = []
    for raw in Path(path).read_text().splitlines():
        entry = raw.split("//")[0].split("#")[0].strip()
        if entry:
            entries.append(entry)
    return entries


def shipped_files():
    return [(RTL / name).resolve() for name in read_list(RTL / "rwz_full.f")]


EXCLUSION = re.compile(r'(\S+)\s+(\S+)(?:\s+"([^"]*)")?(?:\s+"([^"]*)")?\s+(\S.*)')


def squeeze(text):
    return " ".join(text.split())


def read_exclusions(path):
    """Each line is a file pattern, a line range or '-', the quoted text of the range's first line and,
    for a range of several lines, of its last line, then the reason."""
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.fullmatch(line)
        if not match:
            raise SystemExit(f"{path}:{number}: an exclusion needs a file, a line range or '-', and a reason")
        pattern, span, first_text, last_text, reason = match.groups()
        if span == "-":
            if first_text is not None:
                raise SystemExit(f"{path}:{number}: a whole-file exclusion takes no line text")
            first, last, arm = 1, 10**9, None
        else:
            # a range may end in ':kind' to exclude only the branch arms of that kind on its lines
            found = re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", span)
            if not found:
                raise SystemExit(f"{path}:{number}: bad line range {span}")
            first = int(found.group(1))
            last = int(found.group(2) or first)
            arm = found.group(3)
            if arm is not None and arm not in BRANCH_KINDS:
                raise SystemExit(f"{path}:{number}: {arm} is not a branch kind")
            if first_text is None or (last > first and last_text is None):
                raise SystemExit(f"{path}:{number}: a line range needs the quoted text of its first line, and of "
                                 "its last line when it spans several")
        exclusions.append({"pattern": pattern, "first": first, "last": last, "arm": arm, "reason": reason,
                           "texts": [(first, first_text), (last, last_text if last > first else None)],
                           "where": f"{Path(path).name}:{number}", "lines": 0, "branches": 0, "stale": False})
    return exclusions


def check_exclusion_texts(exclusions):
    """Marks an exclusion stale when its lines no longer hold the text it names, and says where it went."""
    failures = []
    for exclusion in exclusions:
        if exclusion["first"] == 1 and exclusion["last"] == 10**9:
            continue
        source = ROOT / exclusion["pattern"]
        if not source.is_file():
            failures.append(f"exclusion {exclusion['where']}: {exclusion['pattern']} is not one file")
            exclusion["stale"] = True
            continue
        text = source.read_text().splitlines()
        for number, expected in exclusion["texts"]:
            if expected is None:
                continue
            actual = text[number - 1] if number <= len(text) else ""
            if squeeze(expected) in squeeze(actual):
                continue
            moved = [str(index) for index, line in enumerate(text, 1) if squeeze(expected) in squeeze(line)]
            failures.append(f"exclusion {exclusion['where']}: line {number} of {exclusion['pattern']} reads "
                            f"'{actual.strip()}', expected '{expected}'"
                            + (f" (found at {'line' if len(moved) == 1 else 'lines'} {', '.join(moved)})" if moved
                               else " (found nowhere)"))
            exclusion["stale"] = True
    return failures


def parse_points(path):
    """Returns the points of one data file as (fields, count). An unreadable line stops the report."""
    points = []
    text = Path(path).read_text(errors="strict")
    for number, line in enumerate(text.splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise SystemExit(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "f" not in fields or "l" not in fields or "page" not in fields:
            raise SystemExit(f"{path}:{number}: coverage point without file, line or page")
        points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    lines = []
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def expected_covers():
    names = {}
    for path in sorted((RTL / "chk").glob("rwz_cover_*.sv")):
        for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", path.read_text(), re.MULTILINE):
            names[name] = path.relative_to(ROOT)
    return names


def main():
    parser = argparse.ArgumentParser(description="Merges Verilator coverage data and reports line, branch and "
                                                 "cover-point figures of the shipped RTL.")
    parser.add_argument("--data", nargs="*", default=[], help="coverage data files")
    parser.add_argument("--lists", nargs="*", default=[], help="files that name one data file per line")
    parser.add_argument("--exclusions", default=str(HERE / "exclusions.txt"))
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    options = parser.parse_args()

    # DATA FILES
    data = [Path(name) for name in options.data]
    for listing in options.lists:
        if not Path(listing).exists():
            print(f"FAIL missing data list {listing}")
            return 1
        data += [Path(name) for name in read_list(listing)]
    if not data:
        print("FAIL no coverage data given")
        return 1
    missing = [str(path) for path in data if not path.exists() or path.stat().st_size == 0]
    if missing:
        for path in missing:
            print(f"FAIL missing coverage data {path}")
        return 1

    # MERGE
    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    arguments = out / "merge.args"
    arguments.write_text("".join(f"{path}\n" for path in data))
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data],
                            capture_output=True, text=True)
    if result.returncode or not merged.exists():
        print(result.stdout + result.stderr)
        print("FAIL merge of the coverage data")
        return 1
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)],
                   capture_output=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(merged)], capture_output=True)

    # POINTS OF THE RTL
    # A stale exclusion is not applied, so its points show in the figures and the uncovered list.
    exclusions = read_exclusions(options.exclusions)
    stale_failures = check_exclusion_texts(exclusions)
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in parse_points(merged):
        page = fields["page"]
        if page.startswith("v_user/") or page.startswith("v_covergroup/"):
            name = fields.get("h", "").split(".")[-1]
            covers[name] += count
            continue
        source = os.path.relpath(os.path.realpath(fields["f"]), ROOT)
        if not source.startswith("rtl/"):
            continue
        if page.startswith("v_line/"):
            for number in span_lines(fields):
                lines[(source, number)] = max(lines[(source, number)], count)
        if page.startswith("v_branch/") or (page.startswith("v_line/") and fields.get("o") in BRANCH_KINDS):
            branches[(source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count

    def excluded(source, number, kind, arm=None):
        for exclusion in exclusions:
            if exclusion["stale"] or exclusion["arm"] not in (None, arm):
                continue
            if fnmatch.fnmatch(source, exclusion["pattern"]) and exclusion["first"] <= number <= exclusion["last"]:
                exclusion[kind] += 1
                return True
        return False

    lines = {key: count for key, count in lines.items() if not excluded(key[0], key[1], "lines")}
    branches = {key: count for key, count in branches.items() if not excluded(key[0], key[1], "branches", key[3])}

    # PER UNIT
    failures = stale_failures
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        units[source.split("/")[1]][0] += 1
        units[source.split("/")[1]][1] += count > 0
    for (source, *_), count in branches.items():
        units[source.split("/")[1]][2] += 1
        units[source.split("/")[1]][3] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    def shown(hit, total, width):
        return f"{percent(hit, total):{width}.1f}" if total else f"{'none':>{width}}"

    table = ["unit        lines     hit   line %   branches    hit  branch %"]
    for unit in sorted(units):
        total, hit, branch_total, branch_hit = units[unit]
        table.append(f"{unit:10} {total:6} {hit:7} {shown(hit, total, 7)}  {branch_total:9} {branch_hit:6} "
                     f"{shown(branch_hit, branch_total, 8)}")
    line_total = sum(unit[0] for unit in units.values())
    line_hit = sum(unit[1] for unit in units.values())
    branch_total = sum(unit[2] for unit in units.values())
    branch_hit = sum(unit[3] for unit in units.values())
    table.append(f"{'all':10} {line_total:6} {line_hit:7} {percent(line_hit, line_total):7.1f}  {branch_total:9} "
                 f"{branch_hit:6} {percent(branch_hit, branch_total):8.1f}")
    print("\n".join(table))

    # every shipped folder must have reported points; a file of instances alone has none
    folders = {path.relative_to(RTL).parts[0] for path in shipped_files()} - {"pkg"}
    for folder in sorted(folders - set(units)):
        failures.append(f"no coverage points from rtl/{folder}")
    if line_total == 0 or branch_total == 0:
        failures.append("no line or branch points in the data")
    for exclusion in exclusions:
        if not exclusion["stale"] and exclusion["lines"] == 0 and exclusion["branches"] == 0:
            failures.append(f"exclusion {exclusion['where']} ({exclusion['pattern']}) matches no point")
    if percent(line_hit, line_total) < options.target:
        failures.append(f"line coverage {percent(line_hit, line_total):.1f}% is below {options.target:.0f}%")
    if percent(branch_hit, branch_total) < options.target:
        failures.append(f"branch coverage {percent(branch_hit, branch_total):.1f}% is below {options.target:.0f}%")

    # UNCOVERED LIST
    with open(out / "uncovered.txt", "w") as handle:
        for source, number in sorted(key for key, count in lines.items() if count == 0):
            handle.write(f"line   {source}:{number}\n")
        for source, number, column, kind in sorted(key for key, count in branches.items() if count == 0):
            handle.write(f"branch {source}:{number}:{column} {kind}\n")

    # COVER POINTS
    expected = expected_covers()
    print(f"\ncover points: {sum(1 for name in expected if covers.get(name, 0) > 0)} of {len(expected)} hit")
    for name in sorted(expected):
        count = covers.get(name)
        if count is None:
            failures.append(f"cover point {name} ({expected[name]}) is not in the data")
        elif count == 0:
            failures.append(f"cover point {name} ({expected[name]}) was never hit")
        print(f"  {name:48} {count if count is not None else '-':>8}")
    if not expected:
        failures.append("no cover points found in rtl/chk/rwz_cover_*.sv")

    print(f"\n{len(data)} data files merged into {merged}, uncovered points in {out / 'uncovered.txt'}")
    (out / "summary.txt").write_text("\n".join(table) + "\n")
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print(f"PASS line {percent(line_hit, line_total):.1f}%, branch {percent(branch_hit, branch_total):.1f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
