import cocotb

from common import expect, start, top_test
from env.channels import REL_EVICT, REQ_READ_SHARED, RSP_DATA_E, RSP_NAMES, make_line

STREAM_LENGTH = 16

# The release's lookup follows its REL transfer by a few cycles, and a two-beat response takes at least two RSP
# cycles, so up to two responses can pass before the lookup. Two more may follow it before the RelComp.
RESPONSES_BEFORE_RELCOMP = 2 + 2


@cocotb.test()
@top_test
async def test_relcomp_not_starved(dut):
    bench = await start(dut, rsp_ready=1.0, stall_start=0.0)
    core = 0
    for round_index, offset in enumerate((0, 1, 2, 3, 5, 8)):
        held = make_line(0, 0x60 + round_index, 0x100)
        stream_lines = [make_line(0, 0x80 + index, 0x200 + round_index) for index in range(STREAM_LENGTH)]

        # line to release, held in E
        record = await bench.acquire(core, REQ_READ_SHARED, held)
        expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataE")

        # stream of misses, all back from memory together
        stream = [bench.request(core, REQ_READ_SHARED, address) for address in stream_lines]
        await bench.wait_until(lambda: any(r.first_beat >= 0 for r in stream), 3000, "the first stream response")
        await bench.cycles(offset)

        # evict while the stream runs
        release = bench.release(core, held)
        expect(release.opcode == REL_EVICT, f"{release} is not an Evict")
        await bench.wait_done(stream + [release])

        sent = release.accepted
        completed = release.done
        between = [r for r in stream if sent < r.done < completed]
        after = [r for r in stream if r.done > completed]
        waiting = [r for r in after if bench.r_last.get(r.line, completed) < completed]
        first = min(r.first_beat for r in stream)
        last = max(r.done for r in stream)
        text = (f"offset {offset}: Evict REL at {sent}, RelComp at {completed}, {len(between)} responses between, "
                f"{len(after)} after ({len(waiting)} with their data back from memory), stream of {STREAM_LENGTH} "
                f"responses from {first} to {last} ({last - first + 1} cycles)")
        print(text)
        bench.log.info(text)

        expect(first <= sent, f"offset {offset}: the Evict was taken at {sent}, before the stream started at {first}")
        # Responses whose read data was back before the RelComp could have gone ahead of it, so too few of them
        # would let a node that holds RelComp behind data pass.
        expect(len(waiting) > RESPONSES_BEFORE_RELCOMP,
               f"offset {offset}: only {len(waiting)} responses had their data in the node at the RelComp, too few "
               "to test the bound")
        expect(len(between) <= RESPONSES_BEFORE_RELCOMP,
               f"offset {offset}: {len(between)} data responses reached core {core} between the Evict's REL transfer "
               f"at {sent} and its RelComp at {completed}, at most {RESPONSES_BEFORE_RELCOMP} allowed")
        expect(completed < last, f"offset {offset}: RelComp at {completed} came after the stream ended at {last}")

    await bench.finish()
