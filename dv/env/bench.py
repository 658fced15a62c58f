import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from .channels import (
    BEAT_W, CORE_REL, CORE_REQ, CORE_RSP, CORE_SNP, CORE_SRSP, LINE_W, NUM_CORES, RSP_DATA_E, RSP_DATA_S,
    RSP_NAMES, SNP_NAMES, Snp, RspBeat, line_bank,
)
from .checker import Checker
from .invariants import Invariants
from .l1_model import L1Config, L1Model
from .memory import CycleCounter, LatencyAxiRam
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
    value = handle.value
    try:
        return int(value)
    except ValueError:
        _unknown_seen.add(handle._name)
        return int(str(value).translate(_UNKNOWN_TO_ZERO), 2)


def _lanes(handle, width, cores):
    """Per-core elements of a packed array port as (value, mask of unknown bits)."""
    value = handle.value
    try:
        word = int(value)
        return {core: ((word >> (core * width)) & ((1 << width) - 1), 0) for core in cores}
    except ValueError:
        text = str(value)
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
        self.cycle_hooks = []
        self.irq_allowed = False
        self.reset_release = 0
        self.firmware = None
        self.irq_level = 0
        self.irq_rises = []
        self.irq_hooks = []
        self.w_beats = [[], []]
        self.req_accepts = [[] for _ in range(NUM_CORES)]

    @property
    def cycle(self):
        return self.counter.cycle

    # START AND RESET
    async def start(self, reset_cycles=8):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self._tie_off()
        dut.rst_n.value = 0
        for name in ("mem0", "mem1"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        self.mems = [
            LatencyAxiRam(dut, f"mem{bank}", dut.clk, dut.rst_n, self.counter, self.latency,
                          on_read=self.scoreboard.memory_read_monitor(bank),
                          on_write=self.scoreboard.memory_write_monitor(bank))
            for bank in range(2)
        ]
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
    def _set(self, name, value):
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

            req_valid = rel_valid = srsp_valid = snp_ready = rsp_ready = 0
            req_words = [0] * NUM_CORES
            rel_words = [0] * NUM_CORES
            srsp_words = [0] * NUM_CORES
            for core, l1 in enumerate(self.l1):
                message = l1.req_out
                if message is not None:
                    req_valid |= 1 << core
                    req_words[core] = message.word()
                beat = l1.rel_out(cycle)
                if beat is not None:
                    rel_valid |= 1 << core
                    rel_words[core] = beat.word()
                beat = l1.srsp_out(cycle)
                if beat is not None:
                    srsp_valid |= 1 << core
                    srsp_words[core] = beat.word()
                snp_ready |= int(l1.snp_ready_now) << core
                rsp_ready |= int(l1.rsp_ready_now) << core
            self._set("core_node_req_valid", req_valid)
            self._set("core_node_req", CORE_REQ.pack_array(req_words))
            self._set("core_node_rel_valid", rel_valid)
            self._set("core_node_rel", CORE_REL.pack_array(rel_words))
            self._set("core_node_srsp_valid", srsp_valid)
            self._set("core_node_srsp", CORE_SRSP.pack_array(srsp_words))
            self._set("core_node_snp_ready", snp_ready)
            self._set("core_node_rsp_ready", rsp_ready)

            await ReadOnly()
            self._sample(cycle, req_valid, rel_valid, srsp_valid, snp_ready, rsp_ready)
            if self.checker.failed and self.checker.fail_fast:
                return

    def _check_reset_quiet(self, cycle):
        for name in RESET_QUIET:
            if _u(getattr(self.dut, name)):
                self.checker.error(f"{name} is high while reset is asserted", cycle)

    def _sample(self, cycle, req_valid, rel_valid, srsp_valid, snp_ready, rsp_ready):
        dut = self.dut
        model = self.model
        scoreboard = self.scoreboard
        if cycle - self.reset_release < INIT_WALK_CYCLES:
            for name in ("node_core_req_ready", "node_core_rel_ready", "node_core_srsp_ready"):
                if _u(getattr(dut, name)):
                    self.checker.error(f"{name} is high {cycle - self.reset_release} cycles after reset, before the "
                                       "init walk can have finished", cycle)
        for core in _bits(req_valid & _u(dut.node_core_req_ready)):
            scoreboard.req(core, cycle)
            self.req_accepts[core].append(cycle)
        for core in _bits(rel_valid & _u(dut.node_core_rel_ready)):
            scoreboard.rel(core, cycle)
        for core in _bits(srsp_valid & _u(dut.node_core_srsp_ready)):
            scoreboard.srsp(core, cycle)
        fired = _u(dut.node_core_snp_valid) & snp_ready
        if fired:
            for core, (word, unknown) in _lanes(dut.node_core_snp, CORE_SNP.width, _bits(fired)).items():
                if unknown:
                    self.checker.error(f"SNP to core {core} has unknown bits {unknown:#x}", cycle)
                scoreboard.snp(core, Snp.from_word(word), cycle)
        fired = _u(dut.node_core_rsp_valid) & rsp_ready
        if fired:
            for core, (word, unknown) in _lanes(dut.node_core_rsp, CORE_RSP.width, _bits(fired)).items():
                beat = RspBeat.from_word(word)
                defined = unknown if beat.opcode in (RSP_DATA_E, RSP_DATA_S) else unknown >> BEAT_W
                if defined:
                    self.checker.error(f"RSP to core {core} has unknown bits in its defined fields", cycle)
                scoreboard.rsp(core, beat, cycle)

        for bank in range(2):
            self._sample_memory(bank, cycle)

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

    def _sample_memory(self, bank, cycle):
        dut = self.dut
        port = f"mem{bank}"
        writes = self.writes_open[bank]

        # write ordering per line, from AW to B
        if _u(getattr(dut, f"{port}_bvalid")) and _u(getattr(dut, f"{port}_bready")):
            writes.pop(_u(getattr(dut, f"{port}_bid")), None)
        if _u(getattr(dut, f"{port}_awvalid")) and _u(getattr(dut, f"{port}_awready")):
            write_id = _u(getattr(dut, f"{port}_awid"))
            address = _u(getattr(dut, f"{port}_awaddr")) >> 6
            if write_id in writes:
                self.checker.error(f"{port} AW id {write_id} reused before its B", cycle)
            if address in writes.values():
                self.checker.error(f"{port} AW for line {address:#x} before the B of its earlier write", cycle)
            writes[write_id] = address

        if _u(getattr(dut, f"{port}_wvalid")) and _u(getattr(dut, f"{port}_wready")):
            self.w_beats[bank].append(cycle)

        # reads, R before AR so that an id freed by its last beat may be issued again
        if _u(getattr(dut, f"{port}_rvalid")):
            r_ready = _u(getattr(dut, f"{port}_rready"))
            self.port_stats[f"{port}_r_beats" if r_ready else f"{port}_r_stalls"] += 1
            key = (bank, _u(getattr(dut, f"{port}_rid")))
            if r_ready and key in self.ar_open and _u(getattr(dut, f"{port}_rlast")):
                issued, address = self.ar_open.pop(key)
                self.r_latency.append(cycle - issued)
                self.r_last[address] = cycle
        valid = _u(getattr(dut, f"{port}_arvalid"))
        if valid and not self.ar_pending[bank]:
            address = _u(getattr(dut, f"{port}_araddr")) >> 6
            self.ar_starts.append((cycle, bank, address))
            if address in writes.values():
                self.checker.error(f"{port} AR for line {address:#x} before the B of its earlier write", cycle)
        ready = _u(getattr(dut, f"{port}_arready"))
        if valid and ready:
            read_id = _u(getattr(dut, f"{port}_arid"))
            if (bank, read_id) in self.ar_open:
                self.checker.error(f"{port} AR id {read_id} reused before its last R beat", cycle)
            self.ar_accepts[bank].append(cycle)
            self.ar_open[(bank, read_id)] = (cycle, _u(getattr(dut, f"{port}_araddr")) >> 6)
        self.ar_pending[bank] = bool(valid and not ready)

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

    async def finish(self, timeout=30000):
        """Stops traffic, writes every line back, and checks memory against the model."""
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


def describe_response(record):
    return f"{record} answered {RSP_NAMES.get(record.rsp_opcode, '?')} at cycle {record.done}"
