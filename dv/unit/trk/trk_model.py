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
WB_SLOT_W = 6
LLC_WAY_W = 3
LLC_OP_HIT_READ, LLC_OP_VICTIM_READ, LLC_OP_WRITE, LLC_OP_FILL, LLC_OP_MERGE = range(5)
JOIN_CANCEL, JOIN_READ, JOIN_WRITE, JOIN_MERGE = range(4)


@dataclass
class Config:
    cores: int
    entries: int
    sets: int

    @property
    def set_w(self):
        return (self.sets - 1).bit_length()

    def set_of(self, line):
        return (line >> 1) & (self.sets - 1)

    @property
    def core_w(self):
        return max(1, (self.cores - 1).bit_length())

    @property
    def trk_w(self):
        return (self.entries - 1).bit_length()

    @property
    def general(self):
        return self.entries - BI_RESERVED


CONFIGS = {"formal": Config(cores=4, entries=16, sets=4),
           "full": Config(cores=16, entries=64, sets=1024),
           "layout": Config(cores=16, entries=64, sets=256)}


def layouts(cfg):
    """Packed struct layouts, most significant field first."""
    tw, cw, nc = cfg.trk_w, cfg.core_w, cfg.cores
    llc_line_w = cfg.set_w - 1 + LLC_WAY_W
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
            ("rel_hit", 1), ("llc_hit", 1), ("llc_way", LLC_WAY_W), ("llc_read_hit", 1),
            ("llc_pin", 1), ("llc_fill", 1), ("llc_later", 1), ("llc_bi_pin", 1),
            ("llc_bi_way", LLC_WAY_W), ("llc_rel_keep", 1),
        ],
        "snp_start": [
            ("entry", tw), ("is_bi", 1), ("line", LINE_W), ("opcode", 1), ("targets", nc),
            ("owner_snooped", 1), ("owner", cw), ("want_data", 1), ("llc_keep", 1),
        ],
        "snp_done": [("entry", tw), ("data_in_slot", 1), ("dirty", 1)],
        "mem_rd": [("entry", tw), ("byp", 1), ("piece", PIECE_W), ("line", LINE_W),
                   ("llc_hit", 1)],
        "mem_done": [("entry", tw), ("err", 1)],
        "rsp": [("entry", tw), ("core", cw), ("opcode", 2), ("id", REQ_ID_W), ("err", 1)],
        "go": [("piece", PIECE_W), ("entry", tw), ("llc_keep", 1)],
        "llc_done": [("kind", 3), ("pool", 1), ("entry", tw), ("slot", WB_SLOT_W),
                     ("line", llc_line_w), ("err", 1)],
        "kept": [("entry", tw), ("slot", WB_SLOT_W)],
        "join": [("entry", tw), ("kind", 2), ("slot", WB_SLOT_W)],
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
    pin: bool = False
    pin_way: int = 0
    merge: bool = False  # write piece that hit, completes on its merge
    later: "Later" = None


@dataclass
class Later:
    """An entry's one later LLC op: what it is, what it joins as, and whether it is over."""
    kind: str  # fill, owner, merge or bi
    open: bool = True
    join: int = -1  # join kind once the data or answer is in
    slot: int = -1  # kept slot once the memory master names it
    joined: bool = False
    base_pending: bool = False  # the entry's own completion came first


@dataclass
class Bi:
    line: int
    targets: int = 0
    opcode: int = SNP_INVALID
    entry: int = -1  # reserved entry that the tracker gave it
    started: bool = False
    pin: bool = False
    way: int = 0
    ended: bool = False
    later: Later = None
    done: int = -1


@dataclass
class Pin:
    entry_set: int
    way: int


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

    def pins(self, entry_set):
        """Ways of a set pinned by entries, as registered now."""
        ways = {e.pin_way for e in self.entries.values()
                if e.state in (ACTIVE, SWEEP) and e.pin and self.cfg.set_of(e.line) == entry_set}
        ways |= {b.way for b in self.bis if b.pin and self.cfg.set_of(b.line) == entry_set}
        return ways

    def holder(self, entry):
        """The entry or BI that a tracker entry number names."""
        if entry < self.cfg.general:
            return self.entries[entry]
        bis = [b for b in self.bis if b.entry == entry]
        assert len(bis) == 1, f"entry {entry} names no BI"
        return bis[0]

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

    def update(self, u, cycle, bi_entry=-1):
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
        # a hit read takes the place of the memory read
        e.read_s3 = e.read_s3 or bool(u["llc_read_hit"])
        e.mem_busy = e.read_s3
        e.pin = bool(u["llc_pin"])
        e.pin_way = u["llc_way"]
        e.merge = bool(e.byp and e.byp_write and u["llc_pin"])
        if u["llc_later"]:
            kind = "fill" if u["llc_fill"] else "merge" if e.merge else "owner"
            e.later = Later(kind, join=JOIN_MERGE if e.merge else -1)
        else:
            e.later = None
        if e.byp:
            e.read_wanted = not e.byp_write and not e.read_s3
            e.go_due = e.byp_write
        if u["bi_valid"]:
            pin = bool(u["llc_bi_pin"])
            assert bi_entry >= self.cfg.general, f"BI born in entry {bi_entry}"
            assert not any(b.entry == bi_entry for b in self.bis), f"BI entry {bi_entry} in use"
            self.bis.append(Bi(u["bi_line"], u["bi_targets"], u["bi_snp_opcode"], entry=bi_entry,
                               pin=pin, way=u["llc_bi_way"], later=Later("bi") if pin else None))

    def sweep_birth(self, entry, u):
        e = self.entries[entry]
        assert e.state == FREE, f"sweep BI born in entry {entry} ({e.state})"
        assert self.sweep_count() < SWEEP_BI_MAX, "too many sweep BIs"
        self.entries[entry] = Entry(SWEEP, u["bi_line"], u["bi_owner"], targets=u["bi_targets"])
        e = self.entries[entry]
        e.opcode = u["bi_snp_opcode"]
        e.pin = bool(u["llc_bi_pin"])
        e.pin_way = u["llc_bi_way"]
        e.later = Later("bi") if e.pin else None

    def bi_started(self, start):
        entry, line = start["entry"], start["line"]
        assert not self.line_holders(line), f"BI on line {line:#x} snooped before its request freed"
        snooping = [i for i in self.sweep_bis(line) if i != entry and self.entries[i].started]
        snooping += [b.entry for b in self.bis if b.line == line and b.started]
        assert not snooping, f"BI on line {line:#x} snooped while BI entry {snooping[0]} of the line still snoops"
        if entry < self.cfg.general:
            e = self.entries[entry]
            assert e.state == SWEEP and not e.started and e.line == line, f"sweep start {entry}"
            assert start["opcode"] == e.opcode and start["targets"] == e.targets
            assert start["llc_keep"] == int(e.later is not None), f"sweep start {entry} keep flag"
            e.started = True
            return
        bis = [b for b in self.bis if b.entry == entry]
        assert len(bis) == 1 and bis[0].line == line and not bis[0].started, \
            f"BI start for line {line:#x} in entry {entry} without its BI"
        assert start["opcode"] == bis[0].opcode, "BI snoop opcode"
        assert start["targets"] == bis[0].targets, "BI snoop targets"
        assert start["llc_keep"] == int(bis[0].pin), f"BI start {entry} keep flag"
        bis[0].started = True

    def bi_empty(self, entry, cycle):
        """A BI with no target ends without a snoop, once no request holds its line."""
        if entry < self.cfg.general:
            e = self.entries[entry]
            assert e.state == SWEEP and e.targets == 0 and e.done < 0, f"empty sweep BI {entry}"
            assert not self.line_holders(e.line), f"empty sweep BI {entry} ended before its request"
            if e.later is not None:
                e.later.join = JOIN_CANCEL
            self.complete_base(e, cycle)
            return
        b = self.holder(entry)
        assert b.targets == 0 and not b.ended, f"empty BI {entry}"
        assert not self.line_holders(b.line), f"empty BI {entry} ended before its request"
        b.ended = True
        if b.later is not None:
            b.later.join = JOIN_CANCEL
        else:
            b.done = cycle

    def snoop_done(self, entry, data_in_slot, dirty, cycle):
        if entry >= self.cfg.general:
            bis = [b for b in self.bis if b.entry == entry]
            assert len(bis) == 1, f"snoop done of unknown BI entry {entry}"
            b = bis[0]
            assert not b.ended
            b.ended = True
            if b.later is not None:
                b.later.join = JOIN_WRITE if dirty else JOIN_CANCEL
            else:
                b.done = cycle
            return
        e = self.entries[entry]
        if e.state == SWEEP:
            assert e.started and e.done < 0
            if e.later is not None:
                e.later.join = JOIN_WRITE if dirty else JOIN_CANCEL
            self.complete_base(e, cycle)
            return
        assert e.state == ACTIVE and e.snp_busy
        e.snp_busy = False
        if data_in_slot:
            e.data_ok = True
        if e.later is not None and e.later.kind == "owner":
            # an owner snooped on a hit: its dirty data goes into the way, and without data the
            # line is read from the way
            if dirty:
                e.later.join = JOIN_WRITE
            elif e.need_data and not data_in_slot:
                e.later.join = JOIN_READ
                e.mem_busy = True
            else:
                e.later.join = JOIN_CANCEL
        elif not data_in_slot and e.need_data and not e.read_s3:
            e.read_wanted = True

    # LLC EVENTS
    def complete_base(self, e, cycle):
        if e.later is not None and e.later.open:
            e.later.base_pending = True
        else:
            e.done = cycle

    def complete_later(self, holder, cycle):
        later = holder.later
        assert later.open, "later op done twice"
        later.open = False
        if isinstance(holder, Bi):
            if holder.ended:
                holder.done = cycle
        elif later.base_pending or later.kind == "merge":
            holder.done = cycle

    def kept(self, entry, slot):
        holder = self.holder(entry)
        assert holder.later is not None and holder.later.slot < 0, f"kept slot for entry {entry}"
        holder.later.slot = slot

    def join(self, j, cycle):
        holder = self.holder(j["entry"])
        later = holder.later
        assert later is not None and later.open and not later.joined, \
            f"cycle {cycle}: join of entry {j['entry']} with no later op waiting"
        assert later.join >= 0, f"cycle {cycle}: join of entry {j['entry']} before its answer"
        assert j["kind"] == later.join, f"cycle {cycle}: join kind {j['kind']}, model {later.join}"
        if later.join in (JOIN_WRITE, JOIN_MERGE):
            assert later.slot >= 0, f"cycle {cycle}: join of entry {j['entry']} before its slot"
            assert j["slot"] == later.slot, f"cycle {cycle}: join slot {j['slot']}, model {later.slot}"
        later.joined = True
        if later.join == JOIN_CANCEL:
            self.complete_later(holder, cycle)

    def llc_read_done(self, entry, pool, err, cycle):
        if entry >= self.cfg.general:
            raise AssertionError(f"hit read of BI entry {entry}")
        e = self.entries[entry]
        assert e.state == ACTIVE and e.mem_busy, f"hit read of entry {entry} not waiting"
        if e.byp:
            return
        e.mem_busy = False
        e.data_ok = True
        e.err |= bool(err)
        if not pool:
            assert e.later is not None and e.later.joined and e.later.join == JOIN_READ
            self.complete_later(e, cycle)

    def llc_write_done(self, entry, kind, cycle):
        holder = self.holder(entry)
        later = holder.later
        assert later is not None and later.open, f"write done of entry {entry} with no later op"
        if kind == LLC_OP_FILL:
            assert later.kind == "fill"
        else:
            expected = JOIN_MERGE if kind == LLC_OP_MERGE else JOIN_WRITE
            assert later.joined and later.join == expected, f"write done {kind} of entry {entry}"
        self.complete_later(holder, cycle)

    def bi_free(self, entry, cycle):
        b = self.holder(entry)
        assert b.ended and (b.later is None or not b.later.open), f"BI entry {entry} freed early"
        self.bis.remove(b)
        return b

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
            self.complete_base(e, cycle)

    def write_go(self, go):
        e = self.entries[go["entry"]]
        assert e.state == ACTIVE and e.byp_write and e.go_due, f"write go of entry {go['entry']}"
        assert go["piece"] == e.piece
        assert go["llc_keep"] == int(e.merge), f"write go keep flag of entry {go['entry']}"
        e.go_due = False
        e.go_seen = True

    def write_done(self, entry, cycle):
        e = self.entries[entry]
        assert e.state == ACTIVE and e.go_seen and e.done < 0
        # a piece that hit completes on its merge, whatever the memory master reports
        if not e.merge:
            self.complete_base(e, cycle)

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
        self.complete_base(e, cycle)

    def free(self, entry, cycle):
        e = self.entries[entry]
        assert e.state in (ACTIVE, SWEEP) and e.done >= 0, f"free of entry {entry} not complete"
        assert e.later is None or not e.later.open, f"free of entry {entry} with its later op open"
        e.state = FREE
        e.done = -1

    def check_frees(self, cycle, bound=24):
        for i, e in self.entries.items():
            if e.done >= 0:
                assert cycle - e.done < bound, f"entry {i} complete at {e.done}, not freed"
        for b in self.bis:
            if b.done >= 0:
                assert cycle - b.done < bound, f"BI entry {b.entry} complete at {b.done}, not freed"

    def busy(self):
        return any(e.state != FREE for e in self.entries.values()) or bool(self.bis)

    def check_line_order(self):
        for line, order in self.activation_order.items():
            assert order == sorted(order), f"line {line:#x} activated out of admission order"
