import cocotb

from common import expect, start
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, make_line
from env.driver import (
    RWZ_DMASK, RWZ_ID, RWZ_IRQ_ENABLE, RWZ_STATUS, FirmwareDriver,
)


@cocotb.test()
async def test_registers_after_reset(dut):
    bench = await start(dut)
    driver = FirmwareDriver(dut)
    expect(await driver.read(RWZ_ID) == 0x525A0100, "RWZ_ID")
    expect(await driver.read(RWZ_IRQ_ENABLE) == 0x102, "RWZ_IRQ_ENABLE reset value")
    expect(await driver.read(RWZ_DMASK) == 0xFFFF, "RWZ_DMASK[0] reset value")
    await bench.cycles(600)
    expect(await driver.read(RWZ_STATUS) == 0, "RWZ_STATUS after the init walk")
    await bench.finish()


@cocotb.test()
async def test_dr8_set_full_during_move(dut):
    bench = await start(dut)
    driver = FirmwareDriver(dut)
    moving = 5
    full_set = [make_line(0, 0x1A0, 0x100 + way) for way in range(16)]
    await bench.wait_done([bench.request(way, REQ_READ_SHARED, address) for way, address in enumerate(full_set)])
    await bench.wait_done([bench.request((way + 7) % 16, REQ_READ_SHARED, address)
                           for way, address in enumerate(full_set)])
    # other cores keep the tracker near full while the moving core misses into the full set
    background = []
    for core in range(16):
        if core == moving:
            continue
        for index in range(12):
            background.append(bench.request(core, REQ_READ_UNIQUE, make_line(0, 0x200 + index, 0x40 + core)))
    parked = [bench.request(moving, REQ_READ_SHARED, make_line(0, 0x1A0, 0x300 + index)) for index in range(4)]
    await bench.cycles(4)
    start_cycle = bench.cycle
    await driver.domain_move(core=moving, to=1)
    bench.log.info("MOVE took %d cycles", bench.cycle - start_cycle)
    expect(all(r.done >= 0 for r in parked), "MOVE finished before the moving core's requests drained")
    expect(not bench.l1[moving].lines, f"core {moving} still holds {len(bench.l1[moving].lines)} lines after MOVE")
    await bench.wait_done(background, 20000)
    await bench.finish()
