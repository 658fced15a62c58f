import logging
from dataclasses import dataclass

from cocotb.triggers import FallingEdge, Lock
from cocotbext.apb import ApbBus, ApbMaster

from .channels import NUM_CORES
from .ref_model import core_domain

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
RWZ_CNT = 0x050
RWZ_ECC_INJ_CTRL = 0x070
RWZ_ECC_INJ_MASK_LO = 0x074
RWZ_ECC_INJ_MASK_HI = 0x078
RWZ_LLC_CTRL = 0x080
RWZ_LLC_ERR_INFO = 0x084
RWZ_LLC_ERR_ADDR_LO = 0x088
RWZ_LLC_ERR_ADDR_HI = 0x08C
RWZ_CNT_LLC = 0x090
RWZ_LLC_HIT = 0x0A0
RWZ_LLC_MISS = 0x0A8
RWZ_LLC_DIRTY_EVICT = 0x0B0
RWZ_LLC_INJ_CTRL = 0x0C0
RWZ_LLC_INJ_MASK_LO = 0x0C4
RWZ_LLC_INJ_MASK_MID = 0x0C8
RWZ_LLC_INJ_MASK_HI = 0x0CC
RWZ_DMASK = 0x100
RWZ_SHADOW_DMASK = 0x120
RWZ_WIN_BASE = 0x200
RWZ_WIN_LIMIT = 0x204
RWZ_WIN_CTRL = 0x208
RWZ_SHADOW_WIN_BASE = 0x300
RWZ_SHADOW_WIN_LIMIT = 0x304
RWZ_SHADOW_WIN_CTRL = 0x308

# ERROR CLASSES
ERR_ECC_CORRECTED = 0
ERR_ECC_UNCORRECTED = 1
ERR_DOMAIN = 2
ERR_PROTOCOL = 3
ERR_MEM_READ = 4
ERR_MEM_WRITE = 5
ERR_BYPASS_DECODE = 6
ERR_COMMAND = 7
ERR_LLC_TAG_CORRECTED = 8
ERR_LLC_TAG_UNCORRECTED = 9
ERR_LLC_DATA_CORRECTED = 10
ERR_LLC_DATA_UNCORRECTED = 11
ERR_NAMES = ("ECC_CORR", "ECC_UNCORR", "DOMAIN", "PROTOCOL", "MEM_RD", "MEM_WR", "BYP_DECERR", "CMD_REFUSED",
             "LLC_TAG_CORR", "LLC_TAG_UNCORR", "LLC_DATA_CORR", "LLC_DATA_UNCORR")
FILTER_CLASSES = range(8)
LLC_CLASSES = range(8, 12)

# FIELDS
OP_NONE = 0
OP_MOVE = 1
OP_WINDOW = 2
OP_MAINT = 3
IRQ_COMMAND_REFUSED = 1 << ERR_COMMAND
IRQ_CMD_DONE = 1 << 8
IRQ_ENABLE_RESET = 0x102
IRQ_ENABLE_RESET_LLC = 0x1502
IRQ_ERRORS = 0xFF
IRQ_ERRORS_LLC = 0x1EFF
SCOPES = {"range": 0, "core": 1, "domain": 2}
MAINT_OPS = {"clean": 0, "clean_inv": 1}
TARGETS = {"filter": 0, "llc": 1}
TARGET_LLC = 1
LLC_ARRAYS = {"tag": 0, "data": 1}
NUM_DOMAINS = 8
NUM_WINDOWS = 8
PAGE_SHIFT = 12
PAGE_MASK = (1 << 28) - 1
STATUS_INIT = 0x3
ID_VALUE = 0x525A0101
BUILD_VALUE = NUM_CORES | 10 << 8 | 64 << 16
LLC_WAYS = 8
BUILD_VALUE_LLC = BUILD_VALUE | LLC_WAYS << 24
CODEWORD_W = 48
LLC_CODEWORD_W = 72
ALL_CORES = (1 << NUM_CORES) - 1
FULL_RANGE = (0, (1 << 40) - 1)


def command_word(op, window=0, maint_op=0, scope=0, arg=0, target=0):
    return ((op & 3) | (window & 7) << 4 | (maint_op & 1) << 8 | (scope & 3) << 9 | (target & 1) << 11
            | (arg & 0xF) << 16)


def counter_offset(error_class):
    """RWZ_CNT[c]. The LLC classes 8 to 11 sit apart from the others, above the ECC injection registers."""
    if error_class >= 8:
        return RWZ_CNT_LLC + 4 * (error_class - 8)
    return RWZ_CNT + 4 * error_class


def llc_ways_of(build):
    return build >> 24 & 0xFF


@dataclass
class Register:
    name: str
    access: str      # ro, rw, w1c, count, shadow, command, err_info
    reset: int
    mask: int        # bits that read back what was written


def register_map(llc_ways=0):
    """Every mapped register of the specification, by offset, for a node with or without the slice."""
    llc = bool(llc_ways)
    table = {
        RWZ_ID: Register("RWZ_ID", "ro", ID_VALUE, 0),
        RWZ_BUILD: Register("RWZ_BUILD", "ro", BUILD_VALUE | (llc_ways & 0xFF) << 24, 0),
        RWZ_MODE: Register("RWZ_MODE", "rw", 0, 0x1),
        RWZ_STATUS: Register("RWZ_STATUS", "ro", 0, 0),
        RWZ_IRQ_STATUS: Register("RWZ_IRQ_STATUS", "w1c", 0, 0x1FFF if llc else 0x1FF),
        RWZ_IRQ_ENABLE: Register("RWZ_IRQ_ENABLE", "rw", IRQ_ENABLE_RESET_LLC if llc else IRQ_ENABLE_RESET,
                                 0x1FFF if llc else 0x1FF),
        RWZ_RCFG_CMD: Register("RWZ_RCFG_CMD", "command", 0, 0x000F0F73 if llc else 0x000F0773),
        RWZ_MAINT_BASE: Register("RWZ_MAINT_BASE", "shadow", 0, PAGE_MASK),
        RWZ_MAINT_LIMIT: Register("RWZ_MAINT_LIMIT", "shadow", 0, PAGE_MASK),
        RWZ_ERR_INFO: Register("RWZ_ERR_INFO", "err_info", 0, 0),
        RWZ_ERR_ADDR_LO: Register("RWZ_ERR_ADDR_LO", "ro", 0, 0),
        RWZ_ERR_ADDR_HI: Register("RWZ_ERR_ADDR_HI", "ro", 0, 0),
        RWZ_ECC_INJ_CTRL: Register("RWZ_ECC_INJ_CTRL", "rw", 0, 0x3),
        RWZ_ECC_INJ_MASK_LO: Register("RWZ_ECC_INJ_MASK_LO", "rw", 0, 0xFFFFFFFF),
        RWZ_ECC_INJ_MASK_HI: Register("RWZ_ECC_INJ_MASK_HI", "rw", 0, (1 << (CODEWORD_W - 32)) - 1),
    }
    for cls in range(8):
        table[RWZ_CNT + 4 * cls] = Register(f"RWZ_CNT[{cls}] {ERR_NAMES[cls]}", "count", 0, 0)
    for domain in range(NUM_DOMAINS):
        reset = ALL_CORES if domain == 0 else 0
        table[RWZ_DMASK + 4 * domain] = Register(f"RWZ_DMASK[{domain}]", "ro", reset, 0)
        table[RWZ_SHADOW_DMASK + 4 * domain] = Register(f"RWZ_SHADOW_DMASK[{domain}]", "shadow", reset, ALL_CORES)
    for window in range(NUM_WINDOWS):
        for offset, field, mask in ((0, "BASE", PAGE_MASK), (4, "LIMIT", PAGE_MASK), (8, "CTRL", 1)):
            table[RWZ_WIN_BASE + 16 * window + offset] = Register(f"RWZ_WIN_{field}[{window}]", "ro", 0, 0)
            table[RWZ_SHADOW_WIN_BASE + 16 * window + offset] = Register(
                f"RWZ_SHADOW_WIN_{field}[{window}]", "shadow", 0, mask)
    if llc:
        table.update({
            RWZ_LLC_CTRL: Register("RWZ_LLC_CTRL", "rw", 0, 0x1),
            RWZ_LLC_ERR_INFO: Register("RWZ_LLC_ERR_INFO", "err_info", 0, 0),
            RWZ_LLC_ERR_ADDR_LO: Register("RWZ_LLC_ERR_ADDR_LO", "ro", 0, 0),
            RWZ_LLC_ERR_ADDR_HI: Register("RWZ_LLC_ERR_ADDR_HI", "ro", 0, 0),
            RWZ_LLC_INJ_CTRL: Register("RWZ_LLC_INJ_CTRL", "rw", 0, 0x77),
            RWZ_LLC_INJ_MASK_LO: Register("RWZ_LLC_INJ_MASK_LO", "rw", 0, 0xFFFFFFFF),
            RWZ_LLC_INJ_MASK_MID: Register("RWZ_LLC_INJ_MASK_MID", "rw", 0, 0xFFFFFFFF),
            RWZ_LLC_INJ_MASK_HI: Register("RWZ_LLC_INJ_MASK_HI", "rw", 0, 0xFF),
        })
        for cls in LLC_CLASSES:
            table[counter_offset(cls)] = Register(f"RWZ_CNT[{cls}] {ERR_NAMES[cls]}", "count", 0, 0)
        for bank in (0, 1):
            for base, name in ((RWZ_LLC_HIT, "HIT"), (RWZ_LLC_MISS, "MISS"), (RWZ_LLC_DIRTY_EVICT, "DIRTY_EVICT")):
                table[base + 4 * bank] = Register(f"RWZ_LLC_{name}[{bank}]", "count", 0, 0)
    return table


REGISTERS = register_map()
REGISTERS_LLC = register_map(LLC_WAYS)


def register_name(offset):
    register = REGISTERS_LLC.get(offset)
    return register.name if register else f"unmapped {offset:#05x}"


class ApbError(RuntimeError):
    pass


class CommandRefused(RuntimeError):
    pass


@dataclass
class Access:
    cycle: int
    write: bool
    offset: int
    value: int
    strobe: int
    slverr: int


class FirmwareDriver:
    """The firmware calls of the specification over APB, one register access at a time.

    cocotbext-apb drives the transfers. PSLVERR is sampled here in the cycle the transfer completes, so that a
    test can see it on every access instead of declaring it beforehand.
    """

    def __init__(self, dut, bench=None, poll_cycles=40000, poll_gap=4):
        self.dut = dut
        self.bench = bench
        self.poll_cycles = poll_cycles
        self.poll_gap = poll_gap
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, timeout_max=2000)
        self.apb.pslverr_present = False
        self.apb.return_int = True
        logging.getLogger(self.apb.log.name).setLevel(logging.WARNING)
        self.lock = Lock()
        self.accesses = []
        self.last = None
        self.commands = []
        self.on_reset()
        if bench is not None:
            bench.irq_allowed = True
            bench.firmware = self

    def on_reset(self):
        """The driver's copy of what it staged, back at the reset values."""
        self.shadow = [ALL_CORES] + [0] * (NUM_DOMAINS - 1)
        self.strict = False
        self.commands = []
        self.pending = None
        self.alloc_dis = False
        self.llc_counts_written = False
        self.llc_ways = None            # RWZ_BUILD.LLC_WAYS once read
        self.maint_pages = [0, 0]       # RWZ_MAINT_BASE and RWZ_MAINT_LIMIT as written

    @property
    def model(self):
        return self.bench.model if self.bench is not None else None

    def _note(self, record):
        """Tells the reference model about policy changes that a successful write makes."""
        if not record.write or record.slverr or record.strobe != 0xF:
            return
        offset = record.offset
        if RWZ_SHADOW_DMASK <= offset < RWZ_SHADOW_DMASK + 4 * NUM_DOMAINS:
            self.shadow[(offset - RWZ_SHADOW_DMASK) // 4] = record.value & ALL_CORES
        elif offset == RWZ_MODE and self.model is not None:
            strict = bool(record.value & 1)
            if strict != self.strict:
                self.strict = strict
                self.model.set_policy(strict=strict, earliest=record.cycle - 1, latest=record.cycle + 2)
        elif offset in (RWZ_MAINT_BASE, RWZ_MAINT_LIMIT):
            self.maint_pages[offset == RWZ_MAINT_LIMIT] = record.value & PAGE_MASK
        elif offset == RWZ_LLC_CTRL:
            self.alloc_dis = bool(record.value & 1)
            if self.model is not None:
                self.model.llc.set_alloc_dis(self.alloc_dis)
        elif offset == RWZ_LLC_INJ_CTRL and record.value & 1 and self.model is not None:
            self.model.llc.inject()
        elif RWZ_LLC_HIT <= offset < RWZ_LLC_DIRTY_EVICT + 8:
            self.llc_counts_written = True
        elif offset == RWZ_RCFG_CMD and record.value & 3 and self.model is not None:
            llc_maint = record.value & 3 == OP_MAINT and record.value >> 11 & 1 == TARGET_LLC
            # an LLC MAINT snoops no core, and a MOVE sweep snoops only the moving cores
            self.model.sweep_active = not llc_maint
            current = self.model.masks_now()
            self.model.sweep_cores = None if record.value & 3 != OP_MOVE else {
                core for core in range(NUM_CORES) if core_domain(self.shadow, core) != core_domain(current, core)}
            self.pending = (record.value & 3, list(self.shadow), record.cycle)
            if llc_maint:
                op = "clean_inv" if record.value >> 8 & 1 else "clean"
                self.model.llc.maint_start(op, *self.maint_pages, record.cycle)

    def _finished(self, refused, cycle):
        pending = self.pending
        self.pending = None
        if self.model is None or pending is None:
            return
        self.model.sweep_active = False
        self.model.sweep_cores = None
        self.model.llc.maint_done(cycle, refused)
        op, masks, written = pending
        if op == OP_MOVE and not refused:
            # CMD_DONE raises node_irq once the masks are live
            rises = [rise for rise in self.bench.irq_rises if rise > written]
            self.model.set_policy(masks=masks, earliest=written, latest=min(rises + [cycle]))

    def _cycle(self):
        return self.bench.cycle if self.bench is not None else 0

    # RAW ACCESS
    async def access(self, write, offset, value=0, strobe=0xF):
        """One APB transfer; returns (read data, PSLVERR)."""
        async with self.lock:
            if write:
                await self.apb.write(offset, value & 0xFFFFFFFF, strb=strobe)
                data = 0
            else:
                data = int(await self.apb.read(offset))
            if not _known(self.dut.apb_pready) or not int(self.dut.apb_pready.value):
                raise ApbError(f"APB transfer to {register_name(offset)} ended without PREADY")
            # an unknown PSLVERR counts as an error response
            slverr = int(self.dut.apb_pslverr.value) if _known(self.dut.apb_pslverr) else 1
            if not write and not _known(self.dut.apb_prdata):
                raise ApbError(f"read of {register_name(offset)} returned unknown bits {self.dut.apb_prdata.value}")
            record = Access(self._cycle(), write, offset, value if write else data, strobe, slverr)
            self.accesses.append(record)
            self.last = record
            self._note(record)
            return data, slverr

    async def read(self, offset, allow_error=False):
        data, slverr = await self.access(False, offset)
        if slverr and not allow_error:
            raise ApbError(f"read of {register_name(offset)} answered PSLVERR at cycle {self.last.cycle}")
        return data

    async def write(self, offset, value, allow_error=False, strobe=0xF):
        _, slverr = await self.access(True, offset, value, strobe)
        if slverr and not allow_error:
            raise ApbError(f"write of {value:#x} to {register_name(offset)} answered PSLVERR at cycle "
                           f"{self.last.cycle}")
        return slverr

    # COMMANDS
    async def wait_idle(self, timeout=None):
        """Polls RWZ_STATUS until BUSY is clear, since shadow and command writes are refused while it is set."""
        timeout = timeout or self.poll_cycles
        start = self._cycle()
        while await self.read(RWZ_STATUS) & 1:
            if self._cycle() - start > timeout:
                raise TimeoutError(f"RWZ_STATUS.BUSY still set {timeout} cycles after cycle {start}")
            for _ in range(self.poll_gap):
                await FallingEdge(self.dut.clk)

    async def issue(self, value):
        """Clears old CMD_DONE and refused causes, then writes RWZ_RCFG_CMD; returns the cycle of the write."""
        await self.write(RWZ_IRQ_STATUS, IRQ_CMD_DONE | IRQ_COMMAND_REFUSED)
        slverr = await self.write(RWZ_RCFG_CMD, value, allow_error=True)
        written = self.last.cycle
        self.commands.append({"value": value, "written": written, "slverr": slverr})
        if slverr:
            raise CommandRefused(f"RWZ_RCFG_CMD {value:#x} answered PSLVERR (busy) at cycle {written}")
        return written

    async def wait_command(self, value=0, timeout=None):
        """Polls RWZ_IRQ_STATUS for CMD_DONE or the refused bit and clears it; returns the cycle it was seen."""
        timeout = timeout or self.poll_cycles
        start = self._cycle()
        while self._cycle() - start < timeout:
            status = await self.read(RWZ_IRQ_STATUS)
            if status & (IRQ_CMD_DONE | IRQ_COMMAND_REFUSED):
                seen = self.last.cycle
                await self.write(RWZ_IRQ_STATUS, status & (IRQ_CMD_DONE | IRQ_COMMAND_REFUSED))
                if self.commands:
                    self.commands[-1]["done"] = seen
                self._finished(bool(status & IRQ_COMMAND_REFUSED), seen)
                if status & IRQ_COMMAND_REFUSED:
                    raise CommandRefused(f"RWZ_RCFG_CMD {value:#x} refused (IRQ_STATUS {status:#x}) at cycle {seen}")
                return seen
            for _ in range(self.poll_gap):
                await FallingEdge(self.dut.clk)
            if self.bench is not None and self.bench.checker.failed:
                self.bench.checker.raise_if_failed()
        state = decode_status(await self.read(RWZ_STATUS), await self.read(RWZ_ERR_INFO), 0)
        detail = f"; {self.bench.describe_outstanding()}" if self.bench is not None else ""
        raise TimeoutError(f"RWZ_RCFG_CMD {value:#x} polled from cycle {start} showed neither CMD_DONE nor the "
                           f"refused bit within {timeout} cycles; RWZ_STATUS busy {state['busy']} op "
                           f"{state['op']}{detail}")

    async def command(self, value, timeout=None):
        await self.issue(value)
        return await self.wait_command(value, timeout)

    async def stage_move(self, core, to):
        await self.wait_idle()
        masks = [await self.read(RWZ_SHADOW_DMASK + 4 * domain) for domain in range(NUM_DOMAINS)]
        masks = [mask & ~(1 << core) for mask in masks]
        masks[to] |= 1 << core
        for domain, mask in enumerate(masks):
            await self.write(RWZ_SHADOW_DMASK + 4 * domain, mask)
        return masks

    async def domain_move(self, core, to, timeout=None):
        await self.stage_move(core, to)
        return await self.command(command_word(OP_MOVE), timeout)

    async def stage_window(self, w, base, limit, nc):
        await self.wait_idle()
        await self.write(RWZ_SHADOW_WIN_BASE + 16 * w, base >> PAGE_SHIFT)
        await self.write(RWZ_SHADOW_WIN_LIMIT + 16 * w, limit >> PAGE_SHIFT)
        await self.write(RWZ_SHADOW_WIN_CTRL + 16 * w, int(bool(nc)))

    async def window_set(self, w, base, limit, nc, timeout=None):
        await self.stage_window(w, base, limit, nc)
        return await self.command(command_word(OP_WINDOW, window=w), timeout)

    async def stage_maint(self, op, scope, arg=0, base=None, limit=None, target="filter"):
        await self.wait_idle()
        if scope == "range":
            await self.write(RWZ_MAINT_BASE, base >> PAGE_SHIFT)
            await self.write(RWZ_MAINT_LIMIT, limit >> PAGE_SHIFT)
            arg = 0
        return command_word(OP_MAINT, maint_op=MAINT_OPS[op], scope=SCOPES.get(scope, scope), arg=arg,
                            target=TARGETS.get(target, target))

    async def maint(self, op, scope, arg=0, base=None, limit=None, timeout=None, target="filter"):
        """A MAINT of the filter or, with target 'llc', of the slice. A range scope takes base and limit as
        byte addresses."""
        value = await self.stage_maint(op, scope, arg, base, limit, target)
        return await self.command(value, timeout)

    async def llc_clean(self, op="clean", base=FULL_RANGE[0], limit=FULL_RANGE[1], timeout=None):
        """An LLC clean or clean-invalidate over a range, the whole 40-bit range unless given."""
        return await self.maint(op, "range", base=base, limit=limit, timeout=timeout, target="llc")

    async def mode(self, strict):
        await self.write(RWZ_MODE, int(bool(strict)))

    async def build(self):
        """Reads RWZ_BUILD and keeps its LLC_WAYS field, zero on a node without the slice."""
        value = await self.read(RWZ_BUILD)
        self.llc_ways = llc_ways_of(value)
        if self.bench is not None:
            self.bench.set_llc_ways(self.llc_ways)
        return value

    async def has_llc(self):
        if self.llc_ways is None:
            await self.build()
        return bool(self.llc_ways)

    async def status(self):
        """RWZ_STATUS and the capture registers, and on a node with the slice its capture registers last."""
        status = await self.read(RWZ_STATUS)
        info = await self.read(RWZ_ERR_INFO)
        address = await self.read(RWZ_ERR_ADDR_LO) | (await self.read(RWZ_ERR_ADDR_HI) & 0xFF) << 32
        state = decode_status(status, info, address)
        if await self.has_llc():
            state.update(await self.llc_error())
        return state

    # ERRORS
    async def counters(self, classes=FILTER_CLASSES):
        return [await self.read(counter_offset(cls)) for cls in classes]

    async def clear_errors(self):
        """Clears the captures, every counter and every error bit of RWZ_IRQ_STATUS."""
        llc = await self.has_llc()
        await self.write(RWZ_ERR_INFO, 1)
        if llc:
            await self.write(RWZ_LLC_ERR_INFO, 1)
        for cls in range(12 if llc else 8):
            await self.write(counter_offset(cls), 0)
        await self.write(RWZ_IRQ_STATUS, IRQ_ERRORS_LLC if llc else IRQ_ERRORS)

    async def inject(self, bank, bits):
        """Arms the ECC injection of one bank with the codeword bits to flip."""
        mask = sum(1 << bit for bit in bits)
        await self.write(RWZ_ECC_INJ_MASK_LO, mask & 0xFFFFFFFF)
        await self.write(RWZ_ECC_INJ_MASK_HI, mask >> 32)
        await self.write(RWZ_ECC_INJ_CTRL, 1 | (bank & 1) << 1)

    # LLC SLICE
    async def llc_alloc_dis(self, value):
        """RWZ_LLC_CTRL.ALLOC_DIS, which is not locked, so the call does not wait."""
        await self.write(RWZ_LLC_CTRL, int(bool(value)))

    async def llc_counts(self, bank):
        """The hit, miss and dirty-eviction counters of one bank."""
        return {
            "hit": await self.read(RWZ_LLC_HIT + 4 * bank),
            "miss": await self.read(RWZ_LLC_MISS + 4 * bank),
            "dirty_evict": await self.read(RWZ_LLC_DIRTY_EVICT + 4 * bank),
        }

    async def clear_llc_counts(self):
        for bank in (0, 1):
            for base in (RWZ_LLC_HIT, RWZ_LLC_MISS, RWZ_LLC_DIRTY_EVICT):
                await self.write(base + 4 * bank, 0)

    async def llc_error(self):
        info = await self.read(RWZ_LLC_ERR_INFO)
        address = await self.read(RWZ_LLC_ERR_ADDR_LO) | (await self.read(RWZ_LLC_ERR_ADDR_HI) & 0xFF) << 32
        return decode_llc_error(info, address)

    async def clear_llc_error(self):
        await self.write(RWZ_LLC_ERR_INFO, 1)

    async def llc_inject(self, bank, array, bits, word=0):
        """Arms the LLC ECC injection of one bank. array is 'tag' or 'data', and bits are codeword bit numbers,
        for data those of word WORD laid out as {check, data}."""
        mask = sum(1 << bit for bit in bits)
        await self.write(RWZ_LLC_INJ_MASK_LO, mask & 0xFFFFFFFF)
        await self.write(RWZ_LLC_INJ_MASK_MID, mask >> 32 & 0xFFFFFFFF)
        await self.write(RWZ_LLC_INJ_MASK_HI, mask >> 64 & 0xFF)
        await self.write(RWZ_LLC_INJ_CTRL, 1 | (bank & 1) << 1 | LLC_ARRAYS.get(array, array) << 2 | (word & 7) << 4)

    async def active_masks(self):
        return [await self.read(RWZ_DMASK + 4 * domain) for domain in range(NUM_DOMAINS)]

    async def shadow_masks(self):
        return [await self.read(RWZ_SHADOW_DMASK + 4 * domain) for domain in range(NUM_DOMAINS)]

    async def active_window(self, w):
        return [await self.read(RWZ_WIN_BASE + 16 * w + 4 * index) for index in range(3)]


def _known(handle):
    try:
        int(handle.value)
        return True
    except ValueError:
        return False


def decode_status(status, info, address):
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


def decode_llc_error(info, address):
    return {
        "llc_error_valid": info & 1,
        "llc_error_overflow": info >> 1 & 1,
        "llc_error_class": info >> 4 & 0xF,
        "llc_error_bank": info >> 8 & 1,
        "llc_error_way": info >> 12 & 7,
        "llc_error_word": info >> 16 & 7,
        "llc_error_syndrome": info >> 24 & 0xFF,
        "llc_error_address": address,
    }
