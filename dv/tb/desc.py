from enum import IntEnum
from types import SimpleNamespace

# PACKED STRUCT LAYOUTS
# Fields are listed in declaration order, so the first one holds the most
# significant bits, as in a SystemVerilog packed struct.


class Struct:
    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)
        self.pos = {}
        low = self.width
        for field, width in fields:
            low -= width
            self.pos[field] = (low, width)

    def pack(self, **values):
        word = 0
        for field, value in values.items():
            low, width = self.pos[field]
            mask = (1 << width) - 1
            if int(value) & ~mask:
                raise ValueError(f"{self.name}.{field} = {value:#x} does not fit {width} bits")
            word |= (int(value) & mask) << low
        return word

    def unpack(self, word):
        word = int(word)
        out = SimpleNamespace()
        for field, (low, width) in self.pos.items():
            setattr(out, field, (word >> low) & ((1 << width) - 1))
        return out

    def field(self, word, name):
        low, width = self.pos[name]
        return (int(word) >> low) & ((1 << width) - 1)


# FIELD WIDTHS
FLOW_ID_W = 16
DEST_ID_W = 16
GEN_W = 8
PATH_W = 4
CLASS_W = 3
OFFSET_W = 32
TIME_W = 64
STAMP_W = 32
DEPTH_W = 16
LEN_W = 14
RATE_W = 32
RATE_FRAC_W = 24
INTERVAL_W = 40
INTERVAL_FRAC_W = 24
ELIG_FRAC_W = 24
REWIND_CNT_W = 4
RTS_CNT_W = 4
MODE_W = 2
POLICY_W = 2


class Mode(IntEnum):
    CLASS = 0
    PULL = 1
    SENDER = 2
    HYBRID = 3


class Policy(IntEnum):
    CLASS = 0
    SPRAY = 1
    FLOWLET = 2
    FIXED = 3


class FbType(IntEnum):
    ACK = 1
    NACK = 2
    GRANT = 3
    CNP = 4
    RTS = 5
    RX_PROG = 6
    PROBE_ACK = 7


REQ_POST = 1


class DecKind(IntEnum):
    DATA = 0
    RTS = 1
    PROBE = 2


class CmdOp(IntEnum):
    NOP = 0
    SETUP = 1
    TEARDOWN = 2
    MODIFY = 3
    READ = 4
    RX_SETUP = 5
    RX_TEARDOWN = 6


class Drop(IntEnum):
    NONE = 0
    BAD_TYPE = 1
    RESERVED = 2
    FLOW_RANGE = 3
    DEST_RANGE = 4
    INVALID = 5
    GEN = 6
    RANGE = 7
    DUPLICATE = 8
    UNSUPPORTED = 9


# PORT DESCRIPTORS
FB_DESC = Struct("rcc_fb_desc_t", [
    ("qdepth", DEPTH_W),
    ("ts_echo", TIME_W),
    ("offset", OFFSET_W),
    ("dest", DEST_ID_W),
    ("flow", FLOW_ID_W),
    ("gen", GEN_W),
    ("path", PATH_W),
    ("ecn", 1),
    ("cnp", 1),
    ("rsvd", 30),
    ("kind", 4),
])

REQ_DESC = Struct("rcc_req_desc_t", [
    ("post_end", OFFSET_W),
    ("flow", FLOW_ID_W),
    ("gen", GEN_W),
    ("rsvd", 4),
    ("kind", 4),
])

DECISION = Struct("rcc_decision_t", [
    ("ts", TIME_W),
    ("demand", OFFSET_W),
    ("seq", OFFSET_W),
    ("dest", DEST_ID_W),
    ("flow", FLOW_ID_W),
    ("len", 16),
    ("gen", GEN_W),
    ("path", PATH_W),
    ("cls", CLASS_W),
    ("unsched", 1),
    ("kind", 2),
    ("rsvd", 61),
    ("valid", 1),
])

TX_BEAT = Struct("rcc_tx_beat_t", [
    ("slot1", DECISION.width),
    ("slot0", DECISION.width),
])

GRANT_DESC = Struct("rcc_grant_desc_t", [
    ("grant_end", OFFSET_W),
    ("flow", FLOW_ID_W),
    ("gen", GEN_W),
    ("rsvd", 5),
    ("cls", CLASS_W),
])

# FLOW CONTEXT WORDS
FB_CTX = Struct("rcc_fb_ctx_t", [
    ("rts_cnt", RTS_CNT_W),
    ("interval", INTERVAL_W),
    ("last_prog", STAMP_W),
    ("rto", STAMP_W),
    ("rttvar", STAMP_W),
    ("srtt", STAMP_W),
    ("last_dec", STAMP_W),
    ("window", OFFSET_W),
    ("rate", RATE_W),
    ("rewind_cnt", REWIND_CNT_W),
    ("rewind_off", OFFSET_W),
    ("unsched_end", OFFSET_W),
    ("post_end", OFFSET_W),
    ("grant_end", OFFSET_W),
    ("snd_una", OFFSET_W),
    ("path", PATH_W),
    ("policy", POLICY_W),
    ("dest", DEST_ID_W),
    ("cls", CLASS_W),
    ("mode", MODE_W),
    ("gen", GEN_W),
    ("valid", 1),
])

TX_CTX = Struct("rcc_tx_ctx_t", [
    ("rts_cnt", RTS_CNT_W),
    ("idle_since", STAMP_W),
    ("rewind_cnt", REWIND_CNT_W),
    ("last_send", STAMP_W),
    ("path", PATH_W),
    ("last_len", LEN_W),
    ("elig_frac", ELIG_FRAC_W),
    ("elig", STAMP_W),
    ("demand_sent", OFFSET_W),
    ("snd_max", OFFSET_W),
    ("snd_nxt", OFFSET_W),
    ("busy", 1),
    ("gen", GEN_W),
])

# READ data: {tx, fb} with fb in the low bits
READ_WORDS = (FB_CTX.width + TX_CTX.width + 31) // 32


def pack_fb(kind, flow, gen=0, offset=0, ts_echo=0, qdepth=0, dest=0, path=0,
            ecn=0, cnp=0, rsvd=0):
    return FB_DESC.pack(kind=kind, flow=flow, gen=gen, offset=offset & 0xFFFFFFFF,
                        ts_echo=ts_echo & ((1 << 64) - 1), qdepth=qdepth, dest=dest,
                        path=path, ecn=ecn, cnp=cnp, rsvd=rsvd)


def pack_req(flow, gen, post_end, kind=REQ_POST, rsvd=0):
    return REQ_DESC.pack(kind=kind, flow=flow, gen=gen,
                         post_end=post_end & 0xFFFFFFFF, rsvd=rsvd)


def unpack_beat(word):
    """Decisions of one m_axis_tx beat, oldest first, with slot valid bits."""
    beat = TX_BEAT.unpack(word)
    return [DECISION.unpack(beat.slot0), DECISION.unpack(beat.slot1)]


def unpack_read(words):
    value = 0
    for index, word in enumerate(words):
        value |= (word & 0xFFFFFFFF) << (32 * index)
    fb = FB_CTX.unpack(value & ((1 << FB_CTX.width) - 1))
    tx = TX_CTX.unpack(value >> FB_CTX.width)
    return fb, tx


def cmd_args_word(mode, cls, policy, path):
    return (mode & 0x3) | ((cls & 0x7) << 2) | ((policy & 0x3) << 5) | ((path & 0xF) << 7)


# SERIAL ARITHMETIC ON 32-BIT OFFSETS
OFFSET_MASK = 0xFFFFFFFF


def seq_gt(a, b):
    diff = (a - b) & OFFSET_MASK
    return diff != 0 and not (diff >> 31)


def seq_ge(a, b):
    return a == b or seq_gt(a, b)


def seq_max(a, b):
    return a if seq_gt(a, b) else b


def seq_add(a, b):
    return (a + b) & OFFSET_MASK


def seq_diff(a, b):
    """a - b as a signed serial difference."""
    diff = (a - b) & OFFSET_MASK
    return diff - (1 << 32) if diff >> 31 else diff


def bank_of(flow):
    return (flow ^ (flow >> 4) ^ (flow >> 8) ^ (flow >> 12)) & 0xF
