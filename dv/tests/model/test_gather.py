"""Gather lists in the reference model (doc/descriptors.rst, "Gather list"): the entry layout,
the descriptor fields and check, and the source or error a list gives."""

import struct

from ampmodel.gather import (gather_desc_fields, gather_source, pack_gather_entry,
                             pack_gather_list, unpack_gather_list)
from ampmodel.records import FLAG_GATHER, FLAG_IRQ, ErrCode, make_desc, validate_desc


class Mem:
    """A sparse byte memory with the host memory's read(addr, n)."""

    def __init__(self):
        self.data = {}

    def write(self, addr, raw):
        for k, byte in enumerate(raw):
            self.data[addr + k] = byte

    def read(self, addr, n):
        return bytes(self.data.get(addr + k, 0) for k in range(n))


def lay_out(mem, pieces, list_addr=0x5003, first=0x10_0007, tail=()):
    entries = []
    addr = first
    for piece in pieces:
        mem.write(addr, piece)
        entries.append((addr, len(piece)))
        addr += len(piece) + 4099
    entries += list(tail)
    mem.write(list_addr, pack_gather_list(entries))
    return list_addr, entries


def test_entry_layout():
    # Offsets typed in from the page: address at 0 (8 bytes), length at 8 (4), reserved at 12.
    raw = pack_gather_entry(0x0000_1234_5678_9ABC, 0x0102_0304)
    assert raw == struct.pack("<Q", 0x123456789ABC) + bytes((4, 3, 2, 1)) + bytes(4)
    assert unpack_gather_list(raw * 3) == [(0x123456789ABC, 0x01020304, 0)] * 3


def test_desc_fields_and_check():
    fields = gather_desc_fields(0x4001, [(0x100, 5), (0x200, 0), (0x300, 7)], FLAG_IRQ)
    assert fields == {"src_addr": 0x4001, "src_len": 12, "gather_count": 3,
                      "flags": FLAG_IRQ | FLAG_GATHER}
    desc = make_desc(opcode=2, format=1, dst_cap=64, dst_addr=0x2000, cmpl_addr=0x3000,
                     **fields)
    assert validate_desc(desc) == ErrCode.NONE
    assert validate_desc({**desc, "gather_count": 0}) == ErrCode.BAD_LENGTH
    # The count is checked only with the gather flag.
    assert validate_desc({**desc, "gather_count": 0, "flags": FLAG_IRQ}) == ErrCode.NONE


def test_source_in_list_order():
    mem = Mem()
    pieces = [b"a", b"", b"bcd", b"efghij", b""]
    list_addr, entries = lay_out(mem, pieces)
    assert gather_source(mem.read, list_addr, len(entries), 10) == (b"abcdefghij",
                                                                    ErrCode.NONE)
    # src_len below the sum: the first src_len bytes; entries past them are not reached, so
    # a bad address there is no error.
    list_addr, entries = lay_out(mem, pieces, list_addr=0x9001, tail=[(1 << 48, 5)])
    assert len(entries) == 6
    assert gather_source(mem.read, list_addr, len(entries), 10) == (b"abcdefghij",
                                                                    ErrCode.NONE)
    assert gather_source(mem.read, list_addr, len(entries), 11) == (b"", ErrCode.GATHER_LIST)
    assert gather_source(mem.read, list_addr, len(entries), 4) == (b"abcd", ErrCode.NONE)


def test_list_errors():
    mem = Mem()
    list_addr, entries = lay_out(mem, [b"abc", b"defg"])
    assert gather_source(mem.read, list_addr, 2, 8) == (b"", ErrCode.GATHER_LIST)
    assert gather_source(mem.read, list_addr, 0, 1) == (b"", ErrCode.BAD_LENGTH)
    bad = [(entries[0][0], 3), (entries[1][0] | 1 << 63, 4)]
    mem.write(list_addr, pack_gather_list(bad))
    assert gather_source(mem.read, list_addr, 2, 7) == (b"", ErrCode.GATHER_LIST)
    assert gather_source(mem.read, list_addr, 2, 3) == (b"abc", ErrCode.NONE)
