BUS_BYTES = 32
LINE_BYTES = 64
PAGE_BYTES = 4096
FIXED, INCR, WRAP = 0, 1, 2
RESERVED_BURST = 3
BURST_NAMES = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP", RESERVED_BURST: "reserved"}
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}


# AXI4 BURST GEOMETRY
def beat_lanes(addr, length, size, kind):
    """(bus word address, first lane, last lane) of every beat of an AXI4 burst."""
    nbytes = 1 << size
    aligned = addr // nbytes * nbytes
    total = nbytes * length
    boundary = addr // total * total
    beats = []
    current = addr
    for index in range(length):
        word = current // BUS_BYTES * BUS_BYTES
        lower = current - word
        upper = current // nbytes * nbytes - word + nbytes - 1
        beats.append((word, lower, upper))
        if kind == FIXED:
            current = addr
        elif kind == WRAP:
            current = aligned + (index + 1) * nbytes
            current = boundary + (current - boundary) % total
        else:
            current = aligned + (index + 1) * nbytes
    return beats


def burst_lines(addr, length, size, kind):
    return sorted({(word + lower) // LINE_BYTES for word, lower, _ in beat_lanes(addr, length, size, kind)})


def piece_lines(addr, length, size, kind):
    """The line of each piece of a burst: one piece for each run of beats in one line, one for a FIXED burst."""
    beats = beat_lanes(addr, length, size, kind)
    if kind == FIXED:
        beats = beats[:1]
    lines = []
    for word, lower, _ in beats:
        line = (word + lower) // LINE_BYTES
        if not lines or lines[-1] != line:
            lines.append(line)
    return lines
