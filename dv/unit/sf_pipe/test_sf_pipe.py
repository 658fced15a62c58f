"""Unit tests of the snoop-filter pipeline against the transaction-level model."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from sf_model import (ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, OP_REL, OP_REQ, REQ_CLEAN_UNIQUE,
                      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_RESERVED, WAYS, Config,
                      SnoopFilterModel, secded_check, secded_encode, structs)

BUILD = os.environ.get("RWZ_BUILD", "full")
SEED_OFFSET = int(os.environ.get("SF_SEED_OFFSET", "0"))
BI_RESERVED = 4

REQUEST_FIELDS = ("kind", "entry", "line", "park", "park_for_bi", "core", "rsp_opcode",
                  "need_data", "mem_read_s3", "owner_snooped", "snp_targets", "bi_valid")
BI_FIELDS = ("bi_line", "bi_targets", "bi_owned", "bi_owner")


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed + 1000 * SEED_OFFSET)
        self.cfg = Config(BUILD)
        self.st = structs(self.cfg)
        self.model = SnoopFilterModel(self.cfg)
        self.cycle = 0
        self.accepted = {}
        self.expect_read = {}
        self.expect_s4 = {}
        self.parked = []
        self.free = deque(range(self.cfg.trk_entries - BI_RESERVED))
        self.release = None
        self.masks = [(1 << self.cfg.cores) - 1] * self.cfg.cores
        self.strict = 0
        self.hazard_rate = 0.1
        self.bi_rate = 0.8
        self.ecc_events = []
        self.read_cycles = []
        self.ecc_expected = False
        self.policy_events = 0
        self.counts = {"req": 0, "rel": 0, "replay": 0, "park": 0, "evict": 0, "read": 0}
        self.errors = []

    def fail(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    # RESET AND INIT
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("ing_pipe_req_valid", "ing_pipe_rel_valid", "trk_pipe_replay_valid",
                     "trk_pipe_credit", "trk_pipe_hazard_s3", "trk_pipe_bi_avail_s3",
                     "swp_pipe_init_valid", "ing_pipe_req", "ing_pipe_rel", "trk_pipe_replay",
                     "trk_pipe_alloc_entry", "swp_pipe_init_row", "dec_pipe_strict"):
            getattr(dut, name).value = 0
        self.drive_masks()
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        for row in range(self.cfg.rows):
            dut.swp_pipe_init_valid.value = 1
            dut.swp_pipe_init_row.value = row
            dut.ing_pipe_rel_valid.value = 1
            await ReadOnly()
            if int(dut.pipe_ing_rel_ready.value) or int(dut.pipe_ing_req_ready.value):
                self.fail("ready during init")
            await RisingEdge(dut.clk)
        dut.swp_pipe_init_valid.value = 0
        dut.ing_pipe_rel_valid.value = 0

    def drive_masks(self):
        word = 0
        for core in reversed(range(self.cfg.cores)):
            word = (word << self.cfg.cores) | self.masks[core]
        self.dut.dec_pipe_core_dmask.value = word
        self.dut.dec_pipe_strict.value = self.strict

    def set_domains(self, domain_of_core, strict):
        cores = self.cfg.cores
        self.masks = [sum(1 << c for c in range(cores) if domain_of_core[c] == domain_of_core[core])
                      for core in range(cores)]
        self.strict = strict
        self.drive_masks()

    # ONE CYCLE
    async def tick(self, release=None, request=None, replay=None, credit=True, hazard=None,
                   bi_avail=None):
        dut, st = self.dut, self.st

        # op in S3 now
        s3_op = self.accepted.get(self.cycle - 3)
        hazard_now = self.rng.random() < self.hazard_rate if hazard is None else hazard
        bi_now = self.rng.random() < self.bi_rate if bi_avail is None else bi_avail
        dut.trk_pipe_hazard_s3.value = int(hazard_now)
        dut.trk_pipe_bi_avail_s3.value = int(bi_now)
        if s3_op is not None:
            result = self.model.lookup(s3_op, hazard_now, bi_now)
            result["op"] = s3_op
            self.expect_read[self.cycle] = result["mem_read"]
            self.expect_s4[self.cycle + 1] = result

        # stage A offers
        if release is not None and self.release is None:
            self.release = release
        dut.ing_pipe_rel_valid.value = int(self.release is not None)
        if self.release is not None:
            dut.ing_pipe_rel.value = st["ing_rel"].pack(**self.release)
        dut.trk_pipe_replay_valid.value = int(replay is not None)
        if replay is not None:
            dut.trk_pipe_replay.value = st["replay"].pack(**replay)
        dut.ing_pipe_req_valid.value = int(request is not None)
        if request is not None:
            dut.ing_pipe_req.value = st["ing_req"].pack(**request)
        has_credit = credit and bool(self.free)
        dut.trk_pipe_credit.value = int(has_credit)
        dut.trk_pipe_alloc_entry.value = self.free[0] if self.free else 0

        await ReadOnly()
        self.check_outputs()

        # transfers
        op = None
        if self.release is not None and int(dut.pipe_ing_rel_ready.value):
            op = dict(kind=OP_REL, core=self.release["core"], id=self.release["id"],
                      line=self.release["line"], opcode=self.release["opcode"])
            self.release = None
            self.counts["rel"] += 1
        elif replay is not None and int(dut.pipe_trk_replay_ready.value):
            op = dict(kind=OP_REQ, **replay)
            self.parked.remove(replay)
            self.counts["replay"] += 1
        elif request is not None and int(dut.pipe_ing_req_ready.value):
            if not has_credit:
                self.fail("request taken without credit")
            op = dict(kind=OP_REQ, entry=self.free.popleft(), **request)
            self.counts["req"] += 1
            alloc = st["alloc"].unpack(int(dut.pipe_trk_alloc.value))
            if not int(dut.pipe_trk_alloc_valid.value) or alloc["entry"] != op["entry"]:
                self.fail(f"admission {alloc} for {op}")
        elif int(dut.pipe_trk_alloc_valid.value):
            self.fail("admission without a request transfer")
        if op is not None:
            op["domain_mask"] = self.masks[op["core"]]
            op["strict"] = self.strict
            self.accepted[self.cycle] = op

        await RisingEdge(dut.clk)
        self.cycle += 1

    def check_outputs(self):
        dut, st = self.dut, self.st

        # S3 read
        read = self.expect_read.pop(self.cycle, None)
        valid = int(dut.pipe_mem_rd_valid_s3.value)
        if valid != (read is not None):
            self.fail(f"S3 read valid {valid}, expected {read}")
        elif read is not None:
            self.counts["read"] += 1
            self.read_cycles.append(self.cycle)
            got = st["mem_rd"].unpack(int(dut.pipe_mem_rd_s3.value))
            if got != read:
                self.fail(f"S3 read {got}, expected {read}")

        # S4 update and RelComp
        result = self.expect_s4.pop(self.cycle, None)
        valid = int(dut.pipe_trk_update_valid_s4.value)
        relcomp = int(dut.pipe_rtr_relcomp_valid_s4.value)
        if valid != (result is not None):
            self.fail(f"update valid {valid}, expected {result}")
            return
        if result is None:
            if relcomp:
                self.fail("RelComp without a release")
            return
        got = st["update"].unpack(int(dut.pipe_trk_update_s4.value))
        want = result["update"]
        op = result["op"]
        if op["kind"] == OP_REL:
            fields = ("kind", "line", "park", "rel_core", "rel_hit")
            comp = st["relcomp"].unpack(int(dut.pipe_rtr_relcomp_s4.value))
            if not relcomp or comp != {"core": op["core"], "id": op["id"]}:
                self.fail(f"RelComp {relcomp} {comp} for {op}")
        elif want["park"]:
            fields = ("kind", "entry", "line", "park", "park_for_bi")
            self.parked.append({k: op[k] for k in ("entry", "core", "opcode", "id", "line")})
            self.counts["park"] += 1
        else:
            fields = REQUEST_FIELDS
            if want.get("owner_snooped"):
                fields += ("owner",)
            if want.get("snp_targets"):
                fields += ("snp_opcode",)
            if want.get("bi_valid"):
                fields += BI_FIELDS
                self.counts["evict"] += 1
            self.free.append(op["entry"])
        if op["kind"] == OP_REQ and relcomp:
            self.fail("RelComp for a request")
        for name in fields:
            if got[name] != want.get(name, 0):
                self.fail(f"update.{name} {got[name]:#x}, expected {want.get(name, 0):#x} for {op}")

        # policy error
        valid = int(dut.pipe_policy_err_valid.value)
        policy = result["policy"]
        if valid != (policy is not None):
            self.fail(f"policy error valid {valid}, expected {policy} for {op}")
        elif policy is not None:
            self.policy_events += 1
            event = st["err"].unpack(int(dut.pipe_policy_err.value))
            if (event["cls"], event["line"], event["core"]) != (policy, op["line"], op["core"]):
                self.fail(f"policy error {event}, expected class {policy} for {op}")

        # ECC errors are checked by the tests that inject them
        if int(dut.pipe_ecc_err_valid.value):
            self.ecc_events.append(st["err"].unpack(int(dut.pipe_ecc_err.value)))

    async def drain(self, cycles=6):
        for _ in range(cycles):
            await self.tick()

    # TRAFFIC
    def random_line(self, sets, tags):
        return self.cfg.line(self.rng.choice(tags), self.rng.choice(sets))

    def random_request(self, sets, tags):
        opcode = self.rng.choices([REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_RESERVED],
                                  [45, 35, 17, 3])[0]
        return dict(core=self.rng.randrange(self.cfg.cores), opcode=opcode,
                    id=self.rng.randrange(16), line=self.random_line(sets, tags))

    def random_release(self, sets, tags):
        return dict(core=self.rng.randrange(self.cfg.cores), opcode=self.rng.randrange(2),
                    id=self.rng.randrange(4), line=self.random_line(sets, tags))

    async def random_traffic(self, cycles, sets, tags, rel_rate=0.3, req_rate=0.8, replay_rate=0.4,
                             domain_changes=True):
        for n in range(cycles):
            if domain_changes and n % 97 == 0:
                domains = [self.rng.randrange(3) for _ in range(self.cfg.cores)]
                self.set_domains(domains, self.rng.randrange(2))
            release = self.random_release(sets, tags) if self.rng.random() < rel_rate else None
            request = self.random_request(sets, tags) if self.rng.random() < req_rate else None
            replay = None
            if self.parked and self.rng.random() < replay_rate:
                replay = self.rng.choice(self.parked)
            await self.tick(release=release, request=request, replay=replay,
                            credit=self.rng.random() < 0.9)
        await self.drain()

    def finish(self):
        self.dut._log.info(f"{self.counts}, policy errors {self.policy_events}")
        if not self.ecc_expected and self.ecc_events:
            self.fail(f"unexpected ECC events {self.ecc_events}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def pick_sets(cfg, count):
    return sorted({0, 1, cfg.sets - 1, cfg.sets // 2 + 1} | set(range(min(count, cfg.sets))))[:count]


@cocotb.test()
async def test_random_collisions(dut):
    """Random requests, releases and replays on a few sets, with parks and evictions."""
    bench = Bench(dut, seed=1)
    await bench.start()
    await bench.random_traffic(4000, sets=pick_sets(bench.cfg, 3), tags=list(range(24)))
    bench.finish()


@cocotb.test()
async def test_random_wide(dut):
    """Random traffic over more sets with few parks, mostly fills and evictions."""
    bench = Bench(dut, seed=2)
    bench.hazard_rate = 0.02
    bench.bi_rate = 0.95
    await bench.start()
    await bench.random_traffic(4000, sets=pick_sets(bench.cfg, 8), tags=list(range(40)),
                               rel_rate=0.2)
    bench.finish()


@cocotb.test()
async def test_back_to_back_same_set(dut):
    """Misses, hits and releases to one set on consecutive cycles, each distance 1 to 4 apart."""
    bench = Bench(dut, seed=3)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    for gap in range(4):
        for n in range(40):
            line = cfg.line(n % 20, 2)
            request = dict(core=n % cfg.cores, opcode=REQ_READ_UNIQUE if n % 3 else REQ_READ_SHARED,
                           id=n % 16, line=line)
            await bench.tick(request=request)
            if n % 5 == 4:
                await bench.tick(release=dict(core=(n - 1) % cfg.cores, opcode=1, id=0,
                                              line=cfg.line((n - 1) % 20, 2)))
            for _ in range(gap):
                await bench.tick()
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_read_latency(dut):
    """A miss taken by stage A in cycle 1 issues its memory read in cycle 4."""
    bench = Bench(dut, seed=4)
    bench.hazard_rate = 0.0
    await bench.start()
    request = dict(core=1, opcode=REQ_READ_SHARED, id=3, line=bench.cfg.line(5, 1))
    start = bench.cycle
    await bench.tick(request=request)
    await bench.drain()
    assert bench.read_cycles == [start + 3], f"reads in {bench.read_cycles}, stage A in {start}"
    bench.finish()


@cocotb.test()
async def test_domains(dut):
    """Two domains, strict and not, with protocol errors mixed in."""
    bench = Bench(dut, seed=5)
    bench.hazard_rate = 0.05
    await bench.start()
    cores = bench.cfg.cores
    for strict in (0, 1, 0):
        bench.set_domains([core % 2 for core in range(cores)], strict)
        await bench.random_traffic(600, sets=[0, 1], tags=list(range(6)), domain_changes=False)
    assert bench.policy_events > 0
    bench.finish()


def tag_row_read(dut, cfg, sub, row):
    ram = dut.u_tag_array.g_sub[sub].u_ram
    width = WAYS * cfg.codeword_w
    if hasattr(ram, "g_macro"):
        word, cols = 0, (width + 63) // 64
        for col in reversed(range(cols)):
            macro = ram.g_macro.g_row[row >> 7].g_col[col].u_macro
            word = (word << 64) | int(macro.mem_q[row & 127].value)
        return word & ((1 << width) - 1)
    return int(ram.g_flops.mem_q[row].value)


def tag_row_write(dut, cfg, sub, row, word):
    ram = dut.u_tag_array.g_sub[sub].u_ram
    width = WAYS * cfg.codeword_w
    if hasattr(ram, "g_macro"):
        cols = (width + 63) // 64
        for col in range(cols):
            macro = ram.g_macro.g_row[row >> 7].g_col[col].u_macro
            macro.mem_q[row & 127].value = (word >> (64 * col)) & ((1 << 64) - 1)
    else:
        ram.g_flops.mem_q[row].value = word


@cocotb.test()
async def test_ecc(dut):
    """Single-bit errors are corrected and scrubbed, double-bit errors drop the way."""
    bench = Bench(dut, seed=6)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    cfg = bench.cfg
    set_index = 3 % cfg.sets
    sub, row = set_index & 1, set_index >> 1
    lines = [cfg.line(tag, set_index) for tag in range(3)]
    for n, line in enumerate(lines):
        await bench.tick(request=dict(core=n, opcode=REQ_READ_SHARED, id=0, line=line))
    await bench.drain()

    def codeword(word, way):
        return (word >> (way * cfg.codeword_w)) & ((1 << cfg.codeword_w) - 1)

    word = tag_row_read(dut, cfg, sub, row)
    for way in range(3):
        data, status, _ = secded_check(codeword(word, way), cfg.entry_w)
        assert status == "ok" and data == bench.model.state(set_index).ways[way].pack(cfg)
    assert secded_encode(0, cfg.entry_w) == 0

    # one flipped bit in way 1, two in way 2
    flipped = word ^ (1 << (cfg.codeword_w + 5)) ^ (3 << (2 * cfg.codeword_w + 7))
    tag_row_write(dut, cfg, sub, row, flipped)
    want_syndrome = [secded_check(codeword(flipped, way), cfg.entry_w)[2] for way in range(3)]
    bench.model.state(set_index).ways[2] = bench.model.state(set_index).ways[2].__class__()
    await bench.tick(request=dict(core=3 % cfg.cores, opcode=REQ_READ_SHARED, id=1, line=lines[1]))
    await bench.drain()
    assert len(bench.ecc_events) == 1, bench.ecc_events
    event = bench.ecc_events[0]
    assert event["cls"] == ERR_ECC_UNCORRECTED and event["way"] == 2, event
    assert event["syndrome"] == want_syndrome[2], event
    assert (event["line"] >> 1) & (cfg.sets - 1) == set_index

    # the corrected way was scrubbed and the dropped way written back invalid
    word = tag_row_read(dut, cfg, sub, row)
    assert secded_check(codeword(word, 1), cfg.entry_w)[1] == "ok"
    assert codeword(word, 2) == 0
    assert codeword(word, 1) & ((1 << cfg.entry_w) - 1) == bench.model.state(set_index).ways[1].pack(cfg)

    # a lone corrected error is logged as such
    tag_row_write(dut, cfg, sub, row, word ^ (1 << 4))
    want = secded_check(codeword(word ^ (1 << 4), 0), cfg.entry_w)[2]
    await bench.tick(release=dict(core=2 % cfg.cores, opcode=1, id=0, line=cfg.line(9, set_index)))
    await bench.drain()
    event = bench.ecc_events[-1]
    assert len(bench.ecc_events) == 2 and event["cls"] == ERR_ECC_CORRECTED, bench.ecc_events
    assert event["way"] == 0 and event["syndrome"] == want, event
    assert secded_check(codeword(tag_row_read(dut, cfg, sub, row), 0), cfg.entry_w)[1] == "ok"
    bench.finish()


@cocotb.test()
async def test_full_set_replacement(dut):
    """A set whose ways all have sharers evicts from the older half, never the line just filled."""
    bench = Bench(dut, seed=7)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    for tag in range(WAYS):
        for core in range(1 + tag % 3):
            await bench.tick(request=dict(core=core % cfg.cores, opcode=REQ_READ_SHARED, id=0,
                                          line=cfg.line(tag, 6 % cfg.sets)))
    for tag in range(WAYS, WAYS + 30):
        await bench.tick(request=dict(core=tag % cfg.cores, opcode=REQ_READ_UNIQUE, id=1,
                                      line=cfg.line(tag, 6 % cfg.sets)))
        await bench.tick(bi_avail=bench.rng.random() < 0.7)
    await bench.drain()
    assert bench.counts["evict"] > 10
    bench.finish()



@cocotb.test()
async def test_ecc_every_bit(dut):
    """A single flipped bit anywhere in a codeword is corrected, logged with its syndrome and scrubbed."""
    bench = Bench(dut, seed=8)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    cfg = bench.cfg
    set_index = 5 % cfg.sets
    sub, row, way = set_index & 1, set_index >> 1, 3
    for tag in range(way + 1):
        await bench.tick(request=dict(core=tag % cfg.cores, opcode=REQ_READ_UNIQUE, id=0,
                                      line=cfg.line(tag, set_index)))
    await bench.drain()
    clean = tag_row_read(dut, cfg, sub, row)
    for bit in range(cfg.codeword_w):
        flipped = clean ^ (1 << (way * cfg.codeword_w + bit))
        tag_row_write(dut, cfg, sub, row, flipped)
        codeword = (flipped >> (way * cfg.codeword_w)) & ((1 << cfg.codeword_w) - 1)
        _, status, syndrome = secded_check(codeword, cfg.entry_w)
        assert status == "corrected"
        events = len(bench.ecc_events)
        await bench.tick(release=dict(core=0, opcode=1, id=bit % 4, line=cfg.line(77, set_index)))
        await bench.drain()
        assert len(bench.ecc_events) == events + 1, f"bit {bit}: {bench.ecc_events[events:]}"
        event = bench.ecc_events[-1]
        assert event["cls"] == ERR_ECC_CORRECTED and event["way"] == way, f"bit {bit}: {event}"
        assert event["syndrome"] == syndrome, f"bit {bit}: {event}"
        assert tag_row_read(dut, cfg, sub, row) == clean, f"bit {bit} not scrubbed"
    bench.finish()
