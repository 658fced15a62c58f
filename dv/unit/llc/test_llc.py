import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from llc_model import choose_way, plru_touch, secded_decode, secded_encode, secded_check_bits

# FULL BUILD SIZES
LLC_ENTRY_W = 25
LLC_TAG_HAMMING_W = 6
LLC_TAG_CODEWORD_W = 32
LLC_WAYS = 8
LLC_PLRU_W = 7
ROWS_PER_SUBARRAY = 512
LLC_LINES = 4096
LINE_W = 512
LLC_CHECK_W = 64

# codec name, data width, Hamming width
CODECS = [("word", 64, 7), ("tag", LLC_ENTRY_W, LLC_TAG_HAMMING_W), ("filter", 41, 6)]

# ram name, depth, width, and the words of one macro row
MACRO_DEPTH = 256
RAMS = {"flop": (16, 40), "pad": (300, 100), "data": (LLC_LINES, LINE_W), "check": (LLC_LINES, LLC_CHECK_W)}


def rng():
    return random.Random(cocotb.RANDOM_SEED)


async def settle():
    await Timer(1, unit="ns")


# CODECS
async def run_codec(dut, name, data_w, hamming_w, random_words, double_sample):
    rand = rng()
    codeword_w = data_w + hamming_w + 1
    encoder_data = getattr(dut, f"{name}_enc_data")
    encoder_check = getattr(dut, f"{name}_enc_check")
    decoder_in = getattr(dut, f"{name}_dec_in")
    decoder_out = getattr(dut, f"{name}_dec_out")
    corrected = getattr(dut, f"{name}_dec_corrected")
    uncorrectable = getattr(dut, f"{name}_dec_uncorrectable")
    syndrome = getattr(dut, f"{name}_dec_syndrome")
    assert len(encoder_data) == data_w and len(decoder_in) == codeword_w, f"{name} codec ports"

    async def decode(codeword):
        decoder_in.value = codeword
        await settle()
        return int(decoder_out.value), int(corrected.value), int(uncorrectable.value), int(syndrome.value)

    all_ones = (1 << data_w) - 1
    words = [0, all_ones] + [1 << bit for bit in range(data_w)] + [all_ones ^ (1 << bit) for bit in range(data_w)]
    words += [rand.getrandbits(data_w) for _ in range(random_words)]

    # no error
    for data in words:
        encoder_data.value = data
        codeword = secded_encode(data, data_w, hamming_w)
        out, fixed, bad, found = await decode(codeword)
        assert int(encoder_check.value) == secded_check_bits(data, data_w, hamming_w), \
            f"{name}: check bits of {data:#x} are {int(encoder_check.value):#x}"
        assert (out, fixed, bad, found) == (codeword, 0, 0, 0), \
            f"{name}: clean codeword {codeword:#x} decoded as {out:#x} corrected={fixed} uncorrectable={bad} syndrome={found:#x}"

    # every single-bit error of data and check bits
    singles = 0
    for data in words[:4] + words[-4:]:
        codeword = secded_encode(data, data_w, hamming_w)
        for bit in range(codeword_w):
            flipped = codeword ^ (1 << bit)
            want_out, status, want_syndrome = secded_decode(flipped, data_w, hamming_w)
            assert status == "corrected" and want_out == codeword
            out, fixed, bad, found = await decode(flipped)
            assert (out, fixed, bad, found) == (codeword, 1, 0, want_syndrome), \
                f"{name}: bit {bit} of {codeword:#x} flipped gave {out:#x} corrected={fixed} " \
                f"uncorrectable={bad} syndrome={found:#x}, expected syndrome {want_syndrome:#x}"
            singles += 1

    # double-bit errors: every pair on one word, then a random sample
    pairs = [(words[-1], pair) for pair in itertools.combinations(range(codeword_w), 2)]
    for _ in range(double_sample):
        pairs.append((rand.choice(words), tuple(rand.sample(range(codeword_w), 2))))
    for data, (first, second) in pairs:
        flipped = secded_encode(data, data_w, hamming_w) ^ (1 << first) ^ (1 << second)
        _, status, want_syndrome = secded_decode(flipped, data_w, hamming_w)
        assert status == "uncorrectable"
        _, fixed, bad, found = await decode(flipped)
        assert (fixed, bad, found) == (0, 1, want_syndrome), \
            f"{name}: bits {first} and {second} flipped gave corrected={fixed} uncorrectable={bad} " \
            f"syndrome={found:#x}, expected {want_syndrome:#x}"

    dut._log.info(f"codec {name} ({data_w} data, {hamming_w} Hamming bits): {len(words)} clean words, "
                  f"{singles} single-bit errors, {len(pairs)} double-bit errors checked")


@cocotb.test()
async def test_codec_word(dut):
    """Data word codec (64 data, 7 Hamming bits)."""
    await run_codec(dut, "word", 64, 7, random_words=200, double_sample=2000)


@cocotb.test()
async def test_codec_tag(dut):
    """LLC tag codec (LLC_ENTRY_W data, 6 Hamming bits)."""
    await run_codec(dut, "tag", LLC_ENTRY_W, LLC_TAG_HAMMING_W, random_words=200, double_sample=2000)


@cocotb.test()
async def test_codec_filter(dut):
    """Snoop-filter entry codec (41 data, 6 Hamming bits)."""
    await run_codec(dut, "filter", 41, 6, random_words=200, double_sample=2000)


# RAM WRAPPER
async def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, 2780, unit="ps").start())
    for name in RAMS:
        getattr(dut, f"{name}_en").value = 0
    dut.array_rd_en.value = 0
    dut.array_tag_wr_en.value = 0
    dut.array_plru_wr_en.value = 0
    await FallingEdge(dut.clk)


async def run_ram(dut, name, operations):
    depth, width = RAMS[name]
    enable = getattr(dut, f"{name}_en")
    write = getattr(dut, f"{name}_wr")
    address = getattr(dut, f"{name}_addr")
    write_data = getattr(dut, f"{name}_wr_data")
    read_data = getattr(dut, f"{name}_rd_data")
    assert len(write_data) == width and (1 << len(address)) >= depth, f"{name} ram ports"
    await start_clock(dut)
    rand = rng()
    memory = {}
    hot = rand.sample(range(depth), 6) + [0, depth - 1]
    last_read = None
    counts = {"write": 0, "read": 0, "idle": 0, "writes to the row of the last read": 0, "checked": 0}

    # Directed: a read, then writes to the same word and row, which must leave rd_data alone.
    directed = [("write", hot[0], 1), ("write", hot[1], 2), ("read", hot[0], None), ("write", hot[0], 3),
                ("write", hot[1], 4), ("idle", None, None), ("read", hot[0], None), ("write", hot[0], 5)]

    def random_op():
        kind = rand.choices(["write", "read", "idle"], weights=[4, 4, 2])[0]
        addr = rand.choice(hot) if rand.random() < 0.5 else rand.randrange(depth)
        if kind == "read" and addr not in memory:
            kind = "write"
        return kind, addr, None

    for index in range(len(directed) + operations):
        kind, addr, value = directed[index] if index < len(directed) else random_op()
        if kind == "write":
            value = rand.getrandbits(width) if value is None else value
            enable.value, write.value, address.value, write_data.value = 1, 1, addr, value
        elif kind == "read":
            enable.value, write.value, address.value = 1, 0, addr
            write_data.value = rand.getrandbits(width)
        else:
            enable.value, write.value = 0, rand.getrandbits(1)
            address.value = rand.randrange(1 << len(address))
        counts[kind] += 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

        if kind == "write":
            memory[addr] = value
            if last_read is not None and addr // MACRO_DEPTH == last_read[0] // MACRO_DEPTH:
                counts["writes to the row of the last read"] += 1
        elif kind == "read":
            last_read = (addr, memory[addr])
        if last_read is not None:
            got = int(read_data.value)
            assert got == last_read[1], \
                f"{name} ram op {index} ({kind} {addr}): rd_data {got:#x}, last read of {last_read[0]} gave {last_read[1]:#x}"
            counts["checked"] += 1

    enable.value = 0
    dut._log.info(f"ram {name} ({depth} x {width}): " + ", ".join(f"{count} {what}" for what, count in counts.items()))


@cocotb.test()
async def test_ram_flops(dut):
    """One-port wrapper mapped to flops, against a dictionary."""
    await run_ram(dut, "flop", 3000)


@cocotb.test()
async def test_ram_padded_macros(dut):
    """One-port wrapper on 256x32 macros, two rows and a width padded to 128 bits."""
    await run_ram(dut, "pad", 3000)


@cocotb.test()
async def test_ram_data_subarray(dut):
    """One-port wrapper at the size of a data sub-array's data words (256x256 macros)."""
    await run_ram(dut, "data", 3000)


@cocotb.test()
async def test_ram_check_subarray(dut):
    """One-port wrapper at the size of a data sub-array's check words (256x32 macros)."""
    await run_ram(dut, "check", 3000)


# TAG ARRAY
@cocotb.test()
async def test_tag_array(dut):
    """Tag and pLRU rows with per-way write masks, reads in the cycle after the read enable, old data
    on a read of the row being written."""
    rows, ways = ROWS_PER_SUBARRAY, LLC_WAYS
    assert len(dut.array_tag_wr_data) == ways * LLC_TAG_CODEWORD_W and len(dut.array_plru_wr_data) == LLC_PLRU_W
    await start_clock(dut)
    rand = rng()
    tags = {}
    plrus = {}

    def pack(row_tags):
        return sum(codeword << (way * LLC_TAG_CODEWORD_W) for way, codeword in enumerate(row_tags))

    # every row written whole first, as the init walk does
    for row in range(rows):
        tags[row] = [rand.getrandbits(LLC_TAG_CODEWORD_W) for _ in range(ways)]
        plrus[row] = rand.getrandbits(LLC_PLRU_W)
        dut.array_tag_wr_en.value, dut.array_plru_wr_en.value, dut.array_wr_row.value = 1, 1, row
        dut.array_tag_wr_data.value = pack(tags[row])
        dut.array_tag_wr_way_mask.value = (1 << ways) - 1
        dut.array_plru_wr_data.value = plrus[row]
        await FallingEdge(dut.clk)

    hot = rand.sample(range(rows), 4)
    counts = {"reads": 0, "same-row": 0, "masked writes": 0}
    pending = None
    for cycle in range(4000):
        read = rand.random() < 0.7
        read_row = rand.choice(hot) if rand.random() < 0.5 else rand.randrange(rows)
        tag_write = rand.random() < 0.5
        plru_write = rand.random() < 0.3
        write_row = read_row if rand.random() < 0.3 else (rand.choice(hot) if rand.random() < 0.5 else rand.randrange(rows))
        mask = rand.getrandbits(ways)
        new_tags = [rand.getrandbits(LLC_TAG_CODEWORD_W) for _ in range(ways)]
        new_plru = rand.getrandbits(LLC_PLRU_W)
        dut.array_rd_en.value, dut.array_rd_row.value = int(read), read_row
        dut.array_tag_wr_en.value, dut.array_plru_wr_en.value = int(tag_write), int(plru_write)
        dut.array_wr_row.value, dut.array_tag_wr_way_mask.value = write_row, mask
        dut.array_tag_wr_data.value, dut.array_plru_wr_data.value = pack(new_tags), new_plru
        expected = (pack(tags[read_row]), plrus[read_row]) if read else None
        if read and (tag_write or plru_write) and write_row == read_row:
            counts["same-row"] += 1
        if tag_write:
            tags[write_row] = [new if (mask >> way) & 1 else old
                               for way, (old, new) in enumerate(zip(tags[write_row], new_tags))]
            counts["masked writes"] += 1
        if plru_write:
            plrus[write_row] = new_plru
        await FallingEdge(dut.clk)
        if expected is not None:
            got = (int(dut.array_tag_rd_data.value), int(dut.array_plru_rd_data.value))
            assert got == expected, f"cycle {cycle}: row {read_row} read {got[0]:#x} pLRU {got[1]:#x}, " \
                                    f"expected {expected[0]:#x} pLRU {expected[1]:#x}"
            counts["reads"] += 1
    dut.array_rd_en.value = 0
    dut.array_tag_wr_en.value = 0
    dut.array_plru_wr_en.value = 0
    dut._log.info(f"tag array: {rows} rows written, then " + ", ".join(f"{n} {what}" for what, n in counts.items()))


# WAY CHOICE AND PLRU UPDATE
SAMPLE_PLRU_STATES = [0x00, 0x7F, 0x55, 0x2A]


async def check_choice(dut, valid, pinned, state):
    dut.way_valid.value, dut.way_pinned.value, dut.plru.value = valid, pinned, state
    await settle()
    ok, way, victim = choose_way(valid, pinned, state)
    got_ok = int(dut.alloc_ok.value)
    got_hot = int(dut.alloc_hot.value)
    message = f"valid {valid:#04x} pinned {pinned:#04x} pLRU {state:#04x}"
    assert got_ok == int(ok), f"{message}: alloc_ok {got_ok}, expected {int(ok)}"
    if ok:
        got_way = int(dut.alloc_way.value)
        assert got_way == way, f"{message}: way {got_way}, expected {way}"
        assert got_hot == 1 << way, f"{message}: alloc_hot {got_hot:#04x}, expected {1 << way:#04x}"
        assert int(dut.victim_valid.value) == int(victim), f"{message}: victim_valid {int(dut.victim_valid.value)}"
    else:
        assert got_hot == 0, f"{message}: alloc_hot {got_hot:#04x} with nothing to allocate"
        assert int(dut.victim_valid.value) == 0, f"{message}: victim_valid with nothing to allocate"


@cocotb.test()
async def test_replace_exhaustive(dut):
    """Way choice over every valid and pinned vector for a sample of pLRU states."""
    rand = rng()
    states = SAMPLE_PLRU_STATES + rand.sample(range(1, 0x7F), 2)
    count = 0
    for state in states:
        for valid in range(1 << LLC_WAYS):
            for pinned in range(1 << LLC_WAYS):
                await check_choice(dut, valid, pinned, state)
                count += 1
    dut._log.info(f"way choice: {count} cases, every valid and pinned vector for pLRU states "
                  + ", ".join(f"{state:#04x}" for state in states))


@cocotb.test()
async def test_replace_every_plru_state(dut):
    """Way choice of a full set over every pLRU state and pinned vector."""
    full = (1 << LLC_WAYS) - 1
    count = 0
    for state in range(1 << LLC_PLRU_W):
        for pinned in range(1 << LLC_WAYS):
            await check_choice(dut, full, pinned, state)
            count += 1
    dut._log.info(f"way choice, every way valid: {count} cases over all pLRU states and pinned vectors")


@cocotb.test()
async def test_plru_touch(dut):
    """pLRU update over every state and way, and a just-touched way is never the next unpinned victim."""
    full = (1 << LLC_WAYS) - 1
    count = 0
    for state in range(1 << LLC_PLRU_W):
        for way in range(LLC_WAYS):
            dut.plru.value, dut.touch_way.value = state, way
            dut.way_valid.value, dut.way_pinned.value = full, 0
            await settle()
            got = int(dut.touch_plru_next.value)
            want = plru_touch(state, way)
            assert got == want, f"pLRU {state:#04x} touched at way {way}: {got:#04x}, expected {want:#04x}"
            _, victim_way, _ = choose_way(full, 0, want)
            assert victim_way != way, f"pLRU {want:#04x} still names way {way}, just made most recent"
            count += 1
    dut._log.info(f"pLRU update: {count} cases, every state and way")
