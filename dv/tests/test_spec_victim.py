import cocotb

from common import answers_of, expect, reads, start, top_test, watchdog
from env.channels import (
    REQ_NAMES, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, SNP_INVALID, SNP_NAMES,
    SNP_SHARED, line_set, make_line,
)
from test_spec_meet import oldest_single_holder

OWNER = 4
SHARERS = (5, 6)
MISSER = 9
REQUESTER = 12
# lookups this far apart are not close, so their order is fixed
CLEAR_MARGIN = 3


def tag_overlaps(bench, address, since):
    """Snoops of the line sent while a snoop of it under another tag was unanswered. A snoop in the cycle of
    the other answer's last transfer counts as sent before it."""
    events = sorted(((cycle, kind != "snp", kind, core, item) for cycle, kind, core, item in bench.events
                     if cycle >= since and kind in ("snp", "srsp")), key=lambda event: event[:2])
    unanswered = {}
    found = []
    for cycle, _, kind, core, item in events:
        if kind == "snp" and item.line == address:
            others = [(other, tag, sent) for (other, tag), sent in unanswered.items() if tag != item.tag]
            if others:
                found.append((cycle, core, item.tag, others))
            unanswered[(core, item.tag)] = cycle
        elif kind == "srsp" and item.get("line") == address:
            unanswered.pop((core, item["tag"]), None)
    return found


async def victim_meets_request(bench, opcode, set_index, delay):
    """The owner's dirty line is the next victim of its set. The miss that evicts it and a request for it
    from another core are sent delay cycles apart (the request first when delay is negative)."""
    bank = set_index & 1
    target = await oldest_single_holder(bench, bank, set_index, OWNER, SHARERS, 0x600)
    mark = bench.cycle
    newcomer_line = make_line(bank, set_index, 0x6F0)
    if delay < 0:
        record = bench.request(REQUESTER, opcode, target)
        await bench.cycles(-delay)
        newcomer = bench.request(MISSER, REQ_READ_SHARED, newcomer_line)
    else:
        newcomer = bench.request(MISSER, REQ_READ_SHARED, newcomer_line)
        await bench.cycles(delay)
        record = bench.request(REQUESTER, opcode, target)
    await bench.wait_done([newcomer, record], 6000)
    await bench.drain(6000)
    return target, newcomer, record, mark


def check_round(bench, opcode, target, newcomer, record, mark):
    """Returns the outcome and the distance of the request's lookup, had it been looked up at once, from the
    miss's lookup."""
    name = f"{REQ_NAMES[opcode]} of victim line {target:#x}"
    expect(newcomer.rsp_opcode == RSP_DATA_E, f"{newcomer} got {RSP_NAMES.get(newcomer.rsp_opcode)}, expected "
                                              "DataE for a miss")
    miss_lookup = reads(bench, newcomer.line, mark)[0]
    distance = record.accepted + 5 - miss_lookup
    own_reads = [cycle for cycle in reads(bench, target, record.accepted)]
    outcome = "after" if own_reads else "before"
    to_owner = bench.snoops_to(OWNER, mark, target)
    owner_answers = answers_of(bench, OWNER, target, mark)
    to_requester = [cycle for cycle, _ in bench.snoops_to(REQUESTER, record.accepted, target)]
    seen = f"snoops to the owner {[(cycle, SNP_NAMES[snp.opcode]) for cycle, snp in to_owner]}"

    if outcome == "after":
        # the request waited for the BI and then missed
        expect(record.rsp_opcode == RSP_DATA_E, f"{name} read memory but got "
                                                f"{RSP_NAMES.get(record.rsp_opcode)}, expected DataE")
        expect([snp.opcode for _, snp in to_owner] == [SNP_INVALID],
               f"{name} looked up after the BI, {seen}, expected the BI's SnpInvalid alone")
        expect(not to_owner or to_owner[0][0] >= miss_lookup,
               f"{name}: the owner was snooped at {to_owner[0][0]}, before the miss's lookup at {miss_lookup}")
        expect(owner_answers and own_reads[0] > owner_answers[-1],
               f"{name} read memory at {own_reads[0]}, before the BI's last answer at {owner_answers}")
        expect(len(own_reads) == 1, f"{name} read memory {len(own_reads)} times")
    else:
        # the request was served from the filter, and a BI of the line snoops it only after its response
        wanted = RSP_DATA_S if opcode == REQ_READ_SHARED else RSP_DATA_E
        first = SNP_SHARED if opcode == REQ_READ_SHARED else SNP_INVALID
        expect(record.rsp_opcode == wanted, f"{name} served from the filter got "
                                            f"{RSP_NAMES.get(record.rsp_opcode)}, expected {RSP_NAMES[wanted]}")
        expect(to_owner and to_owner[0][1].opcode == first and to_owner[0][0] < record.first_beat,
               f"{name} served from the filter, {seen}, expected its {SNP_NAMES[first]} before its response at "
               f"{record.first_beat}")
        expect(all(cycle > record.done for cycle in to_requester),
               f"{name}: the requester was snooped at {to_requester}, before it took its response at "
               f"{record.done}")

    if distance <= -CLEAR_MARGIN:
        expect(outcome == "before", f"{name} accepted at {record.accepted}, {-distance} cycles ahead of the miss's "
                                    f"lookup at {miss_lookup}, but it waited for the BI")
    if distance >= CLEAR_MARGIN:
        expect(outcome == "after", f"{name} accepted at {record.accepted}, {distance} cycles behind the miss's "
                                   f"lookup at {miss_lookup}, but it was served ahead of the BI")
    found = tag_overlaps(bench, target, mark)
    expect(not found, f"line {target:#x} snooped under a second tag while another was unanswered: "
                      + "; ".join(f"core {core} tag {tag:#x} at {cycle} with {others}"
                                  for cycle, core, tag, others in found[:3]))
    return outcome, distance


@cocotb.test()
@top_test
@watchdog(200000)
async def test_spec_victim_meets_request(dut):
    """A miss that evicts an owner's dirty line, and a ReadShared or ReadUnique of that line from another core
    sent 6 cycles earlier to 9 cycles later. Looked up before the victim choice, the request follows the
    outcome table and a BI of the line snoops the requester only after its response. Looked up after, it waits
    for the BI, misses and reads memory after the BI's last answer. A request looked up three or more cycles
    from the miss's lookup must take the outcome of its side. Snoops of the line under two tags never overlap."""
    bench = await start(dut)
    outcomes = {}
    round_index = 0
    for opcode in (REQ_READ_SHARED, REQ_READ_UNIQUE):
        for delay in range(-6, 10):
            set_index = 0x120 + 2 * round_index + (round_index & 1)
            round_index += 1
            target, newcomer, record, mark = await victim_meets_request(bench, opcode, set_index, delay)
            outcome, distance = check_round(bench, opcode, target, newcomer, record, mark)
            outcomes.setdefault((REQ_NAMES[opcode], outcome), []).append(distance)
    for key, distances in sorted(outcomes.items()):
        bench.log.info("%s looked up %s the victim choice at lookup distances %s", key[0], key[1], distances)
    for name in (REQ_NAMES[REQ_READ_SHARED], REQ_NAMES[REQ_READ_UNIQUE]):
        expect((name, "before") in outcomes and (name, "after") in outcomes,
               f"{name}: only {[key[1] for key in outcomes if key[0] == name]} seen over the delays")
    await bench.finish()


async def victim_of_active_request(bench, set_index):
    """The requester's ReadUnique takes the owner's line and its response is held at the requester's RSP
    port. Misses then fill the set until one leaves no eviction in sight, which is the held line's BI, since a
    BI snoops only when no request of its line is active. A ReadShared of the line from a third core waits."""
    bank = set_index & 1
    target = await oldest_single_holder(bench, bank, set_index, OWNER, SHARERS, 0x640)
    mark = bench.cycle
    requester = bench.l1[REQUESTER]
    requester.rsp_block = True
    record = bench.request(REQUESTER, REQ_READ_UNIQUE, target)
    await bench.wait_until(lambda: answers_of(bench, OWNER, target, mark), 2000, "the owner's answer")
    await bench.cycles(60)

    chosen = None
    for index in range(16):
        miss = await bench.acquire(MISSER, REQ_READ_SHARED, make_line(bank, set_index, 0x680 + index))
        await bench.cycles(150)
        evicted = {snp.line for cycle, kind, core, snp in bench.events
                   if kind == "snp" and cycle >= mark and snp.opcode == SNP_INVALID and snp.line != target
                   and line_set(snp.line) == set_index and snp.line & 1 == bank}
        if len(evicted) < index + 1:
            chosen = miss
            break
    expect(chosen is not None, f"16 misses in set {set_index:#x} evicted other lines only, so line {target:#x} "
                               "never became the victim while its request was active")
    late = bench.snoops_to(REQUESTER, mark, target) + bench.snoops_to(OWNER, mark, target)[1:]
    expect(not late, f"line {target:#x} snooped at {[cycle for cycle, _ in late]} while its ReadUnique was active")

    reader = bench.request(7, REQ_READ_SHARED, target)
    await bench.cycles(200)
    expect(reader.done < 0 and record.done < 0,
           f"{reader} or {record} completed while the ReadUnique's response was held")
    requester.rsp_block = False
    await bench.wait_done([record, reader], 4000)
    await bench.drain(4000)
    return target, record, reader, chosen, mark


@cocotb.test()
@top_test
@watchdog(120000)
async def test_spec_victim_of_active_request(dut):
    """A miss picks as its victim a line whose ReadUnique is active with its response held by the requester.
    The BI snoops the requester only once it has taken that response, and a ReadShared of the line sent
    meanwhile waits for the BI, misses and reads memory after the BI's answer."""
    bench = await start(dut)
    for round_index, set_index in enumerate((0x1A0, 0x1B3)):
        target, record, reader, chosen, mark = await victim_of_active_request(bench, set_index)
        name = f"round {round_index}, line {target:#x}"
        to_requester = bench.snoops_to(REQUESTER, mark, target)
        answers = answers_of(bench, REQUESTER, target, mark)
        expect(record.rsp_opcode == RSP_DATA_E, f"{name}: {record} got {RSP_NAMES.get(record.rsp_opcode)}")
        expect([snp.opcode for _, snp in to_requester] == [SNP_INVALID] and to_requester[0][0] > record.done,
               f"{name}: snoops of the requester {[(c, SNP_NAMES[s.opcode]) for c, s in to_requester]}, expected "
               f"the BI's SnpInvalid after it took its response at {record.done}")
        own_reads = reads(bench, target, reader.accepted)
        expect(reader.rsp_opcode == RSP_DATA_E and len(own_reads) == 1 and answers and own_reads[0] > answers[0],
               f"{name}: {reader} got {RSP_NAMES.get(reader.rsp_opcode)} with memory reads at {own_reads}, the "
               f"requester answered the BI at {answers}, expected DataE from one read after that answer")
        found = tag_overlaps(bench, target, mark)
        expect(not found, f"{name}: snooped under a second tag while another was unanswered: {found[:3]}")
        bench.log.info("%s: victim chosen by the miss of cycle %d, BI snoop at %d after the response at %d",
                       name, chosen.accepted, to_requester[0][0] if to_requester else -1, record.done)
    await bench.finish()
