import cocotb

from common import expect, holders, snoops, start, top_test
from env.channels import REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE, SNP_INVALID, make_line
from env.l1_model import L1Config


async def fill_set(bench, bank, set_index, ways, sharers, first_tag=0x100):
    """Fills ways of one set, each line read shared by `sharers` cores, all requests in flight at once."""
    lines = [make_line(bank, set_index, first_tag + way) for way in range(ways)]
    for round_index in range(sharers):
        records = [bench.request((way + round_index * 5) % 16, REQ_READ_SHARED, address)
                   for way, address in enumerate(lines)]
        await bench.wait_done(records, 6000)
    return lines


async def still_tracked(bench, address, probe_core):
    """A ReadUnique from probe_core must invalidate every holder, which shows the filter still tracks them."""
    before = [c for c in holders(bench, address) if c != probe_core]
    mark = bench.cycle
    await bench.acquire(probe_core, REQ_READ_UNIQUE, address)
    found = {core for _, core, opcode in snoops(bench, address, mark) if opcode == SNP_INVALID}
    expect(set(before) <= found, f"line {address:#x} holders {before} but only {sorted(found)} were snooped")


@cocotb.test()
@top_test
async def test_dr8_set_full_tracker_near_full(dut):
    bench = await start(dut, latency=80)
    lines = await fill_set(bench, 0, 0x155, 16, 2)
    # keep the tracker near full with misses to other sets while new lines land in the full set
    background = [make_line(bank, 0x300 + index % 64, 0x700 + index // 64) for index in range(512)
                  for bank in (0,)]
    pending = []
    cursor = 0
    for core in range(16):
        for _ in range(12):
            pending.append(bench.request(core, REQ_READ_SHARED, background[cursor]))
            cursor += 1
    newcomers = [bench.request(core, REQ_READ_SHARED, make_line(0, 0x155, 0x200 + core)) for core in range(4)]
    await bench.wait_done(pending + newcomers, 20000)
    for index, address in enumerate([r.line for r in newcomers] + lines[:4]):
        await still_tracked(bench, address, 15 - (index % 4))
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr1_same_set_back_to_back(dut):
    bench = await start(dut)
    for round_index in range(4):
        set_index = 0x20 + round_index
        await fill_set(bench, round_index & 1, set_index, 15, 1)
        newcomers = [bench.request(14, REQ_READ_SHARED, make_line(round_index & 1, set_index, 0x300)),
                     bench.request(15, REQ_READ_UNIQUE, make_line(round_index & 1, set_index, 0x301))]
        await bench.wait_done(newcomers)
        for probe, record in zip((12, 13), newcomers):
            await still_tracked(bench, record.line, probe)
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr1_request_then_release(dut):
    bench = await start(dut)
    index = 0
    for offset in range(-2, 4):
        for held in (REQ_READ_UNIQUE, REQ_READ_SHARED):
            address = make_line(index & 1, 0x60 + index, 0x40)
            index += 1
            await bench.acquire(1, held, address)
            if offset < 0:
                release = bench.release(1, address)
                await bench.cycles(-offset)
                request = bench.request(2, REQ_READ_SHARED, address)
            else:
                request = bench.request(2, REQ_READ_SHARED, address)
                await bench.cycles(offset)
                release = bench.release(1, address)
            await bench.wait_done([request, release])
            await still_tracked(bench, address, 3)
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr1_traffic_and_release_same_set(dut):
    bench = await start(dut)
    lines = await fill_set(bench, 0, 0x33, 16, 1)
    # releases of old lines and misses of new lines in one set, one cycle apart
    for step in range(8):
        release = bench.release(holders(bench, lines[step])[0], lines[step])
        record = bench.request(step, REQ_READ_UNIQUE, make_line(0, 0x33, 0x600 + step))
        await bench.wait_done([release, record])
    for step in range(8):
        await still_tracked(bench, make_line(0, 0x33, 0x600 + step), 15 - step)
    await bench.finish()


@cocotb.test()
@top_test
async def test_same_line_many_cores(dut):
    bench = await start(dut)
    address = make_line(0, 0x10, 0x10)
    records = [bench.request(core, REQ_READ_SHARED, address) for core in range(16)]
    await bench.wait_done(records, 6000)
    records = [bench.request(core, REQ_CLEAN_UNIQUE, address) for core in range(0, 16, 2)]
    records += [bench.request(core, REQ_READ_UNIQUE, make_line(1, 0x11, 0x10)) for core in range(16)]
    await bench.wait_done(records, 8000)
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr2_same_line_burst(dut):
    lines = [make_line(bank, 0x12, 0x20) for bank in (0, 1)] + [make_line(0, 0x13, 0x20)]
    config = L1Config(p_request=0.3, p_unique=0.4, p_clean_unique=0.5, p_release=0.05, p_access=0.5,
                      snp_ready=0.8, rsp_ready=0.8, srsp_delay=(0, 4), lines=lines, capacity=8)
    bench = await start(dut, lines=lines, config=config)
    await bench.cycles(4000)
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr2_same_line_burst_timed(dut):
    bench = await start(dut)
    index = 0
    for offset in range(-8, 5):
        for opcode in (REQ_READ_SHARED, REQ_READ_UNIQUE):
            address = make_line(index & 1, 0x14 + index, 0x20)
            index += 1
            first = bench.request(1, REQ_READ_UNIQUE, address)
            # the second request lands around the cycle in which the first one's entry frees
            await bench.wait_until(lambda: first.first_beat >= 0, 3000, f"{first} response")
            if offset > 0:
                await bench.cycles(offset)
            second = bench.request(2, opcode, address)
            if offset < 0:
                bench.l1[1].rsp_block = True
                await bench.cycles(-offset)
                bench.l1[1].rsp_block = False
            third = bench.request(3, REQ_READ_SHARED, address)
            await bench.wait_done([first, second, third])
            reads = [c for c, b, a in bench.ar_starts if a == address]
            expect(len(reads) <= 3, f"{len(reads)} memory reads for three requests of line {address:#x}")
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr3_clean_unique_snp_backpressure(dut):
    bench = await start(dut)
    for index, block in enumerate((20, 200)):
        address = make_line(index & 1, 0x70 + index, 0x50)
        for core in range(1, 5):
            await bench.acquire(core, REQ_READ_SHARED, address)
        for core in range(2, 5):
            bench.l1[core].snp_block = True
        record = bench.request(1, REQ_CLEAN_UNIQUE, address)
        await bench.cycles(block)
        expect(record.done < 0, f"{record} answered at cycle {record.done} while its sharers were not snooped")
        for core in range(2, 5):
            bench.l1[core].snp_block = False
            await bench.cycles(7)
        await bench.wait_done([record])
        last_answer = max(cycle for cycle, kind, core, answer in bench.events
                          if kind == "srsp" and answer["line"] == address)
        expect(record.first_beat > last_answer, f"CompE at {record.first_beat} before the last snoop answer "
                                                f"at {last_answer}")
        bench.l1[1].write(address)
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr5_two_bank_snoop(dut):
    bench = await start(dut)
    for core in range(16):
        bench.l1[core].config.snp_ready = 0.3
    for index in range(8):
        x = make_line(0, 0x90 + index, 0x60)
        y = make_line(1, 0x90 + index, 0x60)
        await bench.wait_done([bench.request(1, REQ_READ_SHARED, x), bench.request(1, REQ_READ_SHARED, y)])
        await bench.wait_done([bench.request(core, REQ_READ_SHARED, address) for core in (2, 5, 6)
                               for address in (x, y)])
        records = [bench.request(3, REQ_READ_UNIQUE, x), bench.request(4, REQ_READ_UNIQUE, y)]
        await bench.wait_done(records, 4000)
    await bench.finish()


@cocotb.test()
@top_test
async def test_dr11_replacement_bias(dut):
    bench = await start(dut)
    await fill_set(bench, 1, 0x177, 16, 4)
    previous = None
    for step in range(6):
        address = make_line(1, 0x177, 0x800 + step)
        mark = bench.cycle
        await bench.acquire(0, REQ_READ_SHARED, address)
        await bench.cycles(60)
        evicted = {snp.line for c, kind, core, snp in bench.events
                   if kind == "snp" and c >= mark and snp.line != address}
        expect(len(evicted) == 1, f"miss {step} into a full set back-invalidated {len(evicted)} lines, expected 1")
        if previous is not None:
            victims = [(c, core, snp.opcode) for c, kind, core, snp in bench.events
                       if kind == "snp" and c >= mark and snp.line == previous]
            expect(not victims, f"miss {step} evicted line {previous:#x} filled by the previous miss: "
                                f"{victims}")
        previous = address
    await bench.finish()


@cocotb.test()
@top_test
async def test_back_invalidation_entries_exhausted(dut):
    bench = await start(dut)
    sets = [0x2C0 + index for index in range(12)]
    for set_index in sets:
        await fill_set(bench, 0, set_index, 16, 1, first_tag=0x40)
    for core in range(16):
        bench.l1[core].config.snp_ready = 0.2
    # twelve misses into twelve full sets at once need more victims than the four reserved entries
    misses = [bench.request(index, REQ_READ_UNIQUE, make_line(0, set_index, 0x90)) for index, set_index in enumerate(sets)]
    misses += [bench.request(12 + index % 4, REQ_READ_SHARED, make_line(0, set_index, 0x91))
                for index, set_index in enumerate(sets[:4])]
    await bench.wait_done(misses, 10000)
    for core in range(16):
        bench.l1[core].config.snp_ready = 1.0
    for index, record in enumerate(misses[:6]):
        await still_tracked(bench, record.line, (record.core + 1) % 16)
    await bench.finish()


@cocotb.test()
@top_test
async def test_back_invalidation(dut):
    bench = await start(dut)
    set_index = 0x3A5
    lines = [make_line(1, set_index, 0x100 + way) for way in range(16)]
    await bench.wait_done([bench.request(way, REQ_READ_UNIQUE, address) for way, address in enumerate(lines)])
    for way, address in enumerate(lines):
        if way % 2:
            bench.l1[way].write(address)
    # every line of the full set has a ReadShared in flight, held up by its owner's closed SNP port
    for l1 in bench.l1:
        l1.snp_block = True
    readers = [bench.request((way + 1) % 16, REQ_READ_SHARED, address) for way, address in enumerate(lines)]
    await bench.cycles(40)
    newcomer = bench.request(0, REQ_READ_UNIQUE, make_line(1, set_index, 0x200))
    await bench.cycles(40)
    expect(newcomer.done < 0, f"{newcomer} answered while its victim's request still waited")
    for l1 in bench.l1:
        l1.snp_block = False
    await bench.wait_done(readers + [newcomer], 6000)
    await bench.cycles(100)
    victims = [r for r in readers if not bench.l1[r.core].holds(r.line)]
    expect(len(victims) == 1, f"{len(victims)} lines back-invalidated, expected one")
    for record in victims:
        late = [c for c, kind, core, snp in bench.events
                if kind == "snp" and core == record.core and snp.line == record.line]
        expect(late and min(late) > record.done, f"victim reader {record} snooped at {late} before its response "
                                                  f"at {record.done}")
    await bench.finish()


@cocotb.test()
@top_test
async def test_same_line_admission_order(dut):
    bench = await start(dut)
    address = make_line(1, 0x18, 0x18)
    records = []
    for core in range(16):
        records.append(bench.request(core, REQ_READ_UNIQUE if core % 3 else REQ_READ_SHARED, address))
        await bench.cycles(3)
    await bench.wait_done(records, 8000)
    accepted = sorted(records, key=lambda r: r.accepted)
    finished = sorted(records, key=lambda r: r.done)
    expect([r.core for r in accepted] == [r.core for r in finished],
           f"requests of one line accepted on an idle node in order {[r.core for r in accepted]} completed in "
           f"order {[r.core for r in finished]}")
    await bench.finish()
