"""Expected counts of a job ended early by an AXI error response or a queue abort.

Such a job's record carries the error code the test names (status fields and offset are
compared by the completion scoreboard); its counts depend on where the job stood when the
error came, so they are checked here against the reference model's whole-job answer under the
rules of the specification:

* decompress (doc/units/inflate_lane.rst, "Result fields"): ``consumed`` is ``err_bit_offset /
  8``, 0 for these codes; ``produced`` at most the model's output; the bytes produced are the
  model's output up to there (bytes of write bursts that took an error response are not in
  memory and are not compared); ``checksum`` is the Adler-32 (zlib) or CRC-32 of the bytes
  produced, for a stateful job the running checksum of the stream's output so far; for a
  Zstandard job (doc/descriptors.rst, "Zstandard frames") the low 32 bits of XXH64 of the last
  frame whose content was complete, ``0x51D8E999`` (XXH64 of no bytes) when none was: the
  last frame whose content lies whole in the bytes produced (the zstandard package walks the
  frames), or the whole output's when every byte was produced;
* compress (doc/units/segment_scheduler.rst, "Result fields of a whole job"): ``consumed`` is
  0 after a read error or an abort and ``src_len`` after a write error; ``produced`` at most
  ``dst_cap``. The specification leaves a failed compress job's ``checksum`` open
  (doc/descriptors.rst, completion record); these checks still hold the block to what it
  gives where the source was read: after a write error the model's (the whole source's),
  after a read error or an abort of a one-segment job the checksum of a prefix of the source
  (where the feeder stopped is timing); doc/known_issues.rst lists this.

A job that produced nothing and consumed nothing (an abort before dispatch) has a checksum
that the specification does not give: it is not compared."""

import zlib

import zstandard

from ampmodel.checksum import adler32, crc32
from ampmodel.records import ErrCode, Format, Opcode
from ampmodel.zstd import content_checksum

READ_CODES = (ErrCode.RD_SLVERR, ErrCode.RD_DECERR, ErrCode.GATHER_LIST, ErrCode.ABORTED)
WRITE_CODES = (ErrCode.WR_SLVERR, ErrCode.WR_DECERR)
SKIPPABLE_MAGIC = 0x184D2A50
SKIPPABLE_NIBBLE = 0xF


def _cksum(fmt: int, data: bytes) -> int:
    return adler32(data) if fmt == Format.ZLIB else crc32(data)


def last_frame_checksum(src: bytes, produced: int) -> int:
    """XXH64 (low 32 bits) of the content of the last Zstandard frame of ``src`` whose content
    lies whole in the first ``produced`` output bytes, or of no bytes when none does; frames
    are walked with the zstandard package, skippable frames passed over, and the walk stops
    at a frame that the package rejects or that the source does not complete."""
    dctx = zstandard.ZstdDecompressor(max_window_size=1 << 31)
    last = b""
    rest = src
    pos = 0
    while len(rest) >= 8:
        magic = int.from_bytes(rest[:4], "little")
        if magic & ~SKIPPABLE_NIBBLE == SKIPPABLE_MAGIC:
            rest = rest[8 + int.from_bytes(rest[4:8], "little"):]
            continue
        dobj = dctx.decompressobj()
        try:
            content = dobj.decompress(rest)
        except zstandard.ZstdError:
            break
        if not dobj.eof or pos + len(content) > produced:
            break
        pos += len(content)
        last = content
        rest = dobj.unused_data
    return content_checksum(last)


def _prefix_checksums(fmt: int, data: bytes) -> set:
    """The checksum of every prefix of ``data`` (the empty one and 0 included)."""
    out = {0}
    if fmt == Format.ZLIB:
        a, b = 1, 0
        out.add(1)
        for byte in data:
            a = (a + byte) % 65521
            b = (b + a) % 65521
            out.add(b << 16 | a)
    else:
        value = 0
        for pos in range(len(data)):
            value = zlib.crc32(data[pos:pos + 1], value)
            out.add(value)
    return out


class AmpPartial:
    """The model's side of one early-ended job (``AmpPredictor`` fills it)."""

    def __init__(self, code: int, desc: dict, src: bytes, model_out: bytes, prior: bytes,
                 multi_segment: bool):
        self.code = int(code)
        self.desc = desc
        self.src = src
        self.model_out = model_out
        self.prior = prior
        self.multi_segment = multi_segment

    def problems(self, rec: dict, got: bytes, skipped) -> list:
        """Differences of the record ``rec`` and the ``got`` bytes produced from the rules;
        ``skipped(i)`` tells the bytes not in memory (error-response bursts)."""
        desc = self.desc
        fmt = desc["format"]
        out = []
        produced = rec["produced"]
        nothing = produced == 0 and rec["consumed"] == 0
        if desc["opcode"] == Opcode.DECOMPRESS:
            if rec["consumed"] != 0:
                out.append(f"consumed {rec['consumed']}, want 0 (err_bit_offset / 8)")
            if produced > len(self.model_out):
                out.append(f"produced {produced}, past the model's {len(self.model_out)} bytes")
                return out
            want = self.model_out[:produced]
            bad = next((i for i in range(min(len(got), produced))
                        if got[i] != want[i] and not skipped(i)), None)
            if bad is not None:
                out.append(f"byte {bad} of the {produced} produced is 0x{got[bad]:02x}, the "
                           f"model's 0x{want[bad]:02x}")
            if fmt == Format.ZSTD:
                allowed = {content_checksum(b""), last_frame_checksum(self.src, produced)}
                if produced == len(self.model_out):
                    allowed.add(content_checksum(self.model_out))
                if not nothing and rec["checksum"] not in allowed:
                    out.append(f"checksum 0x{rec['checksum']:08x}, want one of "
                               f"{sorted(hex(c) for c in allowed)} (XXH64 of a complete "
                               f"frame, or of none)")
                return out
            cksum = _cksum(fmt, self.prior + want)
            if not nothing and rec["checksum"] != cksum:
                out.append(f"checksum 0x{rec['checksum']:08x}, want 0x{cksum:08x} (of the "
                           f"{len(self.prior)} earlier and {produced} produced bytes)")
        elif desc["opcode"] == Opcode.COMPRESS:
            if produced > desc["dst_cap"]:
                out.append(f"produced {produced}, past dst_cap {desc['dst_cap']}")
            if self.code in WRITE_CODES:
                if rec["consumed"] != desc["src_len"]:
                    out.append(f"consumed {rec['consumed']} after a write error, want src_len "
                               f"{desc['src_len']}")
                cksum = _cksum(fmt, self.src)
                if rec["checksum"] != cksum:
                    out.append(f"checksum 0x{rec['checksum']:08x} after a write error, want "
                               f"the source's 0x{cksum:08x}")
            else:
                if rec["consumed"] != 0:
                    out.append(f"consumed {rec['consumed']} after 0x{self.code:02x}, want 0")
                if not self.multi_segment and not nothing \
                        and rec["checksum"] not in _prefix_checksums(fmt, self.src):
                    out.append(f"checksum 0x{rec['checksum']:08x} is not that of any prefix of "
                               f"the source")
        return out
