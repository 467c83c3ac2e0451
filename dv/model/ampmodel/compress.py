"""Compress job: descriptor and source bytes to output bytes, completion fields and
statistics (doc/compressed_output.rst, doc/descriptors.rst)."""

from . import deflate_enc, huffman
from .blocks import tail_boundaries, uses_tail_rule
from .bitwriter import BitWriter
from .checksum import adler32, checksum_for_format, crc32
from .config import get_config
from .records import CMPL_FLAG_VALID, CmplStatus, ErrCode, Format, Huff, Opcode, desc_defaults
from .records import validate_desc
from .segment import split_segments, staging_overflow
from .tokenizer import tokenize_segment


def completion(desc: dict, err_code: int = 0, consumed: int = 0, produced: int = 0,
               checksum: int = 0, err_bit_offset: int = 0, queue: int = 0) -> dict:
    """Completion record fields (stamps are zero: the model has no cycles)."""
    return {
        "status": CmplStatus.ERROR if err_code else CmplStatus.OK,
        "err_code": int(err_code),
        "queue": queue,
        "flags": CMPL_FLAG_VALID,
        "job_id": desc.get("job_id", 0),
        "consumed": consumed,
        "produced": produced,
        "checksum": checksum,
        "err_bit_offset": err_bit_offset,
        "start_stamp": 0,
        "end_stamp": 0,
    }


def compress(desc_fields: dict, data: bytes, config="server", queue: int = 0):
    """Run one compress descriptor over ``data`` (the source bytes, src_len of them).

    Returns ``(output, completion_fields, stats)``. ``stats`` has one dict per segment under
    "segments" (start, size, prime, blocks, and for Huffman coding tokens, literals, matches,
    bank_drops) and their totals. Output beyond dst_cap is cut at dst_cap and the job
    completes with OUT_OVERFLOW (bit offset 0).
    """
    cfg = get_config(config)
    desc = desc_defaults()
    desc.update(desc_fields)
    data = bytes(data)
    if desc["opcode"] != Opcode.COMPRESS:
        raise ValueError("compress() takes a compress descriptor")
    if desc["src_len"] != len(data):
        raise ValueError(f"src_len {desc['src_len']} but {len(data)} source bytes given")
    err = validate_desc(desc, cfg)
    if err:
        return b"", completion(desc, err, queue=queue), {"segments": []}
    fmt = desc["format"]
    level = desc["level"]
    huff = desc["huff"]

    segments = split_segments(len(data), desc["lanes"], desc["prime_len"], cfg)
    bw = BitWriter()
    if fmt == Format.ZLIB:
        bw.write_bytes(deflate_enc.zlib_header(level, cfg))
    elif fmt == Format.GZIP:
        bw.write_bytes(deflate_enc.gzip_header(level))
    seg_stats = []
    tail_rule = uses_tail_rule(huff, len(segments))
    for seg in segments:
        last = seg.index == len(segments) - 1
        start_bits = bw.bit_length
        own = data[seg.start:seg.start + seg.size]
        entry = {"index": seg.index, "start": seg.start, "size": seg.size, "prime": seg.prime}
        if huff == Huff.STORED:
            entry["blocks"] = deflate_enc.encode_stored_segment(bw, own, last)
        else:
            buf = data[seg.start - seg.prime:seg.start + seg.size]
            tok_len, tok_val, tstats = tokenize_segment(buf, seg.prime, level, cfg)
            entry.update(tstats)
            if huff == Huff.FIXED:
                entry["blocks"] = deflate_enc.encode_fixed_segment(bw, tok_len, tok_val, cfg.TB,
                                                                   last)
            else:
                bounds = tail_boundaries(seg.size, cfg) if tail_rule else ()
                plans = huffman.encode_huffman_segment(bw, own, tok_len, tok_val, cfg.TB, last,
                                                       int(huff), bounds)
                entry["tail_boundaries"] = list(bounds)
                entry["blocks"] = len(plans)
                entry["block_plans"] = plans
        entry["out_bytes"] = (bw.bit_length - start_bits) // 8
        entry["start_byte"] = 0 if seg.index == 0 else start_bits // 8
        seg_stats.append(entry)
    if fmt == Format.ZLIB:
        bw.write_bytes(deflate_enc.zlib_trailer(adler32(data)))
    elif fmt == Format.GZIP:
        bw.write_bytes(deflate_enc.gzip_trailer(crc32(data), len(data)))
    output = bw.getvalue()

    totals = {}
    for key in ("tokens", "literals", "matches", "bank_drops", "blocks"):
        totals[key] = sum(s.get(key, 0) for s in seg_stats)
    stats = {"segments": seg_stats, **totals}
    err_code = 0
    # Output placement (segment.py): each segment's bytes must fit its staging slot. Only the
    # status and error code of a staging overflow are specified; its output is cut as below.
    ends = [s["start_byte"] for s in seg_stats[1:]] + [len(output)]
    out_sizes = [end - s["start_byte"] for s, end in zip(seg_stats, ends)]
    lane_count = desc["lanes"] or cfg.num_cmp_lanes
    if staging_overflow(len(data), desc["dst_cap"], segments, out_sizes,
                        lane_count) is not None:
        err_code = ErrCode.OUT_OVERFLOW
    if len(output) > desc["dst_cap"]:
        output = output[:desc["dst_cap"]]
        err_code = ErrCode.OUT_OVERFLOW
    cmpl = completion(desc, err_code, consumed=len(data), produced=len(output),
                      checksum=checksum_for_format(fmt, data), queue=queue)
    return output, cmpl, stats
