import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_CORES = 16
TRK_W = 6
TRK_ENTRIES = 64
LINE_W = 34
BEAT_W = 256
SNP_W = 1 + 7 + LINE_W
SRSP_W = 3 + 1 + 7 + 1 + BEAT_W
BANK = 0

SNP_SHARED, SNP_INVALID = 0, 1
NO_COPY, SHARED, DATA_SHARED, DATA_INVALID, RELEASE_PENDING = range(5)


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def pack_start(entry, is_bi, line, opcode, targets, owner_snooped, owner, want_data, llc_keep=0):
    value = (entry << 1) | is_bi
    value = (value << LINE_W) | line
    value = (value << 1) | opcode
    value = (value << NUM_CORES) | targets
    value = (value << 1) | owner_snooped
    value = (value << 4) | owner
    value = (value << 1) | want_data
    return (value << 1) | llc_keep


def pack_ing_srsp(core, kind, dirty, tag, last, data):
    srsp = ((((kind << 1 | dirty) << 7 | tag) << 1 | last) << BEAT_W) | data
    return (core << SRSP_W) | srsp


class Bench:
    """Tracker, SNP ports, snoop answers and writeback buffer around one snoop engine."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.snp_ready_rate = 1.0
        self.wb_ready_rate = 1.0
        self.start_now = None
        self.relseen_now = [None, None]  # (entries, core) per lane
        self.answers = []  # beats to send: (core, kind, dirty, tag, last, data)
        self.snoops = []  # (cycle, core, opcode, entry, line)
        self.wb = []  # (cycle, line, last, data, entry, llc_keep)
        self.ldb = []  # (cycle, entry, beat, data)
        self.done = []  # (cycle, entry, data_in_slot, dirty)
        self.errors = []
        self.cycle = 0
        self.auto_answer = None  # function(core, entry) -> list of beats, or None

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        for name in ["trk_snp_alloc_valid", "trk_snp_alloc_entry", "trk_snp_start_valid", "trk_snp_start",
                     "trk_snp_relseen_valid", "trk_snp_relseen_entries", "trk_snp_relseen_core",
                     "rtr_snp_snp_ready", "ing_snp_srsp_valid", "ing_snp_srsp", "mem_snp_wb_ready"]:
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def start(self, entry, is_bi, line, opcode, targets, owner_snooped=0, owner=0, want_data=0,
              llc_keep=0):
        self.start_now = (entry, is_bi, line, opcode, targets, owner_snooped, owner, want_data,
                          llc_keep)

    async def step(self):
        dut = self.dut
        if self.start_now is not None:
            dut.trk_snp_alloc_valid.value = 1
            dut.trk_snp_alloc_entry.value = self.start_now[0]
            dut.trk_snp_start_valid.value = 1
            dut.trk_snp_start.value = pack_start(*self.start_now)
        else:
            dut.trk_snp_alloc_valid.value = 0
            dut.trk_snp_start_valid.value = 0
        valid = 0
        entries = 0
        cores = 0
        for lane, item in enumerate(self.relseen_now):
            if item is not None:
                valid |= 1 << lane
                for entry in item[0]:
                    entries |= 1 << (lane * TRK_ENTRIES + entry)
                cores |= item[1] << (lane * 4)
        dut.trk_snp_relseen_valid.value = valid
        dut.trk_snp_relseen_entries.value = entries
        dut.trk_snp_relseen_core.value = cores
        snp_ready = 0
        for c in range(NUM_CORES):
            if self.rng.random() < self.snp_ready_rate:
                snp_ready |= 1 << c
        dut.rtr_snp_snp_ready.value = snp_ready
        if self.answers:
            dut.ing_snp_srsp_valid.value = 1
            dut.ing_snp_srsp.value = pack_ing_srsp(*self.answers[0])
        else:
            dut.ing_snp_srsp_valid.value = 0
        wb_ready = 1 if self.rng.random() < self.wb_ready_rate else 0
        dut.mem_snp_wb_ready.value = wb_ready

        await ReadOnly()
        snp_valid = int(dut.snp_rtr_snp_valid.value)
        snp = int(dut.snp_rtr_snp.value)
        new_snoops = []
        for c in range(NUM_CORES):
            if (snp_valid >> c) & 1 and (snp_ready >> c) & 1:
                message = field(snp, c * SNP_W, SNP_W)
                tag = field(message, LINE_W, 7)
                if tag >> TRK_W != BANK:
                    self.errors.append(f"snoop tagged with bank {tag >> TRK_W}")
                item = (self.cycle, c, message >> (SNP_W - 1), tag & (TRK_ENTRIES - 1), field(message, 0, LINE_W))
                self.snoops.append(item)
                new_snoops.append(item)
        if self.answers and int(dut.snp_ing_srsp_ready.value):
            self.answers.pop(0)
        if int(dut.snp_mem_wb_valid.value) and wb_ready:
            beat = int(dut.snp_mem_wb.value)
            self.wb.append((self.cycle, beat >> (BEAT_W + 2 + TRK_W), field(beat, BEAT_W, 1),
                            field(beat, 0, BEAT_W), field(beat, BEAT_W + 2, TRK_W),
                            field(beat, BEAT_W + 1, 1)))
        if int(dut.snp_mem_ldb_valid.value):
            write = int(dut.snp_mem_ldb.value)
            self.ldb.append((self.cycle, write >> (BEAT_W + 1), field(write, BEAT_W, 1), field(write, 0, BEAT_W)))
        if int(dut.snp_trk_done_valid.value):
            done = int(dut.snp_trk_done.value)
            self.done.append((self.cycle, done >> 2, (done >> 1) & 1, done & 1))
        if int(dut.snp_err_valid.value):
            self.errors.append(f"cycle {self.cycle}: unexpected answer logged")
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.start_now = None
        self.relseen_now = [None, None]
        if self.auto_answer is not None:
            for _, core, _, entry, _ in new_snoops:
                self.answers.extend(self.auto_answer(core, entry))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()


def answer(core, entry, kind, dirty=0, data=0):
    tag = (BANK << TRK_W) | entry
    if kind in (DATA_SHARED, DATA_INVALID):
        return [(core, kind, dirty, tag, 0, data), (core, kind, dirty, tag, 1, data + 1)]
    return [(core, kind, 0, tag, 1, 0)]


@cocotb.test()
async def sweep_bi_with_snp_shared(dut):
    """A clean sweep's BI snoops its owner with SnpShared. Dirty data goes to the writeback buffer
    only, and the done report waits until both beats have left the engine under backpressure."""
    bench = Bench(dut, 1)
    await bench.reset()
    line = 0x2_3456_7890 >> 6
    bench.start(5, 1, line, SNP_SHARED, (1 << 2) | (1 << 9), owner_snooped=1, owner=2, want_data=1)
    bench.auto_answer = lambda core, entry: (answer(core, entry, DATA_SHARED, 1, 0x500) if core == 2 else
                                             answer(core, entry, SHARED))
    bench.wb_ready_rate = 0.0
    await bench.run(30)
    assert sorted((s[1], s[2], s[3], s[4]) for s in bench.snoops) == \
        [(2, SNP_SHARED, 5, line), (9, SNP_SHARED, 5, line)], bench.snoops
    assert not bench.done, "done reported while the dirty beats wait for the writeback buffer"
    bench.wb_ready_rate = 1.0
    await bench.run(20)
    assert [(w[1], w[2], w[3]) for w in bench.wb] == [(line, 0, 0x500), (line, 1, 0x501)], bench.wb
    assert [(d[1], d[2], d[3]) for d in bench.done] == [(5, 0, 1)], bench.done
    assert bench.done[0][0] > bench.wb[-1][0], "done before the last dirty beat left"
    assert not bench.ldb, "a BI wrote the line-data buffer"
    assert not bench.errors, bench.errors


@cocotb.test()
async def release_seen_on_both_lanes(dut):
    """Two release notifications in one cycle, one per lane, both count. An owner that answers
    release pending after its release was seen needs no wait; one whose release comes later waits
    for that notification, here on the second lane."""
    bench = Bench(dut, 2)
    await bench.reset()
    bench.auto_answer = lambda core, entry: answer(core, entry, RELEASE_PENDING)
    bench.start(10, 0, 0x100, SNP_INVALID, 1 << 3, owner_snooped=1, owner=3)
    await bench.step()
    bench.start(11, 0, 0x102, SNP_INVALID, 1 << 4, owner_snooped=1, owner=4)
    await bench.step()
    bench.start(12, 0, 0x104, SNP_INVALID, 1 << 5, owner_snooped=1, owner=5)
    bench.relseen_now = [([10], 3), ([11, 40], 4)]
    await bench.run(30)
    assert sorted(d[1] for d in bench.done) == [10, 11], f"done {bench.done}"
    bench.relseen_now = [None, ([12], 5)]
    await bench.run(10)
    assert sorted(d[1] for d in bench.done) == [10, 11, 12], f"done {bench.done}"
    assert not bench.errors, bench.errors


@cocotb.test()
async def random_snoops_and_answers(dut):
    """Random starts, targets and answers with SNP, snoop-answer and writeback backpressure. Each
    target gets one snoop, every answer counts once, dirty lines reach the writeback buffer whole,
    data reaches the line-data buffer for requests, and done follows all of it."""
    bench = Bench(dut, 3)
    await bench.reset()
    rng = bench.rng
    bench.snp_ready_rate = 0.6
    bench.wb_ready_rate = 0.5
    live = {}  # entry -> dict
    expected_done = {}
    plan = {}  # (entry, core) -> answer kind and dirty

    def respond(core, entry):
        kind, dirty = plan[(entry, core)]
        return answer(core, entry, kind, dirty, (entry << 20) | (core << 12))

    bench.auto_answer = respond
    started = 0
    for cycle in range(4000):
        free = [e for e in range(TRK_ENTRIES) if e not in live]
        if cycle < 3500 and free and rng.random() < 0.1:
            entry = rng.choice(free)
            targets = rng.getrandbits(NUM_CORES) & rng.getrandbits(NUM_CORES) or 1
            is_bi = rng.random() < 0.3
            opcode = rng.randrange(2)
            cores = [c for c in range(NUM_CORES) if (targets >> c) & 1]
            owner = rng.choice(cores)
            for c in cores:
                kind = rng.choice([NO_COPY, SHARED, DATA_SHARED, DATA_INVALID]) if c == owner else \
                    rng.choice([NO_COPY, SHARED])
                plan[(entry, c)] = (kind, int(kind in (DATA_SHARED, DATA_INVALID) and rng.random() < 0.5))
            line = rng.getrandbits(LINE_W) & ~1
            keep = rng.getrandbits(1)
            bench.start(entry, int(is_bi), line, opcode, targets, owner_snooped=1, owner=owner,
                        want_data=int(not is_bi), llc_keep=keep)
            live[entry] = {"line": line, "cores": cores, "is_bi": is_bi, "opcode": opcode,
                           "keep": keep}
            started += 1
        done_before = len(bench.done)
        await bench.step()
        for _, entry, in_slot, dirty in bench.done[done_before:]:
            if entry not in live:
                bench.errors.append(f"done for idle entry {entry}")
                continue
            info = live.pop(entry)
            data = [plan[(entry, c)] for c in info["cores"] if plan[(entry, c)][0] in (DATA_SHARED, DATA_INVALID)]
            want_dirty = any(d for _, d in data)
            if dirty != want_dirty:
                bench.errors.append(f"entry {entry}: dirty {dirty}, expected {want_dirty}")
            if in_slot != (bool(data) and not info["is_bi"]):
                bench.errors.append(f"entry {entry}: data_in_slot {in_slot}")
            sent = sorted(s[1] for s in bench.snoops if s[3] == entry and s[0] >= info.get("since", 0))
            info_snoops = [s for s in bench.snoops if s[3] == entry]
            bench.snoops = [s for s in bench.snoops if s[3] != entry]
            if sorted(s[1] for s in info_snoops) != info["cores"]:
                bench.errors.append(f"entry {entry}: snoops to {sent}, targets {info['cores']}")
            if any(s[2] != info["opcode"] or s[4] != info["line"] for s in info_snoops):
                bench.errors.append(f"entry {entry}: snoop opcode or line wrong")
            lines = [w for w in bench.wb if w[1] == info["line"]]
            if len(lines) != 2 * sum(d for _, d in data):
                bench.errors.append(f"entry {entry}: {len(lines)} writeback beats")
            # dirty beats name their entry and whether the slice keeps them
            if any(w[4] != entry or w[5] != info["keep"] for w in lines):
                bench.errors.append(f"entry {entry}: writeback beats with a wrong entry or keep flag")
    assert started > 200, f"only {started} entries started"
    assert not live, f"{len(live)} entries never reported done"
    wb_lines = len(bench.wb) // 2
    assert wb_lines > 20, f"only {wb_lines} dirty lines"
    assert len(bench.ldb) > 20
    for first, second in zip(bench.wb[0::2], bench.wb[1::2]):
        assert first[2] == 0 and second[2] == 1 and first[1] == second[1], "writeback beats split"
    assert not bench.errors, bench.errors[:5]
