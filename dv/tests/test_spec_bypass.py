import random

import cocotb

from common import expect, seed, top_test, watchdog
from env.bypass import DECERR, INCR, OKAY, RESP_NAMES, make_burst
from env.firmware import OP_WINDOW, RWZ_RCFG_CMD, command_word
from test_bypass import NEW_RANGE, OLD_RANGE, RANGE_SIZE, open_window, start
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
