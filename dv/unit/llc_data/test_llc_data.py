import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import llc_data_model as model

CFG = os.environ.get("RWZ_CFG", "formal")
SEED_OFFSET = int(os.environ.get("RWZ_SEED_OFFSET", "0"))

# build geometry, from the configuration packages
GEOMETRY = {"formal": (16, 4), "layout": (64, 256), "full": (64, 1024)}
TRK_ENTRIES, SETS = GEOMETRY[CFG]
TRK_W = (TRK_ENTRIES - 1).bit_length()
SET_W = (SETS - 1).bit_length()
ROW_W = SET_W - 1
ROWS = SETS // 2
WAYS = 8
WAY_W = 3
LINE_IDX_W = ROW_W + WAY_W
TAG_W = 33 - SET_W
SLOT_W = 6
SLOTS = 64
BEAT_W = 256
LINE_W = 512
STRB_W = 64
POOL_PLACES = 16
POOL_OP_MAX = 2
FILL_SLOTS = 4

KIND_HIT, KIND_VICTIM, KIND_WRITE, KIND_FILL, KIND_MERGE = range(5)
JOIN_CANCEL, JOIN_READ, JOIN_WRITE = range(3)
KIND_NAMES = {KIND_HIT: "hit read", KIND_VICTIM: "victim read", KIND_WRITE: "write", KIND_FILL: "fill",
              KIND_MERGE: "merge"}

OP_W = 3 + LINE_IDX_W + TAG_W + TRK_W + SLOT_W
HOLD_W = TRK_W + SET_W + WAY_W + TAG_W + 1
DONE_W = 3 + 1 + TRK_W + SLOT_W + LINE_IDX_W + 1
ERR_W = 1 + 4 + SET_W + WAY_W + TAG_W + WAY_W + 8


def pack(*fields):
    """Packs (value, width) pairs, the first one in the upper bits."""
    value = 0
    for field, width in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def unpack(value, *widths):
    """Splits a packed value into fields, the first one from the upper bits."""
    out = []
    for width in reversed(widths):
        out.append(value & ((1 << width) - 1))
        value >>= width
    return list(reversed(out))


def line_idx(key):
    _, row, way = key
    return (row << WAY_W) | way


def line_tag(key):
    """A tag that the error reports must give back for the line in this way."""
    sub, row, way = key
    return ((row * 2 + sub) * 8 + way) * 2654435761 % (1 << TAG_W)


class Op:
    def __init__(self, kind, key, entry=0, slot=0):
        self.kind = kind
        self.key = key
        self.entry = entry
        self.slot = slot
        self.expect = None  # read result
        self.err = 0

    def packed(self):
        return pack((self.kind, 3), (line_idx(self.key), LINE_IDX_W), (line_tag(self.key), TAG_W),
                    (self.entry, TRK_W), (self.slot, SLOT_W))

    def __repr__(self):
        return f"{KIND_NAMES[self.kind]} {self.key} entry {self.entry} slot {self.slot}"


class Env:
    """Stands in for stage A to S4, the tracker, R, the writeback buffer and the line-data buffer."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.cycle = 0
        self.arrays = model.DataArrays()
        self.failures = []
        # pipeline and tracker
        self.stage = collections.defaultdict(list)  # cycle -> actions
        self.directed = [collections.deque(), collections.deque()]
        self.random_on = False
        self.free_entries = set(range(TRK_ENTRIES))
        self.free_slots = set(range(SLOTS))
        self.pinned = {}  # key -> entry
        self.slot_data = {}  # slot -> (data, strobes, cycle from which it is whole)
        self.joins = []  # (due, entry, kind, slot)
        self.r_beats = []  # (due, entry, beat, err, data)
        self.r_offer = None
        self.outstanding = []  # ops pushed or held, not done
        self.entry_ops = {}  # entry -> op of its place
        self.expected_events = collections.defaultdict(collections.deque)
        self.seen_events = collections.defaultdict(collections.deque)
        self.pending_inject = None
        self.inject_arm = 0
        self.inject_done = 0
        # port behaviour
        self.ldb_ready_rate = 0.7
        self.wb_rd_ready_rate = 0.7
        self.wb_wr_ready_rate = 0.7
        self.slot_delay = 6
        self.lookup_rate = 0.5
        self.ldb_hold = False
        # measurements
        self.stats = collections.Counter()
        self.pending_wb_read = None
        self.latencies = []  # cycles from S4 push to the line handed over

    # OP CHOICE
    def keys(self, sub):
        return [(sub, row, way) for row in range(ROWS) for way in range(WAYS)]

    def free_key(self, sub, written):
        keys = [k for k in self.keys(sub) if k not in self.pinned and (self.arrays.written(k) or not written)]
        return self.rng.choice(keys) if keys else None

    def take_entry(self):
        if not self.free_entries:
            return None
        entry = self.rng.choice(sorted(self.free_entries))
        self.free_entries.discard(entry)
        return entry

    def take_slot(self, with_data, delay=None):
        if not self.free_slots:
            return None
        slot = self.rng.choice(sorted(self.free_slots))
        self.free_slots.discard(slot)
        if with_data:
            if delay is None:
                delay = self.rng.randrange(self.slot_delay + 1)
            strobes = self.rng.choice([(1 << STRB_W) - 1, self.rng.getrandbits(STRB_W), 0xFF << 8])
            self.slot_data[slot] = (self.rng.getrandbits(LINE_W), strobes, self.cycle + delay)
        return slot

    def random_lookup(self, sub, pool_room):
        """A random lookup of one sub-array, as (pool ops, hold) or None."""
        rng = self.rng
        choice = rng.choices(["hit", "victim_fill", "fill", "write", "victim_write", "owner", "merge",
                              "clean"], weights=[6, 2, 2, 2, 2, 2, 1, 1])[0]
        if choice in ("hit", "victim_fill", "write", "victim_write", "merge", "clean") and not pool_room:
            return None
        needs_written = choice in ("hit", "victim_fill", "victim_write", "merge", "clean", "owner")
        key = self.free_key(sub, needs_written)
        if key is None:
            key = self.free_key(sub, False)
            if key is None:
                return None
            choice = rng.choice(["fill", "write"]) if pool_room else "fill"
        return self.build_lookup(choice, key)

    def build_lookup(self, choice, key, owner_join=None, fill_err=None, write_data=None, write_strobes=None):
        """Makes the ops of one lookup and applies them to the model in lookup order."""
        rng = self.rng
        ops = []
        hold = None
        if choice == "hit":
            entry = self.take_entry()
            if entry is None:
                return None
            ops.append(Op(KIND_HIT, key, entry=entry))
        elif choice in ("victim_fill", "victim_write", "clean"):
            slot = self.take_slot(False)
            if slot is None:
                return None
            ops.append(Op(KIND_VICTIM, key, slot=slot))
        if choice in ("write", "victim_write", "merge"):
            slot = self.take_slot(True)
            if slot is None:
                for op in ops:
                    self.release(op)
                return None
            if write_data is not None:
                self.slot_data[slot] = (write_data, (1 << STRB_W) - 1, self.slot_data[slot][2])
            if write_strobes is not None:
                self.slot_data[slot] = (self.slot_data[slot][0], write_strobes, self.slot_data[slot][2])
            ops.append(Op(KIND_MERGE if choice == "merge" else KIND_WRITE, key, slot=slot))
        if choice in ("victim_fill", "fill", "owner"):
            entry = self.take_entry()
            if entry is None:
                for op in ops:
                    self.release(op)
                return None
            hold = Op(KIND_FILL, key, entry=entry)
            if choice == "owner":
                hold.join = owner_join if owner_join is not None else rng.choice(
                    [JOIN_READ, JOIN_WRITE, JOIN_CANCEL])
                hold.kind = {JOIN_READ: KIND_HIT, JOIN_WRITE: KIND_WRITE, JOIN_CANCEL: None}[hold.join]
                if hold.join == JOIN_WRITE:
                    hold.slot = self.take_slot(True, delay=2)
                    if hold.slot is None:
                        hold.join, hold.kind = JOIN_CANCEL, None
                    elif write_data is not None:
                        self.slot_data[hold.slot] = (write_data, (1 << STRB_W) - 1, self.slot_data[hold.slot][2])
            else:
                hold.join = None
                hold.data = write_data if write_data is not None else rng.getrandbits(LINE_W)
                hold.fill_err = fill_err if fill_err is not None else int(rng.random() < 0.05)
        for op in ops + ([hold] if hold else []):
            self.apply(op)
        if hold is not None:
            self.pinned[key] = hold.entry
        return ops, hold

    def apply(self, op):
        """Model effect of an op, in the lookup order of its line."""
        arrays = self.arrays
        if op.kind == KIND_HIT:
            op.expect = arrays.hit_read(op.key)
            op.err = op.expect["err"]
            self.expected_events[op.key].append(op.expect["event"])
        elif op.kind == KIND_VICTIM:
            op.expect = arrays.victim_read(op.key)
            op.err = op.expect["err"]
            self.expected_events[op.key].append(op.expect["event"])
        elif op.kind == KIND_WRITE:
            stored = arrays.write(op.key, self.slot_data[op.slot][0])
            self.apply_inject(stored)
        elif op.kind == KIND_FILL:
            stored = arrays.fill(op.key, op.data, op.fill_err)
            op.err = op.fill_err
            self.apply_inject(stored)
        elif op.kind == KIND_MERGE:
            data, strobes, _ = self.slot_data[op.slot]
            op.expect, poisoned = arrays.merge(op.key, data, strobes)
            op.err = int(poisoned != 0)
            self.expected_events[op.key].append(op.expect["event"])
            self.apply_inject(arrays.lines[op.key])
        if op.kind is not None:
            self.outstanding.append(op)

    def apply_inject(self, stored):
        if self.pending_inject is not None:
            stored.flip(*self.pending_inject)
            self.pending_inject = None

    def release(self, op):
        if op.kind in (KIND_HIT,) or (op.kind == KIND_FILL):
            self.free_entries.add(op.entry)
        if op.kind in (KIND_VICTIM, KIND_WRITE, KIND_MERGE):
            self.free_slots.add(op.slot)
            self.slot_data.pop(op.slot, None)

    # CYCLE
    def drive(self):
        dut = self.dut
        rng = self.rng
        now = self.cycle
        take = [0, 0]
        ready = int(dut.llc_pipe_pool_ready.value)
        for sub in range(2):
            lookup = None
            room = bool((ready >> sub) & 1)
            if self.directed[sub]:
                args, kwargs = self.directed[sub][0]
                needs_pool = args[0] not in ("fill", "owner")
                # a directed lookup waits for its way's pin to end, as a lookup would
                if (room or not needs_pool) and args[1] not in self.pinned:
                    # waits for a free entry or slot like a lookup that a full tracker holds back
                    lookup = self.build_lookup(*args, **kwargs)
                    if lookup is not None:
                        self.directed[sub].popleft()
            elif self.random_on and rng.random() < self.lookup_rate:
                lookup = self.random_lookup(sub, room)
            if lookup is not None:
                ops, hold = lookup
                take[sub] = POOL_OP_MAX if ops else 0
                if ops:
                    self.stats["pool_takes"] += 1
                self.stage[now + 4].append(("s4", sub, take[sub], ops))
                if hold is not None:
                    self.stage[now + 3].append(("hold", hold))
        dut.pipe_llc_pool_take_a.value = pack((take[1], 2), (take[0], 2))
        if not (ready & 1):
            self.stats["pool_full_even"] += 1
        if not (ready & 2):
            self.stats["pool_full_odd"] += 1

        # S3 places and S4 pushes
        holds = []
        give = [0, 0]
        push_valid = 0
        push = 0
        for action in self.stage.pop(now, []):
            if action[0] == "hold":
                holds.append(action[1])
            else:
                _, sub, count, ops = action
                give[sub] += count
                for port, op in enumerate(ops):
                    op.push_cycle = now
                    push_valid |= 1 << (sub * POOL_OP_MAX + port)
                    push |= op.packed() << (OP_W * (sub * POOL_OP_MAX + port))
        hold_valid = 0
        hold_value = 0
        for port, hold in enumerate(holds):
            sub, row, way = hold.key
            hold_valid |= 1 << port
            hold_value |= pack((hold.entry, TRK_W), ((row << 1) | sub, SET_W), (way, WAY_W),
                               (line_tag(hold.key), TAG_W), (int(hold.join is None), 1)) << (HOLD_W * port)
            if hold.join is None:
                first = now + 2 + rng.randrange(6)
                second = first + 1 + rng.randrange(3)
                self.r_beats.append((first, hold.entry, 0, hold.fill_err and rng.random() < 0.5,
                                     hold.data & ((1 << BEAT_W) - 1)))
                self.r_beats.append((second, hold.entry, 1, hold.fill_err, hold.data >> BEAT_W))
            else:
                due = now + 1 + rng.randrange(8)
                if hold.join == JOIN_WRITE:
                    due = max(due, self.slot_data[hold.slot][2])
                self.joins.append((due, hold))
        dut.pipe_llc_hold_valid_s3.value = hold_valid
        dut.pipe_llc_hold_s3.value = hold_value
        dut.pipe_llc_pool_give_s4.value = pack((give[1], 2), (give[0], 2))
        dut.pipe_llc_push_valid_s4.value = push_valid
        dut.pipe_llc_push_s4.value = push

        # tracker join, one a cycle
        dut.trk_llc_join_valid.value = 0
        due = [j for j in self.joins if j[0] <= now]
        if due:
            item = due[0]
            self.joins.remove(item)
            hold = item[1]
            dut.trk_llc_join.value = pack((hold.entry, TRK_W), (hold.join, 2), (hold.slot, SLOT_W))
            dut.trk_llc_join_valid.value = 1
            if hold.join == JOIN_CANCEL:
                self.free_entries.add(hold.entry)
                self.pinned.pop(hold.key, None)

        # R beat, held until taken
        if self.r_offer is None:
            firsts = {}
            for beat in self.r_beats:
                if beat[1] not in firsts:
                    firsts[beat[1]] = beat
            ready_beats = [b for b in firsts.values() if b[0] <= now]
            if ready_beats:
                self.r_offer = rng.choice(ready_beats)
                self.r_beats.remove(self.r_offer)
        if self.r_offer is not None:
            _, entry, beat, err, data = self.r_offer
            dut.mem_llc_r.value = pack((entry, TRK_W), (beat, 1), (int(err), 1), (data, BEAT_W))
            dut.mem_llc_r_valid.value = 1
        else:
            dut.mem_llc_r_valid.value = 0

        # writeback-buffer read port, line one cycle after the read
        if self.pending_wb_read is not None:
            data, strobes, _ = self.slot_data[self.pending_wb_read]
            dut.mem_llc_wb_rd_data.value = data
            dut.mem_llc_wb_rd_strb.value = strobes
            self.pending_wb_read = None
        rd_ready = 0
        if int(dut.llc_mem_wb_rd_valid.value):
            slot = int(dut.llc_mem_wb_rd_slot.value)
            whole = slot in self.slot_data and self.slot_data[slot][2] <= now
            rd_ready = int(whole and rng.random() < self.wb_rd_ready_rate)
        dut.mem_llc_wb_rd_ready.value = rd_ready
        dut.mem_llc_wb_wr_ready.value = int(rng.random() < self.wb_wr_ready_rate)
        dut.mem_llc_ldb_ready.value = int(not self.ldb_hold and rng.random() < self.ldb_ready_rate)

        # ECC injection, ARM held until done as the register holds it
        dut.reg_llc_inj_arm.value = self.inject_arm

    def sample(self):
        dut = self.dut
        now = self.cycle
        if int(dut.mem_llc_r_valid.value):
            if int(dut.llc_mem_r_ready.value):
                self.r_offer = None
            else:
                self.stats["r_held"] += 1
        if int(dut.llc_mem_wb_rd_valid.value) and int(dut.mem_llc_wb_rd_ready.value):
            self.pending_wb_read = int(dut.llc_mem_wb_rd_slot.value)
        if int(dut.llc_mem_ldb_valid.value) and int(dut.mem_llc_ldb_ready.value):
            entry, err, data = unpack(int(dut.llc_mem_ldb.value), TRK_W, 1, LINE_W)
            self.check_line("line-data slot", [o for o in self.outstanding if o.kind == KIND_HIT
                                               and o.entry == entry], err, data)
        if int(dut.llc_mem_wb_wr_valid.value) and int(dut.mem_llc_wb_wr_ready.value):
            slot, err, data = unpack(int(dut.llc_mem_wb_wr.value), SLOT_W, 1, LINE_W)
            self.check_line("writeback-buffer slot", [o for o in self.outstanding if o.kind == KIND_VICTIM
                                                      and o.slot == slot], err, data)
        if int(dut.llc_reg_inj_done.value):
            if not self.inject_arm:
                self.failures.append(f"cycle {now}: injection done while disarmed")
            self.inject_arm = 0
            self.inject_done += 1
        # an op's error event is out no later than its done
        err_valid = int(dut.llc_err_valid.value)
        errs = int(dut.llc_err.value)
        for sub in range(2):
            if (err_valid >> sub) & 1:
                unc, words, set_idx, way, tag, _, syndrome = unpack(
                    (errs >> (ERR_W * sub)) & ((1 << ERR_W) - 1), 1, 4, SET_W, WAY_W, TAG_W, WAY_W, 8)
                if set_idx & 1 != sub:
                    self.failures.append(f"cycle {now}: error event of sub-array {sub} names set {set_idx}")
                if tag != line_tag((sub, set_idx >> 1, way)):
                    self.failures.append(f"cycle {now}: error event of set {set_idx} way {way} gives tag {tag:#x}")
                key = (sub, set_idx >> 1, way)
                self.seen_events[key].append({"uncorrected": unc, "words": words, "set": set_idx, "way": way,
                                              "syndrome": syndrome})
                self.stats["corrected_events" if not unc else "uncorrected_events"] += 1
        rd_valid = int(dut.llc_trk_rd_done_valid.value)
        wr_valid = int(dut.llc_trk_wr_done_valid.value)
        rd = int(dut.llc_trk_rd_done.value)
        wr = int(dut.llc_trk_wr_done.value)
        for sub in range(2):
            if (wr_valid >> sub) & 1:
                self.done(sub, (wr >> (DONE_W * sub)) & ((1 << DONE_W) - 1))
            if (rd_valid >> sub) & 1:
                self.done(sub, (rd >> (DONE_W * sub)) & ((1 << DONE_W) - 1))

    def check_line(self, where, candidates, err, data):
        if len(candidates) != 1:
            self.failures.append(f"cycle {self.cycle}: {where} write matches {len(candidates)} ops")
            return
        op = candidates[0]
        expect = op.expect
        if err != expect["err"]:
            self.failures.append(f"cycle {self.cycle}: {op} error flag {err}, expected {expect['err']}")
        got = model.words(data)
        for w in range(model.WORDS):
            if not expect["bad"][w] and got[w] != expect["words"][w]:
                self.failures.append(f"cycle {self.cycle}: {op} word {w} is {got[w]:#x}, expected "
                                     f"{expect['words'][w]:#x}")
                break
        op.delivered = True
        if hasattr(op, "push_cycle"):
            self.latencies.append(self.cycle - op.push_cycle)

    def done(self, sub, value):
        kind, pool, entry, slot, line, err = unpack(value, 3, 1, TRK_W, SLOT_W, LINE_IDX_W, 1)
        key = (sub, line >> WAY_W, line & ((1 << WAY_W) - 1))
        if kind in (KIND_HIT, KIND_FILL):
            match = [o for o in self.outstanding if o.kind == kind and o.entry == entry]
        else:
            match = [o for o in self.outstanding if o.kind == kind and o.slot == slot]
        if len(match) != 1:
            self.failures.append(f"cycle {self.cycle}: done of {KIND_NAMES.get(kind, kind)} entry {entry} "
                                 f"slot {slot} matches {len(match)} ops")
            return
        op = match[0]
        self.outstanding.remove(op)
        if op.key != key:
            self.failures.append(f"cycle {self.cycle}: {op} done for {key}")
        if err != op.err:
            self.failures.append(f"cycle {self.cycle}: {op} done with error {err}, expected {op.err}")
        if kind in (KIND_HIT, KIND_VICTIM) and not getattr(op, "delivered", False):
            self.failures.append(f"cycle {self.cycle}: {op} done before its line was handed over")
        if kind in (KIND_HIT, KIND_VICTIM, KIND_MERGE):
            expected = self.expected_events[op.key].popleft()
            seen = self.seen_events[op.key]
            if expected is None:
                if seen:
                    self.failures.append(f"cycle {self.cycle}: {op} reported {seen[0]}, expected no error")
                    seen.popleft()
            elif not seen:
                self.failures.append(f"cycle {self.cycle}: {op} reported no error, expected {expected}")
            else:
                got = seen.popleft()
                for field in ("uncorrected", "words", "set", "way", "syndrome"):
                    if expected[field] is not None and got[field] != expected[field]:
                        self.failures.append(f"cycle {self.cycle}: {op} error event {field} is {got[field]}, "
                                             f"expected {expected[field]}")
            self.stats["reads"] += 1
        else:
            self.stats["writes"] += 1
        self.stats[KIND_NAMES[kind]] += 1
        # an entry's place ends with its op, which unpins the way
        if kind in (KIND_HIT, KIND_FILL) or not pool:
            if not pool:
                self.pinned.pop(op.key, None)
            self.free_entries.add(op.entry)
        if kind in (KIND_VICTIM, KIND_WRITE, KIND_MERGE):
            self.free_slots.add(op.slot)
            self.slot_data.pop(op.slot, None)

    def idle(self):
        return (not self.outstanding and not self.joins and not self.r_beats and self.r_offer is None
                and not any(self.directed) and not self.stage)

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def wait_idle(self, limit=20000):
        start = self.cycle
        while not self.idle():
            if self.cycle - start > limit:
                left = ", ".join(repr(o) for o in self.outstanding[:6])
                raise AssertionError(f"not idle after {limit} cycles: {len(self.outstanding)} ops left ({left}), "
                                     f"{len(self.r_beats)} R beats to send, offered {self.r_offer}, "
                                     f"{len(self.joins)} joins due, failures {self.failures[:3]}")
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 4)

    def lookup(self, sub, *args, **kwargs):
        self.directed[sub].append((args, kwargs))

    async def inject(self, data_flips, check_flips):
        """Arms a flip of the next array write. Called with the unit idle."""
        self.pending_inject = (data_flips, check_flips)
        self.inject_arm = 1
        await ClockCycles(self.dut.clk, 3)

    def finish(self):
        leftover = {k: v for k, v in self.seen_events.items() if v}
        if leftover:
            self.failures.append(f"error events with no op: {leftover}")
        if self.failures:
            raise AssertionError(f"{len(self.failures)} failures, first: " + "; ".join(self.failures[:5]))


async def start(dut, seed, arm_at_reset=None):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for name in ("pipe_llc_pool_take_a", "pipe_llc_hold_valid_s3", "pipe_llc_hold_s3", "pipe_llc_pool_give_s4",
                 "pipe_llc_push_valid_s4", "pipe_llc_push_s4", "trk_llc_join_valid", "trk_llc_join",
                 "mem_llc_r_valid", "mem_llc_r", "mem_llc_ldb_ready", "mem_llc_wb_rd_ready", "mem_llc_wb_rd_data",
                 "mem_llc_wb_rd_strb", "mem_llc_wb_wr_ready", "reg_llc_inj_arm", "reg_llc_inj_mask"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env = Env(dut, seed)

    # arm an injection in the first cycle after reset
    if arm_at_reset is not None:
        data, check = arm_at_reset
        dut.reg_llc_inj_mask.value = (check << LINE_W) | data
        dut.reg_llc_inj_arm.value = 1
        env.inject_arm = 1
        env.pending_inject = arm_at_reset
    cocotb.start_soon(env.run())
    await ClockCycles(dut.clk, 2)
    return env


async def write_all(env, sub=None):
    """Writes every line once, so that reads find written lines."""
    for s in ([0, 1] if sub is None else [sub]):
        for key in env.keys(s):
            env.lookup(s, env.rng.choice(["fill", "write"]), key)
    await env.wait_idle()


def flip_mask(word, data_bits=(), check_bits=()):
    data = 0
    check = 0
    for bit in data_bits:
        data |= 1 << (model.WORD_W * word + bit)
    for bit in check_bits:
        check |= 1 << (model.CHECK_W * word + bit)
    return data, check


async def set_mask(env, data, check):
    env.dut.reg_llc_inj_mask.value = (check << LINE_W) | data
    await env.inject(data, check)


@cocotb.test()
async def test_random_streams(dut):
    """Random ops on both sub-arrays with backpressure on every port and slow writeback data."""
    env = await start(dut, 1)
    await write_all(env)
    env.random_on = True
    for phase, (ldb, wb, rate) in enumerate([(0.7, 0.7, 0.5), (0.2, 0.3, 0.9), (1.0, 1.0, 1.0), (0.5, 0.9, 0.7)]):
        env.ldb_ready_rate = ldb
        env.wb_rd_ready_rate = wb
        env.wb_wr_ready_rate = wb
        env.lookup_rate = rate
        await ClockCycles(dut.clk, 1500)
    env.random_on = False
    await env.wait_idle()
    dut._log.info("METRIC llc_data_random %s cycles %d", dict(env.stats), env.cycle)
    if env.stats["reads"] < 500 or env.stats["writes"] < 300:
        env.failures.append(f"too few ops ran: {dict(env.stats)}")
    env.finish()


@cocotb.test()
async def test_pool_limit(dut):
    """Ops behind two hit reads held at the line-data port fill the pool to its limit, which then refuses
    stage A until they drain."""
    env = await start(dut, 2)
    await write_all(env, 0)
    env.ldb_hold = True
    keys = env.keys(0)
    env.lookup(0, "hit", keys[0])
    env.lookup(0, "hit", keys[1])
    for index in range(POOL_PLACES):
        env.lookup(0, "victim_write", keys[2 + index % (len(keys) - 2)])
    await ClockCycles(dut.clk, 80)
    full_cycles = env.stats["pool_full_even"]
    queued = len(env.outstanding) - 2
    env.ldb_hold = False
    await env.wait_idle()
    dut._log.info("METRIC llc_data_pool_limit queued %d refused_cycles %d", queued, full_cycles)
    if full_cycles < 40 or queued != POOL_PLACES:
        env.failures.append(f"{queued} ops queued and stage A refused for {full_cycles} cycles, expected "
                            f"{POOL_PLACES} ops and a refusal while the port was held")
    env.finish()


@cocotb.test()
async def test_fill_buffer_full(dut):
    """Fills behind held hit reads fill the fill buffer, which then holds R at a last beat until the
    queue moves. First beats of other lines still pass."""
    env = await start(dut, 3)
    await write_all(env, 1)
    env.ldb_hold = True
    keys = env.keys(1)
    for key in keys[:3]:
        env.lookup(1, "hit", key)
    for key in keys[3:3 + FILL_SLOTS + 4]:
        env.lookup(1, "fill", key)
    await ClockCycles(dut.clk, 80)
    held = env.stats["r_held"]
    env.ldb_hold = False
    await env.wait_idle()
    dut._log.info("METRIC llc_data_fill_full r_held_cycles %d", held)
    if held < 40:
        env.failures.append(f"R was held for {held} cycles with the fill buffer full, expected it held "
                            "while the line-data port was")
    env.finish()


@cocotb.test()
async def test_single_bit_errors(dut):
    """Single-bit errors in data and check bits are corrected, reported, counted and scrubbed."""
    env = await start(dut, 4)
    await write_all(env)
    rng = env.rng
    for trial in range(12):
        sub = trial & 1
        key = rng.choice(env.keys(sub))
        word = rng.randrange(model.WORDS)
        if trial % 3 == 2:
            mask = flip_mask(word, check_bits=[rng.randrange(model.CHECK_W)])
        else:
            mask = flip_mask(word, data_bits=[rng.randrange(model.WORD_W)])
        await set_mask(env, *mask)
        env.lookup(sub, "write", key)
        await env.wait_idle()
        env.lookup(sub, "hit", key)
        env.lookup(sub, "hit", key)
        await env.wait_idle()
    if env.inject_done != 12 or env.stats["corrected_events"] != 12:
        env.failures.append(f"{env.inject_done} injections and {env.stats['corrected_events']} corrected "
                            "events, expected 12 of each")
    env.finish()


@cocotb.test()
async def test_inject_first_cycle_after_reset(dut):
    """An injection armed in the first cycle after reset flips the first array write, which the next hit
    read corrects."""
    key = (1, 1, 3)
    env = await start(dut, 12, arm_at_reset=flip_mask(2, data_bits=[11]))
    env.lookup(1, "write", key)
    await env.wait_idle()
    env.lookup(1, "hit", key)
    env.lookup(1, "hit", key)
    await env.wait_idle()
    if env.inject_done != 1 or env.stats["corrected_events"] != 1:
        env.failures.append(f"{env.inject_done} injections and {env.stats['corrected_events']} corrected events "
                            "after an arm in the first cycle after reset, expected 1 of each")
    env.finish()


@cocotb.test()
async def test_double_bit_errors(dut):
    """Two flipped bits in a word are flagged uncorrectable to the tracker and as an error event."""
    env = await start(dut, 5)
    await write_all(env)
    rng = env.rng
    for trial in range(8):
        sub = trial & 1
        key = rng.choice(env.keys(sub))
        word = rng.randrange(model.WORDS)
        bits = rng.sample(range(model.WORD_W), 2)
        await set_mask(env, *flip_mask(word, data_bits=bits))
        env.lookup(sub, "write", key)
        await env.wait_idle()
        env.lookup(sub, "hit", key)
        env.lookup(sub, "clean", key)
        await env.wait_idle()
    if env.stats["uncorrected_events"] != 16:
        env.failures.append(f"{env.stats['uncorrected_events']} uncorrected events, expected 16")
    env.finish()


@cocotb.test()
async def test_merge_over_bad_word(dut):
    """A merge reports no word that it strobes in full, so a merge over a bad word that it replaces logs
    nothing and leaves a clean line. A bad word that it strobes in part, or not at all, is reported."""
    env = await start(dut, 13)
    await write_all(env)
    full = (1 << STRB_W) - 1
    patterns = [("all", lambda word: full), ("word", lambda word: 0xFF << (8 * word)),
                ("part", lambda word: 0x0F << (8 * word)), ("others", lambda word: full & ~(0xFF << (8 * word)))]
    trial = 0
    for bits in (1, 2):
        for name, strobes in patterns:
            sub = trial & 1
            key = (sub, trial % ROWS, (trial * 3) % WAYS)
            word = (trial * 5) % model.WORDS
            await set_mask(env, *flip_mask(word, data_bits=[(trial * 7 + 9 * n) % 64 for n in range(bits)]))
            env.lookup(sub, "write", key)
            await env.wait_idle()
            before = dict(env.stats)
            env.lookup(sub, "merge", key, write_strobes=strobes(word))
            await env.wait_idle()
            env.lookup(sub, "hit", key)
            await env.wait_idle()
            events = sum(env.stats[kind] - before.get(kind, 0) for kind in ("corrected_events",
                                                                           "uncorrected_events"))
            expected = {"all": 0, "word": 0, "part": bits, "others": bits}[name]
            if events != expected:
                env.failures.append(f"{bits}-bit error under a merge strobing {name}: {events} error events, "
                                    f"expected {expected}")
            trial += 1
    env.finish()


@cocotb.test()
async def test_dr19_victim_error_then_writeback(dut):
    """A dirty victim with a corrected error is read out while a WriteBack allocates its way: no scrub
    lands over the new data."""
    env = await start(dut, 6)
    await write_all(env)
    for trial in range(8):
        sub = trial & 1
        key = (sub, trial % ROWS, trial % WAYS)
        await set_mask(env, *flip_mask(trial % model.WORDS, data_bits=[trial * 5 % 64]))
        env.lookup(sub, "write", key)
        await env.wait_idle()
        env.wb_wr_ready_rate = 0.1  # victim line held in R while the write follows
        env.lookup(sub, "victim_write", key)
        await env.wait_idle()
        env.wb_wr_ready_rate = 0.7
        env.lookup(sub, "hit", key)
        await env.wait_idle()
    env.finish()


@cocotb.test()
async def test_dr19_scrub_then_younger_write(dut):
    """A hit read that corrects an error, followed at once by a write of the way: the write's data stays."""
    env = await start(dut, 7)
    await write_all(env)
    for trial in range(8):
        sub = trial & 1
        key = (sub, trial % ROWS, (trial * 3) % WAYS)
        await set_mask(env, *flip_mask(trial % model.WORDS, data_bits=[trial * 7 % 64]))
        env.lookup(sub, "write", key)
        await env.wait_idle()
        env.ldb_ready_rate = 0.2 if trial & 2 else 1.0
        env.lookup(sub, "hit", key)
        env.lookup(sub, "write", key)
        env.lookup(sub, "hit", key)
        await env.wait_idle()
        env.ldb_ready_rate = 0.7
    if env.stats["corrected_events"] != 8:
        env.failures.append(f"{env.stats['corrected_events']} corrected events, expected 8")
    env.finish()


@cocotb.test()
async def test_dr22_errored_fill(dut):
    """A fill from an errored R is written uncorrectable in every word, so a later hit flags the error."""
    env = await start(dut, 8)
    for trial in range(6):
        sub = trial & 1
        key = (sub, trial % ROWS, trial % WAYS)
        env.lookup(sub, "fill", key, fill_err=1)
        await env.wait_idle()
        env.lookup(sub, "hit", key)
        await env.wait_idle()
        env.lookup(sub, "write", key)
        env.lookup(sub, "hit", key)
        await env.wait_idle()
    if env.stats["uncorrected_events"] != 6:
        env.failures.append(f"{env.stats['uncorrected_events']} uncorrected events, expected 6")
    env.finish()


@cocotb.test()
async def test_owner_answers(dut):
    """An entry's own place: a read after a no-data answer, a dirty-data write, or no op at all."""
    env = await start(dut, 9)
    await write_all(env)
    for trial in range(24):
        sub = trial & 1
        key = env.rng.choice(env.keys(sub))
        env.lookup(sub, "owner", key, owner_join=trial % 3)
        env.lookup(sub, "hit", key)
    await env.wait_idle()
    env.finish()


@cocotb.test()
async def test_hit_read_rate(dut):
    """An unloaded hit read offers its line three cycles after S4 (issued in its push cycle, then array read,
    check, line-data write), and hit reads back to back on both sub-arrays, sharing the one line-data port,
    pass 0.6 lines a cycle."""
    env = await start(dut, 10)
    await write_all(env)
    env.ldb_ready_rate = 1.0
    env.lookup(0, "hit", (0, 0, 0))
    await env.wait_idle()
    unloaded = env.latencies[-1]
    reads = 60
    for index in range(reads):
        for sub in range(2):
            env.lookup(sub, "hit", env.keys(sub)[index % len(env.keys(sub))])
    start_cycle = env.cycle
    await env.wait_idle()
    # the idle wait adds four cycles at the end
    rate = 2 * reads / (env.cycle - start_cycle - 4)
    dut._log.info("METRIC llc_data_hit_read unloaded_cycles %d lines_per_cycle %.2f", unloaded, rate)
    if unloaded > 3:
        env.failures.append(f"unloaded hit read took {unloaded} cycles from S4 to the line-data write, budget 3")
    if rate < 0.6:
        env.failures.append(f"hit reads ran at {rate:.2f} lines a cycle, budget 0.6")
    env.finish()


@cocotb.test()
async def test_entry_places_with_full_pool(dut):
    """DR20: with the pool full behind held hit reads, every tracker entry still places its later op on the
    same sub-array and joins, and all of it drains once the port moves."""
    env = await start(dut, 11)
    await write_all(env, 0)
    env.ldb_hold = True
    keys = env.keys(0)
    env.lookup(0, "hit", keys[0])
    env.lookup(0, "hit", keys[1])
    # two ops each, so these fill the pool exactly
    for index in range(POOL_PLACES // POOL_OP_MAX):
        env.lookup(0, "victim_write", keys[2 + index % 4])
    await ClockCycles(dut.clk, 40)
    refused_before = env.stats["pool_full_even"]
    for index in range(min(TRK_ENTRIES, len(keys)) - 2):
        env.lookup(0, "owner", keys[2 + index], owner_join=(JOIN_WRITE, JOIN_READ)[index % 2])
    await ClockCycles(dut.clk, 200)
    refused = env.stats["pool_full_even"] - refused_before
    joined = not env.joins and not env.directed[0]
    env.ldb_hold = False
    await env.wait_idle()
    dut._log.info("METRIC llc_data_places_with_full_pool refused_cycles %d joins_done %s", refused, joined)
    if refused < 200 or not joined:
        env.failures.append(f"stage A refused for {refused} of 200 cycles and joins {'were' if joined else 'were not'} "
                            "all taken, expected a full pool throughout and every join taken")
    env.finish()


@cocotb.test()
async def test_write_rate(dut):
    """Writes back to back on one sub-array, with their slots whole and every port ready, issue two in every
    three cycles from the line buffers. Both sub-arrays together share the one writeback-buffer read port."""
    env = await start(dut, 12)
    env.slot_delay = 0
    env.wb_rd_ready_rate = 1.0
    env.wb_wr_ready_rate = 1.0
    env.ldb_ready_rate = 1.0
    writes = 120
    rates = []
    for subs in ([0], [1], [0, 1]):
        for index in range(writes):
            for sub in subs:
                env.lookup(sub, "write", env.keys(sub)[index % len(env.keys(sub))])
        start_cycle = env.cycle
        await env.wait_idle()
        # the idle wait adds four cycles at the end
        rates.append(len(subs) * writes / (env.cycle - start_cycle - 4))
    dut._log.info("METRIC llc_data_write_rate even %.2f odd %.2f both %.2f lines_per_cycle", *rates)
    for sub in range(2):
        if rates[sub] < 0.6:
            env.failures.append(f"writes on sub-array {sub} ran at {rates[sub]:.2f} a cycle, budget two in three")
    env.finish()
