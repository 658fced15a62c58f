import random

import cocotb

from common import expect, reads, seed, top_test, watchdog
from env.bypass import INCR, LINE_BYTES, OKAY, RESP_NAMES, make_burst
from env.channels import REQ_READ_SHARED, line_bank
from test_llc_common import line_range, note_bypass_write, start_slice_bypass

WINDOW = 0x8_4000_0000
WINDOW_SIZE = 0x10000
FULL_STROBE = (1 << 32) - 1


def window_lines(first, count):
    return [(WINDOW >> 6) + first + index for index in range(count)]


async def open_window(bench):
    # memory keeps the contents given to the model, so the image is read from it
    await bench.window_set(0, WINDOW, WINDOW + WINDOW_SIZE - 1, 1)


def line_burst(rng, write, line, full=True):
    burst = make_burst(rng, write, line * LINE_BYTES, 2, 5, INCR, strobe_density=1.0 if full else 0.5)
    if write and not full and all(strobe == FULL_STROBE for _, strobe in burst.beats):
        value, _ = burst.beats[0]
        burst.beats[0] = (value, FULL_STROBE >> 8)
    return burst


async def bypass_read(bench, llc, line, rng, hit):
    burst = await bench.run_burst(line_burst(rng, False, line))
    found = [cycle for cycle in reads(bench, line, burst.queued) if cycle <= burst.done]
    if hit:
        llc.expect(not found, f"bypass read of held line {line:#x} made AR at {found}")
    else:
        expect(len(found) == 1, f"bypass read of line {line:#x} not held made {len(found)} ARs, expected one")
    return burst


async def bypass_write(bench, llc, line, rng, full, hit):
    burst = await bench.run_burst(line_burst(rng, True, line, full))
    expect(burst.resp == OKAY, f"{burst} answered {RESP_NAMES.get(burst.resp)}")
    note_bypass_write(bench, line)
    await bench.cycles(bench.latency + 40)
    found = llc.ports.writes(line, burst.queued)
    if hit:
        llc.expect(not found, f"bypass write of held line {line:#x} made AW at {found}")
    else:
        expect(len(found) == 1, f"bypass write of line {line:#x} not held made {len(found)} AWs, expected one")
    return burst


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_bypass_read_hit(dut):
    lines = window_lines(0x10, 6)
    bench, llc = await start_slice_bypass(dut, lines)
    rng = random.Random(seed() * 41 + 1)
    await open_window(bench)
    for line in lines:
        await llc.held_clean(line & 15, line)
    for repeat in range(2):
        for line in lines:
            await bypass_read(bench, llc, line, rng, hit=True)
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_bypass_read_miss(dut):
    lines = window_lines(0x20, 6)
    bench, llc = await start_slice_bypass(dut, lines)
    rng = random.Random(seed() * 41 + 2)
    await open_window(bench)
    for repeat in range(2):
        for line in lines:
            await bypass_read(bench, llc, line, rng, hit=False)
    for line in lines:
        record = await bench.acquire(line & 15, REQ_READ_SHARED, line)
        llc.one_read(record, "after bypass reads that allocate nothing ")
    await llc.finish()


async def write_test(dut, first, full, hit):
    lines = window_lines(first, 4)
    bench, llc = await start_slice_bypass(dut, lines)
    rng = random.Random(seed() * 41 + first)
    await open_window(bench)
    if hit:
        for line in lines:
            await llc.held_clean(line & 15, line)
    for line in lines:
        await bypass_write(bench, llc, line, rng, full, hit)
    for line in lines:
        await bypass_read(bench, llc, line, rng, hit)
        record = await bench.acquire((line + 3) & 15, REQ_READ_SHARED, line)
        if hit:
            llc.no_read(record, "after a bypass write into the slice ")
        else:
            llc.one_read(record, "after a bypass write that allocates nothing ")
        await bench.wait_done([bench.release(record.core, line)])
    if hit:
        for line in lines:
            llc.expect(bench.mems[line_bank(line)].read_line(line) != bench.image_line(line),
                       f"memory of line {line:#x} already holds the bypass write kept in the slice")
    base, limit = line_range(lines)
    written, done = await llc.clean("clean", base, limit)
    for line in lines:
        if hit:
            llc.writes(line, written, 1, done, "merged by a bypass write and ")
        else:
            llc.no_write(line, written, done, "never held but ")
    expect(bench.check_image(lines), "memory differs from the bypass image after the LLC clean")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_bypass_partial_write_hit(dut):
    await write_test(dut, 0x30, full=False, hit=True)


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_bypass_partial_write_miss(dut):
    await write_test(dut, 0x40, full=False, hit=False)


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_bypass_full_write_hit(dut):
    await write_test(dut, 0x50, full=True, hit=True)


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_bypass_full_write_miss(dut):
    await write_test(dut, 0x60, full=True, hit=False)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_filter_clean_then_llc_clean(dut):
    """Lines kept dirty in the slice stay stale in memory through a filter clean and a WINDOW, and DMA reads
    of them after the WINDOW get the slice's data."""
    lines = window_lines(0x70, 6)
    bench, llc = await start_slice_bypass(dut, lines)
    rng = random.Random(seed() * 41 + 7)
    for line in lines:
        await llc.held_dirty(line & 15, line)
    base, limit = line_range(lines)
    await llc.fw.maint("clean", "range", base=base, limit=limit, timeout=60000)
    await open_window(bench)
    for line in lines:
        llc.no_write(line, 0, what="kept dirty in the slice but ")
        llc.expect(bench.mems[line_bank(line)].read_line(line) != bench.model.golden(line),
                   f"memory of line {line:#x} is current before the LLC clean")
        bench.image[line] = bytearray(bench.model.golden(line).to_bytes(LINE_BYTES, "little"))
    for line in lines:
        await bypass_read(bench, llc, line, rng, hit=True)
    written, done = await llc.clean("clean", base, limit)
    for line in lines:
        llc.writes(line, written, 1, done, "by the LLC clean ")
    expect(bench.check_image(lines), "memory differs from the slice's data after the LLC clean")
    await llc.finish()
