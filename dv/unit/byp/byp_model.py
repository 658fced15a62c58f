import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

BEAT_BYTES = 32
BEAT_W = 256
LINE_W = 34
PIECE_W = 4
PIECES = 16
TRK_W = 6
STRB_W = 32
PAGE_W = 28
NUM_BANKS = 2
INCR, WRAP, FIXED = 1, 2, 0
OKAY, SLVERR, DECERR = 0, 2, 3


def beat_addresses(addr, length, size, burst):
    """Address of every beat of a burst, as the AXI4 rules give it."""
    count = length + 1
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    if burst == FIXED:
        return [addr] * count
    if burst == INCR:
        return [addr] + [aligned + i * nbytes for i in range(1, count)]
    container = nbytes * count
    lower = addr & ~(container - 1)
    out = []
    current = addr
    for _ in range(count):
        out.append(current)
        current += nbytes
        if current >= lower + container:
            current = lower
    return out


def beat_lanes(addr, size):
    """Byte lanes of one beat at addr."""
    nbytes = 1 << size
    aligned = addr & ~(nbytes - 1)
    return list(range(addr % BEAT_BYTES, (aligned % BEAT_BYTES) + nbytes))


def burst_is_legal(addr, length, size, burst):
    if size > 5 or burst not in (INCR, WRAP, FIXED):
        return False
    if burst == WRAP:
        return length in (1, 3, 7, 15) and addr % (1 << size) == 0
    if burst == FIXED:
        return length <= 15
    aligned = addr & ~((1 << size) - 1)
    return (aligned % 4096) + ((length + 1) << size) <= 4096


class Memory:
    """Byte image; bytes never written read as a pattern of their address."""

    def __init__(self):
        self.bytes = {}

    def get(self, addr):
        return self.bytes.get(addr, (addr * 7 + (addr >> 8) + 3) & 0xFF)

    def line(self, line):
        base = line * 64
        return [sum(self.get(base + half * 32 + j) << (8 * j) for j in range(32)) for half in range(2)]

    def write_line(self, line, beats, strobes):
        base = line * 64
        for half in range(2):
            for j in range(32):
                if (strobes[half] >> j) & 1:
                    self.bytes[base + half * 32 + j] = (beats[half] >> (8 * j)) & 0xFF


class BankModel:
    """Ingress arbiters, trackers and memory masters of both banks as the bypass unit sees them.

    Pieces of a bank are taken with random ready and become active in age order per line, as the hazard
    CAM orders them. A write piece gets its go, sends two beats into the memory image and gets its B
    later. A read piece gets two beats of the image after a latency.
    """

    def __init__(self, dut, memory, seed, ready_rate=0.7, latency=(4, 30), b_latency=(2, 40), wb_ready_rate=0.8):
        self.dut = dut
        self.memory = memory
        self.rng = random.Random(seed)
        self.ready_rate = ready_rate
        self.latency = latency
        self.b_latency = b_latency
        self.wb_ready_rate = wb_ready_rate
        self.cycle = 0
        self.pieces = [[] for _ in range(NUM_BANKS)]  # live pieces in age order
        self.free_entries = [list(range(1 << TRK_W)) for _ in range(NUM_BANKS)]
        self.read_err_lines = set()
        self.write_err_lines = set()
        self.taken = []  # (bank, write, line) of every piece taken
        self.errors = []
        self.stop = False
        self.hold_ready = False
        self.drive_ready = [0] * NUM_BANKS
        self.drive_wb_ready = [0] * NUM_BANKS
        self.now_go = [None] * NUM_BANKS
        self.now_r = [None] * NUM_BANKS
        self.now_b = [None] * NUM_BANKS
        cocotb.start_soon(self.run())

    def idle(self):
        return not any(self.pieces)

    def reset(self):
        self.now_go = [None] * NUM_BANKS
        self.now_r = [None] * NUM_BANKS
        self.now_b = [None] * NUM_BANKS
        self.pieces = [[] for _ in range(NUM_BANKS)]
        self.free_entries = [list(range(1 << TRK_W)) for _ in range(NUM_BANKS)]

    def _pack(self, values, width):
        out = 0
        for bank, value in enumerate(values):
            out |= (value or 0) << (bank * width)
        return out

    def _unpack(self, value, width, bank):
        return (value >> (bank * width)) & ((1 << width) - 1)

    def drive(self):
        dut = self.dut
        go_valid = 0
        go = [0] * NUM_BANKS
        r_valid = 0
        r = [0] * NUM_BANKS
        b_valid = 0
        b = [0] * NUM_BANKS
        for bank in range(NUM_BANKS):
            self.drive_ready[bank] = int(not self.hold_ready and self.rng.random() < self.ready_rate)
            self.drive_wb_ready[bank] = int(self.rng.random() < self.wb_ready_rate)
            self.now_go[bank] = self.now_r[bank] = self.now_b[bank] = None
            self._activate(bank)
            for piece in self.pieces[bank]:
                if piece["state"] == "go" and piece["at"] <= self.cycle and self.now_go[bank] is None:
                    self.now_go[bank] = piece
                if piece["state"] == "rbeats" and piece["at"] <= self.cycle and self.now_r[bank] is None:
                    self.now_r[bank] = piece
                if piece["state"] == "b" and piece["at"] <= self.cycle and self.now_b[bank] is None:
                    self.now_b[bank] = piece
            if self.now_go[bank] is not None:
                piece = self.now_go[bank]
                go_valid |= 1 << bank
                go[bank] = (((piece["piece"] << TRK_W) | piece["entry"]) << 1) | piece["keep"]
            if self.now_r[bank] is not None:
                piece = self.now_r[bank]
                beat = piece["beat"]
                err = int(piece["line"] in self.read_err_lines and beat == 1)
                r_valid |= 1 << bank
                r[bank] = (((piece["piece"] << 1 | beat) << 1 | err) << BEAT_W) | piece["data"][beat]
            if self.now_b[bank] is not None:
                piece = self.now_b[bank]
                b_valid |= 1 << bank
                b[bank] = (piece["piece"] << 1) | int(piece["line"] in self.write_err_lines)
        dut.ing_byp_piece_ready.value = self._pack(self.drive_ready, 1)
        dut.mem_byp_wb_ready.value = self._pack(self.drive_wb_ready, 1)
        dut.trk_byp_wr_go_valid.value = go_valid
        dut.trk_byp_wr_go.value = self._pack(go, PIECE_W + TRK_W + 1)
        dut.mem_byp_r_valid.value = r_valid
        dut.mem_byp_r.value = self._pack(r, PIECE_W + 2 + BEAT_W)
        dut.mem_byp_b_valid.value = b_valid
        dut.mem_byp_b.value = self._pack(b, PIECE_W + 1)

    def _activate(self, bank):
        busy_lines = set()
        for piece in self.pieces[bank]:
            if piece["state"] == "wait" and piece["line"] not in busy_lines:
                piece["state"] = "go" if piece["write"] else "read"
                piece["at"] = self.cycle + self.rng.randint(*self.latency)
            if piece["state"] == "read" and piece["at"] <= self.cycle:
                piece["data"] = self.memory.line(piece["line"])
                piece["state"] = "rbeats"
                piece["beat"] = 0
            if piece["state"] not in ("b", "done"):
                busy_lines.add(piece["line"])

    def sample(self):
        dut = self.dut
        piece_valid = int(dut.byp_ing_piece_valid.value)
        piece_value = int(dut.byp_ing_piece.value)
        wb_valid = int(dut.byp_mem_wb_valid.value)
        wb_value = int(dut.byp_mem_wb.value)
        wb_width = TRK_W + PIECE_W + LINE_W + 1 + 1 + STRB_W + BEAT_W
        for bank in range(NUM_BANKS):
            if (piece_valid >> bank) & 1 and self.drive_ready[bank]:
                value = self._unpack(piece_value, 1 + PIECE_W + LINE_W, bank)
                write = value >> (PIECE_W + LINE_W)
                index = (value >> LINE_W) & (PIECES - 1)
                line = value & ((1 << LINE_W) - 1)
                if line & 1 != bank:
                    self.errors.append(f"piece of line {line:#x} at bank {bank}")
                if any(p["piece"] == index and p["write"] == write for p in self.pieces[bank]):
                    self.errors.append(f"bank {bank} piece {index} reused while live")
                entry = self.free_entries[bank].pop(self.rng.randrange(len(self.free_entries[bank])))
                # a write piece that hit the slice has its beats marked for it
                keep = int(write and self.rng.random() < 0.5)
                self.pieces[bank].append({"write": write, "piece": index, "line": line, "entry": entry,
                                          "keep": keep, "state": "wait", "at": 0, "beats": [], "beat": 0})
                self.taken.append((bank, write, line))
            if self.now_go[bank] is not None:
                self.now_go[bank]["state"] = "beats"
            if self.now_r[bank] is not None:
                piece = self.now_r[bank]
                if piece["beat"] == 0:
                    piece["beat"] = 1
                    piece["at"] = self.cycle + self.rng.choice([1, 1, 2, 5])
                else:
                    self._free(bank, piece)
            if self.now_b[bank] is not None:
                self._free(bank, self.now_b[bank])
            if (wb_valid >> bank) & 1 and self.drive_wb_ready[bank]:
                value = self._unpack(wb_value, wb_width, bank)
                data = value & ((1 << BEAT_W) - 1)
                value >>= BEAT_W
                strb = value & ((1 << STRB_W) - 1)
                value >>= STRB_W
                keep = value & 1
                value >>= 1
                last = value & 1
                value >>= 1
                line = value & ((1 << LINE_W) - 1)
                value >>= LINE_W
                index = value & (PIECES - 1)
                entry = value >> PIECE_W
                match = [p for p in self.pieces[bank] if p["write"] and p["piece"] == index and p["state"] == "beats"]
                if not match:
                    self.errors.append(f"bank {bank} write beat for piece {index} without go")
                    continue
                piece = match[0]
                if entry != piece["entry"] or line != piece["line"] or last != len(piece["beats"]) \
                        or keep != piece["keep"]:
                    self.errors.append(f"bank {bank} piece {index}: beat fields differ")
                piece["beats"].append((data, strb))
                if last:
                    self.memory.write_line(line, [piece["beats"][0][0], data], [piece["beats"][0][1], strb])
                    piece["state"] = "b"
                    piece["at"] = self.cycle + self.rng.randint(*self.b_latency)

    def _free(self, bank, piece):
        self.pieces[bank].remove(piece)
        self.free_entries[bank].append(piece["entry"])

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()
