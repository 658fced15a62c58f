from dataclasses import dataclass, field

from .channels import LINE_W, line_bank, line_set

LLC_WAYS = 8
LINE_BYTES = LINE_W // 8
FULL_STROBE = (1 << LINE_BYTES) - 1


@dataclass
class HeldLine:
    line: int
    certain: bool              # held for sure, else perhaps held
    dirty: object              # True, False, or None when either
    pins: int = 0


@dataclass
class Lookup:
    """What one lookup did in the slice. None in a field means that the specification allows either value."""
    op: str
    line: int
    hit: object
    allocated: object = False
    ar: object = False         # the op's own line is read from memory
    aw: object = False         # the op's own data is written to memory
    victims: tuple = ()        # lines that this allocation may have evicted
    victim: int = None         # the line it certainly evicted
    dirty_victims: tuple = ()  # (line, data) of evicted lines whose eviction may write memory
    pinned: bool = False
    counted: bool = True
    err: bool = False          # a hit read of a line whose fill came from an R with an error


@dataclass
class Range:
    low: int = 0
    high: int = 0

    def add(self, certain, possible=True):
        self.low += int(bool(certain))
        self.high += int(bool(possible))

    def holds(self, value):
        return self.low <= value <= self.high


@dataclass
class BankCounts:
    hit: Range = field(default_factory=Range)
    miss: Range = field(default_factory=Range)
    dirty_evict: Range = field(default_factory=Range)
    lookups: int = 0


def merge(old, data, strobe):
    """The bytes of data whose strobe bit is set, over old."""
    mask = 0
    for byte in range(LINE_BYTES):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return old & ~mask | data & mask


class LlcModel:
    """The last-level cache slices of both banks as the specification fixes them, one lookup at a time.

    Calls come in lookup order. Every held line carries the last data that reached the node for it, so the
    slice keeps no data of its own. A line whose set saw an allocation that may have evicted it becomes
    perhaps held, since the victim choice is free, and the model never predicts an outcome that depends on it.
    """

    def __init__(self, memory_init=None, ways=LLC_WAYS, slot_free=None):
        self.ways = ways
        self.slot_free = slot_free          # the writeback buffer has a free slot: True, False or None
        self.alloc_dis = False              # RWZ_LLC_CTRL.ALLOC_DIS: True, False or None while changing
        self.sets = {}                      # (bank, set) -> {line: HeldLine}
        self.last = {}                      # (bank, set) -> line last hit or allocated
        self.node = dict(memory_init or {})
        self.memory = {line: {value} for line, value in self.node.items()}
        self.history = {line: [value] for line, value in self.node.items()}
        self.last_write = {}                # line -> history index of the newest memory write
        self.lost = set()
        self.poisoned = set()               # held lines filled from an R with an error
        self.counts = [BankCounts(), BankCounts()]
        self._victim_dirty = {}

    # STATE
    def key(self, line):
        return line_bank(line), line_set(line)

    def entries(self, line):
        return self.sets.setdefault(self.key(line), {})

    def held(self, line):
        """True when the line is certainly held, None when perhaps, False when certainly not."""
        entry = self.entries(line).get(line)
        if entry is None:
            return False
        return True if entry.certain else None

    def dirty(self, line):
        entry = self.entries(line).get(line)
        return False if entry is None else entry.dirty

    def data(self, line):
        """The last data that reached the node for the line, which a hit returns."""
        if line not in self.node:
            self.node[line] = 0
            self.memory[line] = {0}
            self.history[line] = [0]
        return self.node[line]

    def memory_values(self, line):
        self.data(line)
        return set(self.memory[line])

    def _arrive(self, line, value):
        self.data(line)
        self.node[line] = value
        self.history[line].append(value)
        self.lost.discard(line)

    def _memory_write(self, line, certain):
        value = self.data(line)
        if certain:
            self.memory[line] = {value}
        else:
            self.memory[line].add(value)

    # ALLOCATION
    def _allocate(self, line, slot_free):
        """Allocates a way for the line. Returns (allocated, possible victims, certain victim)."""
        if self.alloc_dis is True:
            return False, (), None
        entries = self.entries(line)
        others = [entry for key, entry in entries.items() if key != line]
        allocated = None if self.alloc_dis is None else True
        if len(others) < self.ways:
            self._insert(line, allocated is True)
            return allocated, (), None

        # no way is known to be invalid, so the victim is one of the unpinned ways
        free = [entry for entry in others if not entry.pins]
        last = self.last.get(self.key(line))
        if len(free) > 1:
            free = [entry for entry in free if entry.line != last]
        full = all(entry.certain for entry in others)
        if not free:
            if full:
                return False, (), None
            self._insert(line, False)
            return None, (), None
        slot = self.slot_free if slot_free is None else slot_free
        if slot is False and full and all(entry.dirty is True for entry in free):
            return False, (), None
        if slot is not True and any(entry.dirty is not False for entry in free):
            allocated = None
        victim = free[0].line if full and len(free) == 1 and allocated is True else None
        for entry in free:
            if entry.line == victim:
                del entries[entry.line]
                self.poisoned.discard(entry.line)
            else:
                entry.certain = False
        self._insert(line, allocated is True)
        return allocated, tuple(entry.line for entry in free), victim

    def _insert(self, line, certain):
        entries = self.entries(line)
        entry = entries.get(line)
        if entry is None:
            entries[line] = HeldLine(line, certain, False)
        elif certain:
            entry.certain = True

    def _evictions(self, lookup, victims, victim):
        written = []
        possible = False
        certain = False
        for line in victims:
            dirty = self._victim_dirty.get(line)
            if dirty is False:
                continue
            possible = True
            if line == victim and dirty is True:
                certain = True
            self._memory_write(line, line == victim and dirty is True)
            written.append((line, self.data(line)))
        lookup.victims = victims
        lookup.victim = victim
        lookup.dirty_victims = tuple(written)
        self.counts[line_bank(lookup.line)].dirty_evict.add(certain, possible)

    def _lookup(self, op, line, counted=True):
        entries = self.entries(line)
        self._victim_dirty = {l: entry.dirty for l, entry in entries.items()}
        lookup = Lookup(op, line, self.held(line), counted=counted)
        lookup.err = lookup.hit is True and line in self.poisoned
        if counted:
            counts = self.counts[line_bank(line)]
            counts.lookups += 1
            counts.hit.add(lookup.hit is True, lookup.hit is not False)
            counts.miss.add(lookup.hit is False, lookup.hit is not True)
        return lookup

    def _touch(self, line, certain):
        # an op that may or may not have touched its way leaves the last way unknown
        self.last[self.key(line)] = line if certain else None

    def _mark_dirty(self, line, certain):
        entry = self.entries(line).get(line)
        if entry is None:
            return
        if certain and entry.certain:
            entry.dirty = True
        elif entry.dirty is not True:
            entry.dirty = None

    def _pin(self, lookup):
        entry = self.entries(lookup.line).get(lookup.line)
        if entry is not None:
            entry.pins += 1
            lookup.pinned = True

    def done(self, lookup):
        """The op behind a pin completed: its request, BI or bypass write piece."""
        if not lookup.pinned:
            return
        lookup.pinned = False
        entry = self.entries(lookup.line).get(lookup.line)
        if entry is not None and entry.pins:
            entry.pins -= 1

    def fill_error(self, lookup):
        """The R of a filling miss was not OKAY. The line is allocated with check bits that are uncorrectable in
        every word, so every later read of it from the slice flags the error until a full write replaces it."""
        if lookup.allocated is not False:
            self.poisoned.add(lookup.line)

    def _replaced(self, line):
        self.poisoned.discard(line)

    # OPS
    def request(self, line, owner=False, slot_free=None):
        """A ReadShared, ReadUnique or CleanUnique with data. owner: the lookup snoops an owner."""
        lookup = self._lookup("request", line)
        if owner:
            # a hit pins the way and marks it dirty whatever the owner answers, a miss allocates nothing
            lookup.ar = False if lookup.hit is True else None
            if lookup.hit is not False:
                self._mark_dirty(line, lookup.hit is True)
                self._pin(lookup)
                self._touch(line, lookup.hit is True)
            return lookup
        lookup.ar = None if lookup.hit is None else not lookup.hit
        if lookup.hit is True:
            self._touch(line, True)
            return lookup
        before = self.dirty(line)
        allocated, victims, victim = self._allocate(line, slot_free)
        self._evictions(lookup, victims, victim)
        if lookup.hit is None:
            lookup.allocated = False if allocated is False else None
        else:
            lookup.allocated = allocated
        if allocated is not False:
            entry = self.entries(line)[line]
            if lookup.hit is False:
                entry.dirty = False
            elif before is not False:
                entry.dirty = None
            self._pin(lookup)
        self._touch(line, allocated is True)
        return lookup

    def answer(self, lookup, data=None, dirty=False):
        """The owner's answer for a request that snooped an owner, or a target's answer for a BI. data is None
        for an answer without data."""
        if lookup.op == "request":
            if data is None:
                # a miss reads memory, a hit reads the way
                lookup.ar = None if lookup.hit is None else not lookup.hit
            else:
                lookup.ar = False
        if data is None or not dirty:
            return
        self._arrive(lookup.line, data)
        self._replaced(lookup.line)
        lookup.aw = None if lookup.hit is None else not lookup.hit
        if lookup.aw is not False:
            self._memory_write(lookup.line, lookup.aw is True)

    def writeback(self, line, data, active=False, slot_free=None):
        """A WriteBack's lookup. active: a request, bypass piece or BI of the line is active at it."""
        lookup = self._lookup("writeback", line)
        self._arrive(line, data)
        self._replaced(line)
        if lookup.hit is True:
            self._mark_dirty(line, True)
            self._touch(line, True)
            return lookup
        if active:
            lookup.allocated = False if lookup.hit is False else None
            lookup.aw = True if lookup.hit is False else None
            if lookup.hit is None:
                self._mark_dirty(line, False)
            self._memory_write(line, lookup.aw is True)
            return lookup
        allocated, victims, victim = self._allocate(line, slot_free)
        if lookup.hit is None and allocated is not True:
            allocated = None
        lookup.allocated = allocated if lookup.hit is False else None
        self._evictions(lookup, victims, victim)
        lookup.aw = {True: False, False: True, None: None}[allocated]
        if allocated is not False:
            self._mark_dirty(line, allocated is True)
        self._touch(line, allocated is True)
        if lookup.aw is not False:
            self._memory_write(line, lookup.aw is True)
        return lookup

    def evict(self, line):
        return Lookup("evict", line, self.held(line), counted=False)

    def clean_unique_comp(self, line):
        return Lookup("clean_unique", line, self.held(line), counted=False)

    def back_invalidation(self, line):
        """A BI, of a filter victim or of a sweep. Its dirty answers come through answer()."""
        lookup = self._lookup("bi", line, counted=False)
        if lookup.hit is not False:
            self._mark_dirty(line, lookup.hit is True)
            self._pin(lookup)
        return lookup

    def bypass_read(self, line):
        lookup = self._lookup("bypass_read", line)
        lookup.ar = None if lookup.hit is None else not lookup.hit
        if lookup.hit is not False:
            self._touch(line, lookup.hit is True)
        return lookup

    def bypass_write(self, line, data, strobe=FULL_STROBE):
        """A bypass write piece. data is the whole line, and strobe has one bit per byte."""
        lookup = self._lookup("bypass_write", line)
        self._arrive(line, merge(self.data(line), data, strobe))
        if strobe == FULL_STROBE:
            self._replaced(line)
        lookup.aw = None if lookup.hit is None else not lookup.hit
        if lookup.hit is not False:
            self._mark_dirty(line, lookup.hit is True)
            self._pin(lookup)
            self._touch(line, lookup.hit is True)
        if lookup.aw is not False:
            # a miss writes only the strobed bytes, over whatever memory holds
            values = {merge(old, data, strobe) for old in self.memory[line]}
            if lookup.aw is True:
                self.memory[line] = values
            else:
                self.memory[line] |= values
        return lookup

    def set_alloc_dis(self, value):
        """RWZ_LLC_CTRL.ALLOC_DIS as the next lookups see it; None while a write may or may not apply."""
        self.alloc_dis = value

    # MAINTENANCE
    def maint(self, op, base_page, limit_page):
        """An LLC MAINT over a page range, as at its CMD_DONE. Returns (certain writes, possible writes)."""
        certain, possible = [], []
        for key, entries in self.sets.items():
            for line, entry in list(entries.items()):
                if not base_page <= line >> 6 <= limit_page:
                    continue
                if entry.dirty is not False:
                    write = (line, self.data(line))
                    (certain if entry.dirty is True and entry.certain else possible).append(write)
                    entry.dirty = False
                if op == "clean_inv":
                    del entries[line]
                    self.poisoned.discard(line)
        for line in self.node:
            if base_page <= line >> 6 <= limit_page:
                self.memory[line] = {self.node[line]}
        return certain, possible

    # ERRORS AND RESET
    def tag_error(self, line):
        """An uncorrected tag error dropped the line's way. A dirty line's data is lost."""
        self.data(line)
        self.poisoned.discard(line)
        entry = self.entries(line).pop(line, None)
        if entry is not None and entry.dirty is not False:
            self.lost.add(line)
            if len(self.memory[line]) == 1:
                self.node[line] = next(iter(self.memory[line]))

    def reset(self):
        for entries in self.sets.values():
            for line, entry in entries.items():
                if entry.dirty is not False:
                    self.lost.add(line)
                    if len(self.memory[line]) == 1:
                        self.node[line] = next(iter(self.memory[line]))
        self.sets = {}
        self.last = {}
        self.alloc_dis = False
        self.poisoned = set()
        self.counts = [BankCounts(), BankCounts()]

    # MEMORY CHECKS
    def check_write(self, line, data):
        """Whether a memory write of the line may carry this data: a value that the line had, no older than
        the last write. Returns None when allowed, else the reason."""
        self.data(line)
        history = self.history[line]
        matches = [index for index, value in enumerate(history) if value == data]
        if not matches:
            return "carries data that the line never had"
        index = matches[-1]
        if index < self.last_write.get(line, 0):
            return f"carries version {index} after version {self.last_write[line]}"
        self.last_write[line] = index
        return None

    def expected_memory(self, line):
        """Memory's value after an LLC clean that no write of the line followed, None for a lost line."""
        if line in self.lost:
            return None
        return self.data(line)


@dataclass
class PortHold:
    since: int                 # cycle from which the line is certainly held
    writes_done: bool          # every earlier memory write of the line had its B before that cycle


class LlcPortTracker:
    """The slice as far as the ports show it, for the top-level scoreboard.

    Lookups are not seen at the ports, so a line is certainly held only where the order of lookups does not
    matter: its set has met no more lines than it has ways, so no allocation there can evict, and the op
    that put it in the slice has completed. Such a line is hit by every later request, and none of its data
    is written to memory except by an LLC MAINT.
    """

    def __init__(self, ways=LLC_WAYS):
        self.ways = ways
        self.sets = {}              # (bank, set) -> lines that may be held
        self.holds = {}             # line -> PortHold
        self.touched = {}           # line -> cycle of its last op
        self.alloc_sure = True      # ALLOC_DIS was never set since reset
        self.enabled = True         # no LLC ECC injection was armed since reset
        self.maint = None           # (op, base page, limit page, cycle written) of a running LLC MAINT

    def key(self, line):
        return line_bank(line), line_set(line)

    def touch(self, line, cycle):
        lines = self.sets.setdefault(self.key(line), set())
        lines.add(line)
        self.touched[line] = cycle
        if len(lines) > self.ways:
            for other in lines:
                self.holds.pop(other, None)

    def held_since(self, line):
        hold = self.holds.get(line)
        return None if hold is None else hold.since

    def _may_hold(self, line):
        return self.enabled and len(self.sets.get(self.key(line), ())) <= self.ways

    def _in_maint(self, line):
        return self.maint is not None and self.maint[1] <= line >> 6 <= self.maint[2]

    def request_done(self, line, read, cycle):
        """A request that snooped nobody took its data: from the slice when it made no AR, else from memory,
        and a miss allocates."""
        if not self._may_hold(line) or self._in_maint(line):
            return
        if not read:
            self.holds.setdefault(line, PortHold(cycle, False))
        elif self.alloc_sure:
            # the read waited for the B of every earlier write of the line
            self.holds[line] = PortHold(cycle, True)
        else:
            self.holds.pop(line, None)

    def writeback_done(self, line, alone, cycle):
        """A WriteBack's RelComp. alone: no request, bypass piece or BI of the line can have been active at its
        lookup, so a miss allocates."""
        if line in self.holds or not self._may_hold(line) or self._in_maint(line):
            return
        if alone and self.alloc_sure:
            self.holds[line] = PortHold(cycle, False)

    def unsure(self, line):
        self.holds.pop(line, None)

    def write_forbidden(self, line):
        """A memory write of the line now breaks the slice's rules."""
        hold = self.holds.get(line)
        return hold is not None and hold.writes_done and not self._in_maint(line)

    def set_alloc_dis(self, value):
        if value:
            self.alloc_sure = False

    def inject(self):
        self.enabled = False
        self.holds = {}

    def maint_start(self, op, base_page, limit_page, cycle):
        self.maint = (op, base_page, limit_page, cycle)
        if op == "clean_inv":
            for line in [line for line in self.holds if base_page <= line >> 6 <= limit_page]:
                del self.holds[line]

    def maint_done(self, cycle, refused=False):
        if self.maint is None:
            return
        op, base_page, limit_page, written = self.maint
        self.maint = None
        if op != "clean_inv" or refused:
            return
        # a line of the range with no op since the command write is no longer held
        for lines in self.sets.values():
            for line in [line for line in lines if base_page <= line >> 6 <= limit_page
                         and self.touched.get(line, -1) < written]:
                lines.discard(line)

    def reset(self):
        self.sets = {}
        self.holds = {}
        self.touched = {}
        self.alloc_sure = True
        self.enabled = True
        self.maint = None
