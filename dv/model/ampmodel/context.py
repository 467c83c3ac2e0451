"""Stateful decompress: one stream inflated by several jobs, each with a part of the source, and
the context record that carries the stream from one job to the next (doc/descriptors.rst,
sections "Stateful streams" and "Context record").

The model keeps the source of the earlier jobs of a stream and inflates the stream's source so
far each time (the block keeps only the context record): a job that ends its source inside the
stream stops at the resume point, the start of the first unit that its source does not
complete, so its output is what the inflate of the source so far writes beyond the output of
the jobs before it. ``expected_record`` gives the record that the job leaves, field by field,
and ``record_problems`` compares a record read from memory with it; ``pack_record`` and
``unpack_record`` give the layout.
"""

import struct

from .checksum import adler32, crc32
from .errors import InflateError
from .inflate import HIST_BYTES, LAYER_DYNAMIC, LAYER_FIXED, LAYER_STORED, _Run
from .records import ErrCode, Format

CTX_MAGIC = 0x494E4643
CTX_BYTES = 34880
CTX_HEAD_BYTES = 64
CTX_HIST_END = 32832
CTX_REPLAY_OFFSET = 32832
CTX_FIELD_MAX = 1024
CTX_CHECK_OFFSET = 60

# The header (bytes 0 to 63) in memory order; "reserved2" is the 28 bytes at offset 32.
_HEAD_FIELDS = (
    ("magic", "I"),
    ("open", "B"),
    ("format", "B"),
    ("queue", "B"),
    ("resume", "B"),
    ("block_flags", "B"),
    ("reserved1", "B"),
    ("tail_bytes", "H"),
    ("tail_lead_bits", "H"),
    ("stored_left", "H"),
    ("replay_bytes", "H"),
    ("replay_lead_bits", "H"),
    ("hist_valid", "I"),
    ("out_total", "I"),
    ("checksum", "I"),
    ("reserved2", "28s"),
    ("check", "I"),
)
_HEAD = struct.Struct("<" + "".join(code for _, code in _HEAD_FIELDS))
assert _HEAD.size == CTX_HEAD_BYTES


def check_word(head: bytes) -> int:
    """The header's check field: the bitwise NOT of the XOR of its 32-bit words at offsets 0 to
    56."""
    value = 0
    for off in range(0, CTX_CHECK_OFFSET, 4):
        value ^= int.from_bytes(head[off:off + 4], "little")
    return ~value & 0xFFFFFFFF


def unpack_record(raw: bytes) -> dict:
    """The header fields of a context record, and its history, replay and tail fields when the
    whole record is given (``check_ok``: whether the check field holds)."""
    if len(raw) < CTX_HEAD_BYTES:
        raise ValueError(f"context record header is {CTX_HEAD_BYTES} bytes, got {len(raw)}")
    head = bytes(raw[:CTX_HEAD_BYTES])
    rec = dict(zip((name for name, _ in _HEAD_FIELDS), _HEAD.unpack(head)))
    rec["check_ok"] = rec["check"] == check_word(head)
    if len(raw) >= CTX_BYTES:
        valid = min(rec["hist_valid"], HIST_BYTES)
        rec["history"] = bytes(raw[CTX_HIST_END - valid:CTX_HIST_END])
        replay = min(rec["replay_bytes"], CTX_FIELD_MAX)
        rec["replay"] = bytes(raw[CTX_REPLAY_OFFSET:CTX_REPLAY_OFFSET + replay])
        tail = min(rec["tail_bytes"], CTX_FIELD_MAX)
        rec["tail"] = bytes(raw[CTX_BYTES - tail:CTX_BYTES])
    return rec


def pack_record(fields: dict) -> bytes:
    """A whole context record from its fields (missing ones zero); the check field is computed
    unless given."""
    values = []
    for name, code in _HEAD_FIELDS:
        value = fields.get(name, bytes(28) if code == "28s" else 0)
        values.append(bytes(value) if code == "28s" else int(value))
    head = bytearray(_HEAD.pack(*values))
    if "check" not in fields:
        head[CTX_CHECK_OFFSET:] = check_word(bytes(head)).to_bytes(4, "little")
    rec = bytearray(CTX_BYTES)
    rec[:CTX_HEAD_BYTES] = head
    hist = bytes(fields.get("history", b""))[-HIST_BYTES:]
    rec[CTX_HIST_END - len(hist):CTX_HIST_END] = hist
    replay = bytes(fields.get("replay", b""))[:CTX_FIELD_MAX]
    rec[CTX_REPLAY_OFFSET:CTX_REPLAY_OFFSET + len(replay)] = replay
    tail = bytes(fields.get("tail", b""))[-CTX_FIELD_MAX:]
    rec[CTX_BYTES - len(tail):] = tail
    return bytes(rec)


def _bits(data: bytes, start: int, count: int) -> int:
    """``count`` bits of ``data`` from bit ``start`` (Deflate order), as an integer."""
    if count <= 0:
        return 0
    first = start >> 3
    last = (start + count + 7) >> 3
    return (int.from_bytes(data[first:last], "little") >> (start & 7)) & ((1 << count) - 1)


class StreamState:
    """The model's state of one stream between its jobs: its format and queue, the source of
    its jobs so far, the output so far, the last run and whether the stream is still open."""

    def __init__(self, fmt: int, queue: int = 0):
        self.start(fmt, queue)

    def start(self, fmt: int, queue: int = 0):
        """A new stream (a first job): nothing decoded yet."""
        self.fmt = int(fmt)
        self.queue = queue
        self.source = b""
        self.output = b""
        self.run = None
        self.jobs = 0
        self.open = False


def _inflate_so_far(source: bytes, fmt: int, dst_cap):
    run = _Run(source, fmt, dst_cap, b"")
    code, offset = 0, 0
    try:
        run.stream()
    except InflateError as exc:
        code, offset = exc.code, exc.offset
    return run, code, offset


def stateful_job(state: StreamState, part: bytes, last: bool, dst_cap=None) -> dict:
    """One first, middle or last job of a stream: ``part`` is its source, ``last`` whether it
    is the last job (flags.last alone).

    Returns the job's result (err_code, err_bit_offset, consumed, produced, checksum, output)
    and updates ``state``. A first or middle job whose source ends inside the stream completes
    without error with ``consumed = src_len`` and leaves the stream open; a job that reaches
    the end of the stream or fails closes it. Offsets and counts are of this job's source and
    destination (an error in bits an earlier job passed on reports offset 0); the checksum is
    the running one of the stream's output so far.
    """
    part = bytes(part)
    before = len(state.source)
    source = state.source + part
    cap = None if dst_cap is None else len(state.output) + dst_cap
    run, code, offset = _inflate_so_far(source, state.fmt, cap)
    out_all = bytes(run.out)
    output = out_all[len(state.output):]
    if code == ErrCode.INPUT_END and not last:
        code, offset = 0, 0
        consumed = len(part)
        state.open = True
    elif code:
        offset = max(0, offset - 8 * before)
        consumed = min(len(part), offset // 8)
        state.open = False
    else:
        consumed = run.consumed - before
        state.open = False
    state.source = source
    state.output = out_all
    state.run = run
    state.jobs += 1
    checksum = adler32(out_all) if state.fmt == Format.ZLIB else crc32(out_all)
    return {"err_code": int(code), "err_bit_offset": offset, "consumed": consumed,
            "produced": len(output), "checksum": checksum, "output": output,
            "resume": run.layer, "cut_phase": run.cut_phase}


def expected_record(state: StreamState) -> dict:
    """The context record that the stream's last job left. For an open stream: the header
    fields that the stream decides, the history, and the source bits that the tail must hold
    from its lead bit (``tail_bits``, ``tail_nbits``) and, at resume 4, those of the dynamic
    header that the replay must hold (``replay_bits``, ``replay_nbits``). For a closed stream:
    magic and ``open`` 0 only (a closed record's other fields are not specified)."""
    if not state.open:
        return {"magic": CTX_MAGIC, "open": 0}
    out = state.output
    run = state.run
    hist = out[-HIST_BYTES:]
    checksum = adler32(out) if state.fmt == Format.ZLIB else crc32(out)
    rec = {"magic": CTX_MAGIC, "open": 1, "format": state.fmt, "queue": state.queue,
           "resume": run.layer, "hist_valid": len(hist), "out_total": len(out) & 0xFFFFFFFF,
           "checksum": checksum, "history": hist}
    if run.layer in (LAYER_STORED, LAYER_FIXED, LAYER_DYNAMIC):
        rec["block_flags"] = run.final & 1
    if run.layer == LAYER_STORED:
        rec["stored_left"] = run.stored_left
    nbits = run.total - run.mark
    rec["tail_nbits"] = nbits
    rec["tail_bits"] = _bits(state.source, run.mark, nbits)
    if run.layer == LAYER_DYNAMIC:
        lo, hi = run.dyn_span
        rec["replay_nbits"] = hi - lo
        rec["replay_bits"] = _bits(state.source, lo, hi - lo)
    return rec


HEADER_CHECKED = ("magic", "open", "format", "queue", "resume", "block_flags", "stored_left",
                  "hist_valid", "out_total", "checksum")


def record_problems(raw: bytes, want: dict) -> list:
    """Differences between a context record read from memory and ``expected_record``."""
    got = unpack_record(raw)
    problems = []
    for key in HEADER_CHECKED:
        if key in want and got[key] != want[key]:
            problems.append(f"{key} = {got[key]}, want {want[key]}")
    if not got["check_ok"]:
        problems.append(f"check = 0x{got['check']:08x}, want 0x{check_word(raw[:64]):08x}")
    if not want.get("open"):
        return problems
    if "history" in got and got["history"] != want["history"]:
        first = next((i for i, (a, b) in enumerate(zip(got["history"], want["history"]))
                      if a != b), None)
        problems.append(f"history of {len(got['history'])} bytes differs from the stream's "
                        f"last {len(want['history'])} output bytes (first at {first})")
    tail_bytes = got["tail_bytes"]
    lead = got["tail_lead_bits"]
    if tail_bytes > CTX_FIELD_MAX or lead > 8 * tail_bytes:
        problems.append(f"tail_bytes {tail_bytes} with tail_lead_bits {lead}")
    elif 8 * tail_bytes - lead != want["tail_nbits"]:
        problems.append(f"the tail holds {8 * tail_bytes - lead} bits from its lead bit, the "
                        f"source has {want['tail_nbits']} after the resume point")
    elif _bits(got.get("tail", b""), lead, want["tail_nbits"]) != want["tail_bits"]:
        problems.append("the tail's bits are not the source's after the resume point")
    if "replay_bits" in want:
        rbytes = got["replay_bytes"]
        rlead = got["replay_lead_bits"]
        if rbytes > CTX_FIELD_MAX or 8 * rbytes - rlead < want["replay_nbits"]:
            problems.append(f"replay of {rbytes} bytes from bit {rlead} is shorter than the "
                            f"dynamic header's {want['replay_nbits']} bits")
        elif _bits(got.get("replay", b""), rlead, want["replay_nbits"]) != want["replay_bits"]:
            problems.append("the replay's bits are not the current dynamic header's")
    return problems


def model_record(state: StreamState) -> bytes:
    """A context record for the stream as the model leaves it: the header of
    ``expected_record`` (``open`` 0 for a closed stream), the tail from the byte that holds the
    resume point, and at resume 4 the replay from the byte that holds HLIT."""
    want = expected_record(state)
    fields = {k: v for k, v in want.items() if k in HEADER_CHECKED or k == "history"}
    if want["open"]:
        run = state.run
        fields["tail"] = state.source[run.mark >> 3:]
        fields["tail_bytes"] = len(fields["tail"])
        fields["tail_lead_bits"] = run.mark & 7 if fields["tail"] else 0
        if run.dyn_span is not None and run.layer == LAYER_DYNAMIC:
            lo, hi = run.dyn_span
            fields["replay"] = state.source[lo >> 3:(hi + 7) >> 3]
            fields["replay_bytes"] = len(fields["replay"])
            fields["replay_lead_bits"] = lo & 7
    return pack_record(fields)
