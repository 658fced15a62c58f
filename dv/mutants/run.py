#!/usr/bin/env python3
"""Applies each mutant of the table to a copy of the repository and runs its catching test there."""
import argparse
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
WAIVED = Path(__file__).resolve().parent / "waived.tsv"
MAX_WAIVED = 2
COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test"]


def read_table():
    rows = []
    for raw in TABLE.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"unparsed table line: {raw!r}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_waived():
    waived = {}
    for raw in WAIVED.read_text().splitlines():
        if raw.strip() and not raw.startswith("#"):
            name, _, reason = raw.partition("\t")
            if not reason.strip():
                raise SystemExit(f"waiver without a reason: {raw!r}")
            waived[name] = reason.strip()
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"{len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    return waived


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    files = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"], cwd=ROOT,
                           check=True, capture_output=True, text=True).stdout.split("\n")
    for name in files:
        if not name:
            continue
        source = ROOT / name
        if source.is_file():
            destination = target / name
            destination.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, destination)


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        # the line moved: take it where its text occurs exactly once
        found = [number for number, text in enumerate(lines) if text == row["old"]]
        if len(found) != 1:
            return False
        index = found[0]
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return True


def command(row, tree, work):
    kind, _, name = row["test"].partition(":")
    python = sys.executable
    if kind == "top":
        env = {"RWZ_DV_BUILD": str(work / "dv")}
        return [python, "dv/tests/run.py", "--jobs", "1", name], tree, env
    if name == "sf_pipe":
        return [python, "dv/unit/sf_pipe/run_sf_pipe.py", "--build", "layout", "--out", str(work / "sf")], tree, {}
    if name == "trk":
        env = {"RWZ_CFG": "formal", "RWZ_BUILD_DIR": str(work / "trk")}
        return [python, "-m", "pytest", "-q", "-p", "no:cacheprovider", "test_rwz_trk.py"], tree / "dv/unit/trk", env
    if name == "mem":
        env = {"RWZ_BUILD_DIR": str(work / "mem")}
        return [python, "-m", "pytest", "-q", "-p", "no:cacheprovider", "test_runner.py"], tree / "dv/unit/mem", env
    raise SystemExit(f"unknown test {row['test']}")


def run_one(row, build, timeout):
    work = build / row["id"]
    tree = work / "tree"
    copy_tree(tree)
    if not apply(row, tree):
        return row, "line gone", 0.0
    argv, cwd, extra = command(row, tree, work)
    started = time.time()
    log = work / "test.log"
    try:
        with open(log, "w") as handle:
            result = subprocess.run(argv, cwd=cwd, env={**os.environ, **extra}, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", time.time() - started
    text = log.read_text(errors="replace")
    # a mutant that does not compile is no kill
    if "%Error: Exiting due to" in text or "build failed, see" in text:
        return row, "no build", time.time() - started
    return row, ("survived" if result.returncode == 0 else "killed"), time.time() - started


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("ids", nargs="*")
    options = parser.parse_args()
    build = Path(options.build_dir).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = [row for row in read_table() if not options.ids or row["id"] in options.ids]
    if not rows:
        raise SystemExit("no mutants selected")
    waived = read_waived()
    outcomes = []
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for row, status, seconds in pool.map(lambda row: run_one(row, build, options.timeout), rows):
            if status == "survived" and row["id"] in waived:
                status = "waived"
            print(f"{status:9} {row['id']:12} {row['test']:28} {seconds:6.1f} s  {row['file']}:{row['line']}",
                  flush=True)
            outcomes.append(status)
    killed = outcomes.count("killed")
    print(f"mutants waived: {outcomes.count('waived')}")
    print(f"{killed} killed, {len(outcomes) - killed - outcomes.count('waived')} not killed")
    return 0 if killed + outcomes.count("waived") == len(outcomes) else 1


if __name__ == "__main__":
    sys.exit(main())
