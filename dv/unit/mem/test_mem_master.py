import itertools
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, ClockCycles
from cocotbext.axi import AxiBus, AxiRam

TRK_ENTRIES = int(os.environ.get("RWZ_TRK_ENTRIES", "64"))
PIECE_W = 4
STRB_W = 32
MEMORY_LATENCY = 80
LINE_W = 34
BEAT_W = 256
BEAT_MASK = (1 << BEAT_W) - 1
RAM_SIZE = 1 << 20
AXI_RESP_OKAY = 0
SEED_OFFSET = int(os.environ.get("RWZ_SEED_OFFSET", "0"))


def pack_rd(entry, line, byp=0, piece=0):
    return (((entry << 1 | byp) << PIECE_W | piece) << LINE_W) | line


def pack_byp_wb(entry, piece, line, last, strb, data):
    value = (entry << PIECE_W) | piece
    value = (value << LINE_W) | line
    value = (value << 1) | last
    value = (value << STRB_W) | strb
    return (value << BEAT_W) | data


def unpack_byp_r(value):
    """piece, beat, err and data of a bypass R beat"""
    data = value & BEAT_MASK
    value >>= BEAT_W
    return {"piece": value >> 2, "beat": (value >> 1) & 1, "err": value & 1, "data": data}


def strobe_mask(strb):
    """bit mask of the bytes that a 32-bit strobe selects"""
    mask = 0
    for byte in range(STRB_W):
        if (strb >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def pack_wb(line, last, data):
    return (line << (BEAT_W + 1)) | (last << BEAT_W) | data


def pack_ldb_wr(entry, beat, data):
    return (entry << (BEAT_W + 1)) | (beat << BEAT_W) | data


def ldb_beat(line_data, beat):
    """One beat of a line read from the line-data buffer, beat 0 in the low half."""
    return (int(line_data) >> (beat * BEAT_W)) & BEAT_MASK


class MemoryModel:
    """Line contents in write arrival order. A read sees the writes that arrived before it and none after."""

    def __init__(self):
        self.lines = {}

    def write(self, line, beats, strobes=None):
        if strobes is None:
            self.lines[line] = list(beats)
            return
        old = self.read(line)
        new = []
        for beat in range(2):
            mask = strobe_mask(strobes[beat])
            new.append((old[beat] & ~mask) | (beats[beat] & mask))
        self.lines[line] = new

    def read(self, line):
        return list(self.lines.get(line, [0, 0]))


class Writer:
    """One writeback-buffer writer: two beats per line, valid held until ready."""

    def __init__(self, name, valid, payload, ready, bypass=False):
        self.bypass = bypass
        self.strobes = None
        self.entry = 0
        self.piece = 0
        self.name = name
        self.valid = valid
        self.payload = payload
        self.ready = ready
        self.line = None
        self.beats = None
        self.beat = 0
        self.gap = 0
        self.count = 0

    @property
    def busy(self):
        return self.line is not None


class Env:
    def __init__(self, dut, seed, rate_s3=0.2, rate_trk=0.2, rate_wb=0.15, rate_snp=0.05, line_pool=24,
                 rate_byp_rd=0.05):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rate_s3 = rate_s3
        self.rate_trk = rate_trk
        self.rate_wb = rate_wb
        self.rate_snp = rate_snp
        self.lines = [self.rng.randrange(0, RAM_SIZE // 64) for _ in range(line_pool)]
        self.model = MemoryModel()
        self.free = set(range(TRK_ENTRIES))
        self.read_line = {}  # entry -> line, from arrival to done
        self.expected = {}  # entry -> two beats
        self.checks = []  # (entry, beat) router reads to issue
        self.rtr_pending = None  # (entry, beat) read in the previous cycle
        self.rtr_beats = {}
        self.snp_slot = None  # (entry, beats, beat)
        self.trk = None  # (entry, line) being offered
        self.s3_now = None
        self.writers = [
            Writer("ing", dut.ing_mem_wb_valid, dut.ing_mem_wb, dut.mem_ing_wb_ready),
            Writer("snp", dut.snp_mem_wb_valid, dut.snp_mem_wb, dut.mem_snp_wb_ready),
            Writer("byp", dut.byp_mem_wb_valid, dut.byp_mem_wb, dut.mem_byp_wb_ready, bypass=True),
        ]
        self.rate_byp_rd = rate_byp_rd
        self.byp_expected = {}  # piece -> (entry, two beats), bypass read
        self.byp_beats = {}  # piece -> beats seen
        self.byp_free = set(range(16))
        self.byp_wr_pending = {}  # piece -> True, bypass write waiting for its B
        self.byp_done_due = []  # entries whose done is due
        self.byp_wr_piece = 0
        self.byp_reads = 0
        self.byp_read_entry = {}  # entry -> piece
        self.reads_done = 0
        self.reads_issued = 0
        self.errors = []
        self.stop_new = False
        self.stats = {"wb_full": 0, "read_waits_write": 0, "ldb_port_clash": 0, "writer_stalled": 0,
                      "w_ahead_of_aw": 0}
        self.w_lines = 0
        self.aw_count = 0

    def lines_read_pending(self):
        lines = set(self.read_line.values())
        if self.s3_now is not None:
            lines.add(self.s3_now[1])
        if self.trk is not None:
            lines.add(self.trk[1])
        return lines

    def idle(self):
        return (not self.read_line and self.trk is None and not any(w.busy for w in self.writers)
                and self.snp_slot is None and not self.checks and self.rtr_pending is None
                and not self.byp_expected and not self.byp_wr_pending)

    def collect_stats(self):
        dut = self.dut
        stats = self.stats
        if int(dut.u_wb_buf.slot_valid_q.value) == (1 << 64) - 1:
            stats["wb_full"] += 1
        if int(dut.u_rd_queue.dep_valid_q.value) & int(dut.u_rd_queue.queued_q.value):
            stats["read_waits_write"] += 1
        if int(dut.u_line_buf.r_clash.value):
            stats["ldb_port_clash"] += 1
        for w in self.writers:
            if int(w.valid.value) and not int(w.ready.value):
                stats["writer_stalled"] += 1
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
            self.aw_count += 1
        if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) and int(dut.m_axi_wlast.value):
            self.w_lines += 1
        if self.w_lines > self.aw_count:
            stats["w_ahead_of_aw"] += 1

    def drive(self):
        """Choose this cycle's inputs. Called at the falling edge."""
        dut = self.dut
        rng = self.rng

        # S3 read, always accepted
        dut.pipe_mem_rd_valid_s3.value = 0
        self.s3_now = None
        if not self.stop_new and rng.random() < self.rate_s3:
            choices = sorted(self.free)
            lines = [ln for ln in self.lines if ln not in self.lines_read_pending()]
            if choices and lines:
                entry = rng.choice(choices)
                line = rng.choice(lines)
                self.free.discard(entry)
                piece = None
                if self.byp_free and rng.random() < self.rate_byp_rd / max(self.rate_s3, 1e-3):
                    piece = rng.choice(sorted(self.byp_free))
                    self.byp_free.discard(piece)
                dut.pipe_mem_rd_s3.value = pack_rd(entry, line, piece is not None, piece or 0)
                dut.pipe_mem_rd_valid_s3.value = 1
                self.s3_now = (entry, line, piece)
            else:
                self.s3_now = None
        else:
            self.s3_now = None

        # tracker read, held until ready
        if self.trk is None and not self.stop_new and rng.random() < self.rate_trk:
            lines = [ln for ln in self.lines if ln not in self.lines_read_pending()]
            if self.free and lines:
                entry = rng.choice(sorted(self.free))
                self.free.discard(entry)
                self.trk = (entry, rng.choice(lines))
        if self.trk is not None:
            dut.trk_mem_rd.value = pack_rd(*self.trk)
            dut.trk_mem_rd_valid.value = 1
        else:
            dut.trk_mem_rd_valid.value = 0

        # writeback writers, two beats each
        for w in self.writers:
            full = w.bypass and len(self.byp_wr_pending) >= 16
            if not w.busy and not self.stop_new and not full and rng.random() < self.rate_wb:
                w.line = rng.choice(self.lines)
                w.beats = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
                w.beat = 0
                w.gap = 0
                if w.bypass:
                    w.strobes = [rng.choice([0, (1 << STRB_W) - 1, rng.getrandbits(STRB_W)]) for _ in range(2)]
                    w.entry = rng.randrange(TRK_ENTRIES)
                    while self.byp_wr_piece in self.byp_wr_pending:
                        self.byp_wr_piece = (self.byp_wr_piece + 1) % 16
                    w.piece = self.byp_wr_piece
                    self.byp_wr_pending[w.piece] = True
            if w.busy and w.gap == 0:
                w.valid.value = 1
                if w.bypass:
                    w.payload.value = pack_byp_wb(w.entry, w.piece, w.line, w.beat, w.strobes[w.beat],
                                                  w.beats[w.beat])
                else:
                    w.payload.value = pack_wb(w.line, w.beat, w.beats[w.beat])
            else:
                w.valid.value = 0
                if w.gap:
                    w.gap -= 1

        # snoop data into a free slot, two beats
        dut.snp_mem_ldb_valid.value = 0
        if self.snp_slot is None and not self.stop_new and self.free and rng.random() < self.rate_snp:
            entry = rng.choice(sorted(self.free))
            self.free.discard(entry)
            self.snp_slot = [entry, [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)], 0]
        if self.snp_slot is not None:
            entry, beats, beat = self.snp_slot
            dut.snp_mem_ldb.value = pack_ldb_wr(entry, beat, beats[beat])
            dut.snp_mem_ldb_valid.value = 1

        # router read of a filled slot
        dut.rtr_mem_ldb_rd_valid.value = 0
        self.rtr_now = None
        if self.checks:
            entry, beat = self.checks.pop(0)
            dut.rtr_mem_ldb_rd_entry.value = entry
            dut.rtr_mem_ldb_rd_valid.value = 1
            self.rtr_now = (entry, beat)

    def sample(self):
        """Record this cycle's transfers. Called in the read-only phase before the rising edge."""
        dut = self.dut
        self.collect_stats()

        # router data for the read of the previous cycle
        if self.rtr_pending is not None:
            entry, beat = self.rtr_pending
            got = ldb_beat(dut.mem_rtr_ldb_rdata.value, beat)
            want = self.expected[entry][beat]
            if got != want:
                self.errors.append(f"slot {entry} beat {beat}: got {got:#x} want {want:#x}")
            if beat == 1:
                del self.expected[entry]
                self.free.add(entry)
        self.rtr_pending = self.rtr_now

        # bypass beats, the last one in the cycle of its completion
        if int(dut.mem_byp_r_valid.value):
            beat = unpack_byp_r(int(dut.mem_byp_r.value))
            if beat["piece"] not in self.byp_expected:
                self.errors.append(f"bypass R beat for idle piece {beat['piece']}")
            else:
                self.byp_beats.setdefault(beat["piece"], []).append(beat)

        # completions
        if int(dut.mem_trk_rd_done_valid.value):
            done = int(dut.mem_trk_rd_done.value)
            entry, err = done >> 1, done & 1
            if entry not in self.read_line:
                self.errors.append(f"done for entry {entry} with no read")
            else:
                del self.read_line[entry]
                if err:
                    self.errors.append(f"error flag on entry {entry}")
                if entry in self.byp_read_entry:
                    piece = self.byp_read_entry.pop(entry)
                    beats = self.byp_beats.pop(piece, [])
                    want_entry, want = self.byp_expected.pop(piece)
                    if [b["beat"] for b in beats] != [0, 1]:
                        self.errors.append(f"bypass piece {piece}: beats {beats}")
                    elif [b["data"] for b in beats] != want:
                        self.errors.append(f"bypass piece {piece} line data differs")
                    self.byp_free.add(piece)
                    self.free.add(entry)
                else:
                    self.checks += [(entry, 0), (entry, 1)]
                self.reads_done += 1
        if int(dut.mem_err_valid.value):
            self.errors.append("unexpected memory error event")
        if int(dut.mem_trk_byp_wr_done_valid.value):
            entry = int(dut.mem_trk_byp_wr_done_entry.value)
            if not self.byp_done_due or self.byp_done_due[0] != entry:
                self.errors.append(f"bypass done for entry {entry}, due {self.byp_done_due}")
            else:
                self.byp_done_due.pop(0)
        if int(dut.mem_byp_b_valid.value):
            b = int(dut.mem_byp_b.value)
            piece, err = b >> 1, b & 1
            if piece not in self.byp_wr_pending or err:
                self.errors.append(f"bypass B for piece {piece} err {err}")
            self.byp_wr_pending.pop(piece, None)

        # read arrivals see the writes that arrived in earlier cycles
        if self.s3_now is not None:
            entry, line, piece = self.s3_now
            self.read_line[entry] = line
            if piece is None:
                self.expected[entry] = self.model.read(line)
            else:
                self.byp_expected[piece] = (entry, self.model.read(line))
                self.byp_read_entry[entry] = piece
                self.byp_reads += 1
            self.reads_issued += 1
        if self.trk is not None and int(dut.mem_trk_rd_ready.value):
            entry, line = self.trk
            self.read_line[entry] = line
            self.expected[entry] = self.model.read(line)
            self.reads_issued += 1
            self.trk = None

        # writer beats
        for w in self.writers:
            if w.busy and int(w.valid.value) and int(w.ready.value):
                if w.beat == 0:
                    self.model.write(w.line, w.beats, w.strobes if w.bypass else None)
                    w.beat = 1
                    w.gap = self.rng.choice([0, 0, 0, 1, 3])
                else:
                    if w.bypass:
                        self.byp_done_due.append(w.entry)
                    w.line = None
                    w.count += 1

        # snoop slot beats
        if self.snp_slot is not None:
            entry, beats, beat = self.snp_slot
            if beat == 1:
                self.expected[entry] = beats
                self.checks += [(entry, 0), (entry, 1)]
                self.snp_slot = None
            else:
                self.snp_slot[2] = 1


def random_pause(rng, busy):
    while True:
        yield 1 if rng.random() < busy else 0


async def setup(dut, seed, busy=0.0, long_stalls=False, ram=True):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for sig in (dut.pipe_mem_rd_valid_s3, dut.trk_mem_rd_valid, dut.ing_mem_wb_valid, dut.snp_mem_wb_valid,
                dut.byp_mem_wb_valid, dut.snp_mem_ldb_valid, dut.rtr_mem_ldb_rd_valid):
        sig.value = 0
    for sig in (dut.pipe_mem_rd_s3, dut.trk_mem_rd, dut.ing_mem_wb, dut.snp_mem_wb, dut.byp_mem_wb, dut.snp_mem_ldb,
                dut.rtr_mem_ldb_rd_entry):
        sig.value = 0
    dut.rst_n.value = 0
    if not ram:
        for sig in (dut.m_axi_arready, dut.m_axi_awready, dut.m_axi_wready, dut.m_axi_rvalid, dut.m_axi_bvalid,
                    dut.m_axi_rid, dut.m_axi_rdata, dut.m_axi_rresp, dut.m_axi_rlast, dut.m_axi_bid,
                    dut.m_axi_bresp):
            sig.value = 0
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        return None
    ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False, size=RAM_SIZE)
    rng = random.Random(seed + 1)
    if busy:
        for channel in (ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel,
                        ram.read_if.ar_channel, ram.read_if.r_channel):
            if long_stalls:
                pattern = [1] * rng.randrange(20, 120) + [0] * rng.randrange(5, 40)
                channel.set_pause_generator(itertools.cycle(pattern))
            else:
                channel.set_pause_generator(random_pause(rng, busy))
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    return ram


async def run_traffic(dut, env, cycles, drain_limit=20000):
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        env.drive()
        await ReadOnly()
        env.sample()
    env.stop_new = True
    for _ in range(drain_limit):
        if env.idle() and int(dut.u_chk.mem_idle.value):
            break
        await FallingEdge(dut.clk)
        env.drive()
        await ReadOnly()
        env.sample()
    else:
        env.errors.append(f"no drain: reads pending {sorted(env.read_line)}, mem_idle {int(dut.u_chk.mem_idle.value)}")


def check_memory(env, ram):
    for line, beats in env.model.lines.items():
        data = int.from_bytes(ram.read(line * 64, 64), "little")
        want = beats[0] | (beats[1] << BEAT_W)
        if data != want:
            env.errors.append(f"memory line {line:#x} differs from the model")


async def traffic_test(dut, seed, cycles, busy, long_stalls=False, **rates):
    seed += SEED_OFFSET
    ram = await setup(dut, seed, busy=busy, long_stalls=long_stalls)
    env = Env(dut, seed, **rates)
    await run_traffic(dut, env, cycles)
    await RisingEdge(dut.clk)
    check_memory(env, ram)
    dut._log.info("reads %d done %d, lines written %d, cycles with %s", env.reads_issued, env.reads_done,
                  sum(w.count for w in env.writers), env.stats)
    assert env.reads_done == env.reads_issued
    assert not env.errors, "\n".join(env.errors[:10])


@cocotb.test()
async def random_no_backpressure(dut):
    await traffic_test(dut, seed=1, cycles=3000, busy=0.0)


@cocotb.test()
async def random_backpressure(dut):
    await traffic_test(dut, seed=2, cycles=4000, busy=0.5)


@cocotb.test()
async def random_long_stalls(dut):
    await traffic_test(dut, seed=3, cycles=4000, busy=1.0, long_stalls=True)


@cocotb.test()
async def same_line_heavy(dut):
    await traffic_test(dut, seed=4, cycles=4000, busy=0.3, line_pool=4, rate_wb=0.3)


@cocotb.test()
async def writeback_buffer_fill(dut):
    await traffic_test(dut, seed=5, cycles=3000, busy=1.0, long_stalls=True, rate_s3=0.02, rate_trk=0.02,
                       rate_wb=0.9, line_pool=200)


@cocotb.test()
async def s3_fast_path_back_to_back(dut):
    """An S3 read raises arvalid in the next cycle, and arvalid stays high while reads are queued."""
    await setup(dut, seed=6)
    count = min(32, TRK_ENTRIES)
    ar_cycles = []
    arvalid_cycles = []
    first_arvalid = None
    for cycle in range(count + 40):
        await FallingEdge(dut.clk)
        if cycle < count:
            dut.pipe_mem_rd_s3.value = pack_rd(cycle, 0x100 + cycle)
            dut.pipe_mem_rd_valid_s3.value = 1
        else:
            dut.pipe_mem_rd_valid_s3.value = 0
        await ReadOnly()
        if int(dut.m_axi_arvalid.value):
            arvalid_cycles.append(cycle)
            if first_arvalid is None:
                first_arvalid = cycle
            if int(dut.m_axi_arready.value):
                ar_cycles.append(cycle)
    assert first_arvalid == 1, f"first arvalid in cycle {first_arvalid}"
    assert len(ar_cycles) == count
    gaps = [c for c in range(first_arvalid, ar_cycles[-1] + 1) if c not in arvalid_cycles]
    assert not gaps, f"arvalid low in cycles {gaps} with reads queued"
    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.u_chk.mem_idle.value):
            break
    assert int(dut.u_chk.mem_idle.value)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with reads and writes outstanding, then a read in the first cycle after reset."""
    ram = await setup(dut, seed=7, busy=0.3)
    env = Env(dut, 7)
    for _ in range(400):
        await FallingEdge(dut.clk)
        env.drive()
        await ReadOnly()
        env.sample()
    await FallingEdge(dut.clk)
    for sig in (dut.pipe_mem_rd_valid_s3, dut.trk_mem_rd_valid, dut.ing_mem_wb_valid, dut.snp_mem_wb_valid,
                dut.byp_mem_wb_valid, dut.snp_mem_ldb_valid, dut.rtr_mem_ldb_rd_valid):
        sig.value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await ReadOnly()
        for sig in (dut.m_axi_arvalid, dut.m_axi_awvalid, dut.m_axi_wvalid, dut.m_axi_rready, dut.m_axi_bready,
                    dut.mem_ing_wb_ready, dut.mem_snp_wb_ready, dut.mem_byp_wb_ready, dut.mem_trk_rd_ready,
                    dut.mem_trk_rd_done_valid, dut.mem_err_valid, dut.mem_byp_r_valid, dut.mem_byp_b_valid,
                    dut.mem_trk_byp_wr_done_valid):
            assert int(sig.value) == 0, f"{sig._name} high in reset"
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    ram.write(0x2340 * 64, bytes(range(64)))
    dut.pipe_mem_rd_s3.value = pack_rd(3, 0x2340)
    dut.pipe_mem_rd_valid_s3.value = 1
    await FallingEdge(dut.clk)
    dut.pipe_mem_rd_valid_s3.value = 0
    for _ in range(400):
        await ReadOnly()
        if int(dut.mem_trk_rd_done_valid.value):
            assert int(dut.mem_trk_rd_done.value) == (3 << 1)
            break
        await FallingEdge(dut.clk)
    else:
        assert False, "read after reset never completed"
    await FallingEdge(dut.clk)
    dut.rtr_mem_ldb_rd_entry.value = 3
    dut.rtr_mem_ldb_rd_valid.value = 1
    await FallingEdge(dut.clk)
    dut.rtr_mem_ldb_rd_valid.value = 0
    await ReadOnly()
    assert ldb_beat(dut.mem_rtr_ldb_rdata.value, 0) == int.from_bytes(bytes(range(32)), "little")
    assert ldb_beat(dut.mem_rtr_ldb_rdata.value, 1) == int.from_bytes(bytes(range(32, 64)), "little")


ERR_MEM_READ = 4
ERR_MEM_WRITE = 5
AXI_RESP_SLVERR = 2
AXI_RESP_DECERR = 3


COUNT_W = 5


def unpack_err(value, width):
    """Class, count, bank and line sit at the top of the event, so their place follows from its width."""
    bank_lsb = width - 3 - COUNT_W - 1
    line_lsb = bank_lsb - LINE_W
    return {"cls": value >> (width - 3), "count": (value >> (width - 3 - COUNT_W)) & ((1 << COUNT_W) - 1),
            "bank": (value >> bank_lsb) & 1, "line": (value >> line_lsb) & ((1 << LINE_W) - 1)}


class ErrorMonitor:
    def __init__(self, dut):
        self.dut = dut
        self.events = []
        self.done = []
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            valid = int(self.dut.mem_err_valid.value)
            width = len(self.dut.mem_err) // 2
            for port in range(2):
                if (valid >> port) & 1:
                    event = unpack_err((int(self.dut.mem_err.value) >> (port * width)) & ((1 << width) - 1), width)
                    event["port"] = port
                    self.events.append(event)
            if int(self.dut.mem_trk_rd_done_valid.value):
                done = int(self.dut.mem_trk_rd_done.value)
                self.done.append((done >> 1, done & 1))


async def wait_for(dut, condition, limit=100):
    for _ in range(limit):
        await ReadOnly()
        if condition():
            return
        await FallingEdge(dut.clk)
    assert False, "timed out"


@cocotb.test()
async def memory_errors(dut):
    """Error responses on R and B reach the tracker flag and the error events, also in the same cycle."""
    await setup(dut, seed=8, ram=False)
    monitor = ErrorMonitor(dut)
    await FallingEdge(dut.clk)
    dut.m_axi_arready.value = 1
    dut.m_axi_awready.value = 1
    dut.m_axi_wready.value = 1

    async def read(entry, line, resps, with_b=None):
        await FallingEdge(dut.clk)
        dut.pipe_mem_rd_s3.value = pack_rd(entry, line)
        dut.pipe_mem_rd_valid_s3.value = 1
        await FallingEdge(dut.clk)
        dut.pipe_mem_rd_valid_s3.value = 0
        await wait_for(dut, lambda: int(dut.m_axi_arvalid.value))
        assert int(dut.m_axi_arid.value) == entry
        assert int(dut.m_axi_araddr.value) == line * 64
        await FallingEdge(dut.clk)
        for beat, resp in enumerate(resps):
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = entry
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = beat
            dut.m_axi_rdata.value = 0
            if with_b is not None and beat == 1:
                dut.m_axi_bvalid.value = 1
                dut.m_axi_bid.value = with_b
                dut.m_axi_bresp.value = AXI_RESP_SLVERR
            await wait_for(dut, lambda: int(dut.m_axi_rready.value))
            await FallingEdge(dut.clk)
            dut.m_axi_bvalid.value = 0
        dut.m_axi_rvalid.value = 0

    async def write(line):
        await FallingEdge(dut.clk)
        for beat in range(2):
            dut.ing_mem_wb.value = pack_wb(line, beat, beat + 1)
            dut.ing_mem_wb_valid.value = 1
            await wait_for(dut, lambda: int(dut.mem_ing_wb_ready.value))
            await FallingEdge(dut.clk)
        dut.ing_mem_wb_valid.value = 0
        slot = None
        beats = []
        for _ in range(50):
            await ReadOnly()
            if int(dut.m_axi_awvalid.value):
                slot = int(dut.m_axi_awid.value)
            if int(dut.m_axi_wvalid.value):
                beats.append(int(dut.m_axi_wdata.value))
            await FallingEdge(dut.clk)
            if slot is not None and len(beats) == 2:
                break
        assert beats == [1, 2]
        return slot

    await read(5, 0x40, [AXI_RESP_SLVERR, AXI_RESP_OKAY])
    await ClockCycles(dut.clk, 3)
    assert monitor.done == [(5, 1)]
    assert monitor.events == [{"cls": ERR_MEM_READ, "count": 1, "bank": 0, "line": 0x40, "port": 0}]

    await read(5, 0x41, [AXI_RESP_OKAY, AXI_RESP_OKAY])
    await ClockCycles(dut.clk, 3)
    assert monitor.done[-1] == (5, 0)
    assert len(monitor.events) == 1

    slot = await write(0x80)
    await FallingEdge(dut.clk)
    dut.m_axi_bvalid.value = 1
    dut.m_axi_bid.value = slot
    dut.m_axi_bresp.value = AXI_RESP_DECERR
    await wait_for(dut, lambda: int(dut.m_axi_bready.value))
    await FallingEdge(dut.clk)
    dut.m_axi_bvalid.value = 0
    await ClockCycles(dut.clk, 4)
    assert monitor.events[-1] == {"cls": ERR_MEM_WRITE, "count": 1, "bank": 0, "line": 0x80, "port": 1}

    # a read error and a write error come out on their own ports
    slot = await write(0x90)
    await read(7, 0x42, [AXI_RESP_OKAY, AXI_RESP_DECERR], with_b=slot)
    await ClockCycles(dut.clk, 5)
    assert monitor.done[-1] == (7, 1)
    want = [{"cls": ERR_MEM_READ, "count": 1, "bank": 0, "line": 0x42, "port": 0},
            {"cls": ERR_MEM_WRITE, "count": 1, "bank": 0, "line": 0x90, "port": 1}]
    assert sorted(monitor.events[-2:], key=lambda e: e["port"]) == want, monitor.events
    await ReadOnly()
    assert int(dut.u_chk.mem_idle.value)


class LatencyReadSlave:
    """AXI read slave that accepts AR every cycle and returns each burst 80 cycles later, one beat a cycle."""

    def __init__(self, dut, latency=MEMORY_LATENCY, interleave=False):
        self.dut = dut
        self.latency = latency
        self.interleave = interleave
        self.pending = []  # (ready cycle, id, address)
        self.cycle = 0
        dut.m_axi_arready.value = 1
        dut.m_axi_rvalid.value = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        beats = []
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not beats and self.pending and self.pending[0][0] <= self.cycle:
                _, rid, addr = self.pending.pop(0)
                beats = [(rid, addr, 0), (rid, addr, 1)]
                # interleave with the next burst by ID, as AXI4 allows
                if self.interleave and self.pending and self.pending[0][0] <= self.cycle:
                    _, rid2, addr2 = self.pending.pop(0)
                    beats = [(rid, addr, 0), (rid2, addr2, 0), (rid, addr, 1), (rid2, addr2, 1)]
            if beats:
                rid, addr, beat = beats[0]
                dut.m_axi_rvalid.value = 1
                dut.m_axi_rid.value = rid
                dut.m_axi_rdata.value = (addr << 1) | beat
                dut.m_axi_rresp.value = AXI_RESP_OKAY
                dut.m_axi_rlast.value = beat
            else:
                dut.m_axi_rvalid.value = 0
            await ReadOnly()
            if int(dut.m_axi_arvalid.value):
                self.pending.append((self.cycle + self.latency, int(dut.m_axi_arid.value),
                                     int(dut.m_axi_araddr.value)))
            if beats and int(dut.m_axi_rready.value):
                beats.pop(0)


@cocotb.test()
async def read_throughput_80_cycles(dut):
    """With 80-cycle memory latency and every entry in use, reads complete at close to 0.5 lines a cycle.

    A small build has too few entries to cover the latency, so its bound is the entry count over the round trip.
    """
    await setup(dut, seed=9, ram=False)
    LatencyReadSlave(dut)
    rng = random.Random(9)
    free = list(range(TRK_ENTRIES))
    done_count = 0
    measure_from = 300
    measure_cycles = 2000
    counted = 0
    for cycle in range(measure_from + measure_cycles):
        await FallingEdge(dut.clk)
        dut.pipe_mem_rd_valid_s3.value = 0
        if free:
            entry = free.pop(0)
            dut.pipe_mem_rd_s3.value = pack_rd(entry, rng.randrange(1 << 20))
            dut.pipe_mem_rd_valid_s3.value = 1
        await ReadOnly()
        if int(dut.mem_trk_rd_done_valid.value):
            free.append(int(dut.mem_trk_rd_done.value) >> 1)
            done_count += 1
            if cycle >= measure_from:
                counted += 1
    rate = counted / measure_cycles
    dut._log.info("read completions %.3f lines per cycle", rate)
    bound = 0.98 * min(0.5, TRK_ENTRIES / (MEMORY_LATENCY + 8))
    assert rate >= bound, f"read rate {rate:.3f} lines per cycle, bound {bound:.3f}"


@cocotb.test()
async def read_meets_write_release(dut):
    """A read of a line arriving around the cycle its write's B frees the slot still leaves promptly."""
    await setup(dut, seed=10, ram=False)
    dut.m_axi_arready.value = 1
    dut.m_axi_awready.value = 1
    dut.m_axi_wready.value = 1
    for offset in range(-1, 4):
        line = 0x300 + offset
        entry = 4 + offset
        await FallingEdge(dut.clk)
        slot = None
        for beat in range(2):
            dut.ing_mem_wb.value = pack_wb(line, beat, beat)
            dut.ing_mem_wb_valid.value = 1
            await FallingEdge(dut.clk)
        dut.ing_mem_wb_valid.value = 0
        for _ in range(10):
            await ReadOnly()
            if int(dut.m_axi_awvalid.value):
                slot = int(dut.m_axi_awid.value)
            await FallingEdge(dut.clk)
        assert slot is not None
        # B in cycle 0 and the read in cycle offset
        ar_cycle = None
        for cycle in range(-1, 12):
            dut.m_axi_bvalid.value = int(cycle == 0)
            dut.m_axi_bid.value = slot
            dut.m_axi_bresp.value = AXI_RESP_OKAY
            dut.pipe_mem_rd_valid_s3.value = int(cycle == offset)
            dut.pipe_mem_rd_s3.value = pack_rd(entry, line)
            await ReadOnly()
            if int(dut.m_axi_arvalid.value) and ar_cycle is None:
                ar_cycle = cycle
            await FallingEdge(dut.clk)
        dut.m_axi_bvalid.value = 0
        dut.pipe_mem_rd_valid_s3.value = 0
        assert ar_cycle is not None, f"read at B offset {offset} never issued"
        assert ar_cycle <= max(offset, 2) + 2, f"read at B offset {offset} issued in cycle {ar_cycle}"
        # return the read data so the entry completes
        for beat in range(2):
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = entry
            dut.m_axi_rresp.value = AXI_RESP_OKAY
            dut.m_axi_rlast.value = beat
            await FallingEdge(dut.clk)
        dut.m_axi_rvalid.value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.u_chk.mem_idle.value)


@cocotb.test()
async def interleaved_read_data(dut):
    """R beats of two IDs interleaved land in their own slots, and each read completes once."""
    await setup(dut, seed=11, ram=False)
    LatencyReadSlave(dut, latency=20, interleave=True)
    count = min(24, TRK_ENTRIES)
    lines = {entry: 0x500 + 3 * entry for entry in range(count)}
    done = []
    for cycle in range(count + 120):
        await FallingEdge(dut.clk)
        dut.pipe_mem_rd_valid_s3.value = int(cycle < count)
        if cycle < count:
            dut.pipe_mem_rd_s3.value = pack_rd(cycle, lines[cycle])
        # snoop writes to a slot outside the test keep taking the RAM port of either beat
        dut.snp_mem_ldb_valid.value = int(cycle % 3 == 0 and TRK_ENTRIES > count)
        dut.snp_mem_ldb.value = pack_ldb_wr(TRK_ENTRIES - 1, (cycle // 3) % 2, cycle)
        await ReadOnly()
        if int(dut.mem_trk_rd_done_valid.value):
            done.append(int(dut.mem_trk_rd_done.value))
    await FallingEdge(dut.clk)
    dut.snp_mem_ldb_valid.value = 0
    assert sorted(done) == [entry << 1 for entry in range(count)], done
    for entry in range(count):
        for beat in range(2):
            await FallingEdge(dut.clk)
            dut.rtr_mem_ldb_rd_entry.value = entry
            dut.rtr_mem_ldb_rd_valid.value = 1
            await FallingEdge(dut.clk)
            dut.rtr_mem_ldb_rd_valid.value = 0
            await ReadOnly()
            want = ((lines[entry] * 64) << 1) | beat
            assert ldb_beat(dut.mem_rtr_ldb_rdata.value, beat) == want, f"slot {entry} beat {beat}"


async def router_line(dut, entry):
    """Both beats of a line-data slot, read through the router port."""
    await FallingEdge(dut.clk)
    dut.rtr_mem_ldb_rd_entry.value = entry
    dut.rtr_mem_ldb_rd_valid.value = 1
    await FallingEdge(dut.clk)
    dut.rtr_mem_ldb_rd_valid.value = 0
    await ReadOnly()
    value = dut.mem_rtr_ldb_rdata.value
    return [ldb_beat(value, 0), ldb_beat(value, 1)]


@cocotb.test()
async def dirty_beats_before_direct_read(dut):
    """Dirty snoop beats enter the buffer in the cycles around a read of their line from S3 or the tracker.

    A read that arrives after beat 0 was taken must see the new line and leave only after that write's B;
    a read in the same cycle or earlier counts as older and sees the old line. W is held back for a while
    so that a read issued too early would find the old line in memory.
    """
    ram = await setup(dut, seed=12)
    stall = itertools.cycle([1] * 40 + [0] * 4)
    ram.write_if.w_channel.set_pause_generator(stall)
    cases = [(source, offset, gap) for source in ("s3", "trk") for offset in range(-2, 5) for gap in (0, 2)]
    for index, (source, offset, gap) in enumerate(cases):
        line = 0x2400 + index
        entry = index % TRK_ENTRIES
        old = [random.Random(index).getrandbits(BEAT_W) for _ in range(2)]
        new = [random.Random(1000 + index).getrandbits(BEAT_W) for _ in range(2)]
        ram.write(line * 64, (old[0] | (old[1] << BEAT_W)).to_bytes(64, "little"))
        beat_cycles = [0, 1 + gap]
        read_cycle = offset
        seen = {"b": None, "ar": None, "done": None}
        cycle = min(read_cycle, 0) - 1
        while seen["done"] is None:
            assert cycle < 600, f"{source} read at offset {offset} never completed"
            await FallingEdge(dut.clk)
            dut.snp_mem_wb_valid.value = 0
            for beat, when in enumerate(beat_cycles):
                if cycle == when:
                    dut.snp_mem_wb.value = pack_wb(line, beat, new[beat])
                    dut.snp_mem_wb_valid.value = 1
            dut.pipe_mem_rd_valid_s3.value = int(source == "s3" and cycle == read_cycle)
            dut.pipe_mem_rd_s3.value = pack_rd(entry, line)
            dut.trk_mem_rd_valid.value = int(source == "trk" and cycle == read_cycle)
            dut.trk_mem_rd.value = pack_rd(entry, line)
            await ReadOnly()
            if int(dut.snp_mem_wb_valid.value):
                assert int(dut.mem_snp_wb_ready.value), "snoop beat not taken at once"
            if int(dut.trk_mem_rd_valid.value):
                assert int(dut.mem_trk_rd_ready.value), "tracker read not taken at once"
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) and seen["b"] is None:
                seen["b"] = cycle
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) and seen["ar"] is None:
                seen["ar"] = cycle
            if int(dut.mem_trk_rd_done_valid.value):
                seen["done"] = cycle
            cycle += 1
        await FallingEdge(dut.clk)
        dut.snp_mem_wb_valid.value = 0
        dut.pipe_mem_rd_valid_s3.value = 0
        dut.trk_mem_rd_valid.value = 0
        b_cycle = seen["b"]
        ar_cycle = seen["ar"]
        got = await router_line(dut, entry)
        want = new if offset >= 1 else old
        assert got == want, f"{source} read at offset {offset}, beat gap {gap}: wrong line"
        if offset >= 1:
            assert b_cycle is not None and ar_cycle is not None and ar_cycle > b_cycle, \
                f"{source} read at offset {offset} left before the write's B"
        for _ in range(400):
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.u_chk.mem_idle.value):
                break
        assert int(dut.u_chk.mem_idle.value)
        data = int.from_bytes(ram.read(line * 64, 64), "little")
        assert data == new[0] | (new[1] << BEAT_W), f"memory line of case {index}"


@cocotb.test()
async def bypass_write_strobes(dut):
    """Bypass beats keep their strobes on W, report done after beat 1 and return B with the piece."""
    ram = await setup(dut, seed=13)
    rng = random.Random(13)
    for case in range(12):
        line = 0x2600 + case
        entry = rng.randrange(TRK_ENTRIES)
        piece = case % 16
        old = rng.getrandbits(2 * BEAT_W)
        ram.write(line * 64, old.to_bytes(64, "little"))
        beats = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
        strobes = [[0, (1 << STRB_W) - 1, rng.getrandbits(STRB_W)][case % 3], rng.getrandbits(STRB_W)]
        done = None
        b = None
        for beat in range(2):
            await FallingEdge(dut.clk)
            dut.byp_mem_wb.value = pack_byp_wb(entry, piece, line, beat, strobes[beat], beats[beat])
            dut.byp_mem_wb_valid.value = 1
            await wait_for(dut, lambda: int(dut.mem_byp_wb_ready.value))
        await FallingEdge(dut.clk)
        dut.byp_mem_wb_valid.value = 0
        for cycle in range(300):
            await ReadOnly()
            if int(dut.mem_trk_byp_wr_done_valid.value):
                assert done is None
                done = int(dut.mem_trk_byp_wr_done_entry.value)
                assert cycle == 1, f"done {cycle + 1} cycles after beat 1"
            if int(dut.mem_byp_b_valid.value):
                b = int(dut.mem_byp_b.value)
                break
            await FallingEdge(dut.clk)
        assert done == entry
        assert b == piece << 1, f"bypass B {b:#x}"
        mask = strobe_mask(strobes[0]) | (strobe_mask(strobes[1]) << BEAT_W)
        want = (old & ~mask) | ((beats[0] | (beats[1] << BEAT_W)) & mask)
        got = int.from_bytes(ram.read(line * 64, 64), "little")
        assert got == want, f"case {case}: bytes outside the strobes changed or written bytes lost"


@cocotb.test()
async def bypass_errors(dut):
    """A failed bypass read flags its beats and a failed bypass write flags its B, and both are logged."""
    await setup(dut, seed=14, ram=False)
    monitor = ErrorMonitor(dut)
    await FallingEdge(dut.clk)
    dut.m_axi_arready.value = 1
    dut.m_axi_awready.value = 1
    dut.m_axi_wready.value = 1
    beats_seen = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.mem_byp_r_valid.value):
                beats_seen.append(unpack_byp_r(int(dut.mem_byp_r.value)))

    cocotb.start_soon(watch())
    await FallingEdge(dut.clk)
    dut.pipe_mem_rd_s3.value = pack_rd(9, 0x77, 1, 5)
    dut.pipe_mem_rd_valid_s3.value = 1
    await FallingEdge(dut.clk)
    dut.pipe_mem_rd_valid_s3.value = 0
    await wait_for(dut, lambda: int(dut.m_axi_arvalid.value))
    await FallingEdge(dut.clk)
    for beat, resp in enumerate([AXI_RESP_SLVERR, AXI_RESP_OKAY]):
        dut.m_axi_rvalid.value = 1
        dut.m_axi_rid.value = 9
        dut.m_axi_rresp.value = resp
        dut.m_axi_rlast.value = beat
        dut.m_axi_rdata.value = 0x100 + beat
        await wait_for(dut, lambda: int(dut.m_axi_rready.value))
        await FallingEdge(dut.clk)
    dut.m_axi_rvalid.value = 0
    await ClockCycles(dut.clk, 4)
    assert [(b["piece"], b["beat"], b["err"], b["data"]) for b in beats_seen] == [(5, 0, 1, 0x100), (5, 1, 1, 0x101)]
    assert monitor.done == [(9, 1)]
    assert monitor.events == [{"cls": ERR_MEM_READ, "count": 1, "bank": 0, "line": 0x77, "port": 0}]

    await FallingEdge(dut.clk)
    for beat in range(2):
        dut.byp_mem_wb.value = pack_byp_wb(3, 11, 0x99, beat, 0xF0F0, beat)
        dut.byp_mem_wb_valid.value = 1
        await wait_for(dut, lambda: int(dut.mem_byp_wb_ready.value))
        await FallingEdge(dut.clk)
    dut.byp_mem_wb_valid.value = 0
    slot = None
    strobes = []
    for _ in range(50):
        await ReadOnly()
        if int(dut.m_axi_awvalid.value):
            slot = int(dut.m_axi_awid.value)
        if int(dut.m_axi_wvalid.value):
            strobes.append(int(dut.m_axi_wstrb.value))
        await FallingEdge(dut.clk)
        if slot is not None and len(strobes) == 2:
            break
    assert strobes == [0xF0F0, 0xF0F0]
    dut.m_axi_bvalid.value = 1
    dut.m_axi_bid.value = slot
    dut.m_axi_bresp.value = AXI_RESP_SLVERR
    await wait_for(dut, lambda: int(dut.m_axi_bready.value))
    await FallingEdge(dut.clk)
    dut.m_axi_bvalid.value = 0
    b = None
    for _ in range(10):
        await ReadOnly()
        if int(dut.mem_byp_b_valid.value):
            b = int(dut.mem_byp_b.value)
        await FallingEdge(dut.clk)
    assert b == (11 << 1) | 1
    assert monitor.events[-1] == {"cls": ERR_MEM_WRITE, "count": 1, "bank": 0, "line": 0x99, "port": 1}
    await ReadOnly()
    assert int(dut.u_chk.mem_idle.value)


@cocotb.test()
async def random_bypass_mix(dut):
    """Random traffic with many bypass writes (random strobes) and bypass reads among coherent ones."""
    await traffic_test(dut, seed=15, cycles=4000, busy=0.3, line_pool=8, rate_wb=0.25, rate_byp_rd=0.1)
