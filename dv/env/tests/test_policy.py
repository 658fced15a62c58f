from env.channels import (
    NUM_WAYS, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_DATA_S, SNP_INVALID, SNP_SHARED, SRSP_NO_COPY, make_line,
)
from env.checker import Checker
from env.ref_model import HomeModel, core_domain

ALL = 0xFFFF
# core 3 alone in domain 1
SPLIT = (ALL & ~(1 << 3), 1 << 3, 0, 0, 0, 0, 0, 0)
LINE = 0x1234


def model_with(masks, strict=False):
    checker = Checker(fail_fast=False)
    model = HomeModel(checker)
    model.set_policy(masks=masks, strict=strict, earliest=0, latest=0)
    return checker, model


def serve(model, core, opcode, rid, line, rsp, cycle, snoops=()):
    model.request_accepted(core, opcode, rid, line, cycle)
    for offset, (target, snp_opcode) in enumerate(snoops):
        tag = (line & 1) << 6 | rid
        model.snoop(target, snp_opcode, tag, line, cycle + 2 + offset)
        model.snoop_response(target, SRSP_NO_COPY, 0, tag, 0, cycle + 5 + offset)
    model.response(core, rid, rsp, 0, 0, cycle + 20)


def test_core_domain_lowest_mask():
    assert core_domain(SPLIT, 3) == 1
    assert core_domain(SPLIT, 4) == 0
    assert core_domain((0,) * 8, 9) == 0
    assert core_domain((0, 1 << 9, 1 << 9) + (0,) * 5, 9) == 1


def test_non_strict_skips_out_of_domain_holder():
    checker, model = model_with(SPLIT)
    serve(model, 3, REQ_READ_SHARED, 0, LINE, RSP_DATA_E, 10)
    serve(model, 1, REQ_READ_UNIQUE, 0, LINE, RSP_DATA_E, 100)
    assert not checker.errors
    assert LINE in model.incoherent
    assert model.violations == [1, 1]


def test_strict_must_snoop_out_of_domain_holder():
    checker, model = model_with(SPLIT, strict=True)
    serve(model, 3, REQ_READ_SHARED, 0, LINE, RSP_DATA_E, 10)
    serve(model, 1, REQ_READ_UNIQUE, 0, LINE, RSP_DATA_E, 100)
    assert any("without being snooped" in error for error in checker.errors)


def test_strict_snoop_out_of_domain_is_logged_not_an_error():
    checker, model = model_with(SPLIT, strict=True)
    serve(model, 3, REQ_READ_SHARED, 0, LINE, RSP_DATA_E, 10)
    serve(model, 1, REQ_READ_UNIQUE, 0, LINE, RSP_DATA_E, 100, snoops=[(3, SNP_INVALID)])
    assert not checker.errors
    assert model.out_of_domain_snoops and model.violations == [1, 1]


def test_snoop_outside_domain_without_strict_is_an_error():
    checker, model = model_with(SPLIT)
    serve(model, 3, REQ_READ_SHARED, 0, LINE, RSP_DATA_E, 10)
    serve(model, 1, REQ_READ_UNIQUE, 0, LINE, RSP_DATA_E, 100, snoops=[(3, SNP_INVALID)])
    assert any("outside the domain" in error for error in checker.errors)


def test_read_shared_of_unowned_line_across_domains_is_no_violation():
    checker, model = model_with(SPLIT)
    serve(model, 7, REQ_READ_SHARED, 0, LINE, RSP_DATA_E, 10)
    serve(model, 8, REQ_READ_SHARED, 0, LINE, RSP_DATA_S, 100, snoops=[(7, 0)])
    serve(model, 3, REQ_READ_SHARED, 1, LINE, RSP_DATA_S, 200)
    assert not checker.errors
    assert model.violations == [0, 0]
    assert LINE not in model.incoherent


def test_strict_read_shared_of_out_of_domain_owner_counts_once():
    checker, model = model_with(SPLIT, strict=True)
    serve(model, 3, REQ_READ_SHARED, 0, LINE, RSP_DATA_E, 10)
    serve(model, 1, REQ_READ_SHARED, 0, LINE, RSP_DATA_S, 100, snoops=[(3, SNP_SHARED)])
    assert not checker.errors
    assert model.violations == [1, 1]


def unique_after_snoop(read_first):
    """ReadUnique of a line in a set that has met 16 lines, with one out-of-domain holder snooped."""
    checker, model = model_with(SPLIT, strict=True)
    for way in range(NUM_WAYS):
        model.record(make_line(0, 0x20, 0x100 + way))
    line = make_line(0, 0x20, 0x100)
    serve(model, 3, REQ_READ_SHARED, 0, line, RSP_DATA_E, 10)
    model.request_accepted(1, REQ_READ_UNIQUE, 0, line, 100)
    model.snoop(3, SNP_INVALID, 0x05, line, 110)
    if read_first:
        model.memory_read(line, 112)
    model.snoop_response(3, SRSP_NO_COPY, 0, 0x05, 0, 115)
    if not read_first:
        model.memory_read(line, 120)
    model.response(1, 0, RSP_DATA_E, 0, 0, 300)
    return checker, model


def test_strict_unique_snoop_may_be_a_victim_bi():
    checker, model = unique_after_snoop(read_first=False)
    assert model.violations == [0, 1] and model.violation_gap == {"victim BI": 1}


def test_strict_unique_snoop_answered_after_the_read_is_its_own():
    checker, model = unique_after_snoop(read_first=True)
    assert model.violations == [1, 1]
