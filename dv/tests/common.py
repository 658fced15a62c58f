import functools
import os

from cocotb.triggers import SimTimeoutError, with_timeout

from env.bench import CLOCK_NS, Bench
from env.channels import RSP_NAMES, SNP_NAMES, make_line
from env.l1_model import L1Config
from env.top_env import current_env, top_test  # noqa: F401


def seed():
    return int(os.environ.get("RWZ_SEED", "1"))


def line(bank=0, set_index=0x40, tag=0x100):
    return make_line(bank, set_index, tag)


async def start(dut, lines=(), config=None, latency=80, **fields):
    config = config or L1Config(**fields)
    return await start_bench(Bench(dut, seed=seed(), l1_config=config, latency=latency, lines=lines))


async def start_bench(bench):
    return await current_env().start(bench)


async def start_with_firmware(dut, lines=(), config=None, latency=80, **fields):
    bench = await start(dut, lines, config, latency, **fields)
    return bench, open_firmware(bench)


def open_firmware(bench=None):
    """The APB agent's firmware driver. Without a bench, policy writes are not passed to the model."""
    return current_env().firmware.open(bench)


def long_test(function):
    """Marks a test that dv/tests/run.py leaves out of 'all' and of its module unless --long is given."""
    return function


def watchdog(cycles):
    """Fails the test with the outstanding work listed when it has not finished after a number of cycles."""
    def wrap(function):
        @functools.wraps(function)
        async def guarded(dut):
            try:
                await with_timeout(function(dut), cycles * CLOCK_NS, "ns")
            except SimTimeoutError:
                bench = current_env().bench
                detail = bench.describe_outstanding() if bench else "no bench started"
                commands = ""
                if bench and bench.firmware is not None:
                    commands = f"; commands {bench.firmware.commands[-3:]}"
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


def holders(bench, address):
    return [l1.core for l1 in bench.l1 if l1.holds(address)]


def answers_of(bench, core, address, since=0):
    """Cycles of every snoop response of one core for one line since a cycle."""
    return [cycle for cycle, kind, other, answer in bench.events
            if kind == "srsp" and other == core and answer["line"] == address and cycle >= since]


def reads(bench, address, since=0):
    return [cycle for cycle, bank, line in bench.ar_starts if line == address and cycle >= since]


def quiet_firmware(bench):
    """The test's firmware driver, or else one opened without the bench, so that a test that expects no
    interrupt still checks that node_irq stays low."""
    return bench.firmware or bench.env.firmware.driver or open_firmware()


async def filled_line_reads(bench):
    """Memory reads expected for a line that an earlier miss filled into the slice and that no other line of its
    set can have displaced: none on a node with the slice, one on a node without it."""
    return 0 if await quiet_firmware(bench).has_llc() else 1


async def allocation_off(bench):
    """Sets RWZ_LLC_CTRL.ALLOC_DIS on a node with the slice, so that misses and WriteBacks reach the memory
    port. Returns whether the node has the slice."""
    return await set_allocation(bench, disabled=True)


async def allocation_on(bench):
    """Clears RWZ_LLC_CTRL.ALLOC_DIS on a node with the slice. Returns whether the node has the slice."""
    return await set_allocation(bench, disabled=False)


async def set_allocation(bench, disabled):
    firmware = quiet_firmware(bench)
    if not await firmware.has_llc():
        return False
    await firmware.llc_alloc_dis(disabled)
    if firmware.model is not bench.model:
        bench.model.llc.set_alloc_dis(disabled)

    # the bit applies to requests whose REQ transfer comes two or more cycles after the write
    await bench.cycles(3)
    return True


def expect(condition, text):
    assert condition, text


def answered(record, opcode):
    expect(record.rsp_opcode == opcode,
           f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected {RSP_NAMES[opcode]}")
