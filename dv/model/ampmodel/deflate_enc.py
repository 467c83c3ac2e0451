"""Deflate block encoding and zlib/gzip framing (doc/compressed_output.rst, "Blocks",
"Framing"; Deflate spec., 3.2.2 to 3.2.7; zlib spec., 2.2; gzip spec., 2.3).

Tokens are the tokenizer's two parallel lists ``tok_len`` (0 for a literal) and ``tok_val``.
The dynamic-block functions take given code lengths; choosing them is the table builder's job.
"""

from .bitwriter import BitWriter, reverse_bits
from .config import get_config

STORED_MAX = 65535
END_OF_BLOCK = 256
BTYPE_STORED = 0
BTYPE_FIXED = 1
BTYPE_DYNAMIC = 2

# Deflate spec., section 3.2.5.
LENGTH_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83,
               99, 115, 131, 163, 195, 227, 258)
LENGTH_EXTRA = (0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5,
                5, 0)
DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769,
             1025, 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16385, 24577)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11,
              12, 12, 13, 13)
# Order of the code-length code lengths in a dynamic header (Deflate spec., section 3.2.7).
CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)

# Fixed Huffman code lengths (Deflate spec., section 3.2.6).
FIXED_LITLEN_LENS = [8] * 144 + [9] * 112 + [7] * 24 + [8] * 8
FIXED_DIST_LENS = [5] * 32


def _build_length_map():
    """For lengths 3..258: (code index 0..28, extra value, extra bits). 258 is code 285."""
    table = [None] * 259
    for length in range(3, 259):
        idx = 28 if length == 258 else max(i for i in range(28) if LENGTH_BASE[i] <= length)
        table[length] = (idx, length - LENGTH_BASE[idx], LENGTH_EXTRA[idx])
    return table


def _build_dist_map():
    """For distances 1..32768: (code 0..29, extra value, extra bits)."""
    table = [None] * 32769
    idx = 0
    for dist in range(1, 32769):
        while idx < 29 and DIST_BASE[idx + 1] <= dist:
            idx += 1
        table[dist] = (idx, dist - DIST_BASE[idx], DIST_EXTRA[idx])
    return table


LENGTH_MAP = _build_length_map()
DIST_MAP = _build_dist_map()


def length_code(length: int):
    """(symbol 257..285, extra value, extra bits) of a match length."""
    idx, extra, nbits = LENGTH_MAP[length]
    return 257 + idx, extra, nbits


def dist_code(dist: int):
    """(code 0..29, extra value, extra bits) of a match distance."""
    return DIST_MAP[dist]


def canonical_codes(lengths) -> list:
    """Canonical Huffman codes for the given code lengths (Deflate spec., section 3.2.2).

    Returns one code per symbol (0 where the length is 0). Raises ValueError if the lengths
    are over-subscribed.
    """
    max_len = max(lengths, default=0)
    bl_count = [0] * (max_len + 1)
    for length in lengths:
        if length:
            bl_count[length] += 1
    next_code = [0] * (max_len + 2)
    code = 0
    for bits in range(1, max_len + 1):
        code = (code + bl_count[bits - 1]) << 1 if bits > 1 else 0
        next_code[bits] = code
        if code + bl_count[bits] > (1 << bits):
            raise ValueError("over-subscribed code lengths")
    codes = [0] * len(lengths)
    for sym, length in enumerate(lengths):
        if length:
            codes[sym] = next_code[length]
            next_code[length] += 1
    return codes



def make_encode_tables(litlen_lens, dist_lens):
    """Packed (value, bits) tables for literals, lengths 3..258 and distances 1..32768.

    Each entry holds the symbol's code (bit-reversed for LSB-first packing) followed by its
    extra bits, so that a match is two writes.
    """
    lit_codes = canonical_codes(litlen_lens)
    dist_codes = canonical_codes(dist_lens)
    lit_rev = [reverse_bits(c, n) for c, n in zip(lit_codes, litlen_lens)]
    dist_rev = [reverse_bits(c, n) for c, n in zip(dist_codes, dist_lens)]
    lit_val = lit_rev[:256]
    lit_bits = list(litlen_lens[:256])
    len_val = [0] * 259
    len_bits = [0] * 259
    for length in range(3, 259):
        idx, extra, nbits = LENGTH_MAP[length]
        sym = 257 + idx
        if sym < len(litlen_lens) and litlen_lens[sym]:
            len_val[length] = lit_rev[sym] | (extra << litlen_lens[sym])
            len_bits[length] = litlen_lens[sym] + nbits
    dist_val = [0] * 32769
    dist_bits = [0] * 32769
    for dist in range(1, 32769):
        idx, extra, nbits = DIST_MAP[dist]
        if idx < len(dist_lens) and dist_lens[idx]:
            dist_val[dist] = dist_rev[idx] | (extra << dist_lens[idx])
            dist_bits[dist] = dist_lens[idx] + nbits
    eob = (lit_rev[END_OF_BLOCK], litlen_lens[END_OF_BLOCK])
    return lit_val, lit_bits, len_val, len_bits, dist_val, dist_bits, eob


_FIXED_TABLES = None


def fixed_tables():
    global _FIXED_TABLES
    if _FIXED_TABLES is None:
        _FIXED_TABLES = make_encode_tables(FIXED_LITLEN_LENS, FIXED_DIST_LENS)
    return _FIXED_TABLES


def write_tokens(bw: BitWriter, tok_len, tok_val, tables) -> None:
    """Append the codes of the tokens and then the end-of-block code."""
    lit_val, lit_bits, len_val, len_bits, dist_val, dist_bits, eob = tables
    acc = bw.acc
    nbits = bw.nbits
    out = bw.out
    for length, val in zip(tok_len, tok_val):
        if length == 0:
            bits = lit_bits[val]
            if not bits:
                raise ValueError(f"literal {val} has no code")
            acc |= lit_val[val] << nbits
            nbits += bits
        else:
            bits = len_bits[length]
            dbits = dist_bits[val]
            if not bits or not dbits:
                raise ValueError(f"match ({length}, {val}) has no code")
            acc |= len_val[length] << nbits
            nbits += bits
            acc |= dist_val[val] << nbits
            nbits += dbits
        if nbits >= 64:
            whole = nbits >> 3
            out += (acc & ((1 << (whole * 8)) - 1)).to_bytes(whole, "little")
            acc >>= whole * 8
            nbits -= whole * 8
    bw.acc = acc
    bw.nbits = nbits
    if not eob[1]:
        raise ValueError("end-of-block has no code")
    bw.write(eob[0], eob[1])


def write_block_header(bw: BitWriter, final: bool, btype: int) -> None:
    bw.write((1 if final else 0) | (btype << 1), 3)


def write_stored_block(bw: BitWriter, data: bytes, final: bool) -> None:
    """A stored block: header, padding to the byte boundary, LEN, NLEN, the bytes."""
    if len(data) > STORED_MAX:
        raise ValueError("stored block over 65535 bytes")
    write_block_header(bw, final, BTYPE_STORED)
    bw.align()
    bw.write(len(data), 16)
    bw.write(len(data) ^ 0xFFFF, 16)
    bw.write_bytes(data)


def write_empty_stored(bw: BitWriter, final: bool = False) -> None:
    """The empty stored block that closes a segment (bytes 00 00 FF FF after the header)."""
    write_stored_block(bw, b"", final)


def write_fixed_block(bw: BitWriter, tok_len, tok_val, final: bool) -> None:
    write_block_header(bw, final, BTYPE_FIXED)
    write_tokens(bw, tok_len, tok_val, fixed_tables())


def encode_fixed_segment(bw: BitWriter, tok_len, tok_val, tb: int, last_segment: bool) -> int:
    """Fixed-Huffman blocks of at most ``tb`` tokens; returns the number of blocks.

    A segment with no tokens (an empty job) is one block holding only the end-of-block code.
    A segment that does not end the stream is closed by an empty stored block.
    """
    count = len(tok_len)
    blocks = max(1, -(-count // tb))
    for i in range(blocks):
        final = last_segment and i == blocks - 1
        write_fixed_block(bw, tok_len[i * tb:(i + 1) * tb], tok_val[i * tb:(i + 1) * tb], final)
    if last_segment:
        bw.align()
    else:
        write_empty_stored(bw, final=False)
    return blocks


def encode_stored_segment(bw: BitWriter, data: bytes, last_segment: bool) -> int:
    """The segment's bytes in stored blocks of 65535 bytes; returns the number of blocks."""
    chunks = [data[i:i + STORED_MAX] for i in range(0, len(data), STORED_MAX)]
    if not chunks and last_segment:
        chunks = [b""]
    for i, chunk in enumerate(chunks):
        write_stored_block(bw, chunk, last_segment and i == len(chunks) - 1)
    if not last_segment:
        write_empty_stored(bw, final=False)
    return len(chunks)


# ------------------------------------------------------------------------------------------
# Dynamic blocks from given code lengths (Deflate spec., section 3.2.7)
# ------------------------------------------------------------------------------------------


def rle_code_lengths(lengths) -> list:
    """Run-length code a sequence of code lengths with symbols 0..18.

    Returns (symbol, extra value) pairs: 16 repeats the previous length 3..6 times (2 extra
    bits), 17 repeats zero 3..10 times (3 bits), 18 repeats zero 11..138 times (7 bits).
    A run of zeros takes 18 then 17 as far as they go; a run of a non-zero length is that
    length once and then 16 as far as it goes; shorter remainders are sent as lengths.
    """
    result = []
    i = 0
    count = len(lengths)
    while i < count:
        value = lengths[i]
        run = 1
        while i + run < count and lengths[i + run] == value:
            run += 1
        i += run
        if value == 0:
            while run >= 11:
                take = min(run, 138)
                result.append((18, take - 11))
                run -= take
            if run >= 3:
                result.append((17, run - 3))
                run = 0
            result.extend((0, 0) for _ in range(run))
        else:
            result.append((value, 0))
            run -= 1
            while run >= 3:
                take = min(run, 6)
                result.append((16, take - 3))
                run -= take
            result.extend((value, 0) for _ in range(run))
    return result


RLE_EXTRA_BITS = {16: 2, 17: 3, 18: 7}


def dynamic_counts(litlen_lens, dist_lens):
    """(HLIT, HDIST) as symbol counts: at least 257 and 1, trailing zero lengths dropped."""
    hlit = max([257] + [i + 1 for i, n in enumerate(litlen_lens) if n])
    hdist = max([1] + [i + 1 for i, n in enumerate(dist_lens) if n])
    return hlit, hdist


def write_dynamic_header(bw: BitWriter, litlen_lens, dist_lens, cl_lens) -> None:
    """HLIT, HDIST, HCLEN, the code-length code and the run-length coded lengths.

    ``cl_lens`` are the 19 code-length code lengths (0 to 7), indexed by symbol; every
    symbol that the run-length coding uses must have one.
    """
    hlit, hdist = dynamic_counts(litlen_lens, dist_lens)
    seq = list(litlen_lens[:hlit]) + [0] * (hlit - len(litlen_lens[:hlit]))
    seq += list(dist_lens[:hdist]) + [0] * (hdist - len(dist_lens[:hdist]))
    rle = rle_code_lengths(seq)
    if len(cl_lens) != 19 or max(cl_lens) > 7:
        raise ValueError("code-length code lengths: 19 values of 0 to 7")
    hclen = max([4] + [i + 1 for i, sym in enumerate(CL_ORDER) if cl_lens[sym]])
    cl_codes = canonical_codes(cl_lens)
    bw.write(hlit - 257, 5)
    bw.write(hdist - 1, 5)
    bw.write(hclen - 4, 4)
    for sym in CL_ORDER[:hclen]:
        bw.write(cl_lens[sym], 3)
    for sym, extra in rle:
        if not cl_lens[sym]:
            raise ValueError(f"code-length symbol {sym} has no code")
        bw.write_code(cl_codes[sym], cl_lens[sym])
        if sym >= 16:
            bw.write(extra, RLE_EXTRA_BITS[sym])


def write_dynamic_block(bw: BitWriter, tok_len, tok_val, litlen_lens, dist_lens, cl_lens,
                        final: bool) -> None:
    """A dynamic-Huffman block with the given code lengths."""
    write_block_header(bw, final, BTYPE_DYNAMIC)
    write_dynamic_header(bw, litlen_lens, dist_lens, cl_lens)
    write_tokens(bw, tok_len, tok_val, make_encode_tables(litlen_lens, dist_lens))


# ------------------------------------------------------------------------------------------
# Framing
# ------------------------------------------------------------------------------------------


def zlib_header(level: int, config="server") -> bytes:
    """CMF and FLG: CINFO from the window, FDICT 0, FLEVEL 1 (fast) or 2 (default)."""
    cfg = get_config(config)
    cinfo = cfg.WIN.bit_length() - 1 - 8
    cmf = (cinfo << 4) | 8
    flg = (1 if level == 0 else 2) << 6
    flg |= (31 - ((cmf << 8) | flg) % 31) % 31
    return bytes((cmf, flg))


def zlib_trailer(adler: int) -> bytes:
    return adler.to_bytes(4, "big")


def gzip_header(level: int) -> bytes:
    """ID1 ID2 CM FLG, MTIME 0, XFL 04 (fast) or 00 (default), OS FF."""
    return bytes((0x1F, 0x8B, 0x08, 0x00, 0, 0, 0, 0, 0x04 if level == 0 else 0x00, 0xFF))


def gzip_trailer(crc: int, size: int) -> bytes:
    return crc.to_bytes(4, "little") + (size & 0xFFFFFFFF).to_bytes(4, "little")
