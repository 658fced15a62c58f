import logging

from cocotb.triggers import FallingEdge
from cocotbext.apb import ApbBus, ApbMaster

# REGISTER MAP
RWZ_ID = 0x000
RWZ_BUILD = 0x004
RWZ_MODE = 0x008
RWZ_STATUS = 0x00C
RWZ_IRQ_STATUS = 0x010
RWZ_IRQ_ENABLE = 0x014
RWZ_RCFG_CMD = 0x020
RWZ_MAINT_BASE = 0x024
RWZ_MAINT_LIMIT = 0x028
RWZ_ERR_INFO = 0x040
RWZ_ERR_ADDR_LO = 0x044
RWZ_ERR_ADDR_HI = 0x048
RWZ_DMASK = 0x100
RWZ_SHADOW_DMASK = 0x120
RWZ_SHADOW_WIN_BASE = 0x300
RWZ_SHADOW_WIN_LIMIT = 0x304
RWZ_SHADOW_WIN_CTRL = 0x308

OP_MOVE = 1
OP_WINDOW = 2
OP_MAINT = 3
IRQ_COMMAND_REFUSED = 1 << 7
IRQ_CMD_DONE = 1 << 8
SCOPES = {"range": 0, "core": 1, "domain": 2}
MAINT_OPS = {"clean": 0, "clean_inv": 1}
NUM_DOMAINS = 8
PAGE_SHIFT = 12


class CommandRefused(RuntimeError):
    pass


class FirmwareDriver:
    """The firmware calls of the node over APB, one register access at a time."""

    def __init__(self, dut, poll_cycles=20000):
        self.dut = dut
        self.poll_cycles = poll_cycles
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        logging.getLogger(self.apb.log.name).setLevel(logging.WARNING)

    async def read(self, offset):
        return int(await self.apb.read(offset))

    async def write(self, offset, value):
        await self.apb.write(offset, value & 0xFFFFFFFF)

    async def _command(self, value):
        await self.write(RWZ_RCFG_CMD, value)
        for _ in range(self.poll_cycles // 8):
            status = await self.read(RWZ_IRQ_STATUS)
            if status & (IRQ_CMD_DONE | IRQ_COMMAND_REFUSED):
                await self.write(RWZ_IRQ_STATUS, status & (IRQ_CMD_DONE | IRQ_COMMAND_REFUSED))
                if status & IRQ_COMMAND_REFUSED:
                    raise CommandRefused(f"RWZ_RCFG_CMD {value:#x} refused")
                return
            for _ in range(8):
                await FallingEdge(self.dut.clk)
        raise TimeoutError(f"RWZ_RCFG_CMD {value:#x} did not finish in {self.poll_cycles} cycles")

    async def domain_move(self, core, to):
        masks = [await self.read(RWZ_SHADOW_DMASK + 4 * domain) for domain in range(NUM_DOMAINS)]
        masks = [mask & ~(1 << core) for mask in masks]
        masks[to] |= 1 << core
        for domain, mask in enumerate(masks):
            await self.write(RWZ_SHADOW_DMASK + 4 * domain, mask)
        await self._command(OP_MOVE)

    async def window_set(self, w, base, limit, nc):
        await self.write(RWZ_SHADOW_WIN_BASE + 16 * w, base >> PAGE_SHIFT)
        await self.write(RWZ_SHADOW_WIN_LIMIT + 16 * w, limit >> PAGE_SHIFT)
        await self.write(RWZ_SHADOW_WIN_CTRL + 16 * w, int(bool(nc)))
        await self._command(OP_WINDOW | (w << 4))

    async def maint(self, op, scope, arg=None):
        command = OP_MAINT | (MAINT_OPS[op] << 8) | (SCOPES[scope] << 9)
        if scope == "range":
            base, limit = arg
            await self.write(RWZ_MAINT_BASE, base >> PAGE_SHIFT)
            await self.write(RWZ_MAINT_LIMIT, limit >> PAGE_SHIFT)
        else:
            command |= (arg & 0xF) << 16
        await self._command(command)

    async def mode(self, strict):
        await self.write(RWZ_MODE, int(bool(strict)))

    async def status(self):
        status = await self.read(RWZ_STATUS)
        info = await self.read(RWZ_ERR_INFO)
        address = await self.read(RWZ_ERR_ADDR_LO) | (await self.read(RWZ_ERR_ADDR_HI) & 0xFF) << 32
        return {
            "busy": status & 1,
            "init": status >> 1 & 1,
            "op": status >> 4 & 3,
            "epoch": status >> 16,
            "error_valid": info & 1,
            "error_overflow": info >> 1 & 1,
            "error_class": info >> 4 & 7,
            "error_bank": info >> 7 & 1,
            "error_core": info >> 8 & 0xF,
            "error_way": info >> 12 & 0xF,
            "error_syndrome": info >> 16 & 0x7F,
            "error_address": address,
        }
