"""LLC decision of one lookup, from the outcome tables of the slice."""

from dataclasses import dataclass, field

WAYS = 8
WAY_W = 3
PLRU_W = 7
LINE_ADDR_W = 34
WB_SLOT_W = 6
PAGE_IN_LINE = 6  # line address bits below the 4 KiB page

# op classes
CLS_NONE, CLS_READ, CLS_OWNER, CLS_COMP, CLS_WRITEBACK, CLS_EVICT = 0, 1, 2, 3, 4, 5
CLS_BYP_READ, CLS_BYP_WRITE, CLS_MAINT = 6, 7, 8

# data ops
OP_HIT_READ, OP_VICTIM_READ, OP_WRITE = 0, 1, 2


class Geometry:
    def __init__(self, sets, trk_entries):
        self.sets = sets
        self.set_w = (sets - 1).bit_length()
        self.row_w = self.set_w - 1
        self.tag_w = LINE_ADDR_W - 1 - self.set_w
        self.trk_w = (trk_entries - 1).bit_length()
        self.slot_w = 6
        self.page_w = 28

    def line(self, tag, set_index, bank=0):
        return (tag << (self.set_w + 1)) | (set_index << 1) | bank

    def page(self, line):
        return line >> PAGE_IN_LINE


@dataclass
class Way:
    valid: int = 0
    dirty: int = 0
    tag: int = 0


@dataclass
class Lookup:
    valid: int = 1
    cls: int = CLS_NONE
    entry: int = 0
    line: int = 0
    slot: int = 0
    clean_only: int = 0
    base: int = 0
    limit: int = 0
    bi_valid: int = 0
    bi_tag: int = 0
    bi_entry: int = 0
    ways: list = field(default_factory=lambda: [Way() for _ in range(WAYS)])
    plru: int = 0
    pinned: int = 0
    line_active: int = 0
    alloc_dis: int = 0
    wb_free: int = 0
    wb_slot: int = 0


def plru_touch(plru, way):
    """Every node on the way's path marks the other child as older (bit 1: upper child older)."""
    node, low, size = 0, 0, WAYS
    for _ in range(WAY_W):
        half = size // 2
        upper = way >= low + half
        plru = (plru & ~(1 << node)) | ((0 if upper else 1) << node)
        node = 2 * node + (2 if upper else 1)
        low = low + half if upper else low
        size = half
    return plru


def choose_way(ways, pinned, plru):
    """Lowest invalid unpinned way, else the pLRU walk restricted to unpinned ways. None when all
    ways are pinned."""
    free = [w for w in range(WAYS) if not ways[w].valid and not (pinned >> w) & 1]
    if free:
        return free[0], False
    if pinned == (1 << WAYS) - 1:
        return None, False
    node, low, size = 0, 0, WAYS
    while size > 1:
        half = size // 2
        lower = range(low, low + half)
        upper = range(low + half, low + size)
        older_upper = (plru >> node) & 1
        older, other = (upper, lower) if older_upper else (lower, upper)
        pick = older if any(not (pinned >> w) & 1 for w in older) else other
        go_upper = pick is upper
        node = 2 * node + (2 if go_upper else 1)
        low = low + half if go_upper else low
        size = half
    return low, True


def decide(geo, op):
    """Expected outputs of one lookup. Fields that a row leaves open are absent."""
    ways = [Way(w.valid, w.dirty, w.tag) for w in op.ways]
    set_index = (op.line >> 1) & (geo.sets - 1)
    row = set_index >> 1
    tag = op.line >> (geo.set_w + 1)
    out = {"write": 0, "plru_write": 0, "read_hit": 0, "revisit": 0,
           "count": {"hit": 0, "miss": 0, "dirty_evict": 0},
           "update": {"hit": 0, "read_hit": 0, "pin": 0, "fill": 0, "later": 0, "bi_pin": 0,
                      "rel_keep": 0},
           "take": None, "join": None, "hold": None, "bi_hold": None, "pushes": []}
    if not op.valid:
        out["ways"] = ways
        out["plru"] = op.plru
        return out

    def holds(t):
        return [w for w in range(WAYS) if ways[w].valid and ways[w].tag == t]

    def write(w, valid, dirty, t):
        ways[w] = Way(valid, dirty, t)
        out["write"] |= 1 << w

    touch = None
    pinned = op.pinned

    # The BI's line is held: its way is marked dirty and pinned before any victim is chosen.
    if op.bi_valid and holds(op.bi_tag):
        bi_way = holds(op.bi_tag)[0]
        pinned |= 1 << bi_way
        write(bi_way, 1, 1, op.bi_tag)
        out["update"].update(bi_pin=1, bi_way=bi_way)
        out["bi_hold"] = {"entry": op.bi_entry, "set": set_index, "way": bi_way, "tag": op.bi_tag,
                          "fill": 0}

    hit_ways = holds(tag)
    hit = bool(hit_ways)
    hit_way = hit_ways[0] if hit else None
    counted = op.cls in (CLS_READ, CLS_OWNER, CLS_WRITEBACK, CLS_BYP_READ, CLS_BYP_WRITE)
    if counted:
        out["count"]["hit" if hit else "miss"] = 1

    def allocate():
        """Way for the own line, or None. A dirty victim takes the lane's slot."""
        way, evicts = choose_way(ways, pinned, op.plru)
        if way is None or op.alloc_dis:
            return None
        victim = ways[way] if evicts else None
        if victim is not None and victim.dirty and not op.wb_free:
            return None
        if victim is not None and victim.dirty:
            out["count"]["dirty_evict"] = 1
            out["take"] = {"slot": op.wb_slot, "line": geo.line(victim.tag, set_index)}
            out["pushes"].append({"kind": OP_VICTIM_READ, "line": (row << WAY_W) | way,
                                  "tag": victim.tag, "slot": op.wb_slot})
        return way

    upd = out["update"]
    if op.cls == CLS_READ:
        if hit:
            touch = hit_way
            upd.update(hit=1, way=hit_way, read_hit=1)
            out["read_hit"] = 1
            out["pushes"].append({"kind": OP_HIT_READ, "line": (row << WAY_W) | hit_way,
                                  "tag": tag, "entry": op.entry})
        else:
            way = allocate()
            if way is not None:
                touch = way
                write(way, 1, 0, tag)
                upd.update(way=way, pin=1, fill=1, later=1)
                out["hold"] = {"entry": op.entry, "set": set_index, "way": way, "tag": tag, "fill": 1}
    elif op.cls in (CLS_OWNER, CLS_BYP_WRITE):
        if hit:
            touch = hit_way
            write(hit_way, 1, 1, tag)
            upd.update(hit=1, way=hit_way, pin=1, later=1)
            out["hold"] = {"entry": op.entry, "set": set_index, "way": hit_way, "tag": tag, "fill": 0}
    elif op.cls == CLS_WRITEBACK:
        way = hit_way
        if hit:
            upd.update(hit=1)
        elif not op.line_active:
            way = allocate()
        if way is None:
            out["join"] = {"slot": op.slot, "line": op.line}
        else:
            touch = way
            write(way, 1, 1, tag)
            upd.update(way=way, rel_keep=1)
            out["pushes"].append({"kind": OP_WRITE, "line": (row << WAY_W) | way,
                                  "tag": tag, "slot": op.slot})
    elif op.cls == CLS_BYP_READ:
        if hit:
            touch = hit_way
            upd.update(hit=1, way=hit_way, read_hit=1)
            out["read_hit"] = 1
            out["pushes"].append({"kind": OP_HIT_READ, "line": (row << WAY_W) | hit_way,
                                  "tag": tag, "entry": op.entry})
    elif op.cls == CLS_MAINT:
        def in_range(w):
            page = geo.page(geo.line(ways[w].tag, set_index))
            return ways[w].valid and op.base <= page <= op.limit
        pinned_ways = [w for w in range(WAYS) if (op.pinned >> w) & 1]
        dirty = [w for w in range(WAYS) if in_range(w) and ways[w].dirty and w not in pinned_ways]
        clean = [w for w in range(WAYS) if in_range(w) and not ways[w].dirty
                 and w not in pinned_ways]
        due = [w for w in pinned_ways if in_range(w) and (ways[w].dirty or not op.clean_only)]
        done = None
        if dirty and op.wb_free:
            done = dirty[0]
            out["take"] = {"slot": op.wb_slot, "line": geo.line(ways[done].tag, set_index)}
            out["pushes"].append({"kind": OP_VICTIM_READ, "line": (row << WAY_W) | done,
                                  "tag": ways[done].tag, "slot": op.wb_slot})
            if op.clean_only:
                write(done, 1, 0, ways[done].tag)
            else:
                write(done, 0, 0, 0)
        if not op.clean_only:
            for w in clean:
                write(w, 0, 0, 0)
        out["revisit"] = int(any(w != done for w in dirty) or bool(due))

    if touch is not None:
        out["plru_write"] = 1
    out["plru"] = plru_touch(op.plru, touch) if touch is not None else op.plru
    out["ways"] = ways
    return out
