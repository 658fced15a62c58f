import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_CORES = 16
NUM_BANKS = 2
TRK_W = 6
CORE_W = 4
BEAT_W = 256
RSP_W = 2 + 4 + 1 + 1 + BEAT_W
RSP_REQ_W = TRK_W + CORE_W + 2 + 4 + 1
RELCOMP_W = CORE_W + 2
CORE_MAX_RELS = 4

RSP_DATA_E, RSP_DATA_S, RSP_COMP_E, RSP_REL_COMP = 0, 1, 2, 3


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def unpack_rsp(value):
    return {"opcode": field(value, BEAT_W + 6, 2), "id": field(value, BEAT_W + 2, 4),
            "err": field(value, BEAT_W + 1, 1), "last": field(value, BEAT_W, 1), "data": field(value, 0, BEAT_W)}


def pack_rsp_req(entry, core, opcode, req_id, err=0):
    return ((((entry << CORE_W | core) << 2 | opcode) << 4 | req_id) << 1) | err


def line_data(bank, entry):
    """Two beats that name their bank and entry, beat 0 in the low half."""
    beats = [(bank << 200) | (entry << 100) | (beat << 8) | 0xA5 for beat in range(2)]
    return beats[0] | (beats[1] << BEAT_W), beats


class Tracker:
    """One bank's tracker offering responses to chosen cores, valid held until accepted."""

    def __init__(self, bank, cores, rng, rate=1.0, data_rate=0.5):
        self.bank = bank
        self.cores = cores
        self.rng = rng
        self.rate = rate
        self.data_rate = data_rate
        self.offer = None
        self.busy = set()  # entries accepted and not yet reported done
        self.next_id = 0
        self.accepted = []

    def drive(self):
        if self.offer is None and self.cores and self.rng.random() < self.rate:
            free = [e for e in range(64) if e not in self.busy]
            if free:
                entry = self.rng.choice(free)
                opcode = RSP_DATA_E if self.rng.random() < self.data_rate else RSP_COMP_E
                self.offer = (entry, self.rng.choice(self.cores), opcode, self.next_id % 16)
                self.next_id += 1
        return self.offer


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.trackers = [Tracker(b, [], self.rng) for b in range(NUM_BANKS)]
        self.rsp_ready_rate = [1.0] * NUM_CORES
        self.accept_now = 0
        self.relcomp_now = {}  # (bank, lane) -> (core, id)
        self.read_prev = [None, None]
        self.delivered = {c: [] for c in range(NUM_CORES)}  # (cycle, opcode, id)
        self.middle = [False] * NUM_CORES
        self.cycle = 0
        self.errors = []

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.trk_rtr_rsp_valid.value = 0
        dut.trk_rtr_rsp.value = 0
        dut.mem_rtr_ldb_rdata.value = 0
        dut.pipe_rtr_relcomp_valid.value = 0
        dut.pipe_rtr_relcomp.value = 0
        dut.ing_rtr_rel_accept.value = 0
        dut.snp_rtr_snp_valid.value = 0
        dut.snp_rtr_snp.value = 0
        dut.core_node_rsp_ready.value = 0
        dut.core_node_snp_ready.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def step(self):
        """Drives one cycle at the falling edge and books the handshakes of the next rising edge."""
        dut = self.dut
        offers = [t.drive() for t in self.trackers]
        valid = 0
        payload = 0
        for b, offer in enumerate(offers):
            if offer is not None:
                valid |= 1 << b
                payload |= pack_rsp_req(*offer) << (b * RSP_REQ_W)
        dut.trk_rtr_rsp_valid.value = valid
        dut.trk_rtr_rsp.value = payload
        rdata = 0
        for b in range(NUM_BANKS):
            if self.read_prev[b] is not None:
                rdata |= line_data(b, self.read_prev[b])[0] << (b * 2 * BEAT_W)
        dut.mem_rtr_ldb_rdata.value = rdata
        ready = 0
        for c in range(NUM_CORES):
            if self.rng.random() < self.rsp_ready_rate[c]:
                ready |= 1 << c
        dut.core_node_rsp_ready.value = ready
        dut.ing_rtr_rel_accept.value = self.accept_now
        rc_valid = 0
        rc_payload = 0
        for (b, lane), (core, rel_id) in self.relcomp_now.items():
            rc_valid |= 1 << (b * 2 + lane)
            rc_payload |= ((core << 2) | rel_id) << ((b * 2 + lane) * RELCOMP_W)
        dut.pipe_rtr_relcomp_valid.value = rc_valid
        dut.pipe_rtr_relcomp.value = rc_payload

        await ReadOnly()
        rsp_ready = int(dut.rtr_trk_rsp_ready.value)
        read_valid = int(dut.rtr_mem_ldb_rd_valid.value)
        read_entry = int(dut.rtr_mem_ldb_rd_entry.value)
        for b, tracker in enumerate(self.trackers):
            self.read_prev[b] = field(read_entry, b * TRK_W, TRK_W) if (read_valid >> b) & 1 else None
            if offers[b] is not None and (rsp_ready >> b) & 1:
                tracker.busy.add(offers[b][0])
                tracker.accepted.append(offers[b])
                tracker.offer = None
        done_valid = int(dut.rtr_trk_done_valid.value)
        done_entry = int(dut.rtr_trk_done_entry.value)
        for b, tracker in enumerate(self.trackers):
            if (done_valid >> b) & 1:
                entry = field(done_entry, b * TRK_W, TRK_W)
                if entry not in tracker.busy:
                    self.errors.append(f"cycle {self.cycle}: done for idle entry {entry} of bank {b}")
                tracker.busy.discard(entry)
        rsp_valid = int(dut.node_core_rsp_valid.value)
        rsp = int(dut.node_core_rsp.value)
        for c in range(NUM_CORES):
            if (rsp_valid >> c) & 1 and (ready >> c) & 1:
                message = unpack_rsp(field(rsp, c * RSP_W, RSP_W))
                if message["last"]:
                    self.delivered[c].append((self.cycle, message["opcode"], message["id"]))
        self.space = int(dut.rtr_ing_relcomp_space.value)
        self.over = int(dut.rtr_ing_rel_over.value)
        self.idle = int(dut.u_chk.rtr_idle.value)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.accept_now = 0
        self.relcomp_now = {}


@cocotb.test()
async def relcomp_turn_against_fast_tracker(dut):
    """A tracker that offers a core a response in every cycle its buffer is free must still let each
    queued RelComp out after at most two responses (the specification's bound), also when several
    RelComps from both banks and both lanes wait at once."""
    bench = Bench(dut, 11)
    await bench.reset()
    core = 0
    for tracker in bench.trackers:
        tracker.cores = [core]
        tracker.rate = 1.0
    pushed_at = {}  # id -> push cycle, at most four outstanding so ids are unique
    waits = []  # (due cycle, id)
    free_ids = [0, 1, 2, 3]
    next_release = 10
    checked = 0
    burst_seen = 0
    for _ in range(1500):
        if bench.cycle >= next_release and bench.cycle < 1400 and free_ids and \
                (int(dut.rtr_ing_relcomp_space.value) >> core) & 1:
            rel_id = free_ids.pop(0)
            bench.accept_now = 1 << core
            waits.append((bench.cycle + bench.rng.randrange(3, 6), rel_id))
            # bursts of releases alternate with quiet stretches
            next_release = bench.cycle + (2 if bench.rng.random() < 0.6 else bench.rng.randrange(15, 40))
        slots = [(b, lane) for b in range(2) for lane in range(2)]
        bench.rng.shuffle(slots)
        for item in [w for w in waits if w[0] <= bench.cycle]:
            if not slots:
                break
            bench.relcomp_now[slots.pop()] = (core, item[1])
            pushed_at[item[1]] = bench.cycle
            waits.remove(item)
        burst_seen = max(burst_seen, len(pushed_at))
        seen = len(bench.delivered[core])
        await bench.step()
        for cycle, op, rid in bench.delivered[core][seen:]:
            if op != RSP_REL_COMP:
                continue
            assert rid in pushed_at, f"RelComp {rid} delivered at {cycle} without a push"
            pushed = pushed_at.pop(rid)
            between = [c for c, o, _ in bench.delivered[core] if o != RSP_REL_COMP and pushed < c < cycle]
            assert len(between) <= 2, (f"RelComp {rid} pushed at {pushed} left at {cycle} after "
                                       f"{len(between)} tracker responses, at most 2 allowed")
            free_ids.append(rid)
            checked += 1
    others = [c for c, o, _ in bench.delivered[core] if o != RSP_REL_COMP]
    assert len(others) > 300, f"the trackers delivered only {len(others)} responses"
    assert checked > 60, f"only {checked} RelComps checked"
    assert burst_seen >= 3, f"at most {burst_seen} RelComps waited at once"
    assert not pushed_at and not waits, f"RelComps never delivered: {pushed_at}, {waits}"
    assert not bench.errors, bench.errors[:5]


@cocotb.test()
async def release_limit_never_loses_relcomp(dut):
    """A core that keeps more than four releases outstanding is held off by the RelComp space and
    logged, and every RelComp still reaches it. Two lanes of one bank may push for it in one cycle."""
    bench = Bench(dut, 23)
    await bench.reset()
    core = 3
    bench.rsp_ready_rate[core] = 0.3
    bench.trackers[0].cores = [core, 7]
    bench.trackers[0].rate = 0.5
    lookups = []  # (due cycle, id), releases waiting for their lookup
    accepted = 0
    received = 0
    outstanding = 0
    over_expected = []
    over_seen = []
    held_cycles = 0
    pairs = 0
    for _ in range(1500):
        outstanding = accepted - received
        # the space flop already shows this cycle's value at the falling edge
        space = int(dut.rtr_ing_relcomp_space.value)
        if bench.cycle < 1200 and (space >> core) & 1:
            if bench.rng.random() < 0.6:
                bench.accept_now = 1 << core
                lookups.append((bench.cycle + bench.rng.randrange(4, 12), accepted % 4))
                accepted += 1
        elif 0 < bench.cycle < 1200:
            # the space flop leaves reset low, so the first cycle is not counted
            held_cycles += 1
            if outstanding < CORE_MAX_RELS:
                bench.errors.append(f"cycle {bench.cycle}: space low with {outstanding} releases outstanding")
        if bench.cycle == 1200:
            bench.trackers[0].cores = []
        due = [item for item in lookups if item[0] <= bench.cycle]
        bank = bench.rng.randrange(2)
        lane = 0
        for item in due[:2]:
            bench.relcomp_now[(bank, lane)] = (core, item[1])
            lookups.remove(item)
            lane += 1
        pairs += lane == 2
        cycle = bench.cycle
        accepting = bench.accept_now != 0
        await bench.step()
        if (bench.over >> core) & 1:
            over_seen.append(cycle)
        received = len([1 for _, op, _ in bench.delivered[core] if op == RSP_REL_COMP])
        # a RelComp that the core takes in the same cycle no longer counts against the new release
        if accepting and accepted - 1 - received >= CORE_MAX_RELS:
            over_expected.append(cycle + 1)
    assert accepted > 40, f"only {accepted} releases were taken"
    assert held_cycles > 0, "the core was never held off"
    assert pairs > 0, "no cycle had both lanes push for the core"
    assert received == accepted, f"{accepted} releases taken, {received} RelComps delivered"
    assert over_seen == over_expected, f"limit reports at {over_seen[:8]}, expected {over_expected[:8]}"
    assert over_expected, "the core never broke the limit"
    assert bench.idle, "router not idle at the end"
    assert not bench.errors, bench.errors[:5]
