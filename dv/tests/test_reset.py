import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common import expect, seed, start, top_test
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, make_line
from env.l1_model import L1Config
from test_random import address_pool


@cocotb.test()
@top_test
async def test_dr7_reset_mid_traffic(dut):
    rng = random.Random(seed())
    lines = address_pool(rng, spread=128)
    config = L1Config(p_request=0.3, p_unique=0.4, p_clean_unique=0.4, p_release=0.03, p_access=0.4,
                      snp_ready=0.7, rsp_ready=0.7, srsp_delay=(0, 6), lines=lines, capacity=48)
    bench = await start(dut, lines=lines, config=config)
    for bank, memory in enumerate(bench.mems):
        memory.backpressure(0.2, bank)

    for burst_cycles in (1500, rng.randint(300, 900), rng.randint(300, 900)):
        await bench.cycles(burst_cycles)
        expect(bench.model.stats["responses"] > 0, "no traffic before the reset")
        await bench.reset(6)
        # queued before the first cycle after reset ends, so valid is up in that cycle
        first = [bench.request(0, REQ_READ_UNIQUE, lines[-1]), bench.request(1, REQ_READ_SHARED, lines[-2])]
        await FallingEdge(dut.clk)
        await ReadOnly()
        expect(dut.core_node_req_valid.value.to_unsigned() & 3 == 3, "the first access was not presented")
        await bench.wait_done(first, 8000)
        expect(first[0].rsp_opcode == RSP_DATA_E, "first ReadUnique after reset not answered DataE")
    await bench.cycles(1500)
    await bench.finish()


INIT_WALK_CYCLES = 512
RESET_SYNC_CYCLES = 2
READY_DELAY_CYCLES = 2  # the specification's Reset section


@cocotb.test()
@top_test
async def test_reset_first_access(dut):
    address = make_line(0, 0x5, 0x5)
    bench = await start(dut, lines=[address])
    for round_index in range(2):
        record = bench.request(3, REQ_READ_SHARED, address)
        await bench.wait_done([record], 8000)
        wait = record.accepted - bench.reset_release
        bench.log.info("first request accepted %d cycles after rst_n rose", wait)
        # REQ ready rises in the second cycle after the walk's last row, plus one cycle of slack for
        # the testbench sampling rst_n at a falling edge
        expect(INIT_WALK_CYCLES <= wait <= RESET_SYNC_CYCLES + INIT_WALK_CYCLES + READY_DELAY_CYCLES + 1,
               f"first request accepted {wait} cycles after rst_n rose, init walk is {INIT_WALK_CYCLES}")
        expect(record.rsp_opcode == RSP_DATA_E, "first request after reset not served as on an idle node")
        await bench.reset(3)
    await bench.finish()
