"""Performance-counter events of a job, as the model counts them (doc/registers.rst, PERF_SEL).

The counts come from the model's own work: the compress counts from the tokens of each segment
(tokenizer) and the coding that the job's blocks were given (compress, huffman, deflate_enc);
the inflate counts from the model's inflate of the stream. A count is keyed by
``(event, sub)``, with ``event`` the PERF_SEL.EVENT name and ``sub`` the PERF_SEL.SUB value
(0 for events without a sub-select). Per-lane events are given per segment and for the whole
job: which lane runs a segment is the block's choice, so a test compares the sum over lanes
with the job total, or a segment with the lane it ran on.

Counts that depend on timing (CYCLES, STALL, DESC_CACHE_FULL, the AXI beat and latency
counts) are not predicted here; ``latency_bin`` gives the AXI_RD_LAT_BIN bin of one latency.
"""

from collections import Counter

from . import huffman
from .compress import compress
from .config import get_config
from .inflate import _Run, InflateError
from .records import CmplStatus, Format, Huff, Level, desc_defaults
from .segment import split_segments
from .tokenizer import tokenize_segment

# Upper bounds of the MATCH_LEN_BIN bins (PERF_SEL.SUB 0 to 7).
MATCH_BIN_MAX = (3, 4, 8, 16, 32, 64, 128, 258)
LAT_BINS = 8
LAT_BIN0_CYCLES = 64
LAT_BIN_LAST_CYCLES = 4096

CMP_EVENTS = ("CMP_BYTES_IN", "CMP_BYTES_OUT", "TOKENS_LIT", "TOKENS_MATCH", "MATCH_LEN_BIN",
              "HASH_BANK_DROP", "BLOCKS_STORED", "BLOCKS_FIXED", "BLOCKS_DYNAMIC")
INF_EVENTS = ("INF_BYTES_IN", "INF_BYTES_OUT", "INF_SYMBOLS", "INF_BLOCKS")
CHOICE_EVENT = {huffman.STORED: "BLOCKS_STORED", huffman.FIXED: "BLOCKS_FIXED",
                huffman.DYNAMIC: "BLOCKS_DYNAMIC"}


def length_bin(length: int) -> int:
    """MATCH_LEN_BIN sub-select of a match length (3 to 258)."""
    if not 3 <= length <= 258:
        raise ValueError(f"match length {length} outside 3..258")
    for sub, top in enumerate(MATCH_BIN_MAX):
        if length <= top:
            return sub
    raise AssertionError("unreachable")


def latency_bin(cycles: int) -> int:
    """AXI_RD_LAT_BIN sub-select of a read latency in cycles: bin 0 below 64, bin k (1 to 6)
    from 2**(k+5) to 2**(k+6)-1, bin 7 at 4096 and above."""
    if cycles < LAT_BIN0_CYCLES:
        return 0
    if cycles >= LAT_BIN_LAST_CYCLES:
        return LAT_BINS - 1
    return cycles.bit_length() - 6


def _stored_pieces(nbytes: int) -> int:
    return max(1, -(-nbytes // huffman.STORED_PIECE))


def _segment_blocks(entry: dict, huff: int, last: bool) -> Counter:
    """Blocks of one segment by coding: its token blocks as coded, and the empty stored block
    that closes every segment but the last (doc/compressed_output.rst)."""
    counts = Counter()
    if huff == Huff.STORED:
        counts[("BLOCKS_STORED", 0)] += entry["blocks"]
    elif huff == Huff.FIXED:
        counts[("BLOCKS_FIXED", 0)] += entry["blocks"]
    else:
        for plan in entry["block_plans"]:
            pieces = _stored_pieces(plan["bytes"]) if plan["choice"] == huffman.STORED else 1
            counts[(CHOICE_EVENT[plan["choice"]], 0)] += pieces
    if not last:
        counts[("BLOCKS_STORED", 0)] += 1
    return counts


def _segment_tokens(buf: bytes, prime: int, level: int, cfg) -> Counter:
    tok_len, _, stats = tokenize_segment(buf, prime, level, cfg)
    counts = Counter()
    counts[("TOKENS_LIT", 0)] = stats["literals"]
    counts[("TOKENS_MATCH", 0)] = stats["matches"]
    counts[("HASH_BANK_DROP", 0)] = stats["bank_drops"]
    for length in tok_len:
        if length:
            counts[("MATCH_LEN_BIN", length_bin(length))] += 1
    return counts


def compress_counts(desc_fields: dict, data: bytes, config="server") -> dict:
    """Counts of one compress job: ``{"segments": [Counter per segment], "total": Counter,
    "output": bytes, "record": completion fields}``.

    CMP_BYTES_IN of a segment is its own bytes (priming bytes are history, not searched input);
    CMP_BYTES_OUT is its Deflate bytes, and the job total is every byte the job wrote, the
    zlib or gzip header and trailer included. A stored-coded job is not tokenized: its token
    counts are 0."""
    cfg = get_config(config)
    desc = desc_defaults()
    desc.update(desc_fields)
    data = bytes(data)
    output, record, stats = compress(desc, data, cfg)
    result = {"segments": [], "total": Counter(), "output": output, "record": record}
    if record["status"] != CmplStatus.OK:
        return result
    huff = desc["huff"]
    level = 1 if desc["level"] == Level.DEFAULT else 0
    segments = split_segments(len(data), desc["lanes"], desc["prime_len"], cfg)
    for seg, entry in zip(segments, stats["segments"]):
        last = seg.index == len(segments) - 1
        counts = Counter({("CMP_BYTES_IN", 0): seg.size, ("CMP_BYTES_OUT", 0): entry["out_bytes"]})
        if huff != Huff.STORED:
            buf = data[seg.start - seg.prime:seg.start + seg.size]
            counts.update(_segment_tokens(buf, seg.prime, level, cfg))
        counts.update(_segment_blocks(entry, huff, last))
        result["segments"].append(+counts)
        result["total"].update(counts)
    result["total"][("CMP_BYTES_OUT", 0)] = len(output)
    result["total"] = +result["total"]
    return result


class _CountedTable(list):
    """A decode table that counts its look-ups: one per literal/length symbol decoded."""

    def __init__(self, table):
        super().__init__(table)
        self.lookups = 0

    def __getitem__(self, index):
        self.lookups += 1
        return super().__getitem__(index)


class _CountingRun(_Run):
    """The model's inflate, counting stored and dynamic blocks and literal/length symbols
    (the end-of-block code included)."""

    def __init__(self, *args):
        super().__init__(*args)
        self.stored = 0
        self.dynamic = 0
        self.huffman = 0
        self.symbols = 0

    def stored_block(self) -> None:
        self.stored += 1
        super().stored_block()

    def dynamic_header(self, header: int):
        self.dynamic += 1
        return super().dynamic_header(header)

    def huffman_block(self, ltab, lmax, dtab, dmax) -> None:
        self.huffman += 1
        counted = _CountedTable(ltab)
        try:
            super().huffman_block(counted, lmax, dtab, dmax)
        finally:
            self.symbols += counted.lookups


def decode_counts(data: bytes, fmt: int = Format.RAW) -> dict:
    """Walk a stream with the model's inflate: blocks by type, literal/length symbols (the
    end-of-block code included), consumed and produced bytes and the error code (0 if none)."""
    run = _CountingRun(bytes(data), fmt, None, b"")
    err = 0
    try:
        run.stream()
    except InflateError as exc:
        err = exc.code
    return {"stored": run.stored, "fixed": run.huffman - run.dynamic, "dynamic": run.dynamic,
            "blocks": run.blocks, "symbols": run.symbols, "consumed": run.consumed,
            "produced": len(run.out), "err_code": err}


def inflate_counts(data: bytes, fmt: int = Format.RAW) -> Counter:
    """Counts of one inflate job over a valid stream: INF_BYTES_IN (bytes consumed, framing
    included), INF_BYTES_OUT, INF_SYMBOLS (literal/length symbols, end-of-block codes
    included) and INF_BLOCKS."""
    walk = decode_counts(data, fmt)
    if walk["err_code"]:
        raise ValueError(f"inflate_counts takes a valid stream (error {walk['err_code']})")
    return +Counter({("INF_BYTES_IN", 0): walk["consumed"],
                     ("INF_BYTES_OUT", 0): walk["produced"],
                     ("INF_SYMBOLS", 0): walk["symbols"], ("INF_BLOCKS", 0): walk["blocks"]})


def queue_counts(records, doorbells: int) -> Counter:
    """The block-wide job counts: DOORBELLS (doorbell writes accepted), JOBS_DONE (completion
    records written) and JOB_ERRORS (records with status error), from the records of the jobs
    that ran."""
    errors = sum(1 for r in records if r["status"] != CmplStatus.OK)
    return +Counter({("DOORBELLS", 0): doorbells, ("JOBS_DONE", 0): len(records),
                     ("JOB_ERRORS", 0): errors})


# Job trace record and on-chip trace entry (doc/units/debug_perf.rst) ------------------------

TRACE_RECORD_BYTES = 32
TRACE_OPCODE_NOT_RUN = 0xFF  # the job never reached an engine
_RECORD_FIELDS = (("queue", 0, 1), ("opcode", 1, 1), ("status", 2, 1), ("err", 3, 1),
                  ("job_id", 4, 4), ("start", 8, 4), ("disp", 12, 4), ("end", 16, 4),
                  ("consumed", 20, 4), ("produced", 24, 4), ("seq", 28, 4))

ENTRY_KINDS = {1: "doorbell", 2: "dispatch", 3: "completion", 4: "axi_error", 5: "halted",
               6: "step"}
_ENTRY_FIELDS = (("kind", 60, 4), ("trig", 59, 1), ("path", 58, 1), ("queue", 52, 6),
                 ("code", 44, 8), ("value", 20, 24), ("stamp", 0, 20))
ENTRY_STAMP_BITS = 20
ENTRY_VALUE_BITS = 24


def unpack_trace_record(raw: bytes) -> dict:
    """Fields of one 32-byte job trace record (little-endian)."""
    if len(raw) != TRACE_RECORD_BYTES:
        raise ValueError(f"a trace record is {TRACE_RECORD_BYTES} bytes, not {len(raw)}")
    return {name: int.from_bytes(raw[off:off + size], "little")
            for name, off, size in _RECORD_FIELDS}


def unpack_trace_entry(word: int) -> dict:
    """Fields of one 64-bit on-chip trace entry; ``kind`` by name (or the number if
    undefined)."""
    out = {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in _ENTRY_FIELDS}
    out["kind"] = ENTRY_KINDS.get(out["kind"], out["kind"])
    return out
