"""Decompression of Zstandard frames, as a format-3 decompress job runs it (doc/descriptors.rst,
section "Zstandard frames"), written from "Zstandard Compression Format", version 0.4.3.

The source is one or more Zstandard and skippable frames back to back. Errors carry the codes
0x40 to 0x51, INPUT_END and OUT_OVERFLOW with the offset of the field named (eight times its
first byte). The first error in stream order is reported and the output written before it
stays written. Where the specification leaves an order open, the model takes this one:

- header fields are judged one at a time as they arrive; a field cut by the source's end is
  INPUT_END (so is a source that ends inside a magic number);
- a block header is judged in the order Block_Type 3, Block_Size over the block maximum, then
  (raw and RLE blocks) Block_Size over the destination's room left: OUT_OVERFLOW, and nothing
  of that block is written; a raw block cut by the source's end writes the bytes before the
  end, then INPUT_END;
- a compressed block is decoded only when all its ``Block_Size`` bytes are in the source
  (else INPUT_END at ``8 * src_len``, nothing of the block written); its literals are decoded
  whole before any sequence runs; each sequence is decoded, checked (literals past the
  literals section, then its offset, then the block maximum) and executed before the next is
  decoded, so a sequence with a bad field writes nothing and the earlier ones stay written;
  the sequence bitstream's end is checked after the last sequence, before the block's last
  literals; in a compressed block the unit that OUT_OVERFLOW leaves unwritten is the sequence
  (its literals and match) or the block's last literals whose bytes pass the room left, at the
  block header (the specification gives the rule for raw and RLE blocks only);
- the content size is compared after the last block, before the checksum field is read.

``consumed`` is ``src_len`` on success and the error's byte offset (``src_len`` at most) on an
error; ``checksum`` is the low 32 bits of XXH64 (seed 0) of the content of the last Zstandard
frame whose blocks were all regenerated, also when a later frame fails, and that of no bytes
(``0x51D8E999``) when no frame got that far.
"""

from collections import Counter

import xxhash

from .errors import FieldError as _Error
from .errors import InflateError
from .records import ErrCode
from .zstd_fse import (MAX_AL_LL, MAX_AL_ML, MAX_AL_OF, MAX_SYM_LL, MAX_SYM_ML, MAX_SYM_OF,
                       PREDEFINED_LL, PREDEFINED_ML, PREDEFINED_OF, BackwardReader,
                       ZstdFieldError, build_fse_table, decode_huf_stream,
                       read_fse_description, read_huf_tree, rle_table, table_log)

ZSTD_MAGIC = 0xFD2FB528
SKIPPABLE_MAGIC = 0x184D2A50
SKIPPABLE_MASK = 0xFFFFFFF0
MAX_WINDOW = 8 << 20
MAX_BLOCK = 128 << 10
# Block_Type values.
BLOCK_RAW = 0
BLOCK_RLE = 1
BLOCK_COMPRESSED = 2
BLOCK_RESERVED = 3
# Literals_Block_Type values.
LIT_RAW = 0
LIT_RLE = 1
LIT_COMPRESSED = 2
LIT_TREELESS = 3
# Compression modes of the sequences section header.
MODE_PREDEFINED = 0
MODE_RLE = 1
MODE_FSE = 2
MODE_REPEAT = 3
MIN_LITERALS_4_STREAMS = 6

# Section "The codes for literals lengths, match lengths, and offsets".
LL_BASE = tuple(range(16)) + (16, 18, 20, 22, 24, 28, 32, 40, 48, 64, 128, 256, 512, 1024,
                              2048, 4096, 8192, 16384, 32768, 65536)
LL_BITS = (0,) * 16 + (1, 1, 1, 1, 2, 2, 3, 3, 4, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16)
ML_BASE = tuple(range(3, 35)) + (35, 37, 39, 41, 43, 47, 51, 59, 67, 83, 99, 131, 259, 515,
                                 1027, 2051, 4099, 8195, 16387, 32771, 65539)
ML_BITS = (0,) * 32 + (1, 1, 1, 1, 2, 2, 3, 3, 4, 4, 5, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16)

# Per symbol type of the sequences section: name, largest accuracy log, largest symbol,
# predefined table, in the order of the tables in the section (literals lengths, offsets,
# match lengths).
_SEQ_KINDS = (("ll", MAX_AL_LL, MAX_SYM_LL, PREDEFINED_LL),
              ("of", MAX_AL_OF, MAX_SYM_OF, PREDEFINED_OF),
              ("ml", MAX_AL_ML, MAX_SYM_ML, PREDEFINED_ML))


def window_size(descriptor: int) -> int:
    """Window_Size from a Window_Descriptor byte."""
    window_base = 1 << (10 + (descriptor >> 3))
    return window_base + (window_base >> 3) * (descriptor & 7)


def content_checksum(content: bytes) -> int:
    """The low 32 bits of XXH64 (seed 0): Content_Checksum and the record's checksum."""
    return xxhash.xxh64_intdigest(content) & 0xFFFFFFFF


def resolve_offset(rep: list, offset_value: int, lit_length: int) -> int:
    """The offset of a sequence (section "Repeat offsets"), updating the three repeat offsets
    ``rep`` in place (most recent first). An offset of 0 (repeat offset 1 minus one) is
    returned as 0 for the caller to reject."""
    if offset_value > 3:
        offset = offset_value - 3
        rep[:] = [offset, rep[0], rep[1]]
        return offset
    which = offset_value - 1 + (1 if lit_length == 0 else 0)
    if which == 0:
        return rep[0]
    if which == 1:
        offset = rep[1]
        rep[:] = [rep[1], rep[0], rep[2]]
    elif which == 2:
        offset = rep[2]
        rep[:] = [rep[2], rep[0], rep[1]]
    else:
        offset = rep[0] - 1
        rep[:] = [offset, rep[0], rep[1]]
    return offset


def zstd_decompress(data: bytes, dst_cap=None) -> dict:
    """Run a format-3 decompress job on ``data`` (src_len bytes) with capacity ``dst_cap``
    (None: unlimited). Returns err_code, err_bit_offset, consumed, produced, checksum, output
    and counts (frames, skippable frames, blocks by type, sequences, and ``features``: how
    often each literals type, stream count, tree form, sequence mode and repeat offset was
    met, and the largest match offset)."""
    run = _ZstdRun(bytes(data), dst_cap)
    err_code = 0
    err_offset = 0
    detail = ""
    try:
        run.source()
    except _Error as exc:
        err_code, err_offset, detail = exc.code, 8 * exc.at, exc.detail
    output = bytes(run.out)
    checksum = content_checksum(output[run.complete[0]:run.complete[1]])
    consumed = len(data) if not err_code else min(len(data), err_offset // 8)
    return {
        "err_code": err_code,
        "err_bit_offset": err_offset,
        "err_detail": detail,
        "consumed": consumed,
        "produced": len(output),
        "checksum": checksum,
        "output": output,
        "frames": run.frames,
        "skippable": run.skippable,
        "blocks": dict(run.blocks),
        "sequences": run.sequences,
        "features": dict(run.features),
    }


class _Frame:
    """Per-frame state: window, block maximum, repeat offsets, the Huffman table of the last
    compressed literals and the sequence tables of the last block with sequences."""

    def __init__(self, window: int):
        self.window = window
        self.block_max = min(window, MAX_BLOCK)
        self.rep = [1, 4, 8]
        self.huf = None
        self.tables = {"ll": None, "of": None, "ml": None}


class _ZstdRun:
    def __init__(self, data: bytes, dst_cap):
        self.data = data
        self.size = len(data)
        self.out = bytearray()
        self.limit = dst_cap
        self.frame_start = None
        # The output range of the last frame whose blocks were all regenerated.
        self.complete = (0, 0)
        self.frames = 0
        self.skippable = 0
        self.blocks = {"raw": 0, "rle": 0, "compressed": 0}
        self.sequences = 0
        self.features = Counter()

    # -- source access and output -----------------------------------------------------------

    def need(self, end: int) -> None:
        if end > self.size:
            raise _Error(ErrCode.INPUT_END, self.size, "source ends inside a frame")

    def le(self, at: int, nbytes: int) -> int:
        self.need(at + nbytes)
        return int.from_bytes(self.data[at:at + nbytes], "little")

    def room(self, nbytes: int, block_at: int) -> None:
        """OUT_OVERFLOW unless ``nbytes`` more bytes fit in dst_cap."""
        if self.limit is not None and len(self.out) + nbytes > self.limit:
            raise _Error(ErrCode.OUT_OVERFLOW, block_at, "output passes dst_cap")

    def emit_match(self, offset: int, length: int) -> None:
        out = self.out
        have = len(out)
        if offset >= length:
            out += out[have - offset:have - offset + length]
        else:
            out += (out[have - offset:] * (length // offset + 1))[:length]

    # -- frames -----------------------------------------------------------------------------

    def source(self) -> None:
        pos = 0
        while pos < self.size:
            magic = self.le(pos, 4)
            if magic & SKIPPABLE_MASK == SKIPPABLE_MAGIC:
                length = self.le(pos + 4, 4)
                self.need(pos + 8 + length)
                pos += 8 + length
                self.skippable += 1
                continue
            if magic != ZSTD_MAGIC:
                raise _Error(ErrCode.ZSTD_MAGIC, pos, f"magic 0x{magic:08x}")
            self.frame_start = len(self.out)
            self.frames += 1
            pos = self.frame(pos + 4)

    def frame(self, pos: int) -> int:
        descriptor_at = pos
        fhd = self.le(pos, 1)
        if fhd & 0x08:
            raise _Error(ErrCode.ZSTD_RESERVED, descriptor_at, "reserved bit")
        fcs_flag = fhd >> 6
        single_segment = (fhd >> 5) & 1
        checksum_flag = (fhd >> 2) & 1
        did_flag = fhd & 3
        pos += 1
        window = None
        if not single_segment:
            window = window_size(self.le(pos, 1))
            if window > MAX_WINDOW:
                raise _Error(ErrCode.ZSTD_WINDOW, pos, f"window {window}")
            pos += 1
        did_bytes = (0, 1, 2, 4)[did_flag]
        if did_bytes:
            if self.le(pos, did_bytes) != 0:
                raise _Error(ErrCode.ZSTD_DICT, pos, "dictionary id")
            pos += did_bytes
        fcs_bytes = (single_segment, 2, 4, 8)[fcs_flag]
        content_size = None
        if fcs_bytes:
            content_size = self.le(pos, fcs_bytes) + (256 if fcs_bytes == 2 else 0)
            if single_segment:
                window = content_size
                if window > MAX_WINDOW:
                    raise _Error(ErrCode.ZSTD_WINDOW, pos, f"content size {window}")
            pos += fcs_bytes
        state = _Frame(window)
        start = len(self.out)
        while True:
            block_at = pos
            header = self.le(pos, 3)
            last = header & 1
            block_type = (header >> 1) & 3
            block_size = header >> 3
            pos += 3
            if block_type == BLOCK_RESERVED:
                raise _Error(ErrCode.ZSTD_BLOCK_TYPE, block_at, "reserved block type")
            if block_size > state.block_max:
                raise _Error(ErrCode.ZSTD_BLOCK_SIZE, block_at, f"block size {block_size}")
            if block_type == BLOCK_RAW:
                self.room(block_size, block_at)
                self.out += self.data[pos:pos + block_size]
                self.need(pos + block_size)
                self.blocks["raw"] += 1
                pos += block_size
            elif block_type == BLOCK_RLE:
                self.room(block_size, block_at)
                byte = self.le(pos, 1)
                self.out += bytes((byte,)) * block_size
                self.blocks["rle"] += 1
                pos += 1
            else:
                self.need(pos + block_size)
                self.compressed_block(pos, pos + block_size, block_at, state)
                self.blocks["compressed"] += 1
                pos += block_size
            if last:
                break
        self.complete = (start, len(self.out))
        if content_size is not None and len(self.out) - start != content_size:
            raise _Error(ErrCode.ZSTD_CONTENT_SIZE, block_at,
                         f"content {len(self.out) - start}, Frame_Content_Size {content_size}")
        if checksum_flag:
            value = self.le(pos, 4)
            if value != content_checksum(bytes(self.out[start:])):
                raise _Error(ErrCode.ZSTD_CHECKSUM, pos, "content checksum")
            pos += 4
        return pos

    # -- compressed blocks ------------------------------------------------------------------

    def compressed_block(self, start: int, end: int, block_at: int, state: _Frame) -> None:
        try:
            literals, pos = self.literals(start, end, state)
            sequences = self.sequences_header(pos, end, block_at, state)
        except ZstdFieldError as exc:
            raise _Error(ErrCode[exc.name], exc.at, exc.detail) from None
        if sequences is None:
            self.room(len(literals), block_at)
            self.out += literals
            return
        self.execute(literals, sequences, block_at, state)

    def literals(self, at: int, end: int, state: _Frame):
        """The literals section at ``at``: returns the literals and the section's end."""
        data = self.data

        def fail(detail):
            raise ZstdFieldError("ZSTD_LITERALS", at, detail)

        if at >= end:
            fail("literals section header past the block")
        byte0 = data[at]
        lit_type = byte0 & 3
        size_format = (byte0 >> 2) & 3
        self.features["literals_" + ("raw", "rle", "compressed", "treeless")[lit_type]] += 1
        if lit_type in (LIT_RAW, LIT_RLE):
            header_bytes = (1, 2, 1, 3)[size_format]
            if at + header_bytes > end:
                fail("literals section header past the block")
            value = int.from_bytes(data[at:at + header_bytes], "little")
            regenerated = value >> 3 if header_bytes == 1 else value >> 4
            if regenerated > state.block_max:
                fail(f"regenerated size {regenerated}")
            body = at + header_bytes
            if lit_type == LIT_RAW:
                if body + regenerated > end:
                    fail("raw literals past the block")
                return data[body:body + regenerated], body + regenerated
            if body + 1 > end:
                fail("RLE literal past the block")
            return bytes((data[body],)) * regenerated, body + 1
        header_bytes = (3, 3, 4, 5)[size_format]
        field_bits = (10, 10, 14, 18)[size_format]
        streams = 1 if size_format == 0 else 4
        if at + header_bytes > end:
            fail("literals section header past the block")
        value = int.from_bytes(data[at:at + header_bytes], "little") >> 4
        regenerated = value & ((1 << field_bits) - 1)
        compressed = value >> field_bits
        if regenerated > state.block_max:
            fail(f"regenerated size {regenerated}")
        section_end = at + header_bytes + compressed
        if section_end > end:
            fail("compressed literals past the block")
        if streams == 4 and regenerated < MIN_LITERALS_4_STREAMS:
            fail(f"{regenerated} literals in four streams")
        pos = at + header_bytes
        self.features[f"streams{streams}"] += 1
        if lit_type == LIT_COMPRESSED:
            self.features["tree_fse" if data[pos] < 128 else "tree_direct"] += 1
            table, max_bits, tree_bytes = read_huf_tree(data, pos, section_end)
            state.huf = (table, max_bits)
            pos += tree_bytes
        elif state.huf is None:
            raise ZstdFieldError("ZSTD_TREELESS", at, "treeless literals with no table")
        table, max_bits = state.huf
        if streams == 1:
            return decode_huf_stream(data, pos, section_end, regenerated, table,
                                     max_bits), section_end
        if pos + 6 > section_end:
            fail("jump table past the literals section")
        sizes = [int.from_bytes(data[pos + 2 * i:pos + 2 * i + 2], "little") for i in range(3)]
        first = pos + 6
        if first + sum(sizes) + 1 > section_end:
            fail("jump table past the literals section")
        bounds = [first]
        for size in sizes:
            bounds.append(bounds[-1] + size)
        bounds.append(section_end)
        each = (regenerated + 3) // 4
        counts = (each, each, each, regenerated - 3 * each)
        out = b"".join(decode_huf_stream(data, bounds[i], bounds[i + 1], counts[i], table,
                                         max_bits) for i in range(4))
        return out, section_end

    def sequences_header(self, at: int, end: int, block_at: int, state: _Frame):
        """The sequences section header and tables at ``at``: None when the block has no
        sequences, else ``(count, tables, bitstream start)``."""
        data = self.data

        def past_block():
            raise _Error(ErrCode.ZSTD_BLOCK_SIZE, block_at, "sequences section past the block")

        if at >= end:
            past_block()
        byte0 = data[at]
        if byte0 < 128:
            count, pos = byte0, at + 1
        elif byte0 < 255:
            if at + 2 > end:
                past_block()
            count, pos = ((byte0 - 128) << 8) + data[at + 1], at + 2
        else:
            if at + 3 > end:
                past_block()
            count, pos = data[at + 1] + (data[at + 2] << 8) + 0x7F00, at + 3
        if count == 0:
            return None
        if pos >= end:
            past_block()
        modes_byte = data[pos]
        pos += 1
        if modes_byte & 3:
            raise ZstdFieldError("ZSTD_SEQ_HEADER", at, "reserved bits of the modes")
        modes = (modes_byte >> 6, (modes_byte >> 4) & 3, (modes_byte >> 2) & 3)
        for (name, _, _, _), mode in zip(_SEQ_KINDS, modes):
            if mode == MODE_REPEAT and state.tables[name] is None:
                raise ZstdFieldError("ZSTD_SEQ_HEADER", at, f"repeat mode, no {name} table")
        tables = {}
        for (name, max_al, max_sym, predefined), mode in zip(_SEQ_KINDS, modes):
            self.features[f"{name}_" + ("predefined", "rle", "fse", "repeat")[mode]] += 1
            if mode == MODE_PREDEFINED:
                tables[name] = predefined
            elif mode == MODE_RLE:
                if pos >= end:
                    raise ZstdFieldError("ZSTD_FSE_TABLE", pos, "RLE symbol past the block")
                if data[pos] > max_sym:
                    raise ZstdFieldError("ZSTD_FSE_TABLE", pos, f"RLE symbol {data[pos]}")
                tables[name] = rle_table(data[pos])
                pos += 1
            elif mode == MODE_FSE:
                norm, accuracy_log, used = read_fse_description(data, pos, end, max_al,
                                                                max_sym)
                tables[name] = build_fse_table(norm, accuracy_log)
                pos += used
            else:
                tables[name] = state.tables[name]
        state.tables = dict(tables)
        return count, tables, pos

    def execute(self, literals: bytes, sequences, block_at: int, state: _Frame) -> None:
        count, tables, stream_at = sequences
        block_end = block_at + 3 + (int.from_bytes(self.data[block_at:block_at + 3],
                                                   "little") >> 3)
        try:
            reader = BackwardReader(self.data, stream_at, block_end, "ZSTD_SEQ_STREAM")
            ll_table, of_table, ml_table = tables["ll"], tables["of"], tables["ml"]
            ll_state = reader.read(table_log(ll_table))
            of_state = reader.read(table_log(of_table))
            ml_state = reader.read(table_log(ml_table))
        except ZstdFieldError as exc:
            raise _Error(ErrCode[exc.name], exc.at, exc.detail) from None
        rep = state.rep
        lit_pos = 0
        block_out = 0
        for index in range(count):
            of_code = of_table[of_state][0]
            ml_code = ml_table[ml_state][0]
            ll_code = ll_table[ll_state][0]
            try:
                offset_value = (1 << of_code) + reader.read(of_code)
                match_length = ML_BASE[ml_code] + reader.read(ML_BITS[ml_code])
                lit_length = LL_BASE[ll_code] + reader.read(LL_BITS[ll_code])
            except ZstdFieldError as exc:
                raise _Error(ErrCode.ZSTD_SEQ_STREAM, exc.at, exc.detail) from None
            if lit_pos + lit_length > len(literals):
                raise _Error(ErrCode.ZSTD_LIT_OVERRUN, stream_at,
                             f"sequence {index}: literals past the section")
            if offset_value <= 3:
                self.features[f"repeat{offset_value - 1 + (lit_length == 0)}"] += 1
            offset = resolve_offset(rep, offset_value, lit_length)
            frame_bytes = len(self.out) - self.frame_start + lit_length
            if offset == 0 or offset > frame_bytes or offset > state.window:
                raise _Error(ErrCode.ZSTD_OFFSET, stream_at,
                             f"sequence {index}: offset {offset}")
            if block_out + lit_length + match_length > state.block_max:
                raise _Error(ErrCode.ZSTD_BLOCK_OUTPUT, block_at,
                             f"sequence {index}: block output past the maximum")
            if offset > self.features["max_offset"]:
                self.features["max_offset"] = offset
            self.room(lit_length + match_length, block_at)
            self.out += literals[lit_pos:lit_pos + lit_length]
            self.emit_match(offset, match_length)
            lit_pos += lit_length
            block_out += lit_length + match_length
            self.sequences += 1
            if index + 1 < count:
                try:
                    sym, nbits, base = ll_table[ll_state]
                    ll_state = base + reader.read(nbits)
                    sym, nbits, base = ml_table[ml_state]
                    ml_state = base + reader.read(nbits)
                    sym, nbits, base = of_table[of_state]
                    of_state = base + reader.read(nbits)
                except ZstdFieldError as exc:
                    raise _Error(ErrCode.ZSTD_SEQ_STREAM, exc.at, exc.detail) from None
        if reader.pos != 0:
            raise _Error(ErrCode.ZSTD_SEQ_STREAM, stream_at,
                         f"{reader.pos} bits left after the last sequence")
        rest = len(literals) - lit_pos
        if block_out + rest > state.block_max:
            raise _Error(ErrCode.ZSTD_BLOCK_OUTPUT, block_at, "block output past the maximum")
        self.room(rest, block_at)
        self.out += literals[lit_pos:]
