from dataclasses import dataclass

# GEOMETRY
NUM_CORES = 16
PA_W = 40
LINE_OFFSET_W = 6
LINE_ADDR_W = PA_W - LINE_OFFSET_W
SETS_PER_BANK = 1024
SET_W = 10
NUM_WAYS = 16
TRK_ENTRIES = 64
TRK_W = 6
BEAT_W = 256
LINE_W = 2 * BEAT_W
REQ_ID_W = 4
REL_ID_W = 2
SNP_TAG_W = 1 + TRK_W
CORE_MAX_REQS = 16
CORE_MAX_RELS = 4
BEAT_MASK = (1 << BEAT_W) - 1

# ENCODINGS
REQ_READ_SHARED = 0
REQ_READ_UNIQUE = 1
REQ_CLEAN_UNIQUE = 2
REQ_RESERVED = 3

REL_WRITE_BACK = 0
REL_EVICT = 1

SRSP_NO_COPY = 0
SRSP_SHARED = 1
SRSP_DATA_SHARED = 2
SRSP_DATA_INVALID = 3
SRSP_RELEASE_PENDING = 4

SNP_SHARED = 0
SNP_INVALID = 1

RSP_DATA_E = 0
RSP_DATA_S = 1
RSP_COMP_E = 2
RSP_REL_COMP = 3

REQ_NAMES = {0: "ReadShared", 1: "ReadUnique", 2: "CleanUnique", 3: "Reserved"}
REL_NAMES = {0: "WriteBack", 1: "Evict"}
SRSP_NAMES = {0: "NoCopy", 1: "Shared", 2: "DataShared", 3: "DataInvalid", 4: "ReleasePending"}
SNP_NAMES = {0: "SnpShared", 1: "SnpInvalid"}
RSP_NAMES = {0: "DataE", 1: "DataS", 2: "CompE", 3: "RelComp"}


def line_bank(line):
    return line & 1


def line_set(line):
    return (line >> 1) & (SETS_PER_BANK - 1)


def make_line(bank, set_index, tag):
    return (tag << (1 + SET_W)) | (set_index << 1) | bank


class Layout:
    """Packed struct, first field at the most significant end."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)
        self.offsets = {}
        position = self.width
        for name, width in fields:
            position -= width
            self.offsets[name] = (position, width)

    def pack(self, **values):
        word = 0
        for name, (offset, width) in self.offsets.items():
            value = values.get(name, 0)
            if value < 0 or value >> width:
                raise ValueError(f"{name}={value:#x} does not fit {width} bits")
            word |= value << offset
        return word

    def unpack(self, word):
        return {name: (word >> offset) & ((1 << width) - 1) for name, (offset, width) in self.offsets.items()}

    def pack_array(self, elements):
        word = 0
        for index, element in enumerate(elements):
            word |= element << (index * self.width)
        return word

    def element(self, word, index):
        return (word >> (index * self.width)) & ((1 << self.width) - 1)


CORE_REQ = Layout(("opcode", 2), ("id", REQ_ID_W), ("addr", LINE_ADDR_W))
CORE_REL = Layout(("opcode", 1), ("id", REL_ID_W), ("addr", LINE_ADDR_W), ("last", 1), ("data", BEAT_W))
CORE_SRSP = Layout(("kind", 3), ("dirty", 1), ("tag", SNP_TAG_W), ("last", 1), ("data", BEAT_W))
CORE_SNP = Layout(("opcode", 1), ("tag", SNP_TAG_W), ("addr", LINE_ADDR_W))
CORE_RSP = Layout(("opcode", 2), ("id", REQ_ID_W), ("err", 1), ("last", 1), ("data", BEAT_W))


# MESSAGES
@dataclass
class Req:
    opcode: int
    id: int
    line: int

    def word(self):
        return CORE_REQ.pack(opcode=self.opcode, id=self.id, addr=self.line)


@dataclass
class RelBeat:
    opcode: int
    id: int
    line: int
    last: int
    data: int

    def word(self):
        return CORE_REL.pack(opcode=self.opcode, id=self.id, addr=self.line, last=self.last, data=self.data)


@dataclass
class SrspBeat:
    kind: int
    dirty: int
    tag: int
    last: int
    data: int

    def word(self):
        return CORE_SRSP.pack(kind=self.kind, dirty=self.dirty, tag=self.tag, last=self.last, data=self.data)


@dataclass
class Snp:
    opcode: int
    tag: int
    line: int

    @classmethod
    def from_word(cls, word):
        fields = CORE_SNP.unpack(word)
        return cls(fields["opcode"], fields["tag"], fields["addr"])


@dataclass
class RspBeat:
    opcode: int
    id: int
    err: int
    last: int
    data: int

    @classmethod
    def from_word(cls, word):
        fields = CORE_RSP.unpack(word)
        return cls(fields["opcode"], fields["id"], fields["err"], fields["last"], fields["data"])


def split_line(data):
    return [data & BEAT_MASK, data >> BEAT_W]


def join_line(beats):
    return beats[0] | (beats[1] << BEAT_W)
