import os

from env.bench import Bench
from env.channels import SNP_NAMES, make_line
from env.l1_model import L1Config


def seed():
    return int(os.environ.get("RWZ_SEED", "1"))


def line(bank=0, set_index=0x40, tag=0x100):
    return make_line(bank, set_index, tag)


async def start(dut, lines=(), config=None, latency=80, **fields):
    config = config or L1Config(**fields)
    bench = Bench(dut, seed=seed(), l1_config=config, latency=latency, lines=lines)
    await bench.start()
    return bench


def snoops(bench, address, since=0):
    """(cycle, core, opcode) of every snoop of one line since a cycle."""
    return [(cycle, core, snp.opcode) for cycle, kind, core, snp in bench.events
            if kind == "snp" and snp.line == address and cycle >= since]


def describe(found):
    return ", ".join(f"{SNP_NAMES[opcode]}->core {core}@{cycle}" for cycle, core, opcode in found) or "none"


def reads(bench, address, since=0):
    return [cycle for cycle, bank, line in bench.ar_starts if line == address and cycle >= since]


def expect(condition, text):
    assert condition, text
