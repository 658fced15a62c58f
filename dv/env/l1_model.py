import random
from collections import deque
from dataclasses import dataclass, field

from .channels import (
    CORE_MAX_RELS, CORE_MAX_REQS, REL_EVICT, REL_NAMES, REL_WRITE_BACK, REQ_CLEAN_UNIQUE, REQ_NAMES,
    REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, RSP_REL_COMP,
    SNP_NAMES, SNP_SHARED, SRSP_DATA_INVALID, SRSP_DATA_SHARED, SRSP_NO_COPY,
    SRSP_RELEASE_PENDING, SRSP_SHARED, RelBeat, Req, SrspBeat, join_line, split_line,
)

INVALID, SHARED, EXCLUSIVE, MODIFIED = "I", "S", "E", "M"


@dataclass
class L1Config:
    capacity: int = 1024           # 64 KiB of 64-byte lines
    p_request: float = 0.0         # random traffic is off unless a test turns it on
    p_unique: float = 0.4          # ReadUnique share of requests for a line not held
    p_clean_unique: float = 0.3    # CleanUnique for a line held in S
    p_release: float = 0.0
    p_access: float = 0.0
    p_write: float = 0.5
    p_store: float = 0.0           # store to a held E or M line
    mix: tuple = ()                # weights of ReadShared, ReadUnique and CleanUnique, in place of the two above
    snp_ready: float = 1.0
    rsp_ready: float = 1.0
    srsp_delay: tuple = (0, 0)     # cycles between taking a snoop and offering its answer
    evict_e_with_data: float = 1.0  # SnpInvalid on E answers DataInvalid clean, else NoCopy
    beat_gap: float = 0.0          # chance of idle cycles between the two beats of a REL or SRSP message
    stall_start: float = 0.0       # chance per cycle that SNP or RSP ready drops for a long stretch
    stall_cycles: tuple = (20, 200)
    no_copy_kinds: tuple = ()      # reserved SRSP kinds sent in turn instead of NO_COPY, each a protocol error
    lines: list = field(default_factory=list)


@dataclass
class Request:
    core: int
    opcode: int
    id: int
    line: int
    queued: int
    accepted: int = -1
    done: int = -1
    rsp_opcode: int = -1
    data: int = None
    err: int = 0
    err_beats: list = None
    first_beat: int = -1
    held: bool = False             # sent while the core held the line, a protocol error for ReadShared and ReadUnique

    def __str__(self):
        return f"core {self.core} {REQ_NAMES[self.opcode]} id {self.id} line {self.line:#x}"


@dataclass
class Release:
    core: int
    opcode: int
    id: int
    line: int
    data: int
    queued: int
    accepted: int = -1
    done: int = -1

    def __str__(self):
        return f"core {self.core} {REL_NAMES[self.opcode]} id {self.id} line {self.line:#x}"


@dataclass
class Line:
    state: str
    data: int


class L1Model:
    """MESI L1 of one core as seen on its five channels, with the core-side rules checked on every message."""

    def __init__(self, core, model, checker, config=None, seed=0):
        self.core = core
        self.model = model
        self.checker = checker
        self.config = config or L1Config()
        self.random = random.Random(seed * 7919 + core)
        self.error_lines = set()
        self.reset()

    # STATE
    def reset(self):
        self.lines = {}
        self.requests = {}
        self.request_by_line = {}
        self.releases = {}
        self.release_by_line = {}
        self.req_queue = deque()
        self.rel_queue = deque()
        self.srsp_queue = deque()
        self.rsp_partial = None
        self.snp_block = False
        self.rsp_block = False
        self.snp_ready_now = False
        self.rsp_ready_now = False
        self.snp_stall = 0
        self.rsp_stall = 0
        self.rel_gap_until = 0
        self.srsp_gap_until = 0
        self.history = []
        self.snoops_seen = []
        self.reserved_sent = 0
        self.log_history = False

    def state(self, line):
        entry = self.lines.get(line)
        return entry.state if entry else INVALID

    def holds(self, line):
        return line in self.lines

    @property
    def busy(self):
        return bool(self.requests or self.releases or self.srsp_queue or self.req_queue or self.rel_queue)

    def error(self, text):
        self.checker.error(f"core {self.core}: {text}")

    # ISSUE
    def can_request(self, line):
        return (len(self.requests) < CORE_MAX_REQS and line not in self.request_by_line
                and line not in self.release_by_line)

    def request(self, opcode, line, cycle=0):
        if not self.can_request(line):
            raise RuntimeError(f"core {self.core} cannot request line {line:#x} now: state {self.state(line)}, "
                               f"{len(self.requests)} requests, request {self.request_by_line.get(line)}, "
                               f"release {self.release_by_line.get(line)}")
        rid = next(i for i in range(CORE_MAX_REQS) if i not in self.requests)
        record = Request(self.core, opcode, rid, line, cycle)
        record.held = line in self.lines and opcode != REQ_CLEAN_UNIQUE
        self.requests[rid] = record
        self.request_by_line[line] = record
        self.req_queue.append(record)
        return record

    def can_release(self, line):
        return (line in self.lines and len(self.releases) < CORE_MAX_RELS
                and line not in self.request_by_line and line not in self.release_by_line)

    def release(self, line, cycle=0):
        if not self.can_release(line):
            raise RuntimeError(f"core {self.core} cannot release line {line:#x} now: state {self.state(line)}, "
                               f"{len(self.releases)} releases, request {self.request_by_line.get(line)}, "
                               f"release {self.release_by_line.get(line)}")
        entry = self.lines.pop(line)
        opcode = REL_WRITE_BACK if entry.state == MODIFIED else REL_EVICT
        rid = next(i for i in range(CORE_MAX_RELS) if i not in self.releases)
        record = Release(self.core, opcode, rid, line, entry.data, cycle)
        self.releases[rid] = record
        self.release_by_line[line] = record
        if opcode == REL_WRITE_BACK:
            low, high = split_line(entry.data)
            self.rel_queue.append((record, RelBeat(opcode, rid, line, 0, low)))
            self.rel_queue.append((record, RelBeat(opcode, rid, line, 1, high)))
        else:
            self.rel_queue.append((record, RelBeat(opcode, rid, line, 1, 0)))
        return record

    def write(self, line, data=None):
        entry = self.lines.get(line)
        if entry is None or entry.state not in (EXCLUSIVE, MODIFIED):
            raise RuntimeError(f"core {self.core} cannot write line {line:#x} in state {self.state(line)}")
        if data is None:
            data = self.random.getrandbits(512)
        entry.state = MODIFIED
        entry.data = data
        self.model.l1_write(self.core, line, data)

    def read(self, line):
        entry = self.lines[line]
        golden = self.model.golden(line)
        if entry.data != golden and line not in self.model.incoherent:
            self.error(f"copy of line {line:#x} in {entry.state} differs from the last written value")
        return entry.data

    # PORT VIEW
    @property
    def req_out(self):
        if not self.req_queue:
            return None
        head = self.req_queue[0]
        return Req(head.opcode, head.id, head.line)

    def req_fire(self, cycle):
        record = self.req_queue.popleft()
        record.accepted = cycle
        return record

    def rel_out(self, cycle):
        if self.rel_queue and cycle >= self.rel_gap_until:
            return self.rel_queue[0][1]
        return None

    def _gap(self, cycle):
        if self.config.beat_gap and self.random.random() < self.config.beat_gap:
            return cycle + 1 + self.random.randint(1, 4)
        return 0

    def rel_fire(self, cycle):
        record, beat = self.rel_queue.popleft()
        if beat.last:
            record.accepted = cycle
            return record
        self.rel_gap_until = self._gap(cycle)
        return None

    def srsp_out(self, cycle):
        if self.srsp_queue and self.srsp_queue[0][0] <= cycle and cycle >= self.srsp_gap_until:
            return self.srsp_queue[0][1]
        return None

    def srsp_fire(self, cycle):
        _, beat, answer = self.srsp_queue.popleft()
        if not beat.last:
            self.srsp_gap_until = self._gap(cycle)
        return answer if beat.last else None

    # SNOOPS
    def on_snp(self, snp, cycle):
        line = snp.line
        self.snoops_seen.append((cycle, snp.opcode, line))
        if self.rsp_partial is not None and self.rsp_partial.line == line:
            self.error(f"{SNP_NAMES[snp.opcode]} for line {line:#x} between the beats of its response")

        # a snoop comes from the one active entry of its line, which waits for every answer
        unanswered = self.unanswered(line)
        if unanswered is not None:
            self.error(f"{SNP_NAMES[snp.opcode]} tag {snp.tag:#x} for line {line:#x} while the "
                       f"{SNP_NAMES[unanswered['opcode']]} tag {unanswered['tag']:#x} taken at cycle "
                       f"{unanswered['cycle']} is unanswered, two snoops of one line")
        dirty = 0
        data = 0
        entry = self.lines.get(line)
        if line in self.release_by_line:
            kind = SRSP_RELEASE_PENDING
        elif entry is None:
            kind = SRSP_NO_COPY
        elif snp.opcode == SNP_SHARED:
            if entry.state == SHARED:
                if line not in self.model.incoherent:
                    self.error(f"SnpShared for line {line:#x} held in S, only an owner is sent SnpShared")
                kind = SRSP_SHARED
            else:
                kind = SRSP_DATA_SHARED
                dirty = int(entry.state == MODIFIED)
                data = entry.data
                entry.state = SHARED
        else:
            if entry.state == MODIFIED or (entry.state == EXCLUSIVE
                                           and self.random.random() < self.config.evict_e_with_data):
                kind = SRSP_DATA_INVALID
                dirty = int(entry.state == MODIFIED)
                data = entry.data
            else:
                kind = SRSP_NO_COPY
            del self.lines[line]
        if kind == SRSP_NO_COPY and self.config.no_copy_kinds:
            kinds = self.config.no_copy_kinds
            kind = kinds[self.reserved_sent % len(kinds)]
            self.reserved_sent += 1
        answer = {"kind": kind, "dirty": dirty, "tag": snp.tag, "line": line, "data": data,
                  "opcode": snp.opcode, "cycle": cycle}
        low, high = self.config.srsp_delay
        ready = cycle + 1 + (self.random.randint(low, high) if high else 0)
        if kind in (SRSP_DATA_SHARED, SRSP_DATA_INVALID):
            beats = split_line(data)
            self.srsp_queue.append((ready, SrspBeat(kind, dirty, snp.tag, 0, beats[0]), answer))
            self.srsp_queue.append((ready, SrspBeat(kind, dirty, snp.tag, 1, beats[1]), answer))
        else:
            self.srsp_queue.append((ready, SrspBeat(kind, 0, snp.tag, 1, 0), answer))
        return answer

    def unanswered(self, line):
        """The answer of a taken snoop of the line whose last beat has not been sent, None if there is none."""
        for _, _, answer in self.srsp_queue:
            if answer["line"] == line and not answer.get("stray"):
                return answer
        return None

    def stray_answer(self, tag, cycle):
        """Queues a snoop answer that no snoop asked for, a protocol error the node must sink and drop."""
        answer = {"kind": SRSP_NO_COPY, "dirty": 0, "tag": tag, "line": None, "data": 0, "opcode": None,
                  "cycle": cycle, "stray": True}
        self.srsp_queue.append((cycle, SrspBeat(SRSP_NO_COPY, 0, tag, 1, 0), answer))

    # RESPONSES
    def on_rsp(self, beat, cycle):
        """Returns the completed Request or Release on the last beat of a message, else None."""
        if beat.opcode == RSP_REL_COMP:
            if self.rsp_partial is not None:
                self.error("RelComp between the two beats of a data response")
            if not beat.last:
                self.error("RelComp without last")
            record = self.releases.pop(beat.id & (CORE_MAX_RELS - 1), None)
            if record is None or beat.id >= CORE_MAX_RELS:
                self.error(f"RelComp id {beat.id} matches no outstanding release")
                return None
            if record.accepted < 0:
                self.error(f"RelComp for {record} before its last beat was accepted")
            del self.release_by_line[record.line]
            record.done = cycle
            return record

        if self.rsp_partial is not None:
            record = self.rsp_partial
            if beat.id != record.id or beat.opcode != record.rsp_opcode or not beat.last:
                self.error(f"second beat of {RSP_NAMES[record.rsp_opcode]} for {record} replaced by "
                           f"{RSP_NAMES[beat.opcode]} id {beat.id} last {beat.last}")
                self.rsp_partial = None
                return None
            self.rsp_partial = None
            record.data = join_line([record.data, beat.data])
            record.err |= beat.err
            record.err_beats.append(beat.err)
            return self._complete(record, cycle)

        record = self.requests.get(beat.id)
        if record is None:
            self.error(f"{RSP_NAMES[beat.opcode]} id {beat.id} matches no outstanding request")
            return None
        if record.accepted < 0:
            self.error(f"{RSP_NAMES[beat.opcode]} for {record} before the request was accepted")
        record.rsp_opcode = beat.opcode
        record.err = beat.err
        record.err_beats = [beat.err]
        record.first_beat = cycle
        if beat.opcode == RSP_COMP_E:
            if not beat.last:
                self.error(f"CompE for {record} without last")
            return self._complete(record, cycle)
        record.data = beat.data
        if beat.last:
            self.error(f"{RSP_NAMES[beat.opcode]} for {record} has last on its first beat")
            return self._complete(record, cycle)
        self.rsp_partial = record
        return None

    def _complete(self, record, cycle):
        del self.requests[record.id]
        del self.request_by_line[record.line]
        record.done = cycle
        line = record.line
        opcode = record.rsp_opcode
        entry = self.lines.get(line)
        allowed = {
            REQ_READ_SHARED: (RSP_DATA_E, RSP_DATA_S),
            REQ_READ_UNIQUE: (RSP_DATA_E,),
            REQ_CLEAN_UNIQUE: (RSP_DATA_E, RSP_COMP_E),
        }.get(record.opcode, (RSP_DATA_E, RSP_DATA_S))
        if opcode not in allowed:
            self.error(f"{RSP_NAMES[opcode]} is not an answer to {record}")
        if line in self.error_lines:
            if opcode != RSP_COMP_E and record.err_beats != [1, 1]:
                self.error(f"err flags {record.err_beats} on the beats of the response to {record}, the memory "
                           "read failed so both must be set")
        elif record.err:
            self.error(f"error flag on the response to {record}")
        if opcode == RSP_COMP_E:
            if (entry is None or entry.state != SHARED) and line in self.model.incoherent:
                self.lines[line] = Line(EXCLUSIVE, self.model.golden(line))
            elif entry is None or entry.state != SHARED:
                self.error(f"CompE for {record} while the line is {self.state(line)}, the copy was lost")
                self.lines[line] = Line(EXCLUSIVE, self.model.golden(line))
            else:
                entry.state = EXCLUSIVE
            return record
        if entry is not None and not record.held and line not in self.model.incoherent:
            self.error(f"{RSP_NAMES[opcode]} for {record} while the line is still held in {entry.state}")
        golden = self.model.golden(line)
        if record.err:
            # the data of a failed read is undefined, so the copy is taken as the last written value
            record.data = golden
        if line in self.model.incoherent:
            pass
        elif record.data != golden:
            self.error(f"{RSP_NAMES[opcode]} data for {record} differs from the last written value")
        self.lines[line] = Line(EXCLUSIVE if opcode == RSP_DATA_E else SHARED, record.data)
        return record

    # RANDOM TRAFFIC
    def tick(self, cycle):
        config = self.config
        chance = self.random.random
        if config.stall_start:
            if not self.snp_stall and chance() < config.stall_start:
                self.snp_stall = self.random.randint(*config.stall_cycles)
            if not self.rsp_stall and chance() < config.stall_start:
                self.rsp_stall = self.random.randint(*config.stall_cycles)
            self.snp_stall = max(0, self.snp_stall - 1)
            self.rsp_stall = max(0, self.rsp_stall - 1)
        self.snp_ready_now = not self.snp_block and not self.snp_stall and (
            config.snp_ready >= 1.0 or chance() < config.snp_ready)
        self.rsp_ready_now = not self.rsp_block and not self.rsp_stall and (
            config.rsp_ready >= 1.0 or chance() < config.rsp_ready)
        if len(self.lines) > config.capacity or (self.lines and config.p_release
                                                   and chance() < config.p_release):
            if len(self.releases) < CORE_MAX_RELS:
                candidates = [line for line in self.random.sample(list(self.lines), min(4, len(self.lines)))
                              if self.can_release(line)]
                if candidates:
                    self.release(candidates[0], cycle)

        if config.p_access and self.lines and chance() < config.p_access:
            line = self.random.choice(list(self.lines))
            entry = self.lines[line]
            if entry.state in (EXCLUSIVE, MODIFIED) and chance() < config.p_write:
                self.write(line)
            else:
                self.read(line)

        if config.p_store and self.lines and chance() < config.p_store:
            owned = [line for line, entry in self.lines.items() if entry.state in (EXCLUSIVE, MODIFIED)]
            if owned:
                self.write(self.random.choice(owned))

        if config.lines and config.p_request and chance() < config.p_request and len(self.requests) < CORE_MAX_REQS:
            if config.mix:
                self._mixed_request(cycle)
                return
            line = self.random.choice(config.lines)
            if not self.can_request(line) or len(self.lines) >= config.capacity + 4:
                return
            state = self.state(line)
            if state == INVALID:
                self.request(REQ_READ_UNIQUE if chance() < config.p_unique else REQ_READ_SHARED, line, cycle)
            elif state == SHARED and chance() < config.p_clean_unique:
                self.request(REQ_CLEAN_UNIQUE, line, cycle)

    def _mixed_request(self, cycle):
        """One request drawn by the weights of config.mix. A CleanUnique goes to a line held in S, and a read to
        a line not held. When no S line can take a CleanUnique the draw is among the reads."""
        if len(self.lines) >= self.config.capacity + 4:
            return
        weights = list(self.config.mix)
        shared = [line for line, entry in self.lines.items()
                  if entry.state == SHARED and self.can_request(line)]
        if not shared:
            weights[2] = 0
        opcode = self.random.choices((REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE), weights)[0]
        if opcode == REQ_CLEAN_UNIQUE:
            self.request(opcode, self.random.choice(shared), cycle)
            return
        for _ in range(4):
            line = self.random.choice(self.config.lines)
            if line not in self.lines and self.can_request(line):
                self.request(opcode, line, cycle)
                return

    def flush(self, cycle):
        """Releases every line it can, so memory ends up with every dirty line."""
        for line in list(self.lines):
            if len(self.releases) >= CORE_MAX_RELS:
                return False
            if self.can_release(line):
                self.release(line, cycle)
        return not self.lines
