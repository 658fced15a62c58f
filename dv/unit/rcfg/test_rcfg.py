import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from rcfg_model import (
    CMD_MAINT, CMD_MOVE, CMD_WINDOW, EPOCH_MASK, ERR_COMMAND, NUM_BANKS, NUM_DOMAINS, NUM_WINDOWS,
    PAGE_W, SCOPE_CORE, SCOPE_DOMAIN, SCOPE_RANGE, SCOPE_RESERVED, SUBARRAYS, SWEEP_BI_MAX, BankModel,
    BypassModel, Lagged, MemoryModel, TrafficModel, current_config, layouts, masks_valid, moving_cores, pack,
    pack_array, unpack, unpack_array, width,
)

SEED_OFFSET = int(os.environ.get("RWZ_SEED_OFFSET", "0"))
QUEUE_LAG = 1  # ingress queue status, one register
TRACKER_LAG = 2  # tracker statuses, taken as two registers to test the engine's wait
BYPASS_LAG = 1


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = current_config()
        self.lay = layouts(self.cfg)
        self.rng = random.Random(seed + SEED_OFFSET)
        self.cycle = 0
        self.in_reset = False
        self.errors = []
        self.density = [0.5]
        self.traffic_busy = 0.5
        self.bi_life = (20, 60)
        self.reset_models()

    # MODELS
    def reset_models(self):
        cfg = self.cfg
        self.active_dmask = [cfg.all_cores] + [0] * (NUM_DOMAINS - 1)
        self.shadow_dmask = list(self.active_dmask)
        blank = {"base": 0, "limit": 0, "nc": 0}
        self.active_win = [dict(blank) for _ in range(NUM_WINDOWS)]
        self.shadow_win = [dict(blank) for _ in range(NUM_WINDOWS)]
        self.banks = [BankModel(cfg, self.rng, b) for b in range(NUM_BANKS)]
        self.memory = [MemoryModel(self.rng) for _ in range(NUM_BANKS)]
        for bank, memory in zip(self.banks, self.memory):
            bank.traffic_busy = self.traffic_busy
            bank.bi_life = self.bi_life
            bank.memory = memory
        self.traffic = TrafficModel(cfg, self.rng)
        self.bypass = BypassModel(self.rng)
        self.queued_status = Lagged(QUEUE_LAG, 0)
        self.req_status = [Lagged(TRACKER_LAG, 0) for _ in range(NUM_BANKS)]
        self.snp_status = [Lagged(TRACKER_LAG, 0) for _ in range(NUM_BANKS)]
        self.range_status = [Lagged(TRACKER_LAG, 0) for _ in range(NUM_BANKS)]
        self.byp_status = Lagged(BYPASS_LAG, 0)
        self.pending_cmd = None
        self.send_after_cmd = None  # (core, cycles after the command write)
        self.cmd_cycle = None
        self.events = []
        self.init_rows = []
        self.sweep_scope = None
        self.sweep_open = False
        self.last = {}

    def event(self, name, **info):
        info["cycle"] = self.cycle
        self.events.append((name, info))

    def find(self, name):
        return [info for n, info in self.events if n == name]

    def check(self, cond, message):
        if not cond:
            self.errors.append(f"cycle {self.cycle}: {message}")

    # SIGNALS
    def get(self, name):
        return int(getattr(self.dut, name).value)

    def put(self, name, value):
        getattr(self.dut, name).value = int(value)

    def drive_idle(self):
        for name in ["reg_rcfg_cmd_valid", "reg_rcfg_cmd", "ing_rcfg_queued_cores",
                     "trk_rcfg_range_busy", "trk_rcfg_req_cores", "trk_rcfg_snp_cores",
                     "byp_rcfg_win_busy", "pipe_swp_pass_ready", "pipe_swp_done_valid_s4",
                     "pipe_swp_done_s4", "mem_rcfg_wb_snap_busy"]:
            self.put(name, 0)
        self.put("trk_swp_bi_free_next", (1 << NUM_BANKS) - 1)
        self.room = [1] * NUM_BANKS
        self.drive_registers()

    def drive_registers(self):
        win_w = width(self.lay["win"])
        self.put("reg_dec_shadow_dmask", pack_array(self.cfg.cores, self.shadow_dmask))
        self.put("dec_reg_active_dmask", pack_array(self.cfg.cores, self.active_dmask))
        self.put("reg_dec_shadow_win",
                 pack_array(win_w, [pack(self.lay["win"], w) for w in self.shadow_win]))
        self.put("dec_active_win",
                 pack_array(win_w, [pack(self.lay["win"], w) for w in self.active_win]))

    def ranges(self, name):
        range_w = width(self.lay["range"])
        return [unpack(self.lay["range"], r) for r in unpack_array(range_w, 2, self.get(name))]

    # ONE CYCLE, run at the falling edge
    def step(self):
        if self.in_reset:
            self.drive_idle()
            self.reset_age += 1
            # the reset write lands after this edge's reads, so the first cycle is not checked
            names = [] if self.reset_age < 2 else [
                "rcfg_reg_busy", "rcfg_reg_done", "rcfg_dec_swap_dmask", "rcfg_dec_win_copy_valid",
                "rcfg_ing_req_close", "rcfg_ing_drain_prio", "rcfg_ing_hold", "rcfg_trk_range",
                "rcfg_byp_hold", "rcfg_err_valid", "swp_pipe_init_valid", "swp_init_done",
                "swp_pipe_pass_valid", "rcfg_swp_start", "swp_rcfg_done", "rcfg_reg_epoch",
                "rcfg_reg_op", "swp_trk_sweep_active", "rcfg_mem_wb_snap"]
            for name in names:
                self.check(self.get(name) == 0, f"{name} is not zero in reset")
            self.cycle += 1
            return
        cfg = self.cfg
        out = {name: self.get(name) for name in [
            "rcfg_reg_busy", "rcfg_reg_op", "rcfg_reg_epoch", "rcfg_reg_done",
            "rcfg_dec_swap_dmask", "rcfg_dec_win_copy_valid", "rcfg_dec_win_copy_idx",
            "rcfg_ing_req_close", "rcfg_ing_drain_prio", "rcfg_err_valid", "rcfg_err",
            "swp_pipe_init_valid", "swp_pipe_init_row", "swp_init_done", "swp_pipe_pass_valid",
            "swp_pipe_pass_row", "swp_pipe_pass_force", "swp_pipe_scope", "rcfg_swp_start",
            "rcfg_swp_scope", "swp_rcfg_done", "swp_trk_sweep_active", "rcfg_mem_wb_snap"]}
        hold = self.ranges("rcfg_ing_hold")
        self.check(hold == self.ranges("rcfg_byp_hold") == self.ranges("rcfg_trk_range"),
                   "the three hold outputs differ")
        out["hold"] = hold

        # INPUTS OF THIS CYCLE
        cmd_valid = self.pending_cmd is not None
        self.put("reg_rcfg_cmd_valid", cmd_valid)
        if cmd_valid:
            self.put("reg_rcfg_cmd", pack(self.lay["cmd"], self.pending_cmd))
            self.event("cmd", busy=out["rcfg_reg_busy"], init=out["swp_init_done"],
                       **self.pending_cmd)
            self.cmd_cycle = self.cycle
            self.pending_cmd = None
        self.drive_registers()
        self.put("ing_rcfg_queued_cores", self.queued_status.seen)
        self.put("trk_rcfg_req_cores", pack_array(cfg.cores, [s.seen for s in self.req_status]))
        self.put("trk_rcfg_snp_cores", pack_array(cfg.cores, [s.seen for s in self.snp_status]))
        self.put("trk_rcfg_range_busy", pack_array(1, [s.seen for s in self.range_status]))
        self.put("byp_rcfg_win_busy", self.byp_status.seen)
        self.put("mem_rcfg_wb_snap_busy", pack_array(1, [m.busy_seen.seen for m in self.memory]))

        valid = out["swp_pipe_pass_valid"]
        rows = unpack_array(cfg.row_w, NUM_BANKS * SUBARRAYS, out["swp_pipe_pass_row"])
        ready_bits = []
        done_valid = []
        done_words = []
        for b, bank in enumerate(self.banks):
            offered = [(valid >> (b * SUBARRAYS + s)) & 1 for s in range(SUBARRAYS)]
            forced = [(out["swp_pipe_pass_force"] >> (b * SUBARRAYS + s)) & 1 for s in range(SUBARRAYS)]
            ready = bank.choose_ready(offered, forced)
            ready_bits += ready
            done = bank.done_due(self.cycle)
            done_valid.append(int(done is not None))
            done_words.append(pack(self.lay["done"], {"set": done[0], "revisit": done[1]})
                              if done else 0)
            for s in range(SUBARRAYS):
                if offered[s] and ready[s]:
                    row = rows[b * SUBARRAYS + s]
                    if bank.passes[(row << 1) | s] and not bank.llc:
                        self.check(self.room[b], f"bank {b}: filter revisit taken with no room for a BI")
                    bank.forced += forced[s]
                    bank.take(self.cycle, s, row)
                    self.check(out["swp_pipe_scope"] == self.sweep_scope,
                               "pass taken with a scope other than the one given at start")
        self.put("pipe_swp_pass_ready", pack_array(1, ready_bits))
        self.put("pipe_swp_done_valid_s4", pack_array(1, done_valid))
        self.put("pipe_swp_done_s4", pack_array(width(self.lay["done"]), done_words))

        # The trackers see the sweep from the cycle after its start until the walker's done.
        active = out["swp_trk_sweep_active"]
        self.check(active == int(self.sweep_open and not out["swp_rcfg_done"]),
                   f"sweep active {active} with the sweep {'open' if self.sweep_open else 'closed'}")
        self.check(active or not valid, "pass offered with no sweep active")

        # EVENTS OF THIS CYCLE
        if out["swp_pipe_init_valid"]:
            self.init_rows.append(out["swp_pipe_init_row"])
        if out["rcfg_swp_start"]:
            scope = unpack(self.lay["scope"], out["rcfg_swp_scope"])
            self.sweep_scope = out["rcfg_swp_scope"]
            self.check(not self.sweep_open, "sweep started twice")
            self.sweep_open = True
            for bank in self.banks:
                bank.start_sweep(self.density)
                bank.llc = bool(scope["llc"])
                bank.bi_targets = 0 if bank.llc else cfg.all_cores if scope["by_range"] else scope["cores"]
            self.event("start", scope=scope, truth=self.truth(), hold=hold)
        if out["swp_rcfg_done"]:
            self.check(self.sweep_open, "sweep done without a start")
            self.sweep_open = False
            for bank in self.banks:
                self.check(all(bank.clean), f"bank {bank.bank} sweep done before every set passed")
                self.check(not bank.in_flight, f"bank {bank.bank} sweep done with passes in flight")
            self.event("sweep_done", truth=self.truth())
            scope = unpack(self.lay["scope"], self.sweep_scope)
            if not scope["by_range"] and not scope["clean_only"]:
                self.traffic.no_snoop = scope["cores"]
        if out["rcfg_dec_swap_dmask"]:
            self.event("swap", truth=self.truth(), epoch=out["rcfg_reg_epoch"],
                       close=out["rcfg_ing_req_close"])
            self.active_dmask = list(self.shadow_dmask)
            self.traffic.no_snoop = 0
        if out["rcfg_dec_win_copy_valid"]:
            idx = out["rcfg_dec_win_copy_idx"]
            self.event("copy", idx=idx, truth=self.truth(), epoch=out["rcfg_reg_epoch"],
                       hold=hold)
            self.active_win[idx] = dict(self.shadow_win[idx])
        if out["rcfg_mem_wb_snap"]:
            for memory in self.memory:
                self.check(memory.sweep_writes <= set(memory.writes), "sweep write lost")
                memory.snap()
            self.event("snap", writes=sum(len(m.snapshot) for m in self.memory),
                       sweep_writes=sum(len(m.sweep_writes) for m in self.memory))
        if out["rcfg_reg_done"]:
            self.event("done", epoch=out["rcfg_reg_epoch"], busy=out["rcfg_reg_busy"],
                       close=out["rcfg_ing_req_close"], hold=hold,
                       snapshot_left=sum(len(m.snapshot) for m in self.memory),
                       sweep_writes_left=sum(len(m.sweep_writes) for m in self.memory))
        if out["rcfg_err_valid"]:
            err = unpack(self.lay["err"], out["rcfg_err"])
            self.event("err", **err)
        for name in ["rcfg_ing_req_close", "rcfg_ing_drain_prio", "rcfg_reg_busy"]:
            if out[name] != self.last.get(name, 0):
                self.event(name, value=out[name])
        if hold != self.last.get("hold", hold):
            self.event("hold", value=hold)
        self.last = out

        # PEERS MOVE ON
        if self.send_after_cmd is not None and self.cmd_cycle is not None:
            core, delay = self.send_after_cmd
            if self.cycle == self.cmd_cycle + delay:
                if (self.traffic.closed_seen >> core) & 1:
                    self.event("send_refused", core=core)
                else:
                    self.traffic.queued[core] += 1
                    self.event("send", core=core)
        self.traffic.step(out["rcfg_ing_req_close"], out["rcfg_ing_drain_prio"], hold)
        self.bypass.step(self.active_win, hold)
        for bank in self.banks:
            bank.tick()
        self.room = [bank.room_next(self.cycle) for bank in self.banks]
        self.put("trk_swp_bi_free_next", pack_array(1, self.room))
        for memory in self.memory:
            memory.step()
        self.queued_status.push(self.traffic.queued_cores())
        for b, bank in enumerate(self.banks):
            self.req_status[b].push(self.traffic.req_cores(b))
            self.snp_status[b].push(self.traffic.snp_cores(b) | bank.bi_snoop_cores())
            self.range_status[b].push(int(self.range_busy(b)))
        self.byp_status.push(self.bypass.busy())
        self.out = out
        self.cycle += 1

    window_ranges = [{"valid": 0, "base": 0, "limit": 0}] * 2

    def range_busy(self, bank):
        """Tracker entries in the held ranges, and any live sweep BI."""
        return self.traffic.range_busy(bank, self.window_ranges) or bool(self.banks[bank].bi)

    def truth(self):
        """Peer state as it is now, not as the registered statuses show it."""
        snp = 0
        for b, bank in enumerate(self.banks):
            snp |= self.traffic.snp_cores(b) | bank.bi_snoop_cores()
        return {
            "queued": self.traffic.queued_cores(),
            "req": self.traffic.req_cores(0) | self.traffic.req_cores(1),
            "snp": snp,
            "range_busy": any(self.range_busy(b) for b in range(NUM_BANKS)),
            "byp_busy": self.bypass.busy(),
        }

    # CONTROL
    async def clock_loop(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.step()

    async def start(self):
        # The checkers arm on a falling reset edge, which a reset held low from time 0 never gives.
        self.put("rst_n", 1)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.put("rst_n", 0)
        self.in_reset = True
        self.reset_age = 0
        self.drive_idle()
        cocotb.start_soon(self.clock_loop())
        await self.cycles(3)
        await self.release_reset()

    async def release_reset(self):
        await FallingEdge(self.dut.clk)
        self.put("rst_n", 1)
        self.in_reset = False

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk)
        self.put("rst_n", 0)
        self.in_reset = True
        self.reset_age = 0
        self.reset_models()
        await self.cycles(cycles)
        await self.release_reset()

    async def cycles(self, n):
        for _ in range(n):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return True
            await FallingEdge(self.dut.clk)
        self.errors.append(f"cycle {self.cycle}: timed out waiting for {what}")
        return False

    async def wait_init(self):
        await self.wait_for(lambda: self.get("swp_init_done") == 1, self.cfg.rows + 20, "init walk")
        self.check(self.init_rows == list(range(self.cfg.rows)), "init walk rows out of order")

    async def command(self, limit=60000, **fields):
        """Issue one command and wait until the engine is idle again. Returns its events."""
        mark = len(self.events)
        self.pending_cmd = fields
        await FallingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        await self.wait_for(lambda: self.get("rcfg_reg_busy") == 0, limit, f"command {fields}")
        await self.cycles(2)
        return self.events[mark:]

    def finish(self):
        for bank in self.banks:
            self.errors += bank.errors
        assert not self.errors, "\n".join(self.errors[:20])


def names(events):
    return [n for n, _ in events]


def first(events, name):
    for n, info in events:
        if n == name:
            return info
    return None


def count(events, name):
    return sum(1 for n, _ in events if n == name)


def move_masks(bench, moves):
    """Shadow masks that put each core of moves into its domain, from the active masks."""
    cfg = bench.cfg
    domain_of = {}
    for core in range(cfg.cores):
        domain_of[core] = next((d for d in range(NUM_DOMAINS)
                                if (bench.active_dmask[d] >> core) & 1), 0)
    domain_of.update(moves)
    masks = [0] * NUM_DOMAINS
    for core, domain in domain_of.items():
        masks[domain] |= 1 << core
    return masks


def check_refused(bench, events, what, epoch):
    refusals = [info for n, info in events if n == "err"]
    bench.check(len(refusals) == 1, f"{what}: {len(refusals)} refusal events")
    if refusals:
        bench.check(refusals[0]["cls"] == ERR_COMMAND and refusals[0]["count"] == 1,
                    f"{what}: refusal event {refusals[0]}")
    for name in ["done", "start", "swap", "copy", "rcfg_ing_req_close", "hold", "snap"]:
        bench.check(count(events, name) == 0, f"{what}: refused command produced {name}")
    bench.check(bench.get("rcfg_reg_epoch") == epoch, f"{what}: epoch changed")


async def run_move(bench, moves, what, **fields):
    """One MOVE with the order of its steps checked. Returns the step times."""
    bench.shadow_dmask = move_masks(bench, moves)
    assert masks_valid(bench.cfg, bench.shadow_dmask)
    moving = moving_cores(bench.cfg, bench.shadow_dmask, bench.active_dmask)
    epoch = bench.get("rcfg_reg_epoch")
    active_before = list(bench.active_dmask)
    events = await bench.command(op=CMD_MOVE, **fields)
    cmd = first(events, "cmd")
    swap = first(events, "swap")
    done = first(events, "done")
    bench.check(swap is not None and done is not None, f"{what}: no swap or done")
    if swap is None or done is None:
        return None
    bench.check(count(events, "swap") == 1 and count(events, "done") == 1,
                f"{what}: swap or done more than once")
    bench.check(count(events, "snap") == 0, f"{what}: MOVE took a writeback snapshot")
    bench.check(done["cycle"] == swap["cycle"] + 1, f"{what}: done is not the cycle after the swap")
    bench.check(done["epoch"] == (epoch + 1) & EPOCH_MASK, f"{what}: epoch not stepped by one")
    bench.check(done["close"] == 0, f"{what}: REQ still closed at done")
    bench.check(bench.active_dmask == bench.shadow_dmask, f"{what}: masks not live")
    bench.check(bench.get("rcfg_reg_op") == CMD_MOVE, f"{what}: op is not MOVE")
    if moving == 0:
        bench.check(swap["cycle"] - cmd["cycle"] <= 3, f"{what}: empty MOVE took too long")
        bench.check(count(events, "start") == 0 and count(events, "rcfg_ing_req_close") == 0,
                    f"{what}: empty MOVE closed ports or swept")
        return {"total": done["cycle"] - cmd["cycle"]}
    closes = [info for n, info in events if n == "rcfg_ing_req_close"]
    prios = [info for n, info in events if n == "rcfg_ing_drain_prio"]
    start = first(events, "start")
    sweep_done = first(events, "sweep_done")
    bench.check(bool(closes) and closes[0]["value"] == moving,
                f"{what}: close {closes[0]['value'] if closes else None:#x} not moving {moving:#x}")
    bench.check(bool(prios) and prios[0]["value"] == moving, f"{what}: drain priority")
    bench.check(start is not None and sweep_done is not None, f"{what}: no sweep")
    if not closes or start is None or sweep_done is None:
        return None
    close_cycle = closes[0]["cycle"]
    bench.check(close_cycle - cmd["cycle"] <= 3, f"{what}: close late")
    bench.check(close_cycle < start["cycle"], f"{what}: sweep before close")
    bench.check(len(closes) == 2 and closes[1]["cycle"] == done["cycle"] and closes[1]["value"] == 0,
                f"{what}: close did not hold until the swap")
    bench.check(len(prios) >= 2 and prios[1]["value"] == 0 and prios[1]["cycle"] <= start["cycle"] + 1,
                f"{what}: drain priority kept past the drain")
    truth = start["truth"]
    bench.check((truth["queued"] | truth["req"]) & moving == 0,
                f"{what}: sweep started with a moving core's request left {truth}")
    scope = start["scope"]
    bench.check(scope["cores"] == moving and not scope["by_range"] and not scope["clean_only"],
                f"{what}: sweep scope {scope}")
    bench.check(swap["cycle"] > sweep_done["cycle"], f"{what}: swap before the sweep ended")
    bench.check(swap["truth"]["snp"] & moving == 0,
                f"{what}: swap with a snoop to a moving core pending {swap['truth']}")
    bench.check((swap["truth"]["queued"] | swap["truth"]["req"]) & moving == 0,
                f"{what}: swap with a moving core's request")
    bench.check(active_before != bench.active_dmask, f"{what}: masks unchanged")
    return {
        "drain": start["cycle"] - close_cycle,
        "sweep": sweep_done["cycle"] - start["cycle"],
        "settle": swap["cycle"] - sweep_done["cycle"],
        "total": done["cycle"] - cmd["cycle"],
        "revisits": sum(b.revisits for b in bench.banks),
        "bis": sum(b.bi_made for b in bench.banks),
        "max_flight": max(b.max_flight for b in bench.banks),
    }


# TESTS
@cocotb.test()
async def test_init_and_early_command(dut):
    """The init walk writes every row once in order. A command during it is refused."""
    bench = Bench(dut, 1)
    await bench.start()
    await bench.cycles(2)
    bench.check(bench.get("swp_init_done") == 0, "init done too early")
    events = await bench.command(op=CMD_MAINT, scope=SCOPE_CORE, arg=0, maint_clean_inv=1)
    check_refused(bench, events, "command during init", 0)
    bench.check(first(events, "cmd")["init"] == 0, "command did not arrive during init")
    await bench.wait_init()
    bench.check(bench.get("rcfg_reg_op") == CMD_MAINT, "op of the refused command not shown")
    bench.finish()


@cocotb.test()
async def test_move_sequence(dut):
    """MOVEs of one and of several cores under traffic: close, drain, sweep, settle, swap."""
    bench = Bench(dut, 2)
    await bench.start()
    await bench.wait_init()
    cfg = bench.cfg
    bench.traffic.req_rate = 0.15
    bench.traffic.snoop_rate = 0.3
    bench.density = [0.5, 0.1]
    results = []
    plans = [{1: 2}, {0: 3, 2: 3}, {1: 0}, {cfg.cores - 1: 7}, {2: 1, 3: 1, 0: 0}]
    for i, plan in enumerate(plans):
        # the moving cores keep their queues full, so the drain has work
        for core in plan:
            bench.traffic.core_rate[core] = 0.6
        await bench.cycles(bench.rng.randint(0, 40))
        result = await run_move(bench, plan, f"move {i} {plan}")
        results.append(result)
        bench.traffic.core_rate = {}
    dut._log.info("MOVE step cycles: %s", results)
    bench.finish()


@cocotb.test()
async def test_move_status_lag(dut):
    """A moving core's request taken in the cycles around the close is seen by the drain, although
    the queue and tracker statuses show it late."""
    bench = Bench(dut, 10)
    await bench.start()
    await bench.wait_init()
    cfg = bench.cfg
    domain = 0
    for trial in range(12):
        core = bench.rng.randrange(cfg.cores)
        delay = trial % 4
        bench.send_after_cmd = (core, delay)
        bench.traffic.life = (2, 6)
        current = next((d for d in range(NUM_DOMAINS) if (bench.active_dmask[d] >> core) & 1), 0)
        domain = (current + 1 + bench.rng.randrange(NUM_DOMAINS - 1)) % NUM_DOMAINS
        mark = len(bench.events)
        result = await run_move(bench, {core: domain}, f"lag trial {trial} delay {delay}")
        sent = count(bench.events[mark:], "send")
        bench.check(sent == (1 if delay < 3 else 0), f"lag trial {trial}: {sent} requests taken")
        bench.check(result is not None, f"lag trial {trial}: MOVE failed")
        bench.send_after_cmd = None
        await bench.cycles(10)
    bench.finish()


@cocotb.test()
async def test_move_nothing_moves(dut):
    """A MOVE whose shadow masks equal the active ones swaps at once."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.wait_init()
    result = await run_move(bench, {}, "empty move")
    bench.check(result is not None and result["total"] <= 4, f"empty move took {result}")
    result = await run_move(bench, {0: 4}, "real move")
    result = await run_move(bench, {}, "empty move after a move")
    bench.check(bench.get("rcfg_reg_epoch") == 3, "epoch not 3 after three MOVEs")
    bench.finish()


@cocotb.test()
async def test_refusals(dut):
    """Each kind of refusal logs one class 7 event and starts nothing."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.wait_init()
    cfg = bench.cfg
    epoch = bench.get("rcfg_reg_epoch")

    masks = move_masks(bench, {1: 2})
    masks[3] |= 1 << 1
    bench.shadow_dmask = masks
    check_refused(bench, await bench.command(op=CMD_MOVE), "core in two domains", epoch)
    masks = move_masks(bench, {})
    masks[0] &= ~(1 << (cfg.cores - 1))
    bench.shadow_dmask = masks
    check_refused(bench, await bench.command(op=CMD_MOVE), "core in no domain", epoch)
    bench.shadow_dmask = list(bench.active_dmask)

    bench.shadow_win[5] = {"base": 0x200, "limit": 0x1FF, "nc": 1}
    check_refused(bench, await bench.command(op=CMD_WINDOW, window=5), "window base above limit",
                  epoch)
    bench.shadow_win[5] = {"base": 0x0, "limit": 0x0, "nc": 0}

    check_refused(bench, await bench.command(op=CMD_MAINT, scope=SCOPE_RESERVED,
                                             maint_clean_inv=1), "scope 3", epoch)
    check_refused(bench, await bench.command(op=CMD_MAINT, scope=SCOPE_RANGE, maint_base=0x11,
                                             maint_limit=0x10), "range base above limit", epoch)
    for arg in range(NUM_DOMAINS, 16):
        check_refused(bench, await bench.command(op=CMD_MAINT, scope=SCOPE_DOMAIN, arg=arg),
                      f"domain {arg}", epoch)
    if cfg.cores < 16:
        for arg in range(cfg.cores, 16):
            check_refused(bench, await bench.command(op=CMD_MAINT, scope=SCOPE_CORE, arg=arg),
                          f"core {arg}", epoch)
    else:
        dut._log.info("core index refusal not reachable: the 4-bit ARG cannot name core 16")
    bench.check(bench.get("rcfg_reg_op") == CMD_MAINT, "op does not show the last command")

    # the engine still runs a good command afterwards
    events = await bench.command(op=CMD_MAINT, scope=SCOPE_CORE, arg=cfg.cores - 1,
                                 maint_clean_inv=0)
    bench.check(count(events, "done") == 1 and count(events, "err") == 0, "good MAINT after refusals")
    bench.finish()


def window_ranges(old, new):
    return [{"valid": old["nc"], "base": old["base"], "limit": old["limit"]},
            {"valid": new["nc"], "base": new["base"], "limit": new["limit"]}]


@cocotb.test()
async def test_window(dut):
    """WINDOW holds the old and new ranges, drains them, sweeps the new one and copies one window."""
    bench = Bench(dut, 5)
    await bench.start()
    await bench.wait_init()
    bench.traffic.req_rate = 0.1
    bench.bypass.rate = 0.3
    bench.density = [0.3]
    cases = [
        (3, {"base": 0x84000, "limit": 0x843FF, "nc": 1}),  # new window on a blank one
        (3, {"base": 0x84200, "limit": 0x847FF, "nc": 1}),  # moved, overlapping the old range
        (6, {"base": 0x10000, "limit": 0x10000, "nc": 1}),  # one page
        (3, {"base": 0x84200, "limit": 0x847FF, "nc": 0}),  # switched off: no sweep
        (0, {"base": 0xFFFFFFF, "limit": 0xFFFFFFF, "nc": 1}),  # last page of the address space
    ]
    for i, (w, new) in enumerate(cases):
        old = dict(bench.active_win[w])
        bench.shadow_win[w] = dict(new)
        # a second window is staged but not commanded, and must never go live
        other = (w + 1) % NUM_WINDOWS
        bench.shadow_win[other] = {"base": 0x5000 + i, "limit": 0x5100 + i, "nc": 1}
        other_before = dict(bench.active_win[other])
        expect = window_ranges(old, new)
        bench.window_ranges = expect
        pages = []
        for rng in expect:
            if rng["valid"]:
                pages += [rng["base"], rng["limit"]]
        bench.traffic.page_pool = pages + [0x7777, 0x8888]
        bench.bypass.windows = [v for v in range(NUM_WINDOWS) if bench.active_win[v]["nc"]]
        await bench.cycles(60)
        epoch = bench.get("rcfg_reg_epoch")
        events = await bench.command(op=CMD_WINDOW, window=w)
        what = f"window case {i}"
        cmd = first(events, "cmd")
        holds = [info for n, info in events if n == "hold"]
        copy = first(events, "copy")
        done = first(events, "done")
        start = first(events, "start")
        bench.check(copy is not None and done is not None, f"{what}: no copy or done")
        if copy is None or done is None:
            continue
        bench.check(count(events, "copy") == 1 and copy["idx"] == w, f"{what}: copy {copy}")
        bench.check(count(events, "swap") == 0, f"{what}: mask swap in a WINDOW")
        any_range = any(r["valid"] for r in expect)
        if any_range:
            bench.check(bool(holds) and holds[0]["value"] == expect,
                        f"{what}: hold {holds[0]['value'] if holds else None} not {expect}")
            bench.check(holds[0]["cycle"] - cmd["cycle"] <= 3, f"{what}: hold late")
            bench.check(copy["hold"] == expect, f"{what}: hold dropped before the copy")
            bench.check(len(holds) == 2 and holds[1]["cycle"] == done["cycle"],
                        f"{what}: hold not released with done")
        bench.check(done["hold"] == window_ranges({"nc": 0, "base": 0, "limit": 0},
                                                  {"nc": 0, "base": 0, "limit": 0}),
                    f"{what}: holds left at done")
        bench.check(not copy["truth"]["range_busy"], f"{what}: copy with a tracker entry in range")
        bench.check(not (copy["truth"]["byp_busy"] >> w) & 1,
                    f"{what}: copy with a burst of the old window in flight")
        if new["nc"]:
            bench.check(start is not None, f"{what}: new range not swept")
            if start is not None:
                scope = start["scope"]
                bench.check(scope["by_range"] and not scope["clean_only"] and
                            scope["base"] == new["base"] and scope["limit"] == new["limit"],
                            f"{what}: sweep scope {scope}")
                bench.check(not start["truth"]["range_busy"],
                            f"{what}: sweep before the range drained")
                bench.check(start["cycle"] > holds[0]["cycle"], f"{what}: sweep before the hold")
        else:
            bench.check(start is None, f"{what}: swept a window whose NC is clear")
        bench.check(done["cycle"] == copy["cycle"] + 1, f"{what}: done not after the copy")
        bench.check(done["epoch"] == (epoch + 1) & EPOCH_MASK, f"{what}: epoch")
        bench.check(bench.active_win[w] == new, f"{what}: window not live")
        bench.check(bench.get("rcfg_reg_op") == CMD_WINDOW, f"{what}: op is not WINDOW")
        bench.check(bench.active_win[other] == other_before, f"{what}: staged window {other} went live")
        bench.shadow_win[other] = dict(bench.active_win[other])
    bench.finish()


@cocotb.test()
async def test_maint_scopes(dut):
    """MAINT runs in the background with the scope it names and no holds."""
    bench = Bench(dut, 6)
    await bench.start()
    await bench.wait_init()
    cfg = bench.cfg
    bench.traffic.req_rate = 0.1
    # one core in domain 5, so that domain has a mask
    await run_move(bench, {1: 5}, "setup move")
    cases = [
        ({"scope": SCOPE_RANGE, "maint_base": 0x100, "maint_limit": 0x1FF, "maint_clean_inv": 1},
         {"llc": 0, "by_range": 1, "clean_only": 0, "base": 0x100, "limit": 0x1FF,
          "cores": cfg.all_cores}),
        ({"scope": SCOPE_RANGE, "maint_base": 0x0, "maint_limit": (1 << PAGE_W) - 1,
          "maint_clean_inv": 0},
         {"llc": 0, "by_range": 1, "clean_only": 1, "base": 0, "limit": (1 << PAGE_W) - 1,
          "cores": cfg.all_cores}),
        ({"scope": SCOPE_CORE, "arg": cfg.cores - 1, "maint_clean_inv": 1},
         {"llc": 0, "by_range": 0, "clean_only": 0, "base": 0, "limit": 0,
          "cores": 1 << (cfg.cores - 1)}),
        ({"scope": SCOPE_CORE, "arg": 0, "maint_clean_inv": 0},
         {"llc": 0, "by_range": 0, "clean_only": 1, "base": 0, "limit": 0, "cores": 1}),
        ({"scope": SCOPE_DOMAIN, "arg": 5, "maint_clean_inv": 1},
         {"llc": 0, "by_range": 0, "clean_only": 0, "base": 0, "limit": 0, "cores": 1 << 1}),
        ({"scope": SCOPE_DOMAIN, "arg": 0, "maint_clean_inv": 0},
         {"llc": 0, "by_range": 0, "clean_only": 1, "base": 0, "limit": 0,
          "cores": cfg.all_cores & ~(1 << 1)}),
    ]
    for i, (fields, scope) in enumerate(cases):
        epoch = bench.get("rcfg_reg_epoch")
        events = await bench.command(op=CMD_MAINT, **fields)
        what = f"maint case {i}"
        start = first(events, "start")
        bench.check(start is not None and start["scope"] == scope,
                    f"{what}: scope {start['scope'] if start else None} not {scope}")
        bench.check(count(events, "done") == 1 and count(events, "err") == 0, f"{what}: no done")
        for name in ["swap", "copy", "rcfg_ing_req_close", "hold", "snap"]:
            bench.check(count(events, name) == 0, f"{what}: MAINT produced {name}")
        bench.check(bench.get("rcfg_reg_epoch") == epoch, f"{what}: epoch changed")
        bench.check(bench.get("rcfg_reg_op") == CMD_MAINT, f"{what}: op")
        if start is not None:
            bench.check(first(events, "done")["cycle"] > first(events, "sweep_done")["cycle"],
                        f"{what}: done before the sweep ended")
    # a domain with no cores has nothing to sweep and completes at once
    events = await bench.command(op=CMD_MAINT, scope=SCOPE_DOMAIN, arg=6, maint_clean_inv=1)
    bench.check(count(events, "start") == 0 and count(events, "done") == 1,
                "MAINT of an empty domain")
    bench.finish()


def check_llc_maint(bench, events, what, base, limit, clean_inv):
    """One LLC MAINT: range scope on the slice alone, one snapshot after the walk, CMD_DONE once its
    writes are all in."""
    start = first(events, "start")
    sweep_done = first(events, "sweep_done")
    snap = first(events, "snap")
    done = first(events, "done")
    bench.check(None not in (start, sweep_done, snap, done), f"{what}: steps {names(events)}")
    if None in (start, sweep_done, snap, done):
        return None
    expected = {"llc": 1, "by_range": 1, "clean_only": int(not clean_inv), "base": base,
                "limit": limit, "cores": 0}
    bench.check(start["scope"] == expected, f"{what}: scope {start['scope']} not {expected}")
    bench.check(count(events, "snap") == 1 and count(events, "done") == 1, f"{what}: {names(events)}")
    bench.check(snap["cycle"] == sweep_done["cycle"] + 1, f"{what}: snapshot not right after the walk")
    bench.check(snap["sweep_writes"] <= snap["writes"], f"{what}: sweep writes outside the snapshot")
    bench.check(done["cycle"] > snap["cycle"], f"{what}: done before the snapshot")
    bench.check(done["snapshot_left"] == 0, f"{what}: done with {done['snapshot_left']} writes left")
    bench.check(done["sweep_writes_left"] == 0, f"{what}: done with sweep writes left")
    bench.check(count(events, "err") == 0, f"{what}: refused")
    for name in ["swap", "copy", "rcfg_ing_req_close", "hold"]:
        bench.check(count(events, name) == 0, f"{what}: LLC MAINT produced {name}")
    bench.check(bench.get("rcfg_reg_op") == CMD_MAINT, f"{what}: op")
    return {"walk": sweep_done["cycle"] - start["cycle"], "wait": done["cycle"] - snap["cycle"],
            "snapshot": snap["writes"], "sweep_writes": snap["sweep_writes"]}


@cocotb.test()
async def test_llc_maint(dut):
    """LLC MAINT over a range, clean and clean-invalidate, with memory writes in flight: the walker
    runs the slice scope, and CMD_DONE waits until every write of the snapshot has its B."""
    bench = Bench(dut, 12)
    await bench.start()
    await bench.reset()  # arms the checkers, which wait for a reset edge
    await bench.wait_init()
    bench.traffic.req_rate = 0.1
    bench.density = [0.5, 0.3]
    results = []
    cases = [(0x100, 0x1FF, 0, (10, 150), 0.05, 1.0), (0x0, (1 << PAGE_W) - 1, 1, (10, 150), 0.05, 0.7),
             (0x40, 0x40, 0, (400, 900), 0.0, 1.0), (0x10, 0x20, 1, (1, 3), 0.0, 1.0)]
    for i, (base, limit, clean_inv, life, rate, slot_free) in enumerate(cases):
        for memory in bench.memory:
            memory.life = life
            memory.rate = rate
        for bank in bench.banks:
            bank.slot_free = slot_free
        epoch = bench.get("rcfg_reg_epoch")
        events = await bench.command(op=CMD_MAINT, maint_llc=1, scope=SCOPE_RANGE, maint_base=base,
                                     maint_limit=limit, maint_clean_inv=clean_inv)
        what = f"LLC MAINT case {i}"
        results.append(check_llc_maint(bench, events, what, base, limit, clean_inv))
        bench.check(bench.get("rcfg_reg_epoch") == epoch, f"{what}: epoch changed")
        for bank in bench.banks:
            bench.check(bank.bi_made == 0, f"{what}: bank {bank.bank} made a BI")
    dut._log.info("LLC MAINT steps: %s", results)
    for memory in bench.memory:
        memory.rate = 0.0
    bench.finish()


@cocotb.test()
async def test_sweep_revisits_wait_for_room(dut):
    """Filter MAINTs whose lines lie in one sub-array of each bank (even sets of bank 0, odd sets of
    bank 1), every set of it needing a BI and the BIs living long, beside a traffic lane busy in most
    cycles. The sweep runs once with the trackers' room flag held high and once with it modelled,
    each from reset on the same seed. With the flag, no filter revisit is taken without room. Where a
    bank has more such sets than sweep BI entries, passes that find no entry are also at most a
    quarter of those without the flag, and urgent passes half. Last, an LLC MAINT whose revisits wait
    for writeback slots completes with the flag held low."""
    cfg = current_config()
    bench = Bench(dut, 13)
    await bench.start()
    runs = {}
    for held in (1, None):
        bench.rng = random.Random(13)
        await bench.reset()  # also arms the checkers, which wait for a reset edge
        await bench.wait_init()
        bench.density = [1.0]
        for bank in bench.banks:
            bank.lines_sub = bank.bank
            bank.bi_life = (40, 80)
            bank.traffic_busy = 0.8
            bank.traffic_stay = 0.5
            bank.room_held = held
        events = await bench.command(op=CMD_MAINT, scope=SCOPE_RANGE, maint_base=0,
                                     maint_limit=(1 << PAGE_W) - 1, maint_clean_inv=1)
        start = first(events, "start")
        sweep_done = first(events, "sweep_done")
        bench.check(start is not None and sweep_done is not None, f"room held {held}: no sweep")
        if start is not None and sweep_done is not None:
            runs[held] = {"cycles": sweep_done["cycle"] - start["cycle"],
                          "bis": sum(b.bi_made for b in bench.banks),
                          "no_room": sum(b.no_room for b in bench.banks),
                          "forced": sum(b.forced for b in bench.banks),
                          "passes": sum(sum(b.passes) for b in bench.banks)}
        bench.check(all(all(b.clean) for b in bench.banks), f"room held {held}: a set missed")
        for bank in bench.banks:
            bench.errors += bank.errors
            bank.errors = []
    dut._log.info("%s build, room flag held high and modelled: %s", cfg.name, runs)
    if 1 in runs and None in runs and cfg.rows > SWEEP_BI_MAX:
        held_high, modelled = runs[1], runs[None]
        bench.check(modelled["bis"] == held_high["bis"], f"BIs differ: {runs}")
        bench.check(4 * modelled["no_room"] <= held_high["no_room"], f"passes without an entry: {runs}")
        bench.check(2 * modelled["forced"] <= held_high["forced"], f"urgent passes: {runs}")

    bench.rng = random.Random(14)
    await bench.reset()
    await bench.wait_init()
    bench.density = [0.8, 0.5]
    for bank in bench.banks:
        bank.slot_free = 0.5
        bank.room_held = 0
    events = await bench.command(op=CMD_MAINT, maint_llc=1, scope=SCOPE_RANGE, maint_base=0,
                                 maint_limit=(1 << PAGE_W) - 1, maint_clean_inv=1)
    result = check_llc_maint(bench, events, "LLC MAINT with no room", 0, (1 << PAGE_W) - 1, 1)
    bench.check(sum(b.revisits for b in bench.banks) > 0, "LLC MAINT made no revisit")
    dut._log.info("LLC MAINT with the room flag low: %s", result)
    bench.finish()


@cocotb.test()
async def test_llc_maint_done_wait(dut):
    """CMD_DONE of an LLC MAINT waits for a snapshot write that outlives the walk by far, and a
    filter MAINT neither takes a snapshot nor waits on the memory masters."""
    bench = Bench(dut, 13)
    await bench.start()
    await bench.reset()  # arms the checkers, which wait for a reset edge
    await bench.wait_init()
    bench.density = []
    for memory in bench.memory:
        memory.life = (3000, 3000)
    bench.memory[1].write()
    events = await bench.command(op=CMD_MAINT, maint_llc=1, scope=SCOPE_RANGE, maint_base=0x5,
                                 maint_limit=0x9, maint_clean_inv=1)
    result = check_llc_maint(bench, events, "long write", 0x5, 0x9, 1)
    bench.check(result is not None and result["wait"] >= 3000 - result["walk"] - 20,
                f"long write: CMD_DONE did not wait for it, {result}")

    # a write joined after the snapshot is not waited for
    snaps = len(bench.find("snap"))
    bench.pending_cmd = {"op": CMD_MAINT, "maint_llc": 1, "scope": SCOPE_RANGE, "maint_base": 0,
                         "maint_limit": 0, "maint_clean_inv": 0}
    await bench.wait_for(lambda: len(bench.find("snap")) > snaps, 5000, "snapshot")
    bench.memory[0].write()
    await bench.wait_for(lambda: bench.get("rcfg_reg_busy") == 0, 200, "LLC MAINT done")
    bench.check(bench.memory[0].writes, "the late write ended before CMD_DONE, test is void")
    await bench.cycles(2)

    # a filter MAINT with the busy held high completes anyway
    for memory in bench.memory:
        memory.life = (20000, 20000)
        memory.write()
        memory.snap()
    events = await bench.command(op=CMD_MAINT, maint_llc=0, scope=SCOPE_RANGE, maint_base=0x5,
                                 maint_limit=0x9, maint_clean_inv=1)
    done = first(events, "done")
    bench.check(done is not None and count(events, "snap") == 0, "filter MAINT")
    bench.check(done is not None and done["snapshot_left"] > 0, "filter MAINT waited for the memory masters")
    start = first(events, "start")
    bench.check(start is not None and start["scope"]["llc"] == 0, "filter MAINT ran the slice scope")

    # TARGET is ignored outside MAINT
    result = await run_move(bench, {1: 3}, "MOVE with TARGET set", maint_llc=1)
    bench.check(result is not None, "MOVE with TARGET set failed")
    bench.finish()


@cocotb.test()
async def test_llc_maint_refusals(dut):
    """An LLC MAINT with a scope other than range, or a range with base above limit, is refused as
    class 7 and starts nothing. The engine then runs an LLC MAINT normally."""
    bench = Bench(dut, 14)
    await bench.start()
    await bench.reset()  # arms the checkers, which wait for a reset edge
    await bench.wait_init()
    epoch = bench.get("rcfg_reg_epoch")
    for scope, arg in [(SCOPE_CORE, 0), (SCOPE_CORE, 1), (SCOPE_DOMAIN, 0), (SCOPE_DOMAIN, 3),
                       (SCOPE_RESERVED, 0)]:
        events = await bench.command(op=CMD_MAINT, maint_llc=1, scope=scope, arg=arg,
                                     maint_clean_inv=1)
        check_refused(bench, events, f"LLC MAINT scope {scope} arg {arg}", epoch)
    events = await bench.command(op=CMD_MAINT, maint_llc=1, scope=SCOPE_RANGE, maint_base=0x21,
                                 maint_limit=0x20)
    check_refused(bench, events, "LLC MAINT base above limit", epoch)
    bench.check(bench.get("rcfg_reg_op") == CMD_MAINT, "op does not show the refused MAINT")
    events = await bench.command(op=CMD_MAINT, maint_llc=1, scope=SCOPE_RANGE, maint_base=0x20,
                                 maint_limit=0x20)
    check_llc_maint(bench, events, "LLC MAINT after refusals", 0x20, 0x20, 0)
    bench.finish()


@cocotb.test()
async def test_walker_coverage(dut):
    """Sweeps with many revisits and with none: every set of both banks passes clean, none twice at
    once, at most one pass per two cycles per bank."""
    bench = Bench(dut, 7)
    await bench.start()
    await bench.wait_init()
    cfg = bench.cfg
    stats = []
    for density, traffic_busy, bi_life in [([0.9, 0.6, 0.3], 0.6, (40, 120)), ([], 0.0, (20, 60)),
                                           ([0.5], 0.5, (20, 60))]:
        bench.density = density
        for bank in bench.banks:
            bank.traffic_busy = traffic_busy
            bank.bi_life = bi_life
        events = await bench.command(op=CMD_MAINT, scope=SCOPE_RANGE, maint_base=0,
                                     maint_limit=(1 << PAGE_W) - 1, maint_clean_inv=1)
        start = first(events, "start")
        sweep_done = first(events, "sweep_done")
        bench.check(start is not None and sweep_done is not None, "sweep did not run")
        if start is None or sweep_done is None:
            continue
        passes = sum(sum(b.passes) for b in bench.banks)
        stats.append({"density": density, "cycles": sweep_done["cycle"] - start["cycle"],
                      "passes": passes, "revisits": sum(b.revisits for b in bench.banks),
                      "max_flight": max(b.max_flight for b in bench.banks)})
        for bank in bench.banks:
            bench.check(all(bank.clean), f"bank {bank.bank}: a set missed")
            bench.check(all(p >= 1 for p in bank.passes), f"bank {bank.bank}: a set never passed")
        if not density and traffic_busy == 0.0:
            # unloaded: one pass every two cycles per bank, plus the pipeline tail
            bench.check(stats[-1]["cycles"] <= cfg.sets * 2 + 12,
                        f"unloaded sweep took {stats[-1]['cycles']} cycles")
            bench.check(stats[-1]["max_flight"] >= min(2, cfg.sets),
                        "the walker waits for each pass")
    dut._log.info("sweep statistics (%s build): %s", cfg.name, stats)
    bench.finish()


@cocotb.test()
async def test_reset_mid_command(dut):
    """Reset in the drain, sweep and settle of a MOVE and in the hold of a WINDOW, then a clean run."""
    bench = Bench(dut, 8)
    await bench.start()
    await bench.wait_init()
    cfg = bench.cfg
    bench.traffic.req_rate = 0.1
    for phase in ["drain", "sweep", "settle", "window"]:
        bench.traffic.req_rate = 0.1
        if phase == "window":
            bench.shadow_win[2] = {"base": 0x300, "limit": 0x3FF, "nc": 1}
            bench.window_ranges = window_ranges(bench.active_win[2], bench.shadow_win[2])
            bench.traffic.page_pool = [0x300]
            bench.traffic.life = (200, 400)
            bench.pending_cmd = {"op": CMD_WINDOW, "window": 2}
            await bench.wait_for(lambda: bench.get("rcfg_trk_range") != 0, 20, "hold")
        else:
            bench.shadow_dmask = move_masks(bench, {1: 3})
            bench.traffic.core_rate = {1: 0.8}
            bench.traffic.life = (200, 400) if phase == "drain" else (10, 100)
            bench.bi_life = (300, 400) if phase == "settle" else (20, 60)
            sparse = [0.01] if cfg.sets > 64 else [1.0]
            bench.density = sparse if phase == "settle" else [0.5]
            for bank in bench.banks:
                bank.bi_life = bench.bi_life
            bench.pending_cmd = {"op": CMD_MOVE}
            await bench.wait_for(lambda: bench.get("rcfg_ing_req_close") != 0, 20, "close")
            if phase in ("sweep", "settle"):
                await bench.wait_for(lambda: bench.sweep_open, 3000, "sweep start")
            if phase == "sweep":
                await bench.cycles(cfg.sets // 2 + 5)
            if phase == "settle":
                await bench.wait_for(lambda: not bench.sweep_open, 20000, "sweep end")
                await bench.cycles(5)
        bench.check(bench.get("rcfg_reg_busy") == 1, f"reset in {phase}: command not running")
        await bench.reset()
        bench.traffic.core_rate = {}
        bench.check(bench.get("swp_init_done") == 0, f"reset in {phase}: init walk skipped")
        await bench.wait_init()
        bench.check(bench.get("rcfg_reg_epoch") == 0 and bench.get("rcfg_reg_op") == 0,
                    f"reset in {phase}: epoch or op kept")
        # an access in the first cycle after init
        result = await run_move(bench, {2: 4}, f"move after reset in {phase}")
        bench.check(result is not None, f"reset in {phase}: MOVE after reset failed")
        await bench.reset()
        await bench.wait_init()
    bench.finish()


@cocotb.test()
async def test_move_budget(dut):
    """MOVE of one core with 1,024 tracked lines, half dirty, while the other cores send requests.
    The bank model's sweep BI lifetimes stand in for snoop and writeback times."""
    bench = Bench(dut, 9)
    bench.bi_life = (30, 60)
    await bench.start()
    await bench.wait_init()
    cfg = bench.cfg
    lines = min(1024, cfg.sets * NUM_BANKS * 16)
    bench.density = [lines / (cfg.sets * NUM_BANKS)] if lines < cfg.sets * NUM_BANKS else [1.0]
    bench.traffic.req_rate = 0.05
    bench.traffic.core_rate = {5 % cfg.cores: 0.5}
    await bench.cycles(100)
    bench.traffic.core_rate = {}
    result = await run_move(bench, {5 % cfg.cores: 2}, "budget move")
    dut._log.info("MOVE budget (%s build, %d lines): %s", cfg.name, lines, result)
    if cfg.name == "full":
        bench.check(result is not None and result["total"] <= 6000, f"MOVE took {result}")
    bench.finish()


@cocotb.test(skip=os.environ.get("RWZ_LONG_TESTS") != "1")
async def test_epoch_wrap(dut):
    """The epoch wraps from 0xFFFF to 0. It takes 65,537 commands (over two minutes), so it runs only
    when long tests are asked for."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.wait_init()
    for _ in range(EPOCH_MASK):
        bench.pending_cmd = {"op": CMD_MOVE}
        await bench.cycles(5)
    bench.check(bench.get("rcfg_reg_epoch") == EPOCH_MASK, "epoch did not reach 0xFFFF")
    result = await run_move(bench, {1: 1}, "move at the wrap")
    bench.check(result is not None and bench.get("rcfg_reg_epoch") == 0, "epoch did not wrap to 0")
    bench.events = []
    bench.finish()


@cocotb.test()
async def test_sweep_lag_revisits(dut):
    """Filter MAINTs back to back whose last rows need many revisits, beside a traffic lane busy in
    nearly every cycle and often kept on one sub-array. One cursor's revisits come back after the
    other has finished, so the done flags toggle. No cursor may be owed 16 cycles or more."""
    bench = Bench(dut, 12)
    await bench.start()
    await bench.wait_init()
    cfg = bench.cfg
    owed = dut.u_sweep.u_lag_chk.owed_q
    largest = [0]

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            word = int(owed.value)
            for index in range(NUM_BANKS * SUBARRAYS):
                largest[0] = max(largest[0], (word >> (8 * index)) & 0xFF)

    cocotb.start_soon(watch())
    sweeps = []
    for round_idx in range(400):
        bench.density = [bench.rng.uniform(0.5, 1.0) for _ in range(bench.rng.randint(2, 12))]
        for bank in bench.banks:
            bank.traffic_busy = bench.rng.choice([0.9, 1.0])
            bank.traffic_stay = bench.rng.choice([0.0, 0.8, 0.95])
            bank.dense_rows = 2
            bank.bi_life = bench.rng.choice([(4, 12), (8, 30), (20, 60)])
        if round_idx % 4 < 2:
            fields = {"scope": SCOPE_RANGE, "maint_base": 0, "maint_limit": (1 << PAGE_W) - 1}
        else:
            fields = {"scope": SCOPE_DOMAIN, "arg": 0}
        events = await bench.command(op=CMD_MAINT, maint_clean_inv=round_idx % 2, **fields)
        start = first(events, "start")
        sweep_done = first(events, "sweep_done")
        bench.check(start is not None and sweep_done is not None, f"round {round_idx}: no sweep")
        if start is not None and sweep_done is not None:
            sweeps.append((sweep_done["cycle"] - start["cycle"],
                           sum(b.revisits for b in bench.banks)))
    dut._log.info("%s build: %d sweeps, %d cycles and %d revisits in all, largest lag %d cycles",
                  cfg.name, len(sweeps), sum(c for c, _ in sweeps), sum(r for _, r in sweeps),
                  largest[0])
    bench.check(largest[0] < 16, f"a cursor was owed {largest[0]} cycles")
    bench.finish()
