"""SECDED code, way choice and pLRU update of the LLC, written from the specification and the
architecture notes."""

# SECDED
# Data in the low bits, the Hamming bits above, the overall parity bit on top. Data bit i takes the i-th
# Hamming position that is not a power of two, counting from 3.


def data_positions(data_w, hamming_w):
    positions = [p for p in range(3, 1 << hamming_w) if p & (p - 1)]
    assert len(positions) >= data_w, f"{hamming_w} Hamming bits cannot cover {data_w} data bits"
    return positions[:data_w]


def parity(value):
    return bin(value).count("1") & 1


def secded_check_bits(data, data_w, hamming_w):
    """Hamming bits with the overall parity bit above them."""
    hamming = 0
    for index, position in enumerate(data_positions(data_w, hamming_w)):
        if (data >> index) & 1:
            hamming ^= position
    return (parity(data) ^ parity(hamming)) << hamming_w | hamming


def secded_encode(data, data_w, hamming_w):
    return data | secded_check_bits(data, data_w, hamming_w) << data_w


def secded_decode(codeword, data_w, hamming_w):
    """Returns (corrected codeword, status, syndrome), status 'ok', 'corrected' or 'uncorrectable'.
    The corrected codeword is None when the error is uncorrectable."""
    positions = data_positions(data_w, hamming_w)
    data = codeword & ((1 << data_w) - 1)
    stored = (codeword >> data_w) & ((1 << hamming_w) - 1)
    hamming = secded_check_bits(data, data_w, hamming_w) & ((1 << hamming_w) - 1)
    low = stored ^ hamming
    whole = parity(codeword)
    syndrome = whole << hamming_w | low
    if syndrome == 0:
        return codeword, "ok", syndrome
    if not whole:
        return None, "uncorrectable", syndrome
    if low in positions:
        return codeword ^ (1 << positions.index(low)), "corrected", syndrome
    if low and not (low & (low - 1)):
        return codeword ^ (1 << (data_w + low.bit_length() - 1)), "corrected", syndrome
    if low == 0:
        return codeword ^ (1 << (data_w + hamming_w)), "corrected", syndrome
    return None, "uncorrectable", syndrome


# PLRU TREE
# Node n has children 2n+1 (the lower ways) and 2n+2 (the upper ways). A node bit of 1 marks the upper
# child as the older one.
WAYS = 8
LEVELS = 3


def plru_touch(state, way):
    """The state with `way` made the most recent: each node on its path marks the other child older."""
    node = 0
    for level in range(LEVELS):
        upper = (way >> (LEVELS - 1 - level)) & 1
        if upper:
            state &= ~(1 << node)
        else:
            state |= 1 << node
        node = 2 * node + 1 + upper
    return state


def choose_way(valid, pinned, state):
    """Returns (alloc_ok, way, victim). A miss takes the lowest invalid way that is not pinned, else
    the pLRU choice among the ways that are not pinned, and nothing when every way is pinned."""
    candidates = [w for w in range(WAYS) if not (pinned >> w) & 1]
    if not candidates:
        return False, None, False
    free = [w for w in candidates if not (valid >> w) & 1]
    if free:
        return True, free[0], False
    node, low, size = 0, 0, WAYS
    while size > 1:
        half = size // 2
        older_upper = (state >> node) & 1
        older = range(low + half, low + size) if older_upper else range(low, low + half)
        go_upper = older_upper if any(w in candidates for w in older) else 1 - older_upper
        if go_upper:
            low += half
        node = 2 * node + 1 + go_upper
        size = half
    return True, low, True
