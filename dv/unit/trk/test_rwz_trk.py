import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from trk_model import (
    CONFIGS, OP_REL, OP_REQ, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S, TrackerModel, layouts, pack,
    unpack,
)

REQ_CLEAN_UNIQUE = 2


class Bench:
    def __init__(self, dut, cfg, seed, lines, requests, release_rate, victim_rate):
        self.dut = dut
        self.cfg = cfg
        self.layout = layouts(cfg)
        self.rng = random.Random(seed)
        self.model = TrackerModel(cfg)
        self.lines = lines
        self.to_send = requests
        self.release_rate = release_rate
        self.victim_rate = victim_rate
        self.cycle = 0
        self.stages = {"s1": None, "s2": None, "s3": None, "s4": None}
        self.chosen = None
        self.snoop_queue = []
        self.memory_queue = []
        self.router_queue = []
        self.snoop_clean = {i: True for i in range(cfg.entries)}
        self.force_alloc = False
        self.decided = None
        self.core_ready = 0
        self.last_core_ready = 0
        self.offer_open = False
        self.count = dict.fromkeys(
            ["parks", "bi_parks", "replays", "births", "bi_blocked", "deferred_reads",
             "releases", "release_misses", "responses", "read_errors", "hazards",
             "hazards_from_birth_ahead"], 0)

    def get(self, name):
        return int(getattr(self.dut, name).value)

    def put(self, name, value):
        getattr(self.dut, name).value = value

    def rand_line(self):
        return self.rng.choice(self.lines)

    # PEERS
    def pop_due(self, queue):
        for item in sorted(queue, key=lambda x: x[0]):
            if item[0] <= self.cycle:
                queue.remove(item)
                return item
        return None

    def drive_inputs(self):
        search = self.stages["s1"]
        self.put("pipe_trk_search_valid_s1", int(search is not None))
        if search is not None:
            self.put("pipe_trk_search_s1", pack(self.layout["search"], search))
        update = self.stages["s4"]
        self.put("pipe_trk_update_valid_s4", int(update is not None))
        if update is not None:
            self.put("pipe_trk_update_s4", pack(self.layout["update"], update))

        self.snoop_done = self.pop_due(self.snoop_queue)
        self.put("snp_trk_done_valid", int(self.snoop_done is not None))
        if self.snoop_done is not None:
            _, entry, data = self.snoop_done
            self.put("snp_trk_done", pack(self.layout["snp_done"],
                                          {"entry": entry, "data_in_slot": data}))
        self.read_done = self.pop_due(self.memory_queue)
        self.put("mem_trk_rd_done_valid", int(self.read_done is not None))
        if self.read_done is not None:
            _, entry, err = self.read_done
            self.put("mem_trk_rd_done", pack(self.layout["mem_done"], {"entry": entry, "err": err}))
        self.router_done = self.pop_due(self.router_queue)
        self.put("rtr_trk_done_valid", int(self.router_done is not None))
        if self.router_done is not None:
            self.put("rtr_trk_done_entry", self.router_done[1])

        self.core_ready = self.rng.getrandbits(self.cfg.cores)
        self.put("rtr_trk_core_ready", self.core_ready)
        self.put("rtr_trk_rsp_ready", int(self.rng.random() < 0.6))
        self.put("mem_trk_rd_ready", int(self.rng.random() < 0.5))

    # S3 OUTCOME OF THE EMULATED PIPELINE
    def decide_s3(self, hazard, bi_avail):
        op = self.stages["s3"]
        if op is None:
            return None
        update = {"kind": op["kind"], "entry": op["entry"], "line": op["line"]}
        if op["kind"] == OP_REL:
            update.update(rel_core=op["core"], rel_hit=int(self.rng.random() < 0.8))
            return update
        need_victim = self.rng.random() < self.victim_rate
        if hazard:
            update.update(park=1)
            return update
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
        if need_victim:
            # half of the victims are lines of ops still in flight behind this one
            behind = [self.stages[s]["line"] for s in ("s1", "s2") if self.stages[s] is not None]
            pool = behind if behind and self.rng.random() < 0.5 else self.lines
            victims = [line for line in pool
                       if line != op["line"] and not self.model.bi_of(line)
                       and not (self.stages["s4"] is not None and self.stages["s4"].get("bi_valid")
                                and self.stages["s4"]["bi_line"] == line)]
            if victims:
                update.update(bi_valid=1, bi_line=self.rng.choice(victims),
                              bi_targets=self.rng.randrange(1, 1 << self.cfg.cores),
                              bi_owned=self.rng.getrandbits(1),
                              bi_owner=self.rng.randrange(self.cfg.cores))
        if update["mem_read_s3"]:
            self.memory_queue.append((self.cycle + self.rng.randrange(3, 25), op["entry"],
                                      int(self.rng.random() < 0.1)))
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
        self.put("pipe_trk_replay_ready", 1)
        if replay_valid:
            self.put("pipe_trk_alloc_valid", 0)
            replay = unpack(self.layout["alloc"], self.get("trk_pipe_replay"))
            self.count["replays"] += 1
            return ({"kind": OP_REQ, "entry": replay["entry"], "line": replay["line"],
                     "opcode": replay["opcode"]}, replay["entry"], None)
        wanted = force or self.rng.random() < 0.7
        if self.to_send > 0 and self.get("trk_pipe_credit") and wanted:
            alloc = {"entry": self.get("trk_pipe_alloc_entry"),
                     "core": self.rng.randrange(self.cfg.cores), "opcode": self.rng.randrange(3),
                     "id": self.rng.randrange(16), "line": self.rand_line()}
            self.put("pipe_trk_alloc_valid", 1)
            self.put("pipe_trk_alloc", pack(self.layout["alloc"], alloc))
            self.to_send -= 1
            return ({"kind": OP_REQ, "entry": alloc["entry"], "line": alloc["line"],
                     "opcode": alloc["opcode"]}, None, alloc)
        self.put("pipe_trk_alloc_valid", 0)
        return None, None, None

    # ONE CYCLE
    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.stages["s4"] = self.decided
        self.stages["s3"] = self.stages["s2"]
        self.stages["s2"] = self.stages["s1"]
        self.stages["s1"] = self.chosen
        self.drive_inputs()
        await Timer(1, "ns")

        model = self.model
        update = self.stages["s4"]
        op = self.stages["s3"]
        hazard = self.get("trk_pipe_hazard_s3")
        bi_avail = self.get("trk_pipe_bi_avail_s3")
        if op is not None and op["kind"] != OP_REL:
            expected = model.hazard(op["entry"], op["line"], update)
            if expected and not model.hazard(op["entry"], op["line"], None):
                self.count["hazards_from_birth_ahead"] += 1
            assert hazard == expected, f"cycle {self.cycle}: hazard {hazard}, model {expected}"
            self.count["hazards"] += hazard
            if bi_avail:
                assert model.bi_allowed(op["entry"], update), f"cycle {self.cycle}: BI handed out"
        decided = self.decide_s3(hazard, bi_avail)
        if decided is not None:
            decided = {name: decided.get(name, 0) for name, _ in self.layout["update"]}
        self.decided = decided

        # observations of this cycle
        if update is not None and update["kind"] == OP_REL:
            general, bi_count = model.relseen(update["line"])
            mask = self.get("trk_snp_relseen_entries") if self.get("trk_snp_relseen_valid") else 0
            seen_general = {i for i in range(self.cfg.general) if mask >> i & 1}
            assert seen_general == general, f"cycle {self.cycle}: relseen {seen_general}, {general}"
            assert bin(mask >> self.cfg.general).count("1") == bi_count
            if not update["rel_hit"] and not general and not bi_count:
                self.count["release_misses"] += 1
        if self.get("trk_snp_alloc_valid"):
            self.snoop_clean[self.get("trk_snp_alloc_entry")] = True
        starts = []
        if self.get("trk_snp_start_valid"):
            start = unpack(self.layout["snp_start"], self.get("trk_snp_start"))
            assert self.snoop_clean[start["entry"]], f"cycle {self.cycle}: start without alloc"
            self.snoop_clean[start["entry"]] = False
            starts.append(start)
            data = int(bool(start["want_data"]) and self.rng.random() < 0.6)
            self.snoop_queue.append((self.cycle + self.rng.randrange(2, 30), start["entry"], data))
        read = None
        if self.get("trk_mem_rd_valid") and self.get("mem_trk_rd_ready"):
            read = unpack(self.layout["mem_rd"], self.get("trk_mem_rd"))
            self.memory_queue.append((self.cycle + self.rng.randrange(3, 25), read["entry"],
                                      int(self.rng.random() < 0.1)))
            self.count["deferred_reads"] += 1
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

        self.chosen, replayed, alloc = self.choose_a()

        # model state at the end of the cycle
        for start in starts:
            if start["is_bi"]:
                model.bi_started(start["entry"], start["line"])
        if self.router_done is not None:
            model.free(self.router_done[1])
        if self.snoop_done is not None:
            model.snoop_done(self.snoop_done[1], self.snoop_done[2])
        if self.read_done is not None:
            model.read_done(self.read_done[1], self.read_done[2])
        if read is not None:
            model.read_issued(read["entry"], read["line"])
        if rsp is not None:
            model.response(rsp)
        if update is not None and update["kind"] != OP_REL:
            if update.get("park"):
                self.count["parks"] += 1
                self.count["bi_parks"] += update.get("park_for_bi", 0)
            if update.get("bi_valid"):
                self.count["births"] += 1
                self.count["bi_blocked"] += bool(model.line_holders(update["bi_line"]))
            model.update({k: update.get(k, 0) for k in self.layout["update_names"]})
        if replayed is not None:
            model.replay(replayed)
        if alloc is not None:
            model.alloc(alloc["entry"], alloc["core"], alloc["opcode"], alloc["id"], alloc["line"])

    async def run(self, limit):
        while self.to_send > 0 or model_busy(self):
            assert self.cycle < limit, f"no progress: {self.to_send} requests unsent, model busy"
            await self.step()
        for _ in range(8):
            await self.step()
        assert self.get("trk_idle"), "tracker not idle at the end"
        self.model.check_line_order()
        self.dut._log.info("cycles %d, %s", self.cycle, self.count)


def model_busy(bench):
    pending = any(bench.stages.values()) or bench.chosen is not None
    return pending or bench.model.busy()


def quiet_inputs(dut):
    for name in ["pipe_trk_alloc_valid", "pipe_trk_replay_ready", "pipe_trk_search_valid_s1",
                 "pipe_trk_update_valid_s4", "snp_trk_done_valid", "mem_trk_rd_ready",
                 "mem_trk_rd_done_valid", "rtr_trk_rsp_ready", "rtr_trk_core_ready",
                 "rtr_trk_done_valid"]:
        getattr(dut, name).value = 0
    for name in ["pipe_trk_alloc", "pipe_trk_search_s1", "pipe_trk_update_s4", "snp_trk_done",
                 "mem_trk_rd_done", "rtr_trk_done_entry"]:
        getattr(dut, name).value = 0


async def reset(dut):
    quiet_inputs(dut)
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def make_bench(dut, seed, line_count, requests, release_rate, victim_rate):
    cfg = CONFIGS[os.environ.get("RWZ_CFG", "formal")]
    rng = random.Random(seed)
    lines = [rng.getrandbits(34) for _ in range(line_count)]
    bench = Bench(dut, cfg, seed, lines, requests, release_rate, victim_rate)
    bench.layout["update_names"] = [name for name, _ in bench.layout["update"]]
    return bench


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
async def reset_mid_traffic(dut):
    """Reset with entries in every state, then a request in the first cycle after reset."""
    await reset(dut)
    bench = make_bench(dut, seed=4, line_count=4, requests=400, release_rate=0.1,
                       victim_rate=0.3)
    for _ in range(300):
        await bench.step()
    assert not dut.trk_idle.value, "traffic did not build up before the reset"

    await FallingEdge(dut.clk)
    quiet_inputs(dut)
    dut.rst_n.value = 0
    for _ in range(3):
        await Timer(1, "ns")
        for name in ["trk_pipe_replay_valid", "trk_snp_alloc_valid", "trk_snp_start_valid",
                     "trk_snp_relseen_valid", "trk_mem_rd_valid", "trk_rtr_rsp_valid",
                     "trk_pipe_hazard_s3"]:
            assert int(getattr(dut, name).value) == 0, f"{name} raised during reset"
        assert dut.trk_idle.value, "tracker busy during reset"
        await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await Timer(1, "ns")
    dut.rst_n.value = 1

    bench = make_bench(dut, seed=5, line_count=4, requests=400, release_rate=0.1,
                       victim_rate=0.3)
    bench.force_alloc = True
    await bench.step()
    assert bench.to_send == 399, "no admission in the first cycle"
    await bench.run(limit=30000)


def test_rwz_trk():
    """Builds the tracker with its checker on Verilator and runs the tests above."""
    from cocotb_tools.runner import get_runner

    config = os.environ.get("RWZ_CFG", "formal")
    here = Path(__file__).resolve().parent
    rtl = here.parents[2] / "rtl"
    listed = [rtl / line.strip() for line in (rtl / f"rwz_{config}.f").read_text().splitlines()
              if line.strip()]
    listed += [rtl / line.strip() for line in (rtl / "rwz_sim.f").read_text().splitlines()
               if line.strip()]
    extra = ["trk/rwz_trk_age.sv", "trk/rwz_trk_oldest.sv", "trk/rwz_trk_cam.sv",
             "trk/rwz_trk_bi.sv", "chk/rwz_trk_chk.sv", "chk/rwz_trk_bind.sv"]
    sources = listed + [rtl / name for name in extra if rtl / name not in listed]
    build_dir = Path(os.environ.get("RWZ_BUILD_DIR", "sim_build")) / f"trk_{config}"
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="rwz_trk", build_dir=build_dir,
                 build_args=["--assert", "-Wno-fatal"], timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="rwz_trk", test_module="test_rwz_trk",
                          build_dir=build_dir, test_dir=build_dir,
                          extra_env={"RWZ_CFG": config, "PYTHONPATH": str(here)})
    from cocotb_tools.check_results import get_results
    _, failed = get_results(results)
    assert failed == 0


if __name__ == "__main__":
    test_rwz_trk()
