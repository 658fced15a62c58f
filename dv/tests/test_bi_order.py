import cocotb

from common import expect, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, SNP_INVALID, SNP_NAMES, SNP_SHARED, make_line

OWNER = 3
SET_INDEX = 0x46


def second_snoops(bench):
    """(cycle, core, line, opcode) of every snoop sent to a core that still owed an answer for the same line."""
    unanswered = {}
    found = []
    for cycle, kind, core, item in bench.events:
        if kind == "snp":
            key = (core, item.line)
            if unanswered.get(key):
                found.append((cycle, core, item.line, item.opcode))
            unanswered.setdefault(key, set()).add(item.tag)
        elif kind == "srsp" and item.get("line") is not None:
            unanswered.get((core, item["line"]), set()).discard(item["tag"])
    return found


def describe_second(found):
    return ", ".join(f"{SNP_NAMES[opcode]} line {line:#x} to core {core} at {cycle}"
                     for cycle, core, line, opcode in found[:4])


async def wait_snoop(bench, core, address, opcode, since, timeout):
    def seen():
        return any(snp.opcode == opcode for _, snp in bench.snoops_to(core, since, address))
    await bench.wait_until(seen, timeout, f"{SNP_NAMES[opcode]} of line {address:#x} to core {core}")
    return min(cycle for cycle, snp in bench.snoops_to(core, since, address) if snp.opcode == opcode)


async def wait_answer(bench, core, address, since, timeout):
    def answers():
        return [cycle for cycle, kind, target, item in bench.events
                if kind == "srsp" and target == core and item.get("line") == address and cycle >= since]
    await bench.wait_until(lambda: answers(), timeout, f"an answer of core {core} for line {address:#x}")
    return min(answers())


@cocotb.test()
@top_test
@watchdog(60000)
async def test_clean_bi_then_victim_bi(dut):
    """A clean by core leaves its line in the filter while its SnpShared waits for a slow owner. Misses into
    the same set then evict that line, and the victim's SnpInvalid must wait for the owner's answer."""
    address = make_line(0, SET_INDEX, 0x700)
    bench, firmware = await start_with_firmware(dut, lines=[address])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await bench.acquire(OWNER, REQ_READ_UNIQUE, address)
    bench.l1[OWNER].write(address, 0x5A5A)
    bench.l1[OWNER].config.srsp_delay = (400, 400)

    written = await firmware.issue(await firmware.stage_maint("clean", "core", OWNER))
    shared = await wait_snoop(bench, OWNER, address, SNP_SHARED, written, 4000)

    # misses from other cores fill the set until the cleaned line is chosen as a victim
    misses = []
    for index in range(40):
        core = 8 + index % 8
        misses.append(bench.request(core, REQ_READ_SHARED, make_line(0, SET_INDEX, 0x800 + index)))
        await bench.cycles(2)
    await bench.wait_done(misses, 4000)
    invalid = await wait_snoop(bench, OWNER, address, SNP_INVALID, shared, 3000)
    answered = await wait_answer(bench, OWNER, address, shared, 3000)
    bench.log.info("SnpShared at %d answered at %d, victim SnpInvalid at %d", shared, answered, invalid)
    last_miss = max(r.done for r in misses)
    expect(last_miss < answered, f"the misses finished at {last_miss}, after the owner's answer at {answered}, so "
                                 "the line may not have been evicted while the clean's snoop was outstanding")
    expect(invalid > answered, f"SnpInvalid of line {address:#x} sent at {invalid} while the SnpShared of cycle "
                               f"{shared} was unanswered until {answered}")
    found = second_snoops(bench)
    expect(not found, f"second snoop of a line to a core with one outstanding: {describe_second(found)}")

    bench.l1[OWNER].config.srsp_delay = (0, 0)
    await firmware.wait_command(timeout=20000)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_maint_done_after_waiting_bi(dut):
    """The clean's BI of a line waits for the active request of that line, whose response the requester holds
    off. CMD_DONE must come only after that BI's SnpShared is answered."""
    core = 6
    address = make_line(1, SET_INDEX, 0x710)
    bench, firmware = await start_with_firmware(dut, lines=[address])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    bench.l1[core].rsp_block = True
    record = bench.request(core, REQ_READ_UNIQUE, address)
    await bench.cycles(200)
    expect(record.accepted >= 0 and record.done < 0, f"{record} is not waiting for its response")

    written = await firmware.issue(await firmware.stage_maint("clean", "core", core))
    await bench.cycles(6000)
    expect(not any(rise > written for rise in bench.irq_rises),
           "CMD_DONE of the clean while its BI of the held line had not snooped")
    expect(not bench.snoops_to(core, written, address), f"line {address:#x} snooped while its request was active")

    bench.l1[core].rsp_block = False
    await bench.wait_done([record])
    shared = await wait_snoop(bench, core, address, SNP_SHARED, record.done, 2000)
    answered = await wait_answer(bench, core, address, shared, 2000)
    done = await firmware.wait_command(timeout=4000)
    bench.log.info("request done %d, SnpShared %d, answer %d, CMD_DONE seen %d", record.done, shared, answered,
                   done)
    expect(answered < done, f"CMD_DONE seen at {done}, before the clean's SnpShared was answered at {answered}")
    await bench.finish()
