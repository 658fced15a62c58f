import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from .channels import LINE_W, NUM_CORES, SNP_NAMES, line_bank
from .checker import Checker
from .firmware import PAGE_MASK
from .invariants import Invariants
from .l1_model import L1Config, L1Model
from .llc_model import LlcModel
from .memory import CycleCounter
from .ref_model import HomeModel
from .scoreboard import Scoreboard

CLOCK_NS = 10
# rows per sub-array of the build under test; the layout build's netlist has 128
INIT_WALK_CYCLES = int(os.environ.get("RWZ_INIT_WALK_CYCLES", "512"))

# node outputs that must stay low while reset is asserted
RESET_QUIET = (
    "node_core_req_ready", "node_core_rel_ready", "node_core_srsp_ready", "node_core_snp_valid",
    "node_core_rsp_valid", "mem0_awvalid", "mem0_wvalid", "mem0_arvalid", "mem0_bready", "mem0_rready",
    "mem1_awvalid", "mem1_wvalid", "mem1_arvalid", "mem1_bready", "mem1_rready", "byp_awready", "byp_wready",
    "byp_bvalid", "byp_arready", "byp_rvalid", "apb_pready", "node_irq",
)


# A four-state simulator can show X or Z on bits the port leaves undefined, so unknown bits read as 0 and
# the signal is noted. Only the payload fields that the specification defines must be known.
_UNKNOWN_TO_ZERO = str.maketrans("XZUW-LH", "0000001")
_unknown_seen = set()


def _u(handle):
    # The bit string is read straight from the simulator handle, which skips building a LogicArray for
    # every sampled port. Unknown bits take the slow path below.
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        pass
    value = handle.value
    try:
        return int(value)
    except ValueError:
        _unknown_seen.add(handle._name)
        return int(str(value).translate(_UNKNOWN_TO_ZERO), 2)


class Bench:
    """Sixteen L1 models, two memories and the checkers around one rwz_top."""

    def __init__(self, dut, seed=1, l1_config=None, latency=80, lines=None, fail_fast=True):
        self.dut = dut
        self.seed = seed
        self.random = random.Random(seed)
        self.log = logging.getLogger("cocotb.rwz.bench")
        self.checker = Checker(self.log, fail_fast=fail_fast)
        self.counter = CycleCounter()
        self.in_reset = True
        self.latency = latency
        self.lines = list(lines or [])
        self.memory_init = {line: self.random.getrandbits(LINE_W) for line in self.lines}
        self.model = HomeModel(self.checker, self.memory_init)
        base = l1_config or L1Config()
        self.l1 = []
        for core in range(NUM_CORES):
            config = L1Config(**{k: getattr(base, k) for k in base.__dataclass_fields__})
            self.l1.append(L1Model(core, self.model, self.checker, config, seed))
        self.error_lines = self.model.error_lines
        for l1 in self.l1:
            l1.error_lines = self.error_lines
        self.invariants = Invariants(self.l1, self.model, self.checker)
        self.scoreboard = Scoreboard(self.l1, self.model, self.invariants, self.checker)
        self.events = self.scoreboard.events
        self.ar_starts = []
        self.ar_accepts = [[], []]
        self.ar_pending = [False, False]
        self.ar_open = {}
        self.writes_open = [{}, {}]
        self.r_latency = []
        self.r_last = {}
        self.port_stats = {f"mem{bank}_r_{kind}": 0 for bank in (0, 1) for kind in ("beats", "stalls")}
        self.driven = {}
        self.loop_task = None
        self.env = None                 # TopEnv, which fills in the drivers and monitors
        self.drivers = []
        self.monitors = []
        self.cycle_hooks = []
        self.irq_allowed = False
        self.reset_release = 0
        self.firmware = None
        self.irq_level = 0
        self.irq_rises = []
        self.irq_hooks = []
        self.w_beats = [[], []]
        self.req_accepts = [[] for _ in range(NUM_CORES)]
        self.llc_ways = None            # RWZ_BUILD.LLC_WAYS once read, 0 on a node without the slice

    @property
    def cycle(self):
        return self.counter.cycle

    # START AND RESET
    async def start(self, reset_cycles=8):
        dut = self.dut
        # Power-up: the start state is random, so rst_n is driven high and then low before the first clock
        # edge. The falling edge resets the flops as the asynchronous reset pin would, and no assertion
        # samples the random state.
        dut.clk.value = 0
        dut.rst_n.value = 1
        self._tie_off()
        await Timer(1, "ns")
        dut.rst_n.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("mem0", "mem1"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.mems = [agent.open(self) for agent in self.env.memory]
        for line, data in self.memory_init.items():
            self.mems[line_bank(line)].write_line(line, data)
        self.loop_task = cocotb.start_soon(self._loop())
        await self.reset(reset_cycles, resync=False)

    def _tie_off(self):
        dut = self.dut
        for name in ("byp_awvalid", "byp_wvalid", "byp_arvalid", "apb_psel", "apb_penable", "apb_pwrite"):
            getattr(dut, name).value = 0
        for name in ("byp_awid", "byp_awaddr", "byp_awlen", "byp_awsize", "byp_awburst", "byp_wdata",
                     "byp_wstrb", "byp_wlast", "byp_arid", "byp_araddr", "byp_arlen", "byp_arsize",
                     "byp_arburst", "apb_pprot", "apb_paddr", "apb_pwdata", "apb_pstrb"):
            getattr(dut, name).value = 0
        dut.byp_bready.value = 1
        dut.byp_rready.value = 1
        self._drive_idle()

    def _drive_idle(self):
        for name in ("core_node_req_valid", "core_node_rel_valid", "core_node_srsp_valid",
                     "core_node_snp_ready", "core_node_rsp_ready", "core_node_req", "core_node_rel",
                     "core_node_srsp"):
            getattr(self.dut, name).value = 0
            self.driven[name] = 0

    async def reset(self, cycles=8, resync=True, during=None):
        """Asserts the node's reset, which is also the reset of the cores and both memories.

        during() is called once the L1 models are reset and before rst_n rises, so that it can queue what must
        be presented in the first cycle after reset.
        """
        await FallingEdge(self.dut.clk)
        self.in_reset = True
        self.dut.rst_n.value = 0
        self._drive_idle()
        for l1 in self.l1:
            l1.reset()
        self.ar_pending = [False, False]
        self.ar_open = {}
        self.writes_open = [{}, {}]
        self.irq_level = 0
        self.scoreboard.reset_counts()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        if resync:
            touched = set(self.model.lines) | set(self.lines)
            contents = {line: self.mems[line_bank(line)].read_line(line) for line in touched}
            self.model.reset(contents)
        if self.firmware is not None:
            self.firmware.on_reset()
        if during is not None:
            during()
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.reset_release = self.counter.cycle

    # CYCLE LOOP
    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    async def _loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.counter.cycle += 1
            cycle = self.counter.cycle
            self.checker.cycle = cycle
            if self.in_reset:
                await ReadOnly()
                self._check_reset_quiet(cycle)
                continue

            for l1 in self.l1:
                l1.tick(cycle)
            for hook in self.cycle_hooks:
                hook(cycle)
            for driver in self.drivers:
                driver.drive(cycle)

            await ReadOnly()
            self._sample(cycle)
            if self.checker.failed and self.checker.fail_fast:
                return

    def _check_reset_quiet(self, cycle):
        for name in RESET_QUIET:
            if _u(getattr(self.dut, name)):
                self.checker.error(f"{name} is high while reset is asserted", cycle)

    def _sample(self, cycle):
        dut = self.dut
        if cycle - self.reset_release < INIT_WALK_CYCLES:
            for name in ("node_core_req_ready", "node_core_rel_ready", "node_core_srsp_ready"):
                if _u(getattr(dut, name)):
                    self.checker.error(f"{name} is high {cycle - self.reset_release} cycles after reset, before the "
                                       "init walk can have finished", cycle)
        for monitor in self.monitors:
            monitor.sample(cycle)

        if _unknown_seen:
            self.checker.error(f"X or Z on {sorted(_unknown_seen)}", cycle)
            _unknown_seen.clear()
        irq = _u(dut.node_irq)
        if irq and not self.irq_level:
            self.irq_rises.append(cycle)
            for hook in list(self.irq_hooks):
                hook(cycle)
        self.irq_level = irq
        if cycle % 16 == 0 and not self.irq_allowed and irq:
            self.checker.error("node_irq is high although no enabled interrupt cause can have fired", cycle)
        if cycle % 512 == 0:
            self.invariants.periodic(cycle)

    # WAITING
    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)
        self.checker.raise_if_failed()

    async def wait_until(self, condition, timeout, what):
        for _ in range(timeout):
            if condition():
                self.checker.raise_if_failed()
                return self.cycle
            await FallingEdge(self.dut.clk)
            if self.checker.failed and self.checker.fail_fast:
                self.checker.raise_if_failed()
        self.checker.error(f"timeout after {timeout} cycles waiting for {what}; {self.describe_outstanding()}")
        self.checker.raise_if_failed()

    async def wait_done(self, records, timeout=3000):
        records = list(records)
        return await self.wait_until(lambda: all(r.done >= 0 for r in records), timeout,
                                     ", ".join(str(r) for r in records if r.done < 0) or "completion")

    def idle(self):
        return not any(l1.busy for l1 in self.l1) and not self.model.snoops

    async def drain(self, timeout=20000):
        await self.wait_until(self.idle, timeout, "every request, release and snoop to finish")

    def describe_outstanding(self):
        parts = []
        for l1 in self.l1:
            for record in list(l1.requests.values())[:3]:
                parts.append(f"{record} accepted {record.accepted}")
            for record in list(l1.releases.values())[:3]:
                parts.append(f"{record} accepted {record.accepted}")
            if l1.srsp_queue:
                parts.append(f"core {l1.core} has {len(l1.srsp_queue)} snoop answer beats unsent")
        for snoop in list(self.model.snoops.values())[:4]:
            parts.append(f"{SNP_NAMES[snoop.opcode]} core {snoop.core} line {snoop.line:#x} unanswered")
        return "outstanding: " + ("; ".join(parts[:12]) if parts else "none")

    # LLC SLICE
    def set_llc_ways(self, ways):
        self.llc_ways = ways
        self.model.set_llc_ways(ways)

    def firmware_driver(self):
        """The test's firmware driver, or one opened for the end of the test."""
        if self.firmware is not None:
            return self.firmware
        agent = self.env.firmware
        if agent.driver is not None:
            return agent.driver
        return agent.open(self)

    async def settle_memory(self, timeout=None):
        """Runs an LLC clean over the whole 40-bit range when the node has the slice, so that memory holds the
        last data that reached the node for every line. Returns whether it ran.

        A node whose RWZ_BUILD.LLC_WAYS reads 0 has no slice and writes memory through, so nothing is run and
        the one-to-one checks of memory writes stay in force.
        """
        firmware = self.firmware_driver()
        has_llc = await firmware.has_llc()
        self.set_llc_ways(firmware.llc_ways)
        if not has_llc:
            self.log.info("RWZ_BUILD.LLC_WAYS reads 0, so the node has no slice and memory is compared as written")
            return False
        self.irq_allowed = True
        # a driver opened without the bench does not tell the model about the clean's writes
        informed = firmware.model is self.model
        if not informed:
            self.model.llc.maint_start("clean", 0, PAGE_MASK, self.cycle)
        done = await firmware.llc_clean(timeout=timeout)
        if not informed:
            self.model.llc.maint_done(done)
        self.log.info("LLC clean over the whole range done at cycle %d", done)
        return True

    def llc_reference(self, lines=None, slot_free=True):
        """A lookup-order model of the slices for a directed test, from memory as it is now. A directed test on
        an otherwise idle node always finds a free writeback-buffer slot."""
        lines = self.lines if lines is None else lines
        return LlcModel({line: self.mems[line_bank(line)].read_line(line) for line in lines}, slot_free=slot_free)

    def llc_lookups(self):
        """Per bank, the lookups that RWZ_LLC_HIT and RWZ_LLC_MISS count between them."""
        return list(self.scoreboard.llc_lookups)

    async def check_llc_counts(self):
        """Hits and misses of a bank add up to its counted lookups, every AR follows a miss, and every dirty
        eviction is one AW."""
        firmware = self.firmware_driver()
        if firmware.llc_counts_written:
            return
        lookups = self.llc_lookups()
        for bank in (0, 1):
            counts = await firmware.llc_counts(bank)
            self.checker.check(counts["hit"] + counts["miss"] == lookups[bank],
                               f"bank {bank} counts {counts['hit']} LLC hits and {counts['miss']} misses, "
                               f"expected {lookups[bank]} lookups between them")
            self.checker.check(self.scoreboard.reads[bank] <= counts["miss"],
                               f"bank {bank} made {self.scoreboard.reads[bank]} AR bursts but counts "
                               f"{counts['miss']} LLC misses")
            self.checker.check(counts["dirty_evict"] <= self.scoreboard.writes[bank],
                               f"bank {bank} counts {counts['dirty_evict']} dirty evictions but made "
                               f"{self.scoreboard.writes[bank]} AW bursts")

    async def finish(self, timeout=30000):
        """Stops traffic, writes every line back, cleans the LLC, and checks memory against the model."""
        for l1 in self.l1:
            l1.config.p_request = 0.0
            l1.config.p_access = 0.0
            l1.config.p_release = 0.0
            l1.snp_block = False
            l1.rsp_block = False
        await self.drain(timeout)
        for l1 in self.l1:
            l1.config.capacity = 0
        await self.wait_until(lambda: self.idle() and not any(l1.lines for l1 in self.l1), timeout,
                              "every L1 model to write back its lines")
        await self.cycles(self.latency + 40)
        if await self.settle_memory():
            await self.check_llc_counts()
        self.invariants.periodic(self.cycle)
        self.model.final_check(lambda line: self.mems[line_bank(line)].read_line(line), self.cycle)
        latency = sorted(self.r_latency) or [0]
        self.log.info("finished at cycle %d: %s %s, AR to first R beat median %d max %d", self.cycle,
                      self.model.stats, self.port_stats, latency[len(latency) // 2], latency[-1])
        self.checker.raise_if_failed()

    # DIRECTED HELPERS
    def request(self, core, opcode, line):
        return self.l1[core].request(opcode, line, self.cycle)

    def release(self, core, line):
        return self.l1[core].release(line, self.cycle)

    async def acquire(self, core, opcode, line, timeout=3000):
        record = self.request(core, opcode, line)
        await self.wait_done([record], timeout)
        return record

    def snoops_to(self, core, since=0, line=None):
        return [(cycle, snp) for cycle, kind, c, snp in self.events
                if kind == "snp" and c == core and cycle >= since and (line is None or snp.line == line)]

    def metric(self, name, value, target):
        text = f"METRIC {name}={value} target{target}"
        print(text)
        self.log.info(text)
        return text
