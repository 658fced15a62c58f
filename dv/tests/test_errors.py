import cocotb

from common import allocation_off, describe, expect, line, snoops, start, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import (
    REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_RESERVED, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, SNP_INVALID, SNP_SHARED,
)
from env.firmware import (
    ERR_DOMAIN, ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, ERR_MEM_READ, ERR_MEM_WRITE, ERR_NAMES, ERR_PROTOCOL,
    RWZ_ECC_INJ_CTRL, RWZ_ERR_ADDR_HI, RWZ_ERR_ADDR_LO, RWZ_ERR_INFO, RWZ_IRQ_STATUS, decode_status,
)

X = line(0, 0x50, 0x700)
Y = line(1, 0x51, 0x700)
Z = line(0, 0x52, 0x700)


@cocotb.test()
@top_test
@watchdog(40000)
async def test_memory_errors(dut):
    bench = await start(dut, lines=[X, Y, Z])
    # fills from an errored R stay poisoned in the slice and WriteBacks stay there too, so allocation is
    # disabled to reach the recovered memory and its failing B
    await allocation_off(bench)

    # SLVERR on R
    for address in (X, Y):
        bench.mems[address & 1].read_if.error_lines.add(address)
        bench.error_lines.add(address)
    records = [bench.request(1, REQ_READ_SHARED, X), bench.request(2, REQ_READ_UNIQUE, Y)]
    await bench.wait_done(records)
    for record in records:
        expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")
        expect(record.rsp_opcode == RSP_DATA_E, f"{record} not DataE")
    await bench.wait_done([bench.release(1, X), bench.release(2, Y)])
    for address in (X, Y):
        bench.mems[address & 1].read_if.error_lines.discard(address)
        bench.error_lines.discard(address)
    records = [bench.request(3, REQ_READ_SHARED, X), bench.request(4, REQ_READ_SHARED, Y)]
    await bench.wait_done(records)
    expect(all(r.err == 0 for r in records), "err flag stays after the memory recovered")

    # SLVERR on B is logged only
    bench.mems[0].write_if.error_lines.add(Z)
    await bench.acquire(1, REQ_READ_UNIQUE, Z)
    bench.l1[1].write(Z, 0x5555)
    await bench.wait_done([bench.release(1, Z)])
    await bench.cycles(bench.latency + 20)
    record = await bench.acquire(2, REQ_READ_SHARED, Z)
    expect(record.rsp_opcode == RSP_DATA_E and record.err == 0, f"{record} after a failed write")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_protocol_errors(dut):
    bench = await start(dut, lines=[X, Y, Z])

    # reserved opcode served as ReadShared
    record = await bench.acquire(5, REQ_RESERVED, X)
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataE")
    await bench.acquire(6, REQ_READ_UNIQUE, Y)
    mark = bench.cycle
    record = await bench.acquire(5, REQ_RESERVED, Y)
    expect(record.rsp_opcode == RSP_DATA_S, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataS")
    found = snoops(bench, Y, mark)
    expect([(c, o) for _, c, o in found] == [(6, SNP_SHARED)], f"expected SnpShared to core 6, saw {describe(found)}")

    # requests with the requester's bit set are served as if it were clear and never snoop the requester
    await bench.acquire(7, REQ_READ_SHARED, Z)
    await bench.acquire(8, REQ_READ_SHARED, Z)
    mark = bench.cycle
    record = await bench.acquire(7, REQ_READ_SHARED, Z)
    expect(record.rsp_opcode == RSP_DATA_S, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataS")
    record = await bench.acquire(8, REQ_READ_UNIQUE, Z)
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataE")
    found = snoops(bench, Z, mark)
    expect([(c, o) for _, c, o in found] == [(7, SNP_INVALID)], f"expected SnpInvalid to core 7, saw {describe(found)}")

    # snoop answers that no snoop asked for are sunk and dropped
    for tag in (0x00, 0x41, 0x7F):
        bench.l1[9].stray_answer(tag, bench.cycle)
    await bench.cycles(20)
    records = [bench.request(2, REQ_READ_SHARED, X), bench.request(3, REQ_READ_UNIQUE, Y)]
    await bench.wait_done(records)
    await bench.finish()


# ERROR LOG, COUNTERS AND INJECTION
async def error_state(firmware):
    counts = await firmware.counters()
    info = await firmware.read(RWZ_ERR_INFO)
    address = await firmware.read(RWZ_ERR_ADDR_LO) | (await firmware.read(RWZ_ERR_ADDR_HI) & 0xFF) << 32
    irq = await firmware.read(RWZ_IRQ_STATUS)
    return counts, decode_status(0, info, address), irq


def expect_counts(counts, expected, what):
    """The classes a step exercises first, then every other class at zero."""
    for cls, value in expected.items():
        expect(counts[cls] == value, f"{ERR_NAMES[cls]} counter {counts[cls]} {what}, expected {value}")
    want = [expected.get(cls, 0) for cls in range(8)]
    expect(counts == want, f"error counters {dict(zip(ERR_NAMES, counts))} {what}, expected "
                           f"{dict(zip(ERR_NAMES, want))}")


def expect_capture(state, cls, what, bank=None, address=None, core=None):
    expect(state["error_valid"], f"no error captured {what}")
    expect(state["error_class"] == cls, f"captured class {state['error_class']} {what}, expected {cls}")
    if bank is not None:
        expect(state["error_bank"] == bank, f"captured bank {state['error_bank']} {what}, expected {bank}")
    if address is not None:
        expect(state["error_address"] == address, f"captured address {state['error_address']:#x} {what}, "
                                                  f"expected {address:#x}")
    if core is not None:
        expect(state["error_core"] == core, f"captured core {state['error_core']} {what}, expected {core}")


@cocotb.test()
@top_test
@watchdog(40000)
async def test_ecc_corrected(dut):
    a = line(0, 0x150, 0x300)
    b = line(0, 0x150, 0x301)
    c = line(1, 0x151, 0x300)
    bench, firmware = await start_with_firmware(dut, lines=[a, b, c])
    await bench.cycles(INIT_WALK_CYCLES + 20)

    # one flipped bit in the entry that core 1's miss writes
    await firmware.inject(0, [3])
    await bench.acquire(1, REQ_READ_UNIQUE, a)
    bench.l1[1].write(a)
    ctrl = await firmware.read(RWZ_ECC_INJ_CTRL)
    expect(not ctrl & 1, f"RWZ_ECC_INJ_CTRL {ctrl:#x}: ARM did not clear itself when used")
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {}, "before the corrupted entry is read")

    # the next lookup of the set corrects it: data and snoop as usual, counted once, captured
    record = await bench.acquire(2, REQ_READ_SHARED, a)
    expect(record.rsp_opcode == RSP_DATA_S, f"{record} got {RSP_NAMES.get(record.rsp_opcode)} over a corrected "
                                            "entry, expected DataS after SnpShared to core 1")
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_ECC_CORRECTED: 1}, "after one lookup over one corrected way")
    expect_capture(state, ERR_ECC_CORRECTED, "after a corrected error", bank=0, address=a << 6)
    expect(state["error_syndrome"] != 0, "corrected error captured with a zero syndrome")
    expect(irq & 1 << ERR_ECC_CORRECTED, f"IRQ_STATUS {irq:#x} has no corrected-error bit")
    expect(not int(dut.node_irq.value), "node_irq high for a corrected error, which is not enabled at reset")

    # scrubbed: more lookups of the set find no error
    await bench.acquire(3, REQ_READ_SHARED, a)
    await bench.acquire(4, REQ_READ_UNIQUE, b)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_ECC_CORRECTED: 1}, "after lookups of the scrubbed set")

    # a second corrected error sets OVERFLOW and leaves the first capture
    await firmware.inject(1, [17])
    await bench.acquire(5, REQ_READ_SHARED, c)
    await bench.acquire(6, REQ_READ_SHARED, c)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_ECC_CORRECTED: 2}, "after a corrected error in each bank")
    expect_capture(state, ERR_ECC_CORRECTED, "after two corrected errors", bank=0, address=a << 6)
    expect(state["error_overflow"], "second error did not set OVERFLOW")
    await firmware.clear_errors()
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {}, "after clearing")
    expect(not state["error_valid"] and not irq & 0xFF, "capture or IRQ bits left after clearing")
    expect(state["error_address"] == 0 and state["error_way"] == 0 and state["error_syndrome"] == 0,
           f"captured fields left after writing 1 to RWZ_ERR_INFO.VALID: {state}")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_ecc_uncorrected(dut):
    a = line(1, 0x160, 0x310)
    b = line(1, 0x160, 0x311)
    bench, firmware = await start_with_firmware(dut, lines=[a, b])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.inject(1, [3, 20])
    await bench.acquire(1, REQ_READ_UNIQUE, a)
    bench.l1[1].write(a)
    expect(not int(dut.node_irq.value), "node_irq high before the corrupted entry is read")

    # the entry is dropped: core 2 misses and reads memory while core 1 keeps its dirty copy
    bench.model.mark_incoherent(a)
    mark = bench.cycle
    record = await bench.acquire(2, REQ_READ_SHARED, a)
    found = snoops(bench, a, mark)
    expect(not found, f"the dropped entry still snooped: {describe(found)}")
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)} after the entry "
                                            "was dropped, expected DataE from memory")
    expect(bench.l1[1].holds(a), "core 1 lost its copy although the dropped entry snooped nobody")
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_ECC_UNCORRECTED: 1}, "after one uncorrected entry")
    expect_capture(state, ERR_ECC_UNCORRECTED, "after an uncorrected error", bank=1)
    expect(state["error_address"] >> 6 & ((1 << 11) - 1) == a & ((1 << 11) - 1),
           f"captured address {state['error_address']:#x} does not carry the set and bank of line {a:#x}")
    expect(irq & 1 << ERR_ECC_UNCORRECTED, f"IRQ_STATUS {irq:#x} has no uncorrected-error bit")
    expect(int(dut.node_irq.value), "node_irq low after an uncorrected error, which is enabled at reset")
    await firmware.write(RWZ_IRQ_STATUS, 1 << ERR_ECC_UNCORRECTED)
    await bench.cycles(2)
    expect(not int(dut.node_irq.value), "node_irq still high after the uncorrected-error bit was cleared")

    # the set is usable afterwards and the dropped way is not found again
    await bench.acquire(3, REQ_READ_UNIQUE, b)
    await bench.acquire(4, REQ_READ_SHARED, b)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_ECC_UNCORRECTED: 1}, "after more lookups of the set")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_ecc_uncorrected_by_sweep(dut):
    a = line(0, 0x170, 0x320)
    b = line(1, 0x171, 0x320)
    bench, firmware = await start_with_firmware(dut, lines=[a, b])
    await bench.cycles(INIT_WALK_CYCLES + 20)

    # a MAINT range sweep finds the uncorrectable entry of core 1's line
    await firmware.inject(0, [1, 30])
    await bench.acquire(1, REQ_READ_UNIQUE, a)
    bench.l1[1].write(a)
    bench.model.mark_incoherent(a)
    page = (a << 6) >> 12 << 12
    await firmware.maint("clean_inv", "range", base=page, limit=page + 0xFFF)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_ECC_UNCORRECTED: 1}, "after the sweep met one uncorrectable entry")
    expect_capture(state, ERR_ECC_UNCORRECTED, "after the sweep's uncorrected error", bank=0)
    expect(irq & 1 << ERR_ECC_UNCORRECTED, f"IRQ_STATUS {irq:#x} has no uncorrected-error bit")
    await firmware.clear_errors()

    # a MOVE sweep finds one as well
    await firmware.inject(1, [2, 40])
    await bench.acquire(6, REQ_READ_UNIQUE, b)
    bench.model.mark_incoherent(b)
    await firmware.domain_move(core=6, to=1)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_ECC_UNCORRECTED: 1}, "after the MOVE sweep met one uncorrectable entry")
    expect_capture(state, ERR_ECC_UNCORRECTED, "after the MOVE sweep's uncorrected error", bank=1)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_ecc_injection_disarmed_by_rewrite(dut):
    """ECC injection armed for bank 1 and then rewritten, first to zero and then to ARM with bank 0. Two misses
    into one set of bank 1 after each rewrite must find no flipped bit, and two misses into a set of bank 0
    must then find the one that was moved there."""
    first, second = line(1, 0x1A0, 0x340), line(1, 0x1A0, 0x341)
    third, fourth = line(1, 0x1A2, 0x340), line(1, 0x1A2, 0x341)
    moved, reader = line(0, 0x1A4, 0x340), line(0, 0x1A4, 0x341)
    bench, firmware = await start_with_firmware(dut, lines=[first, second, third, fourth, moved, reader])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.clear_errors()

    # disarmed by a write of zero
    await firmware.inject(1, [3])
    await firmware.write(RWZ_ECC_INJ_CTRL, 0)
    ctrl = await firmware.read(RWZ_ECC_INJ_CTRL)
    expect(ctrl == 0, f"RWZ_ECC_INJ_CTRL reads {ctrl:#x} after a write of zero")
    await bench.acquire(0, REQ_READ_SHARED, first)
    await bench.acquire(1, REQ_READ_SHARED, second)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {}, "after two misses into one set of bank 1 with the injection disarmed")
    expect(not state["error_valid"], f"error captured with the injection disarmed: {state}")

    # moved to the other bank
    await firmware.inject(1, [3])
    await firmware.write(RWZ_ECC_INJ_CTRL, 1)
    ctrl = await firmware.read(RWZ_ECC_INJ_CTRL)
    expect(ctrl == 1, f"RWZ_ECC_INJ_CTRL reads {ctrl:#x} after a write of ARM with bank 0")
    await bench.acquire(2, REQ_READ_SHARED, third)
    await bench.acquire(3, REQ_READ_SHARED, fourth)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {}, "after two misses into one set of bank 1 with the injection moved to bank 0")
    await bench.acquire(4, REQ_READ_SHARED, moved)
    ctrl = await firmware.read(RWZ_ECC_INJ_CTRL)
    expect(not ctrl & 1, f"RWZ_ECC_INJ_CTRL {ctrl:#x}: ARM did not clear itself when used in bank 0")
    await bench.acquire(5, REQ_READ_SHARED, reader)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_ECC_CORRECTED: 1}, "after two misses into one set of bank 0 with the injection "
                                                  "moved there")
    expect_capture(state, ERR_ECC_CORRECTED, "after the moved injection", bank=0, address=moved << 6)
    await firmware.clear_errors()
    await bench.finish()


async def domain_case(bench, firmware, strict):
    """Core 3 is in domain 1 and holds lines that cores of domain 0 then request."""
    base = 0x180 + 8 * strict
    owned, unique, shared = (line(bank, base + index, 0x330) for index, bank in enumerate((0, 1, 0)))
    await firmware.mode(strict)
    await firmware.clear_errors()
    await bench.acquire(3, REQ_READ_SHARED, owned)
    await bench.acquire(3, REQ_READ_SHARED, unique)
    # shared by two domain-0 cores first, so core 3's read finds it not owned
    await bench.acquire(7, REQ_READ_SHARED, shared)
    await bench.acquire(8, REQ_READ_SHARED, shared)
    await bench.acquire(3, REQ_READ_SHARED, shared)
    mark = bench.cycle

    # ReadShared of a line owned by the out-of-domain core: a violation, SnpShared only in strict mode
    first = await bench.acquire(1, REQ_READ_SHARED, owned)
    expect(first.rsp_opcode == RSP_DATA_S, f"{first} got {RSP_NAMES.get(first.rsp_opcode)}, expected DataS")
    found = [(core, opcode) for _, core, opcode in snoops(bench, owned, mark)]
    want = [(3, SNP_SHARED)] if strict else []
    expect(found == want, f"strict={strict}: ReadShared of a line owned out of domain snooped {found}, "
                          f"expected {want}")

    # ReadUnique with an out-of-domain holder: a violation, SnpInvalid only in strict mode
    second = await bench.acquire(2, REQ_READ_UNIQUE, unique)
    found = [(core, opcode) for _, core, opcode in snoops(bench, unique, mark)]
    want = [(3, SNP_INVALID)] if strict else []
    expect(found == want, f"strict={strict}: ReadUnique with an out-of-domain holder snooped {found}, "
                          f"expected {want}")
    expect(bench.l1[3].holds(unique) != bool(strict), f"strict={strict}: core 3 copy of the ReadUnique line")

    # ReadShared of a shared line with an out-of-domain sharer: no snoop and no violation
    await bench.acquire(4, REQ_READ_SHARED, shared)
    found = snoops(bench, shared, mark)
    expect(not found, f"ReadShared of a line shared out of domain snooped {describe(found)}")

    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_DOMAIN: 2}, f"with strict={strict} after two lookups with out-of-domain holders")
    expect_capture(state, ERR_DOMAIN, f"strict={strict}", bank=owned & 1, address=owned << 6, core=1)
    expect(irq & 1 << ERR_DOMAIN, f"IRQ_STATUS {irq:#x} has no domain-violation bit")
    if not strict:
        for address in (owned, unique):
            bench.model.mark_incoherent(address)
    return first, second


@cocotb.test()
@top_test
@watchdog(60000)
async def test_domain_violations(dut):
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.domain_move(core=3, to=1)
    await firmware.clear_errors()
    await domain_case(bench, firmware, strict=0)
    await domain_case(bench, firmware, strict=1)
    await firmware.mode(0)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_memory_error_log(dut):
    bench, firmware = await start_with_firmware(dut, lines=[X, Y, Z])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    # Z's WriteBack must reach memory for its failing B
    await allocation_off(bench)
    for address in (X, Y):
        bench.mems[address & 1].read_if.error_lines.add(address)
        bench.error_lines.add(address)
    records = [bench.request(1, REQ_READ_SHARED, X)]
    await bench.wait_done(records)
    records.append(await bench.acquire(2, REQ_READ_UNIQUE, Y))
    for record in records:
        expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_MEM_READ: 2}, "after two failed reads")
    expect_capture(state, ERR_MEM_READ, "after a failed read", bank=X & 1, address=X << 6)
    expect(irq & 1 << ERR_MEM_READ, f"IRQ_STATUS {irq:#x} has no memory-read bit")
    for address in (X, Y):
        bench.mems[address & 1].read_if.error_lines.discard(address)
        bench.error_lines.discard(address)
    await bench.wait_done([bench.release(1, X), bench.release(2, Y)])
    await firmware.clear_errors()

    bench.mems[0].write_if.error_lines.add(Z)
    await bench.acquire(1, REQ_READ_UNIQUE, Z)
    bench.l1[1].write(Z)
    await bench.wait_done([bench.release(1, Z)])
    await bench.cycles(bench.latency + 40)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_MEM_WRITE: 1}, "after one failed write")
    expect_capture(state, ERR_MEM_WRITE, "after a failed write", bank=0, address=Z << 6)
    bench.mems[0].write_if.error_lines.discard(Z)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_protocol_error_log(dut):
    bench, firmware = await start_with_firmware(dut, lines=[X, Y, Z])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await bench.acquire(5, REQ_RESERVED, X)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_PROTOCOL: 1}, "after a reserved opcode")
    expect_capture(state, ERR_PROTOCOL, "after a reserved opcode", bank=X & 1, address=X << 6, core=5)
    await bench.acquire(7, REQ_READ_SHARED, Z)
    await bench.acquire(8, REQ_READ_SHARED, Z)
    await bench.acquire(7, REQ_READ_SHARED, Z)
    await bench.acquire(8, REQ_READ_UNIQUE, Z)
    for tag in (0x00, 0x41):
        bench.l1[9].stray_answer(tag, bench.cycle)
    await bench.cycles(40)
    counts, state, irq = await error_state(firmware)
    expect_counts(counts, {ERR_PROTOCOL: 5}, "after a reserved opcode, two requests with the bit set and two "
                                             "stray snoop answers")
    expect(state["error_overflow"], "later protocol errors did not set OVERFLOW")
    await bench.finish()
