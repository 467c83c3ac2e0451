"""Descriptor (64 B) and completion record (32 B) layouts, field encodings and error codes.

Layouts follow doc/descriptors.rst (little-endian, by byte offset); names and values follow
rtl/pkg/amp_pkg.sv. Records are plain dicts keyed by the packed structs' member names. The
encodings are enumerations made with the functional IntEnum form.
"""

import struct
from enum import IntEnum

from .config import Config, get_config

Opcode = IntEnum("Opcode", {"NOP": 0, "COMPRESS": 1, "DECOMPRESS": 2})
Format = IntEnum("Format", {"RAW": 0, "ZLIB": 1, "GZIP": 2, "ZSTD": 3, "LZ4": 4})
Level = IntEnum("Level", {"FAST": 0, "DEFAULT": 1})
Huff = IntEnum("Huff", {"STORED": 0, "FIXED": 1, "DYNAMIC": 2, "AUTO": 3})
CmplStatus = IntEnum("CmplStatus", {"OK": 0, "ERROR": 1})

# Descriptor flag bits (byte 5).
FLAG_FIRST = 1 << 0
FLAG_LAST = 1 << 1
FLAG_GATHER = 1 << 2
FLAG_IRQ = 1 << 3
FLAG_MIDDLE = 1 << 4
FLAGS_DEFINED_MASK = 0x1F
# The place of a decompress job in a stateful stream, by flags (middle, last, first); any other
# combination of the three bits is BAD_FLAGS.
STATEFUL_FLAGS = {"whole": 0, "first": FLAG_FIRST, "middle": FLAG_MIDDLE, "last": FLAG_LAST}
_STATEFUL_BY_BITS = {0: "whole", FLAG_FIRST | FLAG_LAST: "whole", FLAG_FIRST: "first",
                     FLAG_MIDDLE: "middle", FLAG_LAST: "last"}
# Completion record flags (byte 3): bit 7 is set in every record the block writes.
CMPL_FLAG_VALID = 1 << 7

ErrCode = IntEnum(
    "ErrCode",
    {
        "NONE": 0x00,
        "BAD_OPCODE": 0x01,
        "BAD_FORMAT": 0x02,
        "BAD_LEVEL": 0x03,
        "BAD_HUFF": 0x04,
        "BAD_LANES": 0x05,
        "BAD_PRIME": 0x06,
        "BAD_LENGTH": 0x07,
        "BAD_ADDR": 0x08,
        "BAD_FLAGS": 0x09,
        "UNSUPPORTED": 0x0A,
        "RD_SLVERR": 0x10,
        "RD_DECERR": 0x11,
        "WR_SLVERR": 0x12,
        "WR_DECERR": 0x13,
        "GATHER_LIST": 0x14,
        "ABORTED": 0x18,
        "OUT_OVERFLOW": 0x19,
        "HDR_CHECK": 0x20,
        "HDR_METHOD": 0x21,
        "HDR_WINDOW": 0x22,
        "HDR_FLAGS": 0x23,
        "HDR_CRC": 0x24,
        "HDR_DICT": 0x25,
        "BLOCK_TYPE": 0x26,
        "STORED_LEN": 0x27,
        "TOO_MANY_SYMS": 0x28,
        "CL_SET": 0x29,
        "BL_REPEAT": 0x2A,
        "MISSING_EOB": 0x2B,
        "LITLEN_SET": 0x2C,
        "DIST_SET": 0x2D,
        "LITLEN_CODE": 0x2E,
        "DIST_CODE": 0x2F,
        "DIST_TOO_FAR": 0x30,
        "DATA_CHECK": 0x31,
        "LENGTH_CHECK": 0x32,
        "INPUT_END": 0x33,
        "CTX_INVALID": 0x34,
        "ZSTD_MAGIC": 0x40,
        "ZSTD_RESERVED": 0x41,
        "ZSTD_WINDOW": 0x42,
        "ZSTD_DICT": 0x43,
        "ZSTD_BLOCK_TYPE": 0x44,
        "ZSTD_BLOCK_SIZE": 0x45,
        "ZSTD_LITERALS": 0x46,
        "ZSTD_HUF_TREE": 0x47,
        "ZSTD_HUF_STREAM": 0x48,
        "ZSTD_TREELESS": 0x49,
        "ZSTD_FSE_TABLE": 0x4A,
        "ZSTD_SEQ_HEADER": 0x4B,
        "ZSTD_SEQ_STREAM": 0x4C,
        "ZSTD_LIT_OVERRUN": 0x4D,
        "ZSTD_OFFSET": 0x4E,
        "ZSTD_BLOCK_OUTPUT": 0x4F,
        "ZSTD_CHECKSUM": 0x50,
        "ZSTD_CONTENT_SIZE": 0x51,
        "ZSTD_HISTORY": 0x52,
        "LZ4_OFFSET": 0x60,
        "LZ4_HISTORY": 0x61,
    },
)

# The enumerator names of amp_err_e in rtl/pkg/amp_pkg.sv, by code.
SV_ERR_NAME = {
    0x00: "ErrNone",
    0x01: "ErrBadOpcode",
    0x02: "ErrBadFormat",
    0x03: "ErrBadLevel",
    0x04: "ErrBadHuff",
    0x05: "ErrBadLanes",
    0x06: "ErrBadPrime",
    0x07: "ErrBadLength",
    0x08: "ErrBadAddr",
    0x09: "ErrBadFlags",
    0x0A: "ErrUnsupported",
    0x10: "ErrRdSlverr",
    0x11: "ErrRdDecerr",
    0x12: "ErrWrSlverr",
    0x13: "ErrWrDecerr",
    0x14: "ErrGatherList",
    0x18: "ErrAborted",
    0x19: "ErrOutOverflow",
    0x20: "ErrHdrCheck",
    0x21: "ErrHdrMethod",
    0x22: "ErrHdrWindow",
    0x23: "ErrHdrFlags",
    0x24: "ErrHdrCrc",
    0x25: "ErrHdrDict",
    0x26: "ErrBlockType",
    0x27: "ErrStoredLen",
    0x28: "ErrTooManySyms",
    0x29: "ErrClSet",
    0x2A: "ErrBlRepeat",
    0x2B: "ErrMissingEob",
    0x2C: "ErrLitLenSet",
    0x2D: "ErrDistSet",
    0x2E: "ErrLitLenCode",
    0x2F: "ErrDistCode",
    0x30: "ErrDistTooFar",
    0x31: "ErrDataCheck",
    0x32: "ErrLengthCheck",
    0x33: "ErrInputEnd",
    0x34: "ErrCtxInvalid",
    0x40: "ErrZstdMagic",
    0x41: "ErrZstdReserved",
    0x42: "ErrZstdWindow",
    0x43: "ErrZstdDict",
    0x44: "ErrZstdBlockType",
    0x45: "ErrZstdBlockSize",
    0x46: "ErrZstdLiterals",
    0x47: "ErrZstdHufTree",
    0x48: "ErrZstdHufStream",
    0x49: "ErrZstdTreeless",
    0x4A: "ErrZstdFseTable",
    0x4B: "ErrZstdSeqHeader",
    0x4C: "ErrZstdSeqStream",
    0x4D: "ErrZstdLitOverrun",
    0x4E: "ErrZstdOffset",
    0x4F: "ErrZstdBlockOutput",
    0x50: "ErrZstdChecksum",
    0x51: "ErrZstdContentSize",
    0x52: "ErrZstdHistory",
    0x60: "ErrLz4Offset",
    0x61: "ErrLz4History",
}

DESC_BYTES = 64
CMPL_BYTES = 32
GATHER_ENTRY_BYTES = 16
MAX_PRIME_BYTES = 32768
SRC_LEN_LIMIT = 1 << 29
ADDR_HIGH_MASK = 0xFFFF_0000_0000_0000

# (name, struct code) in memory order; "reserved" is 10 bytes at offset 54.
_DESC_FIELDS = (
    ("opcode", "B"),
    ("format", "B"),
    ("level", "B"),
    ("huff", "B"),
    ("lanes", "B"),
    ("flags", "B"),
    ("prime_len", "H"),
    ("src_addr", "Q"),
    ("src_len", "I"),
    ("dst_cap", "I"),
    ("dst_addr", "Q"),
    ("cmpl_addr", "Q"),
    ("ctx_addr", "Q"),
    ("job_id", "I"),
    ("gather_count", "H"),
    ("reserved", "10s"),
)
_DESC_STRUCT = struct.Struct("<" + "".join(code for _, code in _DESC_FIELDS))

_CMPL_FIELDS = (
    ("status", "B"),
    ("err_code", "B"),
    ("queue", "B"),
    ("flags", "B"),
    ("job_id", "I"),
    ("consumed", "I"),
    ("produced", "I"),
    ("checksum", "I"),
    ("err_bit_offset", "I"),
    ("start_stamp", "I"),
    ("end_stamp", "I"),
)
_CMPL_STRUCT = struct.Struct("<" + "".join(code for _, code in _CMPL_FIELDS))

assert _DESC_STRUCT.size == DESC_BYTES
assert _CMPL_STRUCT.size == CMPL_BYTES


def desc_defaults() -> dict:
    """A descriptor with every field zero (a nop)."""
    fields = {name: 0 for name, _ in _DESC_FIELDS}
    fields["reserved"] = bytes(10)
    return fields


def make_desc(**kwargs) -> dict:
    """A descriptor dict: zero fields, updated with the keyword arguments."""
    fields = desc_defaults()
    for key, value in kwargs.items():
        if key not in fields:
            raise KeyError(f"unknown descriptor field {key}")
        fields[key] = value
    return fields


def pack_desc(fields: dict) -> bytes:
    """Pack a descriptor dict into its 64 memory bytes."""
    full = desc_defaults()
    full.update(fields)
    values = [int(full[name]) if name != "reserved" else bytes(full[name]) for name, _ in
              _DESC_FIELDS]
    if len(values[-1]) != 10:
        raise ValueError("reserved must be 10 bytes")
    return _DESC_STRUCT.pack(*values)


def unpack_desc(raw: bytes) -> dict:
    """Unpack 64 descriptor bytes into a dict (enumerated fields stay plain integers)."""
    if len(raw) != DESC_BYTES:
        raise ValueError(f"descriptor is {DESC_BYTES} bytes, got {len(raw)}")
    return dict(zip((name for name, _ in _DESC_FIELDS), _DESC_STRUCT.unpack(raw)))


def cmpl_defaults() -> dict:
    fields = {name: 0 for name, _ in _CMPL_FIELDS}
    fields["flags"] = CMPL_FLAG_VALID
    return fields


def pack_cmpl(fields: dict) -> bytes:
    """Pack a completion record dict into its 32 memory bytes."""
    full = cmpl_defaults()
    full.update(fields)
    return _CMPL_STRUCT.pack(*(int(full[name]) for name, _ in _CMPL_FIELDS))


def unpack_cmpl(raw: bytes) -> dict:
    if len(raw) != CMPL_BYTES:
        raise ValueError(f"completion record is {CMPL_BYTES} bytes, got {len(raw)}")
    return dict(zip((name for name, _ in _CMPL_FIELDS), _CMPL_STRUCT.unpack(raw)))


def stateful_flags(position: str) -> int:
    """The flag bits of a job's place in a stateful stream: "whole" (stateless), "first",
    "middle" or "last"."""
    return STATEFUL_FLAGS[position]


def stateful_position(flags: int):
    """"whole", "first", "middle" or "last" from the flags byte, or None for a combination that
    is BAD_FLAGS (the middle bit with first or last)."""
    return _STATEFUL_BY_BITS.get(flags & (FLAG_FIRST | FLAG_LAST | FLAG_MIDDLE))


def is_stateful(fields: dict) -> bool:
    """A job is stateful when its flags mark it the first, a middle or the last job of a
    stream."""
    return stateful_position(fields.get("flags", 0)) in ("first", "middle", "last")


def validate_desc(fields: dict, config="server", unsupported=None) -> int:
    """Return the first failing descriptor-check code of doc/descriptors.rst, or 0.

    ``unsupported`` is an optional predicate on the descriptor that says whether it asks for a
    defined feature that the build does not implement (code UNSUPPORTED).
    A nop carries only opcode, flags, cmpl_addr and job_id: its other fields are not checked,
    except the reserved bytes.
    """
    cfg: Config = get_config(config)
    full = desc_defaults()
    full.update(fields)
    opcode = full["opcode"]
    if opcode > Opcode.DECOMPRESS:
        return ErrCode.BAD_OPCODE
    is_nop = opcode == Opcode.NOP
    is_cmp = opcode == Opcode.COMPRESS
    if not is_nop and full["format"] > Format.LZ4:
        return ErrCode.BAD_FORMAT
    if is_cmp:
        if full["level"] > Level.DEFAULT:
            return ErrCode.BAD_LEVEL
        if full["huff"] > Huff.AUTO:
            return ErrCode.BAD_HUFF
        if full["lanes"] > cfg.num_cmp_lanes:
            return ErrCode.BAD_LANES
        if full["prime_len"] > cfg.max_prime:
            return ErrCode.BAD_PRIME
    if not is_nop:
        if opcode == Opcode.DECOMPRESS and full["src_len"] == 0:
            return ErrCode.BAD_LENGTH
        if full["src_len"] >= SRC_LEN_LIMIT:
            return ErrCode.BAD_LENGTH
        if full["flags"] & FLAG_GATHER and full["gather_count"] == 0:
            return ErrCode.BAD_LENGTH
    addr_fields = ("cmpl_addr",) if is_nop else ("src_addr", "dst_addr", "cmpl_addr")
    for name in addr_fields:
        if full[name] & ADDR_HIGH_MASK:
            return ErrCode.BAD_ADDR
    if full["cmpl_addr"] % 32:
        return ErrCode.BAD_ADDR
    # ctx_addr is checked only for a job with exactly one of first, last and middle: the
    # middle bit with first or last falls through to BAD_FLAGS whatever ctx_addr holds.
    position = stateful_position(full["flags"])
    if not is_nop and position in ("first", "middle", "last") and (
            full["ctx_addr"] % 64 or full["ctx_addr"] & ADDR_HIGH_MASK):
        return ErrCode.BAD_ADDR
    if full["flags"] & ~FLAGS_DEFINED_MASK & 0xFF:
        return ErrCode.BAD_FLAGS
    if position is None or (position == "middle" and opcode != Opcode.DECOMPRESS):
        return ErrCode.BAD_FLAGS
    if any(bytes(full["reserved"])):
        return ErrCode.BAD_FLAGS
    if is_cmp and position in ("first", "last"):
        return ErrCode.UNSUPPORTED
    # Zstandard frames and LZ4 blocks: decompress only, stateless only.
    if not is_nop and full["format"] in (Format.ZSTD, Format.LZ4) and (
            is_cmp or position != "whole"):
        return ErrCode.UNSUPPORTED
    if unsupported is not None and unsupported(full):
        return ErrCode.UNSUPPORTED
    return ErrCode.NONE


# LZ77 token (amp_tok_t): is_match, len_lit (9 bits: the match length, or the literal in bits
# 7..0), distance (16 bits, zero for a literal).
TOK_LEN_W = 9
TOK_DIST_W = 16
TOK_W = 1 + TOK_LEN_W + TOK_DIST_W


def pack_tok(length: int, value: int) -> int:
    """A token as the packed 26-bit value: ``length`` 0 is a literal ``value``, else a match
    of ``length`` at distance ``value``."""
    if length == 0:
        return (value & 0xFF) << TOK_DIST_W
    return (1 << (TOK_LEN_W + TOK_DIST_W)) | (length << TOK_DIST_W) | value


def unpack_tok(word: int):
    """The inverse of ``pack_tok``: ``(length, value)``."""
    if word >> (TOK_LEN_W + TOK_DIST_W) & 1:
        return (word >> TOK_DIST_W) & ((1 << TOK_LEN_W) - 1), word & ((1 << TOK_DIST_W) - 1)
    return 0, (word >> TOK_DIST_W) & 0xFF
