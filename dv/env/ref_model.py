from dataclasses import dataclass, field

from .channels import (
    NUM_CORES, NUM_WAYS, TRK_W, REQ_CLEAN_UNIQUE, REQ_NAMES, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_COMP_E,
    RSP_DATA_E, RSP_DATA_S, RSP_NAMES,
    SNP_INVALID, SNP_NAMES, SNP_SHARED, SRSP_DATA_INVALID, SRSP_DATA_SHARED, SRSP_NAMES,
    line_bank, line_set,
)
from .llc_model import LlcPortTracker


@dataclass
class Snoop:
    cycle: int
    core: int
    opcode: int
    tag: int
    line: int
    sweep: bool = False        # sent while a command's sweep may run, so it may come from a sweep BI
    swept: bool = False        # sent to a core that the running command's sweep may snoop
    answered: int = None


@dataclass
class PolicyConfig:
    begin: int                 # earliest cycle from which a lookup may use it
    end: int                   # last cycle at which a lookup may still use it, None while current
    masks: tuple
    strict: bool
    movers: frozenset = frozenset()   # cores that the next configuration moves
    next_begin: int = None


def core_domain(masks, core):
    """The lowest domain whose mask has the core's bit, domain 0 if none."""
    for domain, mask in enumerate(masks):
        if mask >> core & 1:
            return domain
    return 0


def domain_mask(masks, core):
    return masks[core_domain(masks, core)]


@dataclass
class LineRecord:
    versions: list
    presence: set = field(default_factory=set)
    owner: int = None
    last_completion: int = -1
    previous_completion: int = -1
    window: list = field(default_factory=list)
    releasing: dict = field(default_factory=dict)   # core -> (release id, accepted cycle)
    released_at: dict = field(default_factory=dict)
    reads: int = 0
    memory_index: int = 0
    memory_written: bool = False
    released_owner: int = None
    first_read: int = None     # cycle of the first memory read since the last completion


@dataclass
class PendingRequest:
    core: int
    opcode: int
    id: int
    line: int
    accepted: int


class HomeModel:
    """Transaction-level model of the home node.

    Requests to one line are serialized by the node (a lookup waits for every active entry of its line), so
    the model keeps, per line, the filter as the last completion left it and the snoops seen since then.
    Releases clear their bit at an unseen time between REL acceptance and RelComp, so a releasing core is
    "maybe present" for a lookup in that interval.
    """

    def __init__(self, checker, memory_init=None, all_in_domain=True):
        self.checker = checker
        self.lines = {}
        self.requests = {}
        self.snoops = {}
        self.memory_init = dict(memory_init or {})
        self.stats = {"responses": 0, "snoops": 0, "reads": 0, "writes": 0, "relcomps": 0}
        self.domain_mask = (1 << NUM_CORES) - 1 if all_in_domain else 0
        self.error_lines = set()
        # lines that a logged violation or an uncorrected tag error left without coherence: no further checks
        self.incoherent = set()
        reset_masks = ((1 << NUM_CORES) - 1,) + (0,) * 7
        self.policy = [PolicyConfig(0, None, reset_masks, False)]
        self.sweep_active = False
        self.sweep_cores = None           # cores that the running sweep may snoop, None for any
        self.set_lines = {}               # (bank, set) -> distinct lines met
        self.violations = [0, 0]          # domain violations the lookups must have logged, at least and at most
        self.violation_gap = {}           # why the two differ, requests per reason
        self.out_of_domain_snoops = []    # (cycle, requester, core, line) of snoops that strict mode allowed
        self.bypass_pages = []            # (base page, limit page) of windows that bypass reads may use
        self.llc_ways = None              # RWZ_BUILD.LLC_WAYS, None until read
        self.repeated_writes = []         # writes that repeat a version, an error only without the slice
        self.llc_lost = set()             # lines whose dirty data the slice dropped, by a tag error
        self.llc = LlcPortTracker()
        self.llc_faults = []              # breaches of the slice's rules, errors once the node is known to have it
        self.write_backs = {}             # (core, line) -> cycle a WriteBack was accepted

    # POLICY
    def masks_now(self):
        return self.policy[-1].masks

    def set_policy(self, masks=None, strict=None, earliest=0, latest=0):
        """A new mask set or mode took effect somewhere between earliest and latest."""
        current = self.policy[-1]
        masks = tuple(current.masks if masks is None else masks)
        strict = current.strict if strict is None else bool(strict)
        current.end = latest
        current.next_begin = earliest
        current.movers = frozenset(c for c in range(NUM_CORES)
                                   if core_domain(current.masks, c) != core_domain(masks, c))
        self.policy.append(PolicyConfig(earliest, None, masks, strict))

    def configs_between(self, first, last):
        return [config for config in self.policy
                if config.begin <= last and (config.end is None or config.end >= first)]

    def mark_incoherent(self, line):
        self.incoherent.add(line)

    def bi_possible(self, line):
        """A back-invalidation of the line may have been chosen as a victim or sent by a sweep."""
        if self.sweep_active:
            return True
        bank, set_index = line_bank(line), line_set(line)
        count = sum(1 for other, record in self.lines.items()
                    if record.presence and line_bank(other) == bank and line_set(other) == set_index)
        return count >= NUM_WAYS - 2

    def error(self, text, cycle=None):
        self.checker.error(text, cycle)

    def record(self, line):
        record = self.lines.get(line)
        if record is None:
            record = LineRecord(versions=[self.memory_init.get(line, 0)])
            self.lines[line] = record
            key = (line_bank(line), line_set(line))
            self.set_lines[key] = self.set_lines.get(key, 0) + 1
        return record

    # GOLDEN DATA
    def golden(self, line):
        return self.record(line).versions[-1]

    def l1_write(self, core, line, data):
        record = self.record(line)
        if record.owner != core and line not in self.incoherent:
            self.error(f"core {core} writes line {line:#x} that the filter model gives to owner {record.owner}")
        record.versions.append(data)

    # CORE EVENTS
    def request_accepted(self, core, opcode, rid, line, cycle):
        key = (core, rid)
        if key in self.requests:
            self.error(f"core {core} reuses request id {rid} while it is outstanding", cycle)
        self.requests[key] = PendingRequest(core, opcode, rid, line, cycle)
        self.record(line)
        self.llc.touch(line, cycle)

    def release_accepted(self, core, opcode, rid, line, data, cycle, write_back):
        record = self.record(line)
        if core in record.releasing:
            self.error(f"core {core} releases line {line:#x} twice", cycle)
        record.releasing[core] = (rid, cycle)
        if write_back:
            self.write_backs[(core, line)] = cycle
            self.llc.touch(line, cycle)
        if write_back and data != record.versions[-1] and line not in self.incoherent:
            self.error(f"WriteBack data of core {core} line {line:#x} is not the last written value", cycle)

    def relcomp(self, core, rid, line, cycle):
        record = self.record(line)
        entry = record.releasing.pop(core, None)
        if entry is None or entry[0] != rid:
            self.error(f"RelComp id {rid} to core {core} for line {line:#x} matches no release", cycle)
        accepted = self.write_backs.pop((core, line), None)
        if accepted is not None:
            # a request of the line active at the release's lookup sends the WriteBack to memory
            alone = (not any(r.line == line for r in self.requests.values()) and record.last_completion < accepted
                     and not self.bi_possible(line) and not self.in_bypass_window(line))
            self.llc.writeback_done(line, alone, cycle)
        record.presence.discard(core)
        if record.owner == core:
            record.owner = None
            record.released_owner = core
        record.released_at[core] = cycle
        self.stats["relcomps"] += 1

    def snoop(self, core, opcode, tag, line, cycle):
        record = self.record(line)
        self.stats["snoops"] += 1
        key = (core, tag)
        if key in self.snoops:
            self.error(f"{SNP_NAMES[opcode]} to core {core} reuses tag {tag:#x} that is still unanswered", cycle)
        # A SnpShared with no ReadShared of the line outstanding is a clean's sweep BI, since no other request
        # snoops with it. Such a BI waits for the request active at its pass, so it can snoop after the
        # command's CMD_DONE, and other requests of the line can wait behind it.
        shared_requested = any(r.line == line and r.opcode not in (REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE)
                               for r in self.requests.values())
        late_clean = opcode == SNP_SHARED and not shared_requested
        sweep = self.sweep_active or late_clean
        # a MOVE sweep sends only SnpInvalid, and only to the moving cores
        swept = late_clean or self.sweep_active and (
            self.sweep_cores is None or core in self.sweep_cores and opcode == SNP_INVALID)
        # the tag names the tracker entry, and one entry of a line is active until its snoops are answered
        rival = next((s for s in self.snoops.values() if s.line == line and s.tag != tag), None)
        if rival is not None:
            self.error(f"{SNP_NAMES[opcode]} line {line:#x} tag {tag:#x} to core {core} while the "
                       f"{SNP_NAMES[rival.opcode]} tag {rival.tag:#x} to core {rival.core} of cycle {rival.cycle} is "
                       "unanswered, two entries of one line active", cycle)
        sent = Snoop(cycle, core, opcode, tag, line, sweep, swept)
        self.snoops[key] = sent
        if line in self.incoherent:
            record.window.append(sent)
            if opcode == SNP_INVALID:
                record.presence.discard(core)
            if record.owner == core:
                record.owner = None
            return
        if tag >> TRK_W != line_bank(line):
            self.error(f"{SNP_NAMES[opcode]} line {line:#x} to core {core} carries tag {tag:#x} of the other bank",
                       cycle)
        # A back-invalidation keeps the presence vector of its birth until the request active then has completed,
        # so a core that released the line since the completion before that one may still be snooped.
        recent = record.released_at.get(core, -2) >= record.previous_completion
        if core not in record.presence and core not in record.releasing and not recent:
            self.error(f"{SNP_NAMES[opcode]} line {line:#x} to core {core}, which has no presence bit", cycle)
        earlier = [s for s in record.window if s.core == core]
        # a sweep's clean may SnpShared an owner that a request then invalidates, with no completion between
        if earlier and not any(s.sweep for s in earlier) and not sweep:
            self.error(f"second snoop of line {line:#x} to core {core} since the last completion of the line",
                       cycle)
        if opcode == SNP_SHARED and core not in (record.owner, record.released_owner):
            self.error(f"SnpShared line {line:#x} to core {core}, which is not the owner ({record.owner})", cycle)
        record.window.append(sent)
        if opcode == SNP_INVALID:
            record.presence.discard(core)
            if record.owner == core:
                record.owner = None
        elif sweep and not shared_requested:
            # a clean by the sweep leaves the owner in S and the line not owned
            record.owner = None

    def snoop_response(self, core, kind, dirty, tag, data, cycle):
        snoop = self.snoops.pop((core, tag), None)
        if snoop is None:
            self.error(f"core {core} answers tag {tag:#x} that no snoop carried", cycle)
            return None
        snoop.answered = cycle
        record = self.record(snoop.line)
        if kind in (SRSP_DATA_SHARED, SRSP_DATA_INVALID) and data != record.versions[-1] and \
                snoop.line not in self.incoherent:
            self.error(f"{SRSP_NAMES[kind]} from core {core} line {snoop.line:#x} is not the last written value",
                       cycle)
        return snoop

    def response(self, core, rid, opcode, err, data, cycle):
        request = self.requests.pop((core, rid), None)
        if request is None:
            self.error(f"{RSP_NAMES[opcode]} id {rid} to core {core} matches no accepted request", cycle)
            return
        self.stats["responses"] += 1
        line = request.line
        record = self.record(line)
        name = f"{REQ_NAMES[request.opcode]} core {core} id {rid} line {line:#x}"
        start = max(request.accepted, record.last_completion)
        window = [s for s in record.window if start <= s.cycle < cycle]
        invalidated = {s.core for s in window if s.opcode == SNP_INVALID}
        shared_snoops = [s for s in window if s.opcode == SNP_SHARED and not s.sweep]
        others = record.presence - {core}
        releasing = {c for c in others if c in record.releasing}
        released = {c for c, t in record.released_at.items() if t >= start and c != core}
        definite = others - releasing
        maybe = releasing | released

        view = self._domain_view(request, record, window, others, definite, cycle)
        in_all, in_any, strict_all, strict_any = view["in_all"], view["in_any"], view["strict_all"], view["strict_any"]
        outside, maybe_outside, outside_definite = view["outside"], view["maybe_outside"], view["outside_definite"]
        skipped = view["skipped"]

        low, high, reason = self._violation(request, record, window, view, others, definite, released, opcode)
        self.violations[0] += low
        self.violations[1] += high
        if high > low:
            self.violation_gap[reason] = self.violation_gap.get(reason, 0) + 1

        if line in self.incoherent:
            self.llc.unsure(line)
            self._after_response(record, core, opcode, releasing | skipped, cycle)
            return

        if opcode in (RSP_DATA_E, RSP_DATA_S):
            self._llc_response(request, record, window, cycle)

        if err and line not in self.error_lines:
            self.error(f"error flag on {RSP_NAMES[opcode]} for {name}", cycle)
        if opcode in (RSP_DATA_E, RSP_DATA_S) and not err and data != record.versions[-1]:
            self.error(f"{RSP_NAMES[opcode]} data for {name} is not the last written value", cycle)

        # no snoop of a request reaches a core outside the requester's domain unless strict mode logs it
        for snoop in window:
            if in_any >> snoop.core & 1 or snoop.sweep:
                continue
            if strict_any:
                self.out_of_domain_snoops.append((snoop.cycle, core, snoop.core, line))
            elif not self.bi_possible(line):
                self.error(f"{SNP_NAMES[snoop.opcode]} line {line:#x} reached core {snoop.core} at cycle "
                           f"{snoop.cycle}, outside the domain of requester core {core}, with strict mode clear",
                           cycle)

        if request.opcode in (REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE):
            if shared_snoops:
                self.error(f"{name} was answered after SnpShared to core {shared_snoops[0].core}", cycle)
            must = {c for c in definite if in_all >> c & 1 or strict_all}
            if must:
                self.error(f"{RSP_NAMES[opcode]} for {name} while cores {sorted(must)} keep the line "
                           "without being snooped", cycle)
            if request.opcode == REQ_READ_UNIQUE and opcode != RSP_DATA_E:
                self.error(f"{RSP_NAMES[opcode]} for {name}, expected DataE", cycle)
            if request.opcode == REQ_CLEAN_UNIQUE:
                if opcode == RSP_COMP_E and core not in record.presence:
                    self.error(f"CompE for {name} after the requester lost its copy, expected DataE", cycle)
                if opcode == RSP_DATA_E and core in record.presence:
                    self.error(f"DataE for {name} while the requester keeps its copy, expected CompE", cycle)
                if opcode not in (RSP_DATA_E, RSP_COMP_E):
                    self.error(f"{RSP_NAMES[opcode]} for {name}, expected CompE or DataE", cycle)
        else:
            if opcode not in (RSP_DATA_E, RSP_DATA_S):
                self.error(f"{RSP_NAMES[opcode]} for {name}, expected DataE or DataS", cycle)
            owner = record.owner if record.owner != core else None
            if owner is not None and owner in outside and not strict_all:
                owner = None
            if any(s.sweep and s.opcode == SNP_SHARED and s.core == owner for s in window):
                # a sweep's clean may have left the owner in S before this lookup
                owner = None
            if len(shared_snoops) > 1:
                self.error(f"{name} snooped {len(shared_snoops)} cores with SnpShared", cycle)
            if owner is not None and owner in definite and not shared_snoops:
                self.error(f"{name} was answered without SnpShared to owner core {owner}", cycle)
            if shared_snoops and invalidated:
                self.error(f"{name} saw both an invalidation and SnpShared", cycle)
            if shared_snoops and opcode != RSP_DATA_S:
                self.error(f"{RSP_NAMES[opcode]} for {name} after SnpShared, expected DataS", cycle)
            if opcode == RSP_DATA_E and definite:
                self.error(f"DataE for {name} while cores {sorted(definite)} hold the line, expected DataS",
                           cycle)
            # the requester's own bit makes the lookup a hit, served as if clear (owner skipped or not owned)
            held = core in record.presence
            if held and opcode != RSP_DATA_S:
                self.error(f"{RSP_NAMES[opcode]} for {name} sent while the requester holds the line, expected "
                           "DataS", cycle)
            if opcode == RSP_DATA_S and not (definite or maybe or shared_snoops or held):
                self.error(f"DataS for {name} while no other core holds the line, expected DataE", cycle)

        if view["loses_coherence"]:
            # skipped holders keep their copies, so the line is not kept coherent from here on
            self.mark_incoherent(line)
        self._after_response(record, core, opcode, releasing | skipped, cycle)

    def _llc_response(self, request, record, window, cycle):
        """A request that snooped nobody is served by the slice when its line is held, with no AR."""
        line = request.line
        # a sweep's snoop cannot be told from the request's own, so any snoop leaves the row open
        if window:
            if self.llc.held_since(line) is None:
                self.llc.unsure(line)
            return
        since = self.llc.held_since(line)
        if since is not None and since < request.accepted and record.reads:
            self.llc_fault(f"AR of line {line:#x} for {REQ_NAMES[request.opcode]} core {request.core} id "
                           f"{request.id}, which the slice must hit: the line is held since cycle {since} and no "
                           "allocation in its set can have evicted it", cycle)
        self.llc.request_done(line, bool(record.reads), cycle)

    def llc_fault(self, text, cycle):
        if self.llc_ways is None:
            self.llc_faults.append((text, cycle))
        elif self.llc_ways:
            self.error(text, cycle)

    def _domain_view(self, request, record, window, others, definite, cycle):
        """The requester's domain masks and mode that the lookup may have used, and the holders outside them."""
        core = request.core
        # a moving core's REQ port is closed from the command write to the swap, so what it sent later sees
        # the new masks
        configs = [config for config in self.configs_between(request.accepted, cycle)
                   if not (core in config.movers and request.accepted > config.next_begin)]
        in_all = (1 << NUM_CORES) - 1
        in_any = 0
        for config in configs:
            mask = domain_mask(config.masks, core)
            in_all &= mask
            in_any |= mask
        strict_all = all(config.strict for config in configs)
        strict_any = any(config.strict for config in configs)
        # holders at the lookup include the cores this request's snoops invalidated since
        snooped = {s.core for s in window if not s.sweep} - {core}
        outside = {c for c in others | snooped if not in_any >> c & 1}
        view = {
            "in_all": in_all, "in_any": in_any, "strict_all": strict_all, "strict_any": strict_any,
            "outside": outside,
            "maybe_outside": {c for c in others | snooped if not in_all >> c & 1},
            "outside_definite": outside & (definite | snooped),
            "skipped": set() if strict_any else outside & definite,
        }
        # a holder that released the line after the lookup is gone from the presence by the response, so
        # every core that may have held it at the lookup is counted when deciding whether it was skipped
        start = max(request.accepted, record.last_completion)
        released = {c for c, t in record.released_at.items() if t >= start and c != core}
        possible = {c for c in others | snooped | released if not in_all >> c & 1}
        owners = {record.owner, record.released_owner} - {None, core}
        view["loses_coherence"] = not strict_all and bool(possible) and (
            request.opcode != REQ_READ_SHARED or bool(owners & possible))
        return view

    def _violation(self, request, record, window, view, others, definite, released, opcode):
        """Whether the lookup that decided this request logged a domain violation, as (at least, at most).

        The lookup logs one when the outcome table, before domain masking, would snoop a core outside the
        requester's domain: for ReadShared the owner, for ReadUnique and CleanUnique any other holder.
        """
        core = request.core
        unique = request.opcode in (REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE)
        in_all, in_any = view["in_all"], view["in_any"]

        def surely_outside(c):
            return not in_any >> c & 1

        def maybe_outside(c):
            return not in_all >> c & 1

        # A victim BI of the line ahead of the lookup snoops every holder and makes the request miss. Its
        # snoops land in the same window, and only the snoop tag, which is free, tells them apart.
        invalidations = [s for s in window if s.opcode == SNP_INVALID and s.core != core]
        if view["strict_all"]:
            if unique:
                snooped = invalidations
                # Such a BI has finished before the lookup, so CompE, data with no memory read, or a snoop
                # answered after the memory read rule it out.
                own = (opcode == RSP_COMP_E or record.reads == 0 or not self.victim_possible(request.line)
                       or any(s.answered is None or s.answered > record.first_read for s in snooped))
            else:
                snooped = [s for s in window if s.opcode == SNP_SHARED]
                own = True
            sure = high = False
            for snoop in snooped:
                snoop_all, snoop_any = self._masks_at_snoop(request, snoop)
                swept = snoop.swept and not self._same_multicast(snoop, snooped, record.first_read)
                sure = sure or (not snoop_any >> snoop.core & 1 and not swept)
                high = high or not snoop_all >> snoop.core & 1
            reason = "victim BI" if sure and not own else "sweep"
            return int(own and sure), int(high), reason

        if unique:
            sure = {c for c in definite if surely_outside(c)}
            maybe = {c for c in others | released if maybe_outside(c)}
        else:
            owner = record.owner if record.owner != core else None
            sure = {owner} if owner in definite and surely_outside(owner) else set()
            candidates = {owner, record.released_owner} - {None, core}
            maybe = {c for c in candidates if maybe_outside(c)}
        if view["strict_any"]:
            return 0, int(bool(maybe)), "mode change"
        # with strict mode clear a request never snoops out of domain, so such a snoop is a BI or a sweep
        # ahead of the lookup, which took the holder away
        bi_ahead = any(maybe_outside(s.core) for s in invalidations)
        bi_sure = any(surely_outside(s.core) for s in invalidations if not s.swept)
        low = bool(sure) and not bi_ahead
        high = bool(maybe) and not bi_sure
        return int(low), int(high), "release or BI"

    @staticmethod
    def _same_multicast(snoop, snooped, first_read):
        """A sweep BI of the line finishes before the next lookup and is never active beside another
        transaction of the line. A snoop that overlaps a snoop of another core, or is answered after the
        request's memory read, therefore comes from the request or from a victim BI, not from the sweep."""
        end = snoop.answered if snoop.answered is not None else snoop.cycle + (1 << 30)
        if first_read is not None and end > first_read:
            return True
        for other in snooped:
            if other.core == snoop.core or other.swept:
                continue
            other_end = other.answered if other.answered is not None else other.cycle + (1 << 30)
            if other.cycle <= end and snoop.cycle <= other_end:
                return True
        return False

    def _masks_at_snoop(self, request, snoop):
        """The requester's domain masks that the lookup which sent this snoop may have used, as (AND, OR)."""
        configs = [config for config in self.configs_between(request.accepted, snoop.cycle)
                   if not (request.core in config.movers and request.accepted > config.next_begin)]
        in_all, in_any = (1 << NUM_CORES) - 1, 0
        for config in configs:
            mask = domain_mask(config.masks, request.core)
            in_all &= mask
            in_any |= mask
            # a moving core holds no line after the swap, so a lookup that snooped it came before
            if snoop.core in config.movers:
                break
        return in_all, in_any

    def victim_possible(self, line):
        """The line's set has met as many distinct lines as it has ways, so one of them may have been a victim."""
        return self.set_lines.get((line_bank(line), line_set(line)), 0) >= NUM_WAYS

    def before_response(self, core, rid, cycle):
        """Marks the line incoherent ahead of the L1 model's checks when the lookup skipped a holder."""
        request = self.requests.get((core, rid))
        if request is None or request.line in self.incoherent:
            return
        record = self.record(request.line)
        start = max(request.accepted, record.last_completion)
        window = [s for s in record.window if start <= s.cycle < cycle]
        others = record.presence - {core}
        definite = others - {c for c in others if c in record.releasing}
        if self._domain_view(request, record, window, others, definite, cycle)["loses_coherence"]:
            self.mark_incoherent(request.line)

    def _after_response(self, record, core, opcode, kept, cycle):
        if opcode in (RSP_DATA_E, RSP_COMP_E):
            record.presence = {core} | kept
            record.owner = core
        else:
            record.presence.add(core)
            record.owner = None
        record.previous_completion = record.last_completion
        record.last_completion = cycle
        record.released_owner = None
        record.window = [s for s in record.window if s.cycle >= cycle]
        record.reads = 0
        record.first_read = None

    # MEMORY EVENTS
    def in_bypass_window(self, line):
        page = line >> 6
        return any(base <= page <= limit for base, limit in self.bypass_pages)

    def memory_read(self, line, cycle):
        record = self.record(line)
        if not any(r.line == line for r in self.requests.values()) and self.in_bypass_window(line):
            self.stats["bypass_reads"] = self.stats.get("bypass_reads", 0) + 1
            return
        self.stats["reads"] += 1
        record.reads += 1
        if record.first_read is None:
            record.first_read = cycle
        if not any(r.line == line for r in self.requests.values()):
            self.error(f"AR for line {line:#x} with no request of that line outstanding", cycle)
        if record.reads > 1:
            self.error(f"AR number {record.reads} for line {line:#x} within one transaction", cycle)

    def memory_write(self, line, data, cycle):
        """Each write carries a value that the line has had, never older than the line's last write.

        Without the slice every dirty copy is written once. With it a clean line can be written again with
        its own data, so a repeat is kept until RWZ_BUILD tells which node this is.
        """
        record = self.record(line)
        self.stats["writes"] += 1
        if line in self.incoherent:
            return
        if self.llc.write_forbidden(line):
            self.llc_fault(f"memory write of line {line:#x}, which the slice holds since cycle "
                           f"{self.llc.held_since(line)} with no LLC MAINT running, so every write of it stays "
                           "in the slice", cycle)
        index = None
        for position in range(len(record.versions) - 1, -1, -1):
            if record.versions[position] == data:
                index = position
                break
        if index is None:
            self.error(f"memory write of line {line:#x} with data that no core ever held", cycle)
            return
        if index < record.memory_index:
            self.error(f"memory write of line {line:#x} with version {index} after version "
                       f"{record.memory_index}", cycle)
        elif index == record.memory_index and record.memory_written:
            text = f"memory write of line {line:#x} repeats version {index}, one dirty copy written twice"
            if self.llc_ways is None:
                self.repeated_writes.append((text, cycle))
            elif not self.llc_ways:
                self.error(text, cycle)
        record.memory_index = max(record.memory_index, index)
        record.memory_written = True

    def set_llc_ways(self, ways):
        self.llc_ways = ways
        for text, cycle in self.repeated_writes if not ways else self.llc_faults:
            self.error(text, cycle)
        self.repeated_writes = []
        self.llc_faults = []

    def unresolved(self):
        """Findings that wait for RWZ_BUILD to say whether the node has the slice."""
        return self.llc_ways is None and bool(self.repeated_writes or self.llc_faults)

    def mark_llc_lost(self, line):
        """An uncorrected LLC tag error dropped the line's way, so memory may keep any older value."""
        self.llc_lost.add(line)

    # BULK CHECKS
    def outstanding(self):
        return len(self.requests) + len(self.snoops) + sum(len(r.releasing) for r in self.lines.values())

    def final_check(self, read_memory, cycle, holders=None):
        """Memory must hold the last written value of every line that no core keeps dirty."""
        holders = holders or {}
        for line, record in self.lines.items():
            if holders.get(line) or line in self.incoherent:
                continue
            if line in self.llc_lost and read_memory(line) in record.versions:
                continue
            if read_memory(line) != record.versions[-1]:
                self.error(f"memory line {line:#x} at the end differs from the last written value "
                           f"(version {len(record.versions) - 1}, memory has "
                           f"{'an older version' if read_memory(line) in record.versions else 'unknown data'})",
                           cycle)
        for key, request in self.requests.items():
            self.error(f"{REQ_NAMES[request.opcode]} core {request.core} id {request.id} line {request.line:#x} "
                       f"accepted at cycle {request.accepted} never completed", cycle)
        for key, snoop in self.snoops.items():
            self.error(f"{SNP_NAMES[snoop.opcode]} to core {snoop.core} line {snoop.line:#x} at cycle "
                       f"{snoop.cycle} never answered", cycle)

    def reset(self, memory_contents):
        self.lines = {}
        self.requests = {}
        self.snoops = {}
        self.incoherent = set()
        self.sweep_active = False
        self.sweep_cores = None
        self.set_lines = {}
        reset_masks = ((1 << NUM_CORES) - 1,) + (0,) * 7
        self.policy = [PolicyConfig(0, None, reset_masks, False)]
        self.memory_init = dict(memory_contents)
        self.llc_lost = set()
        self.llc.reset()
        self.write_backs = {}
