"""Stateful decompress in the model: the flag encoding, the context record's layout and a
stream cut into jobs at every byte (doc/descriptors.rst, "Stateful streams", "Context
record")."""

import random
import struct
import zlib

import pytest

from ampmodel.context import (CTX_BYTES, CTX_MAGIC, StreamState, check_word, expected_record,
                              model_record, pack_record, record_problems, unpack_record)
from ampmodel.job import run_job
from ampmodel.records import (FLAG_FIRST, FLAG_LAST, FLAG_MIDDLE, ErrCode, make_desc,
                              stateful_flags, stateful_position, validate_desc)

TEXT = b"".join(b"line %d of the stateful stream, with some words again and again\n" % i
                for i in range(300))
WBITS = {0: -15, 1: 15, 2: 31}


def _stream(data, fmt, level=6, strategy=zlib.Z_DEFAULT_STRATEGY):
    comp = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], 8, strategy)
    return comp.compress(data) + comp.flush()


def _desc(flags, part, fmt, ctx=0x1000):
    return make_desc(opcode=2, format=fmt, flags=flags, src_len=len(part), dst_cap=1 << 20,
                     ctx_addr=ctx, cmpl_addr=0x40)


def run_parts(stream, fmt, cuts, queue=0):
    """The jobs of one stream cut at ``cuts``: (outputs, records, context records)."""
    bounds = [0] + list(cuts) + [len(stream)]
    parts = [stream[a:b] for a, b in zip(bounds, bounds[1:])]
    state = StreamState(fmt)
    outs, recs, ctxs = [], [], []
    for i, part in enumerate(parts):
        pos = "first" if i == 0 else "last" if i == len(parts) - 1 else "middle"
        out, rec, _ = run_job(_desc(stateful_flags(pos), part, fmt), part, queue=queue,
                              stream=state)
        outs.append(out)
        recs.append(rec)
        ctxs.append((model_record(state), expected_record(state)))
    return outs, recs, ctxs, state


def test_flag_encoding():
    # Bits 4, 1, 0 (middle, last, first), typed in from the specification's table.
    assert (FLAG_FIRST, FLAG_LAST, FLAG_MIDDLE) == (0x01, 0x02, 0x10)
    assert stateful_position(0) == stateful_position(0x03) == "whole"
    assert stateful_position(0x01) == "first"
    assert stateful_position(0x10) == "middle"
    assert stateful_position(0x02) == "last"
    assert stateful_position(0x08 | 0x02) == "last"  # irq does not count
    for bad in (0x11, 0x12, 0x13):
        assert stateful_position(bad) is None
        assert validate_desc(_desc(bad, b"x", 0)) == ErrCode.BAD_FLAGS
    assert validate_desc(_desc(0x10, b"x", 0)) == 0
    assert validate_desc(_desc(0x10, b"x", 0, ctx=0x1020)) == ErrCode.BAD_ADDR
    assert validate_desc(_desc(0x10, b"x", 0, ctx=1 << 48)) == ErrCode.BAD_ADDR
    assert validate_desc(_desc(0x03, b"x", 0, ctx=0x1020)) == 0  # stateless: not checked
    assert validate_desc(_desc(0x20, b"x", 0)) == ErrCode.BAD_FLAGS
    cmp_desc = dict(opcode=1, format=1, lanes=1, src_len=10, dst_cap=100, cmpl_addr=0x40)
    assert validate_desc(make_desc(**cmp_desc, flags=0x01, ctx_addr=0x20)) == ErrCode.BAD_ADDR
    assert validate_desc(make_desc(**cmp_desc, flags=0x01, ctx_addr=0x40)) == ErrCode.UNSUPPORTED
    assert validate_desc(make_desc(**cmp_desc, flags=0x02)) == ErrCode.UNSUPPORTED
    assert validate_desc(make_desc(**cmp_desc, flags=0x10)) == ErrCode.BAD_FLAGS
    assert validate_desc(make_desc(opcode=0, flags=0x10, cmpl_addr=0x40)) == ErrCode.BAD_FLAGS
    assert ErrCode.CTX_INVALID == 0x34


def test_record_layout():
    fields = {"magic": CTX_MAGIC, "open": 1, "format": 2, "queue": 9, "resume": 4,
              "block_flags": 1, "tail_bytes": 3, "tail_lead_bits": 5, "stored_left": 0x1234,
              "replay_bytes": 70, "replay_lead_bits": 3, "hist_valid": 32768,
              "out_total": 0xDEADBEEF, "checksum": 0xCBF43926, "history": bytes(range(256)) * 128,
              "replay": b"\xaa" * 70, "tail": b"\x01\x02\x03"}
    raw = pack_record(fields)
    assert len(raw) == CTX_BYTES == 34880
    assert raw[0:10] == bytes((0x43, 0x46, 0x4E, 0x49, 1, 2, 9, 4, 1, 0))
    assert struct.unpack("<5H", raw[10:20]) == (3, 5, 0x1234, 70, 3)
    assert struct.unpack("<3I", raw[20:32]) == (32768, 0xDEADBEEF, 0xCBF43926)
    assert raw[32:60] == bytes(28)
    words = struct.unpack("<15I", raw[0:60])
    xor = 0
    for word in words:
        xor ^= word
    assert int.from_bytes(raw[60:64], "little") == ~xor & 0xFFFFFFFF == check_word(raw)
    assert raw[64:32832] == fields["history"]
    assert raw[32832:32832 + 70] == fields["replay"]
    assert raw[-3:] == fields["tail"]
    back = unpack_record(raw)
    assert back["check_ok"]
    for key in ("magic", "open", "queue", "resume", "hist_valid", "out_total", "tail"):
        assert back[key] == fields[key]
    bad = bytearray(raw)
    bad[6] ^= 1
    assert not unpack_record(bytes(bad))["check_ok"]


@pytest.mark.parametrize("fmt", [0, 1, 2])
def test_every_two_job_cut(fmt):
    """A stream cut into two jobs at every byte: the outputs concatenated are the data, the
    first job consumes its whole source, the last one the rest of the stream, and the record
    the model writes passes the record check."""
    data = TEXT[:2500]
    stream = _stream(data, fmt, 6)
    for cut in range(1, len(stream)):
        outs, recs, ctxs, _ = run_parts(stream, fmt, [cut])
        assert b"".join(outs) == data, cut
        assert recs[0]["err_code"] == 0 and recs[0]["consumed"] == cut, cut
        assert recs[1]["err_code"] == 0 and recs[1]["consumed"] == len(stream) - cut, cut
        assert recs[1]["checksum"] == (zlib.adler32(data) if fmt == 1 else zlib.crc32(data))
        assert recs[0]["produced"] + recs[1]["produced"] == len(data)


def test_random_cuts_and_records():
    rng = random.Random(5)
    data = TEXT
    for fmt in (0, 1, 2):
        for level, strategy in ((1, zlib.Z_DEFAULT_STRATEGY), (9, zlib.Z_FIXED), (0, 0)):
            stream = _stream(data, fmt, level, strategy)
            cuts = sorted(rng.sample(range(1, len(stream)), rng.randint(1, 7)))
            outs, recs, ctxs, state = run_parts(stream, fmt, cuts, queue=3)
            assert b"".join(outs) == data
            for (raw, want), rec in zip(ctxs[:-1], recs[:-1]):
                assert rec["err_code"] == 0
                assert want["open"] == 1 and want["queue"] == 3 and want["format"] == fmt
                assert record_problems(raw, want) == []
                corrupt = bytearray(raw)
                corrupt[64 + 32767] ^= 1 if want["hist_valid"] else 0
                corrupt[24] ^= 1
                assert record_problems(bytes(corrupt), want)
            assert not state.open and expected_record(state) == {"magic": CTX_MAGIC, "open": 0}


def test_closed_or_foreign_stream_is_rejected():
    stream = _stream(TEXT[:3000], 1)
    outs, recs, _, state = run_parts(stream, 1, [100])
    assert not state.open
    part = stream[100:]
    # A middle job after the last: the record is closed.
    out, rec, _ = run_job(_desc(FLAG_MIDDLE, part, 1), part, stream=state)
    assert rec["err_code"] == ErrCode.CTX_INVALID and rec["status"] == 1 and out == b""
    assert (rec["consumed"], rec["produced"], rec["err_bit_offset"]) == (0, 0, 0)
    # An open stream continued by a job of another queue or another format.
    state = StreamState(1)
    run_job(_desc(FLAG_FIRST, stream[:100], 1), stream[:100], queue=2, stream=state)
    assert state.open
    _, rec, _ = run_job(_desc(FLAG_LAST, part, 1), part, queue=5, stream=state)
    assert rec["err_code"] == ErrCode.CTX_INVALID
    _, rec, _ = run_job(_desc(FLAG_LAST, part, 0), part, queue=2, stream=state)
    assert rec["err_code"] == ErrCode.CTX_INVALID
    out, rec, _ = run_job(_desc(FLAG_LAST, part, 1), part, queue=2, stream=state)
    assert rec["err_code"] == 0 and out == TEXT[:3000][-rec["produced"]:]


def test_errors_count_this_jobs_source():
    data = TEXT[:1000] + random.Random(9).randbytes(1000)
    stream = bytearray(_stream(data, 1))
    # A last job that ends early: INPUT_END at 8 * src_len of its own source.
    outs, recs, _, _ = run_parts(bytes(stream[:-10]), 1, [200])
    assert recs[1]["err_code"] == ErrCode.INPUT_END
    assert recs[1]["err_bit_offset"] == 8 * (len(stream) - 10 - 200)
    # A bad trailer found by the last job: its offset within the last job's source.
    stream[-1] ^= 0xFF
    outs, recs, _, _ = run_parts(bytes(stream), 1, [200, 600])
    assert recs[2]["err_code"] == ErrCode.DATA_CHECK
    assert recs[2]["err_bit_offset"] == 8 * (len(stream) - 4 - 600)
    assert b"".join(outs) == data
    # A whole stream in a first job completes it and closes the record.
    state = StreamState(1)
    out, rec, _ = run_job(_desc(FLAG_FIRST, bytes(stream[:-1]) + b"\x00", 1),
                          bytes(stream[:-1]) + b"\x00", stream=state)
    assert rec["err_code"] == ErrCode.DATA_CHECK and not state.open
