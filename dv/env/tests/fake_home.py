from collections import deque

from env.channels import (
    NUM_CORES, REL_WRITE_BACK, REQ_CLEAN_UNIQUE, REQ_READ_SHARED, RSP_COMP_E, RSP_DATA_E,
    RSP_DATA_S, RSP_REL_COMP, SNP_INVALID, SNP_SHARED, SRSP_DATA_INVALID, SRSP_DATA_SHARED, SRSP_RELEASE_PENDING,
    RspBeat, Snp, join_line, split_line,
)
from env.checker import Checker
from env.scoreboard import Scoreboard
from env.invariants import Invariants
from env.l1_model import L1Config, L1Model
from env.ref_model import HomeModel


class Transaction:
    def __init__(self, core, request):
        self.core = core
        self.request = request
        self.waiting = set()
        self.answers = {}
        self.pending_release = None
        self.data = None
        self.opcode = None
        self.sent = False


class FakeHome:
    """Serial home node in Python, one transaction per line at a time, used to exercise the checkers."""

    def __init__(self, side, l1s, memory, bugs=(), llc=False):
        self.side = side
        self.llc = {} if llc else None     # line -> [data, dirty], one slice of unbounded size
        self.l1s = l1s
        self.memory = memory
        self.bugs = set(bugs)
        self.filter = {}
        self.queues = {}
        self.active = {}
        self.rsp = [deque() for _ in range(NUM_CORES)]
        self.snp = [deque() for _ in range(NUM_CORES)]
        self.srsp_beats = [[] for _ in range(NUM_CORES)]
        self.tags = {}
        self.next_tag = 0
        self.released = {}
        self.wb_low = {}

    def step(self, cycle):
        for core, l1 in enumerate(self.l1s):
            if self.rsp[core] and l1.rsp_ready_now:
                beat, after = self.rsp[core].popleft()
                self.side.rsp(core, beat, cycle)
                if after:
                    after()
            if self.snp[core] and l1.snp_ready_now:
                self.side.snp(core, self.snp[core].popleft(), cycle)

        for core, l1 in enumerate(self.l1s):
            message = l1.req_out
            if message is not None:
                self.side.req(core, cycle)
                self.queues.setdefault(message.line, deque()).append((core, message))
            beat = l1.rel_out(cycle)
            if beat is not None:
                self.side.rel(core, cycle)
                if not beat.last:
                    self.wb_low[(core, beat.line)] = beat.data
                else:
                    self.release(core, beat, cycle)
            beat = l1.srsp_out(cycle)
            if beat is not None:
                self.side.srsp(core, cycle)
                self.srsp_beats[core].append(beat)
                if beat.last:
                    beats = self.srsp_beats[core]
                    self.srsp_beats[core] = []
                    self.answer(core, beats, cycle)

        for line in list(self.queues):
            if line not in self.active and self.queues[line]:
                core, message = self.queues[line].popleft()
                self.start(line, core, message, cycle)
        for line, txn in list(self.active.items()):
            self.progress(line, txn, cycle)

    def release(self, core, beat, cycle):
        presence, owner = self.filter.get(beat.line, (set(), None))
        presence.discard(core)
        if owner == core:
            owner = None
        self.filter[beat.line] = (presence, owner)
        if beat.opcode == REL_WRITE_BACK:
            data = join_line([self.wb_low.pop((core, beat.line)), beat.data])
            if self.llc is not None and (beat.line in self.llc or beat.line not in self.active):
                self.llc[beat.line] = [data, True]
                if "llc_write_through" in self.bugs:
                    self.write_memory(beat.line, data, cycle)
            else:
                self.write_memory(beat.line, data, cycle)
        self.released.setdefault(beat.line, set()).add(core)
        self.rsp[core].append((RspBeat(RSP_REL_COMP, beat.id, 0, 1, 0), None))

    def start(self, line, core, message, cycle):
        presence, owner = self.filter.get(line, (set(), None))
        txn = Transaction(core, message)
        txn.stale = self.memory.get(line, 0)
        self.released[line] = set()
        others = presence - {core}
        opcode = message.opcode
        if opcode == REQ_READ_SHARED:
            if owner is not None and owner != core:
                targets, kind = {owner}, SNP_SHARED
            else:
                targets, kind = set(), None
            txn.opcode = RSP_DATA_S if others else RSP_DATA_E
        elif opcode == REQ_CLEAN_UNIQUE and core in presence:
            targets, kind = others, SNP_INVALID
            txn.opcode = RSP_COMP_E
        else:
            targets, kind = others, SNP_INVALID
            txn.opcode = RSP_DATA_E
        if "skip_sharer" in self.bugs and kind == SNP_INVALID and len(targets) > 1:
            targets = set(sorted(targets)[1:])
        if "spurious_snoop" in self.bugs and kind == SNP_INVALID:
            strangers = [c for c in range(NUM_CORES) if c not in presence and c != core]
            targets = targets | set(strangers[:1])
        txn.owner = owner if owner != core else None
        txn.snooped = bool(targets)
        if self.llc is not None and line in self.llc and kind == SNP_SHARED:
            # a hit that snoops an owner marks the line dirty whatever the owner answers
            self.llc[line][1] = True
        # one tag per transaction, as a tracker entry snoops all its targets under its own index
        tag = (line & 1) << 6 | self.next_tag
        self.next_tag = (self.next_tag + 1) % 64
        for target in targets:
            self.tags[(target, tag)] = line
            txn.waiting.add(target)
            self.snp[target].append(Snp(kind, tag, line))
        if txn.opcode in (RSP_DATA_E, RSP_COMP_E):
            self.filter[line] = ({core} | (presence - targets - {core} if "skip_sharer" in self.bugs else set()),
                                 core)
        else:
            self.filter[line] = (presence | {core}, None)
        self.active[line] = txn

    def answer(self, core, beats, cycle):
        line = self.tags.pop((core, beats[0].tag), None)
        if line is None:
            return
        txn = self.active.get(line)
        if txn is None:
            return
        txn.waiting.discard(core)
        kind = beats[0].kind
        if kind in (SRSP_DATA_SHARED, SRSP_DATA_INVALID):
            data = join_line([beats[0].data, beats[1].data])
            if "stale_data" not in self.bugs:
                txn.data = data
            if beats[0].dirty and self.llc is not None and line in self.llc:
                self.llc[line] = [data, True]
            elif beats[0].dirty:
                self.write_memory(line, data, cycle)
        elif kind == SRSP_RELEASE_PENDING and core not in self.released[line]:
            txn.pending_release = core

    def llc_clean(self, cycle):
        self.side.model.llc.maint_start("clean", 0, (1 << 28) - 1, cycle)
        for line, entry in sorted(self.llc.items()):
            if entry[1]:
                self.write_memory(line, entry[0], cycle)
                entry[1] = False
        self.side.model.llc.maint_done(cycle)

    def write_memory(self, line, data, cycle):
        self.memory[line] = data
        self.side.model.memory_write(line, data, cycle)

    def progress(self, line, txn, cycle):
        if txn.sent:
            return
        if "early_compe" not in self.bugs or txn.opcode != RSP_COMP_E:
            if txn.waiting:
                return
        if txn.pending_release is not None and txn.pending_release not in self.released[line]:
            return
        if txn.opcode != RSP_COMP_E and txn.data is None and self.llc is not None and line in self.llc:
            if "llc_always_read" in self.bugs:
                self.side.model.memory_read(line, cycle)
            txn.data = self.llc[line][0]
        elif txn.opcode != RSP_COMP_E and txn.data is None:
            self.side.model.memory_read(line, cycle)
            txn.data = txn.stale if "stale_data" in self.bugs else self.memory.get(line, 0)
            if self.llc is not None and not txn.snooped:
                self.llc[line] = [txn.data, False]
        txn.sent = True
        core = txn.core

        def done():
            del self.active[line]

        if txn.opcode == RSP_COMP_E:
            self.rsp[core].append((RspBeat(RSP_COMP_E, txn.request.id, 0, 1, 0), done))
        else:
            low, high = split_line(txn.data)
            self.rsp[core].append((RspBeat(txn.opcode, txn.request.id, 0, 0, low), None))
            self.rsp[core].append((RspBeat(txn.opcode, txn.request.id, 0, 1, high), done))
            if "duplicate_response" in self.bugs and core == 3:
                self.rsp[core].append((RspBeat(txn.opcode, txn.request.id, 0, 0, low), None))
                self.rsp[core].append((RspBeat(txn.opcode, txn.request.id, 0, 1, high), None))


def build(seed=1, lines=64, bugs=(), config=None, cycles=2000, llc=False):
    import random
    checker = Checker(fail_fast=False, limit=50)
    rng = random.Random(seed)
    pool = [0x1000 + 2 * index for index in range(lines)]
    memory = {line: rng.getrandbits(512) for line in pool}
    model = HomeModel(checker, memory)
    base = config or L1Config(p_request=0.2, p_release=0.02, p_access=0.3, snp_ready=0.7, rsp_ready=0.7,
                              srsp_delay=(0, 6), lines=pool, capacity=24)
    l1s = [L1Model(core, model, checker, L1Config(**{k: getattr(base, k) for k in base.__dataclass_fields__}),
                   seed) for core in range(NUM_CORES)]
    invariants = Invariants(l1s, model, checker)
    side = Scoreboard(l1s, model, invariants)
    home = FakeHome(side, l1s, memory, bugs, llc)
    model.set_llc_ways(8 if llc else 0)
    return checker, model, l1s, invariants, home, memory
