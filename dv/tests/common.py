import functools
import os

from cocotb.triggers import SimTimeoutError, with_timeout

from env.bench import CLOCK_NS, Bench
from env.channels import SNP_NAMES, make_line
from env.firmware import FirmwareDriver
from env.l1_model import L1Config

benches = []


def seed():
    return int(os.environ.get("RWZ_SEED", "1"))


def line(bank=0, set_index=0x40, tag=0x100):
    return make_line(bank, set_index, tag)


async def start(dut, lines=(), config=None, latency=80, **fields):
    config = config or L1Config(**fields)
    bench = Bench(dut, seed=seed(), l1_config=config, latency=latency, lines=lines)
    benches.append(bench)
    await bench.start()
    return bench


async def start_with_firmware(dut, lines=(), config=None, latency=80, **fields):
    bench = await start(dut, lines, config, latency, **fields)
    return bench, FirmwareDriver(dut, bench)


def watchdog(cycles):
    """Fails the test with the outstanding work listed when it has not finished after a number of cycles."""
    def wrap(function):
        @functools.wraps(function)
        async def guarded(dut):
            benches.clear()
            try:
                await with_timeout(function(dut), cycles * CLOCK_NS, "ns")
            except SimTimeoutError:
                detail = benches[-1].describe_outstanding() if benches else "no bench started"
                commands = ""
                if benches and benches[-1].firmware is not None:
                    commands = f"; commands {benches[-1].firmware.commands[-3:]}"
                raise AssertionError(f"watchdog: {function.__name__} hung, not finished after {cycles} cycles; "
                                     f"{detail}{commands}") from None
        return guarded
    return wrap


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
