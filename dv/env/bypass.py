import logging
from collections import deque
from dataclasses import dataclass, field
from typing import NamedTuple

import cocotb
from cocotb.triggers import Event, FallingEdge
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.axi_master import AxiMasterRead, AxiMasterWrite, AxiWriteRespCmd

from .axi_burst import (  # noqa: F401
    BURST_NAMES, BUS_BYTES, DECERR, EXOKAY, FIXED, INCR, LINE_BYTES, OKAY, PAGE_BYTES, RESERVED_BURST,
    RESP_NAMES, SLVERR, WRAP, beat_lanes, burst_lines, piece_lines,
)
from .bench import INIT_WALK_CYCLES, Bench, _u
from .channels import line_bank
from .firmware import ID_VALUE, RWZ_ERR_ADDR_HI, RWZ_ERR_ADDR_LO, RWZ_ERR_INFO, RWZ_ID, counter_offset  # noqa: F401
from .scoreboard import Scoreboard

BURST_TIMEOUT = 6000


def legal(addr, length, size, kind):
    nbytes = 1 << size
    if size > 5 or length < 1 or length > 256:
        return False
    if kind == WRAP and (length not in (2, 4, 8, 16) or addr % nbytes):
        return False
    if kind == FIXED and length > 16:
        return False
    if kind == INCR:
        last = addr // nbytes * nbytes + length * nbytes - 1
        return last // PAGE_BYTES == addr // PAGE_BYTES
    return True


def random_burst(rng, base, span, write, kinds=(INCR, WRAP, FIXED), sizes=range(6), max_len=64):
    """A legal burst starting inside [base, base + span), with random strobes for a write."""
    while True:
        kind = rng.choice(kinds)
        size = rng.choice(list(sizes))
        nbytes = 1 << size
        if kind == WRAP:
            length = rng.choice((2, 4, 8, 16))
        elif kind == FIXED:
            length = rng.randint(1, 16)
        else:
            length = rng.randint(1, max_len) if rng.random() < 0.8 else rng.randint(1, 4)
        addr = base + rng.randrange(span)
        if kind == WRAP or rng.random() < 0.3:
            addr = addr // nbytes * nbytes
        if legal(addr, length, size, kind) and addr + length * nbytes < base + span + PAGE_BYTES:
            return make_burst(rng, write, addr, length, size, kind)


def make_burst(rng, write, addr, length, size, kind, burst_id=None, strobe_density=None, data=None,
               illegal=False):
    if not illegal and not legal(addr, length, size, kind):
        raise ValueError(f"illegal AXI4 burst addr {addr:#x} len {length} size {1 << size} {BURST_NAMES[kind]}")
    burst = Burst(write, rng.randrange(16) if burst_id is None else burst_id, addr, length, size, kind)
    if write:
        density = rng.choice((1.0, 1.0, 0.7, 0.3)) if strobe_density is None else strobe_density
        for index, (word, lower, upper) in enumerate(beat_lanes(addr, length, size, kind)):
            strobe = 0
            for lane in range(lower, upper + 1):
                if density >= 1.0 or rng.random() < density:
                    strobe |= 1 << lane
            value = rng.getrandbits(BUS_BYTES * 8) if data is None else data[index]
            burst.beats.append((value, strobe))
    return burst


@dataclass
class Burst:
    write: bool
    id: int
    addr: int
    length: int
    size: int
    kind: int
    beats: list = field(default_factory=list)   # write data and strobe per beat
    queued: int = -1
    accepted: int = -1
    done: int = -1
    w_taken: int = 0
    resp: int = -1                               # B, or the worst R response
    rdata: list = field(default_factory=list)    # (data, resp, last) per R beat
    expect_resp: int = None                      # forced by a test, else from the windows
    checked: bool = False
    sequence: int = 0
    cached_lines: list = None

    @property
    def lines(self):
        if self.cached_lines is None:
            self.cached_lines = burst_lines(self.addr, self.length, self.size, self.kind)
        return self.cached_lines

    @property
    def bytes(self):
        return sum((upper - lower + 1) for _, lower, upper in beat_lanes(self.addr, self.length, self.size, self.kind))

    def written(self):
        """Byte address to value of every strobed byte, later beats of a FIXED burst last."""
        result = {}
        for (word, lower, upper), (data, strobe) in zip(beat_lanes(self.addr, self.length, self.size, self.kind),
                                                         self.beats):
            for lane in range(lower, upper + 1):
                if strobe >> lane & 1:
                    result[word + lane] = data >> (8 * lane) & 0xFF
        return result

    def __str__(self):
        kind = "write" if self.write else "read"
        return (f"{kind} #{self.sequence} id {self.id} {BURST_NAMES[self.kind]} addr {self.addr:#x} len {self.length} "
                f"size {1 << self.size}")


# AXI MASTER WITH EXPLICIT BURSTS
class _RawCommand(NamedTuple):
    burst: Burst
    event: Event


class _WriteSide(AxiMasterWrite):
    """AxiMaster write side that sends one burst exactly as described, strobes included."""

    def __init__(self, *args, owner=None, **kwargs):
        self.owner = owner
        super().__init__(*args, **kwargs)

    async def send_burst(self, burst):
        event = Event()
        self.in_flight_operations += 1
        self._idle.clear()
        await self.write_command_queue.put(_RawCommand(burst, event))
        await event.wait()

    async def _process_write(self):
        while True:
            cmd = await self.write_command_queue.get()
            self.current_write_command = cmd
            burst = cmd.burst
            aw = self.aw_channel._transaction_obj()
            aw.awid = burst.id
            aw.awaddr = burst.addr
            aw.awlen = burst.length - 1
            aw.awsize = burst.size
            aw.awburst = burst.kind
            self.active_id[burst.id] += 1
            self.owner.aw_order.append(burst)
            self.owner.w_order.append(burst)
            await self.aw_channel.send(aw)
            for index, (data, strobe) in enumerate(burst.beats):
                w = self.w_channel._transaction_obj()
                w.wdata = data
                w.wstrb = strobe
                w.wlast = int(index == burst.length - 1)
                await self.w_channel.send(w)
            self.tag_context_manager.start_cmd(
                burst.id, AxiWriteRespCmd(burst.addr, burst.bytes, burst.size, burst.length, 0, [burst.length],
                                          cmd.event))
            self.current_write_command = None


class _ReadCommand(NamedTuple):
    burst: Burst
    event: Event


class _ReadSide(AxiMasterRead):
    """AxiMaster read side that sends one burst exactly as described and keeps every R beat."""

    def __init__(self, *args, owner=None, **kwargs):
        self.owner = owner
        super().__init__(*args, **kwargs)

    async def send_burst(self, burst):
        event = Event()
        self.in_flight_operations += 1
        self._idle.clear()
        await self.read_command_queue.put(_RawCommand(burst, event))
        await event.wait()

    async def _process_read(self):
        while True:
            cmd = await self.read_command_queue.get()
            self.current_read_command = cmd
            burst = cmd.burst
            ar = self.ar_channel._transaction_obj()
            ar.arid = burst.id
            ar.araddr = burst.addr
            ar.arlen = burst.length - 1
            ar.arsize = burst.size
            ar.arburst = burst.kind
            self.active_id[burst.id] += 1
            self.owner.ar_order.append(burst)
            await self.ar_channel.send(ar)
            self.tag_context_manager.start_cmd(burst.id, _ReadCommand(burst, cmd.event))
            self.current_read_command = None

    async def _process_read_resp_id(self, context, cmd):
        beats = []
        for index in range(cmd.burst.length):
            r = await context.get_resp()
            beats.append((int(r.rdata), int(r.rresp), int(r.rlast)))
        self.active_id[context.current_tag] -= 1
        cmd.burst.rdata = beats
        cmd.event.set()
        self.in_flight_operations -= 1
        if self.in_flight_operations == 0:
            self._idle.set()


class BypassMaster(AxiMaster):
    """cocotbext-axi AxiMaster on the byp_* ports, reset with the node."""

    def __init__(self, dut, clock, reset, owner):
        self.write_if = None
        self.read_if = None
        bus = AxiBus.from_prefix(dut, "byp")
        self.write_if = _WriteSide(bus.write, clock, reset, False, owner=owner)
        self.read_if = _ReadSide(bus.read, clock, reset, False, owner=owner)
        for side in (self.write_if, self.read_if):
            side.log.setLevel(logging.WARNING)
        for channel in (self.write_if.aw_channel, self.write_if.w_channel, self.write_if.b_channel,
                        self.read_if.ar_channel, self.read_if.r_channel):
            channel.log.setLevel(logging.WARNING)
        self.write_if.aw_channel.queue_occupancy_limit = 64
        self.write_if.w_channel.queue_occupancy_limit = 64
        self.read_if.ar_channel.queue_occupancy_limit = 64
        self.write_if.write_command_queue.queue_occupancy_limit = 64
        self.read_if.read_command_queue.queue_occupancy_limit = 64
        super(AxiMaster, self).__init__(max(self.write_if.size, self.read_if.size))


def unpause(channel):
    """Stops a channel's random pauses; the generator's last value would otherwise stay in force."""
    channel.clear_pause_generator()
    channel.pause = False


# MEMORY ACCESSES OF BYPASS PIECES
class BypassScoreboard(Scoreboard):
    """Memory accesses that belong to an outstanding bypass burst go to the bypass model, the rest to the home
    model."""

    def __init__(self, l1s, model, invariants, checker, bypass):
        super().__init__(l1s, model, invariants, checker)
        self.bypass = bypass

    def memory_read_monitor(self, bank):
        coherent = super().memory_read_monitor(bank)

        def monitor(address, length, size, burst, cycle):
            line = address >> 6
            if self.bypass.claim_read(line, cycle):
                self.reads[bank] += 1
                end = address + (length + 1) * (1 << size) - 1
                self.checker.check(end >> 6 == line and line_bank(line) == bank,
                                   f"mem{bank} bypass read addr {address:#x} len {length + 1} size {1 << size} "
                                   "leaves its line or bank", cycle)
                return
            coherent(address, length, size, burst, cycle)
        return monitor

    def memory_write_monitor(self, bank):
        coherent = super().memory_write_monitor(bank)

        def monitor(address, length, size, burst, beats, cycle):
            line = address >> 6
            written = {}
            current = address
            for data, strobe, _ in beats:
                word = current // BUS_BYTES * BUS_BYTES
                for lane in range(BUS_BYTES):
                    if strobe >> lane & 1:
                        written[word + lane] = data >> (8 * lane) & 0xFF
                if burst != FIXED:
                    current += 1 << size
            if self.bypass.claim_write(line, written, cycle):
                self.writes[bank] += 1
                self.checker.check(all(byte >> 6 == line for byte in written) and line_bank(line) == bank,
                                   f"mem{bank} bypass write addr {address:#x} leaves its line or bank", cycle)
                return
            coherent(address, length, size, burst, beats, cycle)
        return monitor


class BypassBench(Bench):
    """Bench with a DMA master on the bypass port, its memory image and the firmware driver."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.scoreboard = BypassScoreboard(self.l1, self.model, self.invariants, self.checker, self)
        self.events = self.scoreboard.events
        self.driver = None
        self.master = None
        self.windows = {}               # window index -> (base, limit), active nc windows of the model
        self.image = {}                 # line -> bytearray, the expected memory of bypass lines
        self.image_history = {}         # line -> every value that the image has had, for victim and clean writes
        self.aw_order = deque()
        self.w_order = deque()
        self.ar_order = deque()
        self.b_due = deque()
        self.r_due = deque()
        self.write_open = []            # accepted bursts whose B has not come
        self.read_open = []
        self.bursts = []
        self.sequence = 0
        self.byp_stats = {"write_bytes": 0, "read_bytes": 0, "writes": 0, "reads": 0, "decerr": 0}
        self.rel_hold = {}
        self.byp_log = logging.getLogger("cocotb.rwz.bypass")

    async def start(self, reset_cycles=8):
        await super().start(reset_cycles)
        self.master = self.env.bypass.driver.open(self)
        self.driver = self.env.firmware.open(self)
        self.irq_allowed = True

    async def reset(self, cycles=8, resync=True):
        await super().reset(cycles, resync)
        self.aw_order.clear()
        self.w_order.clear()
        self.ar_order.clear()
        self.b_due.clear()
        self.r_due.clear()
        self.write_open = []
        self.read_open = []
        self.windows = {}
        self.note_windows()
        if resync and self.image:
            self.resync_image()

    def resync_image(self):
        for line in self.image:
            self.image[line] = bytearray(self.mems[line_bank(line)].read_line(line).to_bytes(LINE_BYTES, "little"))
            self.image_history[line] = [int.from_bytes(self.image[line], "little")]

    # MEMORY IMAGE
    def fill(self, base, size, rng=None):
        """Random contents for [base, base + size), written to memory and to the image."""
        rng = rng or self.random
        for line in range(base // LINE_BYTES, (base + size + LINE_BYTES - 1) // LINE_BYTES):
            value = rng.getrandbits(8 * LINE_BYTES)
            self.mems[line_bank(line)].write_line(line, value)
            self.image[line] = bytearray(value.to_bytes(LINE_BYTES, "little"))
            self.image_history[line] = [value]

    def image_byte(self, address):
        line = address // LINE_BYTES
        if line not in self.image:
            self.image[line] = bytearray(self.mems[line_bank(line)].read_line(line).to_bytes(LINE_BYTES, "little"))
            self.image_history[line] = [int.from_bytes(self.image[line], "little")]
        return self.image[line][address % LINE_BYTES]

    def image_line(self, line):
        self.image_byte(line * LINE_BYTES)
        return int.from_bytes(self.image[line], "little")

    def apply(self, written):
        for address, value in written.items():
            self.image_byte(address)
            self.image[address // LINE_BYTES][address % LINE_BYTES] = value
        for line in {address // LINE_BYTES for address in written}:
            self.image_history[line].append(int.from_bytes(self.image[line], "little"))

    def check_image(self, lines=None):
        bad = []
        for line in sorted(lines if lines is not None else self.image):
            actual = self.mems[line_bank(line)].read_line(line)
            if actual != self.image_line(line):
                bad.append(line)
        for line in bad[:8]:
            actual = self.mems[line_bank(line)].read_line(line).to_bytes(LINE_BYTES, "little")
            differ = [index for index in range(LINE_BYTES) if actual[index] != self.image[line][index]]
            self.checker.error(f"memory line {line:#x} differs from the bypass image in bytes {differ[:12]}")
        return not bad

    # WINDOWS
    def covered(self, address):
        page = address // PAGE_BYTES
        return any(base // PAGE_BYTES <= page <= limit // PAGE_BYTES for base, limit in self.windows.values())

    async def wait_init(self):
        while self.cycle - self.reset_release < INIT_WALK_CYCLES + 8:
            await FallingEdge(self.dut.clk)

    async def registers_present(self):
        value = await self.driver.read(RWZ_ID)
        self.checker.check(value == ID_VALUE, f"RWZ_ID reads {value:#x}, the register block does not answer")
        self.checker.raise_if_failed()

    async def window_set(self, index, base, limit, nc=1):
        await self.wait_init()
        await self.registers_present()
        await self.driver.window_set(index, base, limit, nc)
        if nc:
            self.windows[index] = (base, limit)
        else:
            self.windows.pop(index, None)
        self.note_windows()

    def note_windows(self):
        """Hands the active windows to the home model, which then leaves their memory reads to this bench."""
        self.model.bypass_pages = [(base >> 12, limit >> 12) for base, limit in self.windows.values()]

    async def error_count(self, error_class):
        return await self.driver.read(counter_offset(error_class))

    async def captured(self):
        info = await self.driver.read(RWZ_ERR_INFO)
        address = await self.driver.read(RWZ_ERR_ADDR_LO) | (await self.driver.read(RWZ_ERR_ADDR_HI) & 0xFF) << 32
        return info, address

    async def clear_capture(self):
        await self.driver.write(RWZ_ERR_INFO, 1)

    # BURSTS
    def new_burst(self, burst):
        self.sequence += 1
        burst.sequence = self.sequence
        burst.queued = self.cycle
        self.bursts.append(burst)
        return burst

    async def run_burst(self, burst, check=True, timeout=BURST_TIMEOUT):
        """Sends one burst, waits for its response under a cycle watchdog and checks it against the image."""
        self.new_burst(burst)
        side = self.master.write_if if burst.write else self.master.read_if
        task = cocotb.start_soon(side.send_burst(burst))
        waited = 0
        while not task.done():
            if self.checker.failed and self.checker.fail_fast:
                task.cancel()
                self.checker.raise_if_failed()
            waited += 1
            if waited > timeout:
                task.cancel()
                self.checker.error(f"watchdog: {burst} unanswered {timeout} cycles after it was queued (AW/AR taken "
                                   f"at {burst.accepted}, {burst.w_taken} W beats taken, "
                                   f"{len(burst.rdata)} R beats); port {self.port_levels()}; open: "
                                   + ", ".join(str(b) for b in (self.write_open + self.read_open)[:4]))
                self.checker.raise_if_failed()
            await FallingEdge(self.dut.clk)
        if burst.done < 0:
            # flushed by a reset
            return burst
        if check and not burst.checked:
            self.check_burst(burst)
        return burst

    def start_burst(self, burst, check=True):
        return cocotb.start_soon(self.run_burst(burst, check))

    def port_levels(self):
        names = ("awvalid", "awready", "wvalid", "wready", "bvalid", "bready", "arvalid", "arready", "rvalid", "rready")
        return " ".join(f"{name}={_u(getattr(self.dut, 'byp_' + name))}" for name in names)

    def expected_resp(self, burst):
        if burst.expect_resp is not None:
            return burst.expect_resp
        return OKAY if self.covered(burst.addr) else DECERR

    def check_burst(self, burst):
        burst.checked = True
        expected = self.expected_resp(burst)
        if burst.write:
            self.checker.check(burst.resp == expected, f"{burst}: B {RESP_NAMES.get(burst.resp, burst.resp)}, "
                                                       f"expected {RESP_NAMES[expected]}")
            return
        resps = [resp for _, resp, _ in burst.rdata]
        self.checker.check(len(burst.rdata) == burst.length, f"{burst}: {len(burst.rdata)} R beats")
        if expected == DECERR:
            self.checker.check(all(resp == DECERR for resp in resps), f"{burst}: R resp {resps}, expected DECERR")
            self.checker.check(all(data == 0 for data, _, _ in burst.rdata), f"{burst}: DECERR beats carry data")
            return
        if expected == SLVERR:
            self.checker.check(SLVERR in resps and DECERR not in resps, f"{burst}: R resp {resps}, expected SLVERR")
            return
        self.checker.check(all(resp == OKAY for resp in resps), f"{burst}: R resp {resps}, expected OKAY")
        for index, ((word, lower, upper), (data, _, _)) in enumerate(
                zip(beat_lanes(burst.addr, burst.length, burst.size, burst.kind), burst.rdata)):
            for lane in range(lower, upper + 1):
                if data >> (8 * lane) & 0xFF != self.image_byte(word + lane):
                    self.checker.error(f"{burst}: beat {index} byte {word + lane:#x} reads "
                                       f"{data >> (8 * lane) & 0xFF:#04x}, image has {self.image_byte(word + lane):#04x}")
                    return

    # PORT MONITOR
    def bypass_aw(self, cycle, *address):
        if not self.aw_order:
            self.checker.error("AW taken with no burst sent", cycle)
            return
        burst = self.aw_order.popleft()
        burst.accepted = cycle
        self.b_due.append(burst)
        self.write_open.append(burst)

    def bypass_w(self, cycle):
        if not self.w_order:
            self.checker.error("W beat taken with no write burst sent", cycle)
            return
        burst = self.w_order[0]
        burst.w_taken += 1
        if burst.w_taken == burst.length:
            self.w_order.popleft()

    def bypass_b(self, cycle, bid, resp):
        if not self.b_due:
            self.checker.error(f"B id {bid} with no write burst outstanding", cycle)
            return
        burst = self.b_due.popleft()
        if bid != burst.id:
            self.checker.error(f"B id {bid} {RESP_NAMES[resp]} at the head of the AW order, expected id {burst.id} of "
                               f"{burst}", cycle)
        if burst.w_taken != burst.length:
            self.checker.error(f"B for {burst} after {burst.w_taken} of its {burst.length} W beats", cycle)
        burst.resp = resp
        burst.done = cycle
        self.write_open.remove(burst)
        if resp == OKAY:
            self.apply(burst.written())
            self.byp_stats["write_bytes"] += burst.bytes
            self.byp_stats["writes"] += 1
        elif resp == DECERR:
            self.byp_stats["decerr"] += 1

    def bypass_ar(self, cycle, *address):
        if not self.ar_order:
            self.checker.error("AR taken with no burst sent", cycle)
            return
        burst = self.ar_order.popleft()
        burst.accepted = cycle
        self.r_due.append(burst)
        self.read_open.append(burst)

    def bypass_r(self, cycle, rid, resp, last, data):
        if not self.r_due:
            self.checker.error(f"R beat id {rid} with no read burst outstanding", cycle)
            return
        burst = self.r_due[0]
        if rid != burst.id:
            self.checker.error(f"R beat id {rid} while {burst} is the oldest read, R bursts must return in AR order",
                               cycle)
        beats = getattr(burst, "_beats_seen", 0) + 1
        burst._beats_seen = beats
        burst._worst = max(getattr(burst, "_worst", OKAY), resp)
        if bool(last) != (beats == burst.length):
            self.checker.error(f"R beat {beats} of {burst} has rlast {last}", cycle)
        if last or beats >= burst.length:
            self.r_due.popleft()
            burst.done = cycle
            burst.resp = burst._worst
            self.read_open.remove(burst)
            self.byp_stats["read_bytes"] += burst.bytes
            self.byp_stats["reads"] += 1

    # CLAIMS ON MEMORY ACCESSES
    def claim_read(self, line, cycle):
        return any(line in burst.lines for burst in self.read_open if self.expected_resp(burst) != DECERR)

    def claim_write(self, line, written, cycle):
        candidates = [burst for burst in self.write_open
                      if line in burst.lines and self.expected_resp(burst) != DECERR]
        if not candidates:
            if not self.llc_ways:
                return False
            # the slice writes a bypass line back whole, as a victim or by a clean, with a value it has had
            value = sum(byte << (8 * (address % LINE_BYTES)) for address, byte in written.items())
            return len(written) == LINE_BYTES and value in self.image_history.get(line, ())
        allowed = {}
        for burst in candidates:
            for address, value in burst.written().items():
                if address // LINE_BYTES == line:
                    allowed.setdefault(address, set()).add(value)
        if all(value in allowed.get(address, ()) for address, value in written.items()):
            return True
        if line in self.model.lines:
            return False
        stray = [address for address, value in written.items() if value not in allowed.get(address, ())]
        self.checker.error(f"memory write of line {line:#x} carries bytes {[hex(a) for a in stray[:6]]} that no "
                           "outstanding bypass write has", cycle)
        return True

    async def wait_bypass_idle(self, timeout):
        def idle():
            return (self.master.idle() and not (self.write_open or self.read_open or self.aw_order or self.ar_order)
                    and all(burst.done >= 0 for burst in self.bursts[-64:] if burst.accepted >= 0))
        await self.wait_until(idle, timeout, "every bypass burst to finish")

    async def wait_bursts(self, tasks):
        """Waits for started bursts, each under its own watchdog."""
        for task in tasks:
            await task

    def report_bypass(self, cycles, name="bypass"):
        total = self.byp_stats["write_bytes"] + self.byp_stats["read_bytes"]
        rate = total / max(1, cycles)
        self.metric(f"{name}_bytes_per_cycle", f"{rate:.2f}", " none")
        self.byp_log.info("bypass %s over %d cycles", self.byp_stats, cycles)
        return rate

