import cocotb

from common import (
    allocation_off, allocation_on, answered, describe, expect, filled_line_reads, line, reads, snoops,
    start, top_test,
)
from env.channels import (
    REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S, SNP_INVALID,
    SNP_SHARED,
)

X = line(0, 0x40, 0x100)
Y = line(1, 0x41, 0x200)

# lines whose set-up runs with LLC allocation disabled, so that they miss the slice
X_OUT = line(0, 0x44, 0x100)
Y_OUT = line(1, 0x45, 0x200)


async def share(bench, cores, address):
    """Leaves a line held in S by every listed core (the first gets E, the second snoops it to S)."""
    for core in cores:
        await bench.acquire(core, REQ_READ_SHARED, address)


async def set_up(bench, held, steps):
    """Runs a case's set-up, with LLC allocation disabled unless its line is to be held in the slice.
    Returns the ARs that the case's request then makes: none for a held line, one for a line outside."""
    if held:
        await steps
        return await filled_line_reads(bench)
    await allocation_off(bench)
    await steps
    await allocation_on(bench)
    return 1


def read_count(bench, address, mark, expected, what=""):
    found = reads(bench, address, mark)
    expect(len(found) == expected, f"{what}{len(found)} memory reads of line {address:#x}, expected {expected}")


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
    bench = await start(dut, lines=[X, X_OUT])
    for address, held in ((X, True), (X_OUT, False)):
        expected = await set_up(bench, held, share(bench, [1, 2], address))
        mark = bench.cycle
        record = await bench.acquire(3, REQ_READ_SHARED, address)
        answered(record, RSP_DATA_S)
        found = snoops(bench, address, mark)
        expect(not found, f"snoops for a line shared clean: {describe(found)}")
        read_count(bench, address, mark, expected)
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
    bench = await start(dut, lines=[X, X_OUT])
    for address, held in ((X, True), (X_OUT, False)):
        expected = await set_up(bench, held, share(bench, [1, 2, 3], address))
        mark = bench.cycle
        record = await bench.acquire(4, REQ_READ_UNIQUE, address)
        answered(record, RSP_DATA_E)
        found = snoops(bench, address, mark)
        expect(sorted((c, o) for _, c, o in found) == [(1, SNP_INVALID), (2, SNP_INVALID), (3, SNP_INVALID)],
               f"expected SnpInvalid to cores 1-3, saw {describe(found)}")
        read_count(bench, address, mark, expected)
    await bench.finish()


@cocotb.test()
@top_test
async def test_table_read_unique_owned(dut):
    bench = await start(dut, lines=[X, Y, Y_OUT])
    await bench.acquire(1, REQ_READ_UNIQUE, X)
    bench.l1[1].write(X)
    mark = bench.cycle
    record = await bench.acquire(2, REQ_READ_UNIQUE, X)
    answered(record, RSP_DATA_E)
    found = snoops(bench, X, mark)
    expect([(c, o) for _, c, o in found] == [(1, SNP_INVALID)], f"expected SnpInvalid to core 1, saw {describe(found)}")
    expect(not reads(bench, X, mark), "owner supplied dirty data, yet memory was read")

    # an owner in E may drop the line without data, and the request then reads the slice or memory
    bench.l1[5].config.evict_e_with_data = 0.0
    for address, held in ((Y, True), (Y_OUT, False)):
        expected = await set_up(bench, held, bench.acquire(5, REQ_READ_UNIQUE, address))
        mark = bench.cycle
        record = await bench.acquire(6, REQ_READ_UNIQUE, address)
        answered(record, RSP_DATA_E)
        read_count(bench, address, mark, expected, "owner gave no data, ")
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
    Z = line(0, 0x42, 0x300)
    X_HELD, Y_HELD, Z_HELD = line(0, 0x46, 0x100), line(1, 0x47, 0x200), line(0, 0x48, 0x300)
    bench = await start(dut, lines=[X, Y, Z, X_HELD, Y_HELD, Z_HELD])

    async def release_three(x, y, z):
        await bench.acquire(1, REQ_READ_UNIQUE, x)
        bench.l1[1].write(x, 0x1234)
        await bench.acquire(2, REQ_READ_UNIQUE, y)
        await share(bench, [3, 4], z)
        records = [bench.release(1, x), bench.release(2, y), bench.release(3, z)]
        await bench.wait_done(records)
        await bench.cycles(bench.latency + 20)

    # with allocation disabled the WriteBack misses the slice and is written to memory at once
    await allocation_off(bench)
    await release_three(X, Y, Z)
    expect(bench.mems[0].read_line(X) == 0x1234, "WriteBack data not in memory")
    expect(bench.model.stats["writes"] == 1, f"{bench.model.stats['writes']} memory writes, expected 1")

    # Held in the slice, the lines are not written at their releases, and the WriteBack reaches memory with
    # an LLC clean. An owner snoop marked Z_HELD dirty, so the clean writes it too, with its own data.
    held = await allocation_on(bench)
    await release_three(X_HELD, Y_HELD, Z_HELD)
    written = [address for address in (X_HELD, Y_HELD, Z_HELD) if bench.model.record(address).memory_written]
    expected = [] if held else [X_HELD]
    expect(written == expected, f"lines {[hex(a) for a in written]} written to memory at their releases, "
                                f"expected {[hex(a) for a in expected]}")
    await bench.settle_memory()
    await bench.cycles(bench.latency + 20)
    expect(bench.mems[0].read_line(X_HELD) == 0x1234, "WriteBack data not in memory after an LLC clean")
    expect(not bench.model.record(Y_HELD).memory_written, f"line {Y_HELD:#x}, which was only read, was written")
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
