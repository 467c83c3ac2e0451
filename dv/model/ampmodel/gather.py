"""Source gather (doc/descriptors.rst, "Gather list"): packing of a gather list and the source
a gather descriptor names.

A gather descriptor has flags.gather set, ``src_addr`` the address of the list (any byte
alignment) and ``gather_count`` its entries (1 to 65535). Each entry is 16 bytes,
little-endian: address (8 bytes, any alignment, bits 63..48 zero), length (4 bytes, 0
included), reserved (4 bytes, written zero). The elements' bytes in list order form the
source; ``src_len`` is the number of source bytes the job uses and must not exceed the sum of
the lengths.
"""

import struct

from .records import ADDR_HIGH_MASK, FLAG_GATHER, GATHER_ENTRY_BYTES, ErrCode

_ENTRY = struct.Struct("<QII")
assert _ENTRY.size == GATHER_ENTRY_BYTES


def pack_gather_entry(addr: int, length: int, reserved: int = 0) -> bytes:
    """One 16-byte list entry."""
    return _ENTRY.pack(addr, length, reserved)


def pack_gather_list(entries) -> bytes:
    """The list bytes of ``entries``, an iterable of (address, length)."""
    return b"".join(pack_gather_entry(addr, length) for addr, length in entries)


def unpack_gather_list(raw: bytes) -> list:
    """(address, length, reserved) of every entry of ``raw`` (a whole number of entries)."""
    if len(raw) % GATHER_ENTRY_BYTES:
        raise ValueError(f"a gather list is a multiple of {GATHER_ENTRY_BYTES} bytes, got "
                         f"{len(raw)}")
    return [_ENTRY.unpack_from(raw, k) for k in range(0, len(raw), GATHER_ENTRY_BYTES)]


def gather_desc_fields(list_addr: int, entries, flags: int = 0, src_len: int = None) -> dict:
    """Descriptor fields of a gather source: src_addr, src_len (default the sum of the
    lengths), gather_count, and ``flags`` with the gather bit set."""
    entries = list(entries)
    total = sum(length for _, length in entries)
    return {"src_addr": list_addr, "src_len": total if src_len is None else src_len,
            "gather_count": len(entries), "flags": flags | FLAG_GATHER}


def gather_source(read, list_addr: int, count: int, src_len: int):
    """The source of a gather job, read through ``read(addr, n) -> bytes`` (host memory).

    Returns ``(source, err_code)``: ``src_len`` bytes of the elements in list order and
    ``NONE``; or ``b""`` and ``BAD_LENGTH`` for ``gather_count`` 0 (a descriptor check), or
    ``GATHER_LIST`` when the job reads past the end of the list's elements (the lengths sum to
    less than ``src_len``) or an entry that the job reaches has address bits 63..48 set.
    Entries past the last byte used are not reached; zero-length entries before it are.
    """
    if count == 0:
        return b"", ErrCode.BAD_LENGTH
    entries = unpack_gather_list(read(list_addr, GATHER_ENTRY_BYTES * count))
    out = bytearray()
    for addr, length, _ in entries:
        if len(out) >= src_len:
            break
        if addr & ADDR_HIGH_MASK:
            return b"", ErrCode.GATHER_LIST
        out += read(addr, min(length, src_len - len(out)))
    if len(out) < src_len:
        return b"", ErrCode.GATHER_LIST
    return bytes(out), ErrCode.NONE
