import itertools
import random

import cocotb

from common import expect, seed, top_test, watchdog
from env.bypass import (
    BUS_BYTES, DECERR, FIXED, INCR, LINE_BYTES, OKAY, PAGE_BYTES, RESP_NAMES, WRAP, beat_lanes, make_burst, unpause,
)
from env.firmware import (
    IRQ_CMD_DONE, IRQ_COMMAND_REFUSED, OP_WINDOW, RWZ_IRQ_STATUS, RWZ_RCFG_CMD, RWZ_SHADOW_WIN_BASE, command_word,
)
from test_bypass import NEW_RANGE, OLD_RANGE, RANGE_SIZE, WINDOW, WINDOW_SIZE, open_window, start
from test_spec_meet import write_access_cycles

COMMAND_DELAYS = (2, 3, 4)
PAIR_WAIT = 6
HOLD_CYCLES = 3000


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


@cocotb.test()
@top_test
@watchdog(40000)
async def test_spec_window_change_beside_held_burst_of_other_window(dut):
    """Window 1 serves pages P and P+1 and window 3 serves P+2 and P+3. A 16-beat write into P+1, which window 1
    serves, takes a few W beats and holds the rest back for 3,000 cycles while a WINDOW moves window 3 onto P+1
    alone. The write keeps being served across the change, and the WINDOW finishes."""
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 41)
    await open_window(bench, 1, OLD_RANGE, 2 * PAGE_BYTES)
    await open_window(bench, 3, OLD_RANGE + 2 * PAGE_BYTES, 2 * PAGE_BYTES)
    w_channel = bench.master.write_if.w_channel
    held = make_burst(rng, True, OLD_RANGE + PAGE_BYTES + 0x400, 16, 5, INCR, strobe_density=1.0)
    w_channel.set_pause_generator(iter(lambda: held.w_taken >= 3, None))
    task = bench.start_burst(held)
    await bench.wait_until(lambda: held.w_taken >= 3, 2000, f"three W beats of {held}")

    value = command_word(OP_WINDOW, window=3)
    await bench.driver.stage_window(3, OLD_RANGE + PAGE_BYTES, OLD_RANGE + 2 * PAGE_BYTES - 1, 1)
    written = await bench.driver.issue(value)
    bench.log.info("WINDOW written at cycle %d with %d W beats of %s taken", written, held.w_taken, held)
    await bench.cycles(HOLD_CYCLES)
    expect(held.done < 0, f"{held} answered with its W beats held")
    unpause(w_channel)
    done = await bench.driver.wait_command(value, 20000)
    await task
    bench.windows[3] = (OLD_RANGE + PAGE_BYTES, OLD_RANGE + 2 * PAGE_BYTES - 1)
    bench.note_windows()
    bench.log.info("W beats let go at %d, WINDOW done at %d, held write B at %d", written + HOLD_CYCLES, done,
                   held.done)
    expect(held.resp == OKAY, f"{held} answered {RESP_NAMES.get(held.resp)}")
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish()


async def fixed_then_incr(bench, rng, base, wait, offset, value):
    """Sends a FIXED write into page P+2 and a two-piece INCR write into P+1 one after the other, and writes a
    register a number of cycles later. Returns the bursts, their tasks and the write's access cycle."""
    writes = []
    watcher = cocotb.start_soon(write_access_cycles(bench, offset, writes))
    fixed = make_burst(rng, True, base + 2 * PAGE_BYTES + 0x40, 4, 5, FIXED, strobe_density=1.0)
    incr = make_burst(rng, True, base + PAGE_BYTES + 0x80, 4, 5, INCR, strobe_density=1.0)
    tasks = [bench.start_burst(fixed), bench.start_burst(incr)]
    await bench.cycles(wait)
    await bench.driver.write(offset, value)
    await bench.cycles(1)
    watcher.cancel()
    return fixed, incr, tasks, writes[0]


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_window_change_after_fixed_and_incr_writes(dut):
    """Window i serves pages P to P+2, and window 4+i is off and staged at P+1 alone. A FIXED write into P+2 and
    a two-piece INCR write into P+1 follow one another, and the WINDOW is written 2, 3 and 4 cycles after the
    INCR's AW transfer, one delay for each i. Both writes are served whichever window decodes them, and each
    WINDOW finishes."""
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 43)
    for index in range(len(COMMAND_DELAYS)):
        base = NEW_RANGE + index * 0x10000
        await open_window(bench, index, base, 3 * PAGE_BYTES)
        await bench.driver.stage_window(4 + index, base + PAGE_BYTES, base + 2 * PAGE_BYTES - 1, 1)
    await bench.driver.write(RWZ_IRQ_STATUS, IRQ_CMD_DONE | IRQ_COMMAND_REFUSED)
    b_channel = bench.master.write_if.b_channel

    for index, delay in enumerate(COMMAND_DELAYS):
        base = NEW_RANGE + index * 0x10000
        window = 4 + index
        value = command_word(OP_WINDOW, window=window)

        # a first pair times a rewrite of the staged NC bit, which gives the wait for the command write
        await bench.cycles(20)
        _, incr, tasks, access = await fixed_then_incr(bench, rng, base, PAIR_WAIT,
                                                       RWZ_SHADOW_WIN_BASE + 16 * window + 8, 1)
        await bench.wait_bursts(tasks)
        await bench.cycles(20)
        wait = PAIR_WAIT + delay - (access - incr.accepted)

        # B ready stays low so that both writes are still open at the copy, which follows the 2,048-cycle sweep
        # of the new range
        b_channel.set_pause_generator(itertools.repeat(True))
        fixed, incr, tasks, access = await fixed_then_incr(bench, rng, base, wait, RWZ_RCFG_CMD, value)
        bench.log.info("delay %d: INCR AW at cycle %d, WINDOW %d written at %d", delay, incr.accepted, window, access)
        await bench.cycles(HOLD_CYCLES)
        unpause(b_channel)
        await bench.driver.wait_command(value, 20000)
        await bench.wait_bursts(tasks)
        bench.windows[window] = (base + PAGE_BYTES, base + 2 * PAGE_BYTES - 1)
        bench.note_windows()
        expect(access - incr.accepted == delay,
               f"WINDOW written {access - incr.accepted} cycles after the INCR's AW transfer, expected {delay}")
        expect(fixed.resp == OKAY and incr.resp == OKAY,
               f"{fixed} answered {RESP_NAMES.get(fixed.resp)}, {incr} answered {RESP_NAMES.get(incr.resp)}")
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish()
