import cocotb

from common import answered, describe, expect, filled_line_reads, line, reads, snoops, start, top_test
from env.channels import (
    REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S, SNP_INVALID,
    SNP_SHARED,
)

X = line(0, 0x40, 0x100)
Y = line(1, 0x41, 0x200)


async def share(bench, cores, address):
    """Leaves a line held in S by every listed core (the first gets E, the second snoops it to S)."""
    for core in cores:
        await bench.acquire(core, REQ_READ_SHARED, address)


# READSHARED
@cocotb.test()
@top_test
async def test_table_read_shared_miss(dut):
    bench = await start(dut, lines=[X, Y])
    for address in (X, Y):
        record = await bench.acquire(0, REQ_READ_SHARED, address)
        answered(record, RSP_DATA_E)
        expect(not snoops(bench, address), f"snoops on a miss: {describe(snoops(bench, address))}")
        expect(len(reads(bench, address)) == 1, f"{len(reads(bench, address))} ARs for one miss")
    await bench.finish()


@cocotb.test()
@top_test
async def test_table_read_shared_shared(dut):
    bench = await start(dut, lines=[X])
    await share(bench, [1, 2], X)
    mark = bench.cycle
    record = await bench.acquire(3, REQ_READ_SHARED, X)
    answered(record, RSP_DATA_S)
    expect(not snoops(bench, X, mark), f"snoops for a line shared clean: {describe(snoops(bench, X, mark))}")
    expected = await filled_line_reads(bench)
    expect(len(reads(bench, X, mark)) == expected, f"{len(reads(bench, X, mark))} memory reads, expected {expected}")
    await bench.finish()


@cocotb.test()
@top_test
async def test_table_read_shared_owned(dut):
    bench = await start(dut, lines=[X, Y])
    for address, dirty in ((X, True), (Y, False)):
        await bench.acquire(1, REQ_READ_UNIQUE, address)
        if dirty:
            bench.l1[1].write(address)
        mark = bench.cycle
        record = await bench.acquire(2, REQ_READ_SHARED, address)
        answered(record, RSP_DATA_S)
        found = snoops(bench, address, mark)
        expect([(c, o) for _, c, o in found] == [(1, SNP_SHARED)], f"expected SnpShared to core 1, saw {describe(found)}")
        expect(not reads(bench, address, mark), "owner supplied the data, yet memory was read")
        expect(bench.l1[1].state(address) == "S", "owner did not keep S")
    await bench.finish()


# READUNIQUE
@cocotb.test()
@top_test
async def test_table_read_unique_miss(dut):
    bench = await start(dut, lines=[X])
    record = await bench.acquire(4, REQ_READ_UNIQUE, X)
    answered(record, RSP_DATA_E)
    expect(not snoops(bench, X), f"snoops on a miss: {describe(snoops(bench, X))}")
    await bench.finish()


@cocotb.test()
@top_test
async def test_table_read_unique_shared(dut):
    bench = await start(dut, lines=[X])
    await share(bench, [1, 2, 3], X)
    mark = bench.cycle
    record = await bench.acquire(4, REQ_READ_UNIQUE, X)
    answered(record, RSP_DATA_E)
    found = snoops(bench, X, mark)
    expect(sorted((c, o) for _, c, o in found) == [(1, SNP_INVALID), (2, SNP_INVALID), (3, SNP_INVALID)],
           f"expected SnpInvalid to cores 1-3, saw {describe(found)}")
    expected = await filled_line_reads(bench)
    expect(len(reads(bench, X, mark)) == expected, f"{len(reads(bench, X, mark))} memory reads, expected {expected}")
    await bench.finish()


@cocotb.test()
@top_test
async def test_table_read_unique_owned(dut):
    bench = await start(dut, lines=[X, Y])
    await bench.acquire(1, REQ_READ_UNIQUE, X)
    bench.l1[1].write(X)
    mark = bench.cycle
    record = await bench.acquire(2, REQ_READ_UNIQUE, X)
    answered(record, RSP_DATA_E)
    found = snoops(bench, X, mark)
    expect([(c, o) for _, c, o in found] == [(1, SNP_INVALID)], f"expected SnpInvalid to core 1, saw {describe(found)}")
    expect(not reads(bench, X, mark), "owner supplied dirty data, yet memory was read")

    # an owner in E may drop the line without data, and the request then reads memory
    bench.l1[5].config.evict_e_with_data = 0.0
    await bench.acquire(5, REQ_READ_UNIQUE, Y)
    mark = bench.cycle
    record = await bench.acquire(6, REQ_READ_UNIQUE, Y)
    answered(record, RSP_DATA_E)
    expected = await filled_line_reads(bench)
    expect(len(reads(bench, Y, mark)) == expected, f"owner gave no data, {len(reads(bench, Y, mark))} memory reads, "
                                                   f"expected {expected}")
    await bench.finish()


# CLEANUNIQUE
@cocotb.test()
@top_test
async def test_table_clean_unique_held(dut):
    bench = await start(dut, lines=[X])
    await share(bench, [1, 2], X)
    mark = bench.cycle
    record = await bench.acquire(1, REQ_CLEAN_UNIQUE, X)
    answered(record, RSP_COMP_E)
    found = snoops(bench, X, mark)
    expect([(c, o) for _, c, o in found] == [(2, SNP_INVALID)], f"expected SnpInvalid to core 2, saw {describe(found)}")
    expect(not reads(bench, X, mark), "CleanUnique read memory")
    bench.l1[1].write(X)
    await bench.finish()


@cocotb.test()
@top_test
async def test_table_clean_unique_lost(dut):
    bench = await start(dut, lines=[X])
    await share(bench, [1, 2], X)
    # core 3's SnpInvalid waits at core 1's port while core 1 sends CleanUnique, so the lookup finds its bit clear
    bench.l1[1].snp_block = True
    winner = bench.request(3, REQ_READ_UNIQUE, X)
    await bench.cycles(40)
    loser = bench.request(1, REQ_CLEAN_UNIQUE, X)
    await bench.cycles(10)
    bench.l1[1].snp_block = False
    await bench.wait_done([winner])
    bench.l1[3].write(X, 0xABCD)
    await bench.wait_done([loser])
    answered(winner, RSP_DATA_E)
    answered(loser, RSP_DATA_E)
    expect(loser.data == 0xABCD, "the CleanUnique that lost its copy did not get the new owner's data")
    await bench.finish()


# RELEASES
@cocotb.test()
@top_test
async def test_table_releases(dut):
    bench = await start(dut, lines=[X, Y, line(0, 0x42, 0x300)])
    Z = line(0, 0x42, 0x300)
    await bench.acquire(1, REQ_READ_UNIQUE, X)
    bench.l1[1].write(X, 0x1234)
    await bench.acquire(2, REQ_READ_UNIQUE, Y)
    await share(bench, [3, 4], Z)
    records = [bench.release(1, X), bench.release(2, Y), bench.release(3, Z)]
    await bench.wait_done(records)
    # X's WriteBack stays in the slice until an LLC clean. Only X's page is cleaned, because core 4's snoop of
    # Z's owner marked Z dirty there and its clean would add a write of unchanged data.
    firmware = bench.firmware_driver()
    if await firmware.has_llc():
        page = X >> 6 << 12
        await firmware.llc_clean(base=page, limit=page + 0xFFF, timeout=20000)
    await bench.cycles(bench.latency + 20)
    expect(bench.mems[0].read_line(X) == 0x1234, "WriteBack data not in memory")
    expect(bench.model.stats["writes"] == 1, f"{bench.model.stats['writes']} memory writes, expected 1")
    await bench.finish()


@cocotb.test()
@top_test
async def test_release_and_answers_sunk(dut):
    bench = await start(dut)
    lines = [line(index & 1, 0x60 + index, 0x400) for index in range(4)]
    await bench.wait_done([bench.request(1, REQ_READ_UNIQUE, address) for address in lines])
    for address in lines:
        bench.l1[1].write(address)
    # core 1 takes no RSP and no SNP, yet its WriteBacks must be taken
    bench.l1[1].rsp_block = True
    releases = [bench.release(1, address) for address in lines]
    await bench.wait_until(lambda: all(r.accepted >= 0 for r in releases), 40, "REL acceptance with RSP closed")
    bench.l1[1].rsp_block = False
    await bench.wait_done(releases)
    await bench.wait_done([bench.request(2, REQ_READ_UNIQUE, address) for address in lines])
    # core 2 answers snoops while its own RSP stays closed
    bench.l1[2].rsp_block = True
    records = [bench.request(3, REQ_READ_SHARED, address) for address in lines]
    await bench.wait_done(records, 2000)
    bench.l1[2].rsp_block = False
    await bench.finish()
