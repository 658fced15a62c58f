import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from sf_model import (ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, ERR_PROTOCOL, LLC_WAYS, OP_BYP,
                      OP_REL, OP_REQ, OP_SWP, REL_EVICT, REQ_CLEAN_UNIQUE, REQ_READ_SHARED,
                      REQ_READ_UNIQUE, REQ_RESERVED, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S, WAYS,
                      Config, Entry, LlcEntry, SnoopFilterModel, secded_check, secded_encode,
                      structs)

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "llc_decide"))
import llc_decide_model as llc  # noqa: E402

BUILD = os.environ.get("RWZ_BUILD", "full")
SEED_OFFSET = int(os.environ.get("SF_SEED_OFFSET", "0"))
BI_RESERVED = 4
TRAFFIC, SECOND = 0, 1
REL_WAIT_MAX = 2    # cycles a release may wait once offered
PASS_WAIT_MAX = 6   # cycles a sweep pass may wait while it may be offered

REQUEST_FIELDS = ("kind", "entry", "line", "park", "park_for_bi", "core", "rsp_opcode",
                  "need_data", "mem_read_s3", "owner_snooped", "snp_targets", "bi_valid",
                  "bi_sweep")
BI_FIELDS = ("bi_line", "bi_targets", "bi_owned", "bi_owner")
SWEEP_BI_FIELDS = BI_FIELDS + ("bi_sweep", "bi_snp_opcode")
RELEASE_FIELDS = ("kind", "line", "park", "rel_core", "rel_hit")
BYPASS_FIELDS = ("kind", "entry", "line", "park", "park_for_bi", "mem_read_s3", "need_data",
                 "bi_valid")
OP_NAMES = {OP_REQ: "REQ", OP_REL: "REL", OP_BYP: "BYP", OP_SWP: "SWP"}


def subarray(line):
    return (line >> 1) & 1


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed + 1000 * SEED_OFFSET)
        self.cfg = Config(BUILD)
        self.st = structs(self.cfg)
        self.model = SnoopFilterModel(self.cfg)
        self.cycle = 0
        self.accepted = {}
        self.expect_read = {}
        self.expect_s4 = {}
        self.parked = []
        self.free = deque(range(self.cfg.trk_entries - BI_RESERVED))
        self.release = None
        self.release_wait = 0
        self.passes = [None, None]
        self.pass_wait = 0
        self.pass_urgent = [False, False]
        self.urgent_lost = [0, 0]
        self.pass_taken_last = False
        self.scope = dict(clean_only=0, by_range=0, base=0, limit=0, cores=0)
        self.masks = [(1 << self.cfg.cores) - 1] * self.cfg.cores
        self.strict = 0
        self.hazard_rate = 0.1
        self.bi_rate = 0.8
        self.swp_bi_rate = 0.8
        self.ecc_events = []
        self.llc_events = []
        self.llc_inj_done = []
        self.llc_check = False
        self.llc_expect = {}   # set -> (ways, pLRU) that a lookup accepted now must see in S3
        self.llc_seen = {}     # cycle of stage A -> [(lane, set, ways, pLRU)]
        self.read_cycles = []
        self.llc_on = False  # allocation enabled and writeback slots offered
        self.llc_geo = llc.Geometry(self.cfg.sets, self.cfg.trk_entries)
        self.llc_sets = {}  # set -> (ways, pLRU) in lookup order
        self.llc_ahead = {}  # sub-array -> the last lookup's pins and line
        self.llc_s3 = {}  # cycle -> [(lane, decision)]
        self.llc_bi_holds = {}  # cycle -> {hold port: BI place expected then}
        self.wb_free_rate = 1.0
        self.pool_ready = 3
        self.wb_free_now = 0
        self.llc_counts = {"hit": 0, "miss": 0, "dirty_evict": 0, "take": 0, "join": 0,
                           "hold": 0, "push": 0}
        self.ecc_expected = False
        self.policy_events = []
        self.done_reports = []
        self.inj_done = []
        self.inj_arm = False  # held until done, as the register holds ARM
        self.s4_results = []
        self.rel_waits = []
        self.pass_waits = []
        self.lane_pairs = 0
        self.last_on_set = {}
        self.meetings = {}   # (distance, older lane, younger lane) of ops on one set
        self.counts = {"req": 0, "rel": 0, "rel2": 0, "replay": 0, "park": 0, "evict": 0,
                       "read": 0, "byp": 0, "pass": 0, "sweep_bi": 0, "revisit": 0}
        self.errors = []

    def fail(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(f"cycle {self.cycle}: {text}")
        self.errors.append(text)

    # RESET AND INIT
    async def start(self, during_reset=None):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        # The bound checkers arm on a falling reset, so reset must not start low.
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        for name in ("ing_pipe_req_valid", "ing_pipe_rel_valid", "trk_pipe_replay_valid",
                     "trk_pipe_credit", "trk_pipe_hazard_s3", "trk_pipe_bi_avail_s3",
                     "trk_pipe_swp_bi_avail_s3", "swp_pipe_init_valid", "ing_pipe_req",
                     "ing_pipe_rel", "trk_pipe_replay", "trk_pipe_alloc_entry",
                     "swp_pipe_init_row", "dec_pipe_strict", "swp_pipe_pass_valid",
                     "swp_pipe_pass_row", "swp_pipe_pass_force", "reg_pipe_inj_arm",
                     "reg_pipe_inj_mask", "reg_pipe_llc_inj_arm", "reg_pipe_llc_inj_mask",
                     "trk_pipe_llc_pinned_s3", "trk_pipe_llc_pinned2_s3", "trk_pipe_llc_active_s3",
                     "trk_pipe_llc_active2_s3", "trk_pipe_bi_entry_s4", "trk_pipe_swp_bi_entry_s4",
                     "mem_pipe_wb_free", "mem_pipe_wb_slot"):
            getattr(dut, name).value = 0
        # An idle data unit: the pool always has room and the slice never allocates.
        dut.llc_pipe_pool_ready.value = 3
        dut.reg_pipe_llc_alloc_dis.value = 1
        self.drive_masks()
        self.drive_scope()
        for _ in range(4):
            await RisingEdge(dut.clk)
        if during_reset is not None:
            during_reset()
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        for row in range(self.cfg.rows):
            dut.swp_pipe_init_valid.value = 1
            dut.swp_pipe_init_row.value = row
            dut.ing_pipe_rel_valid.value = 1
            dut.swp_pipe_pass_valid.value = 3
            await ReadOnly()
            if (int(dut.pipe_ing_rel_ready.value) or int(dut.pipe_ing_req_ready.value)
                    or int(dut.pipe_swp_pass_ready.value)):
                self.fail("ready during init")
            await RisingEdge(dut.clk)
        dut.swp_pipe_init_valid.value = 0
        dut.ing_pipe_rel_valid.value = 0
        dut.swp_pipe_pass_valid.value = 0

    def drive_masks(self):
        word = 0
        for core in reversed(range(self.cfg.cores)):
            word = (word << self.cfg.cores) | self.masks[core]
        self.dut.dec_pipe_core_dmask.value = word
        self.dut.dec_pipe_strict.value = self.strict

    def drive_scope(self):
        self.dut.swp_pipe_scope.value = self.st["scope"].pack(**self.scope)

    def set_scope(self, **scope):
        self.scope = dict(clean_only=0, by_range=0, base=0, limit=0, cores=0)
        self.scope.update(scope)
        self.drive_scope()

    def set_domains(self, domain_of_core, strict):
        cores = self.cfg.cores
        self.masks = [sum(1 << c for c in range(cores) if domain_of_core[c] == domain_of_core[core])
                      for core in range(cores)]
        self.strict = strict
        self.drive_masks()

    def element(self, signal, index, width):
        return (int(signal.value) >> (index * width)) & ((1 << width) - 1)

    # ONE CYCLE
    async def tick(self, release=None, request=None, replay=None, passes=None, credit=True,
                   hazard=None, bi_avail=None, swp_bi_avail=None, urgent=()):
        dut, st = self.dut, self.st

        # ops in S3 now, in both lanes
        hazard_now = self.rng.random() < self.hazard_rate if hazard is None else hazard
        bi_now = self.rng.random() < self.bi_rate if bi_avail is None else bi_avail
        swp_bi_now = self.rng.random() < self.swp_bi_rate if swp_bi_avail is None else swp_bi_avail
        dut.trk_pipe_hazard_s3.value = int(hazard_now)
        dut.trk_pipe_bi_avail_s3.value = int(bi_now)
        dut.trk_pipe_swp_bi_avail_s3.value = int(swp_bi_now)
        dut.llc_pipe_pool_ready.value = self.pool_ready
        dut.reg_pipe_llc_alloc_dis.value = int(not self.llc_on)
        if self.llc_on:
            self.wb_free_now = sum(1 << lane for lane in range(2)
                                   if self.rng.random() < self.wb_free_rate)
            dut.mem_pipe_wb_free.value = self.wb_free_now
            dut.mem_pipe_wb_slot.value = self.wb_slot(0) | (self.wb_slot(1) << llc.WB_SLOT_W)
        dut.trk_pipe_bi_entry_s4.value = self.bi_entry_s4(TRAFFIC)
        dut.trk_pipe_swp_bi_entry_s4.value = self.bi_entry_s4(SECOND)
        dut.reg_pipe_inj_arm.value = int(self.inj_arm)
        results = []
        for lane, op in self.accepted.get(self.cycle - 3, []):
            if lane == TRAFFIC:
                result = self.model.lookup(op, hazard_now, bi_now)
                self.expect_read[self.cycle] = result["mem_read"]
            else:
                result = self.model.lookup(op, bi_avail=swp_bi_now, scope=dict(self.scope))
            result["op"] = op
            result["lane"] = lane
            self.llc_decide(lane, op, result)
            results.append(result)
        self.expect_s4[self.cycle + 1] = results

        # stage A offers
        if release is not None and self.release is None:
            self.release = dict(release)
            self.release.setdefault("slot", self.cycle % 64)
            self.release_wait = 0
        dut.ing_pipe_rel_valid.value = int(self.release is not None)
        if self.release is not None:
            dut.ing_pipe_rel.value = st["ing_rel"].pack(**self.release)
        dut.trk_pipe_replay_valid.value = int(replay is not None)
        if replay is not None:
            dut.trk_pipe_replay.value = st["replay"].pack(**replay)
        dut.ing_pipe_req_valid.value = int(request is not None)
        if request is not None:
            dut.ing_pipe_req.value = st["ing_req"].pack(**request)
        has_credit = credit and bool(self.free)
        dut.trk_pipe_credit.value = int(has_credit)
        dut.trk_pipe_alloc_entry.value = self.free[0] if self.free else 0
        for sub, row in (passes or {}).items():
            if self.passes[sub] is None:
                self.passes[sub] = row
        for sub in urgent:
            if self.passes[sub] is not None:
                self.pass_urgent[sub] = True
        dut.swp_pipe_pass_valid.value = sum(1 << s for s in range(2) if self.passes[s] is not None)
        dut.swp_pipe_pass_force.value = sum(1 << s for s in range(2)
                                            if self.passes[s] is not None and self.pass_urgent[s])
        dut.swp_pipe_pass_row.value = sum((self.passes[s] or 0) << (s * self.cfg.row_w)
                                          for s in range(2))

        # The data pool may hold back a WriteBack and an LLC maintenance pass. The wait bounds
        # count only the cycles in which stage A may offer them, as the pipeline checker does.
        rel_offered = self.release is not None and (
            self.release["opcode"] == REL_EVICT
            or bool(self.pool_ready >> subarray(self.release["line"]) & 1))
        pass_offered = [self.passes[s] is not None
                        and (not self.scope.get("llc") or bool(self.pool_ready >> s & 1))
                        for s in range(2)]

        await ReadOnly()
        self.check_outputs()
        self.check_llc_s3()

        # transfers
        traffic = None
        second = None
        if replay is not None and int(dut.pipe_trk_replay_ready.value):
            kind = OP_BYP if replay.get("byp") else OP_REQ
            traffic = dict(kind=kind, **replay)
            self.parked.remove(replay)
            self.counts["replay"] += 1
        if request is not None and int(dut.pipe_ing_req_ready.value):
            if traffic is not None:
                self.fail("request and replay taken together")
            if not has_credit:
                self.fail("request taken without credit")
            kind = OP_BYP if request.get("byp") else OP_REQ
            traffic = dict(kind=kind, entry=self.free.popleft(), **request)
            self.counts["byp" if request.get("byp") else "req"] += 1
            alloc = st["alloc"].unpack(int(dut.pipe_trk_alloc.value))
            if not int(dut.pipe_trk_alloc_valid.value) or alloc["entry"] != traffic["entry"]:
                self.fail(f"admission {alloc} for {traffic}")
            elif alloc["byp"] != request.get("byp", 0) or alloc["piece"] != request.get("piece", 0):
                self.fail(f"admission {alloc} for {traffic}")
        elif int(dut.pipe_trk_alloc_valid.value):
            self.fail("admission without a request transfer")
        ready = int(dut.pipe_swp_pass_ready.value)

        # A pass at its cursor's lag limit is taken in the first cycle after the walker's gap,
        # and of two such passes one is taken, so neither loses two pass cycles in a row.
        urgent_mask = sum(1 << s for s in range(2) if pass_offered[s] and self.pass_urgent[s])
        if urgent_mask and not self.pass_taken_last:
            if not ready & urgent_mask:
                self.fail(f"urgent passes {urgent_mask:#x} not taken, ready {ready:#x}")
            for sub in range(2):
                if urgent_mask >> sub & 1 and not ready >> sub & 1:
                    self.urgent_lost[sub] += 1
                    if self.urgent_lost[sub] > 1:
                        self.fail(f"urgent pass on sub-array {sub} lost two pass cycles")
        self.pass_taken_last = ready != 0
        for sub in range(2):
            if ready >> sub & 1:
                if self.passes[sub] is None or second is not None:
                    self.fail(f"pass ready {ready:#x} for offers {self.passes}")
                    continue
                row = self.passes[sub]
                second = dict(kind=OP_SWP, core=0, line=self.cfg.line(0, (row << 1) | sub))
                self.passes[sub] = None
                self.pass_urgent[sub] = False
                self.urgent_lost[sub] = 0
                self.counts["pass"] += 1
                self.pass_waits.append(self.pass_wait)
        if ready or all(row is None for row in self.passes):
            self.pass_wait = 0
        elif any(pass_offered):
            self.pass_wait += 1
        if self.release is not None and int(dut.pipe_ing_rel_ready.value):
            op = dict(kind=OP_REL, core=self.release["core"], id=self.release["id"],
                      line=self.release["line"], opcode=self.release["opcode"],
                      slot=self.release["slot"])
            self.rel_waits.append(self.release_wait)
            self.release = None
            self.counts["rel"] += 1
            # the release takes the lane that the other ops of this cycle leave free
            if second is None and traffic is not None:
                second = op
                self.counts["rel2"] += 1
            elif traffic is None:
                traffic = op
            else:
                self.fail("release taken with both lanes busy")
        if self.release is not None:
            self.release_wait = self.release_wait + 1 if rel_offered else 0
        if traffic is not None and second is not None:
            self.lane_pairs += 1
            if subarray(traffic["line"]) == subarray(second["line"]):
                self.fail(f"both lanes on one sub-array: {traffic} {second}")
        self.check_pool_take(traffic, second)
        ops = []
        for lane, op in ((TRAFFIC, traffic), (SECOND, second)):
            if op is not None:
                op["domain_mask"] = self.masks[op.get("core", 0)]
                op["strict"] = self.strict
                ops.append((lane, op))
        self.accepted[self.cycle] = ops
        if self.llc_check:
            empty = ([LlcEntry()] * LLC_WAYS, 0)
            seen = []
            for lane, op in ops:
                set_index = (op["line"] >> 1) & (self.cfg.sets - 1)
                ways, plru = self.llc_expect.get(set_index, empty)
                seen.append((lane, set_index, list(ways), plru))
            self.llc_seen[self.cycle] = seen
        for lane, op in ops:
            set_index = (op["line"] >> 1) & (self.cfg.sets - 1)
            older = self.last_on_set.get(set_index)
            if older is not None and self.cycle - older[0] <= 3:
                key = (self.cycle - older[0], older[1], lane)
                self.meetings[key] = self.meetings.get(key, 0) + 1
            self.last_on_set[set_index] = (self.cycle, lane)

        await RisingEdge(dut.clk)
        self.cycle += 1

    def check_searches(self):
        dut, st = self.dut, self.st
        lanes = dict(self.accepted.get(self.cycle - 1, []))
        valid = int(dut.pipe_trk_search_valid_s1.value)
        op = lanes.get(TRAFFIC)
        if valid != (op is not None):
            self.fail(f"search valid {valid} for {op}")
        elif op is not None:
            got = st["search"].unpack(int(dut.pipe_trk_search_s1.value))
            if got["kind"] != op["kind"] or got["line"] != op["line"]:
                self.fail(f"search {got} for {op}")
        valid = int(dut.pipe_trk_search2_valid_s1.value)
        op = lanes.get(SECOND)
        # a sweep pass searches too, with its set and tag zero, for the LLC pins of the set
        want = op is not None
        if valid != want:
            self.fail(f"second search valid {valid} for {op}")
        elif want:
            got = st["search"].unpack(int(dut.pipe_trk_search2_s1.value))
            if got["kind"] != op["kind"] or got["line"] != op["line"]:
                self.fail(f"second search {got} for {op}")

    def check_llc_state(self):
        """Compares the LLC ways and pLRU that each lookup in S3 decides on with its expectation."""
        cfg = self.cfg
        for lane, set_index, ways, plru in self.llc_seen.pop(self.cycle - 3, []):
            word = int(self.dut.g_lane[lane].u_lane.merged_s3.value)
            got_plru = word & ((1 << 7) - 1)
            got = [LlcEntry.unpack(cfg, (word >> (7 + w * cfg.llc_entry_w))
                                   & ((1 << cfg.llc_entry_w) - 1)) for w in range(LLC_WAYS)]
            if got != ways or got_plru != plru:
                self.fail(f"lane {lane} set {set_index} S3 LLC state {got} pLRU {got_plru:#x}, "
                          f"expected {ways} pLRU {plru:#x}")

    def check_outputs(self):
        dut, st = self.dut, self.st
        self.check_searches()
        if self.llc_check:
            self.check_llc_state()

        # S3 read
        read = self.expect_read.pop(self.cycle, None)
        valid = int(dut.pipe_mem_rd_valid_s3.value)
        if valid != (read is not None):
            self.fail(f"S3 read valid {valid}, expected {read}")
        elif read is not None:
            self.counts["read"] += 1
            self.read_cycles.append(self.cycle)
            got = st["mem_rd"].unpack(int(dut.pipe_mem_rd_s3.value))
            if got != read:
                self.fail(f"S3 read {got}, expected {read}")

        # S4 updates, RelComp and sweep reports
        results = {r["lane"]: r for r in self.expect_s4.pop(self.cycle, [])}
        relcomp_w = st["relcomp"].width
        for lane, valid_name, port in ((TRAFFIC, "pipe_trk_update_valid_s4", "pipe_trk_update_s4"),
                                       (SECOND, "pipe_trk_update2_valid_s4", "pipe_trk_update2_s4")):
            result = results.get(lane)
            valid = int(getattr(dut, valid_name).value)
            relcomp = (int(dut.pipe_rtr_relcomp_valid_s4.value) >> lane) & 1
            if valid != (result is not None):
                self.fail(f"lane {lane} update valid {valid}, expected {result}")
                continue
            if result is None:
                if relcomp:
                    self.fail(f"lane {lane} RelComp without a release")
                continue
            self.s4_results.append(result)
            got = st["update"].unpack(int(getattr(dut, port).value))
            self.check_update(lane, result, got, relcomp,
                              st["relcomp"].unpack(self.element(dut.pipe_rtr_relcomp_s4, lane,
                                                                relcomp_w)))

        self.check_llc_s4(results)

        second = results.get(SECOND)
        done_valid = int(dut.pipe_swp_done_valid_s4.value)
        want_done = second is not None and second["op"]["kind"] == OP_SWP
        if done_valid != want_done:
            self.fail(f"sweep done valid {done_valid} for {second}")
        elif want_done:
            done = st["done"].unpack(int(dut.pipe_swp_done_s4.value))
            self.done_reports.append(done)
            self.counts["revisit"] += done["revisit"]
            if done != second["done"]:
                self.fail(f"sweep done {done}, expected {second['done']}")

        # policy error of the traffic lane
        traffic = results.get(TRAFFIC)
        policy = traffic["policy"] if traffic is not None else None
        err_w = st["err"].width
        valid = (int(dut.pipe_err_valid.value) >> 4) & 1
        if valid != (policy is not None):
            self.fail(f"policy error valid {valid}, expected {policy} for {traffic}")
        elif policy is not None:
            event = st["err"].unpack(self.element(dut.pipe_err, 4, err_w))
            self.policy_events.append(event)
            op = traffic["op"]
            if ((event["cls"], event["line"], event["core"], event["count"])
                    != (policy, op["line"], op["core"], 1)):
                self.fail(f"policy error {event}, expected class {policy} for {op}")

        # ECC errors are checked by the tests that inject them
        valid = int(dut.pipe_err_valid.value)
        for index in range(4):
            if valid >> index & 1:
                event = st["err"].unpack(self.element(dut.pipe_err, index, err_w))
                event["index"] = index
                event["cycle"] = self.cycle
                self.ecc_events.append(event)
        if int(dut.pipe_reg_inj_done.value):
            if not self.inj_arm:
                self.fail("injection done while disarmed")
            self.inj_arm = False
            self.inj_done.append((self.cycle, traffic))

        # LLC tag errors likewise
        valid = int(dut.pipe_llc_err_valid.value)
        llc_err_w = st["llc_err"].width
        for index in range(4):
            if valid >> index & 1:
                event = st["llc_err"].unpack(self.element(dut.pipe_llc_err, index, llc_err_w))
                event["index"] = index
                event["cycle"] = self.cycle
                self.llc_events.append(event)
        if int(dut.pipe_reg_llc_inj_done.value):
            self.llc_inj_done.append(self.cycle)

    # LLC DECISIONS
    def wb_slot(self, lane):
        return (2 * self.cycle + lane) % 64

    def bi_entry_s4(self, lane):
        """Entry that the bench's tracker names for a BI born in S4 of this cycle."""
        return (5 * self.cycle + 7 * lane + 3) % (1 << self.llc_geo.trk_w)

    def llc_decide(self, lane, op, result):
        """The slice's decision of a lookup in S3, from the outcome tables, on the set as the
        lookups ahead of it left it. The bench's tracker pins nothing, so the only pins are those
        of the op directly ahead on the sub-array, which the pipeline adds itself."""
        cfg, geo = self.cfg, self.llc_geo
        update = result["update"]
        set_index = (op["line"] >> 1) & (cfg.sets - 1)
        sub = set_index & 1
        kind = op["kind"]
        if kind == OP_REQ:
            if update.get("rsp_opcode") == RSP_COMP_E:
                cls = llc.CLS_COMP
            elif update.get("owner_snooped"):
                cls = llc.CLS_OWNER
            else:
                cls = llc.CLS_READ
        elif kind == OP_BYP:
            cls = llc.CLS_BYP_WRITE if op.get("byp_write") else llc.CLS_BYP_READ
        elif kind == OP_REL:
            cls = llc.CLS_WRITEBACK if op["opcode"] == 0 else llc.CLS_EVICT
        else:
            cls = llc.CLS_MAINT if self.scope.get("llc") else llc.CLS_NONE
        stands = not update.get("park")
        bi_line = update.get("bi_line", 0) if update.get("bi_valid") and stands else None

        pinned, active = 0, 0
        ahead = self.llc_ahead.get(sub)
        if ahead and ahead["cycle"] == self.cycle - 1 and ahead["set"] == set_index:
            pinned = ahead["pins"]
            active = int(ahead["line"] == op["line"] or ahead["bi_line"] == op["line"])

        ways, plru = self.llc_sets.get(set_index, ([llc.Way() for _ in range(llc.WAYS)], 0))
        lookup = llc.Lookup(
            valid=int(stands), cls=cls, entry=op.get("entry", 0), line=op["line"],
            slot=op.get("slot", 0), clean_only=self.scope.get("clean_only", 0),
            base=self.scope.get("base", 0), limit=self.scope.get("limit", 0),
            bi_valid=int(bi_line is not None),
            bi_tag=(bi_line or 0) >> (cfg.set_w + 1), bi_entry=0, ways=ways, plru=plru,
            pinned=pinned, line_active=active, alloc_dis=int(not self.llc_on),
            wb_free=(self.wb_free_now >> lane) & 1, wb_slot=self.wb_slot(lane))
        out = llc.decide(geo, lookup)
        if stands:
            self.llc_sets[set_index] = (out["ways"], out["plru"])
        pins = 0
        if out["update"]["pin"]:
            pins |= 1 << out["update"]["way"]
        if out["update"]["bi_pin"]:
            pins |= 1 << out["update"]["bi_way"]
        activates = stands and kind in (OP_REQ, OP_BYP)
        self.llc_ahead[sub] = dict(cycle=self.cycle, set=set_index, pins=pins if stands else 0,
                                   line=op["line"] if activates else None, bi_line=bi_line)

        # a request read that hits leaves no memory read, a bypass read that hits is flagged
        if lane == TRAFFIC and out["read_hit"]:
            if kind == OP_REQ:
                self.expect_read[self.cycle] = None
                update["mem_read_s3"] = 0
            elif self.expect_read.get(self.cycle):
                self.expect_read[self.cycle]["llc_hit"] = 1
        if cls == llc.CLS_MAINT:
            result["done"]["revisit"] = out["revisit"]
        result["llc"] = out
        self.llc_s3.setdefault(self.cycle, []).append((lane, out))

    def check_llc_s3(self):
        dut, geo = self.dut, self.llc_geo
        hold_w = geo.trk_w + geo.set_w + llc.WAY_W + geo.tag_w + 1
        slot_line_w = llc.WB_SLOT_W + llc.LINE_ADDR_W
        # A BI's place leaves from S4, a cycle after its decision, with the entry that the tracker
        # names there.
        want_holds = self.llc_bi_holds.pop(self.cycle, {})
        for port, hold in want_holds.items():
            hold["entry"] = self.bi_entry_s4(port - 1)
        want_take, want_join = {}, {}
        for lane, out in self.llc_s3.pop(self.cycle, []):
            if out["hold"] is not None:
                want_holds[0] = out["hold"]
            if out["bi_hold"] is not None:
                self.llc_bi_holds.setdefault(self.cycle + 1, {})[1 + lane] = dict(out["bi_hold"])
            if out["take"] is not None:
                want_take[lane] = out["take"]
            if out["join"] is not None:
                want_join[lane] = out["join"]
        hold_valid = int(dut.pipe_llc_hold_valid_s3.value)
        for port in range(3):
            want = want_holds.get(port)
            if (hold_valid >> port & 1) != (want is not None):
                self.fail(f"LLC hold {port} valid {hold_valid >> port & 1}, expected {want}")
            elif want is not None:
                self.llc_counts["hold"] += 1
                word = self.element(dut.pipe_llc_hold_s3, port, hold_w)
                got = dict(entry=word >> (hold_w - geo.trk_w),
                           set=(word >> (geo.tag_w + llc.WAY_W + 1)) & ((1 << geo.set_w) - 1),
                           way=(word >> (geo.tag_w + 1)) & 7,
                           tag=(word >> 1) & ((1 << geo.tag_w) - 1), fill=word & 1)
                if got != want:
                    self.fail(f"LLC hold {port} {got}, expected {want}")
        for name, valid_port, port, wants in (
                ("take", "pipe_mem_wb_take_valid_s3", "pipe_mem_wb_take_s3", want_take),
                ("join", "pipe_mem_wb_join_valid_s3", "pipe_mem_wb_join_s3", want_join)):
            valid = int(getattr(dut, valid_port).value)
            for lane in range(2):
                want = wants.get(lane)
                if (valid >> lane & 1) != (want is not None):
                    self.fail(f"LLC {name} {lane} valid {valid >> lane & 1}, expected {want}")
                elif want is not None:
                    self.llc_counts[name] += 1
                    word = self.element(getattr(dut, port), lane, slot_line_w)
                    got = dict(slot=word >> llc.LINE_ADDR_W,
                               line=word & ((1 << llc.LINE_ADDR_W) - 1))
                    if got != want:
                        self.fail(f"LLC {name} {lane} {got}, expected {want}")

    def pool_places(self, op):
        if op is None:
            return 0
        if op["kind"] in (OP_REQ, OP_BYP):
            return 1
        if op["kind"] == OP_REL:
            return 2 if op["opcode"] == 0 else 0
        return 1 if self.scope.get("llc") else 0

    def check_pool_take(self, traffic, second):
        want = [0, 0]
        for op in (traffic, second):
            if op is not None:
                want[subarray(op["line"])] += self.pool_places(op)
        take = int(self.dut.pipe_llc_pool_take_a.value)
        got = [take & 3, take >> 2 & 3]
        if got != want:
            self.fail(f"pool take {got}, expected {want} for {traffic} {second}")

    def check_llc_s4(self, results):
        """Pool give-back, data ops in order, the LLC part of each update and the counts."""
        dut, geo = self.dut, self.llc_geo
        op_w = 3 + geo.row_w + llc.WAY_W + geo.tag_w + geo.trk_w + llc.WB_SLOT_W
        update_w = 13
        give = int(dut.pipe_llc_pool_give_s4.value)
        push_valid = int(dut.pipe_llc_push_valid_s4.value)
        want_give, want_push = [0, 0], [[], []]
        for lane, result in results.items():
            sub = subarray(result["op"]["line"])
            want_give[sub] = self.pool_places(result["op"])
            out = result.get("llc")
            if out is not None:
                want_push[sub] = out["pushes"]
        for sub in range(2):
            if (give >> (2 * sub) & 3) != want_give[sub]:
                self.fail(f"pool give {sub} {give >> (2 * sub) & 3}, expected {want_give[sub]}")
            got = []
            for port in range(2):
                if push_valid >> (2 * sub + port) & 1:
                    word = self.element(dut.pipe_llc_push_s4, 2 * sub + port, op_w)
                    got.append(dict(kind=word >> (op_w - 3),
                                    line=(word >> (geo.tag_w + geo.trk_w + llc.WB_SLOT_W))
                                    & ((1 << (geo.row_w + llc.WAY_W)) - 1),
                                    tag=(word >> (geo.trk_w + llc.WB_SLOT_W)) & ((1 << geo.tag_w) - 1),
                                    entry=(word >> llc.WB_SLOT_W) & ((1 << geo.trk_w) - 1),
                                    slot=word & ((1 << llc.WB_SLOT_W) - 1)))
            want = want_push[sub]
            self.llc_counts["push"] += len(got)
            if len(got) != len(want) or any(
                    any(have[k] != v for k, v in exp.items()) for have, exp in zip(got, want)):
                self.fail(f"LLC pushes {sub} {got}, expected {want}")
        counts = int(dut.pipe_reg_llc_count_s4.value)
        for lane in range(2):
            result = results.get(lane)
            out = result.get("llc") if result is not None else None
            want = out["count"] if out is not None else {"hit": 0, "miss": 0, "dirty_evict": 0}
            word = counts >> (3 * lane) & 7
            got = {"hit": word >> 2, "miss": word >> 1 & 1, "dirty_evict": word & 1}
            if got != want:
                self.fail(f"LLC count {lane} {got}, expected {want}")
            for name, value in got.items():
                self.llc_counts[name] += value
            if out is None:
                continue
            word = self.element(dut.pipe_trk_update_s4 if lane == TRAFFIC
                                else dut.pipe_trk_update2_s4, 0, update_w)
            got = dict(hit=word >> 12, way=word >> 9 & 7, read_hit=word >> 8 & 1,
                       pin=word >> 7 & 1, fill=word >> 6 & 1, later=word >> 5 & 1,
                       bi_pin=word >> 4 & 1, bi_way=word >> 1 & 7, rel_keep=word & 1)
            for name, value in out["update"].items():
                if got[name] != value:
                    self.fail(f"lane {lane} update.llc.{name} {got[name]}, expected {value} "
                              f"for {OP_NAMES[result['op']['kind']]} {result['op']}")

    def check_update(self, lane, result, got, relcomp, comp):
        want = result["update"]
        op = result["op"]
        if op["kind"] == OP_REL:
            fields = RELEASE_FIELDS
            if not relcomp or comp != {"core": op["core"], "id": op["id"]}:
                self.fail(f"RelComp {relcomp} {comp} for {op}")
        elif relcomp:
            self.fail(f"RelComp for {op}")
        if op["kind"] == OP_SWP:
            if lane != SECOND:
                self.fail(f"sweep pass in lane {lane}")
            fields = ("kind", "line", "park", "bi_valid")
            if want.get("bi_valid"):
                fields += SWEEP_BI_FIELDS
                self.counts["sweep_bi"] += 1
        elif op["kind"] in (OP_REQ, OP_BYP):
            if lane != TRAFFIC:
                self.fail(f"request in lane {lane}")
            if want["park"]:
                fields = ("kind", "entry", "line", "park", "park_for_bi")
                keys = ("entry", "core", "opcode", "id", "line", "byp", "byp_write", "piece")
                self.parked.append({k: op.get(k, 0) for k in keys})
                self.counts["park"] += 1
            else:
                if op["kind"] == OP_BYP:
                    fields = BYPASS_FIELDS
                else:
                    fields = REQUEST_FIELDS
                    if want.get("owner_snooped"):
                        fields += ("owner",)
                    if want.get("snp_targets"):
                        fields += ("snp_opcode",)
                    if want.get("bi_valid"):
                        fields += BI_FIELDS
                        self.counts["evict"] += 1
                self.free.append(op["entry"])
        for name in fields:
            if got[name] != want.get(name, 0):
                self.fail(f"lane {lane} update.{name} {got[name]:#x}, expected "
                          f"{want.get(name, 0):#x} for {OP_NAMES[op['kind']]} {op}")

    async def drain(self, cycles=6):
        for _ in range(cycles):
            await self.tick()

    # TRAFFIC
    def random_line(self, sets, tags):
        return self.cfg.line(self.rng.choice(tags), self.rng.choice(sets))

    def random_request(self, sets, tags, byp_rate=0.0):
        if self.rng.random() < byp_rate:
            return dict(byp=1, byp_write=self.rng.randrange(2), piece=self.rng.randrange(16),
                        core=0, opcode=0, id=0, line=self.random_line(sets, tags))
        opcode = self.rng.choices([REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_RESERVED],
                                  [45, 35, 17, 3])[0]
        return dict(core=self.rng.randrange(self.cfg.cores), opcode=opcode,
                    id=self.rng.randrange(16), line=self.random_line(sets, tags))

    def random_release(self, sets, tags):
        return dict(core=self.rng.randrange(self.cfg.cores), opcode=self.rng.randrange(2),
                    id=self.rng.randrange(4), line=self.random_line(sets, tags))

    def random_scope(self, tags):
        cores = self.cfg.cores
        if self.rng.random() < 0.4:
            lines = [self.cfg.line(tag, 0) >> 6 for tag in tags]
            base = self.rng.choice(lines)
            return dict(clean_only=self.rng.randrange(2), by_range=1, base=base,
                        limit=base + self.rng.randrange(3))
        return dict(clean_only=self.rng.randrange(2), by_range=0, base=0, limit=0,
                    cores=self.rng.randrange(1, 1 << cores) & self.rng.randrange(1, 1 << cores) or 1)

    async def random_traffic(self, cycles, sets, tags, rel_rate=0.3, req_rate=0.8, replay_rate=0.4,
                             domain_changes=True, pass_rate=0.0, byp_rate=0.0):
        for n in range(cycles):
            if domain_changes and n % 97 == 0:
                domains = [self.rng.randrange(3) for _ in range(self.cfg.cores)]
                self.set_domains(domains, self.rng.randrange(2))
            if pass_rate and n % 211 == 0:
                await self.quiet_sweep()
                self.set_scope(**self.random_scope(tags))
            release = self.random_release(sets, tags) if self.rng.random() < rel_rate else None
            request = (self.random_request(sets, tags, byp_rate) if self.rng.random() < req_rate
                       else None)
            replay = None
            if self.parked and self.rng.random() < replay_rate:
                replay = self.rng.choice(self.parked)
            passes = {}
            if self.rng.random() < pass_rate:
                set_index = self.rng.choice(sets)
                passes[set_index & 1] = set_index >> 1
            await self.tick(release=release, request=request, replay=replay, passes=passes,
                            credit=self.rng.random() < 0.9)
        await self.quiet_sweep()
        await self.drain()

    async def quiet_sweep(self):
        """Lets the offered passes go and the pipeline empty before the scope changes."""
        for _ in range(40):
            if all(row is None for row in self.passes):
                break
            await self.tick()
        await self.drain(5)

    def finish(self):
        self.dut._log.info(f"{self.counts}, pairs {self.lane_pairs}, policy errors "
                           f"{len(self.policy_events)}, release wait max "
                           f"{max(self.rel_waits, default=0)}, pass wait max "
                           f"{max(self.pass_waits, default=0)}")
        if not self.ecc_expected and self.ecc_events:
            self.fail(f"unexpected ECC events {self.ecc_events}")
        if not self.ecc_expected and self.llc_events:
            self.fail(f"unexpected LLC tag errors {self.llc_events}")
        if max(self.rel_waits, default=0) > REL_WAIT_MAX:
            self.fail(f"a release waited {max(self.rel_waits)} cycles")
        if max(self.pass_waits, default=0) > PASS_WAIT_MAX:
            self.fail(f"a sweep pass waited {max(self.pass_waits)} cycles")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def pick_sets(cfg, count):
    return sorted({0, 1, cfg.sets - 1, cfg.sets // 2 + 1} | set(range(min(count, cfg.sets))))[:count]


@cocotb.test()
async def test_random_collisions(dut):
    """Random requests, releases and replays on a few sets, with parks and evictions."""
    bench = Bench(dut, seed=1)
    await bench.start()
    await bench.random_traffic(4000, sets=pick_sets(bench.cfg, 3), tags=list(range(24)))
    assert bench.counts["rel2"] > 100, bench.counts
    bench.finish()


@cocotb.test()
async def test_random_wide(dut):
    """Random traffic over more sets with few parks, mostly fills and evictions."""
    bench = Bench(dut, seed=2)
    bench.hazard_rate = 0.02
    bench.bi_rate = 0.95
    await bench.start()
    await bench.random_traffic(4000, sets=pick_sets(bench.cfg, 8), tags=list(range(40)),
                               rel_rate=0.2)
    bench.finish()


@cocotb.test()
async def test_random_all_ops(dut):
    """Requests, bypass pieces, releases and sweep passes of random scopes on a few sets."""
    bench = Bench(dut, seed=11)
    bench.hazard_rate = 0.05
    bench.swp_bi_rate = 0.7
    await bench.start()
    await bench.random_traffic(6000, sets=pick_sets(bench.cfg, 4), tags=list(range(20)),
                               rel_rate=0.4, pass_rate=0.4, byp_rate=0.1)
    assert bench.counts["sweep_bi"] > 50 and bench.counts["revisit"] > 10, bench.counts
    assert bench.counts["byp"] > 100, bench.counts
    bench.finish()


@cocotb.test()
async def test_back_to_back_same_set(dut):
    """Misses, hits and releases to one set on consecutive cycles, each distance 1 to 4 apart."""
    bench = Bench(dut, seed=3)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    for gap in range(4):
        for n in range(40):
            line = cfg.line(n % 20, 2)
            request = dict(core=n % cfg.cores, opcode=REQ_READ_UNIQUE if n % 3 else REQ_READ_SHARED,
                           id=n % 16, line=line)
            await bench.tick(request=request)
            if n % 5 == 4:
                await bench.tick(release=dict(core=(n - 1) % cfg.cores, opcode=1, id=0,
                                              line=cfg.line((n - 1) % 20, 2)))
            for _ in range(gap):
                await bench.tick()
    await bench.drain()
    bench.finish()


@cocotb.test()
async def test_two_lanes_same_cycle(dut):
    """A request and a release, or a request and a sweep pass, on the two sub-arrays in one cycle."""
    bench = Bench(dut, seed=12)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    bench.swp_bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    even, odd = 2 % cfg.sets, 3 % cfg.sets
    bench.set_scope(cores=1 << 1)
    for tag in range(6):
        await bench.tick(request=dict(core=1, opcode=REQ_READ_SHARED, id=0, line=cfg.line(tag, odd)))
        await bench.tick(request=dict(core=2, opcode=REQ_READ_SHARED, id=0, line=cfg.line(tag, even)))
    await bench.drain()
    pairs = bench.lane_pairs
    for tag in range(6):
        # request to the even set, release of the odd set in the same cycle
        await bench.tick(request=dict(core=3, opcode=REQ_READ_UNIQUE, id=1, line=cfg.line(tag, even)),
                         release=dict(core=1, opcode=1, id=tag % 4, line=cfg.line(tag, odd)))
        # request to the odd set, sweep pass of the even set
        await bench.tick(request=dict(core=0, opcode=REQ_READ_SHARED, id=2, line=cfg.line(tag + 8, odd)),
                         passes={0: even >> 1})
        await bench.tick()
    await bench.drain()
    assert bench.lane_pairs - pairs == 12, f"{bench.lane_pairs - pairs} paired cycles"
    assert bench.counts["rel2"] == 6 and bench.counts["pass"] == 6, bench.counts
    assert max(bench.rel_waits) == 0 and max(bench.pass_waits) == 0
    bench.finish()


@cocotb.test()
async def test_back_to_back_lanes_one_set(dut):
    """Traffic, release and sweep ops on one set in consecutive cycles, both lanes, every order."""
    bench = Bench(dut, seed=13)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    bench.swp_bi_rate = 0.8
    await bench.start()
    cfg = bench.cfg
    target, other = 4 % cfg.sets, 5 % cfg.sets
    tags = list(range(18))
    holders = {}
    for round_index in range(120):
        if round_index % 30 == 0:
            await bench.quiet_sweep()
            bench.set_scope(**bench.random_scope(tags))
        # each cycle does one thing on the target set, in a random lane, with gaps of 0 to 2
        for _ in range(6):
            what = bench.rng.choice(["req", "rel", "pass", "req_other_rel", "req_other_pass"])
            tag = bench.rng.choice(tags)
            core = bench.rng.randrange(cfg.cores)
            req_target = dict(core=core, opcode=bench.rng.choice([REQ_READ_SHARED, REQ_READ_UNIQUE]),
                              id=0, line=cfg.line(tag, target))
            req_other = dict(core=core, opcode=REQ_READ_SHARED, id=1,
                             line=cfg.line(bench.rng.choice(tags), other))
            release = dict(core=bench.rng.choice(list(holders.get(tag, {core}))), opcode=1, id=0,
                           line=cfg.line(tag, target))
            if what == "req":
                holders.setdefault(tag, set()).add(core)
                await bench.tick(request=req_target)
            elif what == "rel":
                await bench.tick(release=release)
            elif what == "pass":
                await bench.tick(passes={target & 1: target >> 1})
            elif what == "req_other_rel":
                await bench.tick(request=req_other, release=release)
            else:
                await bench.tick(request=req_other, passes={target & 1: target >> 1})
            for _ in range(bench.rng.randrange(3)):
                await bench.tick()
    await bench.quiet_sweep()
    assert bench.counts["rel2"] > 50 and bench.counts["pass"] > 100, bench.counts
    missing = [(d, a, b) for d in (1, 2, 3) for a in (TRAFFIC, SECOND) for b in (TRAFFIC, SECOND)
               if not bench.meetings.get((d, a, b))]
    assert not missing, f"lane meetings on one set never seen: {missing}"
    bench.finish()


@cocotb.test()
async def test_release_starvation_bound(dut):
    """A request stream held on the even sub-array: even releases and passes still get slots."""
    bench = Bench(dut, seed=14)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    bench.swp_bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    even_sets = [s for s in pick_sets(cfg, 8) if s % 2 == 0]
    bench.set_scope(cores=1)
    taken_requests = 0
    for n in range(2000):
        request = dict(core=bench.rng.randrange(cfg.cores), opcode=REQ_READ_SHARED, id=n % 16,
                       line=cfg.line(bench.rng.randrange(12), bench.rng.choice(even_sets)))
        release = bench.random_release(even_sets, list(range(12)))
        set_index = bench.rng.choice(even_sets)
        before = bench.counts["req"]
        await bench.tick(request=request, release=release, passes={0: set_index >> 1})
        taken_requests += bench.counts["req"] - before
    await bench.quiet_sweep()
    await bench.drain()
    bench.dut._log.info(f"requests {taken_requests} of 2000 cycles")
    assert max(bench.rel_waits) <= REL_WAIT_MAX and max(bench.pass_waits) <= PASS_WAIT_MAX
    assert taken_requests > 2000 // 4, taken_requests
    assert bench.counts["rel"] > 2000 // 3, bench.counts
    bench.finish()


@cocotb.test()
async def test_urgent_pass_on_held_subarray(dut):
    """A request stream held on the even sub-array while the walker marks passes urgent: an urgent
    pass takes its sub-array from the traffic lane, and a release of the other may use that lane."""
    bench = Bench(dut, seed=15)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    bench.swp_bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    sets = pick_sets(cfg, 8)
    even_sets = [s for s in sets if s % 2 == 0]
    bench.set_scope(cores=1)
    taken_requests = 0
    released_beside = 0
    for n in range(2000):
        request = dict(core=bench.rng.randrange(cfg.cores), opcode=REQ_READ_SHARED, id=n % 16,
                       line=cfg.line(bench.rng.randrange(12), bench.rng.choice(even_sets)))
        release = bench.random_release(sets, list(range(12)))
        passes = {sub: bench.rng.choice([s for s in sets if s % 2 == sub]) >> 1 for sub in range(2)
                  if bench.rng.random() < 0.6}
        # the even cursor alone at its limit, then both
        urgent = (0,) if n < 1000 else (0, 1)
        before = bench.counts["req"]
        await bench.tick(request=request, release=release, passes=passes,
                         urgent=[sub for sub in urgent if bench.rng.random() < 0.5])
        taken_requests += bench.counts["req"] - before
        lanes = dict(bench.accepted.get(bench.cycle - 1, []))
        if (lanes.get(TRAFFIC, {}).get("kind") == OP_REL and subarray(lanes[TRAFFIC]["line"]) == 1
                and lanes.get(SECOND, {}).get("kind") == OP_SWP
                and subarray(lanes[SECOND]["line"]) == 0):
            released_beside += 1
    await bench.quiet_sweep()
    await bench.drain()
    bench.dut._log.info(f"requests {taken_requests} of 2000 cycles, {released_beside} releases "
                        f"in the traffic lane beside a waiting request")
    assert max(bench.rel_waits) <= REL_WAIT_MAX and max(bench.pass_waits) <= PASS_WAIT_MAX
    assert taken_requests > 2000 // 4, taken_requests
    assert released_beside > 0, bench.counts
    bench.finish()


@cocotb.test()
async def test_read_latency(dut):
    """A miss taken by stage A in cycle 1 issues its memory read in cycle 4."""
    bench = Bench(dut, seed=4)
    bench.hazard_rate = 0.0
    await bench.start()
    request = dict(core=1, opcode=REQ_READ_SHARED, id=3, line=bench.cfg.line(5, 1))
    start = bench.cycle
    await bench.tick(request=request)
    await bench.drain()
    assert bench.read_cycles == [start + 3], f"reads in {bench.read_cycles}, stage A in {start}"
    bench.finish()


@cocotb.test()
async def test_domains(dut):
    """Two domains, strict and not, with protocol errors mixed in."""
    bench = Bench(dut, seed=5)
    bench.hazard_rate = 0.05
    await bench.start()
    cores = bench.cfg.cores
    for strict in (0, 1, 0):
        bench.set_domains([core % 2 for core in range(cores)], strict)
        await bench.random_traffic(600, sets=[0, 1], tags=list(range(6)), domain_changes=False)
    assert bench.policy_events
    bench.finish()


@cocotb.test()
async def test_request_with_bit_set(dut):
    """ReadShared and ReadUnique from a core whose bit is set, owner included: logged, served as clear."""
    bench = Bench(dut, seed=15)
    bench.hazard_rate = 0.0
    await bench.start()
    cfg = bench.cfg
    set_index = 6 % cfg.sets
    owned, shared = cfg.line(1, set_index), cfg.line(2, set_index)
    await bench.tick(request=dict(core=1, opcode=REQ_READ_UNIQUE, id=0, line=owned))
    await bench.tick(request=dict(core=1, opcode=REQ_READ_SHARED, id=1, line=shared))
    await bench.tick(request=dict(core=2, opcode=REQ_READ_SHARED, id=1, line=shared))
    await bench.drain()
    for opcode, line in ((REQ_READ_SHARED, owned), (REQ_READ_UNIQUE, owned),
                         (REQ_READ_SHARED, shared), (REQ_READ_UNIQUE, shared)):
        events = len(bench.policy_events)
        await bench.tick(request=dict(core=1, opcode=opcode, id=2, line=line))
        await bench.drain()
        result = bench.s4_results[-1]
        update = result["update"]
        assert len(bench.policy_events) == events + 1, bench.policy_events
        assert bench.policy_events[-1]["cls"] == ERR_PROTOCOL
        assert not update["snp_targets"] & 2, f"requester snooped: {update}"
        assert update["rsp_opcode"] in (RSP_DATA_E, RSP_DATA_S) and update["need_data"], update
        assert update["mem_read_s3"] or update["owner_snooped"], update
    bench.finish()


def tag_row_read(dut, cfg, sub, row):
    ram = dut.u_tag_array.g_sub[sub].u_ram
    width = WAYS * cfg.codeword_w
    if hasattr(ram, "g_macro"):
        word, cols = 0, (width + 63) // 64
        for col in reversed(range(cols)):
            macro = ram.g_macro.g_row[row >> 7].g_col[col].u_macro
            word = (word << 64) | int(macro.mem_q[row & 127].value)
        return word & ((1 << width) - 1)
    return int(ram.g_flops.mem_q[row].value)


def tag_row_write(dut, cfg, sub, row, word):
    ram = dut.u_tag_array.g_sub[sub].u_ram
    width = WAYS * cfg.codeword_w
    if hasattr(ram, "g_macro"):
        cols = (width + 63) // 64
        for col in range(cols):
            macro = ram.g_macro.g_row[row >> 7].g_col[col].u_macro
            macro.mem_q[row & 127].value = (word >> (64 * col)) & ((1 << 64) - 1)
    else:
        ram.g_flops.mem_q[row].value = word


def codeword_of(cfg, word, way):
    return (word >> (way * cfg.codeword_w)) & ((1 << cfg.codeword_w) - 1)


@cocotb.test()
async def test_ecc(dut):
    """Single-bit errors are corrected and scrubbed, double-bit errors drop the way."""
    bench = Bench(dut, seed=6)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    cfg = bench.cfg
    set_index = 3 % cfg.sets
    sub, row = set_index & 1, set_index >> 1
    lines = [cfg.line(tag, set_index) for tag in range(3)]
    for n, line in enumerate(lines):
        await bench.tick(request=dict(core=n, opcode=REQ_READ_SHARED, id=0, line=line))
    await bench.drain()

    word = tag_row_read(dut, cfg, sub, row)
    for way in range(3):
        data, status, _ = secded_check(codeword_of(cfg, word, way), cfg.entry_w)
        assert status == "ok" and data == bench.model.state(set_index).ways[way].pack(cfg)
    assert secded_encode(0, cfg.entry_w) == 0

    # one flipped bit in way 1, two in way 2: both kinds are reported by the one lookup
    flipped = word ^ (1 << (cfg.codeword_w + 5)) ^ (3 << (2 * cfg.codeword_w + 7))
    tag_row_write(dut, cfg, sub, row, flipped)
    want_syndrome = [secded_check(codeword_of(cfg, flipped, way), cfg.entry_w)[2] for way in range(3)]
    bench.model.state(set_index).ways[2] = Entry()
    await bench.tick(request=dict(core=3 % cfg.cores, opcode=REQ_READ_SHARED, id=1, line=lines[1]))
    await bench.drain()
    assert len(bench.ecc_events) == 2, bench.ecc_events
    corrected, uncorrected = sorted(bench.ecc_events, key=lambda e: e["index"])
    assert corrected["index"] == 0 and corrected["cls"] == ERR_ECC_CORRECTED, corrected
    assert corrected["way"] == 1 and corrected["count"] == 1, corrected
    assert corrected["syndrome"] == want_syndrome[1], corrected
    assert uncorrected["index"] == 1 and uncorrected["cls"] == ERR_ECC_UNCORRECTED, uncorrected
    assert uncorrected["way"] == 2 and uncorrected["count"] == 1, uncorrected
    assert uncorrected["syndrome"] == want_syndrome[2], uncorrected
    assert (uncorrected["line"] >> 1) & (cfg.sets - 1) == set_index

    # the corrected way was scrubbed and the dropped way written back invalid
    word = tag_row_read(dut, cfg, sub, row)
    assert secded_check(codeword_of(cfg, word, 1), cfg.entry_w)[1] == "ok"
    assert codeword_of(cfg, word, 2) == 0
    assert codeword_of(cfg, word, 1) & ((1 << cfg.entry_w) - 1) == bench.model.state(set_index).ways[1].pack(cfg)

    # a lone corrected error is logged as such
    tag_row_write(dut, cfg, sub, row, word ^ (1 << 4))
    want = secded_check(codeword_of(cfg, word ^ (1 << 4), 0), cfg.entry_w)[2]
    await bench.tick(release=dict(core=2 % cfg.cores, opcode=1, id=0, line=cfg.line(9, set_index)))
    await bench.drain()
    event = bench.ecc_events[-1]
    assert len(bench.ecc_events) == 3 and event["cls"] == ERR_ECC_CORRECTED, bench.ecc_events
    assert event["way"] == 0 and event["syndrome"] == want, event
    assert secded_check(codeword_of(cfg, tag_row_read(dut, cfg, sub, row), 0), cfg.entry_w)[1] == "ok"
    bench.finish()


@cocotb.test()
async def test_ecc_counts(dut):
    """Several erring ways in one lookup are all counted, the lowest captured, in either lane."""
    bench = Bench(dut, seed=16)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    bench.swp_bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    set_index, other = 8 % cfg.sets, 9 % cfg.sets
    sub, row = set_index & 1, set_index >> 1
    for tag in range(8):
        await bench.tick(request=dict(core=tag % cfg.cores, opcode=REQ_READ_SHARED, id=0,
                                      line=cfg.line(tag, set_index)))
    await bench.drain()
    clean = tag_row_read(dut, cfg, sub, row)
    bench.set_scope(cores=0)
    for lane in (TRAFFIC, SECOND, "pass"):
        # single-bit errors in ways 2, 5 and 6, double-bit errors in ways 3 and 7
        word = clean
        for way in (2, 5, 6):
            word ^= 1 << (way * cfg.codeword_w + 9)
        for way in (3, 7):
            word ^= 3 << (way * cfg.codeword_w + 1)
        tag_row_write(dut, cfg, sub, row, word)
        for way in (3, 7):
            bench.model.state(set_index).ways[way] = Entry()
        first = len(bench.ecc_events)
        if lane == TRAFFIC:
            await bench.tick(release=dict(core=0, opcode=1, id=0, line=cfg.line(30, set_index)))
        elif lane == SECOND:
            # a request to the other sub-array puts the release into the second lane
            await bench.tick(request=dict(core=1, opcode=REQ_READ_SHARED, id=1,
                                          line=cfg.line(0, other)),
                             release=dict(core=0, opcode=1, id=0, line=cfg.line(30, set_index)))
        else:
            # a sweep pass that selects nothing still drops the uncorrectable ways
            await bench.tick(passes={sub: row})
        await bench.drain()
        events = sorted(bench.ecc_events[first:], key=lambda e: e["index"])
        base = 0 if lane == TRAFFIC else 2
        assert [e["index"] for e in events] == [base, base + 1], events
        assert events[0]["count"] == 3 and events[0]["way"] == 2, events[0]
        assert events[1]["count"] == 2 and events[1]["way"] == 3, events[1]
        assert all(e["cycle"] == events[0]["cycle"] for e in events)
        word = tag_row_read(dut, cfg, sub, row)
        for way in (3, 7):
            assert codeword_of(cfg, word, way) == 0
        for way in (2, 5, 6):
            assert codeword_of(cfg, word, way) == codeword_of(cfg, clean, way)
        clean = word
    bench.finish()


@cocotb.test()
async def test_ecc_injection(dut):
    """An armed flip lands once, in the codeword of the next request's own way, and nowhere else."""
    bench = Bench(dut, seed=17)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    cfg = bench.cfg
    set_index, other = 10 % cfg.sets, 11 % cfg.sets
    sub, row = set_index & 1, set_index >> 1
    for tag in range(3):
        await bench.tick(request=dict(core=tag, opcode=REQ_READ_SHARED, id=0,
                                      line=cfg.line(tag, set_index)))
    await bench.drain()
    mask = (1 << 3) | (1 << (cfg.codeword_w - 1))
    dut.reg_pipe_inj_mask.value = mask
    bench.inj_arm = True
    await bench.tick()
    # a release and a parked request first: neither takes the flip
    await bench.tick(release=dict(core=0, opcode=1, id=0, line=cfg.line(0, set_index)))
    bench.hazard_rate = 1.0
    await bench.tick(request=dict(core=3, opcode=REQ_READ_SHARED, id=1,
                                  line=cfg.line(2, set_index)))
    await bench.drain()
    bench.hazard_rate = 0.0
    assert bench.s4_results[-1]["update"]["park"] and not bench.inj_done
    await bench.tick(request=dict(core=3, opcode=REQ_READ_UNIQUE, id=2, line=cfg.line(1, set_index)))
    await bench.drain()
    await bench.tick(request=dict(core=2, opcode=REQ_READ_SHARED, id=3, line=cfg.line(5, other)))
    await bench.drain()
    assert len(bench.inj_done) == 1, bench.inj_done
    done_cycle, done_result = bench.inj_done[0]
    assert done_result["op"]["kind"] == OP_REQ and done_result["op"]["id"] == 2, done_result
    flipped_way = None
    after = tag_row_read(dut, cfg, sub, row)
    state = bench.model.state(set_index)
    for way in range(WAYS):
        want = secded_encode(state.ways[way].pack(cfg), cfg.entry_w) if state.ways[way].valid else 0
        got = codeword_of(cfg, after, way)
        if got != want:
            assert got == want ^ mask and flipped_way is None, f"way {way}: {got:#x} {want:#x}"
            flipped_way = way
    assert flipped_way == done_result["way"], (flipped_way, done_result)
    assert not bench.ecc_events, bench.ecc_events

    # the next read of the set finds it
    bench.model.state(set_index).ways[flipped_way] = Entry()
    await bench.tick(release=dict(core=3, opcode=1, id=1, line=cfg.line(40, set_index)))
    await bench.drain()
    assert len(bench.ecc_events) == 1 and bench.ecc_events[0]["cls"] == ERR_ECC_UNCORRECTED
    assert bench.ecc_events[0]["way"] == flipped_way, bench.ecc_events
    bench.finish()


@cocotb.test()
async def test_sweep_scopes(dut):
    """Sweep passes over full sets for every scope kind, with revisits until nothing is left."""
    bench = Bench(dut, seed=18)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    bench.swp_bi_rate = 0.6
    await bench.start()
    cfg = bench.cfg
    sets = pick_sets(cfg, 4)
    tags = list(range(20))
    await bench.random_traffic(600, sets=sets, tags=tags, rel_rate=0.1, domain_changes=False)
    scopes = [dict(cores=0b11), dict(clean_only=1, cores=0b101),
              dict(by_range=1, base=cfg.line(3, 0) >> 6, limit=(cfg.line(12, 0) >> 6)),
              dict(clean_only=1, by_range=1, base=0, limit=(1 << 28) - 1)]
    for scope in scopes:
        await bench.quiet_sweep()
        bench.set_scope(**scope)
        pending = list(sets)
        rounds = 0
        while pending and rounds < 60:
            rounds += 1
            reports = len(bench.done_reports)
            for set_index in pending:
                await bench.tick(passes={set_index & 1: set_index >> 1})
                while bench.passes[set_index & 1] is not None:
                    await bench.tick()
            await bench.drain()
            pending = [r["set"] for r in bench.done_reports[reports:] if r["revisit"]]
        assert not pending, f"scope {scope}: sets {pending} still need passes"
        full = dict(clean_only=0, by_range=0, base=0, limit=0, cores=0)
        full.update(scope)
        for set_index in sets:
            ways = bench.model.state(set_index).ways
            assert not any(bench.model.in_scope(full, set_index, e) for e in ways), (scope, set_index)
    assert bench.counts["sweep_bi"] > 20 and bench.counts["revisit"] > 5, bench.counts
    bench.finish()


@cocotb.test()
async def test_bypass_pieces(dut):
    """Bypass pieces take entries, park on a hazard, read memory from S3 and leave the filter alone."""
    bench = Bench(dut, seed=19)
    bench.hazard_rate = 0.2
    await bench.start()
    cfg = bench.cfg
    sets = pick_sets(cfg, 3)
    await bench.random_traffic(1500, sets=sets, tags=list(range(10)), byp_rate=0.4, rel_rate=0.2)
    assert bench.counts["byp"] > 200, bench.counts
    bench.finish()


@cocotb.test()
async def test_full_set_replacement(dut):
    """A set whose ways all have sharers evicts from the older half, never the line just filled."""
    bench = Bench(dut, seed=7)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    for tag in range(WAYS):
        for core in range(1 + tag % 3):
            await bench.tick(request=dict(core=core % cfg.cores, opcode=REQ_READ_SHARED, id=0,
                                          line=cfg.line(tag, 6 % cfg.sets)))
    for tag in range(WAYS, WAYS + 30):
        await bench.tick(request=dict(core=tag % cfg.cores, opcode=REQ_READ_UNIQUE, id=1,
                                      line=cfg.line(tag, 6 % cfg.sets)))
        await bench.tick(bi_avail=bench.rng.random() < 0.7)
    await bench.drain()
    assert bench.counts["evict"] > 10
    bench.finish()


@cocotb.test()
async def test_ecc_every_bit(dut):
    """A single flipped bit anywhere in a codeword is corrected, logged with its syndrome and scrubbed."""
    bench = Bench(dut, seed=8)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    cfg = bench.cfg
    set_index = 5 % cfg.sets
    sub, row, way = set_index & 1, set_index >> 1, 3
    for tag in range(way + 1):
        await bench.tick(request=dict(core=tag % cfg.cores, opcode=REQ_READ_UNIQUE, id=0,
                                      line=cfg.line(tag, set_index)))
    await bench.drain()
    clean = tag_row_read(dut, cfg, sub, row)
    for bit in range(cfg.codeword_w):
        flipped = clean ^ (1 << (way * cfg.codeword_w + bit))
        tag_row_write(dut, cfg, sub, row, flipped)
        codeword = codeword_of(cfg, flipped, way)
        _, status, syndrome = secded_check(codeword, cfg.entry_w)
        assert status == "corrected"
        events = len(bench.ecc_events)
        await bench.tick(release=dict(core=0, opcode=1, id=bit % 4, line=cfg.line(77, set_index)))
        await bench.drain()
        assert len(bench.ecc_events) == events + 1, f"bit {bit}: {bench.ecc_events[events:]}"
        event = bench.ecc_events[-1]
        assert event["cls"] == ERR_ECC_CORRECTED and event["way"] == way, f"bit {bit}: {event}"
        assert event["syndrome"] == syndrome, f"bit {bit}: {event}"
        assert tag_row_read(dut, cfg, sub, row) == clean, f"bit {bit} not scrubbed"
    bench.finish()


@cocotb.test()
async def test_lane_capacity(dut):
    """Releases at 0.45 per cycle beside a request offered every cycle, random sets and sub-arrays."""
    bench = Bench(dut, seed=20)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    await bench.start()
    cfg = bench.cfg
    sets = pick_sets(cfg, 16)
    cycles = 3000
    for _ in range(cycles):
        request = dict(core=bench.rng.randrange(cfg.cores), opcode=REQ_READ_SHARED, id=0,
                       line=bench.random_line(sets, list(range(64))))
        release = bench.random_release(sets, list(range(64))) if bench.rng.random() < 0.45 else None
        await bench.tick(request=request, release=release)
    await bench.drain()
    requests, releases = bench.counts["req"] / cycles, bench.counts["rel"] / cycles
    bench.dut._log.info(f"requests {requests:.3f} and releases {releases:.3f} per cycle")
    assert requests >= 0.7 and releases >= 0.4, (requests, releases)
    bench.finish()


# LLC TAGS
def ram_row_read(ram, width, row):
    if hasattr(ram, "g_macro"):
        word, cols = 0, (width + 63) // 64
        for col in reversed(range(cols)):
            macro = ram.g_macro.g_row[row >> 7].g_col[col].u_macro
            word = (word << 64) | int(macro.mem_q[row & 127].value)
        return word & ((1 << width) - 1)
    return int(ram.g_flops.mem_q[row].value)


def ram_row_write(ram, width, row, word):
    if hasattr(ram, "g_macro"):
        for col in range((width + 63) // 64):
            macro = ram.g_macro.g_row[row >> 7].g_col[col].u_macro
            macro.mem_q[row & 127].value = (word >> (64 * col)) & ((1 << 64) - 1)
    else:
        ram.g_flops.mem_q[row].value = word


def llc_array(dut, sub):
    return dut.g_llc_tags[sub].u_llc_tag_array


def llc_row_read(dut, cfg, sub, row):
    return ram_row_read(llc_array(dut, sub).u_tag_ram, LLC_WAYS * cfg.llc_codeword_w, row)


def llc_row_write(dut, cfg, sub, row, word):
    ram_row_write(llc_array(dut, sub).u_tag_ram, LLC_WAYS * cfg.llc_codeword_w, row, word)


def llc_plru_read(dut, sub, row):
    return ram_row_read(llc_array(dut, sub).u_plru_ram, 7, row)


def llc_plru_write(dut, sub, row, plru):
    ram_row_write(llc_array(dut, sub).u_plru_ram, 7, row, plru)


def llc_codeword(cfg, entry):
    return secded_encode(entry.pack(cfg), cfg.llc_entry_w)


def llc_codeword_of(cfg, word, way):
    return (word >> (way * cfg.llc_codeword_w)) & ((1 << cfg.llc_codeword_w) - 1)


def llc_ways(bench, count):
    """Random distinct lines for the first count ways, the rest invalid."""
    tags = bench.rng.sample(range(1 << bench.cfg.tag_w), count)
    ways = [LlcEntry(True, bool(bench.rng.randrange(2)), tag) for tag in tags]
    return ways + [LlcEntry()] * (LLC_WAYS - count)


def llc_preload(bench, set_index, ways, plru, flips=None):
    """Writes a set's LLC row through the back door, with the given bits flipped per way. Returns
    the codewords as written."""
    cfg = bench.cfg
    sub, row = set_index & 1, set_index >> 1
    codewords = [llc_codeword(cfg, entry) ^ (flips or {}).get(way, 0)
                 for way, entry in enumerate(ways)]
    word = 0
    for codeword in reversed(codewords):
        word = (word << cfg.llc_codeword_w) | codeword
    llc_row_write(bench.dut, cfg, sub, row, word)
    llc_plru_write(bench.dut, sub, row, plru)
    return codewords


@cocotb.test()
async def test_llc_init_invalid(dut):
    """The init walk leaves every LLC tag invalid and every LLC pLRU clear, whatever the RAMs
    held."""
    bench = Bench(dut, seed=40)
    cfg = bench.cfg
    width = LLC_WAYS * cfg.llc_codeword_w

    def scramble():
        for sub in range(2):
            for row in range(cfg.rows):
                llc_row_write(dut, cfg, sub, row, bench.rng.getrandbits(width))
                llc_plru_write(dut, sub, row, bench.rng.getrandbits(7))

    await bench.start(during_reset=scramble)
    await bench.drain(2)
    for sub in range(2):
        for row in range(cfg.rows):
            assert llc_row_read(dut, cfg, sub, row) == 0, (sub, row)
            assert llc_plru_read(dut, sub, row) == 0, (sub, row)

    # every kind of lookup then finds empty sets with good check bits
    bench.llc_check = True
    tags = list(range(12))
    await bench.random_traffic(800, sets=pick_sets(cfg, 6), tags=tags, pass_rate=0.2,
                               byp_rate=0.2)
    assert bench.counts["pass"] and bench.counts["byp"], bench.counts
    bench.finish()


@cocotb.test()
async def test_llc_tag_corrected(dut):
    """Single-bit LLC tag errors are corrected, scrubbed and reported by requests, releases in the
    second lane and bypass pieces, with the count and the lowest way."""
    bench = Bench(dut, seed=41)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    await bench.drain(2)  # the last init row is still to be written
    cfg = bench.cfg
    cores = cfg.cores
    bench.llc_check = True
    set_index, other = 6 % cfg.sets, 7 % cfg.sets
    sub, row = set_index & 1, set_index >> 1
    ways = llc_ways(bench, 7)
    plru = 0x5a
    bench.llc_expect[set_index] = (ways, plru)

    cases = [
        ("request", {2: 1 << 4, 5: 1 << (cfg.llc_entry_w + 2)}, 0),
        ("release", {6: 1 << (cfg.llc_entry_w - 1)}, 2),
        ("piece", {0: 1 << (cfg.llc_codeword_w - 1), 3: 1}, 0),
    ]
    for kind, flips, index in cases:
        clean = [llc_codeword(cfg, entry) for entry in ways]
        flipped = llc_preload(bench, set_index, ways, plru, flips)
        filter_before = tag_row_read(dut, cfg, sub, row)
        first = len(bench.llc_events)
        if kind == "request":
            await bench.tick(request=dict(core=1, opcode=REQ_READ_SHARED, id=0,
                                          line=cfg.line(200, set_index)))
        elif kind == "release":
            await bench.tick(request=dict(core=2 % cores, opcode=REQ_READ_SHARED, id=1,
                                          line=cfg.line(201, other)),
                             release=dict(core=3 % cores, opcode=1, id=0,
                                          line=cfg.line(202, set_index)))
        else:
            await bench.tick(request=dict(byp=1, byp_write=0, piece=3, core=0, opcode=0, id=0,
                                          line=cfg.line(203, set_index)))
        await bench.drain()
        events = bench.llc_events[first:]
        lowest = min(flips)
        want = dict(index=index, cls=0, count=len(flips), bank=0, way=lowest, word=0,
                    line=cfg.line(ways[lowest].tag, set_index),
                    syndrome=secded_check(flipped[lowest], cfg.llc_entry_w)[2])
        assert len(events) == 1, (kind, events)
        assert {k: events[0][k] for k in want} == want, (kind, events[0], want)
        word = llc_row_read(dut, cfg, sub, row)
        assert [llc_codeword_of(cfg, word, w) for w in range(LLC_WAYS)] == clean, kind
        assert llc_plru_read(dut, sub, row) == plru, kind
        if kind == "piece":
            assert tag_row_read(dut, cfg, sub, row) == filter_before

    # an LLC and a filter error of one lookup are reported in the same cycle
    llc_preload(bench, set_index, ways, plru, {1: 1 << 9})
    tag_row_write(dut, cfg, sub, row, tag_row_read(dut, cfg, sub, row) ^ (1 << 3))
    first_llc, first_filter = len(bench.llc_events), len(bench.ecc_events)
    await bench.tick(request=dict(core=4 % cores, opcode=REQ_READ_SHARED, id=2,
                                  line=cfg.line(204, set_index)))
    await bench.drain()
    llc_events, filter_events = bench.llc_events[first_llc:], bench.ecc_events[first_filter:]
    assert len(llc_events) == 1 and len(filter_events) == 1, (llc_events, filter_events)
    assert llc_events[0]["cycle"] == filter_events[0]["cycle"], (llc_events, filter_events)
    bench.finish()


@cocotb.test()
async def test_llc_tag_uncorrectable(dut):
    """Double-bit LLC tag errors drop their ways, which the lookup writes invalid. A parked lookup
    reports and writes nothing. A sweep pass reports in the second lane."""
    bench = Bench(dut, seed=42)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    await bench.drain(2)  # the last init row is still to be written
    cfg = bench.cfg
    cores = cfg.cores
    bench.llc_check = True
    set_index = 12 % cfg.sets
    sub, row = set_index & 1, set_index >> 1
    ways = llc_ways(bench, 8)
    plru = 0x33
    clean = llc_preload(bench, set_index, ways, plru)
    flips = {1: 3 << 5, 4: 1 << 7, 6: (1 << 2) | (1 << (cfg.llc_entry_w + 1))}
    flipped = llc_preload(bench, set_index, ways, plru, flips)
    kept = [LlcEntry() if way in (1, 6) else entry for way, entry in enumerate(ways)]
    bench.llc_expect[set_index] = (kept, plru)
    line = cfg.line(300, set_index)

    # parked: the lookup sees the dropped ways but changes and reports nothing
    bench.hazard_rate = 1.0
    await bench.tick(request=dict(core=1, opcode=REQ_READ_SHARED, id=0, line=line))
    await bench.drain()
    bench.hazard_rate = 0.0
    assert bench.s4_results[-1]["update"]["park"]
    assert not bench.llc_events, bench.llc_events
    word = llc_row_read(dut, cfg, sub, row)
    assert [llc_codeword_of(cfg, word, w) for w in range(LLC_WAYS)] == flipped

    # the replay stands: one report of each kind in the same cycle
    await bench.tick(replay=bench.parked[0])
    await bench.drain()
    events = sorted(bench.llc_events, key=lambda e: e["index"])
    assert [e["index"] for e in events] == [0, 1], events
    corrected, uncorrected = events
    assert corrected["cycle"] == uncorrected["cycle"], events
    assert (corrected["cls"], corrected["count"], corrected["way"]) == (0, 1, 4), corrected
    assert corrected["line"] == cfg.line(ways[4].tag, set_index), corrected
    assert corrected["syndrome"] == secded_check(flipped[4], cfg.llc_entry_w)[2], corrected
    assert (uncorrected["cls"], uncorrected["count"], uncorrected["way"]) == (1, 2, 1), uncorrected
    assert uncorrected["line"] & ((1 << (cfg.set_w + 1)) - 1) == set_index << 1, uncorrected
    assert uncorrected["syndrome"] == secded_check(flipped[1], cfg.llc_entry_w)[2], uncorrected
    word = llc_row_read(dut, cfg, sub, row)
    want = [0 if way in (1, 6) else clean[way] for way in range(LLC_WAYS)]
    assert [llc_codeword_of(cfg, word, w) for w in range(LLC_WAYS)] == want

    # the set now reads clean
    await bench.tick(release=dict(core=2 % cores, opcode=0, id=0, line=line))
    await bench.drain()
    assert len(bench.llc_events) == 2, bench.llc_events

    # a sweep pass drops a way in the second lane
    llc_preload(bench, set_index, kept, plru, {0: 5})
    bench.llc_expect[set_index] = ([LlcEntry()] + kept[1:], plru)
    bench.set_scope(cores=0)
    await bench.tick(passes={sub: row})
    await bench.drain()
    event = bench.llc_events[-1]
    assert len(bench.llc_events) == 3, bench.llc_events
    assert (event["index"], event["cls"], event["count"], event["way"]) == (3, 1, 1, 0), event
    assert llc_codeword_of(cfg, llc_row_read(dut, cfg, sub, row), 0) == 0
    bench.finish()


@cocotb.test()
async def test_llc_forwarding(dut):
    """Back-to-back lookups of one set in either lane take the LLC state of the ops ahead. A tag
    that goes bad after the first read stays valid for the three ops behind it, which report
    nothing, and is dropped by the first lookup that reads it from the RAM."""
    bench = Bench(dut, seed=43)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    await bench.drain(2)  # the last init row is still to be written
    cfg = bench.cfg
    cores = cfg.cores
    bench.llc_check = True
    set_index, other = 16 % cfg.sets, 17 % cfg.sets
    sub, row = set_index & 1, set_index >> 1
    ways = llc_ways(bench, 6)
    codewords = llc_preload(bench, set_index, ways, 0x41)
    bench.llc_expect[set_index] = (ways, 0x41)
    other_ways = llc_ways(bench, 8)
    llc_preload(bench, other, other_ways, 0x17)
    bench.llc_expect[other] = (other_ways, 0x17)

    def line(tag, index=set_index):
        return cfg.line(tag, index)

    await bench.tick(request=dict(core=0, opcode=REQ_READ_SHARED, id=0, line=line(400)))
    await bench.tick(request=dict(core=1, opcode=REQ_READ_SHARED, id=0, line=line(401, other)),
                     release=dict(core=2 % cores, opcode=1, id=0, line=line(402)))
    # the first lookup has read the row: way 3 goes bad under the two ops behind it
    bad = codewords[3] ^ (3 << 8)
    word = llc_row_read(dut, cfg, sub, row) ^ ((codewords[3] ^ bad) << (3 * cfg.llc_codeword_w))
    llc_row_write(dut, cfg, sub, row, word)
    await bench.tick(request=dict(core=3 % cores, opcode=REQ_READ_SHARED, id=0, line=line(403)))
    await bench.tick(request=dict(core=4 % cores, opcode=REQ_READ_SHARED, id=0,
                                  line=line(404, other)),
                     release=dict(core=5 % cores, opcode=1, id=0, line=line(405)))
    await bench.drain(3)
    assert bench.counts["rel2"] == 2, bench.counts
    assert not bench.llc_events, bench.llc_events
    assert llc_codeword_of(cfg, llc_row_read(dut, cfg, sub, row), 3) == bad

    dropped = list(ways)
    dropped[3] = LlcEntry()
    bench.llc_expect[set_index] = (dropped, 0x41)
    await bench.tick(request=dict(core=6 % cores, opcode=REQ_READ_SHARED, id=0, line=line(406)))
    await bench.tick(request=dict(core=7 % cores, opcode=REQ_READ_SHARED, id=0, line=line(407)))
    await bench.drain()
    assert len(bench.llc_events) == 1, bench.llc_events
    event = bench.llc_events[0]
    assert (event["index"], event["cls"], event["count"], event["way"]) == (1, 1, 1, 3), event
    assert llc_codeword_of(cfg, llc_row_read(dut, cfg, sub, row), 3) == 0

    # random same-set traffic of every kind, parks and pieces included, on preloaded sets
    sets = pick_sets(cfg, 4)
    for index in sets:
        contents = llc_ways(bench, bench.rng.randrange(LLC_WAYS + 1))
        plru = bench.rng.getrandbits(7)
        llc_preload(bench, index, contents, plru)
        bench.llc_expect[index] = (contents, plru)
    bench.hazard_rate = 0.15
    await bench.random_traffic(1500, sets=sets, tags=list(range(16)), pass_rate=0.15,
                               byp_rate=0.2)
    assert len(bench.llc_events) == 1, bench.llc_events
    assert bench.counts["park"] and bench.counts["byp"] and bench.counts["pass"], bench.counts
    bench.finish()


@cocotb.test()
async def test_llc_piece_forwards_llc_only(dut):
    """A piece checks and forwards the LLC ways alone. A request one to three cycles behind it takes
    the piece's LLC state, so it does not report the LLC error again, and still finds the filter
    error that the piece left unchecked."""
    bench = Bench(dut, seed=44)
    bench.hazard_rate = 0.0
    bench.ecc_expected = True
    await bench.start()
    await bench.drain(2)  # the last init row is still to be written
    cfg = bench.cfg
    cores = cfg.cores
    bench.llc_check = True
    set_index = 20 % cfg.sets
    sub, row = set_index & 1, set_index >> 1
    await bench.tick(request=dict(core=1, opcode=REQ_READ_SHARED, id=0,
                                  line=cfg.line(500, set_index)))
    await bench.drain()
    ways = llc_ways(bench, 5)
    llc_preload(bench, set_index, ways, 0x09, {2: 1 << 6})
    bench.llc_expect[set_index] = (ways, 0x09)
    filter_word = tag_row_read(dut, cfg, sub, row)
    tag_row_write(dut, cfg, sub, row, filter_word ^ (1 << 5))

    for distance in (1, 2, 3):
        first_llc, first_filter = len(bench.llc_events), len(bench.ecc_events)
        await bench.tick(request=dict(byp=1, byp_write=1, piece=distance, core=0, opcode=0, id=0,
                                      line=cfg.line(501, set_index)))
        await bench.drain(distance - 1)
        await bench.tick(request=dict(core=2 % cores, opcode=REQ_READ_SHARED, id=distance,
                                      line=cfg.line(502 + distance, set_index)))
        await bench.drain()
        llc_events = bench.llc_events[first_llc:]
        filter_events = bench.ecc_events[first_filter:]
        assert [e["index"] for e in llc_events] == [0], (distance, llc_events)
        assert llc_events[0]["way"] == 2, llc_events
        assert [e["index"] for e in filter_events] == [0], (distance, filter_events)
        assert filter_events[0]["cycle"] == llc_events[0]["cycle"] + distance, filter_events
        # the error stays put for the next round
        llc_preload(bench, set_index, ways, 0x09, {2: 1 << 6})
        tag_row_write(dut, cfg, sub, row, filter_word ^ (1 << 5))
    bench.finish()


# LLC DECISIONS
async def llc_maintenance(bench, sets, clean_only, base, limit):
    """Passes over the given sets with an LLC maintenance scope until no pass asks for a revisit."""
    await bench.quiet_sweep()
    bench.set_scope(llc=1, by_range=1, clean_only=clean_only, base=base, limit=limit)
    pending = list(sets)
    for _ in range(40):
        if not pending:
            break
        first = len(bench.done_reports)
        for set_index in pending:
            await bench.tick(passes={set_index & 1: set_index >> 1})
            await bench.tick()
        await bench.drain()
        pending = [done["set"] for done in bench.done_reports[first:] if done["revisit"]]
    assert not pending, f"sets {pending} still ask for a revisit"
    await bench.quiet_sweep()
    bench.set_scope()


def llc_held(bench, set_index, in_range=None):
    ways, _ = bench.llc_sets.get(set_index, ([], 0))
    return [way for way in ways if way.valid and (in_range is None or in_range(way))]


@cocotb.test()
async def test_llc_decisions(dut):
    """Random requests, pieces and releases with the slice allocating, writeback slots offered at
    random and every S3 and S4 LLC output checked against the outcome tables, then an LLC clean
    and an LLC clean-invalidate over part of the sets."""
    bench = Bench(dut, seed=50)
    bench.llc_on = True
    bench.wb_free_rate = 0.7
    await bench.start()
    cfg = bench.cfg
    sets = pick_sets(cfg, 3)
    tags = list(range(20))
    await bench.random_traffic(3000, sets=sets, tags=tags, byp_rate=0.15, domain_changes=False)
    counts = dict(bench.llc_counts)
    dut._log.info(f"LLC {counts}")
    for name in ("hit", "miss", "dirty_evict", "take", "join", "hold", "push"):
        assert counts[name], counts

    # clean half the pages, then clean-invalidate all of them
    pages = sorted({cfg.line(tag, 0) >> 6 for tag in tags})
    middle = pages[len(pages) // 2]
    bench.wb_free_rate = 0.5

    def page_of(set_index):
        return lambda way: (cfg.line(way.tag, set_index) >> 6)

    await llc_maintenance(bench, sets, clean_only=1, base=pages[0], limit=middle)
    for set_index in sets:
        page = page_of(set_index)
        assert not [w for w in llc_held(bench, set_index) if page(w) <= middle and w.dirty]
    await llc_maintenance(bench, sets, clean_only=0, base=pages[0], limit=pages[-1])
    for set_index in sets:
        assert not llc_held(bench, set_index), (set_index, llc_held(bench, set_index))
    assert bench.llc_counts["take"] > counts["take"], bench.llc_counts
    bench.finish()


@cocotb.test()
async def test_llc_pool_admission(dut):
    """Stage A admits an op onto a sub-array only while its data pool has room for what the op's S4
    may push. Evicts and filter sweep passes need no room."""
    bench = Bench(dut, seed=51)
    bench.hazard_rate = 0.0
    await bench.start()
    cfg = bench.cfg
    even, odd = 4 % cfg.sets, 5 % cfg.sets
    bench.pool_ready = 0b10  # the even pool is full

    async def offered(**offer):
        await bench.tick(**offer)
        return bench.accepted.get(bench.cycle - 1, [])

    taken = await offered(request=dict(core=1, opcode=REQ_READ_SHARED, id=0,
                                       line=cfg.line(300, even)))
    assert not taken, taken
    taken = await offered(release=dict(core=2, opcode=0, id=0, line=cfg.line(301, even)))
    assert not taken, taken
    bench.release = None
    taken = await offered(release=dict(core=2, opcode=1, id=0, line=cfg.line(302, even)))
    assert [op["opcode"] for _, op in taken] == [1], taken
    taken = await offered(request=dict(core=1, opcode=REQ_READ_SHARED, id=1,
                                       line=cfg.line(303, odd)))
    assert [op["line"] for _, op in taken] == [cfg.line(303, odd)], taken
    taken = await offered(passes={0: even >> 1})
    assert [op["kind"] for _, op in taken] == [OP_SWP], taken
    await bench.drain()
    bench.set_scope(llc=1, by_range=1, base=0, limit=0)
    taken = await offered(passes={0: even >> 1})
    assert not taken, taken
    bench.pool_ready = 0b11
    taken = await offered()
    assert [op["kind"] for _, op in taken] == [OP_SWP], taken
    await bench.drain()
    assert not bench.errors, bench.errors[:3]


@cocotb.test()
async def test_llc_pass_waits_for_pool(dut):
    """An LLC maintenance pass held behind requests on its own sub-array reaches the wait limit in
    the cycle that the sub-array's data pool fills. It waits while the pool has no room and is taken
    in the first cycle with room, ahead of the request there. Then requests held on the even
    sub-array, releases and LLC passes, some urgent, with each pool stalling at random."""
    bench = Bench(dut, seed=53)
    bench.hazard_rate = 0.0
    bench.bi_rate = 1.0
    bench.llc_on = True
    bench.wb_free_rate = 0.7
    await bench.start()
    cfg = bench.cfg
    sets = pick_sets(cfg, 8)
    tags = list(range(12))
    bench.set_scope(llc=1, by_range=1, base=0, limit=(1 << 28) - 1)

    def on_subarray(sub):
        return [s for s in sets if s & 1 == sub]

    def request(sub):
        return dict(core=bench.rng.randrange(cfg.cores), opcode=REQ_READ_SHARED,
                    id=bench.rng.randrange(16),
                    line=cfg.line(bench.rng.choice(tags), bench.rng.choice(on_subarray(sub))))

    # the pool fills as the pass reaches the limit
    for sub in range(2):
        for stall in (1, 2, 5):
            first = len(bench.pass_waits)
            row = bench.rng.choice(on_subarray(sub)) >> 1
            for n in range(PASS_WAIT_MAX):
                await bench.tick(request=request(sub), passes={sub: row} if n == 0 else None)
                assert bench.passes[sub] is not None, f"pass taken beside traffic on sub-array {sub}"
            bench.pool_ready = 0b11 & ~(1 << sub)
            for _ in range(stall):
                await bench.tick(request=request(sub))
                taken = bench.accepted.get(bench.cycle - 1, [])
                assert not taken and bench.passes[sub] is not None, (stall, taken)
            bench.pool_ready = 0b11
            await bench.tick(request=request(sub))
            lanes = dict(bench.accepted.get(bench.cycle - 1, []))
            assert list(lanes) == [SECOND] and lanes[SECOND]["kind"] == OP_SWP, (stall, lanes)
            assert subarray(lanes[SECOND]["line"]) == sub, (stall, lanes)
            assert bench.pass_waits[first:] == [PASS_WAIT_MAX], (stall, bench.pass_waits[first:])
            await bench.drain()

    # random pool stalls
    bench.hazard_rate = 0.05
    stalls = [0, 0]
    withheld = 0
    since = None
    held_long = 0  # passes that waited past the limit in all, the pool holding them back
    for n in range(3000):
        for sub in range(2):
            if stalls[sub]:
                stalls[sub] -= 1
            elif bench.rng.random() < (0.12, 0.05)[sub]:
                stalls[sub] = bench.rng.randrange(1, 10)
        bench.pool_ready = sum(1 << sub for sub in range(2) if not stalls[sub])
        withheld += any(bench.passes[sub] is not None and stalls[sub] for sub in range(2))
        replay = None
        if bench.parked and bench.rng.random() < 0.4:
            replay = bench.rng.choice(bench.parked)
        passes = {sub: bench.rng.choice(on_subarray(sub)) >> 1 for sub in range(2)
                  if bench.rng.random() < (0.5, 0.2)[sub]}
        if since is None and (passes or any(row is not None for row in bench.passes)):
            since = bench.cycle
        taken = len(bench.pass_waits)
        await bench.tick(request=request(0) if bench.rng.random() < 0.9 else None,
                         release=bench.random_release(sets, tags) if bench.rng.random() < 0.3 else None,
                         replay=replay, passes=passes,
                         urgent=[sub for sub in range(2) if bench.rng.random() < 0.05])
        if len(bench.pass_waits) > taken:
            held_long += bench.cycle - 1 - since > PASS_WAIT_MAX
            since = None
    bench.pool_ready = 0b11
    await bench.quiet_sweep()
    dut._log.info(f"{withheld} cycles with a pass withheld, {held_long} passes held past the limit, "
                  f"pass waits {sorted(set(bench.pass_waits))}, LLC {bench.llc_counts}")
    assert withheld > 300 and held_long > 20, (withheld, held_long)
    assert bench.counts["rel"] > 500 and bench.counts["park"] > 20, bench.counts
    bench.finish()
