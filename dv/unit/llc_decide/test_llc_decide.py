import random

import cocotb
from cocotb.triggers import Timer

from llc_decide_model import (CLS_BYP_READ, CLS_BYP_WRITE, CLS_COMP, CLS_EVICT, CLS_MAINT,
                              CLS_NONE, CLS_OWNER, CLS_READ, CLS_WRITEBACK, OP_HIT_READ,
                              OP_VICTIM_READ, OP_WRITE, WAY_W, WAYS, Geometry, Lookup, Way,
                              decide, plru_touch)

GEO = Geometry(sets=4, trk_entries=16)
ALL_CLASSES = (CLS_NONE, CLS_READ, CLS_OWNER, CLS_COMP, CLS_WRITEBACK, CLS_EVICT, CLS_BYP_READ,
               CLS_BYP_WRITE, CLS_MAINT)


def fields(word, layout):
    """Unpacks a packed struct, first field at the most significant end."""
    values = {}
    for name, width in reversed(layout):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


UPDATE = [("hit", 1), ("way", WAY_W), ("read_hit", 1), ("pin", 1), ("fill", 1), ("later", 1),
          ("bi_pin", 1), ("bi_way", WAY_W), ("rel_keep", 1)]
COUNT = [("hit", 1), ("miss", 1), ("dirty_evict", 1)]
SLOT_LINE = [("slot", GEO.slot_w), ("line", 34)]
HOLD = [("entry", GEO.trk_w), ("set", GEO.set_w), ("way", WAY_W), ("tag", GEO.tag_w), ("fill", 1)]
DATA_OP = [("kind", 3), ("line", GEO.row_w + WAY_W), ("tag", GEO.tag_w), ("entry", GEO.trk_w),
           ("slot", GEO.slot_w)]
ENTRY_W = 2 + GEO.tag_w
OP_W = sum(width for _, width in DATA_OP)


def drive(dut, op):
    dut.valid.value = op.valid
    dut.cls.value = op.cls
    dut.op_entry.value = op.entry
    dut.op_line.value = op.line
    dut.op_slot.value = op.slot
    dut.clean_only.value = op.clean_only
    dut.bi_valid.value = op.bi_valid
    dut.bi_tag.value = op.bi_tag
    # the lane's compare of the BI's line, made on every filter way
    dut.bi_ways.value = sum(1 << w for w, way in enumerate(op.ways) if way.valid and way.tag == op.bi_tag)
    dut.bi_entry.value = op.bi_entry
    word = 0
    for way in reversed(op.ways):
        word = (word << ENTRY_W) | (way.valid << (ENTRY_W - 1)) | (way.dirty << GEO.tag_w) | way.tag
    dut.entry.value = word
    # the early tag compare of the lane, by the rule of a held line
    tag = op.line >> (GEO.set_w + 1)
    dut.hit_vec.value = sum(1 << w for w, way in enumerate(op.ways) if way.valid and way.tag == tag)
    # and its early compare of the maintenance range, by the rule of a line in range
    set_index = (op.line >> 1) & (GEO.sets - 1)
    dut.in_range.value = sum(1 << w for w, way in enumerate(op.ways) if way.valid and
                             op.base <= GEO.page(GEO.line(way.tag, set_index)) <= op.limit)
    dut.plru.value = op.plru
    dut.pinned.value = op.pinned
    dut.line_active.value = op.line_active
    dut.alloc_dis.value = op.alloc_dis
    dut.wb_free.value = op.wb_free
    dut.wb_slot.value = op.wb_slot


def compare(dut, op, expect):
    """Returns the list of differences between the outputs and the model."""
    errors = []

    def check(name, got, want):
        if got != want:
            errors.append(f"{name}: got {got}, expected {want}")

    word = int(dut.way_entry.value)
    for w in range(WAYS):
        raw = (word >> (w * ENTRY_W)) & ((1 << ENTRY_W) - 1)
        got = Way(raw >> (ENTRY_W - 1), (raw >> GEO.tag_w) & 1, raw & ((1 << GEO.tag_w) - 1))
        want = expect["ways"][w]
        if got.valid != want.valid or (want.valid and got != want):
            errors.append(f"way {w}: got {got}, expected {want}")
    check("plru_next", int(dut.plru_next.value), expect["plru"])
    check("read_hit", int(dut.read_hit.value), expect["read_hit"])
    check("count", fields(int(dut.count.value), COUNT), expect["count"])
    check("revisit", int(dut.revisit.value), expect["revisit"])

    update = fields(int(dut.update.value), UPDATE)
    want = expect["update"]
    for name in ("hit", "read_hit", "pin", "fill", "later", "bi_pin", "rel_keep"):
        check(f"update.{name}", update[name], want[name])
    if "way" in want:
        check("update.way", update["way"], want["way"])
    if "bi_way" in want:
        check("update.bi_way", update["bi_way"], want["bi_way"])

    for name, valid_name, port in (("take", "wb_take_valid", "wb_take"),
                                   ("join", "wb_join_valid", "wb_join")):
        valid = int(getattr(dut, valid_name).value)
        check(f"{name} valid", valid, int(expect[name] is not None))
        if valid and expect[name] is not None:
            check(name, fields(int(getattr(dut, port).value), SLOT_LINE), expect[name])
    for name, valid_name in (("hold", "hold_valid"), ("bi_hold", "bi_hold_valid")):
        valid = int(getattr(dut, valid_name).value)
        check(f"{name} valid", valid, int(expect[name] is not None))
        if valid and expect[name] is not None:
            check(name, fields(int(getattr(dut, name).value), HOLD), expect[name])

    # pushes go out in order, first port first, the victim read ahead of the own op
    valid = int(dut.push_valid.value)
    word = int(dut.push.value)
    got = []
    for port in range(2):
        if (valid >> port) & 1:
            got.append(fields((word >> (port * OP_W)) & ((1 << OP_W) - 1), DATA_OP))
    if valid not in (0, 1, 3):
        errors.append(f"push valid {valid:02b} leaves port 0 empty")
    check("push count", len(got), len(expect["pushes"]))
    for port, (have, want) in enumerate(zip(got, expect["pushes"])):
        for name, value in want.items():
            check(f"push {port} {name}", have[name], value)

    # at most one valid way per line after the decision
    tags = [w.tag for w in expect["ways"] if w.valid]
    if len(tags) != len(set(tags)):
        errors.append("model left two ways of one line")
    return errors


async def apply(dut, op, log):
    drive(dut, op)
    await Timer(1, unit="ns")
    errors = compare(dut, op, decide(GEO, op))
    for text in errors[:4]:
        log.append(f"{op}: {text}")
    return not errors


def full_set(dirty=0, tags=None, set_index=0):
    tags = tags or [0x100 + 8 * w for w in range(WAYS)]
    return [Way(1, (dirty >> w) & 1, tags[w]) for w in range(WAYS)]


def line_of(tag, set_index=1):
    return GEO.line(tag, set_index)


# DIRECTED ROWS
def directed_lookups():
    cases = []
    miss_tag = 0x7000
    ways = full_set(dirty=0b00001111)
    hit_tag = ways[5].tag
    for cls in ALL_CLASSES:
        if cls == CLS_MAINT:
            continue
        for tag in (hit_tag, miss_tag):
            for wb_free in (0, 1):
                cases.append(Lookup(cls=cls, entry=3, line=line_of(tag), slot=9, ways=ways,
                                    plru=0b0000000, wb_free=wb_free, wb_slot=17))
    # an invalid way is taken ahead of the pLRU choice, a pinned invalid one is not
    holed = full_set()
    holed[2] = Way()
    holed[6] = Way()
    cases.append(Lookup(cls=CLS_READ, line=line_of(miss_tag), ways=holed, pinned=1 << 2))
    cases.append(Lookup(cls=CLS_WRITEBACK, line=line_of(miss_tag), ways=holed, slot=4))
    # every way pinned, allocation disabled, dirty victim without a slot
    cases.append(Lookup(cls=CLS_READ, line=line_of(miss_tag), ways=ways, pinned=0xff))
    cases.append(Lookup(cls=CLS_READ, line=line_of(miss_tag), ways=holed, alloc_dis=1))
    cases.append(Lookup(cls=CLS_WRITEBACK, line=line_of(miss_tag), ways=full_set(0xff), plru=0,
                        wb_free=0, slot=5))
    # WriteBack that misses while a request of its line is active goes to memory
    cases.append(Lookup(cls=CLS_WRITEBACK, line=line_of(miss_tag), ways=holed, line_active=1,
                        slot=6))
    # WriteBack that hits a pinned way still writes it
    cases.append(Lookup(cls=CLS_WRITEBACK, line=line_of(hit_tag), ways=ways, pinned=1 << 5,
                        slot=7))
    # BI that hits the way the pLRU would evict: the own miss takes another way
    for plru in range(0, 128, 9):
        victim, _ = choose_way_for(ways, plru)
        cases.append(Lookup(cls=CLS_READ, line=line_of(miss_tag), ways=full_set(0xff), plru=plru,
                            bi_valid=1, bi_tag=ways[victim].tag, bi_entry=13, wb_free=1,
                            wb_slot=33, entry=2))
    # a BI that misses, and a parked op that changes nothing
    cases.append(Lookup(cls=CLS_READ, line=line_of(miss_tag), ways=holed, bi_valid=1,
                        bi_tag=0x7777))
    cases.append(Lookup(valid=0, cls=CLS_WRITEBACK, line=line_of(hit_tag), ways=ways, bi_valid=1,
                        bi_tag=ways[1].tag))
    # sweep BI of a filter pass, no own LLC work
    cases.append(Lookup(cls=CLS_NONE, line=line_of(0), ways=ways, bi_valid=1, bi_tag=ways[0].tag,
                        bi_entry=7))
    return cases


def choose_way_for(ways, plru):
    from llc_decide_model import choose_way
    return choose_way(ways, 0, plru)


def maintenance_lookups():
    cases = []
    # pages: a way's page is its line address over 64, so tag 8p + k lies in page p
    tags = [8 * page for page in (10, 11, 12, 13, 14, 15, 16, 17)]
    for clean_only in (1, 0):
        for dirty in (0b00000000, 0b00110100, 0b11111111):
            for pinned in (0, 0b00000100, 0b00010001):
                for wb_free in (0, 1):
                    cases.append(Lookup(cls=CLS_MAINT, line=line_of(0), clean_only=clean_only,
                                        base=11, limit=15, ways=full_set(dirty, tags),
                                        pinned=pinned, wb_free=wb_free, wb_slot=21))
    return cases


# RANDOM LOOKUPS
def random_lookup(rng):
    set_index = rng.randrange(GEO.sets)
    pool = [8 * rng.randrange(4, 24) + rng.randrange(8) for _ in range(24)]
    tags = rng.sample(sorted(set(pool)), WAYS)
    ways = [Way(int(rng.random() < 0.85), int(rng.random() < 0.4), tags[w]) for w in range(WAYS)]
    held = [w.tag for w in ways if w.valid]
    cls = rng.choice(ALL_CLASSES)
    tag = rng.choice(held) if held and rng.random() < 0.4 else rng.choice(pool)
    bi_valid = int(cls in (CLS_READ, CLS_NONE) and rng.random() < 0.4)
    others = [t for t in set(pool + held) if t != tag]
    bi_tag = rng.choice(others)
    base = rng.randrange(3, 20)
    return Lookup(
        valid=int(rng.random() < 0.92), cls=cls, entry=rng.randrange(16),
        line=GEO.line(0 if cls == CLS_MAINT else tag, set_index, 0), slot=rng.randrange(64),
        clean_only=rng.randrange(2), base=base, limit=base + rng.randrange(6),
        bi_valid=bi_valid, bi_tag=bi_tag, bi_entry=rng.randrange(16), ways=ways,
        plru=rng.randrange(128), pinned=rng.choice([0, 0, rng.randrange(256), 0xff]),
        line_active=int(rng.random() < 0.3), alloc_dis=int(rng.random() < 0.15),
        wb_free=int(rng.random() < 0.7), wb_slot=rng.randrange(64))


async def run_all(dut, cases):
    log = []
    failed = 0
    for op in cases:
        if not await apply(dut, op, log):
            failed += 1
    for text in log[:20]:
        dut._log.error(text)
    assert failed == 0, f"{failed} of {len(cases)} lookups differ from the model"


@cocotb.test()
async def test_outcome_rows(dut):
    """Every op class on a hit and a miss, with and without a slot, and the allocation limits."""
    await run_all(dut, directed_lookups())


@cocotb.test()
async def test_maintenance_pass(dut):
    """Clean and clean-invalidate over a range with dirty, clean and pinned ways."""
    await run_all(dut, maintenance_lookups())


@cocotb.test()
async def test_random_lookups(dut):
    """Random set states, pins, BIs and op classes on fixed seeds."""
    for seed in (1, 2, 3):
        rng = random.Random(seed)
        await run_all(dut, [random_lookup(rng) for _ in range(2000)])


@cocotb.test()
async def test_plru_touch_protects_way(dut):
    """The way just hit or allocated is never the next victim while another way can be."""
    rng = random.Random(7)
    cases = []
    for _ in range(300):
        ways = full_set(rng.randrange(256))
        plru = plru_touch(rng.randrange(128), rng.randrange(WAYS))
        cases.append(Lookup(cls=CLS_READ, line=line_of(0x7000), ways=ways, plru=plru, wb_free=1))
    await run_all(dut, cases)
    for op in cases:
        touched = decide(GEO, op)["plru"]
        following = Lookup(cls=CLS_READ, line=line_of(0x7100), ways=decide(GEO, op)["ways"],
                           plru=touched, wb_free=1)
        expect = decide(GEO, following)
        drive(dut, following)
        await Timer(1, unit="ns")
        got = fields(int(dut.update.value), UPDATE)
        allocated = decide(GEO, op)["update"].get("way")
        assert got["way"] != allocated, "the way just allocated was chosen again"
        assert not compare(dut, following, expect)
