"""Compress-test inputs of multi-segment jobs (doc/compressed_output.rst, "Segments").

* ``boundary_far_match(config, lanes, prime)``: a job whose segment 1 starts with a match of
  length 258 at distance exactly WIN (the configuration's window: 32768 server, 4096 bring-up)
  that reaches back across the segment boundary into segment 1's priming bytes;
* ``skewed(size)``: zeros in the first half, random bytes in the second, so that the second
  segment's output is far larger than the first's (for staging-slot overflow);
* ``mix_then_random(head, tail)``: mix bytes, then random ones (a later segment larger than
  its share of the capacity, on one lane);
* ``expect_boundary_match(data, ...)``: checks with the reference model that the first token of
  segment 1 is that match, so the case really holds what it is built for.

Every byte comes from gen_cases's fixed xorshift64* sequence.
"""

import gen_cases
from cmp_inputs import MAX_MATCH, far_match

from ampmodel.segment import split_segments
from ampmodel.tokenizer import tokenize_segment

# Job length with lanes = 2 for each window: two segments, segment 1 at least WIN bytes in.
FAR_JOB_BYTES = {32768: 98304, 4096: 69632}


def boundary_far_match(config, lanes: int = 2, prime: int = None) -> bytes:
    """Mix bytes around a far_match block (WIN random bytes, then their first 266 bytes
    again) placed so that its repeat starts exactly at segment 1's first byte. Segment 1 is
    primed with the WIN bytes before it (``prime`` defaults to WIN), which are the block's
    random bytes, and no priming position but the block's first shares its hash bucket."""
    win = config.WIN
    prime = win if prime is None else prime
    n = FAR_JOB_BYTES[win]
    start_1 = split_segments(n, lanes, prime, config)[1].start
    block = far_match(win, config.HE)
    head = gen_cases._mix(gen_cases._Xorshift(n + 19), start_1 - win)
    tail_len = n - start_1 - (len(block) - win)
    tail = gen_cases._mix(gen_cases._Xorshift(n + 23), tail_len)
    data = head + block + tail
    if len(data) != n:
        raise AssertionError(f"boundary_far_match: {len(data)} bytes, not {n}")
    return data


def expect_boundary_match(data: bytes, config, lanes: int, prime: int, level: int = 0):
    """Raises unless the model's first token of segment 1 is a match of length 258 at
    distance WIN (the case's purpose); returns segment 1."""
    seg = split_segments(len(data), lanes, prime, config)[1]
    buf = data[seg.start - seg.prime:seg.start + seg.size]
    tok_len, tok_val, _ = tokenize_segment(buf, seg.prime, level, config)
    if seg.prime < config.WIN or not tok_len or (tok_len[0], tok_val[0]) != (MAX_MATCH,
                                                                             config.WIN):
        first = (tok_len[0], tok_val[0]) if tok_len else None
        raise AssertionError(f"segment 1 (start {seg.start}, prime {seg.prime}) begins with "
                             f"token {first}, not a match of {MAX_MATCH} at {config.WIN}")
    return seg


def skewed(size: int) -> bytes:
    half = size // 2
    return bytes(half) + gen_cases._Xorshift(size + 29).raw(size - half)


def mix_then_random(head: int, tail: int) -> bytes:
    """The first ``head`` bytes of mix512k.bin (gen_cases.py), then ``tail`` random bytes: a
    compressible segment followed by a short incompressible one (on one lane, with ``head``
    = 524288, two segments one after the other whose second outgrows its share of ``cap``)."""
    return gen_cases.case_bytes("mix512k.bin")[:head] + gen_cases._Xorshift(tail + 31).raw(tail)
