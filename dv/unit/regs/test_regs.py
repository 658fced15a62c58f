import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

# FULL BUILD SIZES
NUM_CORES = 16
SET_BITS = 10
TRK_ENTRIES = 64
CODEWORD_W = 48
NUM_SOURCES = 19
NUM_CLASSES = 8
COUNT_MAX = 0xFFFFFFFF
LLC_WAYS = 8
LLC_TAG_CODEWORD_W = 32
LLC_SOURCES = 6  # per bank
NUM_BANKS = 2

# REGISTER MAP, from the interface specification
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
RWZ_LLC_CNT = 0x090  # classes 8 to 11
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
RWZ_SHADOW_WIN_BASE = 0x300

ERR_ECC_CORR, ERR_ECC_UNCORR, ERR_DOMAIN, ERR_PROTOCOL = 0, 1, 2, 3
ERR_MEM_READ, ERR_MEM_WRITE, ERR_BYPASS, ERR_COMMAND = 4, 5, 6, 7
CAPTURE_ORDER = [1, 0, 2, 3, 4, 5, 6, 7]
IRQ_CMD_DONE = 1 << 8
IRQ_ENABLE_RESET = 0x1502
IRQ_BITS = 13
PAGE_MASK = 0x0FFFFFFF
CMD_MASK = 0x000F0F73

# LLC error classes 8 to 11, as the field of llc_err_event_t holds them
LLC_TAG_CORR, LLC_TAG_UNCORR, LLC_DATA_CORR, LLC_DATA_UNCORR = 0, 1, 2, 3
LLC_CAPTURE_ORDER = [LLC_TAG_UNCORR, LLC_DATA_UNCORR, LLC_TAG_CORR, LLC_DATA_CORR]

# packed struct widths of the full build, first field in the top bits
ERR_FIELDS = [("cls", 3), ("count", 5), ("bank", 1), ("line", 34), ("core", 4), ("way", 4), ("syndrome", 7)]
ERR_W = sum(width for _, width in ERR_FIELDS)
CMD_FIELDS = [("op", 2), ("window", 3), ("clean_inv", 1), ("llc", 1), ("scope", 2), ("arg", 4), ("base", 28),
              ("limit", 28)]
LLC_ERR_FIELDS = [("cls", 2), ("count", 4), ("bank", 1), ("line", 34), ("way", 3), ("word", 3), ("syndrome", 8)]
LLC_ERR_W = sum(width for _, width in LLC_ERR_FIELDS)
WIN_FIELDS = [("base", 28), ("limit", 28), ("nc", 1)]
WIN_W = 57


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def mapped_reset_values():
    """Every mapped register and its reset value."""
    values = {
        RWZ_ID: 0x525A0101,
        RWZ_BUILD: NUM_CORES | SET_BITS << 8 | TRK_ENTRIES << 16 | LLC_WAYS << 24,
        RWZ_MODE: 0,
        RWZ_STATUS: 0,
        RWZ_IRQ_STATUS: 0,
        RWZ_IRQ_ENABLE: IRQ_ENABLE_RESET,
        RWZ_RCFG_CMD: 0,
        RWZ_MAINT_BASE: 0,
        RWZ_MAINT_LIMIT: 0,
        RWZ_ERR_INFO: 0,
        RWZ_ERR_ADDR_LO: 0,
        RWZ_ERR_ADDR_HI: 0,
        RWZ_ECC_INJ_CTRL: 0,
        RWZ_ECC_INJ_MASK_LO: 0,
        RWZ_ECC_INJ_MASK_HI: 0,
        RWZ_LLC_CTRL: 0,
        RWZ_LLC_ERR_INFO: 0,
        RWZ_LLC_ERR_ADDR_LO: 0,
        RWZ_LLC_ERR_ADDR_HI: 0,
        RWZ_LLC_INJ_CTRL: 0,
        RWZ_LLC_INJ_MASK_LO: 0,
        RWZ_LLC_INJ_MASK_MID: 0,
        RWZ_LLC_INJ_MASK_HI: 0,
    }
    for c in range(NUM_CLASSES):
        values[RWZ_CNT + 4 * c] = 0
    for c in range(4):
        values[RWZ_LLC_CNT + 4 * c] = 0
    for b in range(NUM_BANKS):
        for base in (RWZ_LLC_HIT, RWZ_LLC_MISS, RWZ_LLC_DIRTY_EVICT):
            values[base + 4 * b] = 0
    for d in range(8):
        values[RWZ_DMASK + 4 * d] = 0xFFFF if d == 0 else 0
        values[RWZ_SHADOW_DMASK + 4 * d] = 0xFFFF if d == 0 else 0
    for w in range(8):
        for field in range(3):
            values[RWZ_WIN_BASE + 16 * w + 4 * field] = 0
            values[RWZ_SHADOW_WIN_BASE + 16 * w + 4 * field] = 0
    return values


# RW registers and their writable bits
RW_MASKS = {
    RWZ_MODE: 0x1,
    RWZ_IRQ_ENABLE: (1 << IRQ_BITS) - 1,
    RWZ_LLC_CTRL: 0x1,
    RWZ_LLC_INJ_MASK_LO: 0xFFFFFFFF,
    RWZ_LLC_INJ_MASK_MID: 0xFFFFFFFF,
    RWZ_LLC_INJ_MASK_HI: 0xFF,
    RWZ_MAINT_BASE: PAGE_MASK,
    RWZ_MAINT_LIMIT: PAGE_MASK,
    RWZ_ECC_INJ_MASK_LO: 0xFFFFFFFF,
    RWZ_ECC_INJ_MASK_HI: (1 << (CODEWORD_W - 32)) - 1,
    **{RWZ_SHADOW_DMASK + 4 * d: 0xFFFF for d in range(8)},
    **{RWZ_SHADOW_WIN_BASE + 16 * w: PAGE_MASK for w in range(8)},
    **{RWZ_SHADOW_WIN_BASE + 16 * w + 4: PAGE_MASK for w in range(8)},
    **{RWZ_SHADOW_WIN_BASE + 16 * w + 8: 0x1 for w in range(8)},
}
RO_REGISTERS = [RWZ_ID, RWZ_BUILD, RWZ_STATUS, RWZ_ERR_ADDR_LO, RWZ_ERR_ADDR_HI, RWZ_LLC_ERR_ADDR_LO,
                RWZ_LLC_ERR_ADDR_HI] + \
    [RWZ_DMASK + 4 * d for d in range(8)] + \
    [RWZ_WIN_BASE + 16 * w + 4 * f for w in range(8) for f in range(3)]
SHADOW_REGISTERS = [RWZ_MAINT_BASE, RWZ_MAINT_LIMIT] + [RWZ_SHADOW_DMASK + 4 * d for d in range(8)] + \
    [RWZ_SHADOW_WIN_BASE + 16 * w + 4 * f for w in range(8) for f in range(3)]


class LogModel:
    """Counters and capture register as the specification's Errors section gives them."""

    def __init__(self):
        self.counts = [0] * NUM_CLASSES
        self.valid = 0
        self.overflow = 0
        self.info = None
        self.irq = 0

    def cycle(self, events):
        """events: (source index, fields) arriving in one cycle."""
        if not events:
            return
        total = 0
        for _, fields in events:
            cls = fields["cls"]
            self.counts[cls] = min(COUNT_MAX, self.counts[cls] + fields["count"])
            self.irq |= 1 << cls
            total += fields["count"]
        if self.valid:
            self.overflow = 1
            return
        best = min(events, key=lambda e: (CAPTURE_ORDER.index(e[1]["cls"]), e[0]))[1]
        self.valid = 1
        self.overflow = int(total > 1)
        self.info = captured_fields(best)

    def clear_info(self):
        self.valid = 0
        self.overflow = 0
        self.info = None

    def info_word(self):
        if not self.valid:
            return 0
        f = self.info
        return (1 | self.overflow << 1 | f["cls"] << 4 | f["bank"] << 7 | f["core"] << 8 |
                f["way"] << 12 | f["syndrome"] << 16)

    def address(self):
        return 0 if not self.valid else self.info["line"] << 6


def captured_fields(fields):
    """Fields that a class does not use read zero."""
    cls = fields["cls"]
    out = {"cls": cls, "bank": 0, "line": 0, "core": 0, "way": 0, "syndrome": 0}
    if cls <= ERR_MEM_WRITE:
        out["bank"] = fields.get("bank", 0)
    if cls != ERR_COMMAND:
        out["line"] = fields.get("line", 0)
    if cls in (ERR_DOMAIN, ERR_PROTOCOL):
        out["core"] = fields.get("core", 0)
    if cls in (ERR_ECC_CORR, ERR_ECC_UNCORR):
        out["way"] = fields.get("way", 0)
        out["syndrome"] = fields.get("syndrome", 0)
    return out


class LlcLogModel:
    """Counters RWZ_CNT[8..11] and the LLC capture, as the specification's LLC errors section gives
    them. Classes are kept as 0 to 3 for 8 to 11."""

    def __init__(self):
        self.counts = [0] * 4
        self.valid = 0
        self.overflow = 0
        self.info = None
        self.irq = 0

    def cycle(self, events):
        """events: (source index, bank-major, fields) arriving in one cycle."""
        if not events:
            return
        total = 0
        for _, fields in events:
            cls = fields["cls"]
            self.counts[cls] = min(COUNT_MAX, self.counts[cls] + fields["count"])
            self.irq |= 1 << (9 + cls)
            total += fields["count"]
        if self.valid:
            self.overflow = 1
            return
        best = min(events, key=lambda e: (LLC_CAPTURE_ORDER.index(e[1]["cls"]), e[0]))[1]
        self.valid = 1
        self.overflow = int(total > 1)
        self.info = dict(best)
        if best["cls"] in (LLC_TAG_CORR, LLC_TAG_UNCORR):
            self.info["word"] = 0
            self.info["syndrome"] &= 0x7F

    def clear_info(self):
        self.valid = 0
        self.overflow = 0
        self.info = None

    def info_word(self):
        if not self.valid:
            return 0
        f = self.info
        return (1 | self.overflow << 1 | (8 + f["cls"]) << 4 | f["bank"] << 8 | f["way"] << 12 |
                f["word"] << 16 | f["syndrome"] << 24)

    def address(self):
        return 0 if not self.valid else self.info["line"] << 6


def random_llc_event(rng, cls=None, count=None, bank=None):
    return {
        "cls": rng.randrange(4) if cls is None else cls,
        "count": rng.randint(1, 8) if count is None else count,
        "bank": rng.randrange(2) if bank is None else bank,
        "line": rng.getrandbits(34),
        "way": rng.randrange(8),
        "word": rng.randrange(8),
        "syndrome": rng.getrandbits(8),
    }


def random_event(rng, cls=None, count=None):
    return {
        "cls": rng.randrange(7) if cls is None else cls,  # class 7 comes from the engine or the block
        "count": rng.randint(1, 31) if count is None else count,
        "bank": rng.randrange(2),
        "line": rng.getrandbits(34),
        "core": rng.randrange(16),
        "way": rng.randrange(16),
        "syndrome": rng.getrandbits(7),
    }


class Env:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk)
        logging.getLogger(self.apb.log.name).setLevel(logging.WARNING)
        self.model = LogModel()
        self.llc_model = LlcLogModel()
        self.cmds = []
        self.stub_on = False
        self.stub_cycles = 20

    async def start(self, init_cycles=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.rcfg_reg_busy.value = 0
        dut.rcfg_reg_op.value = 0
        dut.rcfg_reg_epoch.value = 0
        dut.rcfg_reg_done.value = 0
        dut.swp_reg_init_busy.value = 1
        dut.rcfg_dec_swap_dmask.value = 0
        dut.rcfg_dec_win_copy_valid.value = 0
        dut.rcfg_dec_win_copy_idx.value = 0
        dut.src_reg_err_valid.value = 0
        dut.src_reg_err.value = 0
        dut.pipe_reg_inj_done.value = 0
        self.drive_llc_idle()
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._command_monitor())
        if init_cycles:
            cocotb.start_soon(self._init_walk(init_cycles))
        else:
            dut.swp_reg_init_busy.value = 0
        await FallingEdge(dut.clk)

    def drive_llc_idle(self):
        dut = self.dut
        dut.pipe_reg_llc_count_s4.value = 0
        dut.bank_llc_err_valid.value = 0
        dut.bank_llc_err.value = 0
        dut.pipe_reg_llc_inj_done.value = 0
        dut.llc_reg_inj_done.value = 0

    async def _init_walk(self, cycles):
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.swp_reg_init_busy.value = 0

    async def settle(self, cycles=1):
        """Lets a write that just completed take effect, and returns at a falling edge."""
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)

    async def read(self, addr, err=False):
        data = await self.apb.read(addr, error_expected=err)
        return int.from_bytes(data, "little")

    async def write(self, addr, value, strb=-1, err=False):
        await self.apb.write(addr, value & 0xFFFFFFFF, strb=strb, error_expected=err)

    async def expect_read(self, addr, value, what=""):
        got = await self.read(addr)
        assert got == value, f"{what or hex(addr)}: read {got:#x}, expected {value:#x}"

    async def events(self, events, aligned=False):
        """Drive (source, fields) events for one cycle from a falling edge, and update the model."""
        dut = self.dut
        if not aligned:
            await FallingEdge(dut.clk)
        valid = 0
        word = 0
        for source, fields in events:
            valid |= 1 << source
            word |= pack(ERR_FIELDS, fields) << (ERR_W * source)
        dut.src_reg_err_valid.value = valid
        dut.src_reg_err.value = word
        await FallingEdge(dut.clk)
        dut.src_reg_err_valid.value = 0
        self.model.cycle(events)

    async def llc_events(self, events, aligned=False):
        """Drive (source, fields) LLC error events for one cycle, source = bank * 6 + index."""
        dut = self.dut
        if not aligned:
            await FallingEdge(dut.clk)
        valid = 0
        word = 0
        for source, fields in events:
            valid |= 1 << source
            word |= pack(LLC_ERR_FIELDS, fields) << (LLC_ERR_W * source)
        dut.bank_llc_err_valid.value = valid
        dut.bank_llc_err.value = word
        await FallingEdge(dut.clk)
        dut.bank_llc_err_valid.value = 0
        self.llc_model.cycle(events)

    async def check_llc_log(self):
        await ClockCycles(self.dut.clk, 3)
        for c in range(4):
            await self.expect_read(RWZ_LLC_CNT + 4 * c, self.llc_model.counts[c], f"RWZ_CNT[{8 + c}]")
        await self.expect_read(RWZ_LLC_ERR_INFO, self.llc_model.info_word(), "RWZ_LLC_ERR_INFO")
        address = self.llc_model.address()
        await self.expect_read(RWZ_LLC_ERR_ADDR_LO, address & 0xFFFFFFFF, "RWZ_LLC_ERR_ADDR_LO")
        await self.expect_read(RWZ_LLC_ERR_ADDR_HI, address >> 32, "RWZ_LLC_ERR_ADDR_HI")
        status = await self.read(RWZ_IRQ_STATUS)
        assert status & 0x1E00 == self.llc_model.irq, \
            f"IRQ_STATUS {status:#x}, expected LLC causes {self.llc_model.irq:#x}"
        # the filter capture and counters never see an LLC event
        await self.check_log()

    async def check_log(self):
        await ClockCycles(self.dut.clk, 3)
        for c in range(NUM_CLASSES):
            await self.expect_read(RWZ_CNT + 4 * c, self.model.counts[c], f"RWZ_CNT[{c}]")
        await self.expect_read(RWZ_ERR_INFO, self.model.info_word(), "RWZ_ERR_INFO")
        address = self.model.address()
        await self.expect_read(RWZ_ERR_ADDR_LO, address & 0xFFFFFFFF, "RWZ_ERR_ADDR_LO")
        await self.expect_read(RWZ_ERR_ADDR_HI, address >> 32, "RWZ_ERR_ADDR_HI")
        status = await self.read(RWZ_IRQ_STATUS)
        assert status & 0xFF == self.model.irq, f"IRQ_STATUS {status:#x}, expected errors {self.model.irq:#x}"

    async def wait_setup(self):
        """Returns at the falling edge inside the next APB setup cycle."""
        while True:
            await FallingEdge(self.dut.clk)
            if self.dut.apb_psel.value == 1 and self.dut.apb_penable.value == 0:
                return

    async def _command_monitor(self):
        """Records each command pulse and, with the stub on, plays a reconfiguration engine."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.reg_rcfg_cmd_valid.value != 1:
                continue
            cmd = unpack(CMD_FIELDS, dut.reg_rcfg_cmd.value.to_unsigned())
            self.cmds.append(cmd)
            if self.stub_on:
                cocotb.start_soon(self._stub_run(cmd))

    async def _stub_run(self, cmd):
        # BUSY rises from the engine's own register, one cycle after the command pulse
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rcfg_reg_busy.value = 1
        dut.rcfg_reg_op.value = cmd["op"]
        await ClockCycles(dut.clk, self.stub_cycles)
        await FallingEdge(dut.clk)
        if cmd["op"] == 1:
            dut.rcfg_dec_swap_dmask.value = 1
        elif cmd["op"] == 2:
            dut.rcfg_dec_win_copy_valid.value = 1
            dut.rcfg_dec_win_copy_idx.value = cmd["window"]
        dut.rcfg_reg_done.value = 1
        dut.rcfg_reg_busy.value = 0
        if cmd["op"] in (1, 2):
            dut.rcfg_reg_epoch.value = (dut.rcfg_reg_epoch.value.to_unsigned() + 1) & 0xFFFF
        await FallingEdge(dut.clk)
        dut.rcfg_dec_swap_dmask.value = 0
        dut.rcfg_dec_win_copy_valid.value = 0
        dut.rcfg_reg_done.value = 0


def active_window(dut, w):
    return unpack(WIN_FIELDS, (dut.dec_active_win.value.to_unsigned() >> (WIN_W * w)) & ((1 << WIN_W) - 1))


# TESTS
@cocotb.test()
async def test_reset_values(dut):
    """Every mapped register reads its reset value, every other word answers PSLVERR with zero."""
    env = Env(dut)
    await env.start(init_cycles=40)
    await env.expect_read(RWZ_STATUS, 0x3, "RWZ_STATUS in init")
    await env.settle(50)
    values = mapped_reset_values()
    for addr in range(0, 0x1000, 4):
        if addr in values:
            await env.expect_read(addr, values[addr])
        else:
            got = await env.read(addr, err=True)
            assert got == 0, f"unmapped {addr:#x} read {got:#x}"
    for offset in (1, 2, 3):
        got = await env.read(RWZ_ID + offset, err=True)
        assert got == 0, "misaligned read returned data"
    assert dut.node_irq.value == 0


@cocotb.test()
async def test_status_during_init(dut):
    """RWZ_STATUS reads 3 while the init walk runs, shadow and command writes are refused then."""
    env = Env(dut)
    await env.start(init_cycles=400)
    await env.expect_read(RWZ_STATUS, 0x3, "RWZ_STATUS in init")
    await env.write(RWZ_SHADOW_DMASK + 4, 0x10, err=True)
    await env.write(RWZ_RCFG_CMD, 1, err=True)
    env.model.cycle([(NUM_SOURCES, {"cls": ERR_COMMAND, "count": 1})])
    await env.settle(400)
    await env.expect_read(RWZ_STATUS, 0x0, "RWZ_STATUS after init")
    await env.expect_read(RWZ_SHADOW_DMASK + 4, 0, "shadow mask written during init")
    assert not env.cmds, "a command left during init"
    await env.check_log()


@cocotb.test()
async def test_read_write(dut):
    """Each RW register keeps the bits it has and drops the others. RO writes change nothing."""
    env = Env(dut, seed=2)
    await env.start()
    for addr, mask in RW_MASKS.items():
        for value in (0xFFFFFFFF, 0, env.rng.getrandbits(32)):
            await env.write(addr, value)
            await env.expect_read(addr, value & mask)
    for addr in RO_REGISTERS:
        before = await env.read(addr)
        await env.write(addr, ~before, err=True)
        await env.expect_read(addr, before, f"RO {addr:#x} after write")

    # the command register reads back the last accepted command
    await env.write(RWZ_RCFG_CMD, 0xFFFFFFF0)
    await env.expect_read(RWZ_RCFG_CMD, 0xFFFFFFF0 & CMD_MASK)
    assert not env.cmds, "OP 0 started a command"

    # injection control
    await env.write(RWZ_ECC_INJ_CTRL, 0x3)
    await env.expect_read(RWZ_ECC_INJ_CTRL, 0x3)
    await env.write(RWZ_ECC_INJ_CTRL, 0x2)
    await env.expect_read(RWZ_ECC_INJ_CTRL, 0x2)
    await env.write(RWZ_ECC_INJ_CTRL, 0xFFFFFFFC)
    await env.expect_read(RWZ_ECC_INJ_CTRL, 0x0)

    # strict mode reaches the pipelines
    await env.write(RWZ_MODE, 1)
    await env.settle(2)
    assert dut.dec_pipe_strict.value == 1
    await env.write(RWZ_MODE, 0)
    await env.settle(2)
    assert dut.dec_pipe_strict.value == 0


@cocotb.test()
async def test_slverr_cases(dut):
    """Unmapped, misaligned, partial strobes, RO writes, and locked writes while busy."""
    env = Env(dut, seed=3)
    await env.start()
    await env.write(0x018, 1, err=True)
    await env.write(0x20C, 1, err=True)
    await env.write(0xFFC, 1, err=True)
    await env.write(RWZ_MODE + 1, 1, err=True)
    await env.write(RWZ_MODE + 2, 1, err=True)
    await env.expect_read(RWZ_MODE, 0, "misaligned write changed RWZ_MODE")
    for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
        await env.write(RWZ_MODE, 1, strb=strb, err=True)
        await env.write(RWZ_SHADOW_DMASK, 0x5, strb=strb, err=True)
        await env.write(RWZ_RCFG_CMD, 1, strb=strb, err=True)
    await env.expect_read(RWZ_MODE, 0, "partial strobe changed RWZ_MODE")
    await env.expect_read(RWZ_SHADOW_DMASK, 0xFFFF, "partial strobe changed a shadow mask")
    assert not env.cmds, "a partial-strobe command write started a command"
    await env.write(RWZ_ID, 0, err=True)

    # locked while the engine is busy, RW registers stay writable
    dut.rcfg_reg_busy.value = 1
    await env.settle(2)
    await env.expect_read(RWZ_STATUS, 0x1, "BUSY")
    for addr in SHADOW_REGISTERS:
        await env.write(addr, 0x1, err=True)
    await env.write(RWZ_RCFG_CMD, 0x3, err=True)
    env.model.cycle([(NUM_SOURCES, {"cls": ERR_COMMAND, "count": 1})])
    await env.write(RWZ_RCFG_CMD, 0x0, err=True)
    env.model.cycle([(NUM_SOURCES, {"cls": ERR_COMMAND, "count": 1})])
    await env.write(RWZ_MODE, 1)
    await env.write(RWZ_IRQ_ENABLE, 0x1FF)
    dut.rcfg_reg_busy.value = 0
    await env.settle(2)
    for addr in SHADOW_REGISTERS:
        expected = mapped_reset_values()[addr]
        await env.expect_read(addr, expected, f"locked {addr:#x}")
    assert not env.cmds, "a command left while busy"
    await env.check_log()
    assert dut.node_irq.value == 1, "refused command did not raise the interrupt"


@cocotb.test()
async def test_command(dut):
    """A command write pulses once with its fields and the maintenance range, and BUSY shows at once."""
    env = Env(dut, seed=4)
    await env.start()
    await env.write(RWZ_MAINT_BASE, 0x1234567)
    await env.write(RWZ_MAINT_LIMIT, 0xABCDEF0)
    value = 3 | 5 << 4 | 1 << 8 | 2 << 9 | 0xB << 16
    env.stub_on = True
    env.stub_cycles = 30
    await env.write(RWZ_RCFG_CMD, value)
    # the very next transfer sees BUSY, in the command pulse's cycle
    status = await env.read(RWZ_STATUS)
    assert status & 1, f"BUSY not set right after the command: {status:#x}"
    await env.write(RWZ_RCFG_CMD, 1, err=True)
    env.model.cycle([(NUM_SOURCES, {"cls": ERR_COMMAND, "count": 1})])
    assert len(env.cmds) == 1, f"{len(env.cmds)} command pulses"
    cmd = env.cmds[0]
    assert cmd == {"op": 3, "window": 5, "clean_inv": 1, "llc": 0, "scope": 2, "arg": 0xB,
                   "base": 0x1234567, "limit": 0xABCDEF0}, f"command fields {cmd}"
    await env.expect_read(RWZ_STATUS, 0x31, "STATUS while MAINT runs")
    await env.settle(40)
    await env.expect_read(RWZ_STATUS, 0x30, "STATUS after MAINT")
    status = await env.read(RWZ_IRQ_STATUS)
    assert status & IRQ_CMD_DONE, "CMD_DONE not set"
    await env.write(RWZ_IRQ_STATUS, IRQ_CMD_DONE | 0x80)
    env.model.irq = 0
    await env.check_log()

    # a pulse for every accepted command, none for OP 0
    env.stub_cycles = 3
    for op in (0, 1, 2, 0, 3):
        await env.write(RWZ_RCFG_CMD, op)
        await env.settle(10)
    assert [c["op"] for c in env.cmds[1:]] == [1, 2, 3], f"command ops {env.cmds}"


@cocotb.test()
async def test_counters(dut):
    """Counts above one from several sources, clearing writes, and saturation."""
    env = Env(dut, seed=5)
    await env.start()
    rng = env.rng
    for _ in range(60):
        sources = rng.sample(range(NUM_SOURCES), rng.randint(1, 6))
        await env.events([(s, random_event(rng)) for s in sources])
        if rng.random() < 0.3:
            await env.settle(rng.randint(1, 3))
    await env.check_log()
    for c in range(NUM_CLASSES):
        await env.write(RWZ_CNT + 4 * c, rng.getrandbits(32))
        env.model.counts[c] = 0
    await env.check_log()

    # saturation, from a value placed near the top
    near = COUNT_MAX - 40
    await FallingEdge(dut.clk)
    placed = sum(near << (32 * c) for c in range(NUM_CLASSES))
    dut.u_regs.u_err_log.count_q.value = placed
    dut.u_regs.u_chk.count_expected_q.value = placed  # the checker keeps its own count
    env.model.counts = [near] * NUM_CLASSES
    for _ in range(4):
        await env.events([(s, random_event(rng, cls=s % 7, count=31)) for s in range(7)])
    await env.events([(0, random_event(rng, cls=ERR_COMMAND, count=31))])
    await env.check_log()
    assert env.model.counts[ERR_ECC_CORR] == COUNT_MAX
    assert env.model.counts[ERR_COMMAND] == near + 31

    # a write clears, and an event in the cycle of the write is counted after the clear
    env.apb.write_nowait(RWZ_CNT + 4 * ERR_DOMAIN, 0)
    await env.wait_setup()
    await env.events(aligned=True, events=[(3, random_event(rng, cls=ERR_DOMAIN, count=7))])
    await env.apb.wait()
    env.model.counts[ERR_DOMAIN] = 7
    await env.check_log()


@cocotb.test()
async def test_capture(dut):
    """Capture priority, OVERFLOW, write-one-to-clear, and a clear that meets an event."""
    env = Env(dut, seed=6)
    await env.start()
    rng = env.rng

    # uncorrected ahead of corrected, even from a higher source
    await env.events([(0, random_event(rng, cls=ERR_ECC_CORR, count=1)),
                      (9, random_event(rng, cls=ERR_ECC_UNCORR, count=1)),
                      (4, random_event(rng, cls=ERR_DOMAIN, count=1))])
    await env.check_log()
    assert env.model.info["cls"] == ERR_ECC_UNCORR and env.model.overflow

    # later events only count and set OVERFLOW
    await env.events([(1, random_event(rng, cls=ERR_ECC_UNCORR, count=1))])
    await env.check_log()

    # clear, then a lone single event leaves OVERFLOW clear
    await env.write(RWZ_ERR_INFO, 0x0)
    await env.check_log()
    await env.write(RWZ_ERR_INFO, 0x1)
    env.model.clear_info()
    await env.check_log()
    await env.events([(17, random_event(rng, cls=ERR_BYPASS, count=1))])
    await env.check_log()
    assert env.model.overflow == 0

    # lowest class, then lowest source within a class
    await env.write(RWZ_ERR_INFO, 0x1)
    env.model.clear_info()
    await env.events([(12, random_event(rng, cls=ERR_PROTOCOL, count=1)),
                      (5, random_event(rng, cls=ERR_PROTOCOL, count=1)),
                      (6, random_event(rng, cls=ERR_MEM_READ, count=1))])
    await env.check_log()

    # a report that stands for several ways sets OVERFLOW on its own
    await env.write(RWZ_ERR_INFO, 0x1)
    env.model.clear_info()
    await env.events([(2, random_event(rng, cls=ERR_ECC_CORR, count=3))])
    await env.check_log()
    assert env.model.overflow == 1

    # a clear meeting an event captures that event
    env.apb.write_nowait(RWZ_ERR_INFO, 0x1)
    await env.wait_setup()
    env.model.clear_info()
    await env.events([(16, random_event(rng, cls=ERR_PROTOCOL, count=1))], aligned=True)
    await env.apb.wait()
    await env.check_log()
    assert env.model.valid and env.model.info["cls"] == ERR_PROTOCOL

    # random classes and sources against the model
    for _ in range(40):
        if rng.random() < 0.4:
            await env.write(RWZ_ERR_INFO, 0x1)
            await env.settle(1)
            env.model.clear_info()
        sources = rng.sample(range(NUM_SOURCES), rng.randint(1, 5))
        await env.events([(s, random_event(rng, count=rng.choice([1, 1, 1, 2]))) for s in sources])
        await env.check_log()


@cocotb.test()
async def test_irq(dut):
    """node_irq is the OR of status AND enable, W1C, and a cause meeting its clear stays set."""
    env = Env(dut, seed=7)
    await env.start()
    rng = env.rng
    assert dut.node_irq.value == 0
    await env.events([(0, random_event(rng, cls=ERR_ECC_CORR))])
    await env.settle(3)
    assert dut.node_irq.value == 0, "corrected error raised irq with its enable clear"
    await env.expect_read(RWZ_IRQ_STATUS, 0x1)
    await env.write(RWZ_IRQ_ENABLE, 0x1)
    await env.settle(1)
    assert dut.node_irq.value == 1
    await env.write(RWZ_IRQ_STATUS, 0x1)
    await env.settle(1)
    assert dut.node_irq.value == 0
    await env.expect_read(RWZ_IRQ_STATUS, 0x0)

    # uncorrected and CMD_DONE are enabled out of reset
    await env.write(RWZ_IRQ_ENABLE, IRQ_ENABLE_RESET)
    await env.events([(1, random_event(rng, cls=ERR_ECC_UNCORR))])
    await env.settle(3)
    assert dut.node_irq.value == 1
    await env.write(RWZ_IRQ_STATUS, 0x2)
    await env.settle(1)
    assert dut.node_irq.value == 0
    await FallingEdge(dut.clk)
    dut.rcfg_reg_done.value = 1
    await FallingEdge(dut.clk)
    dut.rcfg_reg_done.value = 0
    await env.settle(1)
    assert dut.node_irq.value == 1
    await env.expect_read(RWZ_IRQ_STATUS, IRQ_CMD_DONE)

    # the clear and a new cause in the same cycle: the bit stays set
    env.apb.write_nowait(RWZ_IRQ_STATUS, IRQ_CMD_DONE | 0x4)
    await env.wait_setup()
    await env.events(aligned=True, events=[(4, random_event(rng, cls=ERR_DOMAIN))])
    await FallingEdge(dut.clk)
    await env.apb.wait()
    await env.expect_read(RWZ_IRQ_STATUS, 0x4, "domain cause lost to its clear")
    env.apb.write_nowait(RWZ_IRQ_STATUS, IRQ_CMD_DONE | 0x4)
    await env.wait_setup()
    await FallingEdge(dut.clk)
    dut.rcfg_reg_done.value = 1
    await FallingEdge(dut.clk)
    dut.rcfg_reg_done.value = 0
    await env.apb.wait()
    await env.expect_read(RWZ_IRQ_STATUS, IRQ_CMD_DONE, "CMD_DONE lost to a clear")

    # enable every cause in turn, the LLC classes 8 to 11 in bits 9 to 12
    await env.write(RWZ_IRQ_STATUS, (1 << IRQ_BITS) - 1)
    for bit in range(IRQ_BITS):
        await env.write(RWZ_IRQ_ENABLE, 1 << bit)
        if bit < 8:
            await env.events([(18, random_event(rng, cls=bit))])
        elif bit > 8:
            await env.llc_events([(rng.randrange(NUM_BANKS * LLC_SOURCES), random_llc_event(rng, cls=bit - 9))])
        else:
            await FallingEdge(dut.clk)
            dut.rcfg_reg_done.value = 1
            await FallingEdge(dut.clk)
            dut.rcfg_reg_done.value = 0
        await env.settle(3)
        assert dut.node_irq.value == 1, f"irq bit {bit}"
        await env.write(RWZ_IRQ_ENABLE, 0)
        await env.settle(1)
        assert dut.node_irq.value == 0
        await env.write(RWZ_IRQ_STATUS, 1 << bit)


@cocotb.test()
async def test_injection(dut):
    """ARM drives the chosen bank only, the mask goes to both, and the armed bank's done clears ARM."""
    env = Env(dut, seed=8)
    await env.start()
    mask = (1 << 47) | (1 << 3) | (1 << 33)
    await env.write(RWZ_ECC_INJ_MASK_LO, mask & 0xFFFFFFFF)
    await env.write(RWZ_ECC_INJ_MASK_HI, mask >> 32)
    await env.settle()
    assert dut.reg_pipe_inj_mask.value.to_unsigned() == mask
    for bank in (0, 1):
        await env.write(RWZ_ECC_INJ_CTRL, 1 | bank << 1)
        await env.settle(1)
        assert dut.reg_pipe_inj_arm.value.to_unsigned() == 1 << bank
        # the other bank's done does nothing
        await FallingEdge(dut.clk)
        dut.pipe_reg_inj_done.value = 1 << (1 - bank)
        await FallingEdge(dut.clk)
        dut.pipe_reg_inj_done.value = 0
        await env.settle(1)
        assert dut.reg_pipe_inj_arm.value.to_unsigned() == 1 << bank
        await env.expect_read(RWZ_ECC_INJ_CTRL, 1 | bank << 1)
        await FallingEdge(dut.clk)
        dut.pipe_reg_inj_done.value = 1 << bank
        await FallingEdge(dut.clk)
        dut.pipe_reg_inj_done.value = 0
        assert dut.reg_pipe_inj_arm.value.to_unsigned() == 0
        await env.expect_read(RWZ_ECC_INJ_CTRL, bank << 1)
    # disarm by write
    await env.write(RWZ_ECC_INJ_CTRL, 1)
    await env.write(RWZ_ECC_INJ_CTRL, 0)
    await env.settle(1)
    assert dut.reg_pipe_inj_arm.value.to_unsigned() == 0


@cocotb.test()
async def test_swap_and_copy(dut):
    """MOVE swaps all eight masks in one cycle, WINDOW copies the named window and no other."""
    env = Env(dut, seed=9)
    await env.start()
    env.stub_on = True
    env.stub_cycles = 5

    # domain masks: core 5 to domain 2, cores 8 to 11 to domain 7
    masks = [0xFFFF & ~(1 << 5) & ~0x0F00, 0, 1 << 5, 0, 0, 0, 0, 0x0F00]
    for d, m in enumerate(masks):
        await env.write(RWZ_SHADOW_DMASK + 4 * d, m)
    for d in range(8):
        await env.expect_read(RWZ_DMASK + 4 * d, 0xFFFF if d == 0 else 0, "active mask before MOVE")
    await env.write(RWZ_RCFG_CMD, 1)
    await env.settle(12)
    for d, m in enumerate(masks):
        await env.expect_read(RWZ_DMASK + 4 * d, m, f"RWZ_DMASK[{d}] after MOVE")
    core_masks = dut.dec_pipe_core_dmask.value.to_unsigned()
    for core in range(NUM_CORES):
        domain = 2 if core == 5 else 7 if 8 <= core <= 11 else 0
        assert (core_masks >> (16 * core)) & 0xFFFF == masks[domain], f"core {core} domain mask"

    # two windows staged, one commanded
    windows = {3: (0x8400000, 0x843FFFF, 1), 6: (0x100, 0x1FF, 1)}
    for w, (base, limit, nc) in windows.items():
        await env.write(RWZ_SHADOW_WIN_BASE + 16 * w, base)
        await env.write(RWZ_SHADOW_WIN_BASE + 16 * w + 4, limit)
        await env.write(RWZ_SHADOW_WIN_BASE + 16 * w + 8, nc)
    await env.write(RWZ_RCFG_CMD, 2 | 3 << 4)
    await env.settle(12)
    for w in range(8):
        base, limit, nc = windows[3] if w == 3 else (0, 0, 0)
        await env.expect_read(RWZ_WIN_BASE + 16 * w, base, f"RWZ_WIN_BASE[{w}]")
        await env.expect_read(RWZ_WIN_BASE + 16 * w + 4, limit, f"RWZ_WIN_LIMIT[{w}]")
        await env.expect_read(RWZ_WIN_BASE + 16 * w + 8, nc, f"RWZ_WIN_CTRL[{w}]")
        assert active_window(dut, w) == {"base": base, "limit": limit, "nc": nc}, f"window {w} at the port"
    await env.expect_read(RWZ_STATUS, 2 << 4 | 2 << 16, "STATUS after MOVE and WINDOW")

    # the other staged window goes live only by its own command
    await env.write(RWZ_RCFG_CMD, 2 | 6 << 4)
    await env.settle(12)
    assert active_window(dut, 6) == {"base": 0x100, "limit": 0x1FF, "nc": 1}
    assert active_window(dut, 3) == {"base": 0x8400000, "limit": 0x843FFFF, "nc": 1}


@cocotb.test()
async def test_reset_access(dut):
    """A transfer started in reset completes after it, one in the first cycle after reset completes at once."""
    env = Env(dut, seed=10)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.swp_reg_init_busy.value = 1
    dut.rcfg_reg_busy.value = 0
    dut.rcfg_reg_op.value = 0
    dut.rcfg_reg_epoch.value = 0
    dut.rcfg_reg_done.value = 0
    dut.rcfg_dec_swap_dmask.value = 0
    dut.rcfg_dec_win_copy_valid.value = 0
    dut.rcfg_dec_win_copy_idx.value = 0
    dut.src_reg_err_valid.value = 0
    dut.src_reg_err.value = 0
    dut.pipe_reg_inj_done.value = 0
    env.drive_llc_idle()
    await env.settle(2)
    read = cocotb.start_soon(env.read(RWZ_ID))
    for _ in range(5):
        await FallingEdge(dut.clk)
        assert dut.apb_pready.value == 0, "PREADY in reset"
        assert dut.node_irq.value == 0
    dut.rst_n.value = 1
    value = await read
    assert value == 0x525A0101

    # reset again, then a transfer whose setup is the first cycle after reset, driven by hand
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.settle(3)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = RWZ_IRQ_ENABLE
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    assert dut.apb_pready.value == 1, "first transfer after reset waited"
    assert dut.apb_pslverr.value == 0
    assert dut.apb_prdata.value.to_unsigned() == IRQ_ENABLE_RESET
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk)
    assert dut.apb_pready.value == 0


# LAST-LEVEL CACHE REGISTERS
def llc_count_word(events):
    """events: {(bank, lane): (hit, miss, dirty_evict)} packed as llc_count_t [bank][lane]."""
    word = 0
    for (bank, lane), (hit, miss, dirty) in events.items():
        word |= (hit << 2 | miss << 1 | dirty) << (3 * (2 * bank + lane))
    return word


def llc_perf_address(kind, bank):
    return (RWZ_LLC_HIT, RWZ_LLC_MISS, RWZ_LLC_DIRTY_EVICT)[kind] + 4 * bank


async def hand_read(dut, addr, after_setup=None):
    """An APB read driven by hand from a falling edge, so that its setup cycle is the next one."""
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = addr
    await FallingEdge(dut.clk)
    if after_setup is not None:
        after_setup()
    dut.apb_penable.value = 1
    assert dut.apb_pready.value == 1 and dut.apb_pslverr.value == 0
    value = dut.apb_prdata.value.to_unsigned()
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    await FallingEdge(dut.clk)
    return value


@cocotb.test()
async def test_llc_counters(dut):
    """Hits, misses and dirty evictions of each bank from both lanes, clearing writes and saturation."""
    env = Env(dut, seed=21)
    await env.start()
    rng = env.rng
    counts = [[0] * NUM_BANKS for _ in range(3)]

    async def drive(events):
        await FallingEdge(dut.clk)
        dut.pipe_reg_llc_count_s4.value = llc_count_word(events)
        for (bank, _), bits in events.items():
            for kind in range(3):
                counts[kind][bank] = min(COUNT_MAX, counts[kind][bank] + bits[kind])
        await FallingEdge(dut.clk)
        dut.pipe_reg_llc_count_s4.value = 0

    async def check():
        await env.settle(3)
        for kind in range(3):
            for bank in range(NUM_BANKS):
                await env.expect_read(llc_perf_address(kind, bank), counts[kind][bank],
                                      f"LLC counter kind {kind} bank {bank}")

    # both lanes of both banks in one cycle
    await drive({(0, 0): (1, 0, 1), (0, 1): (1, 0, 0), (1, 0): (0, 1, 1), (1, 1): (0, 1, 1)})
    await check()
    for _ in range(80):
        events = {(b, lane): tuple(int(rng.random() < 0.5) for _ in range(3))
                  for b in range(NUM_BANKS) for lane in range(2) if rng.random() < 0.7}
        await drive(events)
        if rng.random() < 0.2:
            await env.settle(rng.randint(1, 3))
    await check()
    await env.check_llc_log()

    # any write clears
    for kind in range(3):
        for bank in range(NUM_BANKS):
            await env.write(llc_perf_address(kind, bank), rng.getrandbits(32))
            counts[kind][bank] = 0
    await check()

    # an event in the setup cycle of a clearing write is counted after the clear
    await drive({(1, 0): (1, 1, 1)})
    env.apb.write_nowait(RWZ_LLC_MISS + 4, 0)
    await env.wait_setup()
    dut.pipe_reg_llc_count_s4.value = llc_count_word({(1, 0): (0, 1, 0), (1, 1): (0, 1, 0)})
    await FallingEdge(dut.clk)
    dut.pipe_reg_llc_count_s4.value = 0
    await env.apb.wait()
    counts[1][1] = 2
    await check()

    # saturation, from a value placed near the top
    near = COUNT_MAX - 3
    await FallingEdge(dut.clk)
    placed = sum(near << (32 * i) for i in range(3 * NUM_BANKS))
    dut.u_regs.u_llc.perf_q.value = placed
    dut.u_regs.u_llc.u_chk.perf_expected_q.value = placed  # the checker keeps its own count
    counts = [[near] * NUM_BANKS for _ in range(3)]
    for _ in range(4):
        await drive({(b, lane): (1, 1, 1) for b in range(NUM_BANKS) for lane in range(2)})
    await check()
    assert counts[0][0] == COUNT_MAX
    await env.check_llc_log()


@cocotb.test()
async def test_llc_event_timing(dut):
    """An LLC count or error shows from the second cycle after it is reported, not earlier."""
    env = Env(dut, seed=22)
    await env.start()
    rng = env.rng
    for kind, gap in [(kind, gap) for kind in ("count", "error") for gap in (0, 1, 2)]:
        address = RWZ_LLC_HIT if kind == "count" else RWZ_LLC_CNT
        before = await env.read(address)
        await env.settle(2)
        if kind == "count":
            dut.pipe_reg_llc_count_s4.value = llc_count_word({(0, 0): (1, 0, 0)})
        else:
            event = random_llc_event(rng, cls=LLC_TAG_CORR, count=1)
            dut.bank_llc_err_valid.value = 1
            dut.bank_llc_err.value = pack(LLC_ERR_FIELDS, event)
            env.llc_model.cycle([(0, event)])
        def end_event():
            dut.pipe_reg_llc_count_s4.value = 0
            dut.bank_llc_err_valid.value = 0

        if gap == 0:
            value = await hand_read(dut, address, after_setup=end_event)
        else:
            await FallingEdge(dut.clk)
            end_event()
            for _ in range(gap - 1):
                await FallingEdge(dut.clk)
            value = await hand_read(dut, address)
        expected = before + 1 if gap >= 2 else before
        assert value == expected, f"{kind} read {gap} cycles after the event: {value}, expected {expected}"
        await env.settle(3)
        await env.expect_read(address, before + 1, f"{kind} after the event")
    await env.check_llc_log()


@cocotb.test()
async def test_llc_err_log(dut):
    """Classes 8 to 11: counts, capture order 9, 11, 8, 10 with bank 0 first, OVERFLOW, clears and
    unused fields, all apart from the filter capture."""
    env = Env(dut, seed=23)
    await env.start()
    rng = env.rng
    model = env.llc_model

    async def clear():
        await env.write(RWZ_LLC_ERR_INFO, 0x1)
        model.clear_info()

    # one event of each class alone, then one of every class in a cycle
    for cls in range(4):
        await env.llc_events([(rng.randrange(12), random_llc_event(rng, cls=cls, count=1))])
        await env.check_llc_log()
        await clear()
    await env.llc_events([(0, random_llc_event(rng, cls=LLC_DATA_CORR, count=1, bank=0)),
                          (1, random_llc_event(rng, cls=LLC_TAG_CORR, count=1, bank=0)),
                          (10, random_llc_event(rng, cls=LLC_DATA_UNCORR, count=1, bank=1)),
                          (11, random_llc_event(rng, cls=LLC_TAG_UNCORR, count=1, bank=1))])
    await env.check_llc_log()
    assert model.info["cls"] == LLC_TAG_UNCORR and model.overflow
    await clear()

    # the order among the other three
    for present, winner in [((LLC_DATA_CORR, LLC_TAG_CORR, LLC_DATA_UNCORR), LLC_DATA_UNCORR),
                            ((LLC_DATA_CORR, LLC_TAG_CORR), LLC_TAG_CORR)]:
        sources = rng.sample(range(12), len(present))
        await env.llc_events([(s, random_llc_event(rng, cls=c, count=1)) for s, c in zip(sources, present)])
        await env.check_llc_log()
        assert model.info["cls"] == winner
        await clear()

    # bank 0 ahead of bank 1 within a class, whatever the source index in the bank
    event0 = random_llc_event(rng, cls=LLC_TAG_CORR, count=1, bank=0)
    event1 = random_llc_event(rng, cls=LLC_TAG_CORR, count=1, bank=1)
    await env.llc_events([(LLC_SOURCES + 0, event1), (LLC_SOURCES - 1, event0)])
    await env.check_llc_log()
    assert model.info["bank"] == 0 and model.info["line"] == event0["line"]
    await clear()

    # a lone report of several ways sets OVERFLOW, a later event sets it too
    await env.llc_events([(2, random_llc_event(rng, cls=LLC_TAG_CORR, count=3))])
    await env.check_llc_log()
    assert model.overflow
    await clear()
    await env.llc_events([(4, random_llc_event(rng, cls=LLC_DATA_CORR, count=1))])
    await env.check_llc_log()
    assert not model.overflow
    await env.llc_events([(5, random_llc_event(rng, cls=LLC_DATA_UNCORR, count=1))])
    await env.check_llc_log()
    assert model.overflow and model.info["cls"] == LLC_DATA_CORR

    # a write without bit 0 changes nothing, a clear meeting an event captures that event
    await env.write(RWZ_LLC_ERR_INFO, 0xFFFFFFFE)
    await env.check_llc_log()
    env.apb.write_nowait(RWZ_LLC_ERR_INFO, 0x1)
    await env.wait_setup()
    model.clear_info()
    await env.llc_events([(7, random_llc_event(rng, cls=LLC_TAG_UNCORR, count=1))], aligned=True)
    await env.apb.wait()
    await env.check_llc_log()
    assert model.valid and model.info["cls"] == LLC_TAG_UNCORR

    # a counter write clears, and the events of its setup cycle are counted after the clear
    env.apb.write_nowait(RWZ_LLC_CNT + 4 * LLC_DATA_CORR, 0)
    await env.wait_setup()
    model.counts[LLC_DATA_CORR] = 0
    await env.llc_events([(3, random_llc_event(rng, cls=LLC_DATA_CORR, count=5))], aligned=True)
    await env.apb.wait()
    await env.check_llc_log()
    assert model.counts[LLC_DATA_CORR] == 5

    # saturation from a value placed near the top
    near = COUNT_MAX - 20
    await FallingEdge(dut.clk)
    placed = sum(near << (32 * c) for c in range(4))
    dut.u_regs.u_llc.u_log.count_q.value = placed
    dut.u_regs.u_llc.u_chk.count_expected_q.value = placed
    model.counts = [near] * 4
    for _ in range(3):
        await env.llc_events([(s, random_llc_event(rng, cls=s % 4, count=8)) for s in range(12)])
    await env.check_llc_log()
    assert model.counts == [COUNT_MAX] * 4

    # random reports against the model
    for c in range(4):
        await env.write(RWZ_LLC_CNT + 4 * c, 0)
    model.counts = [0] * 4
    for _ in range(40):
        if rng.random() < 0.4:
            await clear()
        sources = rng.sample(range(12), rng.randint(1, 5))
        await env.llc_events([(s, random_llc_event(rng, count=rng.choice([1, 1, 1, 2, 8]))) for s in sources])
        await env.check_llc_log()


def llc_data_mask(word, mask72):
    """Word WORD's 64 data bits at [64w+63:64w] and its 8 check bits at [512+8w+7:512+8w]."""
    return ((mask72 & ((1 << 64) - 1)) << (64 * word)) | ((mask72 >> 64) << (512 + 8 * word))


@cocotb.test()
async def test_llc_injection(dut):
    """ARM drives the tag or data array of the chosen bank, the mask is laid out for each, and only
    the armed array's done of the armed bank clears ARM."""
    env = Env(dut, seed=24)
    await env.start()
    rng = env.rng
    mask = rng.getrandbits(72) | 1 | 1 << 71
    await env.write(RWZ_LLC_INJ_MASK_LO, mask & 0xFFFFFFFF)
    await env.write(RWZ_LLC_INJ_MASK_MID, (mask >> 32) & 0xFFFFFFFF)
    await env.write(RWZ_LLC_INJ_MASK_HI, mask >> 64)
    await env.expect_read(RWZ_LLC_INJ_MASK_HI, mask >> 64)
    await env.settle()
    assert dut.reg_pipe_llc_inj_mask.value.to_unsigned() == mask & ((1 << LLC_TAG_CODEWORD_W) - 1)

    async def pulse(name, value):
        await FallingEdge(dut.clk)
        getattr(dut, name).value = value
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0

    for array, word, bank in [(0, 0, 0), (0, 5, 1), (1, 0, 0), (1, 7, 1), (1, 3, 0)]:
        ctrl = 1 | bank << 1 | array << 2 | word << 4
        await env.write(RWZ_LLC_INJ_CTRL, ctrl | 0xFFFFFF88)
        await env.expect_read(RWZ_LLC_INJ_CTRL, ctrl, "RWZ_LLC_INJ_CTRL")
        await env.settle(1)
        armed, idle = ("reg_pipe_llc_inj_arm", "reg_llc_inj_arm")[::1 if array == 0 else -1]
        own_done, other_done = ("pipe_reg_llc_inj_done", "llc_reg_inj_done")[::1 if array == 0 else -1]
        assert getattr(dut, armed).value.to_unsigned() == 1 << bank, f"array {array} bank {bank} arm"
        assert getattr(dut, idle).value.to_unsigned() == 0, f"array {array} armed the other array"
        if array == 1:
            got = dut.reg_llc_inj_mask.value.to_unsigned()
            assert got == llc_data_mask(word, mask), f"data mask for word {word}: {got:#x}"
        # the other array's done and the other bank's done leave ARM set
        await pulse(other_done, 0b11)
        await pulse(own_done, 1 << (1 - bank))
        await env.settle(1)
        assert getattr(dut, armed).value.to_unsigned() == 1 << bank
        await env.expect_read(RWZ_LLC_INJ_CTRL, ctrl)
        await pulse(own_done, 1 << bank)
        assert getattr(dut, armed).value.to_unsigned() == 0
        await env.expect_read(RWZ_LLC_INJ_CTRL, ctrl & ~1, "ARM after its done")

    # disarm by write, and the filter's injection is untouched throughout
    await env.write(RWZ_LLC_INJ_CTRL, 0x5)
    await env.write(RWZ_LLC_INJ_CTRL, 0x4)
    await env.settle(1)
    assert dut.reg_llc_inj_arm.value.to_unsigned() == 0 and dut.reg_pipe_llc_inj_arm.value.to_unsigned() == 0
    assert dut.reg_pipe_inj_arm.value.to_unsigned() == 0
    await env.expect_read(RWZ_ECC_INJ_MASK_LO, 0)


@cocotb.test()
async def test_injection_write_meets_done(dut):
    """A write of either control register replaces ARM also in a cycle with a done. With the armed
    array's done held high, a write that arms sets ARM for exactly one cycle and a write that disarms
    leaves it clear."""
    env = Env(dut, seed=26)
    await env.start()
    cases = [(RWZ_ECC_INJ_CTRL, 0, "pipe_reg_inj_done", "reg_pipe_inj_arm"),
             (RWZ_LLC_INJ_CTRL, 0, "pipe_reg_llc_inj_done", "reg_pipe_llc_inj_arm"),
             (RWZ_LLC_INJ_CTRL, 1 << 2, "llc_reg_inj_done", "reg_llc_inj_arm")]
    for addr, array, done, arm in cases:
        for bank in range(NUM_BANKS):
            for value, expected in ((1 | bank << 1 | array, 1), (bank << 1 | array, 0)):
                await FallingEdge(dut.clk)
                getattr(dut, done).value = 1 << bank
                armed_cycles = 0
                write = cocotb.start_soon(env.write(addr, value))
                for _ in range(12):
                    await RisingEdge(dut.clk)
                    await ReadOnly()
                    armed_cycles += (getattr(dut, arm).value.to_unsigned() >> bank) & 1
                await write
                await FallingEdge(dut.clk)
                getattr(dut, done).value = 0
                assert armed_cycles == expected, (f"{arm} bank {bank} after a write of {value:#x} with done "
                                                  f"held: armed for {armed_cycles} cycles, expected {expected}")


@cocotb.test()
async def test_llc_ctrl_and_target(dut):
    """ALLOC_DIS reaches the banks from the cycle after its write, also while a command runs, and
    RWZ_RCFG_CMD.TARGET reaches the engine and reads back."""
    env = Env(dut, seed=25)
    await env.start()
    assert dut.reg_pipe_llc_alloc_dis.value == 0
    await env.write(RWZ_LLC_CTRL, 0xFFFFFFFF)
    await env.settle(1)
    assert dut.reg_pipe_llc_alloc_dis.value == 1
    await env.expect_read(RWZ_LLC_CTRL, 1)
    dut.rcfg_reg_busy.value = 1
    await env.settle(2)
    await env.write(RWZ_LLC_CTRL, 0)
    await env.settle(1)
    assert dut.reg_pipe_llc_alloc_dis.value == 0
    dut.rcfg_reg_busy.value = 0
    await env.settle(2)

    env.stub_on = True
    env.stub_cycles = 4
    await env.write(RWZ_MAINT_BASE, 0x40)
    await env.write(RWZ_MAINT_LIMIT, 0x7F)
    for value, llc in [(0x3 | 1 << 11, 1), (0x3 | 1 << 8, 0), (0x3 | 1 << 11 | 1 << 8, 1)]:
        await env.write(RWZ_RCFG_CMD, value | 0xFFF0F000)
        await env.expect_read(RWZ_RCFG_CMD, (value | 0xFFF0F000) & CMD_MASK)
        await env.settle(10)
        cmd = env.cmds[-1]
        assert cmd["llc"] == llc and cmd["op"] == 3 and cmd["base"] == 0x40 and cmd["limit"] == 0x7F, cmd
    assert len(env.cmds) == 3
