from dataclasses import dataclass, field

BUILDS = {
    "full": {"cores": 16, "sets": 1024, "trk": 64},
    "layout": {"cores": 16, "sets": 256, "trk": 64},
    "formal": {"cores": 4, "sets": 4, "trk": 16},
}

LINE_ADDR_W = 34
WAYS = 16
HAMMING_W = 6
LLC_WAYS = 8
LLC_WAY_W = 3
LLC_UPDATE_W = 13
WB_SLOT_W = 6

REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_RESERVED = range(4)
REL_WRITE_BACK, REL_EVICT = range(2)
RSP_DATA_E, RSP_DATA_S, RSP_COMP_E = range(3)
SNP_SHARED, SNP_INVALID = range(2)
OP_REQ, OP_REL, OP_BYP, OP_SWP = range(4)
ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, ERR_DOMAIN, ERR_PROTOCOL = range(4)


def clog2(value):
    return max(1, (value - 1).bit_length())


class Config:
    def __init__(self, build):
        params = BUILDS[build]
        self.cores = params["cores"]
        self.sets = params["sets"]
        self.trk_entries = params["trk"]
        self.core_w = clog2(self.cores)
        self.set_w = clog2(self.sets)
        self.rows = self.sets // 2
        self.row_w = self.set_w - 1
        self.tag_w = LINE_ADDR_W - 1 - self.set_w
        self.trk_w = clog2(self.trk_entries)
        self.entry_w = 2 + self.tag_w + self.cores
        self.codeword_w = self.entry_w + HAMMING_W + 1
        self.llc_entry_w = 2 + self.tag_w
        self.llc_codeword_w = self.llc_entry_w + HAMMING_W + 1

    def line(self, tag, set_index, bank=0):
        return (tag << (self.set_w + 1)) | (set_index << 1) | bank

    def split(self, line):
        return line >> (self.set_w + 1), (line >> 1) & (self.sets - 1)


class Struct:
    """Packed struct layout, first field at the most significant end."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


PAGE_W = 28
PIECE_W = 4
ERR_COUNT_W = 5


def structs(cfg):
    c, t, line = cfg.core_w, cfg.trk_w, LINE_ADDR_W
    return {
        "ing_req": Struct([("byp", 1), ("byp_write", 1), ("piece", PIECE_W), ("core", c),
                           ("opcode", 2), ("id", 4), ("line", line)]),
        "ing_rel": Struct([("core", c), ("opcode", 1), ("id", 2), ("line", line),
                           ("slot", WB_SLOT_W)]),
        "replay": Struct([("entry", t), ("byp", 1), ("byp_write", 1), ("piece", PIECE_W),
                          ("core", c), ("opcode", 2), ("id", 4), ("line", line)]),
        "alloc": Struct([("entry", t), ("byp", 1), ("byp_write", 1), ("piece", PIECE_W),
                         ("core", c), ("opcode", 2), ("id", 4), ("line", line)]),
        "search": Struct([("kind", 2), ("entry", t), ("line", line)]),
        "update": Struct([
            ("kind", 2), ("entry", t), ("line", line), ("park", 1), ("park_for_bi", 1),
            ("core", c), ("rsp_opcode", 2), ("need_data", 1), ("mem_read_s3", 1),
            ("owner_snooped", 1), ("owner", c), ("snp_opcode", 1), ("snp_targets", cfg.cores),
            ("bi_valid", 1), ("bi_line", line), ("bi_targets", cfg.cores), ("bi_owned", 1),
            ("bi_owner", c), ("bi_sweep", 1), ("bi_snp_opcode", 1), ("rel_core", c),
            ("rel_hit", 1), ("llc", LLC_UPDATE_W)]),
        "mem_rd": Struct([("entry", t), ("byp", 1), ("piece", PIECE_W), ("line", line),
                          ("llc_hit", 1)]),
        "relcomp": Struct([("core", c), ("id", 2)]),
        "err": Struct([("cls", 3), ("count", ERR_COUNT_W), ("bank", 1), ("line", line),
                       ("core", c), ("way", 4), ("syndrome", 7)]),
        "scope": Struct([("llc", 1), ("clean_only", 1), ("by_range", 1), ("base", PAGE_W),
                         ("limit", PAGE_W), ("cores", cfg.cores)]),
        "done": Struct([("set", cfg.set_w), ("revisit", 1)]),
        "llc_err": Struct([("cls", 2), ("count", 4), ("bank", 1), ("line", line),
                           ("way", LLC_WAY_W), ("word", LLC_WAY_W), ("syndrome", 8)]),
    }


# SECDED: data in the low bits, six Hamming bits above, overall parity on top. Data bit i is at
# the i-th Hamming position that is not a power of two, counting from 3.
def hamming_positions(data_w):
    positions = [p for p in range(3, 1 << HAMMING_W) if p & (p - 1)]
    return positions[:data_w]


def secded_encode(data, data_w):
    syndrome = 0
    for index, position in enumerate(hamming_positions(data_w)):
        if (data >> index) & 1:
            syndrome ^= position
    parity = bin(data).count("1") + bin(syndrome).count("1")
    return data | (syndrome << data_w) | ((parity & 1) << (data_w + HAMMING_W))


def secded_check(codeword, data_w):
    """Returns (data, status, syndrome) with status 'ok', 'corrected' or 'uncorrectable'."""
    positions = hamming_positions(data_w)
    data = codeword & ((1 << data_w) - 1)
    stored = (codeword >> data_w) & ((1 << HAMMING_W) - 1)
    calc = 0
    for index, position in enumerate(positions):
        if (data >> index) & 1:
            calc ^= position
    syndrome = stored ^ calc
    parity = bin(codeword).count("1") & 1
    full = (parity << HAMMING_W) | syndrome
    if syndrome == 0 and parity == 0:
        return data, "ok", full
    if parity == 0:
        return data, "uncorrectable", full
    if syndrome in positions:
        return data ^ (1 << positions.index(syndrome)), "corrected", full
    if syndrome == 0 or (syndrome & (syndrome - 1)) == 0:
        return data, "corrected", full
    return data, "uncorrectable", full


@dataclass
class Entry:
    valid: bool = False
    owned: bool = False
    tag: int = 0
    presence: int = 0

    def pack(self, cfg):
        return ((int(self.valid) << (cfg.entry_w - 1)) | (int(self.owned) << (cfg.entry_w - 2))
                | (self.tag << cfg.cores) | self.presence)


@dataclass
class LlcEntry:
    valid: bool = False
    dirty: bool = False
    tag: int = 0

    def pack(self, cfg):
        width = cfg.llc_entry_w
        return (int(self.valid) << (width - 1)) | (int(self.dirty) << (width - 2)) | self.tag

    @staticmethod
    def unpack(cfg, word):
        width = cfg.llc_entry_w
        return LlcEntry(bool(word >> (width - 1) & 1), bool(word >> (width - 2) & 1),
                        word & ((1 << cfg.tag_w) - 1))


@dataclass
class SetState:
    ways: list = field(default_factory=lambda: [Entry() for _ in range(WAYS)])
    plru: list = field(default_factory=lambda: [0] * (WAYS - 1))  # 0: lower child older


def lowest(bits):
    return (bits & -bits).bit_length() - 1 if bits else 0


class SnoopFilterModel:
    def __init__(self, cfg, bank=0):
        self.cfg = cfg
        self.bank = bank
        self.sets = {}

    def state(self, set_index):
        return self.sets.setdefault(set_index, SetState())

    # PLRU
    @staticmethod
    def touch(state, way):
        node, lo, hi = 0, 0, WAYS
        while hi - lo > 1:
            mid = (lo + hi) // 2
            upper = way >= mid
            state.plru[node] = 0 if upper else 1
            node = 2 * node + (2 if upper else 1)
            lo, hi = (mid, hi) if upper else (lo, mid)

    def victim(self, state):
        for way, entry in enumerate(state.ways):
            if not entry.valid:
                return way, False
        half = WAYS // 2
        lo = half if state.plru[0] else 0
        counts = {w: bin(state.ways[w].presence).count("1") for w in range(lo, lo + half)}
        fewest = min(counts.values())
        candidates = {w for w, count in counts.items() if count == fewest}
        node, hi = 1 + state.plru[0], lo + half
        while hi - lo > 1:
            mid = (lo + hi) // 2
            lower = set(range(lo, mid)) & candidates
            upper = set(range(mid, hi)) & candidates
            older_upper = state.plru[node] == 1
            go_upper = bool(upper) if older_upper else not lower
            node = 2 * node + (2 if go_upper else 1)
            lo, hi = (mid, hi) if go_upper else (lo, mid)
        return lo, True

    # OPS
    def lookup(self, op, hazard=False, bi_avail=True, scope=None):
        """Applies one op in pipeline order. Returns the expected S4 update, S3 read and policy error.

        For a sweep pass bi_avail is the tracker's answer for sweep BIs and scope its scope."""
        if op["kind"] == OP_REL:
            return self._release(op)
        if op["kind"] == OP_BYP:
            return self._bypass(op, hazard)
        if op["kind"] == OP_SWP:
            return self._sweep(op, scope, bi_avail)
        return self._request(op, hazard, bi_avail)

    def _bypass(self, op, hazard):
        update = {"kind": OP_BYP, "entry": op["entry"], "line": op["line"], "park": int(hazard),
                  "mem_read_s3": int(not hazard and not op["byp_write"])}
        read = None
        if update["mem_read_s3"]:
            read = {"entry": op["entry"], "byp": 1, "piece": op["piece"], "line": op["line"],
                    "llc_hit": 0}
        return {"update": update, "mem_read": read, "policy": None}

    def in_scope(self, scope, set_index, entry):
        # an LLC maintenance pass leaves the filter alone
        if not entry.valid or scope.get("llc"):
            return False
        if scope["by_range"]:
            page = self.cfg.line(entry.tag, set_index, self.bank) >> 6
            hit = scope["base"] <= page <= scope["limit"]
        else:
            hit = bool(entry.presence & scope["cores"])
        return hit and (entry.owned or not scope["clean_only"])

    def _sweep(self, op, scope, bi_avail):
        """One pass: handles the lowest selected way, with one BI, if a BI entry is free."""
        cfg = self.cfg
        _, set_index = cfg.split(op["line"])
        state = self.state(set_index)
        selected = [w for w in range(WAYS) if self.in_scope(scope, set_index, state.ways[w])]
        update = {"kind": OP_SWP, "line": op["line"], "park": 0}
        done = {"set": set_index, "revisit": 0}
        if not selected:
            return {"update": update, "mem_read": None, "policy": None, "done": done}
        way = selected[0]
        entry = state.ways[way]
        line = cfg.line(entry.tag, set_index, self.bank)
        update["line"] = line
        owner = lowest(entry.presence)
        if scope["clean_only"]:
            targets = entry.presence
            new = Entry(True, False, entry.tag, entry.presence)
            bi_owned = int(entry.owned)
            opcode = SNP_SHARED
        else:
            removed = entry.presence if scope["by_range"] else entry.presence & scope["cores"]
            targets = removed
            owner_lost = entry.owned and bool(removed >> owner & 1)
            remaining = entry.presence & ~removed
            new = Entry(True, entry.owned and not owner_lost, entry.tag, remaining)
            if remaining == 0:
                new = Entry()
            bi_owned = int(owner_lost)
            opcode = SNP_INVALID
        write = targets == 0 or bi_avail
        done["revisit"] = int(len(selected) > 1 or not write)
        if write:
            state.ways[way] = new
            if targets:
                update.update(bi_valid=1, bi_line=line, bi_targets=targets, bi_owned=bi_owned,
                              bi_owner=owner, bi_sweep=1, bi_snp_opcode=opcode)
        return {"update": update, "mem_read": None, "policy": None, "done": done}

    def _find(self, state, tag):
        for way, entry in enumerate(state.ways):
            if entry.valid and entry.tag == tag:
                return way
        return None

    def _release(self, op):
        cfg = self.cfg
        tag, set_index = cfg.split(op["line"])
        state = self.state(set_index)
        way = self._find(state, tag)
        bit = 1 << op["core"]
        update = {"kind": OP_REL, "line": op["line"], "park": 0, "rel_core": op["core"], "rel_hit": 0}
        if way is not None and state.ways[way].presence & bit:
            update["rel_hit"] = 1
            entry = state.ways[way]
            entry.presence &= ~bit
            if entry.presence == 0:
                state.ways[way] = Entry()
        return {"update": update, "mem_read": None, "policy": None}

    def _request(self, op, hazard, bi_avail):
        cfg = self.cfg
        tag, set_index = cfg.split(op["line"])
        state = self.state(set_index)
        opcode = REQ_READ_SHARED if op["opcode"] == REQ_RESERVED else op["opcode"]
        way = self._find(state, tag)
        requester = 1 << op["core"]
        update = {"kind": OP_REQ, "entry": op["entry"], "line": op["line"], "core": op["core"]}

        alloc_way, evict = (None, False) if way is not None else self.victim(state)
        need_victim = way is None and evict
        park = hazard or (need_victim and not bi_avail)
        update["park"] = int(park)
        update["park_for_bi"] = int(not hazard and need_victim and not bi_avail)
        if park:
            return {"update": update, "mem_read": None, "policy": None}

        domain_err = False
        protocol_err = op["opcode"] == REQ_RESERVED
        targets = 0
        owner_snooped = False
        mem_read = False
        if way is None:
            victim = state.ways[alloc_way]
            if evict:
                update.update(bi_valid=1, bi_line=cfg.line(victim.tag, set_index, self.bank),
                              bi_targets=victim.presence, bi_owned=int(victim.owned),
                              bi_owner=lowest(victim.presence))
            state.ways[alloc_way] = Entry(True, True, tag, requester)
            rsp = RSP_DATA_E
            mem_read = True
            touched = alloc_way
        else:
            entry = state.ways[way]
            holds = bool(entry.presence & requester)
            others = entry.presence & ~requester
            out_domain = others & ~op["domain_mask"]
            targets = others if op["strict"] else others & op["domain_mask"]
            skipped = 0 if op["strict"] else out_domain
            owner_in_targets = entry.owned and targets != 0
            protocol_err = protocol_err or (holds and opcode != REQ_CLEAN_UNIQUE)
            if opcode == REQ_READ_SHARED:
                domain_err = entry.owned and out_domain != 0
                rsp = RSP_DATA_S
                if owner_in_targets:
                    owner_snooped = True
                else:
                    targets = 0
                    mem_read = True
                entry.presence |= requester
                entry.owned = False
            else:
                domain_err = out_domain != 0
                if opcode == REQ_CLEAN_UNIQUE and holds:
                    rsp = RSP_COMP_E
                else:
                    rsp = RSP_DATA_E
                    owner_snooped = owner_in_targets
                    mem_read = not owner_in_targets
                entry.presence = requester | skipped
                entry.owned = True
            touched = way

        self.touch(state, touched)
        update.update(rsp_opcode=rsp, need_data=int(rsp != RSP_COMP_E), mem_read_s3=int(mem_read),
                      owner_snooped=int(owner_snooped), snp_targets=targets)
        if owner_snooped:
            update["owner"] = lowest(targets)
        if targets:
            update["snp_opcode"] = SNP_SHARED if opcode == REQ_READ_SHARED else SNP_INVALID
        policy = ERR_DOMAIN if domain_err else (ERR_PROTOCOL if protocol_err else None)
        read = ({"entry": op["entry"], "byp": 0, "piece": 0, "line": op["line"], "llc_hit": 0}
                if mem_read else None)
        return {"update": update, "mem_read": read, "policy": policy, "way": touched}
