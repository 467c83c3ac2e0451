"""Decompression of one LZ4 block, as a format-4 decompress job runs it (doc/descriptors.rst,
section "LZ4 blocks"), written from "LZ4 Block Format Description" (section "Compressed block
format").

The source is one block of sequences: a token (literal length in its high 4 bits, match length
minus 4 in its low 4 bits; 15 in either is followed by bytes added to it while they are 255),
the literals, a 2-byte little-endian offset and the match length's extra bytes. The block ends
right after the literals of its last sequence. Errors carry LZ4_OFFSET, LZ4_HISTORY,
INPUT_END and OUT_OVERFLOW with the offset of the field named (eight times its first byte);
the first error in stream order is reported and the output written before it stays written.
Fields are judged in stream order, each when all its bytes are in the source, so:

- a source that ends right after a sequence's literals (the match nibble of that token
  unused) ends the job with status 0; one that ends where a token would start (right after a
  match) or inside a length's extra bytes, the literals or the offset field is INPUT_END at
  ``8 * src_len``, after the literals that the source holds of a cut run are written;
- a literal run's room is judged once its length is known, before its literals: a run
  longer than the room left is OUT_OVERFLOW at its token (nothing of the run written), also
  when the source would cut the run;
- the offset is judged when its two bytes are in, before the match length's extra bytes: 0,
  or more than the bytes written before the match, is LZ4_OFFSET; otherwise, in a gather
  job, more than the lane's 32 KiB of history is LZ4_HISTORY; both at the offset field (an
  offset that is both past the output and past 32 KiB is LZ4_OFFSET, the format's error
  before the build's limit);
- a match's room is judged once its length is known: a match longer than the room left is
  OUT_OVERFLOW at its offset field (nothing of the match written);
- lengths are held at ``2**32 - 1``: a length past it is OUT_OVERFLOW whatever the room;
- the end-of-block conditions 2 and 3 of the format are not checked.

``consumed`` is ``src_len`` on success and ``err_bit_offset / 8`` on an error; ``checksum`` is
the CRC-32 of the output. ``after_write_error`` gives the record of the same job when a
destination write burst fails (doc/descriptors.rst, "First error").
"""

import re

from .checksum import crc32
from .errors import FieldError as _Error
from .records import ErrCode

TOKEN_FIELD_MAX = 15
MIN_MATCH = 4
OFFSET_BYTES = 2
LENGTH_HOLD = (1 << 32) - 1
# The inflate lane's on-chip history: a match reaching back further is read back from the
# destination, except in a gather job (LZ4_HISTORY).
LANE_HISTORY_BYTES = 32768
# The run of 255 bytes that continues a length; bytes.match keeps long runs at C speed.
_EXTRA_RUN = re.compile(rb"\xff*")


def lz4_decompress(data: bytes, dst_cap=None, gather: bool = False) -> dict:
    """Run a format-4 decompress job on ``data`` (src_len bytes) with capacity ``dst_cap``
    (None: unlimited); ``gather``: the job has flags.gather (matches past 32 KiB are
    LZ4_HISTORY). Returns err_code, err_bit_offset, err_detail, consumed, produced, checksum,
    output and counts: sequences (with a match), literals, the largest offset, matches past
    32 KiB (``far_matches``), overlapping matches (offset below the length), and the largest
    literal run and match."""
    run = _Lz4Run(bytes(data), dst_cap, gather)
    err_code = 0
    err_offset = 0
    detail = ""
    try:
        run.block()
    except _Error as exc:
        err_code, err_offset, detail = exc.code, 8 * exc.at, exc.detail
    output = bytes(run.out)
    return {
        "err_code": err_code,
        "err_bit_offset": err_offset,
        "err_detail": detail,
        "consumed": err_offset // 8 if err_code else len(data),
        "produced": len(output),
        "checksum": crc32(output),
        "output": output,
        "sequences": run.sequences,
        "literals": run.literals,
        "max_offset": run.max_offset,
        "far_matches": run.far_matches,
        "overlap_matches": run.overlap_matches,
        "max_literal_run": run.max_literal_run,
        "max_match": run.max_match,
    }


def after_write_error(result: dict, x: int, code: int = ErrCode.WR_SLVERR) -> dict:
    """The result of the job of ``result`` (lz4_decompress) when its destination write burst
    whose first byte lies at destination offset ``x`` is the first to fail with ``code``
    (WR_SLVERR or WR_DECERR): the job writes only output decoded before its first stream
    error, so a burst at ``x`` exists only when ``x`` is below the bytes produced; the error
    then comes first whatever the source holds after it: offset 0, consumed 0, produced
    ``x``, the CRC-32 of those ``x`` bytes. Otherwise no burst fails and the result stands."""
    if x >= result["produced"]:
        return dict(result)
    output = result["output"][:x]
    return dict(result, err_code=int(code), err_bit_offset=0, err_detail="write error",
                consumed=0, produced=x, checksum=crc32(output), output=output)


class _Lz4Run:
    def __init__(self, data: bytes, dst_cap, gather: bool):
        self.data = data
        self.size = len(data)
        self.limit = dst_cap
        self.gather = gather
        self.out = bytearray()
        self.pos = 0
        self.sequences = 0
        self.literals = 0
        self.max_offset = 0
        self.far_matches = 0
        self.overlap_matches = 0
        self.max_literal_run = 0
        self.max_match = 0

    def input_end(self, what: str):
        raise _Error(ErrCode.INPUT_END, self.size, f"source ends {what}")

    def room_check(self, length: int, at: int, what: str) -> None:
        """OUT_OVERFLOW at byte ``at`` unless ``length`` more bytes fit: a length past the
        hold value never fits."""
        room = None if self.limit is None else self.limit - len(self.out)
        if length > LENGTH_HOLD or (room is not None and length > room):
            raise _Error(ErrCode.OUT_OVERFLOW, at,
                         f"{what} of {length} bytes, room left {room}")

    def length(self, field: int, what: str) -> int:
        """A token field and, when it is 15, the extra bytes after ``pos``: each is added, and
        one of 255 is followed by another."""
        if field < TOKEN_FIELD_MAX:
            return field
        end = _EXTRA_RUN.match(self.data, self.pos).end()
        if end >= self.size:
            self.input_end(f"inside the {what} length's extra bytes")
        value = TOKEN_FIELD_MAX + 255 * (end - self.pos) + self.data[end]
        self.pos = end + 1
        return value

    def block(self) -> None:
        data = self.data
        while True:
            token_at = self.pos
            if token_at >= self.size:
                self.input_end("right after a match (a block ends with literals)")
            token = data[token_at]
            self.pos += 1
            lit_len = self.length(token >> 4, "literal")
            self.room_check(lit_len, token_at, "literal run")
            have = min(lit_len, self.size - self.pos)
            self.out += data[self.pos:self.pos + have]
            self.pos += have
            self.literals += have
            self.max_literal_run = max(self.max_literal_run, lit_len)
            if have < lit_len:
                self.input_end(f"inside a literal run ({have} of {lit_len} bytes)")
            if self.pos == self.size:
                return
            self.match(token & TOKEN_FIELD_MAX)

    def match(self, field: int) -> None:
        offset_at = self.pos
        if offset_at + OFFSET_BYTES > self.size:
            self.input_end("inside an offset field")
        offset = int.from_bytes(self.data[offset_at:offset_at + OFFSET_BYTES], "little")
        self.pos += OFFSET_BYTES
        if offset == 0 or offset > len(self.out):
            raise _Error(ErrCode.LZ4_OFFSET, offset_at,
                         f"offset {offset} with {len(self.out)} bytes written")
        if self.gather and offset > LANE_HISTORY_BYTES:
            raise _Error(ErrCode.LZ4_HISTORY, offset_at,
                         f"offset {offset} past the lane's history in a gather job")
        length = self.length(field, "match") + MIN_MATCH
        self.room_check(length, offset_at, "match")
        self.copy(offset, length)
        self.sequences += 1
        self.max_offset = max(self.max_offset, offset)
        self.far_matches += offset > LANE_HISTORY_BYTES
        self.overlap_matches += offset < length
        self.max_match = max(self.max_match, length)

    def copy(self, offset: int, length: int) -> None:
        """Append ``length`` bytes from ``offset`` back; an overlapping copy repeats the last
        ``offset`` bytes, as a byte-by-byte copy does."""
        start = len(self.out) - offset
        if offset >= length:
            self.out += self.out[start:start + length]
            return
        period = bytes(self.out[start:])
        self.out += (period * (length // offset + 1))[:length]
