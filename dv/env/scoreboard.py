from collections import deque

from .axi_burst import DECERR, piece_lines
from .channels import REL_WRITE_BACK, RSP_DATA_E, RSP_DATA_S, RSP_REL_COMP, join_line, line_bank
from .l1_model import Release, Request


class Scoreboard:
    """Hands every transfer on the core channels to the L1 models, the reference model and the invariants."""

    def __init__(self, l1s, model, invariants, checker=None):
        self.l1s = l1s
        self.model = model
        self.invariants = invariants
        self.checker = checker or model.checker
        self.events = []
        self.reset_counts()

    def reset_counts(self):
        """Per bank, the lookups that the slice counts as a hit or a miss, and the AR and AW bursts."""
        self.llc_lookups = [0, 0]
        self.reads = [0, 0]
        self.writes = [0, 0]
        self.bypass_open = {"aw": deque(), "ar": deque()}
        self.bypass_read_resps = []

    def req(self, core, cycle):
        record = self.l1s[core].req_fire(cycle)
        self.model.request_accepted(core, record.opcode, record.id, record.line, cycle)
        self.events.append((cycle, "req", core, record))

    def rel(self, core, cycle):
        record = self.l1s[core].rel_fire(cycle)
        if record is not None:
            self.model.release_accepted(core, record.opcode, record.id, record.line, record.data, cycle,
                                        record.opcode == REL_WRITE_BACK)
            self.events.append((cycle, "rel", core, record))

    def srsp(self, core, cycle):
        answer = self.l1s[core].srsp_fire(cycle)
        if answer is not None and not answer.get("stray"):
            self.model.snoop_response(core, answer["kind"], answer["dirty"], answer["tag"], answer["data"], cycle)
            self.events.append((cycle, "srsp", core, answer))

    def snp(self, core, snp, cycle):
        self.model.snoop(core, snp.opcode, snp.tag, snp.line, cycle)
        self.l1s[core].on_snp(snp, cycle)
        self.events.append((cycle, "snp", core, snp))

    def rsp(self, core, beat, cycle):
        if beat.last and beat.opcode != RSP_REL_COMP:
            self.model.before_response(core, beat.id, cycle)
        done = self.l1s[core].on_rsp(beat, cycle)
        if isinstance(done, Request):
            if done.rsp_opcode in (RSP_DATA_E, RSP_DATA_S):
                self.llc_lookups[line_bank(done.line)] += 1
            self.model.response(core, done.id, done.rsp_opcode, done.err, done.data, cycle)
            self.invariants.on_grant(core, done.line, done.rsp_opcode, cycle)
            self.events.append((cycle, "rsp", core, done))
        elif isinstance(done, Release):
            if done.opcode == REL_WRITE_BACK:
                self.llc_lookups[line_bank(done.line)] += 1
            self.model.relcomp(core, done.id, done.line, cycle)
            self.events.append((cycle, "relcomp", core, done))
        return done

    # BYPASS PIECES
    def bypass_transfer(self, channel, cycle, fields):
        """Counts the line pieces of each bypass burst that the node served. A burst answered DECERR is never
        looked up. Its response decides, because a burst near a WINDOW command may be decoded under either
        window."""
        if channel in self.bypass_open:
            self.bypass_open[channel].append(fields)
        elif channel == "b" and self.bypass_open["aw"]:
            self.count_pieces(self.bypass_open["aw"].popleft(), [fields[1]])
        elif channel == "r" and self.bypass_open["ar"]:
            _, resp, last, _ = fields
            self.bypass_read_resps.append(resp)
            if last or len(self.bypass_read_resps) > self.bypass_open["ar"][0][1]:
                self.count_pieces(self.bypass_open["ar"].popleft(), self.bypass_read_resps)
                self.bypass_read_resps = []

    def count_pieces(self, address_fields, resps):
        if all(resp == DECERR for resp in resps):
            return
        address, length, size, kind = address_fields
        for line in piece_lines(address, length + 1, size, kind):
            self.llc_lookups[line_bank(line)] += 1

    # MEMORY PORTS
    def memory_read_monitor(self, bank):
        def monitor(address, length, size, burst, cycle):
            line = address >> 6
            self.reads[bank] += 1
            if self.model.in_bypass_window(line) and not any(r.line == line for r in self.model.requests.values()):
                self.model.memory_read(line, cycle)
                return
            self.checker.check(address & 63 == 0 and length == 1 and size == 5 and burst == 1,
                               f"mem{bank} AR addr {address:#x} len {length} size {size} burst {burst}, "
                               "expected one aligned 2-beat INCR burst of 32 bytes", cycle)
            self.checker.check(line_bank(line) == bank, f"line {line:#x} read on mem{bank}", cycle)
            self.model.memory_read(line, cycle)
        return monitor

    def memory_write_monitor(self, bank):
        def monitor(address, length, size, burst, beats, cycle):
            line = address >> 6
            self.writes[bank] += 1
            full = all(strobe == (1 << 32) - 1 for _, strobe, _ in beats)
            self.checker.check(address & 63 == 0 and length == 1 and size == 5 and burst == 1 and full,
                               f"mem{bank} AW addr {address:#x} len {length} size {size} burst {burst}, "
                               "expected one aligned full 2-beat INCR burst", cycle)
            self.checker.check(line_bank(line) == bank, f"line {line:#x} written on mem{bank}", cycle)
            if len(beats) == 2:
                self.model.memory_write(line, join_line([beats[0][0], beats[1][0]]), cycle)
        return monitor
