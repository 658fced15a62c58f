import collections
import os
from dataclasses import dataclass

PAGE_W = 28
LINE_ADDR_W = 34
NUM_BANKS = 2
SUBARRAYS = 2
NUM_DOMAINS = 8
NUM_WINDOWS = 8
EPOCH_MASK = 0xFFFF
SWEEP_BI_MAX = 8  # sweep BIs per bank, as the tracker caps them
PIPE_LATENCY = 4  # stage A to S4
KEPT_CYCLES = 3  # a pass reaching S4 this soon after a birth finds the next kept entry not yet cleared

CMD_NONE, CMD_MOVE, CMD_WINDOW, CMD_MAINT = 0, 1, 2, 3
SCOPE_RANGE, SCOPE_CORE, SCOPE_DOMAIN, SCOPE_RESERVED = 0, 1, 2, 3
ERR_COMMAND = 7


@dataclass(frozen=True)
class Config:
    name: str
    cores: int
    sets: int

    @property
    def set_w(self):
        return self.sets.bit_length() - 1

    @property
    def row_w(self):
        return self.set_w - 1

    @property
    def rows(self):
        return self.sets // 2

    @property
    def core_w(self):
        return max(1, (self.cores - 1).bit_length())

    @property
    def all_cores(self):
        return (1 << self.cores) - 1


CONFIGS = {
    "full": Config("full", 16, 1024),
    "layout": Config("layout", 16, 256),
    "formal": Config("formal", 4, 4),
}


def current_config():
    return CONFIGS[os.environ.get("RWZ_BUILD", "full")]


# PACKED STRUCTS, fields listed from the most significant one
def layouts(cfg):
    return {
        "cmd": [("op", 2), ("window", 3), ("maint_clean_inv", 1), ("maint_llc", 1), ("scope", 2),
                ("arg", 4), ("maint_base", PAGE_W), ("maint_limit", PAGE_W)],
        "win": [("base", PAGE_W), ("limit", PAGE_W), ("nc", 1)],
        "range": [("valid", 1), ("base", PAGE_W), ("limit", PAGE_W)],
        "scope": [("llc", 1), ("clean_only", 1), ("by_range", 1), ("base", PAGE_W), ("limit", PAGE_W),
                  ("cores", cfg.cores)],
        "done": [("set", cfg.set_w), ("revisit", 1)],
        "err": [("cls", 3), ("count", 5), ("bank", 1), ("line", LINE_ADDR_W),
                ("core", cfg.core_w), ("way", 4), ("syndrome", 7)],
    }


def width(layout):
    return sum(w for _, w in layout)


def pack(layout, values):
    word = 0
    for name, w in layout:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << w), f"{name}={value} does not fit {w} bits"
        word = (word << w) | value
    return word


def unpack(layout, word):
    out = {}
    for name, w in reversed(layout):
        out[name] = word & ((1 << w) - 1)
        word >>= w
    return out


def pack_array(elem_w, items):
    word = 0
    for i, item in enumerate(items):
        word |= int(item) << (i * elem_w)
    return word


def unpack_array(elem_w, count, word):
    return [(word >> (i * elem_w)) & ((1 << elem_w) - 1) for i in range(count)]


def lowest_domain(masks, core):
    for domain, mask in enumerate(masks):
        if (mask >> core) & 1:
            return domain
    return 0


def moving_cores(cfg, shadow, active):
    moving = 0
    for core in range(cfg.cores):
        if lowest_domain(shadow, core) != lowest_domain(active, core):
            moving |= 1 << core
    return moving


def masks_valid(cfg, shadow):
    for core in range(cfg.cores):
        if sum((mask >> core) & 1 for mask in shadow) != 1:
            return False
    return True


class Lagged:
    """A status seen through registers: the value driven in a cycle is the truth some cycles ago."""

    def __init__(self, lag, initial):
        self.history = collections.deque([initial] * (lag + 1), maxlen=lag + 1)

    def push(self, truth):
        self.history.append(truth)

    @property
    def seen(self):
        return self.history[0]


class BankModel:
    """Pass-done behaviour of one bank: stage A takes at most one offered pass on a sub-array that the
    traffic lane leaves idle, and S4 reports it PIPE_LATENCY cycles later. Each set holds some lines in
    scope, a pass removes one of them when a sweep BI entry is free and the kept entry is ready, and
    reports revisit while any is left or when it found no entry. The tracker's room flag for the
    walker is made as the tracker makes it, from the BIs and the passes in S1 to S3."""

    def __init__(self, cfg, rng, bank):
        self.cfg = cfg
        self.rng = rng
        self.bank = bank
        self.lines = [0] * cfg.sets
        self.bi = []  # [cycles left, targets]
        self.pipe = collections.deque()  # (cycle at S4, set)
        self.in_flight = set()
        self.passes = [0] * cfg.sets
        self.clean = [False] * cfg.sets
        self.traffic_busy = 0.5  # chance that the traffic lane holds a sub-array
        self.starve = 0
        self.turn = 0
        self.bi_life = (20, 60)
        self.bi_targets = 0
        self.max_flight = 0
        self.errors = []
        self.bi_made = 0
        self.revisits = 0
        self.llc = False
        self.memory = None
        self.slot_free = 1.0  # chance that an LLC pass finds a writeback slot
        self.traffic_stay = 0.0  # chance that the traffic lane keeps last cycle's sub-array
        self.traffic_sub = 0
        self.dense_rows = None  # lines only in this many last rows of each sub-array
        self.last_birth = -KEPT_CYCLES
        self.no_room = 0  # passes that found no sweep BI entry
        self.forced = 0  # urgent passes taken
        self.room_held = None  # 0 or 1 holds the room flag there instead of modelling it
        self.lines_sub = None  # lines only in sets of this sub-array

    def start_sweep(self, density):
        first = self.cfg.rows - self.dense_rows if self.dense_rows else 0
        self.lines = [self.draw_lines(density)
                      if (set_idx >> 1) >= first and self.lines_sub in (None, set_idx & 1) else 0
                      for set_idx in range(self.cfg.sets)]
        self.passes = [0] * self.cfg.sets
        self.clean = [False] * self.cfg.sets
        self.bi_made = 0
        self.revisits = 0
        self.no_room = 0
        self.forced = 0

    def draw_lines(self, density):
        count = 0
        for weight in density:
            if self.rng.random() < weight:
                count += 1
        return count

    def choose_ready(self, valid, forced):
        """valid and forced: per sub-array. Returns the ready bits (at most one set)."""
        offered = [sub for sub in range(SUBARRAYS) if valid[sub]]
        if not offered:
            self.starve = 0
            return [0] * SUBARRAYS
        # a pass at its cursor's lag limit goes first, and two such passes alternate
        urgent = [sub for sub in offered if forced[sub]]
        if urgent:
            sub = urgent[0] if len(urgent) == 1 else self.turn
            self.turn = 1 - sub
            self.starve = 0
            return [int(s == sub) for s in range(SUBARRAYS)]
        traffic = None
        if self.rng.random() < self.traffic_busy:
            if not self.traffic_stay or self.rng.random() >= self.traffic_stay:
                self.traffic_sub = self.rng.randrange(SUBARRAYS)
            traffic = self.traffic_sub
        free = [sub for sub in offered if sub != traffic]
        if not free and self.starve >= 7:
            free = offered
        ready = [0] * SUBARRAYS
        if free:
            sub = self.rng.choice(free)
            ready[sub] = 1
            self.turn = 1 - sub
            self.starve = 0
        else:
            self.starve += 1
        return ready

    def take(self, cycle, sub, row):
        set_idx = (row << 1) | sub
        if set_idx in self.in_flight:
            self.errors.append(f"bank {self.bank} set {set_idx} issued twice at cycle {cycle}")
        if self.clean[set_idx]:
            self.errors.append(f"bank {self.bank} set {set_idx} passed again after a clean pass")
        self.in_flight.add(set_idx)
        self.max_flight = max(self.max_flight, len(self.in_flight))
        self.pipe.append((cycle + PIPE_LATENCY, set_idx))

    def done_due(self, cycle):
        """The S4 report of this cycle, if any: (set, revisit)."""
        if not self.pipe or self.pipe[0][0] != cycle:
            return None
        _, set_idx = self.pipe.popleft()
        self.in_flight.discard(set_idx)
        self.passes[set_idx] += 1
        if self.llc:
            # an LLC pass writes at most one dirty line of the set and makes no BI
            if self.lines[set_idx] > 0 and self.rng.random() < self.slot_free:
                self.lines[set_idx] -= 1
                self.memory.write(sweep=True)
        elif self.lines[set_idx] > 0:
            if len(self.bi) < SWEEP_BI_MAX and cycle - self.last_birth >= KEPT_CYCLES:
                self.lines[set_idx] -= 1
                self.bi.append([self.rng.randint(*self.bi_life), self.bi_targets])
                self.bi_made += 1
                self.last_birth = cycle
            else:
                self.no_room += 1
        revisit = self.lines[set_idx] > 0
        if revisit:
            self.revisits += 1
        else:
            self.clean[set_idx] = True
        return set_idx, revisit

    def room_next(self, cycle):
        """The room flag for the next cycle, after this cycle's births and frees: low after a pass in
        S1, and otherwise high while the BIs and the passes in S2 and S3 leave an entry."""
        if self.room_held is not None:
            return self.room_held
        at_s4 = [due for due, _ in self.pipe]
        if cycle + 3 in at_s4:
            return 0
        ahead = sum(1 for due in at_s4 if due in (cycle + 1, cycle + 2))
        return int(len(self.bi) + ahead < SWEEP_BI_MAX)

    def tick(self):
        for entry in self.bi:
            entry[0] -= 1
        self.bi = [entry for entry in self.bi if entry[0] > 0]

    def bi_snoop_cores(self):
        cores = 0
        for _, targets in self.bi:
            cores |= targets
        return cores


class MemoryModel:
    """Writes of one bank's memory master that have joined the memory order, each until its B. A
    snapshot pulse takes the writes then held, and the busy output is high, a register late, until
    each of them has its B."""

    def __init__(self, rng):
        self.rng = rng
        self.writes = {}  # id: cycles to B
        self.next_id = 0
        self.snapshot = set()
        self.sweep_writes = set()
        self.rate = 0.0
        self.life = (10, 150)
        self.busy_seen = Lagged(1, 0)

    def write(self, sweep=False):
        self.writes[self.next_id] = self.rng.randint(*self.life)
        if sweep:
            self.sweep_writes.add(self.next_id)
        self.next_id += 1

    def snap(self):
        self.snapshot = set(self.writes)

    def step(self):
        if self.rate and self.rng.random() < self.rate:
            self.write()
        for key in list(self.writes):
            self.writes[key] -= 1
            if self.writes[key] <= 0:
                del self.writes[key]
        self.snapshot &= set(self.writes)
        self.sweep_writes &= set(self.writes)
        self.busy_seen.push(int(bool(self.snapshot)))


class TrafficModel:
    """Core requests through ingress queues into tracker entries, with the snoops those entries send.
    A core's REQ port closes one cycle after the close output rises, as ingress registers it."""

    def __init__(self, cfg, rng):
        self.cfg = cfg
        self.rng = rng
        self.queued = [0] * cfg.cores
        self.entries = []  # [cycles left, core, bank, snoop targets, snoop cycles left, page]
        self.req_rate = 0.0
        self.core_rate = {}
        self.snoop_rate = 0.2
        self.life = (10, 100)
        self.page_pool = []
        self.closed_seen = 0
        self.prio_seen = 0
        self.hold_seen = [None, None]
        self.no_snoop = 0  # cores that no filter entry holds any more, so no new snoop reaches them

    def in_hold(self, page):
        for rng in self.hold_seen:
            if rng is not None and rng["valid"] and rng["base"] <= page <= rng["limit"]:
                return True
        return False

    def step(self, close, prio, hold):
        # ports and arbiters act on the registered copies from the previous cycle
        for core in range(self.cfg.cores):
            rate = self.core_rate.get(core, self.req_rate)
            if rate and self.rng.random() < rate and self.queued[core] < 16:
                if (self.closed_seen >> core) & 1:
                    continue
                self.queued[core] += 1
        for bank in range(NUM_BANKS):
            waiting = [c for c in range(self.cfg.cores) if self.queued[c]]
            if not waiting:
                continue
            first = [c for c in waiting if (self.prio_seen >> c) & 1]
            core = self.rng.choice(first or waiting)
            page = self.rng.choice(self.page_pool) if self.page_pool else 0
            if self.in_hold(page):
                continue
            self.queued[core] -= 1
            targets = 0
            snoop_life = 0
            if self.rng.random() < self.snoop_rate:
                targets = (1 << self.rng.randrange(self.cfg.cores)) & ~self.no_snoop
                snoop_life = self.rng.randint(5, 40)
            self.entries.append([self.rng.randint(*self.life), core, bank, targets, snoop_life,
                                 page])
        for entry in self.entries:
            entry[0] -= 1
            entry[4] -= 1
        self.entries = [e for e in self.entries if e[0] > 0]
        self.closed_seen = close
        self.prio_seen = prio
        self.hold_seen = list(hold)

    def queued_cores(self):
        return sum(1 << c for c in range(self.cfg.cores) if self.queued[c])

    def req_cores(self, bank):
        cores = 0
        for e in self.entries:
            if e[2] == bank:
                cores |= 1 << e[1]
        return cores

    def snp_cores(self, bank):
        cores = 0
        for e in self.entries:
            if e[2] == bank and e[4] > 0:
                cores |= e[3]
        return cores

    def range_busy(self, bank, ranges):
        for e in self.entries:
            if e[2] != bank:
                continue
            for rng in ranges:
                if rng["valid"] and rng["base"] <= e[5] <= rng["limit"]:
                    return True
        return False


class BypassModel:
    """DMA bursts decoded under a window stay busy for a while. A burst into a held range waits at
    decode, which sees the hold one cycle late."""

    def __init__(self, rng):
        self.rng = rng
        self.bursts = []  # [cycles left, window]
        self.rate = 0.0
        self.windows = []
        self.hold_seen = [None, None]

    def step(self, active_win, hold):
        if self.rate and self.windows and self.rng.random() < self.rate:
            w = self.rng.choice(self.windows)
            win = active_win[w]
            held = any(r is not None and r["valid"] and not (win["limit"] < r["base"] or
                                                               win["base"] > r["limit"])
                       for r in self.hold_seen)
            if win["nc"] and not held:
                self.bursts.append([self.rng.randint(5, 60), w])
        for burst in self.bursts:
            burst[0] -= 1
        self.bursts = [b for b in self.bursts if b[0] > 0]
        self.hold_seen = list(hold)

    def busy(self):
        bits = 0
        for _, w in self.bursts:
            bits |= 1 << w
        return bits
