import cocotb

from common import expect, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES, _u
from env.channels import REQ_READ_UNIQUE, make_line
from env.firmware import OP_MOVE, RWZ_DMASK, RWZ_STATUS, command_word

MOVING = 5
TARGET_DOMAIN = 2
CLOSE_CYCLES = 4        # moving REQ ready is low from the fourth cycle after the command's access cycle


@cocotb.test()
@top_test
@watchdog(40000)
async def test_move_swap_at_ports(dut):
    """The swap of a MOVE seen at the ports. Back-to-back APB reads of RWZ_STATUS and RWZ_DMASK never show the
    new masks beside an old epoch or BUSY, or the reverse, the moving core's REQ ready is low from the close to
    the cycle of node_irq, and it rises in that cycle."""
    lines = [make_line(index & 1, 0x30 + index, 0x70) for index in range(8)]
    bench, firmware = await start_with_firmware(dut, lines=lines)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await bench.wait_done([bench.request(MOVING, REQ_READ_UNIQUE, address) for address in lines])
    for address in lines[::2]:
        bench.l1[MOVING].write(address)

    status = await firmware.read(RWZ_STATUS)
    epoch = status >> 16
    old_mask = await firmware.read(RWZ_DMASK + 4 * TARGET_DOMAIN)
    await firmware.stage_move(MOVING, TARGET_DOMAIN)

    ready = []

    def watch(cycle):
        ready.append((cycle, _u(dut.node_core_req_ready) >> MOVING & 1))

    bench.cycle_hooks.append(watch)
    rises = len(bench.irq_rises)
    written = await firmware.issue(command_word(OP_MOVE))
    write_access = firmware.accesses[-1].cycle

    # alternate reads until CMD_DONE
    reads = []
    while len(bench.irq_rises) == rises and bench.cycle < written + 20000:
        value = await firmware.read(RWZ_STATUS)
        reads.append((firmware.last.cycle, "status", value))
        value = await firmware.read(RWZ_DMASK + 4 * TARGET_DOMAIN)
        reads.append((firmware.last.cycle, "mask", value))
    for _ in range(3):
        value = await firmware.read(RWZ_STATUS)
        reads.append((firmware.last.cycle, "status", value))
    await firmware.wait_command(command_word(OP_MOVE))
    bench.cycle_hooks.remove(watch)
    done = bench.irq_rises[rises]

    # every read shows the state wholly before or wholly after the swap, in that order
    phases = []
    for cycle, kind, value in reads:
        if kind == "status":
            before = value & 1 == 1 and value >> 16 == epoch
            after = value & 1 == 0 and value >> 16 == epoch + 1
            expect(before or after, f"RWZ_STATUS {value:#x} at cycle {cycle} mixes BUSY and epoch of both sides "
                                    f"of the swap (epoch before {epoch})")
        else:
            before = value == old_mask
            after = value == old_mask | 1 << MOVING
            expect(before or after, f"RWZ_DMASK[{TARGET_DOMAIN}] {value:#x} at cycle {cycle}")
        phases.append((cycle, after))
    flips = [index for index in range(1, len(phases)) if phases[index][1] != phases[index - 1][1]]
    expect(len(flips) == 1 and phases[0][1] is False,
           f"reads around the swap show it more than once or never: {[(c, int(a)) for c, a in phases][-12:]}")

    # REQ ready of the moving core
    closed = [cycle for cycle, level in ready if write_access + CLOSE_CYCLES <= cycle < done and level]
    expect(not closed, f"core {MOVING} REQ ready high at {closed[:4]}, between the close (command access cycle "
                       f"{write_access}) and node_irq at {done}")
    opened = [level for cycle, level in ready if cycle == done]
    expect(opened == [1], f"core {MOVING} REQ ready {opened} in the cycle of node_irq at {done}, expected it to rise "
                          "there with its queues empty")
    bench.log.info("command write access at %d, node_irq at %d, %d register reads, swap seen between cycles %d "
                   "and %d", write_access, done, len(phases), phases[flips[0] - 1][0] if flips else -1,
                   phases[flips[0]][0] if flips else -1)
    await bench.finish()
