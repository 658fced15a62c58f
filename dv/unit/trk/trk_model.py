from dataclasses import dataclass, field

LINE_W = 34
REQ_ID_W = 4
PIECE_W = 4
PAGE_LINE_LSB = 6
SWEEP_BI_MAX = 8

OP_REQ, OP_REL, OP_BYP, OP_SWP = 0, 1, 2, 3
RSP_DATA_E, RSP_DATA_S, RSP_COMP_E = 0, 1, 2
SNP_SHARED, SNP_INVALID = 0, 1
FREE, WAITING, PARKED, ACTIVE, SWEEP = "free", "waiting", "parked", "active", "sweep"
BI_RESERVED = 4


@dataclass
class Config:
    cores: int
    entries: int

    @property
    def core_w(self):
        return max(1, (self.cores - 1).bit_length())

    @property
    def trk_w(self):
        return (self.entries - 1).bit_length()

    @property
    def general(self):
        return self.entries - BI_RESERVED


CONFIGS = {"formal": Config(cores=4, entries=16), "full": Config(cores=16, entries=64),
           "layout": Config(cores=16, entries=64)}


def layouts(cfg):
    """Packed struct layouts, most significant field first."""
    tw, cw, nc = cfg.trk_w, cfg.core_w, cfg.cores
    return {
        "alloc": [("entry", tw), ("byp", 1), ("byp_write", 1), ("piece", PIECE_W), ("core", cw),
                  ("opcode", 2), ("id", REQ_ID_W), ("line", LINE_W)],
        "search": [("kind", 2), ("entry", tw), ("line", LINE_W)],
        "update": [
            ("kind", 2), ("entry", tw), ("line", LINE_W), ("park", 1), ("park_for_bi", 1),
            ("core", cw), ("rsp_opcode", 2), ("need_data", 1), ("mem_read_s3", 1),
            ("owner_snooped", 1), ("owner", cw), ("snp_opcode", 1), ("snp_targets", nc),
            ("bi_valid", 1), ("bi_line", LINE_W), ("bi_targets", nc), ("bi_owned", 1),
            ("bi_owner", cw), ("bi_sweep", 1), ("bi_snp_opcode", 1), ("rel_core", cw),
            ("rel_hit", 1),
        ],
        "snp_start": [
            ("entry", tw), ("is_bi", 1), ("line", LINE_W), ("opcode", 1), ("targets", nc),
            ("owner_snooped", 1), ("owner", cw), ("want_data", 1),
        ],
        "snp_done": [("entry", tw), ("data_in_slot", 1), ("dirty", 1)],
        "mem_rd": [("entry", tw), ("byp", 1), ("piece", PIECE_W), ("line", LINE_W)],
        "mem_done": [("entry", tw), ("err", 1)],
        "rsp": [("entry", tw), ("core", cw), ("opcode", 2), ("id", REQ_ID_W), ("err", 1)],
        "go": [("piece", PIECE_W), ("entry", tw)],
        "range": [("valid", 1), ("base", 28), ("limit", 28)],
    }


def pack(layout, values):
    word = 0
    for name, width in layout:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    values = {}
    position = sum(width for _, width in layout)
    for name, width in layout:
        position -= width
        values[name] = (word >> position) & ((1 << width) - 1)
    return values


def page_of(line):
    return line >> PAGE_LINE_LSB


@dataclass
class Entry:
    state: str = FREE
    line: int = 0
    core: int = 0
    opcode: int = 0
    req_id: int = 0
    age: int = 0
    byp: bool = False
    byp_write: bool = False
    piece: int = 0
    bi_wait: bool = False
    rsp_opcode: int = 0
    need_data: bool = False
    read_s3: bool = False
    snp_busy: bool = False
    mem_busy: bool = False
    read_wanted: bool = False
    data_ok: bool = False
    err: bool = False
    rsp_sent: bool = False
    go_due: bool = False
    go_seen: bool = False
    targets: int = 0
    done: int = -1  # cycle of completion, waiting for the free pick
    started: bool = False
    parks: int = 0
    replays: int = 0


@dataclass
class Bi:
    line: int
    targets: int = 0
    opcode: int = SNP_INVALID
    entry: int = -1  # learned when its snoop starts


@dataclass
class TrackerModel:
    cfg: Config
    entries: dict = field(default_factory=dict)
    bis: list = field(default_factory=list)
    admitted: int = 0
    activation_order: dict = field(default_factory=dict)

    def __post_init__(self):
        self.entries = {i: Entry() for i in range(self.cfg.general)}

    # QUERIES ON THE STATE AT THE START OF A CYCLE
    def line_holders(self, line):
        return [i for i, e in self.entries.items() if e.state == ACTIVE and e.line == line]

    def sweep_bis(self, line=None):
        return [i for i, e in self.entries.items()
                if e.state == SWEEP and (line is None or e.line == line)]

    def bi_of(self, line):
        return [b for b in self.bis if b.line == line] + self.sweep_bis(line)

    def hazard(self, entry, line, update, update2):
        """Hazard of a lookup in S3, with the S4 outcome of the ops directly ahead in both lanes."""
        if self.line_holders(line) or self.bi_of(line):
            return True
        age = self.entries[entry].age
        for e in self.entries.values():
            if e.state in (WAITING, PARKED) and e.line == line and e.age < age:
                return True
        if update is not None and update["kind"] in (OP_REQ, OP_BYP) and not update["park"]:
            if update["line"] == line:
                return True
            if update["bi_valid"] and update["bi_line"] == line:
                return True
        if update2 is not None and update2["kind"] == OP_SWP and update2["bi_valid"]:
            if update2["bi_line"] == line:
                return True
        return False

    def bi_allowed(self, entry, update):
        """Whether a BI entry may be handed to the op in S3 (reserved entry free, none kept)."""
        in_use = len(self.bis)
        waiters = {i for i, e in self.entries.items() if e.bi_wait}
        if update is not None and update["kind"] in (OP_REQ, OP_BYP):
            if update["park"] and update["park_for_bi"]:
                waiters.add(update["entry"])
            else:
                waiters.discard(update["entry"])
            if not update["park"]:
                in_use += update["bi_valid"]
        age = self.entries[entry].age
        if any(self.entries[w].age < age for w in waiters):
            return False
        return in_use < BI_RESERVED

    def relseen(self, line):
        general = {i for i in self.line_holders(line) if not self.entries[i].byp}
        general |= set(self.sweep_bis(line))
        return general, len([b for b in self.bis if b.line == line])

    def live_lines(self):
        lines = [e.line for e in self.entries.values() if e.state != FREE]
        return lines + [b.line for b in self.bis]

    def req_cores(self):
        mask = 0
        for e in self.entries.values():
            if e.state in (WAITING, PARKED, ACTIVE) and not e.byp:
                mask |= 1 << e.core
        return mask

    def snp_cores(self):
        mask = 0
        for e in self.entries.values():
            if (e.state == ACTIVE and e.snp_busy) or e.state == SWEEP:
                mask |= e.targets
        for b in self.bis:
            mask |= b.targets
        return mask

    def sweep_count(self):
        return len(self.sweep_bis())

    # EVENTS, APPLIED AT THE END OF A CYCLE
    def alloc(self, entry, core, opcode, req_id, line, byp=False, byp_write=False, piece=0):
        e = self.entries[entry]
        assert e.state == FREE, f"admission into busy entry {entry} ({e.state})"
        self.entries[entry] = Entry(WAITING, line, core, opcode, req_id, self.admitted,
                                    bool(byp), bool(byp and byp_write), piece)
        self.admitted += 1

    def replay(self, entry):
        e = self.entries[entry]
        assert e.state == PARKED, f"replay of entry {entry} in state {e.state}"
        e.replays += 1
        assert e.replays == e.parks, f"entry {entry} replayed {e.replays} times for {e.parks} parks"
        e.state = WAITING

    def update(self, u, cycle):
        e = self.entries[u["entry"]]
        assert e.state == WAITING
        assert (u["kind"] == OP_BYP) == e.byp, f"update kind {u['kind']} for entry {u['entry']}"
        if u["park"]:
            e.state = PARKED
            e.parks += 1
            e.bi_wait = bool(u["park_for_bi"])
            return
        assert not self.line_holders(e.line) and not self.bi_of(e.line), "two holders of a line"
        self.activation_order.setdefault(e.line, []).append(e.age)
        e.state = ACTIVE
        e.bi_wait = False
        e.rsp_opcode = u["rsp_opcode"]
        e.need_data = bool(u["need_data"])
        e.read_s3 = bool(u["mem_read_s3"])
        e.snp_busy = u["snp_targets"] != 0
        e.targets = u["snp_targets"]
        e.mem_busy = e.read_s3
        if e.byp:
            e.read_wanted = not e.byp_write and not e.read_s3
            e.go_due = e.byp_write
        if u["bi_valid"]:
            self.bis.append(Bi(u["bi_line"], u["bi_targets"], u["bi_snp_opcode"]))

    def sweep_birth(self, entry, u):
        e = self.entries[entry]
        assert e.state == FREE, f"sweep BI born in entry {entry} ({e.state})"
        assert self.sweep_count() < SWEEP_BI_MAX, "too many sweep BIs"
        self.entries[entry] = Entry(SWEEP, u["bi_line"], u["bi_owner"], targets=u["bi_targets"])
        self.entries[entry].opcode = u["bi_snp_opcode"]

    def bi_started(self, start):
        entry, line = start["entry"], start["line"]
        assert not self.line_holders(line), f"BI on line {line:#x} snooped before its request freed"
        snooping = [i for i in self.sweep_bis(line) if i != entry and self.entries[i].started]
        snooping += [b.entry for b in self.bis if b.line == line and b.entry >= 0]
        assert not snooping, f"BI on line {line:#x} snooped while BI entry {snooping[0]} of the line still snoops"
        if entry < self.cfg.general:
            e = self.entries[entry]
            assert e.state == SWEEP and not e.started and e.line == line, f"sweep start {entry}"
            assert start["opcode"] == e.opcode and start["targets"] == e.targets
            e.started = True
            return
        bis = [b for b in self.bis if b.line == line and b.entry < 0]
        assert len(bis) == 1, f"BI start for line {line:#x} without a BI"
        assert start["opcode"] == bis[0].opcode, "BI snoop opcode"
        bis[0].entry = entry

    def snoop_done(self, entry, data_in_slot, cycle):
        if entry >= self.cfg.general:
            bis = [b for b in self.bis if b.entry == entry]
            assert len(bis) == 1, f"snoop done of unknown BI entry {entry}"
            self.bis.remove(bis[0])
            return
        e = self.entries[entry]
        if e.state == SWEEP:
            assert e.started and e.done < 0
            e.done = cycle
            return
        assert e.state == ACTIVE and e.snp_busy
        e.snp_busy = False
        if data_in_slot:
            e.data_ok = True
        elif e.need_data and not e.read_s3:
            e.read_wanted = True

    def read_issued(self, read):
        e = self.entries[read["entry"]]
        assert e.state == ACTIVE and e.read_wanted, f"unexpected deferred read of {read['entry']}"
        assert read["line"] == e.line and read["byp"] == int(e.byp)
        if e.byp:
            assert read["piece"] == e.piece
        e.read_wanted = False
        e.mem_busy = True

    def read_done(self, entry, err, cycle):
        e = self.entries[entry]
        assert e.state == ACTIVE and e.mem_busy
        e.mem_busy = False
        e.data_ok = True
        e.err |= bool(err)
        if e.byp:
            e.done = cycle

    def write_go(self, go):
        e = self.entries[go["entry"]]
        assert e.state == ACTIVE and e.byp_write and e.go_due, f"write go of entry {go['entry']}"
        assert go["piece"] == e.piece
        e.go_due = False
        e.go_seen = True

    def write_done(self, entry, cycle):
        e = self.entries[entry]
        assert e.state == ACTIVE and e.go_seen and e.done < 0
        e.done = cycle

    def response(self, rsp):
        e = self.entries[rsp["entry"]]
        assert e.state == ACTIVE and not e.rsp_sent and not e.byp
        assert not e.snp_busy and not e.mem_busy and not e.read_wanted
        assert e.data_ok or not e.need_data
        expected = (e.core, e.rsp_opcode, e.req_id, int(e.err))
        seen = (rsp["core"], rsp["opcode"], rsp["id"], rsp["err"])
        assert seen == expected, f"response {seen} for entry {rsp['entry']}, model {expected}"
        e.rsp_sent = True

    def router_done(self, entry, cycle):
        e = self.entries[entry]
        assert e.state == ACTIVE and e.rsp_sent and e.done < 0
        e.done = cycle

    def free(self, entry, cycle):
        e = self.entries[entry]
        assert e.state in (ACTIVE, SWEEP) and e.done >= 0, f"free of entry {entry} not complete"
        e.state = FREE
        e.done = -1

    def check_frees(self, cycle, bound=24):
        for i, e in self.entries.items():
            if e.done >= 0:
                assert cycle - e.done < bound, f"entry {i} complete at {e.done}, not freed"

    def busy(self):
        return any(e.state != FREE for e in self.entries.values()) or bool(self.bis)

    def check_line_order(self):
        for line, order in self.activation_order.items():
            assert order == sorted(order), f"line {line:#x} activated out of admission order"
