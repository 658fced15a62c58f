import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

NUM_CORES = 16
NUM_BANKS = 2
LINE_W = 34
PAGE_W = 28
BEAT_W = 256
TRK_W = 6
WB_SLOT_W = 6
REQ_W = 2 + 4 + LINE_W
REL_W = 1 + 2 + LINE_W + 1 + BEAT_W
SRSP_W = 3 + 1 + 7 + 1 + BEAT_W
PIECE_W = 1 + 4 + LINE_W
ING_REQ_W = 1 + 1 + 4 + 4 + 2 + 4 + LINE_W
ING_SRSP_W = 4 + SRSP_W
RANGE_W = 1 + 2 * PAGE_W
WB_W = LINE_W + TRK_W + 1 + 1 + BEAT_W
ING_REL_W = 4 + 1 + 2 + LINE_W + WB_SLOT_W
ERR_W = 3 + 5 + 1 + LINE_W + 4 + 4 + 7

SRSP_SHARED, SRSP_DATA_SHARED = 1, 2
REL_WRITE_BACK, REL_EVICT = 0, 1


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def pack_req(opcode, req_id, line):
    return (opcode << 38) | (req_id << 34) | line


def unpack_ing_req(value):
    return {"byp": field(value, 49, 1), "byp_write": field(value, 48, 1), "piece": field(value, 44, 4),
            "core": field(value, 40, 4), "opcode": field(value, 38, 2), "id": field(value, 34, 4),
            "line": field(value, 0, LINE_W)}


def pack_piece(write, piece, line):
    return (write << 38) | (piece << 34) | line


def pack_rel(opcode, rel_id, line, last, data):
    return (((((opcode << 2 | rel_id) << LINE_W | line) << 1) | last) << BEAT_W) | data


def pack_srsp(kind, dirty, tag, last, data):
    return ((((kind << 1 | dirty) << 7 | tag) << 1 | last) << BEAT_W) | data


def pack_range(valid, base, limit):
    return (valid << (2 * PAGE_W)) | (base << PAGE_W) | limit


def line_in_page(rng, page, bank):
    return (page << 6) | (rng.randrange(32) << 1) | bank


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        for name in ["swp_ing_init_done", "core_node_req_valid", "core_node_req", "core_node_rel_valid",
                     "core_node_rel", "core_node_srsp_valid", "core_node_srsp", "byp_ing_piece_valid",
                     "byp_ing_piece", "rcfg_ing_req_close", "rcfg_ing_drain_prio", "rcfg_ing_hold",
                     "pipe_ing_req_ready", "pipe_ing_rel_ready", "rtr_ing_relcomp_space", "rtr_ing_rel_over",
                     "mem_ing_wb_ready", "mem_ing_wb_slot", "snp_ing_srsp_ready"]:
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.swp_ing_init_done.value = 1
        dut.rtr_ing_relcomp_space.value = (1 << NUM_CORES) - 1
        await FallingEdge(dut.clk)

    async def tick(self):
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.cycle += 1


@cocotb.test()
async def read_reaches_stage_a_next_cycle(dut):
    """A request accepted in cycle 0 is offered to stage A in cycle 1."""
    bench = Bench(dut, 1)
    await bench.reset()
    dut.pipe_ing_req_ready.value = 0b11
    await bench.tick()
    line = (0x1234 << 6) | 1
    dut.core_node_req_valid.value = 1 << 5
    dut.core_node_req.value = pack_req(1, 9, line) << (5 * REQ_W)
    await ReadOnly()
    assert (int(dut.node_core_req_ready.value) >> 5) & 1, "REQ ready low on an idle port"
    await FallingEdge(dut.clk)
    dut.core_node_req_valid.value = 0
    await ReadOnly()
    assert int(dut.ing_pipe_req_valid.value) == 0b10, "request not offered to bank 1 in the next cycle"
    offer = unpack_ing_req(field(int(dut.ing_pipe_req.value), ING_REQ_W, ING_REQ_W))
    assert offer == {"byp": 0, "byp_write": 0, "piece": 0, "core": 5, "opcode": 1, "id": 9, "line": line}, offer
    await FallingEdge(dut.clk)


@cocotb.test()
async def req_ready_is_registered_and_conservative(dut):
    """With one bank queue of a core full, REQ ready is low whatever bank the offer names, and it
    never changes inside a cycle. Nothing is lost and each bank keeps the core's order."""
    bench = Bench(dut, 2)
    await bench.reset()
    dut.pipe_ing_req_ready.value = 0b10  # bank 0 stalls
    sent = []
    core = 3
    # four fill bank 0, then a bank-1 offer must still wait, since ready cannot look at its address
    offers = [(0x100 << 6) | (i << 1) for i in range(4)] + [(0x200 << 6) | 1] + \
        [(0x100 << 6) | (i << 1) for i in range(4, 6)]
    index = 0
    for _ in range(30):
        line = offers[min(index, len(offers) - 1)]
        dut.core_node_req_valid.value = (1 << core) if index < len(offers) else 0
        dut.core_node_req.value = pack_req(0, index % 16, line) << (core * REQ_W)
        await ReadOnly()
        ready_now = (int(dut.node_core_req_ready.value) >> core) & 1
        if index < len(offers) and ready_now:
            sent.append((index % 16, line))
            index += 1
        await FallingEdge(dut.clk)
    assert index == 4, f"{index} requests taken while bank 0 stalls, expected 4 (its queue depth)"
    dut.pipe_ing_req_ready.value = 0b11
    got = []
    for _ in range(40):
        if index < len(offers):
            dut.core_node_req_valid.value = 1 << core
            dut.core_node_req.value = pack_req(0, index % 16, offers[index]) << (core * REQ_W)
        else:
            dut.core_node_req_valid.value = 0
        await ReadOnly()
        if index < len(offers) and (int(dut.node_core_req_ready.value) >> core) & 1:
            sent.append((index % 16, offers[index]))
            index += 1
        valid = int(dut.ing_pipe_req_valid.value)
        for b in range(NUM_BANKS):
            if (valid >> b) & 1:
                offer = unpack_ing_req(field(int(dut.ing_pipe_req.value), b * ING_REQ_W, ING_REQ_W))
                got.append((offer["id"], offer["line"]))
        await FallingEdge(dut.clk)
    dut.core_node_req_valid.value = 0
    assert sorted(got) == sorted(sent), f"sent {sent}, stage A got {got}"
    for bank in range(NUM_BANKS):
        assert [g for g in got if g[1] & 1 == bank] == [s for s in sent if s[1] & 1 == bank]


@cocotb.test()
async def random_requests_holds_priority_and_pieces(dut):
    """Random requests from every core and bypass pieces on both banks, with random stage A readies,
    range holds and drain priority. Every request and piece reaches stage A once, in order per core
    and bank, nothing held is granted (the bound checker also watches this), and a waiting piece
    passes at most sixteen core grants."""
    bench = Bench(dut, 3)
    await bench.reset()
    rng = bench.rng
    pages = [0x40, 0x41, 0x80, 0x81]
    pending = {c: [] for c in range(NUM_CORES)}
    sent = {(c, b): [] for c in range(NUM_CORES) for b in range(NUM_BANKS)}
    got = {(c, b): [] for c in range(NUM_CORES) for b in range(NUM_BANKS)}
    pieces_sent = {b: [] for b in range(NUM_BANKS)}
    pieces_got = {b: [] for b in range(NUM_BANKS)}
    piece_offer = [None, None]
    piece_count = 0
    hold = [0, 0]
    hold_prev = [0, 0]
    hold_pages = set()
    prio = 0
    passed = [0, 0]
    worst_pass = 0
    cycles = 3000
    for cycle in range(cycles + 400):
        active = cycle < cycles
        # stimulus
        valid = 0
        payload = 0
        for c in range(NUM_CORES):
            if active and not pending[c] and rng.random() < 0.3:
                bank = rng.randrange(2)
                line = line_in_page(rng, rng.choice(pages), bank)
                pending[c] = [(rng.randrange(3), rng.randrange(16), line)]
            if pending[c]:
                valid |= 1 << c
                payload |= pack_req(*pending[c][0]) << (c * REQ_W)
        dut.core_node_req_valid.value = valid
        dut.core_node_req.value = payload
        piece_valid = 0
        piece_payload = 0
        for b in range(NUM_BANKS):
            if piece_offer[b] is None and active and rng.random() < 0.2:
                piece_offer[b] = (rng.randrange(2), piece_count % 16, line_in_page(rng, rng.choice(pages), b))
                piece_count += 1
            if piece_offer[b] is not None:
                piece_valid |= 1 << b
                piece_payload |= pack_piece(*piece_offer[b]) << (b * PIECE_W)
        dut.byp_ing_piece_valid.value = piece_valid
        dut.byp_ing_piece.value = piece_payload
        dut.pipe_ing_req_ready.value = rng.getrandbits(2) if rng.random() < 0.7 else 0b11
        if cycle % 97 == 0:
            hold_prev = hold
            if active and rng.random() < 0.6:
                page = rng.choice(pages)
                hold = [pack_range(1, page, page), 0]
                hold_pages = {page}
            else:
                hold = [0, 0]
                hold_pages = set()
            dut.rcfg_ing_hold.value = hold[0] | (hold[1] << RANGE_W)
            hold_changed = cycle
        if cycle % 131 == 0:
            prio = rng.getrandbits(NUM_CORES) & rng.getrandbits(NUM_CORES) if active else 0
            dut.rcfg_ing_drain_prio.value = prio
            prio_changed = cycle

        await ReadOnly()
        ready = int(dut.node_core_req_ready.value)
        for c in range(NUM_CORES):
            if (valid >> c) & 1 and (ready >> c) & 1:
                request = pending[c].pop()
                sent[(c, request[2] & 1)].append(request)
        offer_valid = int(dut.ing_pipe_req_valid.value)
        stage_ready = int(dut.pipe_ing_req_ready.value)
        piece_ready = int(dut.ing_byp_piece_ready.value)
        for b in range(NUM_BANKS):
            if (offer_valid >> b) & 1 and (stage_ready >> b) & 1:
                offer = unpack_ing_req(field(int(dut.ing_pipe_req.value), b * ING_REQ_W, ING_REQ_W))
                if offer["byp"]:
                    assert (piece_ready >> b) & 1, "piece moved without its ready"
                    pieces_got[b].append((offer["byp_write"], offer["piece"], offer["line"]))
                    piece_offer[b] = None
                    passed[b] = 0
                else:
                    page = offer["line"] >> 6
                    if cycle > hold_changed + 1 and page in hold_pages:
                        assert False, f"cycle {cycle}: request to held page {page:#x} granted"
                    got[(offer["core"], b)].append((offer["opcode"], offer["id"], offer["line"]))
                    if piece_offer[b] is not None and cycle > prio_changed + 1 and prio == 0:
                        passed[b] += 1
                        worst_pass = max(worst_pass, passed[b])
        for b in range(NUM_BANKS):
            if (piece_ready >> b) & 1:
                pieces_sent[b].append(piece_offer[b] if piece_offer[b] is not None else pieces_got[b][-1])
        await FallingEdge(dut.clk)
    dut.core_node_req_valid.value = 0
    for key in sent:
        assert got[key] == sent[key], f"core {key[0]} bank {key[1]}: sent {sent[key][:4]}, got {got[key][:4]}"
    total = sum(len(v) for v in sent.values())
    assert total > 3000, f"only {total} requests moved"
    for b in range(NUM_BANKS):
        assert len(pieces_got[b]) > 100, f"only {len(pieces_got[b])} pieces moved on bank {b}"
        assert len(set(p[1] for p in pieces_got[b])) > 1
    assert worst_pass <= NUM_CORES, f"a piece waited through {worst_pass} core grants"
    assert int(dut.ing_rcfg_queued_cores.value) == 0


@cocotb.test()
async def hold_covers_queued_requests(dut):
    """A hold raised while a request waits in its queue stops it, other pages still go, and the
    held request leaves when the hold drops."""
    bench = Bench(dut, 4)
    await bench.reset()
    dut.pipe_ing_req_ready.value = 0
    held_line = (0x77 << 6) | (3 << 1)
    free_line = (0x78 << 6) | (5 << 1)
    dut.core_node_req_valid.value = 1 << 1
    dut.core_node_req.value = pack_req(0, 1, held_line) << (1 * REQ_W)
    await bench.tick()
    dut.core_node_req.value = pack_req(0, 2, free_line) << (2 * REQ_W)
    dut.core_node_req_valid.value = 1 << 2
    await bench.tick()
    dut.core_node_req_valid.value = 0
    assert (int(dut.ing_rcfg_queued_cores.value) >> 1) & 1, "queued core 1 not reported"
    dut.rcfg_ing_hold.value = pack_range(1, 0x70, 0x77) << RANGE_W
    await bench.tick()
    dut.pipe_ing_req_ready.value = 0b01
    lines = []
    for _ in range(20):
        await ReadOnly()
        if int(dut.ing_pipe_req_valid.value) & 1:
            lines.append(unpack_ing_req(field(int(dut.ing_pipe_req.value), 0, ING_REQ_W))["line"])
        await FallingEdge(dut.clk)
    assert lines == [free_line], f"granted {lines} under the hold"
    dut.rcfg_ing_hold.value = 0
    for _ in range(5):
        await ReadOnly()
        if int(dut.ing_pipe_req_valid.value) & 1:
            lines.append(unpack_ing_req(field(int(dut.ing_pipe_req.value), 0, ING_REQ_W))["line"])
        await FallingEdge(dut.clk)
    assert lines == [free_line, held_line], f"granted {lines} after the hold dropped"
    for _ in range(3):
        await bench.tick()
    assert int(dut.ing_rcfg_queued_cores.value) == 0


@cocotb.test()
async def close_and_drain_priority(dut):
    """A closed core's REQ ready drops in the next cycle, and its queued requests win the arbiter
    while drain priority is set."""
    bench = Bench(dut, 5)
    await bench.reset()
    dut.pipe_ing_req_ready.value = 0
    payload = 0
    for c in range(NUM_CORES):
        payload |= pack_req(0, c, (0x300 + c) << 6) << (c * REQ_W)
    dut.core_node_req.value = payload
    dut.core_node_req_valid.value = (1 << NUM_CORES) - 1
    await bench.tick()
    dut.core_node_req_valid.value = 0
    dut.rcfg_ing_req_close.value = 1 << 9
    dut.rcfg_ing_drain_prio.value = 1 << 9
    await bench.tick()
    await ReadOnly()
    assert not (int(dut.node_core_req_ready.value) >> 9) & 1, "closed core still ready"
    assert (int(dut.node_core_req_ready.value) >> 8) & 1, "open core not ready"
    await FallingEdge(dut.clk)
    dut.pipe_ing_req_ready.value = 0b01
    await ReadOnly()
    first = unpack_ing_req(field(int(dut.ing_pipe_req.value), 0, ING_REQ_W))
    assert first["core"] == 9, f"core {first['core']} granted ahead of the draining core"
    await FallingEdge(dut.clk)
    dut.rcfg_ing_req_close.value = 0
    dut.rcfg_ing_drain_prio.value = 0


@cocotb.test()
async def release_space_and_limit_error(dut):
    """A new release waits for RelComp space, beat 1 of a WriteBack does not, the accept pulse marks
    first transfers only, and the router's limit report is logged with the release's line."""
    bench = Bench(dut, 6)
    await bench.reset()
    dut.mem_ing_wb_ready.value = 0b11
    dut.pipe_ing_rel_ready.value = 0b11
    core = 4
    line = (0x55 << 6) | 1
    dut.core_node_rel_valid.value = 1 << core
    dut.core_node_rel.value = pack_rel(REL_WRITE_BACK, 2, line, 0, 0xAB) << (core * REL_W)
    await ReadOnly()
    assert (int(dut.node_core_rel_ready.value) >> core) & 1
    assert (int(dut.ing_rtr_rel_accept.value) >> core) & 1, "first transfer not reported"
    await FallingEdge(dut.clk)
    dut.rtr_ing_relcomp_space.value = 0
    dut.core_node_rel.value = pack_rel(REL_WRITE_BACK, 2, line, 1, 0xCD) << (core * REL_W)
    await ReadOnly()
    assert (int(dut.node_core_rel_ready.value) >> core) & 1, "beat 1 held by the RelComp space"
    assert not (int(dut.ing_rtr_rel_accept.value) >> core) & 1, "beat 1 reported as a new release"
    await FallingEdge(dut.clk)
    dut.rtr_ing_rel_over.value = 0
    dut.core_node_rel.value = pack_rel(REL_EVICT, 3, line + 2, 1, 0) << (core * REL_W)
    wb_beats = []
    rel_seen = []
    for _ in range(12):
        await ReadOnly()
        assert not (int(dut.node_core_rel_ready.value) >> core) & 1, "new release taken without space"
        if int(dut.ing_mem_wb_valid.value) & 0b10:
            wb_beats.append(field(int(dut.ing_mem_wb.value), WB_W, WB_W) & 0xFF)
        if int(dut.ing_pipe_rel_valid.value) & 0b10:
            rel_seen.append(1)
        await FallingEdge(dut.clk)
    assert wb_beats == [0xAB, 0xCD], f"writeback beats {wb_beats}"
    assert rel_seen == [1]
    dut.rtr_ing_relcomp_space.value = 1 << core
    await ReadOnly()
    assert (int(dut.node_core_rel_ready.value) >> core) & 1
    await FallingEdge(dut.clk)
    dut.core_node_rel_valid.value = 0
    dut.rtr_ing_rel_over.value = 1 << core
    await bench.tick()
    dut.rtr_ing_rel_over.value = 0
    logged = None
    for _ in range(40):
        await ReadOnly()
        if int(dut.ing_err_valid.value):
            logged = int(dut.ing_err.value)
        await FallingEdge(dut.clk)
        if logged is not None:
            break
    assert logged is not None, "limit report not logged"
    assert field(logged, ERR_W - 3, 3) == 3, "not a protocol error"
    assert field(logged, ERR_W - 8, 5) == 1, "count is not one"
    assert field(logged, 4 + 4 + 7, LINE_W) == line + 2, "wrong line logged"
    assert field(logged, 4 + 7, 4) == core, "wrong core logged"


@cocotb.test()
async def snoop_answer_beats_stay_together(dut):
    """A data answer leaves toward its bank's snoop engine with beat 1 right behind beat 0, through
    the output queue, under random engine backpressure and competing answers."""
    bench = Bench(dut, 7)
    await bench.reset()
    rng = bench.rng
    answers = {c: [] for c in range(NUM_CORES)}
    for c in range(NUM_CORES):
        for n in range(6):
            bank = rng.randrange(2)
            tag = (bank << 6) | rng.randrange(64)
            if rng.random() < 0.5:
                answers[c].append([(SRSP_DATA_SHARED, 1, tag, 0, (c << 16) | (n << 8) | 0),
                                   (SRSP_DATA_SHARED, 1, tag, 1, (c << 16) | (n << 8) | 1)])
            else:
                answers[c].append([(SRSP_SHARED, 0, tag, 1, 0)])
    expected = {(c, b): [] for c in range(NUM_CORES) for b in range(NUM_BANKS)}
    for c in range(NUM_CORES):
        for answer in answers[c]:
            expected[(c, answer[0][2] >> 6)].append(answer)
    beats = [(c, beat) for c in range(NUM_CORES) for answer in answers[c] for beat in answer]
    queue = {c: [beat for answer in answers[c] for beat in answer] for c in range(NUM_CORES)}
    got = {(c, b): [] for c in range(NUM_CORES) for b in range(NUM_BANKS)}
    middle = [None, None]
    for _ in range(600):
        valid = 0
        payload = 0
        for c in range(NUM_CORES):
            if queue[c] and rng.random() < 0.7:
                valid |= 1 << c
                payload |= pack_srsp(*queue[c][0]) << (c * SRSP_W)
        dut.core_node_srsp_valid.value = valid
        dut.core_node_srsp.value = payload
        dut.snp_ing_srsp_ready.value = rng.getrandbits(2)
        await ReadOnly()
        ready = int(dut.node_core_srsp_ready.value)
        for c in range(NUM_CORES):
            if (valid >> c) & 1 and (ready >> c) & 1:
                queue[c].pop(0)
        out_valid = int(dut.ing_snp_srsp_valid.value)
        out_ready = int(dut.snp_ing_srsp_ready.value)
        for b in range(NUM_BANKS):
            value = field(int(dut.ing_snp_srsp.value), b * ING_SRSP_W, ING_SRSP_W)
            if middle[b] is not None:
                assert (out_valid >> b) & 1, f"bank {b}: beat 1 not right behind beat 0"
            if (out_valid >> b) & 1 and (out_ready >> b) & 1:
                core = value >> SRSP_W
                srsp = field(value, 0, SRSP_W)
                beat = (field(srsp, BEAT_W + 9, 3), field(srsp, BEAT_W + 8, 1), field(srsp, BEAT_W + 1, 7),
                        field(srsp, BEAT_W, 1), field(srsp, 0, BEAT_W))
                if middle[b] is not None:
                    assert core == middle[b][0], "beats of two answers interleaved"
                    got[(core, b)][-1].append(beat)
                else:
                    got[(core, b)].append([beat])
                middle[b] = None if beat[3] else (core, beat)
        await FallingEdge(dut.clk)
    dut.core_node_srsp_valid.value = 0
    assert len(beats) > 100
    for key in expected:
        assert got[key] == expected[key], f"core {key[0]} bank {key[1]}: {got[key][:2]} != {expected[key][:2]}"


@cocotb.test()
async def random_releases_reach_buffer_before_lookup(dut):
    """Random WriteBacks and Evicts from every core under random writeback-buffer and stage A
    readies. Each release reaches stage A once, a WriteBack only after both its beats were taken by
    the writeback buffer, and the beats of one line stay together and in order."""
    bench = Bench(dut, 8)
    await bench.reset()
    rng = bench.rng
    to_send = {c: [] for c in range(NUM_CORES)}
    beats_of = {}  # (core, line) -> beats expected in the buffer
    landed = {}  # line -> cycles at which its beat 1 entered the buffer
    slots_of = {}  # line -> buffer slots given for its beat 0
    offered = []
    written = {b: [] for b in range(NUM_BANKS)}
    count = 0
    for cycle in range(2500):
        valid = 0
        payload = 0
        for c in range(NUM_CORES):
            if cycle < 2000 and not to_send[c] and rng.random() < 0.2:
                line = (rng.randrange(1 << 20) << 1) | rng.randrange(2)
                rel_id = count % 4
                count += 1
                if rng.random() < 0.6:
                    data = [rng.getrandbits(64), rng.getrandbits(64)]
                    to_send[c] = [pack_rel(REL_WRITE_BACK, rel_id, line, 0, data[0]),
                                  pack_rel(REL_WRITE_BACK, rel_id, line, 1, data[1])]
                    beats_of[(c, line)] = data
                else:
                    to_send[c] = [pack_rel(REL_EVICT, rel_id, line, 1, 0)]
            if to_send[c]:
                valid |= 1 << c
                payload |= to_send[c][0] << (c * REL_W)
        dut.core_node_rel_valid.value = valid
        dut.core_node_rel.value = payload
        dut.mem_ing_wb_ready.value = rng.getrandbits(2)
        slots = [rng.getrandbits(WB_SLOT_W) for _ in range(NUM_BANKS)]
        dut.mem_ing_wb_slot.value = (slots[1] << WB_SLOT_W) | slots[0]
        dut.pipe_ing_rel_ready.value = rng.getrandbits(2)
        await ReadOnly()
        ready = int(dut.node_core_rel_ready.value)
        for c in range(NUM_CORES):
            if (valid >> c) & 1 and (ready >> c) & 1:
                to_send[c].pop(0)
        wb_valid = int(dut.ing_mem_wb_valid.value)
        wb_ready = int(dut.mem_ing_wb_ready.value)
        rel_valid = int(dut.ing_pipe_rel_valid.value)
        rel_ready = int(dut.pipe_ing_rel_ready.value)
        for b in range(NUM_BANKS):
            if (wb_valid >> b) & 1 and (wb_ready >> b) & 1:
                beat = field(int(dut.ing_mem_wb.value), b * WB_W, WB_W)
                line = beat >> (BEAT_W + 2 + TRK_W)
                last = field(beat, BEAT_W, 1)
                assert field(beat, BEAT_W + 1, 1), f"WriteBack beat of {line:#x} joined on arrival"
                written[b].append((line, last, field(beat, 0, BEAT_W)))
                if last:
                    landed.setdefault(line, []).append(cycle)
                else:
                    slots_of.setdefault(line, []).append(slots[b])
            if (rel_valid >> b) & 1 and (rel_ready >> b) & 1:
                rel = field(int(dut.ing_pipe_rel.value), b * ING_REL_W, ING_REL_W)
                core, opcode = rel >> (ING_REL_W - 4), field(rel, ING_REL_W - 5, 1)
                line, slot = field(rel, WB_SLOT_W, LINE_W), field(rel, 0, WB_SLOT_W)
                offered.append((cycle, core, opcode, line, slot))
        await FallingEdge(dut.clk)
    dut.core_node_rel_valid.value = 0
    # pair the beats of each bank and note when each line landed
    for b in range(NUM_BANKS):
        assert len(written[b]) % 2 == 0, f"bank {b}: a line was split"
        for first, second in zip(written[b][0::2], written[b][1::2]):
            assert first[1] == 0 and second[1] == 1 and first[0] == second[0], "beats out of order"
    lines_written = {}
    for b in range(NUM_BANKS):
        for first, second in zip(written[b][0::2], written[b][1::2]):
            lines_written.setdefault(first[0], []).append([first[2], second[2]])
    seen = set()
    for cycle, core, opcode, line, slot in offered:
        key = (core, line)
        assert key not in seen or opcode == REL_EVICT, f"release of {line:#x} offered twice"
        seen.add(key)
        if opcode == REL_WRITE_BACK:
            assert key in beats_of, f"unexpected WriteBack of {line:#x}"
            assert beats_of[key] in lines_written.get(line, []), f"data of {line:#x} not in the buffer"
            assert any(landed_at < cycle for landed_at in landed.get(line, [])), \
                f"WriteBack of {line:#x} offered at {cycle} before its data reached the buffer"
            assert slot in slots_of[line], f"WriteBack of {line:#x} offered with slot {slot}, not its beat 0's"
    assert len(offered) > 500, f"only {len(offered)} releases offered"
    assert sum(1 for o in offered if o[2] == REL_WRITE_BACK) == sum(len(v) for v in written.values()) // 2


async def error_burst(bench, cores, evicts, writebacks, answers):
    """Sends malformed releases and snoop answers from the given cores at full rate, with the
    router's limit report on the cycle of each WriteBack's bad beat 1, and returns the number of
    errors raised, the reports seen and their total count."""
    dut = bench.dut
    rel_script = {}
    srsp_script = {}
    for c in cores:
        beats = []
        for n in range(evicts):
            # last clear on an Evict is logged, and the Evict is served as one transfer
            beats.append((pack_rel(REL_EVICT, n % 4, (0x300 + n) << 1 | (n & 1), 0, 0), False))
        for n in range(writebacks):
            # beat 1 with another id is logged in the cycle of the limit report
            line = (0x400 + n) << 1 | (c & 1)
            beats.append((pack_rel(REL_WRITE_BACK, 1, line, 0, n), True))
            beats.append((pack_rel(REL_WRITE_BACK, 2, line, 1, n), False))
        rel_script[c] = beats
        srsp_script[c] = [pack_srsp(5 + n % 3, 0, ((n & 1) << 6) | n, 1, 0) for n in range(answers)]
    raised = len(cores) * (evicts + 2 * writebacks + answers)

    reports = []
    total = 0
    over_next = 0
    for _ in range(2000):
        rel_valid = 0
        rel_payload = 0
        srsp_valid = 0
        srsp_payload = 0
        for c in cores:
            if rel_script[c]:
                rel_valid |= 1 << c
                rel_payload |= rel_script[c][0][0] << (c * REL_W)
            if srsp_script[c]:
                srsp_valid |= 1 << c
                srsp_payload |= srsp_script[c][0] << (c * SRSP_W)
        dut.core_node_rel_valid.value = rel_valid
        dut.core_node_rel.value = rel_payload
        dut.core_node_srsp_valid.value = srsp_valid
        dut.core_node_srsp.value = srsp_payload
        dut.rtr_ing_rel_over.value = over_next
        await ReadOnly()
        rel_ready = int(dut.node_core_rel_ready.value)
        srsp_ready = int(dut.node_core_srsp_ready.value)
        over_next = 0
        for c in cores:
            if (rel_valid >> c) & 1 and (rel_ready >> c) & 1:
                if rel_script[c][0][1]:
                    over_next |= 1 << c
                rel_script[c].pop(0)
            if (srsp_valid >> c) & 1 and (srsp_ready >> c) & 1:
                srsp_script[c].pop(0)
        if int(dut.ing_err_valid.value):
            report = int(dut.ing_err.value)
            assert field(report, ERR_W - 3, 3) == 3, "not a protocol error"
            reports.append(report)
            total += field(report, ERR_W - 8, 5)
        await FallingEdge(dut.clk)
        if not any(rel_script.values()) and not any(srsp_script.values()) and not over_next:
            break
    assert not any(rel_script.values()) and not any(srsp_script.values()), "burst not taken"
    dut.core_node_rel_valid.value = 0
    dut.core_node_srsp_valid.value = 0
    dut.rtr_ing_rel_over.value = 0
    for _ in range(100):
        await ReadOnly()
        if int(dut.ing_err_valid.value):
            report = int(dut.ing_err.value)
            reports.append(report)
            total += field(report, ERR_W - 8, 5)
        await FallingEdge(dut.clk)
    return raised, reports, total


@cocotb.test()
async def protocol_error_bursts_counted_exactly(dut):
    """Bursts of malformed releases, limit reports and malformed snoop answers, first from one core
    and then from every core at once. The counts of the reports add up to every error raised."""
    bench = Bench(dut, 9)
    await bench.reset()
    dut.mem_ing_wb_ready.value = 0b11
    dut.pipe_ing_rel_ready.value = 0b11
    dut.snp_ing_srsp_ready.value = 0b11

    raised, reports, total = await error_burst(bench, [6], evicts=8, writebacks=4, answers=12)
    assert total == raised, f"one core: reports count {total} errors, {raised} were raised"
    assert field(reports[0], 4 + 7, 4) == 6, "first report names another core"

    raised, reports, total = await error_burst(bench, list(range(NUM_CORES)), evicts=8, writebacks=4,
                                               answers=12)
    assert total == raised, f"every core: reports count {total} errors, {raised} were raised"
    cores = {field(report, 4 + 7, 4) for report in reports}
    assert len(cores) > 1, f"reports name only cores {cores}"
