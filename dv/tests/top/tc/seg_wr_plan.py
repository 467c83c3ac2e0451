"""The reference model's answer for one multi-segment compress job that a destination write
error ends, and the check of its completion record against the "First error" rule."""

import zlib

import ampmodel
from ampmodel.records import ErrCode, Opcode, make_desc
from ampmodel.segment import split_segments, staging_slots
from amp_job import FORMATS, HUFFS, LEVELS


class SegWrPlan:
    """One compress job of ``data`` (``fmt``, ``huff``, ``level``, ``lanes``, ``prime``) as the
    model runs it with room to spare: its stream (``out``), its split (``segs``), the final
    ends ``fin[i] = F_i`` of doc/units/segment_scheduler.rst ("Output placement": segment
    ``i``'s first byte in the stream, ``fin[n]`` the stream's length) and, once ``cap`` is
    set, the staging bases ``base[i] = B_i`` (offsets from dst, ``base[n] = cap``)."""

    def __init__(self, cfg, data: bytes, fmt: str, huff: str, level: str, lanes: int,
                 prime: int):
        self.data = data
        self.fmt = fmt
        desc = make_desc(opcode=Opcode.COMPRESS, format=FORMATS[fmt], huff=HUFFS[huff],
                         level=LEVELS[level], lanes=lanes, prime_len=prime,
                         src_len=len(data), dst_cap=1 << 26)
        self.out, rec, stats = ampmodel.compress(desc, data, cfg)
        self.segs = split_segments(len(data), lanes, prime, cfg)
        if rec["err_code"] != ErrCode.NONE or len(self.segs) < 2:
            raise AssertionError(f"the model's job: error {rec['err_code']:#x}, "
                                 f"{len(self.segs)} segments; the case needs a clean job of "
                                 f"two or more segments")
        self.fin = [s["start_byte"] for s in stats["segments"]] + [len(self.out)]
        self.cap = None
        self.base = None

    def set_cap(self, cap: int):
        self.cap = cap
        self.base = [lo for lo, _ in staging_slots(len(self.data), cap, self.segs)] + [cap]

    def checksum(self) -> int:
        """The source's Adler-32 (zlib) or CRC-32 (raw, gzip), by Python's zlib."""
        return zlib.adler32(self.data) if self.fmt == "zlib" else zlib.crc32(self.data)

    def own_end(self, src: int, index: int, lanes: int) -> int:
        """The last byte address of the last bus word that only segment ``index``'s feeder
        reads: the words holding the next segment's priming bytes are read by that segment too
        (and early), so they do not tell whether segment ``index`` still runs."""
        seg = self.segs[index]
        end = src + seg.start + seg.size
        if index + 1 < len(self.segs):
            end -= self.segs[index + 1].prime
        return end // lanes * lanes - 1

    def record_problems(self, rec: dict, got: bytes, fail_at: int, code: int):
        """(problems, checksum problem or None) of the record ``rec`` of a job whose first
        failed write burst starts at destination offset ``fail_at``, and of ``got``, the
        destination's first ``fail_at`` bytes. doc/descriptors.rst, "First error" and the
        completion record: status 1, the write error's code at bit offset 0, ``produced`` =
        ``fail_at``; as the testbench reads the rule after a write error
        (dv/tb/amp_partial.py), the whole source counts as consumed (``consumed`` = src_len);
        the first ``fail_at`` bytes are the model's stream. The checksum, which the completion
        record does not specify after an error, is compared with the source's apart, for the
        caller to use or not."""
        want = {"status": 1, "err_code": int(code), "err_bit_offset": 0,
                "consumed": len(self.data), "produced": fail_at}
        problems = [f"{k} {rec[k]} (0x{rec[k]:x}), want {v} (0x{v:x})"
                    for k, v in want.items() if rec[k] != v]
        if fail_at > len(self.out):
            problems.append(f"the failed burst starts at byte {fail_at}, past the model's "
                            f"{len(self.out)}-byte stream")
        if got != self.out[:len(got)]:
            first = next(i for i in range(len(got)) if got[i] != self.out[i])
            problems.append(f"destination byte {first} is 0x{got[first]:02x}, the model's "
                            f"0x{self.out[first]:02x}")
        cksum = self.checksum()
        bad_cksum = None
        if rec["checksum"] != cksum:
            bad_cksum = (f"checksum 0x{rec['checksum']:08x}, want the source's "
                         f"0x{cksum:08x}")
        return problems, bad_cksum
