import cocotb

from common import allocation_off, describe, expect, line, snoops, start, top_test
from env.channels import (
    REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S, RSP_NAMES,
    SRSP_NO_COPY, SRSP_RELEASE_PENDING, make_line,
)


async def owned_dirty(bench, core, address, value):
    await bench.acquire(core, REQ_READ_UNIQUE, address)
    bench.l1[core].write(address, value)


def answers(bench, core, address):
    return [answer["kind"] for cycle, kind, c, answer in bench.events
            if kind == "srsp" and c == core and answer["line"] == address]


async def crossing(bench, address, opcode, snoop_offset, relcomp_hold, owner=1, requester=2, release_first=False):
    """Owner holds the line dirty, requester's snoop waits at the owner's port, then the owner writes back.

    The owner's SNP port opens snoop_offset cycles after the WriteBack is queued and RelComp is held for
    relcomp_hold cycles after that, which sets the order of RelComp and the snoop at the owner.

    With release_first set, a busy bank may look the request up after the WriteBack. The owner is then never
    snooped and the request misses, so it gets DataE. The third value returned says whether the owner was snooped.
    """
    value = bench.random.getrandbits(512)
    await owned_dirty(bench, owner, address, value)
    owner_l1 = bench.l1[owner]
    owner_l1.snp_block = True
    record = bench.request(requester, opcode, address)
    await bench.cycles(30)
    owner_l1.rsp_block = relcomp_hold > 0
    release = bench.release(owner, address)
    await bench.cycles(max(0, snoop_offset))
    owner_l1.snp_block = False
    await bench.cycles(relcomp_hold)
    owner_l1.rsp_block = False
    await bench.wait_done([record, release])
    crossed = bool(bench.snoops_to(owner, record.accepted, address))
    expected = RSP_DATA_S if opcode == REQ_READ_SHARED and (crossed or not release_first) else RSP_DATA_E
    expect(record.rsp_opcode == expected, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected "
           f"{RSP_NAMES.get(expected)} with the owner {'snooped' if crossed else 'not snooped'}")
    expect(record.data == value, f"{record} did not get the written-back data")
    return record, release, crossed


@cocotb.test()
@top_test
async def test_wb_crossing_snoop_relcomp_first(dut):
    bench = await start(dut)
    for index, opcode in enumerate((REQ_READ_SHARED, REQ_READ_UNIQUE)):
        address = line(index, 0x80 + index, 0x10)
        await crossing(bench, address, opcode, snoop_offset=150, relcomp_hold=0)
        expect(answers(bench, 1, address)[-1:] == [SRSP_NO_COPY],
               f"owner answered {answers(bench, 1, address)}, expected NoCopy after its RelComp")
    await bench.finish()


@cocotb.test()
@top_test
async def test_wb_crossing_snoop_snoop_first(dut):
    bench = await start(dut)
    for index, opcode in enumerate((REQ_READ_SHARED, REQ_READ_UNIQUE)):
        address = line(index, 0x90 + index, 0x10)
        await crossing(bench, address, opcode, snoop_offset=0, relcomp_hold=120)
        expect(answers(bench, 1, address)[-1:] == [SRSP_RELEASE_PENDING],
               f"owner answered {answers(bench, 1, address)}, expected ReleasePending")
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr4_writeback_crossing_snoop(dut):
    bench = await start(dut, srsp_delay=(0, 0))
    index = 0
    for opcode in (REQ_READ_SHARED, REQ_READ_UNIQUE):
        for snoop_offset in range(0, 8):
            for relcomp_hold in (0, 3, 40):
                address = line(index & 1, 0xA0 + index, 0x20)
                await crossing(bench, address, opcode, snoop_offset, relcomp_hold)
                index += 1
    await bench.finish()


@cocotb.test()
@top_test
async def test_wb_crossing_back_invalidation(dut):
    bench = await start(dut)
    for round_index, delay in enumerate((0, 2, 4, 6, 10)):
        set_index = 0x200 + round_index
        lines = [make_line(0, set_index, 0x400 + way) for way in range(16)]
        await bench.wait_done([bench.request(core, REQ_READ_UNIQUE, address) for core, address in enumerate(lines)])
        for core, address in enumerate(lines):
            bench.l1[core].write(address)
        for l1 in bench.l1:
            l1.snp_block = True
        newcomer = bench.request(0, REQ_READ_SHARED, make_line(0, set_index, 0x500))
        await bench.cycles(delay)
        releases = [bench.release(core, address) for core, address in enumerate(lines)]
        await bench.cycles(20)
        for l1 in bench.l1:
            l1.snp_block = False
        await bench.wait_done([newcomer] + releases)
        expect(newcomer.rsp_opcode == RSP_DATA_E, f"{newcomer} got {RSP_NAMES.get(newcomer.rsp_opcode)}")
    await bench.finish()


@cocotb.test()
@top_test
async def test_clean_unique_losing_copy(dut):
    bench = await start(dut)
    for index in range(6):
        address = line(index & 1, 0xC0 + index, 0x30)
        first, second = 2 * index % 16, (2 * index + 1) % 16
        await bench.acquire(first, REQ_READ_SHARED, address)
        await bench.acquire(second, REQ_READ_SHARED, address)
        records = [bench.request(first, REQ_CLEAN_UNIQUE, address),
                   bench.request(second, REQ_CLEAN_UNIQUE, address)]
        await bench.wait_until(lambda: any(r.done >= 0 for r in records), 3000, "the first CleanUnique")
        winner = next(r for r in records if r.done >= 0)
        loser = next(r for r in records if r is not winner)
        value = bench.random.getrandbits(512)
        bench.l1[winner.core].write(address, value)
        await bench.wait_done([loser])
        expect(winner.rsp_opcode == RSP_COMP_E, f"{winner} got {RSP_NAMES.get(winner.rsp_opcode)}")
        expect(loser.rsp_opcode == RSP_DATA_E, f"{loser} got {RSP_NAMES.get(loser.rsp_opcode)}, expected DataE")
        expect(loser.data == value, f"{loser} did not get the winner's data")
        found = snoops(bench, address, winner.accepted)
        expect(any(core == loser.core for _, core, _ in found), f"loser was never snooped: {describe(found)}")
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr9_read_queue_collision(dut):
    """A read left by an owner's crossing release meets a miss whose read leaves at its lookup."""
    bench = await start(dut)
    # a line held in the slice would serve the crossing read with no AR, so allocation is disabled
    await allocation_off(bench)
    index = 0
    gaps = []

    # The crossing read waits for the WriteBack's B, so it leaves about 80 cycles after the owner's answer. The
    # offsets run from well before to well after the cycle where both reads reach the read queue together.
    for offset in range(72, 92):
        owned = line(0, 0x300 + index, 0x30)
        miss = line(0, 0x340 + index, 0x30)
        index += 1
        await owned_dirty(bench, 1, owned, bench.random.getrandbits(512))
        bench.l1[1].snp_block = True
        crossing_request = bench.request(2, REQ_READ_SHARED, owned)
        await bench.cycles(30)
        release = bench.release(1, owned)
        await bench.wait_done([release])
        bench.l1[1].snp_block = False
        await bench.cycles(offset)
        miss_request = bench.request(3, REQ_READ_UNIQUE, miss)
        await bench.wait_done([crossing_request, miss_request])
        starts = []
        for address in (owned, miss):
            found = [c for c, b, a in bench.ar_starts if a == address and c >= crossing_request.accepted]
            expect(len(found) == 1, f"{len(found)} reads of line {address:#x} at offset {offset}, expected 1")
            starts += found[:1]
        bench.log.info("offset %d: crossing read AR at %d, miss read AR at %d", offset, *starts)
        if len(starts) == 2:
            gaps.append(starts[0] - starts[1])
    expect(any(gap > 0 for gap in gaps) and any(gap < 0 for gap in gaps),
           f"the crossing read always left on the same side of the miss's read (AR gaps {gaps}), so the two never "
           "met at the read queue")
    await bench.finish()
