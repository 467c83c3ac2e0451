"""Inflate of raw Deflate, zlib and gzip streams (Deflate spec., zlib spec., gzip spec.), with the
error codes and bit offsets of doc/descriptors.rst.

Acceptance follows zlib: a code-length code must be complete (an all-zero one decodes every
symbol as length 0 from one bit); a literal/length or distance code may be incomplete only
when it is a single code of length 1; an all-zero distance code is accepted and any distance
decoded with it is an invalid distance code; symbols 286 and 287 and distance codes 30 and 31
are invalid, in fixed blocks too. Where input runs out before a field is complete the error is
INPUT_END, checked before the field's value is judged (as zlib waits for the whole field).
"""

from .checksum import adler32, crc32
from .deflate_enc import (CL_ORDER, DIST_BASE, DIST_EXTRA, FIXED_DIST_LENS, FIXED_LITLEN_LENS,
                          LENGTH_BASE, LENGTH_EXTRA)
from .errors import InflateError
from .records import ErrCode, Format

HIST_BYTES = 32768
MAX_BITS = 15

# Where a run is: the context record's resume field (doc/descriptors.rst, "Context record").
LAYER_HEADER = 0
LAYER_BLOCK_HEADER = 1
LAYER_STORED = 2
LAYER_FIXED = 3
LAYER_DYNAMIC = 4
LAYER_TRAILER = 5

# Table-build results.
CODE_OK = 0
CODE_OVER = 1
CODE_INCOMPLETE = 2
CODE_EMPTY = 3


def _reverse(code: int, length: int) -> int:
    result = 0
    for _ in range(length):
        result = (result << 1) | (code & 1)
        code >>= 1
    return result


def code_kind(lengths) -> int:
    """Classify a set of code lengths: complete, over-subscribed, incomplete or empty."""
    count = [0] * (MAX_BITS + 1)
    for length in lengths:
        count[length] += 1
    if all(c == 0 for c in count[1:]):
        return CODE_EMPTY
    left = 1
    for bits in range(1, MAX_BITS + 1):
        left = (left << 1) - count[bits]
        if left < 0:
            return CODE_OVER
    return CODE_INCOMPLETE if left > 0 else CODE_OK


def build_decode_table(lengths):
    """A one-level decode table indexed by the next ``max_len`` stream bits.

    Returns ``(table, max_len)``; an entry is ``symbol << 4 | code length``, or -1 for bits
    that start no code (an invalid entry uses one bit). An empty code gives a one-bit table
    of invalid entries.
    """
    max_len = max(lengths, default=0)
    if max_len == 0:
        return [-1, -1], 1
    size = 1 << max_len
    table = [-1] * size
    bl_count = [0] * (max_len + 1)
    for length in lengths:
        if length:
            bl_count[length] += 1
    next_code = [0] * (max_len + 1)
    code = 0
    for bits in range(1, max_len + 1):
        code = (code + bl_count[bits - 1]) << 1 if bits > 1 else 0
        next_code[bits] = code
    for sym, length in enumerate(lengths):
        if length:
            rev = _reverse(next_code[length], length)
            next_code[length] += 1
            table[rev::1 << length] = [(sym << 4) | length] * (size >> length)
    return table, max_len


_FIXED = None


def fixed_tables():
    global _FIXED
    if _FIXED is None:
        _FIXED = (build_decode_table(FIXED_LITLEN_LENS), build_decode_table(FIXED_DIST_LENS))
    return _FIXED


def inflate(data: bytes, fmt: int = Format.RAW, dst_cap=None, history: bytes = b"") -> dict:
    """Inflate ``data`` (src_len bytes) as format ``fmt`` (0 raw, 1 zlib, 2 gzip).

    ``dst_cap`` is the destination capacity (None: unlimited); ``history`` is earlier output
    that matches may reach into (at most the last 32 KiB is used). Returns a dict with
    err_code, err_bit_offset, consumed, produced, checksum (Adler-32 for zlib, CRC-32 for raw
    and gzip, of the output written), output (the bytes written), blocks and final_bit (the
    bit after the final block, or None).
    """
    run = _Run(bytes(data), fmt, dst_cap, bytes(history[-HIST_BYTES:]))
    err_code = 0
    err_offset = 0
    try:
        run.stream()
    except InflateError as exc:
        err_code = exc.code
        err_offset = exc.offset
    output = bytes(run.out[run.hist_len:])
    if err_code:
        consumed = min(len(data), err_offset // 8)
    else:
        consumed = run.consumed
    checksum = adler32(output) if fmt == Format.ZLIB else crc32(output)
    return {
        "err_code": err_code,
        "err_bit_offset": err_offset,
        "consumed": consumed,
        "produced": len(output),
        "checksum": checksum,
        "output": output,
        "blocks": run.blocks,
        "final_bit": run.final_bit,
    }


class _Run:
    """State of one inflate: the padded source, the bit position and the output."""

    def __init__(self, data: bytes, fmt: int, dst_cap, history: bytes):
        self.data = data
        self.src = data + bytes(16)
        self.total = 8 * len(data)
        self.pos = 0
        self.fmt = fmt
        self.out = bytearray(history)
        self.hist_len = len(history)
        self.limit = None if dst_cap is None else self.hist_len + dst_cap
        self.consumed = 0
        self.blocks = 0
        self.final_bit = None
        # Where the run is, for a stateful job's context record (context.py): the layer
        # (LAYER_* above), the final-block flag, the stored bytes left, the code lengths and the
        # header's bit range (from HLIT to the first symbol) of the current dynamic block, the
        # bit where the unit that the source did not complete starts (``mark``, the resume
        # point) and, inside a Huffman block, which field of the symbol was cut.
        self.layer = LAYER_HEADER
        self.final = 0
        self.stored_left = 0
        self.dyn_lens = None
        self.dyn_span = None
        self.mark = 0
        self.cut_phase = None

    # -- bit access -----------------------------------------------------------------------

    def end(self):
        raise InflateError(ErrCode.INPUT_END, self.total, "input ended")

    def need(self, nbits: int) -> None:
        if self.pos + nbits > self.total:
            self.end()

    def bits(self, nbits: int) -> int:
        """Take ``nbits`` bits, least significant first."""
        if nbits == 0:
            return 0
        self.need(nbits)
        pos = self.pos
        first = pos >> 3
        last = (pos + nbits + 7) >> 3
        value = (int.from_bytes(self.src[first:last], "little") >> (pos & 7)) & ((1 << nbits) - 1)
        self.pos = pos + nbits
        return value

    def byte_at(self, byte_index: int) -> int:
        if byte_index >= len(self.data):
            self.end()
        return self.data[byte_index]

    def decode(self, table, max_len) -> int:
        """Decode one symbol; returns the symbol or -1 for an invalid code (one bit taken)."""
        pos = self.pos
        first = pos >> 3
        peek = (int.from_bytes(self.src[first:first + 3], "little") >> (pos & 7)) & (
            (1 << max_len) - 1)
        entry = table[peek]
        length = 1 if entry < 0 else entry & 15
        if pos + length > self.total:
            self.end()
        self.pos = pos + length
        return -1 if entry < 0 else entry >> 4

    # -- output ---------------------------------------------------------------------------

    def room(self):
        return None if self.limit is None else self.limit - len(self.out)

    # -- stream layers --------------------------------------------------------------------

    def stream(self) -> None:
        if self.fmt == Format.ZLIB:
            self.zlib_header()
        elif self.fmt == Format.GZIP:
            self.gzip_header()
        self.deflate()
        self.pos = (self.pos + 7) & ~7
        self.layer = LAYER_TRAILER
        self.mark = self.pos
        if self.fmt == Format.ZLIB:
            at = self.pos
            value = self.bits(32)
            value = int.from_bytes(value.to_bytes(4, "little"), "big")
            if value != adler32(bytes(self.out[self.hist_len:])):
                raise InflateError(ErrCode.DATA_CHECK, at, "Adler-32 trailer")
        elif self.fmt == Format.GZIP:
            at = self.pos
            value = self.bits(32)
            if value != crc32(bytes(self.out[self.hist_len:])):
                raise InflateError(ErrCode.DATA_CHECK, at, "CRC-32 trailer")
            at = self.pos
            value = self.bits(32)
            if value != (len(self.out) - self.hist_len) & 0xFFFFFFFF:
                raise InflateError(ErrCode.LENGTH_CHECK, at, "ISIZE trailer")
        self.consumed = self.pos >> 3

    def zlib_header(self) -> None:
        self.need(16)
        cmf = self.data[0]
        flg = self.data[1]
        if ((cmf << 8) | flg) % 31:
            raise InflateError(ErrCode.HDR_CHECK, 0, "FCHECK")
        if cmf & 15 != 8:
            raise InflateError(ErrCode.HDR_METHOD, 0, "CM")
        if (cmf >> 4) > 7:
            raise InflateError(ErrCode.HDR_WINDOW, 0, "CINFO")
        if flg & 0x20:
            raise InflateError(ErrCode.HDR_DICT, 8, "FDICT")
        self.pos = 16

    def gzip_header(self) -> None:
        self.need(16)
        if self.data[0] != 0x1F or self.data[1] != 0x8B:
            raise InflateError(ErrCode.HDR_CHECK, 0, "gzip magic")
        self.need(32)
        if self.data[2] != 8:
            raise InflateError(ErrCode.HDR_METHOD, 16, "CM")
        flg = self.data[3]
        if flg & 0xE0:
            raise InflateError(ErrCode.HDR_FLAGS, 24, "FLG reserved bits")
        index = 10
        self.need(8 * index)  # MTIME, XFL, OS
        if flg & 0x04:  # FEXTRA
            xlen = self.byte_at(index) | (self.byte_at(index + 1) << 8)
            index += 2 + xlen
            if index > len(self.data):
                self.end()
        if flg & 0x08:  # FNAME
            while self.byte_at(index) != 0:
                index += 1
            index += 1
        if flg & 0x10:  # FCOMMENT
            while self.byte_at(index) != 0:
                index += 1
            index += 1
        if flg & 0x02:  # FHCRC
            value = self.byte_at(index) | (self.byte_at(index + 1) << 8)
            if value != crc32(self.data[:index]) & 0xFFFF:
                raise InflateError(ErrCode.HDR_CRC, 8 * index, "header CRC16")
            index += 2
        self.pos = 8 * index

    def deflate(self) -> None:
        while True:
            header = self.pos
            self.layer = LAYER_BLOCK_HEADER
            self.mark = header
            self.dyn_lens = None
            self.dyn_span = None
            final = self.bits(1)
            btype = self.bits(2)
            self.final = final
            self.blocks += 1
            if btype == 0:
                self.stored_block()
            elif btype == 1:
                (ltab, lmax), (dtab, dmax) = fixed_tables()
                self.layer = LAYER_FIXED
                self.huffman_block(ltab, lmax, dtab, dmax)
            elif btype == 2:
                (ltab, lmax), (dtab, dmax) = self.dynamic_header(header)
                self.dyn_span = (header + 3, self.pos)
                self.layer = LAYER_DYNAMIC
                self.huffman_block(ltab, lmax, dtab, dmax)
            else:
                raise InflateError(ErrCode.BLOCK_TYPE, header, "BTYPE 3")
            if final:
                self.final_bit = self.pos
                return

    def stored_block(self) -> None:
        self.pos = (self.pos + 7) & ~7
        len_at = self.pos
        length = self.bits(16)
        nlen = self.bits(16)
        if length != nlen ^ 0xFFFF:
            raise InflateError(ErrCode.STORED_LEN, len_at, "LEN/NLEN")
        start = self.pos >> 3
        avail = len(self.data) - start
        self.layer = LAYER_STORED
        self.stored_left = length
        self.mark = self.pos
        room = self.room()
        if room is not None and room < length and room < avail:
            self.out += self.data[start:start + room]
            raise InflateError(ErrCode.OUT_OVERFLOW, self.pos + 8 * room, "stored byte")
        if avail < length:
            self.out += self.data[start:start + avail]
            self.stored_left = length - avail
            self.mark = self.total
            self.end()
        self.out += self.data[start:start + length]
        self.pos += 8 * length
        self.stored_left = 0

    def dynamic_header(self, header: int):
        nlen = self.bits(5) + 257
        ndist = self.bits(5) + 1
        ncode = self.bits(4) + 4
        if nlen > 286 or ndist > 30:
            raise InflateError(ErrCode.TOO_MANY_SYMS, header, "HLIT/HDIST")
        cl_lens = [0] * 19
        for i in range(ncode):
            cl_lens[CL_ORDER[i]] = self.bits(3)
        kind = code_kind(cl_lens)
        if kind in (CODE_OVER, CODE_INCOMPLETE):
            raise InflateError(ErrCode.CL_SET, header, "code-length code")
        if kind == CODE_EMPTY:
            # zlib's table for an empty code-length code decodes length 0 from one bit.
            ctab, cmax = [0 << 4 | 1, 0 << 4 | 1], 1
        else:
            ctab, cmax = build_decode_table(cl_lens)
        lens = []
        total = nlen + ndist
        while len(lens) < total:
            sym_at = self.pos
            sym = self.decode(ctab, cmax)
            if sym < 16:
                lens.append(sym)
                continue
            if sym == 16:
                copy = 3 + self.bits(2)
                if not lens:
                    raise InflateError(ErrCode.BL_REPEAT, sym_at, "repeat with no length")
                value = lens[-1]
            elif sym == 17:
                copy = 3 + self.bits(3)
                value = 0
            else:
                copy = 11 + self.bits(7)
                value = 0
            if len(lens) + copy > total:
                raise InflateError(ErrCode.BL_REPEAT, sym_at, "repeat past the lengths")
            lens.extend([value] * copy)
        lit_lens = lens[:nlen]
        dist_lens = lens[nlen:]
        self.dyn_lens = list(lens)
        if lit_lens[256] == 0:
            raise InflateError(ErrCode.MISSING_EOB, header, "no end-of-block code")
        kind = code_kind(lit_lens)
        if kind == CODE_OVER or (kind == CODE_INCOMPLETE and max(lit_lens) != 1):
            raise InflateError(ErrCode.LITLEN_SET, header, "literal/length code")
        kind = code_kind(dist_lens)
        if kind == CODE_OVER or (kind == CODE_INCOMPLETE and max(dist_lens) != 1):
            raise InflateError(ErrCode.DIST_SET, header, "distance code")
        return build_decode_table(lit_lens), build_decode_table(dist_lens)

    def huffman_block(self, ltab, lmax, dtab, dmax) -> None:
        src = self.src
        total = self.total
        out = self.out
        limit = self.limit
        lmask = (1 << lmax) - 1
        dmask = (1 << dmax) - 1
        from_bytes = int.from_bytes
        pos = self.pos
        sym_at = pos
        phase = "litlen"
        try:
            while True:
                sym_at = pos
                phase = "litlen"
                first = pos >> 3
                entry = ltab[(from_bytes(src[first:first + 3], "little") >> (pos & 7)) & lmask]
                if entry < 0:
                    if pos + 1 > total:
                        self.end()
                    raise InflateError(ErrCode.LITLEN_CODE, sym_at, "code not in the table")
                pos += entry & 15
                if pos > total:
                    self.end()
                sym = entry >> 4
                if sym < 256:
                    if limit is not None and len(out) >= limit:
                        raise InflateError(ErrCode.OUT_OVERFLOW, sym_at, "literal")
                    out.append(sym)
                    continue
                if sym == 256:
                    break
                if sym >= 286:
                    raise InflateError(ErrCode.LITLEN_CODE, sym_at, f"symbol {sym}")
                idx = sym - 257
                phase = "length_extra"
                length = LENGTH_BASE[idx]
                nbits = LENGTH_EXTRA[idx]
                if nbits:
                    if pos + nbits > total:
                        self.end()
                    first = pos >> 3
                    length += (from_bytes(src[first:first + 3], "little") >> (pos & 7)) & (
                        (1 << nbits) - 1)
                    pos += nbits
                dist_at = pos
                phase = "dist"
                first = pos >> 3
                entry = dtab[(from_bytes(src[first:first + 3], "little") >> (pos & 7)) & dmask]
                if entry < 0:
                    if pos + 1 > total:
                        self.end()
                    raise InflateError(ErrCode.DIST_CODE, dist_at, "code not in the table")
                pos += entry & 15
                if pos > total:
                    self.end()
                dsym = entry >> 4
                if dsym >= 30:
                    raise InflateError(ErrCode.DIST_CODE, dist_at, f"distance code {dsym}")
                phase = "dist_extra"
                dist = DIST_BASE[dsym]
                nbits = DIST_EXTRA[dsym]
                if nbits:
                    if pos + nbits > total:
                        self.end()
                    first = pos >> 3
                    dist += (from_bytes(src[first:first + 4], "little") >> (pos & 7)) & (
                        (1 << nbits) - 1)
                    pos += nbits
                have = len(out)
                if dist > have:
                    raise InflateError(ErrCode.DIST_TOO_FAR, dist_at, f"distance {dist}")
                overflow = limit is not None and have + length > limit
                if overflow:
                    length = limit - have
                if dist >= length:
                    out += out[have - dist:have - dist + length]
                else:
                    chunk = out[have - dist:]
                    out += (chunk * (length // dist + 1))[:length]
                if overflow:
                    raise InflateError(ErrCode.OUT_OVERFLOW, sym_at, "match")
        finally:
            self.pos = pos
            self.mark = sym_at
            self.cut_phase = phase
