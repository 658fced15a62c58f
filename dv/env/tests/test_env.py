import pytest

from env.channels import (
    CORE_REL, CORE_REQ, CORE_RSP, CORE_SNP, CORE_SRSP, REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE,
    RSP_COMP_E, RSP_DATA_E, RSP_DATA_S, SNP_INVALID, SNP_SHARED, SRSP_DATA_SHARED,
    SRSP_NO_COPY, SRSP_RELEASE_PENDING, RspBeat, Snp, split_line,
)
from env.checker import Checker
from env.l1_model import L1Config, L1Model
from env.ref_model import HomeModel
from fake_home import build


def run(checker, l1s, home, cycles):
    for cycle in range(1, cycles + 1):
        checker.cycle = cycle
        for l1 in l1s:
            l1.tick(cycle)
        home.step(cycle)
        if cycle % 512 == 0:
            home.side.invariants.periodic(cycle)


def finish(checker, model, l1s, home, memory, start, limit=20000):
    for l1 in l1s:
        l1.config.p_request = 0
        l1.config.p_access = 0
        l1.config.p_release = 0
        l1.config.capacity = 0
    cycle = start
    while cycle < start + limit:
        cycle += 1
        checker.cycle = cycle
        for l1 in l1s:
            l1.tick(cycle)
        home.step(cycle)
        if not any(l1.busy or l1.lines for l1 in l1s) and not home.active:
            break
    model.final_check(lambda line: memory.get(line, 0), cycle)
    return cycle


# STRUCT LAYOUTS
def test_widths_match_rwz_pkg():
    assert (CORE_REQ.width, CORE_REL.width, CORE_SRSP.width, CORE_SNP.width, CORE_RSP.width) == (
        40, 294, 268, 42, 264)


def test_first_field_is_msb():
    word = CORE_REQ.pack(opcode=REQ_CLEAN_UNIQUE, id=5, addr=0x123)
    assert word >> 38 == REQ_CLEAN_UNIQUE
    assert CORE_REQ.unpack(word) == {"opcode": REQ_CLEAN_UNIQUE, "id": 5, "addr": 0x123}
    rsp = CORE_RSP.pack(opcode=RSP_DATA_S, id=9, err=0, last=1, data=7)
    assert RspBeat.from_word(rsp) == RspBeat(RSP_DATA_S, 9, 0, 1, 7)
    assert CORE_SNP.element(CORE_SNP.pack_array([0, CORE_SNP.pack(opcode=1, tag=3, addr=4)]), 1) >> 41 == 1


# L1 MODEL ALONE
def single_l1():
    checker = Checker(fail_fast=False)
    model = HomeModel(checker, {0x40: 11})
    return checker, model, L1Model(2, model, checker, L1Config())


def grant(l1, model, opcode, line, rsp_opcode, data, cycle=1):
    record = l1.request(opcode, line)
    l1.req_fire(cycle)
    model.request_accepted(l1.core, opcode, record.id, line, cycle)
    low, high = split_line(data)
    if rsp_opcode == RSP_COMP_E:
        done = l1.on_rsp(RspBeat(rsp_opcode, record.id, 0, 1, 0), cycle + 5)
    else:
        assert l1.on_rsp(RspBeat(rsp_opcode, record.id, 0, 0, low), cycle + 5) is None
        done = l1.on_rsp(RspBeat(rsp_opcode, record.id, 0, 1, high), cycle + 6)
    model.response(l1.core, record.id, rsp_opcode, 0, done.data, cycle + 6)
    return done


def test_l1_snoop_answers():
    checker, model, l1 = single_l1()
    grant(l1, model, REQ_READ_UNIQUE, 0x40, RSP_DATA_E, 11)
    l1.write(0x40, 99)
    answer = l1.on_snp(Snp(SNP_SHARED, 5, 0x40), 20)
    assert (answer["kind"], answer["dirty"], answer["data"]) == (SRSP_DATA_SHARED, 1, 99)
    assert l1.state(0x40) == "S"
    while l1.srsp_out(25) is not None:
        l1.srsp_fire(25)
    answer = l1.on_snp(Snp(SNP_INVALID, 6, 0x40), 30)
    assert answer["kind"] == SRSP_NO_COPY and not l1.holds(0x40)
    assert not checker.errors


def test_l1_release_pending_and_relcomp():
    checker, model, l1 = single_l1()
    grant(l1, model, REQ_READ_UNIQUE, 0x40, RSP_DATA_E, 11)
    l1.write(0x40, 5)
    release = l1.release(0x40)
    answer = l1.on_snp(Snp(SNP_INVALID, 1, 0x40), 10)
    assert answer["kind"] == SRSP_RELEASE_PENDING
    assert l1.rel_fire(11) is None and l1.rel_fire(12) is release
    assert l1.on_rsp(RspBeat(3, release.id, 0, 1, 0), 20) is release
    assert not checker.errors


def test_l1_flags_compe_after_lost_copy():
    checker, model, l1 = single_l1()
    grant(l1, model, REQ_READ_SHARED, 0x40, RSP_DATA_S, 11)
    record = l1.request(REQ_CLEAN_UNIQUE, 0x40)
    l1.req_fire(2)
    l1.on_snp(Snp(SNP_INVALID, 1, 0x40), 3)
    l1.on_rsp(RspBeat(RSP_COMP_E, record.id, 0, 1, 0), 9)
    assert any("copy was lost" in e for e in checker.errors)


def test_l1_flags_interleaved_beats_and_unknown_id():
    checker, model, l1 = single_l1()
    record = l1.request(REQ_READ_SHARED, 0x40)
    l1.req_fire(1)
    l1.on_rsp(RspBeat(RSP_DATA_S, record.id, 0, 0, 1), 2)
    l1.on_rsp(RspBeat(RSP_DATA_E, record.id, 0, 1, 1), 3)
    l1.on_rsp(RspBeat(RSP_DATA_E, 9, 0, 0, 1), 4)
    assert len(checker.errors) == 2


def test_l1_flags_second_unanswered_snoop_of_one_line():
    checker, model, l1 = single_l1()
    l1.config.srsp_delay = (50, 50)
    grant(l1, model, REQ_READ_UNIQUE, 0x40, RSP_DATA_E, 11)
    l1.on_snp(Snp(SNP_SHARED, 0x05, 0x40), 20)
    assert not checker.errors
    l1.on_snp(Snp(SNP_INVALID, 0x44, 0x40), 22)
    assert any("two snoops of one line" in e for e in checker.errors)


def test_l1_takes_next_snoop_once_answered():
    checker, model, l1 = single_l1()
    grant(l1, model, REQ_READ_UNIQUE, 0x40, RSP_DATA_E, 11)
    l1.on_snp(Snp(SNP_SHARED, 0x05, 0x40), 20)
    while l1.srsp_out(30) is not None:
        l1.srsp_fire(30)
    l1.stray_answer(0x06, 31)
    l1.on_snp(Snp(SNP_INVALID, 0x44, 0x40), 32)
    assert not checker.errors


def test_model_flags_two_tags_snooping_one_line():
    checker = Checker(fail_fast=False)
    model = HomeModel(checker, {0x40: 11})
    model.record(0x40).presence = {1, 2}
    model.snoop(1, SNP_INVALID, 0x05, 0x40, 10)
    model.snoop(2, SNP_INVALID, 0x05, 0x40, 11)
    assert not any("two entries" in e for e in checker.errors)
    model.snoop(2, SNP_INVALID, 0x06, 0x40, 12)
    assert any("two entries of one line active" in e for e in checker.errors)

# CHECKERS AGAINST A PYTHON HOME NODE
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_fake_home_passes_every_check(seed):
    checker, model, l1s, invariants, home, memory = build(seed=seed)
    run(checker, l1s, home, 3000)
    finish(checker, model, l1s, home, memory, 3000)
    assert not checker.errors, checker.errors[:5]
    assert model.stats["responses"] > 500 and model.stats["snoops"] > 50


@pytest.mark.parametrize("bug,text", [
    ("skip_sharer", "without being snooped"),
    ("stale_data", "not the last written value"),
    ("duplicate_response", "matches no outstanding request"),
    ("early_compe", "holds it in"),
    ("spurious_snoop", "which has no presence bit"),
])
def test_checkers_catch_fake_home_bugs(bug, text):
    checker, model, l1s, invariants, home, memory = build(seed=4, bugs=(bug,))
    run(checker, l1s, home, 3000)
    assert any(text in e for e in checker.errors), checker.errors[:5]
