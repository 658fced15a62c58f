import functools

from pyuvm import uvm_env, uvm_root, uvm_scoreboard, uvm_subscriber, uvm_test

from .agents import (
    BypassAgent, CoreChannelAgent, FirmwareAgent, L1Component, MemoryAgent, ReferenceModel,
)
from .bypass import BypassBench
from .channels import NUM_CORES

CORE_CHANNELS = ("req", "rel", "srsp", "snp", "rsp")


class Subscriber(uvm_subscriber):
    """Hands each item of one analysis port to a scoreboard method."""

    def __init__(self, name, parent, handler):
        super().__init__(name, parent)
        self.handler = handler

    def write(self, item):
        self.handler(item)


class TopScoreboard(uvm_scoreboard):
    """Feeds the monitors' transfers to the L1 models, the reference model and the invariants.

    Monitors write in the read-only phase of the cycle, and each write reaches the models before the next
    monitor samples, so the models see the transfers of a cycle in channel order.
    """

    def build_phase(self):
        self.bench = None
        self.exports = {}
        for channel in CORE_CHANNELS:
            handler = getattr(self, f"on_{channel}")
            self.exports[channel] = Subscriber(channel, self, handler).analysis_export
        for bank in (0, 1):
            self.exports[f"mem{bank}_read"] = Subscriber(f"mem{bank}_read", self,
                                                         functools.partial(self.on_memory_read, bank)).analysis_export
            self.exports[f"mem{bank}_write"] = Subscriber(f"mem{bank}_write", self,
                                                          functools.partial(self.on_memory_write, bank)).analysis_export
        self.exports["byp"] = Subscriber("byp", self, self.on_bypass).analysis_export

    def attach(self, bench):
        self.bench = bench
        self.scoreboard = bench.scoreboard
        self.memory_read = [bench.scoreboard.memory_read_monitor(bank) for bank in (0, 1)]
        self.memory_write = [bench.scoreboard.memory_write_monitor(bank) for bank in (0, 1)]

    # CORE CHANNELS
    def on_req(self, transfer):
        self.scoreboard.req(transfer.core, transfer.cycle)
        self.bench.req_accepts[transfer.core].append(transfer.cycle)

    def on_rel(self, transfer):
        self.scoreboard.rel(transfer.core, transfer.cycle)

    def on_srsp(self, transfer):
        self.scoreboard.srsp(transfer.core, transfer.cycle)

    def on_snp(self, transfer):
        self.scoreboard.snp(transfer.core, transfer.message, transfer.cycle)

    def on_rsp(self, transfer):
        self.scoreboard.rsp(transfer.core, transfer.message, transfer.cycle)

    # MEMORY AND BYPASS
    def on_memory_read(self, bank, burst):
        self.memory_read[bank](burst.address, burst.length, burst.size, burst.burst, burst.cycle)

    def on_memory_write(self, bank, burst):
        self.memory_write[bank](burst.address, burst.length, burst.size, burst.burst, burst.beats, burst.cycle)

    def on_bypass(self, transfer):
        self.scoreboard.bypass_transfer(transfer.channel, transfer.cycle, transfer.fields)
        if isinstance(self.bench, BypassBench):
            getattr(self.bench, f"bypass_{transfer.channel}")(transfer.cycle, *transfer.fields)


class TopEnv(uvm_env):
    """Agents on every port of rwz_top, the L1 and reference models, and the scoreboard between them."""

    def build_phase(self):
        self.bench = None
        self.channels = [CoreChannelAgent(channel, self, channel) for channel in CORE_CHANNELS]
        self.memory = [MemoryAgent(f"mem{bank}", self, bank) for bank in (0, 1)]
        self.bypass = BypassAgent("byp", self)
        self.firmware = FirmwareAgent("apb", self)
        self.cores = [L1Component(f"l1_{core}", self, core) for core in range(NUM_CORES)]
        self.reference = ReferenceModel("reference", self)
        self.scoreboard = TopScoreboard("scoreboard", self)

    def connect_phase(self):
        exports = self.scoreboard.exports
        for agent in self.channels:
            agent.monitor.ap.connect(exports[agent.channel])
        for agent in self.memory:
            agent.monitor.read_ap.connect(exports[f"mem{agent.bank}_read"])
            agent.monitor.write_ap.connect(exports[f"mem{agent.bank}_write"])
        self.bypass.monitor.ap.connect(exports["byp"])

    async def start(self, bench):
        """Binds a bench made for this test to the components and takes the node out of reset."""
        self.bench = bench
        bench.env = self
        for component in self.channels + self.memory + self.cores + [self.reference, self.scoreboard]:
            component.attach(bench)
        bench.drivers = [agent.driver for agent in self.channels]
        # the bypass port is watched on every bench, since a test may drive it with a master of its own
        self.bypass.attach(bench)
        bench.monitors = [agent.monitor for agent in self.channels + self.memory] + [self.bypass.monitor]
        await bench.start()
        return bench


class TopTest(uvm_test):
    """Runs one cocotb test body as its run phase. A failure is kept and raised again once the phases end."""

    body = None
    dut = None

    def build_phase(self):
        self.env = TopEnv("env", self)
        self.failure = None

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.body(self.dut)
            await self.resolve_build()
        except Exception as failure:
            self.failure = failure
        self.drop_objection()

    async def resolve_build(self):
        """Some findings are errors only on a node with the slice, or only on one without it, so a test that
        never read RWZ_BUILD has it read here before it passes."""
        bench = self.env.bench
        if bench is None or not bench.model.unresolved() or bench.in_reset:
            return
        await bench.firmware_driver().build()
        bench.set_llc_ways(bench.firmware_driver().llc_ways)
        bench.checker.raise_if_failed()


def current_env():
    test = getattr(uvm_root(), "uvm_test_top", None)
    return test.env if test is not None else None


def top_test(body):
    """Runs the decorated test body as the run phase of a uvm_test of its own name, built on TopEnv."""

    @functools.wraps(body)
    async def run(dut):
        test_class = type(body.__name__, (TopTest,), {"body": staticmethod(body), "dut": dut})
        await uvm_root().run_test(test_class)
        failure = uvm_root().uvm_test_top.failure
        if failure is not None:
            raise failure

    return run
