#!/usr/bin/env python3
import argparse
import os
import queue
import re
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from job_slots import JobSlots

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
RTL = ROOT / "rtl"
TOP = "rwz_top"
DURATIONS = HERE / "durations.tsv"


def build_dir():
    return Path(os.environ.get("RWZ_DV_BUILD", ROOT / "build" / "dv")).resolve()


def file_list(name):
    path = RTL / name
    sources = []
    for raw in path.read_text().splitlines():
        entry = raw.split("//")[0].strip()
        if entry:
            sources.append(str((path.parent / entry).resolve()))
    return sources


def sources():
    return file_list("rwz_full.f") + file_list("rwz_sim.f") + file_list("rwz_chk.f")


def discover():
    tests = {}
    for path in sorted(HERE.glob("test_*.py")):
        names = re.findall(r"@cocotb\.test\([^)]*\)\s*\n(?:@[^\n]*\n)*async def (test_\w+)", path.read_text())
        for name in names:
            tests[name] = path.stem
    return tests


def fixed_seeds():
    """Tests marked @fixed_seed(N) run on seed N whatever --seed says, simulator start state included."""
    seeds = {}
    for path in sorted(HERE.glob("test_*.py")):
        for number, name in re.findall(r"@fixed_seed\((\d+)\)\s*\n(?:@[^\n]*\n)*async def (test_\w+)",
                                       path.read_text()):
            seeds[name] = int(number)
    return seeds


def long_tests():
    """Tests marked @long_test run only when named or with --long."""
    found = set()
    for path in sorted(HERE.glob("test_*.py")):
        found.update(re.findall(r"@long_test\s*\n(?:@[^\n]*\n)*async def (test_\w+)", path.read_text()))
    return found


def known_issues():
    path = HERE / "known_issues.txt"
    issues = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                issues[name] = reason.strip()
    return issues


def read_durations(path=DURATIONS):
    durations = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) == 3 and not line.startswith("#"):
                durations[(fields[0], fields[1])] = float(fields[2])
    return durations


def write_durations(path, durations):
    lines = [f"{simulator}\t{name}\t{seconds:.1f}\n"
             for (simulator, name), seconds in sorted(durations.items())]
    path.write_text("# Written by dv/tests/run.py: simulator, test and run time in seconds. The runner starts the\n"
                    "# longest tests first.\n" + "".join(lines))


def longest_first(names, simulator):
    """Orders the tests by their recorded run time, longest first. A test with no record goes first."""
    durations = read_durations()
    return sorted(names, key=lambda name: -durations.get((simulator, name), float("inf")))


def coverage_on():
    return os.environ.get("RWZ_DV_COVERAGE", "0") == "1"


def build(slots=None, jobs=None):
    """Verilates only when the sources or options changed since the last build."""
    import hashlib
    import cocotb_tools.config as cocotb_config
    target = build_dir()
    target.mkdir(parents=True, exist_ok=True)
    control = target / "public.vlt"
    # only the top's ports and the checkers' step counters are reached through VPI, which keeps the
    # symbol table small
    control.write_text("`verilator_config\npublic_flat_rw -module \"%s\" -var \"*\"\n" % TOP
                       + "".join(f"public_flat_rw -module \"{module}\" -var \"phase_*\"\n"
                                 for module in ("rwz_rcfg_chk", "rwz_sweep_chk", "rwz_trk_chk")))
    main_cpp = str(cocotb_config.share_dir / "lib" / "verilator" / "verilator.cpp")
    libs = cocotb_config.libs_dir
    command = ["verilator", "-cc", "--exe", "-Mdir", str(target), "--top-module", TOP, "--vpi",
               "--prefix", "Vtop", "-o", TOP, "-LDFLAGS",
               f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
               "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
               "--timescale", "1ns/1ps", "--output-split", "20000"]
    if os.environ.get("RWZ_DV_TIMING", "1") == "1":
        command.append("--timing")
    if coverage_on():
        command += ["--coverage-line", "--coverage-user"]
    command += [str(control), main_cpp] + sources()
    digest = hashlib.sha256(" ".join(command).encode())
    digest.update(control.read_bytes())
    for source in sources():
        digest.update(Path(source).read_bytes())
    stamp = target / "build.sha256"
    if stamp.exists() and stamp.read_text() == digest.hexdigest() and (target / TOP).exists():
        print(f"build is up to date in {target}")
        return
    # under make -jN the compile takes its jobs from the same jobserver as the tests, unless jobs are given
    env = None
    if jobs:
        make_jobs = ["-j", str(jobs)]
        env = {name: value for name, value in os.environ.items() if name not in ("MAKEFLAGS", "MFLAGS")}
    else:
        make_jobs = [] if slots and slots.shared else ["-j", str(os.cpu_count() or 2)]
    log = target / "build.log"
    with open(log, "w") as handle:
        for step in (command, ["make", *make_jobs, "-C", str(target), "-f", "Vtop.mk",
                               "OPT_FAST=-O1", "OPT_SLOW=-O0", "VM_TRACE=0"]):
            result = subprocess.run(step, stdout=handle, stderr=subprocess.STDOUT, env=env)
            if result.returncode:
                raise SystemExit(f"build failed, see {log}")
    stamp.write_text(digest.hexdigest())


def file_lists():
    return [str(RTL / name) for name in ("rwz_full.f", "rwz_sim.f", "rwz_chk.f")]


def run_one(name, module, seed, alt_cmd=None, work=None):
    """Runs one test in its own simulator process and returns (name, status, seconds, log path)."""
    work = Path(work) if work else build_dir() / "runs" / name
    work.mkdir(parents=True, exist_ok=True)
    results = work / "results.xml"
    if results.exists():
        results.unlink()
    coverage = work / "coverage.dat"
    if coverage.exists():
        coverage.unlink()
    log = work / "sim.log"
    started = time.time()
    env = dict(os.environ, RWZ_SEED=str(seed), RWZ_DV_RUN_DIR=str(work))
    if alt_cmd:
        # the second simulator compiles the file lists itself and leaves results.xml in the work folder
        command = [alt_cmd, str(work), TOP, module, rf"\.{name}$",
                   os.pathsep.join([str(HERE.parent), str(HERE)])] + file_lists()
        cwd = ROOT
        # Its script finds cocotb and Python on PATH, so the folder of the Python that runs this script
        # goes first, as for a virtual environment that was given to make but not activated.
        env["PATH"] = os.pathsep.join([str(Path(sys.executable).parent), env.get("PATH", "")])
    else:
        command = [sys.executable, str(HERE / "run.py"), "--child", name, module, str(seed)]
        cwd = work
    with open(log, "w") as handle:
        completed = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd, env=env)
    status = "fail"
    # the second simulator's script also fails a run whose results miss an error that the simulator printed
    if results.exists() and not (alt_cmd and completed.returncode):
        tree = ElementTree.parse(results)
        cases = list(tree.iter("testcase"))
        if cases and not any(case.find("failure") is not None or case.find("error") is not None
                             for case in cases):
            status = "pass"
    return name, status, time.time() - started, log


def child(name, module, seed):
    from cocotb_tools.runner import get_runner
    runner = get_runner("verilator")
    work = Path(os.environ.get("RWZ_DV_RUN_DIR", build_dir() / "runs" / name))
    sys.path[:0] = [str(HERE.parent), str(HERE)]
    env = {"RWZ_SEED": str(seed), "RWZ_DV_SCALE": os.environ.get("RWZ_DV_SCALE", "1")}
    # every flop and memory word starts from a random value drawn from the test's seed
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}"]
    if coverage_on():
        plusargs.append(f"+verilator+coverage+file+{work / 'coverage.dat'}")
    runner.test(test_module=module, hdl_toplevel=TOP, hdl_toplevel_lang="verilog", testcase=name,
                build_dir=build_dir(), test_dir=work, results_xml=str(work / "results.xml"), extra_env=env, seed=seed,
                plusargs=plusargs)


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--child":
        child(sys.argv[2], sys.argv[3], int(sys.argv[4]))
        return 0
    parser = argparse.ArgumentParser(
        description="Builds rwz_top with Verilator into $RWZ_DV_BUILD and runs top-level cocotb tests. A test is a "
                    "function name, a module name or 'all'. Failures listed in known_issues.txt do not fail the run.")
    parser.add_argument("tests", nargs="*", default=["all"])
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-dir", help="build and run folder, default $RWZ_DV_BUILD or build/dv")
    parser.add_argument("--simulator", choices=("verilator", "alt"), default="verilator")
    parser.add_argument("--alt-cmd", help="script that compiles and runs one cocotb module on the second simulator")
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--build-jobs", type=int,
                        help="compile the build with this many jobs of its own instead of the jobserver's")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--long", action="store_true", help="also run the tests marked @long_test under 'all' or a module")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover-point coverage and list each test's data file in coverage.list")
    parser.add_argument("--save-durations", action="store_true",
                        help=f"also write the run times of this run into {DURATIONS.relative_to(ROOT)}")
    options = parser.parse_args()
    if options.build_dir:
        os.environ["RWZ_DV_BUILD"] = str(Path(options.build_dir).resolve())
    if options.coverage:
        os.environ["RWZ_DV_COVERAGE"] = "1"
    alt_cmd = None
    if options.simulator == "alt":
        if not options.alt_cmd:
            parser.error("--simulator alt needs --alt-cmd")
        alt_cmd = str(Path(options.alt_cmd).resolve())

    catalogue = discover()
    held_back = set() if options.long else long_tests()
    selected = []
    left_out = []
    for item in options.tests:
        if item == "all":
            group = list(catalogue)
        elif item in catalogue:
            selected.append(item)
            continue
        elif any(module == item for module in catalogue.values()):
            group = [name for name, module in catalogue.items() if module == item]
        else:
            print(f"unknown test {item}")
            return 2
        selected += [name for name in group if name not in held_back]
        left_out += [name for name in group if name in held_back]
    selected = list(dict.fromkeys(selected))
    for name in dict.fromkeys(left_out):
        if name not in selected:
            print(f"NOT RUN {name}: a long test, run by name or with --long")

    slots = JobSlots(options.jobs)
    if not options.no_build and not alt_cmd:
        build(slots, options.build_jobs)
    if options.build_only:
        return 0

    if coverage_on() and not alt_cmd:
        listing = build_dir() / "coverage.list"
        listing.write_text("".join(f"{build_dir() / 'runs' / name / 'coverage.dat'}\n" for name in selected))

    issues = known_issues()
    seeds = fixed_seeds()
    finished = queue.Queue()

    def run_in_slot(name, token):
        try:
            finished.put(run_one(name, catalogue[name], seeds.get(name, options.seed), alt_cmd))
        except Exception as error:
            finished.put((name, f"fail ({error!r})", 0.0, None))
        finally:
            slots.release(token)

    def feed(pool):
        for name in longest_first(selected, options.simulator):
            pool.submit(run_in_slot, name, slots.acquire())

    outcomes = []
    measured = {}
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        feeder = threading.Thread(target=feed, args=(pool,), daemon=True)
        feeder.start()
        for _ in selected:
            name, status, seconds, log = finished.get()
            measured[(options.simulator, name)] = seconds
            known = name in issues
            label = "PASS" if status == "pass" else "KNOWN" if known else "FAIL"
            print(f"{label:6} {name:50} {seconds:6.1f} s  {log or status}" + (f"  ({issues[name]})" if known and
                                                                               status != "pass" else ""), flush=True)
            outcomes.append((name, "pass" if status == "pass" else "fail", known))
            for line in (log.read_text(errors="replace").splitlines() if log else []):
                if line.startswith("METRIC "):
                    print("  " + line, flush=True)
        feeder.join()

    write_durations(build_dir() / "durations.tsv", measured)
    if options.save_durations:
        write_durations(DURATIONS, {**read_durations(), **measured})

    passed = sum(1 for _, status, _ in outcomes if status == "pass")
    failed = sum(1 for _, status, known in outcomes if status == "fail" and not known)
    known_failed = sum(1 for _, status, known in outcomes if status == "fail" and known)
    print(f"known issues that failed as listed: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
