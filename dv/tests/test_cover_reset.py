import random

import cocotb

from common import expect, seed, top_test
from env.bypass import INCR, OKAY, RESP_NAMES, make_burst, unpause
from env.channels import line_bank
from test_bypass import WATCHDOG_US, WINDOW, open_window, start


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_cover_reset_write_data_outstanding(dut):
    """Reset after a write burst's AW was taken and before its last W beat leaves memory as it was."""
    bench = await start(dut)
    rng = random.Random(seed() * 43 + 7)
    w_channel = bench.master.write_if.w_channel
    await open_window(bench)
    for round_index, free_cycles in enumerate((0, 4)):
        address = WINDOW + 0x800 * (round_index + 1)
        burst = make_burst(rng, True, address, 8, 5, INCR)
        before = {target: bench.mems[line_bank(target)].read_line(target) for target in burst.lines}

        # W runs for a few cycles after AW, then stops short of the last beat
        w_channel.pause = True
        task = bench.start_burst(burst, check=False)
        await bench.wait_until(lambda: burst.accepted >= 0, 2000, "the AW of the held burst")
        unpause(w_channel)
        await bench.cycles(free_cycles)
        w_channel.pause = True
        await bench.cycles(4)
        expect(burst.w_taken < burst.length, f"{burst} took all {burst.w_taken} W beats before the reset")
        bench.log.info("reset with %d of %d W beats taken", burst.w_taken, burst.length)

        await bench.reset(6)
        unpause(w_channel)
        await task
        expect(burst.done < 0, f"{burst} answered across the reset")
        changed = [target for target, value in before.items()
                   if bench.mems[line_bank(target)].read_line(target) != value]
        expect(not changed, f"lines {changed} changed by a burst cut by the reset")

        # the reset closed the window, and once it is open again the same lines take a full burst
        await open_window(bench, fill=False)
        again = await bench.run_burst(make_burst(rng, True, address, 8, 5, INCR))
        expect(again.resp == OKAY, f"{again} after the reset answered {RESP_NAMES.get(again.resp, again.resp)}")
        check = await bench.run_burst(make_burst(rng, False, address, 8, 5, INCR))
        responses = [RESP_NAMES[resp] for _, resp, _ in check.rdata]
        expect(responses == ["OKAY"] * check.length, f"{check} after the reset answered {responses}")
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish()
