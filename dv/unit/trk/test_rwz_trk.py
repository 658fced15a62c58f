import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from trk_model import (
    CONFIGS, JOIN_MERGE, JOIN_READ, JOIN_WRITE, LLC_OP_FILL, LLC_OP_HIT_READ, LLC_OP_MERGE,
    LLC_OP_WRITE, OP_BYP, OP_REL, OP_REQ, OP_SWP, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S,
    SWEEP_BI_MAX, TrackerModel, layouts, pack, page_of, unpack,
)

REQ_CLEAN_UNIQUE = 2
RANGE_W = 57


def sub_array(line):
    return (line >> 1) & 1


class Bench:
    def __init__(self, dut, cfg, seed, lines, requests, release_rate, victim_rate, piece_rate=0.0,
                 release2_rate=0.0, sweep_rate=0.0, sweep_bi_rate=0.0, range_period=0,
                 sweep_snoop_delay=(2, 30), llc_rate=0.0, llc_delay=(2, 16)):
        self.dut = dut
        self.cfg = cfg
        self.layout = layouts(cfg)
        self.layout["update_names"] = [name for name, _ in self.layout["update"]]
        self.rng = random.Random(seed)
        self.model = TrackerModel(cfg)
        self.lines = lines
        self.to_send = requests
        self.release_rate = release_rate
        self.victim_rate = victim_rate
        self.piece_rate = piece_rate
        self.release2_rate = release2_rate
        self.sweep_rate = sweep_rate
        self.sweep_bi_rate = sweep_bi_rate
        self.range_period = range_period
        self.sweep_snoop_delay = sweep_snoop_delay
        self.llc_rate = llc_rate
        self.llc_delay = llc_delay
        self.llc_rd_queue = []  # (cycle, sub-array, done fields)
        self.llc_wr_queue = []
        self.kept_queue = []  # (cycle, index, entry, slot)
        self.freed_pins = []  # (cycle, set, way) of pins that ended lately
        self.cycle = 0
        self.stages = {"s1": None, "s2": None, "s3": None, "s4": None}
        self.stages2 = {"s1": None, "s2": None, "s3": None, "s4": None}
        self.chosen = None
        self.chosen2 = None
        self.decided = None
        self.decided2 = None
        self.snoop_queue = []
        self.memory_queue = []
        self.router_queue = []
        self.write_queue = []
        self.snoop_clean = {i: True for i in range(cfg.entries)}
        self.force_alloc = False
        self.sweep_phase = "idle"
        self.sweep_timer = 20
        self.sweep_active = False
        self.active_cycles = 0  # cycles since the active flag last rose
        self.last_active = False
        self.replay_ready = 1
        self.core_ready = 0
        self.last_core_ready = 0
        self.offer_open = False
        self.ranges = [{"valid": 0, "base": 0, "limit": 0}, {"valid": 0, "base": 0, "limit": 0}]
        self.range_changed = 0
        self.expect_prev = None
        self.status_trace = []
        self.count = dict.fromkeys(
            ["parks", "bi_parks", "replays", "births", "bi_blocked", "deferred_reads",
             "releases", "releases2", "relseen2", "release_misses", "responses", "read_errors",
             "hazards", "hazards_from_birth_ahead", "pieces", "piece_writes", "sweep_passes",
             "sweep_births", "sweep_blocked", "sweep_full", "sweep_avail", "range_busy",
             "range_checks", "late_frees", "sweeps", "kept_at_start", "bi_behind_sweep",
             "pin_checks", "pinned_seen", "hit_reads", "fills", "owner_hits", "bi_pins",
             "piece_hits", "piece_merges", "join_cancel", "join_read", "join_write", "join_merge",
             "free_behind_later", "empty_bis"], 0)

    def get(self, name):
        return int(getattr(self.dut, name).value)

    def put(self, name, value):
        getattr(self.dut, name).value = value

    def rand_line(self, sub=None):
        pool = self.lines if sub is None else [x for x in self.lines if sub_array(x) == sub]
        return self.rng.choice(pool) if pool else None

    # PEERS
    def pop_due(self, queue):
        for item in sorted(queue, key=lambda x: x[0]):
            if item[0] <= self.cycle:
                queue.remove(item)
                return item
        return None

    def hold_snoop_done(self, entry):
        return False

    def sweep_in_flight(self):
        return any(op is not None and op["kind"] == OP_SWP for op in self.stages2.values())

    def sweep_issuing(self):
        return self.sweep_phase == "issuing" and self.to_send > 0

    def plan_sweep(self):
        # a sweep issues passes for a while, then stays active until its last pass leaves S4
        self.sweep_timer -= 1
        if self.sweep_rate == 0:
            return
        if self.sweep_phase == "idle" and self.sweep_timer <= 0:
            self.sweep_phase = "issuing"
            self.sweep_timer = self.rng.randrange(40, 400)
            self.count["sweeps"] += 1
        elif self.sweep_phase == "issuing" and self.sweep_timer <= 0:
            self.sweep_phase = "draining"
        elif self.sweep_phase == "draining" and not self.sweep_in_flight():
            self.sweep_phase = "idle"
            self.sweep_timer = self.rng.randrange(5, 150)

    def drive_inputs(self):
        self.plan_sweep()
        was_active = self.sweep_active
        self.sweep_active = self.sweep_issuing() or self.sweep_in_flight() or (
            self.sweep_phase == "draining")
        self.active_cycles = self.active_cycles + 1 if was_active and self.sweep_active else 0
        self.put("swp_trk_sweep_active", int(self.sweep_active))
        for lane, stages, suffix in ((0, self.stages, ""), (1, self.stages2, "2")):
            search = stages["s1"]
            # the second lane searches for its releases only
            valid = search is not None and (lane == 0 or search["kind"] == OP_REL)
            self.put(f"pipe_trk_search{suffix}_valid_s1", int(valid))
            if valid:
                self.put(f"pipe_trk_search{suffix}_s1", pack(self.layout["search"], search))
            update = stages["s4"]
            self.put(f"pipe_trk_update{suffix}_valid_s4", int(update is not None))
            if update is not None:
                self.put(f"pipe_trk_update{suffix}_s4", pack(self.layout["update"], update))

        self.snoop_done = None
        for item in sorted(self.snoop_queue, key=lambda x: x[0]):
            if item[0] <= self.cycle and not self.hold_snoop_done(item[1]):
                self.snoop_queue.remove(item)
                self.snoop_done = item
                break
        self.put("snp_trk_done_valid", int(self.snoop_done is not None))
        if self.snoop_done is not None:
            _, entry, data, dirty = self.snoop_done
            self.put("snp_trk_done", pack(self.layout["snp_done"],
                                          {"entry": entry, "data_in_slot": data, "dirty": dirty}))
        self.drive_llc()
        self.read_done = self.pop_due(self.memory_queue)
        self.put("mem_trk_rd_done_valid", int(self.read_done is not None))
        if self.read_done is not None:
            _, entry, err = self.read_done
            self.put("mem_trk_rd_done", pack(self.layout["mem_done"], {"entry": entry, "err": err}))
        self.write_done = self.pop_due(self.write_queue)
        self.put("mem_trk_byp_wr_done_valid", int(self.write_done is not None))
        if self.write_done is not None:
            self.put("mem_trk_byp_wr_done_entry", self.write_done[1])
        self.router_done = self.pop_due(self.router_queue)
        self.put("rtr_trk_done_valid", int(self.router_done is not None))
        if self.router_done is not None:
            self.put("rtr_trk_done_entry", self.router_done[1])

        self.core_ready = self.rng.getrandbits(self.cfg.cores)
        self.put("rtr_trk_core_ready", self.core_ready)
        self.put("rtr_trk_rsp_ready", int(self.rng.random() < 0.6))
        self.put("mem_trk_rd_ready", int(self.rng.random() < 0.5))

        if self.range_period and self.cycle % self.range_period == 1:
            self.new_ranges()
        word = (pack(self.layout["range"], self.ranges[1]) << RANGE_W) | pack(
            self.layout["range"], self.ranges[0])
        self.put("rcfg_trk_range", word)

    def drive_llc(self):
        self.llc_rd_done = []
        self.llc_wr_done = []
        # A hit read's line enters its line-data slot through the one slot-write port of the bank, which
        # the tracker sees with the read's done. A second hit read in the same cycle waits a cycle.
        slot_write = None
        for name, queue, seen in (("rd", self.llc_rd_queue, self.llc_rd_done),
                                  ("wr", self.llc_wr_queue, self.llc_wr_done)):
            valid = 0
            word = 0
            for sub in range(2):
                due = [x for x in queue if x[0] <= self.cycle and x[1] == sub]
                if due:
                    item = min(due, key=lambda x: x[0])
                    if item[2]["kind"] == LLC_OP_HIT_READ:
                        if slot_write is not None:
                            continue
                        slot_write = item[2]
                    queue.remove(item)
                    seen.append(item[2])
                    valid |= 1 << sub
                    word |= pack(self.layout["llc_done"], item[2]) << (sub * self.done_w)
            self.put(f"llc_trk_{name}_done_valid", valid)
            self.put(f"llc_trk_{name}_done", word)
        self.put("llc_trk_ldb_valid", int(slot_write is not None))
        self.put("llc_trk_ldb_entry", slot_write["entry"] if slot_write else 0)
        self.put("llc_trk_ldb_err", slot_write["err"] if slot_write else 0)
        self.kept_done = []
        valid = 0
        word = 0
        for index in range(2):
            due = [x for x in self.kept_queue if x[0] <= self.cycle and x[1] == index]
            if due:
                item = min(due, key=lambda x: x[0])
                self.kept_queue.remove(item)
                self.kept_done.append(item)
                valid |= 1 << index
                word |= pack(self.layout["kept"], {"entry": item[2], "slot": item[3]}) << (
                    index * self.kept_w)
        self.put("mem_trk_wb_kept_valid", valid)
        self.put("mem_trk_wb_kept", word)

    @property
    def done_w(self):
        return sum(width for _, width in self.layout["llc_done"])

    @property
    def kept_w(self):
        return sum(width for _, width in self.layout["kept"])

    def llc_done_later(self, queue, line, kind, entry, pool, err=0, delay=None):
        low, high = delay or self.llc_delay
        queue.append((self.cycle + self.rng.randrange(low, high), sub_array(line),
                      {"kind": kind, "pool": pool, "entry": entry, "slot": self.rng.randrange(64),
                       "line": self.rng.getrandbits(4), "err": err}))

    def bi_targets(self):
        # with the slice on, a few BIs have nothing to snoop and give their place back at once
        if self.llc_rate and self.rng.random() < 0.1:
            self.count["empty_bis"] += 1
            return 0
        return self.rng.randrange(1, 1 << self.cfg.cores)

    def llc_hit(self):
        return self.rng.random() < self.llc_rate

    def new_ranges(self):
        for r in range(2):
            line = self.rand_line()
            page = page_of(line)
            span = self.rng.choice([0, 0, 1, 4])
            self.ranges[r] = {"valid": int(self.rng.random() < 0.7),
                              "base": max(0, page - span),
                              "limit": min(page + span, (1 << 28) - 1)}
        self.range_changed = self.cycle

    # S3 OUTCOME OF THE EMULATED TRAFFIC LANE
    def need_victim(self, op):
        return self.rng.random() < self.victim_rate

    def victim_line(self, op):
        sub = sub_array(op["line"])
        # half of the victims are lines of ops still in flight behind this one, and a line with a
        # sweep BI may be chosen, as after a clean that leaves it in the filter
        behind = [self.stages[s]["line"] for s in ("s1", "s2") if self.stages[s] is not None]
        pool = behind if behind and self.rng.random() < 0.5 else self.lines
        victims = [line for line in pool
                   if line != op["line"] and sub_array(line) == sub
                   and not any(b.line == line for b in self.model.bis)
                   and not (self.stages["s4"] is not None and self.stages["s4"].get("bi_valid")
                            and self.stages["s4"]["bi_line"] == line)]
        return self.rng.choice(victims) if victims else None

    def decide_s3(self, hazard, bi_avail):
        op = self.stages["s3"]
        if op is None:
            return None
        update = {"kind": op["kind"], "entry": op["entry"], "line": op["line"]}
        if op["kind"] == OP_REL:
            update.update(rel_core=op["core"], rel_hit=int(self.rng.random() < 0.8))
            return update
        if hazard:
            update.update(park=1)
            return update
        if op["kind"] == OP_BYP:
            if self.llc_hit():
                # a read that hit is read from the way and sent on by the memory master, which
                # reports it as for R; a write that hit pins its way for the merge
                update.update(llc_hit=1, llc_way=self.rng.randrange(8))
                self.count["piece_hits"] += 1
                if op["byp_write"]:
                    update.update(llc_pin=1, llc_later=1)
                else:
                    update.update(llc_read_hit=1)
                    self.llc_done_later(self.llc_rd_queue, op["line"], LLC_OP_HIT_READ,
                                        op["entry"], 1, delay=(2, 6))
                    self.memory_queue.append((self.cycle + self.rng.randrange(7, 25), op["entry"], 0))
                return update
            read_s3 = int(not op["byp_write"] and self.rng.random() < 0.7)
            update.update(mem_read_s3=read_s3)
            if read_s3:
                self.memory_queue.append((self.cycle + self.rng.randrange(3, 25), op["entry"], 0))
            return update
        need_victim = self.need_victim(op)
        if need_victim and not bi_avail:
            update.update(park=1, park_for_bi=1)
            return update
        if op["opcode"] == REQ_CLEAN_UNIQUE and self.rng.random() < 0.5:
            rsp = RSP_COMP_E
        else:
            rsp = self.rng.choice([RSP_DATA_E, RSP_DATA_S])
        targets = self.rng.getrandbits(self.cfg.cores) if self.rng.random() < 0.5 else 0
        owner_snooped = int(targets != 0 and rsp != RSP_COMP_E and self.rng.random() < 0.5)
        need_data = int(rsp != RSP_COMP_E)
        update.update(
            rsp_opcode=rsp, need_data=need_data, mem_read_s3=int(need_data and not owner_snooped),
            owner_snooped=owner_snooped, owner=self.rng.randrange(self.cfg.cores),
            snp_opcode=self.rng.getrandbits(1), snp_targets=targets)
        fill_from = None
        if need_data and self.llc_hit():
            update.update(llc_hit=1, llc_way=self.rng.randrange(8))
            if owner_snooped:
                update.update(llc_pin=1, llc_later=1)
                self.count["owner_hits"] += 1
            else:
                update.update(llc_read_hit=1, mem_read_s3=0)
                self.count["hit_reads"] += 1
                self.llc_done_later(self.llc_rd_queue, op["line"], LLC_OP_HIT_READ, op["entry"],
                                    1, err=int(self.rng.random() < 0.1))
        elif need_data and not owner_snooped and self.llc_hit():
            # a miss that allocates fills its way once R is in
            update.update(llc_way=self.rng.randrange(8), llc_pin=1, llc_fill=1, llc_later=1)
            self.count["fills"] += 1
            fill_from = op["entry"]
        if need_victim:
            victim = self.victim_line(op)
            if victim is not None:
                update.update(bi_valid=1, bi_line=victim, bi_targets=self.bi_targets(),
                              bi_owned=self.rng.getrandbits(1),
                              bi_owner=self.rng.randrange(self.cfg.cores), bi_snp_opcode=1)
        if need_victim and update.get("bi_valid") and self.llc_hit():
            update.update(llc_bi_pin=1, llc_bi_way=self.rng.randrange(8))
            self.count["bi_pins"] += 1
        if update["mem_read_s3"]:
            due = self.cycle + self.rng.randrange(3, 25)
            self.memory_queue.append((due, op["entry"], int(self.rng.random() < 0.1)))
            if fill_from is not None:
                low, high = self.llc_delay
                self.llc_wr_queue.append((due + self.rng.randrange(low, high), sub_array(op["line"]),
                                          {"kind": LLC_OP_FILL, "pool": 0, "entry": fill_from,
                                           "slot": 0, "line": 0, "err": 0}))
        return update

    # S3 OUTCOME OF THE EMULATED SECOND LANE
    def decide2_s3(self, swp_avail):
        op = self.stages2["s3"]
        if op is None:
            return None
        if op["kind"] == OP_REL:
            return {"kind": OP_REL, "line": op["line"], "rel_core": op["core"],
                    "rel_hit": int(self.rng.random() < 0.8)}
        update = {"kind": OP_SWP, "line": op["line"]}
        if not swp_avail or self.rng.random() >= self.sweep_bi_rate:
            return update
        s4 = self.stages["s4"]
        lines = [line for line in self.lines
                 if sub_array(line) == op["sub"] and not self.model.bi_of(line)
                 and not (s4 is not None and s4.get("bi_valid") and s4["bi_line"] == line)]
        if not lines:
            return update
        update.update(bi_valid=1, bi_line=self.rng.choice(lines), bi_targets=self.bi_targets(),
                      bi_owned=self.rng.getrandbits(1), bi_owner=self.rng.randrange(self.cfg.cores),
                      bi_sweep=1, bi_snp_opcode=self.rng.getrandbits(1))
        if self.llc_hit():
            update.update(llc_bi_pin=1, llc_bi_way=self.rng.randrange(8))
            self.count["bi_pins"] += 1
        return update

    # STAGE A OF THE EMULATED PIPELINE
    def choose_a(self):
        replay_valid = self.get("trk_pipe_replay_valid")
        force = self.force_alloc
        self.force_alloc = False
        if not force and self.rng.random() < self.release_rate and self.to_send > 0:
            self.put("pipe_trk_replay_ready", 0)
            self.put("pipe_trk_alloc_valid", 0)
            self.count["releases"] += 1
            return {"kind": OP_REL, "entry": 0, "line": self.rand_line(),
                    "core": self.rng.randrange(self.cfg.cores)}, None, None
        self.put("pipe_trk_replay_ready", self.replay_ready)
        if replay_valid and self.replay_ready:
            self.put("pipe_trk_alloc_valid", 0)
            replay = unpack(self.layout["alloc"], self.get("trk_pipe_replay"))
            self.count["replays"] += 1
            return (self.op_of(replay), replay["entry"], None)
        wanted = force or self.rng.random() < 0.7
        if self.to_send > 0 and self.get("trk_pipe_credit") and wanted:
            alloc = self.new_alloc()
            self.put("pipe_trk_alloc_valid", 1)
            self.put("pipe_trk_alloc", pack(self.layout["alloc"], alloc))
            self.to_send -= 1
            return (self.op_of(alloc), None, alloc)
        self.put("pipe_trk_alloc_valid", 0)
        return None, None, None

    def op_of(self, fields):
        return {"kind": OP_BYP if fields["byp"] else OP_REQ, "entry": fields["entry"],
                "line": fields["line"], "opcode": fields["opcode"],
                "byp_write": fields["byp_write"]}

    def new_alloc(self):
        entry = self.get("trk_pipe_alloc_entry")
        if self.rng.random() < self.piece_rate:
            self.count["pieces"] += 1
            write = self.rng.getrandbits(1)
            self.count["piece_writes"] += write
            return {"entry": entry, "byp": 1, "byp_write": write,
                    "piece": self.rng.randrange(16), "core": 0, "opcode": 0, "id": 0,
                    "line": self.rand_line()}
        return {"entry": entry, "byp": 0, "byp_write": 0, "piece": 0,
                "core": self.rng.randrange(self.cfg.cores), "opcode": self.rng.randrange(3),
                "id": self.rng.randrange(16), "line": self.rand_line()}

    def choose_a2(self):
        # the second lane takes the sub-array that the traffic lane leaves idle
        busy = self.chosen
        sub = 1 - sub_array(busy["line"]) if busy is not None else self.rng.getrandbits(1)
        last_sweep = self.stages2["s1"] is not None and self.stages2["s1"]["kind"] == OP_SWP
        draw = self.rng.random()
        if draw < self.release2_rate and self.to_send > 0:
            line = self.rand_line(sub)
            if line is not None:
                self.count["releases2"] += 1
                return {"kind": OP_REL, "entry": 0, "line": line,
                        "core": self.rng.randrange(self.cfg.cores)}
        elif (draw < self.release2_rate + self.sweep_rate and not last_sweep
              and self.sweep_issuing()):
            self.count["sweep_passes"] += 1
            return {"kind": OP_SWP, "entry": 0, "line": 0, "sub": sub}
        return None

    # ONE CYCLE
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.stages["s4"] = self.decided
        self.stages["s3"] = self.stages["s2"]
        self.stages["s2"] = self.stages["s1"]
        self.stages["s1"] = self.chosen
        self.stages2["s4"] = self.decided2
        self.stages2["s3"] = self.stages2["s2"]
        self.stages2["s2"] = self.stages2["s1"]
        self.stages2["s1"] = self.chosen2
        self.drive_inputs()
        await Timer(1, "ns")

        model = self.model
        update = self.stages["s4"]
        update2 = self.stages2["s4"]
        op = self.stages["s3"]
        hazard = self.get("trk_pipe_hazard_s3")
        bi_avail = self.get("trk_pipe_bi_avail_s3")
        swp_avail = self.get("trk_pipe_swp_bi_avail_s3")
        if op is not None and op["kind"] != OP_REL:
            expected = model.hazard(op["entry"], op["line"], update, update2)
            if expected and not model.hazard(op["entry"], op["line"], None, None):
                self.count["hazards_from_birth_ahead"] += 1
            assert hazard == expected, f"cycle {self.cycle}: hazard {hazard}, model {expected}"
            self.count["hazards"] += hazard
            if bi_avail:
                assert model.bi_allowed(op["entry"], update), f"cycle {self.cycle}: BI handed out"
        self.check_pins(0, op)
        if self.stages2["s3"] is not None and self.stages2["s3"]["kind"] == OP_REL:
            self.check_pins(1, self.stages2["s3"])
        sweep_birth = update2 is not None and update2.get("bi_valid", 0) == 1
        if swp_avail:
            assert self.sweep_active, f"cycle {self.cycle}: sweep BI offered with no sweep active"
            self.count["sweep_avail"] += 1
            assert model.sweep_count() + int(sweep_birth) < SWEEP_BI_MAX, \
                f"cycle {self.cycle}: sweep BI offered past the limit"
        decided = self.decide_s3(hazard, bi_avail)
        if decided is not None:
            decided = {name: decided.get(name, 0) for name in self.layout["update_names"]}
        self.decided = decided
        decided2 = self.decide2_s3(swp_avail)
        if decided2 is not None:
            decided2 = {name: decided2.get(name, 0) for name in self.layout["update_names"]}
        self.decided2 = decided2

        # observations of this cycle
        relseen_valid = self.get("trk_snp_relseen_valid")
        relseen = self.get("trk_snp_relseen_entries")
        relseen_core = self.get("trk_snp_relseen_core")
        entries_w = self.cfg.entries
        for lane, upd in ((0, update), (1, update2)):
            mask = (relseen >> (lane * entries_w)) & ((1 << entries_w) - 1)
            valid = relseen_valid >> lane & 1
            if upd is not None and upd["kind"] == OP_REL:
                general, bi_count = model.relseen(upd["line"])
                mask = mask if valid else 0
                seen_general = {i for i in range(self.cfg.general) if mask >> i & 1}
                assert seen_general == general, \
                    f"cycle {self.cycle}: lane {lane} relseen {seen_general}, model {general}"
                assert bin(mask >> self.cfg.general).count("1") == bi_count
                if valid:
                    core = (relseen_core >> (lane * self.cfg.core_w)) & ((1 << self.cfg.core_w) - 1)
                    assert core == upd["rel_core"], f"cycle {self.cycle}: relseen core"
                    self.count["relseen2"] += lane
                if not upd["rel_hit"] and not general and not bi_count:
                    self.count["release_misses"] += 1
            else:
                assert not valid, f"cycle {self.cycle}: lane {lane} relseen without a release"
        if self.get("trk_snp_alloc_valid"):
            self.snoop_clean[self.get("trk_snp_alloc_entry")] = True
        starts = []
        if self.get("trk_snp_start_valid"):
            start = unpack(self.layout["snp_start"], self.get("trk_snp_start"))
            assert self.snoop_clean[start["entry"]], f"cycle {self.cycle}: start without alloc"
            self.snoop_clean[start["entry"]] = False
            starts.append(start)
            if not start["is_bi"]:
                assert update is not None and update["entry"] == start["entry"]
                keep = int(update["llc_pin"] and not update["llc_fill"])
                assert start["llc_keep"] == keep, f"cycle {self.cycle}: request start keep flag"
            data = int(bool(start["want_data"]) and self.rng.random() < 0.6)
            dirty = int((data or start["is_bi"]) and self.rng.random() < 0.5)
            delay = (2, 30)
            if start["is_bi"] and start["entry"] < self.cfg.general:
                delay = self.sweep_snoop_delay
            due = self.cycle + self.rng.randrange(*delay)
            self.snoop_queue.append((due, start["entry"], data, dirty))
            if start["llc_keep"] and dirty:
                # the memory master names the kept slot before or after the snoop's done
                self.kept_queue.append((max(self.cycle + 1, due + self.rng.randrange(-6, 6)), 0,
                                        start["entry"], self.rng.randrange(64)))
        read = None
        if self.get("trk_mem_rd_valid") and self.get("mem_trk_rd_ready"):
            read = unpack(self.layout["mem_rd"], self.get("trk_mem_rd"))
            self.memory_queue.append((self.cycle + self.rng.randrange(3, 25), read["entry"],
                                      int(self.rng.random() < 0.1)))
            self.count["deferred_reads"] += 1
        go = None
        if self.get("trk_byp_wr_go_valid"):
            go = unpack(self.layout["go"], self.get("trk_byp_wr_go"))
            due = self.cycle + self.rng.randrange(2, 20)
            if go["llc_keep"]:
                # the memory master may still report both beats in, never after the kept slot
                self.kept_queue.append((due, 1, go["entry"], self.rng.randrange(64)))
                due -= self.rng.randrange(0, 2)
            if not go["llc_keep"] or self.rng.random() < 0.5:
                self.write_queue.append((due, go["entry"]))
        join = None
        if self.get("trk_llc_join_valid"):
            join = unpack(self.layout["join"], self.get("trk_llc_join"))
        bi_freed = self.get("bi_free_entry") if self.get("bi_free_valid") else None
        birth_entry = self.get("birth_entry")
        # BIs that end without a snoop, seen inside the tracker since no port shows them
        empty = [self.cfg.general + i for i in range(4) if self.get("bi_ended") >> i & 1
                 and not (self.snoop_done is not None and self.snoop_done[1] == self.cfg.general + i)]
        empty += [i for i in range(self.cfg.general) if self.get("sweep_empty_onehot") >> i & 1]
        # an offer is chosen only for a core that could take it in the cycle it was chosen
        if self.get("trk_rtr_rsp_valid") and self.offer_open:
            core = unpack(self.layout["rsp"], self.get("trk_rtr_rsp"))["core"]
            assert self.last_core_ready >> core & 1, f"cycle {self.cycle}: offer for a busy core"
        self.offer_open = not self.get("trk_rtr_rsp_valid") or self.get("rtr_trk_rsp_ready")
        self.last_core_ready = self.core_ready
        rsp = None
        if self.get("trk_rtr_rsp_valid") and self.get("rtr_trk_rsp_ready"):
            rsp = unpack(self.layout["rsp"], self.get("trk_rtr_rsp"))
            self.router_queue.append((self.cycle + self.rng.randrange(1, 5), rsp["entry"]))
            self.count["responses"] += 1
            self.count["read_errors"] += rsp["err"]
        self.check_status()
        freed = self.get("free_onehot")
        kept = self.get("kept_entries")
        # the kept entry returns in the first cycle the flag is low, and is taken at the start
        if not self.sweep_active and not self.last_active:
            assert kept == 0, f"cycle {self.cycle}: entry still kept after the sweep"
        if self.sweep_active and kept and self.active_cycles == 3:
            self.count["kept_at_start"] += 1
        self.last_active = self.sweep_active

        self.chosen, replayed, alloc = self.choose_a()
        self.chosen2 = self.choose_a2()

        # model state at the end of the cycle
        for start in starts:
            if start["is_bi"]:
                model.bi_started(start)
        if self.router_done is not None:
            model.router_done(self.router_done[1], self.cycle)
        if self.snoop_done is not None:
            model.snoop_done(*self.snoop_done[1:], self.cycle)
        for entry in empty:
            model.bi_empty(entry, self.cycle)
        if self.read_done is not None:
            model.read_done(self.read_done[1], self.read_done[2], self.cycle)
        if self.write_done is not None:
            model.write_done(self.write_done[1], self.cycle)
        if read is not None:
            model.read_issued(read)
        if go is not None:
            model.write_go(go)
        if rsp is not None:
            model.response(rsp)
        for i in range(self.cfg.general):
            if freed >> i & 1:
                e = model.entries[i]
                if self.cycle > e.done:
                    self.count["late_frees"] += 1
                if e.later is not None and e.later.base_pending:
                    self.count["free_behind_later"] += 1
                if e.pin:
                    self.freed_pins.append((self.cycle, self.cfg.set_of(e.line), e.pin_way))
                model.free(i, self.cycle)
        if bi_freed is not None:
            b = model.bi_free(bi_freed, self.cycle)
            if b.pin:
                self.freed_pins.append((self.cycle, self.cfg.set_of(b.line), b.way))
        # later ops end after the frees of this cycle, so a free ahead of its op's done fails
        self.apply_llc(join)
        model.check_frees(self.cycle)
        if update is not None and update["kind"] in (OP_REQ, OP_BYP):
            if update.get("park"):
                self.count["parks"] += 1
                self.count["bi_parks"] += update.get("park_for_bi", 0)
            if update.get("bi_valid"):
                self.count["births"] += 1
                self.count["bi_blocked"] += bool(model.line_holders(update["bi_line"]))
                self.count["bi_behind_sweep"] += bool(model.sweep_bis(update["bi_line"]))
            model.update({k: update.get(k, 0) for k in self.layout["update_names"]}, self.cycle,
                         birth_entry)
        if sweep_birth:
            assert bin(kept).count("1") == 1, f"cycle {self.cycle}: sweep birth without kept entry"
            entry = kept.bit_length() - 1
            self.count["sweep_births"] += 1
            self.count["sweep_blocked"] += bool(model.line_holders(update2["bi_line"]))
            model.sweep_birth(entry, update2)
            self.count["sweep_full"] += model.sweep_count() == SWEEP_BI_MAX
        if replayed is not None:
            model.replay(replayed)
        if alloc is not None:
            model.alloc(alloc["entry"], alloc["core"], alloc["opcode"], alloc["id"], alloc["line"],
                        alloc["byp"], alloc["byp_write"], alloc["piece"])

    def check_pins(self, lane, op):
        """Pinned ways of the op's set: every pin registered now, and no way that was never pinned
        apart from pins that ended since the op's search."""
        if op is None:
            return
        name = "trk_pipe_llc_pinned_s3" if lane == 0 else "trk_pipe_llc_pinned2_s3"
        seen = {w for w in range(8) if self.get(name) >> w & 1}
        entry_set = self.cfg.set_of(op["line"])
        expected = self.model.pins(entry_set)
        self.freed_pins = [x for x in self.freed_pins if x[0] >= self.cycle - 3]
        ended = {w for _, pin_set, w in self.freed_pins if pin_set == entry_set}
        assert expected <= seen, f"cycle {self.cycle}: lane {lane} pins {seen}, model {expected}"
        assert seen <= expected | ended, \
            f"cycle {self.cycle}: lane {lane} pins {seen}, model {expected}, ended {ended}"
        self.count["pin_checks"] += 1
        self.count["pinned_seen"] += bool(expected)

    def apply_llc(self, join):
        model = self.model
        for item in self.kept_done:
            model.kept(item[2], item[3])
        if join is not None:
            model.join(join, self.cycle)
            holder = model.holder(join["entry"])
            line = holder.line
            kind = join["kind"]
            self.count[["join_cancel", "join_read", "join_write", "join_merge"][kind]] += 1
            if kind == JOIN_WRITE:
                self.llc_done_later(self.llc_wr_queue, line, LLC_OP_WRITE, join["entry"], 0)
            elif kind == JOIN_READ:
                self.llc_done_later(self.llc_rd_queue, line, LLC_OP_HIT_READ, join["entry"], 0,
                                    err=int(self.rng.random() < 0.1))
            elif kind == JOIN_MERGE:
                # the data unit reports a merge on its read bus
                queue = self.llc_rd_queue if self.rng.random() < 0.7 else self.llc_wr_queue
                self.llc_done_later(queue, line, LLC_OP_MERGE, join["entry"], 0)
                self.count["piece_merges"] += 1
        for done in self.llc_rd_done:
            if done["kind"] == LLC_OP_HIT_READ:
                model.llc_read_done(done["entry"], done["pool"], done["err"], self.cycle)
            else:
                model.llc_write_done(done["entry"], done["kind"], self.cycle)
        for done in self.llc_wr_done:
            model.llc_write_done(done["entry"], done["kind"], self.cycle)

    def check_status(self):
        """Registered statuses reflect the model state of the cycle before."""
        req_cores = self.get("trk_rcfg_req_cores")
        snp_cores = self.get("trk_rcfg_snp_cores")
        busy = self.get("trk_rcfg_range_busy")
        self.count["range_busy"] += busy
        if self.expect_prev is not None:
            exp_req, exp_snp, exp_busy = self.expect_prev
            assert req_cores == exp_req, f"cycle {self.cycle}: req cores {req_cores:#x}, {exp_req:#x}"
            assert snp_cores == exp_snp, f"cycle {self.cycle}: snp cores {snp_cores:#x}, {exp_snp:#x}"
            # after a range change the tracker walks its entries before the answer is exact
            if self.cycle - self.range_changed > self.cfg.entries + 4:
                self.count["range_checks"] += 1
                assert busy == exp_busy, (
                    f"cycle {self.cycle}: range busy {busy}, model {exp_busy}, ranges "
                    f"{self.ranges}, live pages {[hex(page_of(x)) for x in self.expect_lines]} "
                    f"in_range {self.dut.u_status.in_range_q.value} live {self.dut.u_status.live.value} "
                    f"write_hit {self.dut.u_status.write_hit.value} scan {self.dut.u_status.scan_q.value} "
                    f"recent {self.status_trace}")
            elif exp_busy:
                assert busy, f"cycle {self.cycle}: range busy low during a range change"
        self.expect_lines = self.model.live_lines()
        # the last four cycles of range status, shown when the range check fails
        status = self.dut.u_status
        entries = [(index, entry.state, hex(page_of(entry.line))) for index, entry in self.model.entries.items()
                   if entry.state != "free"]
        bis = [hex(page_of(bi.line)) for bi in self.model.bis]
        self.status_trace = self.status_trace[-3:] + [
            (self.cycle, str(status.in_range_q.value), str(status.live.value), str(status.write_hit.value),
             str(status.scan_q.value), str(status.range_changed.value), entries, bis)]
        in_range = any(r["valid"] and r["base"] <= page_of(line) <= r["limit"]
                       for line in self.expect_lines for r in self.ranges)
        # a live sweep BI keeps the status busy whatever the ranges
        busy = in_range or bool(self.model.sweep_bis())
        self.expect_prev = (self.model.req_cores(), self.model.snp_cores(), int(busy))

    async def run(self, limit):
        while self.to_send > 0 or model_busy(self):
            if self.cycle >= limit:
                live = {i: (e.state, hex(e.line), e.done, e.started, e.bi_wait)
                        for i, e in self.model.entries.items() if e.state != "free"}
                raise AssertionError(
                    f"no progress: {self.to_send} requests unsent, entries {live}, BIs "
                    f"{[(hex(b.line), b.entry) for b in self.model.bis]}, snoops "
                    f"{self.snoop_queue}, reads {self.memory_queue}, writes {self.write_queue}, "
                    f"router {self.router_queue}, ready {self.dut.ready_q.value}, "
                    f"kept {self.dut.kept_entries.value} count {self.dut.u_free.sweep_count_q.value}")
            await self.step()
        for _ in range(8):
            await self.step()
        assert self.dut.u_chk.trk_idle.value, "tracker not idle at the end"
        self.model.check_line_order()
        self.dut._log.info("cycles %d, %s", self.cycle, self.count)


def model_busy(bench):
    pending = any(bench.stages.values()) or bench.chosen is not None
    pending = pending or any(bench.stages2.values()) or bench.chosen2 is not None
    pending = pending or bool(bench.llc_rd_queue or bench.llc_wr_queue or bench.kept_queue)
    return pending or bench.model.busy()


def quiet_inputs(dut):
    for name in ["pipe_trk_alloc_valid", "pipe_trk_replay_ready", "pipe_trk_search_valid_s1",
                 "pipe_trk_update_valid_s4", "pipe_trk_search2_valid_s1",
                 "pipe_trk_update2_valid_s4", "snp_trk_done_valid", "mem_trk_rd_ready",
                 "mem_trk_rd_done_valid", "mem_trk_byp_wr_done_valid", "rtr_trk_rsp_ready",
                 "rtr_trk_core_ready", "rtr_trk_done_valid", "swp_trk_sweep_active"]:
        getattr(dut, name).value = 0
    for name in ["pipe_trk_alloc", "pipe_trk_search_s1", "pipe_trk_update_s4",
                 "pipe_trk_search2_s1", "pipe_trk_update2_s4", "snp_trk_done", "mem_trk_rd_done",
                 "mem_trk_byp_wr_done_entry", "rtr_trk_done_entry", "rcfg_trk_range",
                 "mem_trk_wb_kept_valid", "mem_trk_wb_kept", "llc_trk_rd_done_valid",
                 "llc_trk_rd_done", "llc_trk_wr_done_valid", "llc_trk_wr_done", "llc_trk_ldb_valid",
                 "llc_trk_ldb_entry", "llc_trk_ldb_err"]:
        getattr(dut, name).value = 0


async def reset(dut):
    quiet_inputs(dut)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def make_bench(dut, seed, line_count, requests, release_rate, victim_rate, **rates):
    cfg = CONFIGS[os.environ.get("RWZ_CFG", "formal")]
    rng = random.Random(seed)
    lines = [rng.getrandbits(34) for _ in range(line_count)]
    # both sub-arrays are needed so that the second lane always finds a line
    lines[0] &= ~2
    lines[-1] |= 2
    return Bench(dut, cfg, seed, lines, requests, release_rate, victim_rate, **rates)


@cocotb.test()
async def same_line_storm(dut):
    """Few lines, so most requests meet on a line and park behind each other."""
    await reset(dut)
    bench = make_bench(dut, seed=1, line_count=3, requests=1500, release_rate=0.15,
                       victim_rate=0.2)
    await bench.run(limit=60000)


@cocotb.test()
async def victim_pressure(dut):
    """Most lookups need a victim, so lookups park for BI entries and BIs wait for requests."""
    await reset(dut)
    bench = make_bench(dut, seed=2, line_count=8, requests=1500, release_rate=0.1,
                       victim_rate=0.8)
    await bench.run(limit=60000)


@cocotb.test()
async def wide_traffic(dut):
    """Many lines, few collisions, the tracker mostly full."""
    await reset(dut)
    bench = make_bench(dut, seed=3, line_count=64, requests=3000, release_rate=0.1,
                       victim_rate=0.1)
    await bench.run(limit=60000)


@cocotb.test()
async def second_lane_releases(dut):
    """Releases in both lanes notify the same entries, with births and frees in flight."""
    await reset(dut)
    bench = make_bench(dut, seed=6, line_count=4, requests=1500, release_rate=0.1,
                       victim_rate=0.4, release2_rate=0.6)
    await bench.run(limit=60000)
    assert bench.count["relseen2"] > 50, "second-lane notifications not exercised"


@cocotb.test()
async def sweep_bis(dut):
    """Sweep passes create BIs in general entries up to their limit, beside traffic and releases."""
    await reset(dut)
    bench = make_bench(dut, seed=7, line_count=12, requests=2500, release_rate=0.05,
                       victim_rate=0.3, release2_rate=0.2, sweep_rate=0.6, sweep_bi_rate=0.9,
                       sweep_snoop_delay=(20, 90))
    await bench.run(limit=80000)
    assert bench.count["sweep_births"] > 100, "too few sweep BIs"
    assert bench.count["sweep_blocked"] > 0, "no sweep BI waited for a request"
    assert bench.count["bi_behind_sweep"] > 0, "no victim BI waited for a sweep BI of its line"
    assert bench.count["sweep_full"] > 50, "sweep BIs seldom reached their limit"
    assert bench.count["sweeps"] > 10, "too few sweeps"
    assert bench.count["kept_at_start"] > bench.count["sweeps"] // 2, \
        "the kept entry was seldom taken at the start of a sweep"


@cocotb.test()
async def bypass_pieces(dut):
    """Bypass read and write pieces share lines with requests and park in CAM order."""
    await reset(dut)
    bench = make_bench(dut, seed=8, line_count=4, requests=2000, release_rate=0.1,
                       victim_rate=0.2, piece_rate=0.4, release2_rate=0.2)
    await bench.run(limit=80000)
    assert bench.count["piece_writes"] > 100 and bench.count["pieces"] > 300


@cocotb.test()
async def reconfiguration_status(dut):
    """Range busy, requesting and snooped cores follow the entries while ranges change."""
    await reset(dut)
    bench = make_bench(dut, seed=9, line_count=10, requests=3000, release_rate=0.1,
                       victim_rate=0.3, piece_rate=0.2, release2_rate=0.2, sweep_rate=0.3,
                       sweep_bi_rate=0.5, range_period=150)
    await bench.run(limit=80000)
    assert bench.count["range_checks"] > 1000 and bench.count["range_busy"] > 100


@cocotb.test()
async def everything_mixed(dut):
    """All kinds of ops in both lanes on few lines."""
    await reset(dut)
    bench = make_bench(dut, seed=10, line_count=5, requests=3000, release_rate=0.1,
                       victim_rate=0.5, piece_rate=0.3, release2_rate=0.3, sweep_rate=0.4,
                       sweep_bi_rate=0.6, range_period=97)
    await bench.run(limit=100000)


@cocotb.test()
async def llc_requests(dut):
    """Hit reads, fills and owner snoops on a hit pin ways of few sets, and join their later ops."""
    await reset(dut)
    bench = make_bench(dut, seed=21, line_count=6, requests=2500, release_rate=0.1,
                       victim_rate=0.2, release2_rate=0.3, llc_rate=0.6)
    await bench.run(limit=80000)
    count = bench.count
    assert count["hit_reads"] > 100 and count["fills"] > 100 and count["owner_hits"] > 100
    assert count["join_read"] > 20 and count["join_write"] > 20 and count["join_cancel"] > 20
    assert count["pinned_seen"] > 500, "searches seldom found a pinned way"


@cocotb.test()
async def llc_bis_and_pieces(dut):
    """BIs and sweep BIs that hit keep their dirty data, and bypass pieces that hit merge."""
    await reset(dut)
    bench = make_bench(dut, seed=22, line_count=8, requests=2500, release_rate=0.05,
                       victim_rate=0.5, piece_rate=0.4, release2_rate=0.2, sweep_rate=0.4,
                       sweep_bi_rate=0.6, llc_rate=0.5)
    await bench.run(limit=100000)
    count = bench.count
    assert count["bi_pins"] > 100 and count["piece_hits"] > 100
    assert count["join_merge"] > 50 and count["join_write"] > 50 and count["join_cancel"] > 50
    assert count["empty_bis"] > 20, "too few BIs with nothing to snoop"


@cocotb.test()
async def llc_slow_later_ops(dut):
    """Later ops that finish long after the response: entries free only after their done."""
    await reset(dut)
    bench = make_bench(dut, seed=23, line_count=5, requests=1500, release_rate=0.1,
                       victim_rate=0.4, piece_rate=0.3, release2_rate=0.2, sweep_rate=0.3,
                       sweep_bi_rate=0.5, range_period=97, llc_rate=0.7, llc_delay=(20, 80))
    await bench.run(limit=120000)
    assert bench.count["free_behind_later"] > 50, "few entries waited for their later op"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with entries in every state, then a request in the first cycle after reset."""
    await reset(dut)
    bench = make_bench(dut, seed=4, line_count=4, requests=400, release_rate=0.1,
                       victim_rate=0.3, piece_rate=0.2, release2_rate=0.2, sweep_rate=0.3,
                       sweep_bi_rate=0.5, range_period=50)
    for _ in range(300):
        await bench.step()
    assert not dut.u_chk.trk_idle.value, "traffic did not build up before the reset"

    await FallingEdge(dut.clk)
    quiet_inputs(dut)
    dut.rst_n.value = 0
    for _ in range(3):
        await Timer(1, "ns")
        for name in ["trk_pipe_replay_valid", "trk_snp_alloc_valid", "trk_snp_start_valid",
                     "trk_snp_relseen_valid", "trk_mem_rd_valid", "trk_rtr_rsp_valid",
                     "trk_pipe_hazard_s3", "trk_byp_wr_go_valid", "trk_pipe_swp_bi_avail_s3",
                     "trk_rcfg_range_busy", "trk_rcfg_req_cores", "trk_rcfg_snp_cores",
                     "trk_llc_join_valid"]:
            assert int(getattr(dut, name).value) == 0, f"{name} raised during reset"
        assert dut.u_chk.trk_idle.value, "tracker busy during reset"
        await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await Timer(1, "ns")
    dut.rst_n.value = 1

    bench = make_bench(dut, seed=5, line_count=4, requests=400, release_rate=0.1,
                       victim_rate=0.3, piece_rate=0.2, release2_rate=0.2, sweep_rate=0.3,
                       sweep_bi_rate=0.5)
    bench.force_alloc = True
    await bench.step()
    assert bench.to_send == 399, "no admission in the first cycle"
    await bench.run(limit=30000)


# DIRECTED: BI WAKE-UP (review case DR13)
class ScriptBench(Bench):
    """Traffic lane driven from a script: named requests, chosen victims, held snoops."""

    def __init__(self, dut, cfg, lines):
        super().__init__(dut, cfg, 11, lines, 0, 0.0, 0.0)
        self.script = []
        self.names = {}
        self.victims = {}
        self.victim_pool = []
        self.hold_bis = True
        self.hold_sweep = False
        self.sweep_line = None
        self.lookups = []

    def hold_snoop_done(self, entry):
        if entry >= self.cfg.general:
            return self.hold_bis
        return self.hold_sweep and self.model.entries[entry].state == "sweep"

    def plan_sweep(self):
        self.sweep_phase = "issuing" if self.sweep_line is not None else "idle"

    def sweep_issuing(self):
        return self.sweep_line is not None

    def choose_a2(self):
        last_sweep = self.stages2["s1"] is not None
        if self.sweep_line is None or last_sweep or self.chosen is not None:
            return None
        return {"kind": OP_SWP, "entry": 0, "line": 0, "sub": sub_array(self.sweep_line)}

    def decide2_s3(self, swp_avail):
        op = self.stages2["s3"]
        if op is None:
            return None
        update = {"kind": OP_SWP, "line": 0}
        if swp_avail and self.sweep_line is not None:
            update.update(bi_valid=1, bi_line=self.sweep_line, bi_targets=1, bi_owner=0,
                          bi_sweep=1, bi_snp_opcode=1)
            self.sweep_line = None
        return update

    def need_victim(self, op):
        name = self.names.get(op["entry"])
        policy = self.victims.get(name, False)
        return policy(op) if callable(policy) else policy

    def victim_line(self, op):
        return self.victim_pool.pop(0)

    def decide_s3(self, hazard, bi_avail):
        op = self.stages["s3"]
        update = super().decide_s3(hazard, bi_avail)
        if op is not None and op["kind"] == OP_REQ:
            self.lookups.append((self.cycle, self.names.get(op["entry"]), update.get("park", 0),
                                 update.get("park_for_bi", 0), bi_avail))
        return update

    def choose_a(self):
        self.put("pipe_trk_replay_ready", self.replay_ready)
        if self.get("trk_pipe_replay_valid") and self.replay_ready:
            self.put("pipe_trk_alloc_valid", 0)
            replay = unpack(self.layout["alloc"], self.get("trk_pipe_replay"))
            return (self.op_of(replay), replay["entry"], None)
        if self.script and self.get("trk_pipe_credit"):
            name, line = self.script.pop(0)
            alloc = {"entry": self.get("trk_pipe_alloc_entry"), "byp": 0, "byp_write": 0,
                     "piece": 0, "core": 1, "opcode": 0, "id": 0, "line": line}
            self.names[alloc["entry"]] = name
            self.put("pipe_trk_alloc_valid", 1)
            self.put("pipe_trk_alloc", pack(self.layout["alloc"], alloc))
            return (self.op_of(alloc), None, alloc)
        self.put("pipe_trk_alloc_valid", 0)
        return None, None, None

    def entry_of(self, name):
        return next(e for e, n in self.names.items() if n == name)

    def state_of(self, name):
        return self.model.entries[self.entry_of(name)].state

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        assert condition(), f"cycle {self.cycle}: {what} not seen within {limit} cycles"


async def bi_wake_scenario(dut, order):
    await reset(dut)
    cfg = CONFIGS[os.environ.get("RWZ_CFG", "formal")]
    rng = random.Random(12)
    lines = [(rng.getrandbits(32) << 2) for _ in range(12)]  # all on sub-array 0
    bench = ScriptBench(dut, cfg, lines)
    line_p, line_q = lines[0], lines[1]
    bench.victim_pool = lines[4:12]

    # every reserved BI entry busy, its snoop held
    for n in range(4):
        bench.victims[f"A{n}"] = True
        bench.script.append((f"A{n}", lines[2] + (n << 8)))
    await bench.until(lambda: len(bench.model.bis) == 4, 40, "four BIs")
    bench.replay_ready = 0

    # P parks for a BI; on its replay it needs none, since an Evict emptied a way of its set
    first = {"done": False}

    def p_victim(op):
        if first["done"]:
            return False
        first["done"] = True
        return True

    def parked(name):
        return name in bench.names.values() and bench.state_of(name) == "parked"

    bench.victims["P"] = p_victim
    bench.victims["Q"] = True
    bench.script.append(("P", line_p))
    await bench.until(lambda: parked("P"), 20, "P parked")
    assert bench.model.entries[bench.entry_of("P")].bi_wait, "P did not park for a BI"

    if order == "q_before_free":
        # Q parks while no BI entry is free at all, then the BIs finish
        bench.script.append(("Q", line_q))
        await bench.until(lambda: parked("Q"), 20, "Q parked")
        bench.hold_bis = False
        await bench.until(lambda: not bench.model.bis and bench.get("trk_pipe_replay_valid"), 200,
                          "P queued for replay")
    else:
        # the BIs finish and P is queued; Q then parks behind P, which is older and in line
        bench.hold_bis = False
        await bench.until(lambda: not bench.model.bis and bench.get("trk_pipe_replay_valid"), 200,
                          "P queued for replay")
        bench.script.append(("Q", line_q))
        await bench.until(lambda: parked("Q"), 20, "Q parked")
    replay = unpack(bench.layout["alloc"], bench.get("trk_pipe_replay"))
    assert replay["entry"] == bench.entry_of("P"), "P is not the entry offered for replay"
    q_lookup = [x for x in bench.lookups if x[1] == "Q"][-1]
    assert q_lookup[2:] == (1, 1, 0), f"Q lookup {q_lookup}: expected a park for a BI"

    if order == "p_parks_on_line":
        # a sweep BI takes P's line, so P's replay parks on the line and leaves the BI line
        bench.sweep_line = line_p
        bench.hold_sweep = True
        await bench.until(lambda: bench.model.sweep_bis(line_p), 200, "sweep BI on P's line")
    bench.replay_ready = 1
    await bench.until(lambda: bench.state_of("P") in ("active", "parked") and
                      bench.model.entries[bench.entry_of("P")].replays == 1, 20, "P replayed")
    start = bench.cycle
    # watchdog: Q is woken, replays and takes the free BI entry within a bound
    await bench.until(lambda: bench.state_of("Q") == "active", 40, "Q woken and active")
    dut._log.info("Q active %d cycles after P's replay", bench.cycle - start)
    if order == "p_parks_on_line":
        assert bench.state_of("P") == "parked", "P took the line past the sweep BI"
        bench.hold_sweep = False
    bench.victim_pool += lines[2:4]
    await bench.run(limit=bench.cycle + 2000)


@cocotb.test()
async def bi_wake_after_waiter_needs_none(dut):
    """DR13: P parked for a BI replays and needs none; Q, parked behind it, is still woken."""
    await bi_wake_scenario(dut, "q_after_free")


@cocotb.test()
async def bi_wake_when_both_parked_before_free(dut):
    """DR13 with both parked while every BI is busy: the free wakes P only, then Q by level."""
    await bi_wake_scenario(dut, "q_before_free")


@cocotb.test()
async def bi_wake_after_waiter_parks_on_line(dut):
    """P's replay parks on a line hazard, so it leaves the BI line and Q takes the free BI."""
    await bi_wake_scenario(dut, "p_parks_on_line")


def test_rwz_trk():
    """Builds the tracker with its checker on Verilator and runs the tests above."""
    import sys

    from cocotb_tools.runner import get_runner

    config = os.environ.get("RWZ_CFG", "formal")
    here = Path(__file__).resolve().parent
    sys.path.insert(0, str(here.parent))
    import unit_coverage

    rtl = here.parents[2] / "rtl"
    # the tracker alone, so the unit builds while other units change
    sources = [rtl / "pkg" / f"rwz_cfg_{config}_pkg.sv", rtl / "pkg" / "rwz_pkg.sv"]
    sources += sorted((rtl / "lib").glob("*.sv")) + sorted((rtl / "trk").glob("*.sv"))
    sources += [rtl / "chk" / "rwz_trk_chk.sv", rtl / "chk" / "rwz_trk_bind.sv"]
    build_dir = Path(os.environ.get("RWZ_BUILD_DIR", "sim_build")) / f"trk_{config}"
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="rwz_trk", build_dir=build_dir,
                 build_args=["--assert", "-Wno-fatal"] + unit_coverage.build_args(), timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="rwz_trk", test_module="test_rwz_trk",
                          build_dir=build_dir, test_dir=build_dir, plusargs=unit_coverage.plusargs(build_dir),
                          test_filter=os.environ.get("RWZ_TRK_TESTS"),
                          extra_env={"RWZ_CFG": config, "PYTHONPATH": str(here)})
    from cocotb_tools.check_results import get_results
    _, failed = get_results(results)
    assert failed == 0


if __name__ == "__main__":
    test_rwz_trk()
