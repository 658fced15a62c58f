import cocotb

from common import expect, line, start, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import (
    REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, SRSP_DATA_INVALID, SRSP_DATA_SHARED,
    SRSP_NO_COPY, SRSP_RELEASE_PENDING, SRSP_SHARED, make_line,
)
from test_crossing import answers

KIND_NAMES = {SRSP_NO_COPY: "NoCopy", SRSP_SHARED: "Shared", SRSP_DATA_SHARED: "DataShared",
              SRSP_DATA_INVALID: "DataInvalid", SRSP_RELEASE_PENDING: "ReleasePending"}


def dirty_flags(bench, core, address):
    return [answer["dirty"] for cycle, kind, c, answer in bench.events
            if kind == "srsp" and c == core and answer["line"] == address]


def expect_answer(bench, core, address, kind, dirty=None):
    found = answers(bench, core, address)
    expect(found[-1:] == [kind], f"core {core} answered {[KIND_NAMES.get(k, k) for k in found]} for line "
                                 f"{address:#x}, expected {KIND_NAMES[kind]}")
    if dirty is not None:
        flag = dirty_flags(bench, core, address)[-1]
        expect(flag == dirty, f"core {core} answered line {address:#x} with dirty={flag}, expected {dirty}")


def expect_response(record, opcode):
    expect(record.rsp_opcode == opcode,
           f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected {RSP_NAMES[opcode]}")


async def release_crossing(bench, address, opcode, dirty, snoop_offset, relcomp_hold, owner=1, requester=2):
    """The owner's release is queued while the requester's snoop waits at its port.

    The owner's SNP port opens snoop_offset cycles after the release is queued and its RelComp is held for
    relcomp_hold cycles after that, which sets the order of RelComp, the release's lookup and the snoop.
    """
    await bench.acquire(owner, REQ_READ_UNIQUE, address)
    if dirty:
        bench.l1[owner].write(address)
    owner_l1 = bench.l1[owner]
    owner_l1.snp_block = True
    record = bench.request(requester, opcode, address)
    await bench.cycles(30)
    owner_l1.rsp_block = relcomp_hold > 0
    release = bench.release(owner, address)
    await bench.cycles(snoop_offset)
    owner_l1.snp_block = False
    await bench.cycles(relcomp_hold)
    owner_l1.rsp_block = False
    await bench.wait_done([record, release])
    expect_response(record, RSP_DATA_S if opcode == REQ_READ_SHARED else RSP_DATA_E)
    return record


async def bi_crossing(bench, set_index, dirty, snoop_offset, relcomp_hold):
    """Sixteen cores fill one set, a newcomer's miss needs a BI, and every core releases its line while the
    BI's snoop waits at its port."""
    lines = [make_line(0, set_index, 0x400 + way) for way in range(16)]
    await bench.wait_done([bench.request(core, REQ_READ_UNIQUE, address) for core, address in enumerate(lines)])
    for core, address in enumerate(lines):
        if dirty:
            bench.l1[core].write(address)
        bench.l1[core].snp_block = True
    newcomer = bench.request(0, REQ_READ_SHARED, make_line(0, set_index, 0x500))
    await bench.cycles(20)
    for l1 in bench.l1:
        l1.rsp_block = relcomp_hold > 0
    releases = [bench.release(core, address) for core, address in enumerate(lines)]
    await bench.cycles(snoop_offset)
    for l1 in bench.l1:
        l1.snp_block = False
    await bench.cycles(relcomp_hold)
    for l1 in bench.l1:
        l1.rsp_block = False
    await bench.wait_done([newcomer] + releases)
    expect_response(newcomer, RSP_DATA_E)


@cocotb.test()
@top_test
@watchdog(40000)
async def test_cover_snoop_answers(dut):
    """Each answer an owner or a sharer gives in a coherent node, and the data the requester gets."""
    bench = await start(dut)
    lines = [line(index & 1, 0x50 + index, 0x600) for index in range(6)]

    # owner in E and M, snooped by ReadShared and ReadUnique
    cases = ((REQ_READ_SHARED, False, SRSP_DATA_SHARED), (REQ_READ_SHARED, True, SRSP_DATA_SHARED),
             (REQ_READ_UNIQUE, True, SRSP_DATA_INVALID), (REQ_READ_UNIQUE, False, SRSP_DATA_INVALID))
    for address, (opcode, dirty, kind) in zip(lines, cases):
        await bench.acquire(1, REQ_READ_UNIQUE, address)
        if dirty:
            bench.l1[1].write(address)
        record = await bench.acquire(2, opcode, address)
        expect_answer(bench, 1, address, kind, int(dirty))
        expect_response(record, RSP_DATA_S if opcode == REQ_READ_SHARED else RSP_DATA_E)

    # an E owner that drops the line without data
    bench.l1[1].config.evict_e_with_data = 0.0
    await bench.acquire(1, REQ_READ_UNIQUE, lines[4])
    record = await bench.acquire(2, REQ_READ_UNIQUE, lines[4])
    expect_answer(bench, 1, lines[4], SRSP_NO_COPY)
    expect_response(record, RSP_DATA_E)

    # two sharers invalidated by a ReadUnique
    for core in (1, 2):
        await bench.acquire(core, REQ_READ_SHARED, lines[5])
    record = await bench.acquire(3, REQ_READ_UNIQUE, lines[5])
    for core in (1, 2):
        expect_answer(bench, core, lines[5], SRSP_NO_COPY)
    expect_response(record, RSP_DATA_E)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(120000)
async def test_cover_release_crossings(dut):
    """WriteBacks and Evicts that cross a request's snoop or a BI in each order, from owners and sharers."""
    bench = await start(dut, srsp_delay=(0, 0))
    orders = ((150, 0), (0, 40), (4, 40), (30, 80), (60, 100))
    index = 0
    for dirty in (False, True):
        for opcode in (REQ_READ_SHARED, REQ_READ_UNIQUE):
            for snoop_offset, relcomp_hold in orders:
                address = line(index & 1, 0xB0 + index, 0x40)
                index += 1
                await release_crossing(bench, address, opcode, dirty, snoop_offset, relcomp_hold)
    pending = [c for cycle, name, c, answer in bench.events
               if name == "srsp" and answer["kind"] == SRSP_RELEASE_PENDING]
    expect(pending, "no owner answered ReleasePending")

    # a sharer evicts while a ReadUnique snoops it
    for delay in (0, 2, 4):
        address = line(index & 1, 0xB0 + index, 0x40)
        index += 1
        for core in (4, 5):
            await bench.acquire(core, REQ_READ_SHARED, address)
        bench.l1[4].snp_block = True
        record = bench.request(6, REQ_READ_UNIQUE, address)
        await bench.cycles(20)
        release = bench.release(4, address)
        await bench.cycles(delay)
        bench.l1[4].snp_block = False
        await bench.wait_done([record, release])
        expect_response(record, RSP_DATA_E)

    for round_index, (dirty, (snoop_offset, relcomp_hold)) in enumerate(
            (dirty, order) for dirty in (False, True) for order in orders):
        await bi_crossing(bench, 0x220 + round_index, dirty, snoop_offset, relcomp_hold)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_cover_snoop_answers_out_of_domain(dut):
    """A holder that the filter no longer counts as owner answers with data or Shared after a skipped lookup."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.domain_move(core=3, to=1)
    dirty_line = line(0, 0x70, 0x700)
    clean_line = line(1, 0x71, 0x700)
    shared_line = line(0, 0x72, 0x700)

    # Non-strict ReadShared skips the out-of-domain owner and leaves the line unowned. The strict
    # ReadUnique after it snoops that holder, which answers with its data as a non-owner.
    for address, dirty in ((dirty_line, True), (clean_line, False)):
        await bench.acquire(3, REQ_READ_UNIQUE, address)
        if dirty:
            bench.l1[3].write(address)
        await firmware.mode(0)
        await bench.acquire(1, REQ_READ_SHARED, address)
        bench.model.mark_incoherent(address)
        await firmware.mode(1)
        record = await bench.acquire(2, REQ_READ_UNIQUE, address)
        expect_answer(bench, 3, address, SRSP_DATA_INVALID, int(dirty))
        expect_answer(bench, 1, address, SRSP_NO_COPY)
        expect_response(record, RSP_DATA_E)

    # Core 3 keeps S after a non-strict ReadUnique skips it, and the strict ReadShared of the new
    # owner's line then snoops core 3 as a sharer.
    await bench.acquire(3, REQ_READ_SHARED, shared_line)
    await bench.acquire(5, REQ_READ_SHARED, shared_line)
    await firmware.mode(0)
    await bench.acquire(1, REQ_READ_UNIQUE, shared_line)
    bench.model.mark_incoherent(shared_line)
    await firmware.mode(1)
    record = await bench.acquire(2, REQ_READ_SHARED, shared_line)
    expect_answer(bench, 3, shared_line, SRSP_SHARED)
    expect_response(record, RSP_DATA_S)

    await firmware.mode(0)
    await bench.finish()
