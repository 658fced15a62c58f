import itertools
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, ClockCycles
from cocotbext.axi import AxiBus, AxiRam

TRK_ENTRIES = int(os.environ.get("RWZ_TRK_ENTRIES", "64"))
TRK_W = (TRK_ENTRIES - 1).bit_length()
PIECE_W = 4
STRB_W = 32
MEMORY_LATENCY = 80
LINE_W = 34
BEAT_W = 256
BEAT_MASK = (1 << BEAT_W) - 1
SLOT_W = 6
WB_SLOTS = 64
RAM_SIZE = 1 << 20
AXI_RESP_OKAY = 0
LLC_OP_HIT_READ = 0
LLC_OP_VICTIM_READ = 1
LLC_OP_WRITE = 2
LLC_OP_MERGE = 4
FULL_STROBES = (1 << (2 * STRB_W)) - 1
SEED_OFFSET = int(os.environ.get("RWZ_SEED_OFFSET", "0"))


def pack_rd(entry, line, byp=0, piece=0, llc_hit=0):
    return (((((entry << 1 | byp) << PIECE_W | piece) << LINE_W) | line) << 1) | llc_hit


def pack_byp_wb(entry, piece, line, last, strb, data, keep=0):
    value = (entry << PIECE_W) | piece
    value = (value << LINE_W) | line
    value = (value << 1) | last
    value = (value << 1) | keep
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


def pack_wb(line, last, data, entry=0, keep=0):
    value = (((line << TRK_W) | entry) << 1 | keep) << 1 | last
    return (value << BEAT_W) | data


def pack_ldb_wr(entry, beat, data):
    return (entry << (BEAT_W + 1)) | (beat << BEAT_W) | data


def pack_slot_line(slot, line):
    """wb_take_t and wb_join_t"""
    return (slot << LINE_W) | line


def pack_line(beats):
    return beats[0] | (beats[1] << BEAT_W)


def pack_llc_line(tag, err, beats):
    """llc_ldb_wr_t with an entry, llc_wb_wr_t with a slot"""
    return (((tag << 1) | err) << (2 * BEAT_W)) | pack_line(beats)


def pack_done(width, kind, slot, err, entry=0):
    """llc_data_done_t of the given width: kind, pool, entry, slot, line, err"""
    line_w = width - 3 - 1 - TRK_W - SLOT_W - 1
    value = (kind << 1) << TRK_W | entry
    value = (value << SLOT_W) | slot
    return (value << (line_w + 1)) | err


def unpack_kept(value):
    return {"entry": value >> SLOT_W, "slot": value & ((1 << SLOT_W) - 1)}


def ldb_beat(line_data, beat):
    """One beat of a line read from the line-data buffer, beat 0 in the low half."""
    return (int(line_data) >> (beat * BEAT_W)) & BEAT_MASK


def lane_field(signal, lane, width):
    return (int(signal.value) >> (lane * width)) & ((1 << width) - 1)


class MemoryModel:
    """Line contents in memory write order. A read sees the writes that joined before it and none after."""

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
        self.keep = 0
        self.slot = None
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
    """Random traffic on every port of the memory master, with the pipeline's joins and takes and a data unit
    that reads kept slots, writes victim lines and sends lines into line-data slots.

    Every WriteBack from ingress is kept on arrival. Without the slice it joins a few cycles later, as its
    release's S3 would send it to memory; with the slice a share of WriteBacks, snoop lines and bypass lines
    stay kept and go to the data unit instead."""

    def __init__(self, dut, seed, rate_s3=0.2, rate_trk=0.2, rate_wb=0.15, rate_snp=0.05, line_pool=24,
                 rate_byp_rd=0.05, slice_ports=False, rate_keep=0.4, rate_take=0.04, rate_ldb=0.04,
                 rate_hit=0.04, r_ready=0.7, rate_snap=0.01):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rate_s3 = rate_s3
        self.rate_trk = rate_trk
        self.rate_wb = rate_wb
        self.rate_snp = rate_snp
        self.slice = slice_ports
        self.rate_keep = rate_keep if slice_ports else 0.0
        self.rate_take = rate_take if slice_ports else 0.0
        self.rate_ldb = rate_ldb if slice_ports else 0.0
        self.rate_hit = rate_hit if slice_ports else 0.0
        self.r_ready = r_ready if slice_ports else 1.0
        self.rate_snap = rate_snap if slice_ports else 0.0
        self.lines = [self.rng.randrange(0, RAM_SIZE // 64) for _ in range(line_pool)]
        self.model = MemoryModel()
        self.free = set(range(TRK_ENTRIES))
        self.read_line = {}  # entry -> line, from arrival to done
        self.expected = {}  # entry -> two beats
        self.forwarded = {}  # entry -> beats seen on the fill tap
        self.checks = []  # (entry, beat) router reads to issue
        self.rtr_pending = None  # (entry, beat) read in the previous cycle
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
        self.byp_wr_pending = {}  # piece -> error flag of its B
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
        self.slice_stats = {"joins": 0, "takes": 0, "kept_reads": 0, "ldb_lines": 0, "hit_reads": 0,
                            "snapshots": 0, "tap_beats": 0}
        self.w_lines = 0
        self.aw_count = 0
        self.cycle = 0
        self.done_w = len(dut.llc_mem_rd_done) // 2
        self.joins = []  # [due, slot, line, beats]
        self.lane_now = [None, None]  # ("join" | "take", slot, line, beats)
        self.kept_wait = {}  # slot -> (entry, beats, strobes, piece) until its kept notice
        self.kept_ready = []  # (slot, beats, strobes, piece) that the data unit may read
        self.wb_rd_now = None
        self.wb_rd_check = None
        self.dones = []  # [due, slot, kind, err]
        self.done_now = []
        self.wb_wr_due = []  # [due, slot, beats]
        self.wb_wr_now = None
        self.ldb_due = []  # [due, entry, beats, err]
        self.ldb_now = None
        self.snap_now = False
        self.kept_pieces = {}  # kept bypass slot -> piece, until its done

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
                and not self.byp_expected and not self.byp_wr_pending and not self.joins
                and self.lane_now == [None, None] and not self.kept_wait and not self.kept_ready
                and self.wb_rd_now is None and self.wb_rd_check is None and not self.dones
                and not self.done_now and not self.wb_wr_due and self.wb_wr_now is None and not self.ldb_due
                and self.ldb_now is None)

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
        self.cycle += 1

        # S3 read, always accepted; a bypass read may be served by the slice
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
                hit = 0
                if self.byp_free and rng.random() < (self.rate_byp_rd + self.rate_hit) / max(self.rate_s3, 1e-3):
                    piece = rng.choice(sorted(self.byp_free))
                    self.byp_free.discard(piece)
                    hit = int(rng.random() < self.rate_hit / max(self.rate_byp_rd + self.rate_hit, 1e-3))
                dut.pipe_mem_rd_s3.value = pack_rd(entry, line, piece is not None, piece or 0, hit)
                dut.pipe_mem_rd_valid_s3.value = 1
                self.s3_now = (entry, line, piece, hit)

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
                w.entry = rng.randrange(TRK_ENTRIES)
                w.keep = 1 if w.name == "ing" else int(rng.random() < self.rate_keep)
                if w.bypass:
                    w.strobes = [rng.choice([0, (1 << STRB_W) - 1, rng.getrandbits(STRB_W)]) for _ in range(2)]
                    while self.byp_wr_piece in self.byp_wr_pending:
                        self.byp_wr_piece = (self.byp_wr_piece + 1) % 16
                    w.piece = self.byp_wr_piece
                    self.byp_wr_pending[w.piece] = 0
            if w.busy and w.gap == 0:
                w.valid.value = 1
                if w.bypass:
                    w.payload.value = pack_byp_wb(w.entry, w.piece, w.line, w.beat, w.strobes[w.beat],
                                                  w.beats[w.beat], w.keep)
                else:
                    w.payload.value = pack_wb(w.line, w.beat, w.beats[w.beat], w.entry, w.keep)
            else:
                w.valid.value = 0
                if w.gap:
                    w.gap -= 1

        # S3 joins and takes, one a lane
        self.lane_now = [None, None]
        due = [j for j in self.joins if j[0] <= self.cycle]
        for lane in range(2):
            if due:
                j = due.pop(0)
                self.joins.remove(j)
                self.lane_now[lane] = ("join", j[1], j[2], j[3])
            elif (not self.stop_new and int(dut.mem_pipe_wb_free.value) >> lane & 1
                  and rng.random() < self.rate_take):
                slot = lane_field(dut.mem_pipe_wb_slot, lane, SLOT_W)
                beats = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
                self.lane_now[lane] = ("take", slot, rng.choice(self.lines), beats)
        join_valid = take_valid = join_payload = take_payload = 0
        for lane, item in enumerate(self.lane_now):
            if item is None:
                continue
            kind, slot, line, _ = item
            if kind == "join":
                join_valid |= 1 << lane
                join_payload |= pack_slot_line(slot, line) << (lane * (SLOT_W + LINE_W))
            else:
                take_valid |= 1 << lane
                take_payload |= pack_slot_line(slot, line) << (lane * (SLOT_W + LINE_W))
        dut.pipe_mem_wb_join_valid_s3.value = join_valid
        dut.pipe_mem_wb_join_s3.value = join_payload
        dut.pipe_mem_wb_take_valid_s3.value = take_valid
        dut.pipe_mem_wb_take_s3.value = take_payload

        # data unit: read of a kept slot, held until ready
        if self.wb_rd_now is None and self.kept_ready and rng.random() < 0.5:
            self.wb_rd_now = self.kept_ready.pop(rng.randrange(len(self.kept_ready)))
        dut.llc_mem_wb_rd_valid.value = int(self.wb_rd_now is not None)
        dut.llc_mem_wb_rd_slot.value = self.wb_rd_now[0] if self.wb_rd_now is not None else 0

        # data unit: dones on any of the four buses
        self.done_now = []
        ports = [0, 1, 2, 3]
        rng.shuffle(ports)
        rd_valid = wr_valid = rd_payload = wr_payload = 0
        for item in [d for d in self.dones if d[0] <= self.cycle][:4]:
            self.dones.remove(item)
            port = ports.pop()
            _, slot, kind, err = item
            payload = pack_done(self.done_w, kind, slot, err) << ((port % 2) * self.done_w)
            if port < 2:
                rd_valid |= 1 << (port % 2)
                rd_payload |= payload
            else:
                wr_valid |= 1 << (port % 2)
                wr_payload |= payload
            self.done_now.append(item)
        # a hit read's done on the same bus carries nothing for the buffer
        if self.slice and not rd_valid & 1 and rng.random() < 0.1:
            rd_valid |= 1
            rd_payload |= pack_done(self.done_w, LLC_OP_HIT_READ, rng.randrange(WB_SLOTS), 0)
        dut.llc_mem_rd_done_valid.value = rd_valid
        dut.llc_mem_rd_done.value = rd_payload
        dut.llc_mem_wr_done_valid.value = wr_valid
        dut.llc_mem_wr_done.value = wr_payload

        # data unit: victim line into its taken slot, held until ready
        if self.wb_wr_now is None:
            for item in self.wb_wr_due:
                if item[0] <= self.cycle:
                    self.wb_wr_due.remove(item)
                    self.wb_wr_now = item
                    break
        dut.llc_mem_wb_wr_valid.value = int(self.wb_wr_now is not None)
        if self.wb_wr_now is not None:
            dut.llc_mem_wb_wr.value = pack_llc_line(self.wb_wr_now[1], 0, self.wb_wr_now[2])

        # data unit: whole line into a line-data slot, held until ready
        if self.ldb_now is None and not self.stop_new and self.free and rng.random() < self.rate_ldb:
            entry = rng.choice(sorted(self.free))
            self.free.discard(entry)
            self.ldb_due.append([self.cycle, entry, [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)], 0])
        if self.ldb_now is None:
            for item in self.ldb_due:
                if item[0] <= self.cycle:
                    self.ldb_due.remove(item)
                    self.ldb_now = item
                    break
        dut.llc_mem_ldb_valid.value = int(self.ldb_now is not None)
        if self.ldb_now is not None:
            dut.llc_mem_ldb.value = pack_llc_line(self.ldb_now[1], self.ldb_now[3], self.ldb_now[2])
        dut.llc_mem_r_ready.value = int(rng.random() < self.r_ready)

        # CMD_DONE snapshot
        self.snap_now = not self.stop_new and rng.random() < self.rate_snap
        dut.rcfg_mem_wb_snap.value = int(self.snap_now)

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
        rng = self.rng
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

        # line of a kept slot read in the previous cycle
        if self.wb_rd_check is not None:
            slot, beats, strobes, piece = self.wb_rd_check
            got = pack_line([ldb_beat(dut.mem_llc_wb_rd_data.value, b) for b in range(2)])
            got_strb = int(dut.mem_llc_wb_rd_strb.value)
            want_strb = FULL_STROBES if strobes is None else strobes[0] | (strobes[1] << STRB_W)
            if got != pack_line(beats) or got_strb != want_strb:
                self.errors.append(f"kept slot {slot}: line or strobes differ")
            kind = LLC_OP_WRITE if piece is None else rng.choice([LLC_OP_WRITE, LLC_OP_MERGE])
            err = int(piece is not None and rng.random() < 0.3)
            self.dones.append([self.cycle + rng.randrange(1, 8), slot, kind, err])
            self.wb_rd_check = None
        if self.wb_rd_now is not None and int(dut.mem_llc_wb_rd_ready.value):
            self.wb_rd_check = self.wb_rd_now
            self.wb_rd_now = None
            self.slice_stats["kept_reads"] += 1
        for _, slot, _, err in self.done_now:
            if slot in self.kept_pieces:
                self.byp_wr_pending[self.kept_pieces.pop(slot)] = err

        # fill tap
        if int(dut.mem_llc_r_valid.value) and int(dut.llc_mem_r_ready.value):
            tap = int(dut.mem_llc_r.value)
            data = tap & BEAT_MASK
            beat = (tap >> (BEAT_W + 1)) & 1
            entry = tap >> (BEAT_W + 2)
            want = self.expected.get(entry)
            if entry in self.byp_read_entry or want is None or entry not in self.read_line:
                self.errors.append(f"fill tap beat of entry {entry} with no coherent read")
            elif want[beat] != data:
                self.errors.append(f"fill tap entry {entry} beat {beat} data differs")
            self.forwarded.setdefault(entry, []).append(beat)
            self.slice_stats["tap_beats"] += 1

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
                    if [b["beat"] for b in beats] != [0, 1] and [b["beat"] for b in beats] != [0]:
                        self.errors.append(f"bypass piece {piece}: beats {beats}")
                    elif [b["data"] for b in beats] != want[:len(beats)]:
                        self.errors.append(f"bypass piece {piece} line data differs")
                    if len(beats) == 1:
                        # beat 1 of a line from the slice follows its done by a cycle
                        self.byp_expected[piece] = (None, want)
                        self.byp_beats[piece] = beats
                    else:
                        self.byp_free.add(piece)
                    self.free.add(entry)
                else:
                    if self.forwarded.pop(entry, []) != [0, 1]:
                        self.errors.append(f"entry {entry}: fill tap did not pass both beats in order")
                    self.checks += [(entry, 0), (entry, 1)]
                self.reads_done += 1
        for piece in [p for p, (e, _) in self.byp_expected.items() if e is None]:
            beats = self.byp_beats[piece]
            if len(beats) == 2:
                if beats[1]["beat"] != 1 or beats[1]["data"] != self.byp_expected[piece][1][1]:
                    self.errors.append(f"bypass piece {piece}: second beat from the slice differs")
                del self.byp_beats[piece]
                del self.byp_expected[piece]
                self.byp_free.add(piece)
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
            if piece not in self.byp_wr_pending or err != self.byp_wr_pending[piece]:
                self.errors.append(f"bypass B for piece {piece} err {err}")
            self.byp_wr_pending.pop(piece, None)

        # kept notices
        kept_valid = int(dut.mem_trk_wb_kept_valid.value)
        for index in range(2):
            if kept_valid >> index & 1:
                kept = unpack_kept(lane_field(dut.mem_trk_wb_kept, index, TRK_W + SLOT_W))
                info = self.kept_wait.pop(kept["slot"], None)
                if info is None or info[0] != kept["entry"] or (info[3] is not None) != bool(index):
                    self.errors.append(f"kept notice {index} for slot {kept['slot']} not expected")
                else:
                    self.kept_ready.append((kept["slot"],) + info[1:])

        # read arrivals see the writes that joined in earlier cycles
        if self.s3_now is not None:
            entry, line, piece, hit = self.s3_now
            self.read_line[entry] = line
            if piece is None:
                self.expected[entry] = self.model.read(line)
            elif hit:
                beats = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
                self.byp_expected[piece] = (entry, beats)
                self.byp_read_entry[entry] = piece
                self.ldb_due.append([self.cycle + rng.randrange(3, 9), entry, beats, 0])
                self.slice_stats["hit_reads"] += 1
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

        # lines into line-data slots
        if self.ldb_now is not None and int(dut.mem_llc_ldb_ready.value):
            _, entry, beats, _ = self.ldb_now
            if entry not in self.byp_read_entry:
                self.expected[entry] = beats
                self.checks += [(entry, 0), (entry, 1)]
                self.slice_stats["ldb_lines"] += 1
            self.ldb_now = None

        # victim lines
        if self.wb_wr_now is not None and int(dut.mem_llc_wb_wr_ready.value):
            self.wb_wr_now = None

        # writer beats
        for w in self.writers:
            if w.busy and int(w.valid.value) and int(w.ready.value):
                if w.beat == 0:
                    w.slot = int(dut.mem_ing_wb_slot.value)
                    if not w.keep:
                        self.model.write(w.line, w.beats, w.strobes if w.bypass else None)
                    w.beat = 1
                    w.gap = self.rng.choice([0, 0, 0, 1, 3])
                else:
                    if w.bypass:
                        self.byp_done_due.append(w.entry)
                    if w.name == "ing" and rng.random() >= self.rate_keep:
                        self.joins.append([self.cycle + rng.randrange(1, 9), w.slot, w.line, w.beats])
                    elif w.name == "ing":
                        self.kept_ready.append((w.slot, w.beats, None, None))
                    elif w.keep:
                        piece = w.piece if w.bypass else None
                        self.kept_wait[w.slot] = (w.entry, w.beats, w.strobes if w.bypass else None, piece)
                        if w.bypass:
                            self.kept_pieces[w.slot] = w.piece
                            self.byp_wr_pending[w.piece] = None
                    w.line = None
                    w.count += 1

        # joins and takes of S3, after the reads and the beats of the same cycle
        for item in self.lane_now:
            if item is None:
                continue
            kind, slot, line, beats = item
            self.model.write(line, beats)
            if kind == "take":
                self.wb_wr_due.append([self.cycle + rng.randrange(1, 12), slot, beats])
                self.slice_stats["takes"] += 1
            else:
                self.slice_stats["joins"] += 1
        if self.snap_now:
            self.slice_stats["snapshots"] += 1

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


def quiet_slice(dut):
    """The slice ports at rest: no joins, takes, data unit requests, dones or snapshot. Both lanes hold an op
    that may take a slot, so each lane is offered only its own."""
    dut.pipe_mem_wb_may_take_s3.value = 3
    for sig in (dut.pipe_mem_wb_take_valid_s3, dut.pipe_mem_wb_take_s3, dut.pipe_mem_wb_join_valid_s3,
                dut.pipe_mem_wb_join_s3, dut.llc_mem_ldb_valid, dut.llc_mem_ldb, dut.llc_mem_wb_rd_valid,
                dut.llc_mem_wb_rd_slot, dut.llc_mem_wb_wr_valid, dut.llc_mem_wb_wr, dut.llc_mem_rd_done_valid,
                dut.llc_mem_rd_done, dut.llc_mem_wr_done_valid, dut.llc_mem_wr_done, dut.rcfg_mem_wb_snap):
        sig.value = 0
    dut.llc_mem_r_ready.value = 1


async def setup(dut, seed, busy=0.0, long_stalls=False, ram=True):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    quiet_slice(dut)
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
    dut._log.info("reads %d done %d, lines written %d, cycles with %s, slice %s", env.reads_issued,
                  env.reads_done, sum(w.count for w in env.writers), env.stats, env.slice_stats)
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
async def random_slice_ports(dut):
    """Kept WriteBacks, snoop and bypass lines read by the data unit, victim takes, slice lines into line-data
    slots, bypass reads served by the slice, fill tap backpressure and snapshots, among the usual traffic."""
    await traffic_test(dut, seed=16, cycles=5000, busy=0.3, slice_ports=True)


@cocotb.test()
async def random_slice_same_line(dut):
    await traffic_test(dut, seed=17, cycles=5000, busy=0.5, slice_ports=True, line_pool=4, rate_wb=0.3,
                       rate_take=0.1)


@cocotb.test()
async def random_slice_slots_scarce(dut):
    """Long memory stalls keep the buffer near full, so offers, beat slots and victim lines compete."""
    await traffic_test(dut, seed=18, cycles=4000, busy=1.0, long_stalls=True, slice_ports=True, rate_wb=0.6,
                       rate_take=0.2, line_pool=100)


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
    env = Env(dut, 7, slice_ports=True)
    for _ in range(400):
        await FallingEdge(dut.clk)
        env.drive()
        await ReadOnly()
        env.sample()
    await FallingEdge(dut.clk)
    for sig in (dut.pipe_mem_rd_valid_s3, dut.trk_mem_rd_valid, dut.ing_mem_wb_valid, dut.snp_mem_wb_valid,
                dut.byp_mem_wb_valid, dut.snp_mem_ldb_valid, dut.rtr_mem_ldb_rd_valid):
        sig.value = 0
    quiet_slice(dut)
    dut.rst_n.value = 0
    for _ in range(4):
        await ReadOnly()
        for sig in (dut.m_axi_arvalid, dut.m_axi_awvalid, dut.m_axi_wvalid, dut.m_axi_rready, dut.m_axi_bready,
                    dut.mem_ing_wb_ready, dut.mem_snp_wb_ready, dut.mem_byp_wb_ready, dut.mem_trk_rd_ready,
                    dut.mem_trk_rd_done_valid, dut.mem_err_valid, dut.mem_byp_r_valid, dut.mem_byp_b_valid,
                    dut.mem_trk_byp_wr_done_valid, dut.mem_pipe_wb_free, dut.mem_trk_wb_kept_valid,
                    dut.mem_llc_r_valid, dut.mem_llc_ldb_ready, dut.mem_llc_wb_rd_ready, dut.mem_llc_wb_wr_ready,
                    dut.mem_rcfg_wb_snap_busy):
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


# SLICE PORTS

async def send_line(dut, writer, line, beats, keep=0, entry=0, piece=0, strobes=None):
    """Both beats of a line on one writer. Returns the slot taken by beat 0."""
    valid = {"ing": dut.ing_mem_wb_valid, "snp": dut.snp_mem_wb_valid, "byp": dut.byp_mem_wb_valid}[writer]
    payload = {"ing": dut.ing_mem_wb, "snp": dut.snp_mem_wb, "byp": dut.byp_mem_wb}[writer]
    ready = {"ing": dut.mem_ing_wb_ready, "snp": dut.mem_snp_wb_ready, "byp": dut.mem_byp_wb_ready}[writer]
    slot = None
    for beat in range(2):
        await FallingEdge(dut.clk)
        if writer == "byp":
            payload.value = pack_byp_wb(entry, piece, line, beat, strobes[beat] if strobes else (1 << STRB_W) - 1,
                                        beats[beat], keep)
        else:
            payload.value = pack_wb(line, beat, beats[beat], entry, keep)
        valid.value = 1
        await wait_for(dut, lambda: int(ready.value))
        if beat == 0:
            slot = int(dut.mem_ing_wb_slot.value)
    await FallingEdge(dut.clk)
    valid.value = 0
    return slot


async def s3_slot_op(dut, kind, lane, slot, line):
    """One S3 join or take on a lane, for one cycle."""
    await FallingEdge(dut.clk)
    valid = dut.pipe_mem_wb_join_valid_s3 if kind == "join" else dut.pipe_mem_wb_take_valid_s3
    payload = dut.pipe_mem_wb_join_s3 if kind == "join" else dut.pipe_mem_wb_take_s3
    valid.value = 1 << lane
    payload.value = pack_slot_line(slot, line) << (lane * (SLOT_W + LINE_W))
    await FallingEdge(dut.clk)
    valid.value = 0


async def slice_read(dut, slot):
    """The data unit's read of a slot: the line and strobes of the cycle after the transfer."""
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_rd_slot.value = slot
    dut.llc_mem_wb_rd_valid.value = 1
    await wait_for(dut, lambda: int(dut.mem_llc_wb_rd_ready.value))
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_rd_valid.value = 0
    await ReadOnly()
    return ([ldb_beat(dut.mem_llc_wb_rd_data.value, b) for b in range(2)], int(dut.mem_llc_wb_rd_strb.value))


async def slice_done(dut, slot, kind=LLC_OP_WRITE, err=0, bus="wr", sub=0):
    width = len(dut.llc_mem_rd_done) // 2
    valid = dut.llc_mem_wr_done_valid if bus == "wr" else dut.llc_mem_rd_done_valid
    payload = dut.llc_mem_wr_done if bus == "wr" else dut.llc_mem_rd_done
    await FallingEdge(dut.clk)
    valid.value = 1 << sub
    payload.value = pack_done(width, kind, slot, err) << (sub * width)
    await FallingEdge(dut.clk)
    valid.value = 0


async def watch_kept(dut, seen):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        valid = int(dut.mem_trk_wb_kept_valid.value)
        for index in range(2):
            if valid >> index & 1:
                seen.append((index, unpack_kept(lane_field(dut.mem_trk_wb_kept, index, TRK_W + SLOT_W))))


async def wait_idle(dut, limit=2000):
    for _ in range(limit):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.u_chk.mem_idle.value):
            return
    assert False, "memory master never went idle"


def ram_line(ram, line):
    data = int.from_bytes(ram.read(line * 64, 64), "little")
    return [data & BEAT_MASK, data >> BEAT_W]


@cocotb.test()
async def kept_lines_whole_line_ports(dut):
    """Kept snoop and bypass lines are named to the tracker and read whole by the data unit in one cycle, with
    their strobes. A kept WriteBack cannot be read before its beat 1. A victim line is written whole into a
    taken slot and reaches memory with all strobes."""
    ram = await setup(dut, seed=20)
    rng = random.Random(20)
    kept = []
    cocotb.start_soon(watch_kept(dut, kept))

    snoop = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
    slot = await send_line(dut, "snp", 0x3100, snoop, keep=1, entry=5)
    await ClockCycles(dut.clk, 3)
    assert kept == [(0, {"entry": 5, "slot": slot})], kept
    line, strobes = await slice_read(dut, slot)
    assert line == snoop and strobes == FULL_STROBES
    await slice_done(dut, slot)

    bypass = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
    byp_strobes = [rng.getrandbits(STRB_W), rng.getrandbits(STRB_W)]
    slot = await send_line(dut, "byp", 0x3101, bypass, keep=1, entry=9, piece=2, strobes=byp_strobes)
    await ClockCycles(dut.clk, 3)
    assert kept[-1] == (1, {"entry": 9, "slot": slot}), kept
    line, strobes = await slice_read(dut, slot)
    assert line == bypass and strobes == byp_strobes[0] | (byp_strobes[1] << STRB_W)
    await slice_done(dut, slot, kind=LLC_OP_MERGE, bus="rd", sub=1)

    # a WriteBack's slot holds no whole line until its beat 1
    await FallingEdge(dut.clk)
    dut.ing_mem_wb.value = pack_wb(0x3102, 0, 0x11, 0, 1)
    dut.ing_mem_wb_valid.value = 1
    await wait_for(dut, lambda: int(dut.mem_ing_wb_ready.value))
    wb_slot = int(dut.mem_ing_wb_slot.value)
    await FallingEdge(dut.clk)
    dut.ing_mem_wb_valid.value = 0
    dut.llc_mem_wb_rd_slot.value = wb_slot
    dut.llc_mem_wb_rd_valid.value = 1
    for _ in range(4):
        await ReadOnly()
        assert not int(dut.mem_llc_wb_rd_ready.value), "read of a half-written slot taken"
        await FallingEdge(dut.clk)
    dut.ing_mem_wb.value = pack_wb(0x3102, 1, 0x22, 0, 1)
    dut.ing_mem_wb_valid.value = 1
    await wait_for(dut, lambda: int(dut.mem_ing_wb_ready.value))
    await FallingEdge(dut.clk)
    dut.ing_mem_wb_valid.value = 0
    await wait_for(dut, lambda: int(dut.mem_llc_wb_rd_ready.value), limit=4)
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_rd_valid.value = 0
    await ReadOnly()
    assert [ldb_beat(dut.mem_llc_wb_rd_data.value, b) for b in range(2)] == [0x11, 0x22]
    await slice_done(dut, wb_slot)

    # victim line into a taken slot
    await ReadOnly()
    assert int(dut.mem_pipe_wb_free.value) & 1
    victim_slot = lane_field(dut.mem_pipe_wb_slot, 0, SLOT_W)
    await s3_slot_op(dut, "take", 0, victim_slot, 0x3103)
    victim = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_wr.value = pack_llc_line(victim_slot, 0, victim)
    dut.llc_mem_wb_wr_valid.value = 1
    await ReadOnly()
    assert int(dut.mem_llc_wb_wr_ready.value), "victim line refused with no beat staged"
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_wr_valid.value = 0
    await wait_idle(dut)
    assert ram_line(ram, 0x3103) == victim
    for line in (0x3100, 0x3101, 0x3102):
        assert ram_line(ram, line) == [0, 0], f"kept line {line:#x} reached memory"


@cocotb.test()
async def join_paths_order(dut):
    """A kept WriteBack makes no AW and holds back no read until S3 joins it; a read after the join waits for
    its B and sees the new line. A victim taken in S3 holds back a read of its line from the next cycle until
    the victim's B, although its data comes later."""
    ram = await setup(dut, seed=21)
    rng = random.Random(21)
    old = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
    new = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
    ram.write(0x3200 * 64, pack_line(old).to_bytes(64, "little"))
    aw_seen = []

    async def watch_aw():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                aw_seen.append(int(dut.m_axi_awaddr.value) >> 6)

    cocotb.start_soon(watch_aw())
    slot = await send_line(dut, "ing", 0x3200, new, keep=1)
    await ClockCycles(dut.clk, 20)
    assert not aw_seen, "kept WriteBack written before its join"

    # read before the join: leaves at once and sees the old line
    await FallingEdge(dut.clk)
    dut.pipe_mem_rd_s3.value = pack_rd(1, 0x3200)
    dut.pipe_mem_rd_valid_s3.value = 1
    await FallingEdge(dut.clk)
    dut.pipe_mem_rd_valid_s3.value = 0
    await wait_for(dut, lambda: int(dut.mem_trk_rd_done_valid.value), limit=300)
    assert await router_line(dut, 1) == old

    # join in S3, then a read one cycle later
    await s3_slot_op(dut, "join", 1, slot, 0x3200)
    dut.pipe_mem_rd_s3.value = pack_rd(2, 0x3200)
    dut.pipe_mem_rd_valid_s3.value = 1
    await FallingEdge(dut.clk)
    dut.pipe_mem_rd_valid_s3.value = 0
    await wait_for(dut, lambda: int(dut.mem_trk_rd_done_valid.value), limit=400)
    assert aw_seen == [0x3200]
    assert await router_line(dut, 2) == new

    # take of a victim line, a read of it in the next cycle, and the data five cycles later
    await FallingEdge(dut.clk)
    victim_slot = lane_field(dut.mem_pipe_wb_slot, 1, SLOT_W)
    victim = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
    await s3_slot_op(dut, "take", 1, victim_slot, 0x3201)
    dut.pipe_mem_rd_s3.value = pack_rd(3, 0x3201)
    dut.pipe_mem_rd_valid_s3.value = 1
    await FallingEdge(dut.clk)
    dut.pipe_mem_rd_valid_s3.value = 0
    for _ in range(5):
        await ReadOnly()
        assert not int(dut.m_axi_arvalid.value), "read of a taken victim line left before its write"
        await FallingEdge(dut.clk)
    dut.llc_mem_wb_wr.value = pack_llc_line(victim_slot, 0, victim)
    dut.llc_mem_wb_wr_valid.value = 1
    await wait_for(dut, lambda: int(dut.mem_llc_wb_wr_ready.value))
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_wr_valid.value = 0
    await wait_for(dut, lambda: int(dut.mem_trk_rd_done_valid.value), limit=400)
    assert await router_line(dut, 3) == victim
    assert aw_seen == [0x3200, 0x3201]
    await wait_idle(dut)


@cocotb.test()
async def slot_offers(dut):
    """The two offers are distinct free slots, never the beat writers' slot. Taking every offer uses all slots,
    the writers' one included once no other is free. The offers then drop and a beat waits, until the victim
    lines have gone to memory and B brings slots back."""
    ram = await setup(dut, seed=22)
    rng = random.Random(22)
    taken = {}
    for _ in range(200):
        # the offers are registers, so they are read at the falling edge and taken in the same cycle
        await FallingEdge(dut.clk)
        free = int(dut.mem_pipe_wb_free.value)
        offers = [lane_field(dut.mem_pipe_wb_slot, lane, SLOT_W) for lane in range(2)]
        beat_slot = int(dut.mem_ing_wb_slot.value)
        writer_slot = int(dut.u_wb_buf.writer_slot_valid.value)
        if free == 0 and not writer_slot:
            break
        if free == 3:
            assert offers[0] != offers[1]
        valid = take = 0
        for lane in range(2):
            if free >> lane & 1:
                assert not (writer_slot and offers[lane] == beat_slot) and offers[lane] not in taken
                line = 0x3300 + len(taken)
                taken[offers[lane]] = (line, [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)])
                valid |= 1 << lane
                take |= pack_slot_line(offers[lane], line) << (lane * (SLOT_W + LINE_W))
        dut.pipe_mem_wb_take_valid_s3.value = valid
        dut.pipe_mem_wb_take_s3.value = take
    dut.pipe_mem_wb_take_valid_s3.value = 0
    assert len(taken) == WB_SLOTS, f"{len(taken)} slots taken"
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert int(dut.mem_pipe_wb_free.value) == 0
    await FallingEdge(dut.clk)
    beat = cocotb.start_soon(send_line(dut, "snp", 0x33F0, [1, 2]))
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    assert not int(dut.mem_snp_wb_ready.value), "a beat took a slot while every slot was taken"
    for victim_slot, (line, beats) in taken.items():
        await FallingEdge(dut.clk)
        dut.llc_mem_wb_wr.value = pack_llc_line(victim_slot, 0, beats)
        dut.llc_mem_wb_wr_valid.value = 1
        await wait_for(dut, lambda: int(dut.mem_llc_wb_wr_ready.value))
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_wr_valid.value = 0
    slot = await beat
    assert slot in taken
    await wait_idle(dut)
    assert int(dut.mem_pipe_wb_free.value) == 3
    for line, beats in taken.values():
        assert ram_line(ram, line) == beats, f"victim line {line:#x}"
    assert ram_line(ram, 0x33F0) == [1, 2]


@cocotb.test()
async def victim_takes_last_slots(dut):
    """With 62 WriteBacks kept, the writers have no slot and each lane is offered one. A lane whose register is
    empty is offered the other lane's slot while the other lane has no op that can take one, so a lane takes
    both last slots in consecutive cycles, and then no slot is offered. While both lanes may take, a lane is
    offered only its own register."""
    await setup(dut, seed=25)
    slots = []
    for index in range(WB_SLOTS - 2):
        slots.append(await send_line(dut, "ing", 0x3600 + index, [index, index], keep=1))
    await ReadOnly()
    assert int(dut.mem_pipe_wb_free.value) == 3 and not int(dut.u_wb_buf.writer_slot_valid.value)
    own = [lane_field(dut.mem_pipe_wb_slot, lane, SLOT_W) for lane in range(2)]

    # both lanes may take: lane 0 empties its register and sees no slot while lane 1 keeps its own
    await FallingEdge(dut.clk)
    dut.pipe_mem_wb_take_valid_s3.value = 1
    dut.pipe_mem_wb_take_s3.value = pack_slot_line(own[0], 0x3680)
    await FallingEdge(dut.clk)
    dut.pipe_mem_wb_take_valid_s3.value = 0
    assert int(dut.mem_pipe_wb_free.value) == 2
    assert lane_field(dut.mem_pipe_wb_slot, 1, SLOT_W) == own[1]

    # lane 1 has no op that can take: lane 0 is offered its slot in the same cycle
    dut.pipe_mem_wb_may_take_s3.value = 1
    await ReadOnly()
    assert int(dut.mem_pipe_wb_free.value) == 3
    assert lane_field(dut.mem_pipe_wb_slot, 0, SLOT_W) == own[1]
    await FallingEdge(dut.clk)
    dut.pipe_mem_wb_take_valid_s3.value = 1
    dut.pipe_mem_wb_take_s3.value = pack_slot_line(own[1], 0x3681)
    await FallingEdge(dut.clk)
    dut.pipe_mem_wb_take_valid_s3.value = 0
    dut.pipe_mem_wb_may_take_s3.value = 3
    for _ in range(4):
        await ReadOnly()
        assert int(dut.mem_pipe_wb_free.value) == 0 and not int(dut.u_wb_buf.writer_slot_valid.value)
        await FallingEdge(dut.clk)

    # the victim lines reach memory, and their B brings the lanes' offers back before the writers' slot
    for victim_slot, line in ((own[0], 0x3680), (own[1], 0x3681)):
        await FallingEdge(dut.clk)
        dut.llc_mem_wb_wr.value = pack_llc_line(victim_slot, 0, [line, line])
        dut.llc_mem_wb_wr_valid.value = 1
        await wait_for(dut, lambda: int(dut.mem_llc_wb_wr_ready.value))
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_wr_valid.value = 0
    await wait_for(dut, lambda: int(dut.mem_pipe_wb_free.value) == 3, limit=200)
    assert not int(dut.u_wb_buf.writer_slot_valid.value), "the writers hold one of the last two free slots"
    await FallingEdge(dut.clk)
    for slot in slots:
        await slice_read(dut, slot)
        await slice_done(dut, slot, bus="rd" if slot % 2 else "wr", sub=slot % 2)
    await wait_idle(dut)


@cocotb.test()
async def kept_slot_freed_on_done(dut):
    """With every slot but the two offered ones kept, a further WriteBack waits. A slot read by the data unit
    stays taken through dones of other ops and frees only at the done of its own op, and the waiting WriteBack
    then takes it."""
    await setup(dut, seed=23)
    slots = []
    for index in range(WB_SLOTS - 2):
        slots.append(await send_line(dut, "ing", 0x3400 + index, [index, index], keep=1))
    assert len(set(slots)) == WB_SLOTS - 2
    await ReadOnly()
    offers = {lane_field(dut.mem_pipe_wb_slot, lane, SLOT_W) for lane in range(2)}
    assert int(dut.mem_pipe_wb_free.value) == 3 and not offers & set(slots)
    await FallingEdge(dut.clk)
    dut.ing_mem_wb.value = pack_wb(0x34FF, 0, 0x77, 0, 1)
    dut.ing_mem_wb_valid.value = 1
    await ClockCycles(dut.clk, 5)
    await ReadOnly()
    assert not int(dut.mem_ing_wb_ready.value)
    line, _ = await slice_read(dut, slots[10])
    assert line == [10, 10]
    await slice_done(dut, slots[10], kind=LLC_OP_HIT_READ, bus="rd")
    await slice_done(dut, slots[10], kind=LLC_OP_VICTIM_READ, bus="rd", sub=1)
    for _ in range(5):
        await ReadOnly()
        assert not int(dut.mem_ing_wb_ready.value), "slot freed by the done of another op"
        await FallingEdge(dut.clk)
    await slice_done(dut, slots[10], sub=1)
    await wait_for(dut, lambda: int(dut.mem_ing_wb_ready.value), limit=6)
    assert int(dut.mem_ing_wb_slot.value) == slots[10]
    await FallingEdge(dut.clk)
    dut.ing_mem_wb.value = pack_wb(0x34FF, 1, 0x78, 0, 1)
    await wait_for(dut, lambda: int(dut.mem_ing_wb_ready.value))
    await FallingEdge(dut.clk)
    dut.ing_mem_wb_valid.value = 0
    for slot in slots:
        await slice_read(dut, slot)
        await slice_done(dut, slot, bus="rd" if slot % 2 else "wr", sub=slot % 2)
    await wait_idle(dut)


@cocotb.test()
async def snapshot_waits_for_b(dut):
    """The snapshot holds its busy flag until every slot joined by then has its B, whatever joins later."""
    await setup(dut, seed=24, ram=False)
    dut.m_axi_awready.value = 1
    dut.m_axi_wready.value = 1
    ids = []

    async def watch_aw():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_awvalid.value):
                ids.append(int(dut.m_axi_awid.value))

    cocotb.start_soon(watch_aw())
    await send_line(dut, "snp", 0x3500, [1, 1])
    wb_slot = await send_line(dut, "ing", 0x3501, [2, 2], keep=1)
    await s3_slot_op(dut, "join", 0, wb_slot, 0x3501)
    kept_slot = await send_line(dut, "ing", 0x3502, [3, 3], keep=1)
    await ClockCycles(dut.clk, 8)
    assert len(ids) == 2
    await FallingEdge(dut.clk)
    dut.rcfg_mem_wb_snap.value = 1
    await FallingEdge(dut.clk)
    dut.rcfg_mem_wb_snap.value = 0
    await send_line(dut, "snp", 0x3503, [4, 4])
    await ClockCycles(dut.clk, 8)
    assert len(ids) == 3
    for slot in ids:
        await ReadOnly()
        assert int(dut.mem_rcfg_wb_snap_busy.value), "snapshot ended before its last B"
        await FallingEdge(dut.clk)
        dut.m_axi_bid.value = slot
        dut.m_axi_bresp.value = AXI_RESP_OKAY
        dut.m_axi_bvalid.value = 1
        await FallingEdge(dut.clk)
        dut.m_axi_bvalid.value = 0
        if slot == ids[1]:
            await ClockCycles(dut.clk, 3)
            await ReadOnly()
            assert not int(dut.mem_rcfg_wb_snap_busy.value), "snapshot held by a write joined after it"
            await FallingEdge(dut.clk)
            break
    await FallingEdge(dut.clk)
    dut.m_axi_bid.value = ids[2]
    dut.m_axi_bvalid.value = 1
    await FallingEdge(dut.clk)
    dut.m_axi_bvalid.value = 0
    await slice_read(dut, kept_slot)
    await slice_done(dut, kept_slot)
    await wait_idle(dut)


@cocotb.test()
async def bypass_hit_reads(dut):
    """A bypass read that hit makes no AR. Its line from the data unit leaves as two bypass beats with the
    line's error flag and completes the read, and no memory error is logged. Other lines go into their
    line-data slot, not while a snoop beat writes it."""
    await setup(dut, seed=25, ram=False)
    monitor = ErrorMonitor(dut)
    beats_seen = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.mem_byp_r_valid.value):
                beats_seen.append(unpack_byp_r(int(dut.mem_byp_r.value)))
            assert not int(dut.m_axi_arvalid.value), "bypass read that hit made an AR"

    cocotb.start_soon(watch())
    for index, (entry, piece, err) in enumerate([(7, 3, 0), (8, 4, 1)]):
        await FallingEdge(dut.clk)
        dut.pipe_mem_rd_s3.value = pack_rd(entry, 0x3600 + index, 1, piece, 1)
        dut.pipe_mem_rd_valid_s3.value = 1
        await FallingEdge(dut.clk)
        dut.pipe_mem_rd_valid_s3.value = 0
        await ClockCycles(dut.clk, 6)
        line = [0x100 + index, 0x200 + index]
        await FallingEdge(dut.clk)
        dut.llc_mem_ldb.value = pack_llc_line(entry, err, line)
        dut.llc_mem_ldb_valid.value = 1
        await wait_for(dut, lambda: int(dut.mem_llc_ldb_ready.value))
        await FallingEdge(dut.clk)
        dut.llc_mem_ldb_valid.value = 0
        await ClockCycles(dut.clk, 4)
        assert [(b["piece"], b["beat"], b["err"], b["data"]) for b in beats_seen[-2:]] == \
            [(piece, 0, err, line[0]), (piece, 1, err, line[1])]
        assert monitor.done[-1] == (entry, err)
    assert len(beats_seen) == 4 and len(monitor.done) == 2
    assert not monitor.events, "a slice error logged as a memory error"

    # a line into a line-data slot waits for a snoop beat of the same cycle
    await FallingEdge(dut.clk)
    dut.snp_mem_ldb.value = pack_ldb_wr(20, 0, 0x55)
    dut.snp_mem_ldb_valid.value = 1
    dut.llc_mem_ldb.value = pack_llc_line(9, 0, [0x300, 0x301])
    dut.llc_mem_ldb_valid.value = 1
    await ReadOnly()
    assert not int(dut.mem_llc_ldb_ready.value)
    await FallingEdge(dut.clk)
    dut.snp_mem_ldb_valid.value = 0
    await wait_for(dut, lambda: int(dut.mem_llc_ldb_ready.value), limit=3)
    await FallingEdge(dut.clk)
    dut.llc_mem_ldb_valid.value = 0
    assert await router_line(dut, 9) == [0x300, 0x301]
    assert len(monitor.done) == 2, "a line into its slot reported as a read"


@cocotb.test()
async def kept_bypass_b_on_done(dut):
    """A kept bypass line is done for the tracker once both beats are in, makes no AW, and its B goes to the
    bypass unit at the done of the data op on its slot, with that done's error flag."""
    ram = await setup(dut, seed=26)
    kept = []
    cocotb.start_soon(watch_kept(dut, kept))
    for piece, err, bus in [(6, 1, "rd"), (7, 0, "wr")]:
        slot = await send_line(dut, "byp", 0x3700 + piece, [piece, piece], keep=1, entry=30 + piece, piece=piece,
                               strobes=[0xF, 0xF0])
        seen = {"done": None, "b": None, "aw": False}
        for _ in range(10):
            await ReadOnly()
            if int(dut.mem_trk_byp_wr_done_valid.value):
                seen["done"] = int(dut.mem_trk_byp_wr_done_entry.value)
            await FallingEdge(dut.clk)
        assert seen["done"] == 30 + piece
        assert kept[-1] == (1, {"entry": 30 + piece, "slot": slot})
        await slice_read(dut, slot)
        for _ in range(10):
            await FallingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.mem_byp_b_valid.value), "B before the data unit's done"
        await slice_done(dut, slot, kind=LLC_OP_MERGE, err=err, bus=bus, sub=1)
        for _ in range(6):
            await ReadOnly()
            if int(dut.mem_byp_b_valid.value):
                seen["b"] = int(dut.mem_byp_b.value)
            seen["aw"] |= bool(int(dut.m_axi_awvalid.value))
            await FallingEdge(dut.clk)
        assert seen["b"] == (piece << 1) | err
        assert not seen["aw"]
    await wait_idle(dut)
    assert ram_line(ram, 0x3706) == [0, 0]


@cocotb.test()
async def llc_slot_joins_at_s3(dut):
    """DR21: a WriteBack of line Z waits kept in its slot while a victim of Z, with older data, is taken in S3.
    The WriteBack joins at its release's S3 behind the victim, so memory ends with the WriteBack's data, and a
    read after the join waits for both writes and returns it."""
    ram = await setup(dut, seed=27)
    rng = random.Random(27)
    newer = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
    older = [rng.getrandbits(BEAT_W), rng.getrandbits(BEAT_W)]
    aw_seen = []

    async def watch_aw():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                aw_seen.append(int(dut.m_axi_awid.value))

    cocotb.start_soon(watch_aw())
    # W held back, so both writes wait in the buffer and only their order decides memory
    ram.write_if.w_channel.set_pause_generator(itertools.cycle([1] * 60 + [0] * 4))
    wb_slot = await send_line(dut, "ing", 0x3800, newer, keep=1)
    await FallingEdge(dut.clk)
    victim_slot = lane_field(dut.mem_pipe_wb_slot, 0, SLOT_W)
    await s3_slot_op(dut, "take", 0, victim_slot, 0x3800)
    await ClockCycles(dut.clk, 3)
    await s3_slot_op(dut, "join", 1, wb_slot, 0x3800)
    dut.pipe_mem_rd_s3.value = pack_rd(4, 0x3800)
    dut.pipe_mem_rd_valid_s3.value = 1
    await FallingEdge(dut.clk)
    dut.pipe_mem_rd_valid_s3.value = 0
    await ClockCycles(dut.clk, 6)
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_wr.value = pack_llc_line(victim_slot, 0, older)
    dut.llc_mem_wb_wr_valid.value = 1
    await wait_for(dut, lambda: int(dut.mem_llc_wb_wr_ready.value))
    await FallingEdge(dut.clk)
    dut.llc_mem_wb_wr_valid.value = 0
    await wait_for(dut, lambda: int(dut.mem_trk_rd_done_valid.value), limit=1000)
    assert aw_seen == [victim_slot, wb_slot], f"AW order {aw_seen}"
    assert await router_line(dut, 4) == newer
    await wait_idle(dut)
    assert ram_line(ram, 0x3800) == newer
