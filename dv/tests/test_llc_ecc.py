import random

import cocotb

from common import expect, reads, seed, top_test, watchdog
from env.bypass import LINE_BYTES, OKAY, RESP_NAMES, SLVERR
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, line_bank, make_line
from env.firmware import RWZ_IRQ_STATUS
from test_llc_bypass import line_burst, open_window, window_lines
from test_llc_common import (
    ARRAY_DATA, ARRAY_TAG, LLC_CLASSES, RWZ_LLC_ERR_INFO, RWZ_LLC_INJ_CTRL, LLC_DATA_CORRECTED, LLC_DATA_UNCORRECTED,
    LLC_TAG_CORRECTED, LLC_TAG_UNCORRECTED, irq_bit, note_bypass_write, start_slice, start_slice_bypass,
)

TAG_SINGLE = [3]
TAG_DOUBLE = [3, 9]
WORD = 3


def rises(after, before, error_class):
    return after[error_class] - before[error_class]


async def expect_counts(llc, before, wanted, what):
    after = await llc.counts()
    for error_class in LLC_CLASSES:
        llc.expect(rises(after, before, error_class) == wanted.get(error_class, 0),
                   f"class {error_class} rose by {rises(after, before, error_class)} {what}, expected "
                   f"{wanted.get(error_class, 0)}")
    return after


async def expect_capture(llc, error_class, bank, line, what, way=None, word=None, set_only=False):
    captured = await llc.captured()
    llc.expect(captured["valid"], f"no LLC error captured {what}")
    llc.expect(captured["class"] == error_class, f"captured class {captured['class']} {what}, expected {error_class}")
    llc.expect(captured["bank"] == bank, f"captured bank {captured['bank']} {what}, expected {bank}")
    mask = (1 << 11) - 1 if set_only else (1 << 34) - 1
    llc.expect(captured["address"] >> 6 & mask == line & mask,
               f"captured address {captured['address']:#x} {what}, expected line {line:#x}")
    llc.expect(captured["syndrome"] != 0, f"captured syndrome is zero {what}")
    if word is not None:
        llc.expect(captured["word"] == word, f"captured word {captured['word']} {what}, expected {word}")
    if way is not None:
        llc.expect(captured["way"] == way, f"captured way {captured['way']} {what}, expected {way}")
    return captured


# TAG ERRORS
@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_ecc_tag_corrected(dut):
    address = make_line(1, 0x380, 0x10)
    bench, llc = await start_slice(dut, [address])
    await llc.clear_counts()
    before = await llc.counts()
    await llc.inject(1, ARRAY_TAG, TAG_SINGLE)
    await llc.held_clean(0, address)
    await llc.injection_used()
    record = await bench.acquire(1, REQ_READ_SHARED, address)
    llc.no_read(record, "with a corrected tag ")
    await bench.wait_done([bench.release(1, address)])
    after = await expect_counts(llc, before, {LLC_TAG_CORRECTED: 1}, "after lookups of a corrected tag")
    await expect_capture(llc, LLC_TAG_CORRECTED, 1, address, "after a corrected tag")
    status = await llc.fw.read(RWZ_IRQ_STATUS)
    llc.expect(status & irq_bit(LLC_TAG_CORRECTED), f"IRQ_STATUS {status:#x} lacks the corrected-tag bit")

    # the lookup's write scrubbed it
    for core in (2, 3):
        record = await bench.acquire(core, REQ_READ_SHARED, address)
        llc.no_read(record, "after the scrub ")
        await bench.wait_done([bench.release(core, address)])
    await expect_counts(llc, after, {}, "after the scrub")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_ecc_tag_uncorrected(dut):
    address = make_line(0, 0x384, 0x10)
    bench, llc = await start_slice(dut, [address])
    await llc.clear_counts()
    before = await llc.counts()
    rises_before = len(bench.irq_rises)
    await llc.inject(0, ARRAY_TAG, TAG_DOUBLE)
    await llc.held_clean(0, address)
    await llc.injection_used()
    # the Evict's lookup dropped the way, so the line misses
    record = await bench.acquire(1, REQ_READ_SHARED, address)
    llc.one_read(record, "after its way was dropped ")
    await bench.wait_done([bench.release(1, address)])
    await expect_counts(llc, before, {LLC_TAG_UNCORRECTED: 1}, "after an uncorrectable tag")
    await expect_capture(llc, LLC_TAG_UNCORRECTED, 0, address, "after an uncorrectable tag", set_only=True)
    status = await llc.fw.read(RWZ_IRQ_STATUS)
    llc.expect(status & irq_bit(LLC_TAG_UNCORRECTED), f"IRQ_STATUS {status:#x} lacks the uncorrected-tag bit")
    llc.expect(len(bench.irq_rises) > rises_before, "node_irq did not rise for an uncorrected tag error")

    await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(LLC_TAG_UNCORRECTED))
    await llc.finish()


# DATA ERRORS
async def data_error_test(dut, double):
    lines = window_lines(0x100, 2)
    bench, llc = await start_slice_bypass(dut, lines)
    rng = random.Random(seed() * 59 + double)
    await open_window(bench)
    await llc.clear_counts()
    wanted = LLC_DATA_UNCORRECTED if double else LLC_DATA_CORRECTED
    bits = [11, 40] if double else [11]
    for index, line in enumerate(lines):
        bank = line_bank(line)
        before = await llc.counts()
        rises_before = len(bench.irq_rises)
        await llc.inject(bank, ARRAY_DATA, bits, word=WORD)
        await llc.held_clean(index, line)
        await llc.injection_used()

        if double:
            llc.expect_error_on(line)
        record = await bench.acquire(4 + index, REQ_READ_SHARED, line)
        llc.no_read(record, "with an injected data error ")
        if double:
            llc.expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")
        else:
            expect(not record.err, f"{record} has the error flag for a corrected word")
        await bench.wait_done([bench.release(record.core, line)])
        await expect_counts(llc, before, {wanted: 1}, "after a core read")
        await expect_capture(llc, wanted, bank, line, "after a core read", word=WORD)
        await llc.write(RWZ_LLC_ERR_INFO, 1)

        burst = await bench.run_burst(line_burst(rng, False, line), check=not double)
        responses = [resp for _, resp, _ in burst.rdata]
        if double:
            llc.expect(responses == [SLVERR, SLVERR], f"bypass read of line {line:#x} answered "
                                                      f"{[RESP_NAMES[r] for r in responses]}, expected SLVERR")
            bench.error_lines.discard(line)
        else:
            expect(responses == [OKAY, OKAY], f"bypass read of line {line:#x} answered {responses}")
        found = [cycle for cycle in reads(bench, line, burst.queued) if cycle <= burst.done]
        llc.expect(not found, f"bypass read of held line {line:#x} made AR at {found}")
        after = await llc.counts()
        # a corrected line was scrubbed by the core read, and an uncorrectable one flags each read
        llc.expect(rises(after, before, wanted) == (2 if double else 1),
                   f"class {wanted} rose by {rises(after, before, wanted)} after the bypass read")
        status = await llc.fw.read(RWZ_IRQ_STATUS)
        llc.expect(status & irq_bit(wanted), f"IRQ_STATUS {status:#x} lacks the bit of class {wanted}")
        if double:
            llc.expect(len(bench.irq_rises) > rises_before, "node_irq did not rise for an uncorrected data error")
            # a full write replaces the line with good check bits
            full = await bench.run_burst(line_burst(rng, True, line, full=True))
            expect(full.resp == OKAY, f"{full} answered {RESP_NAMES.get(full.resp)}")
            note_bypass_write(bench, line)
            await bench.run_burst(line_burst(rng, False, line))
        # the bypass read captured its own error, which would hide the next line's capture
        await llc.write(RWZ_LLC_ERR_INFO, 1)
        await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(wanted))
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_ecc_data_corrected(dut):
    await data_error_test(dut, double=False)


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_ecc_data_uncorrected(dut):
    await data_error_test(dut, double=True)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_dirty_victim_data_error(dut):
    bank = 0
    corrected, uncorrectable = make_line(bank, 0x390, 0x10), make_line(bank, 0x392, 0x10)
    pins = [make_line(bank, set_index, tag) for set_index in (0x390, 0x392) for tag in range(0x40, 0x48)]
    bench, llc = await start_slice(dut, [corrected, uncorrectable] + pins)
    await llc.clear_counts()
    for victim, bits in ((corrected, [13]), (uncorrectable, [13, 50])):
        before = await llc.counts()
        rises_before = len(bench.irq_rises)
        await bench.acquire(0, REQ_READ_UNIQUE, victim)
        bench.l1[0].write(victim)
        value = bench.model.golden(victim)
        await llc.inject(bank, ARRAY_DATA, bits, word=WORD)
        await bench.wait_done([bench.release(0, victim)])
        await llc.injection_used()
        if victim == uncorrectable:
            # the bad word reaches memory undefined, so the model leaves the line alone
            bench.model.mark_incoherent(victim)
        begin = await llc.evict_through_pins(victim, 1)
        llc.writes(victim, begin, 1, what="a dirty victim with a data error ")
        memory = bench.mems[bank].read_line(victim).to_bytes(LINE_BYTES, "little")
        expected = value.to_bytes(LINE_BYTES, "little")
        if victim == corrected:
            llc.expect(memory == expected, f"memory of victim {victim:#x} is not its corrected data")
            await expect_counts(llc, before, {LLC_DATA_CORRECTED: 1}, "after a corrected dirty victim")
            await expect_capture(llc, LLC_DATA_CORRECTED, bank, victim, "after a corrected dirty victim", word=WORD)
        else:
            good = [word for word in range(8) if word != WORD]
            llc.expect(all(memory[8 * w:8 * w + 8] == expected[8 * w:8 * w + 8] for w in good),
                       f"memory of victim {victim:#x} lost words other than the uncorrectable word {WORD}")
            await expect_counts(llc, before, {LLC_DATA_UNCORRECTED: 1}, "after an uncorrectable dirty victim")
            await expect_capture(llc, LLC_DATA_UNCORRECTED, bank, victim, "after an uncorrectable dirty victim",
                                 word=WORD)
            llc.expect(len(bench.irq_rises) > rises_before, "node_irq did not rise for the uncorrectable victim")
            await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(LLC_DATA_UNCORRECTED))
        await llc.write(RWZ_LLC_ERR_INFO, 1)
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_merge_data_error(dut):
    """A strobed bypass write into a held line with an uncorrectable word that it does not cover."""
    line = window_lines(0x110, 1)[0]
    bench, llc = await start_slice_bypass(dut, [line])
    rng = random.Random(seed() * 59 + 5)
    await open_window(bench)
    await llc.clear_counts()
    bank = line_bank(line)
    await llc.inject(bank, ARRAY_DATA, [17, 33], word=1)
    await llc.held_clean(0, line)
    await llc.injection_used()
    before = await llc.counts()

    burst = line_burst(rng, True, line)
    # only word 6 (bytes 48 to 55, beat 1) is written
    burst.beats = [(burst.beats[0][0], 0), (burst.beats[1][0], 0xFF << 16)]
    if llc.present:
        burst.expect_resp = SLVERR
    await bench.run_burst(burst, check=False)
    llc.expect(burst.resp == SLVERR, f"merge into a line with an uncorrectable word answered "
                                     f"{RESP_NAMES.get(burst.resp)} on B, expected SLVERR")
    await expect_counts(llc, before, {LLC_DATA_UNCORRECTED: 1}, "after the merge")
    bench.model.mark_incoherent(line)
    bench.apply(burst.written())
    read = await bench.run_burst(line_burst(rng, False, line), check=False)
    responses = [resp for _, resp, _ in read.rdata]
    llc.expect(responses and all(resp == SLVERR for resp in responses),
               f"read after the merge answered {[RESP_NAMES[r] for r in responses]}, expected SLVERR")
    data = read.rdata[1][0] if len(read.rdata) == 2 else 0
    llc.expect(data >> 128 & (1 << 64) - 1 == int.from_bytes(bench.image[line][48:56], "little"),
               "the strobed word reads back other than the bypass write's data")
    await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(LLC_DATA_UNCORRECTED))
    await llc.finish(skip=[line], image_lines=[])


# INJECTION DISARMED BY A REWRITE
async def injection_disarmed_test(dut, array):
    bank = 1
    line = make_line(bank, 0x3A0 + 2 * array, 0x10)
    bench, llc = await start_slice(dut, [line])
    await llc.clear_counts()
    before = await llc.counts()
    rises_before = len(bench.irq_rises)
    await llc.inject(bank, array, [11], word=WORD)
    await llc.write(RWZ_LLC_INJ_CTRL, 0)
    ctrl = await llc.read(RWZ_LLC_INJ_CTRL)
    llc.expect(ctrl == 0, f"RWZ_LLC_INJ_CTRL reads {ctrl:#x} after a write of zero")

    # fill, release and a hit from another core
    await llc.held_clean(0, line)
    record = await bench.acquire(1, REQ_READ_SHARED, line)
    llc.no_read(record, "after its fill ")
    await bench.wait_done([bench.release(1, line)])
    name = "tag" if array == ARRAY_TAG else "data"
    await expect_counts(llc, before, {}, f"with the {name} injection disarmed")
    captured = await llc.captured()
    llc.expect(not captured["valid"], f"RWZ_LLC_ERR_INFO {captured['info']:#010x} with the {name} injection "
                                      "disarmed, expected nothing captured")
    llc.expect(len(bench.irq_rises) == rises_before, f"node_irq rose with the {name} injection disarmed")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_tag_injection_disarmed_by_rewrite(dut):
    await injection_disarmed_test(dut, ARRAY_TAG)


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_data_injection_disarmed_by_rewrite(dut):
    await injection_disarmed_test(dut, ARRAY_DATA)


# BYPASS WRITE OVER AN UNCORRECTABLE WORD
async def write_over_bad_word_test(dut, full):
    """A written-back window line stored with two flipped bits in word WORD, then a bypass write whose strobes
    cover that word in full, of the whole line or of part of it. The write replaces the bad word, so nothing
    is counted or captured, B is OKAY and the line then reads back intact."""
    line = window_lines(0x120 + 2 * full, 1)[0]
    bank = line_bank(line)
    bench, llc = await start_slice_bypass(dut, [line])
    rng = random.Random(seed() * 59 + 7 + full)
    await open_window(bench)
    await llc.clear_counts()

    # dirty line kept in the slice with the flip
    await bench.acquire(0, REQ_READ_UNIQUE, line)
    bench.l1[0].write(line)
    await llc.inject(bank, ARRAY_DATA, [17, 33], word=WORD)
    await bench.wait_done([bench.release(0, line)])
    await llc.injection_used()
    value = bench.model.golden(line)
    bench.image[line] = bytearray(value.to_bytes(LINE_BYTES, "little"))
    bench.image_history.setdefault(line, []).append(value)
    before = await llc.counts()
    rises_before = len(bench.irq_rises)

    burst = line_burst(rng, True, line, full=True)
    if not full:
        # word WORD (bytes 24 to 31, beat 0) and the low half of beat 1
        burst.beats = [(burst.beats[0][0], 0xFF << 8 * WORD), (burst.beats[1][0], 0xFFFF)]
    await bench.run_burst(burst, check=False)
    what = "a full bypass write" if full else "a partial bypass write that covers the bad word"
    llc.expect(burst.resp == OKAY, f"{what} answered {RESP_NAMES.get(burst.resp)} on B, expected OKAY")
    if burst.resp != OKAY:
        bench.apply(burst.written())
    note_bypass_write(bench, line)
    await bench.cycles(20)
    await expect_counts(llc, before, {}, f"after {what}")
    captured = await llc.captured()
    llc.expect(not captured["valid"], f"RWZ_LLC_ERR_INFO {captured['info']:#010x} after {what}, expected nothing "
                                      "captured")
    status = await llc.fw.read(RWZ_IRQ_STATUS)
    llc.expect(not status & irq_bit(LLC_DATA_UNCORRECTED), f"IRQ_STATUS {status:#x} has the uncorrected-data bit "
                                                            f"after {what}")
    llc.expect(len(bench.irq_rises) == rises_before, f"node_irq rose after {what}")

    # the replaced word reads back with good check bits
    read = await bench.run_burst(line_burst(rng, False, line), check=False)
    responses = [resp for _, resp, _ in read.rdata]
    llc.expect(responses == [OKAY, OKAY], f"bypass read after {what} answered "
                                          f"{[RESP_NAMES[r] for r in responses]}, expected OKAY")
    if responses == [OKAY, OKAY]:
        bench.check_burst(read)
    await llc.write(RWZ_LLC_ERR_INFO, 1)
    await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(LLC_DATA_UNCORRECTED))
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_full_write_over_uncorrectable_word(dut):
    await write_over_bad_word_test(dut, full=True)


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_partial_write_over_uncorrectable_word(dut):
    await write_over_bad_word_test(dut, full=False)
