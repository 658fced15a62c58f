import functools
import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import test_rcfg_random
from common import expect, start, top_test, watchdog
from env.bench import INIT_WALK_CYCLES, RESET_QUIET
from test_random import random_run


def fixed_seed(number, start_state=True):
    """Runs the test on one seed. run.py reads the mark and also starts the simulator from that seed's state,
    unless start_state is False."""
    def wrap(function):
        @functools.wraps(function)
        async def seeded(dut):
            os.environ["RWZ_SEED"] = str(number)
            await function(dut)
        return seeded
    return wrap


def high_outputs(dut):
    high = []
    for name in RESET_QUIET:
        value = str(getattr(dut, name).value)
        if "1" in value:
            high.append(f"{name}={value}")
    return high


# SEED SWEEP CASES
@cocotb.test()
@top_test
@fixed_seed(4)
async def test_random_seed_1_seed4(dut):
    """Seed 4 starts the simulator with rst_n high. Before the bench drove a falling edge of rst_n ahead of
    the first clock edge, the outputs kept their random start values up to the first rising edge of clk, and
    every random test failed there on this seed."""
    await random_run(dut, 1 + 100 * 3)


@cocotb.test()
@top_test
@fixed_seed(7)
async def test_random_seed_1_seed7(dut):
    """Seed 7's start state fired the ingress checker's a_piece_not_starved for bank 0 at time 0, before the
    first reset, while the clock ran ahead of it. Every random test failed there on this seed."""
    await random_run(dut, 1 + 100 * 6)


@cocotb.test()
@top_test
@fixed_seed(24)
async def test_random_seed_1_seed24(dut):
    """Seed 24's start state fails a bound checker at time 0, in the simulator's first evaluation, before the
    bench drives rst_n or clk. Every random test failed there on this seed, first on the ingress checker's
    a_piece_not_starved for bank 0, as seed 7 did before the bench reset the start state."""
    await random_run(dut, 1 + 100 * 23)


@cocotb.test()
@top_test
@fixed_seed(27)
async def test_random_seed_1_seed27(dut):
    """Seed 27's start state fails a bound checker at time 0, in the simulator's first evaluation. Every random
    test failed there on this seed, first on the snoop engine checker's done_ready_current for bank 1."""
    await random_run(dut, 1 + 100 * 26)


@cocotb.test()
@top_test
@fixed_seed(4, start_state=False)
async def test_rcfg_random_maint_seed4(dut):
    """The clean sweep's BI of a line waited for core 5's ReadShared and sent its SnpShared 64 cycles after
    CMD_DONE. The model took it for a request's snoop and kept core 5 as the owner, so it flagged the next
    ReadShared (core 7), which the node rightly answered DataS from memory."""
    # the module's test is already a pyuvm test, so its body is called inside this one
    await test_rcfg_random.test_rcfg_random_maint.func.__wrapped__(dut)


@cocotb.test()
@top_test
@fixed_seed(9)
async def test_rcfg_random_maint_seed9(dut):
    """Core 3 takes SnpInvalid of line 0x482a80 under tag 0x3c at cycle 11904 and SnpShared of the same line under
    tag 0x14 at cycle 11905, before its first answer. Two entries of the line are active at once, and the
    SnpShared reaches a core that no longer holds the line."""
    await test_rcfg_random.test_rcfg_random_maint.func.__wrapped__(dut)


@cocotb.test()
@top_test
@fixed_seed(12)
async def test_rcfg_random_maint_seed12(dut):
    """A clean range ended at cycle 7993 while its BI of line 0x400006b waited for core 15's ReadUnique. The BI
    sent its SnpShared at cycle 8039, and core 8's ReadUnique, queued behind it, then sent SnpInvalid to core 15.
    The model took the SnpShared for a request's snoop because a request of the line was outstanding, and
    flagged a second snoop. Only a ReadShared snoops with SnpShared, so the model now takes it for the clean's."""
    await test_rcfg_random.test_rcfg_random_maint.func.__wrapped__(dut)


@cocotb.test()
@top_test
@fixed_seed(13)
async def test_rcfg_random_maint_seed13(dut):
    """Line 0x488280 is snooped with SnpInvalid under tag 0xb (core 3, cycle 15313) while the SnpInvalid under tag
    0x3c to core 1 (cycle 15312) is unanswered, so two entries of the line are active."""
    await test_rcfg_random.test_rcfg_random_maint.func.__wrapped__(dut)


@cocotb.test()
@top_test
@fixed_seed(19)
async def test_rcfg_random_maint_seed19(dut):
    """Core 6 takes SnpInvalid of line 0x484a84 under tag 0x3d at cycle 18032 while its SnpShared of the same line
    under tag 0x1e, taken at cycle 18029, is unanswered."""
    await test_rcfg_random.test_rcfg_random_maint.func.__wrapped__(dut)


@cocotb.test()
@top_test
@fixed_seed(29)
async def test_rcfg_random_maint_seed29(dut):
    """Line 0x486a83 is snooped with SnpInvalid under tag 0x7c (core 3, cycle 21481) while the SnpInvalid under tag
    0x4c to core 6 (cycle 21480) is unanswered, so two entries of the line are active."""
    await test_rcfg_random.test_rcfg_random_maint.func.__wrapped__(dut)

# REDUCED CASES
@cocotb.test()
@top_test
@watchdog(5000)
async def test_outputs_drop_with_rst_n(dut):
    """Valid and ready fall with rst_n, before the next rising edge of clk, once the node has been reset."""
    bench = await start(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await FallingEdge(dut.clk)
    await ReadOnly()
    ready = dut.node_core_req_ready.value.to_unsigned()
    expect(ready == 0xFFFF, f"REQ ready {ready:#06x} on an idle node after the init walk")

    # rst_n falls half a cycle before the next rising edge
    await Timer(1, "ns")
    bench.in_reset = True
    dut.rst_n.value = 0
    await Timer(2, "ns")
    high = high_outputs(dut)
    await bench.reset(6)
    expect(not high, f"{len(high)} outputs high 2 ns after rst_n fell, before any rising edge of clk: "
                     f"{', '.join(high)}")
    await bench.finish()
