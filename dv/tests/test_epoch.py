import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from common import expect, long_test
from env.bench import CLOCK_NS, INIT_WALK_CYCLES
from env.firmware import (
    IRQ_CMD_DONE, IRQ_COMMAND_REFUSED, OP_MOVE, RWZ_IRQ_STATUS, RWZ_RCFG_CMD, RWZ_STATUS, command_word,
)

EPOCH_MASK = 0xFFFF
# a MOVE that moves no core is done within 8 cycles of its command write
COMMAND_SPACING = 10

QUIET_INPUTS = (
    "core_node_req_valid", "core_node_rel_valid", "core_node_srsp_valid", "core_node_snp_ready",
    "core_node_rsp_ready", "core_node_req", "core_node_rel", "core_node_srsp",
    "byp_awvalid", "byp_wvalid", "byp_arvalid", "byp_bready", "byp_rready",
    "byp_awid", "byp_awaddr", "byp_awlen", "byp_awsize", "byp_awburst", "byp_wdata", "byp_wstrb", "byp_wlast",
    "byp_arid", "byp_araddr", "byp_arlen", "byp_arsize", "byp_arburst",
    "apb_psel", "apb_penable", "apb_pwrite", "apb_pprot", "apb_paddr", "apb_pwdata", "apb_pstrb",
)
MEMORY_INPUTS = ("awready", "wready", "bvalid", "bid", "bresp", "arready", "rvalid", "rid", "rdata", "rresp", "rlast")


async def apb(dut, write, offset, value=0):
    """One APB transfer from a falling edge; returns (read data, PSLVERR) of its access cycle."""
    dut.apb_paddr.value = offset
    dut.apb_pwrite.value = int(write)
    dut.apb_pwdata.value = value
    dut.apb_pstrb.value = 0xF if write else 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    await ReadOnly()
    ready, slverr, data = int(dut.apb_pready.value), int(dut.apb_pslverr.value), int(dut.apb_prdata.value)
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    assert ready, f"APB transfer to {offset:#x} not complete in its first access cycle"
    return data, slverr


@cocotb.test()
@long_test
async def test_epoch_wrap(dut):
    """65,536 MOVEs that move no core, each written without polling, bring RWZ_STATUS.EPOCH from 0 through
    0xFFFF back to 0. No command may be refused on the way."""
    for name in QUIET_INPUTS:
        getattr(dut, name).value = 0
    for bank in ("mem0", "mem1"):
        for name in MEMORY_INPUTS:
            getattr(dut, f"{bank}_{name}").value = 0
    dut.clk.value = 0
    dut.rst_n.value = 1
    await Timer(1, "ns")
    dut.rst_n.value = 0
    await Timer(1, "ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await ClockCycles(dut.clk, 8, rising=False)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, INIT_WALK_CYCLES + 8, rising=False)

    status, _ = await apb(dut, False, RWZ_STATUS)
    expect(status == 0, f"RWZ_STATUS reads {status:#x} after the init walk")
    move = command_word(OP_MOVE)
    refused = []
    for count in range(1, EPOCH_MASK + 2):
        _, slverr = await apb(dut, True, RWZ_RCFG_CMD, move)
        if slverr:
            refused.append(count)
        await ClockCycles(dut.clk, COMMAND_SPACING - 2, rising=False)
        if count in (1, 0x8000, EPOCH_MASK - 1, EPOCH_MASK, EPOCH_MASK + 1):
            status, _ = await apb(dut, False, RWZ_STATUS)
            irq, _ = await apb(dut, False, RWZ_IRQ_STATUS)
            expected = count & EPOCH_MASK
            dut._log.info("after %d MOVEs RWZ_STATUS %#x RWZ_IRQ_STATUS %#x", count, status, irq)
            expect(status >> 16 == expected and status & 1 == 0,
                   f"RWZ_STATUS {status:#x} after {count} empty MOVEs, expected epoch {expected:#x} and BUSY clear")
            expect(irq & IRQ_CMD_DONE and not irq & IRQ_COMMAND_REFUSED,
                   f"RWZ_IRQ_STATUS {irq:#x} after {count} empty MOVEs")
            await apb(dut, True, RWZ_IRQ_STATUS, IRQ_CMD_DONE)
        expect(not refused, f"MOVE number {refused[0] if refused else 0} answered PSLVERR, the previous one was "
                            "still busy")
