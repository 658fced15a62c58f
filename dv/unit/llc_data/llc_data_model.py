"""Reference model of the LLC data arrays, written from the architecture notes.

A line is eight 64-bit words, each under an extended Hamming (72,64) code: data bit i sits at the i-th
Hamming position that is not a power of two (from 3), Hamming bit j covers the positions with bit j set,
and the parity bit covers data and Hamming bits. A word's check byte is {parity, hamming}.
"""

WORD_W = 64
WORDS = 8
LINE_W = WORD_W * WORDS
HAMMING_W = 7
CHECK_W = HAMMING_W + 1
WORD_MASK = (1 << WORD_W) - 1


def _data_positions():
    positions = []
    position = 3
    while len(positions) < WORD_W:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


DATA_POSITIONS = _data_positions()
POSITION_OF = {pos: bit for bit, pos in enumerate(DATA_POSITIONS)}


def parity(value):
    return bin(value).count("1") & 1


def hamming(data):
    result = 0
    for bit, pos in enumerate(DATA_POSITIONS):
        if (data >> bit) & 1:
            result ^= pos
    return result & ((1 << HAMMING_W) - 1)


def encode_word(data):
    ham = hamming(data)
    return (parity(data) ^ parity(ham)) << HAMMING_W | ham


def decode_word(data, check):
    """(data, status, syndrome) with status 'ok', 'corrected' or 'uncorrectable'"""
    stored_ham = check & ((1 << HAMMING_W) - 1)
    syndrome = stored_ham ^ hamming(data)
    overall = parity(data) ^ parity(check)
    code = overall << HAMMING_W | syndrome
    if not overall and not syndrome:
        return data, "ok", code
    if not overall:
        return data, "uncorrectable", code
    if syndrome == 0 or (syndrome & (syndrome - 1)) == 0:
        return data, "corrected", code
    if syndrome in POSITION_OF:
        return data ^ (1 << POSITION_OF[syndrome]), "corrected", code
    return data, "uncorrectable", code


def words(line):
    return [(line >> (WORD_W * w)) & WORD_MASK for w in range(WORDS)]


def join_words(values):
    line = 0
    for w, value in enumerate(values):
        line |= (value & WORD_MASK) << (WORD_W * w)
    return line


class StoredLine:
    """What one way of the arrays holds: data, check bytes, and the words written as uncorrectable."""

    def __init__(self, data, poisoned=0):
        self.data = data
        self.check = [encode_word(w) for w in words(data)]
        self.poisoned = poisoned  # word mask whose check bytes say uncorrectable, value unknown here

    def flip(self, data_flips, check_flips):
        self.data ^= data_flips
        for w in range(WORDS):
            self.check[w] ^= (check_flips >> (CHECK_W * w)) & ((1 << CHECK_W) - 1)

    def read(self):
        """The result of reading the line: corrected words, per-word status and syndromes."""
        out, status, codes = [], [], []
        for w, value in enumerate(words(self.data)):
            if (self.poisoned >> w) & 1:
                out.append(value)
                status.append("uncorrectable")
                codes.append(None)
                continue
            data, state, code = decode_word(value, self.check[w])
            out.append(data)
            status.append(state)
            codes.append(code)
        return out, status, codes


def read_result(stored, row, sub, way, replaced=0):
    """Expected line, error flag and error event of a read. Words in the mask replaced are written in
    full by a merge and count for nothing."""
    data, status, codes = stored.read()
    bad = [s == "uncorrectable" and not (replaced >> w) & 1 for w, s in enumerate(status)]
    fixed = [s == "corrected" and not (replaced >> w) & 1 for w, s in enumerate(status)]
    event = None
    if any(bad) or any(fixed):
        pick = bad.index(True) if any(bad) else fixed.index(True)
        event = {"uncorrected": int(any(bad)), "words": sum(bad) + sum(fixed),
                 "set": (row << 1) | sub, "way": way, "syndrome": codes[pick]}
    return {"words": data, "bad": bad, "err": int(any(bad)), "event": event, "corrected": any(fixed)}


class DataArrays:
    """Line contents by (sub-array, row, way), changed op by op in each line's op order."""

    def __init__(self):
        self.lines = {}

    def written(self, key):
        return key in self.lines

    def write(self, key, data, poisoned=0):
        self.lines[key] = StoredLine(data, poisoned)
        return self.lines[key]

    def fill(self, key, data, err):
        # a fill from an errored R is uncorrectable in every word
        return self.write(key, data, (1 << WORDS) - 1 if err else 0)

    def hit_read(self, key):
        sub, row, way = key
        result = read_result(self.lines[key], row, sub, way)
        # a corrected line is written back, or overwritten by the next write of the way
        if result["corrected"] and not result["err"]:
            self.lines[key] = StoredLine(join_words(result["words"]))
        return result

    def victim_read(self, key):
        sub, row, way = key
        return read_result(self.lines[key], row, sub, way)

    def merge(self, key, data, strobes):
        sub, row, way = key
        full = sum(1 << w for w in range(WORDS) if (strobes >> (8 * w)) & 0xFF == 0xFF)
        result = read_result(self.lines[key], row, sub, way, full)
        merged = []
        poisoned = 0
        new = words(data)
        for w in range(WORDS):
            byte_strobes = (strobes >> (8 * w)) & 0xFF
            mask = 0
            for b in range(8):
                if (byte_strobes >> b) & 1:
                    mask |= 0xFF << (8 * b)
            merged.append((result["words"][w] & ~mask) | (new[w] & mask))
            if result["bad"][w] and byte_strobes != 0xFF:
                poisoned |= 1 << w
        self.lines[key] = StoredLine(join_words(merged), poisoned)
        return result, poisoned
