import random

import cocotb

from common import expect, seed, top_test
from env.bypass import DECERR, FIXED, INCR, LINE_BYTES, OKAY, RESP_NAMES, SLVERR, WRAP, beat_lanes, make_burst
from env.firmware import ERR_BYPASS_DECODE
from test_bypass import OUTSIDE, WATCHDOG_US, WINDOW, open_window, start


def beat_lines(burst):
    return [(word + lower) // LINE_BYTES for word, lower, _ in beat_lanes(burst.addr, burst.length, burst.size,
                                                                          burst.kind)]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_cover_bypass_memory_error_kinds(dut):
    """SLVERR from memory under WRAP, FIXED and INCR bursts, read and write, then OKAY once memory recovers."""
    bench = await start(dut)
    rng = random.Random(seed() * 37 + 5)
    await open_window(bench)
    failing = (WINDOW + 0x2100) // LINE_BYTES
    for memory in bench.mems:
        memory.read_if.error_lines.add(failing)
        memory.write_if.error_lines.add(failing)

    # the failing line starts a 128-byte wrap block: one WRAP starts in it, one wraps back into it
    # from the next line, FIXED stays on it and INCR runs across it from the line before
    shapes = [
        (WRAP, failing * LINE_BYTES + 0x20, 4, 5),
        (WRAP, (failing + 1) * LINE_BYTES, 4, 5),
        (WRAP, failing * LINE_BYTES + 0x20, 2, 5),
        (FIXED, failing * LINE_BYTES + 0x08, 6, 3),
        (INCR, (failing - 1) * LINE_BYTES + 0x30, 4, 4),
    ]
    for kind, address, length, size in shapes:
        read = make_burst(rng, False, address, length, size, kind)
        expected = [SLVERR if line == failing else OKAY for line in beat_lines(read)]
        expect(SLVERR in expected, f"{read} does not touch the failing line")
        read.expect_resp = SLVERR
        await bench.run_burst(read)
        actual = [resp for _, resp, _ in read.rdata]
        expect(actual == expected, f"{read} answered {[RESP_NAMES[r] for r in actual]}, expected "
                                   f"{[RESP_NAMES[r] for r in expected]}")
        write = make_burst(rng, True, address, length, size, kind)
        write.expect_resp = SLVERR
        await bench.run_burst(write)
        bench.apply(write.written())

    for memory in bench.mems:
        memory.read_if.error_lines.discard(failing)
        memory.write_if.error_lines.discard(failing)
    for kind, address, length, size in shapes:
        again = await bench.run_burst(make_burst(rng, False, address, length, size, kind))
        expect(all(resp == OKAY for _, resp, _ in again.rdata),
               f"{again} answered {[RESP_NAMES[resp] for _, resp, _ in again.rdata]} after the memory recovered")
    bench.image.pop(failing, None)
    expect(bench.check_image([line for line in bench.image if line != failing]), "memory differs from the bypass image")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_cover_bypass_decerr_both_channels(dut):
    """DECERR writes and reads decoded in the same cycles must each be answered and counted once."""
    bench = await start(dut)
    rng = random.Random(seed() * 41 + 3)
    await open_window(bench)
    bench.fill(OUTSIDE, 0x1000)
    before = await bench.error_count(ERR_BYPASS_DECODE)
    pairs = 12
    for index in range(pairs):
        write = make_burst(rng, True, OUTSIDE + 0x40 * index, 1 + index % 4, 5, INCR)
        read = make_burst(rng, False, OUTSIDE + 0x800 + 0x40 * index, 1 + index % 3, 5, INCR)
        write.expect_resp = DECERR
        read.expect_resp = DECERR
        tasks = [bench.start_burst(write), bench.start_burst(read)]
        for task in tasks:
            await task
    after = await bench.error_count(ERR_BYPASS_DECODE)
    expect(after - before == 2 * pairs, f"class 6 counter went from {before} to {after} for {2 * pairs} bursts")
    expect(bench.check_image(), "a DECERR write changed memory")
    await bench.finish()
