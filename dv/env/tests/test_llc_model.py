import pytest

from env.channels import make_line
from env.checker import Checker
from env.firmware import (
    OP_MAINT, REGISTERS, REGISTERS_LLC, RWZ_BUILD, RWZ_IRQ_ENABLE, RWZ_LLC_CTRL, RWZ_RCFG_CMD, command_word,
    counter_offset, decode_llc_error, llc_ways_of,
)
from env.llc_model import FULL_STROBE, LlcModel, LlcPortTracker, merge
from env.ref_model import HomeModel
from fake_home import build
from test_env import run

SET = 0x40


def lines(count, bank=0, set_index=SET, first_tag=0x100):
    return [make_line(bank, set_index, first_tag + index) for index in range(count)]


def idle_model(initial=None):
    # an idle node always has a free writeback-buffer slot
    return LlcModel(initial, slot_free=True)


# HIT AND MISS
def test_read_miss_fills_and_next_read_hits():
    line = lines(1)[0]
    model = idle_model({line: 0x11})

    first = model.request(line)
    assert (first.hit, first.ar, first.allocated, first.victims) == (False, True, True, ())
    assert model.held(line) is True and model.dirty(line) is False
    model.done(first)

    second = model.request(line)
    assert (second.hit, second.ar) == (True, False)
    assert model.data(line) == 0x11
    counts = model.counts[0]
    assert (counts.hit.low, counts.hit.high, counts.miss.low, counts.miss.high) == (1, 1, 1, 1)


def test_writeback_allocates_dirty_and_read_hits_its_data():
    line = lines(1)[0]
    model = idle_model({line: 0x11})

    release = model.writeback(line, 0x22)
    assert (release.hit, release.allocated, release.aw) == (False, True, False)
    assert model.dirty(line) is True
    assert model.memory_values(line) == {0x11}

    read = model.request(line)
    assert (read.hit, read.ar) == (True, False)
    assert model.data(line) == 0x22


def test_writeback_with_active_entry_goes_to_memory():
    line = lines(1)[0]
    model = idle_model({line: 0x11})
    release = model.writeback(line, 0x22, active=True)
    assert (release.hit, release.allocated, release.aw) == (False, False, True)
    assert model.held(line) is False
    assert model.memory_values(line) == {0x22}


def test_owner_snoop_hit_keeps_dirty_data_and_pins():
    line = lines(1)[0]
    model = idle_model({line: 0x11})
    model.done(model.request(line))

    snooping = model.request(line, owner=True)
    assert snooping.hit is True and snooping.pinned
    assert model.dirty(line) is True
    model.answer(snooping, data=0x33, dirty=True)
    assert (snooping.ar, snooping.aw) == (False, False)
    assert model.memory_values(line) == {0x11}
    model.done(snooping)
    assert model.expected_memory(line) == 0x33


def test_owner_snoop_miss_writes_dirty_data_and_reads_on_no_data():
    first, second = lines(2)
    model = idle_model({first: 0x11, second: 0x44})

    dirty = model.request(first, owner=True)
    model.answer(dirty, data=0x33, dirty=True)
    assert (dirty.hit, dirty.ar, dirty.aw, dirty.allocated) == (False, False, True, False)
    assert model.memory_values(first) == {0x33} and model.held(first) is False

    empty = model.request(second, owner=True)
    model.answer(empty)
    assert (empty.hit, empty.ar, empty.aw) == (False, True, False)


def test_back_invalidation_hit_marks_dirty_even_without_data():
    line = lines(1)[0]
    model = idle_model({line: 0x11})
    model.done(model.request(line))

    bi = model.back_invalidation(line)
    assert bi.hit is True and model.dirty(line) is True
    model.answer(bi)
    assert bi.aw is False
    model.done(bi)

    # written back with its own data by a clean
    certain, possible = model.maint("clean", 0, (1 << 28) - 1)
    assert certain == [(line, 0x11)] and possible == []
    assert model.counts[0].lookups == 1


def test_evict_and_clean_unique_change_nothing():
    line = lines(1)[0]
    model = idle_model()
    assert model.evict(line).hit is False
    assert model.clean_unique_comp(line).hit is False
    assert model.held(line) is False and model.counts[0].lookups == 0


# VICTIMS
def fill_set(model, values):
    for line, value in values.items():
        model.writeback(line, value)


def test_dirty_victim_is_the_only_unpinned_way_that_is_not_last():
    # L0 to L6 dirty, L1 to L6 pinned by owner snoops, L7 the way last allocated
    set_lines = lines(9)
    model = idle_model({line: index for index, line in enumerate(set_lines)})
    fill_set(model, {line: 0x100 + index for index, line in enumerate(set_lines[:7])})
    pins = [model.request(line, owner=True) for line in set_lines[1:7]]
    assert all(pin.hit is True for pin in pins)
    model.writeback(set_lines[7], 0x107)

    miss = model.request(set_lines[8])
    assert (miss.hit, miss.ar, miss.allocated) == (False, True, True)
    assert miss.victim == set_lines[0]
    assert miss.dirty_victims == ((set_lines[0], 0x100),)
    assert model.memory_values(set_lines[0]) == {0x100}
    assert model.held(set_lines[0]) is False
    assert all(model.held(line) is True for line in set_lines[1:])
    counts = model.counts[0].dirty_evict
    assert (counts.low, counts.high) == (1, 1)

    # the evicted line misses and reads back what was written
    again = model.request(set_lines[0])
    assert (again.hit, again.ar) == (False, True)


def test_free_victim_choice_leaves_lines_perhaps_held():
    set_lines = lines(9)
    model = idle_model()
    fill_set(model, {line: 0x100 + index for index, line in enumerate(set_lines[:8])})

    miss = model.request(set_lines[8])
    assert miss.allocated is True and miss.victim is None
    # every way but the one last allocated may be the victim
    assert set(miss.victims) == set(set_lines[:7])
    assert all(model.held(line) is None for line in set_lines[:7])
    assert model.held(set_lines[7]) is True and model.held(set_lines[8]) is True
    counts = model.counts[0].dirty_evict
    assert (counts.low, counts.high) == (0, 1)

    unsure = model.request(set_lines[0])
    assert (unsure.hit, unsure.ar) == (None, None)


def test_no_allocation_when_every_way_is_pinned():
    set_lines = lines(9)
    model = idle_model()
    fill_set(model, {line: index for index, line in enumerate(set_lines[:8])})
    for line in set_lines[:8]:
        model.request(line, owner=True)
    miss = model.request(set_lines[8])
    assert (miss.hit, miss.ar, miss.allocated) == (False, True, False)
    assert all(model.held(line) is True for line in set_lines[:8])


def test_dirty_victim_without_a_slot_may_not_allocate():
    set_lines = lines(9)
    model = LlcModel()
    fill_set(model, {line: index for index, line in enumerate(set_lines[:8])})
    miss = model.request(set_lines[8])
    assert miss.allocated is None and model.held(set_lines[8]) is None


def test_other_sets_and_banks_are_untouched():
    set_lines = lines(9)
    neighbour = make_line(0, SET + 1, 0x100)
    other_bank = make_line(1, SET, 0x100)
    model = idle_model()
    model.writeback(neighbour, 1)
    model.writeback(other_bank, 2)
    fill_set(model, {line: index for index, line in enumerate(set_lines)})
    assert model.held(neighbour) is True and model.held(other_bank) is True


# MAINTENANCE AND MEMORY
def test_clean_writes_dirty_lines_of_its_range_and_keeps_them():
    inside, outside = make_line(0, SET, 0x100), make_line(0, SET, 0x200)
    model = idle_model({inside: 1, outside: 2})
    model.writeback(inside, 0x10)
    model.writeback(outside, 0x20)
    page = inside >> 6

    certain, possible = model.maint("clean", page, page)
    assert certain == [(inside, 0x10)] and possible == []
    assert model.held(inside) is True and model.dirty(inside) is False
    assert model.dirty(outside) is True
    assert model.memory_values(inside) == {0x10} and model.memory_values(outside) == {2}

    # a clean line is not written again
    assert model.maint("clean", page, page) == ([], [])
    assert model.request(inside).hit is True


def test_clean_invalidate_removes_clean_and_dirty_lines():
    dirty, clean = lines(2)
    model = idle_model({dirty: 1, clean: 2})
    model.writeback(dirty, 0x10)
    model.done(model.request(clean))

    certain, possible = model.maint("clean_inv", 0, (1 << 28) - 1)
    assert certain == [(dirty, 0x10)] and possible == []
    assert model.held(dirty) is False and model.held(clean) is False
    assert model.request(dirty).ar is True


def test_memory_after_clean_holds_last_data_that_reached_the_node():
    line = lines(1)[0]
    model = idle_model({line: 0x1})
    model.writeback(line, 0x2)
    snooping = model.request(line, owner=True)
    model.answer(snooping, data=0x3, dirty=True)
    model.done(snooping)
    # nothing reached memory yet
    assert model.memory_values(line) == {0x1}
    model.maint("clean", 0, (1 << 28) - 1)
    assert model.memory_values(line) == {0x3} and model.expected_memory(line) == 0x3


def test_memory_write_data_follows_the_line_history():
    line = lines(1)[0]
    model = idle_model({line: 0x1})
    model.writeback(line, 0x2)
    model.writeback(line, 0x3)
    assert model.check_write(line, 0x2) is None
    # a line that was never changed since may be written again with the same data
    assert model.check_write(line, 0x2) is None
    assert model.check_write(line, 0x3) is None
    assert model.check_write(line, 0x2) is not None
    assert model.check_write(line, 0x99) is not None


def test_bypass_pieces_read_and_merge_in_the_slice():
    held, missing = lines(2)
    model = idle_model({held: 0, missing: 0})
    model.writeback(held, 0xAAAA)

    read = model.bypass_read(held)
    assert (read.hit, read.ar) == (True, False)
    assert model.bypass_read(missing).ar is True
    assert model.held(missing) is False

    merged = model.bypass_write(held, 0xBB, strobe=0x1)
    assert (merged.hit, merged.aw) == (True, False)
    assert model.data(held) == 0xAABB
    model.done(merged)

    partial = model.bypass_write(missing, 0xCCDD, strobe=0x2)
    assert (partial.hit, partial.aw) == (False, True)
    assert model.memory_values(missing) == {0xCC00} and model.held(missing) is False
    assert merge(0xFFFF, 0, FULL_STROBE) == 0


# ALLOCATION DISABLED
def test_alloc_dis_stops_allocation_only():
    held, fresh, released = lines(3)
    model = idle_model({held: 1, fresh: 2, released: 3})
    model.writeback(held, 0x10)
    model.set_alloc_dis(True)

    first = model.request(fresh)
    assert (first.hit, first.ar, first.allocated) == (False, True, False)
    model.done(first)
    assert model.request(fresh).ar is True

    release = model.writeback(released, 0x30)
    assert (release.allocated, release.aw) == (False, True)
    assert model.memory_values(released) == {0x30}

    # a held line still hits, takes writes and stays dirty until a clean
    assert model.request(held).hit is True
    assert model.writeback(held, 0x11).aw is False
    assert model.dirty(held) is True
    certain, _ = model.maint("clean", 0, (1 << 28) - 1)
    assert certain == [(held, 0x11)]


def test_alloc_dis_changing_makes_allocation_unsure():
    line = lines(1)[0]
    model = idle_model()
    model.set_alloc_dis(None)
    miss = model.request(line)
    assert (miss.ar, miss.allocated) == (True, None)
    assert model.held(line) is None


# ERRORS AND RESET
def test_tag_error_and_reset_lose_dirty_data():
    dropped, kept = lines(2)
    model = idle_model({dropped: 1, kept: 2})
    model.writeback(dropped, 0x10)
    model.writeback(kept, 0x20)
    model.tag_error(dropped)
    assert model.held(dropped) is False and model.expected_memory(dropped) is None
    model.reset()
    assert model.held(kept) is False and model.expected_memory(kept) is None
    assert model.memory_values(kept) == {2}


# PORT TRACKER
def test_port_tracker_holds_a_filled_line_until_its_set_overflows():
    set_lines = lines(9)
    tracker = LlcPortTracker()
    tracker.touch(set_lines[0], 10)
    tracker.request_done(set_lines[0], read=True, cycle=20)
    assert tracker.held_since(set_lines[0]) == 20 and tracker.write_forbidden(set_lines[0])

    for cycle, line in enumerate(set_lines[1:8], 30):
        tracker.touch(line, cycle)
    assert tracker.held_since(set_lines[0]) == 20
    # a ninth line may evict any of them
    tracker.touch(set_lines[8], 40)
    assert tracker.held_since(set_lines[0]) is None
    tracker.request_done(set_lines[8], read=True, cycle=50)
    assert tracker.held_since(set_lines[8]) is None


def test_port_tracker_writeback_holds_only_when_alone():
    shared, alone = lines(2)
    tracker = LlcPortTracker()
    tracker.touch(shared, 1)
    tracker.writeback_done(shared, alone=False, cycle=5)
    assert tracker.held_since(shared) is None
    tracker.touch(alone, 1)
    tracker.writeback_done(alone, alone=True, cycle=6)
    assert tracker.held_since(alone) == 6
    # earlier writes of the line may still leave, so its writes are not checked
    assert not tracker.write_forbidden(alone)


def test_port_tracker_alloc_dis_and_injection():
    first, second = lines(2)
    tracker = LlcPortTracker()
    tracker.set_alloc_dis(True)
    tracker.touch(first, 1)
    tracker.request_done(first, read=True, cycle=5)
    assert tracker.held_since(first) is None
    # a hit needs no allocation
    tracker.request_done(first, read=False, cycle=9)
    assert tracker.held_since(first) == 9
    tracker.inject()
    tracker.touch(second, 10)
    tracker.request_done(second, read=False, cycle=12)
    assert tracker.held_since(first) is None and tracker.held_since(second) is None


def test_port_tracker_llc_maint():
    inside, outside = make_line(0, SET, 0x100), make_line(0, SET + 1, 0x900)
    tracker = LlcPortTracker()
    for line in (inside, outside):
        tracker.touch(line, 1)
        tracker.request_done(line, read=True, cycle=5)
    page = inside >> 6

    tracker.maint_start("clean", page, page, 100)
    assert not tracker.write_forbidden(inside) and tracker.write_forbidden(outside)
    tracker.maint_done(200)
    assert tracker.write_forbidden(inside)

    tracker.maint_start("clean_inv", page, page, 300)
    assert tracker.held_since(inside) is None and tracker.held_since(outside) == 5
    tracker.maint_done(400)
    assert inside not in tracker.sets[(0, SET)]


def test_home_model_keeps_repeated_writes_until_the_build_is_known():
    line = lines(1)[0]
    for ways, errors in ((0, 1), (8, 0)):
        checker = Checker(fail_fast=False)
        model = HomeModel(checker, {line: 5})
        model.memory_write(line, 5, 10)
        model.memory_write(line, 5, 20)
        assert not checker.errors and model.unresolved()
        model.set_llc_ways(ways)
        assert len(checker.errors) == errors and not model.unresolved()


def test_home_model_reports_slice_faults_only_with_the_slice():
    line = lines(1)[0]
    for ways, errors in ((0, 0), (8, 1)):
        checker = Checker(fail_fast=False)
        model = HomeModel(checker, {line: 5})
        model.llc.touch(line, 1)
        model.llc.request_done(line, read=True, cycle=5)
        model.memory_write(line, 5, 10)
        model.set_llc_ways(ways)
        assert len(checker.errors) == errors


# REGISTERS
def test_llc_register_fields():
    assert command_word(OP_MAINT, maint_op=1, scope=0, target=1) == 0x903
    assert [counter_offset(cls) for cls in (0, 7, 8, 11)] == [0x050, 0x06C, 0x090, 0x09C]
    assert llc_ways_of(0x08400A10) == 8 and llc_ways_of(0x00400A10) == 0
    assert REGISTERS_LLC[RWZ_BUILD].reset == 0x08400A10 and REGISTERS[RWZ_BUILD].reset == 0x00400A10
    assert REGISTERS_LLC[RWZ_IRQ_ENABLE].reset == 0x00001502
    assert REGISTERS_LLC[RWZ_RCFG_CMD].mask == 0x000F0F73 and REGISTERS[RWZ_RCFG_CMD].mask == 0x000F0773
    assert RWZ_LLC_CTRL not in REGISTERS and RWZ_LLC_CTRL in REGISTERS_LLC
    fields = decode_llc_error(0xA5_03_5_1_B3, 0x12_3456_7840)
    assert (fields["llc_error_valid"], fields["llc_error_overflow"], fields["llc_error_class"]) == (1, 1, 11)
    assert (fields["llc_error_bank"], fields["llc_error_way"], fields["llc_error_word"]) == (1, 5, 3)
    assert fields["llc_error_syndrome"] == 0xA5 and fields["llc_error_address"] == 0x12_3456_7840


def test_fill_from_an_errored_read_flags_every_later_hit():
    line, other = lines(2)
    model = idle_model({line: 1, other: 2})
    fill = model.request(line)
    model.fill_error(fill)
    model.done(fill)
    assert model.request(line).err and model.bypass_read(line).err
    # a partial bypass write keeps the bad words, a WriteBack replaces the whole line
    model.done(model.bypass_write(line, 0xFF, strobe=0x1))
    assert model.request(line).err
    model.writeback(line, 0x33)
    assert not model.request(line).err
    assert not model.request(other).err


# CHECKERS AGAINST A PYTHON HOME NODE WITH A SLICE
def drain(checker, l1s, home, start, limit=20000):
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
            return cycle
    return cycle


@pytest.mark.parametrize("seed", [1, 2])
def test_fake_home_with_slice_passes_after_a_clean(seed):
    checker, model, l1s, invariants, home, memory = build(seed=seed, llc=True)
    run(checker, l1s, home, 3000)
    cycle = drain(checker, l1s, home, 3000)
    home.llc_clean(cycle)
    model.final_check(lambda line: memory.get(line, 0), cycle)
    assert not checker.errors, checker.errors[:5]
    assert model.stats["reads"] < model.stats["responses"] // 2


def test_fake_home_with_slice_needs_the_clean():
    checker, model, l1s, invariants, home, memory = build(seed=1, llc=True)
    run(checker, l1s, home, 3000)
    cycle = drain(checker, l1s, home, 3000)
    model.final_check(lambda line: memory.get(line, 0), cycle)
    assert any("differs from the last written value" in e for e in checker.errors)


@pytest.mark.parametrize("bug,text", [
    ("llc_write_through", "which the slice holds"),
    ("llc_always_read", "which the slice must hit"),
])
def test_checkers_catch_fake_slice_bugs(bug, text):
    checker, model, l1s, invariants, home, memory = build(seed=4, bugs=(bug,), llc=True)
    run(checker, l1s, home, 3000)
    assert any(text in e for e in checker.errors), checker.errors[:5]
