import random

import cocotb

from common import expect, seed, top_test, watchdog
from env.bypass import (
    BUS_BYTES, DECERR, FIXED, INCR, LINE_BYTES, OKAY, PAGE_BYTES, RESP_NAMES, WRAP, beat_lanes, make_burst,
)
from env.firmware import OP_WINDOW, RWZ_RCFG_CMD, command_word
from test_bypass import NEW_RANGE, OLD_RANGE, RANGE_SIZE, WINDOW, WINDOW_SIZE, open_window, start
from test_spec_meet import write_access_cycles


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_window_write_meets_bursts(dut):
    """Single-beat reads of the old and the new range of window 1, one per cycle around the command write of a
    WINDOW that moves it. A read whose AR transfer comes three or more cycles after the write's access cycle is
    decoded under the new window, and an earlier one under either."""
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 9)
    await open_window(bench, 1, OLD_RANGE, RANGE_SIZE)
    bench.fill(NEW_RANGE, RANGE_SIZE)
    await bench.driver.stage_window(1, NEW_RANGE, NEW_RANGE + RANGE_SIZE - 1, 1)

    writes = []
    watcher = cocotb.start_soon(write_access_cycles(bench, RWZ_RCFG_CMD, writes))
    value = command_word(OP_WINDOW, window=1)
    issuer = cocotb.start_soon(bench.driver.issue(value))
    reads = []
    for index in range(12):
        base = OLD_RANGE if index % 2 == 0 else NEW_RANGE
        burst = make_burst(rng, False, base + 0x440 * index, 1, 5, INCR)
        # either window may serve it, so its memory reads are the bench's until the answer is known
        burst.expect_resp = OKAY
        reads.append((base, burst, bench.start_burst(burst, check=False)))
        await bench.cycles(1)
    await issuer
    await bench.driver.wait_command(value, 20000)
    for _, _, task in reads:
        await task
    watcher.cancel()
    bench.windows[1] = (NEW_RANGE, NEW_RANGE + RANGE_SIZE - 1)
    bench.note_windows()

    expect(len(writes) == 1, f"saw {len(writes)} completed writes of RWZ_RCFG_CMD, expected one")
    access = writes[0]
    late = 0
    for base, burst, _ in reads:
        offset = burst.accepted - access
        if offset >= 3:
            late += 1
            wanted = [DECERR] if base == OLD_RANGE else [OKAY]
        else:
            wanted = [OKAY, DECERR]
        expect(burst.resp in wanted, f"{burst} with AR at {offset} cycles from the command write answered "
                                     f"{RESP_NAMES.get(burst.resp)}, expected {' or '.join(RESP_NAMES[r] for r in wanted)}")
        burst.expect_resp = burst.resp
        bench.check_burst(burst)
    bench.log.info("WINDOW written at cycle %d, reads at %s", access,
                   [(burst.accepted - access, RESP_NAMES.get(burst.resp)) for _, burst, _ in reads])
    expect(0 < late < len(reads), f"AR transfers at {[burst.accepted - access for _, burst, _ in reads]} cycles from "
                                  "the command write do not straddle its third cycle")
    bench.checker.raise_if_failed()
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_narrow_read_lanes(dut):
    """Narrow and unaligned reads of every burst type. Lanes outside a beat's size must carry the rest of the
    same 32-byte half of the line, so every R beat is compared whole against the memory image."""
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 23)
    await open_window(bench, 0, WINDOW, WINDOW_SIZE)
    checked = 0
    cursor = 0
    for kind in (INCR, WRAP, FIXED):
        for size in range(5):
            nbytes = 1 << size
            for aligned in (True, False):
                if kind == WRAP and not aligned or nbytes == 1 and not aligned:
                    continue
                length = {INCR: rng.choice((1, 3, 9, 40)), WRAP: rng.choice((2, 4, 8, 16)),
                          FIXED: rng.choice((1, 2, 5))}[kind]
                addr = WINDOW + (cursor % 16) * PAGE_BYTES + rng.randrange(0, PAGE_BYTES // 2, LINE_BYTES)
                addr += rng.randrange(LINE_BYTES) // nbytes * nbytes
                cursor += 1
                if not aligned:
                    addr += rng.randrange(1, nbytes)
                burst = await bench.run_burst(make_burst(rng, False, addr, length, size, kind))
                bench.checker.raise_if_failed()
                expect(burst.resp == OKAY, f"{burst} answered {RESP_NAMES.get(burst.resp)}")
                for index, ((word, lower, upper), (data, _, _)) in enumerate(
                        zip(beat_lanes(burst.addr, burst.length, burst.size, burst.kind), burst.rdata)):
                    half = int.from_bytes(bytes(bench.image_byte(word + lane) for lane in range(BUS_BYTES)), "little")
                    if data != half:
                        differ = [lane for lane in range(BUS_BYTES) if (data ^ half) >> (8 * lane) & 0xFF]
                        expect(False, f"{burst}: beat {index} (lanes {lower} to {upper} of word {word:#x}) differs "
                                      f"from that half of the line in lanes {differ}")
                    checked += 1
    bench.log.info("%d narrow or unaligned read beats compared on all 32 lanes", checked)
    await bench.finish()
