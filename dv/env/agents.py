from typing import NamedTuple

import cocotb
from pyuvm import uvm_agent, uvm_analysis_port, uvm_component, uvm_driver, uvm_monitor

from .bench import _UNKNOWN_TO_ZERO, INIT_WALK_CYCLES, _u
from .bypass import BypassMaster
from .channels import BEAT_W, CORE_REL, CORE_REQ, CORE_RSP, CORE_SNP, CORE_SRSP, RSP_DATA_E, RSP_DATA_S, RspBeat, Snp
from .firmware import FirmwareDriver
from .memory import LatencyAxiRam


class Transfer(NamedTuple):
    core: int
    cycle: int
    message: object = None


class MemoryBurst(NamedTuple):
    address: int
    length: int
    size: int
    burst: int
    beats: list
    cycle: int


class BypassTransfer(NamedTuple):
    channel: str
    cycle: int
    fields: tuple = ()


def _lanes(handle, width, cores):
    """Per-core elements of a packed array port as (value, mask of unknown bits)."""
    try:
        word = int(handle._handle.get_signal_val_binstr(), 2)
        return {core: ((word >> (core * width)) & ((1 << width) - 1), 0) for core in cores}
    except ValueError:
        text = str(handle.value)
        size = len(text)
        lanes = {}
        for core in cores:
            segment = text[size - (core + 1) * width:size - core * width]
            known = segment.translate(_UNKNOWN_TO_ZERO)
            unknown = "".join("0" if bit in "01" else "1" for bit in segment)
            lanes[core] = (int(known, 2), int(unknown, 2))
        return lanes


def _bits(word):
    core = 0
    while word:
        if word & 1:
            yield core
        word >>= 1
        core += 1


# CORE CHANNELS
class OfferDriver(uvm_driver):
    """Drives valid and payload of one core-to-node channel for all 16 cores from the L1 models' offers."""

    def __init__(self, name, parent, channel, layout, offer):
        super().__init__(name, parent)
        self.channel = channel
        self.layout = layout
        self.offer = offer
        self.valid = 0
        self.bench = None

    def drive(self, cycle):
        valid = 0
        words = [0] * len(self.bench.l1)
        for core, l1 in enumerate(self.bench.l1):
            message = self.offer(l1, cycle)
            if message is not None:
                valid |= 1 << core
                words[core] = message.word()
        self.valid = valid
        self.bench.drive(f"core_node_{self.channel}_valid", valid)
        self.bench.drive(f"core_node_{self.channel}", self.layout.pack_array(words))


class ReadyDriver(uvm_driver):
    """Drives ready of one node-to-core channel from the L1 models' backpressure."""

    def __init__(self, name, parent, channel, willing):
        super().__init__(name, parent)
        self.channel = channel
        self.willing = willing
        self.ready = 0
        self.bench = None

    def drive(self, cycle):
        ready = 0
        for core, l1 in enumerate(self.bench.l1):
            ready |= int(self.willing(l1)) << core
        self.ready = ready
        self.bench.drive(f"core_node_{self.channel}_ready", ready)


class AcceptMonitor(uvm_monitor):
    """Publishes the cores whose offer on a core-to-node channel was taken in this cycle."""

    def __init__(self, name, parent, channel):
        super().__init__(name, parent)
        self.channel = channel
        self.driver = None

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def attach(self, bench):
        self.ready = getattr(bench.dut, f"node_core_{self.channel}_ready")

    def sample(self, cycle):
        for core in _bits(self.driver.valid & _u(self.ready)):
            self.ap.write(Transfer(core, cycle))


class DeliveryMonitor(uvm_monitor):
    """Decodes the messages that the node handed to the cores on SNP or RSP in this cycle."""

    channel = None
    layout = None

    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.driver = None

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def attach(self, bench):
        self.checker = bench.checker
        self.valid = getattr(bench.dut, f"node_core_{self.channel}_valid")
        self.payload = getattr(bench.dut, f"node_core_{self.channel}")

    def sample(self, cycle):
        fired = _u(self.valid) & self.driver.ready
        if not fired:
            return
        for core, (word, unknown) in _lanes(self.payload, self.layout.width, _bits(fired)).items():
            self.ap.write(Transfer(core, cycle, self.decode(core, word, unknown, cycle)))


class SnoopMonitor(DeliveryMonitor):
    channel = "snp"
    layout = CORE_SNP

    def decode(self, core, word, unknown, cycle):
        if unknown:
            self.checker.error(f"SNP to core {core} has unknown bits {unknown:#x}", cycle)
        return Snp.from_word(word)


class ResponseMonitor(DeliveryMonitor):
    channel = "rsp"
    layout = CORE_RSP

    def decode(self, core, word, unknown, cycle):
        beat = RspBeat.from_word(word)
        # data bits are defined only in DataE and DataS beats
        defined = unknown if beat.opcode in (RSP_DATA_E, RSP_DATA_S) else unknown >> BEAT_W
        if defined:
            self.checker.error(f"RSP to core {core} has unknown bits in its defined fields", cycle)
        return beat


class CoreChannelAgent(uvm_agent):
    """Driver and monitor of one core channel, all 16 cores at once."""

    OFFERS = {
        "req": (CORE_REQ, lambda l1, cycle: l1.req_out),
        "rel": (CORE_REL, lambda l1, cycle: l1.rel_out(cycle)),
        "srsp": (CORE_SRSP, lambda l1, cycle: l1.srsp_out(cycle)),
    }
    READIES = {
        "snp": (SnoopMonitor, lambda l1: l1.snp_ready_now),
        "rsp": (ResponseMonitor, lambda l1: l1.rsp_ready_now),
    }

    def __init__(self, name, parent, channel):
        super().__init__(name, parent)
        self.channel = channel

    def build_phase(self):
        if self.channel in self.OFFERS:
            layout, offer = self.OFFERS[self.channel]
            self.driver = OfferDriver("driver", self, self.channel, layout, offer)
            self.monitor = AcceptMonitor("monitor", self, self.channel)
        else:
            monitor, willing = self.READIES[self.channel]
            self.driver = ReadyDriver("driver", self, self.channel, willing)
            self.monitor = monitor("monitor", self)

    def connect_phase(self):
        self.monitor.driver = self.driver

    def attach(self, bench):
        self.driver.bench = bench
        self.monitor.attach(bench)


# MEMORY
class MemoryDriver(uvm_driver):
    """The bank's AxiRam, which answers the node's AXI master with a fixed latency."""

    def __init__(self, name, parent, bank):
        super().__init__(name, parent)
        self.bank = bank
        self.ram = None

    def open(self, bench, monitor):
        dut = bench.dut
        self.ram = LatencyAxiRam(dut, f"mem{self.bank}", dut.clk, dut.rst_n, bench.counter, bench.latency,
                                 on_read=monitor.read_burst, on_write=monitor.write_burst)
        return self.ram


class MemoryMonitor(uvm_monitor):
    """Publishes the bursts the RAM takes and checks AXI ordering on the bank's port every cycle."""

    def __init__(self, name, parent, bank):
        super().__init__(name, parent)
        self.bank = bank
        self.port = f"mem{bank}"

    def build_phase(self):
        self.read_ap = uvm_analysis_port("read_ap", self)
        self.write_ap = uvm_analysis_port("write_ap", self)

    def attach(self, bench):
        self.bench = bench
        dut = bench.dut
        self.signals = {name: getattr(dut, f"{self.port}_{name}") for name in (
            "awvalid", "awready", "awid", "awaddr", "wvalid", "wready", "bvalid", "bready", "bid",
            "arvalid", "arready", "arid", "araddr", "rvalid", "rready", "rid", "rlast")}

    def read_burst(self, address, length, size, burst, cycle):
        self.read_ap.write(MemoryBurst(address, length, size, burst, [], cycle))

    def write_burst(self, address, length, size, burst, beats, cycle):
        self.write_ap.write(MemoryBurst(address, length, size, burst, beats, cycle))

    def sample(self, cycle):
        bench = self.bench
        bank = self.bank
        port = self.port
        signal = self.signals
        writes = bench.writes_open[bank]

        # write ordering per line, from AW to B
        if _u(signal["bvalid"]) and _u(signal["bready"]):
            writes.pop(_u(signal["bid"]), None)
        if _u(signal["awvalid"]) and _u(signal["awready"]):
            write_id = _u(signal["awid"])
            address = _u(signal["awaddr"]) >> 6
            if write_id in writes:
                bench.checker.error(f"{port} AW id {write_id} reused before its B", cycle)
            if address in writes.values():
                bench.checker.error(f"{port} AW for line {address:#x} before the B of its earlier write", cycle)
            writes[write_id] = address

        if _u(signal["wvalid"]) and _u(signal["wready"]):
            bench.w_beats[bank].append(cycle)

        # reads, R before AR so that an id freed by its last beat may be issued again
        if _u(signal["rvalid"]):
            r_ready = _u(signal["rready"])
            bench.port_stats[f"{port}_r_beats" if r_ready else f"{port}_r_stalls"] += 1
            key = (bank, _u(signal["rid"]))
            if r_ready and key in bench.ar_open and _u(signal["rlast"]):
                issued, address = bench.ar_open.pop(key)
                bench.r_latency.append(cycle - issued)
                bench.r_last[address] = cycle
        valid = _u(signal["arvalid"])
        if valid and not bench.ar_pending[bank]:
            address = _u(signal["araddr"]) >> 6
            bench.ar_starts.append((cycle, bank, address))
            if address in writes.values():
                bench.checker.error(f"{port} AR for line {address:#x} before the B of its earlier write", cycle)
        ready = _u(signal["arready"])
        if valid and ready:
            read_id = _u(signal["arid"])
            if (bank, read_id) in bench.ar_open:
                bench.checker.error(f"{port} AR id {read_id} reused before its last R beat", cycle)
            bench.ar_accepts[bank].append(cycle)
            bench.ar_open[(bank, read_id)] = (cycle, _u(signal["araddr"]) >> 6)
        bench.ar_pending[bank] = bool(valid and not ready)


class MemoryAgent(uvm_agent):
    def __init__(self, name, parent, bank):
        super().__init__(name, parent)
        self.bank = bank

    def build_phase(self):
        self.driver = MemoryDriver("driver", self, self.bank)
        self.monitor = MemoryMonitor("monitor", self, self.bank)

    def attach(self, bench):
        self.monitor.attach(bench)

    def open(self, bench):
        return self.driver.open(bench, self.monitor)


# BYPASS PORT
class BypassDriver(uvm_driver):
    """The DMA master on the bypass port (cocotbext-axi AxiMaster)."""

    def open(self, bench):
        dut = bench.dut
        self.master = BypassMaster(dut, dut.clk, dut.rst_n, bench)
        return self.master


class BypassMonitor(uvm_monitor):
    """Publishes every handshake on the bypass port and checks that no ready rises during the init walk."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def attach(self, bench):
        self.bench = bench

    def sample(self, cycle):
        bench = self.bench
        dut = bench.dut
        if cycle - bench.reset_release < INIT_WALK_CYCLES:
            for name in ("byp_awready", "byp_wready", "byp_arready"):
                if _u(getattr(dut, name)):
                    bench.checker.error(f"{name} is high {cycle - bench.reset_release} cycles after reset, before "
                                        "the init walk can have finished", cycle)
        if _u(dut.byp_awvalid) and _u(dut.byp_awready):
            self.ap.write(BypassTransfer("aw", cycle, (_u(dut.byp_awaddr), _u(dut.byp_awlen), _u(dut.byp_awsize),
                                                       _u(dut.byp_awburst))))
        if _u(dut.byp_wvalid) and _u(dut.byp_wready):
            self.ap.write(BypassTransfer("w", cycle))
        if _u(dut.byp_bvalid) and _u(dut.byp_bready):
            self.ap.write(BypassTransfer("b", cycle, (_u(dut.byp_bid), _u(dut.byp_bresp))))
        if _u(dut.byp_arvalid) and _u(dut.byp_arready):
            self.ap.write(BypassTransfer("ar", cycle, (_u(dut.byp_araddr), _u(dut.byp_arlen), _u(dut.byp_arsize),
                                                       _u(dut.byp_arburst))))
        if _u(dut.byp_rvalid) and _u(dut.byp_rready):
            self.ap.write(BypassTransfer("r", cycle, (_u(dut.byp_rid), _u(dut.byp_rresp), _u(dut.byp_rlast),
                                                      _u(dut.byp_rdata))))


class BypassAgent(uvm_agent):
    def build_phase(self):
        self.driver = BypassDriver("driver", self)
        self.monitor = BypassMonitor("monitor", self)

    def attach(self, bench):
        self.monitor.attach(bench)


# APB
class FirmwareAgent(uvm_agent):
    """The APB master with the firmware calls on top. It has no monitor because the driver records every
    access with its PSLVERR."""

    def build_phase(self):
        self.driver = None

    def open(self, bench=None):
        """Starts the APB master. A driver opened without a bench does not tell the model about policy writes."""
        self.driver = FirmwareDriver(cocotb.top, bench)
        return self.driver


# MODELS
class L1Component(uvm_component):
    """One core's MESI L1 model, which makes the core's traffic and answers its snoops."""

    def __init__(self, name, parent, core):
        super().__init__(name, parent)
        self.core = core
        self.model = None

    def attach(self, bench):
        self.model = bench.l1[self.core]


class ReferenceModel(uvm_component):
    """The transaction-level model of the node and the invariants checked against it."""

    def attach(self, bench):
        self.model = bench.model
        self.invariants = bench.invariants
