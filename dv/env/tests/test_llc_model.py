from env.channels import make_line
from env.llc_model import FULL_STROBE, LlcModel, merge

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
