import cocotb

from common import describe, expect, snoops, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, SNP_SHARED, make_line
from env.firmware import CODEWORD_W, ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, ERR_NAMES

OWNER, READER, LATE_READER = 1, 2, 3


HAMMING_BITS = 6
DATA_BITS = CODEWORD_W - HAMMING_BITS - 1


def positions():
    """Hamming position of each codeword bit: data bits on the positions that are not powers of two, counting
    from 3, Hamming bit j on 2^j, and the overall parity bit on 0."""
    data = [pos for pos in range(3, 64) if pos & (pos - 1)][:DATA_BITS]
    return data + [1 << j for j in range(HAMMING_BITS)] + [0]


POSITION = positions()


def bit_line(step, tag):
    return make_line(step & 1, 0x200 + step, tag)


async def expect_capture(firmware, cls, syndrome, address, what):
    state = await firmware.status()
    expect(state["error_valid"] and state["error_class"] == cls and not state["error_overflow"],
           f"capture {what}: {state}")
    expect(state["error_syndrome"] == syndrome, f"syndrome {state['error_syndrome']:#x} {what}, expected "
                                                f"{syndrome:#x}")
    expect(state["error_bank"] == address & 1, f"captured bank {state['error_bank']} {what}")
    mask = ~0 if cls == ERR_ECC_CORRECTED else (1 << 11) - 1
    expect(state["error_address"] >> 6 & mask == address & mask,
           f"captured address {state['error_address']:#x} {what}, line {address:#x}")


async def expect_counters(firmware, expected, what):
    counts = await firmware.counters()
    want = [expected.get(cls, 0) for cls in range(8)]
    expect(counts == want, f"error counters {dict(zip(ERR_NAMES, counts))} {what}, expected "
                           f"{dict(zip(ERR_NAMES, want))}")


@cocotb.test()
@top_test
@watchdog(150000)
async def test_ecc_every_bit_at_ports(dut):
    """A flip of each single codeword bit in a new entry is corrected, so the next reader snoops the owner and
    gets DataS, one corrected error is counted with the specified syndrome and the entry is scrubbed. A flip of
    each pair of neighbouring bits is uncorrectable, so the entry is dropped, the reader gets DataE from memory
    with no snoop, and one uncorrected error is counted with its syndrome."""
    single = [bit_line(bit, 0x340) for bit in range(CODEWORD_W)]
    double = [bit_line(bit, 0x341) for bit in range(CODEWORD_W)]
    bench, firmware = await start_with_firmware(dut, lines=single + double)
    await bench.cycles(INIT_WALK_CYCLES + 20)

    # SINGLE BITS
    for bit, address in enumerate(single):
        await firmware.clear_errors()
        await firmware.inject(address & 1, [bit])
        await bench.acquire(OWNER, REQ_READ_UNIQUE, address)
        bench.l1[OWNER].write(address)
        mark = bench.cycle
        record = await bench.acquire(READER, REQ_READ_SHARED, address)
        found = snoops(bench, address, mark)
        sent = [(core, opcode) for _, core, opcode in found]
        expect(record.rsp_opcode == RSP_DATA_S and sent == [(OWNER, SNP_SHARED)],
               f"bit {bit}: {record} got {RSP_NAMES.get(record.rsp_opcode)} with snoops {describe(found)}, "
               f"expected DataS after one SnpShared to core {OWNER}")
        await expect_counters(firmware, {ERR_ECC_CORRECTED: 1}, f"after a flip of bit {bit}")
        await expect_capture(firmware, ERR_ECC_CORRECTED, 0x40 | POSITION[bit], address, f"after a flip of bit {bit}")
        mark = bench.cycle
        record = await bench.acquire(LATE_READER, REQ_READ_SHARED, address)
        found = snoops(bench, address, mark)
        expect(record.rsp_opcode == RSP_DATA_S and not found,
               f"bit {bit}: the scrubbed entry gave {RSP_NAMES.get(record.rsp_opcode)} with snoops {describe(found)}")
        await expect_counters(firmware, {ERR_ECC_CORRECTED: 1}, f"after a lookup of the scrubbed bit {bit}")

    # NEIGHBOURING PAIRS
    for bit, address in enumerate(double):
        pair = [bit, (bit + 1) % CODEWORD_W]
        await firmware.clear_errors()
        await firmware.inject(address & 1, pair)
        await bench.acquire(OWNER, REQ_READ_UNIQUE, address)
        bench.l1[OWNER].write(address)
        bench.model.mark_incoherent(address)
        mark = bench.cycle
        record = await bench.acquire(READER, REQ_READ_SHARED, address)
        found = snoops(bench, address, mark)
        expect(record.rsp_opcode == RSP_DATA_E and not found,
               f"bits {pair}: {record} got {RSP_NAMES.get(record.rsp_opcode)} with snoops {describe(found)}, "
               "expected DataE from memory with the entry dropped")
        await expect_counters(firmware, {ERR_ECC_UNCORRECTED: 1}, f"after a flip of bits {pair}")
        syndrome = POSITION[pair[0]] ^ POSITION[pair[1]]
        await expect_capture(firmware, ERR_ECC_UNCORRECTED, syndrome, address, f"after a flip of bits {pair}")
    await firmware.clear_errors()
    await bench.finish()
