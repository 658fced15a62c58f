import cocotb

from common import describe, expect, line, snoops, start
from env.channels import (
    REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_RESERVED, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, SNP_INVALID, SNP_SHARED,
)

X = line(0, 0x50, 0x700)
Y = line(1, 0x51, 0x700)
Z = line(0, 0x52, 0x700)


@cocotb.test()
async def test_memory_errors(dut):
    bench = await start(dut, lines=[X, Y, Z])

    # SLVERR on R
    for address in (X, Y):
        bench.mems[address & 1].read_if.error_lines.add(address)
        bench.error_lines.add(address)
    records = [bench.request(1, REQ_READ_SHARED, X), bench.request(2, REQ_READ_UNIQUE, Y)]
    await bench.wait_done(records)
    for record in records:
        expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")
        expect(record.rsp_opcode == RSP_DATA_E, f"{record} not DataE")
    await bench.wait_done([bench.release(1, X), bench.release(2, Y)])
    for address in (X, Y):
        bench.mems[address & 1].read_if.error_lines.discard(address)
        bench.error_lines.discard(address)
    records = [bench.request(3, REQ_READ_SHARED, X), bench.request(4, REQ_READ_SHARED, Y)]
    await bench.wait_done(records)
    expect(all(r.err == 0 for r in records), "err flag stays after the memory recovered")

    # SLVERR on B is logged only
    bench.mems[0].write_if.error_lines.add(Z)
    await bench.acquire(1, REQ_READ_UNIQUE, Z)
    bench.l1[1].write(Z, 0x5555)
    await bench.wait_done([bench.release(1, Z)])
    await bench.cycles(bench.latency + 20)
    record = await bench.acquire(2, REQ_READ_SHARED, Z)
    expect(record.rsp_opcode == RSP_DATA_E and record.err == 0, f"{record} after a failed write")
    await bench.finish()


@cocotb.test()
async def test_protocol_errors(dut):
    bench = await start(dut, lines=[X, Y, Z])

    # reserved opcode served as ReadShared
    record = await bench.acquire(5, REQ_RESERVED, X)
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataE")
    await bench.acquire(6, REQ_READ_UNIQUE, Y)
    mark = bench.cycle
    record = await bench.acquire(5, REQ_RESERVED, Y)
    expect(record.rsp_opcode == RSP_DATA_S, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataS")
    found = snoops(bench, Y, mark)
    expect([(c, o) for _, c, o in found] == [(6, SNP_SHARED)], f"expected SnpShared to core 6, saw {describe(found)}")

    # requests with the requester's bit set are served as if it were clear and never snoop the requester
    await bench.acquire(7, REQ_READ_SHARED, Z)
    await bench.acquire(8, REQ_READ_SHARED, Z)
    mark = bench.cycle
    record = await bench.acquire(7, REQ_READ_SHARED, Z)
    expect(record.rsp_opcode == RSP_DATA_S, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataS")
    record = await bench.acquire(8, REQ_READ_UNIQUE, Z)
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataE")
    found = snoops(bench, Z, mark)
    expect([(c, o) for _, c, o in found] == [(7, SNP_INVALID)], f"expected SnpInvalid to core 7, saw {describe(found)}")

    # snoop answers that no snoop asked for are sunk and dropped
    for tag in (0x00, 0x41, 0x7F):
        bench.l1[9].stray_answer(tag, bench.cycle)
    await bench.cycles(20)
    records = [bench.request(2, REQ_READ_SHARED, X), bench.request(3, REQ_READ_UNIQUE, Y)]
    await bench.wait_done(records)
    await bench.finish()
