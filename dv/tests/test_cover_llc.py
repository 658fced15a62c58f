import random

import cocotb

from common import expect, reads, seed, top_test, watchdog
from env.bypass import LINE_BYTES, OKAY
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, line_bank
from test_llc_bypass import line_burst, open_window, window_lines
from test_llc_common import ARRAY_DATA, LLC_DATA_CORRECTED, start_slice_bypass

RELEASE_DELAYS = range(0, 16)
BEAT_BITS = 256


def burst_line(burst):
    return sum(data << (BEAT_BITS * beat) for beat, (data, _, _) in enumerate(burst.rdata))


@cocotb.test()
@top_test
@watchdog(150000)
async def test_cover_llc_scrub_skipped_for_writeback(dut):
    """A bypass read corrects a word of a held line while the owner's WriteBack of that line follows it into
    the same way, sent 0 to 15 cycles after the read. The read returns the held line or, looked up after the
    WriteBack, the WriteBack's data, and later core reads hit and get the WriteBack's data."""
    lines = window_lines(0x100, len(RELEASE_DELAYS))
    bench, llc = await start_slice_bypass(dut, lines)
    rng = random.Random(seed() * 53 + 11)
    await open_window(bench)
    before = await llc.counts()
    old_reads = 0

    for delay, line in zip(RELEASE_DELAYS, lines):
        bank = line_bank(line)
        owner = delay % 8
        old = bench.mems[bank].read_line(line)

        # the fill of the owner's miss takes a corrected error
        await llc.inject(bank, ARRAY_DATA, [3 + delay], word=delay % 8)
        await bench.acquire(owner, REQ_READ_UNIQUE, line)
        await llc.injection_used()
        new = rng.getrandbits(8 * LINE_BYTES)
        bench.l1[owner].write(line, new)

        # bypass read and WriteBack of the line, close together
        burst = line_burst(rng, False, line)
        task = cocotb.start_soon(bench.run_burst(burst, check=False))
        await bench.cycles(delay)
        release = bench.release(owner, line)
        await task
        await bench.wait_done([release])

        value = burst_line(burst)
        responses = [resp for _, resp, _ in burst.rdata]
        expect(responses == [OKAY, OKAY], f"{burst} answered {responses}, expected OKAY on both beats")
        expect(value in (old, new), f"bypass read of line {line:#x} with release delay {delay} returned neither "
                                    "the held line nor the WriteBack's data")
        old_reads += value == old
        llc.expect(not [cycle for cycle in reads(bench, line, burst.queued) if cycle <= burst.done],
                   f"bypass read of held line {line:#x} made an AR")
        llc.no_write(line, 0, what="kept by a WriteBack hit but ")
        bench.image.pop(line, None)
        bench.image_history.pop(line, None)

        later = await bench.acquire(8 + delay % 8, REQ_READ_SHARED, line)
        llc.no_read(later, "after the WriteBack behind a correcting read ")
        expect(not later.err, f"{later} has the error flag after the WriteBack replaced the line")
        await bench.wait_done([bench.release(later.core, line)])

    # each read of the injected line corrects it once, and the WriteBack removes the error
    after = await llc.counts()
    corrected = after[LLC_DATA_CORRECTED] - before[LLC_DATA_CORRECTED]
    llc.expect(corrected == old_reads, f"class 10 counted {corrected}, expected {old_reads}, one per bypass read "
                                       "that found the injected line")
    bench.log.info("bypass reads ahead of the WriteBack: %d of %d", old_reads, len(lines))
    await llc.finish(image_lines=[])
