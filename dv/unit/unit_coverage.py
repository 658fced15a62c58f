import os
from pathlib import Path


def enabled():
    return os.environ.get("RWZ_COVERAGE") == "1"


def build_args():
    return ["--coverage-line", "--coverage-user"] if enabled() else []


def plusargs(build_dir):
    """Points the data file into the build folder and removes the data of the previous run."""
    if not enabled():
        return []
    data = Path(build_dir) / "coverage.dat"
    data.unlink(missing_ok=True)
    return [f"+verilator+coverage+file+{data}"]
