import heapq
import random
from itertools import count

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiBurstType, AxiResp
from cocotbext.axi.memory import Memory

LINE_BYTES = 64
OUTSTANDING = 256


class CycleCounter:
    def __init__(self):
        self.cycle = 0


def _pause(probability, seed):
    generator = random.Random(seed)
    while True:
        yield generator.random() < probability


def known_data(value, strobe, byte_lanes):
    """W data as an integer. A four-state simulator can show X in lanes whose strobe is low, which read as 0."""
    try:
        return int(value)
    except ValueError:
        text = str(value)
    unknown = int("".join("0" if bit in "01" else "1" for bit in text), 2)
    strobed = sum(0xFF << (8 * lane) for lane in range(byte_lanes) if strobe >> lane & 1)
    if unknown & strobed:
        raise AssertionError(f"W beat with strobe {strobe:#x} has unknown bits {unknown & strobed:#x} in its "
                             "strobed lanes")
    return int(text.translate(str.maketrans("XZUW-LH", "0000001")), 2)


class DelayedReturn:
    """Due responses of an AxiRam side, and the coroutine that returns them, restarted on reset."""

    def __init__(self, bus, clock, reset, counter, latency, on_burst, mem):
        self.counter = counter
        self.latency = latency
        self.latency_range = None
        self.latency_random = random.Random(0)
        self.in_order = True
        self.last_due = 0
        self.last_due_by_id = {}
        self.on_burst = on_burst
        self.pending = []
        self.order = count()
        self.pending_event = Event()
        self._return_cr = None
        self.error_lines = set()
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._return_cr is not None:
                self._return_cr.cancel()
                self._return_cr = None
            self.pending.clear()
            self.last_due = 0
            self.last_due_by_id.clear()
        elif self._return_cr is None:
            self._return_cr = cocotb.start_soon(self._return_due())

    def due(self, cycle, burst_id):
        """Cycle at which a burst taken now is answered. With a latency range, each burst draws its own latency.
        In order, answers keep the order of the bursts, so a short draw can wait behind a longer one. Out of
        order, only bursts of one ID keep their order."""
        if self.latency_range is None:
            return cycle + self.latency
        drawn = cycle + self.latency_random.randint(*self.latency_range)
        if not self.in_order:
            due = max(drawn, self.last_due_by_id.get(burst_id, 0))
            self.last_due_by_id[burst_id] = due
            return due
        self.last_due = max(self.last_due, drawn)
        return self.last_due

    def queue(self, cycle, burst_id, item):
        heapq.heappush(self.pending, (self.due(cycle, burst_id), next(self.order), item))
        self.pending_event.set()

    async def next_due(self):
        """The earliest answer once its cycle has come. A later burst can be due first when out of order."""
        while True:
            while not self.pending:
                self.pending_event.clear()
                await self.pending_event.wait()
            if self.pending[0][0] <= self.counter.cycle:
                return heapq.heappop(self.pending)[2]
            await RisingEdge(self.clock)


class LatencyRamRead(DelayedReturn, AxiRamRead):
    """AxiRam read side whose R data leaves a fixed number of cycles after AR, many bursts overlapped."""

    def __init__(self, *args):
        super().__init__(*args)
        self.ar_channel.queue_occupancy_limit = OUTSTANDING

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            arrival = self.counter.cycle
            self.on_burst(int(ar.araddr), int(ar.arlen), int(ar.arsize), int(ar.arburst), arrival)
            self.queue(arrival, int(ar.arid), ar)

    async def _return_due(self):
        while True:
            ar = await self.next_due()
            address = int(ar.araddr)
            length = int(ar.arlen) + 1
            size = 1 << int(ar.arsize)
            for beat in range(length):
                r = self.r_channel._transaction_obj()
                r.rid = int(ar.arid)
                r.rlast = beat == length - 1
                # a listed line answers SLVERR on its last beat only, since either beat must flag the response
                failing = address // LINE_BYTES in self.error_lines and beat == length - 1
                r.rresp = AxiResp.SLVERR if failing else AxiResp.OKAY
                word = (address // self.byte_lanes) * self.byte_lanes
                r.rdata = int.from_bytes(self.read(word, self.byte_lanes), "little")
                await self.r_channel.send(r)
                if AxiBurstType(int(ar.arburst)) != AxiBurstType.FIXED:
                    address += size


class LatencyRamWrite(DelayedReturn, AxiRamWrite):
    """AxiRam write side that stores on the last W beat and answers B a fixed number of cycles later."""

    def __init__(self, *args):
        super().__init__(*args)
        self.aw_channel.queue_occupancy_limit = OUTSTANDING
        self.w_channel.queue_occupancy_limit = 8

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            address = int(aw.awaddr)
            length = int(aw.awlen) + 1
            size = 1 << int(aw.awsize)
            beats = []
            for beat in range(length):
                w = await self.w_channel.recv()
                strobe = int(w.wstrb)
                data = known_data(w.wdata, strobe, self.byte_lanes)
                last = int(w.wlast)
                word = (address // self.byte_lanes) * self.byte_lanes
                raw = data.to_bytes(self.byte_lanes, "little")
                old = bytearray(self.read(word, self.byte_lanes))
                for lane in range(self.byte_lanes):
                    if strobe >> lane & 1:
                        old[lane] = raw[lane]
                self.write(word, bytes(old))
                beats.append((data, strobe, last))
                if AxiBurstType(int(aw.awburst)) != AxiBurstType.FIXED:
                    address += size
            self.on_burst(int(aw.awaddr), int(aw.awlen), int(aw.awsize), int(aw.awburst), beats,
                          self.counter.cycle)
            failing = int(aw.awaddr) // LINE_BYTES in self.error_lines
            self.queue(self.counter.cycle, int(aw.awid), (int(aw.awid), failing))

    async def _return_due(self):
        while True:
            awid, failing = await self.next_due()
            b = self.b_channel._transaction_obj()
            b.bid = awid
            b.bresp = AxiResp.SLVERR if failing else AxiResp.OKAY
            await self.b_channel.send(b)


class LatencyAxiRam(Memory):
    def __init__(self, dut, prefix, clock, reset, counter, latency=80, on_read=None, on_write=None):
        super().__init__(size=2 ** 40)
        bus = AxiBus.from_prefix(dut, prefix)
        self.write_if = LatencyRamWrite(bus.write, clock, reset, counter, latency,
                                        on_write or (lambda *args: None), self.mem)
        self.read_if = LatencyRamRead(bus.read, clock, reset, counter, latency,
                                      on_read or (lambda *args: None), self.mem)

    def random_latency(self, low, high, seed, in_order=True):
        """Gives each read and write burst a latency drawn between low and high cycles, see due()."""
        for side, offset in ((self.read_if, 0), (self.write_if, 1)):
            side.latency_range = (low, high)
            side.in_order = in_order
            side.latency_random = random.Random(seed * 2 + offset)

    def backpressure(self, probability, seed, readies_only=False):
        """Random stalls on AR, AW and W ready and, unless readies_only, on R and B valid."""
        channels = self.channels()
        if readies_only:
            channels = (self.read_if.ar_channel, self.write_if.aw_channel, self.write_if.w_channel)
        if probability <= 0:
            for channel in channels:
                channel.clear_pause_generator()
            return
        for index, channel in enumerate(channels):
            channel.set_pause_generator(_pause(probability, seed * 16 + index))

    def channels(self):
        return (self.read_if.ar_channel, self.read_if.r_channel, self.write_if.aw_channel,
                self.write_if.w_channel, self.write_if.b_channel)

    def read_line(self, line):
        return int.from_bytes(self.read(line * LINE_BYTES, LINE_BYTES), "little")

    def write_line(self, line, data):
        self.write(line * LINE_BYTES, data.to_bytes(LINE_BYTES, "little"))
